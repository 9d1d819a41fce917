#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_top_cases import HazardScenario, banks_of, bounds_of, main, rule_beats  # noqa: E402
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


def turns_case(title, seed, turn, layouts):
    s = HazardScenario(title, seed)
    w = s.writer
    s.layout(CHAIN_REGIONS)
    for profile in CHAIN_REGIONS:
        low, high = bounds_of(CHAIN_REGIONS, profile)
        pack(s, profile, low, fill_sizes(high + 1 - SITE - low), 40 * profile)
    w.sync()
    for profile in CHAIN_REGIONS:
        site = set()
        for index, layout in enumerate(layouts):
            site = turn(s, profile, site, *layout, variant=10 * index + profile)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


def case_chain_order(seed=SEED_CHAIN_ORDER):
    return turns_case("move chains on both sides of the gap and on one side, each moved block looked up "
                      "between its commit change and the next", seed, chain_turn, CHAIN_LAYOUTS)


SEED_NEIGHBOUR_MOVES = 0x5EED0602
SEED_NEIGHBOUR_INSERTS = 0x5EED0603

# site layouts from the bottom up, the commands of one turn and the blocks that each insert must move, with
# the sign of the move. A block is (label, entries, label of the rule whose number is its group) and "f" a free
# run. An insert is ("add", label, rule below, rule above, entries, group, moves), and its number lies between
# those of the two rules, which may have been deleted. Each site is built from the top down, so that every
# insert of it has a block above it.
NEIGHBOUR_MOVES = (
    ("both neighbours of B deleted, the lower first, then B and the blocks above it moved up by less than their "
     "size",
     [("Y", 10, None), ("Z", 8, None), ("A", 6, None), ("B", 20, "A"), ("C", 5, None), ("D", 12, "C"),
      ("E", 9, None), ("f", 10)],
     [("del", "A"), ("del", "C"), ("add", "N", "Z", "B", 15, None, {"B": 1, "D": 1, "E": 1})]),
    ("both neighbours of B deleted, the upper first, then B and the blocks above it moved up whole",
     [("Y", 10, None), ("Z", 8, None), ("A", 6, None), ("B", 20, "A"), ("C", 5, None), ("D", 12, "C"),
      ("E", 9, None), ("f", 20)],
     [("del", "C"), ("del", "A"), ("add", "N", "Z", "B", 30, "A", {"B": 1, "D": 1, "E": 1})]),
    ("both neighbours of B deleted, the lower first, then B and the blocks below it moved down by less than "
     "their size",
     [("f", 4), ("Y", 10, None), ("Z", 8, None), ("A", 5, None), ("B", 20, "A"), ("C", 6, None), ("D", 12, "C"),
      ("E", 9, None)],
     [("del", "A"), ("del", "C"), ("add", "N", "B", "D", 13, None, {"B": -1, "Z": -1, "Y": -1})]),
    ("both neighbours of B deleted, the upper first, then B and the blocks below it moved down whole",
     [("f", 30), ("Y", 10, None), ("Z", 8, None), ("A", 6, None), ("B", 20, "A"), ("C", 5, None), ("D", 12, "C"),
      ("E", 9, None)],
     [("del", "C"), ("del", "A"), ("add", "N", "B", "D", 35, "C", {"B": -1, "Z": -1, "Y": -1})]),
    ("both neighbours of B deleted, then a shortfall split over both sides, B moved down and the blocks above "
     "up",
     [("f", 6), ("Y", 10, None), ("Z", 8, None), ("A", 6, None), ("B", 20, "A"), ("C", 5, None), ("D", 12, "C"),
      ("E", 9, None), ("f", 4)],
     [("del", "C"), ("del", "A"), ("add", "N", "B", "D", 17, None, {"B": -1, "Z": -1, "Y": -1, "D": 1, "E": 1})]),
    ("both neighbours of B deleted and B deleted after them, then its run taken by a rule that moves the "
     "blocks above it up",
     [("Y", 10, None), ("Z", 8, None), ("A", 6, None), ("B", 20, "A"), ("C", 5, None), ("D", 12, "C"),
      ("E", 9, None), ("f", 12)],
     [("del", "A"), ("del", "C"), ("del", "B"), ("add", "N", "Z", "D", 40, "A", {"D": 1, "E": 1})]),
)

