"""kyupy model of the fixture: its Yosys netlist, simulated bit-parallel over patterns through the
launch and capture frames of a run, and the run's signatures through alb_model."""

import argparse
import os
import re
import subprocess
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np
from kyupy import verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

sys.path.insert(0, str(Path(__file__).resolve().parent))
import alb_model  # noqa: E402

REPO = Path(__file__).resolve().parents[3]
FIXTURE_DIR = REPO / "dv" / "lbist" / "fixture"
FIXTURE_SOURCES = [FIXTURE_DIR / f for f in ("alb_fx_scan_cell.v", "alb_fx_mul.v", "alb_fx_top.v")]
NETLIST_SCRIPT = FIXTURE_DIR / "netlist.ys"

# alb_fx_top parameters per configuration (doc/lbist/fixture.rst, "Cell layout and counts")
FIXTURE_PARAMS = {
    "mcu": dict(WIDTH=16, NUM_CHAINS=32, CHAIN_LEN=12, NUM_DOMAINS=4),
    "pad": dict(WIDTH=8, NUM_CHAINS=4, CHAIN_LEN=64, NUM_DOMAINS=1),
}

# The netlist's cells (dv/lbist/fixture/alb_fx_gates.v). The scan cell is one cell: its mux then
# its flop.
TECHLIB = TechLib(r"""
alb_fx_inv   input(A)     output(Y) Y=INV1(A) ;
alb_fx_and2  input(A,B)   output(Y) Y=AND2(A,B) ;
alb_fx_nand2 input(A,B)   output(Y) Y=NAND2(A,B) ;
alb_fx_or2   input(A,B)   output(Y) Y=OR2(A,B) ;
alb_fx_nor2  input(A,B)   output(Y) Y=NOR2(A,B) ;
alb_fx_xor2  input(A,B)   output(Y) Y=XOR2(A,B) ;
alb_fx_xnor2 input(A,B)   output(Y) Y=XNOR2(A,B) ;
alb_fx_mux2  input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
alb_fx_sdff  input(clk,se,si,d) output(q) DI=MUX21(d,si,se) q=DFF(DI,clk) ;
""")

_CELL_NAME = re.compile(r"^(?:u_mul\.g_cell|g_pad)\[(\d+)\]\.u_cell$")


def build_dir():
    return Path(os.environ.get("ALB_BUILD", REPO / "build"))


def build_netlist(cfg_name):
    """Path of the configuration's netlist, synthesized by netlist.ys when a source is newer."""
    out_dir = build_dir() / f"fixture_{cfg_name}"
    netlist = out_dir / "alb_fx_netlist.v"
    inputs = FIXTURE_SOURCES + [NETLIST_SCRIPT]
    if netlist.is_file() and netlist.stat().st_mtime > max(p.stat().st_mtime for p in inputs):
        return netlist
    out_dir.mkdir(parents=True, exist_ok=True)
    options = [str(p) for p in FIXTURE_SOURCES] + ["--top alb_fx_top"]
    options += [f"-G{name}={value}" for name, value in FIXTURE_PARAMS[cfg_name].items()]
    (out_dir / "alb_fx.f").write_text("\n".join(options) + "\n")
    subprocess.run(["yosys", "-q", "-l", "netlist.log", "-s", str(NETLIST_SCRIPT)], cwd=out_dir, check=True)
    return netlist


def pack(bits):
    """uint8 [rows, lanes] of 0/1 to kyupy's bit-parallel bytes [rows, ceil(lanes / 8)]."""
    return np.packbits(np.asarray(bits, dtype=np.uint8), axis=-1, bitorder="little")


def unpack(packed, lanes):
    return np.unpackbits(packed, axis=-1, count=lanes, bitorder="little")


