"""Units, the table and tree copies shared by the draw and the runner."""

import fnmatch
import shlex
import subprocess
import tarfile
import io
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "tests", "share", "result"]

# Unit, its RTL, the tests that must catch its faults, and the build that
# elaborates it when it has no test of its own yet
UNITS = [
    ("ingest", ["rtl/tx/ksc_tx_ingest*.sv"], "txlink_top_* top_*"),
    ("coder", ["rtl/tx/ksc_tx_coder*.sv"], "coder_*"),
    ("framer", ["rtl/tx/ksc_tx_framer.sv", "rtl/tx/ksc_tx_sched*.sv", "rtl/tx/ksc_tx_emit.sv",
                "rtl/tx/ksc_tx_pair_state.sv"],
     "txlink_*"),
    ("tx_lane", ["rtl/tx/ksc_tx_lane.sv", "rtl/tx/ksc_tx_return.sv", "rtl/tx/ksc_tx_regs.sv"],
     "txlink_*"),
    ("rx_lane", ["rtl/rx/ksc_rx_lane.sv", "rtl/common/ksc_lane_align.sv"], "rxlink_*"),
    ("segment", ["rtl/rx/ksc_rx_segment*.sv", "rtl/rx/ksc_rx_segbuf.sv", "rtl/rx/ksc_rx_return_tx.sv"],
     "rxlink_*"),
    ("recon", ["rtl/rx/ksc_rx_recon*.sv"], "recon_*"),
    ("voq_xbar", ["rtl/rx/ksc_rx_voq.sv", "rtl/rx/ksc_rx_xbar.sv", "rtl/common/ksc_cell_store.sv"],
     "xbar_* cell_store_*"),
    ("release", ["rtl/rx/ksc_rx_release*.sv"], "release_*"),
    ("control", ["rtl/rx/ksc_rx_control*.sv", "rtl/rx/ksc_rx_map.sv", "rtl/rx/ksc_rx_forward.sv",
                 "rtl/rx/ksc_rx_counters.sv", "rtl/rx/ksc_rx_timebase.sv"], "control_* rx_top_reset_*"),
]

# Builds that elaborate a unit whose tests do not exist yet
FALLBACK_BUILDS = {"rtl/tx/": ("rtl/tx.f", "ksc_tx_top"),
                   "rtl/rx/": ("rtl/rx.f", "ksc_rx_top"),
                   "rtl/common/": ("rtl/rx.f", "ksc_rx_top")}

LINT_COMMAND = ["slang", "--quiet", "--timescale", "1ns/1ps"]


def git(*args, cwd=ROOT):
    return subprocess.run(["git", *args], cwd=cwd, check=True, capture_output=True).stdout


def export_tree(destination, revision="HEAD"):
    """Writes the committed tree at revision into destination."""
    destination.mkdir(parents=True, exist_ok=True)
    archive = git("archive", "--format=tar", revision)
    with tarfile.open(fileobj=io.BytesIO(archive)) as tar:
        tar.extractall(destination, filter="data")


def unit_files(tree, globs):
    files = []
    for pattern in globs:
        files.extend(sorted(str(path.relative_to(tree)) for path in tree.glob(pattern)))
    return files


def read_tests(tree):
    """Test name -> (file list, top, compile arguments) from dv/**/*.tests."""
    tests = {}
    for fragment in sorted((tree / "dv").rglob("*.tests")):
        for line in fragment.read_text().splitlines():
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = shlex.split(text)
            if len(fields) < 5:
                continue
            compile_args = [arg for arg in fields[5:] if arg.startswith(("+define+", "+incdir+", "-G"))]
            tests[fields[0]] = (fields[1], fields[2], compile_args)
    return tests


def matching_tests(tests, globs):
    return sorted(name for name in tests if any(fnmatch.fnmatch(name, glob) for glob in globs.split()))


def rtl_filelist(tree, filelist):
    """A copy of a test's file list without its testbench files, so that the
    elaboration covers the RTL alone and takes a second, not minutes."""
    source = tree / filelist
    if not source.is_file():
        return None
    target = tree / "build" / "gate" / filelist.replace("/", "_")
    target.parent.mkdir(parents=True, exist_ok=True)
    kept = [line for line in source.read_text().splitlines() if not line.strip().startswith("dv/")]
    target.write_text("\n".join(kept) + "\n")
    return str(target.relative_to(tree))


def elaborations(tree, globs, path, baseline):
    """The elaborations that must accept a change to path: the RTL of its
    tests where that elaborates on the clean tree, else the shipped build that
    holds it. Call with the tree clean, because baseline (a dict) is filled here."""
    tests = read_tests(tree)
    builds = set()
    for name in matching_tests(tests, globs):
        filelist = rtl_filelist(tree, tests[name][0])
        if filelist:
            builds.add((filelist, ""))
    builds = sorted(builds)
    fallback = [(filelist, top) for prefix, (filelist, top) in FALLBACK_BUILDS.items()
                if path.startswith(prefix)]
    for build in builds + fallback:
        if build not in baseline:
            baseline[build] = elaborates(tree, [build]) is None
    chosen = [build for build in builds if baseline[build]]
    return chosen or [build for build in fallback if baseline[build]]


def elaborates(tree, builds, timeout=120):
    """Returns None when every build elaborates, or the first error."""
    for filelist, top in builds:
        command = LINT_COMMAND + ["-f", filelist] + (["--top", top] if top else [])
        try:
            result = subprocess.run(command, cwd=tree, capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return f"elaboration of {filelist} timed out"
        except OSError as error:
            return f"cannot start {command[0]}: {error.strerror}"
        if result.returncode != 0:
            errors = [line for line in (result.stdout + result.stderr).splitlines() if "error" in line]
            return f"{filelist} does not elaborate: {errors[0] if errors else 'exit status %d' % result.returncode}"
    return None


def read_table(path=TABLE):
    header = []
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows, path=TABLE):
    lines = list(header)
    lines.append("\t".join(COLUMNS))
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")
