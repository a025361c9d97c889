#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""Deliberate test bugs. Each row of mutants.tsv is a one-line fault that is
applied to a copy of the repository, never to the product, and run against
the test named in the row. A mutant is killed when that test fails in the copy
(the bench's cycle watchdog counts); a build error or a wall-clock time-out is
no kill. A row whose test is named equiv_* runs the SymbiYosys proof of that
name in dv/mutants/equiv/ instead, and counts only when the proof passes
unbounded."""
import argparse
import concurrent.futures
import contextlib
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
# Peak memory of a bench build in GB, from Verilator's resident size
BENCH_GB = {"nvu_tb_e2e": 10, "nvu_tb_rx": 5, "nvu_tb_top": 5, "nvu_tb_host": 5}
PROOF_TIMEOUT = 600
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<=[\s\w\)\]]) < (?=[\s\w\(])", " <= "),
    ("gt-ge", r"(?<=[\s\w\)\]]) > (?=[\s\w\(])", " >= "),
    ("ge-gt", r" >= ", " > "),
    ("true-false", r"1'b1", "1'b0"),
    ("false-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w\(])", ""),
    ("drop-invert", r"~(?=[\w\(])", ""),
    ("plus-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(\{])", " - "),
    ("minus-plus", r"(?<=[\w\)\]]) - (?=[\w\(\{])", " + "),
    ("shl-shr", r"<<(?!<)", ">>"),
    ("shr-shl", r"(?<!>)>>(?!>)", "<<"),
    ("xor-or", r"\^", "|"),
    ("bitand-bitor", r"(?<=[\w\)\]]) & (?=[\w\(~])", " | "),
    ("bitor-bitand", r"(?<=[\w\)\]]) \| (?=[\w\(~])", " & "),
]
CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||\bstate|_state|phase|_busy|_done|_start|_valid")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire|reg|integer|module|endmodule)")
# Reset conditions and reset values are left out. Inverting a reset breaks every test at once,
# and a wrong reset value of a flop that is written before use has no visible effect.
RESET = re.compile(r"\brst_n\b")
RESET_END = re.compile(r"\bend\s+else\b")


def units_files(unit):
    """The unit's committed RTL files, so that a draw never takes a line of work in progress."""
    listed = subprocess.run(["git", "ls-files", f"rtl/{unit}/*.v"], cwd=ROOT, capture_output=True,
                            text=True, check=True).stdout.split()
    return sorted(listed)


def candidates(unit):
    rows = []
    for path in units_files(unit):
        with open(os.path.join(ROOT, path)) as handle:
            in_reset = False
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                if RESET.search(code):
                    in_reset = True
                    continue
                if in_reset:
                    in_reset = not RESET_END.search(code)
                    continue
                if SKIP.match(code):
                    continue
                if "<=" not in code and "assign" not in code and "if" not in code:
                    continue
                usable = [op for op in OPERATORS if re.search(op[1], code.replace("<=", "\0", 1))]
                if usable:
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((kind, path, number, text.rstrip("\n"), usable))
    return rows


def shuffled(items, seed_name):
    """Order items with shuf, fed by a random source derived from the seed name."""
    source = os.path.join("/tmp", f"nvu_mutant_source_{os.getpid()}")
    with open(source, "wb") as handle:
        block = seed_name.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text, text=True,
                            capture_output=True, check=True)
    os.remove(source)
    return [items[int(index)] for index in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:]]


