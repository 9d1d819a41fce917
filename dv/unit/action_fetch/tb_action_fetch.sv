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
  logic [NUM_BANKS-1:0] write_valid = '0;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] write_row = '0;
  action_t [NUM_BANKS-1:0] write_action = '0;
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
      .write_row_i   (write_row),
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
  int unsigned part_hits[NUM_BANKS];
  int unsigned slot_writes = 0;
  int unsigned full_slots = 0;
  logic [ENTRY_W-1:0] last_written = '0;

  // write slot of the next step, one entry per bank at most
  logic [NUM_BANKS-1:0] slot_banks = '0;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] slot_rows = '0;
  action_t [NUM_BANKS-1:0] slot_actions = '0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic action_t random_action();
    return {$urandom(), $urandom()};
  endfunction

  function automatic int unsigned entry_of(int unsigned bank, int unsigned row);
    return bank * BANK_ENTRIES + row;
  endfunction

  // stage one entry in the write slot of the next step
  task automatic stage_write(int unsigned bank, int unsigned row, action_t action);
    slot_banks[bank] = 1'b1;
    slot_rows[bank] = BANK_ADDR_W'(row);
    slot_actions[bank] = action;
  endtask

  // check the result due now, then drive this cycle with a lookup or the staged write slot
  task automatic step(logic valid, logic hit, int unsigned entry);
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
      if (result.hit) begin
        hits_checked++;
        part_hits[result.entry[ENTRY_W-1:BANK_ADDR_W]]++;
      end
    end
    for (int unsigned stage = FetchLatency - 1; stage > 0; stage--) begin
      expected[stage] = expected[stage-1];
      expected_valid[stage] = expected_valid[stage-1];
    end

    lookup_valid = valid;
    lookup_tag = $urandom();
    lookup_hit = hit;
    lookup_entry = ENTRY_W'(entry);
    write_valid = slot_banks;
    write_row = slot_rows;
    write_action = slot_actions;

    expected_valid[0] = valid;
    expected[0] = '0;
    expected[0].tag = lookup_tag;
    expected[0].hit = hit;
    if (hit) begin
      expected[0].entry  = lookup_entry;
      expected[0].action = model_action[entry];
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (slot_banks[bank]) begin
        model_action[entry_of(bank, 32'(slot_rows[bank]))] = slot_actions[bank];
        last_written = ENTRY_W'(entry_of(bank, 32'(slot_rows[bank])));
      end
    end
    if (slot_banks != '0) slot_writes++;
    if (slot_banks == '1) full_slots++;
    slot_banks = '0;
    cycle++;
  endtask

  task automatic write_step();
    step(1'b0, 1'b0, 0);
  endtask

  // a write slot of random rows in a random set of banks
  task automatic random_slot();
    logic [NUM_BANKS-1:0] banks;
    banks = NUM_BANKS'($urandom());
    if (banks == '0) banks[$urandom_range(NUM_BANKS-1, 0)] = 1'b1;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (banks[bank]) stage_write(bank, $urandom_range(BANK_ENTRIES - 1, 0), random_action());
    end
    write_step();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    write_valid = '0;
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
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) part_hits[bank] = 0;
    apply_reset();

    // fill the table a row of every bank per slot, with misses in between
    for (int unsigned row = 0; row < BANK_ENTRIES; row++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) stage_write(bank, row, random_action());
      write_step();
      if (row % 7 == 0) step(1'b1, 1'b0, $urandom_range(NUM_ENTRIES - 1, 0));
    end

    // a lookup right after the write of its entry reads the new action
    stage_write(4, 225, 64'h0123_4567_89AB_CDEF);
    write_step();
    step(1'b1, 1'b1, entry_of(4, 225));
    stage_write(4, 225, 64'hFEDC_BA98_7654_3210);
    write_step();
    step(1'b1, 1'b1, entry_of(4, 225));
    step(1'b1, 1'b0, entry_of(4, 225));
    step(1'b1, 1'b1, NUM_ENTRIES - 1);
    step(1'b1, 1'b1, 0);

    // a write between two lookups of its entry, the earlier lookup still reads the old action
    step(1'b1, 1'b1, entry_of(0, 777));
    stage_write(0, 777, random_action());
    write_step();
    step(1'b1, 1'b1, entry_of(0, 777));
    step(1'b1, 1'b1, entry_of(0, 777));
    step(1'b1, 1'b0, entry_of(0, 777));

    // one slot writes the same row in every part, and each part then returns its own action
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) stage_write(bank, 300, random_action());
    write_step();
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) step(1'b1, 1'b1, entry_of(bank, 300));

    // write slots one apart, each followed by a lookup in a written part or in another one
    for (int unsigned round = 0; round < 64; round++) begin
      int unsigned first;
      int unsigned second;
      int unsigned row;
      first = $urandom_range(NUM_BANKS - 1, 0);
      second = (first + 1 + $urandom_range(NUM_BANKS - 2, 0)) % NUM_BANKS;
      row = $urandom_range(BANK_ENTRIES - 1, 0);
      stage_write(first, row, random_action());
      write_step();
      step(1'b1, 1'b1, round % 2 == 0 ? entry_of(first, row) : entry_of(second, row));
      stage_write(second, row, random_action());
      stage_write(first, BANK_ENTRIES - 1 - row, random_action());
      write_step();
      step(1'b1, 1'b1, entry_of(second, row));
      step(1'b1, 1'b1, entry_of(first, row));
      step(1'b1, 1'b1, entry_of(first, BANK_ENTRIES - 1 - row));
    end

    // random lookups and write slots, reset once in mid-traffic
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      int unsigned kind;
      kind = $urandom_range(15, 0);
      if (kind == 0) begin
        random_slot();
      end else if (kind == 1) begin
        step(1'b1, 1'b1, 32'(last_written));
      end else if (kind < 13) begin
        step(1'b1, kind < 10, $urandom_range(NUM_ENTRIES - 1, 0));
      end else begin
        step(1'b0, 1'b0, 0);
      end
      if (index == RandomCycles / 2) apply_reset();
    end
    repeat (FetchLatency + 1) step(1'b0, 1'b0, 0);

    if (results_checked < RandomCycles / 2 || hits_checked < RandomCycles / 3) begin
      $fatal(1, "too few results checked: %0d results, %0d hits", results_checked, hits_checked);
    end
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (part_hits[bank] < RandomCycles / (4 * NUM_BANKS)) begin
        $fatal(1, "only %0d hits checked in part %0d", part_hits[bank], bank);
      end
    end
    $display("%0d results checked, %0d of them hits", results_checked, hits_checked);
    $display("%0d write slots, %0d of them in every part", slot_writes, full_slots);
    $display("PASS action_fetch");
    $finish;
  end

endmodule
