#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the shipped RTL by unit, with the exclusion rules."""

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
POINT = re.compile(r"^C '.*' \d+$")
INFO = re.compile(r"^(TN:.*|SF:.+|DA:\d+,\d+|BRDA:\d+,\d+,[\w-]+,(\d+|-)|(BR|L)[FH]:\d+|end_of_record)$")
COVER_CALL = re.compile(r"`KSC_COVER(?:_CLK)?\s*\(\s*(\w+)")

# Units, first match wins: the groups of the mutation table, the tops and the shared files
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


def unit_of(path):
    return next((unit for unit, globs in UNITS if any(fnmatch.fnmatch(path, g) for g in globs)), "other")


def read_file_list(path, seen):
    files = []
    for line in (ROOT / path).read_text().splitlines():
        text = line.split("//", 1)[0].strip()
        if text.startswith("-f ") and text[3:].strip() not in seen:
            seen.add(text[3:].strip())
            files += read_file_list(text[3:].strip(), seen)
        elif text and not text.startswith(("+", "-f ")):
            files.append(os.path.normpath(text))
    return files


def run_tool(problems, *arguments):
    try:
        result = subprocess.run([TOOL, *map(str, arguments)], cwd=ROOT, capture_output=True, text=True)
    except OSError as error:
        problems.append(f"{TOOL} can't be run: {error.strerror}")
        return None
    if result.returncode != 0:
        message = ((result.stderr or result.stdout).strip().splitlines() or [""])[0]
        problems.append(f"{TOOL} {arguments[0]} failed with exit status {result.returncode}: {message}")
        return None
    return result.stdout


def call_condition(text, name, macro):
    """The condition of `MACRO(NAME, condition) with blanks folded, or None."""
    match = re.search(r"`" + macro + r"\s*\(\s*" + re.escape(name) + r"\s*,", text)
    depth = 1
    for index in range(match.end(), len(text)) if match else ():
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return " ".join(text[match.end():index].split())
    return None


def bare(text):
    text = text.strip()
    while text.startswith("(") and text.endswith(")"):
        depth = 0
        for character in text[:-1]:
            depth += {"(": 1, ")": -1}.get(character, 0)
            if depth == 0:
                return text
        text = text[1:-1].strip()
    return text


def negates(text, cover, assertion):
    """True when the cover is A && !B and the assertion of the same file is A |-> B."""
    cover_text = call_condition(text, cover, "KSC_COVER")
    assert_text = call_condition(text, assertion, "KSC_ASSERT")
    if cover_text is None or assert_text is None or "|->" not in assert_text:
        return False
    antecedent, consequent = (bare(part) for part in assert_text.split("|->", 1))
    return bare(cover_text) in {f"{antecedent} && !{consequent}", f"{antecedent} && !({consequent})"}


