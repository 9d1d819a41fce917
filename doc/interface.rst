Illescas-ACL interface specification
====================================

Illescas-ACL classifies one 512-bit field vector per cycle against a table of
8,192 ternary entries of 320 bits and returns the action of the first matching
rule. Up to three 16-bit range fields of a lookup are encoded in hardware, and
the rule expander turns each range of a rule into ternary strings of the same
code, so a rule may occupy several entries. Rules are inserted and deleted
through a command stream while lookups continue, and a lookup never observes a
partly written rule.

This document specifies what is seen at the ports and registers. A testbench
written from it alone must be able to predict every result, completion and
register value, except where the text says that a choice is free.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. Every port is synchronous to ``clk_i``. There is no other clock
domain, so a reset of the block is a reset of its only domain.

The assertion of ``rst_ni`` takes effect at once. Its deassertion is
synchronized inside the block, and the block leaves reset on the second rising
edge of ``clk_i`` at which ``rst_ni`` is sampled high. From the assertion of
``rst_ni`` until the block leaves reset, every ready output
(``lookup_tready_o``, ``cmd_tready_o``, ``axil_awready_o``, ``axil_wready_o``,
``axil_arready_o``) and every valid output (``result_tvalid_o``,
``cpl_tvalid_o``, ``axil_bvalid_o``, ``axil_rvalid_o``) is low, so no port
accepts or offers a transfer while the logic behind it is in reset.

Reset discards every lookup, result, command, completion and register access
in flight, clears every profile to its reset value, clears the counters and
the sticky errors, and empties the table. A register access whose response
was not transferred gets none, and a waiting profile write is dropped. The
next beat on the command stream is taken as a header, even where reset cut a
command short. The TCAM arrays and the memories keep their contents, but no
entry can match until a rule is inserted again. A transfer offered in the
first cycle after the block leaves reset is accepted under the normal rules.

Ports
-----

All ports follow the AXI4-Stream and AXI4-Lite handshakes. Once a valid output
is raised, it and its payload are held until the transfer.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``lookup_tvalid_i``, ``lookup_tready_o``
     - in, out
     - 1
     - Lookup handshake
   * - ``lookup_tdata_i``
     - in
     - 512
     - Field vector
   * - ``lookup_tuser_i``
     - in
     - 34
     - Bits 31 to 0 tag, bits 33 to 32 profile
   * - ``result_tvalid_o``, ``result_tready_i``
     - out, in
     - 1
     - Result handshake
   * - ``result_tdata_o``
     - out
     - 128
     - Result, see `Results`_
   * - ``cmd_tvalid_i``, ``cmd_tready_o``
     - in, out
     - 1
     - Rule command handshake
   * - ``cmd_tdata_i``
     - in
     - 128
     - Command beat
   * - ``cmd_tlast_i``
     - in
     - 1
     - Last beat of a command
   * - ``cpl_tvalid_o``, ``cpl_tready_i``
     - out, in
     - 1
     - Completion handshake
   * - ``cpl_tdata_o``
     - out
     - 128
     - Completion beat
   * - ``cpl_tlast_o``
     - out
     - 1
     - High on every completion beat
   * - ``axil_awvalid_i``, ``axil_awready_o``
     - in, out
     - 1
     - Register write address handshake
   * - ``axil_awaddr_i``
     - in
     - 12
     - Register write address
   * - ``axil_awprot_i``
     - in
     - 3
     - Ignored
   * - ``axil_wvalid_i``, ``axil_wready_o``
     - in, out
     - 1
     - Register write data handshake
   * - ``axil_wdata_i``
     - in
     - 32
     - Register write data
   * - ``axil_wstrb_i``
     - in
     - 4
     - Byte strobes of the write data
   * - ``axil_bvalid_o``, ``axil_bready_i``
     - out, in
     - 1
     - Write response handshake
   * - ``axil_bresp_o``
     - out
     - 2
     - Write response, 0 OKAY or 2 SLVERR
   * - ``axil_arvalid_i``, ``axil_arready_o``
     - in, out
     - 1
     - Register read address handshake
   * - ``axil_araddr_i``
     - in
     - 12
     - Register read address
   * - ``axil_arprot_i``
     - in
     - 3
     - Ignored
   * - ``axil_rvalid_o``, ``axil_rready_i``
     - out, in
     - 1
     - Read data handshake
   * - ``axil_rdata_o``
     - out
     - 32
     - Read data
   * - ``axil_rresp_o``
     - out
     - 2
     - Read response, 0 OKAY or 2 SLVERR

Lookups
-------

The field vector is 32 words of 16 bits, and word *i* is
``lookup_tdata_i[16i+15:16i]``. The block has four key profiles, and the one
named in ``lookup_tuser_i[33:32]`` selects how the key is built and which banks
are searched. The tag in ``lookup_tuser_i[31:0]`` is returned with the result.

Acceptance
~~~~~~~~~~

