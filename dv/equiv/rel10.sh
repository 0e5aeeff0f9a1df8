#!/usr/bin/env bash
# release 1.0's enterprise top beside this release's, both on the command file of
# test-top-widest-release10; any difference, failed run, build error or missing release fails
set -uo pipefail
cd "$(dirname "$0")/../.."
repo=$(pwd)
out=${REL10_DIR:-build/rel10}
release=089e4ed
scenario=widest_release10
seed=${SEED:-1}
sim_flags="+verilator+rand+reset+2 +verilator+seed+${SIM_SEED:-1}"
python=${PYTHON:-python3}
# REL10_LOCK names a lock file that every simulator build holds while it runs
lock=()
if [ -n "${REL10_LOCK:-}" ]; then
  lock=(flock "$REL10_LOCK")
fi

for tool in git make verilator "$python" timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "rel10: FAIL ($tool not found)"
    exit 1
  fi
done
if ! git cat-file -e "$release^{commit}" 2>/dev/null; then
  echo "rel10: FAIL (release 1.0 commit $release not in the history)"
  exit 1
fi

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/old" "$out/run_new" "$out/run_old"
mkdir -p "$out/old" "$out/run_new" "$out/run_old"
git archive "$release" | tar -x -C "$out/old"
if [ ! -f "$out/old/dv/tb/top.mk" ]; then
  echo "rel10: FAIL (release 1.0 copy not made)"
  exit 1
fi

# trace of the ports, bound into the testbench top of both releases. It samples at the falling
# edge, because both testbenches drive at the rising edge and sample at the falling one.
mon=$out/grl_rel10_mon.sv
cp "$repo/dv/equiv/grl_rel10_mon.sv" "$mon.new"
# an unchanged trace module keeps this release's simulator build
if cmp -s "$mon.new" "$mon"; then
  rm "$mon.new"
else
  mv "$mon.new" "$mon"
fi

# each release's enterprise testbench, built by its own makefiles with the trace added
build_tb() {
  local tree=$1 build=$2 name=$3 sources
  sources=$(make -s -C "$tree" --no-print-directory --eval 'rel10-sources: ; @echo $(TB_SRC)' \
    rel10-sources)
  if [ -z "$sources" ]; then
    echo "rel10: FAIL ($name testbench sources not found)"
    return 1
  fi
  if ! "${lock[@]}" make -C "$tree" --no-print-directory BUILD="$build" JOBS="${JOBS:-2}" \
    TB_SRC="$sources $mon" "$build/tb/enterprise/Vgrl_tb_top" >"$out/build_$name.log" 2>&1; then
    tail -n 20 "$out/build_$name.log"
    echo "rel10: FAIL ($name enterprise testbench build)"
    return 1
  fi
}

build_tb "$repo" "$out/new" new || exit 1
build_tb "$out/old" "$out/old/build" old || exit 1

# the command file of test-top-widest-release10, as dv/tb/run_top.sh generates it
if ! "$python" dv/tb/gen_top.py --seed "$seed" "$scenario" enterprise "$out/run_new" \
  >"$out/run_new/gen.log" 2>&1; then
  cat "$out/run_new/gen.log"
  echo "rel10: FAIL (scenario generation)"
  exit 1
fi
if [ -f "$out/run_new/llr_expect.txt" ]; then
  echo "rel10: FAIL (the scenario checks channel LLRs, which release 1.0's testbench cannot)"
  exit 1
fi

# both runs read the statistics after each group of jobs; release 1.0's run then takes the
# release 1.0 answers of the registers this release added
if ! "$python" - "$out/run_new" "$out/run_old" <<'EOF'; then
import shutil
import sys
from pathlib import Path

new, old = Path(sys.argv[1]), Path(sys.argv[2])
SOFT_WIDEST = {0x128 + 0x40 * p for p in range(4)}
STATS = ([0x404 + 4 * i for i in range(5)] + [0x440 + 4 * s for s in range(10)]
         + [0x480 + 4 * i for i in range(16)] + [0x4C0 + 4 * i for i in range(16)]
         + [0x500 + 4 * i for i in range(16)]
         + [0x600 + 0x80 * s + 0x20 * p + 4 * w for s in range(2) for p in range(4)
            for w in range(5)])
# the events of the last completion reach the statistics a few cycles after its entry
stats = ["wait_cycles 40", "apbw 400 1 0"] + [f"apbr {a:x} 0 0 0" for a in STATS]

