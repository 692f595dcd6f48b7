"""Alphecca-MBIST transaction-level reference model, from the specification: op streams, the
faulty SRAM behind the wrapper contract, the expected result and fail log of a TEST run, and the
JTAG register layouts."""

from collections import deque
from dataclasses import dataclass, field
from functools import cached_property
from pathlib import Path

import numpy as np


def clog2(n):
    return (n - 1).bit_length() if n > 1 else 0


# ---------------------------------------------------------------- fixed sizes and codes

MAX_OPS = 8
FIFO_DEPTH = 8
PAUSE_MAX = 24
PIPE_BASE = 4  # op issue to registered fail: PIPE_BASE + READ_LAT
DRAIN_CYCLES_MAX = 64
IDCODE = 0x1A1B1001

RESULT_W = 2
OP_IDX_W = 3
ELEM_IDX_W = 4
FAIL_CNT_W = 16
RUN_CNT_W = 8
SEQ_W = 16
PAUSE_W = 5
BG_W = 3
ALGO_W = 3
MODE_W = 2
STATE_W = 4
VERDICT_W = 3
ERR_W = 4
ACC_W = 7
RSTAT_W = 3
PROGRESS_W = 8
ALGO_OP_W = 2
DIAG_IDX_W = 8
DIAG_NUM_W = 5

RES_OK, RES_DROPPED_BUSY, RES_DROPPED_SHORT = 0, 1, 2

ALGO_MATS_PLUS = 0
ALGO_MARCH_C_MINUS = 1
ALGO_MARCH_SS = 2
ALGO_MARCH_LR = 3
ALGO_RETENTION = 4
ALGO_USER = 5

BG_CHECKER = 7

MODE_TEST, MODE_ANALYZE, MODE_REPAIR, MODE_VERIFY = 0, 1, 2, 3
PASS_TEST, PASS_VERIFY = 0, 1
SOURCE_TAP, SOURCE_POWER_UP = 0, 1

# What this build runs: TEST in log mode first. CHECK refuses the rest with BAD_MODE.
MODES_BUILT = (MODE_TEST,)
LOG_ALL_BUILT = False

ST_IDLE, ST_CHECK, ST_TEST, ST_DRAIN, ST_APPLY, ST_VERIFY, ST_DONE, ST_ABORT = range(8)

VERDICT_NONE, VERDICT_PASS, VERDICT_FAIL, VERDICT_REPAIRED, VERDICT_ERROR = range(5)

ERR_NONE = 0
ERR_NO_MEMS = 1
ERR_EMPTY_USER = 2
ERR_BAD_BG = 3
ERR_BAD_ALGO = 4
ERR_BAD_PAUSE = 5
ERR_BAD_MODE = 6
ERR_ACCESS = 7
ERR_ABORTED = 8

ACC_LOST_WRITE = 0
ACC_WRITE_BUSY = 1
ACC_TAP_RESET = 2
ACC_RUN_IGNORED = 3
ACC_BAD_CONTROL = 4
ACC_BAD_APPLY = 5
ACC_BAD_REPAIR = 6

RS_NONE, RS_CLEAN, RS_REPAIRABLE, RS_REPAIRED, RS_UNREPAIRABLE, RS_VERIFY_FAIL, RS_NO_SPARES = range(7)

ALGO_OP_NOP, ALGO_OP_WRITE, ALGO_OP_CLEAR = 0, 1, 2

DIAG_CLASS_LOG, DIAG_CLASS_COUNT, DIAG_CLASS_FIRST, DIAG_CLASS_SOLUTION = 0, 1, 2, 3

# March element (table entry and ALGO register)
ELEM_PAUSE_BIT = 0
ELEM_DOWN_BIT = 1
ELEM_NOPS_LSB = 2
ELEM_OPS_LSB = ELEM_NOPS_LSB + OP_IDX_W
ELEM_P_LSB = ELEM_OPS_LSB
ELEM_W = ELEM_OPS_LSB + 2 * MAX_OPS
OPF_WRITE_BIT = 0
OPF_DATA_BIT = 1

FAULT_CLASSES = ("SA", "TF", "WDF", "RDF", "DRDF", "IRF", "DRF", "SOF", "CFIN", "CFID", "CFST",
                 "AF_NONE", "AF_OTHER", "AF_MULTI", "ROW", "IO")
CELL_READ_CLASSES = ("RDF", "DRDF", "IRF", "DRF", "SOF")
CELL_WRITE_CLASSES = ("TF", "WDF")
COUPLING_CLASSES = ("CFIN", "CFID", "CFST")
AF_CLASSES = ("AF_NONE", "AF_OTHER", "AF_MULTI")


# ---------------------------------------------------------------- geometry and configurations


@dataclass(frozen=True)
class Geometry:
    words: int
    width: int
    mux: int
    spare_rows: int = 0
    spare_ios: int = 0
    read_lat: int = 1

    def __post_init__(self):
        for name in ("words", "mux"):
            value = getattr(self, name)
            if value < 1 or value & (value - 1):
                raise ValueError(f"{name} {value} is not a power of two")
        if self.words % self.mux:
            raise ValueError(f"{self.words} words do not fill rows of mux {self.mux}")
        if not 0 <= self.spare_rows <= 2 or not 0 <= self.spare_ios <= 2:
            raise ValueError("spare rows and spare IOs are 0..2")
        if self.read_lat not in (1, 2):
            raise ValueError("read latency is 1 or 2")
        if not 1 <= self.width or self.width + self.spare_ios > 64:
            raise ValueError("the model holds a physical word of width + spare IOs in 64 bits")

    @cached_property
    def rows(self):
        return self.words // self.mux

    @cached_property
    def mux_log2(self):
        return clog2(self.mux)

    @cached_property
    def row_log2(self):
        return clog2(self.rows)

    @cached_property
    def addr_w(self):
        return clog2(self.words)

    @cached_property
    def ios(self):
        """Physical IOs: W main then the spare IOs."""
        return self.width + self.spare_ios

    @cached_property
    def phys_rows(self):
        return self.rows + self.spare_rows

    @cached_property
    def phys_bit_lines(self):
        return self.ios * self.mux

    @cached_property
    def pipe_depth(self):
        return PIPE_BASE + self.read_lat

    @cached_property
    def ones(self):
        return (1 << self.width) - 1


MCU_GEOMS = [
    Geometry(4096, 32, 8, 2, 1, 1),
    Geometry(4096, 32, 8, 2, 1, 2),
    Geometry(1024, 32, 4, 1, 1, 1),
    Geometry(256, 16, 4, 0, 0, 1),
]
PAD_GEOMS = [Geometry(256, 8, 4, 1, 1, 1)]

CONFIGS = {
    "mcu": dict(num_mems=4, addr_w=12, data_w=32, row_w=9, spare_rows_max=2, spare_ios_max=1,
                user_elements=16, max_ops=MAX_OPS, fifo_depth=FIFO_DEPTH, log_depth=16, idcode=IDCODE,
                geoms=MCU_GEOMS),
    "pad": dict(num_mems=1, addr_w=8, data_w=8, row_w=6, spare_rows_max=1, spare_ios_max=1,
                user_elements=8, max_ops=MAX_OPS, fifo_depth=FIFO_DEPTH, log_depth=4, idcode=IDCODE,
                geoms=PAD_GEOMS),
}

_layouts = {}


