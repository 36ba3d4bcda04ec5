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
       keys kept by same-value rewrites, writeback captures
   * - ``csr_sweep``
     - surface-key sweeps answered by a stub with random latency: fresh keys
       without a sweep, reuse after the wrap only once swept, a commit
       waiting on a slow sweep or on a key held by a capture in use, and a
       check of every commit against its key's history
   * - ``fault_unit``
     - capture priority, halt until clear, watchdog timing
   * - ``sched_walker``, ``sched_walker_tall``, ``sched_commit``,
       ``sched_commit_small``, ``sched_slack``, ``sched_drr``
     - walker order and coverage, YUV and background slots, writeback tiles,
       credits and suspension, commit cycles, lead order, DRR shares, the
       lead floor flag, writeback captures across commits, jobs of a
       real-time context
   * - ``sched_drr_retire``
     - DRR shares of three writeback contexts at weights 1, 2 and 4 when
       retires, taken in issue order on 40% of cycles, hold the contexts at
       their credit limit, and no retire slot lost to the wait
   * - ``sched_recover``
     - row pairs skipped after the sinks pass a stalled engine, never a
       frame's first or last, and the lead regained afterwards
   * - ``mesh_pos``
     - pixel-centre positions for display and writeback scales with no
       layer in mesh mode, no mesh read, reset in mid-traffic
   * - ``mesh_rt``, ``mesh_wide``, ``mesh_bank``
     - display slices with layers switched between mesh and homography
       mode at each frame, vertices far outside the panel, positions
       against an interpolation written in the testbench, reads out of
       order with 4 KB splits at 2160 pixels, a reset with reads in flight,
       no slice waiting for its mesh at full rate, and vertex banks
       reloaded while the previous slice drains slowly
   * - ``mesh_be``
     - writeback tiles at every scale interleaved between contexts and
       display row pairs, each read in the job's context
   * - ``mesh_err``
     - a read answered with SLVERR or DECERR releases exactly the quads
       of that layer whose slice or tile uses the failed rows
   * - ``mesh_halt``
     - no mesh read for a layer whose owner is halted or being reset
   * - ``xform_unit``, ``pdiv_unit``
     - homography and divide against integer models, threshold corners
   * - ``filt_unit``
     - formats, border and fill, YUV matrix, over step, composite with four
       fraction bits to sharpen and rounded to writeback, protected rules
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
       above the lead floor of its eye (see the bound below)
   * - ``tcache_sweep``
     - a surface key held by two contexts, swept with misses on it still
       filling, then given to a binding of other memory at the same texel
       positions, and a sweep of a key no line holds
   * - ``axi_rd_unit``
     - ID ownership and lending, each real-time context's share of the
       lendable IDs, a context left over its share when three more
       real-time contexts open, buckets, caps, a read that never returns,
       queue isolation and the limited-context output (below)
   * - ``ctxq_unit``
     - ring order, descriptor errors, context reset beside running contexts
   * - ``sharp_unit``, ``out_display``, ``out_writeback``
     - 3x3 arithmetic on the composite with four fraction bits, edges,
       skipped row pairs, line FIFO, underrun fill with stale rows dropped,
       blanking, layouts, writeback bursts and strobes at every scale and
       format, black protected pixels, error responses that fault one job
       while others complete, a context halted with its responses held
       while another context's job completes
   * - ``model_self``, ``model_vs_float``, ``model_vs_float_mix``,
       ``model_int_check``
     - the bit-exact model against hand-worked values, a second integer
       implementation and the floating-point model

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

``tcache_sweep`` fails when a sweep does not complete within 20,000
cycles, completes while slots on the key are inside, reads no line again
for the rebound key, or returns a texel of the old memory. A sweep of a
key that no line holds must complete within 20 cycles.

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

Top-level tests
---------------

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
   * - ``top_w_border``
     - W at and below the threshold
   * - ``top_pose_last_cycle``
     - a pose commit in the last cycle before a slice start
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
   * - ``top_iso_underrun_recover``
     - a read stall of sixteen line times, no filled line starting more than
       two lines after the stall ends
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
   * - ``top_latency_pose``
     - worst first-pixel latency over every warm slice of both eyes with a
       new pose before each slice boundary
   * - ``top_target1_short``, ``make target1``
     - target 1: base layer at 1.3x and a quarter-coverage quad layer,
       rotation up to 10 degrees per slice, latency 150 to 400 cycles,
       three writeback jobs, underruns, smallest lead, read bandwidth and
       bytes per pixel (``make target1`` at 2160 x 2160 over 64 slices)
   * - ``top_be_shares``, ``top_be_decerr``, ``top_be_thrash``
     - target 4 with the display running: shares at weights 1:2:4 over
       200,000 cycles, and the others' write bursts with and without a
       DECERR context or a context thrashing at 8x minification
   * - ``top_lead_floor``
     - a context limited to 2000 bytes per microsecond owning a full-panel
       RGB10A2 layer over another context's base layer, each pixel its
       texel or its fill colour, no underrun
   * - ``top_mesh_two_layers``, ``top_mesh_ca``, ``top_mesh_plain``,
       ``top_mesh_border``, ``top_mesh_offpanel``, ``top_mesh_wrap``,
       ``top_mesh_rebind``, ``top_mesh_writeback``
     - mesh mode beside homography, chromatic offsets, vertices outside
       the source, off-panel mesh layers, address wrap, mesh turned on,
       moved and off at frame boundaries, writeback of a mesh layer
   * - ``top_mesh_slverr``, ``top_mesh_decerr``
     - a failed mesh read faults the layer's owner only
   * - ``top_mesh_rate``, ``top_mesh_bytes_0deg``, ``top_mesh_bytes_10deg``
     - both outputs at one beat per clock in mesh and homography mode,
       read bytes per output pixel in mesh mode
   * - ``top_mesh_cache_rate``
     - slots per clock taken at the texel cache input in mesh and
       homography mode over warm frames, whenever a slot is offered and the
       cache output is ready (bound 0.95)
   * - ``top_target1_mesh_short``, ``make target1_mesh``
     - target 1 with the base layer of each eye in mesh mode
       (``make target1_mesh`` at 2160 x 2160 over 64 slices)
   * - ``model_vs_float_mesh``
     - target 3 on a barrel mesh with lateral colour and a random smooth
       mesh

Unless a test says otherwise, the top-level mesh tests use the reference
barrel mesh. Vertex (i, j) is placed at c + o (1 + 0.12 r\ :sup:`2`) s,
where c is the panel centre, o = (16 i, 16 j) - c, r\ :sup:`2` =
\|o\|\ :sup:`2` / (width / 2)\ :sup:`2`, and the channel scale s is 1.02,
1.0 and 0.98 for red, green and blue.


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
     - the tile rereads its vertices, and the job's context faults alone
