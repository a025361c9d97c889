#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build benches and run the listed tests
# ============================================================================
import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "--output-groups", "0",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]
BENCH_CODE_LIMIT = 4 << 20
FAIL_PATTERN = re.compile(r"TEST FAILED|%Error|Assertion failed|%Fatal")
TEST_DIR = os.path.join(ROOT, "dv", "tests")
KNOWN_FILE = os.path.join(TEST_DIR, "known_issues.list")

# End of a failing bench (count of failed checks, $fatal(1, "failed") and the $stop it causes)
BENCH_SUMMARY = re.compile(r"^TEST FAILED: .*?, (\d+) of \d+ checks failed\b")
BENCH_FATAL = re.compile(r"^\[\d+\] %Fatal: \S+:(\d+): Assertion failed in \S+: failed$")
BENCH_STOP = re.compile(r"^%Error: \S+:(\d+): Verilog \$stop$")
POST_FAIL_PATTERN = re.compile(r"^(TEST FAILED|FAIL)\b")
# Lists run by their own make targets, outside CI
SEPARATE_LISTS = {"target.list"}


def seed_of(name):
    """Readable seed names map to fixed 31-bit numbers."""
    return int(hashlib.sha256(name.encode()).hexdigest()[:8], 16) & 0x7FFFFFFF


