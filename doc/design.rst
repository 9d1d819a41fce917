Illescas-ACL design
===================

The block is a fixed lookup pipeline with an update path beside it. The update
path turns commands into write slots and commit changes and feeds them into
the same pipeline as the lookups, which keeps every rule change in order with
the traffic. The behaviour at the ports and registers is given in the
interface specification and is not repeated here.

Lookup path
-----------

Every lookup travels a fixed pipeline that never stalls. Backpressure is taken
only at the entry, where the search arbiter owns the lookup ready, so no stall
signal fans out across the wide stages. The table below counts cycles from the
acceptance cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - 0
     - ``ila_search_arbiter``
     - Lookup, write slot or commit change accepted into one slot and
       registered
   * - 1
     - ``ila_key_builder``
     - Profile settings sampled once, bank enables of the profile's region
       formed, three range source words selected
   * - 2
     - ``ila_key_builder``
     - Three ``ila_range_encoder`` instances encode the values
   * - 3
     - ``ila_key_builder``
     - 20 key words placed
   * - 4
     - ``ila_tcam_bank``
     - Key presented to the banks of the region, a write slot's staged
       entries presented to their banks by ``ila_write_slots``, a slot's
       commit change, converted to (row, bank) pairs by
       ``ila_commit_convert`` in cycles 1 to 3, registered at the resolver
       input
   * - 5
     - ``ila_match_resolver``
     - Rows of the commit change's ranges in each bank of its region
   * - 6
     - ``ila_match_resolver``
     - Hit vectors return and are registered, each bank's rows turned into
       group codes
   * - 7
     - ``ila_match_resolver``
     - Hits of each bank gated by its commit slice and by the lookup's bank
       enable, reduced within groups of 32, the slot's commit change updates
       the commit vector
   * - 8 to 10
     - ``ila_match_resolver``
     - Priority reduction across the groups of each bank, the lowest
       (row, bank) pair among the bank winners, then the winner's row
       selected and its physical index formed
   * - 11
     - ``ila_action_fetch``
     - Action read request to the winner's part, or a write slot's action
       writes to every part it names, taken into the RAM wrappers' input
       registers
   * - 12
     - ``ila_action_fetch``
     - Action RAM access
   * - 13
     - ``ila_action_fetch``
     - Part selected, result formed and registered
   * - 14
     - ``ila_result_queue``
     - Result offered on the result port, through a bypass when the queue is
       empty

A commit change uses no RAM port, so it shares a slot with a lookup. It takes
effect after that lookup, because the lookup is gated with the commit vector
before the update at the end of cycle 7. A write slot uses the banks' write
ports in cycle 4 and the one-port action parts in cycle 11, so it takes a slot
of its own. A lookup in the slot after a write of its entry reads the new
action, because the request registers of the RAM wrapper keep the two accesses
in slot order.

A write slot writes up to one entry in each bank of a region. The update
engine loads the slot's entries, each at its physical bank and row, into one
of two staging sets in ``ila_write_slots`` and then asks for the slot. The
arbiter's grant sends a marker (the set and its bank mask) down an
``ila_delay`` line beside the key builder and a second one beside the match
resolver. At cycle 4 the marker fires the set's TCAM writes, and at cycle 11
its action writes, after which the set is free again. The two sets are used in
turn, and a set takes new loads only after its action writes have fired, so a
slot's data cannot change between its grant and its last use even when the
next slot is granted first.

The last stage of each marker line is a register inside ``ila_write_slots``.
The key-side line is ``KEY_STAGES`` - 1 stages long and the action-side line,
which starts at its output, ``ACTION_STAGES`` long, so each marker reaches the
unit one cycle before it fires. In that cycle the unit registers the marker
with its valid and, for every bank in the mask, loads the staged row and
pattern (or row and action) of the named set into that bank's write register
of the stage. The TCAM and action write ports are driven straight from these
registers. The set bit selects 650 bits per bank at the TCAM stage and 74 at
the action stage, and its buffer trees lie between the marker input, which is
valid early in the cycle, and the registers. In front of an output port they
would have to fit into the 100 ps that the port budgets leave for layout. A
set's entries do not change between its grant and its action writes, so the
registers take the same data as a read in the firing cycle would.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Drives
   * - ``bank_marker_valid_q``, ``bank_marker_q``
     - 1 + 9
     - TCAM write enables, set state
   * - ``bank_row_q``, ``bank_pattern_q``
     - 8 x (10 + 640)
     - TCAM write row and pattern
   * - ``action_marker_valid_q``, ``action_marker_q``
     - 1 + 9
     - Action write enables, set state
   * - ``action_row_q``, ``action_data_q``
     - 8 x (10 + 64)
     - Action write row and action