def layout(cfg_name):
    """Field positions and lengths of one configuration, named as the shared definitions name
    them, from the maxima (specification, "JTAG registers")."""
    if cfg_name in _layouts:
        return _layouts[cfg_name]
    c = CONFIGS[cfg_name]
    nm, addr_w, data_w, row_w = c["num_mems"], c["addr_w"], c["data_w"], c["row_w"]
    f = {}
    f["MEM_IDX_W"] = clog2(nm) if nm > 1 else 1
    f["IO_W"] = clog2(data_w) if data_w > 1 else 1
    f["USER_IDX_W"] = clog2(c["user_elements"]) if c["user_elements"] > 1 else 1
    f["LOG_CNT_W"] = clog2(c["log_depth"] + 1)
    f["BG_IDX_MAX"] = f["IO_W"]
    # fail record
    f["FREC_PASS_BIT"] = 0
    f["FREC_ADDR_LSB"] = 1
    f["FREC_VEC_LSB"] = f["FREC_ADDR_LSB"] + addr_w
    f["FREC_ELEM_LSB"] = f["FREC_VEC_LSB"] + data_w
    f["FREC_OP_LSB"] = f["FREC_ELEM_LSB"] + ELEM_IDX_W
    f["FREC_BG_LSB"] = f["FREC_OP_LSB"] + OP_IDX_W
    f["FREC_W"] = f["FREC_BG_LSB"] + BG_W
    # log entry
    f["LOG_MEM_LSB"] = 0
    f["LOG_REC_LSB"] = f["MEM_IDX_W"]
    f["LOG_SEQ_LSB"] = f["LOG_REC_LSB"] + f["FREC_W"]
    f["LOG_W"] = f["LOG_SEQ_LSB"] + SEQ_W
    # repair word
    f["RW_APPLY_BIT"] = 0
    f["RW_ROW_SLOT_W"] = 1 + row_w
    f["RW_ROWS_LSB"] = 1
    f["RW_IO_SLOT_W"] = 1 + f["IO_W"]
    f["RW_IOS_LSB"] = f["RW_ROWS_LSB"] + c["spare_rows_max"] * f["RW_ROW_SLOT_W"]
    f["RWORD_W"] = f["RW_IOS_LSB"] + c["spare_ios_max"] * f["RW_IO_SLOT_W"]
    # CONFIG
    f["CFG_ALGO_LSB"] = 0
    f["CFG_MEM_EN_LSB"] = ALGO_W
    f["CFG_BG_LSB"] = f["CFG_MEM_EN_LSB"] + nm
    f["CFG_BG_SET_BIT"] = f["CFG_BG_LSB"] + BG_W
    f["CFG_ROW_FAST_BIT"] = f["CFG_BG_SET_BIT"] + 1
    f["CFG_PAUSE_LSB"] = f["CFG_ROW_FAST_BIT"] + 1
    f["CFG_MODE_LSB"] = f["CFG_PAUSE_LSB"] + PAUSE_W
    f["CFG_LOG_ALL_BIT"] = f["CFG_MODE_LSB"] + MODE_W
    f["CFG_LEN"] = f["CFG_LOG_ALL_BIT"] + 1
    # ALGO
    f["ALG_OP_LSB"] = 0
    f["ALG_INDEX_LSB"] = ALGO_OP_W
    f["ALG_LAST_BIT"] = f["ALG_INDEX_LSB"] + f["USER_IDX_W"]
    f["ALG_ELEM_LSB"] = f["ALG_LAST_BIT"] + 1
    f["ALG_LEN"] = f["ALG_ELEM_LSB"] + ELEM_W
    # CONTROL
    f["CTL_RUN_BIT"], f["CTL_STOP_BIT"], f["CTL_CLEAR_BIT"], f["CTL_APPLY_BIT"] = 0, 1, 2, 3
    f["CTL_LEN"] = 4
    # DIAG
    f["DIAG_INDEX_LSB"] = 0
    f["DIAG_POP_BIT"] = DIAG_IDX_W
    f["DIAG_POP_RUN_LSB"] = f["DIAG_POP_BIT"] + 1
    f["DIAG_POP_SEQ_LSB"] = f["DIAG_POP_RUN_LSB"] + RUN_CNT_W
    f["DIAG_UPD_LEN"] = f["DIAG_POP_SEQ_LSB"] + SEQ_W
    f["DLOG_VALID_BIT"] = 0
    f["DLOG_ENTRY_LSB"] = 1
    f["DLOG_RUN_LSB"] = f["DLOG_ENTRY_LSB"] + f["LOG_W"]
    f["DLOG_W"] = f["DLOG_RUN_LSB"] + RUN_CNT_W
    f["DCNT_TEST_LSB"] = 0
    f["DCNT_VERIFY_LSB"] = FAIL_CNT_W
    f["DCNT_W"] = 2 * FAIL_CNT_W
    f["DFIRST_VALID_BIT"] = 0
    f["DFIRST_REC_LSB"] = 1
    f["DFIRST_W"] = 1 + f["FREC_W"]
    f["DSOL_VALID_BIT"] = 0
    f["DSOL_FOUND_BIT"] = 1
    f["DSOL_WORD_LSB"] = 2
    f["DSOL_W"] = f["DSOL_WORD_LSB"] + f["RWORD_W"]
    f["DITEM_W"] = max(f["DLOG_W"], f["DCNT_W"], f["DFIRST_W"], f["DSOL_W"])
    f["DIAG_ECHO_LSB"] = RESULT_W
    f["DIAG_DATA_LSB"] = f["DIAG_ECHO_LSB"] + DIAG_IDX_W
    f["DIAG_LEN"] = f["DIAG_DATA_LSB"] + f["DITEM_W"]
    # REPAIR
    f["REP_MEM_LSB"] = 0
    f["REP_WRITE_BIT"] = f["MEM_IDX_W"]
    f["REP_WORD_LSB"] = f["REP_WRITE_BIT"] + 1
    f["REP_UPD_LEN"] = f["REP_WORD_LSB"] + f["RWORD_W"]
    f["REP_ECHO_LSB"] = RESULT_W
    f["REP_REG_LSB"] = f["REP_ECHO_LSB"] + f["MEM_IDX_W"]
    f["REP_UNVERIFIED_BIT"] = f["REP_REG_LSB"] + f["RWORD_W"]
    f["REP_LEN"] = f["REP_UNVERIFIED_BIT"] + 1
    # STATUS capture: result, then the status fields, then progress
    f["MSTAT_FAILED_BIT"] = 0
    f["MSTAT_RSTAT_LSB"] = 1
    f["MSTAT_UNVERIFIED_BIT"] = f["MSTAT_RSTAT_LSB"] + RSTAT_W
    f["MSTAT_W"] = f["MSTAT_UNVERIFIED_BIT"] + 1
    f["SW_STATE_LSB"] = 0
    f["SW_VERDICT_LSB"] = f["SW_STATE_LSB"] + STATE_W
    f["SW_ERR_CODE_LSB"] = f["SW_VERDICT_LSB"] + VERDICT_W
    f["SW_ACCESS_LSB"] = f["SW_ERR_CODE_LSB"] + ERR_W
    f["SW_SOURCE_BIT"] = f["SW_ACCESS_LSB"] + ACC_W
    f["SW_RUN_CNT_LSB"] = f["SW_SOURCE_BIT"] + 1
    f["SW_FUSE_ERR_BIT"] = f["SW_RUN_CNT_LSB"] + RUN_CNT_W
    f["SW_PASS_BIT"] = f["SW_FUSE_ERR_BIT"] + 1
    f["SW_MEM_LSB"] = f["SW_PASS_BIT"] + 1
    f["SW_FAILS_LSB"] = f["SW_MEM_LSB"] + nm * f["MSTAT_W"]
    f["SW_LOG_LEVEL_LSB"] = f["SW_FAILS_LSB"] + FAIL_CNT_W
    f["SW_LOG_OVF_BIT"] = f["SW_LOG_LEVEL_LSB"] + f["LOG_CNT_W"]
    f["SW_STAT_W"] = f["SW_LOG_OVF_BIT"] + 1
    f["STAT_FIELDS_LSB"] = RESULT_W
    f["STAT_PROGRESS_LSB"] = f["STAT_FIELDS_LSB"] + f["SW_STAT_W"]
    f["STAT_LEN"] = f["STAT_PROGRESS_LSB"] + PROGRESS_W
    _layouts[cfg_name] = f
    return f


def scan_lengths(cfg_name):
    """DR scan length of each private register: the longer of its update and capture."""
    f = layout(cfg_name)
    return dict(CONFIG=f["CFG_LEN"], ALGO=f["ALG_LEN"], CONTROL=f["CTL_LEN"], STATUS=f["STAT_LEN"],
                DIAG=max(f["DIAG_UPD_LEN"], f["DIAG_LEN"]), REPAIR=max(f["REP_UPD_LEN"], f["REP_LEN"]))


# ---------------------------------------------------------------- bit fields


def _put(value, lsb, width, name):
    value = int(value)
    if not 0 <= value < (1 << width):
        raise ValueError(f"{name} = {value} does not fit {width} bits")
    return value << lsb


def _get(bits, lsb, width):
    return (int(bits) >> lsb) & ((1 << width) - 1)


# ---------------------------------------------------------------- March elements


def element(pause=False, down=False, ops="r0,w1", p=0):
    """Table entry of a March element: ops such as "r0,w1" (read or write of data d), or a pause
    of 2^p cycles."""
    if pause:
        return (1 << ELEM_PAUSE_BIT) | _put(p, ELEM_P_LSB, PAUSE_W, "p")
    tokens = [t.strip() for t in ops.split(",") if t.strip()]
    if not 1 <= len(tokens) <= MAX_OPS:
        raise ValueError(f"an element has 1..{MAX_OPS} operations, not {len(tokens)}")
    value = (int(bool(down)) << ELEM_DOWN_BIT) | ((len(tokens) - 1) << ELEM_NOPS_LSB)
    for j, token in enumerate(tokens):
        if token not in ("r0", "r1", "w0", "w1"):
            raise ValueError(f"operation {token!r} is not r0, r1, w0 or w1")
        code = (int(token[0] == "w") << OPF_WRITE_BIT) | (int(token[1]) << OPF_DATA_BIT)
        value |= code << (ELEM_OPS_LSB + 2 * j)
    return value