A lookup is outstanding from the cycle of its transfer until the cycle in which
its result is transferred. ``lookup_tready_o`` is high in a cycle exactly when
the block is out of reset, fewer than 15 lookups were outstanding at the end of
the previous cycle, and the cycle is not taken by a write slot. A write slot
writes up to one entry in each bank of one region (`Write slots`_). The block
takes a cycle for a write slot only when the update engine has one waiting, and
never takes two such cycles less than 16 cycles apart. While no slot is waiting
and the result port has been ready, the block accepts a lookup in every cycle.
While slots are waiting without end, it accepts 15 lookups in every 16 cycles.

Latency and order
~~~~~~~~~~~~~~~~~

Results leave in acceptance order, one per accepted lookup. The result of a
lookup accepted in cycle *t* is offered on the result port from cycle *t* + 14
if every result before it has been transferred by then, and otherwise in the
cycle after the previous result's transfer. With ``result_tready_i`` held high,
every lookup therefore takes exactly 14 cycles from its transfer to the
transfer of its result. After a stall of the result port, the results that
waited leave one per cycle, and a lookup accepted once the port is ready again
takes 14 cycles, because the limit of 15 outstanding lookups keeps no backlog
beyond the pipeline.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits of ``result_tdata_o``
     - Field
     - Value
   * - 63:0
     - action
     - Action of the matching rule, zero on a miss
   * - 95:64
     - tag
     - Tag of the lookup
   * - 108:96
     - entry
     - Physical index of the first matching entry (`Table and placement`_),
       zero on a miss
   * - 126:109
     - reserved
     - Zero
   * - 127
     - hit
     - High when a rule matched

A lookup searches only the banks of its profile's region and can match only
that profile's rules. A lookup whose profile is disabled searches no bank and
returns a miss.

Key construction
----------------

The key is 20 words of 16 bits, and key word *j* is bits ``16j+15`` to ``16j``
of the 320-bit key. The profile selects a source for every key word
(`Key word selects`_). A source is one of the 32 field vector words, one of the
12 encoded range words, or zero.

Each profile has three range fields. An enabled range field *f* takes the
field vector word named by its source as the value *x* and encodes it in its
mode into a 64-bit code. Encoded range word *k* of field *f* is bits
``16k+15`` to ``16k`` of that code. The code of a disabled range field is zero.

Range modes
~~~~~~~~~~~

Every mode splits the 16-bit value into chunks of *c* bits, most significant
chunk first, and writes each chunk as a fence code of 2\ :sup:`c` - 1 bits. The
fence code of a chunk value *u* has ones in its *u* least significant bits and
zeros above them (Section II-C3 of "CGFE: Efficient Range Encoding for TCAMs").
A one-bit chunk is therefore the bit itself.

In a reflected mode the chunk written is 2\ :sup:`c` - 1 - *v* instead of the
chunk value *v* whenever the original value of the chunk above it is odd
(Section III-B of the CGFE paper). The most significant chunk is never
reflected. At *c* = 1 the reflected code is the binary reflected Gray code.

.. list-table::
   :header-rows: 1

   * - Mode
     - Value
     - Chunk *c*
     - Reflected
     - Code width
     - Encoded words used
   * - Prefix
     - 0
     - 1
     - no
     - 16
     - 1
   * - SRGE
     - 1
     - 1
     - yes
     - 16
     - 1
   * - DIRPE, chunk 2
     - 2
     - 2
     - no
     - 24
     - 2
   * - DIRPE, chunk 4
     - 3
     - 4
     - no
     - 60
     - 4
   * - CGFE, chunk 1
     - 4
     - 1
     - yes
     - 16
     - 1
   * - CGFE, chunk 2
     - 5
     - 2
     - yes
     - 24
     - 2
   * - CGFE, chunk 4
     - 6
     - 4
     - yes
     - 60
     - 4

Mode value 7 is reserved. The chunks are concatenated with the most
significant chunk at the top, the code occupies the low bits of the 64-bit
code word, and the bits above the code width are zero. For example, CGFE at
chunk 2 writes the 8-bit value 01001110 (binary) as 001 111 111 001, the
example of Section III-B of the CGFE paper, and at 16 bits the code of a value
occupies bits 23 to 0.

Key word selects
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Select value
     - Source of the key word
   * - 0 to 31
     - Field vector word of that number
   * - 32 + 4 *f* + *k*
     - Encoded word *k* of range field *f* (values 32 to 43)
   * - 44 to 63
     - Zero

An encoded word that a mode does not use is zero in the key.

Range expansion
---------------

A rule gives one range [*lo*, *hi*] for each enabled range field of its
profile. The rule expander turns each range into ternary strings in the code of
the field's mode, and a value lies in the range exactly when its code matches
one of the strings.

A ternary string is written here as one interval [*a*, *b*] per chunk, most
significant chunk first. The interval stands for the fence pattern of
2\ :sup:`c` - 1 ternary bits whose bit *i* (counting from the least significant
bit of the chunk) is 1 for *i* < *a*, don't care for *a* ≤ *i* < *b*, and 0 for
*i* ≥ *b*. It matches the fence code of *u* exactly when *a* ≤ *u* ≤ *b*. The
full interval [0, 2\ :sup:`c` - 1] is all don't care and is written ★.

