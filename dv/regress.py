#!/usr/bin/env python3
"""Regression runner behind `make test`: self-tests, unit tests, top-level cases.

Builds each simulator once, runs the items in parallel, ends with "N passed, N failed".
"""
import argparse
import concurrent.futures as cf
import os
import subprocess
import sys
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build")
VERILATOR = ["verilator", "--binary", "--timing", "--timescale", "1ns/1ps", "-Wno-fatal",
             "-Wno-lint", "-Wno-style", "--assert"]

# Unit testbenches: (name, top module, file list, configuration, runs[, Verilator options]);
# a run is a seed, or (seed, "more plusargs"); the options build a variant, e.g. a parameter.
DMA_LAT0 = "+ack_min=0 +ack_max=0"  # each beat answered in its accepting clock unless one is due
# mixed latencies answer few beats in their accepting clock: longer runs reach the 1,000 checked
DMA_MIX = "+ack_min=0 +ack_max=3 +rx_frames=120 +tx_frames=72"
DMA_DROP = "+err_mode=drop +more_errs=1"
UNITS = [
    ("unit_rx_linecard", "tb_mdh_rx_engine", "dv/unit/rx/tb.f", "linecard", [1, 2, 3]),
    ("unit_rx_minimal", "tb_mdh_rx_engine", "dv/unit/rx/tb.f", "minimal", [4]),
    ("unit_tx_linecard", "tb_mdh_tx_engine", "dv/unit/tx/tb.f", "linecard", [1, 2]),
    ("unit_tx_minimal", "tb_mdh_tx_engine", "dv/unit/tx/tb.f", "minimal", [3]),
    ("unit_dma_minimal", "tb_mdh_dma", "dv/unit/dma/tb.f", "minimal",
     [1, 2, 3, 4, (5, DMA_LAT0), (6, DMA_LAT0 + " +stall=0"), (7, DMA_MIX),
      (8, DMA_MIX + " +stall=0.2"), (9, "+more_errs=1"), (10, DMA_DROP), (11, DMA_DROP + " " + DMA_MIX),
      (12, DMA_DROP + " " + DMA_LAT0 + " +stall=0.1")]),
    ("unit_hwy_linecard", "tb_mdh_hwy", "dv/unit/hwy/tb.f", "linecard", [1, 2]),
    ("unit_hwy_minimal", "tb_mdh_hwy", "dv/unit/hwy/tb.f", "minimal", [3]),
    ("unit_hwy_txoff_linecard", "tb_mdh_hwy", "dv/unit/hwy/tb.f", "linecard", [1, 2],
     ["-GTxOff=1"]),
    ("unit_hwy_txoff_minimal", "tb_mdh_hwy", "dv/unit/hwy/tb.f", "minimal", [3], ["-GTxOff=1"]),
    ("unit_tsmap_linecard", "tb_mdh_tsmap", "dv/unit/tsmap/tb.f", "linecard", [1]),
    ("unit_tsmap_minimal", "tb_mdh_tsmap", "dv/unit/tsmap/tb.f", "minimal", [2]),
    # regs seeds 4, 45 (minimal) and 5, 14, 97, 104 (line-card): an ended reset's late quiesce
    # answer once taken as a newer reset's (steps were matched by a 2-bit tag)
    ("unit_regs_linecard", "tb_mdh_regs", "dv/unit/regs/tb.f", "linecard",
     [1, 2, 9, 19, 23, 33, 5, 14, 97, 104]),
    ("unit_regs_minimal", "tb_mdh_regs", "dv/unit/regs/tb.f", "minimal", [3, 9, 19, 23, 33, 4, 45]),
]

# Top-level cases: every case of a configuration except the long full-load runs,
# which `make fullload` runs (and `--cases` selects explicitly).
LONG_CASES = ("fullload",)
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
# Every flop and memory without reset starts random (Verilator's default --x-initial unique),
# from a seed fixed per run (the unit runs' own seeds; a hash of the case and configuration).
RAND_INIT = "+verilator+rand+reset+2"


def rand_seed(*parts):
    """A stable seed per name (Python's hash() is salted per process)."""
    return zlib.crc32("/".join(str(p) for p in parts).encode()) % 0x7FFFFFFF + 1


def known_failures():
    """Items expected to fail, each with its reason (doc/known_issues.rst)."""
    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            line = line.split("#", 1)[0].strip()
            if line:
                name, _, reason = line.partition(":")
                known[name.strip()] = reason.strip()
    return known


def list_cases(cfg):
    out = subprocess.run([sys.executable, "dv/run.py", "list", "--config", cfg], cwd=ROOT,
                         capture_output=True, text=True)
    return [c for c in out.stdout.split() if not c.startswith(LONG_CASES)]


def run(cmd, log, cwd=ROOT, timeout=1800):
    with open(log, "w") as f:
        f.write("$ " + " ".join(cmd) + "\n")
        f.flush()
        try:
            p = subprocess.run(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT, timeout=timeout)
            return p.returncode
        except subprocess.TimeoutExpired:
            f.write("\nTIMEOUT\n")
            return 124


def build(name, top, filelists, jobs, opts=()):
    """Verilate one testbench; returns the simulator path or None."""
    mdir = os.path.join(BUILD, name, "obj")
    os.makedirs(mdir, exist_ok=True)
    cmd = VERILATOR + list(opts) + ["-j", str(jobs), "--top-module", top, "--Mdir", mdir,
                                    "-o", "simv"]
    for fl in filelists:
        cmd += ["-f", fl]
    rc = run(cmd, os.path.join(BUILD, name, "build.log"))
    return os.path.join(mdir, "simv") if rc == 0 else None


