TOP_CASES := ranges fields status profile back2back delete_chain r5_write reset stall write_offset \
	churn_s1 churn_s2 churn_s3 stress disabled_region region_isolation region_isolation_random
TOP_TESTS := $(addprefix top_,$(TOP_CASES))
TESTS += $(TOP_TESTS)

TOP_DIR = $(BUILD)/top
TOP_SIM = $(TOP_DIR)/obj/ila_top_tb
TOP_GEN := dv/model/ila_cases.py
TOP_SOURCES := $(filter-out +%,$(shell cat $(RTL_F) $(MODEL_F))) dv/top/ila_case_pkg.sv dv/top/ila_top_tb.sv

# testbench seeds for gaps and backpressure, one per test
TOP_SEED_ranges := 11
TOP_SEED_fields := 12
TOP_SEED_status := 13
TOP_SEED_profile := 14
TOP_SEED_back2back := 15
TOP_SEED_delete_chain := 16
TOP_SEED_r5_write := 17
TOP_SEED_reset := 18
TOP_SEED_stall := 19
TOP_SEED_write_offset := 20
TOP_SEED_churn_s1 := 21
TOP_SEED_churn_s2 := 23
TOP_SEED_churn_s3 := 24
TOP_SEED_stress := 25
TOP_SEED_disabled_region := 22
TOP_SEED_region_isolation := 28
TOP_SEED_region_isolation_random := 29

# overlapped commands, a held completion port and reset under load, with lookups every cycle
OVERLAP_CASES := overlap_o1 overlap_o2 overlap_o3 overlap_cplfull overlap_reset
TOP_CASES += $(OVERLAP_CASES)
TOP_TESTS += $(addprefix top_,$(OVERLAP_CASES))
TESTS += $(addprefix top_,$(OVERLAP_CASES))
TOP_SEED_overlap_o1 := 23
TOP_SEED_overlap_o2 := 24
TOP_SEED_overlap_o3 := 25
TOP_SEED_overlap_cplfull := 26
TOP_SEED_overlap_reset := 27
TOP_ARGS_overlap_o1 := +always_ready
TOP_ARGS_overlap_o2 := +always_ready
TOP_ARGS_overlap_o3 := +always_ready
TOP_ARGS_overlap_cplfull := +always_ready
TOP_ARGS_overlap_reset := +always_ready

# edges of the fields and of the ports, first match across banks and profiles, ignored command
# fields, the register map, result-port stalls at the lookup limit under move chains, and the beats
# of a fourth command in progress
PLAN_CASES := edges priority header registers stall_update intake_beats
TOP_CASES += $(PLAN_CASES)
TOP_TESTS += $(addprefix top_,$(PLAN_CASES))
TESTS += $(addprefix top_,$(PLAN_CASES))
$(foreach case,$(PLAN_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_top_cases.py))
TOP_SEED_edges := 31
TOP_SEED_priority := 32
TOP_SEED_header := 33
TOP_SEED_registers := 34
TOP_SEED_stall_update := 35
TOP_SEED_intake_beats := 36
# the register read that shows the third insert committed must be taken before the fourth header
TOP_ARGS_intake_beats := +always_ready

# measuring tests run with every ready held high
TOP_ARGS_stall := +always_ready
TOP_ARGS_churn_s1 := +always_ready
TOP_ARGS_churn_s2 := +always_ready
TOP_ARGS_churn_s3 := +always_ready
TOP_ARGS_stress := +stress

# banks that are not searched hold their last hit vector or give random bits
TOP_ARGS_region_isolation := +always_ready +tcam_idle=hold
TOP_ARGS_region_isolation_random := +tcam_idle=random

# STATUS read whenever the read channel is free, to hold each profile write to the commit changes it shows
TOP_ARGS_write_offset := +status_poll
TOP_ARGS_profile_wait := +status_poll

# exact region fills, profiles interleaved, a full region churned, reset inside a packet or a move
# chain, a random four-profile soak, and profile writes under back-to-back deletes of another profile
REVIEW_CASES := exact_fill interleave full_churn reset_packet profile_soak profile_wait
TOP_CASES += $(REVIEW_CASES)
TOP_TESTS += $(addprefix top_,$(REVIEW_CASES))
TESTS += $(addprefix top_,$(REVIEW_CASES))
TOP_SEED_exact_fill := 41
TOP_SEED_interleave := 42
TOP_SEED_full_churn := 43
TOP_SEED_reset_packet := 44
TOP_SEED_profile_soak := 45
TOP_SEED_profile_wait := 46

