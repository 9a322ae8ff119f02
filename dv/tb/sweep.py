#!/usr/bin/env python3
"""Density sweep, latency run and acceptance runs at full width (8 links, 8 ports), outside CI.

Usage: sweep.py density --build DIR [--jobs N] [--rounds N] [--lanes 2,1] [--points LIST] [--pair MODE] [--share F]
       sweep.py latency --build DIR [--rounds N] [--pair MODE] [--share F]
       sweep.py accept --build DIR [--jobs N] [--only GLOBS] [--pair MODE] [--share F]
       sweep.py pairstats --build DIR [--jobs N] [--rounds N] [--points LIST] [--share F]
       sweep.py write-cases

The simulator command comes from TEST_RUN_CMD (and TEST_BUILD_CMD) as for the test runner, so run
these through make sweep, make latency and make accept. Every line that ends a check is PASS or FAIL.
"""

import argparse
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ksc_perf  # noqa: E402

MODEL = ROOT / "dv" / "model" / "ksc_model.py"
RUNNER = ROOT / "dv" / "run_tests.py"
CASES = ROOT / "dv" / "tests" / "cases"
ACCEPT_LIST = "dv/tb/accept.list"
FILELIST = "dv/tb/tb_top.f"
TOP = "tb_ksc_top"
TARGETS = {2: 0.04, 1: 0.02}
STEP = 0.005
CEILING = 0.10
POINT_TIMEOUT = 5400
GENERATOR_NOTE = "Written by dv/tb/sweep.py write-cases."

# Reconstruction pace: RICE2 at the density where it is the shortest coding, nine patches per link
# so that each port stays inside its beat budget, and a longer period for the same reason
PACE = {"density": 0.2, "patches": 9, "period": 1000, "latency": 700, "rounds": 100}

# Release records that the sweep table counts
TABLE_RECORDS = ("LATE", "DROPPED", "MISSING")

# Pair coding of the full-width points: the mode and the measurement-error share of the noise, with
# NAK_WAIT = 2D + 128 for the full-width channel delay of 40 cycles
PAIR_DELAY = 40
PAIR_SHARE = 0.5
PAIRSTATS_DENSITIES = (0.01, 0.02, 0.04)
VARIANT = {}


def with_variant(scenario):
    """The scenario with the pair mode and noise that --pair and --share ask for."""
    if not VARIANT:
        return scenario
    scenario.update(VARIANT)
    if VARIANT.get("pair", "off") != "off":
        scenario["nak_wait"] = 2 * PAIR_DELAY + 128
    scenario["name"] += f"_pair_{VARIANT.get('pair', 'off')}"
    if "measurement_share" in VARIANT:
        scenario["name"] += f"_m{round(100 * VARIANT['measurement_share']):02d}"
    return scenario


def density_case(lanes, density, rounds):
    percent = round(density * 1000)
    return with_variant(ksc_perf.full_width(
        f"density_8link_{lanes}lane_{percent:03d}", 2000 + 100 * lanes + percent, rounds, lanes, density,
        checks={"strict_timing": True, "all_delivered": True},
        description=f"Density point at full width: 16 patches at distance 25 on each of 8 links, "
                    f"{lanes} lane(s), density {density:.3f}"))


def pace_case(rounds=PACE["rounds"]):
    return with_variant(ksc_perf.full_width(
        "density_8link_rice2_pace", 2900, rounds, 2, PACE["density"], patches=PACE["patches"], mode="rice",
        period=PACE["period"], latency=PACE["latency"],
        checks={"strict_timing": True, "all_delivered": True, "coding": "RICE2"},
        description="Forced RICE at a density where every payload is RICE2, two lanes full on every link"))


def latency_case(rounds=2000):
    return with_variant(ksc_perf.full_width(
        "latency_8link_2lane_010", 3100, rounds, 2, 0.01,
        checks={"strict_timing": True, "all_delivered": True, "latency_target": 96},
        description="Latency at 1% on two lanes, 16 patches at distance 25 per link spread over the 8 ports"))


