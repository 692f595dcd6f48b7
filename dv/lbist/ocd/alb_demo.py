"""make demo: the Tcl layer from OpenOCD over remote_bitbang against alb_lbist_mcu with the 16x16
multiplier fixture in Verilator, on a good die, a die with a stuck-at fault and a die with a broken
chain. Prints the session transcript; exits 1 if any reply differs from the model."""

import contextlib
import hashlib
import json
import os
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
import alb_model as model  # noqa: E402

BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM = BUILD / "ocd_mcu_fx" / "Vtb_alb_ocd"
OCD_DIR = REPO / "dv" / "lbist" / "ocd"
LOG_DIR = BUILD / "demo"
CFG = model.CONFIGS["mcu"]
PATTERNS = 4096
SEED = 0x9E3779B97F4A7C15
CHAIN_LEN = 12  # the fixture's chains
STUCK_CELL = 50  # stage 1 product bit 15 (fixture, "Cell layout and counts")
STUCK_VALUE = 0
BROKEN_CHAIN = 5
SIM_SEED = 7
PORT_TIMEOUT_S = 20
OPENOCD_TIMEOUT_S = 180
SIM_EXIT_TIMEOUT_S = 10
ACTIVE_STATES = {"CHECK", "FLUSH_PRE", "LOAD", "CAPTURE", "SHIFT", "FLUSH_POST", "COMPARE"}


# ---------------------------------------------------------------- model


def fixture_runs():
    """Signatures of the run on the good fixture and on the one with the stuck cell input, from
    the kyupy model; cached in the build folder under a key of the model and fixture sources."""
    klog = model.default_klog(CFG, PATTERNS)
    poly = model.DEFAULT_POLY[CFG.prpg_w]
    site = f"u_mul.g_cell[{STUCK_CELL}].u_cell/d"
    digest = hashlib.sha256()
    sources = [REPO / "dv" / "lbist" / "model" / "alb_fixture.py",
               REPO / "dv" / "lbist" / "model" / "alb_model.py",
               REPO / "dv" / "lbist" / "fault" / "alb_faults.py",
               REPO / "rtl" / "lbist" / "alb_ps_taps.vh",
               REPO / "dv" / "lbist" / "fixture" / "netlist.ys"]
    for path in sources + sorted((REPO / "dv" / "lbist" / "fixture").glob("alb_fx_*.v")):
        digest.update(path.read_bytes())
    digest.update(repr((PATTERNS, SEED, poly, klog, site, STUCK_VALUE)).encode())
    cache = BUILD / "fixture_sigs" / f"demo_{digest.hexdigest()[:24]}.json"
    if not cache.is_file():
        with open(os.devnull, "w") as quiet, contextlib.redirect_stdout(quiet):  # kyupy's log
            runs = fixture_signatures(site, poly, klog)
        cache.parent.mkdir(parents=True, exist_ok=True)
        cache.write_text(json.dumps(runs))
    runs = json.loads(cache.read_text())
    return klog, {name: model.Signatures(final=run["final"], checkpoints=run["checkpoints"])
                  for name, run in runs.items()}


def fixture_signatures(site, poly, klog):
    """{run: {final, checkpoints}} of the kyupy fixture model, fault-free and with site stuck."""
    sys.path.insert(0, str(REPO / "dv" / "lbist" / "fault"))
    import alb_faults  # kyupy: seconds to import, a minute to compile its kernel
    import alb_fixture
    fixture = alb_fixture.fixture("mcu")
    lines = [line.index for line in fixture.circuit.lines
             if alb_faults.line_site(fixture, line) == site]
    if len(lines) != 1:
        raise SystemExit(f"demo: the fixture netlist has {len(lines)} lines at {site}")
    loads = model.prpg_loads(CFG, SEED, poly, CHAIN_LEN, PATTERNS + 1)[:PATTERNS]
    runs = {}
    for name, fault in (("good", None), ("stuck", (lines[0], STUCK_VALUE))):
        sigs = model.compact(CFG, fixture.responses(loads, fault=fault), klog)
        runs[name] = {"final": int(sigs.final), "checkpoints": [int(v) for v in sigs.checkpoints]}
    return runs


