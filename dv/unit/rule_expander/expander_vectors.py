#!/usr/bin/env python3
"""Reference strings of the rule expander, and the vector files of its testbench.

SRGE is also derived from its own definition, so that CGFE at chunk 1 is checked
against code that shares nothing with the CGFE recursion.
"""

import argparse
import random
import sys

PREFIX, SRGE, DIRPE2, DIRPE4, CGFE1, CGFE2, CGFE4 = range(7)
CHUNK = {PREFIX: 1, SRGE: 1, DIRPE2: 2, DIRPE4: 4, CGFE1: 1, CGFE2: 2, CGFE4: 4}
REFLECTED = {SRGE, CGFE1, CGFE2, CGFE4}
WORDS = {1: 1, 2: 2, 4: 4}
KEY_WORDS = 20
SEL_ZERO = 63

OP_INSERT, OP_DELETE = 1, 2
ST_OK, ST_FORMAT, ST_PROFILE, ST_RULE, ST_EXISTS = 0, 1, 2, 3, 4
ST_RANGE, ST_BUDGET = 6, 7

sys.setrecursionlimit(10000)


# strings as lists of (a, b) intervals, most significant chunk first

def mirror_first(strings, m):
    return [[(m - y, m - x)] + s[1:] for (x, y), s in ((s[0], s) for s in strings)]


def prepend(interval, p, strings, m):
    if p % 2 == 1:
        strings = mirror_first(strings, m)
    return [[interval] + s for s in strings]


def star(n, m):
    return [(0, m)] * n


def split(s, e, w, c):
    """Tail size, tail chunks, top chunks and tails of both ends of [s, e]."""
    t = 1 << (w - c)
    return t, (w - c) // c, s >> (w - c), e >> (w - c), s & (t - 1), e & (t - 1)


def g_strings(s, e, w, c):
    m = (1 << c) - 1
    if w == c:
        return [[(s, e)]]
    t, rest, ms, me, ts, te = split(s, e, w, c)
    if ms == me:
        return prepend((ms, ms), ms, g_strings(ts, te, w - c, c), m)
    if ts == 0 and te == t - 1:
        return [[(ms, me)] + star(rest, m)]
    if ts == 0:
        return ([[(ms, me - 1)] + star(rest, m)]
                + prepend((me, me), me, g_strings(0, te, w - c, c), m))
    if te == t - 1:
        return (prepend((ms, ms), ms, g_strings(ts, t - 1, w - c, c), m)
                + [[(ms + 1, me)] + star(rest, m)])
    n1, n3 = t - ts, te + 1
    e2 = [[(ms + 1, me - 1)] + star(rest, m)] if me - ms > 1 else []
    if (me - ms) % 2 == 1:
        if n1 <= n3:
            return (prepend((ms, me), ms, g_strings(ts, t - 1, w - c, c), m) + e2
                    + prepend((me, me), me, b_strings(te, n1, w - c, c), m))
        return (prepend((ms, ms), ms, u_strings(ts, n3, w - c, c), m) + e2
                + prepend((ms, me), me, g_strings(0, te, w - c, c), m))
    if n1 + n3 >= t:
        return (prepend((ms, me - 1), ms, g_strings(ts, t - 1, w - c, c), m)
                + prepend((ms + 1, me), me, g_strings(0, te, w - c, c), m))
    return (prepend((ms, ms), ms, g_strings(ts, t - 1, w - c, c), m) + e2
            + prepend((me, me), me, g_strings(0, te, w - c, c), m))


def b_strings(t_, k, w, c):
    m = (1 << c) - 1
    if k > t_:
        return []
    if k == 0:
        return g_strings(0, t_, w, c)
    if w == c:
        return [[(0, t_)]]
    t = 1 << (w - c)
    mt, tt, mk = t_ >> (w - c), t_ & (t - 1), k >> (w - c)
    if mk == mt:
        return prepend((mt, mt), mt, b_strings(tt, k & (t - 1), w - c, c), m)
    if tt + 1 >= mt * t - k:
        return prepend((0, mt), mt, g_strings(0, tt, w - c, c), m)
    return g_strings(0, t_, w, c)


def u_strings(s, k, w, c):
    m = (1 << c) - 1
    return mirror_first(b_strings((1 << w) - 1 - s, k, w, c), m)


