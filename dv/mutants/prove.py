#!/usr/bin/env python3
"""Proves a surviving mutant equivalent to the clean RTL of its module with eqy."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import common  # noqa: E402
import run  # noqa: E402


def expand(tree, filelist):
    """Source files and include folders of a file list, nested lists included."""
    files, folders = [], []
    for line in (tree / filelist).read_text().splitlines():
        entry = line.split("//", 1)[0].strip()
        if not entry:
            continue
        if entry.startswith("-f "):
            more_files, more_folders = expand(tree, entry[3:].strip())
            files += more_files
            folders += more_folders
        elif entry.startswith("+incdir+"):
            folders.append(entry[len("+incdir+"):])
        elif not entry.startswith(("+", "-")):
            files.append(entry)
    return files, folders


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant", help="id in mutants.tsv")
    parser.add_argument("--build", default="build/mutants/eqy")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--nomatch", action="append", default=[],
                        help="net pattern left unmatched, for a net that differs only where it is unused")
    arguments = parser.parse_args()

    _, rows = common.read_table()
    row = next((row for row in rows if row["id"] == arguments.mutant), None)
    if row is None:
        print(f"FAIL equivalence:{arguments.mutant} (no such mutant)")
        return 1
    work = (common.ROOT / arguments.build / row["id"]).resolve()
    shutil.rmtree(work, ignore_errors=True)
    gold, gate = work / "gold", work / "gate"
    common.export_tree(gold)

    # Gate: the clean tree with the one line changed
    shutil.copytree(gold, gate)
    lines = (gate / row["file"]).read_text().splitlines()
    index = run.find_line(lines, row)
    if index is None:
        print(f"FAIL equivalence:{row['id']} (line gone from {row['file']})")
        return 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    (gate / row["file"]).write_text("\n".join(lines) + "\n")

    builds = common.elaborations(gold, row["tests"], row["file"], {})
    if not builds:
        print(f"FAIL equivalence:{row['id']} (no build elaborates)")
        return 1
    files, folders = expand(gold, builds[0][0])
    top = re.search(r"^\s*module\s+(\w+)", (gold / row["file"]).read_text(), re.MULTILINE).group(1)

    def sources(tree):
        return " ".join([f"-I {tree / folder}" for folder in folders] +
                        [str(tree / name) for name in files] + [f"--top {top}"])

    template = (Path(__file__).resolve().parent / "equivalence.eqy").read_text()
    config = work / f"{row['id']}.eqy"
    text = template.format(gold=sources(gold), gate=sources(gate), top=top)
    if arguments.nomatch:
        text += f"\n[match {top}]\n"
        for pattern in arguments.nomatch:
            text += f"gold-nomatch {pattern}\ngate-nomatch {pattern}\n"
    config.write_text(text)
    log = work / "eqy.log"
    environment = dict(os.environ, TMPDIR="/tmp")
    with open(log, "w") as output:
        status = subprocess.run(["eqy", "-f", "-j", str(arguments.jobs), "-d", str(work / "eqy"), str(config)],
                                cwd=work, stdout=output, stderr=subprocess.STDOUT, env=environment).returncode
    proved = status == 0 and "Successfully proved designs equivalent" in log.read_text()
    verdict = "PASS" if proved else "FAIL"
    print(f"{verdict} equivalence:{row['id']} ({top}, exit status {status}; log: {log.relative_to(common.ROOT)})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
