#!/usr/bin/env python3
"""Runs the tests of dv/**/*.tests: one per line, NAME FILELIST TOP SEED TIMEOUT_S [ARGS...], '#' comments.

A test with case=SCENARIO.json is a top-level test: the reference model writes its stimulus into the
test's folder first, the simulation gets +case=FOLDER, and the model's checker must pass afterwards.
Tests named in dv/known_issues.txt still run; a failure there is reported as KNOWN and not counted.
Tests with the same file list, top and compile arguments share one build, made once in its own
folder next to the test folders.
"""

import argparse
import fnmatch
import hashlib
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

CLOSING_LINE = "TEST PASSED"
MODEL_CLOSING_LINE = "MODEL CHECK PASSED"
MODEL = "dv/model/ksc_model.py"
LOG_LIMIT_BYTES = 256 << 20
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
COMPILE_PREFIXES = ("+define+", "+incdir+", "-G")
SIZE_PARAMETERS = {"-GNUM_LINKS=": "num_links", "-GNUM_PORTS=": "num_ports"}
# Pair mode and measurement-error share given to every top-level scenario by --pair and --share
PAIR_VARIANT = {}


class Test:
    def __init__(self, source, fields):
        self.source = source
        self.name, self.filelist, self.top, seed, timeout = fields[:5]
        self.seed = int(seed)
        self.timeout = int(timeout)
        self.compile_args = []
        self.run_args = []
        self.random_init = None
        self.case = None
        self.rounds = None
        for arg in fields[5:]:
            if arg.startswith("case="):
                self.case = arg.split("=", 1)[1]
            elif arg.startswith("rounds="):
                self.rounds = int(arg.split("=", 1)[1])
            elif arg.startswith("random_init="):
                self.random_init = arg.split("=", 1)[1]
            elif arg.startswith("+seed="):
                raise ValueError("+seed= is given by the seed field")
            elif arg.startswith(COMPILE_PREFIXES):
                self.compile_args.append(arg)
            elif arg.startswith("+"):
                self.run_args.append(arg)
            else:
                raise ValueError(f"unknown argument {arg!r}")
        if self.rounds is not None and (self.rounds <= 0 or not self.case):
            raise ValueError("rounds= needs a positive count and a case=")
        if not NAME_PATTERN.match(self.name):
            raise ValueError(f"bad test name {self.name!r}")
        if self.timeout <= 0:
            raise ValueError("timeout must be positive")


