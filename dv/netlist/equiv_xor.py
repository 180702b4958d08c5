#!/usr/bin/env python3
# ============================================================================
# equiv_xor.py : rebuild AIGER XOR trees in one canonical order
# ============================================================================
"""Rewrite a binary AIGER miter so that every XOR tree is built alike.

SAT sweeping cannot match two parity trees that associate their operands
differently, which is what synthesis does to the CRC matrix. Every XOR node
is reduced to the set of its non-XOR leaves (a GF(2) sum, so repeated leaves
cancel) and rebuilt as one chain over the leaves. The result computes the
same function, so a proof on it holds for the input file.

The leaves of the two sides are different flops, so they are put in the
order of a random simulation from the initial state, and each in the phase
that starts its trace with 0. Matching flops of the two sides then take the
same place and phase in their chains, and the chains merge once the flops
are proved equal. The order can decide whether the proof finishes, but a
verdict of equal or different holds for any order.
"""

import argparse
import random
import sys


# ----------------------------------------------------------------------------
# Binary AIGER
# ----------------------------------------------------------------------------
def read_number(data, pos):
    value = 0
    shift = 0
    while True:
        byte = data[pos]
        pos += 1
        value |= (byte & 0x7F) << shift
        if byte < 0x80:
            return value, pos
        shift += 7


def write_number(out, value):
    while value >= 0x80:
        out.append((value & 0x7F) | 0x80)
        value >>= 7
    out.append(value)


def read_aiger(path):
    data = open(path, "rb").read()
    end = data.index(b"\n")
    header = data[:end].split()
    if header[0] != b"aig" or len(header) != 6:
        sys.exit(f"equiv_xor: {path} is not a plain binary AIGER file")
    _, inputs, latches, outputs, ands = (int(field) for field in header[1:])
    pos = end + 1

    latch_next = []
    for _ in range(latches):
        end = data.index(b"\n", pos)
        fields = data[pos:end].split()
        if len(fields) != 1:
            sys.exit("equiv_xor: latch initial values are not supported, write with -zinit")
        latch_next.append(int(fields[0]))
        pos = end + 1

    output_lits = []
    for _ in range(outputs):
        end = data.index(b"\n", pos)
        output_lits.append(int(data[pos:end]))
        pos = end + 1

    gates = []
    lhs = 2 * (inputs + latches + 1)
    for _ in range(ands):
        delta0, pos = read_number(data, pos)
        delta1, pos = read_number(data, pos)
        rhs0 = lhs - delta0
        rhs1 = rhs0 - delta1
        gates.append((rhs0, rhs1))
        lhs += 2

    return inputs, latch_next, output_lits, gates, data[pos:]


def write_aiger(path, inputs, latch_next, output_lits, gates, trailer):
    latches = len(latch_next)
    out = bytearray()
    top = inputs + latches + len(gates)
    out += f"aig {top} {inputs} {latches} {len(output_lits)} {len(gates)}\n".encode()
    for lit in latch_next:
        out += f"{lit}\n".encode()
    for lit in output_lits:
        out += f"{lit}\n".encode()
    lhs = 2 * (inputs + latches + 1)
    for rhs0, rhs1 in gates:
        write_number(out, lhs - rhs0)
        write_number(out, rhs0 - rhs1)
        lhs += 2
    out += trailer
    open(path, "wb").write(out)


# ----------------------------------------------------------------------------
# Random simulation
# ----------------------------------------------------------------------------
def simulate(inputs, latch_next, gates, cycles, width):
    """Trace of every variable, as one integer of cycles * width bits."""
    base = inputs + len(latch_next) + 1
    mask = (1 << width) - 1
    rng = random.Random(1)
    values = [0] * (base + len(gates))
    traces = [0] * len(values)
    state = [0] * len(latch_next)

    def value(lit):
        return values[lit >> 1] ^ (mask if lit & 1 else 0)

    for cycle in range(cycles):
        for var in range(1, inputs + 1):
            values[var] = rng.getrandbits(width)
        values[inputs + 1 : base] = state
        for index, (rhs0, rhs1) in enumerate(gates):
            values[base + index] = value(rhs0) & value(rhs1)
        shift = cycle * width
        for var in range(1, len(values)):
            traces[var] |= values[var] << shift
        state = [value(lit) for lit in latch_next]
    return traces


# ----------------------------------------------------------------------------
# Canonical rebuild
# ----------------------------------------------------------------------------
class Builder:
    def __init__(self, first_var):
        self.next_var = first_var
        self.gates = []
        self.table = {}

    def and2(self, a, b):
        if a > b:
            a, b = b, a
        if a == 0:
            return 0
        if a == 1:
            return b
        if a == b:
            return a
        if a ^ b == 1:
            return 0
        key = (b, a)
        lit = self.table.get(key)
        if lit is None:
            lit = 2 * self.next_var
            self.next_var += 1
            self.gates.append(key)
            self.table[key] = lit
        return lit

    def xor2(self, a, b):
        return self.and2(self.and2(a, b ^ 1) ^ 1, self.and2(a ^ 1, b) ^ 1) ^ 1


