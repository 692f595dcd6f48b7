# Checks syn/sta.tcl's timing reports of one configuration: no STA warning or check_setup finding
# and no negative setup slack; --functional (MBIST) adds the collars' 1.0 ns port-to-port path and
# a timed hold path on each kind of SRAM port path.
import argparse
import re
import sys

FUNCTIONAL_MAX_NS = 1.0
SRAM_HOLD_KINDS = ("system request to SRAM", "collar register to SRAM",
                   "SRAM read data to read register", "SRAM read data to system",
                   "collar register to system read data")
PIN = re.compile(r"^\s+(?:\S+\s+){2,5}[v^] (\S+)/\S+ \((\S+)\)$")


def sections(text):
    """The report's sections, by the title on their '== ' line."""
    parts = re.split(r"^== (.+)$", text, flags=re.M)
    return dict(zip(parts[1::2], parts[2::2]))


def paths(text):
    """Each reported path: group, type (max or min), slack, arrival, start, end, logic levels."""
    for block in text.split("Startpoint: ")[1:]:
        start = block.split()[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.M)
        group = re.search(r"^Path Group: (\S.*)$", block, re.M)
        kind = re.search(r"^Path Type: (max|min)$", block, re.M)
        arrival = re.search(r"^\s+(-?\d+\.\d+)\s+data arrival time$", block, re.M)
        slack = re.search(r"^\s+(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$", block, re.M)
        if not (end and group and kind and arrival and slack):
            sys.exit(f"unparsed path from {start}")
        # Cells between the launching and the capturing instance, whose pins are not stages.
        cells = [m.group(1) for m in map(PIN.match, block.splitlines()) if m]
        launch = cells[0] if cells and "(input port" not in block.splitlines()[0] else None
        cells = [c for c in cells if c not in (launch, end.group(1))]
        yield dict(group=group.group(1), kind=kind.group(1), slack=float(slack.group(1)),
                   arrival=float(arrival.group(1)), start=start, end=end.group(1),
                   levels=len(set(cells)))


def worst(text, kind):
    match = re.search(rf"^worst slack {kind} (-?\d+\.\d+)$", text, re.M)
    if not match:
        sys.exit(f"no worst {kind} slack in the report")
    return float(match.group(1))


parser = argparse.ArgumentParser()
parser.add_argument("--config", required=True)
parser.add_argument("--functional", action="store_true",
                    help="check the collars' functional path and the SRAM port hold paths")
parser.add_argument("--corner", nargs=3, action="append", metavar=("NAME", "REPORT", "LOG"),
                    required=True)
args = parser.parse_args()

failures = []
for name, report, log in args.corner:
    # An SDC object that matched nothing would leave its constraint out without an error.
    for line in open(log):
        if re.match(r"\[(WARNING|ERROR) STA-", line):
            failures.append(f"{name}: {line.strip()}")
    found = sections(open(report).read())
    for title in ("check_setup", "paths"):
        if title not in found:
            sys.exit(f"{name}: no {title} section in {report}")
    # check_setup prints nothing when every port has its delays and every endpoint a check.
    for line in found["check_setup"].splitlines():
        if line.strip():
            failures.append(f"{name}: check_setup: {line.strip()}")
    text = found["paths"]
    timed = list(paths(text))
    setup = worst(text, "max")
    hold = worst(text, "min")
    print(f"{args.config} {name}: worst setup slack {setup:+.2f} ns, worst hold slack {hold:+.2f} ns")
    if setup < 0:
        failures.append(f"{name}: negative setup slack {setup:+.2f} ns")
    for group in dict.fromkeys(p["group"] for p in timed):
        for kind in ("max", "min"):
            p = min((p for p in timed if p["group"] == group and p["kind"] == kind),
                    key=lambda p: p["slack"], default=None)
            if p:
                print(f"  {group:12} {kind} slack {p['slack']:+.2f} ns, {p['levels']} levels, "
                      f"{p['start']} -> {p['end']}")
    if not args.functional:
        continue
    functional = [p for p in timed if p["group"] == "functional" and p["kind"] == "max"]
    if not functional:
        failures.append(f"{name}: no functional path in the report")
    else:
        p = max(functional, key=lambda p: p["arrival"])
        print(f"  functional path worst {p['arrival']:.2f} ns (target {FUNCTIONAL_MAX_NS} ns), "
              f"{p['start']} -> {p['end']}")
        if p["arrival"] > FUNCTIONAL_MAX_NS:
            failures.append(f"{name}: functional path {p['arrival']:.2f} ns over "
                            f"{FUNCTIONAL_MAX_NS} ns")
    sram_hold = []
    for kind in SRAM_HOLD_KINDS:
        held = [p for p in paths(found.get(f"SRAM port hold: {kind}", "")) if p["kind"] == "min"]
        if not held:
            failures.append(f"{name}: no timed hold path: {kind}")
            continue
        p = min(held, key=lambda p: p["slack"])
        sram_hold.append(p["slack"])
        print(f"  SRAM port hold {p['slack']:+.2f} ns, {kind}: {p['start']} -> {p['end']}")
    if sram_hold:
        print(f"  SRAM port hold worst {min(sram_hold):+.2f} ns")

if "slow" not in [c[0] for c in args.corner]:
    failures.append("no slow corner report")
for failure in failures:
    print(f"{args.config} FAIL {failure}")
sys.exit(1 if failures else 0)
