#!/usr/bin/env python3
"""Compare the register table of doc/interface.rst with sw/include/smo_regs.h and the RTL's register constants."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "include" / "smo_regs.h"
RTL_PKG = ROOT / "rtl" / "smo_pkg.sv"
JOBQ_PKG = ROOT / "rtl" / "smo_jobq_pkg.sv"

ROW = re.compile(
    r"^   \* - (0x[0-9A-F]{3})\n"
    r"     - (\w+)\n"
    r"     - (RO|RW|WO)\n"
    r"     - (.+)\n"
    r"     - (.+(?:\n       .+)*)",
    re.MULTILINE,
)

# Header macros that name a field, and the doc register and field text each must match
HEADER_FIELDS = {
    "SMO_BUILD_PRECODER": ("BUILD", "PRECODER"),
    "SMO_BUILD_MINOR": ("BUILD", "RELEASE_MINOR"),
    "SMO_BUILD_MAJOR": ("BUILD", "RELEASE_MAJOR"),
    "SMO_BUILD_PATCH": ("BUILD", "RELEASE_PATCH"),
    "SMO_CTRL_ENABLE": ("CTRL", "ENABLE"),
    "SMO_STATUS_IDLE": ("STATUS", "IDLE"),
    "SMO_STATUS_HALTED": ("STATUS", "HALTED"),
    "SMO_STATUS_JOBS_MASK": ("STATUS", "number of jobs held"),
    "SMO_RING_INDEX_MASK": ("DESC_TAIL", "tail index"),
    "SMO_RING_WRAP": ("DESC_TAIL", "wrap"),
    "SMO_IRQ_DONE": ("IRQ_STATUS", "DONE"),
    "SMO_IRQ_JOB_ERROR": ("IRQ_STATUS", "JOB_ERROR"),
    "SMO_IRQ_RING_ERROR": ("IRQ_STATUS", "RING_ERROR"),
    "SMO_IRQ_FATAL": ("IRQ_STATUS", "FATAL"),
    "SMO_ERR_LOG_STATUS": ("ERR_LOG", "status"),
    "SMO_ERR_LOG_DETAIL": ("ERR_LOG", "detail"),
    "SMO_ERR_LOG_INDEX": ("ERR_LOG", "descriptor index"),
    "SMO_ERR_LOG_VALID": ("ERR_LOG", "valid"),
    "SMO_PERF_CLEAR": ("PERF_CTRL", "bit 0"),
}
EXTRACTORS = {"SMO_BUILD_MINOR", "SMO_BUILD_MAJOR", "SMO_BUILD_PATCH", "SMO_ERR_LOG_STATUS", "SMO_ERR_LOG_DETAIL", "SMO_ERR_LOG_INDEX"}

# The ring pointer registers share one layout
POINTER_REGS = ("DESC_TAIL", "DESC_HEAD", "CPL_TAIL", "CPL_HEAD")

errors = []


def fail(message):
    errors.append(message)
    print(f"ERROR: {message}")


def hex_or_none(value):
    return "none" if value is None else f"0x{value:X}"


def bits_of(high, low=None):
    low = high if low is None else low
    return sum(1 << b for b in range(int(low), int(high) + 1))


def spec_registers():
    text = SPEC.read_text()
    start = text.index("\nRegisters\n---------\n")
    end = text.index("\nRings\n~~~~~\n", start)
    section = text[start:end]
    rows = {}
    for match in ROW.finditer(section):
        offset, name, access, reset, fields = match.groups()
        rows[name] = {"offset": int(offset, 16), "access": access, "reset": reset,
                      "fields": " ".join(fields.split())}
    listed = section.count("   * - 0x")
    if not rows or len(rows) != listed:
        fail(f"parsed {len(rows)} of the {listed} rows of the register table in {SPEC.relative_to(ROOT)}")
    return rows, section


def spec_field(rows, register, field):
    """Bit mask of one field, read from the Fields column of the register table."""
    text = rows[register]["fields"]
    if register == "PERF_CTRL":
        found = re.search(r"bit (\d+) clears", text)
        return bits_of(found.group(1)) if found else None
    if register == "ERR_LOG":
        found = re.search(r"(?:bits |, |)(\d+)(?::(\d+))? " + re.escape(field) + r"\b", text)
        if field == "valid":
            found = re.search(r"bit (\d+)() valid", text)
        if not found:
            return None
        return bits_of(found.group(1), found.group(2) or None)
    found = re.search(r"bits? (\d+)(?::(\d+))?:? " + re.escape(field) + r"\b", text)
    if not found:
        return None
    return bits_of(found.group(1), found.group(2) or None)


def header_values(build_dir):
    """Evaluate the header's offsets and field macros with the C compiler."""
    text = HEADER.read_text()
    offsets = re.findall(r"#define (SMO_REG_\w+)\s", text)
    lines = ['#include <stdio.h>', '#include "smo_regs.h"', "int main(void)", "{"]
    for name in offsets:
        lines.append(f'    printf("{name} %lu\\n", (unsigned long)({name}));')
    lines.append('    printf("SMO_ID_VALUE %lu\\n", (unsigned long)SMO_ID_VALUE);')
    lines.append('    printf("SMO_RELEASE_MAJOR %lu\\n", (unsigned long)SMO_RELEASE_MAJOR);')
    lines.append('    printf("SMO_RELEASE_MINOR %lu\\n", (unsigned long)SMO_RELEASE_MINOR);')
    lines.append('    printf("SMO_RELEASE_PATCH %lu\\n", (unsigned long)SMO_RELEASE_PATCH);')
    lines.append('    printf("SMO_RING_LOG2_MAX %lu\\n", (unsigned long)SMO_RING_LOG2_MAX);')
    for name in ("SMO_CPL_INDEX_MASK", "SMO_CPL_INDEX_WRAP"):
        lines.append(f'    printf("{name} %lu\\n", (unsigned long)({name}));')
    for name in HEADER_FIELDS:
        if name in EXTRACTORS:
            # A field's bits are those whose single-bit value the macro does not drop
            lines.append(f"    {{ unsigned long mask = 0; for (int b = 0; b < 32; b++) "
                         f"if ({name}(1ul << b) != 0) mask |= 1ul << b; "
                         f'printf("{name} %lu\\n", mask); }}')
        else:
            lines.append(f'    printf("{name} %lu\\n", (unsigned long)({name}));')
    lines += ["    return 0;", "}"]
    build_dir.mkdir(parents=True, exist_ok=True)
    source = build_dir / "header_values.c"
    program = build_dir / "header_values"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run(["cc", "-std=c11", "-Wall", "-Werror", f"-I{HEADER.parent}", str(source), "-o", str(program)],
                   check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    values = {}
    for line in output.splitlines():
        name, value = line.split()
        values[name] = int(value)
    return values


def rtl_values():
    text = RTL_PKG.read_text()
    values = {}
    offset = r"localparam logic \[SMO_AXIL_ADDR_W-1:0\] (SMO_REG_\w+) = 12'h([0-9A-Fa-f]+);"
    for name, value in re.findall(offset, text):
        values[name] = int(value, 16)
    found = re.search(r"localparam logic \[31:0\] SMO_ID_VALUE = 32'h([0-9A-Fa-f_]+);", text)
    values["SMO_ID_VALUE"] = int(found.group(1).replace("_", ""), 16) if found else None
    for name, value in re.findall(r"localparam int unsigned (SMO_IRQ_(?:DONE|JOB_ERROR|RING_ERROR|FATAL)) = (\d+);",
                                  text):
        values[name] = 1 << int(value)
    jobq = JOBQ_PKG.read_text()
    for part in ("MAJOR", "MINOR", "PATCH"):
        found = re.search(rf"localparam logic \[7:0\] JOBQ_RELEASE_{part} = 8'd(\d+);", jobq)
        values[f"RELEASE_{part}"] = int(found.group(1)) if found else None
    return values


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "jobq_reg_map")
    args = parser.parse_args()

    rows, section = spec_registers()
    header = header_values(args.build)
    rtl = rtl_values()

    # Offsets: every register of the table in the header and the RTL, and nothing more
    for name, row in rows.items():
        macro = f"SMO_REG_{name}"
        if header.get(macro) != row["offset"]:
            fail(f"{name}: the table gives 0x{row['offset']:03X}, the header {hex_or_none(header.get(macro))}")
        if rtl.get(macro) != row["offset"]:
            fail(f"{name}: the table gives 0x{row['offset']:03X}, smo_pkg {hex_or_none(rtl.get(macro))}")
    for source, values in (("the header", header), ("smo_pkg", rtl)):
        extra = {k for k in values if k.startswith("SMO_REG_")} - {f"SMO_REG_{name}" for name in rows}
        if extra:
            fail(f"{source} has registers the table lacks: {', '.join(sorted(extra))}")

    # ID and the release in BUILD
    spec_id = int(rows["ID"]["reset"], 16)
    for source, value in (("header", header.get("SMO_ID_VALUE")), ("smo_pkg", rtl.get("SMO_ID_VALUE"))):
        if value != spec_id:
            fail(f"ID: the table gives 0x{spec_id:08X}, the {source} {hex_or_none(value)}")
    release = re.search(r"RELEASE_MAJOR,\s+RELEASE_MINOR\s+and\s+RELEASE_PATCH,\s+which\s+read\s+(\d+),\s+(\d+)"
                        r"\s+and\s+(\d+)\s+for\s+release\s+(\d+)\.(\d+)\.(\d+)", section)
    builds = re.search(r"uplink build reads\s+(0x[0-9A-F]{8}) and the precoder build (0x[0-9A-F]{8})", section)
    if not release or not builds:
        fail("the release or the BUILD values of the two builds are not found before the register table")
    else:
        major, minor, patch = (int(release.group(n)) for n in (1, 2, 3))
        if (major, minor, patch) != tuple(int(release.group(n)) for n in (4, 5, 6)):
            fail(f"release: the fields read {major}, {minor} and {patch}, the release is named "
                 f"{'.'.join(release.group(4, 5, 6))}")
        for source, got in (("header", (header["SMO_RELEASE_MAJOR"], header["SMO_RELEASE_MINOR"],
                                        header["SMO_RELEASE_PATCH"])),
                            ("smo_jobq_pkg", (rtl.get("RELEASE_MAJOR"), rtl.get("RELEASE_MINOR"),
                                              rtl.get("RELEASE_PATCH")))):
            if got != (major, minor, patch):
                fail(f"release: the specification gives {major}.{minor}.{patch}, the {source} {got}")
        major_bits = spec_field(rows, "BUILD", "RELEASE_MAJOR")
        minor_bits = spec_field(rows, "BUILD", "RELEASE_MINOR")
        patch_bits = spec_field(rows, "BUILD", "RELEASE_PATCH")
        precoder_bit = spec_field(rows, "BUILD", "PRECODER")
        if None in (major_bits, minor_bits, patch_bits, precoder_bit):
            fail("BUILD: a field of the table is not parsed")
        else:
            def place(value, mask):
                return value * (mask & -mask)
            for precoder, expected in ((0, builds.group(1)), (1, builds.group(2))):
                value = (place(major, major_bits) | place(minor, minor_bits) | place(patch, patch_bits) |
                         (precoder_bit if precoder else 0))
                if value != int(expected, 16):
                    fail(f"BUILD of PRECODER={precoder}: its fields give 0x{value:08X}, the text {expected}")
        if rows["BUILD"]["reset"] != f"{builds.group(1) if builds else ''} + PRECODER":
            fail(f"BUILD: reset value '{rows['BUILD']['reset']}' in the table")

    # Fields of the header macros
    for macro, (register, field) in HEADER_FIELDS.items():
        spec_bits = spec_field(rows, register, field)
        if spec_bits is None:
            fail(f"{register}: field '{field}' is not found in the table")
            continue
        if header.get(macro) != spec_bits:
            fail(f"{macro}: the table gives bits 0x{spec_bits:08X} of {register}, "
                 f"the header {hex_or_none(header.get(macro))}")
    for register in POINTER_REGS:
        for field, macro in (("index", "SMO_RING_INDEX_MASK"), ("wrap", "SMO_RING_WRAP")):
            found = re.search(r"bits? (\d+)(?::(\d+))? (?:\w+ )*?" + field + r"\b", rows[register]["fields"])
            if not found or bits_of(found.group(1), found.group(2) or None) != header.get(macro):
                fail(f"{register}: field '{field}' differs from {macro} or is not found")
    for macro in ("SMO_IRQ_DONE", "SMO_IRQ_JOB_ERROR", "SMO_IRQ_RING_ERROR", "SMO_IRQ_FATAL"):
        if rtl.get(macro) != spec_field(rows, "IRQ_STATUS", macro[len("SMO_IRQ_"):]):
            fail(f"{macro}: smo_pkg's bit differs from the table")

    # Descriptor index of a completion entry
    entry = re.search(r"descriptor index u16 \(bits? (\d+)(?::(\d+))? index, bits? (\d+)(?::(\d+))? wrap\)",
                      SPEC.read_text())
    if not entry:
        fail("completion entry: the descriptor index's fields are not found")
    else:
        for bits, macro in ((entry.group(1, 2), "SMO_CPL_INDEX_MASK"), (entry.group(3, 4), "SMO_CPL_INDEX_WRAP")):
            if bits_of(bits[0], bits[1]) != header.get(macro):
                fail(f"completion entry: {macro} is {hex_or_none(header.get(macro))}, the table gives bits "
                     f"{bits[0]}{':' + bits[1] if bits[1] else ''}")

    size_max = re.search(r"value above (\d+) is stored as \1", section)
    if not size_max or int(size_max.group(1)) != header["SMO_RING_LOG2_MAX"]:
        fail("the largest ring size of the specification differs from SMO_RING_LOG2_MAX or is not found")

    print(f"{len(rows)} registers, {len(HEADER_FIELDS)} header fields compared")
    if errors:
        print(f"TEST FAILED: {len(errors)} mismatches")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
