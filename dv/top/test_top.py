"""Top-level tests: each JSON case in dv/tests/cases/top runs tb_alb_top on Verilator with its
expected STATUS, signatures and pulse counts computed by the model."""

import json
import os
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
import alb_model as model  # noqa: E402

CASE_DIR = REPO / "dv" / "tests" / "cases" / "top"
CASES = sorted(CASE_DIR.glob("*.json"))
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM_SEED = 7  # fixed +verilator+seed: random initial state, same on every run
SIM_TIMEOUT_S = 300


def as_int(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def expected_lines(name, case):
    """Case-file lines for the bench: configuration, writes to make, expected outcome."""
    cfg = model.CONFIGS[case["config"]]
    patterns = as_int(case["patterns"])
    seed = as_int(case["seed"])
    poly = as_int(case.get("poly", model.DEFAULT_POLY[cfg.prpg_w]))
    chain_len = as_int(case["chain_len"])
    div = as_int(case.get("div", 0))
    klog = as_int(case["klog"])
    settle = as_int(case.get("settle", 3))
    cells = as_int(case.get("cells", chain_len))
    chain_cells = {int(c): as_int(n) for c, n in case.get("chain_cells", {}).items()}
    masks = [tuple(as_int(v) for v in m) for m in case.get("masks", [])]
    expect = case.get("expect", {})
    corrupt = case.get("corrupt", {})
    digits = cfg.misr_w // 4

    lines = [f"name {name}", f"patterns {patterns}", f"seed {seed:x}", f"poly {poly:x}",
             f"chain_len {chain_len}", f"div {div}", f"klog {klog}", f"settle {settle}",
             f"cells {cells}"]
    lines += [f"chain_cells {c} {n}" for c, n in sorted(chain_cells.items())]
    lines += [f"mask {c} {first} {last}" for c, first, last in masks]

    access = (1 << model.ACC_MASK_FULL) if len(masks) > cfg.mask_entries else 0
    stored_masks = masks[:cfg.mask_entries]
    flush_shifts = model.flush_shifts(cfg)
    outcome = dict(state=model.ST_DONE, err_code=0, err_chain=0, err_phase=0, fail_final=0,
                   fail_ckpt=0, win_first=0, win_last=0, access=access, progress=0,
                   final_valid=0, shift_pulses=0, capture_pulses=0, active=0)

    err = model.check_config(cfg, patterns, seed, poly, chain_len, klog, access)
    flush = []
    if not err:
        models = [{"len": chain_cells.get(c, cells)} for c in range(cfg.num_chains)]
        flush = model.flush_codes(cfg, chain_len, models)
        bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
        if bad:
            err = bad[0][1]
            outcome.update(err_chain=bad[0][0], err_phase=model.ERR_PHASE_PRE, active=1,
                           shift_pulses=flush_shifts)

    if err:
        # EXPECT writes are still made, from any signature: the run never compares
        loaded_ckpts = {j: j + 1 for j in expect.get("ckpts", [])}
        loaded_final = 1 if expect.get("final") else None
        outcome.update(verdict=model.VERDICT_ERROR, err_code=err)
        sigs = None
    else:
        sigs = model.run_behavioural(cfg, patterns, seed, poly, chain_len, klog, stored_masks)
        wanted = expect.get("ckpts", [])
        if wanted == "all":
            wanted = range(len(sigs.checkpoints))
        loaded_ckpts = {j: sigs.checkpoints[j] for j in wanted}
        loaded_final = sigs.final if expect.get("final") else None
        # a deliberately wrong expectation: top and bottom bits flipped
        flip = 1 | (1 << (cfg.misr_w - 1))
        if "ckpt" in corrupt:
            loaded_ckpts[corrupt["ckpt"]] ^= flip
        if corrupt.get("final"):
            loaded_final ^= flip
        outcome.update(model.expected_status(cfg, patterns, klog, sigs, loaded_ckpts,
                                             loaded_final))
        outcome.update(progress=patterns, final_valid=1, active=1,
                       shift_pulses=2 * flush_shifts + (patterns + 1) * chain_len,
                       capture_pulses=2 * patterns)

    lines += [f"expect_ckpt {j} {sig:0{digits}x}" for j, sig in sorted(loaded_ckpts.items())]
    if loaded_final is not None:
        lines.append(f"expect_final {loaded_final:0{digits}x}")
    lines += [f"exp_{key} {value}" for key, value in outcome.items()]
    if sigs is not None:
        lines.append(f"exp_final_sig {sigs.final:0{digits}x}")
        lines += [f"exp_ckpt {j} {sig:0{digits}x}" for j, sig in enumerate(sigs.checkpoints)]
    lines += [f"exp_chain {c} {length} {code}" for c, (code, length) in enumerate(flush)]
    return lines


def binary_for(config):
    return BUILD / f"top_{config}" / "Vtb_alb_top"


@pytest.mark.parametrize("case_path", CASES, ids=[p.stem for p in CASES])
def test_top(case_path, tmp_path):
    case = json.loads(case_path.read_text())
    name = case_path.stem
    case_file = tmp_path / f"{name}.case"
    case_file.write_text("\n".join(expected_lines(name, case)) + "\n")
    binary = binary_for(case["config"])
    assert binary.is_file(), f"simulator {binary} not built"
    run = subprocess.run(
        [str(binary), f"+case={case_file}", "+verilator+rand+reset+2",
         f"+verilator+seed+{SIM_SEED}"],
        cwd=tmp_path, capture_output=True, text=True, timeout=SIM_TIMEOUT_S)
    log = run.stdout + run.stderr
    (tmp_path / f"{name}.log").write_text(log)
    passed = f"TEST PASSED {name}" in (line.strip() for line in run.stdout.splitlines())
    assert run.returncode == 0 and passed, \
        f"{name} failed (exit {run.returncode}):\n" + "\n".join(log.splitlines()[-30:])


def test_cases_present():
    assert CASES, f"no top-level cases in {CASE_DIR}"
