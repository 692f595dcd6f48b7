# Stuck-at coverage of the mcu fixture after the 4,096-pattern run (target: at least 92%), with the
# fault list's collapsing and the error-signature shortcut checked on their own.

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import alb_faults  # noqa: E402
import alb_fixture  # noqa: E402
import alb_model  # noqa: E402

COVERAGE_TARGET = 92.0
SAMPLE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "lbist" / "fault" / \
    "mcu_sample.txt"


@pytest.fixture(scope="module")
def fixture():
    return alb_fixture.fixture("mcu")


@pytest.fixture(scope="module")
def faults(fixture):
    return alb_faults.collapsed_faults(fixture)


def test_collapsing(fixture, faults):
    circuit = fixture.circuit
    print(f"\n{len(faults)} collapsed stuck-at faults of {2 * len(circuit.lines)}")
    classes = alb_faults.fault_classes(fixture)
    assert sorted(fid for members in classes for fid in members) == list(range(2 * len(circuit.lines)))
    assert len(classes) == len(faults) < 2 * len(circuit.lines)
    assert len({f.name for f in faults}) == len(faults)
    class_of = {fid: j for j, members in enumerate(classes) for fid in members}
    for members in classes:
        assert len({fid // 2 for fid in members}) == len(members), "a line's SA0 and SA1 merged"
    # a single-fanout NAND: input SA0 is output SA1, input SA1 stays apart
    for gate in (n for n in circuit.nodes if n.kind == "NAND2"):
        out = gate.outs[0].reader
        if out.kind == "__fork__" and len(out.outs) == 1:
            break
    a, y = gate.ins[0].index, gate.outs[0].index
    assert class_of[2 * a] == class_of[2 * y + 1]
    assert class_of[2 * a + 1] != class_of[2 * y]
    # the scan cell's mux and flop pins are faults of their own
    flop = fixture.cell_flop[40]
    for pin in ("si", "se", "di", "q", "clk"):
        assert any(f.site == f"{flop.name}/{pin}" for f in faults), pin


def test_error_signatures_match_compact(fixture, faults):
    cfg = alb_model.CONFIGS["mcu"]
    patterns, seed = 300, 0x77
    poly = alb_model.DEFAULT_POLY[cfg.prpg_w]
    klog = 5
    loads = alb_model.prpg_loads(cfg, seed, poly, fixture.chain_len, patterns + 1)[:patterns]
    good = fixture.responses(loads)
    shortcut = alb_faults.RunSignatures(cfg, patterns, fixture.chain_len, klog)
    good_sigs = alb_model.compact(cfg, good, klog)
    seen = 0
    for f in faults[::997]:
        bad = fixture.responses(loads, fault=(f.line, f.value))
        bad_sigs = alb_model.compact(cfg, bad, klog)
        checkpoints, final = shortcut.error_signatures(bad ^ good)
        assert final == bad_sigs.final ^ good_sigs.final, f.name
        assert checkpoints == [a ^ b for a, b in zip(bad_sigs.checkpoints, good_sigs.checkpoints)], f.name
        seen += bool(final)
    assert seen, "no sampled fault changed the signature"


def test_coverage_after_4096_patterns(faults):
    verdicts = alb_faults.run_verdicts("mcu", faults=faults)
    undetected = [v.fault.name for v in verdicts if v.verdict == "PASS"]
    errors = sum(v.verdict == "ERROR" for v in verdicts)
    coverage = 100.0 * (len(verdicts) - len(undetected)) / len(verdicts)
    print(f"\n{len(verdicts)} faults: {errors} ERROR (flush), "
          f"{len(verdicts) - len(undetected) - errors} FAIL, {len(undetected)} undetected; "
          f"coverage {coverage:.2f}% after {alb_faults.RUN_PATTERNS} patterns")
    for name in undetected:
        print(f"undetected {name}")
    assert coverage >= COVERAGE_TARGET


def test_sample_is_drawn_from_the_list(faults):
    names = {f.name for f in faults}
    sample = alb_faults.load_fault_names(SAMPLE)
    assert len(sample) == 200 and len(set(sample)) == 200
    missing = [n for n in sample if n not in names]
    assert not missing, f"sampled faults not in the netlist's list: {missing[:5]}"
