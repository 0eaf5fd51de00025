#!/usr/bin/env python3
"""Test list runner"""

import argparse
import functools
import glob
import hashlib
import itertools
import math
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KINDS = ("sim", "c", "formal")
SIM_KEYS = ("top", "seed", "random_init", "engines", "timeout")
C_EXTENSIONS = (".c", ".cc", ".cpp")

# Exit status of the simulator script for a testbench that did not build
SIM_BUILD_ERROR = 3

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, kind, args):
        self.name = name
        self.kind = kind
        self.args = args
        self.options = {}
        self.sources = []
        self.plusargs = []


def read_table(path):
    """Return (line number, text) for each line that is not blank or a comment."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append((number, line))
    return rows


def read_tests(path):
    tests = []
    problems = [] if os.path.exists(path) else [f"test list {path} not found"]
    for number, line in read_table(path):
        words = shlex.split(line)
        if len(words) < 3:
            problems.append(f"{path}:{number}: expected name, kind and arguments")
            continue
        test = Test(words[0], words[1], words[2:])
        if test.kind not in KINDS:
            problems.append(f"{path}:{number}: unknown kind {test.kind}")
            continue
        if test.kind == "sim":
            for word in test.args:
                key, _, value = word.partition("=")
                if word.startswith("+"):
                    test.plusargs.append(word)
                elif value and key in SIM_KEYS:
                    test.options[key] = value
                else:
                    test.sources.append(word)
            lists = [word for word in test.sources if word.endswith(".f")]
            unknown = [word for word in test.sources if not word.endswith((".f", ".a", ".so") + C_EXTENSIONS)]
            if len(lists) != 1 or unknown:
                problems.append(f"{path}:{number}: a sim test needs one .f file, C sources, libraries and options")
                continue
        elif test.kind in ("c", "formal"):
            for word in list(test.args):
                key, _, value = word.partition("=")
                if key == "timeout" and value:
                    test.options[key] = value
                    test.args.remove(word)
        tests.append(test)
    names = [test.name for test in tests]
    for name in sorted(set(names)):
        if names.count(name) > 1:
            problems.append(f"{path}: test {name} is listed more than once")
    return tests, problems


def read_known_issues(path):
    known = {}
    for _, line in read_table(path):
        name, *reason = line.split(None, 1)
        known[name] = reason[0] if reason else "no reason given"
    return known


def list_flag(path):
    """-f when the list names files from the repository root, -F when from its own folder."""
    for _, line in read_table(path):
        for word in shlex.split(line.split("//", 1)[0]):
            if not word.startswith(("+", "-")):
                return "-f" if os.path.exists(os.path.join(ROOT, word)) else "-F"
    return "-f"


# CPU seconds of the commands that the current thread has run, for the test it runs
cpu_account = threading.local()


def run_command(command, log, timeout, cwd=ROOT):
    """Run a command into an open log; return its exit status, or None on a time-out."""
    status, cpu_seconds, _ = run_command_timed(command, log, timeout, cwd)
    cpu_account.seconds = getattr(cpu_account, "seconds", 0.0) + cpu_seconds
    return status


def run_command_timed(command, log, timeout, cwd=ROOT):
    """Run a command as run_command does; return its exit status, the CPU seconds of its tree and
    the peak memory in kB of its largest process."""
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
    log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime, usage.ru_maxrss
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nwall-clock time-out after {timeout} s\n")
            return None, 0.0, 0
        time.sleep(0.5)


def svdpi_include():
    verilator_root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"],
                                    capture_output=True, text=True).stdout.strip()
    return os.path.join(verilator_root, "include", "vltstd")


def build_dpi(test, work, log, timeout):
    """Build the test's C side; return (Verilator link inputs, simulator libraries) or None."""
    sources = [word for word in test.sources if word.endswith(C_EXTENSIONS)]
    archives = [os.path.abspath(word) for word in test.sources if word.endswith(".a")]
    shared = [os.path.abspath(word) for word in test.sources if word.endswith(".so")]
    for path in archives + shared:
        if not os.path.exists(path):
            log.write(f"{os.path.relpath(path, ROOT)} not found\n")
            return None
    objects = []
    for source in sources:
        compiler = os.environ.get("CC", "cc") if source.endswith(".c") else os.environ.get("CXX", "c++")
        flags = shlex.split(os.environ.get("DPI_CFLAGS", "-O2"))
        target = os.path.join(work, os.path.basename(source) + ".o")
        command = [compiler, *flags, "-fPIC", "-I", svdpi_include(),
                   "-I", os.path.dirname(os.path.join(ROOT, source)), "-c", source, "-o", target]
        if run_command(command, log, timeout) != 0:
            return None
        objects.append(target)
    libraries = list(shared)
    if objects or archives:
        library = os.path.join(work, "libdpi.so")
        command = [os.environ.get("CXX", "c++"), "-shared", *objects,
                   "-Wl,--whole-archive", *archives, "-Wl,--no-whole-archive", "-o", library]
        if run_command(command, log, timeout) != 0:
            return None
        libraries.insert(0, library)
    return objects + archives + shared, libraries


