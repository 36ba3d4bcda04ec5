-- Texel cache lookup pipeline, cycle by cycle

const
  NUM_CTX: 2;
  NUM_ADDR: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_IDS: 2;
  ID_DEPTH: 2;
  QUEUE_DEPTH: 2;
  NEW_NONE: 0;
  NUM_NEW: 5;
  RSP_NONE: 0;
  NUM_RSP: 5;
  HALT_NONE: 0;
  NUM_HALT: 3;

type
  Ctx: 0..NUM_CTX-1;
  Addr: 0..NUM_ADDR-1;
  Way: 0..NUM_WAYS-1;
  Mshr: 0..NUM_MSHRS-1;
  Id: 0..NUM_IDS-1;
  IdCount: 0..ID_DEPTH;
  QueueCount: 0..QUEUE_DEPTH;
  PinCount: 0..QUEUE_DEPTH;
  NewChoice: 0..NUM_NEW-1;
  RspChoice: 0..NUM_RSP-1;
  HaltChoice: 0..NUM_HALT-1;

  Line: record
    ctx: Ctx;
    addr: Addr;
  end;

  WayState: enum { W_INVALID, W_PENDING, W_VALID };

  -- tag RAM word
  TagEntry: record
    state: WayState;
    tag: Line;
    mshr: Mshr;
  end;

  MshrEntry: record
    busy: boolean;
    issued: boolean;
    line: Line;
    way: Way;
  end;

  ReadEntry: record
    ctx: Ctx;
    mshr: Mshr;
    line: Line;
  end;
  IdList: record
    count: IdCount;
    entry: array [0..ID_DEPTH-1] of ReadEntry;
  end;

  -- tag read stage and compare stage
  Stage0: record
    valid: boolean;
    line: Line;
  end;
  Stage1: record
    valid: boolean;
    line: Line;
    snap: array [Way] of TagEntry;
  end;

  -- reorder queue entry
  QueueEntry: record
    fill: boolean;
    line: Line;
    way: Way;
    mshr: Mshr;
    ready: boolean;
  end;
  ReorderQueue: record
    count: QueueCount;
    entry: array [0..QUEUE_DEPTH-1] of QueueEntry;
  end;

var
  tags: array [Way] of TagEntry;
  data: array [Way] of Line;
  pins: array [Way] of PinCount;
  mshrs: array [Mshr] of MshrEntry;
  ids: array [Id] of IdList;
  s0: Stage0;
  s1: Stage1;
  queue: ReorderQueue;
  halted: array [Ctx] of boolean;
  quiesce: boolean;

function waiting_on(w: Way): PinCount;
var n: PinCount;
begin
  n := 0;
  for k: 0..QUEUE_DEPTH-1 do
    if k < queue.count then
      if !queue.entry[k].fill then
        if queue.entry[k].way = w then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function ctx_has_mshr(c: Ctx): boolean;
begin
  return exists m: Mshr do mshrs[m].busy & mshrs[m].line.ctx = c end;
end;

procedure clear_tag(var t: TagEntry);
begin
  t.state := W_INVALID;
  undefine t.tag;
  undefine t.mshr;
end;

procedure free_mshr(m: Mshr);
begin
  mshrs[m].busy := false;
  mshrs[m].issued := false;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
end;

procedure push_entry(e: QueueEntry);
begin
  queue.entry[queue.count] := e;
  queue.count := queue.count + 1;
end;

procedure pop_entry();
begin
  for k: 0..QUEUE_DEPTH-2 do
    if k + 1 < queue.count then
      queue.entry[k] := queue.entry[k + 1];
    end;
  end;
  queue.count := queue.count - 1;
  undefine queue.entry[queue.count];
end;

-- Halt releases the context's queued slots as fill and abandons its MSHRs.
-- It acts on the entries registered before the clock edge only.
procedure halt(c: Ctx; old_count: QueueCount; old_busy: array [Mshr] of boolean);
begin
  halted[c] := true;
  for k: 0..QUEUE_DEPTH-1 do
    if k < old_count then
      if !queue.entry[k].fill & queue.entry[k].line.ctx = c then
        pins[queue.entry[k].way] := pins[queue.entry[k].way] - 1;
        queue.entry[k].fill := true;
        undefine queue.entry[k].line.addr;
        undefine queue.entry[k].way;
        undefine queue.entry[k].mshr;
        undefine queue.entry[k].ready;
      end;
    end;
  end;
  for m: Mshr do
    if old_busy[m] & mshrs[m].busy & mshrs[m].line.ctx = c then
      assert pins[mshrs[m].way] = 0 "abandoned line still pinned";
      clear_tag(tags[mshrs[m].way]);
      undefine data[mshrs[m].way];
      free_mshr(m);
    end;
  end;
end;

