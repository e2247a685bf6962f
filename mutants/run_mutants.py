#!/usr/bin/env python3
# Mutation run

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading

COLUMNS = ["id", "file", "line", "class", "old", "new", "test", "ci", "waiver"]
MAX_WAIVERS = 2
BUILD_TIMEOUT = 600

# A mutant may hang its test, so each run is cut at four times the test's
# unmutated time, and never below two minutes. The cut counts as an error.
MIN_TIMEOUT = 120
TIMEOUT_FACTOR = 4
KILLING_REASONS = ("simulation exit", "error message in simulation log", "testbench printed FAIL",
                   "checker exit")
FAIL_VERDICT = re.compile(r"^\s*FAIL\b", re.MULTILINE)
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ARGV_LOCK = threading.Lock()


class TableError(Exception):
    pass


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue

            # Pad empty trailing columns, which editors may drop
            if len(COLUMNS) - 2 <= len(fields) < len(COLUMNS):
                fields += [""] * (len(COLUMNS) - len(fields))
            if len(fields) != len(COLUMNS):
                raise TableError(f"{path}:{number}: {len(fields)} columns, {len(COLUMNS)} expected")
            row = dict(zip(COLUMNS, fields))
            if row["ci"] not in ("yes", "no"):
                raise TableError(f"{path}:{number}: ci must be yes or no")
            if not row["line"].isdigit():
                raise TableError(f"{path}:{number}: line {row['line']!r} is no number")
            rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        raise TableError(f"{path}: an id is used twice")
    return rows


# Copies of the tree


def copy_tree(destination, skipped):
    shutil.rmtree(destination, ignore_errors=True)

    def ignore(folder, names):
        return [
            name for name in names
            if name in (".git", "__pycache__")
            or os.path.abspath(os.path.join(folder, name)) in skipped
        ]

    shutil.copytree(ROOT, destination, symlinks=True, ignore=ignore)


