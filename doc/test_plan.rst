Test plan
=========

Every test is self-checking and runs in Verilator 5.052 from
``dv/tests.list`` with a fixed seed and random initial state. Expected
values come from the bit-exact model in ``dv/model/`` or from a model inside
the unit's testbench, written from ``doc/interface.rst``. Every top-level
test runs three scoreboards: each output pixel exactly once per frame in
raster order, the owner's stream ID, protection and outstanding cap on every
read, and no protected pixel on a non-secure display or in a non-secure
write. The write check takes each writeback job's protected flags from the
model when the job is submitted.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``csr_regs``, ``csr_access``, ``csr_commit``
     - reset values and access types, every access rule, commits one cycle
       before, at and after the boundary, reset in mid-traffic, binding
       commits of the writer's own slots, slot clearing on an owner change,
       keys kept by same-value rewrites, writeback captures, pose commits
       held for a pending binding commit that changes ``MESH`` or
       ``ENABLE`` and taken at its frame commit point (requested before,
       in and after that cycle, with a second frame commit before the
       slice start, with the binding commit dropped, and with the shadow
       written back to the active mode), a pose taken at the next slice
       start beside a pending buffer change, and the ``STATUS`` bits of
       pending warp-mode changes
   * - ``csr_sweep``
     - surface-key sweeps answered by a stub with random latency: fresh keys
       without a sweep, reuse after the wrap only once swept, a commit
       waiting on a slow sweep, key steps that pass over the counts held by
       one and by two captures in use, and a check of every commit against
       its key's history
   * - ``fault_unit``
     - capture priority, halt until clear, watchdog timing, including
       65,535 us at one cycle per microsecond and at ``CYCLES_PER_US`` 0,
       which counts as 1 (65,536 cycles to the halt)
   * - ``sched_walker``, ``sched_walker_tall``, ``sched_walker_48``,
       ``sched_walker_80``, ``sched_commit``, ``sched_commit_small``,
       ``sched_slack``, ``sched_drr``
     - walker order and coverage in groups against a model written from the
       specification: per-pixel masks of rectangles that start or end inside
       a group, groups cut by the right edge (widths of 64, 32, 48 and 80,
       so 4, 2, 0 and 2 pixels past the last whole group), mesh-mode quad
       slots, YUV slot order, background slots, live quads at the panel,
       tile and image edges, writeback tiles in groups at tile columns 0, 6
       and 12, credits and suspension, commit cycles, lead order, DRR shares,
       writeback captures across commits, jobs of a
       real-time context. While the retires of one writeback context are
       held for 6,000 cycles, the other two issue at least 90% of the
       slots they issued in the 6,000 cycles before, scaled by the 4,976
       cycles left after the held context's 1,024-cycle turn wait, and
       each completes a job.
   * - ``sched_drr_no_owner``
     - the scenario of ``sched_drr`` with every slot left without an owner,
       as after reset, so that no owner change clears a capture that the
       first writeback job may share
   * - ``sched_drr_pass``
     - DRR shares of three writeback contexts at weights 1, 2 and 4,
       counted in lookup passes, when each slot of the heaviest context
       takes three passes of a lookup model that takes one pass per cycle
   * - ``sched_drr_retire``
     - DRR shares of three writeback contexts at weights 1, 2 and 4 when
       retires, taken in issue order on 40% of cycles, hold the contexts at
       their credit limit, and no retire slot lost to the wait
   * - ``sched_drr_stage``
     - DRR shares of three writeback contexts at weights 1, 2 and 4 when
       every staging entry is freed 400 cycles after its group's last slot
       retires, so that the staging entries bound each context in at least
       60,000 of the 200,000 cycles and the turn holder keeps its turn while
       it waits
   * - ``sched_drr_idle``
     - the scenario of ``sched_drr`` run twice from one reset state, the
       second time with every slot of the weight-1 context retiring 1,100
       cycles late, as a thrashing context's slots do. The lookup passes
       of the weight-2 and weight-4 contexts move by less than 5% between
       the runs, and the late context takes fewer than half its passes
   * - ``sched_recover``
     - row pairs skipped after the sinks pass a stalled engine, never a
       frame's first or last, and the lead regained afterwards
   * - ``sched_skip``
     - a panel-timed sink of two cycles per pixel that keeps scanning while
       the retires or the output's takes are held for 10 to 20 line times, so
       that an eye falls behind. No row pair is skipped while the eyes keep
       up, and some row pairs are skipped on the estimate with the lead
       still above zero. In every scheduler test each skip and each grant of
       a row pair that may be skipped is checked against the testbench's own
       lateness estimate, with the skip count on the next row pair's first
       slot
   * - ``sched_stage``
     - a writeback context whose staging entries are kept back stops with
       126 to 128 quads without an entry while two others carry on, and
       resumes once they are freed. Every scheduler test checks that no
       context has more than 128 quads without an entry, and that every
       writeback slot is issued while its tile is in a fetched tile entry
       of a mesh stand-in that answers after 1 to 5 cycles, or after 60
       cycles for about one tile in 16.
   * - ``sched_pace``, ``sched_pace_tight``
     - slots retire up to 400 cycles after issue while the sinks take every
       line. At every row pair start the eye's quads issued and not retired,
       counted at the slot port, stay within the pacing limits (none at a
       frame start, 96 and 1536 quads, and 24 and 72 in
       ``sched_pace_tight``), frame and slice starts wait on
       their backlog while the other eye or writeback work issues, and row
       pairs wait on the general limit in ``sched_pace_tight``. Every
       scheduler test checks the pacing limits at each row pair start.
   * - ``mesh_pos``
     - pixel-centre positions of group and quad slots for display and
       writeback scales with no layer in mesh mode, groups cut by the panel
       and tile edges, no mesh read, reset in mid-traffic
   * - ``mesh_rt``, ``mesh_wide``, ``mesh_bank``
     - display slices with layers switched between mesh and homography
       mode at each frame, vertices far outside the panel, positions
       against an interpolation written in the testbench, reads out of
       order with 4 KB splits at 2160 pixels, a reset with reads in flight,
       no slice waiting for its mesh at full rate, vertex banks reloaded
       while the previous slice drains slowly, each display vertex read
       once per frame, and at most two mesh reads out per context. The
       96-pixel panel of ``mesh_rt`` answers reads within 120 cycles at
       full rate, because its slices are shorter than 300 cycles
   * - ``mesh_be``
     - writeback tiles at every scale interleaved between contexts and
       display row pairs, each tile fetched into one of two tile entries
       before its slots are sent and read in the job's context, with every
       writeback slot handed back to its entry by the mesh stage
   * - ``mesh_be_cleared``
     - writeback tiles as in ``mesh_be`` whose requests clear random
       layers, as an owner change does to a capture. No writeback read
       touches the mesh of a cleared layer, and the slots of the other
       layers still sample their tile's vertices
   * - ``mesh_err``
     - a read answered with SLVERR or DECERR releases exactly the quads
       of that layer whose slice or tile uses the failed rows
   * - ``mesh_halt``
     - no mesh read for a layer whose owner is halted or being reset, and a
       context halted in short pulses with its reads out, whose data is then
       lost. Its slots are released in a slice whose reads a pulse met and
       exact in every other, so a kept row is never used after a halt
   * - ``mesh_halt_be``
     - writeback tiles of two contexts over eyes where one layer belongs to
       a halted context and another to one being reset. No tile reads the
       mesh of either owner's layers, and the slots of those layers arrive
       as fill
   * - ``mesh_slow``
     - a context answering in 4000 to 5000 cycles owns every layer of eye 0
       on a 2160-pixel panel, three of them in mesh mode, and eye 1 has one
       mesh layer of another context. Eye 0 waits for its mesh at full rate
       and eye 1 never does
   * - ``mesh_owner``
     - display slots cleared at random while their quads are queued and in
       flight, each such quad checked at the old binding's mesh positions
   * - ``xform_unit``, ``pdiv_unit``
     - homography and divide against integer models, threshold corners
   * - ``ram_macro``
     - the RAM wrapper built with ``SLR_ASAP7_MACROS`` on the register-file
       tile models of the gate-level check, in three tile shapes (three rows
       of two 128-word columns, two 64-word columns, four 32-word columns)
       and as flops, each against a behavioural array over 20,000 cycles of
       random writes and reads, some of the word being written
   * - ``filt_unit``
     - formats, border and fill, YUV matrix, over step, composite with four
       fraction bits to sharpen and rounded to writeback, protected rules,
       each stream checked in its own order, 100 display quads passing two
       writeback quads whose side is not ready
   * - ``tcache_basic``, ``tcache_straddle``, ``tcache_oddheight``,
       ``tcache_ctx``, ``tcache_yuv``, ``tcache_twoeye``, ``tcache_be``,
       ``tcache_protocol``, ``tcache_becap``, ``tcache_quadlock``
     - hits and misses under reordering, bank straddles, fills inside the
       plane, way masks and halts, chroma edges, lookup deadlock, caps
       counted from the read ports, quad-boundary arbitration, the Murphi
       counterexamples, fill and background slots that never hold their
       context busy, more misses in one bank than 128 / 16 MSHRs
   * - ``tcache_retry``
     - a best-effort context with its reads held, read permission low and
       its MSHR cap reached, beside both eyes and another best-effort
       context at full rate (see the bound below)
   * - ``tcache_leadfill``
     - a real-time context whose reads are held and limited, below and
       above the lead floor of its eye, and held at its MSHR cap in the
       compare stage with no eye low and with the other eye low (see the
       bound below)
   * - ``tcache_held_miss``
     - a real-time context held by its bucket with its read permission
       low, whose quads must take no MSHR and wait in the compare stage,
       then take their misses once the permission rises, and with the
       permission low take none until the bucket flag has been low for 64
       cycles; then the same context held by its cap alone, which must
       take a miss with the permission low
   * - ``tcache_sweep``
     - a surface key held by two contexts, swept with misses on it still
       filling, then given to a binding of other memory at the same texel
       positions, and a sweep of a key no line holds
   * - ``tcache_mshr_reserve``
     - four limited real-time contexts at an MSHR cap of 32 with their
       reads held, then an unlimited context beside them. Each limited
       flag drops for three cycles in every 300, as it does when a bucket
       lets one read go. The limited contexts must peak within 8 of 112
       lines in flight and never above, and all 300 slots of the unlimited
       context must leave within 20,000 cycles
   * - ``tcache_pins``
     - real-time and best-effort passes at 8x minification that allocate
       over several compare cycles. After each of three rounds drains, no
       line may keep a pin or stay pending
   * - ``tcache_bequad``
     - a best-effort quad whose first slot hits and whose last slot parks
       with read permission low. All 300 hit slots of eye 0 that follow
       must leave within 5,000 cycles while the quad stays inside
   * - ``tcache_retry_full``
     - as ``tcache_retry``, with 120 slots of the blocked context 7 mixed
       in, more passes than its retry buffer of 64 holds. Its buffer must
       reach 62 passes, each eye's rate must stay at least 0.98 of its free
       rate, measured over at most four times the free run, and every slot
       of context 7 must leave in order once it is released
   * - ``tcache_begroup_end``
     - a best-effort group halted while the output sends it must free the
       output within 400 cycles. A group whose later slots park with read
       permission low must let 400 eye slots pass within 5,000 cycles and
       complete within 400 cycles of its context's halt. A group of five
       slots over tiles A, B, C, A and B of one set in two ways must
       complete beside 400 eye slots, reading A or B again
   * - ``tcache_eye_hold``
     - groups of eye 1 whose second slot reads a context with its
       responses held, sent ahead of 400 hit slots of eye 0. All 400 must
       leave within 5,000 cycles while eye 1 waits, and eye 1's slots must
       leave in order once the responses return
   * - ``tcache_rt_way_wait``
     - a best-effort group pins both ways of a set and parks its last
       slot with read permission low, then a display pass of the same
       two-way mask misses in that set. Every slot must leave within 5,000
       cycles of the permission returning
   * - ``tcache_be_pin_cycle``
     - three best-effort groups on one two-way mask, two of them started
       before their read permission goes low, and all three needing more
       lines of one set than the mask holds. Every slot must leave within
       20,000 cycles of the permission returning, none released and every
       texel equal to the testbench's memory
   * - ``tcache_be_display_pins``
     - a best-effort group pins both ways of a set that a display context
       shares, parks its last slot and is staged. Display passes then take
       both ways and keep their reads out for 6,000 cycles. Every slot
       must leave within 20,000 cycles of the display reads returning,
       none released and every texel equal to the testbench's memory
   * - ``tcache_be_disjoint``
     - two best-effort contexts whose way masks share no way, one with a
       group held partly queued on its read permission. The other
       context's group must leave whole within 5,000 cycles meanwhile, and
       no slot of either may be released
   * - ``tcache_be_aside``, ``tcache_be_aside_held``
     - two best-effort contexts on one two-way mask. A group of context 5
       is held partly queued by its own limit: its read permission low, or
       its read responses held at an ``MSHR_CAP`` of 2. Four groups of
       context 6 must leave within 4,000 cycles meanwhile, and once
       context 5 is let go every texel must equal the testbench's memory
       with no slot released
   * - ``tcache_victim``, ``tcache_rate``
     - the rows of ``tcache_rate`` under the reference way masks, then rows
       further down that drop every prediction, and ``tcache_rate`` itself.
       A model in the testbench keeps its own age order and next-row marks
       of every line and picks the victim of every missing bank in every
       compare cycle, which must equal the cache's choice. Each test fails
       when no predicted line was replaced
   * - ``axi_rd_unit``
     - ID ownership and lending, with every real-time ID choice compared
       with a cycle-by-cycle model of the demand shares, a context left
       over its share when three more real-time contexts open, which must
       keep sending on the lendable IDs it keeps and come back within its
       share, buckets, caps, a read that never returns, queue isolation and
       the limited-context output (below), a context that keeps all eight
       lendable IDs beside four open real-time contexts that read nothing,
       a real-time context flagged limited while it waits on its full ID
       lists beside a context of larger demand, the demand split and a hung
       ID (below). In every cycle ``o_ctx_bucket_held`` must lie within
       ``o_ctx_held`` and stay low for a context whose rate has been zero
       for three cycles, and the random phase must hold a context by its
       cap alone in at least one cycle
   * - ``ctxq_unit``
     - ring order, descriptor errors, context reset beside running contexts
   * - ``sharp_unit``, ``out_display``, ``out_writeback``
     - 3x3 arithmetic on the composite with four fraction bits, edges,
       runs of one to seven skipped row pairs with the edges on either side
       replicated, skipped lines sent as fill with later rows on their own
       lines, beats held while ``tready`` is low, fill beats included,
       ``tvalid`` low only at a line start while the sink is in its blank
       and never in a ready cycle of a steady sink, line FIFO, underrun
       fill with stale rows dropped, blanking, layouts, writeback bursts and strobes at every scale and
       format, black protected pixels, error responses that fault one job
       while others complete, a context halted with its responses held
       while another context's job completes, a context whose responses
       are held indefinitely beside a context at full rate (below)
   * - ``model_self``, ``model_vs_float``, ``model_vs_float_mix``,
       ``model_int_check``
     - the bit-exact model against hand-worked values, a second integer
       implementation and the floating-point model

