from functools import lru_cache

MODE_PREFIX = 0
MODE_SRGE = 1
MODE_DIRPE2 = 2
MODE_DIRPE4 = 3
MODE_CGFE1 = 4
MODE_CGFE2 = 5
MODE_CGFE4 = 6
MODE_RESERVED = 7

MODE_NAMES = {
    MODE_PREFIX: "prefix",
    MODE_SRGE: "srge",
    MODE_DIRPE2: "dirpe2",
    MODE_DIRPE4: "dirpe4",
    MODE_CGFE1: "cgfe1",
    MODE_CGFE2: "cgfe2",
    MODE_CGFE4: "cgfe4",
}

# chunk size and reflection of each mode
MODE_CHUNK = {0: 1, 1: 1, 2: 2, 3: 4, 4: 1, 5: 2, 6: 4}
MODE_REFLECTED = {0: False, 1: True, 2: False, 3: False, 4: True, 5: True, 6: True}

RANGE_WIDTH = 16


def code_width(mode, width=RANGE_WIDTH):
    chunk = MODE_CHUNK[mode]
    return (width // chunk) * ((1 << chunk) - 1)


def mode_words(mode, width=RANGE_WIDTH):
    return (code_width(mode, width) + 15) // 16


def chunks_of(value, width, chunk):
    mask = (1 << chunk) - 1
    return [(value >> shift) & mask for shift in range(width - chunk, -1, -chunk)]


def chunk_code(value, width, chunk, reflected):
    """Per-chunk fence values of the key code, most significant chunk first."""
    top = (1 << chunk) - 1
    values = chunks_of(value, width, chunk)
    out = [values[0]]
    for index in range(1, len(values)):
        if reflected and values[index - 1] & 1:
            out.append(top - values[index])
        else:
            out.append(values[index])
    return out


def key_code(mode, value, width=RANGE_WIDTH):
    chunk = MODE_CHUNK[mode]
    fence = (1 << chunk) - 1
    code = 0
    for part in chunk_code(value, width, chunk, MODE_REFLECTED[mode]):
        code = (code << fence) | ((1 << part) - 1)
    return code


def pattern(string, chunk):
    """Value and care bits of a string of chunk intervals."""
    fence = (1 << chunk) - 1
    value = 0
    care = 0
    for low, high in string:
        chunk_value = (1 << low) - 1
        chunk_care = chunk_value | (((1 << fence) - 1) & ~((1 << high) - 1))
        value = (value << fence) | chunk_value
        care = (care << fence) | chunk_care
    return value, care


# DIRPE split, prefix at chunk 1

@lru_cache(maxsize=None)
def dirpe(start, end, width, chunk):
    top = (1 << chunk) - 1
    if width == chunk:
        return (((start, end),),)
    tail = 1 << (width - chunk)
    start_msc, start_tail = divmod(start, tail)
    end_msc, end_tail = divmod(end, tail)
    stars = ((0, top),) * ((width - chunk) // chunk)
    if start_msc == end_msc:
        return tuple(((start_msc, start_msc),) + s
                     for s in dirpe(start_tail, end_tail, width - chunk, chunk))
    out = []
    if start_tail > 0:
        out += [((start_msc, start_msc),) + s
                for s in dirpe(start_tail, tail - 1, width - chunk, chunk)]
    low = start_msc if start_tail == 0 else start_msc + 1
    high = end_msc if end_tail == tail - 1 else end_msc - 1
    if low <= high:
        out.append(((low, high),) + stars)
    if end_tail < tail - 1:
        out += [((end_msc, end_msc),) + s
                for s in dirpe(0, end_tail, width - chunk, chunk)]
    return tuple(out)


# CGFE recursion, SRGE at chunk 1

def _extend(low, high, parity, strings, top):
    out = []
    for string in strings:
        if parity & 1:
            first_low, first_high = string[0]
            string = ((top - first_high, top - first_low),) + string[1:]
        out.append(((low, high),) + string)
    return out


@lru_cache(maxsize=None)
def cgfe(start, end, width, chunk):
    top = (1 << chunk) - 1
    if width == chunk:
        return (((start, end),),)
    tail = 1 << (width - chunk)
    sub = width - chunk
    ms, ts = divmod(start, tail)
    me, te = divmod(end, tail)
    stars = ((0, top),) * (sub // chunk)

    # local
    if ms == me:
        return tuple(_extend(ms, ms, ms, cgfe(ts, te, sub, chunk), top))

    # middle, bottom and top
    if ts == 0 and te == tail - 1:
        return (((ms, me),) + stars,)
    if ts == 0:
        return tuple([((ms, me - 1),) + stars]
                     + _extend(me, me, me, cgfe(0, te, sub, chunk), top))
    if te == tail - 1:
        return tuple(_extend(ms, ms, ms, cgfe(ts, tail - 1, sub, chunk), top)
                     + [((ms + 1, me),) + stars])

    # regular
    start_count = tail - ts
    end_count = te + 1
    middle = [((ms + 1, me - 1),) + stars] if me - ms > 1 else []
    if (me - ms) & 1:
        if start_count <= end_count:
            return tuple(_extend(ms, me, ms, cgfe(ts, tail - 1, sub, chunk), top)
                         + middle
                         + _extend(me, me, me, partial_bottom(te, start_count, sub, chunk), top))
        return tuple(_extend(ms, ms, ms, partial_top(ts, end_count, sub, chunk), top)
                     + middle
                     + _extend(ms, me, me, cgfe(0, te, sub, chunk), top))
    if start_count + end_count >= tail:
        return tuple(_extend(ms, me - 1, ms, cgfe(ts, tail - 1, sub, chunk), top)
                     + _extend(ms + 1, me, me, cgfe(0, te, sub, chunk), top))
    return tuple(_extend(ms, ms, ms, cgfe(ts, tail - 1, sub, chunk), top)
                 + middle
                 + _extend(me, me, me, cgfe(0, te, sub, chunk), top))


@lru_cache(maxsize=None)
def partial_bottom(last, covered, width, chunk):
    """Strings for [0, last] when the values below covered need no string."""
    top = (1 << chunk) - 1
    if covered > last:
        return ()
    if covered == 0:
        return cgfe(0, last, width, chunk)
    if width == chunk:
        return (((0, last),),)
    tail = 1 << (width - chunk)
    mt, tt = divmod(last, tail)
    mk = covered // tail
    if mk == mt:
        return tuple(_extend(mt, mt, mt,
                             partial_bottom(tt, covered % tail, width - chunk, chunk), top))
    if tt + 1 >= mt * tail - covered:
        return tuple(_extend(0, mt, mt, cgfe(0, tt, width - chunk, chunk), top))
    return cgfe(0, last, width, chunk)


@lru_cache(maxsize=None)
def partial_top(first, covered, width, chunk):
    top = (1 << chunk) - 1
    mirror = partial_bottom((1 << width) - 1 - first, covered, width, chunk)
    return tuple(((top - s[0][1], top - s[0][0]),) + s[1:] for s in mirror)


# SRGE on Gray-code strings of 0, 1 and *

def _flip(strings):
    swap = {"0": "1", "1": "0", "*": "*"}
    return [swap[s[0]] + s[1:] for s in strings]


@lru_cache(maxsize=None)
def srge(start, end, width):
    if width == 1:
        return (str(start),) if start == end else ("*",)
    half = 1 << (width - 1)
    rest = width - 1
    if end < half:
        return tuple("0" + s for s in srge(start, end, rest))
    if start >= half:
        return tuple("1" + s for s in _flip(srge(start - half, end - half, rest)))
    if start == 0 and end == (1 << width) - 1:
        return ("*" * width,)
    if start == 0:
        return tuple(["0" + "*" * rest]
                     + ["1" + s for s in _flip(srge(0, end - half, rest))])
    if end == (1 << width) - 1:
        return tuple(["0" + s for s in srge(start, half - 1, rest)]
                     + ["1" + "*" * rest])
    below = half - start
    above = end - half + 1
    if below <= above:
        return tuple(["*" + s for s in srge(start, half - 1, rest)]
                     + ["1" + s for s in _flip(srge_bottom(end - half, below, rest))])
    return tuple(["0" + s for s in srge_top(start, above, rest)]
                 + ["*" + s for s in _flip(srge(0, end - half, rest))])


@lru_cache(maxsize=None)
def srge_bottom(last, covered, width):
    if covered > last:
        return ()
    if covered == 0:
        return srge(0, last, width)
    if width == 1:
        return ("*",)
    half = 1 << (width - 1)
    rest = width - 1
    if last < half:
        return tuple("0" + s for s in srge_bottom(last, covered, rest))
    if covered >= half:
        return tuple("1" + s for s in _flip(srge_bottom(last - half, covered - half, rest)))
    if last - half + 1 >= half - covered:
        return tuple("*" + s for s in _flip(srge(0, last - half, rest)))
    return srge(0, last, width)


def srge_top(first, covered, width):
    return tuple(_flip(srge_bottom((1 << width) - 1 - first, covered, width)))


def srge_to_intervals(string):
    table = {"0": (0, 0), "1": (1, 1), "*": (0, 1)}
    return tuple(table[char] for char in string)


def gray(value):
    return value ^ (value >> 1)


def srge_matches(string, value, width):
    bits = format(gray(value), "0%db" % width)
    return all(s == "*" or s == b for s, b in zip(string, bits))


# greedy minimal prefix cover, ascending

def prefix_cover(start, end, width):
    out = []
    low = start
    while low <= end:
        size = 0
        while size < width and low % (1 << (size + 1)) == 0 and low + (1 << (size + 1)) - 1 <= end:
            size += 1
        fixed = format(low >> size, "0%db" % (width - size)) if size < width else ""
        out.append(fixed + "*" * size)
        low += 1 << size
    return out


# strings of a mode

def mode_strings(mode, low, high, width=RANGE_WIDTH):
    chunk = MODE_CHUNK[mode]
    if MODE_REFLECTED[mode]:
        return cgfe(low, high, width, chunk)
    return dirpe(low, high, width, chunk)


def string_text(string, chunk):
    if chunk == 1:
        return "".join({(0, 0): "0", (1, 1): "1", (0, 1): "*"}[i] for i in string)
    return "".join("[%d,%d]" % interval for interval in string)
