#!/usr/bin/env python3
"""Data addresses of the loads and stores of a QEMU run, line by line with its commit log.

Input: the log of qemu-system-riscv64 run as dv/sw.mk runs it with `cpu` added to -d
(-accel tcg,one-insn-per-tb=on -d exec,cpu,nochain,int: each "Trace" line is followed by the
register file before that instruction), `objdump -d` of the ELF, and the commit log that
dv/scripts/qemu2commit.py made from the same program. The start and stop symbols and the
Trace, "Stopped execution" and trap-line rules are those of qemu2commit.py. Output: one line
per commit-log line, "<pc:016x> <valid> <store> <size> <addr:016x>" (the rt_mem_* fields of
doc/integration.rst: size is log2 of the bytes); a trap slot and an instruction that is not a
load or store have valid 0, store 0, size 0, address 0. The address is the base register's
value before the instruction plus the sign-extended offset of the disassembly's operand.
Atomics (amo*, lr, sc), any other instruction with a memory operand that is not in the table
below and compressed code end it with exit status 1, as do any line it cannot parse and a pc
or trap that disagrees with the commit log.
--measure prints, per program, the bits per traced access of the two data-record codings of
doc/dtrace.rst (differential and sliced against the last traced address, header and count of
untraced accesses included), with every access traced and with stores only, and the data
groups and events per cycle if the instructions retired two per cycle.
"""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import qemu2commit  # noqa: E402
from qemu2commit import RE_STOP, RE_TRACE, RE_TRAP  # noqa: E402

MASK = (1 << 64) - 1
# mnemonic -> (store, log2 of the size in bytes)
MEMOPS = {"lb": (0, 0), "lbu": (0, 0), "lh": (0, 1), "lhu": (0, 1), "lw": (0, 2), "lwu": (0, 2),
          "ld": (0, 3), "sb": (1, 0), "sh": (1, 1), "sw": (1, 2), "sd": (1, 3),
          "flh": (0, 1), "flw": (0, 2), "fld": (0, 3), "fsh": (1, 1), "fsw": (1, 2),
          "fsd": (1, 3)}
RE_MEMOPND = re.compile(r"^[a-z0-9]+,(-?\d+)\(([a-z0-9]+)\)$")
RE_REGS = re.compile(r"^(?: x(\d+)/[a-z0-9]+ +([0-9a-f]{16})){4}$")
RE_REG1 = re.compile(r" x(\d+)/([a-z0-9]+) +([0-9a-f]{16})")
RE_PC = re.compile(r"^ pc +([0-9a-f]{16})$")
RE_CSR = re.compile(r"^ (?:[a-z0-9]+ +[0-9a-f]{16}|V += +[01])$")
RE_COMMIT = re.compile(r"^[0-9a-f]{16} [0-7] [0-3] [0-9a-f]{2}\n?$")


def die(msg):
    sys.stderr.write("qemu_daddr: error: %s\n" % msg)
    sys.exit(1)


def mem_value(path, n, line, mn, opnd):
    """(store, size, offset, base register name) of a load or store, None otherwise."""
    if mn in MEMOPS:
        o = RE_MEMOPND.match(opnd)
        if not o:
            die("%s:%d: cannot parse the memory operand: %s" % (path, n, line))
        return MEMOPS[mn] + (int(o.group(1)), o.group(2))
    if "(" in opnd or re.match(r"^(amo|lr\.|sc\.)", mn):
        return ("unsupported", mn)
    return None


def read_dump(path):
    """pc -> mem_value of every instruction of the listing, and symbol -> address."""
    return qemu2commit.read_dump(path, mem_value, die)


