"""Alphecca-LBIST transaction-level reference model: PRPG and phase shifter, behavioural chains,
X-masked MISR with checkpoints, CHECK, failing window and chain flush, written from the
specification ("Integration", "Pattern source", "Compaction", "Chain flush", "Errors, access
flags, verdict")."""

import argparse
import math
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[3]
PS_TAPS_FILE = REPO / "rtl" / "lbist" / "alb_ps_taps.vh"


@dataclass(frozen=True)
class Cfg:
    num_chains: int
    max_chain_len: int
    prpg_w: int
    misr_w: int
    num_domains: int
    mask_entries: int
    ckpt_depth: int
    pattern_w: int


CONFIGS = {
    "mcu": Cfg(32, 1024, 64, 64, 4, 32, 16, 16),
    "pad": Cfg(4, 64, 32, 32, 1, 4, 8, 16),
    "one": Cfg(1, 64, 32, 32, 1, 4, 8, 16),  # dv-only bring-up: pad with one chain
}

IDCODE = 0x1A1B0001

# MISR polynomials, x^W implicit (specification, "Compaction")
MISR_POLY = {32: 0x00400007, 64: 0x1B}
# PRPG default polynomials, x^W implicit: x^32+x^31+x^30+x^10+1 and x^64+x^63+x^61+x^60+1
DEFAULT_POLY = {32: 0xC0000401, 64: 0xB000000000000001}

# Result field
RES_OK, RES_DROPPED_BUSY, RES_DROPPED_SHORT = 0, 1, 2

# Run states
ST_IDLE = 0
ST_CHECK = 1
ST_FLUSH_PRE = 2
ST_LOAD = 3
ST_CAPTURE = 4
ST_SHIFT = 5
ST_FLUSH_POST = 6
ST_COMPARE = 7
ST_DONE = 8
ST_ABORT = 9

# Verdict
VERDICT_NONE, VERDICT_PASS, VERDICT_FAIL, VERDICT_ERROR = 0, 1, 2, 3

# Error codes (also the per-chain flush code)
ERR_NONE = 0
ERR_ZERO_PATTERNS = 1
ERR_BAD_CHAIN_LEN = 2
ERR_ZERO_SEED = 3
ERR_BAD_POLY = 4
ERR_BAD_CKPT = 5
ERR_ACCESS = 6
ERR_STUCK0 = 7
ERR_STUCK1 = 8
ERR_INVERTED = 9
ERR_LONG = 10
ERR_BAD_SEQUENCE = 11
ERR_SHORT = 12
ERR_ABORTED = 13

ERR_NAMES = {v: k[4:] for k, v in dict(globals()).items() if k.startswith("ERR_") and isinstance(v, int)}

ERR_PHASE_PRE, ERR_PHASE_POST = 0, 1

# Access flag bit positions (STATUS.access)
ACC_LOST_WRITE, ACC_WRITE_BUSY, ACC_MASK_FULL, ACC_TAP_RESET = 0, 1, 2, 3

MASK_OP_NOP, MASK_OP_ADD, MASK_OP_CLEAR = 0, 1, 2
DIAG_CLASS_CHAIN, DIAG_CLASS_CKPT, DIAG_CLASS_FINAL = 0, 1, 2

FLUSH_CHECK_BITS = 8


@dataclass
class Signatures:
    final: int
    checkpoints: list = field(default_factory=list)


def clog2(n):
    return (n - 1).bit_length() if n > 1 else 0


def chain_len_w(cfg):
    return clog2(cfg.max_chain_len + 1)


def flush_passes(cfg):
    return clog2(cfg.num_chains) if cfg.num_chains > 1 else 0


def flush_shifts(cfg):
    m = cfg.max_chain_len
    return (m + 16) + (m + 18) + flush_passes(cfg) * (m + 10)


# ---------------------------------------------------------------- GF(2) polynomial arithmetic


def gf_mulmod(a, b, poly, width):
    """a * b mod (x^width + poly), all as bit masks (bit j = coefficient of x^j)."""
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    result = 0
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        # a *= x
        a = ((a << 1) & mask) ^ (poly if a & top else 0)
    return result


