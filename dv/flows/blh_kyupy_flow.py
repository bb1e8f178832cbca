#!/usr/bin/env python3
# Sample partition captures and fault coverage

import argparse
import os
import re
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PKG_PATH = ROOT / 'rtl' / 'blh_pkg.sv'

# Keep compiled kernels under build/, which numba reads when it is imported
os.environ.setdefault('NUMBA_CACHE_DIR', str(ROOT / 'build' / 'sample' / 'numba'))

import numba  # noqa: E402
import numpy as np  # noqa: E402
from kyupy import logic_sim, sim as kyupy_sim, verilog  # noqa: E402
from kyupy.techlib import TechLib  # noqa: E402

# Yosys internal gates as kyupy primitives
YOSYS_CELLS = TechLib(r"""
$_BUF_   input(A)     output(Y) Y=BUF1(A) ;
$_NOT_   input(A)     output(Y) Y=INV1(A) ;
$_AND_   input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_  input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_    input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_   input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_   input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_  input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_MUX_   input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(C,D)   output(Q) Q=DFF(D,C) ;
""")

# Ring generator taps as given in the specification
RING_TAPS = ((9, 3), (26, 13), (29, 13), (55, 49))
PRPG_W = 64
PRPG_MASK = (1 << PRPG_W) - 1

COVERAGE_PATTERNS = 4096
STUCK_TARGET = 90.0
TRANSITION_TARGET = 75.0


def log(message):
    print(message, flush=True)


def _ignore_line(line, value):
    del line, value


# Netlist and capture simulation

