#!/usr/bin/env python3
import itertools
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from ila_model import cases, overlap_cases  # noqa: E402
from ila_model import device as dev  # noqa: E402
from ila_model import encodings as enc  # noqa: E402
from ila_model.__main__ import main  # noqa: E402
from ila_model.casefile import clone, field_vector  # noqa: E402
from ila_model.overlap_cases import GROUP_CARE, OverlapScenario, Spec, shaped, span, strings  # noqa: E402
from ila_model.cases import (WIDE_FIELDS, WIDE_GROUP_CARE, WIDE_SELECTS, Scenario, ctrl_value, encoded,  # noqa: E402
                              prf, range_register, select_registers)

SEED_EDGES = 0x5EED0101
SEED_PRIORITY = 0x5EED0102
SEED_HEADER = 0x5EED0103
SEED_REGISTERS = 0x5EED0104
SEED_STALL_UPDATE = 0x5EED0105
SEED_INTAKE_BEATS = 0x5EED0106

ALL_MODES = (enc.MODE_PREFIX, enc.MODE_SRGE, enc.MODE_DIRPE2, enc.MODE_DIRPE4,
             enc.MODE_CGFE1, enc.MODE_CGFE2, enc.MODE_CGFE4)
FULL = (0, 65535)

# single values, two-value ranges and halves at the ends of the field and at its centre
EDGE_RANGES = [(0, 0), (1, 1), (65534, 65534), (65535, 65535), (32767, 32767), (32768, 32768),
               (4096, 4096), (0, 1), (65534, 65535), (32767, 32768), (0, 65535), (0, 32767),
               (32768, 65535), (1, 65534), (255, 256), (0, 2)]


def edge_values(low, high, rng):
    values = {0, 1, 2, 65533, 65534, 65535, 32767, 32768, low - 1, low, high, high + 1,
              rng.randint(low, high), rng.randrange(65536)}
    return sorted(v for v in values if 0 <= v <= 65535)


# every mode on every field position at the field edges, all three fields enabled

def case_edges(seed=SEED_EDGES):
    s = Scenario("every mode on every field position at the edges of the field", seed)
    w = s.writer
    id_word = 9
    # key words 4f to 4f + 3 take the four encoded words of field f, whether the mode uses them or not
    selects = {4 * f + k: encoded(f, k) for f in range(3) for k in range(4)}
    selects[12] = id_word
    selects[13] = 50
    care = 0
    for f in range(3):
        for k in range(4):
            care |= 0xFFFF << (16 * (4 * f + k))
    care |= 0xFFFF << (16 * 12)
    care |= 0xFFFF << (16 * 13)
    rule_id = 0

    for turn in range(len(ALL_MODES)):
        modes = [ALL_MODES[(turn + f) % len(ALL_MODES)] for f in range(3)]
        w.comment("modes %s on fields 0 to 2" % ", ".join(enc.MODE_NAMES[m] for m in modes))
        fields = [(modes[f], (3 + 7 * f + turn) % 32) for f in range(3)]
        if any(source == id_word for _, source in fields):
            fields = [(mode, source if source != id_word else 31) for mode, source in fields]
        if turn == 0:
            s.setup(0, 0, 3, fields, selects)
        else:
            s.expect(w.cfg(prf(0, dev.PRF_RANGE), range_register(fields)), 0, "range write")
        w.sync()

        # the care bits on every encoded word hold the unused words and the zero select at zero
        placed = []
        for position in range(3):
            for low, high in EDGE_RANGES:
                rule_id += 1
                ranges = [FULL, FULL, FULL]
                ranges[position] = (low, high)
                number = 8 + 80 * len(placed)
                outcome = s.insert(0, number, ranges, value=rule_id << (16 * 12), care=care)
                s.expect(outcome.status, dev.ST_OK, "edge insert")
                placed.append((number, rule_id, position, low, high))
        w.sync()

        for number, ident, position, low, high in placed:
            mode, source = fields[position]
            for value in edge_values(low, high, s.rng):
                words = {id_word: ident}
                for other, (_, other_source) in enumerate(fields):
                    if other != position:
                        words[other_source] = s.rng.randrange(65536)
                words[source] = value
                tracker = s.lookup(0, words)
                if tracker.steps[-1][1] >> 127 != (low <= value <= high):
                    raise AssertionError("model lookup of %d in [%d, %d], mode %d" % (value, low, high, mode))
        w.sync()
        for number, _, _, _, _ in placed:
            s.delete(0, number)
        w.sync()
    for address in (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_STATUS):
        w.rd(address)
    return s


# first match across banks, inside one rule and between profiles

def overlapping_point(mode, rng):
    """A range of the mode and a value in it that matches two of its strings, not the first."""
    for _ in range(20000):
        low, high = sorted((rng.randrange(65536), rng.randrange(65536)))
        strings = enc.mode_strings(mode, low, high)
        patterns = [enc.pattern(string, enc.MODE_CHUNK[mode]) for string in strings]
        for value in (rng.randint(low, high) for _ in range(6)):
            code = enc.key_code(mode, value)
            hits = [i for i, (bits, care) in enumerate(patterns) if (code ^ bits) & care == 0]
            if len(hits) > 1 and hits[0] != 0:
                return (low, high), value, hits
    raise AssertionError("no range of mode %d with overlapping strings" % mode)


def case_priority(seed=SEED_PRIORITY):
    s = Scenario("first match across banks, inside one rule and between profiles", seed)
    w = s.writer
    id_word = 2
    selects = {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(1, 0), 3: id_word}
    exact = 0xFFFF << 48
    s.setup(0, 0, 3, [(enc.MODE_CGFE2, 0), (enc.MODE_PREFIX, 1), None], selects)
    s.setup(1, 4, 7, [(enc.MODE_SRGE, 0), (enc.MODE_PREFIX, 1), None],
            {0: encoded(0, 0), 2: encoded(1, 0), 3: id_word})
    w.sync()

    def add(profile, number, group, ranges, action=None):
        outcome = s.insert(profile, number, ranges, action=action, value=group << 48, care=exact)
        s.expect(outcome.status, dev.ST_OK, "insert of rule %d" % number)
        return outcome

    def probe(profile, group, first, second, tag=None):
        words = {0: first, 1: second, id_word: group}
        if tag is None:
            return s.lookup(profile, words)
        return w.lkp(profile, tag, field_vector(words))

    w.comment("group 1: a narrow rule in bank 0 ahead of a wide one in bank 1")
    add(0, 1000, 1, [(100, 200), FULL])
    add(0, 1030, 1, [FULL, FULL])
    w.comment("group 2: two rules with the same ranges, adjacent numbers")
    add(0, 3000, 2, [(5000, 6000), (7, 9)])
    add(0, 3001, 2, [(5000, 6000), (7, 9)])
    w.comment("group 3: the same rule at the first and the last entry of the region")
    add(0, 0, 3, [(0, 0), (65535, 65535)], action=0x8000000000000000)
    add(0, 4095, 3, [(0, 0), (65535, 65535)], action=0x0000000000000001)
    w.comment("group 4: the same ranges in both profiles, each profile finds its own rule only")
    add(0, 50, 4, [(300, 400), (10, 20)])
    add(1, 4100, 4, [(300, 400), (10, 20)])
    add(1, 8191, 4, [FULL, FULL], action=0xFFFFFFFFFFFFFFFF)
    w.comment("group 5: a rule that straddles banks 1 and 2")
    add(0, 2048, 5, [(1, 65534), (1, 30)])
    rule = w.device.rules[2048]
    w.comment("rule 2048 holds entries %d to %d" % (rule.base, rule.end))
    if not rule.base < 2048 <= rule.end:
        raise AssertionError("rule 2048 does not straddle the bank boundary")
    w.comment("group 6 and 7: values that match two strings of one rule in CGFE chunk 2 and SRGE")
    overlaps = {}
    for profile, number, group, mode in ((0, 2500, 6, enc.MODE_CGFE2), (1, 6000, 7, enc.MODE_SRGE)):
        bounds, value, hits = overlapping_point(mode, s.rng)
        w.comment("rule %d: [%d, %d], value %d matches strings %s" % (number, bounds[0], bounds[1], value, hits))
        add(profile, number, group, [bounds, (3, 3)])
        overlaps[group] = (profile, bounds, value)
    w.sync()

    def sweep():
        for first in (99, 100, 150, 200, 201, 0, 65535):
            probe(0, 1, first, s.rng.randrange(65536))
        for first, second in ((5000, 7), (6000, 9), (5500, 8), (4999, 8), (6001, 8), (5500, 10)):
            probe(0, 2, first, second)
        for first, second in ((0, 65535), (1, 65535), (0, 65534)):
            probe(0, 3, first, second)
            probe(1, 3, first, second)
        for first, second in ((300, 10), (400, 20), (350, 15), (299, 15), (350, 21), (0, 0), (65535, 65535)):
            probe(0, 4, first, second)
            probe(1, 4, first, second)
        for _ in range(24):
            probe(0, 5, s.rng.randint(1, 65534), s.rng.randint(1, 30))
        for first, second in ((0, 15), (65535, 15), (1, 1), (65534, 30), (1, 31)):
            probe(0, 5, first, second)
        for group, (profile, bounds, value) in overlaps.items():
            probe(profile, group, value, 3)
            probe(profile, group, bounds[0], 3)
            probe(profile, group, bounds[1], 3)
            probe(profile, group, value, 4)
        for tag in (0x00000000, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF):
            probe(1, 4, s.rng.randrange(65536), s.rng.randrange(65536), tag)
            probe(0, 3, 0, 65535, tag)
        w.sync()

    sweep()
    w.comment("the rule behind takes over after each delete")
    for number in (1000, 3000, 0, 50):
        s.delete(0, number)
    s.delete(1, 4100)
    w.sync()
    sweep()
    w.comment("entry writes under lookups that hit both sides of the bank boundary")
    keys = [w.key(0, field_vector({0: s.rng.randint(1, 65534), 1: s.rng.randint(1, 30), id_word: 5}))
            for _ in range(6)]
    keys.append(w.key(0, field_vector({0: 150, 1: 0, id_word: 1})))
    w.stream(3000)
    s.delete(0, 2048)
    add(0, 2049, 5, [(1, 65534), (1, 30)])
    add(0, 2047, 5, [(2, 65533), (2, 29)])
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


# reserved and ignored fields of command headers, every unknown opcode

