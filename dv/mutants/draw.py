# ============================================================================
# draw.py
# Draw mutant lines with shuf and pick their faults
# ============================================================================
"""Append freshly drawn one-line faults to table.csv.

Lines are drawn once with shuf from the files given. Each line's fault is the
first operator of the fixed list below that applies to it, and that operator
also decides the line's kind: an arithmetic operator marks a data or counter
line, any other a control line. Only lines of the kind asked for are drawn,
and with --since only the lines added or changed after that git revision.
Existing rows are never rewritten, and the id of a row that has left the
table, found in its git history, is never used again.
"""

import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name("table.csv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "note", "ci"]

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

# Operators of data and counter lines, by their place in the list above
DATA_OPERATORS = {6, 7, 8, 9}

# Declarations, assertions and reset conditions are left alone
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|"
                  r"assert|assume|cover|typedef|function|endfunction|logic\s)")
RESET = re.compile(r"\brst_n\b")


def mutation(text):
    """Old and new code of the line's fault and the line's kind, or None."""
    code = text.split("//")[0]
    if not code.strip() or SKIP.match(code) or RESET.search(code):
        return None
    for index, (pattern, replacement) in enumerate(OPERATORS):
        # Nonblocking assignment is not a comparison
        probe = code.replace("<=", "\0\0") if pattern.startswith("(?<![<>=!])") else code
        match = re.search(pattern, probe)
        if match:
            start, end = match.span()
            new_code = code[:start] + replacement + code[end:]
            kind = "data" if index in DATA_OPERATORS else "control"
            return code.rstrip(), new_code.rstrip(), kind
    return None


def changed_lines(name, since):
    """Numbers of the lines of a file added or changed after a git revision."""
    diff = subprocess.run(["git", "diff", "--unified=0", since, "--", name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        lines.update(range(int(start), int(start) + int(count or "1")))
    return lines


def candidates(files, kind, since=None):
    rows = []
    for name in files:
        path = ROOT / name
        changed = changed_lines(name, since) if since else None
        checker = 0
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            # Simulation-only checker logic is not part of the product
            if text.startswith("`ifndef SYNTHESIS"):
                checker += 1
            elif checker and text.startswith("`if"):
                checker += 1
            elif checker and text.startswith("`endif"):
                checker -= 1
            elif changed is not None and number not in changed:
                continue
            elif not checker and mutation(text) and mutation(text)[2] == kind:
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


def removed_ids():
    """Ids of rows that have left the table, so that none is used again."""
    history = subprocess.run(["git", "log", "-p", "--format=", "--", str(TABLE)], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout
    return [int(match) for match in re.findall(r"^-(\d+),", history, re.M)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name for the new rows")
    parser.add_argument("--kind", choices=["control", "data"], required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="ivinghoe")
    parser.add_argument("--since", help="draw only lines changed after this git revision")
    parser.add_argument("files", nargs="+", help="RTL files of the unit")
    args = parser.parse_args()

    rows = list(csv.DictReader(TABLE.open())) if TABLE.exists() else []
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.files, args.kind, args.since)
            if tuple(entry.split(":")) not in taken]
    if len(pool) < args.count:
        raise SystemExit(f"draw: {len(pool)} {args.kind} lines left, {args.count} asked for")
    next_id = max([int(row["id"]) for row in rows] + removed_ids(), default=0) + 1

    for entry in shuf(pool, args.count, f"{args.seed}-{args.unit}"):
        name, number = entry.split(":")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1]
        old, new, kind = mutation(text)
        rows.append({"id": next_id, "unit": args.unit, "kind": kind, "file": name,
                     "line": number, "old": old.strip(), "new": new.strip(), "test": "",
                     "note": "", "ci": ""})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


if __name__ == "__main__":
    main()
