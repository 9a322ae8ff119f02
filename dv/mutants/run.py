#!/usr/bin/env python3
"""Runs the mutants of mutants.tsv, each on its own copy of the committed tree."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import common  # noqa: E402

RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN) test:(\S+)(?: \((.*)\))?$")
KILLER = re.compile(r"^killed by (\S+)")


def run_tests(tree, globs, output, jobs, timeout):
    """Runs make test on the blank-separated globs in tree; returns name -> (status, reason),
    or a string when the run itself could not finish."""
    results = {}
    command = ["make", "--no-print-directory", "-C", str(tree), "test", f"TESTS={globs}",
               f"BUILD={output}", f"TEST_JOBS={jobs}"]
    try:
        process = subprocess.run(command, capture_output=True, text=True, timeout=timeout,
                                 start_new_session=True)
    except subprocess.TimeoutExpired:
        return f"wall-clock limit of {timeout} s reached"
    for line in process.stdout.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            results[match.group(2)] = (match.group(1), match.group(3) or "")
    return results


def reuse_baseline(path, commit, wanted):
    """Results of a make test on this commit's exact tree, as run_tests writes them.

    Returns name -> (status, reason) when the file covers every wanted test, else None.
    """
    if not path or not path.is_file():
        return None
    header = {}
    results = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key in ("commit", "clean", "options"):
            header[key] = value
        elif key in ("PASS", "FAIL"):
            results[value] = (key, "")
    expected_options = "case-args= timeout-scale=1.0"
    if header.get("commit") != commit or header.get("clean") != "yes" or \
            header.get("options") != expected_options:
        return None
    if any(name not in results for name in wanted):
        return None
    return {name: results[name] for name in wanted}


def find_line(lines, row):
    """Index of the row's old line: at its number, else the nearest exact copy."""
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    copies = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not copies:
        return None
    return min(copies, key=lambda index: abs(index - number))


def recorded_killer(row, wanted):
    """The test that the table records as the row's first kill, when it still passes clean."""
    match = KILLER.match(row.get("result", ""))
    if match and match.group(1) in wanted:
        return match.group(1)
    return None


def prepare_mutant(row, clean, work, passing, elaborated):
    """Writes the faulty copy; returns (tree, tests to run) or the reason it can't run."""
    tree = work / row["id"] / "tree"
    shutil.rmtree(work / row["id"], ignore_errors=True)
    shutil.copytree(clean, tree, ignore=lambda folder, names: ["build"] if Path(folder) == clean else [])

    path = tree / row["file"]
    if not path.is_file():
        return f"not run: {row['file']} is gone"
    lines = path.read_text().splitlines()
    index = find_line(lines, row)
    if index is None:
        return f"not run: line gone from {row['file']}"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")

    builds = common.elaborations(clean, row["tests"], row["file"], elaborated)
    if not builds:
        return "not run: no build elaborates on the clean tree"
    for filelist in {build[0] for build in builds}:
        target = tree / filelist
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy(clean / filelist, target)
    problem = common.elaborates(tree, builds)
    if problem:
        return f"not run: does not build ({problem})"

    wanted = [name for name in passing if any(fnmatch.fnmatch(name, glob) for glob in row["tests"].split())]
    if not wanted:
        return f"not run: no test of {row['tests']} passes on the clean tree"
    return tree, wanted


def judge(wanted, results):
    """Returns (killed, result text) from the results of the wanted tests."""
    if isinstance(results, str):
        return False, f"not run: {results}"
    missing = [name for name in wanted if name not in results]
    failed = [name for name in wanted if name in results and results[name][0] == "FAIL"
              and not results[name][1].startswith("timed out")]
    timed_out = [name for name in wanted if name in results and results[name][1].startswith("timed out")]
    if failed:
        first = results[failed[0]][1].split(";")[0]
        more = f" and {len(failed) - 1} more" if len(failed) > 1 else ""
        return True, f"killed by {failed[0]}{more} ({first})"
    if timed_out:
        return False, f"not run: {', '.join(timed_out)} timed out"
    if missing:
        return False, f"not run: no result for {', '.join(missing)}"
    return False, f"survived {len(wanted)} tests"


def first_pass(row, tree, wanted, work, timeout):
    """Runs the recorded killer alone on one core; returns (killed, text) or None to go on."""
    killer = recorded_killer(row, wanted)
    if not killer:
        return None
    killed, text = judge([killer], run_tests(tree, killer, work / row["id"] / "first", 1, timeout))
    if killed or text.startswith("not run"):
        return killed, text
    return None


