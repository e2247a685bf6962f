#!/usr/bin/env python3
# Schedule replay

import argparse
import heapq
import itertools
import json
import os
import re
import sys

import run_tests

REPORT_CPU = re.compile(r"- Verilator: Walltime .*; cpu ([0-9.]+) s on")


class Task:
    def __init__(self, name, phases, weight=1, after=None, timeout=None, cpu_limit=False,
                 flexible=False):
        """A phase is its CPU seconds and the processes that share them, None for as many as
        the task's workers. The timeout counts CPU seconds under a CPU limit, and else wall
        seconds. A flexible task starts on as many workers as are free, up to its weight."""
        self.name = name
        self.cpu_limit = cpu_limit
        self.flexible = flexible
        self.phases = [[cpu, width] for cpu, width in phases if cpu > 0] or [[0.0, 1]]
        self.cpu = sum(phase[0] for phase in self.phases)
        self.weight = weight
        self.after = after or (lambda: [])
        self.timeout = timeout
        self.start = None
        self.end = None


class Queue:
    """Ready work of one runner, started as run_ordered starts it."""

    def __init__(self, name, items, slots):
        self.name = name
        self.ready = []
        self.order = itertools.count()
        self.slots = slots
        self.free = slots
        for priority, task in items:
            self.push(priority, task)

    def push(self, priority, task):
        heapq.heappush(self.ready, (tuple(-value for value in priority), next(self.order), task))

    def start(self, now):
        started = []
        while self.ready:
            head = self.ready[0][2]
            if (1 if head.flexible else min(head.weight, self.slots)) > self.free:
                break
            _, _, task = heapq.heappop(self.ready)
            task.weight = min(task.weight, self.slots, self.free)
            for phase in task.phases:
                phase[1] = phase[1] or task.weight
            task.queue = self
            task.start = now
            self.free -= task.weight
            started.append(task)
        return started


def share(tasks, cores):
    """Split the cores as the kernel does, equally over the processes of the running tasks."""
    processes = sum(task.phases[0][1] for task in tasks)
    each = min(1.0, cores / processes)
    return {task: each * task.phases[0][1] for task in tasks}


def replay(lanes, cores):
    """Run the lanes side by side on shared cores, each lane's queues in turn. Return every
    finished task and the end of each queue by its name."""
    lanes = [list(lane) for lane in lanes]
    running = []
    finished = []
    ends = {}
    now = 0.0
    while any(lanes) or running:
        for lane in lanes:
            # Move on in the lane once its queue has nothing left
            while lane and not lane[0].ready and not any(task.queue is lane[0] for task in running):
                ends[lane[0].name] = now
                lane.pop(0)
            if lane:
                running += lane[0].start(now)
        if not running:
            if any(lanes):
                raise RuntimeError("replay stalled with work that never fits")
            break

        # Advance to the end of the first phase to finish
        rates = share(running, cores)
        step = min(task.phases[0][0] / rates[task] for task in running)
        now += step
        for task in list(running):
            task.phases[0][0] -= step * rates[task]
            if task.phases[0][0] > 1e-6:
                continue
            task.phases.pop(0)
            if task.phases:
                continue
            running.remove(task)
            task.end = now
            finished.append(task)
            task.queue.free += task.weight
            for priority, follower in task.after():
                task.queue.push(priority, follower)
    return finished, ends


