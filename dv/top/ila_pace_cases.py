#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ila_top_cases import main  # noqa: E402
from ila_model import cases  # noqa: E402
from ila_model import device as dev  # noqa: E402
from ila_model.cases import prf  # noqa: E402
from ila_model.overlap_cases import FULL, OverlapScenario, Spec, shaped  # noqa: E402

SEED_PACE_RESULTS = 0x5EED0701
SEED_PACE_COMPLETIONS = 0x5EED0702
SEED_PACE_RESET = 0x5EED0703

REGIONS = {0: (0, 1), 2: (4, 4)}
UNKNOWN_OPCODE = 9


def present_rules(s, profile, first, count, step):
    specs = [Spec(profile, first + step * index, shaped(s.rng.choice((1, 2, 3, 4, 6, 8)), index))
             for index in range(count)]
    for spec in specs:
        s.add(spec)
    return specs


def probe_words(specs, limit=3):
    return [(spec.profile, words) for spec in specs for words in spec.probes(limit)]


def spaced_lookups(s, probes, count, mean_gap):
    """Lookups one at a time with random gaps around a mean, so that arrivals drift against the ready pattern."""
    for _ in range(count):
        profile, words = s.rng.choice(probes)
        s.lookup(profile, words)
        gap = s.rng.randrange(2 * mean_gap + 1)
        if gap:
            s.writer.idle(gap)


# result port paced by one-cycle pulses and toggling while lookups arrive in every cycle or spaced

def case_pace_results(seed=SEED_PACE_RESULTS):
    s = OverlapScenario("result port paced by ready pulses and toggling, lookups in every cycle and spaced", seed)
    w = s.writer
    s.layout(REGIONS)
    present = present_rules(s, 0, 40, 24, 60) + present_rules(s, 2, 4200, 8, 90)
    w.sync()
    news = [Spec(0, 70 + 60 * index, shaped(5, 30 + index)) for index in range(6)]
    s.keys(present + news, limit=2)
    probes = probe_words(present + news)

    w.comment("lookups in every cycle, ready in one-cycle pulses or toggling, an insert and a delete in flight")
    patterns = [(1, 1), (1, 2), (1, 3), (1, 4), (1, 5), (1, 6), (1, 8), (1, 13), (1, 14), (1, 15), (1, 16),
                (2, 1), (3, 2), (2, 5)]
    for turn, (high, low) in enumerate(patterns):
        count = 200 + 40 * low
        w.pace("result", high, low, count * (high + low) // high + 200)
        w.stream(count)
        if turn < len(news):
            s.add(news[turn])
            s.remove(0, present[turn].number)
        w.sync()

    w.comment("lookups spaced by random gaps around the transfer rate, so the results waiting drift from none to 15")
    for high, low, gap in ((1, 1, 1), (1, 2, 2), (1, 3, 2), (1, 4, 4), (1, 7, 6), (2, 2, 1), (1, 1, 0)):
        count = 250
        w.pace("result", high, low, count * (high + low) * (gap + 1) + 400)
        spaced_lookups(s, probes, count, gap)
        w.sync()

    w.comment("bursts of 15 lookups drained by pulses, with the next burst arriving as the last result leaves")
    for low in (0, 1, 2, 3):
        w.pace("result", 1, low, 60 * (low + 1) * 15)
        for burst in range(12):
            for _ in range(15):
                s.lookup(*s.rng.choice(probes))
            w.idle(14 + burst % 4 + low * 15)
        w.sync()

    for address in (dev.REG_LOOKUPS, dev.REG_CMD_OK):
        w.rd(address)
    return s


# completion port toggling and pulsed while refusals by status and deletes arrive back to back

def refusal(kind, number):
    """One command that is refused by its status alone, and the status the model gives it."""
    if kind == "format":
        return [dev.header_beat(UNKNOWN_OPCODE, 0, number)], dev.ST_FORMAT
    if kind == "profile":
        return dev.delete_beats(1, number), dev.ST_PROFILE
    if kind == "rule":
        return dev.delete_beats(0, 3000 + number % 1000), dev.ST_RULE
    if kind == "range":
        return dev.insert_beats(0, number, [(9, 8), FULL], 0x5A5A0000 | number), dev.ST_RANGE
    return dev.delete_beats(0, number), dev.ST_NOT_FOUND


def case_pace_completions(seed=SEED_PACE_COMPLETIONS):
    s = OverlapScenario("completion port toggling and pulsed under back-to-back refusals and deletes", seed)
    w = s.writer
    s.layout(REGIONS)
    present = present_rules(s, 0, 20, 96, 20)
    w.sync()
    s.keys(present[::2], limit=2)
    alive = list(present)
    kinds = ("format", "profile", "rule", "range", "absent")

    patterns = [(1, 1), (1, 2), (1, 1), (1, 3), (2, 1), (1, 5), (1, 1), (1, 9), (2, 2), (1, 4)]
    for turn, (high, low) in enumerate(patterns):
        w.comment("turn %d: completion ready high %d and low %d cycles in turn" % (turn, high, low))
        if turn % 3 == 2:
            w.hold(200)
        w.pace("cpl", high, low, 4000)
        if turn % 4 == 3:
            w.pace("result", 1, 1, 3000)
        outcomes = []
        for index in range(36):
            draw = s.rng.randrange(10)
            if draw < 6:
                beats, status = refusal(kinds[(index + turn) % len(kinds)], 1 + s.rng.randrange(2000))
                if status == dev.ST_NOT_FOUND and beats[0] >> 8 & 0x1FFF in w.device.rules:
                    beats, status = refusal("format", index)
                outcomes.append(w.cmd(beats))
                s.expect(outcomes[-1].status, status, "refusal")
            elif draw < 9 and alive:
                spec = alive.pop(s.rng.randrange(len(alive)))
                outcomes.append(s.remove(0, spec.number))
            else:
                spec = Spec(0, present[index % len(present)].number + 1, shaped(2, index + turn))
                if spec.number in w.device.rules:
                    continue
                outcomes.append(s.add(spec))
                outcomes.append(s.remove(0, spec.number))
        w.stream(600)
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED):
            w.rd(address)
        w.sync()
    return s


