#!/usr/bin/env python3

import argparse
import fnmatch
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
from table import read_table, write_table

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# UNIT FILES AND THEIR TESTS
# A file takes the first entry that matches it. The shared parts (FIFO,
# arbiter and RAM wrappers) are tested in the segment buffer, which uses all
# of them, the RAM wrappers on the macro models because nearly all their
# candidate lines are in the macro tiling. Ingress rows run the reduced bench with its cycle watchdog, because
# the bench's own limit is in simulated time.
UNITS = [
    ("rtl/imd_ingress*.sv", "ingress", "ingress_small_watchdog"),
    ("rtl/imd_segbuf*.sv", "segbuf", "segbuf_small"),
    ("rtl/imd_flowctx*.sv", "flowctx", "flowctx_random"),
    ("rtl/imd_sched*.sv", "sched", "sched_random"),
    ("rtl/imd_lane_path.sv", "lane", "matcher_path_random"),
    ("rtl/imd_lane*.sv", "lane", "matcher_random"),
    ("rtl/imd_outwalk.sv", "lane", "matcher_random"),
    ("rtl/imd_bank.sv", "rulemem", "rulemem_small"),
    ("rtl/imd_xbar*.sv", "rulemem", "rulemem_small"),
    ("rtl/imd_rulemem.sv", "rulemem", "rulemem_small"),
    ("rtl/imd_report*.sv", "report", "report_unit"),
    ("rtl/imd_dma.sv", "dma", "dma_unit"),
    ("rtl/imd_image*.sv", "image", "image_small"),
    ("rtl/imd_cpl.sv", "cpl", "cpl_unit"),
    ("rtl/imd_regs.sv", "regs", "regs_small"),
    ("rtl/imd_counter*.sv", "regs", "regs_small"),
    ("rtl/imd_fifo.sv", "segbuf", "segbuf_small"),
    ("rtl/imd_rr_arb.sv", "segbuf", "segbuf_small"),
    ("rtl/imd_ram_*.sv", "segbuf", "segbuf_full_macros"),
    ("rtl/imd_top.sv", "top", "top_random_1"),
]

# OPERATORS
# The first one that matches inside the mutable part of a line is applied,
# at its first match.
OPERATORS = [
    (r"(?<![=!<>])==(?!=)", "!="),
    (r"!=(?!=)", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!-])<(?![<=])", "<="),
    (r"<=", "<"),
    (r">=", ">"),
    (r"\+ 1(?![\d'.])(?!\)')", "+ 2"),
    (r"- 1'b1", "- 1'b0"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
]

DECL_WORDS = (
    "logic", "wire", "reg", "bit", "int", "integer", "localparam", "parameter",
    "typedef", "input", "output", "inout", "import", "module", "endmodule",
    "genvar", "function", "endfunction", "task", "endtask", "package",
)
CONTROL_NAME = re.compile(
    r"valid|vld|ready|rdy|_en$|_en_|^en_|enable|state|_st$|fire|take|push|pop|grant|gnt|"
    r"req|ack|busy|done|last|stall|live|_we$|^we$|_re$|^re$|hold|flush|full|"
    r"empty|stage|phase|mode|accept|start|stop|go$|kick|init")
ASSIGN = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*)\s*(\[[^=]*?\])?\s*(<=|=)(?!=)")
COND = re.compile(r"^(end\s+)?(else\s+)?(if|(unique0?\s+|priority\s+)?case[zx]?|for|while)\s*\(")


def balanced(code, start):
    """Index just past the parenthesis group opening at start, or len(code)."""
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i + 1
    return len(code)


def scan(path):
    """Yield line number, text, code, mutable region and class of each candidate."""
    with open(path) as f:
        lines = f.read().split("\n")

    in_header = False
    in_block_comment = False
    in_check = 0
    in_typedef = False
    stmt = None  # class of an open multi-line statement
    cond_open = False

    for number, text in enumerate(lines, 1):
        code = text
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            head, tail = code.split("/*", 1)
            if "*/" not in tail:
                in_block_comment = True
            code = head
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if not stripped:
            continue

        # Assertion blocks and port lists
        if re.match(r"`ifn?def\s+SYNTHESIS", stripped) or (in_check and stripped.startswith("`if")):
            in_check += 1
            continue
        if in_check:
            if stripped.startswith("`endif"):
                in_check -= 1
            continue
        if stripped.startswith("module"):
            in_header = True
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if stripped.startswith("typedef"):
            in_typedef = "{" in stripped and "}" not in stripped
            continue
        if in_typedef:
            in_typedef = "}" not in stripped
            continue
        first = re.match(r"[\w`$.]+", stripped)
        first = first.group(0) if first else ""
        if first in DECL_WORDS or re.match(r"\w+(::\w+)?_t\b", stripped) \
                or re.match(r"\w+_t\s+\w", stripped) or first.startswith("`") \
                or stripped.startswith(".") or stripped.startswith("#") \
                or re.search(r"\b(assert|assume|cover|property)\b|\$(error|fatal|display|warning)", stripped):
            stmt = None
            continue

        # Mutable region and class
        region = (0, len(stripped))
        klass = None
        cond = COND.match(stripped)
        assign = ASSIGN.match(stripped)
        if cond:
            paren = stripped.index("(", cond.start(3))
            region = (paren, balanced(stripped, paren))
            klass = "control"
            cond_open = region[1] == len(stripped) and stripped.count("(") > stripped.count(")")
            stmt = "control" if cond_open else None
        elif assign:
            name = assign.group(2).split(".")[-1] if "." in assign.group(2) else assign.group(2)
            klass = "control" if CONTROL_NAME.search(name.lower()) else "datapath"
            region = (assign.end(), len(stripped))
            stmt = None if stripped.endswith(";") else klass
        elif stmt:
            klass = stmt
            if stripped.endswith(";") or (stmt == "control" and stripped.endswith("begin")):
                stmt = None
        else:
            continue

        yield number, text, stripped, region, klass


