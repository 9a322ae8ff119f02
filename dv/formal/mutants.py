#!/usr/bin/env python3
"""Runs the stage checks on copies of the RTL with one planted fault each.

Every row of mutants.tsv names a check, a file and one piece of text to
replace. The copy and a copy of the check's .sby file go into
BUILD/formal/mutants/NAME. The check must not pass on the copy, and a
bounded run of the same task from reset (when the row gives a depth) reports
the step of its counterexample. One PASS or FAIL line is printed per row.
"""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, check, path, text, replacement, depth = line.split("\t")
        rows.append(dict(name=name, check=check, file=path, text=text,
                         replacement=replacement, depth=int(depth)))
    return rows


def sby_copy(source, task, mutant_file, copy_path, bmc_depth):
    """The check's .sby file with absolute paths, the mutated file, and for a
    bounded run its own [options]."""
    lines = source.read_text().splitlines()
    section = None
    out = []
    for line in lines:
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            section = header.group(1)
            out.append(line)
            if section == "options" and bmc_depth:
                out += ["mode bmc", f"depth {bmc_depth}", ""]
            continue
        if section == "options" and bmc_depth:
            continue
        if section == "files" and line.strip():
            entry = line.strip()
            if entry == mutant_file:
                out.append(str(copy_path))
            else:
                out.append(str(ROOT / entry))
            continue
        out.append(line)
    return "\n".join(out) + "\n"


def run_sby(sby_file, task, work, limit):
    shutil.rmtree(work, ignore_errors=True)
    start = time.time()
    try:
        subprocess.run(["sby", "-f", str(sby_file), task, "-d", str(work)],
                       cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"),
                       stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                       timeout=limit)
    except subprocess.TimeoutExpired:
        return "TIMEOUT", "", time.time() - start
    log = work / "logfile.txt"
    text = log.read_text() if log.exists() else ""
    status = re.findall(r"DONE \((\w+)", text)
    return (status[-1] if status else "no result"), text, time.time() - start


def task_depth(sby_file, task):
    """The depth that the task's [options] give, else the file's, else sby's 20."""
    depth = None
    section = None
    for line in sby_file.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section != "options":
            continue
        found = re.match(rf"^(?:{re.escape(task)}: )?depth (\d+)", line)
        if found and (depth is None or line.startswith(f"{task}:")):
            depth = int(found.group(1))
    return depth or 20


def failed_properties(text):
    """Names of the failed assertions in sby's summary, the last part of each
    hierarchical name."""
    return sorted(set(re.findall(r"failed assertion \S+\.(\w+) at", text)))


def failing_step(text):
    step = None
    for line in text.splitlines():
        found = re.search(r"(?:Checking assertions|Trying induction) in step (\d+)", line)
        if found:
            step = int(found.group(1))
        if "BMC failed" in line or "Assert failed" in line:
            return step
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="*")
    parser.add_argument("--timeout", type=int, default=1800)
    arguments = parser.parse_args()

    failed = 0
    for row in read_rows():
        if not fnmatch.fnmatch(row["name"], arguments.only):
            continue
        file_name, task = row["check"].split(".", 1)
        label = f"formal-mutant:{row['name']} ({file_name}-{task})"
        work = (ROOT / arguments.build / "formal" / "mutants" / row["name"]).resolve()
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)

        source = (ROOT / row["file"]).read_text()
        if source.count(row["text"]) != 1:
            print(f"FAIL {label}: the text to replace is not found once in {row['file']}")
            failed = 1
            continue
        copy_path = work / Path(row["file"]).name
        copy_path.write_text(source.replace(row["text"], row["replacement"]))

        sby_source = ROOT / "dv" / "formal" / f"{file_name}.sby"
        prove_sby = work / f"{file_name}.sby"
        prove_sby.write_text(sby_copy(sby_source, task, row["file"], copy_path, 0))
        status, text, seconds = run_sby(prove_sby, task, work / "prove", arguments.timeout)
        names = ", ".join(failed_properties(text)) or "no property named"
        verdict = f"check {status} ({names}"
        if status == "UNKNOWN":
            verdict += f", induction step of depth {task_depth(sby_source, task)}"
        elif status == "FAIL":
            verdict += f", base case step {failing_step(text)}"
        verdict += f", {seconds:.0f} s)"

        # PASS of the check on the copy means the fault went unseen, and a
        # time-out or an error says nothing either way
        caught = status in ("FAIL", "UNKNOWN") and failed_properties(text)
        if row["depth"]:
            bmc_sby = work / f"{file_name}_bmc.sby"
            bmc_sby.write_text(sby_copy(sby_source, task, row["file"], copy_path, row["depth"]))
            status, text, seconds = run_sby(bmc_sby, task, work / "bmc", arguments.timeout)
            step = failing_step(text)
            names = ", ".join(failed_properties(text)) or "no property named"
            if status == "FAIL":
                verdict += f"; from reset {names} at step {step} ({seconds:.0f} s)"
                caught = True
            else:
                verdict += f"; from reset {status} to depth {row['depth']} ({seconds:.0f} s)"
        if caught:
            print(f"PASS {label}: caught, {verdict}")
        else:
            print(f"FAIL {label}: not caught, {verdict}")
            failed = 1
    return failed


if __name__ == "__main__":
    sys.exit(main())