In ``out_writeback`` the quad source stands in for the scheduler and the
filter. It keeps 128 staging entries per context, sends a quad only while
its context has one free, and adds back the count on ``o_stage_free`` in
every cycle. A context given back more entries than it took fails the
test, and one given back too few stalls it. In the held-response case
context 3 writes a full-size image while none of its write responses
return, so it reaches its write cap of 64 bursts and uses every staging
entry. Context 6 writes beside
it at one quad offered per cycle with a write slave that is always ready.
While context 3 is held, context 6 must have a quad taken in every cycle
(its quads taken equal the cycles), the shared stream must refuse no quad
in the whole run, and context 6 must never run out of entries. Context 6's
image must match, and context 3 must hold 64 responses when context 6
completes. A burst beyond a context's write cap fails the test. The
display path of the output unit takes nothing from the writeback path but
the filter's stream, so this case does not drive display rows. The display
outputs beside late write responses are measured by ``top_wb_errors``.

In ``tcache_retry`` the same list of 3,000 hit slots (a third each for
eye 0, eye 1 and best-effort context 6) runs twice at full input and
output rate, first alone and then with 40 slots of a blocked context 7
mixed in, after 8 others have taken it to its MSHR cap. For each of the three streams the rate is its slots out divided
by the clocks of the run less the clocks in which the input took a slot
of context 7. The test fails when any stream's rate with context 7
blocked is below 0.98 times its rate without it, or when a slot of
context 7 leaves before its reads are released.

``tcache_leadfill`` measures the same three rates with 100 slots of a
limited real-time context 2 mixed into eye 0 while eye 0's lead is low.
It fails when a rate is below 0.98 times its rate without them, when
other than those 100 slots leave as fill, or when a slot of context 2
leaves as fill with the lead above the floor. With the lead above the
floor, no slot of eye 0 may leave in 2,000 cycles behind a waiting slot
of context 2.

The test then holds context 2 at its MSHR cap of 8 with its reads held,
so that its next eye 0 slot waits in the compare stage with 16 eye 1
slots behind it. With no eye below the floor, it fails when any of those
eye 1 slots leaves within 2,000 cycles, when any slot leaves as fill, or
when no slot of context 2 is in the compare stage at the end. With only
eye 1 below the floor, it fails when the eye 1 slots and 12 more do not
all leave within 4,000 cycles, or when no slot of context 2 is released.

``out_display`` keeps its own model of the lead floor flag from the rows
it sends, the beats taken and the ``tready`` it drives, and compares
``o_lead_low`` of each output with it in every cycle but those of the
phase that writes the panel width. The model counts a line complete once
its last beat is written and not dropped as late. It fails on any
difference, and when a case has not been seen: a scan with the send line
incomplete, with one and with two lines complete, a timed vertical blank
with lines missing both with time left and below the floor, and a blank
not yet timed before and after the sink asks for the first beat. Two
phases stall frame 2 at its first lines for the timed cases.

``tcache_sweep`` fails when a sweep does not complete within 20,000
cycles, completes while slots on the key are inside, reads no line again
for the rebound key, or returns a texel of the old memory. A sweep of a
key that no line holds must complete within 20 cycles.

Lendable ID split
~~~~~~~~~~~~~~~~~

``axi_rd_unit`` checks every real-time ID choice against a model of the
rule in "Read IDs" of the specification, built from the testbench's own
count of each context's reads waiting and outstanding, five cycles
delayed. In phase 9, client 0 reads for context 0 in 30% of cycles and
client 1 for context 1 in 10%, at a memory latency of 300 to 340 cycles.
Over 10,000 cycles the test averages each context's demand and the
lendable IDs it holds. In phase 10, lendable ID 8 of context 0 stops
answering, and 2,000 cycles later best-effort context 4, idle until then,
reads for 6,000 cycles beside it. The pass conditions are:

.. list-table::
   :header-rows: 1

   * - Measure
     - Bound
   * - Mean demand of context 0 over that of context 1 (phase 9)
     - 2 to 4
   * - Mean lendable IDs held by each context (phase 9)
     - between its share by the rule at the mean demand and 0.75 below
   * - Ratio of the mean lendable IDs held (phase 9)
     - 2.4 to 3.6
   * - Fewest lendable IDs held by either context in a cycle (phase 9)
     - at least 1
   * - Reads of context 4 completed, and reads of it left outstanding
       (phase 10)
     - at least 200, and none
   * - Reads of context 0 completed, and sent on IDs other than 8
       (phase 10)
     - at least 500 each
   * - Reads on ID 8 (phase 10)
     - still outstanding at the end
   * - Most reads outstanding of context 0 at ``OUT_CAP`` 255, two
       clients reading for it at a latency of 350 to 400 cycles (phase 11)
     - above 255, and never flagged limited

Read queue isolation
~~~~~~~~~~~~~~~~~~~~

``axi_rd_unit`` empties the bucket of context 1 (rate 1, depth 0) while
client 0 sends reads of contexts 1 and 2, client 1 reads of context 3 and
client 2 reads of context 5, the last two at 160 bytes per microsecond.
Over 8,000 cycles the test measures how long a request of context 2 waits
at client 0 and the bytes each context sends. It then fills context 1's
queue from clients 0 and 1 and measures context 5 over 6,000 more cycles.
The pass conditions are:

.. list-table::
   :header-rows: 1

   * - Measure
     - Bound
   * - Wait of a context 2 request at the shared client
     - at most 16 cycles
   * - Bytes of contexts 3 and 5 over a window T
     - at least rate x T - bucket depth - 512 bytes
   * - Reads of context 1 sent
     - none
   * - Reads of context 1 held when its queue is full
     - exactly 259
   * - ``o_ctx_limited[1]``
     - high in at least 99% of the first window and in all but one cycle
       of the second
   * - ``o_ctx_limited`` of contexts without reads
     - never high
   * - ``o_ctx_held[1]`` and ``o_ctx_bucket_held[1]``
     - high in at least 99% of the first window

Top-level tests
---------------

Each display sink keeps the last four frames of its output. A frame is
handed to a check only while the sink holds it whole, so a check made
after the fourth frame behind it has begun fails as a frame not held
rather than comparing the lines left of it.

