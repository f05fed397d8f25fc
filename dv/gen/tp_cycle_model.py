#!/usr/bin/env python3
"""Cycle and storage model of transform precoding phase 2 (smo_idft), and of the full-carrier TP job."""

import argparse
import math
import sys
from functools import lru_cache
from pathlib import Path

import numpy as np

# Array
LANES = 8
WEIGHT_REGISTERS = 4
PRODUCT_MAX = 16
BLOCK_LOAD_CYCLES = 8
APPLY_LATENCY = 8
TWIDDLE_LATENCY = 5

# Gather and scatter registers hold one vector of up to 64 samples each, so a stage of a vector can start only
# once the previous stage's last word of that vector has been written back.
GATHER_CYCLES = 8
SCATTER_CYCLES = 8
TILE_TURNAROUND = 2
STAGE_LOOP = GATHER_CYCLES + APPLY_LATENCY + SCATTER_CYCLES + TILE_TURNAROUND
TWIDDLE_LOOP = GATHER_CYCLES + TWIDDLE_LATENCY + SCATTER_CYCLES + TILE_TURNAROUND
PANEL_SWITCH = 16

# Pass 2 runs the last step of a panel at smo_demap's pace and the other steps of the next panel between its
# operations, four vectors at a time, because the next panel can only fill the words that the last step frees.
GROUP_VECTORS = {1: 16, 2: 4}

# Tile buffers, two channel RAMs and three IQ RAMs of 32 words
TILE_WORDS = 2 * 32 + 3 * 32
WORD_SAMPLES = 8
SAMPLE_BYTES = 4
BEAT_BYTES = 64
BEAT_SAMPLES = BEAT_BYTES // SAMPLE_BYTES
PANEL_WIDTH = BEAT_SAMPLES

# Memory and DMA
LATENCY_MIN = 240
LATENCY_MAX = 720
READ_IDS = 32
READ_BURST_BEATS = 24
REORDER_BEATS = 320
WRITE_OUTSTANDING = 128
WRITE_BURST_BEATS = 16
WRITER_CYCLES_PER_RUN = 2
DEMAP_SAMPLES_PER_CYCLE = 2

# Phase 1, one layer: engine operations beside the apply and the waits between two applies
SUBCARRIERS = 12
APPLY_WORDS_PER_RE = 4
WLOAD_LATENCY = 6
WSCALE_LATENCY = 5
LDL_LATENCY_8_LAYERS = 416
NOISE_SETUP = 70

# SRAM of the uplink build at release 1.0: 42 fakeregfile_64x64 and 42 fakeregfile_32x46
SRAM_BYTES_UPLINK = 42 * 64 * 64 // 8 + 42 * 32 * 46 // 8
SRAM_LIMIT = 32 * 1024
IDFT_SRAM_BYTES = 0

# Budget
FULL_CARRIER_PRBS = 270
FULL_CARRIER_SYMBOLS = 12
FULL_CARRIER_LLR_BYTES = 8
JOB_LIMIT = 240_000
UNIT_DOC = Path(__file__).resolve().parents[2] / "doc" / "units" / "idft.rst"


def allowed_sizes():
    sizes = []
    for n in range(1, 271):
        rest = n
        for p in (2, 3, 5):
            while rest % p == 0:
                rest //= p
        if rest == 1:
            sizes.append(n)
    return sizes


# Stage plans
#
# A plan is a leaf q (one q-point product on the array) or a split (kind, first, second) of a P = F S point
# transform. The F-point part over the strided input index runs first. A split is prime-factor ("pfa", no
# twiddles) when gcd(F, S) = 1 and Cooley-Tukey ("ct", one twiddle step over the whole vector) otherwise.

def leaves(plan):
    if isinstance(plan, int):
        return [plan]
    return leaves(plan[1]) + leaves(plan[2])


def twiddle_steps(plan):
    if isinstance(plan, int):
        return 0
    return (plan[0] == "ct") + twiddle_steps(plan[1]) + twiddle_steps(plan[2])


def plan_text(plan):
    if isinstance(plan, int):
        return str(plan)
    parts = []
    for child in plan[1:]:
        text = plan_text(child)
        flat = isinstance(child, int) or (plan[0] == "pfa" and child[0] == "pfa")
        parts.append(text if flat else f"({text})")
    return (" x " if plan[0] == "pfa" else " * ").join(parts)