def gf_xpow(n, poly, width):
    """x^n mod (x^width + poly)."""
    result = 1
    base = 2
    while n:
        if n & 1:
            result = gf_mulmod(result, base, poly, width)
        base = gf_mulmod(base, base, poly, width)
        n >>= 1
    return result


def lfsr_step(state, poly, width):
    """One Galois step, multiply by x: {s[W-2:0], 0} ^ (s[W-1] ? poly : 0)."""
    mask = (1 << width) - 1
    return ((state << 1) & mask) ^ (poly if (state >> (width - 1)) & 1 else 0)


def _vec_step(states, poly, width):
    mask = np.uint64((1 << width) - 1)
    msb = (states >> np.uint64(width - 1)) & np.uint64(1)
    return ((states << np.uint64(1)) & mask) ^ (msb * np.uint64(poly))


def lfsr_states(seed, poly, width, count):
    """uint64 array of s_0 .. s_{count-1}, s_0 = seed. Blocks start by jumping x^B, then all
    blocks step in parallel."""
    mask = (1 << width) - 1
    seed &= mask
    poly &= mask
    if count <= 0:
        return np.zeros(0, dtype=np.uint64)
    block = max(1, int(math.isqrt(count)))
    nblocks = -(-count // block)
    jump = gf_xpow(block, poly, width)
    starts = []
    state = seed
    for _ in range(nblocks):
        starts.append(state)
        state = gf_mulmod(state, jump, poly, width)
    cur = np.array(starts, dtype=np.uint64)
    out = np.empty((nblocks, block), dtype=np.uint64)
    for j in range(block):
        out[:, j] = cur
        cur = _vec_step(cur, poly, width)
    return out.reshape(-1)[:count]


# ---------------------------------------------------------------- phase shifter

_TAP_LINE = re.compile(r"^\s*8'd(\d+)\s*,\s*8'd(\d+)\s*,\s*8'd(\d+)\s*(,?)\s*//\s*chain\s+(\d+)\s*$")
_BLOCK_OPEN = re.compile(r"^\s*localparam\s*\[\s*64\s*\*\s*24\s*-\s*1\s*:\s*0\s*\]\s*PS_TAPS_W(\d+)\s*=\s*\{\s*$")
_IGNORED = re.compile(r"^\s*(//.*|/\*.*\*/\s*|localparam\b.*;\s*(//.*)?)?$")

_taps_cache = {}


def parse_ps_taps(path=PS_TAPS_FILE):
    """{width: [(a, b, e) for chain 0 .. 63]} from the phase-shifter table."""
    path = Path(path)
    if not path.is_file():
        raise FileNotFoundError(f"phase-shifter table {path} is missing")
    tables = {}
    width = None
    rows = {}
    for lineno, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path}:{lineno}"
        if width is None:
            opened = _BLOCK_OPEN.match(line)
            if opened:
                width = int(opened.group(1))
                rows = {}
                expect_chain = 63
                continue
            if not _IGNORED.match(line):
                raise ValueError(f"{where}: line does not parse: {line!r}")
            continue
        if re.match(r"^\s*\};\s*$", line):
            if sorted(rows) != list(range(64)):
                raise ValueError(f"{where}: PS_TAPS_W{width} has chains {sorted(rows)}, not 0..63")
            tables[width] = [rows[c] for c in range(64)]
            width = None
            continue
        m = _TAP_LINE.match(line)
        if not m:
            raise ValueError(f"{where}: line does not parse: {line!r}")
        a, b, e, comma, chain = (int(m.group(i)) if i != 4 else m.group(i) for i in range(1, 6))
        if chain != expect_chain:
            raise ValueError(f"{where}: chain {chain} out of order, expected {expect_chain}")
        if (comma == ",") != (chain != 0):
            raise ValueError(f"{where}: separator wrong for chain {chain}")
        if not (width > a > b > e >= 0):
            raise ValueError(f"{where}: taps {a}, {b}, {e} not a > b > e within width {width}")
        rows[chain] = (a, b, e)
        expect_chain -= 1
    if width is not None:
        raise ValueError(f"{path}: PS_TAPS_W{width} not closed")
    for w, taps in tables.items():
        if len(set(taps)) != len(taps):
            raise ValueError(f"{path}: PS_TAPS_W{w} has repeated tap sets")
    return tables


