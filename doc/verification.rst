Illescas-ACL verification
=========================

The block is verified against its interface specification by simulation and
by proofs at reduced sizes. The Python transaction-level model in
``dv/model`` implements the four range encodings, the expansion case tables,
first-match semantics, placement in the interleaved order, the write slots of
every command and the command and register behaviour. It writes the case
files of the top-level tests, with every expected result, completion, register
value and count of write slots and the terms of every command's completion
limit, and the top-level testbench replays them on
``ila_top``, under random gaps and backpressure or with every ready held
high. The hardest units also have testbenches of their own, whose expected
values come from a reference model inside the testbench or from the Python
model. Every simulation starts from random initial state
(``+verilator+rand+reset+2``) and runs with assertions on. Every test passes a
fixed seed, which also sets the initial state. Every testbench but the
fixed-length ``test-ordering`` stops on a cycle watchdog.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Make target
     - Stimulus and checks
   * - ``test-model``
     - The model's encodings and expansions against the worked examples of
       the specification and against brute force at small widths, the CGFE
       bounds against SRGE and DIRPE, placement, statuses and the case
       generators. The interleaved order is checked against a walk of the
       priority order and the examples of the specification, result entries
       in regions of every size, the write slots, entry writes and split
       costs of inserts counted in slots, and the terms of the completion
       limit of inserts, deletes and refusals. A replay of random inserts and
       deletes in regions of one, two and three banks works out every split,
       displacement, move order and copied entry from the specification text
       without the model's placement code, and compares the table and the
       result of 16 keys after every commit change with the model.
   * - ``test-range_encoder``
     - Every mode on corner and random values against a reference encoder,
       with the encoder's own checks of each mode's code
   * - ``test-key_builder``
     - Key word selects, range sources, bank enables and disabled profiles,
       with a profile's settings changed in one cycle of eight at random under
       lookups in flight, and a reset with searches in flight
   * - ``test-search_arbiter``
     - Write spacing, slot markers of one to eight banks from both staging
       sets, the limit of outstanding lookups, commit changes beside lookups,
       result backpressure, commit changes held for waiting profile writes
       with the window drained after nine cycles of hold
   * - ``test-write_slots``
     - Both staging sets against a model of the sets, with the marker delays
       of the top or random delays of 2 to 8 cycles from the grant to the
       bank firing and 1 to 11 cycles from there to the action firing, four
       past those of the top. Each marker is driven one cycle before it
       fires. Random slot sizes, load gaps and grant delays, and full slots back to back at
       spacings of 16 and 4 cycles, where at 16 every grant must follow the
       one before by exactly 16 cycles. Reset while a set is loaded and in
       every cycle between a grant and its action writes, after which nothing
       may be written. The test fails unless slots of every size from one to
       eight banks occur, both sets are in flight together, a set is loaded
       while the other is in flight and a bank marker arrives in the cycle
       after its grant.
   * - ``test-tcam_bank``
     - Writes, searches and the compare-in-the-key-cycle rule of the macro
   * - ``test-match_resolver``
     - Commit changes through ``ila_commit_convert`` into the resolver,
       against a reference that places positions by division. Every position
       of regions of 1, 3, 5, 7 and 8 banks against a later or an earlier one,
       ranges across rows and ranges that leave banks of the region empty, a
       clear and a set in one change, a change beside a lookup, and two
       regions side by side whose idle banks hold their last hit vector with
       committed entries. Then 50,000 random slots with random enables and
       resets, the banks that are not searched giving zeros, ones, random or
       held vectors. Every converted change and the commit vector are
       compared in every cycle. The reduced table runs regions of one and two
       banks.
   * - ``test-action_fetch``, ``test-result_queue``, ``test-fifo``
     - Action reads beside write slots that write every part in one cycle,
       with the RAM model and with the macro tiling, in-order results under
       stalls, and the queue flags and head against a queue model at depths 1,
       2, 3, 5 and 16, with push and pop in one cycle at every occupancy from
       one entry to one short of full
   * - ``test-rule_expander``
     - Random 16-bit rules in all modes, the cross product, statuses,
       discard and back-to-back rules under backpressure, against the
       strings of ``dv/unit/rule_expander/expander_vectors.py``, the
       testbench's own Python implementation of the case tables, which
       shares no code with the model
   * - ``test-rule_expander_w8``, ``test-rule_expander_w4``
     - Every range at 8 and 4 bits in all seven modes against the strings of
       ``expander_vectors.py``
   * - ``test-update_engine``
     - Placement, move chains in both directions, chains to region edges,
       refusals, the placement policy and the overlap cases, against a
       placement model and the Python model. Directed write-slot cases in
       regions of three and five banks cover a rule that fills one slot and
       one that crosses a row, a block moved by less and by more than its
       size, a tie by slots, a downward split that is cheaper in slots, a
       chain whose targets run across rows, chains to both ends of banks 5 to
       7, and the largest rule of the budget into exactly its room. Dense
       churns in regions of one, three, five and seven banks and a churn of
       the whole table follow. Every granted slot must be the reference's
       next slot, land on free entries and follow the commit change of the
       block before it. The test fails unless full slots occur in regions of
       three, five, seven and eight banks.
   * - ``test-update_engine_rate``
     - The churn of the specification on the whole table, 4,000 commands on
       each of ten seeds without backpressure. Each seed prints its cycles per
       command and its write slots and entry writes per insert. A seed above
       450 cycles per command, or one without its figures, fails the test.
   * - ``test-update_engine_macro``
     - The cases of ``test-update_engine`` with the RAM wrappers built from
       the macro model, so the rule table and the link memories read through
       four macro rows. The build selects the macros with ``ILA_RAM_MACROS``
       instead of ``SYNTHESIS`` so that the assertions stay in. The rule table
       and the links are compared word by word as in the flop build, and the
       mirror only through the entries that the engine writes.
   * - ``test-sram_sp``
     - The RAM wrapper alone, every word written and then 40,000 random
       reads, writes and idle cycles against an array in the testbench. The
       read data is checked in every cycle, two cycles after its read and
       then held until the next read. The flop build runs at 8,192 x 14, and
       the macro build at 8,192 x 14 (four rows), 6,144 x 27 (three rows) and
       2,048 x 717 (19 columns). The test fails unless reads of different
       rows follow one another where there are several rows.
   * - ``test-cmd_if``
     - Packet parsing, FORMAT cases, early statuses, the profile snapshot,
       intake held at four commands, reset inside a packet
   * - ``test-reg_block``
     - Every register, every refusal cause of a profile write, write strobes,
       same-cycle read and write, counters, reset, random traffic against a
       register model, and a wait of at most nine cycles when the commit
       changes follow the arbiter's hold
   * - ``test-regs_pair``
     - A profile write meeting a command header at each offset around the
       cycle it takes effect
   * - ``test-reset_sync``
     - Release on the second edge after the input rises, at every phase, with
       short pulses, and assertion between edges
   * - ``test-expansion``
     - The expansion proof's harness and its assertions in every mode at 8
       bits, on 4,000 random ranges and values per mode, the simulation twin
       of the expansion proof
   * - ``test-ordering``
     - The lookup path and the write slots on the 16-entry table in the one-
       and the two-region layout, with random loads, slots and commit
       changes, the simulation twin of the ordering proof
   * - ``test-top_<case>``
     - Case files of the model replayed on ``ila_top`` (table below)
   * - ``gls-rtl``
     - The gate-level testbench and its case on the RTL: separate command and
       lookup windows, the result port held up to the limit of 15 lookups,
       commands with lookups on the rules they change, reset in traffic

