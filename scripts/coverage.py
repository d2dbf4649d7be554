#!/usr/bin/env python3
# Coverage list and report

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TARGET = 90.0
BRANCH_COMMENTS = ("if", "else", "elsif", "case")
WAIVER_KINDS = ("line", "bin", "unit")
QUOTED = r'"((?:[^"\\]|\\.)*)"'
LINE_WAIVER = re.compile(rf"^line\s+(\S+)\s+{QUOTED}(?:\s+in\s+{QUOTED})?\s+(\S.*)$")
TIMEOUT_FACTOR = 2
# ROM work, reported on its own: the R32 collar whole, and in the cluster, the core and the
# controller the generate blocks of R32 and ROM and every line that names a ROM signal or
# constant, with the block such a line opens
ROM_UNITS = ("rtl/collar/wm_collar_r32.v",)
ROM_PARTS = ("rtl/core/wm_cluster.v", "rtl/core/wm_mbist_core.v", "rtl/bist/*.v")
ROM_BLOCK = re.compile(r"\bbegin\s*:\s*g_\w*(r32|rom)\w*", re.IGNORECASE)
ROM_MARKER = re.compile(r"\b(IS_ROM|SHAPE_R32|R32_\w+|\w*r32\w*|ALGO_ROM_READ|ROM_BASE_ROM_READ|CMD_SIGCHECK|"
                        r"ENG_CHECK|eng_in_check|eng_check\w*|lag_check\w*|E_UP_R0|E_DOWN_R0_LAST|\w*SIGNATURES?)\b")
BINARY = re.compile(r"(?<![\w/])(?:\./)?build/((?:sim|simlean|unit)_[A-Za-z0-9_]+)/Vtb(?=$|[\s;&|)])")
BUILD_DIR = re.compile(r"(?<![\w/])build/((?:sim|simlean|unit)_[A-Za-z0-9_]+)(?=$|[\s;&|)])")


class ReportError(Exception):
    pass


def write_list(args):
    """Rewrite the test list to run the coverage builds, each test into its own data file."""
    tests = run_tests.parse_list(args.list)
    known = run_tests.parse_known(args.known, tests)
    data_dir = os.path.join(args.dir, "data")
    os.makedirs(data_dir, exist_ok=True)
    kept = []
    for test in tests:
        if not test.binaries:
            print(f"coverage: {test.name} runs no simulation, left out")
            continue
        def swap(match):
            build = match.group(1)
            data = os.path.join(data_dir, f"{test.name}.{build}.dat")
            return f"{args.dir}/{build}/Vtb +verilator+coverage+file+{data}"
        command = BINARY.sub(swap, test.command)
        # Output folders next to a binary move with it
        command = BUILD_DIR.sub(lambda match: f"{args.dir}/{match.group(1)}", command)
        kept.append(f"{test.name} {test.kind} timeout={test.timeout * TIMEOUT_FACTOR} {command}")
    with open(os.path.join(args.dir, "list.txt"), "w") as handle:
        handle.write("\n".join(kept) + "\n")
    kept_names = {line.split()[0] for line in kept}
    with open(os.path.join(args.dir, "known_failing.txt"), "w") as handle:
        for name, reason in known.items():
            if name in kept_names:
                handle.write(f"{name}\t{reason}\n")
    print(f"coverage: {len(kept)} of {len(tests)} tests listed in {args.dir}/list.txt")
    return 0


def parse_point(key):
    fields = {}
    for part in key.split("\x01"):
        if not part:
            continue
        if "\x02" not in part:
            raise ReportError(f"coverage key field without a value: {part!r}")
        name, value = part.split("\x02", 1)
        fields[name] = value
    return fields