def ps_taps(prpg_w, num_chains, path=PS_TAPS_FILE):
    """[(a, b, e)] for chains 0 .. num_chains-1 from rtl/lbist/alb_ps_taps.vh."""
    key = str(path)
    if key not in _taps_cache:
        _taps_cache[key] = parse_ps_taps(path)
    tables = _taps_cache[key]
    if prpg_w not in tables:
        raise KeyError(f"no PS_TAPS_W{prpg_w} in {path}")
    if num_chains > len(tables[prpg_w]):
        raise ValueError(f"table has {len(tables[prpg_w])} chains, {num_chains} asked")
    return tables[prpg_w][:num_chains]


# ---------------------------------------------------------------- CHECK


def _chainlen_entries(cfg, chain_lens):
    """{chain: entry} as CHAINLEN holds them (length truncated to CLW bits)."""
    entries = {}
    for chain, length in (chain_lens or {}).items():
        if not 0 <= chain < cfg.num_chains:
            raise ValueError(f"CHAINLEN entry for chain {chain}, configuration has {cfg.num_chains}")
        entries[chain] = length & ((1 << chain_len_w(cfg)) - 1)
    return entries


def expected_lens(cfg, chain_len, chain_lens=None):
    """L_c of every chain: its CHAINLEN entry, or L where there is none or it is 0."""
    entries = _chainlen_entries(cfg, chain_lens)
    return [entries.get(c) or chain_len for c in range(cfg.num_chains)]


def check_chain(cfg, chain_len, chain_lens):
    """err_chain of a BAD_CHAIN_LEN from CHAINLEN: the lowest chain whose entry exceeds L, else 0
    (also 0 when L itself is out of range: that error concerns no chain)."""
    chain_len &= (1 << chain_len_w(cfg)) - 1
    if chain_len == 0 or chain_len > cfg.max_chain_len:
        return 0
    over = [c for c, length in _chainlen_entries(cfg, chain_lens).items() if length > chain_len]
    return min(over) if over else 0


def check_config(cfg, patterns, seed, poly, chain_len, klog, access=0, chain_lens=None):
    """First failing check in CHECK order, ERR_NONE if the run may start. Values are taken as
    the CONFIG and CHAINLEN fields hold them (truncated to the field widths)."""
    entries = _chainlen_entries(cfg, chain_lens)
    patterns &= (1 << cfg.pattern_w) - 1
    seed &= (1 << cfg.prpg_w) - 1
    poly &= (1 << cfg.prpg_w) - 1
    chain_len &= (1 << chain_len_w(cfg)) - 1
    klog &= 0xF
    if patterns == 0:
        return ERR_ZERO_PATTERNS
    if chain_len == 0 or chain_len > cfg.max_chain_len:
        return ERR_BAD_CHAIN_LEN
    if any(length > chain_len for length in entries.values()):
        return ERR_BAD_CHAIN_LEN
    if seed == 0:
        return ERR_ZERO_SEED
    if poly & 1 == 0:
        return ERR_BAD_POLY
    if patterns > cfg.ckpt_depth << klog:
        return ERR_BAD_CKPT
    if access & 0xF:
        return ERR_ACCESS
    return ERR_NONE


def default_klog(cfg, patterns):
    """The Tcl layer's checkpoint interval: smallest k with N <= CKPT_DEPTH x 2^k."""
    klog = 0
    while patterns > cfg.ckpt_depth << klog:
        klog += 1
    return klog


# ---------------------------------------------------------------- pattern source and chains