# reset with results waiting at the result port and completions waiting at the completion port

def case_pace_reset(seed=SEED_PACE_RESET):
    s = OverlapScenario("reset while results and completions wait behind paced or stalled ports", seed)
    w = s.writer
    for turn in range(8):
        s.layout(REGIONS)
        present = present_rules(s, 0, 30 + turn, 20, 80)
        w.sync()
        probes = probe_words(present, 2)

        # the reset follows the offer of the last lookup, or a wait in the turns that stall the result port
        w.comment("turn %d: both ports held or pulsed, reset once every lookup and command is offered" % turn)
        if turn % 2 == 0:
            w.hold(100000)
        else:
            w.pace("cpl", 1, 150 + 50 * turn, 100000)
        if turn % 4 == 3:
            w.stall(100000)
            lookups = 16
        else:
            w.pace("result", 1, 3 + turn, 100000)
            lookups = 40 + 10 * turn
        for index in range(lookups):
            s.lookup(*probes[index % len(probes)])
        s.remove(0, present[turn].number)
        w.cmd(refusal("format", turn)[0])
        w.cmd(refusal("range", 1000 + turn)[0])
        s.remove(0, 1999, dev.ST_NOT_FOUND)
        s.remove(0, present[turn + 1].number)
        if turn % 4 == 3:
            w.idle(200 + 40 * turn)
        w.reset(1 + turn % 3)
        s.specs = {}

        w.comment("a transfer on every port in the first cycle out of reset, then the queues from empty")
        w.cfg(prf(3, dev.PRF_BUDGET), 200 + turn)
        w.rd(dev.REG_CMD_OK)
        s.lookup(0, present[0].probes(1)[0])
        s.add(Spec(0, 10, shaped(2)), dev.ST_PROFILE)
        w.pace("result", 1, 1, 800)
        w.pace("cpl", 1, 1, 800)
        for index in range(60):
            s.lookup(*probes[index % len(probes)])
        for kind in ("format", "profile", "rule"):
            w.cmd(refusal(kind, turn)[0])
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_LOOKUPS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED):
            w.rd(address)
        w.sync()
    return s


CASES = {
    "pace_results": case_pace_results,
    "pace_completions": case_pace_completions,
    "pace_reset": case_pace_reset,
}

cases.CASES.update(CASES)

if __name__ == "__main__":
    sys.exit(main())
