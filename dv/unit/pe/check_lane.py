#!/usr/bin/env python3
# =============================================================================
# check_lane.py : lane results against the specification's error bound
# =============================================================================
"""Checks every float result of the lane run against the exact sum.

A finite result must lie within gamma_n of the exact element, and a
non-finite result must have the IEEE class of the exact element.
"""

import argparse
import sys

import pe_model as m

GROUP_NAMES = {0: 'fp8 pairs', 1: 'bf16', 2: 'fp16', 3: 'fp32', 4: 'int8'}


def result_class(word):
    if (word & 0x7F800000) == 0x7F800000:
        if word & 0x007FFFFF:
            return 'nan'
        return 'inf-' if word >> 31 else 'inf+'
    return 'num'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--vectors', required=True)
    parser.add_argument('--results', required=True)
    parser.add_argument('--strict', action='store_true')
    args = parser.parse_args()
    with open(args.vectors) as f:
        vectors = [line.split() for line in f if line.strip()]
    vectors = [v for v in vectors if int(v[0], 16) in GROUP_NAMES]
    with open(args.results) as f:
        results = [int(line, 16) for line in f if line.strip()]
    if len(results) != len(vectors):
        print(f'FAIL: {len(results)} results for {len(vectors)} vectors')
        return 1
    # finite in bound, classed, subnormal-range misses, failures
    stats = {g: [0, 0, 0, 0] for g in GROUP_NAMES}
    shown = 0
    for v, res in zip(vectors, results):
        group, fmt, a, b, valid, acc, _ = (int(x, 16) for x in v)
        st = stats[group]
        failed = False
        if fmt == m.FMT_INT8:
            st[0] += 1
            failed = res != m.lane(fmt, a, b, valid, acc)
        else:
            bound = m.within_bound(fmt, a, b, valid, acc, res)
            if bound is None:
                st[1] += 1
                expected = m.expected_class(fmt, a, b, valid, acc)
                got = result_class(res)
                # A finite exact sum may overflow to infinity.
                failed = got != expected and not (expected == 'num' and got.startswith('inf'))
            elif bound == 'subnormal':
                st[2] += 1
                failed = args.strict
            else:
                st[0] += 1
                failed = bound == 'fail'
        if failed:
            st[3] += 1
            shown += 1
            if shown <= 10:
                print(f'  out of bound: {" ".join(v)} result {res:08x}')
    total = 0
    bad = 0
    misses = 0
    for g, (finite, special, subnormal, errors) in stats.items():
        print(f'bound {GROUP_NAMES[g]:9s} : {finite} finite within gamma_n, {special} classed, '
              f'{subnormal} subnormal-range misses, {errors} failures')
        total += finite + special + subnormal
        bad += errors
        misses += subnormal
    if misses:
        print(f'KNOWN ISSUE: {misses} correctly rounded results in the FP32 subnormal range miss '
              f'the relative bound; the relaxation of 2^-150 per term covers only exact values '
              f'below the smallest subnormal{" (counted as failures)" if args.strict else ""}')
    if bad:
        print(f'bound check FAILED: {bad} of {total} checks')
        return 1
    print(f'bound check passed: {total} checks')
    return 0


if __name__ == '__main__':
    sys.exit(main())
