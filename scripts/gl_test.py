#!/usr/bin/env python3
"""A unit's own test run on its gate-level netlist, the cell functions read from the platform Liberty."""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# the unit's make target, the variable holding its testbench's file list, files that take
# the place of a file of that list at gate level, and the unit's registers the testbench reads
# by hierarchical name, each rebuilt from the netlist's flops of that register
UNITS = {
    "grl_code_table": ("test-ct", "CT_TB_FILES", {"rtl/bind/grl_ct_bind.sv": "dv/gl/ct/grl_ct_bind.sv"}, {}),
    "grl_chk": ("test-chk", "CHK_TB_FILES", {}, {}),
    "grl_hdec": ("test-hdec", "HDEC_TB_FILES", {}, {}),
    "grl_sdec": ("test-sdec", "SDEC_TB_FILES", {}, {}),
    "grl_comb": ("test-comb", "COMB_TB_FILES", {}, {"queue_count": "u_sense_queue.count", "beat_q": "beat_q"}),
    "grl_seq": ("test-seq", "SEQ_FILES", {"dv/unit/seq/grl_seq_tb.sv": "dv/gl/seq/grl_seq_tb.sv"}, {}),
}

# submodules laid out alone, each run in the enclosing unit's test with the rest of the unit
# in rtl: the test's make target and the variable holding its file list
SUBMODULES = {
    "grl_sdec_aux": ("test-sdec", "SDEC_TB_FILES"),
}

# cell pairs of equal pins, the first cell in the netlist of a listed type is swapped for the planted fault
FLIPS = [
    ("XNOR2x2_ASAP7_75t_R", "XOR2x2_ASAP7_75t_R"),
    ("XOR2x2_ASAP7_75t_R", "XNOR2x2_ASAP7_75t_R"),
    ("AND2x2_ASAP7_75t_R", "OR2x2_ASAP7_75t_R"),
    ("NAND2xp5_ASAP7_75t_R", "NOR2xp33_ASAP7_75t_R"),
]

# cells without logic, left out of the count
PHYSICAL = re.compile(r"^(TAPCELL|FILLER|DECAP)")

CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib",
]

SIM_TIMEOUT = int(os.environ.get("GL_TIMEOUT", "14400"))


def fail(unit, message):
    print(f"FAIL gl-test {unit}: {message}")
    sys.exit(1)


def setting(name):
    rule = f"show:\n\t@echo $({name})\n"
    result = subprocess.run(["make", "--no-print-directory", "-s", "-f", "syn/config.mk", "-f", "-", "show"],
                            input=rule, capture_output=True, text=True, cwd=ROOT)
    if result.returncode:
        raise SystemExit(f"cannot read {name} of syn/config.mk: {result.stderr}")
    return result.stdout.strip()


def ports(text, unit):
    match = re.search(rf"^module {re.escape(unit)}\b(.*?)^endmodule", text, re.S | re.M)
    if not match:
        return None
    found = []
    for direction, width, names in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);",
                                              match.group(1), re.M):
        for name in names.split(","):
            found.append((direction, width, name.strip()))
    return found


def routed_netlist(unit):
    return ROOT / "build" / "pnr" / unit / "results" / "asap7" / unit / "base" / "6_final.v"


def routed_size(unit):
    # the setting the layout run recorded beside its results, empty at full size
    record = ROOT / "build" / "pnr" / unit / "size.txt"
    return f"routed at {(record.read_text().strip() if record.is_file() else '') or 'full size'}"


def count_cells(text):
    types = re.findall(r"^\s*(\w+_ASAP7_75t_\w+|fake(?:ram|regfile)\w*)\s+\S+\s*\(", text, re.M)
    return sum(1 for name in types if not PHYSICAL.match(name))


def flip(netlist, out, instance):
    text = netlist.read_text()
    for old, new in FLIPS:
        pattern = rf"^(\s*){old}(\s+)(\S+)(\s*\()"
        for match in re.finditer(pattern, text, re.M):
            if instance and match.group(3).lstrip("\\") != instance:
                continue
            start, end = match.span()
            replaced = f"{match.group(1)}{new}{match.group(2)}{match.group(3)}{match.group(4)}"
            out.write_text(text[:start] + replaced + text[end:])
            return f"{match.group(3)} from {old} to {new}"
    return None


