import bisect
import itertools

from . import encodings as enc

NUM_BANKS = 8
BANK_ENTRIES = 1024
NUM_ENTRIES = NUM_BANKS * BANK_ENTRIES
NUM_PROFILES = 4
NUM_RANGES = 3
KEY_WORDS = 20
FV_WORDS = 32
SEL_ENC_BASE = 32
SEL_ZERO = 63
MASK32 = 0xFFFFFFFF

OP_INSERT = 1
OP_DELETE = 2
INSERT_BEATS = 7

ST_OK = 0
ST_FORMAT = 1
ST_PROFILE = 2
ST_RULE = 3
ST_EXISTS = 4
ST_NOT_FOUND = 5
ST_RANGE = 6
ST_BUDGET = 7
ST_FULL = 8

STATUS_NAMES = {0: "OK", 1: "FORMAT", 2: "PROFILE", 3: "RULE", 4: "EXISTS",
                5: "NOT_FOUND", 6: "RANGE", 7: "BUDGET", 8: "FULL"}

RESP_OKAY = 0
RESP_SLVERR = 2

REG_ID = 0x000
REG_CONFIG = 0x004
REG_STATUS = 0x008
REG_ERROR = 0x00C
REG_WORST0 = 0x010
REG_WORST1 = 0x014
REG_LOOKUPS = 0x020
REG_HITS = 0x024
REG_CMD_OK = 0x028
REG_CMD_REFUSED = 0x02C
REG_MOVES = 0x030
REG_PROFILE_BASE = 0x100
PROFILE_STRIDE = 0x20
PRF_CTRL = 0x00
PRF_BUDGET = 0x04
PRF_RANGE = 0x08
PRF_KEY_SEL = (0x10, 0x14, 0x18, 0x1C)

ID_VALUE = 0x494C4131
CONFIG_VALUE = 0x21040008
WORST0_VALUE = 0x070F1C1E
WORST1_VALUE = 0x00070F1C
BUDGET_RESET = 900
KEY_SEL_RESET = 0x3FFFFFFF

ERROR_PROFILE = 1 << 0
ERROR_ADDRESS = 1 << 1

# writable bits of each profile register
PROFILE_MASKS = {PRF_CTRL: 0x771, PRF_BUDGET: 0xFFFF, PRF_RANGE: 0x1FF | (0x1FF << 10) | (0x1FF << 20)}
for _offset in PRF_KEY_SEL:
    PROFILE_MASKS[_offset] = 0x3FFFFFFF
PROFILE_RESETS = {PRF_CTRL: 0, PRF_BUDGET: BUDGET_RESET, PRF_RANGE: 0}
for _offset in PRF_KEY_SEL:
    PROFILE_RESETS[_offset] = KEY_SEL_RESET


class Profile:
    def __init__(self, registers=None):
        self.registers = dict(registers if registers else PROFILE_RESETS)

    def copy(self):
        return Profile(self.registers)

    @property
    def enabled(self):
        return bool(self.registers[PRF_CTRL] & 1)

    @property
    def first_bank(self):
        return (self.registers[PRF_CTRL] >> 4) & 7

    @property
    def last_bank(self):
        return (self.registers[PRF_CTRL] >> 8) & 7

    @property
    def region(self):
        return self.first_bank * BANK_ENTRIES, (self.last_bank + 1) * BANK_ENTRIES - 1

    @property
    def banks(self):
        return self.last_bank - self.first_bank + 1

    @property
    def budget(self):
        return self.registers[PRF_BUDGET]

    def field(self, index):
        bits = (self.registers[PRF_RANGE] >> (10 * index)) & 0x3FF
        return bool(bits & 1), (bits >> 1) & 7, (bits >> 4) & 0x1F

    @property
    def selects(self):
        out = []
        for offset in PRF_KEY_SEL:
            for slot in range(5):
                out.append((self.registers[offset] >> (6 * slot)) & 0x3F)
        return out

    def problem(self, others):
        """Reason why these settings may not be enabled, or None."""
        if not self.enabled:
            return None
        if self.first_bank > self.last_bank:
            return "first bank above last bank"
        for other in others:
            if other.enabled and not (other.last_bank < self.first_bank or other.first_bank > self.last_bank):
                return "region overlap"
        selects = set(self.selects)
        for index in range(NUM_RANGES):
            enabled, mode, _ = self.field(index)
            if not enabled:
                continue
            if mode == enc.MODE_RESERVED:
                return "reserved mode"
            for word in range(enc.mode_words(mode)):
                if SEL_ENC_BASE + 4 * index + word not in selects:
                    return "encoded word %d of field %d not placed" % (word, index)
        return None

    def key(self, fields):
        """320-bit key of a field vector given as 32 words."""
        codes = []
        for index in range(NUM_RANGES):
            enabled, mode, source = self.field(index)
            codes.append(enc.key_code(mode, fields[source]) if enabled else 0)
        key = 0
        for word, select in enumerate(self.selects):
            if select < SEL_ENC_BASE:
                value = fields[select]
            elif select < SEL_ENC_BASE + 4 * NUM_RANGES:
                field, part = divmod(select - SEL_ENC_BASE, 4)
                value = (codes[field] >> (16 * part)) & 0xFFFF
            else:
                value = 0
            key |= value << (16 * word)
        return key


