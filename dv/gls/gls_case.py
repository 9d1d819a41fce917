#!/usr/bin/env python3
"""Write the gate-level test case from the reference model.

A lookup that shares its window with commands carries every result the model allows for it.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ila_model import device as dev  # noqa: E402
from ila_model import encodings as enc  # noqa: E402
from ila_model.cases import Scenario, encoded, prf, random_range  # noqa: E402

SEED = 0x5EED0C15
PROBES_PER_PROFILE = 30
SHARED_MIN = 100

# profile: range fields, key word selects, first and last bank
LAYOUTS = {
    0: ([(enc.MODE_CGFE2, 0), (enc.MODE_PREFIX, 1), None],
        {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0), 3: 8}, (0, 1)),
    1: ([(enc.MODE_SRGE, 2), None, (enc.MODE_DIRPE4, 3)],
        {19: encoded(0, 0), 9: encoded(2, 0), 10: encoded(2, 1), 11: encoded(2, 2), 12: encoded(2, 3),
         0: 9}, (2, 3)),
    2: ([None, None, None], {0: 10, 7: 11}, (4, 5)),
}
RULES_PER_PROFILE = {0: 4, 1: 3, 2: 2}

# profile 3 takes the commands that run under lookups
CHURN_PROFILE = 3
CHURN_LAYOUT = ([(enc.MODE_CGFE2, 4), None, None], {0: encoded(0, 0), 1: encoded(0, 1), 2: 12}, (6, 7))
GROUP = 0x0C3A

# result-port stalls, as (lookups offered before the stall, cycles not ready)
STALLS = [(0, 3), (10, 1), (20, 15), (45, 30), (80, 2), (82, 7), (100, 16)]
STALL_LOOKUPS = 130


def rule_keys(s, fields, selects, rule):
    number, ranges, value, care = rule
    words = {word: s.rng.randrange(1 << 16) for word in range(dev.FV_WORDS)}
    for word, select in selects.items():
        if select < 32 and (care >> (16 * word)) & 0xFFFF and s.rng.random() < 0.95:
            words[select] = (value >> (16 * word)) & 0xFFFF
    for index, field in enumerate(fields):
        if field:
            low, high = ranges[index]
            pick = s.rng.choice((low, high, low - 1, high + 1, s.rng.randint(low, high)))
            words[field[1]] = pick & 0xFFFF
    return words


def probe_words(s, rules, profile):
    fields, selects, _ = LAYOUTS[profile]
    if rules[profile] and s.rng.random() < 0.8:
        return rule_keys(s, fields, selects, s.rng.choice(rules[profile]))
    return {word: s.rng.randrange(1 << 16) for word in range(dev.FV_WORDS)}


def separate_windows(s):
    w = s.writer
    w.comment("inserts, deletes and lookups in separate windows")
    rules = {}
    for profile, (fields, selects, (first, last)) in LAYOUTS.items():
        numbers = s.rng.sample(range(first * dev.BANK_ENTRIES, (last + 1) * dev.BANK_ENTRIES),
                               RULES_PER_PROFILE[profile])
        rules[profile] = []
        for rule in numbers:
            ranges = [random_range(s.rng, 0 if index else s.rng.randrange(4)) if field else (0, 0)
                      for index, field in enumerate(fields)]
            care = 0
            value = 0
            for word, select in selects.items():
                if select < 32 and s.rng.random() < 0.7:
                    care |= 0xFFFF << (16 * word)
                    value |= s.rng.randrange(1 << 16) << (16 * word)
            outcome = s.insert(profile, rule, ranges, value=value, care=care)
            if outcome.status == dev.ST_OK:
                rules[profile].append((rule, ranges, value, care))
            w.sync()

    def probe():
        for profile in LAYOUTS:
            for _ in range(PROBES_PER_PROFILE):
                s.lookup(profile, probe_words(s, rules, profile))
        w.sync()

    probe()
    for profile in LAYOUTS:
        for rule, _, _, _ in rules[profile][::2]:
            s.delete(profile, rule)
            w.sync()
        rules[profile] = rules[profile][1::2]
    probe()
    for address in (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_STATUS):
        w.rd(address)
    return rules


def result_stalls(s, rules):
    w = s.writer
    w.comment("result port not ready with lookups outstanding, up to the limit of 15")
    w.sync()
    stalls = dict(STALLS)
    for index in range(STALL_LOOKUPS):
        if index in stalls:
            w.stall(stalls[index])
        s.lookup(index % len(LAYOUTS), probe_words(s, rules, index % len(LAYOUTS)))
    w.sync()


def churn_keys(s, ranges, others, count):
    keys = []
    for _ in range(count):
        # half of the keys fall in another rule of the plan, in case the commands run late
        low, high = ranges[0] if s.rng.random() < 0.5 else s.rng.choice(others)[0]
        value = s.rng.choice((low, high, low - 1, high + 1, s.rng.randint(low, high), s.rng.randint(low, high)))
        group = GROUP if s.rng.random() < 0.9 else GROUP ^ 1
        keys.append({4: value & 0xFFFF, 12: group})
    return keys


def shared_windows(s):
    w = s.writer
    fields, selects, (first, last) = CHURN_LAYOUT
    s.setup(CHURN_PROFILE, first, last, fields, selects)
    w.sync()
    care = 0xFFFF << 32
    value = GROUP << 32
    w.comment("catch-all rule of the group")
    s.insert(CHURN_PROFILE, 7900, [(0, 65535)], value=value, care=care)
    w.sync()

    # rules 6400 and 6402 are placed next to each other, so 6401 moves one of them
    plan = [
        ("insert", 6400, [(1000, 1999)], 0, 0),
        ("insert", 6402, [(1500, 1531)], 0, 20),
        ("insert", 6401, [(1200, 1800)], 0, 0),
        ("delete", 6400, None, 12, 0),
        ("insert", 6300, [(0, 65535)], 0, 0),
        ("delete", 6402, None, 0, 0),
        ("delete", 6300, None, 0, 0),
        ("delete", 6401, None, 0, 0),
    ]
    present = {7900: [(0, 65535)]}
    others = [ranges for kind, _, ranges, _, _ in plan if kind == "insert"]
    w.comment("commands with lookups in flight on the rules they change")
    totals = {"entries": 0, "moves": 0}
    for kind, number, ranges, hold, stall in plan:
        if hold:
            w.hold(hold)
        if kind == "insert":
            outcome = s.insert(CHURN_PROFILE, number, ranges, value=value, care=care)
            present[number] = ranges
        else:
            ranges = present.pop(number)
            outcome = s.delete(CHURN_PROFILE, number)
        if outcome.status != dev.ST_OK:
            raise AssertionError("%s of rule %d answered %s" % (kind, number, dev.STATUS_NAMES[outcome.status]))
        entries = (outcome.beat >> 32) & 0xFFFF
        totals["entries"] += entries
        totals["moves"] += outcome.moves
        w.comment("%s %d: %d entries, %d moves" % (kind, number, entries, outcome.moves))
        # Lookups are offered one per cycle and up to four commands overlap, so one lookup per cycle
        # of the command's own entry writes keeps lookups in flight until the last command is done.
        count = 16 * ((entries if kind == "insert" else 1) + outcome.moves)
        for index, words in enumerate(churn_keys(s, ranges, others, count)):
            if stall and index == count // 3:
                w.stall(stall)
            s.lookup(CHURN_PROFILE, words)
    w.sync()
    for address in (dev.REG_LOOKUPS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES, dev.REG_STATUS):
        w.rd(address)
    if w.hits_known:
        w.rd(dev.REG_HITS)
    return totals


def reset_in_traffic(s, rules):
    w = s.writer
    fields, selects, (first, last) = LAYOUTS[0]
    w.comment("reset with lookups and a command in flight")
    old_keys = [probe_words(s, rules, 0) for _ in range(12)]
    for words in old_keys:
        s.lookup(0, words)
    s.insert(0, 600, [(10, 60000), (0, 65535)])
    for words in old_keys:
        s.lookup(0, words)
    w.reset(3)
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK,
                    dev.REG_CMD_REFUSED, dev.REG_MOVES, prf(0, dev.PRF_CTRL), prf(0, dev.PRF_BUDGET),
                    prf(0, dev.PRF_RANGE), prf(0, dev.PRF_KEY_SEL[0]), prf(CHURN_PROFILE, dev.PRF_CTRL)):
        w.rd(address)

    w.comment("restart, the old rules are gone")
    s.setup(0, first, last, fields, selects)
    w.sync()
    for words in old_keys[:6]:
        s.lookup(0, words)
    w.sync()
    s.insert(0, 40, [(100, 199), (5, 5)])
    w.sync()
    for words in old_keys:
        s.lookup(0, words)
    for value in (99, 100, 150, 199, 200):
        s.lookup(0, {0: value, 1: 5})
        s.lookup(0, {0: value, 1: 6})
    w.sync()
    for address in (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_STATUS):
        w.rd(address)


def build(seed):
    s = Scenario("gate-level check: separate windows, result stalls, commands under lookups, reset in traffic",
                 seed)
    w = s.writer
    # the gate-level testbench takes no slot or terms record
    w.slot_records = False
    w.term_records = False
    for address in (dev.REG_ID, dev.REG_CONFIG, dev.REG_STATUS):
        w.rd(address)
    for profile, (fields, selects, (first, last)) in LAYOUTS.items():
        s.setup(profile, first, last, fields, selects)
    w.sync()

    rules = separate_windows(s)
    result_stalls(s, rules)
    totals = shared_windows(s)
    reset_in_traffic(s, rules)
    return s, totals


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True, help="case file to write")
    parser.add_argument("--seed", type=lambda text: int(text, 0), default=SEED)
    args = parser.parse_args()
    scenario, totals = build(args.seed)
    text = scenario.writer.text()
    counts = {}
    shared = 0
    for line in text.splitlines():
        kind = line.split()[0]
        counts[kind] = counts.get(kind, 0) + 1
        if kind == "exp" and int(line.split()[1]) > 1:
            shared += 1
    # the shared windows are only worth their cycles if lookups in them can see a change
    if shared < SHARED_MIN:
        raise SystemExit("only %d lookups have more than one allowed result, %d wanted" % (shared, SHARED_MIN))
    with open(args.output, "w") as handle:
        handle.write(text)
    print("%s, %d lookups with more than one allowed result, %d entries and %d moves under lookups" % (
        ", ".join("%d %s" % (counts.get(kind, 0), kind) for kind in ("cfg", "rd", "cmd", "lkp", "stall", "hold",
                                                                      "reset")),
        shared, totals["entries"], totals["moves"]))


if __name__ == "__main__":
    main()
