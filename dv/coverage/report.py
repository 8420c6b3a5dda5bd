#!/usr/bin/env python3
# ============================================================================
# report.py
# Coverage summary read from the verilator_coverage output
# ============================================================================

import argparse
import fnmatch
import pathlib
import re
import sys

LINE_TARGET = 90.0

INFO_TYPES = ("line", "branch", "toggle")
DAT_HEADER = "# SystemC::Coverage-3"
DAT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"(\w+):\s*cover property")
COMB_BLOCK = re.compile(r"^\s*always_comb\b")
COVER_PREFIX = re.compile(r"^cover property \(@\(posedge \w+\) (disable iff \(!\w+\) )?")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Readers
# ----------------------------------------------------------------------------

def read_info(path):
    """Per-file line counts and branch counts of one lcov file."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    files = {}
    current = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        try:
            if text == "TN:verilator_coverage" or text == "end_of_record":
                continue
            tag, _, value = text.partition(":")
            if tag == "SF":
                current = files.setdefault(value, {"lines": {}, "branches": []})
            elif tag == "DA":
                line, count = value.split(",")
                lines = current["lines"]
                lines[int(line)] = max(lines.get(int(line), 0), int(count))
            elif tag == "BRDA":
                line, block, rest = value.split(",", 2)
                name, count = rest.rsplit(",", 1)
                int(line), int(block)
                current["branches"].append(int(count))
            elif tag in ("BRF", "BRH", "LF", "LH"):
                int(value)
            else:
                raise ValueError(tag)
        except (ValueError, TypeError) as error:
            raise ReportError(f"{path}:{number}: cannot parse '{text}' ({error})") from None
    return files


def read_points(path):
    """User and covergroup points, and the line spans of block points, of the
    merged data file."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    points = []
    blocks = []
    with path.open() as handle:
        header = handle.readline().rstrip("\n")
        if header != DAT_HEADER:
            raise ReportError(f"{path}: unexpected header '{header}'")
        for number, text in enumerate(handle, 2):
            match = DAT_LINE.match(text.rstrip("\n"))
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{text.strip()[:80]}'")
            keys = {}
            for field in match.group(1).split("\x01")[1:]:
                key, separator, value = field.partition("\x02")
                if not separator:
                    raise ReportError(f"{path}:{number}: key without value '{field[:40]}'")
                keys[key] = value
            if keys.get("t") in ("user", "covergroup"):
                points.append((keys, int(match.group(2))))
            elif keys.get("t") == "line" and keys.get("o") == "block":
                blocks.append((keys["f"], int(keys["l"]), span_lines(keys.get("S", keys["l"]))))
    return points, blocks


def span_lines(span):
    """Lines of a span such as 58-70 or 135,137-138."""
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path):
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        kind = fields[0]
        expected = {"line": 4, "function": 4, "default": 3, "point": 3, "file": 3}.get(kind)
        if expected is None or len(fields) != expected or not all(fields):
            raise ReportError(f"{path}:{number}: cannot parse '{text}'")
        entries.append({"kind": kind, "fields": fields[1:-1], "reason": fields[-1],
                        "where": f"{path.name}:{number}", "used": False})
    return entries


# ----------------------------------------------------------------------------
# Point names
# ----------------------------------------------------------------------------

def point_name(keys, sources):
    """Cover module and label, covergroup bin, or RTL file and expression."""
    source = pathlib.Path(keys["f"])
    if keys["t"] == "covergroup":
        return f"{source.stem}.{keys['page'].split('/', 1)[1]}.{keys['h'].split('.', 1)[1]}"
    if keys["o"] != "cover":
        return f"{source.stem}.{keys['o']}"

    # Unlabeled cover statements of the RTL are named by their expression
    lines = span_lines(keys.get("S", keys["l"]))
    text = " ".join(sources.line(keys["f"], line).strip()
                    for line in range(min(lines), max(lines) + 1))
    text = COVER_PREFIX.sub("", " ".join(text.split())).removesuffix(");")
    return f"{source.name}: {text}"


