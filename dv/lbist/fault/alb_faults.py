"""Collapsed stuck-at faults of the fixture netlist and their verdicts for an LBIST run, simulated
in kyupy: the chain flush in shift mode, then the run's launch and capture frames and the MISR."""

import argparse
import multiprocessing
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from kyupy.circuit import Line, Node

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import alb_fixture  # noqa: E402
import alb_model  # noqa: E402

# The run the coverage target is measured on (and the injection run repeats).
RUN_PATTERNS = 4096
RUN_SEED = 0x0123456789ABCDEF
SA0, SA1 = 0, 1


@dataclass(frozen=True)
class Fault:
    line: int  # line index in the fixture's kyupy circuit
    value: int  # stuck-at value
    site: str  # "instance/pin" of the netlist, or a port name
    members: int  # faults in its equivalence class

    @property
    def name(self):
        return f"{self.site} SA{self.value}"


# ---------------------------------------------------------------- fault sites and collapsing


def line_site(fixture, line):
    """Netlist name of a line: the cell input pin it reads, else the output pin or port driving it."""
    kinds = fixture.cell_kinds
    tlib = alb_fixture.TECHLIB
    reader, driver = line.reader, line.driver
    if reader.kind == "DFF":  # the scan cell's flop: D from its mux, or its clock
        return f"{reader.name}/{('di', 'clk')[line.reader_pin]}"
    if reader.kind not in ("__fork__", "output"):
        if reader.name.endswith("~DI"):  # the scan cell's mux: DI=MUX21(d,si,se)
            return f"{reader.name[:-3]}/{('d', 'si', 'se')[line.reader_pin]}"
        return f"{reader.name}/{tlib.pin_name(kinds[reader.name], line.reader_pin)}"
    if driver.kind == "DFF":
        return f"{driver.name}/q"
    if driver.kind == "input":
        return driver.name
    if driver.kind != "__fork__":
        return f"{driver.name}/{tlib.pin_name(kinds[driver.name], line.driver_pin, output=True)}"
    if reader.kind == "output":
        return reader.name
    return f"{driver.name}>{reader.name}"  # alias between two nets: same class as its reader's


class _UnionFind:
    def __init__(self, n):
        self.parent = list(range(n))

    def find(self, i):
        while self.parent[i] != i:
            self.parent[i] = self.parent[self.parent[i]]
            i = self.parent[i]
        return i

    def union(self, a, b):
        self.parent[self.find(a)] = self.find(b)


# gate kind: (input value, output value) pairs that are equivalent (controlling input)
_EQUIVALENT = {
    "AND2": [(0, 0)],
    "NAND2": [(0, 1)],
    "OR2": [(1, 1)],
    "NOR2": [(1, 0)],
    "INV1": [(0, 1), (1, 0)],
    "BUF1": [(0, 0), (1, 1)],
}


