#!/usr/bin/env python3
# Test list runner

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

KINDS = ("py", "sim", "cmd")
DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 1800
NAME_PATTERN = re.compile(r"^[A-Za-z0-9_.-]+$")
BINARY_PATTERN = re.compile(r"(?:^|[\s;&|(])(?:\./)?(build/(?:sim|simlean|unit)_[A-Za-z0-9_]+/Vtb)(?=$|[\s;&|)])")
SIM_RUN_PLUSARGS = ("+verilator+rand+reset+2", "+verilator+seed+")
RESULTS_FILE = "results.json"
SOURCE_SKIP = {"build", ".git", "__pycache__"}


PRINT_LOCK = threading.Lock()


def report(line):
    with PRINT_LOCK:
        print(line, flush=True)


class ListError(Exception):
    pass


class Test:
    def __init__(self, name, kind, command, timeout, jobs=1):
        self.name = name
        self.kind = kind
        self.command = command
        self.timeout = timeout
        self.jobs = jobs
        self.binaries = sorted(set(BINARY_PATTERN.findall(command)))


def parse_list(path):
    if not os.path.isfile(path):
        raise ListError(f"{path}: missing")
    tests = []
    names = set()
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{path}:{number}"
            parts = line.split(None, 2)
            if len(parts) < 3:
                raise ListError(f"{where}: expected 'name kind command', got: {line}")
            name, kind, rest = parts
            if not NAME_PATTERN.match(name):
                raise ListError(f"{where}: bad test name {name!r}")
            if name in names:
                raise ListError(f"{where}: duplicate test name {name}")
            if kind not in KINDS:
                raise ListError(f"{where}: kind must be one of {', '.join(KINDS)}, got {kind!r}")

            # Options come between the kind and the command
            options = {"timeout": DEFAULT_TIMEOUT, "jobs": 1}
            while True:
                match = re.match(r"(timeout|jobs)=(\S+)\s+(.*)$", rest)
                if not match:
                    break
                if not re.fullmatch(r"[1-9][0-9]*", match.group(2)):
                    raise ListError(f"{where}: bad {match.group(1)} {match.group(2)!r}")
                options[match.group(1)] = int(match.group(2))
                rest = match.group(3).strip()
            timeout = options["timeout"]
            if not rest or re.match(r"(timeout|jobs)=", rest):
                raise ListError(f"{where}: no command for {name}")
            if kind == "py":
                try:
                    shlex.split(rest)
                except ValueError as error:
                    raise ListError(f"{where}: cannot split command: {error}")

            test = Test(name, kind, rest, timeout, options["jobs"])
            if kind == "sim" and test.binaries:
                missing = [arg for arg in SIM_RUN_PLUSARGS if arg not in rest]
                if missing:
                    raise ListError(f"{where}: {name} runs a Verilator binary without {' '.join(missing)}")
            names.add(name)
            tests.append(test)
    if not tests:
        raise ListError(f"{path}: no tests listed")
    return tests


def parse_known(path, tests):
    known = {}
    if not os.path.exists(path):
        return known
    names = {test.name for test in tests}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = line.split("\t", 1)
            if len(parts) != 2 or not parts[0].strip() or not parts[1].strip():
                raise ListError(f"{path}:{number}: expected 'name<TAB>reason', got: {line}")
            name = parts[0].strip()
            if name not in names:
                raise ListError(f"{path}:{number}: {name} is not in the test list")
            known[name] = parts[1].strip()
    return known


def run_logged(command, log_path, timeout, cwd, shell=True, header=""):
    """Run a command into a log file. Returns (exit code or None on timeout, output, CPU seconds)."""
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    with open(log_path, "w") as log:
        log.write(header)
        log.write(f"$ {command if shell else shlex.join(command)}\n")
        log.flush()
        process = subprocess.Popen(
            command,
            shell=shell,
            cwd=cwd,
            stdout=log,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
            executable="/bin/bash" if shell else None,
        )
        timed_out = threading.Event()

        # Kill the whole process group on time-out, so simulators started by make go too
        def expire():
            timed_out.set()
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            # Reap the child here to read the CPU time of it and everything it waited for
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        code = None if timed_out.is_set() else process.returncode
    with open(log_path, errors="replace") as log:
        output = log.read()
    return code, output, usage.ru_utime + usage.ru_stime


