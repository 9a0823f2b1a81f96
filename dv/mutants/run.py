#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the repository and run its test.

A mutant is killed when its test runs and reports failure (a check, an
assertion or the cycle watchdog). A build error or a wall-clock time-out is
no kill. Waived rows are listed in waivers.tsv with their reason.
"""
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path.cwd()
WORK = ROOT / "build" / "mutants"
TIME_LIMIT = 900


def keep_run_logs(copy, dest):
    """Keep the run logs of a mutant's copy and remove the copy.

    Each copy holds the compiled models of its test, several hundred
    megabytes, so copies are removed as their runs end.
    """
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for log in (copy / "build").rglob("*.log"):
        if "build" not in log.name and log.stat().st_size < 2_000_000:
            name = str(log.relative_to(copy / "build")).replace("/", "_")
            shutil.copy(log, dest / name)
    shutil.rmtree(copy)


def run_one(row):
    start = time.monotonic()
    ident, status, note = apply_and_run(row)
    return ident, status, note, round(time.monotonic() - start)


def apply_and_run(row):
    ident, unit, path, line, _kind, _op, old, new, test = row
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    target = copy / path
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = int(line) - 1
    if index >= len(lines) or old not in lines[index]:
        # Edits above the line move it: take the nearest line with the text
        places = [i for i, text in enumerate(lines) if old in text]
        if not places:
            # A unit split into files of its own moves the line to one of them
            for sibling in sorted((copy / "rtl").glob(f"**/{unit}_*.sv")):
                sibling_lines = sibling.read_text().splitlines(keepends=True)
                places = [i for i, text in enumerate(sibling_lines) if old in text]
                if places:
                    target, lines = sibling, sibling_lines
                    break
        if not places:
            shutil.rmtree(copy)
            return ident, "gone", f"{path}:{line} no longer holds the old text"
        index = min(places, key=lambda i: abs(i - index))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    # Without coverage, and a unit test stops at its first failure because
    # one failed seed or size already kills the mutant. The test runs in a
    # session of its own, so a time-out also ends its builds and simulations.
    # The copies share the run-time library cache of the tree's own builds.
    command = ["make", "--no-print-directory", "COV=0", "STOP_ON_FAIL=1",
               f"VL_RUNTIME_CACHE={ROOT / 'build' / 'verilated_runtime'}", test]
    with subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            keep_run_logs(copy, WORK / f"{ident}_logs")
            return ident, "timeout", "wall-clock limit, not a kill"
    log = output
    (WORK / f"{ident}.log").write_text(log)
    keep_run_logs(copy, WORK / f"{ident}_logs")
    if "build failed" in log or "no testbench binary" in log:
        return ident, "no-build", "the mutant did not build"
    # Unit tests close with TEST <name> FAIL, top-level tests with FAIL <name>
    if f"TEST {test} FAIL" in log or f"FAIL {test} (log:" in log:
        return ident, "killed", test
    if process.returncode == 0:
        return ident, "survived", test
    return ident, "no-build", "the mutant did not build or run"


def main():
    table = pathlib.Path("dv/mutants/mutants.tsv")
    lines = [r for r in table.read_text().splitlines() if r and not r.startswith("#")]
    rows = [r.split("\t") for r in lines[1:]]
    # Arguments pick rows by id (M34) or by test (unit_tt)
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r[0] in only or r[-1] in only]
    waivers = {}
    waiver_file = pathlib.Path("dv/mutants/waivers.tsv")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            ident, reason = line.split("\t", 1)
            waivers[ident] = reason
    WORK.mkdir(parents=True, exist_ok=True)
    # Each test build already compiles on every core, so half as many
    # mutants as cores run at once; more only thrash the machine
    jobs = max(1, (os.cpu_count() or 2) // 2)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = sorted(pool.map(run_one, rows))
    killed = failed = 0
    times = ["id\tstatus\tseconds"]
    for ident, status, note, seconds in results:
        times.append(f"{ident}\t{status}\t{seconds}")
        if status == "killed":
            killed += 1
        elif ident in waivers:
            status = f"waived ({waivers[ident]})"
        else:
            failed += 1
        print(f"{ident} {status} {note} ({seconds} s)")
    (WORK / "times.tsv").write_text("\n".join(times) + "\n")
    print(f"mutants: {killed} killed, {failed} not killed, {len(waivers)} waived")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
