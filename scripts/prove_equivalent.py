#!/usr/bin/env python3
# Sequential equivalence of a mutant

import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_mutants  # noqa: E402

FILELIST = "rtl/full_default.f"
CLOCK = "clk"
RESET = "rst_n"
TIMEOUT = 3600
DEPTH = 40

# Modules proved inside the module around them although they have a clock and a reset,
# because only that module bounds their inputs. An analysis order is given at most the spares
# of its shape by wm_bira.
PROVE_INSIDE = {"wm_bira_order": "wm_bira"}


def rtl_sources(root):
    """Include folders and Verilog files of the Full file list."""
    includes, files = [], []
    with open(os.path.join(root, FILELIST)) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if line.startswith("+incdir+"):
                includes.append(os.path.join(root, line[len("+incdir+"):]))
            elif line:
                files.append(os.path.join(root, line))
    return includes, files


def module_of(path):
    with open(path) as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M)
    if not match:
        raise SystemExit(f"no module in {path}")
    return match.group(1)


def parent_of(module, files):
    """First module of the file list that instantiates the given one."""
    pattern = re.compile(r"^\s*" + module + r"\b", re.M)
    for path in files:
        with open(path) as handle:
            text = handle.read()
        if pattern.search(text):
            return module_of(path)
    raise SystemExit(f"no module instantiates {module}")


def has_clock_and_reset(module, files):
    for path in files:
        if os.path.basename(path) == module + ".v":
            with open(path) as handle:
                text = handle.read()
            return re.search(r"\b" + CLOCK + r"\b", text) and re.search(r"\b" + RESET + r"\b", text)
    return False


