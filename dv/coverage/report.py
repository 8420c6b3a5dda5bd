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

LINE_TARGET   = 90.0
BRANCH_TARGET = 90.0

INFO_TYPES = ("line", "branch")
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
    """Per-file line counts and branch records of one lcov file."""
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
                current = files.setdefault(value, {"lines": {}, "records": {}})
            elif tag == "DA":
                line, count = value.split(",")
                lines = current["lines"]
                lines[int(line)] = max(lines.get(int(line), 0), int(count))
            elif tag == "BRDA":
                line, block, rest = value.split(",", 2)
                name, count = rest.rsplit(",", 1)
                int(block)
                if not name:
                    raise ValueError("no branch name")
                count = 0 if count == "-" else int(count)
                if count < 0:
                    raise ValueError("negative count")
                current["records"].setdefault(int(line), []).append((name, count))
            elif tag in ("BRF", "BRH", "LF", "LH"):
                int(value)
            else:
                raise ValueError(tag)
        except (ValueError, TypeError) as error:
            raise ReportError(f"{path}:{number}: cannot parse '{text}' ({error})") from None
    return files


def read_data(path):
    """User and covergroup points, the line spans of block points, the branch
    points and the toggle counts of the merged data file."""
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    points = []
    blocks = []
    branches = []
    toggles = {}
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
            count = int(match.group(2))
            kind = keys.get("t")
            if kind in ("user", "covergroup"):
                points.append((keys, count))
            elif kind == "line" and keys.get("o") == "block":
                blocks.append((keys["f"], int(keys["l"]), span_lines(keys.get("S", keys["l"]))))
            elif kind == "branch":
                if not all(key in keys for key in ("f", "l", "o", "n", "page", "h")):
                    raise ReportError(f"{path}:{number}: branch point without its keys")
                branches.append((keys, count))
            elif kind == "toggle":
                tally = toggles.setdefault(pathlib.Path(keys["f"]).resolve(), [0, 0])
                tally[0] += count > 0
                tally[1] += 1
    return points, blocks, branches, toggles


def span_lines(span):
    """Lines of a span such as 58-70 or 135,137-138."""
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def branch_arms(branches, records):
    """Arms per RTL file and line, with the counts of every instance added.

    An lcov branch record stands for a point on a line, not for an arm. The
    writer lists every point of a line with more than one, so an arm appears
    again on each line of its span and a lone arm only as a DA count. The arms
    are therefore taken from the points, and the records are rebuilt from the
    same points and compared, so the two cannot disagree unseen."""
    arms = {}
    listed = {}
    seen = {}
    for keys, count in sorted(branches, key=lambda item: int(item[0]["n"])):
        line = int(keys["l"])
        instance = (keys["f"], keys["page"], keys["h"], line, keys["o"])
        seen[instance] = seen.get(instance, 0) + 1
        label = keys["o"] if seen[instance] == 1 else f"{keys['o']}.{seen[instance]}"
        file_arms = arms.setdefault(pathlib.Path(keys["f"]).resolve(), {})
        file_arms[(line, label)] = file_arms.get((line, label), 0) + count
        for covered in {line, *span_lines(keys.get("S", keys["l"]))}:
            listed.setdefault(keys["f"], {}).setdefault(covered, []).append((keys["o"], count))

    # Records rebuilt from the points
    for name in sorted(set(listed) | set(records)):
        lines = listed.get(name, {})
        record = records.get(name, {"lines": {}, "records": {}})
        expected = {line: sorted(points) for line, points in lines.items() if len(points) > 1}
        found = {line: sorted(points) for line, points in record["records"].items()}
        counts = {line: max(count for _, count in points) for line, points in lines.items()}
        for line in sorted(set(expected) | set(found) | set(counts) | set(record["lines"])):
            if (expected.get(line) != found.get(line)
                    or counts.get(line) != record["lines"].get(line)):
                raise ReportError(f"branch.info: {name}:{line} differs from the merged data")
    return arms


