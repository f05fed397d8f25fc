#!/usr/bin/env python3
"""Equivalence check of one make synth netlist against its RTL, run by make eq."""

import argparse
import gzip
import re
import shutil
import subprocess
import sys
from pathlib import Path

# Checker exit codes
VERDICTS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "the netlist is refused",
    4: "the job, a library or the reference is refused",
    5: "the checker could not run",
}

# Findings of the reference after which an x of the RTL may take any value
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}

# Local reset stages by top: (instance, module). The stage's flop drives the
# asynchronous clears of thousands of registers, which the checker takes for a
# control hazard, and the whole job gives no answer. The stage is cut out of the
# top as a black box on both sides, and its flop is proved on its own against
# the module.
RESET_STAGES = {"smo_ldl": ("u_rst_stage", "smo_rst_stage")}

# Pins of a reset stage module: clock, reset in and reset out
STAGE_PINS = ("clk", "rst_n", "rst_stage_n")


def read_list(path):
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#") or line.startswith("//"):
            continue
        if line.startswith("-") or line.startswith("+"):
            raise SystemExit(f"eq: {path} holds '{line}', which this script does not take")
        files.append(line)
    return files


def run(command, log):
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode


def needed_keys(hints_file):
    """Keys that the synthesis hints ask of the job, as written in their first comment lines."""
    keys = {}
    for line in hints_file.read_text(errors="replace").splitlines():
        if not line.startswith("#"):
            break
        match = re.match(r"#\s*the job needs (\w+):\s*(.+)$", line)
        if match:
            keys[match.group(1)] = Raw(match.group(2).strip())
    return keys


class Raw(str):
    """A value that goes into the job file as written."""


def yaml_value(value):
    if isinstance(value, Raw):
        return str(value)
    if isinstance(value, list):
        return "[" + ", ".join(yaml_value(item) for item in value) + "]"
    if isinstance(value, dict):
        return "{" + ", ".join(f"{key}: {yaml_value(item)}" for key, item in value.items()) + "}"
    if isinstance(value, int) or value in ("true", "false"):
        return str(value)
    return "'" + str(value).replace("'", "''") + "'"


def yaml_line(key, value):
    if key == "input_paths":
        return f"{key}:\n" + "".join(f"  - {yaml_value(item)}\n" for item in value)
    return f"{key}: {yaml_value(value)}\n"


class CutError(Exception):
    """A reset stage that cannot be cut out as RESET_STAGES says."""


BRACES = re.compile(r"[{}]")
LIBERTY_CELL = re.compile(r'cell\s*\(\s*"?([^\s")]+)"?\s*\)\s*\{')
LIBERTY_PIN = re.compile(r'(pin|bus)\s*\(\s*"?([^\s")]+)"?\s*\)\s*\{')
INVERTING = re.compile(r'function\s*:\s*"\(?\s*!\s*\w+\s*\)?"')
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+(?:\s*\[\d+\])?|[^()\s]*)\s*\)")
INSTANCE = re.compile(r"\s*(\S+)\s+(?:#\s*\((?:[^()]|\([^()]*\))*\)\s*)?"
                      r"(\\\S+|[\w$]+)\s*\((.*)\)\s*;\s*", re.S)
SIMPLE_ASSIGN = re.compile(r"\s*assign\s+(\\\S+|[\w$]+)\s*=\s*(\\\S+|[\w$]+)\s*;\s*")
LITERAL = re.compile(r"\d*'[bh]([01])")
NAME_CHARACTERS = set("abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789_$")


def block_end(text, start):
    depth = 1
    for brace in BRACES.finditer(text, start):
        depth += 1 if brace.group() == "{" else -1
        if depth == 0:
            return brace.end()
    raise CutError("a Liberty group has no end")