def flatten(unit, netlist, work, flow, purge=False):
    text = netlist.read_text()
    macros = sorted(set(re.findall(r"^\s*(fake(?:ram|regfile)\w*)\s", text, re.M)))
    lib_dir = flow / "platforms" / "asap7" / "lib" / "NLDM"
    script = [f"read_liberty -ignore_miss_func {lib_dir / name}" for name in CELL_LIBS]
    script += [f"read_liberty -lib {lib_dir / (name + '.lib')}" for name in macros]
    script += [
        f"read_verilog {netlist}",
        f"hierarchy -check -top {unit}",
        "flatten",
    ]
    # wires that only alias another one or drive nothing, which no flop probe needs
    script += ["opt_clean -purge"] if purge else []
    script += [
        f"rename {unit} {unit}_netlist",
        "stat",
        f"write_verilog -noattr {work / 'netlist_flat.v'}",
    ]
    (work / "flatten.ys").write_text("\n".join(script) + "\n")
    result = subprocess.run(["yosys", "-q", "-l", str(work / "flatten.log"), str(work / "flatten.ys")],
                            capture_output=True, text=True)
    if result.returncode:
        print(result.stdout[-3000:] + result.stderr[-3000:])
        fail(unit, f"yosys could not flatten {netlist}, see {work / 'flatten.log'}")
    return macros, count_cells(text)


def probe_bits(flat_text, register):
    # a flop of the register is named after it, its output is Q or the inverted QN
    bits = {}
    pattern = rf"^\s*wire \\({re.escape(register)}(?:\[(\d+)\])?\$\S*)\.(Q|QN) ;"
    for match in re.finditer(pattern, flat_text, re.M):
        index = int(match.group(2) or 0)
        reference = f"u_netlist.\\{match.group(1)}.{match.group(3)} "
        bits[index] = f"~{reference}" if match.group(3) == "QN" else reference
    return bits


def shim(unit, found, parameters, probes, header=None):
    # the testbench's module name over the netlist, with the layout parameters it was built at. A
    # submodule takes its rtl header, so that its parent connects to it as to the rtl
    if header:
        lines = [header, ""]
    else:
        lines = [f"module {unit}"]
        if parameters:
            lines[-1] += " #("
            lines += [f"    parameter int {name} = {value}{',' if k + 1 < len(parameters) else ''}"
                      for k, (name, value) in enumerate(parameters)]
            lines.append(") (")
        else:
            lines[-1] += " ("
        lines += [f"    {direction} logic {width + ' ' if width else ''}{name}{',' if k + 1 < len(found) else ''}"
                  for k, (direction, width, name) in enumerate(found)]
        lines.append(");")
        lines.append("")
    for name, bits in probes.items():
        lines.append(f"  logic [{max(bits)}:0] {name};")
    if probes:
        lines.append("")
    for name, bits in probes.items():
        lines += [f"  assign {name}[{index}] = {bits[index]};" for index in sorted(bits)]
    if probes:
        lines.append("")
    lines.append("  longint unsigned gl_cycles = 0;")
    lines.append("")
    lines.append("  always @(posedge clk) gl_cycles <= gl_cycles + 1;")
    lines.append("")
    if parameters or header:
        lines.append("  initial begin")
        for name, value in parameters:
            lines.append(f"    if ({name} != {value}) $fatal(1, \"gate-level netlist is built at {name}={value}\");")
        # the rtl ports take their widths from the run's packages
        for _, width, name in found if header else []:
            bits = 1 + int(width[1:-1].split(":")[0]) - int(width[1:-1].split(":")[1]) if width else 1
            lines.append(f"    if ($bits({name}) != {bits}) $fatal(1, \"the netlist has {bits} bits of {name}\");")
        lines.append("  end")
        lines.append("")
    lines.append("  final $display(\"gl-test cycles %0d\", gl_cycles);")
    lines.append("")
    lines.append(f"  {unit}_netlist u_netlist (")
    lines += [f"      .{name}({name}){',' if k + 1 < len(found) else ''}" for k, (_, _, name) in enumerate(found)]
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def expand(tokens, tree):
    files = []
    k = 0
    while k < len(tokens):
        token = tokens[k]
        if token == "-f":
            listed = [line.strip() for line in (tree / tokens[k + 1]).read_text().splitlines()]
            files += expand(" ".join(line for line in listed if line and not line.startswith("//")).split(), tree)
            k += 2
            continue
        files.append(token)
        k += 1
    return files


def copy_tree(tree):
    # the files git knows, tracked or not ignored
    tree.mkdir(parents=True)
    listed = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                            capture_output=True, text=True, cwd=ROOT, check=True).stdout.split("\0")
    for name in filter(None, listed):
        if (ROOT / name).is_file():
            (tree / name).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / name, tree / name)


