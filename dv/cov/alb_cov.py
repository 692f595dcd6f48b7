"""Coverage of `make test` for `make coverage`: `wrap` puts a wrapper in place of each instrumented
bench binary so that every simulation of the test groups writes its own coverage file; `report`
merges the files with verilator_coverage and checks rtl/ line and branch coverage and the cover
points of the dv/*/checkers against their limits."""

import argparse
import datetime
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
LINE_MIN = 90.0  # percent, after exclusions (requirements, "Verification and sign-off")
BRANCH_MIN = 90.0
HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")

# ALB_COV_DIR is the test group's folder; without it (a bench run outside make test) the counts
# are dropped.
WRAPPER = """#!/bin/sh
# Coverage run of {real}: one coverage file per simulation in $ALB_COV_DIR, listed in runs.txt.
[ -n "$ALB_COV_DIR" ] || exec "{real}" "$@" +verilator+coverage+file+/dev/null
dat=$(mktemp "$ALB_COV_DIR/{tag}-XXXXXX.dat") || exit 1
echo "$dat $PWD" >> "$ALB_COV_DIR/runs.txt"
exec "{real}" "$@" "+verilator+coverage+file+$dat"
"""


def wrap(sim):
    """Moves a freshly linked bench binary to <sim>.bin and writes the wrapper at its path; both get
    one time stamp, so make sees the bench and its wrapper up to date."""
    sim = Path(sim).resolve()
    real = sim.with_name(sim.name + ".bin")
    if sim.read_bytes()[:4] == b"\x7fELF":
        sim.replace(real)
    if not real.is_file():
        sys.exit(f"alb_cov: {real} missing; rebuild {sim}")
    sim.write_text(WRAPPER.format(real=real, tag=sim.parent.name))
    sim.chmod(0o755)
    now = time.time_ns()
    for path in (real, sim):
        os.utime(path, ns=(now, now))


def read_points(path, problems):
    """{key string: count} of one coverage file; an unparsed line is a problem."""
    points = {}
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        problems.append(f"{path}: not a Verilator coverage file")
        return points
    for n, line in enumerate(lines[1:], 2):
        m = POINT_RE.match(line)
        if not m:
            problems.append(f"{path}:{n}: unparsed line: {line[:120]!r}")
            continue
        points[m.group(1)] = points.get(m.group(1), 0) + int(m.group(2))
    if not points:
        problems.append(f"{path}: no coverage points")
    return points


def fields(key):
    """Verilator's key: \\x01name\\x02value pairs."""
    out = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            out[name] = value
    return out


def read_exclusions(path):
    """Lines 'file | kind | text on the point's line | reason' ('file | cover | name | reason' for a
    cover point); '#' starts a comment."""
    rules = []
    for n, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 4 or not all(parts):
            sys.exit(f"alb_cov: {path}:{n}: want 'file | kind | text | reason'")
        rules.append(dict(file=parts[0], kind=parts[1], text=parts[2], reason=parts[3], line=n,
                          used=0))
    return rules


def main():
    ap = argparse.ArgumentParser()
    sub = ap.add_subparsers(dest="command", required=True)
    wrap_ap = sub.add_parser("wrap")
    wrap_ap.add_argument("sims", nargs="+")
    report_ap = sub.add_parser("report")
    report_ap.add_argument("--build", required=True, type=Path)
    report_ap.add_argument("--sims", nargs="+", required=True)
    report_ap.add_argument("--groups", nargs="+", required=True)
    report_ap.add_argument("--exclusions", required=True, type=Path)
    args = ap.parse_args()
    if args.command == "wrap":
        for sim in args.sims:
            wrap(sim)
        return 0
    return report(args)


