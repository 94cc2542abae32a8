"""Gate-level view of the reference circuit under test: Yosys netlist, scan chains, capture."""

import pathlib
import subprocess

import numpy as np
from kyupy import verilog
from kyupy.logic_sim import LogicSim
from kyupy.techlib import TechLib

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCE = ROOT / "dv" / "cut" / "mb_cut_mac_crc.v"

# Yosys internal gates as kyupy primitives. The reset pin stays in the model so that
# faults on the reset branches are counted, and it is held high in every test cycle.
YOSYS_CELLS = TechLib(r"""
$_NOT_     input(A)     output(Y) Y=INV1(A) ;
$_BUF_     input(A)     output(Y) Y=BUF1(A) ;
$_AND_     input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_    input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_      input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_     input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_     input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_    input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_MUX_     input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_PN0_ input(C,D,R) output(Q) DR=AND2(D,R) Q=DFF(DR,C) ;
""")

SYNTH = """read_verilog {source}
chparam -set CHAIN_LEN {chain_len} mb_cut_mac_crc
synth -flatten -top mb_cut_mac_crc
dffunmap
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean -purge
write_verilog -noattr -noexpr {netlist}
"""


def netlist(chain_len, work):
    """Synthesize the datapath with Yosys unless the netlist is newer than its source."""
    work = pathlib.Path(work)
    work.mkdir(parents=True, exist_ok=True)
    path = (work / f"mb_cut_mac_crc_l{chain_len}.v").resolve()
    if not path.exists() or path.stat().st_mtime < SOURCE.stat().st_mtime:
        script = SYNTH.format(source=SOURCE, chain_len=chain_len, netlist=path)
        subprocess.run(["yosys", "-q", "-p", script], check=True, cwd=work)
    return path


def pack(bits):
    """Patterns on the last axis to kyupy's bit-parallel bytes."""
    return np.packbits(bits.astype(np.uint8), axis=-1, bitorder="little")


def unpack(data, count):
    return np.unpackbits(data, axis=-1, bitorder="little")[..., :count].astype(bool)


class Cut:
    """The datapath's scan segments in chain order and its capture function."""

    def __init__(self, chain_len, work, sims=4096):
        self.chain_len = chain_len
        self.circuit = verilog.load(str(netlist(chain_len, work)), tlib=YOSYS_CELLS)
        self.circuit.resolve_tlib_cells(YOSYS_CELLS)
        self.remove_dangling()
        self.sims = sims
        self.sim = LogicSim(self.circuit, sims=sims, m=2)
        self.index = {node.name: i for i, node in enumerate(self.circuit.s_nodes)}
        self.flops = np.arange(len(self.circuit.io_nodes), len(self.circuit.s_nodes))
        self.segments = self.trace_chains()
        self.nflop = sum(len(s) for s in self.segments)

    def remove_dangling(self):
        """Drop gates that drive nothing (kept net names), which the scheduler would not reach."""
        keep = set(self.circuit.io_nodes) | {n for n in self.circuit.nodes if n.kind == "DFF"}
        for node in list(self.circuit.nodes):
            if node.circuit is not None and node not in keep:
                self.circuit.remove_dangling_nodes(node, keep=keep)

    def write(self, locations, bits):
        data = pack(bits)
        self.sim.s[0, locations, 0, :data.shape[-1]] = data

    def set_inputs(self, scan_en, count):
        """Test-mode values of the primary inputs; functional inputs are held at 0."""
        for node in self.circuit.io_nodes:
            if len(node.ins) == 0:
                value = {"test_mode": 1, "rst_n": 1, "scan_en": scan_en}.get(node.name, 0)
                self.write(self.index[node.name], np.full(count, value))

    def propagate(self, state, scan_en=0, **fault):
        """One clock edge of the datapath for state [flops, patterns]; returns the D values."""
        count = state.shape[1]
        self.set_inputs(scan_en, count)
        self.write(self.flops, state)
        self.sim.s_to_c()
        self.sim.c_prop(**fault)
        self.sim.c_to_s()
        return unpack(self.sim.s[1, self.flops, 0], count)

    def trace_chains(self):
        """Order the flops of every segment from scan-in to scan-out by shifting random values."""
        rng = np.random.default_rng(1)
        count = 64
        state = rng.integers(0, 2, (len(self.flops), count)).astype(bool)
        heads = {}
        for node in self.circuit.io_nodes:
            if node.name.startswith("scan_in["):
                values = rng.integers(0, 2, count).astype(bool)
                heads[int(node.name[8:-1])] = values
        self.set_inputs(1, count)
        for seg, values in heads.items():
            self.write(self.index[f"scan_in[{seg}]"], values)
        self.write(self.flops, state)
        self.sim.s_to_c()
        self.sim.c_prop()
        self.sim.c_to_s()
        shifted = unpack(self.sim.s[1, self.flops, 0], count)

        source = {}
        for flop in range(len(self.flops)):
            match = [f for f in range(len(self.flops)) if np.array_equal(shifted[flop], state[f])]
            head = [s for s, v in heads.items() if np.array_equal(shifted[flop], v)]
            assert len(match) + len(head) == 1, f"flop {flop} has no unique scan source"
            source[flop] = ("flop", match[0]) if match else ("head", head[0])
        follower = {src[1]: flop for flop, src in source.items() if src[0] == "flop"}
        segments = []
        for seg in sorted(heads):
            order = [f for f, src in source.items() if src == ("head", seg)]
            while order[-1] in follower:
                order.append(follower[order[-1]])
            segments.append(order)
        assert sum(len(s) for s in segments) == len(self.flops)
        return segments

    def to_flops(self, chains):
        """Chain contents [chains, L, patterns] to datapath flop values [flops, patterns]."""
        state = np.zeros((len(self.flops), chains.shape[-1]), dtype=bool)
        for seg, order in enumerate(self.segments):
            state[order] = chains[seg, :len(order)]
        return state

    def from_flops(self, chains, state):
        """Write datapath flop values back into the chain contents, padding left as it is."""
        for seg, order in enumerate(self.segments):
            chains[seg, :len(order)] = state[order]

    def flop_at(self, position):
        """Flop holding bit 'position' of the datapath's scan state (bit 0 enters segment 0)."""
        return self.segments[position // self.chain_len][position % self.chain_len]

    def capture(self, chains, pulses, stuck=None):
        """Capture pulses on chains [NCHAIN, L, patterns]; padding flops hold while scan_en is low.

        stuck (position, value) makes that scan state bit capture a constant, which is what
        the testbench's force on a flop's functional input does.
        """
        result = chains.copy()
        state = self.to_flops(chains)
        for first in range(0, state.shape[1], self.sims):
            block = state[:, first:first + self.sims]
            for _ in range(pulses):
                block = self.propagate(block)
                if stuck is not None:
                    block[self.flop_at(stuck[0])] = stuck[1]
            state[:, first:first + self.sims] = block
        self.from_flops(result, state)
        return result