def case_header(seed=SEED_HEADER):
    s = Scenario("reserved and ignored command fields, every unknown opcode", seed)
    w = s.writer
    fields = [(enc.MODE_DIRPE4, 0), None, (enc.MODE_PREFIX, 1)]
    selects = {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(0, 2), 3: encoded(0, 3), 4: encoded(2, 0)}
    s.setup(3, 7, 7, fields, selects)
    w.sync()
    reserved = (3 << 6) | (0x7FF << 21)

    def check(outcome, status):
        if outcome.status != status:
            raise AssertionError("command %d gives %s, the case needs %s" % (
                w.version, dev.STATUS_NAMES[outcome.status], dev.STATUS_NAMES[status]))

    w.comment("insert with the reserved header bits set and a reversed range on the disabled field")
    beats = dev.insert_beats(3, 7200, [(10, 20), (9, 1), (30, 40)], 0x0123456789ABCDEF)
    beats[0] |= reserved
    beats[1] |= ((1 << 64) - 1) << 64
    check(w.cmd(beats), dev.ST_OK)
    w.comment("delete with reserved bits and reversed ranges in its header")
    beats = dev.delete_beats(3, 7200)
    beats[0] |= reserved | (0xFFFF0001 << 32) | (0x0003FFFE << 64) | (0x0000FFFF << 96)
    check(w.cmd(beats), dev.ST_OK)
    check(w.cmd(dev.insert_beats(3, 7201, [(10, 20), (0, 0), (30, 40)], 7)), dev.ST_OK)
    w.comment("every unknown opcode, as a single beat and as seven beats")
    for opcode in list(range(3, 16)) + [0]:
        check(w.cmd([dev.header_beat(opcode, 3, 7201) | reserved]), dev.ST_FORMAT)
        check(w.cmd([dev.header_beat(opcode, opcode & 3, 8191 - opcode)] + [0] * 6), dev.ST_FORMAT)
    w.comment("profile and rule number returned as received on refusals")
    check(w.cmd(dev.delete_beats(2, 8191)), dev.ST_PROFILE)
    check(w.cmd(dev.delete_beats(3, 0)), dev.ST_RULE)
    check(w.cmd(dev.delete_beats(3, 8191)), dev.ST_NOT_FOUND)
    check(w.cmd(dev.insert_beats(3, 7168, [(0, 65535), (5, 4), (65535, 65535)], 1)), dev.ST_OK)
    check(w.cmd(dev.insert_beats(3, 7168, [(0, 65535), (5, 4), (65535, 65535)], 1)), dev.ST_EXISTS)
    check(w.cmd(dev.insert_beats(3, 8191, [(0, 65535), (0, 0), (65536 - 2, 65535 - 2)], 1)), dev.ST_RANGE)
    w.sync()
    for tag, words in ((1, {0: 15, 1: 35}), (2, {0: 15, 1: 41}), (3, {0: 0, 1: 65535}), (4, {0: 9, 1: 30})):
        w.lkp(3, tag, field_vector(words))
    w.sync()
    for address in (dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_STATUS):
        w.rd(address)
    return s


def pair(w, read_address, write_address, data, strobe=0xF):
    """Read and write offered together and taken in one cycle, the read answered first."""
    w._before_register()
    w.lines.append("pair")
    w.rd(read_address)
    return w.cfg(write_address, data, strobe)


# the register map swept, and the in-progress bits of STATUS seen at the top

def case_registers(seed=SEED_REGISTERS):
    s = Scenario("every register offset read and written, STATUS with commands held", seed)
    w = s.writer
    profile_offsets = (dev.PRF_CTRL, dev.PRF_BUDGET, dev.PRF_RANGE) + dev.PRF_KEY_SEL

    w.comment("every offset of the map read at reset")
    for address in range(0x000, 0x200, 4):
        w.rd(address)
    for address in (0x200, 0x400, 0x7FC, 0x800, 0xFFC):
        w.rd(address)
    w.cfg(dev.REG_ERROR, 0xFFFFFFFF)

    w.comment("writes to every read-only and unmapped offset below the profiles are refused")
    for address in range(0x000, 0x100, 4):
        if address != dev.REG_ERROR:
            w.cfg(address, 0xFFFFFFFF)
    for profile in range(4):
        w.cfg(prf(profile, 0x0C), 0xFFFFFFFF)
    for address in (0x180, 0x1FC, 0x200, 0xFFC):
        w.cfg(address, 0xFFFFFFFF)
    for address in (dev.REG_ID, dev.REG_CONFIG, dev.REG_WORST0, dev.REG_WORST1, dev.REG_ERROR):
        w.rd(address)

    w.comment("error bits are cleared through byte 0 only, each on its own")
    w.cfg(dev.REG_ERROR, 0x3, 0x2)
    w.rd(dev.REG_ERROR)
    w.cfg(dev.REG_ERROR, 0x1)
    w.rd(dev.REG_ERROR)
    w.cfg(prf(0, dev.PRF_CTRL), ctrl_value(3, 2))
    w.rd(dev.REG_ERROR)
    w.cfg(dev.REG_ERROR, 0x2)
    w.rd(dev.REG_ERROR)
    w.cfg(dev.REG_ERROR, 0x1)
    w.rd(dev.REG_ERROR)

    w.comment("every read-write register of every disabled profile, random data and strobes")
    for profile in range(4):
        for offset in profile_offsets:
            address = prf(profile, offset)
            data = s.rng.randrange(1 << 32)
            if offset == dev.PRF_CTRL:
                data &= ~1
            w.cfg(address | s.rng.randrange(4), data, s.rng.randrange(16))
            w.rd(address)
            w.cfg(address, data ^ 0xFFFFFFFF)
            w.rd(address | s.rng.randrange(4))
    for profile in range(4):
        for offset in profile_offsets:
            w.cfg(prf(profile, offset), dev.PROFILE_RESETS[offset])
    w.rd(dev.REG_ERROR)
    w.cfg(dev.REG_ERROR, 0x3)
    w.sync()

    w.comment("a read and a write taken in one cycle")
    pair(w, prf(1, dev.PRF_BUDGET), prf(1, dev.PRF_BUDGET), 0x1234)
    w.rd(prf(1, dev.PRF_BUDGET))
    pair(w, dev.REG_STATUS, dev.REG_STATUS, 0xFFFFFFFF)
    pair(w, dev.REG_ERROR, dev.REG_ERROR, 0x3)
    w.rd(dev.REG_ERROR)
    w.rd(0x018)
    w.cfg(prf(2, dev.PRF_CTRL), ctrl_value(5, 4))
    pair(w, dev.REG_ERROR, dev.REG_ERROR, 0x3)
    w.rd(dev.REG_ERROR)
    w.comment("an unmapped read in the cycle of the clear of ADDRESS leaves the bit set")
    pair(w, 0x018, dev.REG_ERROR, 0x2)
    w.device.error |= dev.ERROR_ADDRESS
    w.rd(dev.REG_ERROR)
    w.cfg(dev.REG_ERROR, 0x3)
    w.cfg(prf(1, dev.PRF_BUDGET), dev.BUDGET_RESET)
    w.sync()

    w.comment("profiles 0 and 2 enabled, one rule each")
    fields = [(enc.MODE_CGFE4, 0), None, None]
    selects = {0: encoded(0, 0), 1: encoded(0, 1), 2: encoded(0, 2), 3: encoded(0, 3)}
    s.setup(0, 0, 1, fields, selects)
    s.setup(2, 4, 4, fields, selects)
    w.sync()
    s.insert(0, 700, [(1000, 2000)])
    s.insert(2, 4200, [(1, 65534)])
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED):
        w.rd(address)
    s.delete(2, 4200)
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED):
        w.rd(address)
    w.sync()

    # the commands and the accesses behind them share one window, so the writer is told not to
    # separate them and the register expectations are written here from the model
    w.comment("completions held: STATUS shows the commands in progress, and a profile write is refused")
    ok_before = w.device.cmd_ok
    refused_before = w.device.cmd_refused
    w.hold(1500)
    w.mixed = True
    s.expect(s.insert(0, 800, [(3000, 4000)]).status, dev.ST_OK, "held insert")
    s.delete(2, 4300)
    w.idle(300)
    # the held insert is committed, so its entries count as occupied before its completion leaves
    status = w.device.read(dev.REG_STATUS)[0]
    w.lines.append("rd %03x %08x %x" % (dev.REG_STATUS, status | 0x5, dev.RESP_OKAY))
    w.lines.append("rd %03x %08x %x" % (dev.REG_CMD_OK, ok_before, dev.RESP_OKAY))
    w.lines.append("rd %03x %08x %x" % (dev.REG_CMD_REFUSED, refused_before, dev.RESP_OKAY))
    response = w.device.write(prf(2, dev.PRF_BUDGET), 55, 0xF, (0, 2))
    s.expect(response, dev.RESP_SLVERR, "budget write with a command in progress")
    w.lines.append("cfg %03x %08x %x %x" % (prf(2, dev.PRF_BUDGET), 55, 0xF, response))
    w.lines.append("rd %03x %08x %x" % (dev.REG_ERROR, w.device.error, dev.RESP_OKAY))
    w.mixed = False
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_REFUSED, prf(2, dev.PRF_BUDGET), dev.REG_ERROR):
        w.rd(address)
    w.cfg(dev.REG_ERROR, 0x3)
    w.sync()
    w.comment("STATUS read against the header of an insert, before, in and after its cycle")
    for offset in (-2, -1, 0, 1, 2):
        w.idle(20)
        status = w.device.read(dev.REG_STATUS)[0]
        w.lines.append("skew hdr %d" % offset)
        w.mixed = True
        s.expect(s.insert(0, 900 + offset, [(1, 65534)]).status, dev.ST_OK, "insert against a read")
        w.mixed = False
        # the entries are written at one per 16 cycles, so the commit is far behind the read
        w.lines.append("rd %03x %08x %x" % (dev.REG_STATUS, status | (1 if offset >= 0 else 0), dev.RESP_OKAY))
        w.sync()
        s.delete(0, 900 + offset)
        w.sync()
    w.comment("once the commands are done the same write is taken")
    s.expect(w.cfg(prf(2, dev.PRF_BUDGET), 55), dev.RESP_OKAY, "budget write")
    for address in (prf(2, dev.PRF_BUDGET), dev.REG_STATUS, dev.REG_ERROR, dev.REG_LOOKUPS, dev.REG_HITS,
                    dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)

    # a live read takes its expected value from the testbench's own count of the transfers seen
    # before the cycle in which the read is taken, so the model writes no value for it
    w.comment("counters read while lookups, results and completions flow")
    counters = (dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES)
    for value in (1500, 1450, 1999, 3000):
        w.key(0, field_vector({0: value}))
    w.mixed = True
    w.stream(3000)
    for turn in range(8):
        s.insert(0, 690 + turn, [(1400 + 10 * turn, 1600)])
        s.delete(0, 690 + turn if turn % 2 else 5000)
        w.idle(30 + 7 * turn)
        for address in counters:
            w.lines.append("live %03x" % address)
    w.mixed = False
    w.sync()
    for address in counters:
        w.lines.append("live %03x" % address)
    return s


