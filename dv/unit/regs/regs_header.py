# =============================================================================
# regs_header.py : C header values and package layouts for the register tests
# =============================================================================

import json
import re
import shutil
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
HEADER = REPO / "include" / "lyr_rnic_tx_regs.h"

DEFINE = re.compile(r"^\s*#\s*define\s+(LYR_\w+)(\(\s*(\w+)\s*\))?\s+(.+?)\s*$")

# arguments at which each indexed macro is evaluated
MACRO_ARGUMENTS = range(0, 32)


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------


def header_defines(path=HEADER):
    """Names of the object-like and one-argument macros, in file order."""
    plain, indexed = [], []
    for line in path.read_text().splitlines():
        match = DEFINE.match(line)
        if not match or match.group(1).endswith("_H"):
            continue
        (indexed if match.group(2) else plain).append(match.group(1))
    return plain, indexed


def header_values(workdir, path=HEADER):
    """Every macro's value, as the C compiler evaluates it.

    Indexed macros come back as a dict from argument to value. The header must
    compile cleanly as C99 with all warnings on.
    """
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler on PATH"
    plain, indexed = header_defines(path)
    lines = [f'#include "{path}"', "#include <stdio.h>", "int main(void)", "{"]
    for name in plain:
        lines.append(f'    printf("%s %llu\\n", "{name}", (unsigned long long)({name}));')
    for name in indexed:
        for argument in MACRO_ARGUMENTS:
            lines.append(
                f'    printf("%s %d %llu\\n", "{name}", {argument}, (unsigned long long)({name}({argument})));'
            )
    lines += ["    return 0;", "}", ""]

    workdir = Path(workdir)
    workdir.mkdir(parents=True, exist_ok=True)
    source = workdir / "header_values.c"
    program = workdir / "header_values"
    source.write_text("\n".join(lines))
    subprocess.run(
        [compiler, "-std=c99", "-Wall", "-Wextra", "-pedantic", "-Werror", "-o", str(program), str(source)],
        check=True,
        capture_output=True,
        text=True,
    )
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout

    values = {}
    for line in output.splitlines():
        parts = line.split()
        if len(parts) == 2:
            values[parts[0]] = int(parts[1])
        else:
            values.setdefault(parts[0], {})[int(parts[1])] = int(parts[2])
    return values


# -----------------------------------------------------------------------------
# Package layouts from the RTL
# -----------------------------------------------------------------------------


class _Types:
    """Type nodes of a slang AST dump, which refers to a type seen before by
    a string holding its address and name."""

    def __init__(self, tree):
        self.nodes = {}
        self._index(tree)

    def _index(self, node):
        if isinstance(node, dict):
            if "addr" in node and "kind" in node:
                self.nodes.setdefault(node["addr"], node)
            for value in node.values():
                self._index(value)
        elif isinstance(node, list):
            for value in node:
                self._index(value)

    def resolve(self, node):
        while True:
            if isinstance(node, str):
                node = self.nodes[int(node.split()[0])]
            elif node.get("kind") in ("TypeAlias", "TypeAliasType"):
                node = node["target"]
            else:
                return node

    def width(self, node):
        node = self.resolve(node)
        kind = node["kind"]
        if kind == "ScalarType":
            return 1
        if kind == "PredefinedIntegerType":
            return {"byte": 8, "shortint": 16, "int": 32, "longint": 64, "integer": 32}[node["name"]]
        if kind == "PackedArrayType":
            high, low = (int(text) for text in node["range"].strip("[]").split(":"))
            return (abs(high - low) + 1) * self.width(node["elementType"])
        if kind == "PackedStructType":
            return sum(self.width(member["type"]) for member in node["members"])
        if kind == "EnumType":
            return self.width(node["baseType"])
        raise ValueError(f"no width for {kind}")

    def fields(self, node, base=0, prefix="", out=None):
        """Field name (nested fields joined by dots) -> (low bit, width)."""
        out = {} if out is None else out
        for member in self.resolve(node)["members"]:
            member_type = self.resolve(member["type"])
            low = base + member["bitOffset"]
            name = prefix + member["name"]
            if member_type["kind"] == "PackedStructType":
                self.fields(member_type, low, name + ".", out)
            else:
                out[name] = (low, self.width(member_type))
        return out


def _literal(text):
    """Value of a sized literal such as 8'd1 or 4'hA."""
    text = str(text)
    if "'" not in text:
        return int(text)
    digits = text.split("'")[1].lstrip("sS")
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[digits[0].lower()]
    return int(digits[1:].replace("_", ""), radix)


def package_layouts(workdir, sources, package):
    """Packed structs, enums and integer parameters of a package, read from
    slang's AST dump."""
    slang = shutil.which("slang")
    assert slang, "slang is not on PATH"
    workdir = Path(workdir)
    workdir.mkdir(parents=True, exist_ok=True)
    dump = workdir / f"{package}.json"
    subprocess.run(
        [slang, "--quiet", "--ast-json", str(dump), "--ast-json-detailed-types"] + [str(REPO / s) for s in sources],
        check=True,
        capture_output=True,
        text=True,
    )
    tree = json.loads(dump.read_text())
    types = _Types(tree)
    scope = next(
        member
        for unit in tree["design"]["members"]
        for member in unit.get("members", [])
        if member.get("kind") == "Package" and member.get("name") == package
    )

    structs, enums, params = {}, {}, {}
    for member in scope["members"]:
        if member.get("kind") == "Parameter":
            try:
                params[member["name"]] = _literal(member["value"])
            except (KeyError, ValueError, IndexError):
                pass
        if member.get("kind") != "TypeAlias":
            continue
        target = types.resolve(member["target"])
        if target["kind"] == "PackedStructType":
            structs[member["name"]] = types.fields(target)
        elif target["kind"] == "EnumType":
            enums[member["name"]] = {
                value["name"]: _literal(value["value"])
                for value in target["members"]
                if value.get("kind") == "EnumValue"
            }
    return structs, enums, params


def pack(layout, **fields):
    """Packs named fields into an integer by a layout from package_layouts."""
    value = 0
    for name, field_value in fields.items():
        low, width = layout[name]
        assert 0 <= field_value < (1 << width), f"{name} = {field_value} does not fit in {width} bits"
        value |= field_value << low
    return value


def unpack(layout, value):
    """Named fields of an integer, by a layout from package_layouts."""
    return {name: (value >> low) & ((1 << width) - 1) for name, (low, width) in layout.items()}