# inserts beside a rule that the command just before or just after deletes
NEIGHBOUR_INSERTS = (
    ("C deleted, then a rule between B and C that needs the entries of C and moves nothing",
     [("Z", 8, None), ("A", 6, None), ("B", 10, None), ("f", 3), ("C", 12, None), ("D", 10, "C"),
      ("E", 9, None), ("f", 6)],
     [("del", "C"), ("add", "N", "B", "C", 14, "C", {})]),
    ("C deleted, then a rule between B and C larger than the freed run, so that the blocks above move up",
     [("Z", 8, None), ("A", 6, None), ("B", 10, None), ("f", 3), ("C", 12, None), ("D", 10, "C"),
      ("E", 9, None), ("f", 6)],
     [("del", "C"), ("add", "N", "B", "C", 20, "C", {"D": 1, "E": 1})]),
    ("B deleted, then a rule between B and C that takes the entries of B and moves the blocks below down",
     [("f", 8), ("Y", 6, None), ("A", 8, None), ("B", 10, None), ("f", 2), ("C", 12, "B"), ("D", 10, None),
      ("E", 9, None)],
     [("del", "B"), ("add", "N", "B", "C", 18, "B", {"A": -1, "Y": -1})]),
    ("a rule between B and C, C deleted at once, then a rule below B whose chain carries B and the new rule up",
     [("Z", 8, None), ("A", 6, None), ("f", 2), ("B", 10, None), ("f", 14), ("C", 12, None), ("D", 10, "C"),
      ("E", 9, None), ("f", 6)],
     [("add", "N", "B", "C", 14, "C", {}), ("del", "C"),
      ("add", "M", "A", "B", 18, None, {"B": 1, "N": 1, "D": 1, "E": 1})]),
    ("a rule between B and C, C deleted at once, then the new rule deleted and a rule below B whose chain "
     "carries B and D up",
     [("Z", 8, None), ("A", 6, None), ("f", 2), ("B", 10, None), ("f", 14), ("C", 12, None), ("D", 10, "C"),
      ("E", 9, None), ("f", 6)],
     [("add", "N", "B", "C", 14, None, {}), ("del", "C"), ("del", "N"),
      ("add", "M", "A", "B", 30, None, {"B": 1, "D": 1, "E": 1})]),
    ("a rule between B and C, B deleted at once, then a rule above the new one whose chain carries it down",
     [("f", 10), ("Y", 6, None), ("A", 8, None), ("B", 10, None), ("f", 14), ("C", 12, "B"), ("D", 10, None),
      ("E", 9, None)],
     [("add", "N", "B", "C", 14, "B", {}), ("del", "B"),
      ("add", "M", "N", "C", 14, None, {"N": -1, "A": -1, "Y": -1})]),
    ("a rule between B and C, both B and C deleted at once, then rules in the runs of both",
     [("f", 10), ("Y", 6, None), ("A", 8, None), ("B", 10, None), ("f", 14), ("C", 12, "B"), ("D", 10, None),
      ("E", 9, None), ("f", 4)],
     [("add", "N", "B", "C", 14, "B", {}), ("del", "C"), ("del", "B"),
      ("add", "P", "A", "N", 20, "B", {"N": 1}),
      ("add", "Q", "N", "D", 16, "B", {"D": 1, "E": 1, "N": -1, "P": -1, "A": -1, "Y": -1})]),
)


def winner(device, profile, words):
    """Rule number and entry of the first match of a key, (None, 0) on a miss."""
    settings = device.profiles[profile]
    rule, entry = device.search(profile, settings.key(field_vector(words)))
    return (rule.number, entry) if rule else (None, 0)


def probe_between(profile, spec, before, after, wanted):
    """Probe of the rule whose first match differs between the two tables, the first that wanted accepts if any."""
    fallback = None
    for words in spec.probes():
        old = winner(before, profile, words)
        new = winner(after, profile, words)
        if old == new:
            continue
        if wanted(old, new):
            return words
        fallback = fallback or words
    if fallback is None:
        raise AssertionError("no probe of rule %d changes its first match" % spec.number)
    return fallback


