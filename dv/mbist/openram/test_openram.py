"""The real-macro test: alb_mbist with one collar and the PDK's OpenRAM 512 x 32 model, in Icarus.
March C- on the good macro gives PASS; a cell held stuck after the first w0 gives FAIL with the
fail records worked out here from March C- itself. The macro is read from $PDK_ROOT when the
test runs (never copied into the repository); a missing file fails the test."""

import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
PDK_ROOT = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
MACRO = (PDK_ROOT / "sky130A" / "libs.ref" / "sky130_sram_macros" / "verilog" /
         "sky130_sram_2kbyte_1rw1r_32x512_8.v")
OUT = BUILD / "mbist_openram"
BENCH = ["dv/mbist/openram/alb_tb_openram_sram.sv", "dv/mbist/openram/alb_tb_compare_x_checker.sv",
         "dv/mbist/openram/tb_alb_mbist_openram.sv"]
TIMEOUT_S = 1200

# The bench's configuration.
FAIL_LOG_DEPTH = 4
VERDICT_PASS, VERDICT_FAIL = 1, 2
# March C- (specification, "Algorithms"): per element, its ops as (write, data).
MARCH_C_MINUS = [[(1, 0)], [(0, 0), (1, 1)], [(0, 1), (1, 0)], [(0, 0), (1, 1)], [(0, 1), (1, 0)],
                 [(0, 0)]]


def expected_fails(value):
    """(element, op) of each failing read of a cell stuck at value under March C- with
    background 0: every read of its address that expects the other value, in op order."""
    return [(element, op) for element, ops in enumerate(MARCH_C_MINUS)
            for op, (write, data) in enumerate(ops) if not write and data != value]


def sources():
    """The bench sources: the MBIST file list (nested -f lists, +incdir+) and the bench."""
    files, incdirs = [], ["rtl/common", "dv/common/jtag"]

    def read(path):
        for line in (REPO / path).read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                read(line[3:].strip())
            elif line.startswith("+incdir+"):
                incdirs.append(line[len("+incdir+"):])
            else:
                files.append(line)

    read("rtl/mbist/mbist.f")
    return files, incdirs


MEM_DECL = re.compile(r"^[ \t]*reg \[DATA_WIDTH-1:0\][ \t]+mem \[0:RAM_DEPTH-1\];[ \t]*\n", re.M)
DOUT0_DECL = re.compile(r"^[ \t]*reg \[DATA_WIDTH-1:0\][ \t]+dout0;[ \t]*\n", re.M)


def macro_for_icarus():
    """The model as Icarus takes it, written to the build folder: its array declared before the
    code that reads it (Icarus rejects the use before the declaration), and a timescale, since
    the file has none and its delays are in ns."""
    text = MACRO.read_text()
    decl = MEM_DECL.findall(text)
    anchor = DOUT0_DECL.findall(text)
    assert len(decl) == 1 and len(anchor) == 1, f"{MACRO}: not the expected model text"
    text = MEM_DECL.sub("", text)
    text = DOUT0_DECL.sub(lambda m: m.group(0) + decl[0], text)
    out = OUT / MACRO.name
    out.write_text("`timescale 1ns / 1ps\n" + text)
    return out


@pytest.fixture(scope="module")
def bench():
    assert MACRO.is_file(), f"OpenRAM model missing: {MACRO}"
    iverilog = shutil.which("iverilog")
    assert iverilog, "iverilog not found: the real-macro test cannot run"
    files, incdirs = sources()
    OUT.mkdir(parents=True, exist_ok=True)
    vvp = OUT / "tb_alb_mbist_openram.vvp"
    cmd = [iverilog, "-g2012", "-s", "tb_alb_mbist_openram", "-o", str(vvp)]
    cmd += [f"-I{d}" for d in incdirs] + files + BENCH + [str(macro_for_icarus())]
    build = subprocess.run(cmd, cwd=REPO, capture_output=True, text=True)
    assert build.returncode == 0, "iverilog failed:\n" + build.stdout + build.stderr[-4000:]
    return vvp


def run_bench(vvp, plusargs):
    run = subprocess.run(["vvp", "-n", str(vvp)] + plusargs, cwd=OUT, capture_output=True,
                         text=True, timeout=TIMEOUT_S)
    log = run.stdout + run.stderr
    assert run.returncode == 0 and "PASS tb_alb_mbist_openram" in log, log[-4000:]


def test_march_c_pass(bench):
    run_bench(bench, [f"+expect_verdict={VERDICT_PASS}", "+expect_fails=0"])


# A corner, a middle address and the last one; both stuck values.
STUCK_CELLS = [(0, 0, 1), (137, 19, 1), (300, 7, 0), (511, 31, 1)]


@pytest.mark.parametrize("address,bit,value", STUCK_CELLS)
def test_march_c_stuck_cell(bench, address, bit, value):
    # Each failing read's record: that address, the vector of that bit, its element and op.
    fails = expected_fails(value)
    plusargs = [f"+stuck_addr={address}", f"+stuck_bit={bit}", f"+stuck_value={value}",
                f"+expect_verdict={VERDICT_FAIL}", f"+expect_fails={len(fails)}"]
    plusargs += [f"+expect_op{k}={element}:{op}" for k, (element, op) in enumerate(fails)]
    run_bench(bench, plusargs)
