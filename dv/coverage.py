#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over the whole test suite (make coverage).

Builds every bench of dv/*/tests.list with Verilator's --coverage-line added to the runner's
flags (--coverage-user is on there already), runs the suite in both configurations through
dv/run_tests.py, merges the per-run data files with verilator_coverage and reports, from the
merged file, per RTL unit (rtl/<unit>/) and in total:
  lines     source lines inside Verilator's points (statement blocks and decision arms); a
            line is covered when a point that spans it was entered
  branches  decision arms: every arm of an if/else-if/else chain (an implied empty else
            included), both arms of every ?: operator, every case item (default included)
Points are merged over instances, parameterizations and benches by source position. Only files
under rtl/ count. dv/coverage/exclusions.txt removes points, each rule with a reason; the
covergroup bins (--coverage-user) are reported per covergroup, and the test plan's cover-point
paragraphs that name no covergroup file are listed. Exits non-zero when the suite fails, a
section is missing or empty, a line of the data or exclusion file does not parse, or the total
line or branch figure is below the target.
"""
import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
TARGET_PCT = 90.0
EXCLUSIONS = "dv/coverage/exclusions.txt"
TESTPLAN = "doc/testplan.rst"
TESTPLAN_MAP = "dv/coverage/testplan_map.txt"
BIN_EXCLUSIONS = "dv/coverage/bin_exclusions.txt"


def fail(msg):
    print("coverage: " + msg)
    sys.exit(1)


def run_suite(build, jobs, lists, keep, name_filter):
    """Run the suite with line coverage on; return the runner's exit status."""
    import run_tests
    if not isinstance(getattr(run_tests, "VERILATOR_FLAGS", None), list) or \
            not hasattr(run_tests, "main"):
        fail("dv/run_tests.py has no VERILATOR_FLAGS list or main(): cannot add --coverage-line")
    if "--coverage-line" not in run_tests.VERILATOR_FLAGS:
        run_tests.VERILATOR_FLAGS.append("--coverage-line")
    if not keep:
        for old in glob.glob(os.path.join(ROOT, build, "*", "coverage", "*.dat")):
            os.remove(old)
    sys.argv = ["run_tests.py", "--build", build, "-j", str(jobs), "--config", "all",
                "--lists", lists]
    if name_filter:
        sys.argv += ["--filter", name_filter]
    sys.stdout.flush()
    return run_tests.main()


def missing_data(build, lists, name_filter):
    """Tests of the lists without a data file: an xfail run that stopped on its error writes
    none (noted); a pass run without one fails the report."""
    import run_tests
    tests = run_tests.read_lists(lists)
    if name_filter:
        tests = [t for t in tests if re.search(name_filter, t["name"])]
    missing = []
    for t in tests:
        dat = os.path.join(ROOT, build, t["config"], "coverage", t["name"] + ".dat")
        if not os.path.exists(dat):
            missing.append(t)
    print("coverage: %d of %d listed runs have a data file" % (len(tests) - len(missing),
                                                               len(tests)))
    for t in missing:
        print("coverage: no data file of %s (%s, %s)" % (t["name"], t["config"], t["status"]))
    return [t["name"] for t in missing if t["status"] != "xfail"]


def merge(build, lists, name_filter):
    """Merges the data files of the listed runs only: a file left by a run that is no longer
    listed (renamed, moved to another list) is not counted."""
    import run_tests
    tests = run_tests.read_lists(lists)
    if name_filter:
        tests = [t for t in tests if re.search(name_filter, t["name"])]
    dats = [os.path.join(ROOT, build, t["config"], "coverage", t["name"] + ".dat")
            for t in tests]
    dats = sorted(d for d in dats if os.path.exists(d))
    if not dats:
        fail("no coverage data files of the listed runs under %s/*/coverage" % build)
    merged = os.path.join(ROOT, build, "coverage_merged.dat")
    cmd = ["verilator_coverage", "--write", merged] + dats
    if subprocess.call(cmd, cwd=ROOT) != 0 or not os.path.exists(merged):
        fail("verilator_coverage --write failed")
    info = os.path.join(ROOT, build, "coverage_merged.info")
    if subprocess.call(["verilator_coverage", "--write-info", info, merged], cwd=ROOT) != 0:
        fail("verilator_coverage --write-info failed")
    return merged, len(dats)


