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
        lines = ["rule entry counts (profile, rule, status, field strings, entries, moves, entry writes, write slots)"]
        for profile, rule, ranges, outcome in self.inserts:
            beat = outcome.beat
            fields = [(beat >> (64 + 8 * f)) & 0xFF for f in range(3)]
            lines.append("%d %5d %-9s %3d %3d %3d %5d %5d %5d %4d" % (
                profile, rule, dev.STATUS_NAMES[outcome.status], fields[0], fields[1], fields[2],
                (beat >> 32) & 0xFFFF, (beat >> 48) & 0xFFFF, outcome.writes, outcome.slots))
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
    s = Scenario("each delete followed at once by an insert at the next rule number", seed)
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
    # the focus lookups are drawn while the commands run, so their count and hits are known only there
    for address in (dev.REG_LOOKUPS, dev.REG_HITS):
        w.live(address)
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
    lines.append(placement_line(inserts))
    fill = [o for _, _, o in s.churn["fill"] if o.status == dev.ST_OK]
    lines.append("fill inserts %d: rule entries %d, moves %d, write slots %d" % (
        len(fill), sum((o.beat >> 32) & 0xFFFF for o in fill), sum(o.moves for o in fill),
        sum(o.slots for o in fill)))
    # one write slot per 16 cycles is the most the table can take
    lines.append("write slots need at least %d cycles for the fill and %d for the churn" % (
        16 * sum(o.slots for o in fill), 16 * sum(o.slots for o in inserts)))
    return lines, worse


def placement_line(inserts):
    if not inserts:
        return "no churn insert completed"
    entries = sum((o.beat >> 32) & 0xFFFF for o in inserts)
    moves = sum(o.moves for o in inserts)
    slots = sum(o.slots for o in inserts)
    return ("churn inserts %d: write slots per insert %.2f, entry writes per insert %.2f "
            "(rule entries %.2f, moves %.2f)" % (len(inserts), slots / len(inserts), (entries + moves) / len(inserts),
                                                 entries / len(inserts), moves / len(inserts)))


def placement_cost(commands, seed=None):
    """Write slots and entry writes per insert of the churn workload, from the model alone."""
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


# three prefix fields, so that one rule can reach a whole region

WIDE_FIELDS = [(enc.MODE_PREFIX, 0), (enc.MODE_PREFIX, 1), (enc.MODE_PREFIX, 2)]
WIDE_SELECTS = {0: encoded(0, 0), 1: encoded(1, 0), 2: encoded(2, 0), 3: 3}
WIDE_GROUP_CARE = 0xFFFF << 48


