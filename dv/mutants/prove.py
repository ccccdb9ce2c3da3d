#!/usr/bin/env python3

import argparse
import json
import os
import re
import shutil
import signal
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
{gold_boxes}{blackbox}prep -top {top}
memory_map
opt_clean

[gate]
read_slang {defines}{gate_flags} -f {gate}/rtl/imd.f {gate_extra} --top {top}{hierarchy}
{gate_boxes}{blackbox}prep -top {top}
memory_map
opt_clean

{strategy}
"""

STRATEGIES = {
    "sat": "[strategy sat]\nuse sat\ndepth {depth}\n",
    "pdr": "[strategy pdr]\nuse sby\nengine abc pdr\n",
}

# FROM RESET
# eqy cuts both designs at registers of the same name, so it cannot prove a
# changed reset value. This check builds one miter of the two whole designs
# and proves with PDR that their outputs agree in every cycle after a reset
# in the first cycle. RAM contents start free and independent.
MITER = """\
read_slang {defines} {gold_sources} {gold_extra} --top {top}
prep -top {top}
chformal -remove
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang {defines}{gate_flags} {gate_sources} {gate_extra} --top {top}
prep -top {top}
chformal -remove
memory_map
opt_clean
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter
hierarchy -top miter
write_rtlil miter.il
write_json miter.json
"""

# FLATTENED READ
# The names and cec strategies read each design alone and flatten it.
READ_FLAT = """\
read_slang {defines} {sources} {extra} --top {top}
prep -top {top}
chformal -remove
memory_map
flatten
async2sync
"""

# REGISTERS MATCHED BY NAME
# Both designs are flattened, their registers are paired by name with
# equiv_make, and every pair is proved by equiv_simple and equiv_induct, as
# in one eqy partition but over the whole module at once. Undefined bits are
# kept and modelled (-keepdc, -undef). Without that an out-of-range select
# reads as a free value, and M01 is wrongly proved equivalent.
EQUIV_READ = READ_FLAT + """\
opt -keepdc
rename {top} {side}
design -stash {side}
"""

EQUIV_PROVE = """\
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -undef
equiv_induct -undef
equiv_status -assert
"""

# LATCHES CUT
# Each design is mapped to an AIG on its own, and ABC's cec compares the two
# with every latch output taken as an input and every latch input as an
# output. Latches are paired by their order, so the two latch maps must be
# the same. An AIG has no X, so a design that still holds an undefined or
# undriven bit after opt is not proved, because tying the bit to a value
# could hide a fault such as M01.
AIG = READ_FLAT + """\
dffunmap
opt -keepdc
techmap
opt -fast -keepdc
dffunmap
opt_clean
check -assert
write_rtlil {side}.il
aigmap
opt_clean
write_aiger -map {side}.map -zinit {side}.aig
"""

SBY = """\
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
read -formal reset_top.sv
prep -top reset_top

[files]
miter.il
reset_top.sv
"""

# INDUCTION
# A harness module holds the RTL module beside its mutated copy, renamed with
# the suffix _gate, and asserts an invariant that relates their registers and
# RAM rows. SymbiYosys proves it by k-induction, so no engine has to find the
# invariant, which PDR on the plain miter did not do at full widths.
INDUCT = """\
[options]
mode prove
depth {depth}

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --no-implicit-memories {options} {sources} --top {top}
prep -top {top}
"""


def prove_by_induction(work, options, gate_flags, gold, gate, row, top, module, extra, files, depth, timeout):
    """Reads the mutated file with its module renamed beside the gold sources."""
    path = os.path.join(gate, row["file"])
    with open(path) as f:
        text = f.read()
    text, hits = re.subn(rf"^module {re.escape(module)}\b", f"module {module}_gate", text, flags=re.M)
    if hits != 1:
        return False, f"module {module} found {hits} times in {row['file']}"
    with open(path, "w") as f:
        f.write(text)
    names = [os.path.join(gold, f) for f in files] + [path] + [os.path.join(gold, e) for e in extra]
    with open(os.path.join(work, "induct.sby"), "w") as f:
        f.write(INDUCT.format(depth=depth, options=options + gate_flags, sources=" ".join(names), top=top))
    status, text = run_limited(["sby", "-f", "induct.sby"], work, timeout)
    return status == 0 and "DONE (PASS" in text, text


def reset_top(ports):
    """Wrapper that holds rst_ni low in the first cycle and checks the miter after it."""
    decls = []
    conns = []
    for name, port in ports.items():
        if name == "trigger":
            continue
        width = len(port["bits"])
        bits = f"[{width - 1}:0] " if width > 1 else ""
        decls.append(f"    {port['direction']} logic {bits}{name}")
        conns.append(f"      .{name}({name})")
    conns.append("      .trigger(trigger)")
    return ("module reset_top (\n" + ",\n".join(decls) + "\n);\n"
            "  logic trigger;\n  logic first = 1'b1;\n\n"
            "  always_ff @(posedge in_clk_i) first <= 1'b0;\n\n"
            "  always_comb begin\n    if (first) assume (!in_rst_ni);\n"
            "    if (!first) assert (!trigger);\n  end\n\n"
            "  miter u_miter (\n" + ",\n".join(conns) + "\n  );\nendmodule\n")


def run_limited(cmd, cwd, timeout):
    """Run a tool in its own process group, so a time-out also ends its children."""
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=timeout)
        return proc.returncode, out
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        out, _ = proc.communicate()
        return None, (out or "") + f"\ntime-out after {timeout} s\n"


def sources(tree, files):
    """The tree's whole file list, or only the named files."""
    if not files:
        return f"-f {tree}/rtl/imd.f"
    return " ".join(os.path.join(tree, f) for f in files)