def parse_dat(path):
    """Return the points of a Verilator coverage file as dicts of their keys plus 'count'."""
    points = []
    lines = open(path, encoding="utf-8", errors="replace").read().split("\n")
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        fail("%s: not a Verilator coverage file" % path)
    for n, line in enumerate(lines[1:], 2):
        if not line:
            continue
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            fail("%s:%d: cannot parse: %r" % (path, n, line[:80]))
        point = {}
        for field in match.group(1).split("\x01")[1:]:
            key, sep, value = field.partition("\x02")
            if not sep:
                fail("%s:%d: cannot parse field %r" % (path, n, field[:40]))
            point[key] = value
        for key in ("f", "l", "page"):
            if key not in point:
                fail("%s:%d: point without %s" % (path, n, key))
        point.setdefault("t", "")
        point["count"] = int(match.group(2))
        points.append(point)
    return points


# Comments ('o') of Verilator's line and branch points: a statement block, or one arm of a
# decision (if/else-if/else chain, ?: operator, case item). Any other comment fails the report.
BLOCK_KINDS = ("block",)
ARM_KINDS = ("if", "else", "elsif", "cond_then", "cond_else", "case")


def span_lines(point):
    """Source lines of a point: its S field (e.g. '117,119,126-131'); an implied empty else
    has none."""
    lines = set()
    if not point.get("S"):
        return lines
    for part in point["S"].split(","):
        lo, _, hi = part.partition("-")
        lines.update(range(int(lo), int(hi or lo) + 1))
    return lines


def read_exclusions(path):
    """Rules: '<file glob> <selector> [kind=<k>,...] <reason>'; selector L<a>-<b>, L<a>, or
    /<regex>/; kind limits the rule to points of those kinds (block, if, else, ...)."""
    rules = []
    for n, raw in enumerate(open(os.path.join(ROOT, path)), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+)\s+(L\d+(?:-\d+)?|/.+?/)\s+(?:kind=(\S+)\s+)?(\S.*)$", line)
        if not match:
            fail("%s:%d: cannot parse (file selector [kind=...] reason): %s" % (path, n, line))
        glob_pat, sel, kinds, reason = match.groups()
        rule = dict(glob=glob_pat, reason=reason, where="%s:%d" % (path, n), hits=0, taken=0,
                    kinds=kinds.split(",") if kinds else None)
        for kind in rule["kinds"] or []:
            if kind not in BLOCK_KINDS + ARM_KINDS:
                fail("%s:%d: unknown point kind %r" % (path, n, kind))
        if sel.startswith("L"):
            lo, _, hi = sel[1:].partition("-")
            rule["lines"] = (int(lo), int(hi or lo))
        else:
            rule["regex"] = re.compile(sel[1:-1])
        rules.append(rule)
    return rules


class Source:
    """Source text of the RTL files, read once."""

    def __init__(self):
        self.text = {}

    def line(self, path, n):
        if path not in self.text:
            self.text[path] = open(os.path.join(ROOT, path)).read().split("\n")
        lines = self.text[path]
        return lines[n - 1] if 0 < n <= len(lines) else ""


def excluded(point, rules, src):
    """The rule that removes a point: L on the point's own line, a regex on the source lines
    of its span (a point with no span, an implied empty else, matches no regex)."""
    line = int(point["l"])
    text = None
    for rule in rules:
        if not fnmatch.fnmatch(point["f"], rule["glob"]):
            continue
        if rule["kinds"] and point.get("o") not in rule["kinds"]:
            continue
        if "lines" in rule:
            if rule["lines"][0] <= line <= rule["lines"][1]:
                return rule
            continue
        if text is None:
            text = "\n".join(src.line(point["f"], n) for n in sorted(span_lines(point)))
        if rule["regex"].search(text):
            return rule
    return None


