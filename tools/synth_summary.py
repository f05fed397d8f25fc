#!/usr/bin/env python3
"""Summary of one gatesyn run of tools/synth.tcl, written to summary.txt."""

import gzip
import re
import sys
from pathlib import Path

MACRO_NAME = re.compile(r"^(fakeram7|fakeregfile)_(\d+)x(\d+)$")
CONSTANT = re.compile(r"^\d+'[bodh][0-9a-fA-FxXzZ_]+$")
INSTANCE = re.compile(r"\s*\S+\s*\(")


class Missing(Exception):
    pass


def read(path):
    """Text of a report or stage, which gatesyn may have packed with gzip."""
    for candidate in (path, path.with_name(path.name + ".gz")):
        if candidate.is_file():
            data = candidate.read_bytes()
            if data[:2] == b"\x1f\x8b":
                data = gzip.decompress(data)
            return data.decode(errors="replace")
    raise Missing(f"{path} is missing")


def results(out_dir):
    text = read(out_dir / "results.txt")
    figures = {}
    for key in ("cells", "registers", "area", "worst slack"):
        match = re.search(rf"^{key} (\S+)$", text, re.MULTILINE)
        if not match:
            raise Missing(f"results.txt has no '{key}' line")
        figures[key] = match.group(1)
    return figures


def layout_estimate(out_dir):
    log = read(out_dir / "synth.log")
    match = re.search(r"\[FLOW-040\] (.*)$", log, re.MULTILINE)
    if not match:
        raise Missing("synth.log has no FLOW-040 note")
    note = match.group(1)
    met = re.search(r"is met with (-?[\d.]+) ps to spare", note)
    missed = re.search(r"is missed by (-?[\d.]+) ps", note)
    if met:
        return met.group(1)
    if missed:
        return f"-{missed.group(1)}"
    if "no path is timed" in note:
        return "none (no path is timed)"
    raise Missing(f"cannot read the slack in FLOW-040: {note}")


PORT_ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
PORT_SECTIONS = ("through endpoints", "from_inputs endpoints", "to_outputs endpoints", "through by input")


def port_paths(out_dir):
    """Endpoint lines of each section of ports.txt as (end, slack, start) tuples."""
    text = read(out_dir / "ports.txt")
    sections = {}
    current = None
    for line in text.splitlines():
        if line.startswith("## "):
            current = line[3:].strip()
            sections[current] = []
            continue
        if current not in PORT_SECTIONS or not line.strip() or line.strip() == "no path is found":
            continue
        match = PORT_ENDPOINT.match(line.strip())
        if not match:
            raise Missing(f"ports.txt: cannot read '{line.strip()}' in section '{current}'")
        sections[current].append((match.group(1), float(match.group(2)), match.group(3)))
    for name in PORT_SECTIONS:
        if name not in sections:
            raise Missing(f"ports.txt has no section '{name}'")
    return sections


def bus(name):
    return re.sub(r"\[\d+\]$", "", name)


def worst(paths):
    if not paths:
        return "none"
    end, slack, start = min(paths, key=lambda path: path[1])
    return f"{slack:.1f} ps ({start} to {end})"


def macros(out_dir):
    """Count macro instances of the flat cell list and their capacity in bits."""
    text = read(out_dir / "cells.txt")
    counts = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) == 3 and MACRO_NAME.match(words[2]) and words[0].isdigit():
            counts[words[2]] = counts.get(words[2], 0) + int(words[0])
    bits = 0
    for name, count in counts.items():
        match = MACRO_NAME.match(name)
        bits += count * int(match.group(2)) * int(match.group(3))
    return counts, bits


def flop_memories(out_dir):
    text = read(out_dir / "memories.txt")
    return [line for line in text.splitlines() if line.strip() and not line.startswith("#")]