def read_data(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="strict") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = pattern.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse: {line[:80]!r}")
            fields = parse_point(match.group(1))
            for name in ("page",):
                if name not in fields:
                    raise ReportError(f"{path}:{number}: point without {name}")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def line_list(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def unquote(text):
    return re.sub(r"\\(.)", r"\1", text)


def squeeze(text):
    return " ".join(text.split())


def indent(raw):
    expanded = raw.expandtabs(8)
    return len(expanded) - len(expanded.lstrip())


def read_waivers(path):
    """Waivers as read, each a dict with its kind, point, reason and line of the waiver file."""
    if not os.path.exists(path):
        raise ReportError(f"{path}: missing")
    waivers = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            kind = line.split(None, 1)[0]
            if kind == "line":
                match = LINE_WAIVER.match(line)
                if not match:
                    raise ReportError(f"{path}:{number}: expected 'line FILE \"TEXT\" [in \"ANCHOR\"] "
                                      f"reason', got: {line}")
                anchor = unquote(match.group(3)) if match.group(3) is not None else None
                waivers.append({"kind": kind, "file": match.group(1), "text": unquote(match.group(2)),
                                "anchor": anchor, "reason": match.group(4), "number": number})
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or kind not in WAIVER_KINDS:
                raise ReportError(f"{path}:{number}: expected 'line|bin|unit POINT reason', got: {line}")
            waivers.append({"kind": kind, "key": parts[1], "reason": parts[2], "number": number})
    return waivers


def find_line(path, text, anchor):
    """Number of the one line of path that reads text, inside the block the anchor line opens."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    first, last = 1, len(lines)
    if anchor is not None:
        starts = [n for n, raw in enumerate(lines, 1) if squeeze(raw) == squeeze(anchor)]
        if len(starts) != 1:
            raise ReportError(f"anchor \"{anchor}\" matches {len(starts)} lines of {path}, not one")
        first = last = starts[0]

        # Take every following line indented deeper than the anchor
        for n in range(first + 1, len(lines) + 1):
            raw = lines[n - 1]
            if raw.strip() and indent(raw) <= indent(lines[first - 1]):
                break
            last = n
    hits = [n for n in range(first, last + 1) if squeeze(lines[n - 1]) == squeeze(text)]
    if len(hits) != 1:
        where = f"the block of \"{anchor}\" in {path}" if anchor is not None else path
        found = f" (lines {', '.join(str(n) for n in hits)})" if hits else ""
        raise ReportError(f"\"{text}\" matches {len(hits)} lines of {where}{found}, not one")
    return hits[0]


def resolve_waivers(waivers):
    """Waivers by kind and point, and a problem for each that names no single point or repeats one."""
    resolved = {kind: {} for kind in WAIVER_KINDS}
    problems = []
    for waiver in waivers:
        kind = waiver["kind"]
        try:
            if kind == "line":
                path = waiver["file"]
                if not path.startswith("rtl/") or not os.path.isfile(path):
                    raise ReportError(f"{path}: no such RTL file")
                key = f"{path}:{find_line(path, waiver['text'], waiver['anchor'])}"
            elif kind == "unit":
                key = waiver["key"]
                if not key.startswith("rtl/") or not key.endswith(".v") or not os.path.isfile(key):
                    raise ReportError(f"{key}: no such RTL unit")
            else:
                key = waiver["key"]
        except (ReportError, OSError, UnicodeDecodeError) as error:
            problems.append(f"{waiver['number']}: {kind} waiver names no single point: {error}")
            continue
        if key in resolved[kind]:
            problems.append(f"{waiver['number']}: {kind} {key} is waived already on line "
                            f"{resolved[kind][key][1]}")
            continue
        resolved[kind][key] = (waiver["reason"], waiver["number"])
    return resolved, problems


def check_waivers(args):
    """Resolve every waiver against the sources, without coverage data."""
    waivers = read_waivers(args.waivers)
    print(f"coverage: resolving {len(waivers)} waivers of {args.waivers}")
    resolved, problems = resolve_waivers(waivers)
    if args.verbose:
        for kind in WAIVER_KINDS:
            for key, (_, number) in resolved[kind].items():
                print(f"coverage: {args.waivers}:{number}: {kind} {key}")
    for problem in problems:
        print(f"coverage: {args.waivers}:{problem}")
    counts = ", ".join(f"{len(resolved[kind])} {kind}" for kind in WAIVER_KINDS)
    if problems:
        print(f"coverage: waivers FAILED, {len(problems)} problems in {len(waivers)} waivers, "
              f"{counts} resolved")
        return 1
    print(f"coverage: waivers resolved, {counts}")
    return 0


def collect(points):
    """Source lines, branch and toggle points per RTL file, and covergroup bins, counts summed."""
    code = {}
    bins = {}
    toggles = {}
    for fields, count in points:
        page = fields["page"]
        if page.startswith("v_covergroup/"):
            if "h" not in fields:
                raise ReportError(f"covergroup point of {page} without a name")
            name = fields["h"]
            bins[name] = bins.get(name, 0) + count
            continue
        if page.startswith("v_toggle/"):
            source = fields.get("f", "")
            if source.startswith("rtl/"):
                if "l" not in fields or "o" not in fields:
                    raise ReportError(f"toggle point of {source} without l or o")
                where = (int(fields["l"]), fields["o"])
                per_file = toggles.setdefault(source, {})
                per_file[where] = per_file.get(where, 0) + count
            continue
        if not (page.startswith("v_line/") or page.startswith("v_branch/")):
            continue
        source = fields.get("f", "")
        if not source.startswith("rtl/"):
            continue
        for name in ("l", "n", "o"):
            if name not in fields:
                raise ReportError(f"line point of {source} without {name}")
        unit = code.setdefault(source, {"branches": {}, "lines": {}})
        comment = fields["o"]
        if fields.get("t") == "branch" or comment in BRANCH_COMMENTS:
            where = (int(fields["l"]), int(fields["n"]), comment)
            unit["branches"][where] = unit["branches"].get(where, 0) + count
        # A line counts as covered only when every point that lists it was hit
        point = (int(fields["l"]), int(fields["n"]), comment)
        for number in line_list(fields.get("S", fields["l"])):
            unit["lines"].setdefault(number, {})
            unit["lines"][number][point] = unit["lines"][number].get(point, 0) + count
    return code, bins, toggles


def rom_lines(path):
    """Line numbers of the ROM work in one RTL file, or None for the whole file."""
    if path in ROM_UNITS:
        return None
    with open(path) as handle:
        text = handle.read().split("\n")
    chosen = set()
    depth = 0
    for number, raw in enumerate(text, 1):
        code = raw.split("//", 1)[0]
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        # Take a marked line, and every line up to the end that closes a block it opens
        if depth == 0 and (ROM_BLOCK.search(code) or (ROM_MARKER.search(code) and not
                                                       re.match(r"\s*localparam\b", code))):
            chosen.add(number)
            depth = max(0, opens - closes)
            continue
        if depth > 0:
            chosen.add(number)
            depth += opens - closes
            if depth <= 0:
                depth = 0
    return chosen


def rom_report(code, toggles):
    """Lines, branches and toggles of the ROM work against the target, for the record only."""
    paths = list(ROM_UNITS)
    for pattern in ROM_PARTS:
        paths.extend(sorted(glob.glob(pattern)))
    print(f"\n{'ROM work':44} {'lines':>16} {'branches':>16} {'toggles':>18}")
    if not toggles:
        print("coverage: no toggle points in the data, the builds ran without --coverage-toggle")
    for path in paths:
        if not os.path.isfile(path):
            print(f"{path:44} missing")
            continue
        chosen = rom_lines(path)
        if chosen is not None and not chosen:
            continue
        label = path if chosen is None else f"{path} (ROM lines)"
        unit = code.get(path, {"branches": {}, "lines": {}})
        lines = {n: hits for n, hits in unit["lines"].items() if chosen is None or n in chosen}
        branches = {w: c for w, c in unit["branches"].items() if chosen is None or w[0] in chosen}
        marks = {w: c for w, c in toggles.get(path, {}).items() if chosen is None or w[0] in chosen}
        figures = []
        below = []
        for kind, total, hit in (("lines", len(lines), sum(1 for h in lines.values() if all(h.values()))),
                                 ("branches", len(branches), sum(1 for c in branches.values() if c)),
                                 ("toggles", len(marks), sum(1 for c in marks.values() if c))):
            if total:
                figures.append(f"{hit}/{total} {percent(hit, total):5.1f}%")
                if percent(hit, total) < TARGET:
                    below.append(kind)
            else:
                figures.append("-")
        if below:
            note = f"below {TARGET:.0f}%: {', '.join(below)}"
        else:
            note = "at target" if any(figure != "-" for figure in figures) else "no points"
        print(f"{label:44} {figures[0]:>16} {figures[1]:>16} {figures[2]:>18}  {note}")
        for n in sorted(n for n, h in lines.items() if not all(h.values())):
            print(f"    line not covered: {path}:{n}")
        for n, column, comment in sorted(w for w, c in branches.items() if not c):
            print(f"    branch not covered: {path}:{n}:{column} {comment}")
        missed = sorted(w for w, c in marks.items() if not c)
        if missed:
            print(f"    toggles not covered: {len(missed)}, first: "
                  + " ".join(f"{name}@{n}" for n, name in missed[:8]))


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(args):
    data_files = sorted(glob.glob(os.path.join(args.dir, "data", "*.dat")))
    if not data_files:
        raise ReportError(f"{args.dir}/data: no coverage data files")
    merged = os.path.join(args.dir, "coverage.dat")
    print(f"coverage: merging {len(data_files)} data files into {merged}")
    result = subprocess.run(["verilator_coverage", "--write", merged, *data_files])
    if result.returncode != 0:
        raise ReportError("verilator_coverage could not merge the data files")

    points = read_data(merged)
    waivers, problems = resolve_waivers(read_waivers(args.waivers))
    code, bins, toggles = collect(points)
    used = set()
    failures = len(problems)
    for problem in problems:
        print(f"coverage: {args.waivers}:{problem}")

    # Add the units that have no point at all
    for path in sorted(glob.glob("rtl/**/*.v", recursive=True)):
        code.setdefault(path, {"branches": {}, "lines": {}})

    uncovered_path = os.path.join(args.dir, "uncovered.txt")
    uncovered_out = open(uncovered_path, "w")
    # Include files hold functions of the build parameters, reported but not judged
    headers = sorted(source for source in code if not source.endswith(".v"))
    print(f"{'unit':44} {'lines':>16} {'branches':>16}  result")
    for source in sorted(code):
        if source in headers:
            continue
        unit = code[source]
        lines_total = len(unit["lines"])
        lines_hit = sum(1 for hits in unit["lines"].values() if all(hits.values()))
        branch_total = len(unit["branches"])
        branch_hit = sum(1 for count in unit["branches"].values() if count)
        missed_lines = sorted(n for n, hits in unit["lines"].items() if not all(hits.values()))
        missed_branches = sorted(w for w, count in unit["branches"].items() if not count)
        for number in missed_lines:
            uncovered_out.write(f"line {source}:{number}\n")
        for number, column, comment in missed_branches:
            uncovered_out.write(f"branch {source}:{number}:{column} {comment}\n")

        if lines_total == 0:
            key = source
            if key in waivers["unit"]:
                used.add(("unit", key))
                status = "waived, no points: " + waivers["unit"][key][0]
            else:
                status = "FAIL, no coverage points"
                failures += 1
            print(f"{source:44} {'-':>16} {'-':>16}  {status}")
            continue

        line_pct = percent(lines_hit, lines_total)
        branch_pct = percent(branch_hit, branch_total) if branch_total else 100.0
        open_lines = set(missed_lines) | {number for number, _, _ in missed_branches}
        unwaived = []
        for number in sorted(open_lines):
            key = f"{source}:{number}"
            if key in waivers["line"]:
                used.add(("line", key))
            else:
                unwaived.append(number)
        if line_pct >= TARGET and branch_pct >= TARGET:
            status = "ok"
        elif not unwaived:
            status = "ok, every miss waived"
        else:
            status = f"FAIL, {len(unwaived)} lines not covered or waived"
            failures += 1
        line_text = f"{lines_hit}/{lines_total} {line_pct:5.1f}%"
        branch_text = f"{branch_hit}/{branch_total} {branch_pct:5.1f}%" if branch_total else "-"
        print(f"{source:44} {line_text:>16} {branch_text:>16}  {status}")
        if status.startswith("FAIL") and args.verbose:
            print(f"    not covered: {' '.join(str(n) for n in unwaived)}")
    for source in headers:
        unit = code[source]
        lines_hit = sum(1 for hits in unit["lines"].values() if all(hits.values()))
        branch_hit = sum(1 for count in unit["branches"].values() if count)
        line_text = f"{lines_hit}/{len(unit['lines'])}"
        branch_text = f"{branch_hit}/{len(unit['branches'])}"
        print(f"{source:44} {line_text:>16} {branch_text:>16}  not judged")
    uncovered_out.close()
    rom_report(code, toggles)

    # Covergroup bins
    if not bins:
        raise ReportError("no covergroup bins in the data")
    groups = {}
    for name, count in bins.items():
        group = name.split(".", 2)[:2]
        groups.setdefault(".".join(group), []).append((name, count))
    print(f"\n{'covergroup point':44} {'bins':>16}")
    empty = []
    for group in sorted(groups):
        entries = groups[group]
        hit = sum(1 for _, count in entries if count)
        print(f"{group:44} {hit:>7}/{len(entries):<4} {percent(hit, len(entries)):5.1f}%")
        empty.extend(name for name, count in sorted(entries) if not count)
    for name in empty:
        if name in waivers["bin"]:
            used.add(("bin", name))
            print(f"    empty, waived: {name} ({waivers['bin'][name][0]})")
        else:
            print(f"    EMPTY: {name}")
            failures += 1

    # Waivers must name something that exists
    known_lines = {f"{source}:{number}" for source, unit in code.items() for number in unit["lines"]}
    for kind in WAIVER_KINDS:
        for key, (_, number) in waivers[kind].items():
            exists = ((kind == "line" and key in known_lines) or (kind == "bin" and key in bins)
                      or (kind == "unit" and key in code))
            if not exists:
                print(f"coverage: {args.waivers}:{number}: {kind} {key} names no coverage point")
                failures += 1
            elif (kind, key) not in used:
                print(f"coverage: {args.waivers}:{number}: {kind} {key} is covered, its waiver can go")

    print(f"coverage: uncovered points listed in {uncovered_path}")
    if failures:
        print(f"coverage: FAILED, {failures} units, bins or waivers below target")
        return 1
    print("coverage: passed")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Coverage over the test list.")
    parser.add_argument("action", choices=("list", "report", "check-waivers"))
    parser.add_argument("--dir", default="build/cov")
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--known", default="dv/tests/known_failing.txt")
    parser.add_argument("--waivers", default="dv/coverage/waivers.txt")
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()
    try:
        actions = {"list": write_list, "report": report, "check-waivers": check_waivers}
        return actions[args.action](args)
    except (ReportError, run_tests.ListError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