class Liberty:
    """Cells of some Liberty files, each read when first asked for."""

    def __init__(self, paths):
        self.texts = [Path(path).read_text(errors="replace") for path in paths]
        self.places = {}
        for number, text in enumerate(self.texts):
            for cell in LIBERTY_CELL.finditer(text):
                if cell.start() == 0 or text[cell.start() - 1] not in NAME_CHARACTERS:
                    self.places.setdefault(cell.group(1), (number, cell.end()))
        self.cells = {}

    def get(self, name):
        """Direction and function of each pin, and the clock pin, or None for a cell not known."""
        if name not in self.cells:
            self.cells[name] = self.read(name) if name in self.places else None
        return self.cells[name]

    def read(self, name):
        number, start = self.places[name]
        text = self.texts[number]
        body = text[start:block_end(text, start)]
        pins = {}
        for pin in LIBERTY_PIN.finditer(body):
            if pin.start() > 0 and body[pin.start() - 1] in NAME_CHARACTERS:
                continue
            pin_body = body[pin.end():block_end(body, pin.end())]
            direction = re.search(r'direction\s*:\s*"?(\w+)', pin_body)
            function = re.search(r'function\s*:\s*"([^"]*)"', pin_body)
            pins.setdefault(pin.group(2), (direction.group(1) if direction else "",
                                           function.group(1).strip() if function else None))
        clock = re.search(r'clocked_on\s*:\s*"\(?\s*(\w+)\s*\)?"', body)
        area = re.search(r"\barea\s*:\s*([\d.]+)", body)
        return {"pins": pins, "clock": clock.group(1) if clock else None,
                "area": float(area.group(1)) if area else float("inf")}

    def inverter(self):
        """Name, input and output of the smallest inverter of the files."""
        found = []
        for number, text in enumerate(self.texts):
            starts = sorted((start, name) for name, (place, start) in self.places.items()
                            if place == number)
            for found_at in INVERTING.finditer(text):
                owner = [name for start, name in starts if start < found_at.start()]
                cell = self.get(owner[-1]) if owner else None
                if cell is None:
                    continue
                inputs = [pin for pin, (direction, _) in cell["pins"].items()
                          if direction == "input"]
                outputs = [(pin, function) for pin, (direction, function) in cell["pins"].items()
                           if direction == "output"]
                if (len(inputs) == 1 and len(outputs) == 1 and outputs[0][1] and re.fullmatch(
                        r"\(?\s*!\s*" + re.escape(inputs[0]) + r"\s*\)?", outputs[0][1])):
                    found.append((cell["area"], owner[-1], inputs[0], outputs[0][0]))
        if not found:
            raise CutError("the libraries hold no inverter")
        return min(found)[1:]


def tie_value(cell):
    """0 or 1 for a cell whose only pins are constant outputs, else None."""
    values = {function for direction, function in cell["pins"].values()}
    directions = {direction for direction, function in cell["pins"].values()}
    if directions == {"output"} and len(values) == 1 and values <= {"0", "1"}:
        return values.pop()
    return None


def spelled(net):
    """A net as written on a pin, where an escaped name needs a blank behind it."""
    return net + " " if net.startswith("\\") else net


def statement_at(text, position):
    start = text.rfind(";", 0, position) + 1
    end = text.find(";", position) + 1
    return start, end


def parse_instance(statement):
    """Cell, name and pins of an instance, or None for another statement."""
    match = INSTANCE.fullmatch(statement)
    if not match or match.group(1) in ("assign", "wire", "input", "output", "inout", "module"):
        return None
    return match.group(1), match.group(2).strip(), dict(PIN.findall(match.group(3)))


def places(text, word):
    position = text.find(word)
    while position >= 0:
        yield position
        position = text.find(word, position + 1)


def standalone(text, position, name):
    """Whether name at position is a whole name, not part of a longer one."""
    before = text[position - 1:position]
    after = text[position + len(name):position + len(name) + 1]
    return before not in NAME_CHARACTERS and (
        after.isspace() or after not in NAME_CHARACTERS | {".", "["})


def connections(text, net):
    """Spans of the statements that have net on a pin."""
    spans = []
    for position in places(text, net):
        before = text[max(0, position - 200):position].rstrip()[-1:]
        after = text[position + len(net):position + len(net) + 200].lstrip()[:1]
        if before == "(" and after == ")":
            spans.append(statement_at(text, position))
    return spans


