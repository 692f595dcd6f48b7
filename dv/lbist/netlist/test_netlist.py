"""Netlist checks of make pnr: the routed alb_lbist_pad in Icarus with the sky130_fd_sc_hd
functional models, from X; IDCODE and a passing run with the model's signature."""

import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
import alb_model as model  # noqa: E402

BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
NETLIST = Path(os.environ.get(
    "ALB_NETLIST", BUILD / "pnr" / "results" / "sky130hd" / "alb_lbist_pad" / "base" / "6_final.v"))
PDK_ROOT = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
CELL_MODELS = PDK_ROOT / "sky130A" / "libs.ref" / "sky130_fd_sc_hd" / "verilog"
OUT = BUILD / "netlist"
MIN_CLK_AFTER_RELEASE = 300  # clk cycles watched before the first scan

# A short pad run on equal chains: N = 20 patterns of L = 16, divider 1, settle 2.
RUN = dict(patterns=20, seed=0x5EED1234, poly=model.DEFAULT_POLY[32], chain_len=16, div=0,
           settle=1)


def plusargs():
    cfg = model.CONFIGS["pad"]
    klog = model.default_klog(cfg, RUN["patterns"])
    sigs = model.run_behavioural(cfg, RUN["patterns"], RUN["seed"], RUN["poly"],
                                 RUN["chain_len"], klog)
    wrong = model.expected_status(cfg, RUN["patterns"], klog, sigs, {}, sigs.final ^ 1)
    return [f"+patterns={RUN['patterns']}", f"+chain_len={RUN['chain_len']}",
            f"+div={RUN['div']}", f"+klog={klog}", f"+settle={RUN['settle']}",
            f"+seed={RUN['seed']:x}", f"+poly={RUN['poly']:x}", f"+final={sigs.final:08x}",
            f"+idcode={model.IDCODE:08x}", f"+fail_verdict={wrong['verdict']}"]


@pytest.fixture(scope="module")
def sim_log():
    assert NETLIST.is_file(), f"no routed netlist {NETLIST}: run make pnr"
    iverilog = shutil.which("iverilog")
    assert iverilog, "iverilog not found: the netlist checks cannot run"
    for name in ("primitives.v", "sky130_fd_sc_hd.v"):
        assert (CELL_MODELS / name).is_file(), f"no cell models {CELL_MODELS / name}"
    OUT.mkdir(parents=True, exist_ok=True)
    vvp = OUT / "tb_alb_netlist_x.vvp"
    # Functional cell models with a unit delay per cell: no timing checks, no specify blocks.
    cmd = [iverilog, "-g2012", "-DFUNCTIONAL", "-DUNIT_DELAY=#1", "-Irtl/lbist", "-Irtl/common",
           "-Idv/common/jtag", "-o", str(vvp), "-s", "tb_alb_netlist_x",
           str(CELL_MODELS / "primitives.v"), str(CELL_MODELS / "sky130_fd_sc_hd.v"), str(NETLIST),
           "dv/lbist/top/alb_tb_chain.sv", "dv/lbist/top/alb_tb_icg.sv",
           "dv/lbist/netlist/tb_alb_netlist_x.sv"]
    build = subprocess.run(cmd, cwd=REPO, capture_output=True, text=True)
    assert build.returncode == 0, "iverilog failed:\n" + build.stdout + build.stderr[-4000:]
    run = subprocess.run(["vvp", "-n", str(vvp)] + plusargs(), cwd=OUT, capture_output=True,
                         text=True, timeout=1800)
    log = run.stdout + run.stderr
    (OUT / "tb_alb_netlist_x.log").write_text(log)
    return run.returncode, log


def test_start_from_x(sim_log):
    """Every control output known at every edge of both clocks from reset release on."""
    _, log = sim_log
    idle = re.search(r"^XCHECK clk_cycles (\d+) samples (\d+) unknown (\d+)", log, re.M)
    end = re.search(r"^XCHECK_END clk_cycles (\d+) samples (\d+) unknown (\d+)", log, re.M)
    assert idle and end, "the bench printed no XCHECK figures:\n" + log[-3000:]
    assert int(idle.group(1)) >= MIN_CLK_AFTER_RELEASE, f"only {idle.group(1)} clk cycles watched"
    assert int(idle.group(3)) == 0 and int(end.group(3)) == 0, \
        "unknown control outputs after reset release:\n" + log[-3000:]
    print(f"\nstart from X: {end.group(1)} clk cycles, {end.group(2)} samples, 0 unknown")


def test_idcode_and_run(sim_log):
    """IDCODE, then a pad run that passes with the model's final signature and fails against a
    wrong one."""
    code, log = sim_log
    assert f"IDCODE {model.IDCODE:08x}" in log, "IDCODE not read:\n" + log[-3000:]
    assert re.search(r"^RUN verdict 1 ", log, re.M), "no passing run:\n" + log[-3000:]
    assert code == 0 and "TEST PASSED" in log.splitlines(), log[-3000:]