The top-level cases are listed below. Each case sets its fixed testbench
seed in a make variable of its own, and three pairs of cases use the same
value. The testbench adds random gaps and backpressure except under
``+always_ready``, which holds every ready high and leaves out the gaps. The
measured churn seeds, ``stall``, ``region_isolation``, ``intake_beats`` and
the overlap, hazard, slot, pace and FULL cases run that way, except where their entry below names random
gaps and ready, and those that need a held port or a stall make it with
records of their case file.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - ``ranges``
     - Match exactly when in range, every mode on the corner ranges
   * - ``fields``
     - One, two and three range fields with overlapping rules
   * - ``status``
     - Every completion status and the precedence of causes
   * - ``profile``
     - Every register, refused and applied profile changes
   * - ``back2back``
     - Back-to-back inserts and deletes with lookups in flight, adjacent
       regions
   * - ``delete_chain``
     - Deletes under lookups that hit the rule, the table full after a long
       move chain
   * - ``r5_write``
     - Eight turns of a delete and an insert of the next rule number under a
       stream of lookups on both rules' keys. Every rule lands at its own
       number, so no freed entry is written again, and the case does not
       reach review case R5 of the *Design review*.
   * - ``reset``
     - Reset in mid traffic, then a transfer on every port in the first
       cycle after it
   * - ``stall``
     - Latency around a result-port stall
   * - ``write_offset``
     - A profile write at each offset after the last delete and against a
       command header, with ``STATUS`` polled (`Profile write waits at the
       top`_)
   * - ``churn_s1`` to ``churn_s3``, ``stress``
     - The churn workload of the specification on three seeds, with the rate
       targets, and the churn stress (next section). Each ends with reads of
       the counters, ``LOOKUPS`` and ``HITS`` included.
   * - ``disabled_region``
     - A disabled profile's old region neither blocks changes nor searches
   * - ``overlap_o1`` to ``overlap_o3``
     - Overlapped commands: a delete and a new insert of a moved neighbour,
       an insert placed beside the previous one, refusals behind a large insert
   * - ``overlap_cplfull``, ``overlap_reset``
     - Commands with the completion port held not ready, and reset while
       commands are planned, written and queued
   * - ``region_isolation``, ``region_isolation_random``
     - Two profiles with rules on the same keys and a disabled profile,
       looked up in turn, with the banks that are not searched holding their
       last hit vector (``+tcam_idle=hold``) or giving random bits
       (``+tcam_idle=random``)
   * - ``edges``
     - Every mode on every range field position, with all three fields
       enabled, on single values, two-value ranges and halves at 0, 32767,
       32768 and 65535, the full range and [1, 65534]. The rule's care bits
       hold the unused encoded words and a zero select at zero.
   * - ``priority``
     - First match across banks, a rule across position 2048 whose entries
       lie in every bank of its region, equal rules at adjacent numbers, one
       rule at entries 0 and 4095 of a region, a value that matches two
       strings of one rule, the same ranges in two profiles, extreme tags and
       actions, and entry 8191
   * - ``header``
     - Reserved header bits, range fields of a delete and of a disabled
       field, the upper half of the action beat, every unknown opcode as one
       and as seven beats, refusals returning the header's profile and rule
   * - ``registers``
     - Every offset of the map read, every read-only offset and every
       unmapped offset below the profile registers written and a few
       unmapped offsets above them, every profile register of every profile
       written with random data, strobes and low address bits, ``ERROR``
       cleared bit by bit, a read and a write taken in one cycle, ``STATUS``
       and a refused profile write while completions are held, ``STATUS``
       read from two cycles before to two cycles after an insert header, and
       the counters read while lookups and commands flow
   * - ``stall_update``
     - Result-port stalls of 20, 150 and 2,500 cycles with 15 lookups
       outstanding while an insert moves up to 56 blocks and a delete runs.
       Then reset during a stall that holds 15 lookups, 300 cycles after the
       header of an insert that moves seven blocks.
   * - ``intake_beats``
     - Three turns with the completion port held. Three inserts are sent,
       and a read of ``STATUS`` must show the entries of the third one
       occupied, so it has been counted and no intake pause is left. The
       fourth command follows, an insert of seven beats, an insert of ten
       beats or an unknown opcode with four beats after its header, and
       then a fifth insert. Every beat after the fourth header must be taken
       in the cycle in which it is offered, and the fifth header waits for
       the first completion.
   * - ``exact_fill``
     - One rule that fills a whole region of 1,024, 4,096 and 3,072 entries,
       budgets met exactly, and expansions past 16,383 entries refused with
       FULL
   * - ``interleave``
     - Profile writes two to seven cycles before a header and in the cycle
       the write takes effect, after a refused header and a refused
       completion, and to other profiles
   * - ``full_churn``
     - A region refilled to exactly no free entry 62 times, with inserts
       refused FULL by one entry
   * - ``reset_packet``
     - Reset in the middle of a command packet and during an insert's move
       chain
   * - ``profile_soak``
     - Commands of all four profiles in progress at once, random layouts in
       every mode, and profile writes racing other profiles' commands
   * - ``hazard_same_rule``
     - An insert followed at once by a delete of the same rule and the number
       inserted again, with header gaps of 0 to 400 cycles
   * - ``hazard_chain_delete``
     - A delete of a block that a move chain carries (nearest, farthest,
       middle, on a downward chain, on a chain split over both sides)
   * - ``hazard_gap_sides``
     - Inserts at both ends of one free run at once, the rest filled exactly,
       then inserts that move the blocks just placed
   * - ``hazard_full_pair``
     - A full region with an insert and a delete together, an insert that
       needs exactly the entries just freed, and two deletes feeding one insert
   * - ``hazard_profiles``
     - Move chains of four profiles interleaved, with the completion port held
       and the result port stalled
   * - ``hazard_move_every_cycle``
     - Lookups on a rule in every cycle of its move, up and down, by 1, 2,
       30, 59, 60 and 61 entries, around the block's own size of 60 entries
   * - ``hazard_chain_order``
     - Seven move chains in each of three regions, of one, two and five
       banks, each region packed but for the chain's site at its top: three,
       four and six blocks on both sides of the gap, one block above and five
       below, five above and one below, eight above only and eight below
       only. Blocks are moved whole, by exactly their size and by less, and
       free runs between blocks shorten the moves away from the gap. Every
       moved block has one key whose reported entry its commit change alters,
       and the new rule has one. These keys, at most 13, are looked up in
       turn in every cycle from the insert's header until after its
       completion.
   * - ``hazard_neighbour_moves``
     - Six turns in each region of ``hazard_chain_order``, at a site of
       seven blocks near the region's top. Both neighbours of a block are
       deleted back to back, in either order, and an insert follows at once
       whose move chain carries the block up or down, by less than its size
       or whole, or splits the shortfall over both sides. The chain goes on
       past the deleted neighbour to the blocks beyond it. In the last turn
       the block is deleted after its neighbours and its run is taken by an
       insert that moves the blocks above. The block and the block past the
       upper neighbour share a key group with the deleted rule below each of
       them, so the first match of those keys falls through to them when the
       delete is committed. One key of every moved block, deleted rule and
       new rule is looked up in turn in every cycle from the first header,
       for 16 cycles per write slot and 400 per command of the turn, and the
       rules of the site are looked up again on the settled table.
   * - ``hazard_neighbour_inserts``
     - Seven turns in each region of ``hazard_chain_order``, with lookups as
       in ``hazard_neighbour_moves``. A rule is inserted between two rules
       right after the delete of the upper or the lower one, where it fits
       in the freed run, moves the blocks above or moves the blocks below.
       A rule is inserted between two rules and followed at once by the
       delete of its upper or lower neighbour or of both, then by inserts
       whose move chains carry the new rule and its neighbours up, down or
       both ways. In one turn the new rule is deleted again before the
       chain that carries its old neighbours.
   * - ``hazard_expander``
     - Rules whose expansion count outlasts the writes before them, refused
       with EXISTS, FULL and BUDGET after long counts
   * - ``hazard_delete_burst``
     - Bursts of deletes and NOT_FOUND refusals, then refills
   * - ``hazard_reset_sweep``
     - Reset at 26 points across a move chain and the commands behind it,
       some with completions held and some inside a result stall
   * - ``hazard_soak_s1`` to ``_s3``
     - A seeded mix of the command hazards above, without resets, with
       FORMAT, RULE, RANGE and PROFILE refusals (PROFILE only in the first
       two), the second with random ready and gaps
   * - ``profile_wait``
     - 400 deletes of one profile sent back to back while 300 writes to the
       registers of the other three profiles, applied and refused, and
       lookups of all four profiles are spread over them, then 220 inserts
       with move chains in one bank of that profile under a steady stream of
       such writes, with ``STATUS`` polled
   * - ``slot_full``
     - Slots that write every bank of the region, in regions of 1 to 8
       banks. Each region takes a rule of *b* entries at its first
       number, one of 2\ *b* at its last, one of *b* + 1, a rule that moves its
       neighbour by exactly *b* entries, and another of 2\ *b*.
   * - ``slot_block_move``
     - A block of 60 entries near the top of regions of three and five banks,
       moved up and then down by 1, *b* - 1, *b*, *b* + 1, 59, 60, 61 and
       2\ *b* + 1 entries under lookups aimed at it, with a result-port stall
       of 400 cycles in one turn
   * - ``slot_wrap``
     - Move chains of three or more blocks of 12 entries whose blocks start
       in different banks of a row, in regions of five and three banks, with
       a moved block deleted in every other turn
   * - ``slot_edges``
     - Rules at both edges of adjacent regions of three banks and a region of
       two, then inserts that pile blocks against the edges until every
       profile's rules reach both ends of its region
   * - ``slot_regions``
     - The same edge runs on two profiles in adjacent regions of one and
       three, five and three, and seven and one banks
   * - ``slot_reset``
     - Reset 0 to 33 cycles after the first write slot of an insert, with
       and without a move chain, in regions of four banks and one bank. A
       transfer on every port follows in the first cycle after reset, then
       lookups that must miss the old rules and the rule inserted again as in
       an empty table.
   * - ``slot_largest``
     - A rule of the whole reset budget (900 entries) into regions of three,
       one and four banks with exactly that many free entries, inserts
       refused FULL after it, and the rule again at the region's first number
   * - ``slot_spacing``
     - Rules of 900, 870, 841 and 900 entries in eight banks, each entry
       looked up while it is written, then each rule deleted under every
       third of those lookups. At least 437 write slots must follow the one
       before by exactly 16 cycles.
   * - ``slot_geometry``
     - Every region of one to eight banks from every first bank, 36 in all,
       with the banks on either side given to two other profiles. In each
       region two rules that match one key lie at the last bank of a row and
       the first bank of the next, at rows 1, 511 and 1021, with rules of the
       same key in the neighbouring regions. Each rule of a pair is deleted
       and inserted again at once at its position, and the second is then
       replaced by a rule of *b* + 1 entries from the same position. Rules
       at the region's first and last numbers move the pairs of rows 1 and
       1021 across a row. The region is filled exactly, an insert is refused
       FULL, and the rule at the first number is deleted and one of its size
       inserted near the top, so that every block between moves down by
       2\ *b* + 1 entries, followed by another FULL refusal. In regions of
       one and two banks the lowest rule of 900 entries is then deleted and a
       rule of 900 entries inserted near the top of the full region.
   * - ``slot_wrap_rules``
     - Rules of several entries across the end of a row, in 17 regions of one
       to eight banks over seven layouts, with every range mode in two or three
       region sizes. Each region holds three such rules of 2 to 24 entries (2
       to 18 on the fixed seed), near its first row, its middle and its top,
       with 1 to all but one of their entries before the wrap. In the reflected
       modes about seven in ten are placed so that one value matches a string
       before the wrap and a string after it. Each rule has a higher-priority
       rule of its key just before it over part of one entry after the wrap,
       and a lower-priority rule just after it over the whole rule or its low
       end. Rules of one entry of other keys, two below and one above, make the
       move chains take the direction wanted. Every entry, every value that
       matches several strings and the neighbours of the ranges of the three
       rules are looked up. Each rule is then moved up by 1 to *b* entries by
       an insert just below it, deleted and inserted again at once, and moved
       down into the space freed below it by an insert just above it, always
       staying across a wrap. The keys of every command's rules are looked up
       in every cycle while the commands are in flight, and the lookups of
       every entry are repeated afterwards. The generator counts, by mode, the
       lookups after a drain whose first match lies after a wrap inside the
       rule, with the lower rule hit and missed and after a move, those that
       the higher rule wins over an entry after the wrap, and in the reflected
       modes those that match the rule on both sides of the wrap. It fails
       unless each count is at least one. A key matches exactly one string of a
       range in prefix and DIRPE, so these modes have no match on both sides.
   * - ``slot_profile_writes``
     - Regions of four and three banks packed with blocks, with move chains
       in both, deletes of carried blocks and rules deleted and inserted
       again at once, while about 3,900 profile writes are spread over the
       write slots. The writes go to every register of the four profiles:
       region moves, enables and refused overlaps of the two profiles
       without rules and refused writes to the two with rules. The profile
       of three banks is then emptied and moved to banks 6 and 7, to bank 5
       and back to banks 5 to 7 while profile 0 moves blocks, and is filled
       in each new region with its inserts between those of profile 0.
       Lookups of all four profiles are streamed throughout, and ``STATUS``
       is polled.
   * - ``slot_backpressure``
     - Move chains, deletes of carried blocks and rules deleted and inserted
       again at once, in regions of six and two banks and then of four, three
       and one, with random gaps and ready on every port, result-port stalls
       of 300 to 900 cycles that hold 15 lookups while slots are written, and
       the completion port held. The smallest region is then filled exactly,
       refused FULL, and given a rule at its top of the size of one deleted
       at its bottom, inside a stall. This is the one slot case run without
       ``+always_ready``.
   * - ``slot_reset_chain``
     - Reset 15 to 3,000 cycles after the first write slot of an insert that
       moves 50 or 74 blocks in 358 to 590 slots, in regions of seven banks
       from bank 1, six from bank 2 and two from bank 6, with lookups on the
       moved blocks up to the reset and three commands queued behind the
       insert. A transfer on every port follows in the first cycle after
       reset, then lookups that must miss the old rules and rules placed as
       in an empty table.
   * - ``slot_partial_moves``
     - The moves of ``slot_block_move`` in regions of two banks from bank 1,
       four from bank 3, six from bank 0, seven from bank 1 and eight. In
       each region a block of 60 entries near the top is moved up and then
       down by 1, *b* - 1, *b*, *b* + 1, 59, 60, 61 and 2\ *b* + 1 entries
       under lookups aimed at it, with a result-port stall of 400 cycles in
       one turn.
   * - ``pace_results``
     - Lookups in every cycle while the result port is ready in one-cycle
       pulses every 2 to 17 cycles, toggles every cycle or follows three
       other patterns, with an insert and a delete in flight in six of the
       turns. Then lookups one at a time with random gaps around the transfer
       rate, so that the number of results waiting drifts between none and
       15, and bursts of 15 lookups drained by pulses.
   * - ``pace_completions``
     - Ten turns of 36 commands sent back to back, about six in ten refused
       by their status (FORMAT, PROFILE, RULE, RANGE or NOT_FOUND) and the
       rest deletes of present rules or an insert and a delete of a new rule.
       The completion port toggles or is ready in pulses of one or two cycles
       every 3 to 10 cycles, after a hold of 200 cycles in every third turn,
       and the result port toggles in two turns.
   * - ``pace_reset``
     - Eight resets, each while results wait behind a result port that is
       stalled or ready in pulses and completions wait behind a completion
       port that is held or ready in pulses, with five commands sent. After
       each reset a transfer is made on every port in the first cycle, and
       both ports then toggle for 800 cycles under lookups and refusals.
   * - ``full_edge``
     - The FULL check made right after a free count changes. The four
       profiles own regions of one, one, two and four banks, each packed
       with large rules below 160 positions at its top that hold small
       blocks and a few free entries. In each of 60 turns one or two
       deletes, an insert that fits, an insert whose move chain takes the
       last free entries or all but one or two, or an insert refused FULL is
       followed at once by an insert of one entry less than the free entries
       of its region, of exactly as many or of one more, with and without a
       move chain. The insert goes to the region of the command before it in
       half of the turns and to another profile's region in the other half.
       A second insert into the same region follows and fits, or misses by
       one entry, what the first one left. The headers run back to back, and
       keys of every command's rule, moved blocks and neighbours are offered
       in every cycle while the commands of a turn are in flight. The generator
       fails unless each of the three sizes and the insert with a move chain
       occur at least ten times.
   * - ``full_edge_gaps``
     - The turns of ``full_edge`` on another seed, with an idle record
       between the commands of a turn of the earlier command's beats plus 0
       to 6 cycles, and of its beats plus 24, 48 or 96 cycles after the
       first command of every sixth turn, so that it can complete before the
       next header. The idle cycles seen at the port are fewer where the
       block pauses intake.
   * - ``full_settle``
     - The FULL check made on a free count that the command just before the
       insert changed, as early as the ports allow (`FULL decisions on a
       changed free count`_). The regions are those of ``full_edge`` with
       zones of 40, 160, 96 and 160 positions, and every region is full
       between cells. A cell deletes zone blocks and fills their entries
       again, and each insert that it aims at the free count, of exactly as
       many entries or of one more, follows the change at once. The change
       is an insert into the same region, a delete in a region that already
       has free entries, the delete of a block in a full region whose size
       the insert needs, or an insert into another region while inserts
       into two regions alternate. The aimed entries are split between the
       two fields at random. In three of four cells an insert of as many
       write slots as a zone allows runs in a third region right before the
       change. Fourteen rounds of the eight pairs of change and edge run in
       a random order, one to three cells back to back, with keys of every
       command's rules offered in every cycle as in ``full_edge``.
   * - ``full_sweep``
     - The FULL check made at every cycle offset after a free count changes
       (`FULL decisions at every offset`_). The regions are those of
       ``full_edge`` with zones of 48, 48, 64 and 64 positions, full between
       cells. In each cell one change is followed by an insert of exactly the
       free entries or of one more, whose header is offered a set gap after
       the last beat of the change. The changes are an insert of one to
       three entries into the same region, an insert there that moves
       blocks, a delete in a region that already has free entries, the
       delete of a block whose size the insert needs, an insert into another
       region and a delete in another region. The gap takes every value
       from 1 to 200 cycles after an insert and from 1 to 64 after a delete,
       with both edges, in a random order. Keys of every command's rules
       are offered in every cycle.
   * - ``full_sweep_held``
     - The cells of ``full_sweep`` on another seed, with the completion port
       held for the gap plus 700 cycles from the start of the change's run
   * - ``full_sweep_stall``
     - The cells of ``full_sweep`` on another seed, with the result port
       stalled in the same cycles
   * - ``full_sweep_held_stall``
     - The cells of ``full_sweep`` on another seed, with the completion port
       held and the result port stalled in the same cycles

In every case the top-level testbench also checks, cycle by cycle, what the
interface specification fixes at the ports:

* every ready and valid output low from the assertion of ``rst_ni`` until the
  block leaves reset,
* valid and payload held until the transfer on every channel, and
  ``cpl_tlast_o`` high on every completion,
* ``lookup_tready_o`` low with 15 lookups outstanding, and low below that only
  while a command is in progress and at least 16 cycles after the previous
  such cycle,
* each result offered exactly in its due cycle, and compared in full with the
  results that the model allows in its window of versions, in commit order
  with the results before it,
* no header taken while four commands are in progress, and every completion
  compared in full in command order,
* every completion offered and every intake pause ended within the limits of
  the command path (`Command latency at the top`_),
* write and read requests taken exactly when the register rules allow, read
  responses in the next cycle, write responses in the next cycle outside
  the profile registers, and 2 to 10 cycles after the write for a profile
  register,
* the write slots between two points at which the case waits for the block
  to drain, counted as the cycles in which ``lookup_tready_o`` is low below
  the limit of 15 lookups, equal to the model's count for that stretch.

A write slot in a cycle at the limit of 15 lookups cannot be seen at the
ports, so a stretch with such cycles is checked against the bounds that they
allow. A stretch cut by a reset may hold fewer slots than the model gives but
never more. Every case prints the number of slots that followed the one
before by exactly 16 cycles, and ``slot_spacing`` fails below its threshold.

The protection inputs ``axil_awprot_i`` and ``axil_arprot_i`` take random
values in every cycle.

Result and completion ports under backpressure
----------------------------------------------

The result queue holds up to 16 results, and the command path holds
completions in the completion queues of the update engine and of the command
interface, two each, behind the in-progress order of the command interface. A
fault in one of these queues shows at the ports as a result or completion that
is lost, duplicated, reordered or changed while it is offered. The checks of
every case catch each of these: results are compared with their tags in
acceptance order, completions in command order, and the assertions
``a_result_held`` and ``a_cpl_held`` fail on a payload that changes before its
transfer.

