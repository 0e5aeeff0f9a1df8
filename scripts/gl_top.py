#!/usr/bin/env python3
"""A top-level testbench with units replaced by their full-size synthesized or routed netlists."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import time

from gl_test import ROOT, copy_tree, expand, flatten, flip, macro_models, ports, routed_netlist, routed_size, setting

# the test of each build: one hard decode and one soft read, and the 15-sense read of the enterprise build
TESTS = {"client": "test-top-hard-soft-client", "enterprise": "test-top-widest-read"}
SIM_TIMEOUT = os.environ.get("GL_TIMEOUT", "14400")


def fail(message):
    print(f"FAIL gl-top: {message}")
    sys.exit(1)


def instances():
    top = (ROOT / "rtl" / "top" / "grl_top.sv").read_text()
    return sorted(set(re.findall(r"^\s*(grl_\w+)\s*(?:#\(|u_\w+\s*\()", top, re.M)) - {"grl_reset_sync"})


def unit_folder(unit):
    found = [path.parent for path in (ROOT / "rtl").glob(f"*/{unit}.sv")]
    if len(found) != 1:
        fail(f"no single source of {unit} under rtl/")
    return found[0]


def synth_folder(unit, build="client"):
    return ROOT / "build" / "synth" / f"{build}_{unit}"


def netlist_path(unit, build="client"):
    return synth_folder(unit, build) / "results" / "asap7" / unit / "base" / "1_2_yosys.v"


def recorded_parameters(unit, build):
    # scripts/synth.sh leaves the -G values beside the netlist, and a netlist without them is made
    # again
    record = synth_folder(unit, build) / "parameters.txt"
    return record.read_text().strip() if record.is_file() else None


def stale(unit, netlist, build="client", wanted=None):
    # the unit's own files, the common ones and every package of the build
    folder = unit_folder(unit)
    files = expand(["-f", f"rtl/{build}.f"], ROOT)
    sources = [ROOT / name for name in files if not name.startswith("-")
               and (name.startswith(f"rtl/{folder.name}/") or name.startswith("rtl/common/")
                    or name.endswith("_pkg.sv"))]
    sources += [ROOT / "rtl" / f"{build}.f", ROOT / "syn" / "config.mk", ROOT / "syn" / "constraints.sdc"]
    if not netlist.is_file():
        return True
    made = netlist.stat().st_mtime
    if any(path.stat().st_mtime > made for path in sources):
        return True
    return wanted is not None and recorded_parameters(unit, build) != wanted


def synthesize(unit, log, build="client", wanted=None):
    make = ["make", "--no-print-directory", f"synth-unit-{unit}"]
    if build != "client":
        make += [f"SYNTH_BUILD={build}", f"SYNTH_PARAMS={wanted}"]
    print(f"gl-top {unit}: synthesis ({' '.join(make)}), log {log}", flush=True)
    with open(log, "w") as handle:
        status = subprocess.run(make, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    if status or not netlist_path(unit, build).is_file():
        fail(f"synthesis of {unit} failed, see {log}")


def sv_value(expression, names):
    # a parameter expression of the top: numbers, names, arithmetic, compares and the conditional
    bases = {"b": 2, "d": 10, "h": 16}
    text = re.sub(r"\d*'[sS]?([bdh])([0-9a-fA-F_]+)",
                  lambda match: str(int(match.group(2).replace("_", ""), bases[match.group(1)])), expression)
    conditional = re.fullmatch(r"(.+?)\?(.+?):(.+)", text, re.S)
    if conditional:
        text = f"(({conditional.group(2)}) if ({conditional.group(1)}) else ({conditional.group(3)}))"
    if not re.fullmatch(r"[\w\s()+\-*<>=!]*", text):
        raise ValueError(expression)
    for word in re.findall(r"\b[A-Za-z_]\w*", text):
        if word not in names and word not in ("if", "else"):
            raise NameError(word)
    return int(eval(text, {"__builtins__": {}}, dict(names)))


def top_parameters(unit, build):
    """The parameters the top gives each instance of the unit in the build, one set or a refusal."""
    enterprise = int(build == "enterprise")
    text = strip_comments((ROOT / "rtl" / "top" / "grl_top.sv").read_text())
    names = {"ENTERPRISE": enterprise}
    for name, expression in re.findall(r"\blocalparam\s+(?:int\s+unsigned\s+|int\s+|bit\s+)?(\w+)\s*=\s*([^;,]+?)\s*[;,)]",
                                       text):
        try:
            names[name] = sv_value(expression, names)
        except (ValueError, NameError, SyntaxError):
            pass
    loops = [(match.start(), match.group(1), match.group(2))
             for match in re.finditer(r"for\s*\(\s*genvar\s+(\w+)\s*=\s*0\s*;\s*\1\s*<\s*(\w+)\s*;", text)]
    sets = []
    for match in re.finditer(rf"^\s*{unit}\s*(#\(.*?\))?\s*u_\w+\s*\(", text, re.M | re.S):
        overrides = re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(1) or "")
        scope = [{}]
        for start, genvar, bound in loops:
            if start < match.start() and any(re.search(rf"\b{genvar}\b", value) for _, value in overrides):
                scope = [{genvar: value} for value in range(names[bound])]
        for values in scope:
            sets.append(tuple((name, sv_value(value, {**names, **values})) for name, value in overrides))
    if not sets:
        fail(f"no instance of {unit} in rtl/top/grl_top.sv")
    if len(set(sets)) > 1:
        shown = " and ".join(" ".join(f"{name}={value}" for name, value in found) for found in sorted(set(sets)))
        fail(f"the {build} top has {unit} at {shown}, which one netlist cannot stand for")
    return list(sets[0])


def routed_parameters(unit, build):
    """The -G values of the unit's layout, refused unless the layout is the unit the top builds."""
    layout_build = setting(f"GRL_LAYOUT_BUILD_{unit}") or "client"
    if layout_build != build:
        fail(f"{unit} is laid out in the {layout_build} build, the top is the {build} build")
    sizes = setting(f"GRL_LAYOUT_PKG_{unit}")
    if sizes:
        fail(f"{unit} is laid out at the package sizes {sizes}, which the top does not have")
    laid = re.findall(r"-G\s*(\w+)=(\S+)", setting(f"GRL_LAYOUT_{unit}"))
    _, parameters, _ = header(unit)
    unknown = [name for name, _ in laid if name not in dict(parameters)]
    if unknown:
        fail(f"the layout of {unit} sets {' '.join(unknown)}, which it has no parameter of")
    own = [(name, sv_value(value, {})) for name, value in built_parameters(parameters, build, laid)]
    top = [(name, sv_value(value, {})) for name, value in
           built_parameters(parameters, build, top_parameters(unit, build))]
    if own != top:
        shown = [" ".join(f"{name}={value}" for name, value in values) for values in (own, top)]
        fail(f"{unit} is laid out at {shown[0]}, the {build} top gives it {shown[1]}")
    netlist = routed_netlist(unit)
    if not netlist.is_file():
        fail(f"no routed netlist {netlist.relative_to(ROOT)}")
    if stale(unit, netlist, build):
        fail(f"the routed netlist {netlist.relative_to(ROOT)} is older than the sources of {unit}, "
             f"lay it out again or leave it out of the routed units")
    return laid


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def closing(text, start):
    depth = 0
    for k in range(start, len(text)):
        if text[k] == "(":
            depth += 1
        elif text[k] == ")":
            depth -= 1
            if depth == 0:
                return k
    return None