def judge(test, code, output):
    """Returns (passed, reason)."""
    if code is None:
        return False, f"timeout after {test.timeout} s"
    if test.kind == "sim":
        lines = output.splitlines()
        if any("TEST FAILED" in line for line in lines):
            return False, "TEST FAILED in output"
        if any("%Error" in line for line in lines):
            return False, "%Error in output"
        if code != 0:
            return False, f"exit code {code}"
        if not any("TEST PASSED" in line for line in lines):
            return False, "no TEST PASSED line"
        return True, ""
    if code != 0:
        return False, f"exit code {code}"
    return True, ""


def file_digest(path):
    digest = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def source_digest(root):
    """Digest of every file of the repository outside build output and version control."""
    digest = hashlib.sha256()
    for directory, names, files in os.walk(root):
        names[:] = sorted(name for name in names if name not in SOURCE_SKIP)
        for name in sorted(files):
            path = os.path.join(directory, name)
            if os.path.isfile(path):
                digest.update(os.path.relpath(path, root).encode() + b"\0")
                digest.update(file_digest(path).encode())
    return digest.hexdigest()


def fingerprint(test, root, sources, binary_digests=None):
    """Names the exact run: the command, the sources and every binary it starts."""
    digest = hashlib.sha256(f"{test.kind}\0{test.command}\0{sources}".encode())
    for binary in test.binaries:
        if binary_digests and binary in binary_digests:
            value = binary_digests[binary]
        else:
            path = os.path.join(root, binary)
            value = file_digest(path) if os.path.isfile(path) else "-"
        digest.update(f"\0{binary}\0{value}".encode())
    return digest.hexdigest()


def load_results(log_dir):
    path = os.path.join(log_dir, RESULTS_FILE)
    try:
        with open(path) as handle:
            results = json.load(handle)
        return results if isinstance(results, dict) else {}
    except (OSError, ValueError):
        return {}


def save_results(log_dir, results):
    path = os.path.join(log_dir, RESULTS_FILE)
    os.makedirs(log_dir, exist_ok=True)
    with open(path + ".tmp", "w") as handle:
        json.dump(results, handle, indent=1, sort_keys=True)
    os.replace(path + ".tmp", path)


class Runner:
    """Builds the Verilator binaries a test names once, then runs the test."""

    def __init__(self, root, log_dir, label="", make_args=(), jobs_of=None):
        self.root = root
        self.make_args = list(make_args)
        self.jobs_of = jobs_of or {}
        self.label = label
        self.log_dir = log_dir
        self.build_lock = threading.Lock()
        self.build_locks = {}
        self.build_results = {}
        self.build_cpu = {}

    def build(self, binary):
        with self.build_lock:
            lock = self.build_locks.setdefault(binary, threading.Lock())
        with lock:
            if binary not in self.build_results:
                log_name = "build_" + binary.split("/")[1] + ".log"
                log_path = os.path.join(self.log_dir, log_name)
                start = time.monotonic()
                report(f"{self.label}build {binary} ...")
                jobs = [f"SIM_JOBS={self.jobs_of[binary]}"] if binary in self.jobs_of else []
                command = ["make", "--no-print-directory", *self.make_args, *jobs, binary]
                code, _, cpu = run_logged(command, log_path, BUILD_TIMEOUT, self.root, shell=False)
                seconds = time.monotonic() - start
                passed = code == 0
                status = "OK" if passed else f"FAILED, see {log_path}"
                report(f"{self.label}build {binary} ... {status} ({seconds:.1f} s, {cpu:.1f} s CPU)")
                self.build_results[binary] = passed
                self.build_cpu[binary] = cpu
            return self.build_results[binary]

    def run(self, test):
        """Returns (passed, built, reason, seconds, CPU seconds)."""
        for binary in test.binaries:
            if not self.build(binary):
                return False, False, f"build of {binary} failed", 0.0, 0.0
        start = time.monotonic()
        log_path = os.path.join(self.log_dir, test.name + ".log")
        header = f"# test {test.name} ({test.kind}), timeout {test.timeout} s\n"
        if test.kind == "py":
            command = [sys.executable] + shlex.split(test.command)
            code, output, cpu = run_logged(command, log_path, test.timeout, self.root, False, header)
        else:
            code, output, cpu = run_logged(test.command, log_path, test.timeout, self.root, True, header)
        passed, reason = judge(test, code, output)
        seconds = time.monotonic() - start
        with open(log_path, "a") as log:
            log.write(f"# {'PASS' if passed else 'FAIL'} {reason} ({seconds:.1f} s, {cpu:.1f} s CPU)\n")
        return passed, True, reason, seconds, cpu


