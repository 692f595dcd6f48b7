"""Runs the alb_xing unit bench, both configurations, on fixed seeds."""

import os
import pathlib
import subprocess

import pytest

BUILD = pathlib.Path(os.environ.get("ALB_BUILD") or pathlib.Path(__file__).resolve().parents[3] / "build")
SEEDS = range(1, 9)
TIMEOUT_S = 300


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("cfg", ["mcu", "pad"])
def test_xing(cfg, seed):
    binary = BUILD / f"xing_{cfg}" / "Vtb_alb_xing"
    if not binary.is_file():
        pytest.fail(f"bench binary missing: {binary}")
    run = subprocess.run(
        [str(binary), f"+seed={seed}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        capture_output=True, text=True, timeout=TIMEOUT_S)
    log = run.stdout + run.stderr
    passed = any(line.startswith(f"PASS tb_alb_xing seed={seed} cfg={cfg}") for line in log.splitlines())
    assert run.returncode == 0 and passed, log[-3000:]
