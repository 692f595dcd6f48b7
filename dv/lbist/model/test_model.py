"""Self-tests of the reference model: polynomial algebra, LFSR and MISR steps, masking,
checkpoints, CHECK order, failing window and flush codes, against hand-worked values."""

import subprocess
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import alb_model as m  # noqa: E402

# 2^W - 1 factored into primes
ORDER_FACTORS = {
    32: [3, 5, 17, 257, 65537],
    64: [3, 5, 17, 257, 641, 65537, 6700417],
}

PAD = m.CONFIGS["pad"]
MCU = m.CONFIGS["mcu"]


def is_prime(n):
    if n < 2:
        return False
    f = 2
    while f * f <= n:
        if n % f == 0:
            return False
        f += 1
    return True


def assert_primitive(poly, width):
    order = (1 << width) - 1
    factors = ORDER_FACTORS[width]
    assert all(is_prime(q) for q in factors)
    assert np.prod([float(q) for q in factors]) == float(order)
    product = 1
    for q in factors:
        product *= q
    assert product == order
    assert m.gf_xpow(order, poly, width) == 1
    for q in factors:
        assert m.gf_xpow(order // q, poly, width) != 1, f"order of x divides (2^{width}-1)/{q}"


@pytest.mark.parametrize("width", [32, 64])
def test_misr_poly_primitive(width):
    assert_primitive(m.MISR_POLY[width], width)


@pytest.mark.parametrize("width", [32, 64])
def test_default_prpg_poly_primitive(width):
    assert_primitive(m.DEFAULT_POLY[width], width)


def test_non_primitive_rejected():
    # x^32 + 1 = (x + 1)^32: x has order 32
    with pytest.raises(AssertionError):
        assert_primitive(0x1, 32)


def test_misr_poly_matches_defs():
    text = (m.REPO / "rtl" / "lbist" / "alb_lbist_defs.vh").read_text()
    assert "MISR_POLY_64 = 64'h0000_0000_0000_001B" in text
    assert "MISR_POLY_32 = 64'h0000_0000_0040_0007" in text


def test_lfsr_steps_by_hand():
    # x^4 + x + 1 from state 1: the 15-state cycle
    seq = [1, 2, 4, 8, 3, 6, 12, 11, 5, 10, 7, 14, 15, 13, 9, 1]
    state = 1
    for expected in seq:
        assert state == expected
        state = m.lfsr_step(state, 0x3, 4)
    assert [int(v) for v in m.lfsr_states(1, 0x3, 4, 16)] == seq
    # 32-bit default polynomial from the top bit
    assert m.lfsr_step(0x80000000, m.DEFAULT_POLY[32], 32) == 0xC0000401
    assert m.lfsr_step(0xC0000401, m.DEFAULT_POLY[32], 32) == 0x40000C03
    assert m.lfsr_step(0x40000C03, m.DEFAULT_POLY[32], 32) == 0x80001806


@pytest.mark.parametrize("width", [32, 64])
def test_lfsr_states_match_serial(width):
    poly = m.DEFAULT_POLY[width]
    seed = 0x9E3779B97F4A7C15 & ((1 << width) - 1)
    states = m.lfsr_states(seed, poly, width, 3001)
    state = seed
    for t in range(3001):
        assert int(states[t]) == state, t
        state = m.lfsr_step(state, poly, width)


@pytest.mark.parametrize("width", [32, 64])
def test_ps_taps_table(width):
    # units, "Phase-shifter table": 64 distinct sets, no two sharing two taps
    taps = m.ps_taps(width, 64)
    assert all(width > a > b > e >= 0 for a, b, e in taps)
    assert len(set(taps)) == 64
    for i in range(64):
        for j in range(i):
            assert len(set(taps[i]) & set(taps[j])) < 2, (i, j)


def test_chain_streams_differ():
    for cfg in (MCU, PAD):
        seed = 0x9E3779B97F4A7C15 & ((1 << cfg.prpg_w) - 1)  # seed 1 starts with a long run of zeros
        loads = m.prpg_loads(cfg, seed, m.DEFAULT_POLY[cfg.prpg_w], 256, 1)[0]
        for i in range(cfg.num_chains):
            for j in range(i):
                assert (loads[i] != loads[j]).any() and (loads[i] != 1 - loads[j]).any()
        assert abs(loads.mean() - 0.5) < 0.05


def write_table(path, rows32, extra=""):
    lines = ["// test table", "localparam [64*24-1:0] PS_TAPS_W32 = {"]
    for c in range(63, -1, -1):
        a, b, e = rows32[c]
        lines.append(f"    8'd{a}, 8'd{b}, 8'd{e}{',' if c else ''}  // chain {c}")
    lines.append("};")
    lines.append(extra)
    path.write_text("\n".join(lines) + "\n")


def test_ps_taps_parser(tmp_path):
    rows = [(a, b, e) for a in range(2, 32) for b in range(1, a) for e in range(b)][:64]
    good = tmp_path / "good.vh"
    write_table(good, rows, "localparam [64*24-1:0] PS_TAPS = PS_TAPS_W32;")
    assert m.ps_taps(32, 4, path=good) == rows[:4]
    bad = tmp_path / "bad.vh"
    write_table(bad, rows, "garbage here")
    with pytest.raises(ValueError):
        m.parse_ps_taps(bad)
    unsorted = tmp_path / "unsorted.vh"
    write_table(unsorted, [(1, 2, 3)] + rows[1:])
    with pytest.raises(ValueError):
        m.parse_ps_taps(unsorted)
    order = tmp_path / "order.vh"
    text = good.read_text().replace("// chain 5\n", "// chain 7\n", 1)
    order.write_text(text)
    with pytest.raises(ValueError):
        m.parse_ps_taps(order)
    repeated = tmp_path / "repeated.vh"
    write_table(repeated, [rows[1]] + rows[1:])
    with pytest.raises(ValueError):
        m.parse_ps_taps(repeated)
    with pytest.raises(FileNotFoundError):
        m.parse_ps_taps(tmp_path / "missing.vh")


def test_prpg_loads_cell_order():
    seed, poly, length = 0x1357, m.DEFAULT_POLY[32], 5
    loads = m.prpg_loads(PAD, seed, poly, length, 3)
    taps = m.ps_taps(32, PAD.num_chains)
    state = seed
    for t in range(3 * length):
        load, shift = divmod(t, length)
        for c, (a, b, e) in enumerate(taps):
            bit = ((state >> a) ^ (state >> b) ^ (state >> e)) & 1
            assert loads[load, c, length - 1 - shift] == bit
        state = m.lfsr_step(state, poly, 32)


def test_chain_capture_by_hand():
    # chain 0, L = 4, k = 1 at i = 0 and 3: F(1011) = 0100, F(0100) = 0001
    x = np.array([[[1, 0, 1, 1]]], dtype=np.uint8)
    assert m.chain_capture(PAD, x)[0, 0].tolist() == [0, 0, 0, 1]
    # chain 2, L = 3, k = 1 at i = 1: F(011) = 101, F(101) = 101
    y = np.zeros((1, 3, 3), dtype=np.uint8)
    y[0, 2] = [0, 1, 1]
    assert m.chain_capture(PAD, y)[0, 2].tolist() == [1, 0, 1]


def test_misr_steps_by_hand():
    cfg = m.Cfg(36, 64, 32, 32, 1, 4, 8, 16)
    unloads = np.zeros((1, 36, 2), dtype=np.uint8)
    # shift 0 carries cell 1, shift 1 cell 0
    unloads[0, 0] = [0, 1]
    unloads[0, 1] = [1, 1]
    assert m.compact(cfg, unloads, 0).final == 4  # 0 -> 3 -> step(3) ^ 2 = 4
    top = np.zeros_like(unloads)
    top[0, 31] = [0, 1]  # bit 31 then one step: feedback
    assert m.compact(cfg, top, 0).final == m.MISR_POLY[32]
    share = np.zeros_like(unloads)
    share[0, 1] = [1, 1]
    share[0, 33] = [1, 1]  # chains 1 and 33 share MISR input 1 and cancel
    assert m.compact(cfg, share, 0).final == 0


def random_unloads(cfg, n, length, seed):
    rng = np.random.default_rng(seed)
    return rng.integers(0, 2, (n, cfg.num_chains, length), dtype=np.uint8)


@pytest.mark.parametrize("name", ["pad", "mcu"])
def test_misr_matches_bit_serial(name):
    cfg = m.CONFIGS[name]
    unloads = random_unloads(cfg, 6, 11, 3)
    masks = [(1, 2, 3), (3, 0, 0)]
    assert m.compact(cfg, unloads, 1, masks).final == m.misr_reference(cfg, unloads, masks)


@pytest.mark.parametrize("name", ["pad", "mcu"])
def test_misr_linear(name):
    cfg = m.CONFIGS[name]
    a = random_unloads(cfg, 9, 17, 1)
    b = random_unloads(cfg, 9, 17, 2)
    sa, sb, sab = (m.compact(cfg, u, 1) for u in (a, b, a ^ b))
    assert sab.final == sa.final ^ sb.final
    assert sab.checkpoints == [x ^ y for x, y in zip(sa.checkpoints, sb.checkpoints)]
    assert sa.final != sb.final


def test_mask_removes_chain():
    cfg = PAD
    base = random_unloads(cfg, 12, 9, 4)
    other = base.copy()
    other[3:8, 2] ^= 1
    masks = [(2, 3, 7)]
    assert m.compact(cfg, base, 0, masks).final == m.compact(cfg, other, 0, masks).final
    assert m.compact(cfg, base, 0).final != m.compact(cfg, other, 0).final
    zeroed = base.copy()
    zeroed[3:8, 2] = 0
    assert m.compact(cfg, base, 0, masks).final == m.compact(cfg, zeroed, 0).final
    # one pattern outside the window shows
    edge = base.copy()
    edge[8, 2, 0] ^= 1
    assert m.compact(cfg, base, 0, masks).final != m.compact(cfg, edge, 0, masks).final


def test_x_chains():
    unloads = random_unloads(PAD, 10, 5, 5)
    m.compact(PAD, unloads, 0, [(1, 2, 6)], x_chains={1: (2, 6)})
    m.compact(PAD, unloads, 0, [(1, 0, 9)], x_chains={1: None})
    with pytest.raises(ValueError):
        m.compact(PAD, unloads, 0, [(1, 2, 6)], x_chains={1: (2, 7)})
    with pytest.raises(ValueError):
        m.compact(PAD, unloads, 0, [], x_chains={0: (9, 9)})


@pytest.mark.parametrize("n, klog, count", [(20, 2, 5), (21, 2, 5), (23, 2, 5), (24, 2, 6), (3, 2, 0), (7, 0, 7)])
def test_checkpoint_count_and_position(n, klog, count):
    unloads = random_unloads(PAD, n, 6, n)
    sigs = m.compact(PAD, unloads, klog)
    assert len(sigs.checkpoints) == count
    for j, sig in enumerate(sigs.checkpoints):
        assert sig == m.compact(PAD, unloads[:(j + 1) << klog], klog).final
    assert sigs.final == m.misr_reference(PAD, unloads)


def test_run_behavioural_by_parts():
    seed, poly, length, n = 0xACE1, m.DEFAULT_POLY[32], 7, 9
    loads = m.prpg_loads(PAD, seed, poly, length, n + 1)
    expected = m.compact(PAD, m.chain_capture(PAD, loads[:n]), 1, [(0, 2, 4)])
    assert m.run_behavioural(PAD, n, seed, poly, length, 1, [(0, 2, 4)]) == expected
    with pytest.raises(ValueError):
        m.run_behavioural(PAD, n, 0, poly, length, 1)


def test_cli_matches_api():
    out = subprocess.run(
        [sys.executable, str(Path(m.__file__)), "--config", "pad", "--patterns", "10", "--seed", "0x55",
         "--poly", hex(m.DEFAULT_POLY[32]), "--chain-len", "12", "--klog", "1", "--mask", "2:1:3"],
        capture_output=True, text=True, check=True).stdout.split("\n")
    sigs = m.run_behavioural(PAD, 10, 0x55, m.DEFAULT_POLY[32], 12, 1, [(2, 1, 3)])
    assert out[0] == f"final 0x{sigs.final:08x}"
    assert out[1:6] == [f"ckpt {j} 0x{s:08x}" for j, s in enumerate(sigs.checkpoints)]


def test_full_size_run_is_fast():
    start = time.monotonic()
    sigs = m.run_behavioural(MCU, 4096, 0x0123456789ABCDEF, m.DEFAULT_POLY[64], 1024, 8)
    assert time.monotonic() - start < 40
    assert len(sigs.checkpoints) == 16 and sigs.checkpoints[15] == sigs.final


def test_check_order():
    p = m.DEFAULT_POLY[32]
    assert m.check_config(PAD, 8, 1, p, 64, 0) == m.ERR_NONE
    assert m.check_config(PAD, 0, 0, 0, 0, 0, access=1) == m.ERR_ZERO_PATTERNS
    assert m.check_config(PAD, 1, 0, 0, 0, 0, access=1) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(PAD, 1, 0, 0, 65, 0, access=1) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(PAD, 9, 0, 0, 64, 0, access=1) == m.ERR_ZERO_SEED
    assert m.check_config(PAD, 9, 1 << 32, p, 64, 0) == m.ERR_ZERO_SEED  # only seed[PRPG_W-1:0]
    assert m.check_config(PAD, 9, 1, 2, 64, 0, access=1) == m.ERR_BAD_POLY
    assert m.check_config(PAD, 9, 1, p, 64, 0, access=1) == m.ERR_BAD_CKPT
    assert m.check_config(PAD, 8, 1, p, 64, 0, access=1) == m.ERR_ACCESS
    assert m.check_config(PAD, 8, 1, p, 64, 0) == m.ERR_NONE
    assert m.check_config(PAD, 17, 1, p, 64, 1) == m.ERR_BAD_CKPT
    assert m.check_config(PAD, 16, 1, p, 64, 1, access=8) == m.ERR_ACCESS
    assert m.check_config(MCU, 5000, 1, p, 1024, 8) == m.ERR_BAD_CKPT  # N = 5000, k = 8
    assert m.check_config(MCU, 5000, 1, p, 1025, 9) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(MCU, 65535, 1, p, 1024, 12) == m.ERR_NONE


def test_default_klog():
    assert m.default_klog(MCU, 1) == 0
    assert m.default_klog(MCU, 16) == 0
    assert m.default_klog(MCU, 17) == 1
    assert m.default_klog(MCU, 4096) == 8
    assert m.default_klog(MCU, 5000) == 9
    assert m.default_klog(PAD, 65535) == 13
    for n in (1, 7, 100, 4097, 65535):
        k = m.default_klog(PAD, n)
        assert m.check_config(PAD, n, 1, 1, 64, k) == m.ERR_NONE


def sigs_of(ckpts, final):
    return m.Signatures(final=final, checkpoints=list(ckpts))


def test_failing_window():
    obs = sigs_of([10, 11, 12, 13, 14], 99)  # N = 22, k = 2: checkpoints 0..4
    st = m.expected_status(PAD, 22, 2, obs, {}, None)
    assert st == dict(verdict=m.VERDICT_NONE, fail_final=0, fail_ckpt=0, win_first=0, win_last=0)
    st = m.expected_status(PAD, 22, 2, obs, {0: 10, 1: 11, 2: 12, 3: 13, 4: 14}, 99)
    assert st["verdict"] == m.VERDICT_PASS
    # last loaded match 1 (2 not loaded), first mismatch 3: patterns 8 .. 15
    st = m.expected_status(PAD, 22, 2, obs, {0: 10, 1: 11, 3: 0, 4: 0}, 99)
    assert st == dict(verdict=m.VERDICT_FAIL, fail_final=0, fail_ckpt=3, win_first=8, win_last=15)
    # first checkpoint mismatches: window from 0
    st = m.expected_status(PAD, 22, 2, obs, {0: 1}, 99)
    assert st == dict(verdict=m.VERDICT_FAIL, fail_final=0, fail_ckpt=0, win_first=0, win_last=3)
    # final only: whole run
    st = m.expected_status(PAD, 22, 2, obs, {}, 98)
    assert st == dict(verdict=m.VERDICT_FAIL, fail_final=1, fail_ckpt=0, win_first=0, win_last=21)
    # final after matches up to 4: patterns 20 .. 21
    st = m.expected_status(PAD, 22, 2, obs, {2: 12, 4: 14}, 98)
    assert st == dict(verdict=m.VERDICT_FAIL, fail_final=1, fail_ckpt=0, win_first=20, win_last=21)
    # checkpoint mismatch wins over the final
    st = m.expected_status(PAD, 22, 2, obs, {1: 11, 4: 0}, 98)
    assert st == dict(verdict=m.VERDICT_FAIL, fail_final=0, fail_ckpt=4, win_first=8, win_last=19)
    # unknown observed checkpoint compares as a mismatch
    st = m.expected_status(PAD, 22, 2, sigs_of([10, None, 12, 13, 14], 99), {1: 11}, None)
    assert st["verdict"] == m.VERDICT_FAIL and st["fail_ckpt"] == 1


def test_failing_window_on_a_run():
    seed, poly, length, n, klog = 0x2468, m.DEFAULT_POLY[32], 8, 32, 2
    loads = m.prpg_loads(PAD, seed, poly, length, n + 1)
    good = m.compact(PAD, m.chain_capture(PAD, loads[:n]), klog)
    bad_unloads = m.chain_capture(PAD, loads[:n])
    bad_unloads[13, 1, 4] ^= 1  # a fault seen in pattern 13 only
    bad = m.compact(PAD, bad_unloads, klog)
    expected = dict(enumerate(good.checkpoints))
    st = m.expected_status(PAD, n, klog, bad, expected, good.final)
    assert st["verdict"] == m.VERDICT_FAIL and st["fail_ckpt"] == 3
    assert st["win_first"] <= 13 <= st["win_last"]
    assert (st["win_first"], st["win_last"]) == (12, 15)


def good_chains(cfg, length):
    return [{"len": length} for _ in range(cfg.num_chains)]


@pytest.mark.parametrize("name, length", [("pad", 64), ("pad", 1), ("pad", 37), ("mcu", 1024), ("mcu", 12), ("one", 64)])
def test_flush_good(name, length):
    cfg = m.CONFIGS[name]
    assert m.flush_codes(cfg, length, good_chains(cfg, length)) == [(m.ERR_NONE, length)] * cfg.num_chains


def test_flush_shift_count():
    assert m.flush_shifts(MCU) == 7252
    assert m.flush_shifts(PAD) == 310


@pytest.mark.parametrize("name", ["pad", "mcu"])
def test_flush_defects(name):
    cfg = m.CONFIGS[name]
    length = cfg.max_chain_len
    cases = [
        ({"len": length, "stuck": 0, "stuck_cell": 0}, m.ERR_STUCK0, None),
        ({"len": length, "stuck": 0, "stuck_cell": length // 2}, m.ERR_STUCK0, None),
        ({"len": length, "stuck": 0, "stuck_cell": length - 1}, m.ERR_STUCK0, None),
        ({"len": length, "stuck": 1, "stuck_cell": 0}, m.ERR_STUCK1, None),
        ({"len": length, "stuck": 1, "stuck_cell": length // 2}, m.ERR_STUCK1, None),
        ({"len": length, "stuck": 1, "stuck_cell": length - 1}, m.ERR_STUCK1, None),
        ({"len": length, "invert_cell": length // 3}, m.ERR_INVERTED, length),
        ({"len": length - 1}, m.ERR_SHORT, length - 1),
        ({"len": length // 2}, m.ERR_SHORT, length // 2),
        ({"len": length + 1}, m.ERR_LONG, length + 1),
        ({"len": length + 9}, m.ERR_LONG, length + 9),
        ({"len": length + 15}, m.ERR_LONG, length + 15),
    ]
    for model, code, measured in cases:
        chains = good_chains(cfg, length)
        chains[1] = model
        result = m.flush_codes(cfg, length, chains)
        assert result[1][0] == code, (model, result[1])
        if measured is not None:
            assert result[1][1] == measured, (model, result[1])
        assert all(r == (m.ERR_NONE, length) for i, r in enumerate(result) if i != 1)


def test_flush_short_configured_below_max():
    # configured 40 on pad: 39 cells short, 41 and 42 long, 40 good
    chains = [{"len": 40}, {"len": 39}, {"len": 41}, {"len": 42}]
    codes = [c for c, _ in m.flush_codes(PAD, 40, chains)]
    assert codes == [m.ERR_NONE, m.ERR_SHORT, m.ERR_LONG, m.ERR_LONG]


@pytest.mark.parametrize("kind", ["and", "or"])
def test_flush_bridge_between_chains(kind):
    length = 64
    chains = good_chains(PAD, length)
    chains[0] = {"len": length, "bridge": (1, 20, kind)}
    codes = [c for c, _ in m.flush_codes(PAD, length, chains)]
    # same data in pass 0; chain 1 inverted in pass 1: both see the wrong bits
    assert codes == [m.ERR_BAD_SEQUENCE, m.ERR_BAD_SEQUENCE, m.ERR_NONE, m.ERR_NONE]


def test_flush_cell_takes_neighbour_bit():
    # chain 2 cell 10 shifts in chain 3's cell 9: they differ in pass 1 only
    chains = good_chains(PAD, 64)
    chains[2] = {"len": 64, "steal": (3, 10)}
    codes = [c for c, _ in m.flush_codes(PAD, 64, chains)]
    assert codes == [m.ERR_NONE, m.ERR_NONE, m.ERR_BAD_SEQUENCE, m.ERR_NONE]
    # chains 0 and 1 differ in pass 1 as well (mcu: chains 5 and 7 differ only in bit 1, pass 2)
    chains = good_chains(MCU, 1024)
    chains[5] = {"len": 1024, "steal": (7, 500)}
    codes = [c for c, _ in m.flush_codes(MCU, 1024, chains)]
    assert codes[5] == m.ERR_BAD_SEQUENCE and codes.count(m.ERR_NONE) == 31


def test_flush_samples_follow_formula():
    # o(t) = b_{t-L} ^ inv_c(pass of t-L) on good chains
    cfg = PAD
    length = 23
    samples = m.simulate_flush(cfg, good_chains(cfg, length))
    si, starts = m.flush_stimulus(cfg)
    zeros = cfg.max_chain_len + 16
    for c in range(cfg.num_chains):
        for t in range(samples.shape[0] - zeros):
            i = t - length
            if i < 0:
                expected = 0
            else:
                s = max(k for k, st in enumerate(starts) if st <= i)
                expected = ((i >> 1) & 1) ^ (((c >> (s - 1)) & 1) if s else 0)
            assert samples[zeros + t, c] == expected, (c, t)


# ---------------------------------------------------------------- unequal chains, CHAINLEN, verdict


def serial_run(cfg, patterns, seed, poly, chain_len, klog, chain_cells):
    """Plain shift-register run: per-shift PRPG bits, per-chain cell lists, bit-serial MISR.
    Returns the bits leaving each chain per pattern (in shift order) and the signatures."""
    taps = m.ps_taps(cfg.prpg_w, cfg.num_chains)
    cells = [[0] * chain_cells.get(c, chain_len) for c in range(cfg.num_chains)]
    state = seed
    width = cfg.misr_w

    def shift():
        nonlocal state
        leaving = [chain[-1] for chain in cells]
        for c, (a, b, e) in enumerate(taps):
            bit = ((state >> a) ^ (state >> b) ^ (state >> e)) & 1
            cells[c] = [bit] + cells[c][:-1]  # cell 0 nearest chain_si
        state = m.lfsr_step(state, poly, cfg.prpg_w)
        return leaving

    def capture_edge(c, x):
        n = len(x)
        return [x[(i + 1) % n] ^ (x[i] & x[(i + 2) % n]) ^ int((c + i) % 3 == 0) for i in range(n)]

    for _ in range(chain_len):
        shift()
    streams, checkpoints, misr = [], [], 0
    for p in range(patterns):
        for c in range(cfg.num_chains):
            cells[c] = capture_edge(c, capture_edge(c, cells[c]))  # launch, capture
        stream = [[] for _ in range(cfg.num_chains)]
        for _ in range(chain_len):
            leaving = shift()
            word = 0
            for c, bit in enumerate(leaving):
                stream[c].append(bit)
                word ^= bit << (c % width)
            misr = m.lfsr_step(misr, m.MISR_POLY[width], width) ^ word
        streams.append(stream)
        if (p + 1) % (1 << klog) == 0:
            checkpoints.append(misr)
    return streams, m.Signatures(final=misr, checkpoints=checkpoints)


def test_short_chain_unload_by_hand():
    # pad, L = 5, chain 1 of 3 cells, one pattern. Load 0 cells 0..4 = 0 0 1 1 1: the chain keeps
    # 0 0 1. Capture (k at cell 2): F(001) = 011, F(011) = 110. Unload leaves cells 2, 1, 0 =
    # 0 1 1, then shifts 0, 1 of load 1 (its cells 4, 3 = 0 1): 0 1 1 0 1. Slot L-1-j leaves at
    # shift j, so the unload row reads 1 0 1 1 0.
    loads = np.zeros((2, PAD.num_chains, 5), dtype=np.uint8)
    loads[0, 1] = [0, 0, 1, 1, 1]
    loads[1, 1] = [1, 1, 0, 1, 0]
    unloads = m.chain_unloads(PAD, loads, {1: 3})
    assert unloads.shape == (1, PAD.num_chains, 5)
    assert unloads[0, 1].tolist() == [1, 0, 1, 1, 0]
    assert m.chain_capture(PAD, loads[:1], {1: 3})[0, 1].tolist() == [1, 1, 0, 0, 0]
    # chains of L cells are unchanged by a shorter neighbour
    assert (unloads[0, [0, 2, 3]] == m.chain_capture(PAD, loads[:1])[0, [0, 2, 3]]).all()


def test_short_chain_run_matches_serial():
    # pad, L = 5, chain 2 of 3 cells, two patterns: streams and signatures bit by bit
    seed, poly, length, patterns = 0x2D5A, m.DEFAULT_POLY[32], 5, 2
    streams, serial = serial_run(PAD, patterns, seed, poly, length, 0, {2: 3})
    loads = m.prpg_loads(PAD, seed, poly, length, patterns + 1)
    unloads = m.chain_unloads(PAD, loads, {2: 3})
    for p in range(patterns):
        for c in range(PAD.num_chains):
            assert [int(unloads[p, c, length - 1 - j]) for j in range(length)] == streams[p][c], (p, c)
    # the short chain's last L - L_c bits are pattern p + 1's first shifts
    for p in range(patterns):
        assert streams[p][2][3:] == [int(loads[p + 1, 2, length - 1 - t]) for t in range(2)]
    assert m.run_behavioural(PAD, patterns, seed, poly, length, 0, chain_cells={2: 3}) == serial
    assert m.run_behavioural(PAD, patterns, seed, poly, length, 0) != serial


def test_unequal_chains_mcu_match_serial():
    seed, poly, length, patterns, klog = 0x0F1E2D3C4B5A6978, m.DEFAULT_POLY[64], 20, 6, 1
    chain_cells = {0: 1, 5: 19, 9: 2, 31: 7}
    _, serial = serial_run(MCU, patterns, seed, poly, length, klog, chain_cells)
    masks = [(9, 1, 2)]
    assert m.run_behavioural(MCU, patterns, seed, poly, length, klog, chain_cells=chain_cells) == serial
    masked = m.run_behavioural(MCU, patterns, seed, poly, length, klog, masks, chain_cells)
    assert masked != serial
    # cells = L is a chain of full length
    assert (m.run_behavioural(MCU, patterns, seed, poly, length, klog, chain_cells={3: length})
            == m.run_behavioural(MCU, patterns, seed, poly, length, klog))


def test_chain_cells_refused():
    with pytest.raises(ValueError):
        m.run_behavioural(PAD, 2, 1, m.DEFAULT_POLY[32], 5, 0, chain_cells={1: 6})
    with pytest.raises(ValueError):
        m.run_behavioural(PAD, 2, 1, m.DEFAULT_POLY[32], 5, 0, chain_cells={1: 0})
    with pytest.raises(ValueError):
        m.run_behavioural(PAD, 2, 1, m.DEFAULT_POLY[32], 5, 0, chain_cells={4: 3})


def test_cli_chain_cells():
    out = subprocess.run(
        [sys.executable, str(Path(m.__file__)), "--config", "pad", "--patterns", "4", "--seed", "0x77",
         "--chain-len", "9", "--klog", "1", "--chain-cells", "3:4"],
        capture_output=True, text=True, check=True).stdout.split("\n")
    sigs = m.run_behavioural(PAD, 4, 0x77, m.DEFAULT_POLY[32], 9, 1, chain_cells={3: 4})
    assert out[0] == f"final 0x{sigs.final:08x}"


def test_flush_per_chain_lengths():
    # pad, L = 40: entry = cells gives NONE, one cell short SHORT, one long LONG; no entry on a
    # 35-cell chain judges it against L: SHORT
    chains = [{"len": 30}, {"len": 29}, {"len": 31}, {"len": 35}]
    entries = {0: 30, 1: 30, 2: 30}
    assert m.flush_codes(PAD, 40, chains, chain_lens=entries) == [
        (m.ERR_NONE, 30), (m.ERR_SHORT, 29), (m.ERR_LONG, 31), (m.ERR_SHORT, 35)]
    samples = m.simulate_flush(PAD, chains)
    assert [c for c, _ in m.classify_flush(PAD, 40, samples, {**entries, 3: 0})] == [
        m.ERR_NONE, m.ERR_SHORT, m.ERR_LONG, m.ERR_SHORT]
    assert [c for c, _ in m.classify_flush(PAD, 40, samples, {**entries, 3: 35})] == [
        m.ERR_NONE, m.ERR_SHORT, m.ERR_LONG, m.ERR_NONE]
    # without entries every chain is judged against L
    assert [c for c, _ in m.classify_flush(PAD, 40, samples)] == [m.ERR_SHORT] * 4
    # an entry equal to L is the same as none
    assert m.flush_codes(PAD, 40, good_chains(PAD, 40), {2: 40}) == [(m.ERR_NONE, 40)] * 4


def test_flush_per_chain_lengths_mcu():
    chains = good_chains(MCU, 1024)
    chains[4] = {"len": 12}
    chains[20] = {"len": 1023}
    codes = m.flush_codes(MCU, 1024, chains, {4: 12})
    assert codes[4] == (m.ERR_NONE, 12) and codes[20] == (m.ERR_SHORT, 1023)
    assert all(codes[c] == (m.ERR_NONE, 1024) for c in range(32) if c not in (4, 20))


def test_check_chainlen_entries():
    p = m.DEFAULT_POLY[32]
    assert m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={2: 41}) == m.ERR_BAD_CHAIN_LEN
    assert m.check_chain(PAD, 40, {2: 41}) == 2
    assert m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={2: 40}) == m.ERR_NONE
    assert m.check_chain(PAD, 40, {2: 40}) == 0
    assert m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={2: 0}) == m.ERR_NONE
    assert m.check_chain(PAD, 40, {2: 0}) == 0
    assert m.check_chain(PAD, 40, {}) == 0 and m.check_chain(PAD, 40, None) == 0
    # the lowest chain over L
    assert m.check_chain(PAD, 40, {3: 50, 1: 41, 0: 40}) == 1
    assert m.check_chain(PAD, 40, {3: 41, 2: 39}) == 3
    # in its place in the order: after ZERO_PATTERNS, before ZERO_SEED .. ACCESS
    assert m.check_config(PAD, 0, 1, p, 40, 0, chain_lens={1: 41}) == m.ERR_ZERO_PATTERNS
    assert m.check_config(PAD, 9, 0, 2, 40, 0, access=1, chain_lens={1: 41}) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(PAD, 9, 0, 2, 40, 0, access=1, chain_lens={1: 40}) == m.ERR_ZERO_SEED
    # L = MAX: an entry of MAX passes, MAX + 1 (still in the 7-bit field) does not
    assert m.check_config(PAD, 8, 1, p, 64, 0, chain_lens={0: 64}) == m.ERR_NONE
    assert m.check_config(PAD, 8, 1, p, 64, 0, chain_lens={0: 65}) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(MCU, 8, 1, p, 1024, 0, chain_lens={31: 1025}) == m.ERR_BAD_CHAIN_LEN
    assert m.check_chain(MCU, 1024, {31: 1025}) == 31
    # L itself out of range: that BAD_CHAIN_LEN concerns no chain
    assert m.check_chain(PAD, 0, {2: 5}) == 0 and m.check_chain(PAD, 65, {1: 70}) == 0
    # the entry is taken as the CLW-bit field holds it
    assert m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={1: 128 + 41}) == m.ERR_BAD_CHAIN_LEN
    assert m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={1: 128 + 5}) == m.ERR_NONE
    with pytest.raises(ValueError):
        m.check_config(PAD, 8, 1, p, 40, 0, chain_lens={4: 10})


# N = 22, k = 2: checkpoints 0..4 reached; checkpoint 5 (after pattern 23) never is.
VERDICT_OBS = ([10, 11, 12, 13, 14], 99)
FAIL_CKPT1 = dict(verdict=m.VERDICT_FAIL, fail_final=0, fail_ckpt=1, win_first=0, win_last=7)
FAIL_FINAL = dict(verdict=m.VERDICT_FAIL, fail_final=1, fail_ckpt=0, win_first=0, win_last=21)
FAIL_FINAL_AFTER1 = dict(verdict=m.VERDICT_FAIL, fail_final=1, fail_ckpt=0, win_first=8, win_last=21)
PASS = dict(verdict=m.VERDICT_PASS, fail_final=0, fail_ckpt=0, win_first=0, win_last=0)
NONE = dict(verdict=m.VERDICT_NONE, fail_final=0, fail_ckpt=0, win_first=0, win_last=0)


@pytest.mark.parametrize("final, ckpts, want", [
    # final not loaded
    (None, {}, NONE),
    (None, {1: 11}, NONE),          # reached, matching: checkpoints alone never PASS
    (None, {1: 0}, FAIL_CKPT1),     # reached, mismatching
    (None, {5: 15}, NONE),          # not reached: not compared
    (None, {5: 0}, NONE),
    # final loaded and matching
    (99, {}, PASS),
    (99, {1: 11}, PASS),
    (99, {1: 0}, FAIL_CKPT1),
    (99, {5: 15}, PASS),
    (99, {5: 0}, PASS),
    # final loaded and mismatching
    (98, {}, FAIL_FINAL),
    (98, {1: 11}, FAIL_FINAL_AFTER1),
    (98, {1: 0}, FAIL_CKPT1),
    (98, {5: 0}, FAIL_FINAL),
])
def test_verdict_table(final, ckpts, want):
    assert m.expected_status(PAD, 22, 2, sigs_of(*VERDICT_OBS), ckpts, final) == want


def test_verdict_checkpoint_only():
    # N = 4096, k = 8: checkpoint 0 loaded and matching, no final: NONE
    obs = sigs_of([0x100 + j for j in range(16)], 0x10F)
    assert m.expected_status(MCU, 4096, 8, obs, {0: 0x100}, None) == NONE
    assert m.expected_status(MCU, 4096, 8, obs, {0: 0x100}, 0x10F) == PASS
    # N = 100, k = 8: checkpoint 0 is never reached: NONE
    obs = sigs_of([], 0x55)
    assert m.expected_status(MCU, 100, 8, obs, {0: 0x1234}, None) == NONE
    assert m.expected_status(MCU, 100, 8, obs, {0: 0x1234}, 0x55) == PASS


ERROR_CLEAN = dict(verdict=m.VERDICT_ERROR, fail_final=0, fail_ckpt=0, win_first=0, win_last=0)


@pytest.mark.parametrize("decided, want", [
    (0, ERROR_CLEAN),
    (2, ERROR_CLEAN),  # checkpoint 2 not yet decided: nothing failed
    (3, dict(ERROR_CLEAN, fail_ckpt=2, win_first=4, win_last=5)),
    (8, dict(ERROR_CLEAN, fail_ckpt=2, win_first=4, win_last=5)),
])
def test_aborted_checkpoint_prefix(decided, want):
    # N = 16, k = 1: checkpoints 0, 1 and 3 right, 2 wrong; last match 1, so patterns 4 .. 5
    obs = sigs_of([20 + j for j in range(8)], 99)
    expected = {0: 20, 1: 21, 2: 0, 3: 23}
    assert m.aborted_status(PAD, 16, 1, obs, expected, 99, decided, False) == want
    if decided == 8:
        assert m.aborted_status(PAD, 16, 1, obs, expected, 99, 8, True) == want


def test_aborted_final():
    # N = 6, k = 1: checkpoints 0..2, checkpoint 0 loaded
    obs = sigs_of([20, 21, 22], 99)
    # a wrong final counts only once decided; the window starts after checkpoint 0
    assert m.aborted_status(PAD, 6, 1, obs, {0: 20}, 98, 3, False) == ERROR_CLEAN
    assert m.aborted_status(PAD, 6, 1, obs, {0: 20}, 98, 3, True) == \
        dict(ERROR_CLEAN, fail_final=1, win_first=2, win_last=5)
    assert m.aborted_status(PAD, 6, 1, obs, {0: 20}, 99, 3, True) == ERROR_CLEAN
    # a failing checkpoint decided before the STOP is kept, final decided or not
    for final_decided in (False, True):
        assert m.aborted_status(PAD, 6, 1, obs, {0: 1}, 99, 3, final_decided) == \
            dict(ERROR_CLEAN, win_last=1)
    # all decided: the fields of the uninterrupted run
    for ckpts, final in (({0: 20}, 98), ({0: 1}, 98), ({2: 22}, 99), ({}, None)):
        full = m.expected_status(PAD, 6, 1, obs, ckpts, final)
        assert m.aborted_status(PAD, 6, 1, obs, ckpts, final, 3, True) == \
            dict(full, verdict=m.VERDICT_ERROR)


def test_aborted_refuses_impossible_prefix():
    obs = sigs_of([20, 21, 22], 99)
    with pytest.raises(ValueError):
        m.aborted_status(PAD, 6, 1, obs, {}, 99, 4, False)  # only 3 checkpoints in the run
    with pytest.raises(ValueError):
        m.aborted_status(PAD, 6, 1, obs, {}, 99, 2, True)  # final before checkpoint 2
