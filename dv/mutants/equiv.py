# ============================================================================
# equiv.py
# Prove a surviving mutant equivalent with Yosys
# ============================================================================
"""Prove that a mutant of table.csv does not change its module.

The row's note names the module and the RTL files that it needs, as
"equivalent TOP file ... [nomatch=net,...] [define=NAME] [param=NAME=VALUE]
[blackbox=FILE] [cut=MODULE] [box=INSTANCE] [seq=N] [twostate] [short] [pdr]
[multiclock] [depth=N]".
A file named with a folder is read from that path of the repository, a file
list (.f) stands for the files that it lists, and a model named by blackbox
(a RAM macro, for example) is read as its ports only, the same black box on
both sides. A unit named by cut is read as a black box on both sides, and
all its instances must have the same port widths. An instance named by box
(a path below TOP) is elaborated with its parameters and then made a black
box on both sides, which also works for a unit with type parameters. A box
that holds an instance of the mutated module fails the proof, and a row in a
package takes no box. The nets named by nomatch are left out of the matching
because the mutant changes them only where nothing reads them. A range such
as g_lane[{0..15}].u_lane.sum stands for one net per index. seq sets the
time steps of equiv_simple. twostate drops the modelling of undefined
values, so that a register without reset starts
from an arbitrary 0 or 1 and not from x. short stops the input cones of
equiv_simple at nodes that gold and gate share. Gold is the unchanged RTL
and gate the mutated copy, both at the layout preset and with the defines
and parameters named. RAM wrappers are the same black box on both sides
unless the mutant is in the wrapper itself or is named with its folder, and
async2sync models the asynchronous resets.
equiv_make pairs the nets by name, equiv_simple and equiv_induct prove the
pairs, and equiv_status must report none unproven.

With pdr, TOP is an environment module that holds the unit, its reset in the
first step and the rules of its inputs as assumptions. equiv_struct and a
one-step equiv_simple settle what they can, every pair left is turned into an
assertion, and SymbiYosys proves them all with abc pdr. A pair of registers
without reset starts equal, as both copies power up with the same contents.
multiclock lets each clock of a unit with two domains run at any rate.
depth replaces pdr by k-induction of that depth with smtbmc, so that lemmas
written as assertions in the environment take part in the induction. The
mutated side is read with IVM_MUTANT_GATE defined, for a lemma that holds on
one side only.
"""

import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = pathlib.Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
CFG = "192'h000000100000000400000008000000440000000200000030"
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "2400"))
BLACKBOX = {"ivm_ram_1rw.sv": "ivm_ram_1rw_blackbox.sv",
            "ivm_ram_1r1w.sv": "ivm_ram_1r1w_blackbox.sv"}

SBY = """[options]
mode prove
multiclock {multiclock}
timeout {timeout}
{depth}
[engines]
{engine}

[script]
read_rtlil miter.il
hierarchy -top equiv
prep -top equiv

[files]
miter.il
"""


def mutated_text(row, text):
    """Text with the row's fault applied on its line, or None if the line is gone."""
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    return "".join(lines)


def port_stub(model, work):
    """The model's module header alone, marked as a black box."""
    text = (ROOT / model).read_text()
    start = text.index("module ")
    header = text[start:text.index(");", start) + 2]
    stub = work / f"blackbox_{pathlib.Path(model).name}"
    stub.write_text(f"(* blackbox *)\n{header}\nendmodule\n")
    return str(stub)


def expand(name):
    """One net per index of a {first..last} range in the name."""
    match = re.search(r"\{(\d+)\.\.(\d+)\}", name)
    if not match:
        return [name]
    first, last = int(match.group(1)), int(match.group(2))
    return [net for index in range(first, last + 1)
            for net in expand(name[:match.start()] + str(index) + name[match.end():])]


def read_side(files, top, name, defines=(), params=(), cuts=(), boxes=(), unit=None):
    options = "".join(f" -D {define}" for define in defines)
    options += "".join(f" -G {param}" for param in params)
    options += "".join(f" --blackboxed-module {module}" for module in cuts)
    # A kept module is named after its instance, the same on both sides
    options += " --best-effort-hierarchy" if boxes else ""
    # A box must never hold an instance of the mutated unit
    boxing = [command for path in boxes for command in (
        f"select -assert-mod-count 1 *${top}.{path}",
        f"select -assert-mod-count 0 {unit}${top}.{path} {unit}${top}.{path}.*",
        f"blackbox *${top}.{path}")]
    return [
        f"read_slang -D SYNTHESIS{options} {' '.join(files)} --top {top} -G CFG={CFG}",
        f"hierarchy -top {top}"] + boxing + [
        "proc",
        "flatten",
        "memory_map",
        "async2sync",
        "opt_clean",
        f"rename {top} {name}",
        f"design -stash {name}",
    ]


