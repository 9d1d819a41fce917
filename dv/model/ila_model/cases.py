import json
import os
import random

from . import device as dev
from . import encodings as enc
from .casefile import CaseWriter, field_vector

CASES_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases"))

# fixed seeds of the generated cases
SEED_RANGES = 0x5EED0001
SEED_FIELDS = 0x5EED0002
SEED_STATUS = 0x5EED0003
SEED_PROFILE = 0x5EED0004
SEED_BACK2BACK = 0x5EED0005
SEED_DELETE_CHAIN = 0x5EED0006
SEED_R5_WRITE = 0x5EED0007
SEED_RESET = 0x5EED0008
SEED_STALL = 0x5EED0009
SEED_WRITE_OFFSET = 0x5EED000A
SEED_DISABLED_REGION = 0x5EED000B
SEED_REGION_ISOLATION = 0x5EED000C


def prf(profile, offset):
    return dev.REG_PROFILE_BASE + dev.PROFILE_STRIDE * profile + offset


def range_register(fields):
    value = 0
    for index, field in enumerate(fields):
        if field is None:
            continue
        mode, source = field
        value |= (1 | (mode << 1) | (source << 4)) << (10 * index)
    return value


def select_registers(selects):
    words = [dev.SEL_ZERO] * dev.KEY_WORDS
    for word, select in selects.items():
        words[word] = select
    return [sum(words[5 * r + i] << (6 * i) for i in range(5)) for r in range(4)]


def ctrl_value(first, last, enable=True):
    return int(enable) | (first << 4) | (last << 8)


def encoded(field, part):
    return dev.SEL_ENC_BASE + 4 * field + part


class Scenario:
    """Case writer with the profile bookkeeping that the generators share."""

    def __init__(self, title, seed):
        self.writer = CaseWriter(title)
        self.rng = random.Random(seed)
        self.inserts = []
        self.tag = 0

    def expect(self, response, wanted, what):
        if response != wanted:
            raise AssertionError("%s answered %d, the case needs %d" % (what, response, wanted))

    def setup(self, profile, first, last, fields, selects, budget=None):
        w = self.writer
        self.expect(w.cfg(prf(profile, dev.PRF_RANGE), range_register(fields)), 0, "range write")
        for offset, value in zip(dev.PRF_KEY_SEL, select_registers(selects)):
            self.expect(w.cfg(prf(profile, offset), value), 0, "select write")
        if budget is not None:
            self.expect(w.cfg(prf(profile, dev.PRF_BUDGET), budget), 0, "budget write")
        self.expect(w.cfg(prf(profile, dev.PRF_CTRL), ctrl_value(first, last)), 0, "enable write")

    def disable(self, profile):
        self.expect(self.writer.cfg(prf(profile, dev.PRF_CTRL), 0), 0, "disable write")

    def insert(self, profile, rule, ranges, action=None, value=0, care=0):
        if action is None:
            action = (0xAC7 << 52) | (profile << 48) | (rule << 16) | self.rng.randrange(1 << 16)
        ranges = list(ranges) + [(0, 0)] * (3 - len(ranges))
        outcome = self.writer.cmd(dev.insert_beats(profile, rule, ranges, action, value, care))
        self.inserts.append((profile, rule, ranges, outcome))
        return outcome

    def delete(self, profile, rule):
        return self.writer.cmd(dev.delete_beats(profile, rule))

    def lookup(self, profile, words):
        self.tag = (self.tag + 1) & dev.MASK32
        return self.writer.lkp(profile, self.tag, field_vector(words))

    def counts(self):
        lines = ["rule entry counts (profile, rule, status, field strings, entries, moves)"]
        for profile, rule, ranges, outcome in self.inserts:
            beat = outcome.beat
            fields = [(beat >> (64 + 8 * f)) & 0xFF for f in range(3)]
            lines.append("%d %5d %-9s %3d %3d %3d %5d %5d" % (
                profile, rule, dev.STATUS_NAMES[outcome.status], fields[0], fields[1], fields[2],
                (beat >> 32) & 0xFFFF, (beat >> 48) & 0xFFFF))
        return lines


def corner_ranges():
    out = []
    with open(os.path.join(CASES_DIR, "corner_ranges.txt")) as handle:
        for line in handle:
            line = line.split("#")[0].split()
            if line:
                out.append((int(line[0]), int(line[1])))
    return out


