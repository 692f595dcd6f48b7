"""sw/mbist/alb_mbist.tcl against sw/mbist/alb_mbist_regs.h and the reference model: the register
table per configuration, the packing of CONFIG, ALGO, CONTROL and DIAG writes, the decoding of
STATUS and DIAG captures, retries and refusals, run under tclsh with irscan/drscan replaced by a
recording stub."""

import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
TCL_LAYER = REPO / "sw" / "mbist" / "alb_mbist.tcl"
HEADER = REPO / "sw" / "mbist" / "alb_mbist_regs.h"
sys.path.insert(0, str(REPO / "dv" / "mbist" / "model"))
import alb_mbist_model as model  # noqa: E402

CONFIGS = ["mcu", "pad"]
# Tcl register -> header stem; CONTROL, MSTAT and ELEM are common to both configurations
STEMS = {"CONFIG": "CONFIG", "ALGO": "ALGO", "STATUS": "STATUS", "DIAG": "DIAG",
         "REPAIR": "REPAIR", "FREC": "FREC", "LOGE": "LOG", "DLOG": "DLOG", "DCNT": "DCNT",
         "DFIRST": "DFIRST", "DSOL": "DSOL", "CONTROL": "CTL", "MSTAT": "MSTAT", "ELEM": "ELEM"}
COMMON = ("CONTROL", "MSTAT", "ELEM")
FIELD_STEMS = {("ALGO", "element"): "ELEM", ("ELEM", "p"): "P"}

# irscan/drscan stubs: record every scan. STATUS captures come from ::status_queue, then
# ::status_default; a DIAG capture is ::diag_items of the index the previous DIAG scan wrote
# (its echo and data 0 if none), as the hardware returns the item through its status copy.
STUB = r"""
set ::calls {}
set ::ir ""
set ::status_queue {}
set ::status_default 0
set ::diag_items [dict create]
set ::diag_sel -1
set ::echo_lsb ECHO_LSB
proc irscan {tap ir} {
    lappend ::calls [list irscan $tap $ir]
    set ::ir $ir
}
proc drscan {tap len value} {
    lappend ::calls [list drscan $tap $len $value]
    set capture 0
    if {$::ir == 0x0c} {
        set capture $::status_default
        if {[llength $::status_queue]} {
            set capture [lindex $::status_queue 0]
            set ::status_queue [lrange $::status_queue 1 end]
        }
    } elseif {$::ir == 0x0d} {
        if {[dict exists $::diag_items $::diag_sel]} {
            set capture [dict get $::diag_items $::diag_sel]
        } elseif {$::diag_sel >= 0} {
            set capture [expr {$::diag_sel << $::echo_lsb}]
        }
        set ::diag_sel [expr {$value & 0xff}]
    }
    return [format %0*llx [expr {($len + 3) / 4}] $capture]
}
proc scans {} {
    set out {}
    foreach call $::calls {
        if {[lindex $call 0] eq "drscan"} {
            lappend out [list $::last_ir [lindex $call 2] [lindex $call 3]]
        } else {
            set ::last_ir [lindex $call 2]
        }
    }
    return $out
}
"""


def run_tcl(body):
    """Runs the stub, the layer and body as one script file, so that an error ends it."""
    tclsh = shutil.which("tclsh")
    assert tclsh, "tclsh not installed"
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as script:
        stub = STUB.replace("ECHO_LSB", str(model.layout("mcu")["DIAG_ECHO_LSB"]))
        script.write(stub + f"source {{{TCL_LAYER}}}\n" + body)
    try:
        result = subprocess.run([tclsh, script.name], capture_output=True, text=True, timeout=60)
    finally:
        os.unlink(script.name)
    assert result.returncode == 0 and not result.stderr, result.stdout + result.stderr
    return result.stdout


def header_defines():
    values = {}
    for line in HEADER.read_text().splitlines():
        m = re.match(r"#define\s+(ALB_MBIST_\w+)\s+(0x[0-9A-Fa-f]+|\d+)(?:u|ull)?\b", line)
        if m:
            values[m.group(1)] = int(m.group(2), 0)
    return values