The staging sets hold 11,424 data flops (2 x 8 x 714) and 21 control flops,
beside the 20 marker flops and the 5,792 write-register flops above.

The commit change carries its two ranges as absolute positions and its region.
``ila_commit_convert`` turns each range end into a (row, bank) pair inside
the region in three registered stages: the offset from the region's first
position, the row as a multiply by a 17-bit reciprocal of the bank count
(``bank_quotient`` in ``ila_pkg``, exact below 13,107 for every count up to
eight), and the bank as the remainder. No divide is used. Bank *k* of the
region then applies a range from (*e1*, *k1*) to (*e2*, *k2*) to its rows
*e1* + (*k1* > *k*) to *e2* - (*k* > *k2*), and a bank outside the region is
left alone. The result's entry is the physical index of the winning
(row, bank) pair, and the action fetch reads only that bank's part.

The arbiter counts lookups between acceptance and the result transfer and
accepts a new one only while fewer than 15 were outstanding at the end of the
previous cycle. The count is registered, so the lookup ready has no path from
the result ready. Fifteen is one more than the pipeline depth, which keeps
full rate with a ready result port and drains the backlog of a stall at once.
The result queue therefore needs no more than 16 entries.

Write slots are spaced at least 16 cycles apart. A waiting slot is granted
whether or not a lookup is offered, so writes progress under a full lookup
load.

Key construction
----------------

The key builder samples the lookup's profile in its first stage and carries
the placement selects and bank enables with the lookup, so one lookup is never
built from two settings. The bank enables gate the search valid of each bank
and also travel with the lookup to the match resolver. The range encoder is
one combinational datapath for all modes. It forms a reflection mask from the
low bit of each chunk's upper neighbour, applies it, and writes each chunk as
a fence code at chunk 1, 2 or 4.

Rule expander
-------------

The rule expander takes one parsed command at a time with the profile snapshot
that the command interface took at its header. For an insert it runs a
counting pass per enabled range field, in which a stack machine of depth
W/c runs the reflected case table (SRGE and CGFE) or the unreflected split
(prefix and DIRPE) and writes at most one string a cycle, as one interval
per chunk. The entry count is the product of the field counts, and the budget
check uses it before anything reaches the update engine. The emitting pass
walks the cross product, expands each interval to its fence bits and overlays
them on the key words that the profile places them in.

The strings go to one of two buffer banks, and the rule's pattern, placement
and field counts are kept beside them. An insert takes a free bank when its
counting pass starts and holds it until its last entry is taken, or until its
header is refused. A delete and a command that arrives with a refusal take no
bank, so they are counted and presented even while both banks are held. A
rule that the budget check refuses gives its bank back when it passes to the
header slot.

The emitting pass reads one string per field from the head rule's bank in
every cycle in which it issues an entry, and the emit stage registers the
three strings. The buffer holds the read selects in its own registers, so
that no port of another unit reaches the read multiplexer. The expander hands
it the head bank of the next cycle and ``ila_rule_expander_emit`` the field
indexes of the next cycle, and the buffer decodes each index to one select per
string. The multiplexer first selects each bank's string by its decoded index
and then chooses between the two banks, so the bank flop drives only the 96
final selects. The registers are reset to bank 0 and string 0, as their
sources are, and the expander asserts in every cycle that they agree with the
head bank and the emitting indexes. The string store itself has no reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Drives
   * - ``read_bank_q``
     - 1
     - Bank selects of the three field strings (96)
   * - ``read_select_q``
     - 3 x 30, one per field and string
     - The string's bits in both banks (64)

A counted command waits in a header slot, and its header is presented there
as soon as its count is done, also while an earlier rule's entries are still
being emitted. The update engine answers the header of every insert with
status OK in the cycle it takes it. An accepted rule joins a queue of at most
two rules, which are emitted in header order, and a rule accepted into an
empty queue starts emitting in that same cycle. A refused rule's bank is freed
and nothing of it is emitted. A refusal names the bank of the header in the
slot, which is never the bank that is emitting, so the emitting rule is not
disturbed. Reset empties both banks, the queue and the header slot.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``hdr_valid``, ``hdr_ready``, ``hdr``
     - expander to engine
     - One header per command in command order, held stable while valid
   * - ``hdr_accept``
     - engine to expander
     - Sampled in the cycle of the header transfer. For an insert with status
       OK, 1 takes the rule's entries and 0 refuses the rule (EXISTS or FULL).
       Ignored for every other header
   * - ``entry_valid``, ``entry_ready``, ``entry``, ``entry_last``
     - expander to engine
     - Entries of accepted inserts in header order, ``entry_last`` on each
       rule's last entry