startstate "reset"
begin
  for w: Way do
    clear_tag(tags[w]);
    undefine data[w];
    pins[w] := 0;
  end;
  for m: Mshr do
    free_mshr(m);
  end;
  for i: Id do
    ids[i].count := 0;
    undefine ids[i].entry;
  end;
  s0.valid := false;
  undefine s0.line;
  s1.valid := false;
  undefine s1.line;
  undefine s1.snap;
  queue.count := 0;
  undefine queue.entry;
  for c: Ctx do
    halted[c] := false;
  end;
  quiesce := false;
end;

-- One clock. The inputs of the cycle are a new slot, a read response and
-- a halt, each possibly absent. Every stage works on the state before
-- the clock edge. A new slot nc > 0 is context (nc - 1) / 2 and address
-- (nc - 1) % 2, a response rc > 0 is on ID (rc - 1) / 2 and is an error
-- when (rc - 1) % 2 = 1, and a halt hc > 0 names context hc - 1.
ruleset nc: NewChoice; rc: RspChoice; hc: HaltChoice do
  rule "cycle"
    (!quiesce | (nc = NEW_NONE & hc = HALT_NONE))
    & (rc = RSP_NONE | ids[(rc - 1) / 2].count > 0)
    & (hc = HALT_NONE | !halted[hc - 1])
  ==>
  var
    fill_valid: boolean;
    fill_mshr: Mshr;
    fill_way: Way;
    fill_line: Line;
    halt_now: array [Ctx] of boolean;
    read_tags: array [Way] of TagEntry;
    s1_done: boolean;
    s1_fill: boolean;
    hit: boolean;
    hit_way: Way;
    victim_found: boolean;
    victim: Way;
    mshr_found: boolean;
    new_mshr: Mshr;
    entry: QueueEntry;
    e: ReadEntry;
    i: Id;
    issue_found: boolean;
    issue_mshr: Mshr;
    best_found: boolean;
    best_id: Id;
    c: Ctx;
    old_count: QueueCount;
    old_busy: array [Mshr] of boolean;
    head_was_ready: boolean;
  begin
    for m: Mshr do
      old_busy[m] := mshrs[m].busy;
    end;
    -- registered queue state seen by the wakeup and output logic
    old_count := queue.count;
    head_was_ready := false;
    if old_count > 0 then
      head_was_ready := !queue.entry[0].fill & queue.entry[0].ready;
    end;
    fill_valid := false;
    for k: Ctx do
      halt_now[k] := hc != HALT_NONE & hc - 1 = k;
    end;

    -- read response
    if rc != RSP_NONE then
      i := (rc - 1) / 2;
      e := ids[i].entry[0];
      for k: 0..ID_DEPTH-2 do
        if k + 1 < ids[i].count then
          ids[i].entry[k] := ids[i].entry[k + 1];
        end;
      end;
      ids[i].count := ids[i].count - 1;
      undefine ids[i].entry[ids[i].count];

      if !halted[e.ctx] then
        if !mshrs[e.mshr].busy | mshrs[e.mshr].line != e.line | !mshrs[e.mshr].issued then
          error "response for an MSHR that does not expect it";
        end;
        if (rc - 1) % 2 = 1 then
          halt_now[e.ctx] := true;
        else
          fill_valid := true;
          fill_mshr := e.mshr;
          fill_way := mshrs[e.mshr].way;
          fill_line := e.line;
        end;
      end;
    end;

    -- compare stage
    s1_done := !s1.valid;
    if s1.valid then
      c := s1.line.ctx;
      s1_fill := halted[c] | halt_now[c];
      if queue.count < QUEUE_DEPTH then
        if s1_fill then
          entry.fill := true;
          entry.line.ctx := c;
          undefine entry.line.addr;
          undefine entry.way;
          undefine entry.mshr;
          undefine entry.ready;
          push_entry(entry);
          s1_done := true;
        else
          hit := false;
          for w: Way do
            if s1.snap[w].state != W_INVALID & s1.snap[w].tag = s1.line then
              hit := true;
              hit_way := w;
            end;
          end;
          if hit then
            entry.fill := false;
            entry.line := s1.line;
            entry.way := hit_way;
            if s1.snap[hit_way].state = W_VALID then
              entry.ready := true;
              undefine entry.mshr;
            else
              entry.mshr := s1.snap[hit_way].mshr;
              -- bypass a fill of the same line in this cycle
              entry.ready := fill_valid & fill_mshr = s1.snap[hit_way].mshr;
            end;
            pins[hit_way] := pins[hit_way] + 1;
            push_entry(entry);
            s1_done := true;
          else
            victim_found := false;
            for w: Way do
              if !victim_found & s1.snap[w].state != W_PENDING & pins[w] = 0 then
                victim_found := true;
                victim := w;
              end;
            end;
            mshr_found := false;
            for m: Mshr do
              if !mshr_found & !mshrs[m].busy then
                mshr_found := true;
                new_mshr := m;
              end;
            end;
            -- a pinned victim or no MSHR stalls the slot in place
            if victim_found & mshr_found then
              tags[victim].state := W_PENDING;
              tags[victim].tag := s1.line;
              tags[victim].mshr := new_mshr;
              undefine data[victim];
              pins[victim] := 1;
              mshrs[new_mshr].busy := true;
              mshrs[new_mshr].issued := false;
              mshrs[new_mshr].line := s1.line;
              mshrs[new_mshr].way := victim;
              entry.fill := false;
              entry.line := s1.line;
              entry.way := victim;
              entry.mshr := new_mshr;
              entry.ready := false;
              push_entry(entry);
              s1_done := true;
            end;
          end;
        end;
      end;
    end;

    -- fill writes the line and wakes its waiting slots
    if fill_valid then
      if tags[fill_way].state != W_PENDING | tags[fill_way].tag != fill_line then
        error "fill for a way that is not pending on its line";
      end;
      tags[fill_way].state := W_VALID;
      undefine tags[fill_way].mshr;
      data[fill_way] := fill_line;
      for k: 0..QUEUE_DEPTH-1 do
        if k < old_count then
          if !queue.entry[k].fill & !queue.entry[k].ready then
            if queue.entry[k].mshr = fill_mshr then
              queue.entry[k].ready := true;
              undefine queue.entry[k].mshr;
            end;
          end;
        end;
      end;
      free_mshr(fill_mshr);
    end;

    -- halt takes effect at the clock edge
    for k: Ctx do
      if halt_now[k] then
        halt(k, old_count, old_busy);
      end;
    end;

    -- The tag read returns the words written in the same cycle (fill,
    -- allocation and halt), so a slot never compares against a line state
    -- that changed while it was being read.
    read_tags := tags;

    -- advance the tag read stage
    if s1_done then
      if s0.valid then
        s1.valid := true;
        s1.line := s0.line;
        s1.snap := read_tags;
        s0.valid := false;
        undefine s0.line;
      else
        s1.valid := false;
        undefine s1.line;
        undefine s1.snap;
      end;
    else
      -- a stalled slot reads the tags again
      s1.snap := read_tags;
    end;
    if nc != NEW_NONE & !s0.valid then
      s0.valid := true;
      s0.line.ctx := (nc - 1) / 2;
      s0.line.addr := (nc - 1) % 2;
    end;

    -- issue one read, on the allowed ID with fewest reads outstanding
    issue_found := false;
    for m: Mshr do
      if !issue_found & mshrs[m].busy & !mshrs[m].issued then
        issue_found := true;
        issue_mshr := m;
      end;
    end;
    if issue_found then
      best_found := false;
      for j: Id do
        if ids[j].count < ID_DEPTH
           & (ids[j].count = 0 | ids[j].entry[0].ctx = mshrs[issue_mshr].line.ctx) then
          if !best_found then
            best_found := true;
            best_id := j;
          elsif ids[j].count < ids[best_id].count then
            best_id := j;
          end;
        end;
      end;
      if best_found then
        ids[best_id].entry[ids[best_id].count].ctx := mshrs[issue_mshr].line.ctx;
        ids[best_id].entry[ids[best_id].count].mshr := issue_mshr;
        ids[best_id].entry[ids[best_id].count].line := mshrs[issue_mshr].line;
        ids[best_id].count := ids[best_id].count + 1;
        mshrs[issue_mshr].issued := true;
      end;
    end;

    -- deliver the queue head
    if old_count > 0 then
      if queue.entry[0].fill then
        pop_entry();
      elsif head_was_ready then
        alias w: queue.entry[0].way do
          if tags[w].state != W_VALID | tags[w].tag != queue.entry[0].line then
            error "slot read a line of another context or address";
          end;
          if data[w] != queue.entry[0].line then
            error "slot read data that is not its line";
          end;
          pins[w] := pins[w] - 1;
        end;
        pop_entry();
      end;
    end;
  end;
