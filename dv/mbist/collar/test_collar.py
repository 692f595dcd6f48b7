"""Runs the collar unit bench: both geometries in Verilator from random initial state on fixed
seeds, and once each in Icarus, where the SRAM model's unknown content and an X and Z address
check that a read of X or Z is a fail."""

import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
CONFIGS = ["sram1", "sram3"]
SEEDS = range(1, 7)
ICARUS_RUNS = {"sram1": 6, "sram3": 12}
TIMEOUT_S = 600
SUMMARY = re.compile(r"collar (\w+): (\d+) runs, (\d+) test reads, (\d+) fails, (\d+) dropped, "
                     r"(\d+) cancels, (\d+) resets, (\d+) X/Z reads, "
                     r"(\d+) left for the next RUN")


def summary(log, cfg, seed):
    assert f"PASS tb_alb_mbist_collar {cfg} seed={seed}" in log, log[-3000:]
    found = SUMMARY.search(log)
    assert found, log[-3000:]
    runs, reads, fails, drops, cancels, resets, xz, left = (int(v) for v in found.groups()[1:])
    # The runs must have exercised what they claim: fails, a cancel, a reset, records left in
    # the FIFO for the next RUN to empty (with enough runs).
    assert reads > 0 and fails > 0 and cancels > 0 and resets > 0, found.group(0)
    assert runs < 12 or left > 0, found.group(0)
    return drops, xz


@pytest.mark.parametrize("seed", SEEDS)
@pytest.mark.parametrize("cfg", CONFIGS)
def test_collar_verilator(tmp_path, cfg, seed):
    binary = BUILD / f"mbist_collar_{cfg}" / "Vtb_alb_mbist_collar"
    if not binary.is_file():
        pytest.fail(f"bench binary missing: {binary}")
    run = subprocess.run([str(binary), f"+workdir={tmp_path}", f"+seed={seed}",
                          "+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                         capture_output=True, text=True, timeout=TIMEOUT_S)
    log = run.stdout + run.stderr
    assert run.returncode == 0, log[-3000:]
    summary(log, cfg, seed)


@pytest.mark.parametrize("cfg", CONFIGS)
def test_collar_icarus(tmp_path, cfg):
    vvp_file = BUILD / f"mbist_collar_{cfg}" / "tb_alb_mbist_collar.vvp"
    if not vvp_file.is_file():
        pytest.fail(f"bench missing: {vvp_file}")
    vvp = shutil.which("vvp")
    assert vvp, "vvp not found: the four-state run cannot run"
    run = subprocess.run([vvp, "-n", str(vvp_file), f"+workdir={tmp_path}", "+seed=1",
                          f"+runs={ICARUS_RUNS[cfg]}"],
                         capture_output=True, text=True, timeout=TIMEOUT_S)
    log = run.stdout + run.stderr
    assert run.returncode == 0, log[-3000:]
    _, xz = summary(log, cfg, 1)
    assert xz > 0, "no read of X or Z reached the collar: the four-state rule was not exercised"