def read_lists(paths):
    tests = []
    for path in paths:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                sim_part, _, post = line.partition(" -- ")
                fields = shlex.split(sim_part)
                if len(fields) < 3:
                    sys.exit(f"{path}:{number}: expected '<name> <bench> <seed> [args]'")
                tests.append({
                    "name": fields[0], "bench": fields[1], "seed": fields[2],
                    "args": fields[3:], "post": post.strip(), "origin": f"{path}:{number}",
                })
    names = [test["name"] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("duplicate test names: " + ", ".join(duplicates))
    return tests


def list_paths(separate=False):
    """The CI lists, or with separate set every list including those of other make targets."""
    names = sorted(name for name in os.listdir(TEST_DIR)
                   if name.endswith(".list") and name != "known_issues.list")
    return [os.path.join(TEST_DIR, name) for name in names
            if separate or name not in SEPARATE_LISTS]


def read_known(path):
    """Listed tests by name, each with its reason and the failure lines expected of the bench
    and of the post-check, as regular expressions in the order the lines are printed."""
    known = {}
    entry = None
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            if not line[0].isspace():
                name, _, reason = line.strip().partition(" ")
                entry = known[name] = {"reason": reason.strip(), "bench": [], "post": []}
                continue
            stage, _, pattern = line.strip().partition(": ")
            repeat = stage.endswith("+")
            stage = stage.rstrip("+")
            if entry is None or stage not in ("bench", "post") or not pattern:
                sys.exit(f"{path}:{number}: expected 'bench: <regex>' or 'post: <regex>' "
                         "under a test")
            try:
                entry[stage].append((re.compile(pattern), repeat))
            except re.error as error:
                sys.exit(f"{path}:{number}: {error}")
    return known


def match_failures(lines, expected):
    """Match the printed failure lines in order, one line to each listed pattern, or every
    consecutive line that it matches where the pattern is marked as repeated."""
    index = 0
    for pattern, repeat in expected:
        if index >= len(lines):
            return f"listed failure not seen: {pattern.pattern}"
        if not pattern.search(lines[index]):
            return f"unlisted failure: {lines[index].strip()}"
        index += 1
        while repeat and index < len(lines) and pattern.search(lines[index]):
            index += 1
    if index < len(lines):
        return f"unlisted failure: {lines[index].strip()}"
    return ""


def known_mismatch(result, entry):
    """How a listed test's failure differs from its entry, or an empty string if it does not."""
    code = result["code"]
    if code is None:
        return result["reason"]
    if code < 0:
        return f"{result['stage']} ended by signal {-code}"
    if code != 1:
        return f"{result['stage']} exit code {code}"
    lines = result["text"].splitlines()

    if result["stage"] == "post":
        failures = [line for line in lines if POST_FAIL_PATTERN.match(line)]
        if "Traceback (most recent call last)" in result["text"]:
            return "post-check raised an exception"
        if not entry["post"]:
            return "post-check failed, listed for the bench: " + (failures or ["no line"])[0]
        return match_failures(failures, entry["post"])

    failures = [line for line in lines if FAIL_PATTERN.search(line)]
    if not entry["bench"]:
        return "bench failed, listed for the post-check: " + (failures or ["no line"])[0]
    summary, fatal, stop = (failures[-3:] if len(failures) >= 3 else ["", "", ""])
    counted = BENCH_SUMMARY.match(summary)
    fatal_line = BENCH_FATAL.match(fatal)
    stop_line = BENCH_STOP.match(stop)
    if not (counted and fatal_line and stop_line and fatal_line.group(1) == stop_line.group(1)):
        stray = [line for line in failures if not line.startswith("TEST FAILED")]
        return "not the bench's failure path: " + (stray or failures or ["no failure line"])[0]
    details = failures[:-3]
    for line in details:
        if not line.startswith("TEST FAILED"):
            return f"assertion or error: {line.strip()}"
    if int(counted.group(1)) != len(details):
        return f"{counted.group(1)} checks failed and {len(details)} printed"
    return match_failures(details, entry["bench"])


def bench_sequence_files(mdir):
    """C++ files above BENCH_CODE_LIMIT that hold the testbench's timed initial blocks."""
    found = []
    for name in sorted(os.listdir(mdir)):
        path = os.path.join(mdir, name)
        if name.endswith(".cpp") and os.path.getsize(path) > BENCH_CODE_LIMIT:
            with open(path, errors="replace") as handle:
                if re.search(r"^VlCoroutine \w+___eval_initial__\w+\(.*\) \{$", handle.read(),
                             re.M):
                    found.append(name[:-4] + ".o")
    return found


def generated_text(path):
    """A generated file's text, without the user source folder that differs between copies and
    names no file when the bench has no C++ source of its own."""
    with open(path, errors="replace") as handle:
        text = handle.read()
    # A grouped file holds only the includes of its members
    if path.endswith(".cpp"):
        folder = os.path.dirname(path)
        text = re.sub(r'^#include "(\w+\.cpp)"$',
                      lambda match: generated_text(os.path.join(folder, match.group(1))),
                      text, flags=re.M)
    if path.endswith(".mk") and re.search(r"^VM_USER_CLASSES = \\\n\n", text, re.M):
        text = re.sub(r"^(VM_USER_DIR = \\\n)(  .*\n)*", r"\1", text, flags=re.M)
    return text


def reuse_objects(mdir, reference):
    """Copy the objects of an earlier build with the same options whose C++ source is unchanged.
    Nothing is copied unless every header and make file is identical, because an object also
    depends on the headers it includes."""
    if not reference or not os.path.isdir(reference):
        return 0
    new_files = sorted(name for name in os.listdir(mdir)
                       if name.endswith((".h", ".mk", ".cpp")))
    for name in new_files:
        if name.endswith(".cpp"):
            continue
        old = os.path.join(reference, name)
        if not os.path.exists(old) or generated_text(old) != generated_text(os.path.join(mdir, name)):
            return 0

    # Precompiled headers first, then the objects, so make finds every copy newer than its source
    copied = []
    for pattern in ("*.gch", "*.o"):
        for old in sorted(glob.glob(os.path.join(reference, pattern))):
            name = os.path.basename(old)
            source = os.path.join(mdir, name[:-2] + ".cpp")
            old_source = os.path.join(reference, name[:-2] + ".cpp")
            # Objects of the Verilator runtime have no source here and depend only on the options
            if name.endswith(".o") and os.path.exists(old_source) and not (
                    os.path.exists(source) and generated_text(source) == generated_text(old_source)):
                continue
            shutil.copyfile(old, os.path.join(mdir, name))
            copied.append(name)
    stamp = time.time() + 2
    for name in copied:
        os.utime(os.path.join(mdir, name), (stamp, stamp + (1 if name.endswith(".o") else 0)))
    return sum(name.endswith(".o") for name in copied)


def build(bench, build_dir, jobs, fast, coverage, reference=None, flist=None):
    mdir = os.path.join(build_dir, bench)
    log = os.path.join(build_dir, f"{bench}.build.log")
    # A fast build skips C++ optimization, for copies that run one short test
    flags = VERILATOR_FLAGS + (["-CFLAGS", "-O0"] if fast else [])
    flags += COVERAGE_FLAGS if coverage else []
    verilate = ["verilator", *flags, "-j", str(jobs), "-Idv/tb", "-Irtl/include",
                "-f", flist or f"dv/benches/{bench}.f", "--top-module", bench, "-Mdir", mdir]
    # Verilation and compilation run as separate steps, so a memory limit on Verilator,
    # which needs about 10 GB for the two-device bench, does not hold the compile back
    with open(log, "w") as handle:
        result = subprocess.run(verilate, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if result.returncode != 0:
            return False, log

        # Verilator inlines every task of a module into its caller and cannot split a
        # coroutine, so a bench's main initial block becomes one function holding the whole
        # test library, which gcc needs a quarter of an hour to optimize at -Os. Its file is
        # compiled at -O0 instead, without the precompiled header, which was built at -Os.
        unoptimized = []
        for name in bench_sequence_files(mdir):
            unoptimized += [f"--eval={name}: override OPT_FAST = -O0",
                            f"--eval={name}: VK_PCH_I_FAST ="]
            print(f"build {bench}: {name} at -O0", file=handle, flush=True)
        if reference:
            reused = reuse_objects(mdir, os.path.join(reference, bench))
            print(f"build {bench}: {reused} objects reused from {reference}", file=handle,
                  flush=True)
        # With coverage counters in every block, gcc -Os needs over twenty minutes for some of
        # the RTL's large sequential functions and -O1 a few seconds, so the model is built at -O1
        optimize = [] if fast else ["OPT_FAST=-O1"]
        compile_model = ["make", "-C", mdir, "-f", f"V{bench}.mk", "-j", str(jobs), *optimize,
                         *unoptimized]
        result = subprocess.run(compile_model, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run_one(test, build_dir, timeout):
    out = os.path.join(build_dir, "tests", test["name"])
    os.makedirs(out, exist_ok=True)
    binary = os.path.join(build_dir, test["bench"], f"V{test['bench']}")
    command = [binary, f"+verilator+seed+{seed_of(test['seed'])}", "+verilator+rand+reset+2",
               f"+outdir={out}", f"+seedname={test['seed']}", *test["args"]]
    log = os.path.join(out, "sim.log")
    result = {"ok": False, "reason": "", "stage": "bench", "code": None, "text": ""}
    # Coverage data of an earlier run must not be merged with this one
    if os.path.exists(os.path.join(out, "coverage.dat")):
        os.remove(os.path.join(out, "coverage.dat"))
    start = time.time()
    try:
        with open(log, "w") as handle:
            code = subprocess.run(command, cwd=out, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        result["reason"] = f"wall-clock time-out after {timeout} s"
        return dict(result, seconds=time.time() - start)
    text = open(log, errors="replace").read()
    result.update(code=code, text=text)
    failure = FAIL_PATTERN.search(text)
    if code != 0:
        result["reason"] = f"exit code {code}"
    elif failure:
        result["reason"] = failure.group(0)
    elif "TEST PASSED" not in text:
        result["reason"] = "no TEST PASSED line"
    if result["reason"] or not test["post"]:
        result["ok"] = not result["reason"]
        return dict(result, seconds=time.time() - start)

    env = dict(os.environ, OUT=out, PYTHONPATH=os.path.join(ROOT, "dv", "model"))
    log = os.path.join(out, "post.log")
    result.update(stage="post", code=None, text="")
    try:
        with open(log, "w") as handle:
            code = subprocess.run(test["post"], shell=True, cwd=ROOT, env=env, stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        result["reason"] = f"post-check wall-clock time-out after {timeout} s"
        return dict(result, seconds=time.time() - start)
    result.update(code=code, text=open(log, errors="replace").read(), ok=code == 0)
    if code != 0:
        result["reason"] = f"post-check exit code {code}"
    return dict(result, seconds=time.time() - start)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--only", default="")
    parser.add_argument("--list", action="append", default=[])
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--fast-build", action="store_true")
    parser.add_argument("--no-coverage", action="store_true")
    parser.add_argument("--reuse", default="", help="build folder whose unchanged objects are copied")
    parser.add_argument("--flist", action="append", default=[], metavar="BENCH=FILE",
                        help="build BENCH from another file list")
    args = parser.parse_args()
    flists = dict(item.split("=", 1) for item in args.flist)
    args.build = os.path.abspath(args.build)
    args.reuse = os.path.abspath(args.reuse) if args.reuse else None

    lists = [os.path.abspath(path) for path in args.list] or list_paths()
    tests = [test for test in read_lists(lists) if re.search(args.only, test["name"])]
    known = read_known(KNOWN_FILE)
    os.makedirs(args.build, exist_ok=True)

    # Benches, and the tests of each bench as soon as it is built
    benches = sorted({test["bench"] for test in tests})
    # Each build may use every core, because the end-to-end bench dominates the build time
    build_jobs = max(1, args.jobs)
    passed = failed = known_failed = 0
    results = {}
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as test_pool:
        with concurrent.futures.ThreadPoolExecutor(
                max_workers=max(1, min(len(benches), args.jobs))) as build_pool:
            builds = {build_pool.submit(build, bench, args.build, build_jobs, args.fast_build,
                                        not args.no_coverage, args.reuse, flists.get(bench)): bench
                      for bench in benches}
            for future in concurrent.futures.as_completed(builds):
                bench = builds[future]
                ok, log = future.result()
                print(f"bench {bench}: {'built' if ok else f'BUILD FAILED (see {log})'}", flush=True)
                for test in tests:
                    if test["bench"] != bench:
                        continue
                    if ok:
                        running[test_pool.submit(run_one, test, args.build, args.timeout)] = test
                    else:
                        results[test["name"]] = {"ok": False, "reason": "bench did not build",
                                                 "code": None, "seconds": 0.0}
        for future in concurrent.futures.as_completed(running):
            try:
                results[running[future]["name"]] = future.result()
            except OSError as error:
                results[running[future]["name"]] = {"ok": False, "code": None, "seconds": 0.0,
                                                    "reason": f"could not run: {error}"}

    # A listed test is KNOWN only if it fails exactly as its entry says
    for test in tests:
        result = results[test["name"]]
        entry = known.get(test["name"])
        mismatch = known_mismatch(result, entry) if entry and not result["ok"] else ""
        if result["ok"]:
            passed += 1
            state = "PASS" if not entry else "PASS (listed as known issue)"
        elif entry and not mismatch:
            known_failed += 1
            state = f"KNOWN ({result['reason']}, failures as listed; {entry['reason']})"
        elif entry:
            failed += 1
            state = f"FAIL (listed as known issue, but {mismatch})"
        else:
            failed += 1
            state = f"FAIL ({result['reason']})"
        print(f"{test['name']:40s} {result['seconds']:7.1f} s  {state}")
    every_name = {test["name"] for test in read_lists(list_paths(separate=True))}
    stale = sorted(set(known) - every_name)
    for name in stale:
        print(f"{name:40s} listed in known_issues.list but not in any test list")
    print(f"{known_failed} known issues failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and not stale else 1


if __name__ == "__main__":
    sys.exit(main())