def cores():
    """CPUs this process may run on, which is what nproc prints."""
    return len(os.sched_getaffinity(0))


def command(template, build, folder, seed, plusargs):
    fields = {"filelist": FILELIST, "top": TOP, "seed": str(seed), "dir": str(folder), "build_dir": str(build),
              "compile_args": "", "run_args": " ".join(plusargs), "module": "", "random_init_compile": "",
              "random_init_run": ""}
    for key, value in fields.items():
        template = template.replace("{" + key + "}", value)
    return shlex.split(template)


def build_once(folder):
    """Compiles the testbench once for every point when the simulator has a separate build step."""
    template = os.environ.get("TEST_BUILD_CMD", "")
    if not os.environ.get("TEST_RUN_CMD", "").strip():
        raise RuntimeError("TEST_RUN_CMD is not set; run this through make")
    if not template.strip():
        return
    folder.mkdir(parents=True, exist_ok=True)
    reason = step(command(template, folder, folder, 1, []), folder / "build.log", POINT_TIMEOUT)
    if reason:
        raise RuntimeError(f"testbench build: {reason} (log: {folder / 'build.log'})")


def step(command, log, timeout):
    """Runs one command into a log; returns None on exit 0, or the reason it failed."""
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return f"cannot start {command[0]}: {error.strerror}"
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # The simulator may have started helpers of its own, so the whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return f"timed out after {timeout} s"
    if code < 0:
        return f"killed by signal {-code}"
    return None if code == 0 else f"exit status {code}"


def has_line(path, text):
    return text in (line.strip() for line in Path(path).read_text(errors="replace").splitlines())


def restarts(log):
    """How often the simulator started the run again after a fault of its own, from the note that
    TEST_RESTART_NOTE gives; None when the simulator has no such note or the log is missing."""
    note = os.environ.get("TEST_RESTART_NOTE", "").strip()
    if not note or not Path(log).is_file():
        return None
    return sum(1 for line in Path(log).read_text(errors="replace").splitlines() if line.startswith(note))


def restart_text(log):
    count = restarts(log)
    return f", simulator restarted {count}x" if count else ""