def read_log(path, start, stop):
    """Events [kind, pc, regs] from start to stop (stop excluded), as qemu2commit reads them."""
    ev, started, cur = [], False, None
    with open(path) as f:
        for n, line in enumerate(f, 1):
            line = line.rstrip("\n")
            if line.startswith(" x"):
                m = RE_REGS.match(line)
                if not m:
                    die("%s:%d: cannot parse: %s" % (path, n, line))
                if cur is not None:
                    for r in RE_REG1.finditer(line):
                        cur[2][r.group(2)] = int(r.group(3), 16)
                continue
            if line.startswith(" pc"):
                m = RE_PC.match(line)
                if not m:
                    die("%s:%d: cannot parse: %s" % (path, n, line))
                if cur is not None and int(m.group(1), 16) != cur[1]:
                    die("%s:%d: register dump pc %s, Trace pc %x" % (path, n, m.group(1), cur[1]))
                continue
            if line.startswith(" "):
                if not RE_CSR.match(line):
                    die("%s:%d: cannot parse: %s" % (path, n, line))
                continue
            cur = None
            m = RE_TRACE.match(line)
            if m:
                if m.group(1) != "0":
                    die("%s:%d: only one hart is supported" % (path, n))
                pc = int(m.group(2), 16)
                if pc == start:
                    started = True
                if pc == stop and started:
                    return ev
                if started:
                    cur = ["x", pc, {}]
                    ev.append(cur)
                continue
            m = RE_STOP.match(line)
            if m:
                if started:
                    if not ev or ev[-1][0] != "x" or ev[-1][1] != int(m.group(1), 16):
                        die("%s:%d: stopped TB is not the last one entered" % (path, n))
                    ev.pop()
                continue
            m = RE_TRAP.match(line)
            if m:
                if started:
                    epc = int(m.group(4), 16)
                    if m.group(2) == "1":
                        ev.append(["i", epc, None])
                    elif not ev or ev[-1][0] != "x" or ev[-1][1] != epc:
                        die("%s:%d: exception epc %x is not the last instruction" % (path, n, epc))
                    else:
                        ev[-1] = ["e", epc, None]
                continue
            die("%s:%d: cannot parse: %s" % (path, n, line))
    if not started:
        die("%s: start pc %x never executed" % (path, start))
    return ev


def accesses(ev, insns, commit_path):
    """One (pc, valid, store, size, addr) per commit-log line, checking pc and kind per line,
    and the number of discontinuities and trap slots (itype 2 to 7)."""
    commit = []
    with open(commit_path) as f:
        for n, line in enumerate(f, 1):
            if not RE_COMMIT.match(line):
                die("%s:%d: cannot parse: %s" % (commit_path, n, line.rstrip("\n")))
            commit.append(line.split())
    if len(commit) != len(ev):
        die("%d events in the log, %d lines in %s" % (len(ev), len(commit), commit_path))
    out = []
    for n, (e, c) in enumerate(zip(ev, commit), 1):
        kind, pc, regs = e
        if kind == "x" and len(regs) != 32:
            die("no register dump after the Trace line of %016x (log made without -d cpu?)" % pc)
        trap = int(c[1]) >= 6
        if int(c[0], 16) != pc or trap != (kind != "x"):
            die("%s:%d: commit log has %s %s, the QEMU log %016x %s"
                % (commit_path, n, c[0], "trap" if trap else "insn", pc, kind))
        mem = insns.get(pc) if not trap else None
        if not trap and pc not in insns:
            die("pc %016x is not in the disassembly" % pc)
        if mem is None:
            out.append((pc, 0, 0, 0, 0))
            continue
        if mem[0] == "unsupported":
            die("'%s' at %016x: atomics and other memory instructions are not supported"
                % (mem[1], pc))
        store, size, off, base = mem
        if base not in regs:
            die("no register %s in the register dump before %016x" % (base, pc))
        out.append((pc, 1, store, size, (regs[base] + off) & MASK))
    return out, sum(1 for c in commit if 2 <= int(c[1]) <= 7)


def nbytes(x):
    """Position of the highest nonzero byte plus one (0 for 0)."""
    return (x.bit_length() + 7) // 8


def count_bytes(u):
    """Count field bytes beyond the header (doc/dtrace.rst): 0 up to 6, else 2."""
    return 0 if u <= 6 else 2