The definitions below work on a sub-range of *w* bits, where *w* is a multiple
of *c*. For values *s* and *e* of *w* bits, *T* = 2\ :sup:`w-c`,
*M* = 2\ :sup:`c` - 1, MSC(*s*) = ⌊\ *s*/*T*\ ⌋ is the most significant chunk and
TC(*s*) = *s* mod *T* the tail. The short names are *ms* = MSC(*s*),
*me* = MSC(*e*), *ts* = TC(*s*) and *te* = TC(*e*). A list of strings is
written in order, and + joins lists.

Two operations build the strings of a level from those of the level below:

* [*a*, *b*] ⊕ *L* puts the interval [*a*, *b*] in front of every string of *L*.
* [*a*, *b*] ⊕\ :sub:`p` *L* does the same, but first replaces the first
  interval [*x*, *y*] of every string of *L* by [*M* - *y*, *M* - *x*] when *p*
  is odd. This is the prepend operation of Section III-B of the CGFE paper
  when *a* = *b* = *p*, and a reflected extension (Section III-C) when
  *a* < *b*.

Unreflected modes (prefix and DIRPE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Prefix and DIRPE use DIRPE's own split (Section II-C3 of the CGFE paper),
and prefix is the split at *c* = 1. D(*s*, *e*, *w*) is:

.. list-table::
   :header-rows: 1

   * - Case
     - Strings
   * - *w* = *c*
     - [*s*, *e*]
   * - *ms* = *me*
     - [*ms*, *ms*] ⊕ D(*ts*, *te*, *w* - *c*)
   * - otherwise
     - start side, then middle, then end side, each only where it exists

The start side is [*ms*, *ms*] ⊕ D(*ts*, *T* - 1, *w* - *c*) and exists when
*ts* > 0. The middle is the single string [*lo*, *hi*] ★ … ★ with
*lo* = *ms* when *ts* = 0 and *ms* + 1 otherwise, and *hi* = *me* when
*te* = *T* - 1 and *me* - 1 otherwise. It exists when *lo* ≤ *hi*. The end side
is [*me*, *me*] ⊕ D(0, *te*, *w* - *c*) and exists when *te* < *T* - 1. The
strings of a range are those of D(*lo*, *hi*, 16). At *c* = 1 the result is the
minimal prefix cover of the range, in ascending order of the values covered.
For example, DIRPE at chunk 2 expands the 4-bit range [2, 9] into
[0,0][2,3], [1,1]★ and [2,2][0,1], three strings.

Reflected modes (SRGE and CGFE)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

SRGE and CGFE run the CGFE recursion of Section III-D of the CGFE paper
(Algorithm 1) with its partial encodings, and SRGE is the recursion at *c* = 1.
Running this recursion on an unreflected key would be wrong, which is why the
two case tables are separate. G(*s*, *e*, *w*) is:

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
     - Strings
   * - single chunk
     - *w* = *c*
     - [*s*, *e*]
   * - local
     - *ms* = *me*
     - [*ms*, *ms*] ⊕\ :sub:`ms` G(*ts*, *te*, *w* - *c*)
   * - middle
     - *ts* = 0, *te* = *T* - 1
     - [*ms*, *me*] ★ … ★
   * - bottom
     - *ts* = 0, *te* < *T* - 1
     - [*ms*, *me* - 1] ★ … ★ + [*me*, *me*] ⊕\ :sub:`me` G(0, *te*, *w* - *c*)
   * - top
     - *ts* > 0, *te* = *T* - 1
     - [*ms*, *ms*] ⊕\ :sub:`ms` G(*ts*, *T* - 1, *w* - *c*) + [*ms* + 1, *me*] ★ … ★
   * - regular
     - *ts* > 0, *te* < *T* - 1
     - see below

In a regular range the start side has *n1* = *T* - *ts* values, the end side
*n3* = *te* + 1 values, and the middle string
*E2* = [*ms* + 1, *me* - 1] ★ … ★ exists when *me* - *ms* > 1.

.. list-table::
   :header-rows: 1

   * - Regular case
     - Strings
   * - *me* - *ms* odd, *n1* ≤ *n3*
     - [*ms*, *me*] ⊕\ :sub:`ms` G(*ts*, *T* - 1, *w* - *c*) + *E2* +
       [*me*, *me*] ⊕\ :sub:`me` B(*te*, *n1*, *w* - *c*)
   * - *me* - *ms* odd, *n1* > *n3*
     - [*ms*, *ms*] ⊕\ :sub:`ms` U(*ts*, *n3*, *w* - *c*) + *E2* +
       [*ms*, *me*] ⊕\ :sub:`me` G(0, *te*, *w* - *c*)
   * - *me* - *ms* even, *n1* + *n3* ≥ *T*
     - [*ms*, *me* - 1] ⊕\ :sub:`ms` G(*ts*, *T* - 1, *w* - *c*) +
       [*ms* + 1, *me*] ⊕\ :sub:`me` G(0, *te*, *w* - *c*)
   * - *me* - *ms* even, *n1* + *n3* < *T*
     - [*ms*, *ms*] ⊕\ :sub:`ms` G(*ts*, *T* - 1, *w* - *c*) + *E2* +
       [*me*, *me*] ⊕\ :sub:`me` G(0, *te*, *w* - *c*)

The odd case with *n1* = *n3* is the tie that the paper leaves open, and it
extends the start side. Its end side then needs no string.

B(*t*, *k*, *w*) is the partial encoding of the bottom range [0, *t*] in which
the first *k* values are already covered by other strings of the rule
(Section III-D4 of the CGFE paper). With *mt* = MSC(*t*), *tt* = TC(*t*) and
*mk* = MSC(*k*):

.. list-table::
   :header-rows: 1

   * - Partial case
     - Condition
     - Strings
   * - nothing to cover
     - *k* > *t*
     - none
   * - nothing covered
     - *k* = 0
     - G(0, *t*, *w*)
   * - single chunk
     - *w* = *c*, 0 < *k* ≤ *t*
     - [0, *t*]
   * - same chunk
     - *mk* = *mt*
     - [*mt*, *mt*] ⊕\ :sub:`mt` B(*tt*, TC(*k*), *w* - *c*)
   * - reflected end fits
     - *mk* < *mt*, *tt* + 1 ≥ *mt* · *T* - *k*
     - [0, *mt*] ⊕\ :sub:`mt` G(0, *tt*, *w* - *c*)
   * - otherwise
     - *mk* < *mt*
     - G(0, *t*, *w*)

The rows are tried from the top, and the first that applies is taken.
U(*s*, *k*, *w*) is the partial encoding of the top range
[*s*, 2\ :sup:`w` - 1] whose last *k* values are already covered. It is the
mirror image of B: the strings of B(2\ :sup:`w` - 1 - *s*, *k*, *w*), in the
same order, with the first interval [*x*, *y*] of each replaced by
[*M* - *y*, *M* - *x*]. This holds because mirroring a value (every chunk *v*
becomes *M* - *v*) changes its reflected code only in the most significant
chunk. The strings of a range are those of G(*lo*, *hi*, 16).

For example, SRGE expands the 3-bit range [1, 6] into ★01 and ★1★ (Section
II-C2 of the CGFE paper), and CGFE at chunk 2 expands the 4-bit range [2, 9]
into [0,1][2,3] and [1,2][0,1], two strings where DIRPE needs three.

SRGE in its own terms
~~~~~~~~~~~~~~~~~~~~~

The same strings can be derived in the terms of SRGE, on strings of 0, 1 and ★
over the Gray code. Below a 1 in the Gray code the next bit is inverted, so
"flip" exchanges 0 and 1 in the first character of every string of a list. With
*h* = 2\ :sup:`w-1`, S(*s*, *e*, *w*) is:

* *w* = 1: the single character 0, 1 or ★ that covers [*s*, *e*].
* both ends below *h*: 0 followed by each string of S(*s*, *e*, *w* - 1).
* both ends at or above *h*: 1 followed by each string of
  flip(S(*s* - *h*, *e* - *h*, *w* - 1)).
* *s* = 0 and *e* = 2\ :sup:`w` - 1: one string of ★ only.
* *s* = 0: 0★…★, then 1 followed by flip(S(0, *e* - *h*, *w* - 1)).
* *e* = 2\ :sup:`w` - 1: 0 followed by S(*s*, *h* - 1, *w* - 1), then 1★…★.
* otherwise the range straddles the centre with *L* = *h* - *s* values below it
  and *R* = *e* - *h* + 1 above. If *L* ≤ *R*, the lower side is reflected
  across the centre: ★ followed by S(*s*, *h* - 1, *w* - 1), then 1 followed
  by flip(Sb(*e* - *h*, *L*, *w* - 1)). If *L* > *R*, 0 followed by
  Su(*s*, *R*, *w* - 1), then ★ followed by flip(S(0, *e* - *h*, *w* - 1)).

Sb(*t*, *k*, *w*) covers at least the values *k* to *t* of [0, *t*]: nothing
when *k* > *t*, S(0, *t*, *w*) when *k* = 0, and ★ when *w* = 1. Otherwise, when
*k* and *t* lie on the same side of *h*, it is 0 followed by
Sb(*t*, *k*, *w* - 1), or 1 followed by flip(Sb(*t* - *h*, *k* - *h*, *w* - 1)).
When *k* < *h* ≤ *t*, it is ★ followed by flip(S(0, *t* - *h*, *w* - 1)) if
*t* - *h* + 1 ≥ *h* - *k*, and S(0, *t*, *w*) if not. Su(*s*, *k*, *w*) is
Sb(2\ :sup:`w` - 1 - *s*, *k*, *w*) with the first character of every string
flipped. CGFE at chunk 1 emits exactly the strings of SRGE, in the same order.

Worst cases and budget
~~~~~~~~~~~~~~~~~~~~~~

The worst-case number of strings of one 16-bit range is 2\ *W* - 2 = 30 for
prefix expansion ("Exact Worst-Case TCAM Rule Expansion", Section I-B), and no
other mode needs more. Two 16-bit fields under prefix expansion need up to
30 × 30 = 900 entries, which is the reset value of every profile's per-rule
budget. The ``WORST0`` and ``WORST1`` registers give the worst case of each
mode at 16 bits: 30 for prefix, 28 for SRGE and CGFE at chunk 1, 15 for DIRPE
and CGFE at chunk 2, and 7 for DIRPE and CGFE at chunk 4. The CGFE figures
follow from Theorems 2 and 3 of the CGFE paper, by which no range has more CGFE
strings than DIRPE strings at the same chunk size, nor more than SRGE strings.
This holds for the expander's counts on every range, and it is a requirement
of the block.

Entries of a rule
~~~~~~~~~~~~~~~~~

A rule's entry count is the product of the string counts of its profile's
enabled range fields, and a rule with no enabled range field has one entry.
The entries are the cross product of the field strings, listed with the
string index of the lowest-numbered enabled field varying slowest and that of
the highest-numbered varying fastest.

Each entry starts from the rule's key value and care mask. Then, for every
enabled range field *f* and every encoded word *k* that its mode uses, every
key word whose select is 32 + 4 *f* + *k* takes bits ``16k+15`` to ``16k`` of
the string's fence pattern as its value and care. A don't-care bit has value 0
and care 0, a 1 or 0 bit has care 1, and bits above the mode's code width have
value 0 and care 0. All other key words keep the rule's value and care.

A key matches an entry when it equals the entry's value in every bit whose care
bit is set. A value bit whose care bit is clear takes no part in the compare.

Commands and completions
------------------------

Commands arrive on the command stream, one command per packet delimited by
``cmd_tlast_i``. Their results are those of executing them one at a time in
arrival order, and each command produces exactly one completion beat, in the
same order.

Command formats
~~~~~~~~~~~~~~~

.. list-table:: Header beat, the first beat of every command
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - opcode: 1 insert, 2 delete, any other value is refused with FORMAT
   * - 5:4
     - profile
   * - 7:6
     - reserved, ignored
   * - 20:8
     - rule number
   * - 31:21
     - reserved, ignored
   * - 32 *f* + 47 : 32 *f* + 32
     - lower bound of range field *f* (*f* = 0, 1, 2)
   * - 32 *f* + 63 : 32 *f* + 48
     - upper bound of range field *f*

An insert has seven beats: the header, the action in bits 63 to 0 of the
second beat, and five pattern beats. Pattern beat *i* (the beat 2 + *i*, *i* = 0
to 4) carries the value of key words 4 *i* to 4 *i* + 3 in bits 63 to 0 and
their care mask in bits 127 to 64, the lowest-numbered word in the lowest bits.
A delete is the header alone and ignores the range fields. Unused bits are
ignored.

A command with a known opcode and the wrong number of beats, or with an
unknown opcode, is consumed up to and including its last beat and refused with
FORMAT. An insert whose seventh beat is not last continues until
``cmd_tlast_i``. The completion of a refused command carries the profile and
rule number fields of its header as received.

Completion format
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 3:0
     - opcode as received
   * - 7:4
     - status
   * - 9:8
     - profile
   * - 15:10
     - zero
   * - 28:16
     - rule number
   * - 31:29
     - zero
   * - 47:32
     - entry count
   * - 63:48
     - entry moves
   * - 8 *f* + 71 : 8 *f* + 64
     - string count of range field *f*
   * - 127:88
     - zero

The entry count and the string counts are those of the counting pass, given
for an insert completed with OK, BUDGET, EXISTS or FULL, and zero otherwise,
except that a delete completed with OK gives the entry count of the deleted
rule. The string count of a disabled field is 1. The entry moves count the
entry writes that the insert spent on moving other rules, and are zero for
every other completion.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Status
     - Cause
   * - 0
     - OK
     - Done
   * - 1
     - FORMAT
     - Unknown opcode or wrong beat count
   * - 2
     - PROFILE
     - Profile disabled
   * - 3
     - RULE
     - Rule number outside the profile's region
   * - 4
     - EXISTS
     - Insert of a rule number in use
   * - 5
     - NOT_FOUND
     - Delete of a rule number not in use
   * - 6
     - RANGE
     - A lower bound above its upper bound on an enabled range field
   * - 7
     - BUDGET
     - Entry count above the profile's budget
   * - 8
     - FULL
     - Entry count above the free entries of the profile's region

When several causes apply, the first in the order FORMAT, PROFILE, RULE,
RANGE, BUDGET, EXISTS, NOT_FOUND, FULL is reported. Ranges of disabled fields
are not checked. A refused command changes nothing in the table.

Profile snapshot and intake
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command is in progress for its profile from the cycle of the transfer of its
header beat up to and including the cycle of the transfer of its completion.
This holds for every command, refused ones included. A command uses the
profile's settings as they are in the cycle of its header transfer (enable,
region, budget, range fields and key word selects) for its whole life. PROFILE
and RULE are judged on these settings.

``cmd_tready_o`` is low for a header beat while four commands are in progress,
so a completion port that is not ready stops command intake after four
commands. Beats after the header of an accepted command are not held back by
this rule.

Intake also pauses after the last beat of a command while the rule expander
still holds the command before it. The expander holds one command at a time and
is ready for the next at most 285 cycles after taking one, apart from two
waits. Before it counts an insert, it waits for one of two rule buffers, which
an earlier insert holds until the update engine has taken its last entry. It
hands a command on only after the update engine has taken the one before. If
command *n* is the last one received, a pause therefore ends at most 285 cycles
after the later of its first cycle and the transfer of the completion of
command *n* - 2.

A completion is offered at most the sum of the terms below after the later of
the command's last beat and the transfer of the previous completion.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - Any command
     - 316
   * - Each rule of the command's profile present before the command
     - 6
   * - Each write slot of the command (`Write slots`_)
     - 16
   * - Each block that the command moves (`Insert placement`_)
     - 6
   * - Each commit change of the command that waits for a profile write
       (`Profile changes`_)
     - 9

An insert makes one commit change for each block that it moves and one for
its rule, and a delete makes one. An insert finds at most 8,191 other rules
in its region, which limits its rule term to 49,146 cycles. The bound holds
whatever the completion port does, since it starts only once the previous
completion has left, and lookups never delay a write slot or a commit change.
Commands are counted from the end of the last reset, so a command that a reset
discarded is no earlier command here. The first command after a reset is timed
from its last beat, and a pause after the first or second command from its
first cycle. Within these limits the cycles of pauses and completions are free.

Table and placement
-------------------

The table holds 8,192 entries in eight banks of 1,024. Entry *i* is row
*i* mod 1,024 of bank ⌊\ *i*/1024⌋, and *i* is its physical index. An enabled
profile owns a region of whole banks, from its first bank *f* to its last bank,
*b* banks in all, and a disabled profile owns no bank. Regions of enabled
profiles never overlap.

