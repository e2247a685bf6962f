#!/usr/bin/env python3
# Regression runner

import argparse
import dataclasses
import fnmatch
import functools
import hashlib
import heapq
import importlib.util
import inspect
import itertools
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
import tomllib
import traceback

MANIFEST_NAME = "tests.toml"
RECORD_NAME = "durations.json"
CPU_RECORD_NAME = "cpu.json"
MODEL_TEST_GLOB = "test_*.py"
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_][A-Za-z0-9_.-]*$")
VERDICT_PATTERN = re.compile(r"^\s*(PASS|FAIL)\b", re.MULTILINE)
FAIL_VERDICT = re.compile(r"^\s*FAIL\b")
ERROR_COUNT = re.compile(r"\b(\d+) errors?\b")
FIGURE_LINE = re.compile(r"^FIGURE (\S+)((?: \S+=\S+)*)\s*$")
FIGURE_MISS = re.compile(r"^(\w+)(>=|>)(\w+)$")
PYTEST_PASSED = re.compile(r"\b(\d+) passed\b")
LOG_TAIL_LINES = 20
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 3600

# Under CPU limits a build gets the CPU time that four compile jobs use in its hour
BUILD_CPU_LIMIT = 4 * BUILD_TIMEOUT
KILL_GRACE = 5
WALL_FACTOR = 4
CPU_CHECK = 2.0
CI_SUFFIX = "@ci"
COVER_COUNTS_NAME = "cover_counts.txt"
COVER_SOURCES_NAME = "cover_sources.txt"
HEARTBEAT = 60
POLL = 0.2
UNKNOWN = float("inf")
CLOCK_TICKS = os.sysconf("SC_CLK_TCK")

STRING_KEYS = {"top", "generator", "checker", "random_state_module", "description"}
LIST_KEYS = {
    "filelists",
    "sources",
    "coverage_sources",
    "defines",
    "plusargs",
    "generator_args",
    "ci_generator_args",
    "checker_args",
}
INT_KEYS = {"seed", "timeout", "random_state"}
BOOL_KEYS = {"verilator", "light_build", "cover_counts"}
TEST_KEYS = STRING_KEYS | LIST_KEYS | INT_KEYS | BOOL_KEYS | {"name"}
APPENDED_KEYS = {"defines", "plusargs"}
PATH_KEYS = {"filelists", "sources", "coverage_sources"}


class SetupError(Exception):
    pass


@dataclasses.dataclass
class Test:
    name: str
    kind: str
    folder: str
    origin: str
    top: str = ""
    filelists: list = dataclasses.field(default_factory=list)
    sources: list = dataclasses.field(default_factory=list)
    coverage_sources: list = dataclasses.field(default_factory=list)
    defines: list = dataclasses.field(default_factory=list)
    plusargs: list = dataclasses.field(default_factory=list)
    seed: int = 1
    timeout: int = DEFAULT_TIMEOUT
    generator: str = ""
    generator_args: list = dataclasses.field(default_factory=list)
    ci_generator_args: list = dataclasses.field(default_factory=list)
    checker: str = ""
    checker_args: list = dataclasses.field(default_factory=list)
    random_state: int | None = None
    random_state_module: str = ""
    verilator: bool = False
    light_build: bool = False
    cover_counts: bool = False
    description: str = ""
    error: str = ""
    ci_form: bool = False

    @property
    def build_sources(self):
        """Sources of the coverage build, which may add files that only Verilator compiles."""
        return self.sources + [path for path in self.coverage_sources if path not in self.sources]

    @property
    def key(self):
        """Name of the test's folder and recorded times, apart for its CI form."""
        return self.name + CI_SUFFIX if self.ci_form else self.name


@dataclasses.dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    elapsed: float
    log: str
    cpu: float = 0.0
    known: bool = False
    seen: str = ""


# Tool command templates


def template(name):
    value = os.environ.get(name)
    if value is None or not value.strip():
        raise SetupError(f"{name} is not set (run the tests through make)")
    return value


def expand(name, **fields):
    return [word.format(**fields) for word in shlex.split(template(name))]


# Manifests


def check_value(key, value, where):
    if key in STRING_KEYS and not isinstance(value, str):
        raise SetupError(f"{where}: {key} must be a string")
    if key in LIST_KEYS and not (
        isinstance(value, list) and all(isinstance(item, str) for item in value)
    ):
        raise SetupError(f"{where}: {key} must be a list of strings")
    if key in INT_KEYS and (not isinstance(value, int) or isinstance(value, bool)):
        raise SetupError(f"{where}: {key} must be an integer")
    if key in BOOL_KEYS and not isinstance(value, bool):
        raise SetupError(f"{where}: {key} must be true or false")


def load_manifest(path, root):
    folder = os.path.dirname(path)
    where = os.path.relpath(path, root)
    try:
        with open(path, "rb") as handle:
            data = tomllib.load(handle)
    except (OSError, tomllib.TOMLDecodeError) as error:
        raise SetupError(f"{where}: {error}") from error

    defaults = {key: value for key, value in data.items() if key != "test"}
    for key, value in defaults.items():
        if key not in TEST_KEYS - {"name"}:
            raise SetupError(f"{where}: unknown key {key}")
        check_value(key, value, where)

    entries = data.get("test", [])
    if not isinstance(entries, list) or not entries:
        raise SetupError(f"{where}: no [[test]] entry")

    tests = []
    for entry in entries:
        for key, value in entry.items():
            if key not in TEST_KEYS:
                raise SetupError(f"{where}: unknown key {key}")
            check_value(key, value, where)
        name = entry.get("name", "")
        if not isinstance(name, str) or not NAME_PATTERN.match(name):
            raise SetupError(f"{where}: test name {name!r} is missing or malformed")

        # Merge folder defaults, appending defines and plusargs
        merged = dict(defaults)
        for key, value in entry.items():
            if key in APPENDED_KEYS:
                merged[key] = list(defaults.get(key, [])) + value
            else:
                merged[key] = value
        for key in PATH_KEYS:
            merged[key] = [os.path.normpath(os.path.join(folder, item)) for item in merged.get(key, [])]
        for key in ("generator", "checker"):
            if merged.get(key):
                merged[key] = os.path.normpath(os.path.join(folder, merged[key]))
        if not merged.get("top"):
            raise SetupError(f"{where}: test {name} has no top")
        if "random_state" in merged and not merged.get("random_state_module"):
            raise SetupError(f"{where}: test {name} sets random_state without random_state_module")
        test = Test(kind="sim", folder=folder, origin=where, **merged)
        ci_arguments(test, where)
        tests.append(test)
    return tests


