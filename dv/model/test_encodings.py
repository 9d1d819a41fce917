import random
import unittest

from ila_model import encodings as enc

MODES = range(7)


def chunk_masks(mode, width):
    """Values whose key code matches each chunk interval, as bit sets.

    The sets are built from the key code bits and the fence pattern bits of
    every interval, so the check below exercises both.
    """
    chunk = enc.MODE_CHUNK[mode]
    fence = (1 << chunk) - 1
    positions = width // chunk
    codes = [enc.key_code(mode, x, width) for x in range(1 << width)]
    masks = []
    for position in range(positions):
        shift = (positions - 1 - position) * fence
        table = {}
        for low in range(fence + 1):
            for high in range(low, fence + 1):
                value, care = enc.pattern(((low, high),), chunk)
                bits = 0
                for x, code in enumerate(codes):
                    if ((code >> shift) ^ value) & care == 0:
                        bits |= 1 << x
                table[(low, high)] = bits
        masks.append(table)
    return masks


def covered(strings, masks, everything):
    bits = 0
    for string in strings:
        hit = everything
        for position, interval in enumerate(string):
            hit &= masks[position][interval]
        bits |= hit
    return bits


def corner_ranges_16():
    out = [(0, 65535), (1, 65534), (0, 0), (65535, 65535), (0, 65534), (1, 65535),
           (32767, 32768), (32768, 32768), (0, 32767), (32768, 65535)]
    for chunk in (1, 2, 4):
        step = 1 << chunk
        for level in range(chunk, 16, chunk):
            boundary = 1 << level
            for multiple in (1, step - 1, step):
                edge = boundary * multiple
                if edge <= 0 or edge > 65535:
                    continue
                out.append((edge - 1, edge))
                out.append((edge - 2, edge))
                out.append((edge - 1, edge + 1))
                out.append((edge - 1, min(65535, edge + boundary)))
                out.append((max(0, edge - boundary - 1), edge))
        top = 1 << (16 - chunk)
        for first in range(0, 1 << chunk):
            for last in range(first, 1 << chunk):
                out.append((first * top + 1, last * top + top - 2))
                out.append((first * top + top - 1, last * top))
    return sorted(set(r for r in out if 0 <= r[0] <= r[1] <= 65535))


class EncodingExamples(unittest.TestCase):
    def test_cgfe_value_example(self):
        self.assertEqual(enc.key_code(enc.MODE_CGFE2, 0b01001110, 8), 0b001111111001)

    def test_dirpe_value_example(self):
        self.assertEqual(enc.key_code(enc.MODE_DIRPE2, 0b01001110, 8), 0b001000111011)

    def test_gray_code_at_chunk_one(self):
        for x in range(1 << 10):
            self.assertEqual(enc.key_code(enc.MODE_SRGE, x, 10), enc.gray(x))
            self.assertEqual(enc.key_code(enc.MODE_PREFIX, x, 10), x)

    def test_srge_example(self):
        self.assertEqual(enc.srge(1, 6, 3), ("*01", "*1*"))
        self.assertEqual(enc.cgfe(1, 6, 3, 1), (((0, 1), (0, 0), (1, 1)), ((0, 1), (1, 1), (0, 1))))

    def test_dirpe_and_cgfe_example(self):
        self.assertEqual(enc.dirpe(2, 9, 4, 2), (((0, 0), (2, 3)), ((1, 1), (0, 3)), ((2, 2), (0, 1))))
        self.assertEqual(enc.cgfe(2, 9, 4, 2), (((0, 1), (2, 3)), ((1, 2), (0, 1))))

    def test_paper_figure_ranges(self):
        # figures 3 and 4 of the CGFE paper
        self.assertEqual(enc.cgfe(6, 9, 4, 2), (((1, 2), (0, 1)),))
        # the partial top encoding of the start side covers 27 as well as 26,
        # where the figure covers 26 alone, at the same count
        self.assertEqual(enc.cgfe(26, 36, 6, 2),
                         (((1, 1), (1, 1), (2, 3)), ((1, 2), (0, 0), (0, 3)), ((1, 2), (1, 1), (3, 3))))

    def test_code_widths(self):
        expected = {0: 16, 1: 16, 2: 24, 3: 60, 4: 16, 5: 24, 6: 60}
        for mode, width in expected.items():
            self.assertEqual(enc.code_width(mode), width)
            self.assertLess(enc.key_code(mode, 65535), 1 << width)


