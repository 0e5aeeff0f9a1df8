#!/usr/bin/env python3
"""Gate-level reset test of a unit's netlist in Icarus Verilog, every flop and macro unknown at the start."""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

import gl_test
import gl_top

ROOT = pathlib.Path(__file__).resolve().parent.parent
RESET_CYCLES = 8
CHECK_CYCLES = 32
SIM_TIMEOUT = 3600
# control outputs are the handshakes, the interrupt, the state flags and the synchronized reset. The
# other one-bit outputs are payload qualified by a valid (an AXI last or lock, a register write, a
# bank number), which the specification leaves undefined in reset, so they are reported and do not fail
CONTROL = re.compile(r"(valid|ready|_error|_pslverr|^irq|_free|_busy|_fault|_caught|_cutting|_clear|_active_bank|^rst_sync_n)$")
# the top's outputs that the specification holds low in reset, with the error and the interrupt
TOP_CONTROLS = ["apb_pready", "apb_pslverr", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid",
                "m_axi_rready", "nand_req_valid", "nand_data_ready", "irq"]
FLOP = "DFFASRHQNx1_ASAP7_75t_R"
# cells that hold state, where a walk back through the logic stops
SEQUENTIAL = re.compile(r"^(DFF|SDF|DHL|DLL|ICG|fake)")
# pins that drive a net, the rest are inputs
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "GCLK", "H", "L", "rd_out", "rdata_out"}

# the soft core's full-size synthesis takes about two hours and 12.7 GB, which does not fit
# beside the layout runs, so it is run at its layout size
LAYOUT_SIZE = {"grl_sdec"}


def fail(unit, message, result="error"):
    print(f"FAIL gl-reset {unit}: {message}")
    return result


def run(command, log, timeout):
    # exit code, wall time and peak memory in GB of one child
    started = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, cwd=ROOT)
        timer = threading.Timer(timeout, process.kill)
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timer.cancel()
    return os.waitstatus_to_exitcode(status), time.time() - started, usage.ru_maxrss / 1e6


def stale(netlist):
    # older than a source of the design or the flow setting
    made = netlist.stat().st_mtime
    sources = [path for path in (ROOT / "rtl").rglob("*") if path.is_file()] + [ROOT / "syn" / "config.mk"]
    return any(path.stat().st_mtime > made for path in sources)


def choose_enterprise(unit):
    # a unit the enterprise top gives its own parameters takes the full-size synthesis at them
    given = gl_top.top_parameters(unit, "enterprise")
    if gl_top.netlist_build(unit, "enterprise", given) == "client":
        return None
    wanted = gl_top.synth_arguments(unit, "enterprise", given)
    netlist = gl_top.netlist_path(unit, "enterprise")
    recorded = gl_top.recorded_parameters(unit, "enterprise")
    if not netlist.is_file() or stale(netlist) or recorded != wanted:
        make = ["make", "--no-print-directory", f"synth-unit-{unit}", "SYNTH_BUILD=enterprise",
                f"SYNTH_PARAMS={wanted}"]
        print(f"gl-reset {unit}: netlist missing, older than the sources or at other parameters, "
              f"running {' '.join(make)}")
        if subprocess.run(make, cwd=ROOT).returncode or not netlist.is_file():
            return None, None, f"{' '.join(make)} failed"
        recorded = gl_top.recorded_parameters(unit, "enterprise")
    state = "not recorded by the flow" if recorded is None else f"recorded as '{recorded}'"
    return netlist, f"synthesized at full size for the enterprise top, '{wanted}' beyond rtl/enterprise.f, " \
        f"parameters {state}", None


