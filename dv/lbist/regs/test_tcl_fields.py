"""sw/lbist/alb_lbist.tcl against sw/lbist/alb_lbist_regs.h (and CHAINLEN against the
specification's table): the register table per configuration, writes, replays and refusals, run
under tclsh with irscan/drscan replaced by a recording stub."""

import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
TCL_LAYER = REPO / "sw" / "lbist" / "alb_lbist.tcl"
HEADER = REPO / "sw" / "lbist" / "alb_lbist_regs.h"
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
import alb_model as model  # noqa: E402

CONFIGS = ["mcu", "pad"]
PER_CONFIG_REGS = ["CONFIG", "MASK", "EXPECT", "CHAINLEN", "CONTROL", "STATUS", "DIAG", "DITEM"]
# Tcl field names whose header stem differs from the upper-cased name
HEADER_STEM = {("EXPECT", "signature"): "SIG", ("DITEM", "signature"): "SIG",
               ("DITEM", "length"): "LEN"}

# irscan/drscan stubs: record every scan; STATUS captures return the next queued result code.
STUB = r"""
set ::calls {}
set ::ir ""
set ::status_results {}
proc irscan {tap ir} {
    lappend ::calls [list irscan $tap $ir]
    set ::ir $ir
}
proc drscan {tap len value} {
    lappend ::calls [list drscan $tap $len $value]
    set result 0
    if {$::ir == 0x0c && [llength $::status_results]} {
        set result [lindex $::status_results 0]
        set ::status_results [lrange $::status_results 1 end]
    }
    return [format %0*x [expr {($len + 3) / 4}] $result]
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


def run_tcl(body, tmp_dir=None):
    """Runs the stub, the layer and body as one script file: tclsh reading standard input goes on
    after an error and exits 0, a script file ends at the first one."""
    tclsh = shutil.which("tclsh")
    assert tclsh, "tclsh not installed"
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False, dir=tmp_dir) as script:
        script.write(STUB + f"source {{{TCL_LAYER}}}\n" + body)
    try:
        result = subprocess.run([tclsh, script.name], capture_output=True, text=True, timeout=60)
    finally:
        os.unlink(script.name)
    assert result.returncode == 0 and not result.stderr, result.stdout + result.stderr
    return result.stdout


def header_defines():
    values = {}
    for line in HEADER.read_text().splitlines():
        m = re.match(r"#define\s+(ALB_\w+)\s+(0x[0-9A-Fa-f]+|\d+)(?:u|ull)?\b", line)
        if m:
            values[m.group(1)] = int(m.group(2), 0)
    return values


def tcl_table():
    """{cfg: {"regs": {reg: (ir, len)}, "fields": {(reg, name): (lsb, width)}, "params": {}}}"""
    out = run_tcl("""