def extra_sources(tree, extra):
    """The extra source files of one tree."""
    return " ".join(os.path.join(tree, e) for e in extra)


def narrow(tree, setting):
    """Sets a localparam to a smaller value in one copy: FILE:NAME=VALUE."""
    path, assignment = setting.split(":", 1)
    name, value = assignment.split("=", 1)
    full = os.path.join(tree, path)
    with open(full) as f:
        text = f.read()
    pattern = re.compile(rf"(localparam\b[^;=]*\b{re.escape(name)}\s*=\s*)[^;,]+")
    text, hits = pattern.subn(lambda m: m.group(1) + value, text)
    if hits != 1:
        return f"{name} found {hits} times in {path}"
    with open(full, "w") as f:
        f.write(text)
    return None


def prove_from_reset(work, options, gate_flags, gold, gate, top, extra, files, timeout):
    with open(os.path.join(work, "miter.ys"), "w") as f:
        f.write(MITER.format(defines=options, gate_flags=gate_flags, gold=gold, gate=gate, top=top,
                             gold_sources=sources(gold, files), gate_sources=sources(gate, files),
                             gold_extra=extra_sources(gold, extra),
                             gate_extra=extra_sources(gate, extra)))
    status, text = run_limited(["yosys", "-q", "-s", "miter.ys"], work, timeout)
    if status != 0:
        return False, text
    with open(os.path.join(work, "miter.json")) as f:
        ports = json.load(f)["modules"]["miter"]["ports"]
    with open(os.path.join(work, "reset_top.sv"), "w") as f:
        f.write(reset_top(ports))
    with open(os.path.join(work, "reset.sby"), "w") as f:
        f.write(SBY)
    status, text = run_limited(["sby", "-f", "reset.sby"], work, timeout)
    return status == 0 and "DONE (PASS" in text, text


def prove_by_names(work, options, gold, gate, top, extra, files, timeout):
    script = ""
    for side, tree in (("gold", gold), ("gate", gate)):
        script += EQUIV_READ.format(defines=options, sources=sources(tree, files), top=top, side=side,
                                    extra=extra_sources(tree, extra))
    with open(os.path.join(work, "equiv.ys"), "w") as f:
        f.write(script + EQUIV_PROVE)
    status, text = run_limited(["yosys", "-s", "equiv.ys"], work, timeout)
    return status == 0 and "Equivalence successfully proven!" in text, text


