"""OpenOCD over remote_bitbang against the Verilator mcu bench: the Tcl layer's commands, with
expected signatures from the model's command line (or, on the multiplier fixture, from the kyupy
model) and verdicts, windows and flush codes from the model, checked against OpenOCD's output."""

import hashlib
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
sys.path.insert(0, str(REPO / "dv" / "lbist" / "ocd"))
import alb_demo  # noqa: E402
import alb_model as model  # noqa: E402

BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM = BUILD / "ocd_mcu" / "Vtb_alb_ocd"
FX_SIM = BUILD / "ocd_mcu_fx" / "Vtb_alb_ocd"
OCD_DIR = REPO / "dv" / "lbist" / "ocd"
CFG = model.CONFIGS["mcu"]
SIM_SEED = 7
PORT_TIMEOUT_S = 20
OPENOCD_TIMEOUT_S = 90
SIM_EXIT_TIMEOUT_S = 10

CHAIN_LEN = 12
SEED = 0x9E3779B97F4A7C15
BROKEN_CHAIN = 5  # given one cell too many by the bench


def model_signatures(patterns, seed, klog, masks=(), shift_div=1):
    """final, [checkpoints] from the model's command line."""
    cmd = [sys.executable, str(REPO / "dv" / "lbist" / "model" / "alb_model.py"),
           "--config", "mcu", "--patterns", str(patterns), "--seed", hex(seed),
           "--chain-len", str(CHAIN_LEN), "--klog", str(klog)]
    cmd += [f"--mask={c}:{first}:{last}" for c, first, last in masks]
    out = subprocess.run(cmd, capture_output=True, text=True, timeout=60, check=True).stdout
    final = None
    ckpts = []
    for line in out.splitlines():
        words = line.split()
        if words[0] == "final":
            final = int(words[1], 16)
        elif words[0] == "ckpt":
            assert int(words[1]) == len(ckpts)
            ckpts.append(int(words[2], 16))
    assert final is not None, out
    return final, ckpts


def fixture_signatures(patterns, seed, klog, masks=()):
    """final, [checkpoints] of the kyupy fixture model, cached in the build folder under a key of
    the model and fixture sources and the run's parameters."""
    poly = model.DEFAULT_POLY[CFG.prpg_w]
    digest = hashlib.sha256()
    model_dir = REPO / "dv" / "lbist" / "model"
    fixture_dir = REPO / "dv" / "lbist" / "fixture"
    sources = [model_dir / "alb_fixture.py", model_dir / "alb_model.py",
               REPO / "rtl" / "lbist" / "alb_ps_taps.vh", fixture_dir / "netlist.ys"]
    for path in sources + sorted(fixture_dir.glob("alb_fx_*.v")):
        digest.update(path.read_bytes())
    digest.update(repr(("mcu", patterns, seed, poly, klog, tuple(masks))).encode())
    cache = BUILD / "fixture_sigs" / f"ocd_{digest.hexdigest()[:24]}.json"
    if not cache.is_file():
        import alb_fixture  # kyupy takes seconds to import
        sigs = alb_fixture.fixture_signatures("mcu", patterns, seed, poly, klog, masks)
        cache.parent.mkdir(parents=True, exist_ok=True)
        cache.write_text(json.dumps({"final": int(sigs.final),
                                     "checkpoints": [int(v) for v in sigs.checkpoints]}))
    data = json.loads(cache.read_text())
    return data["final"], data["checkpoints"]


def tcl_list(items):
    return "{" + " ".join(str(i) for i in items) + "}"


def status_line(status):
    """The lbist_status line the Tcl layer prints for the model's STATUS compare fields."""
    if status["verdict"] == model.VERDICT_PASS:
        return "PASS"
    if status["verdict"] == model.VERDICT_FAIL:
        where = "FINAL" if status["fail_final"] else status["fail_ckpt"]
        return f"FAIL patterns {status['win_first']}..{status['win_last']} checkpoint {where}"
    return "NONE"


