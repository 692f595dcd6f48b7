"""Top-level tests of Alphecca-MBIST over JTAG: each case writes a command script for
tb_alb_mbist_top and the SRAMs' content and fault files (with the model's writers), runs the bench
on Verilator and compares every reading with the model's expected result."""

import json
import os
import random
import re
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "mbist" / "model"))
import alb_mbist_model as model  # noqa: E402

CASE_DIR = REPO / "dv" / "tests" / "cases" / "mbist" / "top"
CASES = sorted(CASE_DIR.glob("*.json"))
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM_TIMEOUT_S = 300
RANDOM_SEED = 20250611
DEFAULT_JITTER_NS = 3  # TCK half periods of 25 to 28 ns: 20 MHz and slower, never past f_clk / 2

ALGOS = {"mats_plus": model.ALGO_MATS_PLUS, "march_c": model.ALGO_MARCH_C_MINUS,
         "march_ss": model.ALGO_MARCH_SS, "march_lr": model.ALGO_MARCH_LR,
         "retention": model.ALGO_RETENTION, "user": model.ALGO_USER}
# The specification's targets ("Targets"), by the name the cases give them.
TARGET_LIMITS = {"march_c_one_bg": 10 * 4096 + 64, "march_c_bg_set": 7 * 10 * 4096 + 64}
ST = {name[3:]: value for name, value in vars(model).items() if name.startswith("ST_")}
DIAG_CLASS_LOG, DIAG_CLASS_COUNT = model.DIAG_CLASS_LOG, model.DIAG_CLASS_COUNT
DIAG_CLASS_FIRST, DIAG_CLASS_SOLUTION = model.DIAG_CLASS_FIRST, model.DIAG_CLASS_SOLUTION
DIAG_UNDEFINED = model.diag_index(7, 0)  # class 7 holds no item
IR_CAPTURE = 0b00001  # the IR capture of the TAP core (specification, "JTAG registers")
# Issue cycles on each side of an aimed STOP in which no op may fail, so that what the log,
# counts and first fails hold at the STOP is known: more than the landing spread, the deepest
# pipeline and the drain of every full FIFO.
STOP_CLEAR = 256
STOP_AIM_SLACK = 8  # cycles an aimed STOP may land from its aim

targets = []  # (case, name, measured, limit) of every bench run


def user_element(text):
    """"w0", "up:r0,w1", "down:r1,w0" or "pause:3"."""
    kind, _, ops = text.partition(":")
    if kind == "pause":
        return model.element(pause=True, p=int(ops))
    if kind in ("up", "down"):
        return model.element(down=kind == "down", ops=ops)
    return model.element(ops=text)


def run_config(cfg_name, spec):
    num_mems = model.CONFIGS[cfg_name]["num_mems"]
    algo = spec.get("algo", "march_c")
    return model.RunConfig(algo=ALGOS[algo] if isinstance(algo, str) else int(algo),
                           mem_en=int(spec.get("mem_en", (1 << num_mems) - 1)),
                           bg=int(spec.get("bg", 0)), bg_set=bool(spec.get("bg_set", False)),
                           row_fast=bool(spec.get("row_fast", False)), pause=int(spec.get("pause", 0)),
                           mode=int(spec.get("mode", model.MODE_TEST)),
                           log_all=bool(spec.get("log_all", False)),
                           user=[user_element(e) for e in spec.get("user", [])])


def issue_budget(cfg_name, rc):
    """Clk cycles a run may take: its op issue, the overhead and the polling's JTAG time."""
    if model.check_config(cfg_name, rc) not in (model.ERR_NONE, model.ERR_BAD_MODE):
        return 20000
    return 2 * model.op_stream(cfg_name, rc).issue_cycles + 20000