A ``pace`` record of the case file sets the ready of the result or completion
port to a repeating pattern of high and low cycles for a given number of
cycles, in place of the random ready. A result is taken to arrive at the
result port in its due cycle, 14 cycles after its lookup, and to wait from
then until its transfer. Every top-level case counts the cycles of the result
port by the results waiting before the cycle, by an arrival and by a transfer,
and prints the counts. ``pace_results`` (``+result_bins``) fails unless each
of the following 45 cells is reached:

* an arrival and a transfer in one cycle with 0 to 14 results waiting, where
  one result waiting is the queue drained to empty while a new result arrives,
* an arrival alone with 0 to 14 results waiting,
* a transfer alone with 1 to 15 results waiting.

The completion port shows neither completion queue, so its counts are of
what the port shows. A completion transfer in the cycle after the one before
is counted by the commands left in progress after it, and so is a completion
offered in the cycle after the transfer of the one before it.
``pace_completions`` (``+cpl_bins``) fails unless back-to-back transfers
occur with 0, 1 and 2 commands left and completions offered at once occur
with 1, 2 and 3 left. ``pace_reset`` (``+reset_bins``) prints the results
waiting and the completion port at every reset, and fails unless every reset
finds a result waiting and a completion offered.

.. list-table:: Reach of the port counts on the current RTL
   :header-rows: 1

   * - Make target
     - Result-port cells reached, of 45
     - Back-to-back transfers, 0 to 3 left
     - Offered at once, 1 to 3 left
     - Resets with both waiting
   * - ``make test-top_pace_results``
     - 45
     - 6, 0, 0, 0
     - 6, 0, 0
     - none
   * - ``make test-top_pace_completions``
     - 24
     - 1, 2, 4, 11
     - 6, 13, 184
     - none
   * - ``make test-top_pace_reset``
     - 38
     - 0, 0, 0, 0
     - 3, 3, 5
     - 8 of 8
   * - ``make test-top_stall``
     - 31
     - 0, 0, 0, 0
     - 0, 0, 0
     - none
   * - ``make test-top_overlap_cplfull``
     - 1
     - 1, 4, 2, 2
     - 1, 4, 4
     - none

Of the earlier cases, ``stall`` reaches every cell of an arrival alone and of
a transfer alone, but an arrival and a transfer in one cycle only with no
result waiting. No earlier case paces either port, and in the resets of
``hazard_reset_sweep`` the completions are held or the result port is
stalled, never both. The completion counts are reached by the held port of
``overlap_cplfull`` as well, but not under a toggling or pulsed ready. The
other earlier cases were not run for these counts.

Rows ``f211`` to ``f216`` of ``make faults-top`` plant faults in ``ila_fifo``
itself, so every instance carries the fault: the result queue, the order
queues of the command interface and of the update engine, and both completion
queues. Each row names the pace case aimed at what its fault breaks, and every
row was killed by it. In five rows an assertion of ``ila_fifo`` stops the run
first, so those copies were also run by hand with the simulator's error limit
raised (``+verilator+error+limit``), which lets the testbench run on past the
assertions of the RTL. The results are given in `Planted faults of the
top-level tests`_.

FULL decisions on a changed free count
--------------------------------------

An insert is refused with FULL when it needs more entries than its region
has free after every command before it. The ports show neither the cycle in
which the block changes a free count nor the one in which the FULL check
reads it. ``full_settle`` therefore sends the insert as early as the ports
allow. Its header is offered in the cycle after the last beat of the command
that changes the count and is held until the block takes it, with every ready
held high, and keys of the commands in flight are looked up in every cycle.

A ``settle`` record in the case file names the change that the next
command meets (``insert``, ``delete``, ``freed`` or ``other_region``) and
its edge (``exact`` or ``over``). The testbench checks each record against
the model's completions when it reads the case file. The command just before
the insert, with no waiting record between them, must be an insert for
``insert`` and ``other_region`` and a delete for the other two, completed
OK, in the insert's region or, for ``other_region``, in another. The insert
must complete OK for ``exact`` and FULL for ``over``. A ``freed`` delete
frees exactly the insert's entries, or one less for ``over``, and a
``delete`` leaves more free than that.

A settle insert is reached when ``cmd_tvalid_i`` was high in every cycle
from the last beat of the command before it to its header. For each pair of
change and edge the testbench prints the inserts reached and three spans of
them: the header after the last beat of the command before, the header from
the offer of that command's completion, and the insert's own completion
offer after that offer. It also counts the own completions offered in the
very next cycle. With ``+settle_bins`` the test fails unless every one of
the eight pairs is reached, and the generator fails unless every pair is
planned at least ten times. A negative span below is a header taken before
the completion offer.

.. list-table:: Reach of ``make test-top_full_settle`` on the current RTL, 228,123 cycles
   :header-rows: 1

   * - Change and edge
     - Reached
     - Header after the last beat
     - Header from the completion offer
     - Own completion after the offer
     - In the next cycle
   * - ``insert exact``
     - 14 of 14
     - 1 to 354
     - -1,824 to -130
     - 128 to 458
     - 0
   * - ``insert over``
     - 14 of 14
     - 1 to 123
     - -2,069 to -153
     - 1 to 19
     - 13
   * - ``delete exact``
     - 13 of 13
     - 1 to 123
     - -1,551 to -18
     - 145 to 1,599
     - 0
   * - ``delete over``
     - 11 of 11
     - 1 to 121
     - -1,450 to -18
     - 1 to 107
     - 9
   * - ``freed exact``
     - 14 of 14
     - 1 to 1,593
     - -1,920 to -17
     - 31 to 2,111
     - 0
   * - ``freed over``
     - 14 of 14
     - 2 to 486
     - -640 to -17
     - 1 to 111
     - 9
   * - ``other_region exact``
     - 42 of 42
     - 1 to 123
     - -2,431 to -236
     - 16 to 1,445
     - 0
   * - ``other_region over``
     - 28 of 28
     - 34 to 1,277
     - -2,580 to -231
     - 1 to 57
     - 26

Every settle header was taken before the completion of its change was
offered, at the closest 17 cycles before it, because the block takes the
next header while the command before it is in progress. A header taken more
than one cycle after the last beat was held by an intake pause or by four
commands in progress. A FULL completion offered in the cycle after the
completion of the change had been decided by then, so that insert waited for
the change rather than arriving after it. This is the earliest decision that
the completion port can show, and 57 of the 67 FULL inserts reached it. The
other ten completed 6 to 111 cycles after the completion of the change.
Eight of them were in cells without the insert in a third region, and two
were ``other_region`` inserts after an insert of two or four entries into
the other region. An exact insert completes after its write slots, so the
ports do not show when it was decided.

Two runs by hand, outside any make target, showed that the reach can fail.
The case file without its ``freed over`` records failed on that pair, and
the case under random gaps and ready reached fewer inserts of every pair,
for example 9 of 14 for ``freed over``. The case has not been run on a copy
of the RTL whose free count is registered one cycle late, so it is not
known whether it catches that fault.

FULL decisions at every offset
------------------------------

A FULL decision on a free count that misses the last change can be seen at
the ports. Commands take effect one at a time in arrival order, so an insert
whose entry count lies between the free count before the change and the one
after it gets the wrong status. After an insert into the same region, an
insert of one entry more than the free count completes OK where the model
gives FULL. After a delete, an insert of exactly the free count is refused
FULL where the model gives OK. The completion shows either, and so do the
lookups of the rule and the occupied entries of ``STATUS`` afterwards. A
change in another region leaves the free count of the insert's region as it
was, so only a decision on the wrong region's count would show there. The
ports do not show in which cycle the block changes a count or reads it, so
the sweep cases move the insert's header one cycle at a time across the
change.

A ``settle`` record may name a gap as its third field. The testbench then
offers the insert's header exactly that many cycles after the last beat of
the command before it, and counts the gaps at which the header was taken. A
header that the block holds past its gap is counted apart. The sweep cases
add two changes to the ``settle`` record: ``moves``, an insert into the same
region that must move entries of other rules, and ``other_delete``, a delete
completed OK in another region. Under ``+settle_sweep`` a run fails unless
each of the twelve pairs of change and edge has its header taken at every
gap from 1 to the largest gap of its records.

Each cell first deletes the zone blocks that it needs and lets the block
drain. The change then runs with its own lookups, after the refused delete
that opens every run and 64 idle cycles, so that this delete has left the
rule expander and no intake pause holds the aimed header. The aimed insert
follows at its gap, and inserts of 2 to 12 entries fill every region again.
In ``full_sweep_held`` and ``full_sweep_held_stall`` the completion port is
held, and in ``full_sweep_stall`` and ``full_sweep_held_stall`` the result
port is stalled, for the gap plus 700 cycles from the opening delete.

.. list-table:: Reach of ``make test-top_full_sweep`` on the current RTL, 1,847,137 cycles
   :header-rows: 1

   * - Change
     - Gaps taken, each edge
     - Header from the offer of the change's completion
     - Headers after that offer, exact and over
   * - ``insert``
     - 1 to 200
     - -417 to 150
     - 48, 50
   * - ``moves``
     - 1 to 200
     - -915 to 38
     - 1, 1
   * - ``delete``
     - 1 to 64
     - -12 to 51
     - 51, 51
   * - ``freed``
     - 1 to 64
     - -12 to 51
     - 51, 51
   * - ``other_region``
     - 1 to 200
     - -468 to 151
     - 52, 44
   * - ``other_delete``
     - 1 to 64
     - -12 to 51
     - 51, 51

No header was held past its gap. A delete's completion is offered 13 cycles
after its last beat, so the sweep runs 51 cycles past it. An insert that
moves blocks completes later than 200 cycles after its last beat in all but
two cells, so its sweep stops before the completion and does not reach every
offset after it. ``make test-top_full_sweep_stall``,
``make test-top_full_sweep_held`` and ``make test-top_full_sweep_held_stall``
took every gap of every pair as well, with no header held past its gap, in
2,046,877, 2,078,468 and 2,138,313 cycles. With the completion port held,
the port shows the change's completion only once the hold ends, so the spans
from its offer say nothing there.

The four sweep cases were run by hand, outside any make target, on a copy of
the RTL with row ``f217`` applied, which settles the free counts for two
cycles instead of four. Each run was stopped by ``a_full_of_count`` in cycle
296, during the fill of the regions. With the error limit raised
(``+verilator+error+limit+100000``) every run passed every check of the
testbench, while ``a_full_of_count`` fired 2,278 times in ``full_sweep``,
2,406 in ``full_sweep_held``, 2,258 in ``full_sweep_stall`` and 2,433 in
``full_sweep_held_stall``. Every count that the runs print, down to the cycles
of the longest completion and intake pause and the spans of every sweep pair,
equals that of the unchanged RTL. The log of ``full_sweep`` with ``+verbose``,
which prints every transfer on every port with its cycle, was taken by hand on
both copies and is the same line for line (2,092,255 lines), so the fault
changed no decision and no cycle that the ports show. None of the inserts that
a stale count would change, those one entry over after an insert into their
region and those of exactly the free count after a delete, was decided on it.
A stale flag can only show at the ports through a decision that reads it, and
the interface specification fixes neither the cycle of a count change nor that
of the read. No cell of the four cases made the block read the flag in a cycle
in which the fault leaves it stale, so ``f217`` is caught by
``a_full_of_count`` and by no check of the ports.

A FULL fault that changes a decision does show in the sweep. ``full_sweep``
on a copy with row ``f218`` applied, which takes an insert one entry larger
than the free count, was stopped by ``a_full_of_count`` in cycle 33,190. With
the error limit raised, the completion check failed in cycle 67,303 on an
insert of nine entries that completed OK where the model gives FULL. Both
runs were made by hand, outside any make target.

Top-level churn stress
----------------------

The churn stress (``make test-top_stress``) runs inserts and deletes on a
table kept near 6,144 entries while its lookups are aimed at the rules that the
commands in flight insert, move or delete. The measured churn
(``make test-top_churn_s1`` to ``s3``) keeps the workload that the interface
specification fixes, and in that workload the random keys find only a few
catch-all rules, so it cannot show a move or delete fault. The stress is a
second test with its own rule mix and its own keys.

Profile 0 owns all eight banks with range fields 0 and 1 in CGFE at chunk 2,
as in the churn workload, and the same insert and delete policy fills and
churns the table. Each range is drawn with weights 3 for a single value, 3 for
at most 64 values, 2 for at most 1,024 values, 1 for an arbitrary range and 1
for the full range. A full range is only taken with at most 1,024 values in
the other field, so no rule is a catch-all and few rules cover a large part of
the key space. About a third of the inserts cover a point of the
next rule above them, drawn where that rule wins if one is found, so that a
lookup can tell that rule's moved copy from the state after the insert.

The case generator runs the churn on the model before writing the case, so the
keys of every command are known ahead of it. A command brings keys inside the
ranges of the rule it inserts or deletes, of up to three rules on its move
chain, of its neighbours, one key just outside the inserted rule, and two
uniform keys. A key is drawn where its rule wins when one of twelve tries finds
such a point. Each key carries the model's results from eight versions before
its command to 32 after it. While commands are in flight, the testbench offers
in every free cycle a key of a command from the oldest one without a completion
offered to the one after the newest header transferred, the oldest one half of
the time. Ready signals and gaps are random as in the directed tests.

Every result is checked against the model within the versions that "Ordering
and atomicity" of the interface specification allows, and in commit order. The
model gives the result of each key as a step function over the states of the
table. Version *v* is the state after command *v*. Inside an insert's move
chain, the commit change of every moved block, in the order of the moves, makes
a state of its own, in which that block's rule reports its entry at the new
place, and the rule's own commit change then gives version *v*. The window of
a lookup accepted in cycle *t* runs from version *lo*, the number of
completions first offered up to and including *t*, to version *hi*, the number
of headers transferred before *t*, and command *v* lies in the window when
*lo* < *v* ≤ *hi*.

A result is placed at the lowest state of its window that gives it and is not
below the state of the result before it, and the test fails when there is no
such state. The states that a correct design passes through never descend, so
this choice never lies above the true state of a result and cannot reject a
correct design. A design that commits two blocks of one chain in the wrong
order fails once a result shows the second block moved and a later one shows
the first block still in its old place. At the start of every case the
testbench runs this check on eleven made-up sequences of one insert and stops
if it decides one wrongly. The check must refuse each of the following:

* such a swapped pair, a move seen and then undone, and the rule's commit
  change seen before a block's move,
