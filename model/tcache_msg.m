-- Texel cache protocol, message level

const
  NUM_CTX: 2;
  NUM_ADDR: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_IDS: 2;
  NUM_SLOTS: 3;
  NUM_STREAMS: 1;
  NUM_HALVES: 1;
  QUEUE_MAX: 2;
  SEQ_MOD: 4;

type
  Ctx: 0..NUM_CTX-1;
  Addr: scalarset(NUM_ADDR);
  Way: scalarset(NUM_WAYS);
  Mshr: scalarset(NUM_MSHRS);
  Id: 0..NUM_IDS-1;
  SlotIndex: scalarset(NUM_SLOTS);
  Stream: 0..NUM_STREAMS-1;
  Seq: 0..SEQ_MOD-1;
  Half: 0..NUM_HALVES;
  QueueLen: 0..QUEUE_MAX;
  SlotCount: 0..NUM_SLOTS;

  Line: record
    ctx: Ctx;
    addr: Addr;
  end;

  WayState: enum { W_INVALID, W_PENDING, W_VALID };
  WayEntry: record
    state: WayState;
    tag: Line;
    data: Line;
    pins: SlotCount;
  end;

  MshrEntry: record
    busy: boolean;
    line: Line;
    way: Way;
    issued: Half;
    received: Half;
  end;

  -- one tracker entry of an AXI ID
  ReadEntry: record
    ctx: Ctx;
    mshr: Mshr;
    line: Line;
  end;
  IdList: record
    count: QueueLen;
    entry: array [0..QUEUE_MAX-1] of ReadEntry;
  end;

  SlotState: enum { S_FREE, S_WAIT, S_FILL };
  SlotEntry: record
    state: SlotState;
    stream: Stream;
    line: Line;
    way: Way;
    seq: Seq;
  end;

  StreamQueue: record
    count: SlotCount;
    entry: array [0..NUM_SLOTS-1] of SlotIndex;
  end;

  Resp: enum { R_OKAY, R_ERROR };

var
  ways: array [Way] of WayEntry;
  mshrs: array [Mshr] of MshrEntry;
  ids: array [Id] of IdList;
  slots: array [SlotIndex] of SlotEntry;
  queues: array [Stream] of StreamQueue;
  seq_in: array [Stream] of Seq;
  seq_out: array [Stream] of Seq;
  halted: array [Ctx] of boolean;
  resetting: array [Ctx] of boolean;
  quiesce: boolean;

-- helpers

function line_match(w: Way; c: Ctx; a: Addr): boolean;
begin
  return ways[w].state != W_INVALID & ways[w].tag.ctx = c & ways[w].tag.addr = a;
end;

function line_present(c: Ctx; a: Addr): boolean;
begin
  return exists w: Way do line_match(w, c, a) end;
end;

-- every ID is lendable here, to get reordering within one context
function id_allowed(i: Id; c: Ctx): boolean;
begin
  return ids[i].count = 0 | ids[i].entry[0].ctx = c;
end;

function ctx_has_reads(c: Ctx): boolean;
begin
  return exists i: Id do
    exists k: 0..QUEUE_MAX-1 do k < ids[i].count & ids[i].entry[k].ctx = c end
  end;
end;

function ctx_has_slots(c: Ctx): boolean;
begin
  return exists s: SlotIndex do slots[s].state != S_FREE & slots[s].line.ctx = c end;
end;

function ctx_has_mshr(c: Ctx): boolean;
begin
  return exists m: Mshr do mshrs[m].busy & mshrs[m].line.ctx = c end;
end;

function waiting_on(w: Way): SlotCount;
var n: SlotCount;
begin
  n := 0;
  for s: SlotIndex do
    if slots[s].state = S_WAIT then
      if slots[s].way = w then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure free_mshr(m: Mshr);
begin
  mshrs[m].busy := false;
  mshrs[m].issued := 0;
  mshrs[m].received := 0;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
end;

procedure invalidate_way(w: Way);
begin
  ways[w].state := W_INVALID;
  undefine ways[w].tag;
  undefine ways[w].data;
end;

procedure push_slot(st: Stream; s: SlotIndex);
begin
  queues[st].entry[queues[st].count] := s;
  queues[st].count := queues[st].count + 1;
  slots[s].seq := seq_in[st];
  seq_in[st] := (seq_in[st] + 1) % SEQ_MOD;
end;

procedure pop_slot(st: Stream);
begin
  for k: 0..NUM_SLOTS-2 do
    if k + 1 < queues[st].count then
      queues[st].entry[k] := queues[st].entry[k + 1];
    end;
  end;
  queues[st].count := queues[st].count - 1;
  undefine queues[st].entry[queues[st].count];
end;