class Bench:
    """A command script for one simulation, the bench state it implies, and the checks of its
    readings against expected values."""

    def __init__(self, cfg_name, name, tmp_path):
        self.cfg = cfg_name
        self.c = model.CONFIGS[cfg_name]
        self.f = model.layout(cfg_name)
        self.nm = self.c["num_mems"]
        self.geoms = self.c["geoms"]
        self.name = name
        self.tmp = tmp_path
        self.lines = []
        self.checks = []  # (description, function of the readings returning mismatches)
        self.plusargs = []
        self.tags = 0
        # what the design holds, as the script drives it
        self.run_count = 0
        self.access = 1 << model.ACC_TAP_RESET  # the bench's power-up TMS reset
        self.latches = [0] * self.nm
        self.repairs = [0] * self.nm
        self.unverified = [0] * self.nm
        self.inits = [None] * self.nm
        self.faults = [[] for _ in range(self.nm)]
        self.last = None  # Result of the last run
        self.polls = 0  # wait_state commands so far

    # ---------------------------------------------------------------- script
    def cmd(self, *words):
        self.lines.append(" ".join(str(w) for w in words))

    def tag(self, kind):
        self.tags += 1
        return f"{kind}{self.tags}"

    def srams(self, inits=None, faults=None):
        """Initial content and faults of every SRAM, as files both models read."""
        for k in range(self.nm):
            geom = self.geoms[k]
            init = inits[k] if inits else None
            if isinstance(init, str):
                kind, _, seed = init.partition(":")
                init = {"zeros": lambda: model.zeros_init(geom), "ones": lambda: model.ones_init(geom),
                        "random": lambda: model.random_init(geom, int(seed or 1) + 101 * k)}[kind]()
            self.inits[k] = init
            if init is not None:
                path = self.tmp / f"sram{k}.init"
                model.write_init(path, geom, init)
                self.plusargs.append(f"+sram{k}_init={path}")
            self.faults[k] = list(faults[k]) if faults else []
            if self.faults[k]:
                path = self.tmp / f"sram{k}.faults"
                model.write_faults(path, self.faults[k])
                self.plusargs.append(f"+sram{k}_faults={path}")

    def write(self, reg, value):
        tag = self.tag(reg.lower())
        self.cmd("write", tag, reg, f"{value:x}")
        return tag

    def expect_capture(self, tag, result):
        """A write scan captures the result field of the update before it."""
        mask = (1 << model.RESULT_W) - 1
        self.check(f"{tag} capture", lambda r: compare({"result": result}, {"result": r[tag] & mask}, tag))

    def config(self, rc, applied=True):
        """CONFIG, then the user table: an applied CONFIG clears the access flags and the table."""
        tag = self.tag("config")
        self.cmd("config", tag, f"{model.pack_config(self.cfg, rc):x}")
        if applied:
            self.access = 0
            for value in (model.user_table_scans(self.cfg, rc.user) if rc.algo == model.ALGO_USER
                          else []):
                self.write("ALGO", value)
        return tag

    def control(self, run=False, stop=False, clear=False, apply=False):
        value = model.pack_control(self.cfg, run=run, stop=stop, clear=clear, apply=apply)
        return self.write("CONTROL", value)

    def status(self, expect=None, what="status", until=None):
        """A STATUS reading; until=(field, value) reads again while that field, which crosses
        as the snapshot, has not reached the value yet."""
        tag = self.tag("status")
        if until:
            lsb, width = self.status_field(until[0])
            self.cmd("status_wait", tag, lsb, width, f"{until[1]:x}")
        else:
            self.cmd("status", tag)
        if expect is not None:
            self.check(f"{what} ({tag})",
                       lambda r: compare(expect, model.unpack_status(self.cfg, r[tag]), tag))
        return tag

    def status_field(self, name):
        f = self.f
        base = f["STAT_FIELDS_LSB"]
        return {"access": (base + f["SW_ACCESS_LSB"], model.ACC_W),
                "state": (base + f["SW_STATE_LSB"], model.STATE_W)}[name]

    def diag(self, index, expect=None, pop=False, pop_run=0, pop_seq=0):
        tag = self.tag("diag")
        self.cmd("diag", tag, f"{model.pack_diag(self.cfg, index, pop, pop_run, pop_seq):x}")
        if expect is not None:
            self.check(f"DIAG 0x{index:02x} ({tag})",
                       lambda r: compare(expect, model.unpack_diag(self.cfg, index, r[tag]), tag))
        return tag

    def repair(self, mem, write, word=0, expect=None):
        tag = self.tag("repair")
        self.cmd("repair", tag, f"{model.pack_repair(self.cfg, mem, write, word):x}")
        if expect is not None:
            self.check(f"REPAIR {mem} ({tag})",
                       lambda r: compare(expect, model.unpack_repair(self.cfg, r[tag]), tag))
        return tag

    def check(self, what, function):
        self.checks.append((what, function))

    # ---------------------------------------------------------------- expected values
    def mem_status(self, result=None):
        return [dict(failed=int(result.failed[k]) if result else 0, rstat=model.RS_NONE,
                     unverified=self.unverified[k])
                for k in range(self.nm)]

    def done_status(self, result):
        return dict(result=model.RES_OK, state=ST["DONE"],
                    verdict=result.verdict, err_code=result.error, access=self.access, source=0,
                    run_count=self.run_count & 0xFF, fuse_err=0, mem=self.mem_status(result),
                    fails=result.total, log_level=result.log_level, log_ovf=int(result.log_ovf),
                    progress=result.progress, **{"pass": 0})

    def reset_status(self):
        """After rst_n: every field 0 but the access flags a TLR sets and the por_n state."""
        return dict(state=ST["IDLE"], verdict=0, err_code=0, access=self.access, source=0,
                    run_count=0, fuse_err=0, mem=self.mem_status(), fails=0, log_level=0, log_ovf=0,
                    progress=0, **{"pass": 0})

    def expect_items(self, result, log_reads=None):
        """DIAG items of a finished run: fail counts, first fails, the log (and one past its
        level), the solutions (none in TEST mode) and an undefined item."""
        for k in range(self.nm):
            test, verify = result.counts[k] if result else (0, 0)
            self.diag(model.diag_index(DIAG_CLASS_COUNT, k), dict(test=test, verify=verify))
        for k in range(self.nm):
            for p in (0, 1):
                rec = result.first[k][p] if result else None
                want = dict(valid=0) if rec is None else dict(valid=1, **rec)
                self.diag(model.diag_index(DIAG_CLASS_FIRST, 2 * k + p), want)
        log = result.log if result else []
        reads = len(log) + 1 if log_reads is None else log_reads
        for j in range(min(reads, self.c["log_depth"])):
            if j < len(log):
                want = dict(valid=1, run=self.run_count & 0xFF, **log[j])
            else:
                want = dict(valid=0)
            self.diag(model.diag_index(DIAG_CLASS_LOG, j), want)
        for k in range(self.nm):
            self.diag(model.diag_index(DIAG_CLASS_SOLUTION, k), dict(valid=0))
        self.diag(DIAG_UNDEFINED, dict(data=0))

    def expected(self, rc, reload):
        if reload:
            inits = self.inits
        else:
            inits = [None] * self.nm
        result = model.run_test(self.cfg, rc, inits, self.faults, self.latches, repairs=self.repairs,
                                access=self.access)
        self.latches = list(result.sense_latches)
        return result

    def wait_done(self, rc):
        """Poll STATUS until DONE; returns the number of this poll in the script."""
        self.cmd("wait_state", ST["DONE"], issue_budget(self.cfg, rc))
        self.polls += 1
        return self.polls

    # ---------------------------------------------------------------- a whole run
    def run(self, rc, reload=None, target=None, config=True, items=True, log_reads=None,
            run_capture=None, gaps=False):
        """CONFIG, RUN, poll until DONE, STATUS and DIAG against the model. reload: the SRAM
        models take their files again first (faults or content matter). gaps: the test ops and
        the idle cycles between them at every enabled SRAM's pins, against the algorithm."""
        if config:
            self.config(rc)
        if reload is None:
            reload = any(self.faults) or any(i is not None for i in self.inits)
        if reload:
            self.cmd("sram_load")
        result = self.expected(rc, reload)
        tag = self.tag("run")
        self.cmd("run", tag)
        if run_capture is not None:
            self.expect_capture(tag, run_capture)
        self.run_count += 1
        polls = self.wait_done(rc)
        if not result.error and result.progress >= 6 and result.issue_cycles > 20000:
            # a long run: STATUS polled during it shows progress stepping
            self.check(f"progress during run {self.run_count}", lambda r, n=polls: progress_problems(r, n))
        if target:
            self.cmd("target", target, TARGET_LIMITS[target])
        self.status()  # the progress count may still be on its way
        self.status(self.done_status(result), "STATUS after the run")
        if gaps:
            self.expect_gaps(rc)
        if items:
            self.expect_items(result, log_reads)
        self.last = result
        return result

    def expect_gaps(self, rc):
        tag = self.tag("gaps")
        self.cmd("gaps", tag)
        for k in model.enabled(self.cfg, rc):
            ops, gaps = pin_gaps(self.cfg, rc, k)
            self.check(f"SRAM {k} test ops and gaps at the pins ({tag})",
                       lambda r, k=k, ops=ops, gaps=gaps: gap_problems(r, tag, k, ops, gaps))

    # ---------------------------------------------------------------- simulation
    def simulate(self, seed=1, four_state=False):
        """Verilator with random initial state and the bound checkers, or Icarus four-state."""
        script = self.tmp / f"{self.name}.script"
        script.write_text("\n".join(self.lines) + "\n")
        if four_state:
            # read data X but at the edge the wrapper contract names: a collar sampling it at
            # any other edge compares X and fails
            binary = BUILD / f"mbist_top_{self.cfg}" / "tb_alb_mbist_top.vvp"
            command = ["vvp", "-n", str(binary), f"+script={script}"]
            command += [f"+sram{k}_strict_rdata=1" for k in range(self.nm)]
        else:
            binary = BUILD / f"mbist_top_{self.cfg}" / "Vtb_alb_mbist_top"
            command = [str(binary), f"+script={script}", "+verilator+rand+reset+2",
                       f"+verilator+seed+{seed}"]
        assert binary.is_file(), f"simulator {binary} not built"
        run = subprocess.run(command + self.plusargs, cwd=self.tmp, capture_output=True, text=True,
                             timeout=SIM_TIMEOUT_S)
        log = run.stdout + run.stderr
        (self.tmp / f"{self.name}.log").write_text(log)
        tail = "\n".join(log.splitlines()[-25:])
        assert run.returncode == 0 and "SCRIPT DONE" in run.stdout, \
            f"{self.name}: bench failed (exit {run.returncode}):\n{tail}"
        readings = Readings(run.stdout)
        for name, measured, limit in readings.targets:
            targets.append((self.name, name, measured, limit))
        problems = []
        for what, function in self.checks:
            try:
                problems += [f"{what}: {p}" for p in function(readings)]
            except KeyError as missing:
                problems.append(f"{what}: no reading {missing}")
        assert not problems, f"{self.name}: {len(problems)} mismatches:\n" + "\n".join(problems[:40])
        for name, measured, limit in readings.targets:
            assert measured <= limit, f"{self.name}: TARGET {name} {measured} over {limit}"
        return readings