@dataclass(frozen=True)
class Element:
    pause: bool
    down: bool
    p: int
    ops: tuple  # ((write, d), ...)


def decode_element(value):
    value = int(value)
    if not 0 <= value < (1 << ELEM_W):
        raise ValueError(f"element 0x{value:x} does not fit {ELEM_W} bits")
    if value >> ELEM_PAUSE_BIT & 1:
        return Element(True, False, _get(value, ELEM_P_LSB, PAUSE_W), ())
    nops = _get(value, ELEM_NOPS_LSB, OP_IDX_W) + 1
    ops = tuple(((value >> (ELEM_OPS_LSB + 2 * j + OPF_WRITE_BIT)) & 1,
                 (value >> (ELEM_OPS_LSB + 2 * j + OPF_DATA_BIT)) & 1) for j in range(nops))
    return Element(False, bool(value >> ELEM_DOWN_BIT & 1), 0, ops)


# Built-in table; the Retention pauses take p from CONFIG.pause.
BUILTIN = {
    ALGO_MATS_PLUS: [element(ops="w0"), element(ops="r0,w1"), element(down=True, ops="r1,w0")],
    ALGO_MARCH_C_MINUS: [element(ops="w0"), element(ops="r0,w1"), element(ops="r1,w0"),
                         element(down=True, ops="r0,w1"), element(down=True, ops="r1,w0"),
                         element(ops="r0")],
    ALGO_MARCH_SS: [element(ops="w0"), element(ops="r0,r0,w0,r0,w1"), element(ops="r1,r1,w1,r1,w0"),
                    element(down=True, ops="r0,r0,w0,r0,w1"), element(down=True, ops="r1,r1,w1,r1,w0"),
                    element(ops="r0")],
    ALGO_MARCH_LR: [element(ops="w0"), element(down=True, ops="r0,w1"), element(ops="r1,w0,r0,w1"),
                    element(ops="r1,w0"), element(ops="r0,w1,r1,w0"), element(ops="r0")],
    ALGO_RETENTION: [element(ops="w0"), element(pause=True), element(ops="r0,w1"), element(pause=True),
                     element(ops="r1")],
}


# ---------------------------------------------------------------- run configuration and CHECK


@dataclass
class RunConfig:
    algo: int
    mem_en: int
    bg: int = 0
    bg_set: bool = False
    row_fast: bool = False
    pause: int = 0
    mode: int = MODE_TEST
    log_all: bool = False
    user: list = field(default_factory=list)  # user table, elements as ints


def _validate(cfg_name, rc):
    c = CONFIGS[cfg_name]
    _put(rc.algo, 0, ALGO_W, "algo")
    _put(rc.mem_en, 0, c["num_mems"], "mem_en")
    _put(rc.bg, 0, BG_W, "bg")
    _put(rc.pause, 0, PAUSE_W, "pause")
    _put(rc.mode, 0, MODE_W, "mode")
    if len(rc.user) > c["user_elements"]:
        raise ValueError(f"user table of {len(rc.user)} elements, {cfg_name} holds {c['user_elements']}")
    for e in rc.user:
        decode_element(e)


def enabled(cfg_name, rc):
    return [k for k in range(CONFIGS[cfg_name]["num_mems"]) if rc.mem_en >> k & 1]


def widest(cfg_name, rc):
    return max(CONFIGS[cfg_name]["geoms"][k].width for k in enabled(cfg_name, rc))


def check_config(cfg_name, rc, access=0):
    """CHECK's error code, first match in the specification's order ("Run sequence")."""
    _validate(cfg_name, rc)
    if access & ((1 << ACC_W) - 1):
        return ERR_ACCESS
    if not enabled(cfg_name, rc):
        return ERR_NO_MEMS
    if rc.algo > ALGO_USER:
        return ERR_BAD_ALGO
    if rc.algo == ALGO_USER and not rc.user:
        return ERR_EMPTY_USER
    if rc.algo == ALGO_RETENTION and rc.pause > PAUSE_MAX:
        return ERR_BAD_PAUSE
    if rc.algo == ALGO_USER and any(el.pause and el.p > PAUSE_MAX for el in map(decode_element, rc.user)):
        return ERR_BAD_PAUSE
    if not rc.bg_set and rc.bg != BG_CHECKER and rc.bg > clog2(widest(cfg_name, rc)):
        return ERR_BAD_BG
    if rc.mode not in MODES_BUILT or (rc.log_all and not LOG_ALL_BUILT):
        return ERR_BAD_MODE
    return ERR_NONE


def run_elements(cfg_name, rc):
    """Decoded elements of the configured algorithm, pauses with their p."""
    if rc.algo == ALGO_USER:
        return [decode_element(e) for e in rc.user]
    elements = [decode_element(e) for e in BUILTIN[rc.algo]]
    return [Element(True, False, rc.pause, ()) if el.pause else el for el in elements]


def backgrounds(cfg_name, rc):
    """Background codes of the run in order: one, or the set 0..log2(Wmax) then the checkerboard."""
    if rc.bg_set:
        return list(range(clog2(widest(cfg_name, rc)) + 1)) + [BG_CHECKER]
    return [rc.bg]


def background_word(geom, code):
    """b0 or b_k of a collar of width W (a code past log2(W) gives b0); not the checkerboard."""
    if code == 0 or code > clog2(geom.width):
        return 0
    return sum(((i >> (code - 1)) & 1) << i for i in range(geom.width))


def data_word(geom, code, addr, d):
    """Word written or expected for data d at a logical address under background code."""
    if code == BG_CHECKER:
        row, col = addr >> geom.mux_log2, addr & (geom.mux - 1)
        bg = geom.ones if (row ^ col) & 1 else 0
    else:
        bg = background_word(geom, code)
    return bg ^ (geom.ones if d else 0)


def data_words(geom, codes, addrs, data):
    codes = np.asarray(codes)
    addrs = np.asarray(addrs, dtype=np.int64)
    ones = np.uint64(geom.ones)
    bg = np.zeros(codes.shape, dtype=np.uint64)
    for code in np.unique(codes).tolist():
        sel = codes == code
        if code == BG_CHECKER:
            a = addrs[sel]
            bg[sel] = (((a >> geom.mux_log2) ^ (a & (geom.mux - 1))) & 1).astype(np.uint64) * ones
        else:
            bg[sel] = np.uint64(background_word(geom, code))
    return bg ^ (np.asarray(data).astype(np.uint64) * ones)


# ---------------------------------------------------------------- op stream


@dataclass
class OpStream:
    """Every issued op in issue order; cycle 0 is the first issue cycle (the first op, or the first
    idle cycle of a leading pause)."""
    cycle: np.ndarray
    write: np.ndarray
    data: np.ndarray
    count: np.ndarray
    elem: np.ndarray
    op: np.ndarray
    bg: np.ndarray
    pauses: list  # (first idle cycle, cycles, element index, background code)
    issue_cycles: int  # op issue cycles: M x N x B + pauses
    words: int  # N, the counter's span
    elements: list
    bgs: list
    ends: list = field(default_factory=list)  # cycle after each element, backgrounds in turn

    def __len__(self):
        return len(self.cycle)

    def before(self, limit):
        """The ops issued before cycle `limit`, op issue stopping there (a STOP); the schedule's
        element ends stay, so that progress can be counted against the limit."""
        keep = self.cycle < limit
        arrays = {name: getattr(self, name)[keep] for name in ("cycle", "write", "data", "count", "elem", "op", "bg")}
        return OpStream(pauses=[p for p in self.pauses if p[0] < limit], issue_cycles=min(limit, self.issue_cycles),
                        words=self.words, elements=self.elements, bgs=self.bgs, ends=self.ends, **arrays)

    def expand(self, limit=1 << 22):
        """Per issue cycle: valid (False for pause cycles) and the op fields (0 when idle)."""
        if self.issue_cycles > limit:
            raise ValueError(f"{self.issue_cycles} cycles past the expansion limit {limit}")
        out = dict(valid=np.zeros(self.issue_cycles, dtype=bool))
        out["valid"][self.cycle] = True
        for name in ("write", "data", "count", "elem", "op", "bg"):
            values = getattr(self, name)
            column = np.zeros(self.issue_cycles, dtype=values.dtype)
            column[self.cycle] = values
            out[name] = column
        return out


def _schedule_check(cfg_name, rc):
    err = check_config(cfg_name, rc)
    if err not in (ERR_NONE, ERR_BAD_MODE):
        raise ValueError(f"configuration has no op stream: error {err}")


