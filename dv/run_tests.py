#!/usr/bin/env python3
"""Runner for the self-checking simulations named in tests.list files."""

import argparse
import concurrent.futures
import glob
import hashlib
import io
import json
import os
import queue
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFAULT_LISTS = ["dv/unit/*/tests.list", "dv/top/tests.list", "dv/ntt/unit/*/tests.list",
                 "dv/ntt/top/tests.list", "dv/ks/unit/*/tests.list", "dv/ks/top/tests.list"]
KNOWN_FILE = "dv/known_failures.txt"
TIMES_FILE = "dv/test_times.tsv"
BUILD_LOCK = threading.Lock()
TIMES_LOCK = threading.Lock()
SHARED_BUILDS = {}
SHARED_BUILD_TIMEOUT = 3600
MODEL_BUILD_JOBS = 4
# the Verilator runtime and the C models are alike in every model, so a
# compiler cache builds them once a run instead of once a model
OBJCACHE = " OBJCACHE=ccache" if shutil.which("ccache") else ""
SOURCE_DIRS = ["rtl", "dv", "sw/include"]
SOURCE_EXTS = (".v", ".sv", ".vh", ".svh", ".f", ".c", ".h")
_SOURCE_DIGEST = None


class Test:
    def __init__(self, source, line_no, fields):
        self.source = source
        self.line_no = line_no
        self.name = fields[0]
        self.top = fields[1]
        self.filelist = fields[2]
        self.seed = "1"
        self.c_files = []
        self.defines = []
        self.params = []
        self.plusargs = []
        self.timeout = 600
        self.sim = "default"
        self.suite = "ci"
        self.random_start = None
        self.random_start_module = None
        for item in fields[3:]:
            if "=" not in item:
                raise ValueError(f"{source}:{line_no}: bad field '{item}'")
            key, value = item.split("=", 1)
            if key == "seed":
                self.seed = value
            elif key == "c":
                self.c_files += [v for v in value.split(",") if v]
            elif key == "define":
                self.defines.append(value)
            elif key == "param":
                self.params.append(value)
            elif key == "plusarg":
                self.plusargs.append(value)
            elif key == "timeout":
                self.timeout = int(value)
            elif key == "suite":
                self.suite = value
            elif key == "random_start":
                self.random_start = value
            elif key == "random_start_module":
                self.random_start_module = value
            elif key == "sim":
                if value not in ("default", "verilator"):
                    raise ValueError(f"{source}:{line_no}: unknown simulator '{value}'")
                self.sim = value
            else:
                raise ValueError(f"{source}:{line_no}: unknown key '{key}'")


