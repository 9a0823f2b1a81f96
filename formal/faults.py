#!/usr/bin/env python3
"""Plant each fault of faults.tsv in a copy of rtl/ and formal/ and run its proof.

The run fails on a fault when its status is not PASS. A k-induction proof
checks only its depth from reset in the base case, so a fault there mostly
ends the proof undecided at an invariant. A row with a depth therefore also
runs the same harness, without its h_* invariants (but for the row's
property), as a bounded check of that depth, which must show the row's
property failing. In the old and new text, \\n stands for a line
break, so a changed line can be told apart by the line above it. Arguments
select rows by id or by run.
"""
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
WORK = ROOT / "build" / "formal_faults"


def sby(folder, run, name):
    """Run one sby file; return its status, the failed assertions and the time."""
    start = time.time()
    log = subprocess.run(["nice", "-n", "5", "sby", "-f", f"{run}.sby", "-d", name],
                         cwd=folder, capture_output=True, text=True).stdout
    status_file = folder / name / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    found = re.findall(r"failed assertion (\S+)", log)
    failed = sorted({re.sub(r"^fv_\w+\.", "", name).replace("\\", "") for name in found})
    return status, failed, round(time.time() - start), log


def run_one(row):
    ident, run, prop, path, old, new, depth = (row + [""])[:7]
    old, new = (text.replace("\\n", "\n") for text in (old, new))
    copy = WORK / ident
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, copy / folder)
    target = copy / path
    text = target.read_text()
    if text.count(old) != 1:
        return ident, run, prop, "stale", f"{path} holds the old text {text.count(old)} times"
    target.write_text(text.replace(old, new))
    formal = copy / "formal"
    status, failed, secs, log = sby(formal, run, "run")
    detail = f"{run}: {status} {' '.join(failed)} ({secs} s)"
    named = any(re.fullmatch(prop, name.split(".")[-1]) for name in failed)
    if depth:
        config = (formal / f"{run}.sby").read_text()
        config = re.sub(r"(?m)^mode \w+$", "mode bmc", config)
        config = re.sub(r"(?m)^depth \d+$", f"depth {depth}", config)
        # The invariants only help the induction, so the check leaves them
        # out, except a row's property that is itself an invariant
        keep = f" c:{prop} c:*.{prop} %u %d" if prop.startswith("h_") else ""
        config = re.sub(r"(?m)^(prep .*)$",
                        rf"\1\nchformal -assert -remove c:h_* c:*.h_* %u{keep}", config)
        (formal / f"{run}_bmc.sby").write_text(config)
        bmc_status, bmc_failed, bmc_secs, bmc_log = sby(formal, f"{run}_bmc", "bmc")
        detail += f"; bmc depth {depth}: {bmc_status} {' '.join(bmc_failed)} ({bmc_secs} s)"
        named = bmc_status == "FAIL" and any(
            re.fullmatch(prop, name.split(".")[-1]) for name in bmc_failed)
        log += bmc_log
    (WORK / f"{ident}.log").write_text(log)
    caught = status != "PASS" and named
    return ident, run, prop, "caught" if caught else "missed", detail


def main():
    table = pathlib.Path(__file__).with_name("faults.tsv")
    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line and not line.startswith("#")][1:]
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r[0] in only or r[1] in only]
    WORK.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        results = sorted(pool.map(run_one, rows))
    for result in results:
        print("\t".join(result))
    missed = sum(1 for r in results if r[3] != "caught")
    print(f"{len(results) - missed} passed, {missed} failed")
    return 1 if missed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