def prpg_loads(cfg, seed, poly, chain_len, n_loads):
    """uint8 [n_loads, num_chains, chain_len]; cell i holds the bit of shift L-1-i of its load.
    A chain of L_c < L cells keeps cells 0 .. L_c-1 (the last L_c bits shifted in)."""
    width = cfg.prpg_w
    total = n_loads * chain_len
    states = lfsr_states(seed, poly, width, total)
    out = np.empty((n_loads, cfg.num_chains, chain_len), dtype=np.uint8)
    one = np.uint64(1)
    for c, (a, b, e) in enumerate(ps_taps(width, cfg.num_chains)):
        bits = ((states >> np.uint64(a)) ^ (states >> np.uint64(b)) ^ (states >> np.uint64(e))) & one
        out[:, c, :] = bits.astype(np.uint8).reshape(n_loads, chain_len)[:, ::-1]
    return out


def _chain_f(cells, chain):
    """One launch or capture edge of the behavioural chain: x[i] <= x[i+1] ^ (x[i] & x[i+2]) ^ k."""
    length = cells.shape[-1]
    k = ((chain + np.arange(length)) % 3 == 0).astype(np.uint8)
    nxt1 = np.roll(cells, -1, axis=-1)
    nxt2 = np.roll(cells, -2, axis=-1)
    return nxt1 ^ (cells & nxt2) ^ k


def _chain_cells(chain_len, num_chains, chain_cells):
    """[cells] per chain: chain_cells {chain: cells} for the shorter ones, L for the others."""
    cells = [chain_len] * num_chains
    for chain, count in (chain_cells or {}).items():
        if not 0 <= chain < num_chains:
            raise ValueError(f"chain {chain} out of range 0..{num_chains - 1}")
        if not 1 <= count <= chain_len:
            raise ValueError(f"chain {chain} of {count} cells: a run needs 1..L = {chain_len}")
        cells[chain] = count
    return cells


def chain_capture(cfg, loads, chain_cells=None):
    """Response F(F(load)) of each behavioural chain, same shape as loads [..., C, L]. A chain
    of chain_cells[c] < L cells captures on cells 0 .. L_c-1 only; its cells past L_c read 0."""
    loads = np.asarray(loads, dtype=np.uint8)
    out = np.empty_like(loads)
    cells = _chain_cells(loads.shape[-1], loads.shape[-2], chain_cells)
    for c in range(loads.shape[-2]):
        n = cells[c]
        out[..., c, :n] = _chain_f(_chain_f(loads[..., c, :n], c), c)
        out[..., c, n:] = 0
    return out


def chain_unloads(cfg, loads, chain_cells=None):
    """Unloads [N, C, L] (cell L-1 leaves first) from the N + 1 loads [N + 1, C, L]. A chain of
    L_c < L cells gives its L_c captured bits, then the first L - L_c bits of the next load."""
    loads = np.asarray(loads, dtype=np.uint8)
    length = loads.shape[-1]
    out = chain_capture(cfg, loads[:-1], chain_cells)
    for c, n in enumerate(_chain_cells(length, loads.shape[-2], chain_cells)):
        if n < length:
            # slot L-1-j leaves at shift j: captured bits in slots L-L_c.., next load's shifts 0..
            out[:, c, length - n:] = out[:, c, :n].copy()
            out[:, c, :length - n] = loads[1:, c, n:]
    return out


# ---------------------------------------------------------------- compaction


def mask_matrix(n_patterns, num_chains, masks):
    """bool [N, C], True where the chain's unload of pattern p is masked."""
    masked = np.zeros((n_patterns, num_chains), dtype=bool)
    for chain, first, last in masks:
        if 0 <= chain < num_chains and first <= last:
            masked[max(first, 0):last + 1, chain] = True
    return masked


