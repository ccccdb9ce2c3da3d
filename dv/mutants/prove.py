#!/usr/bin/env python3

import argparse
import os
import shutil
import subprocess
import sys
import tempfile

sys.dont_write_bytecode = True
from run import copy_tree, plant
from table import read_table

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))

EQY = """\
[gold]
read_slang {defines} -f {gold}/rtl/imd.f {gold_extra} --top {top}{hierarchy}
{blackbox}prep -top {top}
memory_map
opt_clean

[gate]
read_slang {defines} -f {gate}/rtl/imd.f {gate_extra} --top {top}{hierarchy}
{blackbox}prep -top {top}
memory_map
opt_clean

{strategy}
"""

STRATEGIES = {
    "sat": "[strategy sat]\nuse sat\ndepth {depth}\n",
    "pdr": "[strategy pdr]\nuse sby\nengine abc pdr\n",
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("top", help="module holding the mutated line")
    parser.add_argument("--small", action="store_true", help="reduced configuration")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--strategy", choices=sorted(STRATEGIES), default="sat")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE of the top module, as the instance sets it")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--blackbox", action="append", default=[],
                        help="module pattern kept as a black box, such as the RAM wrappers")
    parser.add_argument("--extra", action="append", default=[],
                        help="more source files, relative to the tree")
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    args = parser.parse_args()

    row = {r["id"]: r for r in read_table(args.table)}[args.id]
    work = tempfile.mkdtemp(prefix=f"imd_eqy_{args.id}_")
    try:
        gold = os.path.join(work, "gold")
        gate = os.path.join(work, "gate")
        for tree in (gold, gate):
            os.makedirs(tree)
            copy_tree(tree)
        error = plant(gate, row)
        if error:
            print(f"{args.id}: {error}")
            return 1

        # The file lists name sources relative to the tree
        for tree in (gold, gate):
            path = os.path.join(tree, "rtl", "imd.f")
            with open(path) as f:
                text = f.read()
            with open(path, "w") as f:
                f.write(text.replace("rtl/", f"{tree}/rtl/"))

        config = os.path.join(work, "mutant.eqy")
        with open(config, "w") as f:
            defines = (["IMD_SMALL"] if args.small else []) + args.define
            options = " ".join([f"-D {d}" for d in defines] + [f"-G {p}" for p in args.param])
            # A black box needs its own module, so the hierarchy is kept
            blackbox = "".join(f"blackbox {m}*\n" for m in args.blackbox)
            hierarchy = " --keep-hierarchy" if args.blackbox else ""
            f.write(EQY.format(defines=options, gold=gold, gate=gate, top=args.top, blackbox=blackbox, hierarchy=hierarchy,
                               gold_extra=" ".join(os.path.join(gold, e) for e in args.extra),
                               gate_extra=" ".join(os.path.join(gate, e) for e in args.extra),
                               strategy=STRATEGIES[args.strategy].format(depth=args.depth)))
        proc = subprocess.run(["eqy", "-f", config, "-d", os.path.join(work, "eqy")],
                              capture_output=True, text=True, timeout=args.timeout)
        log = os.path.join(tempfile.gettempdir(), f"imd_eqy_{args.id}.log")
        with open(log, "w") as f:
            f.write(proc.stdout + proc.stderr)
        proved = proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout
        print(f"{args.id}: {'equivalent' if proved else 'not proved'} ({args.top}, "
              f"{'reduced' if args.small else 'full'} configuration{''.join(', ' + p for p in args.param)}), "
              f"log {log}")
        return 0 if proved else 1
    finally:
        shutil.rmtree(work, ignore_errors=True)


if __name__ == "__main__":
    sys.exit(main())