lines = (new / "script.txt").read_text().splitlines()
waits = [i for i, line in enumerate(lines) if line.startswith("wait_all")]
if len(waits) != 2 or lines[-1] != "end":
    sys.exit("script.txt: expected two wait_all groups and a final end")
merged = []
for i, line in enumerate(lines):
    merged.append(line)
    # after the last expect_reqs of each group
    last = i + 1 == len(lines) or not lines[i + 1].startswith("expect_reqs")
    if i > waits[0] and line.startswith("expect_reqs") and last:
        merged += stats
if sum(1 for line in merged if line == "apbw 400 1 0") != 2:
    sys.exit("script.txt: statistics reads not placed after both groups")
(new / "script.txt").write_text("\n".join(merged) + "\n")

converted = []
out = []
for line in merged:
    words = line.split()
    if words[:2] == ["apbr", "0"]:
        value = int(words[2], 16)
        if (value >> 8) & 0xFF != 0x02:
            sys.exit(f"script.txt: ID read {line} without version 0x02")
        words[2] = f"{value & ~0xFF00 | 0x0100:x}"
    elif words[0] in ("apbr", "apbw") and int(words[1], 16) in SOFT_WIDEST:
        words = (["apbr", words[1], "0", "ffffffff", "1"] if words[0] == "apbr"
                 else ["apbw", words[1], words[2], "1"])
    new_line = " ".join(words)
    if new_line != line:
        converted.append(f"{line} -> {new_line}")
    out.append(new_line)
for f in new.iterdir():
    if f.name not in ("script.txt", "gen.log"):
        shutil.copy(f, old / f.name)
(old / "script.txt").write_text("\n".join(out) + "\n")
(old / "converted.txt").write_text("\n".join(converted) + "\n")
print(f"rel10: {len(converted)} script lines converted for release 1.0, listed in "
      f"{old}/converted.txt")
EOF
  echo "rel10: FAIL (command file conversion)"
  exit 1
fi

run_sim() {
  local name=$1 binary=$2 dir=$3 status
  timeout "${SIM_TIMEOUT:-900}" "$binary" $sim_flags +dir="$dir" >"$dir/sim.log" 2>&1
  status=$?
  if [ $status -ne 0 ] || ! grep -q '^TB PASS' "$dir/sim.log"; then
    grep -E 'ERROR|Error|Assertion|TB FAIL' "$dir/sim.log" | head -n 20
    echo "rel10: $name run fails (exit $status, log $dir/sim.log)"
    return 1
  fi
  echo "rel10: $name run passes its own checks, $(grep '^TB PASS' "$dir/sim.log")"
}

status=0
run_sim "this release" "$out/new/tb/enterprise/Vgrl_tb_top" "$out/run_new" || status=1
run_sim "release 1.0" "$out/old/build/tb/enterprise/Vgrl_tb_top" "$out/run_old" || status=1

# the two traces side by side
"$python" - "$out/run_old" "$out/run_new" <<'EOF' || status=1
import collections
import sys
from pathlib import Path

old_dir, new_dir = Path(sys.argv[1]), Path(sys.argv[2])
SOFT_WIDEST = {0x128 + 0x40 * p for p in range(4)}
# registers the interrupt handler, the completion consumer and the submitter use as often as
# timing asks
POLLED = {0x00C, 0x030, 0x04C}


def load(path):
    if not path.exists():
        sys.exit(f"rel10: FAIL ({path} missing)")
    segments = [dict(apb=[], aw=[], w=[], req=[])]
    port = end = None
    for n, line in enumerate(path.read_text().splitlines()):
        words = line.split()
        kind = words[0]
        if kind == "port":
            port = (int(words[1]), int(words[2]))
        elif kind == "reset":
            if any(segments[-1].values()):
                segments.append(dict(apb=[], aw=[], w=[], req=[]))
        elif kind == "apb":
            segments[-1]["apb"].append((int(words[2]), int(words[3], 16), int(words[4], 16),
                                        int(words[5])))
        elif kind == "aw":
            segments[-1]["aw"].append((int(words[2], 16), int(words[3])))
        elif kind == "w":
            segments[-1]["w"].append((int(words[2], 16), int(words[3], 16), int(words[4])))
        elif kind == "req":
            segments[-1]["req"].append((int(words[2]), int(words[3], 16)))
        elif kind == "end":
            end = int(words[1])
        else:
            sys.exit(f"rel10: FAIL ({path} line {n + 1} not understood: {line})")
    if port is None or end is None:
        sys.exit(f"rel10: FAIL ({path} has no port or end line)")
    return port, end, segments


