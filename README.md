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
is in `doc/design_review.rst` and the texel cache protocol in
`doc/cache_protocol.rst`. The register header for software is
`include/slr_regs.h`.

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit with its `.f` list; `rtl/slr.f` is the shipped build |
| `dv/` | testbenches, bus-functional models, reference models, test inputs in `dv/tests/cases/` |
| `doc/` | specification and design documents (reStructuredText) |
| `include/` | C register header |
| `model/` | Murphi models of the texel cache protocol |
| `syn/` | Yosys elaboration script |
| `scripts/` | mutant drawing and running |

## Use

The test command is `make lint elab test`, which `.ci/run` calls.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `rtl/slr.f`, waivers in `rtl/lint.vlt` with reasons |
| `make elab` | Yosys reads the whole design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests.list` in Verilator 5.052; `TESTS="a b"` selects some |
| `make model` | Murphi models with rumur (outside CI) |

Tests need Verilator, slang, Yosys and Python 3 with NumPy and SciPy.
Failing tests that are known are listed in `dv/known_failures.list` and
reported apart. They do not fail the run.

## Status

STATUS_TABLE

## Known issues

KNOWN_ISSUES
