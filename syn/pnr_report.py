#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures per unit into a table
# ============================================================================
import argparse
import re
import subprocess
import sys
from pathlib import Path

FLOW_PATH = "ihp-sg13g2/nvu/base"
CORNERS = ("slow", "fast")


ROOT = Path(__file__).resolve().parent.parent
FLIST = "rtl/nvu_top_ihp.f"
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.DOTALL)
INSTANCE = re.compile(r"^\s*(nvu_\w+)\s+(?:#|\w+\s*\()", re.MULTILINE)


class ReportError(Exception):
    pass


def git(*args):
    done = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True)
    if done.returncode not in (0, 1):
        raise ReportError(f"git {' '.join(args)}: {done.stderr.strip()}")
    return done


# ----------------------------------------------------------------------------
# RTL of a unit at a commit
# ----------------------------------------------------------------------------
def module_sources(top, commit):
    """File of the top module, the modules it instantiates and the include files they read."""
    listing = git("show", f"{commit}:{FLIST}").stdout
    files = {Path(name).stem: name for name in re.findall(r"^\s*(rtl/\S+\.v)\s*$", listing, re.MULTILINE)}
    if top not in files:
        raise ReportError(f"no file of {top} in {FLIST} at {commit}")

    sources = {files[top]}
    pending = [files[top]]
    while pending:
        text = COMMENT.sub("", git("show", f"{commit}:{pending.pop()}").stdout)
        found = {f"rtl/include/{name}" for name in re.findall(r'`include\s+"([^"]+)"', text)}
        found |= {files[name] for name in INSTANCE.findall(text) if name in files}
        for name in found - sources:
            sources.add(name)
            pending.append(name)
    return sorted(sources)


LOCALPARAM = re.compile(r"^\s*localparam\b[^;]*?\b(\w+)\s*=([^;]*);", re.MULTILINE)
IDENT = re.compile(r"\b[A-Za-z_]\w*\b")


def constants(text):
    """Localparams of an include file by name, and the text outside them."""
    text = COMMENT.sub("", text)
    table = {name: " ".join(value.split()) for name, value in LOCALPARAM.findall(text)}
    rest = " ".join(LOCALPARAM.sub("", text).split())
    return table, rest


def changed_constants(path, run_commit, release):
    """Names an include file defines differently at the two commits, None for any other change."""
    old, old_rest = constants(git("show", f"{run_commit}:{path}").stdout)
    new, new_rest = constants(git("show", f"{release}:{path}").stdout)
    if old_rest != new_rest:
        return None
    changed = {name for name in old.keys() | new.keys() if old.get(name) != new.get(name)}
    grown = True
    while grown:
        more = {name for name, value in new.items() if set(IDENT.findall(value)) & changed}
        grown = bool(more - changed)
        changed |= more
    return changed


def stale_files(top, run_commit, release):
    if run_commit.endswith("-dirty"):
        return ["the run's work tree was dirty"]
    names = module_sources(top, release)
    done = git("diff", "--name-only", run_commit, release, "--", *names)
    if done.returncode:
        raise ReportError(f"git diff {run_commit} {release}: {done.stderr.strip()}")
    stale = []
    for path in done.stdout.split():
        # An include file whose changed localparams no source of the unit names leaves its netlist alone
        if path.startswith("rtl/include/") and git("cat-file", "-e", f"{run_commit}:{path}").returncode == 0:
            changed = changed_constants(path, run_commit, release)
            if changed is not None:
                used = set()
                for name in names:
                    if name != path:
                        text = COMMENT.sub("", git("show", f"{release}:{name}").stdout)
                        if name.startswith("rtl/include/"):
                            text = " ".join(value for _, value in LOCALPARAM.findall(text))
                        used |= set(IDENT.findall(text))
                if not changed & used:
                    continue
        stale.append(path)
    return stale


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def last_match(pattern, text, path):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"no match for '{pattern}' in {path}")
    return found[-1]


