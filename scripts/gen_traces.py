#!/usr/bin/env python3
"""Write the core request traces for the placement energy tests.

Each trace is a list of loads and stores per core, with the 12-bit PC hash of the instruction.
The L1 model turns them into L2 requests (ReadShared, ReadUnique, CleanUnique, WriteBack,
Evict). The traces are sized for SETS_PER_BANK = 64 (256 KB of L2).

Usage: scripts/gen_traces.py [--out dv/tests/cases/traces] [--accesses N]
"""
import argparse
import os
import random

CORES = 4
LINE_BYTES = 64
WORDS_PER_LINE = 8

# 64 sets x 16 ways x 4 banks, and the L1 model's default capacity
L2_LINES = 64 * 16 * 4
L1_LINES = 32

# Fraction of the accesses of a core made by each kind of site, per trace
MIXES = {
    "read_heavy": {"read": 0.70, "update": 0.12, "stream": 0.10, "write": 0.08},
    "write_heavy": {"read": 0.20, "update": 0.40, "stream": 0.05, "write": 0.35},
    "mixed": {"read": 0.40, "update": 0.25, "stream": 0.15, "write": 0.20},
    "streaming": {"read": 0.25, "update": 0.10, "stream": 0.60, "write": 0.05},
}
SEEDS = {"read_heavy": 101, "write_heavy": 202, "mixed": 303, "streaming": 404}

# Sites per core, and the lines that all reused regions of one core cover together. Four cores
# of 1,400 lines ask for 5,600 lines against 4,096 in the L2, so the working set presses the
# cache the way 90,000 lines would press the full 4 MB.
SITES_PER_CORE = 32
REUSED_LINES_PER_CORE = 1400
SHARED_TABLE_LINES = 256

# Accesses made at one site before the core moves on, as in a loop
BURST = {"read": (8, 32), "update": (4, 16), "stream": (16, 64), "write": (8, 32)}


class Site:
    def __init__(self, kind, load_pc, store_pc, base, lines):
        self.kind = kind
        self.load_pc = load_pc
        self.store_pc = store_pc
        self.base = base  # first line address of the region
        self.lines = lines
        self.cursor = 0
        self.store_share = 0.0


def signature(core, pc):
    return (core << 8) | ((pc & 0xFF) ^ (pc >> 8))


def pick_pcs(rng, core, count):
    pcs, used = [], set()
    while len(pcs) < count:
        pc = rng.randrange(1 << 12) & ~0x3  # instructions are 4-byte aligned
        if signature(core, pc) in used:
            continue
        used.add(signature(core, pc))
        pcs.append(pc)
    return pcs


def split_sites(rng, mix):
    kinds = []
    for kind, share in mix.items():
        kinds += [kind] * max(1, round(share * SITES_PER_CORE))
    while len(kinds) > SITES_PER_CORE:
        kinds.remove(max(mix, key=lambda k: kinds.count(k)))
    while len(kinds) < SITES_PER_CORE:
        kinds.append(max(mix, key=mix.get))
    rng.shuffle(kinds)
    return kinds


def build_sites(rng, core, mix):
    kinds = split_sites(rng, mix)
    pcs = pick_pcs(rng, core, 2 * len(kinds))
    reused = [k for k in kinds if k in ("read", "update", "write")]
    weights = {"read": 3.0, "update": 1.5, "write": 1.0}
    total = sum(weights[k] for k in reused)
    sites = []
    for number, kind in enumerate(kinds):
        # private regions 1 GB apart per core, 16 MB apart per site
        base = ((core + 1) << 24) | (number << 18) | rng.randrange(1 << 12)
        if kind == "stream":
            lines = 1 << 18  # never revisited
        else:
            share = weights[kind] / total
            lines = max(8, int(REUSED_LINES_PER_CORE * share * rng.uniform(0.6, 1.4)))
        site = Site(kind, pcs[2 * number], pcs[2 * number + 1], base, lines)
        if kind == "read":
            site.store_share = rng.choice([0.0, 0.0, 0.02, 0.05])
            if rng.random() < 0.3:
                site.base = (0xF << 24) | rng.randrange(1 << 12)  # table shared by every core
                site.lines = SHARED_TABLE_LINES
        sites.append(site)
    return sites


def address(line, word):
    return line * LINE_BYTES + word * 8


def burst(rng, site):
    """Accesses of one burst at a site, as (op, address, pc)."""
    low, high = BURST[site.kind]
    out = []
    for _ in range(rng.randint(low, high)):
        word = rng.randrange(WORDS_PER_LINE)
        if site.kind == "read":
            # a fifth of the region takes most of the accesses
            if rng.random() < 0.8:
                offset = rng.randrange(max(1, site.lines // 5))
            else:
                offset = rng.randrange(site.lines)
            line = site.base + offset
            if rng.random() < site.store_share:
                out.append(("S", address(line, word), site.store_pc))
            else:
                out.append(("L", address(line, word), site.load_pc))
        elif site.kind == "update":
            # load a record, then store into the same line
            line = site.base + site.cursor
            site.cursor = (site.cursor + rng.choice([1, 1, 1, 2])) % site.lines
            out.append(("L", address(line, word), site.load_pc))
            out.append(("S", address(line, word), site.store_pc))
        elif site.kind == "stream":
            line = site.base + site.cursor
            site.cursor += 1
            out.append(("L", address(line, word), site.load_pc))
        else:
            # output ring buffer, written without being read
            line = site.base + site.cursor
            site.cursor = (site.cursor + 1) % site.lines
            out.append(("S", address(line, word), site.store_pc))
    return out


def core_stream(rng, core, mix, accesses):
    sites = build_sites(rng, core, mix)
    by_kind = {kind: [s for s in sites if s.kind == kind] for kind in mix}
    kinds = [k for k in mix if by_kind[k]]
    shares = [mix[k] for k in kinds]
    out = []
    while len(out) < accesses:
        kind = rng.choices(kinds, shares)[0]
        out += burst(rng, rng.choice(by_kind[kind]))
    return out[:accesses], sites


def write_trace(path, name, seed, accesses):
    rng = random.Random(seed)
    streams, sites = [], []
    for core in range(CORES):
        stream, core_sites = core_stream(rng, core, MIXES[name], accesses)
        streams.append(stream)
        sites.append(core_sites)
    with open(path, "w") as handle:
        handle.write(f"# Generated by scripts/gen_traces.py ({name}, seed {seed}); do not edit.\n")
        handle.write("# core op address pc, op L is a load and S a store\n")
        for index in range(accesses):
            for core in range(CORES):
                op, addr, pc = streams[core][index]
                handle.write(f"{core} {op} {addr:010x} {pc:03x}\n")
    loads = sum(1 for s in streams for a in s if a[0] == "L")
    distinct = len({a[1] // LINE_BYTES for s in streams for a in s})
    return loads, distinct


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases/traces")
    parser.add_argument("--accesses", type=int, default=8000, help="accesses per core")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for name in MIXES:
        path = os.path.join(args.out, f"{name}.trace")
        loads, distinct = write_trace(path, name, SEEDS[name], args.accesses)
        total = CORES * args.accesses
        print(f"{path}: {total} accesses, {100.0 * loads / total:.0f}% loads, "
              f"{distinct} distinct lines against {L2_LINES} in the L2")


if __name__ == "__main__":
    main()
