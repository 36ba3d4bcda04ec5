Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan, working concrete cases through it. Each fault
below was shown with a failing case and the plan was changed. The last
column names the test or run that covers the case. Where that test is
not in the suite yet, it says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A set index of {ty[3:0], tx[3:0]} folds one tile row of a 2176-wide
       layer into 16 sets, so LRU evicts each line before the next row
       pair reuses it (12.9 bytes per pixel at 0 degrees).
     - high
     - Bank bits {tx[1:0], ty[1:0]} plus four bits folded from every
       higher tile-coordinate bit of the line, the surface key and the
       plane, so a tile row spreads over all sets.
     - top_bytes_0deg and top_bytes_10deg (read bytes per output pixel
       on a full-width layer). The underrun run at the reference load is
       make target1 and top_target1_short, which miss target 1 and are
       listed as known issues.
   * - At 10 degrees the two eyes' interleaved row pairs touch about 2,400
       lines between reuses, more than the 2,048 the cache holds, so LRU
       traffic reaches 18.5 to 20 GB/s.
     - high
     - Replacement first evicts unpinned lines that the eye's next row
       pair is not predicted to touch, then the least recently used.
     - top_bytes_10deg.
   * - One ARID per context makes every display fill wait for the slowest
       earlier read of its context, so 128 MSHRs carry about 9 GB/s.
     - high
     - Reads take the least-loaded ID from a pool, and the tracker keeps
       context and client per entry.
     - axi_rd_unit (reordering across IDs). Fill latency at the
       reference load is not yet measured.
   * - A throttled best-effort context takes MSHRs at lookup while its
       reads wait for tokens, fills all 128 and stalls real-time lookups.
     - high
     - A best-effort miss takes an MSHR only when its read can leave at
       once, under a per-context cap and a shared best-effort cap.
     - tcache_be (caps and read permission), tcache_retry. The isolation
       run with a thrashing context is top_be_thrash, a listed known
       failure.
   * - A best-effort tile of a throttled context holds the walker, so a
       due row pair waits about 60 microseconds.
     - high
     - A tile out of credits is suspended at a quad boundary and resumed
       later.
     - sched_walker (a context starved of credits while display and other
       contexts go on), and the row pair grant proof of ``make formal``
       (a bounded check of 16 walker steps).
   * - Layer coverage cannot be decided at the walker because the pose is
       latched downstream, and issuing every layer on every quad costs
       124% of the slot rate.
     - high
     - Destination rectangles commit with the homography, both
       double-banked and flipped by the walker at a slice's first slot,
       with the bank bit carried by every slot.
     - sched_commit, sched_walker, top_pose_last_cycle, top_offpanel.
   * - A frame commit races the mesh prefetch and about 500 tail slots of
       the old frame are unpacked with the new format.
     - high
     - Bindings are double-banked, the commit point is the launch of the
       slice-0 mesh prefetch, and each slot carries its binding bank.
     - sched_commit, csr_commit, top_mesh_rebind.
   * - With 32-byte bank words a footprint taller than four rows hits one
       bank twice, so mesh mode with chromatic aberration needs 156% of
       the slot rate.
     - high
     - Whole-line bank words, 16 banks of 128 x 512 bits chosen by
       {tx[1:0], ty[1:0]}.
     - tcache_straddle, top_mesh_ca and top_mesh_rate (both outputs
       drain at full rate in mesh mode). The cache's own slots per clock
       in mesh mode are not measured.
   * - With one real-time queue for both eyes, a warm slice's first slot
       waits behind the other eye's missing tail, so the first pixel
       leaves after more than 410 cycles.
     - medium
     - One real-time queue and one sharpen instance per eye, interleaved
       at quad boundaries.
     - top_latency (the other eye's lines missing, 270 cycles) and
       top_latency_pose (a pose per slice, 281 cycles worst on eye 1).
   * - After a block reset, responses to reads and writes issued before
       it match new requests on the same IDs.
     - high
     - The block is reset together with its interconnect, or after
       software disables the engine and reads the idle status.
     - top_reset_mid, top_apb_after_reset, csr_regs.
   * - A slot needs more lines in one set than its way mask allows and
       hangs the lookup.
     - high
     - Way masks have at least two ways and the lookup never deadlocks.
     - csr_access (way-mask check), tcache_ctx (two-way mask at 8x and
       32x minification), tcache_twoeye.
   * - A parked best-effort slot is passed by later slots of its context
       that hit.
     - high
     - Once a slot of a context is parked, later slots of that context
       queue behind it.
     - tcache_retry (a blocked best-effort context beside both eyes and
       another best-effort context at full rate).
   * - Best-effort reads of other contexts' surfaces carry the job
       context's stream ID.
     - none
     - No change. This is intended, and the system MMU decides what the
       stream may read. Protected layers are skipped for non-secure jobs.
     - Stream-ID scoreboard in every top-level test, top_protected.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A best-effort read that never returns shares an ID with display
       reads, which then can never return in order, so both eyes
       underrun and every context times out.
     - high
     - ID c is reserved for context c, IDs 8 to 15 are lent to real-time
       contexts only, and an ID with reads outstanding carries one
       context.
     - axi_rd_unit (a read that never returns on one context's ID).
   * - A protected layer with zero alpha and non-zero colour adds its
       colour untagged, and it reaches a non-secure display.
     - high
     - A pixel is protected when a protected layer gives it any non-zero
       colour or alpha.
     - filt_unit, top_protected.
   * - A real-time context limited below its layer's bandwidth, or
       thrashing at 8x minification, holds the eye's in-order queue and
       all MSHRs, so the other contexts' display underruns.
     - high
     - MSHR caps apply to every context. Below a two-line lead, quads
       waiting on a context over its limits complete with its fill colour.
     - axi_rd_unit (a context with an empty bucket and a full queue holds
       no other context's read and is flagged on ``o_ctx_limited``),
       tcache_leadfill. The user's example at the top level is
       top_lead_floor, with top_lead_floor_limited and top_floor_beside.
   * - In side-by-side layout one output must carry 560 million beats per
       second at 120 Hz, above the 450 MHz beat rate.
     - high
     - Side-by-side sends the left half on output 0 and the right half on
       output 1 in the same cycles, as one panel link.
     - out_display, top_sbs.
   * - A writeback job spans a frame commit, so the captured image mixes
       two frames, and a suspended tile can resume with another mesh.
     - medium
     - The specification now has a job render the bindings and poses of
       its start, with the buffers kept until it completes. Each eye has
       two capture banks.
     - sched_walker, csr_commit, top_wb_capture, top_wb_capture_banks.
   * - A layer with an odd height is filled past its last row, and the
       read can hit an unmapped page and halt the context.
     - medium
     - The second row read of a fill is issued only when that row lies
       inside the plane.
     - tcache_oddheight.

Third review
------------

The shared MSHRs and lendable-ID shares, writeback staging and the 10-bit
texel fractions were reviewed from the specification alone. A design that
kept each vertex row for the next slice and set writeback quads aside in
the mesh stage was reviewed too, and then withdrawn from the tree. Its two faults (a kept row whose responses a halt
drops is never read again, and a throttled context holding the shared
limit of vertex reads) are left for that design's return. The
faults below are open except where the fix column says they are fixed.
For an open case the fix column gives the proposed change, which is not
yet in the specification or the RTL, and the case is in the README's
known-issues list. Cases that were worked without a fault include the
10-bit scaling, ranges and filter sums, the staging hold budget (125 of
128 entries at worst), the isolation of a held writer from the shared
write queue, the share table, and display row pairs passing a set-aside
writeback quad.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Proposed fix
     - Covered by
   * - Four real-time contexts at an MSHR cap of 32 with empty buckets
       hold all 128 shared MSHRs. An unlimited context's pass then waits
       in the compare stage, where the lead-floor release does not apply,
       and its eye underruns.
     - high
     - Fixed. A limited real-time context takes no new MSHR while 16 or
       fewer are free, and the specification states the reserve.
     - ``tcache_mshr_reserve`` (four limited contexts whose reads are
       held beside an unlimited stream). At the top level, three
       contexts limited to 1 byte/us beside a thrashing unlimited one
       stopped the engine at a frame start while the lead floor was
       judged on the issued lead, which never fell below the floor there.
       That case is not in the suite and has not been run with the floor
       judged at the outputs. ``top_iso_mshr_reserve`` (three limited
       contexts at an MSHR cap of 48 beside an unlimited context of the
       same eye), which passes.
   * - With five real-time contexts open the lendable share is 1, so a
       context has two IDs of 64 reads, about 4.6 GB/s at 400 cycles,
       below the base layer's 5.8 GB/s. The wait is on ID lists, so
       ``o_ctx_limited`` stays low and the lead-floor release never starts.
     - high
     - Changed. The share is counted over the real-time contexts that
       have reads waiting or outstanding, so an open context that reads
       nothing holds no share. A real-time context whose head read waits
       on its full ID lists is flagged limited for the MSHR reserve, but
       the lead floor does not release it, because the IDs are shared and
       the fill applies only to a context held by its own bucket, cap or
       ``MSHR_CAP`` below 128.
     - ``axi_rd_unit`` phase 8 (ctx 0 beside four idle real-time
       contexts, then beside the same four reading).
       ``top_iso_id_share`` (a context minifying 4x at 400 cycles of
       latency, alone and beside four idle real-time contexts). The
       ``top_target1_short`` case with idle contexts open is not
       written.
   * - A pass with more than eight misses allocates over several cycles
       and, by the protocol table, pins its own pending lines a second
       time. The leaked pins keep ways from replacement and can hang a
       set or a key sweep.
     - medium
     - Fixed. The compare stage already kept the mask of taken banks, and
       the specification and the protocol rules now state it. The
       pipeline model still runs one-line passes.
     - ``tcache_pins`` (passes of up to 16 misses at 8x minification,
       checking that pins return to zero and no line stays pending). The
       model extension is not done. ``top_iso_many_misses`` (slots of up
       to 12 misses in one pass in two ways, then a warm frame that must
       read nothing), which passes since a display line loses its
       prediction two row pairs after its last use, so a stale line no
       longer keeps its way. The tcache unit test and the extended model
       are not built.
   * - A context reset mid row pair leaves five of its eight quads in the
       staging queue. The next job's first three quads complete the row
       pair and write old pixels into the new image.
     - high
     - Fixed. The output empties the staging queue of a context whose job
       state is cleared, and frees the scheduler's staging entries of the
       dropped quads with it.
     - ``top_wb_reset_staged``: four resets with a row pair partly
       staged, each followed by a new job checked against the model.
       ``top_iso_reset_staged`` (six resets at different points of a
       job, each followed at once by a job of the other eye), which
       passes, so the partly staged row pair is not reached at the top
       level.
   * - A writeback job whose responses are held, with its watchdog at 0,
       keeps its capture. After 32 key steps the owner's binding commit
       of that slot stays pending and its display freezes, and two held
       jobs of one eye block every other job of that eye.
     - high
     - Fixed in part. A key steps to the first of the next three counts
       that no display binding or busy capture carries, so a held job
       never holds back a binding commit. Two held jobs of one eye still
       block every other job of that eye, since how long a job keeps its
       capture is not bounded.
     - ``top_iso_held_capture`` (40 rebinds beside a held job of the
       same eye) and ``csr_sweep`` (one and two captures in use). The
       test with two held writers is not built.
   * - The write cap of 32 bursts gives 2048 bytes a round trip, so at
       400 cycles of write latency the weight-4 context of
       ``top_be_shares`` falls from 57% to about 40% of the writeback.
     - medium
     - Fixed. The cap is 64 bursts, 4096 bytes a round trip.
     - ``top_be_shares_slow_writes`` (``top_be_shares`` with every write
       response 400 cycles late), ``out_writeback`` at the new cap, and
       ``top_weak_wb_latency`` (every write response 400 cycles late and
       cheap reads, so the writes bound the writeback rate), which checks
       that the weight-4 context reaches the write cap.
   * - The eyes' queues are empty, so the output starts a best-effort quad
       whose first pass is queued. Its last pass then parks for retry, and
       the output stays locked on that quad until the context has room.
     - high
     - Fixed. A best-effort quad starts only once all its passes are
       queued. A halt releases its passes as fill, so a started quad
       always completes.
     - ``tcache_bequad``.
   * - A best-effort context's retry buffer is nearly full, so its next
       pass waits in front of the compare stage and the display passes
       behind it wait too.
     - high
     - A hold from the cache to the scheduler while a retry buffer is
       nearly full, sized to the passes that can still arrive, as for
       writeback staging.
     - ``tcache_retry_full`` (a blocked best-effort context parking more
       passes than its buffer holds beside both eyes), a listed known
       failure. The hold is not built.

Review of the revised plan
--------------------------

The plan was revised to sample homography-only layers in groups of three
quads per slot, to give each shared resource a real-time isolation rule,
and to add slot and read rows to its budgets. The revision was reviewed
from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The eyes' queues are briefly empty, so the output arbiter starts a
       best-effort group whose second slot waits in its context's retry
       buffer on an empty bucket (about 1,150 cycles a slot at 500
       bytes/us and 8x minification). Both eyes wait behind it, and if the
       context faults or is reset no last slot of the group ever comes.
     - high
     - Open. The arbiter starts a best-effort unit only when all its slots
       are queued with their lines valid, and a stop, fault or reset
       completes a started unit with fill slots. This is built for groups,
       but the case still fails at the top level.
     - ``tcache_bequad``, ``tcache_begroup``, ``tcache_group8``, and
       ``top_weak_be_park``, a listed known failure whose figures are
       those of ``dv/known_failures.list``.
   * - Base and quad layers both in mesh mode need 25,920 slots per
       26,672-cycle sink slice, about 102% with a 10-degree quad's
       bounding rectangle.
     - high
     - Target 1 is measured with homography-only layers and again with
       the base layer in mesh mode and the quad homography-only. The
       both-mesh load is stated as beyond the slot rate.
     - ``make target1`` and ``make target1_mesh``, which miss target 1
       and are listed as known issues.
   * - With one homography-only layer in groups the walker issues slots
       three times faster than the output side drains them, so a slice's
       first slot queues behind about 480 groups and its first pixel comes
       360 to 1,440 cycles after issue.
     - high
     - Real-time issue is paced in output quads per eye, and the first
       slot of a slice waits until the eye's backlog lets its first pixel
       reach the line FIFO within 300 cycles.
     - ``sched_pace``, ``sched_pace_tight``, ``top_latency``,
       ``top_latency_pose``
   * - The read budget used the frame average. In the quad's rows the
       display reads about 19 bytes per clock, so at about 360 cycles of
       effective latency it needs about 107 of the 128 MSHRs before
       overfetch, and a best-effort slot that must take all its misses at
       once could never start.
     - high
     - The budget row is computed for the quad's rows, best-effort work
       gets the MSHRs that real-time work leaves, and a best-effort slot
       allocates its misses over several passes.
     - ``tcache_rate``, ``top_target1_short``, ``make target1`` and
       ``make target1_mesh`` at the reference bandwidth, each printing
       fills in flight, effective fill latency and MSHR occupancy by
       class.
   * - A warp-mode change commits at the frame commit and its rectangle at
       slice starts, and software cannot see the frame commit, so a
       mesh-to-homography switch runs slices with the other mode's
       rectangle.
     - medium
     - A pose commit requested while a binding commit of the eye is
       pending is taken at that frame commit, and ``STATUS`` shows the
       pending binding commit per eye.
     - ``csr_commit``, ``top_warp_mode_commit`` (eight switches in both
       directions, the pose written in the slice before the commit point
       and after it).

Fourth review
-------------

The specification changes that followed the third review were reviewed
from the requirements, the plan and the specification alone: positions
with 12 fraction bits and rounded texel coordinates, staging entries kept
from issue and a write cap of 64 bursts, the round robin charged in
lookup passes, the MSHR reserve, a wait on read IDs counted as limited,
the whole-quad start of best-effort quads, mesh quads in flight at an
owner change, and pose commits taken at the frame commit. Cases worked
without a fault include the new position, homography and divide ranges
and scales, the staging entry count and its free count, a context reset
with quads in the filter, the write cap's bandwidth, the pass-charged
shares at 1:2:4, the pose requests that meet a frame commit, and the row
pair grant bound. Every fault below is open unless its fix column says
otherwise, and each is in the README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Proposed fix
     - Covered by
   * - A best-effort context with a two-way mask renders three layers whose
       first pixels fall in one set of one bank. Two passes of the quad
       take both ways and hold their pins in the queue, and the third
       parks for retry. The quad cannot start until every pass is queued,
       and the pins go only when passes leave the queue, so the quad never
       completes and every later key sweep waits on it.
     - high
     - Let the output take the queued passes of an incomplete best-effort
       quad into a buffer of its own, or start such a quad once its next
       pass parks for lack of a way, completing it as fill on a halt.
     - ``tcache_group8``, ``tcache_begroup_end`` (one group over three
       lines of a set in two ways, read again by its own later slots), and
       ``top_rev_be_overlap`` (staged groups of two contexts whose two-way
       masks share a way).
   * - Any context's binding commit sets ``BIND_PENDINGe`` for the rest of
       the frame, so every pose commit of the eye in that window waits
       for the frame commit. A context that swaps its buffer each frame
       makes about 124 of 135 slices use an old pose, which breaks
       target 2 through another context.
     - high
     - Fixed. A pose commit is held only while a pending binding commit
       changes ``ENABLE`` or ``MESH`` of a slot of the eye, and
       ``STATUS.BIND_PENDINGe`` shows that case alone. A frame commit
       point that keeps the binding pending for a key sweep keeps the
       held pose with it.
     - ``top_rev_bind_pose``, ``csr_commit`` (buffer change beside a pose
       commit, shadow written back to the active mode),
       ``top_warp_mode_commit``.
   * - A started best-effort quad whose last pass takes eight misses at
       64 bytes/us waits about 3,150 cycles for its reads, and both eyes'
       quads wait behind it at the output.
     - medium
     - Start a best-effort quad only when its lines are valid, as the plan
       says, or define the read allowance behind ``i_ctx_rd_ok`` to cover
       every miss of a quad.
     - ``top_rev_be_quad_wait``.
   * - Three limited real-time contexts take 32 MSHRs each, and a
       best-effort pass then takes the last 32, because the reserve does
       not bind best-effort misses. Even with the reserve kept, 16 MSHRs
       carry about 2.8 bytes per clock against about 19 in the quad's
       rows, so an unlimited eye underruns.
     - medium
     - Apply the reserve to best-effort misses too, and cap the MSHRs
       that limited real-time contexts hold together.
     - ``top_iso_mshr_reserve``, which passes.
   * - A limited pass of eye 0 waits in the compare stage at the reserve
       while eye 0's lead is still above two lines. Eye 1's passes queue
       behind it, and the lead-floor release applies only to eye 0's own
       passes, so eye 1 underruns though its owner is unlimited.
     - medium
     - Fixed. A real-time pass in the compare stage whose context is held
       by its own limits is released while either eye is below the lead
       floor.
     - ``tcache_leadfill`` (a held eye 0 pass released while only eye 1
       is below the floor, and kept while no eye is).
   * - A writeback quad issued before an owner change clears its mesh
       slot reaches the mesh stage after the change, when the slot is no
       longer in mesh mode, so its tile's vertices are not read.
     - medium
     - Decide a quad's mesh layers at issue and carry them with it, read
       the tile's rows for every slot that an issued quad uses, and fault
       the context that issued the read. Fixed: the capture banks are
       never cleared, so a quad issued before the change keeps its mesh
       mode and its tile entry's rows. The scheduler clears the slot in
       the eye's captures in the cycle the display banks are cleared, so
       quads issued after the change leave the layer out, and a tile read
       after it skips the layer's mesh.
     - ``top_rev_wb_owner_mesh``, ``mesh_be_cleared``. ``mesh_owner``
       covers display quads only.
   * - A thrashing weight-1 context keeps its turn while it waits for its
       own retires, about 1,100 walker cycles a round, so the others'
       share of walker time falls by about 70%. The 1024-cycle rule never
       fires, because the context retires a slot every 110 cycles.
     - medium
     - Charge the cycles in which a turn holds the walker idle to that
       context's deficit.
     - ``top_be_thrash``, a listed known failure.
   * - The round robin rules named the removed ``i_wb_hold`` input, the
       MSHR reserve had two boundaries, and a pass that takes two compare
       cycles is charged one pass or two depending on the sentence.
     - low
     - Fixed for the first two in the specification. The charge of a
       two-cycle pass is not yet stated.
     - Text only.

Review of the display read-throughput rules
-------------------------------------------

The rules for display read throughput (fill time, read IDs, MSHRs taken
per line, lateness judged at the output, overfetch and the reference
configuration) were reviewed from the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At 120 fills in flight the display's 21.1 bytes per clock in the
       quad rows allow about 364 cycles per fill, while the later of two
       reads drawn from 150 to 400 cycles averages 317 before any ID
       ordering. A fill of two reads on 12 in-order IDs takes about 380
       cycles, 96% of the need.
     - high
     - Open in part. Lendable IDs follow demand, the eye-buffer context
       may hold every MSHR with no read cap (``OUT_CAP`` 255), and the
       next-row prediction moves each sample by the exact step, which
       brings the quad rows to 1.07 fills per line. A line of 16 x 1
       texels filled by one burst was measured and read 1.49 fills per
       line against 1.26, so lines stay 8 x 2. Best-effort contexts are
       not yet held to one new MSHR while display misses wait.
     - ``tcache_rate``, ``top_target1_short`` and ``top_t1_shortfall``,
       listed known failures.
   * - Eye 0 skips row pair (y, y+1) and issues (y+2, y+3) on time. The
       output fills rows y and y+1 and then takes rows y+2 and y+3 as rows
       y and y+1, or drops them as late, so every later row pair is lost.
     - high
     - Fixed. The first slot after a skip carries the number of row
       pairs skipped, and the output counts those rows as filled and
       expects no pixels for them. A row pair is skipped when the eye's
       untaken quads at two cycles each and 128 cycles of latency no
       longer fit before its scan.
     - ``top_skip_sharpen`` and ``top_t1_shortfall``, listed known
       failures.
   * - After a skip the sharpen's held row y-1 has no row y below it, and
       row y+2 would be sharpened against row y-1.
     - medium
     - Fixed in the design and the model's sharpen. The sharpen emits its
       held row with its lower edge replicated and starts the next row
       pair with its upper edge replicated. ``top_skip_sharpen`` still
       fails because its stall makes the late row pairs arrive late
       rather than be skipped, so no sent row shows the replication.
     - ``top_skip_sharpen`` against the model's sharpen with skipped row
       pairs, a listed known failure.
   * - A read on a lent reserved ID never returns. The ID stays busy, and
       its owner, which may send only on its reserved ID, never sends, so
       its watchdog faults it for another context's read.
     - medium
     - Reserved IDs are never lent. Only the eight lendable IDs follow
       demand, each active real-time context keeping at least one.
     - ``make formal`` (read ID properties at depth 11), ``axi_rd_unit``
       (a hung lendable ID beside an idle best-effort context) and
       ``top_iso_hung_read``.

Review of the budget with a margin
----------------------------------

The plan was revised around a read budget with a 10% margin in latency, a
work-conserving best-effort round robin with allotments sized by weight,
lateness and the lead floor judged on the output lead, retry room checked
at issue, and synthesis runs held to fixed limits. The revision was
reviewed from the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - After vertical blanking the eye has written nothing for many line
       times, so a write rate taken over the last line times is zero. The
       first due row pair is judged late and skipped, nothing is written,
       and every later row pair is skipped too.
     - high
     - Open. The skip estimate still charges two cycles per untaken
       quad and 128 cycles of latency. A frame's first and last row pairs
       are never skipped. A rate timed only over cycles with quads
       outstanding was built and taken out again, because it filled the
       cold frame and later rows of previously passing tests.
     - ``top_target1_short_light`` (no skip, no fill),
       ``top_enable_mid_frame`` (enable in mid-frame, then across a
       vertical blank) and ``sched_skip``. ``top_t1_shortfall`` is a
       listed known failure.
   * - When the next frame's first row pair is issued, the line FIFO holds
       none of it, so a lead counted in complete lines is zero while the
       sink is still in blanking. A display context at its cap or waiting
       on IDs then has its passes filled with its fill colour in the top
       rows.
     - high
     - Changed. Each display output judges the lead floor on its complete
       lines and, before a frame's first beat, on the time left in the
       timed vertical blank, so a frame's first lines missing early in the
       blank raise no flag. The first frame after reset raises none before
       its first beat. Only a context held by its own bucket,
       ``OUT_CAP`` or an ``MSHR_CAP`` below 128 is released, so a context
       waiting on full ID lists or holding all 128 MSHRs is not.
     - ``out_display`` (the flag against the testbench's own model) and
       ``top_iso_mshr_reserve``, ``top_floor_beside``,
       ``top_lead_floor``, ``top_lead_floor_limited`` and
       ``top_lead_floor_reset_base`` (a base context at the reset caps that
       must show no fill colour), and the target 1 runs, which count
       released pixels as a miss of target 1.
   * - With weights 1:2:4 and a writeback of a mesh base plus a quad (up
       to 48 passes a group), the weight-1 context's seventh of the retry
       buffer or staging cannot hold one group. It gives up every turn,
       makes no progress and is faulted by its watchdog. A weight lowered
       at run time strands a suspended tile the same way.
     - high
     - Open. The round robin is not yet work-conserving, and the
       allotments are not yet sized by weight. A draft failed the share
       tests of the scheduler alone and was not taken into the design.
     - ``top_be_shares_mesh`` and ``top_be_weight_drop``, listed known
       failures, and ``sched_drr_idle``.
   * - A 16 x 1 line shape lets a mesh-mode slot's 25 x 7 texel footprint
       union touch up to 21 lines, more than the 16 banks, so such slots
       take two passes and a mesh base could need up to 130% of the slot
       rate.
     - medium
     - Open. Every layer still reads 8 x 2 lines. The rule is that a
       layer in mesh mode keeps 8 x 2 lines unless the slot budget
       carries its extra passes.
     - ``top_target1_margin`` and ``top_target1_mesh_short``, listed
       known failures.
   * - Four synthesis runs each under a limit of 8 GB need 28 GB together
       on a 24 GB machine, and two at a time make twelve runs of up to an
       hour take six hours.
     - medium
     - Fixed in the flow. ``make synth`` runs three jobs at once, holds
       each to 6 GB of address space and 45 minutes, and logs each job's
       time and peak memory. The tag stage is split into 16 identical
       bank instances that synthesize once.
     - ``make synth`` run to the end, which has not happened yet (known
       issues).