def probe_values(low, high, chunk, rng):
    values = {low - 2, low - 1, low, low + 1, high - 1, high, high + 1, high + 2,
              (low + high) // 2, 0, 65535}
    tail = 1 << (16 - chunk)
    for boundary in range((low // tail + 1) * tail, high + 1, tail)[:3]:
        values.update((boundary - 1, boundary))
    values.add(rng.randint(low, high))
    values.add(rng.randrange(65536))
    return sorted(v for v in values if 0 <= v <= 65535)


# match if and only if in range, every mode on the corner ranges

def case_ranges(seed=SEED_RANGES):
    s = Scenario("match if and only if in range, every mode on the corner ranges", seed)
    w = s.writer
    tag_word = 9
    tag_key = 8
    rounds = [
        # profile: (mode, source word, key words of the encoded words, field)
        [(enc.MODE_PREFIX, 0, [0], 0), (enc.MODE_SRGE, 3, [19], 0),
         (enc.MODE_DIRPE2, 5, [10, 11], 0), (enc.MODE_DIRPE4, 31, [16, 17, 18, 19], 0)],
        [(enc.MODE_CGFE1, 1, [3], 1), (enc.MODE_CGFE2, 2, [5, 1], 0),
         (enc.MODE_CGFE4, 7, [2, 0, 3, 1], 2), (enc.MODE_CGFE2, 31, [12, 13], 2)],
    ]
    ranges = corner_ranges()
    for number, layout in enumerate(rounds):
        w.comment("round %d" % number)
        for profile, (mode, source, words, field) in enumerate(layout):
            fields = [None, None, None]
            fields[field] = (mode, source)
            selects = {word: encoded(field, part) for part, word in enumerate(words)}
            if profile == 1 and number == 0:
                selects[7] = encoded(field, 0)
            selects[tag_key] = tag_word
            s.setup(profile, 2 * profile, 2 * profile + 1, fields, selects)
        w.sync()
        for low, high in ranges:
            rules = []
            for profile, (mode, source, words, field) in enumerate(layout):
                rule = 2048 * profile + 1 + s.rng.randrange(2040)
                field_ranges = [(0, 0)] * 3
                field_ranges[field] = (low, high)
                s.insert(profile, rule, field_ranges, value=0xA5A5 << (16 * tag_key),
                         care=0xFFFF << (16 * tag_key))
                rules.append(rule)
            w.sync()
            for profile, (mode, source, words, field) in enumerate(layout):
                for value in probe_values(low, high, enc.MODE_CHUNK[mode], s.rng):
                    tracker = s.lookup(profile, {source: value, tag_word: 0xA5A5})
                    if tracker.steps[-1][1] >> 127 != (low <= value <= high):
                        raise AssertionError("model lookup of %d in [%d, %d], mode %d" % (value, low, high, mode))
                s.lookup(profile, {source: low, tag_word: 0xA5A4})
            w.sync()
            for profile, rule in enumerate(rules):
                s.delete(profile, rule)
            w.sync()
        for profile in range(4):
            s.disable(profile)
        w.sync()
    for address in (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_STATUS):
        w.rd(address)
    return s


# one, two and three range fields with overlapping rules

def random_range(rng, kind=None):
    kind = rng.randrange(4) if kind is None else kind
    if kind == 0:
        value = rng.randrange(65536)
        return value, value
    if kind == 1:
        return 0, 65535
    if kind == 2:
        low = rng.randrange(65536)
        return low, min(65535, low + rng.randrange(64))
    return tuple(sorted((rng.randrange(65536), rng.randrange(65536))))


def case_fields(seed=SEED_FIELDS):
    s = Scenario("one, two and three range fields, first match over overlapping rules", seed)
    w = s.writer
    layouts = {
        0: ([(enc.MODE_CGFE2, 0), (enc.MODE_PREFIX, 1), (enc.MODE_DIRPE4, 2)],
            {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0), 3: encoded(2, 0), 4: encoded(2, 1),
             5: encoded(2, 2), 6: encoded(2, 3), 7: 20}),
        1: ([(enc.MODE_SRGE, 4), None, (enc.MODE_CGFE4, 5)],
            {19: encoded(0, 0), 9: encoded(2, 0), 10: encoded(2, 1), 11: encoded(2, 2), 12: encoded(2, 3),
             0: 21}),
        2: ([None, (enc.MODE_DIRPE2, 6), None],
            {13: encoded(1, 0), 14: encoded(1, 0), 15: encoded(1, 1), 3: 22}),
        3: ([None, None, None], {0: 10, 1: 11, 2: 12, 3: 13, 4: 14}),
    }
    regions = {0: (0, 1), 1: (2, 3), 2: (4, 6), 3: (7, 7)}
    for profile, (fields, selects) in layouts.items():
        s.setup(profile, regions[profile][0], regions[profile][1], fields, selects)
    w.sync()

    rules = {}
    for profile, (fields, selects) in layouts.items():
        first, last = regions[profile]
        numbers = s.rng.sample(range(first * 1024, (last + 1) * 1024), 10)
        rules[profile] = []
        for rule in numbers:
            ranges = []
            for index, field in enumerate(fields):
                # one arbitrary field per rule keeps most rules inside the budget
                kind = s.rng.randrange(4) if index == 0 else s.rng.choice((0, 1, 2))
                ranges.append(random_range(s.rng, kind) if field else (0, 0))
            care = 0
            value = 0
            for word, select in selects.items():
                if select < 32 and s.rng.random() < 0.7:
                    mask = s.rng.choice((0xFFFF, 0xFF00, 0x00F0, 0x8001))
                    care |= mask << (16 * word)
                    value |= (s.rng.randrange(1 << 16) & mask) << (16 * word)
            outcome = s.insert(profile, rule, ranges, value=value, care=care)
            if outcome.status == dev.ST_OK:
                rules[profile].append((rule, ranges, value, care))
    w.sync()

    def probe():
        for profile, (fields, selects) in layouts.items():
            for _ in range(40):
                words = {}
                if rules[profile] and s.rng.random() < 0.8:
                    rule, ranges, value, care = s.rng.choice(rules[profile])
                    for word, select in selects.items():
                        if select < 32:
                            random_bits = s.rng.randrange(1 << 16)
                            mask = (care >> (16 * word)) & 0xFFFF
                            bits = (value >> (16 * word)) & 0xFFFF
                            if s.rng.random() < 0.9:
                                words[select] = (bits & mask) | (random_bits & ~mask & 0xFFFF)
                            else:
                                words[select] = random_bits
                    for index, field in enumerate(fields):
                        if field:
                            low, high = ranges[index]
                            choice = s.rng.choice((low, high, low - 1, high + 1, s.rng.randint(low, high)))
                            words[field[1]] = choice & 0xFFFF
                else:
                    for word in range(32):
                        words[word] = s.rng.randrange(1 << 16)
                s.lookup(profile, words)
        w.sync()

    probe()
    for profile in layouts:
        for rule, _, _, _ in rules[profile][::2]:
            s.delete(profile, rule)
        rules[profile] = rules[profile][1::2]
    w.sync()
    probe()
    for address in (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED,
                    dev.REG_MOVES, dev.REG_STATUS):
        w.rd(address)
    return s


# every completion status and their precedence

def case_status(seed=SEED_STATUS):
    s = Scenario("every completion status and the precedence of causes", seed)
    w = s.writer
    fields = [(enc.MODE_PREFIX, 0), (enc.MODE_CGFE2, 1), None]
    selects = {0: encoded(0, 0), 1: encoded(1, 0), 2: encoded(1, 1)}
    s.setup(0, 0, 0, fields, selects, budget=200)
    s.setup(1, 1, 1, fields, selects, budget=4)
    w.sync()
    wide = (1, 65534)
    full = (0, 65535)
    action = 0x1234

    def check(outcome, status):
        if outcome.status != status:
            raise AssertionError("command %d gives %s, the case needs %s" % (
                w.version, dev.STATUS_NAMES[outcome.status], dev.STATUS_NAMES[status]))

    def insert(profile, rule, ranges, status):
        check(s.insert(profile, rule, ranges), status)

    def delete(profile, rule, status):
        check(s.delete(profile, rule), status)

    def raw(beats, status):
        check(w.cmd(beats), status)

    w.comment("OK insert and delete")
    insert(0, 10, [(5, 9), (7, 7)], dev.ST_OK)
    insert(0, 11, [wide, full], dev.ST_OK)
    delete(0, 10, dev.ST_OK)
    w.comment("FORMAT: unknown opcodes, also on a disabled profile and with a wrong beat count")
    for opcode in (0, 3, 15):
        raw([dev.header_beat(opcode, 0, 12)], dev.ST_FORMAT)
    raw([dev.header_beat(7, 3, 5000)] + [0] * 6, dev.ST_FORMAT)
    w.comment("FORMAT: insert with six and eight beats, delete with two")
    raw(dev.insert_beats(0, 12, [(1, 2)], action)[:6], dev.ST_FORMAT)
    raw(dev.insert_beats(0, 12, [(1, 2)], action) + [0], dev.ST_FORMAT)
    raw(dev.delete_beats(0, 11) + [0], dev.ST_FORMAT)
    raw(dev.insert_beats(3, 5000, [(2, 1)], action)[:3], dev.ST_FORMAT)
    w.comment("PROFILE: disabled profile, ahead of RULE and RANGE")
    insert(2, 4100, [(1, 2)], dev.ST_PROFILE)
    delete(2, 4100, dev.ST_PROFILE)
    insert(3, 1, [(9, 1)], dev.ST_PROFILE)
    w.comment("RULE: outside the region, ahead of RANGE and BUDGET")
    insert(0, 1024, [(1, 2)], dev.ST_RULE)
    insert(0, 8191, [(9, 1), wide], dev.ST_RULE)
    delete(0, 2000, dev.ST_RULE)
    insert(1, 0, [wide, wide], dev.ST_RULE)
    w.comment("RANGE: ahead of BUDGET and EXISTS, a disabled field is not checked")
    insert(0, 20, [(9, 1), full], dev.ST_RANGE)
    insert(0, 21, [(3, 3), (9, 8)], dev.ST_RANGE)
    insert(0, 11, [wide, (65535, 0)], dev.ST_RANGE)
    insert(0, 23, [(2, 1), wide], dev.ST_RANGE)
    insert(0, 22, [(3, 3), (4, 4), (9, 1)], dev.ST_OK)
    w.comment("BUDGET: ahead of EXISTS")
    insert(0, 30, [wide, wide], dev.ST_BUDGET)
    insert(0, 11, [wide, wide], dev.ST_BUDGET)
    insert(1, 1024, [wide, full], dev.ST_BUDGET)
    insert(1, 1025, [(1, 6), full], dev.ST_OK)
    insert(1, 1025, [wide, full], dev.ST_BUDGET)
    w.comment("EXISTS")
    insert(1, 1025, [(1, 6), full], dev.ST_EXISTS)
    insert(0, 22, [(1, 2), (2, 3)], dev.ST_EXISTS)
    w.comment("NOT_FOUND")
    delete(0, 10, dev.ST_NOT_FOUND)
    delete(1, 1100, dev.ST_NOT_FOUND)
    w.sync()
    w.rd(dev.REG_CMD_OK)
    w.rd(dev.REG_CMD_REFUSED)
    w.rd(dev.REG_STATUS)

    w.comment("FULL: fill the one-bank region of profile 0 with rules of 120 entries")
    for rule in (100, 900, 500, 300, 700, 200, 800, 600):
        insert(0, rule, [wide, (1, 255)], dev.ST_OK)
    w.sync()
    w.comment("%d entries free in the region" % w.device.free(0))
    insert(0, 400, [wide, (1, 2)], dev.ST_OK)
    w.comment("%d entries free in the region" % w.device.free(0))
    insert(0, 301, [(1, 6), full], dev.ST_FULL)
    w.comment("EXISTS and BUDGET ahead of FULL")
    insert(0, 11, [(1, 6), full], dev.ST_EXISTS)
    insert(0, 302, [wide, wide], dev.ST_BUDGET)
    insert(0, 1, [full, full], dev.ST_OK)
    delete(0, 400, dev.ST_OK)
    insert(0, 301, [(1, 6), full], dev.ST_OK)
    w.sync()
    for address in (dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES, dev.REG_STATUS):
        w.rd(address)
    return s


# register behaviour and profile changes

def case_profile(seed=SEED_PROFILE):
    s = Scenario("registers, refused and accepted profile changes", seed)
    w = s.writer

    def write(address, data, strobe=0xF):
        return w.cfg(address, data, strobe)

    w.comment("reset values")
    for address in (0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x020, 0x024, 0x028, 0x02C, 0x030):
        w.rd(address)
    for profile in range(4):
        for offset in (0x00, 0x04, 0x08, 0x10, 0x14, 0x18, 0x1C):
            w.rd(prf(profile, offset))
    w.comment("unmapped reads and writes, read-only writes, address bits 1 and 0 ignored")
    for address in (0x018, 0x01C, 0x034, 0x0FC, prf(0, 0x0C), prf(3, 0x0C), 0x180, 0xFFC):
        w.rd(address)
    w.rd(0x00E)
    w.rd(0x003)
    w.rd(dev.REG_ERROR)
    write(dev.REG_ERROR, 0x2, 0x0)
    w.rd(dev.REG_ERROR)
    write(dev.REG_ERROR, 0x2)
    w.rd(dev.REG_ERROR)
    for address in (0x000, 0x004, 0x008, 0x010, 0x014, 0x020, 0x030, 0x040, prf(1, 0x0C)):
        write(address, 0xFFFFFFFF)
    w.rd(0x000)
    w.rd(dev.REG_ERROR)
    write(dev.REG_ERROR, 0xFFFFFFFF)
    w.rd(dev.REG_ERROR)

    w.comment("byte strobes and reserved bits of a disabled profile")
    write(prf(0, dev.PRF_BUDGET), 0xFFFF1234, 0x1)
    w.rd(prf(0, dev.PRF_BUDGET))
    write(prf(0, dev.PRF_BUDGET), 0xFFFFABCD, 0xE)
    w.rd(prf(0, dev.PRF_BUDGET))
    write(prf(0, dev.PRF_RANGE), 0xFFFFFFFF)
    w.rd(prf(0, dev.PRF_RANGE))
    write(prf(0, dev.PRF_CTRL), 0xFFFFFFFE)
    w.rd(prf(0, dev.PRF_CTRL))
    write(prf(0, dev.PRF_KEY_SEL[2]), 0xFFFFFFFF, 0x5)
    w.rd(prf(0, dev.PRF_KEY_SEL[2]))

    w.comment("refused enables")
    s.writer.cfg(prf(0, dev.PRF_RANGE), range_register([(enc.MODE_CGFE2, 0), None, None]))
    for offset, value in zip(dev.PRF_KEY_SEL, select_registers({0: encoded(0, 0)})):
        write(prf(0, offset), value)
    write(prf(0, dev.PRF_CTRL), ctrl_value(0, 1))
    write(prf(0, dev.PRF_KEY_SEL[0]), select_registers({0: encoded(0, 0), 4: encoded(0, 1)})[0])
    write(prf(0, dev.PRF_CTRL), ctrl_value(3, 2))
    write(prf(0, dev.PRF_CTRL), ctrl_value(0, 1))
    w.rd(dev.REG_ERROR)
    write(dev.REG_ERROR, 1)
    s.setup(1, 2, 3, [(enc.MODE_SRGE, 1), None, None], {5: encoded(0, 0)})
    write(prf(2, dev.PRF_RANGE), range_register([None, (enc.MODE_RESERVED, 2), None]))
    write(prf(2, dev.PRF_KEY_SEL[0]), select_registers({1: encoded(1, 0)})[0])
    write(prf(2, dev.PRF_CTRL), ctrl_value(4, 7))
    write(prf(2, dev.PRF_RANGE), range_register([None, (enc.MODE_DIRPE4, 2), None]))
    write(prf(2, dev.PRF_CTRL), ctrl_value(4, 7))
    write(prf(2, dev.PRF_KEY_SEL[0]), select_registers({1: encoded(1, 0), 2: encoded(1, 1),
                                                        3: encoded(1, 2), 4: encoded(1, 3)})[0])
    write(prf(2, dev.PRF_CTRL), ctrl_value(3, 4))
    write(prf(2, dev.PRF_CTRL), ctrl_value(1, 1))
    write(prf(2, dev.PRF_CTRL), ctrl_value(4, 6))
    w.comment("an enabled field in mode 7 is refused, a disabled one is not")
    write(prf(3, dev.PRF_RANGE), enc.MODE_RESERVED << 1)
    write(prf(3, dev.PRF_CTRL), ctrl_value(4, 4))
    write(prf(3, dev.PRF_CTRL), ctrl_value(7, 7))
    write(prf(3, dev.PRF_CTRL), 0)
    write(prf(3, dev.PRF_RANGE), (enc.MODE_RESERVED << 1) | 1)
    write(prf(3, dev.PRF_CTRL), ctrl_value(7, 7))
    for address in (prf(2, dev.PRF_CTRL), prf(3, dev.PRF_CTRL), prf(3, dev.PRF_RANGE), dev.REG_ERROR):
        w.rd(address)
    write(dev.REG_ERROR, 3)
    w.sync()

    w.comment("an enabled profile without rules may change, with a rule it may not")
    write(prf(1, dev.PRF_BUDGET), 500)
    s.insert(1, 2500, [(100, 200)])
    w.sync()
    for offset, value in ((dev.PRF_BUDGET, 600), (dev.PRF_RANGE, 0), (dev.PRF_CTRL, 0),
                          (dev.PRF_KEY_SEL[3], 0), (dev.PRF_BUDGET, 500)):
        write(prf(1, offset), value)
    write(prf(1, dev.PRF_BUDGET), 600, 0x0)
    w.rd(dev.REG_ERROR)
    write(dev.REG_ERROR, 1)
    s.lookup(1, {1: 150})
    s.lookup(1, {1: 99})
    w.comment("other profiles are not held back")
    write(prf(0, dev.PRF_BUDGET), 77)
    w.sync()
    s.delete(1, 2500)
    w.sync()
    w.comment("after the last delete the profile changes again")
    write(prf(1, dev.PRF_RANGE), range_register([(enc.MODE_CGFE1, 9), None, None]))
    s.lookup(1, {1: 150, 9: 150})
    w.sync()
    s.insert(1, 2501, [(100, 200)])
    w.sync()
    s.lookup(1, {1: 150, 9: 150})
    s.lookup(1, {1: 150, 9: 201})
    w.sync()
    write(prf(1, dev.PRF_CTRL), 0)
    s.delete(1, 2501)
    w.sync()
    write(prf(1, dev.PRF_CTRL), 0)
    s.lookup(1, {9: 150})
    w.sync()
    for address in (prf(1, dev.PRF_CTRL), prf(1, dev.PRF_RANGE), prf(1, dev.PRF_BUDGET),
                    dev.REG_ERROR, dev.REG_STATUS, dev.REG_LOOKUPS, dev.REG_HITS):
        w.rd(address)
    return s


# back-to-back inserts with lookups in flight

def case_back2back(seed=SEED_BACK2BACK):
    s = Scenario("back-to-back inserts and deletes with lookups in flight", seed)
    w = s.writer
    s.setup(0, 0, 3, [(enc.MODE_CGFE2, 0), (enc.MODE_PREFIX, 1), None],
            {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0)})
    w.sync()
    plan = [(400, [(1, 65534), (1, 20)]), (300, [(5, 5), (7, 7)]), (350, [(1000, 2000), (0, 65535)]),
            (200, [(0, 65535), (0, 65535)]), (500, [(3, 60000), (1, 65534)])]
    probes = [{0: 5, 1: 7}, {0: 1500, 1: 12}, {0: 9, 1: 9}, {0: 1500, 1: 30000}, {0: 65535, 1: 3}]
    for batch in range(3):
        for profile_rule, ranges in plan:
            s.insert(0, profile_rule + batch, ranges)
            for words in probes:
                s.lookup(0, words)
        for words in probes:
            s.lookup(0, words)
        w.sync()
    for batch in range(3):
        for profile_rule, ranges in plan[::-1]:
            s.delete(0, profile_rule + batch)
            s.lookup(0, s.rng.choice(probes))
    w.sync()

    w.comment("adjacent regions, rules at both edges and move chains that reach an edge")
    for profile, bank in ((2, 4), (3, 5)):
        s.setup(profile, bank, bank, [(enc.MODE_PREFIX, 0), None, None], {0: encoded(0, 0), 1: 1})
    w.sync()
    edges = {2: (4096, 5119), 3: (5120, 6143)}
    for profile, (low, high) in edges.items():
        for rule in (low, high, low + 1, high - 1):
            w.key(profile, field_vector({0: 5, 1: rule & 0xFFFF}))
    w.stream(20000)
    for profile, (low, high) in edges.items():
        for rule in (high, low):
            s.insert(profile, rule, [(1, 65534)], value=(rule & 0xFFFF) << 16, care=0xFFFF << 16)
    for step in range(34):
        for profile, (low, high) in edges.items():
            rule = high - 1 - step if step % 2 == 0 else low + 1 + step
            s.insert(profile, rule, [(1, 65534)], value=(rule & 0xFFFF) << 16, care=0xFFFF << 16)
    w.sync()
    for profile in edges:
        rules = [w.device.rules[n] for n in w.device.order[profile]]
        w.comment("profile %d: %d entries, first block at %d, last block ends at %d" % (
            profile, sum(r.count for r in rules), rules[0].base, rules[-1].end))
    return s


# delete under lookups with the table full after a long move chain

def case_delete_chain(seed=SEED_DELETE_CHAIN):
    s = Scenario("delete while lookups hit the rule, table full after a long move chain", seed)
    w = s.writer
    s.setup(0, 0, 7, [(enc.MODE_PREFIX, 0), (enc.MODE_PREFIX, 1), None],
            {0: encoded(0, 0), 1: encoded(1, 0), 2: 2})
    w.sync()
    exact = 0xFFFF << 32
    wide = (1, 65534)

    w.comment("eight budget-sized rules and 124 rules of eight entries fill all 8192 entries")
    for index in range(8):
        s.insert(0, 6000 + index, [wide, wide], value=(0x8000 + index) << 32, care=exact)
    small = list(range(100, 224))
    order = small[:]
    s.rng.shuffle(order)
    for rule in order:
        s.insert(0, rule, [(0, 32767), (1, 30)], value=rule << 32, care=exact)
    w.sync()
    w.rd(dev.REG_STATUS)

    w.comment("deleting every other small rule leaves 60 holes of eight entries")
    for rule in small[1:121:2]:
        s.delete(0, rule)
    w.sync()
    w.rd(dev.REG_STATUS)

    keep = [rule for rule in small if rule not in small[1:121:2]]
    victim = keep[-20]
    pool = []
    for rule in (keep[0], keep[1], victim, keep[-1], keep[30]):
        pool.append(w.key(0, field_vector({0: 1000, 1: 17, 2: rule})))
    pool.append(w.key(0, field_vector({0: 5, 1: 5, 2: 50})))
    pool.append(w.key(0, field_vector({0: 5, 1: 5, 2: 0x8003})))
    w.comment("rule 50 needs every free entry, moving the small blocks above it; then rule %d goes" % victim)
    w.stream(6000)
    chain = s.insert(0, 50, [wide, (1, 510)], value=50 << 32, care=exact)
    s.delete(0, victim)
    w.sync()
    w.comment("insert of rule 50 moved %d blocks with %d entry moves" % (len(chain.moved), chain.moves))
    w.rd(dev.REG_STATUS)
    w.rd(dev.REG_MOVES)
    for rule in (victim, keep[-1], 50):
        s.lookup(0, {0: 1000 if rule != 50 else 5, 1: 17 if rule != 50 else 5, 2: rule})
    w.sync()
    return s


# entry reuse right after a delete

def case_r5_write(seed=SEED_R5_WRITE):
    s = Scenario("entry written right after the delete that freed it", seed)
    w = s.writer
    s.setup(0, 0, 0, [None, None, None], {0: 0, 1: 1})
    w.sync()
    care = 0xFFFFFFFF
    first = w.key(0, field_vector({0: 0x1111, 1: 0x2222}))
    second = w.key(0, field_vector({0: 0x3333, 1: 0x4444}))
    w.comment("keys %d and %d" % (first, second))
    s.insert(0, 500, [], value=0x22221111, care=care)
    w.sync()
    w.stream(4000)
    for turn in range(8):
        s.delete(0, 500 + turn)
        s.insert(0, 501 + turn, [], value=0x44443333 if turn % 2 == 0 else 0x22221111, care=care)
    w.sync()
    return s


# reset in mid traffic, then accesses in the first cycle

def case_reset(seed=SEED_RESET):
    s = Scenario("reset in mid traffic followed by accesses", seed)
    w = s.writer
    fields = [(enc.MODE_CGFE4, 0), None, None]
    selects = {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(0, 2), 3: encoded(0, 3)}
    w.key(0, field_vector({0: 300}))
    w.key(0, field_vector({0: 40000}))
    for turn in range(3):
        s.setup(0, 0, 1, fields, selects)
        w.sync()
        for rule in range(10, 18):
            s.insert(0, rule, [random_range(s.rng)])
        w.sync()
        w.stream(300)
        for rule in range(20, 24):
            s.insert(0, rule, [(0, 1000)])
        s.lookup(0, {0: 300})
        w.reset(3 + turn)
        w.cfg(prf(3, dev.PRF_BUDGET), 100 + turn)
        w.rd(dev.REG_ID)
        s.lookup(0, {0: 300})
        s.insert(0, 30, [(0, 1000)])
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK,
                        dev.REG_CMD_REFUSED, dev.REG_MOVES, prf(0, dev.PRF_CTRL), prf(0, dev.PRF_BUDGET),
                        prf(0, dev.PRF_RANGE), prf(0, dev.PRF_KEY_SEL[0]), prf(3, dev.PRF_BUDGET)):
            w.rd(address)
    w.comment("reset while idle")
    w.reset(1)
    w.rd(dev.REG_ID)
    w.cfg(prf(2, dev.PRF_BUDGET), 5)
    s.lookup(1, {})
    s.delete(1, 2048)
    w.sync()
    w.rd(prf(2, dev.PRF_BUDGET))
    return s