# ----------------------------------------------------------------------------
# One unit
# ----------------------------------------------------------------------------
def unit_figures(run):
    logs = run / "logs" / FLOW_PATH
    reports = run / "reports" / FLOW_PATH
    figures = {"unit": run.name}

    figures["commit"] = read(run / "commit").strip()
    if not figures["commit"]:
        raise ReportError(f"empty commit file in {run}")

    # A sub-module layout may carry its own name, the flow prints the module
    top_file = run / "top"
    figures["top"] = run.name
    if top_file.is_file():
        text = top_file.read_text()
        if not text.startswith("DESIGN_NAME:") or len(text.split()) != 2:
            raise ReportError(f"no module name in {top_file}")
        figures["top"] = text.split()[1]

    # The flow prints the top parameters as name and value pairs, none for a whole unit
    size_file = run / "size"
    text = read(size_file)
    if not text.startswith("VERILOG_TOP_PARAMS:"):
        raise ReportError(f"no parameter line in {size_file}")
    words = text.split(":", 1)[1].split()
    if len(words) % 2:
        raise ReportError(f"odd parameter list in {size_file}")
    pairs = [f"{name}={value}" for name, value in zip(words[0::2], words[1::2])]
    figures["size"] = ", ".join(pairs) if pairs else "Whole"

    route_log = logs / "5_2_route.log"
    text = read(route_log)
    last_match(r"Complete detail routing", text, route_log)
    figures["drc"] = int(last_match(r"Number of violations = (\d+)", text, route_log))

    final_log = logs / "6_report.log"
    text = read(final_log)
    start = text.rfind("Cell type report")
    if start < 0:
        raise ReportError(f"no cell type report in {final_log}")
    rows = re.findall(r"^\s{2}(\S.*?)\s+(\d+)\s+([\d.]+)$", text[start:], re.MULTILINE)
    usage = {name: (int(count), float(area)) for name, count, area in rows}
    if "Total" not in usage:
        raise ReportError(f"no cell total in {final_log}")

    # Fill cells are left out, macros are counted
    fill = usage.get("Fill cell", (0, 0.0))
    figures["cells"] = usage["Total"][0] - fill[0]
    figures["area"] = usage["Total"][1] - fill[1]
    figures["macros"] = usage.get("Macro", (0, 0.0))[0]

    signoff = reports / "6_signoff.rpt"
    text = read(signoff)
    figures["nets"] = int(last_match(r"^signal nets\s+(\d+)", text, signoff))
    figures["unrouted"] = int(last_match(r"^unrouted nets\s+(\d+)", text, signoff))
    figures["die"] = float(last_match(r"^die\s+([\d.]+) x", text, signoff))
    figures["grid"] = [last_match(rf"^power grid {net} (\w+)$", text, signoff) for net in ("VDD", "VSS")]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            pattern = rf"^{check}\s+{corner}\s+(-?[\d.]+)$"
            figures[f"{check}_{corner}"] = float(last_match(pattern, text, signoff))
    return figures


def misses(figures):
    failed = []
    if figures["stale"]:
        failed.append("stale, RTL changed since the run: " + ", ".join(figures["stale"]))
    if figures["unrouted"]:
        failed.append(f"{figures['unrouted']} unrouted nets")
    if figures["grid"] != ["connected", "connected"]:
        failed.append("power grid not connected")
    if figures["drc"]:
        failed.append(f"{figures['drc']} router DRC violations")
    for key in ("setup_slow", "hold_slow", "setup_fast", "hold_fast"):
        if figures[key] < 0:
            failed.append(f"negative {key.replace('_', ' slack at ')} corner")
    return failed


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
COLUMNS = (
    ("Unit", lambda f: f"``{f['unit']}``"),
    ("Commit", lambda f: f"``{f['commit']}``"),
    ("RTL", lambda f: "stale" if f["stale"] else "current"),
    ("Size", lambda f: f["size"]),
    ("Cells", lambda f: f"{f['cells']:,}"),
    ("Macros", lambda f: str(f["macros"])),
    ("Die, um", lambda f: f"{f['die']:.0f}"),
    ("Area, mm2", lambda f: f"{f['area'] / 1e6:.3f}"),
    ("Nets routed", lambda f: f"{f['nets'] - f['unrouted']:,} of {f['nets']:,}"),
    ("DRC", lambda f: str(f["drc"])),
    ("Setup slow", lambda f: f"{f['setup_slow']:+.2f}"),
    ("Hold slow", lambda f: f"{f['hold_slow']:+.2f}"),
    ("Setup fast", lambda f: f"{f['setup_fast']:+.2f}"),
    ("Hold fast", lambda f: f"{f['hold_fast']:+.2f}"),
)


def table(rows):
    cells = [[title for title, _ in COLUMNS]]
    cells += [[cell(figures) for _, cell in COLUMNS] for figures in rows]
    widths = [max(len(row[i]) for row in cells) for i in range(len(COLUMNS))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule]
    for index, row in enumerate(cells):
        lines.append("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
        if index == 0:
            lines.append(rule)
    lines.append(rule)
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path)
    parser.add_argument("--release", default="HEAD", help="commit whose RTL the runs must match")
    parser.add_argument("runs", type=Path, nargs="+")
    args = parser.parse_args()

    rows = []
    failed = []
    for run in args.runs:
        try:
            figures = unit_figures(run)
            figures["stale"] = stale_files(figures["top"], figures["commit"], args.release)
        except (ReportError, ValueError) as error:
            failed.append(f"{run.name}: {error}")
            continue
        rows.append(figures)
        failed += [f"{run.name}: {miss}" for miss in misses(figures)]

    text = table(rows)
    sys.stdout.write(text)
    if args.out:
        args.out.write_text(text)
    for line in failed:
        print(f"FAIL {line}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
