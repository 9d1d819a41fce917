#!/usr/bin/env python3
"""Command overlap cases of the update engine testbench, with the results of the model.

Writes one command or control word a line. The placement, moves and refusals
come from the reference model (ila_model.device), which executes the commands
one at a time, so every expected value is that of sequential execution.

  case NAME
  insert PROFILE FIRST LAST RULE COUNT STATUS ENTRIES MOVES BASE
  delete PROFILE FIRST LAST RULE STATUS ENTRIES
  drain              wait until every command has completed
  hold               completion port not ready, later commands run alongside
  release            completion port ready again once intake has stalled
  reset              reset once both stages and the order queue are busy
  overlap            the next header is taken before the commit change of the
                     latest insert completed with OK
"""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from ila_model import device as dev  # noqa: E402

PROFILE = 0


class Table:
    def __init__(self):
        self.device = dev.Device()
        self.lines = []
        self.first = 0
        self.last = 0

    def case(self, name, first, last):
        if self.device.rules:
            raise SystemExit("case %s starts on a table that is not empty" % name)
        ctrl = 1 | (first << 4) | (last << 8)
        address = dev.REG_PROFILE_BASE + dev.PROFILE_STRIDE * PROFILE + dev.PRF_CTRL
        if self.device.write(address, ctrl) != dev.RESP_OKAY:
            raise SystemExit("the model refuses the region of case %s" % name)
        self.first, self.last = first, last
        self.lines.append("case %s" % name)

    def insert(self, rule, count):
        device = self.device
        if rule in device.rules:
            status, moves, base = dev.ST_EXISTS, 0, 0
        elif count > device.free(PROFILE):
            status, moves, base = dev.ST_FULL, 0, 0
        else:
            new = dev.Rule(rule, PROFILE, [(0, 0)] * count, 0, (1, 1, 1))
            _, moves = device.place(PROFILE, new)
            status, base = dev.ST_OK, new.base
        self.lines.append("insert %d %d %d %d %d %d %d %d %d" % (
            PROFILE, self.first, self.last, rule, count, status, count, moves, base))
        return status, moves, base

    def delete(self, rule):
        device = self.device
        old = device.rules.get(rule)
        if old is None:
            status, entries = dev.ST_NOT_FOUND, 0
        else:
            del device.rules[rule]
            device.order[PROFILE].remove(rule)
            device.occupied -= old.count
            status, entries = dev.ST_OK, old.count
        self.lines.append("delete %d %d %d %d %d %d" % (
            PROFILE, self.first, self.last, rule, status, entries))
        return status

    def control(self, word):
        self.lines.append(word)

    def clear(self):
        for rule in list(self.device.order[PROFILE]):
            self.delete(rule)
        self.control("drain")

    def reset(self):
        self.control("reset")
        self.device = dev.Device()
        self.case("after_reset", self.first, self.last)


def expect(condition, text):
    if not condition:
        raise SystemExit("case does not exercise what it should: " + text)


def main():
    table = Table()

    # an insert moves its neighbour, then that neighbour is deleted and the rule inserted again
    table.case("o1_move_then_delete", 0, 0)
    table.insert(90, 10)
    table.insert(120, 10)
    table.control("drain")
    _, moves, _ = table.insert(100, 24)
    expect(moves > 0, "rule 100 moves rule 120")
    table.control("overlap")
    table.delete(120)
    table.control("overlap")
    status, _, _ = table.insert(100, 5)
    expect(status == dev.ST_EXISTS, "the second insert of 100 is refused")
    table.insert(121, 3)
    table.control("drain")
    table.clear()

    # the second insert fits only where the first one was placed
    table.case("o2_second_in_first_place", 2, 2)
    for block in range(16):
        table.insert(2048 + 64 * block + 32, 64)
    table.delete(2048 + 64 * 5 + 32)
    table.control("drain")
    table.insert(2400, 64)
    table.control("overlap")
    status, _, _ = table.insert(2401, 1)
    expect(status == dev.ST_FULL, "nothing is left after the first insert")
    table.control("overlap")
    table.delete(2048 + 64 * 9 + 32)
    table.control("overlap")
    _, moves, base = table.insert(2401, 10)
    expect(moves > 0 and base == 2432, "the second insert moves the blocks above the first")
    table.control("drain")
    table.clear()

    # refusals planned while an earlier insert emits its entries
    table.case("o3_refusals_while_emitting", 3, 3)
    table.insert(3100, 50)
    table.control("drain")
    table.insert(3500, 120)
    table.control("overlap")
    expect(table.insert(3100, 5)[0] == dev.ST_EXISTS, "EXISTS")
    table.control("overlap")
    expect(table.insert(3600, 900)[0] == dev.ST_FULL, "FULL")
    table.control("overlap")
    expect(table.delete(3900) == dev.ST_NOT_FOUND, "NOT_FOUND")
    table.insert(3700, 4)
    table.insert(3501, 30)
    table.control("overlap")
    expect(table.insert(3501, 2)[0] == dev.ST_EXISTS, "EXISTS behind an accepted insert")
    table.control("drain")
    table.clear()

    # insert, delete, insert while the completion port stalls
    table.case("cplfull_insert_delete_insert", 4, 4)
    table.insert(4200, 20)
    table.control("drain")
    table.control("hold")
    table.insert(4300, 30)
    table.delete(4200)
    table.insert(4250, 8)
    table.delete(4300)
    expect(table.delete(4999) == dev.ST_NOT_FOUND, "NOT_FOUND")
    expect(table.insert(4250, 2)[0] == dev.ST_EXISTS, "EXISTS")
    table.insert(4310, 40)
    table.insert(4205, 3)
    table.insert(4600, 12)
    table.control("release")
    table.control("drain")
    table.clear()

    # reset with an insert writing, a delete queued and the next insert planned
    table.case("reset_both_stages_busy", 5, 5)
    for block in range(8):
        table.insert(5120 + 100 * block + 50, 90)
    table.control("drain")
    _, moves, _ = table.insert(5171, 150)
    expect(moves > 0, "the insert before the reset moves blocks")
    table.delete(5370)
    table.insert(5400, 20)
    table.reset()
    table.insert(5200, 10)
    table.insert(5201, 5)
    table.insert(5199, 40)
    table.delete(5200)
    table.control("drain")
    table.clear()

    print("\n".join(table.lines))


if __name__ == "__main__":
    main()
