#!/usr/bin/env python3
"""Write rtl/smo_idft_plans_pkg.sv, the constant table of the IDFT plans of the 53 sizes, or check it (--check)."""
import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "gen"))

from tp_model import (SIZES, SUBCARRIERS, UNIT_START, Leaf, idft, leaf_coefficients, leaf_guard,  # noqa: E402
                      parse_plan, rotation_constant, twiddle)
from ssor_fixed import shift_round  # noqa: E402

LEAVES = (2, 3, 4, 5, 6, 8, 9, 12, 15, 16)
MAX_STEPS = 5
LANES = 8


def flatten(plan, vectors):
    """Steps of a plan over vectors of storage positions, in place, and the output positions of each vector."""
    if isinstance(plan, Leaf):
        return [("leaf", plan.size, [p for v in vectors for p in v])], vectors
    first, second, points = plan.first.size, plan.second.size, plan.size
    columns = []
    for v in vectors:
        for ks in range(second):
            if plan.kind == "ct":
                columns.append([v[ks + second * kf] for kf in range(first)])
            else:
                columns.append([v[(second * kf + first * ks) % points] for kf in range(first)])
    steps, column_out = flatten(plan.first, columns)
    steps = list(steps)
    if plan.kind == "ct":
        order = [column_out[vi * second + ks][nf]
                 for vi in range(len(vectors)) for nf in range(first) for ks in range(second)]
        steps.append(("twiddle", first, second, order))
    rows = [[column_out[vi * second + ks][nf] for ks in range(second)]
            for vi in range(len(vectors)) for nf in range(first)]
    row_steps, row_out = flatten(plan.second, rows)
    steps += row_steps
    outputs = []
    for vi in range(len(vectors)):
        out = []
        for n in range(points):
            nf = n % first
            ns = n // first if plan.kind == "ct" else n % second
            out.append(row_out[vi * first + nf][ns])
        outputs.append(out)
    return steps, outputs


def plan_of(text):
    plan = parse_plan(text)
    steps, outputs = flatten(plan, [list(range(plan.size))])
    return plan.size, steps, outputs[0]


def registers(steps):
    """Weight register of each leaf size of a pass: a leaf above 8 points takes all four."""
    regs = {}
    for step in steps:
        if step[0] == "leaf" and step[1] not in regs:
            regs[step[1]] = 0 if step[1] > LANES else len(regs)
    assert len(regs) <= 4 and (len(regs) == 1 or max(regs) <= LANES), "pass needs more than four weight blocks"
    return regs


def weight_column(q, quarter, j):
    """Column j of a weight register: block-diagonal copies up to 8 points, a quarter of the matrix above."""
    c_re, c_im = leaf_coefficients(q)
    out = []
    for i in range(LANES):
        if q <= LANES:
            copies = LANES // q
            same = i // q == j // q and i // q < copies
            row, col = i % q, j % q
        else:
            row, col = 8 * (quarter >> 1) + i, 8 * (quarter & 1) + j
            same = row < q and col < q
        out.append((int(c_re[row, col]), int(c_im[row, col])) if same else (0, 0))
    return out


def size_rows():
    for index, prbs in enumerate(sorted(SIZES)):
        m1, m2, first, second = SIZES[prbs]
        yield index, prbs, 12 * prbs, m1, m2, first, second


# Bit-exact run of the flattened steps, for the self-check against the model