def op_stream(cfg_name, rc):
    """Op issue of one pass: for each background, element, count (up 0..N-1, down N-1..0) the
    element's ops in order, one per cycle with no bubble; a pause issues nothing for 2^p cycles."""
    _schedule_check(cfg_name, rc)
    geoms = CONFIGS[cfg_name]["geoms"]
    n_words = max(geoms[k].words for k in enabled(cfg_name, rc))
    elements = run_elements(cfg_name, rc)
    bgs = backgrounds(cfg_name, rc)
    parts = {name: [] for name in ("cycle", "write", "data", "count", "elem", "op", "bg")}
    pauses = []
    ends = []
    cycle = 0
    up = np.arange(n_words, dtype=np.int64)
    for code in bgs:
        for index, el in enumerate(elements):
            if el.pause:
                pauses.append((cycle, 1 << el.p, index, code))
                cycle += 1 << el.p
                ends.append(cycle)
                continue
            nops = len(el.ops)
            counts = up[::-1] if el.down else up
            total = n_words * nops
            parts["cycle"].append(cycle + np.arange(total, dtype=np.int64))
            parts["count"].append(np.repeat(counts, nops))
            parts["op"].append(np.tile(np.arange(nops, dtype=np.int64), n_words))
            parts["write"].append(np.tile(np.array([w for w, _ in el.ops], dtype=bool), n_words))
            parts["data"].append(np.tile(np.array([d for _, d in el.ops], dtype=np.uint8), n_words))
            parts["elem"].append(np.full(total, index, dtype=np.int64))
            parts["bg"].append(np.full(total, code, dtype=np.int64))
            cycle += total
            ends.append(cycle)
    empty = dict(cycle=np.int64, write=bool, data=np.uint8, count=np.int64, elem=np.int64, op=np.int64,
                 bg=np.int64)
    arrays = {name: np.concatenate(chunks) if chunks else np.zeros(0, dtype=empty[name])
              for name, chunks in parts.items()}
    return OpStream(pauses=pauses, issue_cycles=cycle, words=n_words, elements=elements, bgs=bgs, ends=ends,
                    **arrays)


def map_count(geom, count, row_fast):
    """Logical address of a counter value in this collar, None at or past its size."""
    if count >= geom.words:
        return None
    if row_fast:
        return ((count & (geom.rows - 1)) << geom.mux_log2) | (count >> geom.row_log2)
    return count


def map_counts(geom, counts, row_fast):
    """Vector map_count, -1 where the collar ignores the count."""
    counts = np.asarray(counts, dtype=np.int64)
    addr = np.full(counts.shape, -1, dtype=np.int64)
    ok = counts < geom.words
    c = counts[ok]
    addr[ok] = ((c & (geom.rows - 1)) << geom.mux_log2) | (c >> geom.row_log2) if row_fast else c
    return addr


@dataclass
class SramOps:
    """One collar's view of an op stream, per op: its logical address (-1: not performed) and the
    word written or expected."""
    addr: np.ndarray
    word: np.ndarray
    performed: np.ndarray


def sram_ops(stream, geom, row_fast):
    addr = map_counts(geom, stream.count, row_fast)
    performed = addr >= 0
    word = np.zeros(len(stream), dtype=np.uint64)
    word[performed] = data_words(geom, stream.bg[performed], addr[performed], stream.data[performed])
    return SramOps(addr, word, performed)


# ---------------------------------------------------------------- faults and files


@dataclass(frozen=True)
class Fault:
    cls: str
    a0: int = 0
    a1: int = 0
    a2: int = 0
    a3: int = 0
    value: int = 0
    param: int = 0

    def line(self):
        return f"{self.cls} {self.a0} {self.a1} {self.a2} {self.a3} {self.value} {self.param}"


def write_faults(path, faults):
    """Fault descriptor: one fault a line, CLASS A0 A1 A2 A3 VALUE PARAM in decimal."""
    Path(path).write_text("".join(f.line() + "\n" for f in faults))


