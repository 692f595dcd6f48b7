"""Runs the SRAM model bench: the fault table and steering cases in Verilator and Icarus, random
traffic against a shadow memory, a load and dump round trip checked here from the wrapper
contract's bit-line mapping, and the file errors that must stop a run."""

import os
import random
import shutil
import subprocess
from pathlib import Path

import pytest

REPO = Path(__file__).resolve().parents[3]
BUILD = Path(os.environ.get("ALB_BUILD", REPO / "build"))
VERILATOR_BIN = BUILD / "mbist_sram" / "Vtb_alb_sram"
ICARUS_VVP = BUILD / "mbist_sram" / "tb_alb_sram.vvp"
TIMEOUT_S = 300

# Model A of the bench: 32 x 8, mux 4, 2 spare rows, 2 spare IOs.
A_WORDS, A_WIDTH, A_MUX, A_ROWS, A_SPARE_ROWS, A_SPARE_IOS = 32, 8, 4, 8, 2, 2
A_BL = A_WIDTH * A_MUX + A_SPARE_IOS * A_MUX


def run_verilator(workdir, args, seed=1):
    if not VERILATOR_BIN.is_file():
        pytest.fail(f"bench binary missing: {VERILATOR_BIN}")
    cmd = [str(VERILATOR_BIN), f"+workdir={workdir}", "+verilator+rand+reset+2",
           f"+verilator+seed+{seed}"] + args
    return subprocess.run(cmd, capture_output=True, text=True, timeout=TIMEOUT_S)


def run_icarus(workdir, args):
    if not ICARUS_VVP.is_file():
        pytest.fail(f"bench missing: {ICARUS_VVP}")
    vvp = shutil.which("vvp")
    assert vvp, "vvp not found: the four-state runs cannot run"
    cmd = [vvp, "-n", str(ICARUS_VVP), f"+workdir={workdir}"] + args
    return subprocess.run(cmd, capture_output=True, text=True, timeout=TIMEOUT_S)


def assert_pass(run, test):
    log = run.stdout + run.stderr
    assert run.returncode == 0 and f"PASS tb_alb_sram test={test}" in log, log[-3000:]


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_faults_verilator(tmp_path, seed):
    assert_pass(run_verilator(tmp_path, ["+test=faults"], seed), "faults")


@pytest.mark.parametrize("test", ["faults", "four_state"])
def test_icarus(tmp_path, test):
    assert_pass(run_icarus(tmp_path, [f"+test={test}"]), test)


@pytest.mark.parametrize("seed", [1, 2, 3, 4])
def test_random(tmp_path, seed):
    assert_pass(run_verilator(tmp_path, ["+test=random", f"+seed={seed}"], seed), "random")


def test_load_dump(tmp_path):
    rng = random.Random(20250301)
    rows = [rng.getrandbits(A_BL) for _ in range(A_ROWS + A_SPARE_ROWS)]
    init = tmp_path / "init.hex"
    init.write_text("".join(f"{row:010x}\n" for row in rows))

    def bit_line(address, i):
        return i * A_MUX + (address % A_MUX)

    words = []
    for address in range(A_WORDS):
        row = rows[address // A_MUX]
        words.append(sum(((row >> bit_line(address, i)) & 1) << i for i in range(A_WIDTH)))
    expect = tmp_path / "expect.hex"
    expect.write_text("".join(f"{word:02x}\n" for word in words))
    dump = tmp_path / "dump.hex"
    run = run_verilator(tmp_path, ["+test=load_dump", f"+sram0_init={init}", f"+expect={expect}",
                                   f"+sram0_dump={dump}"])
    assert_pass(run, "load_dump")
    # Every main bit line inverted by the bench's writes; the spare bit lines as loaded.
    want = []
    for r, row in enumerate(rows):
        if r < A_ROWS:
            row ^= (1 << (A_WIDTH * A_MUX)) - 1
        want.append(row)
    got = [int(line, 16) for line in dump.read_text().split()]
    assert got == want


BAD_FAULTS = {
    "unknown_class": ("SAF 1 14 0 0 1 0\n", "unknown fault class"),
    "six_fields": ("SA 1 14 0 0 1\n", "want CLASS"),
    "not_decimal": ("SA 1 0x4 0 0 1 0\n", "not a decimal"),
    "cell_outside": ("SA 10 0 0 0 1 0\n", "outside"),
    "bit_line_outside": ("TF 0 40 0 0 1 0\n", "outside"),
    "address_outside": ("AF_OTHER 3 32 0 0 0 0\n", "address past"),
    "io_outside": ("IO 10 0 0 0 1 0\n", "IO past"),
    "value_outside": ("SA 1 14 0 0 2 0\n", "out of range"),
    "same_cell": ("CFIN 1 2 1 2 1 0\n", "one cell"),
}


@pytest.mark.parametrize("name", sorted(BAD_FAULTS))
def test_bad_descriptor(tmp_path, name):
    text, message = BAD_FAULTS[name]
    faults = tmp_path / "faults.txt"
    faults.write_text(text)
    run = run_verilator(tmp_path, ["+test=load_only", f"+sram0_faults={faults}"])
    log = run.stdout + run.stderr
    assert run.returncode != 0 and message in log and "PASS" not in log, log[-2000:]


BAD_INIT = {
    "short": ("0\n" * 9, "rows, want 10"),
    "long": ("0\n" * 11, "more than 10 rows"),
    "digit": ("0\n" * 9 + "00000g0000\n", "not a hex digit"),
    "wide": ("0\n" * 9 + "10000000000\n", "more than 10 hex digits"),
}


@pytest.mark.parametrize("name", sorted(BAD_INIT))
def test_bad_init(tmp_path, name):
    text, message = BAD_INIT[name]
    init = tmp_path / "init.hex"
    init.write_text(text)
    run = run_verilator(tmp_path, ["+test=load_only", f"+sram0_init={init}"])
    log = run.stdout + run.stderr
    assert run.returncode != 0 and message in log and "PASS" not in log, log[-2000:]


@pytest.mark.parametrize("kind", ["init", "faults"])
@pytest.mark.parametrize("simulator", ["verilator", "icarus"])
def test_missing_file(tmp_path, kind, simulator):
    args = ["+test=load_only", f"+sram0_{kind}={tmp_path / 'absent.txt'}"]
    run = run_verilator(tmp_path, args) if simulator == "verilator" else run_icarus(tmp_path, args)
    log = run.stdout + run.stderr
    assert run.returncode != 0 and "cannot open" in log and "PASS" not in log, log[-2000:]