def prefix_range(count, variant=0):
    """Range whose prefix cover has exactly count strings."""
    if count == 1:
        return (0, 65535)
    lower = count // 2
    upper = count - lower
    below = min(((1 << lower) - 1) << (variant % (16 - lower)), 32767)
    above = min(((1 << upper) - 1) << ((variant // 2) % (16 - upper)), 32767)
    bounds = (32768 - below, 32767 + above)
    if len(enc.mode_strings(enc.MODE_PREFIX, *bounds)) != count:
        raise ValueError("range [%d, %d] is not of %d strings" % (bounds[0], bounds[1], count))
    return bounds


def wide_ranges(counts, variant=0):
    return [prefix_range(count, variant + 3 * index) for index, count in enumerate(counts)]


def wide_probes(ranges, group):
    """Both corners of the rule, its middle and one value past each bound."""
    lows = [low for low, _ in ranges]
    highs = [high for _, high in ranges]
    middles = [(low + high) // 2 for low, high in ranges]
    probes = [lows, highs, middles]
    for index in range(3):
        for value in (lows[index] - 1, highs[index] + 1):
            if 0 <= value <= 65535:
                probe = list(middles)
                probe[index] = value
                probes.append(probe)
    return [{0: a, 1: b, 2: c, 3: group} for a, b, c in probes]


class WideScenario(Scenario):
    """Rules of three prefix fields, each tagged in key word 3 with its own rule number."""

    def __init__(self, title, seed):
        super().__init__(title, seed)
        self.present = {}

    def wide_insert(self, profile, rule, counts, status=dev.ST_OK, variant=0, group=None):
        ranges = wide_ranges(counts, variant)
        group = rule if group is None else group
        outcome = self.insert(profile, rule, ranges, value=group << 48, care=WIDE_GROUP_CARE)
        self.expect(outcome.status, status, "insert of rule %d" % rule)
        if status == dev.ST_OK:
            self.present[rule] = (profile, ranges, group)
        return outcome

    def wide_delete(self, profile, rule, status=dev.ST_OK):
        outcome = self.delete(profile, rule)
        self.expect(outcome.status, status, "delete of rule %d" % rule)
        if status == dev.ST_OK:
            self.present.pop(rule)
        return outcome

    def probe_all(self, rules=None):
        w = self.writer
        w.sync()
        for rule in sorted(self.present if rules is None else rules):
            profile, ranges, group = self.present[rule]
            for words in wide_probes(ranges, group):
                self.lookup(profile, words)
        w.sync()

    def pool(self, rules):
        for rule in rules:
            profile, ranges, group = self.present[rule]
            for words in wide_probes(ranges, group)[:3]:
                self.writer.key(profile, field_vector(words))


SEED_EXACT_FILL = 0x5EED0201


# rules that fill a region or a budget exactly, oversized expansions, and one rule number churned

def case_exact_fill(seed=SEED_EXACT_FILL):
    s = WideScenario("rules that fill a region or a budget exactly, and one rule number churned", seed)
    w = s.writer
    s.setup(0, 0, 0, WIDE_FIELDS, WIDE_SELECTS, budget=1024)
    s.setup(1, 1, 4, WIDE_FIELDS, WIDE_SELECTS, budget=4096)
    s.setup(2, 5, 7, WIDE_FIELDS, WIDE_SELECTS, budget=65535)
    w.sync()

    def status():
        w.sync()
        w.rd(dev.REG_STATUS)
        w.sync()

    w.comment("one rule of 1024 entries fills the one-bank region and meets the budget exactly")
    s.wide_insert(0, 500, (16, 8, 8))
    s.wide_insert(0, 10, (1, 1, 1), dev.ST_FULL)
    s.wide_insert(0, 500, (1, 1, 1), dev.ST_EXISTS)
    s.wide_delete(0, 501, dev.ST_NOT_FOUND)
    s.wide_insert(0, 1023, (1, 1, 2), dev.ST_FULL)
    s.probe_all()
    status()
    s.wide_delete(0, 500)
    s.expect(w.cfg(prf(0, dev.PRF_BUDGET), 1023), 0, "budget write")
    s.wide_insert(0, 500, (16, 8, 8), dev.ST_BUDGET)
    s.wide_insert(0, 500, (30, 30, 1))
    s.wide_delete(0, 500)
    s.expect(w.cfg(prf(0, dev.PRF_BUDGET), 1024), 0, "budget write")
    status()

    w.comment("expansions above 16,383 entries are refused FULL and never placed in the free entries")
    s.wide_insert(2, 6000, (26, 26, 26), dev.ST_FULL)
    s.wide_insert(2, 6001, (30, 30, 30), dev.ST_FULL)
    s.wide_insert(2, 6002, (16, 16, 12))
    s.wide_insert(2, 6003, (26, 26, 26), dev.ST_FULL)
    s.wide_insert(2, 6002, (26, 26, 26), dev.ST_EXISTS)
    s.probe_all([6002])
    s.wide_delete(2, 6002)
    s.wide_insert(2, 7000, (17, 2, 1))
    s.wide_insert(2, 5200, (26, 26, 26), dev.ST_FULL)
    status()

    w.comment("a four-bank region filled by one rule, then by two rules that each fill their gap")
    s.wide_insert(1, 3000, (16, 16, 16))
    s.wide_insert(1, 1024, (1, 1, 1), dev.ST_FULL)
    s.probe_all([3000])
    s.wide_delete(1, 3000)
    s.wide_insert(1, 1100, (16, 16, 8))
    s.wide_insert(1, 4000, (16, 8, 16))
    s.wide_insert(1, 5119, (1, 1, 1), dev.ST_FULL)
    s.wide_delete(1, 1100)
    s.wide_insert(1, 3000, (8, 16, 16))
    s.probe_all([3000, 4000])
    s.wide_delete(1, 4000)
    s.wide_delete(1, 3000)
    status()

    w.comment("the last free entries of the region taken by a rule in the middle, moving blocks both ways")
    for rule, variant in ((1500, 0), (2500, 1), (3500, 2), (4500, 3)):
        s.wide_insert(1, rule, (7, 8, 16), variant=variant)
    s.pool([1500, 2500, 3500, 4500])
    w.stream(2000)
    chain = s.wide_insert(1, 3000, (8, 8, 8), variant=5)
    w.comment("rule 3000 moved %d blocks with %d entry moves" % (len(chain.moved), chain.moves))
    s.wide_insert(1, 3001, (1, 1, 1), dev.ST_FULL)
    s.wide_delete(1, 3000)
    s.wide_insert(1, 2000, (8, 8, 8), variant=7)
    s.wide_delete(1, 1500)
    s.wide_insert(1, 4095, (16, 8, 7), variant=9)
    s.wide_insert(1, 1025, (1, 1, 1), dev.ST_FULL)
    s.probe_all()
    status()

    w.comment("one rule number inserted and deleted again and again beside two fixed rules")
    s.wide_insert(0, 100, (8, 28, 1))
    s.wide_insert(0, 900, (10, 30, 1), variant=2)
    # the region has 500 free entries, so 500 fits exactly and 504 is FULL
    sizes = [(20, 25, 1), (18, 28, 1), (1, 1, 1), (10, 25, 1), (4, 5, 25), (7, 9, 8), (2, 2, 1),
             (25, 20, 1), (30, 16, 1), (1, 1, 2)]
    numbers = [700, 700, 101, 700, 0, 1023, 899, 901, 700, 99]
    for turn in range(40):
        size = sizes[turn % len(sizes)]
        number = numbers[turn % len(numbers)] if turn % 3 else 700
        fits = size[0] * size[1] * size[2] <= w.device.free(0)
        outcome = s.wide_insert(0, number, size, dev.ST_OK if fits else dev.ST_FULL, variant=turn)
        if outcome.status == dev.ST_OK:
            s.wide_delete(0, number)
        else:
            s.wide_delete(0, number, dev.ST_NOT_FOUND)
        if turn % 10 == 9:
            status()
    s.wide_insert(0, 700, (20, 25, 1), variant=3)
    s.wide_insert(0, 702, (1, 1, 1), dev.ST_FULL)
    s.probe_all()
    status()

    w.comment("deletes of rule numbers never inserted, then inserts at those numbers")
    for number in (0, 99, 101, 899, 901, 1023):
        s.wide_delete(0, number, dev.ST_NOT_FOUND)
    s.wide_delete(0, 700)
    for number, size in ((0, (2, 1, 1)), (1023, (3, 1, 1)), (101, (4, 1, 1)), (899, (5, 1, 1))):
        s.wide_insert(0, number, size, variant=number)
    s.probe_all()
    for number in sorted(s.present):
        s.wide_delete(s.present[number][0], number)
    status()

    w.comment("with every rule deleted, each region takes a rule of all its entries again")
    s.wide_insert(0, 512, (16, 8, 8), variant=11)
    s.wide_insert(1, 1024, (16, 16, 16), variant=13)
    s.wide_insert(2, 7167, (16, 16, 12), variant=15)
    s.probe_all()
    status()
    for address in (dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s



def skew_header(s, offset, beats, address, data, command_wins):
    """Profile write taken offset cycles after a header, which wins when the write takes effect in its cycle."""
    w = s.writer
    if w.registers:
        w.sync()
    w.lines.append("skew hdr %d" % offset)
    mixed = w.mixed
    w.mixed = True
    if command_wins:
        outcome = w.cmd(beats)
        response = w.device.write(address, data, 0xF, ((beats[0] >> 4) & 3,))
    else:
        response = w.device.write(address, data)
        outcome = w.cmd(beats)
    w.mixed = mixed
    w.registers = True
    w.window_log.append(("skew",))
    w.lines.append("cfg %03x %08x %x %x" % (address, data, 0xF, response))
    if response == dev.RESP_OKAY:
        w._restate()
    return outcome, response


SEED_INTERLEAVE = 0x5EED0202


# commands of four profiles back to back, with profile writes on the register port meanwhile

def case_interleave(seed=SEED_INTERLEAVE):
    s = WideScenario("commands of different profiles back to back, and profile writes against them", seed)
    w = s.writer
    s.setup(0, 0, 3, WIDE_FIELDS, WIDE_SELECTS, budget=4096)
    s.setup(1, 4, 4, WIDE_FIELDS, WIDE_SELECTS, budget=1024)
    s.setup(2, 5, 6, WIDE_FIELDS, WIDE_SELECTS, budget=2048)
    w.sync()

    for profile, rule, counts in ((0, 200, (30, 30, 1)), (0, 1200, (30, 30, 1)), (0, 2200, (30, 30, 1)),
                                  (0, 3200, (30, 30, 1)), (1, 4200, (28, 25, 1)), (1, 5000, (2, 2, 1)),
                                  (2, 5300, (8, 8, 8)), (2, 6000, (8, 8, 8))):
        s.wide_insert(profile, rule, counts, variant=rule)
    w.sync()
    w.comment("free entries by profile: %s" % ", ".join(str(w.device.free(p)) for p in range(3)))
    s.pool(sorted(s.present))

    w.comment("each command names another profile than the one before, and every region ends up full")
    # the register records are spread over the commands, which queue up behind the first insert
    w.mixed = True
    w.stream(3000)
    s.wide_insert(0, 1700, (16, 30, 1), variant=1)
    w.idle(2500)
    s.expect(w.cfg(prf(3, dev.PRF_BUDGET), 333), 0, "budget write of an idle profile")
    s.wide_insert(1, 4500, (16, 20, 1), variant=2)
    w.idle(2500)
    s.expect(w.cfg(prf(0, dev.PRF_BUDGET), 77), 2, "budget write of a profile with rules")
    s.wide_insert(2, 5800, (16, 16, 4), variant=3)
    s.wide_insert(1, 4100, (1, 1, 1), dev.ST_FULL)
    w.idle(2500)
    s.expect(w.cfg(prf(3, dev.PRF_RANGE), range_register(WIDE_FIELDS)), 0, "range write of an idle profile")
    s.wide_insert(0, 3900, (4, 4, 1), variant=4)
    s.wide_delete(1, 4200)
    s.wide_insert(1, 4100, (25, 28, 1), variant=5)
    for offset, value in zip(dev.PRF_KEY_SEL, select_registers(WIDE_SELECTS)):
        w.idle(600)
        s.expect(w.cfg(prf(3, offset), value), 0, "select write of an idle profile")
    s.wide_delete(2, 5300)
    s.wide_insert(0, 10, (1, 1, 1), dev.ST_FULL)
    w.idle(2500)
    s.expect(w.cfg(prf(1, dev.PRF_RANGE), 0), 2, "range write of a profile with rules")
    s.wide_insert(2, 5400, (8, 8, 8), variant=6)
    s.wide_delete(0, 2200)
    w.idle(2500)
    s.expect(w.cfg(prf(3, dev.PRF_CTRL), ctrl_value(7, 7)), 0, "enable of an idle profile")
    s.wide_insert(2, 5500, (1, 1, 1), dev.ST_FULL)
    s.wide_insert(0, 2300, (30, 30, 1), variant=7)
    w.idle(2500)
    s.expect(w.cfg(prf(2, dev.PRF_CTRL), ctrl_value(5, 7)), 2, "region write of a profile with rules")
    w.idle(2500)
    w.rd(dev.REG_ERROR)
    s.wide_delete(1, 4500)
    s.wide_delete(2, 6000)
    s.wide_delete(0, 3900)
    s.wide_insert(1, 4600, (16, 20, 1), variant=8)
    s.wide_insert(2, 6100, (8, 8, 8), variant=9)
    w.idle(2500)
    s.expect(w.cfg(dev.REG_ERROR, 1), 0, "error clear")
    s.wide_insert(0, 3950, (4, 4, 1), variant=10)
    w.idle(2500)
    w.rd(dev.REG_ERROR)
    w.mixed = False
    w.sync()
    s.probe_all()
    w.rd(dev.REG_STATUS)
    w.sync()

    w.comment("the profile enabled meanwhile takes a rule of its whole bank")
    s.wide_insert(3, 7500, (16, 8, 8), status=dev.ST_BUDGET)
    s.expect(w.cfg(prf(3, dev.PRF_BUDGET), 1024), 0, "budget write")
    s.wide_insert(3, 7500, (16, 8, 8))
    s.wide_insert(3, 7168, (1, 1, 1), dev.ST_FULL)
    s.probe_all([7500])
    s.wide_delete(3, 7500)
    w.sync()

    w.comment("an enable of profile 3 taken one to seven cycles before a delete header of profile 3")
    s.disable(3)
    w.sync()
    for offset in range(-7, 0):
        outcome, response = skew_header(s, offset, dev.delete_beats(3, 7500), prf(3, dev.PRF_CTRL),
                                        ctrl_value(7, 7), offset == -1)
        w.sync()
        w.rd(dev.REG_ERROR)
        w.cfg(dev.REG_ERROR, 3)
        w.comment("offset %d: delete %s, write %s" % (offset, dev.STATUS_NAMES[outcome.status],
                                                    "refused" if response else "applied"))
        s.disable(3)
        w.sync()

    w.comment("an enable of profile 3 taken with and after a refused header of profile 3")
    for offset in range(0, 4):
        skew_header(s, offset, dev.delete_beats(3, 7500), prf(3, dev.PRF_CTRL), ctrl_value(7, 7), True)
        w.sync()
        w.cfg(dev.REG_ERROR, 3)
        w.sync()

    w.comment("an enable of profile 3 taken in and just after the cycle of a refused completion of profile 3")
    for offset in range(0, 3):
        outcome, response = w.skewed("cpl", offset, dev.delete_beats(3, 7500), prf(3, dev.PRF_CTRL),
                                     ctrl_value(7, 7))
        s.expect(outcome.status, dev.ST_PROFILE, "delete of a disabled profile")
        s.expect(response, dev.RESP_OKAY, "enable after the completion")
        w.sync()
        s.disable(3)
        w.sync()

    w.comment("writes of profile 3 against headers of profile 2, which never refuse them")
    for offset in (-1, 0, 1, 2):
        skew_header(s, offset, dev.delete_beats(2, 6100), prf(3, dev.PRF_BUDGET), 500 + offset, True)
        w.sync()
        s.wide_insert(2, 6100, (8, 8, 8), variant=9)
        w.sync()
    for address in (dev.REG_ERROR, prf(3, dev.PRF_CTRL), prf(3, dev.PRF_BUDGET), dev.REG_CMD_OK,
                    dev.REG_CMD_REFUSED, dev.REG_MOVES, dev.REG_STATUS):
        w.rd(address)
    return s


def field_counts(entries):
    """String counts of three prefix fields whose product is entries, or None."""
    for first in range(min(entries, 30), 0, -1):
        if entries % first:
            continue
        rest = entries // first
        for second in range(min(rest, 30), 0, -1):
            if rest % second == 0 and rest // second <= 30:
                return (first, second, rest // second)
    return None


SEED_FULL_CHURN = 0x5EED0203


# a region kept at or near full while rules come and go, with FULL decided by a single entry

def case_full_churn(seed=SEED_FULL_CHURN):
    s = WideScenario("a one-bank region kept full under churn, with fits and refusals of one entry", seed)
    w = s.writer
    s.setup(0, 2, 2, WIDE_FIELDS, WIDE_SELECTS, budget=1024)
    s.setup(1, 3, 3, WIDE_FIELDS, WIDE_SELECTS, budget=1024)
    w.sync()
    low, high = 2048, 3071

    def absent():
        while True:
            number = s.rng.randint(low, high)
            if number not in s.present:
                return number

    def exact(limit):
        size = limit
        while field_counts(size) is None:
            size -= 1
        return size

    def above(limit):
        size = limit + 1
        while field_counts(size) is None:
            size += 1
        return size

    w.comment("rules inserted until the region is exactly full")
    while w.device.free(0):
        size = min(w.device.free(0), s.rng.choice((4, 12, 30, 60, 90, 150)))
        s.wide_insert(0, absent(), field_counts(exact(size)), variant=s.rng.randrange(64))
    s.wide_insert(1, 3500, (10, 10, 1))
    w.sync()
    s.pool(s.rng.sample(sorted(r for r in s.present if r < 3072), 6))
    w.rd(dev.REG_STATUS)
    w.sync()

    w.comment("each round deletes one or two rules, then refuses one entry more than is free and fills it exactly")
    w.stream(4000)
    for turn in range(60):
        present = sorted(r for r in s.present if s.present[r][0] == 0)
        victims = s.rng.sample(present, min(len(present), 1 if turn % 3 else 2))
        for number in victims:
            s.wide_delete(0, number)
        if turn % 4 == 0:
            s.wide_delete(0, absent(), dev.ST_NOT_FOUND)
        free = w.device.free(0)

        # on some seeds the region runs down to one rule and the deletes empty it. One entry more than is
        # free is then above the budget of 1,024, and BUDGET is reported ahead of FULL.
        refusal = dev.ST_FULL if above(free) <= 1024 else dev.ST_BUDGET
        s.wide_insert(0, victims[0] if turn % 2 else absent(), field_counts(above(free)), refusal, variant=turn)
        if turn % 5 == 0:
            s.wide_insert(1, 3500, (1, 1, 1), dev.ST_EXISTS)
        number = victims[0] if turn % 2 else absent()
        s.wide_insert(0, number, field_counts(exact(free)), variant=turn + 1)
        while w.device.free(0):
            s.wide_insert(0, absent(), field_counts(exact(w.device.free(0))), variant=turn + 2)
        s.wide_insert(0, absent(), (1, 1, 1), dev.ST_FULL)
        if turn % 10 == 9:
            w.sync()
            w.rd(dev.REG_STATUS)
            w.sync()
            w.stream(4000)
    s.probe_all()
    for number in sorted(s.present):
        s.wide_delete(s.present[number][0], number)
    w.sync()
    w.rd(dev.REG_STATUS)
    w.sync()
    w.comment("the emptied region takes one rule of all its entries")
    s.wide_insert(0, 2560, (16, 8, 8), variant=5)
    s.probe_all()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_RESET_PACKET = 0x5EED0204


# reset while a long packet is on the command stream, and while an insert moves blocks

def case_reset_packet(seed=SEED_RESET_PACKET):
    s = WideScenario("reset in the middle of a long command packet or of a move chain", seed)
    w = s.writer
    for number in (100, 1500):
        for words in wide_probes(wide_ranges((6, 5, 1), number), number)[:3]:
            w.key(0, field_vector(words))
    for turn, (wait, cycles) in enumerate(((2, 1), (5, 2), (9, 3), (17, 1), (33, 2), (70, 3))):
        w.comment("turn %d: reset about %d cycles into a 64-beat packet" % (turn, wait))
        s.setup(0, 0, 1, WIDE_FIELDS, WIDE_SELECTS)
        w.sync()
        for number in (100, 700, 1500):
            s.wide_insert(0, number, (6, 5, 1), variant=number)
        w.sync()
        w.stream(200)
        w.sync()
        # an insert opcode with far too many beats, whose pattern beats look like headers
        long_packet = dev.insert_beats(0, 900, [(1, 2)], 0x900)
        long_packet += [dev.header_beat(dev.OP_DELETE, 0, 100)] * 57
        w.cmd(long_packet)
        w.idle(wait)
        w.reset(cycles)
        s.present = {}
        w.cfg(prf(2, dev.PRF_BUDGET), 40 + turn)
        w.rd(dev.REG_ERROR)
        s.lookup(0, {0: 32768, 1: 32768, 2: 0, 3: 100})
        s.delete(0, 100)
        w.sync()
        w.comment("the first beat after reset is a header, and the table is empty")
        s.setup(0, 0, 1, WIDE_FIELDS, WIDE_SELECTS)
        w.sync()
        s.wide_delete(0, 100, dev.ST_NOT_FOUND)
        s.wide_insert(0, 700, (6, 5, 1), variant=turn)
        s.wide_insert(0, 1024, (10, 9, 10), variant=turn)
        s.probe_all()
        for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_ERROR,
                        prf(2, dev.PRF_BUDGET)):
            w.rd(address)
        w.sync()
        s.wide_delete(0, 700)
        s.wide_delete(0, 1024)
        s.disable(0)
        w.sync()

    for turn, wait in enumerate((300, 900, 2500)):
        w.comment("reset about %d cycles after an insert with a move chain" % wait)
        s.setup(0, 0, 1, WIDE_FIELDS, WIDE_SELECTS)
        w.sync()
        for number in range(150, 2048, 300):
            s.wide_insert(0, number, (15, 16, 1), variant=number)
        w.sync()
        chain = s.wide_insert(0, 1101, (16, 15, 1), variant=turn)
        w.comment("rule 1101 moves %d blocks with %d entry moves" % (len(chain.moved), chain.moves))
        w.idle(wait)
        w.reset(2)
        old = dict(s.present)
        s.present = {}
        w.cfg(prf(3, dev.PRF_BUDGET), 60 + turn)
        w.rd(dev.REG_ERROR)
        s.lookup(0, {0: 32768, 1: 32768, 2: 0, 3: 100})
        s.delete(0, 1101)
        w.sync()
        w.comment("nothing of the old table matches, and a new rule is placed as in an empty table")
        s.setup(0, 0, 1, WIDE_FIELDS, WIDE_SELECTS)
        w.sync()
        for number in sorted(old):
            for words in wide_probes(old[number][1], number)[:3]:
                s.lookup(0, words)
        s.wide_insert(0, 1101, (16, 15, 1), variant=turn)
        s.probe_all()
        w.rd(dev.REG_STATUS)
        w.sync()
        s.wide_delete(0, 1101)
        s.disable(0)
        w.sync()
    return s


SEED_PROFILE_SOAK = 0x5EED0205


# random rules on four profiles of random layout, with profile writes to one quiet profile at a time

def case_profile_soak(seed=SEED_PROFILE_SOAK, commands=700):
    s = Scenario("random commands on four profiles, and profile writes racing the other profiles", seed)
    w = s.writer
    rng = s.rng
    cuts = sorted(rng.sample(range(1, 8), 3))
    bounds = [0] + cuts + [8]
    for profile in range(4):
        fields = []
        selects = {19: 3}
        word = 0
        for field in range(3):
            if field == 0 or rng.random() < 0.75:
                mode = rng.choice(sorted(enc.MODE_CHUNK))
                fields.append((mode, field))
                for part in range(enc.mode_words(mode)):
                    selects[word] = encoded(field, part)
                    word += 1
            else:
                fields.append(None)
        s.setup(profile, bounds[profile], bounds[profile + 1] - 1, fields, selects,
                budget=rng.choice([300, 900, 1024, 2048, 65535]))
    w.sync()

    present = {}
    quiet = None
    left = 0
    tag_care = 0xFFFF << (16 * 19)
    for turn in range(commands):
        # a quiet profile takes no command and no lookup until the window closes
        if quiet is None and rng.random() < 0.04:
            quiet = rng.randrange(4)
            left = rng.randrange(2, 12)
            if rng.random() < 0.4:
                for number in [n for n, p in present.items() if p == quiet]:
                    s.delete(quiet, number)
                    present.pop(number)
            w.sync()
            w.mixed = True
            offset = rng.choice((dev.PRF_CTRL, dev.PRF_CTRL, dev.PRF_BUDGET, dev.PRF_RANGE) + dev.PRF_KEY_SEL)
            if offset == dev.PRF_CTRL:
                first = rng.randrange(8)
                value = ctrl_value(first, rng.randrange(first, 8), enable=rng.random() < 0.85)
            elif offset == dev.PRF_BUDGET:
                value = rng.choice([1, 50, 900, 4096, 65535])
            else:
                value = rng.getrandbits(32)
            w.idle(rng.randrange(400))
            w.cfg(prf(quiet, offset), value)

        profile = rng.randrange(4)
        if profile == quiet:
            profile = (profile + 1) % 4
        settings = w.device.profiles[profile]
        low, high = settings.region if settings.enabled else (0, 8191)
        mine = [n for n, p in present.items() if p == profile]
        draw = rng.random()
        if mine and draw < 0.22:
            number = rng.choice(mine)
            s.delete(profile, number)
            present.pop(number)
        elif draw < 0.26:
            number = rng.randint(low, high)
            if s.delete(profile, number).status == dev.ST_OK:
                present.pop(number)
        else:
            number = rng.randint(low, high) if rng.random() < 0.9 else rng.choice(mine or [low])
            ranges = [random_range(rng, rng.choice((0, 1, 2, 3, 3, 3))) for _ in range(3)]
            outcome = s.insert(profile, number, ranges, value=(number & 0xFFFF) << (16 * 19), care=tag_care)
            if outcome.status == dev.ST_OK:
                present[number] = profile

        if quiet is not None:
            left -= 1
            if left == 0:
                w.mixed = False
                w.sync()
                quiet = None
        if present and rng.random() < 0.3:
            number = rng.choice(sorted(present))
            if present[number] != quiet:
                rule = w.device.rules[number]
                words = {field: rng.randrange(65536) for field in range(3)}
                for field, bounds_of_field in enumerate(rule.ranges):
                    if bounds_of_field is not None:
                        words[field] = rng.randint(*bounds_of_field)
                words[3] = number
                s.lookup(present[number], words)
        if rng.random() < 0.02:
            w.hold(rng.randrange(200, 3000))
        if quiet is None and rng.random() < 0.05:
            w.sync()
            w.rd(dev.REG_STATUS)
            w.sync()
    w.mixed = False
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s

CASES.update({
    "exact_fill": case_exact_fill,
    "interleave": case_interleave,
    "full_churn": case_full_churn,
    "reset_packet": case_reset_packet,
    "profile_soak": case_profile_soak,
})


SEED_PROFILE_WAIT = 0x5EED0206


# profile writes under back-to-back deletes of another profile, then under its inserts and moves

def case_profile_wait(seed=SEED_PROFILE_WAIT, rules=400, writes=300, inserts=220):
    s = Scenario("profile writes under back-to-back deletes, inserts and moves of another profile", seed)
    w = s.writer
    rng = s.rng
    fields = [(enc.MODE_PREFIX, 0), None, None]
    selects = {0: encoded(0, 0), 1: 1}
    s.setup(0, 0, 3, fields, selects)
    s.setup(1, 4, 5, fields, selects)
    s.setup(2, 6, 7, fields, selects, budget=2048)
    w.sync()

    w.comment("%d rules of profile 0 and 16 of profile 1, whose settings writes are refused" % rules)
    numbers = sorted(rng.sample(range(4096), rules))
    low = {}
    for number in numbers:
        low[number] = rng.randrange(65536 - 64)
        s.insert(0, number, [(low[number], low[number] + rng.randrange(64))],
                 value=number << 16, care=0xFFFF << 16)
    for number in range(4096, 4096 + 2048, 128):
        low[number] = rng.randrange(65536 - 64)
        s.insert(1, number, [(low[number], low[number] + 63)], value=(number & 0xFFFF) << 16,
                 care=0xFFFF << 16)
    w.sync()

    offsets = (dev.PRF_CTRL, dev.PRF_BUDGET, dev.PRF_RANGE) + dev.PRF_KEY_SEL

    # a write to profile 1, 2 or 3 and lookups of all four profiles, then a pause
    def write_and_look(pause, looks=2):
        profile = rng.choice((1, 2, 2, 3))
        offset = rng.choice(offsets)
        if offset == dev.PRF_CTRL:
            first = rng.randrange(8)
            value = ctrl_value(first, rng.randrange(first, 8), enable=rng.random() < 0.7)
        elif offset == dev.PRF_BUDGET:
            value = rng.choice([1, 50, 900, 4096, 65535])
        elif offset == dev.PRF_RANGE:
            value = range_register([(rng.choice(sorted(enc.MODE_CHUNK)), rng.randrange(32)), None, None])
        else:
            value = select_registers(selects)[dev.PRF_KEY_SEL.index(offset)]
            if rng.random() < 0.3:
                value = rng.getrandbits(30)
        w.cfg(prf(profile, offset), value)
        for _ in range(looks):
            number = rng.choice(sorted(low))
            s.lookup(0 if number < 4096 else 1, {0: low[number] + rng.randrange(8), 1: number & 0xFFFF})
        if looks:
            s.lookup(rng.choice((2, 3)), {0: rng.randrange(65536), 1: rng.randrange(65536)})
        w.idle(rng.randrange(*pause))

    w.comment("every delete of profile 0 queued at once, writes and lookups spread over the deletes")
    w.mixed = True
    order = list(numbers)
    rng.shuffle(order)
    for number in order:
        s.delete(0, number)
    for _ in range(writes):
        write_and_look((4, 12))
    w.mixed = False
    w.sync()

    w.comment("profile 0 narrowed to bank 0, then inserts in random order, so that blocks move, and deletes")
    s.expect(w.cfg(prf(0, dev.PRF_CTRL), ctrl_value(0, 0)), 0, "narrowing write")
    w.sync()
    present = []
    for turn, number in enumerate(rng.sample(range(1024), inserts)):
        # short windows keep the model's replay of each lookup small
        if turn % 20 == 0:
            w.mixed = False
            w.sync()
            w.mixed = True
        low[number] = rng.randrange(65536 - 64)
        s.insert(0, number, [(low[number], low[number] + rng.randrange(64))],
                 value=number << 16, care=0xFFFF << 16)
        present.append(number)
        if rng.random() < 0.2:
            s.delete(0, present.pop(rng.randrange(len(present))))
        for step in range(12):
            write_and_look((4, 20), looks=int(step % 4 == 0))
    w.mixed = False
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_LOOKUPS):
        w.rd(address)
    for profile in range(4):
        for offset in offsets:
            w.rd(prf(profile, offset))
    return s


CASES["profile_wait"] = case_profile_wait