def verilator_options_file(list_file):
    """Extra Verilator options of a testbench: LIST_verilator.f beside its file list, if present."""
    path = os.path.splitext(list_file)[0] + "_verilator.f"
    return path if os.path.exists(os.path.join(ROOT, path)) else None


class Testbench:
    """The C side and the Verilator model of one testbench, built once and shared by its tests."""

    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        self.dpi_lock = threading.Lock()
        self.model_lock = threading.Lock()
        self.dpi = None
        self.dpi_done = False
        self.model = None
        self.model_done = False
        self.build_log = os.path.join(folder, "build.log")
        self.model_log = os.path.join(folder, "verilator.log")


testbench_lock = threading.Lock()
testbenches = {}


def testbench_of(test, settings):
    """Return the shared build of the test's sources, file list and top."""
    key = (test.file_list, test.options["top"], tuple(test.sources))
    with testbench_lock:
        if key not in testbenches:
            digest = hashlib.sha1(repr(key).encode()).hexdigest()[:8]
            name = f"{test.options['top']}-{digest}"
            folder = os.path.join(settings.build, "testbenches", name)
            shutil.rmtree(folder, ignore_errors=True)
            os.makedirs(folder)
            testbenches[key] = Testbench(name, folder)
        return testbenches[key]


def shared_dpi(test, bench, log, settings):
    """Build the testbench's C side once, and return what build_dpi returns."""
    with bench.dpi_lock:
        if not bench.dpi_done:
            with open(bench.build_log, "w") as build_log:
                bench.dpi = build_dpi(test, bench.folder, build_log, settings.timeout)
            bench.dpi_done = True
    log.write(f"C side of {bench.name} in {os.path.relpath(bench.folder, ROOT)}\n")
    if bench.dpi is None:
        log.write(open(bench.build_log, errors="replace").read())
    return bench.dpi


# C++ optimization of a Verilator model: OPT_FAST for the evaluation code, OPT_SLOW for the
# constructors and initial blocks, OPT_GLOBAL for Verilator's own runtime files
VERILATOR_OPT = (("OPT_FAST", "-O1"), ("OPT_SLOW", "-O0"), ("OPT_GLOBAL", "-O1"))


def verilator_make_flags():
    """The make variables of the model's C++ build; VERILATOR_OPT_FAST and the like override them."""
    flags = []
    for name, default in VERILATOR_OPT:
        flags += ["-MAKEFLAGS", f"{name}={os.environ.get('VERILATOR_' + name, default)}"]
    return flags


# Jobs of one Verilator build; a build holds one worker of the run, so it takes a share of the cores
build_jobs = 1


def verilator_build_command(test, bench, link_inputs, coverage):
    model_dir = os.path.join(bench.folder, "verilator")
    list_file = test.file_list
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", *verilator_make_flags(),
               "-j", os.environ.get("VERILATOR_BUILD_JOBS", str(build_jobs)),
               "--Mdir", model_dir, "--top-module", test.options["top"]]
    if coverage:
        command += ["--coverage-line", "--coverage-user", *coverage["configs"]]
    options = verilator_options_file(list_file)
    if options:
        command += ["-f", options]
    command += [list_flag(list_file), list_file, *link_inputs]
    for path in link_inputs:
        if path.endswith(".so"):
            command += ["-LDFLAGS", "-Wl,-rpath," + os.path.dirname(path)]
    return command, os.path.join(model_dir, "V" + test.options["top"])


