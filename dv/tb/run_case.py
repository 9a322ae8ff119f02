#!/usr/bin/env python3
"""Runs one back-to-back case by hand, as the test runner does for a test line with case=.

Usage: run_case.py [--rounds N] [--tx-only] SCENARIO.json FOLDER -- SIMULATOR COMMAND ...

The reference model writes the stimulus into FOLDER/case, the simulator command runs with
+case=FOLDER/case added, and the model checks the dumps. --rounds shortens the scenario, for
bring-up. --tx-only checks the transmit side alone (strobes, ingest, the sent lanes and every
segment) for a run built with KSC_TB_TX_ONLY, in which the receiver is a stand-in. The last line
is CASE PASSED only if the simulator exited with 0, the testbench printed TEST PASSED and the
model check passed.
"""

import argparse
import json
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
MODEL = ROOT / "dv" / "model"
CLOSING_LINE = "TEST PASSED"


def shortened(case, folder, rounds):
    scenario = json.loads(case.read_text())
    scenario["rounds"] = rounds
    derived = folder / "scenario.json"
    derived.write_text(json.dumps(scenario, indent=1) + "\n")
    return derived


def simulate(command, case_dir):
    """Runs the simulator with its output passed through; returns (exit status, closing line seen)."""
    seen = False
    process = subprocess.Popen(command + [f"+case={case_dir}"], cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace")
    for line in process.stdout:
        sys.stdout.write(line)
        seen = seen or line.strip() == CLOSING_LINE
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
    segments = [segment for epochs in checker.epochs.values() for epoch in epochs for segment in epoch.segments]
    found = sum(1 for segment in segments if segment.copies)
    print(f"{scenario['name']} (transmit side only):")
    print(f"  blocks parsed         {checker.stats['blocks']}")
    print(f"  segments expected     {len(segments)}, found on the lanes {found}")
    print(f"  segments clean / hit  {checker.clean_copies} / {checker.hit_copies}")
    print(f"  control segments      {checker.stats['control_segments']}")
    print(f"  drops sent            {checker.stats['drops_sent']}")
    print(f"  lost to a reset       {checker.stats['lost_to_reset']}")
    for note in checker.notes:
        print(f"  note: {note}")
    if checker.errors:
        for text in checker.errors[:40]:
            print(f"ERROR: {text}")
        print(f"MODEL CHECK FAILED: {len(checker.errors)} mismatches")
        return False
    if not segments:
        print("MODEL CHECK FAILED: the case sent no segment to check")
        return False
    print("MODEL CHECK PASSED")
    return True


def main():
    if "--" not in sys.argv:
        print(__doc__)
        print("CASE FAILED (no simulator command after --)")
        return 1
    split = sys.argv.index("--")
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rounds", type=int)
    parser.add_argument("--tx-only", action="store_true")
    parser.add_argument("case")
    parser.add_argument("folder")
    arguments = parser.parse_args(sys.argv[1:split])
    command = sys.argv[split + 1:]

    case = Path(arguments.case).resolve()
    folder = Path(arguments.folder).resolve()
    if not case.is_file():
        print(f"CASE FAILED (no scenario {case})")
        return 1
    folder.mkdir(parents=True, exist_ok=True)
    if arguments.rounds is not None:
        case = shortened(case, folder, arguments.rounds)
    case_dir = folder / "case"

    generate = subprocess.run([sys.executable, str(MODEL / "ksc_model.py"), "gen", str(case), str(case_dir)],
                              cwd=ROOT)
    if generate.returncode != 0:
        print(f"CASE FAILED (stimulus generation exit status {generate.returncode})")
        return 1

    # Targeted events are placed from a probe run of the same case
    for _stage in range(3):
        if not (case_dir / "unresolved.txt").exists():
            break
        simulate(command, case_dir)
        resolved = subprocess.run([sys.executable, str(MODEL / "ksc_model.py"), "resolve", str(case),
                                   str(case_dir)], cwd=ROOT)
        if resolved.returncode != 0:
            print("CASE FAILED (targeted events could not be placed)")
            return 1
        case = case_dir / "resolved.json"
    if (case_dir / "unresolved.txt").exists():
        print("CASE FAILED (targeted events still unresolved after three probe runs)")
        return 1

    status, seen = simulate(command, case_dir)

    if arguments.tx_only:
        model_ok = check_transmit_only(case, case_dir)
    else:
        verdict = subprocess.run([sys.executable, str(MODEL / "ksc_model.py"), "check", str(case),
                                  str(case_dir)], cwd=ROOT)
        model_ok = verdict.returncode == 0

    reasons = []
    if status != 0:
        reasons.append(f"simulator exit status {status}")
    if not seen:
        reasons.append(f"no '{CLOSING_LINE}' line")
    if not model_ok:
        reasons.append("model check failed")
    if reasons:
        print(f"CASE FAILED ({', '.join(reasons)})")
        return 1
    print("CASE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
