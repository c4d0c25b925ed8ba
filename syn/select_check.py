#!/usr/bin/env python3
# =============================================================================
# select_check.py  Select typing in the slang elaboration
# =============================================================================

import argparse
import json
import re
import sys
from collections import Counter

SELECTS = {"ElementSelect", "RangeSelect"}
SIGNED_BUILTINS = {"byte", "shortint", "int", "longint", "integer"}

BUILTIN = re.compile(r"(shortint|longint|integer|int|byte|bit|logic|reg|time)( signed| unsigned)?")
ALIAS = re.compile(r"(\d+) ([A-Za-z_][\w.:]*(?:\$\d+)?)")
AGGREGATE = re.compile(r"(struct|union) packed( signed| unsigned)?\{")
ADDRESS = re.compile(r"\b\d+ (?=[A-Za-z_])")
NAME = re.compile(r"[A-Za-z_][\w.:]*(?:\$\d+)?")
PACKED_DIMENSION = re.compile(r"\[(-?\d+):(-?\d+)\]")
UNPACKED_DIMENSION = re.compile(r"\[(-?\d+):(-?\d+)\]|\[(\d+)\]")

EXIT_FOUND = 1
EXIT_FAILURE = 2


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Type strings
# -----------------------------------------------------------------------------
class Type:
    """A type string of slang's JSON output: a base, packed dimensions and
    unpacked dimensions. The base is a builtin with its signedness, a packed
    struct or union with its signedness, or the address of a named type."""

    def __init__(self, base, signed, alias, packed, unpacked):
        self.base = base
        self.signed = signed
        self.alias = alias
        self.packed = packed
        self.unpacked = unpacked


def parse_type(text):
    position = 0
    match = BUILTIN.match(text)
    if match and (match.end() == len(text) or text[match.end()] in "[$"):
        name, sign = match.groups()
        base, alias = name, None
        signed = sign == " signed" or (name in SIGNED_BUILTINS and sign != " unsigned")
        position = match.end()
    elif ALIAS.match(text):
        match = ALIAS.match(text)
        base, alias, signed = "alias", match.group(1), None
        position = match.end()
    elif AGGREGATE.match(text):
        match = AGGREGATE.match(text)
        base, alias = match.group(1), None
        signed = match.group(2) == " signed"

        # Members can be aggregates of their own
        depth = 0
        position = match.end() - 1
        while True:
            if position >= len(text):
                raise CheckError(f"unbalanced braces in type '{text}'")
            depth += {"{": 1, "}": -1}.get(text[position], 0)
            position += 1
            if depth == 0:
                break
        name = NAME.match(text, position)
        if name:
            position = name.end()
    else:
        raise CheckError(f"unknown type '{text}'")

    packed = []
    while True:
        match = PACKED_DIMENSION.match(text, position)
        if not match:
            break
        packed.append((int(match.group(1)), int(match.group(2))))
        position = match.end()

    unpacked = []
    if text.startswith("$", position):
        position += 1
        while True:
            match = UNPACKED_DIMENSION.match(text, position)
            if not match:
                break
            unpacked.append(match.group(0))
            position = match.end()
        if not unpacked:
            raise CheckError(f"unknown unpacked dimension in type '{text}'")

    if position != len(text):
        raise CheckError(f"unknown type '{text}'")
    return Type(base, signed, alias, packed, unpacked)


class Types:
    def __init__(self, aliases):
        self.aliases = aliases

    def target(self, parsed, text):
        if parsed.alias not in self.aliases:
            raise CheckError(f"type '{text}' names a type that the output does not define")
        return self.aliases[parsed.alias]

    def signed(self, text, depth=0):
        """Whether the type, as one value, is signed. None for an unpacked
        array, which has no sign."""
        if depth > 64:
            raise CheckError(f"named type '{text}' does not resolve")
        parsed = parse_type(text)
        if parsed.unpacked:
            return None

        # A packed array of a named type or of a struct is unsigned as a whole
        if parsed.base == "alias":
            return False if parsed.packed else self.signed(self.target(parsed, text), depth + 1)
        if parsed.base in ("struct", "union") and parsed.packed:
            return False
        return parsed.signed

    def element_signed(self, text, result, depth=0):
        """Whether an element select of a value of this type is signed by the
        language. An element of an unpacked array keeps its type, as does a
        packed element of a named type or of a struct. Every other packed
        element and every bit-select is unsigned."""
        if depth > 64:
            raise CheckError(f"named type '{text}' does not resolve")
        parsed = parse_type(text)
        if parsed.unpacked:
            return self.signed(element_text(text))
        if parsed.base == "alias":
            if len(parsed.packed) == 1:
                return self.signed(ALIAS.match(text).group(0))
            if parsed.packed:
                return False
            return self.element_signed(self.target(parsed, text), result, depth + 1)
        if parsed.base in ("struct", "union") and len(parsed.packed) == 1:
            return parsed.signed

        # The output gives the target of a named array of a named type in
        # builtin words (logic signed[1:0][3:0]), so the element type is
        # taken from the select when it names a type
        if len(parsed.packed) > 1:
            named = parse_type(result)
            if named.base == "alias" and not named.packed and not named.unpacked:
                return self.signed(result)
        return False


