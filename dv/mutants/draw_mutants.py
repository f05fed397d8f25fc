#!/usr/bin/env python3
"""Draws one-line RTL faults for the units whose own tests pass and adds them to mutants.tsv."""

import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).with_name("mutants.tsv")
SEED = "sotkamo-mimo-mutants"

# Share of the faults per unit: (control lines, data lines)
SHARES = {
    "jobq": (3, 1),
    "rd_dma": (3, 1),
    "tile": (2, 1),
    "cmac": (1, 2),
    "ldl": (1, 3),
    "seq": (2, 2),
    "demap": (1, 2),
    "sinr": (1, 1),
    "wr_dma": (1, 2),
    "ssor": (2, 2),
    "prec": (2, 2),
    "idft": (2, 1),
    "idft_rd": (1, 1),
    "idft_tw": (1, 1),
    "idft_phase": (1, 1),
    "sinr_tp": (1, 1),
    "wr_dma_tp": (1, 1),
    "stat_mux": (1, 1),
}

# Test glob that runs a unit's own tests; a unit without a testbench of its own would be listed here with a
# top-level test
IDFT_SIMS = ("idft_all_sizes_*,idft_full_carrier_*,idft_two_ues_rowan,idft_cancel_alder,idft_read_error_spruce,"
             "idft_late_scalar_heron,idft_random_init_hawk")
TESTS = {
    "idft": IDFT_SIMS,
    "idft_rd": IDFT_SIMS,
    "idft_tw": "idft_tw_*",
    "idft_phase": "idft_tw_*",
    "sinr_tp": "sinr_tp_*",
    "wr_dma_tp": "wr_dma_tp_*,wr_dma_prec_tp_mixed",
    "stat_mux": "seq_stat_mux_*",
}

HEADER = [
    "# Deliberate test bugs: one-line RTL faults that the named test must catch. They are applied to a copy",
    "# of the repository by run_mutants.py and never to the design itself. Rows are added by draw_mutants.py",
    "# only; a row is removed only when it does not build or its line is gone.",
    "# Rows of class checker are written by hand: a deliberate bug in a testbench's stimulus, or in a copy of",
    "# the RTL, that a named checker assertion must catch (dv/mutants/checker_rows.tsv names the check).",
]
COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "test"]

CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "vld", "rdy", "busy", "done", "last", "first", "count", "cnt", "counter",
    "ptr", "pointer", "head", "tail", "wrap", "credit", "credits", "outstanding", "full", "empty", "enable", "en",
    "stall", "start", "req", "ack", "grant", "pending", "idle", "phase", "step", "occupancy", "free", "alloc",
    "release", "eoj", "abort", "halt", "halted", "held", "issue", "issued", "drain", "flush", "push", "pop",
    "next", "wr", "rd", "we", "re", "load", "hold", "kill", "drop", "beat", "beats", "index", "idx",
}
SKIP_START = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|localparam|parameter|typedef|"
    r"import|function|endfunction|task|endtask|genvar|package|endpackage|initial|assert|assume|cover|`|\$|\)|"
    r"\w+_t\s+\w+|\w+_t\s*\[|\w+_e\s+\w+|\w+::\w+_t\s)"
)


def strip_comment(line):
    position = line.find("//")
    return line if position < 0 else line[:position]


def depth_before(text, position):
    return text[:position].count("(") - text[:position].count(")")


def is_nonblocking(text, position):
    """A '<=' is the nonblocking assignment when it stands at paren depth 0 before any other assignment."""
    if depth_before(text, position) != 0:
        return False
    before = re.sub(r"[<>!=]=", "", text[:position])
    return "=" not in before


