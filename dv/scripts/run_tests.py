#!/usr/bin/env python3
# ==============================================================================
# run_tests.py : regression runner for the testbenches
# ==============================================================================

import argparse
import concurrent.futures
import configparser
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
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TESTLIST = ROOT / "dv" / "tests" / "testlist.txt"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"
SIMULATOR_CONFIG = ROOT / "tools" / "simulators.ini"
# SLR_BUILD moves the build folder within the repository, so that several
# regressions can run side by side in one checkout.
BUILD_DIR = ROOT / os.environ.get("SLR_BUILD", "build")
SIM_DIR = BUILD_DIR / "sim"
COVERAGE_DIR = BUILD_DIR / "cov"

BUILDS = ("large", "small", "reduced", "spad", "spad_reduced", "none")
SIM_FILE_LIST = "rtl/slr_sim.f"
SPAD_SIM_FILE_LIST = "rtl/slr_spad_sim.f"
DEFAULT_DUT = "slr_top"
SPAD_DEFAULT_DUT = "slr_spad_top"

RUN_ID_VARIABLE = "TEST_RUN_ID"
RECORD_DUMP = "+record_dump="
STAMP_SUFFIX = ".run"

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$", re.MULTILINE)
FAIL_LINE = re.compile(r"^\s*TEST FAILED\b", re.MULTILINE)
MODULE_DECLARATION = r"^\s*module\s+(?:automatic\s+|static\s+)?{name}\b"


class ListError(Exception):
    pass


# ------------------------------------------------------------------------------
# Test list
# ------------------------------------------------------------------------------
@dataclass(frozen=True)
class Bench:
    build: str
    top: str
    file_list: str

    @property
    def file_lists(self):
        if self.build == "none":
            return [self.file_list]
        if self.build.startswith("spad"):
            return [f"rtl/slr_{self.build}.f", SPAD_SIM_FILE_LIST, self.file_list]
        return [f"rtl/slr_{self.build}.f", SIM_FILE_LIST, self.file_list]

    def work_dir(self, simulator):
        return simulator.work_root / self.build / self.top


@dataclass
class Test:
    name: str
    bench: Bench
    seeds: list
    plusargs: list
    duts: list
    smoke: bool
    coverage: bool = True


def record_dump(test):
    """The record dump that the test writes, or None."""
    for plusarg in test.plusargs:
        if plusarg.startswith(RECORD_DUMP):
            return ROOT / plusarg[len(RECORD_DUMP):]
    return None