Two plusargs of the top-level testbenches print diagnostics and change no
check. With ``+UNDERRUN_DIAG`` the first underrun of each run prints the
slots, texel outputs and quads of the 4,096 to 8,192 cycles before it, the
cycles with 120 or more MSHRs busy, the average best-effort MSHRs, and the
real-time contexts whose head read waited on its cap, bucket or IDs. With
``+WB_DIAG`` every 20,000 cycles print, for each writeback context, its
groups, passes, retires and row pairs loaded, and the cycles it was out of
credits, out of staging entries, holding the turn, at its write cap, with
a staged row pair waiting, or with its reads at their cap.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``top_e2e_rgba8``
     - one context, one RGBA8 layer with rotation, random latency and
       reordering, one output
   * - ``top_two_panels``, ``top_sbs``
     - both panels, side-by-side layout in lockstep
   * - ``top_rgb10a2``, ``top_layers``, ``top_offpanel``
     - RGB10A2, four layers with partial rectangles, layers off the panel
   * - ``top_offpanel_edges``
     - layers whose rectangles start exactly at the right or bottom edge,
       run to coordinate 4095 or lie far outside, one of them protected,
       layers covering only the last column or row, and a writeback of the
       eye, each layer shown by the model to change the frame if placed on
       the panel, with the reads of each texture reported
   * - ``top_w_border``
     - W at and below the threshold
   * - ``top_w_zero``, ``top_w_zero_negative_thresh``
     - W exactly zero in one column and below zero to its left, where a
       naive divide would land inside the texture, with ``W_THRESH`` at 0
       and at its most negative value
   * - ``top_bank_straddle``
     - footprints whose four taps lie in four lines of four banks, and
       footprints across only a tile column or only a tile row (two lines),
       counted with the model
   * - ``top_pose_last_cycle``
     - a pose commit in the last cycle before a slice start
   * - ``top_pose_write_last_cycle``
     - a shadow H2 write right behind a pending commit, found by bisection
       at the last cycle before the slice start that takes the commit, and
       the three cycles after it
   * - ``top_reset_mid``, ``top_apb_after_reset``
     - block reset in mid-traffic with the memory reset, accesses and a
       doorbell in the first cycle after reset
   * - ``top_protected``
     - protected layers, including zero-alpha colour, on both displays
   * - ``top_latency``, ``top_bytes_0deg``, ``top_bytes_10deg``
     - first-pixel latency, read bytes per output pixel
   * - ``top_decerr``, ``top_underrun``
     - DECERR containment, underrun fill and counters
   * - ``top_iso_owner``
     - binding commits that take only the writer's own slots, a slot
       cleared on an owner change, access through a page that does not own
       the slot
   * - ``top_iso_surface_keys``
     - 40 rebinds alternating between two buffers, rewrites of unchanged
       bindings that keep the cache warm
   * - ``top_iso_watchdog``
     - a read that never returns and a job whose writes never complete,
       watchdog timing, fill colour, late responses dropped
   * - ``top_iso_desc_err``
     - every descriptor error detail, the lowest detail of several, a read
       fault on the descriptor fetch, context reset of the halted contexts
   * - ``top_iso_ctx_reset``
     - context reset with reads outstanding and interleaved out of order
       with another context's, drain, RESET_DONE within 32 cycles of the
       last drain event, fill colour, invalidated lines, a job in the first
       cycle after RESET_DONE
   * - ``top_ctx_reset_interleave``
     - context reset in the cold frame with at least four reads of each of
       two contexts in flight, the other context's reads at 200 to 300
       cycles and the reset context's at 20 to 60 or 450 to 550 cycles in
       alternate 32-byte columns of its texture, requested when a fast read
       of the reset context heads its ID beside a slow one, responses
       crossing in both directions during the drain (each order counted and
       required), no read from before the request in flight at
       ``RESET_DONE``, the other context's rows in every frame and the whole
       frame with new texels afterwards
   * - ``top_iso_underrun_recover``
     - a read stall of sixteen line times, no filled line starting more than
       two lines after the stall ends
   * - ``top_skip_sharpen``
     - the stall of ``top_iso_underrun_recover`` from line 20 with sharpen
       on both eyes (see below)
   * - ``top_iso_hung_read``
     - two texel rows of a real-time context that never answer, beside an
       open best-effort context that has read nothing and then writes back
       the other eye (see below)
   * - ``top_iso_block_reset``
     - block reset alone and during an APB access with reads, writes and
       both outputs active, quiet ports in reset, accesses in the first cycle
   * - ``top_iso_irq``
     - every context interrupt source and the global FRAME and UNDERRUN
       sources with their enables and clears
   * - ``top_wb_scales``
     - writeback at scales 1 to 1/8 in RGBA8 and RGB10A2, at the
       descriptor's address and pitch, guard words around each image
   * - ``top_wb_errors``
     - three jobs of three contexts beside both displays, late and
       backpressured write responses, SLVERR and DECERR on B, completion
       only after every response
   * - ``top_wb_reset_staged``
     - four context resets of a writeback context, each while a row pair of
       its job is partly staged (at least one must be), with write
       responses 150 to 400 cycles late, each followed by a new job of the
       context whose image must equal the model
   * - ``top_wb_protected``
     - black where a protected layer contributes to a non-secure job, the
       pixels for a secure job, the write-port protection scoreboard
   * - ``top_wb_capture``, ``top_wb_capture_banks``
     - a job that spans frame commits with pose and binding changes
       captures the frame of its start, two jobs share a capture, and a job
       of a third capture waits for a free bank
   * - ``top_sharp_kernels``, ``top_sharp_commit``, ``top_sharp_protected``
     - identity, default, saturating and extreme kernels on each eye, a
       kernel written mid-frame, the 3x3 protected window at layer and
       panel edges
   * - ``top_yuv420``, ``top_yuv420_sited``
     - YUV 4:2:0 of odd width and height over an RGBA8 layer, both
       matrices and sitings, frames against the floating-point model too
   * - ``top_yuv420_odd_edge``, ``top_yuv420_odd_edge_sited``
     - a 45 x 37 YUV layer magnified four times at its right edge, with
       the last chroma column and luma column set apart from their
       neighbours, centred and co-sited chroma, the samples that weigh the
       last chroma column and clamp the tap beyond it counted with the model
   * - ``top_latency_wb``
     - the frames of ``top_latency`` with a best-effort context writing
       back eye 0 from a ring of 31 jobs, worst first-pixel latency of the
       warm eye over every slice, writeback reads or writes between every
       two slice starts, the ring not empty at the end, and the image
       against the model
   * - ``top_latency_pose``
     - worst first-pixel latency over every warm slice of both eyes with a
       new pose before each slice boundary
   * - ``top_latency_pose_mesh``
     - the same with both layers in mesh mode on the reference barrel mesh,
       so each slice reads its own mesh rows while it is timed
   * - ``top_t1_shortfall``
     - the load of ``top_target1_short`` with read data limited to 90% of
       the rate it needs, filled beats of the next frame against twice the
       shortfall (see below)
   * - ``top_target1_short``, ``make target1``
     - target 1 at the reference load (see below): underrun beats and
       released pixels per frame and per slice, smallest lead, bandwidth before overfetch and as read,
       lookup limiters, fills in flight and fill latency (``make target1``
       at 2160 x 2160 over 64 slices)
   * - ``top_target1_short_light``
     - the run of ``top_target1_short`` with both layers magnified 1.3
       times, about half the reference load
   * - ``top_be_shares``, ``top_be_shares_slow_writes``, ``top_be_decerr``,
       ``top_be_thrash``
     - target 4 with the display running: shares at weights 1:2:4 over
       200,000 cycles, and the others' write bursts with and without a
       DECERR context or a context thrashing at 8x minification
   * - ``top_lead_floor``, ``top_lead_floor_limited``
     - a context limited to 2000 (or 200) bytes per microsecond owning a
       full-panel RGB10A2 layer over the base layer of a context with
       ``OUT_CAP`` and ``MSHR_CAP`` of 64. Each pixel shows the texels or
       the fill colours of the two contexts, found by a search over the
       owners, and after the cold frame a context's fill colour may appear
       only if the cache flagged that context limited while the eye was
       below the lead floor. No underrun after the cold frame, each frame
       after the cold one ending within two panel periods (66 lines of
       1,667 cycles) of the frame before, and at 200 bytes per microsecond
       the limited context's fill colour after the cold frame
   * - ``top_lead_floor_reset_base``
     - the run of ``top_lead_floor_limited`` with the base layer's context
       left at its reset ``C_RATE`` and ``C_CAP``, so it is never over its
       own limits. The same checks apply, and after the cold frame no pixel
       may show the base context's fill colour (reported under ``release``)
   * - ``top_floor_beside``, ``top_floor_beside_yuv``,
       ``top_floor_beside_cap``
     - a real-time context held by a bucket of 10 bytes per microsecond,
       or by an ``OUT_CAP`` of 2 with no bucket, owns an RGBA8 (or YUV)
       layer minified 3 times over the middle of each eye, above the
       one-to-one base layer of a real-time context at its reset caps. In
       the three frames from the cold start neither output may send an
       underrun beat, and every pixel must equal the model with the held
       context's layer textured or in its fill colour. The bucket-held
       context must read at least half of what its bucket allows. The
       cap-held context must have 2 reads outstanding in at least half of
       the cycles and show its fill colour in some pixel. Each frame is
       checked as soon as both outputs have sent it, and it must be held
       whole by the sink
   * - ``top_stall_be_pins``, ``top_stall_rt_compare``,
       ``top_stall_rt_compare_caps``
     - best-effort contexts on shared two-way masks, or way masks of
       real-time and best-effort contexts that overlap, with writeback jobs
       at 1/4 and 1/8 beside display layers: frames keep coming, every job
       completes, and every writeback image equals the model exactly. A
       pixel that shows a layer in its owner's fill colour is reported under
       ``wb_fill``
   * - ``top_stall_be_display_ways``
     - ctx 4 alone on ways 0xC0 beside display ctx 0 on 0xF3, then ctx 4 on
       0xC0 and ctx 5 on 0x30 beside ctx 0 on every way, with three layers
       an eye and RGB10A2 jobs at 1/4 and 1/8: every job completes with the
       model's image and frames keep coming, underrun allowed
   * - ``top_stall_slow_ctx``
     - six real-time contexts with three layers an eye, and the reads of
       context 5 (eye 1) held or answered 2,200 to 2,800 cycles late from
       the end of frame 0: output 0 sends frames 1 to 3 with no underrun
       beat and every pixel equal to the model
   * - ``top_frame_end_fill``
     - a 256 x 32 eye whose only layer belongs to a context with an MSHR
       cap of 4 and minifies by two, so the eye stays below the lead floor.
       Every pixel must equal the model, a beat of the underrun colour or
       the model with the context's layer in its fill colour, and the fill
       colour must appear on the last line, which the scheduler never skips
   * - ``top_weak_wb_latency``
     - the shares of ``top_be_shares`` with every write response 400
       cycles late
   * - ``top_mesh_two_layers``, ``top_mesh_ca``, ``top_mesh_plain``,
       ``top_mesh_border``, ``top_mesh_offpanel``, ``top_mesh_wrap``,
       ``top_mesh_rebind``, ``top_mesh_writeback``
     - mesh mode beside homography, chromatic offsets, vertices outside
       the source, off-panel mesh layers, address wrap, mesh turned on,
       moved and off at frame boundaries, writeback of a mesh layer
   * - ``top_mesh_slverr``, ``top_mesh_decerr``
     - a failed mesh read faults the layer's owner only. In issue order,
       slice 0 equals the running model and slice 3 the halted one, and
       in between the fill colour starts at one quad and holds
   * - ``top_mesh_rate``, ``top_mesh_bytes_0deg``, ``top_mesh_bytes_10deg``
     - both outputs at one beat per clock in mesh and homography mode,
       read bytes per output pixel in mesh mode
   * - ``top_mesh_cache_rate``
     - slots per clock taken at the texel cache input in mesh and
       homography mode over warm frames, whenever a slot is offered and the
       cache output is ready (bound 0.95)
   * - ``top_target1_mesh_short``, ``make target1_mesh``
     - target 1 at the reference load with the base layer of each eye in
       mesh mode (``make target1_mesh`` at 2160 x 2160 over 64 slices)
   * - ``model_vs_float_mesh``
     - target 3 on a barrel mesh with lateral colour and a random smooth
       mesh
   * - ``top_mesh_float``, ``top_mesh_ca_float``
     - target 3 on design frames of the reference barrel mesh and of a mesh
       with per-channel offsets, after a bit-exact check against the model
   * - ``top_warp_mode_commit``
     - a layer switched between mesh and homography mode eight times, with
       a new pose and rectangle each time, the binding commit and then the
       pose commit requested at sink line 4, 20, 36 or 52 in each direction,
       so that requests land both in the slice before the frame commit point
       and in the slice after it, ``STATUS.BIND_PENDING0`` set after the
       binding commit request, the frame of the requests wholly in the old
       mode, and the new mode wholly from the frame after the bit falls,
       each frame against the model
   * - ``top_mesh_be_slow``
     - both eyes in mesh mode beside a best-effort context limited to 400
       bytes/us that writes back eye 0, so each tile fetches its vertices at
       that rate, no underrun beat after the cold frame, every frame of both
       eyes and the written image against the model
   * - ``top_weak_bresp_hold``
     - three best-effort writeback contexts beside both displays, one of
       them with every write response held for four times its watchdog
       (see the bounds below)
   * - ``top_wb_hold_release``
     - the same three contexts with the held one's watchdog off and its
       responses released after the window, so its job completes
   * - ``top_weak_wq_share``
     - a writeback context whose write responses return 12,000 cycles
       late beside another writeback context
   * - ``top_weak_be_lock``
     - a best-effort context limited to 64 bytes/us that writes back a
       layer minified 2x at 1/8 scale, so its quads need several lookup
       passes, beside both displays and another writeback context
   * - ``top_weak_mesh_owner``
     - a mesh-mode slot handed to another context in the middle of a
       frame, four times at different lines, with the new owner binding its
       own texture and mesh at once
   * - ``top_weak_be_park``
     - a best-effort context with a bucket of 64 bytes per microsecond
       writing back a layer minified 8x, so its quads need two passes and
       park, beside both displays
   * - ``top_weak_be_partial_bucket``,
       ``top_weak_be_partial_noreply``
     - a best-effort writeback context alone and then beside another on
       the same two ways, whose 1/8-scale quads need several lookup passes
       and wait on a bucket of 3 bytes/us or on texel reads that are never
       answered (see below)
   * - ``top_iso_mshr_reserve``, ``top_iso_id_share``,
       ``top_iso_many_misses``, ``top_iso_reset_staged``,
       ``top_iso_held_capture``
     - limited contexts beside an unlimited one on the shared MSHRs, a
       context beside idle real-time contexts on the lendable IDs, passes
       of more than eight misses, a context reset with a row pair partly
       staged, binding commits beside a held writeback job (see below)

   * - ``top_group_width48``, ``top_group_width64``,
       ``top_group_width80``
     - panels 48, 64 and 80 pixels wide with homography-only, mesh-mode
       and YUV layers that reach the right edge (see below)
   * - ``top_group_mix``
     - a YUV, a mesh-mode and a homography-only layer over the same pixels
       of one eye
   * - ``top_group_rects``
     - rectangles that start and end at every column of a group of six, on
       both layers of two-layer eyes, with odd and even start rows
   * - ``top_group_sbs``
     - side-by-side layout with the layers of ``top_group_mix`` on eye 0
       and two layers of odd rectangles on eye 1
   * - ``top_group_wb``
     - writeback at every scale in RGBA8 and RGB10A2 of an eye 80 pixels
       wide with YUV, mesh-mode and homography-only layers
   * - ``top_start_underrun``
     - underrun beats of every frame from a cold start (see below)
   * - ``top_random_seed1`` to ``top_random_seed3``
     - random panels, layouts, layers, formats, meshes, poses, rectangles,
       sharpen, pose commits near slice starts and writeback jobs, every
       display pixel against the model (see below)
   * - ``top_random_iso_seed1`` to ``top_random_iso_seed3``
     - the scenes of ``top_random`` with protected layers, secure and
       non-secure displays and jobs, a context whose surfaces answer
       DECERR, H2 writes up to the slice start that takes a pose commit, a
       binding commit with its pose, and underrun beats against the load
       budgets (see below)
   * - ``top_wb_capture_held``
     - two jobs of eye 0 with withheld write responses hold both capture
       banks, a job of a third capture does not start until the job
       watchdog stops one of them, then renders its own scene (see below)
   * - ``top_tvalid_ctrl_stop``, ``top_tvalid_first_beat``,
       ``top_tvalid_first_beat_sbs``
     - a beat that output 0 shows while its sink is not ready must stay
       shown, unchanged, until the sink takes it: a fill beat at a line
       start in the horizontal blank with ``CTRL`` then written to 0 (taken
       within 400 cycles), a frame's first beat in the vertical blank with
       ``LEAD_TARGET`` then raised from 2 to 6 (taken within 4,000 cycles,
       and the frame equals the model), and a frame's first beat while
       both sinks are in their vertical blank and output 1 shows none, with
       the side-by-side layout then set. In the last test eye 1's context
       has an ``MSHR_CAP`` of 64, so the lead floor releases its passes and
       eye 0's first lines reach output 0 in the blank. When the test finds
       no such cycle in four frames, it reports the case under
       ``case_not_reached``

In ``top_skip_sharpen`` eye 0 reads a layer that does not fit in its two
ways, and both eyes sharpen with the kernel -1, -2, -1 / -2, 16, -2 /
-1, -2, -1 at a shift of 2. Eye 0's reads are held for 16 line times from
line 20 of frame 2. The skipped row pairs are taken from the frame as the
row pairs whose two lines are wholly underrun fill. Every other row must
then equal the model with those row pairs skipped, in which the row above
a skipped row pair replicates itself as its lower edge and the row below
replicates itself as its upper edge. The first row sent after the stall
may instead follow a row pair that was issued before the stall and arrived
late, which the test reports. The test fails on fill in the frame's first
row pair, on a partly filled row that starts more than one line time after
the reads are released, on any fill in a row that starts more than 2 + k
line times after the release (k slice starts passed during the stall), on
a difference in the next frame of eye 0 or in eye 1, and on fill in the
next frame of either eye. Fill in eye 1's stalled frame is reported under
``underrun``. When no row pair is skipped, the test fails unless the lead
floor released slots of the stalled frame, and then it reports the
unreached case under ``case_not_reached``, as it does when no sent row
shows a replicated edge.