def shared_model(test, bench, log, link_inputs, settings):
    """Build the testbench's Verilator model once, and return its binary or the verdict of a failure."""
    with bench.model_lock:
        if not bench.model_done:
            command, binary = verilator_build_command(test, bench, link_inputs, settings.coverage)
            say(f"building {bench.name} in Verilator")
            start = time.monotonic()
            with open(bench.model_log, "w") as model_log:
                status, cpu_seconds, peak_kb = run_command_timed(command, model_log,
                                                                 settings.build_timeout * settings.timeout_scale)
            seconds = time.monotonic() - start
            if status == 0:
                bench.model = binary
                say(f"built {bench.name} in Verilator ({seconds:.1f} s, {cpu_seconds:.0f} s of CPU, "
                    f"largest process {peak_kb / 1048576:.2f} GB)")
            else:
                bench.model = "timeout" if status is None else "build"
                say(f"Verilator build of {bench.name} failed ({bench.model}, {seconds:.1f} s, "
                    f"log {os.path.relpath(bench.model_log, ROOT)})")
            with open(os.path.join(bench.folder, "build_seconds"), "w") as handle:
                handle.write(f"{seconds:.1f} {cpu_seconds:.1f} {peak_kb}\n")
            bench.model_done = True
    log.write(f"Verilator model of {bench.name}, log {os.path.relpath(bench.model_log, ROOT)}\n")
    if bench.model in ("timeout", "build"):
        lines = open(bench.model_log, errors="replace").read().splitlines()
        errors = [line for line in lines if "Error" in line or "error:" in line or "time-out" in line]
        log.write("\n".join((errors or lines)[-10:]) + "\n")
    return bench.model


def build_libraries(tests, build, timeout):
    """Run make once in each folder whose build/ output a sim test links; return failed folders."""
    folders = set()
    for test in tests:
        for word in test.sources:
            if word.endswith((".a", ".so")):
                folder = os.path.dirname(os.path.dirname(word))
                if os.path.basename(os.path.dirname(word)) == "build" and \
                        os.path.exists(os.path.join(ROOT, folder, "Makefile")):
                    folders.add(folder)
    failed = []
    for folder in sorted(folders):
        say(f"building {folder}")
        os.makedirs(build, exist_ok=True)
        with open(os.path.join(build, folder.replace("/", "_") + ".log"), "w") as log:
            if run_command(["make", "-C", folder], log, timeout) != 0:
                failed.append(folder)
    return failed


def run_sim_simulator(test, work, log, timeout, dpi_libraries, sim_command):
    command = [*shlex.split(sim_command), "--top", test.options["top"], "--seed", str(test.seed)]
    if "random_init" in test.options:
        command += ["--random-init", test.options["random_init"]]
    for library in dpi_libraries:
        command += ["--dpi", library]
    list_file = test.file_list
    command += [list_flag(list_file), list_file, *test.plusargs]
    status = run_command(command, log, timeout)
    if status is None:
        return "timeout"
    if status == SIM_BUILD_ERROR:
        return "build"
    return "pass" if status == 0 else "fail"


def run_sim_verilator(test, work, log, timeout, bench, link_inputs, settings):
    binary = shared_model(test, bench, log, link_inputs, settings)
    if binary in ("timeout", "build"):
        return "build"
    command = [binary, f"+verilator+seed+{test.seed}", *test.plusargs]
    if "random_init" in test.options:
        command.append("+verilator+rand+reset+2")
    if settings.coverage:
        data = os.path.join(settings.coverage["dir"], test.name + ".dat")
        command.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    status = run_command(command, log, timeout, cwd=work)
    log.write(f"verilator: model ran {time.monotonic() - start:.1f} s\n")
    if status is None:
        return "timeout"
    return "pass" if status == 0 else "fail"


