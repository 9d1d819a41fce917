#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_top_cases import HazardScenario, bounds_of, main, rule_beats  # noqa: E402
from ila_slot_cases import SHAPES, fill_sizes, glance  # noqa: E402
from ila_model import cases  # noqa: E402
from ila_model import device as dev  # noqa: E402
from ila_model.casefile import clone  # noqa: E402
from ila_model.overlap_cases import FULL, Spec, shaped, sized  # noqa: E402

SEED_FULL_EDGE = 0x5EED0701
SEED_FULL_EDGE_GAPS = 0x5EED0702
SEED_FULL_SETTLE = 0x5EED0704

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


def zone_of(profile, size=ZONE):
    low, high = bounds_of(FULL_REGIONS, profile)
    return high + 1 - size, high


def absent(s, twin, profile, size=ZONE):
    first, last = zone_of(profile, size)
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


# The settle case keeps every region full between its cells. A cell frees a few entries by deleting blocks of
# its zone and fills them again, and each insert that it aims at the free count follows the command that
# changed that count, back to back.
SETTLE_ZONE = {0: 40, 1: 160, 2: 96, 3: 160}
CHANGES = ("insert", "delete", "freed", "other_region")
EDGES = ("exact", "over")
SETTLE_ROUNDS = 14
SETTLE_LEAST = 10

# every size up to 30 is a shape, and 31 is not, so no cell frees more than 30 entries, or 29 before an
# insert of one entry more
SETTLE_MOST = 30


