#!/usr/bin/env python3
"""Register-file tile models against a reference of their own."""

import argparse
import os
import random
import subprocess
import sys

TILES = [("fakeregfile_32x46", 32, 46, 5), ("fakeregfile_64x64", 64, 64, 6), ("fakeregfile_128x64", 128, 64, 7)]
CYCLES = 4000


def netlist(name, depth, width, addr_w):
    module = f"slr_gate_tile_{name}"
    text = f"""module {module} (i_clk, i_rst_n, i_we, i_waddr, i_wdata, i_wmask, i_re, i_raddr, o_rdata);
  input i_clk;
  input i_rst_n;
  input i_we;
  input [{addr_w - 1}:0] i_waddr;
  input [{width - 1}:0] i_wdata;
  input [{width - 1}:0] i_wmask;
  input i_re;
  input [{addr_w - 1}:0] i_raddr;
  output [{width - 1}:0] o_rdata;
  {name} u_tile (.wclk(i_clk), .wen_in(i_we), .waddr_in(i_waddr), .wdata_in(i_wdata), .wmask_in(i_wmask),
    .rclk(i_clk), .ren_in(i_re), .raddr_in(i_raddr), .rdata_out(o_rdata));
endmodule
"""
    return module, text


def trace(depth, width, seed, fault):
    """Inputs and expected read data of each cycle, one trace line per cycle.

    fault "late" writes before the read, so a read of the word written on the
    same edge returns the new word. Fault "unknown" gives one write an
    unknown enable and reads that word back two cycles later.
    """
    rng = random.Random(seed)
    full = (1 << width) - 1
    mem = [0] * depth
    rdata = 0
    spoiled = None
    lines = []
    for cycle in range(CYCLES):
        reset = 0 if cycle < 3 else 1
        we, waddr, wdata, wmask, re, raddr = 0, 0, 0, full, 0, 0
        if 3 <= cycle < 3 + depth:
            we, waddr, wdata = 1, cycle - 3, rng.getrandbits(width)
        elif cycle >= 3 + depth:
            we, waddr, wdata = rng.randint(0, 1), rng.randrange(depth), rng.getrandbits(width)
            wmask = rng.choice([full, rng.getrandbits(width)])
            re, raddr = rng.randint(0, 1), rng.randrange(depth)
            if rng.random() < 0.2:
                raddr = waddr
        enable = f"{we:x}"
        if fault == "unknown" and cycle == CYCLES // 2:
            enable, spoiled = "x", waddr
        if fault == "unknown" and cycle == CYCLES // 2 + 2:
            re, raddr = 1, spoiled
        lines.append(f"{reset:x} {enable} {waddr:x} {wdata:x} {wmask:x} {re:x} {raddr:x} {rdata:x}")

        # clock edge
        written = (mem[waddr] & ~wmask) | (wdata & wmask)
        if fault == "late" and we:
            mem[waddr] = written
        if re:
            rdata = mem[raddr]
        if fault != "late" and we:
            mem[waddr] = written
    return "\n".join(lines) + "\n"


def run(command, log):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--models", nargs="+", required=True, help="tile models and the cell models")
    args = parser.parse_args()
    here = os.path.dirname(os.path.abspath(__file__))
    os.makedirs(args.out, exist_ok=True)

    failed = 0
    for index, (name, depth, width, addr_w) in enumerate(TILES):
        module, text = netlist(name, depth, width, addr_w)
        base = os.path.join(args.out, name)
        with open(f"{base}.v", "w") as out:
            out.write(text)
        if subprocess.run([sys.executable, os.path.join(here, "gate_harness.py"), "replay", "--netlist", f"{base}.v",
                           "--module", module, "--loose", "o_rdata@fill", "--out", f"{base}.replay.v"]).returncode:
            print(f"gate: tile {name} FAILED, no replay bench")
            failed += 1
            continue
        if run(["iverilog", "-g2012", "-s", "slr_gate_replay", "-o", f"{base}.vvp", f"{base}.replay.v", f"{base}.v"]
               + args.models, f"{base}.iverilog.log"):
            print(f"gate: tile {name} FAILED, Icarus build failed (log in {base}.iverilog.log)")
            failed += 1
            continue

        # the reference trace must pass, and each fault must fail
        for fault, wanted, label in (("none", "GATE PASSED", "reference trace passes"),
                                     ("late", "GATE FAILED", "new word on a same-address read fails"),
                                     ("unknown", "GATE FAILED", "write under an unknown enable fails")):
            with open(f"{base}.{fault}.txt", "w") as out:
                out.write(trace(depth, width, 11 + index, fault))
            log = f"{base}.{fault}.log"
            run(["vvp", "-n", f"{base}.vvp", f"+trace={base}.{fault}.txt"], log)
            with open(log) as text:
                result = text.read()
            summary = [line for line in result.splitlines() if "mismatches" in line or "tiles:" in line]
            if wanted not in result:
                print(f"gate: tile {name} FAILED on the {fault} trace, wanted {wanted} (log in {log})")
                failed += 1
            else:
                counts = [line.split(", ", 1)[1] for line in summary if "mismatches" in line]
                print(f"gate: tile {name}, {label} ({counts[-1] if counts else 'no counts'})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
