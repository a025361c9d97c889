#!/usr/bin/env python3
# ============================================================================
# coverage.py : merge and check the test run's coverage
# ============================================================================
import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
PLAN_CHECKER = "v_user/nvu_top_cov"
SUMMARY = re.compile(r"^\s+(line|branch)\s+:\s+([\d.]+)%\s+\(\s*(\d+)/\s*(\d+)\)")


def fields_of(key):
    """A point key holds \\x01-separated name and \\x02 value pairs."""
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def normalize(source, target):
    """Replace each point's instance path with its unit and drop the parameter suffix of its
    module, so benches, instances and parameter sets merge."""
    lines = []
    with open(source, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                if not line.startswith("#"):
                    sys.exit(f"{source}: unparsed line: {line.strip()[:80]}")
                lines.append(line.rstrip("\n"))
                continue
            key, count = match.groups()
            fields = fields_of(key)
            path = fields["f"]
            if fields["t"] == "user":
                unit = "cover." + fields["page"].split("/", 1)[1] + "." + fields["o"]
            elif path.startswith("rtl/"):
                parts = path.split("/")
                unit = parts[1] if len(parts) > 2 else "top"
            else:
                sys.exit(f"{source}: point outside rtl/ ({path}), check dv/coverage.vlt")
            key = re.sub("\x01h\x02[^\x01]*", "\x01h\x02" + unit, key)
            key = re.sub("(\x01page\x02[^/\x01]*/[^\x01]*?)__[^\x01]*", r"\1", key)
            lines.append(f"C '{key}' {count}")
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    # Data of the test run
    tests = [test for test in run_tests.read_lists(run_tests.list_paths())
             if re.search(args.only, test["name"])]
    known = run_tests.read_known(os.path.join(ROOT, "dv", "tests", "known_issues.list"))
    build = os.path.abspath(args.build)
    found = {}
    stale = set()
    for test in tests:
        path = os.path.join(build, "tests", test["name"], "coverage.dat")
        binary = os.path.join(build, test["bench"], f"V{test['bench']}")
        if not os.path.exists(path):
            continue
        # Data older than its bench's binary comes from an earlier build
        if os.path.exists(binary) and os.path.getmtime(path) < os.path.getmtime(binary):
            stale.add(test["name"])
            continue
        found[test["name"]] = path
    missing = [test["name"] for test in tests if test["name"] not in found]
    unexplained = [name for name in missing if name not in known]
    print(f"coverage data from {len(found)} of {len(tests)} tests")
    for name in missing:
        reason = "known issue" if name in known else "STALE DATA" if name in stale else "NO DATA"
        print(f"  {name:40s} {reason}")
    if not found:
        print("coverage: FAIL (no coverage data, run make test first)")
        return 1

    # Merge with the instance paths replaced by units
    for folder in ("points", "annotated"):
        shutil.rmtree(os.path.join(args.out, folder), ignore_errors=True)
    os.makedirs(os.path.join(args.out, "points"))
    for name, path in found.items():
        normalize(path, os.path.join(args.out, "points", f"{name}.dat"))
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged,
                    *sorted(glob.glob(os.path.join(args.out, "points", "*.dat")))], check=True)
    report = subprocess.run(["verilator_coverage", "--report", "summary,hier", merged],
                            check=True, capture_output=True, text=True).stdout
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(report)

    # Whole design and units
    figures = {}
    section = scope = None
    for line in report.splitlines():
        if line.endswith("Summary:"):
            section = line.split()[0]
            continue
        match = SUMMARY.match(line)
        if match and section in ("Coverage", "Hierarchy"):
            name = "rtl" if section == "Coverage" else scope
            figures.setdefault(name, {})[match.group(1)] = match.groups()[1:]
        elif line.startswith("  ") and not line.startswith("    "):
            scope = line.strip()
    if "rtl" not in figures or len(figures["rtl"]) != 2:
        print("coverage: FAIL (no line and branch summary in the verilator_coverage report)")
        return 1
    units = sorted(name for name in figures if name != "rtl" and "." not in name
                   and name != "cover" and "line" in figures[name])
    print(f"\n{'Scope':10s} {'Line':>22s} {'Branch':>22s}")
    below = []
    for name in ["rtl"] + units:
        cells = []
        for kind in ("line", "branch"):
            percent, hit, total = figures[name].get(kind, ("0.0", "0", "0"))
            cells.append(f"{percent:>6s} % ({hit:>5s}/{total:>5s})")
            if name == "rtl" and float(percent) < TARGET:
                below.append(f"{kind} {percent} %")
        print(f"{name:10s} {cells[0]:>22s} {cells[1]:>22s}")

    # Cover points
    points = {}
    with open(merged, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if match and "\x01t\x02user" in match.group(1):
                fields = fields_of(match.group(1))
                name = fields["page"].split("/", 1)[1] + "." + fields["o"]
                points[name] = (fields["page"] == PLAN_CHECKER, int(match.group(2)))
    print(f"\n{'Cover point':46s} {'Hits':>8s}")
    unhit = []
    for name, (plan, hits) in sorted(points.items()):
        state = "" if hits else "  NOT HIT"
        print(f"{name:46s} {hits:8d}{state}")
        if plan and not hits:
            unhit.append(name)
    if not any(plan for plan, _ in points.values()):
        print("coverage: FAIL (no test plan cover points in the data)")
        return 1

    # Verdict
    problems = []
    if below:
        problems.append(f"rtl {', '.join(below)} below the {TARGET:.0f} % target")
    if unhit:
        problems.append(f"{len(unhit)} test plan cover points not hit")
    if unexplained:
        problems.append(f"{len(unexplained)} tests without data")
    if problems:
        print(f"coverage: FAIL ({'; '.join(problems)})")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
