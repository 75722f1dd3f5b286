#!/usr/bin/env python3
"""Register offsets of the interface specification against the C header and the RTL packages."""
import re
import sys
from pathlib import Path

root = Path(__file__).resolve().parent.parent
doc = (root / "doc" / "interface.rst").read_text()
header = (root / "sw" / "include" / "stg_ttcc_regs.h").read_text()
rtl_files = [root / "rtl" / "stg_pkg.sv", root / "rtl" / "stg_host_if_regs.sv"]
errors = []


def note(message):
    errors.append(message)
    print("MISMATCH " + message)


# Collect the specification's registers from the map and the register headings
spec = {}
ranges = []
in_map = False
for line in doc.splitlines():
    if line.strip() == "Register map":
        in_map = True
        continue
    if in_map and line.startswith("Control and status"):
        in_map = False
    if not in_map:
        continue
    match = re.match(r"^(0x[0-9A-F]{4})(?:\.\.(0x[0-9A-F]{4}))?\s+(\S+)\s", line)
    if not match:
        continue
    start = int(match.group(1), 16)
    end = int(match.group(2), 16) if match.group(2) else start
    name = re.sub(r"\d+\.\.\d+$", "", match.group(3))
    ranges.append((start, end))
    if "*" not in name:
        spec[name] = start
print(f"register map: {len(spec)} registers and arrays")

# Leave out headings that name several registers with one range, the map gives each of them
single = re.sub(r"(\*\*[A-Z0-9_]+\*\*, )+\*\*[A-Z0-9_]+\*\* and \*\*[A-Z0-9_]+\*\* \(0x[0-9A-F]{4} to", "", doc)
headings = 0
for match in re.finditer(r"\*\*([A-Z][A-Z0-9_]*?)(\d+\.\.\d+)?\*\* \((0x[0-9A-F]{4})", single):
    name = match.group(1)
    offset = int(match.group(3), 16)
    headings += 1
    if name in spec and spec[name] != offset:
        note(f"{name}: map gives 0x{spec[name]:04X}, its heading 0x{offset:04X}")
    spec.setdefault(name, offset)
print(f"register headings: {headings}, {len(spec)} registers and arrays in all")

# Compare the header defines both ways
defines = {}
for match in re.finditer(
        r"#define STG_REG_([A-Z0-9_]+)(\(\w\))?\s+\(?(0x[0-9A-F]{4})u(?: \+ 4u \* \(unsigned\)\(\w\)\))?",
        header):
    defines[match.group(1)] = int(match.group(3), 16)
print(f"header: {len(defines)} register defines")
for name, offset in sorted(defines.items(), key=lambda item: item[1]):
    if name.endswith("_BASE") or name.endswith("_LAST"):
        bounds = [start for start, _ in ranges] if name.endswith("_BASE") else [end for _, end in ranges]
        if offset not in bounds:
            note(f"STG_REG_{name} 0x{offset:04X} bounds no region of the map")
    elif name not in spec:
        note(f"STG_REG_{name} is not in the specification")
    elif spec[name] != offset:
        note(f"STG_REG_{name} is 0x{offset:04X}, the specification gives 0x{spec[name]:04X}")
for name, offset in sorted(spec.items(), key=lambda item: item[1]):
    if name not in defines:
        note(f"{name} at 0x{offset:04X} has no STG_REG_ define in the header")

# Every RTL offset is a register or region bound of the specification
starts = set(spec.values()) | {start for start, _ in ranges}
ends = {end for _, end in ranges}
checked = 0
for path in rtl_files:
    text = path.read_text()
    for match in re.finditer(r"localparam logic \[15:0\] (Reg\w+)\s*=\s*16'h([0-9A-Fa-f]{4});", text):
        name = match.group(1)
        offset = int(match.group(2), 16)
        checked += 1
        snake = re.sub(r"(?<=[a-z0-9])([A-Z])", r"_\1", name[3:]).upper()
        if name.endswith("Last"):
            if offset not in ends:
                note(f"{path.name} {name} 0x{offset:04X} ends no region of the map")
        elif offset not in starts:
            note(f"{path.name} {name} 0x{offset:04X} is no register of the specification")
        elif snake in spec and spec[snake] != offset:
            note(f"{path.name} {name} is 0x{offset:04X}, the specification gives 0x{spec[snake]:04X}")
print(f"rtl: {checked} register offsets")

if errors:
    print(f"register check FAILED: {len(errors)} mismatches")
    sys.exit(1)
print("register check passed")
