"""OpenOCD over remote_bitbang against the Verilator mcu bench: the MBIST Tcl layer's commands on
SRAM models loaded with the model's content and fault files, with every verdict, count, log
record and first fail predicted by the reference model and checked against OpenOCD's output."""

import os
import re
import subprocess
import sys
import time
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "mbist" / "model"))
import alb_mbist_model as model  # noqa: E402

BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM = BUILD / "mbist_ocd_mcu" / "Vtb_alb_mbist_ocd"
OCD_DIR = REPO / "dv" / "mbist" / "ocd"
CFG = "mcu"
GEOMS = model.CONFIGS[CFG]["geoms"]
NUM_MEMS = model.CONFIGS[CFG]["num_mems"]
ALL_MEMS = (1 << NUM_MEMS) - 1
SIM_SEED = 7
PORT_TIMEOUT_S = 20
OPENOCD_TIMEOUT_S = 600
SIM_EXIT_TIMEOUT_S = 10

ERR_NAMES = {value: name[4:] for name, value in vars(model).items()
             if name.startswith("ERR_") and isinstance(value, int)}
PASS_NAMES = ("test", "verify")
Fault = model.Fault


class Case:
    """One run from OpenOCD: mbist_config options (and mbist_algo elements) in Tcl, the same run
    as the model's RunConfig, and what to do during and after it."""

    def __init__(self, name, options, rc, algo=(), diag=False, stop_after=None):
        self.name, self.options, self.rc, self.algo = name, options, rc, list(algo)
        self.diag, self.stop_after = diag, stop_after  # STOP after that many elements

    def tcl(self):
        words = [f"name {self.name}", f"config {{{self.options}}}", f"diag {int(self.diag)}"]
        if self.algo:
            words.append("algo {" + " ".join(f"{{{e}}}" for e, _ in self.algo) + "}")
        if self.stop_after is not None:
            words.append(f"stop_after {self.stop_after}")
        return "{" + " ".join(words) + "}"


def user(*elements):
    """Tcl user elements with the model's table entries: ("up r0 w1", "r0,w1", False)."""
    out = []
    for tcl in elements:
        words = tcl.split()
        if words[0] == "pause":
            out.append((tcl, model.element(pause=True, p=int(words[1]))))
        else:
            out.append((tcl, model.element(down=words[0] == "down", ops=",".join(words[1:]))))
    return out


def plan(cases, inits, faults):
    """The model's result of each case in order, the SRAMs carrying their content and sense
    latches from one run to the next (a run refused at CHECK touches no SRAM). The model cannot
    say where an aborted run stopped, so it has no result, and runs after it are on fault-free
    SRAMs only, whose March results do not depend on the content."""
    results = []
    contents, latches = list(inits), None
    for case in cases:
        if case.stop_after is not None:
            assert not any(faults), "a run after an aborted one needs fault-free SRAMs"
            results.append(None)
            contents, latches = [None] * NUM_MEMS, None
            continue
        rc = case.rc
        rc.user = [entry for _, entry in case.algo]
        result = model.run_test(CFG, rc, inits=contents, faults=faults, sense_latches=latches)
        if not result.error:
            contents = [s.rows() for s in result.srams]
            latches = result.sense_latches
        results.append(result)
    return results


def status_lines(result, run_count):
    """The mbist_status lines the layer prints when a run is over, from the model's result."""
    if result.error:
        first = f"ERROR {ERR_NAMES[result.error]}"
    elif result.verdict == model.VERDICT_FAIL:
        failed = ",".join(str(k) for k in range(NUM_MEMS) if result.failed[k])
        first = f"FAIL srams {failed} fails {result.total}"
    else:
        assert result.verdict == model.VERDICT_PASS
        first = "PASS"
    lines = [first, f"run {run_count} source TAP pass test fails {result.total} "
             f"log {result.log_level} overflow {int(result.log_ovf)} progress {result.progress} "
             f"access -"]
    lines += [f"sram {k} failed {int(result.failed[k])} status NONE unverified 0"
              for k in range(NUM_MEMS)]
    return lines


def record_text(rec):
    return (f"pass {PASS_NAMES[rec['pass']]} addr {rec['addr']:#x} vec {rec['vec']:#x} "
            f"elem {rec['elem']} op {rec['op']} bg {rec['bg']}")


def diag_lines(result, run_count):
    """The mbist_diag lines: log from the head, then per SRAM counts, first fails and solution
    (TEST mode: no analysis, so no solution)."""
    lines = [f"log {k} sram {e['mem']} {record_text(e)} seq {e['seq']} run {run_count}"
             for k, e in enumerate(result.log)]
    for n in range(NUM_MEMS):
        test, verify = result.counts[n]
        lines.append(f"sram {n} fails test {test} verify {verify}")
        for p in (model.PASS_TEST, model.PASS_VERIFY):
            first = result.first[n][p]
            lines.append(f"sram {n} first {PASS_NAMES[p]} " +
                         (record_text(first) if first else "none"))
        lines.append(f"sram {n} solution none")
    return lines


