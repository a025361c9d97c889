#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : layout figures per unit and coverage of the block
# ============================================================================
import argparse
import functools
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


@functools.lru_cache(maxsize=None)
def show(commit, path):
    return git("show", f"{commit}:{path}").stdout


@functools.lru_cache(maxsize=None)
def module_files(commit):
    listing = show(commit, FLIST)
    return {Path(name).stem: name for name in re.findall(r"^\s*(rtl/\S+\.v)\s*$", listing, re.MULTILINE)}


# ----------------------------------------------------------------------------
# RTL of a unit at a commit
# ----------------------------------------------------------------------------
def module_sources(top, commit, cut=()):
    """File of the top module, the modules it instantiates and the include files they read.

    A module cut out of the top counts with its own file and includes only, which give its ports.
    """
    files = module_files(commit)
    for name in (top, *cut):
        if name not in files:
            raise ReportError(f"no file of {name} in {FLIST} at {commit}")

    edges = {files[name] for name in cut}
    sources = {files[top]}
    pending = [files[top]]
    while pending:
        path = pending.pop()
        text = COMMENT.sub("", show(commit, path))
        found = {f"rtl/include/{name}" for name in re.findall(r'`include\s+"([^"]+)"', text)}
        if path not in edges:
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


def stale_files(top, run_commit, release, cut=()):
    if run_commit.endswith("-dirty"):
        return ["the run's work tree was dirty"]
    names = module_sources(top, release, cut)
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
CUT_LINE = re.compile(r"^own_logic: cut (\w+)/(\S+) \((\w+)\)$", re.MULTILINE)


def check_cut(run, figures):
    """The instances that own_logic.tcl cut out must be those of the modules in the top file."""
    log = run / "logs" / FLOW_PATH / "1_1_yosys_canonicalize.log"
    found = CUT_LINE.findall(read(log))
    if not found:
        raise ReportError(f"no cut instance in {log}")
    if any(top != figures["top"] for top, _, _ in found):
        raise ReportError(f"cut instances of another module than {figures['top']} in {log}")
    modules = {module for _, _, module in found}
    if modules != set(figures["cut"]):
        raise ReportError(f"cut modules in {log} differ from the top file: {', '.join(sorted(modules))}")