def tcl_table():
    """{cfg: {"regs": {reg: (ir, len)}, "fields": {(reg, name): (lsb, width)}, "params": {}}}"""
    out = run_tcl("""
foreach cfg {mcu pad} {
    foreach {reg info} [mbist_fields $cfg] {
        puts "reg $cfg $reg [dict get $info ir] [dict get $info len]"
        foreach {name pos} [dict get $info fields] {
            puts "field $cfg $reg $name [lindex $pos 0] [lindex $pos 1]"
        }
    }
    foreach {key value} [mbist_params $cfg] {
        puts "param $cfg $key [list $value]"
    }
}
""")
    table = {cfg: {"regs": {}, "fields": {}, "params": {}} for cfg in CONFIGS}
    for line in out.splitlines():
        kind, cfg, *rest = line.split(maxsplit=3 if line.startswith("param") else -1)
        if kind == "reg":
            table[cfg]["regs"][rest[0]] = (rest[1], int(rest[2]))
        elif kind == "field":
            table[cfg]["fields"][(rest[0], rest[1])] = (int(rest[2]), int(rest[3]))
        else:
            table[cfg]["params"][rest[0]] = rest[1].strip("{}")
    return table


@pytest.fixture(scope="module")
def table():
    return tcl_table()


@pytest.fixture(scope="module")
def header():
    return header_defines()


def expected_header_names(cfg, table, header):
    """Header name -> value from the Tcl table, in the header's naming."""
    prefix = f"ALB_MBIST_{cfg.upper()}_"
    expected = {}
    for (reg, name), (lsb, width) in table[cfg]["fields"].items():
        if reg == "RWORD":
            continue
        stem = ("ALB_MBIST_" if reg in COMMON else prefix) + STEMS[reg] + "_" + \
            FIELD_STEMS.get((reg, name), name.upper())
        if f"{stem}_BIT" in header:
            assert width == 1, f"{reg} {name} is {width} bits"
            expected[f"{stem}_BIT"] = lsb
        else:
            expected[f"{stem}_LSB"] = lsb
            expected[f"{stem}_W"] = width
    for reg, (ir, length) in table[cfg]["regs"].items():
        if reg == "RWORD":
            continue
        if reg in COMMON:
            expected[f"ALB_MBIST_{STEMS[reg]}_{'LEN' if reg == 'CONTROL' else 'W'}"] = length
        elif ir == "-":
            expected[f"{prefix}{STEMS[reg]}_W"] = length
        else:
            expected[f"{prefix}{reg}_LEN"] = length
            assert int(ir, 0) == header[f"ALB_MBIST_IR_{reg}"], f"{reg} IR code"
    fields = table[cfg]["fields"]
    expected[f"{prefix}RWORD_W"] = table[cfg]["regs"]["RWORD"][1]
    expected[f"{prefix}RW_APPLY_BIT"] = fields[("RWORD", "apply")][0]
    expected[f"{prefix}RW_ROWS_LSB"] = fields[("RWORD", "row0_en")][0]
    expected[f"{prefix}RW_ROW_SLOT_W"] = 1 + fields[("RWORD", "row0")][1]
    expected[f"{prefix}RW_IOS_LSB"] = fields[("RWORD", "io0_en")][0]
    expected[f"{prefix}RW_IO_SLOT_W"] = 1 + fields[("RWORD", "io0")][1]
    expected["ALB_MBIST_RW_SLOT_EN_BIT"] = fields[("RWORD", "row0_en")][0] - \
        expected[f"{prefix}RW_ROWS_LSB"]
    expected["ALB_MBIST_RW_SLOT_VALUE_LSB"] = fields[("RWORD", "row0")][0] - \
        expected[f"{prefix}RW_ROWS_LSB"]
    return expected


@pytest.mark.parametrize("cfg", CONFIGS)
def test_fields_match_header(cfg, table, header):
    expected = expected_header_names(cfg, table, header)
    per_config = set(STEMS[r] for r in STEMS if r not in COMMON) | {"RW", "RWORD"}
    common = set(STEMS[r] for r in COMMON) | {"RW_SLOT"}
    layout_names = re.compile(rf"ALB_MBIST_({cfg.upper()}_({'|'.join(per_config)})|"
                              rf"({'|'.join(common)}))_\w+$")
    prefix = f"ALB_MBIST_{cfg.upper()}_"
    # update lengths (test below), one op's width, and a parameter named like the log
    not_layout = {f"{prefix}DIAG_UPD_LEN", f"{prefix}REPAIR_UPD_LEN", f"{prefix}LOG_CNT_W",
                  "ALB_MBIST_ELEM_OP_W"}
    in_header = {n for n in header if layout_names.match(n)} - not_layout
    assert set(expected) == in_header, \
        f"only in the Tcl layer: {sorted(set(expected) - in_header)}; " \
        f"only in the header: {sorted(in_header - set(expected))}"
    wrong = {n: (v, header[n]) for n, v in expected.items() if header[n] != v}
    assert not wrong, f"Tcl value, header value: {wrong}"