* a block move or the rule's commit change in a window that ends before the
  command's header,
* the state before the command, or a state inside its move chain, in a window
  that starts after its completion,
* a streamed result with a tag other than that of its lookup.

It must accept the commit changes in their order, a result that a later state
of the chain gives again, and a streamed result with its own tag, and it must
place a result that one state alone gives at exactly that state.

A key's winner before or after a command is the lowest-numbered rule that the
model finds for it at that version. The test fails when a count is below its
threshold.

Once the block has drained, ``LOOKUPS`` and ``HITS`` are read and must equal
the testbench's count of accepted lookups and of transferred results with hit
set, each of which was checked against the model. The count is kept in 32
bits, so it wraps as the counters do. The measured churn seeds end with the
same reads.

.. list-table::
   :header-rows: 1

   * - Count
     - Meaning
     - Threshold
     - Measured
   * - Distinct actions
     - Different actions among results with hit set. Every inserted rule
       carries its own action.
     - 200
     - 388
   * - Winner moved in flight
     - Results whose window holds a command that moves the block of the key's
       winner before that command
     - 1,000
     - 2,773 (543 differ from the result before the change)
   * - Winner inserted in flight
     - Results whose window holds an insert of the key's winner after it
     - 200
     - 3,049 (73 differ)
   * - Winner deleted in flight
     - Results whose window holds a delete of the key's winner before it
     - 200
     - 929 (110 differ)
   * - Between two commit changes
     - Results that equal no whole-version result of their window and match
       only a state inside one command's move chain
     - 1
     - 49
   * - Held inside a chain
     - Results that the result before them holds to a state inside a move
       chain, where a result of their key that an earlier state of that chain
       in their window gives is given by no state from there to the end of
       the window
     - 1
     - 350 (386 in the plain ``make test-top_stress``)
   * - Misses
     - Results with hit low
     - 5% of results
     - 3,891 of 17,598 results

The measured counts are those of ``make test-top_stress`` in the instrumented
run of ``make coverage`` on the current RTL, which simulated 79,743 cycles.
The plain build of ``make test-top_stress`` checks 17,659 results in 79,770
cycles on the same seed. The testbench draws its gaps and keys with
``$urandom``, which in Verilator shares its generator with the random initial
state, so a build with other state draws another stream. That is the likely
cause of the difference, and it was not traced further.
A result counts once for each kind of change in its window. Results inside
one command's move chain are held to the order of
its commit changes like any others. The count held inside a chain gives the
results for which that order excluded another result of their key, which is
how often a swapped or early commit change of a chain could have been caught.
A result is not counted when every other result of the earlier states is
given again between the bound and the end of its window, because the order
then excluded nothing. Two made-up cases at the start of every case check
this count, one of each kind. The plain ``make test-top_hazard_chain_order``
counts 5,947 such results.

Profile write waits at the top
------------------------------

A profile write takes effect only more than eight cycles after the acceptance
of the last commit change, and the ports show that acceptance only through the
occupied count in bits 29 to 16 of ``STATUS``. Under ``+status_poll`` the
top-level testbench therefore reads ``STATUS`` whenever a command or a
register write is in flight and the read channel holds no read of the case
file. With ``axil_rready_i`` high this gives a read in every second cycle,
the most that the read channel allows. The polled reads have no expected
value of their own, and the transfer watchdog does not count them.

The checks below are made on every ``STATUS`` read of every top-level case,
polled or taken from the case file. A commit change is taken to be accepted
in the cycle in which ``STATUS`` counts it as made.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Earliest response
     - Two consecutive ``STATUS`` reads taken in cycles *r*\ :sub:`1` and
       *r*\ :sub:`2` with different occupied counts place a commit change in
       a cycle from *r*\ :sub:`1` to *r*\ :sub:`2` - 1. A profile write
       taken in cycle *t* ≥ *r*\ :sub:`2` takes effect no earlier than cycle
       *r*\ :sub:`1` + 9, so its response must not be offered before cycle
       *r*\ :sub:`1` + 10. The latest such pair is used. A commit change in
       cycle *t* itself is not used, so the check is one cycle weaker than
       the rule of Profile changes in the interface specification, under
       which the write waits for that change as well.
   * - Bit 4 high
     - A ``STATUS`` read taken from cycle *t* + 2 up to two cycles before the
       response of a profile write taken in cycle *t*
   * - Bit 4 low
     - A ``STATUS`` read taken at least two cycles after the response of the
       last write taken in or before its cycle, or with no write taken since
       reset

The checks leave out the reads taken in the cycle of a write and the cycle
after it, and from the cycle before its response to the cycle after it, so
bit 4 is not checked at the two ends of a wait (Register map in the interface
specification). A write is held to a later
bound when *r*\ :sub:`1` + 10 lies after *t* + 2. Only inserts and deletes
change the occupied count, so the bound is reached most often under the
back-to-back deletes of ``profile_wait``. A run under ``+status_poll`` fails
when it holds no write to a later bound, or when it never checks bit 4 high
or never checks it low.

.. list-table:: Reach of the checks on the current RTL
   :header-rows: 1

   * - Make target
     - Profile writes
     - Held to a later bound
     - Bit 4 high
     - Bit 4 low
     - Polled reads
   * - ``make test-top_slot_profile_writes``
     - 3,936
     - 13
     - 364
     - 42,706
     - 50,881
   * - ``make test-top_profile_wait``
     - 2,960
     - 185
     - 617
     - 13,393
     - 17,550
   * - ``make test-top_write_offset``
     - 54
     - 3
     - 3
     - 1,171
     - 1,233

Command latency at the top
--------------------------

The interface specification bounds the latency of every completion and the
length of every intake pause between commands. The model writes a ``terms``
record after the completion of each command in the case file. It gives the
rules of the command's profile present before the command, the command's
write slots, the blocks that it moves and its commit changes. An insert
completed with OK makes one commit change for each moved block and one for
its rule, a delete completed with OK makes one, and a refused command makes
none. A case file with a command that has no ``terms`` record is refused. The
top-level testbench checks both limits in every case.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Completion
     - The completion must be first offered no later than its limit after
       the later of the transfer of the command's last beat and the transfer
       of the previous completion since reset. The limit is 316 cycles, plus
       6 for each rule present before the command, 16 for each write slot, 6
       for each moved block and 9 for each commit change when a profile
       write was taken and not yet answered in any cycle from that start to
       the offer. A completion that is still not offered when the limit with
       every commit change waiting is reached fails in that cycle, so a hung
       command is caught long before the transfer watchdog.
   * - Intake pause
     - A pause is a run of cycles in which a header is offered and not taken
       while fewer than four commands are in progress. A header held with
       four commands in progress is held by the limit of commands in
       progress, and such a cycle belongs to no pause. When the last command
       taken since reset is command *n*, the header must be taken no later
       than 285 cycles after the later of the first cycle of the pause and
       the transfer of completion *n* - 2, or after the first cycle alone
       when *n* is 1 or 2. The pause has no bound until completion *n* - 2
       is transferred, and a pause that ends before that transfer is
       counted apart.

A pause is taken to end with the transfer of its header. Every case prints
the largest completion latency and the largest bounded pause as a fraction
of their limits. The largest fractions of the cases below were measured by
``make test-top_<case>`` on the current RTL.

.. list-table::
   :header-rows: 1

   * - Case
     - Completions, with a profile write waiting
     - Largest completion latency, cycles of the limit
     - Pauses bounded, ended before their bound
     - Largest pause, of 285 cycles
   * - ``back2back``
     - 102, 0
     - 0.885, 1,688 of 1,908
     - 7, 78
     - 0.323, 92
   * - ``write_offset``
     - 47, 0
     - 0.298, 118 of 396
     - 0, 0
     - none
   * - ``overlap_cplfull``
     - 20, 0
     - 0.768, 644 of 838
     - 5, 3
     - 0.530, 151
   * - ``overlap_reset``
     - 40, 0
     - 0.967, 4,172 of 4,316
     - 8, 14
     - 0.554, 158
   * - ``intake_beats``
     - 15, 0
     - 0.202, 72 of 356
     - 3, 0
     - 0.116, 33
   * - ``hazard_profiles``
     - 300, 0
     - 0.913, 4,883 of 5,350
     - 6, 272
     - 0.484, 138
   * - ``hazard_expander``
     - 139, 0
     - 0.913, 3,269 of 3,582
     - 73, 41
     - 0.877, 250
   * - ``profile_wait``
     - 1,079, 502
     - 0.378, 159 of 421
     - 337, 261
     - 0.144, 41
   * - ``slot_profile_writes``
     - 340, 37
     - 0.820, 7,254 of 8,849
     - 14, 274
     - 0.456, 130
   * - ``interleave``
     - 53, 12
     - 0.994, 16,599 of 16,700
     - 3, 5
     - 0.642, 183
   * - ``reset_packet``
     - 84, 9
     - 0.957, 7,200 of 7,522
     - 9, 12
     - 0.477, 136
   * - ``slot_largest``
     - 502, 0
     - 0.986, 14,598 of 14,800
     - 254, 223
     - 0.649, 185
   * - ``slot_geometry``
     - 2,354, 0
     - 0.990, 14,680 of 14,824
     - 759, 830
     - 0.649, 185
   * - ``slot_backpressure``
     - 1,184, 0
     - 0.962, 12,493 of 12,988
     - 203, 743
     - 0.568, 162
   * - ``stall_update``
     - 120, 0
     - 0.894, 7,708 of 8,626
     - 1, 106
     - 0.161, 46
   * - ``churn_s1``
     - 1,404, 0
     - 0.564, 3,087 of 5,478
     - 418, 697
     - 0.302, 86
   * - ``churn_s2``
     - 1,360, 0
     - 0.546, 357 of 654
     - 426, 656
     - 0.323, 92
   * - ``stress``
     - 844, 0
     - 0.349, 127 of 364
     - 326, 347
     - 0.242, 69

The completions of large inserts come closest to their limits. The insert of
1,024 entries into one bank in ``interleave`` takes 1,024 write slots. Its
completion was offered 16,599 cycles after the later of its last beat and the
previous completion, which is 215 cycles beyond the 16 cycles of each slot,
against the 316 cycles that the limit leaves for the rest. No pause before
the first command since reset occurred in these runs. Every top-level test
runs both checks in ``make test`` and in ``make coverage``, and the fractions
of the cases not listed above were not recorded.

A copy of the testbench with the limit of each check tightened, run by hand
outside any make target and not kept, failed on both checks.

Traceability
------------

Every requirement of the block and every section of the interface
specification is listed below with the tests and proofs that check it. A
top-level case ``<case>`` runs as ``make test-top_<case>``, a unit test
``<name>`` as ``make test-<name>``, and a proof task with the make target
given. Where only part of a requirement is checked, the row says so, and the
unchecked part is listed again in `Unchecked requirements`_.

