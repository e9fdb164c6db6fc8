#!/usr/bin/env python3
"""Mutants: one-line RTL faults run against the tests that must catch them (make mutants).

The faults are deliberate test bugs. They are applied to a copy of rtl/ in a build folder,
never to rtl/ itself, and no switch in the product selects them. dv/mutants/mutants.tsv holds
them, one a line: id, unit class (control or datapath), file, line, old text, new text, the
killing test and the smallest shipped configuration that has the line.

  eligible   list the lines a mutant may be drawn from (the draw is over these only), one
             '<file>:<line> <class> <text>' a line
  candidates the tests whose coverage data (build/<config>/coverage of make test) show each
             mutant's line executed, cheapest first: where to look for a killing test
  run        build, per bench and configuration, one copy of rtl/ holding every mutant of that
             bench as a schema: the old text becomes
               ((idl_mut_pkg::mutant_sel == K) ? (<new text>) : (<old text>))
             with mutant_sel a package variable of the copy set from +MUTANT=K (0: none); then
             run each killing test once with +MUTANT=0 (it must pass: the copy is unmutated
             when no mutant is selected) and once with +MUTANT=K (it must fail: killed);
             --try-tests, --try-tb and --reuse serve to find a killing test, not make mutants

Old and new text are whole source lines: the same assignment with another right side, or the
same if with another condition, so that each mutant is an expression of the schema. A mutant
is located by its file and old text: the recorded line, or else exactly one line within NEAR
of it, must read the old text, else the run fails loudly (the RTL moved: draw that mutant again). A build error or a wall-clock time-out is never a kill; the bench's own cycle
watchdog ending the run with TEST FAILED is one. Exits non-zero unless every mutant is killed
or waived (the waived column says why) and every unmutated run passes; the last line is
'N passed, N failed' (a mutant killed and its unmutated run passing count as one pass).
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TABLE = os.path.join("dv", "mutants", "mutants.tsv")
NEAR = 40
COLUMNS = ["id", "class", "file", "line", "old", "new", "test", "config", "waiver"]
# An assignment whose left-side name (index dropped), or an if whose condition, holds one of
# these names is control logic: state, handshake, pointer, counter and arbitration; the other
# lines are datapath.
CONTROL_RE = re.compile(
    r"(state|_st\b|_st_|fsm|valid|vld|ready|rdy|req|ack|ptr|cnt|count|grant|gnt|arb|busy|"
    r"full|empty|pend|credit|sel|turn|deficit|prio|head|tail|level|outstand|halt|resume|"
    r"step|quiesce|qreq|qaccept|qdeny|qactive|wake|idle|flush|start|stop|done|last|run|"
    r"mode|phase|slot|wrap|trig|arm|hold|stall|consume|accept|deny|take|push|pop|issue|"
    r"load|clear|clr|lock|grp|group|ovf|overflow|\ben\b|_en\b|_en_|enable|\bwe\b|_we\b|"
    r"_re\b|_v\b|_hs\b|idx|fill)", re.I)
RESET_IF_RE = re.compile(r"^\s*if\s*\(\s*!\s*\w*rst\w*\s*\)")
ASSIGN_RE = re.compile(
    r"^\s*(assign\s+)?[A-Za-z_][\w.]*(\s*\[[^;=]*\])*\s*(<=|=)\s*[^=].*;\s*(//.*)?$")
IF_RE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\((.*)\)\s*(begin)?\s*(:\s*\w+)?\s*(//.*)?$")
SKIP_RE = re.compile(r"^\s*(localparam|parameter|typedef|input|output|inout|logic|wire|bit|"
                     r"int|integer|genvar|for|import|\.|function|return)\b|\$")


def balanced(text):
    depth = 0
    for ch in text:
        depth += {"(": 1, ")": -1}.get(ch, 0)
        if depth < 0:
            return False
    return depth == 0


def eligible():
    """Eligible lines of rtl/<unit>/*.sv (packages and interfaces excluded): a one-line
    assignment (an expression can be replaced) or an if whose whole condition is on the
    line, outside initial blocks, elaboration checks and reset branches (a reset value is
    one constant that matters only after a reset; the draw aims at the logic that runs)."""
    out = []
    for unit in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        folder = os.path.join(ROOT, "rtl", unit)
        if not os.path.isdir(folder) or unit in ("pkg", "if"):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            rel = "rtl/%s/%s" % (unit, name)
            in_initial = False
            in_reset = False
            for n, line in enumerate(open(os.path.join(ROOT, rel)), 1):
                code = line.split("//", 1)[0]
                if RESET_IF_RE.match(code):
                    in_reset = "begin" in code
                    continue
                if in_reset:
                    in_reset = not re.match(r"^\s*end\b", code)
                    continue
                if re.match(r"^\s*initial\b", code):
                    in_initial = True
                if in_initial:
                    if re.match(r"^\s*end\b", code) or code.rstrip().endswith(";") and \
                            "begin" not in line:
                        in_initial = False
                    continue
                if SKIP_RE.search(code):
                    continue
                match = IF_RE.match(line)
                if match and balanced(match.group(3)):
                    if match.group(5):
                        continue  # a generate if (named block): fixed at elaboration
                    kind = "control" if CONTROL_RE.search(match.group(3)) else "datapath"
                    out.append((rel, n, kind, line.strip()))
                    continue
                if ASSIGN_RE.match(line) and balanced(code):
                    lhs = re.split(r"<=|=", code, 1)[0].replace("assign", "")
                    lhs = re.sub(r"\[.*", "", lhs)
                    kind = "control" if CONTROL_RE.search(lhs) else "datapath"
                    out.append((rel, n, kind, line.strip()))
    return out


def read_table():
    rows = []
    path = os.path.join(ROOT, TABLE)
    for n, raw in enumerate(open(path), 1):
        line = raw.rstrip("\n")
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            if fields != COLUMNS:
                raise SystemExit("%s:%d: columns must be %s" % (TABLE, n, " ".join(COLUMNS)))
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit("%s:%d: %d fields, expected %d" % (TABLE, n, len(fields),
                                                                len(COLUMNS)))
        row = dict(zip(COLUMNS, fields))
        row["id"] = int(row["id"])
        row["line"] = int(row["line"])
        row["where"] = "%s:%d" % (TABLE, n)
        if row["class"] not in ("control", "datapath"):
            raise SystemExit("%s: class must be control or datapath" % row["where"])
        if row["config"] not in ("main", "smallest"):
            raise SystemExit("%s: config must be main or smallest" % row["where"])
        rows.append(row)
    ids = [r["id"] for r in rows]
    if len(set(ids)) != len(ids) or 0 in ids:
        raise SystemExit("%s: mutant ids must be unique and non-zero" % TABLE)
    return rows


def locate(row, lines):
    """Index of the recorded line if its text is the old text, else of the one line within
    NEAR of it whose text is."""
    if 0 < row["line"] <= len(lines) and lines[row["line"] - 1].strip() == row["old"]:
        return row["line"] - 1
    lo = max(0, row["line"] - 1 - NEAR)
    hi = min(len(lines), row["line"] + NEAR)
    hits = [i for i in range(lo, hi) if lines[i].strip() == row["old"]]
    if len(hits) != 1:
        raise SystemExit("%s: mutant %d: old text %r found %d times within %d lines of %s:%d; "
                         "the RTL moved: draw this mutant again" % (
                             row["where"], row["id"], row["old"], len(hits), NEAR,
                             row["file"], row["line"]))
    return hits[0]


ASSIGN_PARTS = re.compile(r"^((?:assign\s+)?[\w.\[\]:+\-*' ]+?\s*(?:<=|=)(?!=)\s*)(.*?);"
                          r"(\s*(?://.*)?)$")
IF_PARTS = re.compile(r"^((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*(?:begin)?\s*(?://.*)?)$")


def schema(row, line):
    """The schema of one mutant on its source line: the old and new texts must be the same
    assignment with another right side, or the same if with another condition."""
    indent = line[:len(line) - len(line.lstrip())]
    sel = "(idl_mut_pkg::mutant_sel == %d)" % row["id"]
    for parts in (ASSIGN_PARTS, IF_PARTS):
        old = parts.match(row["old"])
        new = parts.match(row["new"])
        if old and new and old.group(1) == new.group(1) and (
                parts is ASSIGN_PARTS or old.group(3) == new.group(3)):
            if parts is ASSIGN_PARTS:
                return "%s%s(%s ? (%s) : (%s));%s" % (indent, old.group(1), sel, new.group(2),
                                                      old.group(2), old.group(3))
            return "%s%s(%s ? (%s) : (%s))%s" % (indent, old.group(1), sel, new.group(2),
                                                 old.group(2), old.group(3))
    raise SystemExit("%s: mutant %d: old and new text are not the same assignment with another "
                     "right side or the same if with another condition" % (row["where"],
                                                                           row["id"]))


def find_test(name):
    tests = run_tests.read_lists("dv/*/tests.list")
    for t in tests:
        if t["name"] == name:
            if t["status"] != "pass":
                raise SystemExit("mutants: killing test %s is listed %s, not pass" % (
                    name, t["status"]))
            return t
    raise SystemExit("mutants: killing test %s is in no dv/*/tests.list" % name)


