#!/usr/bin/env python3

import argparse
import os
import re
import sys

# Icarus 13 rejects three forms of the packed structs of the package: an
# assignment pattern with member names, a member select of a struct
# parameter in a constant expression, and a member select of an element of
# an unpacked array of structs. The copies write each pattern in member
# order and each such member select as the part select of the same bits,
# and keep every other line as it is.
CONFIG_TYPE = "imd_cfg_t"


def fail(text):
    print(f"xprop_src: {text}")
    sys.exit(1)


def width(kind):
    """Width of a member type as a constant expression, or None when not understood."""
    kind = re.sub(r"\s+", " ", kind.strip())
    if kind == "int unsigned":
        return "32"
    parts = re.fullmatch(r"(\w+)((?: ?\[[^:\[\]]+:[^:\[\]]+\])*)", kind)
    if not parts:
        return None
    factors = [] if parts.group(1) in ("logic", "bit") else [f"$bits({parts.group(1)})"]
    for high, low in re.findall(r"\[([^:\[\]]+):([^:\[\]]+)\]", parts.group(2)):
        factors.append(f"(({high}) - ({low}) + 1)")
    return f"({' * '.join(factors)})" if factors else "1"


def struct_members(text):
    """Members of every packed struct typedef as (name, width), most significant first."""
    structs = {}
    for match in re.finditer(r"typedef\s+struct\s+packed\s*\{([^}]*)\}\s*(\w+)\s*;", text):
        members = []
        for declaration in re.sub(r"//[^\n]*", "", match.group(1)).split(";"):
            declaration = declaration.strip()
            if not declaration:
                continue
            parts = re.fullmatch(r"(.*?)\s*(\w+(?:\s*,\s*\w+)*)", declaration)
            if not parts or not parts.group(1):
                fail(f"member of {match.group(2)} not understood: {declaration}")
            size = width(parts.group(1))
            members += [(name.strip(), size) for name in parts.group(2).split(",")]
        structs[match.group(2)] = members
    return structs


def part_select(members, member):
    """HIGH:LOW or LOW +: WIDTH of a member."""
    names = [name for name, _ in members]
    if member not in names:
        return None
    index = names.index(member)
    if any(size is None for _, size in members[index:]):
        fail(f"member type not handled below {member}")
    low = " + ".join(size for _, size in members[index + 1:]) or "0"
    return f"({low}) +: {members[index][1]}"


def positional(text, structs):
    """Writes every named pattern of a struct localparam in member order."""
    count = 0

    def rewrite(match):
        nonlocal count
        members = structs.get(match.group(2))
        if members is None:
            return match.group(0)
        values = {}
        for item in re.sub(r"//[^\n]*", "", match.group(3)).split(","):
            if not item.strip():
                continue
            name, value = item.split(":", 1)
            values[name.strip()] = value.strip()
        names = [name for name, _ in members]
        if sorted(values) != sorted(names):
            fail(f"pattern of {match.group(2)} does not name every member once")
        count += 1
        return match.group(1) + "'{" + ", ".join(values[n] for n in names) + "}"

    pattern = re.compile(r"(localparam\s+(\w+)\s+\w+\s*=\s*)'\{([^{}]*:[^{}]*)\}")
    text = pattern.sub(rewrite, text)
    if re.search(r"'\{\s*\w+\s*:", text):
        fail("a named pattern is left")
    return text, count


def config_selects(text, structs):
    """NAME.MEMBER of the configuration struct to NAME[HIGH:LOW]."""
    members = structs.get(CONFIG_TYPE)
    if not members or any(size != "32" for _, size in members):
        fail(f"{CONFIG_TYPE} must be a struct of int unsigned members")
    count = 0

    def rewrite(match):
        nonlocal count
        names = [name for name, _ in members]
        high = 32 * len(members) - 1 - 32 * names.index(match.group(2))
        count += 1
        return f"{match.group(1)}[{high}:{high - 31}]"

    pattern = re.compile(r"\b([A-Za-z_]\w*)\.(" + "|".join(name for name, _ in members) + r")\b")
    return pattern.sub(rewrite, text), count


def array_selects(text, structs):
    """NAME[INDEX].MEMBER of an unpacked array of structs to NAME[INDEX][LOW +: WIDTH]."""
    count = 0
    for kind, members in structs.items():
        for declared in re.finditer(r"\b" + kind + r"\s+(\w+)\s*\[", text):
            name = declared.group(1)

            def rewrite(match):
                nonlocal count
                select = part_select(members, match.group(2))
                if select is None:
                    fail(f"{name} has no member {match.group(2)}")
                count += 1
                return f"{name}[{match.group(1)}][{select}]"

            text = re.sub(r"\b" + name + r"\s*\[([^\[\]]+)\]\s*\.\s*(\w+)", rewrite, text)
    return text, count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="folder for the copies")
    parser.add_argument("--package", required=True, help="source holding the typedefs")
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    with open(args.package) as f:
        structs = struct_members(f.read())
    os.makedirs(args.out, exist_ok=True)
    patterns = 0
    for source in args.sources:
        with open(source) as f:
            text = f.read()
        text, found = positional(text, structs)
        patterns += found
        text, configs = config_selects(text, structs)
        text, arrays = array_selects(text, structs)
        with open(os.path.join(args.out, os.path.basename(source)), "w") as f:
            f.write(text)
        print(f"xprop_src: {source}: {found} patterns, {configs} configuration selects, {arrays} array member selects")
    if patterns == 0:
        fail(f"no pattern of {CONFIG_TYPE} found")
    return 0


if __name__ == "__main__":
    sys.exit(main())