class Fixture:
    """The fixture netlist in kyupy, with cell k mapped to its flop and its domain."""

    def __init__(self, cfg_name, netlist=None, circuit=None):
        params = FIXTURE_PARAMS[cfg_name]
        self.cfg_name = cfg_name
        self.width = params["WIDTH"]
        self.num_chains = params["NUM_CHAINS"]
        self.chain_len = params["CHAIN_LEN"]
        self.num_domains = params["NUM_DOMAINS"]
        self.num_cells = self.num_chains * self.chain_len
        if circuit is None:
            circuit = verilog.load(str(netlist or build_netlist(cfg_name)), tlib=TECHLIB)
            self.cell_kinds = {n.name: n.kind for n in circuit.cells.values()}  # before resolving
            circuit.resolve_tlib_cells(TECHLIB)
        self.circuit = circuit
        s_nodes = circuit.s_nodes
        s_index = {n.name: i for i, n in enumerate(s_nodes)}
        self.s_index = s_index
        self.cell_s = np.full(self.num_cells, -1, dtype=np.int64)
        self.cell_flop = [None] * self.num_cells
        for n in s_nodes:
            m = _CELL_NAME.match(n.name)
            if m and n.kind == "DFF":
                self.cell_s[int(m.group(1))] = s_index[n.name]
                self.cell_flop[int(m.group(1))] = n
        if (self.cell_s < 0).any():
            raise ValueError(f"netlist lacks the flops of cells {np.flatnonzero(self.cell_s < 0)[:8]}")
        # domain of each cell: the gclk input that drives its flop's clock pin
        self.cell_domain = np.array([self._clock_domain(n) for n in self.cell_flop])
        self.domain_s = [self.cell_s[self.cell_domain == d] for d in range(self.num_domains)]
        self.scan_en_s = s_index["scan_en"]
        self.chain_si_s = np.array([s_index[f"chain_si[{c}]"] for c in range(self.num_chains)])
        self.chain_so_s = np.array([s_index[f"chain_so[{c}]"] for c in range(self.num_chains)])

    @staticmethod
    def _clock_domain(flop):
        node = flop.ins[1].driver
        while node.kind == "__fork__" and len(node.ins) and node.ins[0] is not None:
            node = node.ins[0].driver
        m = re.match(r"^gclk(?:\[(\d+)\])?$", node.name)  # one domain: a scalar port
        if not m:
            raise ValueError(f"clock of {flop.name} comes from {node.name}, not a gclk input")
        return int(m.group(1) or 0)

    def new_sim(self, lanes):
        return LogicSim(self.circuit, sims=lanes, m=2)

    def set_inputs(self, sim, scan_en, chain_si):
        """chain_si: uint8 [C, lanes] or a scalar."""
        sim.s[0, self.scan_en_s, 0] = 0xFF if scan_en else 0
        si = np.broadcast_to(np.asarray(chain_si, dtype=np.uint8), (self.num_chains, sim.sims))
        sim.s[0, self.chain_si_s, 0] = pack(si)

    def set_cells(self, sim, cells):
        """cells: uint8 [K, lanes], flat cell k."""
        sim.s[0, self.cell_s, 0] = pack(cells)

    def get_cells(self, sim):
        return unpack(sim.s[0, self.cell_s, 0], sim.sims)

    def pulse(self, sim, flops, fault=None):
        """One clock edge on the given flops (s indices); the others hold. fault: (line, value)."""
        sim.s_to_c()
        if fault is None:
            sim.c_prop()
        else:
            sim.c_prop(fault_line=fault[0], fault_model=fault[1])
        sim.c_to_s()
        sim.s[0, flops, 0] = sim.s[1, flops, 0]

    def capture_frames(self, sim, fault=None):
        """Launch then capture on each domain in index order, SE low; chain_si is 0 outside shift."""
        self.set_inputs(sim, 0, 0)
        for flops in self.domain_s:
            self.pulse(sim, flops, fault)  # launch
            self.pulse(sim, flops, fault)  # capture

    def loads_to_cells(self, loads):
        """[n, C, L] (position 0 nearest chain_si) to [K, n]; cell k = i * C + c."""
        loads = np.asarray(loads, dtype=np.uint8)
        n = loads.shape[0]
        return loads.transpose(2, 1, 0).reshape(self.num_cells, n)

    def cells_to_unloads(self, cells):
        n = cells.shape[1]
        return cells.reshape(self.chain_len, self.num_chains, n).transpose(2, 1, 0).copy()

    def responses(self, loads, fault=None):
        loads = np.asarray(loads, dtype=np.uint8)
        if loads.shape[1:] != (self.num_chains, self.chain_len):
            raise ValueError(f"loads {loads.shape[1:]} do not match the fixture's "
                             f"{self.num_chains} x {self.chain_len} chains")
        sim = self.new_sim(loads.shape[0])
        self.set_cells(sim, self.loads_to_cells(loads))
        self.capture_frames(sim, fault)
        return self.cells_to_unloads(self.get_cells(sim))


@lru_cache(maxsize=None)
def fixture(cfg_name):
    return Fixture(cfg_name)


def fixture_responses(cfg_name, loads):
    """Post-capture cell values [n, C, L] of the fixture for the loads [n, C, L] of prpg_loads."""
    return fixture(cfg_name).responses(loads)


def fixture_signatures(cfg_name, patterns, seed, poly, klog, masks=()):
    """alb_model.Signatures of a run on the fixture: LOAD, then N x (capture, SHIFT)."""
    cfg = alb_model.CONFIGS[cfg_name]
    chain_len = FIXTURE_PARAMS[cfg_name]["CHAIN_LEN"]
    err = alb_model.check_config(cfg, patterns, seed, poly, chain_len, klog)
    if err:
        raise ValueError(f"configuration refused at CHECK: {alb_model.ERR_NAMES[err]}")
    loads = alb_model.prpg_loads(cfg, seed, poly, chain_len, patterns + 1)
    responses = fixture_responses(cfg_name, loads[:patterns])
    return alb_model.compact(cfg, responses, klog, masks)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Signatures of an LBIST run on the fixture")
    parser.add_argument("--config", choices=sorted(FIXTURE_PARAMS), default="mcu")
    parser.add_argument("--patterns", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--seed", type=lambda v: int(v, 0), required=True)
    parser.add_argument("--poly", type=lambda v: int(v, 0), default=None)
    parser.add_argument("--klog", type=lambda v: int(v, 0), default=None)
    args = parser.parse_args(argv)
    cfg = alb_model.CONFIGS[args.config]
    poly = alb_model.DEFAULT_POLY[cfg.prpg_w] if args.poly is None else args.poly
    klog = alb_model.default_klog(cfg, args.patterns) if args.klog is None else args.klog
    sigs = fixture_signatures(args.config, args.patterns, args.seed, poly, klog)
    digits = cfg.misr_w // 4
    print(f"final 0x{sigs.final:0{digits}x}")
    for j, sig in enumerate(sigs.checkpoints):
        print(f"ckpt {j} 0x{sig:0{digits}x}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
