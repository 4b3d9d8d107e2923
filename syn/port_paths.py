#!/usr/bin/env python3

import argparse
import json
import re
import sys

TABLE_TITLE = "Paths from an input to an output"
FIELD = re.compile(r"^``([a-z_][a-z0-9_]*)((?:\.[a-z_][a-z0-9_]*)*)``$")


class CheckError(Exception):
    pass


# SPECIFICATION TABLE
def read_table(path):
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    start = None
    for index, line in enumerate(lines):
        if line.strip() == f".. list-table:: {TABLE_TITLE}":
            start = index + 1
            break
    if start is None:
        raise CheckError(f"no table '{TABLE_TITLE}' in {path}")

    rows = []
    cells = None
    for line in lines[start:]:
        text = line.strip()
        if text.startswith(":") and not rows and cells is None:
            continue
        if text == "" and cells is None:
            continue
        if text == "":
            break
        if text.startswith("* - "):
            cells = [text[4:]]
            rows.append(cells)
        elif text.startswith("- ") and cells is not None:
            cells.append(text[2:])
        elif cells is not None and line.startswith("       "):
            cells[-1] += " " + text
        else:
            raise CheckError(f"cannot read the line '{line}' of the table")
    if len(rows) < 2:
        raise CheckError("the table has no rows")
    if rows[0][:3] != ["Output", "Input", "Cells"]:
        raise CheckError(f"unexpected header {rows[0]}")

    entries = []
    for row in rows[1:]:
        if len(row) != 4:
            raise CheckError(f"row {row} does not have four cells")
        outputs = [name.strip() for name in row[0].split(",")]
        inputs = [name.strip() for name in row[1].split(",")]
        if not row[2].strip().isdigit():
            raise CheckError(f"cell count '{row[2]}' is not a number")
        entries.append((outputs, inputs, int(row[2])))
    return entries


# PORT TYPES
class Types:
    def __init__(self, ast_path):
        with open(ast_path, encoding="utf-8") as handle:
            design = json.load(handle)
        self.symbols = {}
        self.named = {}
        self.ports = {}
        self._collect(design)
        top = self._find_top(design)
        for member in top.get("members", []):
            if member.get("kind") == "Port":
                self.ports[member["name"]] = (member["direction"], member["type"])
        if not self.ports:
            raise CheckError("no port of flm_top in the elaborated design")

    def _collect(self, node):
        if isinstance(node, dict):
            if "addr" in node:
                self.symbols[node["addr"]] = node
            if node.get("kind") in ("TypeAlias", "TypeParameter"):
                self.named.setdefault(node["name"], node)
            for value in node.values():
                self._collect(value)
        elif isinstance(node, list):
            for value in node:
                self._collect(value)

    def _find_top(self, node):
        stack = [node]
        while stack:
            item = stack.pop()
            if isinstance(item, dict):
                if item.get("kind") == "Instance" and item.get("name") == "flm_top":
                    return item.get("body", item)
                stack.extend(item.values())
            elif isinstance(item, list):
                stack.extend(item)
        raise CheckError("no instance of flm_top in the elaborated design")

    def layout(self, text):
        """Width and field bit ranges (msb, lsb) of a packed type."""
        text = text.strip()
        reference = re.match(r"^([0-9]+) (\S+)$", text)
        if reference:
            symbol = self.symbols.get(int(reference.group(1)))
            if symbol is None:
                symbol = self.named.get(reference.group(2).rsplit(":", 1)[-1].rsplit(".", 1)[-1])
            if symbol is None:
                raise CheckError(f"unknown type {text}")
            if symbol.get("kind") == "TypeAlias":
                return self.layout(symbol["target"])
            if symbol.get("kind") == "TypeParameter":
                return self.layout(symbol["type"])
            raise CheckError(f"unexpected type symbol {text}")
        simple = re.match(r"^(?:logic|bit)(?:\[([0-9]+):([0-9]+)\])?$", text)
        if simple:
            if simple.group(1) is None:
                return 1, {}
            return int(simple.group(1)) - int(simple.group(2)) + 1, {}
        struct = re.match(r"^struct packed\{(.*)\}\S*$", text)
        if not struct:
            raise CheckError(f"cannot read the type {text}")
        members = []
        depth = 0
        current = ""
        for char in struct.group(1):
            if char == "{":
                depth += 1
            elif char == "}":
                depth -= 1
            if char == ";" and depth == 0:
                members.append(current)
                current = ""
            else:
                current += char
        if current.strip():
            raise CheckError(f"cannot read the type {text}")
        parsed = []
        for member in members:
            member_type, _, name = member.rpartition(" ")
            width, fields = self.layout(member_type)
            parsed.append((name, width, fields))
        total = sum(width for _, width, _ in parsed)
        result = {}
        position = total
        for name, width, fields in parsed:
            position -= width
            result[name] = (position + width - 1, position)
            for sub, (msb, lsb) in fields.items():
                result[f"{name}.{sub}"] = (position + msb, position + lsb)
        return total, result

    def bits(self, name, direction):
        match = FIELD.match(name)
        if not match:
            raise CheckError(f"cannot read the port name {name}")
        port, path = match.group(1), match.group(2).lstrip(".")
        if port not in self.ports:
            raise CheckError(f"flm_top has no port {port}")
        if self.ports[port][0] != direction:
            raise CheckError(f"{port} is not an {direction.lower()}put")
        width, fields = self.layout(self.ports[port][1])
        if not path:
            return port, width - 1, 0, width
        if path not in fields:
            raise CheckError(f"{port} has no field {path}")
        msb, lsb = fields[path]
        return port, msb, lsb, width


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("spec")
    parser.add_argument("ast")
    parser.add_argument("out")
    args = parser.parse_args()
    try:
        entries = read_table(args.spec)
        types = Types(args.ast)
        lines = []
        listed = {}
        for outputs, inputs, cells in entries:
            sources = []
            for name in inputs:
                port, msb, lsb, width = types.bits(name, "In")
                sources.append(f"{port} {msb} {lsb} {width}")
            for name in outputs:
                port, msb, lsb, width = types.bits(name, "Out")
                # The check takes one row per output bit, so every input of a bit
                # must stand in that row.
                for other_msb, other_lsb in listed.get(port, []):
                    if lsb <= other_msb and msb >= other_lsb:
                        raise CheckError(f"{name} shares output bits with another row")
                listed.setdefault(port, []).append((msb, lsb))
                lines.append(f"{port} {msb} {lsb} {width} {cells} {' '.join(sources)}")
    except (CheckError, OSError, ValueError) as error:
        print(f"port paths: FAIL ({error})")
        return 1
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"port paths: {len(lines)} allowed outputs read from the specification")
    return 0


if __name__ == "__main__":
    sys.exit(main())