In ``top_iso_hung_read`` the reads of texel rows 40 and 41, columns 32
to 47, of context 0's layer on eye 0 are held for the whole run, and
every context has a watchdog of 1,000 microseconds at ``CYCLES_PER_US``
of 100 and its interrupts enabled. After frame 0, best-effort context 2 writes back eye 1, whose
layer belongs to context 1. Its job must complete with the model's image
and every read of context 2 must carry ID 2, with none before the job.
Context 0 must then halt with fault code 6, contexts 1 and 2 must not
fault, eye 0 must show context 0's fill colour two frames later, and eye
1 must equal the model throughout.

Unless a test says otherwise, the top-level mesh tests use the reference
barrel mesh. Vertex (i, j) is placed at c + o (1 + 0.12 r\ :sup:`2`) s,
where c is the panel centre, o = (16 i, 16 j) - c, r\ :sup:`2` =
\|o\|\ :sup:`2` / (width / 2)\ :sup:`2`, and the channel scale s is 1.02,
1.0 and 0.98 for red, green and blue.

Released slots
~~~~~~~~~~~~~~

The texel cache can complete a slot as fill with its ``released`` bit set,
and the filter then shows that layer in its owner's fill colour over the
slot's pixels. Every top-level testbench records each such slot at the
cache's output port toward the filter, with its eye, layer, position,
quads and contexts. A display slot is tied to the frame of its output by
counting the frames that the eye starts at that port since reset. When a
test compares a display frame, the model shows the recorded layers in
their owners' fill colours before the sharpen, so the comparison stays
bit-exact. A slot whose pixels arrive after the output has sent them as
fill changes nothing in the frame, and a halted context's layer already
shows its fill colour in the model.

Each record is checked against the release rule as it is made, and a
release that breaks it fails the test:

.. list-table::
   :header-rows: 1

   * - Slot
     - Allowed when
   * - display
     - the owner has a programmed limit (a non-zero ``RATE``, ``OUT_CAP``
       below 255 or ``MSHR_CAP`` below 128), or is halted or resetting
   * - best-effort
     - the job's context or the layer's owner is halted or resetting

A context counts as halted or resetting while the cache's
``i_ctx_halted`` or ``i_ctx_clear`` input is high for it, or was within
the last 16 cycles, and only when the test has given it a cause to stop: a
read answered with an error, a watchdog, a descriptor ring or a context
reset. The test log ends with the released slots of each context.

Accuracy against the floating-point model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Target 3 is checked by ``dv/model/slr_float_model.py`` on every frame that a
test dumps for it (``model_vs_float``, ``model_vs_float_mix``,
``model_vs_float_mesh``, ``top_mesh_float``,
``top_mesh_ca_float``, ``top_yuv420`` and ``top_yuv420_sited``). Each
channel must be within 1 LSB of the floating-point model on at least 99.5%
of the in-bounds pixels and within 4 LSB on all of them.

A pixel is in bounds when, in the floating-point model, the bilinear taps
of every channel of every layer that covers it lie inside that layer. A
sample at texel coordinates (u, v) has its taps inside a plane of w x h
samples when 0.5 <= u <= w - 0.5 and 0.5 <= v <= h - 0.5. A YUV sample
must meet this in the luma plane and, at its chroma position, in the
chroma plane. A sample whose W is not above the threshold by at least
10\ :sup:`-4` has no taps, so its pixel is not in bounds. A layer whose
owner is halted reads no texel and does not take a pixel out of bounds.
With sharpen enabled, every pixel of the 3x3 window must be in bounds.

The script prints each channel's share and largest error, then the worst
misses beyond 1 LSB. For each, it gives the sample position in panel pixels
and the texel coordinates of every covering layer in the floating-point
model and in the specified integer arithmetic, the taps of the
floating-point sample and whether they all lie inside the layer.

.. list-table:: Results on the design frames
   :header-rows: 1

   * - Test
     - In bounds
     - Red
     - Green
     - Blue
   * - ``top_mesh_float``
     - 4024 of 4096
     - 100.00%, 0.54 LSB
     - 100.00%, 0.54 LSB
     - 99.95%, 1.02 LSB
   * - ``top_mesh_ca_float``
     - 4096 of 4096
     - 100.00%, 0.54 LSB
     - 100.00%, 0.54 LSB
     - 99.98%, 1.07 LSB

Both design frames equal the bit-exact model at 0 LSB. The blue channel of
the test texture steps by 768 LSB between neighbouring texels, so a
position error of 1/1024 texel costs 0.75 LSB. Positions keep 12 fraction
bits and u, v are rounded to nearest, which keeps blue within 1 LSB on all
but a few pixels.

Target 1 runs
~~~~~~~~~~~~~

Each eye of a target 1 run has an RGB10A2 eye buffer in layer 0, owned by
context 0, under an RGBA8 quad in layer 1, owned by context 1. The quad
covers the middle half of the panel in each direction, which is a quarter
of its area. Before every slice boundary the testbench writes a new pose
for both layers of each eye. The rotation sweeps from -10 to +10 degrees
and back over 64 slices, and eye 1 is 16 slices ahead of eye 0 in the
sweep. Both sinks drain at the line time of a 2,250-line raster at 120 Hz
(1,667 cycles), and every read returns after 150 to 400 cycles. Writeback
contexts 4, 5 and 6 (weights 1, 2 and 4) each have a ring of 12
full-scale jobs of alternate eyes, so their jobs are active throughout
the window. ``make target1_mesh`` and ``top_target1_mesh_short`` put
layer 0 in mesh mode with the reference barrel mesh and leave the quad
homography-only.

You can change the panel size, the number of measured slices, the number
of jobs per writeback ring and the caps of the display contexts with
``+T1_WIDTH``, ``+T1_HEIGHT``, ``+T1_SLICES``, ``+T1_JOBS``,
``+T1_OUT_CAP`` and ``+T1_MSHR_CAP`` (context 0), and
``+T1_QUAD_OUT_CAP`` and ``+T1_QUAD_MSHR_CAP`` (context 1).

Load
^^^^

The reference load is the figure of the requirements, about 7 GB/s of
unique texel bytes before overfetch over the frame. Both formats take 4
bytes per texel, and the rates below are for two 2160 x 2160 panels at
120 Hz.

.. list-table::
   :header-rows: 1

   * - Case
     - Eye buffer
     - Quad
     - Bytes per output pixel before overfetch
     - Rate before overfetch
   * - reference (``top_target1_short``, ``top_target1_mesh_short``,
       ``make target1``, ``make target1_mesh``)
     - 2880 x 2880, 1.3 texels per output pixel (step 1.140 texels)
     - 1088 x 1088, 1.0 texel per output pixel
     - 6.20
     - 6.94 GB/s
   * - light (``top_target1_short_light``)
     - 2176 x 2176 magnified 1.3 times, 0.59 texels per output pixel
     - 832 x 832 magnified 1.3 times
     - 2.96
     - 3.31 GB/s

The testbench also counts the texels and the 64-byte lines that the
bilinear taps of the measured rows touch, with the pose of each slice, and
prints them beside the bytes read. Each is counted once per slice and
again once per frame. The first count is the load before overfetch. The
second is smaller, because neighbouring slices at different angles sample
some texels twice.

Contexts
^^^^^^^^

Every target 1 run, and ``top_t1_shortfall``, opens its contexts in the
reference configuration of the specification (Contexts, Reference
configuration), with the three writeback contexts' jobs active through
the window. The cap plusargs above replace only the caps they name.

Measured frame and slices
^^^^^^^^^^^^^^^^^^^^^^^^^

The runs measure frame 1, the second frame after the enable. Frame 0 is
left out, because the engine starts it with an empty cache. ``make
target1`` and ``make target1_mesh`` measure slices 0 to 63 of frame 1 of
each eye on 2160 x 2160 panels, and the short runs measure all 8 slices of
frame 1 on 2160 x 128 panels. The window of an eye opens when its sink
starts line 0 of frame 1 and closes when the sink passes the last measured
line. The run fails on any underrun beat in the window of either eye,
on a pixel of the window that differs from the model of its slice's pose,
and when a writeback context writes nothing in the window or runs out of
jobs. A pixel that equals the model with some of the eye's contexts shown
in their fill colours is a released pixel. It comes from a pass released
below the lead floor while its context was held by its own bucket,
``OUT_CAP`` or an ``MSHR_CAP`` below 128, so the display lost it as it
loses an underrun beat. Released pixels are counted apart from
underrun beats, and any released pixel in the window misses target 1
under the tag ``released``, as an underrun beat does under ``underrun``.

The testbench prints the underrun beats and released pixels of the
window, then the fill beats of each frame that the sink still holds (the
last four, the newest in part) and of each measured slice of frame 1. The
released pixels are printed beside them for every frame and slice that
was compared with the model.

Read shortfall
^^^^^^^^^^^^^^

``top_t1_shortfall`` runs the load of ``top_target1_short`` and measures
frame 1 the same way, except that fill and released pixels in that window
are reported and not failed. The read rate that the load needs is then
taken as the bytes read in that window over its cycles. The rate is too small by the bytes of any
row pair that was skipped, in which case the shortfall is larger than the
one printed. From the end of the window the
memory model sends at most 90% of that rate in read data
(``+T1_SHORTFALL`` sets another shortfall), and the testbench prints the
needed rate, the limit, the shortfall it makes and the rate delivered in
frame 2. Frame 2 of both eyes runs at the limit. The test fails when an
eye fills more than twice the shortfall's share of its 138,240 beats of
frame 2 (tag ``underrun``), when its filled beats and its beats with a
released pixel together exceed that bound (tag ``released``), on a pixel
of frame 2 that is neither fill nor released and differs from the model
of its slice's pose, and when a writeback context runs out of jobs. Note
that the first lines of frame 2 were read before the limit took effect.

Limiter counters
^^^^^^^^^^^^^^^^

The testbench counts the cycles of two regions. A cycle is in the
measured rows when the last display slot of either eye that entered the
texel cache lies in the measured rows of frame 1, and in the quad rows
when that row is also between H/4 and 3H/4 - 1 (32 to 95 in the short
runs). Each cycle of the lookup's compare stage is counted once, under
the first of these that holds:

.. list-table::
   :header-rows: 1

   * - Count
     - Condition
   * - finished (display or writeback)
     - the pass in the stage finishes
   * - parked
     - a writeback pass leaves for its retry buffer
   * - no pass
     - the stage is empty
   * - retry buffer full
     - the stage is empty and the waiting pass is held by its context's
       full retry buffer
   * - behind retry
     - a writeback pass waits behind its context's retry buffer
   * - output
     - the pass's reorder queue is full while the filter holds the cache
       output
   * - queue
     - the pass's reorder queue is full otherwise, its heads waiting on
       fills
   * - set without a free way
     - a missing line's set has no unpinned, settled way in the owner's
       mask
   * - MSHR cap
     - the ready misses exceed the context's MSHR room
   * - MSHR full
     - the ready misses exceed the free MSHRs offered
   * - other
     - none of the above

In MSHR stalls the testbench also records what holds the head read of
the pass's context at the read master: the bucket, the outstanding cap,
the ID list, AR backpressure or arbitration, or no read queued. For each
open context it counts the same reasons over every cycle with a read at
the head of its queue. It prints the slots per clock at the cache input
and the quads per clock at its output, the mean and largest number of
busy MSHRs, by class and by context, and of read bursts in flight. The
effective fill latency runs from a line's MSHR allocation to the line
turning valid, for fills allocated in the region, and the read burst
latency from the AR handshake to the last R beat. Both are given as mean
and 99th percentile, in bins of one cycle with 4,095 cycles and more in
the last. None of these figures has a bound.

Best-effort shares and offenders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_be_shares``, ``top_be_decerr`` and ``top_be_thrash`` measure target 4
on 128 x 128 panels with both sinks draining at 120 Hz and a base layer of
context 0 on each eye. Best-effort contexts 4, 5 and 6 at weights 1, 2 and
4 write full-scale RGBA8 jobs of alternate eyes from rings stocked with 48
jobs. After one cold frame, the testbench counts each context's write
bursts at the memory model's write address channel over a window of
200,000 cycles. The offender is context 3, which owns layer 1 of eye 1.
In both runs of ``top_be_decerr`` and ``top_be_thrash`` the jobs are of
eye 0 only. The reads of a writeback job belong to the job's context, so a
job of eye 1 would read the offender's layer itself, take the DECERR and
halt, or thrash in its own ways.