def passed(rc, log, pattern):
    """A run passes only with exit status 0 and its bench's PASS line in the log."""
    if rc != 0:
        return False
    try:
        with open(log) as f:
            return any(line.startswith(pattern) for line in f)
    except OSError:
        return False


def tail(path, n=15):
    try:
        with open(path) as f:
            return "".join(f.readlines()[-n:])
    except OSError:
        return ""


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("cmd", choices=["test"])
    ap.add_argument("--configs", default="linecard minimal")
    ap.add_argument("--cases", default="")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--top-only", action="store_true", help="only the top-level cases")
    ap.add_argument("--zero-init", action="store_true",
                    help="zeroed instead of random initial state (to tell reset faults apart)")
    args = ap.parse_args()
    init = [] if args.zero_init else [RAND_INIT]
    configs = args.configs.split()
    os.makedirs(BUILD, exist_ok=True)
    results = []
    t0 = time.time()
    known = known_failures()

    def record(name, ok, log):
        # A known failure still runs; it is reported, and it fails the run if it passes
        # (so the list is kept true).
        if name in known:
            results.append((name, not ok))
            print(("KNOWN " if not ok else "XPASS ") + name + "  (" + known[name] + ")",
                  flush=True)
            return
        results.append((name, ok))
        print(("PASS " if ok else "FAIL ") + name, flush=True)
        if not ok:
            print(tail(log), flush=True)

    # Environment self-tests.
    units = [] if args.top_only else UNITS
    log = os.path.join(BUILD, "selftest_model.log")
    if not args.top_only:
        rc = run([sys.executable, "dv/run.py", "selftest"], log)
        record("selftest_model", rc == 0, log)
        simv = build("selftest_bfm", "tb_bfm_selftest", ["dv/tb/tb_bfm_selftest.f"], args.jobs)
        log = os.path.join(BUILD, "selftest_bfm", "run.log")
        record("selftest_bfm", simv is not None and
               passed(run([simv, "+dir=" + os.path.join(BUILD, "selftest_bfm")] + init +
                          ["+verilator+seed+%d" % rand_seed("selftest_bfm")], log), log,
                      "PASS tb_bfm_selftest"), log)

    # Build every simulator in parallel (each Verilator run uses a few jobs), then run.
    builds = []
    for name, top, flist, cfg, runs, *opts in units:
        if cfg in configs and os.path.exists(os.path.join(ROOT, flist)):
            builds.append((name, top, ["rtl/mdh_%s.f" % cfg, "rtl/mdh_sva.f", flist],
                           opts[0] if opts else []))
    tops = []
    for cfg in configs:
        cases = args.cases.split() if args.cases else list_cases(cfg)
        if cases:
            tops.append((cfg, cases))
            builds.append(("tb_" + cfg, "tb_mdh_top",
                           ["rtl/mdh_%s.f" % cfg, "rtl/mdh_sva.f", "dv/tb/tb.f"], []))
    per = max(2, args.jobs // 3)
    with cf.ThreadPoolExecutor(max_workers=3) as ex:
        sims = dict(zip([b[0] for b in builds],
                        ex.map(lambda b: build(b[0], b[1], b[2], per, b[3]), builds)))

    # Unit tests.
    unit_jobs = []
    for name, top, flist, cfg, runs, *_ in units:
        if name not in sims:
            continue
        for r in runs:
            seed, extra = r if isinstance(r, tuple) else (r, "")
            unit_jobs.append((name, seed, extra, sims[name]))

    def unit_one(name, seed, extra, simv):
        label = "%s seed %d" % (name, seed) + (" " + extra if extra else "")
        if simv is None:
            return (label, False, os.path.join(BUILD, name, "build.log"))
        log = os.path.join(BUILD, name, "run_seed%d.log" % seed)
        ok = passed(run([simv, "+seed=%d" % seed] + init + ["+verilator+seed+%d" % seed] +
                        extra.split(), log), log, "PASS")
        return (label, ok, log)

    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as ex:
        for label, ok, log in ex.map(lambda j: unit_one(*j), unit_jobs):
            record(label, ok, log)

    # Top-level cases.
    jobs = []
    for cfg, cases in tops:
        simv = sims.get("tb_" + cfg)
        if simv is None:
            record("tb_%s build" % cfg, False, os.path.join(BUILD, "tb_" + cfg, "build.log"))
            continue
        for case in cases:
            jobs.append((cfg, case, simv))

    def one(cfg, case, simv):
        d = os.path.join(BUILD, cfg, case)
        os.makedirs(d, exist_ok=True)
        log = os.path.join(d, "run.log")
        if run([sys.executable, "dv/run.py", "gen", case, "--config", cfg, "--out", d],
               os.path.join(d, "gen.log")) != 0:
            return (cfg, case, False, os.path.join(d, "gen.log"))
        cmd = [simv, "+dir=" + d] + init + ["+verilator+seed+%d" % rand_seed(cfg, case)]
        if not passed(run(cmd, log), log, "tb_mdh_top: done"):
            return (cfg, case, False, log)
        clog = os.path.join(d, "check.log")
        ok = passed(run([sys.executable, "dv/run.py", "check", case, "--config", cfg, "--dir", d],
                        clog), clog, "PASS " + case)
        return (cfg, case, ok, clog)

    with cf.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as ex:
        for cfg, case, ok, log in ex.map(lambda j: one(*j), jobs):
            record("%s %s" % (cfg, case), ok, log)

    nknown = sum(1 for name, ok in results if ok and name in known)
    npass = sum(1 for name, ok in results if ok and name not in known)
    nfail = len(results) - npass - nknown
    print("time %.0f s" % (time.time() - t0))
    print("%d known failures (dv/tests/known_failures.txt)" % nknown)
    print("%d passed, %d failed" % (npass, nfail))
    return 0 if nfail == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
