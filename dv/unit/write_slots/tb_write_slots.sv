module tb_write_slots;

  import ila_pkg::*;

  localparam logic [31:0] Seed = 32'h51a7_0b2d;
  localparam int NumSets = 2;
  localparam int ProductSpacing = WRITE_SPACING;
  localparam int ShortSpacing = 4;
  // grant to bank stage: the arbiter's slot register, then the key stages
  localparam int BankDelay = 1 + KEY_STAGES;
  localparam int ActionDelay = ACTION_STAGES;
  // extra cycles a random marker delay may add to the delays of the top
  localparam int DelaySpread = 4;
  localparam int StallCycles = 200;
  localparam int WatchdogCycles = 60000;

  typedef struct packed {
    logic [BANK_ADDR_W-1:0] row;
    tern_t                  pattern;
    logic [ACTION_W-1:0]    action;
  } entry_t;

  // a granted slot as the engine loaded it, fired later at both stages
  typedef struct {
    logic                 set;
    logic [NUM_BANKS-1:0] banks;
    entry_t               entries[NUM_BANKS];
  } slot_t;

  typedef enum {
    ENGINE_LOAD,
    ENGINE_REQUEST
  } engine_state_e;

  logic clk;
  logic rst_n;

  logic load_valid;
  logic load_ready;
  slot_load_t load;
  logic slot_valid;
  logic slot_ready;
  logic write_valid;
  logic write_ready;
  slot_marker_t write;
  logic bank_marker_valid;
  slot_marker_t bank_marker;
  logic [NUM_BANKS-1:0] bank_write_valid;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_write_row;
  tern_t [NUM_BANKS-1:0] bank_write_pattern;
  logic action_marker_valid;
  slot_marker_t action_marker;
  logic [NUM_BANKS-1:0] action_write_valid;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] action_write_row;
  logic [NUM_BANKS-1:0][ACTION_W-1:0] action_write_action;

  ila_write_slots u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .load_valid_i         (load_valid),
      .load_ready_o         (load_ready),
      .load_i               (load),
      .slot_valid_i         (slot_valid),
      .slot_ready_o         (slot_ready),
      .write_valid_o        (write_valid),
      .write_ready_i        (write_ready),
      .write_o              (write),
      .bank_marker_valid_i  (bank_marker_valid),
      .bank_marker_i        (bank_marker),
      .bank_write_valid_o   (bank_write_valid),
      .bank_write_row_o     (bank_write_row),
      .bank_write_pattern_o (bank_write_pattern),
      .action_marker_valid_i(action_marker_valid),
      .action_marker_i      (action_marker),
      .action_write_valid_o (action_write_valid),
      .action_write_row_o   (action_write_row),
      .action_write_action_o(action_write_action)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // phase settings
  int spacing;
  int slot_size;
  int load_gap_rate;
  int request_gap_rate;
  int withhold_rate;
  bit random_delays;

  // engine side: the slot being loaded and its loads
  logic [31:0] rng;
  int cycle;
  engine_state_e engine_state;
  slot_load_t loads[$];
  slot_t engine_slot;
  bit load_offered;
  bit request_gap;
  bit engine_paused;

  // reference model of the two sets
  logic model_fill;
  bit model_busy[NumSets];
  logic [NUM_BANKS-1:0] model_mask[NumSets];

  // markers in flight, by the cycle in which they reach each stage
  slot_t bank_due[int];
  slot_t action_due[int];

  // statistics
  int last_grant;
  int grants;
  int phase_grants;
  int phase_start;
  int size_count[NUM_BANKS+1];
  int bank_firings;
  int action_firings;
  int loads_under_flight;
  int both_in_flight;
  int spaced_pairs;
  int earliest_markers;
  int waited;
  int resets;
  int dropped_slots;
  int dropped_after_bank;
  bit took_load;
  bit took_grant;
  bit bank_fires;
  bit action_fires;

  function automatic logic [31:0] draw();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int percent);
    return int'(draw() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(draw() % (high - low + 1));
  endfunction

  function automatic tern_t random_pattern();
    tern_t value;
    for (int word = 0; word < $bits(tern_t) / 32 + 1; word++) begin
      value = (value << 32) | $bits(tern_t)'(draw());
    end
    return value;
  endfunction

  // The next slot as the update engine forms it: consecutive positions of a region of b banks
  // from first bank f, position p at bank f + (q mod b) and row q / b with q = p - 1024 f.
  task automatic new_slot();
    int banks;
    int first;
    int count;
    int start;
    count = (slot_size > 0) ? slot_size : pick(1, NUM_BANKS);
    banks = pick(count, NUM_BANKS);
    first = pick(0, NUM_BANKS - banks);
    start = pick(BANK_ENTRIES * first, BANK_ENTRIES * (first + banks) - count);
    loads.delete();
    for (int index = 0; index < count; index++) begin
      slot_load_t value;
      int offset;
      offset = start + index - BANK_ENTRIES * first;
      value.bank = BANK_SEL_W'(first + offset % banks);
      value.row = BANK_ADDR_W'(offset / banks);
      value.pattern = random_pattern();
      value.action = {draw(), draw()};
      loads.push_back(value);
    end
    engine_slot.banks = '0;
    engine_state = ENGINE_LOAD;
    load_offered = 1'b0;
  endtask

  // Marker delays as in the top, or drawn up to DelaySpread cycles beyond them. A marker is
  // driven a cycle before it fires, so a bank firing comes two cycles after the grant at the
  // earliest.
  task automatic schedule(slot_t slot);
    int bank_at;
    int action_at;
    bank_at = cycle + BankDelay;
    if (random_delays) bank_at = cycle + pick(2, BankDelay + DelaySpread);
    while (bank_due.exists(bank_at)) bank_at++;
    if (bank_at == cycle + 2) earliest_markers++;
    action_at = bank_at + ActionDelay;
    if (random_delays) action_at = bank_at + pick(1, ActionDelay + DelaySpread);
    while (action_due.exists(action_at)) action_at++;
    bank_due[bank_at] = slot;
    action_due[action_at] = slot;
  endtask

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  task automatic clear_model();
    model_fill = 1'b0;
    for (int set = 0; set < NumSets; set++) begin
      model_busy[set] = 1'b0;
      model_mask[set] = '0;
    end
    bank_due.delete();
    action_due.delete();
    last_grant = -1000;
    waited = 0;
  endtask

  task automatic start_phase(string name, int phase_spacing, int size, int load_gaps,
                             int request_gaps, int withholds, bit random_marker_delays);
    $display("cycle %0d: phase %s", cycle, name);
    spacing = phase_spacing;
    slot_size = size;
    load_gap_rate = load_gaps;
    request_gap_rate = request_gaps;
    withhold_rate = withholds;
    random_delays = random_marker_delays;
    phase_grants = 0;
    phase_start = cycle;
    spaced_pairs = 0;
  endtask

  task automatic check_firing();
    slot_t slot;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!bank_fires && bank_write_valid[bank]) begin
        $fatal(1, "cycle %0d: bank %0d written with no marker", cycle, bank);
      end
      if (!action_fires && action_write_valid[bank]) begin
        $fatal(1, "cycle %0d: action part %0d written with no marker", cycle, bank);
      end
    end
    if (bank_fires) begin
      slot = bank_due[cycle];
      if (bank_write_valid !== slot.banks) begin
        $fatal(1, "cycle %0d: bank writes %b, expected %b", cycle, bank_write_valid, slot.banks);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (slot.banks[bank] && (bank_write_row[bank] !== slot.entries[bank].row ||
                                 bank_write_pattern[bank] !== slot.entries[bank].pattern)) begin
          $fatal(1, "cycle %0d: bank %0d written at row %0d, expected row %0d or another pattern",
                 cycle, bank, bank_write_row[bank], slot.entries[bank].row);
        end
      end
      bank_firings++;
    end
    if (action_fires) begin
      slot = action_due[cycle];
      if (action_write_valid !== slot.banks) begin
        $fatal(1, "cycle %0d: action writes %b, expected %b", cycle, action_write_valid,
               slot.banks);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (slot.banks[bank] && (action_write_row[bank] !== slot.entries[bank].row ||
                                 action_write_action[bank] !== slot.entries[bank].action)) begin
          $fatal(1, "cycle %0d: action part %0d written at row %0d with %h, expected row %0d, %h",
                 cycle, bank, action_write_row[bank], action_write_action[bank],
                 slot.entries[bank].row, slot.entries[bank].action);
        end
      end
      action_firings++;
    end
  endtask

  // one clock cycle: inputs are driven after the falling edge and judged before the rising edge
  task automatic step();
    bit   expect_load_ready;
    bit   expect_write_valid;
    bit   fired_action;
    logic fired_set;

    @(negedge clk);
    cycle++;

    // markers firing now, and those driven for the next cycle
    bank_fires = bank_due.exists(cycle);
    action_fires = action_due.exists(cycle);
    bank_marker_valid = bank_due.exists(cycle + 1);
    bank_marker = '0;
    if (bank_marker_valid)
      bank_marker = '{set: bank_due[cycle+1].set, banks: bank_due[cycle+1].banks};
    action_marker_valid = action_due.exists(cycle + 1);
    action_marker = '0;
    if (action_marker_valid) begin
      action_marker = '{set: action_due[cycle+1].set, banks: action_due[cycle+1].banks};
    end

    // engine: one load per cycle, then the slot request held until its grant
    if (engine_state == ENGINE_LOAD && !engine_paused && !load_offered && loads.size() > 0 &&
        !chance(
            load_gap_rate
        )) begin
      load_offered = 1'b1;
    end
    if (engine_state == ENGINE_REQUEST && request_gap) request_gap = chance(request_gap_rate);
    load_valid = load_offered;
    load = (loads.size() > 0) ? loads[0] : '0;
    slot_valid = (engine_state == ENGINE_REQUEST) && !request_gap;
    write_ready = 1'b0;
    #1;

    // model outputs
    expect_load_ready  = !model_busy[model_fill] && !slot_valid;
    expect_write_valid = slot_valid && !model_busy[model_fill] && model_mask[model_fill] != '0;
    if (load_ready !== expect_load_ready) begin
      $fatal(1, "cycle %0d: load ready %b, expected %b", cycle, load_ready, expect_load_ready);
    end
    if (write_valid !== expect_write_valid) begin
      $fatal(1, "cycle %0d: write valid %b, expected %b", cycle, write_valid, expect_write_valid);
    end
    if (expect_write_valid && (write.set !== model_fill || write.banks !== model_mask[model_fill]))
    begin
      $fatal(1, "cycle %0d: slot of set %0d banks %b, expected set %0d banks %b", cycle, write.set,
             write.banks, model_fill, model_mask[model_fill]);
    end
    check_firing();

    // arbiter: a grant once the spacing has run out, sometimes later
    write_ready = write_valid && (cycle - last_grant >= spacing) && !chance(withhold_rate);
    #1;
    if (slot_ready !== write_ready) begin
      $fatal(1, "cycle %0d: slot ready %b, grant %b", cycle, slot_ready, write_ready);
    end

    // transfers at the coming edge
    took_load = load_valid && load_ready;
    took_grant = write_valid && write_ready;
    fired_action = action_fires;
    fired_set = action_fires ? action_due[cycle].set : 1'b0;
    if (took_load) begin
      if (model_mask[model_fill][load.bank]) begin
        $fatal(1, "cycle %0d: engine loaded bank %0d twice", cycle, load.bank);
      end
      if (model_busy[!model_fill]) loads_under_flight++;
      model_mask[model_fill][load.bank] = 1'b1;
      engine_slot.banks[load.bank] = 1'b1;
      engine_slot.entries[load.bank] = '{
          row: load.row,
          pattern: load.pattern,
          action: load.action
      };
      void'(loads.pop_front());
      load_offered = 1'b0;
      if (loads.size() == 0) begin
        engine_state = ENGINE_REQUEST;
        request_gap  = chance(request_gap_rate);
      end
    end
    if (took_grant) begin
      if (cycle - last_grant == ProductSpacing) spaced_pairs++;
      engine_slot.set = model_fill;
      schedule(engine_slot);
      size_count[$countones(engine_slot.banks)]++;
      model_busy[model_fill] = 1'b1;
      model_fill = !model_fill;
      last_grant = cycle;
      grants++;
      phase_grants++;
      waited = 0;
      new_slot();
    end else if (slot_valid) begin
      waited++;
      if (waited > StallCycles) $fatal(1, "cycle %0d: slot request not granted", cycle);
    end
    if (fired_action) begin
      model_busy[fired_set] = 1'b0;
      model_mask[fired_set] = '0;
      action_due.delete(cycle);
    end
    if (bank_fires) bank_due.delete(cycle);
    if (model_busy[0] && model_busy[1]) both_in_flight++;
  endtask

  task automatic run_slots(int count);
    int target;
    target = grants + count;
    while (grants < target) step();
  endtask

  // no new loads until the open request is granted and its markers have fired
  task automatic drain();
    int cycles;
    engine_paused = 1'b1;
    cycles = 0;
    while (engine_state == ENGINE_REQUEST || load_offered || bank_due.size() > 0 ||
           action_due.size() > 0) begin
      step();
      cycles++;
      if (cycles > StallCycles) $fatal(1, "cycle %0d: drain did not finish", cycle);
    end
    engine_paused = 1'b0;
  endtask

  // Reset is asserted in the middle of a cycle and released just after a rising edge, as the
  // reset synchronizer does. The marker delays of the top are reset with the block, so the
  // markers in flight are dropped here too.
  task automatic apply_reset(int low_cycles);
    @(negedge clk);
    cycle++;
    #2;
    rst_n = 1'b0;
    load_valid = 1'b0;
    slot_valid = 1'b0;
    write_ready = 1'b0;
    bank_marker_valid = 1'b0;
    action_marker_valid = 1'b0;
    #1;
    for (int index = 0; index < low_cycles; index++) begin
      if (load_ready !== 1'b0 || write_valid !== 1'b0 || slot_ready !== 1'b0) begin
        $fatal(1, "cycle %0d: a handshake is open in reset", cycle);
      end
      if (bank_write_valid !== '0 || action_write_valid !== '0) begin
        $fatal(1, "cycle %0d: a write fires in reset", cycle);
      end
      @(negedge clk);
      cycle++;
    end
    dropped_slots += action_due.size();
    dropped_after_bank += action_due.size() - bank_due.size();
    clear_model();
    new_slot();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets++;
  endtask

  // stop the engine after a given number of loads of a fresh slot
  task automatic load_only(int count);
    while (engine_state == ENGINE_LOAD && loads.size() > 0 && count > 0) begin
      step();
      if (took_load) count--;
    end
  endtask

  task automatic expect_quiet(int cycles);
    engine_paused = 1'b1;
    for (int index = 0; index < cycles; index++) begin
      step();
      if (bank_write_valid != '0 || action_write_valid != '0) begin
        $fatal(1, "cycle %0d: a write fired after reset", cycle);
      end
    end
    engine_paused = 1'b0;
  endtask

  initial begin
    rng = Seed;
    cycle = 0;
    grants = 0;
    bank_firings = 0;
    action_firings = 0;
    loads_under_flight = 0;
    both_in_flight = 0;
    earliest_markers = 0;
    resets = 0;
    dropped_slots = 0;
    dropped_after_bank = 0;
    for (int size = 0; size <= NUM_BANKS; size++) size_count[size] = 0;
    rst_n = 1'b0;
    load_valid = 1'b0;
    load = '0;
    slot_valid = 1'b0;
    write_ready = 1'b0;
    bank_marker_valid = 1'b0;
    bank_marker = '0;
    action_marker_valid = 1'b0;
    action_marker = '0;
    request_gap = 1'b0;
    engine_paused = 1'b0;
    start_phase("reset", ProductSpacing, 0, 0, 0, 0, 1'b0);
    apply_reset(4);

    // random slot sizes, load gaps and grant delays
    start_phase("random", ProductSpacing, 0, 30, 30, 30, 1'b0);
    run_slots(300);

    // full slots back to back: the second set is loaded while the first is in flight, so every
    // grant follows the one before it at exactly the product spacing
    start_phase("full slots at spacing 16", ProductSpacing, NUM_BANKS, 0, 0, 0, 1'b0);
    run_slots(2);
    phase_grants = 0;
    spaced_pairs = 0;
    run_slots(200);
    if (spaced_pairs != phase_grants) begin
      $fatal(1, "%0d of %0d grants at exactly %0d cycles", spaced_pairs, phase_grants,
             ProductSpacing);
    end
    $display("  %0d grants, each %0d cycles after the one before", phase_grants, ProductSpacing);

    start_phase("back to back at spacing 16", ProductSpacing, 0, 0, 0, 0, 1'b0);
    run_slots(300);

    // at the short spacing both sets are granted and waiting for their markers at once
    start_phase("back to back at spacing 4", ShortSpacing, 0, 0, 0, 0, 1'b0);
    run_slots(400);
    start_phase("full slots at spacing 4", ShortSpacing, NUM_BANKS, 0, 0, 0, 1'b0);
    run_slots(200);
    $display("  %0d grants in %0d cycles", phase_grants, cycle - phase_start);

    // random marker delays at both spacings
    start_phase("random delays at spacing 16", ProductSpacing, 0, 10, 10, 10, 1'b1);
    run_slots(300);
    start_phase("random delays at spacing 4", ShortSpacing, 0, 0, 0, 10, 1'b1);
    run_slots(400);
    drain();

    // reset with a fill set partly loaded: the next slot carries only its own banks
    start_phase("reset while loading", ProductSpacing, 5, 0, 0, 0, 1'b0);
    new_slot();
    load_only(3);
    apply_reset(2);
    expect_quiet(1);
    start_phase("after reset", ProductSpacing, 2, 0, 0, 0, 1'b0);
    new_slot();
    run_slots(3);
    drain();

    // reset between a grant and its bank firing, and between the two firings
    for (int delay = 1; delay < BankDelay + ActionDelay; delay++) begin
      start_phase($sformatf("reset %0d cycles after a grant", delay), ProductSpacing, 0, 0, 0, 0,
                  1'b0);
      run_slots(1 + delay % 2);
      engine_paused = 1'b1;
      repeat (delay - 1) step();
      engine_paused = 1'b0;
      apply_reset(1 + delay % 3);
      expect_quiet(BankDelay + ActionDelay + 2);
      start_phase("after reset", ProductSpacing, 0, 20, 20, 20, 1'b0);
      new_slot();
      run_slots(4);
    end

    // mixed traffic to close
    start_phase("random after resets", ShortSpacing, 0, 20, 20, 20, 1'b1);
    run_slots(300);
    drain();

    for (int size = 1; size <= NUM_BANKS; size++) begin
      if (size_count[size] == 0) $fatal(1, "no slot of %0d banks", size);
    end
    if (both_in_flight == 0) $fatal(1, "the two sets were never in flight together");
    if (loads_under_flight == 0) $fatal(1, "no load while the other set was in flight");
    // markers right after their grant
    if (earliest_markers == 0) $fatal(1, "no bank marker in the cycle after its grant");
    if (bank_firings != action_firings + dropped_after_bank ||
        grants != action_firings + dropped_slots) begin
      $fatal(1, "%0d slots, %0d bank firings, %0d action firings, %0d and %0d dropped by reset",
             grants, bank_firings, action_firings, dropped_slots, dropped_after_bank);
    end
    $display("write_slots: %0d slots, %0d fired at both stages, %0d resets dropped %0d", grants,
             action_firings, resets, dropped_slots);
    for (int size = 1; size <= NUM_BANKS; size++) begin
      $display("write_slots: %0d slots of %0d banks", size_count[size], size);
    end
    $display("write_slots: %0d loads with the other set in flight, %0d cycles with both in flight",
             loads_under_flight, both_in_flight);
    $display("write_slots: %0d bank markers in the cycle after their grant", earliest_markers);
    $display("PASS write_slots");
    $finish;
  end

endmodule
