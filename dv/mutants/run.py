#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the repository and run its test.

A mutant is killed when its test runs and reports failure (a check, an
assertion or the cycle watchdog). A build error or a wall-clock time-out is
no kill. Waived rows are listed in waivers.tsv with their reason.
"""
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
    # The copies share one object cache, so a row compiles only the model
    # files that its fault changed since another row of its test.
    command = ["make", "--no-print-directory", "COV=0", "STOP_ON_FAIL=1", "VL_CACHE=all",
               f"VL_CACHE_DIR={ROOT / 'build' / 'object_cache'}", test]
    with subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=TIME_LIMIT)
        except subprocess.TimeoutExpired:
            # TERM first, so that the row's makes can end their own jobs
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.communicate(timeout=10)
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


def read_rows(only):
    """Rows of the table, or those picked by id (M34) or by test (unit_tt)."""
    table = pathlib.Path("dv/mutants/mutants.tsv")
    lines = [r for r in table.read_text().splitlines() if r and not r.startswith("#")]
    rows = [r.split("\t") for r in lines[1:]]
    if only:
        rows = [r for r in rows if r[0] in only or r[-1] in only]
    return rows


def report(rows):
    """Print every row's result, write times.tsv and return the exit code."""
    waivers = {}
    waiver_file = pathlib.Path("dv/mutants/waivers.tsv")
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines()[1:]:
            ident, reason = line.split("\t", 1)
            waivers[ident] = reason
    killed = failed = 0
    times = ["id\tstatus\tseconds"]
    for row in rows:
        ident = row[0]
        result = WORK / f"{ident}.result"
        if result.exists():
            status, note, seconds = result.read_text().rstrip("\n").split("\t")
        else:
            status, note, seconds = "no-result", "the row did not run or did not finish", "0"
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
    return 1 if failed or not rows else 0


def main():
    # --row runs one row and keeps its result, --report reads the results
    # of the rows named; plain arguments run the rows one after another
    args = sys.argv[1:]
    mode = args.pop(0) if args and args[0] in ("--row", "--report") else None
    rows = read_rows(set(args))
    WORK.mkdir(parents=True, exist_ok=True)
    if mode != "--report":
        for row in rows:
            (WORK / f"{row[0]}.result").unlink(missing_ok=True)
            ident, status, note, seconds = run_one(row)
            (WORK / f"{ident}.result").write_text(f"{status}\t{note}\t{seconds}\n")
            print(f"{ident} {status} {note} ({seconds} s)")
    if mode == "--row":
        return 0
    return report(rows)


if __name__ == "__main__":
    sys.exit(main())