# result port stalled with the lookup limit reached while move chains write and commit

def case_stall_update(seed=SEED_STALL_UPDATE):
    s = Scenario("result-port stalls with 15 lookups outstanding while move chains run", seed)
    w = s.writer
    id_word = 2
    s.setup(0, 0, 0, [(enc.MODE_PREFIX, 0), (enc.MODE_PREFIX, 1), None],
            {0: encoded(0, 0), 1: encoded(1, 0), 2: id_word})
    w.sync()
    exact = 0xFFFF << 32
    w.comment("blocks packed into bank 0, so that an insert moves its neighbours")
    numbers = list(range(100, 1000, 8))
    s.rng.shuffle(numbers)
    for number in numbers:
        s.insert(0, number, [(0, 32767), (1, 30)], value=number << 32, care=exact)
    w.sync()
    w.comment("%d entries occupied" % w.device.occupied)
    w.rd(dev.REG_STATUS)

    middle = sorted(numbers)[len(numbers) // 2]
    neighbours = [n for n in sorted(numbers) if abs(n - middle) <= 40]
    for number in neighbours:
        w.key(0, field_vector({0: 1000, 1: 17, id_word: number}))
    w.key(0, field_vector({0: 40000, 1: 17, id_word: middle}))
    for turn in range(3):
        w.key(0, field_vector({0: 50000, 1: 200, id_word: middle + 1 + turn}))

    w.sync()
    for turn, stall in enumerate((20, 150, 2500)):
        w.comment("stall of %d cycles with inserts and deletes in flight" % stall)
        w.stall(stall)
        w.stream(8000 + stall)
        new = middle + 1 + turn
        outcome = s.insert(0, new, [(0, 65535), (1, 255)], value=new << 32, care=exact)
        s.expect(outcome.status, dev.ST_OK, "chain insert")
        w.comment("insert of rule %d moved %d blocks with %d entry moves" % (new, len(outcome.moved), outcome.moves))
        s.delete(0, neighbours[turn])
        w.sync()
    w.rd(dev.REG_MOVES)
    w.rd(dev.REG_STATUS)
    w.sync()

    # a stream no longer than the limit plus the one held lookup leaves the lookup queue empty, so
    # the reset comes while the stall still holds 15 lookups
    w.comment("reset with 15 lookups held by a stall and an insert moving blocks")
    w.stall(3000)
    w.stream(16)
    outcome = s.insert(0, middle + 10, [(0, 65535), (1, 255)], value=(middle + 10) << 32, care=exact)
    w.comment("insert of rule %d would move %d blocks" % (middle + 10, len(outcome.moved)))
    w.idle(300)
    w.reset(4)
    w.cfg(prf(3, dev.PRF_BUDGET), 321)
    w.rd(dev.REG_ID)
    s.lookup(0, {0: 1000, 1: 17, id_word: middle})
    s.insert(0, middle, [(0, 65535), (1, 255)])
    w.sync()
    for address in (dev.REG_STATUS, dev.REG_LOOKUPS, dev.REG_HITS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED,
                    dev.REG_MOVES, prf(0, dev.PRF_CTRL), prf(3, dev.PRF_BUDGET)):
        w.rd(address)
    return s


# beats after the header that makes four commands in progress, with the completions held

def case_intake_beats(seed=SEED_INTAKE_BEATS):
    s = Scenario("beats after the header of the fourth command in progress, with the completions held", seed)
    w = s.writer
    s.setup(0, 0, 1, [(enc.MODE_PREFIX, 0), None, None], {0: encoded(0, 0)})
    w.sync()
    action = 0x1A7A_CE00_0000_0000
    fourths = (
        ("an insert of seven beats", lambda rule: dev.insert_beats(0, rule, [(30, 40)], action | rule), dev.ST_OK),
        ("an insert of ten beats", lambda rule: dev.insert_beats(0, rule, [(30, 40)], action | rule) + [0] * 3,
         dev.ST_FORMAT),
        ("an unknown opcode with four beats after its header", lambda rule: [dev.header_beat(9, 0, rule)] + [0] * 4,
         dev.ST_FORMAT),
    )
    for turn, (what, beats_of, wanted) in enumerate(fourths):
        base = 100 + 20 * turn
        w.comment("three inserts held, then %s as the fourth command in progress" % what)
        w.hold(1500)
        w.mixed = True
        for index, bounds in enumerate(((5, 5), (2, 5), (1, 6))):
            s.expect(s.insert(0, base + index, [bounds]).status, dev.ST_OK, "held insert")
        # Entries count as occupied only after their rule was counted and committed, so once this read
        # shows the third insert, no counting pause is left for the beats of the fourth command.
        w.idle(600)
        occupied = w.device.read(dev.REG_STATUS)[0]
        w.lines.append("rd %03x %08x %x" % (dev.REG_STATUS, occupied | 0x1, dev.RESP_OKAY))
        w.idle(4)
        w.prompt(4)
        s.expect(w.cmd(beats_of(base + 3)).status, wanted, what)
        w.comment("a fifth header waits for the first completion")
        s.expect(s.insert(0, base + 4, [(7, 9)]).status, dev.ST_OK, "fifth insert")
        w.mixed = False
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED):
            w.rd(address)
        w.sync()
    w.comment("the rules of the turns looked up")
    for value in (1, 5, 6, 8, 35, 41):
        s.lookup(0, {0: value})
    return s


CASES = {
    "edges": case_edges,
    "priority": case_priority,
    "header": case_header,
    "registers": case_registers,
    "stall_update": case_stall_update,
    "intake_beats": case_intake_beats,
}

# command overlap hazards, with the lookups aimed at the rules that the commands in flight change

# focus keys are followed from this many versions before their command to this many after it, and a
# command brings at most HAZARD_KEYS of them
HAZARD_AHEAD = 8
HAZARD_AFTER = 32
HAZARD_KEYS = 48
COMMAND_STEPS = ("add", "remove", "raw")


class WideSpec(Spec):
    """Rule of three prefix fields with its group in key word 3."""

    @property
    def count(self):
        total = 1
        for bounds in self.ranges:
            total *= len(strings(bounds))
        return total

    def words(self, first, second, third=0):
        return {0: first & 0xFFFF, 1: second & 0xFFFF, 2: third & 0xFFFF, 3: self.group}

    def probes(self, limit=None):
        spans = [[span(s) for s in strings(bounds)] for bounds in self.ranges]
        corners = [tuple(zip(*combination)) for combination in itertools.product(*spans)]
        if limit is not None and len(corners) > limit:
            step = len(corners) / float(limit)
            corners = [corners[int(i * step)] for i in range(limit)] + [corners[-1]]
        out = []
        for low, high in corners:
            out.append(self.words(*low))
            if high != low:
                out.append(self.words(*high))
        lows = [low for low, _ in self.ranges]
        for field in range(3):
            for value in (self.ranges[field][0] - 1, self.ranges[field][1] + 1):
                if 0 <= value <= 65535:
                    point = list(lows)
                    point[field] = value
                    out.append(self.words(*point))
        out.append({0: lows[0], 1: lows[1], 2: lows[2], 3: self.group ^ 0x8000})
        return out


def rule_pattern(spec):
    if isinstance(spec, WideSpec):
        return spec.group << 48, WIDE_GROUP_CARE
    return spec.group << 32, GROUP_CARE


def rule_beats(spec, action=0):
    value, care = rule_pattern(spec)
    return dev.insert_beats(spec.profile, spec.number, (list(spec.ranges) + [(0, 0)] * 3)[:3], action, value, care)


def target(kind, item):
    """Profile and rule number of a planned command."""
    if kind == "add":
        return item.profile, item.number
    if kind == "remove":
        return item
    return (item[0] >> 4) & 3, (item[0] >> 8) & 0x1FFF


