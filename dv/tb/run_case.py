#!/usr/bin/env python3
"""Runs one back-to-back case: stimulus from the reference model, the simulation, then the model's check.

Usage: run_case.py FOLDER -- SIMULATOR COMMAND ... +case=NAME [+case_rounds=N] [+tx_only]

The simulator command is run as given, with +case_dir=FOLDER/case added. NAME is a scenario in
dv/tests/cases/ (without .json) or a path to one. +case_rounds shortens the scenario, and +tx_only
checks the transmit side alone (strobes, ingest, lanes and every segment) for a run built with
KSC_TB_TX_ONLY. TEST PASSED is printed only if the testbench and the model both passed.
"""

import json
import os
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
MODEL = ROOT / "dv" / "model"
CASES = ROOT / "dv" / "tests" / "cases"
TESTBENCH_LINE = "TESTBENCH PASSED"


def plusarg(command, name):
    prefix = f"+{name}="
    values = [word[len(prefix):] for word in command if word.startswith(prefix)]
    return values[-1] if values else None


def resolve_case(name, folder, rounds):
    path = Path(name)
    if not path.suffix:
        path = CASES / f"{name}.json"
    elif not path.is_absolute():
        path = ROOT / path
    if not path.is_file():
        raise FileNotFoundError(f"no scenario {path}")
    if rounds is None:
        return path
    scenario = json.loads(path.read_text())
    scenario["rounds"] = int(rounds)
    derived = folder / "case.json"
    derived.write_text(json.dumps(scenario, indent=1) + "\n")
    return derived


def simulate(command, case_dir):
    """Runs the simulator, passing its output through; returns (exit status, testbench line seen)."""
    seen = False
    process = subprocess.Popen(command + [f"+case_dir={case_dir}"], cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    for line in process.stdout:
        sys.stdout.write(line)
        if line.strip() == TESTBENCH_LINE:
            seen = True
    sys.stdout.flush()
    return process.wait(), seen


def check_transmit_only(case, case_dir):
    """Transmit side of the model's check: strobes, ingest, the sent lanes and every segment."""
    sys.path.insert(0, str(MODEL))
    import ksc_check
    import ksc_scenario

    scenario = ksc_scenario.load(str(case))
    checker = ksc_check.Checker(scenario, str(case_dir))
    try:
        checker.load()
        checker.check_strobes()
        checker.check_ingest()
        checker.run_tx()
        checker.check_lanes()
    except ksc_check.CheckError as error:
        print(f"MODEL CHECK FAILED: {error}")
        return False
    expected = sum(len(epoch.segments) for epochs in checker.epochs.values() for epoch in epochs)
    sent = sum(1 for epochs in checker.epochs.values() for epoch in epochs for segment in epoch.segments
               if segment.copies)
    print(f"{scenario['name']} (transmit side only):")
    print(f"  blocks parsed         {checker.stats['blocks']}")
    print(f"  segments expected     {expected}, found on the lanes {sent}")
    print(f"  segments clean / hit  {checker.clean_copies} / {checker.hit_copies}")
    print(f"  control segments      {checker.stats['control_segments']}")
    print(f"  drops sent            {checker.stats['drops_sent']}")
    for note in checker.notes:
        print(f"  note: {note}")
    if checker.errors:
        for text in checker.errors[:40]:
            print(f"ERROR: {text}")
        print(f"MODEL CHECK FAILED: {len(checker.errors)} mismatches")
        return False
    if expected == 0:
        print("MODEL CHECK FAILED: the case sent no segment to check")
        return False
    print("MODEL CHECK PASSED")
    return True


def main():
    arguments = sys.argv[1:]
    if len(arguments) < 3 or arguments[1] != "--":
        print(__doc__)
        print("TEST FAILED (bad arguments)")
        return 1
    folder = Path(arguments[0]).resolve()
    command = arguments[2:]
    name = plusarg(command, "case")
    if name is None:
        print("TEST FAILED (the command has no +case=NAME)")
        return 1
    folder.mkdir(parents=True, exist_ok=True)
    case_dir = folder / "case"
    try:
        case = resolve_case(name, folder, plusarg(command, "case_rounds"))
    except (FileNotFoundError, ValueError) as error:
        print(f"TEST FAILED ({error})")
        return 1

    generate = subprocess.run([sys.executable, str(MODEL / "ksc_model.py"), "gen", str(case), str(case_dir)],
                              cwd=ROOT)
    if generate.returncode != 0:
        print(f"TEST FAILED (stimulus generation exit status {generate.returncode})")
        return 1

    status, seen = simulate(command, case_dir)

    if "+tx_only" in command:
        model_ok = check_transmit_only(case, case_dir)
    else:
        verdict = subprocess.run([sys.executable, str(MODEL / "ksc_model.py"), "check", str(case),
                                  str(case_dir)], cwd=ROOT)
        model_ok = verdict.returncode == 0

    reasons = []
    if status != 0:
        reasons.append(f"simulator exit status {status}")
    if not seen:
        reasons.append(f"no '{TESTBENCH_LINE}' line")
    if not model_ok:
        reasons.append("model check failed")
    if reasons:
        print(f"TEST FAILED ({', '.join(reasons)})")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
