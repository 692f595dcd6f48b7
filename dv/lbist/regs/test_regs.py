"""sw/lbist/alb_lbist_regs.h against rtl/lbist/alb_lbist_defs.vh: both dumps, per shipped
configuration, must give the same names and values. Parameters come from the configuration's
top-level binding."""

import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[2]
sys.path.insert(0, str(REPO / "dv" / "lbist" / "model"))
import alb_model  # noqa: E402

PARAMS = ["NUM_CHAINS", "MAX_CHAIN_LEN", "PRPG_W", "MISR_W", "NUM_DOMAINS", "MASK_ENTRIES",
          "CKPT_DEPTH", "PATTERN_W", "IDCODE"]


def verilog_int(text):
    text = text.replace("_", "")
    m = re.fullmatch(r"(?:\d+)?'([hdbo])([0-9a-fA-F]+)|(\d+)", text)
    if not m:
        raise ValueError(f"not a Verilog number: {text!r}")
    if m.group(3):
        return int(m.group(3))
    return int(m.group(2), {"h": 16, "d": 10, "b": 2, "o": 8}[m.group(1)])


def top_params(config):
    """Parameter values bound by rtl/lbist/alb_lbist_<config>.v."""
    text = (REPO / "rtl" / "lbist" / f"alb_lbist_{config}.v").read_text()
    values = {}
    for name in PARAMS:
        m = re.search(r"\.%s\s*\(\s*([0-9_]*'?[hdbo]?[0-9a-fA-F_]+)\s*\)" % name, text)
        if not m:
            raise ValueError(f"alb_lbist_{config}.v binds no {name}")
        values[name] = verilog_int(m.group(1))
    return values


def parse_dump(text, source):
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) != 2 or not re.fullmatch(r"[A-Z][A-Z0-9_]*", fields[0]):
            raise ValueError(f"{source}: unexpected line {line!r}")
        if fields[0] in values:
            raise ValueError(f"{source}: {fields[0]} printed twice")
        values[fields[0]] = int(fields[1])
    return values


def run(cmd, **kw):
    result = subprocess.run(cmd, capture_output=True, text=True, **kw)
    assert result.returncode == 0, f"{' '.join(map(str, cmd))} failed:\n{result.stdout}{result.stderr}"
    return result.stdout


@pytest.fixture(scope="module")
def c_dump(tmp_path_factory):
    assert shutil.which("gcc"), "gcc is required"
    exe = tmp_path_factory.mktemp("regs_c") / "regs_dump"
    run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-I", str(REPO / "sw" / "lbist"),
         "-o", str(exe), str(HERE / "regs_dump.c")])
    return exe


def verilog_dump(tmp_path, params):
    assert shutil.which("iverilog") and shutil.which("vvp"), "Icarus Verilog is required"
    vvp = tmp_path / "regs_dump.vvp"
    overrides = [f"-Pregs_dump.{name}={value}" for name, value in params.items()]
    run(["iverilog", "-g2005", "-I", str(REPO / "rtl" / "lbist"), "-I", str(REPO / "rtl" / "common"),
         *overrides, "-o", str(vvp),
         str(HERE / "regs_dump.v")])
    return parse_dump(run(["vvp", "-n", str(vvp)]), "regs_dump.v")


@pytest.mark.parametrize("config", ["mcu", "pad"])
def test_header_matches_defs(config, c_dump, tmp_path):
    params = top_params(config)
    header = parse_dump(run([str(c_dump), config]), "regs_dump.c")
    defs = verilog_dump(tmp_path, params)
    missing_in_defs = sorted(set(header) - set(defs))
    missing_in_header = sorted(set(defs) - set(header))
    differing = {n: (header[n], defs[n]) for n in sorted(set(header) & set(defs)) if header[n] != defs[n]}
    assert not missing_in_defs, f"{config}: not printed from alb_lbist_defs.vh: {missing_in_defs}"
    assert not missing_in_header, f"{config}: not in the header: {missing_in_header}"
    assert not differing, f"{config}: header vs alb_lbist_defs.vh: {differing}"
    assert len(header) > 100


@pytest.mark.parametrize("config", ["mcu", "pad"])
def test_top_binding_matches_spec(config):
    # the specification's configuration table, as the model carries it
    cfg = alb_model.CONFIGS[config]
    params = top_params(config)
    assert params["IDCODE"] == alb_model.IDCODE
    for name in PARAMS[:-1]:
        assert params[name] == getattr(cfg, name.lower()), name


def test_dump_rejects_garbage():
    with pytest.raises(ValueError):
        parse_dump("CONFIG_LEN 165\nsomething else here\n", "test")
    with pytest.raises(ValueError):
        parse_dump("A 1\nA 1\n", "test")