def find_instances(text, name):
    """Spans of the instances named name, plain or escaped."""
    spans = []
    for position in places(text, name):
        end = position + len(name)
        if end < len(text) and not text[end].isspace():
            continue
        start, finish = statement_at(text, position)
        parsed = parse_instance(text[start:finish])
        if parsed and parsed[1].lstrip("\\") == name:
            spans.append((start, finish))
    return spans


def top_module_end(text, top):
    start = re.search(r"(?m)^\s*module\s+" + re.escape(top) + r"\b", text)
    if not start:
        raise CutError(f"the netlist holds no module {top}")
    end = re.compile(r"(?m)^\s*endmodule\b").search(text, start.end())
    if not end:
        raise CutError(f"module {top} of the netlist has no end")
    return end.start()


def stage_register(ladder, instance):
    """Register, flip-flop, pin and inversion of the one register of a stage, from ladder.txt."""
    rows = [line.split("\t") for line in ladder.splitlines()
            if line and not line.startswith("#") and not line.startswith("stage\t")]
    ours = [row for row in rows if row[0].startswith(instance + ".")]
    if not ours:
        raise CutError(f"the synthesis ladder names no register of {instance}")
    if len(ours) > 1:
        raise CutError(f"{instance} holds {len(ours)} registers, where one flip-flop is cut")
    register, fate, flop, pin, polarity = ours[0][:5]
    if fate != "kept":
        raise CutError(f"{register} is {fate} in the netlist")
    sharing = [row[0] for row in rows if row is not ours[0] and len(row) > 2 and row[2] == flop]
    if sharing:
        raise CutError(f"{sharing[0]} is merged into the stage's flip-flop {flop}")
    return register, flop, pin, polarity == "inverted"


def constant_driver(text, net, cells):
    """The statement of the tie cell on net, or None where net is a literal."""
    if LITERAL.fullmatch(net):
        return None
    for position in places(text, "assign"):
        start, end = statement_at(text, position)
        assigned = SIMPLE_ASSIGN.fullmatch(text[start:end])
        if assigned and assigned.group(1) == net:
            raise CutError(f"net {net} is assigned {assigned.group(2)}, not tied")
    for start, end in connections(text, net):
        parsed = parse_instance(text[start:end])
        library = cells.get(parsed[0]) if parsed else None
        if library is None:
            continue
        cell, name, pins = parsed
        for pin, pin_net in pins.items():
            if pin_net == net and library["pins"].get(pin, ("", None))[0] == "output":
                if tie_value(library) is None:
                    raise CutError(f"net {net} is driven by {cell} {name}, not by a tie cell")
                return text[start:end].strip()
    raise CutError(f"net {net} has no driver among the cells")


