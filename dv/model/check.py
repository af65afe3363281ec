#!/usr/bin/env python3
# =============================================================================
# check.py : check one simulated case against the model
# =============================================================================

import sys

from dsk_model.checker import Checker


def main():
    if len(sys.argv) != 2:
        print("usage: check.py CASE_FOLDER", file=sys.stderr)
        return 2
    checker = Checker(sys.argv[1])
    try:
        checker.run()
    except Exception as error:  # a checker fault must fail the case, never pass it
        checker.fail("checker error: %r" % error)
    return checker.report(sys.stdout)


if __name__ == "__main__":
    sys.exit(main())
