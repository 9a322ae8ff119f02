#!/usr/bin/env python3
"""Runs the tests of make test again on the seeds after their own, to find what one seed hides."""

import argparse
import copy
import fnmatch
import hashlib
import json
import os
import re
import sys
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests as runner  # noqa: E402

ERROR_PATTERN = re.compile(r"error|fail|assert|mismatch|fatal", re.IGNORECASE)
LOG_NAMES = ("run.log", "check.log", "probe0.log", "resolve0.log", "gen.log")


def seeded(test, step, root, folder):
    """A copy of the test on its own seed plus step. A top-level test draws new stimulus too:
    its scenario's seed moves by the same step, and its rounds= stays."""
    variant = copy.copy(test)
    variant.compile_args = list(test.compile_args)
    variant.run_args = list(test.run_args)
    variant.seed = test.seed + step
    variant.name = f"seed{variant.seed}"
    variant.scenario_seed = None
    if test.case:
        scenario = json.loads((root / test.case).read_text())
        scenario["seed"] = scenario["seed"] + step
        variant.scenario_seed = scenario["seed"]
        folder.mkdir(parents=True, exist_ok=True)
        path = folder / f"scenario-seed{variant.seed}.json"
        path.write_text(json.dumps(scenario, indent=1) + "\n")
        variant.case = str(path)
    return variant