def parse_seeds(text, where):
    seeds = []
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise ListError(f"{where}: bad seed list '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if first < 1 or last < first:
            raise ListError(f"{where}: seeds must be positive and ranges rising: '{text}'")
        seeds.extend(range(first, last + 1))
    return seeds


def content_lines(path):
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        words = line.split("#", 1)[0].split()
        if words:
            yield number, words


def read_testlist(path):
    if not path.is_file():
        raise ListError(f"{path.relative_to(ROOT)} is missing")
    tests = []
    names = set()
    lists_of_benches = {}
    for number, words in content_lines(path):
        where = f"{path.name}:{number}"
        if len(words) < 5:
            raise ListError(f"{where}: expected name, build, top, file list and seeds")
        name, build, top, file_list, seeds = words[:5]
        if build not in BUILDS:
            raise ListError(f"{where}: build '{build}' is not one of {', '.join(BUILDS)}")
        if name in names:
            raise ListError(f"{where}: test '{name}' is listed twice")
        names.add(name)
        if lists_of_benches.setdefault((build, top), file_list) != file_list:
            raise ListError(f"{where}: {top} of build {build} has two file lists, "
                            f"{lists_of_benches[(build, top)]} and {file_list}")
        plusargs = []
        duts = [SPAD_DEFAULT_DUT if build.startswith("spad") else DEFAULT_DUT]
        smoke = False
        coverage = True
        for word in words[5:]:
            if word.startswith("+"):
                plusargs.append(word)
            elif word.startswith("dut="):
                duts = [dut for dut in word[len("dut="):].split(",") if dut]
            elif word == "smoke":
                smoke = True
            elif word == "nocoverage":
                coverage = False
            else:
                raise ListError(f"{where}: '{word}' is not a plusarg, dut=MODULE, smoke or"
                                f" nocoverage")
        if not duts:
            raise ListError(f"{where}: dut= names no module")
        tests.append(Test(name, Bench(build, top, file_list),
                          parse_seeds(seeds, where), plusargs, duts, smoke, coverage))
    return tests


def read_known_issues(path):
    if not path.is_file():
        raise ListError(f"{path.relative_to(ROOT)} is missing")
    known = {}
    for number, words in content_lines(path):
        if len(words) < 2:
            raise ListError(f"{path.name}:{number}: every known issue needs a reason")
        known[words[0]] = " ".join(words[1:])
    return known


# ------------------------------------------------------------------------------
# File lists
# ------------------------------------------------------------------------------
OPTIONS_WITH_VALUE = {"-I", "-D", "-G", "-y", "-L", "-work", "--top", "-top"}


def source_files(list_path, seen=None):
    """Source files named by a file list and the lists it includes."""
    seen = set() if seen is None else seen
    if list_path in seen or not list_path.is_file():
        return []
    seen.add(list_path)
    text = re.sub(r"(//|#).*", "", list_path.read_text())
    words = text.split()
    files = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            base = list_path.parent if word == "-F" else ROOT
            files.extend(source_files((base / nested).resolve(), seen))
            index += 2
            continue
        if word == "-v" and index + 1 < len(words):
            files.append(ROOT / words[index + 1])
            index += 2
            continue
        if word in OPTIONS_WITH_VALUE:
            index += 2
            continue
        if not word.startswith(("-", "+")):
            files.append(ROOT / word)
        index += 1
    return files


def declares_module(bench, module):
    pattern = re.compile(MODULE_DECLARATION.format(name=re.escape(module)), re.MULTILINE)
    for list_name in bench.file_lists:
        for source in source_files((ROOT / list_name).resolve()):
            if source.is_file() and pattern.search(source.read_text(errors="replace")):
                return True
    return False


# ------------------------------------------------------------------------------
# Simulators
# ------------------------------------------------------------------------------
class Simulator:
    name = ""
    errors = None

    @property
    def work_root(self):
        return SIM_DIR / self.name

    def file_words(self, bench):
        words = []
        for list_name in bench.file_lists:
            words += ["-f", list_name]
        return words

    def compile_command(self, bench, work, jobs):
        raise NotImplementedError

    def run_command(self, bench, work, test, seed):
        raise NotImplementedError

    def check_run(self, test, seed, passed):
        return ""


class Verilator(Simulator):
    name = "verilator"
    errors = re.compile(r"^%(Error|Fatal)", re.MULTILINE)

    def compile_command(self, bench, work, jobs):
        return ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                "--timescale", "1ns/1ps", "--x-assign", "unique", "--x-initial", "unique",
                "-j", str(jobs), "--top-module", bench.top,
                "-Mdir", str(work / "obj"), "-o", bench.top,
                *self.file_words(bench)]

    def run_command(self, bench, work, test, seed):
        return [str(work / "obj" / bench.top),
                f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *test.plusargs]


class CoverageVerilator(Verilator):
    """Verilator with line, branch and cover-property counts, one data file a run."""
    flags = ["--coverage-line", "--coverage-user"]
    work_root = COVERAGE_DIR / "sim"
    runs = COVERAGE_DIR / "runs"
    failed_runs = COVERAGE_DIR / "failed"

    # The record dumps of the test list go to build/sim, which a coverage run
    # does not otherwise create.
    def clear(self):
        for folder in (self.runs, self.failed_runs):
            shutil.rmtree(folder, ignore_errors=True)
            folder.mkdir(parents=True)
        SIM_DIR.mkdir(parents=True, exist_ok=True)

    def data_file(self, test, seed):
        return self.runs / f"{test.name}.{seed}.dat"

    def compile_command(self, bench, work, jobs):
        command = super().compile_command(bench, work, jobs)
        return command[:1] + self.flags + command[1:]

    def run_command(self, bench, work, test, seed):
        return [*super().run_command(bench, work, test, seed),
                f"+verilator+coverage+file+{self.data_file(test, seed)}"]

    # The counts of a failed run are set aside so that they are not merged.
    def check_run(self, test, seed, passed):
        data = self.data_file(test, seed)
        if not passed:
            if data.is_file():
                data.replace(self.failed_runs / data.name)
            return ""
        if not data.is_file():
            return f"no coverage data in {data.relative_to(ROOT)}"
        return ""


