import copy
import random
import unittest

from ila_model import cases
from ila_model import device as dev
from ila_model import encodings as enc
from ila_model.casefile import CaseWriter, Tracker, clone, field_vector
from ila_model.overlap_cases import sized


def prefix_device(first=0, last=0, fields=((enc.MODE_PREFIX, 0), None, None), selects=None):
    device = dev.Device()
    selects = selects or {0: cases.encoded(0, 0), 1: 1}
    device.write(cases.prf(0, dev.PRF_RANGE), cases.range_register(list(fields)))
    for offset, value in zip(dev.PRF_KEY_SEL, cases.select_registers(selects)):
        device.write(cases.prf(0, offset), value)
    assert device.write(cases.prf(0, dev.PRF_CTRL), cases.ctrl_value(first, last)) == dev.RESP_OKAY
    return device


def insert(device, rule, low, high, tag=None, profile=0):
    tag = rule if tag is None else tag
    return device.command(dev.insert_beats(profile, rule, [(low, high), (0, 0), (0, 0)], 0xA000 + rule,
                                           tag << 16, 0xFFFF << 16))


def layout(device, profile=0):
    return [(n, device.rules[n].base, device.rules[n].count) for n in device.order[profile]]


def priority_walk(first, banks):
    """Physical indices of a region in priority order, row by row across the banks."""
    return [1024 * bank + row for row in range(1024) for bank in range(first, first + banks)]


def brute_lookup(device, profile, fields):
    settings = device.profiles[profile]
    if not settings.enabled:
        return None
    key = settings.key(fields)
    low, _ = settings.region
    table = device.table()
    for offset, index in enumerate(priority_walk(settings.first_bank, settings.banks)):
        if low + offset in table:
            number, (value, care) = table[low + offset]
            if (key ^ value) & care == 0:
                return number, index
    return None


