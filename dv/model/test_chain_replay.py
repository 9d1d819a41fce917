import random
import unittest

from ila_model import cases
from ila_model import device as dev
from ila_model.casefile import Tracker, field_vector
from test_device import prefix_device

ROWS = 1024


def ceil(value, divisor):
    return -(-value // divisor)


class Replay:
    """One region worked out entry by entry from the interface specification, apart from the model's placement.

    Splits, displacements, the order of the moves and the copies of a partly moved block follow the text of
    Insert placement. Lookups take the lowest valid matching position and report it as a physical index.
    """

    def __init__(self, first, banks, keys):
        self.first = first
        self.banks = banks
        self.low = ROWS * first
        self.high = ROWS * (first + banks) - 1
        self.keys = keys
        self.valid = {}
        self.blocks = {}
        # valid positions that each key matches
        self.matching = [set() for _ in keys]

    def physical(self, position):
        offset = position - self.low
        return ROWS * (self.first + offset % self.banks) + offset // self.banks

    def put(self, position, entry):
        _, value, care, _ = entry
        self.valid[position] = entry
        for matching, key in zip(self.matching, self.keys):
            if (key ^ value) & care == 0:
                matching.add(position)

    def drop(self, position):
        del self.valid[position]
        for matching in self.matching:
            matching.discard(position)

    def results(self):
        out = []
        for matching in self.matching:
            if not matching:
                out.append(dev.result_beat(0, 0, 0, 0))
                continue
            best = min(matching)
            out.append(dev.result_beat(1, self.physical(best), 0, self.valid[best][3]))
        return out

    def plan(self, number, count):
        """First position of a new rule and its moves (number, displacement, direction) in their order."""
        order = sorted(self.blocks)
        below = [n for n in order if n < number]
        above = [n for n in order if n > number]
        gap_first = sum(self.blocks[below[-1]]) if below else self.low
        gap_last = self.blocks[above[0]][0] - 1 if above else self.high
        gap = gap_last - gap_first + 1
        if gap >= count:
            return min(max(number - count // 2, gap_first), gap_last - count + 1), []
        shortfall = count - gap
        free_up = (self.high - gap_last) - sum(self.blocks[n][1] for n in above)
        free_down = (gap_first - self.low) - sum(self.blocks[n][1] for n in below)

        def split(up, down):
            ups = []
            shift = up
            for index, n in enumerate(above):
                if shift == 0:
                    break
                ups.append((n, shift))
                end = self.blocks[above[index + 1]][0] if index + 1 < len(above) else self.high + 1
                shift = max(0, shift - (end - sum(self.blocks[n])))
            downs = []
            shift = down
            for index in range(len(below) - 1, -1, -1):
                if shift == 0:
                    break
                n = below[index]
                downs.append((n, shift))
                start = sum(self.blocks[below[index - 1]]) if index > 0 else self.low
                shift = max(0, shift - (self.blocks[n][0] - start))
            cost = sum(ceil(min(shift, self.blocks[n][1]), self.banks) for n, shift in ups + downs)
            return cost, down, ups, downs

        up = min(shortfall, free_up)
        best = split(up, shortfall - up)
        if free_down >= shortfall:
            downward = split(0, shortfall)
            if downward[0] < best[0]:
                best = downward
        _, down, ups, downs = best
        moves = [(n, shift, 1) for n, shift in reversed(ups)] + [(n, shift, -1) for n, shift in reversed(downs)]
        return gap_first - down, moves

    def move(self, number, shift, direction):
        base, count = self.blocks[number]
        old = {base + j: self.valid[base + j] for j in range(count)}
        if shift >= count:
            copies = {base + direction * shift + j: old[base + j] for j in range(count)}
        elif direction > 0:
            copies = {base + count + j: old[base + j] for j in range(shift)}
        else:
            copies = {base + j - count: old[base + j] for j in range(count - shift, count)}
        for position in copies:
            assert self.low <= position <= self.high, (number, position)
            assert position not in self.valid, ("copy over a valid entry", number, position)
        # one commit change makes the copy valid and the vacated entries invalid
        new_base = base + direction * shift
        for position in old:
            if not new_base <= position < new_base + count:
                self.drop(position)
        for position, entry in copies.items():
            self.put(position, entry)
        self.blocks[number] = [new_base, count]


class ChainReplay(unittest.TestCase):
    def run_region(self, seed, first, banks, steps, key_count=16):
        rng = random.Random(seed)
        device = prefix_device(first, first + banks - 1)
        fields = [field_vector({0: rng.randrange(65536), 1: rng.randrange(4)}) for _ in range(key_count)]
        replay = Replay(first, banks, [device.profiles[0].key(f) for f in fields])
        trackers = [Tracker(device, 0, f) for f in fields]
        for tracker in trackers:
            tracker.record(0, tracker.result(device))
        totals = {"chains": 0, "partial": 0, "both_sides": 0, "compared": 0, "changed": 0}
        for step in range(steps):
            if device.occupied < replay.high - replay.low + 1 - 40 and (rng.random() < 0.75 or not replay.blocks):
                number = rng.randrange(replay.low, replay.high + 1)
                beats = dev.insert_beats(0, number, [cases.random_range(rng), (0, 0), (0, 0)], rng.getrandbits(64),
                                         rng.randrange(4) << 16, 0xFFFF << 16)
            elif rng.random() < 0.1:
                beats = dev.delete_beats(0, rng.randrange(replay.low, replay.high + 1))
            else:
                beats = dev.delete_beats(0, rng.choice(sorted(replay.blocks)))
            outcome = device.command(beats)

            chain = []
            before = replay.results()
            if outcome.status == dev.ST_OK and outcome.inserted is not None:
                rule = outcome.inserted
                base, moves = replay.plan(rule.number, rule.count)
                self.assertEqual([n for n, _, _ in moves], list(outcome.moved), (seed, step))
                if moves:
                    totals["chains"] += 1
                    totals["partial"] += any(shift < replay.blocks[n][1] for n, shift, _ in moves)
                    totals["both_sides"] += len({d for _, _, d in moves}) == 2
                for move in moves:
                    replay.move(*move)
                    chain.append(replay.results())
                for offset, (value, care) in enumerate(rule.entries):
                    self.assertNotIn(base + offset, replay.valid, (seed, step))
                    replay.put(base + offset, (rule.number, value, care, rule.action))
                replay.blocks[rule.number] = [base, rule.count]
            elif outcome.status == dev.ST_OK and outcome.deleted is not None:
                base, count = replay.blocks.pop(outcome.deleted.number)
                for position in range(base, base + count):
                    replay.drop(position)

            # final table
            table = device.table()
            self.assertEqual(set(table), set(replay.valid), (seed, step))
            for position, (number, (value, care)) in table.items():
                self.assertEqual(replay.valid[position][:3], (number, value, care), (seed, step, position))

            # every tracked key after each commit change and after the command
            final = replay.results()
            for index, tracker in enumerate(trackers):
                changes = tracker.update(device, outcome)
                tracker.record(step + 1, tracker.result(device), changes)

                def at(position):
                    return [r for p, r in tracker.steps if p <= position][-1]

                for change, results in enumerate(chain, 1):
                    self.assertEqual(at((step, change)), results[index], (seed, step, change, index))
                    totals["compared"] += 1
                    totals["changed"] += results[index] != before[index]
                self.assertEqual(at((step + 1, 0)), final[index], (seed, step, index))
                for (version, change), _ in tracker.steps:
                    if version == step and change:
                        self.assertLessEqual(change, len(chain), (seed, step))
        return totals

    def test_one_bank(self):
        totals = self.run_region(1, 0, 1, 1500)
        self.assertTrue(all(totals.values()), totals)

    def test_one_bank_off_the_first(self):
        totals = self.run_region(5, 6, 1, 1500)
        self.assertTrue(all(totals.values()), totals)

    def test_two_banks(self):
        totals = self.run_region(4, 5, 2, 1500)
        self.assertTrue(all(totals.values()), totals)

    def test_three_banks(self):
        totals = self.run_region(2, 2, 3, 1500)
        self.assertTrue(all(totals.values()), totals)


if __name__ == "__main__":
    unittest.main()