def matching_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def mutations(line):
    """Every (operator, new line) the fixed operator list gives for one line."""
    code = strip_comment(line)
    tail = line[len(code):]
    out = []

    def put(operator, start, end, replacement):
        out.append((operator, code[:start] + replacement + code[end:] + tail))

    for match in re.finditer(r"\b(if|while)\s*\(", code):
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            inner = code[match.end():close]
            out.append(("negate-condition", code[:match.end()] + f"!({inner})" + code[close:] + tail))
    for match in re.finditer(r"(?<![=!<>])==(?!=)", code):
        put("eq-to-ne", match.start(), match.end(), "!=")
    for match in re.finditer(r"!=(?!=)", code):
        put("ne-to-eq", match.start(), match.end(), "==")
    for match in re.finditer(r"(?<![<])<(?![<=])", code):
        put("lt-to-le", match.start(), match.end(), "<=")
    for match in re.finditer(r"(?<![<])<=", code):
        if not is_nonblocking(code, match.start()):
            put("le-to-lt", match.start(), match.end(), "<")
    for match in re.finditer(r"(?<![->=>])>(?![>=])", code):
        put("gt-to-ge", match.start(), match.end(), ">=")
    for match in re.finditer(r"(?<![>])>=", code):
        put("ge-to-gt", match.start(), match.end(), ">")
    for match in re.finditer(r"([+-])\s*1(?![\d'.])", code):
        put("one-to-zero", match.end() - 1, match.end(), "0")
    for match in re.finditer(r"&&|\|\|", code):
        put("swap-and-or", match.start(), match.end(), "||" if match.group() == "&&" else "&&")
    for match in re.finditer(r"(?<![&|~^])([&|])(?![&|=])", code):
        put("swap-and-or", match.start(), match.end(), "|" if match.group() == "&" else "&")
    for match in re.finditer(r"1'b([01])|(?<![\w'])'([01])\b", code):
        text = match.group()
        flipped = text[:-1] + ("1" if text[-1] == "0" else "0")
        put("flip-constant", match.start(), match.end(), flipped)
    operand = r"[A-Za-z_][\w.]*(\[[^\[\]]*\])?"
    for match in re.finditer(r"\s*(\+|-|&&|\|\||&|\||\^)\s*" + operand + r"(?=\s*[;),}])", code):
        if not re.fullmatch(r"[\w\])]", code[:match.start()].rstrip()[-1:]):
            continue
        put("drop-term", match.start(), match.end(), "")
    for match in re.finditer(r"(?<![!=<>])[!~](?![=^])", code):
        put("drop-negation", match.start(), match.end(), "")
    for match in re.finditer(r"(?<=[\w\]])\[(\d+)\]", code):
        value = int(match.group(1))
        put("index-off-by-one", match.start(), match.end(), f"[{value - 1 if value else 1}]")
    for match in re.finditer(r"(?<=[\w\]])\[([a-z_]\w*)\]", code):
        put("index-off-by-one", match.start(), match.end(), f"[{match.group(1)} + 1]")
    return [(operator, new) for operator, new in out if new != line]


def classify(line):
    words = set()
    for identifier in re.findall(r"[A-Za-z_]\w*", strip_comment(line)):
        words.update(part.lower() for part in identifier.split("_") if part)
    return "control" if words & CONTROL_WORDS else "data"


def committed_text(path):
    """A file as committed at HEAD, so that uncommitted edits in the work tree do not move lines."""
    relative = Path(path).resolve().relative_to(ROOT).as_posix()
    result = subprocess.run(["git", "show", f"HEAD:{relative}"], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise FileNotFoundError(f"{relative} is not committed")
    return result.stdout


def unit_files(unit):
    files = []
    listed = subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT, capture_output=True, text=True, check=True)
    for path in sorted(ROOT / name for name in listed.stdout.split() if re.fullmatch(rf"rtl/smo_{unit}\w*\.sv", name)):
        name = path.name
        if name.endswith(("_pkg.sv", "_chk.sv")):
            continue
        rest = name[len(f"smo_{unit}"):]
        if rest not in (".sv",) and not rest.startswith("_"):
            continue
        if any(name.startswith(f"smo_{other}") for other in SHARES if other != unit and other.startswith(unit)):
            continue
        if "generated" in committed_text(path).splitlines()[0].lower():
            continue
        files.append(path)
    return files


