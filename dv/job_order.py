#!/usr/bin/env python3
"""Print the jobs named after the table, longest first by their expected seconds.

The table only orders the jobs. A job that it lacks is taken to last a
minute, and jobs of equal length keep the order they were given in.
"""
import sys

UNLISTED_SECONDS = 60.0


def main():
    expected = {}
    try:
        with open(sys.argv[1]) as table:
            for line in table:
                fields = line.split()
                if len(fields) < 2 or fields[0].startswith("#"):
                    continue
                try:
                    expected[fields[0]] = float(fields[1])
                except ValueError:
                    continue
    except OSError:
        pass
    jobs = sys.argv[2:]
    print(" ".join(sorted(jobs, key=lambda job: -expected.get(job, UNLISTED_SECONDS))))


if __name__ == "__main__":
    main()