def seed_number(text):
    """A seed given by name is hashed (FNV-1a) to the number the tools take."""
    if text.isdigit():
        return int(text)
    value = 0x811C9DC5
    for byte in text.encode():
        value = ((value ^ byte) * 0x01000193) & 0xFFFFFFFF
    return (value & 0x7FFFFFFF) or 1


def prepare_sim(test, settings):
    """Fill in the defaults of a sim test and name the engines it runs in."""
    test.options.setdefault("seed", "1")
    test.seed = seed_number(test.options["seed"])
    test.file_list = next(word for word in test.sources if word.endswith(".f"))
    test.options.setdefault("top", os.path.splitext(os.path.basename(test.file_list))[0])
    test.engines = test.options.get("engines", "simulator").split(",")
    if settings.engine == "both":
        test.engines = ["simulator", "verilator"]
    elif settings.engine != "listed":
        test.engines = [settings.engine]


def prebuild(test, settings):
    """Build a testbench's Verilator model ahead of the tests that wait for it."""
    if not os.path.exists(os.path.join(ROOT, test.file_list)):
        return
    bench = testbench_of(test, settings)
    with open(os.devnull, "w") as log:
        built = shared_dpi(test, bench, log, settings)
        if built is not None:
            shared_model(test, bench, log, built[0], settings)


def run_sim(test, work, log, timeout, settings, engines=None):
    if not os.path.exists(os.path.join(ROOT, test.file_list)):
        log.write(f"{test.file_list} not found\n")
        return "build"
    if not test.options["seed"].isdigit():
        log.write(f"seed {test.options['seed']} is {test.seed}\n")
    bench = testbench_of(test, settings)
    built = shared_dpi(test, bench, log, settings)
    if built is None:
        return "build"
    link_inputs, dpi_libraries = built
    verdict = "pass"
    for engine in engines or test.engines:
        start = time.monotonic()
        if engine == "simulator":
            verdict = run_sim_simulator(test, work, log, timeout, dpi_libraries, settings.sim_command)
        elif engine == "verilator":
            verdict = run_sim_verilator(test, work, log, timeout, bench, link_inputs, settings)
        else:
            log.write(f"unknown engine {engine}\n")
            verdict = "build"
        log.write(f"{engine}: {verdict} in {time.monotonic() - start:.1f} s\n")
        if verdict != "pass":
            break
    return verdict


def run_c(test, work, log, timeout, settings):
    status = run_command(["bash", "-c", " ".join(test.args)], log, timeout)
    if status is None:
        return "timeout"
    return "pass" if status == 0 else "fail"


def run_formal(test, work, log, timeout, settings):
    sby_file, *tasks = test.args
    if not os.path.exists(os.path.join(ROOT, sby_file)):
        log.write(f"{sby_file} not found\n")
        return "build"
    status = run_command(["sby", "-f", "-d", os.path.join(work, "sby"), os.path.basename(sby_file), *tasks],
                         log, timeout, cwd=os.path.join(ROOT, os.path.dirname(sby_file)))
    if status is None:
        return "timeout"
    return "pass" if status == 0 else "fail"


RUNNERS = {"sim": run_sim, "c": run_c, "formal": run_formal}


def run_test(test, settings, engines=None, log_name="test.log"):
    """Run a test, or the part of a sim test that runs in the given engines, in its own folder.

    Return its verdict, seconds, log and the engine that failed it, if any."""
    work = os.path.join(settings.build, test.name)
    log_path = os.path.join(work, log_name)
    timeout = float(test.options.get("timeout", settings.timeout)) * settings.timeout_scale
    start = time.monotonic()
    failed_engine = None
    cpu_account.seconds = 0.0
    with open(log_path, "w") as log:
        try:
            if test.kind == "sim":
                verdict = "pass"
                for engine in engines or test.engines:
                    verdict = run_sim(test, work, log, timeout, settings, [engine])
                    if verdict != "pass":
                        failed_engine = engine
                        break
            else:
                verdict = RUNNERS[test.kind](test, work, log, timeout, settings)
        except OSError as error:
            log.write(f"cannot run: {error}\n")
            verdict = "build"
    return verdict, time.monotonic() - start, log_path, failed_engine, cpu_account.seconds