def figures(name, log_dir):
    """Lines a test marks with FIGURE, such as measured cycles against their bound."""
    path = os.path.join(log_dir, name + ".log")
    if not os.path.exists(path):
        return []
    with open(path, errors="replace") as log:
        return [line.split("FIGURE ", 1)[1].rstrip() for line in log if "FIGURE " in line]


def default_jobs():
    return os.cpu_count() or 1


def build_jobs(jobs, builds):
    """Compile jobs of each of several builds that run at once."""
    return max(1, -(-jobs // max(1, builds)))


def is_unit_binary(binary):
    return os.path.basename(os.path.dirname(binary)).startswith("unit_")


class Slots:
    """Job slots shared by builds and tests, so that the runner keeps no more processes
    busy than it has jobs, apart from the extra compile processes of the simulation
    models, each of which holds one slot. A wall-clock time-out would otherwise measure
    the load."""

    def __init__(self, count, builds):
        self.count = count
        self.free = count
        self.builds = builds
        self.next_build = 0
        self.condition = threading.Condition()

    def take_build(self, turn, count):
        """Builds take their slots in turn, ahead of every test."""
        count = min(count, self.count)
        with self.condition:
            while self.next_build != turn or self.free < count:
                self.condition.wait()
            self.next_build += 1
            self.free -= count
            self.condition.notify_all()
        return count

    def take_test(self, count=1):
        """A test that runs several processes holds a slot for each, taking them as they free."""
        count = min(count, self.count)
        with self.condition:
            while self.next_build < self.builds:
                self.condition.wait()
            for _ in range(count):
                while self.free < 1:
                    self.condition.wait()
                self.free -= 1
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def previous_seconds(log_dir, name):
    """CPU time of the test's last logged run, or None."""
    path = os.path.join(log_dir, name + ".log")
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    match = re.search(r"\(([0-9.]+) s, ([0-9.]+) s CPU\)$", lines[-1]) if lines else None
    return float(match.group(2)) if match else None


def load_durations(path):
    """CPU seconds of each test or mutant in an earlier full run, by name."""
    durations = {}
    if not os.path.exists(path):
        return durations
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split()
            if len(parts) != 2 or not re.fullmatch(r"[0-9]+(\.[0-9]+)?", parts[1]):
                raise ListError(f"{path}:{number}: expected 'name seconds', got: {line}")
            durations[parts[0]] = float(parts[1])
    return durations


def save_durations(path, durations):
    header = []
    if os.path.exists(path):
        with open(path) as handle:
            header = [line for line in handle if line.startswith("#")]
    with open(path + ".tmp", "w") as handle:
        handle.writelines(header)
        for name in sorted(durations):
            handle.write(f"{name} {durations[name]:.0f}\n")
    os.replace(path + ".tmp", path)


def main():
    parser = argparse.ArgumentParser(description="Run the tests of dv/tests/list.txt.")
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("-j", "--jobs", type=int, default=default_jobs())
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--logs", default="build/logs")
    parser.add_argument("--durations", default="dv/tests/cpu_seconds.txt",
                        help="CPU seconds per test that order a run without logs")
    parser.add_argument("--save-durations", action="store_true",
                        help="write the CPU seconds of this run's passing tests into --durations")
    args = parser.parse_args()

    root = os.getcwd()
    try:
        tests = parse_list(args.list)
        known = parse_known(args.known, tests)
        durations = load_durations(args.durations)
    except ListError as error:
        print(f"error: {error}", flush=True)
        return 2
    if args.names:
        unknown = sorted(set(args.names) - {test.name for test in tests})
        if unknown:
            print(f"error: not in {args.list}: {' '.join(unknown)}")
            return 2
        tests = [test for test in tests if test.name in args.names]

    total = len(tests)

    # Build first the binaries of the longest tests, then those of the most tests
    def build_order(binary):
        users = [test for test in tests if binary in test.binaries]
        return -max(test.timeout for test in users), -len(users), binary

    binaries = sorted({binary for test in tests for binary in test.binaries}, key=build_order)

    # Share half again as many compile processes as jobs between the simulation models, as
    # Verilator's own steps and the links leave cores idle. Each build holds one job slot,
    # because a build that held all of its processes' slots would wait for the others, and
    # the largest model then compiled alone on one process for over 20 minutes.
    sim_binaries = [binary for binary in binaries if not is_unit_binary(binary)]
    compile_jobs = min(args.jobs, build_jobs(args.jobs * 3 // 2, len(sim_binaries)))
    jobs_of = {binary: 1 if is_unit_binary(binary) else compile_jobs for binary in binaries}
    slots = Slots(max(1, args.jobs), len(binaries))
    print(f"running {total} tests, {args.jobs} at a time, logs in {args.logs}", flush=True)
    if binaries:
        print(f"building {len(binaries)} binaries, the simulation models with {compile_jobs} "
              f"compile jobs each and the unit benches with one, as many at once as "
              f"{args.jobs} jobs allow, first {binaries[0]}", flush=True)
    runner = Runner(root, args.logs, jobs_of=jobs_of)
    sources = source_digest(root)
    recorded = load_results(args.logs)
    binary_digests = {}
    results = {}
    done = 0
    print_lock = PRINT_LOCK

    # Longest tests first, by their last run where a log is left, else by the recorded durations
    def expected(test):
        seconds = previous_seconds(args.logs, test.name)
        if seconds is None:
            seconds = durations.get(test.name)
        return seconds if seconds is not None else test.timeout / 10

    def work(test):
        nonlocal done
        passed, _, reason, seconds, cpu = runner.run(test)
        with print_lock:
            done += 1
            status = "PASS" if passed else "FAIL"
            note = f" {reason}" if reason else ""
            tag = " (known)" if test.name in known else ""
            print(f"[{done}/{total}] {test.name} ... {status}{tag}{note} ({seconds:.1f} s, {cpu:.1f} s CPU)",
                  flush=True)
            for figure in figures(test.name, args.logs):
                print(f"    {figure}", flush=True)
            results[test.name] = passed

            # Record the run, so make mutants can take this result for its unmodified run
            for binary in test.binaries:
                path = os.path.join(root, binary)
                if binary not in binary_digests and os.path.isfile(path):
                    binary_digests[binary] = file_digest(path)
            recorded[test.name] = {
                "passed": passed,
                "fingerprint": fingerprint(test, root, sources, binary_digests),
                "seconds": round(seconds, 1),
                "cpu": round(cpu, 1),
            }
            save_results(args.logs, recorded)

    # Start the builds as slots allow and give each free slot the longest test whose binaries are built
    ready = []
    waiting = list(tests)
    condition = threading.Condition()

    def release():
        with condition:
            for test in list(waiting):
                if all(binary in runner.build_results for binary in test.binaries):
                    waiting.remove(test)
                    ready.append(test)
            ready.sort(key=expected)
            condition.notify_all()

    def worker():
        while True:
            with condition:
                while not ready and waiting:
                    condition.wait()
                if not ready:
                    return
                test = ready.pop()
            taken = slots.take_test(test.jobs)
            try:
                work(test)
            finally:
                slots.give(taken)

    def build(turn, binary):
        taken = slots.take_build(turn, 1)
        try:
            runner.build(binary)
        finally:
            slots.give(taken)
        release()

    release()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(binaries))) as builders:
        build_futures = [builders.submit(build, turn, binary) for turn, binary in enumerate(binaries)]
        workers = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
        for thread in workers:
            thread.start()
        for future in build_futures:
            future.result()
        for thread in workers:
            thread.join()

    passed = [test.name for test in tests if results[test.name]]
    failed = [test.name for test in tests if not results[test.name] and test.name not in known]
    still_known = [test.name for test in tests if not results[test.name] and test.name in known]
    fixed = [name for name in passed if name in known]

    if failed:
        print(f"failed: {' '.join(failed)}")
    if fixed:
        print(f"fixed, remove from known_failing: {' '.join(fixed)}")
    if still_known:
        print("known issues: " + " ".join(f"{name} ({known[name]})" for name in still_known))
    if args.save_durations:
        for name in passed:
            durations[name] = recorded[name]["cpu"]
        save_durations(args.durations, durations)
        print(f"durations of {len(passed)} tests written to {args.durations}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