def candidates(unit):
    rows = {"control": [], "data": []}
    for path in unit_files(unit):
        in_block_comment = False
        for number, line in enumerate(committed_text(path).splitlines(), start=1):
            if in_block_comment:
                in_block_comment = "*/" not in line
                continue
            if "/*" in line:
                in_block_comment = "*/" not in line
                continue
            code = strip_comment(line).strip()
            if not code or SKIP_START.match(line):
                continue
            if mutations(line):
                rows[classify(line)].append(f"{path.relative_to(ROOT)}:{number}")
    return rows


def changed_lines(base):
    """Lines of rtl/ at HEAD that were added or rewritten since the commit base, as file:line."""
    result = subprocess.run(["git", "diff", "-U0", base, "HEAD", "--", "rtl"], cwd=ROOT, capture_output=True,
                            text=True, check=True)
    lines = set()
    file = None
    for text in result.stdout.splitlines():
        if text.startswith("+++ "):
            file = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and file:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            start, count = int(match.group(1)), int(match.group(2) or 1)
            lines.update(f"{file}:{number}" for number in range(start, start + count))
    return lines


def blamed_lines(revisions):
    """Lines of rtl/ at HEAD last written by a commit of the range revisions (such as A..B), as file:line."""
    listed = subprocess.run(["git", "rev-list", revisions], cwd=ROOT, capture_output=True, text=True, check=True)
    commits = set(listed.stdout.split())
    if not commits:
        sys.exit(f"{revisions}: no commit in the range")
    files = subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT, capture_output=True, text=True, check=True)
    lines = set()
    for file in files.stdout.split():
        if not file.endswith(".sv"):
            continue
        blame = subprocess.run(["git", "blame", "--porcelain", "HEAD", "--", file], cwd=ROOT, capture_output=True,
                               text=True, check=True)
        for text in blame.stdout.splitlines():
            match = re.fullmatch(r"([0-9a-f]{40}) \d+ (\d+)(?: (\d+))?", text)
            if match and match.group(1) in commits:
                start, count = int(match.group(2)), int(match.group(3) or 1)
                lines.update(f"{file}:{number}" for number in range(start, start + count))
    return lines


def shuf(items, count, source):
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(items) + "\n")
        listing.flush()
        command = f"shuf -n {count} --random-source=<(yes {source}) {listing.name}"
        result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#") or not line.strip() or line.startswith("id\t"):
                continue
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def drawn_units():
    units = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith("# drawn units:"):
                units = line.split(":", 1)[1].split()
    return units