def yosys(script, log):
    result = subprocess.run(["yosys", "-q", "-l", log, "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        raise SystemExit(f"yosys failed, see {log}")


def read_design(includes, files, top, name):
    flags = " ".join(f"-I{folder}" for folder in includes)
    return (f"read_verilog -sv -defer {flags} {' '.join(files)}; hierarchy -top {top}; "
            f"prep -flatten -top {top}; rename {top} {name}; design -stash {name}; ")


def unreset_registers(path):
    """Registers of the original copy written without a reset branch."""
    with open(path) as handle:
        text = handle.read()
    names = set()
    for match in re.finditer(r"always @\(posedge [^)]*\)\s+(\\gold\.\S+)\s+<=", text):
        names.add(match.group(1)[len("\\gold."):])
    return sorted(names)


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the original module.")
    parser.add_argument("id", help="mutant id of dv/mutants/table.tsv")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--work", default="build/equivalence")
    parser.add_argument("--depth", type=int, default=DEPTH, help="induction depth in solver steps")
    parser.add_argument("--free", nargs="*", default=[], help="further registers allowed to differ")
    args = parser.parse_args()
    os.environ["TMPDIR"] = "/tmp"

    root = os.getcwd()
    rows = {row["id"]: row for row in run_mutants.parse_table(args.table)}
    if args.id not in rows:
        raise SystemExit(f"{args.id} is not in {args.table}")
    row = rows[args.id]
    work = os.path.abspath(os.path.join(args.work, args.id))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)

    # Apply the mutant to a copy of the RTL
    print(f"{args.id}: {row['file']}:{row['line']} {row['old']!r} -> {row['new']!r}", flush=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
    problem = run_mutants.apply_mutant(work, row)
    if problem:
        raise SystemExit(f"{args.id}: {problem}")
    top = module_of(os.path.join(root, row["file"]))
    includes, files = rtl_sources(root)
    gate_includes, gate_files = rtl_sources(work)

    # Prove a module without a clock inside the nearest module around it that has one
    while top in PROVE_INSIDE or not has_clock_and_reset(top, files):
        inner = top
        if top in PROVE_INSIDE:
            top = PROVE_INSIDE[top]
            print(f"{args.id}: {inner} takes its bounds from {top}, proving inside it", flush=True)
        else:
            top = parent_of(top, files)
            print(f"{args.id}: {inner} has no {CLOCK} and {RESET}, proving inside {top}", flush=True)

    # Miter of the original and the mutated module, every register exposed
    print(f"{args.id}: miter of {top}", flush=True)
    script = (read_design(includes, files, top, "gold") + "design -reset; "
              + read_design(gate_includes, gate_files, top, "gate") + "design -reset; "
              "design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; "
              "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter; hierarchy -top miter; "
              f"write_rtlil {work}/miter_full.il; write_verilog -noattr {work}/miter_full.v")
    yosys(script, os.path.join(work, "miter.log"))
    with open(os.path.join(work, "miter_full.v")) as handle:
        registers = re.findall(r"^  reg (\[[^\]]+\] )?\\gold\.(\S+) ;", handle.read(), re.M)
    exposed = " ".join(f"w:gold.{name} w:gate.{name}" for _, name in registers)
    script = (f"read_rtlil {work}/miter_full.il; expose {exposed}; "
              f"write_rtlil {work}/miter.il; write_verilog -noattr {work}/miter.v")
    yosys(script, os.path.join(work, "expose.log"))
    with open(os.path.join(work, "miter.v")) as handle:
        inputs = re.findall(r"^  input (\[[^\]]+\] )?(\S+) ?;", handle.read(), re.M)
    clock, reset = "in_" + CLOCK, "in_" + RESET
    if clock not in [name for _, name in inputs] or reset not in [name for _, name in inputs]:
        raise SystemExit(f"{top} has no {CLOCK} and {RESET} inputs")

    # The mutated register may differ, every other register must stay equal
    target = re.match(r"\s*(\w+)", row["new"]).group(1)
    free = {target, re.sub(r"_d$", "_q", target)} | set(args.free)
    unreset = set(unreset_registers(os.path.join(work, "miter_full.v")))
    print(f"{args.id}: {len(inputs)} inputs, {len(registers)} registers, "
          f"{len(unreset)} without reset, free: {' '.join(sorted(free))}", flush=True)

    lines = ["module check;", f"  reg {clock} = 1'b0;", f"  always @($global_clock) {clock} <= !{clock};"]
    lines += [f"  (* anyseq *) wire {width or ''}{name};" for width, name in inputs if name != clock]
    lines.append("  wire trigger;")
    connections = [f"      .{name}({name})" for _, name in inputs] + ["      .trigger(trigger)"]
    for index, (width, name) in enumerate(registers):
        lines.append(f"  wire {width or ''}gold_{index};")
        lines.append(f"  wire {width or ''}gate_{index};")
        connections.append(f"      .\\gold.{name} (gold_{index})")
        connections.append(f"      .\\gate.{name} (gate_{index})")
    lines.append("  miter u_miter (\n" + ",\n".join(connections) + "\n  );")
    lines.append("  reg started = 1'b0;")
    lines.append(f"  always @(posedge {clock}) started <= 1'b1;")
    lines.append("  always @* begin")
    lines.append("    if (!started) begin")
    lines.append(f"      assume (!{reset});")
    # Start both copies in one state, so that registers and latches without a reset agree.
    # The mutated register is left out, because a mutated reset value differs while the
    # reset is held and the assumption would then be unsatisfiable.
    lines += [f"      assume (gold_{index} == gate_{index});"
              for index, (_, name) in enumerate(registers) if name not in free]
    lines.append("    end else begin")
    lines.append("      assert (!trigger);")
    lines += [f"      assert (gold_{index} == gate_{index});"
              for index, (_, name) in enumerate(registers) if name not in free]
    lines.append("    end")
    lines.append("  end")
    lines.append("endmodule")
    with open(os.path.join(work, "check.sv"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(work, "equivalence.sby"), "w") as handle:
        handle.write(f"[options]\nmode prove\nmulticlock on\ndepth {args.depth}\n\n"
                     "[engines]\nsmtbmc bitwuzla\n\n"
                     "[script]\nread_rtlil miter.il\nread -formal check.sv\nprep -top check\n\n"
                     "[files]\nmiter.il\ncheck.sv\n")

    # Prove by k-induction
    print(f"{args.id}: k-induction of depth {args.depth}, log in {os.path.relpath(work, root)}/sby.log",
          flush=True)
    with open(os.path.join(work, "sby.log"), "w") as log_handle:
        try:
            code = subprocess.run(["sby", "-f", "equivalence.sby"], cwd=work, stdout=log_handle,
                                  stderr=subprocess.STDOUT, timeout=TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            print(f"FAIL: {args.id} not proved within {TIMEOUT} s")
            return 1
    with open(os.path.join(work, "sby.log")) as handle:
        status = [line.strip() for line in handle if "DONE" in line]
    if code == 0 and status and "PASS" in status[-1]:
        print(f"PASS: {args.id} is equivalent to the original {top} from reset")
        return 0
    print(f"FAIL: {args.id} not proved equivalent to the original {top}: "
          f"{status[-1] if status else 'no result'}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