def read_lists(patterns):
    tests = []
    for pattern in patterns:
        paths = sorted(glob.glob(os.path.join(ROOT, pattern)))
        if not paths:
            raise FileNotFoundError(f"no test list matches {pattern}")
        for path in paths:
            rel = os.path.relpath(path, ROOT)
            with open(path) as handle:
                for line_no, line in enumerate(handle, 1):
                    text = line.split("#", 1)[0].strip()
                    if not text:
                        continue
                    fields = shlex.split(text)
                    if len(fields) < 3:
                        raise ValueError(f"{rel}:{line_no}: needs name, top and filelist")
                    tests.append(Test(rel, line_no, fields))
    names = [t.name for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    if duplicates:
        raise ValueError("duplicate test names: " + ", ".join(duplicates))
    return tests


def read_known():
    known = {}
    path = os.path.join(ROOT, KNOWN_FILE)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                text = line.strip()
                if not text or text.startswith("#"):
                    continue
                name, _, reason = text.partition(" ")
                if not reason.strip():
                    raise ValueError(f"{KNOWN_FILE}: '{name}' has no reason")
                known[name] = reason.strip()
    return known


def build_library(c_files, build_dir):
    with BUILD_LOCK:
        return build_library_locked(c_files, build_dir)


def build_library_locked(c_files, build_dir):
    digest = hashlib.sha1()
    for path in c_files:
        with open(os.path.join(ROOT, path), "rb") as handle:
            digest.update(path.encode() + b"\0" + handle.read())
    lib_dir = os.path.join(build_dir, "lib", digest.hexdigest()[:16])
    lib = os.path.join(lib_dir, "libmodel.so")
    if os.path.exists(lib):
        return lib
    os.makedirs(lib_dir, exist_ok=True)
    tmp = lib + f".{os.getpid()}.tmp"
    cmd = ["gcc", "-shared", "-fPIC", "-O2", "-I", os.path.join(ROOT, "sw/include"),
           "-I", os.path.join(ROOT, "dv/model")]
    cmd += [os.path.join(ROOT, p) for p in c_files]
    cmd += ["-o", tmp, "-lcrypto", "-lm"]
    subprocess.run(cmd, check=True, cwd=ROOT)
    os.replace(tmp, lib)
    return lib


def default_command(test, lib):
    cmd = [os.path.join(ROOT, "tools/sim.sh"), "-f", test.filelist, "--top", test.top,
           "--seed", test.seed]
    if lib:
        cmd += ["--lib", lib]
    for define in test.defines:
        cmd += ["-D", define]
    for param in test.params:
        cmd += ["-G", param]
    if test.random_start:
        cmd += ["--random-start", test.random_start]
        if test.random_start_module:
            cmd += ["--random-start-module", test.random_start_module]
    cmd += test.plusargs
    return [cmd]


# Code that runs once at start-up is compiled without optimization. At -O1,
# gcc spent ten minutes on the one function that registers the coverage points
# of the top-level model, while the per-cycle code stays at -O1.
def verilator_command(test, work, coverage=False, obj=None, jobs=MODEL_BUILD_JOBS):
    obj = obj or os.path.join(work, "obj")
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
             "-f", test.filelist, "--top-module", test.top, "--Mdir", obj,
             "-o", "sim", "-j", str(jobs),
             "-CFLAGS", f"-I{os.path.join(ROOT, 'sw/include')} -I{os.path.join(ROOT, 'dv/model')}",
             "-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0" + OBJCACHE]
    if coverage:
        build += ["--coverage-line", "--coverage-user"]
    for define in test.defines:
        build += ["-D" + define]
    for param in test.params:
        build += ["-G" + param]
    build += [os.path.join(ROOT, p) for p in test.c_files]
    if test.c_files:
        build += ["-LDFLAGS", "-lcrypto -lm"]
    run = [os.path.join(obj, "sim"), f"+verilator+seed+{test.seed}", "+verilator+rand+reset+2"]
    if coverage:
        run += ["+verilator+coverage+file+" + os.path.join(work, "coverage.dat")]
    run += test.plusargs
    return [build, run]


# The job count is left out of the stamp, because it changes how the model is
# compiled but not what it does.
def build_stamp(build):
    index = build.index("-j")
    return json.dumps([build[:index] + build[index + 2:], source_digest()])


# Coverage runs build each testbench and parameter set once and run every test
# of it from that model, because a top-level build takes several minutes.
def model_key(test):
    key = json.dumps([test.top, test.filelist, test.defines, test.params, test.c_files])
    return hashlib.sha1(key.encode()).hexdigest()[:16]


def model_name(test):
    return " ".join([test.top, test.filelist] + test.params + ["+" + d for d in test.defines])