def read_faults(path):
    faults = []
    for lineno, line in enumerate(Path(path).read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 7 or fields[0] not in FAULT_CLASSES or not all(v.isdigit() for v in fields[1:]):
            raise ValueError(f"{path}:{lineno}: not a fault descriptor line: {line!r}")
        faults.append(Fault(fields[0], *(int(v) for v in fields[1:])))
    return faults


def zeros_init(geom):
    return np.zeros((geom.phys_rows, geom.phys_bit_lines), dtype=np.uint8)


def ones_init(geom):
    return np.ones((geom.phys_rows, geom.phys_bit_lines), dtype=np.uint8)


def random_init(geom, seed):
    rng = np.random.default_rng(seed)
    return rng.integers(0, 2, (geom.phys_rows, geom.phys_bit_lines), dtype=np.uint8)


def _row_digits(geom):
    return -(-geom.phys_bit_lines // 4)


def write_init(path, geom, rows):
    """Initial content: one hex line per physical row, main rows then spare rows, bit line b at
    bit b (main bit lines, then spare IO c's bit line at column x at W x mux + c x mux + x)."""
    rows = _check_rows(geom, rows)
    digits = _row_digits(geom)
    lines = []
    for row in rows:
        value = int.from_bytes(np.packbits(row, bitorder="little").tobytes(), "little")
        lines.append(f"{value:0{digits}x}\n")
    Path(path).write_text("".join(lines))


def read_init(path, geom):
    lines = Path(path).read_text().splitlines()
    if len(lines) != geom.phys_rows:
        raise ValueError(f"{path}: {len(lines)} lines, the geometry has {geom.phys_rows} physical rows")
    nbytes = -(-geom.phys_bit_lines // 8)
    rows = np.zeros((geom.phys_rows, geom.phys_bit_lines), dtype=np.uint8)
    for r, line in enumerate(lines):
        text = line.strip()
        try:
            value = int(text, 16) if text and all(ch in "0123456789abcdefABCDEF" for ch in text) else None
        except ValueError:
            value = None
        if value is None or value >> geom.phys_bit_lines:
            raise ValueError(f"{path}:{r + 1}: not a row of {geom.phys_bit_lines} bits: {line!r}")
        bits = np.unpackbits(np.frombuffer(value.to_bytes(nbytes, "little"), dtype=np.uint8), bitorder="little")
        rows[r] = bits[:geom.phys_bit_lines]
    return rows


def _check_rows(geom, rows):
    rows = np.asarray(rows)
    if rows.shape != (geom.phys_rows, geom.phys_bit_lines):
        raise ValueError(f"content of shape {rows.shape}, the geometry is "
                         f"{(geom.phys_rows, geom.phys_bit_lines)} (physical rows, bit lines)")
    if ((rows != 0) & (rows != 1)).any():
        raise ValueError("content bits are 0 or 1")
    return rows.astype(np.uint8)


# ---------------------------------------------------------------- the faulty SRAM


class SramModel:
    """The integrator's wrapper (specification, "The SRAM wrapper contract") with the fault table
    ("Fault models"). A physical word is one {row, column}: bit io is the cell on bit line
    io x mux + column, io 0..W-1 the main IOs, W + c spare IO c."""

    def __init__(self, geom, faults=(), init=None):
        self.geom = geom
        self._mux, self._mux_log2, self._words, self._ones = geom.mux, geom.mux_log2, geom.words, geom.ones
        self.latch = 0  # sense latch of each data IO; kept across runs
        self._phys = [0] * (geom.phys_rows * geom.mux)
        self._load_cycle = 0
        self._last_write = {}
        self.repair()
        self.faults = list(faults)
        self.load_init(init)

    # ---- content

    def load_init(self, init=None, cycle=0):
        """Physical content from rows [physical rows, bit lines] of 0/1, an init file or None
        (zeros). Resets the cells' write times to cycle; the sense latch stays."""
        g = self.geom
        if init is None:
            rows = zeros_init(g)
        elif isinstance(init, (str, Path)):
            rows = read_init(init, g)
        else:
            rows = _check_rows(g, init)
        cells = rows.reshape(g.phys_rows, g.ios, g.mux).transpose(0, 2, 1).astype(np.uint64)
        weights = np.left_shift(np.uint64(1), np.arange(g.ios, dtype=np.uint64))
        words = (cells * weights).sum(axis=2, dtype=np.uint64)
        self._phys = [int(v) for v in words.reshape(-1)]
        self._load_cycle = cycle
        self._last_write = {}
        self._enforce_all()

    def rows(self):
        """Physical content as rows [physical rows, bit lines] of 0/1."""
        g = self.geom
        words = np.array(self._phys, dtype=np.uint64).reshape(g.phys_rows, g.mux)
        bits = (words[:, :, None] >> np.arange(g.ios, dtype=np.uint64)) & np.uint64(1)
        return bits.transpose(0, 2, 1).reshape(g.phys_rows, g.phys_bit_lines).astype(np.uint8)

    def cell(self, row, bl):
        pw, bit = self._cell(row, bl)
        return (self._phys[pw] >> bit) & 1

    def _cell(self, row, bl):
        g = self.geom
        if not (0 <= row < g.phys_rows and 0 <= bl < g.phys_bit_lines):
            raise ValueError(f"cell ({row}, {bl}) outside {g.phys_rows} rows x {g.phys_bit_lines} bit lines")
        return row * g.mux + bl % g.mux, bl // g.mux

    # ---- repair port

    def repair(self, rows=(), ios=()):
        """Repair port: per spare row (en, row), per spare IO (en, IO). A repaired row goes to its
        spare row, then bit i comes from the spare IO column if IO i is repaired; with two spares
        on one row or IO the lower index wins."""
        g = self.geom
        rows, ios = list(rows), list(ios)
        if len(rows) > g.spare_rows or len(ios) > g.spare_ios:
            raise ValueError(f"{len(rows)} row and {len(ios)} IO slots for {g.spare_rows} and {g.spare_ios} spares")
        self.rep_rows = rows + [(0, 0)] * (g.spare_rows - len(rows))
        self.rep_ios = ios + [(0, 0)] * (g.spare_ios - len(ios))
        self._row_map = {}
        for r, (en, row) in enumerate(self.rep_rows):
            if en and row < g.rows and row not in self._row_map:
                self._row_map[row] = g.rows + r
        io_map = {}
        for c, (en, io) in enumerate(self.rep_ios):
            if en and io < g.width and io not in io_map:
                io_map[io] = g.width + c
        self._io_pairs = sorted(io_map.items())
        repaired = sum(1 << i for i in io_map)
        self._sel_main = g.ones & ~repaired
        self._io_of_bit = {i: i for i in range(g.width) if not repaired >> i & 1}
        self._io_of_bit.update({src: i for i, src in self._io_pairs})
        self._sel_phys = self._scatter(g.ones)
        self._row_lut = np.arange(g.rows, dtype=np.int64)
        for row, pr in self._row_map.items():
            self._row_lut[row] = pr

    def repair_word(self, cfg_name, word):
        """Drive the port from a repair register (apply 0: port off); slots past this SRAM's
        spares are not wired."""
        fields = unpack_repair_word(cfg_name, word)
        if not fields["apply"]:
            self.repair()
        else:
            self.repair(fields["rows"][:self.geom.spare_rows], fields["ios"][:self.geom.spare_ios])

    def _pw(self, addr):
        row = addr >> self._mux_log2
        return self._row_map.get(row, row) * self._mux + (addr & (self._mux - 1))

    def _gather(self, p):
        w = p & self._sel_main
        for i, src in self._io_pairs:
            w |= ((p >> src) & 1) << i
        return w

    def _scatter(self, word):
        p = word & self._sel_main
        for i, src in self._io_pairs:
            p |= ((word >> i) & 1) << src
        return p

    def logical_words(self):
        """Every address's word as a fault-free read sees it now (uint64 [words])."""
        g = self.geom
        addr = np.arange(g.words, dtype=np.int64)
        pw = self._row_lut[addr >> g.mux_log2] * g.mux + (addr & (g.mux - 1))
        p = np.array(self._phys, dtype=np.uint64)[pw]
        w = p & np.uint64(self._sel_main)
        for i, src in self._io_pairs:
            w |= ((p >> np.uint64(src)) & np.uint64(1)) << np.uint64(i)
        return w

    def _store(self, addr, word):
        """Fault-free write of a whole word (a replay of an address no fault reaches)."""
        pw = self._pw(addr)
        self._phys[pw] = (self._phys[pw] & ~self._sel_phys) | self._scatter(word)

    # ---- faults

    @property
    def faults(self):
        return tuple(self._faults)  # assign a new list to change them

    @faults.setter
    def faults(self, faults):
        g = self.geom
        self._faults = list(faults)
        self._stuck = {}  # pw -> (mask, value)
        self._stuck_all = (0, 0)  # stuck IOs, every row
        self._cell_faults = {}  # pw -> [(bit, fault)]
        self._couplings = []  # (cls, aggressor pw, bit, victim pw, bit, trigger, value)
        self._af = {}  # addr -> (cls, addr2)
        for f in self._faults:
            if f.cls not in FAULT_CLASSES:
                raise ValueError(f"unknown fault class {f.cls!r}")
            if f.cls in ("SA", "TF", "DRF", "ROW", "IO", "CFIN") and f.value not in (0, 1):
                raise ValueError(f"{f.line()}: value is 0 or 1")
            if f.cls in ("CFID", "CFST") and not 0 <= f.value <= 3:
                raise ValueError(f"{f.line()}: value is t + 2v or s + 2v, 0..3")
            if f.cls == "SA":
                pw, bit = self._cell(f.a0, f.a1)
                self._stick(pw, 1 << bit, f.value)
            elif f.cls in CELL_READ_CLASSES or f.cls in CELL_WRITE_CLASSES:
                pw, bit = self._cell(f.a0, f.a1)
                self._cell_faults.setdefault(pw, []).append((bit, f))
            elif f.cls in COUPLING_CLASSES:
                pwa, ba = self._cell(f.a0, f.a1)
                pwv, bv = self._cell(f.a2, f.a3)
                if (pwa, ba) == (pwv, bv):
                    raise ValueError(f"{f.line()}: aggressor and victim are one cell")
                trigger, value = (f.value, 0) if f.cls == "CFIN" else (f.value & 1, f.value >> 1)
                self._couplings.append((f.cls, pwa, ba, pwv, bv, trigger, value))
            elif f.cls in AF_CLASSES:
                for a in (f.a0, f.a1) if f.cls != "AF_NONE" else (f.a0,):
                    if not 0 <= a < g.words:
                        raise ValueError(f"{f.line()}: address {a} outside {g.words} words")
                self._af.setdefault(f.a0, (f.cls, f.a1))
            elif f.cls == "ROW":
                if not 0 <= f.a0 < g.phys_rows:
                    raise ValueError(f"{f.line()}: row outside {g.phys_rows} physical rows")
                for x in range(g.mux):
                    self._stick(f.a0 * g.mux + x, (1 << g.ios) - 1, f.value)
            elif f.cls == "IO":
                if not 0 <= f.a0 < g.ios:
                    raise ValueError(f"{f.line()}: IO outside {g.ios} physical IOs")
                mask, value = self._stuck_all
                bit = 1 << f.a0
                self._stuck_all = (mask | bit, (value & ~bit) | (bit if f.value else 0))
        self._enforce_all()

    def _stick(self, pw, bits, v):
        mask, value = self._stuck.get(pw, (0, 0))
        self._stuck[pw] = (mask | bits, (value & ~bits) | (bits if v else 0))

    def _enforce(self, pw, p):
        mask, value = self._stuck_all
        p = (p & ~mask) | value
        if pw in self._stuck:
            mask, value = self._stuck[pw]
            p = (p & ~mask) | value
        return p

    def _enforce_all(self):
        if self._stuck_all[0] or self._stuck:
            self._phys = [self._enforce(pw, p) for pw, p in enumerate(self._phys)]

    def relevant_addresses(self):
        """Logical addresses whose access can meet a fault under the present steering; None when
        every address can (a stuck IO that reads select)."""
        g = self.geom
        if self._stuck_all[0] & self._sel_phys:
            return None
        pws = set(self._stuck) | set(self._cell_faults)
        for _, pwa, _, pwv, _, _, _ in self._couplings:
            pws |= {pwa, pwv}
        spare_of = {pr: row for row, pr in self._row_map.items()}
        addrs = set()
        for pw in pws:
            pr, x = divmod(pw, g.mux)
            if pr < g.rows:
                if pr in self._row_map:
                    continue
                row = pr
            elif pr in spare_of:
                row = spare_of[pr]
            else:
                continue
            addrs.add(row * g.mux + x)
        for a, (cls, a2) in self._af.items():
            addrs.add(a)
            if cls != "AF_NONE":
                addrs.add(a2)
        return addrs

    def _targets(self, addr):
        hit = self._af.get(addr)
        if hit is None:
            return (addr,)
        cls, a2 = hit
        if cls == "AF_NONE":
            return ()
        if cls == "AF_OTHER":
            return (a2,)
        return (addr,) if a2 == addr else (addr, a2)

    def _snapshot(self, pws):
        if not self._couplings:
            return None
        return {k: (self._phys[cf[1]] >> cf[2]) & 1 for k, cf in enumerate(self._couplings)
                if cf[0] != "CFST" and cf[1] in pws}

    def _after_op(self, before):
        """Coupling after the operation completes: transitions the op itself made (couplings do
        not chain within one op), then state coupling."""
        if before is None:
            return
        fired = []
        for k, was in before.items():
            cls, pwa, ba, pwv, bv, trigger, value = self._couplings[k]
            now = (self._phys[pwa] >> ba) & 1
            if now != was and now == trigger:
                fired.append((cls, pwv, bv, value))
        for cls, pwv, bv, value in fired:
            p = self._phys[pwv]
            p = p ^ (1 << bv) if cls == "CFIN" else (p & ~(1 << bv)) | (value << bv)
            self._phys[pwv] = self._enforce(pwv, p)
        self.apply_state_coupling()

    def apply_state_coupling(self):
        for cls, pwa, ba, pwv, bv, state, value in self._couplings:
            if cls == "CFST" and (self._phys[pwa] >> ba) & 1 == state:
                self._phys[pwv] = self._enforce(pwv, (self._phys[pwv] & ~(1 << bv)) | (value << bv))

    # ---- operations

    def write(self, addr, word, mask=None, cycle=0):
        if not 0 <= addr < self._words:
            raise ValueError(f"address {addr} outside {self._words} words")
        targets = tuple(self._pw(a) for a in self._targets(addr))
        before = self._snapshot(targets)
        pdata = self._scatter(word & self._ones)
        pmask = self._sel_phys if mask is None else self._scatter(mask & self._ones)
        for pw in targets:
            old = self._phys[pw]
            new = (old & ~pmask) | (pdata & pmask)
            for bit, f in self._cell_faults.get(pw, ()):
                b = 1 << bit
                if not pmask & b:
                    continue
                if f.cls == "TF" and (old & b) != (f.value << bit) and (pdata & b) == (f.value << bit):
                    new = (new & ~b) | (old & b)  # the transition to v fails
                elif f.cls == "WDF" and not (old ^ pdata) & b:
                    new ^= b  # a non-transition write flips the cell
                elif f.cls == "DRF":
                    self._last_write[(pw, bit)] = cycle
            self._phys[pw] = self._enforce(pw, new)
        self._after_op(before)

    def read(self, addr, cycle=0):
        if not 0 <= addr < self._words:
            raise ValueError(f"address {addr} outside {self._words} words")
        targets = tuple(self._pw(a) for a in self._targets(addr))
        before = self._snapshot(targets)
        sel = self._sel_phys
        value = self._ones  # no cell: precharged bit lines; two cells: the AND
        for pw in targets:
            cur = self._phys[pw]
            out = cur
            for bit, f in self._cell_faults.get(pw, ()):
                b = 1 << bit
                if not sel & b:
                    continue
                if f.cls == "DRF":
                    written = self._last_write.get((pw, bit), self._load_cycle)
                    if cycle - written >= f.param and (cur & b) != (f.value << bit):
                        cur = (cur & ~b) | (f.value << bit)  # leaked: returns and holds v
                        out = (out & ~b) | (f.value << bit)
                elif f.cls == "RDF":
                    cur ^= b
                    out = (out & ~b) | (cur & b)
                elif f.cls == "DRDF":
                    cur ^= b
                elif f.cls == "IRF":
                    out ^= b
                elif f.cls == "SOF":
                    out = (out & ~b) | (((self.latch >> self._io_of_bit[bit]) & 1) << bit)
            self._phys[pw] = self._enforce(pw, cur)
            value &= self._gather(out)
        self.latch = value
        self._after_op(before)
        return value


# ---------------------------------------------------------------- one SRAM through a pass


@dataclass
class SramRun:
    """The performed ops of one collar in issue order (index into the stream), what each read
    returned and its fail vector."""
    index: np.ndarray
    addr: np.ndarray
    word: np.ndarray
    write: np.ndarray
    cycle: np.ndarray
    read: np.ndarray
    vec: np.ndarray
    fail: np.ndarray


def sram_run(sram, stream, row_fast, exact=False):
    """Apply the stream's ops to the SRAM model. Addresses no fault can reach are computed as
    arrays (a read returns the last write or the initial word); the others go op by op through
    the model, with the sense latch set from the read before. exact=True takes every op one by
    one (a slow reference for the fast path)."""
    ops = sram_ops(stream, sram.geom, row_fast)
    index = np.nonzero(ops.performed)[0]
    addr, word = ops.addr[index], ops.word[index]
    write, cycle = stream.write[index], stream.cycle[index]
    n = len(index)
    if n == 0:
        empty = np.zeros(0, dtype=np.uint64)
        return SramRun(index, addr, word, write, cycle, empty, empty, np.zeros(0, dtype=bool))
    pos = np.arange(n)
    # last write before each op, per address
    order = np.lexsort((pos, addr))
    addr_sorted = addr[order]
    last = np.maximum.accumulate(np.where(write[order], pos, -1))
    starts = np.r_[True, addr_sorted[1:] != addr_sorted[:-1]]
    group = np.maximum.accumulate(np.where(starts, pos, 0))
    init_words = sram.logical_words()
    value_sorted = np.where(last >= group, word[order][np.maximum(last, 0)], init_words[addr_sorted])
    read = np.empty(n, dtype=np.uint64)
    read[order] = value_sorted
    relevant = None if exact else sram.relevant_addresses()
    rel = np.ones(n, dtype=bool) if relevant is None else np.isin(addr, np.fromiter(relevant, np.int64))
    reads = np.nonzero(~write)[0]
    prev_read = np.r_[-1, np.maximum.accumulate(np.where(~write, pos, -1))[:-1]]
    latch0 = sram.latch
    rel_index = np.nonzero(rel)[0]
    if rel_index.size == 0 or rel_index[0] != 0:
        sram.apply_state_coupling()  # after the first op, which touched no faulty cell
    rel_addr, rel_word = addr[rel_index].tolist(), word[rel_index].tolist()
    rel_write, rel_cycle, rel_prev = write[rel_index].tolist(), cycle[rel_index].tolist(), prev_read[rel_index].tolist()
    read_list = read.tolist()  # in step with the exact reads, for the sense latch
    for n_op, i in enumerate(rel_index.tolist()):
        if rel_write[n_op]:
            sram.write(rel_addr[n_op], rel_word[n_op], None, rel_cycle[n_op])
        else:
            p = rel_prev[n_op]
            sram.latch = read_list[p] if p >= 0 else latch0
            read_list[i] = sram.read(rel_addr[n_op], rel_cycle[n_op])
    read = np.array(read_list, dtype=np.uint64)
    # contents of the addresses replayed as arrays: their last write
    plain_writes = np.nonzero(write & ~rel)[0]
    if plain_writes.size:
        rev = plain_writes[::-1]
        _, first = np.unique(addr[rev], return_index=True)
        for i in rev[first].tolist():
            sram._store(int(addr[i]), int(word[i]))
    sram.latch = int(read[reads[-1]]) if reads.size else latch0
    vec = np.where(write, np.uint64(0), word ^ read)
    return SramRun(index, addr, word, write, cycle, read, vec, vec != 0)


# ---------------------------------------------------------------- fail FIFOs, drain and log


def drain_log(fails, depths, fifo_depth=FIFO_DEPTH):
    """Log order of the fail records. fails[k]: [(issue cycle, payload)] of collar k in issue
    order; depths[k]: its P. A fail registered at edge f = issue + P enters the FIFO at f + 1 if
    there is room after that edge's pop, else it is dropped; each edge the drain takes the head of
    the lowest-index FIFO whose head entered at an earlier edge. Returns ([(k, payload, edge)],
    drops per collar)."""
    n = len(fails)
    pushes = [[(c + depths[k] + 1, payload) for c, payload in fails[k]] for k in range(n)]
    nxt = [0] * n
    fifos = [deque() for _ in range(n)]
    drops = [0] * n
    out = []
    pending = [k for k in range(n) if pushes[k]]
    if not pending:
        return out, drops
    edge = min(pushes[k][0][0] for k in pending)
    while True:
        for k in range(n):
            if fifos[k]:
                out.append((k, fifos[k].popleft(), edge))
                break
        for k in range(n):
            if nxt[k] < len(pushes[k]) and pushes[k][nxt[k]][0] == edge:
                if len(fifos[k]) < fifo_depth:
                    fifos[k].append(pushes[k][nxt[k]][1])
                else:
                    drops[k] += 1
                nxt[k] += 1
        if any(fifos):
            edge += 1
            continue
        waiting = [pushes[k][nxt[k]][0] for k in range(n) if nxt[k] < len(pushes[k])]
        if not waiting:
            return out, drops
        edge = min(waiting)


# ---------------------------------------------------------------- a TEST run


@dataclass
class Result:
    error: int
    verdict: int
    failed: list
    counts: list  # [test, verify] per SRAM
    total: int
    first: list  # [record or None per pass] per SRAM
    log: list  # dict(mem, pass, addr, vec, elem, op, bg, seq) in log order
    log_level: int
    log_ovf: bool
    progress: int
    issue_cycles: int
    sense_latches: list
    fifo_drops: list = field(default_factory=list)  # per SRAM, fails dropped at a full FIFO
    log_discards: int = 0  # records drained past a full log
    end_edge: int = 0  # last compare or drain edge, from issue cycle 0
    srams: list = field(default_factory=list)  # the SRAM models after the run


def _saturate(n):
    return min(n, (1 << FAIL_CNT_W) - 1)


def run_test(cfg_name, run_config, inits=None, faults=None, sense_latches=None, repairs=None, access=0,
             exact=False, issue_limit=None):
    """Expected result of one run: inits and faults per SRAM (None: zeros, none), sense latches
    from the run before (None: 0), repair registers as held (None: none applied), the access
    flags CHECK sees. issue_limit: a STOP ends op issue at that issue cycle; the result is ERROR
    ABORTED with the fails of the ops issued before it, every record drained, as held when the
    STOP comes long enough after the last of them (the caller keeps it clear of fails)."""
    c = CONFIGS[cfg_name]
    nm, geoms = c["num_mems"], c["geoms"]
    inits = list(inits) if inits is not None else [None] * nm
    faults = list(faults) if faults is not None else [[] for _ in range(nm)]
    latches = list(sense_latches) if sense_latches is not None else [0] * nm
    repairs = list(repairs) if repairs is not None else [0] * nm
    if not len(inits) == len(faults) == len(latches) == len(repairs) == nm:
        raise ValueError(f"{cfg_name} has {nm} SRAMs: give inits, faults, latches and repairs for each")
    srams = []
    for k in range(nm):
        sram = SramModel(geoms[k], faults[k] or ())
        sram.repair_word(cfg_name, repairs[k])
        sram.load_init(inits[k])
        sram.latch = latches[k]
        srams.append(sram)
    error = check_config(cfg_name, run_config, access)
    result = Result(error=error, verdict=VERDICT_ERROR, failed=[False] * nm, counts=[[0, 0] for _ in range(nm)],
                    total=0, first=[[None, None] for _ in range(nm)], log=[], log_level=0, log_ovf=False,
                    progress=0, issue_cycles=0, sense_latches=latches, fifo_drops=[0] * nm, srams=srams)
    if error:
        return result
    stream = op_stream(cfg_name, run_config)
    if issue_limit is not None:
        stream = stream.before(issue_limit)
    fails = [[] for _ in range(nm)]
    records = {}
    end_edge = 0
    for k in enabled(cfg_name, run_config):
        run = sram_run(srams[k], stream, run_config.row_fast, exact)
        hits = np.nonzero(run.fail)[0]
        for j in hits.tolist():
            fails[k].append((int(run.cycle[j]), j))
        records[k] = run
        result.counts[k][PASS_TEST] = _saturate(len(hits))
        result.failed[k] = bool(hits.size)
        if hits.size:
            result.first[k][PASS_TEST] = _record(stream, run, int(hits[0]), PASS_TEST)
        if run.cycle.size:
            end_edge = max(end_edge, int(run.cycle[-1]) + geoms[k].pipe_depth)
    result.total = _saturate(sum(len(f) for f in fails))
    drained, result.fifo_drops = drain_log(fails, [g.pipe_depth for g in geoms], c["fifo_depth"])
    depth = c["log_depth"]
    for seq, (k, j, _) in enumerate(drained[:depth]):
        entry = dict(mem=k, **_record(stream, records[k], j, PASS_TEST), seq=seq)
        result.log.append(entry)
    if drained:
        end_edge = max(end_edge, drained[-1][2])
    result.log_discards = max(0, len(drained) - depth)
    result.log_level = len(result.log)
    result.log_ovf = bool(result.log_discards or any(result.fifo_drops))
    result.verdict = VERDICT_FAIL if any(result.failed) else VERDICT_PASS
    result.progress = (len(stream.elements) * len(stream.bgs)) & ((1 << PROGRESS_W) - 1)
    if issue_limit is not None:
        result.error = ERR_ABORTED
        result.verdict = VERDICT_ERROR
        result.progress = sum(end <= issue_limit for end in stream.ends) & ((1 << PROGRESS_W) - 1)
    result.issue_cycles = stream.issue_cycles
    result.sense_latches = [s.latch for s in srams]
    result.end_edge = end_edge
    return result


def _record(stream, run, j, pass_):
    i = int(run.index[j])
    return {"pass": pass_, "addr": int(run.addr[j]), "vec": int(run.vec[j]), "elem": int(stream.elem[i]),
            "op": int(stream.op[i]), "bg": int(stream.bg[i])}


# ---------------------------------------------------------------- register packers and decoders


def pack_config(cfg_name, rc):
    f = layout(cfg_name)
    _validate(cfg_name, rc)
    return (_put(rc.algo, f["CFG_ALGO_LSB"], ALGO_W, "algo")
            | _put(rc.mem_en, f["CFG_MEM_EN_LSB"], CONFIGS[cfg_name]["num_mems"], "mem_en")
            | _put(rc.bg, f["CFG_BG_LSB"], BG_W, "bg")
            | _put(int(bool(rc.bg_set)), f["CFG_BG_SET_BIT"], 1, "bg_set")
            | _put(int(bool(rc.row_fast)), f["CFG_ROW_FAST_BIT"], 1, "row_fast")
            | _put(rc.pause, f["CFG_PAUSE_LSB"], PAUSE_W, "pause")
            | _put(rc.mode, f["CFG_MODE_LSB"], MODE_W, "mode")
            | _put(int(bool(rc.log_all)), f["CFG_LOG_ALL_BIT"], 1, "log_all"))


def unpack_config(cfg_name, bits):
    f = layout(cfg_name)
    return RunConfig(algo=_get(bits, f["CFG_ALGO_LSB"], ALGO_W),
                     mem_en=_get(bits, f["CFG_MEM_EN_LSB"], CONFIGS[cfg_name]["num_mems"]),
                     bg=_get(bits, f["CFG_BG_LSB"], BG_W), bg_set=bool(_get(bits, f["CFG_BG_SET_BIT"], 1)),
                     row_fast=bool(_get(bits, f["CFG_ROW_FAST_BIT"], 1)),
                     pause=_get(bits, f["CFG_PAUSE_LSB"], PAUSE_W), mode=_get(bits, f["CFG_MODE_LSB"], MODE_W),
                     log_all=bool(_get(bits, f["CFG_LOG_ALL_BIT"], 1)))


def pack_algo(cfg_name, op, index=0, last=False, elem=0):
    f = layout(cfg_name)
    return (_put(op, f["ALG_OP_LSB"], ALGO_OP_W, "op") | _put(index, f["ALG_INDEX_LSB"], f["USER_IDX_W"], "index")
            | _put(int(bool(last)), f["ALG_LAST_BIT"], 1, "last") | _put(elem, f["ALG_ELEM_LSB"], ELEM_W, "element"))


def user_table_scans(cfg_name, elements):
    """ALGO updates that load a user table (after a CONFIG, which empties it)."""
    n = len(elements)
    return [pack_algo(cfg_name, ALGO_OP_WRITE, i, i == n - 1, e) for i, e in enumerate(elements)]


def pack_control(cfg_name, run=False, stop=False, clear=False, apply=False):
    f = layout(cfg_name)
    return ((int(bool(run)) << f["CTL_RUN_BIT"]) | (int(bool(stop)) << f["CTL_STOP_BIT"])
            | (int(bool(clear)) << f["CTL_CLEAR_BIT"]) | (int(bool(apply)) << f["CTL_APPLY_BIT"]))


def diag_index(cls, number):
    return _put(cls, DIAG_NUM_W, DIAG_IDX_W - DIAG_NUM_W, "class") | _put(number, 0, DIAG_NUM_W, "number")


def pack_diag(cfg_name, index, pop=False, pop_run=0, pop_seq=0):
    f = layout(cfg_name)
    return (_put(index, f["DIAG_INDEX_LSB"], DIAG_IDX_W, "index") | _put(int(bool(pop)), f["DIAG_POP_BIT"], 1, "pop")
            | _put(pop_run, f["DIAG_POP_RUN_LSB"], RUN_CNT_W, "pop_run")
            | _put(pop_seq, f["DIAG_POP_SEQ_LSB"], SEQ_W, "pop_seq"))


def repair_word(cfg_name, apply, rows=(), ios=()):
    """Repair word in the maxima's layout: apply, per spare row slot (en, row), per spare IO
    slot (en, IO); missing slots are 0."""
    c, f = CONFIGS[cfg_name], layout(cfg_name)
    rows, ios = list(rows), list(ios)
    if len(rows) > c["spare_rows_max"] or len(ios) > c["spare_ios_max"]:
        raise ValueError(f"{cfg_name} words have {c['spare_rows_max']} row and {c['spare_ios_max']} IO slots")
    word = _put(int(bool(apply)), f["RW_APPLY_BIT"], 1, "apply")
    for r, (en, row) in enumerate(rows):
        lsb = f["RW_ROWS_LSB"] + r * f["RW_ROW_SLOT_W"]
        word |= _put(int(bool(en)), lsb, 1, "en") | _put(row, lsb + 1, c["row_w"], "row")
    for s, (en, io) in enumerate(ios):
        lsb = f["RW_IOS_LSB"] + s * f["RW_IO_SLOT_W"]
        word |= _put(int(bool(en)), lsb, 1, "en") | _put(io, lsb + 1, f["IO_W"], "io")
    return word


def unpack_repair_word(cfg_name, word):
    c, f = CONFIGS[cfg_name], layout(cfg_name)
    rows = []
    for r in range(c["spare_rows_max"]):
        lsb = f["RW_ROWS_LSB"] + r * f["RW_ROW_SLOT_W"]
        rows.append((_get(word, lsb, 1), _get(word, lsb + 1, c["row_w"])))
    ios = []
    for s in range(c["spare_ios_max"]):
        lsb = f["RW_IOS_LSB"] + s * f["RW_IO_SLOT_W"]
        ios.append((_get(word, lsb, 1), _get(word, lsb + 1, f["IO_W"])))
    return dict(apply=_get(word, f["RW_APPLY_BIT"], 1), rows=rows, ios=ios)


def repair_word_valid(cfg_name, mem, word):
    """The REPAIR write rule: SRAM index below NUM_MEMS; in every slot within that SRAM's spare
    counts the row below its rows and the IO below its width, enabled or not (the register keeps
    only those bits); every slot past its counts all 0; no two enabled slots on one row or IO."""
    c = CONFIGS[cfg_name]
    if not 0 <= mem < c["num_mems"] or not 0 <= word < (1 << layout(cfg_name)["RWORD_W"]):
        return False
    geom = c["geoms"][mem]
    fields = unpack_repair_word(cfg_name, word)
    for r, (en, row) in enumerate(fields["rows"]):
        if (r >= geom.spare_rows and (en or row)) or (r < geom.spare_rows and row >= geom.rows):
            return False
    for s, (en, io) in enumerate(fields["ios"]):
        if (s >= geom.spare_ios and (en or io)) or (s < geom.spare_ios and io >= geom.width):
            return False
    rows = [row for en, row in fields["rows"] if en]
    ios = [io for en, io in fields["ios"] if en]
    return len(set(rows)) == len(rows) and len(set(ios)) == len(ios)


def pack_repair(cfg_name, mem, write, word=0):
    f = layout(cfg_name)
    return (_put(mem, f["REP_MEM_LSB"], f["MEM_IDX_W"], "mem") | _put(int(bool(write)), f["REP_WRITE_BIT"], 1, "write")
            | _put(word, f["REP_WORD_LSB"], f["RWORD_W"], "word"))


def pack_record(cfg_name, rec):
    c, f = CONFIGS[cfg_name], layout(cfg_name)
    return (_put(rec["pass"], f["FREC_PASS_BIT"], 1, "pass")
            | _put(rec["addr"], f["FREC_ADDR_LSB"], c["addr_w"], "addr")
            | _put(rec["vec"], f["FREC_VEC_LSB"], c["data_w"], "vec")
            | _put(rec["elem"], f["FREC_ELEM_LSB"], ELEM_IDX_W, "elem")
            | _put(rec["op"], f["FREC_OP_LSB"], OP_IDX_W, "op") | _put(rec["bg"], f["FREC_BG_LSB"], BG_W, "bg"))


def unpack_record(cfg_name, bits):
    c, f = CONFIGS[cfg_name], layout(cfg_name)
    return {"pass": _get(bits, f["FREC_PASS_BIT"], 1), "addr": _get(bits, f["FREC_ADDR_LSB"], c["addr_w"]),
            "vec": _get(bits, f["FREC_VEC_LSB"], c["data_w"]), "elem": _get(bits, f["FREC_ELEM_LSB"], ELEM_IDX_W),
            "op": _get(bits, f["FREC_OP_LSB"], OP_IDX_W), "bg": _get(bits, f["FREC_BG_LSB"], BG_W)}


def unpack_status(cfg_name, bits):
    """STATUS capture, result field included."""
    c, f = CONFIGS[cfg_name], layout(cfg_name)
    base = f["STAT_FIELDS_LSB"]
    mems = []
    for k in range(c["num_mems"]):
        lsb = base + f["SW_MEM_LSB"] + k * f["MSTAT_W"]
        mems.append(dict(failed=_get(bits, lsb + f["MSTAT_FAILED_BIT"], 1),
                         rstat=_get(bits, lsb + f["MSTAT_RSTAT_LSB"], RSTAT_W),
                         unverified=_get(bits, lsb + f["MSTAT_UNVERIFIED_BIT"], 1)))
    return dict(result=_get(bits, 0, RESULT_W), state=_get(bits, base + f["SW_STATE_LSB"], STATE_W),
                verdict=_get(bits, base + f["SW_VERDICT_LSB"], VERDICT_W),
                err_code=_get(bits, base + f["SW_ERR_CODE_LSB"], ERR_W),
                access=_get(bits, base + f["SW_ACCESS_LSB"], ACC_W), source=_get(bits, base + f["SW_SOURCE_BIT"], 1),
                run_count=_get(bits, base + f["SW_RUN_CNT_LSB"], RUN_CNT_W),
                fuse_err=_get(bits, base + f["SW_FUSE_ERR_BIT"], 1), mem=mems,
                fails=_get(bits, base + f["SW_FAILS_LSB"], FAIL_CNT_W),
                log_level=_get(bits, base + f["SW_LOG_LEVEL_LSB"], f["LOG_CNT_W"]),
                log_ovf=_get(bits, base + f["SW_LOG_OVF_BIT"], 1),
                progress=_get(bits, f["STAT_PROGRESS_LSB"], PROGRESS_W),
                **{"pass": _get(bits, base + f["SW_PASS_BIT"], 1)})


def unpack_diag(cfg_name, index, bits):
    """DIAG capture: result, index echo and the item's fields, decoded as item `index`."""
    f = layout(cfg_name)
    data = _get(bits, f["DIAG_DATA_LSB"], f["DITEM_W"])
    cls, number = index >> DIAG_NUM_W, index & ((1 << DIAG_NUM_W) - 1)
    out = dict(result=_get(bits, 0, RESULT_W), echo=_get(bits, f["DIAG_ECHO_LSB"], DIAG_IDX_W), cls=cls,
               number=number, data=data)
    if cls == DIAG_CLASS_LOG:
        entry = _get(data, f["DLOG_ENTRY_LSB"], f["LOG_W"])
        out.update(valid=_get(data, f["DLOG_VALID_BIT"], 1), mem=_get(entry, f["LOG_MEM_LSB"], f["MEM_IDX_W"]),
                   **unpack_record(cfg_name, _get(entry, f["LOG_REC_LSB"], f["FREC_W"])),
                   seq=_get(entry, f["LOG_SEQ_LSB"], SEQ_W), run=_get(data, f["DLOG_RUN_LSB"], RUN_CNT_W))
    elif cls == DIAG_CLASS_COUNT:
        out.update(test=_get(data, f["DCNT_TEST_LSB"], FAIL_CNT_W), verify=_get(data, f["DCNT_VERIFY_LSB"], FAIL_CNT_W))
    elif cls == DIAG_CLASS_FIRST:
        out.update(valid=_get(data, f["DFIRST_VALID_BIT"], 1),
                   **unpack_record(cfg_name, _get(data, f["DFIRST_REC_LSB"], f["FREC_W"])))
    elif cls == DIAG_CLASS_SOLUTION:
        word = _get(data, f["DSOL_WORD_LSB"], f["RWORD_W"])
        out.update(valid=_get(data, f["DSOL_VALID_BIT"], 1), found=_get(data, f["DSOL_FOUND_BIT"], 1), word=word,
                   **unpack_repair_word(cfg_name, word))
    return out


def unpack_repair(cfg_name, bits):
    """REPAIR capture: result, index echo, the repair register and unverified."""
    f = layout(cfg_name)
    word = _get(bits, f["REP_REG_LSB"], f["RWORD_W"])
    return dict(result=_get(bits, 0, RESULT_W), echo=_get(bits, f["REP_ECHO_LSB"], f["MEM_IDX_W"]), word=word,
                unverified=_get(bits, f["REP_UNVERIFIED_BIT"], 1), **unpack_repair_word(cfg_name, word))