def canonicalize(inputs, latch_next, output_lits, gates, traces, trace_bits):
    base = inputs + len(latch_next) + 1
    gate_of = lambda var: gates[var - base] if var >= base else None

    # XOR nodes: AND(!AND(p, q), !AND(!p, !q)) is p ^ q
    xor_of = {}
    for index, (rhs0, rhs1) in enumerate(gates):
        if not (rhs0 & 1 and rhs1 & 1):
            continue
        left = gate_of(rhs0 >> 1)
        right = gate_of(rhs1 >> 1)
        if left is None or right is None:
            continue
        if {right[0], right[1]} == {left[0] ^ 1, left[1] ^ 1}:
            xor_of[base + index] = left

    # Leaf sets, with the polarity as a constant term
    form = {}

    def form_of(lit):
        var = lit >> 1
        if var in xor_of:
            leaves, polarity = form[var]
            return leaves, polarity ^ (lit & 1)
        if var == 0:
            return frozenset(), lit & 1
        return frozenset((var,)), lit & 1

    for var in sorted(xor_of):
        p, q = xor_of[var]
        leaves_p, polarity_p = form_of(p)
        leaves_q, polarity_q = form_of(q)
        form[var] = (leaves_p ^ leaves_q, polarity_p ^ polarity_q)

    builder = Builder(base)
    new_lit = {0: 0}
    for var in range(1, base):
        new_lit[var] = 2 * var
    chains = {}

    # Leaf order and phase from the traces
    traces_mask = (1 << trace_bits) - 1

    def leaf_key(var):
        trace = traces[var]
        phase = trace & 1
        return (trace ^ (traces_mask if phase else 0), var), phase


    def map_lit(lit):
        var = lit >> 1
        if var not in xor_of:
            return new_lit[var] ^ (lit & 1)
        leaves, polarity = form_of(lit)
        chain = chains.get(leaves)
        if chain is None:
            chain = 0
            phases = 0
            for key, phase in sorted(leaf_key(leaf) for leaf in leaves):
                leaf_lit = new_lit[key[1]] ^ phase
                phases ^= phase
                chain = builder.xor2(chain, leaf_lit) if chain else leaf_lit
            chain ^= phases
            chains[leaves] = chain
        return chain ^ polarity

    for index, (rhs0, rhs1) in enumerate(gates):
        var = base + index
        if var in xor_of:
            continue
        new_lit[var] = builder.and2(map_lit(rhs0), map_lit(rhs1))

    new_latch_next = [map_lit(lit) for lit in latch_next]
    new_outputs = [map_lit(lit) for lit in output_lits]
    return new_latch_next, new_outputs, builder.gates, len(xor_of)


# ----------------------------------------------------------------------------
# Dead gate removal and renumbering
# ----------------------------------------------------------------------------
def compact(inputs, latch_next, output_lits, gates):
    base = inputs + len(latch_next) + 1
    live = [False] * len(gates)
    stack = [lit >> 1 for lit in latch_next + output_lits]
    while stack:
        var = stack.pop()
        if var < base or live[var - base]:
            continue
        live[var - base] = True
        stack.extend(lit >> 1 for lit in gates[var - base])

    renumber = list(range(base))
    kept = []
    for index, (rhs0, rhs1) in enumerate(gates):
        renumber.append(0)
        if not live[index]:
            continue
        renumber[base + index] = base + len(kept)
        kept.append((rhs0, rhs1))

    relit = lambda lit: 2 * renumber[lit >> 1] + (lit & 1)
    kept = [(max(relit(a), relit(b)), min(relit(a), relit(b))) for a, b in kept]
    return [relit(lit) for lit in latch_next], [relit(lit) for lit in output_lits], kept


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()

    inputs, latch_next, output_lits, gates, trailer = read_aiger(args.source)
    cycles, width = 24, 64
    traces = simulate(inputs, latch_next, gates, cycles, width)
    latch_next, output_lits, new_gates, xors = canonicalize(
        inputs, latch_next, output_lits, gates, traces, cycles * width
    )
    latch_next, output_lits, new_gates = compact(inputs, latch_next, output_lits, new_gates)
    write_aiger(args.target, inputs, latch_next, output_lits, new_gates, trailer)
    print(f"equiv_xor: {xors} XOR nodes rebuilt, {len(gates)} AND nodes before, {len(new_gates)} after")


if __name__ == "__main__":
    main()
