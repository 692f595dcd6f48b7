# kyupy fixture model against a direct evaluation of the fixture's function (doc/lbist/fixture.rst),
# on random loads, in both configurations.

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import alb_fixture  # noqa: E402
import alb_model  # noqa: E402

CONFIGS = ["mcu", "pad"]
STAGES = 10


def layout(width):
    stage_w = 2 * width + 1
    first_stage = 2 * width + 2
    return stage_w, first_stage, first_stage + STAGES * stage_w  # in_ready observe cell


def doc_domains(cfg_name):
    """Domain of every cell from the domain map of doc/lbist/fixture.rst."""
    p = alb_fixture.FIXTURE_PARAMS[cfg_name]
    width, chains, domains = p["WIDTH"], p["NUM_CHAINS"], p["NUM_DOMAINS"]
    stage_w, first_stage, in_ready = layout(width)
    d4_of_stage = {s: 0 if s <= 3 else 1 if s <= 5 else 2 if s <= 8 else 3 for s in range(1, 11)}
    out = []
    for k in range(chains * p["CHAIN_LEN"]):
        if k < first_stage:
            out.append(0)
        elif k < in_ready:
            out.append(d4_of_stage[(k - first_stage) // stage_w + 1] * domains // 4)
        elif k == in_ready:
            out.append(3 * domains // 4)
        else:
            out.append((k % chains) % domains)
    return np.array(out)


def next_state(cells, width):
    """Every cell's D for the state cells [K, n]: stall rule, stage 1 takes a * b, others hold."""
    stage_w, first_stage, in_ready = layout(width)
    weights = 1 << np.arange(width, dtype=np.uint64)
    a = (cells[:width].astype(np.uint64) * weights[:, None]).sum(axis=0)
    b = (cells[width:2 * width].astype(np.uint64) * weights[:, None]).sum(axis=0)
    product = a * b
    product_bits = ((product[None, :] >> np.arange(2 * width, dtype=np.uint64)[:, None]) & 1).astype(np.uint8)
    in_valid = cells[2 * width]
    out_ready = cells[2 * width + 1]
    nxt = cells.copy()
    ready = out_ready
    readies = {}
    for s in range(STAGES, 0, -1):
        base = first_stage + (s - 1) * stage_w
        ready = (1 - cells[base]) | ready
        readies[s] = ready
    for s in range(1, STAGES + 1):
        base = first_stage + (s - 1) * stage_w
        if s == 1:
            prev_valid, prev_product = in_valid, product_bits
        else:
            prev = base - stage_w
            prev_valid, prev_product = cells[prev], cells[prev + 1:prev + 1 + 2 * width]
        load = readies[s].astype(bool)
        nxt[base] = np.where(load, prev_valid, cells[base])
        nxt[base + 1:base + 1 + 2 * width] = np.where(load[None, :], prev_product,
                                                      cells[base + 1:base + 1 + 2 * width])
    nxt[in_ready] = readies[1]
    return nxt


def direct_responses(cfg_name, loads, domain_order=None):
    p = alb_fixture.FIXTURE_PARAMS[cfg_name]
    chains, length = p["NUM_CHAINS"], p["CHAIN_LEN"]
    n = loads.shape[0]
    cells = loads.transpose(2, 1, 0).reshape(chains * length, n).copy()  # k = i * C + c
    domains = doc_domains(cfg_name)
    for d in domain_order or range(p["NUM_DOMAINS"]):
        for _ in range(2):  # launch, capture
            nxt = next_state(cells, p["WIDTH"])
            cells[domains == d] = nxt[domains == d]
    return cells.reshape(length, chains, n).transpose(2, 1, 0)


def random_loads(cfg_name, n, seed):
    p = alb_fixture.FIXTURE_PARAMS[cfg_name]
    rng = np.random.default_rng(seed)
    loads = rng.integers(0, 2, (n, p["NUM_CHAINS"], p["CHAIN_LEN"]), dtype=np.uint8)
    # half the patterns with every stage valid and out_ready low: the stall path
    width = p["WIDTH"]
    stage_w, first_stage, _ = layout(width)
    stalled = loads[: n // 2].transpose(2, 1, 0).reshape(-1, n // 2)
    stalled = stalled.copy()
    stalled[2 * width + 1] = 0
    for s in range(1, STAGES + 1):
        stalled[first_stage + (s - 1) * stage_w] = rng.integers(0, 2) | (s > 3)
    loads[: n // 2] = stalled.reshape(p["CHAIN_LEN"], p["NUM_CHAINS"], n // 2).transpose(2, 1, 0)
    return loads


@pytest.mark.parametrize("cfg_name", CONFIGS)
def test_domain_map(cfg_name):
    fixture = alb_fixture.fixture(cfg_name)
    assert np.array_equal(fixture.cell_domain, doc_domains(cfg_name))


@pytest.mark.parametrize("cfg_name", CONFIGS)
def test_responses_match_direct_evaluation(cfg_name):
    loads = random_loads(cfg_name, 400, seed=7)
    got = alb_fixture.fixture_responses(cfg_name, loads)
    want = direct_responses(cfg_name, loads)
    assert got.shape == loads.shape
    bad = np.argwhere(got != want)
    assert bad.size == 0, f"{len(bad)} cells differ, first (pattern, chain, position) {bad[:5].tolist()}"
    assert (got != loads).any(), "capture changed no cell"


def test_capture_order_matters():
    # the comparison above can fail: the mcu response depends on the domain order
    loads = random_loads("mcu", 200, seed=8)
    reordered = direct_responses("mcu", loads, domain_order=[3, 2, 1, 0])
    assert (alb_fixture.fixture_responses("mcu", loads) != reordered).any()


@pytest.mark.parametrize("cfg_name", CONFIGS)
def test_netlist_chains_follow_chain_map(cfg_name):
    # L shifts through the netlist's own scan path: position i ends with the bit of shift L-1-i,
    # and the previous contents leave chain_so last position first
    fixture = alb_fixture.fixture(cfg_name)
    chains, length = fixture.num_chains, fixture.chain_len
    loads = random_loads(cfg_name, 16, seed=9)
    old = random_loads(cfg_name, 16, seed=10)
    sim = fixture.new_sim(16)
    fixture.set_cells(sim, fixture.loads_to_cells(old))
    out = np.zeros((16, chains, length), dtype=np.uint8)
    for t in range(length):
        fixture.set_inputs(sim, 1, loads[:, :, length - 1 - t].T)
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        out[:, :, length - 1 - t] = alb_fixture.unpack(sim.s[1, fixture.chain_so_s, 0], 16).T
        sim.s[0, fixture.cell_s, 0] = sim.s[1, fixture.cell_s, 0]
    assert np.array_equal(fixture.cells_to_unloads(fixture.get_cells(sim)), loads)
    assert np.array_equal(out, old)


@pytest.mark.parametrize("cfg_name", CONFIGS)
def test_signatures_use_prpg_loads_and_compact(cfg_name):
    cfg = alb_model.CONFIGS[cfg_name]
    length = alb_fixture.FIXTURE_PARAMS[cfg_name]["CHAIN_LEN"]
    poly = alb_model.DEFAULT_POLY[cfg.prpg_w]
    patterns, seed, klog = 64, 0x2026, 3
    sigs = alb_fixture.fixture_signatures(cfg_name, patterns, seed, poly, klog)
    loads = alb_model.prpg_loads(cfg, seed, poly, length, patterns + 1)[:patterns]
    want = alb_model.compact(cfg, direct_responses(cfg_name, loads), klog)
    assert sigs.final == want.final and sigs.checkpoints == want.checkpoints
    behavioural = alb_model.run_behavioural(cfg, patterns, seed, poly, length, klog)
    assert sigs.final != behavioural.final