def macro_models(unit, macros):
    models = []
    for macro in macros:
        model = ROOT / "dv" / "tb" / "macros" / f"{macro}.sv"
        if not model.is_file():
            fail(unit, f"no simulation model of the macro {macro}")
        models.append(model)
        for helper in sorted(set(re.findall(r"\b(grl_tb_\w+)\s", model.read_text()))):
            helper_file = ROOT / "dv" / "tb" / "macros" / f"{helper}.sv"
            if helper_file.is_file() and helper_file not in models:
                models.append(helper_file)
    return models


def rtl_header(unit, found):
    # the submodule's rtl header, and the parameters of its netlist, the defaults where its layout
    # setting gives none. gl_top imports this module, so it is imported here
    import gl_top
    text, declared, names = gl_top.header(unit)
    if sorted(names) != sorted(name for _, _, name in found):
        fail(unit, "the ports of the netlist are not those of its rtl")
    text = re.sub(r"\n\s*\n(\s*\n)+", "\n\n", re.sub(r"[ \t]+\n", "\n", text))
    given = re.findall(r"-G\s*(\w+)=(\S+)", setting(f"GRL_LAYOUT_{unit}"))
    build = setting(f"GRL_LAYOUT_BUILD_{unit}") or "client"
    return text, gl_top.built_parameters(declared, build, given)