# latency of plain lookups around a result-port stall

def case_stall(seed=SEED_STALL):
    s = Scenario("lookup latency after a result-port stall", seed)
    w = s.writer
    s.setup(2, 3, 3, [(enc.MODE_DIRPE2, 4), None, None], {6: encoded(0, 0), 7: encoded(0, 1)})
    for rule in (3100, 3200, 3300):
        s.insert(2, rule, [random_range(s.rng, 3)])
    w.sync()
    for stall in (5, 13, 40):
        w.stall(stall)
        for _ in range(120):
            s.lookup(2, {4: s.rng.randrange(65536)})
        w.sync()
    return s


# profile write at each offset after the last delete, and against a command header

def case_write_offset(seed=SEED_WRITE_OFFSET):
    s = Scenario("profile writes placed against the last delete and against a header", seed)
    w = s.writer
    fields = [(enc.MODE_CGFE2, 0), None, None]
    moved = [(enc.MODE_CGFE2, 1), None, None]
    selects = {0: encoded(0, 0), 1: encoded(0, 1)}
    s.setup(0, 0, 0, fields, selects)
    w.sync()
    inside = w.key(0, field_vector({0: 120, 1: 9000}))
    outside = w.key(0, field_vector({0: 9000, 1: 120}))
    w.comment("keys %d and %d" % (inside, outside))
    for offset in range(0, 20):
        s.insert(0, 7, [(100, 200)])
        w.sync()
        w.stream(60)
        w.idle(4)
        w.skewed("cpl", offset, dev.delete_beats(0, 7), prf(0, dev.PRF_RANGE), range_register(moved))
        w.sync()
        s.expect(w.cfg(prf(0, dev.PRF_RANGE), range_register(fields)), 0, "restore write")
        w.sync()
    w.comment("write against a command header of the same profile")
    # an uncontended write is assumed to take effect within eight cycles of its transfer
    for offset in (-8, 0, 1, 2):
        w.idle(40)
        w.skewed("hdr", offset, dev.insert_beats(0, 9, [(1, 2), (0, 0), (0, 0)], 0x99),
                 prf(0, dev.PRF_BUDGET), 0)
        w.sync()
        w.rd(dev.REG_ERROR)
        w.cfg(dev.REG_ERROR, 3)
        if 9 in w.device.rules:
            s.delete(0, 9)
            w.sync()
        s.expect(w.cfg(prf(0, dev.PRF_BUDGET), dev.BUDGET_RESET), 0, "budget restore")
        w.sync()
    return s