.. list-table::
   :header-rows: 1

   * - Test
     - Offender
     - Measure and bound
   * - ``top_be_shares``
     - none
     - each context's share of the bursts within 5% of 1/7, 2/7 and 4/7
       (relative to that share), and no underrun beat in the window
   * - ``top_be_shares_slow_writes``
     - every write response 400 cycles late
     - as ``top_be_shares``
   * - ``top_be_decerr``
     - a 64 x 64 layer in the rectangle (32, 32) to (96, 96) whose every
       address answers DECERR, reset by the testbench whenever it halts
     - two runs from the same reset state and memory seed, without and
       with the offender. Each context's bursts move by less than 5%
       between the runs, the shares of each run are within 5%, and
       neither run has an underrun beat in the window
   * - ``top_be_thrash``
     - a 512 x 512 layer minified 8x into the rectangle (48, 48) to
       (80, 80), with two ways
     - as for ``top_be_decerr``

``top_be_decerr`` and ``top_be_thrash`` also count each best-effort
context's completed jobs (``C_RING_CONS`` at both ends of the window). A
context's count may differ by one job between the runs, because a count of
whole jobs taken at two instants can. The DECERR offender must halt with
fault code 2 every time, and after every reset it must halt again within
one frame time of eye 1 plus 4,000 cycles, including the stretch from its
last reset to the end of the window.

``top_weak_wb_latency`` runs the scenario of ``top_be_shares`` without an
offender and with every write response 1,600 cycles after its burst. In the
scenario as it stands the texel reads bound the writeback rate, so the
test gives the best-effort contexts four ways and caps of 32 and the reads
60 to 120 cycles of latency. Context 6 then writes about 3.2 bytes per
cycle, under the 10 bytes per cycle that its write cap of 64 bursts carries
at 400 cycles, so the latency is chosen where the cap carries 2.56. It
checks the shares, within 5% of 1/7, 2/7 and 4/7, and that context 6 has
64 write responses owed at some time, or the write cap was not in play. Underruns in that run are reported and are
checked by ``top_be_shares``.

A run cannot pass without load. Each best-effort context must still be
running a job at the end of the window, unhalted and with jobs left in its
ring, and each eye must finish a frame after the cold one that equals the
model. The offender must read in every frame of the window: its longest
stretch without a read burst must not exceed one frame time of eye 1 plus
4,000 cycles. The DECERR offender must halt at least once and read only
inside its DECERR range. For the thrashing offender, the testbench counts
the cache lines that one frame of its layer touches, from the bilinear
taps of each pixel, and its read bytes over the window must reach 64 bytes
for each line beyond the 512 lines that its two ways hold, in every frame
of eye 1 that completes in the window but the first.


Contexts beside a slow writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_weak_bresp_hold``, ``top_wb_hold_release``, ``top_weak_wq_share``
and ``top_weak_be_lock`` each run twice on 64 x 64 panels from the same reset state and memory
seed, once with the measured writeback contexts alone and once beside the
slow one, and count the measured contexts' write bursts over a window of
60,000 cycles that starts at the doorbells. Each measured context runs
full-scale jobs of one eye from a stocked ring, and the window ends before
the ring is empty. The slow contexts are:

.. list-table::
   :header-rows: 1

   * - Test
     - Slow context
     - Measured
   * - ``top_weak_bresp_hold``
     - context 4, jobs of eye 0, every write response held through the
       window, ``C_WATCHDOG`` of 30 us
     - contexts 2 (eye 0) and 3 (eye 1)
   * - ``top_wb_hold_release``
     - context 4 as above with no watchdog, its responses released at the
       end of the window
     - contexts 2 (eye 0) and 3 (eye 1)
   * - ``top_weak_wq_share``
     - context 5, jobs of eye 1, write responses 12,000 cycles late, no
       watchdog
     - context 6 (eye 0)
   * - ``top_weak_be_lock``
     - context 5, 1/8-scale jobs of eye 1, whose layer is minified 2x,
       ``RATE`` 64 bytes/us and ``DEPTH`` 128
     - context 6 (eye 0)

Each test fails when a measured context's bursts move by 5% or more, when
either run has an underrun beat in the window, when a measured context
faults or completes no job, or when its image or the last display frame
differs from the model. ``top_weak_bresp_hold`` also expects context 4 to
halt with fault code 7 (job watchdog), address 0 and ``RING_CONS`` at 0,
and to issue no write address after its fault interrupt. In both held
cases context 4 must issue exactly 64 write bursts in the window, its
write cap, and have 64 responses outstanding at most. In
``top_wb_hold_release`` context 4 must read as open and running with no
fault and ``RING_CONS`` at 0 at the end of the window. Once its responses
are released it must complete a job within 120,000 cycles, its image must
equal the model, and the displays must not underrun meanwhile. In
``top_weak_wq_share`` the slow context must have between 2 and 64
responses outstanding at its most. In
``top_weak_be_lock`` a testbench estimate of the lookup passes (one line
per bank per pass, from the taps of each quad) must find quads of two
passes or more, and context 5 must stay within its bucket.

``top_weak_mesh_owner`` classifies each quad of the frame in which the
owner changes as the old binding, the cleared slot, either or neither. It
fails on a quad of neither, on a quad of the old binding after a cleared
one in raster order, when no trial splits its frame, and when a later
frame is neither wholly cleared nor wholly the new binding, shows the
cleared slot after the new binding, or has a pixel that equals the new
binding drawn with the old owner's mesh.

``top_weak_be_park`` runs twice from the same reset state, without and
with the throttled context 5 (bucket 64 bytes/us, depth 64), and counts
the cycles in which a real-time slot is offered at the texel cache input
and refused. Retries take at most one compare cycle in eight, so the
fraction refused with context 5 may exceed the fraction without it by at
most 0.125. The test also fails on an underrun beat in either window of
60,000 cycles, on a frame of either eye that differs from the model, when
no quad of context 5 needs two passes, and when context 5 reads nothing
or more than its bucket allows.

``top_weak_be_partial_bucket`` and ``top_weak_be_partial_noreply`` check
that a best-effort context whose group waits on its own reads does not hold
another best-effort context on a shared way. Both run one scene on 64 x 64
panels, with read latencies of 100 to 300 cycles and sinks with a
horizontal blank of 200 cycles and a vertical blank of 500. Eye 0 shows the
two layers of context 0, and eye 1 the layer of context 1 minified 2x.
Contexts 5 and 6 are best-effort contexts of weight 1 on ``WAY_MASK`` 0xC0
with caps of 16. Context 6 writes back eye 0 at full scale, first alone and
then beside context 5, which writes back eye 1 at 1/8 scale. Each keeps
four jobs waiting in its ring, each job to a destination of its own. In
``top_weak_be_partial_bucket`` context 5 has ``RATE`` 3 bytes/us and
``DEPTH`` 84. In ``top_weak_be_partial_noreply`` it has no bucket and no
watchdog, and the memory model holds every read of its stream ID in the
texture of eye 1 from its first read on.

Each phase counts the write bursts of context 6 over 60,000 cycles after a
warm-up of 20,000, and its longest stretch without a burst, which runs to
the ends of the window. A test fails in any of these cases:

* the bursts of context 6 move by 5% or more between the phases;
* its longest stretch beside context 5 exceeds twice the one alone plus
  the 1024 cycles for which a context may keep the writeback turn before
  it is passed over;
* an underrun beat falls in the window alone or after the doorbell of
  context 5;
* a display frame or the image of a completed job differs from the model;
* context 6 halts or completes no job;
* no quad of context 5 needs two passes;
* context 5 reads nothing or more than its bucket allows
  (``top_weak_be_partial_bucket``), or issues no texel read or has one
  answered (``top_weak_be_partial_noreply``).


Groups of six columns
~~~~~~~~~~~~~~~~~~~~~

The walker may sample a homography-only layer in groups of 6 x 2 pixels
(three quads) per slot, a mesh-mode layer one quad per slot and a YUV
layer one slot per plane. The pixels at the ports do not depend on the
grouping, so the ``top_group_*`` tests compare every pixel of the display
outputs, and of each writeback image in ``top_group_wb``, with the
bit-exact model at 0 LSB, with the three scoreboards running. Unless the
table says otherwise, every frame is compared, including the cold one, in
which fill beats are skipped. A frame after the cold one must not contain
an underrun beat. The sinks drain at the pixel rate of a 2250 x 2250
raster at 60 Hz, and at 120 Hz in ``top_group_rects``.

.. list-table::
   :header-rows: 1

   * - Test
     - Panel
     - Layers and rectangles
   * - ``top_group_width48``, ``top_group_width64``,
       ``top_group_width80``
     - 48, 64 or 80 x 48 pixels (widths of 0, 4 and 2 modulo 6), two
       panels
     - eye 0: a full-panel RGBA8 layer, an RGB10A2 layer from (13, 7) to
       the right edge, and an RGBA8 layer from the last five columns to
       x1 = 4095. Eye 1: a full-panel mesh-mode layer, a YUV layer over the
       last 23 columns and a translucent RGBA8 layer from (1, 1) to the
       right edge
   * - ``top_group_mix``
     - 80 x 64, eye 0 only
     - YUV (layer 0), translucent mesh-mode RGBA8 (layer 1) and
       translucent homography-only RGB10A2 (layer 2), all in the rectangle
       (5, 3) to (75, 61)
   * - ``top_group_rects``
     - 64 x 48, two panels
     - nine rounds of four rectangles, one on each layer of each eye, so
       that the 36 pairs of x0 mod 6 and x1 mod 6 each occur once and half
       the start columns are odd. Layer 0 runs from 6 + i to 54 + j and
       layer 1 from 18 + i to 36 + j. Start rows 3 to 16 differ in parity
       between the eyes in every round. Only the second frame after each
       commit is compared.
   * - ``top_group_sbs``
     - 80 x 48 per eye, side by side
     - eye 0 as ``top_group_mix`` in (5, 3) to (75, 45), with co-sited
       chroma. Eye 1 has an opaque layer in (7, 5) to (71, 43) and a
       translucent layer in (20, 9) to (80, 48)
   * - ``top_group_wb``
     - 80 x 80, eye 0 only
     - the layers of ``top_group_mix`` in (9, 7) to (71, 61) and a
       protected band of a secure context from (31, 0) to (80, 13), black
       on the display and in the images. Eight jobs of a non-secure
       best-effort context write scales 1 to 1/8 in both formats, at
       images 80, 40, 20 and 10 pixels wide, so no scale below 1 gives a
       width that is a multiple of 6 or 16. Each image and its guard words
       are compared with the model, and the display after the jobs.

The specification allows only panel widths that are multiples of 16, so
these three widths replace the widths that are not multiples of 16 once
planned for the right-edge cases. At scale 1 a writeback image is as wide
as the panel and therefore always a multiple of 16.

Start-up underruns
~~~~~~~~~~~~~~~~~~

After ``CTRL.ENGINE_EN`` is set, a frame whose scan began before the
enable may be filled. Every frame whose scan starts after the enable must
contain no underrun beat at a load that the engine sustains, and the cold
first frame is no exception.

``top_start_underrun`` runs the display of ``top_be_shares`` without
best-effort work: 128 x 128 panels, one RGBA8 layer of 160 x 160 texels
per eye from context 0, rotated by 5 degrees on eye 0 and -5 degrees on
eye 1, and sinks that drain 173 beats per 256 cycles with a horizontal
blank of 192 cycles and a vertical blank of 576. Context 0 keeps the
reset values of ``C_CAP``, as a context opened by the driver does. The engine is enabled
after the setup is written, and four frames of each output are recorded.
The testbench takes the cycle of each frame's first beat at the port and
counts the fill beats of each frame, and it prints both per frame. The
sink waits for the first beat of a frame, so every frame in this test
starts after the enable. The test fails on any fill beat in such a
frame, and on any frame that differs from the model outside its fill
beats.

With ``+FRAME_DIAG`` the top-level testbench prints, as each frame of
output 0 ends, the reads of the frame, the cycles in which context 0's
head read waits on ``OUT_CAP``, its bucket or the IDs, the cycles at
``MSHR_CAP``, the fill latency from MSHR to valid line (mean and 99th
percentile), the row pairs skipped or issued behind the sink, and the
cycles in which the slot path is idle while an eye is below the lead
floor.

Random frames
~~~~~~~~~~~~~

``top_random`` draws its scenes from a seed given as ``+SEED``, runs them
through the real registers and compares every display pixel of every
frame with the bit-exact model at 0 LSB, with the three scoreboards
running. ``dv/tests.list`` runs it at seeds 1, 2 and 3
(``top_random_seed1`` to ``top_random_seed3``). The draws come from the
testbench's own generator, so a seed replays the same run, and ``+EPISODES``
sets the number of episodes (8 by default).

Each episode starts with a block reset together with the memory model and
draws the following:

.. list-table::
   :header-rows: 1

   * - Item
     - Drawn from
   * - Panel
     - width 32 to 96 and height 32 to 80 in steps of 16, two panels or
       side by side (30%), both eyes or one in the two-panel layout
   * - Colours
     - background of each eye, underrun colour, fill colour of each
       context, border colour of each layer (any alpha)
   * - Contexts
     - one to three real-time contexts, each with two, four or eight
       ways, an outstanding cap of 32 to 64 and secure or non-secure
       protection, and a best-effort writeback context in half of the
       episodes
   * - Layers
     - one to four per shown eye, each RGBA8, RGB10A2 or YUV 4:2:0 with a
       BT.601 or BT.709 matrix and random siting, 16 texels up to 1.5 times the panel in
       each direction, odd sizes included, noise texels, mesh mode on a
       barrel mesh with lateral colour in 25% and disabled in 10%
   * - Poses
     - rotation within 10 degrees, 1/2 to 2 texels per pixel, a
       perspective row in 30%, and a rectangle that is the panel, inside
       it, past its right or bottom edge up to 4095, wholly off it, or
       empty
   * - Sharpen
     - on or off per eye, with the default, strong, extreme or a random
       kernel and a shift of 0 to 15

Memory reads return after 150 to 400 cycles, reordered across IDs, with
0% to 20% backpressure drawn for each AXI channel, and the sinks drain at the pixel rate of a 2250 x 2250 raster at 120 Hz. Frame 0 is
compared with pose set A. During frame 1 a new pose set B is written for
some layers of one or both eyes, and the pose commit is written a few lines
before the sink reaches a slice start, where the scheduler issues that
slice. Frames 1 and 2 must then show set A up to one slice start and set B
from it on, sharpened across the seam, and every later frame shows set B.
The testbench polls ``POSE_COMMIT`` until the bit of each committed eye
falls. By then the slice that took the commit has started, so its first
line may lie at most the six lines of the largest lead, plus two lines
for the output latency, beyond the lines the sink has sent.
In half of the episodes a writeback job of a random eye, scale and format
is then submitted, and its image and guard words are compared with the
model while the display frames go on being checked. One more frame
follows the job.

The underrun beats of every frame are printed. A beat of two pixels in
the underrun colour is fill and is not compared, and the rest of the
frame is. With sharpen on, the lines on either side of a skipped row pair
are sharpened as edges, and the testbench cannot tell a skipped row pair
from one that was sent late, so with sharpen on the lines on either side
of a row pair sent wholly as fill are not compared either. The test does not fail
on underrun beats, because it cannot tell whether a drawn load is one
that the engine sustains. A failure prints the seed, episode, frame, eye,
pixel, expected and seen values.

Panel size, bindings and sharpen change only across a block reset. A
binding commit or a sharpen write while the engine runs is taken at a
frame start that the ports do not show, and the test does not draw them.

Random isolation frames
~~~~~~~~~~~~~~~~~~~~~~~

``top_random_iso`` draws its panels, layers, poses and sharpen as
``top_random`` does, with its own generator, four episodes by default and
``+SEED`` and ``+EPISODES`` as there. Each context is secure in 40% of the
episodes, and a layer of a secure owner sets ``PROTECT`` in half of the
draws. ``DISP_SECURE`` is set in 40% of the episodes, and the writeback
context is secure in 40%. Every frame is compared with the model at
0 LSB after sharpen, with protected pixels black unless the display is
secure. Every frame that the sinks send is checked or, where the
specification leaves it open, counted, and the episode fails on a frame
that was not. The read scoreboard runs in every episode and the test fails
when it saw no read. A read must carry the stream ID and protection of a
context that owns the surface, within that context's outstanding cap. For
a non-secure job, the surfaces of protected layers are not owned by the job's
context, so a read of them by the job fails.

In 40% of the episodes every surface of one context answers DECERR from
the start. Frames 0 and 1 are only counted, because the halt lands in
the cold frame. The testbench then reads the context's status. A context
that has read must be halted with fault code 2 and an address inside its
surfaces, and from frame 2 on its layers show its fill colour. A context
that has not read is not halted, and its error ranges are removed.

After frame 2 some layers of one or both eyes take new poses, and the pose
commit is written a few lines before a slice start. The testbench then
writes H2 of layer 0 of one eye with a new value and reads
``POSE_COMMIT`` after each write until the bit falls. The slice that takes
the commit sees every write completed before the last read of 1 and none
after the first read of 0. Its pose therefore holds one of two H2 values,
and a write in the last cycle before the slice start is one of them. The
two frames from the request must show the old poses up to one slice start
and one of the two candidates from it on.

In 75% of the episodes one layer is then rebound by its owner, with a new
border colour, a new surface in half of the draws, ``ENABLE`` cleared in
15% and ``PROTECT`` drawn for a secure owner. Its binding commit is
followed by a new pose and a pose commit. When ``STATUS.BIND_PENDINGe``
still reads 1 after the pose commit, both are taken at one frame commit
point, and the three frames from the request must show the old scene up
to a frame start and the new one from it on. Otherwise the three frames
are only counted. A writeback job of a random eye, scale and format then
runs in 60% of the episodes, and its image is compared with the model of
the current scene, with protected pixels black when its context is not
secure.

The underrun beats of every frame are counted. An episode is within the
load budgets when every context that is not halted can fill its layers'
bytes in half of a frame's scan time, the filter can take both eyes'
quads of a row pair in three quarters of two line times, and five line
times cover a fill at 400 cycles plus the 300 cycles from a slice's first
slot to its first pixel. A context's
bytes are twice its layers' covered pixels at the pose's texel density,
at most twice its planes, plus its meshes. It is given the smaller of its
MSHR cap and half its outstanding-read cap in 64-byte fills at 400 cycles
each. A layer takes the three quads of each group that it covers, twice
for YUV. An episode within the budgets fails on any underrun beat, and an
episode above them prints its beats.

Held writeback captures
~~~~~~~~~~~~~~~~~~~~~~~

``top_wb_capture_held`` runs eye 0 at 64 x 64 with two layers. The write
responses of the jobs of contexts 2 and 3 are withheld, and a pose commit
between their starts gives them the two capture banks of eye 0. A job of
context 4 is queued after another pose commit and must make no read and
no write in the next 60,000 cycles. The specification lets it wait until a
job of a held capture completes or stops, so with the responses withheld
and no watchdog it waits indefinitely. The testbench then sets the job
watchdog of context 2 to 20 microseconds. Context 2 must halt with fault
code 7 and keep its ring index, the job of context 4 must complete with
the image of the scene at its start, and once the responses are released
the job of context 3 completes with the image of its own capture. The
display frame after that must equal the model.