Block requirements
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Requirement
     - Test or make target
     - What is checked
   * - Prefix, SRGE, DIRPE and CGFE encodings bit for bit, with the middle,
       top, bottom and regular cases, reflected extensions and partial
       encodings of CGFE
     - ``model``, ``range_encoder``, ``rule_expander``,
       ``rule_expander_w8``, ``rule_expander_w4``, ``formal-expander``,
       ``formal-ci``
     - The model against the worked examples of the specification and a
       brute-force cover of every 8-bit range. The lookup-side code of every
       mode against a reference encoder at every 8-bit value and at 16-bit
       corners. The strings emitted for every range at 8 and 4 bits in all
       seven modes, and for random 16-bit rules, against the testbench's own
       Python implementation of the case tables.
   * - Encoding chosen at run time, four profiles, a mode per range field
     - ``key_builder``, ``ranges``, ``fields``, ``edges``
     - Each mode in each profile, each mode on each of the three field
       positions with all three fields enabled, profile changes between
       lookups
   * - A profile changes only while its region is empty, otherwise it is
       refused with an error
     - ``reg_block``, ``regs_pair``, ``profile``, ``write_offset``,
       ``registers``
     - Refusal with a rule present and with a command in progress (in
       ``registers`` while the completion is held), SLVERR and the PROFILE
       bit, the write accepted once the region is empty
   * - Eight banks of 1,024 entries, hit vector two cycles after the key
     - ``tcam_bank``, ``delete_chain``, ``priority``
     - The macro model against a reference array, including a write in and
       after the cycle of a search. At the top, every entry of the table
       filled, and a rule whose entries lie in every bank of its region.
   * - Action table of 8,192 × 64 bits
     - ``action_fetch``, ``priority``
     - Action reads beside write slots that write all eight parts in one
       cycle. At the top, actions of the top bit alone, the low bit alone and
       all ones at entries 0, 4095 and 8191.
   * - Lookups on a 512-bit stream with a 32-bit tag, results in order
     - every top-level case, ``priority``
     - Payload held until the transfer, tag returned, results in acceptance
       order, tags 0, 0x7FFFFFFF, 0x80000000 and 0xFFFFFFFF
   * - Rule commands and completions on 128-bit streams
     - ``cmd_if``, ``status``, ``header``
     - Packet parsing, every completion field compared in full
   * - Configuration on 32-bit AXI4-Lite
     - ``reg_block``, ``profile``, ``registers``
     - See the register rows of the next table
   * - Key builder selects and aligns fields per profile
     - ``key_builder``, ``fields``, ``edges``
     - Every one of the 64 select values on random settings, one encoded
       word in two key words, disabled profiles
   * - Pipelined range key encoder
     - ``range_encoder``, ``formal-encoder``, ``formal-ci``
     - Every mode on every 8-bit value and on corner and random 16-bit
       values, against a reference encoder. The encoder's checks of each
       mode's code proven for every value and mode at 16, 8 and 4 bits.
   * - Rule expander: all four encodings, one entry per cycle, cross
       product, budget checked before the table is touched
     - ``rule_expander``, ``rule_expander_w8``, ``rule_expander_w4``,
       ``status``, ``fields``
     - Strings, cross-product order, BUDGET refusals with the occupied
       count of ``STATUS`` unchanged. The rate of one entry per cycle is not
       measured on its own.
   * - Update engine: priority order across banks, move chains, one atomic
       valid flip per rule, no half rule seen, no present rule missed during
       a move
     - ``update_engine``, ``ordering``, ``formal-ci``, ``back2back``,
       ``delete_chain``, ``overlap_o1`` to ``overlap_o3``, ``stress``,
       ``stall_update``, ``slot_block_move``, ``slot_wrap``, ``slot_reset``
     - Placement, moves and write slots against a placement model, the
       reference task of the ordering proof on the 16-entry table, and at the
       top every result within the versions that its window allows, with
       lookups aimed at moved, inserted and deleted rules
   * - Search arbiter gives table writes at most one cycle in sixteen
     - ``search_arbiter``, ``write_slots``, ``formal-ci``, ``slot_spacing``,
       every top-level case
     - The spacing task of the ordering proof on the small table. Full slots
       back to back granted exactly 16 cycles apart by ``write_slots``. At
       the top, every cycle in which ``lookup_tready_o`` is low below the limit
       must be 16 or more cycles after the previous one, and
       ``slot_spacing`` needs 437 slots at exactly 16.
   * - Pipelined priority tree across 8,192 hits
     - ``match_resolver``, ``priority``, ``region_isolation``,
       ``region_isolation_random``, ``slot_regions``, ``slot_wrap_rules``,
       ``formal-ci``
     - Every position of regions of 1, 3, 5, 7 and 8 banks against a later
       and an earlier one, the lowest (row, bank) pair across banks, commit
       ranges applied per bank, commit changes in a lookup's slot, and idle
       banks holding committed hits. At the top, the banks of other profiles
       masked whatever hits they give, and first matches inside one rule and
       between rules of one key across the end of a row in every mode. The
       region task of the ordering proof runs two one-bank regions on the
       small table with unsearched banks giving any value in every cycle.
   * - Action fetch and in-order result queue
     - ``action_fetch``, ``result_queue``, ``stall``, ``stall_update``,
       ``pace_results``, ``pace_reset``
     - In-order results under stalls, latency after a stall. At the top,
       every count of waiting results with an arrival and a transfer in one
       cycle, under ready pulses and toggling (`Result and completion ports
       under backpressure`_).
   * - Register and command block
     - ``reg_block``, ``cmd_if``, ``regs_pair``
     - See the interface specification rows below
   * - Lookup rate of at least 15/16 under the churn on a table 75% full
     - ``churn_s1`` to ``churn_s3``
     - Accepted lookups over cycles with a lookup offered, in the
       measurement window. The test fails below the target.
   * - Lookup latency of at most 16 cycles
     - ``churn_s1`` to ``churn_s3``, every top-level case
     - Latency measured against the target. Every top-level case also
       requires exactly 14 cycles with the result port ready.
   * - At least one million mixed two-field rule commands a second on the
       churn
     - ``churn_s1`` to ``churn_s3``, ``update_engine_rate``
     - Completions with status OK over the measurement window at 450 MHz.
       ``update_engine_rate`` runs the churn on ten seeds and fails when any
       seed takes more than 450 cycles per command.
   * - CGFE never needs more entries than DIRPE at its chunk or SRGE
     - ``model``, ``churn_s1`` to ``churn_s3``, ``rule_expander_w8``
     - Every 8-bit range at chunks 1, 2 and 4 and random 16-bit ranges in
       the model. The case generator of the churn fails when a churn rule
       breaks the rule, and the completions compare the hardware's string
       counts with the model's.
   * - Proof at 8-bit fields that the key matches a rule's entries exactly
       when the value is in the range, for every range and mode
     - ``formal-expander``, ``formal-ci``
     - Complete for every mode
   * - Proof of commit atomicity and in-order results on a 16-entry table,
       with the bound depth
     - ``formal-ci``, ``formal-ordering``
     - Order and the limit of 15 outstanding lookups to depth 32, the
       reference result to depth 25 in both layouts and the region property
       of the two-region layout to depth 29 in ``formal-ordering``, and to
       28, 24 and 27 in ``formal-ci``. The
       tracked-rule properties of the ``atomic`` task, to depth 25, run only
       in ``make formal``.
   * - Model invariants: match exactly when in range, first match equal to
       the rule set before or after each committed update in commit order,
       CGFE at chunk 1 equal to SRGE
     - ``model``, every top-level case
     - The first and third in the model's own tests, the second by the
       window check of the top-level testbench
   * - [0, 65535] and [1, 65534]
     - ``ranges``, ``edges``, ``priority``
     - Every mode, values at and next to both ends
   * - Ranges crossing a chunk boundary by one value
     - ``ranges``, ``edges``, ``rule_expander_w8``
     - The boundaries of every chunk size at 16 bits, every range at 8 bits
   * - Odd and even differences of the most significant chunk
     - ``ranges``, ``rule_expander_w8``, ``rule_expander_w4``
     - Directed ranges for both parities and the tie, every range at 8 and
       4 bits, the ``expansion_cases_cg`` cover point
   * - Delete while lookups that hit the rule are in flight, with the table
       full and a long move chain
     - ``delete_chain``, ``stress``
     - Every result against the versions of its window
   * - No port accepts a transfer while the logic behind it is in reset
     - every top-level case, ``reset_sync``
     - Every ready and valid output low from the assertion of ``rst_ni``
       until the block leaves reset, checked in every cycle
   * - Reset in mid-traffic, and an access in the first cycle after it
     - ``reset``, ``overlap_reset``, ``stall_update``, ``slot_reset``,
       ``gls-rtl``, ``cmd_if``, ``reg_block``, ``search_arbiter``,
       ``result_queue``, ``write_slots``, ``pace_reset``
     - Reset with lookups, a command, a write slot and a profile write in
       flight, in ``stall_update`` with 15 lookups held by a result-port
       stall, in ``pace_reset`` with results and a completion waiting at
       their ports, and in ``slot_reset`` and ``write_slots`` between a
       slot's staging and its writes. The testbench fails unless a lookup, a
       command header, a register write and a register read are all taken in
       the first cycle after reset.
   * - Error handling of commands
     - ``status``, ``header``, ``overlap_o3``, ``cmd_if``
     - See the status code row of the next table

Interface specification
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 24 48

   * - Section
     - Test or make target
     - What is checked
   * - Clock and reset
     - ``reset``, ``overlap_reset``, ``reset_sync``, ``cmd_if``
     - Release on the second edge that samples ``rst_ni`` high, quiet ports
       in reset, counters, errors, profiles and table cleared, old entries
       not matched after reset. A response offered after reset for an access
       taken before it fails the test. A header after a command cut short by
       reset is checked by ``cmd_if``, and at the top only where the last
       command before the reset is still being sent.
   * - Ports
     - every top-level case
     - Valid and payload held until the transfer on all nine channels,
       ``cpl_tlast_o`` high on every completion. The protection inputs change
       every cycle in every top-level case.
   * - Lookups, acceptance
     - every top-level case, ``search_arbiter``, ``stall_update``
     - ``lookup_tready_o`` never high with 15 lookups outstanding, and low
       below the limit only while a command is in progress and with the
       spacing of write slots. The unit test checks the exact rule.
   * - Lookups, latency and order
     - every top-level case, ``stall``, ``stall_update``
     - Every result offered exactly when due, 14 cycles after a stall ends.
       In the same runs, the assertions ``a_lookup_latency`` and
       ``a_result_tag`` of ``ila_top`` check that every accepted lookup
       reaches the result queue after 14 cycles with its tag.
   * - Lookups, results
     - every top-level case, ``priority``, ``region_isolation``,
       ``region_isolation_random``
     - The whole 128-bit result beat, reserved bits included
   * - Results, entry field
     - ``model``, ``match_resolver``, ``priority``, ``slot_full``,
       ``slot_edges``, ``slot_regions``, every top-level case
     - The physical index of the lowest committed matching position,
       predicted by the model and compared in full at the top. The model's
       index is checked against a walk of the priority order in regions of
       every size, and the resolver's against a reference that converts
       positions by division.
   * - Key construction and key word selects
     - ``key_builder``, ``fields``, ``edges``
     - Every select class, unused encoded words and zero selects at zero
   * - Range modes
     - ``range_encoder``, ``ranges``, ``edges``
     - Every mode, every 8-bit value, 16-bit corners
   * - Range expansion, both case tables and the partial encodings
     - ``rule_expander_w8``, ``rule_expander_w4``, ``rule_expander``,
       ``model``
     - Every row, at each chunk size, the hardware against the testbench's
       own Python implementation of the case tables and the model in its own
       tests
   * - SRGE in its own terms
     - ``model``
     - The strings of SRGE's own recursion equal those of CGFE at chunk 1
   * - Worst cases and budget
     - ``model``, ``profile``, ``status``
     - The bound of every mode on corner and 2,000 random 16-bit ranges in
       the model, with a range that reaches each bound. ``WORST0``,
       ``WORST1`` and the budget reset value read, BUDGET refusals.
   * - Entries of a rule
     - ``rule_expander``, ``fields``, ``priority``
     - Cross-product order, and the reported entry index of a lookup that
       matches several entries of one rule
   * - Command formats
     - ``cmd_if``, ``status``, ``header``
     - Beat counts, reserved and ignored bits, every unknown opcode
   * - Completion format
     - every top-level case
     - Every completion compared in full, counts and moves included
   * - Status codes
     - ``status``, ``header``, ``overlap_o3``, ``cmd_if``
     - All nine statuses and the precedence of causes
   * - Profile snapshot and intake
     - ``cmd_if``, ``write_offset``, ``regs_pair``, ``overlap_cplfull``,
       ``intake_beats``, every top-level case
     - The snapshot at the header cycle, intake stopped at four commands.
       At the top, the beats after the header of a fourth command in
       progress taken as offered once the command before it is committed.
       Every completion within its latency limit and every intake pause on
       a header within 285 cycles of its start (`Command latency at the
       top`_).
   * - Table and placement
     - ``model``, ``match_resolver``, ``update_engine``, ``slot_full``,
       ``slot_edges``, ``slot_regions``, ``region_isolation``
     - The position of every entry in its bank and row, in the model against
       a walk of the priority order and the table of the specification, in
       the resolver's reference on regions of 1, 3, 5, 7 and 8 banks, and in
       the engine's reference for every load. At the top, rules at both ends
       of adjacent regions of one, two, three, five and seven banks, and the
       entry index of every result predicted by the model.
   * - Insert placement
     - ``update_engine``, ``model``, ``back2back``, ``delete_chain``,
       ``overlap_o1`` to ``overlap_o3``, ``slot_block_move``, ``slot_wrap``,
       ``slot_largest``, ``hazard_neighbour_moves``,
       ``hazard_neighbour_inserts``
     - The placement policy, split costs in slots, a tie taken upward and a
       downward split taken only when strictly cheaper, in the model's tests
       and the engine's directed cases. Blocks moved by less and by more than
       their size, and chains whose blocks start in different banks of a
       row. At the top, the moves of every completion and the entry index of
       every result predicted by the model, also for gaps and chains that
       the command just before changed by deleting a neighbour.
   * - Write slots
     - ``write_slots``, ``update_engine``, ``search_arbiter``,
       ``action_fetch``, ``ordering``, ``slot_full``, ``slot_spacing``,
       ``slot_reset``, every top-level case
     - Up to *b* writes per slot from the lowest target position, no slot
       holding writes of two blocks, and a moved block's commit change after
       its last slot and before the next block's first, against the engine's
       reference. Both staging sets under back-to-back slots and resets. At
       the top, the slot count between drain points against the model's
       count, full slots in regions of 1 to 8 banks, and 437
       slots at the minimum spacing in ``slot_spacing``.
   * - Ordering and atomicity
     - ``formal-ci``, ``ordering``, ``stress``, ``stall_update``,
       ``slot_spacing``, every top-level case
     - Every result within the versions that its window allows, with the
       stress thresholds of `Top-level churn stress`_
   * - Registers, access rules
     - ``reg_block``, ``profile``, ``registers``
     - Write and read handshakes, read responses and the responses of
       writes outside the profile registers in the next cycle, strobes,
       ignored address bits, unmapped and read-only accesses, a read and a
       write of one register taken in one cycle
   * - Register map
     - ``reg_block``, ``profile``, ``registers``, ``churn_s1`` to
       ``churn_s3``, ``stress``, ``intake_beats``
     - Reset values of every register, every offset read, ``STATUS`` bits
       3 to 0 while completions are held and against the cycle of a header,
       and bits 29 to 16 with an insert committed but its completion held.
       Bit 4 of every ``STATUS`` read at the top against the profile writes
       around it (`Profile write waits at the top`_).
       A counter read under traffic must equal the testbench's own count of
       the transfers before the cycle in which the read is taken. The churn
       cases read ``LOOKUPS`` and ``HITS`` in the same way once their
       lookups, whose number is decided as they run, are done.
   * - Profile changes
     - ``reg_block``, ``regs_pair``, ``search_arbiter``, ``profile``,
       ``write_offset``, ``disabled_region``, ``registers``,
       ``profile_wait``, every top-level case
     - Every refusal cause, the delay after the last commit change, a write
       against a header of the same profile. Every profile write response
       at the top within 10 cycles of the write, also under back-to-back
       deletes of another profile, and no earlier than the commit changes
       that ``STATUS`` reads show allow. A write can change the results
       of its profile only once the profile has no rule, so at the top the
       settings used by a lookup show only against a rule just deleted,
       which ``write_offset`` places at every offset from the last delete.
       ``key_builder`` changes settings under lookups in flight.
   * - Performance targets and the churn workload
     - ``churn_s1`` to ``churn_s3``
     - The workload built as specified, on three seeds, with the lookup rate,
       latency and command rate measured against the targets

Unchecked requirements
~~~~~~~~~~~~~~~~~~~~~~

These requirements have no check, or are checked only in part:

* The wrap of the 32-bit counters is not tested, because no test reaches
  2\ :sup:`32` events and no counter can be preset.
* An error in the cycle of the clear of its bit is checked at the top only
  for an unmapped read against the clear of ADDRESS. The other meetings are
  checked by ``reg_block``.
* A profile register read while a write to it waits is checked only against
  the register model of ``reg_block``. ``STATUS`` bit 4 is checked at the top
  only in the reads that lie clear of the two ends of a wait.
* At the top, the earliest response of a profile write is checked only where
  ``STATUS`` reads show a change of the occupied count, which moves do not
  make. The latest response is checked against the bound of 10 cycles alone,
  because an unchanged count does not show that no commit change was made.
  The exact value of the occupied count is read only well after or well
  before the commit change of a command.