def prove_by_cec(work, options, gold, gate, top, extra, files, timeout):
    text = ""
    for side, tree in (("gold", gold), ("gate", gate)):
        with open(os.path.join(work, f"{side}.ys"), "w") as f:
            f.write(AIG.format(defines=options, sources=sources(tree, files), top=top, side=side,
                               extra=extra_sources(tree, extra)))
        status, out = run_limited(["yosys", "-s", f"{side}.ys"], work, timeout)
        text += out
        if status != 0:
            return False, text
        with open(os.path.join(work, f"{side}.il")) as f:
            if re.search(r"\b\d+'[01]*[xz]", f.read()):
                return False, text + f"\n{side} holds undefined bits, which an AIG cannot carry\n"
    with open(os.path.join(work, "gold.map")) as f:
        gold_map = f.read()
    with open(os.path.join(work, "gate.map")) as f:
        gate_map = f.read()
    if gold_map != gate_map:
        return False, text + "\nthe latch maps of the two designs differ\n"
    status, out = run_limited(["yosys-abc", "-c", "cec gold.aig gate.aig"], work, timeout)
    text += out
    return status == 0 and "Networks are equivalent" in out, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("top", help="module holding the mutated line")
    parser.add_argument("--small", action="store_true", help="reduced configuration")
    parser.add_argument("--depth", type=int, default=2)
    parser.add_argument("--strategy", choices=sorted(STRATEGIES) + ["reset", "induct", "names", "cec"], default="sat")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--param", action="append", default=[],
                        help="NAME=VALUE of the top module, as the instance sets it")
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--blackbox", action="append", default=[],
                        help="module pattern kept as a black box, such as the RAM wrappers")
    parser.add_argument("--no-implicit-memories", action="store_true",
                        help="keep unpacked arrays as registers, which drops a write past the end as the LRM asks")
    parser.add_argument("--extra", action="append", default=[],
                        help="more source files, relative to the tree")
    parser.add_argument("--files", action="append", default=[],
                        help="sources to read instead of rtl/imd.f, relative to the tree (reset, names and cec strategies)")
    parser.add_argument("--narrow", action="append", default=[],
                        help="FILE:NAME=VALUE, a localparam set to a smaller value in both copies")
    parser.add_argument("--boxes", action="append", default=[],
                        help="stubs marked (* blackbox *), relative to the tree, kept as cells of one type in both copies")
    parser.add_argument("--flatten", action="store_true",
                        help="flatten all but the black boxes, so a module that only the mutant adds is no unmatched module")
    parser.add_argument("--demote", action="append", default=[],
                        help="slang error, such as index-oob, read as a warning in the mutated copy only")
    parser.add_argument("--gate-module", help="module of the mutated line, renamed NAME_gate in the copy (induct strategy)")
    parser.add_argument("--log", help="log file, by default imd_eqy_ID.log in the temporary folder")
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
        for setting in args.narrow:
            error = error or narrow(gold, setting) or narrow(gate, setting)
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

        defines = (["IMD_SMALL"] if args.small else []) + args.define
        options = " ".join([f"-D {d}" for d in defines] + [f"-G {p}" for p in args.param])
        # Read as a memory, an array write at a constant index past the end
        # lands on element 0 with undefined data, so eqy sees a difference
        # that no simulator has.
        if args.no_implicit_memories:
            options += " --no-implicit-memories"
        # A constant index past the end is legal SystemVerilog, which slang
        # rejects by default. Demoted, yosys-slang drops such a write and
        # reads such a select as x, as the LRM asks.
        gate_flags = "".join(f" -Wno-error={d}" for d in args.demote)

        log = args.log or os.path.join(tempfile.gettempdir(), f"imd_eqy_{args.id}.log")
        if args.strategy == "induct":
            proved, text = prove_by_induction(work, options, gate_flags, gold, gate, row, args.top, args.gate_module,
                                              args.extra, args.files, args.depth, args.timeout)
            with open(log, "w") as f:
                f.write(text)
            settings = "".join([f", {p}" for p in args.param] + [f", {n.split(':', 1)[1]}" for n in args.narrow])
            print(f"{args.id}: {'equivalent by induction' if proved else 'not proved'} ({args.top}, "
                  f"{'reduced' if args.small else 'full'} configuration{settings}), log {log}")
            return 0 if proved else 1
        if args.strategy in ("names", "cec"):
            prove = prove_by_names if args.strategy == "names" else prove_by_cec
            proved, text = prove(work, options, gold, gate, args.top, args.extra, args.files, args.timeout)
            with open(log, "w") as f:
                f.write(text)
            method = "registers matched by name" if args.strategy == "names" else "cec with latches cut"
            print(f"{args.id}: {'equivalent' if proved else 'not proved'} ({args.top}, {method}, "
                  f"{'reduced' if args.small else 'full'} configuration{''.join(', ' + p for p in args.param)}), "
                  f"log {log}")
            return 0 if proved else 1
        if args.strategy == "reset":
            proved, text = prove_from_reset(work, options, gate_flags, gold, gate, args.top, args.extra, args.files, args.timeout)
            with open(log, "w") as f:
                f.write(text)
            settings = [f", {p}" for p in args.param] + [f", {n.split(':', 1)[1]}" for n in args.narrow]
            print(f"{args.id}: {'equivalent from reset' if proved else 'not proved'} ({args.top}, "
                  f"{'reduced' if args.small else 'full'} configuration{''.join(settings)}), log {log}")
            return 0 if proved else 1

        config = os.path.join(work, "mutant.eqy")
        with open(config, "w") as f:
            # A black box needs its own module, so the hierarchy is kept
            blackbox = "".join(f"blackbox {m}*\n" for m in args.blackbox) + ("flatten\n" if args.flatten else "")
            hierarchy = " --keep-hierarchy" if args.blackbox else ""
            # Yosys needs the stubs' port directions to cut the designs at the boxes
            boxes = {tree: "".join(f"read_verilog -sv -lib {os.path.join(tree, b)}\n" for b in args.boxes)
                     for tree in (gold, gate)}
            f.write(EQY.format(defines=options, gate_flags=gate_flags, gold=gold, gate=gate, top=args.top, blackbox=blackbox, hierarchy=hierarchy,
                               gold_boxes=boxes[gold], gate_boxes=boxes[gate],
                               gold_extra=extra_sources(gold, args.extra + args.boxes),
                               gate_extra=extra_sources(gate, args.extra + args.boxes),
                               strategy=STRATEGIES[args.strategy].format(depth=args.depth)))
        status, text = run_limited(["eqy", "-f", config, "-d", os.path.join(work, "eqy")], work,
                                   args.timeout)
        with open(log, "w") as f:
            f.write(text)
        proved = status == 0 and "Successfully proved designs equivalent" in text
        print(f"{args.id}: {'equivalent' if proved else 'not proved'} ({args.top}, "
              f"{'reduced' if args.small else 'full'} configuration{''.join(', ' + p for p in args.param)}), "
              f"log {log}")
        return 0 if proved else 1
    finally:
        shutil.rmtree(work, ignore_errors=True)


if __name__ == "__main__":
    sys.exit(main())
