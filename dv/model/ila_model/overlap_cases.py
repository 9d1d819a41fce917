from . import device as dev
from . import encodings as enc
from .casefile import clone, field_vector
from .cases import Scenario, encoded, prf, random_range

SEED_OVERLAP_O1 = 0x5EED0101
SEED_OVERLAP_O2 = 0x5EED0102
SEED_OVERLAP_O3 = 0x5EED0103
SEED_OVERLAP_CPLFULL = 0x5EED0104
SEED_OVERLAP_RESET = 0x5EED0105

# two prefix fields from words 0 and 1, key word 2 carries a rule group taken exactly
FIELDS = [(enc.MODE_PREFIX, 0), (enc.MODE_PREFIX, 1), None]
SELECTS = {0: encoded(0, 0), 1: encoded(1, 0), 2: 2}
GROUP_CARE = 0xFFFF << 32
FULL = (0, 65535)


def span(string):
    """Lowest and highest value of a prefix string."""
    low = 0
    high = 0
    for first, last in string:
        low = (low << 1) | first
        high = (high << 1) | last
    return low, high


def strings(bounds):
    return enc.mode_strings(enc.MODE_PREFIX, *bounds)


def sized(count, variant=0):
    """Range whose prefix cover has exactly count strings.

    A range from 32768 - below to 32767 + above is covered by popcount(below)
    strings under the centre and popcount(above) over it.
    """
    lower = count // 2
    upper = count - lower
    if upper > 15:
        raise ValueError("no prefix range of %d strings" % count)
    below = ((1 << lower) - 1) << (variant % (16 - lower))
    above = ((1 << upper) - 1) << ((variant // 2) % (16 - upper))
    below = min(below, 32767)
    above = min(above, 32767)
    bounds = (32768 - below, 32767 + above)
    if len(strings(bounds)) != count:
        raise ValueError("range [%d, %d] is not of %d strings" % (bounds[0], bounds[1], count))
    return bounds


def shaped(count, variant=0):
    """Two field ranges whose entry count is count."""
    for first in range(min(count, 30), 0, -1):
        if count % first == 0 and count // first <= 30:
            second = count // first
            return [sized(first, variant), FULL if second == 1 else sized(second, variant + 1)]
    raise ValueError("no shape for %d entries" % count)


class Spec:
    def __init__(self, profile, number, ranges, group=None):
        self.profile = profile
        self.number = number
        self.ranges = list(ranges)
        self.group = number if group is None else group

    @property
    def count(self):
        return len(strings(self.ranges[0])) * len(strings(self.ranges[1]))

    def words(self, first, second):
        return {0: first & 0xFFFF, 1: second & 0xFFFF, 2: self.group}

    def probes(self, limit=None):
        """Field words for the corners of every entry, then the neighbours of the ranges."""
        spans = [[span(s) for s in strings(bounds)] for bounds in self.ranges[:2]]
        corners = []
        for low0, high0 in spans[0]:
            for low1, high1 in spans[1]:
                corners.append(((low0, low1), (high0, high1)))
        if limit is not None and len(corners) > limit:
            step = len(corners) / float(limit)
            corners = [corners[int(i * step)] for i in range(limit)] + [corners[-1]]
        out = []
        for low, high in corners:
            out.append(self.words(*low))
            if high != low:
                out.append(self.words(*high))
        (low0, high0), (low1, high1) = self.ranges[:2]
        for first, second in ((low0 - 1, low1), (high0 + 1, high1), (low0, low1 - 1), (high0, high1 + 1)):
            if 0 <= first <= 65535 and 0 <= second <= 65535:
                out.append(self.words(first, second))
        out.append({0: low0, 1: low1, 2: self.group ^ 0x8000})
        return out


class OverlapScenario(Scenario):
    def __init__(self, title, seed):
        super().__init__(title, seed)
        self.specs = {}

    def layout(self, regions, budget=None):
        for profile, (first, last) in regions.items():
            self.setup(profile, first, last, FIELDS, SELECTS, budget)
        self.writer.sync()

    def add(self, spec, status=dev.ST_OK):
        outcome = self.insert(spec.profile, spec.number, spec.ranges + [(0, 0)],
                              value=spec.group << 32, care=GROUP_CARE)
        self.expect(outcome.status, status, "insert of rule %d" % spec.number)
        if status == dev.ST_OK:
            self.specs[spec.number] = spec
        return outcome

    def remove(self, profile, number, status=dev.ST_OK):
        outcome = self.delete(profile, number)
        self.expect(outcome.status, status, "delete of rule %d" % number)
        if status == dev.ST_OK:
            self.specs.pop(number)
        return outcome

    def block(self, number):
        rule = self.writer.device.rules[number]
        return rule.base, rule.end

    def keys(self, specs, limit=12):
        for spec in specs:
            for words in spec.probes(limit):
                self.writer.key(spec.profile, field_vector(words))

    def stream_for(self, outcomes):
        """Offer lookups for about as long as the commands before the next sync run."""
        cycles = 0
        for outcome in outcomes:
            cycles += 16 * (((outcome.beat >> 32) & 0xFFFF) + outcome.moves) + 60
        self.writer.stream(cycles + cycles // 4 + 400)

    def sweep(self, specs):
        """Look up every entry corner and neighbour, and check that present rules are reached."""
        w = self.writer
        w.sync()
        found = {}
        for spec in specs:
            for words in spec.probes():
                tracker = self.lookup(spec.profile, words)
                hit, entry, _, action = dev.split_result(tracker.steps[-1][1])
                if hit:
                    found.setdefault(action, set()).add(entry)
        w.sync()
        for spec in specs:
            rule = w.device.rules.get(spec.number)
            if rule is None or rule.profile != spec.profile or self.specs.get(spec.number) is not spec:
                continue
            reached = found.get(rule.action, set())
            shared = any(other is not spec and other.profile == spec.profile and other.group == spec.group
                         for other in self.specs.values())
            if not shared and len(reached) != rule.count:
                raise AssertionError("sweep reaches %d of the %d entries of rule %d" % (
                    len(reached), rule.count, spec.number))
            if not reached:
                raise AssertionError("sweep never reaches rule %d" % spec.number)


def overlaps(first, second):
    return first[0] <= second[1] and second[0] <= first[1]


# insert that moves a neighbour, then the neighbour deleted and inserted again at once

def case_overlap_o1(seed=SEED_OVERLAP_O1):
    s = OverlapScenario("insert moving a neighbour, then a delete and a new insert of that neighbour", seed)
    w = s.writer
    s.layout({0: (0, 0), 1: (1, 1), 2: (2, 2)})

    # profile, rules in place, new rule and the neighbour that it moves
    rounds = [
        (0, [Spec(0, 100, shaped(30)), Spec(0, 130, shaped(30, 3))], Spec(0, 115, shaped(8, 5), group=130), 130),
        (1, [Spec(1, 1100, shaped(4)), Spec(1, 1117, shaped(30))], Spec(1, 1110, shaped(8, 9), group=1100), 1100),
        (2, [Spec(2, 2100, shaped(30)), Spec(2, 2130, shaped(30, 7)), Spec(2, 2160, shaped(30, 11))],
         Spec(2, 2120, shaped(8, 3), group=2100), 2100),
    ]
    for profile, present, _, _ in rounds:
        for spec in present:
            s.add(spec)
    w.sync()

    later = {}
    for profile, present, new, neighbour in rounds:
        old = s.specs[neighbour]
        again = Spec(profile, neighbour, [sized(6, 40 + profile), sized(3, 17)], group=old.group)
        later[profile] = again
        s.keys(present + [new, again])

    for profile, present, new, neighbour in rounds:
        w.comment("profile %d: rule %d moves rule %d, which is then deleted and inserted again" % (
            profile, new.number, neighbour))
        before = s.block(neighbour)
        outcomes = [s.add(new)]
        if neighbour not in outcomes[0].moved:
            raise AssertionError("rule %d does not move rule %d" % (new.number, neighbour))
        placed = s.block(new.number)
        if not overlaps(before, placed):
            raise AssertionError("rule %d is not placed over the old block of rule %d" % (new.number, neighbour))
        w.comment("rule %d from [%d, %d] to [%d, %d], rule %d at [%d, %d]" % (
            neighbour, before[0], before[1], *s.block(neighbour), new.number, *placed))
        outcomes.append(s.remove(profile, neighbour))
        outcomes.append(s.add(later[profile]))
        outcomes.append(s.add(Spec(profile, new.number, new.ranges, new.group), dev.ST_EXISTS))
        outcomes.append(s.remove(profile, neighbour + 1, dev.ST_NOT_FOUND))
        s.stream_for(outcomes)
        w.sync()
        s.sweep(present + [new, later[profile]])

    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# second insert placed where the first one took the space

def case_overlap_o2(seed=SEED_OVERLAP_O2):
    s = OverlapScenario("back-to-back inserts where the second fits only beside the first", seed)
    w = s.writer
    s.layout({0: (0, 0), 1: (1, 1), 2: (2, 2)})

    present = [Spec(0, 100, shaped(30)), Spec(0, 200, shaped(30, 3)),
               Spec(1, 1030, shaped(900)), Spec(1, 2047, shaped(54, 5)),
               Spec(2, 2100, shaped(30)), Spec(2, 2130, shaped(30, 7)), Spec(2, 2200, shaped(30, 9))]
    for spec in present:
        s.add(spec)
    w.sync()

    rounds = [
        (0, [Spec(0, 150, shaped(30, 11)), Spec(0, 151, shaped(30, 13))]),
        (1, [Spec(1, 1950, shaped(40, 3)), Spec(1, 1960, shaped(24, 7)), Spec(1, 1940, shaped(6, 9))]),
        (2, [Spec(2, 2110, shaped(8, 5), group=2130), Spec(2, 2150, shaped(20, 3))]),
    ]
    for profile, news in rounds:
        s.keys([p for p in present if p.profile == profile])
        s.keys(news, limit=None)

    for profile, news in rounds:
        w.comment("profile %d: back-to-back inserts %s" % (profile, ", ".join(str(n.number) for n in news)))
        outcomes = []
        before = None
        for spec in news:
            # a stale plan of the second insert sees the table from before the first
            stale = before
            before = clone(w.device)
            outcome = s.add(spec)
            if len(outcomes) == 1:
                previous = news[len(outcomes) - 1].number
                fresh = [s.block(previous)] + [s.block(n) for n in outcomes[-1].moved]
                wrong = stale.command(dev.insert_beats(profile, spec.number, spec.ranges + [(0, 0)], 0,
                                                       spec.group << 32, GROUP_CARE))
                if wrong.status != dev.ST_OK:
                    raise AssertionError("a stale plan refuses rule %d" % spec.number)
                wrong = (stale.rules[spec.number].base, stale.rules[spec.number].end)
                if not any(overlaps(wrong, b) for b in fresh):
                    raise AssertionError("a stale plan of rule %d would not land on a fresh block" % spec.number)
                w.comment("rule %d at [%d, %d], a stale plan gives [%d, %d]" % (
                    spec.number, *s.block(spec.number), *wrong))
            outcomes.append(outcome)
        if profile == 1:
            w.comment("the region is full, so a one-entry rule that a stale plan would place is refused")
            if w.device.free(1) != 0:
                raise AssertionError("region of profile 1 not full")
            outcomes.append(s.add(Spec(1, 1945, [(5, 5), FULL]), dev.ST_FULL))
        s.stream_for(outcomes)
        w.sync()
        s.sweep([p for p in present if p.profile == profile] + news)

    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# refusals right behind a large insert whose entries are still being written

def case_overlap_o3(seed=SEED_OVERLAP_O3):
    s = OverlapScenario("EXISTS, FULL, NOT_FOUND and stateless refusals behind a large insert", seed)
    w = s.writer
    s.layout({0: (0, 1), 1: (2, 3), 2: (4, 5)})
    s.layout({3: (6, 7)}, budget=600)

    def large(profile, number, low, high):
        while True:
            ranges = [random_range(s.rng, 3), random_range(s.rng, 3)]
            spec = Spec(profile, number, ranges)
            if low <= spec.count <= high:
                return spec

    bigs = [large(0, 1000, 300, 600), large(1, 3000, 180, 220), large(2, 5500, 300, 600),
            large(3, 7000, 300, 600)]
    # rule 900 wins over part of rule 1000 until its delete, which is queued behind the insert of 1000
    shadow = Spec(0, 900, [(low, min(high, low + 3000)) for low, high in bigs[0].ranges], group=1000)
    present = [Spec(0, 700, shaped(12)), shadow, Spec(1, 2100, shaped(900)), Spec(1, 3900, shaped(900, 3)),
               Spec(2, 5000, shaped(10)), Spec(3, 6500, shaped(20))]
    for spec in present:
        s.add(spec)
    w.sync()
    if w.device.free(1) != 248:
        raise AssertionError("profile 1 has %d entries free" % w.device.free(1))
    small = [Spec(0, 1500, shaped(9, 3)), Spec(1, 3100, shaped(10, 5)), Spec(2, 5700, shaped(7, 3)),
             Spec(3, 7100, shaped(5, 3))]
    s.keys(present, limit=30)
    s.keys([shadow], limit=None)
    s.keys(bigs, limit=30)
    s.keys(small, limit=None)

    outcomes = []
    w.comment("a delete that uncovers part of the rule in writing, EXISTS of that rule and of an older one")
    outcomes.append(s.add(bigs[0]))
    outcomes.append(s.remove(0, 900))
    outcomes.append(s.add(Spec(0, 1000, shaped(4)), dev.ST_EXISTS))
    outcomes.append(s.add(Spec(0, 700, shaped(4)), dev.ST_EXISTS))
    outcomes.append(s.add(small[0]))

    w.comment("FULL for a rule that fits the free entries left before the large insert")
    outcomes.append(s.add(bigs[1]))
    free = w.device.free(1)
    refused = Spec(1, 3001, shaped(100, 3))
    if not free < refused.count <= free + bigs[1].count:
        raise AssertionError("%d entries free after the large insert" % free)
    outcomes.append(s.add(refused, dev.ST_FULL))
    outcomes.append(s.add(small[1]))

    w.comment("NOT_FOUND of an absent rule, then a rule inserted and deleted at once")
    outcomes.append(s.add(bigs[2]))
    outcomes.append(s.remove(2, 5600, dev.ST_NOT_FOUND))
    outcomes.append(s.add(small[2]))
    outcomes.append(s.remove(2, 5700))
    outcomes.append(s.remove(2, 5700, dev.ST_NOT_FOUND))

    w.comment("BUDGET, RANGE, FORMAT and RULE")
    outcomes.append(s.add(bigs[3]))
    outcomes.append(s.add(Spec(3, 7001, shaped(900)), dev.ST_BUDGET))
    outcomes.append(s.add(Spec(3, 7002, [(9, 8), FULL]), dev.ST_RANGE))
    outcomes.append(w.cmd(dev.insert_beats(3, 7003, [(1, 2)], 0x7003)[:6]))
    s.expect(outcomes[-1].status, dev.ST_FORMAT, "six-beat insert")
    outcomes.append(s.add(Spec(3, 100, shaped(4)), dev.ST_RULE))
    outcomes.append(s.add(small[3]))

    s.stream_for(outcomes)
    w.sync()
    s.sweep(present + bigs + small)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# inserts and deletes while the completion port is held not ready

def case_overlap_cplfull(seed=SEED_OVERLAP_CPLFULL):
    s = OverlapScenario("insert, delete, insert with the completion port held not ready", seed)
    w = s.writer
    s.layout({0: (0, 3)})

    present = [Spec(0, 100, shaped(30)), Spec(0, 130, shaped(30, 3)), Spec(0, 400, shaped(60, 5)),
               Spec(0, 900, shaped(12, 7)), Spec(0, 1300, shaped(20, 9))]
    for spec in present:
        s.add(spec)
    w.sync()
    news = [Spec(0, 115, shaped(10, 11), group=130), Spec(0, 500, shaped(40, 13)), Spec(0, 901, shaped(6, 3)),
            Spec(0, 2000, shaped(120, 5)), Spec(0, 120, shaped(8, 7))]
    again = Spec(0, 400, shaped(15, 9))
    s.keys(present + news + [again], limit=None)

    w.comment("completions held while commands queue behind the fourth one in progress")
    w.hold(3000)
    outcomes = [s.add(news[0]), s.remove(0, 900), s.add(news[1]), s.remove(0, 400), s.add(news[2]),
                s.remove(0, 777, dev.ST_NOT_FOUND), s.add(again)]
    s.stream_for(outcomes)
    w.stream(3000)
    w.sync()
    s.sweep(present + news[:3] + [again])

    w.comment("two held stretches in one run of commands, the second while a long insert writes")
    w.hold(1500)
    outcomes = [s.add(news[3]), s.remove(0, 115), s.add(news[4])]
    w.stream(1500)
    w.idle(2500)
    w.hold(2500)
    outcomes += [s.remove(0, 2000), s.add(news[0]), s.remove(0, 1300),
                 s.add(news[3]), s.remove(0, 500)]
    s.stream_for(outcomes)
    w.sync()
    s.sweep(present + news + [again])
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# reset while commands are planned, written and completed but held

def case_overlap_reset(seed=SEED_OVERLAP_RESET):
    s = OverlapScenario("reset while commands are planned, written and queued, then an empty table", seed)
    w = s.writer
    regions = {0: (0, 1), 1: (2, 2)}
    s.layout(regions)

    present = [Spec(0, 100, shaped(30)), Spec(0, 600, shaped(60, 3)), Spec(0, 1500, shaped(14, 5)),
               Spec(1, 2100, shaped(20, 7))]
    flight = [Spec(0, 110, shaped(8, 9), group=100), Spec(0, 1000, shaped(500, 3)), Spec(0, 1200, shaped(300, 5)),
              Spec(0, 1800, shaped(6, 7)), Spec(1, 2200, shaped(12, 3))]
    s.keys(present + flight, limit=24)

    for turn, cycles in enumerate((1, 4)):
        w.comment("turn %d: table filled, then commands in flight" % turn)
        for spec in present:
            s.add(spec)
        w.sync()
        # the delete and the small insert complete into the held queue, the large insert writes, the next
        # one waits for the write stage, and the fifth command waits at the port
        w.hold(100000)
        s.remove(0, 1400 + turn, dev.ST_NOT_FOUND)
        s.add(flight[0])
        s.add(flight[1])
        s.add(flight[2])
        s.add(flight[3])
        w.stream(1500)
        w.reset(cycles)
        s.specs = {}

        w.comment("every port in the first cycle out of reset")
        w.cfg(prf(3, dev.PRF_BUDGET), 333 + turn)
        w.rd(dev.REG_ID)
        s.lookup(0, present[0].probes()[0])
        s.add(flight[0], dev.ST_PROFILE)
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK,
                        dev.REG_CMD_REFUSED, dev.REG_MOVES, prf(0, dev.PRF_CTRL), prf(0, dev.PRF_RANGE),
                        prf(3, dev.PRF_BUDGET)):
            w.rd(address)
        w.sync()

        w.comment("same settings again, nothing of the old table matches")
        s.layout(regions)
        s.sweep(present + flight)
        s.remove(0, 100, dev.ST_NOT_FOUND)
        s.remove(0, 1000, dev.ST_NOT_FOUND)
        w.sync()

        w.comment("new inserts are placed as in an empty table")
        outcomes = []
        for spec in flight[1:] + present[:2]:
            outcomes.append(s.add(spec))
            if outcomes[-1].moves:
                raise AssertionError("insert of rule %d moves entries" % spec.number)
        s.stream_for(outcomes)
        w.sync()
        s.sweep(present + flight)
        for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
            w.rd(address)
        w.sync()
        for number in list(w.device.rules):
            s.remove(w.device.rules[number].profile, number)
        w.sync()
        s.specs = {}
    return s


CASES = {
    "overlap_o1": case_overlap_o1,
    "overlap_o2": case_overlap_o2,
    "overlap_o3": case_overlap_o3,
    "overlap_cplfull": case_overlap_cplfull,
    "overlap_reset": case_overlap_reset,
}
