#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_top_cases import HazardScenario, banks_of, bounds_of, main  # noqa: E402
from ila_slot_cases import fill_sizes  # noqa: E402
from ila_model import cases  # noqa: E402
from ila_model import device as dev  # noqa: E402
from ila_model.casefile import clone, field_vector  # noqa: E402
from ila_model.overlap_cases import Spec, shaped  # noqa: E402

SEED_CHAIN_ORDER = 0x5EED0601

CHAIN_REGIONS = {0: (0, 0), 1: (1, 2), 2: (3, 7)}

# positions at the top of each region that the chains are built in, the rest of the region is packed
SITE = 400

# site layouts from the bottom up, with the shortfall of the new rule and the blocks it moves down and up
# (a number is a block of that many entries, "f" free positions and "g" the gap of the new rule). Where
# both sides are planned, each side has fewer free positions than the shortfall, so the downward split
# is not considered.
CHAIN_LAYOUTS = (
    ("three blocks on each side, moved whole, by exactly their size and by less",
     [("f", 8), 5, 6, 7, ("g", 10), 6, 4, 7, ("f", 6)], 14, 3, 3),
    ("four blocks on each side with free runs between them, so the moves shorten away from the gap",
     [("f", 3), 9, ("f", 2), 14, ("f", 1), 4, 20, ("g", 6), 18, 3, ("f", 2), 11, ("f", 1), 25, ("f", 4)], 12, 4, 4),
    ("six blocks on each side, most moved by less than their size",
     [("f", 10), 30, 12, 40, 8, 25, 16, ("g", 4), 22, 35, 9, 28, 14, 50, ("f", 8)], 16, 6, 6),
    ("one block above the gap and five below",
     [("f", 9), 7, 10, 4, 12, 6, ("g", 5), 20, ("f", 3)], 12, 5, 1),
    ("five blocks above the gap and one below",
     [("f", 4), 25, ("g", 3), 5, 9, 3, 14, 6, ("f", 9)], 13, 1, 5),
    ("eight blocks above the gap and none below",
     [6, ("g", 3), 10, 4, 15, 7, 30, 5, 12, 9, ("f", 6)], 6, 0, 8),
    ("eight blocks below the gap and none above",
     [("f", 7), 11, 6, 20, 3, 9, 16, 5, 13, ("g", 2), 8], 7, 8, 0),
)


def pack(s, profile, start, sizes, variant=0):
    """Rules of the given sizes from position start on, each right after the one before."""
    specs = []
    base = start
    for index, size in enumerate(sizes):
        spec = Spec(profile, base + size // 2, shaped(size, variant + index))
        s.add(spec)
        if s.writer.device.rules[spec.number].base != base:
            raise AssertionError("rule %d is not placed at %d" % (spec.number, base))
        specs.append(spec)
        base += size
    return specs


def build_site(s, profile, items, shortfall, variant):
    """The site's blocks in place and the new rule, which is not inserted yet."""
    _, high = s.writer.device.profiles[profile].region
    width = sum(item[1] if isinstance(item, tuple) else item for item in items)
    base = high + 1 - SITE
    specs = pack(s, profile, base, fill_sizes(SITE - width), variant)
    base += SITE - width
    gap = None
    for item in items:
        if isinstance(item, tuple):
            if item[0] == "g":
                gap = (base, item[1])
            base += item[1]
        else:
            specs += pack(s, profile, base, [item], variant + len(specs))
            base += item
    first, size = gap
    count = size + shortfall
    new = Spec(profile, first + size // 2, shaped(count, variant + 7))
    return specs, new


def changed_probe(profile, spec, before, after):
    """Words of a probe of the rule whose result differs between the two tables, hit in both when possible."""
    fallback = None
    for words in spec.probes():
        fields = field_vector(words)
        old = dev.split_result(before.lookup(profile, 0, fields, count=False))
        new = dev.split_result(after.lookup(profile, 0, fields, count=False))
        if old[:2] == new[:2]:
            continue
        if old[0] and new[0]:
            return words
        fallback = fallback or words
    if fallback is None:
        raise AssertionError("no probe of rule %d changes its result" % spec.number)
    return fallback


def chain_turn(s, profile, site, title, items, shortfall, downs, ups, variant):
    """Rules of the last site deleted, the new site built, and its insert under lookups; returns the site's rules."""
    w = s.writer
    for number in sorted(site):
        s.remove(profile, number)
    w.sync()
    specs, new = build_site(s, profile, items, shortfall, variant)
    w.sync()

    outcome, twin = s.trial(new)
    if outcome.status != dev.ST_OK:
        raise AssertionError("rule %d is refused" % new.number)
    shifts = {n: twin.rules[n].base - outcome.moved[n][0] for n in outcome.moved}
    above = [n for n in outcome.moved if shifts[n] > 0]
    below = [n for n in outcome.moved if shifts[n] < 0]
    if len(above) != ups or len(below) != downs or list(outcome.moved) != above + below:
        raise AssertionError("rule %d moves %d blocks up and %d down, %d and %d planned" % (
            new.number, len(above), len(below), ups, downs))

    # one key per moved block in commit order and one for the new rule, taken in turn in every cycle
    before = clone(w.device)
    present = {spec.number: spec for spec in specs}
    keys = [changed_probe(profile, present[n], before, twin) for n in outcome.moved]
    keys.append(changed_probe(profile, new, before, twin))
    if len(keys) > 15:
        raise AssertionError("%d keys cannot all be seen between two commit changes" % len(keys))

    w.comment("%d banks: %s" % (banks_of(CHAIN_REGIONS, profile), title))
    w.comment("rule %d of %d entries moves %d entries in %d slots: %s" % (
        new.number, outcome.inserted.count, outcome.moves, outcome.slots,
        ", ".join("%d of %d by %+d" % (n, twin.rules[n].count, shifts[n]) for n in outcome.moved)))
    s.add(new)
    # the command's own beats, counting pass and slots, with room to spare
    for index in range(16 * outcome.slots + 320):
        s.lookup(profile, keys[index % len(keys)])
    w.sync()
    return {spec.number for spec in specs} | {new.number}


def case_chain_order(seed=SEED_CHAIN_ORDER):
    s = HazardScenario("move chains on both sides of the gap and on one side, each moved block looked up "
                       "between its commit change and the next", seed)
    w = s.writer
    s.layout(CHAIN_REGIONS)
    for profile in CHAIN_REGIONS:
        low, high = bounds_of(CHAIN_REGIONS, profile)
        pack(s, profile, low, fill_sizes(high + 1 - SITE - low), 40 * profile)
    w.sync()
    for profile in CHAIN_REGIONS:
        site = set()
        for turn, layout in enumerate(CHAIN_LAYOUTS):
            site = chain_turn(s, profile, site, *layout, variant=10 * turn + profile)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


CASES = {
    "hazard_chain_order": case_chain_order,
}

cases.CASES.update(CASES)

if __name__ == "__main__":
    sys.exit(main())