# command overlap hazards: a chain's blocks deleted, one rule number churned, both sides of a gap, a full
# region, four profiles under held ports, one block looked up in every cycle of its moves, rules that wait
# for their counting pass, bursts of deletes, reset swept over a chain, and a random soak on three seeds,
# with the lookups aimed at the rules that the commands change
HAZARD_CASES := hazard_chain_delete hazard_same_rule hazard_gap_sides hazard_full_pair hazard_profiles \
	hazard_move_every_cycle hazard_expander hazard_delete_burst hazard_reset_sweep hazard_soak_s1 hazard_soak_s2 \
	hazard_soak_s3
TOP_CASES += $(HAZARD_CASES)
TOP_TESTS += $(addprefix top_,$(HAZARD_CASES))
TESTS += $(addprefix top_,$(HAZARD_CASES))
$(foreach case,$(HAZARD_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_top_cases.py))
TOP_SEED_hazard_chain_delete := 51
TOP_SEED_hazard_same_rule := 52
TOP_SEED_hazard_gap_sides := 53
TOP_SEED_hazard_full_pair := 54
TOP_SEED_hazard_profiles := 55
TOP_SEED_hazard_move_every_cycle := 56
TOP_SEED_hazard_reset_sweep := 57
TOP_SEED_hazard_soak_s1 := 58
TOP_SEED_hazard_soak_s2 := 59
TOP_SEED_hazard_soak_s3 := 60
TOP_SEED_hazard_expander := 61
TOP_SEED_hazard_delete_burst := 62

# in most of these runs the lookups aimed at the commands in flight go on while a command hangs, so the
# transfer watchdog cannot fire, and every run here has a cycle limit of about three times its length
TOP_ARGS_hazard_chain_delete := +always_ready +cycle_limit=400000
TOP_ARGS_hazard_same_rule := +always_ready +cycle_limit=300000
TOP_ARGS_hazard_gap_sides := +always_ready +cycle_limit=200000
TOP_ARGS_hazard_full_pair := +always_ready +cycle_limit=250000
TOP_ARGS_hazard_profiles := +always_ready +cycle_limit=1000000
TOP_ARGS_hazard_move_every_cycle := +always_ready +cycle_limit=200000
TOP_ARGS_hazard_expander := +always_ready +cycle_limit=200000
TOP_ARGS_hazard_delete_burst := +always_ready +cycle_limit=300000
TOP_ARGS_hazard_reset_sweep := +always_ready +cycle_limit=1500000
TOP_ARGS_hazard_soak_s1 := +always_ready +cycle_limit=1200000
TOP_ARGS_hazard_soak_s2 := +cycle_limit=1000000
TOP_ARGS_hazard_soak_s3 := +always_ready +cycle_limit=2400000

# write slots of one entry per bank: a full slot in every region size, a block moved by less and more than its
# size, chains that wrap across rows, rules at the edges of adjacent regions, reset between a slot's staging and
# its firing, the whole budget into the last free entries, and back-to-back slots under lookups on every entry
SLOT_CASES := slot_full slot_block_move slot_wrap slot_edges slot_regions slot_reset slot_largest slot_spacing
TOP_CASES += $(SLOT_CASES)
TOP_TESTS += $(addprefix top_,$(SLOT_CASES))
TESTS += $(addprefix top_,$(SLOT_CASES))
$(foreach case,$(SLOT_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_top_cases.py))
TOP_SEED_slot_full := 71
TOP_SEED_slot_block_move := 72
TOP_SEED_slot_wrap := 73
TOP_SEED_slot_edges := 74
TOP_SEED_slot_regions := 75
TOP_SEED_slot_reset := 76
TOP_SEED_slot_largest := 77
TOP_SEED_slot_spacing := 78
# each run has a cycle limit of about three times its length
TOP_ARGS_slot_full := +always_ready +cycle_limit=30000
TOP_ARGS_slot_block_move := +always_ready +cycle_limit=300000
TOP_ARGS_slot_wrap := +always_ready +cycle_limit=90000
TOP_ARGS_slot_edges := +always_ready +cycle_limit=45000
TOP_ARGS_slot_regions := +always_ready +cycle_limit=110000
TOP_ARGS_slot_reset := +always_ready +cycle_limit=450000
TOP_ARGS_slot_largest := +always_ready +cycle_limit=600000
# the four rules of 900, 870, 841 and 900 entries take 113, 109, 106 and 113 slots in eight banks, so 437 slots
# follow the one before by exactly 16 cycles when the engine keeps up
TOP_ARGS_slot_spacing := +always_ready +spaced_min=437 +cycle_limit=55000

