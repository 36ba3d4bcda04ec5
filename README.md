# Sylvite-LSR

Sylvite-LSR is a late-stage reprojection and layer-composition engine for a
standalone XR headset SoC. It warps up to four layers per eye with a 3x3
homography and a per-pixel perspective divide, composites them with
premultiplied alpha, sharpens the result and streams it to two display
outputs, four pixels per clock at a 450 MHz target. Eight hardware contexts
share it, each with its own stream ID, protection, read budget and
interrupt.

```
 APB4 ──► slr_csr ──► config, poses, bindings (double-banked)
             │
             ▼
 rings ◄── slr_ctxq ──► jobs ─┐
                              ▼
          slr_sched ──► slr_mesh ──► slr_xform ──► slr_pdiv ──► slr_tcache ──► slr_filt ─┬─► slr_sharp x2 ──► slr_out ──► AXI4-Stream x2
           ▲  slices, walker       12 (X,Y,W)     1/W, (u,v)       │  ▲               │                      │
           │                                                       ▼  │               └─► writeback ────────►│──► AXI4 write
           └──────────── line counters ◄───────────────── slr_axi_rd (16 IDs) ◄─► AXI4 read
                                slr_fault: error capture, halt and fill for each context
```

The specification is `doc/interface.rst` (ports, registers, number formats,
commit rules, and the outcome wherever requests meet). The plan's review
is in `doc/design_review.rst`, the tests in `doc/test_plan.rst`, and the
texel cache protocol in `doc/cache_protocol.rst`. The register header for
software is `include/slr_regs.h`.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit with its `.f` list; `rtl/slr.f` is the shipped build |
| `dv/` | testbenches, bus-functional models, reference models, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design documents (reStructuredText) |
| `include/` | C register header |
| `model/` | Murphi models of the texel cache protocol |
| `syn/` | Yosys elaboration script, ASAP7 synthesis and timing scripts, equivalence proofs of mutants in `syn/eqy/` |
| `scripts/` | mutant drawing, running and equivalence proofs |

## Use

The test command is `make lint elab test formal mutants`. `.ci/run` runs
these targets, with lint, elab and formal beside the tests, and prints the
time of each.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/slr.f`, waivers in `rtl/lint.vlt` with reasons |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests.list` in Verilator 5.052; `TESTS="a b"` selects some |
| `make formal` | the SymbiYosys proofs of `dv/formal` at small sizes, each failing on any result but PASS; sizes, depths and times are in `doc/test_plan.rst` |
| `make coverage` | every test in a build with line, branch and cover-point counters, then a report against 90% (outside CI, see known issues) |
| `make mutants` | the deliberate RTL faults of `dv/mutants.tsv`, each on a copy of the tree against its tests, or its equivalence proof under `syn/eqy/` |
| `make target1` | the target 1 run at 2160 x 2160 over 64 slices per eye (about 15 minutes, outside CI) |
| `make target1_mesh` | the same run with the base layers in mesh mode (outside CI) |
| `make synth` | ASAP7 synthesis of each unit in its own run of the OpenROAD flow's synthesis step, `SYNTH_JOBS` at a time (3 by default), then `repair_design` in OpenROAD on each unit netlist, then OpenSTA at 450 MHz at the slow corner on the buffered netlists linked under `slr_top`; prints cells, area and macros per unit, WNS, TNS, the 20 worst paths, the worst path out of and into each unit, the worst reset path into each unit, the unit outputs not driven from a flop, the `check_setup` result and the run time, and fails on any `check_setup` line; needs `FLOW_HOME` (outside CI) |
| `make model` | Murphi models with rumur (outside CI) |
| `make gate` | unit netlists of ASAP7 replayed in Icarus against traces of the RTL unit tests, or with `GATE_TOP` one top-level test with unit netlists in place of their RTL (outside CI, see Gate-level check) |
| `make pnr` | layout of every entry of `syn/pnr/layouts.txt` in the stock flow, two at a time, with its figures at both corners (outside CI, see Layout) |

Tests need Verilator, slang, Yosys, eqy, SymbiYosys and Python 3 with NumPy
and SciPy.
A test that misses a target prints a line `MISS tag: ...` for it and ends
with `TEST MISSED name: tags` in place of `TEST PASSED`. The post check of
`dv/post/`, where a test has one, can report a miss in the same way. Each
known failure is a line of `dv/known_failures.list` with the test name,
`miss=` and the tags it is excused for, and the reason (for example
`top_target1_short miss=underrun ...`). `make test` classifies every result
as follows.

| Result | Condition |
| --- | --- |
| `PASS` | exit status 0, `TEST PASSED`, no `MISS` line, and the post check passed |
| `KNOWN-FAIL` | exit status 0, `TEST MISSED`, no other failure, and every missed tag named in the test's entry |
| `FAIL` | anything else, with its reason |

A known failure does not fail the run. Any other failure of a listed test
does: an `ERROR` line, a pixel that differs from the model, an SVA
assertion or other `%Error`, a protocol monitor, the cycle watchdog, the
wall-clock time-out, or a miss under a tag that its entry does not name.
The same rule decides whether a test kills a mutant. `make test` starts
with `python3 scripts/known_failures.py check`, which rejects a list line without a name,
`miss=`, a tag or a reason, a name listed twice and a name that is in no
test list.

## Status

The design runs display frames and writeback jobs through the real
registers, mesh fetch, cache and read master, compared pixel by pixel with
the bit-exact reference model. Each unit has its own tests, and the texel
cache has a testbench of its own.

| Feature | State |
| --- | --- |
| APB4 registers, eight context pages, shadow and double-banked poses and bindings, access checks, interrupts | built, tested (`csr_*`, `top_iso_irq`) |
| Slot ownership: a slot that changes owner is cleared, a binding commit takes only the writer's own slots | built, tested (`csr_commit`, `top_iso_owner`) |
| A pose commit requested while a binding commit that changes `ENABLE` or `MESH` of a slot of the eye is pending is taken at the frame commit with it, and `STATUS` shows such a pending commit per eye | built, tested (`csr_commit`, `top_warp_mode_commit`, `top_rev_bind_pose`) |
| Surface keys that step only on a changed surface, swept from the cache before reuse | built, tested (`csr_sweep`, `tcache_sweep`, `top_iso_surface_keys`) |
| Slice scheduler by lead, walker of 6 x 2 pixel groups with per-pixel coverage, real-time issue paced in output quads, pose and binding commits, row-pair skipping after a stall | built, tested (`sched_*`, `top_group_*`, `top_iso_underrun_recover`) |
| Best-effort deficit round robin charged in lookup passes, tiles, credits and suspension, writeback captures (two per eye) | built, tested (`sched_drr`, `sched_drr_pass`, `sched_drr_retire`, `top_be_shares`, `top_wb_capture*`) |
| Mesh fetch into a double-banked vertex buffer with each vertex row read once per frame, the layers of a fetch read side by side, writeback tile vertices fetched into two tile entries before the tile is issued, at most two mesh reads per context, bilinear mesh interpolation of twelve positions per clock, pixel centres of group slots, mesh read faults | built, tested (`mesh_*`, `top_mesh_*`) |
| Homography, 12 triples per clock, and the perspective divide with border decision | built, tested (`xform_unit`, `pdiv_unit`) |
| Texel cache: 16 banks, folded set index, 128 MSHRs shared by the banks with merging, pins, next-row replacement that evicts predicted display lines newest first, per-eye queues, a best-effort queue and retry buffer per context, best-effort groups started only with every line valid and staged when a set needs more ways than the mask, caps, lead-floor fill, key sweep | built, tested (`tcache_*`) |
| AXI4 read master: per-context queues, ID pool with per-context ownership, reserved IDs never lent and the lendable IDs split by each real-time context's reads waiting and outstanding, token buckets, caps, limited-context output | built, tested (`axi_rd_unit`) |
| RGBA8, RGB10A2 and YUV 4:2:0 filtering, premultiplied-alpha over, protected tag, groups composited from homography group slots, mesh quad slots and YUV layers and handed on one quad per clock | built, tested (`filt_unit`, `top_yuv420*`, `top_group_mix`) |
| 3x3 sharpen per eye on the composite with four fraction bits | built, tested (`sharp_unit`, `top_sharp_*`) |
| Display outputs, both layouts, underrun fill, protected blanking, frame start held until the frame's first lines are in the line FIFO | built, tested (`out_display`, `top_*`) |
| Writeback master at scales 1 to 1/8 in RGBA8 and RGB10A2, write errors, protected pixels black | built, tested (`out_writeback`, `top_wb_*`) |
| Writeback staging queue of 128 quads per context with staging entries kept by the scheduler from issue, separate display and writeback output buffers in the filter, shared write queue of three row pairs, write cap of 64 bursts per context | built, tested (`out_writeback`, `filt_unit`, `sched_stage`, `top_wb_reset_staged`); `top_weak_bresp_hold`, `top_wb_hold_release` and `top_weak_wq_share` fail on the other contexts' write bursts |
| Descriptor rings, context reset, watchdogs, fault capture and containment | built, tested (`ctxq_unit`, `fault_unit`, `top_iso_*`, `top_decerr`) |
| Block reset at every port | built, tested (`top_iso_block_reset`, `top_reset_mid`, `top_apb_after_reset`) |