def proof_problem(check, assertion):
    """Why the check FILE.TASK of make formal does not prove ASSERTION, or None when it does."""
    formal = ROOT / "dv/formal/formal.mk"
    text = formal.read_text(errors="replace").replace("\\\n", " ") if formal.is_file() else ""
    checks = re.search(r"^FORMAL_CHECKS\s*:?=(.*)$", text, re.M)
    if not checks or check not in checks.group(1).split():
        return f"{check} is not in FORMAL_CHECKS of dv/formal/formal.mk"
    file, _, task = check.partition(".")
    sby = ROOT / "dv/formal" / f"{file}.sby"
    text = sby.read_text(errors="replace") if sby.is_file() else ""
    sections = dict(re.findall(r"^\[(\w+)\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S))
    if task not in sections.get("tasks", "").split():
        return f"dv/formal/{file}.sby has no task {task}"
    for line in text.splitlines():
        scoped = re.match(r"^(\w+):\s*(.*)$", line)
        words = (scoped.group(2) if scoped else line).split()
        if (not scoped or scoped.group(1) == task) and words[:2] == ["chformal", "-remove"] \
                and any(name.split("/")[-1] == assertion for name in words[2:]):
            return f"task {task} removes {assertion}"
    label = re.compile(r"^\s*" + re.escape(assertion) + r"\s*:\s*\n?\s*assert\s+property\b", re.M)
    harnesses = [ROOT / entry.split()[-1] for entry in sections.get("files", "").splitlines()
                 if entry.split() and entry.split()[-1].startswith("dv/formal/")]
    if any(path.is_file() and label.search(path.read_text(errors="replace")) for path in harnesses):
        return None
    return f"no harness of {check} asserts {assertion}"


def selected_lines(kind, argument, body):
    """Lines that a file, lines, guard, macro or function selector names in one file, or None."""
    source, lines, start, depth = body.splitlines(), set(), None, 0
    if kind == "file" and not argument:
        return set(range(1, len(source) + 1))
    if kind == "lines" and re.match(r"^\d+(-\d+)?$", argument):
        first, _, last = argument.partition("-")
        return set(range(int(first), int(last or first) + 1))
    if kind not in ("guard", "macro", "function") or not argument:
        return None
    opening = {"guard": r"\s*`ifndef\s+" + re.escape(argument) + r"\b",
               "macro": r".*`" + re.escape(argument) + r"\w*\s*\(",
               "function": r".*\bfunction\b.*\b" + re.escape(argument) + r"\s*\("}[kind]
    for number, line in enumerate(source, start=1):
        text = line.strip()
        if start is None and (text.startswith("`define") or not re.match(opening, line)):
            continue
        start = start or number
        if kind == "guard":
            depth += bool(re.match(r"`if(n?def)?\b", text)) - bool(re.match(r"`endif\b", text))
            done = depth == 0 or (depth == 1 and re.match(r"`(else|elsif)\b", text))
        elif kind == "macro":
            depth += line.count("(") - line.count(")")
            done = depth <= 0
        else:
            done = re.match(r"endfunction\b", text)
        if done:
            lines.update(range(start, number + 1))
            start, depth = None, 0
    return lines


def read_exclusions(path, sources, problems, unreachable):
    """Rules PATH-GLOB SELECTOR REASON as (where, {file: lines}). A cover: or proved: rule fills
    unreachable[(file, cover)] with its reason instead."""
    rules = []
    if not path.is_file():
        problems.append(f"exclusion file {path} missing")
        return rules
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields, where = line.split("#", 1)[0].split(None, 2), f"{path.name}:{number}"
        if not fields:
            continue
        if len(fields) < 3 or len(fields[2].split()) < 3:
            problems.append(f"{where}: needs a path, a selector and a reason")
            continue
        matched = [source for source in sources if fnmatch.fnmatch(source, fields[0])]
        kind, _, argument = fields[1].partition(":")
        parts = argument.split("/")
        cover, assertion, check = (parts + ["", ""])[:3]
        if not matched:
            problems.append(f"{where}: {fields[0]} names no shipped file")
        elif kind in ("cover", "proved"):
            if len(parts) != {"cover": 2, "proved": 3}[kind] or not all(parts):
                problems.append(f"{where}: {fields[1]} is not cover:COVER/ASSERTION or "
                                "proved:COVER/ASSERTION/CHECK")
                continue
            problem = proof_problem(check, assertion) if kind == "proved" else None
            for source in [] if problem else matched:
                body = (ROOT / source).read_text(errors="replace")
                if kind == "cover" and not negates(body, cover, assertion):
                    problem = f"{source} has no cover {cover} that negates the assertion {assertion}"
                elif None in (call_condition(body, cover, "KSC_COVER"),
                              call_condition(body, assertion, "KSC_ASSERT")):
                    problem = f"{source} has no cover {cover} or no assertion {assertion}"
                else:
                    reason = f"excluded by assertion {assertion}, proved by {check}" if check else \
                        f"negation of assertion {assertion}"
                    unreachable[(source, cover)] = (reason, where)
            problems += [f"{where}: {problem}"] if problem else []
        else:
            excluded = {source: selected_lines(kind, argument, (ROOT / source).read_text(errors="replace"))
                        for source in matched}
            if None in excluded.values():
                problems.append(f"{where}: unknown selector {fields[1]}")
                continue
            for source, lines in excluded.items():
                if max(lines, default=0) > len((ROOT / source).read_text(errors="replace").splitlines()):
                    problems.append(f"{where}: {source} has fewer than {max(lines)} lines")
            rules.append((where, excluded))
    return rules


def read_info(path, problems):
    """Records of the tool's lcov file under rtl/: {file: ({line: count}, [(branch line, count)])}."""
    files, current = {}, ({}, [])
    if not path.is_file():
        problems.append(f"{path} was not written")
        return files
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        fields = line.partition(":")[2].split(",")
        if not INFO.match(line):
            problems.append(f"{path}:{number}: unparsed line")
        elif line.startswith("SF:"):
            name = os.path.relpath((ROOT / line[3:]).resolve(), ROOT)
            current = files.setdefault(name, ({}, [])) if name.startswith("rtl/") else ({}, [])
        elif line.startswith("DA:"):
            current[0][int(fields[0])] = int(fields[1])
        elif line.startswith("BRDA:"):
            current[1].append((int(fields[0]), 0 if fields[3] == "-" else int(fields[3])))
    return files


def cover_calls(shipped):
    """Every cover call of the shipped RTL by (file, line), where a call over several lines is
    recorded on its last line, as the coverage build does."""
    calls = {}
    for source in shipped:
        body = (ROOT / source).read_text(errors="replace").splitlines()
        for number, text in enumerate(body, start=1):
            match = None if text.lstrip().startswith("`define") else COVER_CALL.search(text)
            depth = text[match.start():].count("(") - text[match.start():].count(")") if match else 0
            while depth > 0 and number < len(body):
                number += 1
                depth += body[number - 1].count("(") - body[number - 1].count(")")
            if match:
                calls[(source, number)] = match.group(1)
    return calls


def share(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures_row(hit, total, arms_hit, arms_total, *_):
    return (f"{hit:6}/{total:<6} {share(hit, total):6.1f} "
            f"{arms_hit:5}/{arms_total:<5} {share(arms_hit, arms_total):6.1f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, action="append", help="folder of test folders, repeatable")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--out", required=True, help="folder for the merged counts and the report")
    parser.add_argument("--contributions", action="store_true", help="also rank the tests")
    arguments = parser.parse_args()
    out = Path(arguments.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    problems, notes, dats, tests = [], [], [], []
    shipped = list(dict.fromkeys(s for f in SHIPPED_LISTS for s in read_file_list(f, {f})))
    sources = sorted(set(shipped) | {str(p.relative_to(ROOT)) for p in (ROOT / "rtl").rglob("*.sv*")})

    # Counts of every test. The tool passes over a line that it can't read, so each line is
    # checked here first. A listed failure stops before it writes its counts.
    known_list = ROOT / "dv/known_issues.txt"
    known = {line.split()[0] for line in (known_list.read_text().splitlines() if known_list.is_file() else [])
             if line.split("#", 1)[0].strip()}
    for data in map(Path, arguments.data):
        found = sorted(folder for folder in data.iterdir() if folder.is_dir()) if data.is_dir() else []
        problems += [] if found else [f"no test folders under {data}"]
        tests += found
    for folder in tests:
        dat = folder / "coverage.dat"
        if dat.is_file():
            lines = dat.read_text(errors="replace").splitlines()
            problems += [f"{dat}:{number}: unparsed line" for number, line in enumerate(lines, start=1)
                         if line.strip() and not line.startswith("#") and not POINT.match(line)]
            dats.append(dat)
        elif folder.name in known:
            notes.append(f"known issue {folder.name} wrote no coverage.dat and is not counted")
        else:
            problems.append(f"test {folder.name} wrote no coverage.dat")

    # The tool merges the runs, then every instance and parameter set of a module once their
    # hierarchy and parameter suffix are dropped, and writes the line and branch records of
    # the code and of the cover points as lcov files, and the annotated sources
    code, covers = {}, {}
    if dats and run_tool(problems, "--write", out / "merged.dat", *dats) is not None:
        text = re.sub("\x01h\x02[^\x01']*", "", (out / "merged.dat").read_text(errors="replace"))
        (out / "instances.dat").write_text(re.sub("(\x01page\x02v_\\w+/\\w+?)__\\w*", "\\1", text))
        steps = [["--write", out / "modules.dat", out / "instances.dat"],
                 ["--filter-type", "line", "--write", out / "lines.dat", out / "modules.dat"],
                 ["--filter-type", "branch", "--write", out / "branches.dat", out / "modules.dat"],
                 ["--write-info", out / "code.info", out / "lines.dat", out / "branches.dat"],
                 ["--filter-type", "user", "--write-info", out / "covers.info", out / "modules.dat"],
                 ["--annotate", out / "annotated", "--annotate-min", "1", out / "modules.dat"]]
        if all(run_tool(problems, *step) is not None for step in steps):
            code, covers = read_info(out / "code.info", problems), read_info(out / "covers.info", problems)

    # Exclusions, by line number on the tool's records
    unreachable = {}
    rules = read_exclusions(Path(arguments.exclusions), sources, problems, unreachable)
    excluded = {}
    for where, by_file in rules:
        for source, lines in by_file.items():
            excluded.setdefault(source, set()).update(lines)
        if not any(set(code.get(source, ({},))[0]) & lines for source, lines in by_file.items()):
            problems.append(f"{where}: excludes no coverage point")
    per_file = {}
    for source, (lines, arms) in sorted(code.items()):
        dropped = excluded.get(source, set())
        kept = [count for line, count in lines.items() if line not in dropped]
        taken = [count for line, count in arms if line not in dropped]
        if kept or taken:
            per_file[source] = [sum(map(bool, kept)), len(kept), sum(map(bool, taken)), len(taken), len(dropped)]
    problems += [f"{source}: no coverage point, no test simulates it" for source in shipped
                 if re.search(r"^\s*module\b", (ROOT / source).read_text(errors="replace"), re.M)
                 and not per_file.get(source, [0, 0])[1]]

    # Cover points, each with its count; one that no test builds counts 0
    calls = cover_calls(shipped)
    counts = dict.fromkeys(calls, 0)
    for source, (lines, _) in covers.items():
        for line, count in lines.items():
            if (source, line) in calls:
                counts[(source, line)] = count
            else:
                problems.append(f"{source}:{line}: cover point in the counts but no cover call on its line")
    proved = {key: unreachable[(key[0], name)][0] for key, name in calls.items()
              if (key[0], name) in unreachable}
    problems += [f"{where}: cover {name} of {source} is not among the counted cover points"
                 for (source, name), (_, where) in unreachable.items() if (source, name) not in
                 {(key[0], call) for key, call in calls.items()}]
    problems += [f"{Path(key[0]).stem}.{calls[key]}: hit {counts[key]} times although unreachable ({reason})"
                 for key, reason in proved.items() if counts[key]]
    hit = sum(1 for key, count in counts.items() if count and key not in proved)
    reachable = len(counts) - len(proved)

    # Report
    per_unit = {}
    for source, figures in per_file.items():
        total = per_unit.setdefault(unit_of(source), [0, 0, 0, 0])
        total[:] = [a + b for a, b in zip(total, figures)]
    overall = [sum(figures[index] for figures in per_file.values()) for index in range(4)]
    report = [f"{'file':44} {'unit':9} {'lines':>13} {'%':>6} {'branches':>11} {'%':>6} {'excl':>5}"]
    for unit in [name for name, _ in UNITS] + ["other"]:
        report += [f"{source:44} {unit:9} {figures_row(*figures)} {figures[4]:5}"
                   for source, figures in per_file.items() if unit_of(source) == unit]
    report += ["", f"{'unit':9} {'lines':>13} {'%':>6} {'branches':>11} {'%':>6}"]
    report += [f"{unit:9} {figures_row(*figures)}" for unit, figures in per_unit.items()]
    report += [f"{'overall':9} {figures_row(*overall)}", "", f"{'cover point':44} {'unit':9} {'count':>10}"]
    for key, count in sorted(counts.items(), key=lambda item: (unit_of(item[0][0]), item[0])):
        shown = f"{count:10} unreachable, {proved[key]}" if key in proved else f"{count or 'MISSED':>10}"
        report.append(f"{Path(key[0]).stem + '.' + calls[key]:44} {unit_of(key[0]):9} {shown}")
    report += ["", f"RTL cover properties hit: {hit} of {reachable} "
               f"({len(proved)} more unreachable by an assertion)",
               f"tests read: {len(tests) - len(notes)} of {len(tests)}"]
    (out / "report.txt").write_text("\n".join(report) + "\n")
    if arguments.contributions and dats:
        ranking = run_tool(problems, "--rank", *dats)
        if ranking is not None:
            (out / "contributions.txt").write_text(ranking)

    # Verdicts
    print("\n".join(report))
    verdicts = [f"NOTE coverage: {note}" for note in notes] + [f"FAIL coverage:setup ({p})" for p in problems]
    judged = [(unit, per_unit.get(unit, [0] * 4)) for unit, _ in UNITS] + [("overall", overall)]
    judged[-1:-1] = [(unit, figures) for unit, figures in per_unit.items() if unit not in dict(UNITS)]
    for unit, figures in judged:
        for kind, part, total in (("lines", *figures[0:2]), ("branches", *figures[2:4])):
            verdict = "PASS" if total and share(part, total) >= TARGET else "FAIL"
            verdicts.append(f"{verdict} coverage:{kind}:{unit} " + (
                f"{share(part, total):.1f}% ({part} of {total}; target {TARGET:.0f}%)" if total else
                f"(no coverage point counted; target {TARGET:.0f}%)"))
    shown = ", ".join(f"{Path(source).stem}.{calls[(source, line)]}" for source, line in sorted(proved))
    verdicts.append(f"{'PASS' if counts and hit == reachable else 'FAIL'} coverage:cover_properties "
                    f"{hit} of {reachable} hit (target all)"
                    + (f"; unreachable by an assertion: {shown}" if proved else ""))
    print("\n".join(verdicts))
    print(f"coverage: report in {out / 'report.txt'}, annotated sources in {out / 'annotated'}")
    return 1 if any(line.startswith("FAIL") for line in verdicts) else 0


if __name__ == "__main__":
    sys.exit(main())
