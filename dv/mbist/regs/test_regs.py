"""sw/mbist/alb_mbist_regs.h against rtl/mbist/alb_mbist_defs.vh: both dumps, per shipped
configuration, must give the same names and values, with the parameters of the configuration's
top-level binding; the header defines nothing the dump leaves out."""

import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
HEADER = REPO / "sw" / "mbist" / "alb_mbist_regs.h"
sys.path.insert(0, str(REPO / "dv" / "mbist" / "model"))
import alb_mbist_model as model  # noqa: E402

CONFIGS = ["mcu", "pad"]
PARAMS = ["NUM_MEMS", "ADDR_W", "DATA_W", "ROW_W", "SPARE_ROWS_MAX", "SPARE_IOS_MAX",
          "USER_ELEMENTS", "FAIL_LOG_DEPTH", "IDCODE"]
GEOMETRY = ["MEM_ADDR_W", "MEM_DATA_W", "MEM_MUX_LOG2", "MEM_SPARE_ROWS", "MEM_SPARE_IOS",
            "MEM_READ_LAT"]
GEOM_W = 8  # one field of a geometry vector

# Register lengths typed from the specification's "JTAG registers" section: update and capture.
SPEC_LENGTHS = {
    "mcu": dict(CONFIG_LEN=20, ALGO_LEN=28, STATUS_LEN=81, DIAG_UPD_LEN=33, DIAG_LEN=92,
                REPAIR_UPD_LEN=30, REPAIR_LEN=32, RWORD_W=27, FREC_W=55),
    "pad": dict(CONFIG_LEN=17, ALGO_LEN=27, STATUS_LEN=64, DIAG_UPD_LEN=33, DIAG_LEN=63,
                REPAIR_UPD_LEN=14, REPAIR_LEN=16, RWORD_W=12, FREC_W=27),
}


def verilog_int(text):
    text = text.replace("_", "")
    m = re.fullmatch(r"(\d+)?'([hdbo])([0-9a-fA-F]+)|(\d+)", text)
    if not m:
        raise ValueError(f"not a Verilog number: {text!r}")
    if m.group(4):
        return int(m.group(4)), None
    width = int(m.group(1)) if m.group(1) else None
    return int(m.group(3), {"h": 16, "d": 10, "b": 2, "o": 8}[m.group(2)]), width


def verilog_value(text):
    """A number or a concatenation of sized numbers, MSB first."""
    text = text.strip()
    if not text.startswith("{"):
        return verilog_int(text)[0]
    if not text.endswith("}"):
        raise ValueError(f"not a concatenation: {text!r}")
    value = 0
    for part in text[1:-1].split(","):
        number, width = verilog_int(part.strip())
        if width is None:
            raise ValueError(f"unsized part {part!r} in a concatenation")
        value = (value << width) | number
    return value


def top_params(config):
    """Parameter values bound by rtl/mbist/alb_mbist_<config>.v."""
    text = (REPO / "rtl" / "mbist" / f"alb_mbist_{config}.v").read_text()
    values = {}
    for name in PARAMS + GEOMETRY:
        m = re.search(r"\.%s\s*\(\s*(\{[^}]*\}|[0-9_]*'?[hdbo]?[0-9a-fA-F_]+)\s*\)" % name, text)
        if not m:
            raise ValueError(f"alb_mbist_{config}.v binds no {name}")
        values[name] = verilog_value(m.group(1))
    return values


def parse_dump(text, source):
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 2 or not re.fullmatch(r"[A-Z][A-Z0-9_]*", fields[0]) \
                or not fields[1].isdigit():
            raise ValueError(f"{source}: unexpected line {line!r}")
        if fields[0] in values:
            raise ValueError(f"{source}: {fields[0]} printed twice")
        values[fields[0]] = int(fields[1])
    return values


def header_names(config):
    """Names the header defines for one configuration, prefixes dropped as the C dump drops them."""
    names = set()
    other = {"mcu": "PAD", "pad": "MCU"}[config]
    for line in HEADER.read_text().splitlines():
        m = re.match(r"#define\s+ALB_MBIST_(\w+)", line)
        if not m or m.group(1) == "REGS_H" or m.group(1).startswith(other + "_"):
            continue
        names.add(re.sub(rf"^{config.upper()}_", "", m.group(1)))
    return names


def run(cmd, **kw):
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=120, **kw)
    assert result.returncode == 0, \
        f"{' '.join(map(str, cmd))} failed:\n{result.stdout}{result.stderr}"
    return result.stdout


@pytest.fixture(scope="module")
def c_dump(tmp_path_factory):
    assert shutil.which("gcc"), "gcc is required"
    exe = tmp_path_factory.mktemp("mbist_regs_c") / "regs_dump"
    run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(REPO / "sw" / "mbist"),
         "-o", str(exe), str(HERE / "regs_dump.c")])
    return exe