def run_point(scenario, folder, build, plusargs=()):
    """Generates, simulates and checks one scenario; returns (passed, reason, check log lines)."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    case = folder / "scenario.json"
    case.write_text(json.dumps(scenario, indent=1) + "\n")
    case_dir = folder / "case"
    started = time.monotonic()
    reason = step([sys.executable, str(MODEL), "gen", str(case), str(case_dir)], folder / "gen.log",
                  POINT_TIMEOUT)
    if reason:
        return False, f"stimulus: {reason}", []
    run = command(os.environ["TEST_RUN_CMD"], build, folder, scenario["seed"],
                  [shlex.quote(f"+case={case_dir}")] + list(plusargs))
    reason = step(run, folder / "run.log", POINT_TIMEOUT)
    if reason:
        return False, f"simulation: {reason}{restart_text(folder / 'run.log')}", []
    if not has_line(folder / "run.log", "TEST PASSED"):
        return False, "no 'TEST PASSED' line from the testbench", []
    reason = step([sys.executable, str(MODEL), "check", str(case), str(case_dir), "--max-errors", "10"],
                  folder / "check.log", POINT_TIMEOUT)
    lines = (folder / "check.log").read_text(errors="replace").splitlines()
    took = f"[{(time.monotonic() - started) / 60:.0f} min{restart_text(folder / 'run.log')}]"
    if reason and "timed out" in reason:
        return False, f"model check {reason} {took}", lines
    if not has_line(folder / "check.log", "MODEL CHECK PASSED"):
        errors = [line for line in lines if line.startswith(("ERROR", "MODEL CHECK FAILED"))]
        return False, (errors[0] if errors else "no closing line from the model check") + f" {took}", lines
    return True, took, lines


def guarded_point(scenario, folder, build, plusargs=()):
    """run_point, with anything it raises turned into a failed point."""
    try:
        return run_point(scenario, folder, build, plusargs)
    except Exception as error:  # noqa: BLE001
        return False, f"sweep error: {type(error).__name__}: {error}", []


def percent(density):
    return f"{100 * density:.1f}%"


def point_figures(lines):
    """Worst cycles from a last beat in to its segment's end on the lanes, and the LATE, DROPPED and
    MISSING record counts, from the model summary; None where the summary does not give them."""
    figures = {"worst": None, "records": None, "payload": None, "paired": None}
    if not any(line.strip().startswith("DATA delivered") for line in lines):
        return figures
    figures["records"] = dict.fromkeys(TABLE_RECORDS, 0)
    for line in lines:
        found = re.match(r"^\s+(LATE|DROPPED|MISSING)\s+(\d+)$", line)
        if found:
            figures["records"][found.group(1)] = int(found.group(2))
        found = re.search(r"worst last beat in to segment end on the lanes (\d+) cycles", line)
        if found:
            figures["worst"] = int(found.group(1))
        found = re.search(r"pair coding\s+(\d+) of (\d+) DATA originals PAIR .*mean payload ([\d.]+) bytes", line)
        if found:
            figures["paired"] = int(found.group(1)) / max(1, int(found.group(2)))
            figures["payload"] = float(found.group(3))
    return figures


def print_table(results):
    print("density  lanes  verdict  worst cycles   late  dropped  missing  note")
    for (lanes, density) in sorted(results, key=lambda point: (-point[0], point[1])):
        passed, reason, figures = results[(lanes, density)]
        records = figures["records"]
        counts = [str(records[name]) if records else "-" for name in TABLE_RECORDS]
        worst = str(figures["worst"]) if figures["worst"] is not None else "-"
        print(f"{percent(density):>7}  {lanes:>5}  {'PASS' if passed else 'FAIL':<7}  {worst:>12}  "
              f"{counts[0]:>5}  {counts[1]:>7}  {counts[2]:>7}  {reason}")


def parse_points(text):
    """LANES:PERCENT pairs such as '2:4.0,1:2.0', as (lanes, density) in the order given."""
    points = []
    for item in filter(None, (part.strip() for part in text.split(","))):
        found = re.fullmatch(r"([12]):(\d+(?:\.\d+)?)", item)
        if not found:
            raise RuntimeError(f"point '{item}' is not LANES:PERCENT with 1 or 2 lanes")
        points.append((int(found.group(1)), round(float(found.group(2)) / 100, 4)))
    if not points:
        raise RuntimeError("--points names no point")
    return points


def sweep(arguments):
    build = Path(arguments.build).resolve()
    chosen = parse_points(arguments.points) if arguments.points else None
    lanes_list = ([lanes for lanes in (2, 1) if any(count == lanes for count, _ in chosen)] if chosen
                  else [int(x) for x in arguments.lanes.split(",")])
    state = {lanes: {"next": STEP, "failed_at": None} for lanes in lanes_list}
    results = {}
    running = {}
    pace_pending = arguments.pace
    pace_result = None
    build_once(build)
    print(f"sweep: {arguments.rounds} rounds per point, {arguments.jobs} points at a time", flush=True)
    if chosen:
        print("sweep: only the points " + ", ".join(f"{percent(d)} on {n} lane(s)" for n, d in chosen), flush=True)

    # Points go in order of density against the lane count's target, so the first nproc points
    # cover both targets evenly. A lane count stops taking points once one has failed.
    def next_point():
        nonlocal pace_pending
        if pace_pending:
            pace_pending = False
            return ("pace", 2, None)
        # Named points all run, whatever the others give
        if chosen is not None:
            return ("density",) + chosen.pop(0) if chosen else None
        open_lanes = [lanes for lanes in lanes_list
                      if state[lanes]["failed_at"] is None and state[lanes]["next"] <= CEILING + 1e-9]
        if not open_lanes:
            return None
        lanes = min(open_lanes, key=lambda count: state[count]["next"] / TARGETS[count])
        density = round(state[lanes]["next"], 4)
        state[lanes]["next"] += STEP
        return ("density", lanes, density)

    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        while True:
            while len(running) < arguments.jobs:
                point = next_point()
                if point is None:
                    break
                kind, lanes, density = point
                scenario = pace_case() if kind == "pace" else density_case(lanes, density, arguments.rounds)
                print(f"start {scenario['name']}", flush=True)
                running[pool.submit(guarded_point, scenario, build / scenario["name"], build)] = point
            if not running:
                break
            done, _ = wait(running, return_when=FIRST_COMPLETED)
            for future in done:
                kind, lanes, density = running.pop(future)
                passed, reason, lines = future.result()
                if kind == "pace":
                    pace_result = (passed, reason, lines)
                    print(f"point RICE2 pace: {'pass' if passed else 'fail'} {reason}", flush=True)
                    continue
                figures = point_figures(lines)
                if passed and (figures["worst"] is None or figures["records"] is None):
                    passed, reason = False, f"model summary without the sweep's figures {reason}"
                results[(lanes, density)] = (passed, reason, figures)
                print(f"point {lanes} lane(s) {percent(density)}: {'pass' if passed else 'fail'} {reason}",
                      flush=True)
                entry = state[lanes]
                if not passed and (entry["failed_at"] is None or density < entry["failed_at"]):
                    entry["failed_at"] = density

    print()
    print_table(results)
    print()
    reached = {}
    if arguments.points:
        return named_verdicts(arguments, results, lanes_list, pace_result)
    for lanes in lanes_list:
        reached[lanes] = 0.0
        for density in sorted(density for count, density in results if count == lanes):
            if not results[(lanes, density)][0]:
                break
            reached[lanes] = density
        stop = state[lanes]["failed_at"]
        stop_text = (f"first failing point {percent(stop)}: {results[(lanes, stop)][1]}" if stop is not None
                     else f"no failure up to {percent(CEILING)}")
        print(f"highest passing density on {lanes} lane(s): {percent(reached[lanes])} ({stop_text})")
    failed = 0
    for lanes in lanes_list:
        target = TARGETS[lanes]
        verdict = "PASS" if reached[lanes] + 1e-9 >= target else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} sweep:{lanes}lane (reached {percent(reached[lanes])}, target {percent(target)})")
    if arguments.pace:
        passed, reason, lines = pace_result
        for line in lines:
            if "coding" in line or "loss counters" in line or "DATA delivered" in line:
                print(f"  {line.strip()}")
        print(f"{'PASS' if passed else 'FAIL'} sweep:rice2_pace ({reason})")
        failed += not passed
    arguments.results = results
    arguments.reached = reached
    return 1 if failed else 0


def named_verdicts(arguments, results, lanes_list, pace_result):
    """Verdicts of a run of named points: the lane count's target passes only if its own point ran
    and passed, and the points below it that were not run are said so."""
    failed = 0
    arguments.results = results
    arguments.reached = {}
    for lanes in lanes_list:
        run = sorted(density for count, density in results if count == lanes)
        passed = [density for density in run if results[(lanes, density)][0]]
        failing = [density for density in run if not results[(lanes, density)][0]]
        print(f"points run on {lanes} lane(s): " + ", ".join(
            f"{percent(d)} {'pass' if results[(lanes, d)][0] else 'fail'}" for d in run))
        print(f"points not run on {lanes} lane(s): every other step of {percent(STEP)} from {percent(STEP)} up")
        target = TARGETS[lanes]
        point = results.get((lanes, round(target, 4)))
        if point is None:
            verdict, text = "FAIL", f"target point {percent(target)} not run"
        else:
            verdict = "PASS" if point[0] else "FAIL"
            text = f"target point {percent(target)} {'passed' if point[0] else 'failed'}"
        if failing:
            text += f", first failing point run {percent(failing[0])}"
        elif passed:
            text += f", highest point run {percent(passed[-1])} passed"
        failed += verdict == "FAIL"
        print(f"{verdict} sweep:{lanes}lane ({text}; only the named points were run)")
    if arguments.pace:
        passed, reason, _lines = pace_result
        print(f"{'PASS' if passed else 'FAIL'} sweep:rice2_pace ({reason})")
        failed += not passed
    return 1 if failed else 0


def pairstats(arguments):
    """The density sweep under noise with half the events from measurement errors, with pair coding
    off and AUTO: payload bytes per patch round and the PAIR share at 1%, 2% and 4% on two lanes
    (read from the segments on the lanes), and the highest density on each lane count."""
    arguments.pace = False
    figures = {}
    status = 0
    for mode in ("off", "auto"):
        VARIANT.clear()
        VARIANT.update(pair=mode, measurement_share=arguments.share)
        print(f"pairstats: pair mode {mode.upper()}, {100 * arguments.share:.0f}% of the events from "
              f"measurement errors", flush=True)
        status |= sweep(arguments)
        figures[mode] = (dict(arguments.results), dict(arguments.reached))
    print()
    print("density  lanes  pair   verdict  payload bytes per patch round  rounds PAIR-coded")
    missing = 0
    # Named points give their own rows, and the payload points they leave out are listed as not run
    wanted = (sorted(parse_points(arguments.points), key=lambda point: (-point[0], point[1])) if arguments.points
              else [(2, density) for density in PAIRSTATS_DENSITIES])
    for lanes, density in wanted:
        for mode in ("off", "auto"):
            point = figures[mode][0].get((lanes, density))
            if point is None or point[2]["payload"] is None:
                print(f"{percent(density):>7}  {lanes:>5}  {mode:<5}  -        no figure (point not run or no summary)")
                missing += 1
                continue
            passed, _reason, values = point
            print(f"{percent(density):>7}  {lanes:>5}  {mode:<5}  {'PASS' if passed else 'FAIL':<7}  "
                  f"{values['payload']:>29.2f}  {100 * values['paired']:>16.1f}%")
    left_out = [density for density in PAIRSTATS_DENSITIES if (2, density) not in wanted]
    if left_out:
        print("payload points not run: " + ", ".join(f"{percent(density)} on 2 lanes" for density in left_out))
    for lanes in [int(x) for x in arguments.lanes.split(",")]:
        for mode in ("off", "auto"):
            if arguments.points:
                print(f"highest passing density on {lanes} lane(s) with pair coding {mode.upper()}: not "
                      f"searched, only the named points were run")
                continue
            print(f"highest passing density on {lanes} lane(s) with pair coding {mode.upper()}: "
                  f"{percent(figures[mode][1].get(lanes, 0.0))}")
    verdict = "PASS" if not (missing or left_out) else "FAIL"
    print(f"{verdict} pairstats (figures for {2 * len(wanted) - missing} of {2 * len(wanted)} points"
          + (f", {2 * len(left_out)} payload points not run)" if left_out else ")"))
    return status | (1 if missing or left_out else 0)


def latency(arguments):
    build = Path(arguments.build).resolve()
    scenario = latency_case(arguments.rounds)
    build_once(build)
    passed, reason, lines = guarded_point(scenario, build / scenario["name"], build, ["+xbar_dump"])
    for line in lines:
        if re.search(r"latency|per link round|per round|last beat in|segment on the lane|last byte at|"
                     r"worst patch round|measured|loss counters", line):
            print(line.strip())
    target = scenario["checks"]["latency_target"]
    summary = [line for line in lines if "latency to crossbar exit" in line]
    found = re.search(r"latency to crossbar exit \(channel delay excluded\): worst (\d+) cycles .*, "
                      r"mean ([\d.]+), 99\.9th percentile (\d+)$", summary[0].strip()) if summary else None
    if found:
        print(f"latency worst: {found.group(1)} cycles (target {target})")
        print(f"latency mean: {found.group(2)} cycles")
        print(f"latency 99.9th percentile: {found.group(3)} cycles")
    elif summary:
        passed, reason = False, f"latency line not understood: {summary[0].strip()}"
    else:
        passed, reason = False, f"no latency figure in the model summary {reason}"
    print(f"{'PASS' if passed else 'FAIL'} latency:{scenario['name']} ({reason})")
    return 0 if passed else 1


def count_errors(lines, pattern):
    """Shown ERROR lines matching the pattern, or None when the check listed only some of its errors."""
    if any(re.match(r"^ERROR: \.\.\. \d+ more$", line) for line in lines):
        return None
    return sum(1 for line in lines if line.startswith("ERROR: ") and re.search(pattern, line))


def accept_figures(name, lines, pair=""):
    """The acceptance figures of one run, each on a line of its own, from its model summary."""
    text = "\n".join(lines)
    checked = "MODEL CHECK PASSED" in lines
    failed = re.search(r"^MODEL CHECK FAILED: (.*)$", text, re.M)
    releases = re.search(r"release words\s+(\d+) of (\d+) expected", text)
    delivered = re.search(r"DATA delivered\s+(\d+)", text)
    recovery = re.search(r"hit segments released (\d+), recovered (\d+) \(recovery rate ([^)]*)\)", text)
    corrupted = re.search(r"corrupted delivered\s+(\d+)", text)
    if not (checked or failed):
        print(f"{name}: no closing line from the model check, so no figure can be given")
        return False
    if not (releases and delivered and recovery and corrupted):
        print(f"{name}: the model summary lacks the acceptance figures")
        return False
    shown, expected = int(releases.group(1)), int(releases.group(2))
    data = int(delivered.group(1))
    if checked:
        print(f"{name}: release words on their exact cycle: {shown} of {expected}")
        print(f"{name}: delivered defect sets equal to the model: {data} of {data}")
    else:
        late = count_errors(lines, r"\(deviation -?\d+\)|presented early")
        wrong = count_errors(lines, r"beat \d+: got kind|beats, the model expects|data beats more than")
        if late is None:
            print(f"{name}: release words on their exact cycle: not counted, the model check listed only "
                  f"some of its errors ({failed.group(1)})")
        else:
            print(f"{name}: release words on their exact cycle: {shown - late} of {expected}")
        if wrong is None:
            print(f"{name}: delivered defect sets equal to the model: not counted, the model check listed "
                  f"only some of its errors")
        else:
            print(f"{name}: delivered defect sets equal to the model: {data - wrong} of {data}")
    print(f"{name}: recovery rate: {recovery.group(3)} ({recovery.group(2)} of {recovery.group(1)} hit segments)")
    print(f"{name}: corrupted segments delivered as data: {corrupted.group(1)}")
    if pair and pair != "off":
        # The summary lists a release cause only when it occurred
        released = re.search(r"^\s+REFERENCE\s+(\d+)$", text, re.M)
        coding = re.search(r"^\s*pair coding\s+(\d+) of (\d+) DATA originals PAIR \(([\d.]+)%\)", text, re.M)
        counted = re.search(r"counted PAIR (\d+), REFERENCE (\d+)$", text, re.M)
        if not (coding and counted):
            print(f"{name}: the model summary lacks the pair-coding figures")
            return False
        print(f"{name}: REFERENCE erasures released: {released.group(1) if released else 0} "
              f"(receive counters {counted.group(2)})")
        print(f"{name}: DATA originals pair-coded: {coding.group(1)} of {coding.group(2)} ({coding.group(3)}%)")
    return True


def accept(arguments):
    """Runs the acceptance list through the test runner, then prints each run's figures."""
    build = Path(arguments.build)
    build.mkdir(parents=True, exist_ok=True)
    runner = [sys.executable, str(RUNNER), "--list", ACCEPT_LIST, "--build", str(build),
              "--jobs", str(arguments.jobs)]
    if arguments.pair:
        runner += ["--pair", arguments.pair, "--share", str(arguments.share)]
    if arguments.only:
        runner += ["--only", arguments.only]
    print(f"accept: {arguments.jobs} runs at a time", flush=True)
    started = time.monotonic()
    finished = {}
    with open(build / "accept.log", "w") as log:
        process = subprocess.Popen(runner, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, text=True, errors="replace")
        for line in process.stdout:
            log.write(line)
            log.flush()
            found = re.match(r"^(PASS|FAIL|KNOWN) test:([A-Za-z0-9_.-]+)", line)
            if found:
                minutes = (time.monotonic() - started) / 60
                finished[found.group(2)] = (found.group(1), minutes)
                line = f"{line.rstrip()} [{minutes:.0f} min]\n"
            print(line, end="", flush=True)
        status = process.wait()

    missing = 0
    for name, (verdict, minutes) in finished.items():
        print()
        print(f"{name}: {verdict}, ended {minutes:.0f} min after the start of make accept")
        count = restarts(build / name / "run.log")
        if count:
            print(f"{name}: the simulator started the run again {count}x after a fault of its own")
        check = build / name / "check.log"
        if not check.is_file():
            print(f"{name}: no model check log, so no figure can be given")
            missing += 1
            continue
        lines = check.read_text(errors="replace").splitlines()
        summary = [line for line in lines if line.startswith("  ")]
        for line in summary[:40]:
            print(line)
        missing += not accept_figures(name, lines, arguments.pair)
    if not finished:
        print("accept: the test runner reported no run")
    passed = status == 0 and finished and not missing
    print(f"{'PASS' if passed else 'FAIL'} accept")
    return 0 if passed else 1