def physical(position, first_bank, banks):
    """Physical index of a region position, the region starting at first_bank."""
    offset = position - BANK_ENTRIES * first_bank
    return BANK_ENTRIES * (first_bank + offset % banks) + offset // banks


def position_of(index, first_bank, banks):
    """Region position of a physical index, the inverse of physical()."""
    bank, row = divmod(index, BANK_ENTRIES)
    return BANK_ENTRIES * first_bank + banks * row + bank - first_bank


def slots(writes, banks):
    return -(-writes // banks)


class Rule:
    def __init__(self, number, profile, entries, action, counts):
        self.number = number
        self.profile = profile
        self.entries = entries
        self.action = action
        self.counts = counts
        self.base = 0
        self.rotation = 0
        # region of the rule, set when it is placed
        self.first_bank = 0
        self.banks = 1
        # bounds of each enabled range field, None for a disabled one
        self.ranges = None

    @property
    def count(self):
        return len(self.entries)

    @property
    def end(self):
        return self.base + len(self.entries) - 1

    def matching(self, key):
        return [index for index, (value, care) in enumerate(self.entries)
                if (key ^ value) & care == 0]

    def position(self, canonical):
        return (canonical - self.rotation) % len(self.entries)

    def entry_at(self, offset):
        return self.entries[(offset + self.rotation) % len(self.entries)]

    def first_position(self, indices):
        return self.base + min(self.position(index) for index in indices)

    def first_hit(self, indices):
        return physical(self.first_position(indices), self.first_bank, self.banks)


def result_beat(hit, entry, tag, action):
    return (int(hit) << 127) | (entry << 96) | ((tag & MASK32) << 64) | action


def split_result(beat):
    return (beat >> 127) & 1, (beat >> 96) & 0x1FFF, (beat >> 64) & MASK32, beat & ((1 << 64) - 1)


def header_beat(opcode, profile, rule, ranges=()):
    beat = (opcode & 0xF) | ((profile & 3) << 4) | ((rule & 0x1FFF) << 8)
    for index, (low, high) in enumerate(ranges):
        beat |= (low & 0xFFFF) << (32 * index + 32)
        beat |= (high & 0xFFFF) << (32 * index + 48)
    return beat


def insert_beats(profile, rule, ranges, action, value=0, care=0):
    beats = [header_beat(OP_INSERT, profile, rule, ranges), action & ((1 << 64) - 1)]
    for index in range(5):
        word_value = (value >> (64 * index)) & ((1 << 64) - 1)
        word_care = (care >> (64 * index)) & ((1 << 64) - 1)
        beats.append(word_value | (word_care << 64))
    return beats


def delete_beats(profile, rule):
    return [header_beat(OP_DELETE, profile, rule)]


def completion_beat(opcode, status, profile, rule, entries=0, moves=0, counts=(0, 0, 0)):
    beat = (opcode & 0xF) | (status << 4) | (profile << 8) | (rule << 16)
    beat |= (entries & 0xFFFF) << 32
    beat |= (moves & 0xFFFF) << 48
    for index, count in enumerate(counts):
        beat |= (count & 0xFF) << (64 + 8 * index)
    return beat


class Outcome:
    """What one command did, for the trackers."""

    def __init__(self, beat, status):
        self.beat = beat
        self.status = status
        self.inserted = None
        self.deleted = None
        self.moved = {}
        # commit change of each moved block, counted from 1 in the order of the moves
        self.commit_change = {}
        self.moves = 0
        # write slots and entry writes of an insert completed with OK
        self.slots = 0
        self.writes = 0
        # rules of the command's profile before it, and commit changes the command makes
        self.present = 0
        self.commit_changes = 0

    @property
    def blocks(self):
        return len(self.moved)


class Device:
    def __init__(self):
        self.reset()

    def reset(self):
        self.profiles = [Profile() for _ in range(NUM_PROFILES)]
        self.rules = {}
        self.order = [[] for _ in range(NUM_PROFILES)]
        self.error = 0
        self.lookups = 0
        self.hits = 0
        self.cmd_ok = 0
        self.cmd_refused = 0
        self.move_total = 0
        self.occupied = 0

    # registers

    def read(self, address):
        address &= 0xFFC
        fixed = {REG_ID: ID_VALUE, REG_CONFIG: CONFIG_VALUE, REG_WORST0: WORST0_VALUE,
                 REG_WORST1: WORST1_VALUE, REG_ERROR: self.error,
                 REG_STATUS: (self.occupied & 0x3FFF) << 16,
                 REG_LOOKUPS: self.lookups & MASK32, REG_HITS: self.hits & MASK32,
                 REG_CMD_OK: self.cmd_ok & MASK32, REG_CMD_REFUSED: self.cmd_refused & MASK32,
                 REG_MOVES: self.move_total & MASK32}
        if address in fixed:
            return fixed[address], RESP_OKAY
        located = self._profile_register(address)
        if located:
            profile, offset = located
            return self.profiles[profile].registers[offset], RESP_OKAY
        self.error |= ERROR_ADDRESS
        return 0, RESP_SLVERR

    def _profile_register(self, address):
        if not REG_PROFILE_BASE <= address < REG_PROFILE_BASE + NUM_PROFILES * PROFILE_STRIDE:
            return None
        profile, offset = divmod(address - REG_PROFILE_BASE, PROFILE_STRIDE)
        if offset not in PROFILE_MASKS:
            return None
        return profile, offset

    def write(self, address, data, strobe=0xF, in_progress=()):
        address &= 0xFFC
        byte_mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                byte_mask |= 0xFF << (8 * byte)
        if address == REG_ERROR:
            self.error &= ~(data & byte_mask)
            return RESP_OKAY
        located = self._profile_register(address)
        if not located:
            self.error |= ERROR_ADDRESS
            return RESP_SLVERR
        profile, offset = located
        current = self.profiles[profile]
        if (current.enabled and self.order[profile]) or profile in in_progress:
            self.error |= ERROR_PROFILE
            return RESP_SLVERR
        updated = current.copy()
        old = current.registers[offset]
        updated.registers[offset] = ((old & ~byte_mask) | (data & byte_mask)) & PROFILE_MASKS[offset]
        others = [p for index, p in enumerate(self.profiles) if index != profile]
        if updated.problem(others):
            self.error |= ERROR_PROFILE
            return RESP_SLVERR
        self.profiles[profile] = updated
        return RESP_OKAY

    # rule expansion

    def expand(self, profile, ranges):
        """Field strings, entry count and entries of a rule."""
        settings = self.profiles[profile]
        field_strings = []
        counts = []
        for index in range(NUM_RANGES):
            enabled, mode, _ = settings.field(index)
            if enabled:
                strings = enc.mode_strings(mode, *ranges[index])
                field_strings.append((index, mode, strings))
                counts.append(len(strings))
            else:
                counts.append(1)
        total = 1
        for count in counts:
            total *= count
        return field_strings, counts, total

    def entries(self, profile, field_strings, value, care):
        settings = self.profiles[profile]
        selects = settings.selects
        targets = []
        for index, mode, strings in field_strings:
            words = []
            for part in range(enc.mode_words(mode)):
                select = SEL_ENC_BASE + 4 * index + part
                words.append([word for word, s in enumerate(selects) if s == select])
            chunk = enc.MODE_CHUNK[mode]
            patterns = [enc.pattern(s, chunk) for s in strings]
            targets.append((words, patterns))
        out = []
        for combination in itertools.product(*[t[1] for t in targets]):
            entry_value = value
            entry_care = care
            for (words, _), (code_value, code_care) in zip(targets, combination):
                for part, key_words in enumerate(words):
                    part_value = (code_value >> (16 * part)) & 0xFFFF
                    part_care = (code_care >> (16 * part)) & 0xFFFF
                    for word in key_words:
                        clear = ~(0xFFFF << (16 * word))
                        entry_value = (entry_value & clear) | (part_value << (16 * word))
                        entry_care = (entry_care & clear) | (part_care << (16 * word))
            out.append((entry_value, entry_care))
        return out

    # commands

    def command(self, beats):
        header = beats[0]
        opcode = header & 0xF
        profile = (header >> 4) & 3
        number = (header >> 8) & 0x1FFF
        ranges = [((header >> (32 * f + 32)) & 0xFFFF, (header >> (32 * f + 48)) & 0xFFFF)
                  for f in range(NUM_RANGES)]
        present = len(self.order[profile])

        def done(status, entries=0, moves=0, counts=(0, 0, 0)):
            outcome = Outcome(completion_beat(opcode, status, profile, number, entries, moves, counts), status)
            outcome.present = present
            if status == ST_OK:
                self.cmd_ok += 1
            else:
                self.cmd_refused += 1
            self.move_total += moves
            outcome.moves = moves
            return outcome

        if opcode not in (OP_INSERT, OP_DELETE):
            return done(ST_FORMAT)
        if len(beats) != (INSERT_BEATS if opcode == OP_INSERT else 1):
            return done(ST_FORMAT)
        settings = self.profiles[profile]
        if not settings.enabled:
            return done(ST_PROFILE)
        low, high = settings.region
        if not low <= number <= high:
            return done(ST_RULE)

        if opcode == OP_DELETE:
            rule = self.rules.get(number)
            if rule is None:
                return done(ST_NOT_FOUND)
            del self.rules[number]
            self.order[profile].remove(number)
            self.occupied -= rule.count
            outcome = done(ST_OK, entries=rule.count)
            outcome.deleted = rule
            outcome.commit_changes = 1
            return outcome

        for index in range(NUM_RANGES):
            enabled, _, _ = settings.field(index)
            if enabled and ranges[index][0] > ranges[index][1]:
                return done(ST_RANGE)
        value = 0
        care = 0
        for index in range(5):
            value |= (beats[2 + index] & ((1 << 64) - 1)) << (64 * index)
            care |= (beats[2 + index] >> 64) << (64 * index)
        field_strings, counts, total = self.expand(profile, ranges)
        if total > settings.budget:
            return done(ST_BUDGET, total, 0, counts)
        if number in self.rules:
            return done(ST_EXISTS, total, 0, counts)
        if total > self.free(profile):
            return done(ST_FULL, total, 0, counts)

        rule = Rule(number, profile, self.entries(profile, field_strings, value, care),
                    beats[1] & ((1 << 64) - 1), counts)
        rule.ranges = [ranges[index] if settings.field(index)[0] else None for index in range(NUM_RANGES)]
        moved, moves = self.place(profile, rule)
        outcome = done(ST_OK, total, moves, counts)
        outcome.inserted = rule
        outcome.moved = moved
        outcome.commit_change = {number: index + 1 for index, number in enumerate(moved)}
        outcome.commit_changes = len(moved) + 1
        outcome.writes = total + moves
        outcome.slots = slots(total, rule.banks) + sum(
            slots(self.block_writes(number, old), rule.banks) for number, old in moved.items())
        return outcome

    def block_writes(self, number, old):
        """Entry writes of a block moved from old = (base, rotation) to where it is now."""
        block = self.rules[number]
        return min(abs(block.base - old[0]), block.count)

    def free(self, profile):
        low, high = self.profiles[profile].region
        used = sum(self.rules[n].count for n in self.order[profile])
        return high - low + 1 - used

    def place(self, profile, rule):
        """Insert placement with move chains; returns moved blocks and entry writes."""
        settings = self.profiles[profile]
        region_low, region_high = settings.region
        banks = settings.banks
        rule.first_bank = settings.first_bank
        rule.banks = banks
        order = self.order[profile]
        slot = bisect.bisect_left(order, rule.number)
        below = [self.rules[n] for n in order[:slot]]
        above = [self.rules[n] for n in order[slot:]]
        gap_first = below[-1].end + 1 if below else region_low
        gap_last = above[0].base - 1 if above else region_high
        size = gap_last - gap_first + 1
        moved = {}
        moves = 0
        if size >= rule.count:
            anchor = rule.number - rule.count // 2
            rule.base = min(max(anchor, gap_first), gap_last - rule.count + 1)
        else:
            shortfall = rule.count - size
            free_above = (region_high - gap_last) - sum(b.count for b in above)
            free_below = (gap_first - region_low) - sum(b.count for b in below)

            def chains(up, down):
                plan_up = []
                distance = up
                for index, block in enumerate(above):
                    if distance == 0:
                        break
                    plan_up.append((block, distance))
                    following = above[index + 1].base if index + 1 < len(above) else region_high + 1
                    distance = max(0, distance - (following - block.end - 1))
                plan_down = []
                distance = down
                for index in range(len(below) - 1, -1, -1):
                    if distance == 0:
                        break
                    block = below[index]
                    plan_down.append((block, distance))
                    preceding = below[index - 1].end + 1 if index > 0 else region_low
                    distance = max(0, distance - (block.base - preceding))
                cost = sum(slots(min(d, b.count), banks) for b, d in plan_up + plan_down)
                return cost, up, down, plan_up, plan_down

            # upward split, or the downward one when it takes fewer write slots
            up = min(shortfall, free_above)
            best = chains(up, shortfall - up)
            if free_below >= shortfall:
                downward = chains(0, shortfall)
                if downward[0] < best[0]:
                    best = downward
            _, up, down, plan_up, plan_down = best

            # farthest block first on each side
            for block, distance in reversed(plan_up):
                moves += min(distance, block.count)
                old = (block.base, block.rotation)
                if distance < block.count:
                    block.rotation = (block.rotation + distance) % block.count
                block.base += distance
                moved[block.number] = old
            for block, distance in reversed(plan_down):
                moves += min(distance, block.count)
                old = (block.base, block.rotation)
                if distance < block.count:
                    block.rotation = (block.rotation - distance) % block.count
                block.base -= distance
                moved[block.number] = old
            rule.base = gap_first - down
        order.insert(slot, rule.number)
        self.rules[rule.number] = rule
        self.occupied += rule.count
        assert region_low <= rule.base and rule.end <= region_high
        return moved, moves

    # lookups

    def search(self, profile, key):
        """First matching rule and entry of a profile's region."""
        for number in self.order[profile]:
            rule = self.rules[number]
            indices = rule.matching(key)
            if indices:
                return rule, rule.first_hit(indices)
        return None, 0

    def lookup(self, profile, tag, fields, count=True):
        settings = self.profiles[profile]
        if not settings.enabled:
            beat = result_beat(0, 0, tag, 0)
        else:
            rule, entry = self.search(profile, settings.key(fields))
            beat = result_beat(1, entry, tag, rule.action) if rule else result_beat(0, 0, tag, 0)
        if count:
            self.lookups += 1
            self.hits += beat >> 127
        return beat

    def table(self):
        """Position to (rule, pattern) of every committed entry."""
        out = {}
        for rule in self.rules.values():
            for offset in range(rule.count):
                out[rule.base + offset] = (rule.number, rule.entry_at(offset))
        return out