Priority inside a region runs across its banks before it runs down them. The
region's positions are numbered from 1,024 × *f* to 1,024 × (*f* + *b*) - 1,
the same numbers as its physical indices. Position *p*, with offset
*q* = *p* - 1,024 × *f*, is row ⌊\ *q*/*b*\ ⌋ of bank *f* + (*q* mod *b*), and a
lower position has higher priority. The table shows the first positions of
three regions.

.. list-table::
   :header-rows: 1

   * - Region
     - Position
     - Bank and row
   * - *f* = 0, *b* = 8
     - 0, 1, ..., 7, 8
     - bank 0 row 0, bank 1 row 0, ..., bank 7 row 0, bank 0 row 1
   * - *f* = 2, *b* = 3
     - 2048, 2049, 2050, 2051
     - bank 2 row 0, bank 3 row 0, bank 4 row 0, bank 2 row 1
   * - *f* = 5, *b* = 1
     - 5120 + *r*
     - bank 5 row *r*

A rule is named by a rule number inside its profile's region, from
1,024 × *f* to 1,024 × (*f* + *b*) - 1, and among the rules of a profile the
lower rule number wins. Every rule occupies one contiguous block of positions
inside its region, and blocks appear in rule-number order. Free positions lie
between blocks. Since rule numbers and positions share one range, a rule can
be placed near the position of its own number.

The placement is exact, so the entry index of a result, the moves of a
completion and the write slots of a command can be predicted.

Insert placement
~~~~~~~~~~~~~~~~

Let *C* be the entry count of the new rule *n*, *prev* the present rule of the
profile with the greatest number below *n*, and *next* the present rule with
the least number above *n*. The gap runs from the position after the block of
*prev* (or the first position of the region) to the position before the block
of *next* (or the last position of the region), and holds *G* positions.

When *G* ≥ *C*, the rule is placed as close to its own rule number as the
gap allows. Its first position is *n* - ⌊\ *C*/2⌋, raised to the gap's first
position or lowered to the gap's last position minus *C* - 1 where that value
would not fit. This keeps every rule near its natural position and spreads the
free positions over the region.