def first_error(folder):
    """The first line of the run's logs that reads as an error, or an empty string."""
    for name in LOG_NAMES:
        path = folder / name
        if not path.is_file():
            continue
        for line in path.read_text(errors="replace").splitlines()[1:]:
            if ERROR_PATTERN.search(line) and "TEST PASSED" not in line:
                return f"{name}: {line.strip()[:200]}"
    return ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/seeds/main", help="folder for every run")
    parser.add_argument("--seeds", type=int, default=10, help="seeds per test, after its own")
    parser.add_argument("--first", type=int, default=1,
                        help="step of the first seed after the test's own (1 is its own seed + 1)")
    parser.add_argument("--only", default="", help="blank-separated globs of the test names to run")
    parser.add_argument("--leave-out", default="", help="blank-separated globs of test names to leave out")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--timeout-scale", type=float, default=1.0)
    arguments = parser.parse_args()

    root = Path(__file__).resolve().parent.parent
    templates = runner.command_templates()
    if not templates["run"].strip():
        print("FAIL seeds:setup (TEST_RUN_CMD is not set; run the sweep through make seeds)")
        return 1
    if arguments.seeds <= 0 or arguments.first <= 0:
        print("FAIL seeds:setup (--seeds and --first must be positive)")
        return 1

    fragments, tests, problems = runner.read_tests(root)
    failed = 0
    for problem in problems:
        print(f"FAIL seeds:parse ({problem})")
        failed += 1
    if not fragments:
        print("FAIL seeds:setup (no dv/**/*.tests files)")
        return 1
    for option, keep in ((arguments.only, True), (arguments.leave_out, False)):
        if option:
            globs = option.split()
            tests = [test for test in tests
                     if any(fnmatch.fnmatch(test.name, glob) for glob in globs) == keep]
    if not tests:
        print(f"FAIL seeds:setup (no test left after --only '{arguments.only}' "
              f"and --leave-out '{arguments.leave_out}')")
        return 1

    sweep_root = Path(arguments.build)
    if not sweep_root.is_absolute():
        sweep_root = root / sweep_root
    shared_root = sweep_root.parent / f"{sweep_root.name}-builds"
    steps = range(arguments.first, arguments.first + arguments.seeds)

    # Every seed of a test, each in its own folder under the test's
    variants = []
    kept = []
    for test in tests:
        test.timeout = max(1, int(test.timeout * arguments.timeout_scale))
        try:
            variants += [(test, seeded(test, step, root, sweep_root / test.name)) for step in steps]
            kept.append(test)
        except (OSError, ValueError, KeyError, TypeError) as error:
            print(f"FAIL seeds:{test.name} (scenario {test.case} can't be given a new seed: {error!r})")
            failed += 1
    tests = kept

    # Builds are shared as in make test; a seed never changes a build
    builds = {}
    if templates["build"].strip():
        for test, variant in variants:
            builds.setdefault(runner.build_key(variant, templates), []).append((test, variant))
    groups = []
    for key, members in builds.items():
        digest = hashlib.sha1(key.encode()).hexdigest()[:10]
        unique = list({test.name: test for test, _ in members}.values())
        group = runner.Build(key, shared_root / f"{members[0][0].top}-{digest}", unique)
        group.members = members
        groups.append(group)
    groups.sort(key=lambda build: (-build.timeout, -len(build.tests)))

    # First seeds of every test ahead of later ones, the longest time limits first
    def order(entry):
        test, variant = entry[0], entry[1]
        return (variant.seed - test.seed, -test.timeout, test.name)

    ready = [] if groups else sorted(((test, variant, None) for test, variant in variants), key=order)
    outcomes = {test.name: {} for test in tests}
    known = runner.read_known_issues(root)
    started = time.monotonic()
    counts = {"PASS": 0, "FAIL": 0, "KNOWN": 0}

    # One line per seed as it ends, so that a sweep stopped early still leaves its results
    sweep_root.mkdir(parents=True, exist_ok=True)
    record = open(sweep_root / "seeds.txt", "w")

    def finish_seed(test, variant, reason, folder, seconds):
        outcomes[test.name][variant.seed] = (reason, folder, seconds)
        stimulus = f", scenario seed {variant.scenario_seed}" if variant.scenario_seed is not None else ""
        status = "PASS" if reason is None else "FAIL"
        record.write(f"{status} {test.name} {variant.seed} {seconds[0]:.0f} {seconds[1]:.0f}\n")
        record.flush()
        if reason is not None:
            print(f"  {test.name} seed {variant.seed}{stimulus}: {reason}; "
                  f"logs in {os.path.relpath(folder, root)}", flush=True)
            error = first_error(folder)
            if error:
                print(f"    {error}", flush=True)
        if len(outcomes[test.name]) == len(steps):
            finish_test(test)

    def finish_test(test):
        results = outcomes[test.name]
        bad = sorted(seed for seed, (reason, _, _) in results.items() if reason is not None)
        longest = max(seconds[0] for _, _, seconds in results.values())
        span = f"seeds {test.seed + steps[0]} to {test.seed + steps[-1]}, longest {longest:.0f} s"
        if not bad:
            counts["PASS"] += 1
            print(f"PASS seeds:{test.name} ({span})", flush=True)
            return
        listed = ", ".join(str(seed) for seed in bad)
        if test.name in known:
            counts["KNOWN"] += 1
            print(f"KNOWN seeds:{test.name} ({len(bad)} of {len(results)} failed: {listed}; {span}; "
                  f"known issue: {known[test.name]})", flush=True)
        else:
            counts["FAIL"] += 1
            print(f"FAIL seeds:{test.name} ({len(bad)} of {len(results)} failed: {listed}; {span})",
                  flush=True)

    jobs = max(1, arguments.jobs)
    build_jobs = min(jobs, max(1, arguments.build_jobs))
    waiting = list(groups)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        running = {}
        while True:
            while ready or waiting:
                # A later seed waits for the builds still to come, so that every test runs its
                # first seed before any test runs its second
                take_seed = bool(ready) and (not waiting or ready[0][1].seed - ready[0][0].seed == steps[0])
                weight = 1 if take_seed else build_jobs
                if running and sum(slot for slot, _ in running.values()) + weight > jobs:
                    break
                if take_seed:
                    test, variant, build_folder = ready.pop(0)
                    job = pool.submit(runner.timed, runner.run_test, variant, root,
                                      sweep_root / test.name, build_folder, templates)
                    running[job] = (1, (test, variant))
                else:
                    group = waiting.pop(0)
                    job = pool.submit(runner.timed, runner.run_build, group, root, templates)
                    running[job] = (build_jobs, group)
            if not running:
                break
            done, _ = wait(running, return_when=FIRST_COMPLETED)
            for job in done:
                _, owner = running.pop(job)
                try:
                    result = job.result()
                except Exception as error:  # a crash of the runner is a failed seed or build
                    result = None
                    crash = f"runner crashed: {error!r}"
                if isinstance(owner, runner.Build):
                    reason = crash if result is None else result[1]
                    seconds = (0.0, 0.0) if result is None else result[2]
                    print(f"NOTE seeds: build {owner.folder.name} for {len(owner.tests)} tests "
                          f"({seconds[0]:.0f} s)", flush=True)
                    for test, variant in owner.members:
                        if reason:
                            folder = sweep_root / test.name / variant.name
                            folder.mkdir(parents=True, exist_ok=True)
                            finish_seed(test, variant, reason, folder, (0.0, 0.0))
                        else:
                            ready.append((test, variant, owner.folder))
                    ready.sort(key=order)
                else:
                    test, variant = owner
                    if result is None:
                        folder = sweep_root / test.name / variant.name
                        finish_seed(test, variant, crash, folder, (0.0, 0.0))
                    else:
                        _, reason, folder, seconds = result
                        finish_seed(test, variant, reason, folder, seconds)

    record.close()
    failed += counts["FAIL"]
    print(f"seeds: {counts['PASS']} passed, {failed} failed, {counts['KNOWN']} known issues failed, "
          f"{len(tests)} tests x {len(steps)} seeds ({time.monotonic() - started:.0f} s)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
