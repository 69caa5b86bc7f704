#!/usr/bin/env python3
"""Line, branch and cover-point report of the flow table's last coverage run."""
import glob
import importlib.util
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "../../.."))

# the lookup engine's report, loaded under its own name
_spec = importlib.util.spec_from_file_location("lookup_report", os.path.join(ROOT, "dv/coverage/report.py"))
base = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(base)

FILE_LIST = "rtl/ct/cza_ct.f"
RTL_PREFIX = "rtl/ct/"
DEFAULT_RUN = "build/ct-dv/run"

# files whose change makes the data stale: the runner, the model, the tests, both file
# lists and every file and include folder that they name
FILE_LISTS = ["rtl/ct/cza_ct.f", "dv/ct/tb/cza_ct_tb.f"]
SOURCES = ["dv/ct/run_tests.sh", "dv/ct/model", "dv/ct/tests"] + FILE_LISTS


def fail(message):
    print("ERROR " + message)
    print("COVERAGE FAIL: 1 problems")
    sys.exit(1)


def sources():
    found = list(SOURCES)
    for file_list in FILE_LISTS:
        with open(file_list) as handle:
            for text in handle:
                text = text.split("//")[0].strip()
                found.append(text[len("+incdir+"):] if text.startswith("+incdir+") else text)
    # files included by path from the repository root
    for source in found:
        if source.endswith((".sv", ".svh")) and os.path.isfile(source):
            with open(source) as handle:
                for name in re.findall(r'^\s*`include\s+"([^"]+)"', handle.read(), re.M):
                    if os.path.isfile(name) and name not in found:
                        found.append(name)
    return [source for source in found if source]


def newer_sources(stamp):
    limit = os.path.getmtime(stamp)
    found = []
    for source in sources():
        if not os.path.exists(source):
            fail(f"{source} is missing")
        paths = [source] if os.path.isfile(source) else \
            [os.path.join(folder, name) for folder, _, names in os.walk(source) for name in names]
        found += [path for path in paths if os.path.getmtime(path) > limit]
    return sorted(found)


def check_data_files(jobs_path):
    # the runner names a known failure by its test name or by its label
    with open(base.KNOWN_FAILURES) as handle:
        known = {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}
    with open(jobs_path) as handle:
        jobs = [text.split()[:2] for text in handle if text.strip()]
    if not jobs:
        base.problem(f"{jobs_path}: no test listed")
    for name, label in jobs:
        if os.path.isfile(os.path.join(os.path.dirname(jobs_path), label + ".dat")):
            continue
        if name in known or label in known:
            print(f"note: no coverage data from {label}, a known failure")
        else:
            base.problem(f"no coverage data from {label}")


def main():
    # --fresh only checks that the data is complete and newer than the sources
    arguments = sys.argv[1:]
    fresh_only = arguments[:1] == ["--fresh"]
    arguments = arguments[fresh_only:]
    if len(arguments) > 1:
        sys.exit("usage: report.py [--fresh] [RUN_DIR]")
    os.chdir(ROOT)
    run = arguments[0] if arguments else DEFAULT_RUN
    data = os.path.join(run, "coverage")
    stamp = os.path.join(data, "complete")
    if not os.path.isfile(stamp):
        fail(f"no complete coverage run in {data}, run COVERAGE=1 bash dv/ct/run_tests.sh")
    stale = newer_sources(stamp)
    if stale:
        fail(f"coverage data in {data} is older than {len(stale)} source files, first {stale[0]}")
    if fresh_only:
        print(f"coverage data in {data} is complete and newer than the sources")
        return
    if not os.path.isfile(os.path.join(data, "jobs.txt")):
        fail(f"no list of the tests of the run in {data}")
    inputs = sorted(glob.glob(os.path.join(data, "*.dat")))
    if not inputs:
        fail(f"no coverage data files in {data}")

    merged = os.path.join(run, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + inputs, check=True)

    # only the flow table's own files are counted
    with open(FILE_LIST) as handle:
        names = [text.strip() for text in handle if text.strip().startswith(RTL_PREFIX)]
    file_list = os.path.join(run, "coverage_files.f")
    with open(file_list, "w") as handle:
        handle.write("\n".join(names) + "\n")

    base.FILE_LIST = file_list
    base.EXCLUSIONS = "dv/ct/coverage/exclusions.txt"
    base.KNOWN_FAILURES = "dv/ct/tests/known_failures.txt"
    base.COVER_POINTS = "dv/ct/coverage/cza_ct_cover_points.sv"
    base.check_data_files = check_data_files
    sys.argv = [sys.argv[0], merged, os.path.join(data, "jobs.txt")]
    base.main()


if __name__ == "__main__":
    main()
