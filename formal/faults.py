#!/usr/bin/env python3
"""Plant each fault of faults.tsv in a copy of rtl/ and formal/ and run its proof once."""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Run order, quickest runs first
ORDER = ["proto", "proto64", "fifo", "data_in", "dcache_decide", "tt_offer", "tt_done", "tt", "dcache_park", "req_in",
         "axim_order", "axim_flow"]


def failed_names(log):
    """Assertions a run reports as failed, without the harness module and generate scopes."""
    found = re.findall(r"failed assertion (\S+)", log) + re.findall(r"Assert failed in \S+: (\S+)", log)
    names = set()
    for name in found:
        name = name.replace("\\", "")
        names.add(re.sub(r"^fv_\w+\.", "", name).split(".")[-1])
    return sorted(names)


def run_one(row, work):
    ident, run, prop, path, old, new = row
    old, new = (text.replace("\\n", "\n") for text in (old, new))
    copy = work / ident
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "formal"):
        shutil.copytree(ROOT / folder, copy / folder)
    target = copy / path
    text = target.read_text()
    if text.count(old) != 1:
        return ident, run, prop, "stale", f"{path} holds the old text {text.count(old)} times"
    target.write_text(text.replace(old, new))

    start = time.time()
    log = subprocess.run(["nice", "-n", "5", "sby", "-f", f"{run}.sby", "-d", "run"],
                         cwd=copy / "formal", capture_output=True, text=True).stdout
    secs = round(time.time() - start)
    (work / f"{ident}.log").write_text(log)
    status_file = copy / "formal" / "run" / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    failed = failed_names(log)
    named = any(re.fullmatch(prop, name) for name in failed)

    # FAIL is a counterexample from reset. UNKNOWN is a k-induction proof whose
    # step fails at an invariant, so the proof does not go through either.
    if status == "FAIL":
        result = "caught"
    elif status == "UNKNOWN":
        result = "undecided"
    elif status == "PASS":
        result = "missed"
    else:
        result = "error"
    detail = f"{status} at {', '.join(failed) or 'nothing named'}" \
             f"{'' if named or not failed else ' (not the row property)'} ({secs} s)"
    shutil.rmtree(copy, ignore_errors=True)
    return ident, run, prop, result, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("select", nargs="*", help="row ids or run names")
    args = parser.parse_args()

    table = pathlib.Path(__file__).with_name("faults.tsv")
    rows = [line.split("\t") for line in table.read_text().splitlines()
            if line and not line.startswith("#")][1:]
    if args.select:
        rows = [r for r in rows if r[0] in args.select or r[1] in args.select]
    rows.sort(key=lambda r: ORDER.index(r[1]) if r[1] in ORDER else len(ORDER))
    work = pathlib.Path(args.build).resolve() / "formal_faults"
    work.mkdir(parents=True, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(lambda r: run_one(r, work), rows):
            print("\t".join(result), flush=True)
            results.append(result)
    (work / "results.tsv").write_text("".join("\t".join(r) + "\n" for r in results))

    # A fault that passes its proof, or that could not be run, fails the script
    bad = [r for r in results if r[3] not in ("caught", "undecided")]
    print(f"{len(results) - len(bad)} faults stop their proof, {len(bad)} do not")
    return 1 if bad or not results else 0


if __name__ == "__main__":
    sys.exit(main())