def is_branch(point):
    return point.get("o") in ARM_KINDS


def code_report(points, rules):
    """Per-unit line and branch figures over rtl/; returns (lines, branches) totals."""
    src = Source()
    # Merge instances, parameterizations and benches by source position.
    merged = {}
    for p in points:
        if not p["f"].startswith("rtl/") or p["t"] not in ("line", "branch"):
            continue
        if p.get("o") not in BLOCK_KINDS + ARM_KINDS:
            fail("%s:%s: point of unknown kind %r" % (p["f"], p["l"], p.get("o")))
        key = (p["f"], int(p["l"]), p.get("n", ""), p["t"], p.get("o", ""))
        if key in merged:
            merged[key]["count"] += p["count"]
        else:
            merged[key] = dict(p)
    if not merged:
        fail("no line or branch point of an rtl/ file in the merged data")
    kept = []
    for key in sorted(merged):
        p = merged[key]
        rule = excluded(p, rules, src)
        if rule:
            rule["hits"] += 1
            rule["taken"] += p["count"] > 0
        else:
            kept.append(p)
    # Lines: a line counts once, covered when any block or arm spanning it was entered.
    line_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    holes = collections.defaultdict(list)
    for p in kept:
        unit = p["f"].split("/")[1]
        for n in span_lines(p):
            line_hit[p["f"]][n] = line_hit[p["f"]].get(n, False) or p["count"] > 0
        if is_branch(p):
            branches[unit][1] += 1
            branches[unit][0] += p["count"] > 0
        if p["count"] == 0:
            holes[p["f"]].append(p)
    units = collections.defaultdict(lambda: [0, 0])
    for f, hits in line_hit.items():
        unit = f.split("/")[1]
        units[unit][1] += len(hits)
        units[unit][0] += sum(hits.values())

    print("\n== coverage: lines and branches per RTL unit ==")
    print("%-10s %14s %8s %14s %8s" % ("unit", "lines", "%", "branches", "%"))
    tot_l = [0, 0]
    tot_b = [0, 0]
    for unit in sorted(set(units) | set(branches)):
        lc, lt = units[unit]
        bc, bt = branches[unit]
        tot_l = [tot_l[0] + lc, tot_l[1] + lt]
        tot_b = [tot_b[0] + bc, tot_b[1] + bt]
        print("%-10s %6d / %-6d %7.1f%% %6d / %-6d %7.1f%%" % (unit, lc, lt, pct(lc, lt),
                                                            bc, bt, pct(bc, bt)))
    print("%-10s %6d / %-6d %7.1f%% %6d / %-6d %7.1f%%" % ("total", tot_l[0], tot_l[1],
                                                        pct(*tot_l), tot_b[0], tot_b[1],
                                                        pct(*tot_b)))

    print("\n== coverage: per RTL file (lines, branches, points not hit) ==")
    files = sorted(set(line_hit) | set(holes))
    for f in files:
        hits = line_hit.get(f, {})
        fb = [p for p in kept if p["f"] == f and is_branch(p)]
        print("%-40s lines %5d/%-5d branches %5d/%-5d not hit %d" % (
            f, sum(hits.values()), len(hits), sum(p["count"] > 0 for p in fb), len(fb),
            len(holes.get(f, []))))

    print("\n== coverage: points not hit (file:line kind) ==")
    for f in files:
        for p in sorted(holes.get(f, []), key=lambda p: int(p["l"])):
            print("%s:%s %s %s" % (f, p["l"], p["t"], p.get("o", "")))

    print("\n== coverage: exclusions (points removed, of them hit) ==")
    for rule in rules:
        print("%-28s %3d (%d hit)  %s" % (rule["where"], rule["hits"], rule["taken"],
                                          rule["reason"]))
        if rule["hits"] == 0:
            print("coverage: exclusion %s removes no point" % rule["where"])
            return None
        if rule["taken"]:
            # Every reason in the file says that the points are never hit (unreachable, or
            # not counted by the tool): a hit point shows the reason is wrong.
            print("coverage: exclusion %s removes points that were hit" % rule["where"])
            return None
    return tot_l, tot_b, files