def write_cases(_arguments):
    scenarios = [density_case(2, 0.04, 500), density_case(1, 0.02, 500), pace_case(), latency_case()]
    for scenario in scenarios:
        scenario["description"] = f"{scenario['description']}. {GENERATOR_NOTE}"
        path = CASES / f"{scenario['name']}.json"
        path.write_text(json.dumps(scenario, indent=1) + "\n")
        print(f"wrote {path.relative_to(ROOT)}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("mode", choices=("density", "latency", "accept", "pairstats", "write-cases"))
    parser.add_argument("--build", default="build/sweep")
    parser.add_argument("--jobs", type=int, default=cores())
    parser.add_argument("--rounds", type=int, default=2000)
    parser.add_argument("--lanes", default="2,1")
    parser.add_argument("--only", default="")
    parser.add_argument("--no-pace", dest="pace", action="store_false")
    parser.add_argument("--points", default="",
                        help="run only these points, as LANES:PERCENT separated by commas (2:4.0,1:2.0)")
    parser.add_argument("--pair", default="", choices=("", "off", "auto", "always"),
                        help="pair mode of every patch, with the noise of --share")
    parser.add_argument("--share", type=float, default=PAIR_SHARE,
                        help="share of the events from measurement errors with --pair and in pairstats")
    arguments = parser.parse_args()
    arguments.jobs = max(1, arguments.jobs)
    if arguments.pair and arguments.mode in ("density", "latency"):
        VARIANT.update(pair=arguments.pair, measurement_share=arguments.share)
    try:
        if arguments.mode == "density":
            return sweep(arguments)
        if arguments.mode == "latency":
            return latency(arguments)
        if arguments.mode == "accept":
            return accept(arguments)
        if arguments.mode == "pairstats":
            return pairstats(arguments)
        return write_cases(arguments)
    except RuntimeError as error:
        print(f"FAIL {arguments.mode}:setup ({error})")
        return 1


if __name__ == "__main__":
    sys.exit(main())