def balanced(text, start):
    """Text inside the parentheses that open at text[start], and the index after them."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return text[start + 1:index], index + 1
    raise Missing("unbalanced parentheses in a stage netlist")


def named_items(text):
    """Map .NAME(value) items of a parameter or port list."""
    items = {}
    for match in re.finditer(r"\.(\w+)\s*\(", text):
        value, _ = balanced(text, match.end() - 1)
        items.setdefault(match.group(1), value.strip())
    return items


def multipliers(out_dir):
    """Word-level products with two signal operands, after word-level optimisation."""
    ladder = read(out_dir / "stages" / "ladder.txt")
    stage_file = None
    for line in ladder.splitlines():
        words = line.split("\t")
        if len(words) >= 3 and words[0] == "stage" and words[1] == "sums":
            stage_file = words[2]
    if stage_file is None:
        raise Missing("stages/ladder.txt names no 'sums' stage")
    text = read(out_dir / "stages" / stage_file)
    if not re.search(r"^\s*module\b", text, re.MULTILINE):
        raise Missing(f"stages/{stage_file} holds no module")
    shapes = {}
    for cell in re.finditer(r"\\\$mul\s*#\s*\(", text):
        parameters, after = balanced(text, cell.end() - 1)
        instance = INSTANCE.match(text, after)
        if not instance:
            raise Missing(f"cannot read a $mul cell in {stage_file}")
        connections, _ = balanced(text, instance.end() - 1)
        parameter_values = named_items(parameters)
        pins = named_items(connections)
        if "A" not in pins or "B" not in pins:
            raise Missing(f"a $mul cell in {stage_file} lacks an operand")
        if CONSTANT.match(pins["A"]) or CONSTANT.match(pins["B"]):
            continue
        widths = []
        for key in ("A_WIDTH", "B_WIDTH"):
            width = re.match(r"\d+'d(\d+)$", parameter_values.get(key, ""))
            widths.append(width.group(1) if width else "?")
        shape = "x".join(widths)
        shapes[shape] = shapes.get(shape, 0) + 1
    return shapes


def grouped(number):
    """A report figure with thousands separators, left alone if it is not a plain number."""
    try:
        value = float(number)
    except ValueError:
        return number
    if value.is_integer():
        return f"{int(value):,}"
    return number


def byte_halves(products):
    """16x16 products that the array builds as a 16x9 and a 16x8 product (see README.rst)."""
    return min(products.get("16x9", 0), products.get("16x8", 0))


def one_line(out_dir, figures, estimate, products, macro_bits):
    """The figures of one run on a single line, for the table of make synth-units."""
    total_products = sum(products.values())
    shapes = ", ".join(f"{count} of {shape}" for shape, count in sorted(products.items()))
    try:
        ideal = f"{float(figures['worst slack']):.0f}"
    except ValueError:
        ideal = figures["worst slack"]
    return (f"{out_dir.name:<18} layout {estimate:>7} ps  ideal {ideal:>7} ps  "
            f"cells {grouped(figures['cells']):>9}  registers {grouped(figures['registers']):>7}  "
            f"multipliers {total_products}" + (f" ({shapes})" if shapes else "")
            + f"  16x16 in halves {byte_halves(products)}"
            + f"  SRAM {macro_bits / 8192:g} KiB")


def main():
    arguments = sys.argv[1:]
    line_only = "--line" in arguments
    arguments = [word for word in arguments if word != "--line"]
    if len(arguments) != 1:
        print("usage: synth_summary.py [--line] FOLDER", file=sys.stderr)
        return 2
    out_dir = Path(arguments[0])
    lines = []
    try:
        figures = results(out_dir)
        estimate = layout_estimate(out_dir)
        macro_counts, macro_bits = macros(out_dir)
        memories = flop_memories(out_dir)
        products = multipliers(out_dir)
        ports = port_paths(out_dir)
    except Missing as problem:
        print(f"synthesis summary: {problem}", file=sys.stderr)
        return 1

    if line_only:
        print(one_line(out_dir, figures, estimate, products, macro_bits))
        return 0

    lines.append(f"top folder:           {out_dir}")
    lines.append(f"cells:                {figures['cells']}")
    lines.append(f"registers:            {figures['registers']}")
    lines.append(f"area (um2):           {figures['area']}")
    lines.append(f"worst slack (ps):     {estimate} by the layout estimate, "
                 f"{figures['worst slack']} with ideal clocks")
    total_products = sum(products.values())
    detail = ", ".join(f"{count} of {shape}" for shape, count in sorted(products.items()))
    lines.append(f"real multipliers:     {total_products}" + (f" ({detail})" if detail else ""))
    lines.append(f"16x16 in byte halves: {byte_halves(products)}")
    detail = ", ".join(f"{count} {name}" for name, count in sorted(macro_counts.items()))
    lines.append(f"SRAM macro capacity:  {macro_bits} bits ({macro_bits / 8192:g} KiB)"
                 + (f" from {detail}" if detail else ""))
    lines.append(f"flop memories:        {len(memories)}")
    for memory in memories:
        lines.append(f"  {memory}")
    into_cells = [path for path in ports["from_inputs endpoints"] if "/" in path[0]]
    lines.append(f"from inputs:          {worst(ports['from_inputs endpoints'])}")
    lines.append(f"  into registers:     {worst(into_cells)}")
    from_cells = [path for path in ports["to_outputs endpoints"] if "/" in path[2]]
    lines.append(f"to outputs:           {worst(ports['to_outputs endpoints'])}")
    lines.append(f"  from registers:     {worst(from_cells)}")
    lines.append(f"input to output:      {worst(ports['through endpoints'])}")
    for end, slack, start in sorted(ports["through by input"], key=lambda path: bus(path[2])):
        lines.append(f"  {bus(start)} to {bus(end)}: {slack:.1f} ps")
    text = "\n".join(lines) + "\n"
    (out_dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