def submodule_files(unit, listed, tree):
    # the test's own list without the submodule's source, the bind statements into the
    # submodule taken out of the tree, and their checkers when nothing else uses them
    import gl_top
    source = str(gl_top.unit_folder(unit).relative_to(ROOT) / f"{unit}.sv")
    if source not in listed:
        fail(unit, f"{source} is not in the test's file list")
    sources = [name for name in listed if not name.startswith(("-", "+")) and name != source]
    checkers = set()
    for name in sources:
        checkers.update(re.findall(rf"^\s*bind\s+{unit}\s+(\w+)", (tree / name).read_text(), re.M))
    dropped = gl_top.drop_binds(tree, {unit}, sources)
    texts = {name: gl_top.strip_comments((tree / name).read_text()) for name in sources}
    unused = []
    for checker in sorted(checkers):
        defined = [name for name, text in texts.items() if re.search(rf"^\s*module\s+{checker}\b", text, re.M)]
        if not any(re.search(rf"\b{checker}\b", text) for name, text in texts.items() if name not in defined):
            unused += defined
    print(f"gl-test {unit}: bind statements into it left out: {len(dropped)}"
          f"{', checker files left out: ' + ' '.join(unused) if unused else ''}")
    return [name for name in listed if name != source and name not in unused]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--netlist", help="netlist of the flow, by default the routed one")
    parser.add_argument("--planted", action="store_true",
                        help="run a copy of the netlist with one gate swapped, which the test must fail")
    parser.add_argument("--instance", help="the instance to swap, by default the first of a listed cell type")
    args = parser.parse_args()
    unit = args.unit
    if unit in SUBMODULES:
        target, variable = SUBMODULES[unit]
        replace, probes = {}, {}
    elif unit in UNITS:
        target, variable, replace, probes = UNITS[unit]
    else:
        fail(unit, f"no unit test known at gate level, units are {' '.join([*UNITS, *SUBMODULES])}")
    flow = pathlib.Path(os.environ["FLOW_HOME"])
    python = os.environ.get("PYTHON", "python3")
    jobs = os.environ.get("JOBS", "2")

    netlist = pathlib.Path(args.netlist) if args.netlist else routed_netlist(unit)
    netlist = netlist.resolve()
    if not netlist.is_file():
        fail(unit, f"no netlist {netlist}")
    work = ROOT / "build" / ("gl_planted" if args.planted else "gl_test") / unit
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    started = time.time()

    if args.planted:
        planted = work / "netlist_planted.v"
        swapped = flip(netlist, planted, args.instance)
        if not swapped:
            fail(unit, "no gate to swap in the netlist")
        print(f"gl-test {unit}: deliberate test bug, {swapped}")
        netlist = planted

    # the repository copy at the unit's layout sizes
    tree = work / "tree"
    copy_tree(tree)
    sizes = os.environ.get("PNR_SIZES") or setting(f"GRL_LAYOUT_PKG_{unit}")
    if sizes:
        subprocess.run([sys.executable, str(ROOT / "scripts" / "sized_files.py"), "--tree", str(tree),
                        str(work / "sized"), "rtl/client.f"] + sizes.split(),
                       check=True, cwd=ROOT, capture_output=True)
    parameters = re.findall(r"-G\s*(\w+)=(\S+)", setting(f"GRL_LAYOUT_{unit}"))

    macros, cells = flatten(unit, netlist, work, flow)
    found = ports((work / "netlist_flat.v").read_text(), f"{unit}_netlist")
    if not found:
        fail(unit, "no ports in the flattened netlist")
    flat_text = (work / "netlist_flat.v").read_text()
    probe_map = {}
    for name, register in probes.items():
        bits = probe_bits(flat_text, register)
        if not bits or sorted(bits) != list(range(max(bits) + 1)):
            fail(unit, f"no complete set of flops of {register} in the netlist for the testbench's {name}")
        probe_map[name] = bits
    header = None
    if unit in SUBMODULES:
        header, parameters = rtl_header(unit, found)
    (work / "shim.sv").write_text(shim(unit, found, parameters, probe_map, header))

    # the testbench's files: its packages and its own sources, the netlist in place of the rtl,
    # or for a submodule the whole list with the netlist in place of the submodule
    shown = subprocess.run(["make", "--no-print-directory", "-s", "-C", str(tree), "--eval",
                            f"gl-show:\n\t@echo $({variable})\n", "gl-show"],
                           capture_output=True, text=True)
    if shown.returncode or not shown.stdout.strip():
        fail(unit, f"no file list in {variable}: {shown.stderr}")
    listed = expand(shown.stdout.split(), tree)
    if unit in SUBMODULES:
        files = submodule_files(unit, listed, tree)
    else:
        files = []
        for name in listed:
            name = replace.get(name, name)
            if name.startswith("-I") or name.startswith("+incdir"):
                files.append(name)
            elif name.startswith("dv/") or name.endswith("_pkg.sv"):
                files.append(name)
    models = macro_models(unit, macros)
    files += [str(path) for path in models] + [str(work / "netlist_flat.v"), str(work / "shim.sv")]
    (work / "files.txt").write_text("\n".join(files) + "\n")

    command = ["make", "--no-print-directory", "-C", str(tree), target, f"{variable}={' '.join(files)}",
               f"JOBS={jobs}", f"PYTHON={python}", "OBJCACHE="]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT)
        output = result.stdout + result.stderr
        status = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode() + (expired.stderr or b"").decode()
        status = None
    (work / "test.log").write_text(output)
    seconds = time.time() - started
    logs = sorted(path for path in tree.glob("build/**/*.log") if path.name != "build.log")
    sim_text = "".join(path.read_text(errors="replace") for path in logs)
    counted = re.findall(r"^gl-test cycles (\d+)$", sim_text, re.M)
    cycles = counted[-1] if counted else "unknown"
    size = f"{cells} cells" if cells else "cell count unknown"
    where = f"{netlist.name} ({size}{', macros ' + ' '.join(macros) if macros else ''})"
    # the simulator is the one executable the test's build leaves, whatever its name
    built = any(os.access(path, os.X_OK) for path in tree.glob("build/**/*") if path.is_file())

    if args.planted:
        if status is None:
            fail(unit, f"planted fault: wall-clock time-out after {seconds:.0f} s, which is no catch, see {work}")
        if not built or not logs:
            fail(unit, f"planted fault: the test did not build or run, which is no catch, see {work / 'test.log'}")
        if status == 0:
            fail(unit, f"planted fault not caught: {target} passed on {where}, see {work / 'test.log'}")
        reported = [line for line in sim_text.splitlines() if re.search(r"ERROR|FAIL|Assertion failed", line)]
        if not reported:
            fail(unit, f"planted fault: {target} stopped without a reported failure, see {work / 'test.log'}")
        print("\n".join(reported[:10]))
        print(f"PASS gl-test {unit} planted: {target} failed on the swapped gate, {cycles} cycles, {seconds:.0f} s")
        return

    if status is None:
        fail(unit, f"wall-clock time-out after {SIM_TIMEOUT} s, see {work}")
    if status:
        print(output[-3000:])
        fail(unit, f"{target} on {where}: failed after {seconds:.0f} s, see {work / 'test.log'}")
    print(f"PASS gl-test {unit}: {target} at {sizes or 'the package sizes'} on {where}, "
          f"{cycles} cycles, {seconds:.0f} s")


if __name__ == "__main__":
    main()
