# Illescas-ACL

Illescas-ACL is a ternary ACL classification engine for a data-center switch
ASIC. It searches a 512-bit field vector against 8,192 entries of 320 bits
every cycle and returns the action of the first matching rule. Up to three
16-bit range fields per key are encoded in hardware in one of seven modes
(prefix, SRGE, DIRPE at chunk 2 or 4, CGFE at chunk 1, 2 or 4), and the rule
expander turns each rule's ranges into the matching ternary entries. Rules are
inserted and deleted through a command stream while lookups run, and a lookup
never sees half of a rule.

This is not release 1.0. Every feature of the specification is in and no data
corruption or hang is known, but two of the 21 units of the layout miss
setup at the slow corner against port budgets that add up to the period on
every path between units (see the layout results and the known issues).

```
 lookup AXIS                                  command AXIS        completion AXIS
      |                                            |                     ^
      v                                            v                     |
 +----------------+  slot requests,      +---------------------------------+
 | search arbiter |<--commit changes--+  | command interface               |
 +----------------+                   |  +---------------------------------+
      | lookups, slot markers,        |       | commands            ^
      | commit changes                |       v                     |
      v                               |  +------------------+       |
 +----------------+                   |  | rule expander    |       |
 | key builder    |                   |  +------------------+       |
 | range encoders |                   |       | headers, entries    | completions
 +----------------+                   |       v                     |
      | key                           |  +---------------------------------+
      v                               +--| update engine                   |
 +----------------+   +--------------+   | plan stage, write stage, order  |
 | 8 TCAM banks   |<--| write slots  |<--| queue, rule map, links, space,  |
 | 1,024 x 320    |   | two staging  |   | rule table and entry mirror     |
 +----------------+   | sets         |   +---------------------------------+
      | hits          +--------------+
      v                      |
 +----------------+          |
 | match resolver |          |
 +----------------+          | action writes
      | entry                |
      v                      |
 +----------------+          |
 | action fetch   |<---------+
 | 8 x 1,024 x 64 |
 +----------------+
      | result
      v
 +----------------+
 | result queue   |
 +----------------+
      |
      v
 result AXIS

 AXI4-Lite <--> register block: profiles to the key builder and the command
                interface, status and counters from the other units
```

Lookups, write slots and commit changes share one fixed pipeline of 14
cycles. The search arbiter gives a write slot a cycle of its own and lets a
commit change share the cycle of a lookup. A slot's entries wait in one of two
staging sets beside the banks, and its marker travels the pipeline to fire
their TCAM writes at the search stage and their action writes at the action
stage, so every rule change reaches the table in order with the traffic.
Priority inside a region runs across its banks before it runs down them, so
the consecutive positions of a block lie in different banks and one slot
writes up to one entry in each bank of the region. The design description is
`doc/design.rst`.

## Features

- One lookup per cycle, fixed latency of 14 cycles, results in order under
  backpressure.
- Four key profiles, each selecting 20 key words from the field vector, the
  encoded range words or zero, and owning a region of whole banks.
- Range key encoding and rule expansion bit for bit as the reference papers
  define them, with both expansion case tables given in the specification.
- Hitless insert and delete with a per-profile entry budget, placement in
  priority order with move chains, and one atomic commit per rule.
- Priority order interleaved across the banks of a region, so a write slot
  carries up to one entry per bank and a move chain costs few slots.
- AXI4-Stream lookup, result, command and completion ports and an AXI4-Lite
  register port. The C register header is `sw/ila_regs.h`.

The ports, registers, formats and every rule a testbench needs are in
`doc/interface.rst`. The test plan, the stress thresholds and the coverage
figures are in `doc/verification.rst`, and the design review table is
`doc/design_review.rst`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL and the file list `ila.f` |
| `dv/models/` | Testbench models of the TCAM macro and the SRAM macros |
| `dv/model/` | Python transaction-level reference model and case generators |
| `dv/unit/` | Unit testbenches |
| `dv/top/` | Top-level testbench |
| `dv/gls/` | Gate-level testbench and its case generator |
| `dv/cover/` | Cover points of the test plan, bound into the RTL |
| `dv/tests/cases/` | Test inputs written by the project |
| `formal/` | SymbiYosys harnesses |
| `flow/`, `syn/` | Make fragments, lint waivers, mutation flow, synthesis and layout set-up |
| `doc/` | Specification, design description, verification plan and design review |
| `sw/` | C register header |

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `make lint`, `make elab`, `make formal-ci`, `make mutants`,
`make gls-rtl` and `make coverage`, in that order, and fails if any of them
fails. The coverage run is the test run. It builds every unit and top-level
test once with Verilator line and branch coverage, runs them, prints the pass
and fail count of `make test`, and then reports the RTL under `rtl/` alone.
`make test` runs the same tests without coverage. `make formal` (every proof,
including the long ones), `make synth`, `make pnr` and `make gls` run outside
CI.

