# The 200 sampled stuck-at faults injected into the mcu fixture's gate netlist under the controller
# (tb_alb_inject): each run's verdict, PASS or not, against kyupy's prediction; at least 198 agree.

import concurrent.futures
import os
import re
import subprocess
import sys
import time
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import alb_faults  # noqa: E402
import alb_fixture  # noqa: E402
import alb_model  # noqa: E402

REPO = Path(__file__).resolve().parents[3]
SAMPLE = REPO / "dv" / "tests" / "cases" / "lbist" / "fault" / "mcu_sample.txt"
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
BENCH_DIR = BUILD / "inject_mcu"
BENCH = BENCH_DIR / "Vtb_alb_inject"
FORCES = BENCH_DIR / "alb_fault_forces.svh"
AGREE_TARGET = 198
SIM_SEED = 7  # +verilator+seed is SIM_SEED + fault number: random initial state, fixed per run
RUN_TIMEOUT_S = 120  # a fault-free run takes about 2 s
VERDICT_LINE = re.compile(r"^VERDICT (\d+) (PASS|FAIL|ERROR|NONE) (\d+) (\d+)$", re.M)
FORCE_LINE = re.compile(r"^\s*(\d+): force .*//\s*(\S.*?)\s*$", re.M)


def write_expect(path):
    """The coverage run and the fault-free fixture's checkpoints and final signature."""
    cfg = alb_model.CONFIGS["mcu"]
    patterns, seed = alb_faults.RUN_PATTERNS, alb_faults.RUN_SEED
    poly = alb_model.DEFAULT_POLY[cfg.prpg_w]
    klog = alb_model.default_klog(cfg, patterns)
    sigs = alb_fixture.fixture_signatures("mcu", patterns, seed, poly, klog)
    lines = [f"patterns {patterns}", f"seed {seed:x}", f"poly {poly:x}", f"klog {klog}"]
    lines += [f"ckpt {j} {sig:x}" for j, sig in enumerate(sigs.checkpoints)]
    lines.append(f"final {sigs.final:x}")
    path.write_text("\n".join(lines) + "\n")


def run_bench(number, expect):
    """(verdict, err_code, err_chain) of one run, or a string saying why there is none."""
    cmd = [str(BENCH), f"+fault={number}", f"+expect={expect}", "+verilator+rand+reset+2",
           f"+verilator+seed+{SIM_SEED + number}"]
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=RUN_TIMEOUT_S, cwd=BENCH_DIR)
    except subprocess.TimeoutExpired:
        return f"time-out after {RUN_TIMEOUT_S} s: {' '.join(cmd)}"
    found = VERDICT_LINE.findall(proc.stdout)
    if proc.returncode != 0 or len(found) != 1 or int(found[0][0]) != number:
        tail = (proc.stdout + proc.stderr).strip().splitlines()[-3:]
        return f"exit {proc.returncode}, {len(found)} verdict lines: {' | '.join(tail)}"
    _, verdict, code, chain = found[0]
    return verdict, int(code), int(chain)


@pytest.fixture(scope="module")
def injection(tmp_path_factory):
    if not BENCH.is_file():
        pytest.fail(f"no bench binary {BENCH}: build it with make")
    if not FORCES.is_file():
        pytest.fail(f"no force file {FORCES}")
    names = alb_faults.load_fault_names(SAMPLE)
    forced = {int(n): name for n, name in FORCE_LINE.findall(FORCES.read_text())}
    if forced != dict(enumerate(names, 1)):
        pytest.fail(f"{FORCES} was not generated from {SAMPLE.name} in its order: rebuild it")

    start = time.monotonic()
    fixture = alb_fixture.fixture("mcu")
    by_name = {f.name: f for f in alb_faults.collapsed_faults(fixture)}
    faults = [by_name[name] for name in names]
    predicted = alb_faults.run_verdicts("mcu", faults=faults)
    predict_s = time.monotonic() - start

    expect = tmp_path_factory.mktemp("inject") / "expect.txt"
    write_expect(expect)
    start = time.monotonic()
    jobs = os.cpu_count() or 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        runs = list(pool.map(lambda n: run_bench(n, expect), range(len(faults) + 1)))
    sim_s = time.monotonic() - start
    print(f"\nkyupy prediction {predict_s:.0f} s; {len(runs)} bench runs on {jobs} jobs {sim_s:.0f} s; "
          f"expectations in {expect}")
    broken = [f"run {n}: {r}" for n, r in enumerate(runs) if isinstance(r, str)]
    if broken:
        pytest.fail(f"{len(broken)} runs gave no verdict:\n" + "\n".join(broken))
    return predicted, runs


def test_fault_free_run_passes(injection):
    _, runs = injection
    assert runs[0][0] == "PASS", f"fault-free run: {runs[0]}"


def test_verdicts_agree_with_kyupy(injection):
    predicted, runs = injection
    agree = 0
    same_verdict = 0
    same_error = 0  # ERROR on both sides with the same flush code and chain
    lines = []
    for n, (p, (verdict, code, chain)) in enumerate(zip(predicted, runs[1:]), 1):
        same_verdict += p.verdict == verdict
        if p.verdict == verdict == "ERROR":
            same_error += p.detail == f"flush: chain {chain} {alb_model.ERR_NAMES.get(code)}"
        if (p.verdict == "PASS") == (verdict == "PASS"):
            agree += 1
            continue
        lines.append(f"disagree {n} {p.fault.name}: kyupy {p.verdict} ({p.detail}), "
                     f"simulation {verdict} (err_code {alb_model.ERR_NAMES.get(code, code)}, "
                     f"chain {chain})")
    print(f"\nagreement {agree} of {len(predicted)} (target {AGREE_TARGET}); "
          f"same PASS/FAIL/ERROR verdict in {same_verdict}, same flush code and chain in "
          f"{same_error} of {sum(p.verdict == 'ERROR' for p in predicted)} predicted ERROR")
    for line in lines:
        print(line)
    assert agree >= AGREE_TARGET
