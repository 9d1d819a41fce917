`include "ila_assert.svh"

module ordering_formal
  import ila_pkg::*;
#(
    // key and pattern bits left free, the others are held at zero
    parameter int unsigned DataBits = KEY_W,
    // property groups taken into the proof, each run on its own keeps its cone small
    parameter bit CheckOrder = 1'b1,
    parameter bit CheckAtomic = 1'b1,
    parameter bit CheckSpacing = 1'b1
) (
    input logic clk_i,

    input logic [ACTION_W-1:0] rule_action_i,
    input logic [   KEY_W-1:0] rule_value_i,
    input logic [   KEY_W-1:0] rule_care_i,

    input logic                 lookup_start_i,
    input logic [    KEY_W-1:0] lookup_key_i,
    input logic [PROFILE_W-1:0] lookup_profile_i,
    input logic                 result_ready_i,

    input logic                write_start_i,
    input logic                write_rule_i,
    input logic [ ENTRY_W-1:0] write_index_i,
    input logic [   KEY_W-1:0] write_value_i,
    input logic [   KEY_W-1:0] write_care_i,
    input logic [ACTION_W-1:0] write_action_i,

    input logic         commit_start_i,
    input entry_range_t commit_set_i,
    input entry_range_t commit_clr_i
);

  localparam int unsigned KeyStages = KEY_STAGES;
  localparam int unsigned ActionStages = ACTION_STAGES;
  localparam int unsigned MaxOutstanding = MAX_OUTSTANDING;
  localparam int unsigned Slots = 16;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = SlotW + 1;
  localparam int unsigned AgeW = 4;
  localparam int unsigned SinceW = $clog2(WRITE_SPACING + 1);
  localparam logic [KEY_W-1:0] DataMask = {KEY_W{1'b1}} >> (KEY_W - DataBits);

  typedef logic [NUM_ENTRIES-1:0] entry_set_t;

  function automatic entry_set_t range_set(entry_range_t range);
    entry_set_t set;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      set[entry] = range.valid && (ENTRY_W'(entry) >= range.lo) && (ENTRY_W'(entry) <= range.hi);
    end
    return set;
  endfunction

  function automatic logic [NUM_BANKS-1:0] profile_region(profile_t profile);
    logic [NUM_BANKS-1:0] region;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      region[bank] = profile.enable && (bank >= int'(profile.first_bank))
          && (bank <= int'(profile.last_bank));
    end
    return region;
  endfunction

  function automatic logic [ENTRY_W-1:0] lowest_entry(entry_set_t set);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int entry = NUM_ENTRIES - 1; entry >= 0; entry--) begin
      if (set[entry]) index = ENTRY_W'(entry);
    end
    return index;
  endfunction

  // reset for two cycles, enough to flush the macro's search stages
  logic [1:0] reset_count_q = '0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count_q != 2'd2) reset_count_q <= reset_count_q + 1'b1;
  end

  assign rst_n = (reset_count_q == 2'd2);

  // tracked rule, sampled in reset and held
  logic [ACTION_W-1:0] rule_action_q;
  logic [KEY_W-1:0] rule_value_q;
  logic [KEY_W-1:0] rule_care_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rule_action_q <= rule_action_i;
      rule_value_q  <= rule_value_i & DataMask;
      rule_care_q   <= rule_care_i & DataMask;
    end
  end

  // lookup source, held until taken
  logic lookup_valid;
  logic lookup_ready;
  logic lookup_take;
  logic lookup_wait_q;
  logic [KEY_W-1:0] lookup_key_q;
  logic [PROFILE_W-1:0] lookup_profile_q;
  logic [KEY_W-1:0] lookup_key;
  logic [PROFILE_W-1:0] lookup_profile;
  lookup_t lookup;
  logic [CountW-1:0] accept_count_q;
  logic [CountW-1:0] taken_count_q;

  assign lookup_valid = rst_n && (lookup_wait_q || lookup_start_i);
  assign lookup_key = lookup_wait_q ? lookup_key_q : (lookup_key_i & DataMask);
  assign lookup_profile = lookup_wait_q ? lookup_profile_q : lookup_profile_i;
  assign lookup_take = lookup_valid && lookup_ready;

  always_comb begin
    lookup = '0;
    lookup.fields = FV_W'(lookup_key);
    lookup.tag = TAG_W'(accept_count_q);
    lookup.profile = lookup_profile;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      lookup_wait_q <= 1'b0;
    end else begin
      lookup_wait_q <= lookup_valid && !lookup_ready;
    end
    if (!lookup_wait_q) begin
      lookup_key_q <= lookup_key_i & DataMask;
      lookup_profile_q <= lookup_profile_i;
    end
  end

  // table state as the update stream leaves it
  entry_set_t live_q;
  entry_set_t written_q;
  entry_set_t rule_q;
  entry_set_t set_entries;
  entry_set_t clear_entries;

  // entry writes go to entries that are not live, one at a time
  logic write_valid;
  logic write_ready;
  logic write_take;
  logic write_create;
  logic write_wait_q;
  entry_write_t write_q;
  logic [ACTION_W-1:0] other_action;

  // commit changes only make live entries that were written since they were last freed
  logic commit_legal;
  logic commit_valid;
  logic commit_ready;
  commit_t commit;

  assign set_entries = range_set(commit_set_i);
  assign clear_entries = range_set(commit_clr_i);
  assign commit_legal = (!commit_set_i.valid || (commit_set_i.lo <= commit_set_i.hi))
      && (!commit_clr_i.valid || (commit_clr_i.lo <= commit_clr_i.hi))
      && ((set_entries & ~live_q & ~written_q) == '0);
  assign commit_valid = rst_n && commit_start_i && !write_wait_q && commit_legal;
  assign commit = '{set: commit_set_i, clr: commit_clr_i};

  assign write_create = rst_n && write_start_i && !write_wait_q && !commit_valid
      && !live_q[write_index_i];
  assign write_valid = write_wait_q;
  assign write_take = write_valid && write_ready;
  assign other_action = (write_action_i == rule_action_q) ? ~write_action_i : write_action_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      write_wait_q <= 1'b0;
    end else if (write_create) begin
      write_wait_q <= 1'b1;
    end else if (write_take) begin
      write_wait_q <= 1'b0;
    end
    if (write_create) begin
      write_q.index <= write_index_i;
      write_q.pattern.value <= write_rule_i ? rule_value_q : (write_value_i & DataMask);
      write_q.pattern.care <= write_rule_i ? rule_care_q : (write_care_i & DataMask);
      write_q.action <= write_rule_i ? rule_action_q : other_action;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q <= '0;
      written_q <= '0;
      rule_q <= '0;
    end else if (write_take) begin
      written_q[write_q.index] <= 1'b1;
      rule_q[write_q.index] <= (write_q.action == rule_action_q);
    end else if (commit_valid) begin
      live_q <= (live_q & ~clear_entries) | set_entries;
      written_q <= written_q & ~(clear_entries & ~set_entries);
    end
  end

  // lookup path as wired at the top level
  profile_t [NUM_PROFILES-1:0] profiles;
  logic result_taken;
  logic result_valid;
  logic [RESULT_W-1:0] result_data;
  logic slot_lookup_valid;
  lookup_t slot_lookup;
  logic slot_write_valid;
  entry_write_t slot_write;
  logic slot_commit_valid;
  commit_t slot_commit;
  logic lookup_accepted;
  logic commit_inflight;
  logic search_valid;
  logic [KEY_W-1:0] search_key;
  logic [NUM_BANKS-1:0] search_bank_enable;
  logic [TAG_W-1:0] search_tag;
  logic bank_write_valid;
  entry_write_t bank_write;
  logic bank_commit_valid;
  commit_t bank_commit;
  logic [NUM_BANKS-1:0][BANK_ENTRIES-1:0] bank_hits;
  logic resolved_valid;
  logic [TAG_W-1:0] resolved_tag;
  logic resolved_hit;
  logic [ENTRY_W-1:0] resolved_entry;
  logic action_write_valid;
  logic [ENTRY_W-1:0] action_write_entry;
  logic [ACTION_W-1:0] action_write_data;
  logic fetched_valid;
  result_t fetched_result;

  // profile 0 spans both banks, profiles 1 and 2 have one bank each, and profile 3 is disabled
  always_comb begin
    profiles = '0;
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      profiles[profile].budget = COUNT_W'(BUDGET_RESET);
      for (int word = 0; word < KEY_WORDS; word++) begin
        profiles[profile].key_sel[word] = SEL_W'(word);
      end
    end
    profiles[0].enable = 1'b1;
    profiles[0].first_bank = '0;
    profiles[0].last_bank = BANK_SEL_W'(NUM_BANKS - 1);
    profiles[1].enable = 1'b1;
    profiles[1].first_bank = BANK_SEL_W'(NUM_BANKS - 1);
    profiles[1].last_bank = BANK_SEL_W'(NUM_BANKS - 1);
    profiles[2].enable = 1'b1;
    profiles[2].first_bank = '0;
    profiles[2].last_bank = '0;
  end

  ila_search_arbiter u_search_arbiter (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .lookup_valid_i     (lookup_valid),
      .lookup_ready_o     (lookup_ready),
      .lookup_i           (lookup),
      .write_valid_i      (write_valid),
      .write_ready_o      (write_ready),
      .write_i            (write_q),
      .commit_valid_i     (commit_valid),
      .commit_ready_o     (commit_ready),
      .commit_i           (commit),
      // the profiles are fixed, so no profile write holds off commit changes
      .commit_hold_i      (1'b0),
      .result_taken_i     (result_taken),
      .slot_lookup_valid_o(slot_lookup_valid),
      .slot_lookup_o      (slot_lookup),
      .slot_write_valid_o (slot_write_valid),
      .slot_write_o       (slot_write),
      .slot_commit_valid_o(slot_commit_valid),
      .slot_commit_o      (slot_commit),
      .lookup_accepted_o  (lookup_accepted),
      .commit_inflight_o  (commit_inflight)
  );

  ila_key_builder u_key_builder (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .lookup_valid_i      (slot_lookup_valid),
      .lookup_i            (slot_lookup),
      .profiles_i          (profiles),
      .search_valid_o      (search_valid),
      .search_key_o        (search_key),
      .search_bank_enable_o(search_bank_enable),
      .search_tag_o        (search_tag)
  );

  ila_delay #(
      .Width($bits(entry_write_t)),
      .Depth(KeyStages)
  ) u_write_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(slot_write_valid),
      .data_i (slot_write),
      .valid_o(bank_write_valid),
      .data_o (bank_write)
  );

  ila_delay #(
      .Width($bits(commit_t)),
      .Depth(KeyStages)
  ) u_commit_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(slot_commit_valid),
      .data_i (slot_commit),
      .valid_o(bank_commit_valid),
      .data_o (bank_commit)
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    ila_tcam_bank u_tcam_bank (
        .clk_i         (clk_i),
        .search_valid_i(search_valid & search_bank_enable[bank]),
        .search_key_i  (search_key),
        .write_valid_i (bank_write_valid && (bank_write.index[ENTRY_W-1:BANK_ADDR_W] == bank)),
        .write_addr_i  (bank_write.index[BANK_ADDR_W-1:0]),
        .write_value_i (bank_write.pattern.value),
        .write_care_i  (bank_write.pattern.care),
        .hit_o         (bank_hits[bank])
    );
  end

  ila_match_resolver u_match_resolver (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .lookup_valid_i      (search_valid),
      .lookup_tag_i        (search_tag),
      .lookup_bank_enable_i(search_bank_enable),
      .commit_valid_i      (bank_commit_valid),
      .commit_i            (bank_commit),
      .hits_i              (bank_hits),
      .result_valid_o      (resolved_valid),
      .result_tag_o        (resolved_tag),
      .result_hit_o        (resolved_hit),
      .result_entry_o      (resolved_entry)
  );

  ila_delay #(
      .Width(ENTRY_W + ACTION_W),
      .Depth(ActionStages)
  ) u_action_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(bank_write_valid),
      .data_i ({bank_write.index, bank_write.action}),
      .valid_o(action_write_valid),
      .data_o ({action_write_entry, action_write_data})
  );

  ila_action_fetch u_action_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .lookup_valid_i(resolved_valid),
      .lookup_tag_i  (resolved_tag),
      .lookup_hit_i  (resolved_hit),
      .lookup_entry_i(resolved_entry),
      .write_valid_i (action_write_valid),
      .write_entry_i (action_write_entry),
      .write_action_i(action_write_data),
      .result_valid_o(fetched_valid),
      .result_o      (fetched_result)
  );

  ila_result_queue u_result_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .push_valid_i   (fetched_valid),
      .push_i         (fetched_result),
      .result_tvalid_o(result_valid),
      .result_tready_i(result_ready_i),
      .result_tdata_o (result_data),
      .result_taken_o (result_taken)
  );

  // shadow of every outstanding lookup, indexed by its tag
  entry_set_t [Slots-1:0] seen_live_q;
  entry_set_t [Slots-1:0] seen_rule_q;
  logic [Slots-1:0] rule_due_q;
  logic [Slots-1:0][NUM_BANKS-1:0] region_q;
  logic [Slots-1:0][AgeW-1:0] age_q;
  logic [SlotW-1:0] tail;
  logic [SlotW-1:0] head;
  logic [CountW-1:0] outstanding;
  logic rule_matches;

  assign tail = accept_count_q[SlotW-1:0];
  assign head = taken_count_q[SlotW-1:0];
  assign outstanding = accept_count_q - taken_count_q;
  assign rule_matches = (((lookup_key ^ rule_value_q) & rule_care_q) == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      accept_count_q <= '0;
      taken_count_q  <= '0;
    end else begin
      if (lookup_take) accept_count_q <= accept_count_q + 1'b1;
      if (result_taken) taken_count_q <= taken_count_q + 1'b1;
    end
  end

  // a commit change in the acceptance cycle comes after the lookup, so live_q is the view
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (lookup_take && (tail == SlotW'(slot))) begin
        seen_live_q[slot] <= live_q;
        seen_rule_q[slot] <= live_q & rule_q;
        rule_due_q[slot] <= (lookup_profile == '0) && rule_matches && ((live_q & rule_q) != '0);
        region_q[slot] <= profile_region(profiles[lookup_profile]);
        age_q[slot] <= AgeW'(1);
      end else if (age_q[slot] != '1) begin
        age_q[slot] <= age_q[slot] + 1'b1;
      end
    end
  end

  // write slot spacing
  logic [SinceW-1:0] since_write_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      since_write_q <= SinceW'(WRITE_SPACING);
    end else if (write_take) begin
      since_write_q <= SinceW'(1);
    end else if (since_write_q != SinceW'(WRITE_SPACING)) begin
      since_write_q <= since_write_q + 1'b1;
    end
  end

  // property terms
  result_t result;
  logic transfer;
  logic head_due;
  logic [ENTRY_W-1:0] result_entry;
  logic [ENTRY_W-1:0] first_rule_entry;
  logic accept_expected;
  logic tag_in_order;
  logic entry_was_live;
  logic rule_action_whole;
  logic rule_entry_action;
  logic rule_seen;
  logic disabled_miss;
  logic hit_in_region;
  logic spacing_kept;
  logic write_on_time;

  assign result = result_t'(result_data);
  assign transfer = result_valid && result_ready_i;
  assign head_due = (outstanding != '0) && (age_q[head] >= AgeW'(LOOKUP_LATENCY));
  assign result_entry = result.entry[ENTRY_W-1:0];
  assign first_rule_entry = lowest_entry(seen_rule_q[head]);

  assign accept_expected = (outstanding < CountW'(MaxOutstanding)) && !write_take;
  assign tag_in_order = (result.tag == TAG_W'(taken_count_q));
  assign entry_was_live = !result.hit
      || (((result.entry >> ENTRY_W) == '0) && seen_live_q[head][result_entry]);
  assign rule_action_whole = !result.hit || (result.action != 64'(rule_action_q))
      || seen_rule_q[head][result_entry];
  assign rule_entry_action = !result.hit || !seen_rule_q[head][result_entry]
      || (result.action == 64'(rule_action_q));
  assign rule_seen = !rule_due_q[head] || (result.hit && (result_entry <= first_rule_entry));
  assign disabled_miss = (region_q[head] != '0) || !result.hit;
  assign hit_in_region = !result.hit || region_q[head][result_entry[ENTRY_W-1:BANK_ADDR_W]];
  assign spacing_kept = !write_take || (since_write_q == SinceW'(WRITE_SPACING));
  assign write_on_time = !write_valid || (since_write_q != SinceW'(WRITE_SPACING)) || write_ready;

  // immediate form, for the proof
  always_ff @(posedge clk_i) begin
    if (rst_n && CheckOrder) begin
      assert (outstanding <= CountW'(MaxOutstanding));
      assert (lookup_ready == accept_expected);
      assert (result_valid == head_due);
      if (transfer) assert (tag_in_order);
    end
    if (rst_n && CheckAtomic && transfer) begin
      assert (entry_was_live);
      assert (rule_action_whole);
      assert (rule_entry_action);
      assert (rule_seen);
      assert (disabled_miss);
      assert (hit_in_region);
    end
    if (rst_n && CheckSpacing) begin
      assert (spacing_kept);
      assert (write_on_time);
    end
  end

  // reachability
  logic rule_hit_bank1;
  logic rule_hidden;
  logic limit_reached;
  logic write_under_commit;
  logic partial_region_hit;

  assign rule_hit_bank1 = transfer && result.hit && seen_rule_q[head][result_entry]
      && result_entry[ENTRY_W-1];
  assign rule_hidden = transfer && rule_due_q[head] && !seen_rule_q[head][result_entry];
  assign limit_reached = !lookup_ready && (outstanding == CountW'(MaxOutstanding)) && lookup_valid;
  assign write_under_commit = write_take && lookup_valid && commit_inflight;
  assign partial_region_hit = transfer && result.hit && (region_q[head] != '1);

`ifdef FORMAL
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      cover (rule_hit_bank1);
      cover (rule_hidden);
      cover (limit_reached);
      cover (write_under_commit);
      cover (partial_region_hit);
    end
  end