def d_strings(s, e, w, c):
    m = (1 << c) - 1
    if w == c:
        return [[(s, e)]]
    t, rest, ms, me, ts, te = split(s, e, w, c)
    if ms == me:
        return [[(ms, ms)] + x for x in d_strings(ts, te, w - c, c)]
    out = []
    if ts > 0:
        out += [[(ms, ms)] + x for x in d_strings(ts, t - 1, w - c, c)]
    lo = ms if ts == 0 else ms + 1
    hi = me if te == t - 1 else me - 1
    if lo <= hi:
        out.append([(lo, hi)] + star(rest, m))
    if te < t - 1:
        out += [[(me, me)] + x for x in d_strings(0, te, w - c, c)]
    return out


def range_strings(lo, hi, mode, width):
    c = CHUNK[mode]
    if mode in REFLECTED:
        return g_strings(lo, hi, width, c)
    return d_strings(lo, hi, width, c)


# SRGE from its own definition, on strings of '0', '1' and '*'

def flip(strings):
    swap = {'0': '1', '1': '0', '*': '*'}
    return [swap[x[0]] + x[1:] for x in strings]


def srge(s, e, w):
    if w == 1:
        return [{(0, 0): '0', (1, 1): '1', (0, 1): '*'}[(s, e)]]
    h = 1 << (w - 1)
    if e < h:
        return ['0' + x for x in srge(s, e, w - 1)]
    if s >= h:
        return ['1' + x for x in flip(srge(s - h, e - h, w - 1))]
    if s == 0 and e == (1 << w) - 1:
        return ['*' * w]
    if s == 0:
        return ['0' + '*' * (w - 1)] + ['1' + x for x in flip(srge(0, e - h, w - 1))]
    if e == (1 << w) - 1:
        return ['0' + x for x in srge(s, h - 1, w - 1)] + ['1' + '*' * (w - 1)]
    left, right = h - s, e - h + 1
    if left <= right:
        return (['*' + x for x in srge(s, h - 1, w - 1)]
                + ['1' + x for x in flip(srge_bottom(e - h, left, w - 1))])
    return (['0' + x for x in srge_top(s, right, w - 1)]
            + ['*' + x for x in flip(srge(0, e - h, w - 1))])


def srge_bottom(t, k, w):
    if k > t:
        return []
    if k == 0:
        return srge(0, t, w)
    if w == 1:
        return ['*']
    h = 1 << (w - 1)
    if t < h:
        return ['0' + x for x in srge_bottom(t, k, w - 1)]
    if k >= h:
        return ['1' + x for x in flip(srge_bottom(t - h, k - h, w - 1))]
    if t - h + 1 >= h - k:
        return ['*' + x for x in flip(srge(0, t - h, w - 1))]
    return srge(0, t, w)


def srge_top(s, k, w):
    return flip(srge_bottom((1 << w) - 1 - s, k, w))


def srge_intervals(strings):
    table = {'0': (0, 0), '1': (1, 1), '*': (0, 1)}
    return [[table[ch] for ch in x] for x in strings]


# fence patterns and key codes

def string_code(string, c):
    """Value and care of the fence pattern, most significant chunk at the top."""
    m = (1 << c) - 1
    value = care = 0
    for a, b in string:
        value <<= m
        care <<= m
        for i in range(m):
            if i < a:
                value |= 1 << i
                care |= 1 << i
            elif i >= b:
                care |= 1 << i
    return value, care