def compact(cfg, unloads, klog, masks=(), x_chains=None):
    """MISR over the unloads [N, C, L] (cell L-1 leaves first) from a cleared MISR.
    x_chains {chain: (first, last) or None}: unknown unloads in that pattern window; an
    unmasked one raises."""
    unloads = np.asarray(unloads, dtype=np.uint8)
    n_patterns, num_chains, length = unloads.shape
    width = cfg.misr_w
    poly = MISR_POLY[width]
    masked = mask_matrix(n_patterns, num_chains, masks)
    for chain, window in (x_chains or {}).items():
        first, last = window if window is not None else (0, n_patterns - 1)
        hit = ~masked[max(first, 0):last + 1, chain]
        if hit.any():
            p = max(first, 0) + int(np.argmax(hit))
            raise ValueError(f"unknown unload of chain {chain} at pattern {p} is not masked")
    # input word of every shift: in[i] = XOR of so[c] & ~mask[c] over c mod W = i
    words = np.zeros((n_patterns, length), dtype=np.uint64)
    for c in range(num_chains):
        bits = unloads[:, c, ::-1].astype(np.uint64)
        bits[masked[:, c]] = 0
        words ^= bits << np.uint64(c % width)
    # residue of each pattern's unload from a zero MISR, all patterns in parallel
    residue = np.zeros(n_patterns, dtype=np.uint64)
    for j in range(length):
        residue = _vec_step(residue, poly, width) ^ words[:, j]
    # chain the patterns: m = m * x^L + residue
    x_len = gf_xpow(length, poly, width)
    interval = 1 << klog
    misr = 0
    checkpoints = []
    for p in range(n_patterns):
        misr = gf_mulmod(misr, x_len, poly, width) ^ int(residue[p])
        if (p + 1) % interval == 0:
            checkpoints.append(misr)
    return Signatures(final=misr, checkpoints=checkpoints)


def misr_reference(cfg, unloads, masks=()):
    """Bit-serial MISR, one step per shift: a slow independent check of compact()."""
    unloads = np.asarray(unloads, dtype=np.uint8)
    n_patterns, num_chains, length = unloads.shape
    width = cfg.misr_w
    masked = mask_matrix(n_patterns, num_chains, masks)
    misr = 0
    for p in range(n_patterns):
        for j in range(length):
            word = 0
            for c in range(num_chains):
                if not masked[p, c] and unloads[p, c, length - 1 - j]:
                    word ^= 1 << (c % width)
            misr = lfsr_step(misr, MISR_POLY[width], width) ^ word
    return misr


def run_behavioural(cfg, patterns, seed, poly, chain_len, klog, masks=(), chain_cells=None):
    """Signatures of a run on behavioural chains: LOAD, then N x (capture, SHIFT).
    chain_cells {chain: cells} for chains shorter than L; the others have L cells."""
    err = check_config(cfg, patterns, seed, poly, chain_len, klog)
    if err:
        raise ValueError(f"configuration refused at CHECK: {ERR_NAMES[err]}")
    loads = prpg_loads(cfg, seed, poly, chain_len, patterns + 1)
    return compact(cfg, chain_unloads(cfg, loads, chain_cells), klog, masks)


# ---------------------------------------------------------------- failing window and verdict