def report(args):
    build = args.build.resolve()
    tags = [Path(sim).parent.name for sim in args.sims]
    started = datetime.datetime.now().astimezone()
    tree_files = [p for d in ("rtl", "dv") for p in (REPO / d).rglob("*")
                  if p.is_file() and "__pycache__" not in p.parts]
    newest = max(tree_files, key=lambda p: p.stat().st_mtime)
    tree_time = datetime.datetime.fromtimestamp(newest.stat().st_mtime).astimezone()

    problems = []
    runs = []
    for group in args.groups:
        group_dir = build / "dat" / group
        if not group_dir.is_dir():
            problems.append(f"test group {group} has not run (no {group_dir})")
            continue
        runs_file = group_dir / "runs.txt"
        if runs_file.is_file():
            runs += [ln.split(" ", 1) for ln in runs_file.read_text().splitlines()]
    for tag in tags:
        if not any(Path(r).name.startswith(tag + "-") for r, _ in runs):
            problems.append(f"no simulation of {tag} ran")
    present = []
    first_hit = {}  # cover point: the test folder of the first run that hit it
    for run, cwd in runs:
        path = Path(run)
        if not path.is_file() or path.stat().st_size == 0:
            problems.append(f"coverage file missing (simulation did not finish): {path.name} "
                            f"run in {cwd}")
            continue
        present.append(path)
        for key, count in read_points(path, problems).items():  # format check of every input
            f = fields(key)
            if f.get("t") == "user" and count:
                first_hit.setdefault((f.get("f"), f.get("o")), Path(cwd).name)
    merged = build / "merged.dat"
    if present:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in present],
                       check=True, capture_output=True)
        subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"), str(merged)],
                       cwd=REPO, capture_output=True)
    points = read_points(merged, problems) if merged.is_file() and present else {}

    # One point per source location, hit if any configuration or instance hit it.
    code = defaultdict(int)
    covers = defaultdict(int)
    for key, count in points.items():
        f = fields(key)
        where = (f.get("f", ""), int(f.get("l", 0)), int(f.get("n", 0)), f.get("o", ""))
        if f.get("t") in ("line", "branch") and where[0].startswith("rtl/"):
            code[where] += count
        elif f.get("t") == "user" and re.match(r"dv/[^/]+/checkers/", where[0]):
            covers[where] += count

    rules = read_exclusions(args.exclusions)
    sources = {}
    excluded = []
    kept = {}
    for where, count in code.items():
        path = where[0]
        if path not in sources:
            sources[path] = (REPO / path).read_text().splitlines()
        text = sources[path][where[1] - 1].strip() if where[1] <= len(sources[path]) else ""
        rule = next((r for r in rules if r["file"] == path and r["kind"] == where[3]
                     and r["text"] in text), None)
        if rule:
            rule["used"] += 1
            excluded.append((where, count, text, rule["reason"]))
        else:
            kept[where] = (count, text)
    for where in list(covers):
        rule = next((r for r in rules if r["kind"] == "cover" and r["file"] == where[0]
                     and r["text"] == where[3]), None)
        if rule:
            rule["used"] += 1
            excluded.append((where, covers.pop(where), where[3], rule["reason"]))
    for rule in rules:
        if not rule["used"]:
            problems.append(f"{args.exclusions}:{rule['line']}: exclusion matches no point")

    # Lines: every block point (statement block, if/else arm, case item); branches: the arms.
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _, _, kind), (count, _) in kept.items():
        row = per_file[path]
        row[0] += count > 0
        row[1] += 1
        if kind != "block":
            row[2] += count > 0
            row[3] += 1

    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    out = [f"coverage of rtl/, measured {started:%Y-%m-%d %H:%M %Z} on the tree as of "
           f"{tree_time:%Y-%m-%d %H:%M %Z} (newest {newest.relative_to(REPO)}); "
           f"{len(present)} simulations of the test groups {' '.join(args.groups)}",
           f"{'file':24} {'lines':>16} {'branches':>16}"]
    total = [0, 0, 0, 0]
    for path in sorted(per_file):
        row = per_file[path]
        total = [a + b for a, b in zip(total, row)]
        out.append(f"{Path(path).name:24} {row[0]:5}/{row[1]:<5} {pct(row[0], row[1]):5.1f}% "
                   f"{row[2]:5}/{row[3]:<5} {pct(row[2], row[3]):5.1f}%")
    line_pct, branch_pct = pct(total[0], total[1]), pct(total[2], total[3])
    out.append(f"{'total':24} {total[0]:5}/{total[1]:<5} {line_pct:5.1f}% "
               f"{total[2]:5}/{total[3]:<5} {branch_pct:5.1f}%")
    out.append(f"excluded: {len(excluded)} points by {len(rules)} rules in {args.exclusions.name}")
    out += [f"  {p}:{line} {kind:8} {reason}"
            for (p, line, _, kind), _, _, reason in sorted(excluded)]
    missed = sorted((w, t) for w, (c, t) in kept.items() if c == 0)
    if missed:
        out.append("points not reached:")
        out += [f"  {p}:{line} {kind:8} {text}" for (p, line, _, kind), text in missed]
    hit_covers = sum(1 for c in covers.values() if c)
    out.append(f"cover points: {hit_covers}/{len(covers)} hit")
    out += [f"  {'hit' if c else 'NEVER HIT':9} {Path(p).name}:{line} {name} {c} "
            f"{first_hit.get((p, name), '')}" for (p, line, _, name), c in sorted(covers.items())]

    if total[1] == 0:
        problems.append("no rtl/ coverage points")
    if line_pct < LINE_MIN:
        problems.append(f"line coverage {line_pct:.1f}% under {LINE_MIN:.0f}%")
    if branch_pct < BRANCH_MIN:
        problems.append(f"branch coverage {branch_pct:.1f}% under {BRANCH_MIN:.0f}%")
    if not covers:
        problems.append("no cover points in dv/*/checkers")
    if hit_covers < len(covers):
        problems.append(f"{len(covers) - hit_covers} cover points never hit")
    out += [f"FAIL: {p}" for p in problems]
    out.append("coverage: " + ("FAIL" if problems else "PASS"))
    (build / "coverage.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