A rule alone reaches its last entry 4 cycles plus its counting pass plus one
cycle per entry after its command is taken. The counting pass runs the fields
one after another at about two cycles per level visited in the recursion. In
``make test-rule_expander`` the longest pass of a rule with one enabled field
takes 97 cycles (prefix), and the longest rule 166 cycles. The worst case is
derived in `Command latency`_. With one write slot in 16 cycles, the count
is hidden behind the writes of the previous rule when that rule takes about
ten slots or more with its moves, which is about the average insert of the
churn workload.

Update engine
-------------

The update engine works in positions, the numbers that the specification
gives a region's entries in priority order, and converts a position to its
physical bank and row only where an entry is loaded into a staging set. A
region's positions cover the same numbers as its physical entries, so the
present map, the rule table, the free counts and the region clamps are the
same as they would be without the interleaving. The update engine keeps the
rule present map in flops with a summary level, so the search for a rule's
neighbours is a priority encoder over the summary and one word, clamped to the
command's region. The rule table (base and count per rule), two link tables
(the next and previous present rule of every present rule) and the entry
mirror (pattern, action and rule per position) are one-port SRAMs that are
trusted only where the present map marks the rule. Their read
data returns two cycles after the request, and a write is seen by a read
requested in the next cycle. The link tables register their read data in
``ila_update_engine_links`` before it leaves the unit, so a link word returns
three cycles after its request, one cycle after the rule-table word of the
same block. The planner, the mover and a delete all take it in that cycle,
and a delete writes the neighbours' links straight from these registers. The
mirror exists because the TCAM macros have no read port, so a moved entry is
rewritten from its copy. Per-bank free counts
give the region's free entries. The free-count unit (``ila_update_engine_space``)
compares them with the entry count of the plan stage's header and registers
the result, which the plan stage reads as the FULL check.

An insert that fits its gap is placed near its own rule number, which keeps
blocks near their natural positions and the free entries spread over the
region. Otherwise the planner walks the blocks on both sides of the gap
through the link tables, one rule-table read and one link read per block, and
costs the upward and the downward split of the shortfall in write slots. The
upward split moves the blocks above the gap, and when they run out of room at
the region end it takes the rest of the shortfall from below the gap. A
block's slot count, ceil(min(d, m) / b), is a reciprocal multiply in a stage
of its own, and the walk ends only once the last block's slots are summed. The
mover then moves each block of the cheaper split once by its full
displacement, farthest first and the upper chain before the lower one, with
min(d, m) entry writes packed b to a slot and one commit change per block
after its last slot has been granted. The rule's entries are loaded b to a
slot in the same way and committed together. The links of the new rule and
its neighbours are written at the insert and repaired at a delete, so no step
searches a RAM.

Write slots of the engine
~~~~~~~~~~~~~~~~~~~~~~~~~

A block's first target position is converted once, in three registered stages
(offset in the region, row by ``bank_quotient``, bank as the remainder), and
every following position steps one bank on and wraps to the next row after
the region's last bank. The engine loads up to b entries into the fill set,
one per cycle, and asks for the slot after the b-th load or the block's last
one, so no slot holds entries of two blocks.

The entry mirror is four ``ila_sram_sp`` parts of 2,048 words, and position
*p* is word *p* / 4 of part *p* mod 4. Consecutive positions therefore fall in
different parts. The mover issues one mirror read per cycle, up to four copies
ahead of their loads, and each copy is written back to the mirror at its
target position in the cycle after it enters the copy register, which can be
before its load is taken. A read gives way to a mirror write of the same part
in the same cycle. In a block whose source and target positions would put the
write and the read of every cycle on one part, the writes wait one more cycle,
which puts them on different parts. A full slot of eight moved entries is
ready nine cycles after the previous grant when nothing stalls, well inside
the 16 cycles between slots. Each part holds its last read word until it is
read again, which the read-ahead relies on.