class ConfiguredSimulator(Simulator):
    def __init__(self, name, section):
        self.name = name
        try:
            self.compile_template = shlex.split(section["compile"])
            self.run_template = shlex.split(section["run"])
            self.errors = re.compile(section["errors"], re.MULTILINE)
        except KeyError as missing:
            raise ListError(f"{SIMULATOR_CONFIG.name}: [{name}] has no {missing}") from None

    def expand(self, template, bench, values, plusargs=(), duts=()):
        words = []
        for word in template:
            if word == "{files}":
                words += self.file_words(bench)
            elif word == "{plusargs}":
                words += list(plusargs)
            elif "{dut}" in word:
                words += [word.format(dut=dut, **values) for dut in duts]
            else:
                words.append(word.format(**values))
        return words

    def compile_command(self, bench, work, jobs):
        values = {"work": work, "top": bench.top, "jobs": jobs}
        return self.expand(self.compile_template, bench, values)

    def run_command(self, bench, work, test, seed):
        values = {"work": work, "top": bench.top, "seed": seed, "jobs": 1}
        return self.expand(self.run_template, bench, values, test.plusargs, test.duts)


def simulators():
    found = {}
    if SIMULATOR_CONFIG.is_file():
        config = configparser.ConfigParser(interpolation=None)
        config.read(SIMULATOR_CONFIG)
        for name in config.sections():
            found[name] = ConfiguredSimulator(name, config[name])
    found["verilator"] = Verilator()
    return found


# ------------------------------------------------------------------------------
# Execution
# ------------------------------------------------------------------------------
@dataclass
class Outcome:
    test: Test
    seed: int
    passed: bool
    reason: str = ""
    log: Path = None
    seconds: float = 0.0
    listed: bool = False


