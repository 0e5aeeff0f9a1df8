#!/usr/bin/env python3
"""Gate-level reset test of a routed unit in Icarus Verilog, every flop and macro unknown at the start."""
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
RESET_CYCLES = 8
CHECK_CYCLES = 32
# control outputs are these and every one-bit output
CONTROL = re.compile(r"_(valid|ready|error|irq)$")


def ports(netlist, unit):
    text = netlist.read_text()
    match = re.search(rf"^module {unit}\b(.*?)^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"FAIL gl-reset {unit}: no module {unit} in {netlist}")
    found = []
    for direction, width, names in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);", match.group(1), re.M):
        for name in names.split(","):
            name = name.strip()
            bits = 1
            if width:
                high, low = map(int, width[1:-1].split(":"))
                bits = abs(high - low) + 1
            found.append((direction, name, width, bits))
    return found


def testbench(unit, found):
    lines = ["`timescale 1ns/10ps", "module gl_reset_tb;"]
    for direction, name, width, _ in found:
        lines.append(f"  {'reg' if direction == 'input' else 'wire'} {width} {name};")
    controls = [(name, bits) for direction, name, _, bits in found
                if direction == "output" and (bits == 1 or CONTROL.search(name))]
    if not controls:
        raise SystemExit(f"FAIL gl-reset {unit}: no control outputs")
    inputs = [name for direction, name, _, _ in found if direction == "input" and name not in ("clk", "rst_n")]
    connections = ",\n".join(f"    .{name}({name})" for _, name, _, _ in found)
    lines.append(f"  {unit} dut (\n{connections}\n  );")
    lines.append("  integer unknown = 0;")
    lines.append("  integer cycle;")
    lines.append("  always #1.25 clk = ~clk;")
    lines.append("  initial begin")
    lines.append("    clk = 1'b0;")
    lines.append("    rst_n = 1'b0;")
    lines += [f"    {name} = '0;" for name in inputs]
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge clk);")
    lines.append("    rst_n = 1'b1;")
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    for name, _ in controls:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append(f"        unknown = unknown + 1;")
        lines.append(f"        $display(\"X on {name} = %b, cycle %0d after reset\", {name}, cycle);")
        lines.append("      end")
    lines.append("    end")
    lines.append(f"    $display(\"controls {len(controls)} unknown %0d\", unknown);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: gl_reset.py <unit>")
    unit = sys.argv[1]
    flow = pathlib.Path(os.environ["FLOW_HOME"])
    netlist = ROOT / "build" / "pnr" / unit / "results" / "asap7" / unit / "base" / "6_final.v"
    if not netlist.is_file():
        sys.exit(f"FAIL gl-reset {unit}: no routed netlist {netlist}")
    work = ROOT / "build" / "gl_reset" / unit
    work.mkdir(parents=True, exist_ok=True)
    found = ports(netlist, unit)
    (work / "tb.v").write_text(testbench(unit, found))

    cells = sorted((flow / "platforms" / "asap7" / "verilog" / "stdcell").glob("*RVT*.v"))
    cells.append(flow / "platforms" / "asap7" / "verilog" / "stdcell" / "empty.v")
    macros = sorted((ROOT / "dv" / "tb" / "macros").glob("*.sv"))
    build = ["iverilog", "-g2012", "-o", str(work / "sim"), "-s", "gl_reset_tb",
             str(work / "tb.v"), str(netlist)] + [str(path) for path in cells + macros]
    result = subprocess.run(build, capture_output=True, text=True)
    (work / "build.log").write_text(result.stdout + result.stderr)
    if result.returncode:
        print(result.stdout + result.stderr)
        sys.exit(f"FAIL gl-reset {unit}: iverilog, see {work / 'build.log'}")
    result = subprocess.run(["vvp", "-n", str(work / "sim")], capture_output=True, text=True, timeout=1800)
    (work / "sim.log").write_text(result.stdout + result.stderr)
    summary = re.search(r"^controls (\d+) unknown (\d+)$", result.stdout, re.M)
    if result.returncode or not summary:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        sys.exit(f"FAIL gl-reset {unit}: simulation did not finish, see {work / 'sim.log'}")
    controls, unknown = map(int, summary.groups())
    if unknown:
        print("\n".join(result.stdout.splitlines()[:20]))
        sys.exit(f"FAIL gl-reset {unit}: {unknown} unknown control samples after reset, see {work / 'sim.log'}")
    print(f"PASS gl-reset {unit}: {controls} control outputs known for {CHECK_CYCLES} cycles after reset")


if __name__ == "__main__":
    main()