* At the top, ``lookup_tready_o`` is not checked to be low exactly when a
  write is waiting, because the testbench cannot see the waiting write.
  ``search_arbiter`` checks the rule exactly.
* The ordering proofs are bounded, at 32 cycles for the order task, 25 for
  the reference, two-region reference and atomic tasks and 29 for the region
  task in ``make formal``, and 28, 24 and 27 cycles in ``make formal-ci``,
  which therefore misses the last four results of a burst of 15 lookups and
  the first lookup that sees a second slot. They start from an empty table
  and reach only tables built by at most two write slots, so a slot that
  reuses a staging set and every larger table are checked only in
  simulation. The two regions of the region tasks have one bank each.
* At the top, the write slots between two drain points are counted exactly
  only when no cycle between them is at the limit of 15 lookups, and before
  a reset only an excess of slots is caught.
* The beats after a header at four commands in progress are checked only
  where the command before is known to be committed. Where it may still
  wait to be counted, the specification leaves the pause free and nothing
  is checked.
* No test sets a threshold on the spacing of the slots of move copies.
  ``slot_spacing`` requires back-to-back slots of a new rule's own entries
  only, and the copies show only in the command rate of the churn.
* The rule expander's rate of one entry per cycle is not measured on its
  own.
* At the top, the profile write term of a completion's limit counts every
  commit change of the command as waiting whenever a profile write waited
  in the window, because the ports do not show which commit change waited.
  This is the one place where the latency check is weaker than the limit.
* An intake pause is seen only from the first cycle in which the header is
  offered. Where the testbench leaves a gap after the last beat of a
  command, the pause is measured from a later cycle than the specification's
  and its bound is looser.
* A header held before the first command since reset is counted but not
  bounded, because the specification names no pause there, and a beat held
  after a header is checked only in the prompt commands of
  ``intake_beats``.
* The rule of the TCAM macro contract that a search compares against the
  array as it stands in the key cycle is checked by ``tcam_bank`` and by the
  macro model's own check in every test. No top-level case writes an entry in
  the cycle after the search of a lookup that still sees it committed,
  because the update engine never grants a write slot that soon after the
  commit change that frees an entry, and ``r5_write`` writes no freed entry
  at all.

Cover points
------------

The cover points of the test plan are SystemVerilog cover properties and
covergroups in ``dv/cover``, bound into the RTL with ``bind`` so that no RTL
file changes for them. Each unit that a test holds carries its own cover
module, so a point counts whether a unit test or a top-level test reaches it.
The profile write against a command header spans two units and is bound into
``ila_top`` and into the register pair testbench, which holds the same two
units. The covergroups read registered copies of the signals they sample,
because Verilator 5.052 missed transfers when a covergroup sampled
combinational signals directly at the clock edge. The cover properties
written into the RTL with ``ILA_COVER`` are required to be hit as well, and
are listed in the second table.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - Cover point
     - Bound into
     - Condition
   * - ``lookup_modes_cg``
     - ``ila_key_builder``
     - A lookup of an enabled profile with range field 0, 1 or 2 in each of
       the seven modes (21 bins)
   * - ``disabled_profile_lookup``
     - ``ila_key_builder``
     - A lookup of a disabled profile
   * - ``rule_modes_cg``
     - ``ila_rule_expander``
     - An insert taken with range field 0, 1 or 2 in each of the seven modes
       (21 bins)
   * - ``expansion_cases_cg``
     - ``ila_rule_expander_gen``
     - Each row of the DIRPE split, of the reflected case table (each of the
       four regular cases a bin of its own) and of the partial encoding, as the
       counting pass classifies a sub-range, at chunk 2 and 4 (18 bins each)
       and at chunk 1 (16 bins, because the top chunks of a regular range
       differ by one there)
   * - ``count_during_emission``
     - ``ila_rule_expander``
     - The next rule is counted while the current rule emits its entries
   * - ``completion_cg``
     - ``ila_cmd_if``
     - A completion transferred with each of the nine statuses, each status
       that an insert can get and each that a delete can get
   * - ``unknown_opcode``, ``insert_too_short``, ``insert_too_long``,
       ``insert_without_beats``, ``delete_with_beats``
     - ``ila_cmd_if``
     - The last beat of a packet with an unknown opcode, an insert of fewer
       or more than seven beats, an insert of one beat, a delete of more than
       one beat
   * - ``intake_held_at_four``, ``completion_stall``
     - ``ila_cmd_if``
     - A header offered while four commands are in progress, a completion
       offered and not taken
   * - ``commit_in_lookup_slot``, ``commit_in_write_slot``
     - ``ila_search_arbiter``
     - A commit change in the slot of a lookup or of a write slot
   * - ``write_under_full_load``, ``write_held_by_spacing``,
       ``write_then_lookups``
     - ``ila_search_arbiter``
     - A write slot taken while a lookup is offered, a slot held by the
       16-cycle spacing, lookups taken again in the cycle after a write slot
   * - ``full_slot_write``, ``single_bank_write``
     - ``ila_search_arbiter``
     - A write slot taken that writes every bank, and one that writes a
       single bank
   * - ``lookup_held_at_limit``
     - ``ila_search_arbiter``
     - A lookup offered while the limit of outstanding lookups is reached
   * - ``result_stall``, ``stall_with_full_pipeline``, ``backlog_drains``
     - ``ila_result_queue``
     - A result offered and not taken, the same with 12 or more results
       queued, two transfers in a row once such a backlog is released
   * - ``read_cg``, ``write_cg``
     - ``ila_reg_block``
     - A read and a write taken at every mapped offset, the profile registers
       of all four profiles (39 bins each)
   * - ``read_unmapped``, ``write_unmapped``, ``write_no_strobe``
     - ``ila_reg_block``
     - A read or a write of an unmapped offset, a write with no byte strobe
   * - ``profile_write_cg``
     - ``ila_reg_block``
     - Every profile register and every profile applied and refused, in the
       cycle the write takes effect
   * - ``refused_rules_present``, ``refused_command_in_progress``,
       ``refused_bank_order``, ``refused_overlap``,
       ``refused_reserved_mode``, ``refused_unplaced_word``
     - ``ila_reg_block``
     - A profile write refused for each cause, on its own where the check
       order allows
   * - ``error_clear_meets_error``
     - ``ila_reg_block``
     - A write of ``ERROR`` taken in the cycle in which a new error is set
   * - ``upward_chain``, ``downward_chain``, ``split_chain``
     - ``ila_update_engine_move``
     - An insert that moves blocks above the gap only, below it only, or on
       both sides
   * - ``chain_to_region_end``, ``chain_to_region_start``
     - ``ila_update_engine_move``
     - A moved block placed against the last or the first entry of the region
   * - ``chain_cg``
     - ``ila_update_engine_move``
     - Blocks moved by one insert: 1, 2 to 3, 4 to 7, and 8 or more (a long
       chain)
   * - ``full_move_slot``
     - ``ila_update_engine_move``
     - A slot of *b* moved copies in a region of more than one bank
   * - ``wide_block_moved_less``, ``wide_block_moved_more``
     - ``ila_update_engine_move``
     - A block of more than *b* entries moved by less or by more than its
       size, in a region of more than one bank
   * - ``copies_wrap_banks``
     - ``ila_update_engine_move``
     - A copy to the last bank of a row followed by another copy of the same
       block, which goes to the first bank of the next row
   * - ``reset_with_lookups``, ``reset_with_command``,
       ``reset_with_entry_write``, ``reset_with_register_write``,
       ``reset_with_result_stall``
     - ``ila_top``
     - ``rst_ni`` asserted while lookups are outstanding, a command is in
       progress, a write slot waits, a profile write waits, or the result
       port stalls
   * - ``lookup_first_cycle``, ``command_first_cycle``,
       ``register_write_first_cycle``, ``register_read_first_cycle``
     - ``ila_top``
     - A transfer on each input port in the first cycle out of reset
   * - ``profile_write_meets_header``, ``profile_write_after_header``
     - ``ila_top``, ``tb_regs_pair``
     - A profile write taking effect in the cycle of, or the cycle after, a
       header transfer for the same profile
   * - ``delete_under_lookups``
     - ``ila_top``
     - The commit change of a delete accepted while lookups are outstanding

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - ``ILA_COVER`` point
     - Module
     - Condition
   * - ``c_intake_full``, ``c_format``, ``c_header_meets_cpl``
     - ``ila_cmd_if``
     - A header offered while intake is closed, a FORMAT command passed on,
       a header taken in the cycle of a completion transfer
   * - ``c_write_under_lookups``, ``c_limit_reached``, ``c_commit_held``
     - ``ila_search_arbiter``
     - A write slot taken while a lookup is offered, a lookup offered at the
       limit of outstanding lookups, a commit change held for a waiting
       profile write
   * - ``c_two_sets_in_flight``, ``c_load_under_flight``
     - ``ila_write_slots``
     - Both staging sets granted and not yet written at the action stage, a
       load into one set while the other is in flight
   * - ``c_slots_at_spacing``, ``c_full_slot``, ``c_single_bank_slot``
     - ``ila_write_slots``
     - Two grants exactly ``WRITE_SPACING`` cycles apart, a slot of every
       bank, a slot of one bank
   * - ``c_region_of_three``, ``c_region_of_five``, ``c_region_of_seven``
     - ``ila_commit_convert``, ``ila_match_resolver``
     - A commit change in a region of three, five or seven banks
   * - ``c_set_wraps_row``, ``c_set_last_row``
     - ``ila_commit_convert``
     - A converted set range whose ends lie in different rows, and one that
       ends in the last row
   * - ``c_commit_with_lookup``, ``c_clear_and_set``
     - ``ila_match_resolver``
     - A commit change beside a lookup, and one that clears and sets
   * - ``c_set_wraps_to_first_bank``, ``c_set_part_empty``,
       ``c_clear_part_empty``
     - ``ila_match_resolver``
     - A set range from the last bank of a row to the first bank of the next,
       and a set or clear range that leaves a bank of its region without a row
   * - ``c_idle_bank_hits``, ``c_row_before_bank``
     - ``ila_match_resolver``
     - Committed hits of a bank outside the lookup's enables dropped, and a
       winning bank above the lowest bank with a hit, because its row is
       lower
   * - ``c_result_hit``, ``c_result_miss``
     - ``ila_match_resolver``
     - A hit and a miss
   * - ``c_write_then_lookup``, ``c_hit_result``, ``c_full_slot_write``
     - ``ila_action_fetch``
     - A lookup that reads the row of its part written in the cycle before, a
       hit, action writes to every part in one cycle
   * - ``c_bypass_taken``, ``c_bypass_stalled``, ``c_deep_backlog``
     - ``ila_result_queue``
     - A result that meets an empty queue and is taken at once, the same
       held by the port, 12 or more results queued
   * - ``c_count_during_emission``, ``c_header_during_emission``,
       ``c_refuse_during_emission``, ``c_both_banks_accepted``
     - ``ila_rule_expander``
     - The next rule counted, a header taken and a refusal made while a rule
       emits, and both buffer banks holding accepted rules
   * - ``c_write_waits``, ``c_write_refused``, ``c_write_applied``,
       ``c_read_meets_write``
     - ``ila_reg_block``
     - A profile write waiting for commit changes in flight, a profile write
       refused and one applied, a read and a write of one register taken in
       one cycle
   * - ``c_delete_commit_held``, ``c_insert_commit_held``,
       ``c_move_commit_held``
     - ``ila_top``
     - The commit change of a delete, an insert or a move offered while a
       profile write waits
   * - ``c_plan_during_writes``
     - ``ila_update_engine``
     - The next command searching the table while an insert is at the head
       of the order queue
   * - ``c_queue_full``, ``c_delete_behind_insert``,
       ``c_refusal_behind_insert``
     - ``ila_update_engine_order``
     - The order queue full, and a delete or a refusal queued behind an
       insert
   * - ``c_downward_split``, ``c_refusal_while_open``
     - ``ila_update_engine_plan_stage``
     - A downward split planned, and a header refused by its status while an
       insert's bookkeeping is open
   * - ``c_downward``, ``c_second_pass``, ``c_early_stop``
     - ``ila_update_engine_plan``
     - The downward split chosen, an upper chain walked again after it ran
       past the region end, a lower walk stopped once its cost reached that
       of the upward split
   * - ``c_clamp_low``, ``c_clamp_high``
     - ``ila_update_engine_plan``
     - A new rule raised to the first position of its gap, or lowered to end
       at the last
   * - ``c_block_in_one_slot``, ``c_block_over_slots``,
       ``c_lower_block_slots``
     - ``ila_update_engine_plan``
     - A block above the gap of two to *b* writes costed at one slot, one
       costed at more than one slot, and a block below the gap costed in a
       region of more than one bank
   * - ``c_up_chain``, ``c_down_chain``, ``c_partial_move``
     - ``ila_update_engine_move``
     - The commit change of a block of an upper and of a lower chain, and a
       block moved by less than its size
   * - ``c_full_slot``, ``c_late_write``, ``c_read_yields``
     - ``ila_update_engine_move``
     - A slot of *b* copies in a region of more than one bank, a block whose
       mirror writes lag one more cycle because they would meet its reads in
       one part, and a mirror read held back by a write of the same part
   * - ``c_commit_waits_for_room``, ``c_own_full_slot``,
       ``c_own_entry_every_cycle``
     - ``ila_update_engine_write_stage``
     - A commit change held for completion room, a slot of a new rule's
       entries in every bank of a region of more than one bank, and own
       entries taken in two cycles in a row

Formal proofs
-------------

SymbiYosys proves four groups of properties at small sizes. The expansion
proof shows, for one insert of range field 0 with any range and value at 8-bit
and at 4-bit fields, that the encoded value matches one of the rule's emitted
entries exactly when it lies in the range, that the header has status OK, and
that the last entry leaves within the longest expansion of the mode. The
ordering proof runs the lookup path on the 16-entry table
(``ILA_SMALL_TABLE``) and shows that results leave in acceptance order and on
time, that no more than 15 lookups are outstanding, that a result reflects the
table as it stood when its lookup was accepted, that a hit lies in the
lookup's region, and that write slots are spaced and taken on time. Its TCAM
stand-in gives a free value from a bank that is not searched, so the region
property depends on the match resolver's masking. The encoder proof shows the
range encoder's own checks of each mode's code for every value and mode at 16,
8 and 4 bits. The FIFO proof shows that ``ila_fifo``, with its registered head,
gives the same ``full_o``, ``empty_o`` and ``count_o`` as a plain
circular-buffer reference in every cycle, and the same ``data_o`` whenever it
is not empty, for every input sequence that keeps the FIFO contract. The
harnesses, their environments and the reasons for every
bound are described in the *Formal proofs* and *Ordering and atomicity proof*
READMEs.

