"""Register header against the specification"""

import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "sw", "wm_mbist_regs.h")


def table_rows(text, title):
    """Rows of the list-table that follows a section title, as lists of cells"""
    start = text.index("\n" + title + "\n")
    table = text.index(".. list-table::", start)
    end = text.find("\n\n", text.index("* -", table))
    rows = []
    for chunk in text[table:end].split("\n   * - ")[1:]:
        cells = [cell.strip() for cell in re.split(r"\n     - ", chunk)]
        rows.append(cells)
    return rows


def spec_registers():
    """Offset and reset value of every register the specification lists"""
    text = open(SPEC).read()
    registers = {}
    for cells in table_rows(text, "Global registers")[1:]:
        offset, name, _, reset = cells[0], cells[1], cells[2], cells[3]
        for index, single in enumerate(expand(name)):
            base = int(offset.split()[0], 16)
            registers[single] = (base + 4 * index, reset)
    for cells in table_rows(text, "Controller registers")[1:]:
        offset, name, _, reset = cells[0], cells[1], cells[2], cells[3]
        registers["CTRL." + name] = (int(offset.lstrip("+"), 16), reset)
    return registers


def expand(name):
    """WEIGHT0 to WEIGHT7 becomes the eight names"""
    match = re.match(r"(\w+?)(\d+) to (\w+?)(\d+)$", name)
    if not match:
        return [name]
    return [f"{match.group(1)}{n}" for n in range(int(match.group(2)), int(match.group(4)) + 1)]


def reset_macro(name):
    """Header macro holding the reset value of a register"""
    base = name[5:] if name.startswith("CTRL.") else name
    if base == "ID":
        return "WM_ID_VALUE"
    base = re.sub(r"\d+$", "", base)
    return f"WM_{base}_RESET"


def spec_reset(text):
    """Reset value given as a number, or None"""
    match = re.match(r"(0x[0-9A-Fa-f_]+|0)(\s|$)", text)
    return int(match.group(1).replace("_", ""), 0) if match else None


def header_values(registers):
    """Offsets and reset values from the C header, compiled and run"""
    lines = ['#include <stdio.h>', '#include "wm_mbist_regs.h"', "int main(void) {"]
    for name, (_, reset) in registers.items():
        if spec_reset(reset) is not None:
            lines.append(f'  printf("reset.{name} %u\\n", (unsigned){reset_macro(name)});')
    for name in registers:
        if name.startswith("CTRL."):
            field = name[5:]
            lines.append(f'  printf("{name} %u\\n", WM_{field}_OFFSET(1) - WM_CTRL_BASE(1));')
            continue
        match = re.match(r"([A-Z_]+?)(\d+)$", name)
        if match and match.group(1) in ("WEIGHT", "RESULT", "PROG"):
            lines.append(f'  printf("{name} %u\\n", WM_{match.group(1)}_OFFSET({match.group(2)}));')
        else:
            lines.append(f'  printf("{name} %u\\n", WM_{name}_OFFSET);')
    lines.append("  return 0;\n}")
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "offsets.c")
        binary = os.path.join(folder, "offsets")
        with open(source, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-I", os.path.dirname(HEADER),
                        source, "-o", binary], check=True)
        output = subprocess.run([binary], check=True, capture_output=True, text=True).stdout
    return {name: int(value) for name, value in (line.split() for line in output.splitlines())}


def main():
    registers = spec_registers()
    print(f"header: {len(registers)} registers in the specification")
    if len(registers) < 40:
        print("header: FAIL, too few registers parsed from the specification")
        return 1
    offsets = header_values(registers)
    errors = 0
    for name, (offset, _) in registers.items():
        if offsets.get(name) != offset:
            print(f"header: FAIL {name} at {offsets.get(name)}, specification gives {offset}")
            errors += 1
    resets = 0
    for name, (_, reset) in registers.items():
        value = spec_reset(reset)
        if value is None:
            continue
        resets += 1
        if offsets.get("reset." + name) != value:
            print(f"header: FAIL {name} resets to {offsets.get('reset.' + name)}, specification gives {value}")
            errors += 1
    print(f"header: {len(registers)} offsets and {resets} reset values compared, {errors} differ")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