def read_tests(root, listing=None):
    tests = []
    problems = []
    fragments = [root / listing] if listing else sorted((root / "dv").rglob("*.tests"))
    for fragment in fragments:
        for number, line in enumerate(fragment.read_text().splitlines(), start=1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            where = f"{fragment.relative_to(root)}:{number}"
            try:
                fields = shlex.split(text)
                if len(fields) < 5:
                    raise ValueError("fewer than five fields")
                tests.append(Test(where, fields))
            except ValueError as error:
                problems.append(f"{where}: {error}")
    seen = {}
    for test in tests:
        if test.name in seen:
            problems.append(f"{test.source}: test {test.name} also defined at {seen[test.name]}")
        seen[test.name] = test.source
    return fragments, tests, problems


def fill_text(template, fields):
    for key, value in fields.items():
        template = template.replace("{" + key + "}", value)
    return template


def fill(template, fields):
    return shlex.split(fill_text(template, fields))


# Processor time of the finished commands of the current job, per worker thread
processor = threading.local()


def reap(process, block=False):
    """Collects the exit status and processor time of a finished command; None while it runs."""
    pid, status, usage = os.wait4(process.pid, 0 if block else os.WNOHANG)
    if not pid:
        return None
    processor.seconds = getattr(processor, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode


def run_step(command, log_path, timeout, root):
    """Runs one command into a log; returns None on exit 0, or the reason it failed."""
    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            return f"cannot start {command[0]}: {error.strerror}"
        # Poll rather than wait, so that a run flooding its log is stopped before the disk fills
        while True:
            code = reap(process)
            if code is not None:
                break
            time.sleep(0.2)
            if time.monotonic() - started > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                reap(process, block=True)
                return f"timed out after {timeout} s"
            if log_path.stat().st_size > LOG_LIMIT_BYTES:
                os.killpg(process.pid, signal.SIGKILL)
                reap(process, block=True)
                return f"log passed {LOG_LIMIT_BYTES >> 20} MiB"
    if code < 0:
        return f"killed by signal {-code}"
    if code != 0:
        return f"exit status {code}"
    return None


def test_fields(test, folder, build_folder, templates):
    fields = {
        "filelist": test.filelist,
        "top": test.top,
        "seed": str(test.seed),
        "dir": str(folder),
        "build_dir": str(build_folder),
        "compile_args": " ".join(shlex.quote(arg) for arg in test.compile_args),
        "run_args": " ".join(shlex.quote(arg) for arg in [f"+seed={test.seed}", *test.run_args]),
        "module": test.random_init or "",
    }
    # When the random start state is a run option alone, every test of a testbench is compiled
    # with it and shares one build, and the others run with the plain start state
    shared = templates["plain_init_run"].strip() and "{module}" not in templates["random_init_compile"]
    compile_fragment = templates["random_init_compile"] if test.random_init or shared else ""
    run_fragment = templates["random_init_run"] if test.random_init else templates["plain_init_run"]
    fields["random_init_compile"] = fill_text(compile_fragment, fields)
    fields["random_init_run"] = fill_text(run_fragment, fields)
    return fields


def build_key(test, templates):
    """The build command with the folders left open; tests with equal keys share one build."""
    fields = test_fields(test, "{dir}", "{build_dir}", templates)
    text = fill_text(templates["build"], fields)
    if "{dir}" in text:
        text += " " + test.name
    return text


class Build:
    def __init__(self, key, folder, tests):
        self.key = key
        self.folder = folder
        self.tests = tests
        self.timeout = max(test.timeout for test in tests)


def run_build(build, root, templates):
    """Builds once for every test of the group; returns the build and None, or the reason it failed."""
    shutil.rmtree(build.folder, ignore_errors=True)
    build.folder.mkdir(parents=True)
    (build.folder / "tests.txt").write_text("\n".join(test.name for test in build.tests) + "\n")
    test = build.tests[0]
    if not (root / test.filelist).is_file():
        return build, f"file list {test.filelist} missing"
    fields = test_fields(test, build.folder, build.folder, templates)
    command = fill(templates["build"], fields)
    # Unit tests run for seconds, so their builds trade run speed for compile time. A build for
    # top-level tests takes the simulator's options for those instead, which may let it compile
    # on more cores than the job slots it holds, because its tests wait for it.
    if any(member.case for member in build.tests):
        command += shlex.split(templates["case_build"])
    else:
        command += shlex.split(templates["quick_build"])
    reason = run_step(command, build.folder / "build.log", build.timeout, root)
    return build, reason and f"build: {reason} (log in {build.folder / 'build.log'})"


def built_sizes(test):
    """The receive build's size that the test's -G arguments set: num_links and num_ports."""
    sizes = {}
    for arg in test.compile_args:
        for prefix, key in SIZE_PARAMETERS.items():
            if arg.startswith(prefix):
                sizes[key] = int(arg[len(prefix):])
    return sizes


def scenario_links(root, test):
    """The link count that a scenario uses, or None when it can't be read."""
    try:
        return json.loads((root / test.case).read_text()).get("links", 1)
    except (OSError, ValueError):
        return None


def pair_variant(root, scenario):
    """Sets the pair mode of every patch that has none of its own, the measurement-error share, and
    NAK_WAIT = 2D + 128 for the longest channel delay of the scenario."""
    model = str(root / "dv" / "model")
    if model not in sys.path:
        sys.path.insert(0, model)
    import ksc_scenario  # pylint: disable=import-outside-toplevel
    scenario["pair"] = PAIR_VARIANT["pair"]
    scenario["measurement_share"] = PAIR_VARIANT["share"]
    if PAIR_VARIANT["pair"] != "off" and scenario.get("nak_wait") is None:
        channels = ksc_scenario.normalize(json.loads(json.dumps(scenario)))["channels"]
        scenario["nak_wait"] = 2 * max(channel["fwd_delay"] for channel in channels) + 128
    scenario["description"] = (scenario.get("description", "") +
                               f" (pair mode {PAIR_VARIANT['pair'].upper()}, {PAIR_VARIANT['share']:.0%} of "
                               f"the events from measurement errors)").strip()


def sized_scenario(test, root, folder):
    """The scenario, with the receive build's size taken from the test's -G arguments when it has them,
    and its length from the test's rounds= when it has one.

    Ports beyond the built ones are folded onto them (port p goes to p modulo the port count, and
    its patches take the next free slots there). Links can't be folded, so a scenario that uses
    more links than were built fails the test. Returns the scenario's path and the reason it
    can't run, if any.
    """
    path = root / test.case
    sizes = built_sizes(test)
    try:
        scenario = json.loads(path.read_text())
    except ValueError as error:
        return path, f"scenario can't be read: {error}"
    if not sizes and test.rounds is None and not PAIR_VARIANT:
        return path, None
    if PAIR_VARIANT:
        pair_variant(root, scenario)
    scenario.update(sizes)
    if test.rounds is not None:
        scenario["rounds"] = test.rounds
        scenario["description"] = (scenario.get("description", "") +
                                   f" (shortened to {test.rounds} rounds)").strip()
    links = scenario.get("links", 1)
    if "num_links" in sizes and links > sizes["num_links"]:
        return path, f"scenario uses {links} links, the build has {sizes['num_links']}"
    ports = scenario.get("ports", 1)
    if "num_ports" in sizes and ports > sizes["num_ports"]:
        count = sizes["num_ports"]
        for event in scenario.get("events", []):
            if any("port" in patch or "slot" in patch for patch in event.get("patches", [])):
                return path, f"scenario uses {ports} ports and remaps them, the build has {count}"
        used = {}
        for patch in sorted(scenario.get("patches", []),
                            key=lambda entry: (entry.get("port", 0), entry.get("slot", entry["patch"]))):
            port = patch.get("port", 0) % count
            patch["port"] = port
            patch["slot"] = used.get(port, 0)
            used[port] = patch["slot"] + 1
        if any(slots > 16 for slots in used.values()):
            return path, f"the patches of {ports} ports do not fit the slots of {count} ports"
        scenario["ports"] = count
        scenario["description"] = (scenario.get("description", "") +
                                   f" (ports folded from {ports} to {count})").strip()
    derived = folder / "scenario.json"
    derived.write_text(json.dumps(scenario, indent=1) + "\n")
    return derived, None


def run_test(test, root, build_root, build_folder, templates):
    folder = build_root / test.name
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    if not (root / test.filelist).is_file():
        return test, f"file list {test.filelist} missing", folder

    fields = test_fields(test, folder, build_folder, templates)
    deadline = time.monotonic() + test.timeout
    case_folder = folder / "case"
    scenario = None
    if test.case:
        if not (root / test.case).is_file():
            return test, f"scenario {test.case} missing", folder
        scenario, reason = sized_scenario(test, root, folder)
        if reason:
            return test, f"size: {reason}", folder
        reason = run_step([sys.executable, MODEL, "gen", str(scenario), str(case_folder)],
                          folder / "gen.log", test.timeout, root)
        if reason:
            return test, f"stimulus: {reason}", folder
        fields["run_args"] = " ".join([fields["run_args"], shlex.quote(f"+case={case_folder}")]).strip()
    remaining = int(deadline - time.monotonic())
    if remaining <= 0:
        return test, f"timed out after {test.timeout} s", folder
    # Targeted events are placed from a probe run of the same case, at most three stages
    for stage in range(3):
        if not test.case or not (case_folder / "unresolved.txt").exists():
            break
        probe_log = folder / f"probe{stage}.log"
        reason = run_step(fill(templates["run"], fields), probe_log, int(deadline - time.monotonic()), root)
        if reason:
            return test, f"probe run: {reason}", folder
        reason = run_step([sys.executable, MODEL, "resolve", str(scenario), str(case_folder)],
                          folder / f"resolve{stage}.log", int(deadline - time.monotonic()), root)
        if reason:
            return test, f"resolve: {reason}", folder
        scenario = str(case_folder / "resolved.json")
    if test.case and (case_folder / "unresolved.txt").exists():
        return test, "targeted events still unresolved after three probe runs", folder
    remaining = int(deadline - time.monotonic())
    if remaining <= 0:
        return test, f"timed out after {test.timeout} s", folder
    log_path = folder / "run.log"
    reason = run_step(fill(templates["run"], fields), log_path, remaining, root)
    if reason:
        return test, reason, folder
    if not has_line(log_path, CLOSING_LINE):
        return test, f"no '{CLOSING_LINE}' line", folder
    if test.case:
        remaining = int(deadline - time.monotonic())
        if remaining <= 0:
            return test, f"timed out after {test.timeout} s", folder
        check_log = folder / "check.log"
        reason = run_step([sys.executable, MODEL, "check", str(scenario), str(case_folder)],
                          check_log, remaining, root)
        if reason:
            return test, f"model check: {reason}", folder
        if not has_line(check_log, MODEL_CLOSING_LINE):
            return test, f"no '{MODEL_CLOSING_LINE}' line from the model check", folder
    return test, None, folder


def timed(function, *args):
    """Calls function and appends its wall-clock and processor seconds to the tuple it returns."""
    processor.seconds = 0.0
    started = time.monotonic()
    result = function(*args)
    return (*result, (time.monotonic() - started, processor.seconds))


def has_line(path, text):
    """True when the log holds the text alone on a line."""
    return text in (line.strip() for line in path.read_text(errors="replace").splitlines())


def by_length(tests):
    """The tests with the longest time limits first, so that the long ones do not end the run."""
    return sorted(tests, key=lambda test: -test.timeout)


def read_known_issues(root):
    """Test names with a reason, one per line: NAME REASON..."""
    known = {}
    path = root / "dv" / "known_issues.txt"
    if path.is_file():
        for line in path.read_text().splitlines():
            text = line.split("#", 1)[0].strip()
            if text:
                name, _, reason = text.partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


def tree_state(root):
    """The commit and the uncommitted changes of the tree, or None when git cannot tell."""
    try:
        commit = subprocess.run(["git", "rev-parse", "HEAD"], cwd=root, capture_output=True,
                                text=True, check=True).stdout.strip()
        changes = subprocess.run(["git", "status", "--porcelain"], cwd=root, capture_output=True,
                                 text=True, check=True).stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return None
    return commit, changes


def write_outcomes(root, build_root, before, options, outcomes):
    """Writes results.txt: the commit, whether the tree matched it, and one line per test.

    The mutation run takes its clean-tree results from here instead of running the same tests
    again, but only when the tree matched that commit exactly from the start of the run to its end.
    """
    after = tree_state(root)
    clean = before is not None and before == after and not before[1]
    lines = [f"commit {before[0] if before else 'unknown'}", f"clean {'yes' if clean else 'no'}",
             f"options {options}"]
    lines += [f"{status} {name}" for name, status in sorted(outcomes)]
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / "results.txt").write_text("\n".join(lines) + "\n")


def command_templates():
    """The build and run command templates that make passes in the environment."""
    templates = {}
    for key, variable in (("build", "TEST_BUILD_CMD"), ("run", "TEST_RUN_CMD"),
                          ("random_init_compile", "TEST_RANDOM_INIT_COMPILE"),
                          ("random_init_run", "TEST_RANDOM_INIT_RUN"),
                          ("plain_init_run", "TEST_PLAIN_INIT_RUN"),
                          ("quick_build", "TEST_QUICK_BUILD"),
                          ("case_build", "TEST_CASE_BUILD")):
        templates[key] = os.environ.get(variable, "")
    return templates


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/test", help="build folder for all tests")
    parser.add_argument("--only", default="", help="run only tests whose names match one of these blank-separated globs")
    parser.add_argument("--leave-out", default="",
                        help="leave out tests whose names match one of these blank-separated globs")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--build-jobs", type=int, default=1,
                        help="cores that one build compiles on; it holds as many job slots")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on every test's timeout, for slower builds such as coverage")
    parser.add_argument("--case-args", default="",
                        help="compile arguments added to every top-level test, such as its size")
    parser.add_argument("--list", help="read the tests from this one file instead of dv/**/*.tests")
    parser.add_argument("--pair", default="", choices=("", "off", "auto", "always"),
                        help="pair mode of every top-level scenario's patches that set none")
    parser.add_argument("--share", type=float, default=0.5,
                        help="share of the events from measurement errors with --pair")
    parser.add_argument("--label", default="test",
                        help="word before the colon of every result line, such as coverage:test")
    arguments = parser.parse_args()
    if arguments.pair:
        PAIR_VARIANT.update(pair=arguments.pair, share=arguments.share)
    label = arguments.label

    root = Path(__file__).resolve().parent.parent
    templates = command_templates()
    if not templates["run"].strip():
        print(f"FAIL {label}:setup (TEST_RUN_CMD is not set; run the tests through make test)")
        print(f"{label}: 0 passed, 1 failed")
        return 1

    if arguments.list and not (root / arguments.list).is_file():
        print(f"FAIL {label}:setup (no test list {arguments.list})")
        print(f"{label}: 0 passed, 1 failed")
        return 1
    fragments, tests, problems = read_tests(root, arguments.list)
    failed = 0
    for problem in problems:
        print(f"FAIL {label}:parse ({problem})")
        failed += 1
    if not fragments:
        print(f"FAIL {label}:setup (no dv/**/*.tests files)")
        failed += 1
    listed = [test.name for test in tests]
    if arguments.only:
        globs = arguments.only.split()
        tests = [test for test in tests if any(fnmatch.fnmatch(test.name, glob) for glob in globs)]
        if not tests:
            print(f"FAIL {label}:setup (no test matches {arguments.only})")
            failed += 1
    if arguments.leave_out:
        globs = arguments.leave_out.split()
        left = [test.name for test in tests if any(fnmatch.fnmatch(test.name, glob) for glob in globs)]
        # A glob that names no listed test is a slip; one that --only has already removed is not
        unknown = [glob for glob in globs if not any(fnmatch.fnmatch(name, glob) for name in listed)]
        if unknown:
            print(f"FAIL {label}:setup (no test matches --leave-out {' '.join(unknown)})")
            failed += 1
        tests = [test for test in tests if test.name not in left]
        print(f"NOTE {label}: left out by request: {' '.join(left)}")

    build_root = Path(arguments.build)
    if not build_root.is_absolute():
        build_root = root / build_root
    shared_root = build_root.parent / f"{build_root.name}-builds"
    case_args = shlex.split(arguments.case_args)
    for test in tests:
        if test.case:
            test.compile_args += case_args
        test.timeout = max(1, int(test.timeout * arguments.timeout_scale))

    # A run at a reduced size (coverage) leaves out the scenarios that need more links than it
    # builds. Each one is named, and make test runs it at full size.
    if case_args:
        kept = []
        for test in tests:
            built = built_sizes(test).get("num_links") if test.case else None
            needed = scenario_links(root, test) if built is not None else None
            if built is not None and needed is not None and needed > built:
                print(f"NOTE {label}:{test.name} not run at this size (the scenario uses {needed} links, "
                      f"this run builds {built}); make test runs it at full size", flush=True)
            else:
                kept.append(test)
        tests = kept

    # One build per key, the longest (most tests, longest time limit) started first
    builds = {}
    for test in tests:
        if templates["build"].strip():
            key = build_key(test, templates)
            builds.setdefault(key, []).append(test)
    groups = []
    for key, members in builds.items():
        digest = hashlib.sha1(key.encode()).hexdigest()[:10]
        groups.append(Build(key, shared_root / f"{members[0].top}-{digest}", members))
    groups.sort(key=lambda build: (-build.timeout, -len(build.tests)))

    known = read_known_issues(root)
    tree_before = tree_state(root)
    started = time.monotonic()
    passed = 0
    known_failed = 0

    outcomes = []

    def report(test, reason, folder, seconds=(0.0, 0.0)):
        spent = f"{seconds[0]:.0f} s, {seconds[1]:.0f} s CPU"
        nonlocal passed, failed, known_failed
        outcomes.append((test.name, "PASS" if reason is None else "FAIL"))
        if reason is None:
            print(f"PASS {label}:{test.name} ({spent})", flush=True)
            passed += 1
        elif test.name in known:
            log = os.path.relpath(folder, root)
            print(f"KNOWN {label}:{test.name} ({reason}; logs in {log}; {spent}; "
                  f"known issue: {known[test.name]})", flush=True)
            known_failed += 1
        else:
            log = os.path.relpath(folder, root)
            print(f"FAIL {label}:{test.name} ({reason}; logs in {log}; {spent})", flush=True)
            failed += 1

    # A test whose build is done goes ahead of the builds still waiting, so that results come in
    # while the long builds run
    jobs = max(1, arguments.jobs)
    build_jobs = min(jobs, max(1, arguments.build_jobs))
    waiting_builds = list(groups)
    ready_tests = [] if groups else [(test, build_root / test.name) for test in by_length(tests)]
    # A build compiles on --build-jobs cores and holds that many of the job slots
    slots = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        running = set()
        while True:
            while ready_tests or waiting_builds:
                weight = 1 if ready_tests else build_jobs
                if running and sum(slots[job] for job in running) + weight > jobs:
                    break
                if ready_tests:
                    test, build_folder = ready_tests.pop(0)
                    job = pool.submit(timed, run_test, test, root, build_root, build_folder, templates)
                else:
                    job = pool.submit(timed, run_build, waiting_builds.pop(0), root, templates)
                slots[job] = weight
                running.add(job)
            if not running:
                break
            done, running = wait(running, return_when=FIRST_COMPLETED)
            for job in done:
                result = job.result()
                if isinstance(result[0], Build):
                    build, reason, seconds = result
                    print(f"NOTE {label}: build {build.folder.name} for {len(build.tests)} tests "
                          f"({seconds[0]:.0f} s, {seconds[1]:.0f} s CPU)", flush=True)
                    for test in build.tests:
                        if reason:
                            folder = build_root / test.name
                            shutil.rmtree(folder, ignore_errors=True)
                            folder.mkdir(parents=True)
                            report(test, reason, folder)
                        else:
                            ready_tests.append((test, build.folder))
                    ready_tests.sort(key=lambda entry: -entry[0].timeout)
                else:
                    report(*result)

    options = f"case-args={shlex.join(case_args)} timeout-scale={arguments.timeout_scale}"
    write_outcomes(root, build_root, tree_before, options, outcomes)
    print(f"{label}: {passed} passed, {failed} failed, {known_failed} known issues failed as listed "
          f"({time.monotonic() - started:.0f} s)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