@pytest.mark.parametrize("cfg", CONFIGS)
def test_update_lengths_match_header(cfg, table, header):
    """DIAG and REPAIR scan the longer of their update and capture layouts."""
    fields = table[cfg]["fields"]
    prefix = f"ALB_MBIST_{cfg.upper()}_"
    assert sum(fields[("DIAG", n)][1] for n in ("index", "pop", "pop_run", "pop_seq")) == \
        header[f"{prefix}DIAG_UPD_LEN"]
    assert sum(fields[("REPAIR", n)][1] for n in ("mem", "write", "word")) == \
        header[f"{prefix}REPAIR_UPD_LEN"]
    assert table[cfg]["regs"]["DIAG"][1] == model.scan_lengths(cfg)["DIAG"]
    assert table[cfg]["regs"]["REPAIR"][1] == model.scan_lengths(cfg)["REPAIR"]


@pytest.mark.parametrize("cfg", CONFIGS)
def test_params_match_header_and_model(cfg, table, header):
    params = table[cfg]["params"]
    prefix = f"ALB_MBIST_{cfg.upper()}_"
    for key in ("num_mems", "addr_w", "data_w", "row_w", "spare_rows_max", "spare_ios_max",
                "user_elements", "fail_log_depth"):
        assert int(params[key]) == header[prefix + key.upper()], key
    assert int(params["idcode"], 0) == header["ALB_MBIST_IDCODE"] == model.IDCODE
    srams = re.findall(r"\{?([\d ]+)\}?", params["srams"].replace("} {", "}{"))
    geoms = [tuple(int(v) for v in s.split()) for s in srams if s.strip()]
    assert geoms == [(g.words, g.width, g.mux, g.spare_rows, g.spare_ios, g.read_lat)
                     for g in model.CONFIGS[cfg]["geoms"]]
    for k, g in enumerate(model.CONFIGS[cfg]["geoms"]):
        assert header[f"{prefix}SRAM{k}_ADDR_W"] == g.addr_w
        assert header[f"{prefix}SRAM{k}_MUX_LOG2"] == g.mux_log2


# ---------------------------------------------------------------- CONFIG


def scans_of(out):
    return [line.split() for line in out.splitlines() if line.startswith("0x")]


CONFIG_CASES = [
    ("mcu", "", model.RunConfig(algo=model.ALGO_MARCH_C_MINUS, mem_en=0xF)),
    ("mcu", "-algo mats+ -mems {0 2}", model.RunConfig(algo=model.ALGO_MATS_PLUS, mem_en=0x5)),
    ("mcu", "-algo MARCH_SS -mems 0x8 -bg 4 -order row",
     model.RunConfig(algo=model.ALGO_MARCH_SS, mem_en=0x8, bg=4, row_fast=True)),
    ("mcu", "-algo march_lr -bg checker -log all -mode analyze",
     model.RunConfig(algo=model.ALGO_MARCH_LR, mem_en=0xF, bg=model.BG_CHECKER, log_all=True,
                     mode=model.MODE_ANALYZE)),
    ("mcu", "-algo retention -pause 24 -bg set -mode verify -mems {3 1}",
     model.RunConfig(algo=model.ALGO_RETENTION, mem_en=0xA, bg_set=True, pause=24,
                     mode=model.MODE_VERIFY)),
    ("mcu", "-algo user -bg 5 -mode repair",
     model.RunConfig(algo=model.ALGO_USER, mem_en=0xF, bg=5, mode=model.MODE_REPAIR)),
    ("pad", "", model.RunConfig(algo=model.ALGO_MARCH_C_MINUS, mem_en=0x1)),
    ("pad", "-algo retention -mems 0 -bg 3 -pause 7 -order row -log all",
     model.RunConfig(algo=model.ALGO_RETENTION, mem_en=0x1, bg=3, pause=7, row_fast=True,
                     log_all=True)),
    ("pad", "-mems 0x1 -bg set -mode repair",
     model.RunConfig(algo=model.ALGO_MARCH_C_MINUS, mem_en=0x1, bg_set=True,
                     mode=model.MODE_REPAIR)),
]