def collapsed_faults(fixture):
    """One representative Fault per equivalence class of fault_classes()."""
    circuit = fixture.circuit
    sites = [line_site(fixture, line) for line in circuit.lines]

    def rank(fid):  # a cell pin if there is one (forced inside a gate model), else a port
        site = sites[fid // 2]
        return ("/" not in site, ">" in site, site, fid % 2)

    faults = []
    for members in fault_classes(fixture):
        rep = min(members, key=rank)
        faults.append(Fault(rep // 2, rep % 2, sites[rep // 2], len(members)))
    faults.sort(key=lambda f: f.name)
    return faults


def fault_classes(fixture):
    """Classes of fault ids (2 * line + value) under structural equivalence collapsing of
    stuck-at 0/1 on every line, clock pins included.
    kyupy 0.0.5 has no fault collapsing, so it is done here on kyupy's circuit: a fanout-free
    net's driver and reader side, a gate's controlling input with its output, an inverter's or
    buffer's input with its output. Flops, multiplexers and XORs collapse nothing."""
    circuit = fixture.circuit
    n_lines = len(circuit.lines)
    uf = _UnionFind(2 * n_lines)  # fault id = 2 * line + value

    def join(line_a, value_a, line_b, value_b):
        uf.union(2 * line_a.index + value_a, 2 * line_b.index + value_b)

    for node in circuit.nodes:
        outs = [line for line in node.outs if line is not None]
        ins = [line for line in node.ins if line is not None]
        if node.kind == "__fork__":
            if len(outs) == 1 and ins:
                for v in (SA0, SA1):
                    join(ins[0], v, outs[0], v)
            continue
        if len(outs) == 1 and node.kind in _EQUIVALENT:
            for line in ins:
                for vin, vout in _EQUIVALENT[node.kind]:
                    join(line, vin, outs[0], vout)

    classes = {}
    for fid in range(2 * n_lines):  # fault id 2 * line + value
        classes.setdefault(uf.find(fid), []).append(fid)
    return list(classes.values())


# ---------------------------------------------------------------- fault-parallel shift mode


def instrumented(fixture, lines):
    """A copy of the circuit with an AO21 (line & en0 | en1) on each given line, en0 and en1 new
    inputs: every lane can carry a different fault. Returns (Fixture, en0 s-indices, en1)."""
    circuit = fixture.circuit.copy()
    for j, index in enumerate(lines):
        line = circuit.lines[index]
        reader, pin = line.reader, line.reader_pin
        gate = Node(circuit, f"__fault{j}__", "AO21")
        line.reader, line.reader_pin = gate, 0
        gate.ins[0] = line
        for k in (1, 2):
            enable = Node(circuit, f"__fault{j}_en{k - 1}__", "input")
            circuit.io_nodes.append(enable)
            Line(circuit, enable, (gate, k))
        Line(circuit, gate, (reader, pin))
    copy = alb_fixture.Fixture(fixture.cfg_name, circuit=circuit)
    en0 = np.array([copy.s_index[f"__fault{j}_en0__"] for j in range(len(lines))], dtype=np.int64)
    en1 = np.array([copy.s_index[f"__fault{j}_en1__"] for j in range(len(lines))], dtype=np.int64)
    return copy, en0, en1


def clock_flops(line):
    """Flops whose clock pin the line feeds (through forks), or None if it is not a clock line.
    kyupy simulates no clock network: a stuck clock line keeps those flops from every edge."""
    reader = line.reader
    if reader.kind == "DFF":
        return [reader] if line.reader_pin == 1 else None
    if reader.kind != "__fork__":
        return None
    flops = []
    for out in reader.outs:
        below = clock_flops(out) if out is not None else []
        if below is None:
            return None
        flops += below
    return flops


class FaultLanes:
    """Fault j of a list in lane j of an instrumented circuit (plus a fault-free last lane)."""

    def __init__(self, fixture, faults):
        self.faults = faults
        self.lanes = len(faults) + 1
        frozen_flops = [clock_flops(fixture.circuit.lines[f.line]) for f in faults]
        self.clock_faults = [j for j, flops in enumerate(frozen_flops) if flops is not None]
        clocked = set(self.clock_faults)
        data = [j for j in range(len(faults)) if j not in clocked]
        sites = sorted({faults[j].line for j in data})
        self.fx, en0, en1 = instrumented(fixture, sites)
        slot = {line: i for i, line in enumerate(sites)}
        enable0 = np.ones((len(sites), self.lanes), dtype=np.uint8)
        enable1 = np.zeros((len(sites), self.lanes), dtype=np.uint8)
        for j in data:
            if faults[j].value == SA0:
                enable0[slot[faults[j].line], j] = 0
            else:
                enable1[slot[faults[j].line], j] = 1
        self.sim = self.fx.new_sim(self.lanes)
        self.sim.s[0, en0, 0] = alb_fixture.pack(enable0)
        self.sim.s[0, en1, 0] = alb_fixture.pack(enable1)
        # a stuck clock pin: that flop never takes an edge in its lane
        self.frozen = {}
        cell_of = {flop.name: k for k, flop in enumerate(fixture.cell_flop)}
        for j in self.clock_faults:
            for flop in frozen_flops[j]:
                self.frozen.setdefault(cell_of[flop.name], np.zeros(self.lanes, dtype=np.uint8))[j] = 1
        self.frozen_s = np.array([self.fx.cell_s[k] for k in self.frozen], dtype=np.int64)
        self.frozen_mask = alb_fixture.pack(np.array(list(self.frozen.values()))) if self.frozen else None

    def shift_pulse(self, chain_si):
        """One shift edge on every flop; returns chain_so before the edge, packed [C, bytes]."""
        fx, sim = self.fx, self.sim
        fx.set_inputs(sim, 1, chain_si)
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        so = sim.s[1, fx.chain_so_s, 0].copy()
        old = sim.s[0, self.frozen_s, 0].copy() if self.frozen else None
        sim.s[0, fx.cell_s, 0] = sim.s[1, fx.cell_s, 0]
        if self.frozen:
            new = sim.s[0, self.frozen_s, 0]
            sim.s[0, self.frozen_s, 0] = (new & ~self.frozen_mask) | (old & self.frozen_mask)
        return so


def shift_affected(fixture, faults, rounds=64, seed=1):
    """bool per fault: does it change any flop's next state or chain_so in shift mode (random
    states)? Faults that do not leave the scan path whole, and the flush decides them."""
    lanes = FaultLanes(fixture, faults)
    rng = np.random.default_rng(seed)
    hit = np.zeros(lanes.lanes, dtype=bool)
    fx, sim = lanes.fx, lanes.sim
    for _ in range(rounds):
        state = np.broadcast_to(rng.integers(0, 2, (fx.num_cells, 1), dtype=np.uint8), (fx.num_cells, lanes.lanes))
        si = np.broadcast_to(rng.integers(0, 2, (fx.num_chains, 1), dtype=np.uint8), (fx.num_chains, lanes.lanes))
        fx.set_cells(sim, state)
        fx.set_inputs(sim, 1, si)
        sim.s_to_c()
        sim.c_prop()
        sim.c_to_s()
        rows = np.concatenate([fx.cell_s, fx.chain_so_s])
        out = alb_fixture.unpack(sim.s[1, rows, 0], lanes.lanes)
        hit |= (out != out[:, -1:]).any(axis=0)
    hit[lanes.clock_faults] = True
    return hit[:-1]


def flush_results(fixture, faults):
    """Per fault: (chain, code) of the first chain the flush before the run reports, or None."""
    cfg = alb_model.CONFIGS[fixture.cfg_name]
    lanes = FaultLanes(fixture, faults)
    fx = lanes.fx
    fx.set_cells(lanes.sim, np.zeros((fx.num_cells, lanes.lanes), dtype=np.uint8))
    stimulus, _ = alb_model.flush_stimulus(cfg)
    m = cfg.max_chain_len
    lengths = [m + 16, m + 18] + [m + 10] * alb_model.flush_passes(cfg)  # zeros, pass 0, passes
    bounds = np.cumsum([0] + lengths)
    samples = np.zeros((len(stimulus), fx.num_chains, lanes.sim.s.shape[-1]), dtype=np.uint8)
    for begin, end in zip(bounds[:-1], bounds[1:]):
        # chain_si repeats every 4 shifts within a step: once every lane's state repeats after 4
        # shifts, the rest of the step repeats too and is filled in instead of simulated
        history = []
        t = begin
        while t < end:
            state = lanes.sim.s[0, fx.cell_s, 0].copy()
            if len(history) == 4 and np.array_equal(state, history[0]):
                samples[t:end] = samples[t - 4 + np.arange(end - t) % 4]
                lanes.sim.s[0, fx.cell_s, 0] = history[(end - t) % 4]
                break
            history = (history + [state])[-4:]
            samples[t] = lanes.shift_pulse(stimulus[t][:, None])
            t += 1
    results = []
    for start in range(0, lanes.lanes, 256):
        block = alb_fixture.unpack(samples[:, :, start // 8:(start + 256) // 8], 256)  # [T, C, 256]
        for j in range(start, min(start + 256, lanes.lanes)):
            codes = alb_model.classify_flush(cfg, fx.chain_len, block[:, :, j - start])
            bad = [(c, code) for c, (code, _) in enumerate(codes) if code != alb_model.ERR_NONE]
            results.append(bad[0] if bad else None)
    if results[-1] is not None:
        raise AssertionError(f"fault-free lane fails the flush: {results[-1]}")
    return results[:-1]


# ---------------------------------------------------------------- pattern-parallel capture


def _gf_mul_vec(a, b, poly, width):
    """Element-wise a * b mod (x^W + poly) over uint64 arrays."""
    a = a.copy()
    b = b.copy()
    mask = np.uint64((1 << width) - 1)
    top = np.uint64(width - 1)
    one = np.uint64(1)
    result = np.zeros_like(a)
    for _ in range(width):
        result ^= np.where(b & one, a, np.uint64(0))
        b >>= one
        a = ((a << one) & mask) ^ (((a >> top) & one) * np.uint64(poly))
    return result


class RunSignatures:
    """Checkpoint and final signatures of an error pattern (faulty XOR good unloads) by MISR
    linearity: the MISR of the XOR is the XOR of the two signatures."""

    def __init__(self, cfg, patterns, chain_len, klog):
        self.cfg, self.patterns, self.klog = cfg, patterns, klog
        width = cfg.misr_w
        self.poly = alb_model.MISR_POLY[width]
        interval = 1 << klog
        x_len = alb_model.gf_xpow(chain_len, self.poly, width)
        powers = [1]  # x^(L * i): pattern i before the end of its segment
        for _ in range(interval):
            powers.append(alb_model.gf_mulmod(powers[-1], x_len, self.poly, width))
        p = np.arange(patterns)
        self.segment = p >> klog
        seg_end = np.minimum((self.segment + 1) << klog, patterns) - 1
        self.weight = np.array(powers, dtype=np.uint64)[seg_end - p]
        seg_len = [min(interval, patterns - (j << klog)) for j in range(self.segment[-1] + 1)]
        self.seg_shift = [powers[n] for n in seg_len]
        self.full_segments = patterns >> klog

    def error_signatures(self, error):
        """error: uint8 [N, C, L]. Returns (checkpoints, final) of the error pattern."""
        width = self.cfg.misr_w
        n, chains, length = error.shape
        words = np.zeros((n, length), dtype=np.uint64)
        for c in range(chains):
            words ^= error[:, c, ::-1].astype(np.uint64) << np.uint64(c % width)
        residue = np.zeros(n, dtype=np.uint64)
        one = np.uint64(1)
        for j in range(length):
            msb = (residue >> np.uint64(width - 1)) & one
            residue = ((residue << one) & np.uint64((1 << width) - 1)) ^ (msb * np.uint64(self.poly)) ^ words[:, j]
        weighted = _gf_mul_vec(residue, self.weight, self.poly, width)
        segments = np.zeros(len(self.seg_shift), dtype=np.uint64)
        np.bitwise_xor.at(segments, self.segment, weighted)
        misr = 0
        checkpoints = []
        for j, part in enumerate(segments):
            misr = alb_model.gf_mulmod(misr, self.seg_shift[j], self.poly, width) ^ int(part)
            if j < self.full_segments:
                checkpoints.append(misr)
        return checkpoints, misr


_worker = {}


def _capture_verdicts(faults):
    w = _worker
    fixture, sim = w["fixture"], w["sim"]
    out = []
    for line, value in faults:
        fixture.set_cells(sim, w["load_cells"])
        fixture.capture_frames(sim, fault=(line, value))
        error = fixture.get_cells(sim) ^ w["good_cells"]
        if not error.any():
            out.append(None)
            continue
        checkpoints, final = w["sigs"].error_signatures(fixture.cells_to_unloads(error))
        failing = [j for j, sig in enumerate(checkpoints) if sig]
        out.append(failing[0] if failing else ("final" if final else None))
    return out


def capture_results(fixture, faults, patterns=RUN_PATTERNS, seed=RUN_SEED, jobs=None):
    """Per fault (scan path intact): first checkpoint whose signature differs, 'final', or None."""
    cfg = alb_model.CONFIGS[fixture.cfg_name]
    poly = alb_model.DEFAULT_POLY[cfg.prpg_w]
    klog = alb_model.default_klog(cfg, patterns)
    loads = alb_model.prpg_loads(cfg, seed, poly, fixture.chain_len, patterns + 1)[:patterns]
    sim = fixture.new_sim(patterns)
    load_cells = fixture.loads_to_cells(loads)
    fixture.set_cells(sim, load_cells)
    fixture.capture_frames(sim)  # also compiles kyupy's kernel before the workers fork
    _worker.update(fixture=fixture, sim=sim, load_cells=load_cells, good_cells=fixture.get_cells(sim),
                   sigs=RunSignatures(cfg, patterns, fixture.chain_len, klog))
    work = [(f.line, f.value) for f in faults]
    jobs = jobs or os.cpu_count() or 1
    chunks = [work[i:i + 32] for i in range(0, len(work), 32)]
    if jobs > 1:
        with multiprocessing.get_context("fork").Pool(jobs) as pool:
            parts = pool.map(_capture_verdicts, chunks)
    else:
        parts = [_capture_verdicts(chunk) for chunk in chunks]
    return [v for part in parts for v in part]


# ---------------------------------------------------------------- verdicts


@dataclass
class Verdict:
    fault: Fault
    verdict: str  # PASS, FAIL or ERROR
    detail: str


def run_verdicts(cfg_name="mcu", patterns=RUN_PATTERNS, seed=RUN_SEED, faults=None, jobs=None):
    """Predicted verdict of the run for every fault (the collapsed list by default)."""
    fixture = alb_fixture.fixture(cfg_name)
    faults = collapsed_faults(fixture) if faults is None else faults
    on_scan_path = shift_affected(fixture, faults)
    scan_faults = [f for f, hit in zip(faults, on_scan_path) if hit]
    flush = dict(zip(scan_faults, flush_results(fixture, scan_faults)))
    unresolved = [f for f in scan_faults if flush[f] is None]
    if unresolved:
        raise NotImplementedError(f"{len(unresolved)} scan-path faults pass the flush, "
                                  f"first {unresolved[0].name}: they need a full shift simulation")
    capture_faults = [f for f, hit in zip(faults, on_scan_path) if not hit]
    capture = dict(zip(capture_faults, capture_results(fixture, capture_faults, patterns, seed, jobs)))
    verdicts = []
    for f in faults:
        if f in flush:
            chain, code = flush[f]
            verdicts.append(Verdict(f, "ERROR", f"flush: chain {chain} {alb_model.ERR_NAMES[code]}"))
        elif capture[f] is None:
            verdicts.append(Verdict(f, "PASS", "signature unchanged"))
        else:
            where = capture[f]
            verdicts.append(Verdict(f, "FAIL", f"checkpoint {where}" if where != "final" else "final"))
    return verdicts


def load_fault_names(path):
    return [line.strip() for line in Path(path).read_text().splitlines() if line.strip() and not line.startswith("#")]


def force_statement(fault, fixture_path="`ALB_FX"):
    """SystemVerilog force that ties the fault's pin in the netlist
    (dv/lbist/fixture/alb_fx_gates.v)."""
    if "/" not in fault.site:
        return f"force {fixture_path}.{fault.site} = 1'b{fault.value};"  # a port of the fixture
    instance, pin = fault.site.rsplit("/", 1)
    return f"force {fixture_path}.\\{instance} .{pin.lower()}_pin = 1'b{fault.value};"


def force_include(faults):
    """Body of a case on the bench's fault number: 1 .. len(faults) in list order, 0 fault-free."""
    lines = ["// Generated by dv/lbist/fault/alb_faults.py forces: one stuck-at fault per +fault=<n>.",
             "case (fault_number)"]
    for n, f in enumerate(faults, 1):
        lines.append(f"  {n}: {force_statement(f)}  // {f.name}")
    lines += ["  default: ;", "endcase"]
    return "\n".join(lines) + "\n"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Stuck-at faults of the fixture and their verdicts")
    parser.add_argument("action", choices=["list", "coverage", "predict", "forces"])
    parser.add_argument("--config", default="mcu", choices=sorted(alb_fixture.FIXTURE_PARAMS))
    parser.add_argument("--faults", help="predict, forces: file of fault names, one a line")
    parser.add_argument("--out", help="forces: the SystemVerilog include to write")
    args = parser.parse_args(argv)
    fixture = alb_fixture.fixture(args.config)
    faults = collapsed_faults(fixture)
    if args.action == "list":
        for f in faults:
            print(f.name)
        print(f"{len(faults)} collapsed faults ({sum(f.members for f in faults)} before collapsing)",
              file=sys.stderr)
        return 0
    if args.action in ("predict", "forces"):
        by_name = {f.name: f for f in faults}
        faults = [by_name[name] for name in load_fault_names(args.faults)]
    if args.action == "forces":
        Path(args.out).write_text(force_include(faults))  # not stdout: kyupy logs there
        return 0
    verdicts = run_verdicts(args.config, faults=faults)
    if args.action == "predict":
        for v in verdicts:
            print(f"{v.fault.name} {v.verdict} {v.detail}")
        return 0
    undetected = [v for v in verdicts if v.verdict == "PASS"]
    detected = len(verdicts) - len(undetected)
    print(f"{len(verdicts)} collapsed faults, {detected} detected after {RUN_PATTERNS} patterns: "
          f"{100.0 * detected / len(verdicts):.2f}%")
    for v in undetected:
        print(f"undetected {v.fault.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
