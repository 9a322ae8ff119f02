#!/usr/bin/env python3
"""Draws the mutant lines with shuf and picks each fault from the operator list."""

import argparse
import fnmatch
import hashlib
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import common  # noqa: E402
import operators  # noqa: E402

SEED = 61027
COUNT = 30

# Identifiers of state machines, handshakes, pointers, counters and arbitration
CONTROL_WORDS = re.compile(
    r"state|fsm|valid|ready|ptr|pointer|head|tail|count|cnt|credit|grant|request|req\b|arb|rotate|"
    r"slot_q|full|empty|busy|pending|timer|wait|ack|nak|stall|phase|accept|match|free|alloc|enq|deq|"
    r"push|pop|level|turn|retry|timeout|_en\b|enable|start|done|last|first|advance|next|lock|search|"
    r"commit|seq|window|expect|replay|resend|live|armed|due|cut|strobe|addr|index|idx|todo|scan|"
    r"[+-] *1'b1",
    re.IGNORECASE,
)
RESET_CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n?i?\s*\)")


def random_source(seed, path, size=1 << 20):
    """A fixed byte stream for shuf --random-source, from the seed."""
    with open(path, "wb") as stream:
        for block in range(size // 32):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def logic_lines(text):
    """(line number, line) of the lines that may be drawn: no assertion,
    simulation-only or macro lines."""
    found = []
    skip_depth = 0
    macro_depth = 0
    reset_depth = 0
    for number, line in enumerate(text.splitlines(), start=1):
        stripped = line.strip()
        if re.match(r"`ifn?def\b", stripped):
            if skip_depth or re.match(r"`ifndef\s+SYNTHESIS\b", stripped) or "ASSERT" in stripped:
                skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if macro_depth or re.match(r"`\w+\s*\(", stripped):
            code = operators.strip_comment(line)
            macro_depth += code.count("(") - code.count(")")
            macro_depth = max(macro_depth, 0)
            continue
        # Reset branches hold only reset values, which random-start tests cover
        if reset_depth or RESET_CONDITION.match(line):
            for word in re.findall(r"\b(begin|end)\b", operators.strip_comment(line)):
                reset_depth += 1 if word == "begin" else -1
                if reset_depth <= 0:
                    reset_depth = 0
                    break
            continue
        if operators.mutations(line):
            found.append((number, line))
    return found


def added_lines(base):
    """(path, line number) of the RTL lines that the commits since base added or changed."""
    origin = common.git("merge-base", base, "HEAD").decode().strip()
    diff = common.git("diff", "--unified=0", "--no-color", "--no-renames", f"{origin}..HEAD", "--", "rtl").decode()
    found = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
            continue
        hunk = re.match(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
        if hunk and path:
            start = int(hunk.group(1))
            length = int(hunk.group(2)) if hunk.group(2) is not None else 1
            found.update((path, number) for number in range(start, start + length))
    return origin, found


def kind(line):
    return "control" if CONTROL_WORDS.search(operators.strip_comment(line)) else "data"


def quotas(sizes, total):
    """Largest-remainder split of total over the strata, in proportion to size."""
    whole = sum(sizes.values())
    shares = {key: total * size / whole for key, size in sizes.items()}
    result = {key: int(share) for key, share in shares.items()}
    for key in sorted(shares, key=lambda key: (result[key] - shares[key], key))[: total - sum(result.values())]:
        result[key] += 1
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--work", default=str(common.ROOT / "build" / "mutants" / "draw"))
    parser.add_argument("--append", action="store_true",
                        help="add --count rows to the existing table, never changing its rows")
    parser.add_argument("--kind", choices=("both", "control", "data"), default="both",
                        help="draw only control or only data lines, to keep the table's halves")
    parser.add_argument("--added-since", metavar="REV",
                        help="draw only from lines added or changed since the merge base of REV and HEAD")
    parser.add_argument("--exclude", metavar="GLOB", action="append", default=[],
                        help="leave out the RTL files that match GLOB (may be given more than once)")
    arguments = parser.parse_args()

    if common.TABLE.exists() and not arguments.append:
        print(f"{common.TABLE.relative_to(common.ROOT)} exists: later draws only append (--append)",
              file=sys.stderr)
        return 1

    work = Path(arguments.work)
    shutil.rmtree(work, ignore_errors=True)
    tree = work / "tree"
    common.export_tree(tree)
    commit = common.git("rev-parse", "--short=12", "HEAD").decode().strip()
    origin, added = (None, None)
    if arguments.added_since:
        origin, added = added_lines(arguments.added_since)

    # Candidate lines per unit and kind
    candidates = []
    for unit, globs, tests in common.UNITS:
        for path in common.unit_files(tree, globs):
            if any(fnmatch.fnmatch(path, pattern) for pattern in arguments.exclude):
                continue
            for number, line in logic_lines((tree / path).read_text()):
                if added is None or (path, number) in added:
                    candidates.append((unit, kind(line), path, number, tests))
    strata = {}
    for unit, line_kind, _, _, _ in candidates:
        strata[(unit, line_kind)] = strata.get((unit, line_kind), 0) + 1

    header, rows = ([], [])
    if arguments.append:
        header, rows = common.read_table()
    taken = {(row["file"], row["old"]) for row in rows}

    wanted = {}
    for line_kind in ("control", "data"):
        sizes = {key: size for key, size in strata.items() if key[1] == line_kind}
        if arguments.kind == "both":
            share = arguments.count // 2 if line_kind == "control" else arguments.count - arguments.count // 2
        else:
            share = arguments.count if line_kind == arguments.kind else 0
        wanted.update(quotas(sizes, share))

    # One shuf over every candidate, then fill each stratum in drawn order
    source = work / "random-source"
    random_source(arguments.seed, source)
    listing = "".join(f"{unit}\t{line_kind}\t{path}\t{number}\t{tests}\n"
                      for unit, line_kind, path, number, tests in candidates)
    shuffled = subprocess.run(["shuf", f"--random-source={source}"], input=listing, text=True,
                              capture_output=True, check=True).stdout.splitlines()

    chooser = random.Random(arguments.seed)
    baseline = {}
    # Ids of rows that left the table are never given again
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    drawn = []
    for entry in shuffled:
        unit, line_kind, path, number, tests = entry.split("\t")
        if wanted.get((unit, line_kind), 0) == 0:
            continue
        lines = (tree / path).read_text().splitlines()
        line = lines[int(number) - 1]
        builds = common.elaborations(tree, tests, path, baseline)
        if not builds:
            print(f"no build elaborates {path}", file=sys.stderr)
            return 1
        if (path, line.strip()) in taken:
            continue
        options = operators.mutations(line)
        names = sorted({name for name, _ in options}, key=[op for op, _ in operators.OPERATORS].index)
        chosen = None
        while names and chosen is None:
            name = chooser.choice(names)
            sites = [new for op, new in options if op == name]
            chooser.shuffle(sites)
            for new in sites:
                mutated = list(lines)
                mutated[int(number) - 1] = new
                (tree / path).write_text("\n".join(mutated) + "\n")
                problem = common.elaborates(tree, builds)
                (tree / path).write_text("\n".join(lines) + "\n")
                if problem is None:
                    chosen = (name, new)
                    break
                print(f"skipped {path}:{number} {name}: {problem}", file=sys.stderr)
            names.remove(name)
        if chosen is None:
            continue
        wanted[(unit, line_kind)] -= 1
        share = "in" if any(not build[1] for build in builds) else "waits"
        drawn.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": number,
                      "kind": line_kind, "operator": chosen[0], "old": line.strip(),
                      "new": chosen[1].strip(), "tests": tests, "share": share, "result": ""})
        next_id += 1
        taken.add((path, line.strip()))

    if sum(wanted.values()):
        print(f"could not fill {wanted}", file=sys.stderr)
        return 1
    if not arguments.append:
        header = [
            "# Deliberate test bugs: each row is one fault applied to a copy of the tree by",
            "# dv/mutants/run.py. None of them is ever a switch or option of the product.",
            f"# Drawn by dv/mutants/draw.py --seed {arguments.seed} from commit {commit},",
            f"# {len(candidates)} candidate lines. share 'in' runs in make mutants; 'waits'",
            "# runs once the unit's tests exist. Rows are never removed unless the fault",
            "# does not build or its line is gone; later draws only append.",
        ]
    else:
        since = f" --added-since {arguments.added_since}" if arguments.added_since else ""
        since += "".join(f" --exclude {pattern}" for pattern in arguments.exclude)
        header.append(f"# Appended by dv/mutants/draw.py --append --seed {arguments.seed} "
                      f"--count {arguments.count} --kind {arguments.kind}{since} from commit {commit}"
                      + (f", lines added since {origin[:12]}, {len(candidates)} candidate lines" if origin else ""))
    common.write_table(header, rows + drawn)
    for key in sorted(strata):
        print(f"{key[0]:10} {key[1]:8} {strata[key]:5} candidates")
    print(f"{len(drawn)} rows written to {common.TABLE.relative_to(common.ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