def mutate(stripped, region):
    start, end = region
    part = stripped[start:end]
    for pattern, new in OPERATORS:
        m = re.search(pattern, part)
        if m:
            return stripped[:start + m.start()] + new + stripped[start + m.end():], pattern
    return None, None


def candidates():
    rows = []
    seen = set()
    for glob_pattern, unit, test in UNITS:
        for path in sorted(glob_files(glob_pattern)):
            rel = os.path.relpath(path, ROOT)
            if rel in seen:
                continue
            seen.add(rel)
            with open(path) as f:
                whole = [l.strip() for l in f.read().split("\n")]
            for number, text, stripped, region, klass in scan(path):
                if whole.count(stripped) != 1:
                    continue
                new, _ = mutate(stripped, region)
                if new is None or new == stripped:
                    continue
                rows.append(dict(file=rel, line=str(number), old=stripped, new=new,
                                 unit=unit, test=test, klass=klass))
    return rows


def glob_files(pattern):
    return glob.glob(os.path.join(ROOT, pattern))


def seed_stream(seed, size=1 << 20):
    """Deterministic byte stream for shuf, a SHA-256 counter chain."""
    handle = tempfile.NamedTemporaryFile(delete=False)
    block = 0
    while handle.tell() < size:
        handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        block += 1
    handle.close()
    return handle.name


def shuf(keys, count, source):
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    return [k for k in out.stdout.split("\n") if k]


def renumber(table_path):
    """The runner finds a line by its text, so the number is only a pointer."""
    table = read_table(table_path)
    for row in table:
        path = os.path.join(ROOT, row["file"])
        if not os.path.exists(path):
            continue
        with open(path) as f:
            hits = [n for n, text in enumerate(f.read().split("\n"), 1) if text.strip() == row["old"]]
        if len(hits) == 1 and str(hits[0]) != row["line"]:
            print(f"{row['id']} {row['file']}: line {row['line']} is now {hits[0]}")
            row["line"] = str(hits[0])
        elif len(hits) != 1:
            print(f"{row['id']} {row['file']}: line found {len(hits)} times, left as {row['line']}")
    write_table(table_path, table)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="imaichi-dpi-mutants-1")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--table", default=os.path.join(os.path.dirname(__file__), "table.tsv"))
    parser.add_argument("--files", default="", help="space separated globs that limit the draw")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    parser.add_argument("--renumber", action="store_true",
                        help="refresh the line numbers of the rows from their text")
    args = parser.parse_args()

    if args.renumber:
        return renumber(args.table)

    pool = candidates()
    if args.files:
        pool = [r for r in pool if any(fnmatch.fnmatch(r["file"], g) for g in args.files.split())]
    if args.list:
        for row in pool:
            print(f"{row['klass']:8} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")
        return 0

    # Later draws only add rows, and never a line that is already drawn
    table = read_table(args.table) if os.path.exists(args.table) else []
    retired = os.path.join(os.path.dirname(args.table), "retired.tsv")
    history = table + (read_table(retired) if os.path.exists(retired) else [])
    taken = {(r["file"], r["old"]) for r in history}
    pool = [r for r in pool if (r["file"], r["old"]) not in taken]

    source = seed_stream(args.seed)
    try:
        drawn = []
        for klass, count in (("control", args.control), ("datapath", args.datapath)):
            keyed = {f"{r['file']}:{r['line']}": r for r in pool if r["klass"] == klass}
            drawn += [keyed[k] for k in shuf(sorted(keyed), count, source)]
    finally:
        os.unlink(source)

    next_id = 1 + max([int(r["id"][1:]) for r in history] or [0])
    for row in drawn:
        row.update(id=f"M{next_id:02d}", result="not run", note=f"drawn with seed {args.seed}")
        next_id += 1
        table.append(row)
    write_table(args.table, table)
    print(f"{len(drawn)} mutants added to {os.path.relpath(args.table)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
