#!/usr/bin/env python3
"""Test list runner"""

import argparse
import concurrent.futures
import hashlib
import os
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


def run_command(command, log, timeout, cwd=ROOT):
    """Run a command into an open log; return its exit status, or None on a time-out."""
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
    log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        log.write(f"\nwall-clock time-out after {timeout} s\n")
        return None


def run_command_timed(command, log, timeout, cwd=ROOT):
    """Run a command as run_command does, and return its exit status and the CPU seconds of its tree."""
    log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
    log.flush()
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    deadline = time.monotonic() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nwall-clock time-out after {timeout} s\n")
            return None, 0.0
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


def verilator_build_command(test, bench, link_inputs, coverage):
    model_dir = os.path.join(bench.folder, "verilator")
    list_file = test.file_list
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", *verilator_make_flags(),
               "-j", os.environ.get("VERILATOR_BUILD_JOBS", str(os.cpu_count() or 2)),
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
                status, cpu_seconds = run_command_timed(command, model_log, settings.build_timeout)
            seconds = time.monotonic() - start
            if status == 0:
                bench.model = binary
                say(f"built {bench.name} in Verilator ({seconds:.1f} s, {cpu_seconds:.0f} s of CPU)")
            else:
                bench.model = "timeout" if status is None else "build"
                say(f"Verilator build of {bench.name} failed ({bench.model}, {seconds:.1f} s, "
                    f"log {os.path.relpath(bench.model_log, ROOT)})")
            with open(os.path.join(bench.folder, "build_seconds"), "w") as handle:
                handle.write(f"{seconds:.1f} {cpu_seconds:.1f}\n")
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
    if settings.engine != "listed":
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


def run_sim(test, work, log, timeout, settings):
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
    for engine in test.engines:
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


def run_test(test, settings):
    work = os.path.join(settings.build, test.name)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log_path = os.path.join(work, "test.log")
    timeout = float(test.options.get("timeout", settings.timeout))
    start = time.monotonic()
    with open(log_path, "w") as log:
        try:
            verdict = RUNNERS[test.kind](test, work, log, timeout, settings)
        except OSError as error:
            log.write(f"cannot run: {error}\n")
            verdict = "build"
    return verdict, time.monotonic() - start, log_path


def log_tail(path, count):
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()[-count:]
    return "\n".join("      " + line for line in lines)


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
    parser.add_argument("--build-timeout", type=float, default=1800,
                        help="wall-clock seconds for the Verilator build of one testbench")
    parser.add_argument("--engine", choices=("listed", "simulator", "verilator"),
                        default=os.environ.get("TEST_ENGINE", "listed"),
                        help="engines of the sim tests: as listed, or one for all (TEST_ENGINE)")
    parser.add_argument("--coverage", help="folder for Verilator coverage data")
    parser.add_argument("--coverage-config", action="append", default=[])
    parser.add_argument("--sim-command", default=os.path.join(ROOT, "tools", "sim.sh"))
    parser.add_argument("--results", help="file for one 'name verdict' line a test")
    settings = parser.parse_args()

    os.chdir(ROOT)
    settings.build = os.path.abspath(settings.build)
    if settings.coverage:
        settings.engine = "verilator"
        settings.coverage = {"dir": os.path.abspath(settings.coverage),
                             "configs": [os.path.abspath(path) for path in settings.coverage_config]}
        os.makedirs(settings.coverage["dir"], exist_ok=True)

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

    # Start each Verilator build at once, beside the tests
    for test in selected:
        if test.kind == "sim":
            prepare_sim(test, settings)
    first_of_bench = {}
    for test in selected:
        if test.kind == "sim" and "verilator" in test.engines:
            first_of_bench.setdefault((test.file_list, test.options["top"], tuple(test.sources)), test)
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(first_of_bench)))
    for test in first_of_bench.values():
        builders.submit(prebuild, test, settings)

    # Run the tests
    passed = 0
    failed = len(problems)
    known_failed = 0
    verdicts = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, settings.jobs)) as pool:
        futures = {pool.submit(run_test, test, settings): test for test in selected}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            verdict, seconds, log_path = future.result()
            verdicts.append((test.name, verdict))
            log_name = os.path.relpath(log_path, ROOT)
            if test.name in known:
                if verdict == "pass":
                    passed += 1
                    say(f"XPASS {test.name}  ({seconds:.1f} s, listed as a known issue but passes)")
                else:
                    known_failed += 1
                    say(f"XFAIL {test.name}  ({verdict}, {seconds:.1f} s, known issue: {known[test.name]})")
            elif verdict == "pass":
                passed += 1
                say(f"PASS  {test.name}  ({seconds:.1f} s)")
            else:
                failed += 1
                say(f"FAIL  {test.name}  ({verdict}, {seconds:.1f} s, log {log_name})\n"
                    + log_tail(log_path, 15))

    builders.shutdown(wait=True)

    # Record and sum up
    if settings.results:
        with open(settings.results, "w") as handle:
            for name, verdict in sorted(verdicts):
                handle.write(f"{name}\t{verdict}\n")
    if known_failed:
        say(f"{known_failed} known issues failed as listed")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