The pattern and action of ``load_o`` come straight from one load register in
the write stage, with no multiplexer after it. The register takes the mirror
read word in the same cycle as the mover's copy register, and an insert's own
entry together with the rule's action when the entry is taken. The copy
register drives only the mirror write, because it is placed by the mirror's
RAMs, far from the output pins. The bank and row of a load are small and are
still selected by the write stage's state.

Stages
~~~~~~

The engine runs in two stages, so that the write slots do not idle while the
next command is planned.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Module
     - Work
     - Structures written
   * - ``ila_update_engine_plan_stage``
     - Reads a header while it is offered, searches the present map for the
       rule and its neighbours, reads their blocks, makes the EXISTS,
       NOT_FOUND and FULL checks, answers the header with ``hdr_accept_o``
       and costs the splits of an accepted insert (``ila_update_engine_plan``)
     - Present map, links and free counts of a delete, at once
   * - ``ila_update_engine_write_stage``
     - Moves the blocks of the chosen split (``ila_update_engine_move``),
       applies the insert's bookkeeping, writes its entries and the mirror,
       and offers its commit change
     - Rule table and free counts for each moved block, then the new rule's
       links, rule table entry, present map bit and free counts
   * - ``ila_update_engine_order``
     - Holds every planned command in command order until its completion,
       offers the commit change of a queued delete, and keeps the occupied
       count
     - None

An insert's bookkeeping is final at the end of its move phase, before its own
entries are written. The plan stage takes the next command only from then on,
so every search and read that places it sees the layout after the earlier
insert and its moves. The commit vector in the resolver still changes only
when a commit change passes, in stream order.

The plan stage hands an accepted insert to the write stage and takes no other
command that needs the table until that insert's bookkeeping is done. A delete
and a refusal need no write stage. They are entered in the order queue behind
the insert being written, and the plan stage goes on to the next command. A
header refused by its status (FORMAT, PROFILE, RULE, RANGE or BUDGET) needs no
table state and is queued at once, also while an earlier insert is still being
moved and written. It waits while the plan stage is busy with another command.

The present map takes the search start, direction and banks only with
``search_o``, and the rule and link tables take an address only with a read
request. The plan stage therefore drives these ports from its state and the
held header, not from the branch that raises the request, and the banks go
straight from ``hdr_i`` to the map. The search start is ``hdr_i.rule`` through
one AND-OR level in both searches. Two masks, loaded with the header, turn it
into the rule number minus one for the second search. The first search
requests a rule table read whenever it finds a rule, also for a delete and for
a rule that exists, where the read is not used. Such a read is harmless
because the plan stage owns the table then and every user of the read data
makes its own read before it samples the data. The planner registers its gap check when
it starts and decides a second pass of the upper chain in the cycle its walk
ends, so its read address comes from registers through the state multiplexer.
This keeps the comparison of the search result with the rule number and the
planner's sums out of the paths to the stage's ports, because each such path
has only its synthesized delay and the layout allowance of the port budgets.
During a walk the address register is the read register of the link tables.
The planner uses the link word in the cycle it arrives, without a register of
its own, so a block still takes three cycles. This path leaves
``ila_update_engine_links``, passes the planner's request and address logic
and the plan stage's address multiplexer, and returns to the link and rule
tables.

The order queue holds four commands, which is the most that can be in
progress at once, and the completion FIFO behind it two. The head of the queue
decides what may enter the stream:

* an insert at the head starts its moves and owns the write and commit
  streams until its own commit change is taken,
* a delete at the head offers its commit change, which clears the rule's
  block,
* a refusal at the head needs no commit change.

A command leaves the head when its commit change is taken, or at once for a
refusal, and its completion enters the completion FIFO then. A head that would
push a completion into a full FIFO waits, so an insert's commit change is not
offered while the completion FIFO is full. It follows that nothing of a later
command (a move write, a mirror read for a move, an entry write, a commit
change or a completion) enters the stream before the commit change of an
earlier command. Entries freed by a queued delete can be chosen by the next
insert, because every write to them comes after the delete's commit change.

The write stage owns the rule table and the link tables from the start of an
insert to the end of its bookkeeping, and the plan stage owns them otherwise.
The plan stage is waiting for that bookkeeping during this time, so the two
never meet on a port. The occupied count of ``STATUS`` changes at the commit
change of an insert or a delete. The free counts that the FULL check reads
change as a delete is planned, as the commit change of each moved block is
taken and at an insert's bookkeeping. Reset empties both stages and the order
queue.

Commands and registers
----------------------

