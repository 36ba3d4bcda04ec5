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
| `syn/` | Yosys elaboration script, equivalence proofs of mutants in `syn/eqy/` |
| `scripts/` | mutant drawing, running and equivalence proofs |

## Use

The test command is `make lint elab test mutants`, which `.ci/run` calls.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/slr.f`, waivers in `rtl/lint.vlt` with reasons |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests.list` in Verilator 5.052; `TESTS="a b"` selects some |
| `make mutants` | the 30 deliberate RTL faults of `dv/mutants.tsv`, each on a copy of the tree against its tests, or its equivalence proof under `syn/eqy/` |
| `make model` | Murphi models with rumur (outside CI) |

Tests need Verilator, slang, Yosys, eqy, SymbiYosys and Python 3 with NumPy
and SciPy.
Failing tests that are known are listed in `dv/known_failures.list` and
reported apart. They do not fail the run.

## Status

The design elaborates end to end and runs display frames through the real
registers, cache and read master, compared pixel by pixel with the
bit-exact reference model. Each unit has its own tests, and the texel
cache has a testbench of its own.

| Feature | State |
| --- | --- |
| APB4 registers, eight context pages, shadow and double-banked poses and bindings, access checks, interrupts | built, tested (`csr_*`) |
| Slice scheduler by lead, quad walker with coverage masks, background and YUV slots, pose and binding commits | built, tested (`sched_*`) |
| Best-effort deficit round robin, tiles, credits and suspension | built, tested at unit level (`sched_walker`, `sched_drr`) |
| Homography-only positions | built, tested (`mesh_pos`) |
| Mesh fetch and mesh interpolation | not built |
| Homography, 12 triples per clock, and the perspective divide with border decision | built, tested (`xform_unit`, `pdiv_unit`) |
| Texel cache: 16 banks, hashed sets, MSHRs with merging, pins, next-row replacement, per-eye queues, caps | built, tested (`tcache_*`) |
| AXI4 read master: ID pool with per-context ownership, token buckets, caps | built, tested (`axi_rd_unit`) |
| RGBA8, RGB10A2 and YUV 4:2:0 filtering, premultiplied-alpha over, protected tag | built, tested (`filt_unit`) |
| 3x3 sharpen per eye | built, tested (`sharp_unit`) |
| Display outputs, both layouts, underrun fill, protected blanking | built, tested (`out_display`, `top_*`) |
| Writeback master | built, tested (`out_writeback`, `top_apb_after_reset` at scale 1) |
| Descriptor rings and context reset | built, tested (`ctxq_unit`) |
| Fault capture and containment | built, tested (`fault_unit`, `top_decerr`) |

Measured results, each from `make test` on the test named:

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Channels within 1 LSB of the floating-point model, single-layer warps, two layers, YUV | 99.5% | 99.74% or more | `model_vs_float`, `model_vs_float_mix` |
| Channels within 1 LSB with sharpen | 99.5% | 98.00% (max error 1.38 LSB) | `model_vs_float_mix` |
| Largest error against the floating-point model | 4 LSB | 1.59 LSB | `model_vs_float`, `model_vs_float_mix` |
| Design frames against the bit-exact model | 0 LSB | 0 LSB | every `top_*` test |
| First pixel of a warm slice | 300 cycles | 483 cycles worst | `top_latency` |
| Read bytes per output pixel, full-width RGB10A2 layer, 0 degrees | none stated | 2.01 | `top_bytes_0deg` |
| Read bytes per output pixel, 10 degrees | none stated | 2.45 | `top_bytes_10deg` |
| Best-effort shares at weights 1:2:4 over 200,000 cycles | within 5% | 0.1432, 0.2859, 0.5709 | `sched_drr` |
| Texel cache hit rate in slots per clock | 1 | 0.993 | `tcache_basic` |

The accuracy figures come from the bit-exact model on the generated cases of
`dv/tests/cases/`, and the top-level tests show that the design's frames
equal the model's. The underrun target over 64 slices at 120 Hz with three
writeback jobs, and the isolation target with a thrashing context, are not
yet measured.

## Known issues

Each line is an open item with its reason. The failing tests among them are
listed in `dv/known_failures.list`.

- Sharpen runs on composited pixels rounded to 10 bits, so the sharpen case
  misses the 99.5% share within 1 LSB (98.00%). Carrying the four fraction
  bits into sharpen is the intended fix (`model_vs_float_mix`).
- The first pixel of a warm slice takes up to 483 cycles against 300,
  because the cache refetches lines of a static 20 KB area every frame
  (`top_latency`). With a smaller area the pipeline alone measured 82 cycles.
- Mesh mode is not built. A layer bound with MESH set gets pixel-centre
  positions, and no mesh is fetched.
- The texel cache has no best-effort retry buffer and one best-effort queue
  for every context, so a blocked best-effort miss stalls the lookup,
  display slots included, and one best-effort context can wait behind
  another.
- A real-time context limited below its layer's bandwidth can hold its eye's
  queue and make the other contexts' display underrun. The specified fill
  of starved quads below a two-line lead is not built.
- A writeback job uses the eye's bindings and poses current at each quad,
  not those at its start as specified, so a job spanning a frame commit
  mixes two frames.
- A client of the read master whose request names a context with a full
  queue stalls its other contexts' requests too.
- The surface key of a slot wraps after 32 rebinds, after which a line left
  from the earlier binding could hit.
- After a SLOT_OWNER change the new owner can read the previous owner's
  binding values, and a binding commit from any context commits every slot
  of the eye.
- No synthesis, timing or layout has been run (`make synth` and `make pnr`
  are not built). The read master's response path and the cache's tag stage
  are the paths expected to be longest.
- Of the 30 mutants, 25 are killed by tests, rows 23 and 15 are proved
  equivalent, rows 5 and 30 are waived with the reasons in
  `dv/mutants_waived.tsv`, and row 7 is open: its equivalence proof was
  undecided after 15 minutes (`dv/mutants_open.tsv`).
- SymbiYosys proofs of the three stated properties, line and branch coverage, and the top-level underrun
  and isolation runs are not built.
- A late-underrunning eye stays behind the scanout line for the rest of the
  frame, filling every line, although the engine is faster than the sink
  (`top_underrun` shows it; the specification states no recovery bound).