def status_line(status):
    """The lbist_status line of a finished run with the model's compare fields."""
    if status["verdict"] == model.VERDICT_PASS:
        return "PASS"
    if status["verdict"] == model.VERDICT_FAIL:
        where = "FINAL" if status["fail_final"] else status["fail_ckpt"]
        return f"FAIL patterns {status['win_first']}..{status['win_last']} checkpoint {where}"
    raise ValueError(f"no line for verdict {status['verdict']}")


def dies():
    """Each die: title, bench plusargs, the Tcl dict for demo.tcl and the expected replies."""
    klog, runs = fixture_runs()
    good = runs["good"]
    config = ["-patterns", PATTERNS, "-seed", f"0x{SEED:016x}", "-chain_len", CHAIN_LEN]
    config_reply = f"patterns {PATTERNS} ckpt_log2 {klog} shift_div 1 settle 4"
    ckpts = [f"0x{sig:016x}" for sig in good.checkpoints]
    final = f"0x{good.final:016x}"
    loaded = dict(enumerate(good.checkpoints))

    def die(title, plusargs, line, diag=None):
        tcl = (f"config {{{' '.join(str(v) for v in config)}}} final {final} "
               f"ckpts {{{' '.join(ckpts)}}} diag {int(diag is not None)}")
        return dict(title=title, plusargs=plusargs, tcl=tcl, config_reply=config_reply,
                    status=line, diag=diag)

    passing = model.expected_status(CFG, PATTERNS, klog, good, loaded, good.final)
    stuck = model.expected_status(CFG, PATTERNS, klog, runs["stuck"], loaded, good.final)
    chains = [{"len": CHAIN_LEN} for _ in range(CFG.num_chains)]
    chains[BROKEN_CHAIN] = {"len": CHAIN_LEN, "stuck": 0, "stuck_cell": CHAIN_LEN - 1}
    flush = model.flush_codes(CFG, CHAIN_LEN, chains)
    bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
    chain, code = bad[0]
    # an error in the flush before the patterns: no checkpoint or final is taken, and RUN cleared
    # their valid bits (specification, "JTAG registers", DIAG)
    diag = [f"chain {c} length {length} {model.ERR_NAMES[chain_code] if chain_code else 'OK'}"
            for c, (chain_code, length) in enumerate(flush)] + ["final none"]
    return [
        die("good fixture", [], status_line(passing)),
        die(f"fixture cell {STUCK_CELL} (stage 1 product bit 15) input d stuck at {STUCK_VALUE}",
            [f"+stuck_d={STUCK_CELL}", f"+stuck_d_value={STUCK_VALUE}"], status_line(stuck)),
        die(f"chain {BROKEN_CHAIN} scan out stuck at 0", [f"+stuck_so={BROKEN_CHAIN}"],
            f"ERROR {model.ERR_NAMES[code]} chain {chain} phase pre", diag),
    ]


# ---------------------------------------------------------------- sessions


def run_session(index, die):
    """Simulator plus one OpenOCD run; returns OpenOCD's output, or raises RuntimeError."""
    work = LOG_DIR / f"die{index}"
    work.mkdir(parents=True, exist_ok=True)
    port_file = work / "rbb_port"
    port_file.unlink(missing_ok=True)
    params = work / "params.tcl"
    params.write_text(f"set ALB_REPO {{{REPO}}}\nset ALB_DIE {{{die['tcl']}}}\n")
    with open(work / "sim.log", "w") as sim_log:
        sim = subprocess.Popen(
            [str(SIM), f"+rbb_port_file={port_file}", "+verilator+rand+reset+2",
             f"+verilator+seed+{SIM_SEED}", *die["plusargs"]],
            cwd=work, stdout=sim_log, stderr=subprocess.STDOUT)
        try:
            deadline = time.monotonic() + PORT_TIMEOUT_S
            while not port_file.exists():
                if sim.poll() is not None:
                    raise RuntimeError("the simulator exited before listening")
                if time.monotonic() > deadline:
                    raise RuntimeError("the simulator did not write its port")
                time.sleep(0.05)
            env = dict(os.environ, ALB_RBB_PORT=port_file.read_text().strip())
            try:
                ocd = subprocess.run(
                    ["openocd", "-f", str(OCD_DIR / "alb_ocd.cfg"), "-f", str(params),
                     "-f", str(OCD_DIR / "demo.tcl")],
                    cwd=work, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                    text=True, timeout=OPENOCD_TIMEOUT_S)
            except subprocess.TimeoutExpired:
                raise RuntimeError(f"openocd timed out after {OPENOCD_TIMEOUT_S} s") from None
            (work / "openocd.log").write_text(ocd.stdout)
            try:
                sim_rc = sim.wait(timeout=SIM_EXIT_TIMEOUT_S)
            except subprocess.TimeoutExpired:
                raise RuntimeError("the simulator did not end after OpenOCD quit") from None
        finally:
            if sim.poll() is None:
                sim.kill()
                sim.wait()
    sim_text = (work / "sim.log").read_text()
    if ocd.returncode != 0:
        raise RuntimeError(f"openocd exit {ocd.returncode}:\n{ocd.stdout[-2000:]}")
    if sim_rc != 0 or "rbb: quit" not in sim_text:
        raise RuntimeError(f"simulator exit {sim_rc}:\n{sim_text[-2000:]}")
    return ocd.stdout