`endif

  // concurrent form, for simulation
  `ILA_ASSERT(OutstandingLimit_A, outstanding <= CountW'(MaxOutstanding), clk_i, rst_n)
  `ILA_ASSERT(AcceptRule_A, lookup_ready == accept_expected, clk_i, rst_n)
  `ILA_ASSERT(ResultDue_A, result_valid == head_due, clk_i, rst_n)
  `ILA_ASSERT(TagInOrder_A, transfer |-> tag_in_order, clk_i, rst_n)
  `ILA_ASSERT(EntryWasLive_A, transfer |-> entry_was_live, clk_i, rst_n)
  `ILA_ASSERT(RuleActionWhole_A, transfer |-> rule_action_whole, clk_i, rst_n)
  `ILA_ASSERT(RuleEntryAction_A, transfer |-> rule_entry_action, clk_i, rst_n)
  `ILA_ASSERT(RuleSeen_A, transfer |-> rule_seen, clk_i, rst_n)
  `ILA_ASSERT(DisabledMiss_A, transfer |-> disabled_miss, clk_i, rst_n)
  `ILA_ASSERT(HitInRegion_A, transfer |-> hit_in_region, clk_i, rst_n)
  `ILA_ASSERT(WriteSpacing_A, write_take |=> !write_take [* (WRITE_SPACING - 1)], clk_i, rst_n)
  `ILA_ASSERT(WriteOnTime_A, write_on_time, clk_i, rst_n)
  `ILA_COVER(RuleHitBank1_C, rule_hit_bank1, clk_i, rst_n)
  `ILA_COVER(RuleHidden_C, rule_hidden, clk_i, rst_n)
  `ILA_COVER(LimitReached_C, limit_reached, clk_i, rst_n)
  `ILA_COVER(WriteUnderCommit_C, write_under_commit, clk_i, rst_n)
  `ILA_COVER(PartialRegionHit_C, partial_region_hit, clk_i, rst_n)

endmodule