def cq_of(dir_path):
    rings = [line.split() for line in (dir_path / "script.txt").read_text().splitlines()
             if line.startswith("rings ")]
    return [(int(r[3], 16), 32 << int(r[4], 16)) for r in rings]


def writes(segment):
    """Every write beat at its address, bursts paired with their data in order."""
    beats, burst = [], []
    bursts = list(segment["aw"])
    for data, strb, last in segment["w"]:
        burst.append((data, strb))
        if last:
            if not bursts:
                sys.exit("rel10: FAIL (write data without a burst)")
            addr, length = bursts.pop(0)
            if len(burst) != length + 1:
                sys.exit(f"rel10: FAIL (burst at {addr:x} of {len(burst)} beats, length {length})")
            beats += [(addr + 32 * k, d, s) for k, (d, s) in enumerate(burst)]
            burst = []
    if burst or bursts:
        sys.exit("rel10: FAIL (write bursts left unpaired)")
    return beats


def entry(data):
    word = [(data >> (32 * k)) & 0xFFFF_FFFF for k in range(8)]
    return dict(tag=(word[0] >> 8) & 0x3F, status=(word[0] >> 16) & 0xFF,
                step=(word[0] >> 24) & 0xF, iterations=word[1] & 0xFF,
                senses=(word[1] >> 8) & 0xFF, corrected=word[1] >> 16, initial=word[2] & 0xFFFF,
                final=word[2] >> 16, best=word[3] & 0xFF, cookie=word[4],
                reserved=data & ~((1 << 160) - 1) | (word[0] & 0xF000_C0FE)
                | (word[3] & 0xFFFF_FF00))


def request(port):
    return dict(tag=(port >> 59) & 0x3F, page=(port >> 27) & 0xFFFF_FFFF,
                page_type=(port >> 25) & 3, wl_group=(port >> 23) & 3,
                offset=(port >> 15) & 0xFF, position=(port >> 12) & 7, group=(port >> 9) & 7,
                beats=port & 0x1FF, high=port >> 65)


def split(dir_path, segments):
    cq = cq_of(dir_path)
    if len(cq) != len(segments):
        sys.exit(f"rel10: FAIL ({len(segments)} trace segments, {len(cq)} ring setups)")
    result = []
    for (base, size), segment in zip(cq, segments):
        entries, payload = [], []
        for addr, data, strb in writes(segment):
            if base <= addr < base + size:
                entries.append(entry(data))
            else:
                payload.append((addr, data, strb))
        result.append((entries, payload))
    return result


old_port, old_end, old_segments = load(old_dir / "rel10_trace.txt")
new_port, new_end, new_segments = load(new_dir / "rel10_trace.txt")
print(f"rel10: request port {old_port[1]} bits a stream in release 1.0, {new_port[1]} in this "
      f"release; {old_end} and {new_end} cycles")
findings = []
expected = []
if old_port != (2, 65) or new_port != (2, 67):
    findings.append(f"request ports {old_port} and {new_port}, expected (2, 65) and (2, 67)")
if len(old_segments) != len(new_segments):
    sys.exit(f"rel10: FAIL ({len(old_segments)} and {len(new_segments)} trace segments)")

