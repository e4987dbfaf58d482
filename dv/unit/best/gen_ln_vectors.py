#!/usr/bin/env python3
"""Write ln S test vectors for the qlb_mid_log testbench: bid ask ln_q26 ln_real."""

import argparse
import math
import random

SEGMENTS = 1024
FRACTION = 26
PRICE_MAX = (1 << 32) - 1


def ln_q26(mid, table):
    exponent = mid.bit_length() - 1
    normal = mid << (32 - exponent)
    segment = (normal >> 22) & (SEGMENTS - 1)
    frac = normal & ((1 << 22) - 1)
    rise = table[segment + 1] - table[segment]
    return exponent * table[SEGMENTS] + table[segment] + (rise * frac >> 22)


def split(mid, rng):
    low = max(0, mid - PRICE_MAX)
    high = mid // 2
    bid = rng.randint(low, high)
    return bid, mid - bid


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    table = [round(math.log1p(k / SEGMENTS) * (1 << FRACTION)) for k in range(SEGMENTS + 1)]

    mids = list(range(1, 260))
    for power in range(1, 34):
        mids += [(1 << power) - 1, 1 << power, (1 << power) + 1]
    mids += [2 * PRICE_MAX, 2 * PRICE_MAX - 1]
    # segment end points and midpoints in the upper octaves
    for _ in range(200):
        exponent = rng.randint(11, 32)
        segment = rng.randrange(SEGMENTS)
        mids.append((1 << exponent) + (segment << (exponent - 10)))
        mids.append((1 << exponent) + (segment << (exponent - 10)) + (1 << (exponent - 11)))
    while len(mids) < args.count:
        mids.append(rng.randint(1, 2 * PRICE_MAX) >> rng.randint(0, 30))
    mids = [mid for mid in mids if 1 <= mid <= 2 * PRICE_MAX]

    with open(args.out, "w") as out:
        for mid in mids:
            bid, ask = split(mid, rng)
            out.write(f"{bid} {ask} {ln_q26(mid, table)} {math.log(mid):.17g}\n")


if __name__ == "__main__":
    main()
