"""Chain tests: scan-path defects, chains that break mid-run, X sources and response errors, each
JSON case in dv/tests/cases/lbist/chain run on tb_alb_top with chain-model plusargs. Expected
values come from the model; defects the model has no run for are modelled here from the same
rules."""

import json
import shutil
import subprocess

import numpy as np
import pytest

from test_top import BUILD, REPO, SIM_SEED, SIM_TIMEOUT_S, as_int, binary_for, expected_lines, model

CASE_DIR = REPO / "dv" / "tests" / "cases" / "lbist" / "chain"
CASES = sorted(CASE_DIR.glob("*.json"))
VERDICTS = {"NONE": model.VERDICT_NONE, "PASS": model.VERDICT_PASS,
            "FAIL": model.VERDICT_FAIL, "ERROR": model.VERDICT_ERROR}
ICARUS_TOPS = {"mcu": "rtl/lbist/alb_lbist_mcu.v", "pad": "rtl/lbist/alb_lbist_pad.v"}
FIXTURE_SOURCES = [f"dv/lbist/fixture/alb_fx_{name}.v" for name in ("scan_cell", "mul", "top")]


# ---------------------------------------------------------------- chain defects


def x_sources(case):
    """X sources of a case: "x" is one {chain, first, last, seeds} or a list of {chain, first,
    last} with the seeds in "x_seeds"."""
    xsrc = case.get("x")
    if not xsrc:
        return [], [1]
    if isinstance(xsrc, dict):
        return [xsrc], xsrc.get("seeds", [1])
    return xsrc, case.get("x_seeds", [1])


def chain_cells(case, cfg):
    cells = as_int(case.get("cells", case["chain_len"]))
    lengths = {int(c): as_int(n) for c, n in case.get("chain_cells", {}).items()}
    return [lengths.get(c, cells) for c in range(cfg.num_chains)]


def flush_models(case, cfg, phase):
    """Chain models for model.simulate_flush in the pre or post flush."""
    models = [{"len": n} for n in chain_cells(case, cfg)]
    defect = case.get("defect")
    if defect:
        chain = models[defect["chain"]]
        if "stuck" in defect and (phase == "post" or "break_pattern" not in defect):
            chain.update(stuck=defect["stuck"], stuck_cell=defect.get("stuck_cell", 0))
        if "invert_cell" in defect:
            chain["invert_cell"] = defect["invert_cell"]
        if "bridge" in defect:
            other, cell, kind = defect["bridge"]
            chain["bridge"] = (other, cell, kind)
        if "steal" in defect:
            chain["steal"] = tuple(defect["steal"])
    return models


def defect_plusargs(case):
    args = []
    defect = case.get("defect")
    if defect:
        c = defect["chain"]
        if "stuck" in defect:
            args += [f"+chain{c}_stuck={defect['stuck']}",
                     f"+chain{c}_stuck_cell={defect.get('stuck_cell', 0)}"]
        if "break_pattern" in defect:
            args.append(f"+chain{c}_break_pattern={defect['break_pattern']}")
        if "invert_cell" in defect:
            args.append(f"+chain{c}_invert_cell={defect['invert_cell']}")
        if "bridge" in defect:
            other, cell, kind = defect["bridge"]
            for a, b in ((c, other), (other, c)):  # the short acts on both chains
                args += [f"+chain{a}_bridge={b}", f"+chain{a}_bridge_cell={cell}",
                         f"+chain{a}_bridge_kind={kind}"]
        if "steal" in defect:
            other, cell = defect["steal"]
            args += [f"+chain{c}_steal={other}:{cell}", f"+chain{other}_donor={cell}"]
    flip = case.get("flip")
    if flip:
        args += [f"+chain{flip['chain']}_flip_pattern={flip['pattern']}",
                 f"+chain{flip['chain']}_flip_cell={flip['cell']}"]
    for xsrc in x_sources(case)[0]:
        args += [f"+chain{xsrc['chain']}_x_first={xsrc['first']}",
                 f"+chain{xsrc['chain']}_x_last={xsrc['last']}"]
    return args


def broken_unloads(cfg, loads, responses, chain, stuck, cell, pattern):
    """Unloads of a chain whose cell output sticks after the capture of `pattern`: the stuck
    cell and every cell before it unload the stuck value; later loads pass through it."""
    out = responses.copy()
    out[pattern, chain, :cell + 1] = stuck
    for p in range(pattern + 1, responses.shape[0]):
        state = loads[p, chain].copy()
        state[cell:] = stuck  # loaded through the stuck cell
        for _ in range(2):  # launch, capture
            state = model._chain_f(state, chain)
            state[cell] = stuck
        state[:cell] = stuck
        out[p, chain] = state
    return out