# churn workload and the churn stress

# a focus key is followed from this many versions before its command to this many after it
FOCUS_AHEAD = 8
FOCUS_AFTER = 32


def load_parameters(name):
    with open(os.path.join(CASES_DIR, name + ".json")) as handle:
        return json.load(handle)


def churn_parameters():
    return load_parameters("churn")


def churn_layout(params):
    mode = params["mode"]
    fields = [(mode, 0), (mode, 1), None]
    selects = {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0), 3: encoded(1, 1)}
    return fields, selects


def clipped(low, high):
    return max(0, low), min(65535, high)


class Planner:
    """Runs the churn on a model of its own, so that the keys of a command are known before it.

    The case writer replays the planned commands and follows each command's focus keys from a few
    versions ahead of it.
    """

    def __init__(self, params, seed):
        self.params = params
        self.rng = random.Random(seed)
        self.device = dev.Device()
        fields, selects = churn_layout(params)
        self.device.write(prf(0, dev.PRF_RANGE), range_register(fields))
        for offset, value in zip(dev.PRF_KEY_SEL, select_registers(selects)):
            self.device.write(prf(0, offset), value)
        first, last = params["region_banks"]
        self.device.write(prf(0, dev.PRF_CTRL), ctrl_value(first, last))
        self.low, self.high = first * dev.BANK_ENTRIES, (last + 1) * dev.BANK_ENTRIES - 1
        self.target = params["target_entries"]
        self.fill = []
        self.run = []

    def draw_range(self):
        kind = self.rng.randrange(4)
        if kind == 2:
            start = self.rng.randrange(65536)
            return start, min(65535, start + self.rng.randrange(self.params["short_range_max"]))
        return random_range(self.rng, kind)

    def ranges(self, number):
        return [self.draw_range(), self.draw_range()]

    def uniform(self):
        return self.rng.randrange(65536), self.rng.randrange(65536)

    def keys(self, outcome, context):
        return [self.uniform() for _ in range(self.params["random_keys"])]

    def step(self, phase):
        device = self.device
        if device.occupied < self.target:
            number = self.rng.randrange(self.low, self.high + 1)
            while number in device.rules:
                number = self.rng.randrange(self.low, self.high + 1)
            context = self.before_insert(number)
            ranges = self.ranges(number)
            action = (0xC0DE << 48) | (number << 16) | self.rng.randrange(1 << 16)
            beats = dev.insert_beats(0, number, ranges + [(0, 0)], action)
        else:
            present = device.order[0]
            number = present[self.rng.randrange(len(present))]
            context = self.before_delete(number)
            ranges = None
            beats = dev.delete_beats(0, number)
        outcome = device.command(beats)
        keys = self.keys(outcome, context) if phase == "run" else []
        getattr(self, phase).append((beats, number, ranges, keys, outcome))

    def before_insert(self, number):
        return None

    def before_delete(self, number):
        return None

    def plan(self, commands):
        while self.device.occupied < self.target:
            self.step("fill")
        for _ in range(commands):
            self.step("run")
        return self