class Readings:
    """The bench's printed readings by tag, and its measurements."""

    def __init__(self, text):
        self.values = {}
        self.targets = []
        self.held = {}
        self.pins = {}
        self.spans = {}
        self.gaps = {}
        self.events = []
        for line in text.splitlines():
            words = line.split()
            if not words:
                continue
            if words[0] == "READ":
                self.values[words[1]] = int(words[2], 16)
            elif words[0] == "TARGET":
                fields = dict(w.split("=") for w in words[2:])
                if fields.get("count") != "0":  # a count of 0: nothing was measured
                    self.targets.append((words[1], int(fields["measured"]), int(fields["limit"])))
            elif words[0] == "HELD":
                self.held[(words[1], int(words[2]))] = tuple(int(w) for w in words[3:6])
            elif words[0] == "PINS":
                self.pins[(words[1], int(words[2]))] = tuple(int(w, 16) for w in words[3:7])
            elif words[0] == "SPAN":
                fields = dict(w.split("=") for w in words[3:])
                self.spans[(words[1], int(words[2]))] = (int(fields["ops"]), int(fields["gaps"]))
                self.gaps[(words[1], int(words[2]))] = []
            elif words[0] == "GAP":
                self.gaps[(words[1], int(words[2]))].append((int(words[3]), int(words[4])))
            elif words[0] in ("STOP", "RESET", "RELEASE", "POLL"):
                self.events.append((words[0], dict(w.split("=") for w in words[1:] if "=" in w)))

    def __getitem__(self, tag):
        return self.values[tag]


def progress_problems(readings, n):
    """The n-th poll until DONE read at least three distinct progress values during the run."""
    polls = [e for kind, e in readings.events if kind == "POLL"]
    values = int(polls[n - 1]["progress_values"])
    return [] if values >= 3 else [f"{values} distinct progress readings during the run"]


def pin_gaps(cfg_name, rc, k):
    """Test ops of a run at SRAM k's pins and the idle gaps between them, as (ops before the
    gap, idle cycles), from the algorithm as specified ("Op issue"): per background, each
    element walks the counts 0..N-1 (down: N-1..0), N the largest enabled SRAM's word count, one
    op a cycle; counts at or past SRAM k's size leave its pins idle; a pause is 2^p idle cycles."""
    geoms = model.CONFIGS[cfg_name]["geoms"]
    span = max(geoms[j].words for j in model.enabled(cfg_name, rc))
    words = geoms[k].words
    segments = []  # (ops, idle cycles) in issue order
    for _ in model.backgrounds(cfg_name, rc):
        for el in model.run_elements(cfg_name, rc):
            if el.pause:
                segments.append((0, 1 << el.p))
                continue
            performed, skipped = (words * len(el.ops), 0), (0, (span - words) * len(el.ops))
            segments += [skipped, performed] if el.down else [performed, skipped]
    ops, idle, gaps = 0, 0, []
    for busy, quiet in segments:
        if busy:
            if ops and idle:
                gaps.append((ops, idle))
            ops, idle = ops + busy, 0
        idle += quiet
    return ops, gaps


def gap_problems(readings, tag, k, ops, gaps):
    got_ops, got_count = readings.spans[(tag, k)]
    got = readings.gaps[(tag, k)]
    problems = []
    if got_ops != ops:
        problems.append(f"{got_ops} test ops at the pins, expected {ops}")
    if got_count != len(gaps) or got != gaps:
        problems.append(f"gaps (ops before, idle cycles) {got[:8]} ({got_count}), expected {gaps[:8]} "
                        f"({len(gaps)})")
    return problems