def xorshift32(state):
    state ^= (state << 13) & 0xFFFFFFFF
    state ^= state >> 17
    state ^= (state << 5) & 0xFFFFFFFF
    return state


def x_stream_unloads(unloads, chain, first, last, x_seed):
    """The chain model's two-state X source: one xorshift32 step per unload shift of the
    window, bit 0 leaves the chain (cell L-1 first)."""
    out = unloads.copy()
    state = (x_seed ^ (0x9E3779B9 * (chain + 1))) & 0xFFFFFFFF or 1
    length = unloads.shape[2]
    for p in range(first, min(last, unloads.shape[0] - 1) + 1):
        for k in range(length):
            state = xorshift32(state)
            out[p, chain, length - 1 - k] = state & 1
    return out


def compact_four_state(cfg, unloads, unknown, klog, masks):
    """Bit-serial MISR in four-state terms (IEEE 1364 & and ^, X & 0 = 0): [(value, x_bits)]
    per checkpoint and the final. unknown [N, C]: that chain's unload of pattern p is X."""
    n_patterns, num_chains, length = unloads.shape
    width = cfg.misr_w
    full = (1 << width) - 1
    poly = model.MISR_POLY[width]
    masked = model.mask_matrix(n_patterns, num_chains, masks)
    value = xbits = 0
    checkpoints = []
    for p in range(n_patterns):
        for j in range(length):
            in_value = in_x = 0
            for c in range(num_chains):
                if masked[p, c]:
                    continue
                if unknown[p, c]:
                    in_x |= 1 << (c % width)
                elif unloads[p, c, length - 1 - j]:
                    in_value ^= 1 << (c % width)
            top_x = (xbits >> (width - 1)) & 1
            top = (value >> (width - 1)) & 1
            xbits = ((xbits << 1) & full) | (poly if top_x else 0) | in_x
            value = (((value << 1) & full) ^ (poly if top and not top_x else 0) ^ in_value) & ~xbits
        if (p + 1) % (1 << klog) == 0:
            checkpoints.append((value, xbits))
    return checkpoints, (value, xbits)


def read_back(value, xbits, digits):
    """The known bits of a signature, 0 where X; the X bits go to the bench on their own line."""
    return f"{value & ~xbits:0{digits}x}"


# ---------------------------------------------------------------- expected outcome


