#!/usr/bin/env python3
"""Prove a mutant equal to the original module from reset on.

Both copies go into one miter with shared inputs, reset is held in the first
cycle, and the property engine must show that no output ever differs. RAM
wrappers are replaced by the stand-ins in dv/mutants/cut, which compare the
RAM accesses and share the read data. Undefined constants become zero in
both copies alike.
"""

import argparse
import os
import re
import subprocess
import sys

CUT_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cut")
CUT_WRAPPERS = ("eb_ram_1p.v", "eb_ram_1r1w.v")


def module_patterns(module):
    return f"{module} $paramod*\\{module} $paramod*\\{module}\\*"


def defined_modules(folder, files):
    names = []
    for path in files:
        with open(os.path.join(folder, path)) as source:
            names += re.findall(r"^\s*module\s+(\w+)", source.read(), re.M)
    return names


def side_script(name, folder, files, top, require=None, keep=None, zero_init=False, params=()):
    kept = [f for f in files if os.path.basename(f) not in CUT_WRAPPERS and not f.startswith("models/")]
    lines = [f"read_verilog -I{folder} " + " ".join(os.path.join(folder, f) for f in kept)]
    lines.append("read_verilog " + " ".join(os.path.join(CUT_DIR, f) for f in CUT_WRAPPERS))
    lines.append("read_verilog -lib " + os.path.join(CUT_DIR, "eb_ram_cut.v"))
    lines += [
        f"hierarchy -top {top}" + "".join(f" -chparam {p.split('=')[0]} {p.split('=')[1]}" for p in params),
    ]
    # A top above the mutated module proves nothing unless it holds that module.
    if require and require != top:
        lines.append(f"select -assert-any t:{module_patterns(require).replace(' ', ' t:')}")
    # With a list of kept modules every other unit under the top is cut like
    # the RAMs: its inputs are compared and its outputs are shared.
    cut = []
    if keep is not None:
        cut = [m for m in defined_modules(folder, kept) if m not in keep and m != top]
        if cut:
            lines.append("blackbox " + " ".join(module_patterns(m) for m in cut))
    cells = " ".join("t:" + pattern for m in cut for pattern in module_patterns(m).split())
    lines += [
        "proc",
        "flatten",
        # Merge the write ports of each array before mapping it. A reset loop
        # writes every word through a port of its own, and without the merge
        # the coefficient arrays of eb_fir became 850,000 cells in each copy.
        "memory_share",
        "memory_map",
        "opt_clean",
        f"select -set cuts t:eb_ram_cut t:$paramod*eb_ram_cut* {cells}".rstrip(),
        "expose -evert @cuts",
        "setundef -undriven -zero",
        "setundef -zero -init" if zero_init else "setundef -zero",
        f"rename {top} {name}",
        f"design -stash {name}",
    ]
    return lines


def port_name(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else "\\" + name + " "


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--gold", required=True, help="folder of the original rtl/")
    parser.add_argument("--gate", required=True, help="folder of the mutated rtl/")
    parser.add_argument("--top", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--require", help="module that must be inside the top, the mutated one")
    parser.add_argument("--keep", help="comma list of modules kept whole, every other one under the top is cut")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--zero-init", action="store_true", help="registers without a reset start at zero in both copies")
    parser.add_argument("files", nargs="+", help="sources, relative to the rtl/ folders")
    args = parser.parse_args()

    work = os.path.abspath(args.work)
    os.makedirs(work, exist_ok=True)
    gold = os.path.abspath(args.gold)
    gate = os.path.abspath(args.gate)

    keep = None if args.keep is None else [m for m in args.keep.split(",") if m] + [args.require or args.top]
    script = side_script("gold", gold, args.files, args.top, args.require, keep, args.zero_init, args.param)
    script += side_script("gate", gate, args.files, args.top, args.require, keep, args.zero_init, args.param)
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -make_outputs -ignore_gold_x gold gate miter",
        "hierarchy -top miter",
        "opt_clean",
        "write_rtlil miter.il",
        "tee -q -o ports.txt portlist miter",
    ]
    with open(os.path.join(work, "miter.ys"), "w") as handle:
        handle.write("\n".join(script) + "\n")
    if subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=work).returncode != 0:
        print(f"prove_seq.py: the miter does not build, see {work}/miter.log")
        return 1

    inputs = {}
    with open(os.path.join(work, "ports.txt")) as ports:
        for line in ports:
            match = re.fullmatch(r"input \[(\d+):(\d+)\] (.+)", line.strip())
            if match:
                inputs[match.group(3)] = abs(int(match.group(1)) - int(match.group(2))) + 1
    if "in_clk" not in inputs or "in_rst_n" not in inputs:
        print(f"prove_seq.py: {args.top} has no clk and rst_n inputs to start from")
        return 1

    # reset in the first cycle, outputs compared from the second on
    names = [port_name(name) for name in inputs]
    wrapper = ["module wrapper (", "    " + ",\n    ".join(names), ");"]
    for name, width in inputs.items():
        wrapper.append(f"  input {'[%d:0] ' % (width - 1) if width > 1 else ''}{port_name(name)};")
    wrapper += [
        "  wire trigger;",
        "  reg started = 1'b0;",
        "  always @(posedge in_clk) started <= 1'b1;",
        "  always @* if (!started) assume (!in_rst_n);",
        "  always @* if (started) assert (!trigger);",
        "  miter u_miter (",
        "    " + ",\n    ".join(f".{n}({n})" for n in names) + ",",
        "    .trigger(trigger)",
        "  );",
        "endmodule",
    ]
    with open(os.path.join(work, "wrapper.sv"), "w") as handle:
        handle.write("\n".join(wrapper) + "\n")

    # Register correspondence runs ahead of the property engine and merges the
    # registers that hold equal values in both copies. The second pass, with
    # six frames of induction, also merges those that differ only for a few
    # cycles after reset. Without it the property engine was seen to stall on
    # the two copies of a multiplier. ABC's newer &scorr does the same merging
    # as its scorr: on the filter of m77 it took 16 s where scorr took 14
    # minutes. Retiming and rewriting what is left then give pdr fewer
    # registers to reason about, which took the engine of m66 from 50 s to 18 s.
    with open(os.path.join(work, "equal.sby"), "w") as handle:
        handle.write(
            "[options]\nmode prove\nmulticlock off\n\n"
            "[engines]\nabc &get -n; &scorr; &scorr -F 6; &put; dretime; drw; pdr\n\n"
            "[script]\nread_rtlil miter.il\nread_verilog -formal wrapper.sv\nprep -top wrapper\n\n"
            f"[files]\n{work}/miter.il\n{work}/wrapper.sv\n"
        )
    result = subprocess.run(["sby", "-f", "equal.sby"], cwd=work, capture_output=True, text=True)
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = "PASS" if "DONE (PASS" in result.stdout else "FAIL" if "DONE (FAIL" in result.stdout else "ERROR"
    print(f"prove_seq.py: {status}, see {work}/sby.log")
    return 0 if status == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
