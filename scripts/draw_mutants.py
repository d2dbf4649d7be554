#!/usr/bin/env python3
# Mutant draw

import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402

UNITS = ("access", "core", "bist", "collar", "repair")
SEED = "wisent-mbist mutants"

SKIP_START = re.compile(
    r"^(input|output|inout|wire|reg|integer|genvar|localparam|parameter|module|endmodule|function|"
    r"endfunction|task|endtask|generate|endgenerate|endcase|always|initial|for|`)\b"
)
BLOCK_ONLY = re.compile(r"^(begin|end|else|end\s+else|default\s*:)(\s+begin)?(\s*:\s*\w+)?$")
INSTANCE_LINE = re.compile(r"^(\.\w+\s*\(|\)\s*\w+\s*\(|\w+\s*#\s*\(|\w+\s+\w+\s*\(|\);?$|\)\s*$)")
RESET_IF = re.compile(r"\bif\s*\(\s*[!~]\s*\w*(rst|reset)\w*\s*\)")
STATE_NAME = re.compile(r"state", re.IGNORECASE)
CASE_LABEL = re.compile(r"^[\w'{}, ]+\s*:(?!:)")
SIZED = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b")
DECIMAL = re.compile(r"(?<![\w'.\[:])(\d+)(?![\w'.])")
SIMPLE_TERM = r"~?[A-Za-z_]\w*(?:\[[^\[\]]*\])?"


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


# Operators
def invert_condition(code, context):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(code, open_index)
    if close_index < 0:
        return None
    condition = code[open_index + 1:close_index]
    negated = re.fullmatch(r"\s*!\s*(" + SIMPLE_TERM + r")\s*", condition)
    inverted = negated.group(1) if negated else f"!({condition})"
    return code[:open_index + 1] + inverted + code[close_index:]


def swap_equality(code, context):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    swapped = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + swapped + code[match.end():]


def swap_ternary(code, context):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*;$", code)
    if not match:
        return None
    first, second = match.group(1), match.group(2)
    if first == second:
        return None
    return code[:match.start()] + f"? {second} : {first};"


def and_to_or(code, context):
    match = re.search(r"(?<=[\w)\]}]) (&&|&) (?=[\w(~!{])", code)
    if not match:
        return None
    replacement = "||" if match.group(1) == "&&" else "|"
    return code[:match.start(1)] + replacement + code[match.end(1):]


def drop_or_term(code, context):
    matches = list(re.finditer(r"\s*\|\|?\s*" + SIMPLE_TERM + r"(?=\s*[;)|])", code))
    if not matches:
        return None
    last = matches[-1]
    return code[:last.start()] + code[last.end():]


def plus_to_minus(code, context):
    match = re.search(r"(?<=[\w)\]]) \+ (?=[\w(])", code)
    if not match:
        return None
    return code[:match.start()] + " - " + code[match.end():]


def reset_value(code, context):
    if not context["in_reset"]:
        return None
    match = re.search(r"<=\s*(.+);$", code)
    if not match:
        return None
    value = match.group(1)
    if "1'b0" in value:
        changed = value.replace("1'b0", "1'b1", 1)
    elif "1'b1" in value:
        changed = value.replace("1'b1", "1'b0", 1)
    else:
        changed = other_state(value, context)
        if changed is None:
            return None
    return code[:match.start(1)] + changed + code[match.end(1):]


def other_state(value, context):
    """The next localparam of the same prefix, for a named state or code."""
    if not re.fullmatch(r"[A-Z][A-Z0-9_]*", value) or value not in context["localparams"]:
        return None
    prefix = value.split("_")[0]
    siblings = [name for name in context["localparams"] if name.split("_")[0] == prefix]
    if len(siblings) < 2:
        return None
    return siblings[(siblings.index(value) + 1) % len(siblings)]


