"""Self-tests of the MBIST reference model: algorithms and op schedule, counter mapping,
backgrounds, the SRAM's physical layout and steering, fault detection against the published
claims, the fail log order, CHECK, and the register layouts against the specification's tables."""

import re
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import alb_mbist_model as m  # noqa: E402

REPO = Path(__file__).resolve().parents[3]
DEFS = REPO / "rtl" / "mbist" / "alb_mbist_defs.vh"
TAP_DEFS = REPO / "rtl" / "common" / "alb_tap_defs.vh"

ALGOS = [m.ALGO_MATS_PLUS, m.ALGO_MARCH_C_MINUS, m.ALGO_MARCH_SS, m.ALGO_MARCH_LR, m.ALGO_RETENTION]
PAD = m.PAD_GEOMS[0]


def ops_text(el):
    return ",".join(("w" if w else "r") + str(d) for w, d in el.ops)


def elements_text(code):
    out = []
    for el in map(m.decode_element, m.BUILTIN[code]):
        out.append("pause" if el.pause else ("D" if el.down else "U") + "(" + ops_text(el) + ")")
    return "; ".join(out)


# ---------------------------------------------------------------- algorithms and elements


def test_builtin_elements_as_specified():
    # ⇕ runs up (U)
    assert elements_text(m.ALGO_MATS_PLUS) == "U(w0); U(r0,w1); D(r1,w0)"
    assert elements_text(m.ALGO_MARCH_C_MINUS) == "U(w0); U(r0,w1); U(r1,w0); D(r0,w1); D(r1,w0); U(r0)"
    assert elements_text(m.ALGO_MARCH_SS) == ("U(w0); U(r0,r0,w0,r0,w1); U(r1,r1,w1,r1,w0); "
                                              "D(r0,r0,w0,r0,w1); D(r1,r1,w1,r1,w0); U(r0)")
    assert elements_text(m.ALGO_MARCH_LR) == "U(w0); D(r0,w1); U(r1,w0,r0,w1); U(r1,w0); U(r0,w1,r1,w0); U(r0)"
    assert elements_text(m.ALGO_RETENTION) == "U(w0); pause; U(r0,w1); pause; U(r1)"


@pytest.mark.parametrize("code, per_word, pauses", [
    (m.ALGO_MATS_PLUS, 5, 0), (m.ALGO_MARCH_C_MINUS, 10, 0), (m.ALGO_MARCH_SS, 22, 0),
    (m.ALGO_MARCH_LR, 14, 0),
    # The specification labels Retention "3N + 2 pauses"; its elements w0; r0,w1; r1 are 4N.
    (m.ALGO_RETENTION, 4, 2)])
def test_algorithm_lengths(code, per_word, pauses):
    elements = list(map(m.decode_element, m.BUILTIN[code]))
    assert sum(len(el.ops) for el in elements) == per_word
    assert sum(el.pause for el in elements) == pauses
    for cfg_name in ("mcu", "pad"):
        n = max(g.words for g in m.CONFIGS[cfg_name]["geoms"])
        mem_en = (1 << m.CONFIGS[cfg_name]["num_mems"]) - 1
        stream = m.op_stream(cfg_name, m.RunConfig(code, mem_en, pause=3))
        assert len(stream) == per_word * n
        assert stream.issue_cycles == per_word * n + pauses * 8


def test_element_encoding_by_hand():
    # bit 0 pause, 1 down, 4:2 ops - 1, op j at 5 + 2j: bit 0 write, bit 1 data
    assert m.element(ops="r0,w1") == 0b11_00_001_0_0 == 0x184
    assert m.element(down=True, ops="r1,w0") == (1 << 1) | (1 << 2) | (0b10 << 5) | (0b01 << 7)
    assert m.element(ops="w0") == 0b01 << 5
    assert m.element(ops="r0,r0,r0,r0,r0,r0,r0,r1") == (7 << 2) | (0b10 << 19)
    assert m.element(pause=True, p=24) == 1 | (24 << 5)
    assert m.ELEM_W == 21
    for value in (0x184, m.element(down=True, ops="w1,r1,w0,r0,w1,r1,w0,r0")):
        el = m.decode_element(value)
        assert m.element(down=el.down, ops=ops_text(el)) == value
    assert m.decode_element(m.element(pause=True, p=9)) == m.Element(True, False, 9, ())
    with pytest.raises(ValueError):
        m.element(ops="r0,r0,r0,r0,r0,r0,r0,r0,r0")
    with pytest.raises(ValueError):
        m.element(ops="x0")


# ---------------------------------------------------------------- op schedule


@pytest.mark.parametrize("cfg_name, mem_en", [("mcu", 0xF), ("mcu", 0x8), ("mcu", 0x4), ("pad", 1)])
@pytest.mark.parametrize("code", ALGOS)
def test_schedule_without_bubbles(cfg_name, mem_en, code):
    rc = m.RunConfig(code, mem_en, bg_set=True, pause=2)
    stream = m.op_stream(cfg_name, rc)
    geoms = [g for k, g in enumerate(m.CONFIGS[cfg_name]["geoms"]) if mem_en >> k & 1]
    n = max(g.words for g in geoms)
    assert stream.words == n
    n_bgs = len(m.backgrounds(cfg_name, rc))
    per_word = sum(len(el.ops) for el in stream.elements)
    n_pauses = sum(el.pause for el in stream.elements)
    assert stream.issue_cycles == per_word * n * n_bgs + n_pauses * 4 * n_bgs
    gaps = np.diff(stream.cycle)
    assert stream.cycle[0] == 0
    # one op a cycle; the only gaps are the pauses, of exactly 2^p idle cycles
    assert set(gaps.tolist()) <= ({1, 5} if n_pauses else {1})
    assert int((gaps == 5).sum()) == n_pauses * n_bgs
    assert [p[1] for p in stream.pauses] == [4] * (n_pauses * n_bgs)
    cycles = stream.expand()
    assert int((~cycles["valid"]).sum()) == n_pauses * n_bgs * 4


def test_pause_at_the_start_and_end_of_a_user_algorithm():
    user = [m.element(pause=True, p=1), m.element(ops="w1"), m.element(pause=True, p=0)]
    stream = m.op_stream("pad", m.RunConfig(m.ALGO_USER, 1, user=user))
    assert stream.cycle[0] == 2 and stream.cycle[-1] == 2 + 255
    assert stream.issue_cycles == 2 + 256 + 1
    assert stream.pauses == [(0, 2, 0, 0), (258, 1, 2, 0)]


@pytest.mark.parametrize("code", ALGOS)
def test_up_and_down_exact_reverse(code):
    rc = m.RunConfig(code, 0xF)
    stream = m.op_stream("mcu", rc)
    for index, el in enumerate(stream.elements):
        if el.pause:
            continue
        sel = stream.elem == index
        counts = stream.count[sel][stream.op[sel] == 0]
        up = np.arange(stream.words)
        assert (counts == (up[::-1] if el.down else up)).all()
        # every op of a count in element order before the next count
        ops = stream.op[sel].reshape(stream.words, len(el.ops))
        assert (ops == np.arange(len(el.ops))).all()
        assert (stream.write[sel].reshape(stream.words, -1) == [w for w, _ in el.ops]).all()
        assert (stream.data[sel].reshape(stream.words, -1) == [d for _, d in el.ops]).all()