The ordering harness holds the lookup path as the top wires it, with the two
staging sets, the commit converter and the per-bank action parts. One region
covers both banks of eight entries, so positions interleave (position *p* is
row *p* / 2 of bank *p* mod 2), and the harness's slot writer loads one or two
entries and asks for the slot as early as the design allows, so slots reach
the minimum spacing of four cycles. A reference task checks every result
against the lowest live matching position of the harness's own table in
position order. The region tasks give each of two profiles one bank and let
the unsearched bank return any value. Every task in the table below passed in
one run of ``make formal`` on the current RTL, and the times given are those
of that run. The FIFO tasks are the exception. They were not part of that run
and come from ``make formal-fifo``.

.. list-table::
   :header-rows: 1

   * - Property group
     - Engine
     - Depth
     - Result
     - Make target
   * - Expansion, chunk 1 modes at 8 bits
     - ``abc bmc3``
     - 71 to 75
     - no counterexample, complete for the mode (``cgfe1`` in 2,571 process seconds)
     - ``make formal-expander``
   * - Expansion, chunk 2 and 4 modes at 8 bits
     - ``abc bmc3``
     - 47 and 29
     - no counterexample, complete for the mode
     - ``make formal-expander`` (chunk 4 also in ``make formal-ci``)
   * - Expansion, every mode at 4 bits
     - ``abc bmc3``
     - 18 to 40
     - no counterexample, complete for the mode
     - ``make formal-ci``
   * - In-order results and the limit of 15 outstanding lookups (``order``)
     - ``abc bmc3``
     - 32 (28 in CI)
     - no counterexample (497 s)
     - ``make formal-ordering-order``, ``make formal-ci``
   * - Every result equal to the reference in position order (``reference``)
     - ``abc bmc3``
     - 25 (24 in CI)
     - no counterexample (393 s)
     - ``make formal-ordering-reference``, ``make formal-ci``
   * - A hit only from the lookup's own region, two regions of one bank
       (``region``)
     - ``abc bmc3``
     - 29 (27 in CI)
     - no counterexample (195 s)
     - ``make formal-ordering-region``, ``make formal-ci``
   * - Every result equal to the reference, two regions (``region_reference``)
     - ``abc bmc3``
     - 25 (24 in CI)
     - no counterexample (287 s)
     - ``make formal-ordering-region_reference``, ``make formal-ci``
   * - Commit atomicity (``atomic``)
     - ``abc bmc3``
     - 25
     - no counterexample (710 s)
     - ``make formal-ordering-atomic``
   * - Write-slot spacing
     - ``abc pdr``
     - unbounded
     - proven
     - ``make formal-ci``
   * - Reachability of six cover points
     - ``smtbmc bitwuzla``
     - 30
     - all reached
     - ``make formal-ci``
   * - Range encoder checks at 16, 8 and 4 bits
     - ``abc pdr``
     - unbounded
     - proven
     - ``make formal-ci``
   * - FIFO equal to the plain reference at its ports, depths 1, 2, 3, 4 and
       16 at 3 bits
     - ``smtbmc yices``
     - unbounded (k-induction, k = 8)
     - proven (16 s for the five tasks in ``make -j 2 formal-fifo``)
     - ``make formal-fifo``, ``make formal-ci``

An expansion is a fixed sequence of cycles decided by its range, and the
proof asserts that it ends by the longest expansion of its mode, so a depth
past that point completes the proof for every range. The ordering tasks are
bounded. At depth 32 the order task holds 15 lookups accepted back to
back with all their results, and the first cycle at the limit of 15
outstanding lookups. The bounded tasks start from an empty table and reach
tables built by two slots, up to four entries, and a staging set is reused no
earlier than cycle 16, so no checked lookup sees the entries of a reused set.
Reuse and larger tables are covered by simulation only. The region task stops
at depth 29 because each further step took about twice as long as the one
before. The atomicity task runs only in ``make formal``, because every
property it checks also follows from the exact result of the reference task.
That follows from reading the two sets of properties and was not checked by a
tool.

CI runs ``make formal-ci``, which contains every FIFO task. It leaves out the
ordering ``atomic`` task and the 8-bit expansion tasks of the chunk-1 and chunk-2 modes (``prefix``,
``srge``, ``cgfe1``, ``dirpe2`` and ``cgfe2``), and it proves the bounded
ordering tasks a few cycles short of their full depths (``order`` to 28,
``reference`` and ``region_reference`` to 24, ``region`` to 27). Those modes
are proven in CI at 4-bit fields only, and ``make test-rule_expander_w8``
simulates every 8-bit range of every mode. ``make formal`` runs every task at
full depth. On a shared 8-core machine under load it took 8,527 s with three
jobs, 1,965 s of them held, and by process time most of it went to the
``cgfe1`` (2,571 s), ``srge`` (2,510 s) and ``prefix`` (1,079 s) tasks at 8
bits. The times in the table above are process seconds of that run. In the
CI run of the README, ``make formal-ci`` took 103 s.

Every harness property is also a concurrent assertion of the same expression,
and the Verilator tests ``expansion`` and ``ordering`` compile
the harnesses and run them on random stimulus (``make test-expansion``,
``make test-ordering``). The range encoder's checks are immediate assertions
in the encoder itself, so they run in every simulation and proof that holds
the encoder. ``make faults-range_encoder`` applies ten deliberate test bugs to
copies of the encoder and requires each to fire its own check in the
``range_encoder`` test and in the 16-bit encoder proof. It runs outside CI.

Seed sweeps
-----------

Every top-level test runs on one fixed seed in CI. Other seeds can be run
without editing a file, by setting both the testbench seed and the case
generator's seed on the command line, for example::

   make test-top_churn_s1 TOP_SEED_churn_s1=2001 \
        "TOP_GEN_churn_s1=dv/model/ila_cases.py --seed 2001"

(the generator is ``dv/top/ila_top_cases.py``, ``dv/top/ila_slot_cases.py`` or
``dv/top/ila_chain_cases.py`` for the cases that name it in
``dv/top/test.mk``).

A sweep of 27 random top-level tests, ``churn_s1`` to ``churn_s3`` among
them, ran each test on ten seeds other than its CI seed. It was run by hand
with command lines of the form above, outside any make target, and found no
design fault. On the 30 churn seeds the lowest command rate was 2.41 million
a second, the lowest lookup rate 0.9558 and the longest latency 14 cycles.
For many of the tests a new seed changes only actions, keys and expected
results, not the commands, and under ``+always_ready`` the testbench seed
changes only the initial state, so for those tests the ten seeds reach less
than their number suggests.
(the generator is ``dv/top/ila_top_cases.py``, ``dv/top/ila_slot_cases.py``,
``dv/top/ila_chain_cases.py`` or ``dv/top/ila_full_cases.py`` for the cases that name it in
``dv/top/test.mk``). A sweep of 27 random
top-level tests on ten new seeds each, 282 runs in all with the reruns, found
no design fault. On the 30 new churn seeds the lowest command rate was
2.41 million a second, the lowest lookup rate 0.9558 and the longest latency
14 cycles. Nine runs failed in their case generator before simulation. In
``slot_wrap`` the random insert sometimes moved too few blocks or hid a rule
of its group entirely, and in ``full_churn`` an emptied region made the
generator expect FULL where the budget check (BUDGET) comes first. Both
generators were fixed, the fixes leave the case files of the CI seeds
unchanged, and the failing seeds then passed. For many of the tests a new
seed changes only actions, keys and expected results, not the commands, and
under ``+always_ready`` the testbench seed changes only the initial state, so
the sweep reached less than its run count suggests. It runs in no make
target.

Planted faults of the top-level tests
-------------------------------------

``make faults-top`` shows that the top-level tests catch faults of the units
behind the ports. Every row of ``dv/top/faults.tsv`` is a deliberate test bug,
a fault written by hand on one line and applied to a copy of the RTL under the
build folder, never to the product. The target first runs every test that the
table names on the unchanged RTL, then applies each row to its own copy and
runs the row's test there. A row is killed when its test fails, whether by a
check of the testbench, an assertion in the RTL or a watchdog of the
testbench. A build error or the wall-clock limit of a row is no kill. The
result of every row and the first check that failed are written to
``results.tsv`` in ``build/faults/top``. The target runs outside CI.

Rows ``f101`` to ``f110`` plant faults in the update engine, the commit
converter and the commit decode of the match resolver. Each row names the
top-level test most likely to reach its fault. Of these ten rows nine were
killed and one survived in the run of ``make faults-top``.

.. list-table:: Rows ``f101`` to ``f110`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f101``
     - A block moved down by less than its size copies its lowest entries
       instead of its highest (``ila_update_engine_move``)
     - ``slot_partial_moves``
     - Killed by the result check, a miss where the moved rule must hit
   * - ``f102``
     - The FULL check refuses an insert that needs exactly the free entries
       (``ila_update_engine_space``)
     - ``overlap_o2``
     - Killed by the completion check, FULL for the insert that fills the
       region
   * - ``f103``
     - The free count of an odd bank is read from the even bank of its pair
       (``ila_update_engine_space``)
     - ``full_churn``
     - Killed by the completion check, FULL for the first insert into
       bank 3
   * - ``f104``
     - An insert sets the previous link of its upper neighbour to the rule
       below instead of to itself (``ila_update_engine_links``)
     - ``delete_chain``
     - Killed by the completion check while the table fills, 8 entry moves
       where 16 are due
   * - ``f105``
     - A clear range is converted as its first position alone
       (``ila_commit_convert``)
     - ``overlap_o1``
     - Killed by the result check, the result of a key before its change
       after earlier results had shown the change
   * - ``f106``
     - A set or clear range inside one group of 32 rows reaches down to the
       first row of the group (``ila_match_resolver``)
     - ``delete_chain``
     - Killed by the result check, a miss on a rule whose rows share a group
       with a changed range
   * - ``f107``
     - The commit change of a moved block neither clears its old entries
       nor returns them to the free counts (``ila_update_engine_move``)
     - ``full_churn``
     - Killed by the assertion ``a_no_overfill`` of the free counts
   * - ``f108``
     - The flag of an insert handed to the write stage is left out of reset
       (``ila_update_engine_plan_stage``)
     - ``slot_reset_chain``
     - Killed by the transfer watchdog, no command taken after the first
       reset
   * - ``f109``
     - The commit vector is left out of reset (``ila_match_resolver``)
     - ``overlap_reset``
     - Killed by the result check in cycle 1,806, before the first reset,
       because the commit vector starts from random values
   * - ``f110``
     - The commit change of an insert is offered without room in the
       completion queue (``ila_update_engine_write_stage``)
     - ``overlap_cplfull``
     - Survived, equivalent at the top

Row ``f110`` is waived in ``dv/top/faults_waivers.tsv``, because it cannot
change what ``ila_top`` does. The command interface takes
no header while four commands are in progress, counted from the header to the
transfer of the completion, and both its completion queue and the update
engine's hold two completions. The engine's queue is full only while the
interface's is full as well, apart from the cycle after a completion
transfer, so four completions are waiting and no insert is left to commit.
Only the engine's own test, which drives the engine's completion ready,
can hold an insert's commit change for room (``c_commit_waits_for_room``). On
a copy in which that cover point was an assertion, run by hand with no make
target, ``overlap_cplfull``, ``hazard_profiles``, ``registers`` and
``slot_backpressure`` passed without firing it. On a copy run by hand with no
make target, ``f110`` failed ``test-update_engine`` in its overlap-only mode on
the overflow check of the engine's completion queue.

Three rows were also run by hand on copies, with no make target, to find the
check that sees them at the ports. With the assertions of the RTL
compiled out, ``f107`` failed the result check of ``full_churn`` in cycle
35,838. From a power-up state of zeros (``+verilator+rand+reset+0``),
``f109`` failed the result check of ``overlap_reset`` on the first lookup of
the sweep after the first reset, and ``f108`` failed ``slot_reset_chain`` in
the same cycle as in the make target, so its hang starts at the first reset.
The unchanged RTL passed both tests from the same power-up state.

Rows ``f201`` to ``f209`` plant faults in the write slots, the commit
converter's region geometry, the key builder's profile use, the register
block's profile writes, the result queue, the search arbiter's lookup limit
and the command intake. Each row names the top-level test aimed at what its
fault breaks.

.. list-table:: Rows ``f201`` to ``f209`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f201``
     - The bank count of a region is taken as its last bank plus one, so
       only regions from bank 0 convert right (``ila_commit_convert``)
     - ``slot_geometry``
     - Killed by the assertion ``a_set_fits`` of the match resolver. It was
       not run with the assertions compiled out.
   * - ``f202``
     - Every load is written into the staging entry of every bank
       (``ila_write_slots``)
     - ``slot_geometry``
     - Killed by the result check in cycle 286,842
   * - ``f203``
     - The TCAM write row is taken from the staging set of the action
       marker (``ila_write_slots``)
     - ``slot_geometry``
     - Killed by the assertion ``a_bank_write_staged`` of the write slots in
       cycle 118. On a copy run by hand with no make target, with that
       assertion taken out, the result check killed it in cycle 165.
   * - ``f204``
     - A disabled profile's lookups still search its old region
       (``ila_key_builder``)
     - ``slot_profile_writes``
     - Killed by the result check in cycle 54,200
   * - ``f205``
     - A profile write takes effect without waiting for the commit changes
       in flight (``ila_reg_block``)
     - ``slot_profile_writes``
     - Killed by the earliest-response check of ``+status_poll`` in cycle
       25,561, a write answered two cycles after it was taken although a
       commit change had been made in cycle 25,554 or 25,555
   * - ``f206``
     - A profile write is not refused while a command of its profile is in
       progress (``ila_reg_block``)
     - ``registers``
     - Killed by the response check, OKAY where SLVERR is due
   * - ``f207``
     - The result queue's bypass is taken while the queue holds results, so
       a result is lost (``ila_result_queue``)
     - ``slot_backpressure``
     - Killed by the result check in cycle 31,152
   * - ``f208``
     - The limit of outstanding lookups is one too high
       (``ila_search_arbiter``)
     - ``slot_backpressure``
     - Killed by the port check, ``lookup_tready_o`` high with 15 lookups
       outstanding
   * - ``f209``
     - The limit of four commands in progress also holds back the beats
       after an accepted header (``ila_cmd_if``)
     - ``intake_beats``
     - Killed by the port check, a beat after the header of the fourth
       command held back