def ci_arguments(test, where):
    """Generator arguments of the test's CI form, in which each option of ci_generator_args
    replaces the value of the same option in generator_args."""
    arguments = list(test.generator_args)
    pairs = test.ci_generator_args
    if len(pairs) % 2:
        raise SetupError(f"{where}: test {test.name}: ci_generator_args must hold options with their values")
    for option, value in zip(pairs[::2], pairs[1::2]):
        if not option.startswith("-") or option not in arguments[:-1]:
            raise SetupError(f"{where}: test {test.name}: ci_generator_args sets {option}, "
                             "which generator_args does not give with a value")
        arguments[arguments.index(option) + 1] = value
    return arguments


def find_manifests(roots, build):
    found = []
    for root in roots:
        if not os.path.isdir(root):
            raise SetupError(f"test root {root} does not exist")
        for folder, subfolders, files in os.walk(root):
            subfolders[:] = sorted(
                entry
                for entry in subfolders
                if not entry.startswith(".")
                and entry != "__pycache__"
                and os.path.abspath(os.path.join(folder, entry)) != build
            )
            if MANIFEST_NAME in files:
                found.append(os.path.join(folder, MANIFEST_NAME))
    return found


def find_model_tests(folder, root):
    if not folder or not os.path.isdir(folder):
        return []
    tests = []
    for entry in sorted(os.listdir(folder)):
        if fnmatch.fnmatch(entry, MODEL_TEST_GLOB):
            stem = entry[:-3]
            tests.append(
                Test(
                    name=f"model.{stem}",
                    kind="model",
                    folder=folder,
                    origin=os.path.relpath(os.path.join(folder, entry), root),
                    top=os.path.join(folder, entry),
                )
            )
    return tests


@dataclasses.dataclass
class KnownFailure:
    """One line of the known failures: the failure that it excuses and why."""

    test: str
    figure: str
    message: str
    reason: str
    where: str
    name: str = ""
    selectors: dict = dataclasses.field(default_factory=dict)
    measured: str = ""
    operator: str = ""
    limit: str = ""

    def __str__(self):
        if self.figure:
            return f"FIGURE {self.figure}, message '{self.message}'"
        return f"message '{self.message}'"

    def excuses(self, line):
        return fnmatch.fnmatchcase(line.strip(), "*: " + self.message)


def parse_figure(entry):
    """Split the figure field into its FIGURE name, the fields that pick its line, and
    the comparison that states the missed limit."""
    words = entry.figure.split()
    if len(words) < 2:
        raise SetupError(f"{entry.where}: figure '{entry.figure}' needs a name and a "
                         "comparison such as mean>target_mean")
    match = FIGURE_MISS.match(words[-1])
    if not match:
        raise SetupError(f"{entry.where}: '{words[-1]}' is no comparison such as mean>target_mean")
    entry.name = words[0]
    entry.measured, entry.operator, entry.limit = match.groups()
    for word in words[1:-1]:
        key, separator, value = word.partition("=")
        if not separator or not key or not value:
            raise SetupError(f"{entry.where}: '{word}' is no field=value")
        entry.selectors[key] = value


def load_known_failures(path):
    """Known failures by test name, a list for each test."""
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            fields = [field.strip() for field in text.split("|", 3)]
            if len(fields) != 4 or not all(fields):
                raise SetupError(f"{where}: expected test | figure | message | reason, "
                                 "with - for no figure")
            test, figure, message, reason = fields
            if not NAME_PATTERN.match(test):
                raise SetupError(f"{where}: test name {test!r} is malformed")
            entry = KnownFailure(test, "" if figure == "-" else figure, message, reason, where)
            if entry.figure:
                parse_figure(entry)
            known.setdefault(test, []).append(entry)
    return known


def number_of(text):
    try:
        return float(text)
    except ValueError:
        return None


def figure_lines(text):
    """FIGURE lines of a log as (name, fields)."""
    found = []
    for line in text.splitlines():
        match = FIGURE_LINE.match(line.rstrip())
        if match:
            fields = dict(item.split("=", 1) for item in match.group(2).split())
            found.append((match.group(1), fields))
    return found


def unexcused(entries, text, code, fail_regex):
    """What the failed simulation of a listed test shows beyond its listed failures, or ''
    when every failure it reported is one of them and the run reached its verdict."""
    if code is None:
        return "no simulation exit status"
    if code < 0 or code >= 128:
        return f"simulation exit {code}, a crash"
    lines = text.splitlines()
    errors = [line.strip() for line in lines if fail_regex.search(line)]
    others = [line for line in errors if not any(entry.excuses(line) for entry in entries)]
    if others:
        return f"{len(others)} other error messages, the first: {others[0][:200]}"
    if not errors:
        return "no error message of a listed failure"

    # Take the verdict's count of errors, so that an error that printed no message shows
    verdicts = [line.strip() for line in lines if FAIL_VERDICT.match(line)]
    if not verdicts:
        return "no FAIL line, so the run did not reach its verdict"
    for line in verdicts:
        count = ERROR_COUNT.search(line)
        if not count:
            return f"'{line[:200]}', which gives no error count"
        if int(count.group(1)) != len(errors):
            return f"'{line[:200]}' against {len(errors)} error messages of listed failures"

    # Check that each listed failure was seen, and its FIGURE line misses the limit
    figures = figure_lines(text)
    for entry in entries:
        if not any(entry.excuses(line) for line in errors):
            return f"no message '{entry.message}' (the listed failure was not seen)"
        if not entry.figure:
            continue
        matches = [fields for name, fields in figures if name == entry.name
                   and all(key in fields and fnmatch.fnmatchcase(fields[key], value)
                           for key, value in entry.selectors.items())]
        if len(matches) != 1:
            return f"{len(matches)} FIGURE lines match '{entry.figure}', one expected"
        measured = number_of(matches[0].get(entry.measured, ""))
        limit = number_of(matches[0].get(entry.limit, ""))
        if measured is None or limit is None:
            return f"the FIGURE line of '{entry.figure}' lacks {entry.measured} or {entry.limit}"
        missed = measured > limit if entry.operator == ">" else measured >= limit
        if not missed:
            return (f"FIGURE {entry.name} meets its limit ({entry.measured} {measured:g}, "
                    f"{entry.limit} {limit:g})")
    return ""