def element_text(text):
    """The type string less its first unpacked dimension."""
    start = text.index("$")
    match = UNPACKED_DIMENSION.match(text, start + 1)
    rest = text[match.end():]
    return text[:start] + ("$" + rest if rest else "")


def collect_aliases(node, aliases):
    if isinstance(node, dict):
        kind = node.get("kind")
        field = {"TypeAlias": "target", "EnumType": "baseType"}.get(kind)
        if field:
            if "addr" not in node or not isinstance(node.get(field), str):
                raise CheckError(f"{kind} '{node.get('name', '?')}' without address or {field}")
            aliases[str(node["addr"])] = node[field]
        for value in node.values():
            collect_aliases(value, aliases)
    elif isinstance(node, list):
        for value in node:
            collect_aliases(value, aliases)


# -----------------------------------------------------------------------------
# Selects
# -----------------------------------------------------------------------------
def where(node):
    source = node.get("source_file_start")
    line = node.get("source_line_start")
    return f"{source}:{line}" if source and line else "unknown place"


def shown(text):
    return ADDRESS.sub("", text)


def expected_signed(node, types):
    kind = node["kind"]
    value = node["value"]["type"]
    if kind == "ElementSelect":
        return types.element_signed(value, node["type"])

    # A range of an unpacked array is an array, every part-select unsigned
    return None if parse_type(value).unpacked else False


def check_selects(node, types, found, counts):
    if isinstance(node, dict):
        kind = node.get("kind")
        if kind in SELECTS:
            value = node.get("value")
            fields = ("selector",) if kind == "ElementSelect" else ("left", "right")
            if (not isinstance(node.get("type"), str) or not isinstance(value, dict)
                    or not isinstance(value.get("type"), str) or any(field not in node for field in fields)):
                raise CheckError(f"{kind} of unknown shape at {where(node)}")
            counts["selects"] += 1

            expected = expected_signed(node, types)
            actual = types.signed(node["type"])
            if expected:
                counts["signed elements"] += 1
            if actual != expected:
                language = {True: "signed", False: "unsigned", None: "an array"}[expected]
                found[f"{where(node)}: {kind} of {shown(value['type'])} has type {shown(node['type'])},"
                      f" where the language makes it {language}"] += 1
        for item in node.values():
            check_selects(item, types, found, counts)
    elif isinstance(node, list):
        for item in node:
            check_selects(item, types, found, counts)


def check_file(path):
    with open(path, encoding="utf-8") as handle:
        tree = json.load(handle)
    if not isinstance(tree, dict) or "design" not in tree:
        raise CheckError(f"{path}: no design in the output")

    aliases = {}
    collect_aliases(tree, aliases)
    found = Counter()
    counts = {"selects": 0, "signed elements": 0}
    check_selects(tree["design"], Types(aliases), found, counts)

    # Every build has selects, so none at all means the output was not read
    if counts["selects"] == 0:
        raise CheckError(f"{path}: no select in the elaboration")
    for message, instances in found.items():
        print(f"select check: {message}" + (f" ({instances} instances)" if instances > 1 else ""))
    print(f"select check: {path}: {counts['selects']} selects, {sum(found.values())} typed against the language,"
          f" {counts['signed elements']} signed elements of signed arrays")
    return bool(found)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ast", nargs="+", help="output of slang --ast-json --ast-json-source-info")
    args = parser.parse_args()

    status = 0
    for path in args.ast:
        if check_file(path):
            status = EXIT_FOUND
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CheckError, OSError, ValueError, RecursionError) as error:
        print(f"select check: could not run: {error}")
        sys.exit(EXIT_FAILURE)