Row ``f210`` reorders the commit changes of one move chain. The order of a
chain is spread over the state transitions and register loads of
``ila_update_engine_move``, so no single edit of a statement expresses it, and
the row puts three statements on the line that closes the mover's clocked
case. When an insert moves blocks on both sides of the gap, the faulty copy
moves the blocks below the gap before those above, and every commit change
still carries the set and clear ranges it should. The two sides share no
entry, so the final table and every completion stay right and only the order
that lookups see is wrong.

.. list-table:: Row ``f210`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f210``
     - An insert that moves blocks on both sides of the gap moves the blocks
       below it first (``ila_update_engine_move``)
     - ``hazard_chain_order``
     - Killed by the result check in cycle 45,048, in the first chain, the
       old entry of the farthest block above the gap after an earlier result
       had shown the first block below it moved

The result check holds results to the order of the commit changes inside a
chain, and ``hazard_chain_order`` kills ``f210`` in ``make faults-top``. It is
the row's test because fifteen of its 21 chains move blocks on both sides of
the gap, where ``hazard_gap_sides`` has one. In runs by hand on the faulty
copy, outside any make target, ``hazard_gap_sides`` (cycle 33,863),
``hazard_full_pair``, ``exact_fill`` and ``slot_backpressure`` failed as
well, and ``stress`` passed. No run of the other tests on this row is recorded.

Rows ``f211`` to ``f216`` plant faults in ``ila_fifo``, which holds its oldest
entry in a head register and the entries behind it in Depth - 1 slots. The
result queue is 16 entries deep, the order queues 4 and the completion queues
2. The first check named in each row is the one that stopped the run of the
row. Where that was an assertion of the RTL, the result of the hand run with
the error limit raised follows it.

.. list-table:: Rows ``f211`` to ``f216`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f211``
     - A push and a pop in one cycle with two or more entries leave the head
       and the read pointer as they are, so the popped entry is offered
       again
     - ``pace_results``
     - Killed by ``a_head_matches`` of the result queue in cycle 2,191. By
       hand, the result check failed in cycle 2,192.
   * - ``f212``
     - A push and a pop in one cycle lower the count by one
     - ``pace_results``
     - Killed by the result check in cycle 2,190, with no assertion of the
       RTL before it
   * - ``f213``
     - A push without a pop into a FIFO of one entry loads the head, so the
       oldest entry is lost and the new one is offered twice
     - ``pace_completions``
     - Killed by ``a_pointers_agree`` of the command interface's order queue
       in cycle 52. By hand, the completion check failed in cycle 800.
   * - ``f214``
     - ``full_o`` is asserted one entry late, so a full FIFO takes one more
       push
     - ``pace_completions``
     - Killed by ``a_pointers_agree`` of the command interface's order queue
       in cycle 358. By hand, the completion check failed in cycle 6,443.
   * - ``f215``
     - ``full_o`` is asserted one entry early
     - ``pace_completions``
     - Killed by ``a_pointers_agree`` of the command interface's order queue
       in cycle 127. By hand, every check of the ports passed, and the case
       failed only on its reach, with no back-to-back completion transfer.
   * - ``f216``
     - The read pointer of the slots is left out of reset
     - ``pace_reset``
     - Killed by ``a_pointers_agree`` of the update engine's order queue in
       cycle 6, because the pointer starts from a random value. By hand, the
       completion check failed in cycle 538, before the first reset of the
       case.

Row ``f215`` loses no entry in the completion queues. It holds each of them to
one entry and the update engine's order queue to three, and the command
interface pushes its order queue by its own count of commands in progress,
past the early flag. On the faulty copy, run by hand with the error limit
raised, ``stall`` and ``overlap_cplfull`` passed, and ``intake_beats`` failed
its register check in cycle 627, a ``STATUS`` read showing 3 occupied entries
where the model has 7.

Row ``f216`` shows from the power-up state, not from the resets that
``pace_reset`` is written for. From a power-up state of zeros
(``+verilator+rand+reset+0``), run by hand on the faulty copy with the error
limit raised, ``a_pointers_agree`` fired in cycle 1,278 and the result check
failed in cycle 1,298, after the first reset in cycle 1,275 with 11 results
waiting and four commands in progress. The unchanged RTL passed ``pace_reset``
from the same state.

Rows ``f217`` and ``f218`` plant faults in the FULL check and name
``top_full_settle``. They were run with the command of ``make faults-top``
and ``--ids``, on two jobs, and both were killed in 126 s. Each run was
stopped by an RTL assertion. The same faulty copies were then run by hand
with the error limit raised (``+verilator+error+limit+100000``), so that the
testbench went on past the assertions.

.. list-table:: Rows ``f217`` and ``f218`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f217``
     - The free counts settle for two cycles instead of four before the
       FULL flag is read (``ila_update_engine_space``)
     - ``top_full_settle``
     - Killed by ``a_full_of_count``. With the run held past it, every port
       check passed, so the testbench alone does not catch it. The sweep
       cases of `FULL decisions at every offset`_ pass on it as well.
   * - ``f218``
     - The FULL check accepts an insert one entry larger than the free
       entries of its region (``ila_update_engine_space``)
     - ``top_full_settle``
     - Killed by ``a_full_of_count``. With the run held past it, the
       completion check failed in cycle 69,640.

The timing of the free counts was read from the RTL, and it leaves no cycle
in which a flag or count registered once more can change what the block
does. An update of the counts
taken in cycle *t* reaches the FULL flag as follows:

.. list-table:: Free counts after an update in cycle *t*
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - State
   * - *t* + 1
     - ``apply_q`` and the bank shares of the update
   * - *t* + 2
     - ``bank_free_q`` holds the new counts
   * - *t* + 3
     - ``region_pair_q`` and their sum ``region_free``
   * - *t* + 4
     - ``region_full_q``
   * - *t* + 5
     - ``settle_q`` reaches zero and ``region_free_valid_o`` is asserted

The settle timer is loaded with ``SettleCycles`` (4) by every update and by
every change of the region's banks. The plan stage makes the FULL check in
``PS_FULL`` only while ``region_free_valid_o`` is asserted, so it reads the
flag no earlier than *t* + 5, three cycles after the last change of
``bank_free_q``. The two registers from the counts to the flag take two of
those cycles, and the flag is right one cycle before it can first be read. A
flag or a region count registered once more is right in exactly that cycle.
The header's entry count reaches ``need_i`` in the cycle after the plan stage
takes up the header, and the search of the rule map started with it ends two
cycles after that, so ``PS_FULL`` is entered at least three cycles after
``need_i`` changes. The flag follows ``need_i`` in one cycle, and would in two
if it were registered once more. Such a flag or count therefore cannot be seen at
the ports, and no row plants it. A count two cycles late, or a settle time of
two cycles (``f217``), is read stale.

One run of ``make faults-top MUTANT_JOBS=2`` on rows ``f101`` to ``f210``
killed 19 rows and waived ``f110``, in 542 s and 963 s of processor time with
ccache, on a machine that was also running two layouts and formal proofs. The
cycles of those rows are those of that run. Rows ``f211`` to ``f216`` were run
alone with the command of ``make faults-top`` and ``--ids``, on two jobs and
without ccache. All six were killed, in 150 s. The cycles in the tables are
those of these runs. A later run of ``make faults-top MUTANT_JOBS=2`` on all
28 rows, on the RTL with the slot markers registered in the write slots, the
plan stage's search outputs taken from registers and the expander buffer's
read selects registered, killed 27 rows and waived ``f110``, in 582 s and
1,111 s of processor time, beside two layouts. A run of
``make faults-top MUTANT_JOBS=2`` on all 30 rows, on the RTL with the write
ports of the write slots, the write stage's load word and the link read data
registered, killed 29 rows and waived ``f110``, in 968 s and 1,653 s of
processor time, beside two layouts.

Row ``f209`` names ``intake_beats`` because it is the one test that checks the
beats after the header of a fourth command in progress. Row ``f205`` names
``slot_profile_writes``, which polls ``STATUS`` under ``+status_poll``. Its
fault answers every profile write exactly two cycles after it is taken, which
the window of 2 to 10 cycles accepts, and only the earliest-response check of
`Profile write waits at the top`_ sees it.

Rows ``f219`` and ``f220`` plant the faults of ``f104`` and ``f101`` again and
name ``hazard_neighbour_inserts`` and ``hazard_neighbour_moves``, so that each
of these tests has a fault of the neighbour links or of a block's copy that
it must catch. They were run with the command of ``make faults-top`` and
``--ids``, on two jobs with one make job for each row and without ccache, and
both were killed in 509 s.

.. list-table:: Rows ``f219`` and ``f220`` of ``make faults-top``
   :header-rows: 1
   :widths: 8 30 16 46

   * - Row
     - Fault
     - Test
     - Result
   * - ``f219``
     - An insert sets the previous link of its upper neighbour to the rule
       below instead of to itself (``ila_update_engine_links``)
     - ``hazard_neighbour_inserts``
     - Killed by the completion check in cycle 53,178, 5 entry moves where
       10 are due for an insert in the region of one bank whose chain moves
       two blocks up right after the delete of its upper neighbour
   * - ``f220``
     - A block moved down by less than its size copies its lowest entries
       instead of its highest (``ila_update_engine_move``)
     - ``hazard_neighbour_moves``
     - Killed by the result check in cycle 62,466, a miss on a rule of 10
       entries that an insert moved down by 2 right after both neighbours
       of the block above it were deleted

The two faults were also run the other way round, each against the other
test, with the same command on a table that is not kept in the repository.
The fault of ``f104`` failed the result check of ``hazard_neighbour_moves`` in
cycle 45,272, in its first turn, and the fault of ``f101`` failed the result
check of ``hazard_neighbour_inserts`` in cycle 60,867.

Coverage
--------

``make coverage`` builds every unit and top-level test with Verilator line
coverage and the cover points, runs each test once, merges the data of all
tests and reports the RTL under ``rtl/`` alone. It fails when a test fails,
when line or branch coverage is below 90%, when a cover point of
``dv/cover`` or an ``ILA_COVER`` of the RTL is never hit, or when a test that
runs RTL leaves no data. The coverage build lies in ``build/coverage``, apart
from the build of ``make test``, and ``make coverage-report`` repeats the
report on the data that the last run left.

Verilator 5.052 (``--coverage-line``) gives two kinds of point, and the report
gives both as Verilator's own summary counts them:

* a line point for every block of statements: the body of an ``always``
  block or a function, every ``case`` item, and both arms of an ``if`` that
  has an ``else``,
* a branch point for both arms of an ``if`` without an ``else`` (the implied
  ``else`` is a point) and of every ``?:``.

A point counts once, whatever instance, parameter values or test reached it.
``verilator_coverage --write-info`` also writes the merged data as lcov
records (``build/coverage/rtl.info``). Its ``DA`` records count source lines,
and its ``BRDA`` records list the points of every line that carries more than
one point, so its figures differ from the point counts. They are not used for
the target. The annotated sources are left in ``build/coverage/annotate``.

Excluded points are listed in ``flow/coverage_exclusions.tsv``, one row per
source line with its reason. A row names the file, the point and the text of
the line, so a row follows its line when code above it moves, and the report
fails on a row that matches no point.

The figures below come from ``make coverage`` in the CI run on the current
RTL. Every line and branch point of the RTL was covered and every cover point
was hit, with 14 points excluded by 13 rows of the exclusion file, and all 96
tests passed.

.. list-table:: Points covered per RTL file, ``make coverage``
   :header-rows: 1

   * - RTL file
     - Line points
     - Branch points
   * - ``ila_action_fetch.sv``
     - 5/5
     - 6/6
   * - ``ila_cmd_if.sv``
     - 21/21
     - 26/26
   * - ``ila_commit_convert.sv``
     - 11/11
     - 8/8
   * - ``ila_delay.sv``
     - 4/4
     - 6/6
   * - ``ila_fifo.sv``
     - 9/9
     - 28/28
   * - ``ila_key_builder.sv``
     - 11/11
     - 12/12
   * - ``ila_match_resolver.sv``
     - 48/48
     - 29/29
   * - ``ila_range_encoder.sv``
     - 8/8
     - 4/4
   * - ``ila_reg_block.sv``
     - 65/65
     - 46/46
   * - ``ila_reset_sync.sv``
     - 1/1
     - 2/2
   * - ``ila_result_queue.sv``
     - none
     - 2/2
   * - ``ila_rule_expander.sv``
     - 43/43
     - 64/64
   * - ``ila_rule_expander_buffer.sv``
     - 6/6
     - 4/4
   * - ``ila_rule_expander_emit.sv``
     - 19/19
     - 20/20
   * - ``ila_rule_expander_gen.sv``
     - 43/43
     - 40/40
   * - ``ila_search_arbiter.sv``
     - 8/8
     - 14/14
   * - ``ila_sram_sp.sv``
     - 13/13
     - 20/20
   * - ``ila_update_engine.sv``
     - 2/2
     - 6/6
   * - ``ila_update_engine_links.sv``
     - 4/4
     - 14/14
   * - ``ila_update_engine_map.sv``
     - 16/16
     - 32/32
   * - ``ila_update_engine_move.sv``
     - 37/37
     - 66/66
   * - ``ila_update_engine_order.sv``
     - 4/4
     - 4/4
   * - ``ila_update_engine_plan.sv``
     - 31/31
     - 56/56
   * - ``ila_update_engine_plan_stage.sv``
     - 28/28
     - 32/32
   * - ``ila_update_engine_space.sv``
     - 13/13
     - 17/17
   * - ``ila_update_engine_write_stage.sv``
     - 25/25
     - 58/58
   * - ``ila_write_slots.sv``
     - 12/12
     - 28/28
   * - All
     - 487/487
     - 644/644

``make coverage`` is the instrumented run of the whole test list followed by
the report. It prints the same pass and fail count as ``make test`` and can
stand in its place, so a flow that runs it runs every test once.