def make_case(name, patterns, masks=(), expect_ckpts=True, corrupt_ckpt=None,
              corrupt_final=False, shift_div=1, diag=False, stop=False,
              signatures=model_signatures, chain_len=CHAIN_LEN, chain_lens=None):
    """Tcl dict for ocd_test.tcl and the outcome the model predicts for it; chain_lens
    {chain: cells} is written with lbist_chain_len."""
    klog = model.default_klog(CFG, patterns)  # the Tcl layer's default
    final, ckpts = signatures(patterns, SEED, klog, masks)
    flip = 1 | (1 << (CFG.misr_w - 1))
    loaded_ckpts = dict(enumerate(ckpts)) if expect_ckpts else {}
    if corrupt_ckpt is not None:
        loaded_ckpts[corrupt_ckpt] ^= flip
    loaded_final = final ^ flip if corrupt_final else final
    sigs = model.Signatures(final=final, checkpoints=ckpts)
    status = model.expected_status(CFG, patterns, klog, sigs, loaded_ckpts, loaded_final)
    config = ["-patterns", patterns, "-seed", hex(SEED), "-chain_len", chain_len,
              "-shift_div", shift_div, "-settle", 4]
    ckpt_words = [hex(loaded_ckpts[j]) if j in loaded_ckpts else "-" for j in range(len(ckpts))]
    length_words = [tcl_list(["-chain", c, "-length", n])
                    for c, n in sorted((chain_lens or {}).items())]
    tcl = (f"{{name {name} config {tcl_list(config)} "
           f"masks {tcl_list(tcl_list(['-chain', c, '-from', f, '-to', t]) for c, f, t in masks)} "
           f"final {hex(loaded_final)} ckpts {tcl_list(ckpt_words)} diag {int(diag)}"
           + (f" chain_lens {tcl_list(length_words)}" if chain_lens else "")
           + (" stop 1}" if stop else "}"))
    line = f"ERROR {model.ERR_NAMES[model.ERR_ABORTED]}" if stop else status_line(status)
    return tcl, dict(line=line, final=final, ckpts=ckpts)