procedure release_slot(s: SlotIndex);
begin
  slots[s].state := S_FREE;
  undefine slots[s].stream;
  undefine slots[s].line;
  undefine slots[s].way;
  undefine slots[s].seq;
end;

-- Halt drops the context's MSHRs at once. The reads stay in the tracker
-- and their responses are dropped by context, so a freed MSHR can be
-- taken by another context before the late responses return.
procedure halt(c: Ctx);
begin
  halted[c] := true;

  -- release waiting slots as fill
  for s: SlotIndex do
    if slots[s].state = S_WAIT & slots[s].line.ctx = c then
      ways[slots[s].way].pins := ways[slots[s].way].pins - 1;
      slots[s].state := S_FILL;
      undefine slots[s].way;
      undefine slots[s].line.addr;
    end;
  end;

  -- abandon pending fills
  for m: Mshr do
    if mshrs[m].busy & mshrs[m].line.ctx = c then
      assert ways[mshrs[m].way].pins = 0 "abandoned line still pinned";
      invalidate_way(mshrs[m].way);
      free_mshr(m);
    end;
  end;
end;

startstate "reset"
begin
  for w: Way do
    ways[w].pins := 0;
    invalidate_way(w);
  end;
  for m: Mshr do
    free_mshr(m);
  end;
  for i: Id do
    ids[i].count := 0;
    undefine ids[i].entry;
  end;
  for s: SlotIndex do
    release_slot(s);
  end;
  for st: Stream do
    queues[st].count := 0;
    undefine queues[st].entry;
    seq_in[st] := 0;
    seq_out[st] := 0;
  end;
  for c: Ctx do
    halted[c] := false;
    resetting[c] := false;
  end;
  quiesce := false;
end;

-- slot of a halted or resetting context enters as fill
ruleset st: Stream; c: Ctx; s: SlotIndex do
  rule "fill slot"
    !quiesce & slots[s].state = S_FREE & (halted[c] | resetting[c])
  ==>
  begin
    slots[s].state := S_FILL;
    slots[s].stream := st;
    slots[s].line.ctx := c;
    push_slot(st, s);
  end;
end;

-- lookup that finds the line valid or pending
ruleset st: Stream; c: Ctx; a: Addr; w: Way; s: SlotIndex do
  rule "lookup hit"
    !quiesce & slots[s].state = S_FREE & !halted[c] & !resetting[c] & line_match(w, c, a)
  ==>
  begin
    slots[s].state := S_WAIT;
    slots[s].stream := st;
    slots[s].line.ctx := c;
    slots[s].line.addr := a;
    slots[s].way := w;
    ways[w].pins := ways[w].pins + 1;
    push_slot(st, s);
  end;
end;

-- primary miss takes an unpinned victim that is not pending, and an MSHR
ruleset st: Stream; c: Ctx; a: Addr; v: Way; m: Mshr; s: SlotIndex do
  rule "lookup miss"
    !quiesce & slots[s].state = S_FREE & !halted[c] & !resetting[c] & !line_present(c, a)
    & ways[v].pins = 0 & ways[v].state != W_PENDING & !mshrs[m].busy
  ==>
  begin
    ways[v].state := W_PENDING;
    ways[v].tag.ctx := c;
    ways[v].tag.addr := a;
    undefine ways[v].data;
    ways[v].pins := 1;

    mshrs[m].busy := true;
    mshrs[m].line.ctx := c;
    mshrs[m].line.addr := a;
    mshrs[m].way := v;
    mshrs[m].issued := 0;
    mshrs[m].received := 0;

    slots[s].state := S_WAIT;
    slots[s].stream := st;
    slots[s].line.ctx := c;
    slots[s].line.addr := a;
    slots[s].way := v;
    push_slot(st, s);
  end;
end;

-- each half of a fill goes out on an allowed ID
ruleset m: Mshr; i: Id do
  rule "issue read"
    mshrs[m].busy & mshrs[m].issued < NUM_HALVES
    & id_allowed(i, mshrs[m].line.ctx) & ids[i].count < QUEUE_MAX
  ==>
  begin
    ids[i].entry[ids[i].count].ctx := mshrs[m].line.ctx;
    ids[i].entry[ids[i].count].mshr := m;
    ids[i].entry[ids[i].count].line := mshrs[m].line;
    ids[i].count := ids[i].count + 1;
    mshrs[m].issued := mshrs[m].issued + 1;
  end;
end;