def expected_status(cfg, patterns, klog, sigs, expected_ckpts, expected_final):
    """STATUS compare fields of a run without errors: verdict, fail_final, fail_ckpt, win_first,
    win_last (0 where not set)."""
    interval = 1 << klog
    status = dict(verdict=VERDICT_NONE, fail_final=0, fail_ckpt=0, win_first=0, win_last=0)
    last_match = None
    for j in range(patterns // interval):
        if j not in expected_ckpts:
            continue
        observed = sigs.checkpoints[j]
        if observed is not None and observed == expected_ckpts[j]:
            last_match = j
            continue
        status.update(verdict=VERDICT_FAIL, fail_ckpt=j, win_last=(j + 1) * interval - 1,
                      win_first=(last_match + 1) * interval if last_match is not None else 0)
        return status
    if expected_final is not None and (sigs.final is None or sigs.final != expected_final):
        status.update(verdict=VERDICT_FAIL, fail_final=1, win_last=patterns - 1,
                      win_first=(last_match + 1) * interval if last_match is not None else 0)
        return status
    # PASS needs the final compare: checkpoints cover only the patterns up to the last reached
    if expected_final is not None:
        status["verdict"] = VERDICT_PASS
    return status


def aborted_status(cfg, patterns, klog, sigs, expected_ckpts, expected_final, ckpts_decided,
                   final_decided):
    """STATUS compare fields of a run that a STOP ended: verdict ERROR, with the failing
    checkpoint, window and fail_final of the compares decided before the STOP, i.e. checkpoints
    0 .. ckpts_decided - 1 and, if final_decided, the final signature."""
    reached = patterns >> klog
    if not 0 <= ckpts_decided <= reached:
        raise ValueError(f"{ckpts_decided} checkpoints decided, the run reaches {reached}")
    if final_decided and ckpts_decided != reached:
        raise ValueError("the final compare comes after every checkpoint's")
    decided = {j: sig for j, sig in expected_ckpts.items() if j < ckpts_decided}
    status = expected_status(cfg, patterns, klog, sigs, decided,
                             expected_final if final_decided else None)
    status["verdict"] = VERDICT_ERROR
    return status


# ---------------------------------------------------------------- chain flush


def flush_stimulus(cfg):
    """uint8 [FLUSH_SHIFTS, C]: chain_si of every flush pulse, and the start of each pass."""
    m = cfg.max_chain_len
    passes = flush_passes(cfg)
    zeros = m + 16
    pass_len = [m + 18] + [m + 10] * passes
    total = zeros + sum(pass_len)
    si = np.zeros((total, cfg.num_chains), dtype=np.uint8)
    starts = []
    i = 0
    t0 = zeros
    chains = np.arange(cfg.num_chains)
    for s, n in enumerate(pass_len):
        starts.append(i)
        seq = ((np.arange(i, i + n) >> 1) & 1).astype(np.uint8)
        inv = ((chains >> (s - 1)) & 1).astype(np.uint8) if s > 0 else np.zeros_like(chains, dtype=np.uint8)
        si[t0:t0 + n, :] = seq[:, None] ^ inv[None, :]
        i += n
        t0 += n
    return si, starts


def simulate_flush(cfg, chains, seed=1):
    """Falling-edge samples [FLUSH_SHIFTS, C] of chain_so, one per pulse, on shift models.
    Chain model keys: len, stuck (None/0/1) with stuck_cell, invert_cell, init (cell values,
    default random), steal: (chain d, cell i) cell i shifts in chain d's cell i-1,
    bridge: (chain d, cell i, 'and'|'or') cells i of both chains short."""
    si, _ = flush_stimulus(cfg)
    total, num_chains = si.shape
    if len(chains) > num_chains:
        raise ValueError(f"{len(chains)} chain models for {num_chains} chains")
    rng = np.random.default_rng(seed)
    lengths = [int(ch["len"]) for ch in chains]
    if min(lengths) < 1:
        raise ValueError("a chain model needs at least one cell (model an open chain as stuck)")
    width = max(lengths) + 1
    cells = np.zeros((len(chains), width), dtype=np.uint8)
    for c, ch in enumerate(chains):
        init = ch.get("init")
        cells[c, :lengths[c]] = rng.integers(0, 2, lengths[c]) if init is None else np.asarray(init)[:lengths[c]]
    out_idx = np.array(lengths) - 1
    rows = np.arange(len(chains))
    samples = np.zeros((total, len(chains)), dtype=np.uint8)

    def apply_faults(state):
        for c, ch in enumerate(chains):
            if ch.get("stuck") is not None:
                state[c, ch.get("stuck_cell", 0)] = ch["stuck"]
        for c, ch in enumerate(chains):
            if ch.get("bridge") is not None:
                d, i, kind = ch["bridge"]
                a, b = state[c, i], state[d, i]
                state[c, i] = state[d, i] = (a & b) if kind == "and" else (a | b)

    apply_faults(cells)
    for g in range(total):
        samples[g] = cells[rows, out_idx]  # bit leaving at this pulse's edge
        prev = cells.copy()
        cells[:, 1:] = prev[:, :-1]
        cells[:, 0] = si[g, :len(chains)]
        for c, ch in enumerate(chains):
            inv = ch.get("invert_cell")
            if inv is not None:
                cells[c, inv] ^= 1
            if ch.get("steal") is not None:
                d, i = ch["steal"]
                cells[c, i] = prev[d, i - 1] if i > 0 else si[g, d]
        apply_faults(cells)
    return samples


def classify_flush(cfg, chain_len, samples, chain_lens=None):
    """[(code, measured_length)] per chain from the flush samples, LONG and SHORT judged against
    L_c (chain_lens {chain: CHAINLEN entry}, 0 or none meaning L)."""
    m = cfg.max_chain_len
    zeros = m + 16
    pass0 = m + 18
    passes = flush_passes(cfg)
    lens = expected_lens(cfg, chain_len, chain_lens)
    # o(t) for t from the start of pass 0
    obs = samples[zeros:]

    def seq(i):
        return (i >> 1) & 1

    results = []
    for c in range(samples.shape[1]):
        expected_len = lens[c] if c < len(lens) else chain_len
        o = obs[:, c]
        p0 = o[:pass0]
        r = int(o[0])
        diff = np.nonzero(p0 != r)[0]
        n = int(diff[0]) if diff.size else None
        measured = max(n - 2, 0) if n is not None else 0
        if not p0.any():
            results.append((ERR_STUCK0, measured))
            continue
        if p0.all():
            results.append((ERR_STUCK1, measured))
            continue
        if r == 1:
            results.append((ERR_INVERTED, measured))
            continue
        if n is None or n > expected_len + 2:
            results.append((ERR_LONG, measured))
            continue
        good = all(int(o[n + j]) == seq(2 + j) ^ r for j in range(1, FLUSH_CHECK_BITS + 1))
        for s in range(1, passes + 1):
            start = pass0 + (s - 1) * (m + 10)
            inv = (c >> (s - 1)) & 1
            for t in range(start + m + 2, start + m + 2 + FLUSH_CHECK_BITS):
                if int(o[t]) != seq(t - measured) ^ inv ^ r:
                    good = False
        if not good:
            results.append((ERR_BAD_SEQUENCE, measured))
        elif measured < expected_len:
            results.append((ERR_SHORT, measured))
        else:
            results.append((ERR_NONE, measured))
    return results


def flush_codes(cfg, chain_len, chains, chain_lens=None):
    """[(code, measured_length)] per chain model (see simulate_flush for the keys)."""
    return classify_flush(cfg, chain_len, simulate_flush(cfg, chains), chain_lens)


# ---------------------------------------------------------------- command line


def _parse_chain_cells(text):
    try:
        chain, cells = (int(v, 0) for v in text.split(":"))
    except ValueError:
        raise argparse.ArgumentTypeError(f"chain cells {text!r} is not chain:cells")
    return chain, cells


def _parse_mask(text):
    try:
        chain, first, last = (int(v, 0) for v in text.split(":"))
    except ValueError:
        raise argparse.ArgumentTypeError(f"mask {text!r} is not chain:first:last")
    return chain, first, last


def main(argv=None):
    parser = argparse.ArgumentParser(description="Signatures of a behavioural-chain LBIST run")
    parser.add_argument("--config", choices=sorted(CONFIGS), default="mcu")
    parser.add_argument("--patterns", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--seed", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--poly", type=lambda v: int(v, 0), default=None)
    parser.add_argument("--chain-len", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--klog", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--mask", type=_parse_mask, action="append", default=[])
    parser.add_argument("--chain-cells", type=_parse_chain_cells, action="append", default=[],
                        help="chain:cells for a chain shorter than --chain-len")
    args = parser.parse_args(argv)
    cfg = CONFIGS[args.config]
    poly = DEFAULT_POLY[cfg.prpg_w] if args.poly is None else args.poly
    err = check_config(cfg, args.patterns, args.seed, poly, args.chain_len, args.klog)
    if err:
        print(f"error {ERR_NAMES[err]}")
        return 1
    sigs = run_behavioural(cfg, args.patterns, args.seed, poly, args.chain_len, args.klog, args.mask,
                           dict(args.chain_cells))
    digits = cfg.misr_w // 4
    print(f"final 0x{sigs.final:0{digits}x}")
    for j, sig in enumerate(sigs.checkpoints):
        print(f"ckpt {j} 0x{sig:0{digits}x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
