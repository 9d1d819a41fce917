Design review
=============

Each row gives a failing case found in review of the plan or, for A1, of the
RTL against the specification, with its fix and the tests that cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 9 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Prefix and DIRPE run as the CGFE recursion with reflection off. Prefix
       [1, 65534] then emits a reflected extension over a binary key, so 65535
       matches and 32768 misses, and DIRPE at chunk 2 on the 4-bit range
       [2, 9] gives two strings where DIRPE gives three.
     - serious
     - Unreflected modes run DIRPE's own split, with no reflected extension
       and no partial encoding. The specification gives both case tables.
     - ``make test-rule_expander_w8`` (every 8-bit range in all seven
       modes), ``make test-rule_expander`` ([1, 65534] in every mode),
       ``make test-rule_expander_w4`` (DIRPE at chunk 2 on [2, 9]),
       ``make test-top_ranges``, ``make formal-expander`` (every mode at 4
       and at 8 bits)
   * - R2
     - The next rule's counting pass overwrites the only string buffer while
       the current rule is still emitting, so the current rule is committed
       with the next rule's strings. A profile write accepted while a command
       for that profile is counted mixes old modes with a new layout.
     - serious
     - Two buffer banks per field. A command takes a profile snapshot at its
       header and is in progress until its completion, which refuses profile
       writes for it. A header in the cycle in which a profile write takes
       effect wins over the write. Table checks run when the engine starts the
       command.
     - ``make test-rule_expander`` (back-to-back rules under backpressure),
       ``make test-top_back2back``, ``make test-top_profile``,
       ``make test-regs_pair`` (header one cycle before, in and after the
       cycle in which the write takes effect), ``make test-reg_block``
   * - R3
     - With a lookup offered every cycle, an arbiter placed after key
       placement never finds an empty slot, so an insert never commits, or an
       accepted lookup is dropped.
     - serious
     - The arbiter owns the lookup ready and reserves the write slot at
       acceptance, one in sixteen cycles at most.
     - ``make test-search_arbiter``, ``make test-top_churn_s1`` to ``_s3``
   * - R4
     - Uniform random deletes over 8,192 rule numbers almost all miss, so the
       churn table fills up and both churn targets are met by refusals.
     - serious
     - The churn workload deletes a present rule and inserts an absent
       number, steered by occupancy around 6,144 entries. Only OK completions
       count toward the command rate.
     - ``make test-top_churn_s1`` to ``_s3``, ``make test-top_stress``
   * - R5
     - A clear shares a slot with lookup L and the next write reuses the
       entry. If the macro compared in its second cycle, L would see the new
       pattern at a still-committed entry.
     - moderate
     - The macro compares against the array as it stands in the cycle the key
       is presented, and the macro model checks this.
     - ``make test-tcam_bank`` (writes in and after the cycle of a search).
       ``make test-top_r5_write`` does not reach the case, because each of
       its inserts lands at its own rule number and no freed entry is written
       again. The update engine also grants no write slot in the cycle after
       the commit change that frees an entry, so no top-level case can reach
       it, and the top level relies on the macro model's own check.
   * - R6
     - One-entry move steps cost one write per block crossed per free entry,
       about 530 moves for an arbitrary-by-arbitrary insert, and the command
       rate falls below one million a second.
     - serious
     - Each block of a chain moves once by its full displacement, with
       min(d, m) entry writes in write slots of up to one entry per bank and
       one commit change. A rule is placed near its own rule number, which
       keeps the free entries spread over the region, and a chain takes the
       upward or the downward split, whichever costs fewer write slots
       (upward on a tie).
     - ``make test-top_churn_s1`` to ``_s3``, ``make test-update_engine_rate``
   * - R7
     - The 16-entry ordering proof at full key and action widths and 16-cycle
       write spacing does not finish.
     - moderate
     - A reduced configuration (``ILA_SMALL_TABLE``) narrows the key and the
       action and shortens the write spacing for the proofs.
     - ``make formal-ordering`` (bounded order, reference, atomicity and
       region tasks, and the write-spacing proof, on the reduced table),
       ``make test-ordering``
   * - R8
     - Neighbour and free-entry searches cross region edges, so a rule of
       profile 0 is placed in a bank of profile 1 and hit by its lookups.
     - serious
     - Every search is clamped to the command's region, and no chain crosses
       a region edge.
     - ``make test-update_engine`` (adjacent regions, chains to a region
       edge), ``make test-top_back2back`` (adjacent regions, chains to both
       edges)
   * - D1
     - After a 20-cycle stall of the result port, 32 lookups stay
       outstanding, and every later lookup takes about 32 cycles although the
       port is ready again.
     - serious
     - At most 15 lookups are outstanding, one more than the 14-cycle
       pipeline, so the backlog drains as soon as the port is ready.
     - ``make test-search_arbiter``, ``make test-top_stall``
   * - D2
     - A disabled profile's stale region covers another profile's live rules,
       which blocks a legal region change and lets a lookup naming the
       disabled profile hit the other profile's rule.
     - moderate
     - A disabled profile owns no bank. Its settings can be written freely,
       and its lookups search nothing and miss.
     - ``make test-reg_block``, ``make test-key_builder``,
       ``make test-top_disabled_region``
   * - D3
     - A profile write applied just after the last delete changes the key of
       a lookup that still sees the deleted rule, so the lookup returns the
       rule's action under a key that matches neither before nor after.
     - moderate
     - A profile write takes effect only after every commit change that
       entered before it has reached the match resolver. No new commit change
       is accepted while the write waits, so the wait ends within nine cycles.
     - ``make test-reg_block``, ``make test-search_arbiter``,
       ``make test-top_write_offset``, ``make test-top_profile_wait``
   * - O1
     - The next command is planned while an insert is still moving blocks.
       Insert 100 moves rule 120 from [300, 310) to [304, 314), and a delete
       of 120 planned from the old rule table clears [300, 310). That drops
       part of rule 100 and leaves [310, 314) of the deleted rule valid, and a
       second insert of 100 planned after it gives the rule two blocks.
     - serious
     - The plan stage takes the next command only once the insert's
       bookkeeping is final, at the end of its move phase.
     - ``make test-update_engine`` (case o1_move_then_delete),
       ``make test-top_overlap_o1``
   * - O2
     - The early bookkeeping leaves out the free entries, so the next insert
       sees the block of the insert being written as free, places its own
       block over it and overwrites it after the first commit.
     - serious
     - The present map, rule table, links and free counts are all updated in
       that one early step. Only the commit vector waits for the commit
       change.
     - ``make test-update_engine`` (case o2_second_in_first_place),
       ``make test-top_overlap_o2``
   * - O3
     - The expander assumes that a refusal comes only while nothing is
       emitted, so discarding a refused command flushes the bank that is
       emitting the previous insert, which then hangs or commits stale
       entries.
     - serious
     - The engine answers every insert header with an accept bit in the cycle
       of its transfer. A refused insert gives back only its own buffer bank,
       and nothing is discarded after a header transfer.
     - ``make test-update_engine`` (case o3_refusals_while_emitting),
       ``make test-rule_expander`` (refusals while a rule emits),
       ``make test-top_overlap_o3``
   * - O4
     - In the churn, inserts and deletes alternate. A delete that holds the
       plan stage and a buffer bank until the previous insert commits hides
       only its own short planning, and the next insert's planning still
       idles the write slots.
     - moderate
     - A delete takes no buffer bank. Once planned it applies its bookkeeping
       and waits, like a refusal, in a queue of commit changes and
       completions that drains in command order, so the next insert is
       planned while the previous one writes.
     - ``make test-update_engine_rate`` (ten seeds), ``make
       test-top_churn_s1`` to ``_s3``,
       ``make test-update_engine`` (cases cplfull_insert_delete_insert and
       reset_both_stages_busy), ``make test-top_overlap_cplfull``,
       ``make test-top_overlap_reset``
   * - A1
     - Lookups are kept out of other profiles' banks only by the TCAM macro
       returning an all-zero hit vector when it is not searched. A macro that
       holds its last output lets a lookup of profile 0 that misses in its own
       banks report the entry of profile 1 that the previous lookup hit.
     - serious
     - The resolver carries each lookup's bank enables with it and clears the
       hit of every bank outside the lookup's region before any reduction
       (I2). An unsearched bank's output may be anything.
     - ``make test-match_resolver`` (random enables, unsearched banks giving
       zeros, ones, random or held vectors), ``make
       test-top_region_isolation`` (``+tcam_idle=hold``), ``make
       test-top_region_isolation_random`` (``+tcam_idle=random``), ``make
       formal-ordering-region`` (``HitInRegion_A`` on two regions, and to
       depth 27 as ``formal-ordering-region_ci`` in ``make formal-ci``),
       ``make formal-ordering-atomic`` (``HitInRegion_A`` and
       ``DisabledMiss_A``, in ``make formal``), both with unsearched banks
       giving any value in every cycle
   * - I1
     - One staging register per bank is reloaded while the previous slot is
       in flight. Slot A writes positions 1000 to 1007 and is granted in cycle
       100. Its TCAM writes fire in cycle 104 and its action writes in about
       cycle 111, but slot B (1008 to 1013) is loaded into the same registers
       from cycle 101. Banks 0 to 5 then write B's patterns in cycle 104, and
       the rule's commit change makes stale entries valid with the new
       action. In a chain, the data of block *j* - 1 lands in the old
       positions of block *j* while they are still valid. At the four-cycle
       spacing of the proofs the next slot is granted before the previous one
       fires.
     - serious
     - Two staging sets are used in turn, and the slot marker carries the
       set index. A set is reloaded only after its marker has fired at the
       action stage, and the engine asks for a slot only once its set is
       loaded.
     - ``make test-write_slots`` (back-to-back slots at spacings of 16 and 4
       cycles, reset between staging and firing),
       ``make test-top_slot_spacing``, ``make test-top_slot_reset``,
       ``make test-top_churn_s1`` to ``_s3``,
       ``make formal-ordering-reference`` (slots of up to two entries from
       both staging sets, to depth 25, and to depth 24 in ``make formal-ci``)
   * - I2
     - The resolver orders hits as entry × 8 + bank, but masks the banks
       outside the lookup's region per bank, after each bank's own group
       reduction. Profile 0 owns banks 0 to 3 and profile 1 banks 4 to 7.
       Bank 5 is not searched and holds its last hit vector, with entry 0 set
       on a committed rule of profile 1. A lookup of profile 0 that hits entry
       1 of bank 2 is reduced in group 0 to entry 0 of bank 5 and returns
       profile 1's action.
     - serious
     - The resolver stays bank-major. Each bank has its own commit slice, and
       its region mask is applied before any reduction. The last stage picks
       the lowest (row, bank) pair among the winners of the region's banks. A
       commit change's position range from (*e1*, *k1*) to (*e2*, *k2*) is
       applied in bank *k* of the region to rows *e1* + (*k1* > *k*) to
       *e2* - (*k* > *k2*).
     - ``make test-match_resolver`` (two regions with idle banks holding
       their last hit vector, random hit vectors), ``make
       test-top_region_isolation``, ``make
       test-top_region_isolation_random``, ``make formal-ordering-region``
       (two regions of one bank, and to depth 27 as
       ``formal-ordering-region_ci`` in ``make formal-ci``). ``make
       test-top_slot_regions`` checks the order in adjacent regions, but its
       unsearched banks return zeros, so it cannot show this case.