Measured results, each from `make test` on the test named unless another
target is named:

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Channels within 1 LSB of the floating-point model, homography warps, two layers, sharpen | 99.5% | 100% (smallest share) | `model_vs_float`, `model_vs_float_mix` |
| Channels within 1 LSB, YUV case of odd size | 99.5% | 100% | `model_vs_float_mix` |
| Channels within 1 LSB, mesh cases | 99.5% | 99.91% red of the colour mesh, 99.89% red of the barrel mesh, 100% smooth mesh | `model_vs_float`, `model_vs_float_mesh` |
| Channels within 1 LSB, design YUV frames with saturated chroma | 99.5% | 100% | `top_yuv420`, `top_yuv420_sited` |
| Channels within 1 LSB, design frames of the reference barrel mesh and of a mesh with per-channel offsets | 99.5% | 99.95% and 99.98% on blue, max 1.07 LSB | `top_mesh_float`, `top_mesh_ca_float` |
| Largest error against the floating-point model | 4 LSB | 1.22 LSB (barrel mesh) | `model_vs_float_mesh` |
| Design frames against the bit-exact model | 0 LSB | 0 LSB | every `top_*` test |
| Random scenes, every display pixel of every frame against the bit-exact model, 8 episodes per seed | 0 LSB | 0 LSB on 60, 60 and 60 frames, with the slots released below the lead floor (30, 859 and 3,526) in their owners' fill colours; 3, 12 and 17 of them with underrun beats (874, 963 and 3,548 beats) | `top_random_seed1` to `top_random_seed3` |
| First pixel of a warm slice, static pose | 300 cycles | 107 cycles worst | `top_latency` |
| First pixel of a warm slice, static pose, best-effort writeback running at every slice start | 300 cycles | 117 cycles worst | `top_latency_wb` |
| First pixel of a warm slice, new pose every slice, worst over every slice | 300 cycles | 103 (eye 0), 98 (eye 1), 93 in mesh mode | `top_latency_pose`, `top_latency_pose_mesh` |
| Underrun beats of each of 4 frames from a cold start, 128 x 128 panels, one RGBA8 layer per eye, context at the reset caps | 0 | 0 on both outputs (6,134 to 6,920 of 8,192 at the former reset caps of 32) | `top_start_underrun` |
| Underrun beats over 8 slices of frame 1, 2160 x 128 panels, reference load (6.94 GB/s before overfetch), reference configuration | 0 | 35,516 and 38,640 of 138,240 | `top_target1_short` |
| Pixels released below the lead floor over 8 slices of frame 1, reference load, reference configuration | 0 | 0 and 0 of 276,480 | `top_target1_short` |
| Underrun beats over 8 slices of frame 1, 2160 x 128 panels, lighter load (3.31 GB/s before overfetch) | 0 | 0 and 0 of 138,240 | `top_target1_short_light` |
| Read bytes per output pixel at the reference load | none stated | 7.72 for the display contexts, 7.84 with writeback | `top_target1_short` |
| Underrun beats over 64 slices per eye of frame 1, 2160 x 2160 panels, reference load | 0 | 306,485 and 325,501 of 1,105,920, none in slices 0 to 34, 8.37 GB/s read by the display contexts, no released pixel | `make target1` |
| Read bytes per output pixel, full-width RGB10A2 layer, 0 and 10 degrees | none stated | 2.57 and 2.60 (2.00 and 2.43 with quad slots) | `top_bytes_0deg`, `top_bytes_10deg` |
| Read bytes per output pixel in mesh mode, 0 and 10 degrees | none stated | 3.21 and 3.33 (2.99 and 3.21 with quad slots) | `top_mesh_bytes_0deg`, `top_mesh_bytes_10deg` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles, scheduler alone | within 5% | 0.1430, 0.2858, 0.5712 | `sched_drr` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles, staging entries freed 400 cycles after the retire, scheduler alone | within 5% | 0.1425, 0.2861, 0.5714 | `sched_drr_stage` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles, display running | within 5% | 0.1454, 0.2877, 0.5669 with no underrun beat | `top_be_shares` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles, display running, write responses 400 cycles late | within 5% | 0.1439, 0.2908, 0.5653 | `top_be_shares_slow_writes` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles, write responses 1,600 cycles late so that the write cap holds, cheap reads | within 5% | 0.1573, 0.3123, 0.5304 over 11,686 write bursts, every context at its cap of 64 (0.1430, 0.2836, 0.5734 at 400 cycles, where the cap was never reached) | `top_weak_wb_latency` |
| Display slots per clock in the quad rows at the reference load, texel cache unit | 0.324 needed | 0.404 with the least loaded ID, 0.392 with the ID idle longest (0.338 before the set hash and the next-row prediction by the exact step) | `tcache_rate` |
| Fills per distinct line in the quad rows at 10 degrees, texel cache unit | at most 1.10 | 1.07 with the least loaded ID, 1.09 with the ID idle longest (1.26 and 1.28 before) | `tcache_rate` |
| Texel cache hit rate in slots per clock | 1 | 0.993 | `tcache_basic` |
| Texel cache input slots per clock in mesh and homography mode, warm, output ready | 1 | 1.00 and 1.00 | `top_mesh_cache_rate` |
| Underrun beats over 8 slices of frame 1, reference load with mesh-mode base layers | 0 | 108,688 and 105,294 of 138,240, 8.55 read bytes per output pixel | `top_target1_mesh_short` |
| Eye and best-effort slot rates with a blocked best-effort context | at least 0.98 of the free rate | unchanged (0.3320 each) | `tcache_retry` |
| Read watchdog halt after the first cycle without progress | C_WATCHDOG x CYCLES_PER_US + 1 | 601 cycles at 6 x 100 | `top_iso_watchdog` |
| Last filled line after a 16-line read stall | at most 2 lines after it ends | 1 line | `top_iso_underrun_recover` |
| Context reset: RESET_DONE after the later of the request and the last response to the context | at most 32 cycles after the last drain event | 24 cycles, before the stand-in row that bounds the last retire | `top_iso_ctx_reset` |
| Worst slack of the whole design at 450 MHz, slow corner | 0 ps or more | not measured, `make synth` has not run to the end on this tree (known issues); every module buffered alone on this tree meets 450 MHz, and the tag stage with two of its banks linked gives -377.5 ps | `make synth`, stopped (see Synthesis) |
| Worst slack of one homography lane, its netlist timed alone | 0 ps or more | +943.8 ps, 27,594 cells, 3,657 um^2 (+394.3 ps, 35,697 cells and 4,382 um^2 before the products were kept in carry-save form) | lane run, see below |
| Worst slack of one divide lane, its netlist timed alone | 0 ps or more | +863.5 ps, 39,333 cells, 5,333 um^2, 4,768 flops | lane run, see below |

### Synthesis

`make synth` runs the flow's synthesis step once for each unit and once
for the glue of `slr_top` with every unit left as a black box. Each unit
netlist is then buffered and sized in OpenROAD (`syn/repair.tcl`) before
it is timed. The buffers of synthesis are removed (`remove_buffers`),
every port gets a buffer (`buffer_ports`), and the resizer's
`repair_design -pre_placement` repairs slew, capacitance and fan-out.
Nothing is placed at that point, so wires count as zero length. The glue
is not buffered, because its units are black boxes there. The buffered
netlists are linked under `slr_top` and timed as one design in OpenSTA.
The timing is not taken from the flow's floorplan step. The OpenSTA run
prints its memory after each step (`sta: memory` in `sta.log`), and the
run prints its peak, so you can see which step needs the memory.

A unit built of identical lanes is synthesized as one lane in a run of
its own, with the lanes left as black boxes in the run of the unit. These
modules are synthesized apart:

| Unit | Modules synthesized apart (instances) |
| --- | --- |
| `slr_pdiv` | `slr_pdiv_lane` (12) |
| `slr_xform` | `slr_xform_lane` (12) |
| `slr_filt` | `slr_filt_bilinear` (48), `slr_filt_matrix` (36, the colour matrix of one channel), `slr_filt_blend` (48, one layer into one channel) |
| `slr_tcache` | `slr_tcache_tags`, `slr_tcache_tag_bank` (16 in the tag stage), `slr_tcache_mshr`, `slr_tcache_out`, `slr_tcache_texel` (48 in the output stage), `slr_tcache_foot`, `slr_tcache_pass`, `slr_tcache_group` |

Such a unit is then buffered flat with the netlists of its lanes read
beside it, so the buffered unit and the timing hold every lane. A lane is
also buffered alone, for its own worst slack. The tag stage and the
output stage of the cache are not buffered alone, because their banks and
texel selects are read only in the flat buffering of `slr_tcache`.

Each synthesis run and each buffering run is held to 2,700 s
(`SYNTH_SECONDS`), and each synthesis run to 6 GB of address space
(`SYNTH_MEM_MB`), so that three runs at once (`SYNTH_JOBS`) fit a machine
of 8 cores and 24 GB. A run past either limit fails `make synth`.

The synthesis SDC (`syn/asap7/constraint.sdc`) has the clock and port
budgets of the layout SDC and times the reset like any other input. The
reset is synchronous, and every unit netlist gets its reset buffer tree
from `repair_design` before it is timed. Note that `repair_design
-pre_placement` orders the loads of a net by required time, so a change of
the SDC exceptions changes the buffered netlists, and the units must be
buffered again (`--repair`) before their figures are compared.

Before the slack figures, `syn/sta.tcl` runs `check_setup` for
unconstrained endpoints, unclocked flops, multiple clocks, combinational
loops and generated clocks. `syn/report.py` prints its warnings and the
first 20 pins they list, and any line of it fails `make synth` once the
figures are printed. The report also gives the worst path from `i_rst_n`
into each unit beside the worst paths out of and into it.

`make synth` times the slow corner only. The register-file tiles
(`fakeregfile_32x46`, `fakeregfile_64x64` and `fakeregfile_128x64`) have a
typical Liberty view only (tt_1.0_25.0, with flat tables), and
`syn/asap7/config.mk` gives that view to both corners. Paths that start or
end at a tile are therefore timed with typical tile arcs in `make synth`
and at both corners of `make pnr`, and the slow and fast corner figures do
not cover the tiles themselves.

You can synthesize and buffer a single module, for example one lane, with
`SYNTH_WORK=build/lane bash syn/run_synth.sh --unit slr_xform_lane`. The
run prints the worst slack of the module alone after buffering, and
`build/lane/slr_xform_lane.repair.log` holds the slack before and after
buffering and the ten worst endpoints. To buffer a netlist that is already
synthesized again, use `--repair slr_xform_lane` in place of `--unit`.

#### Figures

`make synth` on this tree has not run to the end. One run (`SYNTH_JOBS=3`)
was stopped after 68 minutes to give the machine to a test run, while
`slr_csr`, `slr_sched` and `slr_mesh` were in synthesis. It had shared the
machine with test builds and layouts (load average 8 to 30 on 8 cores), so
its times are above an idle machine's. Every run it finished kept within
the limits. It gave these figures:

| Module | Instances | Cells | Area (um^2) | Synthesis (s, peak MB) | Buffering (s, peak MB) | Buffered area (um^2) | Worst slack alone, buffered (ps) |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `slr_filt` without its lanes | 1 | 171,146 | 25,461.2 | 469, 628 | flat only, not reached | | |
| `slr_tcache_out` without its texel selects | 1 per `slr_tcache` | 133,756 | 24,144.4 | 530, 790 | flat only, not reached | | |
| `slr_tcache_texel` | 48 per `slr_tcache_out` | 7,484 | 814.7 | 99, 182 | 101, 280 | 1,412 | +338.1 |
| `slr_tcache_pass` | 1 per `slr_tcache` | 73,591 | 8,255.0 | 930, 287 | 243, 534 | 9,001 | +132.0 |
| `slr_tcache_tag_bank` | 16 per `slr_tcache_tags` | 61,671 | 8,072.5 | 667, 395 | 88, 432 | 8,493 | +366.3 |
| `slr_tcache_mshr` | 1 per `slr_tcache` | 50,829 | 6,558.6 | 375, 526 | 116, 439 | 7,079 | +142.4 |
| `slr_pdiv_lane` | 12 per `slr_pdiv` | 39,963 | 5,405.5 | 323, 264 | 301, 345 | 5,676 | +730.0 |
| `slr_xform_lane` | 12 per `slr_xform` | 30,772 | 3,991.7 | 447, 262 | 225, 307 | 4,205 | +857.4 |
| `slr_tcache_tags` without its banks | 1 per `slr_tcache` | 10,990 | 1,504.2 | 190, 173 | flat only, not reached | | |
| `slr_ctxq` | 1 | 9,287 | 1,402.4 | 165, 171 | 984, 239 | 1,571 | +137.4 |
| `slr_filt_bilinear` | 48 per `slr_filt` | 4,563 | 542.9 | 62, 172 | 102, 207 | 591 | +597.7 |

Runs of single modules on this tree (`bash syn/run_synth.sh --unit
<module>`, each beside other synthesis runs and test builds) give these
figures for modules that the stopped run did not reach:

| Module | Cells | Area (um^2) | Buffered area (um^2) | Worst slack alone, buffered (ps) | Worst path |
| --- | --- | --- | --- | --- | --- |
| `slr_sched` | 38,461 | 4,767.7 | 5,240 | +260.8 | `i_lines_consumed` through the compare with its registered copy to `o_pose_flip` |
| `slr_tcache_foot` | 22,397 | 2,445.3 | 2,840 | +237.3 | input register to `o_tap` |
| `slr_tcache_group` | 6,571 | 865.3 | 949 | +786.0 | `i_ctx_halted` to `o_ready` |
| `slr_filt_matrix` | 5,930 | 715.7 | | +227.0 | product flops through the sum and clamp to `o_color` |
| `slr_filt_blend` | 1,866 | 250.3 | | +815.0 | |
| `slr_tcache` without its sub-blocks | 265,603 | 183,562.0 | | not buffered | |

The `slr_tcache` row was taken before the glue's copies of the way masks
and `BE_MSHR_MAX` were dropped again in favour of the tag stage's own
copies, so the glue now has fewer flops than it shows.

The units that this tree does not change (`slr_csr`, `slr_mesh`,
`slr_sharp`, `slr_axi_rd`, `slr_out`, `slr_fault`, and `slr_xform` and
`slr_pdiv` without their lanes) were last synthesized and buffered on
earlier trees. Those runs gave a worst slack alone of +505.5 ps
(`slr_csr`), +167.1 ps (`slr_mesh`), +677.5 ps (`slr_sharp`), +361.4 ps
(`slr_axi_rd`), +149.8 ps (`slr_out`), +991.6 ps (`slr_fault`), +874.4 ps
(`slr_xform` with its lanes) and +730.0 ps (`slr_pdiv` with its lanes).

After that run, `slr_tcache_group`, `slr_tcache_foot` and the glue of
`slr_tcache` were synthesized in the same work area (`--unit`, giving
+786.0 ps and +237.3 ps alone for the first two), and the flat buffering
of `slr_tcache` was started with `--repair slr_tcache` beside a test run
(load average about 12 on 8 cores). Before buffering, the flat unit gave
a worst slack of -1714.2 ps. The buffering was then ended by the limit of
2,700 s, at 8.5 GB, so the flat unit has no buffered figure.

These parts of `make synth` have no figure on this tree:

- the flat buffering of `slr_filt`, `slr_pdiv`, `slr_xform` and
  `slr_tcache` with their lanes, so `slr_tcache_tags` with its banks and
  `slr_tcache_out` with its texel selects have no worst slack alone;
- the OpenSTA run of the linked design, so the design has no WNS, TNS or
  area from one netlist. Earlier OpenSTA runs of the linked design were
  ended at 10 to 13.5 GB on a shared machine, and no run has shown how
  much memory it needs.

The tag stage with its banks was timed once in OpenSTA, on its glue
netlist of synthesis linked with two of the buffered bank netlists (banks
0 and 15), at 0.5 GB. The other 14 banks were left out, so their paths and
loads are missing. It gives -377.5 ps, on paths from the set register of
a bank through the way compare and the miss counts of the glue to
`o_mark_count`, `o_ready` (-294.7 ps) and `o_park` (-275.0 ps). The glue
had only the buffers of synthesis there. One unbuffered OpenSTA run of the
flat `slr_tcache`, with `slr_tcache_out` and `slr_tcache_pass` left out
and an earlier glue, gave -2487.3 ps, on the path from the pass context
register of the tag stage through a bank's way compare and the commit to
`o_park` and the retry counters of the glue. Single unbuffered nets make
up 857 to 2,183 ps of its worst paths, so it does not stand for buffered
timing.

### Gate-level check

`make gate` runs unit netlists of ASAP7 in Icarus against the RTL unit
tests. Neither the RTL nor its unit testbenches compile in Icarus 13
(assignment patterns, concurrent assertions, unpacked structs and queues
of structs), so the RTL side runs in Verilator as in `make test`. Each
check builds the unit test of `dv/tests.list` with a recorder bound to one
module (`dv/gate/gate_harness.py`), which writes the module's ports at
every rising clock edge. The trace then drives the module's buffered
netlist (`1_3_repaired.v`) in Icarus, with the `*RVT*.v` and `empty.v`
cell models from `$FLOW_HOME/platforms/asap7/verilog/stdcell` and the
register-file tile models of `dv/gate/slr_gate_macros.v`. The flow's own
Verilog models of the tiles have one address port, which does not match
the separate read and write pins of the tiles' LEF and Liberty files, so
the bench uses its own.

The checks are listed in `dv/gate/gate.list`. Each netlist is copied
into `build/gate/netlists` from the first work area of
`syn/run_synth.sh` that holds it. A check fails when its netlist is
missing.

| Variable | Effect |
| --- | --- |
| `GATE_SYNTH_WORK` | work areas of `syn/run_synth.sh` searched for netlists ahead of `build/syn` |
| `GATE_CHECKS` | checks to run, by test or module name (every line of `dv/gate/gate.list` by default) |
| `GATE_TIMEOUT` | wall-clock limit in seconds of each RTL run and each replay (7,200 by default) |
| `GATE_MAX_CYCLES` | replay only the first cycles of each trace |
| `GATE_REPLAY_ONLY` | replay the traces of an earlier passing RTL run |
| `GATE_TOP`, `GATE_TOP_UNITS` | run one top-level test with unit netlists in place of their RTL (see below) |

The rules of a check are these:

- Every flop of the netlist starts unknown. From the first cycle after
  the first reset, every output bit must be known and equal to the RTL on
  every cycle.
- On the first cycle after the first reset, every control output must be
  known. A control output is any output that `dv/gate/gate.list` does not
  name as data. The replay prints how many control outputs and bits were
  known on that cycle, and any unknown bit fails the check (`RESET X`).
- A data output named with its valid in `dv/gate/gate.list` (for
  example `o_rd_req@o_rd_req_valid`) is compared while the RTL asserts
  that valid. A vector valid splits the data into one slice per bit.
- A data output named with `@fill`, and every output of a module
  without a reset, is compared from the first cycle on which all its bits
  are known. That cycle must come within 1,000 cycles.
- A copy of the first 600 cycles of the trace with one output bit
  flipped at cycle 500 must fail.
- A copy of the first 600 cycles with the reset held off must fail the
  reset check, which shows that the check sees flops that were never
  reset.
- A tile model writes unknown data into every word that an unknown write
  enable or address could reach, and returns unknown data for an unknown
  read enable or address. Every tile starts unknown.
- A netlist with tiles must write and read at least one of them. The
  replay prints how many tiles were written and read.
- A replay that reaches `GATE_TIMEOUT` fails. It prints the last cycle
  count it reached, in steps of 1,000 cycles.

Before the netlists, `dv/gate/tile_check.py` replays each of the three
tile models alone against a reference model in Python, over 4,000
cycles of masked writes and reads with about one read in five at the
address written on the same edge. The reference trace must pass, and two
altered traces must fail: one that expects the new word on such a read,
and one with a write under an unknown enable. This check does not count
as a netlist check, so `make gate` still fails when no netlist was
checked.

The rows marked `make synth` come from the netlists of a `make synth`
run on an earlier tree, read through `GATE_SYNTH_WORK`. The rows marked
earlier come from the run before it and predate the reset check. `make
gate` has not been run on this tree, so no row covers the modules of the
texel cache, the scheduler or the filter as they are now. Each check ran alone (`GATE_CHECKS`), so the
table is not the output of one `make gate`.