def key_code(x, mode, width):
    c = CHUNK[mode]
    m = (1 << c) - 1
    chunks = [(x >> (width - c * (j + 1))) & m for j in range(width // c)]
    code = 0
    for j, v in enumerate(chunks):
        u = v
        if mode in REFLECTED and j > 0 and chunks[j - 1] % 2 == 1:
            u = m - v
        code = (code << m) | ((1 << u) - 1)
    return code


def matches(code, string_code_pair):
    value, care = string_code_pair
    return ((code ^ value) & care) == 0


# model checks on the model itself

def self_check(width, ranges, coverage):
    top = (1 << width) - 1
    if coverage:
        codes = {mode: [key_code(x, mode, width) for x in range(top + 1)] for mode in range(7)}
    for lo, hi in ranges:
        count = {}
        for mode in range(7):
            strings = range_strings(lo, hi, mode, width)
            count[mode] = len(strings)
            if not coverage:
                continue
            pairs = [string_code(s, CHUNK[mode]) for s in strings]
            covered = [any(matches(codes[mode][x], p) for p in pairs) for x in range(top + 1)]
            want = [lo <= x <= hi for x in range(top + 1)]
            if covered != want:
                raise SystemExit(f"model: mode {mode} [{lo}, {hi}] covers the wrong values")
        if range_strings(lo, hi, CGFE1, width) != srge_intervals(srge(lo, hi, width)):
            raise SystemExit(f"model: CGFE1 differs from SRGE on [{lo}, {hi}]")
        if range_strings(lo, hi, SRGE, width) != srge_intervals(srge(lo, hi, width)):
            raise SystemExit(f"model: SRGE differs from its own definition on [{lo}, {hi}]")
        for chunked, dirpe in ((CGFE2, DIRPE2), (CGFE4, DIRPE4), (CGFE1, PREFIX)):
            if count[chunked] > count[dirpe]:
                raise SystemExit(f"model: CGFE above DIRPE on [{lo}, {hi}]")
        for chunked in (CGFE1, CGFE2, CGFE4):
            if count[chunked] > count[SRGE]:
                raise SystemExit(f"model: CGFE above SRGE on [{lo}, {hi}]")


def spec_examples():
    assert d_strings(2, 9, 4, 2) == [[(0, 0), (2, 3)], [(1, 1), (0, 3)], [(2, 2), (0, 1)]]
    assert g_strings(2, 9, 4, 2) == [[(0, 1), (2, 3)], [(1, 2), (0, 1)]]
    assert g_strings(1, 6, 3, 1) == srge_intervals(['*01', '*1*'])
    assert len(d_strings(1, 65534, 16, 1)) == 30
    assert key_code(0b01001110, CGFE2, 8) == 0b001111111001


# vector files

class Writer:
    def __init__(self, out, width):
        self.out = out
        self.width = width
        self.commands = 0

    def profile(self, gap, entry_ready, hdr_ready, refuse):
        self.out.write(f"R {gap} {entry_ready} {hdr_ready} {refuse}\n")

    def reset(self, cycles):
        self.out.write(f"T {cycles}\n")

    def strings_line(self, field, strings, c):
        self.out.write(f"S {field} {len(strings)}")
        for s in strings:
            value, care = string_code(s, c)
            self.out.write(f" {value:x} {care:x}")
        self.out.write("\n")

    def group(self, lo, hi):
        """Seven single-field inserts of one range, modes 0 to 6."""
        self.out.write(f"X {lo} {hi}\n")
        for mode in range(7):
            strings = range_strings(lo, hi, mode, self.width)
            self.out.write(f"H {ST_OK} {len(strings)} {len(strings)} 1 1\n")
            self.strings_line(0, strings, CHUNK[mode])
        self.commands += 7

    def command(self, cmd):
        c = cmd
        self.out.write(
            "C {op} {raw} {status} {profile} {rule} {action:x} {value:x} {care:x} {budget} "
            "{first} {last}".format(**c))
        for f in range(3):
            self.out.write(f" {c['enable'][f]} {c['mode'][f]}")
        for f in range(3):
            self.out.write(f" {c['lo'][f]} {c['hi'][f]}")
        for sel in c['sel']:
            self.out.write(f" {sel}")
        self.out.write("\n")
        self.commands += 1

        status, fields = expected(c, self.width)
        if status in (ST_OK, ST_BUDGET) and c['op'] == OP_INSERT and c['status'] == ST_OK:
            counts = [len(fields[f]) if c['enable'][f] else 1 for f in range(3)]
            entries = counts[0] * counts[1] * counts[2]
        else:
            counts = [0, 0, 0]
            entries = 0
        self.out.write(f"H {status} {entries} {counts[0]} {counts[1]} {counts[2]}\n")
        if status == ST_OK and c['op'] == OP_INSERT:
            for f in range(3):
                if c['enable'][f]:
                    self.strings_line(f, fields[f], CHUNK[c['mode'][f]])
        return entries

    def end(self):
        self.out.write("E\n")


def expected(c, width):
    if c['op'] != OP_INSERT or c['status'] != ST_OK:
        return c['status'], None
    for f in range(3):
        if c['enable'][f] and c['lo'][f] > c['hi'][f]:
            return ST_RANGE, None
    fields = [range_strings(c['lo'][f], c['hi'][f], c['mode'][f], width)
              if c['enable'][f] else [] for f in range(3)]
    entries = 1
    for f in range(3):
        if c['enable'][f]:
            entries *= len(fields[f])
    if entries > c['budget']:
        return ST_BUDGET, fields
    return ST_OK, fields


def base_command(rng, width):
    return {
        'op': OP_INSERT, 'raw': OP_INSERT, 'status': ST_OK, 'profile': rng.randrange(4),
        'rule': rng.randrange(8192), 'action': rng.getrandbits(64),
        'value': rng.getrandbits(320), 'care': rng.getrandbits(320), 'budget': 900,
        'first': rng.randrange(8), 'last': rng.randrange(8),
        'enable': [0, 0, 0], 'mode': [0, 0, 0], 'lo': [0, 0, 0], 'hi': [0, 0, 0],
        'sel': [rng.randrange(64) for _ in range(KEY_WORDS)],
    }


def random_range(rng, width, small=False):
    top = (1 << width) - 1
    kind = rng.randrange(4) if not small else rng.choice([0, 2])
    if kind == 0:
        x = rng.randint(0, top)
        return x, x
    if kind == 1:
        return 0, top
    if kind == 2:
        lo = rng.randint(0, top)
        return lo, min(top, lo + rng.randint(0, 63))
    a, b = rng.randint(0, top), rng.randint(0, top)
    return min(a, b), max(a, b)


def placed_command(rng, width, fields, small=False):
    """An insert with the given enabled fields and a random placement of their words."""
    c = base_command(rng, width)
    for f in fields:
        c['enable'][f] = 1
        c['mode'][f] = rng.randrange(7)
        c['lo'][f], c['hi'][f] = random_range(rng, width, small)
    # every used word is placed at least once, some at two key words
    slots = list(range(KEY_WORDS))
    rng.shuffle(slots)
    for f in fields:
        for k in range(WORDS[CHUNK[c['mode'][f]]]):
            for _ in range(1 + (rng.random() < 0.3)):
                if slots:
                    c['sel'][slots.pop()] = 32 + 4 * f + k
    return c


def directed_ranges(width):
    top = (1 << width) - 1
    out = [(0, top), (1, top - 1), (0, 0), (top, top), (top // 2, top // 2 + 1), (2, 9),
           (1, top), (0, top - 1), (0, 1), (top - 1, top)]
    # one value across every chunk boundary, and a short run on either side
    for j in range(1, width):
        for k in (1, 2, 3, 5, (top >> j)):
            b = k << j
            if 0 < b <= top:
                out += [(b - 1, b), (b - 1, min(top, b + 3)), (max(0, b - 4), b)]
    return out


def chunk_parity_ranges(rng, width, count):
    """Ranges whose most significant chunks differ by an odd or an even amount."""
    out = []
    for c in (2, 4):
        m = (1 << c) - 1
        t = 1 << (width - c)
        for _ in range(count):
            ms = rng.randint(0, m - 1)
            me = rng.randint(ms + 1, m)
            ts = rng.randint(1, t - 1)
            te = rng.randint(0, t - 2)
            if rng.random() < 0.3:
                te = t - 1 - ts if rng.random() < 0.5 else t - ts
                te = max(0, min(t - 2, te))
            out.append((ms * t + ts, me * t + te))
    return out


def write_exhaustive(out, width):
    w = Writer(out, width)
    top = (1 << width) - 1
    # the small width is short enough to run with a slow consumer, so headers overlap entries
    if width <= 4:
        w.profile(0, 10, 90, 0)
    else:
        w.profile(10, 90, 90, 0)
    for lo in range(top + 1):
        for hi in range(lo, top + 1):
            w.group(lo, hi)
    w.end()
    return w.commands


def write_random(out, width, seed):
    rng = random.Random(seed)
    w = Writer(out, width)
    top = (1 << width) - 1

    # single-field groups in all seven modes
    w.profile(20, 80, 80, 0)
    for lo, hi in directed_ranges(width):
        w.group(lo, hi)
    for lo, hi in chunk_parity_ranges(rng, width, 150):
        w.group(lo, hi)
    for _ in range(400):
        w.group(*random_range(rng, width))

    # cross product and overlay, one to three fields in every field position
    w.profile(30, 70, 70, 20)
    for _ in range(150):
        fields = sorted(rng.sample(range(3), rng.randint(1, 3)))
        c = placed_command(rng, width, fields, small=len(fields) == 3)
        if rng.random() < 0.2:
            c['budget'] = 65535
        w.command(c)
    # every encoded word of every field at every key word
    for f in range(3):
        for rotation in range(4):
            c = placed_command(rng, width, [f], small=True)
            c['mode'][f] = rng.choice([DIRPE4, CGFE4])
            c['sel'] = [32 + 4 * f + (word + rotation) % 4 for word in range(KEY_WORDS)]
            w.command(c)
    # one encoded word placed at every key word, and no word placed at all
    c = placed_command(rng, width, [1])
    c['sel'] = [36] * KEY_WORDS
    w.command(c)
    c = placed_command(rng, width, [0, 2])
    c['sel'] = [rng.randrange(32) for _ in range(KEY_WORDS)]
    w.command(c)
    # no field enabled gives one entry, the pattern
    c = base_command(rng, width)
    w.command(c)

    # statuses and pass-through
    c = placed_command(rng, width, [0, 1])
    c['lo'][1], c['hi'][1] = 9, 8
    w.command(c)
    c = placed_command(rng, width, [2])
    c['lo'][0], c['hi'][0] = 200, 100
    w.command(c)
    for _ in range(20):
        c = placed_command(rng, width, [0, 1])
        status, fields = expected(c, width)
        n = len(fields[0]) * len(fields[1]) if fields else 0
        if n > 1:
            c['budget'] = n - 1 if rng.random() < 0.5 else n
        w.command(c)
    for status in (ST_FORMAT, ST_PROFILE, ST_RULE, ST_EXISTS):
        c = placed_command(rng, width, [0, 1, 2])
        c['status'] = status
        w.command(c)
    for _ in range(6):
        c = base_command(rng, width)
        c['op'] = c['raw'] = OP_DELETE
        c['status'] = rng.choice([ST_OK, ST_PROFILE, ST_RULE])
        w.command(c)
    c = base_command(rng, width)
    c['op'] = 0
    c['raw'] = 9
    c['status'] = ST_FORMAT
    w.command(c)

    # refusals by the update engine while the previous rule still emits, mixed with deletes
    # and commands refused by their status
    w.profile(0, 10, 90, 50)
    for _ in range(400):
        fields = sorted(rng.sample(range(3), rng.randint(1, 2)))
        c = placed_command(rng, width, fields)
        for f in fields:
            a, b = rng.randint(0, top), rng.randint(0, top)
            c['lo'][f], c['hi'][f] = min(a, b), max(a, b)
        c['budget'] = 65535
        w.command(c)
        r = rng.random()
        if r < 0.2:
            d = base_command(rng, width)
            d['op'] = d['raw'] = OP_DELETE
            d['status'] = rng.choice([ST_OK, ST_OK, ST_RULE])
            w.command(d)
        elif r < 0.3:
            d = placed_command(rng, width, [0])
            d['status'] = rng.choice([ST_PROFILE, ST_RULE, ST_EXISTS])
            w.command(d)

    # reset with commands, headers and entries in flight
    for cycles in (5, 40, 150, 400):
        w.profile(0, 30, 50, 20)
        for _ in range(6):
            w.command(placed_command(rng, width, [0, 1]))
        w.reset(cycles)

    # back to back, counted during the previous emission under backpressure
    w.profile(0, 10, 90, 10)
    for _ in range(120):
        c = placed_command(rng, width, sorted(rng.sample(range(3), rng.randint(1, 2))))
        w.command(c)
        if rng.random() < 0.2:
            d = base_command(rng, width)
            d['op'] = d['raw'] = OP_DELETE
            w.command(d)
    w.end()
    return w.commands


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--kind", choices=["exhaustive", "random"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    spec_examples()
    rng = random.Random(args.seed)
    self_check(4, [(lo, hi) for lo in range(16) for hi in range(lo, 16)], True)
    sample = [sorted((rng.randrange(256), rng.randrange(256))) for _ in range(300)]
    self_check(8, sample, True)
    top = (1 << args.width) - 1
    sample = [sorted((rng.randint(0, top), rng.randint(0, top))) for _ in range(2000)]
    self_check(args.width, sample, False)
    with open(args.out, "w") as out:
        if args.kind == "exhaustive":
            n = write_exhaustive(out, args.width)
        else:
            n = write_random(out, args.width, args.seed)
    print(f"{args.out}: {n} commands at width {args.width}")


if __name__ == "__main__":
    main()