def execute(command, log_path, timeout):
    """Runs a command into a log. Returns the exit status, or None on time-out."""
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write("$ " + shlex.join(str(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\nkilled after {timeout} s\n")
            return None


def compile_bench(simulator, bench, jobs, timeout):
    """Returns None when the bench is ready, else the reason it is not."""
    work = bench.work_dir(simulator)
    work.mkdir(parents=True, exist_ok=True)
    log_path = work / "compile.log"
    missing = [name for name in bench.file_lists if not (ROOT / name).is_file()]
    if missing:
        log_path.write_text("missing file lists: " + " ".join(missing) + "\n")
        return f"missing file list {' '.join(missing)}"
    status = execute(simulator.compile_command(bench, work, jobs), log_path, timeout)
    if status is None:
        return f"compile timed out after {timeout} s; log {log_path.relative_to(ROOT)}"
    if status != 0:
        return f"compile failed with status {status}; log {log_path.relative_to(ROOT)}"
    return None


def judge(simulator, status, log_path, timeout):
    if status is None:
        return f"timed out after {timeout} s"
    text = log_path.read_text(errors="replace")
    error = simulator.errors.search(text)
    first_error = text[error.start():].splitlines()[0].strip() if error else ""
    if status != 0:
        return f"exit status {status}" + (f", {first_error}" if first_error else "")
    if error:
        return f"error reported: {first_error}"
    if FAIL_LINE.search(text):
        return "TEST FAILED printed"
    if not PASS_LINE.search(text):
        return "no TEST PASSED line"
    return ""


def run_test(simulator, test, seed, timeout, run_id):
    work = test.bench.work_dir(simulator)
    log_path = work / "logs" / f"{test.name}.{seed}.log"
    dump = record_dump(test)
    if dump:
        stamp = dump.with_name(dump.name + STAMP_SUFFIX)
        stamp.unlink(missing_ok=True)
        dump.unlink(missing_ok=True)
    start = time.monotonic()
    status = execute(simulator.run_command(test.bench, work, test, seed), log_path, timeout)
    reason = judge(simulator, status, log_path, timeout)
    reason = simulator.check_run(test, seed, not reason) or reason
    if dump:
        write_stamp(stamp, dump, run_id, simulator, test, seed, not reason)
    return Outcome(test, seed, not reason, reason, log_path, time.monotonic() - start)


# ------------------------------------------------------------------------------
# Record dumps
# ------------------------------------------------------------------------------
# Each record dump gets a stamp beside it that names the run, the simulator and
# the result of the test that wrote it. The dump and its stamp are removed
# before every run, so a dump that a failed or killed run did not write cannot
# stand in for it.
def write_stamp(stamp, dump, run_id, simulator, test, seed, passed):
    fields = {"run": run_id, "simulator": simulator.name, "test": test.name, "seed": seed,
              "passed": passed, "bytes": dump.stat().st_size if dump.is_file() else None}
    stamp.parent.mkdir(parents=True, exist_ok=True)
    stamp.write_text(json.dumps(fields) + "\n")


def stamp_problem(test, run_id, simulator):
    """Returns None when the test's dump was written by a passing run of run_id."""
    dump = record_dump(test)
    stamp = dump.with_name(dump.name + STAMP_SUFFIX)
    if not stamp.is_file():
        return f"no stamp {stamp.relative_to(ROOT)}"
    try:
        fields = json.loads(stamp.read_text())
    except json.JSONDecodeError as error:
        return f"stamp {stamp.relative_to(ROOT)} is not readable: {error}"
    if fields.get("run") != run_id:
        return f"written by run {fields.get('run')}, not {run_id}"
    if fields.get("simulator") != simulator.name or fields.get("test") != test.name:
        return f"written by {fields.get('test')} in {fields.get('simulator')}"
    if fields.get("passed") is not True:
        return "the run that wrote it failed"
    if not dump.is_file():
        return f"{dump.relative_to(ROOT)} is missing"
    if dump.stat().st_size != fields.get("bytes") or dump.stat().st_mtime > stamp.stat().st_mtime:
        return f"{dump.relative_to(ROOT)} changed after its run"
    return None


def check_records(selected, run_id, simulator):
    """Checks the stamps of the selected tests' dumps; simulates nothing."""
    dumping = [test for test in selected if record_dump(test)]
    if not dumping:
        print("error: no selected test dumps records", file=sys.stderr)
        return 1
    bad = 0
    for test in dumping:
        problem = stamp_problem(test, run_id, simulator)
        if problem:
            bad += 1
            print(f"FAIL  records of {test.name}: {problem}", flush=True)
    print(f"record dumps from passing runs of {run_id}: {len(dumping) - bad} of {len(dumping)}")
    print(f"{len(dumping) - bad} passed, {bad} failed")
    return 1 if bad else 0


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def parse_arguments(available):
    default_sim = os.environ.get("SIM") or next(iter(available))
    parser = argparse.ArgumentParser(
        description="Compile and run the tests of dv/tests/testlist.txt.")
    parser.add_argument("--sim", choices=list(available), default=default_sim,
                        help=f"simulator (default {default_sim})")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="parallel runs (default: number of processors)")
    parser.add_argument("--filter", default="",
                        help="run only tests whose name matches this regular expression")
    parser.add_argument("--smoke", action="store_true", help="run only tests marked smoke")
    parser.add_argument("--list", action="store_true", help="list the selected tests and stop")
    parser.add_argument("--first-seed", action="store_true",
                        help="run each test on the first of its seeds only")
    parser.add_argument("--timeout", type=float, default=1800.0,
                        help="wall-clock limit of one run in seconds (default 1800)")
    parser.add_argument("--compile-timeout", type=float, default=3600.0,
                        help="wall-clock limit of one compile in seconds (default 3600)")
    parser.add_argument("--run-id", default=os.environ.get(RUN_ID_VARIABLE) or
                        f"{time.strftime('%Y%m%dT%H%M%S')}-{os.getpid()}",
                        help="name of this run in the stamps of its record dumps "
                             f"(default ${RUN_ID_VARIABLE}, else the time and process)")
    parser.add_argument("--records-of", metavar="RUN_ID",
                        help="simulate nothing; check that the record dump of every selected "
                             "test was written by a passing run of RUN_ID in this simulator")
    parser.add_argument("--testlist", type=Path, default=TESTLIST)
    parser.add_argument("--known-issues", type=Path, default=KNOWN_ISSUES)
    parser.add_argument("--no-known-issues", action="store_true",
                        help="count every failure, listed or not")
    parser.add_argument("--coverage", action="store_true",
                        help="Verilator only: build with line, branch and cover-property "
                             f"coverage in {COVERAGE_DIR.relative_to(ROOT)}/sim and keep the "
                             f"data of every passing run in {COVERAGE_DIR.relative_to(ROOT)}/runs "
                             "(emptied first)")
    arguments = parser.parse_args()
    if arguments.coverage and arguments.sim != "verilator":
        parser.error("--coverage needs --sim verilator")
    if arguments.records_of is not None and not arguments.records_of:
        parser.error("--records-of needs a run id")
    return arguments


def main():
    try:
        available = simulators()
    except ListError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    arguments = parse_arguments(available)
    simulator = available[arguments.sim]
    if arguments.coverage:
        simulator = CoverageVerilator()

    try:
        tests = read_testlist(arguments.testlist.resolve())
        known = {} if arguments.no_known_issues else read_known_issues(arguments.known_issues.resolve())
    except ListError as error:
        print(f"error: {error}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    selected = [test for test in tests if re.search(arguments.filter, test.name)
                and (test.smoke or not arguments.smoke)]
    # Tests marked nocoverage are left out of the coverage run
    if arguments.coverage:
        left_out = [test for test in selected if not test.coverage]
        selected = [test for test in selected if test.coverage]
        if left_out:
            print(f"left out of the coverage run: {len(left_out)} tests marked nocoverage",
                  flush=True)
    if arguments.list:
        for test in selected:
            seeds = ",".join(str(seed) for seed in test.seeds)
            print(f"{test.name:<32} {test.bench.build:<8} {test.bench.top:<16} "
                  f"{test.bench.file_list:<36} {seeds}")
        return 0
    if not selected:
        print(f"error: no test selected from {arguments.testlist}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    if arguments.records_of:
        return check_records(selected, arguments.records_of, simulator)

    if arguments.coverage:
        simulator.clear()
    print(f"run id {arguments.run_id}", flush=True)

    jobs = max(1, arguments.jobs)
    print_lock = threading.Lock()

    def report(outcome):
        if outcome.passed:
            word = "PASS"
        else:
            word = "KNOWN" if outcome.listed else "FAIL"
        text = f"{word:<5} {outcome.test.name} seed={outcome.seed} {outcome.seconds:7.1f} s"
        if not outcome.passed:
            text += f"  {outcome.reason}; log {outcome.log.relative_to(ROOT)}"
        with print_lock:
            print(text, flush=True)

    outcomes = []
    benches = list(dict.fromkeys(test.bench for test in selected))
    ready = {}
    for bench in benches:
        print(f"compile {simulator.name} {bench.build} {bench.top}", flush=True)
        ready[bench] = compile_bench(simulator, bench, jobs, arguments.compile_timeout)
        if ready[bench]:
            print(f"  {ready[bench]}", flush=True)

    runs = []
    for test in selected:
        problem = ready[test.bench]
        if problem is None:
            absent = [dut for dut in test.duts if not declares_module(test.bench, dut)]
            if absent:
                problem = f"module {', '.join(absent)} for the random start state is not in the sources"
        for seed in test.seeds[:1] if arguments.first_seed else test.seeds:
            if problem:
                dump = record_dump(test)
                if dump:
                    dump.with_name(dump.name + STAMP_SUFFIX).unlink(missing_ok=True)
                    dump.unlink(missing_ok=True)
                outcome = Outcome(test, seed, False, problem,
                                  test.bench.work_dir(simulator) / "compile.log")
                outcome.listed = test.name in known
                report(outcome)
                outcomes.append(outcome)
            else:
                runs.append((test, seed))

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_test, simulator, test, seed, arguments.timeout,
                               arguments.run_id)
                   for test, seed in runs]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            outcome.listed = outcome.test.name in known
            report(outcome)
            outcomes.append(outcome)

    passed = sum(1 for outcome in outcomes if outcome.passed)
    failed = sum(1 for outcome in outcomes if not outcome.passed and not outcome.listed)
    listed = sum(1 for outcome in outcomes if not outcome.passed and outcome.listed)

    for test in selected:
        if test.name in known:
            runs_of_test = [outcome for outcome in outcomes if outcome.test is test]
            if all(outcome.passed for outcome in runs_of_test):
                print(f"known issue passes now: {test.name} ({known[test.name]})")

    print(f"known issues: {listed} (listed)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
