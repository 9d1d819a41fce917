module tb_ordering;

  import ila_pkg::*;

  localparam int Cycles = 40000;
  localparam int StallPeriod = 400;
  localparam int StallLength = 24;
  localparam int BankW = $clog2(NUM_BANKS);

  // traffic settings, in percent per cycle
  localparam int LookupPercent = 75;
  localparam int ReadyPercent = 85;
  localparam int LoadPercent = 60;
  localparam int SlotPercent = 50;
  localparam int RuleLoadPercent = 35;
  localparam int CommitPercent = 12;
  localparam int ClearPercent = 50;
  localparam int SetPercent = 80;

  typedef struct {
    logic                   lookup_start;
    logic [KEY_W-1:0]       lookup_key;
    logic [PROFILE_W-1:0]   lookup_profile;
    logic                   result_ready;
    logic                   load_start;
    logic                   load_rule;
    logic [BankW-1:0]       load_bank;
    logic [BANK_ADDR_W-1:0] load_row;
    logic [KEY_W-1:0]       load_value;
    logic [KEY_W-1:0]       load_care;
    logic [ACTION_W-1:0]    load_action;
    logic                   slot_start;
    logic                   commit_start;
    logic                   commit_upper;
    entry_range_t           commit_set;
    entry_range_t           commit_clr;
  } stimulus_t;

  logic clk;
  logic [ACTION_W-1:0] rule_action;
  logic [KEY_W-1:0] rule_value;
  logic [KEY_W-1:0] rule_care;
  stimulus_t shared;
  stimulus_t split;

  ordering_formal u_harness (
      .clk_i           (clk),
      .rule_action_i   (rule_action),
      .rule_value_i    (rule_value),
      .rule_care_i     (rule_care),
      .lookup_start_i  (shared.lookup_start),
      .lookup_key_i    (shared.lookup_key),
      .lookup_profile_i(shared.lookup_profile),
      .result_ready_i  (shared.result_ready),
      .load_start_i    (shared.load_start),
      .load_rule_i     (shared.load_rule),
      .load_bank_i     (shared.load_bank),
      .load_row_i      (shared.load_row),
      .load_value_i    (shared.load_value),
      .load_care_i     (shared.load_care),
      .load_action_i   (shared.load_action),
      .slot_start_i    (shared.slot_start),
      .commit_start_i  (shared.commit_start),
      .commit_upper_i  (shared.commit_upper),
      .commit_set_i    (shared.commit_set),
      .commit_clr_i    (shared.commit_clr)
  );

  ordering_formal #(
      .TwoRegions(1'b1)
  ) u_regions (
      .clk_i           (clk),
      .rule_action_i   (rule_action),
      .rule_value_i    (rule_value),
      .rule_care_i     (rule_care),
      .lookup_start_i  (split.lookup_start),
      .lookup_key_i    (split.lookup_key),
      .lookup_profile_i(split.lookup_profile),
      .result_ready_i  (split.result_ready),
      .load_start_i    (split.load_start),
      .load_rule_i     (split.load_rule),
      .load_bank_i     (split.load_bank),
      .load_row_i      (split.load_row),
      .load_value_i    (split.load_value),
      .load_care_i     (split.load_care),
      .load_action_i   (split.load_action),
      .slot_start_i    (split.slot_start),
      .commit_start_i  (split.commit_start),
      .commit_upper_i  (split.commit_upper),
      .commit_set_i    (split.commit_set),
      .commit_clr_i    (split.commit_clr)
  );

  // activity counts, so that a quiet run cannot pass
  int cycle;
  int results;
  int hits;
  int rule_hits;
  int rule_due;
  int rule_upper_hits;
  int upper_first;
  int limit_cycles;
  int slots;
  int pair_slots;
  int tight_slots;
  int last_slot_cycle;
  int commits;
  int moves;
  int region_results;
  int region_hits[NUM_BANKS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // keys and patterns differ only in the low bits of key word 0, so lookups hit often
  function automatic logic [KEY_W-1:0] small_key();
    return KEY_W'($urandom_range(7));
  endfunction

  // a block of positions that may be set, starting anywhere in the region and running over
  // written or live positions
  function automatic entry_range_t pick_set(logic [NUM_ENTRIES-1:0] usable, int first, int last);
    entry_range_t range;
    int lo;
    int hi;
    lo = $urandom_range(last, first);
    hi = lo + $urandom_range(3);
    if (hi > last) hi = last;
    for (int position = lo; position <= hi; position++) begin
      if (!usable[position]) begin
        hi = position - 1;
        break;
      end
    end
    range.valid = (hi >= lo) && chance(SetPercent);
    range.lo = ENTRY_W'(lo);
    range.hi = ENTRY_W'((hi >= lo) ? hi : lo);
    return range;
  endfunction

  function automatic entry_range_t pick_clear(int first, int last);
    entry_range_t range;
    int lo;
    int hi;
    lo = $urandom_range(last, first);
    hi = lo + $urandom_range(3);
    if (hi > last) hi = last;
    range.valid = chance(ClearPercent);
    range.lo = ENTRY_W'(lo);
    range.hi = ENTRY_W'(hi);
    return range;
  endfunction

  function automatic stimulus_t pick(logic [NUM_ENTRIES-1:0] usable, logic two_regions);
    stimulus_t stimulus;
    int first;
    int last;
    stimulus.lookup_start = chance(LookupPercent);
    stimulus.lookup_key = small_key();
    if (two_regions) stimulus.lookup_profile = chance(90) ? PROFILE_W'($urandom_range(1)) : 2'd3;
    else stimulus.lookup_profile = chance(80) ? '0 : PROFILE_W'($urandom_range(NUM_PROFILES - 1));
    stimulus.result_ready = ((cycle % StallPeriod) >= StallLength) && chance(ReadyPercent);
    stimulus.load_start = chance(LoadPercent);
    stimulus.load_rule = chance(RuleLoadPercent);
    stimulus.load_bank = BankW'($urandom_range(NUM_BANKS - 1));
    stimulus.load_row = BANK_ADDR_W'($urandom_range(BANK_ENTRIES - 1));
    stimulus.load_value = small_key();
    stimulus.load_care = small_key();
    stimulus.load_action = ACTION_W'($urandom());
    stimulus.slot_start = chance(SlotPercent);
    stimulus.commit_start = chance(CommitPercent);
    stimulus.commit_upper = two_regions && chance(50);
    first = 0;
    last = NUM_ENTRIES - 1;
    if (two_regions) begin
      first = stimulus.commit_upper ? BANK_ENTRIES : 0;
      last = first + BANK_ENTRIES - 1;
    end
    stimulus.commit_set = pick_set(usable, first, last);
    stimulus.commit_clr = pick_clear(first, last);
    return stimulus;
  endfunction

  task automatic drive();
    shared = pick(u_harness.live_q | u_harness.written_q, 1'b0);
    split = pick(u_regions.live_q | u_regions.written_q, 1'b1);
  endtask

  initial begin
    cycle = 0;
    last_slot_cycle = 0;
    rule_action = ACTION_W'($urandom());
    rule_value = small_key();
    rule_care = KEY_W'(3);
    drive();
    repeat (Cycles) begin
      @(negedge clk);
      cycle++;
      drive();
    end
    $display("results %0d, hits %0d, rule hits %0d (upper bank: %0d), rule due %0d", results,
             hits, rule_hits, rule_upper_hits, rule_due);
    $display("upper bank first %0d, limit cycles %0d", upper_first, limit_cycles);
    $display("slots %0d (two entries: %0d, at the shortest spacing: %0d), commits %0d, moves %0d",
             slots, pair_slots, tight_slots, commits, moves);
    $display("two regions: results %0d, hits in bank 0 %0d, in bank 1 %0d", region_results,
             region_hits[0], region_hits[1]);
    if (results < Cycles / 2) $fatal(1, "only %0d results", results);
    if (hits < Cycles / 8) $fatal(1, "only %0d hits", hits);
    if (rule_hits == 0 || rule_upper_hits == 0 || rule_due == 0)
      $fatal(1, "tracked rule never hit");
    if (upper_first == 0) $fatal(1, "no hit in bank 1 ahead of a matching bank 0 entry");
    if (limit_cycles == 0) $fatal(1, "outstanding limit never reached");
    if (slots == 0 || pair_slots == 0 || tight_slots == 0 || commits == 0 || moves == 0)
      $fatal(1, "no table updates");
    if (region_results < Cycles / 2 || region_hits[0] == 0 || region_hits[1] == 0)
      $fatal(1, "two-region harness idle");
    $display("ordering: passed after %0d cycles", Cycles);
    $finish;
  end

  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.transfer) begin
        results++;
        if (u_harness.result.hit) hits++;
        if (u_harness.rule_due_q[u_harness.head]) rule_due++;
        if (u_harness.upper_bank_first) upper_first++;
        if (u_harness.result.hit && u_harness.seen_rule_q[u_harness.head][u_harness.result_position])
        begin
          rule_hits++;
          if (u_harness.rule_hit_upper_bank) rule_upper_hits++;
        end
      end
      if (u_harness.limit_reached) limit_cycles++;
      if (u_harness.write_take) begin
        slots++;
        if (u_harness.fill_banks_q == '1) pair_slots++;
        if (slots > 1 && cycle - last_slot_cycle == WRITE_SPACING) tight_slots++;
        last_slot_cycle = cycle;
      end
      if (u_harness.commit_valid) begin
        commits++;
        if (shared.commit_set.valid && shared.commit_clr.valid) moves++;
      end
    end
    if (u_regions.rst_n && u_regions.transfer) begin
      region_results++;
      if (u_regions.result.hit) region_hits[u_regions.result_entry[ENTRY_W-1-:BankW]]++;
    end
  end

endmodule