class SampleNetlist:

    def __init__(self, path, chains, length, sims):
        self.chains = chains
        self.length = length
        self.sims = sims
        self.nbytes = (sims + 7) // 8

        # Read the gate netlist and replace cells by primitives
        start = time.time()
        self.circuit = verilog.load(str(path), tlib=YOSYS_CELLS)
        self.circuit.resolve_tlib_cells(YOSYS_CELLS)
        self.circuit.eliminate_1to1_forks()
        self.sim = logic_sim.LogicSim(self.circuit, sims=sims, m=2)
        log(f'netlist {path.name}: {len(self.circuit.cells)} cells, '
            f'{len(self.circuit.lines)} lines, {time.time() - start:.1f} s')

        # Index ports and flops
        self.s_nodes = self.circuit.s_nodes
        self.port_index = {n.name: i for i, n in enumerate(self.circuit.io_nodes)}
        self.flops = [i for i, n in enumerate(self.s_nodes) if n.kind == 'DFF']
        self.inputs = [i for i, n in enumerate(self.circuit.io_nodes) if len(n.ins) == 0]
        if len(self.flops) != chains * length:
            raise RuntimeError(f'{len(self.flops)} flops, expected {chains * length}')
        for name in ['scan_en', 'clk'] + [f'scan_in[{c}]' for c in range(chains)] \
                + [f'scan_out[{c}]' for c in range(chains)] + [f'tp_en[{b}]' for b in range(8)]:
            if name not in self.port_index:
                raise RuntimeError(f'port {name} missing from the netlist')
        self.chain_flop = self.trace_chains()

    def port(self, name):
        return self.port_index[name]

    def propagate(self):
        """One combinational evaluation by kyupy's LogicSim.

        The callback selects kyupy's interpreted evaluation, because its
        compiled kernel takes minutes to compile on every fresh checkout.
        """
        self.sim.s_to_c()
        self.sim.c_prop(inject_cb=_ignore_line)
        self.sim.c_to_s()

    def cycle(self, pulses):
        for _ in range(pulses):
            self.propagate()
            self.sim.s_ppo_to_ppi()

    def set_bits(self, s_index, bits):
        self.sim.s[0, s_index, 0, :] = np.packbits(np.asarray(bits, dtype=np.uint8),
                                                   bitorder='little')[:self.nbytes]

    def get_bits(self, s_index, plane=0):
        return np.unpackbits(self.sim.s[plane, s_index, 0, :], bitorder='little')[:self.sims]

    def clear_inputs(self):
        for index in self.inputs:
            self.sim.s[0, index, 0, :] = 0

    def set_tp_en(self, tp_values):
        tp_values = np.broadcast_to(np.asarray(tp_values, dtype=np.int64), (self.sims,))
        for bit in range(8):
            self.set_bits(self.port(f'tp_en[{bit}]'), (tp_values >> bit) & 1)

    def trace_chains(self):
        """Find each flop's chain position by simulating one shift.

        Every flop and scan_in gets a random bit string, long enough to be
        unique, and each flop's next value names its predecessor.
        """
        rng = np.random.default_rng(1)
        rounds = -(-96 // self.sims)
        present = {}
        shifted = {}
        for _ in range(rounds):
            self.clear_inputs()
            self.set_bits(self.port('scan_en'), np.ones(self.sims, np.uint8))
            for index in self.flops:
                self.set_bits(index, rng.integers(0, 2, self.sims))
            for chain in range(self.chains):
                self.set_bits(self.port(f'scan_in[{chain}]'), rng.integers(0, 2, self.sims))
            self.propagate()
            sources = [('flop', index, index) for index in self.flops] \
                + [('in', chain, self.port(f'scan_in[{chain}]')) for chain in range(self.chains)]
            for kind, key, s_index in sources:
                present[(kind, key)] = present.get((kind, key), b'') \
                    + self.get_bits(s_index).tobytes()
            for s_index in self.flops + [self.port(f'scan_out[{c}]') for c in range(self.chains)]:
                shifted[s_index] = shifted.get(s_index, b'') + self.get_bits(s_index, 1).tobytes()

        # Map each present value to its source
        source = {value: key for key, value in present.items()}
        if len(source) != len(present):
            raise RuntimeError('chain tracing drew two equal random strings')

        # Walk from scan_out towards scan_in
        chain_flop = np.zeros((self.chains, self.length), dtype=np.int64)
        seen = set()
        for chain in range(self.chains):
            kind, index = source.get(shifted[self.port(f'scan_out[{chain}]')], (None, None))
            for position in range(self.length):
                if kind != 'flop' or index in seen:
                    raise RuntimeError(f'chain {chain} broken at position {position}')
                chain_flop[chain, position] = index
                seen.add(index)
                kind, index = source.get(shifted[index], (None, None))
            if (kind, index) != ('in', chain):
                raise RuntimeError(f'chain {chain} does not end at scan_in[{chain}]')
        log(f'traced {self.chains} chains of {self.length} cells')
        return chain_flop

    def load(self, load_bits):
        """Load bits shaped (patterns, chains, length) into the flops."""
        for chain in range(self.chains):
            for position in range(self.length):
                self.set_bits(self.chain_flop[chain, position], load_bits[:, chain, position])

    def unload(self):
        captured = np.zeros((self.sims, self.chains, self.length), dtype=np.uint8)
        for chain in range(self.chains):
            for position in range(self.length):
                captured[:, chain, position] = self.get_bits(self.chain_flop[chain, position])
        return captured

    def capture(self, load_bits, tp_values, pulses):
        """Apply capture pulses with scan_en low and the mission inputs at 0."""
        self.clear_inputs()
        self.set_tp_en(tp_values)
        self.load(load_bits)
        self.cycle(pulses)
        return self.unload()


# Capture dump check

def vector_to_bits(text, chains, length):
    """Bit k = chain * length + position of a hex vector, shaped (chains, length)."""
    count = chains * length
    raw = int(text, 16).to_bytes((count + 7) // 8 + 1, 'little')
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder='little')
    if bits[count:].any():
        raise ValueError(f'vector {text[:16]}... is wider than {count} bits')
    return bits[:count].reshape(chains, length)


def bits_to_vector(bits):
    flat = np.asarray(bits, dtype=np.uint8).reshape(-1)
    value = int.from_bytes(np.packbits(flat, bitorder='little').tobytes(), 'little')
    return f'{value:0{(flat.size + 3) // 4}x}'


def read_capture_dump(path):
    header = None
    patterns = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith('#'):
            continue
        fields = line.split()
        if header is None:
            if len(fields) != 6 or fields[0] != 'chains' or fields[2] != 'length' \
                    or fields[4] != 'pulses':
                raise RuntimeError(f'{path}:{number}: bad header')
            header = (int(fields[1]), int(fields[3]), int(fields[5]))
            continue
        if len(fields) != 6 or fields[0] != 'P':
            raise RuntimeError(f'{path}:{number}: bad pattern line')
        patterns.append((int(fields[1]), int(fields[2]), int(fields[3], 16), fields[4], fields[5]))
    if header is None:
        raise RuntimeError(f'{path}: no header')
    return header, patterns


def run_captures(args):
    (chains, length, pulses), patterns = read_capture_dump(args.dump)
    log(f'capture dump {args.dump}: {len(patterns)} patterns, {chains} chains of {length}, '
        f'{pulses} pulses')
    if not patterns:
        log('FAIL: the dump holds no patterns')
        return 1
    batch = 256
    model = SampleNetlist(Path(args.netlist), chains, length, batch)
    mismatches = 0
    for first in range(0, len(patterns), batch):
        group = patterns[first:first + batch]
        load_bits = np.zeros((batch, chains, length), dtype=np.uint8)
        tp_values = np.zeros(batch, dtype=np.int64)
        for slot, (_, _, tp_en, load, _) in enumerate(group):
            load_bits[slot] = vector_to_bits(load, chains, length)
            tp_values[slot] = tp_en
        captured = model.capture(load_bits, tp_values, pulses)
        for slot, (interval, pattern, tp_en, _, observed) in enumerate(group):
            expected = captured[slot]
            actual = vector_to_bits(observed, chains, length)
            if not np.array_equal(expected, actual):
                mismatches += 1
                diff = np.argwhere(expected != actual)
                cells = ', '.join(f'c{c}p{p}' for c, p in diff[:8])
                log(f'MISMATCH interval {interval} pattern {pattern} tp_en {tp_en:02x}: '
                    f'{len(diff)} cells differ ({cells})')
                log(f'  kyupy {bits_to_vector(expected)}')
                log(f'  dump  {observed}')
        log(f'checked {min(first + batch, len(patterns))} of {len(patterns)} patterns')
    if mismatches:
        log(f'FAIL: {mismatches} of {len(patterns)} captures differ from kyupy')
        return 1
    log(f'PASS: {len(patterns)} captures agree with kyupy')
    return 0


# BIST pattern generator

def check_ring_taps():
    text = PKG_PATH.read_text()
    dst = re.search(r'RING_TAP_DST\s*\[\s*RING_TAPS\s*\]\s*=\s*\'\{([^}]*)\}', text)
    src = re.search(r'RING_TAP_SRC\s*\[\s*RING_TAPS\s*\]\s*=\s*\'\{([^}]*)\}', text)
    if not dst or not src:
        raise RuntimeError(f'ring taps not found in {PKG_PATH}')
    taps = tuple(zip((int(v) for v in dst.group(1).split(',')),
                     (int(v) for v in src.group(1).split(','))))
    if taps != RING_TAPS:
        raise RuntimeError(f'blh_pkg ring taps {taps} differ from the specification {RING_TAPS}')


def ring_step(state):
    after = ((state << 1) | (state >> (PRPG_W - 1))) & PRPG_MASK
    for dst, src in RING_TAPS:
        after ^= ((state >> src) & 1) << dst
    return after


def phase_taps(chain):
    block = chain // PRPG_W
    return (chain % PRPG_W, (chain + 21 + 2 * block) % PRPG_W, (chain + 43 + 5 * block) % PRPG_W)


def interval_loads(seed, patterns, chains, length, threshold, weight_en, weights):
    """Bits shifted into every chain, shaped (patterns, chains, length)."""
    steps = patterns * length
    ring = seed
    hold = seed
    held = np.zeros(steps, dtype=np.uint64)
    for step in range(steps):
        ring = ring_step(ring)
        if threshold == 0 or (ring & 0xF) >= threshold:
            hold = ring
        held[step] = hold

    # Phase shifter
    phase = np.zeros((steps, chains), dtype=np.uint8)
    for chain in range(chains):
        bit = np.zeros(steps, dtype=np.uint64)
        for tap in phase_taps(chain):
            bit ^= (held >> np.uint64(tap)) & np.uint64(1)
        phase[:, chain] = bit.astype(np.uint8)

    # Weighting per group of eight chains
    shifted = phase.copy()
    if weight_en:
        for chain in range(chains):
            code = weights[chain // 8]
            first = phase[:, chain]
            second = phase[:, (chain + 1) % chains]
            third = phase[:, (chain + 2) % chains]
            if code == 1:
                shifted[:, chain] = first & second
            elif code == 2:
                shifted[:, chain] = first | second
            elif code == 3:
                shifted[:, chain] = first & second & third
            elif code == 4:
                shifted[:, chain] = first | second | third
    return shifted.reshape(patterns, length, chains).transpose(0, 2, 1).copy()


class BistSchedule:
    """Seeds and interval settings programmed for the coverage run.

    Test points are on in most intervals and off or partly on in the last
    four, so that the paths they mask are tested too. A hold threshold of 8
    holds the generator about half the time, which lowers shift activity and
    raised transition coverage on 8-cell chains. Every fourth interval is
    weighted.
    """

    def __init__(self, chains):
        self.chains = chains
        self.intervals = 16
        self.patterns = COVERAGE_PATTERNS // self.intervals
        seed_rng = np.random.default_rng(0x5A3D1E)
        self.seeds = [int(seed_rng.integers(1, 1 << 63)) | 1 for _ in range(self.intervals)]
        self.tp_en = [0xFF] * 12 + [0x00, 0x01, 0xE0, 0x1E]
        self.threshold = [8] * self.intervals
        self.weight_en = [0, 0, 0, 1] * (self.intervals // 4)
        self.weights = [(2, 1, 4, 3, 0, 2, 1, 4)[group % 8] for group in range(chains // 8)]

    def describe(self):
        lines = [f'intervals {self.intervals} x {self.patterns} patterns']
        for k in range(self.intervals):
            lines.append(f'interval {k:2d} seed {self.seeds[k]:016x} tp_en {self.tp_en[k]:02x} '
                         f'hold_threshold {self.threshold[k]} weight_en {self.weight_en[k]}')
        lines.append('weight codes by chain group from 0: '
                     + ' '.join(str(w) for w in self.weights))
        return lines

    def loads(self, length):
        blocks = []
        tp_values = []
        for k in range(self.intervals):
            blocks.append(interval_loads(self.seeds[k], self.patterns, self.chains, length,
                                         self.threshold[k], self.weight_en[k], self.weights))
            tp_values += [self.tp_en[k]] * self.patterns
        return np.concatenate(blocks), np.array(tp_values, dtype=np.int64)


# Fault simulation

STUCK_0, STUCK_1, SLOW_RISE, SLOW_FALL = 0, 1, 2, 3
FAULT_NAMES = ('sa0', 'sa1', 'str', 'stf')

# kyupy primitive codes that the Yosys gate set maps to
PRIM_BUF = int(kyupy_sim.BUF1)
PRIM_INV = int(kyupy_sim.INV1)
PRIM_AND = int(kyupy_sim.AND2)
PRIM_NAND = int(kyupy_sim.NAND2)
PRIM_OR = int(kyupy_sim.OR2)
PRIM_NOR = int(kyupy_sim.NOR2)
PRIM_XOR = int(kyupy_sim.XOR2)
PRIM_XNOR = int(kyupy_sim.XNOR2)
PRIM_MUX = int(kyupy_sim.MUX21)
PRIMS = (PRIM_BUF, PRIM_INV, PRIM_AND, PRIM_NAND, PRIM_OR, PRIM_NOR, PRIM_XOR, PRIM_XNOR,
         PRIM_MUX)


@numba.njit(cache=True)
def _evaluate(rows, ops, c_locs, c, fault_line, mask, stuck_value):
    """Evaluate kyupy ops in order, forcing the fault line where mask is set."""
    nbytes = c.shape[2]
    for row in rows:
        prim = ops[row, 0]
        out = c_locs[ops[row, 1]]
        a = c_locs[ops[row, 2]]
        b = c_locs[ops[row, 3]]
        s = c_locs[ops[row, 4]]
        for k in range(nbytes):
            x = c[a, 0, k]
            y = c[b, 0, k]
            if prim == PRIM_BUF:
                v = x
            elif prim == PRIM_INV:
                v = ~x
            elif prim == PRIM_AND:
                v = x & y
            elif prim == PRIM_NAND:
                v = ~(x & y)
            elif prim == PRIM_OR:
                v = x | y
            elif prim == PRIM_NOR:
                v = ~(x | y)
            elif prim == PRIM_XOR:
                v = x ^ y
            elif prim == PRIM_XNOR:
                v = ~(x ^ y)
            else:
                z = c[s, 0, k]
                v = (x & ~z) | (y & z)
            c[out, 0, k] = v
        if ops[row, 1] == fault_line:
            for k in range(nbytes):
                if stuck_value:
                    c[out, 0, k] |= mask[k]
                else:
                    c[out, 0, k] &= ~mask[k]


@numba.njit(cache=True)
def _simulate_faults(ops, c_locs, c, good, launch, reader_ptr, reader_rows, line_op,
                     fault_lines, fault_kinds, observed, detected):
    """Inject each undetected fault into its fanout cone and compare the observed lines."""
    rows_total = ops.shape[0]
    nbytes = c.shape[2]
    stamp = np.zeros(rows_total, dtype=np.int64)
    queue = np.empty(rows_total, dtype=np.int64)
    mask = np.empty(nbytes, dtype=np.uint8)
    for fault in range(fault_lines.shape[0]):
        if detected[fault]:
            continue
        line = fault_lines[fault]
        kind = fault_kinds[fault]

        # Collect the cone in topological order
        head = 0
        tail = 1
        queue[0] = line_op[line]
        stamp[queue[0]] = fault + 1
        while head < tail:
            out_line = ops[queue[head], 1]
            head += 1
            for k in range(reader_ptr[out_line], reader_ptr[out_line + 1]):
                row = reader_rows[k]
                if stamp[row] != fault + 1:
                    stamp[row] = fault + 1
                    queue[tail] = row
                    tail += 1
        rows = np.sort(queue[:tail])

        # Transition faults act only where the launch frame held the old value
        for k in range(nbytes):
            if kind == SLOW_RISE:
                mask[k] = ~launch[c_locs[line], 0, k]
            elif kind == SLOW_FALL:
                mask[k] = launch[c_locs[line], 0, k]
            else:
                mask[k] = 255
        stuck_value = kind == STUCK_1 or kind == SLOW_FALL
        _evaluate(rows, ops, c_locs, c, line, mask, stuck_value)

        # Compare and restore the cone
        hit = False
        for i in range(tail):
            out_line = ops[rows[i], 1]
            loc = c_locs[out_line]
            if observed[out_line] and not hit:
                for k in range(nbytes):
                    if c[loc, 0, k] != good[loc, 0, k]:
                        hit = True
                        break
            for k in range(nbytes):
                c[loc, 0, k] = good[loc, 0, k]
        detected[fault] = hit


class FaultSimulator:

    def __init__(self, model):
        self.model = model
        sim = model.sim
        circuit = model.circuit
        self.sim = sim
        self.ops = sim.ops.astype(np.int64)
        self.c_locs = sim.c_locs.astype(np.int64)
        lines = len(circuit.lines)
        unknown = set(int(p) for p in np.unique(self.ops[:, 0])) - set(PRIMS)
        if unknown:
            raise RuntimeError(f'netlist has primitives outside the Yosys gate set: {unknown}')

        # Readers of every line, as op rows
        readers = [[] for _ in range(lines)]
        for row, op in enumerate(self.ops):
            for k in (2, 3, 4, 5):
                if op[k] < lines:
                    readers[op[k]].append(row)
        self.reader_ptr = np.zeros(lines + 1, dtype=np.int64)
        self.reader_ptr[1:] = np.cumsum([len(r) for r in readers])
        self.reader_rows = np.array([row for r in readers for row in r], dtype=np.int64)
        self.line_op = np.full(lines, -1, dtype=np.int64)
        self.line_op[self.ops[:, 1]] = np.arange(len(self.ops))

        # Every line computed by the simulator is a fault site, which leaves
        # out only the clock net. kyupy has no fault list or collapsing of its
        # own, so the list is uncollapsed.
        self.sites = np.unique(self.ops[:, 1])

        # A wrong captured bit counts as detected, because the compactor keeps
        # a single failing chain visible. Flop data inputs are observed by
        # capture, and scan_out as well by shift.
        self.capture_observed = np.zeros(lines, dtype=np.bool_)
        for index in model.flops:
            self.capture_observed[model.s_nodes[index].ins[0].index] = True
        self.shift_observed = self.capture_observed.copy()
        for chain in range(model.chains):
            node = circuit.io_nodes[model.port(f'scan_out[{chain}]')]
            self.shift_observed[node.ins[0].index] = True

    def good_frame(self):
        """Simulate the fault-free frame with kyupy and check the fault kernel against it."""
        self.model.propagate()
        good = self.sim.c.copy()
        no_mask = np.zeros(self.sim.c.shape[2], dtype=np.uint8)
        _evaluate(np.arange(len(self.ops)), self.ops, self.c_locs, self.sim.c, -1, no_mask,
                  False)
        used = self.c_locs[self.sites]
        if not np.array_equal(self.sim.c[used], good[used]):
            raise RuntimeError('fault kernel disagrees with kyupy on the fault-free frame')
        return good

    def run(self, kinds, launch, observed, detected):
        lines = np.repeat(self.sites, len(kinds))
        fault_kinds = np.tile(np.array(kinds, dtype=np.int64), len(self.sites))
        good = self.sim.c.copy()
        _simulate_faults(self.ops, self.c_locs, self.sim.c, good, launch, self.reader_ptr,
                         self.reader_rows, self.line_op, lines, fault_kinds, observed, detected)
        return lines, fault_kinds

    def spot_check(self, lines, kinds, launch, observed, detected, count):
        """Repeat detected and undetected faults over the whole netlist and compare."""
        good = self.sim.c.copy()
        observed_locs = self.c_locs[np.flatnonzero(observed)]
        all_rows = np.arange(len(self.ops))
        rng = np.random.default_rng(11)
        differ = 0
        sample = []
        for verdict in (True, False):
            pool = np.flatnonzero(detected == verdict)
            sample += list(rng.choice(pool, size=min(count // 2, len(pool)), replace=False))
        for index in sample:
            line = lines[index]
            if kinds[index] == SLOW_RISE:
                mask = ~launch[self.c_locs[line], 0]
            elif kinds[index] == SLOW_FALL:
                mask = launch[self.c_locs[line], 0].copy()
            else:
                mask = np.full(self.sim.c.shape[2], 255, dtype=np.uint8)
            stuck_value = kinds[index] in (STUCK_1, SLOW_FALL)
            _evaluate(all_rows, self.ops, self.c_locs, self.sim.c, line, mask, stuck_value)
            hit = not np.array_equal(self.sim.c[observed_locs], good[observed_locs])
            self.sim.c[:] = good
            if hit != bool(detected[index]):
                differ += 1
                log(f'spot check: {self.describe(line, kinds[index])} cone says '
                    f'{bool(detected[index])}, full netlist says {hit}')
        return differ

    def describe(self, line_index, kind):
        line = self.model.circuit.lines[line_index]
        return f'{FAULT_NAMES[kind]} {line.driver.name} -> {line.reader.name}/{line.reader_pin}'


def stuck_at_run(model, faults, load_bits, tp_values):
    """One capture pulse, then the shift path for what is left."""
    sites = len(faults.sites)
    detected = np.zeros(2 * sites, dtype=np.bool_)
    no_launch = np.zeros((1, 1, 1), dtype=np.uint8)
    model.clear_inputs()
    model.set_tp_en(tp_values)
    model.load(load_bits)
    faults.good_frame()
    lines, kinds = faults.run((STUCK_0, STUCK_1), no_launch, faults.capture_observed, detected)
    differ = faults.spot_check(lines, kinds, no_launch, faults.capture_observed, detected, 64)
    captured = int(detected.sum())

    # A stuck scan path corrupts every unload, which the MISR sees
    model.set_bits(model.port('scan_en'), np.ones(model.sims, np.uint8))
    rng = np.random.default_rng(7)
    for chain in range(model.chains):
        model.set_bits(model.port(f'scan_in[{chain}]'), rng.integers(0, 2, model.sims))
    faults.good_frame()
    faults.run((STUCK_0, STUCK_1), no_launch, faults.shift_observed, detected)
    log(f'stuck-at: {captured} detected by capture, {int(detected.sum()) - captured} more by '
        'shift')
    return lines, kinds, detected, differ


def transition_run(model, faults, load_bits, tp_values):
    """Launch on the first capture pulse, observe after the second."""
    sites = len(faults.sites)
    detected = np.zeros(2 * sites, dtype=np.bool_)
    model.clear_inputs()
    model.set_tp_en(tp_values)
    model.load(load_bits)
    launch = faults.good_frame()
    model.sim.s_ppo_to_ppi()
    faults.good_frame()
    lines, kinds = faults.run((SLOW_RISE, SLOW_FALL), launch, faults.capture_observed, detected)
    differ = faults.spot_check(lines, kinds, launch, faults.capture_observed, detected, 64)
    log(f'transition: {int(detected.sum())} detected')
    return lines, kinds, detected, differ


def run_coverage(args):
    check_ring_taps()
    chains, length = args.chains, args.length
    schedule = BistSchedule(chains)
    if args.tp_en is not None:
        schedule.tp_en = [int(args.tp_en, 16)] * schedule.intervals
    log('BIST settings:')
    for line in schedule.describe():
        log('  ' + line)

    out_dir = Path(args.out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / f'bist_settings_c{chains}_l{length}.txt').write_text(
        '\n'.join(schedule.describe()) + '\n')

    model = SampleNetlist(Path(args.netlist), chains, length, COVERAGE_PATTERNS)
    faults = FaultSimulator(model)
    sites = len(faults.sites)
    log(f'{sites} fault sites, {2 * sites} stuck-at and {2 * sites} transition faults '
        '(uncollapsed)')
    load_bits, tp_values = schedule.loads(length)
    log(f'generated {COVERAGE_PATTERNS} patterns')

    start = time.time()
    stuck_lines, stuck_kinds, stuck_detected, stuck_differ = stuck_at_run(
        model, faults, load_bits, tp_values)
    transition_lines, transition_kinds, transition_detected, transition_differ = \
        transition_run(model, faults, load_bits, tp_values)
    log(f'fault simulation took {time.time() - start:.1f} s')
    if stuck_differ or transition_differ:
        log('FAIL: cone fault simulation disagrees with whole-netlist simulation')
        return 1
    log('spot check: 128 faults agree with whole-netlist simulation')

    # List the undetected faults
    misses = out_dir / f'undetected_c{chains}_l{length}.txt'
    with misses.open('w') as handle:
        handle.write('# undetected faults of the sample partition\n')
        for lines, kinds, detected in ((stuck_lines, stuck_kinds, stuck_detected),
                                       (transition_lines, transition_kinds, transition_detected)):
            for index in np.flatnonzero(~detected):
                handle.write(faults.describe(lines[index], kinds[index]) + '\n')
    log(f'undetected: {int((~stuck_detected).sum())} stuck-at, '
        f'{int((~transition_detected).sum())} transition, listed in {misses}')

    # Report against the targets
    missed = 0
    for name, detected, target in (('stuck-at', stuck_detected, STUCK_TARGET),
                                   ('transition', transition_detected, TRANSITION_TARGET)):
        if not len(detected):
            raise RuntimeError(f'no {name} faults to measure')
        value = 100.0 * detected.sum() / len(detected)
        verdict = 'MET' if value >= target else 'MISS'
        missed += verdict == 'MISS'
        log(f'{verdict}: {name} coverage {value:.2f}% of {len(detected)} faults '
            f'(target {target:.0f}%)')
    if missed:
        log(f'FAIL: {missed} of 2 coverage targets missed')
        return 1
    log('PASS: stuck-at and transition coverage targets met')
    return 0


def main():
    parser = argparse.ArgumentParser(description='Sample partition kyupy flow')
    sub = parser.add_subparsers(dest='command', required=True)
    captures = sub.add_parser('captures', help='check a capture dump against the netlist')
    captures.add_argument('dump')
    captures.add_argument('--netlist', required=True)
    coverage = sub.add_parser('coverage', help='measure BIST fault coverage')
    coverage.add_argument('--netlist', required=True)
    coverage.add_argument('--chains', type=int, default=64)
    coverage.add_argument('--length', type=int, default=8)
    coverage.add_argument('--out-dir', default=str(ROOT / 'build' / 'sample'))
    coverage.add_argument('--tp-en', help='override the test-point enables of every interval')
    args = parser.parse_args()
    try:
        if args.command == 'captures':
            return run_captures(args)
        return run_coverage(args)
    except (OSError, RuntimeError, ValueError) as error:
        log(f'FAIL: {error}')
        return 1


if __name__ == '__main__':
    sys.exit(main())
