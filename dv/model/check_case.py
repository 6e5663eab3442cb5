#!/usr/bin/env python3
# ---------------------------------------------------------------------------
# check_case.py  Model check of what a top-level test run wrote
# ---------------------------------------------------------------------------
"""Usage: check_case.py NAME GEN_DIR RUN_DIR

Runs the post-run check that the test NAME registered, on the files its
generator wrote into GEN_DIR and the testbench dumped into RUN_DIR. Exits 1
when the check finds an error or the test has no check.
"""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import cases  # noqa: E402


def main(argv):
    if len(argv) != 4:
        print(__doc__)
        return 2
    name, gen_dir, run_dir = argv[1:]
    function = cases.CHECKS.get(name)
    if function is None:
        print(f"check_case: no check for {name}")
        return 1
    errors = function(gen_dir, run_dir)
    for line in errors:
        print(f"ERROR: {line}")
    print(f"check_case: {name} {'FAILED' if errors else 'passed'}, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