class StressPlanner(Planner):
    """Churn whose keys fall in the rules that each command inserts, moves or deletes."""

    def draw_range(self, around=None):
        classes = self.params["classes"]
        kind = self.rng.choices(list(classes), weights=list(classes.values()))[0]
        width = {"single": 1, "short": self.params["short_range_max"], "medium": self.params["medium_range_max"],
                 "arbitrary": 65536, "full": 65536}[kind]
        if kind == "full":
            return 0, 65535
        size = 1 if kind == "single" else 1 + self.rng.randrange(width)
        if around is None:
            if kind == "arbitrary":
                return tuple(sorted(self.uniform()))
            low = self.rng.randrange(65536)
            return clipped(low, low + size - 1)
        low = around - self.rng.randrange(size)
        return clipped(low, low + size - 1)

    def ranges(self, number):
        # a full range goes only with a narrow one, so that no rule covers much of the key space and
        # shadows the rules above it
        shadow = self.shadow
        while True:
            ranges = [self.draw_range(shadow[f] if shadow else None) for f in range(2)]
            widths = sorted(high - low + 1 for low, high in ranges)
            if widths[1] < 65536 or widths[0] <= self.params["medium_range_max"]:
                return ranges

    def covered(self, point, number):
        """A present rule below `number` whose ranges hold the point."""
        for other in self.device.order[0]:
            if other >= number:
                return False
            bounds = self.device.rules[other].ranges
            if bounds[0][0] <= point[0] <= bounds[0][1] and bounds[1][0] <= point[1] <= bounds[1][1]:
                return True
        return False

    def inside(self, number, tries=12):
        """A point of the rule's ranges where it wins if one is found, else any point of them."""
        bounds = self.device.rules[number].ranges
        point = None
        for _ in range(tries):
            point = tuple(self.rng.randint(*bounds[f]) for f in range(2))
            if not self.covered(point, number):
                break
        return point

    def neighbours(self, number):
        order = self.device.order[0]
        index = order.index(number)
        return [order[i] for i in (index - 1, index + 1) if 0 <= i < len(order)]

    def before_insert(self, number):
        order = self.device.order[0]
        above = [n for n in order if n > number]
        self.shadow = None
        if above and self.rng.random() < self.params["shadow_odds"]:
            # the new rule takes a point where the next rule wins, and that rule is first on the upward chain
            self.shadow = self.inside(above[0])
        return {"shadow": self.shadow}

    def before_delete(self, number):
        return {"keys": [self.inside(number) for _ in range(self.params["rule_keys"])],
                "neighbours": [self.inside(n) for n in self.neighbours(number)]}

    def keys(self, outcome, context):
        out = [self.uniform() for _ in range(self.params["random_keys"])]
        if outcome.deleted is not None:
            return out + context["keys"] + context["neighbours"]
        if outcome.inserted is None:
            return out
        number = outcome.inserted.number
        out += [self.inside(number) for _ in range(self.params["rule_keys"])]
        if context["shadow"]:
            out.append(context["shadow"])
        bounds = outcome.inserted.ranges
        field = self.rng.randrange(2)
        edges = [v for v in (bounds[field][0] - 1, bounds[field][1] + 1) if 0 <= v <= 65535]
        if edges:
            point = list(self.inside(number))
            point[field] = self.rng.choice(edges)
            out.append(tuple(point))
        moved = sorted(outcome.moved, key=lambda n: abs(n - number))
        chosen = moved[:1] + self.rng.sample(moved[1:], max(0, min(len(moved) - 1, self.params["moved_keys"] - 1)))
        out += [self.inside(n) for n in chosen]
        out += [self.inside(n) for n in self.neighbours(number) if n not in chosen]
        return out


