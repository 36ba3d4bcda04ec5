#!/usr/bin/env python3
"""Gate-level trace recorder and replay bench."""

import argparse
import os
import re
import sys

SETTLE_LIMIT = 1000
FILL = "fill"
TILE = re.compile(r"^\s*(fakeregfile_\w+)\s+\S+\s*\(")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s+)?([A-Za-z_]\w*)\s*;")


def read_ports(netlist, module):
    """Return (direction, name, width) of every port of one netlist module."""
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                if re.match(r"^\s*module\s+%s\s*\(" % re.escape(module), line):
                    inside = True
                continue
            if re.match(r"^\s*endmodule", line):
                break
            found = PORT.match(line)
            if found:
                direction, high, low, name = found.groups()
                if direction == "inout":
                    sys.exit(f"gate: {module} has an inout port {name}, which the bench cannot replay")
                width = abs(int(high) - int(low)) + 1 if high is not None else 1
                ports.append((direction, name, width))
    if not inside:
        sys.exit(f"gate: no module {module} in {netlist}")
    if not ports:
        sys.exit(f"gate: no ports found on {module} in {netlist}")
    return ports


def count_tiles(netlist):
    """Number of register-file tile instances in the netlist."""
    with open(netlist) as text:
        return sum(1 for line in text if TILE.match(line))


def declare(width, always=False):
    return f"[{width - 1}:0] " if width > 1 or always else ""


def recorder(module, ports, clock):
    """Verilator module bound to the RTL unit that writes its ports at each rising clock edge."""
    traced = [p for p in ports if p[1] != clock]
    lines = [f"// Port trace of {module}", ""]
    lines.append(f"module slr_gate_rec_{module} (")
    decls = [f"    input logic {clock}"]
    decls += [f"    input logic {declare(width)}{name}" for _, name, width in traced]
    lines.append(",\n".join(decls))
    lines.append(");")
    lines.append("")
    lines.append("  int fd;")
    lines.append("  string base;")
    lines.append("")
    lines.append("  // open one file per bound instance")
    lines.append("  initial begin")
    lines.append('    if (!$value$plusargs("gate_trace=%s", base)) base = "trace";')
    lines.append('    fd = $fopen({base, ".", $sformatf("%m"), ".txt"}, "w");')
    lines.append("  end")
    lines.append("")
    lines.append("  // Inputs and outputs are written as they stand just before the edge.")
    fmt = " ".join(["%h"] * len(traced))
    args = ", ".join(name for _, name, _ in traced)
    lines.append(f"  always @(posedge {clock}) $fwrite(fd, \"{fmt}\\n\", {args});")
    lines.append("")
    lines.append("  final $fclose(fd);")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    connections = [f".{clock}({clock})"] + [f".{name}({name})" for _, name, _ in traced]
    lines.append(f"bind {module} slr_gate_rec_{module} u_gate_rec (")
    lines.append(",\n".join("    " + c for c in connections))
    lines.append(");")
    return "\n".join(lines) + "\n"


