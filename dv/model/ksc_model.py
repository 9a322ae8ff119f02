#!/usr/bin/env python3
"""Kagu-SCL reference model: stimulus generation and dump checking for the back-to-back testbench."""

import argparse
import json
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import ksc_check  # noqa: E402
import ksc_scenario  # noqa: E402
import ksc_target  # noqa: E402


def command_gen(args):
    sc = ksc_scenario.load(args.case)
    out = ksc_scenario.generate(sc, args.outdir)
    beats = sum(len(b) for b in out["beats"])
    print(f"{sc['name']}: {sc['rounds']} rounds, {len(sc['patches'])} patches, {beats} beats, "
          f"{len(out['apb'])} APB operations, {len(out['channel'])} channel events, "
          f"first strobe at cycle {sc['first_strobe']}, end at cycle {sc['end_cycle']}")
    return 0


def leave(status):
    """Ends the process at once. Freeing the checker's objects one by one takes minutes after a
    long run, and nothing is left to write."""
    sys.stdout.flush()
    sys.stderr.flush()
    os._exit(status)


def command_check(args):
    sc = ksc_scenario.load(args.case)
    checker = ksc_check.Checker(sc, args.outdir)
    try:
        lines = checker.run()
    except ksc_check.CheckError as exc:
        print(f"MODEL CHECK FAILED: {exc}")
        leave(1)
    print(f"{sc['name']}:")
    for line in lines:
        print(f"  {line}")
    for note in checker.notes:
        print(f"  note: {note}")
    if checker.errors:
        shown = checker.errors[:args.max_errors]
        for text in shown:
            print(f"ERROR: {text}")
        if len(checker.errors) > len(shown):
            print(f"ERROR: ... {len(checker.errors) - len(shown)} more")
        print(f"MODEL CHECK FAILED: {len(checker.errors)} mismatches")
        leave(1)
    print("MODEL CHECK PASSED")
    leave(0)


def command_resolve(args):
    """Places the targeted events of a case from the probe run's dumps and writes resolved.json."""
    try:
        derived, final, notes = ksc_target.resolve(args.case, args.outdir)
    except (ksc_scenario.ScenarioError, ksc_check.CheckError, KeyError) as exc:
        print(f"RESOLVE FAILED: {exc}")
        return 1
    for note in notes:
        print(note)
    path = os.path.join(args.outdir, "resolved.json")
    with open(path, "w") as handle:
        handle.write(json.dumps(derived, indent=1) + "\n")
    sc = ksc_scenario.load(path)
    ksc_scenario.generate(sc, args.outdir)
    print(f"resolved into {path}" + ("" if final else ", another probe run is needed"))
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen", help="write the stimulus files of a scenario")
    gen.add_argument("case")
    gen.add_argument("outdir")
    check = sub.add_parser("check", help="check the dump files of a run")
    check.add_argument("case")
    check.add_argument("outdir")
    check.add_argument("--max-errors", type=int, default=40)
    resolve = sub.add_parser("resolve", help="place targeted events from a probe run's dumps")
    resolve.add_argument("case")
    resolve.add_argument("outdir")
    args = parser.parse_args()
    if args.command == "resolve":
        return command_resolve(args)
    if args.command == "gen":
        return command_gen(args)
    return command_check(args)


if __name__ == "__main__":
    sys.exit(main())