def unit_figures(run):
    logs = run / "logs" / FLOW_PATH
    reports = run / "reports" / FLOW_PATH
    figures = {"unit": run.name}

    if not run.is_dir():
        raise ReportError(f"no run folder {run}")

    # The commit is written once the flow has finished
    if not (run / "commit").is_file():
        raise ReportError(f"no commit file in {run}, the flow did not finish")
    figures["commit"] = read(run / "commit").strip()
    if not figures["commit"]:
        raise ReportError(f"empty commit file in {run}")

    # A sub-module layout may carry its own name, the flow prints the module and the modules cut
    # out of it (an own-logic layout)
    top_file = run / "top"
    figures["top"] = run.name
    figures["cut"] = []
    if top_file.is_file():
        lines = top_file.read_text().splitlines()
        words = lines[0].split() if lines else []
        if words[:1] != ["DESIGN_NAME:"] or len(words) != 2:
            raise ReportError(f"no module name in {top_file}")
        figures["top"] = words[1]
        for line in lines[1:]:
            if not line.startswith("SYNTH_BLACKBOXES:") or figures["cut"]:
                raise ReportError(f"unexpected line in {top_file}: {line}")
            figures["cut"] = line.split()[1:]
    if figures["cut"]:
        check_cut(run, figures)

    # The flow prints the top parameters as name and value pairs, none for a whole unit
    size_file = run / "size"
    text = read(size_file)
    if not text.startswith("VERILOG_TOP_PARAMS:"):
        raise ReportError(f"no parameter line in {size_file}")
    words = text.split(":", 1)[1].split()
    if len(words) % 2:
        raise ReportError(f"odd parameter list in {size_file}")
    figures["pairs"] = list(zip(words[0::2], words[1::2]))
    figures["size"] = ", ".join(f"{name}={value}" for name, value in figures["pairs"]) or "Whole"
    if figures["cut"]:
        if figures["pairs"]:
            raise ReportError(f"parameters given to the own logic of {figures['top']}")
        figures["size"] = "Own logic"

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
# Hierarchy of the block at a commit
# ----------------------------------------------------------------------------
TOP = "nvu_top"
LIBRARY = "rtl/lib/"
INSTANCE_HEAD = re.compile(r"^\s*(nvu_\w+)\s*(?:(#)\s*\(|(\w+)\s*\()", re.MULTILINE)
NAMED = re.compile(r"\.\s*(\w+)\s*\(")
PARAMETER = re.compile(r"\bparameter\b(?:\s+(?:integer|signed)|\s*\[[^\]]*\])*\s+(\w+)\s*=")
SIZED = re.compile(r"\d*\s*'[sS]?([bBoOdDhH])\s*([0-9a-fA-F_]+)")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def closing(text, start):
    """Index after the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ReportError(f"unbalanced parentheses after '{' '.join(text[start:start + 60].split())}'")


def expression_end(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}" and depth:
            depth -= 1
        elif text[index] in ",;)":
            return index
    return len(text)


def value(text):
    """A parameter value, as an integer where it is a literal."""
    text = " ".join(text.split())
    if re.fullmatch(r"\d[\d_]*", text):
        return int(text.replace("_", ""))
    sized = SIZED.fullmatch(text)
    if sized:
        return int(sized.group(2).replace("_", ""), BASES[sized.group(1).lower()])
    return text


def named(text):
    pairs = {}
    position = 0
    while match := NAMED.search(text, position):
        position = closing(text, match.end() - 1)
        pairs[match.group(1)] = value(text[match.end():position - 1])
    if text.strip() and not pairs:
        raise ReportError(f"parameters not given by name: {' '.join(text.split())}")
    return pairs


def instances(text):
    """Module, instance name and parameter overrides of every instance in a module."""
    found = []
    for match in INSTANCE_HEAD.finditer(text):
        module, name, given = match.group(1), match.group(3), {}
        if match.group(2):
            end = closing(text, match.end() - 1)
            given = named(text[match.end():end - 1])
            after = re.match(r"\s*(\w+)\s*\(", text[end:])
            if not after:
                raise ReportError(f"no instance name after the parameters of {module}")
            name = after.group(1)
        found.append((module, name, given))
    return found


class Design:
    """Modules of the IHP file list at a commit, with their parameters and instances."""

    def __init__(self, commit):
        self.commit = commit
        self.files = module_files(commit)
        self.parsed = {}

    def module(self, name):
        if name not in self.files:
            raise ReportError(f"no file of {name} in {FLIST} at {self.commit}")
        if name not in self.parsed:
            text = COMMENT.sub("", show(self.commit, self.files[name]))
            defaults = {}
            for match in PARAMETER.finditer(text):
                defaults[match.group(1)] = value(text[match.end():expression_end(text, match.end())])
            self.parsed[name] = (defaults, instances(text))
        return self.parsed[name]

    def library(self, name):
        return self.files.get(name, "").startswith(LIBRARY)

    def children(self, name):
        return [child for child in self.module(name)[1] if not self.library(child[0])]

    def parameters(self, name, given):
        defaults = self.module(name)[0]
        unknown = sorted(set(given) - set(defaults))
        if unknown:
            raise ReportError(f"{name} has no parameter {', '.join(unknown)}")
        return {**defaults, **given}

    def distinct(self):
        """Per module, the parameters in which its instances differ."""
        sets = {}
        reached = {TOP}
        pending = [TOP]
        while pending:
            for module, _, given in self.children(pending.pop()):
                sets.setdefault(module, []).append(self.parameters(module, given))
                if module not in reached:
                    reached.add(module)
                    pending.append(module)
        return {
            module: {name for name in found[0] if any(other[name] != found[0][name] for other in found[1:])}
            for module, found in sets.items()
        }


# ----------------------------------------------------------------------------
# Coverage of the block by the layouts
# ----------------------------------------------------------------------------
def pairs_text(params):
    return ", ".join(f"{name}={params[name]}" for name in sorted(params))


class Layout:
    def __init__(self, unit, top, given, params, cut):
        self.unit = unit
        self.top = top
        self.given = given
        self.params = params
        self.cut = cut


class Coverage:
    def __init__(self, design, rows):
        self.design = design
        self.distinct = design.distinct()
        self.layouts = []
        self.failures = []
        for figures in rows:
            given = {name: value(text) for name, text in figures["pairs"]}
            cut = set(figures["cut"])
            try:
                params = design.parameters(figures["top"], given)
                foreign = sorted(cut - {module for module, _, _ in design.children(figures["top"])})
                if foreign:
                    raise ReportError(f"{', '.join(foreign)} not instantiated in {figures['top']}")
            except ReportError as error:
                self.failures.append(f"{figures['unit']}: {error}")
                continue
            self.layouts.append(Layout(figures["unit"], figures["top"], given, params, cut))

    def label(self, path, module, params):
        keys = {name: params[name] for name in self.distinct.get(module, ())}
        if path == module and not keys:
            return module
        return f"{path} ({', '.join([module] + ([pairs_text(keys)] if keys else []))})"

    def cover(self, path, module, given):
        """How one instance is laid out, the runs that do it, the parts left out and the failures."""
        params = self.design.parameters(module, given)
        keys = self.distinct.get(module, set())
        label = self.label(path, module, params)

        # A layout of the module whose parameters match wherever its instances differ
        matching = [
            layout for layout in self.layouts
            if layout.top == module and all(layout.params[name] == params[name] for name in keys)
        ]
        full = [layout for layout in matching if not layout.cut]
        if full:
            whole = [layout for layout in full if set(layout.given) <= keys]
            if whole:
                return "Whole", [layout.unit for layout in whole], [], []
            reduced = {name: text for name, text in full[0].given.items() if name not in keys}
            return f"Reduced, {pairs_text(reduced)}", [layout.unit for layout in full], [], []

        # Otherwise by its sub-modules, and its own logic by a layout with them cut out. A child
        # that such a layout keeps is laid out with the own logic.
        own = [layout for layout in matching if layout.cut]
        children = self.design.children(module)
        if not children:
            return "None", [], [label], [f"{label} not laid out"]
        runs = [layout.unit for layout in own]
        missing = [] if own else [f"own logic of {label}"]
        failures = [] if own else [f"own logic of {label} not laid out"]
        for child, name, child_given in children:
            if any(child not in layout.cut for layout in own):
                continue
            _, child_runs, child_missing, child_failures = self.cover(f"{path}.{name}", child, child_given)
            runs += [run for run in child_runs if run not in runs]
            missing += [part for part in child_missing if part not in missing]
            failures += [line for line in child_failures if line not in failures]
        if not runs:
            return "None", [], [label], [f"{label} not laid out"]
        return "Sub-modules and own logic" if own else "Sub-modules", runs, missing, failures

    def units(self):
        """One row per unit of the top, and the failure lines."""
        if any(layout.top == TOP and not layout.cut for layout in self.layouts):
            how, runs, missing, failures = self.cover(TOP, TOP, {})
            return [(TOP, how, runs, missing)], failures
        if not self.design.children(TOP):
            raise ReportError(f"no unit instances in {TOP}")
        rows = []
        failures = []
        own = [layout for layout in self.layouts if layout.top == TOP]
        if own:
            rows.append((TOP, "Own logic", [layout.unit for layout in own], []))
        else:
            rows.append((TOP, "None", [], ["own logic"]))
            failures.append(f"own logic of {TOP} not laid out")
        for module, _, given in self.design.children(TOP):
            label = self.label(module, module, self.design.parameters(module, given))
            if label in (row[0] for row in rows):
                continue
            if any(module not in layout.cut for layout in own):
                rows.append((label, f"With the own logic of {TOP}", [layout.unit for layout in own], []))
                continue
            how, runs, missing, unit_failures = self.cover(module, module, given)
            rows.append((label, how, runs, [self.relative(part, module, label) for part in missing]))
            failures += unit_failures
        return rows, failures

    @staticmethod
    def relative(part, module, label):
        """A part left out, named from within its unit."""
        if part == label:
            return "all"
        if part == f"own logic of {label}":
            return "own logic"
        prefix = "own logic of " if part.startswith("own logic of ") else ""
        return prefix + part[len(prefix):].removeprefix(f"{module}.")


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


COVER_COLUMNS = (
    ("Unit", lambda row: f"``{row[0]}``"),
    ("Layout", lambda row: row[1]),
    ("Runs", lambda row: ", ".join(f"``{run}``" for run in row[2])),
    ("Not laid out", lambda row: ", ".join(row[3])),
)


def table(columns, rows):
    cells = [[title for title, _ in columns]]
    cells += [[cell(row) for _, cell in columns] for row in rows]
    widths = [max(len(row[i]) for row in cells) for i in range(len(columns))]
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
            figures["stale"] = stale_files(figures["top"], figures["commit"], args.release, figures["cut"])
        except (ReportError, ValueError) as error:
            failed.append(f"{run.name}: {error}")
            continue
        rows.append(figures)
        failed += [f"{run.name}: {miss}" for miss in misses(figures)]
    text = table(COLUMNS, rows)

    # Coverage of the block
    try:
        coverage = Coverage(Design(args.release), rows)
        units, missed = coverage.units()
        failed += coverage.failures + missed
        text += "\n" + table(COVER_COLUMNS, units)
    except (ReportError, ValueError) as error:
        failed.append(f"coverage: {error}")
        text += f"\nCoverage not checked: {error}\n"

    sys.stdout.write(text)
    if args.out:
        args.out.write_text(text)
    for line in failed:
        print(f"FAIL {line}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
