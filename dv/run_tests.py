#!/usr/bin/env python3
"""Build and run the self-checking testbenches listed in dv/*/tests.list.

Each list line is: <name> <tb> <config> <status> <plusargs...>
  tb      testbench top module; its file list is dv/<dir>/<tb>.f
  config  main or smallest (cfg/<config>.mk gives the -G parameters)
  status  pass, or xfail for a known issue listed in doc/known_issues.rst
A run passes when the simulator exits 0 and prints TEST PASSED. A build failure, a crash, a
time-out or missing output is a failure. xfail runs are reported but do not count as failed;
an xfail run that passes is reported as XPASS. The last line is 'N passed, N failed'.
"""
import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-lint", "-Wno-style", "-Wno-fatal", "--coverage-user",
    # The C++ of a testbench (one file per class and per module part, each reading the
    # precompiled header) is compiled as a few files: about a fifth of the compile time of
    # one file each, and still enough files to compile in parallel.
    "--output-groups", "4",
]
# C++ compile of the verilated model (the runner calls make itself, so that verilation and
# compile are measured apart): -O1 on the code that runs every cycle, -O0 on the constructors
# and initial code that runs once (about a tenth less compile time for tb_dts, no measurable
# run-time cost). With ccache on PATH, the Verilator run-time library, the same in every
# build, is compiled once (cache in the build folder).
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
RUN_TIMEOUT_S = 900
BUILD_DIR = "build"
# Builds at once, and the CPU slots each one compiles with (of the -j slots).
BUILD_THREADS = 2
BUILD_SLOTS = 4
# CPU seconds of each run as last recorded (--record), so that the longest runs start first.
COST_FILE = os.path.join("dv", "run_cost.txt")


def cfg_params(config):
    path = os.path.join(ROOT, "cfg", config + ".mk")
    text = open(path).read().replace("\\\n", " ")
    match = re.search(r"CFG_PARAMS\s*:=\s*(.*)", text)
    if not match:
        raise SystemExit("no CFG_PARAMS in " + path)
    return match.group(1).split()