def choose(unit, build="client"):
    # the routed netlist of a layout in this checkout, else the flow's synthesis, made if missing or stale
    if build == "enterprise" and unit not in LAYOUT_SIZE | {"grl_reset_sync"}:
        chosen = choose_enterprise(unit)
        if chosen:
            return chosen
    netlist = gl_test.routed_netlist(unit)
    if netlist.is_file():
        if stale(netlist):
            return None, None, f"routed netlist {netlist} is older than the sources, lay it out again or remove it"
        return netlist, gl_test.routed_size(unit), None
    if unit in LAYOUT_SIZE:
        work = ROOT / "build" / "pnr-synth" / unit
        make = ["make", "--no-print-directory", "pnr-synth", f"PNR_UNIT={unit}"]
    else:
        work = ROOT / "build" / "synth" / f"client_{unit}"
        make = ["make", "--no-print-directory", f"synth-unit-{unit}"]
    netlist = work / "results" / "asap7" / unit / "base" / "1_2_yosys.v"
    if not netlist.is_file() or stale(netlist):
        print(f"gl-reset {unit}: netlist missing or older than the sources, running {' '.join(make)}")
        if subprocess.run(make, cwd=ROOT).returncode or not netlist.is_file():
            return None, None, f"{' '.join(make)} failed"
    if unit in LAYOUT_SIZE:
        return netlist, f"synthesized at layout size {(work / 'size.txt').read_text().strip()}", None
    return netlist, "synthesized at full size", None


def ports(text, unit):
    # the port list of gl_test, with each port's width in bits
    found = gl_test.ports(text, unit)
    if found is None:
        return None
    with_bits = []
    for direction, width, name in found:
        bits = 1
        if width:
            high, low = map(int, width[1:-1].split(":"))
            bits = abs(high - low) + 1
        with_bits.append((direction, name, width, bits))
    return with_bits


def controls(found):
    return [(name, bits) for direction, name, _, bits in found if direction == "output" and CONTROL.search(name)]


def payload_bits(found):
    return [(name, bits) for direction, name, _, bits in found
            if direction == "output" and bits == 1 and not CONTROL.search(name)]