end;

function drained(): boolean;
begin
  return !s0.valid & !s1.valid & queue.count = 0
    & forall m: Mshr do !mshrs[m].busy end
    & forall i: Id do ids[i].count = 0 end;
end;

-- Quiesce stops new slots and halts. A quiesced state whose every cycle
-- leads back to itself is reported as a deadlock.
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

invariant "no line held twice"
  forall v: Way do
    forall w: Way do
      v = w | tags[v].state = W_INVALID | tags[w].state = W_INVALID
      | tags[v].tag != tags[w].tag
    end
  end;

invariant "pins match waiting slots"
  forall w: Way do pins[w] = waiting_on(w) end;

invariant "pending way has its MSHR"
  forall w: Way do
    tags[w].state != W_PENDING
    | (mshrs[tags[w].mshr].busy & mshrs[tags[w].mshr].way = w
       & mshrs[tags[w].mshr].line = tags[w].tag)
  end;

invariant "MSHR points at its pending way"
  forall m: Mshr do
    !mshrs[m].busy
    | (tags[mshrs[m].way].state = W_PENDING & tags[mshrs[m].way].tag = mshrs[m].line)
  end;

invariant "halted context holds no MSHR"
  forall c: Ctx do !halted[c] | !ctx_has_mshr(c) end;

invariant "id owned by one context"
  forall i: Id do
    ids[i].count < 2 | ids[i].entry[1].ctx = ids[i].entry[0].ctx
  end;
