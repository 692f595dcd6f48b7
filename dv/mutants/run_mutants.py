"""Mutant runner: applies each planted one-line fault of mutants.tsv to a copy of the tree, builds
the one bench its test needs and runs that test; the fault must make the test fail."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
COPIED = ("rtl", "dv", "sw", "scripts", "syn", "Makefile") + tuple(sorted(p.name for p in REPO.glob("*.mk")))
BUILD_TIMEOUT_S = 1800
TEST_TIMEOUT_S = 900
COLUMNS = ("id", "class", "file", "old", "new", "bench", "test", "waiver")

# Pools of the draw (doc/verification.rst, "Mutants"): condition lines are control; so are
# assignments to these targets (name without index and _reg/_next); every other line is datapath.
CONTROL_TARGETS = {
    "alb_tap.v": "state ir shift_cnt result lost_write sel_len sel_top sel_live sel_writable "
                 "sel_lost_on_drop sel_clears_lost sel_target map_selected tdo_en tlr upd_accept "
                 "upd_target upd_clears_lost upd_lost_write",
    "alb_lbist_regmap.v": "map_hit map_len map_writable map_lost_on_drop map_clears_lost "
                          "map_target",
    "alb_lbist.v": "max_len wr_config wr_mask wr_expect wr_control wr_diag wr_chain_len "
                   "status_run",
    "alb_xing.v": "ack adopt busy capture hold_cnt publish req req_clear run_shown copy_run s_ack "
                  "s_req tap_reset tlr_hold tlr_seen tlr_sync1 tlr_sync2 wr_strobe "
                  "hold_target_onehot",
    "alb_seq.v": "abort aux capture_start cfg_applied check_fail clear_cmd clk_en compare_start "
                 "div_cnt flush_phase flush_start lbist_active lc_first lc_last len_term "
                 "misr_clear misr_step pat_idx pat_term pattern_shift patterns_done phase "
                 "prpg_load run_abort run_active run_done run_start scan_en se_rise shift_cnt "
                 "shift_pulse shift_term si_enable si_flush state unload_done win win_last",
    "alb_cmp_mask.v": "add_req add_ok clear_req count valid mask_load mask_full_err mask_write "
                      "store table_full entry_sel",
    "alb_cmp_ckpt.v": "ckpt_hit ckpt_s1_go cmp_done cmp_fail diag_ckpt_valid exp_ram_write "
                      "exp_valid exp_write final_compared final_decide final_exp_valid "
                      "final_valid last_match_valid obs_valid",
    "alb_diag_flush.v": "mode pos pass seq seg_end last_pulse data samp_take samp_valid "
                        "samp_first samp_pass0 samp_polchk samp_last samp_pass eval rank enc "
                        "done fail any_fail flush_done flush_fail found chk_cnt check0 detect",
    "alb_diag_len.v": "entry table_write len_over over over_vec lowest_over",
    "alb_diag_status.v": "acc busy_write check_err lost_write_in len_bad verdict state "
                         "ckpt_limit err_code",
    "alb_rst_sync.v": "meta sync rst_n",
}
STATEMENT = re.compile(r"(assign |if \(|end else if \(|[A-Za-z_]\w*(\[[^]]*\])* *<?= )")
DECLARATION = re.compile(r"(wire|reg|localparam|parameter|input|output|integer|genvar|for)\b")
TARGET = re.compile(r"(?:assign )?([A-Za-z_]\w*)")


def write_pools(out_dir):
    """Candidate lines (unique text within their file) split into control.txt and datapath.txt."""
    out_dir.mkdir(parents=True, exist_ok=True)
    pools = {"control": [], "datapath": []}
    for path in sorted((REPO / "rtl").rglob("alb_*.v"), key=lambda p: p.name):  # the draw's order
        if path.name in ("alb_lbist_mcu.v", "alb_lbist_pad.v"):
            continue  # configuration tops
        lines = [line.strip() for line in path.read_text().splitlines()]
        for number, text in enumerate(lines, 1):
            if (lines.count(text) != 1 or not STATEMENT.match(text) or DECLARATION.match(text)
                    or "begin : g_" in text):
                continue
            target = re.sub(r"_(reg|next)$", "", TARGET.match(text).group(1))
            control = text.startswith(("if ", "end else if ")) or \
                target in CONTROL_TARGETS.get(path.name, "").split()
            pools["control" if control else "datapath"].append(f"{path.relative_to(REPO)}:{number}:{text}")
    for name, rows in pools.items():
        (out_dir / f"{name}.txt").write_text("\n".join(rows) + "\n")
        print(f"{name}: {len(rows)} lines")


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        assert len(fields) in (len(COLUMNS) - 1, len(COLUMNS)), f"bad table row: {line!r}"
        rows.append(dict(zip(COLUMNS, fields + [""])))
    waived = [r["id"] for r in rows if r["waiver"]]
    assert len(waived) <= 2, f"more than two waivers: {waived}"
    return rows


def make_copy(dest, row=None):
    """Fresh copy of the tree at dest, with the row's fault applied."""
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in COPIED:
        src = REPO / name
        if src.is_dir():
            shutil.copytree(src, dest / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(src, dest / name)
    if row:
        target = dest / row["file"]
        text = target.read_text()
        count = text.count(row["old"])
        if count != 1:
            raise RuntimeError(f"{row['id']}: old text found {count} times in {row['file']}")
        target.write_text(text.replace(row["old"], row["new"]))


def run(cmd, cwd, log, timeout, env=None):
    """Runs cmd, appends its output to log; returns the exit code, or None on a timeout."""
    with open(log, "a") as out:
        out.write(f"$ {' '.join(cmd)}\n")
        out.flush()
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock timeout after {timeout} s\n")
            return None


def build(dest, benches, args, make_jobs):
    """Builds the benches in dest/build by the copy's own make rules and SIM_FLAGS (the same
    Verilator flags, so the same design), without coverage counters and with the generated C++ at
    args.cxx_opt; returns None or the error."""
    code = run(["make", "--no-print-directory", "BUILD=build", f"VENV={args.venv}",
                f"JOBS={make_jobs}", "COV_FLAGS=", f"LBIST_CXX_OPT={args.cxx_opt}",
                f"LBIST_FAST_CXX_OPT={args.cxx_opt}"] + [f"build/{b}" for b in benches],
               dest, dest / "mutant.log", BUILD_TIMEOUT_S)
    if code != 0:
        return "build " + ("timed out" if code is None else "failed")
    return None


def test(dest, row, args, build_dir, log):
    """Returns (outcome, detail): outcome passed, failed or error."""
    env = dict(os.environ, ALB_BUILD=str(build_dir))
    basetemp = dest / ("pytest_" + re.sub(r"\W+", "_", row["test"]))  # own tmp per process
    code = run([f"{args.venv}/bin/python", "-m", "pytest", "-q", "-p", "no:cacheprovider",
                f"--basetemp={basetemp}", row["test"]], dest, log, TEST_TIMEOUT_S, env)
    output = log.read_text()
    if code is None or "TimeoutExpired" in output:
        return "error", "test timed out"
    if code == 0:
        return "passed", ""
    if code != 1:
        return "error", f"pytest exit {code}"
    found = re.findall(r"^E\s+(?:AssertionError: )?(?:\[\d+\] )?(%(?:Fatal|Error):.*)$", output, re.M)
    return "failed", (found[0] if found else "test failed")[:160]


def up_to_date(build_dir, bench, args):
    """True if build_dir holds the bench and make brings it up to date with the tree: a no-op when
    it is current (make -q would not do: Verilator leaves a bench untouched when no input of its
    own changed, so the binary can stay older than the bench's make prerequisites)."""
    if not build_dir or not (build_dir / bench).is_file():
        return False
    return subprocess.run(
        ["make", "--no-print-directory", f"BUILD={build_dir}", f"VENV={args.venv}",
         str(build_dir / bench)], cwd=REPO, capture_output=True).returncode == 0


def baseline(tests, args):
    """Each row's test must pass on the unmutated tree, or a kill proves nothing. Benches that the
    main build holds up to date are reused; the rest are built once in a copy."""
    dest = args.build / "base"
    make_copy(dest)
    benches = sorted({bench for bench, _ in tests})
    where = {b: args.reuse if up_to_date(args.reuse, b, args) else dest / "build" for b in benches}
    missing = [b for b in benches if where[b] != args.reuse]
    print(f"base  reused {len(benches) - len(missing)} benches, building {len(missing)}",
          flush=True)
    error = build(dest, missing, args, args.jobs) if missing else None
    if error:
        print(f"base  error   {error}", flush=True)
        return [test for _, test in tests]

    def one(index_test):
        index, (bench, test_id) = index_test
        log = dest / f"test{index}.log"
        return test_id, test(dest, {"test": test_id}, args, where[bench], log)

    bad = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for test_id, (outcome, detail) in pool.map(one, enumerate(sorted(tests))):
            print(f"base  {outcome:7} {test_id} {detail}", flush=True)
            if outcome != "passed":
                bad.append(test_id)
    return bad


def mutant(row, args):
    dest = args.build / row["id"]
    start = time.time()
    try:
        make_copy(dest, row)
    except RuntimeError as err:
        return row, "error", str(err), 0
    error = build(dest, [row["bench"]], args, 1)
    if error:
        return row, "error", error, time.time() - start
    outcome, detail = test(dest, row, args, dest / "build", dest / "mutant.log")
    status = {"failed": "killed", "passed": "survived"}.get(outcome, "error")
    return row, status, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=REPO / "dv" / "mutants" / "mutants.tsv")
    parser.add_argument("--build", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("--venv", default=str(REPO / "build" / "venv"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", help="run these ids only")
    parser.add_argument("--no-baseline", action="store_true")
    parser.add_argument("--reuse", type=Path,
                        help="main build folder whose up-to-date benches the baseline runs")
    parser.add_argument("--cxx-opt", default="-O0", help="gcc optimization of the bench's C++")
    parser.add_argument("--pools", type=Path, help="write the draw's pools to this folder, exit")
    args = parser.parse_args()
    if args.pools:
        write_pools(args.pools)
        return 0
    args.build = args.build.resolve()
    args.venv = str(Path(args.venv).resolve())
    args.reuse = args.reuse.resolve() if args.reuse else None
    rows = [r for r in read_table(args.table) if not args.only or r["id"] in args.only]
    start = time.time()
    broken = [] if args.no_baseline else baseline({(r["bench"], r["test"]) for r in rows}, args)
    print(f"baseline: {time.time() - start:.0f} s", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, status, detail, seconds in pool.map(lambda r: mutant(r, args), rows):
            note = f"waived: {row['waiver']}" if status == "survived" and row["waiver"] else detail
            print(f"{row['id']:4} {status:8} {seconds:5.0f} s  {row['test']}  {note}", flush=True)
            results.append((row, status, note))
    (args.build / "results.tsv").write_text(
        "".join(f"{r['id']}\t{s}\t{r['test']}\t{n}\n" for r, s, n in results))
    killed = sum(s == "killed" for _, s, _ in results)
    waived = sum(s == "survived" and r["waiver"] != "" for r, s, _ in results)
    survived = sum(s == "survived" for _, s, _ in results) - waived
    errors = sum(s == "error" for _, s, _ in results) + len(broken)
    print(f"mutants: {len(results)} run, {killed} killed, {survived} survived, {waived} waived, "
          f"{errors} errors ({len(broken)} failing baseline tests), {time.time() - start:.0f} s")
    return 1 if survived or errors else 0


if __name__ == "__main__":
    sys.exit(main())
