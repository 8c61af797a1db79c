#!/usr/bin/env python3
"""List the sizes of the prefix adders and carry-save trees in the elaborated design."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MODULES = ("mbt_prefix_add", "mbt_carry_save_tree")
SBY = ROOT / "formal" / "adder_sums.sby"


def elaborate(filelist, top):
    with tempfile.TemporaryDirectory() as folder:
        ast_file = Path(folder) / "ast.json"
        result = subprocess.run(["slang", "--top", top, "-F", str(filelist), "-q",
                                 "--ast-json", str(ast_file)], cwd=ROOT,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0 or not ast_file.exists():
            sys.exit(f"adder_sizes: elaboration failed\n{result.stdout}")
        return json.loads(ast_file.read_text())


def collect(ast):
    """Map (module, parameters) to instance paths, walking the hierarchy."""
    bodies = {}
    found = {}

    def parameters(body):
        values = []
        for member in body.get("members", []):
            if isinstance(member, dict) and member.get("kind") == "Parameter" \
                    and not member.get("isLocal"):
                match = re.fullmatch(r"\d*'[sS]?[dD](\d+)|(\d+)", str(member.get("value")))
                if not match:
                    sys.exit(f"adder_sizes: cannot read {member.get('name')} = "
                             f"{member.get('value')}")
                values.append((member["name"], int(match.group(1) or match.group(2))))
        return tuple(values)

    def walk(node, path):
        if isinstance(node, list):
            for item in node:
                walk(item, path)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if node.get("isUninstantiated"):
            return
        if kind == "GenerateBlock" and node.get("branchKind") == "LoopIteration":
            path = f"{path}[{node.get('constructIndex')}]"
        elif kind in ("Instance", "InstanceArray", "GenerateBlock", "GenerateBlockArray"):
            path = f"{path}.{node.get('name', '')}" if path else str(node.get("name", ""))
        if kind == "Instance":
            body = node.get("body")
            if isinstance(body, dict):
                name = body.get("name")
                key = (name, parameters(body) if name in MODULES else ())
                bodies[str(body.get("addr"))] = key
            else:
                # A body seen before is given by its address and name
                key = bodies.get(str(body).split()[0])
                if key is None:
                    sys.exit(f"adder_sizes: instance {path} refers to an unknown body")
            if key[0] in MODULES:
                found.setdefault(key, []).append(path)
        for value in node.values():
            walk(value, path)

    walk(ast, "")
    return found


def task_name(module, params):
    values = dict(params)
    if module == "mbt_prefix_add":
        return f"add_w{values['WIDTH']}"
    return f"tree_r{values['ROWS']}_w{values['WIDTH']}"


def wanted_tasks(found):
    tasks = {}
    for (module, params), paths in found.items():
        tasks[task_name(module, params)] = (module, params, paths)
        if module == "mbt_carry_save_tree":
            width = dict(params)["WIDTH"]
            tasks[f"step_w{width}"] = ("mbt_carry_save_step", (("WIDTH", width),), [])
    return dict(sorted(tasks.items(), key=lambda item: (item[0].split("_")[0],
                                                        [int(n) for n in re.findall(r"\d+",
                                                                                    item[0])])))


def write_sby(tasks):
    lines = ["# Written by formal/adder_sizes.py --write from the elaborated design.",
             "# Each task proves one size that the design uses. A tree task assumes",
             "# the step statements that the step task of its width proves.",
             "", "[tasks]"]
    lines += list(tasks)
    lines += ["", "[options]", "mode bmc", "depth 1", "", "[engines]", "smtbmc yices", "",
              "[script]"]
    sources = {"mbt_prefix_add": "mbt_prefix_add.sv",
               "mbt_carry_save_tree": "mbt_carry_save_tree.sv",
               "mbt_carry_save_step": ""}
    for name, (module, params, _) in tasks.items():
        files = " ".join(f for f in (sources[module], "mbt_adder_props.sv") if f)
        overrides = " ".join(f"-G {key}={value}" for key, value in params)
        lines.append(f"{name}: read_slang {files} --top {module}_props {overrides}")
        lines.append(f"{name}: prep -top {module}_props")
    lines += ["", "[files]", "rtl/common/mbt_assert.svh", "rtl/common/mbt_prefix_add.sv",
              "rtl/common/mbt_carry_save_tree.sv", "formal/mbt_adder_props.sv"]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", default="rtl/mbt.f")
    parser.add_argument("--top", default="mbt_top")
    parser.add_argument("--write", action="store_true", help=f"rewrite {SBY.name}")
    parser.add_argument("--list", action="store_true", help="print every size and instance")
    options = parser.parse_args()

    found = collect(elaborate(options.filelist, options.top))
    if not any(module == "mbt_carry_save_tree" for module, _ in found) \
            or not any(module == "mbt_prefix_add" for module, _ in found):
        sys.exit("adder_sizes: no adder or no tree found in the elaboration")
    tasks = wanted_tasks(found)

    if options.list:
        for name, (module, params, paths) in tasks.items():
            if paths:
                # Repeated blocks share one body in the elaboration, so one path is given
                print(f"{name:16s} {module:22s} {paths[0]}")
    if options.write:
        SBY.write_text(write_sby(tasks))
        print(f"wrote {SBY.relative_to(ROOT)} with {len(tasks)} tasks")
        return 0

    # A size that the design uses and the proof file lacks fails the check
    expected = write_sby(tasks)
    if not SBY.exists() or SBY.read_text() != expected:
        print(f"adder_sizes: {SBY.relative_to(ROOT)} does not match the design's sizes; "
              "run formal/adder_sizes.py --write")
        return 1
    print(f"adder_sizes: {len(tasks)} tasks match the design")
    return 0


if __name__ == "__main__":
    sys.exit(main())
