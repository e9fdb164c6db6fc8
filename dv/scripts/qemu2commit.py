#!/usr/bin/env python3
"""Turn a QEMU exec/int log into the normalized commit log of doc/stream.rst.

Input: the log of qemu-system-riscv64 run with one instruction per translation block and
-d exec,nochain,int, and `objdump -d` of the ELF (mnemonics). Output: one line per slot event,
"<pc:016x> <itype> <priv> <cause:02x>", from the first execution of --start to the first
execution of --stop (excluded) or the end of the log; either way the last instruction must be
the one just before --stop (the finisher store). Log rules used:
  "Trace" line        the instruction at pc was entered; bits 23:22 of the TB flags word are the
                      privilege it executes at (target/riscv TB_FLAGS.PRIV in QEMU 10).
  "Stopped execution" the previous Trace entry did not execute (exit request before it ran).
  "riscv_cpu_do_interrupt" async:0 is an exception at epc: the instruction logged at epc did not
                      retire and is replaced by an EXC slot; async:1 is an interrupt whose epc is
                      the next instruction: an INT slot.
Itype of an instruction: branch mnemonics are BR_T when the next event's pc differs from
pc + 4, else BR_NT; jal/j JUMP; jalr/jr/ret JUMP_IND; mret/sret XRET; others SEQ.
Any line it cannot parse or any inconsistency (a sequential instruction not followed by pc + 4,
a privilege change without a trap or xret, a trap handler not in machine mode, an ecall cause
that disagrees with the privilege) ends it with exit status 1. The last stdout line is a
summary; --retired and --expect make it a check of the run's size and trap lines.
"""
import argparse
import re
import sys

SEQ, BR_NT, BR_T, JUMP, JUMP_IND, XRET, EXC, INT = range(8)
PRIV_M = 3
BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "beqz", "bnez", "blez", "bgez",
            "bltz", "bgtz", "bgt", "ble", "bgtu", "bleu"}
JUMPS = {"jal": JUMP, "j": JUMP, "jalr": JUMP_IND, "jr": JUMP_IND, "ret": JUMP_IND,
         "mret": XRET, "sret": XRET}
ECALL_PRIV = {8: 0, 9: 1, 11: 3}  # environment-call cause -> privilege it was made from

RE_SYM = re.compile(r"^([0-9a-f]+) <([^>]+)>:$")
RE_INSN = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s*(\S*)")
RE_TARGET = re.compile(r"(?:^|,)([0-9a-f]+)$")  # direct target operand of a branch or jal
RE_DUMP_SKIP = re.compile(r"^(|.*file format .*|Disassembly of section .*|\s*\.\.\.)$")
RE_TRACE = re.compile(r"^Trace (\d+): 0x[0-9a-f]+ \[[0-9a-f]{8}/([0-9a-f]{16})/([0-9a-f]{8})/"
                      r"[0-9a-f]{8}\] ?.*$")
RE_STOP = re.compile(r"^Stopped execution of TB chain before 0x[0-9a-f]+ \[([0-9a-f]{16})\]")
RE_TRAP = re.compile(r"^riscv_cpu_do_interrupt: hart:(\d+), async:([01]), cause:([0-9a-f]{16}), "
                     r"epc:0x([0-9a-f]{16}), tval:0x[0-9a-f]+, desc=\S+$")


def die(msg):
    sys.stderr.write("qemu2commit: error: %s\n" % msg)
    sys.exit(1)


def branch_value(path, n, line, mnemonic, operand):
    """An instruction as this script needs it: (mnemonic, direct target or None)."""
    t = RE_TARGET.search(operand)
    return (mnemonic, int(t.group(1), 16) if t else None)