def header(unit):
    """The unit's module header as written, its parameters and its port names."""
    text = strip_comments((unit_folder(unit) / f"{unit}.sv").read_text())
    match = re.search(rf"^module\s+{unit}\b", text, re.M)
    if not match:
        fail(f"no module {unit} in its source")
    position = match.end()
    parameters_text = ""
    opening = text.index("(", position)
    if text[position:opening].rstrip().endswith("#"):
        end = closing(text, opening)
        parameters_text = text[opening + 1:end]
        opening = text.index("(", end + 1)
    end = closing(text, opening)
    finish = text.index(";", end)
    parameters = re.findall(r"\bparameter\b[^=,]*?(\w+)\s*=\s*([^,]+?)\s*(?:,|$)", parameters_text)
    names = []
    for declaration in text[opening + 1:end].split(","):
        words = re.findall(r"\w+", re.sub(r"\[[^\]]*\]", "", declaration))
        if words:
            names.append(words[-1])
    return text[match.start():finish + 1], parameters, names


def built_parameters(parameters, build="client", given=()):
    # the flow's synthesis of a unit takes the defaults, less the build file list's -G values
    # and the ones it was given
    overrides = dict(re.findall(r"^-G(\w+)=(\S+)$", "\n".join(expand(["-f", f"rtl/{build}.f"], ROOT)), re.M))
    overrides.update((name, str(value)) for name, value in given)
    return [(name, overrides.get(name, value)) for name, value in parameters]