@pytest.mark.parametrize("cfg,options,rc", CONFIG_CASES)
def test_config_packing(cfg, options, rc, header):
    out = run_tcl(f"""
mbist_target {cfg} mbist.tap
mbist_config {options}
foreach scan [scans] {{ puts $scan }}
""")
    scans = scans_of(out)
    # the refusal check's STATUS read, the CONFIG scan, the STATUS read of its result
    assert [int(s[0], 0) for s in scans] == [header["ALB_MBIST_IR_STATUS"],
                                             header["ALB_MBIST_IR_CONFIG"],
                                             header["ALB_MBIST_IR_STATUS"]]
    _, length, value = scans[1]
    assert int(length) == header[f"ALB_MBIST_{cfg.upper()}_CONFIG_LEN"] == \
        model.scan_lengths(cfg)["CONFIG"]
    assert int(value, 16) == model.pack_config(cfg, rc)
    assert int(scans[0][1]) == header[f"ALB_MBIST_{cfg.upper()}_STATUS_LEN"]


BG_MAX = {"mcu": 5, "pad": 3}  # log2 of the widest SRAM: b0..b5, b0..b3


@pytest.mark.parametrize("cfg,command,message", [
    ("mcu", "mbist_config -algo march_x", "unknown algorithm 'march_x'"),
    ("mcu", "mbist_config -algorithm mats+", "unknown option '-algorithm'"),
    ("mcu", "mbist_config -algo", "options come in pairs"),
    ("mcu", "mbist_config -mems {0 4}", "-mems SRAM 4 is out of range 0..3"),
    ("pad", "mbist_config -mems 1", "-mems SRAM 1 is out of range 0..0"),
    ("mcu", "mbist_config -mems 0x10", "-mems mask 0x10 is out of range 0x1..0xf"),
    ("mcu", "mbist_config -mems 0x0", "-mems mask 0x0 is out of range"),
    ("pad", "mbist_config -mems 0x2", "-mems mask 0x2 is out of range 0x1..0x1"),
    ("mcu", "mbist_config -mems {}", "-mems names no SRAM"),
    ("mcu", "mbist_config -mems {0 x}", "-mems SRAM 'x' is not a number"),
    ("mcu", f"mbist_config -bg {BG_MAX['mcu'] + 1}", "-bg index 6 is out of range 0..5"),
    # SRAM 3 is 16 bits wide: b0..b4
    ("mcu", "mbist_config -mems 3 -bg 5", "-bg index 5 is out of range 0..4"),
    ("pad", f"mbist_config -bg {BG_MAX['pad'] + 1}", "-bg index 4 is out of range 0..3"),
    ("pad", "mbist_config -bg stripes", "-bg index 'stripes' is not a number"),
    ("mcu", "mbist_config -pause 25", "-pause 25 is out of range 0..24"),
    ("mcu", "mbist_config -mode fast", "unknown mode 'fast' (test, analyze, repair, verify)"),
    ("mcu", "mbist_config -log some", "unknown log mode 'some' (first, all)"),
    ("mcu", "mbist_config -order diagonal", "unknown order 'diagonal' (column, row)"),
    ("mcu", "mbist_config -pause 0x100000000", "too large"),
])
def test_config_refused_before_any_scan(cfg, command, message):
    out = run_tcl(f"""
mbist_target {cfg} mbist.tap
puts [catch {{{command}}} msg]
puts $msg
puts [llength $::calls]
""")
    code, msg, calls = out.strip().split("\n")
    assert code == "1" and message in msg, msg
    assert calls == "0", f"{calls} scan calls before the refusal"


def status_capture(cfg, **fields):
    """STATUS capture from the model's layout: named fields, mem as
    [(failed, rstat, unverified)] per SRAM."""
    f = model.layout(cfg)
    base = f["STAT_FIELDS_LSB"]
    pos = dict(state=(base + f["SW_STATE_LSB"], model.STATE_W),
               verdict=(base + f["SW_VERDICT_LSB"], model.VERDICT_W),
               err_code=(base + f["SW_ERR_CODE_LSB"], model.ERR_W),
               access=(base + f["SW_ACCESS_LSB"], model.ACC_W),
               source=(base + f["SW_SOURCE_BIT"], 1),
               run_count=(base + f["SW_RUN_CNT_LSB"], model.RUN_CNT_W),
               fuse_err=(base + f["SW_FUSE_ERR_BIT"], 1), pass_=(base + f["SW_PASS_BIT"], 1),
               fails=(base + f["SW_FAILS_LSB"], model.FAIL_CNT_W),
               log_level=(base + f["SW_LOG_LEVEL_LSB"], f["LOG_CNT_W"]),
               log_ovf=(base + f["SW_LOG_OVF_BIT"], 1),
               progress=(f["STAT_PROGRESS_LSB"], model.PROGRESS_W),
               result=(0, model.RESULT_W))
    value = 0
    for name, v in fields.items():
        if name == "mem":
            for k, (failed, rstat, unverified) in enumerate(v):
                lsb = base + f["SW_MEM_LSB"] + k * f["MSTAT_W"]
                value |= (failed << (lsb + f["MSTAT_FAILED_BIT"])) \
                    | (rstat << (lsb + f["MSTAT_RSTAT_LSB"])) \
                    | (unverified << (lsb + f["MSTAT_UNVERIFIED_BIT"]))
            continue
        lsb, width = pos[name]
        assert 0 <= v < 1 << width
        value |= v << lsb
    return value