def run_steps(re, im, steps, size, points, last):
    """re, im: (blocks, vectors, points) storage. Returns the sigma change of each block, or the exact sums."""
    sigma = np.zeros(re.shape[0], np.int64)
    for number, step in enumerate(steps):
        if step[0] == "twiddle":
            first, second, order = step[1], step[2], step[3]
            split = first * second
            for index, position in enumerate(order):
                inner = index % split
                nf, ks = inner // second, inner % second
                tr, ti = twiddle(np.array([(nf * ks % split) * (size // split)]), size, UNIT_START)
                pr = re[:, :, position] * tr[0] - im[:, :, position] * ti[0]
                pi = re[:, :, position] * ti[0] + im[:, :, position] * tr[0]
                re[:, :, position] = np.clip(shift_round(pr, 15), -32768, 32767)
                im[:, :, position] = np.clip(shift_round(pi, 15), -32768, 32767)
            continue
        q, order = step[1], step[2]
        c_re, c_im = leaf_coefficients(q)
        exact = last and number == len(steps) - 1
        bits = np.array([int(np.maximum(np.abs(re[b]), np.abs(im[b])).max()).bit_length()
                         for b in range(re.shape[0])])
        shift = bits + leaf_guard(q)
        new_re, new_im = re.copy(), im.copy()
        for start in range(0, len(order), q):
            group = order[start:start + q]
            u_re = re[:, :, group] @ c_re.T - im[:, :, group] @ c_im.T
            u_im = re[:, :, group] @ c_im.T + im[:, :, group] @ c_re.T
            if not exact:
                u_re = shift_round(u_re, shift[:, None, None])
                u_im = shift_round(u_im, shift[:, None, None])
            new_re[:, :, group] = u_re
            new_im[:, :, group] = u_im
        re[:], im[:] = new_re, new_im
        sigma += 14 if exact else 14 - shift
    return sigma


def check(seed):
    rng = np.random.default_rng(seed)
    failures = 0
    for index, prbs, size, m1, m2, first, second in size_rows():
        q_re = rng.integers(-12000, 12001, size)
        q_im = rng.integers(-12000, 12001, size)
        x0, el = int(rng.integers(9949, 19898)), int(rng.integers(2, 14))
        expected = idft(q_re[None], q_im[None], prbs, x0, el)
        groups = -(-m1 // 16)
        tw_re, tw_im = twiddle(np.outer(np.arange(m1), np.arange(m2)) % size, size, x0)
        w_re = np.zeros((m1, m2), np.int64)
        w_im = np.zeros((m1, m2), np.int64)
        sigma_g = np.zeros(groups, np.int64)
        for g in range(groups):
            count = min(16, m1 - 16 * g)
            re = np.zeros((1, count, m2), np.int64)
            im = np.zeros((1, count, m2), np.int64)
            for c in range(count):
                for k2 in range(m2):
                    re[0, c, k2] = q_re[16 * g + c + m1 * k2]
                    im[0, c, k2] = q_im[16 * g + c + m1 * k2]
            out = list(range(m2))
            if first is not None:
                points, steps, out = plan_of(first)
                sigma_g[g] = run_steps(re, im, steps, size, points, False)[0]
            for c in range(count):
                for n2 in range(m2):
                    k1 = 16 * g + c
                    v_re, v_im = re[0, c, out[n2]], im[0, c, out[n2]]
                    t_re, t_im = tw_re[k1, n2], tw_im[k1, n2]
                    w_re[k1, n2] = np.clip(shift_round(np.array([v_re * t_re - v_im * t_im]), 15)[0], -32768, 32767)
                    w_im[k1, n2] = np.clip(shift_round(np.array([v_re * t_im + v_im * t_re]), 15)[0], -32768, 32767)
            sigma_g[g] += el - 15
        smin = sigma_g.min()
        points, steps, out = plan_of(second)
        x_re = np.zeros(size, np.int64)
        x_im = np.zeros(size, np.int64)
        for n2 in range(m2):
            shifts = np.array([sigma_g[k1 // 16] - smin for k1 in range(m1)])
            re = shift_round(w_re[:, n2], shifts)[None, None, :].astype(np.int64)
            im = shift_round(w_im[:, n2], shifts)[None, None, :].astype(np.int64)
            sigma = smin + run_steps(re, im, steps, size, points, True)[0]
            s = int(sigma + 13)
            for n1 in range(m1):
                for part, target in ((re, x_re), (im, x_im)):
                    acc = int(part[0, 0, out[n1]])
                    value = shift_round(np.array([acc], object), s)[0] if s >= 0 else acc << min(-s, 24)
                    target[m2 * n1 + n2] = max(-131071, min(131071, int(value)))
        good = np.array_equal(x_re, expected.x_re[0]) and np.array_equal(x_im, expected.x_im[0])
        print(f"{'ok  ' if good else 'FAIL'} N={prbs} M={size} {m1}x{m2}")
        failures += not good
    return failures


def emit():
    rows = list(size_rows())
    texts = []
    for row in rows:
        for text in row[5:]:
            if text is not None and text not in texts:
                texts.append(text)
    plans = {text: plan_of(text) for text in texts}
    leaf_code = {q: i for i, q in enumerate(LEAVES)}

    lines = [
        "// Generated by rtl/gen/gen_idft_plans.py, do not edit",
        "// IDFT plans of the 53 transform-precoding sizes: steps, storage positions and leaf weights",
        "// verilog_format: off",
        "package smo_idft_plans_pkg;",
        "",
        f"  localparam int unsigned SMO_IDFT_PLANS = {len(texts)};",
        f"  localparam int unsigned SMO_IDFT_MAX_STEPS = {MAX_STEPS};",
        "",
        "  typedef enum logic [1:0] {",
        "    SMO_IDFT_STEP_NONE    = 2'd0,",
        "    SMO_IDFT_STEP_LEAF    = 2'd1,",
        "    SMO_IDFT_STEP_TWIDDLE = 2'd2",
        "  } smo_idft_step_e;",
        "",
        "  // One step of a pass. A leaf step runs products of q points, copies at a time, from weight register",
        "  // reg (all four above 8 points). A twiddle step walks rows of s entries, f rows to a grid, and the",
        "  // phase step of row nf is nf (jstep, d), with jstep = M / (f s) and d = jstep R_M mod 2^32.",
        "  typedef struct packed {",
        "    smo_idft_step_e kind;",
        "    logic [4:0]     q;",
        "    logic [2:0]     copies;",
        "    logic [3:0]     width;",
        "    logic [2:0]     guard;",
        "    logic [1:0]     reg_sel;",
        "    logic [6:0]     f;",
        "    logic [6:0]     s;",
        "    logic [11:0]    jstep;",
        "    logic [31:0]    d;",
        "  } smo_idft_step_t;",
        "",
        "  // A pass: its plan, its step count and the leaf code (0 for none) in each weight register",
        "  typedef struct packed {",
        "    logic [4:0]      plan;",
        "    logic [2:0]      steps;",
        "    logic [3:0][3:0] reg_leaf;",
        "  } smo_idft_pass_t;",
        "",
        "  // Pass 1 (none when m2 is 1) and pass 2 of a size",
        "  typedef struct packed {",
        "    logic           pass1_used;",
        "    smo_idft_pass_t pass1;",
        "    smo_idft_pass_t pass2;",
        "  } smo_idft_size_plan_t;",
        "",
        "  function automatic smo_idft_size_plan_t smo_idft_size_plan(input logic [5:0] index);",
        "    smo_idft_size_plan_t entry;",
        "    entry = '0;",
        "    case (index)",
    ]

    def pass_entry(text):
        points, steps, _ = plans[text]
        regs = registers(steps)
        reg_leaf = [0, 0, 0, 0]
        for q, r in regs.items():
            if q > LANES:
                reg_leaf = [leaf_code[q] + 1] * 4
            else:
                reg_leaf[r] = leaf_code[q] + 1
        packed = "".join(f"4'd{v}, " for v in reversed(reg_leaf)).rstrip(", ")
        return f"'{{5'd{texts.index(text)}, 3'd{len(steps)}, {{{packed}}}}}"

    for index, prbs, size, m1, m2, first, second in rows:
        p1 = pass_entry(first) if first is not None else "'0"
        lines.append(f"      6'd{index}: entry = '{{1'b{int(first is not None)}, {p1}, {pass_entry(second)}}};")
    lines += ["      default: entry = '0;", "    endcase", "    return entry;", "  endfunction", ""]

    lines += [
        "  // Step of a pass of a size; the twiddle's angle step depends on m",
        "  function automatic smo_idft_step_t smo_idft_step(input logic [5:0] index, input logic pass2,",
        "                                                  input logic [2:0] step);",
        "    smo_idft_step_t entry;",
        "    entry = '0;",
        "    case ({index, pass2, step})",
    ]
    for index, prbs, size, m1, m2, first, second in rows:
        r_m = rotation_constant(size)
        for pass2, text in ((0, first), (1, second)):
            if text is None:
                continue
            points, steps, _ = plans[text]
            regs = registers(steps)
            for number, step in enumerate(steps):
                key = f"{{6'd{index}, 1'b{pass2}, 3'd{number}}}"
                if step[0] == "leaf":
                    q = step[1]
                    copies = LANES // q if q <= LANES else 1
                    width = copies * q if q <= LANES else 8
                    value = (f"'{{SMO_IDFT_STEP_LEAF, 5'd{q}, 3'd{copies}, 4'd{width}, 3'd{leaf_guard(q)}, "
                             f"2'd{regs[q]}, 7'd0, 7'd0, 12'd0, 32'd0}}")
                else:
                    f, s = step[1], step[2]
                    jstep = size // (f * s)
                    d = (jstep * r_m) & 0xFFFFFFFF
                    value = (f"'{{SMO_IDFT_STEP_TWIDDLE, 5'd0, 3'd0, 4'd0, 3'd0, 2'd0, 7'd{f}, 7'd{s}, "
                             f"12'd{jstep}, 32'd{d}}}")
                lines.append(f"      {key}: entry = {value};")
    lines += ["      default: entry = '0;", "    endcase", "    return entry;", "  endfunction", ""]

    lines += [
        "  // Storage position of list entry i of a step of a plan; step = steps gives the output positions",
        "  function automatic logic [5:0] smo_idft_position(input logic [4:0] plan, input logic [2:0] step,",
        "                                                   input logic [5:0] i);",
        "    logic [5:0] position;",
        "    position = i;",
        "    case ({plan, step, i})",
    ]
    for text in texts:
        points, steps, out = plans[text]
        lists = [step[-1] for step in steps] + [out]
        for number, order in enumerate(lists):
            for i, position in enumerate(order):
                if position != i:
                    lines.append(f"      {{5'd{texts.index(text)}, 3'd{number}, 6'd{i}}}: position = 6'd{position};")
    lines += ["      default: position = i;", "    endcase", "    return position;", "  endfunction", ""]

    lines += [
        "  // List entry of the last step of a pass-2 plan whose result is output n",
        "  function automatic logic [5:0] smo_idft_output_entry(input logic [4:0] plan, input logic [5:0] n);",
        "    logic [5:0] entry;",
        "    entry = n;",
        "    case ({plan, n})",
    ]
    for text in texts:
        if text not in [row[6] for row in rows]:
            continue
        points, steps, out = plans[text]
        last = steps[-1][-1]
        for n, position in enumerate(out):
            entry = last.index(position)
            if entry != n:
                lines.append(f"      {{5'd{texts.index(text)}, 6'd{n}}}: entry = 6'd{entry};")
    lines += ["      default: entry = n;", "    endcase", "    return entry;", "  endfunction", ""]

    lines += [
        "  // Column j of a weight register for a leaf code (leaf size index plus one) and quarter",
        "  function automatic logic [7:0][31:0] smo_idft_weight_column(input logic [3:0] leaf,",
        "                                                              input logic [1:0] quarter,",
        "                                                              input logic [2:0] j);",
        "    logic [7:0][31:0] column;",
        "    column = '0;",
        "    case ({leaf, quarter, j})",
    ]
    for q in LEAVES:
        for quarter in range(4 if q > LANES else 1):
            for j in range(LANES):
                column = weight_column(q, quarter, j)
                if not any(re or im for re, im in column):
                    continue
                words = ", ".join(f"{{16'h{im & 0xFFFF:04x}, 16'h{re & 0xFFFF:04x}}}" for re, im in reversed(column))
                lines.append(f"      {{4'd{leaf_code[q] + 1}, 2'd{quarter}, 3'd{j}}}: column = {{{words}}};")
    lines += ["      default: column = '0;", "    endcase", "    return column;", "  endfunction", ""]
    lines += ["endpackage", "// verilog_format: on", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="run the flattened plans against the model")
    parser.add_argument("--verify", action="store_true", help="fail unless the output file holds what we write")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("out", nargs="?", default=str(ROOT / "rtl" / "smo_idft_plans_pkg.sv"))
    args = parser.parse_args()
    if args.check:
        failures = check(args.seed)
        print("TEST PASSED" if failures == 0 else f"TEST FAILED: {failures} sizes differ")
        return 1 if failures else 0
    text = emit()
    target = Path(args.out)
    if args.verify:
        same = target.is_file() and target.read_text() == text
        print(f"{target} is {'current' if same else 'out of date'}")
        print("TEST PASSED" if same else "TEST FAILED")
        return 0 if same else 1
    target.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
