#!/usr/bin/env python3
"""Entry counts of churn rules: two 16-bit range fields in CGFE at chunk 2.

Writes one hexadecimal count a line for the update engine testbench. The
counts follow the case tables of "Illescas-ACL interface specification",
section "Reflected modes (SRGE and CGFE)", and the range classes of its
section "Churn workload". Only the number of strings is computed.
"""
import functools
import random
import sys

CHUNK = 2
WIDTH = 16
M = (1 << CHUNK) - 1


@functools.lru_cache(maxsize=None)
def g_count(s, e, w):
    if w == CHUNK:
        return 1
    t = 1 << (w - CHUNK)
    ms, me, ts, te = s // t, e // t, s % t, e % t
    if ms == me:
        return g_count(ts, te, w - CHUNK)
    if ts == 0 and te == t - 1:
        return 1
    if ts == 0:
        return 1 + g_count(0, te, w - CHUNK)
    if te == t - 1:
        return g_count(ts, t - 1, w - CHUNK) + 1
    n1, n3 = t - ts, te + 1
    middle = 1 if me - ms > 1 else 0
    if (me - ms) % 2 == 1:
        if n1 <= n3:
            return g_count(ts, t - 1, w - CHUNK) + middle + b_count(te, n1, w - CHUNK)
        return u_count(ts, n3, w - CHUNK) + middle + g_count(0, te, w - CHUNK)
    if n1 + n3 >= t:
        return g_count(ts, t - 1, w - CHUNK) + g_count(0, te, w - CHUNK)
    return g_count(ts, t - 1, w - CHUNK) + middle + g_count(0, te, w - CHUNK)


@functools.lru_cache(maxsize=None)
def b_count(t, k, w):
    if k > t:
        return 0
    if k == 0:
        return g_count(0, t, w)
    if w == CHUNK:
        return 1
    size = 1 << (w - CHUNK)
    mt, tt, mk = t // size, t % size, k // size
    if mk == mt:
        return b_count(tt, k % size, w - CHUNK)
    if tt + 1 >= mt * size - k:
        return g_count(0, tt, w - CHUNK)
    return g_count(0, t, w)


def u_count(s, k, w):
    return b_count((1 << w) - 1 - s, k, w)


def draw_range(rng):
    top = (1 << WIDTH) - 1
    kind = rng.randrange(4)
    if kind == 0:
        value = rng.randint(0, top)
        return value, value
    if kind == 1:
        return 0, top
    if kind == 2:
        low = rng.randint(0, top)
        return low, min(top, low + rng.randint(1, 64) - 1)
    a, b = rng.randint(0, top), rng.randint(0, top)
    return min(a, b), max(a, b)


def main():
    rules = int(sys.argv[1])
    seed = int(sys.argv[2])
    rng = random.Random(seed)
    for _ in range(rules):
        count = 1
        for _ in range(2):
            low, high = draw_range(rng)
            count *= g_count(low, high, WIDTH)
        print(f"{count:04x}")


if __name__ == "__main__":
    main()