def cut_netlist(text, top, instance, module, flop_name, pin, inverted, cells):
    """The netlist with the box in place of the stage's flip-flop, and the flip-flop alone
    as a netlist of the stage module."""
    found = find_instances(text, flop_name)
    if len(found) != 1:
        raise CutError(f"the netlist holds {len(found)} instances named {flop_name}")
    start, end = found[0]
    cell, _, pins = parse_instance(text[start:end])
    library = cells.get(cell)
    if library is None or library["clock"] is None:
        raise CutError(f"{flop_name} is a {cell}, which the libraries give no clock")
    outputs = {name for name, net in pins.items()
               if net and library["pins"].get(name, ("", None))[0] == "output"}
    if outputs != {pin}:
        raise CutError(f"{flop_name} drives {sorted(outputs)}, where the ladder names {pin} alone")
    clock = library["clock"]
    inputs = {name: net for name, net in pins.items()
              if library["pins"].get(name, ("", None))[0] == "input" and name != clock}
    ties = {}
    resets = []
    for name, net in inputs.items():
        try:
            ties[name] = constant_driver(text, net, cells)
        except CutError:
            resets.append(name)
    if len(resets) != 1:
        raise CutError(f"{flop_name} has {len(resets)} pins that are neither clock nor tied "
                       f"({', '.join(resets)}), where the stage has one reset")
    reset = resets[0]
    new_net = f"{instance}.{STAGE_PINS[2]}"
    for taken in (instance, new_net, f"{instance}.inverter"):
        if any(text[position + len(taken):position + len(taken) + 1] in (" ", "\n", "(", ";")
               for position in places(text, taken)):
            raise CutError(f"the netlist already uses the name {taken}")

    # Box in the top, behind an inverter where the flip-flop stores the complement
    inverter_cell, inverter_in, inverter_out = cells.inverter()
    box_out = f"\\{new_net} " if inverted else spelled(pins[pin])
    added = []
    if inverted:
        added.append(f"  wire {box_out};\n")
        added.append(f"  {inverter_cell} \\{instance}.inverter  (.{inverter_in}({box_out}), "
                     f".{inverter_out}({spelled(pins[pin])}));\n")
    added.append(f"  {module} {instance} (.{STAGE_PINS[0]}({spelled(pins[clock])}), "
                 f".{STAGE_PINS[1]}({spelled(pins[reset])}), .{STAGE_PINS[2]}({box_out}));\n")
    cut = text[:start] + "\n" + text[end:]
    finish = top_module_end(cut, top)
    cut = cut[:finish] + "".join(added) + cut[finish:]

    # The flip-flop alone, with its tie cells
    flop_pins = dict(pins)
    flop_pins[clock] = STAGE_PINS[0]
    flop_pins[reset] = STAGE_PINS[1]
    flop_pins[pin] = "stored" if inverted else STAGE_PINS[2]
    wires = sorted({inputs[name] for name, statement in ties.items() if statement})
    lines = [f"module {module}({', '.join(STAGE_PINS)});\n",
             f"  input {STAGE_PINS[0]};\n", f"  input {STAGE_PINS[1]};\n",
             f"  output {STAGE_PINS[2]};\n"]
    lines += [f"  wire {spelled(net)};\n" for net in wires]
    if inverted:
        lines.append("  wire stored;\n")
    lines += [f"  {statement}\n" for statement in dict.fromkeys(s for s in ties.values() if s)]
    connected = ", ".join(f".{name}({spelled(net)})" for name, net in flop_pins.items() if net)
    lines.append(f"  {cell} \\{flop_name}  ({connected});\n")
    if inverted:
        lines.append(f"  {inverter_cell} inverter (.{inverter_in}(stored), "
                     f".{inverter_out}({STAGE_PINS[2]}));\n")
    lines.append("endmodule\n")
    return cut, "".join(lines)