# region geometry, profile writes, backpressure and resets across move chains
SLOT_MORE_CASES := slot_geometry slot_profile_writes slot_backpressure slot_reset_chain slot_partial_moves
TOP_CASES += $(SLOT_MORE_CASES)
TOP_TESTS += $(addprefix top_,$(SLOT_MORE_CASES))
TESTS += $(addprefix top_,$(SLOT_MORE_CASES))
$(foreach case,$(SLOT_MORE_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_slot_cases.py))
TOP_SEED_slot_geometry := 81
TOP_SEED_slot_profile_writes := 82
TOP_SEED_slot_backpressure := 83
TOP_SEED_slot_reset_chain := 84
TOP_SEED_slot_partial_moves := 85
TOP_ARGS_slot_geometry := +always_ready +cycle_limit=3000000
TOP_ARGS_slot_profile_writes := +always_ready +cycle_limit=400000 +status_poll
# random gaps and ready outside the stalls
TOP_ARGS_slot_backpressure := +cycle_limit=600000
TOP_ARGS_slot_reset_chain := +always_ready +cycle_limit=1000000
TOP_ARGS_slot_partial_moves := +always_ready +cycle_limit=750000

# rules of several entries across row wraps in every range mode, between rules of their key above and below,
# moved across the wraps by chains under lookups in every cycle
WRAP_CASES := slot_wrap_rules
TOP_CASES += $(WRAP_CASES)
TOP_TESTS += $(addprefix top_,$(WRAP_CASES))
TESTS += $(addprefix top_,$(WRAP_CASES))
$(foreach case,$(WRAP_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_wrap_cases.py))
TOP_SEED_slot_wrap_rules := 86
TOP_ARGS_slot_wrap_rules := +always_ready +cycle_limit=100000

# move chains on both sides of the gap and on one side in regions of one, two and five banks, with one key
# of every moved block and of the new rule taken in turn in every cycle
CHAIN_CASES := hazard_chain_order
TOP_CASES += $(CHAIN_CASES)
TOP_TESTS += $(addprefix top_,$(CHAIN_CASES))
TESTS += $(addprefix top_,$(CHAIN_CASES))
$(foreach case,$(CHAIN_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_chain_cases.py))
TOP_SEED_hazard_chain_order := 91
TOP_ARGS_hazard_chain_order := +always_ready +cycle_limit=450000

# blocks moved up, down and both ways right after both of their neighbours were deleted back to back, and inserts
# beside a rule that the command just before or after them deletes, in the regions of hazard_chain_order, with
# one key of every moved, deleted and new rule taken in turn in every cycle
NEIGHBOUR_CASES := hazard_neighbour_moves hazard_neighbour_inserts
TOP_CASES += $(NEIGHBOUR_CASES)
TOP_TESTS += $(addprefix top_,$(NEIGHBOUR_CASES))
TESTS += $(addprefix top_,$(NEIGHBOUR_CASES))
$(foreach case,$(NEIGHBOUR_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_chain_cases.py))
TOP_SEED_hazard_neighbour_moves := 95
TOP_SEED_hazard_neighbour_inserts := 96
# each run has a cycle limit of about three times its length
TOP_ARGS_hazard_neighbour_moves := +always_ready +cycle_limit=450000
TOP_ARGS_hazard_neighbour_inserts := +always_ready +cycle_limit=470000

# result and completion ports under one-cycle ready pulses and toggling, with lookups in every cycle or spaced,
# refusals by status back to back with deletes, and reset with both ports holding entries
PACE_CASES := pace_results pace_completions pace_reset
TOP_CASES += $(PACE_CASES)
TOP_TESTS += $(addprefix top_,$(PACE_CASES))
TESTS += $(addprefix top_,$(PACE_CASES))
$(foreach case,$(PACE_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_pace_cases.py))
TOP_SEED_pace_results := 101
TOP_SEED_pace_completions := 102
TOP_SEED_pace_reset := 103
# each run fails unless it reaches the port cycles that its case is written for
TOP_ARGS_pace_results := +always_ready +result_bins +cycle_limit=300000
TOP_ARGS_pace_completions := +always_ready +cpl_bins +cycle_limit=300000
TOP_ARGS_pace_reset := +always_ready +reset_bins +cycle_limit=300000
# FULL decided right after a free count changes, in the region of the insert or in another one, with the
# headers back to back or spaced by idle records, and lookups on the rules of the commands in every cycle.
# full_settle fails unless every change and edge is met by a header with no idle cycle before it.
FULL_CASES := full_edge full_edge_gaps full_settle
TOP_CASES += $(FULL_CASES)
TOP_TESTS += $(addprefix top_,$(FULL_CASES))
TESTS += $(addprefix top_,$(FULL_CASES))
$(foreach case,$(FULL_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_full_cases.py))
TOP_SEED_full_edge := 92
TOP_SEED_full_edge_gaps := 93
TOP_ARGS_full_edge := +always_ready +cycle_limit=420000
TOP_ARGS_full_edge_gaps := +always_ready +cycle_limit=420000
TOP_SEED_full_settle := 94
TOP_ARGS_full_settle := +always_ready +settle_bins +cycle_limit=700000