def sram_files(tmp_path, inits, faults):
    """Content and fault files of every SRAM, with the model's writers, as plusargs."""
    plusargs = []
    for k, geom in enumerate(GEOMS):
        init = tmp_path / f"sram{k}.init"
        model.write_init(init, geom, inits[k])
        plusargs.append(f"+sram{k}_init={init}")
        if faults[k]:
            descriptor = tmp_path / f"sram{k}.faults"
            model.write_faults(descriptor, faults[k])
            plusargs.append(f"+sram{k}_faults={descriptor}")
    return plusargs


def run_session(tmp_path, cases, refusals="", plusargs=()):
    """Simulator plus one OpenOCD run; returns OpenOCD's output. Fails on any time-out."""
    assert SIM.is_file(), f"simulator {SIM} not built"
    port_file = tmp_path / "rbb_port"
    params = tmp_path / "params.tcl"
    params.write_text(f"set ALB_REPO {{{REPO}}}\n"
                      "set MBIST_CASES {\n" + "\n".join(c.tcl() for c in cases) + "\n}\n"
                      f"set MBIST_REFUSALS {{\n{refusals}\n}}\n")
    sim_log = open(tmp_path / "sim.log", "w")
    sim = subprocess.Popen(
        [str(SIM), f"+rbb_port_file={port_file}", "+verilator+rand+reset+2",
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
                ["openocd", "-f", str(OCD_DIR / "alb_mbist_ocd.cfg"), "-f", str(params),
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
    assert not re.search(r"^(%Error|%Warning|\[\d+\] %Error)|Assertion failed", sim_text, re.M), \
        sim_text[-2000:]
    assert "ocd_error" not in output and "ocd_timeout" not in output, output[-3000:]
    return output


def case_lines(output, name):
    """The layer's lines of one case: the final mbist_status lines (the poll that saw the run
    over and what it printed after), the mbist_diag lines and the ocd_ lines."""
    match = re.search(rf"^ocd_case {name}$(.*?)^ocd_end {name}$", output, re.S | re.M)
    assert match, f"case {name} did not run:\n{output[-3000:]}"
    lines = match.group(1).splitlines()
    status = [ln.split(": ", 1)[1] for ln in lines if ln.startswith("mbist_status: ")]
    diag = [ln.split(": ", 1)[1] for ln in lines if ln.startswith("mbist_diag: ")]
    ocd = [ln for ln in lines if ln.startswith("ocd_")]
    return status, diag, ocd


def check_runs(output, cases, results, first_count=1):
    """Each case's run count, final status lines and (if read) DIAG lines against the model."""
    for n, (case, result) in enumerate(zip(cases, results)):
        count = first_count + n
        status, diag, ocd = case_lines(output, case.name)
        assert f"ocd_run {case.name} {count}" in ocd, f"{case.name}: {ocd}"
        if case.algo:
            assert f"ocd_algo {case.name} {len(case.algo)}" in ocd, f"{case.name}: {ocd}"
        want = status_lines(result, count)
        got = status[-len(want):]
        assert got == want, f"{case.name}: layer {got}, model {want}"
        if case.diag:
            assert diag == diag_lines(result, count), f"{case.name}: diag differs from the model"


def inits_for(seed):
    return [model.random_init(geom, seed + k) for k, geom in enumerate(GEOMS)]


REFUSALS = f"""
unknown_algo {{mbist_config -algo march_x}}
sram_4 {{mbist_config -mems {{0 4}}}}
bg_6 {{mbist_config -bg 6}}
bg_5_sram3 {{mbist_config -mems 3 -bg 5}}
nine_ops {{mbist_algo {{up r0 r0 r0 r0 r0 r0 r0 r0 w1}}}}
seventeen_elements {{mbist_algo {" ".join(["{up w0}"] * 17)}}}
unknown_option {{mbist_config -patterns 5}}
"""
REFUSAL_MESSAGES = {
    "unknown_algo": "unknown algorithm 'march_x'",
    "sram_4": "-mems SRAM 4 is out of range 0..3",
    "bg_6": "-bg index 6 is out of range 0..5",
    "bg_5_sram3": "-bg index 5 is out of range 0..4",
    "nine_ops": "element 0 has 9 operations, at most 8",
    "seventeen_elements": "17 elements given, the table holds 16",
    "unknown_option": "unknown option '-patterns'",
}


STOP_AFTER = 2  # March elements completed before the STOP, of March SS's 6 x 7 backgrounds


def test_ocd_clean(tmp_path):
    """March C- PASS on all four SRAMs, a user algorithm, the build's BAD_MODE and an empty user
    table from CHECK, STOP in the middle of a run and a run after it, and bad arguments refused
    by the layer."""
    RC = model.RunConfig
    cases = [
        Case("march_c", "", RC(algo=model.ALGO_MARCH_C_MINUS, mem_en=ALL_MEMS), diag=True),
        Case("user", "-algo user -mems {0 3} -bg 1 -order row",
             RC(algo=model.ALGO_USER, mem_en=0b1001, bg=1, row_fast=True),
             algo=user("up w1", "down r1 w0", "pause 3", "any r0 w0 r0"), diag=True),
        Case("repair_mode", "-mode repair",
             RC(algo=model.ALGO_MARCH_C_MINUS, mem_en=ALL_MEMS, mode=model.MODE_REPAIR)),
        Case("log_all", "-algo mats+ -log all",
             RC(algo=model.ALGO_MATS_PLUS, mem_en=ALL_MEMS, log_all=True)),
        Case("empty_user", "-algo user", RC(algo=model.ALGO_USER, mem_en=ALL_MEMS)),
        Case("stop", "-algo march_ss -bg set", RC(algo=model.ALGO_MARCH_SS, mem_en=ALL_MEMS,
                                                  bg_set=True), stop_after=STOP_AFTER),
        Case("after_stop", "-algo mats+ -mems {1 2} -bg checker",
             RC(algo=model.ALGO_MATS_PLUS, mem_en=0b0110, bg=model.BG_CHECKER), diag=True),
    ]
    inits = inits_for(100)
    results = plan(cases, inits, [[] for _ in range(NUM_MEMS)])
    assert [r.verdict for r in results[:2]] == [model.VERDICT_PASS] * 2
    assert [r.error for r in results[2:5]] == [model.ERR_BAD_MODE, model.ERR_BAD_MODE,
                                               model.ERR_EMPTY_USER]
    output = run_session(tmp_path, cases, REFUSALS, sram_files(tmp_path, inits, [[]] * NUM_MEMS))

    stop = [c.name for c in cases].index("stop")
    check_runs(output, cases[:stop], results[:stop])
    check_runs(output, cases[stop + 1:], results[stop + 1:], first_count=stop + 2)
    status, _, ocd = case_lines(output, "stop")
    assert f"ocd_run stop {stop + 1}" in ocd, ocd
    stopping = [re.fullmatch(r"ocd_stopping stop progress (\d+) state (\w+)", ln) for ln in ocd]
    stopping = [m for m in stopping if m]
    assert stopping and int(stopping[0].group(1)) >= STOP_AFTER and \
        stopping[0].group(2) == "TEST", f"not stopped in the middle of the run: {ocd}"
    assert "ocd_refused_during_run stop mbist_config: a run is active (state TEST); " \
        "mbist_stop first" in ocd, ocd
    assert status[-(2 + NUM_MEMS)] == f"ERROR {ERR_NAMES[model.ERR_ABORTED]}", status
    report = [ln for ln in ocd if ln.startswith("ocd_report stop ")]
    assert report and "state IDLE" in report[0] and "verdict ERROR" in report[0], report

    refused = dict(re.findall(r"^ocd_refused (\S+) (.*)$", output, re.M))
    for name, message in REFUSAL_MESSAGES.items():
        assert message in refused.get(name, ""), f"{name}: {refused.get(name)!r}"


FAULTS = [
    [Fault("SA", 5, 26, value=1)],  # SRAM 0: row 5, IO 3 at column 2 (address 42) stuck at 1
    [Fault("TF", 100, 255, value=1)],  # SRAM 1 (read latency 2): IO 31 at column 7 fails to rise
    [Fault("CFIN", 10, 1, 11, 17, value=1)],  # SRAM 2: a rise of (10, 1) inverts (11, 17)
    [Fault("AF_NONE", 200)],  # SRAM 3: address 200 reaches no cell
]


def test_ocd_faults(tmp_path):
    """A planted fault in each SRAM: FAIL read back with mbist_status and mbist_diag, then a user
    algorithm on two of them, each checked against the model."""
    RC = model.RunConfig
    cases = [
        Case("march_c", "", RC(algo=model.ALGO_MARCH_C_MINUS, mem_en=ALL_MEMS), diag=True),
        Case("user", "-algo user -mems 0xa -bg 1 -order row",
             RC(algo=model.ALGO_USER, mem_en=0b1010, bg=1, row_fast=True),
             algo=user("up w1", "down r1 w0", "pause 3", "up r0 r0"), diag=True),
    ]
    inits = inits_for(200)
    results = plan(cases, inits, FAULTS)
    assert results[0].failed == [True] * NUM_MEMS and not results[0].log_ovf
    assert results[1].failed == [False, True, False, True]
    output = run_session(tmp_path, cases, plusargs=sram_files(tmp_path, inits, FAULTS))
    check_runs(output, cases, results)


def test_ocd_log_overflow(tmp_path):
    """A whole IO of SRAM 0 stuck at 0 fills the fail log (mode first): the first records in the
    drain order, the overflow flag, every fail counted, and SRAM 2's fail still kept as its first
    fail."""
    faults = [[Fault("IO", 5, value=0)], [], [Fault("SA", 3, 9, value=0)], []]
    cases = [Case("march_c", "", model.RunConfig(algo=model.ALGO_MARCH_C_MINUS, mem_en=ALL_MEMS),
                  diag=True)]
    inits = inits_for(300)
    results = plan(cases, inits, faults)
    assert results[0].log_ovf and results[0].log_level == model.CONFIGS[CFG]["log_depth"]
    assert results[0].first[2][model.PASS_TEST] is not None
    output = run_session(tmp_path, cases, plusargs=sram_files(tmp_path, inits, faults))
    check_runs(output, cases, results)