def read_exclusions(path):
    entries = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        kind = fields[0]
        expected = {"line": 4, "arm": 5, "function": 4, "default": 3, "point": 3,
                    "file": 3}.get(kind)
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
    points, blocks, branches, toggles = read_data(args.info / "merged.dat")
    arms = branch_arms(branches, info["branch"])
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
    for kind in ("line", "branch"):
        for name, record in info[kind].items():
            by_name.setdefault(pathlib.Path(name).resolve(), {})[kind] = record

    # Lines, branch arms and toggles per file
    out.append("Line, branch and toggle coverage per RTL file")
    out.append("")
    out.append("Lines are those with a line or branch point, less the Comb lines: unconditional")
    out.append("statements of an always_comb block, which Verilator counts only at the initial")
    out.append("evaluation. Arms are the if, else, cond_then and cond_else points of each")
    out.append("decision, counted once over every instance. Verilator gives case items and the")
    out.append("head of an else-if chain line points only. Toggles are counted per instance.")
    out.append("Counted % leaves out the unhit lines and arms of the exclusion list.")
    out.append("")
    out.append(f"{'File':<28} {'Lines':>11} {'Comb':>5} {'Line %':>7} {'Counted %':>9} "
               f"{'Arms':>9} {'Branch %':>8} {'Counted %':>9} "
               f"{'Toggles':>13} {'Toggle %':>8}  Status")
    unhit_report = []
    unhit_arm_report = []
    totals = {"line": [0, 0], "arm": [0, 0], "toggle": [0, 0]}
    for path in rtl_files:
        records = by_name.get(path, {})
        lines = dict(records.get("line", {}).get("lines", {}))
        for line, count in records.get("branch", {}).get("lines", {}).items():
            lines[line] = max(lines.get(line, 0), count)
        file_arms = arms.get(path, {})
        toggle_hit, toggle_count = toggles.get(path, (0, 0))
        rules = {kind: [entry for entry in exclusions
                        if entry["kind"] == kind and entry["fields"][0] == path.name]
                 for kind in ("file", "line", "arm", "function", "default")}

        bodies = [(entry, function_lines(sources, path, entry["fields"][1]))
                  for entry in rules["function"]]
        bodies += [(entry, default_lines(sources, path)) for entry in rules["default"]]

        comb = {line for line in settle.get(path, ()) if lines.get(line) == 0}
        for line in comb:
            del lines[line]

        # Unhit lines
        unhit = sorted(line for line, count in lines.items() if count == 0)
        excluded = set()
        for line in unhit:
            text = sources.line(str(path), line).strip()
            matched = next((entry for entry in rules["line"] if entry["fields"][1] in text), None)
            if matched is None:
                matched = next((entry for entry, body in bodies if line in body), None)
            if matched:
                matched["used"] = True
                excluded.add(line)
            unhit_report.append(f"{path.name}:{line}: {text}" +
                                (f"  [excluded: {matched['reason']}]" if matched else ""))

        # Unhit arms
        unhit_arms = sorted(arm for arm, count in file_arms.items() if count == 0)
        excluded_arms = set()
        for line, label in unhit_arms:
            text = sources.line(str(path), line).strip()
            matched = next((entry for entry in rules["arm"]
                            if entry["fields"][1] in text and entry["fields"][2] == label), None)
            if matched is None:
                matched = next((entry for entry, body in bodies if line in body), None)
            if matched:
                matched["used"] = True
                excluded_arms.add((line, label))
            unhit_arm_report.append(f"{path.name}:{line} {label}: {text}" +
                                    (f"  [excluded: {matched['reason']}]" if matched else ""))

        hit = len(lines) - len(unhit)
        arm_hit = len(file_arms) - len(unhit_arms)
        for kind, found, count in (("line", hit, len(lines)), ("arm", arm_hit, len(file_arms)),
                                   ("toggle", toggle_hit, toggle_count)):
            totals[kind][0] += found
            totals[kind][1] += count
        counted = len(lines) - len(excluded)
        counted_arms = len(file_arms) - len(excluded_arms)
        line_percent = 100.0 * hit / len(lines) if lines else 0.0
        counted_percent = 100.0 * hit / counted if counted else 100.0
        arm_percent = 100.0 * arm_hit / len(file_arms) if file_arms else 0.0
        counted_arm_percent = 100.0 * arm_hit / counted_arms if counted_arms else 100.0
        toggle_percent = 100.0 * toggle_hit / toggle_count if toggle_count else 0.0

        if rules["file"]:
            rules["file"][0]["used"] = True
            status = f"excluded: {rules['file'][0]['reason']}"
        elif not lines:
            status = "FAIL: no line points"
            failures.append(f"{path.name} has no line points")
        else:
            low = []
            if counted_percent < LINE_TARGET:
                low.append("lines")
                failures.append(f"{path.name} at {counted_percent:.1f}% of counted lines")
            if counted_arm_percent < BRANCH_TARGET:
                low.append("branches")
                failures.append(f"{path.name} at {counted_arm_percent:.1f}% of counted branch arms")
            status = f"FAIL: {' and '.join(low)}" if low else "pass"
        if file_arms:
            arm_columns = (f"{arm_hit:>4}/{len(file_arms):<4} {arm_percent:>8.1f} "
                           f"{counted_arm_percent:>9.1f}")
        else:
            arm_columns = f"{'-':>4} {'':<4} {'-':>8} {'-':>9}"
        out.append(f"{path.name:<28} {hit:>5}/{len(lines):<5} {len(comb):>5} {line_percent:>7.1f} "
                   f"{counted_percent:>9.1f} {arm_columns} {toggle_hit:>6}/{toggle_count:<6} "
                   f"{toggle_percent:>8.1f}  {status}")

    def percent(kind):
        found, count = totals[kind]
        return 100.0 * found / max(count, 1)
    out.append(f"{'All files':<28} {totals['line'][0]:>5}/{totals['line'][1]:<5} {'':>5} "
               f"{percent('line'):>7.1f} {'':>9} "
               f"{totals['arm'][0]:>4}/{totals['arm'][1]:<4} {percent('arm'):>8.1f} {'':>9} "
               f"{totals['toggle'][0]:>6}/{totals['toggle'][1]:<6} {percent('toggle'):>8.1f}")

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
    out.append("Unhit branch arms")
    out.append("")
    out.extend(unhit_arm_report)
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
