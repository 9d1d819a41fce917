#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_top_cases import HazardScenario, bounds_of, main, rule_beats  # noqa: E402
from ila_slot_cases import SHAPES, fill_sizes, glance  # noqa: E402
from ila_model import cases  # noqa: E402
from ila_model import device as dev  # noqa: E402
from ila_model.casefile import clone  # noqa: E402
from ila_model.overlap_cases import Spec, shaped  # noqa: E402

SEED_FULL_EDGE = 0x5EED0701
SEED_FULL_EDGE_GAPS = 0x5EED0702

FULL_REGIONS = {0: (0, 0), 1: (1, 1), 2: (2, 3), 3: (4, 7)}

# positions at the top of each region held by small blocks, below them large fillers that no command touches
ZONE = 160
ZONE_SIZES = (2, 3, 4, 5, 6, 8, 10, 12)
START_FREE = {0: 0, 1: 9, 2: 0, 3: 17}

# the commands before the insert whose FULL decision is aimed at, and the offsets of that insert's size from
# the free entries it sees (one spare, exact, one short)
LEAD_KINDS = ("delete", "deletes", "insert", "moves", "refused")
OFFSETS = (-1, 0, 1)

# a victim of at most this size keeps every free count below 30, so that one entry more is still a shape
VICTIM_MAX = 14

# idle cycles drawn after the beats of each command in the gap case, and the few long ones that let the
# command before complete
GAPS = range(7)
LONG_GAPS = (24, 48, 96)
BEATS = {"add": 7, "remove": 1}


def planned(s):
    """Copy of the model as it stands after the planned steps."""
    twin = clone(s.writer.device)
    for kind, item, _ in s.steps:
        if kind == "add":
            twin.command(rule_beats(item))
        elif kind == "remove":
            twin.command(dev.delete_beats(*item))
    return twin


def zone_of(profile):
    low, high = bounds_of(FULL_REGIONS, profile)
    return high + 1 - ZONE, high


def absent(s, twin, profile):
    first, last = zone_of(profile)
    named = {item.number for kind, item, _ in s.steps if kind == "add"}
    while True:
        number = s.rng.randint(first + 8, last)
        if number not in twin.rules and number not in named:
            return number


def victims(s, twin, profile):
    first, _ = zone_of(profile)
    return [n for n in twin.order[profile] if twin.rules[n].base >= first and twin.rules[n].count <= VICTIM_MAX]


def shape_near(size, fits):
    """The shape nearest to size on the same side of the free count."""
    step = -1 if fits else 1
    while size not in SHAPES:
        size += step
    return size


def insert_after(s, profile, size, status, moves=False):
    """An insert of the size at a zone number, one that moves blocks when asked and the model allows."""
    twin = planned(s)
    spec = None
    for _ in range(40 if moves and status == dev.ST_OK else 1):
        number = absent(s, twin, profile)
        spec = Spec(profile, number, shaped(size, number))
        outcome, _ = s.trial(spec)
        if outcome.status != status:
            raise AssertionError("insert of %d entries into profile %d gives %s, %s planned" % (
                size, profile, dev.STATUS_NAMES[outcome.status], dev.STATUS_NAMES[status]))
        if outcome.moves > 240:
            continue
        if outcome.moved or not moves:
            break
    s.later_add(spec, status)
    return spec, outcome


def prepare(s, profile, need):
    """Deletes of small blocks until the profile has need free entries, at most two."""
    for _ in range(2):
        twin = planned(s)
        small = victims(s, twin, profile)
        if twin.free(profile) >= need or not small:
            return
        s.later_remove(profile, s.rng.choice(small))


def lead(s, kind, profile):
    twin = planned(s)
    free = twin.free(profile)
    small = victims(s, twin, profile)
    if kind in ("insert", "moves") and free == 0 or kind in ("delete", "deletes") and free >= 30 - VICTIM_MAX:
        kind = "delete" if free == 0 else "insert"
    pairs = [(a, b) for a in small for b in small if a < b and free + twin.rules[a].count + twin.rules[b].count < 30]
    if kind == "deletes" and not pairs:
        kind = "delete"
    if kind.startswith("delete") and not small:
        kind = "refused"
    if kind == "delete":
        s.later_remove(profile, s.rng.choice(small))
    elif kind == "deletes":
        for number in s.rng.choice(pairs):
            s.later_remove(profile, number)
    elif kind == "insert":
        insert_after(s, profile, shape_near(s.rng.randint(1, free), True), dev.ST_OK)
    elif kind == "moves":
        # the moves take the last free entries, or all but a few of them
        left = s.rng.choice((0, 0, 1, 2))
        _, outcome = insert_after(s, profile, shape_near(max(1, free - left), True), dev.ST_OK, moves=True)
        if not outcome.moved:
            kind = "insert"
    else:
        insert_after(s, profile, shape_near(free + 1, False), dev.ST_FULL)
    return kind


