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
and atomicity" of the interface specification allows. The window of a lookup
accepted in cycle *t* runs from *lo*, the number of completions first offered
up to and including *t*, to *hi*, the number of headers transferred before *t*,
and command *v* lies in the window when *lo* < *v* ≤ *hi*. A key's winner
before or after a command is the lowest-numbered rule that the model finds for
it at that version. The test fails when a count is below its threshold.

.. list-table::
   :header-rows: 1

   * - Count
     - Meaning
     - Threshold
   * - Distinct actions
     - Different actions among results with hit set. Every inserted rule
       carries its own action.
     - 200
   * - Winner moved in flight
     - Results whose window holds a command that moves the block of the key's
       winner before that command
     - 1,000
   * - Winner inserted in flight
     - Results whose window holds an insert of the key's winner after it
     - 200
   * - Winner deleted in flight
     - Results whose window holds a delete of the key's winner before it
     - 200
   * - Between two commit changes
     - Results that equal no whole-version result of their window and match
       only a state inside one command's move chain
     - 1
   * - Misses
     - Results with hit low
     - 5% of results

A result counts once for each kind of change in its window. Two results that
both fall inside one command's move chain are accepted in either order,
because the model does not order the commit changes of one chain.
