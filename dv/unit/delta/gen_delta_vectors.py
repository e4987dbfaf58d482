#!/usr/bin/env python3

import argparse
import math
import random
import sys

import numpy as np
from scipy.stats import norm

FRAC_LN = 26
FRAC_D1 = 21
FRAC_CDF = 20
INV_M_MAX = (1 << 18) - 1
SCALE = 128.0 / 3.0
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
ERROR_LIMIT = 1.0e-4
SIGMA_ROOT_T_MIN = 0.005

# CDF end points, T[k] = round(Phi(3k/128) * 2^20)
TABLE = [int(math.floor(norm.cdf(3.0 * k / 128.0) * (1 << FRAC_CDF) + 0.5)) for k in range(257)]


def sat32(value):
    return max(INT32_MIN, min(INT32_MAX, value))


def delta_of(ln_s, ln_k, inv_m, inv_sh, c):
    """Call and put delta by the integer formulas of the interface note."""
    diff = sat32(ln_s - ln_k)
    product = diff * inv_m
    q = sat32(product >> (inv_sh + 5))
    d1 = sat32(q + c)
    a = min(abs(d1), INT32_MAX)
    if a >= (1 << 29):
        p = 1 << FRAC_CDF
    else:
        j = (a >> 21) & 0xFF
        g = (a >> 5) & 0xFFFF
        p = TABLE[j] + (((TABLE[j + 1] - TABLE[j]) * g) >> 16)
    n = p if d1 >= 0 else (1 << FRAC_CDF) - p
    call = min(32767, (n + 16) >> 5)
    return call, call - 32768


class Strike:
    """Parameters of one strike and bank, with the real values behind them."""

    def __init__(self, ln_k, inv_m, inv_sh, c, real=None):
        self.ln_k = ln_k
        self.inv_m = inv_m
        self.inv_sh = inv_sh
        self.c = c
        self.real = real  # (ln K, sigma*sqrt(T), drift term) for the accuracy check


def real_strike(rng, base):
    root = math.exp(rng.uniform(math.log(SIGMA_ROOT_T_MIN), math.log(2.0)))
    sigma = rng.uniform(0.05, 1.0)
    t = (root / sigma) ** 2
    rate = rng.uniform(-0.01, 0.08)
    ln_k = base + rng.uniform(-1.5, 1.5)
    drift = (rate + sigma * sigma / 2.0) * t / root
    inverse = SCALE / root
    shift = 17 - math.floor(math.log2(inverse))
    mantissa = min(INV_M_MAX, int(round(inverse * (1 << shift))))
    c = sat32(int(round(SCALE * drift * (1 << FRAC_D1))))
    return Strike(int(round(ln_k * (1 << FRAC_LN))), mantissa, shift, c, (ln_k, root, drift))


SPECIAL_D1 = [0, 1, -1, (1 << 29) - 1, 1 << 29, -((1 << 29) - 1), -(1 << 29), INT32_MIN, INT32_MAX,
              INT32_MIN + 1, (255 << 21) | (0xFFFF << 5) | 31, -((255 << 21) | (0xFFFF << 5)),
              1 << 21, -(1 << 21), (1 << 21) - 1, 3 << 21, -(128 << 21), 5 << 20]


def extreme_strike(rng):
    choice = rng.randrange(4)
    if choice == 0:
        # M = 0 gives d1 = c whatever ln S is
        return Strike(rng.randrange(INT32_MIN, INT32_MAX + 1), 0, rng.randrange(64),
                      rng.choice(SPECIAL_D1))
    if choice == 1:
        return Strike(rng.choice([INT32_MIN, INT32_MAX, 0]), INV_M_MAX, rng.choice([0, 1, 5, 63]),
                      rng.choice([INT32_MIN, INT32_MAX, 0, -5, 5]))
    if choice == 2:
        return Strike(rng.randrange(INT32_MIN, INT32_MAX + 1), rng.randrange(1 << 18), 0,
                      rng.randrange(INT32_MIN, INT32_MAX + 1))
    return Strike(rng.choice([INT32_MIN, INT32_MAX]), rng.randrange(1 << 18), rng.randrange(64),
                  rng.choice([INT32_MIN, INT32_MAX]))


def raw_strike(rng):
    return Strike(rng.randrange(INT32_MIN, INT32_MAX + 1), rng.randrange(1 << 18), rng.randrange(64),
                  rng.randrange(INT32_MIN, INT32_MAX + 1))


def any_strike(rng, base):
    pick = rng.random()
    if pick < 0.6:
        return real_strike(rng, base)
    if pick < 0.8:
        return raw_strike(rng)
    return extreme_strike(rng)


