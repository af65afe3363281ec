#!/usr/bin/env python3
# =============================================================================
# apply.py : write one mutated RTL file for an equivalence proof
# =============================================================================
"""Usage: apply.py ID OUTDIR. Writes OUTDIR/<file> with the row's fault."""

import os
import sys

TABLE = "dv/mutants/mutants.tsv"


def main():
    ident, outdir = sys.argv[1], sys.argv[2]
    rows = [line.rstrip("\n").split("\t") for line in open(TABLE)
            if line.startswith(ident + "\t")]
    if len(rows) != 1:
        print(f"apply: {ident} is not one row of {TABLE}")
        return 1
    _, _, path, number, _, old, new, _ = rows[0]
    with open(path) as handle:
        lines = handle.readlines()

    # A drawn line that has moved is found again by its text, the nearest
    # copy first, as the mutant run does.
    found = [i for i, text in enumerate(lines) if text.strip() == old]
    if not found:
        print(f"apply: {ident} line no longer found in {path}")
        return 1
    index = min(found, key=lambda i: abs(i - (int(number) - 1)))
    lines[index] = lines[index].replace(old, new, 1)

    target = os.path.join(outdir, path)
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.writelines(lines)
    print(f"apply: {ident} at {path}:{index + 1}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