old_split = split(old_dir, old_segments)
new_split = split(new_dir, new_segments)
counts = collections.Counter()
for part, ((old_entries, old_payload), (new_entries, new_payload)) in enumerate(
        zip(old_split, new_split)):
    # completion entries, every field but the phase, matched by cookie
    old_by = {e["cookie"]: e for e in old_entries}
    new_by = {e["cookie"]: e for e in new_entries}
    if len(old_by) != len(old_entries) or len(new_by) != len(new_entries):
        findings.append(f"part {part}: a cookie completed twice")
    for cookie in sorted(set(old_by) | set(new_by)):
        a, b = old_by.get(cookie), new_by.get(cookie)
        job = cookie - 0xC0DE_0000
        if a is None or b is None:
            side = "this release" if a is None else "release 1.0"
            findings.append(f"job {job}: completion in {side} only")
        elif a != b:
            fields = ", ".join(f"{k} {a[k]} / {b[k]}" for k in a if a[k] != b[k])
            findings.append(f"job {job} tag {a['tag']}: expected (release 1.0) / seen (this "
                            f"release) {fields}")
        else:
            counts["entries"] += 1
    if [e["cookie"] for e in old_entries] != [e["cookie"] for e in new_entries]:
        print(f"rel10: part {part}: completion order differs (timing), "
              f"release 1.0 {[e['cookie'] - 0xC0DE_0000 for e in old_entries]}, "
              f"this release {[e['cookie'] - 0xC0DE_0000 for e in new_entries]}")

    # payload and every other host memory write, in address order
    if sorted(old_payload) != sorted(new_payload):
        a, b = collections.Counter(old_payload), collections.Counter(new_payload)
        for addr, data, strb in sorted((a - b) + (b - a))[:10]:
            side = "release 1.0" if (addr, data, strb) in a - b else "this release"
            findings.append(f"part {part}: write at {addr:x} strobes {strb:x} in {side} only")
    else:
        counts["payload beats"] += len(new_payload)

    # sense requests of each stream in order
    for stream in range(2):
        a = [request(p) for s, p in old_segments[part]["req"] if s == stream]
        b = [request(p) for s, p in new_segments[part]["req"] if s == stream]
        if any(r["high"] for r in a):
            findings.append(f"part {part}: release 1.0 request above bit 64")
        if any(r["high"] for r in b):
            findings.append(f"part {part}: stream {stream} request with high bits set")
        for k, (x, y) in enumerate(zip(a, b)):
            if x != y:
                findings.append(f"part {part}: stream {stream} request {k} tag {x['tag']}: "
                                f"expected (release 1.0) {x}, seen (this release) {y}")
                break
        if len(a) != len(b):
            findings.append(f"part {part}: stream {stream} {len(a)} requests in release 1.0, "
                            f"{len(b)} in this release")
        counts["sense requests"] += min(len(a), len(b))

    # register accesses the script makes, in order
    def script_accesses(segment):
        return [t for t in segment["apb"] if t[1] not in POLLED]

    a, b = script_accesses(old_segments[part]), script_accesses(new_segments[part])
    if len(a) != len(b):
        findings.append(f"part {part}: {len(a)} register accesses in release 1.0, {len(b)} in "
                        f"this release")
    for (write, addr, x, ex), (write_b, addr_b, y, ey) in zip(a, b):
        if (write, addr) != (write_b, addr_b):
            findings.append(f"part {part}: register access {addr:x} against {addr_b:x}")
            break
        if (x, ex) == (y, ey):
            counts["register reads" if not write else "register writes"] += 1
            continue
        what = (f"part {part}: {'write' if write else 'read'} {addr:x}: expected (release 1.0) "
                f"{x:08x} pslverr {ex}, seen (this release) {y:08x} pslverr {ey}")
        # the answers release 1.1 changed: the ID version, the SOFT_WIDEST registers, and the sense
        # count of a statistics record in the enterprise build
        if addr == 0x000 and not write and (x ^ y) == 0x0300 and ex == ey == 0:
            expected.append(what + " (ID version 0x01 to 0x02)")
        elif addr in SOFT_WIDEST and ex == 1 and ey == 0:
            expected.append(what + " (SOFT_WIDEST, unmapped in release 1.0)")
        elif (0x600 <= addr < 0x700 and (addr & 0x1F) == 0x10 and not write
              and (x ^ y) & ~0xF000 == 0 and x & 0xF000 == 0 and (y >> 12) & 0xF in (3, 7)):
            expected.append(what + " (record sense count, added in release 1.1)")
        else:
            findings.append(what)

# the testbenches' own notes and totals
def notes(dir_path):
    lines = (dir_path / "sim.log").read_text().splitlines()
    return [line.split(": ", 1)[-1] for line in lines if line.startswith("NOTE")]


if notes(old_dir) != notes(new_dir):
    findings.append("the testbenches' notes differ")
for label, total in sorted(counts.items()):
    print(f"rel10: {total} {label} equal")
for line in expected:
    print(f"rel10: expected difference, {line}")
for line in findings:
    print(f"rel10: DIFFERENCE {line}")
if findings or not counts["entries"]:
    print(f"rel10: FAIL ({len(findings)} differences)")
    sys.exit(1)
print("rel10: release 1.0 and this release agree")
EOF

if [ $status -eq 0 ]; then
  echo "rel10: PASS"
else
  echo "rel10: FAIL"
fi
exit $status
