module tb_action_fetch;

  import ila_pkg::*;

  localparam int unsigned FetchLatency = 3;
  localparam int unsigned WatchdogCycles = 60_000;
  localparam int unsigned RandomCycles = 30_000;

  typedef logic [ACTION_W-1:0] action_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lookup_valid = 1'b0;
  logic [TAG_W-1:0] lookup_tag = '0;
  logic lookup_hit = 1'b0;
  logic [ENTRY_W-1:0] lookup_entry = '0;
  logic write_valid = 1'b0;
  logic [ENTRY_W-1:0] write_entry = '0;
  action_t write_action = '0;
  logic result_valid;
  result_t result;

  ila_action_fetch dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_valid_i(lookup_valid),
      .lookup_tag_i  (lookup_tag),
      .lookup_hit_i  (lookup_hit),
      .lookup_entry_i(lookup_entry),
      .write_valid_i (write_valid),
      .write_entry_i (write_entry),
      .write_action_i(write_action),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  always #5 clk = ~clk;

  action_t model_action[NUM_ENTRIES];
  result_t expected[FetchLatency];
  logic expected_valid[FetchLatency];
  int unsigned cycle = 0;
  int unsigned results_checked = 0;
  int unsigned hits_checked = 0;
  logic [ENTRY_W-1:0] last_written = '0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic action_t random_action();
    return {$urandom(), $urandom()};
  endfunction

  // check the result due now, then drive this cycle
  task automatic step(logic valid, logic hit, int unsigned entry, logic write,
                      int unsigned write_index, action_t action);
    @(negedge clk);
    if (result_valid !== expected_valid[FetchLatency-1]) begin
      $fatal(1, "cycle %0d: result valid %0d, expected %0d", cycle, result_valid,
             expected_valid[FetchLatency-1]);
    end
    if (result_valid && result !== expected[FetchLatency-1]) begin
      $fatal(1, "cycle %0d: result %h, expected %h", cycle, result, expected[FetchLatency-1]);
    end
    if (result_valid) begin
      results_checked++;
      if (result.hit) hits_checked++;
    end
    for (int unsigned stage = FetchLatency - 1; stage > 0; stage--) begin
      expected[stage] = expected[stage-1];
      expected_valid[stage] = expected_valid[stage-1];
    end

    lookup_valid = valid;
    lookup_tag = $urandom();
    lookup_hit = hit;
    lookup_entry = ENTRY_W'(entry);
    write_valid = write;
    write_entry = ENTRY_W'(write_index);
    write_action = action;

    expected_valid[0] = valid;
    expected[0] = '0;
    expected[0].tag = lookup_tag;
    expected[0].hit = hit;
    if (hit) begin
      expected[0].entry  = lookup_entry;
      expected[0].action = model_action[entry];
    end
    if (write) begin
      model_action[write_index] = action;
      last_written = write_entry;
    end
    cycle++;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    write_valid = 1'b0;
    for (int unsigned stage = 0; stage < FetchLatency; stage++) expected_valid[stage] = 1'b0;
    repeat (2) begin
      @(negedge clk);
      if (result_valid !== 1'b0) $fatal(1, "cycle %0d: result valid during reset", cycle);
    end
    cycle += 3;
    rst_n = 1'b1;
  endtask

  initial begin
    for (int unsigned stage = 0; stage < FetchLatency; stage++) expected_valid[stage] = 1'b0;
    apply_reset();

    // fill the table, with misses in between
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      step(1'b0, 1'b0, 0, 1'b1, entry, random_action());
      if (entry % 7 == 0) step(1'b1, 1'b0, $urandom_range(NUM_ENTRIES - 1, 0), 1'b0, 0, '0);
    end

    // a lookup right after the write of its entry reads the new action
    step(1'b0, 1'b0, 0, 1'b1, 4321, 64'h0123_4567_89AB_CDEF);
    step(1'b1, 1'b1, 4321, 1'b0, 0, '0);
    step(1'b0, 1'b0, 0, 1'b1, 4321, 64'hFEDC_BA98_7654_3210);
    step(1'b1, 1'b1, 4321, 1'b0, 0, '0);
    step(1'b1, 1'b0, 4321, 1'b0, 0, '0);
    step(1'b1, 1'b1, NUM_ENTRIES - 1, 1'b0, 0, '0);
    step(1'b1, 1'b1, 0, 1'b0, 0, '0);

    // a write between two lookups of its entry, the earlier lookup still reads the old action
    step(1'b1, 1'b1, 777, 1'b0, 0, '0);
    step(1'b0, 1'b0, 0, 1'b1, 777, random_action());
    step(1'b1, 1'b1, 777, 1'b0, 0, '0);
    step(1'b1, 1'b1, 777, 1'b0, 0, '0);
    step(1'b1, 1'b0, 777, 1'b0, 0, '0);

    // write slots one apart, each followed by a lookup of its entry or of the other one
    for (int unsigned round = 0; round < 64; round++) begin
      int unsigned first;
      int unsigned second;
      first  = $urandom_range(NUM_ENTRIES - 1, 0);
      second = (first + 1 + $urandom_range(NUM_ENTRIES - 2, 0)) % NUM_ENTRIES;
      step(1'b0, 1'b0, 0, 1'b1, first, random_action());
      step(1'b1, 1'b1, round % 2 == 0 ? first : second, 1'b0, 0, '0);
      step(1'b0, 1'b0, 0, 1'b1, second, random_action());
      step(1'b1, 1'b1, second, 1'b0, 0, '0);
      step(1'b1, 1'b1, first, 1'b0, 0, '0);
    end

    // random lookups and write slots, reset once in mid-traffic
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      int unsigned kind;
      kind = $urandom_range(15, 0);
      if (kind == 0) begin
        step(1'b0, 1'b0, 0, 1'b1, $urandom_range(NUM_ENTRIES - 1, 0), random_action());
      end else if (kind == 1) begin
        step(1'b1, 1'b1, 32'(last_written), 1'b0, 0, '0);
      end else if (kind < 13) begin
        step(1'b1, kind < 10, $urandom_range(NUM_ENTRIES - 1, 0), 1'b0, 0, '0);
      end else begin
        step(1'b0, 1'b0, 0, 1'b0, 0, '0);
      end
      if (index == RandomCycles / 2) apply_reset();
    end
    repeat (FetchLatency + 1) step(1'b0, 1'b0, 0, 1'b0, 0, '0);

    if (results_checked < RandomCycles / 2 || hits_checked < RandomCycles / 3) begin
      $fatal(1, "too few results checked: %0d results, %0d hits", results_checked, hits_checked);
    end
    $display("%0d results checked, %0d of them hits", results_checked, hits_checked);
    $display("PASS action_fetch");
    $finish;
  end

endmodule