def factored(rng, size, variant):
    """Two field ranges of size entries, split between the fields at random, so that one entry count comes
    with different string counts."""
    pairs = [(first, size // first) for first in range(1, SETTLE_MOST + 1)
             if size % first == 0 and size // first <= SETTLE_MOST]
    first, second = rng.choice(pairs)
    return [sized(first, variant), FULL if second == 1 else sized(second, variant + 1)]


def zone_blocks(s, profile, largest):
    twin = planned(s)
    first, _ = zone_of(profile, SETTLE_ZONE[profile])
    return [(n, twin.rules[n].count) for n in twin.order[profile]
            if twin.rules[n].base >= first and twin.rules[n].count <= largest]


def release(s, profile, least, most, pair=True):
    """Deletes of one or two zone blocks that free from least to most entries, two where they fit."""
    blocks = zone_blocks(s, profile, most)
    pairs = [(a, b) for a in blocks for b in blocks if a[0] < b[0] and least <= a[1] + b[1] <= most]
    singles = [(a,) for a in blocks if least <= a[1]]
    choice = pairs if pair and pairs else singles
    if not choice:
        return None
    chosen = s.rng.choice(choice)
    for number, _ in chosen:
        s.later_remove(profile, number)
    return sum(count for _, count in chosen)


def settled(s, profile, size, status):
    """An insert of size entries at a free zone number whose move chain stays short."""
    twin = planned(s)
    for _ in range(40):
        number = absent(s, twin, profile, SETTLE_ZONE[profile])
        spec = Spec(profile, number, factored(s.rng, size, number))
        outcome, _ = s.trial(spec)
        if outcome.status != status:
            raise AssertionError("insert of %d entries into profile %d gives %s, %s planned" % (
                size, profile, dev.STATUS_NAMES[outcome.status], dev.STATUS_NAMES[status]))
        if outcome.moves <= 240:
            break
    s.later_add(spec, status)
    return spec


def aim(s, profile, change, edge, free):
    """The insert at the free count or one entry above it, marked for the testbench, and for a refused one
    the insert that fills the region again."""
    s.later_settle(change, edge)
    s.tally[(change, edge)] = s.tally.get((change, edge), 0) + 1
    if edge == "exact":
        settled(s, profile, free, dev.ST_OK)
    else:
        settled(s, profile, free + 1, dev.ST_FULL)


def refill(s, profile, edge, free):
    if edge == "over":
        settled(s, profile, free, dev.ST_OK)


def pacer(s, exclude):
    """Room in a region that the cell leaves alone for an insert of as many write slots as its zone allows.

    Put right before the change, its write slots hold the change back while the expander counts the aimed
    insert, so that the aimed insert more often waits for the change than the change for it.
    """
    blocks = []
    for profile, (first, last) in FULL_REGIONS.items():
        if profile not in exclude:
            blocks += [(count / (last - first + 1), profile, number, count)
                       for number, count in zone_blocks(s, profile, SETTLE_MOST)]
    if not blocks:
        return lambda: None
    _, profile, number, count = max(blocks)
    s.later_remove(profile, number)
    return lambda: settled(s, profile, count, dev.ST_OK)


def cell(s, change, edge, profile, other, paced):
    """The commands of one cell, or False when the zone has no blocks that fit it."""
    mark = len(s.steps)
    most = SETTLE_MOST - (edge == "over")
    pace = pacer(s, (profile, other)) if paced else lambda: None
    if change == "freed":
        pace()
        freed = release(s, profile, 1, most, pair=False)
        if freed is None:
            del s.steps[mark:]
            return False
        aim(s, profile, change, edge, freed)
        refill(s, profile, edge, freed)
    elif change == "delete":
        # the first delete leaves some entries free, the second is the change that the insert meets
        blocks = zone_blocks(s, profile, most - 1)
        pairs = [(a, b) for a in blocks for b in blocks if a[0] != b[0] and a[1] + b[1] <= most]
        if not pairs:
            del s.steps[mark:]
            return False
        first, second = s.rng.choice(pairs)
        s.later_remove(profile, first[0])
        pace()
        s.later_remove(profile, second[0])
        aim(s, profile, change, edge, first[1] + second[1])
        refill(s, profile, edge, first[1] + second[1])
    elif change == "insert":
        freed = release(s, profile, 2, most)
        if freed is None:
            del s.steps[mark:]
            return False
        lead = s.rng.randint(1, freed - 1)
        pace()
        settled(s, profile, lead, dev.ST_OK)
        aim(s, profile, change, edge, freed - lead)
        refill(s, profile, edge, freed - lead)
    else:
        # an insert in each region, then one aimed at each region in turn, so that every aimed insert
        # follows a change of the other region's count
        freed = release(s, profile, 2, most)
        opposite = release(s, other, 1, SETTLE_MOST, pair=False)
        if freed is None or opposite is None:
            del s.steps[mark:]
            return False
        lead = s.rng.randint(1, freed - 1)
        pace()
        settled(s, profile, lead, dev.ST_OK)
        aim(s, other, change, "exact", opposite)
        aim(s, profile, change, edge, freed - lead)
        if edge == "exact":
            aim(s, other, change, "over", 0)
        else:
            settled(s, profile, freed - lead, dev.ST_OK)
    return True


def fill_around(s, zones):
    s.layout(FULL_REGIONS)
    for profile in FULL_REGIONS:
        low, high = bounds_of(FULL_REGIONS, profile)
        base = low
        for size in fill_sizes(high + 1 - zones[profile] - low):
            s.add(Spec(profile, base + size // 2, shaped(size, base)))
            base += size
        room = zones[profile]
        while room:
            size = min(room, s.rng.choice(ZONE_SIZES))
            s.add(Spec(profile, base + size // 2, shaped(size, base)))
            base += size
            room -= size
    s.writer.sync()


def case_full_settle(seed=SEED_FULL_SETTLE):
    s = HazardScenario("FULL decided on a free count that the command just before changed, headers back to back",
                       seed)
    w = s.writer
    rng = s.rng
    s.tally = {}
    fill_around(s, SETTLE_ZONE)

    # the cells of each round in a random order, one to three of them back to back in a run
    turn = 0
    for _ in range(SETTLE_ROUNDS):
        cells = [(change, edge) for change in CHANGES for edge in EDGES]
        rng.shuffle(cells)
        while cells:
            for change, edge in cells[:rng.randint(1, 3)]:
                cells.remove((change, edge))
                profile, other = rng.sample(sorted(FULL_REGIONS), 2)
                cell(s, change, edge, profile, other, rng.randrange(4) != 0)
            if not s.steps:
                continue
            touched = {item.profile if kind == "add" else item[0] for kind, item, _ in s.steps}
            if turn % 8 == 0:
                w.comment("turn %d" % turn)
            s.run(sweep=False)
            glance(s, [spec for spec in s.specs.values() if spec.profile in touched], 2)
            twin = s.writer.device
            for profile in FULL_REGIONS:
                if twin.free(profile) != 0:
                    raise AssertionError("profile %d left with %d free entries" % (profile, twin.free(profile)))
            turn += 1
    glance(s, list(s.specs.values()), 4)
    w.comment("aimed inserts by change and edge, %s" % ", ".join(
        "%s %s %d" % (change, edge, s.tally.get((change, edge), 0)) for change in CHANGES for edge in EDGES))
    if any(s.tally.get((change, edge), 0) < SETTLE_LEAST for change in CHANGES for edge in EDGES):
        raise AssertionError("too few aimed inserts of a kind: %s" % s.tally)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# The sweep cases offer the aimed insert a set number of cycles after the last beat of the change, at every
# gap up to past the offer of the change's completion, so that its FULL decision meets the change at every
# cycle offset. A delete is completed about 20 cycles after its last beat, and an insert of one to three
# entries that moves no block within about 200.
SWEEP_ZONE = {0: 48, 1: 48, 2: 64, 3: 64}
SWEEP_CHANGES = ("insert", "moves", "delete", "freed", "other_region", "other_delete")
SWEEP_GAPS = {"insert": 200, "moves": 200, "other_region": 200, "delete": 64, "freed": 64, "other_delete": 64}
SWEEP_LEAD = 3
# the opener of a run leaves the expander before the change, so that no intake pause holds the aimed header
SWEEP_OPEN = 64
# the held port lasts past the aimed insert's decision, whatever the gap
SWEEP_HOLD = 700
SWEEP_TRIES = 40
# the ports of each case, held or stalled from the start of every change, and its generator seed
SWEEP_PORTS = {"full_sweep": ((), 0x5EED0705), "full_sweep_held": (("hold",), 0x5EED0706),
               "full_sweep_stall": (("stall",), 0x5EED0707), "full_sweep_held_stall": (("hold", "stall"), 0x5EED0708)}


def moving(s, profile, least, most):
    """An insert of least to most entries into the region whose placement moves at least one block."""
    twin = planned(s)
    for _ in range(60):
        size = s.rng.randint(least, most)
        number = absent(s, twin, profile, SWEEP_ZONE[profile])
        spec = Spec(profile, number, factored(s.rng, size, number))
        outcome, _ = s.trial(spec)
        if outcome.status == dev.ST_OK and outcome.moved and outcome.moves <= 240:
            s.later_add(spec, dev.ST_OK)
            return size
    return None


def restore(s):
    """Inserts of zone sizes that leave every region full again, so that the zones keep small blocks."""
    twin = planned(s)
    for profile in FULL_REGIONS:
        free = twin.free(profile)
        while free:
            size = min(free, s.rng.choice(ZONE_SIZES))
            settled(s, profile, size, dev.ST_OK)
            free -= size


def sweep_cell(s, change, edge, gap, ports, profile, other):
    """The release of zone blocks, then in a run of its own the change, the aimed insert gap cycles after the
    change's last beat and the inserts that fill the regions again. False when the zone has no blocks that
    fit the cell."""
    most = SETTLE_MOST - (edge == "over")
    if change in ("insert", "moves"):
        blocks = zone_blocks(s, profile, most)
        pairs = [(a, b) for a in blocks for b in blocks if a[0] < b[0] and a[1] + b[1] <= most]
        if not pairs:
            return False
        chosen = s.rng.choice(pairs)
        for number, _ in chosen:
            s.later_remove(profile, number)
        freed = chosen[0][1] + chosen[1][1]
    elif change == "delete":
        blocks = zone_blocks(s, profile, most - 1)
        pairs = [(a, b) for a in blocks for b in blocks if a[0] != b[0] and a[1] + b[1] <= most]
        if not pairs:
            return False
        first, second = s.rng.choice(pairs)
        s.later_remove(profile, first[0])
        freed = first[1] + second[1]
    elif change == "freed":
        chosen = zone_blocks(s, profile, most)
        if not chosen:
            return False
    else:
        freed = release(s, profile, 1, most, pair=False)
        if freed is None:
            return False
        if change == "other_region":
            opposite = release(s, other, 2, SETTLE_MOST)
            if opposite is None:
                del s.steps[:]
                return False
    s.run(sweep=False)

    for port in ports:
        s.later_port(port, gap + SWEEP_HOLD)
    s.later_port("idle", SWEEP_OPEN)
    if change == "insert":
        lead = s.rng.randint(1, min(SWEEP_LEAD, freed - 1))
        settled(s, profile, lead, dev.ST_OK)
        freed -= lead
    elif change == "moves":
        largest = max(count for _, count in chosen)
        if largest + 1 > freed - 1:
            lead = None
        else:
            lead = moving(s, profile, largest + 1, freed - 1)
        if lead is None:
            # no insert between the holes moves a block, so the freed entries are filled again at once
            del s.steps[:]
            settled(s, profile, freed, dev.ST_OK)
            s.run(sweep=False)
            return False
        freed -= lead
    elif change == "delete":
        s.later_remove(profile, second[0])
    elif change == "freed":
        freed = release(s, profile, 1, most, pair=False)
    elif change == "other_region":
        settled(s, other, s.rng.randint(1, min(SWEEP_LEAD, opposite)), dev.ST_OK)
    else:
        victims = zone_blocks(s, other, SETTLE_MOST)
        s.later_remove(other, s.rng.choice(victims)[0])
    s.later_settle(change, edge, gap)
    s.tally[(change, edge)] = s.tally.get((change, edge), 0) + 1
    if edge == "exact":
        settled(s, profile, freed, dev.ST_OK)
    else:
        settled(s, profile, freed + 1, dev.ST_FULL)
    restore(s)
    s.run(sweep=False)
    for profile in FULL_REGIONS:
        if s.writer.device.free(profile):
            raise AssertionError("profile %d left with free entries" % profile)
    return True


def case_full_sweep(name, gaps=None):
    ports, seed = SWEEP_PORTS[name]
    s = HazardScenario("FULL decided at every cycle offset after a change of a free count, ports %s" % (
        " and ".join(ports) if ports else "free"), seed)
    w = s.writer
    rng = s.rng
    s.tally = {}
    fill_around(s, SWEEP_ZONE)

    cells = [(change, edge, gap) for change in SWEEP_CHANGES for edge in EDGES
             for gap in range(1, (gaps or SWEEP_GAPS[change]) + 1)]
    rng.shuffle(cells)
    for turn, (change, edge, gap) in enumerate(cells):
        if turn % 100 == 0:
            w.comment("cell %d" % turn)
        for _ in range(SWEEP_TRIES):
            profile, other = rng.sample(sorted(FULL_REGIONS), 2)
            if sweep_cell(s, change, edge, gap, ports, profile, other):
                break
        else:
            raise AssertionError("no region fits a %s %s cell at turn %d" % (change, edge, turn))
    glance(s, list(s.specs.values()), 4)
    w.comment("aimed inserts by change and edge, %s" % ", ".join(
        "%s %s %d" % (change, edge, s.tally.get((change, edge), 0)) for change in SWEEP_CHANGES for edge in EDGES))
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


CASES = {
    "full_edge": case_full_edge,
    "full_edge_gaps": lambda seed=SEED_FULL_EDGE_GAPS: case_full_edge(seed, gaps=True),
    "full_settle": case_full_settle,
}
CASES.update({name: (lambda name=name: case_full_sweep(name)) for name in SWEEP_PORTS})

cases.CASES.update(CASES)

if __name__ == "__main__":
    sys.exit(main())