def constant_off_by_one(code, context):
    match = SIZED.search(code)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        radix = {"b": 2, "d": 10, "h": 16}[base]
        try:
            value = (int(digits, radix) + 1) % (1 << width)
        except ValueError:
            return None
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
    outside_brackets = re.sub(r"\[[^\]]*\]", lambda m: " " * len(m.group(0)), code)
    match = DECIMAL.search(outside_brackets)
    if match:
        return code[:match.start()] + str(int(match.group(1)) + 1) + code[match.end():]
    match = re.search(r"(<=|==|!=|=)\s*([A-Z][A-Z0-9_]*)\b", code)
    if match:
        changed = other_state(match.group(2), context)
        if changed is not None:
            return code[:match.start(2)] + changed + code[match.end(2):]
    return None


def invert_operand(code, context):
    match = re.match(r"^(assign\s+[^=]+=|[\w.\[\]: ]+<=|[\w.\[\]: ]+=)\s*(.+);$", code)
    if not match or "?" in match.group(2):
        return None
    return f"{match.group(1)} ~({match.group(2)});"


OPERATORS = (
    ("invert_condition", invert_condition),
    ("swap_equality", swap_equality),
    ("swap_ternary", swap_ternary),
    ("reset_value", reset_value),
    ("and_to_or", and_to_or),
    ("drop_or_term", drop_or_term),
    ("plus_to_minus", plus_to_minus),
    ("constant_off_by_one", constant_off_by_one),
    ("invert_operand", invert_operand),
)


def candidates(unit):
    """Yields (file, line number, code, class, context) for each line worth mutating."""
    for path in sorted(glob.glob(f"rtl/{unit}/*.v")):
        with open(path) as handle:
            lines = handle.read().split("\n")
        localparams = re.findall(r"\blocalparam\s+(?:\[[^\]]*\]\s*)?([A-Z][A-Z0-9_]*)", "\n".join(lines))
        in_block_comment = False
        in_always = False
        in_reset = False
        depth = 0
        for number, raw in enumerate(lines, 1):
            text = raw
            if in_block_comment:
                if "*/" not in text:
                    continue
                text = text.split("*/", 1)[1]
                in_block_comment = False
            if "/*" in text:
                if "*/" not in text.split("/*", 1)[1]:
                    in_block_comment = True
                text = re.sub(r"/\*.*?(\*/|$)", "", text)
            code = strip_comment(text).strip()
            if not code:
                continue

            # Track the always block and its reset branch
            if re.match(r"^always\b", code):
                in_always, in_reset, depth = True, False, 0
            opens = len(re.findall(r"\bbegin\b", code))
            closes = len(re.findall(r"\bend\b", code))
            if in_always and RESET_IF.search(code):
                in_reset = True
            elif in_reset and re.search(r"\belse\b", code):
                in_reset = False
            depth += opens - closes
            leaving = in_always and depth <= 0 and (closes > 0 or (opens == 0 and code.endswith(";")))
            context = {"in_reset": in_reset and not RESET_IF.search(code), "localparams": localparams}

            # Reset branches are left alone, their values are mutated instead
            skip = SKIP_START.match(code) or BLOCK_ONLY.match(code) or INSTANCE_LINE.match(code)
            if "\t" in raw or skip or RESET_IF.search(code):
                if leaving:
                    in_always = in_reset = False
                continue
            control = in_always and (
                re.search(r"\b(if|case[xz]?)\b", code) or CASE_LABEL.match(code) or context["in_reset"]
            )
            if STATE_NAME.search(code):
                control = True
            yield path, number, code, "control" if control else "datapath", context
            if leaving:
                in_always = in_reset = False


def lines_of_commits(commits):
    """The (file, line) pairs of the working tree that git blame gives to one of the commits."""
    wanted = {
        subprocess.run(["git", "rev-parse", "--verify", f"{commit}^{{commit}}"], check=True, capture_output=True,
                       text=True).stdout.strip()
        for commit in commits
    }
    files = subprocess.run(["git", "ls-files", "rtl"], check=True, capture_output=True, text=True).stdout.split()
    lines = set()
    for path in files:
        if not path.endswith(".v"):
            continue
        blame = subprocess.run(["git", "blame", "--porcelain", path], check=True, capture_output=True,
                               text=True).stdout
        for match in re.finditer(r"^([0-9a-f]{40}) \d+ (\d+)", blame, re.MULTILINE):
            if match.group(1) in wanted:
                lines.add((path, int(match.group(2))))
    return lines