def pct(covered, total):
    return 100.0 * covered / total if total else 0.0


def unmeasured_rtl(files):
    """RTL sources with no coverage point at all (never elaborated, or no procedural code)."""
    listed = set(files)
    out = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "*", "*.sv"))):
        rel = os.path.relpath(path, ROOT)
        if rel not in listed:
            out.append(rel)
    return out


def covergroup_report(points, bin_rules):
    """Covergroup bins (--coverage-user, page v_covergroup/<group>) per covergroup type: a bin
    is hit when any instance hit it in any run; ignore, illegal and default bins are not
    counted. Returns {group: [hit, total, files, unhit bins]}."""
    bins = {}
    files = collections.defaultdict(set)
    for p in points:
        page = p["page"]
        if not page.startswith("v_covergroup/") or p.get("bin_type"):
            continue
        # Covergroups of the same name in different files are different groups.
        group = "%s:%s" % (os.path.basename(p["f"]),
                           re.sub(r"^__vlAnonCG_", "", page.split("/", 1)[1]))
        hier = p.get("h", "").split(".")
        if len(hier) < 2:
            fail("covergroup point without coverpoint and bin in its hierarchy: %r" % p)
        key = (group, hier[-2], p.get("bin", hier[-1]))
        bins[key] = bins.get(key, 0) + p["count"]
        files[group].add(p["f"])
    groups = {}
    for (group, cpt, binname), count in sorted(bins.items()):
        entry = groups.setdefault(group, [0, 0, files[group], []])
        name = "%s.%s" % (cpt, binname)
        rule = next((r for r in bin_rules if r["group"] == group and r["regex"].fullmatch(name)),
                    None)
        if rule:
            rule["hits"] += 1
            rule["taken"] += count > 0
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            entry[3].append(name)
    return groups


def read_bin_exclusions(path):
    """Rules: '<covergroup file>:<covergroup> <regex on coverpoint.bin> <reason>': bins that
    the specification makes unreachable, left out of the totals."""
    rules = []
    for n, raw in enumerate(open(os.path.join(ROOT, path)), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+:\S+)\s+(\S+)\s+(\S.*)$", line)
        if not match:
            fail("%s:%d: cannot parse (<file>:<covergroup> <regex> reason): %s" % (path, n, line))
        rules.append(dict(group=match.group(1), regex=re.compile(match.group(2)),
                          reason=match.group(3), where="%s:%d" % (path, n), hits=0, taken=0))
    return rules


def cover_properties(points):
    """SVA cover properties (--coverage-user, page v_user/...): per file, hit / total."""
    props = {}
    for p in points:
        if p["page"].startswith("v_user/"):
            key = (p["f"], int(p["l"]), p.get("n", ""))
            props[key] = props.get(key, 0) + p["count"]
    out = collections.defaultdict(lambda: [0, 0, []])
    for (f, line, _), count in sorted(props.items()):
        out[f][1] += 1
        if count:
            out[f][0] += 1
        else:
            out[f][2].append(line)
    return out