def apply_row(tree, row):
    """Put the row's new line into the copy; return a problem or an empty string."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return f"line gone: {row['file']} does not exist"
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved, as long as its text is unique
        matches = [number for number, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return f"line gone: {row['file']}:{row['line']} no longer holds the old text"
        index = matches[0]
        print(f"mutants: {row['id']} follows its line to {row['file']}:{index + 1}")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    return ""


# Tests through the regression runner of the copy


def load_runner(tree, name, build):
    spec = importlib.util.spec_from_file_location(
        f"run_tests_{name}", os.path.join(tree, "dv", "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)

    # Parse the runner's own options, one thread at a time
    with ARGV_LOCK:
        saved = sys.argv
        sys.argv = ["run_tests.py", "--root", tree, "--build", build, "-j", "1", "dv"]
        try:
            options = module.parse_arguments()
        finally:
            sys.argv = saved
    return module, options


def find_test(module, options, test_name):
    tests, errors = module.collect(options)
    matches = [test for test in tests if test.name == test_name]
    if not matches:
        problem = "; ".join(errors) or f"no test named {test_name}"
        return None, problem
    return matches[0], ""


def run_test(tree, build, name, test_name, timeout=None):
    """Run one test on a tree; return (passed, reason, elapsed, log, runner, test)."""
    module, options = load_runner(tree, name, build)
    test, problem = find_test(module, options, test_name)
    if test is None:
        return False, problem, 0.0, "", None, None
    if timeout is not None:
        test.timeout = min(test.timeout, timeout)
    runner = module.Runner(options)
    result = runner.run_test(test)
    return result.passed, result.reason, result.elapsed, result.log, runner, test


def builds(runner, test, work):
    """Elaborate the test's sources with the simulator; return a problem or ''."""
    simulate = shlex.split(os.environ["SIM"])
    command = runner.simulator_command(test)
    if command[: len(simulate)] != simulate:
        return "build check: the simulator command has an unexpected form"
    command = shlex.split(os.environ["SIM_ELAB"]) + command[len(simulate):]
    log_path = os.path.join(work, "build_check.log")
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            code = subprocess.run(command, cwd=work, stdin=subprocess.DEVNULL, stdout=log,
                                  stderr=subprocess.STDOUT, timeout=BUILD_TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return f"build check timed out after {BUILD_TIMEOUT} s"
    if code != 0:
        return f"build error, see {log_path}"
    return ""


def classify(reason, log_path, runner, test, work):
    """Sort a failed run into killed or error."""
    if not reason.startswith(KILLING_REASONS):
        return "error", reason
    problem = builds(runner, test, work)
    if problem:
        return "error", problem

    # Name the check that failed
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        lines = handle.read().splitlines()
    failing = re.compile(os.environ["SIM_FAIL_REGEX"])
    tree = os.path.join(work, "tree") + os.sep
    checks = [line.strip().replace(tree, "") for line in lines
              if failing.search(line) or FAIL_VERDICT.match(line)]
    if reason.startswith("simulation exit") and not checks:
        return "error", f"{reason} with no failed check in the log"
    return "killed", f"{reason}: {checks[0][:100]}" if checks else reason


# Rows


def run_row(row, base_seconds, work_root, skipped, keep):
    work = os.path.join(work_root, row["id"])
    tree = os.path.join(work, "tree")
    build = os.path.join(work, "build")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    # Apply the fault to a copy
    copy_tree(tree, skipped)
    problem = apply_row(tree, row)
    if problem:
        return "error", problem, 0.0

    # Run the row's test on the copy
    timeout = max(MIN_TIMEOUT, int(TIMEOUT_FACTOR * base_seconds))
    passed, reason, elapsed, log, runner, test = run_test(tree, build, row["id"], row["test"],
                                                          timeout)
    if runner is None:
        outcome, detail = "error", reason
    elif passed:
        outcome, detail = "survived", "test passed"
    else:
        outcome, detail = classify(reason, log, runner, test, work)
    # Drop the copy and its build once the outcome is known, to bound the disk a run needs
    if not keep:
        shutil.rmtree(work, ignore_errors=True)
    return outcome, detail, elapsed


def main():
    parser = argparse.ArgumentParser(description="Run the mutation table against copies of the RTL.")
    parser.add_argument("--table", default=os.path.join(ROOT, "mutants", "table.tsv"))
    parser.add_argument("--all", action="store_true", help="every row that names a test")
    parser.add_argument("--rows", default="", help="comma-separated ids")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    options = parser.parse_args()

    # Take the row choice from make as well
    choice = os.environ.get("MUTANTS_ROWS", "")
    if choice == "all":
        options.all = True
    elif choice and not options.rows:
        options.rows = choice

    work_root = os.path.abspath(os.environ.get("MUTANTS_BUILD", os.path.join(ROOT, "build", "mutants")))
    jobs = max(1, int(os.environ.get("JOBS", os.cpu_count() or 2)))
    missing = [name for name in ("SIM", "SIM_ELAB", "SIM_FAIL_REGEX") if not os.environ.get(name)]
    if missing:
        print(f"mutants: {', '.join(missing)} not set (run through make mutants)")
        return 1

    # Read the table and pick the rows
    try:
        rows = read_table(options.table)
    except (OSError, TableError) as error:
        print(f"mutants: {error}")
        return 1
    waived = [row for row in rows if row["waiver"]]
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} rows are waived, at most {MAX_WAIVERS} may be")
        return 1
    if options.rows:
        wanted = options.rows.split(",")
        unknown = set(wanted) - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no rows {', '.join(sorted(unknown))}")
            return 1
        selected = [row for row in rows if row["id"] in wanted]
    elif options.all:
        selected = [row for row in rows if row["test"]]
    else:
        selected = [row for row in rows if row["ci"] == "yes"]
    if not selected:
        print(f"mutants: no row to run in {os.path.relpath(options.table, ROOT)}")
        return 1
    print(f"mutants: {len(selected)} of {len(rows)} rows, {jobs} at a time, work in {work_root}",
          flush=True)

    skipped = {work_root, os.path.join(ROOT, "build")}
    os.makedirs(work_root, exist_ok=True)
    results = {}

    # Mark rows without a test as errors
    runnable = []
    for row in selected:
        if row["test"]:
            runnable.append(row)
        else:
            results[row["id"]] = ("error", "no test named in the table", 0.0)

    # Run each test once on an unmutated copy
    base = os.path.join(work_root, "base")
    base_tree = os.path.join(base, "tree")
    shutil.rmtree(base, ignore_errors=True)
    copy_tree(base_tree, skipped)
    tests = sorted({row["test"] for row in runnable})
    baseline = {}
    print(f"mutants: baseline of {len(tests)} tests on the unmutated copy", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {
            pool.submit(run_test, base_tree, os.path.join(base, "build"), f"base_{index}", name):
            name for index, name in enumerate(tests)
        }
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            passed, reason, elapsed, _, _, _ = future.result()
            baseline[name] = (passed, reason, elapsed)
            state = "passes" if passed else f"FAILS ({reason})"
            print(f"mutants: baseline {name} {state} in {elapsed:.0f} s", flush=True)

    # Run the rows
    pending = []
    for row in runnable:
        passed, reason, elapsed = baseline[row["test"]]
        if passed:
            pending.append(row)
        else:
            results[row["id"]] = ("error", f"test fails on the unmutated tree: {reason}", 0.0)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {
            pool.submit(run_row, row, baseline[row["test"]][2], work_root, skipped, options.keep):
            row for row in pending
        }
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                results[row["id"]] = future.result()
            except Exception as error:
                results[row["id"]] = ("error", f"run failed: {error}", 0.0)
            outcome, detail, elapsed = results[row["id"]]
            print(f"mutants: {row['id']} {outcome} ({row['file']}:{row['line']}, "
                  f"{row['test']}, {elapsed:.0f} s): {detail}", flush=True)

    # Summarize
    print()
    print(f"{'id':<5} {'class':<8} {'line':<28} {'test':<28} {'result':<9} detail")
    failures = 0
    counts = {"killed": 0, "survived": 0, "error": 0}
    with open(os.path.join(work_root, "results.tsv"), "w", encoding="utf-8") as summary:
        summary.write("id\tfile\tline\tclass\ttest\tresult\tdetail\n")
        for row in selected:
            outcome, detail, _ = results[row["id"]]
            counts[outcome] += 1
            if outcome != "killed":
                if row["waiver"]:
                    detail = f"waived: {row['waiver']}"
                else:
                    failures += 1
            where = f"{row['file']}:{row['line']}"
            print(f"{row['id']:<5} {row['class']:<8} {where:<28} {row['test'] or '-':<28} "
                  f"{outcome:<9} {detail}")
            summary.write("\t".join([row["id"], row["file"], row["line"], row["class"],
                                     row["test"], outcome, detail]) + "\n")
    print(f"\nmutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['error']} errors, {failures} not waived")
    if failures:
        print("mutants: FAIL")
        return 1
    print("mutants: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