def replay(module, ports, clock, reset, loose, tiles):
    """Icarus bench that drives the netlist from a trace and checks every output bit."""
    traced = [p for p in ports if p[1] != clock]
    inputs = [p for p in traced if p[0] == "input"]
    outputs = [p for p in traced if p[0] == "output"]
    widths = {name: width for _, name, width in outputs}
    has_reset = reset in {n for _, n, _ in inputs}
    loose = dict(loose)
    if not has_reset:
        for name in widths:
            loose.setdefault(name, FILL)
    for name, valid in loose.items():
        if name not in widths or (valid != FILL and valid not in widths):
            sys.exit(f"gate: {name}@{valid} does not name two outputs of {module}")
        if valid != FILL and widths[name] % widths[valid] != 0:
            sys.exit(f"gate: {name} does not split into one slice per bit of {valid}")

    lines = [f"// Gate-level replay of {module}", "", "`timescale 1ns/1ps", ""]
    lines.append("module slr_gate_replay;")
    lines.append("")
    lines.append(f"  reg {clock} = 1'b0;")
    for _, name, width in inputs:
        lines.append(f"  reg {declare(width)}{name};")
    for _, name, width in outputs:
        lines.append(f"  wire {declare(width, True)}{name};")
        lines.append(f"  reg {declare(width, True)}exp_{name};")
        lines.append(f"  integer unknown_{name} = 0;")
        lines.append(f"  integer wrong_{name} = 0;")
        lines.append(f"  integer skipped_{name} = 0;")
        lines.append(f"  integer first_{name} = -1;")
        if loose.get(name) == FILL:
            lines.append(f"  reg filled_{name} = 1'b0;")
    lines.append("")
    connections = [f".{clock}({clock})"] + [f".{name}({name})" for _, name, _ in traced]
    lines.append(f"  {module} u_gate (")
    lines.append(",\n".join("      " + c for c in connections))
    lines.append("  );")
    lines.append("")
    lines.append("  integer fd;")
    lines.append("  integer got;")
    lines.append("  integer cycle = 0;")
    lines.append("  integer checked = 0;")
    lines.append("  integer errors = 0;")
    lines.append("  integer bit_index;")
    lines.append("  reg armed = 1'b0;")
    lines.append("  integer armed_cycle = 0;")
    lines.append("  reg in_reset = 1'b0;")
    lines.append("  reg reset_checked = 1'b0;")
    lines.append("  reg skip_reset = 1'b0;")
    lines.append("  integer reset_unknown = 0;")
    lines.append("  reg [1023:0] trace;")
    lines.append("")
    lines.append("  // tile use, counted by the tile models")
    lines.append("  integer tile_writes = 0;")
    lines.append("  integer tile_reads = 0;")
    lines.append("  integer tiles_written = 0;")
    lines.append("  integer tiles_read = 0;")
    lines.append("")

    # one compare task per output
    for _, name, width in outputs:
        report = (f"          if (errors <= 20) $display(\"gate: cycle %0d {name}[%0d] is %b, RTL %b\", "
                  f"cycle, bit_index, {name}[bit_index], exp_{name}[bit_index]);")
        lines.append(f"  task check_{name};")
        lines.append("    begin")
        if loose.get(name) == FILL:
            lines.append(f"      if (!filled_{name} && ^{name} !== 1'bx) begin")
            lines.append(f"        filled_{name} = 1'b1;")
            lines.append(f"        $display(\"gate: {name} known from cycle %0d\", cycle);")
            lines.append("      end")
            lines.append(f"      if (!filled_{name} && cycle - armed_cycle == {SETTLE_LIMIT}) begin")
            lines.append(f"        $display(\"gate: {name} still unknown {SETTLE_LIMIT} cycles after the check started\");")
            lines.append("        errors = errors + 1;")
            lines.append("      end")
        lines.append(f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1) begin")
        if loose.get(name) == FILL:
            lines.append(f"        if (!filled_{name}) begin")
            lines.append(f"          skipped_{name} = skipped_{name} + 1;")
            lines.append("        end else begin")
        elif name in loose:
            valid = loose[name]
            lines.append(f"        if (exp_{valid}[bit_index / {width // widths[valid]}] !== 1'b1) begin")
            lines.append(f"          skipped_{name} = skipped_{name} + 1;")
            lines.append("        end else begin")
        else:
            lines.append("        begin")
        lines.append("          checked = checked + 1;")
        lines.append("          if ({0}[bit_index] !== 1'b0 && {0}[bit_index] !== 1'b1) begin".format(name))
        lines.append(f"            unknown_{name} = unknown_{name} + 1;")
        lines.append("            errors = errors + 1;")
        lines.append(f"            if (first_{name} < 0) first_{name} = cycle;")
        lines.append("  " + report)
        lines.append(f"          end else if ({name}[bit_index] !== exp_{name}[bit_index]) begin")
        lines.append(f"            wrong_{name} = wrong_{name} + 1;")
        lines.append("            errors = errors + 1;")
        lines.append(f"            if (first_{name} < 0) first_{name} = cycle;")
        lines.append("  " + report)
        lines.append("          end")
        lines.append("        end")
        lines.append("      end")
        lines.append("    end")
        lines.append("  endtask")
        lines.append("")


    # Every output that is not data under a valid or a fill rule counts as control.
    controls = [(name, width) for _, name, width in outputs if name not in loose]
    if has_reset:
        lines.append("  task check_reset;")
        lines.append("    begin")
        for name, width in controls:
            lines.append(f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)")
            lines.append(f"        if ({name}[bit_index] !== 1'b0 && {name}[bit_index] !== 1'b1) begin")
            lines.append("          reset_unknown = reset_unknown + 1;")
            lines.append(f"          $display(\"gate: {name}[%0d] unknown on leaving reset at cycle %0d\", bit_index, cycle);")
            lines.append("        end")
        total = sum(width for _, width in controls)
        lines.append("      if (reset_unknown == 0)")
        lines.append(f"        $display(\"gate: {len(controls)} control outputs ({total} bits) known on leaving reset "
                     "at cycle %0d\", cycle);")
        lines.append("      else begin")
        lines.append("        $display(\"gate: RESET X, %0d control output bits unknown on leaving reset\", reset_unknown);")
        lines.append("        errors = errors + 1;")
        lines.append("      end")
        lines.append("    end")
        lines.append("  endtask")
        lines.append("")

    fmt = " ".join(["%h"] * len(traced)) + "\\n"
    targets = [name if direction == "input" else f"exp_{name}" for direction, name, _ in traced]
    lines.append("  initial begin")
    lines.append('    if (!$value$plusargs("trace=%s", trace)) begin')
    lines.append('      $display("gate: no +trace file given");')
    lines.append("      $finish(1);")
    lines.append("    end")
    lines.append('    fd = $fopen(trace, "r");')
    lines.append("    if (fd == 0) begin")
    lines.append('      $display("gate: cannot open %0s", trace);')
    lines.append("      $finish(1);")
    lines.append("    end")
    lines.append("")
    if has_reset:
        lines.append("    // +skip_reset holds the reset off and starts the check at once, to show")
        lines.append("    // that the reset check fails on flops that were never reset.")
        lines.append('    skip_reset = $test$plusargs("skip_reset");')
        lines.append("")
    lines.append("    // drive each traced cycle, then compare before the edge")
    lines.append(f"    got = $fscanf(fd, \"{fmt}\", {', '.join(targets)});")
    lines.append(f"    while (got == {len(targets)}) begin")
    if has_reset:
        lines.append("      // Outputs are checked from the first cycle after the first reset, because")
        lines.append("      // every flop of the netlist starts unknown.")
        lines.append("      if (skip_reset) begin")
        lines.append(f"        {reset} = 1'b1;")
        lines.append("        in_reset = 1'b1;")
        lines.append("      end")
        lines.append(f"      if ({reset} === 1'b0) in_reset = 1'b1;")
        lines.append(f"      else if (in_reset && !armed && {reset} === 1'b1) begin")
        lines.append("        armed = 1'b1;")
        lines.append("        armed_cycle = cycle;")
        lines.append("      end")
    else:
        lines.append("      armed = 1'b1;")
    lines.append("      #1;")
    if has_reset:
        lines.append("      if (armed && !reset_checked) begin")
        lines.append("        reset_checked = 1'b1;")
        lines.append("        check_reset;")
        lines.append("      end")
    lines.append("      if (armed) begin")
    for _, name, _ in outputs:
        lines.append(f"        check_{name};")
    lines.append("      end")
    lines.append(f"      {clock} = 1'b1;")
    lines.append("      #1;")
    lines.append(f"      {clock} = 1'b0;")
    lines.append("      cycle = cycle + 1;")
    lines.append("      if (cycle % 1000 == 0) $display(\"gate: %0d cycles, %0d mismatches\", cycle, errors);")
    lines.append(f"      got = $fscanf(fd, \"{fmt}\", {', '.join(targets)});")
    lines.append("    end")
    lines.append("")
    lines.append("    // report the run")
    lines.append("    if (got != -1) begin")
    lines.append('      $display("gate: unparsed trace line after cycle %0d", cycle);')
    lines.append("      errors = errors + 1;")
    lines.append("    end")
    lines.append("    if (!armed) begin")
    lines.append('      $display("gate: the check never started");')
    lines.append("      errors = errors + 1;")
    lines.append("    end")
    lines.append("")
    lines.append("    // list each output that differed or stayed unknown")
    for _, name, _ in outputs:
        lines.append(f"    if (first_{name} >= 0)")
        lines.append(f"      $display(\"gate: {name} wrong in %0d and unknown in %0d bit-cycles, "
                     f"first at cycle %0d\", wrong_{name}, unknown_{name}, first_{name});")
    for name, valid in loose.items():
        if valid == FILL:
            lines.append(f"    $display(\"gate: {name} not compared in %0d bit-cycles before it was known\", skipped_{name});")
        else:
            lines.append(f"    $display(\"gate: {name} not compared in %0d bit-cycles without {valid}\", skipped_{name});")
    if tiles:
        lines.append(f'    $display("gate: {module} tiles: {tiles} in the netlist, %0d written (%0d writes), '
                     '%0d read (%0d reads)", tiles_written, tile_writes, tiles_read, tile_reads);')
        lines.append("    if (tiles_written == 0 || tiles_read == 0) begin")
        lines.append('      $display("gate: the tiles were never both written and read");')
        lines.append("      errors = errors + 1;")
        lines.append("    end")
    if not has_reset:
        lines.append(f'    $display("gate: {module} has no {reset}, so no reset check applies");')
    lines.append(f'    $display("gate: {module} %0d cycles, %0d output bit-cycles checked, %0d mismatches", '
                 "cycle, checked, errors);")
    lines.append("    if (errors == 0 && checked > 0) $display(\"GATE PASSED\");")
    lines.append("    else $display(\"GATE FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def expand_list(path, seen=None):
    """Lines of a Verilator file list with every -F list expanded and paths made absolute."""
    base = os.path.dirname(os.path.abspath(path))
    seen = seen if seen is not None else set()
    lines = []
    with open(path) as text:
        for line in text:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-F "):
                lines += expand_list(os.path.join(base, line[3:].strip()), seen)
            elif line.startswith("+incdir+"):
                lines.append("+incdir+" + os.path.join(base, line[len("+incdir+"):]))
            elif line.startswith(("-", "+")):
                lines.append(line)
            else:
                source = os.path.normpath(os.path.join(base, line))
                if source not in seen:
                    seen.add(source)
                    lines.append(source)
    return lines


def substitute(flist, netlists):
    """File list of a testbench with the RTL of each netlist module taken out and the netlist put in."""
    modules = {}
    for netlist in netlists:
        with open(netlist) as text:
            found = re.findall(r"^module\s+(\w+)", text.read(), re.M)
        if len(found) != 1:
            sys.exit(f"gate: {netlist} must hold exactly one module, it holds {len(found)}")
        modules[found[0]] = netlist
    lines = []
    replaced = set()
    for line in expand_list(flist):
        if not line.startswith(("-", "+")) and line.endswith((".sv", ".v")):
            with open(line) as text:
                defined = set(re.findall(r"^\s*module\s+(?:automatic\s+)?(\w+)", text.read(), re.M))
            if defined & set(modules):
                if len(defined) > 1:
                    sys.exit(f"gate: {line} defines {sorted(defined)}, so one of them cannot be swapped alone")
                replaced |= defined
                continue
        lines.append(line)
    missing = set(modules) - replaced
    if missing:
        sys.exit(f"gate: no RTL file of {sorted(missing)} in {flist}")
    return "".join(f"{line}\n" for line in lines + list(netlists))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["record", "replay", "ports", "probe", "filelist"])
    parser.add_argument("--netlist", required=True, help="netlist, or for filelist the netlists to substitute, comma separated")
    parser.add_argument("--module", help="netlist module, or for filelist the testbench file list")
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--reset", default="i_rst_n")
    parser.add_argument("--loose", default="-", help="data outputs compared only while a valid output is set (data@valid) or once "
                        "every bit is known (data@fill), comma separated")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    if args.kind == "filelist":
        with open(args.out, "w") as out:
            out.write(substitute(args.module, args.netlist.split(",")))
        return
    if not args.module:
        sys.exit("gate: --module is required")

    ports = read_ports(args.netlist, args.module)
    if args.clock not in {name for _, name, _ in ports}:
        sys.exit(f"gate: {args.module} has no clock port {args.clock}")
    loose = {}
    for entry in args.loose.split(","):
        if entry and entry != "-":
            name, _, valid = entry.partition("@")
            if not valid:
                sys.exit(f"gate: {entry} names no valid output")
            loose[name] = valid
    if args.kind == "record":
        text = recorder(args.module, ports, args.clock)
    elif args.kind == "replay":
        text = replay(args.module, ports, args.clock, args.reset, loose, count_tiles(args.netlist))
    elif args.kind == "probe":
        # trace field of the last output that is compared on every cycle
        traced = [p for p in ports if p[1] != args.clock]
        strict = [i for i, (d, n, _) in enumerate(traced, 1) if d == "output" and n not in loose]
        strict = strict or [i for i, (d, n, _) in enumerate(traced, 1) if d == "output" and loose.get(n) == FILL]
        if not strict:
            sys.exit(f"gate: {args.module} has no output compared on every cycle")
        text = f"{strict[-1]}\n"
    else:
        text = "".join(f"{d} {n} {w}\n" for d, n, w in ports)
    with open(args.out, "w") as out:
        out.write(text)


if __name__ == "__main__":
    main()