def testplan_points():
    """Cover-point items of the test plan: the bullets of its 'Cover points' section, of a
    paragraph 'Cover points ...:' and the paragraphs that start with 'Cover points'; each
    with the ``names`` it quotes."""
    path = os.path.join(ROOT, TESTPLAN)
    if not os.path.exists(path):
        fail("no %s" % TESTPLAN)
    lines = open(path).read().split("\n")
    blocks = []
    start = None
    for i, line in enumerate(lines + [""]):
        if line.strip() and start is None:
            start = i
        elif not line.strip() and start is not None:
            blocks.append((start, lines[start:i]))
            start = None
    items = []
    section = ""
    bullets_next = False
    for start, block in blocks:
        if len(block) >= 2 and re.match(r"^[-=~^]{3,}$", block[1]):
            section = block[0].strip()
            bullets_next = False
            block = block[2:]
            start += 2
            if not block:
                continue
        first = block[0]
        if re.match(r"^(\*\*)?Cover points", first):
            text = " ".join(l.strip() for l in block)
            bullets_next = text.endswith(":")
            if not bullets_next:
                items.append((start + 1, text))
            continue
        if (section == "Cover points" or bullets_next) and first.startswith("* "):
            for n, line in enumerate(block):
                if line.startswith("* "):
                    items.append((start + n + 1, line[2:].strip()))
                else:
                    items[-1] = (items[-1][0], items[-1][1] + " " + line.strip())
            continue
        bullets_next = False
    out = []
    for lineno, text in items:
        out.append((lineno, text, set(re.findall(r"``([^`]+)``", text))))
    if not out:
        fail("no cover-point item found in %s" % TESTPLAN)
    return out