def full_pass(row, tree, wanted, work, jobs, timeout):
    """Runs every wanted test but the recorded killer, which has already passed on the copy."""
    killer = recorded_killer(row, wanted)
    rest = [name for name in wanted if name != killer]
    if not rest:
        return False, f"survived {len(wanted)} tests"
    killed, text = judge(rest, run_tests(tree, " ".join(rest), work / row["id"] / "out", jobs, timeout))
    if not killed and text.startswith("survived"):
        text = f"survived {len(wanted)} tests"
    return killed, text


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants", help="work folder")
    parser.add_argument("--only", default="*", help="blank-separated globs on the mutant ids")
    parser.add_argument("--all", action="store_true", help="also run rows whose share waits")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--record", action="store_true", help="write the results into mutants.tsv")
    parser.add_argument("--baseline", help="results.txt of a make test run; used for the clean tree "
                        "when it ran on the committed tree and holds every test the mutants need")
    arguments = parser.parse_args()

    work = Path(arguments.build)
    if not work.is_absolute():
        work = common.ROOT / work
    try:
        header, rows = common.read_table()
    except OSError as error:
        print(f"FAIL mutant:setup (cannot read the table: {error.strerror})")
        return 1
    selected = [row for row in rows if any(fnmatch.fnmatch(row["id"], glob) for glob in arguments.only.split())
                and (arguments.all or row["share"] == "in")]
    if not selected:
        print(f"FAIL mutant:setup (no mutant matches {arguments.only})")
        return 1

    # Clean copy and the tests that pass on it
    clean = work / "clean"
    shutil.rmtree(clean, ignore_errors=True)
    try:
        common.export_tree(clean)
    except subprocess.CalledProcessError as error:
        print(f"FAIL mutant:setup (cannot copy the tree: {error.stderr.decode().strip()})")
        return 1
    globs = " ".join(sorted({glob for row in selected for glob in row["tests"].split()}))
    full_commit = common.git("rev-parse", "HEAD").decode().strip()
    wanted = common.matching_tests(common.read_tests(clean), globs)
    baseline = reuse_baseline(Path(arguments.baseline) if arguments.baseline else None, full_commit,
                              wanted)
    source = f"results of make test in {arguments.baseline}"
    if baseline is None:
        baseline = run_tests(clean, globs, work / "clean-out", arguments.jobs, arguments.timeout * 2)
        source = "its own run"
    if isinstance(baseline, str):
        print(f"FAIL mutant:setup (clean run: {baseline})")
        return 1
    passing = sorted(name for name, (status, _) in baseline.items() if status == "PASS")
    commit = full_commit[:12]
    print(f"clean tree at {commit}: {len(passing)} of {len(baseline)} tests pass ({source})", flush=True)

    # Each row runs its recorded killer first, one core per row, and its other tests only when it
    # survives that one
    started = time.monotonic()
    elaborated = {}
    decided = {}
    trees = {}
    for row in selected:
        prepared = prepare_mutant(row, clean, work, passing, elaborated)
        if isinstance(prepared, str):
            decided[row["id"]] = (False, prepared)
        else:
            trees[row["id"]] = prepared
    first_rows = [row for row in selected if row["id"] in trees]
    with ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        firsts = {row["id"]: pool.submit(first_pass, row, *trees[row["id"]], work, arguments.timeout)
                  for row in first_rows}
        for name, job in firsts.items():
            if job.result() is not None:
                decided[name] = job.result()
    print(f"mutants: recorded killers run in {time.monotonic() - started:.0f} s, "
          f"{len(trees) - sum(name in decided for name in trees)} rows go on to their other tests",
          flush=True)
    for row in first_rows:
        if row["id"] not in decided:
            row_started = time.monotonic()
            decided[row["id"]] = full_pass(row, *trees[row["id"]], work, arguments.jobs, arguments.timeout)
            print(f"mutants: {row['id']} ran its other tests in {time.monotonic() - row_started:.0f} s",
                  flush=True)

    failures = 0
    results = []
    for row in selected:
        killed, text = decided[row["id"]]
        # A survivor that the table records as proved equivalent or waived (each with its proof
        # or reason in proofs.rst or mutants.rst) is reported as such, not as a failure
        recorded = row.get("result", "")
        settled = "proved equivalent" in recorded or "waived" in recorded
        if killed:
            verdict = "PASS"
        elif settled and not text.startswith("not run"):
            verdict = "EQUIVALENT" if "proved equivalent" in recorded else "WAIVED"
        else:
            verdict = "FAIL"
        failures += verdict == "FAIL"
        print(f"{verdict} mutant:{row['id']} ({row['unit']}, {row['file']}:{row['line']}: {text})", flush=True)
        results.append((row["id"], recorded if verdict in ("EQUIVALENT", "WAIVED") else text))
        shutil.rmtree(work / row["id"] / "tree", ignore_errors=True)

    (work / "results.tsv").write_text("".join(f"{name}\t{text}\n" for name, text in results))
    if arguments.record:
        found = dict(results)
        for row in rows:
            if row["id"] in found:
                row["result"] = found[row["id"]]
        common.write_table(header, rows)
    print(f"mutants: {len(selected)} run, {failures} survived without a proof or waiver, or not run "
          f"({time.monotonic() - started:.0f} s)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