def replay(s, planner, measured):
    """Write the planned churn, with the focus keys of each command followed around it."""
    w = s.writer
    fields, selects = churn_layout(planner.params)
    first, last = planner.params["region_banks"]
    s.setup(0, first, last, fields, selects)
    w.sync()
    s.churn = {"fill": [], "run": []}
    w.comment("fill to %d entries" % planner.target)
    for beats, number, ranges, _, _ in planner.fill:
        s.churn["fill"].append((number, ranges, w.cmd(beats)))
    w.sync()
    w.rd(dev.REG_STATUS)

    w.comment("churn of %d commands" % len(planner.run))
    if measured:
        w.measure("churn")
    w.focus()
    base = w.version
    ready = 0
    for beats, number, ranges, _, planned in planner.run:
        while ready < len(planner.run) and base + ready + 1 - FOCUS_AHEAD <= w.version:
            for point in planner.run[ready][3]:
                w.focus_key(0, field_vector({0: point[0], 1: point[1]}), base + ready + 1, FOCUS_AFTER)
            ready += 1
        outcome = w.cmd(beats)
        if outcome.beat != planned.beat:
            raise AssertionError("the replay of command %d differs from its plan" % w.version)
        if ranges is not None:
            s.churn["run"].append((number, ranges, outcome))
    w.focus_keys = []
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


