# Checks the OpenROAD timing reports of one MBIST configuration: no negative setup slack at the
# slow corner and the collars' functional path within the specification's 1.0 ns port to port.
import argparse
import re
import sys

FUNCTIONAL_MAX_NS = 1.0
PIN = re.compile(r"^\s+(?:\S+\s+){2,5}[v^] (\S+)/\S+ \((\S+)\)$")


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
parser.add_argument("--corner", nargs=3, action="append", metavar=("NAME", "REPORT", "LOG"),
                    required=True)
args = parser.parse_args()

failures = []
for name, report, log in args.corner:
    text = open(report).read()
    # An SDC object that matched nothing would leave its constraint out without an error.
    for line in open(log):
        if re.match(r"\[(WARNING|ERROR) STA-", line):
            failures.append(f"{name}: {line.strip()}")
    found = list(paths(text))
    setup = worst(text, "max")
    hold = worst(text, "min")
    print(f"{args.config} {name}: worst setup slack {setup:+.2f} ns, worst hold slack {hold:+.2f} ns")
    for group in dict.fromkeys(p["group"] for p in found):
        for kind in ("max", "min"):
            p = min((p for p in found if p["group"] == group and p["kind"] == kind),
                    key=lambda p: p["slack"], default=None)
            if p:
                print(f"  {group:12} {kind} slack {p['slack']:+.2f} ns, {p['levels']} levels, "
                      f"{p['start']} -> {p['end']}")
    functional = [p for p in found if p["group"] == "functional" and p["kind"] == "max"]
    if not functional:
        failures.append(f"{name}: no functional path in the report")
        continue
    p = max(functional, key=lambda p: p["arrival"])
    print(f"  functional path worst {p['arrival']:.2f} ns (target {FUNCTIONAL_MAX_NS} ns), "
          f"{p['start']} -> {p['end']}")
    if name == "slow":
        if setup < 0:
            failures.append(f"slow: negative setup slack {setup:+.2f} ns")
        if p["arrival"] > FUNCTIONAL_MAX_NS:
            failures.append(f"slow: functional path {p['arrival']:.2f} ns over {FUNCTIONAL_MAX_NS} ns")

if "slow" not in [c[0] for c in args.corner]:
    failures.append("no slow corner report")
for failure in failures:
    print(f"{args.config} FAIL {failure}")
sys.exit(1 if failures else 0)
