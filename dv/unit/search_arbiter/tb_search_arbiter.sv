module tb_search_arbiter;

  import ila_pkg::*;

  localparam logic [31:0] Seed = 32'h5eed_a4b1;
  localparam int MaxOutstanding = 15;
  localparam int CommitWindow = 8;
  localparam int ResultDelay = 14;
  localparam int Spacing = WRITE_SPACING;
  localparam int WatchdogCycles = 40000;

  logic clk;
  logic rst_n;

  logic lookup_valid;
  logic lookup_ready;
  lookup_t lookup;
  logic write_valid;
  logic write_ready;
  slot_marker_t write;
  logic commit_valid;
  logic commit_ready;
  commit_t commit;
  logic commit_hold;
  logic result_taken;
  logic slot_lookup_valid;
  lookup_t slot_lookup;
  logic slot_write_valid;
  slot_marker_t slot_write;
  logic slot_commit_valid;
  commit_t slot_commit;
  logic lookup_accepted;
  logic commit_inflight;

  ila_search_arbiter u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lookup_valid_i     (lookup_valid),
      .lookup_ready_o     (lookup_ready),
      .lookup_i           (lookup),
      .write_valid_i      (write_valid),
      .write_ready_o      (write_ready),
      .write_i            (write),
      .commit_valid_i     (commit_valid),
      .commit_ready_o     (commit_ready),
      .commit_i           (commit),
      .commit_hold_i      (commit_hold),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // traffic settings, in percent per cycle
  int lookup_rate;
  int write_rate;
  int commit_rate;
  int sink_rate;
  int hold_rate;
  bit writes_forever;
  bit hold_as_write;

  // source and sink state
  logic [31:0] rng;
  int cycle;
  int lookup_seq;
  int write_seq;
  int commit_seq;
  bit lookup_offered;
  lookup_t lookup_payload;
  int writes_pending;
  bit write_offered;
  slot_marker_t write_payload;
  int write_wait;
  bit commit_offered;
  commit_t commit_payload;
  bit hold_waiting;
  int hold_run;
  int hold_gap;
  int results[$];

  // reference state
  int outstanding;
  int last_write;
  int last_commit;
  bit expect_lookup_valid;
  lookup_t expect_lookup;
  bit expect_write_valid;
  slot_marker_t expect_write;
  bit expect_commit_valid;
  commit_t expect_commit;

  // per-cycle outcome and statistics
  bit took_lookup;
  bit took_write;
  bit took_commit;
  int phase_cycles;
  int phase_lookups;
  int phase_writes;
  int phase_max_outstanding;
  int phase_limited_cycles;
  int total_lookups;
  int total_writes;
  int full_writes;
  int single_writes;
  int total_commits;
  int shared_commit_slots;
  int held_commit_cycles;
  int phase_held;
  int phase_holds;
  int phase_longest_hold;
  int resets;

  function automatic logic [31:0] draw();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int percent);
    return int'(draw() % 100) < percent;
  endfunction

  function automatic lookup_t new_lookup();
    lookup_t value;
    for (int word = 0; word < FV_W / 32; word++) value.fields[32*word+:32] = draw();
    value.tag = lookup_seq;
    value.profile = PROFILE_W'(draw());
    lookup_seq++;
    return value;
  endfunction

  // slot markers alternate between the two sets, so a stale payload never matches, and name a
  // run of one to NUM_BANKS banks from a random first bank
  function automatic slot_marker_t new_write();
    slot_marker_t value;
    int first;
    int count;
    first = int'(draw() % NUM_BANKS);
    count = 1 + int'(draw() % (NUM_BANKS - first));
    value.set = write_seq[0];
    value.banks = '0;
    for (int bank = first; bank < first + count; bank++) value.banks[bank] = 1'b1;
    write_seq++;
    return value;
  endfunction

  function automatic commit_t new_commit();
    commit_t value;
    value = $bits(commit_t)'({draw(), draw()});
    value.set.lo = ENTRY_W'(commit_seq);
    commit_seq++;
    return value;
  endfunction

  // watchdog
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  task automatic clear_reference();
    outstanding = 0;
    last_write  = -1;
    last_commit = -1;
    results.delete();
    writes_pending = 0;
    write_offered = 1'b0;
    commit_offered = 1'b0;
    hold_waiting = 1'b0;
    hold_run = 0;
    hold_gap = 0;
    expect_lookup_valid = 1'b0;
    expect_write_valid = 1'b0;
    expect_commit_valid = 1'b0;
  endtask

  task automatic start_phase(string name, int lookups, int writes, int commits, int sink,
                             bit forever_writes, int holds = 0, bit holds_as_writes = 1'b0);
    $display("cycle %0d: phase %s", cycle, name);
    lookup_rate = lookups;
    write_rate = writes;
    commit_rate = commits;
    sink_rate = sink;
    writes_forever = forever_writes;
    hold_rate = holds;
    hold_as_write = holds_as_writes;
    phase_cycles = 0;
    phase_lookups = 0;
    phase_writes = 0;
    phase_max_outstanding = 0;
    phase_limited_cycles = 0;
    phase_held = 0;
    phase_holds = 0;
    phase_longest_hold = 0;
  endtask

  task automatic check_slots();
    if (slot_lookup_valid !== expect_lookup_valid) begin
      $fatal(1, "cycle %0d: slot lookup valid %b, expected %b", cycle, slot_lookup_valid,
             expect_lookup_valid);
    end
    if (expect_lookup_valid && slot_lookup !== expect_lookup) begin
      $fatal(1, "cycle %0d: slot lookup tag %0d, expected %0d", cycle, slot_lookup.tag,
             expect_lookup.tag);
    end
    if (slot_write_valid !== expect_write_valid) begin
      $fatal(1, "cycle %0d: slot write valid %b, expected %b", cycle, slot_write_valid,
             expect_write_valid);
    end
    if (expect_write_valid && slot_write !== expect_write) begin
      $fatal(1, "cycle %0d: slot write set %0d banks %b, expected set %0d banks %b", cycle,
             slot_write.set, slot_write.banks, expect_write.set, expect_write.banks);
    end
    if (slot_commit_valid !== expect_commit_valid) begin
      $fatal(1, "cycle %0d: slot commit valid %b, expected %b", cycle, slot_commit_valid,
             expect_commit_valid);
    end
    if (expect_commit_valid && slot_commit !== expect_commit) begin
      $fatal(1, "cycle %0d: slot commit %h, expected %h", cycle, slot_commit, expect_commit);
    end
  endtask

  // one clock cycle: inputs are driven after the falling edge and judged before the rising edge
  task automatic step();
    bit result_offered;
    bit sink_ready;
    bit expect_write_ready;
    bit expect_lookup_ready;
    bit expect_inflight;
    bit held_ready;

    @(negedge clk);
    cycle++;
    phase_cycles++;
    check_slots();

    // sources
    if (!lookup_offered && chance(lookup_rate)) begin
      lookup_offered = 1'b1;
      lookup_payload = new_lookup();
    end
    if (writes_forever) begin
      if (writes_pending == 0) writes_pending = 1;
    end else if (chance(write_rate)) begin
      writes_pending++;
    end
    if (!write_offered && writes_pending > 0) begin
      write_offered = 1'b1;
      write_payload = new_write();
      write_wait = 0;
    end
    if (!commit_offered && chance(commit_rate)) begin
      commit_offered = 1'b1;
      commit_payload = new_commit();
    end

    // commit hold, either random or as the register block drives it for a waiting profile write,
    // which is released in the first cycle with no commit change in flight and can rise again two
    // cycles later at the earliest, after the write response
    if (hold_as_write) begin
      if (hold_gap > 0) hold_gap--;
      else if (!hold_waiting && chance(hold_rate)) hold_waiting = 1'b1;
    end else begin
      hold_waiting = chance(hold_rate);
    end

    // result port, each result is offered from its due cycle in acceptance order
    result_offered = results.size() > 0 && results[0] <= cycle;
    sink_ready = chance(sink_rate);

    lookup_valid = lookup_offered;
    lookup = lookup_payload;
    write_valid = write_offered;
    write = write_payload;
    commit_valid = commit_offered;
    commit = commit_payload;
    commit_hold = hold_waiting;
    result_taken = result_offered && sink_ready;
    #1;

    // reference handshakes
    expect_write_ready = write_offered && (last_write < 0 || cycle - last_write >= Spacing);
    expect_lookup_ready = outstanding < MaxOutstanding && !expect_write_ready;
    expect_inflight = last_commit >= 0 && cycle - last_commit >= 1 &&
        cycle - last_commit <= CommitWindow;
    if (write_ready !== expect_write_ready) begin
      $fatal(1, "cycle %0d: write ready %b, expected %b", cycle, write_ready, expect_write_ready);
    end
    if (lookup_ready !== expect_lookup_ready) begin
      $fatal(1, "cycle %0d: lookup ready %b, expected %b (outstanding %0d)", cycle, lookup_ready,
             expect_lookup_ready, outstanding);
    end
    if (commit_ready !== !commit_hold) begin
      $fatal(1, "cycle %0d: commit ready %b under hold %b", cycle, commit_ready, commit_hold);
    end
    if (commit_inflight !== expect_inflight) begin
      $fatal(1, "cycle %0d: commit inflight %b, expected %b", cycle, commit_inflight,
             expect_inflight);
    end

    // a hold of CommitWindow cycles drains every commit change accepted before it
    hold_run = commit_hold ? hold_run + 1 : 0;
    if (hold_run > CommitWindow && commit_inflight) begin
      $fatal(1, "cycle %0d: commit inflight after %0d cycles of hold", cycle, hold_run - 1);
    end

    // lookup ready must not follow lookup valid or a result transfer within the cycle
    held_ready   = lookup_ready;
    lookup_valid = !lookup_valid;
    result_taken = !result_taken;
    #1;
    if (lookup_ready !== held_ready) begin
      $fatal(1, "cycle %0d: lookup ready follows lookup valid or result taken", cycle);
    end
    lookup_valid = lookup_offered;
    result_taken = result_offered && sink_ready;
    #1;

    took_lookup = lookup_offered && lookup_ready;
    took_write  = write_offered && write_ready;
    took_commit = commit_offered && commit_ready;
    if (lookup_accepted !== took_lookup) begin
      $fatal(1, "cycle %0d: lookup accepted %b, expected %b", cycle, lookup_accepted, took_lookup);
    end

    // expectations for the slot registers
    expect_lookup_valid = took_lookup;
    expect_lookup = lookup_payload;
    expect_write_valid = took_write;
    expect_write = write_payload;
    expect_commit_valid = took_commit;
    expect_commit = commit_payload;

    if (took_lookup) begin
      results.push_back(cycle + ResultDelay);
      lookup_offered = 1'b0;
      phase_lookups++;
      total_lookups++;
    end
    if (took_write) begin
      if (last_write >= 0 && cycle - last_write < Spacing) begin
        $fatal(1, "cycle %0d: write slots %0d cycles apart", cycle, cycle - last_write);
      end
      last_write = cycle;
      if (write_payload.banks == '1) full_writes++;
      if ($onehot(write_payload.banks)) single_writes++;
      writes_pending--;
      write_offered = 1'b0;
      phase_writes++;
      total_writes++;
    end else if (write_offered) begin
      write_wait++;
      if (write_wait >= Spacing) $fatal(1, "cycle %0d: write waited %0d cycles", cycle, write_wait);
    end
    if (took_commit) begin
      last_commit = cycle;
      commit_offered = 1'b0;
      total_commits++;
      if (took_lookup || took_write) shared_commit_slots++;
    end else if (commit_offered) begin
      held_commit_cycles++;
      phase_held++;
    end

    // a waiting write ends when nothing is in flight, and it must not wait longer than the window
    // and the cycle in which it rose
    if (hold_as_write && hold_waiting && !commit_inflight) begin
      hold_waiting = 1'b0;
      hold_gap = 2;
      phase_holds++;
      if (hold_run > phase_longest_hold) phase_longest_hold = hold_run;
    end
    if (hold_as_write && hold_run > CommitWindow + 1) begin
      $fatal(1, "cycle %0d: hold waited %0d cycles", cycle, hold_run);
    end
    if (result_taken) void'(results.pop_front());
    outstanding += int'(took_lookup) - int'(result_taken);
    if (outstanding > MaxOutstanding) $fatal(1, "cycle %0d: %0d outstanding", cycle, outstanding);
    if (outstanding > phase_max_outstanding) phase_max_outstanding = outstanding;
    if (lookup_offered && !lookup_ready && !write_ready) phase_limited_cycles++;
  endtask

  // reset asserted in the middle of a cycle and released just after a rising edge, as the
  // reset synchronizer does
  task automatic apply_reset(int low_cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    for (int index = 0; index < low_cycles; index++) begin
      if (lookup_ready !== 1'b0 || write_ready !== 1'b0 || commit_ready !== 1'b0) begin
        $fatal(1, "cycle %0d: a ready is high in reset", cycle);
      end
      if (slot_lookup_valid || slot_write_valid || slot_commit_valid || commit_inflight ||
          lookup_accepted) begin
        $fatal(1, "cycle %0d: a valid is high in reset", cycle);
      end
      write_valid  = 1'b0;
      commit_valid = 1'b0;
      result_taken = 1'b0;
      @(negedge clk);
      cycle++;
    end
    clear_reference();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  initial begin
    rng = Seed;
    cycle = 0;
    lookup_seq = 0;
    write_seq = 0;
    commit_seq = 0;
    lookup_offered = 1'b0;
    lookup_payload = new_lookup();
    write_payload = new_write();
    total_lookups = 0;
    total_writes = 0;
    full_writes = 0;
    single_writes = 0;
    total_commits = 0;
    shared_commit_slots = 0;
    resets = 0;
    lookup_valid = 1'b0;
    lookup = lookup_payload;
    write_valid = 1'b0;
    write = write_payload;
    commit_valid = 1'b0;
    commit = '0;
    commit_hold = 1'b0;
    held_commit_cycles = 0;
    result_taken = 1'b0;
    rst_n = 1'b0;
    clear_reference();
    start_phase("reset", 0, 0, 0, 100, 1'b0);
    apply_reset(4);

    // mixed traffic
    start_phase("random", 70, 4, 20, 80, 1'b0);
    run(3000);

    // commit changes held in random cycles
    start_phase("random hold", 70, 4, 60, 80, 1'b0, 30);
    run(2000);

    // a commit change offered in every cycle and held for waiting profile writes: each wait ends
    // nine cycles after the last accepted commit change, and commit changes resume after it
    start_phase("write holds", 70, 4, 100, 80, 1'b0, 20, 1'b1);
    run(3000);
    if (phase_holds < 100 || phase_longest_hold != CommitWindow + 1 ||
        phase_held > phase_cycles * 3 / 4) begin
      $fatal(1, "write holds phase: %0d holds, longest %0d cycles, %0d of %0d cycles held",
             phase_holds, phase_longest_hold, phase_held, phase_cycles);
    end
    $display("  %0d holds, longest %0d cycles, a commit change held in %0d of %0d cycles",
             phase_holds, phase_longest_hold, phase_held, phase_cycles);

    // writes waiting without end under a lookup every cycle: exactly one of the two each cycle
    start_phase("saturated", 100, 0, 30, 100, 1'b1);
    run(2);
    for (int index = 0; index < 1600; index++) begin
      step();
      if (took_lookup == took_write) begin
        $fatal(1, "cycle %0d: lookup %b and write %b in one slot", cycle, took_lookup, took_write);
      end
      if (took_write && cycle - last_write != 0) $fatal(1, "cycle %0d: write bookkeeping", cycle);
    end
    if (phase_writes * Spacing < phase_cycles - Spacing || phase_lookups * Spacing <
        (Spacing - 1) * (phase_cycles - Spacing)) begin
      $fatal(1, "saturated phase: %0d lookups and %0d writes in %0d cycles", phase_lookups,
             phase_writes, phase_cycles);
    end
    $display("  %0d lookups and %0d writes in %0d cycles", phase_lookups, phase_writes,
             phase_cycles);

    // stalled result port: intake stops at the limit
    start_phase("stalled", 100, 0, 10, 0, 1'b0);
    run(100);
    if (phase_max_outstanding != MaxOutstanding || outstanding != MaxOutstanding) begin
      $fatal(1, "stalled phase: %0d outstanding at most", phase_max_outstanding);
    end
    if (phase_limited_cycles < 100 - MaxOutstanding - 2) begin
      $fatal(1, "stalled phase: only %0d cycles held at the limit", phase_limited_cycles);
    end
    $display("  %0d outstanding, %0d cycles held at the limit", outstanding, phase_limited_cycles);

    // stalling result port with writes waiting: writes still progress
    start_phase("stalling", 100, 0, 20, 40, 1'b1);
    run(1600);
    if (phase_max_outstanding != MaxOutstanding || phase_writes < phase_cycles / Spacing - 1) begin
      $fatal(1, "stalling phase: %0d writes in %0d cycles, %0d outstanding at most", phase_writes,
             phase_cycles, phase_max_outstanding);
    end
    $display("  %0d lookups and %0d writes in %0d cycles", phase_lookups, phase_writes,
             phase_cycles);

    // reset with lookups, writes and commits in flight
    start_phase("before reset", 90, 10, 40, 30, 1'b0);
    run(211);
    if (outstanding == 0 || results.size() == 0) $fatal(1, "nothing in flight before the reset");
    apply_reset(3);

    // the first write after reset takes the first cycle
    start_phase("after reset", 100, 0, 20, 100, 1'b1);
    step();
    if (!took_write) $fatal(1, "cycle %0d: first write after reset was held", cycle);
    run(400);

    start_phase("random after reset", 60, 5, 25, 70, 1'b0, 10, 1'b1);
    run(2000);

    // a reset cycle with nothing offered, then idle running
    start_phase("idle", 0, 0, 0, 100, 1'b0);
    run(50);

    if (shared_commit_slots == 0) $fatal(1, "no commit shared a slot with a lookup or write");
    if (full_writes == 0 || single_writes == 0) begin
      $fatal(1, "%0d slots of every bank and %0d of one bank", full_writes, single_writes);
    end
    $display(
        "search_arbiter: %0d lookups, %0d writes, %0d commits (%0d sharing a slot), %0d resets",
        total_lookups, total_writes, total_commits, shared_commit_slots, resets);
    $display("search_arbiter: %0d cycles with a commit change held", held_commit_cycles);
    $display("search_arbiter: %0d slots of every bank, %0d of one bank", full_writes,
             single_writes);
    $display("PASS search_arbiter");
    $finish;
  end

endmodule
