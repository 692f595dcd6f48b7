"""Top-level tests: each JSON case in dv/tests/cases/lbist/top, and random configurations drawn
from a fixed seed, run tb_alb_top on Verilator with the expected STATUS, signatures and pulse
counts computed by the model (or, for fixture cases, by the kyupy model of the fixture)."""

import hashlib
import json
import os
import random
import subprocess
import sys
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
import alb_model as model  # noqa: E402

CASE_DIR = REPO / "dv" / "tests" / "cases" / "lbist" / "top"
CASES = sorted(CASE_DIR.glob("*.json"))
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
SIM_SEED = 7  # fixed +verilator+seed: random initial state, same on every run
SIM_TIMEOUT_S = 300
RANDOM_SEED = 20240611
RANDOM_CASES = 13
# The first six random cases were drawn when mcu had 16 mask entries and all chains were equal:
# they keep that mask-count bound so their draws stay; the later ones add unequal chains.
FIRST_RANDOM_CASES = 6
FIRST_MASK_DRAW = {"mcu": 16, "pad": 4}

# Case keys passed to the bench unchanged: the scenario and its timing parameters.
SCENARIO_KEYS = ("scenario", "stop_occurrence", "reset_delay", "reset_cycles", "tck_half_ns",
                 "tck_stop_ns", "walk_len", "walk_seed", "cut_bits", "tms_reset",
                 "min_progress_values", "busy_chain", "busy_len", "reset_ckpt_data",
                 "stop_offset", "stop_progress", "stop_unload_gap")
STATE_CODES = {name[3:]: value for name, value in vars(model).items() if name.startswith("ST_")}

targets = []  # (case, name, measured, bound) from every bench run