def run_session(tmp_path, cases, refusals="", plusargs=(), sim_path=SIM):
    """Simulator plus one OpenOCD run; returns OpenOCD's output. Fails on any time-out."""
    assert sim_path.is_file(), f"simulator {sim_path} not built"
    port_file = tmp_path / "rbb_port"
    params = tmp_path / "params.tcl"
    params.write_text(f"set ALB_REPO {{{REPO}}}\n"
                      f"set ALB_CASES {{\n" + "\n".join(cases) + "\n}\n"
                      f"set ALB_REFUSALS {{\n{refusals}\n}}\n")
    sim_log = open(tmp_path / "sim.log", "w")
    sim = subprocess.Popen(
        [str(sim_path), f"+rbb_port_file={port_file}", "+verilator+rand+reset+2",
         f"+verilator+seed+{SIM_SEED}", *plusargs],
        cwd=tmp_path, stdout=sim_log, stderr=subprocess.STDOUT)
    try:
        deadline = time.monotonic() + PORT_TIMEOUT_S
        while not port_file.exists():
            assert sim.poll() is None, "simulator exited before listening"
            assert time.monotonic() < deadline, "simulator did not write its port"
            time.sleep(0.05)
        port = int(port_file.read_text())
        env = dict(os.environ, ALB_RBB_PORT=str(port))
        try:
            ocd = subprocess.run(
                ["openocd", "-f", str(OCD_DIR / "alb_ocd.cfg"), "-f", str(params),
                 "-f", str(OCD_DIR / "ocd_test.tcl")],
                cwd=tmp_path, env=env, capture_output=True, text=True,
                timeout=OPENOCD_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            pytest.fail(f"openocd timed out after {OPENOCD_TIMEOUT_S} s")
        output = ocd.stdout + ocd.stderr
        (tmp_path / "openocd.log").write_text(output)
        try:
            sim_rc = sim.wait(timeout=SIM_EXIT_TIMEOUT_S)
        except subprocess.TimeoutExpired:
            pytest.fail("simulator did not end after OpenOCD quit")
    finally:
        if sim.poll() is None:
            sim.kill()
            sim.wait()
        sim_log.close()
    sim_text = (tmp_path / "sim.log").read_text()
    assert ocd.returncode == 0, f"openocd exit {ocd.returncode}:\n{output[-3000:]}"
    assert sim_rc == 0 and "rbb: quit" in sim_text, f"simulator exit {sim_rc}:\n{sim_text[-2000:]}"
    assert "ocd_error" not in output and "ocd_timeout" not in output, output[-3000:]
    return output


def case_lines(output, name):
    """OpenOCD's lbist_status and lbist_diag lines of one case."""
    match = re.search(rf"^ocd_case {name}$(.*?)^ocd_end {name}$", output, re.S | re.M)
    assert match, f"case {name} did not run:\n{output[-3000:]}"
    lines = match.group(1).splitlines()
    status = [ln.split(": ", 1)[1] for ln in lines if ln.startswith("lbist_status: ")]
    diag = [ln.split(": ", 1)[1] for ln in lines if ln.startswith("lbist_diag: ")]
    return status, diag


def check_diag(diag, chains, final=None, ckpts=None):
    want = [f"chain {c} length {length} {name}" for c, (length, name) in enumerate(chains)]
    assert [d for d in diag if d.startswith("chain ")] == want
    if ckpts is not None:
        assert [d for d in diag if d.startswith("checkpoint ")] == \
            [f"checkpoint {j} 0x{sig:016x}" for j, sig in enumerate(ckpts)]
    if final is not None:
        assert f"final 0x{final:016x}" in diag


REFUSALS = """
seed_65_bits {lbist_config -patterns 16 -seed 0x1_0000_0000_0000_0000}
chain_32 {lbist_mask -chain 32 -from 0 -to 1}
pad_seed_33_bits {lbist_select pad; lbist_config -patterns 16 -seed 0x1_0000_0000}
"""


def test_ocd_pass_fail(tmp_path):
    masks = [(7, 0, 4095)]
    pass_tcl, pass_exp = make_case("pass", 1000, masks, diag=True)
    stop_tcl, stop_exp = make_case("stop", 1000, masks, stop=True)
    ckpt_tcl, ckpt_exp = make_case("fail_ckpt", 1000, masks, corrupt_ckpt=5)
    final_tcl, final_exp = make_case("fail_final", 200, expect_ckpts=False, corrupt_final=True,
                                     shift_div=2)
    assert pass_exp["line"] == "PASS"
    assert ckpt_exp["line"].startswith("FAIL") and final_exp["line"].endswith("FINAL")
    output = run_session(tmp_path, [pass_tcl, stop_tcl, ckpt_tcl, final_tcl], REFUSALS)

    for name, exp in (("pass", pass_exp), ("stop", stop_exp), ("fail_ckpt", ckpt_exp),
                      ("fail_final", final_exp)):
        status, diag = case_lines(output, name)
        assert status, f"{name}: no lbist_status line"
        assert status[-1] == exp["line"], f"{name}: {status[-1]!r}, model {exp['line']!r}"
        if name == "pass":
            check_diag(diag, [(CHAIN_LEN, "OK")] * CFG.num_chains, pass_exp["final"],
                       pass_exp["ckpts"])

    assert re.search(r"^ocd_refused_during_run stop lbist_config: a run is active \(state "
                     r"[A-Z_]+\); lbist_stop first$", output, re.M), output[-3000:]
    refused = dict(re.findall(r"^ocd_refused (\S+) (.*)$", output, re.M))
    assert "does not fit in 64 bits" in refused.get("seed_65_bits", ""), output[-2000:]
    assert "out of range 0..31" in refused.get("chain_32", ""), output[-2000:]
    assert "does not fit in 32 bits" in refused.get("pad_seed_33_bits", ""), output[-2000:]


BROKEN = {
    # one cell too many, from the bench's per-chain cell count: found by the first flush
    "long": dict(plusargs=[f"+chain_cells_{BROKEN_CHAIN}={CHAIN_LEN + 1}"],
                 chain={"len": CHAIN_LEN + 1}, phase="pre", break_pattern=None),
    # the chain model's stuck-at on cell 0 from pattern 500 on: found by the flush after the run
    "stuck_mid_run": dict(plusargs=[f"+chain{BROKEN_CHAIN}_stuck=0",
                                    f"+chain{BROKEN_CHAIN}_break_pattern=500"],
                          chain={"len": CHAIN_LEN, "stuck": 0, "stuck_cell": 0}, phase="post",
                          break_pattern=500),
}


@pytest.mark.parametrize("kind", sorted(BROKEN))
def test_ocd_broken_chain(kind, tmp_path):
    broken = BROKEN[kind]
    models = [{"len": CHAIN_LEN} for _ in range(CFG.num_chains)]
    models[BROKEN_CHAIN] = broken["chain"]
    flush = model.flush_codes(CFG, CHAIN_LEN, models)
    bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
    assert bad, "the model sees no flush error"
    chain, code = bad[0]
    expected = f"ERROR {model.ERR_NAMES[code]} chain {chain} phase {broken['phase']}"

    tcl, exp = make_case("broken", 1000, [(7, 0, 4095)], diag=True)
    output = run_session(tmp_path, [tcl], plusargs=broken["plusargs"])
    status, diag = case_lines(output, "broken")
    assert status and status[-1] == expected, f"{status[-1:]!r}, model {expected!r}"
    check_diag(diag, [(length, model.ERR_NAMES[code] if code else "OK")
                      for code, length in flush])
    if broken["break_pattern"] is not None:
        # checkpoints taken before the break still match the model
        interval = 1 << model.default_klog(CFG, 1000)
        before = [j for j in range(len(exp["ckpts"]))
                  if (j + 1) * interval <= broken["break_pattern"]]
        assert before
        for j in before:
            assert f"checkpoint {j} 0x{exp['ckpts'][j]:016x}" in diag


# ---------------------------------------------------------------- chains of unequal length
UNEQUAL_L = 40  # CONFIG's L: the longest chain
SHORT_CHAINS = {5: 37, 17: 39}  # cells of the shorter chains; the rest have L


def unequal_signatures(patterns, seed, klog, masks=()):
    poly = model.DEFAULT_POLY[CFG.prpg_w]
    sigs = model.run_behavioural(CFG, patterns, seed, poly, UNEQUAL_L, klog, masks,
                                 chain_cells=SHORT_CHAINS)
    return int(sigs.final), [int(v) for v in sigs.checkpoints]


UNEQUAL_REFUSALS = f"""
length_over_L {{lbist_chain_len -chain 3 -length {UNEQUAL_L + 1}}}
length_chain_32 {{lbist_chain_len -chain 32 -length 5}}
"""


def test_ocd_unequal_chains(tmp_path):
    """PASS with lbist_chain_len for the short chains; without it the flush reports the lowest
    short chain. The second run also shows that CONFIG cleared the chain lengths."""
    cells = [SHORT_CHAINS.get(c, UNEQUAL_L) for c in range(CFG.num_chains)]
    samples = model.simulate_flush(CFG, [{"len": n} for n in cells])
    flush_with = model.classify_flush(CFG, UNEQUAL_L, samples, SHORT_CHAINS)
    flush_without = model.classify_flush(CFG, UNEQUAL_L, samples)
    assert all(code == model.ERR_NONE for code, _ in flush_with), flush_with
    bad = [(c, code) for c, (code, _) in enumerate(flush_without) if code]
    assert bad == [(c, model.ERR_SHORT) for c in sorted(SHORT_CHAINS)], bad
    short_line = f"ERROR SHORT chain {bad[0][0]} phase pre"

    masks = [(7, 100, 199)]
    with_tcl, with_exp = make_case("len_given", 1000, masks, diag=True, chain_len=UNEQUAL_L,
                                   chain_lens=SHORT_CHAINS, signatures=unequal_signatures)
    without_tcl, _ = make_case("len_missing", 1000, masks, diag=True, chain_len=UNEQUAL_L,
                               signatures=unequal_signatures)
    assert with_exp["line"] == "PASS"
    plusargs = [f"+chain_cells={UNEQUAL_L}"] + \
        [f"+chain_cells_{c}={n}" for c, n in sorted(SHORT_CHAINS.items())]
    output = run_session(tmp_path, [with_tcl, without_tcl], UNEQUAL_REFUSALS, plusargs=plusargs)

    status, diag = case_lines(output, "len_given")
    assert status and status[-1] == with_exp["line"], f"{status[-1:]!r}, model 'PASS'"
    check_diag(diag, [(length, model.ERR_NAMES[code] if code else "OK")
                      for code, length in flush_with], with_exp["final"], with_exp["ckpts"])
    status, diag = case_lines(output, "len_missing")
    assert status and status[-1] == short_line, f"{status[-1:]!r}, model {short_line!r}"
    check_diag(diag, [(length, model.ERR_NAMES[code] if code else "OK")
                      for code, length in flush_without])

    refused = dict(re.findall(r"^ocd_refused (\S+) (.*)$", output, re.M))
    assert f"over the configured chain length {UNEQUAL_L}" in refused.get("length_over_L", ""), \
        output[-2000:]
    assert "out of range 0..31" in refused.get("length_chain_32", ""), output[-2000:]


# ---------------------------------------------------------------- multiplier fixture
FX_PATTERNS = 4096


def test_ocd_fixture_pass_fail(tmp_path):
    pass_tcl, pass_exp = make_case("fx_pass", FX_PATTERNS, diag=True,
                                   signatures=fixture_signatures)
    ckpt_tcl, ckpt_exp = make_case("fx_fail_ckpt", FX_PATTERNS, corrupt_ckpt=5,
                                   signatures=fixture_signatures)
    final_tcl, final_exp = make_case("fx_fail_final", FX_PATTERNS, expect_ckpts=False,
                                     corrupt_final=True, signatures=fixture_signatures)
    assert pass_exp["line"] == "PASS"
    assert ckpt_exp["line"].startswith("FAIL") and final_exp["line"].endswith("FINAL")
    output = run_session(tmp_path, [pass_tcl, ckpt_tcl, final_tcl], sim_path=FX_SIM)

    for name, exp in (("fx_pass", pass_exp), ("fx_fail_ckpt", ckpt_exp),
                      ("fx_fail_final", final_exp)):
        status, diag = case_lines(output, name)
        assert status, f"{name}: no lbist_status line"
        assert status[-1] == exp["line"], f"{name}: {status[-1]!r}, model {exp['line']!r}"
        if name == "fx_pass":
            check_diag(diag, [(CHAIN_LEN, "OK")] * CFG.num_chains, exp["final"], exp["ckpts"])


def test_ocd_fixture_stuck_so(tmp_path):
    # chain_so[5] held at 0 by the bench: the flush before the run reports it
    models = [{"len": CHAIN_LEN} for _ in range(CFG.num_chains)]
    models[BROKEN_CHAIN] = {"len": CHAIN_LEN, "stuck": 0, "stuck_cell": CHAIN_LEN - 1}
    flush = model.flush_codes(CFG, CHAIN_LEN, models)
    bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
    assert bad == [(BROKEN_CHAIN, model.ERR_STUCK0)], bad
    expected = f"ERROR STUCK0 chain {BROKEN_CHAIN} phase pre"

    tcl, _ = make_case("fx_stuck", FX_PATTERNS, diag=True, signatures=fixture_signatures)
    output = run_session(tmp_path, [tcl], plusargs=[f"+stuck_so={BROKEN_CHAIN}"],
                         sim_path=FX_SIM)
    status, diag = case_lines(output, "fx_stuck")
    assert status and status[-1] == expected, f"{status[-1:]!r}, expected {expected!r}"
    check_diag(diag, [(length, model.ERR_NAMES[code] if code else "OK")
                      for code, length in flush])


def test_ocd_fixture_stuck_d(tmp_path):
    """The demo's stuck-at fault (bench +stuck_d): the flush passes, the run FAILs at the
    checkpoint and window of the kyupy model with that fault, and DIAG shows its signatures."""
    assert (alb_demo.SEED, alb_demo.PATTERNS) == (SEED, FX_PATTERNS)
    klog, runs = alb_demo.fixture_runs()
    good, stuck = runs["good"], runs["stuck"]
    assert (good.final, good.checkpoints) == fixture_signatures(FX_PATTERNS, SEED, klog)
    status = model.expected_status(CFG, FX_PATTERNS, klog, stuck, dict(enumerate(good.checkpoints)),
                                   good.final)
    expected = status_line(status)
    assert expected.startswith("FAIL"), expected

    tcl, _ = make_case("fx_stuck_d", FX_PATTERNS, diag=True, signatures=fixture_signatures)
    output = run_session(tmp_path, [tcl], sim_path=FX_SIM,
                         plusargs=[f"+stuck_d={alb_demo.STUCK_CELL}",
                                   f"+stuck_d_value={alb_demo.STUCK_VALUE}"])
    status_lines, diag = case_lines(output, "fx_stuck_d")
    assert status_lines and status_lines[-1] == expected, \
        f"{status_lines[-1:]!r}, model {expected!r}"
    check_diag(diag, [(CHAIN_LEN, "OK")] * CFG.num_chains, stuck.final, stuck.checkpoints)
