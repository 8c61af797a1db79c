#!/usr/bin/env python3
"""Check the software register header against the register map model.

The top-level register tests check the same model against the RTL, so the two
checks together tie the header to the design.
"""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from mbt_model import regs  # noqa: E402

HEADER = ROOT / "include" / "mbt_regs.h"


def defines(text):
    found = {}
    for name, value in re.findall(r"^#define\s+(MBT_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text, re.M):
        found[name] = int(value, 0)
    return found


def candidates(register, field):
    """Macro names a field may have: the plain join, and the join with the
    words that the register name and the field name share dropped once."""
    names = [f"MBT_{register}_{field}"]
    head, tail = register.split("_"), field.split("_")
    for overlap in range(min(len(head), len(tail)), 0, -1):
        if head[-overlap:] == tail[:overlap]:
            names.append("MBT_" + "_".join(head + tail[overlap:]))
    rest = [word for word in tail if word not in head]
    if rest and rest != tail:
        names.append("MBT_" + "_".join(head + rest))
    if field.endswith("_" + head[-1]):
        names.append(f"MBT_{register}_{field[: -len(head[-1]) - 1]}")
    return names


def main():
    text = HEADER.read_text()
    table = defines(text)
    passed = failed = 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"mismatch: {what}")

    # The header must compile on its own
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "use.c"
        source.write_text('#include "mbt_regs.h"\nunsigned value(void) { return MBT_ID; }\n')
        result = subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                                 f"-I{HEADER.parent}", str(source)],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        check(result.returncode == 0, f"header does not compile: {result.stdout.strip()}")

    for register in regs.REGISTERS:
        if register.name.startswith("DEC_COEF"):
            continue
        key = f"MBT_{register.name}"
        check(table.get(key) == register.offset,
              f"{key} offset {table.get(key)} against {register.offset:#x}")
        for field in register.fields:
            if field.width == 32 or (len(register.fields) == 1 and field.lsb == 0):
                continue  # a whole-word value needs no field macros
            names = candidates(register.name, field.name)
            shift = next((table[f"{n}_SHIFT"] for n in names if f"{n}_SHIFT" in table), None)
            mask = next((table[f"{n}_MASK"] for n in names if f"{n}_MASK" in table), None)
            if shift is None and mask:
                shift = (mask & -mask).bit_length() - 1
            if field.width == 1 and mask is None:
                mask = next((table[n] for n in names if n in table), None)
                shift = field.lsb if mask is not None else None
            check(shift == field.lsb, f"{names[0]} shift {shift} against {field.lsb}")
            check(mask == field.mask, f"{names[0]} mask {mask} against {field.mask:#x}")

    coefficient = [r for r in regs.REGISTERS if r.name.startswith("DEC_COEF")]
    check(table.get("MBT_DEC_COEF_COUNT") == len(coefficient),
          f"MBT_DEC_COEF_COUNT {table.get('MBT_DEC_COEF_COUNT')} against {len(coefficient)}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