def as_int(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def fixture_cache_key(*parts):
    """Signatures of a fixture run are cached in the build folder, keyed by the model, the
    fixture sources and the run's parameters."""
    digest = hashlib.sha256()
    model_dir = REPO / "dv" / "lbist" / "model"
    fixture_dir = REPO / "dv" / "lbist" / "fixture"
    sources = [model_dir / "alb_fixture.py", model_dir / "alb_model.py",
               REPO / "rtl" / "lbist" / "alb_ps_taps.vh"]
    sources += sorted(fixture_dir.glob("alb_fx_*.v"))
    sources.append(fixture_dir / "netlist.ys")
    for path in sources:
        digest.update(path.read_bytes())
    digest.update(repr(parts).encode())
    return digest.hexdigest()[:24]


def fixture_signatures(config, patterns, seed, poly, klog, masks):
    key = fixture_cache_key(config, patterns, seed, poly, klog, tuple(masks))
    cache = BUILD / "fixture_sigs" / f"{key}.json"
    if cache.is_file():
        data = json.loads(cache.read_text())
        return model.Signatures(final=data["final"], checkpoints=data["checkpoints"])
    import alb_fixture  # kyupy takes seconds to import
    sigs = alb_fixture.fixture_signatures(config, patterns, seed, poly, klog, masks)
    cache.parent.mkdir(parents=True, exist_ok=True)
    cache.write_text(json.dumps({"final": int(sigs.final),
                                 "checkpoints": [int(s) for s in sigs.checkpoints]}))
    return sigs


def expected_lines(name, case):
    """Case-file lines for the bench: configuration, writes to make, expected outcome."""
    cfg = model.CONFIGS[case["config"]]
    scenario = case.get("scenario", "run")
    patterns = as_int(case["patterns"])
    seed = as_int(case["seed"])
    poly = as_int(case.get("poly", model.DEFAULT_POLY[cfg.prpg_w]))
    chain_len = as_int(case["chain_len"])
    div = as_int(case.get("div", 0))
    klog = as_int(case["klog"])
    settle = as_int(case.get("settle", 3))
    cells = as_int(case.get("cells", chain_len))
    chain_cells = {int(c): as_int(n) for c, n in case.get("chain_cells", {}).items()}
    chain_lens = {int(c): as_int(n) for c, n in case.get("chain_lens", {}).items()}
    masks = [tuple(as_int(v) for v in m) for m in case.get("masks", [])]
    expect = case.get("expect", {})
    corrupt = case.get("corrupt", {})
    digits = cfg.misr_w // 4

    lines = [f"name {name}", f"patterns {patterns}", f"seed {seed:x}", f"poly {poly:x}",
             f"chain_len {chain_len}", f"div {div}", f"klog {klog}", f"settle {settle}",
             f"cells {cells}"]
    lines += [f"chain_cells {c} {n}" for c, n in sorted(chain_cells.items())]
    lines += [f"chain_len_entry {c} {n}" for c, n in sorted(chain_lens.items())]
    lines += [f"mask {c} {first} {last}" for c, first, last in masks]
    lines += [f"{key} {as_int(case[key]) if key != 'scenario' else case[key]}"
              for key in SCENARIO_KEYS if key in case]
    if "stop_state" in case:
        lines.append(f"stop_state {STATE_CODES[case['stop_state']]}")

    # access flags set when RUN is written, and as STATUS shows them at the end
    access = (1 << model.ACC_MASK_FULL) if len(masks) > cfg.mask_entries else 0
    if scenario in ("mask_short", "chainlen_short"):
        access |= 1 << (model.ACC_TAP_RESET if case.get("tms_reset") else model.ACC_LOST_WRITE)
    final_access = access
    if scenario == "noisy_tms":
        final_access |= 1 << model.ACC_TAP_RESET  # the TMS reset after the walk, during the run
    if scenario == "chainlen_busy":
        final_access |= 1 << model.ACC_WRITE_BUSY  # the CHAINLEN write during the run

    stored_masks = masks[:cfg.mask_entries]
    flush_shifts = model.flush_shifts(cfg)
    outcome = dict(state=model.ST_DONE, err_code=0, err_chain=0, err_phase=0, fail_final=0,
                   fail_ckpt=0, win_first=0, win_last=0, access=final_access, progress=0,
                   final_valid=0, shift_pulses=0, capture_pulses=0, active=0)

    err = model.check_config(cfg, patterns, seed, poly, chain_len, klog, access,
                             chain_lens=chain_lens or None)
    if err == model.ERR_BAD_CHAIN_LEN:
        outcome["err_chain"] = model.check_chain(cfg, chain_len, chain_lens)
    flush = []
    cells_of = {c: chain_cells.get(c, cells) for c in range(cfg.num_chains)}
    if not err:
        models = [{"len": cells_of[c]} for c in range(cfg.num_chains)]
        if "stuck" in case:
            chain, value, cell = case["stuck"]
            models[chain].update(stuck=value, stuck_cell=cell)
        flush = model.flush_codes(cfg, chain_len, models, chain_lens=chain_lens or None)
        bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
        if bad:
            err = bad[0][1]
            outcome.update(err_chain=bad[0][0], err_phase=model.ERR_PHASE_PRE, active=1,
                           shift_pulses=flush_shifts)

    flip = 1 | (1 << (cfg.misr_w - 1))  # a deliberately wrong expectation: top and bottom bits
    if err:
        # EXPECT writes are still made, from any signature: the run never compares
        loaded_ckpts = {j: j + 1 for j in expect.get("ckpts", [])}
        loaded_final = 1 if expect.get("final") else None
        outcome.update(verdict=model.VERDICT_ERROR, err_code=err)
        sigs = None
    else:
        if case.get("fixture"):
            sigs = fixture_signatures(case["config"], patterns, seed, poly, klog, stored_masks)
        else:
            unequal = {c: n for c, n in cells_of.items() if n != chain_len}
            sigs = model.run_behavioural(cfg, patterns, seed, poly, chain_len, klog, stored_masks,
                                         chain_cells=unequal or None)
        wanted = expect.get("ckpts", [])
        if wanted == "all":
            wanted = range(len(sigs.checkpoints))
        # a checkpoint the run never reaches gets an arbitrary expectation: it is never compared
        loaded_ckpts = {j: sigs.checkpoints[j] if j < len(sigs.checkpoints) else j + 1
                        for j in wanted}
        loaded_final = sigs.final if expect.get("final") else None
        if "ckpt" in corrupt:
            loaded_ckpts[corrupt["ckpt"]] ^= flip
        if corrupt.get("final"):
            loaded_final ^= flip
        outcome.update(model.expected_status(cfg, patterns, klog, sigs, loaded_ckpts,
                                             loaded_final))
        outcome.update(progress=patterns, final_valid=1, active=1,
                       shift_pulses=2 * flush_shifts + (patterns + 1) * chain_len,
                       capture_pulses=2 * patterns)
        if scenario == "stop":
            # STATUS of the aborted run for each point the STOP may reach: checkpoints 0 .. c - 1
            # decided, and the final too once all are; the bench picks by where the STOP landed
            reached = patterns >> klog
            alternatives = [(c, False) for c in range(reached + 1)] + [(reached, True)]
            for decided, final_decided in alternatives:
                st = model.aborted_status(cfg, patterns, klog, sigs, loaded_ckpts, loaded_final,
                                          decided, final_decided)
                lines.append(f"exp_abort {decided} {int(final_decided)} {st['verdict']} "
                             f"{st['fail_final']} {st['fail_ckpt']} {st['win_first']} "
                             f"{st['win_last']}")
        if scenario == "run_again":
            # the second run: final expectation changed to a wrong value
            second = model.expected_status(cfg, patterns, klog, sigs, loaded_ckpts,
                                           sigs.final ^ flip)
            lines.append(f"expect2_final {sigs.final ^ flip:0{digits}x}")
            lines += [f"exp2_{key} {second[key]}"
                      for key in ("verdict", "fail_final", "fail_ckpt", "win_first", "win_last")]

    lines += [f"expect_ckpt {j} {sig:0{digits}x}" for j, sig in sorted(loaded_ckpts.items())]
    if loaded_final is not None:
        lines.append(f"expect_final {loaded_final:0{digits}x}")
    lines += [f"exp_{key} {value}" for key, value in outcome.items()]
    if sigs is not None:
        lines.append(f"exp_final_sig {sigs.final:0{digits}x}")
        lines += [f"exp_ckpt {j} {sig:0{digits}x}" for j, sig in enumerate(sigs.checkpoints)]
    lines += [f"exp_chain {c} {length} {code}" for c, (code, length) in enumerate(flush)]
    return lines


def random_case(index, rng):
    """One random configuration: chain length, N, divider, settle, k, masks, expectations."""
    config = ("mcu", "pad")[index % 2]
    cfg = model.CONFIGS[config]
    if config == "mcu":
        chain_len = rng.choice([rng.randint(1, 24), rng.randint(25, 160), cfg.max_chain_len])
    else:
        chain_len = rng.randint(1, cfg.max_chain_len)
    patterns = rng.randint(1, 24 if chain_len > 200 else 300)
    # k from the Tcl layer's rule, sometimes one short of it (then BAD_CKPT) or longer
    klog = max(0, model.default_klog(cfg, patterns) + rng.choice([-1, 0, 0, 1, 2]))
    masks = []
    mask_draw = FIRST_MASK_DRAW[config] if index < FIRST_RANDOM_CASES else cfg.mask_entries
    for _ in range(rng.randint(0, mask_draw)):
        first = rng.randint(0, patterns)
        masks.append([rng.randrange(cfg.num_chains), first, rng.randint(first, patterns + 4)])
    stored = min(patterns >> klog, cfg.ckpt_depth)  # EXPECT indexes CKPT_DEPTH entries
    ckpts = sorted(rng.sample(range(stored), min(stored, rng.randint(0, 4))))
    case = {"config": config, "patterns": patterns, "seed": hex(rng.getrandbits(cfg.prpg_w) | 1),
            "chain_len": chain_len, "div": rng.randint(0, 3), "klog": klog,
            "settle": rng.randint(0, 3), "masks": masks,
            "expect": {"final": rng.random() < 0.8, "ckpts": ckpts}}
    if rng.random() < 0.3:
        case["poly"] = hex(rng.getrandbits(cfg.prpg_w) | 1)  # c0 = 1: a legal user polynomial
    if ckpts and rng.random() < 0.4:
        case["corrupt"] = {"ckpt": rng.choice(ckpts)}
    if index >= FIRST_RANDOM_CASES:
        # chains shorter than L, each with its matching CHAINLEN entry (0 or L for a full chain)
        cells, lens = {}, {}
        for c in sorted(rng.sample(range(cfg.num_chains), rng.randint(1, cfg.num_chains))):
            n = rng.randint(1, chain_len)
            cells[str(c)] = n
            lens[str(c)] = n if n < chain_len else rng.choice([0, chain_len])
        case.update(chain_cells=cells, chain_lens=lens)
    return case


def random_cases():
    rng = random.Random(RANDOM_SEED)
    return [(f"random{i}", random_case(i, rng)) for i in range(RANDOM_CASES)]


def binary_for(case):
    return BUILD / f"top_{case['config']}" / "Vtb_alb_top"


def run_case(name, case, tmp_path):
    case_file = tmp_path / f"{name}.case"
    case_file.write_text("\n".join(expected_lines(name, case)) + "\n")
    binary = binary_for(case)
    assert binary.is_file(), f"simulator {binary} not built"
    plusargs = ["+fixture"] if case.get("fixture") else []  # the multiplier behind the chains
    if "stuck" in case:  # a chain-model cell stuck from the start
        chain, value, cell = case["stuck"]
        plusargs += [f"+chain{chain}_stuck={value}", f"+chain{chain}_stuck_cell={cell}"]
    run = subprocess.run(
        [str(binary), f"+case={case_file}", "+verilator+rand+reset+2",
         f"+verilator+seed+{SIM_SEED}"] + plusargs,
        cwd=tmp_path, capture_output=True, text=True, timeout=SIM_TIMEOUT_S)
    log = run.stdout + run.stderr
    (tmp_path / f"{name}.log").write_text(log)
    lines = [line.strip() for line in run.stdout.splitlines()]
    passed = f"TEST PASSED {name}" in lines
    assert run.returncode == 0 and passed, \
        f"{name} failed (exit {run.returncode}):\n" + "\n".join(log.splitlines()[-30:])
    print(f"\n{name}: " + "\n".join(log.splitlines()[-12:]))  # shown with pytest -s (make demo)
    for line in lines:
        if line.startswith("TARGET "):
            _, target, measured, bound = line.split()
            targets.append((name, target, int(measured), int(bound)))
            assert int(measured) <= int(bound), f"{name}: {line} misses its bound"


@pytest.mark.parametrize("case_path", CASES, ids=[p.stem for p in CASES])
def test_top(case_path, tmp_path):
    run_case(case_path.stem, json.loads(case_path.read_text()), tmp_path)


@pytest.mark.parametrize("name,case", random_cases(), ids=[n for n, _ in random_cases()])
def test_random(name, case, tmp_path):
    run_case(name, case, tmp_path)


def test_cases_present():
    assert CASES, f"no top-level cases in {CASE_DIR}"


def test_targets():
    """Worst measured value of each target over the cases that ran, written to the build folder."""
    if not targets:
        pytest.skip("no top-level case ran")
    worst = {}
    for case, target, measured, bound in targets:
        if target not in worst or measured > worst[target][0]:
            worst[target] = (measured, bound, case)
    report = [f"TARGET {t} {m} {b} ({case})" for t, (m, b, case) in sorted(worst.items())]
    (BUILD / "top_targets.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    assert all(m <= b for m, b, _ in worst.values())