def case_lines(name, case, x_seed=1, four_state=False):
    """Case-file lines: the configuration and EXPECT writes of test_top, then this runner's
    expected outcome with the chain defects. Returns the lines and the expected STATUS."""
    cfg = model.CONFIGS[case["config"]]
    base = [line for line in expected_lines(name, case) if not line.startswith("exp_")]
    patterns = as_int(case["patterns"])
    seed = as_int(case["seed"])
    poly = as_int(case.get("poly", model.DEFAULT_POLY[cfg.prpg_w]))
    chain_len = as_int(case["chain_len"])
    klog = as_int(case["klog"])
    masks = [tuple(as_int(v) for v in m) for m in case.get("masks", [])][:cfg.mask_entries]
    loaded_ckpts = {int(line.split()[1]): int(line.split()[2], 16)
                    for line in base if line.startswith("expect_ckpt ")}
    loaded_final = next((int(line.split()[1], 16) for line in base
                         if line.startswith("expect_final ")), None)
    chain_lens = {int(c): as_int(n) for c, n in case.get("chain_lens", {}).items()} or None
    assert model.check_config(cfg, patterns, seed, poly, chain_len, klog,
                              chain_lens=chain_lens) == model.ERR_NONE
    digits = cfg.misr_w // 4
    flush_shifts = model.flush_shifts(cfg)
    outcome = dict(state=model.ST_DONE, verdict=model.VERDICT_NONE, err_code=0, err_chain=0,
                   err_phase=0, fail_final=0, fail_ckpt=0, win_first=0, win_last=0, access=0,
                   progress=0, final_valid=0, shift_pulses=flush_shifts, capture_pulses=0,
                   active=1)
    sig_lines = []

    pre = model.flush_codes(cfg, chain_len, flush_models(case, cfg, "pre"),
                          chain_lens=chain_lens)
    bad = [(c, code) for c, (code, _) in enumerate(pre) if code]
    if bad:
        outcome.update(verdict=model.VERDICT_ERROR, err_code=bad[0][1], err_chain=bad[0][0],
                       err_phase=model.ERR_PHASE_PRE)
        flush = pre
    else:
        # this runner's defect models take chains of L cells (the model's run has unequal ones)
        assert set(chain_cells(case, cfg)) == {chain_len}, "chain cases need chains of L cells"
        loads = model.prpg_loads(cfg, seed, poly, chain_len, patterns + 1)
        unloads = model.chain_capture(cfg, loads[:patterns])
        unknown = np.zeros((patterns, cfg.num_chains), dtype=bool)
        x_chains = {}
        defect = case.get("defect")
        if defect and "break_pattern" in defect:
            unloads = broken_unloads(cfg, loads, unloads, defect["chain"], defect["stuck"],
                                     defect.get("stuck_cell", 0), defect["break_pattern"])
        flip = case.get("flip")
        if flip:
            unloads[flip["pattern"], flip["chain"], flip["cell"]] ^= 1
        masked = model.mask_matrix(patterns, cfg.num_chains, masks)
        for xsrc in x_sources(case)[0]:
            c, first, last = xsrc["chain"], xsrc["first"], xsrc["last"]
            unloads = x_stream_unloads(unloads, c, first, last, x_seed)
            if masked[first:last + 1, c].all():
                x_chains[c] = (first, last)  # the model checks the masks cover the window
            elif four_state:
                unknown[first:last + 1, c] = True

        if unknown.any():
            ckpts4, final4 = compact_four_state(cfg, unloads, unknown, klog, masks)
            clean = model.compact(cfg, unloads, klog, masks)
            for (value, xbits), sig in zip(ckpts4 + [final4], clean.checkpoints + [clean.final]):
                assert xbits or value == sig, "four-state MISR disagrees with the model"
            sigs = model.Signatures(final=None if final4[1] else final4[0],
                                    checkpoints=[None if x else v for v, x in ckpts4])
            sig_lines.append(f"exp_final_sig {read_back(*final4, digits)}")
            sig_lines += [f"exp_ckpt {j} {read_back(*vx, digits)}" for j, vx in enumerate(ckpts4)]
            sig_lines.append(f"exp_final_xbits {final4[1]:0{digits}x}")
            sig_lines += [f"exp_ckpt_xbits {j} {x:0{digits}x}" for j, (_, x) in enumerate(ckpts4)]
        else:
            sigs = model.compact(cfg, unloads, klog, masks, x_chains or None)
            sig_lines.append(f"exp_final_sig {sigs.final:0{digits}x}")
            sig_lines += [f"exp_ckpt {j} {sig:0{digits}x}"
                          for j, sig in enumerate(sigs.checkpoints)]
        outcome.update(model.expected_status(cfg, patterns, klog, sigs, loaded_ckpts, loaded_final))
        outcome.update(progress=patterns, final_valid=1,
                       shift_pulses=2 * flush_shifts + (patterns + 1) * chain_len,
                       capture_pulses=2 * patterns)
        flush = model.flush_codes(cfg, chain_len, flush_models(case, cfg, "post"),
                                  chain_lens=chain_lens)
        bad = [(c, code) for c, (code, _) in enumerate(flush) if code]
        if bad:  # ERROR overrides the compare's verdict; the compare fields stay as found
            outcome.update(verdict=model.VERDICT_ERROR, err_code=bad[0][1], err_chain=bad[0][0],
                           err_phase=model.ERR_PHASE_POST)

    lines = base + [f"exp_{key} {value}" for key, value in outcome.items()] + sig_lines
    lines += [f"exp_chain {c} {length} {code}" for c, (code, length) in enumerate(flush)]
    return lines, outcome


def check_intent(case, outcome):
    """The case states what it is for; a model outcome that misses it means a broken case."""
    want = case["want"]
    assert outcome["verdict"] == VERDICTS[want["verdict"]], \
        f"model gives verdict {outcome['verdict']}, the case wants {want['verdict']}"
    if "err_code" in want:
        assert model.ERR_NAMES[outcome["err_code"]] == want["err_code"], \
            f"model gives {model.ERR_NAMES[outcome['err_code']]}, the case wants {want['err_code']}"
    if "err_phase" in want:
        assert outcome["err_phase"] == {"pre": 0, "post": 1}[want["err_phase"]]
    if "flip" in case and outcome["verdict"] == model.VERDICT_FAIL:
        p = case["flip"]["pattern"]
        assert outcome["win_first"] <= p <= outcome["win_last"], "window misses the flipped pattern"


# ---------------------------------------------------------------- simulation


def icarus_binary(config):
    return BUILD / f"icarus_{config}" / "tb_alb_top.vvp"


def icarus_sources(file_list):
    """Sources and include folders of a .f list, nested lists read from the repository root as
    Verilator and slang read them (Icarus reads a nested list from the including list's folder)."""
    args = []
    for line in (REPO / file_list).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            args += icarus_sources(line[3:].strip())
        elif line.startswith("+incdir+"):
            args += ["-I" + d for d in line[len("+incdir+"):].split("+") if d]
        elif line:
            args.append(line)
    return args