def read_dump(path, insn_value=branch_value, fail=die):
    """Address -> insn_value(path, n, line, mnemonic, operand) of every instruction of the
    `objdump -d` listing, and symbol -> address; any other line, or a 16-bit instruction, fails."""
    insns, syms = {}, {}
    with open(path) as f:
        for n, line in enumerate(f, 1):
            line = line.rstrip("\n")
            m = RE_SYM.match(line)
            if m:
                syms[m.group(2)] = int(m.group(1), 16)
                continue
            m = RE_INSN.match(line)
            if m:
                if len(m.group(2)) != 8:
                    fail("%s:%d: not a 32-bit instruction (compressed code?): %s" % (path, n, line))
                insns[int(m.group(1), 16)] = insn_value(path, n, line, m.group(3), m.group(4))
                continue
            if not RE_DUMP_SKIP.match(line):
                fail("%s:%d: cannot parse: %s" % (path, n, line))
    return insns, syms


def read_log(path, start, stop):
    """Returns the events [kind, pc, priv, cause] from start to stop and the dropped entries."""
    ev, started, aborted = [], False, 0
    with open(path) as f:
        for n, line in enumerate(f, 1):
            line = line.rstrip("\n")
            m = RE_TRACE.match(line)
            if m:
                if m.group(1) != "0":
                    die("%s:%d: hart %s: only one hart is supported" % (path, n, m.group(1)))
                pc, priv = int(m.group(2), 16), (int(m.group(3), 16) >> 22) & 3
                if pc == start and not started:
                    started = True
                if pc == stop and started:
                    if not ev or ev[-1][0] != "x" or ev[-1][1] != stop - 4:
                        die("%s:%d: stop pc reached from %x, not from the instruction before it"
                            % (path, n, ev[-1][1] if ev else 0))
                    return ev, aborted
                if started:
                    # The field moved between QEMU releases: a wrong layout shows up here, as
                    # reset not in machine mode, or in the trap and xret checks of convert().
                    if priv == 2 or (not ev and priv != PRIV_M):
                        die("%s:%d: privilege %d from TB flags %s: not the QEMU 10 layout?"
                            % (path, n, priv, m.group(3)))
                    ev.append(["x", pc, priv, 0])
                continue
            m = RE_STOP.match(line)
            if m:
                if started:
                    if not ev or ev[-1][0] != "x" or ev[-1][1] != int(m.group(1), 16):
                        die("%s:%d: stopped TB is not the last one entered" % (path, n))
                    ev.pop()
                    aborted += 1
                continue
            m = RE_TRAP.match(line)
            if m:
                if not started:
                    continue
                asyn, epc = m.group(2) == "1", int(m.group(4), 16)
                cause = int(m.group(3), 16) & 0xFF
                if not ev:
                    die("%s:%d: trap before the first instruction" % (path, n))
                if asyn:
                    if ev[-1][0] != "x":
                        die("%s:%d: interrupt right after a trap" % (path, n))
                    ev.append(["i", epc, None, cause])  # priv resolved by the caller
                else:
                    if ev[-1][0] != "x" or ev[-1][1] != epc:
                        die("%s:%d: exception epc %x is not the last instruction" % (path, n, epc))
                    ev[-1] = ["e", epc, ev[-1][2], cause]
                continue
            die("%s:%d: cannot parse: %s" % (path, n, line))
    if not started:
        die("%s: start pc %x never executed" % (path, start))
    # QEMU may exit on the finisher store before it reaches the stop symbol.
    if ev and ev[-1][0] == "x" and ev[-1][1] == stop - 4:
        return ev, aborted
    die("%s: log ends at %x, not at the instruction before the stop pc %x (run did not finish "
        "or log is truncated)" % (path, ev[-1][1] if ev else 0, stop))