The command interface parses the command stream, takes the profile snapshot at
each header, sets the statuses that need no table state, and keeps a count of
commands in progress per profile. It holds one parsed command for the expander,
and completions pass through its own two-entry FIFO to the port. The register
block applies a profile write only when no commit change is on its way to the
resolver, and checks it in the cycle it takes effect. A header for the same
profile in that cycle wins, because the command interface reports it as in
progress combinationally.

The arbiter keeps a registered window of eight cycles after each accepted
commit change, which covers the seven cycles to the resolver and one of
margin. While a profile write waits, the register block's waiting flag, taken
straight from its register, holds the arbiter's commit ready low. The update
engine keeps its commit change offered meanwhile, and the window drains within
nine cycles of the write. The window counts only accepted commit changes, so a
commit change held by the wait cannot also keep the write waiting. Profile
writes sent back to back leave the commit stream open in two cycles of every
eleven at the least, because a new write is taken no earlier than the second
cycle after the previous one takes effect.

Command latency
~~~~~~~~~~~~~~~

The limits on intake pauses and completions in "Profile snapshot and intake"
of the interface specification add up the worst cases of the steps below,
which follow from the state machines and counters. The completion limit starts
no earlier than the transfer of the previous completion. By then every earlier
command has made its commit change, and no earlier command holds a rule
buffer, the header slot, a stage, or a place in the order queue or in either
completion FIFO.

The walk in ``ila_rule_expander_gen`` spends two cycles on each node of the
recursion (classify and plan), two more when a partial node is retyped, and
one action cycle on each leaf or second child left waiting at its level. A
field takes its walk plus three cycles for the start state and the finish and
done registers, and a disabled field takes one cycle. Counting this over every
16-bit range of each mode gives the worst cases below. A prefix range such as
[1, 65534] splits at the top into two chains of 15 levels, in which each level
but the last costs a node and an action cycle, so its walk is
2 + 1 + 2 × (14 × 3 + 2) = 91 cycles.

.. list-table::
   :header-rows: 1

   * - Mode
     - Worst range
     - Cycles per field
   * - Prefix
     - [1, 65534]
     - 94
   * - SRGE, CGFE chunk 1
     - [8193, 40958]
     - 93
   * - DIRPE chunk 2
     - [1, 65534]
     - 47
   * - CGFE chunk 2
     - [1, 54612]
     - 49
   * - DIRPE chunk 4
     - [1, 65534]
     - 23
   * - CGFE chunk 4
     - [1, 61712]
     - 25

Three prefix fields count for 282 cycles. The cycle that takes the command,
the budget check and the hand-off to the header slot add one cycle each, so
the expander is ready for the next command 285 cycles after it takes one. A
delete or a command refused at intake is handed on after two cycles. During a
pause after the last beat of command *n*, the expander holds command *n* - 1.
Besides *n* - 1 itself, only inserts before it can hold the rule buffers, and
only the header of *n* - 2 can fill the header slot. All of them have left
once the completion of *n* - 2 has been transferred, which bounds the pause.

An insert collects the steps below on its way to the completion port.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Step
     - Cycles
     - Source
   * - Take by the expander
     - 1
     - ``ila_cmd_if`` offers the command in the cycle after its last beat
   * - Count and hand-off
     - 285
     - As above
   * - Plan stage up to the planner
     - 12
     - Two present-map searches of up to four cycles, for the rule with its
       next neighbour and for the previous rule, the read of the previous
       block and the FULL check
   * - Planner
     - 14 plus 3 per block read, or 2 for a rule that fits
     - One rule-table and link read every three cycles, with the next read
       issued as the link word arrives. A walk reads the
       blocks above the gap at most twice (the second pass of the upward
       split) and those below once, so at most 6 cycles per rule of the
       region
   * - Hand-off to the write stage
     - 2
     - ``PS_HANDOFF`` and the order queue
   * - First write slot
     - 21, or 13 without moves
     - The start cycle, the state that turns to the lower chain when no block
       above the gap moves, the block read, six cycles to ``MOVE_LOCATE``, a
       mirror read with two cycles of latency and one of stagger, and eight
       loads. Without moves, the start cycle, the links, two cycles of
       bookkeeping, the first entry and eight entry loads
   * - Each further slot of a block or of the rule
     - 16
     - The next slot is loaded nine cycles after a grant, so the arbiter's
       spacing decides
   * - First slot of each further moved block
     - 16 + 5, or 16 + 6 after the last block of the upper chain
     - The commit change of the previous block, its set-up and the first
       reads of the next block lie between the two slots
   * - Commit change and completion
     - 3
     - The commit change one cycle after the last grant, then the order queue
       and the two completion FIFOs