def verilog_dump(tmp_path, params):
    assert shutil.which("iverilog") and shutil.which("vvp"), "Icarus Verilog is required"
    vvp = tmp_path / "regs_dump.vvp"
    overrides = [f"-Pregs_dump.{name}={value}" for name, value in params.items()]
    run(["iverilog", "-g2005", "-I", str(REPO / "rtl" / "common"), "-I",
         str(REPO / "rtl" / "mbist"), *overrides, "-o", str(vvp), str(HERE / "regs_dump.v")])
    return parse_dump(run(["vvp", "-n", str(vvp)]), "regs_dump.v")


@pytest.mark.parametrize("config", CONFIGS)
def test_header_matches_defs(config, c_dump, tmp_path):
    header = parse_dump(run([str(c_dump), config]), "regs_dump.c")
    defs = verilog_dump(tmp_path, top_params(config))
    missing_in_defs = sorted(set(header) - set(defs))
    missing_in_header = sorted(set(defs) - set(header))
    differing = {n: (header[n], defs[n]) for n in sorted(set(header) & set(defs))
                 if header[n] != defs[n]}
    assert not missing_in_defs, f"{config}: not printed from alb_mbist_defs.vh: {missing_in_defs}"
    assert not missing_in_header, f"{config}: not in the header: {missing_in_header}"
    assert not differing, f"{config}: header vs alb_mbist_defs.vh: {differing}"
    assert len(header) > 200


@pytest.mark.parametrize("config", CONFIGS)
def test_dump_covers_header(config, c_dump):
    """Every define of the header for this configuration is printed, so every one is checked."""
    printed = set(parse_dump(run([str(c_dump), config]), "regs_dump.c"))
    defined = header_names(config)
    assert defined == printed, f"defined, not printed: {sorted(defined - printed)}; " \
        f"printed, not defined: {sorted(printed - defined)}"


@pytest.mark.parametrize("config", CONFIGS)
def test_lengths_match_spec(config, c_dump):
    header = parse_dump(run([str(c_dump), config]), "regs_dump.c")
    assert {name: header[name] for name in SPEC_LENGTHS[config]} == SPEC_LENGTHS[config]


@pytest.mark.parametrize("config", CONFIGS)
def test_top_binding_matches_spec(config):
    # the specification's configuration table, as the model carries it
    cfg = model.CONFIGS[config]
    params = top_params(config)
    assert params["IDCODE"] == cfg["idcode"]
    for name, key in (("NUM_MEMS", "num_mems"), ("ADDR_W", "addr_w"), ("DATA_W", "data_w"),
                      ("ROW_W", "row_w"), ("SPARE_ROWS_MAX", "spare_rows_max"),
                      ("SPARE_IOS_MAX", "spare_ios_max"), ("USER_ELEMENTS", "user_elements"),
                      ("FAIL_LOG_DEPTH", "log_depth")):
        assert params[name] == cfg[key], name
    for k, geom in enumerate(cfg["geoms"]):
        field = {name: (params[name] >> (GEOM_W * k)) & ((1 << GEOM_W) - 1) for name in GEOMETRY}
        assert field == dict(MEM_ADDR_W=geom.addr_w, MEM_DATA_W=geom.width,
                             MEM_MUX_LOG2=geom.mux_log2, MEM_SPARE_ROWS=geom.spare_rows,
                             MEM_SPARE_IOS=geom.spare_ios, MEM_READ_LAT=geom.read_lat), f"SRAM {k}"


def test_parsers_reject_garbage():
    with pytest.raises(ValueError):
        parse_dump("CONFIG_LEN 20\nsomething else here\n", "test")
    with pytest.raises(ValueError):
        parse_dump("A 1\nA 1\n", "test")
    with pytest.raises(ValueError):
        verilog_value("{8'd1, 3}")
    assert verilog_value("{8'd8, 8'd10}") == (8 << 8) | 10


def test_header_sits_beside_the_lbist_one(tmp_path):
    """A chip with both blocks includes both headers: no name of one redefines one of the other."""
    assert shutil.which("gcc"), "gcc is required"
    source = tmp_path / "both.c"
    source.write_text('#include "alb_lbist_regs.h"\n#include "alb_mbist_regs.h"\n'
                      "int main(void) { return (int)(ALB_MBIST_IDCODE == ALB_IDCODE); }\n")
    run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(REPO / "sw" / "lbist"),
         "-I", str(REPO / "sw" / "mbist"), "-o", str(tmp_path / "both"), str(source)])
    lbist_header = REPO / "sw" / "lbist" / "alb_lbist_regs.h"
    lbist = set(re.findall(r"#define\s+(\w+)", lbist_header.read_text()))
    mbist = set(re.findall(r"#define\s+(\w+)", HEADER.read_text()))
    assert not lbist & mbist, f"defined in both: {sorted(lbist & mbist)}"