def build_icarus(config):
    """Four-state build of the bench from rtl/lbist/lbist.f and the configuration's top."""
    iverilog = shutil.which("iverilog")
    assert iverilog, "iverilog not found: the four-state X cases cannot run"
    out = icarus_binary(config)
    out.parent.mkdir(parents=True, exist_ok=True)
    cmd = [iverilog, "-g2012", f"-DALB_CFG_{config.upper()}", "-Irtl/lbist", "-Idv/common/jtag",
           "-Idv/lbist/top", "-Idv/common/checkers", "-Idv/lbist/checkers",
           *icarus_sources("rtl/lbist/lbist.f"), ICARUS_TOPS[config], "dv/lbist/top/tb_alb_top.sv",
           "dv/lbist/top/alb_tb_chain.sv", "dv/lbist/top/alb_tb_icg.sv", *FIXTURE_SOURCES,
           "-s", "tb_alb_top",
           "-o", str(out)]
    run = subprocess.run(cmd, cwd=REPO, capture_output=True, text=True)
    assert run.returncode == 0, "iverilog failed:\n" + run.stdout + run.stderr
    return out


@pytest.fixture(scope="session")
def icarus_builds():
    built = {}

    def get(config):
        if config not in built:
            built[config] = build_icarus(config)
        return built[config]
    return get


def unmasked_twin(case):
    """The same X case without the masks on the X chains: it must FAIL, which shows the X sources
    are live in the windows that the masked case covers."""
    chains = {xsrc["chain"] for xsrc in x_sources(case)[0]}
    masks = [m for m in case.get("masks", []) if as_int(m[0]) not in chains]
    return dict(case, masks=masks, want={"verdict": "FAIL"})


def run_ids():
    """One run per case and X seed; a masked X case also runs unmasked, with its first seed."""
    runs = []
    for path in CASES:
        case = json.loads(path.read_text())
        sources, seeds = x_sources(case)
        twin = bool(sources) and case["want"]["verdict"] == "PASS"
        for x_seed in seeds:
            tag = path.stem if len(seeds) == 1 else f"{path.stem}-seed{x_seed}"
            runs.append(pytest.param(path, x_seed, False, id=tag))
            if twin and x_seed == seeds[0]:
                runs.append(pytest.param(path, x_seed, True, id=f"{tag}-unmasked"))
    return runs


@pytest.mark.parametrize("case_path, x_seed, unmasked", run_ids())
def test_chain(case_path, x_seed, unmasked, tmp_path, icarus_builds):
    case = json.loads(case_path.read_text())
    if unmasked:
        case = unmasked_twin(case)
    name = case_path.stem
    four_state = case.get("sim", "verilator") == "icarus"
    lines, outcome = case_lines(name, case, x_seed, four_state)
    check_intent(case, outcome)
    case_file = tmp_path / f"{name}.case"
    case_file.write_text("\n".join(lines) + "\n")
    plusargs = [f"+case={case_file}", f"+x_seed={x_seed}"] + defect_plusargs(case)
    if four_state:
        cmd = ["vvp", "-n", str(icarus_builds(case["config"]))] + plusargs + ["+x_unknown"]
    else:
        binary = binary_for(case)
        assert binary.is_file(), f"simulator {binary} not built"
        cmd = [str(binary)] + plusargs + ["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"]
    run = subprocess.run(cmd, cwd=tmp_path, capture_output=True, text=True, timeout=SIM_TIMEOUT_S)
    log = run.stdout + run.stderr
    (tmp_path / f"{name}.log").write_text(log)
    passed = f"TEST PASSED {name}" in (line.strip() for line in run.stdout.splitlines())
    assert run.returncode == 0 and passed, \
        f"{name} failed (exit {run.returncode}):\n" + "\n".join(log.splitlines()[-30:])


def test_x_seeds_differ():
    """The masked X cases are not vacuous: their seeds give different unmasked signatures."""
    for path in CASES:
        case = json.loads(path.read_text())
        sources, seeds = x_sources(case)
        if not sources or len(seeds) < 2:
            continue
        unmasked = dict(case, masks=[])
        finals = set()
        for x_seed in seeds:
            lines, _ = case_lines(path.stem, unmasked, x_seed)
            finals.add(next(line for line in lines if line.startswith("exp_final_sig")))
        assert len(finals) == len(seeds), f"{path.stem}: X seeds give the same stream"


def test_cases_present():
    assert CASES, f"no chain cases in {CASE_DIR}"
