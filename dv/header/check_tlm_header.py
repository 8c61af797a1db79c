#!/usr/bin/env python3
"""Check the telemetry register header against the register package and the
register tables of the interface page.

Offsets, flag and check bits, the identification values and the enum values
come from rtl/tlm_ctrl/mbt_tlm_reg_pkg.sv and rtl/tlm_common/mbt_tlm_pkg.sv.
Field positions come from the telemetry section of doc/interface.rst, which
the register file follows.
"""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "mbt_tlm_regs.h"
REG_PKG = ROOT / "rtl" / "tlm_ctrl" / "mbt_tlm_reg_pkg.sv"
TLM_PKG = ROOT / "rtl" / "tlm_common" / "mbt_tlm_pkg.sv"
INTERFACE = ROOT / "doc" / "interface.rst"
SECTION = "Telemetry demodulator\n---------------------\n"

# Registers whose name in the package and the header differs from the table
TAP_BASES = {"MF_COEF": "MBT_TLM_MF_COEF", "BE_RE": "MBT_TLM_BE_RE", "BE_IM": "MBT_TLM_BE_IM"}


def sv_number(text):
    text = text.replace("_", "")
    match = re.fullmatch(r"(?:\d+)?'([hdb])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(2), {"h": 16, "d": 10, "b": 2}[match.group(1)])
    return int(text, 0)


def package_constants(text):
    found = {}
    for name, value in re.findall(r"localparam\s+[^=;]*?\b(TLM_\w+)\s*=\s*([0-9_]*'?[hdb]?[0-9A-Fa-f_]+)\s*;",
                                  text):
        try:
            found[name] = sv_number(value)
        except ValueError:
            pass
    return found


def package_enum(text, type_name):
    match = re.search(r"typedef\s+enum[^{]*\{([^}]*)\}\s*" + type_name + r"\s*;", text)
    if not match:
        return None
    values = {}
    for name, value in re.findall(r"(\w+)\s*=\s*([0-9]+'[hdb][0-9A-Fa-f]+)", match.group(1)):
        values[name] = sv_number(value)
    return values


def header_defines(text):
    found = {}
    for name, value in re.findall(r"^#define\s+(MBT_TLM_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", text, re.M):
        found[name] = int(value, 0)
    return found


def table_rows(text):
    """Rows of every list-table as dicts keyed by the header row."""
    rows = []
    for table in text.split("\n.. list-table::")[1:]:
        cells = []
        for line in table.splitlines()[1:]:
            if line.startswith("   * -"):
                cells.append([line[len("   * -"):].strip()])
            elif line.startswith("     -") and cells:
                cells[-1].append(line[len("     -"):].strip())
            elif line.startswith("       ") and cells:
                cells[-1][-1] = (cells[-1][-1] + " " + line.strip()).strip()
            elif line.strip() and not line.startswith("   :") and cells:
                break
        if not cells:
            continue
        header = cells[0]
        for row in cells[1:]:
            if len(row) == len(header):
                rows.append(dict(zip(header, row)))
    return rows


def field_table(section):
    """(register, field, msb, lsb) from the register tables of the section."""
    fields = []
    register = None
    for row in table_rows(section):
        if "Register" not in row or "Bits" not in row or "Field" not in row:
            continue
        if row["Register"]:
            register = row["Register"].strip("`")
        name = row["Field"].strip("`")
        if (register is None or "," in register or register.endswith("k") or "[" in name
                or not re.fullmatch(r"[A-Z0-9_]+", name)):
            continue
        bits = re.fullmatch(r"(\d+)(?::(\d+))?", row["Bits"])
        if not bits:
            continue
        msb = int(bits.group(1))
        lsb = int(bits.group(2)) if bits.group(2) else msb
        fields.append((register, name, msb, lsb))
    return fields


def main():
    passed = failed = 0

    def check(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"mismatch: {what}")

    for path in (HEADER, REG_PKG, TLM_PKG, INTERFACE):
        if not path.exists():
            print(f"missing: {path.relative_to(ROOT)}")
            return 1

    header = header_defines(HEADER.read_text())
    constants = package_constants(REG_PKG.read_text())
    tlm_pkg = TLM_PKG.read_text()
    interface = INTERFACE.read_text()

    # The header must compile on its own
    with tempfile.TemporaryDirectory() as work:
        source = Path(work) / "use.c"
        source.write_text('#include "mbt_tlm_regs.h"\n'
                          "unsigned value(void) { return MBT_TLM_ID + MBT_TLM_MF_COEF(32); }\n")
        result = subprocess.run(["cc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-fsyntax-only",
                                 f"-I{HEADER.parent}", str(source)],
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        check(result.returncode == 0, f"header does not compile: {result.stdout.strip()}")

    # Offsets, both ways
    addresses = {k[len("TLM_ADDR_"):]: v for k, v in constants.items() if k.startswith("TLM_ADDR_")}
    check(len(addresses) > 0, "no TLM_ADDR_ constants found in the package")
    for name, offset in addresses.items():
        if name in TAP_BASES:
            macro = re.search(r"#define\s+" + TAP_BASES[name] + r"\(k\)\s+\(0x([0-9A-Fa-f]+)u \+ 4u",
                              HEADER.read_text())
            check(macro is not None and int(macro.group(1), 16) == offset,
                  f"{TAP_BASES[name]}(k) base against {offset:#x}")
        else:
            check(header.get(f"MBT_TLM_{name}") == offset,
                  f"MBT_TLM_{name} {header.get(f'MBT_TLM_{name}')} against {offset:#x}")
    offset_names = {n for n in header if not n.endswith(("_SHIFT", "_MASK", "_VALUE", "_ALL"))
                    and not n.startswith(("MBT_TLM_FLAGS_", "MBT_TLM_CHECK_", "MBT_TLM_STATE_",
                                          "MBT_TLM_OWNER_", "MBT_TLM_CAUSE_", "MBT_TLM_MOD_"))
                    and n != "MBT_TLM_TAP_COUNT"}
    for name in sorted(offset_names):
        check(name[len("MBT_TLM_"):] in addresses, f"{name} has no address in the package")

    unique = re.search(r"MF_UNIQUE\s*=\s*(\d+)", tlm_pkg)
    check(unique is not None and header.get("MBT_TLM_TAP_COUNT") == int(unique.group(1)),
          "MBT_TLM_TAP_COUNT against MF_UNIQUE")

    # Identification
    for name in ("ID", "VERSION"):
        check(header.get(f"MBT_TLM_{name}_VALUE") == constants.get(f"TLM_{name}_VALUE"),
              f"MBT_TLM_{name}_VALUE")

    # Flags and checks
    for prefix, header_prefix, count in (("TLM_FLAG_", "MBT_TLM_FLAGS_", "TLM_FLAGS"),
                                         ("TLM_CHECK_", "MBT_TLM_CHECK_", "TLM_COMMIT_CHECKS")):
        bits = {k[len(prefix):]: v for k, v in constants.items() if k.startswith(prefix)}
        check(len(bits) == constants.get(count), f"{count} against the {prefix} constants")
        for name, bit in bits.items():
            check(header.get(header_prefix + name) == 1 << bit, f"{header_prefix}{name}")
        check(header.get(header_prefix + "ALL") == (1 << constants.get(count, 0)) - 1,
              f"{header_prefix}ALL")
        extra = {n[len(header_prefix):] for n in header if n.startswith(header_prefix)} - set(bits) - {"ALL"}
        check(not extra, f"{header_prefix} names without a package bit: {sorted(extra)}")

    # Enum values
    for type_name, strip, header_prefix in (("tlm_state_e", "TLM_", "MBT_TLM_STATE_"),
                                            ("tlm_owner_e", "TLM_OWNER_", "MBT_TLM_OWNER_"),
                                            ("tlm_cause_e", "TLM_CAUSE_", "MBT_TLM_CAUSE_"),
                                            ("tlm_mod_e", "TLM_", "MBT_TLM_MOD_")):
        values = package_enum(tlm_pkg, type_name)
        check(bool(values), f"enum {type_name} not found")
        for name, value in (values or {}).items():
            macro = header_prefix + name[len(strip):]
            check(header.get(macro) == value, f"{macro} against {type_name}")

    # Field positions from the register tables
    if SECTION not in interface:
        check(False, "telemetry section of the interface page not found")
        fields = []
    else:
        fields = field_table(interface.split(SECTION, 1)[1])
        check(len(fields) > 50, f"only {len(fields)} fields parsed from the register tables")
    documented = set()
    for register, name, msb, lsb in fields:
        if msb == 31 and lsb == 0:
            continue
        macro = f"MBT_TLM_{register}_{name}"
        documented.add(macro)
        mask = ((1 << (msb - lsb + 1)) - 1) << lsb
        check(header.get(macro + "_SHIFT") == lsb, f"{macro}_SHIFT {header.get(macro + '_SHIFT')} against {lsb}")
        check(header.get(macro + "_MASK") == mask, f"{macro}_MASK against {mask:#010x}")
    for name in sorted(header):
        if name.endswith("_SHIFT") and not name.startswith(("MBT_TLM_CHECK_", "MBT_TLM_FLAGS_")):
            check(name[: -len("_SHIFT")] in documented, f"{name} has no field in the register tables")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