| Make target | Runs | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall --lint-only` and slang `-Wextra -Werror` on the product, formal and synthesis builds, and Verilator on the top-level testbench | yes |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net | yes |
| `make test` | Every unit and top-level test, each with its pass or fail mark, then the count | through `make coverage` |
| `make test-<name>` | One test, for example `make test-top_churn_s1` | |
| `make coverage` | Every test with coverage, then line, branch and cover-point figures of `rtl/` against 90% | yes |
| `make formal-ci` | The range encoder and FIFO proofs, the ordering proofs except the atomicity task with the bounded ones at smaller depths, and the expansion proofs of every mode at 4-bit fields and of the chunk-4 modes at 8 bits | yes |
| `make formal`, `make formal-<group>-<task>` | Every proof, or one task | no |
| `make mutants` | The deliberate test bugs of `flow/mutants.tsv`, each on a copy of the RTL against its test | yes |
| `make faults-top` | The deliberate test bugs of `dv/top/faults.tsv`, planted by hand, each on a copy of the RTL against its top-level test | no |
| `make gls-rtl` | The gate-level testbench and case on the RTL in Verilator | yes |
| `make synth` | ASAP7 synthesis of `ila_top` (or `SYNTH_DESIGN=<module>`) and timing of the netlist | no |
| `make gls` | The netlist of `make synth` in Icarus | no |
| `make budgets` | The port budgets of every unit from the netlist of `make synth`, written to `syn/port_budgets.tcl` | no |
| `make pnr`, `make pnr-<unit>` | Layout of every unit, or one, in the OpenROAD flow with the corner check | no |

Every Verilator build fails on a warning, the simulations of `make test`,
`make coverage`, `make mutants` and `make gls-rtl` as well as `make lint`. The
RTL waivers are those of the lint, in `flow/lint_waivers.vlt` and in inline
`lint_off` comments, each with its reason. The testbench waivers are in
`dv/sim_waivers.vlt`, where each entry names one testbench file and gives its
reason. The fault builds of `make mutants`, `make faults-top` and
`make faults-range_encoder` also turn off the three rules that a fault can trip
by itself (a comparison made constant, case items made to overlap).

Every target builds into `build/` unless `BUILD=<folder>` is given. `JOBS`,
`TEST_JOBS` and `CI_JOBS` set the parallel jobs and default to the number of
cores (four for `TEST_JOBS`). `make synth`, `make gls` and `make pnr` need
`FLOW_HOME` to point at the OpenROAD flow scripts. `.ci/run` installs make,
g++, python3, coreutils, Verilator, Icarus Verilog, Yosys and ccache from Debian
where the machine lacks them, and fails unless slang, the `read_slang`
frontend of Yosys, SymbiYosys, bitwuzla, `yosys-abc` and `verilator_coverage` are
installed, because those have no Debian package that fits. The tools used are
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus Verilog 13
and OpenROAD.

`.ci/run` was run on a fresh clone of the current testbench and RTL with an
empty HOME, on all eight cores of a machine that was also running two unit
layouts on four threads each. It passed in 2,123 s (35 minutes), with all 96
tests passing and every line, branch and cover point of the RTL covered. The
coverage run, which builds and runs every test, sets the time. Each of the four
`full_sweep` cases took about 4 minutes to generate and 2 to 4 minutes to
simulate on a loaded machine. CI has not been timed on a two-core machine.

| Stage | Time |
|---|---|
| lint | 10 s |
| elab | 92 s |
| `make formal-ci` | 219 s |
| mutants | 342 s |
| `make gls-rtl` | 39 s |
| coverage run | 1,421 s |
| Total | 2,123 s |

`make formal-ci` proves the four bounded ordering tasks a few cycles short of
the depths of `make formal`, and leaves the atomicity task and the 8-bit
expansion tasks of the chunk-1 and chunk-2 modes to `make formal` (test plan,
Formal proofs). Every coverage build links one
copy of the Verilator runtime, compiled before the tests. The mutant copies
build with ccache and one object per generated file, and the update engine's
rows run its test in the overlap-only mode (see the mutant section).

## Measured results

Each figure names the make target that measured it. Figures from a simulation
are cycle counts converted at 450 MHz. The measured churn is the workload that
the specification fixes, on three seeds of 1,000 commands each after the fill.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Lookup rate under churn, table about 75% full | at least 15/16 (0.9375) per cycle | 0.9577, 0.9593, 0.9592 | `make test-top_churn_s1` to `_s3` |
| Lookup latency, key to result | at most 16 cycles | 14 cycles on every result while the result port is ready | every top-level test, `make test-top_churn_s1` to `_s3` |
| Latency once the result port is ready again after a stall | fixed latency | 14 cycles | `make test-top_stall` |
| Mixed two-field rule commands under churn | at least one million a second | 3.455, 4.246 and 4.088 million (130.2, 106.0 and 110.1 cycles per command), no refusal | `make test-top_churn_s1` to `_s3` |
| The same on the update engine's own churn, ten seeds of 4,000 commands | at least one million a second | 3.29 to 4.46 million (136.6 to 101.0 cycles per command), every seed above the target | `make test-update_engine_rate` |
| CGFE count against DIRPE at the same chunk and against SRGE | never above either | never above, on every 8-bit range in all modes and on every churn rule | `make test-rule_expander_w8`, `make test-model`, `make test-top_churn_s1` to `_s3` |
| CGFE at chunk 1 against SRGE | exactly the same strings | the same on every 8-bit range | `make test-rule_expander_w8`, `make test-model` |
| First match under updates | equal to the rule set before or after each committed update, in commit order | every result of every top-level test within the versions its window allows and never before the state of the result before it, where every commit change of a move chain is a state of its own, among them the 17,598 results of `make test-top_stress`, whose keys are aimed mostly at rules being inserted, moved or deleted | every top-level test, `make test-top_stress` |

The priority order is interleaved across a region's banks, so a write slot
carries up to one entry per bank. On the top-level churn the model and the
testbench count the write slots, and the testbench fails when the slots seen
at the lookup port differ from the model's.

| Make target | Cycles per command | Write slots per insert | Entry writes per insert |
|---|---|---|---|
| `make test-top_churn_s1` | 130.2 | 11.74 | 55.78 |
| `make test-top_churn_s2` | 106.0 | 8.09 | 36.56 |
| `make test-top_churn_s3` | 110.1 | 9.10 | 43.34 |

| Seed of `make test-update_engine_rate` | Cycles per command | Write slots per insert | Entry writes per insert |
|---|---|---|---|
| 11 | 136.6 | 12.14 | 56.44 |
| 23 | 101.1 | 9.11 | 42.71 |
| 37 | 101.0 | 8.98 | 43.54 |
| 41 | 114.5 | 10.13 | 47.62 |
| 53 | 124.6 | 10.91 | 49.28 |
| 61 | 126.6 | 11.36 | 53.32 |
| 73 | 112.6 | 9.94 | 46.34 |
| 89 | 135.1 | 12.31 | 57.72 |
| 97 | 130.2 | 11.74 | 55.33 |
| 101 | 106.3 | 9.20 | 42.29 |

Inserts and deletes alternate, so an insert has about twice the cycles per
command. At 16 cycles a slot, the slots take about 94 of the 130.2 cycles per
command of `make test-top_churn_s1` and 65 of 106.0 on `_s2`, so the write
slots set most of the rate. The rest goes to the counting pass of the
rule expander and the planner's walk where they are not hidden behind the
previous insert's slots. Neither was timed on its own per command, so which of
the two sets that remainder is not measured.

Beside the testbench's own latency check, `ila_top` carries assertions that
every accepted lookup reaches the result queue exactly 14 cycles later with
its tag (`a_lookup_latency`, `a_result_tag`), so every top-level test checks
the pipeline depth inside the block as well as at the ports.

Lookups of one profile never hit a rule of another, even when the TCAM banks
that are not searched hold their last hit vector or give random bits
(`make test-top_region_isolation`, `make test-top_region_isolation_random`),
because the match resolver masks every bank outside the lookup's region.

The top-level churn stress (`make test-top_stress`) aims its lookups at the
rules that the commands insert, delete and move, and counts the results that
could tell a fault of the update path. Every count passed its threshold in the
CI run above. The thresholds and the measured counts are in
`doc/verification.rst`.

Fifteen hazard tests (`make test-top_hazard_<name>`) overlap commands in the
ways the update engine could get wrong, such as a delete of a block that a
move chain carries, an insert and a delete of one rule back to back, a full
region refilled by an insert and a delete together and reset across a chain,
with lookups aimed at the rules in flight and every result and completion
checked against the model. Every result must also lie at or after the state
of the result before it, where every commit change of a move chain is a state
of its own. `make test-top_hazard_chain_order` runs 21 chains with several
blocks on one or both sides of the gap in regions of one, two and five banks,
and looks up in turn, in every cycle of each chain, a key of every moved block
whose reported entry that block's commit change alters.
`make test-top_hazard_neighbour_moves` moves blocks up, down and both ways
right after both of their neighbours were deleted back to back, and
`make test-top_hazard_neighbour_inserts` inserts rules beside a rule that the
command just before or just after deletes, both with the same lookups. A
profile register write takes effect within nine
cycles even under back-to-back deletes, and not before the commit changes that
polled `STATUS` reads show allow (`make test-top_profile_wait`,
`make test-top_slot_profile_writes`, `make test-top_write_offset`), because
commit changes wait while it waits.

Fourteen slot tests (`make test-top_slot_<name>`) aim at the interleaved order
and the wide write slots: full slots in regions of one to eight banks, blocks
moved by less and by more than their size, chains whose blocks wrap across a
region's banks, rules at the edges of adjacent three-bank regions, reset at
every cycle from 0 to 33 after an insert's first slot, the largest rule that
the default budget allows into a region with exactly that many free positions,
437 back-to-back slots at the 16-cycle spacing with lookups on every entry
they write, rules across the row wraps and at both ends of all 36 regions,
rules of several entries across a row wrap in every range mode between rules
of their key, carried across the wrap by move chains,
about 3,900 profile writes and region moves between the slots of move chains,
chains under random backpressure with the result port stalled at the lookup
limit, and resets across chains of several hundred slots. The testbench counts the write slots at the lookup port and
compares them with the model in every test.

The checks that the requirements set for the flow itself were measured in the
CI run above:

| Check | Requirement | Measured | Make target |
|---|---|---|---|
| Line and branch coverage of `rtl/` | at least 90%, every exclusion with a reason, every cover point of the test plan hit | 487/487 line points, 644/644 branch points, 352/352 cover points, 14 points excluded by 13 rows of `flow/coverage_exclusions.tsv` | `make coverage` |
| Mutants | 30 one-line faults, each killed or proved equivalent, at most two waived | 43 rows: 42 killed, 1 waived (m050) | `make mutants` |
| CI run time | about half an hour | 2,123 s on eight cores beside two layouts | `.ci/run` (`make ci`) |
| Gate-level test | the synthesized netlist passes one top-level test and leaves reset from X with every control output known | pass | `make synth`, then `make gls` |
| Timing at 450 MHz | no negative setup or hold slack at the slow and fast corners at 2,222 ps | +100.0 ps worst setup slack of the full top at the slow corner before placement, set by the output budgets (+716.8 ps inside the block), and the layout results below, where two of the 21 units miss setup at WC, by 12.7 and 121.2 ps | `make synth`, `make pnr-<unit>` |

The counting method of the coverage and the figures per RTL file are in
`doc/verification.rst`.

Formal results (`formal/README.rst` gives every task with its engine, depth
and time):

| Property | Result | Make target |
|---|---|---|
| Encoded value matches an emitted string exactly when it lies in the range, every range and mode at 8-bit fields | no counterexample to the depth of the longest expansion of each mode, which completes the proof | `make formal-expander` |
| The same at 4-bit fields, every mode | no counterexample to the longest expansion | `make formal-ci` |
| In-order results and the 15-lookup limit on the 16-entry table, one region interleaved over two banks of eight | no counterexample to depth 32, and to depth 28 in CI | `make formal-ordering-order`, `make formal-ci` |
| Every result equal to the lowest live matching position of a reference table, with slots of two entries at the minimum spacing | no counterexample to depth 25, and to depth 24 in CI | `make formal-ordering-reference`, `make formal-ci` |
| A lookup's hit only from its own region, two regions of one bank, the unsearched bank giving any value | no counterexample to depth 29 (27 in CI), and every result equal to the reference to depth 25 (24 in CI) | `make formal-ordering-region`, `make formal-ordering-region_reference`, `make formal-ci` |
| Commit atomicity on the 16-entry table | no counterexample to depth 25 | `make formal-ordering-atomic` (outside CI) |
| Write-slot spacing | proven for every depth | `make formal-ci` |
| Range encoder output of every mode, every input, at 16, 8 and 4 bits | proven | `make formal-ci` |

`make formal` ran every one of its 24 tasks, and every task passed. It took
8,527 s with three jobs at low priority on a shared 8-core machine, 1,965 s of
them held while the CI run above had the machine. By process time the longest
tasks were the 8-bit expansion proofs of CGFE at chunk 1 (2,571 s), SRGE
(2,510 s) and prefix (1,079 s), then the atomicity task (710 s) and the order
task (497 s). The eleven ordering tasks were run again after the last stage of
each slot-marker chain moved into the write slots, and passed. The write
slots have since registered their write ports, and of the ordering tasks only
those of `make formal-ci` have been run on them. The five 8-bit expansion
proofs outside CI were run again after the rule expander's buffer registered
its read selects, and passed (by process time SRGE 3,683 s, CGFE at chunk 1
3,283 s, prefix 1,741 s, CGFE at chunk 2 272 s and DIRPE at chunk 2 82 s,
on a loaded machine).

`make synth` maps the design to ASAP7 hierarchically. Every module above
about 1,000 NAND2 equivalents stays a module of the netlist and ABC maps each
one on its own, and so does every unit of `make pnr`, however small, so that
`make budgets` can find its ports. OpenSTA then times the linked netlist as a
whole before placement at 2,222 ps (450 MHz), with the SDC of `syn/` and ideal
clocks: setup at the slow corner and hold at both corners, on every data pin,
per unit and on the paths between units. The run fails on negative setup slack
and on any figure it cannot compute. Hold is reported but does not fail it,
because no hold buffer exists before placement. The layout of each unit
repairs hold inside the unit and at its ports, so for the glue of `ila_top`
and the top modules of the rule expander and the update engine, which lie in
no unit, this report is the only hold check. ABC is not given the flattened
top, which is too large for it. The TCAM banks are cells of the timing
abstract `syn/ila_tcam_macro.lib`, so every path into their search and write
pins and out of their hit vectors is timed against the macro contract of the
design description. The abstract gives no area.

The synchronized reset is one net of about 50,000 pins, which only placement
buffers. Before placement its driving gate is given the delay of a five-level
buffer tree (250 ps) and a 40 ps slew at both corners (`syn/sta.tcl`), and
`make budgets` uses the same estimate.

| Design | Cells | Area (um2) | RAM macros | TCAM macros | Worst setup slack at WC (ps) | Make target |
|---|---|---|---|---|---|---|
| `ila_top` | 465,753 | 413,171 | 104 | 8 | +100.0 | `make synth` |

Yosys took 30 minutes at 1.9 GB with no layout beside it but with
simulations and proofs running, and OpenSTA about 6 minutes beside two
layouts. The area includes the 104 RAM macros
(3,354 um2 each): 76 for the entry mirror, 16 for the eight action parts and
12 for the rule table and the link tables. The outputs of the block set the
worst setup slack, and they do so by construction: each is budgeted at its
arrival in this netlist plus the 200 ps crossing allowance of `make budgets`,
so it keeps the 100 ps that the setup uncertainty does not take. Inside the
block the worst setup path has +716.8 ps and runs from the completion port's
ready input into the event counters of the register block. The worst path
between two units has +834.0 ps and the worst path into a TCAM pin
+1,686.9 ps.

| Unit in `ila_top` | Worst setup WC (ps) | Worst hold WC (ps) | Worst hold BC (ps) |
|---|---|---|---|
| `u_search_arbiter` | +1,349.8 | +63.4 | +20.7 |
| `u_key_builder` | +1,588.3 | +53.6 | +14.1 |
| `u_match_resolver` | +1,390.2 | +64.3 | +20.7 |
| `u_action_fetch` | +1,659.6 | +27.9 | -21.9 |
| `u_result_queue` | +1,328.0 | +84.0 | +30.9 |
| `u_cmd_if` | +1,342.1 | +46.4 | +20.8 |
| `u_rule_expander` | +981.9 | +53.5 | +13.8 |
| `u_update_engine` | +729.9 | +27.9 | -21.9 |
| `u_reg_block` | +716.8 | +22.9 | +17.0 |
| `u_commit_convert` | +866.1 | +62.3 | +19.3 |
| `u_write_slots` | +1,402.0 | +50.2 | +12.4 |
| `u_write_delay` | +1,916.0 | +53.9 | +14.4 |
| `u_action_delay` | +1,898.0 | +63.2 | +20.2 |
| `u_reset_sync` | +1,983.3 | +54.3 | +14.3 |
| TCAM pins (`g_bank`) | +1,686.9 | +40.7 | -5.3 |
| Paths between units | +834.0 | +40.7 | -5.3 |

A unit's row covers the paths that end in it, and the figures include the
SDC's 100 ps of setup and 20 ps of hold uncertainty. The worst negative hold
figures before placement are RAM inputs of the action fetch and of the link
tables (50 ps hold time) and the write row of a TCAM bank from the write
slots' write-port register. All three lie in units whose layouts repair hold at
those pins or ports. `make gls` passes on this netlist (below).

The mutation run of the deliberate test bugs in `flow/mutants.tsv`
(`make mutants`) kills 42 of its 43 rows, and one (m050 of the write slots)
is waived with its reason in `flow/mutants_waivers.tsv`. Three of the update
engine's rows (m059 to m061) run against the top-level tests
`top_slot_block_move`, `top_slot_wrap` and `top_churn_s1` and are killed
there.

Each row is applied to its own copy of the tree and runs its test there. Each
test also runs once without a fault in the same build configuration, and a row
counts only when that run passes. The top-level tests share one such baseline,
as they share one build. A mutant copy builds with `MUTANT_BUILD=1`, which
gives one object file per generated C++ file and keeps every signal public,
so that a one-line fault changes only a few objects and ccache, when it is
installed, takes the rest from the baseline's build. The cache is kept in the
mutant build folder. The unit models compile at -O0 and the top-level model
at -O1. `--assert` and the other simulation flags of `make test` are kept.
A mutant run can differ from `make test` by some cycles (m036 was caught at
cycle 19,361 in a build without public signals and at 19,339 with them), most
likely because Verilator then draws its random initial values in another
order. This was not traced further.

The rows of the update engine's own test run it with `+overlap_only`, which
ends the test after its first section, the overlap cases (about 48,000 of its
2.5 million cycles). Every engine row is caught there, by a testbench check or
an RTL assertion, by cycle 19,400 at the latest, while `make test` and the
coverage run go through every section.

| Run | Wall time | Processor time | Rows |
|---|---|---|---|
| `make mutants MUTANT_JOBS=2` | 717 s | 1,539 s | 42 killed, m050 waived |

The two-job run was measured on an eight-core machine with a load of about
15 from other jobs. Of its processor time, the builds and runs without a
fault took 835 s, most of it the engine model (240 s at -O0) and the
top-level build with its three tests (200 s). A fault in the update engine
took 34 s on average, half of it in Verilator itself, and a fault in another
unit 8 s. Without ccache every mutant compiles its whole model, and that case
has not been timed.

A further 30 deliberate test bugs in `dv/top/faults.tsv` are aimed at the
top-level tests, in the update engine, the commit path, the write slots, the
register block, the key builder, the result queue, the search arbiter, the
command intake, the FIFO of the queues and the FULL check. A run of
`make faults-top MUTANT_JOBS=2` on all 30 rows, on the current RTL, killed 29
and waived f110, in 968 s beside two layouts (test plan, Planted faults of the
top-level tests).

## Layout and gate-level results

The TCAM macro has no layout view, so `make pnr` lays out one unit at a time
(`make pnr-<unit>`) in the stock OpenROAD flow on ASAP7, every unit from the
one config `syn/config.mk` and the one SDC `syn/constraints.sdc`. A run passes
when every net is routed, the router reports no DRC violation, and neither
setup nor hold slack is negative at the WC and BC corners at 2,222 ps, with
the separate minimum and maximum delays of the SDC on every port.
`syn/pnr_corners.tcl` times the routed unit at each corner on the extracted
parasitics, and `syn/pnr_check.py` fails the run on any violation and on any
figure that is missing, repeated, not a finite number or cannot be parsed.

### Sizes

The block has 465,753 cells in `make synth`, so it is laid out unit by unit,
and units past about 40,000 cells are laid out smaller. `ila_match_resolver`
(109,532 cells in the full top) and the rule map `ila_update_engine_map`
(90,562 cells) are built with `ILA_LAYOUT_TABLE`, which keeps eight banks but
gives each 256 entries instead of 1,024. `ila_write_slots` (74,551 cells) is
built with `ILA_LAYOUT_NARROW_KEY`, which keeps eight banks of 1,024 rows and
the 64-bit action but gives the key four words, so a staged entry holds 202
bits instead of 714. With the narrow key the set bit of the slot marker
selects 138 bits per bank into the write-port registers instead of 650, so
the layout can understate the wire delay of that tree. The rule expander (60,049 cells) is laid out as its three
submodules, `ila_rule_expander_gen`, `_buffer` and `_emit`, and the update
engine as the six modules it instantiates: the plan stage (with the planner),
the order queue, the free counts and the neighbour links whole, the rule map
reduced, and the write stage (the mover and the entry mirror) with
`ILA_LAYOUT_NARROW_KEY`. The write stage has 37,846 cells at full size, under
the 40,000 of the rule, and is narrowed for another reason: its entry mirror
is 76 RAM macros at full size and 20 with the four-word key, because the
number of macros follows the width of the mirror word. Every position, row
and address keeps its full width, so its control paths and the reciprocal
multiply of the mover are laid out at full size, but the mover's data path
(the copy and load registers, the mirror's read multiplexer and its write
data) is 205 bits wide instead of 717. The commit converter and every other
unit are laid out whole. The top modules of the rule expander (12,074 cells)
and of the update engine (its rule table RAM and about 270 cells) and the
gates of `ila_top` between units are in no layout.

### Port budgets

`make budgets` times the netlist of `make synth` with 200 ps added to every
net that crosses between two units, between a unit and the glue of the top or
of a wrapper, into a TCAM bank or to an output of the block. The 200 ps are
the 100 ps of setup uncertainty that each side's run holds back and 100 ps
for the wires and buffers of layout. It writes the latest arrival of each
crossing at its loads to `syn/port_budgets.tcl`, a generated file committed
with its generator `syn/budgets.tcl`, and fails if the allowances leave any
data endpoint of the top short of time. The SDC gives the receiving unit that
time as its input delay and the driving unit the rest of the period as its
output delay, so on a net from one unit straight to another the two budgets
add up to the period. Where glue of the top or of a wrapper lies between
them, the glue's delay and a second allowance lie between the two budgets and
are checked by no layout. A unit that passes a signal from an input to an
output keeps its own synthesized delay plus 100 ps for layout, because its
run holds back the setup uncertainty once. A port that the table leaves out,
and every input of the block, gets 20% of the period as input and 80% as
output delay. A unit built at a reduced size can have narrower buses than the
table: such an input bus takes the latest arrival of all its full-size bits,
and an output bit takes the earliest time of the full-size bits at the same
fraction of its bus.

For hold, an input is taken to change no earlier than 44 ps after the clock
and an output must not change before 44 ps. With the 20 ps of hold
uncertainty, each run keeps its outputs stable until 64 ps after its
reference clock and meets hold with inputs that change from 24 ps on, so two
units meet hold between them if their earliest flops are clocked within 40 ps
of each other. Every input is taken as driven by a BUFx2, every output as
driving 5 fF, and the search key and the search valid 50 fF (the pins of the eight
TCAM banks and about 200 um of wire). The clock keeps 100 ps of setup
uncertainty, for jitter and for the skew between units laid out apart. The
reset crossing has no allowance: before placement the synchronized reset
takes a 250 ps estimate of its buffer tree, and both the synchronizer's output
and every unit's reset input are budgeted at that arrival. The top's own flops,
the two slot-marker chains and the reset synchronizer, are laid out as units
of their own (`ila_write_delay` and `ila_action_delay`, each an `ila_delay`
with the parameters of its instance, and `ila_reset_sync`), so that their hold
is checked as well.

Before CTS the budgets are taken from the ideal clock edge. At every timing
repair after CTS, `syn/pnr_hold.tcl` sets them again against the clock pin of
the unit's earliest-clocked flop (RAM macros are left out, because a
neighbour launches from a flop). A registered input then needs hold buffers
only for the skew of the tree, not for its whole insertion delay. The routed
SDC of each run keeps the reference, so `syn/pnr_corners.tcl` times the ports
the same way. Hold is repaired to 10 ps, because detailed routing moves hold
slack by a few picoseconds against the estimate that the last repair sees.

### Floorplans

Pins go on M4 and M6 at the left and right edges and on M5 and M7 at the top
and bottom, because the lookup and command units have more ports than one
layer pair holds around a die sized for their cells. An input that goes
straight to a flop can still need a hold buffer or two against the skew of
the tree, so the resizer is allowed up to one buffer per cell in every repair
after CTS. A unit with RAM macros places them in rows of facing pairs from its
own floorplan file in `syn/floorplan/`, with a 50 ps hold margin, because
routing moves the flop clocks earlier than the RAM clocks. The link RAMs are
turned so that their read data faces the unit's ports. The write stage places
its 20 mirror macros in two rows of five columns, each column holding the four
macros of one 39-bit slice of the mirror word as two facing pairs 2.4 um
apart, on a die of 269 by 373 um.

The flops of the RAM units sit in the channels between the macros. The flow's
sink clustering pushes leaf buffers out of those channels, so that some
registers are clocked far behind the unit's earliest flop, which their output
budgets do not allow for. The neighbour links and the write stage therefore
build their clock trees without sink clustering. At the placement estimate
after CTS this narrows the spread of the register clocks from 313 to 119 ps in
the links unit (clusters of 10 sinks within 20 um before) and from 290 to
163 ps in the write stage (clusters of 20 within 40 um). The action fetch keeps
the flow's own clustering, with which it meets its budgets. The neighbour
links, the write stage and the string buffer of the rule expander leave out
the flow's port buffers, so that the flops and gates that end at an output
port drive it directly. On the links unit this took the worst output slack at
the CTS estimate from -51.4 to -1.0 ps. The string buffer is also placed at
70% utilization and a density of 0.85, to shorten the routes that gather each
output bit from strings all over the unit. The rule map is placed at 25%
utilization and a density of 0.40, because at the common 40% its multiplexers
leave detailed routing with violations.

### Results

Every figure in the table is from a run of `make pnr-<unit>` with the current
SDC and budget table. A row marked current is a run of the current RTL and
floorplan settings. The eight rows marked earlier are runs from earlier
checkouts whose RTL, floorplan settings and budget entries for that unit are
those of the current checkout (the entries compared one by one). Cells and
area are those after routing, with buffers, tap and tie cells but without
fillers. Run times are on four threads of an 8-core machine that was running
a second layout and at times a third placement.

| Unit | Size | Cells | Cell area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | DRC | Run time | Result | Run |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `ila_key_builder` | whole | 34,648 | 3,813 | +16.6 | +55.3 | +117.3 | +3.4 | 0 | 79 min | pass | current |
| `ila_search_arbiter` | whole | 4,088 | 501 | +17.0 | +58.3 | +114.1 | +0.8 | 0 | 8 min | pass | current |
| `ila_match_resolver` | `ILA_LAYOUT_TABLE` | 39,801 | 5,479 | +25.4 | +12.4 | +120.3 | +5.8 | 0 | 52 min | pass | earlier, same inputs |
| `ila_action_fetch` | whole, 16 RAM macros | 26,972 | 56,114 | +5.5 | +69.5 | +100.3 | +7.8 | 0 | 90 min | pass | earlier, same inputs |
| `ila_result_queue` | whole | 11,604 | 1,622 | +14.0 | +38.3 | +102.6 | +15.9 | 0 | 14 min | pass | earlier, same inputs |
| `ila_cmd_if` | whole | 7,960 | 1,036 | +17.2 | +40.4 | +109.1 | +2.3 | 0 | 15 min | pass | current |
| `ila_reg_block` | whole | 10,558 | 1,194 | +7.9 | +19.4 | +91.0 | +4.4 | 0 | 25 min | pass | current |
| `ila_rule_expander_gen` | submodule | 6,650 | 891 | +22.3 | +33.3 | +116.2 | +4.4 | 0 | 8 min | pass | earlier, same inputs |
| `ila_rule_expander_buffer` | submodule | 24,161 | 3,994 | -12.7 | +32.2 | +218.1 | +21.5 | 0 | 72 min | fail | current |
| `ila_rule_expander_emit` | submodule | 17,974 | 1,956 | +2.7 | +54.1 | +97.7 | +1.4 | 0 | 52 min | pass | current |
| `ila_update_engine_map` | `ILA_LAYOUT_TABLE` | 27,754 | 3,259 | +24.3 | +46.4 | +124.5 | +4.8 | 0 | 93 min | pass | current |
| `ila_update_engine_write_stage` | `ILA_LAYOUT_NARROW_KEY`, 20 RAM macros | 53,462 | 72,121 | -121.2 (global route) | not reached | not reached | not reached | 1,627 when stopped | 90 min to the stop | fail | current |
| `ila_update_engine_plan_stage` | submodule | 9,755 | 1,136 | +13.4 | +19.1 | +75.1 | +2.1 | 0 | 20 min | pass | earlier, same inputs |
| `ila_update_engine_order` | submodule | 5,207 | 709 | +23.1 | +33.2 | +116.8 | +3.9 | 0 | 9 min | pass | current |
| `ila_update_engine_space` | submodule | 5,357 | 620 | +26.3 | +15.4 | +127.7 | +0.8 | 0 | 9 min | pass | current |
| `ila_update_engine_links` | submodule, 8 RAM macros | 11,487 | 27,714 | +14.3 | +72.6 | +121.4 | +5.5 | 0 | 24 min | pass | current |
| `ila_commit_convert` | whole | 5,731 | 645 | +24.0 | +32.4 | +107.1 | +12.8 | 0 | 10 min | pass | earlier, same inputs |
| `ila_write_slots` | `ILA_LAYOUT_NARROW_KEY` | 23,656 | 3,430 | +7.6 | +35.4 | +77.8 | +3.7 | 0 | 71 min | pass | earlier, same inputs |
| `ila_write_delay` | `ila_delay`, 9 bits, 2 stages | 135 | 15 | +35.4 | +19.7 | +136.6 | +11.9 | 0 | 2 min | pass | current |
| `ila_action_delay` | `ila_delay`, 9 bits, 7 stages | 330 | 45 | +41.4 | +25.5 | +128.9 | +1.0 | 0 | 2 min | pass | current |
| `ila_reset_sync` | whole | 85 | 4 | +70.0 | +17.5 | +163.5 | +9.0 | 0 | 2 min | pass | earlier, same inputs |

Two units fail, `ila_rule_expander_buffer` by 12.7 ps and
`ila_update_engine_write_stage` by 121.2 ps at the global-route estimate, whose
detailed routing was stopped, and both are listed in the known issues. Both
miss on paths that end at an output port, where the budgets
leave 100 ps beyond the synthesized delay for what layout adds, including the
lag of the launching flop's clock behind the unit's earliest flop. The
neighbour links meet every check with the clock tree built without sink
clustering and with no port buffers. With the tree alone changed they missed
by 33.7 ps, and with clusters of 10 sinks within 20 um by 83.7 ps.
`ila_action_fetch` meets every check with the flow's own clustering. With
clusters of 10 sinks within 20 um its result flops had been clocked 139 ps
after its earliest flop, and it had missed by 86.6 ps. Its detailed routing
was run a second time after the first was stopped for lack of memory, and the
run time counts the second. `ila_write_slots` meets every check with its write
ports registered, and the plan stage meets its budgets with the planner
reading the registered link word as it arrives. No hold check fails, and every
run routes with no DRC violation.

`make gls` simulates the netlist of `make synth` in Icarus with the ASAP7 cell
models, the TCAM model and a model of `fakeram7_2048x39`. The testbench
`dv/gls/ila_gls_tb.sv` starts from X, since the netlist has no initial values
and the RAM model starts with X contents. It asserts reset before the first
clock edge and checks that every ready and valid output is low in reset and
known in every cycle after it. It then plays a case that `dv/gls/gls_case.py`
writes from the reference model. Inserts, deletes and lookups first run in
separate windows. The result port is then held not ready for runs of 1 to 30
cycles, so 15 lookups become outstanding. Next, eight inserts and deletes run
while lookups on the rules they change are in flight. Last, reset is asserted
with lookups and an insert in flight, and the block is set up again. Every
register response, completion and result is compared with the model. A lookup
in flight during a command may return any result that the model allows
between the last completion offered and the last header taken at its
acceptance, and results must follow the command order. The testbench also
checks the result timing of the specification, that `lookup_tready_o` is low
at 15 outstanding lookups and otherwise only for write slots at least 16
cycles apart, and that a held result or completion does not change. The TCAM
model starts with random contents. The netlist run takes about 15 minutes, so
it is kept outside CI. `make gls-rtl` runs the same testbench and case on the
RTL in Verilator in under a minute, and CI runs it. Icarus does not evaluate
the concurrent assertions of the TCAM model, only its known-value checks.

| Design | Case | Result | Run time | Make target |
|---|---|---|---|---|
| `ila_top` netlist of `make synth`, 465,753 cells, 104 RAM macros and 8 TCAM models | 666 lookups (653 results checked, 286 with more than one allowed answer), 25 commands, 61 register accesses, 1 reset, 2,126 cycles | pass, every control output known from reset on | 2 min to compile, 24 min to run beside two layouts and the CI run | `make synth`, then `make gls` |
| `ila_top` RTL in Verilator | the same case | pass | 50 s with the build | `make gls-rtl` |

## Known issues

Each line gives the issue and its reason.

- Two of the 21 units of `make pnr` miss setup at WC
  (`ila_rule_expander_buffer` and `ila_update_engine_write_stage`, layout
  results), so `make pnr` fails and this is not release 1.0.
- `ila_update_engine_write_stage` misses setup at WC by 121.2 ps at the
  global-route estimate (`make pnr-ila_update_engine_write_stage`), with its
  clock tree built without sink clustering and with no port buffers. Its
  detailed routing was stopped for time after about 40 minutes, with 1,627
  violations left. The worst paths run from
  the state register through the multiplexer that picks the mover's or the
  stage's own bank and row into `load_o`, and from the mover's rule address
  into `link_rule_o`. The state flop drives that multiplexer for every bank
  and row bit along the top edge of a die 269 um wide, and at the placement
  estimate the register clocks still spread over 163 ps. With clusters of
  20 sinks within 40 um and port buffers, global routing and its repair had
  left -173.4 ps, and that run was stopped in detailed routing. The only
  completed layout of the earlier RTL, without the load register and with the
  previous budget table, missed by 71.1 ps on `load_o`.
- `ila_rule_expander_buffer` misses setup at WC by 12.7 ps
  (`make pnr-ila_rule_expander_buffer`), placed at 70% utilization and a
  density of 0.85 with no port buffers. A run of `make pnr` with the common
  40% and 0.55 and with port buffers missed by 59.3 ps, and the run at 55%
  and 0.70 by 22.1 ps. The worst paths start at the registered bank and
  string selects and run through the 30-way AND-OR of each field string and
  the bank select into `read_string_o`. In the run at 55% their flops were
  clocked within 2 ps of the unit's earliest flop, and what layout adds lies in the wires of the OR trees, whose strings
  the placement spreads over the unit. Select flops without reset, which map
  to a stronger cell than the single-strength flop with asynchronous reset,
  gained 27 ps at the CTS estimate, but in the unit's own synthesis they made
  the port 48 ps earlier, and its budget moves with the synthesized arrival,
  so they were not kept.
- The crossing allowance of `make budgets` is a fixed 200 ps, of which
  100 ps is left for what layout adds to a unit's side of a path. That is
  too little where a unit has logic or a wide fan-out between a port, a flop
  or a RAM and an output port, and where the flop that drives an output is
  clocked late in the unit's own tree, as the failing layouts show. In the
  units with RAM macros the flow's sink clustering pushes leaf buffers out of
  the channels between the macros. At the placement estimate after CTS the
  register clocks of `ila_action_fetch` spread over about 380 ps with clusters
  of 10 sinks within 20 um, and those of `ila_update_engine_write_stage` over
  290 ps with clusters of 20 within 40 um and over 163 ps without clustering,
  while the budgets refer every port to the unit's earliest-clocked flop.
  Registering an output gains only what layout added to the logic that the
  register takes off the path, because the output's budget moves earlier by
  the synthesized delay of that logic. The budgets of `load_o`, `next_o`,
  `prev_o` and the write ports of the write slots moved by 204 to 251 ps. In
  the write slots that was enough, because most of what layout added lay in
  the wide select tree, and in the links unit once its tree was built without
  clustering and its ports without buffers. In the write stage it was not. A
  larger allowance does not fit the period. With the
  allowance set to 300 ps by hand in `syn/budgets.tcl` (outside any make
  target, on an earlier netlist), 121 endpoints of the update engine's free
  counts fell up to 336.8 ps short, on paths that run combinationally through
  the register block, the search arbiter and the write stage into the free
  counts, and holding every crossing back to at least 20% of the period left
  23 of them up to 50.5 ps short.
- The slack of the full top and the reset budgets of `make budgets` rest on
  an estimate of the reset buffer tree (250 ps, 40 ps slew), because the
  reset net is buffered only in placement. Paths from the reset into logic
  (the ready outputs and the counters) are checked for real only in the unit
  layouts, against that estimate.
- The specification, design description, test plan and review table were
  read against the RTL, `ila_rule_expander_gen` in full, and no disagreement
  with the RTL was found. The test plan's rows for the unit testbenches were
  checked against each testbench's named checks and constants only, not line
  by line, its formal section was not read against the harnesses, and its
  recorded figures (the stress counts, the cycles of the planted faults, the
  coverage table and the proof times) were not reproduced.
- The write slots select each bank's staged entry into its write-port
  registers with the set bit of the arriving slot marker, 5,792 selects at
  full size. Synthesis times them with ideal wires, and the layout with the
  narrow key drives 1,696 of them (138 per bank for the TCAM and 74 for the
  action RAM), so the wire delay of the full tree, which starts at an input
  port, is not measured. The registers add 5,776 flops and make the unit
  74,551 cells in `make synth`, against 50,682 with the output multiplexers.
- CTS cannot be told to clock the RAM macros early, so the RAM units rely on
  the hold margin. The delay-buffer derate option of the installed
  `clock_tree_synthesis` is never applied.
- The top modules of the rule expander (12,074 cells) and of the update
  engine (about 270 cells and the rule table RAM) are in no layout, because
  each is laid out as its submodules, and neither are the gates of `ila_top`
  between units (the bank enables of the search valid). `make synth` times
  them for setup, and `make budgets` counts their delay and a crossing
  allowance on each side, but their hold is only reported before placement,
  with ideal clocks, and fails no run. The rule table's address and data
  inputs have the RAM's 50 ps hold time, which the same pins of the link
  tables miss by 22.0 ps before placement, and no layout repairs them in the
  rule table.
- The gate-level check is one case on one seed, simulated without delays.
  Register accesses never share a window with lookups or commands, the
  AXI4-Lite ready inputs are held high, and the completion port is held not
  ready only once. Of the lookups in flight during a command only two see the
  new answer before the completion is offered, and none is taken while a move
  chain is partly committed. Results between two commits of one command, and
  acceptance in the first cycle after a reset, are checked at the RTL only.
- The full top cannot be laid out as it stands, because the TCAM macro has no
  layout view. Paths between units are signed off by the two units' layouts
  against the budgets of `make budgets`, which leave 100 ps per crossing for
  the wires and buffers between them and assume that the earliest flops of
  two units are clocked within 100 ps of each other for setup and within
  40 ps for hold. Neither is measured. The reset crossing has no allowance
  of its own, only the 250 ps estimate of its buffer tree. The budgets of the block's own ports (20%
  of the period for inputs, and each output's synthesized arrival plus
  200 ps) are the block's, not ones given by an integrator, and several ready
  outputs (`lookup_tready_o`, `cmd_tready_o`, the AXI4-Lite ready outputs)
  depend combinationally on inputs and on other units.
- The TCAM timing abstract gives the macro no area, so the area of the full
  top leaves out the eight TCAM banks.
- Known-value (X) checks run in no CI flow. Verilator simulates two states,
  so those checks are compiled out of Verilator builds, and they take effect
  only in a four-state simulator (the gate-level run in Icarus).
- The proofs are bounded and at reduced size, and `make formal-ci` runs some
  of them short of the depths of `make formal` (test plan, Formal proofs and
  Unchecked requirements). The expansion proof holds the emission port always
  ready and accepts every header. Several fields, backpressure and refusals
  are covered by simulation only, and so are regions of three to eight banks
  (`make test-match_resolver`, `make test-top_slot_full` and the other
  `slot_` tests).
- The ordering proof ties the search arbiter's commit hold low, because its
  profiles are fixed, so the hold of commit changes behind a waiting profile
  write is checked in simulation only (`make test-search_arbiter`,
  `make test-reg_block`, `make test-top_profile_wait`).
- Back-to-back profile writes can slow commit changes to two cycles in
  eleven. The specification bounds only the nine-cycle wait of each write,
  not the rate of commit changes, so no test measures it.
- `make test-top_intake_beats` checks that the beats after a header that
  makes four commands in progress are taken as offered, but only where the
  command before it is known to be committed. The pause and completion
  limits of the specification are checked in every top-level case on headers
  and completions, not on the beats after a header, and the profile-write term
  of the completion limit is checked only as if every commit change of a
  command waited whenever a profile write was waiting.
- `make faults-range_encoder`, which applies ten deliberate test bugs to
  copies of the range encoder and expects each to fire its own check in
  simulation and in the encoder proof, runs outside CI (about 10 minutes).
- `make faults-top` runs outside CI. Each of its 30 planted faults runs
  against one top-level test on one seed, and row f110 is waived (test plan,
  Planted faults of the top-level tests).
- The top-level checker holds results to the order of the commit changes
  inside each move chain, but it ties no state to the cycles of the write
  slots, so a block's commit change made late in its chain, still in order,
  passes. A chain's order shows only through the keys whose winners it moves,
  the churn stress aims keys at up to three rules of each chain, and a move
  that leaves a key's first matching entry in place shows nothing. In a run
  by hand on a copy of the model with the chain order reversed, outside any
  make target, 33 of the 59 top-level tests passed, among them
  `top_slot_block_move` and `top_hazard_move_every_cycle`, and
  `top_stress` passes with the planted fault `f210`, which
  `top_hazard_chain_order` catches. The specification allows two commit
  changes of one chain to be a few cycles apart, and whether a result of
  every block's state is seen depends on the spacing of this RTL's commits,
  which the testbench does not report per block. The gate-level case has no
  lookup inside a partly committed chain, so its order check is never
  exercised there.
- Planted fault `f210` is three statements on one line of the mover, not a
  one-line edit like the other rows, because the order of a chain is spread
  over the mover's state transitions and register loads. It acts only on an
  insert that moves blocks on both sides of the gap.
- The entry mirror stores each entry's rule, which only an assertion of the
  mover reads. At full size those 13 bits fit in the 19th column of 39-bit
  macros that the 704 bits of pattern and action need anyway, so they cost no
  macro.
- Verilator 5.052 never counts a `case` item or an `if` arm that ends in a
  function `return`, so ten such points of `ila_rule_expander_gen` and
  `ila_update_engine_space` are excluded from coverage with that reason
  (`flow/coverage_exclusions.tsv`).
- The rule expander counts fields one after another (up to 285 cycles per
  command, design description, Command latency), which is hidden only behind
  a previous command of about ten write slots or more.
- The first rows of the mutant table were committed after their runs. Every
  later row was committed before its run.
- Mutants m041 to m043 are caught only by assertions on internal registers
  of the planner. The text of m042 and m043 stands more than once in the
  planner, and each row applies to the line it names. Both set registers
  that the planner overwrites before it reads them, so no check at the ports
  could tell them from the RTL, and m041 differs at the ports only when a
  plan starts in the first cycle after reset, which the engine never does.
  An equivalence proof of m042 and m043 was started with SymbiYosys and
  stopped without a result.
- Starting the expander's emission one cycle later is caught by no test. It
  is not a functional fault and shows only in the printed latency figure of
  `make test-rule_expander`.
- Some requirements are checked only in part: the wrap of the 32-bit
  counters, because no test reaches 2^32 events, the rule expander's rate of
  one entry per cycle, which is not measured on its own, and register timing
  that depends on commit changes the ports do not show, which only
  `make test-reg_block` checks. The list is under Unchecked requirements in
  `doc/verification.rst`.
- The guard that keeps a staging set from taking loads before its action
  writes have fired is exercised only by `make test-write_slots` at a slot
  spacing of four cycles and with random marker delays. At the product spacing
  of 16 cycles a set is always free again before it is needed, so no
  top-level or engine test reaches it.
- The mover reads the entry mirror up to four copies ahead and relies on every
  mirror part holding its last read word until that part is read again, as
  `ila_sram_sp` does in both its flop and its macro build. A wrapper that did
  not hold its output would break the moves.
- The planner reads the registered link word in the cycle it arrives, so a
  path runs from the link unit's read registers through the planner's next
  request and the plan stage's address multiplexer back to the link and rule
  tables. It crosses two units, and `make synth` and the layouts of the link
  unit and the plan stage time its parts against the budgets.
- No planted fault acts on the write stage's load register itself. Rows f219
  and f220 repeat the edits of f104 and f101 against the neighbour cases, and
  the assertion `a_load_word` was seen to fire on two faults planted by hand
  in the unit test, outside any make target.
- The update engine's entry ready depends combinationally on the staging
  unit's load ready, which lets the rule's own entries load one per cycle.
  The path crosses two units, so it is timed only by `make synth`.
- The top-level testbench checks the write slots seen at the lookup port
  against the model's count for each stretch between drain points, not per
  command. A stretch with cycles at the limit of 15 outstanding lookups is
  checked only against bounds, and one cut by a reset only for too many
  slots. Whether a staging set was loaded when `make test-top_slot_reset`
  resets the block cannot be seen from the ports.
- The row-wrap pairs of `make test-top_slot_geometry` are rules of one entry.
  First match inside one rule of several entries across a row wrap is aimed
  at by `make test-top_slot_wrap_rules`, in every range mode, on one fixed
  seed and in regions of two or three sizes per mode. Its move chains carry
  a rule by at most one row, and its counts of first matches take only the
  lookups made after the commands have drained, although the lookups in
  flight are checked as well. In prefix and DIRPE a key matches one entry
  of a rule at most, so a match on both sides of a wrap inside one rule is
  reached only in the reflected modes (SRGE and CGFE). No planted fault has
  been run against this test. In `make test-top_slot_backpressure` random
  backpressure applies only in the windows without a result-port stall.
- Mutant m050 of the write slots survives and is waived with its reason in
  `flow/mutants_waivers.tsv`: it only acts on a slot request with no entry
  loaded, which the update engine never makes.
- A free count or FULL flag registered once more cannot be seen at the
  ports. The count of a region is read only after it has settled for four
  cycles, and the flag is right one cycle before the first read (test plan,
  Planted faults of the top-level tests). A settle time of two cycles instead
  of four (row f217) is caught in `make test-top_full_settle` only by the RTL
  assertion `a_full_of_count` of the free counts. With the error limit
  raised so that the run went on past it (by hand, outside any make target),
  the testbench passed. The four `full_sweep` cases, which offer the deciding
  header at every gap of up to 200 cycles after each kind of count change,
  pass with f217 held past the assertion as well, with a port trace equal to
  that of the unchanged RTL. The specification fixes neither the cycle in
  which a count changes nor the one in which it is read, so no port check can
  require the decision at a given offset (test plan, FULL decisions at every
  offset). Accepting an insert one entry too big (row f218) is caught by the
  same assertion and, past it, by the testbench's completion check.
- In rows f211 to f216 of `make faults-top`, faults of `ila_fifo`, an
  assertion of `ila_fifo` stops five of the six runs before the testbench
  fails. With the error limit raised by hand, the testbench failed on its own
  checks in four of them. Row f215 (`full_o` one entry early) passed every
  port check of `pace_completions`, which failed only on its reach. Of
  `stall`, `overlap_cplfull` and `intake_beats`, run by hand on it, only
  `intake_beats` failed a port check. Row f216 (read pointer
  out of reset) is caught from the random power-up state, and from a state
  of zeros only after the first reset of `pace_reset`.
- The mutant stage relies on ccache, which `.ci/run` installs. Without it
  every mutant compiles its whole model, and that case has not been timed.
