# ============================================================================
# draw.py
# Draw mutant lines with shuf and pick their faults
# ============================================================================
"""Append freshly drawn one-line faults to table.csv.

Lines are drawn once with shuf from the units given, half from control units
and half from datapath units. Each line's fault is the first operator of the
fixed list below that applies to it. Existing rows are never rewritten.
"""

import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note"]

# Operators in order of preference: pattern, replacement
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"\+ 1\b", "- 1"),
    (r" - 1\b", " + 1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[a-z_(])", ""),
    (r"~(?=[a-z_(])", ""),
    (r"'0\b", "'1"),
]

# Declarations, assertions and reset conditions are left alone
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"assert|assume|cover|typedef|function|endfunction|logic\s)")
RESET = re.compile(r"\brst_n\b")


def mutation(text):
    code = text.split("//")[0]
    if not code.strip() or SKIP.match(code) or RESET.search(code):
        return None
    for pattern, replacement in OPERATORS:
        # Nonblocking assignment is not a comparison
        probe = code.replace("<=", "\0\0") if pattern.startswith("(?<![<>=!])") else code
        match = re.search(pattern, probe)
        if match:
            start, end = match.span()
            new_code = code[:start] + replacement + code[end:]
            return code.rstrip(), new_code.rstrip()
    return None


def candidates(files):
    rows = []
    for name in files:
        path = ROOT / name
        checker = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Simulation-only checker logic is not part of the product
            if text.startswith("`ifndef SYNTHESIS"):
                checker += 1
            elif checker and text.startswith("`if"):
                checker += 1
            elif checker and text.startswith("`endif"):
                checker -= 1
            elif not checker and mutation(text):
                rows.append(f"{name}:{number}")
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutant_seed.bin"
    seed_file.parent.mkdir(exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines), capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name for the new rows")
    parser.add_argument("--kind", choices=["control", "data"], required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="ivinghoe")
    parser.add_argument("files", nargs="+", help="RTL files of the unit")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.files) if tuple(entry.split(":")) not in taken]
    next_id = max((int(row["id"]) for row in rows), default=0) + 1

    for entry in shuf(pool, args.count, f"{args.seed}-{args.unit}"):
        name, number = entry.split(":")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        old, new = mutation(text)
        rows.append({"id": next_id, "unit": args.unit, "kind": args.kind, "file": name,
                     "line": number, "old": old.strip(), "new": new.strip(), "test": "",
                     "note": ""})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
