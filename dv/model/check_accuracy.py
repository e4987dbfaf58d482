import math
import os
import sys

import numpy as np
from scipy.stats import norm

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from host import encode
from qlb_model import call_delta, ln_s

LIMIT = 1.0e-4


def main():
    rng = np.random.default_rng(7177)
    worst, worst_case, count = 0.0, None, 0
    for _ in range(20000):
        vol = math.exp(rng.uniform(math.log(0.005), math.log(2.0)))
        expiry = rng.uniform(0.01, 2.0)
        sigma = vol / math.sqrt(expiry)
        rate = rng.uniform(-0.02, 0.1)
        strike = math.exp(rng.uniform(math.log(20), math.log(2.0e9)))
        source = (strike, sigma, expiry, rate)
        prm = encode(*source)
        for _ in range(10):
            mid = int(round(strike * math.exp(rng.uniform(-7, 7) * vol)))
            if not 1 <= mid < 1 << 33:
                continue
            call = call_delta(ln_s(mid), prm)
            d1 = (math.log(mid) - math.log(strike)) / vol + (rate + sigma * sigma / 2) * expiry / vol
            error = abs(call / 32768 - norm.cdf(d1))
            count += 1
            if error > worst:
                worst, worst_case = error, (mid, strike, sigma, expiry, rate)
    print(f'{count} deltas with sigma*sqrt(T) >= 0.005')
    print(f'maximum absolute error {worst:.3e} at mid {worst_case[0]}, strike {worst_case[1]:.1f}, '
          f'sigma {worst_case[2]:.4f}, T {worst_case[3]:.3f}, r {worst_case[4]:.4f}')
    if worst > LIMIT:
        print(f'FAIL: above {LIMIT:.1e}')
        return 1
    print(f'PASS: at most {LIMIT:.1e}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