def product_blocks(q):
    return 1 if q <= LANES else 4


def plan_blocks(plan):
    return sum(product_blocks(q) for q in set(leaves(plan)))


def product_cycles(q, length):
    """Array cycles for the q-point products inside one vector of `length` samples."""
    count = length // q
    if q <= LANES:
        return math.ceil(count / (LANES // q))
    return 4 * count


def stage_cycles(plan, length):
    """Array cycles per vector of each step of the plan: its products, then its twiddle steps."""
    steps = [product_cycles(q, length) for q in leaves(plan)]
    steps += [math.ceil(length / LANES)] * twiddle_steps(plan)
    return steps


@lru_cache(maxsize=None)
def candidate_plans(length):
    plans = []
    if length <= PRODUCT_MAX:
        plans.append(length)
    for first in range(2, length):
        second = length // first
        if first * second != length or second < 2:
            continue
        kind = "pfa" if math.gcd(first, second) == 1 else "ct"
        for plan_first in candidate_plans(first):
            for plan_second in candidate_plans(second):
                plans.append((kind, plan_first, plan_second))
    return tuple(plans)


def roundings(plan):
    return len(leaves(plan)) + twiddle_steps(plan)


# Index maps, used to show that a plan is a factorization of the unnormalized IDFT

def idft_by_plan(x, plan):
    length = len(x)
    if isinstance(plan, int):
        n = np.arange(length)
        return np.exp(2j * np.pi * np.outer(n, n) / length) @ x
    kind, plan_first, plan_second = plan
    f = len_of(plan_first)
    s = len_of(plan_second)
    if kind == "pfa":
        # Input k = (S kf + F ks) mod P, output n = nf mod F and ns mod S by the CRT
        k_index = (s * np.arange(f)[:, None] + f * np.arange(s)[None, :]) % length
        grid = x[k_index]
        grid = np.stack([idft_by_plan(grid[:, j], plan_first) for j in range(s)], axis=1)
        grid = np.stack([idft_by_plan(grid[i, :], plan_second) for i in range(f)], axis=0)
        n_index = (s * pow(s, -1, f) * np.arange(f)[:, None] + f * pow(f, -1, s) * np.arange(s)[None, :]) % length
        result = np.empty(length, dtype=complex)
        result[n_index] = grid
        return result
    # Input k = ks + S kf, output n = F ns + nf, twiddle exp(+2 pi i nf ks / P) between the parts
    grid = x.reshape(f, s)
    grid = np.stack([idft_by_plan(grid[:, j], plan_first) for j in range(s)], axis=1)
    grid = grid * np.exp(2j * np.pi * np.outer(np.arange(f), np.arange(s)) / length)
    grid = np.stack([idft_by_plan(grid[i, :], plan_second) for i in range(f)], axis=0)
    return grid.T.reshape(length)


def len_of(plan):
    return plan if isinstance(plan, int) else len_of(plan[1]) * len_of(plan[2])


def two_pass_idft(x, first, second):
    """Pass 1 over k2 (stride M1) with twiddles W_M^(-n2 k1), pass 2 over k1; n = M2*n1 + n2."""
    m1 = len_of(second)
    m2 = len_of(first) if first is not None else 1
    grid = x.reshape(m2, m1)
    if first is not None:
        grid = np.stack([idft_by_plan(grid[:, k1], first) for k1 in range(m1)], axis=1)
        grid = grid * np.exp(2j * np.pi * np.outer(np.arange(m2), np.arange(m1)) / (m1 * m2))
    out = np.stack([idft_by_plan(grid[n2, :], second) for n2 in range(m2)], axis=0)
    return out.T.reshape(m1 * m2)


# Panels and passes

class Pass:
    """One pass of one symbol: its plan, panels and the cycles each panel takes."""

    def __init__(self, number, plan, vectors, length, m1, m2, llr_bytes, latency):
        self.number = number
        self.plan = plan
        self.length = length
        self.vectors = vectors
        self.blocks = plan_blocks(plan)
        self.steps = stage_cycles(plan, length)
        if number == 1:
            self.steps.append(math.ceil(length / LANES))
        self.vector_cycles = sum(self.steps)
        self.panels = []
        for first in range(0, vectors, PANEL_WIDTH):
            count = min(PANEL_WIDTH, vectors - first)
            self.panels.append(self.panel(count, m1, m2, llr_bytes, latency))

    def panel(self, count, m1, m2, llr_bytes, latency):
        array = count * self.vector_cycles
        loops = [STAGE_LOOP] * len(leaves(self.plan)) + [TWIDDLE_LOOP] * (len(self.steps) - len(leaves(self.plan)))
        bubbles = 0
        for first in range(0, count, GROUP_VECTORS[self.number]):
            group = min(GROUP_VECTORS[self.number], count - first)
            bubbles += sum(max(0, loop - group * cycles) for loop, cycles in zip(loops, self.steps))
        column_groups = math.ceil(m1 / PANEL_WIDTH)
        if self.number == 1:
            read_beats = m2
            read_bursts = math.ceil(m2 / READ_BURST_BEATS)
            write_beats = m2
            write_bursts = math.ceil(m2 / WRITE_BURST_BEATS)
            demap = 0
            writer = write_bursts * WRITER_CYCLES_PER_RUN + write_beats
        else:
            read_beats = count * column_groups
            read_bursts = column_groups * math.ceil(count / READ_BURST_BEATS)
            samples = count * m1
            demap = math.ceil(samples / DEMAP_SAMPLES_PER_CYCLE)
            if count == m2:
                run_bytes = samples * llr_bytes
                write_bursts = math.ceil(run_bytes / (WRITE_BURST_BEATS * BEAT_BYTES)) + 1
                write_beats = math.ceil(run_bytes / BEAT_BYTES) + 1
            else:
                run_bytes = count * llr_bytes
                write_bursts = m1
                write_beats = m1 * (math.ceil(run_bytes / BEAT_BYTES) + 1)
            writer = write_bursts * WRITER_CYCLES_PER_RUN + write_beats
        read_bound = max(read_beats, read_bursts * latency / READ_IDS)
        write_bound = max(writer, write_bursts * latency / WRITE_OUTSTANDING)
        compute = array + bubbles + PANEL_SWITCH
        return {
            "vectors": count,
            "array": array,
            "bubbles": bubbles,
            "compute": compute,
            "demap": demap,
            "read": read_bound,
            "write": write_bound,
            "read_beats": read_beats,
            "write_beats": write_beats,
            "write_bursts": write_bursts,
            "words": self.panel_words(count, m1, m2),
            "cycles": math.ceil(max(compute, demap, read_bound, write_bound)),
        }

    def panel_words(self, count, m1, m2):
        if self.number == 1:
            return count * math.ceil(m2 / WORD_SAMPLES)
        return count * math.ceil(m1 / WORD_SAMPLES)

    @property
    def cycles(self):
        return sum(p["cycles"] for p in self.panels)

    @property
    def array(self):
        return sum(p["array"] for p in self.panels)


class Size:
    """The chosen factorization of M = 12 N and its passes."""

    def __init__(self, n, llr_bytes=FULL_CARRIER_LLR_BYTES, latency=LATENCY_MAX):
        self.n = n
        self.m = 12 * n
        self.llr_bytes = llr_bytes
        self.latency = latency
        self.splits = [(m1, self.m // m1) for m1 in range(1, 65)
                       if self.m % m1 == 0 and self.m // m1 <= 64 and (self.m // m1 > 1 or m1 == self.m)]
        best = None
        for m1, m2 in self.splits:
            for second in self.pass_plans(m1):
                firsts = self.pass_plans(m2) if m2 > 1 else [None]
                for first in firsts:
                    passes = self.build(m1, m2, first, second)
                    if passes is None:
                        continue
                    key = (sum(p.cycles for p in passes), sum(roundings(p.plan) for p in passes),
                           sum(p.blocks for p in passes), -m1)
                    if best is None or key < best[0]:
                        best = (key, m1, m2, passes)
        _, self.m1, self.m2, self.passes = best

    @staticmethod
    def pass_plans(length):
        plans = [plan for plan in candidate_plans(length) if plan_blocks(plan) <= WEIGHT_REGISTERS]
        plans.sort(key=lambda plan: (sum(stage_cycles(plan, length)), roundings(plan)))
        # The 12 fastest plans of each length give the same table as the full search, which takes over a minute
        return plans[:12]

    def build(self, m1, m2, first, second):
        passes = []
        if first is not None:
            passes.append(Pass(1, first, m1, m2, m1, m2, self.llr_bytes, self.latency))
        passes.append(Pass(2, second, m2, m1, m1, m2, self.llr_bytes, self.latency))
        if max(panel["words"] for p in passes for panel in p.panels) > TILE_WORDS:
            return None
        return passes

    @property
    def first(self):
        return self.passes[0] if len(self.passes) == 2 else None

    @property
    def second(self):
        return self.passes[-1]

    @property
    def symbol_cycles(self):
        return sum(p.cycles for p in self.passes)

    @property
    def array_cycles(self):
        return sum(p.array for p in self.passes)

    @property
    def column_groups(self):
        return math.ceil(self.m1 / PANEL_WIDTH)

    @property
    def half_bytes_per_symbol(self):
        return self.column_groups * self.m2 * BEAT_BYTES

    def scratch_bytes(self, symbols):
        return 2 * symbols * self.half_bytes_per_symbol

    def phase1_write_pieces(self):
        """Most bursts one PRB and symbol of phase 1 writes, each inside one beat of the panel layout."""
        most = 0
        for prb in range(self.n):
            cells = set()
            for k in range(12 * prb, 12 * prb + 12):
                k1, k2 = k % self.m1, k // self.m1
                cells.add((k1 // PANEL_WIDTH, k2))
            most = max(most, len(cells))
        return most


# Phase 1 and the whole job

def phase1_prb_cycles(layers):
    apply = SUBCARRIERS * FULL_CARRIER_SYMBOLS * APPLY_WORDS_PER_RE
    beside_apply = 4 * layers + 32 + 4 * layers
    load_to_apply = load_gap(layers)
    return apply + beside_apply + load_to_apply, apply + beside_apply + 4 * layers + 4


def load_gap(layers):
    """Cycles from the first load operation to the first IQ word of the next PRB."""
    last_load = [k * layers + layers - 1 for k in range(4)]
    issue = 4 * layers
    for k in range(4):
        issue = max(issue, last_load[k] + WLOAD_LATENCY) + 1
    return issue - 1 + WSCALE_LATENCY


def fill_cycles(latency):
    control_reads = 5
    first_weights = NOISE_SETUP + 4 + 32 + 8 + LDL_LATENCY_8_LAYERS + load_gap(1)
    return control_reads * latency + latency + 2 + first_weights


def tail_cycles(latency):
    return 2 * latency + 100


def phase2_start_cycles(size, latency):
    """From the last apply word of phase 1 to the first operation of phase 2."""
    symbol_apply = SUBCARRIERS * APPLY_WORDS_PER_RE
    output_path = 30
    last_write_of_symbol0 = -(FULL_CARRIER_SYMBOLS - 1) * symbol_apply + output_path
    response = max(0, last_write_of_symbol0 + latency)
    first_panel_beats = size.m2 if size.first else size.column_groups
    return response + latency + first_panel_beats + PANEL_SWITCH


def pass_switch_cycles(size):
    if size.first is None:
        return 0
    return size.second.blocks * BLOCK_LOAD_CYCLES + PANEL_SWITCH


def job(prbs=FULL_CARRIER_PRBS, symbols=FULL_CARRIER_SYMBOLS, llr_bytes=FULL_CARRIER_LLR_BYTES, latency=LATENCY_MAX):
    size = Size(prbs, llr_bytes, latency)
    prb_cycles, prb_ops = phase1_prb_cycles(1)
    lines = [
        ("doorbell to the first apply (descriptor, tables, first channel and IQ, weights of PRB 0)",
         fill_cycles(latency), 0),
        (f"phase 1, {prbs} PRBs at {prb_cycles} cycles", prbs * prb_cycles, prbs * prb_ops),
        ("last phase-1 write response and first scratch read", phase2_start_cycles(size, latency),
         (size.first.blocks if size.first else size.second.blocks) * BLOCK_LOAD_CYCLES),
    ]
    if size.first:
        lines.append((f"pass 1, {symbols} symbols", symbols * size.first.cycles,
                      symbols * size.first.array))
        lines.append(("weights of pass 2", pass_switch_cycles(size), size.second.blocks * BLOCK_LOAD_CYCLES))
    lines.append((f"pass 2 and demap, {symbols} symbols", symbols * size.second.cycles, symbols * size.second.array))
    lines.append(("last LLR write to the interrupt", tail_cycles(latency), 0))
    total = sum(line[1] for line in lines)
    busy = sum(line[2] for line in lines)
    return size, lines, total, busy


# Reports

def factor_table(sizes):
    rows = []
    for size in sizes:
        first = size.first
        rows.append([
            str(size.n), str(size.m), str(size.m1), str(size.m2),
            plan_text(first.plan) if first else "none",
            plan_text(size.second.plan),
            str(sum(twiddle_steps(p.plan) for p in size.passes) + (1 if first else 0)),
            str(size.array_cycles), str(size.symbol_cycles),
            f"{size.symbol_cycles / size.m:.2f}",
        ])
    header = ["N", "M", "M1", "M2", "pass 1 (M2 points)", "pass 2 (M1 points)", "twiddle steps",
              "array cycles", "cycles", "per sample"]
    return rst_table(header, rows)


def geometry_table(sizes, symbols=FULL_CARRIER_SYMBOLS):
    rows = []
    for size in sizes:
        first = size.first
        rows.append([
            str(size.n), f"{size.m1} x {size.m2}", str(size.column_groups),
            f"{len(first.panels)} of {size.m2} beats, {max(p['words'] for p in first.panels)} words" if first
            else "none",
            f"{len(size.second.panels)} of {max(p['read_beats'] for p in size.second.panels)} beats, "
            f"{max(p['words'] for p in size.second.panels)} words",
            f"{size.half_bytes_per_symbol:,}", f"{size.scratch_bytes(symbols):,}",
        ])
    header = ["N", "M1 x M2", "column groups", "pass-1 panels", "pass-2 panels", "half, per symbol (B)",
              f"scratch, {symbols} symbols (B)"]
    return rst_table(header, rows)


def rst_table(header, rows):
    widths = [max(len(header[i]), *(len(r[i]) for r in rows)) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() for r in rows]
    lines.append(rule)
    return "\n".join(lines)


def traffic(size, symbols=FULL_CARRIER_SYMBOLS):
    """Bytes moved by each part of a TP UE's work, as (name, read, written)."""
    pass_beats = size.column_groups * size.m2 * symbols
    lines = [("phase 1 scratch", 0, size.m * SAMPLE_BYTES * symbols)]
    if size.first:
        lines.append(("pass 1", pass_beats * BEAT_BYTES, pass_beats * BEAT_BYTES))
    lines.append(("pass 2 and LLRs", pass_beats * BEAT_BYTES, size.m * size.llr_bytes * symbols))
    return lines


def report(latency):
    size, lines, total, busy = job(latency=latency)
    print(f"Full-carrier TP job, memory latency {latency} cycles")
    for text, cycles, ops in lines:
        print(f"  {cycles:>8,}  {ops:>8,}  {text}")
    print(f"  {total:>8,}  {busy:>8,}  total, array operations ({100 * busy / total:.1f}% busy)")
    print(f"  limit {JOB_LIMIT:,}, margin {JOB_LIMIT - total:,}")
    print(f"Split {size.m1} x {size.m2}, scratch {size.scratch_bytes(FULL_CARRIER_SYMBOLS):,} B, traffic:")
    for name, read, written in traffic(size):
        print(f"  {name}: {read:,} B read, {written:,} B written")
    return size, total, busy


def panel_report(size):
    for p in size.passes:
        print(f"Pass {p.number}: plan {plan_text(p.plan)}, {p.vectors} vectors of {p.length}, "
              f"{p.blocks} weight blocks, steps {p.steps} cycles per vector")
        for panel in p.panels:
            print("   " + ", ".join(f"{k} {v:.0f}" if isinstance(v, float) else f"{k} {v}"
                                    for k, v in panel.items()))


def check():
    failures = []

    def expect(condition, text):
        if not condition:
            failures.append(text)

    sizes = [Size(n) for n in allowed_sizes()]
    expect(len(sizes) == 53, f"{len(sizes)} allowed sizes, expected 53")

    rng = np.random.default_rng(2701)
    for size in sizes:
        expect(bool(size.splits), f"N={size.n}: no split with both factors at most 64")
        expect(size.m1 * size.m2 == size.m and size.m1 <= 64 and size.m2 <= 64, f"N={size.n}: bad split")
        for p in size.passes:
            expect(len_of(p.plan) == p.length, f"N={size.n} pass {p.number}: plan length")
            expect(p.blocks <= WEIGHT_REGISTERS, f"N={size.n} pass {p.number}: {p.blocks} weight blocks")
            expect(all(q <= PRODUCT_MAX for q in leaves(p.plan)), f"N={size.n}: product above {PRODUCT_MAX}")
            for panel in p.panels:
                expect(panel["words"] <= TILE_WORDS, f"N={size.n}: panel of {panel['words']} words")
                expect(panel["read_beats"] <= REORDER_BEATS, f"N={size.n}: panel read above the reorder buffer")
                expect(panel["cycles"] >= panel["array"], f"N={size.n}: panel shorter than its operations")
            expect(p.array >= math.ceil(size.m / LANES) * (len(leaves(p.plan)) + twiddle_steps(p.plan)),
                   f"N={size.n} pass {p.number}: below eight samples a cycle per step")
        expect(size.phase1_write_pieces() <= 3, f"N={size.n}: a PRB write in more than three pieces")
        x = rng.standard_normal(size.m) + 1j * rng.standard_normal(size.m)
        got = two_pass_idft(x, size.first.plan if size.first else None, size.second.plan)
        want = np.fft.ifft(x) * size.m
        error = np.max(np.abs(got - want)) / np.max(np.abs(want))
        expect(error < 1e-9, f"N={size.n}: two-pass IDFT off by {error:.2e}")

    for latency in (LATENCY_MIN, (LATENCY_MIN + LATENCY_MAX) // 2, LATENCY_MAX):
        size, lines, total, busy = job(latency=latency)
        expect(total <= JOB_LIMIT, f"full-carrier job {total:,} cycles at latency {latency}, limit {JOB_LIMIT:,}")
        expect(busy <= total, "more array operations than cycles")
        expect(size.n == FULL_CARRIER_PRBS and size.m == 3240, "full-carrier size")

    slowest = max(allowed_sizes(), key=lambda n: job(prbs=n)[2])
    print(f"slowest 12-symbol job over all sizes: N={slowest}, {job(prbs=slowest)[2]:,} cycles")
    worst = max(sizes, key=lambda size: size.symbol_cycles)
    print(f"most cycles a symbol: N={worst.n}, {worst.symbol_cycles:,}")

    full = Size(FULL_CARRIER_PRBS)
    expect(full.m1 * full.m2 == 3240, "full-carrier split")
    ones = 12 * FULL_CARRIER_PRBS * 4 * FULL_CARRIER_SYMBOLS
    expect(full.scratch_bytes(FULL_CARRIER_SYMBOLS) // 2 >= ones, "scratch half smaller than phase 1's samples")
    expect(SRAM_BYTES_UPLINK + IDFT_SRAM_BYTES <= SRAM_LIMIT,
           f"uplink SRAM {SRAM_BYTES_UPLINK + IDFT_SRAM_BYTES} B above {SRAM_LIMIT} B")
    expect(SRAM_BYTES_UPLINK == 29232, f"release-1.0 SRAM {SRAM_BYTES_UPLINK} B, expected 28.547 KiB")
    most = max(panel["words"] for s in sizes for p in s.passes for panel in p.panels)
    expect(most <= TILE_WORDS, f"largest panel {most} words")

    if not UNIT_DOC.is_file():
        failures.append(f"{UNIT_DOC} missing")
    elif factor_table(sizes) not in UNIT_DOC.read_text():
        failures.append(f"the size table of {UNIT_DOC.name} differs from --table")

    for text in failures:
        print("check failed: " + text)
    return not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="self-check and the 240,000-cycle target")
    parser.add_argument("--table", action="store_true", help="print the factorization of all 53 sizes")
    parser.add_argument("--panels", type=int, metavar="N", help="print the panels of size N")
    parser.add_argument("--geometry", type=int, nargs="+", metavar="N", help="print the panel geometry of sizes N")
    parser.add_argument("--latency", type=int, default=LATENCY_MAX)
    args = parser.parse_args()

    if args.table:
        print(factor_table([Size(n) for n in allowed_sizes()]))
        return 0
    if args.geometry:
        print(geometry_table([Size(n) for n in args.geometry]))
        return 0
    if args.panels:
        panel_report(Size(args.panels, latency=args.latency))
        return 0

    report(args.latency)
    if args.check:
        ok = check()
        print("TEST PASSED" if ok else "TEST FAILED")
        return 0 if ok else 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