def compare(expected, got, where):
    """Mismatches of the expected fields (lists of dicts compared element by element)."""
    problems = []
    for key, want in expected.items():
        have = got.get(key) if isinstance(got, dict) else None
        if isinstance(want, list):
            for i, item in enumerate(want):
                problems += compare(item, have[i], f"{where}.{key}[{i}]")
        elif have != want:
            problems.append(f"{where}.{key} = {have}, expected {want}")
    return problems


# ---------------------------------------------------------------- scenarios
def scenario_runs(bench, case):
    """One or more runs in a row, each checked whole."""
    for spec in case["runs"]:
        rc = run_config(bench.cfg, spec)
        if "held" in spec:
            bench.cmd("held", spec["held"])
        bench.run(rc, target=spec.get("target"), config=spec.get("config", True),
                  gaps=spec.get("pin_gaps", False))
        if spec.get("held_report"):
            tag = bench.tag("held")
            bench.cmd("held_report", tag)
            enabled = model.enabled(bench.cfg, rc)
            bench.check(f"held requests ({tag})", lambda r, t=tag, e=enabled: held_problems(r, t, e))


def held_problems(readings, tag, enabled):
    """Every enabled SRAM saw the held request for most of the run, the SRAM took it at most at
    the edge mbist_active fell (the bench checks which edge), and the collar was in test mode."""
    problems = []
    for k in enabled:
        cycles, reached, test_mode = readings.held[(tag, k)]
        if cycles < 100 or test_mode < 100 or reached > 1:
            problems.append(f"SRAM {k}: held {cycles} cycles, reached {reached}, test mode {test_mode}")
    return problems


def scenario_check_errors(bench, case):
    """Each CHECK error, with the first-match order: ERROR with the model's code, nothing run."""
    for spec in case["runs"]:
        rc = run_config(bench.cfg, spec)
        bench.run(rc, reload=False)
        error = model.check_config(bench.cfg, rc)
        bench.check(f"CHECK error of {spec}",
                    lambda r, e=error, want=spec["error"]: [] if e == want else
                    [f"the model gives error {e}, the case says {want}"])


def scenario_access(bench, case):
    """CHECK sees access flags: a short CONFIG scan (LOST_WRITE, carried to the clk side by the
    RUN bundle itself) and a TMS reset (TAP_RESET) both give ERROR ACCESS; the next applied CONFIG
    clears them."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    tag = bench.tag("short")
    bench.cmd("scan", tag, "CONFIG", bench.f["CFG_LEN"] - 3, f"{model.pack_config(bench.cfg, rc):x}")
    bench.status(dict(result=model.RES_DROPPED_SHORT), "STATUS after a short CONFIG scan")
    bench.access |= 1 << model.ACC_LOST_WRITE
    bench.run(rc, config=False, reload=False, run_capture=model.RES_DROPPED_SHORT)
    bench.run(rc)
    bench.cmd("tms_reset")
    bench.access |= 1 << model.ACC_TAP_RESET
    bench.run(rc, config=False, reload=False)
    bench.run(rc)


def stop_issue_cycle(cfg_name, rc, stop_at):
    """Issue cycle of a STOP aimed at a fraction of one element of one background."""
    stream = model.op_stream(cfg_name, rc)
    index = stop_at.get("bg", 0) * len(stream.elements) + stop_at["element"]
    start = stream.ends[index - 1] if index else 0
    return start + int((stream.ends[index] - start) * stop_at.get("fraction", 0.5))


def kept_items(result):
    return dict(counts=result.counts, first=result.first, log=result.log, total=result.total,
                log_level=result.log_level, log_ovf=result.log_ovf)


def stopped_result(bench, rc, reload, at):
    """What the log, counts and first fails hold after a STOP at issue cycle `at` (None: anywhere
    in the run) of the run after a reference run, from the model: the same at `at` -/+
    STOP_CLEAR, or the case's STOP point is not clear of fails and nothing can be expected."""
    reference = bench.expected(rc, reload)
    inits = [sram.rows() for sram in reference.srams]

    def at_limit(limit):
        return model.run_test(bench.cfg, rc, inits, bench.faults, reference.sense_latches,
                              repairs=bench.repairs, access=bench.access, issue_limit=limit)

    if at is None:
        low, high = 0, reference.issue_cycles
    else:
        low, high = max(0, at - STOP_CLEAR), min(at + STOP_CLEAR, reference.issue_cycles)
    early, late = at_limit(low), at_limit(high)
    assert kept_items(early) == kept_items(late), \
        f"{bench.name}: ops fail between issue cycles {low} and {high}, around the STOP"
    return late


def scenario_stop(bench, case):
    """STOP aimed at a state of a second run (a reference run measures it first), or at an issue
    cycle in it; then IDLE with ERROR ABORTED within the bound, the log, fail counts and first
    fails as the model holds them for the ops issued before the STOP, and a following run as the
    model says."""
    rc = run_config(bench.cfg, case["run"])
    state = ST[case["stop_state"]]
    bench.config(rc)
    reload = bool(any(bench.faults))
    if reload:
        bench.cmd("sram_load")
    at = stop_issue_cycle(bench.cfg, rc, case["stop_at"]) if "stop_at" in case else None
    bench.cmd("stop_in", state, issue_budget(bench.cfg, rc), -1 if at is None else at)
    bench.run_count += 2  # the reference run and the stopped one
    expect = case.get("reachable", True)

    def landed(readings):
        events = [e for kind, e in readings.events if kind == "STOP"]
        if len(events) != 1:
            return [f"{len(events)} STOP reports"]
        event = {k: int(v) for k, v in events[0].items()}
        if expect:
            if event["landed"] != state:
                return [f"STOP landed in state {event['landed']}, aimed at {state}: {event}"]
            if at is not None and abs(event["at"] - at) > STOP_AIM_SLACK:
                return [f"STOP landed {event['at']} cycles into state {state}, aimed at {at}: {event}"]
            # ABORT: a second STOP comes no sooner after the first than a STOP after RUN, and the
            # abort has reached IDLE long before, so STOP in ABORT is not reachable over the pins
            if event["earliest"] <= event["idle"]:
                return [f"a STOP could land in ABORT: {event}"]
            return []
        # unreachable over the pins: the visit ends before the earliest STOP can land
        if event["earliest"] <= event["offset"] + event["len"]:
            return [f"state {state} was reachable: {event}"]
        print(f"\n{bench.name}: STOP in state {state} not reachable over the pins: visit of "
              f"{event['len']} cycles at {event['offset']}, earliest STOP at {event['earliest']}")
        return []

    bench.check("STOP landing", landed)
    if expect:
        kept = stopped_result(bench, rc, reload, at)
        bench.status(dict(state=ST["IDLE"], verdict=model.VERDICT_ERROR, err_code=model.ERR_ABORTED,
                          access=0, run_count=bench.run_count & 0xFF, fails=kept.total,
                          log_level=kept.log_level, log_ovf=int(kept.log_ovf)), "STATUS after the abort")
        bench.expect_items(kept)
    # the SRAM models' latches moved in the two runs before: reload content, and expect the
    # next run from this state only where latches do not matter (no SOF)
    bench.latches = None
    bench.run(rc)


