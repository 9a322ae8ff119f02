#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the shipped RTL over every test, by unit."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
SHIPPED_LISTS = ["rtl/tx.f", "rtl/rx.f"]
TARGET = 90.0
TOOL = "verilator_coverage"
POINT = re.compile(r"^C '(.*)' (\d+)$")

# Units, first match wins; the same grouping as the mutation table plus the shared files and tops
UNITS = [
    ("ingest", ["rtl/tx/ksc_tx_ingest*.sv"]),
    ("coder", ["rtl/tx/ksc_tx_coder*.sv"]),
    ("framer", ["rtl/tx/ksc_tx_framer.sv", "rtl/tx/ksc_tx_sched*.sv", "rtl/tx/ksc_tx_emit.sv",
                "rtl/tx/ksc_tx_pair_state.sv"]),
    ("tx_lane", ["rtl/tx/ksc_tx_lane.sv", "rtl/tx/ksc_tx_return.sv", "rtl/tx/ksc_tx_regs.sv"]),
    ("rx_lane", ["rtl/rx/ksc_rx_lane.sv", "rtl/common/ksc_lane_align.sv"]),
    ("segment", ["rtl/rx/ksc_rx_segment*.sv", "rtl/rx/ksc_rx_segbuf.sv", "rtl/rx/ksc_rx_return_tx.sv"]),
    ("recon", ["rtl/rx/ksc_rx_recon*.sv"]),
    ("voq_xbar", ["rtl/rx/ksc_rx_voq.sv", "rtl/rx/ksc_rx_xbar.sv", "rtl/common/ksc_cell_store.sv"]),
    ("release", ["rtl/rx/ksc_rx_release*.sv"]),
    ("control", ["rtl/rx/ksc_rx_control*.sv", "rtl/rx/ksc_rx_map.sv", "rtl/rx/ksc_rx_forward.sv",
                 "rtl/rx/ksc_rx_counters.sv", "rtl/rx/ksc_rx_timebase.sv"]),
    ("tops", ["rtl/tx/ksc_tx_top.sv", "rtl/rx/ksc_rx_top.sv"]),
    ("common", ["rtl/common/*"]),
]

# Arms of a decision: if/else/case items from line coverage, and ?: from branch coverage
BRANCH_ARMS = {"if", "else", "elsif", "case"}

# Cover properties of the RTL: the test plan's cover points
COVER_CALL = re.compile(r"`KSC_COVER(?:_CLK)?\s*\(\s*(\w+)")