def cut_hints(folder, register, instance, module, declaration):
    """Puts the box in place of the stage register in each netlist of a hints folder,
    and takes the register out of its ladder."""
    if instance in (folder / "hints.lec").read_text(errors="replace"):
        raise CutError(f"{folder / 'hints.lec'} names {instance}, which this script cannot cut")
    ladder = folder / "ladder.txt"
    ladder.write_text("".join(line for line in ladder.read_text().splitlines(keepends=True)
                              if not line.startswith(register + "\t")))

    # Nets that plain assigns join to the register
    netlists = sorted(folder.glob("*.v"))
    names = {register}
    grown = True
    while grown:
        grown = False
        for path in netlists:
            text = path.read_text(errors="replace")
            for name in list(names):
                for position in places(text, name):
                    start, end = statement_at(text, position)
                    assigned = SIMPLE_ASSIGN.fullmatch(text[start:end])
                    if not assigned:
                        continue
                    pair = {assigned.group(1).lstrip("\\"), assigned.group(2).lstrip("\\")}
                    if pair & names and not pair <= names:
                        names |= pair
                        grown = True

    # The box in place of the register's cell
    cut = 0
    for path in netlists:
        text = path.read_text(errors="replace")
        drivers = set()
        used = False
        for name in names:
            for position in places(text, name):
                if not standalone(text, position, name):
                    continue
                start, end = statement_at(text, position)
                parsed = parse_instance(text[start:end])
                if parsed is None:
                    used = used or text[start:end].split(None, 1)[:1] == ["assign"]
                    continue
                used = True
                if parsed[2].get("Q", "").lstrip("\\") in names:
                    drivers.add((start, end))
        if not drivers:
            if used:
                raise CutError(f"{path.name} uses {register} but holds no cell that drives it")
            continue
        if len(drivers) != 1:
            raise CutError(f"{path.name} holds {len(drivers)} cells that drive {register}")
        start, end = drivers.pop()
        statement = text[start:end]
        cell, _, pins = parse_instance(statement)
        block = re.search(r"#\s*\(((?:[^()]|\([^()]*\))*)\)", statement)
        parameters = dict(PIN.findall(block.group(1))) if block else {}
        values = [LITERAL.fullmatch(parameters.get(key, "")) for key in
                  ("ARST_POLARITY", "ARST_VALUE", "CLK_POLARITY")]
        data = LITERAL.fullmatch(pins.get("D", ""))
        plain = (cell == "\\$adff" and data and data.group(1) == "1" and all(values)
                 and [value.group(1) for value in values] == ["0", "0", "1"]
                 and {"CLK", "ARST", "Q"} <= pins.keys())
        if not plain:
            raise CutError(f"{path.name} holds {register} as '{statement.strip()[:160]}', "
                           f"which is not a plain reset stage")
        box = (f"\n  {module} {instance} (.{STAGE_PINS[0]}({spelled(pins['CLK'])}), "
               f".{STAGE_PINS[1]}({spelled(pins['ARST'])}), "
               f".{STAGE_PINS[2]}({spelled(pins['Q'])}));")
        path.write_text(text[:start] + box + text[end:] + "\n" + declaration + "\n")
        cut += 1
    if cut == 0:
        raise CutError(f"no netlist of {folder} holds {register}")
    return cut


def write_reference(command, findings, log):
    """Runs gatesyn ref; the kinds of its findings, or the reason it failed."""
    status = run(command, log)
    if status != 0:
        return None, f"the reference could not be written (exit {status}), see {log}"
    lines = findings.read_text(errors="replace").split("\n")
    kinds = {line.split()[0] for line in lines if line.strip() and not line.startswith("#")}
    if "stop" in kinds:
        return None, f"the reference stopped, see {findings}"
    return kinds, None


def check(work, job_file, job, output):
    """Writes the job, runs eqcheck and gives its exit code."""
    (work / job_file).write_text("".join(yaml_line(key, value) for key, value in job.items()))
    checker = subprocess.run(["eqcheck", "--config", job_file], cwd=work,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / output).write_text(checker.stdout)
    tail = [line for line in checker.stdout.splitlines() if line.strip()][-3:]
    for line in tail:
        print(line)
    return checker.returncode