def case_churn(seed=None, index=0):
    params = churn_parameters()
    seed = params["seeds"][index] if seed is None else seed
    s = Scenario("churn workload around %d entries, seed %d" % (params["target_entries"], seed), seed)
    return replay(s, Planner(params, seed).plan(params["commands"]), measured=True)


def case_stress(seed=None):
    params = load_parameters("stress")
    seed = params["seed"] if seed is None else seed
    s = Scenario("churn stress with lookups on the rules that each command changes", seed)
    return replay(s, StressPlanner(params, seed).plan(params["commands"]), measured=False)


def churn_report(s):
    lines = ["churn rule entries under CGFE chunk 2, DIRPE chunk 2 and SRGE (field strings and product)",
             "phase rule range0 range1 cgfe2 dirpe2 srge"]
    worse = 0
    for phase in ("fill", "run"):
        for rule, ranges, outcome in s.churn[phase]:
            counts = {"cgfe2": [len(enc.cgfe(lo, hi, 16, 2)) for lo, hi in ranges],
                      "dirpe2": [len(enc.dirpe(lo, hi, 16, 2)) for lo, hi in ranges],
                      "srge": [len(enc.srge(lo, hi, 16)) for lo, hi in ranges]}
            products = {name: c[0] * c[1] for name, c in counts.items()}
            if products["cgfe2"] > min(products["dirpe2"], products["srge"]) or \
                    any(c > min(d, g) for c, d, g in zip(counts["cgfe2"], counts["dirpe2"], counts["srge"])):
                worse += 1
            lines.append("%s %d [%d,%d] [%d,%d] %s" % (
                phase, rule, ranges[0][0], ranges[0][1], ranges[1][0], ranges[1][1],
                " ".join("%dx%d=%d" % (c[0], c[1], products[name]) for name, c in counts.items())))
    lines.append("rules where CGFE exceeds DIRPE or SRGE: %d" % worse)
    inserts = [o for _, _, o in s.churn["run"] if o.status == dev.ST_OK]
    entries = sum((o.beat >> 32) & 0xFFFF for o in inserts)
    moves = sum(o.moves for o in inserts)
    lines.append(placement_line(inserts))
    fill = [o for _, _, o in s.churn["fill"] if o.status == dev.ST_OK]
    fill_writes = sum(((o.beat >> 32) & 0xFFFF) + o.moves for o in fill)
    lines.append("fill inserts %d: rule entries %d, moves %d" % (
        len(fill), sum((o.beat >> 32) & 0xFFFF for o in fill), sum(o.moves for o in fill)))
    # one entry write per 16 cycles is the least the table can take
    lines.append("entry writes need at least %d cycles for the fill and %d for the churn" % (
        16 * fill_writes, 16 * (entries + moves)))
    return lines, worse