def draw(args):
    rows = read_table()
    if any(row["unit"] == args.unit for row in rows):
        sys.exit(f"{args.unit} already has rows; later draws only add rows for new units")
    pool = candidates(args.unit)
    picked = []
    for kind, share in (("control", (args.count + 1) // 2), ("data", args.count // 2)):
        of_kind = [row for row in pool if row[0] == kind] or pool
        picked += shuffled(of_kind, f"{args.seed}-{args.unit}-{kind}")[:share]
    number = len(rows)
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs, applied to copies only; see dv/mutants/mutants.py\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for kind, path, line, text, usable in picked:
            name, pattern, replacement = shuffled(usable, f"{args.seed}-{path}-{line}")[0]
            masked = text.replace("<=", "\0", 1)
            new = re.sub(pattern, replacement, masked, count=1).replace("\0", "<=")
            number += 1
            handle.write("\t".join([f"M{number:02d}", args.unit, kind, path, str(line),
                                    text.strip(), new.strip(), args.test]) + "\n")
            print(f"M{number:02d} {args.unit} {kind} {path}:{line} {name}")


class Budget:
    """Memory shared by the copies that build at the same time, in GB."""

    def __init__(self, total):
        self.total = total
        self.free = total
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def hold(self, amount):
        with self.condition:
            # A copy larger than the whole budget still runs, alone
            while self.free < min(amount, self.total):
                self.condition.wait()
            self.free -= amount
        try:
            yield
        finally:
            with self.condition:
                self.free += amount
                self.condition.notify_all()


def run_mutant(row, build, jobs, reference=None):
    copy = os.path.join(build, row["id"])
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is found by its text when that text is unique in the file
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    if row["test"].startswith("equiv_"):
        return row, prove(row, copy)
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--build", os.path.join(copy, "build"),
                             "--jobs", str(jobs), "--only", f"^{re.escape(row['test'])}$",
                             "--timeout", "900", *(["--reuse", reference] if reference else [])],
                            cwd=copy, capture_output=True, text=True)
    text = result.stdout
    if "BUILD FAILED" in text:
        return row, "does not build"
    if "wall-clock time-out" in text:
        return row, "survived (wall-clock time-out is no kill)"
    if re.search(r"^0 passed, 1 failed$", text, re.M):
        return row, "killed"
    if re.search(r"^1 passed, 0 failed$", text, re.M):
        return row, "survived"
    return row, "no result"


def prove(row, copy):
    """Equivalence proof of the mutated file against the original, placed under gold/ in the copy."""
    gold = os.path.join(copy, "gold", row["file"])
    os.makedirs(os.path.dirname(gold), exist_ok=True)
    shutil.copy(os.path.join(ROOT, row["file"]), gold)
    script = os.path.join(copy, "dv", "mutants", "equiv", f"{row['test']}.sby")
    if not os.path.exists(script):
        return "no proof script"
    # The solver runs in its own session so that a time-out ends it with sby
    proof = subprocess.Popen(["sby", "-f", "-d", os.path.join(copy, "build", "proof"), script],
                             cwd=os.path.dirname(script), stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        text, _ = proof.communicate(timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        os.killpg(proof.pid, signal.SIGKILL)
        proof.communicate()
        return f"proof undecided after {PROOF_TIMEOUT} s"
    if proof.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", text):
        return "proved equivalent"
    if re.search(r"returned FAIL", text):
        return "not equivalent (counterexample)"
    return "proof undecided"


def run(args):
    rows = read_table()
    args.build = os.path.abspath(args.build)
    waived = {}
    waiver_file = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
    if os.path.exists(waiver_file):
        for line in open(waiver_file):
            if line.strip() and not line.startswith("#"):
                key, reason = line.rstrip("\n").split("\t", 1)
                waived[key] = reason
    os.makedirs(args.build, exist_ok=True)
    killed = failed = 0
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    to_run = [row for row in rows if row["id"] not in waived]

    # Verilating a bench takes up to 10 GB, so copies start only while their memory is free
    benches = {test["name"]: test["bench"]
               for test in run_tests.read_lists(run_tests.list_paths(separate=True))}
    budget = Budget(0.9 * os.sysconf("SC_PAGE_SIZE") * os.sysconf("SC_PHYS_PAGES") / 2**30)

    # The largest copies start first, so the small ones fill the cores around them
    to_run.sort(key=lambda row: -BENCH_GB.get(benches.get(row["test"]), 2))
    reference = os.path.abspath(args.reference) if args.reference else None

    def has_reference(bench):
        return bool(reference) and os.path.exists(os.path.join(reference, bench, f"V{bench}"))

    def run_row(row):
        bench = benches.get(row["test"], "")
        need = BENCH_GB.get(bench, 2)
        with budget.hold(need):
            return run_mutant(row, args.build, max(1, args.jobs * need // 20),
                              reference if has_reference(bench) else None)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_row, to_run))
    results += [(row, "not run") for row in rows if row["id"] in waived]
    for row, outcome in results:
        if outcome in ("killed", "proved equivalent"):
            killed += 1
        elif row["id"] in waived and outcome in ("survived", "not run"):
            killed += 1
            outcome += f", waived: {waived[row['id']]}"
        else:
            failed += 1
        print(f"{row['id']} {row['unit']:5s} {row['kind']:7s} {row['file']}:{row['line']} "
              f"by {row['test']}: {outcome}")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", required=True)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--only", default="", help="comma-separated row ids")
    run_parser.add_argument("--reference", default="",
                            help="test build whose unchanged objects the copies reuse")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