def function_lines(sources, path, name):
    """Lines of a function, from its header to its endfunction."""
    text = sources.lines(str(path))
    header = re.compile(rf"\bfunction\b.*\b{re.escape(name)}\s*\(")
    for start, line in enumerate(text, 1):
        if header.search(line):
            for end in range(start, len(text) + 1):
                if text[end - 1].strip().startswith("endfunction"):
                    return range(start, end + 1)
    raise ReportError(f"no function {name} in {path.name}")


def default_lines(sources, path):
    """Lines of the default items of every case statement of a file."""
    text = sources.lines(str(path))
    lines = set()
    for start, line in enumerate(text, 1):
        if not line.strip().startswith("default"):
            continue
        lines.add(start)
        if line.rstrip().endswith("begin"):
            indent = len(line) - len(line.lstrip())
            for end in range(start + 1, len(text) + 1):
                lines.add(end)
                body = text[end - 1]
                if body.strip().startswith("end") and len(body) - len(body.lstrip()) == indent:
                    break
    return lines


class Sources:
    def __init__(self):
        self.cache = {}

    def lines(self, name):
        if name not in self.cache:
            path = pathlib.Path(name)
            if not path.is_file():
                raise ReportError(f"source {name} is missing")
            self.cache[name] = path.read_text().splitlines()
        return self.cache[name]

    def line(self, name, number):
        return self.lines(name)[number - 1]


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, type=pathlib.Path)
    parser.add_argument("--covers", required=True, type=pathlib.Path)
    parser.add_argument("--info", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    info = {kind: read_info(args.info / f"{kind}.info") for kind in INFO_TYPES}
    points, blocks = read_points(args.info / "merged.dat")
    exclusions = read_exclusions(args.exclusions)
    sources = Sources()
    failures = []
    out = []

    rtl_files = sorted(args.rtl.resolve().glob("*.sv"))
    if not rtl_files:
        raise ReportError(f"no RTL files in {args.rtl}")
    # Verilator moves the unconditional statements of an always_comb block
    # into its initial evaluation, so their block point counts only before the
    # first reset, where the counters are zeroed. These lines are not counted.
    settle = {}
    for name, line, span in blocks:
        if COMB_BLOCK.match(sources.line(name, line)):
            settle.setdefault(pathlib.Path(name).resolve(), set()).update(span)

    by_name = {}
    for kind in INFO_TYPES:
        for name, record in info[kind].items():
            by_name.setdefault(pathlib.Path(name).resolve(), {})[kind] = record

    # Lines and toggles per file
    out.append("Line and toggle coverage per RTL file")
    out.append("")
    out.append("Lines are those with a line or branch point, less the Comb lines: unconditional")
    out.append("statements of an always_comb block, which Verilator counts only at the initial")
    out.append("evaluation. Counted % leaves out the unhit lines of the exclusion list.")
    out.append("")
    out.append(f"{'File':<28} {'Lines':>11} {'Comb':>5} {'Line %':>7} {'Counted %':>9} "
               f"{'Toggles':>13} {'Toggle %':>8}  Status")
    unhit_report = []
    totals = [0, 0, 0, 0]
    for path in rtl_files:
        records = by_name.get(path, {})
        lines = dict(records.get("line", {}).get("lines", {}))
        for line, count in records.get("branch", {}).get("lines", {}).items():
            lines[line] = max(lines.get(line, 0), count)
        toggles = records.get("toggle", {}).get("branches", [])
        file_rules = [entry for entry in exclusions
                      if entry["kind"] == "file" and entry["fields"][0] == path.name]
        line_rules = [entry for entry in exclusions
                      if entry["kind"] == "line" and entry["fields"][0] == path.name]

        function_rules = [entry for entry in exclusions
                          if entry["kind"] == "function" and entry["fields"][0] == path.name]
        bodies = [(entry, function_lines(sources, path, entry["fields"][1]))
                  for entry in function_rules]
        bodies += [(entry, default_lines(sources, path)) for entry in exclusions
                   if entry["kind"] == "default" and entry["fields"][0] == path.name]

        comb = {line for line in settle.get(path, ()) if lines.get(line) == 0}
        for line in comb:
            del lines[line]

        unhit = sorted(line for line, count in lines.items() if count == 0)
        excluded = set()
        for line in unhit:
            text = sources.line(str(path), line).strip()
            matched = next((entry for entry in line_rules if entry["fields"][1] in text), None)
            if matched is None:
                matched = next((entry for entry, body in bodies if line in body), None)
            reason = matched["reason"] if matched else ""
            if matched:
                matched["used"] = True
                excluded.add(line)
            unhit_report.append(f"{path.name}:{line}: {text}" +
                                (f"  [excluded: {reason}]" if reason else ""))

        hit = len(lines) - len(unhit)
        toggle_hit = sum(1 for count in toggles if count > 0)
        totals = [totals[0] + hit, totals[1] + len(lines),
                  totals[2] + toggle_hit, totals[3] + len(toggles)]
        counted = len(lines) - len(excluded)
        line_percent = 100.0 * hit / len(lines) if lines else 0.0
        counted_percent = 100.0 * hit / counted if counted else 100.0
        toggle_percent = 100.0 * toggle_hit / len(toggles) if toggles else 0.0

        if file_rules:
            file_rules[0]["used"] = True
            status = f"excluded: {file_rules[0]['reason']}"
        elif not lines:
            status = "FAIL: no line points"
            failures.append(f"{path.name} has no line points")
        elif counted_percent < LINE_TARGET:
            status = "FAIL"
            failures.append(f"{path.name} at {counted_percent:.1f}% of counted lines")
        else:
            status = "pass"
        out.append(f"{path.name:<28} {hit:>5}/{len(lines):<5} {len(comb):>5} {line_percent:>7.1f} "
                   f"{counted_percent:>9.1f} {toggle_hit:>6}/{len(toggles):<6} "
                   f"{toggle_percent:>8.1f}  {status}")
    out.append(f"{'All files':<28} {totals[0]:>5}/{totals[1]:<5} {'':>5} "
               f"{100.0 * totals[0] / max(totals[1], 1):>7.1f} {'':>9} "
               f"{totals[2]:>6}/{totals[3]:<6} {100.0 * totals[2] / max(totals[3], 1):>8.1f}")

    # Cover points
    named = {}
    for keys, count in points:
        name = point_name(keys, sources)
        named[name] = named.get(name, 0) + count
    found_labels = {name for name in named}
    for cover in sorted(args.covers.glob("ivm_cover_*.sv")):
        for label in COVER_LABEL.findall(cover.read_text()):
            if f"{cover.stem}.{label}" not in found_labels:
                failures.append(f"{cover.stem}.{label} is not in the coverage data")
                named[f"{cover.stem}.{label}"] = None

    out.append("")
    out.append("Cover points")
    out.append("")
    out.append(f"{'Point':<64} {'Hits':>10}  Status")
    for name in sorted(named):
        count = named[name]
        rule = next((entry for entry in exclusions if entry["kind"] == "point"
                     and fnmatch.fnmatchcase(name, entry["fields"][0])), None)
        if count is None:
            status = "FAIL: missing"
        elif count > 0:
            status = "pass"
        elif rule:
            rule["used"] = True
            status = f"excluded: {rule['reason']}"
        else:
            status = "FAIL"
            failures.append(f"cover point {name} not hit")
        shown = "-" if count is None else str(count)
        out.append(f"{name:<64} {shown:>10}  {status}")

    # Exclusions that no longer match anything are stale
    for entry in exclusions:
        if not entry["used"]:
            failures.append(f"exclusion {entry['where']} matches nothing unhit")

    out.append("")
    out.append("Unhit lines")
    out.append("")
    out.extend(unhit_report)
    out.append("")
    out.append("Failures" if failures else "No failures")
    out.extend(f"  {failure}" for failure in failures)

    args.out.write_text("\n".join(out) + "\n")
    summary_end = out.index("Unhit lines")
    print("\n".join(out[:summary_end]))
    print("\n".join(out[out.index("Failures" if failures else "No failures"):]))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"coverage: {error}")
        sys.exit(1)