def test_config_refused_during_run():
    busy = status_capture("mcu", state=model.ST_TEST)
    out = run_tcl(f"""
set ::status_default {busy:#x}
puts [catch {{mbist_config -algo mats+}} msg]
puts $msg
puts [lsearch -all -index 0 [scans] 0x08]
""")
    code, msg, config_scans = out.split("\n")[:3]
    assert code == "1" and "a run is active (state TEST); mbist_stop first" in msg, msg
    assert config_scans == "", "CONFIG scanned during a run"


def test_dropped_short_is_an_error():
    short = status_capture("mcu", result=model.RES_DROPPED_SHORT)
    out = run_tcl(f"""
set ::status_queue {{0 {short:#x}}}
puts [catch {{mbist_config}} msg]
puts $msg
""")
    code, msg = out.strip().split("\n")
    assert code == "1" and "DROPPED_SHORT" in msg, msg


# ---------------------------------------------------------------- ALGO

USER_CASES = [
    ("mcu", "{up w0} {up r0 w1} {down r1 w0} {any r0}",
     [dict(ops="w0"), dict(ops="r0,w1"), dict(down=True, ops="r1,w0"), dict(ops="r0")]),
    ("mcu", "{up w1} {pause 0} {DOWN r1 r1 w0 r0 w1 r1 w1 r1} {pause 24} {up R0}",
     [dict(ops="w1"), dict(pause=True, p=0), dict(down=True, ops="r1,r1,w0,r0,w1,r1,w1,r1"),
      dict(pause=True, p=24), dict(ops="r0")]),
    ("mcu", " ".join(["{up r0 w1}"] * 16), [dict(ops="r0,w1")] * 16),
    ("pad", " ".join(["{down w0 r0}"] * 8), [dict(down=True, ops="w0,r0")] * 8),
    ("pad", "{pause 5}", [dict(pause=True, p=5)]),
]


@pytest.mark.parametrize("cfg,elements,spec", USER_CASES)
def test_algo_packing(cfg, elements, spec, header):
    out = run_tcl(f"""
mbist_target {cfg} mbist.tap
mbist_config -algo user
set ::calls {{}}
puts "n [mbist_algo {elements}]"
foreach scan [scans] {{ puts $scan }}
""")
    assert f"n {len(spec)}" in out.splitlines()
    scans = scans_of(out)
    ir_algo = header["ALB_MBIST_IR_ALGO"]
    writes = [s for s in scans if int(s[0], 0) == ir_algo]
    want = model.user_table_scans(cfg, [model.element(**e) for e in spec])
    assert [int(s[2], 16) for s in writes] == want
    assert all(int(s[1]) == header[f"ALB_MBIST_{cfg.upper()}_ALGO_LEN"] for s in writes)
    # one refusal check first, then each write followed by the STATUS read of its result
    irs = [int(s[0], 0) for s in scans]
    assert irs == [header["ALB_MBIST_IR_STATUS"]] + \
        [ir_algo, header["ALB_MBIST_IR_STATUS"]] * len(spec)


def test_algo_clear(header):
    out = run_tcl("""
mbist_target pad mbist.tap
puts "n [mbist_algo -clear]"
foreach scan [scans] { puts $scan }
""")
    writes = [s for s in scans_of(out) if int(s[0], 0) == header["ALB_MBIST_IR_ALGO"]]
    assert [int(s[2], 16) for s in writes] == [model.pack_algo("pad", model.ALGO_OP_CLEAR)]