def unit_tests_pass(unit):
    pattern = TESTS.get(unit, f"{unit}_*")
    result = subprocess.run(["make", "--no-print-directory", "test", f"T={pattern}"], cwd=ROOT,
                            capture_output=True, text=True)
    lines = result.stdout.splitlines()
    print("\n".join(lines[-3:]))
    ran = any(re.match(r"^\s*[1-9]\d* passed, 0 failed\s*$", line) for line in lines)
    return result.returncode == 0 and ran


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="units to draw, each once")
    parser.add_argument("--dry-run", action="store_true", help="print the draw, leave the table unchanged")
    parser.add_argument("--round", type=int, default=1,
                        help="draw a unit's share again after its RTL changed; round 2 and on skip drawn lines")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or rewritten since COMMIT")
    parser.add_argument("--changed-in", metavar="RANGE",
                        help="draw only from lines at HEAD last written by a commit of RANGE (such as A..B)")
    parser.add_argument("--list", action="store_true",
                        help="print each unit's candidate lines, after the filters, and draw nothing")
    parser.add_argument("--share", metavar="C+D", help="control and data faults of this draw, instead of the unit's share")
    parser.add_argument("--tests", metavar="GLOBS", help="tests named in the drawn rows, instead of the unit's glob")
    args = parser.parse_args()
    share = None
    if args.share:
        match = re.fullmatch(r"(\d+)\+(\d+)", args.share)
        if not match:
            sys.exit("--share takes control+data, for example 1+1")
        share = (int(match.group(1)), int(match.group(2)))
    if args.changed_since and args.changed_in:
        sys.exit("give --changed-since or --changed-in, not both")
    changed = None
    if args.changed_since:
        changed = changed_lines(args.changed_since)
    elif args.changed_in:
        changed = blamed_lines(args.changed_in)

    rows = read_table()
    done = drawn_units()
    next_id = 1 + max((int(r["id"][1:]) for r in rows), default=0)
    added = []
    for unit in args.units:
        if unit not in SHARES:
            sys.exit(f"unknown unit {unit}; units are {' '.join(SHARES)}")
        # A later round is named unit@round in the table header and seeds its own draw
        name = unit if args.round == 1 else f"{unit}@{args.round}"
        suffix = "" if args.round == 1 else f"-round{args.round}"
        pool = candidates(unit)
        drawn_lines = {f"{r['file']}:{r['line']}" for r in rows}
        for klass in pool:
            if args.round > 1:
                pool[klass] = [line for line in pool[klass] if line not in drawn_lines]
            if changed is not None:
                pool[klass] = [line for line in pool[klass] if line in changed]
        if args.list:
            for klass, lines in pool.items():
                for pick in lines:
                    file, number = pick.rsplit(":", 1)
                    text = committed_text(ROOT / file).splitlines()[int(number) - 1].strip()
                    print(f"{unit:8} {klass:8} {pick:28} {text}")
            continue
        if name in done:
            print(f"{name}: already drawn, left as it is")
            continue
        if args.round > 1 and unit not in done:
            sys.exit(f"{unit}: not drawn yet, so it has no later round")
        if not args.dry_run and not unit_tests_pass(unit):
            sys.exit(f"{unit}: its own tests do not pass, so it is not drawn")
        for klass, count in zip(("control", "data"), share or SHARES[unit]):
            if len(pool[klass]) < count and changed is not None:
                print(f"{unit}: only {len(pool[klass])} changed {klass} lines for {count} faults, all are drawn")
                count = len(pool[klass])
            elif len(pool[klass]) < count:
                sys.exit(f"{unit}: only {len(pool[klass])} {klass} lines for {count} faults")
            for pick in shuf(pool[klass], count, f"{SEED}-{unit}-{klass}{suffix}"):
                file, number = pick.rsplit(":", 1)
                line = committed_text(ROOT / file).splitlines()[int(number) - 1]
                choices = mutations(line)
                index = int(shuf([str(i) for i in range(len(choices))], 1, f"{SEED}-{pick}")[0])
                operator, new = choices[index]
                added.append({
                    "id": f"m{next_id:02d}", "unit": unit, "file": file, "line": number,
                    "old": line.strip(), "new": new.strip(), "class": klass,
                    "test": args.tests or TESTS.get(unit, f"{unit}_*"), "operator": operator,
                })
                next_id += 1
        done.append(name)

    if args.list:
        return
    if args.dry_run:
        for row in added:
            print(f"{row['id']} {row['file']}:{row['line']} {row['class']} {row['operator']}\n    {row['old']}\n    {row['new']}")
        return

    with open(TABLE, "w") as f:
        f.write("\n".join(HEADER) + "\n")
        f.write(f"# drawn units: {' '.join(done)}\n")
        f.write(f"# seed {SEED}; shares per unit (control, data): "
                + ", ".join(f"{u} {c}+{d}" for u, (c, d) in SHARES.items()) + "\n")
        f.write("\t".join(COLUMNS) + "\n")
        for row in rows + added:
            f.write("\t".join(row[c].replace("\t", " ") for c in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['unit']:7} {row['class']:8} {row['operator']:17} {row['file']}:{row['line']}")
    print(f"{len(added)} rows added, {len(rows) + len(added)} in the table")


if __name__ == "__main__":
    main()