def read_testplan_map(groups):
    mapping = {}
    for n, raw in enumerate(open(os.path.join(ROOT, TESTPLAN_MAP)), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        start, sep, names = line.partition(" = ")
        if not sep or not names.split():
            fail("%s:%d: cannot parse (<start> = <file>:<covergroup> ...): %s" % (
                TESTPLAN_MAP, n, line))
        for name in names.split():
            if name not in groups:
                fail("%s:%d: no bins of covergroup %s in the data" % (TESTPLAN_MAP, n, name))
        mapping[start.strip()] = set(names.split())
    return mapping


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--build", default="build/coverage", help="build folder, relative to root")
    ap.add_argument("-j", "--jobs", type=int, default=min(3, os.cpu_count() or 2))
    ap.add_argument("--no-run", action="store_true",
                    help="report from the data files of an earlier run in the build folder")
    ap.add_argument("--lists", default="dv/*/tests.list",
                    help="test lists to run (comma-separated globs; default the whole suite)")
    ap.add_argument("--filter", default="", help="regular expression on test names")
    ap.add_argument("--keep-data", action="store_true",
                    help="keep the data files of earlier runs (a suite run in parts)")
    opts = ap.parse_args()

    suite_rc = 0
    if not opts.no_run:
        suite_rc = run_suite(opts.build, opts.jobs, opts.lists, opts.keep_data, opts.filter)
    lost = missing_data(opts.build, opts.lists, opts.filter)
    merged, ndat = merge(opts.build, opts.lists, opts.filter)
    points = parse_dat(merged)
    print("coverage: %d data files merged into %s, %d points" % (
        ndat, os.path.relpath(merged, ROOT), len(points)))
    rules = read_exclusions(EXCLUSIONS)
    result = code_report(points, rules)
    if result is None:
        return 1
    tot_l, tot_b, files = result

    print("\n== coverage: RTL files with no coverage point ==")
    unelaborated = []
    for rel in unmeasured_rtl(files):
        code = re.sub(r"//.*", "", open(os.path.join(ROOT, rel)).read())
        if re.search(r"\balways(_ff|_comb|_latch)?\b", code):
            kind = "PROCEDURAL BLOCKS, NOT ELABORATED IN ANY BENCH"
            unelaborated.append(rel)
        elif re.search(r"\bfunction\b", code):
            kind = "package functions: Verilator 5.052 inserts no point in them (not measured)"
        else:
            kind = "declarations, instances and continuous assignments only"
        print("%-40s %s" % (rel, kind))

    bin_rules = read_bin_exclusions(BIN_EXCLUSIONS)
    groups = covergroup_report(points, bin_rules)
    print("\n== coverage: covergroup bins hit / total (merged over instances and runs) ==")
    if not groups:
        fail("no covergroup point in the merged data")
    stems = {}
    for name in sorted(groups):
        hit, total, files, unhit = groups[name]
        print("%-36s %5d / %-5d %6.1f%%  %s" % (name, hit, total, pct(hit, total),
                                               " ".join(sorted(files))))
        for f in files:
            stems.setdefault(os.path.splitext(os.path.basename(f))[0], set()).add(name)
            stems.setdefault(f, set()).add(name)
            stems.setdefault(os.path.basename(os.path.dirname(f)), set()).add(name)
    print("\n== coverage: covergroup bins not hit ==")
    for name in sorted(groups):
        if groups[name][3]:
            print("%s: %s" % (name, " ".join(groups[name][3])))

    print("\n== coverage: covergroup bin exclusions (bins removed, of them hit) ==")
    bins_ok = True
    for rule in bin_rules:
        print("%-34s %-26s %3d (%d hit)  %s" % (rule["where"], rule["group"], rule["hits"],
                                                rule["taken"], rule["reason"]))
        if rule["hits"] == 0:
            print("coverage: bin exclusion %s removes no bin" % rule["where"])
            bins_ok = False
        if rule["taken"]:
            print("coverage: bin exclusion %s removes bins that were hit" % rule["where"])
            bins_ok = False
    tot_bins = [sum(g[0] for g in groups.values()), sum(g[1] for g in groups.values())]
    print("coverage: covergroup bins %d / %d hit (%.1f %%), %d excluded" % (
        tot_bins[0], tot_bins[1], pct(*tot_bins), sum(r["hits"] for r in bin_rules)))

    print("\n== coverage: SVA cover properties hit / total ==")
    for f, (hit, total, unhit) in sorted(cover_properties(points).items()):
        print("%-40s %3d / %-3d not hit at lines %s" % (f, hit, total,
                                                       ",".join(map(str, unhit)) or "-"))

    print("\n== coverage: test plan cover points (%s) and their covergroups ==" % TESTPLAN)
    mapping = read_testplan_map(groups)
    used = set()
    no_group = 0
    for lineno, text, names in testplan_points():
        linked = set()
        for name in names:
            linked |= stems.get(name, set())
            linked |= {g for g in groups if g.split(":")[1] == name}
            bench = re.match(r"tb_(\w+)$", name)
            if bench:
                linked |= stems.get(bench.group(1), set())
        for start, mapped in mapping.items():
            if text.startswith(start):
                linked |= mapped
                used.add(start)
        if linked:
            hit = sum(groups[g][0] for g in linked)
            total = sum(groups[g][1] for g in linked)
            print("%s:%d  %-48s %5d / %-5d bins in %s" % (
                TESTPLAN, lineno, text[:48], hit, total, " ".join(sorted(linked))))
        else:
            no_group += 1
            print("%s:%d  %-48s NO COVERGROUP" % (TESTPLAN, lineno, text[:48]))
    for start in mapping:
        if start not in used:
            fail("%s: %r matches no cover-point item of %s" % (TESTPLAN_MAP, start, TESTPLAN))
    print("coverage: %d test plan cover-point item(s) with no covergroup" % no_group)

    line_pct = pct(*tot_l)
    branch_pct = pct(*tot_b)
    print("\nFIGURE coverage_line %.1f" % line_pct)
    print("FIGURE coverage_branch %.1f" % branch_pct)
    ok = True
    if lost:
        print("coverage: runs listed as pass left no data file: %s" % " ".join(lost))
        ok = False
    if unelaborated:
        print("coverage: RTL with procedural blocks that no bench elaborates: %s" %
              " ".join(unelaborated))
        ok = False
    if not bins_ok:
        print("coverage: a covergroup bin exclusion removes no bin, or a bin that was hit")
        ok = False
    if suite_rc != 0:
        print("coverage: the test suite failed under coverage (see the runner's lines above)")
        ok = False
    for name, value in (("line", line_pct), ("branch", branch_pct)):
        if value < TARGET_PCT:
            print("coverage: %s coverage %.1f %% is below the %.0f %% target" % (
                name, value, TARGET_PCT))
            ok = False
    print("coverage: %s" % ("PASSED" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
