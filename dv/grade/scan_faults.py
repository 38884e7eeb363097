# =============================================================================
# scan_faults.py
# Scan chains and fault simulation for the grading scripts
# =============================================================================

import sys
from collections import Counter

import numpy as np
from kyupy import log as kyupy_log
from kyupy import logic_sim, numba, techlib, verilog

# Node kinds of the netlist once the gates are resolved
KNOWN_KINDS = {"input", "output", "__fork__", "__const0__", "__const1__",
               "INV1", "AND2", "OR2", "XOR2", "MUX21", "DFF"}

# Simple gates as Yosys writes them. The flop reset is held inactive in test,
# so it is kept as an extra flop input that no pattern reaches.
GATES = techlib.TechLib(r"""
$_NOT_     input(A)     output(Y) Y=INV1(A)       ;
$_AND_     input(A,B)   output(Y) Y=AND2(A,B)     ;
$_OR_      input(A,B)   output(Y) Y=OR2(A,B)      ;
$_XOR_     input(A,B)   output(Y) Y=XOR2(A,B)     ;
$_MUX_     input(A,B,S) output(Y) Y=MUX21(A,B,S)  ;
$_DFF_PN0_ input(C,D,R) output(Q) Q=DFF(D,C,R)    ;
$_DFF_PN1_ input(C,D,R) output(Q) Q=DFF(D,C,R)    ;
""")

# Chain input of flush period k (0011 repeated)
FLUSH_BITS = (0, 0, 1, 1)

failures = []


class GradingError(Exception):
    pass


def check(condition, message):
    print(f"{'ok  ' if condition else 'FAIL'} {message}")
    if not condition:
        failures.append(message)


def require(condition, message):
    """A check that the rest of the grading depends on."""
    check(condition, message)
    if not condition:
        raise GradingError(message)


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

def load_netlist(path, held):
    # The reader skips cells it does not know and only warns, so every warning fails
    warnings = []
    warn = kyupy_log.warn
    kyupy_log.warn = lambda message: (warnings.append(message), warn(message))
    try:
        circuit = verilog.load(str(path), tlib=GATES)
    finally:
        kyupy_log.warn = warn
    require(not warnings, f"netlist read without warnings ({len(warnings)}{': ' + warnings[0] if warnings else ''})")
    circuit.resolve_tlib_cells(GATES)
    unknown = sorted({n.kind for n in circuit.nodes} - KNOWN_KINDS)
    require(not unknown, f"every netlist cell is a simple gate or flop ({', '.join(unknown) or 'none'} unknown)")
    names = {n.name for n in circuit.io_nodes}
    missing = [name for name in held if name not in names]
    require(not missing, f"held inputs present ({', '.join(missing) or 'none'} missing)")

    # Named wires that nothing reads are left as forks without outputs. The
    # simulator's scheduler then never reaches the logic that drives them, so
    # they are removed with any logic that only they read.
    keep = set(circuit.io_nodes) | {n for n in circuit.nodes if n.kind == "DFF"}
    sys.setrecursionlimit(100000)
    for node in list(circuit.nodes):
        if node.circuit is not None and node not in keep and all(o is None for o in node.outs):
            circuit.remove_dangling_nodes(node, keep=list(keep))

    circuit.eliminate_1to1_forks()
    return circuit


def site_name(circuit, line):
    """Driver of a line, and the reader too where the line is a fanout branch."""
    wire = circuit.lines[line]
    if wire.driver.kind == "__fork__":
        return f"{wire.driver.name}>{wire.reader.name}"
    return wire.driver.name


def fault_sites(circuit, ops):
    """Lines that carry faults: every op output but tie lines."""
    return [int(l) for l in ops[:, 1] if not circuit.lines[int(l)].driver.kind.startswith("__const")]


def collapse(circuit, ops, through_gates=True):
    """Equivalence classes of faults on the fault sites, as (line, value)
    representatives and class sizes. For stuck-at faults value is the stuck
    value, and a NOT, AND or OR gate merges classes. For transition faults
    value is the initial value, and only a NOT merges them, because the two
    time frames of an AND or OR input and output differ."""
    kept = fault_sites(circuit, ops)
    parent = {}

    def find(key):
        while parent.setdefault(key, key) != key:
            parent[key] = parent[parent[key]]
            key = parent[key]
        return key

    def union(x, y):
        parent[find(x)] = find(y)

    line_set = set(kept)
    for op in ops:
        kind, out = op[0], int(op[1])
        ins = [int(x) for x in op[2:4] if int(x) in line_set]
        if through_gates and kind == logic_sim.sim.AND2:
            for i in ins:
                union((i, 0), (out, 0))
        elif through_gates and kind == logic_sim.sim.OR2:
            for i in ins:
                union((i, 1), (out, 1))
        elif kind == logic_sim.sim.INV1 and ins and circuit.lines[out].driver.kind == "INV1":
            union((ins[0], 0), (out, 1))
            union((ins[0], 1), (out, 0))

    classes = Counter(find((l, v)) for l in kept for v in (0, 1))
    return list(classes.keys()), list(classes.values())