@pytest.mark.parametrize("cfg,command,message", [
    ("mcu", "mbist_algo", "give the elements"),
    ("mcu", "mbist_algo {up r0 r0 r0 r0 r0 r0 r0 r0 w1}", "element 0 has 9 operations, at most 8"),
    ("mcu", "mbist_algo {up w0} {up}", "element 1 'up' has no operations"),
    ("mcu", "mbist_algo {up w0} {sideways r0}", "unknown order 'sideways'"),
    ("mcu", "mbist_algo {up w2}", "element 0: unknown operation 'w2' (r0, r1, w0, w1)"),
    ("mcu", "mbist_algo {pause 25}", "element 0 pause p 25 is out of range 0..24"),
    ("mcu", "mbist_algo {pause}", "a pause takes one p"),
    ("mcu", "mbist_algo {pause 3 4}", "a pause takes one p"),
    ("mcu", "mbist_algo " + " ".join(["{up w0}"] * 17), "17 elements given, the table holds 16"),
    ("pad", "mbist_algo " + " ".join(["{up w0}"] * 9), "9 elements given, the table holds 8"),
])
def test_algo_refused_before_any_scan(cfg, command, message):
    out = run_tcl(f"""
mbist_target {cfg} mbist.tap
puts [catch {{{command}}} msg]
puts $msg
puts [llength $::calls]
""")
    code, msg, calls = out.strip().split("\n")
    assert code == "1" and message in msg, msg
    assert calls == "0", f"{calls} scan calls before the refusal"


def test_dropped_busy_algo_replays_from_config(header):
    """A dropped ALGO leaves LOST_WRITE set, so the layer rewrites CONFIG and the elements."""
    busy = status_capture("mcu", result=model.RES_DROPPED_BUSY)
    out = run_tcl(f"""
mbist_config -algo user
set ::calls {{}}
set ::status_queue {{0 0 {busy:#x}}}
mbist_algo {{up w0}} {{up r0}}
foreach scan [scans] {{ puts $scan }}
""")
    names = {header[f"ALB_MBIST_IR_{r}"]: r for r in ("CONFIG", "ALGO", "STATUS")}
    scans = scans_of(out)
    assert [names[int(s[0], 0)] for s in scans] == \
        ["STATUS", "ALGO", "STATUS", "ALGO", "STATUS", "CONFIG", "STATUS", "ALGO", "STATUS",
         "ALGO", "STATUS"]
    elements = [model.element(ops="w0"), model.element(ops="r0")]
    assert [int(s[2], 16) for s in scans if names[int(s[0], 0)] == "ALGO"] == \
        model.user_table_scans("mcu", elements) * 2
    rc = model.RunConfig(algo=model.ALGO_USER, mem_en=0xF)
    assert [int(s[2], 16) for s in scans if names[int(s[0], 0)] == "CONFIG"] == \
        [model.pack_config("mcu", rc)]


# ---------------------------------------------------------------- CONTROL and run


def test_run_waits_for_the_run_count(header):
    before = status_capture("mcu", state=model.ST_DONE, verdict=model.VERDICT_PASS, run_count=255)
    started = status_capture("mcu", state=model.ST_TEST, run_count=0)
    out = run_tcl(f"""
set ::status_queue {{{before:#x} {before:#x} {before:#x}}}
set ::status_default {started:#x}
puts "count [mbist_run]"
mbist_stop
foreach scan [scans] {{ puts $scan }}
""")
    assert "count 0" in out.splitlines()
    controls = [int(s[2], 16) for s in scans_of(out)
                if int(s[0], 0) == header["ALB_MBIST_IR_CONTROL"]]
    assert controls == [model.pack_control("mcu", run=True), model.pack_control("mcu", stop=True)]


def test_run_not_taken_is_an_error():
    out = run_tcl("""
puts [catch {mbist_run} msg]
puts $msg
""")
    code, msg = out.strip().split("\n")
    assert code == "1" and "RUN not taken (run count still 0)" in msg, msg


def test_run_refused_during_run(header):
    busy = status_capture("mcu", state=model.ST_DRAIN)
    out = run_tcl(f"""
set ::status_default {busy:#x}
puts [catch {{mbist_run}} msg]
puts $msg
puts [lsearch -all -index 0 [scans] {header['ALB_MBIST_IR_CONTROL']:#04x}]
""")
    code, msg, controls = out.split("\n")[:3]
    assert code == "1" and "a run is active (state DRAIN)" in msg, msg
    assert controls == ""


# ---------------------------------------------------------------- STATUS and DIAG decoding


def status_lines(out):
    return [ln.split(": ", 1)[1] for ln in out.splitlines() if ln.startswith("mbist_status: ")]