class HazardScenario(OverlapScenario):
    """Commands planned on a copy of the model, then written back to back with focus keys of their own."""

    def __init__(self, title, seed):
        super().__init__(title, seed)
        self.steps = []

    def add(self, spec, status=dev.ST_OK):
        value, care = rule_pattern(spec)
        outcome = self.insert(spec.profile, spec.number, spec.ranges, value=value, care=care)
        self.expect(outcome.status, status, "insert of rule %d" % spec.number)
        if status == dev.ST_OK:
            self.specs[spec.number] = spec
        return outcome

    def later_add(self, spec, status=dev.ST_OK):
        self.steps.append(("add", spec, status))
        return spec

    def later_remove(self, profile, number, status=dev.ST_OK):
        self.steps.append(("remove", (profile, number), status))

    def later_raw(self, beats, status):
        self.steps.append(("raw", beats, status))

    def later_port(self, kind, cycles):
        self.steps.append((kind, cycles, None))

    def later_settle(self, change, edge, gap=None):
        """Mark the next command as a FULL decision on a free count that the command before it changed."""
        self.steps.append(("settle", (change, edge) if gap is None else (change, edge, gap), None))

    def packed(self, profile, first, last, step, size, start=None, variant=0):
        """Blocks of one size every step rule numbers over a range."""
        specs = []
        number = first + step // 2 if start is None else start
        while number <= last:
            specs.append(Spec(profile, number, shaped(size, variant + number)))
            number += step
        for spec in specs:
            self.add(spec)
        return specs

    def trial(self, spec):
        """Outcome of an insert on a copy of the model as it stands after the planned steps."""
        twin = clone(self.writer.device)
        for kind, item, _ in self.steps:
            if kind == "add":
                twin.command(rule_beats(item))
            elif kind == "remove":
                twin.command(dev.delete_beats(*item))
            elif kind == "raw":
                twin.command(item)
        outcome = twin.command(rule_beats(spec))
        return outcome, twin

    def touched_keys(self, twin, before, present, beats, outcome, limit):
        profile = (beats[0] >> 4) & 3
        number = (beats[0] >> 8) & 0x1FFF
        merged = sorted(set(before) | set(twin.order[profile]) | {number})
        index = merged.index(number)
        numbers = [number] + sorted(outcome.moved, key=lambda n: abs(n - number))
        numbers += [merged[i] for i in (index - 1, index + 1) if 0 <= i < len(merged)]
        keys = []
        seen = set()
        for other in numbers:
            spec = present.get(other)
            if other == number and beats[0] & 0xF == dev.OP_INSERT:
                spec = self.pending
            if spec is None:
                continue
            for words in spec.probes(limit):
                image = (spec.profile, tuple(sorted(words.items())))
                if image not in seen:
                    seen.add(image)
                    keys.append((spec.profile, words))
        return keys[:HAZARD_KEYS]

    def run(self, limit=4, sweep=True):
        """Write the planned steps back to back and return the outcomes of the commands."""
        w = self.writer
        steps, self.steps = self.steps, []
        w.sync()
        twin = clone(w.device)

        # the testbench aims lookups at the command after the last header too, so the run opens with a
        # refused delete that has no keys, and no lookup of the run before takes a key of this run
        targets = [target(kind, item) for kind, item, _ in steps if kind in COMMAND_STEPS]
        profiles = [t[0] for t in targets] + list(range(dev.NUM_PROFILES))
        profile = next(p for p in profiles if twin.profiles[p].enabled)
        named = {t[1] for t in targets}
        low, high = twin.profiles[profile].region
        absent = next(n for n in range(low, high + 1) if n not in twin.rules and n not in named)
        steps.insert(0, ("remove", (profile, absent), dev.ST_NOT_FOUND))
        present = dict(self.specs)
        plans = []
        comments = []
        for kind, item, status in steps:
            if kind not in COMMAND_STEPS:
                plans.append((kind, item, None, None, None))
                continue
            if kind == "raw":
                self.pending = None
                beats = item
            elif kind == "add":
                self.pending = item
                item.action = (0xA7E << 52) | (item.profile << 48) | (item.number << 16) | self.rng.randrange(1 << 16)
                beats = rule_beats(item, item.action)
            else:
                self.pending = None
                beats = dev.delete_beats(*item)
            profile = (beats[0] >> 4) & 3
            before = list(twin.order[profile])
            outcome = twin.command(beats)
            if outcome.status != status:
                raise AssertionError("command %d of the plan gives %s, the case needs %s" % (
                    len(plans), dev.STATUS_NAMES[outcome.status], dev.STATUS_NAMES[status]))
            keys = []
            if plans and kind != "raw":
                keys = self.touched_keys(twin, before, present, beats, outcome, limit)
            if outcome.moved:
                rule = twin.rules[item.number]
                blocks = ", ".join("%d by %+d" % (n, twin.rules[n].base - outcome.moved[n][0])
                                   for n in sorted(outcome.moved))
                comments.append("rule %d at [%d, %d] moves %d entries: %s" % (
                    item.number, rule.base, rule.end, outcome.moves, blocks))
            if outcome.status == dev.ST_OK:
                if kind == "add":
                    present[item.number] = item
                else:
                    present.pop(item[1])
            plans.append((kind, item, beats, outcome.beat, keys))

        for line in comments:
            w.comment(line)
        w.focus()
        base = w.version
        commands = [plan for plan in plans if plan[2] is not None]
        ready = 0
        outcomes = []
        settle = None
        for kind, item, beats, expected, _ in plans:
            if kind == "settle":
                settle = item
                continue
            if kind == "hold":
                w.hold(item)
                continue
            if kind == "stall":
                w.stall(item)
                continue
            if kind == "idle":
                w.idle(item)
                continue
            while ready < len(commands) and base + ready + 1 - HAZARD_AHEAD <= w.version:
                for profile, words in commands[ready][4]:
                    w.focus_key(profile, field_vector(words), base + ready + 1, HAZARD_AFTER)
                ready += 1
            if settle is not None:
                w.settle(*settle)
                settle = None
            if kind == "raw":
                outcome = w.cmd(item)
            elif kind == "add":
                value, care = rule_pattern(item)
                outcome = self.insert(item.profile, item.number, item.ranges, action=item.action, value=value,
                                      care=care)
                if outcome.status == dev.ST_OK:
                    self.specs[item.number] = item
            else:
                outcome = self.delete(*item)
                if outcome.status == dev.ST_OK:
                    self.specs.pop(item[1])
            if outcome.beat != expected:
                raise AssertionError("command %d differs from its plan" % w.version)
            outcomes.append(outcome)

        # the commands can all be done before a stall ends, and the testbench times the results of the
        # lookups taken after it, so lookups queued behind the stall follow the commands
        pool = [key for plan in commands for key in plan[4]]
        if pool and any(plan[0] == "stall" for plan in plans):
            for index in range(40):
                self.lookup(*pool[index * len(pool) // 40])
        w.focus_keys = []
        w.sync()
        if sweep:
            self.sweep(list(self.specs.values()))
        return outcomes


SEED_CHAIN_DELETE = 0x5EED0301


def moved_by(outcome, twin, number):
    return twin.rules[number].base - outcome.moved[number][0]


# deletes and new inserts of blocks that a move chain is carrying

def case_chain_delete(seed=SEED_CHAIN_DELETE):
    s = HazardScenario("deletes of blocks that an insert's move chain carries, nearest, middle and farthest", seed)
    w = s.writer
    s.layout({0: (0, 0), 1: (1, 1), 2: (2, 2), 3: (3, 3)})
    s.packed(0, 0, 1023, 40, 30)
    for number in range(1044, 1500, 40):
        s.add(Spec(1, number, shaped(30, number)))
    for number in range(1530, 2048, 30):
        s.add(Spec(1, number, shaped(30, number)))
    s.packed(2, 2048, 3071, 32, 30)
    s.packed(3, 3072, 4095, 32, 24)
    w.sync()

    w.comment("upward chain of five blocks, then the nearest, the farthest and a middle block deleted")
    new = Spec(0, 520, shaped(60, 1), group=540)
    outcome, twin = s.trial(new)
    if sorted(outcome.moved) != [540, 580, 620, 660, 700] or moved_by(outcome, twin, 700) >= 30:
        raise AssertionError("rule 520 does not move five blocks up, the last in part")
    s.later_add(new)
    s.later_remove(0, 540)
    s.later_remove(0, 700)
    s.later_remove(0, 620)
    s.later_add(Spec(0, 620, shaped(12, 3)))
    s.later_add(Spec(0, 700, shaped(60, 5)))
    s.later_add(Spec(0, 540, shaped(30, 7)), dev.ST_OK)
    s.run()

    w.comment("downward chain, then the block of the previous rule and the farthest block deleted and "
              "inserted again")
    new = Spec(1, 1505, shaped(40, 2), group=1484)
    outcome, twin = s.trial(new)
    if not outcome.moved or any(moved_by(outcome, twin, n) >= 0 for n in outcome.moved):
        raise AssertionError("rule 1505 does not move blocks down only")
    farthest = min(outcome.moved)
    s.later_add(new)
    s.later_remove(1, 1484)
    s.later_remove(1, farthest)
    s.later_add(Spec(1, 1484, shaped(40, 9), group=1483))
    s.later_add(Spec(1, farthest, shaped(36, 11)))
    s.run()

    w.comment("shortfall split over both sides, then one block on each side deleted and replaced")
    new = Spec(2, 2570, shaped(60, 4), group=2576)
    outcome, twin = s.trial(new)
    ups = [n for n in outcome.moved if moved_by(outcome, twin, n) > 0]
    downs = [n for n in outcome.moved if moved_by(outcome, twin, n) < 0]
    if not ups or not downs:
        raise AssertionError("rule 2570 does not move blocks both ways")
    s.later_add(new)
    s.later_remove(2, min(ups))
    s.later_remove(2, max(downs))
    s.later_add(Spec(2, min(ups), shaped(30, 13)))
    s.later_add(Spec(2, max(downs), shaped(45, 15)), dev.ST_FULL)
    s.later_add(Spec(2, max(downs), shaped(30, 15)))
    s.run()

    w.comment("a second insert whose chain carries the block of the first, which is then deleted")
    first = Spec(3, 3550, shaped(40, 6), group=3568)
    second = Spec(3, 3560, shaped(40, 8), group=3550)
    s.later_add(first)
    outcome, twin = s.trial(second)
    if 3550 not in outcome.moved:
        raise AssertionError("rule 3560 does not move rule 3550")
    nearest = max(n for n in outcome.moved if n != 3550)
    s.later_add(second)
    s.later_remove(3, 3550)
    s.later_remove(3, nearest)
    s.later_add(Spec(3, 3550, shaped(8, 5)))
    s.later_add(Spec(3, nearest, shaped(60, 3)))
    s.run()

    w.comment("the four chains again at once with the completion port held")
    s.later_port("hold", 2500)
    s.later_add(Spec(0, 521, shaped(60, 17), group=540))
    s.later_remove(0, 540)
    s.later_add(Spec(1, 1506, shaped(40, 19), group=1484))
    s.later_remove(1, 1484)
    s.later_remove(2, 2570)
    s.later_add(Spec(2, 2571, shaped(60, 21)))
    s.later_add(Spec(3, 3553, shaped(30, 23)))
    s.later_remove(3, 3560)
    s.later_remove(2, 2571)
    s.run()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_SAME_RULE = 0x5EED0302


# one rule number inserted, deleted and inserted again while the earlier commands are still in flight

def case_same_rule(seed=SEED_SAME_RULE):
    s = HazardScenario("one rule number inserted and deleted back to back, with and without move chains", seed)
    w = s.writer
    s.layout({0: (0, 0), 1: (1, 1)})
    s.packed(0, 0, 1023, 32, 24)
    s.packed(1, 1024, 2047, 32, 24)
    w.sync()

    w.comment("an insert with a move chain, its delete, and the number inserted again at once")
    new = Spec(0, 500, shaped(60, 1), group=528)
    if not s.trial(new)[0].moved:
        raise AssertionError("rule 500 moves nothing")
    s.later_add(new)
    s.later_remove(0, 500)
    s.later_add(Spec(0, 500, shaped(12, 3), group=528))
    s.later_remove(0, 464)
    s.later_add(Spec(0, 500, shaped(4, 5)), dev.ST_EXISTS)
    s.later_add(Spec(0, 465, shaped(40, 7), group=496))
    s.run()

    w.comment("EXISTS and NOT_FOUND decided against the command just before")
    s.later_add(Spec(0, 700, shaped(30, 9)))
    s.later_add(Spec(0, 700, shaped(8, 11)), dev.ST_EXISTS)
    s.later_remove(0, 700)
    s.later_remove(0, 700, dev.ST_NOT_FOUND)
    s.later_add(Spec(0, 700, shaped(40, 13), group=720))
    s.later_remove(0, 700)
    s.later_add(Spec(0, 700, shaped(1, 15), group=720))
    s.run()

    w.comment("a present rule deleted and inserted again at once, larger, so that it moves its neighbours")
    for number, size, group in ((144, 60, 176), (176, 90, 208), (144, 1, 144), (176, 24, 176)):
        s.later_remove(0, number)
        s.later_add(Spec(0, number, shaped(size, number + size), group=group))
    s.run()

    w.comment("insert and delete of one number with a growing distance between their headers")
    for cycles in (0, 6, 7, 8, 9, 10, 12, 14, 17, 21, 26, 33, 41, 60, 100, 180):
        s.later_add(Spec(1, 1300, shaped(6, cycles), group=1328))
        s.later_port("idle", cycles)
        s.later_remove(1, 1300)
    s.run()
    for cycles in (0, 7, 8, 10, 14, 21, 33, 60, 180, 400):
        s.later_add(Spec(1, 1500, shaped(60, cycles), group=1520))
        s.later_port("idle", cycles)
        s.later_remove(1, 1500)
        s.later_port("idle", cycles // 2)
        s.later_add(Spec(1, 1500, shaped(2, cycles)))
        s.later_remove(1, 1488)
        s.later_add(Spec(1, 1488, shaped(24, cycles)))
        s.later_remove(1, 1500)
    s.run()

    w.comment("an insert refused FULL, the delete of its number, and the number taken by a rule that fits")
    s.later_add(Spec(1, 1210, shaped(900 - 4 * 30, 1)), dev.ST_FULL)
    s.later_remove(1, 1210, dev.ST_NOT_FOUND)
    s.later_add(Spec(1, 1210, shaped(120, 3), group=1232))
    s.later_remove(1, 1210)
    s.run()

    w.comment("the same churn of one number with the completion port held")
    s.later_port("hold", 3000)
    for turn in range(3):
        s.later_add(Spec(0, 300, shaped(60, turn), group=304))
        s.later_remove(0, 300)
        s.later_add(Spec(0, 300, shaped(8, turn), group=304))
        s.later_add(Spec(0, 300, shaped(8, turn)), dev.ST_EXISTS)
        s.later_remove(0, 300)
    s.run()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_GAP_SIDES = 0x5EED0303


# inserts that take one free run from both of its ends before the first of them is committed

def case_gap_sides(seed=SEED_GAP_SIDES):
    s = HazardScenario("inserts on both sides of one free run, then inserts that need the entries just taken", seed)
    w = s.writer
    s.layout({0: (0, 0), 1: (1, 1)})
    for number, size in ((20, 12), (100, 30), (400, 30), (700, 30), (1000, 20)):
        s.add(Spec(0, number, shaped(size, number)))
    s.add(Spec(1, 1480, shaped(870, 1)))
    s.add(Spec(1, 2047, shaped(16, 2)))
    w.sync()

    def placed(outcome, twin, number):
        rule = twin.rules[number]
        return rule.base, rule.end

    w.comment("rules at both ends of the run between rules 100 and 400, one that fills the rest exactly, and two "
              "that need a move")
    s.later_add(Spec(0, 101, shaped(60, 101), group=400))
    s.later_add(Spec(0, 399, shaped(60, 399)))
    middle = Spec(0, 250, shaped(150, 250))
    outcome, twin = s.trial(middle)
    if placed(outcome, twin, 101)[0] != 115 or placed(outcome, twin, 399)[1] != 384:
        raise AssertionError("rules 101 and 399 are not at the ends of the run")
    if outcome.moved or placed(outcome, twin, 250) != (175, 324):
        raise AssertionError("rule 250 does not fill the middle of the run")
    s.later_add(middle)
    s.later_add(Spec(0, 251, shaped(1, 251)))
    s.later_add(Spec(0, 398, shaped(4, 398)))
    s.run()

    w.comment("both rules at the ends deleted, and a larger rule placed at once over the entries of the first")
    s.later_remove(0, 101)
    s.later_remove(0, 399)
    new = Spec(0, 102, shaped(120, 3))
    if not s.trial(new)[0].moved:
        raise AssertionError("rule 102 moves nothing")
    s.later_add(new)
    s.later_add(Spec(0, 399, shaped(30, 5)))
    s.run()

    w.comment("three inserts in one run, the last needing the entries that the first two took")
    s.later_add(Spec(0, 701, shaped(120, 9)))
    s.later_add(Spec(0, 999, shaped(120, 11), group=1000))
    middle = Spec(0, 850, shaped(60, 13), group=999)
    outcome, twin = s.trial(middle)
    if not {701, 999} & set(outcome.moved):
        raise AssertionError("rule 850 moves neither rule 701 nor rule 999")
    s.later_add(middle)
    s.later_add(Spec(0, 851, shaped(12, 15), group=999))
    s.run()

    w.comment("a rule that fills the last run of the region, then one whose chain moves it down at once, then "
              "the region refilled exactly")
    outcome, twin = s.trial(Spec(1, 1950, shaped(117, 1)))
    if outcome.status != dev.ST_OK or outcome.moved or placed(outcome, twin, 1950) != (1915, 2031):
        raise AssertionError("rule 1950 does not fill the run below rule 2047")
    s.later_add(Spec(1, 1950, shaped(117, 1), group=2047))
    follower = Spec(1, 2000, shaped(8, 3), group=2047)
    if 1950 not in s.trial(follower)[0].moved:
        raise AssertionError("rule 2000 does not move rule 1950")
    s.later_add(follower)
    s.run()
    s.later_remove(1, 1950)
    s.later_add(Spec(1, 1481, shaped(100, 5)))
    s.later_add(Spec(1, 1482, shaped(32, 7)), dev.ST_FULL)
    s.later_add(Spec(1, 1482, shaped(30, 7)))
    s.later_add(Spec(1, 1483, shaped(1, 7)), dev.ST_FULL)
    s.run()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_FULL_PAIR = 0x5EED0304


# a region with no free entry, then refusals, deletes and inserts that need exactly the entries freed

def case_full_pair(seed=SEED_FULL_PAIR):
    s = HazardScenario("a region with no free entry, with FULL decided against the delete just before or after", seed)
    w = s.writer
    s.layout({0: (0, 0)})
    s.packed(0, 0, 1023, 32, 32)

    def full():
        if w.device.free(0) != 0:
            raise AssertionError("region of profile 0 has %d free entries" % w.device.free(0))

    full()
    w.comment("an insert refused FULL, then a delete, then the same insert and one that fills the rest")
    s.later_add(Spec(0, 100, shaped(4, 1), group=144), dev.ST_FULL)
    s.later_remove(0, 112)
    s.later_add(Spec(0, 100, shaped(4, 1), group=144))
    s.later_add(Spec(0, 101, shaped(28, 3)))
    s.later_add(Spec(0, 102, shaped(1, 5)), dev.ST_FULL)
    s.run()
    full()

    w.comment("a delete, then a rule far from the freed entries that moves them over a dozen blocks")
    new = Spec(0, 700, shaped(32, 7))
    s.later_remove(0, 304)
    outcome, _ = s.trial(new)
    if len(outcome.moved) < 10:
        raise AssertionError("rule 700 moves %d blocks" % len(outcome.moved))
    s.later_add(new)
    s.later_add(Spec(0, 701, shaped(1, 9)), dev.ST_FULL)
    s.later_remove(0, 700)
    s.later_add(Spec(0, 304, shaped(32, 11)))
    s.run()
    full()

    w.comment("two deletes, EXISTS and the delete of the rule between them, and one rule that needs the entries "
              "of all three")
    s.later_remove(0, 496)
    s.later_remove(0, 560)
    s.later_add(Spec(0, 528, shaped(64, 13)), dev.ST_EXISTS)
    s.later_remove(0, 528)
    s.later_add(Spec(0, 528, shaped(96, 13)))
    s.later_add(Spec(0, 529, shaped(1, 15)), dev.ST_FULL)
    s.run()
    full()

    w.comment("a delete, a long insert, a second delete, and a rule that needs what both left")
    s.later_remove(0, 48)
    s.later_add(Spec(0, 881, shaped(24, 17)))
    s.later_remove(0, 976)
    s.later_add(Spec(0, 401, shaped(40, 19)))
    s.later_add(Spec(0, 402, shaped(1, 21)), dev.ST_FULL)
    s.run()
    full()

    w.comment("EXISTS, the delete of that rule, and the number inserted again larger by the free entries")
    s.later_remove(0, 656)
    s.later_add(Spec(0, 624, shaped(1, 23)), dev.ST_EXISTS)
    s.later_remove(0, 624)
    s.later_add(Spec(0, 624, shaped(64, 25)))
    s.later_add(Spec(0, 625, shaped(1, 25)), dev.ST_FULL)
    s.run()
    full()

    w.comment("the same pairs with the completion port held")
    s.later_port("hold", 2500)
    for turn, number in enumerate((208, 784, 16)):
        s.later_add(Spec(0, number + 1, shaped(2, turn)), dev.ST_FULL)
        s.later_remove(0, number)
        s.later_add(Spec(0, number + 1, shaped(2, turn)))
        s.later_add(Spec(0, number, shaped(30, turn)))
        s.later_add(Spec(0, number + 2, shaped(1, turn)), dev.ST_FULL)
    s.run()
    full()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_PROFILES = 0x5EED0305


# move chains of four profiles in flight together, with both output ports held

def case_profiles(seed=SEED_PROFILES):
    s = HazardScenario("move chains of four profiles interleaved, with the completion and result ports held", seed)
    w = s.writer
    rng = s.rng
    s.layout({0: (0, 1), 1: (2, 3), 2: (4, 5), 3: (6, 7)})
    for profile in range(4):
        s.packed(profile, 2048 * profile, 2048 * profile + 2047, 32, 30, variant=profile)
    w.sync()

    def chain_insert(profile, size, numbers):
        """An absent number whose insert moves blocks, the blocks next to the region end first."""
        low = 2048 * profile
        for _ in range(200):
            number = rng.choice(numbers) if numbers else rng.randrange(low, low + 2048)
            if number in s.specs or any(kind == "add" and item.number == number for kind, item, _ in s.steps):
                continue
            spec = Spec(profile, number, shaped(size, number))
            outcome, _ = s.trial(spec)
            if outcome.status == dev.ST_OK and outcome.moved:
                s.later_add(spec)
                return sorted(outcome.moved)
        raise AssertionError("no insert with a move chain in profile %d" % profile)

    w.comment("each profile in turn: an insert with a move chain, then a delete of a block it carries")
    for turn in range(3):
        if turn == 1:
            s.later_port("hold", 2500)
        if turn == 2:
            s.later_port("stall", 600)
        carried = {}
        for profile in rng.sample(range(4), 4):
            ends = [2048 * profile + offset for offset in (2000, 2030, 2040, 10, 20)]
            carried[profile] = chain_insert(profile, rng.choice((30, 45, 60)), ends if turn == 0 else None)
        for profile in rng.sample(range(4), 4):
            s.later_remove(profile, rng.choice(carried[profile]))
        s.run(limit=3)

    w.comment("the same with the ports held together and deletes first, so that the inserts fill the freed entries")
    s.later_port("hold", 1500)
    s.later_port("stall", 300)
    for profile in range(4):
        victims = rng.sample(sorted(n for n in s.specs if s.specs[n].profile == profile), 2)
        for number in victims:
            s.later_remove(profile, number)
    for profile in (3, 1, 2, 0):
        chain_insert(profile, 60, None)
        chain_insert(profile, 30, None)
    s.run(limit=3)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_RESET_SWEEP = 0x5EED0306

# lookups streamed after the commands, each turn longer, so that the reset falls later in the chain
RESET_SWEEP = (1, 4, 9, 16, 30, 50, 80, 120, 170, 240, 330, 440, 570, 730, 920, 1150, 1420, 1740, 2100, 2500,
               2950, 3450, 4000, 4700, 5500, 6500)


# reset at a sweep of cycles across an insert's move chain and the commands queued behind it

def case_reset_sweep(seed=SEED_RESET_SWEEP):
    s = HazardScenario("reset at a sweep of cycles across a move chain and the commands queued behind it", seed)
    w = s.writer
    regions = {0: (0, 0), 1: (1, 1)}
    layout = [Spec(0, number, shaped(40, number)) for number in range(24, 1024, 48)]
    layout += [Spec(1, number, shaped(20, number)) for number in range(1074, 2048, 100)]
    chain = Spec(0, 500, shaped(60, 1), group=504)
    flight = [chain, Spec(0, 610, shaped(30, 3)), Spec(1, 1300, shaped(90, 5)), Spec(0, 30, shaped(6, 7))]
    s.layout(regions)
    s.keys(layout + flight, limit=6)

    for turn, length in enumerate(RESET_SWEEP):
        held = turn % 4 == 2
        stalled = turn % 4 == 3
        if stalled:
            w.comment("turn %d: reset %d cycles into a result-port stall that holds 15 lookups" % (turn, length))
        else:
            w.comment("turn %d: reset after %d streamed lookups%s" % (
                turn, length, ", completions held" if held else ""))
        if turn:
            s.layout(regions)
        for spec in layout:
            s.add(spec)
        w.sync()
        if held:
            w.hold(100000)
        if stalled:
            w.stall(length + 1000)
        outcome = s.add(chain)
        if turn == 0:
            w.comment("rule 500 moves %d blocks with %d entry moves" % (len(outcome.moved), outcome.moves))
        s.remove(0, sorted(outcome.moved)[len(outcome.moved) // 2])
        s.add(flight[1])
        s.add(flight[2])
        s.remove(0, 504)
        # the reset waits until every command has been offered, and the fifth header waits for the first
        # completion, so three more commands go only ahead of the long streams
        if length >= 2500 and not held and not stalled:
            s.add(flight[3])
            s.remove(0, 610)
            s.remove(1, 1274)
        if stalled:
            # no more lookups than the limit and the one offered, so that the reset need not wait for them
            w.stream(16)
            w.idle(length)
        else:
            w.stream(length)
        w.reset(1 + turn % 3)
        s.specs = {}

        w.comment("a transfer on every port in the first cycle out of reset")
        w.cfg(prf(3, dev.PRF_BUDGET), 100 + turn)
        w.rd(dev.REG_CMD_OK)
        s.lookup(0, chain.probes()[0])
        s.add(Spec(0, 500, shaped(4, 1)), dev.ST_PROFILE)
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_ERROR, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES,
                        prf(0, dev.PRF_CTRL), prf(3, dev.PRF_BUDGET)):
            w.rd(address)
        w.sync()

        w.comment("same settings again, nothing of the old table matches and rules are placed as in an empty table")
        s.layout(regions)
        for spec in layout[::4] + flight:
            for words in spec.probes(2):
                s.lookup(spec.profile, words)
        w.sync()
        s.remove(0, 500, dev.ST_NOT_FOUND)
        outcome = s.add(chain)
        if outcome.moves:
            raise AssertionError("rule 500 moves entries in an empty table")
        s.sweep([chain])
        s.remove(0, 500)
        s.disable(0)
        s.disable(1)
        w.sync()
    return s


SEED_SOAK = (0x5EED0307, 0x5EED0308, 0x5EED030A)
SOAK_SIZES = (1, 2, 4, 6, 8, 9, 10, 12, 15, 16, 20, 24, 30, 40, 60, 90)
SOAK_WEIGHTS = (3, 3, 3, 3, 3, 2, 2, 3, 2, 2, 3, 3, 3, 2, 2, 1)


# random commands on three nearly full regions, weighted toward the rules that the last commands touched

SOAK_REGIONS = ({0: (0, 0), 1: (1, 2), 2: (3, 3)}, {0: (0, 1), 1: (2, 3), 2: (4, 5), 3: (6, 7)})


def case_soak(seed, regions=SOAK_REGIONS[0], fill=0.9, commands=360, chunk=45):
    s = HazardScenario("random overlapped commands on nearly full regions, seed %#x" % seed, seed)
    w = s.writer
    rng = s.rng
    s.layout(regions)
    twin = clone(w.device)

    def size():
        return rng.choices(SOAK_SIZES, weights=SOAK_WEIGHTS)[0]

    def spec_of(profile, number, group=None):
        return Spec(profile, number, shaped(size(), rng.randrange(64)), group=group)

    def bounds(profile):
        return twin.profiles[profile].region

    def absent(profile):
        low, high = bounds(profile)
        while True:
            number = rng.randint(low, high)
            if number not in twin.rules:
                return number

    def plan(kind, item):
        if kind == "add":
            outcome = twin.command(rule_beats(item))
            s.later_add(item, outcome.status)
        else:
            outcome = twin.command(dev.delete_beats(*item))
            s.later_remove(item[0], item[1], outcome.status)
        return outcome

    w.comment("regions filled to about %d%%" % round(100 * fill))
    for profile, (first, last) in regions.items():
        target = fill * 1024 * (last - first + 1)
        low, high = bounds(profile)
        while (high - low + 1) - twin.free(profile) < target:
            spec = spec_of(profile, absent(profile))
            if spec.count <= twin.free(profile):
                plan("add", spec)
    s.run(limit=2, sweep=False)
    twin = clone(w.device)

    last = None
    for turn in range(commands):
        profile = rng.choices((0, 1, 2, 3), weights=(4, 5, 4, 1 if 3 not in regions else 4))[0]
        draw = rng.random()
        mine = list(twin.order[profile])
        if profile not in regions:
            kind, number = "remove", rng.randrange(8192)
            outcome = plan(kind, (3, number))
        elif draw < 0.05:
            # refusals that need no table state, between the commands that do
            low, high = bounds(profile)
            number = absent(profile)
            outside = rng.choice([n for n in (low - 1, high + 1) if 0 <= n < dev.NUM_ENTRIES])
            beats = rng.choice((
                dev.delete_beats(profile, outside),
                dev.insert_beats(profile, outside, [(1, 2), (3, 4), (0, 0)], 1),
                dev.insert_beats(profile, number, [(9, 8), (0, 65535), (0, 0)], 2),
                dev.insert_beats(profile, number, [(1, 2), (3, 4), (0, 0)], 3)[:6],
                dev.delete_beats(profile, number) + [0],
                [dev.header_beat(rng.choice((0, 3, 15)), profile, number)],
            ))
            s.later_raw(beats, twin.command(beats).status)
            kind, outcome = "raw", None
        elif last is not None and last[0] == profile and draw < 0.3:
            # the rule that the last command inserted, deleted or moved
            _, previous, moved = last
            choice = rng.random()
            if moved and choice < 0.4:
                kind, number = "remove", rng.choice(moved)
                outcome = plan(kind, (profile, number))
            elif previous in twin.rules and choice < 0.7:
                kind, number = "remove", previous
                outcome = plan(kind, (profile, number))
            else:
                kind, number = "add", previous
                outcome = plan(kind, spec_of(profile, number))
        elif mine and (draw < 0.55 or twin.free(profile) < 30):
            kind, number = "remove", rng.choice(mine)
            outcome = plan(kind, (profile, number))
        elif draw < 0.6:
            kind, number = "remove", absent(profile)
            outcome = plan(kind, (profile, number))
        else:
            kind, number = "add", absent(profile)
            above = [n for n in mine if n > number]
            group = above[0] if above and rng.random() < 0.3 else None
            outcome = plan(kind, spec_of(profile, number, group))
        if kind != "raw":
            last = (profile, number, sorted(outcome.moved))
        port = rng.random()
        if port < 0.02:
            s.later_port("hold", rng.randrange(200, 2500))
        elif port < 0.04:
            # the testbench times the results after one stall per run
            if not any(kind == "stall" for kind, _, _ in s.steps):
                s.later_port("stall", rng.randrange(20, 400))
        elif port < 0.07:
            s.later_port("idle", rng.randrange(1, 60))
        if turn % chunk == chunk - 1:
            s.run(limit=3, sweep=False)
            twin = clone(w.device)
    if s.steps:
        s.run(limit=3, sweep=False)

    # a rule that shares its group with a lower-numbered one can be shadowed whole, so only the rest
    # must be reached
    shadowed = {spec.number for spec in s.specs.values()
                if any(other.group == spec.group and other.profile == spec.profile and other.number < spec.number
                       for other in s.specs.values())}
    s.sweep([spec for spec in s.specs.values() if spec.number not in shadowed])
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_MOVE_EVERY_CYCLE = 0x5EED0309

# displacements of the watched block, around its size of 60 entries
WATCHED_MOVES = (1, 59, 60, 61, 2, 30)


# one block moved up and down by chosen displacements while every lookup is aimed at it

def watched_moves(s, watched, turns, hold=0, keys=False):
    w = s.writer
    profile = watched.profile
    offset = watched.number - 500
    # the block below is larger than any shortfall, so a downward split never costs less
    for spec in (Spec(profile, offset + 400, shaped(120, 2)), watched, Spec(profile, offset + 990, shaped(400, 3)),
                 Spec(profile, offset + 1023, shaped(30, 4))):
        s.add(spec)
    w.sync()
    if keys:
        s.keys([watched])

    def gap(below, above):
        rules = w.device.rules
        return rules[offset + above].base - rules[offset + below].end - 1

    def moved(outcome, distance):
        old = outcome.moved.get(offset + 500)
        if old is None or w.device.rules[offset + 500].base - old[0] != distance:
            raise AssertionError("rule %d is not moved by %+d" % (offset + 500, distance))

    for turn, distance in enumerate(turns):
        w.comment("rule %d moved up by %d, then down by %d" % (offset + 500, distance, distance))
        if turn == 2:
            w.stall(400)
        if turn == 3 and hold:
            w.hold(hold)
        outcomes = []
        filler = 0
        while True:
            try:
                ranges = shaped(gap(400, 500) - filler + distance, turn)
                break
            except ValueError:
                filler += 1
        if filler:
            outcomes.append(s.add(Spec(profile, offset + 410, shaped(filler, turn))))
        outcomes.append(s.add(Spec(profile, offset + 450, ranges, group=offset + 500)))
        moved(outcomes[-1], distance)
        outcomes.append(s.remove(profile, offset + 450))
        if filler:
            outcomes.append(s.remove(profile, offset + 410))
        filler = 0
        while True:
            try:
                ranges = shaped(gap(500, 990) + distance, turn)
                break
            except ValueError:
                filler += 1
                s.add(Spec(profile, offset + 980 - filler, shaped(1, filler)))
        outcomes.append(s.add(Spec(profile, offset + 700, ranges)))
        moved(outcomes[-1], -distance)
        outcomes.append(s.remove(profile, offset + 700))
        for index in range(filler):
            outcomes.append(s.remove(profile, offset + 979 - index))
        s.stream_for(outcomes)
        w.sync()
    s.sweep(list(s.specs.values()))


def case_move_every_cycle(seed=SEED_MOVE_EVERY_CYCLE):
    s = HazardScenario("one block moved by 1, m - 1, m, m + 1 and other entries, looked up in every cycle", seed)
    w = s.writer
    s.layout({0: (0, 0)})
    watched_moves(s, Spec(0, 500, shaped(60, 1)), WATCHED_MOVES, hold=1500, keys=True)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_EXPANDER = 0x5EED030B

# prefix ranges whose strings are few but whose recursion runs through every level
DEEP = {1: (32767, 32767), 2: (32767, 32768), 4: (32765, 32770), 30: (1, 65534)}


# inserts whose counting pass outlasts the writes of the rule before, mixed with refusals decided after it

def case_expander(seed=SEED_EXPANDER):
    s = HazardScenario("rules of few entries and long counting passes, with EXISTS, FULL and BUDGET behind them",
                       seed)
    w = s.writer
    rng = s.rng
    s.setup(0, 0, 0, WIDE_FIELDS, WIDE_SELECTS, budget=65535)
    s.setup(1, 1, 1, WIDE_FIELDS, WIDE_SELECTS)
    w.sync()

    def deep(profile, number, counts, group=None):
        return WideSpec(profile, number, [DEEP[count] for count in counts], group=group)

    for number in range(20, 1024, 40):
        s.add(deep(0, number, (4, 4, 2)))
    for number in range(1044, 2048, 80):
        s.add(deep(1, number, (2, 4, 2)))
    w.sync()

    def absent(profile):
        low = 1024 * profile
        while True:
            number = rng.randrange(low, low + 1024)
            if number not in s.specs and all(kind != "add" or item.number != number for kind, item, _ in s.steps):
                return number

    for turn in range(2):
        w.comment("run %d: one to eight entries each, refusals after long counts, deletes of the new rules%s" % (
            turn, ", completions held" if turn else ""))
        if turn:
            s.later_port("hold", 2000)
        added = []
        for step in range(40):
            kind = step % 5
            if kind in (0, 2):
                number = absent(0)
                counts = rng.choice(((1, 1, 1), (2, 1, 1), (2, 2, 1), (2, 2, 2), (4, 2, 1), (1, 4, 2)))
                above = [n for n in sorted(s.specs) if n > number and s.specs[n].profile == 0]
                shared = above and counts == (1, 1, 1)
                s.later_add(deep(0, number, counts, group=above[0] if shared else None))
                added.append(number)
            elif kind == 1:
                present = [n for n in s.specs if s.specs[n].profile == 0]
                s.later_add(deep(0, rng.choice(present), (30, 30, 2)), dev.ST_EXISTS)
            elif kind == 3:
                s.later_add(deep(0, absent(0), (30, 30, 2)), dev.ST_FULL)
                s.later_add(deep(1, absent(1), (30, 30, 2)), dev.ST_BUDGET)
            else:
                s.later_remove(0, added.pop(rng.randrange(len(added))))
        s.later_add(deep(0, absent(0), (4, 4, 2)))
        s.run()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


SEED_DELETE_BURST = 0x5EED030C


# deletes back to back, whose commit changes need no write slot, then the numbers refilled at once

def case_delete_burst(seed=SEED_DELETE_BURST):
    s = HazardScenario("bursts of deletes and NOT_FOUND refusals, then the freed numbers inserted again", seed)
    w = s.writer
    rng = s.rng
    s.layout({0: (0, 1), 1: (2, 2)})
    s.packed(0, 0, 2047, 32, 20)
    s.packed(1, 2048, 3071, 64, 12)
    w.sync()

    for turn in range(3):
        w.comment("burst %d: deletes of both profiles in a random order%s" % (
            turn, ", completions held" if turn == 1 else ""))
        if turn == 1:
            s.later_port("hold", 1200)
        victims = rng.sample(sorted(s.specs), 40)
        for number in victims:
            spec = s.specs[number]
            s.later_remove(spec.profile, number)
            if rng.random() < 0.2:
                s.later_remove(spec.profile, number, dev.ST_NOT_FOUND)
        s.run(limit=2)

        w.comment("the same numbers inserted again, larger, with a delete of another rule after every fifth")
        removed = set(victims)
        for index, number in enumerate(victims):
            profile = 0 if number < 2048 else 1
            s.later_add(Spec(profile, number, shaped(rng.choice((8, 20, 30, 40)), index)))
            if index % 5 == 4:
                other = rng.choice([n for n in s.specs if n not in removed and s.specs[n].profile == profile])
                removed.add(other)
                s.later_remove(profile, other)
        s.run(limit=2)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


HAZARD_CASES = {
    "hazard_delete_burst": case_delete_burst,
    "hazard_expander": case_expander,
    "hazard_move_every_cycle": case_move_every_cycle,
    "hazard_soak_s1": lambda seed=SEED_SOAK[0]: case_soak(seed),
    "hazard_soak_s2": lambda seed=SEED_SOAK[1]: case_soak(seed),
    "hazard_soak_s3": lambda seed=SEED_SOAK[2]: case_soak(seed, SOAK_REGIONS[1], 0.94, 300),
    "hazard_reset_sweep": case_reset_sweep,
    "hazard_profiles": case_profiles,
    "hazard_full_pair": case_full_pair,
    "hazard_gap_sides": case_gap_sides,
    "hazard_same_rule": case_same_rule,
    "hazard_chain_delete": case_chain_delete,
}

# write slots of up to one entry per bank, in regions of every size

SEED_SLOT_FULL = 0x5EED0401
SEED_SLOT_BLOCK = 0x5EED0402
SEED_SLOT_WRAP = 0x5EED0403
SEED_SLOT_EDGES = 0x5EED0404
SEED_SLOT_RESET = 0x5EED0405
SEED_SLOT_LARGEST = 0x5EED0406
SEED_SLOT_SPACING = 0x5EED0407
SEED_SLOT_REGIONS = 0x5EED0408


def banks_of(regions, profile):
    first, last = regions[profile]
    return last - first + 1


def bounds_of(regions, profile):
    first, last = regions[profile]
    return 1024 * first, 1024 * (last + 1) - 1


def clear_profiles(s, regions):
    """Every rule of the regions deleted and the profiles disabled, so that the next layout is taken."""
    w = s.writer
    for number in sorted(s.specs):
        s.remove(s.specs[number].profile, number)
    w.sync()
    for profile in regions:
        s.disable(profile)
    w.sync()


# a rule of b entries, a move of exactly b entries, and rules of 2b and b + 1 entries

def case_slot_full(seed=SEED_SLOT_FULL):
    s = HazardScenario("slots that write every bank of the region, in regions of every size from 1 to 8 banks", seed)
    w = s.writer
    layouts = ({0: (0, 4), 1: (5, 7)}, {0: (0, 7)}, {0: (0, 6), 1: (7, 7)}, {0: (0, 1), 1: (2, 7)},
               {0: (0, 3), 1: (4, 7)})
    for regions in layouts:
        w.comment("regions %s" % ", ".join("profile %d of %d banks" % (p, banks_of(regions, p)) for p in regions))
        s.layout(regions)
        pairs = {}
        for profile in regions:
            low, _ = bounds_of(regions, profile)
            # the rule two numbers up is raised to the end of the one below, so no position lies between them
            below = Spec(profile, low + 300, shaped(12, profile))
            above = Spec(profile, low + 302, shaped(40, profile + 1))
            s.add(below)
            s.add(above)
            pairs[profile] = (below, above)
        w.sync()
        for profile in regions:
            banks = banks_of(regions, profile)
            low, high = bounds_of(regions, profile)
            below, above = pairs[profile]
            s.later_add(Spec(profile, low, shaped(banks, 1)))
            s.later_add(Spec(profile, high, shaped(2 * banks, 2)))
            s.later_add(Spec(profile, low + 100, shaped(banks + 1, 3)))
            new = Spec(profile, low + 301, shaped(banks, 4), group=above.number)
            outcome, twin = s.trial(new)
            if moved_by(outcome, twin, above.number) != banks or outcome.moves != banks:
                raise AssertionError("rule %d does not move rule %d by %d" % (new.number, above.number, banks))
            s.later_add(new)
            s.later_add(Spec(profile, low + 600, shaped(2 * banks, 5)))
        s.run()
        clear_profiles(s, regions)
    return s


# a block larger than the region's bank count moved up and down by less and by more than its size

def case_slot_block_move(seed=SEED_SLOT_BLOCK):
    s = HazardScenario("a block of 60 entries moved by 1 to 61 entries in regions of three and five banks", seed)
    w = s.writer
    regions = {0: (0, 2), 1: (3, 7)}
    s.layout(regions)
    # the watched blocks sit at the top of their region, so nothing is free above the block over them.
    # Streams draw on every pool key, so the keys of both blocks are made before any command.
    watched = [Spec(profile, bounds_of(regions, profile)[1] - 523, shaped(60, 1)) for profile in regions]
    s.keys(watched)
    for spec in watched:
        banks = banks_of(regions, spec.profile)
        watched_moves(s, spec, (1, banks - 1, banks, banks + 1, 59, 60, 61, 2 * banks + 1))
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


def covers(first, second):
    return all(a[0] <= b[0] and b[1] <= a[1] for a, b in zip(first.ranges[:2], second.ranges[:2]))


def hidden(specs, new):
    """True when a new rule covers a later rule of its group, or an earlier rule of its group covers it."""
    for spec in specs:
        if spec.profile != new.profile or spec.group != new.group or spec.number == new.number:
            continue
        if covers(new, spec) if spec.number > new.number else covers(spec, new):
            return True
    return False


# move chains whose blocks start and end in the middle of a row of the region

def case_slot_wrap(seed=SEED_SLOT_WRAP):
    s = HazardScenario("move chains of blocks that wrap across the rows of regions of five and three banks", seed)
    w = s.writer
    rng = s.rng
    regions = {0: (0, 4), 1: (5, 7)}
    s.layout(regions)
    for profile in regions:
        low, high = bounds_of(regions, profile)
        # blocks of 12 entries every 13 numbers leave one free position between neighbours
        s.packed(profile, low + 40, low + 900, 13, 12, variant=profile)
    w.sync()
    for turn in range(4):
        for profile in regions:
            banks = banks_of(regions, profile)
            low, _ = bounds_of(regions, profile)
            present = sorted(n for n in s.specs if s.specs[n].profile == profile and n < low + 880)

            # draw again when the insert moves too few blocks, or when it and a rule of its group hide one
            # another from every lookup, because the sweep after the run needs every rule found
            for _ in range(100):
                start = rng.choice(present[2:-10])
                size = rng.choice((5, 7, 9, 11)) + turn
                new = Spec(profile, start + 1, shaped(size, turn), group=present[present.index(start) + 1])
                outcome, _ = s.trial(new)
                bases = {old[0] % banks for old in outcome.moved.values()}
                if len(outcome.moved) >= 3 and len(bases) >= 2 and not hidden(s.specs.values(), new):
                    break
            else:
                raise AssertionError("no insert of profile %d moves three blocks at two row offsets with every rule "
                                     "found" % profile)
            w.comment("rule %d of %d entries moves %d blocks in a region of %d banks" % (
                new.number, new.count, len(outcome.moved), banks))
            s.later_add(new)
            if turn % 2:
                s.later_remove(profile, sorted(outcome.moved)[len(outcome.moved) // 2])
        s.run(limit=3)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


# rules at both edges of adjacent regions, and inserts that pile blocks against the edges

def edge_runs(s, regions, steps, size):
    w = s.writer
    for profile in regions:
        low, high = bounds_of(regions, profile)
        s.later_add(Spec(profile, low, shaped(size, 1)))
        s.later_add(Spec(profile, high, shaped(size + 5, 2)))
    s.run()
    for step in range(steps):
        for profile in regions:
            low, high = bounds_of(regions, profile)
            number = high - 1 - step if step % 2 == 0 else low + 1 + step
            s.later_add(Spec(profile, number, shaped(size + step % 3, step)))
        if step % 6 == 5:
            s.run(limit=2)
    if s.steps:
        s.run(limit=2)
    for profile in regions:
        low, high = bounds_of(regions, profile)
        rules = [w.device.rules[n] for n in w.device.order[profile]]
        if rules[0].base != low or rules[-1].end != high:
            raise AssertionError("profile %d does not reach both edges of its region" % profile)
        w.comment("profile %d: %d entries from %d to %d" % (profile, sum(r.count for r in rules), low, high))


def case_slot_edges(seed=SEED_SLOT_EDGES):
    s = HazardScenario("rules at each edge of two adjacent regions of three banks, with chains against the edges", seed)
    w = s.writer
    regions = {0: (2, 4), 1: (5, 7), 2: (0, 1)}
    s.layout(regions)
    edge_runs(s, regions, 24, 12)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


def case_slot_regions(seed=SEED_SLOT_REGIONS):
    s = HazardScenario("two profiles in adjacent regions of 1, 3, 5 and 7 banks, with inserts at every edge", seed)
    w = s.writer
    for regions in ({0: (0, 0), 1: (1, 3)}, {0: (0, 4), 1: (5, 7)}, {0: (0, 6), 1: (7, 7)}):
        w.comment("regions %s" % ", ".join("profile %d of %d banks" % (p, banks_of(regions, p)) for p in regions))
        s.layout(regions)
        edge_runs(s, regions, 18, 20)
        clear_profiles(s, regions)
    return s


# reset a few cycles after the first write slot of an insert, while slots are staged and in flight

SLOT_RESET_DELAYS = (0, 1, 2, 3, 4, 5, 6, 7, 9, 12, 16, 17, 20, 33)


def case_slot_reset(seed=SEED_SLOT_RESET):
    s = HazardScenario("reset between the staging of a write slot and its firing, then the table empty", seed)
    w = s.writer
    regions = {0: (0, 3), 1: (4, 4)}
    layout = [Spec(0, number, shaped(40, number)) for number in range(24, 4096, 120)]
    layout += [Spec(1, number, shaped(20, number)) for number in range(4110, 5120, 100)]
    s.layout(regions)
    s.keys(layout[::3], limit=3)
    for turn, delay in enumerate(SLOT_RESET_DELAYS):
        chained = turn % 2 == 1
        if turn:
            s.layout(regions)
        for spec in layout:
            s.add(spec)
        w.sync()
        if chained:
            # rule 2000 needs more than the free run between its neighbours, so its first slots are moves
            new = Spec(0, 2000, shaped(150, turn), group=2064)
        else:
            new = Spec(1 if turn % 4 == 2 else 0, 4500 if turn % 4 == 2 else 3000, shaped(30, turn))
        outcome = s.add(new)
        w.comment("turn %d: reset %d cycles after the first slot of rule %d, which moves %d blocks" % (
            turn, delay, new.number, len(outcome.moved)))
        if chained != bool(outcome.moved):
            raise AssertionError("rule %d moves %d blocks" % (new.number, len(outcome.moved)))
        w.stream(8)
        w.reset(1 + turn % 3, after_slot=delay)
        s.specs = {}

        w.comment("a transfer on every port in the first cycle out of reset")
        w.cfg(prf(3, dev.PRF_BUDGET), 200 + turn)
        w.rd(dev.REG_CMD_OK)
        s.lookup(0, new.probes()[0])
        s.add(Spec(0, 500, shaped(4, 1)), dev.ST_PROFILE)
        w.sync()
        for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES, prf(0, dev.PRF_CTRL)):
            w.rd(address)
        w.sync()

        w.comment("same settings again, nothing of the old table matches and rules are placed as in an empty table")
        s.layout(regions)
        for spec in layout[::5] + [new]:
            for words in spec.probes(2):
                s.lookup(spec.profile, words)
        w.sync()
        outcome = s.add(new)
        if outcome.moves:
            raise AssertionError("rule %d moves entries in an empty table" % new.number)
        s.add(Spec(new.profile, new.number + 1, shaped(17, turn)))
        s.sweep(list(s.specs.values()))
        for number in sorted(s.specs):
            s.remove(s.specs[number].profile, number)
        s.disable(0)
        s.disable(1)
        w.sync()
    return s


# the largest rule of the budget into a region whose free entries are exactly that many

def case_slot_largest(seed=SEED_SLOT_LARGEST):
    s = HazardScenario("a rule of the whole budget into a region with exactly that many free entries", seed)
    w = s.writer
    rng = s.rng
    regions = {0: (0, 2), 1: (3, 3), 2: (4, 7)}
    s.layout(regions)
    budget = dev.BUDGET_RESET
    for profile, middle in ((0, 1536), (1, 3600), (2, 6000)):
        low, high = bounds_of(regions, profile)
        size = high - low + 1
        w.comment("profile %d: region of %d entries filled to %d, then rule %d of %d entries" % (
            profile, size, size - budget, middle, budget))
        numbers = iter(range(low + 5, high, 1 + (size - 10) // 400))
        while w.device.free(profile) > budget:
            count = min(w.device.free(profile) - budget, rng.choice(SOAK_SIZES[:13]))
            number = next(numbers)
            if number == middle:
                number = next(numbers)
            s.add(Spec(profile, number, shaped(count, number)))
        w.sync()
        s.later_add(Spec(profile, middle, shaped(budget, 1)))
        s.later_add(Spec(profile, middle + 1, shaped(1, 2)), dev.ST_FULL)
        s.later_add(Spec(profile, middle + 1, shaped(30, 2), group=middle), dev.ST_FULL)
        s.run(limit=2)
        if w.device.free(profile) != 0:
            raise AssertionError("profile %d has %d free entries" % (profile, w.device.free(profile)))
        w.comment("the rule moved to the region's first number, against the packed blocks")
        s.later_remove(profile, middle)
        s.later_add(Spec(profile, low, shaped(budget, 3)))
        s.later_add(Spec(profile, low + 1, shaped(2, 4)), dev.ST_FULL)
        s.run(limit=2)
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_CMD_REFUSED, dev.REG_MOVES):
        w.rd(address)
    return s


# a rule of many entries inserted and deleted again and again, every entry looked up while it is written

def case_slot_spacing(seed=SEED_SLOT_SPACING):
    s = HazardScenario("back-to-back write slots of a rule of 900 entries, every entry looked up while written", seed)
    w = s.writer
    s.layout({0: (0, 7)})
    s.add(Spec(0, 7000, shaped(30, 1)))
    w.sync()
    for turn, (number, size) in enumerate(((4000, 900), (1, 870), (8191, 841), (4001, 900))):
        big = Spec(0, number, shaped(size, turn))
        probes = big.probes()
        w.comment("rule %d of %d entries in %d slots under %d lookups on its entries" % (
            number, big.count, -(-big.count // 8), len(probes)))
        for words in probes:
            s.lookup(0, words)
        s.add(big)
        w.sync()
        w.comment("every entry found once the rule is in, then the rule deleted under the same lookups")
        s.sweep([big])
        for words in probes[::3]:
            s.lookup(0, words)
        s.remove(0, number)
        w.sync()
    for address in (dev.REG_STATUS, dev.REG_CMD_OK, dev.REG_MOVES):
        w.rd(address)
    return s


SLOT_CASES = {
    "slot_full": case_slot_full,
    "slot_block_move": case_slot_block_move,
    "slot_wrap": case_slot_wrap,
    "slot_edges": case_slot_edges,
    "slot_regions": case_slot_regions,
    "slot_reset": case_slot_reset,
    "slot_largest": case_slot_largest,
    "slot_spacing": case_slot_spacing,
}

cases.CASES.update(overlap_cases.CASES)
cases.CASES.update(CASES)
cases.CASES.update(HAZARD_CASES)
cases.CASES.update(SLOT_CASES)

if __name__ == "__main__":
    sys.exit(main())