foreach cfg {mcu pad} {
    foreach {reg info} [lbist_fields $cfg] {
        puts "reg $cfg $reg [dict get $info ir] [dict get $info len]"
        foreach {name pos} [dict get $info fields] {
            puts "field $cfg $reg $name [lindex $pos 0] [lindex $pos 1]"
        }
    }
    foreach {key value} [lbist_params $cfg] {
        puts "param $cfg $key $value"
    }
}
""")
    table = {cfg: {"regs": {}, "fields": {}, "params": {}} for cfg in CONFIGS}
    for line in out.splitlines():
        kind, cfg, *rest = line.split()
        if kind == "reg":
            table[cfg]["regs"][rest[0]] = (rest[1], int(rest[2]))
        elif kind == "field":
            table[cfg]["fields"][(rest[0], rest[1])] = (int(rest[2]), int(rest[3]))
        else:
            table[cfg]["params"][rest[0]] = int(rest[1], 0)
    return table


@pytest.fixture(scope="module")
def table():
    return tcl_table()


@pytest.fixture(scope="module")
def header():
    return header_defines()


@pytest.mark.parametrize("cfg", CONFIGS)
def test_fields_match_header(cfg, table, header):
    prefix = f"ALB_{cfg.upper()}_"
    expected = {}  # header name -> value the Tcl table gives
    for (reg, name), (lsb, width) in table[cfg]["fields"].items():
        if reg == "CONTROL":
            expected[f"ALB_CTL_{name.upper()}_BIT"] = lsb
            assert width == 1, f"CONTROL {name} is {width} bits"
            continue
        stem = f"{prefix}{reg}_{HEADER_STEM.get((reg, name), name.upper())}"
        if width == 1:
            expected[f"{stem}_BIT"] = lsb
        else:
            expected[f"{stem}_LSB"] = lsb
            expected[f"{stem}_W"] = width
    for reg, (ir, length) in table[cfg]["regs"].items():
        if reg == "DITEM":
            expected[f"{prefix}DIAG_DATA_W"] = length
            continue
        expected[f"{prefix}{reg}_LEN"] = length
        assert int(ir, 0) == header[f"ALB_IR_{reg}"], f"{reg} IR code"
    expected["ALB_CTL_LEN"] = table[cfg]["regs"]["CONTROL"][1]

    # every register field the header defines is in the Tcl table, and the reverse
    register_names = re.compile(rf"{prefix}({'|'.join(PER_CONFIG_REGS)})_\w+$")
    params = {f"{prefix}{key.upper()}" for key in table[cfg]["params"]}  # MASK_ENTRIES
    in_header = {n for n in header if register_names.match(n) and n not in params} | \
        {n for n in header if n.startswith("ALB_CTL_")}
    assert set(expected) == in_header, \
        f"only in the Tcl layer: {sorted(set(expected) - in_header)}; " \
        f"only in the header: {sorted(in_header - set(expected))}"
    wrong = {n: (v, header[n]) for n, v in expected.items() if header[n] != v}
    assert not wrong, f"Tcl value, header value: {wrong}"


@pytest.mark.parametrize("cfg", CONFIGS)
def test_params_match_header(cfg, table, header):
    params = table[cfg]["params"]
    for key, value in params.items():
        if key == "default_poly":
            assert value == model.DEFAULT_POLY[params["prpg_w"]], "default PRPG polynomial"
        else:
            assert header[f"ALB_{cfg.upper()}_{key.upper()}"] == value, key


def field_value(value_hex, header, cfg, reg, name):
    prefix = f"ALB_{cfg.upper()}_{reg}_{name}"
    value = int(value_hex, 16)
    if f"{prefix}_BIT" in header:
        return (value >> header[f"{prefix}_BIT"]) & 1
    return (value >> header[f"{prefix}_LSB"]) & ((1 << header[f"{prefix}_W"]) - 1)


@pytest.mark.parametrize("cfg,seed", [("mcu", 0x8000_0000_0000_0001), ("pad", 0xFFFF_FFFF)])
def test_config_write_positions(cfg, seed, header):
    """The CONFIG scan carries each value at the header's position; defaults from the model."""
    out = run_tcl(f"""
lbist_select {cfg} alb.tap
lbist_config -patterns 100 -seed {seed:#x} -shift_div 3 -settle 2
foreach scan [scans] {{ puts $scan }}
""")
    scans = [line.split() for line in out.splitlines()]
    writes = [s for s in scans if int(s[0], 0) == header["ALB_IR_CONFIG"]]
    assert len(writes) == 1, scans
    _, length, value = writes[0]
    params = model.CONFIGS[cfg]
    assert int(length) == header[f"ALB_{cfg.upper()}_CONFIG_LEN"]
    want = {"PATTERNS": 100, "SEED": seed, "POLY": model.DEFAULT_POLY[params.prpg_w],
            "CHAIN_LEN": params.max_chain_len, "SHIFT_DIV": 2, "SETTLE": 1,
            "CKPT_LOG2": model.default_klog(params, 100)}
    got = {name: field_value(value, header, cfg, "CONFIG", name) for name in want}
    assert got == want
    # a write is checked by the STATUS read that follows it
    assert [int(s[0], 0) for s in scans][-2:] == [header["ALB_IR_CONFIG"], header["ALB_IR_STATUS"]]


@pytest.mark.parametrize("cfg,command,message", [
    ("pad", "lbist_config -patterns 16 -seed 0x100000000", "does not fit in 32 bits"),
    ("pad", "lbist_config -patterns 16 -seed 4294967296", "does not fit in 32 bits"),
    ("pad", "lbist_config -patterns 16 -seed 1 -poly 0x1_0000_0001", "does not fit in 32 bits"),
    ("mcu", "lbist_config -patterns 16 -seed 0x10000000000000000", "does not fit in 64 bits"),
    ("mcu", "lbist_config -patterns 65536 -seed 1", "does not fit in 16 bits"),
    ("mcu", "lbist_config -patterns 16 -seed 1 -shift_div 17", "out of range 1..16"),
    ("pad", "lbist_mask -chain 4 -from 0 -to 1", "out of range 0..3"),
    ("mcu", "lbist_mask -chain 32 -from 0 -to 1", "out of range 0..31"),
    ("pad", "lbist_expect 0x1_0000_0000", "does not fit in 32 bits"),
    ("pad", "lbist_expect 1 {1 2 3 4 5 6 7 8 9}", "9 checkpoints given, 8 kept"),
])
def test_refused_before_any_scan(cfg, command, message):
    out = run_tcl(f"""
lbist_select {cfg} alb.tap
puts [catch {{{command}}} msg]
puts $msg
puts [llength $::calls]
""")
    code, msg, calls = out.strip().split("\n")
    assert code == "1" and message in msg, msg
    assert calls == "0", f"{calls} scan calls before the refusal"