Otherwise a shortfall of *S* = *C* - *G* positions is made up by moving blocks
away from the gap. Let *F*\ :sub:`up` and *F*\ :sub:`down` be the free
positions of the region above and below the gap. Two splits of the shortfall
are considered:

* the upward split, in which the blocks above the gap supply
  *S*\ :sub:`up` = min(*S*, *F*\ :sub:`up`) positions and the blocks below it
  the remaining *S*\ :sub:`down` = *S* - *S*\ :sub:`up`,
* the downward split, in which the blocks below the gap supply all *S*
  positions, considered only when *F*\ :sub:`down` ≥ *S*.

For a split, the block of *next* moves up by *d*\ :sub:`1` = *S*\ :sub:`up`,
and each following block above the gap moves up by
*d*\ :sub:`i+1` = max(0, *d*\ :sub:`i` - *f*\ :sub:`i`), where *f*\ :sub:`i`
is the number of free positions between block *i* and block *i* + 1 (or the
region end). Blocks with a displacement of zero stay. Below the gap, the block
of *prev* moves down by *S*\ :sub:`down`, and the blocks before it follow by
the same rule. A block of *m* positions moved by *d* takes min(*d*, *m*) entry
writes in ⌈min(*d*, *m*)/*b*\ ⌉ write slots. The cost of a split is the sum of
these slots over its moved blocks. The split with the lower cost is taken, and
the upward split on a tie.

The blocks above the gap move first, the farthest first, and then the blocks
below the gap, the farthest first. The new rule is then written at the gap's
first position minus *S*\ :sub:`down`, and fills the enlarged gap exactly.

When *d* ≥ *m* the whole block is copied in order to its new place. When
*d* < *m*, only the *d* positions at its near end are copied, past its far
end. In a move up, the entry at offset *j* (*j* < *d*) goes to offset *m* + *j*
of the old block, and in a move down the entry at offset *j* (*j* ≥ *m* - *d*)
goes to offset *j* - *m*. The entry moves of the completion are the sum of
min(*d*, *m*) over the moved blocks. Every entry of a rule keeps its pattern
and action, so a move never changes the rule that a lookup finds, but it can
change which of the rule's entries is reported.

A new rule's entries are written in the order of `Entries of a rule`_ from its
first position.

Write slots
~~~~~~~~~~~

Any *b* consecutive positions of a region lie in *b* different banks, so one
write slot can write all of them. The entry writes of a moved block, in the
order of their target positions, and then the entries of a new rule, in order
from its first position, are taken *b* at a time, so *k* writes of one block
take ⌈\ *k*/*b*\ ⌉ slots and no slot holds writes of two blocks. An insert with
moved blocks of writes *k*\ :sub:`1` to *k*\ :sub:`j` therefore takes
⌈\ *C*/*b*\ ⌉ plus the sum of ⌈\ *k*\ :sub:`i`/*b*\ ⌉ write slots, and a delete
takes none. A moved block's commit change enters the pipeline after its last
slot and before the first slot of the next block.

Ordering and atomicity
----------------------

Lookups, write slots and commit changes enter one pipeline in one order. A
rule's entries are written to free entries and then made valid together by one
commit change. A moved block is copied to free entries, and one commit change
then makes the copy valid and the vacated entries invalid. A delete is one
commit change that makes the whole block invalid. A commit change shares its
cycle with a lookup and takes effect after that lookup.

It follows that the hit and action of every result are those of the first
matching rule of the rule set as it stood between two commands, never of a
partly inserted or partly deleted rule, and that a rule present both before
and after a move is found throughout the move. The entry index is the lowest
committed matching position when the lookup passes the match resolver, given
as its physical index. While an insert's move chain runs, a moved block's copy
can be that entry, so the index can differ from the one that the rule set
before or after the insert gives. The commit changes of one insert enter the
pipeline in the order of its block moves (`Insert placement`_), followed by
the rule's own commit change. A lookup sees a prefix of them, and a later
lookup never sees fewer of them than an earlier one.
Every commit change of a command enters the pipeline before its completion is
offered, so:

* A lookup accepted in or after the cycle in which a completion is first
  offered sees that command's update, and every update before it.
* A lookup accepted in or before the cycle in which a command's header is
  transferred does not see that command's update.
* Between these bounds a lookup sees the updates of some prefix of the
  commands in their order, and a later lookup never sees fewer updates than an
  earlier one.

Registers
---------

The register port is AXI4-Lite with 32-bit data. The block takes a write when
both ``axil_awvalid_i`` and ``axil_wvalid_i`` are high and no earlier write is
waiting or has its response offered, and asserts ``axil_awready_o`` and
``axil_wready_o`` together in that cycle. It takes a read when
``axil_arvalid_i`` is high and no read response is offered, and offers the
response in the next cycle. A request is therefore not taken in the cycle in
which the previous response of its channel is transferred. The response of a
write is offered in the cycle after the write is taken, except for a profile
write (`Profile changes`_). Address bits 1 and 0 are ignored. ``axil_wstrb_i``
selects the bytes written, and a write with no byte selected is still a write
to the register, with every check that applies to it.

A read of an unmapped address returns zero with SLVERR. A write to an unmapped
address or a read-only register is ignored and answered with SLVERR. Both set
the ADDRESS bit of ``ERROR``.

When a read and a write of one register are taken in the same cycle, the read
returns the value from before the write. A read of a profile register returns
the settings in effect, which are the old ones while a write to it waits and
in the cycle in which it takes effect. A
counter read returns the count at the end of the cycle before the read was
taken. A read of ``STATUS`` shows in bits 3 to 0 the commands in progress in
the cycle in which the read is taken, a header transferred in that cycle
included. Bits 29 to 16 count the entries of the rules whose commit change was
made by the end of the cycle before. An insert or delete makes its commit
change before its completion is offered.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x494C4131
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - 0x21040008
     - [7:0] banks (8), [19:8] entries per bank (1,024), [24:20] range field
       width (16), [31:25] write-slot spacing (16)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [3:0] a command is in progress for profile 3 to 0, [4] a profile write
       is waiting to take effect, [29:16] entries occupied by committed rules.
       Bit 4 reads 0 in the cycle in which a profile write is taken and 1
       from the next cycle up to and including the cycle in which the write
       takes effect.
   * - 0x00C
     - ``ERROR``
     - W1C
     - 0
     - [0] PROFILE, set when a profile write is refused. [1] ADDRESS, set by
       an access to an unmapped address or a write to a read-only register.
       A bit is set at the end of the cycle in which the access is taken, or
       in which a refused profile write takes effect, so a read taken in the
       next cycle shows it. An error in the cycle of a clear of its bit
       leaves the bit set.
   * - 0x010
     - ``WORST0``
     - RO
     - 0x070F1C1E
     - Worst-case strings per 16-bit range: [7:0] prefix, [15:8] SRGE,
       [23:16] DIRPE chunk 2, [31:24] DIRPE chunk 4
   * - 0x014
     - ``WORST1``
     - RO
     - 0x00070F1C
     - [7:0] CGFE chunk 1, [15:8] CGFE chunk 2, [23:16] CGFE chunk 4
   * - 0x020
     - ``LOOKUPS``
     - RO
     - 0
     - Lookups accepted
   * - 0x024
     - ``HITS``
     - RO
     - 0
     - Results with hit set, counted at their transfer
   * - 0x028
     - ``CMD_OK``
     - RO
     - 0
     - Completions with status OK, counted at their transfer
   * - 0x02C
     - ``CMD_REFUSED``
     - RO
     - 0
     - Completions with any other status, counted at their transfer
   * - 0x030
     - ``MOVES``
     - RO
     - 0
     - Sum of the entry moves of transferred completions
   * - 0x100 + 0x20 *p*
     - ``PROFILE_CTRL``
     - RW
     - 0
     - [0] enable, [6:4] first bank, [10:8] last bank
   * - 0x104 + 0x20 *p*
     - ``PROFILE_BUDGET``
     - RW
     - 900
     - [15:0] per-rule entry budget
   * - 0x108 + 0x20 *p*
     - ``PROFILE_RANGE``
     - RW
     - 0
     - Range field *f* in bits 10 *f* + 9 to 10 *f*: [0] enable, [3:1] mode,
       [8:4] source word, [9] reserved
   * - 0x110 + 0x20 *p* to 0x11C + 0x20 *p*
     - ``PROFILE_KEY_SEL0`` to ``3``
     - RW
     - 0x3FFFFFFF
     - Register *r* holds the selects of key words 5 *r* to 5 *r* + 4, the
       select of key word 5 *r* + *i* in bits 6 *i* + 5 to 6 *i*

The counters are 32 bits wide and wrap. Reserved bits read as zero and are
ignored on writes. Offsets 0x10C + 0x20 *p* are unmapped.

Profile changes
~~~~~~~~~~~~~~~

A write to any register of profile *p* is refused when one of these holds:

* *p* is enabled and a rule of *p* is present,
* a command for *p* is in progress, counting a header for *p* transferred in
  the cycle in which the write takes effect,
* the settings after the write enable *p* with a first bank above its last
  bank, with a region that overlaps the region of another enabled profile,
  with an enabled range field in mode 7, or with an enabled range field that
  has an encoded word of its mode that no key word of *p* selects.

A refused write changes no register, is answered with SLVERR and sets the
PROFILE bit of ``ERROR``. When a command header for profile *p* is transferred
in the cycle in which a write to *p* takes effect, the command wins. Its
snapshot holds the old settings, and the write is refused.

A profile write takes effect only once every commit change that entered the
lookup pipeline up to and including the cycle in which the write was taken has
reached the match resolver, and the checks above
are made in the cycle in which it takes effect. No commit change enters the
pipeline while a write waits, so the commands in progress hold their commit
changes for that time and keep their order. A write taken in cycle *t*
therefore takes effect in the first cycle after *t* that is more than eight
cycles after the acceptance of the last commit change, which is no earlier
than cycle *t* + 1 and no later than cycle *t* + 9. Its response is offered in
the cycle after it takes effect, so between 2 and 10 cycles after the write is
taken. ``STATUS`` bit 4 shows the wait (`Register map`_).

A lookup accepted in or after the cycle in which a write takes effect is built
and searched with the new settings, and a lookup accepted before it with the
old ones. A lookup can therefore not be keyed by the new settings while it
still sees a rule that a finished command deleted.

Because a disabled profile owns no bank, the settings of a disabled profile
can be written in any order, and enabling it is the write that is checked for
overlap and unplaced words.

Performance targets
-------------------

The block must meet these targets with ``clk_i`` at 450 MHz:

* a sustained lookup rate of at least 15/16 of one lookup per cycle on the
  churn workload below, with the table 75% full,
* a fixed lookup latency of no more than 16 cycles from key to result (the
  block has 14, see `Latency and order`_),
* at least one million mixed two-field rule commands a second on the same
  churn, which is one command in 450 cycles.

Churn workload
~~~~~~~~~~~~~~

The rate targets are measured on one fixed workload. Profile 0 is enabled over
banks 0 to 7 with range fields 0 and 1 enabled in CGFE at chunk 2, taking field
vector words 0 and 1. Key words 0 and 1 select encoded words 0 and 1 of field
0, key words 2 and 3 select encoded words 0 and 1 of field 1, and the other key
words select zero. Rules care about no other key bit, and every rule has its
own action.

Each range is drawn, with equal odds, from four classes: a single value, the
full range [0, 65535], a range of 1 to 64 values, and an arbitrary range whose
bounds are two uniform values in ascending order. Rules are inserted at random
absent rule numbers until the table holds at least 6,144 entries. Then each
command is an insert at a random absent rule number while the table holds fewer
than 6,144 entries, and otherwise a delete of a random present rule. Lookups
with uniform random field vector words 0 and 1 are offered in every cycle,
commands are offered back to back, and results and completions are always
accepted. Only completions with status OK count toward the command rate, and
refusals are reported apart.