def synth_arguments(unit, build, given):
    # the -G values the top gives beyond the build file list's, in the order of the header
    _, parameters, _ = header(unit)
    listed = dict(built_parameters(parameters, build))
    return " ".join(f"-G {name}={value}" for name, value in given if sv_value(listed[name], {}) != value)


def netlist_build(unit, build, given):
    # a unit whose parameters are those of the client top is the same design in both builds
    _, parameters, _ = header(unit)
    client = [(name, sv_value(value, {})) for name, value in built_parameters(parameters, "client")]
    own = [(name, sv_value(value, {})) for name, value in built_parameters(parameters, build, given)]
    return "client" if own == client else build


def shim(unit, text, parameters, found):
    # the rtl header over the netlist, refusing another parameter or port width
    lines = [re.sub(r"\n\s*\n(\s*\n)+", "\n\n", re.sub(r"[ \t]+\n", "\n", text)), "", "  initial begin"]
    lines += [f"    if ({name} != {value}) $fatal(1, \"{unit} netlist is built at {name}={value}\");"
              for name, value in parameters]
    for _, width, name in found:
        bits = 1 + int(width[1:-1].split(":")[0]) - int(width[1:-1].split(":")[1]) if width else 1
        lines.append(f"    if ($bits({name}) != {bits}) $fatal(1, \"the {unit} netlist has {bits} bits of {name}\");")
    lines += ["  end", "", f"  {unit}_netlist u_netlist ("]
    lines += [f"      .{name}({name}){',' if k + 1 < len(found) else ''}" for k, (_, _, name) in enumerate(found)]
    lines += ["  );", "", "endmodule", ""]
    return "\n".join(lines)


def gone_modules(tree, units, build_name="client"):
    """Modules of the replaced units that no rtl kept in the build instantiates."""
    build = [name for name in expand(["-f", f"rtl/{build_name}.f"], tree) if name.endswith(".sv")]
    folders = {f"rtl/{unit_folder(unit).name}/" for unit in units}
    kept = "\n".join(strip_comments((tree / name).read_text()) for name in build
                     if not any(name.startswith(folder) for folder in folders))
    gone = set(units)
    for name in build:
        if any(name.startswith(folder) for folder in folders):
            for module in re.findall(r"^module\s+(\w+)", (tree / name).read_text(), re.M):
                if not re.search(rf"^\s*{module}\b", kept, re.M):
                    gone.add(module)
    return gone


def statement_end(text, start):
    depth = 0
    for k in range(start, len(text)):
        if text[k] == "(":
            depth += 1
        elif text[k] == ")":
            depth -= 1
        elif text[k] == ";" and depth == 0:
            return k + 1
    return len(text)