# Each command runs in a process group of its own, so a time-out stops its
# compilers too, and its CPU time is that of the group once reaped.
def run_command(cmd, out, timeout):
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                            start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(proc.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    try:
        _, status, usage = os.wait4(proc.pid, 0)
    finally:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if expired.is_set():
        raise subprocess.TimeoutExpired(cmd, timeout)
    return proc.returncode, cpu


def record_time(path, kind, name, wall, cpu, status):
    with TIMES_LOCK:
        with open(path, "a") as handle:
            handle.write(f"{kind}\t{name}\t{wall:.1f}\t{cpu:.1f}\t{status}\n")


def read_times():
    times = {}
    path = os.path.join(ROOT, TIMES_FILE)
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 4:
                    raise ValueError(f"{TIMES_FILE}:{number}: needs kind, name, wall and cpu")
                times[(fields[0], fields[1])] = float(fields[2])
    return times


# A model is reused from an earlier run only when its command and every source
# file are unchanged, so a stale model is never run.
def source_digest():
    global _SOURCE_DIGEST
    with BUILD_LOCK:
        if _SOURCE_DIGEST is None:
            digest = hashlib.sha1()
            for top in SOURCE_DIRS:
                for base, dirs, files in os.walk(os.path.join(ROOT, top)):
                    dirs.sort()
                    for name in sorted(files):
                        if name.endswith(SOURCE_EXTS):
                            path = os.path.join(base, name)
                            digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
                            with open(path, "rb") as handle:
                                digest.update(handle.read())
            _SOURCE_DIGEST = digest.hexdigest()
        return _SOURCE_DIGEST


def shared_build(test, models_dir, log, jobs=MODEL_BUILD_JOBS, times_path=None):
    digest = model_key(test)
    with BUILD_LOCK:
        entry = SHARED_BUILDS.setdefault(digest, {"lock": threading.Lock(), "ok": None})
    obj = os.path.join(models_dir, digest)
    build_log = obj + ".log"
    stamp_path = os.path.join(obj, "built.stamp")
    with entry["lock"]:
        if entry["ok"] is None:
            build, _ = verilator_command(test, obj, True, obj, jobs)
            stamp = build_stamp(build)
            if os.path.exists(stamp_path) and open(stamp_path).read() == stamp:
                entry["ok"] = True
                entry["built"] = False
            else:
                if os.path.exists(stamp_path):
                    os.remove(stamp_path)
                os.makedirs(obj, exist_ok=True)
                start = time.time()
                cpu = 0.0
                with open(build_log, "w") as out:
                    out.write("$ " + " ".join(shlex.quote(c) for c in build) + "\n")
                    out.flush()
                    try:
                        returncode, cpu = run_command(build, out, SHARED_BUILD_TIMEOUT)
                        entry["ok"] = returncode == 0
                    except subprocess.TimeoutExpired:
                        entry["ok"] = False
                entry["built"] = True
                if times_path:
                    record_time(times_path, "model", model_name(test), time.time() - start, cpu,
                                "PASS" if entry["ok"] else "FAIL")
                if entry["ok"]:
                    with open(stamp_path, "w") as handle:
                        handle.write(stamp)
    log.write(f"model {os.path.relpath(obj, ROOT)}, build log {os.path.relpath(build_log, ROOT)}\n")
    log.flush()
    if not entry["ok"]:
        raise OSError(f"model build failed, see {os.path.relpath(build_log, ROOT)}")
    return obj


def run_one(test, build_dir, models_dir, coverage, jobs, times_path):
    work = os.path.join(build_dir, test.name)
    os.makedirs(work, exist_ok=True)
    log_path = os.path.join(work, "sim.log")
    start = time.time()
    cpu = 0.0
    status = "FAIL"
    note = ""
    with open(log_path, "w") as log:
        try:
            if coverage and test.sim != "verilator":
                raise ValueError("coverage needs a Verilator test")
            if test.sim == "verilator":
                stale = os.path.join(work, "coverage.dat")
                if os.path.exists(stale):
                    os.remove(stale)
                obj = shared_build(test, models_dir, log, jobs, times_path)
                commands = verilator_command(test, work, True, obj)[1:]
                start = time.time()
            else:
                lib = build_library(test.c_files, build_dir) if test.c_files else None
                commands = default_command(test, lib)
            returncode = 0
            for cmd in commands:
                log.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
                log.flush()
                remaining = max(1, test.timeout - (time.time() - start))
                returncode, used = run_command(cmd, log, remaining)
                cpu += used
                if returncode != 0:
                    break
        except subprocess.TimeoutExpired:
            returncode = None
            note = f"timed out after {test.timeout} s"
        except (subprocess.CalledProcessError, OSError, ValueError) as error:
            returncode = None
            note = f"could not build or start: {error}"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed_line = re.search(r"^\s*TEST PASSED\s*$", text, re.MULTILINE) is not None
    failed_line = "TEST FAILED" in text
    missing_data = coverage and not os.path.exists(os.path.join(work, "coverage.dat"))
    if returncode == 0 and passed_line and not failed_line and not missing_data:
        status = "PASS"
    elif not note:
        if returncode != 0:
            note = f"exit code {returncode}"
        elif not passed_line:
            note = "no TEST PASSED line"
        elif missing_data:
            note = "no coverage.dat written"
        else:
            note = "TEST FAILED in log"
    seconds = time.time() - start
    record_time(times_path, "test", test.name, seconds, cpu, status)
    return test, status, note, seconds, log_path


def select(tests, suite, pattern):
    if suite != "all":
        suites = suite.split(",")
        tests = [t for t in tests if t.suite in suites]
    if pattern:
        tests = [t for t in tests if re.search(pattern, t.name)]
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", action="append", help="test list glob, relative to the root")
    parser.add_argument("--add-list", action="append", default=[],
                        help="test list glob run beside the default lists or those of --list")
    parser.add_argument("--filter", default=None, help="regular expression on test names")
    parser.add_argument("--suite", default="ci",
                        help="suite to run (ci, extra, coverage or all), or several joined by commas")
    parser.add_argument("--prebuild-list", action="append", default=[],
                        help="test list glob whose Verilator models are built in this run, for a "
                        "later run with the same --models, without running its tests")
    parser.add_argument("--prebuild-suite", default="extra,coverage",
                        help="suites of --prebuild-list whose models are built")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("--models", default=None,
                        help="folder of the Verilator models, shared by the runs that name it "
                        "(default: models below --build)")
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator tests with line, branch and user coverage and "
                        "write each test's coverage.dat")
    args = parser.parse_args()

    run_start = time.time()
    tests = select(read_lists((args.list or DEFAULT_LISTS) + args.add_list), args.suite,
                   args.filter)
    later = []
    if args.prebuild_list:
        later = [t for t in select(read_lists(args.prebuild_list), args.prebuild_suite, None)
                 if t.sim == "verilator"]
    known = read_known()
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1
    os.makedirs(args.build, exist_ok=True)
    models_dir = os.path.abspath(args.models or os.path.join(args.build, "models"))
    os.makedirs(models_dir, exist_ok=True)
    os.environ.setdefault("CCACHE_DIR", os.path.join(models_dir, "ccache"))
    times_path = os.path.join(args.build, "times.tsv")
    with open(times_path, "w") as handle:
        handle.write("# kind\tname\twall s\tcpu s\tstatus\n")
    build_jobs = max(1, min(MODEL_BUILD_JOBS, args.jobs))

    # Longest runs first, so that no core idles at the end. The recorded time
    # of a test is used where the table has one, its time limit otherwise.
    times = read_times()

    def expected(test):
        return times.get(("test", test.name), test.timeout)

    tests.sort(key=lambda t: (-expected(t), t.sim != "verilator", t.name))
    if args.coverage:
        with open(os.path.join(args.build, "coverage_tests.txt"), "w") as manifest:
            manifest.write("".join(t.name + "\n" for t in tests))

    # Models build on threads of their own, the model with the longest build
    # and test behind it first. A worker takes the first test of the sorted
    # list that can run, so no worker waits on a build while another test
    # could run.
    models = {}
    chains = {}
    for test in tests + later:
        if test.sim == "verilator":
            key = model_key(test)
            models.setdefault(key, test)
            chain = times.get(("model", model_name(test)), 0) + expected(test)
            chains[key] = max(chains.get(key, 0), chain)
    run_keys = {model_key(t) for t in tests if t.sim == "verilator"}
    if models:
        print(f"building or reusing {len(models)} Verilator models "
              f"({len(models) - len(run_keys)} for a later run)", flush=True)
    ready = set()
    pending = list(tests)
    cond = threading.Condition()
    done = queue.Queue()

    def build(key):
        test = models[key]
        start = time.time()
        try:
            shared_build(test, models_dir, io.StringIO(), build_jobs, times_path)
            state = "built" if SHARED_BUILDS[key].get("built") else "reused"
            print(f"model {model_name(test)} {state}  {time.time() - start:.1f} s", flush=True)
        except OSError as error:
            later_note = "" if key in run_keys else " (for a later run)"
            print(f"model {model_name(test)}{later_note}: {error}", flush=True)
        with cond:
            ready.add(key)
            cond.notify_all()

    def work():
        while True:
            with cond:
                while True:
                    if not pending:
                        return
                    pick = next((t for t in pending
                                 if t.sim != "verilator" or model_key(t) in ready), None)
                    if pick is not None:
                        pending.remove(pick)
                        break
                    cond.wait()
            done.put(run_one(pick, args.build, models_dir, args.coverage, build_jobs,
                             times_path))

    passed = failed = known_failed = 0
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2))
    for key in sorted(models, key=lambda k: -chains[k]):
        builders.submit(build, key)
    workers = [threading.Thread(target=work, daemon=True) for _ in range(args.jobs)]
    for worker in workers:
        worker.start()
    for _ in range(len(tests)):
        test, status, note, seconds, log_path = done.get()
        rel_log = os.path.relpath(log_path, ROOT)
        if status == "PASS":
            passed += 1
            extra = " (listed as a known issue, now passing)" if test.name in known else ""
            print(f"PASS  {test.name}  {seconds:.1f} s{extra}", flush=True)
        elif test.name in known:
            known_failed += 1
            print(f"KNOWN {test.name}  {note}  [{known[test.name]}]  log {rel_log}", flush=True)
        else:
            failed += 1
            print(f"FAIL  {test.name}  {note}  log {rel_log}", flush=True)
    builders.shutdown()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"run time {time.time() - run_start:.0f} s, CPU time of builds and tests "
          f"{usage.ru_utime + usage.ru_stime:.0f} s, times in "
          f"{os.path.relpath(times_path, ROOT)}")
    if known_failed:
        print(f"{known_failed} known issue(s) failed as listed in {KNOWN_FILE}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
