import copy

from . import device as dev


def fv_hex(fields):
    return "".join("%04x" % (fields[word] & 0xFFFF) for word in range(dev.FV_WORDS - 1, -1, -1))


def field_vector(words):
    """Field vector from a sparse mapping of word number to value."""
    fields = [0] * dev.FV_WORDS
    for word, value in words.items():
        fields[word] = value & 0xFFFF
    return fields


def clone(device):
    twin = copy.copy(device)
    twin.profiles = [p.copy() for p in device.profiles]
    twin.rules = {n: copy.copy(rule) for n, rule in device.rules.items()}
    twin.order = [list(order) for order in device.order]
    return twin


def position_text(position):
    """Case-file token of a position, "v" for version v and "v.j" after change j of command v."""
    version, change = position
    return "%d" % version if change == 0 else "%d.%d" % (version + 1, change)


class Tracker:
    """Result of one lookup as a step function of the commit changes.

    A position (v, 0) is version v, the state after command v, and (v, j) is the state after the first
    j commit changes of command v + 1 with more to come. The commit changes of an insert are those of
    its moved blocks in the order of the moves and then the rule's own, so positions order every
    commit change of a run.
    """

    def __init__(self, device, profile, fields, tag=0):
        self.profile = profile
        self.fields = fields
        self.tag = tag
        self.steps = []
        self.streamed_at = None
        self.rebuild(device)

    def rebuild(self, device):
        settings = device.profiles[self.profile]
        self.enabled = settings.enabled
        self.matching = {}
        if self.enabled:
            self.key = settings.key(self.fields)
            self.values = [self.fields[source] if enabled else None
                           for enabled, _, source in (settings.field(index) for index in range(dev.NUM_RANGES))]
            for number in device.order[self.profile]:
                indices = self.matches(device.rules[number])
                if indices:
                    self.matching[number] = indices

    def matches(self, rule):
        # a value outside a range of the rule rules out every entry, so skip the expansion
        if rule.ranges is not None:
            for value, bounds in zip(self.values, rule.ranges):
                if value is not None and bounds is not None and not bounds[0] <= value <= bounds[1]:
                    return []
        return rule.matching(self.key)

    def winner(self):
        return min(self.matching) if self.enabled and self.matching else None

    def result(self, device, number=None):
        if not self.enabled or not self.matching:
            return dev.result_beat(0, 0, self.tag, 0)
        if number is None:
            number = min(self.matching)
        rule = device.rules[number]
        return dev.result_beat(1, rule.first_hit(self.matching[number]), self.tag, rule.action)

    def update(self, device, outcome):
        """Apply one command, returning (change, result) for a result that its move chain changes.

        Until the rule's own commit change the winner stays the one before the command, and only the
        commit change of the winner's block changes the entry that the key reports.
        """
        before = self.steps[-1][1]
        if not self.enabled:
            return []
        first = min(self.matching) if self.matching else None
        inserted = outcome.inserted
        if inserted is not None and inserted.profile == self.profile:
            indices = self.matches(inserted)
            if indices:
                self.matching[inserted.number] = indices
        deleted = outcome.deleted
        if deleted is not None and deleted.profile == self.profile:
            self.matching.pop(deleted.number, None)
        if first is None or first not in outcome.moved or first not in device.rules:
            return []
        moved = self.result(device, first)
        if moved == before:
            return []
        return [(outcome.commit_change[first], moved)]

    def _put(self, position, result):
        if self.steps and self.steps[-1][0] == position:
            self.steps.pop()
        if not self.steps or self.steps[-1][1] != result:
            self.steps.append((position, result))

    def record(self, version, result, chain=()):
        for change, partial in chain:
            self._put((version - 1, change), partial)
        self._put((version, 0), result)

    def restate(self, version, result):
        """Settings changed without a command."""
        (last_version, change), last = self.steps[-1]
        if result == last:
            return
        # a result from a state inside a chain holds from the end of that command
        if change:
            last_version += 1
        if self.streamed_at is not None and self.streamed_at >= last_version:
            raise ValueError("key result changed by a register write after it was streamed")
        self._put((version, 0), result)

    def _from(self, start):
        current = [r for p, r in self.steps if p <= (start, 0)][-1]
        return [((0, 0), current)] + [(p, r) for p, r in self.steps if p > (start, 0)]

    def render(self, start=0):
        steps = self._from(start)
        return "%d %s" % (len(steps), " ".join("%s %032x" % (position_text(p), r) for p, r in steps))

    def hit_bits(self, start):
        return {r >> 127 for _, r in self._from(start)}