@pytest.mark.parametrize("geom", m.MCU_GEOMS + m.PAD_GEOMS, ids=lambda g: f"{g.words}x{g.width}m{g.mux}")
@pytest.mark.parametrize("row_fast", [False, True])
def test_mapping_visits_every_address_once_per_element(geom, row_fast):
    cfg_name = "pad" if geom in m.PAD_GEOMS else "mcu"
    geoms = m.CONFIGS[cfg_name]["geoms"]
    rc = m.RunConfig(m.ALGO_MARCH_C_MINUS, (1 << len(geoms)) - 1, row_fast=row_fast)
    stream = m.op_stream(cfg_name, rc)
    ops = m.sram_ops(stream, geom, row_fast)
    for index, el in enumerate(stream.elements):
        sel = (stream.elem == index) & (stream.op == 0)
        addrs = ops.addr[sel]
        performed = addrs[addrs >= 0]
        assert sorted(performed.tolist()) == list(range(geom.words))
        # counts at or past the collar's size are not performed
        assert ((addrs < 0) == (stream.count[sel] >= geom.words)).all()
        order = performed if not el.down else performed[::-1]
        if row_fast:
            rows = order >> geom.mux_log2
            cols = order & (geom.mux - 1)
            assert (rows == np.arange(geom.words) % geom.rows).all()
            assert (cols == np.arange(geom.words) // geom.rows).all()
        else:
            assert (order == np.arange(geom.words)).all()


def test_row_fast_by_hand():
    sram0, _, sram2, sram3 = m.MCU_GEOMS
    # SRAM 0: 512 rows, mux 8. Count 1 is row 1 column 0 (address 8); count 513 row 1 column 1.
    assert m.map_count(sram0, 1, True) == 8
    assert m.map_count(sram0, 513, True) == 9
    assert m.map_count(sram0, 513, False) == 513
    # SRAM 2: 256 rows, mux 4: count 256 is row 0 column 1 (address 1)
    assert m.map_count(sram2, 256, True) == 1
    assert m.map_count(sram2, 1023, True) == 1023
    assert m.map_count(sram2, 1024, True) is None
    # SRAM 3: 64 rows; a count in SRAM 0's span past its size is ignored
    assert m.map_count(sram3, 64, True) == 1
    assert m.map_count(sram3, 256, False) is None


# ---------------------------------------------------------------- backgrounds


def test_background_words_by_hand():
    w32 = m.MCU_GEOMS[0]
    w16 = m.MCU_GEOMS[3]
    assert [m.background_word(w32, k) for k in range(6)] == [
        0, 0xAAAAAAAA, 0xCCCCCCCC, 0xF0F0F0F0, 0xFF00FF00, 0xFFFF0000]
    assert [m.background_word(w16, k) for k in range(6)] == [0, 0xAAAA, 0xCCCC, 0xF0F0, 0xFF00, 0]
    assert [m.background_word(PAD, k) for k in range(5)] == [0, 0xAA, 0xCC, 0xF0, 0]
    assert m.data_word(w32, 2, 5, 1) == 0x33333333
    # checkerboard: {W{row[0] ^ column[0]}}; SRAM 0 address 9 is row 1 column 1
    assert m.data_word(w32, m.BG_CHECKER, 9, 0) == 0
    assert m.data_word(w32, m.BG_CHECKER, 8, 0) == 0xFFFFFFFF
    assert m.data_word(w32, m.BG_CHECKER, 1, 1) == 0


def test_background_sets():
    assert m.backgrounds("mcu", m.RunConfig(1, 0xF, bg_set=True)) == [0, 1, 2, 3, 4, 5, 7]
    assert m.backgrounds("pad", m.RunConfig(1, 1, bg_set=True)) == [0, 1, 2, 3, 7]
    # the widest enabled SRAM sets the set: SRAM 3 alone is 16 bits wide
    assert m.backgrounds("mcu", m.RunConfig(1, 0x8, bg_set=True)) == [0, 1, 2, 3, 4, 7]
    # SRAM 3 in the full set uses b0 for code 5 and still sees the checkerboard
    stream = m.op_stream("mcu", m.RunConfig(1, 0xF, bg_set=True))
    ops = m.sram_ops(stream, m.MCU_GEOMS[3], False)
    first_w0 = (stream.elem == 0) & (ops.addr == 9)
    # address 9 of SRAM 3 (mux 4) is row 2, column 1: the checkerboard word is all ones
    assert ops.word[first_w0].tolist() == [0, 0xAAAA, 0xCCCC, 0xF0F0, 0xFF00, 0, 0xFFFF]
    assert stream.bg[first_w0].tolist() == [0, 1, 2, 3, 4, 5, 7]


@pytest.mark.parametrize("geom", m.MCU_GEOMS + m.PAD_GEOMS, ids=lambda g: f"{g.words}x{g.width}m{g.mux}")
def test_checkerboard_is_physical(geom):
    sram = m.SramModel(geom)
    for addr in range(geom.words):
        sram.write(addr, m.data_word(geom, m.BG_CHECKER, addr, 0))
    main = sram.rows()[:geom.rows, :geom.width * geom.mux]
    assert (main[:, 1:] != main[:, :-1]).all()
    assert (main[1:, :] != main[:-1, :]).all()


# ---------------------------------------------------------------- the SRAM: layout, files, steering


def test_physical_layout_by_hand():
    sram = m.SramModel(PAD)
    # address 21 is row 5, column 1; data bit 3 sits on bit line 3 x 4 + 1 = 13
    sram.write(21, 1 << 3)
    rows = sram.rows()
    assert rows.shape == (65, 36)
    assert rows[5, 13] == 1 and rows.sum() == 1
    assert sram.read(21) == 8 and sram.read(20) == 0
    # a masked write changes only the masked bits
    sram.write(21, 0xFF, mask=0x0F)
    assert sram.read(21) == 0x0F


def test_init_file_by_hand(tmp_path):
    rows = m.zeros_init(PAD)
    rows[0, 35] = 1  # spare IO 0, column 3: bit line 8 x 4 + 0 x 4 + 3
    rows[64, 0] = 1  # spare row, bit line 0
    path = tmp_path / "pad.hex"
    m.write_init(path, PAD, rows)
    lines = path.read_text().splitlines()
    assert len(lines) == 65
    assert lines[0] == "800000000" and lines[64] == "000000001" and lines[1] == "000000000"
    assert (m.read_init(path, PAD) == rows).all()
    sram = m.SramModel(PAD, init=path)
    assert sram.cell(0, 35) == 1 and sram.cell(64, 0) == 1


@pytest.mark.parametrize("geom", [m.MCU_GEOMS[0], m.MCU_GEOMS[3], PAD], ids=lambda g: f"{g.words}x{g.width}")
def test_init_file_round_trip(tmp_path, geom):
    rows = m.random_init(geom, 5)
    path = tmp_path / "init.hex"
    m.write_init(path, geom, rows)
    assert (m.read_init(path, geom) == rows).all()
    assert (m.SramModel(geom, init=rows).rows() == rows).all()
    assert m.ones_init(geom).sum() == geom.phys_rows * geom.phys_bit_lines


def test_init_file_rejects_bad_lines(tmp_path):
    path = tmp_path / "bad.hex"
    path.write_text("0\n" * 64)
    with pytest.raises(ValueError):
        m.read_init(path, PAD)
    path.write_text("0\n" * 64 + "1000000000\n")  # 37 bits
    with pytest.raises(ValueError):
        m.read_init(path, PAD)
    path.write_text("0\n" * 64 + "xyz\n")
    with pytest.raises(ValueError):
        m.read_init(path, PAD)


def test_fault_file_round_trip(tmp_path):
    faults = [m.Fault("SA", 5, 13, value=1), m.Fault("DRF", 1, 2, value=0, param=5000),
              m.Fault("CFID", 1, 2, 3, 4, value=3), m.Fault("AF_OTHER", 7, 9), m.Fault("IO", 8, value=1)]
    path = tmp_path / "faults.txt"
    m.write_faults(path, faults)
    assert path.read_text().splitlines()[1] == "DRF 1 2 0 0 0 5000"
    assert m.read_faults(path) == faults
    path.write_text("SA 1 2 0 0 1\n")
    with pytest.raises(ValueError):
        m.read_faults(path)
    path.write_text("XX 1 2 0 0 1 0\n")
    with pytest.raises(ValueError):
        m.read_faults(path)


def test_repair_steering():
    sram = m.SramModel(PAD)
    sram.repair(rows=[(1, 5)], ios=[(1, 2)])
    sram.write(21, 0xFF)  # row 5, column 1
    rows = sram.rows()
    # the row goes to spare row 64; bit 2 to the spare IO's bit line at column 1: 8 x 4 + 1 = 33
    assert rows[5].sum() == 0
    expected = {i * 4 + 1 for i in range(8) if i != 2} | {33}
    assert set(np.nonzero(rows[64])[0].tolist()) == expected
    assert sram.read(21) == 0xFF
    # the spare IO spans the main rows too
    sram.write(1, 0x04)
    assert sram.rows()[0, 33] == 1 and sram.rows()[0, 9] == 0
    # a stuck cell in the replaced row is no longer seen; one in the spare row is
    faulty = m.SramModel(PAD, [m.Fault("SA", 5, 1, value=1), m.Fault("SA", 64, 5, value=1)])
    assert faulty.read(21) == 0x01
    faulty.repair(rows=[(1, 5)])
    assert faulty.read(21) == 0x02
    # from a repair word; apply 0 turns the port off
    word = m.repair_word("pad", 1, rows=[(1, 5)], ios=[(1, 2)])
    faulty.repair_word("pad", word)
    assert faulty.rep_rows == [(1, 5)] and faulty.rep_ios == [(1, 2)]
    faulty.repair_word("pad", word & ~1)
    assert faulty.rep_rows == [(0, 0)] and faulty.read(21) == 0x01


def test_line_faults_reach_spares():
    row = m.SramModel(PAD, [m.Fault("ROW", 64, value=1)])
    assert row.rows()[64].all() and row.rows()[:64].sum() == 0
    io = m.SramModel(PAD, [m.Fault("IO", 8, value=1)])  # the spare IO, in every row
    assert io.rows()[:, 32:36].all() and io.rows()[:, :32].sum() == 0
    assert io.read(0) == 0
    io.repair(ios=[(1, 6)])
    assert io.read(0) == 0x40


# ---------------------------------------------------------------- fault behaviour by hand


def test_single_cell_faults_by_hand():
    def one(cls, init=None, **kw):
        return m.SramModel(PAD, [m.Fault(cls, 5, 13, **kw)], init)

    sram = one("TF", value=1)  # up transition fails
    sram.write(21, 0x08)
    assert sram.read(21) == 0
    sram = one("TF", value=0, init=m.ones_init(PAD))
    sram.write(21, 0)
    assert sram.read(21) == 0x08
    sram = one("WDF")
    sram.write(21, 0)  # non-transition write flips
    assert sram.read(21) == 0x08
    sram.write(21, 0)  # a transition write works
    assert sram.read(21) == 0
    sram = one("RDF")
    assert sram.read(21) == 0x08 and sram.read(21) == 0
    sram = one("DRDF")
    assert sram.read(21) == 0 and sram.read(21) == 0x08
    sram = one("IRF")
    assert sram.read(21) == 0x08 and sram.read(21) == 0x08 and sram.cell(5, 13) == 0
    sram = one("DRF", value=1, param=100)
    sram.write(21, 0, cycle=0)
    assert sram.read(21, cycle=99) == 0
    assert sram.read(21, cycle=100) == 0x08 and sram.cell(5, 13) == 1


def test_stuck_open_reads_the_sense_latch():
    sram = m.SramModel(PAD, [m.Fault("SOF", 5, 13)])
    sram.write(21, 0x08)
    assert sram.read(21) == 0  # latch starts at 0
    sram.write(0, 0xFF)
    assert sram.read(0) == 0xFF
    sram.write(21, 0)
    assert sram.read(21) == 0x08  # bit 3 from the latch of IO 3


def test_address_decoder_faults_by_hand():
    sram = m.SramModel(PAD, [m.Fault("AF_NONE", 7)])
    sram.write(7, 0)
    assert sram.read(7) == 0xFF and sram.rows().sum() == 0
    sram = m.SramModel(PAD, [m.Fault("AF_OTHER", 7, 9)])
    sram.write(7, 0x5A)
    assert sram.read(9) == 0x5A and sram.read(7) == 0x5A
    sram = m.SramModel(PAD, [m.Fault("AF_MULTI", 7, 9)])
    sram.write(9, 0xF0)
    sram.write(7, 0x3C)
    assert sram.read(9) == 0x3C
    sram.write(9, 0x0F)
    assert sram.read(7) == 0x0C  # AND of both cells


def test_intra_word_coupling_after_the_write():
    # Aggressor bit 1, victim bit 0 of address 21 (bit lines 5 and 1); a rise of the aggressor
    # sets the victim to 1. With background b1, w0 writes 0xAA over 0x55: the aggressor rises and
    # the victim is written 0, then set by the coupling, so the next r0 of the word fails.
    fault = m.Fault("CFID", 5, 5, 5, 1, value=1 + 2 * 1)
    sram = m.SramModel(PAD, [fault])
    sram.write(21, 0x55)
    sram.write(21, 0xAA)
    assert sram.read(21) == 0xAB
    inits = [m.ones_init(PAD)]
    result = m.run_test("pad", m.RunConfig(m.ALGO_MARCH_C_MINUS, 1, bg=1), inits, [[fault]])
    # ones: w0 keeps the aggressor at 1; the rise is the w0 of element 2, read by element 3's r0
    assert result.first[0][0] == {"pass": 0, "addr": 21, "vec": 1, "elem": 3, "op": 0, "bg": 1}
    result = m.run_test("pad", m.RunConfig(m.ALGO_MARCH_C_MINUS, 1, bg=1), [m.zeros_init(PAD)], [[fault]])
    assert result.first[0][0]["elem"] == 1


def test_state_coupling_after_every_operation():
    # victim (row 9, bit line 6) forced to 1 while the aggressor (row 5, bit line 13) holds 0
    fault = m.Fault("CFST", 5, 13, 9, 6, value=0 + 2 * 1)
    sram = m.SramModel(PAD, [fault], init=m.ones_init(PAD))
    sram.write(38, 0)  # address 38: row 9, column 2; bit line 6 is bit 1
    assert sram.read(38) == 0
    sram.write(21, 0)  # aggressor to 0: the victim follows after the op
    assert sram.read(38) == 0x02
    sram.write(38, 0)
    assert sram.read(38) == 0x02


# ---------------------------------------------------------------- detection against the published claims
#
# van de Goor, "Testing Semiconductor Memories: Theory and Practice": MATS+ detects AFs and SAFs;
# March C- detects AFs, SAFs, TFs and unlinked inter-word CFins, CFids and CFsts. Hamdioui et al.,
# "March SS: a test for all static simple RAM faults": March SS detects every static simple
# single-cell and two-cell fault (WDF, RDF, DRDF, IRF included); March C- misses WDF (it has no
# non-transition write) and DRDF (each of its reads is followed by a write or by nothing). AFs:
# a march with up(rx, ..., w!x) and down(r!x, ..., wx) detects them (van de Goor), which March SS has.

INITS = {"zeros": m.zeros_init, "ones": m.ones_init, "rand1": lambda g: m.random_init(g, 1),
         "rand2": lambda g: m.random_init(g, 2)}

# pad cells: (5, 13) is address 21 bit 3; (9, 6) address 38 bit 1; (5, 14) address 22 bit 3
SINGLE = {
    "SA0": (m.Fault("SA", 5, 13, value=0), True, True, True),
    "SA1": (m.Fault("SA", 5, 13, value=1), True, True, True),
    "TF_up": (m.Fault("TF", 5, 13, value=1), None, True, True),
    "TF_down": (m.Fault("TF", 5, 13, value=0), None, True, True),
    "WDF": (m.Fault("WDF", 5, 13), None, False, True),
    "RDF": (m.Fault("RDF", 5, 13), None, True, True),
    "DRDF": (m.Fault("DRDF", 5, 13), None, False, True),
    "IRF": (m.Fault("IRF", 5, 13), None, True, True),
    "AF_NONE": (m.Fault("AF_NONE", 21), True, True, True),
    "AF_OTHER_up": (m.Fault("AF_OTHER", 21, 38), True, True, True),
    "AF_OTHER_down": (m.Fault("AF_OTHER", 38, 21), True, True, True),
    "AF_MULTI_up": (m.Fault("AF_MULTI", 21, 38), True, True, True),
    "AF_MULTI_down": (m.Fault("AF_MULTI", 38, 21), True, True, True),
}
COUPLING_CELLS = {"below": ((5, 13), (9, 6)), "above": ((9, 6), (5, 13)), "same_row": ((5, 14), (5, 13))}


def coupling_faults():
    cases = {}
    for where, ((ar, ab), (vr, vb)) in COUPLING_CELLS.items():
        for t in (0, 1):
            cases[f"CFIN_t{t}_{where}"] = m.Fault("CFIN", ar, ab, vr, vb, value=t)
        for value in range(4):
            cases[f"CFID_t{value & 1}_v{value >> 1}_{where}"] = m.Fault("CFID", ar, ab, vr, vb, value=value)
            cases[f"CFST_s{value & 1}_v{value >> 1}_{where}"] = m.Fault("CFST", ar, ab, vr, vb, value=value)
    return cases


def detected(cfg_name, mem, algo, fault, init):
    geoms = m.CONFIGS[cfg_name]["geoms"]
    inits = [init(g) for g in geoms]
    faults = [[fault] if k == mem else [] for k in range(len(geoms))]
    result = m.run_test(cfg_name, m.RunConfig(algo, 1 << mem), inits, faults)
    assert result.error == m.ERR_NONE
    return result.verdict == m.VERDICT_FAIL


@pytest.mark.parametrize("name", sorted(SINGLE))
def test_single_cell_and_decoder_claims(name):
    fault, mats, march_c, march_ss = SINGLE[name]
    claims = {m.ALGO_MARCH_C_MINUS: march_c, m.ALGO_MARCH_SS: march_ss}
    if mats is not None:
        claims[m.ALGO_MATS_PLUS] = mats
    for algo, claim in claims.items():
        assert all(detected("pad", 0, algo, fault, init) for init in INITS.values()) == claim


@pytest.mark.parametrize("name", sorted(coupling_faults()))
def test_inter_word_coupling_claims(name):
    fault = coupling_faults()[name]
    for init in INITS.values():
        assert detected("pad", 0, m.ALGO_MARCH_C_MINUS, fault, init)
        assert detected("pad", 0, m.ALGO_MARCH_SS, fault, init)


@pytest.mark.parametrize("mem", [0, 1, 2, 3])
def test_claims_on_every_mcu_geometry(mem):
    geom = m.MCU_GEOMS[mem]
    # the middle of the array, row 100 or the last row, bit line of IO 7 at column 3
    row = min(100, geom.rows - 1)
    bl = 7 * geom.mux + 3
    addr = row * geom.mux + 3
    faults = {"SA1": (m.Fault("SA", row, bl, value=1), True, True),
              "TF_down": (m.Fault("TF", row, bl, value=0), True, True),
              "DRDF": (m.Fault("DRDF", row, bl), False, True),
              "AF_OTHER": (m.Fault("AF_OTHER", addr, addr - geom.mux), True, True),
              "CFID": (m.Fault("CFID", row, bl, row - 1, bl + 1, value=1), True, True)}
    inits = (m.zeros_init, m.ones_init, lambda g: m.random_init(g, 3))
    for fault, march_c, march_ss in faults.values():
        assert all(detected("mcu", mem, m.ALGO_MARCH_C_MINUS, fault, init) for init in inits) == march_c
        assert all(detected("mcu", mem, m.ALGO_MARCH_SS, fault, init) for init in inits) == march_ss


def test_data_retention_needs_the_pause():
    # P = 4096 cycles, past March C-'s own write-to-read intervals on pad (at most about 4N)
    for v in (0, 1):
        fault = m.Fault("DRF", 5, 13, value=v, param=4096)
        for init in INITS.values():
            assert not detected("pad", 0, m.ALGO_MARCH_C_MINUS, fault, init)
            result = m.run_test("pad", m.RunConfig(m.ALGO_RETENTION, 1, pause=12), [init(PAD)], [[fault]])
            assert result.verdict == m.VERDICT_FAIL
            # v = 1: the r0 after the first pause (element 2); v = 0: the r1 after the second
            assert result.first[0][0]["elem"] == (2 if v else 4) and result.first[0][0]["addr"] == 21


def test_stuck_open_and_the_sense_latch_across_runs():
    fault = m.Fault("SOF", 5, 13)
    # March C- reads of a middle cell follow a read of the same value on its IO: missed
    assert not detected("pad", 0, m.ALGO_MARCH_C_MINUS, fault, m.zeros_init)
    # down(r1, w0, r0): each r1 follows the r0 of the address above on the same IO
    mats_pp = [m.element(ops="w0"), m.element(ops="r0,w1"), m.element(down=True, ops="r1,w0,r0")]
    result = m.run_test("pad", m.RunConfig(m.ALGO_USER, 1, user=mats_pp), None, [[fault]])
    assert result.first[0][0] == {"pass": 0, "addr": 21, "vec": 8, "elem": 2, "op": 0, "bg": 0}
    # the latch persists across runs: after a run ending in r1 a first r1 of the stuck-open cell passes
    ones = [m.element(ops="w1"), m.element(ops="r1")]
    clean = m.run_test("pad", m.RunConfig(m.ALGO_USER, 1, user=ones))
    assert clean.sense_latches == [0xFF]
    first_read = [m.element(ops="w1"), m.element(down=True, ops="r1")]
    cold = m.run_test("pad", m.RunConfig(m.ALGO_USER, 1, user=first_read), None, [[m.Fault("SOF", 63, 31)]])
    assert cold.verdict == m.VERDICT_FAIL and cold.first[0][0]["addr"] == 255
    warm = m.run_test("pad", m.RunConfig(m.ALGO_USER, 1, user=first_read), None, [[m.Fault("SOF", 63, 31)]],
                      sense_latches=clean.sense_latches)
    assert warm.verdict == m.VERDICT_PASS


# ---------------------------------------------------------------- fast path against op-by-op


def random_fault(geom, rng):
    cls = m.FAULT_CLASSES[rng.integers(len(m.FAULT_CLASSES))]
    row, bl = int(rng.integers(geom.phys_rows)), int(rng.integers(geom.phys_bit_lines))
    row2, bl2 = int(rng.integers(geom.phys_rows)), int(rng.integers(geom.phys_bit_lines))
    a, a2 = int(rng.integers(geom.words)), int(rng.integers(geom.words))
    if cls in ("CFIN", "CFID", "CFST"):
        if (row, bl) == (row2, bl2):
            bl2 = (bl2 + 1) % geom.phys_bit_lines
        return m.Fault(cls, row, bl, row2, bl2, value=int(rng.integers(2 if cls == "CFIN" else 4)))
    if cls in ("AF_NONE", "AF_OTHER", "AF_MULTI"):
        return m.Fault(cls, a, a2)
    if cls == "ROW":
        return m.Fault(cls, row, value=int(rng.integers(2)))
    if cls == "IO":
        return m.Fault(cls, int(rng.integers(geom.ios)), value=int(rng.integers(2)))
    return m.Fault(cls, row, bl, value=int(rng.integers(2)), param=int(rng.integers(1, 3000)))


@pytest.mark.parametrize("seed", range(10))
def test_fast_path_matches_op_by_op(seed):
    rng = np.random.default_rng(100 + seed)
    cfg_name = "pad"
    faults = [[random_fault(PAD, rng) for _ in range(int(rng.integers(1, 5)))]]
    if seed % 3 == 0:  # keep IO faults out of some draws, so the fast path has work
        faults = [[f for f in faults[0] if f.cls != "IO"] or [m.Fault("SA", 3, 3, value=1)]]
    inits = [m.random_init(PAD, seed)]
    repair = m.repair_word(cfg_name, 1, rows=[(1, int(rng.integers(PAD.rows)))], ios=[(int(rng.integers(2)), 5)])
    rc = m.RunConfig(int(rng.choice([m.ALGO_MARCH_C_MINUS, m.ALGO_MARCH_SS, m.ALGO_MARCH_LR])), 1,
                     bg_set=bool(seed % 2), row_fast=bool(seed % 4 == 1))
    kwargs = dict(sense_latches=[int(rng.integers(256))], repairs=[repair if seed % 2 else 0])
    fast = m.run_test(cfg_name, rc, inits, faults, **kwargs)
    slow = m.run_test(cfg_name, rc, inits, faults, exact=True, **kwargs)
    for name in ("verdict", "failed", "counts", "total", "first", "log", "log_ovf", "sense_latches",
                 "fifo_drops", "log_discards", "end_edge"):
        assert getattr(fast, name) == getattr(slow, name), name
    assert (fast.srams[0].rows() == slow.srams[0].rows()).all()


def test_fast_path_on_mcu_with_faults_in_two_srams():
    rng = np.random.default_rng(7)
    faults = [[random_fault(g, rng) for _ in range(2)] if k in (1, 2) else [] for k, g in enumerate(m.MCU_GEOMS)]
    faults = [[f for f in fs if f.cls != "IO"] for fs in faults]
    inits = [m.random_init(g, 11) for g in m.MCU_GEOMS]
    rc = m.RunConfig(m.ALGO_MARCH_C_MINUS, 0xF, row_fast=True)
    fast = m.run_test("mcu", rc, inits, faults)
    slow = m.run_test("mcu", rc, inits, faults, exact=True)
    assert (fast.counts, fast.first, fast.log, fast.sense_latches) == (slow.counts, slow.first, slow.log,
                                                                       slow.sense_latches)


def test_test_run_with_the_held_repair():
    rc = m.RunConfig(m.ALGO_MARCH_C_MINUS, 1, bg_set=True)
    init = [m.random_init(PAD, 4)]
    cases = [
        ([m.Fault("IO", 3, value=1)], 0, m.VERDICT_FAIL),
        ([m.Fault("IO", 3, value=1)], m.repair_word("pad", 1, ios=[(1, 3)]), m.VERDICT_PASS),
        ([m.Fault("ROW", 5, value=0)], m.repair_word("pad", 1, rows=[(1, 5)]), m.VERDICT_PASS),
        ([m.Fault("IO", 8, value=1)], 0, m.VERDICT_PASS),  # the spare IO is not steered in
        ([m.Fault("IO", 8, value=0)], m.repair_word("pad", 1, ios=[(1, 5)]), m.VERDICT_FAIL),
        ([m.Fault("SA", 64, 2, value=1)], m.repair_word("pad", 1, rows=[(1, 9)]), m.VERDICT_FAIL),
    ]
    for faults, repair, verdict in cases:
        fast = m.run_test("pad", rc, init, [faults], repairs=[repair])
        slow = m.run_test("pad", rc, init, [faults], repairs=[repair], exact=True)
        assert fast.verdict == verdict
        assert (fast.counts, fast.first, fast.log, fast.sense_latches) == (slow.counts, slow.first, slow.log,
                                                                           slow.sense_latches)
        assert (fast.srams[0].rows() == slow.srams[0].rows()).all()
    # the bad spare row's cell (bit line 2: bit 0, column 2) shows at row 9's address 38
    assert fast.first[0][0]["addr"] == 38 and fast.first[0][0]["vec"] == 1


# ---------------------------------------------------------------- the fail log


def stuck_bit0(addresses, geom):
    """SA1 on data bit 0 of each logical address (bit line = column)."""
    return [m.Fault("SA", a >> geom.mux_log2, a & (geom.mux - 1), value=1) for a in addresses]


def test_log_order_four_srams_fail_in_one_cycle():
    # address 0 bit 0 stuck at 1 in every SRAM: March C- fails it at cycles 4096 (element 1),
    # 28670 (element 3, count 0 last) and 36864 (element 5) in all four at once. SRAMs 0, 2 and 3
    # push at issue + 6, SRAM 1 (read latency 2) at issue + 7; the drain takes one a cycle.
    faults = [stuck_bit0([0], g) for g in m.MCU_GEOMS]
    result = m.run_test("mcu", m.RunConfig(m.ALGO_MARCH_C_MINUS, 0xF), None, faults)
    expected = []
    for elem in (1, 3, 5):
        for mem in range(4):
            expected.append(dict(mem=mem, addr=0, vec=1, elem=elem, op=0, bg=0, seq=len(expected), **{"pass": 0}))
    assert result.log == expected
    assert (result.log_level, result.log_ovf, result.total) == (12, False, 12)
    assert result.counts == [[3, 0]] * 4 and result.failed == [True] * 4
    # the last pop: SRAM 3's record of cycle 36864 at 36864 + 6 + 4
    assert result.end_edge == max(36864 + 10, 40959 + 6)


def test_read_latency_shifts_sram1(monkeypatch):
    # SRAMs 1, 2 and 3 fail in one cycle: SRAM 1's record enters a cycle after SRAM 2's, so the
    # drain takes SRAM 2 first. With read latency 1 on SRAM 1 the order is by index.
    faults = [[]] + [stuck_bit0([0], g) for g in m.MCU_GEOMS[1:]]
    rc = m.RunConfig(m.ALGO_MATS_PLUS, 0xF)
    result = m.run_test("mcu", rc, None, faults)
    assert [(e["mem"], e["elem"]) for e in result.log] == [(2, 1), (1, 1), (3, 1)]
    rl1 = dict(m.CONFIGS["mcu"], geoms=[m.MCU_GEOMS[0], m.Geometry(4096, 32, 8, 2, 1, 1)] + m.MCU_GEOMS[2:])
    monkeypatch.setitem(m.CONFIGS, "mcu_rl1", rl1)
    result = m.run_test("mcu_rl1", rc, None, faults)
    assert [(e["mem"], e["elem"]) for e in result.log] == [(1, 1), (2, 1), (3, 1)]


def test_fifo_drop_in_mode_first():
    # up(r0) after w0: SRAMs 0 and 1 fail at addresses 0..4, SRAM 2 (IO 0 stuck at 1) at every
    # address. Pushes at 4102 + j (SRAMs 0, 2) and 4103 + j (SRAM 1). The drain serves SRAM 0 at
    # 4103..4107 and SRAM 1 at 4108..4112; SRAM 2 holds 8 by 4109 and drops j = 8, 9, 10, then
    # loses nothing more at one push and one pop a cycle.
    user = [m.element(ops="w0"), m.element(ops="r0")]
    faults = [stuck_bit0(range(5), m.MCU_GEOMS[0]), stuck_bit0(range(5), m.MCU_GEOMS[1]),
              [m.Fault("IO", 0, value=1)], []]
    result = m.run_test("mcu", m.RunConfig(m.ALGO_USER, 0xF, user=user), None, faults)
    order = [(e["mem"], e["addr"]) for e in result.log]
    assert order == [(0, a) for a in range(5)] + [(1, a) for a in range(5)] + [(2, a) for a in range(6)]
    assert [e["seq"] for e in result.log] == list(range(16))
    assert result.fifo_drops == [0, 0, 3, 0]
    assert result.counts == [[5, 0], [5, 0], [1024, 0], [0, 0]]
    assert result.total == 1034
    assert (result.log_level, result.log_ovf, result.log_discards) == (16, True, 1034 - 3 - 16)
    assert result.first[2][0] == {"pass": 0, "addr": 0, "vec": 1, "elem": 1, "op": 0, "bg": 0}
    assert result.failed == [True, True, True, False] and result.verdict == m.VERDICT_FAIL


def test_log_full_on_pad():
    user = [m.element(ops="w0"), m.element(ops="r0")]
    result = m.run_test("pad", m.RunConfig(m.ALGO_USER, 1, user=user), None, [stuck_bit0(range(10, 16), PAD)])
    assert [e["addr"] for e in result.log] == [10, 11, 12, 13]
    assert (result.log_level, result.log_ovf, result.log_discards, result.fifo_drops) == (4, True, 2, [0])


def test_fail_counters_saturate():
    reads = m.element(ops="r0,r0,r0,r0,r0,r0,r0,r0")
    user = [m.element(ops="w0"), reads, reads]
    faults = [[m.Fault("IO", 3, value=1)], [m.Fault("IO", 4, value=1)], [], []]
    result = m.run_test("mcu", m.RunConfig(m.ALGO_USER, 0x3, user=user), None, faults)
    assert result.counts[:2] == [[0xFFFF, 0], [0xFFFF, 0]]  # 65536 each
    assert result.total == 0xFFFF


def naive_drain(fails, depths, fifo_depth, edges):
    """Edge by edge: pop the lowest-index FIFO whose head entered at an earlier edge, then push
    each fail registered at the previous edge if there is room."""
    fifos = [[] for _ in fails]
    out, drops = [], [0] * len(fails)
    arriving = {}
    for k, cycles in enumerate(fails):
        for c, payload in cycles:
            arriving.setdefault(c + depths[k] + 1, []).append((k, payload))
    for edge in range(edges):
        for k, fifo in enumerate(fifos):
            if fifo and fifo[0][1] < edge:
                out.append((k, fifo.pop(0)[0], edge))
                break
        for k, payload in sorted(arriving.get(edge, [])):
            if len(fifos[k]) < fifo_depth:
                fifos[k].append((payload, edge))
            else:
                drops[k] += 1
    assert not any(fifos)
    return out, drops


@pytest.mark.parametrize("seed", range(6))
def test_drain_against_edge_by_edge(seed):
    rng = np.random.default_rng(seed)
    depths = [5, 6, 5, 5]
    fails = []
    for k in range(4):
        density = rng.choice([0.05, 0.5, 0.9])
        cycles = np.nonzero(rng.random(400) < density)[0]
        fails.append([(int(c), (k, int(c))) for c in cycles])
    assert m.drain_log(fails, depths) == naive_drain(fails, depths, m.FIFO_DEPTH, 2000)


# ---------------------------------------------------------------- CHECK


def rc_with(**kw):
    base = dict(algo=m.ALGO_MARCH_C_MINUS, mem_en=0xF)
    base.update(kw)
    return m.RunConfig(**base)


@pytest.mark.parametrize("kw, access, error", [
    (dict(), 0, m.ERR_NONE),
    (dict(mem_en=0, algo=6), 1 << m.ACC_TAP_RESET, m.ERR_ACCESS),
    (dict(mem_en=0, algo=6, mode=m.MODE_REPAIR), 0, m.ERR_NO_MEMS),
    (dict(algo=6), 0, m.ERR_BAD_ALGO),
    (dict(algo=7, bg=6), 0, m.ERR_BAD_ALGO),
    (dict(algo=m.ALGO_USER, bg=6), 0, m.ERR_EMPTY_USER),
    (dict(algo=m.ALGO_RETENTION, pause=25, bg=6), 0, m.ERR_BAD_PAUSE),
    (dict(algo=m.ALGO_RETENTION, pause=24), 0, m.ERR_NONE),
    (dict(algo=m.ALGO_MARCH_SS, pause=31), 0, m.ERR_NONE),
    (dict(algo=m.ALGO_USER, user=[m.element(ops="w0"), m.element(pause=True, p=25)]), 0, m.ERR_BAD_PAUSE),
    (dict(bg=6, mode=m.MODE_ANALYZE), 0, m.ERR_BAD_BG),
    (dict(bg=5), 0, m.ERR_NONE),
    (dict(bg=5, mem_en=0x8), 0, m.ERR_BAD_BG),
    (dict(bg=7, mem_en=0x8), 0, m.ERR_NONE),
    (dict(bg=6, bg_set=True), 0, m.ERR_NONE),
    (dict(mode=m.MODE_ANALYZE), 0, m.ERR_BAD_MODE),
    (dict(mode=m.MODE_REPAIR), 0, m.ERR_BAD_MODE),
    (dict(mode=m.MODE_VERIFY), 0, m.ERR_BAD_MODE),
    (dict(log_all=True), 0, m.ERR_BAD_MODE),
])
def test_check_order(kw, access, error):
    assert m.check_config("mcu", rc_with(**kw), access) == error


def test_check_on_pad_and_an_error_run():
    assert m.check_config("pad", m.RunConfig(1, 1, bg=3)) == m.ERR_NONE
    assert m.check_config("pad", m.RunConfig(1, 1, bg=4)) == m.ERR_BAD_BG
    init = m.random_init(PAD, 9)
    result = m.run_test("pad", m.RunConfig(1, 1, bg=4), [init], [[m.Fault("SA", 0, 0, value=1)]], sense_latches=[0x5A])
    assert (result.error, result.verdict, result.issue_cycles, result.progress) == (m.ERR_BAD_BG, m.VERDICT_ERROR, 0, 0)
    assert result.sense_latches == [0x5A] and result.log == [] and result.failed == [False]
    init[0, 0] = 1  # the stuck cell as loaded: nothing else touched
    assert (result.srams[0].rows() == init).all()
    with pytest.raises(ValueError):
        m.check_config("pad", m.RunConfig(1, 2))  # no SRAM 1 on pad


def test_pass_run_summary():
    result = m.run_test("mcu", m.RunConfig(m.ALGO_MARCH_SS, 0xF, bg_set=True))
    assert (result.verdict, result.error, result.total, result.log) == (m.VERDICT_PASS, m.ERR_NONE, 0, [])
    assert result.progress == 6 * 7
    assert result.issue_cycles == 22 * 4096 * 7
    assert result.end_edge == result.issue_cycles - 1 + 6
    # the last op is the r0 of the last address under the checkerboard: every latch holds its word
    assert result.sense_latches[0] == m.data_word(m.MCU_GEOMS[0], m.BG_CHECKER, 4095, 0)
    assert result.sense_latches[3] == m.data_word(m.MCU_GEOMS[3], m.BG_CHECKER, 255, 0)


def test_stopped_run_keeps_the_fails_issued_before_the_stop():
    # March C- on pad, a cell stuck at 1 at address 13 (row 3, column 1, IO 1): its r0 reads fail
    # in elements 1, 3 and 5; a STOP in element 2 (cycles 3N..5N) keeps element 1's fail alone
    n = PAD.words
    rc = m.RunConfig(m.ALGO_MARCH_C_MINUS, 1)
    faults = [[m.Fault("SA", 3, 5, value=1)]]
    full = m.run_test("pad", rc, faults=faults)
    assert full.counts[0][m.PASS_TEST] == 3 and [e["elem"] for e in full.log] == [1, 3, 5]
    stopped = m.run_test("pad", rc, faults=faults, issue_limit=4 * n)
    assert (stopped.error, stopped.verdict, stopped.issue_cycles) == (m.ERR_ABORTED, m.VERDICT_ERROR, 4 * n)
    assert stopped.counts[0] == [1, 0] and stopped.total == 1 and stopped.failed == [True]
    assert stopped.log == [{"mem": 0, "pass": 0, "addr": 13, "vec": 0b10, "elem": 1, "op": 0, "bg": 0, "seq": 0}]
    assert stopped.first == full.first and (stopped.log_level, stopped.log_ovf) == (1, False)
    assert stopped.progress == 2  # w0 and (r0,w1) done, (r1,w0) under way
    # the op at the limit is not issued, the one before it is: r0 of address 13 at N + 26
    assert m.run_test("pad", rc, faults=faults, issue_limit=n + 26).total == 0
    assert m.run_test("pad", rc, faults=faults, issue_limit=n + 27).total == 1
    # a limit at the end of issue keeps every fail
    whole = m.run_test("pad", rc, faults=faults, issue_limit=full.issue_cycles)
    assert (whole.counts, whole.log, whole.first, whole.progress) == (full.counts, full.log, full.first, 6)


def test_stream_before_a_limit():
    rc = m.RunConfig(m.ALGO_RETENTION, 1, pause=3)
    stream = m.op_stream("pad", rc)
    n = PAD.words
    assert stream.ends == [n, n + 8, 3 * n + 8, 3 * n + 16, 4 * n + 16]
    cut = stream.before(n + 5)
    assert len(cut) == n and (cut.cycle == np.arange(n)).all() and cut.issue_cycles == n + 5
    assert cut.pauses == [(n, 8, 1, 0)] and cut.ends == stream.ends
    assert m.run_test("pad", rc, issue_limit=n + 8).progress == 2


# ---------------------------------------------------------------- register layouts (specification, "JTAG registers")


def test_lengths():
    assert m.scan_lengths("mcu") == dict(CONFIG=20, ALGO=28, CONTROL=4, STATUS=81, DIAG=92, REPAIR=32)
    assert m.scan_lengths("pad") == dict(CONFIG=17, ALGO=27, CONTROL=4, STATUS=64, DIAG=63, REPAIR=16)
    for cfg_name, frec, rword, upd in (("mcu", 55, 27, 30), ("pad", 27, 12, 14)):
        f = m.layout(cfg_name)
        assert (f["FREC_W"], f["RWORD_W"], f["REP_UPD_LEN"], f["DIAG_UPD_LEN"]) == (frec, rword, upd, 33)


def test_pack_config_by_hand():
    rc = m.RunConfig(algo=2, mem_en=0b1010, bg=5, bg_set=True, row_fast=True, pause=17, mode=3, log_all=True)
    # mcu: algo 2:0, mem_en 6:3, bg 9:7, bg_set 10, row_fast 11, pause 16:12, mode 18:17, log_all 19
    assert m.pack_config("mcu", rc) == 2 | 0b1010 << 3 | 5 << 7 | 1 << 10 | 1 << 11 | 17 << 12 | 3 << 17 | 1 << 19
    rc.mem_en = 1
    # pad: algo 2:0, mem_en 3, bg 6:4, bg_set 7, row_fast 8, pause 13:9, mode 15:14, log_all 16
    assert m.pack_config("pad", rc) == 2 | 1 << 3 | 5 << 4 | 1 << 7 | 1 << 8 | 17 << 9 | 3 << 14 | 1 << 16
    assert m.unpack_config("pad", m.pack_config("pad", rc)) == rc
    with pytest.raises(ValueError):
        m.pack_config("mcu", m.RunConfig(1, 0x10))


def test_pack_algo_control_diag_by_hand():
    e = m.element(ops="r0,w1")
    # mcu: op 1:0, index 5:2, last 6, element 27:7; pad: index 4:2, last 5, element 26:6
    assert m.pack_algo("mcu", m.ALGO_OP_WRITE, 9, True, e) == 1 | 9 << 2 | 1 << 6 | e << 7
    assert m.pack_algo("pad", m.ALGO_OP_WRITE, 5, True, e) == 1 | 5 << 2 | 1 << 5 | e << 6
    assert m.pack_algo("pad", m.ALGO_OP_CLEAR) == 2
    with pytest.raises(ValueError):
        m.pack_algo("pad", m.ALGO_OP_WRITE, 8)
    assert m.user_table_scans("pad", [e, e]) == [1 | e << 6, 1 | 1 << 2 | 1 << 5 | e << 6]
    assert [m.pack_control("mcu", run=True), m.pack_control("mcu", stop=True), m.pack_control("mcu", clear=True),
            m.pack_control("mcu", apply=True)] == [1, 2, 4, 8]
    # DIAG: index 7:0 (class 7:5, number 4:0), pop 8, pop_run 16:9, pop_seq 32:17
    index = m.diag_index(m.DIAG_CLASS_FIRST, 3)
    assert index == 0x43
    assert m.pack_diag("mcu", index, True, 0x5A, 0x1234) == 0x43 | 1 << 8 | 0x5A << 9 | 0x1234 << 17


def test_repair_words_by_hand():
    # mcu: [0] apply, slot 0 en [1] row [10:2], slot 1 en [11] row [20:12], IO en [21] IO [26:22]
    word = m.repair_word("mcu", 1, rows=[(1, 300), (1, 5)], ios=[(1, 17)])
    assert word == 1 | 1 << 1 | 300 << 2 | 1 << 11 | 5 << 12 | 1 << 21 | 17 << 22
    assert m.unpack_repair_word("mcu", word) == dict(apply=1, rows=[(1, 300), (1, 5)], ios=[(1, 17)])
    # pad: [0] apply, row en [1] row [7:2], IO en [8] IO [11:9]
    assert m.repair_word("pad", 1, rows=[(1, 63)], ios=[(1, 7)]) == 1 | 1 << 1 | 63 << 2 | 1 << 8 | 7 << 9
    # REPAIR update: mcu mem 1:0, write 2, word 29:3; pad mem 0, write 1, word 13:2
    assert m.pack_repair("mcu", 2, True, word) == 2 | 1 << 2 | word << 3
    assert m.pack_repair("pad", 0, True, 0xFFF) == 1 << 1 | 0xFFF << 2


def test_repair_word_rule():
    ok = m.repair_word_valid
    assert ok("mcu", 0, m.repair_word("mcu", 1, rows=[(1, 511), (1, 0)], ios=[(1, 31)]))
    assert ok("mcu", 0, m.repair_word("mcu", 0))
    assert not ok("mcu", 0, m.repair_word("mcu", 1, rows=[(1, 7), (1, 7)]))  # two spares on one row
    assert ok("mcu", 0, m.repair_word("mcu", 1, rows=[(1, 7), (0, 7)]))
    assert ok("mcu", 2, m.repair_word("mcu", 1, rows=[(1, 255)]))
    assert not ok("mcu", 2, m.repair_word("mcu", 1, rows=[(1, 256)]))  # SRAM 2 has 256 rows
    assert not ok("mcu", 2, m.repair_word("mcu", 1, rows=[(0, 0), (1, 3)]))  # one spare row only
    assert not ok("mcu", 2, m.repair_word("mcu", 1, rows=[(0, 0), (0, 3)]))  # a slot past the count not 0
    assert ok("mcu", 2, m.repair_word("mcu", 1, rows=[(0, 3)]))
    assert not ok("mcu", 2, m.repair_word("mcu", 1, rows=[(0, 256)]))  # kept bits only: row out of range
    assert not ok("mcu", 3, m.repair_word("mcu", 1, rows=[(1, 3)]))  # no spares
    assert not ok("mcu", 3, m.repair_word("mcu", 1, ios=[(1, 3)]))
    assert ok("mcu", 3, m.repair_word("mcu", 1))
    assert not ok("pad", 1, m.repair_word("pad", 1))  # no SRAM 1
    assert ok("pad", 0, m.repair_word("pad", 1, rows=[(1, 63)], ios=[(1, 7)]))
    assert not ok("pad", 0, 1 << 12)


def test_unpack_status_by_hand():
    mems = [(1, 4, 0), (0, 3, 1), (1, 6, 1), (0, 0, 0)]
    # mcu: result 1:0, state 5:2, verdict 8:6, err 12:9, access 19:13, source 20, run_count 28:21,
    # fuse_err 29, pass 30, SRAM n at 31 + 5n {failed, status 3, unverified}, fails 66:51,
    # log_level 71:67, log_ovf 72, progress 80:73
    bits = 1 | 6 << 2 | 2 << 6 | 8 << 9 | 0b1010101 << 13 | 1 << 20 | 0xA5 << 21 | 1 << 29 | 1 << 30
    for n, (failed, rstat, unverified) in enumerate(mems):
        bits |= (failed | rstat << 1 | unverified << 4) << (31 + 5 * n)
    bits |= 0xBEEF << 51 | 16 << 67 | 1 << 72 | 200 << 73
    s = m.unpack_status("mcu", bits)
    assert (s["result"], s["state"], s["verdict"], s["err_code"], s["access"]) == (1, 6, 2, 8, 0b1010101)
    assert (s["source"], s["run_count"], s["fuse_err"], s["pass"]) == (1, 0xA5, 1, 1)
    assert s["mem"] == [dict(failed=f, rstat=r, unverified=u) for f, r, u in mems]
    assert (s["fails"], s["log_level"], s["log_ovf"], s["progress"]) == (0xBEEF, 16, 1, 200)
    # pad: SRAM 0 at 35:31, fails 51:36, log_level 54:52, log_ovf 55, progress 63:56
    bits = 2 << 6 | (1 | 5 << 1) << 31 | 0x1234 << 36 | 4 << 52 | 1 << 55 | 0x81 << 56
    s = m.unpack_status("pad", bits)
    assert (s["verdict"], s["mem"], s["fails"], s["log_level"], s["log_ovf"], s["progress"]) == (
        2, [dict(failed=1, rstat=5, unverified=0)], 0x1234, 4, 1, 0x81)


def test_unpack_diag_by_hand():
    rec = {"pass": 1, "addr": 0xABC, "vec": 0x80000001, "elem": 9, "op": 5, "bg": 7}
    # mcu capture: result 1:0, echo 9:2, data from 10. Log item: valid 10, mem 12:11, record
    # 67:13 (pass 13, addr 25:14, vec 57:26, elem 61:58, op 64:62, bg 67:65), seq 83:68, run 91:84
    bits = (1 | 0x02 << 2 | 1 << 10 | 3 << 11 | 1 << 13 | 0xABC << 14 | 0x80000001 << 26 | 9 << 58 | 5 << 62
            | 7 << 65 | 0x4321 << 68 | 0x77 << 84)
    d = m.unpack_diag("mcu", 0x02, bits)
    assert (d["result"], d["echo"], d["cls"], d["number"], d["valid"], d["mem"], d["seq"], d["run"]) == (
        1, 2, 0, 2, 1, 3, 0x4321, 0x77)
    assert {k: d[k] for k in rec} == rec
    assert m.pack_record("mcu", rec) == (bits >> 13) & ((1 << 55) - 1)
    # pad log item: valid 10, mem 11, record 38:12 (pass 12, addr 20:13, vec 28:21, elem 32:29,
    # op 35:33, bg 38:36), seq 54:39, run 62:55
    bits = 1 << 10 | 0x5C << 13 | 0x81 << 21 | 4 << 29 | 2 << 33 | 3 << 36 | 17 << 39 | 0xFF << 55
    d = m.unpack_diag("pad", 0, bits)
    assert (d["valid"], d["mem"], d["pass"], d["addr"], d["vec"], d["elem"], d["op"], d["bg"], d["seq"],
            d["run"]) == (1, 0, 0, 0x5C, 0x81, 4, 2, 3, 17, 0xFF)
    # counts of SRAM 3: test pass data 15:0, verify 31:16
    d = m.unpack_diag("mcu", m.diag_index(m.DIAG_CLASS_COUNT, 3), 0x23 << 2 | 0x1111 << 10 | 0xFFFF << 26)
    assert (d["echo"], d["test"], d["verify"]) == (0x23, 0x1111, 0xFFFF)
    # first fail: valid 10, record from 11
    d = m.unpack_diag("mcu", m.diag_index(m.DIAG_CLASS_FIRST, 1), 1 << 10 | m.pack_record("mcu", rec) << 11)
    assert d["valid"] == 1 and {k: d[k] for k in rec} == rec
    # solution: valid 10, found 11, repair word from 12
    word = m.repair_word("mcu", 1, rows=[(1, 9)])
    d = m.unpack_diag("mcu", m.diag_index(m.DIAG_CLASS_SOLUTION, 0), 1 << 10 | 1 << 11 | word << 12)
    assert (d["valid"], d["found"], d["word"], d["rows"]) == (1, 1, word, [(1, 9), (0, 0)])


def test_unpack_repair_by_hand():
    word = m.repair_word("mcu", 1, rows=[(0, 0), (1, 77)], ios=[(1, 30)])
    # mcu capture: result 1:0, echo 3:2, register 30:4, unverified 31
    r = m.unpack_repair("mcu", 2 | 3 << 2 | word << 4 | 1 << 31)
    assert (r["result"], r["echo"], r["word"], r["unverified"], r["rows"], r["ios"]) == (
        2, 3, word, 1, [(0, 0), (1, 77)], [(1, 30)])
    # pad: echo 2, register 14:3, unverified 15
    r = m.unpack_repair("pad", 1 << 2 | 0xFFF << 3 | 1 << 15)
    assert (r["echo"], r["word"], r["unverified"], r["apply"]) == (1, 0xFFF, 1, 1)


# ---------------------------------------------------------------- agreement with the shared definitions


def defs_values(params):
    """Every localparam of the TAP and MBIST definitions, evaluated for the given maxima."""
    env = dict(params)
    for path in (TAP_DEFS, DEFS):
        if not path.is_file():
            raise FileNotFoundError(path)
        for lineno, line in enumerate(path.read_text().splitlines(), 1):
            if not line.lstrip().startswith("localparam"):
                continue
            parsed = re.match(r"\s*localparam\s+(?:integer\s+|\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
            assert parsed, f"{path.name}:{lineno}: does not parse: {line!r}"
            expr = re.sub(r"\((\w+) > 1\) \? \$clog2\((\w+)\) : 1", r"(clog2(\2) if \1 > 1 else 1)",
                          parsed.group(2))
            expr = expr.replace("$clog2(", "clog2(")
            expr = re.sub(r"(\d+)'([bdh])([0-9a-fA-F_]+)",
                          lambda g: str(int(g.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[g.group(2)])),
                          expr)
            env[parsed.group(1)] = eval(expr, {"__builtins__": {}, "clog2": m.clog2}, env)
    return env


@pytest.mark.parametrize("cfg_name", ["mcu", "pad"])
def test_layout_agrees_with_the_definitions(cfg_name):
    c = m.CONFIGS[cfg_name]
    params = dict(NUM_MEMS=c["num_mems"], ADDR_W=c["addr_w"], DATA_W=c["data_w"], ROW_W=c["row_w"],
                  SPARE_ROWS_MAX=c["spare_rows_max"], SPARE_IOS_MAX=c["spare_ios_max"],
                  USER_ELEMENTS=c["user_elements"], FAIL_LOG_DEPTH=c["log_depth"])
    defs = defs_values(params)
    f = m.layout(cfg_name)
    shared = sorted(set(f) & set(defs))
    assert len(shared) > 80
    assert {k: f[k] for k in shared} == {k: defs[k] for k in shared}
    # codes and fixed widths the model names the same way
    names = [k for k, v in vars(m).items() if k.isupper() and isinstance(v, int) and k in defs]
    assert len(names) > 60
    assert {k: getattr(m, k) for k in names} == {k: defs[k] for k in names}


@pytest.mark.parametrize("cfg_name", ["mcu", "pad"])
def test_maxima_from_the_geometries(cfg_name):
    c = m.CONFIGS[cfg_name]
    geoms = c["geoms"]
    assert len(geoms) == c["num_mems"]
    assert c["addr_w"] == max(g.addr_w for g in geoms)
    assert c["data_w"] == max(g.width for g in geoms)
    assert c["row_w"] == max(g.row_log2 for g in geoms)
    assert c["spare_rows_max"] == max(g.spare_rows for g in geoms)
    assert c["spare_ios_max"] == max(g.spare_ios for g in geoms)
    assert [g.pipe_depth for g in geoms] == ([5, 6, 5, 5] if cfg_name == "mcu" else [5])