PKG = """// Mutant selection of this copy of rtl/ (dv/mutants/mutants.py): not part of the product.
package idl_mut_pkg;
  int unsigned mutant_sel;  // 0: no mutant; K: mutant K of dv/mutants/mutants.tsv
endpackage
"""
INIT = """// Sets idl_mut_pkg::mutant_sel from +MUTANT=K, bound into every mutated module.
module idl_mut_init;
  initial begin
    if (!$value$plusargs("MUTANT=%d", idl_mut_pkg::mutant_sel)) idl_mut_pkg::mutant_sel = 0;
  end
endmodule
"""


def make_copy(group_dir, rows):
    """A root for one bench and configuration: rtl/ copied with the schema of its mutants,
    dv/ and cfg/ linked, the test programs linked."""
    if os.path.exists(group_dir):
        shutil.rmtree(group_dir)
    os.makedirs(os.path.join(group_dir, "build"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(group_dir, "rtl"))
    for name in ("dv", "cfg"):
        os.symlink(os.path.join(ROOT, name), os.path.join(group_dir, name))
    cases = os.path.join(ROOT, "build", "cases")
    os.symlink(cases, os.path.join(group_dir, "build", "cases"))
    modules = set()
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for rel, file_rows in by_file.items():
        path = os.path.join(group_dir, rel)
        lines = open(path).read().split("\n")
        for row in file_rows:
            i = locate(row, lines)
            lines[i] = schema(row, lines[i])
        text = "\n".join(lines)
        with open(path, "w") as out:
            out.write(text)
        modules.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    with open(os.path.join(group_dir, "rtl", "idl_mut_pkg.sv"), "w") as out:
        out.write(PKG)
    with open(os.path.join(group_dir, "rtl", "idl_mut_init.sv"), "w") as out:
        out.write(INIT)
        for m in sorted(modules):
            out.write("bind %s idl_mut_init u_idl_mut_init ();\n" % m)


def verdict(log, rc):
    text = open(log, errors="replace").read()
    if rc == -1 or "runner: wall-clock time-out" in text:
        return "timeout"
    lines = text.splitlines()[1:]
    if rc == 0 and "TEST PASSED" in lines and not any(l.startswith("TEST FAILED")
                                                      for l in lines):
        return "pass"
    return "fail"


def run_campaign(opts):
    rows = read_table()
    if opts.ids:
        keep = {int(x) for x in opts.ids.split(",")}
        rows = [r for r in rows if r["id"] in keep]
    for row in rows:
        lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
        schema(row, lines[locate(row, lines)])
    groups = {}
    for row in rows:
        if not opts.try_tests and row["waiver"] not in ("", "-") and row["test"] == "-":
            continue
        t = find_test(row["test"] if not opts.try_tests else opts.try_tests.split(",")[0])
        if opts.try_tests:
            t = dict(t, config=row["config"])
            t["tb"] = opts.try_tb or t["tb"]
        if t["config"] != row["config"]:
            raise SystemExit("%s: test %s runs in %s, the table says %s" % (
                row["where"], t["name"], t["config"], row["config"]))
        row["t"] = t
        groups.setdefault((t["tb"], t["config"]), []).append(row)
    build_root = os.path.join(ROOT, opts.build)
    os.makedirs(build_root, exist_ok=True)
    flags = list(run_tests.VERILATOR_FLAGS)
    results = {}
    start = time.time()
    cpu_total = 0.0
    for (tb, config), grp in sorted(groups.items()):
        gdir = os.path.join(build_root, "%s_%s" % (tb, config))
        if not (opts.reuse and os.path.isdir(gdir)):
            make_copy(gdir, grp)
        run_tests.ROOT = gdir
        run_tests.BUILD_DIR = "build"
        run_tests.VERILATOR_FLAGS[:] = flags + ["rtl/idl_mut_pkg.sv", "rtl/idl_mut_init.sv"]
        os.environ["CCACHE_DIR"] = os.path.join(build_root, "ccache")
        ok, log, vcpu, ccpu = run_tests.build(tb, config, opts.jobs)
        cpu_total += vcpu + ccpu
        print("BUILD %-6s %-24s %d mutant(s), verilate %.1fs compile %.1fs CPU" % (
            "ok" if ok else "FAILED", tb + "/" + config, len(grp), vcpu, ccpu))
        if not ok:
            print("mutants: build failed, log %s" % os.path.relpath(log, ROOT))
            for row in grp:
                results[row["id"]] = ("build failed", None)
            continue
        for row in grp:
            tries = [row["t"]]
            if opts.try_tests:
                tries = [t for t in run_tests.read_lists("dv/*/tests.list")
                         if t["name"] in opts.try_tests.split(",") and t["status"] == "pass"
                         and (t["tb"], t["config"]) == (tb, config)]
                tries.sort(key=lambda t: opts.try_tests.split(",").index(t["name"]))
            for cand in tries:
                outcome = []
                for sel in (0, row["id"]):
                    t = dict(cand)
                    t["name"] = "%s_mut%d" % (t["name"], sel)
                    t["args"] = list(t["args"]) + ["+MUTANT=%d" % sel]
                    run_tests.RUN_TIMEOUT_S = opts.timeout
                    passed, secs, cpu, tlog, _ = run_tests.run(t)
                    cpu_total += cpu
                    v = verdict(tlog, 0 if passed else (-1 if secs >= opts.timeout else 1))
                    outcome.append((v, secs, cpu, os.path.relpath(tlog, ROOT)))
                results[row["id"]] = ("ran", outcome)
                if opts.try_tests:
                    print("TRY %3d %-32s unmutated %s, mutant %s" % (
                        row["id"], cand["name"], outcome[0][0], outcome[1][0]))
                    sys.stdout.flush()
                    if outcome[1][0] == "fail":
                        break
    run_tests.ROOT = ROOT
    passed = failed = 0
    print("\n== mutants: id class file:line test config | unmutated | mutant ==")
    for row in rows:
        res = results.get(row["id"])
        waived = row["waiver"] not in ("", "-")
        if res is None:
            status = "WAIVED" if waived else "NOT RUN"
            detail = row["waiver"]
        elif res[0] != "ran":
            status = "ERROR"
            detail = res[0]
        else:
            (v0, s0, _, l0), (v1, s1, _, l1) = res[1]
            if v0 != "pass":
                status = "ERROR"
                detail = "unmutated run %s (%s)" % (v0, l0)
            elif v1 == "fail":
                status = "KILLED"
                detail = "%.0fs / %.0fs" % (s0, s1)
            elif v1 == "timeout":
                status = "WAIVED" if waived else "TIMEOUT"
                detail = "wall-clock time-out is no kill (%s)" % l1
            else:
                status = "WAIVED" if waived else "SURVIVED"
                detail = row["waiver"] if waived else l1
        good = status in ("KILLED", "WAIVED")
        passed += good
        failed += not good
        print("%-8s %3d %-8s %s:%d %s %s  %s" % (status, row["id"], row["class"], row["file"],
                                                 row["line"], row["test"], row["config"],
                                                 detail))
    n_waived = sum(1 for r in rows if r["waiver"] not in ("", "-"))
    if n_waived > 2:
        print("mutants: %d waivers, at most two allowed" % n_waived)
        failed += 1
    print("mutants: CPU seconds %.0f (%.1f min on 2 cores), wall %.0f s" % (
        cpu_total, cpu_total / 120, time.time() - start))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def candidates(opts):
    """For each mutant, the tests whose coverage data (a run of make test, which builds with
    coverage) show its line executed, cheapest first by dv/run_cost.txt: where to look for
    the killing test."""
    rows = read_table()
    want = {}
    for row in rows:
        want.setdefault(row["file"], set()).add(row["line"])
    cost = run_tests.read_costs(run_tests.read_lists("dv/*/tests.list"))
    tests = {t["name"]: t for t in run_tests.read_lists("dv/*/tests.list")}
    hits = {}
    for name, t in tests.items():
        dat = os.path.join(ROOT, opts.build, t["config"], "coverage", name + ".dat")
        if not os.path.exists(dat):
            continue
        for raw in open(dat, encoding="utf-8", errors="replace"):
            m = re.match(r"C '\x01f\x02(rtl/[^\x01]+)\x01l\x02(\d+)(.*)' (\d+)$", raw)
            if not m or m.group(1) not in want or m.group(4) == "0":
                continue
            span = re.search(r"\x01S\x02([\d,\-]+)", m.group(3))
            lines = {int(m.group(2))}
            if span:
                for part in span.group(1).split(","):
                    lo, _, hi = part.partition("-")
                    lines.update(range(int(lo), int(hi or lo) + 1))
            for n in lines & want[m.group(1)]:
                hits.setdefault((m.group(1), n), set()).add(name)
    for row in rows:
        names = sorted(hits.get((row["file"], row["line"]), set()),
                       key=lambda n: (tests[n]["tb"] == "tb_dts", cost[n]))
        print("%3d %s:%d  %s" % (row["id"], row["file"], row["line"], " ".join(
            "%s(%s,%.0f)" % (n, tests[n]["config"][0], cost[n]) for n in names[:opts.n])))
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = ap.add_subparsers(dest="cmd", required=True)
    sub.add_parser("eligible", help="list the eligible lines")
    rp = sub.add_parser("run", help="build the schemata and run the killing tests")
    rp.add_argument("--build", default="build/mutants", help="build folder, relative to root")
    rp.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    rp.add_argument("--ids", default="", help="comma-separated mutant ids (default all)")
    rp.add_argument("--timeout", type=int, default=1200, help="wall-clock seconds per run")
    rp.add_argument("--try-tests", default="", help="while choosing killing tests: tests to "
                    "try in turn on each mutant (those of its bench and configuration)")
    rp.add_argument("--reuse", action="store_true", help="while choosing killing tests: keep "
                    "the copies and builds already in the build folder")
    rp.add_argument("--try-tb", default="", help="with --try-tests: the bench of the mutants")
    cp = sub.add_parser("candidates", help="tests that execute each mutant's line")
    cp.add_argument("--build", default="build", help="build folder of a make test run")
    cp.add_argument("-n", type=int, default=8, help="tests shown per mutant")
    opts = ap.parse_args()
    if opts.cmd == "candidates":
        return candidates(opts)
    if opts.cmd == "eligible":
        for rel, n, kind, text in eligible():
            print("%s:%d %s %s" % (rel, n, kind, text))
        return 0
    return run_campaign(opts)


if __name__ == "__main__":
    sys.exit(main())
