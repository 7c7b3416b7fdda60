#!/usr/bin/env python3
"""Prints the names of the given top-level test files, longest expected run first."""
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "tests", "cases"))
import testfile  # noqa: E402


def expected_length(path):
    """Cycle limit, then CTUs coded. Authors scale the cycle limit to the run."""
    try:
        keys = testfile.load(path)
        ctus = ((int(keys["width"]) + 31) // 32) * ((int(keys["height"]) + 31) // 32)
        return int(keys["max_cycles"]), ctus * int(keys["frames"])
    except (OSError, ValueError, KeyError):
        # Put a file that does not read first, because the runner fails on it at once
        return float("inf"), 0


def main():
    tests = sorted(sys.argv[1:], key=lambda path: (expected_length(path), path), reverse=True)
    for path in tests:
        print(os.path.basename(path)[:-len(".test")])


if __name__ == "__main__":
    main()
