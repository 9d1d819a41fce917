module tb_ordering;

  import ila_pkg::*;

  localparam int Cycles = 40000;
  localparam int StallPeriod = 400;
  localparam int StallLength = 24;

  // traffic settings, in percent per cycle
  localparam int LookupPercent = 75;
  localparam int ReadyPercent = 85;
  localparam int WritePercent = 40;
  localparam int RuleWritePercent = 35;
  localparam int CommitPercent = 12;
  localparam int ClearPercent = 50;
  localparam int SetPercent = 80;

  logic clk;

  logic [ACTION_W-1:0] rule_action;
  logic [KEY_W-1:0] rule_value;
  logic [KEY_W-1:0] rule_care;
  logic lookup_start;
  logic [KEY_W-1:0] lookup_key;
  logic [PROFILE_W-1:0] lookup_profile;
  logic result_ready;
  logic write_start;
  logic write_rule;
  logic [ENTRY_W-1:0] write_index;
  logic [KEY_W-1:0] write_value;
  logic [KEY_W-1:0] write_care;
  logic [ACTION_W-1:0] write_action;
  logic commit_start;
  entry_range_t commit_set;
  entry_range_t commit_clr;

  ordering_formal u_harness (
      .clk_i           (clk),
      .rule_action_i   (rule_action),
      .rule_value_i    (rule_value),
      .rule_care_i     (rule_care),
      .lookup_start_i  (lookup_start),
      .lookup_key_i    (lookup_key),
      .lookup_profile_i(lookup_profile),
      .result_ready_i  (result_ready),
      .write_start_i   (write_start),
      .write_rule_i    (write_rule),
      .write_index_i   (write_index),
      .write_value_i   (write_value),
      .write_care_i    (write_care),
      .write_action_i  (write_action),
      .commit_start_i  (commit_start),
      .commit_set_i    (commit_set),
      .commit_clr_i    (commit_clr)
  );

  // activity counts, so that a quiet run cannot pass
  int cycle;
  int results;
  int rule_hits;
  int rule_due;
  int rule_bank1_hits;
  int partial_region_hits;
  int limit_cycles;
  int writes;
  int commits;
  int moves;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // keys and patterns differ only in the low bits of key word 0, so lookups hit often
  function automatic logic [KEY_W-1:0] small_key();
    return KEY_W'($urandom_range(7));
  endfunction

  function automatic logic [KEY_W-1:0] small_care();
    return KEY_W'($urandom_range(7));
  endfunction

  // a block of entries that may be set, starting anywhere and running over written or live entries
  function automatic entry_range_t pick_set();
    entry_range_t range;
    int lo;
    int hi;
    logic [NUM_ENTRIES-1:0] usable;
    usable = u_harness.live_q | u_harness.written_q;
    lo = $urandom_range(NUM_ENTRIES - 1);
    hi = lo + $urandom_range(3);
    if (hi > NUM_ENTRIES - 1) hi = NUM_ENTRIES - 1;
    for (int entry = lo; entry <= hi; entry++) begin
      if (!usable[entry]) begin
        hi = entry - 1;
        break;
      end
    end
    range.valid = (hi >= lo) && chance(SetPercent);
    range.lo = ENTRY_W'(lo);
    range.hi = ENTRY_W'((hi >= lo) ? hi : lo);
    return range;
  endfunction

  function automatic entry_range_t pick_clear();
    entry_range_t range;
    int lo;
    int hi;
    lo = $urandom_range(NUM_ENTRIES - 1);
    hi = lo + $urandom_range(3);
    if (hi > NUM_ENTRIES - 1) hi = NUM_ENTRIES - 1;
    range.valid = chance(ClearPercent);
    range.lo = ENTRY_W'(lo);
    range.hi = ENTRY_W'(hi);
    return range;
  endfunction

  task automatic drive();
    int phase;
    phase = cycle % StallPeriod;
    lookup_start = chance(LookupPercent);
    lookup_key = small_key();
    lookup_profile = chance(80) ? '0 : PROFILE_W'($urandom_range(NUM_PROFILES - 1));
    result_ready = (phase >= StallLength) && chance(ReadyPercent);
    write_start = chance(WritePercent);
    write_rule = chance(RuleWritePercent);
    write_index = ENTRY_W'($urandom_range(NUM_ENTRIES - 1));
    write_value = small_key();
    write_care = small_care();
    write_action = ACTION_W'($urandom());
    commit_start = chance(CommitPercent);
    commit_set = pick_set();
    commit_clr = pick_clear();
  endtask

  initial begin
    cycle = 0;
    rule_action = ACTION_W'($urandom());
    rule_value = small_key();
    rule_care = KEY_W'(3);
    drive();
    repeat (Cycles) begin
      @(negedge clk);
      cycle++;
      drive();
    end
    $display("results %0d, rule hits %0d (bank 1: %0d), rule due %0d, limit cycles %0d", results,
             rule_hits, rule_bank1_hits, rule_due, limit_cycles);
    $display("writes %0d, commits %0d, moves %0d, one-bank region hits %0d", writes, commits,
             moves, partial_region_hits);
    if (results < Cycles / 2) $fatal(1, "only %0d results", results);
    if (rule_hits == 0 || rule_bank1_hits == 0 || rule_due == 0)
      $fatal(1, "tracked rule never hit");
    if (partial_region_hits == 0) $fatal(1, "no hit in a region of one bank");
    if (limit_cycles == 0) $fatal(1, "outstanding limit never reached");
    if (writes == 0 || commits == 0 || moves == 0) $fatal(1, "no table updates");
    $display("ordering: passed after %0d cycles", Cycles);
    $finish;
  end

  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      if (u_harness.transfer) begin
        results++;
        if (u_harness.rule_due_q[u_harness.head]) rule_due++;
        if (u_harness.partial_region_hit) partial_region_hits++;
        if (u_harness.result.hit && u_harness.seen_rule_q[u_harness.head][u_harness.result_entry])
        begin
          rule_hits++;
          if (u_harness.result_entry[ENTRY_W-1]) rule_bank1_hits++;
        end
      end
      if (u_harness.limit_reached) limit_cycles++;
      if (u_harness.write_take) writes++;
      if (u_harness.commit_valid) begin
        commits++;
        if (commit_set.valid && commit_clr.valid) moves++;
      end
    end
  end

endmodule