class CaseWriter:
    def __init__(self, title):
        self.device = dev.Device()
        self.lines = ["# " + title]
        self.version = 0
        self.keys = []
        self.hits_known = True
        self.lookups_known = True
        self.outcomes = []
        self.focus_keys = []
        # the testbench counts the write slots of each window at the lookup port
        self.slot_records = True
        # and bounds the completion of each command by the terms of its latency limit
        self.term_records = True
        self._open_window()

    def _open_window(self):
        self.window_start = self.version
        self.window_log = []
        self.window_lookups = []
        self.window_streams = 0
        self.window_slots = 0
        self.snapshot = clone(self.device)
        self.busy = False
        self.registers = False
        self.mixed = False

    def comment(self, text):
        self.lines.append("# " + text)

    # register port

    def _before_register(self):
        # records after a sync run concurrently per port, so keep register
        # accesses apart from traffic unless the case asks for it
        if self.busy and not self.mixed:
            self.sync()
        self.registers = True

    def _before_traffic(self):
        if self.registers and not self.mixed:
            self.sync()
        self.busy = True

    def cfg(self, address, data, strobe=0xF):
        self._before_register()
        response = self.device.write(address, data, strobe)
        self.lines.append("cfg %03x %08x %x %x" % (address, data, strobe, response))
        self.window_log.append(("cfg", address, data, strobe))
        if response == dev.RESP_OKAY:
            self._restate()
        return response

    def _restate(self):
        for tracker in self.keys + self.focus_keys:
            tracker.rebuild(self.device)
            tracker.restate(self.version, tracker.result(self.device))

    def rd(self, address):
        self._before_register()
        if address & 0xFFC == dev.REG_HITS and not self.hits_known:
            raise ValueError("hit count is not predictable here")
        if address & 0xFFC == dev.REG_LOOKUPS and not self.lookups_known:
            raise ValueError("lookup count is not predictable here")
        data, response = self.device.read(address)
        self.lines.append("rd %03x %08x %x" % (address, data, response))
        return data

    def live(self, address):
        """Counter read that the testbench checks against its own count of the transfers before it."""
        self._before_register()
        self.lines.append("live %03x" % address)

    # command port

    def prompt(self, count):
        """The next command's beats after its header must be taken as offered, and its header must make
        count commands in progress."""
        self.lines.append("prompt %d" % count)

    def settle(self, change, edge, gap=None):
        """The next command is an insert whose FULL decision reads a free count that the command before it
        changed, at the exact free count or one entry above it. With a gap, its header is offered that many
        cycles after the last beat of the command before."""
        if gap is None:
            self.lines.append("settle %s %s" % (change, edge))
        else:
            self.lines.append("settle %s %s %d" % (change, edge, gap))

    def cmd(self, beats):
        self._before_traffic()
        outcome = self.device.command(beats)
        self.version += 1
        self.outcomes.append(outcome)
        self.window_slots += outcome.slots
        self.lines.append("cmd %d %s" % (len(beats), " ".join("%032x" % b for b in beats)))
        self.lines.append("cpl %032x" % outcome.beat)
        if self.term_records:
            self.lines.append("terms %d %d %d %d" % (outcome.present, outcome.slots, outcome.blocks,
                                                     outcome.commit_changes))
        self.window_log.append(("cmd", beats))
        for tracker in self.window_lookups + self.keys:
            chain = tracker.update(self.device, outcome)
            tracker.record(self.version, tracker.result(self.device), chain)
        self._follow(outcome)
        return outcome

    def _follow(self, outcome):
        """Update the focus keys and note the commands that change their winning rule."""
        for tracker in self.focus_keys:
            before = tracker.winner()
            chain = tracker.update(self.device, outcome)
            after = tracker.winner()
            tracker.record(self.version, tracker.result(self.device), chain)
            if outcome.inserted is not None and after == outcome.inserted.number:
                tracker.events.append("i%d" % self.version)
            if outcome.deleted is not None and before == outcome.deleted.number:
                tracker.events.append("d%d" % self.version)
            if before is not None and before in outcome.moved:
                tracker.events.append("m%d" % self.version)
        self.focus_keys = [t for t in self.focus_keys if t.last > self.version]

    def skewed(self, kind, offset, beats, address, data, strobe=0xF):
        """Command and profile write placed a fixed number of cycles apart."""
        if self.registers:
            self.sync()
        self.lines.append("skew %s %d" % (kind, offset))
        mixed = self.mixed
        self.mixed = True
        if kind == "hdr" and offset < 0:
            response = self.device.write(address, data, strobe)
            outcome = self.cmd(beats)
        else:
            outcome = self.cmd(beats)
            profile = (beats[0] >> 4) & 3
            response = self.device.write(address, data, strobe, (profile,) if kind == "hdr" else ())
        self.mixed = mixed
        self.registers = True
        self.window_log.append(("skew",))
        self.lines.append("cfg %03x %08x %x %x" % (address, data, strobe, response))
        if response == dev.RESP_OKAY:
            self._restate()
        return outcome, response

    # lookup port

    def lkp(self, profile, tag, fields):
        self._before_traffic()
        tracker = self._replayed(profile, fields, tag)
        self.window_lookups.append(tracker)
        self.device.lookups += 1
        self.lines.append("lkp %x %08x %s" % (profile, tag, fv_hex(fields)))
        self.lines.append(lambda t=tracker, s=self.window_start: "exp " + t.render(s))
        return tracker

    def _replayed(self, profile, fields, tag):
        """Tracker whose steps start at the last sync."""
        if not self.window_log:
            tracker = Tracker(self.device, profile, fields, tag)
            tracker.record(self.version, tracker.result(self.device))
            return tracker
        twin = clone(self.snapshot)
        tracker = Tracker(twin, profile, fields, tag)
        tracker.record(self.window_start, tracker.result(twin))
        version = self.window_start
        for event in self.window_log:
            if event[0] == "cmd":
                outcome = twin.command(event[1])
                version += 1
                chain = tracker.update(twin, outcome)
                tracker.record(version, tracker.result(twin), chain)
            elif event[0] == "cfg":
                if twin.write(*event[1:]) == dev.RESP_OKAY:
                    tracker.rebuild(twin)
                    tracker.record(version, tracker.result(twin))
            else:
                raise ValueError("lookup record after a skewed pair in one window")
        return tracker

    def key(self, profile, fields):
        if self.window_log:
            self.sync()
        tracker = Tracker(self.device, profile, fields)
        tracker.record(0, tracker.result(self.device))
        number = len(self.keys)
        self.keys.append(tracker)
        self.lines.append(lambda t=tracker, n=number:
                          "key %d %x %s %s" % (n, t.profile, fv_hex(t.fields), t.render(0)))
        return number

    def focus_key(self, profile, fields, command, after):
        """Key that the testbench offers while the command of that version is in flight.

        Its results are known from the current version up to `after` versions past the command.
        """
        tracker = Tracker(self.device, profile, fields)
        tracker.record(self.version, tracker.result(self.device))
        tracker.first = self.version
        tracker.last = command + after
        tracker.events = []
        self.focus_keys.append(tracker)
        self.lines.append(lambda t=tracker, c=command: "fkey %d %d %d %x %s %s%s" % (
            c, t.first, t.last, t.profile, fv_hex(t.fields), t.render(t.first),
            "".join(" " + e for e in t.events)))
        return tracker

    def focus(self):
        """Lookups on the focus keys of the commands in flight, until the commands are done."""
        self._before_traffic()
        self.lines.append("focus")
        self.hits_known = False
        self.lookups_known = False

    def stream(self, count):
        if not self.keys:
            raise ValueError("stream without pool keys")
        self._before_traffic()
        self.lines.append("stream %d" % count)
        self.device.lookups += count
        self.window_streams += count
        for tracker in self.keys:
            tracker.streamed_at = self.version

    # ordering

    def _slots(self):
        if self.slot_records:
            self.lines.append("slots %d" % self.window_slots)

    def sync(self):
        self._settle()
        self._slots()
        self.lines.append("sync")
        self._open_window()

    def _settle(self):
        for tracker in self.window_lookups:
            bits = tracker.hit_bits(self.window_start)
            if len(bits) == 1:
                self.device.hits += bits.pop()
            else:
                self.hits_known = False
        if self.window_streams:
            bits = set()
            for tracker in self.keys:
                bits |= tracker.hit_bits(self.window_start)
                tracker.streamed_at = self.version
            if len(bits) == 1:
                self.device.hits += bits.pop() * self.window_streams
            else:
                self.hits_known = False

    def idle(self, cycles):
        self.lines.append("idle %d" % cycles)

    def stall(self, cycles):
        self.lines.append("stall %d" % cycles)

    def hold(self, cycles):
        """Completion port held not ready from here for a number of cycles."""
        self.lines.append("hold %d" % cycles)

    def pace(self, port, high, low, cycles):
        """Ready of the result or the completion port high for `high` cycles and low for `low` in turn."""
        self.lines.append("pace %s %d %d %d" % (port, high, low, cycles))

    def reset(self, cycles, after_slot=None):
        """Reset in mid traffic; the reset state is a version of its own.

        With after_slot, the testbench asserts the reset that many cycles after the first write slot
        of the commands before it.
        """
        if self.focus_keys:
            raise ValueError("reset while focus keys are followed")
        self._slots()
        self.lines.append("reset %d" % cycles if after_slot is None else "reset %d %d" % (cycles, after_slot))
        self.device.reset()
        self.lookups_known = True
        self.version += 1
        self.hits_known = True
        for tracker in self.keys:
            tracker.rebuild(self.device)
            tracker.record(self.version, tracker.result(self.device))
        self._open_window()
        self.mixed = True

    def measure(self, name):
        if self.busy or self.registers or self.window_log:
            self.sync()
        self.lines.append("measure %s" % name)

    def text(self):
        if self.busy or self.window_log or self.registers:
            self.sync()
        out = [line() if callable(line) else line for line in self.lines]
        out.append("end")
        return "\n".join(out) + "\n"