-- the head of an ID list returns, in order within the ID
ruleset i: Id; r: Resp do
  rule "read response"
    ids[i].count > 0
  ==>
  var e: ReadEntry;
  begin
    e := ids[i].entry[0];
    for k: 0..QUEUE_MAX-2 do
      if k + 1 < ids[i].count then
        ids[i].entry[k] := ids[i].entry[k + 1];
      end;
    end;
    ids[i].count := ids[i].count - 1;
    undefine ids[i].entry[ids[i].count];

    if halted[e.ctx] then
      -- late response of a halted context
    else
      if !mshrs[e.mshr].busy | mshrs[e.mshr].line != e.line then
        error "response for an MSHR that does not expect it";
      end;
      if mshrs[e.mshr].received >= mshrs[e.mshr].issued then
        error "more responses than reads";
      end;
      if r = R_ERROR then
        halt(e.ctx);
      else
        mshrs[e.mshr].received := mshrs[e.mshr].received + 1;
        if mshrs[e.mshr].received = NUM_HALVES then
          alias w: mshrs[e.mshr].way do
            if ways[w].state != W_PENDING | ways[w].tag != e.line then
              error "fill for a way that is not pending on its line";
            end;
            ways[w].state := W_VALID;
            ways[w].data := e.line;
          end;
          free_mshr(e.mshr);
        end;
      end;
    end;
  end;
end;

-- watchdog or write fault
ruleset c: Ctx do
  rule "external fault"
    !quiesce & !halted[c]
  ==>
  begin
    halt(c);
  end;
end;

-- head of a stream leaves in order
ruleset st: Stream do
  rule "deliver"
    queues[st].count > 0
    & (slots[queues[st].entry[0]].state = S_FILL
       | ways[slots[queues[st].entry[0]].way].state = W_VALID)
  ==>
  var s: SlotIndex;
  begin
    s := queues[st].entry[0];
    if slots[s].seq != seq_out[st] then
      error "stream order broken";
    end;
    if slots[s].state = S_WAIT then
      alias w: ways[slots[s].way] do
        if w.tag != slots[s].line then
          error "slot read a line of another context or address";
        end;
        if isundefined(w.data.ctx) | w.data != slots[s].line then
          error "slot read data that is not its line";
        end;
        w.pins := w.pins - 1;
      end;
    end;
    seq_out[st] := (seq_out[st] + 1) % SEQ_MOD;
    pop_slot(st);
    release_slot(s);
    if queues[st].count = 0 then
      seq_in[st] := 0;
      seq_out[st] := 0;
    end;
  end;
end;

-- context reset: drain, invalidate, clear the fault
ruleset c: Ctx do
  rule "context reset request"
    !quiesce & !resetting[c]
  ==>
  begin
    resetting[c] := true;
  end;

  rule "context reset clear"
    resetting[c] & !ctx_has_slots(c) & !ctx_has_reads(c) & !ctx_has_mshr(c)
  ==>
  begin
    for w: Way do
      if ways[w].state != W_INVALID & ways[w].tag.ctx = c then
        if ways[w].pins != 0 then
          error "invalidated line still pinned";
        end;
        invalidate_way(w);
      end;
    end;
    halted[c] := false;
    resetting[c] := false;
  end;
end;

-- an ID with reads outstanding carries one context
invariant "id owned by one context"
  forall i: Id do
    forall k: 0..QUEUE_MAX-1 do
      k >= ids[i].count | ids[i].entry[k].ctx = ids[i].entry[0].ctx
    end
  end;

invariant "no line held twice"
  forall v: Way do
    forall w: Way do
      v = w | ways[v].state = W_INVALID | ways[w].state = W_INVALID
      | ways[v].tag != ways[w].tag
    end
  end;

invariant "pins match waiting slots"
  forall w: Way do
    ways[w].pins = waiting_on(w)
  end;

invariant "pending way has its MSHR"
  forall w: Way do
    ways[w].state != W_PENDING
    | exists m: Mshr do mshrs[m].busy & mshrs[m].way = w & mshrs[m].line = ways[w].tag end
  end;

invariant "MSHR points at its pending way"
  forall m: Mshr do
    !mshrs[m].busy
    | (ways[mshrs[m].way].state = W_PENDING & ways[mshrs[m].way].tag = mshrs[m].line)
  end;

invariant "halted context holds no MSHR"
  forall c: Ctx do !halted[c] | !ctx_has_mshr(c) end;

invariant "waiting slot of a live context"
  forall s: SlotIndex do
    slots[s].state != S_WAIT | !halted[slots[s].line.ctx]
  end;

function drained(): boolean;
begin
  return forall s: SlotIndex do slots[s].state = S_FREE end
    & forall m: Mshr do !mshrs[m].busy end
    & forall i: Id do ids[i].count = 0 end
    & forall c: Ctx do !resetting[c] end;
end;

-- Quiesce stops new slots, faults and reset requests. Every rule left
-- consumes work, so a quiesced state with no enabled rule that is not
-- drained is reported as a deadlock.
rule "quiesce"
  !quiesce
==>
begin
  quiesce := true;
end;

rule "resume"
  quiesce & drained()
==>
begin
  quiesce := false;
end;