class Scheduler:
    """Worker threads that always take the costliest task that is ready."""

    def __init__(self, workers):
        self.tasks = queue.PriorityQueue()
        self.order = itertools.count()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]

    # Start the workers once the first tasks are queued, or the first few go in list order
    def start(self):
        for thread in self.threads:
            thread.start()

    def submit(self, cost, function):
        self.tasks.put((-cost, next(self.order), function))

    def work(self):
        while True:
            _, _, function = self.tasks.get()
            if function is None:
                return
            function()

    def stop(self):
        for _ in self.threads:
            self.tasks.put((math.inf, next(self.order), None))
        for thread in self.threads:
            thread.join()


# The time-outs of the test list hold on this many cores. On fewer, a Verilator build has fewer
# jobs and a test that nests a run of its own has fewer cores, so every time-out grows.
TIMEOUT_CORES = 4

# A Verilator build goes ahead of every test, because the Verilator parts of its tests wait for it,
# and the build with the most waiting behind it goes first
BUILD_COST = 1e9


def read_costs(path):
    """Return the wall-clock seconds of each (test, part) of an earlier run's times table.

    A part holds one worker for its wall-clock time, which is what the order needs. Its CPU time can
    be less than it seems, because a process that its parent leaves running is not counted."""
    costs = {}
    if path and os.path.exists(path):
        for _, line in read_table(path):
            words = line.split()
            if len(words) == 4:
                costs[(words[0], words[1])] = float(words[2])
    return costs


def default_cost(test, settings):
    """The cost of a part that the times table lacks: its time-out, so that long tests start early."""
    return float(test.options.get("timeout", settings.timeout))


def log_tail(path, count):
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()[-count:]
    return "\n".join("      " + line for line in lines)


COVERAGE_FIGURE = re.compile(r"^\s*(\w+)\s*:\s*[0-9.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")