The fixed steps add up to 338 cycles. The first slot and the first moved block
are already counted at 16 and 6 by the slot and block terms, which leaves 316.
A fitting rule reaches its completion 14 cycles inside that. Refusals and
deletes finish well within the constant. A FULL refusal is offered 15 cycles
after the expander offers its header, EXISTS after 7, NOT_FOUND after 8, a
delete after 10 and a refusal by status after 3.

A waiting profile write holds the commit ready low for at most nine cycles,
and the next write is taken no earlier than the second cycle after the
previous one takes effect, so each commit change waits at most nine cycles.
Lookups and result-port stalls do not enter, because the arbiter grants a
waiting slot as soon as the spacing has run out and takes a commit change in
every cycle without a waiting profile write.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Implementation
   * - TCAM
     - 8 x 1,024 x 320 ternary
     - ``ila_tcam_macro`` behind ``ila_tcam_bank``, a cell of its timing
       abstract in synthesis
   * - Action table
     - 8 parts of 1,024 x 64, one per bank
     - ``ila_sram_sp``, ASAP7 fakeram macros in synthesis (16 macros)
   * - Entry mirror
     - 4 parts of 2,048 x 717, by position
     - ``ila_sram_sp``, ASAP7 fakeram macros in synthesis (76 macros)
   * - Rule table
     - 8,192 x 27
     - ``ila_sram_sp``, ASAP7 fakeram macros in synthesis
   * - Rule links
     - 2 x 8,192 x 14
     - ``ila_sram_sp``, ASAP7 fakeram macros in synthesis
   * - Commit vector
     - 8 slices of 1,024 bits
     - Flops in the match resolver
   * - Staging sets
     - 2 x 8 x 714 bits
     - Flops in ``ila_write_slots``
   * - Result queue
     - 16 x 128
     - Flops through ``ila_fifo``
   * - Expander strings
     - 2 x 3 x 30 x 32
     - Flops in ``ila_rule_expander_buffer``, two buffer banks of three fields

TCAM macro contract
~~~~~~~~~~~~~~~~~~~

A bank search compares the key presented in cycle *n* against the array as it
stands in that cycle and returns the 1,024-bit hit vector in cycle *n* + 2. A
write presented in cycle *n* affects only searches presented after cycle *n*.

The output of a bank that is not searched in cycle *n* may hold an earlier
vector or take any value in cycle *n* + 2. The match resolver keeps the rules
of other profiles out of a lookup without help from the macro. It carries the
lookup's bank enables for three stages and clears the hits of every bank
outside the region in cycle 7, together with the commit slice and before any
reduction, so no comparison across banks sees an unsearched bank. The resolver
asserts that every reported hit lies in a bank of the lookup's region. The
macro model returns zeros from an unsearched bank by default and holds its
last vector or gives random bits when the testbench passes
``+tcam_idle=hold`` or ``+tcam_idle=random``.

The macro is a testbench model, so synthesis and timing use the timing abstract
``syn/ila_tcam_macro.lib``, whose figures are the contract that a macro must
meet. They are taken from the rising edge of ``clk_i`` and hold at every
corner.

.. list-table::
   :header-rows: 1

   * - Pins
     - Figure
     - Reason
   * - ``search_key_i``, ``search_valid_i``
     - Setup 250 ps, hold 30 ps, 2 fF
     - The key is latched into the search-line drivers at the edge, and those
       drivers span 1,024 rows.
   * - ``write_addr_i``, ``write_valid_i``, ``write_data_i``,
       ``write_mask_i``
     - Setup 200 ps, hold 30 ps, 1 fF
     - Row decode and bit-line drive start at the edge.
   * - ``hit_o``
     - Valid 550 ps after the edge that opens the cycle it is due in, at
       loads up to 40 fF, with a transition of 30 ps at 2 fF and 90 ps at
       40 fF
     - The match lines evaluate in the cycle after the key and are latched at
       its end. The hit register at the resolver input then leaves the rest of
       the cycle for the route from the bank.
   * - ``clk_i``
     - 5 fF
     -

Reset
-----

``ila_reset_sync`` asserts the internal reset at once and releases it two
clock edges after ``rst_ni`` rises. Every control flop, map, counter, queue and
the commit vector is reset. The TCAM arrays and SRAMs keep their contents, but
nothing reads them until the maps mark them valid again.