def commands(output):
    """[(command, [reply lines])] of demo.tcl's marks, and the lines outside any command that
    report a failure."""
    result = []
    problems = []
    current = None
    for line in output.splitlines():
        if line.startswith("demo_cmd "):
            current = (line[len("demo_cmd "):], [])
            result.append(current)
        elif line == "demo_end":
            current = None
        elif current is not None and line.startswith(("lbist_", "demo_ret ", "demo_error ")):
            current[1].append(line.split(" ", 1)[1] if line.startswith("demo_") else line)
        elif line.startswith(("demo_failed", "demo_timeout", "Error:")):
            problems.append(line)
    return result, problems


def first_difference(got, want):
    """The first reply line that differs from the model's, or None."""
    for got_line, want_line in zip(got, want):
        if got_line != want_line:
            return f"{want_line!r}, not {got_line!r}"
    if len(got) != len(want):
        return f"{len(want)} reply lines, not {len(got)}"
    return None


def check_die(die, output):
    """Prints the die's transcript; returns the number of replies that differ from the model."""
    session, problems = commands(output)
    differences = 0

    def differs(message):
        nonlocal differences
        differences += 1
        print(f"   ^ differs from the model: {message}")

    expected = {"lbist_config": [die["config_reply"]], "lbist_expect": [], "lbist_run": []}
    if die["diag"] is not None:
        expected["lbist_diag"] = [f"lbist_diag: {line}" for line in die["diag"]]
    final_status = [f"lbist_status: {die['status']}"]
    finished = False
    progress = 0
    for command, replies in session:
        print(f"> {command}")
        for reply in replies:
            print(reply)
        name = command.split()[0]
        if name == "lbist_status":
            words = replies[0].split() if len(replies) == 1 else []
            if len(words) == 4 and words[1] in ACTIVE_STATES and words[2] == "progress":
                if not progress <= int(words[3]) <= PATTERNS:
                    differs(f"progress {words[3]} after {progress}, of {PATTERNS} patterns")
                progress = int(words[3])
            else:
                finished = True
                difference = first_difference(replies, final_status)
                if difference:
                    differs(difference)
        elif name in expected:
            difference = first_difference(replies, expected.pop(name))
            if difference:
                differs(difference)
        else:
            differs(f"{name} is not a command of the demo")
    for name in expected:
        differs(f"{name} did not run")
    if not finished:
        differs("lbist_status never showed the end of the run")
    for line in problems:
        differs(line)
    return differences


def main():
    start = time.monotonic()
    if not SIM.is_file():
        print(f"demo: simulator {SIM} not built", file=sys.stderr)
        return 1
    print("Alphecca-LBIST demo: sw/lbist/alb_lbist.tcl in OpenOCD over remote_bitbang, "
          "alb_lbist_mcu with the 16x16 multiplier fixture in Verilator; expected replies "
          "from the model")
    differences = 0
    all_dies = dies()
    for index, die in enumerate(all_dies, 1):
        print(f"\n== die {index}: {die['title']}"
              + (f" (bench {' '.join(die['plusargs'])})" if die["plusargs"] else ""))
        try:
            output = run_session(index, die)
        except RuntimeError as err:
            print(f"demo: session failed: {err}")
            differences += 1
            continue
        differences += check_die(die, output)
    elapsed = time.monotonic() - start
    verdict = "every reply as the model predicts" if differences == 0 else \
        f"{differences} replies differ from the model"
    print(f"\ndemo: {len(all_dies)} dies, {verdict}; elapsed {elapsed:.1f} s")
    return 0 if differences == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