def scenario_stop_idle_done(bench, case):
    """STOP in IDLE and in DONE does nothing; CLEAR in DONE returns to IDLE with the verdict
    cleared and the DIAG items kept."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    bench.control(stop=True)
    bench.status(dict(state=ST["IDLE"], verdict=0, err_code=0, access=0), "STOP in IDLE")
    result = bench.run(rc, config=False)
    bench.control(stop=True)
    bench.cmd("wait", 50)
    bench.status(bench.done_status(result), "STOP in DONE")
    bench.control(clear=True)
    bench.cmd("wait", 50)
    cleared = bench.done_status(result)
    cleared.update(state=ST["IDLE"], verdict=0, err_code=0, mem=bench.mem_status())
    for key in ("fails", "log_level", "log_ovf", "progress"):
        cleared.pop(key)
    bench.status(cleared, "CLEAR in DONE")
    bench.expect_items(result)
    bench.run(rc, config=False)


def scenario_reset(bench, case):
    """rst_n low for reset_cycles edges in a state of a run (one is legal): the pulse as driven,
    outputs quiet a cycle after the first low edge (the bench checks, and reports mbist_active
    and the state after the release edge), STATUS and DIAG at their reset values, CONFIG 0 (RUN
    gives NO_MEMS), then a run as the model says."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    bench.cmd("sram_load")
    tag = bench.tag("run")
    bench.cmd("run", tag)
    cycles = case.get("reset_cycles", 3)
    bench.cmd("rst_in", ST[case["reset_state"]], case.get("reset_delay", 1), cycles,
              issue_budget(bench.cfg, rc))

    def released(readings):
        events = [e for kind, e in readings.events if kind == "RELEASE"]
        want = dict(edges=str(cycles), active="0", idle="1")
        if len(events) != 1 or any(events[0].get(key) != value for key, value in want.items()):
            return [f"rst_n pulse and the pins a cycle after it: {events}, expected {want}"]
        return []

    bench.check("rst_n pulse", released)
    bench.run_count = 0
    bench.cmd("wait", 20)
    bench.status(bench.reset_status(), "STATUS after rst_n")
    bench.expect_items(None, log_reads=2)
    zero = model.RunConfig(algo=0, mem_en=0)
    bench.run(zero, config=False, reload=False, items=False)
    bench.latches = None
    bench.run(rc)


def scenario_trst_shift(bench, case):
    """A CONFIG scan cut by TRST* in Shift-DR is not applied; the clk side sets TAP_RESET, so RUN
    gives ERROR ACCESS; a whole CONFIG then gives a run as the model says."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    other = run_config(bench.cfg, dict(case["run"], algo="mats_plus", mem_en=0))
    bench.cmd("trst_shift", "CONFIG", case.get("cut_bits", 5), f"{model.pack_config(bench.cfg, other):x}")
    bench.access |= 1 << model.ACC_TAP_RESET
    bench.status(dict(result=0, state=ST["IDLE"], access=bench.access), "STATUS after TRST*",
                 until=("access", bench.access))
    bench.run(rc, config=False, reload=False)
    bench.run(rc)


def scenario_tck_stop(bench, case):
    """TCK stops right after the Update-DR of RUN, before the acknowledge; the run completes
    meanwhile and is started once: after TCK resumes STATUS shows it done, run count 1."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    result = bench.expected(rc, False)
    stop_ns = issue_budget(bench.cfg, rc) * 20
    bench.cmd("tck_stop", stop_ns)
    bench.control(run=True)
    bench.run_count += 1
    bench.status(bench.done_status(result), "first STATUS after TCK resumed")
    bench.cmd("wait", 2000)
    bench.status(bench.done_status(result), "STATUS 2000 cycles later")
    bench.expect_items(result)


def scenario_run_ignored(bench, case):
    """RUN, and RUN again during the run: ignored with RUN_IGNORED, the run as the model says;
    a CONFIG during the run is refused (WRITE_BUSY) and changes nothing."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    result = bench.expected(rc, False)
    bench.control(run=True)
    bench.run_count += 1
    bench.cmd("wait", 200)
    bench.control(run=True)
    other = run_config(bench.cfg, dict(case["run"], mem_en=0))
    bench.write("CONFIG", model.pack_config(bench.cfg, other))
    bench.access |= (1 << model.ACC_RUN_IGNORED) | (1 << model.ACC_WRITE_BUSY)
    bench.wait_done(rc)
    bench.status()
    bench.status(bench.done_status(result), "STATUS after RUN in a run")
    bench.expect_items(result)


def scenario_write_busy(bench, case):
    """ALGO writes during a run are refused with WRITE_BUSY: an element written over one still to
    come (it would read the wrong data on the clean array) and a table CLEAR change nothing, so
    the run ends as the model says for the table as loaded."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    result = bench.expected(rc, False)
    bench.control(run=True)
    bench.run_count += 1
    bench.cmd("wait", case.get("write_delay", 100))
    wrong = user_element(case["wrong_element"])
    bench.write("ALGO", model.pack_algo(bench.cfg, model.ALGO_OP_WRITE, case["wrong_index"], False, wrong))
    bench.write("ALGO", model.pack_algo(bench.cfg, model.ALGO_OP_CLEAR))
    bench.access |= 1 << model.ACC_WRITE_BUSY
    bench.wait_done(rc)
    bench.status()
    bench.status(bench.done_status(result), "STATUS after ALGO writes in a run")
    bench.expect_items(result)