def diff_bytes(addr, base, u):
    """DATA record, differential: 1110_1snn short form, or 1110_1100 and suuu_nnnn."""
    n = nbytes(addr - base if addr >= base else base - addr)
    if u == 0 and n <= 3:
        return 1 + n
    return 2 + count_bytes(u) + n


def slice_bytes(addr, base, u):
    """DATA record, sliced: 1110_1nnn short form (nnn 0 to 4), or 1110_1101 and 0uuu_0nnn."""
    ns = 0
    for k in range(3, -1, -1):
        if (addr >> (16 * k)) & 0xFFFF != (base >> (16 * k)) & 0xFFFF:
            ns = k + 1
            break
    if u == 0:
        return 1 + 2 * ns
    return 2 + count_bytes(u) + 2 * ns


def cost(acc, traced):
    """Records, diff bits and slice bits when `traced` selects the traced accesses."""
    k = dbits = sbits = u = 0
    base = 0  # the base after a restart
    for a in acc:
        if not a[1]:
            continue
        if not traced(a):
            u += 1
            continue
        dbits += 8 * diff_bytes(a[4], base, u)
        sbits += 8 * slice_bytes(a[4], base, u)
        base, u, k = a[4], 0, k + 1
    return k, dbits, sbits


def measure(name, acc, events):
    """Prints the bits per traced access of both codings, all accesses and stores only."""
    nacc = sum(1 for a in acc if a[1])
    if not nacc:
        die("%s: no load or store" % name)
    cols = []
    for label, sel in (("all", lambda a: True), ("stores", lambda a: a[2] == 1)):
        k, dbits, sbits = cost(acc, sel)
        if not k:
            die("%s: no traced access with selection %s" % (name, label))
        cols.append("%s: %d traced, diff %.2f, slice %.2f bits/access, diff saves %.1f%%"
                    % (label, k, dbits / k, sbits / k, 100.0 * (sbits - dbits) / sbits))
    # Stage-4 items per cycle if the lines retired two per cycle in order: one per
    # discontinuity or trap, one per cycle with an access (its data group).
    pairs = [acc[i:i + 2] for i in range(0, len(acc), 2)]
    groups = sum(1 for p in pairs if any(a[1] for a in p))
    print("qemu_daddr: %-8s %6d instructions, %6d loads, %6d stores; %s; two per cycle: "
          "%.3f data groups and %.3f events per cycle"
          % (name, len(acc), sum(1 for a in acc if a[1] and not a[2]),
             sum(1 for a in acc if a[1] and a[2]), "; ".join(cols), groups / len(pairs),
             events / len(pairs)))


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("log", help="QEMU log (-d exec,cpu,nochain,int)")
    ap.add_argument("dump", help="objdump -d of the ELF")
    ap.add_argument("commit", help="commit log of the same program (qemu2commit.py)")
    ap.add_argument("-o", "--output", help="data-address file to write")
    ap.add_argument("--start", default="_start", help="symbol where the log begins")
    ap.add_argument("--stop", default="_finish_spin",
                    help="symbol after the last instruction (excluded)")
    ap.add_argument("--measure", action="store_true", help="print the bits per record")
    a = ap.parse_args()
    insns, syms = read_dump(a.dump)
    for s in (a.start, a.stop):
        if s not in syms:
            die("symbol %s not in %s" % (s, a.dump))
    ev = read_log(a.log, syms[a.start], syms[a.stop])
    acc, events = accesses(ev, insns, a.commit)
    if a.output:
        with open(a.output, "w") as f:
            f.writelines("%016x %d %d %d %016x\n" % x for x in acc)
    if a.measure:
        measure(os.path.basename(a.commit).rsplit(".", 1)[0], acc, events)
    print("qemu_daddr: %s: %d lines, %d loads, %d stores OK"
          % (a.output or a.commit, len(acc), sum(1 for x in acc if x[1] and not x[2]),
             sum(1 for x in acc if x[1] and x[2])))


if __name__ == "__main__":
    main()
