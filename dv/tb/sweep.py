#!/usr/bin/env python3
"""Density sweep and latency run at full width (8 links, 8 ports), outside CI.

Usage: sweep.py density --build DIR [--jobs N] [--rounds N] [--lanes 2,1]
       sweep.py latency --build DIR
       sweep.py write-cases

The simulator command comes from TEST_RUN_CMD (and TEST_BUILD_CMD) as for the test runner, so run
these through make sweep and make latency. Every line that ends a check is PASS or FAIL.
"""

import argparse
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import ksc_perf  # noqa: E402

MODEL = ROOT / "dv" / "model" / "ksc_model.py"
CASES = ROOT / "dv" / "tests" / "cases"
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


def density_case(lanes, density, rounds):
    percent = round(density * 1000)
    return ksc_perf.full_width(
        f"density_8link_{lanes}lane_{percent:03d}", 2000 + 100 * lanes + percent, rounds, lanes, density,
        checks={"strict_timing": True, "all_delivered": True},
        description=f"Density point at full width: 16 patches at distance 25 on each of 8 links, "
                    f"{lanes} lane(s), density {density:.3f}")


def pace_case(rounds=PACE["rounds"]):
    return ksc_perf.full_width(
        "density_8link_rice2_pace", 2900, rounds, 2, PACE["density"], patches=PACE["patches"], mode="rice",
        period=PACE["period"], latency=PACE["latency"],
        checks={"strict_timing": True, "all_delivered": True, "coding": "RICE2"},
        description="Forced RICE at a density where every payload is RICE2, two lanes full on every link")


def latency_case(rounds=2000):
    return ksc_perf.full_width(
        "latency_8link_2lane_010", 3100, rounds, 2, 0.01,
        checks={"strict_timing": True, "all_delivered": True, "latency_target": 96},
        description="Latency at 1% on two lanes, 16 patches at distance 25 per link spread over the 8 ports")


def command(template, folder, seed, plusargs):
    fields = {"filelist": FILELIST, "top": TOP, "seed": str(seed), "dir": str(folder), "compile_args": "",
              "run_args": " ".join(plusargs), "module": "", "random_init_compile": "", "random_init_run": ""}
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
    reason = step(command(template, folder, 1, []), folder / "build.log", POINT_TIMEOUT)
    if reason:
        raise RuntimeError(f"testbench build: {reason} (log: {folder / 'build.log'})")


def step(command, log, timeout):
    with open(log, "w") as handle:
        try:
            done = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"timed out after {timeout} s"
    return None if done.returncode == 0 else f"exit status {done.returncode}"


def has_line(path, text):
    return text in (line.strip() for line in Path(path).read_text(errors="replace").splitlines())


def run_point(scenario, folder, binary, plusargs=()):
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
    run = command(os.environ["TEST_RUN_CMD"], binary, scenario["seed"],
                  [shlex.quote(f"+case={case_dir}")] + list(plusargs))
    reason = step(run, folder / "run.log", POINT_TIMEOUT)
    if reason:
        return False, f"simulation: {reason}", []
    if not has_line(folder / "run.log", "TEST PASSED"):
        return False, "no 'TEST PASSED' line from the testbench", []
    reason = step([sys.executable, str(MODEL), "check", str(case), str(case_dir), "--max-errors", "10"],
                  folder / "check.log", POINT_TIMEOUT)
    lines = (folder / "check.log").read_text(errors="replace").splitlines()
    minutes = (time.monotonic() - started) / 60
    if reason and "timed out" in reason:
        return False, f"model check {reason} [{minutes:.0f} min]", lines
    if not has_line(folder / "check.log", "MODEL CHECK PASSED"):
        errors = [line for line in lines if line.startswith(("ERROR", "MODEL CHECK FAILED"))]
        return False, (errors[0] if errors else "no closing line from the model check") + f" [{minutes:.0f} min]", lines
    return True, f"[{minutes:.0f} min]", lines


def percent(density):
    return f"{100 * density:.1f}%"