def site_blocks(s, profile, layout, variant):
    """Fillers and labelled blocks of a site; returns the fillers, the blocks by label and their rule numbers."""
    w = s.writer
    _, high = w.device.profiles[profile].region
    width = sum(item[1] for item in layout)
    base = high + 1 - SITE
    fillers = pack(s, profile, base, fill_sizes(SITE - width), variant)
    base += SITE - width
    places = []
    for item in layout:
        if item[0] != "f":
            places.append((item[0], base, item[1], item[2]))
        base += item[1]
    numbers = {label: first + size // 2 for label, first, size, _ in places}
    blocks = {}
    for label, first, size, group in reversed(places):
        spec = Spec(profile, numbers[label], shaped(size, variant + len(blocks)),
                    group=numbers[group] if group else None)
        s.add(spec)
        if w.device.rules[spec.number].base != first:
            raise AssertionError("rule %d is not placed at %d" % (spec.number, first))
        blocks[label] = spec
    return fillers, blocks, numbers


def between(numbers, lower, upper, taken):
    """A free rule number between two of the site, away from both."""
    low, high = numbers[lower], numbers[upper]
    middle = (low + high) // 2
    for step in range(high - low):
        for number in (middle + step, middle - step):
            if low < number < high and number not in taken:
                return number
    raise AssertionError("no rule number between %d and %d" % (low, high))


def neighbour_turn(s, profile, site, title, layout, steps, variant):
    """Rules of the last site deleted, the new site built, and its commands back to back under lookups in every
    cycle; returns the site's rules."""
    w = s.writer
    for number in sorted(site):
        s.remove(profile, number)
    w.sync()
    fillers, blocks, numbers = site_blocks(s, profile, layout, variant)
    w.sync()

    # the commands on a copy of the model, with the table after each of them
    twin = clone(w.device)
    tables = [clone(twin)]
    plan = []
    for step in steps:
        if step[0] == "del":
            spec = blocks[step[1]]
            outcome = twin.command(dev.delete_beats(profile, spec.number))
            if outcome.status != dev.ST_OK:
                raise AssertionError("delete of rule %d is refused" % spec.number)
        else:
            _, label, lower, upper, count, group, moves = step
            number = between(numbers, lower, upper, set(numbers.values()))
            numbers[label] = number
            spec = Spec(profile, number, shaped(count, variant + 20 + len(plan)),
                        group=numbers[group] if group else None)
            blocks[label] = spec
            outcome = twin.command(rule_beats(spec))
            if outcome.status != dev.ST_OK:
                raise AssertionError("insert of rule %d is refused" % number)
            labels = {blocks[name].number: name for name in blocks}
            shifts = {labels[n]: twin.rules[n].base - outcome.moved[n][0] for n in outcome.moved}
            signs = {name: (shift > 0) - (shift < 0) for name, shift in shifts.items()}
            if signs != moves:
                raise AssertionError("rule %s moves %s, the turn needs %s" % (label, signs, moves))
        tables.append(clone(twin))
        plan.append((step, spec, outcome))

    # one key of every moved block, every deleted rule and every new rule, taken in turn in every cycle
    final = tables[-1]
    keys = []
    for index, (step, spec, outcome) in enumerate(plan):
        before = tables[index]
        if step[0] == "del":
            keys.append(probe_between(profile, spec, before, final,
                                      lambda old, new, n=spec.number: old[0] == n and new[0] is not None))
            continue
        for number in outcome.moved:
            if number not in final.rules:
                continue
            moved = next(b for b in list(blocks.values()) + fillers if b.number == number)
            keys.append(probe_between(profile, moved, tables[index], tables[index + 1],
                                      lambda old, new, n=number: old[0] == n and new[0] == n))
        if spec.number in final.rules:
            keys.append(probe_between(profile, spec, before, final,
                                      lambda old, new, n=spec.number: new[0] == n and old[0] is not None))
    if len(keys) > 15:
        raise AssertionError("%d keys cannot all be seen between two commit changes" % len(keys))

    w.comment("%d banks: %s" % (banks_of(CHAIN_REGIONS, profile), title))
    for index, (step, spec, outcome) in enumerate(plan):
        if step[0] == "del":
            rule = tables[index].rules[spec.number]
            w.comment("delete of rule %d at [%d, %d]" % (spec.number, rule.base, rule.end))
        else:
            after = tables[index + 1]
            w.comment("rule %d of %d entries at [%d, %d] moves %d entries in %d slots%s" % (
                spec.number, outcome.inserted.count, after.rules[spec.number].base, after.rules[spec.number].end,
                outcome.moves, outcome.slots, "".join(", %d by %+d" % (n, after.rules[n].base - outcome.moved[n][0])
                                                      for n in outcome.moved)))
    slots = 0
    for step, spec, outcome in plan:
        if step[0] == "del":
            s.remove(profile, spec.number)
        else:
            s.add(spec)
        slots += outcome.slots
    for index in range(16 * slots + 400 * len(plan)):
        s.lookup(profile, keys[index % len(keys)])
    w.sync()

    # every present rule of the site looked up once more on the settled table
    present = [spec for spec in list(blocks.values()) if spec.number in w.device.rules]
    for spec in present:
        for words in spec.probes(4):
            s.lookup(profile, words)
    w.sync()
    return {spec.number for spec in fillers} | {spec.number for spec in present}




def case_neighbour_moves(seed=SEED_NEIGHBOUR_MOVES):
    return turns_case("blocks moved up and down right after both of their neighbours were deleted, each moved "
                      "block looked up between its commit change and the next", seed, neighbour_turn,
                      NEIGHBOUR_MOVES)


def case_neighbour_inserts(seed=SEED_NEIGHBOUR_INSERTS):
    return turns_case("inserts beside a rule that the command before or after them deletes, with the keys of "
                      "every changed rule looked up in every cycle", seed, neighbour_turn, NEIGHBOUR_INSERTS)


CASES = {
    "hazard_chain_order": case_chain_order,
    "hazard_neighbour_moves": case_neighbour_moves,
    "hazard_neighbour_inserts": case_neighbour_inserts,
}

cases.CASES.update(CASES)

if __name__ == "__main__":
    sys.exit(main())