def prove(row, work):
    words = row["note"].split()
    top = words[1]
    options = ("nomatch=", "define=", "param=", "blackbox=", "cut=", "box=", "seq=", "depth=")
    flags = ("twostate", "short", "pdr", "multiclock")
    names = [word for word in words[2:] if not word.startswith(options) and word not in flags]
    names = [line.split("//")[0].strip() for name in names
             for line in ((ROOT / "rtl" / name).read_text().splitlines()
                          if name.endswith(".f") else [name])]
    names = [name for name in names if name and name != "ivm_pkg.sv"]
    nomatch = [net for word in words[2:] if word.startswith("nomatch=")
               for name in word.split("=", 1)[1].split(",") for net in expand(name)]
    defines = [word.split("=", 1)[1] for word in words[2:] if word.startswith("define=")]
    params = [word.split("=", 1)[1] for word in words[2:] if word.startswith("param=")]
    stubs = [word.split("=", 1)[1] for word in words[2:] if word.startswith("blackbox=")]
    cuts = [word.split("=", 1)[1] for word in words[2:] if word.startswith("cut=")]
    boxes = [word.split("=", 1)[1] for word in words[2:] if word.startswith("box=")]
    steps = [word.split("=", 1)[1] for word in words[2:] if word.startswith("seq=")]
    seq = f" -seq {int(steps[0])}" if steps else ""
    undef = "" if "twostate" in words[2:] else " -undef"
    short = " -short" if "short" in words[2:] else ""
    pdr = "pdr" in words[2:]
    work = work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    mutated = pathlib.Path(row["file"]).name
    # A package function can be inside any box, so a package row takes none
    unit = re.search(r"^module\s+(\w+)", (ROOT / row["file"]).read_text(), re.M)
    if boxes and not unit:
        return "not proved"
    unit = unit.group(1) if unit else None
    gold, gate = [str(ROOT / "rtl" / "ivm_pkg.sv")], [str(ROOT / "rtl" / "ivm_pkg.sv")]
    for name in names:
        if name in BLACKBOX and name != mutated:
            path = str(HERE / "equiv" / BLACKBOX[name])
            gold.append(path)
            gate.append(path)
            continue
        if "/" in name:
            gold.append(str(ROOT / name))
            gate.append(str(ROOT / name))
            continue
        gold.append(str(ROOT / "rtl" / name))
        if name == mutated:
            text = mutated_text(row, (ROOT / row["file"]).read_text())
            if text is None:
                return "line gone"
            copy = work / f"gate_{name}"
            copy.write_text(text)
            gate.append(str(copy))
        else:
            gate.append(str(ROOT / "rtl" / name))
    for model in stubs:
        gold.append(port_stub(model, work))
        gate.append(gold[-1])
    blacklist = work / "nomatch.txt"
    blacklist.write_text("".join(f"{name}\n" for name in nomatch))
    if pdr:
        # equiv_induct has no base case, so only the one-step proof is kept
        settle = [
            f"equiv_simple{short}",
            "equiv_remove",
            "tee -o unproven.txt select -count t:$equiv",
            "select -set started t:$dff %co2:+[Q,A] t:$equiv %i t:$dff %co2:+[Q,B] t:$equiv %i %i",
            f"techmap -map {HERE / 'equiv' / 'equiv_start.il'} @started",
            f"techmap -map {HERE / 'equiv' / 'equiv_assert.il'} t:$equiv",
            "cutpoint -blackbox",
            "opt_clean",
            "write_rtlil miter.il"]
    else:
        # An unknown cell would leave its outputs undefined, which the gold
        # side reads as a free choice, so every black box becomes a cut
        # point. A pair merged by equiv_struct shares one, and an unmerged
        # pair gets two that are independent.
        settle = [
            "cutpoint -blackbox",
            f"equiv_simple{undef}{short}{seq}",
            f"equiv_induct{undef}",
            "equiv_status -assert"]
    script = work / "proof.ys"
    script.write_text("\n".join(
        read_side(gold, top, "gold", defines, params, cuts, boxes, unit)
        + read_side(gate, top, "gate", defines + (["IVM_MUTANT_GATE"] if pdr else []), params,
                    cuts, boxes, unit) + [
            "design -copy-from gold -as gold gold",
            "design -copy-from gate -as gate gate",
            "design -copy-from gold =A:blackbox",
            f"equiv_make -blacklist {blacklist} gold gate equiv",
            "hierarchy -top equiv",
            "equiv_struct"] + settle + [""]))
    try:
        result = subprocess.run(["yosys", "-q", "-l", str(work / "proof.log"), str(script)],
                                cwd=work, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return "proof time-out"
    log = (work / "proof.log").read_text() if (work / "proof.log").exists() else ""
    # A port resized by hierarchy would drop bits from the comparison
    if result.returncode != 0 or "Resizing cell port" in log:
        return "not proved"
    if pdr:
        depths = [word.split("=", 1)[1] for word in words[2:] if word.startswith("depth=")]
        return prove_pdr(work, "multiclock" in words[2:], int(depths[0]) if depths else 0)
    return "equivalent" if "Equivalence successfully proven" in log else "not proved"


def prove_pdr(work, multiclock, depth):
    """Outcome of the SymbiYosys run over the pairs that equiv_simple left."""
    (work / "miter.sby").write_text(SBY.format(
        timeout=TIMEOUT, multiclock="on" if multiclock else "off",
        depth=f"depth {depth}\n" if depth else "",
        engine="smtbmc yices" if depth else "abc pdr"))
    shutil.rmtree(work / "miter", ignore_errors=True)
    try:
        subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True,
                       timeout=TIMEOUT + 60)
    except subprocess.TimeoutExpired:
        return "proof time-out"
    status = work / "miter" / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    return "equivalent" if verdict == "PASS" else "not proved"


def main():
    rows = {row["id"]: row for row in csv.DictReader(TABLE.open())}
    outcome = prove(rows[sys.argv[1]], ROOT / "build" / "equiv" / sys.argv[1])
    print(f"mutant {sys.argv[1]}: {outcome}")
    return 0 if outcome == "equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