def cut_stage(args, work, hints_folder, libs, macros, sources):
    """Cuts the reset stage of the top out of the copied netlist and hints, and gives the
    job that proves its flip-flop against the stage module."""
    instance, module = RESET_STAGES[args.top]
    inputs = work / "in"

    # The box in the reference
    reference = (inputs / "ref.v").read_text(errors="replace")
    placed = re.findall(r"(?m)^\s*" + re.escape(module) + r"\s+\\?" + re.escape(instance)
                        + r"\s*\(", reference)
    if len(placed) != 1:
        raise CutError(f"the reference holds {len(placed)} instances {module} {instance}")
    boxes = (inputs / "ref.v.boxes").read_text(errors="replace")
    declared = re.search(r"(?:\(\*\s*blackbox\s*\*\)\s*)?\bmodule\s+" + re.escape(module)
                         + r"\s*\(.*?\);(.*?)\bendmodule", boxes, re.S)
    if not declared:
        raise CutError(f"{module} is no black box of the reference")
    directions = {name: direction for direction, name in
                  re.findall(r"\b(input|output|inout)\s+([^;]*?)\s*;", declared.group(1))}
    expected = {STAGE_PINS[0]: "input", STAGE_PINS[1]: "input", STAGE_PINS[2]: "output"}
    if directions != expected:
        raise CutError(f"the box {module} has the pins {directions}, not {expected}")

    # The flip-flop out of the netlist and the hints
    register, flop, pin, inverted = stage_register(
        (hints_folder / "ladder.txt").read_text(errors="replace"), instance)
    cells = Liberty([work / lib for lib in libs])
    netlist, alone = cut_netlist((inputs / "net.v").read_text(errors="replace"), args.top,
                                 instance, module, flop, pin, inverted, cells)
    (inputs / "net.v").write_text(netlist)
    # Each netlist of the ladder is read alone, so those with the box declare it
    cut_hints(hints_folder, register, instance, module, declared.group(0))

    # The stage module as its own reference, against the flip-flop alone
    (inputs / "stage").mkdir()
    (inputs / "stage" / "net.v").write_text(alone)
    reference = [
        "gatesyn", "ref", "--top", module, "-o", str(inputs / "stage" / "ref.v"),
        "--findings", str(work / "stage_findings.txt"), "--threads", str(args.threads),
    ]
    for lib in libs:
        reference += ["--lib", str(work / lib)]
    for macro in macros:
        reference += ["--blackbox", macro]
    kinds, failure = write_reference(reference + sources, work / "stage_findings.txt",
                                     work / "stage_ref.log")
    if failure:
        raise CutError(failure)
    return {
        "input_paths": [["in/stage/ref.v", "in/stage/ref.v.boxes"],
                        ["in/stage/net.v", "in/stage/ref.v.boxes"]],
        "verilog_design1_top": module,
        "verilog_design2_top": module,
        "liberty_files": libs,
        "mode": "replace",
        "golden_x": "dont_care" if kinds & X_KINDS else "free",
        "coarse_cells": "true",
        "clock": [STAGE_PINS[0]],
        "report_json": "stage_report.json",
        "log_file": "stage_eq.log",
        "budget_wall_s": args.budget,
        "threads": args.threads,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--synth", required=True, help="folder of make synth")
    parser.add_argument("--netlist", help="netlist to check, if not that of make synth (a routed one)")
    parser.add_argument("--out", required=True, help="working folder of the check")
    parser.add_argument("--libs", required=True)
    parser.add_argument("--macros", default="")
    parser.add_argument("--params", default="")
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--mode", choices=("replace", "reset"),
                        help="replace unless the hints hold moves, which need reset")
    parser.add_argument("--reset-cycles", type=int,
                        help="clock ticks for which the reset is held, in mode reset")
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--threads", type=int, default=3)
    args = parser.parse_args()
    if args.reset_cycles is not None and args.mode != "reset":
        parser.error("--reset-cycles goes with --mode reset")
    if args.reset_cycles is not None and args.reset_cycles < 1:
        parser.error("--reset-cycles must be 1 or more")

    synth = Path(args.synth)
    netlist = Path(args.netlist) if args.netlist else synth / "netlist.v"
    stages = synth / "stages"
    hints = synth / "hints"
    for needed in (netlist, stages / "ladder.txt"):
        if not needed.exists():
            print(f"eq: {needed} is missing; run make synth (and make pnr) first", file=sys.stderr)
            return 5

    # The RTL must not be newer than the netlist
    sources = read_list(args.list)
    stale = [name for name in sources if Path(name).stat().st_mtime > netlist.stat().st_mtime]
    if stale:
        print(f"eq: {stale[0]} is newer than {netlist}; run make synth again", file=sys.stderr)
        return 5

    # The checker refuses linked paths and inputs in its own folder, so the
    # inputs go one folder below a fresh, fully resolved working folder.
    work = Path(args.out).resolve()
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copy(netlist, inputs / "net.v")
    shutil.copytree(stages, inputs / "stages")
    if hints.is_dir():
        shutil.copytree(hints, inputs / "hints")
    uses_moves = (hints / "moves").is_dir()

    # Libraries go in unpacked, beside the other inputs
    libs = []
    (inputs / "libs").mkdir()
    for lib in args.libs.split():
        source = Path(lib)
        name = source.name[:-3] if source.name.endswith(".gz") else source.name
        data = source.read_bytes()
        if data[:2] == b"\x1f\x8b":
            data = gzip.decompress(data)
        (inputs / "libs" / name).write_bytes(data)
        libs.append(f"in/libs/{name}")
    macros = args.macros.split()
    stage = RESET_STAGES.get(args.top)
    reference = [
        "gatesyn", "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
        "--findings", str(work / "findings.txt"), "--threads", str(args.threads),
    ]
    for lib in libs:
        reference += ["--lib", str(work / lib)]
    for macro in macros + ([stage[1]] if stage else []):
        reference += ["--blackbox", macro]
    sources = [str(Path(name).resolve()) for name in sources]
    kinds, failure = write_reference(
        reference + [item for param in args.params.split() for item in ("-G", param)] + sources,
        work / "findings.txt", work / "ref.log")
    if failure:
        print(f"eq: {failure}", file=sys.stderr)
        return 5

    job = {
        "input_paths": [["in/ref.v", "in/ref.v.boxes"], ["in/net.v", "in/ref.v.boxes"]],
        "verilog_design1_top": args.top,
        "verilog_design2_top": args.top,
        "liberty_files": libs,
        "mode": "replace",
        "golden_x": "dont_care" if kinds & X_KINDS else "free",
        "coarse_cells": "true",
        "clock": [args.clock],
        "hints": ["in/hints" if hints.is_dir() else "in/stages"],
        "report_json": "report.json",
        "log_file": "eq.log",
        "budget_wall_s": args.budget,
        "threads": args.threads,
    }
    if uses_moves:
        job["mode"] = "reset"
        job["reset"] = {args.reset: 0}
    hints_folder = inputs / ("hints" if hints.is_dir() else "stages")
    for key, value in needed_keys(hints_folder / "hints.lec").items():
        job[key] = value

    # A mode named on the command line wins over the hints
    if args.mode:
        job["mode"] = args.mode
    if args.mode == "reset":
        job["reset"] = {args.reset: 0}
        if args.reset_cycles is not None:
            job["reset_cycles"] = args.reset_cycles
        if "reset_cycles" not in job:
            print("eq: mode reset needs --reset-cycles", file=sys.stderr)
            return 5

    # The reset stage out of the netlist and the hints, and its flip-flop alone
    if stage:
        instance, module = stage
        try:
            stage_job = cut_stage(args, work, hints_folder, libs, macros, sources)
        except CutError as error:
            print(f"eq {args.top}: the reset stage {instance} ({module}) cannot be cut out: "
                  f"{error}", file=sys.stderr)
            return 5
        stage_status = check(work, "stage.yaml", stage_job, "stage.out")
        print(f"eq {args.top} {instance}: mode {stage_job['mode']}, exit {stage_status}, "
              f"{VERDICTS.get(stage_status, 'an unknown exit code')} (log {work / 'stage.out'})")

    status = check(work, "job.yaml", job, "eqcheck.out")
    verdict = VERDICTS.get(status, "an unknown exit code")
    held = ""
    if "reset_cycles" in job:
        cycles = str(job["reset_cycles"])
        held = f", {args.reset} held {cycles} cycle{'' if cycles == '1' else 's'}"
    print(f"eq {args.top}: mode {job['mode']}{held}, exit {status}, {verdict} "
          f"(log {work / 'eqcheck.out'})")
    if stage:
        if status == 0 and stage_status == 0:
            print(f"eq {args.top}: equivalent, with {instance} cut out and its flip-flop "
                  f"proved apart")
        else:
            failed = [f"{name} exit {code}" for name, code in
                      ((args.top, status), (instance, stage_status)) if code != 0]
            print(f"eq {args.top}: not proved ({', '.join(failed)})")
            return 1
    return 0 if status == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