def real_d1(ln_s, strike):
    ln_k, root, drift = strike.real
    return (ln_s / float(1 << FRAC_LN) - ln_k) / root + drift


class Writer:
    def __init__(self, out):
        self.out = out
        self.steps = 0

    def step(self, gap, lines):
        self.out.write(f"C {gap}\n")
        for line in lines:
            self.out.write(line + "\n")
        self.steps += 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--strikes", type=int, required=True)
    parser.add_argument("--books", type=int, required=True)
    parser.add_argument("--block-strikes", type=int, required=True)
    parser.add_argument("--dispatches", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--samples", type=int, default=200000, help="extra accuracy samples")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    base = math.log(2.0 * rng.uniform(2000.0, 200000.0))
    if args.strikes <= 16:
        pool = list(range(args.strikes))
    else:
        edges = [0, 1, 2, 3, args.strikes - 4, args.strikes - 3, args.strikes - 2, args.strikes - 1]
        pool = sorted(set(edges + rng.sample(range(args.strikes), 88)))
    params = {(bank, s): any_strike(rng, base) for bank in (0, 1) for s in pool}
    never_added = set(rng.sample(pool, max(1, len(pool) // 16)))
    alive = {s: False for s in pool}
    first = {s: True for s in pool}
    calls = []
    d1s = []

    block_strikes = args.block_strikes

    def event(members, live):
        """Strike event line for strikes of one block, all added or all removed."""
        block = members[0] // block_strikes
        mask = 0
        for s in members:
            mask |= 1 << (s % block_strikes)
        return f"E {block} {int(live)} {mask:x}"

    def lane_fields(pair, ln_s, bank, force_any=0.0):
        """Lane fields of a dispatch. Only strikes in a chain go out, and the first
        dispatch after an add forces its result out."""
        fields = []
        for lane, s in enumerate(pair):
            if s is None or not alive[s]:
                fields += ["0", str(lane), "0", "0", "0"]
                continue
            p = params[(bank, s)]
            call, put = delta_of(ln_s, p.ln_k, p.inv_m, p.inv_sh, p.c)
            check(call, ln_s, p)
            force = 1 if (first[s] or rng.random() < force_any) else 0
            first[s] = False
            fields += ["1", str(s), str(force), str(call), str(put)]
        return fields

    def check(call, ln_s, strike):
        if strike.real is not None and strike.real[1] >= SIGMA_ROOT_T_MIN:
            calls.append(call)
            d1s.append(real_d1(ln_s, strike))

    with open(args.out, "w") as out:
        w = Writer(out)
        def load_strikes():
            for (bank, s), p in params.items():
                w.step(0, [f"P {bank} {s} {p.ln_k} {p.inv_m} {p.inv_sh} {p.c}"])
            blocks = {}
            for s in pool:
                if s not in never_added:
                    alive[s] = True
                    first[s] = True
                    blocks.setdefault(s // block_strikes, []).append(s)
            for members in blocks.values():
                w.step(0, [event(members, True)])

        w.step(0, ["R 100"])
        load_strikes()
        resets = sorted(rng.sample(range(args.dispatches // 4, args.dispatches), 2))

        bank = 0
        gen = 0
        stamp = 1000
        dispatched = 0

        # Three dispatches of one strike within a lane latency, its block removed
        # and added again behind them at every offset, then a fourth at a new ln S
        pairs = [[s, s + 1] for s in pool if s % 2 == 0 and s + 1 in pool and alive[s] and alive[s + 1]]
        if pairs:
            pair = pairs[0]
        else:
            single = next(s for s in pool if alive[s])
            pair = [single, None] if single % 2 == 0 else [None, single]
        members = [s for s in pair if s is not None]
        for offset in range(1, 12):
            for k in range(4):
                if k == 3:
                    for s in members:
                        alive[s] = False
                    w.step(offset - 1, [event(members, False)])
                    for s in members:
                        alive[s] = True
                        first[s] = True
                    w.step(0, [event(members, True)])
                stamp += 1
                ln_s = int(round((base + rng.uniform(-1.5, 1.5)) * (1 << FRAC_LN)))
                fields = lane_fields(pair, ln_s, bank)
                w.step(40 if k == 0 else (0 if k == 3 else 2),
                       [f"D 0 {bank} {gen} {ln_s} {stamp:x} " + " ".join(fields)])
                dispatched += 1

        while dispatched < args.dispatches:
            if rng.random() < 0.1:
                bank ^= 1
                gen = (gen + 1) % 256
            book = rng.randrange(args.books)
            stamp += rng.randrange(1, 5)

            def pick_ln_s():
                pick = rng.random()
                if pick < 0.8:
                    return int(round((base + rng.uniform(-1.5, 1.5)) * (1 << FRAC_LN)))
                if pick < 0.9:
                    return rng.randrange(INT32_MIN, INT32_MAX + 1)
                return rng.choice([INT32_MIN, INT32_MAX, 0, -1, 1])

            ln_s = pick_ln_s()
            chain = [s for s in pool if rng.random() < 0.5]
            even = [s for s in chain if s % 2 == 0]
            odd = [s for s in chain if s % 2 == 1]
            rng.shuffle(even)
            rng.shuffle(odd)
            restarts = 0
            i = 0
            previous = None
            while i < max(len(even), len(odd)) and dispatched < args.dispatches:
                lines = []
                if rng.random() < 0.03:
                    lines.append(f"R {rng.choice([100, 100, 90, 60, 30, 10, 3])}")
                if previous is not None and rng.random() < 0.12:
                    pair = previous  # same strikes back to back
                    if rng.random() < 0.5:
                        ln_s += rng.choice([0, 1, -1, 64, -64, 1 << 12, 1 << 18])
                        ln_s = sat32(ln_s)
                else:
                    pair = [even[i] if i < len(even) else None, odd[i] if i < len(odd) else None]
                    if rng.random() < 0.05:
                        pair[rng.randrange(2)] = None
                    i += 1
                previous = pair

                # The dispatch sees the chain before this step's strike event, so an
                # event on one of its strikes drops it in the lanes
                fields = lane_fields(pair, ln_s, bank, 0.05)

                # Strike add or removal in this step, often on a strike of this dispatch,
                # and often on more strikes of its block
                if rng.random() < 0.04:
                    candidates = [s for s in pair if s is not None] or pool
                    target = rng.choice(candidates) if rng.random() < 0.6 else rng.choice(pool)
                    members = [target]
                    if rng.random() < 0.5:
                        block = target // block_strikes
                        members += [s for s in pool
                                    if s // block_strikes == block and s != target and rng.random() < 0.7]
                    if alive[target] and rng.random() < 0.4:
                        members = [s for s in members if alive[s]]
                        for s in members:
                            alive[s] = False
                        lines.append(event(members, False))
                    else:
                        for s in members:
                            alive[s] = True
                            first[s] = True
                        lines.append(event(members, True))

                lines.append(f"D {book} {bank} {gen} {ln_s} {stamp:x} " + " ".join(fields))
                dispatched += 1

                # Host write, sometimes to the word this dispatch reads
                if rng.random() < 0.03:
                    used = [s for s in pair if s is not None]
                    if used and rng.random() < 0.5:
                        key = (bank, rng.choice(used))
                    else:
                        key = (rng.randrange(2), rng.choice(pool))
                    params[key] = any_strike(rng, base)
                    p = params[key]
                    lines.append(f"P {key[0]} {key[1]} {p.ln_k} {p.inv_m} {p.inv_sh} {p.c}")

                pick = rng.random()
                gap = 0 if pick < 0.88 else (rng.randrange(1, 16) if pick < 0.99 else 60)
                w.step(gap, lines)

                # Reset with work in flight, then everything is loaded again
                if resets and dispatched >= resets[0]:
                    resets.pop(0)
                    w.step(0, [f"Z {rng.randrange(1, 6)}"])
                    for s in pool:
                        alive[s] = False
                    for key in params:
                        params[key] = any_strike(rng, base)
                    load_strikes()

                if restarts < 2 and rng.random() < 0.02:
                    restarts += 1
                    ln_s = pick_ln_s()
                    stamp += 1
                    i = 0
        w.step(0, ["R 100"])

    # Accuracy over a wider random sweep that the RTL does not run
    srng = random.Random(args.seed + 1)
    for _ in range(args.samples):
        strike = real_strike(srng, base)
        ln_s = int(round((base + srng.uniform(-1.5, 1.5)) * (1 << FRAC_LN)))
        call, _ = delta_of(ln_s, strike.ln_k, strike.inv_m, strike.inv_sh, strike.c)
        check(call, ln_s, strike)

    errors = np.abs(np.array(calls) / 32768.0 - norm.cdf(np.array(d1s)))
    failed = int(np.count_nonzero(errors > ERROR_LIMIT))
    passed = len(errors) - failed
    if len(errors) == 0:
        failed = 1
    print(f"vectors: {w.steps} steps, {dispatched} dispatches, {len(pool)} strikes")
    print(f"accuracy: {len(errors)} deltas, maximum error {errors.max():.3e} (limit {ERROR_LIMIT:.1e})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
