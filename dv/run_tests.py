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
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-lint", "-Wno-style", "-Wno-fatal", "--coverage-user",
    # -O1 on the code that runs every cycle, -O0 on the constructors and initial code that
    # runs once (about a tenth less compile time for tb_dts, no measurable run-time cost).
    "-MAKEFLAGS", "OPT_FAST=-O1", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1",
]
RUN_TIMEOUT_S = 900
BUILD_DIR = "build"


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


def build(tb, config, jobs):
    mdir = os.path.join(BUILD_DIR, config, tb)
    os.makedirs(os.path.join(ROOT, mdir), exist_ok=True)
    flist = find_filelist(tb)
    log = os.path.join(ROOT, mdir, "build.log")
    if flist is None:
        open(log, "w").write("no unique file list dv/*/%s.f\n" % tb)
        return False, log
    cmd = ["verilator"] + VERILATOR_FLAGS + ["-j", str(jobs), "-Mdir", mdir, "-f", flist,
                                             "--top-module", tb]
    cmd += ["-G" + p for p in cfg_params(config)]
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        rc = subprocess.call(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    ok = rc == 0 and os.path.exists(os.path.join(ROOT, mdir, "V" + tb))
    return ok, log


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
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=RUN_TIMEOUT_S)
        text = proc.stdout.decode(errors="replace")
        rc = proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") + "\nrunner: wall-clock time-out\n"
        rc = -1
    open(log, "w").write(" ".join(cmd) + "\n" + text)
    lines = text.splitlines()
    passed = rc == 0 and "TEST PASSED" in lines and not any(
        l.startswith("TEST FAILED") for l in lines)
    figures = [l for l in lines if l.startswith("FIGURE ")]
    return passed, time.time() - start, log, figures


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--lists", default="dv/*/tests.list", help="comma-separated globs")
    ap.add_argument("--config", choices=["main", "smallest", "all"], default="all")
    ap.add_argument("--filter", default="", help="regular expression on test names")
    ap.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--build", default="build", help="build folder, relative to the root")
    opts = ap.parse_args()
    global BUILD_DIR
    BUILD_DIR = opts.build

    tests = read_lists(opts.lists)
    if opts.config != "all":
        tests = [t for t in tests if t["config"] == opts.config]
    if opts.filter:
        tests = [t for t in tests if re.search(opts.filter, t["name"])]
    if not tests:
        print("runner: no test selected")
        print("0 passed, 1 failed")
        return 1

    # Verilation is single-threaded, so several builds run side by side; each may compile its
    # C++ with all the jobs, so that the largest build (the top level, started first) is not
    # held to a share once the small ones are done.
    builds = sorted({(t["tb"], t["config"]) for t in tests},
                    key=lambda b: (b[0] != "tb_dts", b[1] != "main", b))
    built = {}
    parallel = max(1, min(4, opts.jobs // 2))
    per_build = max(1, opts.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        outcomes = list(pool.map(lambda b: build(b[0], b[1], per_build), builds))
    for (tb, config), (ok, log) in zip(builds, outcomes):
        built[(tb, config)] = ok
        print("BUILD %-6s %-24s %s" % ("ok" if ok else "FAILED", tb + "/" + config,
                                      "" if ok else os.path.relpath(log, ROOT)))
    sys.stdout.flush()

    passed = failed = xfailed = xpassed = 0
    runnable = [t for t in tests if built[(t["tb"], t["config"])]]
    for t in tests:
        if not built[(t["tb"], t["config"])]:
            if t["status"] == "xfail":
                xfailed += 1
                print("XFAIL  %-40s (build failed)" % t["name"])
            else:
                failed += 1
                print("FAIL   %-40s (build failed)" % t["name"])
    # The top-level runs (tb_dts, main configuration first) are the longest: they start first,
    # so that the many short unit runs fill the cores around them. Results print in list order.
    order = sorted(range(len(runnable)),
                   key=lambda i: (runnable[i]["tb"] != "tb_dts", runnable[i]["config"] != "main"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        done = list(pool.map(run, [runnable[i] for i in order]))
    results = [None] * len(runnable)
    for i, r in zip(order, done):
        results[i] = r
    for t, (ok, secs, log, figures) in zip(runnable, results):
        if t["status"] == "xfail":
            tag = "XPASS" if ok else "XFAIL"
            xpassed += ok
            xfailed += not ok
        else:
            tag = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
        print("%-6s %-40s %-9s %6.1fs %s" % (tag, t["name"], t["config"], secs,
                                            "" if ok else os.path.relpath(log, ROOT)))
        for f in figures:
            print("       " + f)
    print("known issues: %d listed test(s) failed as expected, %d passed unexpectedly"
          % (xfailed, xpassed))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