class ExhaustiveEightBits(unittest.TestCase):
    width = 8

    def test_match_iff_in_range(self):
        everything = (1 << (1 << self.width)) - 1
        for mode in MODES:
            masks = chunk_masks(mode, self.width)
            for low in range(1 << self.width):
                for high in range(low, 1 << self.width):
                    strings = enc.mode_strings(mode, low, high, self.width)
                    want = ((1 << (high + 1)) - 1) ^ ((1 << low) - 1)
                    if covered(strings, masks, everything) != want:
                        self.fail("mode %d range [%d, %d]" % (mode, low, high))

    def test_prefix_is_greedy_cover(self):
        for low in range(256):
            for high in range(low, 256):
                split = [enc.string_text(s, 1) for s in enc.dirpe(low, high, 8, 1)]
                self.assertEqual(split, enc.prefix_cover(low, high, 8))

    def test_srge_own_terms(self):
        for width in range(1, 9):
            for low in range(1 << width):
                for high in range(low, 1 << width):
                    own = enc.srge(low, high, width)
                    self.assertEqual(tuple(enc.srge_to_intervals(s) for s in own),
                                     enc.cgfe(low, high, width, 1), (width, low, high))

    def test_srge_own_terms_match(self):
        everything = (1 << 256) - 1
        chars = []
        for position in range(8):
            table = {"*": everything, "0": 0, "1": 0}
            for x in range(256):
                bit = (enc.gray(x) >> (7 - position)) & 1
                table[str(bit)] |= 1 << x
            chars.append(table)
        for low in range(256):
            for high in range(low, 256):
                bits = 0
                for string in enc.srge(low, high, 8):
                    hit = everything
                    for position, char in enumerate(string):
                        hit &= chars[position][char]
                    bits |= hit
                self.assertEqual(bits, ((1 << (high + 1)) - 1) ^ ((1 << low) - 1), (low, high))

    def test_cgfe_never_above_dirpe_nor_srge(self):
        for low in range(256):
            for high in range(low, 256):
                srge = len(enc.srge(low, high, 8))
                for chunk in (1, 2, 4):
                    count = len(enc.cgfe(low, high, 8, chunk))
                    self.assertLessEqual(count, len(enc.dirpe(low, high, 8, chunk)))
                    self.assertLessEqual(count, srge)

    def test_partial_encodings_cover(self):
        everything = (1 << 256) - 1
        for mode in (enc.MODE_CGFE1, enc.MODE_CGFE2, enc.MODE_CGFE4):
            chunk = enc.MODE_CHUNK[mode]
            masks = chunk_masks(mode, 8)
            for last in range(256):
                inside = (1 << (last + 1)) - 1
                for need in range(last + 2):
                    bits = covered(enc.partial_bottom(last, need, 8, chunk), masks, everything)
                    wanted = inside ^ ((1 << need) - 1) if need <= last else 0
                    self.assertEqual(bits & ~inside, 0, (mode, last, need))
                    self.assertEqual(bits & wanted, wanted, (mode, last, need))
                    top = covered(enc.partial_top(255 - last, need, 8, chunk), masks, everything)
                    mirrored = int(format(bits, "0256b")[::-1], 2)
                    self.assertEqual(top, mirrored, (mode, last, need))


class SixteenBits(unittest.TestCase):
    def check(self, low, high):
        samples = {0, 65535, low, high, max(0, low - 1), min(65535, high + 1),
                   (low + high) // 2}
        rng = random.Random(low * 65536 + high)
        samples.update(rng.randrange(65536) for _ in range(48))
        samples.update(rng.randint(low, high) for _ in range(48))
        for chunk in (1, 2, 4):
            for edge in (low, high):
                for delta in (-1, 1, -(1 << chunk), 1 << chunk):
                    if 0 <= edge + delta <= 65535:
                        samples.add(edge + delta)
        srge = enc.srge(low, high, 16)
        self.assertEqual(tuple(enc.srge_to_intervals(s) for s in srge), enc.cgfe(low, high, 16, 1))
        for mode in MODES:
            patterns = [enc.pattern(s, enc.MODE_CHUNK[mode]) for s in enc.mode_strings(mode, low, high)]
            for x in samples:
                code = enc.key_code(mode, x)
                hit = any((code ^ value) & care == 0 for value, care in patterns)
                self.assertEqual(hit, low <= x <= high, (mode, low, high, x))
        for chunk in (1, 2, 4):
            count = len(enc.cgfe(low, high, 16, chunk))
            self.assertLessEqual(count, len(enc.dirpe(low, high, 16, chunk)))
            self.assertLessEqual(count, len(srge))
        self.assertEqual([enc.string_text(s, 1) for s in enc.dirpe(low, high, 16, 1)],
                         enc.prefix_cover(low, high, 16))

    def test_corner_ranges(self):
        for low, high in corner_ranges_16():
            self.check(low, high)

    def test_random_ranges(self):
        rng = random.Random(0x1615)
        for _ in range(300):
            low, high = sorted((rng.randrange(65536), rng.randrange(65536)))
            self.check(low, high)
            start = rng.randrange(65536)
            self.check(start, min(65535, start + rng.randrange(64)))

    def test_worst_cases(self):
        limits = {0: 30, 1: 28, 2: 15, 3: 7, 4: 28, 5: 15, 6: 7}
        rng = random.Random(0x3028)
        ranges = corner_ranges_16() + [(1, 65534), (0x5555, 0xAAAA), (0x1111, 0xEEEE)]
        ranges += [tuple(sorted((rng.randrange(65536), rng.randrange(65536)))) for _ in range(2000)]
        for mode, limit in limits.items():
            for low, high in ranges:
                self.assertLessEqual(len(enc.mode_strings(mode, low, high)), limit)
        # ranges that reach the register figures, found by extending the 8- and 10-bit maxima
        reached = {enc.MODE_PREFIX: (1, 65534), enc.MODE_SRGE: (1, 49150), enc.MODE_CGFE1: (1, 49150),
                   enc.MODE_DIRPE2: (1, 38228), enc.MODE_CGFE2: (1, 54612), enc.MODE_DIRPE4: (1, 65534),
                   enc.MODE_CGFE4: (1, 54612)}
        for mode, (low, high) in reached.items():
            self.assertEqual(len(enc.mode_strings(mode, low, high)), limits[mode])


if __name__ == "__main__":
    unittest.main()