def read_json(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return json.load(handle)
    except (OSError, ValueError):
        return {}


def verilator_cpu(build, key):
    """CPU seconds of Verilator itself in a coverage build, from its report."""
    path = os.path.join(build, "coverage", "obj", key, "build.log")
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            found = REPORT_CPU.findall(handle.read())
    except OSError:
        return None
    return float(found[-1]) if found else None


class Area:
    """CPU seconds that one area of the build folder recorded, and the runner's expected times."""

    def __init__(self, options, area, column, missing):
        folder = os.path.join(options.build, area)
        self.cpu = read_json(os.path.join(folder, run_tests.CPU_RECORD_NAME))
        declared = run_tests.read_durations(os.path.join(options.root, options.durations), column)
        self.records = run_tests.Records(options.build, area, declared)
        if not options.use_record:
            self.records.wall = {}
        self.scale = options.scale
        self.missing = missing

    def expected(self, key):
        return self.records.expected(key)

    def cost(self, name):
        if name not in self.cpu:
            self.missing.append(name)
            return 0.0
        return self.cpu[name] * self.scale


def plan(options, mode, jobs):
    """Tasks of make test, make coverage or make ci-test with the runner's priorities."""
    runner_options = argparse.Namespace(
        root=options.root,
        build=options.build,
        roots=["dv"],
        model_tests=os.path.join("dv", "model", "tests"),
        coverage=mode == "coverage",
        ci=mode == "ci-test",
        filter=[],
        replace_filelist=[],
        timeout=None,
    )
    tests, errors = run_tests.collect(runner_options)
    if errors:
        raise run_tests.SetupError("; ".join(errors))
    missing = []
    plain = Area(options, "tests", "test", missing)
    covered = Area(options, "coverage", "coverage", missing)
    cpu_limit = options.cpu_limits or mode == "ci-test"

    def test_item(test, area):
        task = Task(test.key, [(area.cost(test.key), 1)], timeout=test.timeout, cpu_limit=cpu_limit)
        return (run_tests.test_priority(area.expected, test), task)

    def build_items(group_tests, weight, compile_jobs, flexible=False):
        items = []
        for key, group in run_tests.build_groups(group_tests, options.root).items():
            total = covered.cost(f"build:{key}")
            serial = verilator_cpu(options.build, key)
            if serial is None:
                missing.append(f"the Verilator report of {key}")
                serial = 0.0
            serial = min(serial * options.scale, total)
            followers = [test_item(test, covered) for test in group]
            limit = run_tests.BUILD_CPU_LIMIT if cpu_limit else run_tests.BUILD_TIMEOUT
            task = Task(f"build:{key}", [(serial, 1), (total - serial, compile_jobs)], weight,
                        after=lambda followers=followers: followers, timeout=limit,
                        cpu_limit=cpu_limit, flexible=flexible)
            items.append((run_tests.build_priority(covered.expected, key, group), task))
        return items

    if mode == "test":
        items = [test_item(test, plain) for test in tests]
    elif mode == "coverage":
        items = build_items([test for test in tests if test.verilator], run_tests.build_weight(jobs),
                            options.compile_jobs or jobs)
        items += [test_item(test, plain) for test in tests if not test.verilator]
    else:
        items = build_items([test for test in tests if test.verilator], run_tests.build_weight(jobs),
                            None, flexible=True)
        items += [test_item(test, plain) for test in tests if not test.verilator]
    if missing:
        names = ", ".join(sorted(missing)[:5]) + (f" and {len(missing) - 5} more" if len(missing) > 5 else "")
        raise run_tests.SetupError(f"{mode}: no CPU time recorded for {names}")
    return items


def lane_queues(options, lane):
    """Queues of one lane, as .ci/run writes it: make targets with their workers."""
    queues = []
    for entry in lane.split():
        target, _, workers = entry.partition(":")
        jobs = int(workers or options.cores)
        if target in ("test", "coverage", "ci-test"):
            queues.append(Queue(target, plan(options, target, jobs), jobs))
            continue
        if target not in options.work:
            raise run_tests.SetupError(f"lane {lane}: no --work time for {target}")
        seconds, width = options.work[target]
        task = Task(target, [(seconds * options.scale, min(width, jobs))])
        queues.append(Queue(target, [((0,), task)], 1))
    return queues


def read_work(specs):
    work = {}
    for spec in specs:
        name, _, value = spec.partition("=")
        seconds, _, width = value.partition(":")
        try:
            work[name] = (float(seconds), int(width or 1))
        except ValueError as error:
            raise run_tests.SetupError(f"--work {spec}: expected NAME=CPU_SECONDS[:WIDTH]") from error
    return work


def minutes(seconds):
    return f"{int(seconds // 60)} min {int(seconds % 60):2d} s"


def main():
    parser = argparse.ArgumentParser(
        description="Replay the CPU times that make test, make coverage or make ci-test recorded "
        "in a build folder through the runner's start order, on cores that run nothing else.")
    parser.add_argument("lanes", nargs="+", metavar="LANE",
                        help="make targets run in turn, each with its workers after a colon, such "
                        "as 'test:4 mutants:4'; the lanes run side by side")
    parser.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    parser.add_argument("--build", default="build")
    parser.add_argument("--cores", type=int, default=8)
    parser.add_argument("--durations", default="dv/durations.txt")
    parser.add_argument("--use-record", action="store_true",
                        help="order by the build folder's own times, as a second run would")
    parser.add_argument("--work", action="append", default=[], metavar="NAME=CPU[:WIDTH]",
                        help="CPU seconds and width of a target that the runner does not record")
    parser.add_argument("--compile-jobs", type=int, help="compile jobs of a coverage build, as "
                        "COMPILE_JOBS gives them (ci-test gives a build one a worker)")
    parser.add_argument("--cpu-limits", action="store_true",
                        help="time limits of test and coverage count CPU seconds, as with "
                        "TEST_CPU_LIMITS=1 (ci-test always counts them so)")
    parser.add_argument("--scale", type=float, default=1.0,
                        help="factor on every CPU time, from a loaded machine to a quiet one")
    parser.add_argument("--longest", type=int, default=6, help="late finishers to list")
    options = parser.parse_args()
    options.root = os.path.abspath(options.root)
    options.build = os.path.abspath(os.path.join(options.root, options.build))

    try:
        options.work = read_work(options.work)
        lanes = [lane_queues(options, lane) for lane in options.lanes]
    except run_tests.SetupError as error:
        print(f"replay: {error}")
        return 1
    finished, ends = replay(lanes, options.cores)
    span = max(ends.values())
    cpu = sum(task.cpu for task in finished)
    for lane in options.lanes:
        names = [entry.partition(":")[0] for entry in lane.split()]
        print(f"replay: lane {lane}: " + ", ".join(f"{name} ends at {minutes(ends[name])}" for name in names))
    for task in sorted(finished, key=lambda task: task.end)[len(finished) - options.longest:]:
        print(f"replay:   {task.name:<36} {task.start:6.0f} s to {task.end:6.0f} s")
    # Name the tasks that come within half of their time limit
    for task in sorted(finished, key=lambda task: task.start - task.end):
        if not task.timeout:
            continue
        if task.cpu_limit and task.cpu > 0.5 * task.timeout:
            print(f"replay: {task.name} takes {task.cpu:.0f} s of CPU of its {task.timeout} s limit")
        elif not task.cpu_limit and task.end - task.start > 0.5 * task.timeout:
            print(f"replay: {task.name} takes {task.end - task.start:.0f} s of its {task.timeout} s limit")
        elif task.cpu_limit and task.end - task.start > 0.5 * run_tests.WALL_FACTOR * task.timeout:
            print(f"replay: {task.name} takes {task.end - task.start:.0f} s of the "
                  f"{run_tests.WALL_FACTOR * task.timeout} s of wall time beside its CPU limit")
    print(f"replay: {options.cores} cores, CPU {cpu / 60:.1f} min, cores "
          f"{100 * cpu / (span * options.cores):.0f}% busy, total {minutes(span)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