def scenario_bad_control(bench, case):
    """Two command bits in one CONTROL write are ignored with BAD_CONTROL, in IDLE, during a run
    and in DONE; APPLY sets BAD_APPLY wherever it comes (no solutions in TEST mode). The flags
    make CHECK refuse a run until a CONFIG clears them."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    bench.control(run=True, stop=True)
    bench.access |= 1 << model.ACC_BAD_CONTROL
    bench.cmd("wait", 50)
    bench.status(dict(state=ST["IDLE"], access=bench.access, run_count=0), "RUN+STOP in IDLE")
    bench.control(apply=True)
    bench.access |= 1 << model.ACC_BAD_APPLY
    bench.cmd("wait", 50)
    bench.status(dict(state=ST["IDLE"], access=bench.access, run_count=0), "APPLY in IDLE")
    bench.run(rc, config=False, reload=False)  # ERROR ACCESS
    bench.config(rc)
    result = bench.expected(rc, False)
    bench.control(run=True)
    bench.run_count += 1
    bench.cmd("wait", 200)
    bench.control(stop=True, clear=True)
    bench.control(apply=True)
    bench.access |= (1 << model.ACC_BAD_CONTROL) | (1 << model.ACC_BAD_APPLY)
    bench.wait_done(rc)
    bench.status()
    bench.status(bench.done_status(result), "STATUS after STOP+CLEAR and APPLY in a run")
    bench.control(apply=True)
    bench.control(run=True, clear=True)
    bench.cmd("wait", 50)
    bench.status(bench.done_status(result), "STATUS after APPLY and RUN+CLEAR in DONE")
    bench.expect_items(result)


def scenario_repair(bench, case):
    """REPAIR writes: a valid word is written whole (capture, unverified, repair pins), an invalid
    one writes nothing and sets BAD_REPAIR, one during a run is refused with WRITE_BUSY; a TEST
    run then uses the held repair (the model steers the same way)."""
    rc = run_config(bench.cfg, case["run"])
    bench.config(rc)
    for mem, rows, ios in case["valid"]:
        word = model.repair_word(bench.cfg, 1, [tuple(r) for r in rows], [tuple(i) for i in ios])
        assert model.repair_word_valid(bench.cfg, mem, word)
        bench.repairs[mem] = word
        bench.unverified[mem] = 1
        bench.repair(mem, 1, word, dict(result=0, echo=mem, word=word, unverified=1))
    tag = bench.tag("pins")
    bench.cmd("pins", tag)
    held = list(bench.repairs)
    bench.check("repair pins", lambda r: pin_problems(bench, r, tag, held))
    for mem, rows, ios, apply in case["invalid"]:
        word = model.repair_word(bench.cfg, apply, [tuple(r) for r in rows], [tuple(i) for i in ios])
        assert not model.repair_word_valid(bench.cfg, mem, word)
        bench.access |= 1 << model.ACC_BAD_REPAIR
        shown = mem if mem < bench.nm else None
        want = dict(result=0) if shown is None else dict(result=0, word=bench.repairs[mem],
                                                           unverified=bench.unverified[mem])
        bench.repair(mem, 1, word, want if shown is not None else None)
    bench.status(dict(access=bench.access, mem=bench.mem_status()), "STATUS after invalid REPAIR writes")
    bench.run(rc)
    # a REPAIR write during a run is refused
    busy_mem, rows, ios = case["busy"]
    word = model.repair_word(bench.cfg, 1, [tuple(r) for r in rows], [tuple(i) for i in ios])
    result = bench.expected(rc, True)
    bench.cmd("sram_load")
    bench.control(run=True)
    bench.run_count += 1
    bench.cmd("wait", 300)
    bench.repair(busy_mem, 1, word)
    bench.access |= 1 << model.ACC_WRITE_BUSY
    bench.wait_done(rc)
    bench.status()
    bench.status(bench.done_status(result), "STATUS after a REPAIR write in a run")
    bench.repair(busy_mem, 0, 0, dict(word=bench.repairs[busy_mem], unverified=bench.unverified[busy_mem]))
    # a warm reset keeps every repair register; the power-on reset clears them
    bench.cmd("rst", 3)
    bench.run_count = 0
    bench.access = 0
    for k in range(bench.nm):
        bench.repair(k, 0, 0, dict(result=0, echo=k, word=bench.repairs[k], unverified=bench.unverified[k]))
    tag = bench.tag("pins")
    bench.cmd("pins", tag)
    held = list(bench.repairs)
    bench.check("repair pins after rst_n", lambda r: pin_problems(bench, r, tag, held))
    bench.cmd("por", 3)
    bench.repairs = [0] * bench.nm
    bench.unverified = [0] * bench.nm
    for k in range(bench.nm):
        bench.repair(k, 0, 0, dict(result=0, echo=k, word=0, unverified=0))
    tag_por = bench.tag("pins")
    bench.cmd("pins", tag_por)
    bench.check("repair pins after por_n", lambda r: pin_problems(bench, r, tag_por, [0] * bench.nm))
    bench.status(bench.reset_status(), "STATUS after por_n")


def pin_problems(bench, readings, tag, repairs):
    """The repair port of each SRAM with spares drives the held register's slots."""
    problems = []
    for k in range(bench.nm):
        geom = bench.geoms[k]
        if not (geom.spare_rows or geom.spare_ios):
            continue
        fields = model.unpack_repair_word(bench.cfg, repairs[k])
        row_en = row = io_en = io = 0
        if fields["apply"]:
            for r in range(geom.spare_rows):
                en, value = fields["rows"][r]
                row_en |= en << r
                row |= (value if en else 0) << (r * geom.row_log2)
            for s in range(geom.spare_ios):
                en, value = fields["ios"][s]
                io_en |= en << s
                io |= (value if en else 0) << (s * model.clog2(geom.width))
        got = readings.pins[(tag, k)]
        if got != (row_en, row, io_en, io):
            problems.append(f"SRAM {k} repair pins {got}, expected {(row_en, row, io_en, io)}")
    return problems