def aimed(s, profile, offset, moves):
    """An insert of the free count plus offset, then one that fits or misses by one what is left."""
    for _ in range(2):
        free = planned(s).free(profile)
        size = max(1, free + offset)
        fits = size <= free
        size = shape_near(size, fits)
        _, outcome = insert_after(s, profile, size, dev.ST_OK if fits else dev.ST_FULL, moves)
        s.tally[size - free] = s.tally.get(size - free, 0) + 1
        if outcome.moved:
            s.tally["moved"] = s.tally.get("moved", 0) + 1
        offset = 1 if free == size or s.rng.randrange(2) else 0


def spaced(s, gaps, turn):
    """Idle records after the beats of each command, or none when the headers run back to back."""
    if not gaps:
        return
    steps, s.steps = s.steps, []
    for index, step in enumerate(steps):
        s.steps.append(step)
        if index + 1 < len(steps):
            gap = s.rng.choice(LONG_GAPS) if turn % 6 == 5 and index == 0 else s.rng.choice(GAPS)
            s.later_port("idle", BEATS[step[0]] + gap)


def case_full_edge(seed=SEED_FULL_EDGE, gaps=False):
    s = HazardScenario("FULL decided right after the free count of its region or of another region changes", seed)
    w = s.writer
    rng = s.rng
    s.tally = {}
    s.layout(FULL_REGIONS)
    for profile in FULL_REGIONS:
        low, high = bounds_of(FULL_REGIONS, profile)
        base = low
        for size in fill_sizes(high + 1 - ZONE - low):
            s.add(Spec(profile, base + size // 2, shaped(size, base)))
            base += size
        room = ZONE - START_FREE[profile]
        while room:
            size = min(room, rng.choice(ZONE_SIZES))
            s.add(Spec(profile, base + size // 2, shaped(size, base)))
            base += size
            room -= size
        if w.device.free(profile) != START_FREE[profile]:
            raise AssertionError("profile %d starts with %d free entries" % (profile, w.device.free(profile)))
    w.sync()

    turn = 0
    for kind in LEAD_KINDS:
        for offset in OFFSETS:
            for switch in (False, True):
                for moves in (False, True):
                    first = rng.randrange(4)
                    second = (first + rng.randrange(1, 4)) % 4 if switch else first
                    prepare(s, second, 2 if offset < 0 else 1)
                    if kind in ("insert", "moves"):
                        prepare(s, first, 4)
                    done = lead(s, kind, first)
                    s.tally[done] = s.tally.get(done, 0) + 1
                    aimed(s, second, offset, moves)
                    if turn % 4 == 0:
                        w.comment("turn %d: %s in profile %d, then an insert of its free count %+d in profile %d" % (
                            turn, done, first, offset, second))
                    spaced(s, gaps, turn)
                    s.run(sweep=False)
                    glance(s, [spec for spec in s.specs.values() if spec.profile in (first, second)], 2)
                    turn += 1
    glance(s, list(s.specs.values()), 4)
    w.comment("aimed inserts by size less free entries, %s" % ", ".join(
        "%+d: %d" % (key, s.tally[key]) for key in sorted(k for k in s.tally if isinstance(k, int))))
    w.comment("lead commands %s, aimed inserts with moves %d" % (", ".join(
        "%s %d" % (kind, s.tally.get(kind, 0)) for kind in LEAD_KINDS), s.tally.get("moved", 0)))
    if any(s.tally.get(key, 0) < 10 for key in (-1, 0, 1, "moves", "moved")):
        raise AssertionError("too few aimed inserts of a kind: %s" % s.tally)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


CASES = {
    "full_edge": case_full_edge,
    "full_edge_gaps": lambda seed=SEED_FULL_EDGE_GAPS: case_full_edge(seed, gaps=True),
}

cases.CASES.update(CASES)

if __name__ == "__main__":
    sys.exit(main())