def test_status_decoding():
    mem = [(1, model.RS_NONE, 0), (0, model.RS_REPAIRED, 1), (1, model.RS_NO_SPARES, 0),
           (0, model.RS_VERIFY_FAIL, 1)]
    fields = dict(state=model.ST_DONE, verdict=model.VERDICT_FAIL, err_code=model.ERR_NONE,
                  access=(1 << model.ACC_RUN_IGNORED) | (1 << model.ACC_BAD_REPAIR),
                  source=model.SOURCE_POWER_UP, run_count=0xA5, fuse_err=1,
                  pass_=model.PASS_VERIFY, mem=mem, fails=0xFFFF, log_level=16, log_ovf=1,
                  progress=0x81)
    capture = status_capture("mcu", **fields)
    decoded = model.unpack_status("mcu", capture)  # the helper agrees with the model's decoder
    assert decoded["mem"] == [dict(failed=a, rstat=b, unverified=c) for a, b, c in mem]
    assert decoded["run_count"] == 0xA5 and decoded["pass"] == 1 and decoded["progress"] == 0x81
    out = run_tcl(f"""
set ::status_default {capture:#x}
set report [mbist_status]
foreach key {{state done verdict error access source run_count fuse_err pass failed fails
             log_level log_ovf progress}} {{
    puts "field $key [dict get $report $key]"
}}
foreach sram [dict get $report srams] {{ puts "sram $sram" }}
""")
    got = dict(line.split(" ", 2)[1:] for line in out.splitlines() if line.startswith("field "))
    assert got["state"] == "DONE" and got["done"] == "1" and got["verdict"] == "FAIL"
    assert got["access"] == "RUN_IGNORED BAD_REPAIR" and got["source"] == "POWER_UP"
    assert got["run_count"] == "165" and got["fuse_err"] == "1" and got["pass"] == "verify"
    assert got["failed"] == "0 2" and got["fails"] == "65535" and got["log_level"] == "16"
    assert got["log_ovf"] == "1" and got["progress"] == "129" and got["error"] == "NONE"
    assert [ln for ln in out.splitlines() if ln.startswith("sram ")] == [
        "sram failed 1 status NONE unverified 0", "sram failed 0 status REPAIRED unverified 1",
        "sram failed 1 status NO_SPARES unverified 0",
        "sram failed 0 status VERIFY_FAIL unverified 1"]
    assert status_lines(out) == [
        "FAIL srams 0,2 fails 65535",
        "run 165 source POWER_UP pass verify fails 65535 log 16 overflow 1 progress 129 "
        "access RUN_IGNORED,BAD_REPAIR",
        "sram 0 failed 1 status NONE unverified 0", "sram 1 failed 0 status REPAIRED unverified 1",
        "sram 2 failed 1 status NO_SPARES unverified 0",
        "sram 3 failed 0 status VERIFY_FAIL unverified 1"]


@pytest.mark.parametrize("fields,line", [
    (dict(state=model.ST_TEST, progress=3, fails=7), "TEST progress 3 fails 7"),
    (dict(state=model.ST_IDLE, verdict=model.VERDICT_ERROR, err_code=model.ERR_ABORTED),
     "ERROR ABORTED"),
    (dict(state=model.ST_DONE, verdict=model.VERDICT_ERROR, err_code=model.ERR_ACCESS,
          access=(1 << model.ACC_LOST_WRITE) | (1 << model.ACC_TAP_RESET)),
     "ERROR ACCESS flags LOST_WRITE,TAP_RESET"),
    (dict(state=model.ST_DONE, verdict=model.VERDICT_ERROR, err_code=model.ERR_BAD_MODE),
     "ERROR BAD_MODE"),
    (dict(state=model.ST_DONE, verdict=model.VERDICT_PASS), "PASS"),
    (dict(state=model.ST_IDLE), "IDLE progress 0 fails 0"),
])
def test_status_lines(fields, line):
    out = run_tcl(f"""
mbist_target pad mbist.tap
set ::status_default {status_capture('pad', **fields):#x}
mbist_status
""")
    assert status_lines(out)[0] == line


def diag_capture(cfg, index, data):
    f = model.layout(cfg)
    return (index << f["DIAG_ECHO_LSB"]) | (data << f["DIAG_DATA_LSB"])