def scenario_pop(bench, case):
    """POP in log mode first: a POP naming another record is ignored; the head's own POP removes
    it and the next record becomes item 0."""
    rc = run_config(bench.cfg, case["run"])
    result = bench.run(rc)
    log = result.log
    assert len(log) >= 3, "the POP case needs three logged records"
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), pop=True, pop_run=bench.run_count, pop_seq=1)
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), dict(valid=1, run=bench.run_count, **log[0]))
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), pop=True, pop_run=bench.run_count + 1, pop_seq=0)
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), dict(valid=1, run=bench.run_count, **log[0]))
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), pop=True, pop_run=bench.run_count, pop_seq=0)
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 0), dict(valid=1, run=bench.run_count, **log[1]))
    bench.diag(model.diag_index(DIAG_CLASS_LOG, 1), dict(valid=1, run=bench.run_count, **log[2]))
    bench.status(dict(log_level=result.log_level - 1), "log level after one POP")


def scenario_jtag(bench, case):
    """IDCODE after Test-Logic-Reset, BYPASS on 0x1F and on undefined codes, the IR capture."""
    tag = bench.tag("idcode")
    bench.cmd("write", tag, "IDCODE", "0")
    bench.check("IDCODE", lambda r: compare({"id": model.IDCODE}, {"id": r[tag] & 0xFFFFFFFF}, tag))
    for code in case["bypass_codes"]:
        irtag = bench.tag("ir")
        bench.cmd("ir", irtag, f"{code:x}")
        bench.check(f"IR capture ({irtag})", lambda r, t=irtag: compare({"ir": IR_CAPTURE}, {"ir": r[t]}, t))
        drtag = bench.tag("bypass")
        bench.cmd("dr", drtag, 8, "ff")
        # one bypass flop: the eight ones come out delayed by one, after its captured 0
        bench.check(f"BYPASS on IR 0x{code:02x}",
                    lambda r, t=drtag: compare({"bits": 0xFE}, {"bits": r[t] & 0xFF}, t))
    bench.cmd("tms_reset")
    bench.status(dict(result=0, state=ST["IDLE"], access=bench.access), "STATUS after the IR walk")


SCENARIOS = {"runs": scenario_runs, "check_errors": scenario_check_errors, "access": scenario_access,
             "stop": scenario_stop, "stop_idle_done": scenario_stop_idle_done, "reset": scenario_reset,
             "trst_shift": scenario_trst_shift, "tck_stop": scenario_tck_stop,
             "run_ignored": scenario_run_ignored, "write_busy": scenario_write_busy,
             "bad_control": scenario_bad_control,
             "repair": scenario_repair, "pop": scenario_pop, "jtag": scenario_jtag}


def parse_faults(case):
    faults = {}
    for k, lines in case.get("faults", {}).items():
        faults[int(k)] = [model.Fault(*line) for line in lines]
    return faults


def build_case(name, case, tmp_path):
    bench = Bench(case["config"], name, tmp_path)
    if "tck_half" in case:
        bench.cmd("tck_half", case["tck_half"])
    bench.cmd("jitter", case.get("jitter", DEFAULT_JITTER_NS))
    bench.cmd("traffic", case.get("traffic", "random"))
    bench.cmd("held", case.get("held", "write"))
    faults = parse_faults(case)
    init = case.get("init")
    inits = None
    if init is not None:
        inits = [init.get(str(k)) if isinstance(init, dict) else init for k in range(bench.nm)]
    if faults or inits:
        bench.srams(inits, [faults.get(k, []) for k in range(bench.nm)])
    SCENARIOS[case.get("scenario", "runs")](bench, case)
    return bench


@pytest.mark.parametrize("case_path", CASES, ids=[p.stem for p in CASES])
def test_case(case_path, tmp_path):
    case = json.loads(case_path.read_text())
    bench = build_case(case_path.stem, case, tmp_path)
    bench.simulate(seed=case.get("seed", 1))


# ---------------------------------------------------------------- one fault of each class
# Every class of "Fault models" on every SRAM, in one run per class and configuration (a fault in
# each SRAM, so each SRAM's first fail is its own), with an algorithm that the model says detects
# it; the content is random, so nothing here depends on a convenient initial state.
CLASS_ALGO = {"DRDF": "march_ss", "WDF": "march_ss", "SOF": "march_lr", "CFST": "march_ss",
              "DRF": "retention"}