def sweep(arguments):
    build = Path(arguments.build).resolve()
    lanes_list = [int(x) for x in arguments.lanes.split(",")]
    state = {lanes: {"next": STEP, "failed_at": None, "results": {}} for lanes in lanes_list}
    lock = threading.Lock()
    running = {}
    pace_pending = arguments.pace
    pace_result = None
    build_once(build)

    def next_point():
        nonlocal pace_pending
        with lock:
            if pace_pending:
                pace_pending = False
                return ("pace", 2, None)
            # The lane count furthest below its target goes next
            busy = [point[1] for point in running.values() if point[0] == "density"]
            open_lanes = [lanes for lanes in lanes_list
                          if state[lanes]["failed_at"] is None and state[lanes]["next"] <= CEILING + 1e-9
                          and busy.count(lanes) < 2]
            if open_lanes:
                lanes = min(open_lanes, key=lambda count: state[count]["next"] / TARGETS[count])
                entry = state[lanes]
                density = round(entry["next"], 4)
                entry["next"] += STEP
                return ("density", lanes, density)
        return None

    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        while True:
            while len(running) < arguments.jobs:
                point = next_point()
                if point is None:
                    break
                kind, lanes, density = point
                if kind == "pace":
                    scenario = pace_case()
                else:
                    scenario = density_case(lanes, density, arguments.rounds)
                folder = build / scenario["name"]
                print(f"start {scenario['name']}", flush=True)
                running[pool.submit(run_point, scenario, folder, build)] = point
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
                entry = state[lanes]
                entry["results"][density] = (passed, reason)
                print(f"point {lanes} lane(s) {percent(density)}: {'pass' if passed else 'fail'} {reason}",
                      flush=True)
                if not passed and (entry["failed_at"] is None or density < entry["failed_at"]):
                    entry["failed_at"] = density

    failed = 0
    for lanes in lanes_list:
        entry = state[lanes]
        reached = 0.0
        for density in sorted(entry["results"]):
            if not entry["results"][density][0]:
                break
            reached = density
        target = TARGETS[lanes]
        stop = entry["failed_at"]
        stop_text = (f"first failing point {percent(stop)}: {entry['results'][stop][1]}" if stop is not None
                     else f"no failure up to {percent(CEILING)}")
        print(f"highest density reached on {lanes} lane(s): {percent(reached)} ({stop_text})")
        verdict = "PASS" if reached + 1e-9 >= target else "FAIL"
        failed += verdict == "FAIL"
        print(f"{verdict} sweep:{lanes}lane (reached {percent(reached)}, target {percent(target)})")
    if arguments.pace:
        passed, reason, lines = pace_result
        for line in lines:
            if "coding" in line or "loss counters" in line or "DATA delivered" in line:
                print(f"  {line.strip()}")
        print(f"{'PASS' if passed else 'FAIL'} sweep:rice2_pace ({reason})")
        failed += not passed
    return 1 if failed else 0


def latency(arguments):
    build = Path(arguments.build).resolve()
    scenario = latency_case(arguments.rounds)
    build_once(build)
    passed, reason, lines = run_point(scenario, build / scenario["name"], build, ["+xbar_dump"])
    for line in lines:
        if re.search(r"latency|per link round|per round|last beat in|segment on the lane|last byte at|"
                     r"worst patch round|measured|loss counters", line):
            print(line.strip())
    print(f"{'PASS' if passed else 'FAIL'} latency:{scenario['name']} ({reason})")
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
    parser.add_argument("mode", choices=("density", "latency", "write-cases"))
    parser.add_argument("--build", default="build/sweep")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--rounds", type=int, default=2000)
    parser.add_argument("--lanes", default="2,1")
    parser.add_argument("--no-pace", dest="pace", action="store_false")
    arguments = parser.parse_args()
    arguments.jobs = max(1, min(arguments.jobs, 3))
    try:
        if arguments.mode == "density":
            return sweep(arguments)
        if arguments.mode == "latency":
            return latency(arguments)
        return write_cases(arguments)
    except RuntimeError as error:
        print(f"FAIL {arguments.mode}:setup ({error})")
        return 1


if __name__ == "__main__":
    sys.exit(main())