def test_pad_accepts_32_bit_seed_and_last_chain(header):
    out = run_tcl("""
lbist_select pad alb.tap
lbist_config -patterns 16 -seed 0xffffffff
lbist_mask -chain 3 -from 5 -to 9
foreach scan [scans] { puts $scan }
""")
    scans = [line.split() for line in out.splitlines()]
    masks = [s for s in scans if int(s[0], 0) == header["ALB_IR_MASK"]]
    assert len(masks) == 1
    assert [field_value(masks[0][2], header, "pad", "MASK", n) for n in
            ("OP", "CHAIN", "FIRST", "LAST")] == [1, 3, 5, 9]


def test_dropped_busy_mask_replays_from_config(header):
    """A dropped MASK leaves LOST_WRITE set, so the layer rewrites CONFIG and then the MASK."""
    out = run_tcl("""
lbist_config -patterns 16 -seed 1
set ::calls {}
set ::status_results {0 1}
lbist_mask -chain 7 -from 0 -to 15
foreach scan [scans] { puts [lindex $scan 0] }
""")
    ir = {header[f"ALB_IR_{r}"]: r for r in ("CONFIG", "MASK", "STATUS")}
    sequence = [ir[int(line, 0)] for line in out.split()]
    assert sequence == ["STATUS", "MASK", "STATUS", "CONFIG", "STATUS", "MASK", "STATUS"]


def test_dropped_short_is_an_error():
    out = run_tcl("""
set ::status_results {0 2}
puts [catch {lbist_config -patterns 16 -seed 1} msg]
puts $msg
""")
    code, msg = out.strip().split("\n")
    assert code == "1" and "DROPPED_SHORT" in msg


# ---------------------------------------------------------------- CHAINLEN
# Typed from the specification's CHAINLEN table (IR 0x0E): (lsb, width) per field and length.
SPEC_CHAINLEN_IR = 0x0E
SPEC_STATUS_IR = 0x0C
SPEC_CHAINLEN = {"mcu": dict(length=16, fields={"chain": (0, 5), "length": (5, 11)}),
                 "pad": dict(length=9, fields={"chain": (0, 2), "length": (2, 7)})}
SPEC_MAX_CHAIN_LEN = {"mcu": 1024, "pad": 64}
SPEC_NUM_CHAINS = {"mcu": 32, "pad": 4}
SPEC_IR_NAMES = {0x08: "CONFIG", 0x09: "MASK", 0x0A: "EXPECT", SPEC_CHAINLEN_IR: "CHAINLEN",
                 SPEC_STATUS_IR: "STATUS"}


def ir_sequence(out):
    return [SPEC_IR_NAMES[int(line.split()[0], 0)] for line in out.splitlines()]


def spec_field(value, cfg, name):
    lsb, width = SPEC_CHAINLEN[cfg]["fields"][name]
    return (value >> lsb) & ((1 << width) - 1)


@pytest.mark.parametrize("cfg,chain_len,chain,length", [
    ("mcu", 1024, 31, 1023), ("mcu", 40, 5, 37), ("mcu", 40, 0, 0),
    ("pad", 64, 3, 63), ("pad", 40, 1, 37)])
def test_chain_len_packing(cfg, chain_len, chain, length):
    out = run_tcl(f"""
lbist_select {cfg} alb.tap
lbist_config -patterns 16 -seed 1 -chain_len {chain_len}
set ::calls {{}}
lbist_chain_len -chain {chain} -length {length}
foreach scan [scans] {{ puts $scan }}
""")
    scans = [line.split() for line in out.splitlines()]
    # refused-during-run check, the CHAINLEN scan, the STATUS read of its result
    assert [int(s[0], 0) for s in scans] == [SPEC_STATUS_IR, SPEC_CHAINLEN_IR, SPEC_STATUS_IR]
    _, scan_len, value_hex = scans[1]
    value = int(value_hex, 16)
    assert int(scan_len) == SPEC_CHAINLEN[cfg]["length"]
    assert value < 1 << SPEC_CHAINLEN[cfg]["length"]
    assert spec_field(value, cfg, "chain") == chain
    assert spec_field(value, cfg, "length") == length