class Placement(unittest.TestCase):
    def test_first_rule_near_its_number(self):
        device = prefix_device()
        outcome = insert(device, 10, 1, 6)
        self.assertEqual(outcome.status, dev.ST_OK)
        self.assertEqual(device.rules[10].count, 4)
        self.assertEqual(device.rules[10].base, 10 - 4 // 2)

    def test_gap_placement(self):
        device = prefix_device()
        insert(device, 10, 5, 5)
        insert(device, 20, 5, 5)
        self.assertEqual(device.rules[10].base, 10)
        self.assertEqual(device.rules[20].base, 20)
        # rule 15 of four entries fits the gap 11..19 at its own number less two
        insert(device, 15, 1, 6)
        self.assertEqual(device.rules[15].base, 13)
        # clamped to the region start and to the gap end
        insert(device, 0, 1, 6)
        self.assertEqual(device.rules[0].base, 0)
        insert(device, 1023, 1, 6)
        self.assertEqual(device.rules[1023].base, 1024 - 4)

    def test_gap_sequence(self):
        device = prefix_device()
        self.assertEqual(insert(device, 2, 0, 65535).status, dev.ST_OK)
        insert(device, 5, 7, 7)
        insert(device, 7, 7, 7)
        self.assertEqual(layout(device), [(2, 2, 1), (5, 5, 1), (7, 7, 1)])
        # four entries between 5 and 7: the upward split moves rule 7 by three at a cost of one,
        # the downward split would cost two
        outcome = insert(device, 6, 1, 6)
        self.assertEqual(layout(device), [(2, 2, 1), (5, 5, 1), (6, 6, 4), (7, 10, 1)])
        self.assertEqual(outcome.moves, 1)

    def test_chain_displacements(self):
        device = prefix_device()
        for number in (10, 20, 30, 40):
            insert(device, number, 1, 6)
        # blocks of four at 0, 4, 10 and 16 leave holes of two above rule 20 and rule 30
        for number, base in ((10, 0), (20, 4), (30, 10), (40, 16)):
            device.rules[number].base = base
        # insert 15 (4 entries) between 10 and 20: nothing is free below, so the upward split runs
        outcome = insert(device, 15, 1, 6)
        self.assertEqual(outcome.status, dev.ST_OK)
        self.assertEqual(layout(device), [(10, 0, 4), (15, 4, 4), (20, 8, 4), (30, 12, 4), (40, 16, 4)])
        # 20 moves 4 (4 writes), 30 moves 2 (2 writes), 40 stays
        self.assertEqual(outcome.moves, 6)
        self.assertEqual(set(outcome.moved), {20, 30})
        self.assertEqual(device.rules[20].rotation, 0)
        self.assertEqual(device.rules[30].rotation, 2)

    def test_cheaper_split_wins(self):
        device = prefix_device()
        for number in (10, 20, 30, 40):
            insert(device, number, 1, 6)
        for number, base in ((10, 100), (20, 104), (30, 110), (40, 116)):
            device.rules[number].base = base
        # upward costs 4 + 2, downward moves rule 10 by 4 at a cost of 4
        outcome = insert(device, 15, 1, 6)
        self.assertEqual(layout(device), [(10, 96, 4), (15, 100, 4), (20, 104, 4), (30, 110, 4), (40, 116, 4)])
        self.assertEqual(outcome.moves, 4)

    def test_chain_down_when_nothing_above(self):
        device = prefix_device()
        for number, tag in ((10, 1), (20, 2)):
            insert(device, number, 1, 6, tag)
        device.rules[10].base = 1000
        device.rules[20].base = 1020
        # gap between them is 1004..1019 (16), rule 15 of 30 entries needs 14 more,
        # 0 free above 20 (1020..1023), so rule 10 moves down by 14
        outcome = device.command(dev.insert_beats(0, 15, [(1, 65534), (0, 0), (0, 0)], 1, 3 << 16, 0xFFFF << 16))
        self.assertEqual(outcome.status, dev.ST_OK)
        self.assertEqual(layout(device), [(10, 986, 4), (15, 990, 30), (20, 1020, 4)])
        self.assertEqual(outcome.moves, 4)
        self.assertEqual(device.rules[10].rotation, 0)

    def test_rotation_keeps_rule_and_moves_entry(self):
        device = prefix_device()
        insert(device, 10, 1, 6, 1)
        insert(device, 20, 1, 65534, 2)
        device.rules[10].base = 100
        device.rules[20].base = 104
        device.rules[20].rotation = 0
        # rule 20 has 30 entries at 104..133, rule 15 needs 4 with no gap: rule 20 moves up by 4
        outcome = insert(device, 15, 1, 6, 3)
        self.assertEqual(outcome.moves, 4)
        rule = device.rules[20]
        self.assertEqual((rule.base, rule.rotation), (108, 4))
        # the entry that held value 1 (canonical 0) now sits past the old far end
        self.assertEqual(rule.first_hit([0]), 108 + 26)
        self.assertEqual(rule.first_hit([4]), 108)
        # a move down rotates the other way
        device2 = clone(device)
        for number in list(device2.rules):
            if number != 20:
                device2.command(dev.delete_beats(0, number))
        device2.rules[20].base = 994
        device2.rules[20].rotation = 0
        outcome = insert(device2, 25, 1, 6, 4)
        self.assertEqual(outcome.moves, 4)
        self.assertEqual((device2.rules[20].base, device2.rules[20].rotation), (990, 26))
        self.assertEqual(device2.rules[20].first_hit([26]), 990)

    def test_region_edges(self):
        device = prefix_device(1, 2)
        self.assertEqual(insert(device, 1023, 5, 5).status, dev.ST_RULE)
        self.assertEqual(insert(device, 3072, 5, 5).status, dev.ST_RULE)
        self.assertEqual(insert(device, 1024, 5, 5).status, dev.ST_OK)
        self.assertEqual(insert(device, 3071, 5, 5).status, dev.ST_OK)
        for rule in device.rules.values():
            self.assertTrue(1024 <= rule.base and rule.end <= 3071)


    def test_middle_results_of_a_move_chain(self):
        device = prefix_device()
        insert(device, 10, 1, 6, 1)
        insert(device, 20, 1, 65534, 2)
        device.rules[10].base = 100
        device.rules[20].base = 104
        shadowed = Tracker(device, 0, field_vector({0: 3, 1: 2}))
        other = Tracker(device, 0, field_vector({0: 3, 1: 1}))
        for tracker in (shadowed, other):
            tracker.record(0, tracker.result(device))
        self.assertEqual(dev.split_result(shadowed.steps[-1][1])[1], 104 + 1)
        # rule 15 matches the key of rule 20 and makes rule 20 move up by 4
        outcome = device.command(dev.insert_beats(0, 15, [(1, 6), (0, 0), (0, 0)], 0xF, 2 << 16, 0xFFFF << 16))
        self.assertEqual(outcome.commit_change, {20: 1})
        for tracker in (shadowed, other):
            chain = tracker.update(device, outcome)
            tracker.record(1, tracker.result(device), chain)
        action = device.rules[20].action
        self.assertEqual(shadowed.steps, [
            ((0, 0), dev.result_beat(1, 105, 0, action)),
            ((0, 1), dev.result_beat(1, 108 + (1 - 4) % 30, 0, action)),
            ((1, 0), dev.result_beat(1, 105, 0, 0xF))])
        self.assertEqual(shadowed.render(), "3 0 %032x 1.1 %032x 1 %032x" % tuple(r for _, r in shadowed.steps))
        # rule 10 wins for the other key and stays, so the insert leaves its result alone
        self.assertEqual([p for p, _ in other.steps], [(0, 0)])


def chain_states(before, outcome, after, profile, fields):
    """Lookups after each commit change of an insert, the moved blocks placed one at a time."""
    twin = clone(before)
    states = []
    for number in outcome.moved:
        twin.rules[number] = copy.copy(after.rules[number])
        states.append(twin.lookup(profile, 0, fields, count=False))
    states.append(after.lookup(profile, 0, fields, count=False))
    return states


def order_holds(sequence):
    """Whether results of (tracker, window, result) can take non-descending positions, the lowest each."""
    last = (0, 0)
    for tracker, (low, high), seen in sequence:
        start = max(last, (low, 0))
        places = [start] + [p for p, _ in tracker.steps if start < p <= (high, 0)]
        fitting = [p for p in places if [r for q, r in tracker.steps if q <= p][-1] == seen]
        if not fitting:
            return False
        last = fitting[0]
    return True


class ChainOrder(unittest.TestCase):
    def chain(self):
        device = prefix_device()
        # blocks of one entry each, packed from the first position, so an insert between the first two
        # finds no gap and no room below it
        lows = {200: 8, 204: 20, 208: 32}
        for number, low in lows.items():
            insert(device, number, low, low + 3, number)
        for base, number in enumerate(lows):
            self.assertEqual(device.rules[number].count, 1)
            device.rules[number].base = base
        fields = {n: field_vector({0: low, 1: n}) for n, low in {**lows, 202: 48}.items()}
        keys = {n: Tracker(device, 0, f) for n, f in fields.items()}
        for tracker in keys.values():
            tracker.record(0, tracker.result(device))
        before = clone(device)
        # the blocks above rule 202 move up, the farthest first
        outcome = insert(device, 202, 48, 51, 202)
        return device, before, outcome, keys, fields

    @staticmethod
    def follow(device, outcome, keys):
        for tracker in keys.values():
            chain = tracker.update(device, outcome)
            tracker.record(1, tracker.result(device), chain)

    def test_each_block_commit_is_a_position(self):
        device, before, outcome, keys, fields = self.chain()
        self.assertEqual(list(outcome.moved), [208, 204])
        self.assertEqual(outcome.commit_change, {208: 1, 204: 2})
        self.follow(device, outcome, keys)
        for number, tracker in keys.items():
            states = chain_states(before, outcome, device, 0, fields[number])
            # the step function gives the lookup after every commit change of the chain
            for change, state in enumerate(states[:-1], 1):
                self.assertEqual([r for p, r in tracker.steps if p <= (0, change)][-1], state, (number, change))
            self.assertEqual(tracker.steps[-1][1], states[-1])
        self.assertEqual([p for p, _ in keys[208].steps], [(0, 0), (0, 1)])
        self.assertEqual([p for p, _ in keys[204].steps], [(0, 0), (0, 2)])
        self.assertEqual([p for p, _ in keys[200].steps], [(0, 0)])
        # the key of the new rule misses until the rule's own commit change
        self.assertEqual([p for p, _ in keys[202].steps], [(0, 0), (1, 0)])
        self.assertEqual(keys[202].steps[0][1] >> 127, 0)
        hit, _, _, action = dev.split_result(keys[202].steps[-1][1])
        self.assertEqual((hit, action), (1, 0xA000 + 202))

    def test_swapped_commit_changes_are_refused(self):
        device, before, outcome, keys, _ = self.chain()
        self.follow(device, outcome, keys)
        far, near = keys[208], keys[204]
        old_far, new_far = far.steps[0][1], far.steps[-1][1]
        old_near, new_near = near.steps[0][1], near.steps[-1][1]
        window = (0, 1)
        self.assertTrue(order_holds([(near, window, old_near), (far, window, new_far), (near, window, new_near),
                                     (far, window, new_far)]))
        # the nearer block's move seen before the farther one's, and a move seen and then undone
        self.assertFalse(order_holds([(near, window, new_near), (far, window, old_far)]))
        self.assertFalse(order_holds([(far, window, new_far), (far, window, old_far)]))
        # each result alone fits the window, as under a check that leaves the chain unordered
        for tracker, seen in ((near, new_near), (far, old_far)):
            self.assertTrue(order_holds([(tracker, window, seen)]))


def ceil(value, divisor):
    return (value + divisor - 1) // divisor


class InterleavedOrder(unittest.TestCase):
    def test_mapping_against_priority_walk(self):
        for banks in range(1, 9):
            for first in range(0, 9 - banks):
                walk = priority_walk(first, banks)
                low = 1024 * first
                self.assertEqual(len(set(walk)), 1024 * banks)
                for offset, index in enumerate(walk):
                    self.assertEqual(dev.physical(low + offset, first, banks), index, (first, banks, offset))
                    self.assertEqual(dev.position_of(index, first, banks), low + offset, (first, banks, offset))
                for start in range(0, 1024 * banks - banks + 1, 97):
                    group = {walk[start + k] // 1024 for k in range(banks)}
                    self.assertEqual(group, set(range(first, first + banks)))

    def test_specification_examples(self):
        self.assertEqual([dev.physical(p, 0, 8) for p in range(9)], [1024 * b for b in range(8)] + [1])
        self.assertEqual([dev.physical(p, 2, 3) for p in range(2048, 2052)], [2048, 3072, 4096, 2049])
        self.assertEqual(dev.physical(5120 + 700, 5, 1), 5120 + 700)

    def test_result_entry_in_every_region_size(self):
        for banks in range(1, 9):
            first = 8 - banks if banks % 2 else 0
            device = prefix_device(first, first + banks - 1)
            low, high = device.profiles[0].region
            # a rule at each edge of the region and one in the middle, each with its own key word
            for number in (low, (low + high) // 2, high):
                self.assertEqual(insert(device, number, 1, 30, tag=number & 0xFFFF).status, dev.ST_OK)
            walk = priority_walk(first, banks)
            for number in (low, (low + high) // 2, high):
                rule = device.rules[number]
                for value in range(1, 31):
                    fields = field_vector({0: value, 1: number & 0xFFFF})
                    hit, entry, _, action = dev.split_result(device.lookup(0, 0, fields, count=False))
                    self.assertEqual((hit, action), (1, 0xA000 + number))
                    self.assertEqual(entry, brute_lookup(device, 0, fields)[1])
                    first = rule.first_position(rule.matching(device.profiles[0].key(fields)))
                    self.assertEqual(entry, walk[first - low])
            self.assertEqual(device.rules[low].base, low)
            self.assertEqual(device.rules[high].end, high)

    def test_insert_slots_and_writes(self):
        for banks in range(1, 9):
            device = prefix_device(0, banks - 1)
            for count in sorted({1, banks, banks + 1, 2 * banks, 30}):
                number = 20 * count
                outcome = device.command(dev.insert_beats(0, number, [sized(count, count), (0, 0), (0, 0)], 1))
                self.assertEqual(outcome.status, dev.ST_OK)
                self.assertEqual((outcome.writes, outcome.slots, outcome.moves), (count, ceil(count, banks), 0))
            self.assertEqual(device.command(dev.delete_beats(0, 40)).slots, 0)

    def moved_layout(self, banks, blocks, new_count, new_number=15):
        """Blocks (number, entries, base) placed by hand, then a new rule inserted between them."""
        device = prefix_device(0, banks - 1)
        for number, count, base in blocks:
            self.assertEqual(device.command(dev.insert_beats(0, number, [sized(count, number), (0, 0), (0, 0)],
                                                             number)).status, dev.ST_OK)
        for number, count, base in blocks:
            device.rules[number].base = base
        outcome = device.command(dev.insert_beats(0, new_number, [sized(new_count, 3), (0, 0), (0, 0)], 1))
        self.assertEqual(outcome.status, dev.ST_OK)
        return device, outcome

    def test_block_slots_below_and_above_its_size(self):
        # a block of 20 entries at the region start moved by 7 copies 7 entries, by 25 all 20
        for banks in range(1, 9):
            for shortfall, writes in ((7, 7), (25, 20)):
                device, outcome = self.moved_layout(banks, [(20, 20, 0)], shortfall)
                self.assertEqual(layout(device), [(15, 0, shortfall), (20, shortfall, 20)], banks)
                self.assertEqual(outcome.moves, writes)
                self.assertEqual(outcome.writes, shortfall + writes)
                self.assertEqual(outcome.slots, ceil(shortfall, banks) + ceil(writes, banks))

    def test_split_cost_counts_slots(self):
        # above the gap two blocks of one entry move by three, below it a block of eight moves by three
        blocks = [(10, 8, 96), (20, 1, 104), (21, 1, 105)]
        device, outcome = self.moved_layout(8, blocks, 3)
        self.assertEqual(outcome.moves, 3)
        self.assertEqual(layout(device)[:2], [(10, 93, 8), (15, 101, 3)])
        self.assertEqual(outcome.slots, 1 + 1)
        # in one bank the slots are the entry writes, and the upward split of two writes wins
        device, outcome = self.moved_layout(1, blocks, 3)
        self.assertEqual(outcome.moves, 2)
        self.assertEqual(layout(device), [(10, 96, 8), (15, 104, 3), (20, 107, 1), (21, 108, 1)])
        self.assertEqual(outcome.slots, 3 + 2)

    def test_split_tie_goes_up(self):
        # one slot either way in eight banks, though the upward split writes one entry and the downward three
        blocks = [(10, 8, 96), (20, 1, 104)]
        device, outcome = self.moved_layout(8, blocks, 3)
        self.assertEqual(layout(device), [(10, 96, 8), (15, 104, 3), (20, 107, 1)])
        self.assertEqual((outcome.moves, outcome.slots, outcome.writes), (1, 2, 4))
        # blocks of seven on both sides of a rule of seven cost the same in every region size
        blocks = [(10, 7, 100), (20, 7, 107)]
        for banks in range(1, 9):
            device, outcome = self.moved_layout(banks, blocks, 7)
            self.assertEqual(layout(device), [(10, 100, 7), (15, 107, 7), (20, 114, 7)])
            self.assertEqual((outcome.moves, outcome.slots), (7, 2 * ceil(7, banks)))

    def test_downward_when_strictly_cheaper(self):
        # up: rule 20 of 12 entries moves by 9 (two slots of eight); down: rule 10 of 8 moves by 9 (one slot)
        blocks = [(10, 8, 96), (20, 12, 104)]
        device, outcome = self.moved_layout(8, blocks, 9)
        self.assertEqual(layout(device), [(10, 87, 8), (15, 95, 9), (20, 104, 12)])
        self.assertEqual((outcome.moves, outcome.slots, outcome.writes), (8, 2 + 1, 17))

    def test_latency_terms(self):
        # rules present before the command, moved blocks and commit changes
        blocks = [(10, 8, 96), (20, 1, 104), (21, 1, 105)]
        device, outcome = self.moved_layout(1, blocks, 3)
        self.assertEqual((outcome.present, outcome.blocks, outcome.commit_changes), (3, 2, 3))
        outcome = device.command(dev.delete_beats(0, 20))
        self.assertEqual((outcome.present, outcome.blocks, outcome.commit_changes, outcome.slots), (4, 0, 1, 0))
        outcome = device.command(dev.delete_beats(0, 20))
        self.assertEqual((outcome.status, outcome.present, outcome.commit_changes), (dev.ST_NOT_FOUND, 3, 0))
        outcome = insert(device, 400, 4, 4)
        self.assertEqual((outcome.present, outcome.blocks, outcome.commit_changes, outcome.slots), (3, 0, 1, 1))
        outcome = device.command([dev.header_beat(9, 0, 77)])
        self.assertEqual((outcome.present, outcome.commit_changes), (4, 0))
        outcome = device.command(dev.delete_beats(1, 5))
        self.assertEqual((outcome.status, outcome.present), (dev.ST_PROFILE, 0))


# first token of the step function in each record that carries one
STEP_START = {"exp": 1, "key": 4, "fkey": 6}


def position(text):
    """Position of a case-file token, v or v.j, as in the tracker."""
    version, _, change = text.partition(".")
    return (int(version), 0) if not change else (int(version) - 1, int(change))


class RandomTable(unittest.TestCase):
    def test_lookup_matches_brute_force_and_trackers(self):
        rng = random.Random(0x7AB1E)
        device = prefix_device(0, 1, ((enc.MODE_CGFE2, 0), (enc.MODE_DIRPE2, 1), None),
                               {0: cases.encoded(0, 0), 1: cases.encoded(0, 1), 2: cases.encoded(1, 0),
                                3: cases.encoded(1, 1), 4: 2})
        keys = [field_vector({0: rng.randrange(65536), 1: rng.randrange(65536), 2: rng.randrange(4)})
                for _ in range(24)]
        trackers = [Tracker(device, 0, fields) for fields in keys]
        for tracker in trackers:
            tracker.record(0, tracker.result(device))
        for step in range(500):
            before = clone(device)
            if device.occupied < 1800 and (rng.random() < 0.7 or not device.order[0]):
                number = rng.randrange(2048)
                ranges = [cases.random_range(rng), cases.random_range(rng), (0, 0)]
                outcome = device.command(dev.insert_beats(0, number, ranges, rng.randrange(1 << 64),
                                                          rng.randrange(4) << 64, 0x3 << 64))
            else:
                number = rng.choice(device.order[0])
                outcome = device.command(dev.delete_beats(0, number))
            occupied = sorted((r.base, r.end, n) for n, r in device.rules.items())
            for (base, end, _), (next_base, _, _) in zip(occupied, occupied[1:]):
                self.assertLess(end, next_base)
            self.assertEqual([n for _, _, n in occupied], device.order[0])
            for tracker, fields in zip(trackers, keys):
                chain = tracker.update(device, outcome)
                tracker.record(step + 1, tracker.result(device), chain)
                if outcome.moved:
                    states = chain_states(before, outcome, device, 0, fields)
                    for change, state in enumerate(states[:-1], 1):
                        self.assertEqual([r for p, r in tracker.steps if p <= (step, change)][-1], state)
                expected = brute_lookup(device, 0, fields) if step % 25 == 0 else None
                result = tracker.result(device)
                full = device.lookup(0, 0, fields, count=False)
                self.assertEqual(result, full)
                if expected is not None:
                    hit, entry, _, action = dev.split_result(full)
                    self.assertEqual(hit, 1)
                    self.assertEqual(entry, expected[1])
                    self.assertEqual(action, device.rules[expected[0]].action)
                elif step % 25 == 0:
                    self.assertEqual(full >> 127, 0)


class RuleSemantics(unittest.TestCase):
    """First match by the meaning of the rules, apart from the entry patterns."""

    def test_first_match_by_ranges_and_words(self):
        rng = random.Random(0x5E3A)
        seen = set()
        for trial in range(12):
            device = dev.Device()
            fields = []
            selects = {}
            free_words = list(range(dev.KEY_WORDS))
            rng.shuffle(free_words)
            for index in range(3):
                if rng.random() < 0.75:
                    mode = rng.randrange(7)
                    fields.append((mode, rng.randrange(32)))
                    for part in range(enc.mode_words(mode)):
                        selects[free_words.pop()] = cases.encoded(index, part)
                else:
                    fields.append(None)
            exact = {}
            for _ in range(3):
                word = free_words.pop()
                exact[word] = rng.randrange(32)
                selects[word] = exact[word]
            device.write(cases.prf(1, dev.PRF_RANGE), cases.range_register(fields))
            for offset, value in zip(dev.PRF_KEY_SEL, cases.select_registers(selects)):
                device.write(cases.prf(1, offset), value)
            device.write(cases.prf(1, dev.PRF_BUDGET), 0xFFFF)
            self.assertEqual(device.write(cases.prf(1, dev.PRF_CTRL), cases.ctrl_value(2, 5)), dev.RESP_OKAY)

            rules = {}
            for _ in range(30):
                number = rng.randrange(2048, 6144)
                ranges = [cases.random_range(rng, rng.choice((0, 2, 2, 3))) for _ in range(3)]
                value = care = 0
                words = {}
                for word in exact:
                    if rng.random() < 0.5:
                        mask = rng.choice((0xFFFF, 0x0F0F, 0x8000))
                        bits = rng.randrange(1 << 16) & mask
                        words[word] = (bits, mask)
                        value |= bits << (16 * word)
                        care |= mask << (16 * word)
                outcome = device.command(dev.insert_beats(1, number, ranges, number, value, care))
                if outcome.status == dev.ST_OK:
                    rules[number] = (ranges, words)

            for _ in range(150):
                vector = [rng.randrange(1 << 16) for _ in range(dev.FV_WORDS)]
                if rules and rng.random() < 0.7:
                    number = rng.choice(list(rules))
                    ranges, words = rules[number]
                    for index, field in enumerate(fields):
                        if field:
                            vector[field[1]] = rng.choice(ranges[index])
                    for word, (bits, mask) in words.items():
                        vector[exact[word]] = (vector[exact[word]] & ~mask) | bits
                wanted = None
                for number in sorted(rules):
                    ranges, words = rules[number]
                    inside = all(ranges[i][0] <= vector[f[1]] <= ranges[i][1]
                                 for i, f in enumerate(fields) if f)
                    equal = all(vector[exact[word]] & mask == bits for word, (bits, mask) in words.items())
                    if inside and equal:
                        wanted = number
                        break
                hit, entry, _, action = dev.split_result(device.lookup(1, 0, vector, count=False))
                seen.add(hit)
                if wanted is None:
                    self.assertEqual(hit, 0, trial)
                else:
                    self.assertEqual((hit, action), (1, wanted), trial)
                    rule = device.rules[wanted]
                    self.assertTrue(rule.base <= dev.position_of(entry, 2, 4) <= rule.end)
        self.assertEqual(seen, {0, 1})


class Commands(unittest.TestCase):
    def test_status_precedence(self):
        device = prefix_device(0, 0, ((enc.MODE_PREFIX, 0), (enc.MODE_PREFIX, 1), None),
                               {0: cases.encoded(0, 0), 1: cases.encoded(1, 0)})
        device.write(cases.prf(0, dev.PRF_BUDGET), 30)

        def status(beats):
            return device.command(beats).status

        wide = (1, 65534)
        self.assertEqual(status(dev.insert_beats(0, 1, [wide, (0, 65535)], 1)), dev.ST_OK)
        self.assertEqual(status([dev.header_beat(5, 1, 5000)]), dev.ST_FORMAT)
        self.assertEqual(status(dev.insert_beats(1, 5000, [(2, 1)], 1)), dev.ST_PROFILE)
        self.assertEqual(status(dev.insert_beats(0, 5000, [(2, 1)], 1)), dev.ST_RULE)
        self.assertEqual(status(dev.insert_beats(0, 1, [(2, 1), wide], 1)), dev.ST_RANGE)
        self.assertEqual(status(dev.insert_beats(0, 1, [wide, (1, 6)], 1)), dev.ST_BUDGET)
        self.assertEqual(status(dev.insert_beats(0, 1, [(3, 3), (1, 6)], 1)), dev.ST_EXISTS)
        self.assertEqual(status(dev.delete_beats(0, 2)), dev.ST_NOT_FOUND)
        self.assertEqual(device.write(cases.prf(0, dev.PRF_BUDGET), 0xFFFF), dev.RESP_SLVERR)
        device.write(cases.prf(1, dev.PRF_RANGE), device.profiles[0].registers[dev.PRF_RANGE])
        device.write(cases.prf(1, dev.PRF_KEY_SEL[0]), device.profiles[0].registers[dev.PRF_KEY_SEL[0]])
        self.assertEqual(device.write(cases.prf(1, dev.PRF_CTRL), cases.ctrl_value(1, 1)), dev.RESP_OKAY)
        self.assertEqual(status(dev.insert_beats(1, 1025, [wide, wide], 1)), dev.ST_OK)
        self.assertEqual(status(dev.insert_beats(1, 1026, [(1, 6), (1, 6)], 1)), dev.ST_OK)
        self.assertEqual(status(dev.insert_beats(1, 1025, [wide, (1, 6)], 1)), dev.ST_EXISTS)
        self.assertEqual(status(dev.insert_beats(1, 1027, [wide, (1, 6)], 1)), dev.ST_FULL)
        self.assertEqual(status(dev.insert_beats(1, 1027, [(1, 6), (1, 6)], 1)), dev.ST_OK)
        self.assertEqual(status(dev.insert_beats(1, 1028, [(2, 1), wide], 1)[:6]), dev.ST_FORMAT)

    def test_completion_fields(self):
        device = prefix_device(0, 0, ((enc.MODE_PREFIX, 0), None, (enc.MODE_CGFE2, 1)),
                               {0: cases.encoded(0, 0), 1: cases.encoded(2, 0), 2: cases.encoded(2, 1)})
        outcome = device.command(dev.insert_beats(0, 9, [(1, 6), (7, 3), (2, 9)], 5))
        self.assertEqual(outcome.beat, dev.completion_beat(1, dev.ST_OK, 0, 9, 4 * len(enc.cgfe(2, 9, 16, 2)),
                                                           0, (4, 1, len(enc.cgfe(2, 9, 16, 2)))))
        outcome = device.command(dev.delete_beats(0, 9))
        self.assertEqual(outcome.beat, dev.completion_beat(2, dev.ST_OK, 0, 9, 4 * len(enc.cgfe(2, 9, 16, 2))))
        outcome = device.command([dev.header_beat(9, 2, 77)])
        self.assertEqual(outcome.beat, dev.completion_beat(9, dev.ST_FORMAT, 2, 77))

    def test_cross_product_order_and_overlay(self):
        device = prefix_device(0, 0, ((enc.MODE_PREFIX, 0), (enc.MODE_DIRPE2, 1), None),
                               {3: cases.encoded(0, 0), 0: cases.encoded(1, 1), 7: cases.encoded(1, 0),
                                9: cases.encoded(1, 0), 5: 4})
        value = 0xFFFF << (16 * 5) | 0x1234 << (16 * 3) | 0x5555 << (16 * 11)
        care = 0xFFFF << (16 * 5) | 0xFFFF << (16 * 3)
        device.command(dev.insert_beats(0, 1, [(1, 6), (2, 9), (0, 0)], 5, value, care))
        rule = device.rules[1]
        first = enc.dirpe(1, 6, 16, 1)
        second = enc.dirpe(2, 9, 16, 2)
        self.assertEqual(rule.count, len(first) * len(second))
        for index, (entry_value, entry_care) in enumerate(rule.entries):
            a = first[index // len(second)]
            b = second[index % len(second)]
            av, ac = enc.pattern(a, 1)
            bv, bc = enc.pattern(b, 2)
            word = lambda x, k: (x >> (16 * k)) & 0xFFFF
            self.assertEqual((word(entry_value, 3), word(entry_care, 3)), (av, ac))
            self.assertEqual((word(entry_value, 7), word(entry_care, 7)), (bv & 0xFFFF, bc & 0xFFFF))
            self.assertEqual((word(entry_value, 9), word(entry_care, 9)), (bv & 0xFFFF, bc & 0xFFFF))
            self.assertEqual((word(entry_value, 0), word(entry_care, 0)), (bv >> 16, bc >> 16))
            self.assertEqual((word(entry_value, 5), word(entry_care, 5)), (0xFFFF, 0xFFFF))
            self.assertEqual((word(entry_value, 11), word(entry_care, 11)), (0x5555, 0))


class Registers(unittest.TestCase):
    def test_reset_values(self):
        device = dev.Device()
        expected = {0x000: 0x494C4131, 0x004: 0x21040008, 0x008: 0, 0x00C: 0, 0x010: 0x070F1C1E,
                    0x014: 0x00070F1C, 0x020: 0, 0x024: 0, 0x028: 0, 0x02C: 0, 0x030: 0}
        for address, value in expected.items():
            self.assertEqual(device.read(address), (value, dev.RESP_OKAY))
        for profile in range(4):
            self.assertEqual(device.read(cases.prf(profile, dev.PRF_BUDGET))[0], 900)
            self.assertEqual(device.read(cases.prf(profile, dev.PRF_KEY_SEL[3]))[0], 0x3FFFFFFF)

    def test_refusals(self):
        device = dev.Device()
        self.assertEqual(device.read(0x10C), (0, dev.RESP_SLVERR))
        self.assertEqual(device.read(dev.REG_ERROR)[0], dev.ERROR_ADDRESS)
        self.assertEqual(device.write(dev.REG_ERROR, 2), dev.RESP_OKAY)
        self.assertEqual(device.write(dev.REG_ID, 0), dev.RESP_SLVERR)
        self.assertEqual(device.read(dev.REG_ERROR)[0], dev.ERROR_ADDRESS)
        device.write(dev.REG_ERROR, 2)
        device.write(cases.prf(0, dev.PRF_RANGE), cases.range_register([(enc.MODE_CGFE4, 0), None, None]))
        device.write(cases.prf(0, dev.PRF_KEY_SEL[0]), cases.select_registers({0: 32, 1: 33, 2: 34})[0])
        self.assertEqual(device.write(cases.prf(0, dev.PRF_CTRL), 1), dev.RESP_SLVERR)
        device.write(cases.prf(0, dev.PRF_KEY_SEL[3]), cases.select_registers({19: 35})[3])
        self.assertEqual(device.write(cases.prf(0, dev.PRF_CTRL), 1 | 3 << 8), dev.RESP_OKAY)
        self.assertEqual(device.write(cases.prf(1, dev.PRF_CTRL), 1 | 3 << 4 | 4 << 8), dev.RESP_SLVERR)
        self.assertEqual(device.write(cases.prf(1, dev.PRF_CTRL), 1 | 4 << 4 | 4 << 8), dev.RESP_OKAY)
        self.assertEqual(device.write(cases.prf(2, dev.PRF_CTRL), 1 | 6 << 4 | 5 << 8), dev.RESP_SLVERR)
        self.assertEqual(device.read(dev.REG_ERROR)[0], dev.ERROR_PROFILE)
        device.command(dev.insert_beats(0, 5, [(1, 2)], 1))
        self.assertEqual(device.write(cases.prf(0, dev.PRF_BUDGET), 5, 0), dev.RESP_SLVERR)
        self.assertEqual(device.write(cases.prf(0, dev.PRF_BUDGET), 5, 0, in_progress=(0,)), dev.RESP_SLVERR)
        self.assertEqual(device.read(cases.prf(0, dev.PRF_BUDGET))[0], 900)
        device.command(dev.delete_beats(0, 5))
        self.assertEqual(device.write(cases.prf(0, dev.PRF_BUDGET), 0x12345678, 0x3), dev.RESP_OKAY)
        self.assertEqual(device.read(cases.prf(0, dev.PRF_BUDGET))[0], 0x5678)


class Generators(unittest.TestCase):
    def test_every_case_generates(self):
        for name, function in sorted(cases.CASES.items()):
            if name == "churn":
                continue
            scenario = function()
            text = scenario.writer.text()
            self.assertTrue(text.endswith("end\n"), name)
            self.assertNotIn("\nend\n", text[:-4], name)

    def test_churn_counts(self):
        scenario = cases.case_churn()
        lines, worse = cases.churn_report(scenario)
        self.assertEqual(worse, 0)
        self.assertGreater(len(scenario.churn["fill"]) + len(scenario.churn["run"]), 100)
        self.assertGreaterEqual(scenario.writer.device.occupied, 6144 - 900)
        self.assertTrue(any(line.startswith("churn inserts") for line in lines))

    def test_cases_expect_hits_and_misses(self):
        # the churn workload's catch-all rules leave its lookups no miss
        for name, function in sorted(cases.CASES.items()):
            if name.startswith("churn") or name == "status":
                continue
            hits = set()
            for line in function().writer.text().splitlines():
                fields = line.split()
                if fields and fields[0] in STEP_START:
                    first = STEP_START[fields[0]]
                    for index in range(int(fields[first])):
                        hits.add(int(fields[first + 2 + 2 * index], 16) >> 127)
            self.assertEqual(hits, {0, 1}, name)

    def test_step_functions_ascend(self):
        for name in ("back2back", "delete_chain", "r5_write", "write_offset", "stress"):
            text = cases.CASES[name]().writer.text()
            for line in text.splitlines():
                fields = line.split()
                if fields and fields[0] in STEP_START:
                    first = STEP_START[fields[0]]
                    count = int(fields[first])
                    versions = [position(fields[first + 1 + 2 * i]) for i in range(count)]
                    events = fields[first + 1 + 2 * count:]
                    if fields[0] != "fkey":
                        self.assertEqual(events, [])
                    self.assertTrue(all(e[0] in "imd" and e[1:].isdigit() for e in events), line[-60:])
                    self.assertEqual(versions[0], (0, 0))
                    self.assertEqual(versions, sorted(set(versions)), (name, line[:60]))

    def test_stress_keys_follow_their_commands(self):
        text = cases.CASES["stress"]().writer.text()
        kinds = {"i": 0, "m": 0, "d": 0}
        for line in text.splitlines():
            fields = line.split()
            if fields and fields[0] == "fkey":
                command, first, last = (int(f) for f in fields[1:4])
                self.assertLess(first, command)
                self.assertLessEqual(command, last)
                count = int(fields[6])
                for event in fields[7 + 2 * count:]:
                    kinds[event[0]] += 1
                    self.assertTrue(first < int(event[1:]) <= last, line[-60:])
        # every kind of change reaches the rule that some key finds
        self.assertTrue(all(count > 100 for count in kinds.values()), kinds)

    def test_tracker_skips_idle_moves(self):
        device = prefix_device()
        insert(device, 10, 1, 6, 1)
        insert(device, 20, 1, 65534, 2)
        device.rules[10].base = 100
        device.rules[20].base = 104
        tracker = Tracker(device, 0, field_vector({0: 3, 1: 1}))
        tracker.record(0, tracker.result(device))
        outcome = device.command(dev.insert_beats(0, 15, [(1, 6), (0, 0), (0, 0)], 0xF, 2 << 16, 0xFFFF << 16))
        chain = tracker.update(device, outcome)
        tracker.record(1, tracker.result(device), chain)
        self.assertEqual([v for v, _ in tracker.steps], [(0, 0)])


if __name__ == "__main__":
    unittest.main()