Shared MSHRs, read IDs and writeback state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests of ``tb_iso`` run on 64 x 64 or 32 x 32 panels. Where a
context is limited, the testbench follows ``o_ctx_limited`` of the read
master and the display outputs' ``o_lead_low`` inside ``slr_top``, and a pixel
passes when it equals the model with that context shown normally or in
its fill colour.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Fails when
   * - ``top_iso_mshr_reserve``
     - context 0 thrashes a layer of eye 0 in two ways, and contexts 1 to
       3 own layers 1 to 3 in three bands with MSHR caps of 48 and buckets
       of 1 byte/us, so together they could hold all 128 MSHRs
     - output 0 sends an underrun beat after the cold frame, a pixel
       equals neither the model nor a limited context's fill colour, or a
       limited context is flagged limited in less than half the cycles
   * - ``top_iso_id_share``
     - context 0 minifying a layer 4x in two ways at 400 cycles of read
       latency on lines of 287 cycles, once alone and once with four
       real-time contexts open that read nothing
     - alone, context 0 underruns or uses no more than two IDs (the case
       is void), or, beside the idle contexts, context 0 uses no more than
       two IDs, eye 0 is below the lead floor for more than 200 cycles
       while context 0 is never flagged limited, output 0 underruns after
       the cold frame, or a pixel equals neither the model nor context 0's
       fill colour
   * - ``top_iso_many_misses``
     - a mesh layer with channel offsets of 4.5 to 6 pixels under a 4x
       minification, in two ways, then a pose that magnifies a 32 x 32
       texel region, then a context reset
     - no slot touches more than eight banks in its first pass (from the
       model's taps), a frame after the cold one differs from the model,
       the small region puts more than two lines in a set of a bank (from
       the set rule, with the key taken as zero because it only permutes
       the sets), its warm frame reads memory, or the reset does not end
       within 100,000 cycles
   * - ``top_iso_reset_staged``
     - a best-effort job of eye 0 reset at a different point in each of
       six trials, then a job of eye 1 in the same context, rung as soon
       as ``RESET_DONE`` is seen
     - the reset does not end, the new job does not complete, its image
       differs from the model, or a burst is written to the old image
       after ``RESET_DONE``
   * - ``top_iso_held_capture``
     - a best-effort job of eye 0 whose write responses are held, with no
       watchdog, while the owner of layer 0 rebinds it 40 times between
       two buffers
     - a binding commit is still pending 40,000 cycles after its request,
       the frame after a commit differs from the new buffer, or the held
       context no longer reads as running with ``RING_CONS`` at 0

Review cases
~~~~~~~~~~~~

These tests of ``tb_iso`` work the failing cases of the fourth review in
``doc/design_review.rst`` and the cycles that earlier notes named as weak,
on 64-pixel-wide panels. Where a test checks a split, it classifies every
quad of a frame or writeback image as the model's first image, its
second, both or neither, in the order the engine issues quads (row pairs
and groups of three quads for the display, 16 x 16 tiles, row pairs and
groups for writeback). The first image must end at one group, so no quad
of it may follow a quad of the second and no homography group may mix
them.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Fails when
   * - ``top_rev_bind_pose``
     - context 1 swaps the buffer of layer 1 of eye 0 at line 2 of every
       frame with a binding commit, while the pose of layer 0 is committed
       12 lines ahead of each slice; every slice of six frames is matched
       against each pose and buffer it may show
     - a slice shows a pose older than the last one committed before its
       start (target 2), a slice matches no pose or more than one, a frame
       changes buffer inside itself, or the output underruns after the
       cold frame
   * - ``top_rev_be_quad_wait``
     - eye 1's layer is rotated to the first angle at which the model's
       taps give a writeback group at 1/8 scale of two or more passes
       whose last takes eight lines or more; best-effort context 5 writes
       it back through a bucket of 64 bytes/us and 64 bytes of depth
       while both eyes display
     - an output underruns or a frame of either eye differs from the model
       while the job runs, or the job does not complete, with the model's
       image, within its lines at the bucket rate plus 20 us
   * - ``top_rev_wb_owner_mesh``
     - layer 1 of eye 0 is in mesh mode and changes owner while context 5
       writes eye 0 back, 0 to 128 cycles after the 4th to 14th vertex
       response of the job, in six trials; the new owner binds its own
       mesh once the job is done
     - the image does not split once between the old binding and the
       cleared slot at quad granularity, the job does not complete, a
       context faults, the first display frame issued wholly after the
       change differs from the cleared slot or the one after the rebind
       from the new binding, or
       no trial splits an image
   * - ``top_rev_be_overlap``
     - three layers of eye 0 map each writeback pixel at 1/8 scale to one
       line of bank {2, 2}, so a group needs 36 lines of 16 sets and is
       staged; contexts 4 and 5 have the two-way masks 0x30 and 0x60 and
       each write eye 0 back at once
     - either job does not complete with the model's image within every
       line filled one after another at 500 cycles, a context faults, or
       output 0 underruns or differs from the model while they run
   * - ``top_rev_halt_after_read``
     - context 1 owns layer 1 of eye 0 and halts on a descriptor error 0
       to 384 cycles after the 24th read of that layer by context 5's
       writeback job, in six trials from reset, with the ring read at a
       fixed latency of 20 cycles
     - the image does not split once from the texture to context 1's fill
       colour, the job does not complete, context 1 does not record fault
       code 5, context 0 or 5 faults, the display two frames later differs
       from the model with context 1 halted, or no trial splits the image
   * - ``top_rev_owner_change_cycle``
     - slot 1 of a 64 x 32 panel moves from context 1 to context 2 at a
       delay after frame 0 of a run from reset; the delay is bisected to
       the cycle at which the group of quad (32, 16) turns from old to
       cleared, and every delay from four cycles before to four after is
       run
     - frame 1 does not split once between the old binding and the cleared
       slot, a later change leaves fewer quads old, any context faults or
       raises an interrupt, a read carries the wrong context's stream, or
       the sweep never moves the split

Margin, enable and grant cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests cover cases that earlier notes named as weak and had no test.
``top_target1_margin``, ``top_be_shares_mesh`` and ``top_be_weight_drop``
run in ``tb_perf`` and the others in ``tb_iso``. The shares rule is the
one of ``top_be_shares``: each context's share of the write bursts counted
at the memory model's write address channel lies within 5% of its weight's
share, relative to that share. The runs of this scenario (``top_be_shares``,
``top_be_shares_mesh`` and ``top_be_weight_drop``) compare the last frame of
each eye with the model and count its underrun beats and its pixels that
equal a combination of contexts shown in their fill colours apart, failing
on any other pixel that differs. The fill-colour pixels are found by a
search over the owners, not from a record of the released slots, so this
check is weaker than the frame check of the other tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
     - Fails when
   * - ``top_target1_margin``
     - the load, configuration, seed and jobs of ``top_target1_short``,
       built by the same task, with every read latency drawn from 165 to
       440 cycles instead of 150 to 400
     - any beat of the measured window (frame 1) is an underrun beat, or a
       pixel there shows a context's fill colour or differs from the model
   * - ``top_enable_mid_frame``
     - two 64 x 64 eyes, one magnified layer each, lines of about 500
       cycles.
       After two frames both eye enables are cleared at line 16 and set
       again at line 40 of the same frame, with ``ENGINE_EN`` held
     - the frame scanned across the enable sends a pixel that is neither
       fill nor the model's, either of the two frames after it has a fill
       beat or a pixel that differs from the model, or an eye skips a row
       pair in those frames
   * - ``top_be_shares_mesh``
     - ``top_be_shares`` with jobs of eye 0 only, whose base layer is in
       mesh mode under a barrel mesh that places red 40 pixels left and 24
       down of green and blue as far to the other side, minified 1.5 times
       from a 384 x 384 texture, below a homography quad layer of context
       1 over the middle half. Every context has a job watchdog of 400 us
       and six jobs queued at all times during the window of 200,000
       cycles, then its queue is left to drain
     - the shares miss 1:2:4 by more than 5%, a context halts, or a job
       queued is not complete 2,000,000 cycles after the window
   * - ``top_be_weight_drop``
     - the display of ``top_be_shares`` with contexts 4, 5 and 6 at
       weights 1, 2 and 4 kept busy as above. After a window of 100,000
       cycles, context 6's ``C_POLICY`` is written to weight 1 once it has
       written 8 of the 16 rows of a tile. 20,000 cycles later a second
       window of 100,000 cycles starts
     - the shares of the first window miss 1:2:4 or those of the second
       miss 1:2:1 by more than 5%, a context halts, or a job is not
       complete after the drain
   * - ``top_rev_be_overlap_short``
     - ``top_rev_be_overlap`` with a horizontal blank of 300 cycles
       (``+OVL_HBLANK=300``), which gives lines of 347 cycles
     - as ``top_rev_be_overlap``, so any underrun beat while the jobs run
       fails it
   * - ``top_grant_settle``
     - the eyes of ``top_skip_sharpen`` without sharpen. Eye 0's reads are
       held for 12, 16 and 20 line times from lines 24, 22 and 26 of three
       frames, so slice 2 starts late
     - a row pair that may be skipped is granted with a lead of -1 or less
       more than six cycles after the eye's previous grant, a pixel of a
       stalled frame that is not fill differs from the model, or the frame
       after a stall has a fill beat
   * - ``top_owner_change_tile_wait``
     - the setup of ``top_rev_wb_owner_mesh`` with vertex reads of 1,500 to
       2,000 cycles, so the job's next tile request waits. The slot changes
       owner 0 to 1,600 cycles after the job's second vertex response, in
       six trials
     - a read of the old mesh in the job's stream ID is issued more than 64
       cycles after the change, a mesh read carries a stream ID of neither
       an owner nor the job, the job does not complete, a context faults,
       or the display after the new owner's binding differs from the model

The testbench takes a grant from the scheduler's grant pulse and the row
pair from the first slot that follows it, and it takes the lead as the row
pair's first line minus the lines that the sink has taken completely.
The sink can count a line one or two cycles before the scheduler does, so
a lead of 0 at the sink can be 1 in the scheduler, and only -1 or less is
judged. A read of the old mesh within 64 cycles of the change may have been
requested before it, so it is allowed.

Measured before the merge of the per-bank tag stage: in
``top_enable_mid_frame`` the frame scanned across the enable sends 672 fill
beats on each output, every other pixel equal to the model, and the two
frames after it send none. ``top_rev_be_overlap_short`` passes with no
underrun beat. ``top_grant_settle`` fills 224, 352 and 544 beats of the
three stalled frames with every pixel sent equal to the model, but no row
pair after a late slice start is granted at a lead of 0 or less, so it
fails for want of the case (see ``dv/known_failures.list``).

A frame whose scan began before the eye enables were set again may be
filled in any part, so ``top_enable_mid_frame`` checks only the pixels
that such a frame sends. Every frame whose scan starts after the enable
must show no fill beat at this load.


Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` in parallel
and fails when any proof ends in other than PASS, including a
counterexample, an undecided induction, a time-out or a missing tool. Each
proof reads the RTL with ``read_slang`` into a harness that drives the
unit's inputs freely within the assumptions listed below. Every property is
written as a clocked assertion of one expression in a module that is bound
into the unit, and the same bind is compiled into the unit tests, so
Verilator checks it in ``axi_rd_unit``, ``ctxq_unit``, every ``sched_``
test and every ``tcache_`` test. Of the ``tcache_`` tests,
``tcache_basic``, ``tcache_straddle``, ``tcache_ctx`` and
``tcache_protocol`` have been run with the MSHR properties bound.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Size
     - Engine
     - Depth
     - Result
     - Run time
   * - Every response beat goes to exactly one client that is owed a read
       of that context and tag, and no read is owed while ``o_idle`` is
       high, so no fill is lost or duplicated. An ID with reads
       outstanding takes reads of its own context only, a read on a
       reserved ID is its owner's, a best-effort read goes on its reserved
       ID, no ID takes a read beyond its list depth, the shares add up to at
       most eight, an idle lendable ID is taken only within the share, and
       a real-time head read that could go on its reserved ID waits behind
       at most one read of the other context
     - ``slr_axi_rd``
     - ID lists of 2, queue regions of 2, reads of 2 contexts and 2 tags
       of 1 or 2 beats
     - abc bmc3
     - 11 cycles from reset
     - pass
     - 542 s (alone, at a load average near 30)
   * - Each expected row of a busy MSHR is in exactly one of pending,
       queued, sent and filled, a fill comes only for a sent row and only
       once, and an entry frees only after its last row
     - ``slr_tcache_mshr``
     - 4 MSHRs in 2 groups of 2, shared by 2 banks, 2 contexts
     - smtbmc bitwuzla
     - unbounded (k-induction, 6)
     - pass
     - 17 s (alone)
   * - A context reset ends (``o_reset_busy`` falls with
       ``o_reset_done_evt``) at most 10 cycles after its last drain event
     - ``slr_ctxq``
     - 8 contexts
     - smtbmc bitwuzla
     - unbounded (k-induction, 4)
     - pass
     - 11 s
   * - An eye that may start a row pair and has no more lead than the
       other eye is granted within 8 steps of the walker, and every
       decision takes such an eye when there is one, while the writeback
       contexts' retires (and so their credits), write holds, halts,
       drains and pass charges are free inputs
     - ``slr_sched``
     - 4 x 4 pixel panel, writeback jobs in 2 contexts
     - smtbmc bitwuzla
     - 20 cycles from reset
     - pass
     - 110 s to 215 s (alone, on a shared machine at a load average near 20)

Run times are wall-clock times of one ``make formal`` with the four proofs
in parallel on a shared 8-core machine at a load average near 11, where
the whole target took 62 s. At a load average near 50 the same target took
40 minutes (scheduler 2409 s, read master 976 s), far past its 10-minute
aim.
The MSHR proof was timed on its own with ``FORMAL_JOBS=mshr make formal``
while a full test run shared the machine.

The MSHR properties are not vacuous. ``FORMAL_JOBS=mshr_cover make
formal`` runs the covers of the same harness to 20 cycles and reaches two
groups taken in one cycle at step 2, every MSHR busy at step 4, a late
response of a halted context whose MSHR another context holds at step 7,
and an entry freed by its row 1 fill at step 8. Two faults planted in a
copy of the RTL fail a 12-cycle BMC of the harness at step 7: an entry that
frees after its first row fails ``a_done_complete``, and a response of a
halted context passed on as a fill fails ``a_fill_was_sent``.

A drain event of context c is a reset request taken while no reset runs,
a cycle in which the scheduler, texel cache, read master or write master
reports c busy, or a descriptor read of c that is requested and not yet
answered. The bound is therefore measured from the units' busy flags, and
the time each unit takes to lower its flag after the last response is not
part of the proof. ``top_iso_ctx_reset`` checks the 32-cycle bound of the
specification end to end. The bound is tight: with a bound of 9 a
13-cycle run of the same harness finds a reset that is still busy 9 cycles
after its last drain event, because the sequence waits three settle cycles
before the clear and three after it.

With a bound of 3 steps a 16-cycle run of the same harness finds a
counterexample at step 13, so waits of 3 steps are reached inside the
proof's depth. Bounds of 4 and 5 steps hold over 16 cycles, so the
proof's 8 steps are the figure of the rule, not the longest wait that 20
cycles can reach.

A walker step is a cycle in which the scheduler's issue queue takes a
group. Cycles in which the queue is full wait on the texel cache and are
not counted, so the bound does not depend on the number of slots per group
or on the cache's rate. At 4 x 4 pixels a row pair is one group and a
writeback tile at most two, and 8 steps cover a tile, two row pairs and
four steps of pipeline. The unit tests run the same property with a bound
of 56 steps, a 24-group tile and two 14-group row pairs of an 80-pixel
panel, which the proof does not cover.

The proofs rest on these assumptions:

- ``slr_axi_rd``: the AXI slave answers each ID's bursts in order with
  RLAST on the last beat, holds a beat that is not taken and keeps at most
  four bursts per ID, and the configuration stays still.
- ``slr_tcache_mshr``: responses come only for reads that are owed, in one
  beat, no more banks allocate in a cycle than there are offers, no bank
  allocates for a halted context, and a halt is released only after the
  context has drained.
- ``slr_ctxq``: a descriptor read returns two beats in its own context,
  the second with last set.
- ``slr_sched``: the configuration and the writeback quantum stay still, no
  pose or binding commit is pending, a prefetch completes only after it is
  sent, only contexts 0 and 1 have jobs, a job's descriptor stays still
  while the job is valid, and each job's scaled image is at least 2 x 2
  pixels. Without the descriptor assumption the 20-cycle run finds a
  counterexample at step 17 in which a job's scale changes while its tile
  is walked, so the tile never ends. The size assumption is there because
  a 4-pixel panel at scale 2 or 3 gives an image under one quad, for which
  the walker's last-quad count underflows. Panels of 16 pixels or more
  give at least one quad at every scale.

The ``slr_axi_rd`` and ``slr_sched`` proofs are bounded. A cover run of
the ``slr_axi_rd`` harness reaches a full ID list in 5 cycles and the last
beat of a read delivered while another is owed in 6. Because the shares
follow the demand five cycles late, lending starts later.
``FORMAL_JOBS=axi_rd_cover make formal`` runs the covers of the ID
properties to 12 cycles and reaches a head read waiting behind the other
context at step 6, the first read on an idle lendable ID at step 8, shares
for both contexts at step 9 and a second read on a lendable ID that still
has reads outstanding at step 11. The proof of 11 cycles includes the
first three but not the last, so the ownership of a lent ID with reads
outstanding is checked by the unit tests only. With smtbmc and bitwuzla,
12 cycles had not finished after 35 minutes at a load average near 28, and
ABC's bmc3 took 213 s to reach 10 cycles. An attempt at an unbounded proof
of the scheduler with ABC's PDR engine was stopped after 40 minutes
without a result. The unit tests run the same properties with
a bound of seven reads of other contexts, because there all eight
contexts read.


Planned cases
-------------

These cases are specified but have no test yet, because the run is not
written.

.. list-table::
   :header-rows: 1

   * - Case
     - Expected outcome
   * - A writeback job of 1.17 million quads spanning a frame commit, with a
       tile suspended across it
     - the captured image equals one frame
   * - A mesh rebind with the commit in the last cycle before the frame
       commit point
     - the frame after it is wholly old or wholly new
   * - A writeback tile of a mesh-mode layer that resumes after another
       context's tile, and a mesh read error on a writeback tile
     - the tile is sampled from its tile entry, or reread when the entry
       was given to another tile, and the job's context faults alone

Coverage
--------

``make coverage`` builds each testbench of ``dv/tests.list`` once with
Verilator's line and cover-property counters (``--coverage-line
--coverage-user``), runs every test, and keeps each test's counters under
``build/cov/data``. The report merges them with ``verilator_coverage`` and
counts only the RTL under ``rtl/``. It gives the lines, branches and cover
points of each unit (each folder of ``rtl/``) and fails when any of these
figures is below 90%, when a cover point below is never hit, when a test's
counters or a report is missing or has a line it cannot parse, or when a
test fails. A listed test that misses only the targets of its entry in
``dv/known_failures.list`` ends in ``$finish``, so its counters are written
and counted like those of a passing test. A failing top-level test ends in
``$fatal`` before its counters are written, and the report names it with
the verdict of its run. The annotated sources are left in
``build/cov/annotate``.

The run takes every core you give it. Start it with ``JOBS=3 make
coverage`` on a shared machine. It prints its start time, the time its
tests are done and its wall time.

A build with counters needs more memory than a plain one. Verilator
takes about 3.3 GB to convert a whole-design testbench with counters. Its
C++ is compiled in 16 groups of files (``COV_GROUPS``), because
Verilator's default of two groups per build core made compiles of 1.5 to
2 GB each, which the out-of-memory killer ended first. A coverage run
builds one whole-design testbench at a time (``WHOLE_BUILDS``) on two
cores, and builds no toggle counters. A compile ended by a signal is tried
again up to twice, and make keeps the objects that were finished. A
testbench whose sources and options have not changed since its last
coverage build is only linked again.

The first whole run of ``make coverage`` took 2,963 s with ``JOBS=6`` on
8 cores, beside a layout run and unit test builds. It built every
testbench once with counters, ran all 186 tests and wrote the report
below. Every unit is above 90% and every cover point is hit. The run still
failed, and the reasons are listed with the known issues of the README.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Cover points
   * - ``axi_rd``
     - 213/213 (100.00%)
     - 106/106 (100.00%)
     - none
   * - ``csr``
     - 405/406 (99.75%)
     - 105/107 (98.13%)
     - 2/2
   * - ``ctxq``
     - 78/78 (100.00%)
     - 48/48 (100.00%)
     - none
   * - ``fault``
     - 34/34 (100.00%)
     - 11/12 (91.67%)
     - 2/2
   * - ``filt``
     - 217/217 (100.00%)
     - 86/87 (98.85%)
     - none
   * - ``mesh``
     - 252/255 (98.82%)
     - 148/151 (98.01%)
     - none
   * - ``out``
     - 212/214 (99.07%)
     - 138/141 (97.87%)
     - 1/1
   * - ``pdiv``
     - 27/27 (100.00%)
     - 37/37 (100.00%)
     - 2/2
   * - ``prim``
     - 16/16 (100.00%)
     - 39/39 (100.00%)
     - none
   * - ``sched``
     - 530/530 (100.00%)
     - 236/237 (99.58%)
     - 5/5
   * - ``sharp``
     - 90/90 (100.00%)
     - 62/62 (100.00%)
     - none
   * - ``tcache``
     - 629/629 (100.00%)
     - 293/295 (99.32%)
     - 5/5
   * - ``top``
     - none
     - none
     - 3/3
   * - ``xform``
     - 31/31 (100.00%)
     - 16/16 (100.00%)
     - none
   * - all
     - 2,734/2,740 (99.78%)
     - 1,325/1,338 (99.03%)
     - 20/20

The uncovered lines and branch arms lie in ten files. One of the six
lines, the ``default`` arm of the mesh fetch state, was meant to be waived
but its waiver named the line above it, which is now fixed. The run
failed on that waiver, on six model tests whose Python packages were
missing, which ``make coverage`` now installs, and on seven scheduler
tests that raced their design in the coverage build, whose testbench now
drives reset, configuration and jobs away from the rising edge.

Coverage runs of the unit tests of ``csr`` and ``fault`` give the same
figures for those units as the whole run, and locate four of the points
left open.

.. list-table::
   :header-rows: 1

   * - Point
     - Outcome
   * - ``slr_csr_bind.sv`` line 152, the ``default`` arm of the word decode
     - waived, no mapped write reaches it
   * - ``slr_csr_pose.sv`` line 79, the arm past the second rectangle word
     - waived, no mapped write reaches it
   * - ``slr_csr_bind.sv`` line 230, the guard of a dirty and held key
     - waived, argued unreachable from the design, not proved
   * - ``slr_fault_watchdog.sv`` line 27, the microsecond count at its top
     - reached by the 65,535 us case of ``fault_unit``

With these changes, coverage runs of the same unit tests report 405/405
lines and 103/103 branches for ``csr`` and 34/34 lines and 12/12 branches
for ``fault``.

The other 4 lines and 9 branch arms, in ``filt``, ``mesh``, ``out``,
``sched`` and ``tcache``, were not located, so they are neither reached
nor waived.

Each corner case of the requirements has a cover point that a named
top-level test hits. A sample's bank is taken from the low bits of its
tile column and row, so a footprint in four banks always lies in four
lines, and the case of a footprint across four banks and two lines is
covered by two points.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover point
     - Hit by
   * - W at or below zero
     - ``c_w_at_or_below_zero``
     - ``top_w_zero`` (804 hits with ``top_w_zero_negative_thresh``)
   * - A 2x2 footprint across four banks and across two lines
     - ``c_foot_four_banks``, ``c_foot_two_lines``
     - ``top_bank_straddle`` and every ``tb_group`` test
   * - A pose write in the last cycle before a slice start
     - ``c_pose_write_last_cycle``
     - ``top_pose_write_last_cycle``
   * - A context reset with reads out, interleaved with another context's
     - ``c_ctx_reset_shared_interleaved``
     - ``top_ctx_reset_interleave`` (49 hits), ``top_iso_ctx_reset`` (50)
   * - A layer wholly off the panel
     - ``c_layer_off_panel``
     - ``top_offpanel_edges`` (154 hits)
   * - 4:2:0 chroma at the right edge of an odd width
     - ``c_chroma_right_edge_odd``
     - ``top_group_sbs``, ``top_yuv420_odd_edge_sited``

The hits are those of the whole run above.

Verilator 5.052 gives two kinds of points for this. The arms of an ``if``
that has an ``else``, and each ``case`` item, are line points, so they are
counted with the lines. An ``if`` without an ``else`` and each conditional
operator give a pair of branch points, and these are the branches. Both
figures come from the ``--filter-type line`` and ``--filter-type branch``
reports of the merged counters. Verilator names a point after the first
instance of its module and after its parameter set, and gives each build
its own path to the source. The report drops all three before the merge,
so an arm run in a unit testbench and in ``tb_top``, or in two FIFOs of
different depths, counts once.

Exclusions are Verilator ``coverage_off`` lines in
``dv/coverage_waivers.vlt``, each with its reason. They are read only by
coverage builds.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` in a module under ``dv/cov/``,
bound into the RTL module named. They are bound only into builds of the
whole design (``tb_top`` and ``tb_perf``), because those builds hold every
package that they use. The report lists each with its hit count and the
tests that hit it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
     - Bound into
   * - ``c_w_at_threshold``
     - a textured slot enters the divide with a sample's W exactly at the
       threshold
     - ``slr_pdiv``
   * - ``c_w_at_or_below_zero``
     - a textured slot enters the divide with a sample's W at or below zero
     - ``slr_pdiv``
   * - ``c_foot_four_banks``
     - on a slot's first pass, one sample needs four taps in four banks
     - ``slr_tcache_pass``
   * - ``c_foot_two_lines``
     - on a slot's first pass, one sample needs four taps in exactly two
       lines
     - ``slr_tcache_pass``
   * - ``c_slot_second_pass``
     - a slot needs another pass because two of its lines meet in one bank
     - ``slr_tcache_pass``
   * - ``c_chroma_right_edge_odd``
     - a chroma slot of a YUV layer of odd width clamps a footprint at the
       right edge
     - ``slr_tcache_foot``
   * - ``c_pose_write_last_cycle``
     - a shadow pose word is written while the eye's pose commit is
       pending, one cycle before the eye flips its pose bank
     - ``slr_csr_pose``
   * - ``c_pose_write_flip_cycle``
     - a shadow pose word is written in the cycle the eye flips its pose
       bank, so the flip does not take it
     - ``slr_csr_pose``
   * - ``c_pose_last_cycle``
     - an eye flips its pose bank in the first cycle its pose commit is
       pending, so the commit came in the last cycle before the slice
     - ``slr_sched``
   * - ``c_layer_off_panel``
     - a slice row starts while an enabled layer of its eye lies wholly off
       the panel
     - ``slr_sched``
   * - ``c_row_pair_skipped``
     - a late row pair is skipped
     - ``slr_sched``
   * - ``c_group_cut``
     - a display group cut by the right edge of a panel whose width is not
       a multiple of 6
     - ``slr_sched``
   * - ``c_quad_slot``
     - a quad slot of a mesh-mode layer is issued
     - ``slr_sched``
   * - ``c_ctx_reset_reads_out``
     - a context reset starts with reads of that context and of another
       context outstanding
     - ``slr_top``
   * - ``c_ctx_reset_interleaved``
     - during a context reset, a read of another context returns between
       two reads of the context being reset
     - ``slr_top``
   * - ``c_ctx_reset_shared_interleaved``
     - both of the two events above in the drain of one context reset
     - ``slr_top``
   * - ``c_be_retry_park``
     - a best-effort pass parks in its retry buffer
     - ``slr_tcache_tags``
   * - ``c_underrun_fill``
     - a display output sends a beat of underrun fill
     - ``slr_out_disp``
   * - ``c_watchdog_read``
     - a read watchdog expires
     - ``slr_fault``
   * - ``c_watchdog_job``
     - a job watchdog expires
     - ``slr_fault``

Run order
~~~~~~~~~

``dv/run_tests.sh`` builds each testbench once and starts a test as soon
as its build is done. It gives every build the cores of Verilator's ``-j``
(2, or 1 when ``JOBS`` is 1) and every test one core, and it never uses
more than ``JOBS`` cores in all. The builds behind the longest tests start
first, and the longest tests start first among those that are ready. The
times come from ``dv/test_times.list``, which holds the seconds of each
build (``build:`` and the build folder) and each test of an earlier run.
Every run writes its own times to ``test_times.list`` in its output folder
(``build/sim`` or ``build/cov``), so you can copy that file over the
committed one when the tests change. A build or test missing from the list
is taken to be long, so it starts early.

Deliberate faults
-----------------

``dv/mutants.tsv`` holds deliberate RTL faults. Each row names a unit, a
file, a line, the exact text of that line, its replacement and the tests
that must catch it. ``make mutants`` applies each row to a copy of the tree
under ``build/mutants`` and runs the row's tests there. A row is killed
when one of its tests fails. A listed test kills it with any failure other
than the misses its entry names, and a build error or a wall-clock
time-out kills no row. A row that no test can kill is either proved
equivalent (``dv/mutants_equiv.tsv``, with its proof under ``syn/eqy``) or
waived with its reason (``dv/mutants_waived.tsv``, at most two rows).

``python3 scripts/mutants.py check`` reads every row, including the
proved and waived ones, and fails when a line no longer reads the row's
text, when a named test is not in ``dv/tests.list``, when a proof or
waiver names a row that is not in the table, or when
``dv/known_failures.list`` is rejected. ``make mutants`` runs the
same check first and runs no mutant when it fails. When you move a line
that a row names, change the row's line number in the same commit.

New rows are drawn with ``python3 scripts/mutants.py draw --seed N
--count C UNIT ...``. The candidate lines of the named units are shuffled
by ``shuf`` with a random source made from the seed, half of the rows
come from lines with control words and half from the rest, and the draw
writes its seed and rows into the header of the table. ``--rows`` runs
only the rows named, for example ``python3 scripts/mutants.py run --rows
41``.

.. list-table::
   :header-rows: 1

   * - Rows
     - Drawn
     - Units
   * - 1 to 30
     - with ``shuf``, seed not recorded
     - not recorded
   * - 31 to 33
     - written for the mesh unit, not drawn
     - ``mesh``
   * - 34 and 35
     - seed 2612
     - ``sched``
   * - 36 to 41
     - seed 2212, two rows from each unit
     - ``xform``, ``pdiv``, ``prim``
   * - 42 to 47
     - seed 2213, two rows from each unit
     - ``out``, ``sched``, ``tcache``
   * - 48 and 49
     - written for the partly queued group rule of the tag stage, not drawn
     - ``tcache``
   * - 50 to 53
     - written for the lead floor at the display outputs, not drawn
     - ``out``, ``tcache``
   * - 54
     - written for the group set aside of the tag stage, not drawn
     - ``tcache``

Rows 1, 2, 24, 29 and 30 left the table when the lines they changed were
rewritten, so 49 rows remain. Every folder of ``rtl/`` that holds logic
has a row except ``top``, whose glue would need a whole-design build for
each row. Row 41 changes the row select of the register-file tiles in
``slr_ram_1r1w``, a branch built only with ``SLR_ASAP7_MACROS``, and is
killed by ``ram_macro``. Rows 36 to 40 were run with ``python3
scripts/mutants.py run --jobs 1 xform pdiv prim`` and row 41 with
``--rows 41`` once ``ram_macro`` was added. All six are killed.

Rows 42 to 47 were drawn with ``python3 scripts/mutants.py draw --seed
2213 --count 2`` once for each of ``out``, ``sched`` and ``tcache``, in
that order, and the table was committed before they ran. They land in
``slr_out_disp`` (42, 43), ``slr_sched`` (44), ``slr_sched_rt`` (45) and
``slr_tcache_tags`` (46, 47). They were run with ``python3 scripts/mutants.py
run --jobs 2 --rows 42,43,44,45,46,47`` before the tag stage was split
into bank instances. Rows 42, 43, 45, 46 and 47 are killed (row 46 by
``tcache_basic``, which stalls with every line pinned from reset). Row 44
sets the reset value of the scheduler's fresh capture flag, which lets the
first writeback job after reset share capture 0 without taking it. Every
scheduler test sets slot owners at reset, and their change in the first
cycle clears the flag. ``sched_drr_no_owner`` keeps every slot without an
owner to reach the case. It misses its share target on the design itself
and is listed for that miss only, so the errors of the shared captures
(``job starts on a capture never taken``) fail it and kill the row with
``python3 scripts/mutants.py run --rows 44 --jobs 1``. After the split, rows 16 and 46 name the same statements in
``slr_tcache_tag_bank`` without the bank index, and row 47 names its
moved line. Row 48 now changes the register of the shared-way flags,
which the tag stage takes from the way masks a cycle late, in the same
way as it changed the compare of the masks before.