def macro_argument(text, name, macro):
    """The condition of `MACRO(NAME, condition), with blanks folded, or None."""
    match = re.search(r"`" + macro + r"\s*\(\s*" + re.escape(name) + r"\s*,", text)
    if not match:
        return None
    depth = 1
    for index in range(match.end(), len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return " ".join(text[match.end():index].split())
    return None


def strip_parentheses(text):
    text = text.strip()
    while text.startswith("(") and text.endswith(")"):
        depth = 0
        for index, character in enumerate(text):
            depth += character == "("
            depth -= character == ")"
            if depth == 0 and index < len(text) - 1:
                return text
        text = text[1:-1].strip()
    return text


def cover_is_negated_assertion(text, cover, assertion):
    """True when cover is A && !B and the assertion is A |-> B in the same file.

    Such a cover can never be hit in a run where the assertion holds, and every
    test that builds the module runs the assertion.
    """
    cover_text = macro_argument(text, cover, "KSC_COVER")
    assert_text = macro_argument(text, assertion, "KSC_ASSERT")
    if cover_text is None or assert_text is None or "|->" not in assert_text:
        return False
    antecedent, consequent = (strip_parentheses(part) for part in assert_text.split("|->", 1))
    wanted = {f"{antecedent} && !{consequent}", f"{antecedent} && !({consequent})"}
    return strip_parentheses(cover_text) in wanted


def formal_checks():
    """The names in FORMAL_CHECKS of the proofs' make include, or None when it can't be read."""
    path = ROOT / "dv/formal/formal.mk"
    if not path.is_file():
        return None
    text = path.read_text(errors="replace").replace("\\\n", " ")
    match = re.search(r"^FORMAL_CHECKS\s*:?=(.*)$", text, re.M)
    return set(match.group(1).split()) if match else None


def proof_problem(check, assertion):
    """Why the proof CHECK (FILE.TASK) does not prove ASSERTION, or None when it does.

    The check must be run by make formal, its task must exist, one of its harness files must
    carry an assertion labelled ASSERTION, and the task must not remove it.
    """
    checks = formal_checks()
    if checks is None:
        return "dv/formal/formal.mk has no FORMAL_CHECKS"
    if check not in checks:
        return f"{check} is not in FORMAL_CHECKS of dv/formal/formal.mk"
    file, _, task = check.partition(".")
    sby = ROOT / "dv/formal" / f"{file}.sby"
    if not sby.is_file():
        return f"dv/formal/{file}.sby missing"
    text = sby.read_text(errors="replace")
    tasks = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    if not tasks or task not in tasks.group(1).split():
        return f"dv/formal/{file}.sby has no task {task}"
    for line in text.splitlines():
        scoped = re.match(r"^(\w+):\s*(.*)$", line)
        if scoped and scoped.group(1) != task:
            continue
        words = (scoped.group(2) if scoped else line).split()
        if words[:2] == ["chformal", "-remove"] and any(
                name.split("/")[-1] == assertion for name in words[2:]):
            return f"task {task} removes {assertion}"
    files = re.search(r"^\[files\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    label = re.compile(r"^\s*" + re.escape(assertion) + r"\s*:\s*\n?\s*assert\s+property\b", re.M)
    for entry in (files.group(1).split("\n") if files else []):
        parts = entry.split()
        if not parts or not parts[-1].startswith("dv/formal/"):
            continue
        harness = ROOT / parts[-1]
        if harness.is_file() and label.search(harness.read_text(errors="replace")):
            return None
    return f"no harness of {check} asserts {assertion}"


def unit_of(path):
    for unit, globs in UNITS:
        if any(fnmatch.fnmatch(path, pattern) for pattern in globs):
            return unit
    return "other"


def read_file_list(path, seen):
    """Source files of a file list, following -f; returns paths relative to the root."""
    files = []
    for line in (ROOT / path).read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if not text or text.startswith("+"):
            continue
        if text.startswith("-f "):
            nested = text[3:].strip()
            if nested not in seen:
                seen.add(nested)
                files += read_file_list(nested, seen)
        else:
            files.append(os.path.normpath(text))
    return files


def parse_lines_field(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def run_tool(arguments, problems):
    """Runs the coverage tool; returns its output, or None after noting why it failed."""
    try:
        result = subprocess.run([TOOL, *arguments], cwd=ROOT, capture_output=True, text=True)
    except OSError as error:
        problems.append(f"{TOOL} can't be run: {error.strerror}")
        return None
    if result.returncode != 0:
        message = (result.stderr or result.stdout).strip().splitlines()
        problems.append(f"{TOOL} {arguments[0]} failed with exit status {result.returncode}"
                        + (f": {message[0]}" if message else ""))
        return None
    return result.stdout


def shipped_path(source):
    """The file's path from the root when it lies under rtl/, else None."""
    if os.path.isabs(source):
        try:
            source = str(Path(source).resolve().relative_to(ROOT))
        except ValueError:
            return None
    source = os.path.normpath(source)
    return source if source.startswith("rtl/") else None


def read_points(path, problems):
    """Code and cover points of the merged counts, each merged over instances and parameter sets:
    (source, line, column, type, arm) -> [count, lines, kind]."""
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            problems.append(f"{path}:{number}: unparsed line")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        source = shipped_path(fields.get("f", ""))
        page = fields.get("page", "")
        if source is None:
            continue
        if page.startswith(("v_line/", "v_branch/")):
            kind = "code"
        elif page.startswith("v_user/"):
            kind = "cover"
        else:
            continue
        try:
            at_line = int(fields.get("l", "0"))
            lines = parse_lines_field(fields.get("S", "")) if kind == "code" else set()
        except ValueError:
            problems.append(f"{path}:{number}: bad line numbers")
            continue
        key = (source, at_line, fields.get("n", ""), fields.get("t", ""), fields.get("o", ""))
        entry = points.setdefault(key, [0, set(), kind])
        entry[0] += int(match.group(2))
        entry[1].update(lines)
    return points


def guard_lines(text, name):
    """Lines from each `ifndef NAME to its `else or `endif, both ends included."""
    lines = set()
    depth = 0
    start = None
    for number, line in enumerate(text.splitlines(), start=1):
        stripped = line.strip()
        if start is None:
            if re.match(r"`ifndef\s+" + re.escape(name) + r"\b", stripped):
                start = number
                depth = 1
            continue
        if re.match(r"`if(n?def)?\b", stripped):
            depth += 1
        elif re.match(r"`(else|elsif)\b", stripped) and depth == 1:
            lines.update(range(start, number + 1))
            start = None
        elif re.match(r"`endif\b", stripped):
            depth -= 1
            if depth == 0:
                lines.update(range(start, number + 1))
                start = None
    return lines


def macro_lines(text, prefix):
    """Lines of every call of a macro whose name starts with prefix, up to the closing parenthesis."""
    lines = set()
    source = text.splitlines()
    for number, line in enumerate(source, start=1):
        if line.lstrip().startswith("`define"):
            continue
        if not re.search(r"`" + re.escape(prefix) + r"\w*\s*\(", line):
            continue
        depth = 0
        current = number
        opened = False
        while current <= len(source):
            for character in source[current - 1]:
                if character == "(":
                    depth += 1
                    opened = True
                elif character == ")":
                    depth -= 1
            lines.add(current)
            if opened and depth <= 0:
                break
            current += 1
    return lines


def function_lines(text, name):
    """Lines of the function NAME, from its header to endfunction."""
    lines = set()
    start = None
    for number, line in enumerate(text.splitlines(), start=1):
        if start is None and re.search(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(", line):
            start = number
        elif start is not None and re.match(r"\s*endfunction\b", line):
            lines.update(range(start, number + 1))
            start = None
    return lines


def read_exclusions(path, sources, problems, unreachable):
    """Exclusion rules: PATH-GLOB SELECTOR REASON; returns a list of (rule text, {file: lines}).

    A cover:NAME/ASSERTION or proved:NAME/ASSERTION/CHECK rule adds (file, NAME) -> (reason,
    rule) to unreachable instead.
    """
    rules = []
    if not path.is_file():
        problems.append(f"exclusion file {path} missing")
        return rules
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        where = f"{path.name}:{number}"
        fields = text.split(None, 2)
        if len(fields) < 3 or len(fields[2].split()) < 3:
            problems.append(f"{where}: needs a path, a selector and a reason")
            continue
        pattern, selector, _ = fields
        matched = [source for source in sources if fnmatch.fnmatch(source, pattern)]
        if not matched:
            problems.append(f"{where}: {pattern} names no shipped file")
            continue
        kind, _, argument = selector.partition(":")
        if kind == "cover":
            cover, _, assertion = argument.partition("/")
            for source in matched:
                body = (ROOT / source).read_text(errors="replace")
                if not cover or not assertion or not cover_is_negated_assertion(body, cover, assertion):
                    problems.append(f"{where}: {source} has no cover {cover} that is the negation of "
                                    f"the assertion {assertion}")
                    continue
                unreachable[(source, cover)] = (f"negation of assertion {assertion}", where)
            continue
        if kind == "proved":
            parts = argument.split("/")
            if len(parts) != 3 or not all(parts):
                problems.append(f"{where}: {selector} is not proved:COVER/ASSERTION/CHECK")
                continue
            cover, assertion, check = parts
            problem = proof_problem(check, assertion)
            if problem:
                problems.append(f"{where}: {problem}")
                continue
            for source in matched:
                body = (ROOT / source).read_text(errors="replace")
                if macro_argument(body, cover, "KSC_COVER") is None:
                    problems.append(f"{where}: {source} has no cover {cover}")
                elif macro_argument(body, assertion, "KSC_ASSERT") is None:
                    problems.append(f"{where}: {source} has no assertion {assertion}")
                else:
                    unreachable[(source, cover)] = (
                        f"excluded by assertion {assertion}, proved by {check}", where)
            continue
        excluded = {}
        for source in matched:
            body = (ROOT / source).read_text(errors="replace")
            if kind == "guard" and argument:
                lines = guard_lines(body, argument)
            elif kind == "macro" and argument:
                lines = macro_lines(body, argument)
            elif kind == "file" and not argument:
                lines = set(range(1, len(body.splitlines()) + 1))
            elif kind == "function" and argument:
                lines = function_lines(body, argument)
            elif kind == "lines" and re.match(r"^\d+(-\d+)?$", argument):
                lines = parse_lines_field(argument)
                if max(lines) > len(body.splitlines()):
                    problems.append(f"{where}: {source} has fewer than {max(lines)} lines")
            else:
                problems.append(f"{where}: unknown selector {selector}")
                break
            excluded[source] = lines
        rules.append((where, excluded))
    return rules


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    """Consecutive runs of sorted line numbers as (first, last)."""
    runs = []
    for number in sorted(numbers):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, action="append",
                        help="test build folder, one subfolder per test; may be given more than once")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--out", required=True, help="folder for the report and the uncovered list")
    parser.add_argument("--contributions", action="store_true",
                        help="also write contributions.txt, the tool's ranking of the tests")
    arguments = parser.parse_args()

    problems = []
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)

    # Shipped files
    shipped = []
    for file_list in SHIPPED_LISTS:
        for source in read_file_list(file_list, {file_list}):
            if source not in shipped:
                shipped.append(source)
    sources = sorted(set(shipped) | {str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv*")})

    # Counts of every test, merged by the tool
    tests = []
    for data in map(Path, arguments.data):
        found = sorted(folder for folder in data.iterdir() if folder.is_dir()) if data.is_dir() else []
        if not found:
            problems.append(f"no test folders under {data}")
        tests += found
    known = set()
    known_list = ROOT / "dv" / "known_issues.txt"
    if known_list.is_file():
        for line in known_list.read_text().splitlines():
            text = line.split("#", 1)[0].strip()
            if text:
                known.add(text.split()[0])
    notes = []
    dats = []
    for folder in tests:
        dat = folder / "coverage.dat"
        if dat.is_file():
            # The tool passes over a line it can't read, so every line is checked here first
            for number, line in enumerate(dat.read_text(errors="replace").splitlines(), start=1):
                if line.strip() and not line.startswith("#") and not POINT.match(line):
                    problems.append(f"{dat}:{number}: unparsed line")
            dats.append(str(dat))
        elif folder.name in known:
            # A failing simulation stops before it writes its counts; a listed failure only lowers the figures
            notes.append(f"known issue {folder.name} wrote no coverage.dat and is not counted")
        else:
            problems.append(f"test {folder.name} wrote no coverage.dat")
    merged = out / "merged.dat"
    points = {}
    if dats and run_tool(["--write", str(merged), *dats], problems) is not None:
        points = read_points(merged, problems)

    unreachable = {}
    rules = read_exclusions(Path(arguments.exclusions), sources, problems, unreachable)
    excluded = {}
    for where, by_file in rules:
        for source, lines in by_file.items():
            excluded.setdefault(source, set()).update(lines)

    # Lines and branch arms per file. A line counts only inside a point's statement range, so an
    # empty else does not mark its own line as run, which the tool's lcov lines would.
    line_counts = {}
    arms = {}
    covers = {}
    rule_used = {where: False for where, _ in rules}
    for (source, at_line, column, point_type, arm), (count, lines, kind) in points.items():
        if kind == "cover":
            covers[(source, at_line)] = covers.get((source, at_line), 0) + count
            continue
        dropped = excluded.get(source, set())
        for where, by_file in rules:
            if at_line in by_file.get(source, ()) or lines & by_file.get(source, set()):
                rule_used[where] = True
        for line in lines - dropped:
            counts = line_counts.setdefault(source, {})
            counts[line] = max(counts.get(line, 0), count)
        if (point_type == "branch" or arm in BRANCH_ARMS) and at_line not in dropped:
            file_arms = arms.setdefault(source, {})
            file_arms[(at_line, column, arm)] = file_arms.get((at_line, column, arm), 0) + count
    for where, used in rule_used.items():
        if not used:
            problems.append(f"{where}: excludes no coverage point")

    for source in shipped:
        body = (ROOT / source).read_text(errors="replace") if (ROOT / source).is_file() else ""
        if re.search(r"^\s*module\b", body, re.M) and source not in line_counts:
            problems.append(f"{source}: no coverage point, no test simulates it")

    # Every cover property written in the shipped RTL, with its count; one never built counts 0
    cover_names = {}
    for source in shipped:
        path = ROOT / source
        if not path.is_file():
            continue
        lines = path.read_text(errors="replace").splitlines()
        for number, text in enumerate(lines, start=1):
            if text.lstrip().startswith("`define"):
                continue
            match = COVER_CALL.search(text)
            if not match:
                continue
            # A call that spans lines is counted on its last line
            depth = text[match.start():].count("(") - text[match.start():].count(")")
            last = number
            while depth > 0 and last < len(lines):
                last += 1
                depth += lines[last - 1].count("(") - lines[last - 1].count(")")
            count = covers.pop((source, number), 0) if last != number else 0
            cover_names[(source, last)] = match.group(1)
            covers[(source, last)] = covers.get((source, last), 0) + count
    for key in covers:
        if key not in cover_names:
            problems.append(f"{key[0]}:{key[1]}: cover point in the counts but no KSC_COVER call on its line")

    # Figures
    per_file = {}
    for source in sorted(set(line_counts) | set(arms)):
        counts = line_counts.get(source, {})
        file_arms = arms.get(source, {})
        per_file[source] = (sum(1 for c in counts.values() if c), len(counts),
                            sum(1 for c in file_arms.values() if c), len(file_arms))
    per_unit = {}
    for source, figures in per_file.items():
        total = per_unit.setdefault(unit_of(source), [0, 0, 0, 0])
        for index in range(4):
            total[index] += figures[index]
    overall = [sum(figures[index] for figures in per_file.values()) for index in range(4)]

    report = []
    report.append(f"{'file':44} {'unit':9} {'lines':>13} {'%':>6} {'branches':>11} {'%':>6} {'excl':>5}")
    for unit, _ in UNITS + [("other", [])]:
        for source, (lines_hit, lines_total, arms_hit, arms_total) in per_file.items():
            if unit_of(source) != unit:
                continue
            report.append(f"{source:44} {unit:9} {lines_hit:6}/{lines_total:<6} "
                          f"{percent(lines_hit, lines_total):6.1f} {arms_hit:5}/{arms_total:<5} "
                          f"{percent(arms_hit, arms_total):6.1f} {len(excluded.get(source, ())):5}")
    report.append("")
    report.append(f"{'unit':9} {'lines':>13} {'%':>6} {'branches':>11} {'%':>6}")
    for unit, (lines_hit, lines_total, arms_hit, arms_total) in per_unit.items():
        report.append(f"{unit:9} {lines_hit:6}/{lines_total:<6} {percent(lines_hit, lines_total):6.1f} "
                      f"{arms_hit:5}/{arms_total:<5} {percent(arms_hit, arms_total):6.1f}")
    report.append(f"{'overall':9} {overall[0]:6}/{overall[1]:<6} {percent(overall[0], overall[1]):6.1f} "
                  f"{overall[2]:5}/{overall[3]:<5} {percent(overall[2], overall[3]):6.1f}")
    # A cover that is the negation of an assertion of its module is reported as unreachable, and
    # a count on it is a fault, because the assertion failed in that test
    proved = {}
    for (source, at_line) in covers:
        name = cover_names.get((source, at_line))
        if (source, name) in unreachable:
            proved[(source, at_line)] = unreachable[(source, name)][0]
    for (source, name), (_, where) in unreachable.items():
        if (source, name) not in {(key[0], cover_names.get(key)) for key in covers}:
            problems.append(f"{where}: cover {name} of {source} is not among the counted cover points")
    covers_hit = sum(1 for key, count in covers.items() if count and key not in proved)
    covers_reachable = len(covers) - len(proved)
    report.append("")
    report.append(f"{'cover point':44} {'unit':9} {'count':>10}")
    for (source, at_line), count in sorted(covers.items(), key=lambda item: (unit_of(item[0][0]), item[0])):
        name = f"{Path(source).stem}.{cover_names.get((source, at_line), '?')}"
        if (source, at_line) in proved:
            shown = f"{count:10} unreachable, {proved[(source, at_line)]}"
            if count:
                problems.append(f"{name}: hit {count} times although it is unreachable "
                                f"({proved[(source, at_line)]})")
        else:
            shown = f"{count:10}" if count else f"{'MISSED':>10}"
        report.append(f"{name:44} {unit_of(source):9} {shown}")
    report.append("")
    report.append(f"RTL cover properties hit: {covers_hit} of {covers_reachable} "
                  f"({len(proved)} more unreachable by an assertion)")
    report.append(f"tests read: {len(tests) - len(notes)} of {len(tests)}")
    (out / "report.txt").write_text("\n".join(report) + "\n")

    # Uncovered lines and arms with their source text, largest gaps first per unit
    gaps = []
    for source, counts in line_counts.items():
        text = (ROOT / source).read_text(errors="replace").splitlines()
        for first, last in ranges(line for line, count in counts.items() if not count):
            gaps.append((unit_of(source), -(last - first + 1), source, first, last,
                         text[first - 1].strip() if first <= len(text) else ""))
    listing = []
    for unit, _ in UNITS + [("other", [])]:
        unit_gaps = sorted(gap for gap in gaps if gap[0] == unit)
        if not unit_gaps:
            continue
        listing.append(f"== {unit}: {sum(-gap[1] for gap in unit_gaps)} uncovered lines")
        for _, size, source, first, last, line in unit_gaps:
            listing.append(f"{source}:{first}-{last} ({-size} lines) {line}")
        for source in sorted(s for s in arms if unit_of(s) == unit):
            text = (ROOT / source).read_text(errors="replace").splitlines()
            for (at_line, _, arm), count in sorted(arms[source].items()):
                if not count:
                    shown = text[at_line - 1].strip() if at_line <= len(text) else ""
                    listing.append(f"{source}:{at_line} arm {arm} never taken: {shown}")
    missed_covers = sorted(key for key, count in covers.items() if not count and key not in proved)
    if missed_covers:
        listing.append(f"== cover properties: {len(missed_covers)} never hit")
        for source, at_line in missed_covers:
            text = (ROOT / source).read_text(errors="replace").splitlines()
            shown = text[at_line - 1].strip() if at_line <= len(text) else ""
            listing.append(f"{source}:{at_line} {shown}")
    (out / "uncovered.txt").write_text("\n".join(listing) + "\n")

    # Verdicts
    print("\n".join(report))
    failed = 0
    for note in notes:
        print(f"NOTE coverage: {note}")
    for problem in problems:
        print(f"FAIL coverage:setup ({problem})")
        failed += 1
    figures = [(unit, per_unit.get(unit, [0, 0, 0, 0])) for unit, _ in UNITS]
    figures += [(unit, values) for unit, values in per_unit.items() if unit not in dict(UNITS)]
    figures += [("overall", overall)]
    for unit, (lines_hit, lines_total, arms_hit, arms_total) in figures:
        for name, hit, total in (("lines", lines_hit, lines_total), ("branches", arms_hit, arms_total)):
            value = percent(hit, total)
            verdict = "PASS" if total and value >= TARGET else "FAIL"
            failed += verdict == "FAIL"
            if not total:
                print(f"FAIL coverage:{name}:{unit} (no coverage point counted; target {TARGET:.0f}%)")
                continue
            print(f"{verdict} coverage:{name}:{unit} {value:.1f}% ({hit} of {total}; target {TARGET:.0f}%)")
    verdict = "PASS" if covers and covers_hit == covers_reachable else "FAIL"
    failed += verdict == "FAIL"
    shown = ", ".join(f"{Path(source).stem}.{cover_names.get((source, at_line))}"
                      for source, at_line in sorted(proved))
    print(f"{verdict} coverage:cover_properties {covers_hit} of {covers_reachable} hit (target all)"
          + (f"; unreachable by an assertion: {shown}" if proved else ""))
    if arguments.contributions and dats:
        ranking = run_tool(["--rank", *dats], problems)
        if ranking is None:
            print(f"FAIL coverage:setup ({problems[-1]})")
            failed += 1
        else:
            (out / "contributions.txt").write_text(ranking)
    print(f"coverage: report in {out / 'report.txt'}, uncovered lines and arms in {out / 'uncovered.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