def place_fault(cls, geom, rng, k):
    """A fault of class cls at a random place away from the first and last address (the sense
    latch there would depend on reads before the run)."""
    def cell():
        row = rng.randrange(1, geom.rows - 1)
        io = rng.randrange(geom.width)
        return row, io * geom.mux + rng.randrange(geom.mux)

    if cls in ("SA", "TF"):
        row, bl = cell()
        return model.Fault(cls, row, bl, value=rng.randrange(2))
    if cls in ("WDF", "RDF", "DRDF", "IRF", "SOF"):
        row, bl = cell()
        return model.Fault(cls, row, bl)
    if cls == "DRF":
        row, bl = cell()
        # retention pause 2^p with p = ceil(log2 N): every r0 is at least N + 2^p after its w0
        return model.Fault(cls, row, bl, value=1, param=geom.words + (1 << model.clog2(geom.words)) // 2)
    if cls in ("CFIN", "CFID", "CFST"):
        arow, abl = cell()
        if k % 2:  # the victim in the aggressor's word
            vrow, vbl = arow, (abl + geom.mux) % (geom.width * geom.mux)
        else:
            vrow, vbl = cell()
            while (vrow, vbl % geom.mux) == (arow, abl % geom.mux):
                vrow, vbl = cell()
        value = rng.randrange(2) if cls == "CFIN" else rng.randrange(4)
        return model.Fault(cls, arow, abl, vrow, vbl, value)
    if cls in ("AF_NONE", "AF_OTHER", "AF_MULTI"):
        addr = rng.randrange(1, geom.words - 1)
        other = rng.randrange(1, geom.words - 1)
        while other == addr:
            other = rng.randrange(1, geom.words - 1)
        return model.Fault(cls, addr, other if cls != "AF_NONE" else 0)
    if cls == "ROW":
        return model.Fault(cls, rng.randrange(geom.rows), value=rng.randrange(2))
    if cls == "IO":
        return model.Fault(cls, rng.randrange(geom.width), value=rng.randrange(2))
    raise ValueError(cls)


def fault_class_case(cfg_name, cls):
    """One fault of the class in each SRAM, placed where the model says the run detects it in
    every SRAM (drawn again from the same seed until it does)."""
    rng = random.Random(f"{RANDOM_SEED}-{cfg_name}-{cls}")
    c = model.CONFIGS[cfg_name]
    spec = {"algo": CLASS_ALGO.get(cls, "march_c")}
    if cls == "DRF":
        spec["pause"] = model.clog2(max(g.words for g in c["geoms"]))
    rc = run_config(cfg_name, spec)
    seed = rng.randrange(1000)
    inits = [model.random_init(g, seed + 101 * k) for k, g in enumerate(c["geoms"])]
    faults = {}
    for k, geom in enumerate(c["geoms"]):
        for _ in range(50):
            fault = place_fault(cls, geom, rng, k)
            alone = [[fault] if j == k else [] for j in range(c["num_mems"])]
            if model.run_test(cfg_name, rc, inits, alone).failed[k]:
                break
        else:
            raise AssertionError(f"no {cls} placement in SRAM {k} that {spec['algo']} detects")
        faults[str(k)] = [list(fault.__dict__.values())]
    return {"config": cfg_name, "traffic": "idle", "init": f"random:{seed}", "faults": faults,
            "runs": [spec]}


FAULT_CASES = [(f"{cfg}_fault_{cls.lower()}", cfg, cls) for cfg in ("pad", "mcu")
               for cls in model.FAULT_CLASSES]


@pytest.mark.parametrize("name,cfg_name,cls", FAULT_CASES, ids=[n for n, _, _ in FAULT_CASES])
def test_fault_class(name, cfg_name, cls, tmp_path):
    case = fault_class_case(cfg_name, cls)
    bench = build_case(name, case, tmp_path)
    assert all(bench.last.failed), f"{name}: the model says {case['runs'][0]['algo']} misses a fault"
    bench.simulate(seed=2)


# ---------------------------------------------------------------- random runs on fixed seeds
RANDOM_CASES = 18
# The first ten draws keep their options; the later ones add SRAMs 0 and 1 (one background) and
# the retention and stuck-open classes.
FIRST_RANDOM_CASES = 10


def random_case(index, rng):
    """Random algorithm (user tables included), SRAM subset, background, order and faults, on
    random content, run twice (sense latches carried over); mcu runs keep the op count down."""
    cfg_name = ("pad", "mcu")[index % 2]
    c = model.CONFIGS[cfg_name]
    geoms = c["geoms"]
    later = index >= FIRST_RANDOM_CASES
    if cfg_name == "mcu":
        choices = [0b0100, 0b1000, 0b1100]
        mem_en = rng.choice(choices + [0b0001, 0b0010, 0b0111, 0b1111] if later else choices)
    else:
        mem_en = 1
    big = max(geoms[k].words for k in range(c["num_mems"]) if mem_en >> k & 1) > 1024
    algo = rng.choice(list(ALGOS))
    spec = {"algo": algo, "mem_en": mem_en, "row_fast": rng.random() < 0.5}
    wmax = max(geoms[k].width for k in range(c["num_mems"]) if mem_en >> k & 1)
    if rng.random() < 0.3 and not big:
        spec["bg_set"] = True
    else:
        spec["bg"] = rng.choice(list(range(model.clog2(wmax) + 1)) + [model.BG_CHECKER])
    if algo == "retention":
        spec["pause"] = rng.randrange(0, 5)
    if algo == "user":
        user = [rng.choice(["w0", "w1"])]
        for _ in range(rng.randrange(1, c["user_elements"] // (2 if big else 1))):
            if rng.random() < 0.15:
                user.append(f"pause:{rng.randrange(0, 4)}")
            else:
                ops = ",".join(rng.choice(["r0", "r1", "w0", "w1"]) for _ in range(rng.randrange(1, 9)))
                user.append(f"{rng.choice(['up', 'down'])}:{ops}")
        spec["user"] = user
    excluded = () if later else ("DRF", "SOF")
    faults = {}
    for k in range(c["num_mems"]):
        if mem_en >> k & 1:
            classes = rng.sample(model.FAULT_CLASSES, rng.randrange(0, 3))
            faults[str(k)] = [list(place_fault(cls, geoms[k], rng, k).__dict__.values())
                              for cls in classes if cls not in excluded]
    return {"config": cfg_name, "traffic": "idle", "init": f"random:{rng.randrange(1000)}",
            "faults": faults, "jitter": 3, "runs": [spec, dict(spec, config=False)]}


def random_cases():
    rng = random.Random(RANDOM_SEED)
    return [(f"random{i}", random_case(i, rng)) for i in range(RANDOM_CASES)]


@pytest.mark.parametrize("name,case", random_cases(), ids=[n for n, _ in random_cases()])
def test_random(name, case, tmp_path):
    bench = build_case(name, case, tmp_path)
    bench.simulate(seed=3 + int(re.sub(r"\D", "", name)))


# Four-state runs in Icarus: the pin checks and the readings with X and Z in play.
FOUR_STATE_CASES = ["pad_algorithms", "pad_reset_test", "pad_row_fast_bg_set", "pad_repair"]


@pytest.mark.parametrize("name", FOUR_STATE_CASES)
def test_four_state(name, tmp_path):
    case = json.loads((CASE_DIR / f"{name}.json").read_text())
    bench = build_case(name, case, tmp_path)
    bench.simulate(four_state=True)


def test_cases_present():
    assert CASES, f"no MBIST top-level cases in {CASE_DIR}"


def test_targets():
    """Worst measured value of each target over the cases that ran, written to the build folder."""
    if not targets:
        pytest.fail("no MBIST top-level case ran, so no target was measured")
    worst = {}
    for case, name, measured, limit in targets:
        if name not in worst or measured > worst[name][0]:
            worst[name] = (measured, limit, case)
    report = [f"TARGET {t} measured={m} limit={b} ({case})" for t, (m, b, case) in sorted(worst.items())]
    (BUILD / "mbist_top_targets.txt").write_text("\n".join(report) + "\n")
    print("\n" + "\n".join(report))
    missing = {"control_latency", "march_c_one_bg", "march_c_bg_set", "abort_to_idle"} - set(worst)
    assert not missing, f"targets not measured: {sorted(missing)}"
    assert all(m <= b for m, b, _ in worst.values())