# the aimed insert offered at every gap after the last beat of the change, up to past the change's completion,
# for six kinds of change, with the completion port held, the result port stalled, both or neither. Each run
# fails unless every change and edge has its header taken at every gap.
SWEEP_CASES := full_sweep full_sweep_held full_sweep_stall full_sweep_held_stall
TOP_CASES += $(SWEEP_CASES)
TOP_TESTS += $(addprefix top_,$(SWEEP_CASES))
TESTS += $(addprefix top_,$(SWEEP_CASES))
$(foreach case,$(SWEEP_CASES),$(eval TOP_GEN_$(case) := dv/top/ila_full_cases.py))
TOP_SEED_full_sweep := 95
TOP_SEED_full_sweep_held := 96
TOP_SEED_full_sweep_stall := 97
TOP_SEED_full_sweep_held_stall := 98
# each run has a cycle limit of about three times its length
TOP_ARGS_full_sweep := +always_ready +settle_sweep +cycle_limit=5500000
TOP_ARGS_full_sweep_held := +always_ready +settle_sweep +cycle_limit=6300000
TOP_ARGS_full_sweep_stall := +always_ready +settle_sweep +cycle_limit=6200000
TOP_ARGS_full_sweep_held_stall := +always_ready +settle_sweep +cycle_limit=6500000

$(TOP_SIM): $(TOP_SOURCES)
	@mkdir -p $(TOP_DIR)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ps/1ps -f $(RTL_F) -f $(MODEL_F) \
		dv/top/ila_case_pkg.sv dv/top/ila_top_tb.sv --top-module ila_top_tb --Mdir $(TOP_DIR)/obj -o ila_top_tb

.PHONY: $(addprefix test-,$(TOP_TESTS))
$(addprefix test-,$(TOP_TESTS)): test-top_%: $(TOP_SIM)
	@mkdir -p $(TOP_DIR)
	$(PYTHON) $(or $(TOP_GEN_$*),$(TOP_GEN)) $* -o $(TOP_DIR)/top_$*.case > $(TOP_DIR)/top_$*.rules
	@$(TOP_SIM) +case=$(TOP_DIR)/top_$*.case +name=top_$* +seed=$(TOP_SEED_$*) $(TOP_ARGS_$*) \
		+verilator+seed+$(TOP_SEED_$*) +verilator+rand+reset+2 > $(TOP_DIR)/top_$*.log 2>&1; \
		status=$$?; grep -h '^\(rules where\|churn inserts\|first matches\)' $(TOP_DIR)/top_$*.case.counts; grep '^\(measure\|stress\)' $(TOP_DIR)/top_$*.log; \
		if [ $$status -ne 0 ] || ! grep -qx 'PASS top_$*' $(TOP_DIR)/top_$*.log; then \
			tail -n 20 $(TOP_DIR)/top_$*.log; echo "FAIL top_$*"; exit 1; fi
	@echo "PASS top_$*"

# the three measured churn seeds
.PHONY: test-top_churn
test-top_churn: test-top_churn_s1 test-top_churn_s2 test-top_churn_s3

# the testbench under every lint warning, with its waivers in ila_top_tb.vlt
.PHONY: lint-top-tb
lint: lint-top-tb
lint-top-tb:
	@mkdir -p $(TOP_DIR)
	@$(VERILATOR) --lint-only -Wall --timing --timescale 1ps/1ps --top-module ila_top_tb flow/lint_waivers.vlt \
		dv/top/ila_top_tb.vlt -f $(RTL_F) -f $(MODEL_F) dv/top/ila_case_pkg.sv dv/top/ila_top_tb.sv \
		> $(TOP_DIR)/lint.log 2>&1 || { cat $(TOP_DIR)/lint.log; exit 1; }
	@if grep -q '%Warning\|%Error' $(TOP_DIR)/lint.log; then cat $(TOP_DIR)/lint.log; exit 1; fi
	@echo "lint verilator testbench: clean"