@pytest.mark.parametrize("cfg,chain_len,command,message", [
    ("mcu", 1024, f"lbist_chain_len -chain {SPEC_NUM_CHAINS['mcu']} -length 5",
     "out of range 0..31"),
    ("pad", 64, f"lbist_chain_len -chain {SPEC_NUM_CHAINS['pad']} -length 5",
     "out of range 0..3"),
    ("mcu", 40, "lbist_chain_len -chain 5 -length 41", "over the configured chain length 40"),
    ("pad", 40, "lbist_chain_len -chain 1 -length 41", "over the configured chain length 40"),
    # L over MAX_CHAIN_LEN is the controller's BAD_CHAIN_LEN; the layer still bounds LC by MAX
    ("mcu", 1500, f"lbist_chain_len -chain 5 -length {SPEC_MAX_CHAIN_LEN['mcu'] + 1}",
     "out of range 0..1024"),
    ("pad", 100, f"lbist_chain_len -chain 1 -length {SPEC_MAX_CHAIN_LEN['pad'] + 1}",
     "out of range 0..64"),
    ("mcu", 40, "lbist_chain_len -chain 5", "-length is required"),
    ("mcu", 40, "lbist_chain_len -chain 5 -length 0x", "is not a number"),
    ("mcu", None, "lbist_chain_len -chain 5 -length 3", "no lbist_config yet"),
])
def test_chain_len_refused_before_any_scan(cfg, chain_len, command, message):
    config = "" if chain_len is None else f"lbist_config -patterns 16 -seed 1 -chain_len {chain_len}"
    out = run_tcl(f"""
lbist_select {cfg} alb.tap
{config}
set ::calls {{}}
puts [catch {{{command}}} msg]
puts $msg
puts [llength $::calls]
""")
    code, msg, calls = out.strip().split("\n")
    assert code == "1" and message in msg, msg
    assert calls == "0", f"{calls} scan calls before the refusal"


def test_dropped_busy_chain_len_replays_from_config():
    """CHAINLEN sets LOST_WRITE when dropped, like MASK: CONFIG, then the CHAINLEN again."""
    out = run_tcl("""
lbist_config -patterns 16 -seed 1 -chain_len 40
set ::calls {}
set ::status_results {0 1}
lbist_chain_len -chain 5 -length 37
foreach scan [scans] { puts [lindex $scan 0] }
""")
    assert ir_sequence(out) == ["STATUS", "CHAINLEN", "STATUS", "CONFIG", "STATUS", "CHAINLEN",
                                "STATUS"]


def test_dropped_busy_mask_replays_chain_len():
    """The replay after a dropped MASK rewrites CONFIG, the chain lengths and the windows."""
    out = run_tcl("""
lbist_config -patterns 16 -seed 1 -chain_len 40
lbist_chain_len -chain 5 -length 37
lbist_chain_len -chain 17 -length 39
set ::calls {}
set ::status_results {0 1}
lbist_mask -chain 7 -from 0 -to 15
foreach scan [scans] { puts $scan }
""")
    scans = [line.split() for line in out.splitlines()]
    assert ir_sequence(out) == ["STATUS", "MASK", "STATUS", "CONFIG", "STATUS", "CHAINLEN",
                                "STATUS", "CHAINLEN", "STATUS", "MASK", "STATUS"]
    replayed = [int(s[2], 16) for s in scans if int(s[0], 0) == SPEC_CHAINLEN_IR]
    assert [(spec_field(v, "mcu", "chain"), spec_field(v, "mcu", "length")) for v in replayed] \
        == [(5, 37), (17, 39)]


def test_config_forgets_chain_lens():
    """A new lbist_config clears the chain lengths: not replayed, and LC checked against its L."""
    out = run_tcl("""
lbist_config -patterns 16 -seed 1 -chain_len 40
lbist_chain_len -chain 5 -length 37
lbist_config -patterns 16 -seed 1 -chain_len 20
puts [catch {lbist_chain_len -chain 5 -length 37} msg]
puts $msg
set ::calls {}
set ::status_results {0 1}
lbist_mask -chain 7 -from 0 -to 15
foreach scan [scans] { puts [lindex $scan 0] }
""")
    code, msg, *irs = out.strip().split("\n")
    assert code == "1" and "over the configured chain length 20" in msg, msg
    assert ir_sequence("\n".join(irs)) == ["STATUS", "MASK", "STATUS", "CONFIG", "STATUS",
                                           "MASK", "STATUS"]


@pytest.mark.parametrize("cfg,windows", [("mcu", 32), ("pad", 4)])  # spec MASK_ENTRIES
def test_mask_table_size(cfg, windows):
    """Every window of the table is written; the next one is refused before its scan."""
    out = run_tcl(f"""
lbist_select {cfg} alb.tap
lbist_config -patterns 16 -seed 1
for {{set w 0}} {{$w < {windows}}} {{incr w}} {{
    lbist_mask -chain [expr {{$w % {SPEC_NUM_CHAINS[cfg]}}}] -from $w -to $w
}}
puts [llength [lsearch -all -index 0 [scans] 0x09]]
set ::calls {{}}
puts [catch {{lbist_mask -chain 0 -from 0 -to 1}} msg]
puts $msg
puts [llength $::calls]
""")
    written, code, msg, calls = out.strip().split("\n")
    assert int(written) == windows
    assert code == "1" and f"holds {windows} windows" in msg, msg
    assert calls == "0"