def drop_binds(tree, gone, files=None):
    # bind statements into a replaced unit come out of their file, the others stay
    dropped = []
    for name in expand(["-f", "rtl/sva.f"], tree) if files is None else files:
        path = tree / name
        text = path.read_text()
        kept = []
        position = 0
        for match in re.finditer(r"^\s*bind\s+(\w+)\b", text, re.M):
            if match.start() < position:
                continue
            end = statement_end(text, match.end())
            if match.group(1) in gone:
                kept.append(text[position:match.start()])
                dropped.append(f"{name}: {match.group(1)}")
            else:
                kept.append(text[position:end])
            position = end
        kept.append(text[position:])
        path.write_text("".join(kept))
    return dropped


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--planted", help="a unit whose netlist copy has one gate swapped, which the test must fail")
    parser.add_argument("--instance", help="the instance to swap, by default the first of a listed cell type")
    parser.add_argument("--build", choices=sorted(TESTS), default="client")
    parser.add_argument("--test", help="a top-level test of the build, by default the one TESTS gives")
    parser.add_argument("--routed", nargs="*", default=[],
                        help="units that take their routed netlist, whose layout must be at the top's setting")
    args = parser.parse_args()
    build = args.build
    test = args.test or TESTS[build]
    tb_binary = f"build/tb/{build}/Vgrl_tb_top"
    units = sorted(set(args.units))
    known = instances()
    for unit in units:
        if unit not in known:
            fail(f"{unit} is no unit of the {build} top, units are {' '.join(known)}")
    if args.planted and args.planted not in units:
        fail(f"the planted unit {args.planted} is not among {' '.join(units)}")
    routed = sorted(set(args.routed))
    for unit in routed:
        if unit not in units:
            fail(f"the routed unit {unit} is not among {' '.join(units)}")
    declared = re.findall(r"^\$\(eval \$\(call (?:TOP|ENC)_TEST,([\w-]+),(\w+),",
                          (ROOT / "dv" / "tb" / "top.mk").read_text(), re.M)
    if (test, build) not in declared:
        fail(f"{test} is no top-level test of the {build} build")
    # the client netlists take the file list's values, the others the top's own
    given = {unit: top_parameters(unit, build) if build != "client" else [] for unit in units}
    netlist_builds = {unit: netlist_build(unit, build, given[unit]) for unit in units}
    wanted = {unit: synth_arguments(unit, build, given[unit]) if netlist_builds[unit] != "client" else None
              for unit in units}
    laid = {unit: routed_parameters(unit, build) for unit in routed}
    flow = pathlib.Path(os.environ["FLOW_HOME"])
    python = os.environ.get("PYTHON", "python3")
    jobs = os.environ.get("JOBS", "2")
    # one folder a build and unit list, so runs of other lists can go on beside it
    work = ROOT / "build" / ("gl_top_planted" if args.planted else "gl_top") / "_".join(
        ([build] if build != "client" else []) +
        [unit.removeprefix("grl_") + ("_routed" if unit in routed else "") for unit in units])
    if work.exists():
        subprocess.run(["rm", "-rf", str(work)], check=True)
    work.mkdir(parents=True)
    started = time.time()

    # netlists, made again when a source is newer or the recorded parameters differ
    for unit in units:
        if unit in routed:
            print(f"gl-top {unit}: {routed_netlist(unit).relative_to(ROOT)}, {routed_size(unit)}")
            continue
        source = netlist_builds[unit]
        if source != build:
            print(f"gl-top {unit}: the {build} top gives it the client parameters, so it takes the client netlist")
        elif build != "client":
            recorded = recorded_parameters(unit, build)
            state = "not recorded by the flow" if recorded is None else f"recorded as '{recorded}'"
            print(f"gl-top {unit}: the {build} top gives '{wanted[unit]}' beyond rtl/{build}.f, "
                  f"the netlist's parameters {state}")
        if stale(unit, netlist_path(unit, source), source, wanted[unit]):
            synthesize(unit, work / f"synth_{unit}.log", source, wanted[unit])

    tree = work / "tree"
    copy_tree(tree)
    listed = []
    models = []
    cells = {}
    for unit in units:
        netlist = routed_netlist(unit) if unit in routed else netlist_path(unit, netlist_builds[unit])
        unit_work = work / unit
        unit_work.mkdir()
        if unit == args.planted:
            planted = unit_work / "netlist_planted.v"
            swapped = flip(netlist, planted, args.instance)
            if not swapped:
                fail(f"no gate to swap in the netlist of {unit}")
            print(f"gl-top {unit}: deliberate test bug, {swapped}")
            netlist = planted
        macros, cells[unit] = flatten(unit, netlist, unit_work, flow, purge=True)
        found = ports((unit_work / "netlist_flat.v").read_text(), f"{unit}_netlist")
        text, parameters, names = header(unit)
        if not found or sorted(name for _, _, name in found) != sorted(names):
            fail(f"the ports of the {unit} netlist are not those of its rtl")
        values = built_parameters(parameters, build, laid[unit] if unit in routed else given[unit])
        (unit_work / "shim.sv").write_text(shim(unit, text, values, found))
        models += [model for model in macro_models(unit, macros) if model not in models]
        listed += [unit_work / "netlist_flat.v", unit_work / "shim.sv"]

        # the unit's rtl module leaves the build, its submodules may serve another unit
        folder = unit_folder(unit)
        unit_list = tree / "rtl" / folder.name / f"{folder.name}.f"
        lines = unit_list.read_text().splitlines()
        source = f"rtl/{folder.name}/{unit}.sv"
        if source not in lines:
            fail(f"{source} is not in {unit_list.relative_to(tree)}")
        unit_list.write_text("\n".join(line for line in lines if line != source) + "\n")

    (work / "gl.f").write_text("\n".join(str(path) for path in models + listed) + "\n")
    with open(tree / "rtl" / f"{build}.f", "a") as handle:
        handle.write(f"-f {work / 'gl.f'}\n")
    gone = gone_modules(tree, units, build)
    dropped = drop_binds(tree, gone)
    (work / "binds_dropped.txt").write_text("\n".join(dropped) + "\n")
    for unit in units:
        if not any(line.endswith(f": {unit}") for line in dropped):
            fail(f"no bound checker of {unit} was found to leave out")
    print(f"gl-top: bound checkers left out: {len(dropped)}, into {' '.join(sorted({line.split(': ')[1] for line in dropped}))}")

    # the build's testbench, with its peak memory
    make = ["make", "--no-print-directory", "-C", str(tree), f"JOBS={jobs}", f"PYTHON={python}", "OBJCACHE="]
    build_started = time.time()
    built = subprocess.run(["/usr/bin/time", "-v"] + make + [tb_binary], capture_output=True, text=True)
    build_seconds = time.time() - build_started
    (work / "build.log").write_text(built.stdout + built.stderr)
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", built.stderr)
    peak_text = f"{int(peak.group(1)) / 1e6:.1f} GB" if peak else "unknown"
    if built.returncode or not (tree / tb_binary).is_file():
        print((built.stdout + built.stderr)[-3000:])
        fail(f"the testbench did not build, see {work / 'build.log'}")
    print(f"gl-top: testbench built in {build_seconds:.0f} s, peak resident memory {peak_text}", flush=True)

    test_started = time.time()
    result = subprocess.run(make + [test], capture_output=True, text=True,
                            env=dict(os.environ, SIM_TIMEOUT=SIM_TIMEOUT))
    test_seconds = time.time() - test_started
    output = result.stdout + result.stderr
    (work / "test.log").write_text(output)
    sim_log = tree / "build" / "tb" / test / "sim.log"
    sim_text = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
    size = ", ".join(f"{unit} {'routed, ' if unit in routed else ''}{cells[unit]:,} cells" for unit in units)

    if args.planted:
        if re.search(r"\(exit 124,", output):
            fail(f"planted fault: wall-clock time-out after {test_seconds:.0f} s, which is no catch, see {sim_log}")
        if not sim_text:
            fail(f"planted fault: the test did not run, which is no catch, see {work / 'test.log'}")
        if result.returncode == 0:
            fail(f"planted fault not caught: {test} passed on {size}, see {sim_log}")
        reported = [line for line in sim_text.splitlines() if re.search(r"ERROR|FAIL|Assertion failed", line)]
        if not reported:
            fail(f"planted fault: {test} stopped without a reported failure, see {sim_log}")
        print("\n".join(reported[:10]))
        print(f"PASS gl-top planted: {test} failed on the swapped gate in {args.planted}, "
              f"{test_seconds:.0f} s")
        return

    if result.returncode or f"PASS {test}" not in output:
        print(output[-3000:])
        fail(f"{test} on {size}: failed after {test_seconds:.0f} s, see {sim_log}")
    print(f"PASS gl-top: {test} on {size}, test {test_seconds:.0f} s, whole run {time.time() - started:.0f} s")


if __name__ == "__main__":
    main()