def random_source(path):
    """Writes a fixed stream of bytes for shuf, the same on every machine."""
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        zeros = subprocess.run(["head", "-c", "1048576", "/dev/zero"], check=True, capture_output=True).stdout
        stream = subprocess.run(
            ["openssl", "enc", "-aes-256-ctr", "-md", "sha256", "-nosalt", "-pass", f"pass:{SEED}"],
            input=zeros, check=True, capture_output=True,
        ).stdout
        if len(stream) != len(zeros):
            raise RuntimeError("openssl gave a short random stream")
        handle.write(stream)


def main():
    parser = argparse.ArgumentParser(description="Add mutant rows for one unit to the table.")
    parser.add_argument("unit", choices=UNITS)
    parser.add_argument("count", type=int)
    parser.add_argument("--class", dest="only", choices=run_mutants.CLASSES,
                        help="draw lines of this class only, instead of half control and half datapath")
    parser.add_argument("--commits", nargs="+", metavar="REV",
                        help="draw only lines that git blame gives to these commits")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    args = parser.parse_args()

    rows = run_mutants.parse_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"m\d+", row["id"])]
    next_id = max(numbers, default=0) + 1

    # Shuffle the candidate lines
    pool = {}
    allowed = lines_of_commits(args.commits) if args.commits else None
    for path, number, code, kind, context in candidates(args.unit):
        if allowed is not None and (path, number) not in allowed:
            continue
        if (path, number) not in taken:
            pool[f"{path}:{number}"] = (path, number, code, kind, context)
    if not pool:
        print(f"draw: no candidate lines in rtl/{args.unit}{' from those commits' if args.commits else ''}")
        return 1
    source = os.path.join("build", "mutants", "random_source")
    random_source(source)
    order = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(sorted(pool)) + "\n",
        check=True, capture_output=True, text=True,
    ).stdout.split()
    print(f"draw: {len(pool)} candidate lines in rtl/{args.unit}", flush=True)

    # Take half control and half datapath lines, or one class only
    if args.only:
        quota = {kind: args.count if kind == args.only else 0 for kind in run_mutants.CLASSES}
    else:
        quota = {"control": (args.count + 1) // 2, "datapath": args.count // 2}
    chosen = []
    spare = []
    for key in order:
        path, number, code, kind, context = pool[key]
        applicable = [(name, function(code, context)) for name, function in OPERATORS]
        applicable = [(name, new) for name, new in applicable if new is not None and new != code]
        if not applicable:
            continue
        # Inverting the whole right-hand side is the fallback when nothing else applies
        if len(applicable) > 1:
            applicable = [item for item in applicable if item[0] != "invert_operand"]
        name, new = applicable[number % len(applicable)]
        entry = (path, number, code, new, name, kind)
        if quota[kind] > 0:
            quota[kind] -= 1
            chosen.append(entry)
        else:
            spare.append(entry)
        if len(chosen) == args.count:
            break
    short = args.count - len(chosen)
    if short and args.only:
        print(f"draw: only {len(chosen)} {args.only} lines left in rtl/{args.unit}")
    elif short:
        print(f"draw: only {len(chosen)} lines of the wanted class, filling {short} from the other")
        chosen.extend(spare[:short])

    # Append the rows
    with open(args.table, "a") as handle:
        for path, number, code, new, name, kind in chosen:
            mutant_id = f"m{next_id:03d}"
            next_id += 1
            handle.write("\t".join([mutant_id, args.unit, path, str(number), code, new, name, kind, "-"]) + "\n")
            print(f"draw: {mutant_id} {kind:<8} {name:<20} {path}:{number}", flush=True)
    print(f"draw: added {len(chosen)} rows to {args.table}")
    return 0 if len(chosen) == args.count else 1


if __name__ == "__main__":
    sys.exit(main())