# Process control


class LimitExceeded(Exception):
    def __init__(self, clock, elapsed, cpu):
        super().__init__(clock)
        self.clock = clock
        self.elapsed = elapsed
        self.cpu = cpu


class Budget:
    """Time left to the steps of one test. A wall-clock budget counts the wall time since
    the start. A CPU budget counts the CPU seconds of the steps' processes, so that a
    loaded machine does not cut a healthy test, with WALL_FACTOR times as much wall time
    for a step that waits without using the CPU."""

    def __init__(self, seconds, cpu):
        self.seconds = seconds
        self.cpu = cpu
        self.start = time.monotonic()

    def left(self, meter):
        """Wall seconds and CPU seconds (None without a CPU budget) left to the next step."""
        now = time.monotonic()
        if not self.cpu:
            return self.start + self.seconds - now, None
        return self.start + WALL_FACTOR * self.seconds - now, self.seconds - sum(meter)


def run_step(command, cwd, log, limits, env, title, meter=None):
    """Run one step; limits are its wall seconds and its CPU seconds, or None for no CPU limit."""
    timeout, cpu_timeout = limits
    log.write(f"== {title}\n$ {shlex.join(command)}\n")
    log.flush()
    try:
        process = subprocess.Popen(
            command,
            cwd=cwd,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
    except OSError as error:
        log.write(f"cannot start: {error}\n")
        return None, f"{title} could not start ({error.strerror})"
    try:
        code, cpu = wait_counted(process, max(timeout, 1), cpu_timeout)
    except LimitExceeded as limit:
        cpu = max(stop_group(process), limit.cpu)
        if meter is not None:
            meter.append(cpu)
        if limit.clock == "cpu":
            log.write(f"\n== {title} killed after {limit.cpu:.0f} s of CPU, "
                      f"{limit.elapsed:.0f} s of wall time\n")
            return None, f"{title} timed out after {limit.cpu:.0f} s of CPU"
        log.write(f"\n== {title} killed after {timeout:.0f} s, CPU {cpu:.1f} s\n")
        if cpu_timeout is not None:
            return None, (f"{title} timed out after {limit.elapsed:.0f} s of wall time "
                          f"with {cpu:.0f} s of CPU")
        return None, f"{title} timed out after {limit.elapsed:.0f} s"
    if meter is not None:
        meter.append(cpu)
    log.write(f"== {title} exit {code}, CPU {cpu:.1f} s\n")
    log.flush()
    return code, ""


def wait_counted(process, timeout, cpu_timeout=None):
    """Wait for a process; return its exit code and the CPU seconds of it and its children.
    Raise LimitExceeded after timeout wall seconds, or once it and its descendants have
    used cpu_timeout CPU seconds."""
    # Reap the process here rather than through Popen, because only wait4 gives its usage
    start = time.monotonic()
    deadline = start + timeout
    check = start + CPU_CHECK
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        now = time.monotonic()
        if cpu_timeout is not None and now >= check:
            check = now + CPU_CHECK
            cpu = group_cpu(process.pid)
            if cpu > cpu_timeout:
                raise LimitExceeded("cpu", now - start, cpu)
        if now > deadline:
            raise LimitExceeded("wall", now - start, 0.0)
        time.sleep(delay)
        delay = min(2 * delay, POLL)


def group_cpu(leader):
    """CPU seconds of a process and its live descendants, with the children they reaped."""
    ticks = 0
    pending = [leader]
    seen = set()
    while pending:
        pid = pending.pop()
        if pid in seen:
            continue
        seen.add(pid)
        try:
            with open(f"/proc/{pid}/stat", encoding="ascii", errors="replace") as handle:
                text = handle.read()
            tasks = os.listdir(f"/proc/{pid}/task")
        except OSError:
            continue

        # Fields after the command name: state, ppid, ..., utime, stime, cutime, cstime
        fields = text[text.rfind(")") + 2:].split()
        if len(fields) > 14:
            ticks += sum(int(value) for value in fields[11:15])
        for task in tasks:
            try:
                with open(f"/proc/{pid}/task/{task}/children", encoding="ascii") as handle:
                    pending += [int(child) for child in handle.read().split()]
            except OSError:
                continue
    return ticks / CLOCK_TICKS


def stop_group(process):
    """Kill the process group; return the CPU seconds of its leader."""
    for sig in (signal.SIGTERM, signal.SIGKILL):
        try:
            os.killpg(process.pid, sig)
        except ProcessLookupError:
            pass
        try:
            return wait_counted(process, KILL_GRACE)[1]
        except LimitExceeded:
            continue
    return 0.0


def tail(path, count=LOG_TAIL_LINES):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines()[-count:]
    except OSError:
        return []


def source_size(test):
    files = list(test.build_sources)
    for filelist in test.filelists:
        folder = os.path.dirname(filelist)
        try:
            with open(filelist, encoding="utf-8") as handle:
                for line in handle:
                    entry = line.split("//", 1)[0].split("#", 1)[0].strip()
                    if entry and not entry.startswith(("-", "+")):
                        files.append(os.path.join(folder, entry))
        except OSError:
            continue
    return sum(os.path.getsize(path) for path in files if os.path.isfile(path))


# Durations


def build_key(test, root):
    # Name files relative to the root, so that a key and its recorded time hold in any clone
    paths = [os.path.relpath(path, root) for path in test.filelists + test.build_sources]
    text = "\n".join([test.top] + paths + test.defines + (["light"] if test.light_build else []))
    return f"{test.top}-{hashlib.sha1(text.encode()).hexdigest()[:8]}"


def read_record(path):
    try:
        with open(path, encoding="utf-8") as handle:
            data = json.load(handle)
    except (OSError, ValueError):
        return {}
    if not isinstance(data, dict):
        return {}
    return {name: float(value) for name, value in data.items() if isinstance(value, (int, float))}


def read_durations(path, mode):
    durations = {}
    if not path or not os.path.exists(path):
        return durations
    column = 1 if mode == "test" else 2
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            if len(fields) != 3:
                raise SetupError(f"{path}:{number}: expected a name and two times")
            if fields[column] != "-":
                try:
                    durations[fields[0]] = float(fields[column])
                except ValueError as error:
                    raise SetupError(f"{path}:{number}: {error}") from error
    return durations


def save_durations(build, path, registered, covered):
    test = read_record(os.path.join(build, "tests", RECORD_NAME))
    coverage = read_record(os.path.join(build, "coverage", RECORD_NAME))
    if not test and not coverage:
        print(f"durations: no recorded times in {build}")
        return 1
    previous = {"test": read_durations(path, "test"), "coverage": read_durations(path, "coverage")}
    for name, value in previous["test"].items():
        test.setdefault(name, value)
    for name, value in previous["coverage"].items():
        coverage.setdefault(name, value)
    coverage = {name: value for name, value in coverage.items() if name in covered}
    names = [name for name in set(test) | set(coverage) if name in registered]
    names.sort(key=lambda name: (-max(test.get(name, 0), coverage.get(name, 0)), name))
    width = max(len(name) for name in names)

    def cell(times, name):
        return f"{times[name]:8.1f}" if name in times else f"{'-':>8}"

    with open(path, "w", encoding="utf-8") as handle:
        handle.write("# Test durations\n#\n")
        handle.write("# Written by dv/run_tests.py --save-durations from the times that make test and\n")
        handle.write("# make coverage recorded in the build folder. The runner starts the longest tests\n")
        handle.write("# first, by the build folder's own record where it has one and else by this file.\n")
        handle.write("# Seconds of one test under make test and under make coverage, - where there is\n")
        handle.write("# no time. A build: line is the Verilator build of make coverage that a test\n")
        handle.write("# names by its top and a hash of its files and defines. A name that ends in\n")
        handle.write("# @ci is the shorter form of a test that make ci-test runs.\n\n")
        for name in names:
            handle.write(f"{name:<{width}} {cell(test, name)} {cell(coverage, name)}\n")
    print(f"durations: {len(names)} tests written to {path}")
    return 0


class Records:
    """Wall and CPU seconds that one area of the build folder recorded, with the committed
    times behind them."""

    def __init__(self, build, area, declared):
        self.folder = os.path.join(build, area)
        self.wall = read_record(os.path.join(self.folder, RECORD_NAME))
        self.cpu = read_record(os.path.join(self.folder, CPU_RECORD_NAME))
        self.declared = declared
        self.changed = False

    def expected(self, key):
        """Expected seconds of a test or build. A CI form without a time of its own takes
        that of the full form, so that it still starts among the long tests."""
        for name in (key, key.removesuffix(CI_SUFFIX)):
            for times in (self.wall, self.declared):
                if name in times:
                    return times[name]
        return UNKNOWN

    def add(self, key, elapsed, cpu):
        self.wall[key] = round(elapsed, 1)
        self.cpu[key] = round(cpu, 1)
        self.changed = True

    def save(self):
        os.makedirs(self.folder, exist_ok=True)
        with open(os.path.join(self.folder, RECORD_NAME), "w", encoding="utf-8") as handle:
            json.dump(self.wall, handle, indent=0, sort_keys=True)
        path = os.path.join(self.folder, CPU_RECORD_NAME)
        with open(path, "w", encoding="utf-8") as handle:
            json.dump(self.cpu, handle, indent=0, sort_keys=True)
        return path


def write_cover_sources(build, tests):
    """List the tests whose cover point counts the coverage report adds up: every test of
    the coverage builds, by its coverage data and its count file, and every test with
    cover_counts that ran in the simulator, by its count file."""
    path = os.path.join(build, "coverage", COVER_SOURCES_NAME)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    lines = []
    for test in sorted(tests, key=lambda test: test.name):
        if test.kind != "sim":
            continue
        if test.verilator:
            folder = os.path.join(build, "coverage", "tests", test.key)
            data = os.path.join(build, "coverage", "dat", f"{test.name}.dat")
            lines.append(f"verilator {test.name} {os.path.join(folder, COVER_COUNTS_NAME)} {data}")
        elif test.cover_counts:
            folder = os.path.join(build, "tests", test.key)
            lines.append(f"simulator {test.name} {os.path.join(folder, COVER_COUNTS_NAME)} -")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("".join(line + "\n" for line in lines))
    return path


def build_groups(tests, root):
    groups = {}
    for test in tests:
        groups.setdefault(build_key(test, root), []).append(test)
    return groups


def build_weight(jobs):
    return max(1, jobs // 2)


def test_priority(expected, test):
    return (expected(test.key), 0)


def build_priority(expected, key, group):
    """Rank a build by its own time and its longest test, then by the size of its sources."""
    longest = max(expected(test.name) for test in group)
    own = expected(f"build:{key}")
    return (longest + (0.0 if own == UNKNOWN else own), source_size(group[0]))


def run_ordered(slots, items):
    """Run (priority, weight, function) items, the highest priority first, while their
    weights fit in the slots. A priority is a tuple, compared in order. A function returns
    the items that its end makes ready. An item may add a fourth field, True, to start
    on as many slots as are free, up to its weight, once one is; its function is then
    called with the slots that it got."""
    ready = []
    order = itertools.count()
    condition = threading.Condition()
    state = {"free": slots, "active": 0}

    def push(item):
        priority, weight, function = item[:3]
        flexible = len(item) > 3 and item[3]
        key = tuple(-value for value in priority)
        heapq.heappush(ready, (key, next(order), min(weight, slots), flexible, function))

    def work(weight, function):
        more = []
        try:
            more = function() or []
        except BaseException:
            # Report the crash where the output can still be written. The item's tests then
            # have no result, which the summary counts as failures.
            try:
                traceback.print_exc()
            except OSError:
                pass
        finally:
            with condition:
                for item in more:
                    push(item)
                state["free"] += weight
                state["active"] -= 1
                condition.notify()

    with condition:
        for item in items:
            push(item)
        while ready or state["active"]:
            needed = (1 if ready[0][3] else ready[0][2]) if ready else 0
            if ready and needed <= state["free"]:
                _, _, weight, flexible, function = heapq.heappop(ready)
                if flexible:
                    weight = min(weight, state["free"])
                    function = functools.partial(function, weight)
                state["free"] -= weight
                state["active"] += 1
                threading.Thread(target=work, args=(weight, function), daemon=True).start()
            else:
                condition.wait()


# Test steps


class Runner:
    def __init__(self, options, known=None):
        self.options = options
        self.known = known or {}
        self.root = options.root
        self.build = options.build
        self.lock = threading.Lock()
        self.done = 0
        self.total = 0
        self.running = {}
        self.fail_regex = re.compile(template("SIM_FAIL_REGEX"), re.MULTILINE)
        self.pytest = importlib.util.find_spec("pytest") is not None
        self.cpu_limits = getattr(options, "cpu_limits", False)

    def environment(self, test, test_dir):
        env = dict(os.environ)
        model = os.path.join(self.root, "dv", "model")
        env["PYTHONPATH"] = os.pathsep.join(
            item for item in (model, env.get("PYTHONPATH", "")) if item
        )
        env["PYTHONDONTWRITEBYTECODE"] = "1"
        env["REPO_ROOT"] = self.root
        env["TEST_NAME"] = test.name
        env["TEST_SEED"] = str(test.seed)
        env["TEST_DIR"] = test_dir
        return env

    def fields(self, test, test_dir):
        return {"seed": test.seed, "dir": test_dir, "name": test.name, "root": self.root}

    def random_seed(self, test):
        if test.random_state is not None:
            return test.random_state
        if self.options.random_state is not None and test.random_state_module:
            return self.options.random_state
        return None

    def simulator_command(self, test):
        command = expand("SIM") + expand("SIM_FLAGS")
        for filelist in test.filelists:
            command += expand("SIM_FILELIST", file=filelist)
        for define in test.defines:
            command += expand("SIM_DEFINE", define=define)
        command += test.sources
        command += expand("SIM_TOP", top=test.top)
        command += expand("SIM_SEED", seed=test.seed)
        seed = self.random_seed(test)
        if seed is not None:
            command += expand("SIM_RANDOM_STATE", seed=seed, module=test.random_state_module)
        return command

    def verilator_command(self, test, binary, coverage):
        command = [binary] + expand("VLT_RUN_FLAGS", seed=test.seed, coverage=coverage)
        if self.random_seed(test) is not None:
            command += expand("VLT_RANDOM_STATE")
        return command

    def missing_inputs(self, test, binary=None):
        paths = test.filelists + (test.build_sources if binary else test.sources)
        paths += [path for path in (test.generator, test.checker) if path]
        return [os.path.relpath(path, self.root) for path in paths if not os.path.exists(path)]

    def run_test(self, test, binary=None):
        start = time.monotonic()
        with self.lock:
            self.running[test.name] = start
        area = os.path.join("coverage", "tests") if binary else "tests"
        test_dir = os.path.join(self.build, area, test.key)
        shutil.rmtree(test_dir, ignore_errors=True)
        os.makedirs(test_dir)
        log_path = os.path.join(test_dir, "run.log")
        meter = []
        outcome = {}
        with open(log_path, "w", encoding="utf-8") as log:
            try:
                passed, reason = self.run_steps(test, test_dir, log, start, binary, meter, outcome)
            except SetupError as error:
                passed, reason = False, str(error)
            except Exception:
                log.write(traceback.format_exc())
                passed, reason = False, "runner error, see log"
        with self.lock:
            del self.running[test.name]
        known = not passed and outcome.get("known", False)
        seen = ""
        if not passed and not known and test.name in self.known:
            seen = outcome.get("seen") or reason
        return Result(test, passed, reason, time.monotonic() - start, log_path, sum(meter),
                      known, seen)

    def heartbeat(self, mode, stop):
        while not stop.wait(HEARTBEAT):
            with self.lock:
                now = time.monotonic()
                running = sorted(self.running.items(), key=lambda item: item[1])
                names = ", ".join(f"{name} {now - begin:.0f} s" for name, begin in running[:6])
                more = f" and {len(running) - 6} more" if len(running) > 6 else ""
                print(f"{mode}: {self.done}/{self.total} done, running {names}{more}", flush=True)

    def run_steps(self, test, test_dir, log, start, binary, meter, outcome):
        if test.error:
            return False, test.error
        if test.kind == "model":
            return self.run_model_test(test, test_dir, log, meter)

        missing = self.missing_inputs(test, binary)
        if missing:
            return False, "missing " + ", ".join(missing)
        env = self.environment(test, test_dir)
        fields = self.fields(test, test_dir)
        budget = Budget(test.timeout, self.cpu_limits)

        # Generate vectors
        if test.generator:
            arguments = [item.format(**fields) for item in test.generator_args]
            code, problem = run_step(
                [sys.executable, test.generator] + arguments,
                test_dir,
                log,
                budget.left(meter),
                env,
                "generator",
                meter,
            )
            if problem:
                return False, problem
            if code != 0:
                return False, f"generator exit {code}"

        # Simulate, asking a bench with the test plan's cover points for their counts
        plusargs = [item.format(**fields) for item in test.plusargs]
        plusargs.append(f"+cover_counts={os.path.join(test_dir, COVER_COUNTS_NAME)}")
        if binary:
            coverage = os.path.join(self.build, "coverage", "dat", f"{test.name}.dat")
            command = self.verilator_command(test, binary, coverage) + plusargs
        else:
            command = self.simulator_command(test) + plusargs
        sim_log = os.path.join(test_dir, "sim.log")
        with open(sim_log, "w", encoding="utf-8") as handle:
            code, problem = run_step(
                command, test_dir, handle, budget.left(meter), env, "simulation", meter
            )
        with open(sim_log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        log.write(text)
        log.flush()
        if problem:
            return False, problem
        verdicts = VERDICT_PATTERN.findall(text)
        failure = ""
        if code != 0:
            failure = f"simulation exit {code}"
        elif self.fail_regex.search(text):
            failure = "error message in simulation log"
        elif "FAIL" in verdicts:
            failure = "testbench printed FAIL"
        elif not verdicts:
            failure = "no PASS line"

        # Excuse a listed test only for its listed failures, and still run its checker
        entries = self.known.get(test.name)
        if failure and not entries:
            return False, failure
        if failure:
            seen = unexcused(entries, text, code, self.fail_regex)
            if seen:
                outcome["seen"] = seen
                return False, failure

        # Check results
        if test.checker:
            arguments = [item.format(**fields) for item in test.checker_args]
            code, problem = run_step(
                [sys.executable, test.checker] + arguments,
                test_dir,
                log,
                budget.left(meter),
                env,
                "checker",
                meter,
            )
            if problem:
                return False, problem
            if code != 0:
                return False, f"checker exit {code}"
        if failure:
            outcome["known"] = True
            return False, failure
        return True, ""

    def run_model_test(self, test, test_dir, log, meter):
        env = self.environment(test, test_dir)
        if self.pytest:
            command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", test.top]
        else:
            command = [sys.executable, os.path.abspath(__file__), "--plain-test", test.top]
        budget = Budget(test.timeout, self.cpu_limits)
        code, problem = run_step(command, test_dir, log, budget.left(meter), env, "model test", meter)
        if problem:
            return False, problem
        log.flush()
        if code != 0:
            return False, f"exit {code}"
        closing = "\n".join(tail(log.name, 4))
        if not any(int(count) for count in PYTEST_PASSED.findall(closing)):
            return False, "no test passed"
        return True, ""

    # Coverage builds

    def build_verilator(self, test, key, jobs):
        start = time.monotonic()
        build_dir = os.path.join(self.build, "coverage", "obj", key)
        os.makedirs(build_dir, exist_ok=True)
        command = expand("VLT_BUILD", top=test.top, dir=build_dir, jobs=jobs)
        for filelist in test.filelists:
            command += expand("VLT_FILELIST", file=filelist)
        for define in test.defines:
            command += expand("VLT_DEFINE", define=define)
        if test.light_build:
            command += expand("VLT_LIGHT_BUILD")
        waivers = os.environ.get("VLT_COVERAGE_WAIVERS", "")
        command += shlex.split(waivers) + test.build_sources
        log_path = os.path.join(build_dir, "build.log")
        meter = []
        with open(log_path, "w", encoding="utf-8") as log:
            budget = Budget(BUILD_CPU_LIMIT if self.cpu_limits else BUILD_TIMEOUT, self.cpu_limits)
            code, problem = run_step(
                command, self.root, log, budget.left(meter), dict(os.environ), "verilator build", meter
            )
        binary = expand("VLT_BINARY", dir=build_dir, top=test.top)[0]
        elapsed = time.monotonic() - start
        cpu = sum(meter)
        with self.lock:
            if problem or code != 0 or not os.path.exists(binary):
                print(f"coverage: build of {key} FAILED ({elapsed:.0f} s)")
                for line in tail(log_path):
                    print(f"    | {line}")
                sys.stdout.flush()
                problem = problem or f"build failed, see {os.path.relpath(log_path, self.root)}"
                return None, problem, cpu
            print(f"coverage: built {key} ({elapsed:.0f} s, CPU {cpu:.0f} s)", flush=True)
        return binary, "", cpu

    # Reporting

    def report(self, result, known):
        with self.lock:
            self.done += 1
            name = result.test.name
            if result.passed and name in known:
                label = "FIXED"
            elif result.passed:
                label = "PASS"
            elif result.known:
                label = "KNOWN FAILURE"
            else:
                label = "FAIL"
            detail = f": {result.reason}" if result.reason else ""
            if result.seen:
                detail += f"; listed as a known failure, but it shows {result.seen}"
            width = len(str(self.total))
            print(
                f"[{self.done:>{width}}/{self.total}] {label:<13} {name} "
                f"({result.elapsed:.1f} s, CPU {result.cpu:.1f} s){detail}",
                flush=True,
            )
            if label == "FAIL":
                print(f"    log: {os.path.relpath(result.log, self.root)}")
                for line in tail(result.log):
                    print(f"    | {line}")
                sys.stdout.flush()


# Plain model tests when pytest is missing


def plain_test(path):
    spec = importlib.util.spec_from_file_location(os.path.basename(path)[:-3], path)
    module = importlib.util.module_from_spec(spec)
    sys.path.insert(0, os.path.dirname(path))
    spec.loader.exec_module(module)
    passed = failed = 0
    for name, function in sorted(vars(module).items()):
        if not name.startswith("test_") or not callable(function):
            continue
        if inspect.signature(function).parameters:
            print(f"FAILED {name}: needs pytest fixtures")
            failed += 1
            continue
        try:
            function()
        except Exception:
            traceback.print_exc()
            print(f"FAILED {name}")
            failed += 1
        else:
            print(f"ok {name}")
            passed += 1
    print(f"{passed} passed" + (f", {failed} failed" if failed else ""))
    return 1 if failed or not passed else 0


# Main


def parse_arguments():
    parser = argparse.ArgumentParser(description="Run the registered tests.")
    parser.add_argument("roots", nargs="*", default=["dv"])
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", "-j", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--filter", action="append", default=[])
    parser.add_argument("--known-failures", default="dv/known_failures.txt")
    parser.add_argument("--model-tests", default="dv/model/tests")
    parser.add_argument("--random-state", type=int)
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--ci", action="store_true",
                        help="every test once, in the coverage build if it has one, with the CI "
                        "form of its generator arguments and CPU time limits")
    parser.add_argument("--cpu-limits", action="store_true",
                        default=os.environ.get("TEST_CPU_LIMITS", "") not in ("", "0"),
                        help="count each time limit in CPU seconds, with four times as much wall "
                        "time (also set by TEST_CPU_LIMITS=1)")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--summary")
    parser.add_argument("--replace-filelist", action="append", default=[], metavar="OLD=NEW")
    parser.add_argument("--timeout", type=int)
    parser.add_argument("--compile-jobs", type=int, help="compile jobs of a coverage build "
                        "(--ci gives a build one a worker)")
    parser.add_argument("--durations", default="dv/durations.txt")
    parser.add_argument("--save-durations", metavar="FILE")
    parser.add_argument("--plain-test", help=argparse.SUPPRESS)
    options = parser.parse_args()
    options.root = os.path.abspath(options.root)
    options.build = os.path.abspath(os.path.join(options.root, options.build))
    if options.ci and options.coverage:
        parser.error("--ci and --coverage cannot be combined")
    options.cpu_limits = options.cpu_limits or options.ci
    return options


def collect(options):
    tests = []
    errors = []
    roots = [os.path.abspath(os.path.join(options.root, root)) for root in options.roots]
    for path in find_manifests(roots, options.build):
        try:
            tests += load_manifest(path, options.root)
        except SetupError as error:
            errors.append(str(error))
    if not options.coverage:
        model = os.path.join(options.root, options.model_tests)
        tests += find_model_tests(model, options.root)

    # Reject duplicate names
    seen = {}
    for test in tests:
        if test.name in seen:
            errors.append(f"{test.origin}: test {test.name} is also defined in {seen[test.name]}")
        seen.setdefault(test.name, test.origin)

    patterns = [pattern for item in options.filter for pattern in item.split(",") if pattern]
    if patterns:
        tests = [test for test in tests if any(fnmatch.fnmatch(test.name, p) for p in patterns)]
    if options.coverage:
        tests = [test for test in tests if test.verilator or test.cover_counts]
    if getattr(options, "ci", False):
        for test in tests:
            if test.ci_generator_args:
                test.generator_args = ci_arguments(test, test.origin)
                test.ci_form = True

    # Swap file lists, as for a netlist in place of the RTL
    for item in options.replace_filelist:
        old, separator, new = item.partition("=")
        if not separator or not old or not new:
            errors.append(f"--replace-filelist {item}: expected OLD=NEW")
            continue
        old = os.path.abspath(os.path.join(options.root, old))
        new = os.path.abspath(os.path.join(options.root, new))
        for test in tests:
            if test.kind != "sim":
                continue
            if old not in test.filelists:
                test.error = f"does not use {os.path.relpath(old, options.root)}, so it was not replaced"
                continue
            test.filelists = [new if path == old else path for path in test.filelists]
    if options.timeout is not None:
        for test in tests:
            test.timeout = options.timeout
    return tests, errors


def main():
    options = parse_arguments()
    if options.plain_test:
        return plain_test(options.plain_test)
    if options.save_durations:
        try:
            tests, errors = collect(options)
            path = os.path.join(options.root, options.save_durations)
            covered = {test.name for test in tests if test.verilator}
            covered |= {f"build:{build_key(test, options.root)}" for test in tests if test.verilator}
            covered |= {test.name + CI_SUFFIX for test in tests if test.verilator and test.ci_generator_args}
            names = covered | {test.name for test in tests}
            names |= {test.name + CI_SUFFIX for test in tests if test.ci_generator_args}
            return save_durations(options.build, path, names, covered)
        except SetupError as error:
            print(f"durations: {error}")
            return 1

    try:
        tests, errors = collect(options)
        known = load_known_failures(os.path.join(options.root, options.known_failures))
    except SetupError as error:
        print(f"test: {error}")
        print("0 passed, 1 failed")
        return 1

    if options.list:
        for test in tests:
            print(f"{test.name:<40} {test.origin}")
        return 0

    for error in errors:
        print(f"test: manifest error: {error}")
    run_kind = "coverage" if options.coverage else "ci" if options.ci else "test"
    mode = "coverage" if options.coverage else "test"
    if not tests and not errors:
        print(f"{mode}: no test registered" + (" for Verilator" if options.coverage else ""))
        print("0 passed, 1 failed")
        return 1

    try:
        runner = Runner(options, known)
    except SetupError as error:
        print(f"{mode}: {error}")
        print("0 passed, 1 failed")
        return 1
    runner.total = len(tests)
    jobs = max(1, options.jobs)
    print(f"{mode}: {len(tests)} tests on {jobs} workers, logs in "
          f"{os.path.relpath(options.build, options.root)}/", flush=True)

    # Start the longest work first, by the times this build folder recorded and else by
    # the committed ones. Unknown tests go first, because a new test may be long.
    try:
        durations = os.path.join(options.root, options.durations)
        plain = Records(options.build, "tests", read_durations(durations, "test"))
        covered = Records(options.build, "coverage", read_durations(durations, "coverage"))
    except SetupError as error:
        print(f"{mode}: {error}")
        plain = Records(options.build, "tests", {})
        covered = Records(options.build, "coverage", {})
    cpu_total = []
    results = []

    def test_item(test, binary=None):
        records = covered if binary else plain

        def run():
            result = runner.run_test(test, binary)
            runner.report(result, known)
            results.append(result)
            cpu_total.append(result.cpu)
            if not test.error:
                records.add(test.key, result.elapsed, result.cpu)

        return (test_priority(records.expected, test), 1, run)

    def build_items(group_tests, weight, compile_jobs, flexible=False):
        groups = build_groups(group_tests, options.root)
        if flexible and groups:
            print(f"{mode}: {len(groups)} Verilator builds, each on up to {weight} workers with "
                  "a compile job per worker", flush=True)
        elif groups or options.coverage:
            print(f"{mode}: {len(groups)} Verilator builds, {jobs // weight} at a time with "
                  f"{compile_jobs} compile jobs each", flush=True)
        os.makedirs(os.path.join(options.build, "coverage", "dat"), exist_ok=True)

        def build_item(key, group):
            def build(workers=None):
                start = time.monotonic()
                with runner.lock:
                    runner.running[f"build {key}"] = start
                try:
                    binary, problem, cpu = runner.build_verilator(group[0], key, workers or compile_jobs)
                except Exception as error:
                    binary, problem, cpu = None, f"runner error in the build: {error}", 0.0
                with runner.lock:
                    del runner.running[f"build {key}"]
                covered.add(f"build:{key}", time.monotonic() - start, cpu)
                cpu_total.append(cpu)
                for test in group:
                    if binary is None:
                        test.error = problem
                return [test_item(test, binary or "none") for test in group]

            return (build_priority(covered.expected, key, group), weight, build, flexible)

        return [build_item(key, group) for key, group in groups.items()]

    if options.coverage:
        # Give each build a compile job per worker but count it as half the workers, so that
        # two builds share the machine, and start a build's tests when it ends. Beside other
        # work fewer compile jobs keep the simulations, whose time limits count wall time,
        # from starving.
        in_builds = [test for test in tests if test.verilator]
        items = build_items(in_builds, build_weight(jobs), max(1, options.compile_jobs or jobs))
        in_simulator = [test for test in tests if not test.verilator]
        if in_simulator:
            print(f"{mode}: {len(in_simulator)} tests in the simulator for their cover point counts: "
                  f"{', '.join(test.name for test in in_simulator)}", flush=True)
        items += [test_item(test) for test in in_simulator]
    elif options.ci:
        # Start a build on up to half the workers, as many as are free, and compile with a
        # job per worker, so that the pool neither idles for a build nor runs more processes
        # than it has workers
        in_builds = [test for test in tests if test.verilator]
        print(f"{mode}: {len(in_builds)} tests in the Verilator coverage builds, "
              f"{len(tests) - len(in_builds)} in the simulator or pytest", flush=True)
        items = build_items(in_builds, build_weight(jobs), None, flexible=True)
        items += [test_item(test) for test in tests if not test.verilator]
    else:
        items = [test_item(test) for test in tests]

    stop = threading.Event()
    threading.Thread(target=runner.heartbeat, args=(mode, stop), daemon=True).start()
    run_ordered(jobs, items)
    stop.set()
    areas = {"test": [plain], "coverage": [covered], "ci": [plain, covered]}[run_kind]
    if run_kind == "coverage" and plain.changed:
        areas.append(plain)
    saved = [records.save() for records in areas]
    if run_kind != "test":
        write_cover_sources(options.build, tests)
    print(f"{mode}: CPU {sum(cpu_total) / 60:.1f} min, recorded in "
          f"{' and '.join(os.path.relpath(path, options.root) for path in saved)}", flush=True)

    # Summary
    results.sort(key=lambda result: result.test.name)
    failures = [r for r in results if not r.passed and not r.known]
    known_failures = [r for r in results if r.known]
    fixed = [r for r in results if r.passed and r.test.name in known]
    passed = [r for r in results if r.passed]
    if failures:
        print(f"\n{mode}: failures")
        for result in failures:
            print(f"  {result.test.name}: {result.reason} "
                  f"({os.path.relpath(result.log, options.root)})")
            if result.test.name in known:
                print(f"    seen: {result.seen}")
                for entry in known[result.test.name]:
                    print(f"    listed in {options.known_failures}: {entry}")
    if known_failures:
        print(f"\n{mode}: known failures, listed in {options.known_failures}")
        for result in known_failures:
            for entry in known[result.test.name]:
                print(f"  {result.test.name}: {result.reason}, {entry} (known: {entry.reason})")
    if fixed:
        print("\n" + "!" * 72)
        print(f"{mode}: these known failures now PASS; remove them from {options.known_failures}")
        for result in fixed:
            print(f"  {result.test.name}")
        print("!" * 72)
    stale = sorted(set(known) - {test.name for test in tests})
    if stale and not options.filter and not options.coverage:
        print(f"\n{mode}: {options.known_failures} names tests that do not exist: {', '.join(stale)}")

    # Count every test that a crashed worker left without a result as failed
    finished = {result.test.name for result in results}
    lost = sorted(test.name for test in tests if test.name not in finished)
    if lost:
        print(f"\n{mode}: {len(lost)} tests left no result (a runner crash): {', '.join(lost)}")

    failed = len(failures) + len(errors) + len(lost)
    print(f"\n{mode}: {len(known_failures)} known failures, {len(fixed)} fixed, "
          f"{failed} unexpected failures")
    summary = f"{len(passed)} passed, {failed} failed"
    print(summary, flush=True)
    if options.summary:
        os.makedirs(os.path.dirname(os.path.abspath(options.summary)), exist_ok=True)
        with open(options.summary, "w", encoding="utf-8") as handle:
            handle.write(summary + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