| Check | Netlist | Made by | Cell instances | Tiles | Cycles | Control outputs known after reset | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `fault_unit` | `slr_fault` | `make synth` | 6,866 | 0 | 50,612 | 3 outputs, 400 bits, at cycle 4 | pass, every output compared on every cycle (1,162 s of Icarus) |
| `ctxq_unit` | `slr_ctxq` | `make synth` | 10,983 | 0 | 6,735 | 10 outputs, 179 bits, at cycle 4 | pass, `o_job`, `o_rd_req` and `o_desc_err` under their valids (18 s of Icarus) |
| `axi_rd_unit` | `slr_axi_rd` | `make synth` | 91,337 | 24 | first 3,000 of 163,437 | 13 outputs, 51 bits, at cycle 5 | pass, the AR payload, `o_err` and `o_rsp` under their valids, 21 tiles written and 14 read (102 s of Icarus) |
| `out_writeback` | `slr_out` | `make synth` | 74,141 | 164 | first 3,000 of 12,067 | 24 outputs, 286 bits, at cycle 5 | pass, the AW and W payloads and `o_err` under their valids, 28 tiles written and read (37 s of Icarus) |
| `out_display` | `slr_out` | `make synth` | 74,141 | 164 | first 3,000 of 91,639 | 24 outputs, 286 bits, at cycle 4 | pass, payloads under their valids as above, 16 tiles written and read (29 s of Icarus) |
| `mesh_pos` | `slr_mesh` | `make synth` | 171,308 | 132 | first 3,000 of 40,591 | 9 outputs, 10 bits, at cycle 3 | fail, every compared output bit matched but no tile was written (624 s of Icarus) |
| `sharp_unit` | `slr_sharp` | `make synth` | | 54 | | | not run, buffering failed in `make synth` |
| `tcache_basic`, first and last of the 16 banks | `slr_tcache_tag_bank` | | | | | | not run, no netlist |
| `filt_unit` | `slr_filt_bilinear`, first and last of the 48 filters | earlier | 4,872 | 0 | 24,141 each | no reset and no control output | pass, from cycle 5 |
| `xform_unit` | `slr_xform_lane`, lane 0 | earlier | 31,678 | 0 | 22,740 | | pass, from cycle 6 (564 s of Icarus) |
| `pdiv_unit` | `slr_pdiv_lane`, lane 0 | earlier | 40,882 | 0 | first 6,000 of 22,252 | | pass, from cycle 32 (207 s of Icarus) |
| `tcache_basic` | `slr_tcache_mshr` | earlier | 56,321 | 0 | 27,291 | | pass, `o_fill`, `o_rd_req`, `o_done_bank` and `o_done_line` under their valids (310 s of Icarus) |

The first replays of `slr_mesh`, `slr_axi_rd` and `slr_out` compared
every output on every cycle. Every valid was known on leaving reset, and
the reset check failed on payload outputs whose flops have no reset:
`o_out`, `o_rd_req` and `o_vtx_done_entry` of `slr_mesh` (763 bits), the
AR payload, `o_err` and `o_rsp` of `slr_axi_rd` (112 bits), and the AW
and W payloads and `o_err` of `slr_out` (387 bits). `dv/gate/gate.list`
now names each of them as data under its valid, and the rows above were
measured so. The AXI payloads are then compared exactly when the valid
is asserted, as the AXI protocol requires.

The `mesh_pos` check fails on the tile rule. In its first 3,000 cycles
72 of the 132 vertex-buffer tiles are read and none is written, because
that test sends no read request and so no vertex fill. Its outputs match
the RTL on every compared bit, with the unwritten words never reaching a
compared output. A mesh test that fetches vertices is needed to exercise
the tiles. The `slr_sharp` netlist has none, because its buffering failed
in that `make synth` run. The replays were cut to 3,000 cycles
(`GATE_MAX_CYCLES=3000`) to finish on a machine with a load average of
20 to 40 on 8 cores, so the rest of each trace was not replayed.

The tag stage is built of 16 instances of `slr_tcache_tag_bank`,
whose check replays the first and the last bank. That check and a check
of `slr_tcache_out` have not been run.

The divide lane was replayed with `GATE_MAX_CYCLES=6000`, because a whole
trace of the homography lane once did not finish within an hour of Icarus
on a loaded machine. A replay of the whole divide-lane trace reached its
time limit of 800 s after more than 20,000 of its 22,252 cycles with no
mismatch, and counts as failed. The lanes have no valid output of their
own, so `o_trip` and `o_uv` are checked from the first cycle they are
known. The filter has no reset, so its output is checked the same way.

#### Top-level test on netlists

The RTL top and its testbenches do not compile in Icarus, so a top-level
test on netlists can run only in Verilator on this machine. Verilator has
no unknown values and reads no UDPs, so `make gate` with `GATE_TOP` set
first rebuilds each netlist of `GATE_TOP_UNITS` from the cell functions
of the ASAP7 Liberty files in Yosys (`read_liberty -ignore_miss_func`,
then `flatten`). It then builds the test named by `GATE_TOP` from its own
file list, with those netlists in place of their RTL files, the tile
models of `dv/gate/slr_gate_macros.v` and `SLR_GATE_TOP` defined. The
test passes as in `make test`, and the unit checks are skipped in that
mode. For example:

```
GATE_SYNTH_WORK=<synthesis work area> GATE_TOP=top_e2e_rgba8 \
  GATE_TOP_UNITS="slr_fault slr_ctxq slr_tcache_mshr slr_sharp slr_out" make gate
```

Such a run shows that the netlists work inside the whole design. It
cannot show the reset behaviour, because Verilator starts every flop at
a random value, so the reset check is made on each unit in Icarus. A
whole gate-level top would need a buffered netlist of every unit, and
the flat `slr_tcache`, `slr_filt`, `slr_pdiv` and `slr_xform` have not
been buffered on this tree.

No top-level test has passed on netlists. One build of `top_e2e_rgba8`
with `slr_ctxq` and `slr_tcache_mshr` as netlists got through the Yosys
step and was ended by the out-of-memory killer inside Verilator at
1.7 GB, while the machine had no memory free. It was not run again.

### Layout

`make pnr` lays out every entry of `syn/pnr/layouts.txt` in the stock flow
with `syn/pnr/config.mk`, which takes the synthesis settings of
`syn/asap7/config.mk`. Each entry is synthesized by the layout flow's own
synthesis step in a clean work folder, then placed and routed with room
for its register-file tiles and their halos. Two entries run at a time
(`PNR_JOBS`), smallest first, and the target fails when any entry fails
in the flow or misses a check.

Each entry of the list gives a module, its kind and its core utilization,
then parameters of the module (`NAME=value`), defines (`+NAME`) and parts
taken out (`-module`). The kinds are as follows.

| Kind | Layout |
| --- | --- |
| `whole` | a unit of the design as it is built, at any size |
| `part` | one sub-module of a unit, with the parameters of its instance |
| `glue` | a unit or sub-module with the parts named in its entry taken out and their connections made ports |
| `reduced` | a unit built smaller (fewer contexts, lanes, banks, lines or entries) by parameters or by a define that its package reads |

A part, a glue and a reduced size must synthesize to at most 40,000
cells, and the entry fails before placement when it does not. A reduced
entry also fails when no RTL file reads its define, because the unit
would then be built at full size. Parameters reach the module through the
flow's `VERILOG_TOP_PARAMS`, which the slang front end takes as
expressions, so a width can be given as `$bits(slr_pkg::pose_t)`. A glue
is synthesized with its parts as black boxes, and `syn/pnr/glue.tcl` then
takes each part instance out with Yosys `expose -evert`, so that every
connection of a part becomes a port of the glue. The clock of a part is
dropped, because the glue only passes it on.

A part or a glue laid out alone gets the port budgets of the SDC on its
ports, as a unit does. Its paths to and from the other parts are
therefore timed against those budgets, not against the logic on the other
side.

The utilization of an entry is below 40% where its pins need more die
edge than 40% gives, because the pin placer stops when the pins do not
fit. A pin takes about 0.1 um of die edge (the 2,061 pins of `slr_fault`
needed 197.9 um). A glue has few cells and many ports, so its utilization
is a few percent or less.

The SDC `syn/pnr/constraint.sdc` keeps the port budgets of synthesis,
with minimum and maximum input and output delays on every port but the
clock. It times the reset like the synthesis SDC. Setup and hold are
checked at both the slow corner (WC) and the fast corner (BC).

After the final report, `syn/pnr/corners.tcl` writes to `6_corners.rpt`
the setup and hold slack of each corner, because the flow's reports give
only the worst over both corners. It also counts the connected signal
nets that have no wire, and lists the ports without an input or output
delay and the endpoints without a check (`check_setup`).
`syn/pnr/pnr_report.py` prints routed nets, DRC count, area,
utilization, WNS, TNS and hold slack at each corner and power. It fails
the entry on any missing section, an unrouted net, a DRC violation,
negative setup or hold slack at either corner, or an unconstrained port
or endpoint.

| Variable | Effect |
| --- | --- |
| `PNR_UNITS` | entries of `syn/pnr/layouts.txt` to lay out (every entry by default) |
| `PNR_JOBS` | entries laid out at a time (2 by default) |
| `PNR_WORK` | work area of the flow (`build/pnr` by default) |
| `NUM_CORES` | threads of each flow step |

Each unit is laid out as the table shows. The cell counts of whole units
come from `make synth`, and those of parts, glue and reduced sizes from
the layout flow's synthesis step. A unit of identical lanes or eyes is
covered by one layout of its lane, and a module with a parameter that
differs between its instances by one layout of each value.

