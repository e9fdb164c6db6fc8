#!/usr/bin/env python3
"""cell_check.py: compare the Liberty models of the flat netlist with the platform's cell models.

make netlist-sim simulates a flat netlist in which Yosys has replaced every ASAP7 cell by the
model that read_liberty builds from the cell's function, ff and latch groups (and the clock
gate by dv/netlist/ICGx1_ASAP7_75t_R.sv). This script checks, for every cell type that the
netlist instantiates, that this model has the function of the platform's Verilog model of the
cell (UDPs and gate primitives, the models of the Icarus reset check):
  * it lists the cell types of the netlist (instances of *_ASAP7_75t_R);
  * Yosys writes the Liberty model of each as <cell>_lib (the same commands as the flat step);
  * it writes an Icarus bench with both models of each cell side by side on the same inputs:
    a cell without state (its platform model has no UDP) gets every input combination, and
    its two outputs must be equal and known for each; a cell with state (flip-flops,
    latches, the clock gate) gets CYCLES clock cycles of random inputs, changed away from the
    clock edges, and its outputs are compared four times a cycle wherever the platform
    model's output is known (it starts at X, as the other model does); a known value that
    differs, or an X in the Liberty model where the platform model is known, fails, and so
    does a cell with state that had fewer than MIN_KNOWN known comparisons;
  * it runs the bench and prints TEST PASSED with the counts, or TEST FAILED.
A missing cell model, tool or bench line fails.
"""
import argparse
import pathlib
import re
import subprocess
import sys