def read_lists(patterns):
    tests = []
    paths = set()
    for pattern in patterns.split(","):
        paths.update(glob.glob(os.path.join(ROOT, pattern)))
    for path in sorted(paths):
        for lineno, line in enumerate(open(path), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 4 or fields[2] not in ("main", "smallest") or \
                    fields[3] not in ("pass", "xfail"):
                raise SystemExit("%s:%d: cannot parse: %s" % (path, lineno, line))
            tests.append(dict(name=fields[0], tb=fields[1], config=fields[2],
                              status=fields[3], args=fields[4:]))
    return tests


def find_filelist(tb):
    hits = glob.glob(os.path.join(ROOT, "dv", "*", tb + ".f"))
    if len(hits) != 1:
        return None
    return os.path.relpath(hits[0], ROOT)


def call(cmd, out, timeout=None):
    """Run cmd with its output to the open file out. Returns the exit status (-1 on a
    time-out) and the CPU seconds (user + system) of the process and of its children."""
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    expired = threading.Event()

    def expire():
        expired.set()
        proc.kill()

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    if timer:
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (-1 if expired.is_set() else proc.returncode), cpu


def build(tb, config, jobs):
    """Verilate, then compile. Returns ok, the log, and the CPU seconds of each step."""
    mdir = os.path.join(BUILD_DIR, config, tb)
    os.makedirs(os.path.join(ROOT, mdir), exist_ok=True)
    flist = find_filelist(tb)
    log = os.path.join(ROOT, mdir, "build.log")
    if flist is None:
        open(log, "w").write("no unique file list dv/*/%s.f\n" % tb)
        return False, log, 0.0, 0.0
    vcmd = ["verilator"] + VERILATOR_FLAGS + ["-Mdir", mdir, "-f", flist, "--top-module", tb]
    vcmd += ["-G" + p for p in cfg_params(config)]
    ccmd = ["make", "-C", mdir, "-f", "V%s.mk" % tb, "-j", str(jobs)] + MAKE_FLAGS
    if shutil.which("ccache"):
        ccmd.append("OBJCACHE=ccache")
    with open(log, "w") as out:
        out.write(" ".join(vcmd) + "\n")
        out.flush()
        rc, vcpu = call(vcmd, out)
        ccpu = 0.0
        if rc == 0:
            out.write(" ".join(ccmd) + "\n")
            out.flush()
            rc, ccpu = call(ccmd, out)
    ok = rc == 0 and os.path.exists(os.path.join(ROOT, mdir, "V" + tb))
    return ok, log, vcpu, ccpu


def run(test):
    mdir = os.path.join(ROOT, BUILD_DIR, test["config"], test["tb"])
    logdir = os.path.join(ROOT, BUILD_DIR, test["config"], "logs")
    os.makedirs(logdir, exist_ok=True)
    log = os.path.join(logdir, test["name"] + ".log")
    covdir = os.path.join(ROOT, BUILD_DIR, test["config"], "coverage")
    os.makedirs(covdir, exist_ok=True)
    cmd = [os.path.join(mdir, "V" + test["tb"]), "+verilator+rand+reset+2",
           "+verilator+coverage+file+" + os.path.join(covdir, test["name"] + ".dat")]
    cmd += test["args"]
    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        rc, cpu = call(cmd, out, RUN_TIMEOUT_S)
        if rc == -1:
            out.write("\nrunner: wall-clock time-out\n")
    lines = open(log, errors="replace").read().splitlines()[1:]
    passed = rc == 0 and "TEST PASSED" in lines and not any(
        l.startswith("TEST FAILED") for l in lines)
    figures = [l for l in lines if l.startswith("FIGURE ")]
    return passed, time.time() - start, cpu, log, figures


def rel(log):
    return os.path.relpath(log, ROOT) if os.path.isabs(log) else log


def read_costs(tests):
    """Cost of each test: its recorded CPU seconds, else the median of the recorded runs of the
    same testbench and configuration, else a guess that puts the top level first."""
    cost = {}
    path = os.path.join(ROOT, COST_FILE)
    if os.path.exists(path):
        for line in open(path):
            fields = line.split("#", 1)[0].split()
            if len(fields) == 2:
                cost[fields[0]] = float(fields[1])
    known = {}
    for t in tests:
        if t["name"] in cost:
            known.setdefault((t["tb"], t["config"]), []).append(cost[t["name"]])
    for t in tests:
        if t["name"] not in cost:
            same = sorted(known.get((t["tb"], t["config"]), []))
            cost[t["name"]] = same[len(same) // 2] if same else (
                30.0 if t["tb"] == "tb_dts" else 3.0)
    return cost


def write_costs(cost, measured):
    cost.update(measured)
    with open(os.path.join(ROOT, COST_FILE), "w") as out:
        out.write("# CPU seconds of each run of dv/*/tests.list, written by dv/run_tests.py "
                  "--record;\n# used only to start the longest runs first.\n")
        for name in sorted(cost):
            out.write("%s %.1f\n" % (name, cost[name]))


def schedule(tests, cost, jobs):
    """Builds and runs share jobs CPU slots. Builds start first, the costliest first (its
    longest run plus the sum of its runs over the jobs), up to BUILD_THREADS at once, each
    compiling with BUILD_SLOTS slots (its C++ is a few output groups, so one build cannot
    use many more), at most half the slots each; runs take one slot each and start, the costliest first, as soon as their
    build is done and a slot is free that no waiting build has claimed."""
    runs_of = {}
    for t in tests:
        runs_of.setdefault((t["tb"], t["config"]), []).append(t)
    builds = sorted(runs_of, key=lambda key: -(
        max(cost[t["name"]] for t in runs_of[key]) +
        sum(cost[t["name"]] for t in runs_of[key]) / jobs))
    results = {"builds": {}, "runs": {}}
    ready = []
    slots = max(1, jobs)
    per_build = max(1, min(BUILD_SLOTS, slots // 2))
    state = {"busy": 0, "claimed": 0, "builders": 0, "pending": list(builds)}
    cond = threading.Condition()

    def builder():
        while True:
            with cond:
                if not state["pending"]:
                    return
                key = state["pending"].pop(0)
                state["claimed"] += per_build
                while state["busy"] + per_build > slots and state["busy"] > 0:
                    cond.wait()
                state["claimed"] -= per_build
                state["busy"] += per_build
            try:
                outcome = build(key[0], key[1], per_build)
            except OSError as exc:
                outcome = (False, "runner: %s" % exc, 0.0, 0.0)
            with cond:
                state["busy"] -= per_build
                results["builds"][key] = outcome
                if outcome[0]:
                    ready.extend(runs_of[key])
                    ready.sort(key=lambda t: cost[t["name"]])
                cond.notify_all()

    def builders():
        threads = [threading.Thread(target=builder)
                   for _ in range(max(1, min(BUILD_THREADS, len(builds), slots)))]
        for th in threads:
            th.start()
        for th in threads:
            th.join()
        with cond:
            state["builders"] = -1
            cond.notify_all()

    def runner():
        while True:
            with cond:
                while (state["builders"] == 0 and not ready) or (
                        ready and state["busy"] + 1 + state["claimed"] > slots):
                    cond.wait()
                if not ready:
                    return
                test = ready.pop()
                state["busy"] += 1
            try:
                outcome = run(test)
            except OSError as exc:
                outcome = (False, 0.0, 0.0, "runner: %s" % exc, [])
            with cond:
                results["runs"][test["name"]] = outcome
                state["busy"] -= 1
                cond.notify_all()

    threads = [threading.Thread(target=builders)]
    threads += [threading.Thread(target=runner) for _ in range(slots)]
    for th in threads:
        th.start()
    for th in threads:
        th.join()
    return results


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--lists", default="dv/*/tests.list", help="comma-separated globs")
    ap.add_argument("--config", choices=["main", "smallest", "all"], default="all")
    ap.add_argument("--filter", default="", help="regular expression on test names")
    ap.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    ap.add_argument("--build", default="build", help="build folder, relative to the root")
    ap.add_argument("--coverage", action="store_true",
                    help="build with Verilator line and branch coverage too (--coverage-line)"
                    " for dv/coverage.py; the runs, seeds and pass rules are the same")
    ap.add_argument("--record", action="store_true",
                    help="write the measured CPU seconds of the runs into " + COST_FILE)
    opts = ap.parse_args()
    global BUILD_DIR
    BUILD_DIR = opts.build
    os.environ["CCACHE_DIR"] = os.path.join(ROOT, BUILD_DIR, "ccache")

    start = time.time()
    tests = read_lists(opts.lists)
    if opts.config != "all":
        tests = [t for t in tests if t["config"] == opts.config]
    if opts.filter:
        tests = [t for t in tests if re.search(opts.filter, t["name"])]
    if not tests:
        print("runner: no test selected")
        print("0 passed, 1 failed")
        return 1

    if opts.coverage and "--coverage-line" not in VERILATOR_FLAGS:
        VERILATOR_FLAGS.append("--coverage-line")
    # A data file left by an earlier run must not stand in for a run that does not write one.
    for t in tests:
        old = os.path.join(ROOT, BUILD_DIR, t["config"], "coverage", t["name"] + ".dat")
        if os.path.exists(old):
            os.remove(old)

    cost = read_costs(tests)
    results = schedule(tests, cost, opts.jobs)

    passed = failed = xfailed = xpassed = 0
    vcpu_total = ccpu_total = 0.0
    for (tb, config), (ok, log, vcpu, ccpu) in sorted(results["builds"].items()):
        vcpu_total += vcpu
        ccpu_total += ccpu
        print("BUILD %-6s %-24s verilate %6.1fs compile %6.1fs CPU %s" % (
            "ok" if ok else "FAILED", tb + "/" + config, vcpu, ccpu, "" if ok else rel(log)))
    for t in tests:
        if t["name"] not in results["runs"]:
            if t["status"] == "xfail":
                xfailed += 1
                print("XFAIL  %-40s (build failed)" % t["name"])
            else:
                failed += 1
                print("FAIL   %-40s (build failed)" % t["name"])
    runnable = [t for t in tests if t["name"] in results["runs"]]
    run_cpu_total = 0.0
    for t in runnable:
        ok, secs, cpu, log, figures = results["runs"][t["name"]]
        run_cpu_total += cpu
        if t["status"] == "xfail":
            tag = "XPASS" if ok else "XFAIL"
            xpassed += ok
            xfailed += not ok
        else:
            tag = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
        print("%-6s %-40s %-9s %6.1fs %6.1fs CPU %s" % (
            tag, t["name"], t["config"], secs, cpu, "" if ok else rel(log)))
        for f in figures:
            print("       " + f)
    print("known issues: %d listed test(s) failed as expected, %d passed unexpectedly"
          % (xfailed, xpassed))
    total = vcpu_total + ccpu_total + run_cpu_total
    print("CPU seconds: verilate %.0f, compile %.0f, runs %.0f, total %.0f (%.1f min on 2 cores);"
          " wall %.0f s with -j %d" % (vcpu_total, ccpu_total, run_cpu_total, total,
                                        total / 2 / 60, time.time() - start, opts.jobs))
    if opts.record:
        write_costs(cost, {n: r[2] for n, r in results["runs"].items()})
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