| Unit | Cells | Entries of `syn/pnr/layouts.txt` (cells) |
| --- | --- | --- |
| `slr_fault` | 6,229 | `slr_fault` whole, at 35% for its 2,061 pins |
| `slr_ctxq` | 9,287 | `slr_ctxq` whole, at 30% for its 2,776 pins |
| `slr_sched` | 38,461 | `slr_sched` whole |
| `slr_out` | 66,695 | `slr_out_disp` (15,645, both eyes), `slr_out_wb` (36,630) and `slr_out_glue` (3,078, of which 3,066 are feed-through buffers, and 6,508 port bits) |
| `slr_csr` | 158,834 | `slr_csr_glb` (4,374), `slr_csr_ctx` (1,641, every context), `slr_csr_sweep` (326), `slr_csr_bind_eye0` and `slr_csr_bind_eye1` (27,229), `slr_csr_pose_bank` (28,407, the `slr_csr_bank` of either eye's pose), `slr_csr_pose_glue_eye0` and `slr_csr_pose_glue_eye1` (23,783), and `slr_csr_glue` (22,326, 41,720 port bits). `slr_csr_pose` whole is 48,549 |
| `slr_xform` | 31,976 and 12 lanes | `slr_xform_lane` (30,772, every lane) and `slr_xform_glue` (35,983) |
| `slr_pdiv` | 14,360 and 12 lanes | `slr_pdiv_lane` (39,963, every lane) and `slr_pdiv_glue` (16,494) |
| `slr_mesh` | 160,436 | `slr_mesh_fetch` (35,408), `slr_mesh_glue` (30,950) and `slr_mesh_interp` (110,797) at a reduced size. Without its carry-save trees `slr_mesh_interp` is still 58,451 |
| `slr_sharp` | 122,926 | `slr_sharp_glue` (27,471) and `slr_sharp_array` (87,885, its three `slr_sharp_pe` 952 each) at a reduced size |
| `slr_filt` | 171,146 and 132 lanes | `slr_filt_bilinear` (4,563, every filter), `slr_filt_matrix` (5,930, every channel), `slr_filt_blend` (1,866, every layer and channel) and `slr_filt_glue` at a reduced size |
| `slr_axi_rd` | 90,794 | `slr_axi_rd` with ID lists of 8 reads and context queues of 16 (`ID_LIST_DEPTH=8 QUEUE_DEPTH=16`, 35,294). With 16 and 64 it synthesized to 43,816 cells |
| `slr_tcache` | 265,603 and its sub-blocks | `slr_tcache_group` (6,571), `slr_tcache_foot` (22,397), `slr_tcache_queue_be` (8,942), `slr_tcache_queue_rt` (15,763, the eye queues), `slr_tcache_queue_retry` (13,864, the retry buffers), `slr_tcache_tags_glue` (16,776), `slr_tcache_mshr` with 64 of its 128 entries (36,829 on the tree before its one-hot pick, 50,829 whole), `slr_tcache_texel` (7,484, every texel select), and `slr_tcache_out_glue` (133,756), `slr_tcache_pass` (73,591), `slr_tcache_tag_bank` (61,671) and `slr_tcache_glue` at reduced sizes |

The entries `slr_filt_glue`, `slr_mesh_interp`, `slr_sharp_array`, `slr_tcache_out_glue`,
`slr_tcache_pass`, `slr_tcache_tag_bank` and `slr_tcache_glue` name the
define `SLR_PNR_REDUCED`, which no package reads yet, so they fail and
`make pnr` fails with them. These modules have no size parameter, so their
sizes can only come from package constants. The size of the
`slr_tcache_out` glue follows `NUM_TEXELS` and `TC_BANKS`, which the bank
and set functions of `slr_tcache_pkg` take as fixed widths.

`slr_tcache_mshr` is laid out with 64 of its 128 entries (`MSHRS=64`).
The selection among entries is shorter there, so the layout does not
stand for the full-size paths, which meet 450 MHz alone in synthesis
(+142.4 ps) but are covered by no layout.

The whole list has not been run. The entries laid out so far, each with
`PNR_UNITS=<entry> NUM_CORES=2 make pnr` on the tree before the timing
changes of the texel cache and the scheduler, on
a machine shared with synthesis and test runs (load average 20 to 28 on 8
cores), gave these figures:

| Entry | Macros | Routed nets | DRC | Cell area (um^2) | Utilization | Setup WNS WC / BC (ps) | Worst setup slack WC / BC (ps) | Worst hold slack WC / BC (ps) | Power WC / BC (mW) | Run time | Peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `slr_filt_bilinear` | 0 | 4,478 | 0 | 546.1 | 40.4% | 0.0 / 0.0 | +701.3 / +1238.0 | +70.4 / +49.8 | 2.010 / 3.360 | 3,792 s | 1.9 GB |
| `slr_tcache_group` | 0 | 6,683 | 0 | 881.8 | 40.7% | 0.0 / 0.0 | +752.6 / +905.7 | +43.2 / +54.3 | 0.921 / 1.470 | 7,484 s | 2.6 GB |
| `slr_ctxq` | 0 | 12,403 | 0 | 1,581.1 | 34.0% | 0.0 / 0.0 | +193.9 / +902.6 | +22.3 / +41.1 | 3.270 / 5.210 | 4,657 s | 4.5 GB |
| `slr_out_glue` | 0 | 3,666 | 0 | 158.8 | 0.5% | 0.0 / 0.0 | +723.0 / +866.2 | +229.0 / +225.4 | 0.043 / 0.000 | 6,251 s | 10.1 GB |

`slr_fault` first stopped in pin placement at 40%, where its 2,061 pins
needed 197.9 um of die edge against 192.3 um. At 35% it passed placement,
clock tree and global route, and its detailed route was ended by the
out-of-memory killer at 2.7 GB in its second iteration (590 violations
left at 80%), while the machine's memory was taken by other runs. It was
not run again. The detailed route of `slr_xform_lane` was ended by the
out-of-memory killer in the same way at 3.2 GB, in its first iteration.

The glue of `slr_out` is mostly empty die around its 6,508 pins, and its
layout peaked at 10.1 GB, so the glue entries with tens of thousands of
pins (`slr_csr_glue`, `slr_mesh_glue`, `slr_xform_glue`,
`slr_tcache_tags_glue`) may need more memory than one machine of 24 GB
gives to two layouts at once.

## Known issues

- The lead floor is judged at each display output (see Lead and underrun
  recovery in `doc/interface.rst`). Below it, the waiting passes of a
  context held by its own bucket, `OUT_CAP` or an `MSHR_CAP` below 128 are
  released at the head of the eye's queue, and in the shared compare stage
  while either eye is below the floor. A real-time context whose reads
  wait on its own bucket takes no new miss until its read queue is empty
  and its bucket and `OUT_CAP` allow a fill. A context held by its
  `OUT_CAP` alone keeps taking misses.
  `top_floor_beside`, `top_floor_beside_yuv`, `top_iso_mshr_reserve`,
  `top_lead_floor`, `top_lead_floor_limited` and
  `top_lead_floor_reset_base` pass with no underrun beat after the cold
  frame (see the lead-floor runs below). `top_floor_beside_cap`,
  where the top layer's context has no bucket and an `OUT_CAP` of 2, passes
  with no underrun beat in any frame from the cold start. The base layer's
  context in `top_lead_floor_limited`, held at times by its own `OUT_CAP`
  of 64, is released in most of its pixels.
  The release in the compare stage can show a held context's fill colour
  in the other eye, which was not below the floor itself. The top-level
  testbenches record every released slot, fail a release that the rule
  does not allow, and show the recorded slots in the model of each frame
  that `tb_top` compares. The frame checks of `tb_perf` (`compare_rows`)
  do not use the record (see the lead-floor runs below).
  `top_weak_be_lock` sends no underrun beat, but the write bursts of ctx 6
  move by -8.71% beside the throttled context (1,148 alone and 1,048
  beside it, bound 5%). The same run moves -9.57% with the rule of one
  partly queued group taken out, so the move does not come from that
  rule, and its cause was not probed. `top_skip_sharpen` cannot reach its case, because the
  stalled context (`MSHR_CAP` 64) is released under the floor and no row
  pair is skipped.
- The release checks have gaps. The top-level release rule accepts a
  released display slot of any context with a programmed limit and does
  not look at either output's lead-floor flag, so a release above the
  floor would pass there. Only the cache unit test `tcache_leadfill`
  checks that nothing is released above the floor. The cache unit
  testbench drives the read master's held flag from the same limited flag
  as the MSHR reserve, so it cannot see a release of a context that waits
  only on its ID lists or holds 128 MSHRs at an `MSHR_CAP` of 128. Only
  `tcache_held_miss` drives the bucket flag, which is low in every other
  cache unit test.
  `out_display` never disables an eye, so the flag's rule for a disabled
  eye is checked only by an assertion in `slr_out_disp`.
- Among contexts whose way masks overlap, one best-effort group at a time
  may be partly queued, apart from one group set aside in the second
  staging region. A group left partial by its own context's bucket, caps
  or queue holds the best-effort contexts on its shared ways until its
  context has spent 64 cycles on those limits, and is then set aside.
  Only one group is set aside at a time, so while it is, a second group
  left partial by its own context's limits holds the contexts on its
  shared ways until the first is whole. The
  lines of a set-aside group's pending fills stay pinned, so a context
  whose reads never return keeps every way of a set that those fills
  take. A context held by another's group can fill its retry buffer, and
  its next pass then waits in front of the compare stage and holds the
  passes behind it, display passes included, for as long as the hold
  lasts (the wait behind `tcache_retry_full`).
- Beside a writeback context on the same two ways whose 1/8-scale groups
  wait on its own bucket of 3 bytes/us, the write bursts of ctx 6 move by
  +1.27% (`top_weak_be_partial_bucket`, bound 5%). When that context's
  texel reads are never answered instead, they move by -6.44%
  (`top_weak_be_partial_noreply`, 2,050 alone and 1,918 beside it). The
  same run with the rule of one partly queued group taken out moves
  -8.08%, so the rest of the move does not come from that rule, and its
  cause was not probed. Neither run sends an underrun beat.
- `top_stall_be_pins` and `top_stall_slow_ctx`, the two stops of the texel
  cache and the slow context that held the other eye, pass. In
  `top_stall_be_pins` the eight writeback jobs complete by cycle 580,220
  and every image equals the model exactly. The first form
  of the cache stop (a display pass without a replaceable way in the
  compare stage) is reproduced only by the unit test
  `tcache_rt_way_wait`, because `top_stall_rt_compare` and
  `top_stall_rt_compare_caps` do not reach it. The stall tests underrun
  740 to 864 of 1,024 beats a frame (`top_stall_be_pins`) and 160 to 960
  of 1,536 (`top_stall_rt_compare`, where the lead floor also releases
  slots), from display passes that wait
  in the compare stage for an MSHR offer, MSHR room or queue room (228,856
  of 392,857 cycles in a run of `top_stall_be_pins` before one group at a
  time was let be partly queued on shared ways, never for a way). These waits
  were not split further. Display passes also wait while a staged
  best-effort group drains (up to 32 slots, one a cycle while the output
  FIFO has room), and that drain depends on the filter and the writeback
  output buffer, so the cache alone does not bound it.

Each line is an open item with its reason. The failing tests among them are
listed in `dv/known_failures.list` with the tags of the targets they miss.

- Display throughput misses target 1. Every target 1 run opens its
  contexts in the reference configuration of the specification (context 0
  may hold all 128 MSHRs with no read cap, context 1 96 MSHRs and 192
  reads), skips late row pairs, and predicts next-row lines by the exact
  step. At the reference load (6.94 GB/s before overfetch)
  `top_target1_short` fills 35,516 and 38,640 of 138,240 beats of frame 1
  and releases no pixel below the lead floor. Context 0 is never held by
  its bucket or cap in the measured rows, and a context that holds all
  128 MSHRs of an `MSHR_CAP` of 128 is not released, so neither display
  context of the reference configuration is released. The run reads 7.72
  bytes per output pixel. The MSHRs are the limit: 121.5 fills are in
  flight in the measured rows and 125.2 of 128 in the quad rows. A fill
  spends 284.0 cycles in drawn memory latency and 84.9 behind earlier
  reads of its ID (context 0 holds 7.79 IDs at 24.0 reads each), so a fill of two reads
  on in-order IDs holds its MSHR about 370 cycles. In the texel cache
  unit's quad rows (`tcache_rate`) the display now gets 0.404 slots per
  clock against 0.324 needed, with 1.07 fills per distinct line, but there
  every MSHR serves the display and latencies are uniform in 150 to 400
  cycles. At the lighter load of `top_target1_short_light` (3.31 GB/s) no
  beat is filled. `top_t1_shortfall` limits the read data to 18.00 bytes
  per cycle, 10.07% under the 20.02 that the load reads. Frame 2 fills
  68,007 and 71,836 beats against its bound of 27,850 and shows no
  released pixel. Before the floor was judged at the output, the cause
  found was that the skip estimate assumes the filter's rate, so when
  reads are the limit late row pairs are still issued and arrive late. It
  was not probed again. `make target1` fills 306,485 and 325,501 of the
  1,105,920 beats of frame 1, none in slices 0 to 34 and 6,480 to 15,303
  a slice from slice 35 on, and releases no pixel. `make target1_mesh` has
  not been run on the group design. The next steps measured as the largest are MSHRs taken
  per line with best-effort misses held back while display misses wait,
  and a shorter fill (both reads of a line back to back on one ID).
- The margin run `top_target1_margin`, the load of `top_target1_short`
  with every read latency drawn from 165 to 440 cycles, fills 47,771 and
  51,591 of 138,240 beats of frame 1 and releases no pixel.
  `top_enable_mid_frame` passes: the frame scanned across the
  engine enable sends 672 fill beats on each output, and the two frames
  after it have no fill beat and no skipped row pair.
- Every line is 8 x 2 texels (16 x 2 for luma), so a fill takes two
  reads and its line is valid only after the later of them. One read per
  fill, with 16 x 1 lines (32 x 1 for luma) for homography-only layers and
  8 x 2 lines kept for mesh-mode layers, is not built. The specification
  asks for both shapes to be measured at the top level on both target 1
  loads before the shape is chosen.
- Late row pairs are skipped when the eye's untaken quads, at two cycles
  each, plus 128 cycles of latency no longer fit before the sink starts the
  row pair. An earlier estimate that charged the backlog at the sink's own
  pace filled 57,190 and 51,582 beats of frame 1 in `top_target1_short`,
  but after a read stall it skipped lines that the engine could still
  deliver, so `top_iso_underrun_recover` filled 10 lines beyond its bound.
  Every display beat is held from TVALID until taken, fill beats included,
  and `a_tdata_stable` has no exception. A held fill shown at the start of
  the horizontal blank stays a fill even when its beat lands during the
  blank. With the hold and no wait, the earlier change filled 621 beats in
  `top_target1_short_light`, and `top_iso_reset_staged` filled 1 to 6
  beats in each of frames 2 to 5 of eye 1. TVALID therefore stays low at a line
  start while the first beat is missing, until two cycles before the sink
  is due back after the blank it kept on the previous line, and both tests
  then fill no beat. A sink whose horizontal blank shrinks by more than two
  cycles from one line to the next can find TVALID low in a ready cycle.
  Side-by-side outputs do not wait.
- A real-time context left at the reset caps can hold every MSHR, and
  the passes of the other eye then wait behind its passes in the shared
  compare stage. The specification allows that (see Contexts in
  `doc/interface.rst`), and no release applies, because such a context is
  not over its own limits. With reset caps on eye 1's thrashing context,
  `top_tvalid_first_beat_sbs` underran 888 of 1,152 beats in frame 0 and
  never reached its case. The test therefore gives that context an
  `MSHR_CAP` of 64, and it passes with 72 underrun beats in the cold frame.
- Two other read-path changes were built and measured but are not in this
  tree. First, per-eye wait slots in the compare stage let a display pass
  short of MSHRs keep the lines it took and step aside for at most 4
  cycles of the other eye's passes, and held best-effort contexts to one
  new MSHR while a display pass waits.
  `tcache_rate` was unchanged by it (0.337 slots per clock, 125.9 fills in
  flight), and `top_lead_floor_limited` reached its cycle watchdog with
  it, so it was not taken in. Second, lines of 16 x 1 texels filled by one
  64-byte burst shortened a fill by 39 cycles but read 1.49 fills per line
  against 1.26 (`tcache_rate` 0.311 slots per clock against 0.338), so
  lines stay 8 x 2 (see Fills in flight in `doc/interface.rst`).
- `top_iso_hung_read` passes: the
  best-effort job completes with the model's image on its reserved ID
  alone, and only the context whose read never returns halts.
- `C_CAP` resets to `OUT_CAP` 255, which sets no read cap, and 128
  misses, so a context opened without
  caps, as the driver opens it, carries its display. At the former reset
  caps of 32 the light start-up load of `top_start_underrun` underran
  6,134 to 6,920 of 8,192 beats in every frame. Context 0's head read
  waited on its outstanding cap in 88% of cycles and the reads ran at 3.32
  bytes per cycle. No row pair was skipped, because the scheduler's lead
  counts issued lines and stayed at its target while the output dropped
  the late pixels. At the reset caps the reads run at 3.84 bytes per cycle
  (4,456 single beats for 2,228 fills a frame, 22 MSHRs busy on average)
  with a fill latency of 367 cycles mean and 436 at the 99th percentile,
  and no frame underruns. No line is kept from one frame to the next,
  because each eye's binding carries its own surface key and a frame uses
  about twice the 1,024 lines of context 0's four ways.
  Read bytes per output pixel of a full-width layer rose with the group
  design (2.57 against 2.00 at 0 degrees in `top_bytes_0deg`). No line
  is filled twice in a frame there either, so the rise comes from lines no
  longer kept from one frame to the next (3.08 bytes per pixel in the cold
  frame, 2.57 after, against a texel area of 2.37).
- With the reset caps and the staging turn together, `top_be_shares` and
  `top_be_shares_slow_writes` pass (shares 0.1454, 0.2877 and 0.5669, no
  underrun beat). The offender runs write back jobs of eye 0 only, because
  a job of eye 1 reads the offender's layer as its own context and took the
  DECERR itself (every best-effort context halted, shares 0.3784, 0.3404
  and 0.2812) or thrashed in its own ways. So run, the context that takes
  DECERR on every read moves the others' write bursts by 0.00%, -0.15% and
  +0.21% with shares 0.1409, 0.2818 and 0.5773 and no underrun
  (`top_be_decerr`). The thrashing context moves them by -7.02%, -6.28%
  and -8.94% with shares within 1.4% and no underrun (`top_be_thrash`,
  -34.71% to -39.02% with jobs of both eyes), while the best-effort
  contexts stay bound by their slot credits and the walker idles in 0.89
  of the cycles of both runs.
- A writeback context whose slots retire late, or whose staging entries
  are freed late, keeps its turn with the walker idle, which the rule for
  shares under a context's own latency needs. `sched_drr_idle` measures
  the cost. Beside a weight-1 context whose slots retire 1,100 cycles
  late, the other two contexts' passes fall by 68.9%. Charging each idle
  cycle of a turn as one pass brought that to -1.67% and -4.04%, but
  moved the shares of `sched_drr_pass`, `sched_drr_retire` and
  `sched_drr_stage` off 1:2:4 (0.2387 against 0.1429 at most), so it was
  not taken in. Isolation from such a context and shares by weight among
  contexts held by their own latency cannot both hold under one charge.
  The specification now makes the round robin work-conserving, with a
  context that cannot issue for a reason of its own giving up its turn
  uncharged, and every best-effort allotment (slot credits, staging,
  retry buffer, MSHR cap) sized as a floor of one worst-case group plus a
  share by weight. That is not built. A draft failed `sched_drr` and
  `sched_drr_pass` and was not taken into the design. The draft showed
  two open points: each context's own staging queue of 128 quads caps the
  weight-4 context, so a floor plus a weighted split of the rest cannot
  keep 1:2:4 within 5% when staging is the limit, and with allotments near
  the floor a context that passes its turn on gets one group a round.
  `top_be_shares_mesh` and `top_be_weight_drop` check the allotment rules
  at the top level and are listed known failures. In `top_be_shares_mesh`
  the shares of ctx 4 to 6 are 0.4943, 0.1379 and 0.3678 over 86, 24 and
  64 write bursts, no job completes, and ctx 5 is halted by its job
  watchdog 1,455,260 cycles into the drain. In `top_be_weight_drop` ctx 4
  is 7.95% over its share in the first window (0.1542 against 0.1429),
  and the second window is within 1.8%.
- An output holds a frame's first beat until the frame's first lines are in
  the line FIFO, and a frame's first row pair waits until every earlier
  group of its eye has retired. With these, `top_latency_pose` and
  `top_latency_pose_mesh` meet target 2 with a worst case of 111 and 93
  cycles. Neither latency test has a writeback tile in progress at a
  slice start.
- Beside a context limited to 2000 or 200 bytes/us that owns a
  full-panel layer, output 0 sends no underrun beat after the cold frame,
  and frames 1 and 2 end 116,130 and 113,874 cycles (142,175 and 137,215
  at 200 bytes/us) after the frame before, within the bound of 220,044
  (`top_lead_floor`, `top_lead_floor_limited`). The limited context takes
  no MSHR while its reads wait on its bucket, so it holds 6.3 MSHRs on
  average at 200 bytes/us (40.1 at 2000 bytes/us) and leaves the rest to
  the base layer. After the cold frame the limited context shows its fill
  colour in 17,172 pixels (12,864 at 200 bytes/us). The base layer's
  context, held by its own `OUT_CAP` of 64 at times, is released too and
  shows its fill colour in 133,381 pixels (254,375), so these runs show
  little of what the limited context does to a display context with no
  limits of its own. `top_lead_floor_reset_base` is the 200 bytes/us run
  with the base layer's context at the reset caps. It sends no underrun
  beat, frames 1 and 2 end 164,689 and 155,208 cycles after the frame
  before, no slot of the base context is released, and the limited
  context shows its fill colour in 265,728 of the 276,480 pixels after the
  cold frame. Only eye 0 is enabled in these runs. The fill colours are found
  by a search over the owners, and a context's fill colour is accepted
  wherever it appears once the cache has flagged that context limited
  while the eye was below the floor.
- At the write cap of 64 bursts a context whose write responses are held
  takes 64 bursts and 128 staging entries of quads before it stops. The
  other contexts' write bursts move by -13.40% and -8.59%
  (`top_weak_bresp_hold`, `top_wb_hold_release`) against the 5% bound,
  with no underrun beat. Beside a context whose write responses come
  12,000 cycles late, ctx 6 moves by -33.71% (`top_weak_wq_share`).
  `top_wb_errors` passes with no underrun fill after its first frame. At 400 cycles of write latency the weight-4 context of
  `top_weak_wb_latency` writes about 3.2 bytes per cycle, under the 10
  that its write cap carries, so it owed at most 55 responses and the cap
  was never reached. The test now runs at 1,600 cycles, where each context
  reaches its cap of 64, and the weight-4 context falls to a share of
  0.5304, because its own cap holds it although it keeps its turn.
- With mesh-mode base layers at the target 1 load, 108,688 and 105,294 of
  138,240 beats of frame 1 are filled (`top_target1_mesh_short`), held by
  the MSHRs as with homography-only layers. The display holds every MSHR
  there, so writeback contexts 4 to 6 write nothing in the window.
- A writeback tile's vertices are now read into a tile entry before the
  tile is issued, so no display slot waits for them. `top_mesh_be_slow`
  now passes with no fill beat in any frame. Before, eye 0 filled 15, 18,
  3 and 82 beats in frames 2, 3, 5 and 6 while the job ran. In that run context 0
  reached its outstanding cap of 48 reads while eye 0 filled, which points
  at eye 0's own reads rather than the vertex path. Each vertex row is
  read once per frame and layer: the unit testbench counts 0.139 vertex
  bytes per pixel of a mesh layer on a 2160 x 256 panel where reading each
  row twice took 0.256. Read bytes per output pixel in mesh mode are 3.21
  and 3.33 at 0 and 10 degrees (`top_mesh_bytes_0deg`,
  `top_mesh_bytes_10deg`).
- Two writeback jobs of one eye whose write responses are held keep both
  captures of the eye, so every other job of that eye waits until one of
  them completes or its context is halted, for example by its job watchdog
  (`top_wb_capture_held`). Without a watchdog the wait has no bound.
- A nearly full retry buffer holds the lookup, and both eyes then fall to
  about 0.12 of their free rate (`tcache_retry_full`). While another
  context on a shared way has a group partly queued, a best-effort
  context's passes park without a line, so its retry buffer can fill and
  hold the lookup for as long as that group takes, or until it has spent
  64 cycles on its own context's limits. How long that is at the
  top level was not measured. Beside a
  throttled writeback context whose quads need two passes, real-time
  slots are refused at the cache in 84.69% of their offered cycles against
  19.35% alone (bound 12.5 points more), nearly all of it in the last
  10,000 cycles of the window, and 149 beats are filled
  (`top_weak_be_park`). Whether those passes wait behind a nearly full
  retry buffer was not probed. A hold that stopped
  the scheduler from walking a context's groups while its retry buffer held
  16 passes made `tcache_retry_full` and `top_weak_be_park` pass on their
  own, but with the scheduler's staging turn and the new reset caps the
  engine stopped in `top_wb_protected` (no frame or job after cycle
  20,000), so the hold was taken out again and the cause was not found.
- The fourth review in `doc/design_review.rst` found faults in the newest
  rules. Two are fixed with their tests: a binding commit now holds the
  eye's pose commits only when it changes `ENABLE` or `MESH` of a slot of
  that eye (`top_rev_bind_pose`, 0 of 28 slices on an old pose, 21 before),
  and a slot that changes owner is cleared in the writeback captures as in
  the display banks (`top_rev_wb_owner_mesh`). Best-effort misses can
  still take the MSHR reserve. A started best-effort quad
  whose last pass takes eight misses at 64 bytes/us leaves both displays
  exact and without underrun (`top_rev_be_quad_wait`), and two best-effort
  contexts with overlapping way masks both finish their jobs
  (`top_rev_be_overlap`, 7,812 and 8,728 cycles). That test runs lines of
  747 cycles. In its first form, with lines of 347 cycles, output 0
  filled 361 beats while the two jobs ran, with context 0 at its then
  limit of 255 reads outstanding. `top_rev_be_overlap_short` runs that
  form and fails on any underrun beat while the jobs run. It is not in
  `dv/known_failures.list`.
- The newest rules have had no design review of their own: the pacing
  of real-time issue in output quads and the wait of a frame's first row
  pair, the frame-start hold of the display outputs, the replacement order
  that keeps predicted display lines newest first, the staging of a
  best-effort group, and the reuse of vertex rows with its limit of two
  mesh reads per context.
- At most two writeback jobs per eye hold distinct captures, and further
  jobs wait.
- Weaknesses found by reasoning or by a probe (where a test was written for one, the item names it):
  - The skip estimate charges two cycles per untaken quad and 128 cycles
    of latency, which holds while the filter is the limit. When reads are
    the limit, late row pairs are still issued and arrive late, as
    `top_skip_sharpen` and `top_t1_shortfall` show.
  - A row pair right after a late slice start can be granted within the
    five settle cycles of the estimate with a lead of zero or less.
    `top_grant_settle` was written for this case, but its read stalls
    never produce a grant at a lead below zero (smallest lead 0), so it
    fails as void and is listed. Every pixel it sends matches the model.
  - `OUT_CAP` 255 sets no read cap, and it is the reset value, so a
    context opened at the reset caps has no outstanding-read cap. A
    best-effort context is still bound by its one reserved ID of 64
    reads and by the best-effort MSHR total.
  - The writeback pick runs on registered context flags. A context whose
    flags change every cycle could be passed over on every decision, and
    the pick still compares a deficit sum formed in 26 bits, which can
    wrap for a quantum times weight near 2^24 (the stored deficit cannot).
  - A writeback tile request already waiting when a slot changes owner
    carries the old cleared flags, so it can read the cleared layer's mesh
    once in the job's context before the entry is dropped and read again.
    A job keeps a cleared slot cleared until it ends. With vertex reads of
    1,500 to 2,000 cycles, `top_owner_change_tile_wait` sees the job's
    stream ID read the cleared layer's mesh 1,773 and 1,141 cycles after
    the owner changes, so the weakness is now a listed failing test.
  - The next-row prediction marks are not checked against an independent
    model. The victim checks of `tcache_rate` and `tcache_victim` take the
    prediction bit from the design, so only the rate figures cover it. A
    moved tap at or beyond 2^13 texels, or negative, is not predicted.
  - `STATUS.BIND_PENDINGe` now shows only a pending commit that changes
    `ENABLE` or `MESH`, so software that polled it for a buffer swap must
    read `C_BIND_COMMIT`. The csr testbench flags a commit of a slot whose
    key was enabled once and is now disabled in both display banks, which
    the design allows, so the case is not tested.
  - The register-file tile models of the gate-level check are checked
    against a reference of their own only, and no netlist checked so far
    uses a tile.
- `make synth` has not run to the end on this tree, so the design has no
  WNS, TNS or area from one linked netlist (see Synthesis). The one run
  was stopped before the flat buffering of the units with lanes and
  before OpenSTA, to give the machine to a test run. A flat buffering of
  `slr_tcache` on this tree, run alone beside a test run, was ended by the
  2,700 s limit at 8.5 GB, so `make synth` would fail there on a loaded
  machine. Whether it fits the limit on an idle machine, and how much
  memory the OpenSTA run of the linked design needs (more than 13.5 GB in
  an earlier run, on a larger `slr_tcache_out`), is not known.
- 450 MHz is missed by the tag stage with its banks: -377.5 ps in OpenSTA
  with two of its 16 banks linked and its glue not buffered, to
  `o_mark_count`, `o_ready` and `o_park` (see Synthesis). `o_push`,
  `o_park`, `o_alloc` and `o_mark_count` of the tag stage are formed from
  the way compare and the commit in the cycle of the lookup, and the
  paths behind them in the flat `slr_tcache` (the retry counters, the
  queues and the group counts) have no buffered figure. Each module of
  the cache that was buffered alone on this tree meets 450 MHz, and so do
  `slr_sched` and the filter's lanes. `slr_tcache_out` with its texel
  selects, `slr_tcache_tags` with its banks and the flat `slr_tcache` have
  not been buffered on this tree.
- `i_rd_rsp` reaches the write port of the data tiles and the line state
  of the tag banks through the 128-way record select of `slr_tcache_mshr`
  with no flop, and `slr_tcache_group` forms `o_ready` from
  `i_ctx_halted`, which takes the error of the same response. Both chains
  cross sub-blocks of the cache and are timed only in the flat
  `slr_tcache`, which has no figure on this tree.
- The reset is timed in the buffering of each unit alone and in the
  linked timing with `slr_tcache` as a black box (worst reset path
  +187.2 ps, on an earlier tree). No linked timing with the reset timed
  holds every unit.
- `make pnr` fails. Its list `syn/pnr/layouts.txt` covers every unit
  (see Layout), but the reduced entries `slr_filt_glue`,
  `slr_mesh_interp`, `slr_sharp_array`, `slr_tcache_out_glue`,
  `slr_tcache_pass`, `slr_tcache_tag_bank` and `slr_tcache_glue` name the
  define `SLR_PNR_REDUCED`, which no package reads, so they fail at once.
  Four entries have been laid out and pass (`slr_filt_bilinear`,
  `slr_tcache_group`, `slr_ctxq` and `slr_out_glue`), on the tree before
  the timing changes of the cache. The layouts of `slr_fault` and
  `slr_xform_lane` were ended by the out-of-memory killer, and the rest of
  the list has not been run. `slr_fault` needs 35% utilization for its
  pins, and the `slr_out` glue layout peaked at 10.1 GB, so the glue
  entries with tens of thousands of pins may not fit two at a time on one
  machine of 24 GB.
- The register-file tiles have a typical Liberty view only (tt_1.0_25.0,
  with flat tables), and both corners use it. Paths that start or end at a
  tile are timed at the typical corner only, and the WC and BC figures of
  `make synth` and `make pnr` do not cover the tile arcs. No derating was
  applied, because there is no source for a factor.
- The read tracker of `slr_axi_rd` (1,024 entries of 10 bits, read by the
  R beat's ID) is the one array of 4,096 bits or more kept in flops. The
  per-line state of the texel cache (pins, keys, owners, ages, states and
  epochs of 2,048 lines, 59,392 bits) is kept in flops too, but in 16
  instances of `slr_tcache_tag_bank` of 3,712 bits each. Every other such
  array sits
  behind the RAM wrappers (vertex buffer, data banks, reorder queues, retry
  buffers, staging buffer, read queues, line buffers, line FIFOs,
  writeback staging), or is a queue of a few entries or a register that is
  read whole in one cycle (MSHR records, output FIFO, filter queue, pose
  sets).
- Some unit outputs are not driven straight from a flop. A search of the
  continuous assignments of the unit tops finds these:

  | Unit | Outputs | Logic |
  | --- | --- | --- |
  | `slr_ctxq`, `slr_sched`, `slr_xform`, `slr_pdiv`, `slr_tcache`, `slr_axi_rd`, `slr_sharp`, `slr_mesh` | read request valid, response ready, prefetch valid, input ready, output valid, sweep ready, AR valid | one flop gated with `i_rst_n`, timed with the input budget of the reset |
  | `slr_csr` | `o_pready`, `o_pslverr`, `o_prdata`, `o_bind_pending` | access decode and read mux, commit state |
  | `slr_sched` | `o_pose_flip`, `o_capture_busy` | slot decision, capture reference counts |
  | `slr_axi_rd` | response tag and context, error address, `o_idle` | lookups indexed by the R beat ID, queue state |
  | `slr_filt` | `o_in_ready`, `o_retire_valid`, `o_retire` | the skid ready of its last stage, and its input handshake and slot passed through to `slr_sched` |
  | `slr_filt` | `o_rt_valid` | the eye decode of the display buffer's valid |
  | `slr_mesh` | `o_slot_ready`, `o_pf_ready`, `o_vtx_ready`, `o_rd_rsp_ready` | the stall of the first interpolation stage, the pending flag of the requesting eye, the start of a tile fetch, and the reset itself |
  | `slr_sharp` | `o_in_ready`, `o_out_valid`, `o_out` | flush, credit and frame-start state, and the read mux of the output queue |
  | `slr_out` | `o_rows_ready` | the line FIFO room check, one compare of the incoming row number against registered room counts |
  | `slr_out` | `o_job_done`, `o_ctx_busy`, `o_err_valid`, `o_err`, `o_idle`, AXI4 write and display outputs | writeback state and the display beat mux |

  `make synth` lists every such output bit from the linked netlist, with
  the worst path out of each unit and into it. The `slr_sharp` and
  `slr_out` rows come from their buffered netlists linked alone.
- The table `dv/mutants.tsv` holds 49 rows, numbered 3 to 54. In the
  last full run 45 are killed by tests, rows 7, 15 and 23 are proved
  equivalent (row 7 by k-induction on read master copies with two reads
  per ID list and per context queue, with the registers of the
  lendable-ID split held equal in both copies), and row 5 is waived with
  the reason in `dv/mutants_waived.tsv`. Rows 34 and 35 were drawn from
  the scheduler with seed 2612, rows 36 to 41 from `xform`, `pdiv` and
  `prim` with seed 2212, and rows 42 to 47 from `out`, `sched` and
  `tcache` with seed 2213. Row 44 is killed by `sched_drr_no_owner`, the
  test written for it, which misses its share target on the design itself
  (see below) but reports the mutant's shared captures as errors. The
  seed of rows 1 to 30 was not recorded. Rows 31 to 33 were written by
  hand for the mesh unit, rows 48 and 49 for the partly queued group rule
  of the tag stage, rows 50 to 53 for the lead floor at the display
  outputs and row 54 for the group set aside. `slr_top` has no row. Rows 1, 2, 24, 29 and 30 left the table
  when the lines they changed were rewritten. The draws are listed in
  `doc/test_plan.rst`.
- `make formal` proves the context reset drain bound and the MSHR fill
  ownership by k-induction, and the read master's routing (10 cycles), its
  read ID rules (11 cycles) and the display row pair grant (20 cycles from
  reset, a bound of 8 walker steps) by bounded checks only.
- With every slot left without an owner, as after reset, the scheduler
  gives three writeback contexts at weights 1, 2 and 4 shares of 0.1670,
  0.3323 and 0.5008 and 98,718 slots in 200,000 cycles
  (`sched_drr_no_owner`), against 0.1430, 0.2858 and 0.5712 with owners
  (`sched_drr`). The cause was not found.
- `make coverage` is not part of CI. Its first whole run (`JOBS=6` on 8
  cores, beside a layout run and unit test builds) took 2,963 s and
  reports 99.78% of lines, 99.03% of branches and 20 of 20 cover points,
  every unit above 90%. The figures per unit are in `doc/test_plan.rst`.
  That run failed for three reasons, each since fixed, and the whole run
  has not been made again:
  - The waiver of the mesh fetch state recovery named the line above its
    `default` arm. It now names line 395, and the report's check of the
    quoted lines passes on the waiver file.
  - Six tests that import NumPy and SciPy failed because the packages were
    missing. `make coverage` now installs them first, as `.ci/run` does.
    These tests were not run again with counters.
  - Seven scheduler unit tests failed in the coverage build only. The
    cause was the testbench, which made blocking writes to the design's
    inputs right after a rising edge, so the build's process order chose
    whether the design's flops took them in that edge. The reset check
    saw the reset drop with the old outputs (`sched_commit`,
    `sched_commit_small`). The design never saw the job valid of a
    writeback context fall between two jobs, so it took no further job
    after cycle 2,000 (`sched_drr`, `sched_drr_pass`, `sched_drr_retire`,
    `sched_drr_stage`, `sched_stage`). The scheduler takes a new job only
    after its valid has been low for a cycle, which `slr_ctxq` always
    gives. The testbench now drops and releases reset at a falling edge,
    writes the configuration a cycle later and sends each new job with a
    nonblocking write. The seven pass in both builds, with equal shares
    (`sched_drr` 0.1430, 0.2858, 0.5712).

  The first whole run left 6 lines and 13 branch arms neither reached nor
  waived. Coverage runs of the `csr` and `fault` unit tests give the same
  figures for those units as the whole run. Their four points are now
  handled: two decode arms of `slr_csr_bind` and `slr_csr_pose` that no
  mapped write reaches are waived, as is the dirty and held key guard of
  `slr_csr_bind` (argued from the design, not proved), and the saturation
  of the microsecond count of `slr_fault_watchdog` is reached by a new
  case of `fault_unit`. The other 4 lines and 9 branch arms, in `filt`,
  `mesh`, `out`, `sched` and `tcache`, were not located, because their
  unit coverage runs did not finish on the shared machine, so they are
  still neither reached nor waived.
- CI takes longer than half an hour. On a clean clone with an empty HOME
  on this 8-core machine, `.ci/run` took 2,476 s (about 41 minutes) on the
  tree before its last three fixes, with a test build of three testbenches
  beside it for part of the run: the test stage 1,819 s, with lint (25 s),
  elab (382 s) and formal (121 s) beside it, then mutants 655 s. That run
  failed on `filt_unit` (the expected quads left the skip count unset),
  `ram_macro` (no top holding the tile counters) and `top_wb_errors`
  (a writeback address withdrawn when its context halted), and mutant rows
  40 and 41 had no build because `ram_macro` had none. After the fixes
  these three tests, `out_writeback`, `top_wb_reset_staged`,
  `top_wb_protected`, `top_iso_ctx_reset` and mutant rows 6, 9, 12, 28, 40
  and 41 were run again on their own, and `.ci/run` as one command was not
  run again on the final tree. Most of the test stage is the C++ compile
  of the whole-design testbenches. `dv/run_tests.sh` starts the builds of
  the longest tests first and each test as soon as its build is done, in
  the order of `dv/test_times.list`. The time with `JOBS=2` was not
  measured. Estimated from processor times it is about 141 minutes for the
  test stage, past the 120-minute limit of a CI run.