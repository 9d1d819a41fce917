#!/usr/bin/env python3
"""Write the gate-level test case from the reference model.

Commands, register accesses and lookups never share a window, so every lookup
has exactly one expected result.
"""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ila_model import device as dev  # noqa: E402
from ila_model import encodings as enc  # noqa: E402
from ila_model.cases import Scenario, encoded, random_range  # noqa: E402

SEED = 0x5EED0C15
PROBES_PER_PROFILE = 50

# profile: range fields, key word selects, first and last bank
LAYOUTS = {
    0: ([(enc.MODE_CGFE2, 0), (enc.MODE_PREFIX, 1), None],
        {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0), 3: 8}, (0, 1)),
    1: ([(enc.MODE_SRGE, 2), None, (enc.MODE_DIRPE4, 3)],
        {19: encoded(0, 0), 9: encoded(2, 0), 10: encoded(2, 1), 11: encoded(2, 2), 12: encoded(2, 3),
         0: 9}, (2, 4)),
    2: ([None, None, None], {0: 10, 7: 11}, (5, 7)),
}
RULES_PER_PROFILE = {0: 4, 1: 3, 2: 2}


def build(seed):
    s = Scenario("gate-level check, inserts, deletes and lookups in separate windows", seed)
    w = s.writer
    for address in (dev.REG_ID, dev.REG_CONFIG, dev.REG_STATUS):
        w.rd(address)
    for profile, (fields, selects, (first, last)) in LAYOUTS.items():
        s.setup(profile, first, last, fields, selects)
    w.sync()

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
        for profile, (fields, selects, _) in LAYOUTS.items():
            for _ in range(PROBES_PER_PROFILE):
                words = {word: s.rng.randrange(1 << 16) for word in range(dev.FV_WORDS)}
                if rules[profile] and s.rng.random() < 0.8:
                    rule, ranges, value, care = s.rng.choice(rules[profile])
                    for word, select in selects.items():
                        if select < 32 and (care >> (16 * word)) & 0xFFFF and s.rng.random() < 0.95:
                            words[select] = (value >> (16 * word)) & 0xFFFF
                    for index, field in enumerate(fields):
                        if field:
                            low, high = ranges[index]
                            pick = s.rng.choice((low, high, low - 1, high + 1, s.rng.randint(low, high)))
                            words[field[1]] = pick & 0xFFFF
                s.lookup(profile, words)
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
    return s


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True, help="case file to write")
    parser.add_argument("--seed", type=lambda text: int(text, 0), default=SEED)
    args = parser.parse_args()
    text = build(args.seed).writer.text()
    for line in text.splitlines():
        if line.startswith("exp ") and not line.startswith("exp 1 "):
            raise SystemExit("lookup with more than one expected result: " + line)
    with open(args.output, "w") as handle:
        handle.write(text)
    counts = {}
    for line in text.splitlines():
        counts[line.split()[0]] = counts.get(line.split()[0], 0) + 1
    print(", ".join("%d %s" % (counts.get(kind, 0), kind) for kind in ("cfg", "rd", "cmd", "lkp")))


if __name__ == "__main__":
    main()