# -----------------------------------------------------------------------------
# Scan chains
# -----------------------------------------------------------------------------

class ScanChains:
    """Cell k in s_node order (inputs in port order, then flops, held inputs
    left out) sits in chain k / length at position k mod length, counted
    from the scan input. After a load, position p holds the chain input of
    shift length - 1 - p."""

    def __init__(self, circuit, held, chains):
        self.held = {}
        for name, value in held.items():
            self.held[next(i for i, n in enumerate(circuit.s_nodes) if n.name == name)] = value
        self.cells = [i for i, n in enumerate(circuit.s_nodes) if len(n.outs) > 0 and i not in self.held]
        self.flops = sum(1 for i in self.cells if i >= len(circuit.io_nodes))
        self.chains = chains
        self.length = -(-len(self.cells) // chains)
        k = np.arange(len(self.cells))
        self.chain = k // self.length
        self.position = k % self.length

    def loads(self, bits):
        """Every scan cell and held input, one row of pattern bits per s_node index."""
        patterns = bits.shape[1]
        loads = {index: bits[k] for k, index in enumerate(self.cells)}
        for index, value in self.held.items():
            loads[index] = np.full(patterns, value, dtype=np.uint8)
        return loads

    def load(self, inputs):
        """Cells after the whole load, as [cell, pattern], from chain inputs
        given as [pattern, shift, chain]."""
        return inputs[:, self.length - 1 - self.position, self.chain].T

    def load_one_short(self, inputs, captured):
        """Cells before the last shift of the load, as [cell, pattern]. The
        last position of a full chain still holds what position 0 of the
        chain took at the capture of the pattern before, given by captured
        as [cell, pattern]. Before the first pattern it holds the flush."""
        length = self.length
        short = self.position < length - 1
        before = np.empty((len(self.cells), inputs.shape[0]), dtype=np.uint8)
        before[short] = inputs[:, length - 2 - self.position[short], self.chain[short]].T
        last = np.flatnonzero(~short)
        first = last - (length - 1)
        before[last, 1:] = captured[first, :-1]
        # Position p holds flush period length + 3 - p after the flush
        before[last, 0] = FLUSH_BITS[(length + 3 - (length - 1)) % 4]
        return before


# -----------------------------------------------------------------------------
# Fault simulation
# -----------------------------------------------------------------------------

@numba.njit
def fanout_cone(start, readers_start, readers, stamp, generation):
    """Op indices in the fanout of op start, in topological order."""
    stack = [start]
    cone = [start]
    stamp[start] = generation
    while len(stack) > 0:
        op = stack.pop()
        for k in range(readers_start[op], readers_start[op + 1]):
            reader = readers[k]
            if stamp[reader] != generation:
                stamp[reader] = generation
                stack.append(reader)
                cone.append(reader)
    result = np.array(cone, dtype=np.int64)
    result.sort()
    return result


class FaultSim:
    """Stuck-at faults in one time frame, and transition faults over two.
    A transition fault (line, initial value) is simulated as the line stuck
    at its initial value in the second frame, injected only in the patterns
    whose two good frames carry the transition."""

    def __init__(self, circuit, sims):
        self.circuit = circuit
        self.sims = sims
        self.logic = logic_sim.LogicSim(circuit, sims=sims, m=2)
        ops = self.logic.ops
        self.ops = ops
        self.c_locs = self.logic.c_locs
        op_of_line = {int(l): k for k, l in enumerate(ops[:, 1])}
        self.op_of_line = op_of_line

        reads = [[] for _ in range(len(ops))]
        for k, op in enumerate(ops):
            for x in op[2:6]:
                if int(x) in op_of_line:
                    reads[op_of_line[int(x)]].append(k)
        self.readers_start = np.cumsum([0] + [len(r) for r in reads]).astype(np.int64)
        self.readers = np.array([k for r in reads for k in r], dtype=np.int64)
        self.stamp = np.zeros(len(ops), dtype=np.int64)
        self.generation = 0

        observed_locs = set(int(x) for x in self.logic.poppo_c_locs)
        self.observed = np.array([int(self.c_locs[l]) in observed_locs for l in ops[:, 1]])
        self.point_name = {}
        for i, node in enumerate(circuit.s_nodes):
            if len(node.ins) > 0:
                self.point_name[int(self.c_locs[self.logic.ppo_offset + i])] = node.name
        self.initial = None

    def assign(self, loads):
        self.logic.s[0, :, 0, :] = 0
        for index, bits in loads.items():
            self.logic.s[0, index, 0, :] = np.packbits(bits[:self.sims], bitorder="little")

    def good(self, loads):
        """One frame from the given loads, one row of pattern bits per s_node index."""
        self.assign(loads)
        self.logic.s_to_c()
        self.logic.c_prop()
        self.reference = self.logic.c.copy()
        self.initial = None

    def frames(self, first, second=None):
        """Two frames. Without second loads the launch is a capture: every
        flop takes its next state and the inputs keep their values."""
        logic = self.logic
        self.assign(first)
        logic.s_to_c()
        logic.c_prop()
        initial = logic.c.copy()
        if second is None:
            logic.c_to_s()
            logic.s_ppo_to_ppi()
        else:
            self.assign(second)
        logic.s_to_c()
        logic.c_prop()
        self.reference = logic.c.copy()
        self.initial = initial

    def captured(self, indices):
        """Values the given s_nodes take at the capture of the last frame,
        as [index, pattern]. Inputs keep their loaded value."""
        self.logic.c_to_s()
        side = [1 if i >= len(self.circuit.io_nodes) else 0 for i in indices]
        rows = self.logic.s[side, indices, 0, :]
        return np.unpackbits(rows, axis=1, bitorder="little")[:, :self.sims]

    def detections(self, line, value):
        """Packed bits of the patterns that detect the fault, or None when no
        pattern activates it."""
        if self.initial is None:
            mask = np.full(self.logic.c.shape[-1], 255, dtype=np.uint8)
        else:
            loc = self.c_locs[line]
            before = self.initial[loc, 0]
            after = self.reference[loc, 0]
            mask = (~before & after) if value == 0 else (before & ~after)
            if not mask.any():
                return None
        self.generation += 1
        cone = fanout_cone(self.op_of_line[line], self.readers_start, self.readers, self.stamp, self.generation)
        sub = self.ops[cone]
        c = self.logic.c
        logic_sim._prop_cpu(sub, self.c_locs, c, line, mask, value)
        outputs = self.c_locs[sub[:, 1]]
        seen = outputs[self.observed[cone]]
        diff = np.zeros(c.shape[-1], dtype=np.uint8)
        if len(seen) > 0:
            diff = np.bitwise_or.reduce(c[seen, 0, :] ^ self.reference[seen, 0, :], axis=0)
        c[outputs] = self.reference[outputs]
        return diff

    def first_detection(self, line, value):
        """First detecting pattern of one fault, -1 if none, or -2 if no
        pattern launches the transition."""
        diff = self.detections(line, value)
        if diff is None:
            return -2
        hits = np.flatnonzero(np.unpackbits(diff, bitorder="little")[:self.sims])
        return int(hits[0]) if len(hits) > 0 else -1

    def detection_bits(self, line, value):
        diff = self.detections(line, value)
        if diff is None:
            return np.zeros(self.sims, dtype=np.uint8)
        return np.unpackbits(diff, bitorder="little")[:self.sims]

    def observation_points(self, line):
        self.generation += 1
        cone = fanout_cone(self.op_of_line[line], self.readers_start, self.readers, self.stamp, self.generation)
        outputs = self.c_locs[self.ops[cone][:, 1]]
        return {self.point_name[int(x)] for x in outputs[self.observed[cone]] if int(x) in self.point_name}


def grade_faults(quick, full, faults):
    """First detecting pattern of every fault as first_detection gives it,
    with the quick simulator's patterns first and the full one on the faults
    left."""
    detected_at = np.full(len(faults), -1)
    for k, (line, value) in enumerate(faults):
        detected_at[k] = quick.first_detection(line, value)
    for k in np.flatnonzero(detected_at < 0):
        line, value = faults[k]
        detected_at[k] = full.first_detection(line, value)
    return detected_at


def launch_loads(sim, scan, inputs, launch):
    """Loads of both frames for sim.frames, from chain inputs as [pattern,
    shift, chain]. LOS needs the capture of each pattern for the next, which
    sim gives in one good frame of every load."""
    loaded = scan.load(inputs)
    if launch == "LOC":
        return scan.loads(loaded), None
    sim.good(scan.loads(loaded))
    before = scan.load_one_short(inputs, sim.captured(scan.cells))
    return scan.loads(before), scan.loads(loaded)


# -----------------------------------------------------------------------------
# Direct two-frame simulation
# -----------------------------------------------------------------------------

class DirectSim:
    """Evaluates the netlist node by node on Python integers, bit n of each
    value being pattern n, and shifts the chains one period at a time. It
    shares no code with the kyupy simulators, so it serves as their check."""

    def __init__(self, circuit, patterns):
        self.circuit = circuit
        self.patterns = patterns
        self.ones = (1 << patterns) - 1

        # Topological order from inputs, flops and ties
        pending = {}
        ready = []
        for node in circuit.nodes:
            if node.kind in ("input", "DFF") or len(node.ins) == 0:
                ready.append(node)
            else:
                pending[node] = sum(1 for l in node.ins if l is not None)
        self.order = []
        while ready:
            node = ready.pop()
            self.order.append(node)
            for line in node.outs:
                if line is None or line.reader.kind == "DFF":
                    continue
                pending[line.reader] -= 1
                if pending[line.reader] == 0:
                    ready.append(line.reader)
        require(all(v == 0 for v in pending.values()), "direct simulation: every gate ordered")

        self.observed = [n.ins[0].index for n in circuit.nodes if n.kind in ("output", "DFF")]

    @staticmethod
    def pack(bits):
        return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")

    def unpack(self, value):
        raw = np.frombuffer(value.to_bytes(-(-self.patterns // 8), "little"), dtype=np.uint8)
        return np.unpackbits(raw, bitorder="little")[:self.patterns]

    def evaluate(self, sources, force_line=-1, force_value=0):
        """Line values from the values of inputs and flop outputs by node name."""
        value = {}
        ones = self.ones
        for node in self.order:
            kind = node.kind
            ins = [] if kind in ("input", "DFF") else [value[l.index] if l is not None else 0 for l in node.ins]
            if kind in ("input", "DFF"):
                out = sources.get(node.name, 0)
            elif kind == "__const0__":
                out = 0
            elif kind == "__const1__":
                out = ones
            elif kind in ("__fork__", "output"):
                out = ins[0] if ins else 0
            elif kind == "INV1":
                out = ins[0] ^ ones
            elif kind == "AND2":
                out = ins[0] & ins[1]
            elif kind == "OR2":
                out = ins[0] | ins[1]
            elif kind == "XOR2":
                out = ins[0] ^ ins[1]
            elif kind == "MUX21":
                out = (ins[1] & ins[2]) | (ins[0] & (ins[2] ^ ones))
            else:
                raise GradingError(f"direct simulation: node kind {kind}")
            for line in node.outs:
                if line is not None:
                    value[line.index] = force_value if line.index == force_line else out
        return value

    def shift(self, state, inputs, period):
        """One shift period on chain contents [pattern, chain, position]."""
        state[:, :, 1:] = state[:, :, :-1].copy()
        state[:, :, 0] = inputs[:, period, :]

    def frames(self, scan, inputs, launch):
        """Both good frames of every pattern, each as the source values by name.
        LOC loads the chains, then captures once at the launch. LOS carries the
        chain contents from one capture through the next load, after a flush,
        and launches with the last shift."""
        patterns, length, chains = inputs.shape
        nodes = self.circuit.s_nodes
        names = [nodes[i].name for i in scan.cells]
        held = {nodes[i].name: (self.ones if v else 0) for i, v in scan.held.items()}
        chain = scan.chain
        position = scan.position

        def sources(state):
            values = dict(held)
            for k, name in enumerate(names):
                values[name] = self.pack(state[:, chain[k], position[k]])
            return values

        state = np.zeros((patterns, chains, length), dtype=np.uint8)
        for period in range(length):
            self.shift(state, inputs, period)
        loaded = sources(state)
        if launch == "LOC":
            good = self.evaluate(loaded)
            second = dict(loaded)
            for node in self.circuit.nodes:
                if node.kind == "DFF":
                    second[node.name] = good[node.ins[0].index]
            return loaded, second

        # Flush, then every pattern after the capture of the one before
        good = self.evaluate(loaded)
        after = state.copy()
        for k in range(len(names)):
            node = nodes[scan.cells[k]]
            if node.kind == "DFF":
                after[:, chain[k], position[k]] = self.unpack(good[node.ins[0].index])
        flush = np.zeros((1, length + 4, chains), dtype=np.uint8)
        for period in range(length + 4):
            flush[0, period, :] = FLUSH_BITS[period % 4]
        start = np.zeros((1, chains, length), dtype=np.uint8)
        for period in range(length + 4):
            self.shift(start, flush, period)
        state = np.concatenate([start, after[:-1]])
        for period in range(length - 1):
            self.shift(state, inputs, period)
        first = sources(state)
        self.shift(state, inputs, length - 1)
        require(sources(state) == loaded, f"direct simulation: {launch} load after the carried state")
        return first, loaded

    def prepare(self, first, second):
        self.before = self.evaluate(first)
        self.second = second
        self.good = self.evaluate(second)

    def detections(self, line, initial):
        """Patterns that see the line keep its initial value in the second
        frame, from a slow rise (initial 0) or a slow fall (initial 1)."""
        good = self.good
        before = self.before
        slow = (good[line] & before[line]) if initial == 0 else (good[line] | before[line])
        faulty = self.evaluate(self.second, line, slow)
        diff = 0
        for point in self.observed:
            diff |= good[point] ^ faulty[point]
        return self.unpack(diff)