def coverage_points(path):
    """Yield the file, type and count of each point of a coverage data file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            yield fields.get("f", ""), fields.get("t", ""), int(count)


def fold_instances(merged, folded):
    """Key each point by its source alone: drop its instance, and the parameter values from its module."""
    with open(merged, errors="replace") as source, open(folded, "w") as target:
        for line in source:
            line = re.sub("(\x01page\x02v_\\w+/\\w+?)__\\w+", "\\1", line)
            target.write(re.sub("\x01h\x02[^\x01']*", "", line))


def coverage_files(merged, table):
    """Write the line and branch figures of each file, lowest line share first; return files outside rtl/."""
    counts = {}
    for name, kind, count in coverage_points(merged):
        if kind in ("line", "branch"):
            name = os.path.relpath(os.path.join(ROOT, name), ROOT)
            hits = counts.setdefault(name, {"line": [0, 0], "branch": [0, 0]})[kind]
            hits[0] += count > 0
            hits[1] += 1
    share = lambda hits: hits[0] / hits[1] if hits[1] else 1.0
    with open(table, "w") as handle:
        handle.write("# file, lines hit of points, branches hit of points\n")
        for name in sorted(counts, key=lambda name: (share(counts[name]["line"]), name)):
            line, branch = counts[name]["line"], counts[name]["branch"]
            handle.write(f"{name}\t{100 * share(line):.1f}%\t{line[0]}/{line[1]}"
                         f"\t{100 * share(branch):.1f}%\t{branch[0]}/{branch[1]}\n")
    return sorted(name for name in counts if not name.startswith("rtl" + os.sep))


def report_coverage(settings, known):
    """Merge the coverage data of every run and judge line and branch coverage.

    Return the counts of passed, failed and known failed checks."""
    folder = settings.coverage["folder"]
    merged = os.path.join(folder, "merged.dat")
    annotated = os.path.join(folder, "annotated")
    log_path = os.path.join(folder, "merge.log")
    log_name = os.path.relpath(log_path, ROOT)
    data = sorted(glob.glob(os.path.join(settings.coverage["dir"], "*.dat")))
    if not data:
        say("FAIL  coverage  (no coverage data)")
        return 0, 1, 0

    # Merge the runs, fold every instance and parameter value of a module onto its source, and
    # write the LCOV file and the annotated sources. Verilator keeps each testbench's instances
    # and each parameter value apart, which would count a line once for each of them.
    instances = os.path.join(folder, "instances.dat")
    folded = os.path.join(folder, "folded.dat")
    shutil.rmtree(annotated, ignore_errors=True)
    steps = (["verilator_coverage", "--write", instances, *data],
             None,
             ["verilator_coverage", "--write", merged, folded],
             ["verilator_coverage", "--write-info", os.path.join(folder, "merged.info"), merged],
             ["verilator_coverage", "--annotate-min", "1", "--annotate", annotated, merged])
    with open(log_path, "w") as log:
        for command in steps:
            try:
                if command is None:
                    fold_instances(instances, folded)
                    continue
                status = run_command(command, log, settings.timeout)
            except OSError as error:
                log.write(f"cannot run: {error}\n")
                status = None
            if status != 0:
                say(f"FAIL  coverage  (verilator_coverage did not finish, log {log_name})")
                return 0, 1, 0
    say(f"merged {len(data)} coverage files into {os.path.relpath(merged, ROOT)}")

    # Read the figures of the summary
    figures = {}
    with open(log_path, errors="replace") as log:
        for line in log:
            match = COVERAGE_FIGURE.match(line)
            if match:
                figures[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    outside = coverage_files(merged, os.path.join(folder, "files.txt"))
    if outside:
        say(f"FAIL  coverage  (points outside rtl/ in {', '.join(outside[:5])}; "
            f"exclude them in the coverage configuration)")
        return 0, 1, 0

    # Judge line and branch coverage
    passed = failed = known_failed = 0
    for kind in ("line", "branch"):
        name = f"coverage-{kind}"
        hit, total = figures.get(kind, (0, 0))
        if total == 0:
            say(f"FAIL  {name}  (no {kind} figure in the summary, log {log_name})")
            failed += 1
            continue
        share = 100.0 * hit / total
        shown = round(share, 1)
        # Round a miss down, so that it never shows as the target itself
        if share < settings.coverage_min and shown >= settings.coverage_min:
            shown = math.floor(share * 10) / 10
        figure = f"{shown:.1f}%, at least {settings.coverage_min:g}%"
        if share >= settings.coverage_min:
            passed += 1
            if name in known:
                say(f"XPASS {name}  ({figure}, listed as a known issue but passes)")
            else:
                say(f"PASS  {name}  ({figure})")
        elif name in known:
            known_failed += 1
            say(f"XFAIL {name}  ({figure}, known issue: {known[name]})")
        else:
            failed += 1
            say(f"FAIL  {name}  ({figure}, {hit} of {total} points, annotated sources in "
                f"{os.path.relpath(annotated, ROOT)})")

    # Give the cover points as a figure
    points = [f"{label} {figures[kind][0]} of {figures[kind][1]}"
              for kind, label in (("covergroup", "covergroup bins"), ("user", "cover properties"))
              if kind in figures]
    say(f"NOTE  coverage-points  ({', '.join(points) or 'none counted'}, no target)")
    return passed, failed, known_failed


def default_jobs():
    """One worker a CPU, fewer where free memory would not hold a top-level simulation each."""
    cpus = os.cpu_count() or 1
    try:
        with open("/proc/meminfo") as meminfo:
            fields = dict(line.split(":", 1) for line in meminfo)
        free_gb = int(fields["MemAvailable"].split()[0]) / (1024 * 1024)
    except (OSError, KeyError, ValueError):
        return cpus
    return max(1, min(cpus, int(free_gb / 1.5)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/tests.list")
    parser.add_argument("--known", default="dv/tests/known_issues.list")
    parser.add_argument("--kinds", default="sim,c", help="comma-separated kinds to run")
    parser.add_argument("--only", nargs="*", default=[], help="names of tests to run")
    parser.add_argument("--build", default="build/tests")
    parser.add_argument("--jobs", type=int, default=default_jobs(),
                        help="workers; by default one a CPU, but no more than one a 1.5 GB of free memory")
    parser.add_argument("--timeout", type=float, default=900, help="wall-clock seconds a test")
    parser.add_argument("--timeout-scale", type=float,
                        help=f"factor on every time-out; by default {TIMEOUT_CORES} / cores, at least 1")
    parser.add_argument("--build-timeout", type=float, default=1800,
                        help="wall-clock seconds for the Verilator build of one testbench")
    parser.add_argument("--engine", choices=("listed", "simulator", "verilator", "both"),
                        default=os.environ.get("TEST_ENGINE", "listed"),
                        help="engines of the sim tests: as listed, one for all, or both for all (TEST_ENGINE)")
    parser.add_argument("--coverage", help="folder for Verilator coverage: the data of each run, "
                        "the merged data and the annotated sources")
    parser.add_argument("--coverage-config", action="append", default=[],
                        help="Verilator configuration file of the coverage build, such as its exclusions")
    parser.add_argument("--coverage-min", type=float, default=90,
                        help="least share of lines and of branches, in percent")
    parser.add_argument("--sim-command", default=os.path.join(ROOT, "tools", "sim.sh"))
    parser.add_argument("--results", help="file for one 'name verdict' line a test")
    parser.add_argument("--times", help="file for the wall-clock and CPU seconds of each part of each test")
    parser.add_argument("--costs", default="dv/tests/times.tsv",
                        help="times table of an earlier run, whose wall-clock seconds set the order of the parts")
    settings = parser.parse_args()

    os.chdir(ROOT)
    global build_jobs
    build_jobs = max(1, settings.jobs // 2)
    if settings.timeout_scale is None:
        settings.timeout_scale = max(1.0, TIMEOUT_CORES / len(os.sched_getaffinity(0)))
    settings.build = os.path.abspath(settings.build)
    if settings.coverage:
        folder = os.path.abspath(settings.coverage)
        settings.coverage = {"folder": folder, "dir": os.path.join(folder, "data"),
                             "configs": [os.path.abspath(path) for path in settings.coverage_config]}
        shutil.rmtree(settings.coverage["dir"], ignore_errors=True)
        os.makedirs(settings.coverage["dir"])

    # Read the lists
    tests, problems = read_tests(settings.list)
    known = read_known_issues(settings.known)
    kinds = settings.kinds.split(",")
    selected = [test for test in tests if test.kind in kinds]
    if settings.only:
        missing = set(settings.only) - {test.name for test in tests}
        problems += [f"no test named {name}" for name in sorted(missing)]
        selected = [test for test in selected if test.name in settings.only]
    for problem in problems:
        say(f"FAIL  {problem}")
    say(f"running {len(selected)} tests of kind {settings.kinds} on {settings.jobs} workers")

    # Build the libraries that sim tests link
    for folder in build_libraries(selected, settings.build, settings.timeout):
        problems.append(f"build of {folder}")
        say(f"FAIL  build of {folder}")

    # Name the Verilator model of each testbench
    for test in selected:
        if test.kind == "sim":
            prepare_sim(test, settings)
    benches = {}
    for test in selected:
        if test.kind == "sim" and "verilator" in test.engines:
            benches.setdefault((test.file_list, test.options["top"], tuple(test.sources)), []).append(test)

    # Queue every part of every test, costliest first. A sim test has one part for each of its
    # engines, and its Verilator part waits for its testbench's model.
    costs = read_costs(settings.costs)
    outcomes = queue.Queue()
    scheduler = Scheduler(max(1, settings.jobs))

    def submit(test, engines, log_name):
        part = engines[0] if engines else test.kind
        cost = costs.get((test.name, part), default_cost(test, settings))

        def run():
            try:
                result = run_test(test, settings, engines, log_name)
            except Exception as error:  # a fault of the runner is the test's failure, not a hang
                result = ("build", 0.0, os.path.join(settings.build, test.name, log_name), None, 0.0)
                say(f"runner fault in {test.name}: {error!r}")
            outcomes.put((test, engines, result))
        scheduler.submit(cost, run)

    parts = {}
    for test in selected:
        work = os.path.join(settings.build, test.name)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        if test.kind == "sim":
            parts[test.name] = len(test.engines)
            for engine in test.engines:
                if engine != "verilator":
                    submit(test, [engine], "test.log" if engine == test.engines[0] else f"{engine}.log")
        else:
            parts[test.name] = 1
            submit(test, None, "test.log")

    # Build each Verilator model ahead of every test, then queue the Verilator parts that wait for it
    def build_then_queue(tests):
        try:
            prebuild(tests[0], settings)
        finally:
            for test in tests:
                submit(test, ["verilator"], "test.log" if test.engines[0] == "verilator" else "verilator.log")

    for tests in benches.values():
        waiting = sum(costs.get((test.name, "verilator"), default_cost(test, settings)) for test in tests)
        scheduler.submit(BUILD_COST + waiting, functools.partial(build_then_queue, tests))
    scheduler.start()

    # Report each test once all its parts are in
    passed = 0
    failed = len(problems)
    known_failed = 0
    verdicts = []
    times = []
    finished = {}
    for _ in range(sum(parts.values())):
        test, engines, result = outcomes.get()
        finished.setdefault(test.name, []).append((engines, *result))
        if len(finished[test.name]) < parts[test.name]:
            continue

        # A failure is known when the test, or the test in the engine that failed it, is listed
        runs = sorted(finished.pop(test.name), key=lambda run: run[0] != ["simulator"])
        failing = [run for run in runs if run[1] != "pass"]
        verdict = failing[0][1] if failing else "pass"
        log_name = os.path.relpath((failing or runs)[0][3], ROOT)
        keys = [test.name] + [f"{test.name}:{run[4]}" for run in failing if run[4]]
        reasons = [known[key] for key in keys if key in known]
        listed = test.name in known or any(key.startswith(test.name + ":") for key in known)
        unknown = [run for run in failing if test.name not in known and f"{test.name}:{run[4]}" not in known]
        cpu_seconds = sum(run[5] for run in runs)
        timing = ", ".join(f"{run[0][0]} {run[2]:.1f} s" if run[0] else f"{run[2]:.1f} s" for run in runs)
        timing += f", {cpu_seconds:.0f} s of CPU"
        times += [(test.name, run[0][0] if run[0] else test.kind, run[2], run[5]) for run in runs]
        several = test.kind == "sim" and len(test.engines) > 1
        engine_text = f" in {failing[0][4]}" if failing and failing[0][4] and several else ""
        verdicts.append((test.name, verdict))
        if not failing:
            passed += 1
            if listed:
                say(f"XPASS {test.name}  ({timing}, listed as a known issue but passes)")
            else:
                say(f"PASS  {test.name}  ({timing})")
        elif not unknown:
            known_failed += 1
            say(f"XFAIL {test.name}  ({verdict}{engine_text}, {timing}, known issue: {'; '.join(reasons)})")
        else:
            failed += 1
            say(f"FAIL  {test.name}  ({verdict}{engine_text}, {timing}, log {log_name})\n"
                + log_tail(os.path.join(ROOT, log_name), 15))

    scheduler.stop()

    # Merge and judge the coverage of the Verilator runs
    if settings.coverage:
        counts = report_coverage(settings, known)
        passed += counts[0]
        failed += counts[1]
        known_failed += counts[2]

    # Record and sum up
    if settings.results:
        with open(settings.results, "w") as handle:
            for name, verdict in sorted(verdicts):
                handle.write(f"{name}\t{verdict}\n")
    if settings.times:
        with open(settings.times, "w") as handle:
            handle.write("# Written by dv/run_tests.py --times: test, part (engine or kind), wall-clock seconds,\n"
                         "# CPU seconds. --costs reads such a table to start the longest parts first.\n")
            for name, part, seconds, cpu_seconds in sorted(times, key=lambda row: -row[3]):
                handle.write(f"{name}\t{part}\t{seconds:.1f}\t{cpu_seconds:.1f}\n")
    if known_failed:
        say(f"{known_failed} known issues failed as listed")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