def testbench(unit, found, checked, payload, low):
    lines = ["`timescale 1ns/10ps", "module gl_reset_tb;"]
    for direction, name, width, _ in found:
        lines.append(f"  {'reg' if direction == 'input' else 'wire'} {width} {name};")
    inputs = [name for direction, name, _, _ in found if direction == "input" and name not in ("clk", "rst_n")]
    connections = ",\n".join(f"    .{name}({name})" for _, name, _, _ in found)
    lines.append(f"  {unit} dut (\n{connections}\n  );")
    lines.append("  integer unknown = 0;")
    lines.append("  integer high = 0;")
    lines.append("  integer cycle;")
    lines.append("  always #1.25 clk = ~clk;")
    lines.append("  initial begin")
    lines.append("    clk = 1'b0;")
    lines.append("    rst_n = 1'b0;")
    lines += [f"    {name} = '0;" for name in inputs]

    # in reset, from before the first clock edge, so that a flop without reset cannot be flushed
    lines.append("    #0.5;")
    lines.append(f"    for (cycle = 0; cycle < {RESET_CYCLES}; cycle = cycle + 1) begin")
    for name, _ in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append("        unknown = unknown + 1;")
        lines.append(f"        $display(\"X on {name} = %b, cycle %0d in reset\", {name}, cycle);")
        lines.append("      end")
        if name in low:
            lines.append(f"      else if ({name} !== '0) begin")
            lines.append("        high = high + 1;")
            lines.append(f"        $display(\"high on {name} = %b, cycle %0d in reset\", {name}, cycle);")
            lines.append("      end")
    lines.append("      @(negedge clk);")
    lines.append("    end")
    lines.append("    rst_n = 1'b1;")

    # after reset
    lines.append(f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin")
    lines.append("      @(negedge clk);")
    for name, _ in checked:
        lines.append(f"      if (^{name} === 1'bx) begin")
        lines.append("        unknown = unknown + 1;")
        lines.append(f"        $display(\"X on {name} = %b, cycle %0d after reset\", {name}, cycle);")
        lines.append("      end")
    for name, _ in payload:
        lines.append(f"      if ({name} === 1'bx && cycle == {CHECK_CYCLES - 1}) $display(\"payload X on {name}\");")
    lines.append("    end")
    lines.append(f"    $display(\"controls {len(checked)} unknown %0d high %0d\", unknown, high);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def top_controls():
    # the top's control outputs and the unit port driving each, read from the top's instances
    text = (ROOT / "rtl" / "top" / "grl_top.sv").read_text()
    header, body = text.split(");", 1)
    outputs = []
    for width, name in re.findall(r"^\s*output\s+\w+\s*(\[[^\]]*\])?\s*(\w+)", header, re.M):
        if CONTROL.search(name) or name in TOP_CONTROLS:
            outputs.append(name)
    outputs += [name for name in TOP_CONTROLS if name not in outputs]
    drivers = {}
    module = None
    for line in body.splitlines():
        start = re.match(r"^\s*(grl_\w+)\s+(#\(|u_\w+\s*\()", line)
        if start:
            module = start.group(1)
        connection = re.match(r"^\s*\.(\w+)\s*\((\w+)(\[\w+\])?\s*\)", line)
        if module and connection and connection.group(2) in outputs:
            drivers[connection.group(2)] = (module, connection.group(1))
    return outputs, drivers


def planted_copy(text, output, instance):
    # a copy with one flop's reset pin tied inactive, as if the flop were written without reset. The
    # flop is the named one, or else the first in the output's fan-in whose next state depends on itself
    cell_pattern = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
    instances = []
    for match in cell_pattern.finditer(text):
        if match.group(1) in ("module", "input", "output", "wire"):
            continue
        pins = dict(re.findall(r"\.(\w+)\(([^()]*?)\)\s*,?", match.group(3)))
        instances.append((match.group(1), match.group(2), pins, match))
    driver = {}
    for k, (_, _, pins, _) in enumerate(instances):
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                driver[net.strip()] = k
    aliases = dict((left.strip(), right.strip()) for left, right in
                   re.findall(r"^\s*assign\s+(\S+)\s*=\s*(\S+)\s*;", text, re.M))

    def tied_high(net):
        return net in ("1'h1", "1'b1") or (net in driver and instances[driver[net]][0].startswith("TIEHI"))

    def fan_in(net):
        # flops with a reset reached backwards through the logic from the net, nearest first
        seen, flops, queue = set(), [], [net]
        while queue:
            net = queue.pop(0)
            while net in aliases and net not in seen:
                seen.add(net)
                net = aliases[net]
            if net in seen or net not in driver:
                continue
            seen.add(net)
            kind, _, pins, _ = instances[driver[net]]
            if kind == FLOP:
                flops.append(driver[net])
            if not SEQUENTIAL.match(kind):
                queue += [value.strip() for pin, value in pins.items() if pin not in OUTPUT_PINS]
        return flops

    for k in fan_in(output):
        kind, name, pins, match = instances[k]
        if instance and name.lstrip("\\") != instance:
            continue
        if not instance and k not in fan_in(pins["D"].strip()):
            continue
        pin = "SETN" if tied_high(pins["RESETN"].strip()) else "RESETN"
        body = match.group(0).replace(f".{pin}({pins[pin]})", f".{pin}(1'b1)")
        return text[:match.start()] + body + text[match.end():], f"{name} {pin} tied inactive"
    return None, None


def check(unit, flow, planted, instance, build="client"):
    netlist, kind, problem = choose(unit, build)
    if netlist is None:
        return fail(unit, f"no netlist, {problem}")
    work = ROOT / "build" / ("gl_reset_planted" if planted else "gl_reset") / \
        (unit if build == "client" else f"{build}_{unit}")
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    text = netlist.read_text()
    found = ports(text, unit)
    if not found:
        return fail(unit, f"no module {unit} in {netlist}")
    checked = controls(found)
    if not checked:
        return fail(unit, "no control outputs")
    outputs, drivers = top_controls()
    top = {port: name for name, (module, port) in drivers.items() if module == unit}
    missed = [port for port in top if port not in dict(checked)]
    if missed:
        return fail(unit, f"top control outputs not checked: {' '.join(missed)}")
    print(f"gl-reset {unit}: {netlist.relative_to(ROOT)}, {kind}, {gl_test.count_cells(text)} cells")
    print(f"gl-reset {unit}: {len(checked)} control outputs: {' '.join(name for name, _ in checked)}")
    if top:
        print(f"gl-reset {unit}: drives top outputs {' '.join(f'{top[port]}' for port in top)}")
    if planted:
        # the top's outputs first, then the unit's other control outputs, bit by bit
        names = list(top) + [name for name, _ in checked if name not in top]
        bits = dict(checked)
        targets = [instance[0]] if instance else \
            [name if bits[name] == 1 else f"{name}[{bit}]" for name in names for bit in range(bits[name])]
        for target in targets:
            copy, fault = planted_copy(text, target, instance[1] if instance else None)
            if copy:
                break
        if not copy:
            return fail(unit, "no flop with a reset that holds its own state drives a control output")
        print(f"gl-reset {unit}: deliberate test bug on a copy of the netlist, {fault} (fan-in of {target})")
        netlist = work / "planted.v"
        netlist.write_text(copy)
    # the synchronized reset, like the top's control outputs, is low in reset
    low = set(top) | {"rst_sync_n"}
    (work / "tb.v").write_text(testbench(unit, found, checked, payload_bits(found), low))

    models = sorted((flow / "platforms" / "asap7" / "verilog" / "stdcell").glob("*RVT*.v"))
    models.append(flow / "platforms" / "asap7" / "verilog" / "stdcell" / "empty.v")
    models += sorted((ROOT / "dv" / "tb" / "macros").glob("*.sv"))
    build = ["iverilog", "-g2012", "-o", str(work / "sim"), "-s", "gl_reset_tb",
             str(work / "tb.v"), str(netlist)] + [str(path) for path in models]
    status, build_time, build_memory = run(build, work / "build.log", SIM_TIMEOUT)
    if status:
        print((work / "build.log").read_text()[-3000:])
        return fail(unit, f"iverilog, see {work / 'build.log'}")
    status, sim_time, sim_memory = run(["vvp", "-n", str(work / "sim")], work / "sim.log", SIM_TIMEOUT)
    print(f"gl-reset {unit}: iverilog {build_time:.0f} s {build_memory:.2f} GB, vvp {sim_time:.0f} s {sim_memory:.2f} GB")
    log = (work / "sim.log").read_text()
    summary = re.search(r"^controls (\d+) unknown (\d+) high (\d+)$", log, re.M)
    if status or not summary:
        print(log[-3000:])
        return fail(unit, f"simulation did not finish, see {work / 'sim.log'}")
    count, unknown, high = map(int, summary.groups())
    if unknown or high:
        print("\n".join([line for line in log.splitlines() if line.startswith(("X on", "high on"))][:20]))
    if unknown:
        return fail(unit, f"{unknown} unknown control samples, see {work / 'sim.log'}", "unknown")
    if high:
        return fail(unit, f"{high} samples of a top control output high in reset, see {work / 'sim.log'}")
    unknown_payload = re.findall(r"^payload X on (\w+)$", log, re.M)
    if unknown_payload:
        print(f"gl-reset {unit}: one-bit payload outputs unknown after reset: {' '.join(unknown_payload)}")
    print(f"PASS gl-reset {unit}: {count} control outputs known in reset and for {CHECK_CYCLES} cycles after it")
    return "pass"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--planted", action="store_true",
                        help="run a copy of the netlist with one flop's reset tied off, which must fail")
    parser.add_argument("--instance", nargs=2, metavar=("OUTPUT", "FLOP"),
                        help="the control output and the flop of its fan-in to plant the fault on")
    parser.add_argument("--build", choices=["client", "enterprise"], default="client",
                        help="the top whose parameters the netlists take")
    args = parser.parse_args()
    flow = pathlib.Path(os.environ["FLOW_HOME"])
    results = {}
    for unit in args.units:
        started = time.time()
        result = check(unit, flow, args.planted, args.instance, args.build)
        print(f"gl-reset {unit}: {time.time() - started:.0f} s")
        if args.planted:
            # only unknown control samples count as the fault caught, not a build error
            caught = result == "unknown"
            print(f"{'PASS' if caught else 'FAIL'} gl-reset-planted {unit}: deliberate test bug "
                  f"{'caught' if caught else 'not caught'}")
            result = "pass" if caught else "fail"
        results[unit] = result == "pass"

    if args.planted:
        return all(results.values())
    # coverage of the top's control outputs by the units run
    outputs, drivers = top_controls()
    print("top control output coverage:")
    covered = True
    for name in outputs:
        if name not in drivers:
            print(f"  {name}: driven by no unit port in grl_top (glue logic or missing), not covered")
            covered = False
            continue
        module, port = drivers[name]
        state = {True: "pass", False: "fail", None: "not run"}[results.get(module)]
        print(f"  {name}: {module}.{port} {state}")
        covered = covered and state == "pass"
    # the coverage counts when every unit driving a top output has run
    if not set(args.units) >= {module for module, _ in drivers.values()}:
        return all(results.values())
    print(f"{'PASS' if covered else 'FAIL'} gl-reset coverage: {len(outputs)} top control outputs")
    return all(results.values()) and covered

if __name__ == "__main__":
    sys.exit(0 if main() else 1)