def placement_line(inserts):
    if not inserts:
        return "no churn insert completed"
    entries = sum((o.beat >> 32) & 0xFFFF for o in inserts)
    moves = sum(o.moves for o in inserts)
    return "churn inserts %d: entry writes per insert %.2f (rule entries %.2f, moves %.2f)" % (
        len(inserts), (entries + moves) / len(inserts), entries / len(inserts), moves / len(inserts))


def placement_cost(commands, seed=None):
    """Entry writes per insert of the churn workload, from the model alone."""
    params = churn_parameters()
    planner = Planner(dict(params, random_keys=0), params["seeds"][0] if seed is None else seed)
    planner.plan(commands)
    return placement_line([o for _, _, ranges, _, o in planner.run if ranges is not None and o.status == dev.ST_OK])


# a disabled profile owns no bank, whatever its region register says

def case_disabled_region(seed=SEED_DISABLED_REGION):
    s = Scenario("a disabled profile's old region neither blocks changes nor searches", seed)
    w = s.writer
    s.setup(1, 4, 7, [(enc.MODE_PREFIX, 0), None, None], {0: encoded(0, 0)})
    w.sync()
    w.comment("profile 1 is disabled with its region register still at banks 4 to 7")
    s.disable(1)
    w.rd(prf(1, dev.PRF_CTRL))
    w.comment("profile 0 takes banks 4 and 5 and holds a catch-all rule")
    s.setup(0, 4, 5, [(enc.MODE_PREFIX, 0), None, None], {0: encoded(0, 0)})
    s.insert(0, 4100, [(0, 65535)])
    w.sync()
    w.comment("profile 1 moves to banks 6 and 7 while disabled, which is accepted")
    s.expect(w.cfg(prf(1, dev.PRF_CTRL), ctrl_value(6, 7, enable=False)), 0, "region write")
    for words in ({0: 80}, {0: 0}, {0: 65535}):
        s.lookup(1, words)
        s.lookup(0, words)
    w.sync()
    w.comment("a region over profile 0's banks stays refused once enabled")
    s.expect(w.cfg(prf(1, dev.PRF_CTRL), ctrl_value(5, 7)), 2, "overlapping enable")
    s.expect(w.cfg(prf(1, dev.PRF_CTRL), ctrl_value(6, 7)), 0, "enable write")
    s.insert(1, 6200, [(10, 20)])
    w.sync()
    for words in ({0: 15}, {0: 21}):
        s.lookup(1, words)
        s.lookup(0, words)
    w.sync()
    for address in (prf(1, dev.PRF_CTRL), dev.REG_ERROR):
        w.rd(address)
    return s


# two profiles whose rules match the same keys, looked up in turn

def case_region_isolation(seed=SEED_REGION_ISOLATION):
    s = Scenario("lookups of two profiles with rules on the same keys, and of a disabled profile", seed)
    w = s.writer
    for profile, first, last in ((0, 0, 3), (1, 4, 7)):
        s.setup(profile, first, last, [(enc.MODE_PREFIX, 0), None, None], {0: encoded(0, 0), 1: 1})
    w.sync()

    w.comment("rules in the first and last bank of each region, some on the same keys")
    exact = 0xFFFF << 16
    for profile, rule, low, high, word in ((0, 40, 0, 999, None), (0, 2100, 3000, 3999, 7),
                                           (0, 3900, 0, 65535, 9), (1, 4100, 500, 1999, None),
                                           (1, 5300, 3000, 3999, 7), (1, 8100, 0, 65535, 8)):
        if word is None:
            s.insert(profile, rule, [(low, high)])
        else:
            s.insert(profile, rule, [(low, high)], value=word << 16, care=exact)
    w.sync()

    probes = [{0: 250}, {0: 1500}, {0: 700}, {0: 3500, 1: 7}, {0: 3500}, {0: 12345, 1: 9},
              {0: 12345, 1: 8}, {0: 60000, 1: 1}]
    w.comment("each key by profile 1, 0, 0, disabled profile 2 and 1 in turn")
    for words in probes:
        for profile in (1, 0, 0, 2, 1):
            s.lookup(profile, words)
    w.comment("every order of two profiles on every key")
    for words in probes:
        for other in probes:
            s.lookup(0, words)
            s.lookup(1, other)
            s.lookup(1, words)
            s.lookup(0, other)
    w.sync()

    w.comment("random streams of the same keys, with the hits of profile 0 moved to profile 1 midway")
    for profile in (0, 1, 2):
        for words in probes:
            w.key(profile, field_vector(words))
    w.stream(6000)
    s.delete(0, 40)
    s.insert(1, 4097, [(0, 299)])
    s.delete(1, 8100)
    s.insert(0, 3000, [(0, 65535)], value=8 << 16, care=exact)
    w.sync()
    w.stream(6000)
    w.sync()
    return s


CASES = {
    "ranges": case_ranges,
    "fields": case_fields,
    "status": case_status,
    "profile": case_profile,
    "back2back": case_back2back,
    "delete_chain": case_delete_chain,
    "r5_write": case_r5_write,
    "reset": case_reset,
    "stall": case_stall,
    "write_offset": case_write_offset,
    "churn_s1": lambda seed=None: case_churn(seed, 0),
    "churn_s2": lambda seed=None: case_churn(seed, 1),
    "churn_s3": lambda seed=None: case_churn(seed, 2),
    "stress": case_stress,
    "disabled_region": case_disabled_region,
    "region_isolation": case_region_isolation,
    "region_isolation_random": case_region_isolation,
}