CELL_RE = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+\S+\s*\(", re.M)
CYCLES = 4000
MIN_KNOWN = 1000


def netlist_cells(path):
    """Cell types instantiated in the netlist, sorted."""
    return sorted(set(CELL_RE.findall(pathlib.Path(path).read_text(encoding="utf-8"))))


def platform_models(files):
    """Module text of every cell model in the platform files, and the UDPs (primitive)."""
    mods, prims = {}, []
    for f in files:
        text = pathlib.Path(f).read_text(encoding="utf-8")
        for m in re.finditer(r"^module\s+(\w+)\b.*?^endmodule", text, re.M | re.S):
            mods[m.group(1)] = m.group(0)
        prims += [m.group(0) for m in re.finditer(r"^primitive\b.*?^endprimitive", text,
                                                  re.M | re.S)]
    return mods, prims


def ports(text):
    """(inputs, outputs) of a platform model, in declaration order."""
    ins, outs = [], []
    for d, names in re.findall(r"^\s*(input|output)\s+([^;]+);", text, re.M):
        lst = [n.strip() for n in names.split(",")]
        (ins if d == "input" else outs).extend(lst)
    return ins, outs


def lib_models(cells, libs, icg, out, log):
    """Write the Liberty models of the cells, renamed <cell>_lib, with Yosys."""
    cmds = [f"read_verilog -sv {icg}",
            "read_liberty -nooverwrite -ignore_miss_func " + " ".join(libs),
            "proc"]
    cmds += [f"rename {c} {c}_lib" for c in cells]
    cmds += ["select " + " ".join(f"{c}_lib" for c in cells),
             f"write_verilog -noattr -selected {out}"]
    r = subprocess.run(["yosys", "-q", "-l", log, "-p", "; ".join(cmds)],
                       capture_output=True, text=True, check=False)
    if r.returncode != 0:
        sys.exit(f"cell_check: yosys failed:\n{r.stdout}{r.stderr}")


def bench(cells, models):
    """The Icarus bench: both models of each cell on the same inputs."""
    lines = ["`timescale 1ns / 1ps", "module tb_cell_check;", "  integer errors = 0;",
             "  integer seq_done = 0;", "  integer n;"]
    body = []
    for k, c in enumerate(cells):
        ins, outs = ports(models[c])
        if not outs:
            sys.exit(f"cell_check: no output found in the model of {c}")
        seq = "altos_" in models[c]
        p = f"c{k}"
        for s in ins:
            lines.append(f"  reg {p}_{s};")
        for s in outs:
            lines.append(f"  wire {p}_{s}_v, {p}_{s}_l;")
        conn_v = ", ".join([f".{s}({p}_{s})" for s in ins] + [f".{s}({p}_{s}_v)" for s in outs])
        conn_l = ", ".join([f".{s}({p}_{s})" for s in ins] + [f".{s}({p}_{s}_l)" for s in outs])
        lines.append(f"  {c} u_{p}_v ({conn_v});")
        lines.append(f"  {c}_lib u_{p}_l ({conn_l});")
        if not seq:
            # Every input combination; both outputs known and equal.
            body.append(f"    for (n = 0; n < {2 ** len(ins)}; n = n + 1) begin")
            for b, s in enumerate(ins):
                body.append(f"      {p}_{s} = n[{b}];")
            body.append("      #1;")
            for s in outs:
                body.append(f"      if ({p}_{s}_v !== {p}_{s}_l || ^{p}_{s}_v === 1'bx) begin")
                body.append(f'        $display("MISMATCH {c} {s} inputs %b: platform %b '
                            f'liberty %b", n, {p}_{s}_v, {p}_{s}_l); errors = errors + 1;')
                body.append("      end")
            body.append("    end")
            body.append(f'    $display("cell {c}: {2 ** len(ins)} input combinations");')
            continue
        # A cell with state: the clock toggles every 5 ns; the other inputs change 2 ns after
        # each clock edge; outputs compared 1 ns after each clock edge and each input change.
        clk = "CLK"
        data = [s for s in ins if s != clk]
        asyn = [s for s in data if s in ("SETN", "RESETN")]
        lines.append(f"  integer {p}_known = 0;")
        cmp = []
        for s in outs:
            cmp.append(f"if ({p}_{s}_v !== 1'bx) begin {p}_known = {p}_known + 1; "
                       f"if ({p}_{s}_l !== {p}_{s}_v) begin "
                       f'$display("MISMATCH {c} {s} at %0t: platform %b liberty %b", $time, '
                       f"{p}_{s}_v, {p}_{s}_l); errors = errors + 1; end end")
        cmp_s = " ".join(cmp)
        rand_in = []
        for s in data:
            # The asynchronous set and reset are asserted in one change of eight.
            expr = "($random % 8 != 0)" if s in asyn else "$random"
            rand_in.append(f"{p}_{s} = {expr};")
        rand_s = " ".join(rand_in)
        init = " ".join(f"{p}_{s} = 1'b1;" for s in asyn)
        lines.append(f"  initial begin {p}_{clk} = 1'b0; {init}")
        lines.append(f"    repeat ({CYCLES}) begin")
        lines.append(f"      #1 {cmp_s}")
        lines.append(f"      #1 {rand_s}")
        lines.append(f"      #1 {cmp_s}")
        lines.append(f"      #2 {p}_{clk} = ~{p}_{clk};")
        lines.append("    end")
        lines.append(f'    $display("cell {c}: %0d known comparisons", {p}_known);')
        lines.append(f"    if ({p}_known < {MIN_KNOWN}) begin")
        lines.append(f'      $display("FEW {c}: %0d known comparisons", {p}_known);')
        lines.append("      errors = errors + 1;")
        lines.append("    end")
        lines.append("    seq_done = seq_done + 1;")
        lines.append("  end")
    seq_n = sum("altos_" in models[c] for c in cells)
    lines.append("  initial begin")
    lines += body
    lines.append(f"    #({CYCLES} * 5 + 100);")
    lines.append(f"    if (seq_done != {seq_n}) begin")
    lines.append('      $display("a cell with state did not finish"); errors = errors + 1;')
    lines.append("    end")
    lines.append(f'    $display("{len(cells)} cell types, {seq_n} with state, %0d errors",'
                 " errors);")
    lines.append('    if (errors == 0) $display("TEST PASSED");')
    lines.append('    else $display("TEST FAILED");')
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--netlist", required=True)
    ap.add_argument("--icg", required=True, help="clock-gate model of the flat step")
    ap.add_argument("--lib", nargs="+", required=True, help="Liberty files of the flat step")
    ap.add_argument("--cell-models", nargs="+", required=True, help="platform Verilog models")
    ap.add_argument("--work", required=True)
    a = ap.parse_args()
    work = pathlib.Path(a.work)
    work.mkdir(parents=True, exist_ok=True)
    cells = netlist_cells(a.netlist)
    if not cells:
        sys.exit(f"cell_check: no ASAP7 cell instance in {a.netlist}")
    models, prims = platform_models(a.cell_models)
    missing = [c for c in cells if c not in models]
    if missing:
        sys.exit("cell_check: no platform model of " + " ".join(missing))
    print(f"cell_check: {len(cells)} cell types in {a.netlist}")
    lib_models(cells, a.lib, a.icg, work / "cell_lib_models.v", str(work / "cell_yosys.log"))
    plat = work / "cell_platform_models.v"
    plat.write_text("\n".join(prims + [models[c] for c in cells]) + "\n", encoding="utf-8")
    tb = work / "tb_cell_check.v"
    tb.write_text(bench(cells, models), encoding="utf-8")
    vvp = work / "cell_check.vvp"
    r = subprocess.run(["iverilog", "-g2012", "-o", str(vvp), "-s", "tb_cell_check", str(tb),
                        str(plat), str(work / "cell_lib_models.v")],
                       capture_output=True, text=True, check=False)
    if r.returncode != 0:
        sys.exit(f"cell_check: iverilog failed:\n{r.stdout}{r.stderr}")
    r = subprocess.run(["vvp", "-n", str(vvp)], capture_output=True, text=True, check=False)
    (work / "cell_check.log").write_text(r.stdout + r.stderr, encoding="utf-8")
    print(r.stdout, end="")
    last = [ln for ln in r.stdout.splitlines() if ln.startswith("TEST ")]
    if r.returncode != 0 or last != ["TEST PASSED"]:
        sys.exit("cell_check: FAILED")


if __name__ == "__main__":
    main()