def log_item(cfg, entry, run):
    f = model.layout(cfg)
    rec = model.pack_record(cfg, entry)
    packed = entry["mem"] | (rec << f["LOG_REC_LSB"]) | (entry["seq"] << f["LOG_SEQ_LSB"])
    return 1 | (packed << f["DLOG_ENTRY_LSB"]) | (run << f["DLOG_RUN_LSB"])


def record_text(rec):
    return (f"pass {('test', 'verify')[rec['pass']]} addr {rec['addr']:#x} vec {rec['vec']:#x} "
            f"elem {rec['elem']} op {rec['op']} bg {rec['bg']}")


def test_diag_decoding(header):
    cfg = "mcu"
    f = model.layout(cfg)
    log = [dict(mem=1, **{"pass": 0}, addr=0xFFF, vec=0x80000001, elem=5, op=0, bg=7, seq=0),
           dict(mem=3, **{"pass": 1}, addr=0x0A5, vec=0x8000, elem=15, op=7, bg=4, seq=0xFFFF)]
    items = {}
    for k, entry in enumerate(log):
        index = model.diag_index(model.DIAG_CLASS_LOG, k)
        items[index] = diag_capture(cfg, index, log_item(cfg, entry, 0x5A))
        decoded = model.unpack_diag(cfg, index, items[index])
        assert decoded["valid"] == 1 and decoded["seq"] == entry["seq"] and decoded["run"] == 0x5A
    counts = {0: (3, 0), 1: (0, 0xFFFF), 2: (0x1234, 1), 3: (0, 0)}
    for n, (test, verify) in counts.items():
        index = model.diag_index(model.DIAG_CLASS_COUNT, n)
        items[index] = diag_capture(cfg, index, test | (verify << f["DCNT_VERIFY_LSB"]))
    first = dict(addr=0x123, vec=0x10, elem=1, op=1, bg=0, **{"pass": 0})
    index = model.diag_index(model.DIAG_CLASS_FIRST, 2 * 2 + 0)
    items[index] = diag_capture(cfg, index,
                                1 | (model.pack_record(cfg, first) << f["DFIRST_REC_LSB"]))
    word = model.repair_word(cfg, 1, rows=[(1, 17), (1, 300)], ios=[(1, 31)])
    index = model.diag_index(model.DIAG_CLASS_SOLUTION, 0)
    items[index] = diag_capture(cfg, index, 0b11 | (word << f["DSOL_WORD_LSB"]))
    index = model.diag_index(model.DIAG_CLASS_SOLUTION, 1)
    items[index] = diag_capture(cfg, index, 0b01)  # analysed, no repair exists
    status = status_capture(cfg, state=model.ST_DONE, verdict=model.VERDICT_FAIL,
                            log_level=len(log))
    tcl_items = " ".join(f"{i} {v:#x}" for i, v in items.items())
    out = run_tcl(f"""
set ::status_default {status:#x}
set ::diag_items [dict create {tcl_items}]
set report [mbist_diag]
puts "logs [llength [dict get $report log]]"
foreach scan [scans] {{ puts $scan }}
""")
    lines = [ln.split(": ", 1)[1] for ln in out.splitlines() if ln.startswith("mbist_diag: ")]
    want = [f"log {k} sram {e['mem']} {record_text(e)} seq {e['seq']} run 90"
            for k, e in enumerate(log)]
    for n in range(4):
        want.append(f"sram {n} fails test {counts[n][0]} verify {counts[n][1]}")
        want.append(f"sram {n} first test " + (record_text(first) if n == 2 else "none"))
        want.append(f"sram {n} first verify none")
        want.append(f"sram {n} solution " + {0: "rows 17,300 ios 31", 1: "UNREPAIRABLE"}
                    .get(n, "none"))
    assert lines == want
    assert "logs 2" in out.splitlines()
    # every DIAG write is an item select: index field only, the rest 0
    written = {int(s[2], 16) for s in scans_of(out) if int(s[0], 0) == header["ALB_MBIST_IR_DIAG"]}
    assert written == {model.pack_diag(cfg, i) for i in list(items) + [
        model.diag_index(model.DIAG_CLASS_FIRST, m) for m in range(8)] + [
        model.diag_index(model.DIAG_CLASS_SOLUTION, n) for n in range(4)]}


def test_diag_never_echoed_is_an_error():
    out = run_tcl("""
proc drscan {tap len value} { return [format %0*x [expr {($len + 3) / 4}] 0] }
puts [catch {mbist_diag} msg]
puts $msg
""")
    code, msg = out.strip().split("\n")
    assert code == "1" and "never echoed" in msg, msg