def convert(ev, insns):
    out, prev_kind = [], None
    for i, (kind, pc, priv, cause) in enumerate(ev):
        nxt = ev[i + 1] if i + 1 < len(ev) else None
        if kind == "x":
            if pc not in insns:
                die("pc %016x is not in the disassembly" % pc)
            mn, target = insns[pc]
            if mn in ("ecall", "ebreak"):
                die("%s at %016x retired without a trap" % (mn, pc))
            nxt_pc = nxt[1] if nxt else None
            if mn in BRANCHES:
                itype = BR_NT if nxt_pc in (None, pc + 4) else BR_T
            else:
                itype = JUMPS.get(mn, SEQ)
            if itype == SEQ and nxt_pc not in (None, pc + 4):
                die("sequential '%s' at %016x followed by %016x" % (mn, pc, nxt_pc))
            if itype in (BR_T, JUMP) and nxt_pc is not None and nxt_pc != target:
                die("'%s' at %016x to %x followed by %016x" % (mn, pc, target or 0, nxt_pc))
        else:
            itype = EXC if kind == "e" else INT
            if kind == "i":
                if prev_kind == XRET:
                    die("interrupt at %016x right after an xret: privilege unknown" % pc)
                priv = out[-1][2]  # the level before the trap
            if nxt and nxt[2] != PRIV_M:
                die("trap at %016x: handler not in machine mode" % pc)
            if itype == EXC and cause in ECALL_PRIV and ECALL_PRIV[cause] != priv:
                die("ecall cause %d at %016x made from privilege %d" % (cause, pc, priv))
        if out and priv != out[-1][2] and prev_kind not in (XRET, EXC, INT):
            die("privilege change %d -> %d at %016x without a trap or xret"
                % (out[-1][2], priv, pc))
        out.append((pc, itype, priv, cause))
        prev_kind = itype
    return out


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("log", help="QEMU log (-d exec,nochain,int)")
    ap.add_argument("dump", help="objdump -d of the ELF")
    ap.add_argument("-o", "--output", required=True, help="commit log to write")
    ap.add_argument("--start", default="_start", help="symbol where the log begins")
    ap.add_argument("--stop", default="_finish_spin",
                    help="symbol after the last instruction (excluded)")
    ap.add_argument("--retired", help="MIN:MAX retired instructions expected")
    ap.add_argument("--expect", help="trap lines expected: none, or e.g. exc:0b=8,int:07=3")
    a = ap.parse_args()
    insns, syms = read_dump(a.dump)
    for s in (a.start, a.stop):
        if s not in syms:
            die("symbol %s not in %s" % (s, a.dump))
    ev, aborted = read_log(a.log, syms[a.start], syms[a.stop])
    out = convert(ev, insns)
    retired = [o for o in out if o[1] < EXC]
    if not retired:
        die("no retired instruction")
    with open(a.output, "w") as f:
        f.writelines("%016x %d %d %02x\n" % o for o in out)
    traps = {}
    for o in out:
        if o[1] >= EXC:
            key = "%s:%02x" % ("exc" if o[1] == EXC else "int", o[3])
            traps[key] = traps.get(key, 0) + 1
    by_priv = {}
    for o in retired:
        by_priv["USRM"[o[2]]] = by_priv.get("USRM"[o[2]], 0) + 1
    last = retired[-1][0]
    sym = max((v, k) for k, v in syms.items() if v <= last)
    trap_txt = ",".join("%s=%d" % kv for kv in sorted(traps.items())) or "none"
    summary = ("qemu2commit: %s: %d lines, %d retired (%s), %d discontinuities, traps %s, "
               "%d aborted TB entries dropped, first pc %016x, final pc %016x <%s+0x%x>"
               % (a.output, len(out), len(retired),
                  " ".join("%s %d" % kv for kv in sorted(by_priv.items())),
                  sum(1 for o in out if BR_T <= o[1] <= XRET), trap_txt, aborted,
                  out[0][0], last, sym[1], last - sym[0]))
    bad = []
    if a.retired:
        lo, hi = (int(x) for x in a.retired.split(":"))
        if not lo <= len(retired) <= hi:
            bad.append("retired %d outside %d:%d" % (len(retired), lo, hi))
    if a.expect is not None and a.expect != trap_txt:
        bad.append("traps %s, expected %s" % (trap_txt, a.expect))
    print(summary + (" FAILED: " + "; ".join(bad) if bad else " OK"))
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
