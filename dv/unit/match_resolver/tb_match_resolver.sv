module tb_match_resolver;

  import ila_pkg::*;

  localparam int unsigned HitsAt = 2;
  localparam int unsigned ResultAt = 7;
  localparam int unsigned VisibleAt = 4;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned RandomSlots = 40_000;
  localparam int unsigned RandomParts = 4;

  typedef logic [NUM_ENTRIES-1:0] vector_t;
  typedef logic [NUM_BANKS-1:0] banks_t;

  // priority groups of the resolver, whole banks in the reduced table
  localparam int unsigned Group = (BANK_ENTRIES < 32) ? BANK_ENTRIES : 32;
  localparam int unsigned Skip = (NUM_ENTRIES < 32) ? NUM_ENTRIES : 32;

  typedef enum {
    SLOT_FIXED,
    SLOT_RANDOM,
    SLOT_RESET
  } slot_kind_e;

  typedef struct {
    slot_kind_e kind;
    logic valid;
    banks_t enables;
    vector_t hits;
    logic change_valid;
    commit_t change;
  } slot_t;

  typedef struct {
    int unsigned due;
    logic [TAG_W-1:0] tag;
    logic hit;
    logic [ENTRY_W-1:0] entry;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lookup_valid = 1'b0;
  logic [TAG_W-1:0] lookup_tag = '0;
  banks_t lookup_bank_enable = '0;
  logic commit_valid = 1'b0;
  commit_t commit = '0;
  vector_t hits = '0;
  logic result_valid;
  logic [TAG_W-1:0] result_tag;
  logic result_hit;
  logic [ENTRY_W-1:0] result_entry;

  ila_match_resolver dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lookup_valid_i      (lookup_valid),
      .lookup_tag_i        (lookup_tag),
      .lookup_bank_enable_i(lookup_bank_enable),
      .commit_valid_i      (commit_valid),
      .commit_i            (commit),
      .hits_i              (hits),
      .result_valid_o      (result_valid),
      .result_tag_o        (result_tag),
      .result_hit_o        (result_hit),
      .result_entry_o      (result_entry)
  );

  always #5 clk = ~clk;

  // reference state
  vector_t model_commit;
  vector_t model_history[VisibleAt+1];
  vector_t pending_hits[HitsAt];
  banks_t pending_searched[HitsAt];
  expect_t expected[$];
  int unsigned cycle = 0;
  int unsigned results_checked = 0;
  int unsigned hits_checked = 0;
  int unsigned next_tag = 0;


  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic vector_t range_vector(entry_range_t range);
    vector_t vector = '0;
    if (range.valid) begin
      for (int unsigned index = 32'(range.lo); index <= 32'(range.hi); index++)
      vector[index] = 1'b1;
    end
    return vector;
  endfunction

  // first committed hit, searched word by word from entry 0
  function automatic void first_hit(vector_t candidates, output logic hit,
                                    output logic [ENTRY_W-1:0] entry);
    hit   = 1'b0;
    entry = '0;
    for (int unsigned index = 0; index < NUM_ENTRIES; index++) begin
      if (index % Skip == 0 && candidates[index+:Skip] == 0) begin
        index += Skip - 1;
      end else if (candidates[index]) begin
        hit   = 1'b1;
        entry = ENTRY_W'(index);
        return;
      end
    end
  endfunction

  task automatic check_outputs();
    if (expected.size() != 0 && expected[0].due == cycle) begin
      expect_t item = expected.pop_front();
      if (!result_valid) $fatal(1, "cycle %0d: result missing for tag %h", cycle, item.tag);
      if (result_tag !== item.tag || result_hit !== item.hit || result_entry !== item.entry) begin
        $fatal(1, "cycle %0d: got tag %h hit %0d entry %0d, expected tag %h hit %0d entry %0d",
               cycle, result_tag, result_hit, result_entry, item.tag, item.hit, item.entry);
      end
      results_checked++;
      if (item.hit) hits_checked++;
    end else if (result_valid) begin
      $fatal(1, "cycle %0d: unexpected result tag %h", cycle, result_tag);
    end
    if (dut.committed_q !== model_history[(cycle+1)%(VisibleAt+1)]) begin
      $fatal(1, "cycle %0d: commit vector differs from the model", cycle);
    end
  endtask

  // one cycle: check this cycle's outputs, then present this cycle's slot
  task automatic step(logic valid, banks_t enables, vector_t lookup_hits, logic change_valid,
                      commit_t change);
    @(negedge clk);
    check_outputs();

    lookup_valid = valid;
    lookup_tag = {8'($urandom_range(255, 0)), 24'(next_tag)};
    lookup_bank_enable = enables;
    commit_valid = change_valid;
    commit = change;
    hits = unsearched_hits(hits, pending_searched[HitsAt-1], pending_hits[HitsAt-1]);
    for (int unsigned stage = HitsAt - 1; stage > 0; stage--) begin
      pending_hits[stage] = pending_hits[stage-1];
      pending_searched[stage] = pending_searched[stage-1];
    end
    pending_hits[0] = lookup_hits;
    pending_searched[0] = valid ? enables : '0;

    if (valid) begin
      expect_t item;
      item.due = cycle + ResultAt;
      item.tag = lookup_tag;
      first_hit(lookup_hits & bank_mask(enables) & model_commit, item.hit, item.entry);
      expected.push_back(item);
      next_tag++;
    end
    if (change_valid) begin
      model_commit = (model_commit & ~range_vector(change.clr)) | range_vector(change.set);
    end
    model_history[cycle%(VisibleAt+1)] = model_commit;
    cycle++;
  endtask

  function automatic vector_t bank_mask(banks_t enables);
    vector_t mask;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      mask[bank*BANK_ENTRIES+:BANK_ENTRIES] = {BANK_ENTRIES{enables[bank]}};
    end
    return mask;
  endfunction

  function automatic vector_t random_words();
    vector_t vector;
    logic [31:0] bits = '0;
    for (int unsigned index = 0; index < NUM_ENTRIES; index++) begin
      if (index % 32 == 0) bits = $urandom();
      vector[index] = bits[index%32];
    end
    return vector;
  endfunction

  // A bank that is not searched gives zeros, ones, random bits or its previous output, so the
  // resolver has to drop it by the lookup's bank enables alone.
  function automatic vector_t unsearched_hits(vector_t previous, banks_t searched,
                                              vector_t searched_hits);
    vector_t other;
    case ($urandom_range(
        3, 0
    ))
      0: other = '0;
      1: other = '1;
      2: other = random_words();
      default: other = previous;
    endcase
    return (searched_hits & bank_mask(searched)) | (other & ~bank_mask(searched));
  endfunction

  // stimulus is queued as slots so that a single call site drives the ports
  slot_t schedule[$];

  function automatic void region_slot(logic valid, banks_t enables, vector_t lookup_hits,
                                      logic change_valid, commit_t change);
    schedule.push_back('{SLOT_FIXED, valid, enables, lookup_hits, change_valid, change});
  endfunction

  function automatic void slot(logic valid, vector_t lookup_hits, logic change_valid,
                               commit_t change);
    region_slot(valid, '1, lookup_hits, change_valid, change);
  endfunction

  function automatic void idle(int unsigned cycles);
    repeat (cycles) slot(1'b0, '0, 1'b0, '0);
  endfunction

  function automatic void random_slots(int unsigned count);
    repeat (count) schedule.push_back('{SLOT_RANDOM, 1'b0, '0, '0, 1'b0, '0});
  endfunction

  function automatic void reset_slot();
    schedule.push_back('{SLOT_RESET, 1'b0, '0, '0, 1'b0, '0});
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    commit_valid = 1'b0;
    hits = '0;
    lookup_bank_enable = '0;
    expected.delete();
    model_commit = '0;
    for (int unsigned stage = 0; stage <= VisibleAt; stage++) model_history[stage] = '0;
    for (int unsigned stage = 0; stage < HitsAt; stage++) begin
      pending_hits[stage] = '0;
      pending_searched[stage] = '0;
    end
    repeat (3) @(negedge clk);
    cycle += 4;
    rst_n = 1'b1;
  endtask

  function automatic entry_range_t make_range(int unsigned lo, int unsigned hi);
    entry_range_t range;
    range.valid = 1'b1;
    range.lo = ENTRY_W'(lo);
    range.hi = ENTRY_W'(hi);
    return range;
  endfunction

  function automatic commit_t set_only(int unsigned lo, int unsigned hi);
    commit_t change = '0;
    change.set = make_range(lo, hi);
    return change;
  endfunction

  function automatic commit_t clear_only(int unsigned lo, int unsigned hi);
    commit_t change = '0;
    change.clr = make_range(lo, hi);
    return change;
  endfunction

  function automatic vector_t one_hot(int unsigned index);
    vector_t vector = '0;
    vector[index] = 1'b1;
    return vector;
  endfunction

  function automatic vector_t random_vector(int unsigned density_percent);
    vector_t vector;
    for (int unsigned bit_index = 0; bit_index < NUM_ENTRIES; bit_index++) begin
      vector[bit_index] = ($urandom_range(99, 0) < density_percent);
    end
    return vector;
  endfunction

  // range shapes: single entry, inside a group, group edges, whole bank, across banks, table
  function automatic entry_range_t random_range();
    int unsigned lo;
    int unsigned hi;
    int unsigned bank = $urandom_range(NUM_BANKS - 1, 0);
    case ($urandom_range(
        8, 0
    ))
      0: begin
        lo = $urandom_range(NUM_ENTRIES - 1, 0);
        hi = lo;
      end
      1: begin
        lo = $urandom_range(NUM_ENTRIES - 1, 0);
        hi = (lo | (Group - 1));
        lo = lo + $urandom_range(hi - lo, 0);
        hi = lo + $urandom_range(hi - lo, 0);
      end
      2: begin
        lo = Group * $urandom_range(NUM_ENTRIES / Group - 1, 0);
        hi = lo + Group * $urandom_range(4, 0) + Group - 1;
        if (hi >= NUM_ENTRIES) hi = NUM_ENTRIES - 1;
      end
      3: begin
        lo = bank * BANK_ENTRIES;
        hi = lo + BANK_ENTRIES - 1;
      end
      4: begin
        lo = bank * BANK_ENTRIES + $urandom_range(BANK_ENTRIES - 1, 0);
        hi = (bank + $urandom_range(3, 1)) * BANK_ENTRIES + $urandom_range(BANK_ENTRIES - 1, 0);
        if (hi >= NUM_ENTRIES) hi = NUM_ENTRIES - 1;
      end
      5: begin
        lo = 0;
        hi = NUM_ENTRIES - 1;
      end
      6: begin
        lo = $urandom_range(NUM_ENTRIES - 1, 0);
        hi = lo + $urandom_range(63, 0);
        if (hi >= NUM_ENTRIES) hi = NUM_ENTRIES - 1;
      end
      7: begin
        lo = Group * $urandom_range(NUM_ENTRIES / Group - 1, 1) - 1;
        hi = lo + 1;
      end
      default: begin
        lo = $urandom_range(NUM_ENTRIES - 1, 0);
        hi = $urandom_range(NUM_ENTRIES - 1, 0);
        if (lo > hi) {lo, hi} = {hi, lo};
      end
    endcase
    return make_range(lo, hi);
  endfunction

  function automatic vector_t random_hits();
    vector_t vector = '0;
    case ($urandom_range(
        6, 0
    ))
      0: vector = '0;
      1: vector = one_hot($urandom_range(NUM_ENTRIES - 1, 0));
      2: repeat ($urandom_range(8, 1)) vector |= one_hot($urandom_range(NUM_ENTRIES - 1, 0));
      3: begin
        int unsigned bank = $urandom_range(NUM_BANKS - 1, 0);
        for (int unsigned index = 0; index < BANK_ENTRIES; index++) begin
          vector[bank*BANK_ENTRIES+index] = ($urandom_range(15, 0) == 0);
        end
      end
      4: vector = random_vector(2);
      5: vector = random_vector(50);
      default: vector = '1;
    endcase
    return vector;
  endfunction

  // whole table, a region of whole banks, no bank (a disabled profile) or any set of banks
  function automatic banks_t random_enables();
    banks_t enables = '0;
    int unsigned first = $urandom_range(NUM_BANKS - 1, 0);
    int unsigned last = $urandom_range(NUM_BANKS - 1, first);
    case ($urandom_range(
        7, 0
    ))
      0, 1: enables = '1;
      2, 3, 4, 5: for (int unsigned bank = first; bank <= last; bank++) enables[bank] = 1'b1;
      6: enables = '0;
      default: enables = NUM_BANKS'($urandom());
    endcase
    return enables;
  endfunction

  // committed set between roughly a fifth and four fifths of the table
  function automatic commit_t random_commit(vector_t current);
    commit_t change = '0;
    int unsigned count = $countones(current);
    int unsigned bias = (count < NUM_ENTRIES / 5) ? 3 : (count > NUM_ENTRIES * 4 / 5) ? 0 : 1;
    if ($urandom_range(3, 0) >= bias) change.clr = random_range();
    if ($urandom_range(3, 0) < bias + 1) change.set = random_range();
    return change;
  endfunction

  initial begin
    commit_t change;
    vector_t probe;

    reset_slot();

    // empty after reset
    slot(1'b1, '1, 1'b0, '0);
    idle(8);

    // directed cases need the full table
    if (NUM_ENTRIES == 8192) begin
      // priority across banks and inside a group
      slot(1'b0, '0, 1'b1, set_only(7 * BANK_ENTRIES + 5, 7 * BANK_ENTRIES + 5));
      slot(1'b0, '0, 1'b1, set_only(3 * BANK_ENTRIES + 100, 3 * BANK_ENTRIES + 100));
      slot(1'b0, '0, 1'b1, set_only(5 * BANK_ENTRIES, 5 * BANK_ENTRIES));
      idle(3);
      slot(1'b1, '1, 1'b0, '0);
      slot(1'b1, one_hot(7 * BANK_ENTRIES + 5) | one_hot(5 * BANK_ENTRIES), 1'b0, '0);
      slot(1'b1, one_hot(7 * BANK_ENTRIES + 5), 1'b0, '0);
      slot(1'b1, one_hot(7 * BANK_ENTRIES + 6), 1'b0, '0);
      slot(1'b0, '0, 1'b1, set_only(64 + 3, 64 + 3));
      slot(1'b0, '0, 1'b1, set_only(64 + 30, 64 + 30));
      idle(3);
      slot(1'b1, one_hot(64 + 30) | one_hot(64 + 3) | one_hot(3 * BANK_ENTRIES + 100), 1'b0, '0);
      slot(1'b1, one_hot(64 + 30) | one_hot(3 * BANK_ENTRIES + 100), 1'b0, '0);
      idle(8);

      // every entry alone, odd entries also with the last entry, and with a lower one of its group
      slot(1'b0, '0, 1'b1, set_only(0, NUM_ENTRIES - 1));
      idle(3);
      for (int unsigned index = 0; index < NUM_ENTRIES; index++) begin
        probe = one_hot(index);
        if (index % 2 == 1) probe |= one_hot(NUM_ENTRIES - 1);
        slot(1'b1, probe, 1'b0, '0);
        if (index % Group != 0) begin
          slot(1'b1, probe | one_hot(index - 1 - $urandom_range((index % Group) - 1, 0)), 1'b0, '0);
        end
      end
      idle(8);

      // a commit in the same slot as a lookup takes effect after it
      slot(1'b0, '0, 1'b1, clear_only(0, NUM_ENTRIES - 1));
      slot(1'b1, one_hot(2000), 1'b1, set_only(2000, 2000));
      slot(1'b1, one_hot(2000), 1'b0, '0);
      slot(1'b1, one_hot(2000), 1'b1, clear_only(2000, 2000));
      slot(1'b1, one_hot(2000), 1'b0, '0);
      change.clr = make_range(1000, 3000);
      change.set = make_range(2999, 3001);
      slot(1'b1, one_hot(1500) | one_hot(3000), 1'b1, set_only(1000, 1500));
      slot(1'b1, one_hot(1500) | one_hot(3000), 1'b1, change);
      slot(1'b1, one_hot(1500) | one_hot(3000), 1'b1, change);
      slot(1'b1, one_hot(1500) | one_hot(3000), 1'b0, '0);
      idle(8);

      // a bank outside the region is dropped even when all its committed entries hit
      slot(1'b0, '0, 1'b1, clear_only(0, NUM_ENTRIES - 1));
      slot(1'b0, '0, 1'b1, set_only(BANK_ENTRIES + 7, BANK_ENTRIES + 7));
      slot(1'b0, '0, 1'b1, set_only(5 * BANK_ENTRIES + 9, 5 * BANK_ENTRIES + 9));
      idle(3);
      region_slot(1'b1, banks_t'(8'b1111_0000), '1, 1'b0, '0);
      region_slot(1'b1, banks_t'(8'b0000_1111), '1, 1'b0, '0);
      region_slot(1'b1, banks_t'(8'b1100_0000), '1, 1'b0, '0);
      region_slot(1'b1, banks_t'(8'b0000_0000), '1, 1'b0, '0);
      region_slot(1'b1, banks_t'(8'b0010_0000), one_hot(BANK_ENTRIES + 7), 1'b0, '0);
      region_slot(1'b1, banks_t'(8'b1111_1101), one_hot(BANK_ENTRIES + 7), 1'b0, '0);
      idle(8);

      // clear before set in one change
      change.clr = make_range(0, NUM_ENTRIES - 1);
      change.set = make_range(BANK_ENTRIES - 1, BANK_ENTRIES);
      slot(1'b1, '1, 1'b1, change);
      repeat (4) slot(1'b1, '1, 1'b0, '0);
      idle(8);
    end

    // random slots, with resets while lookups and commits are in flight
    for (int unsigned part = 0; part < RandomParts; part++) begin
      random_slots(RandomSlots / RandomParts);
      reset_slot();
      slot(1'b1, '1, 1'b1, set_only(NUM_ENTRIES / 4, NUM_ENTRIES / 2));
      slot(1'b1, '1, 1'b0, '0);
      slot(1'b1, '1, 1'b0, '0);
      slot(1'b1, '1, 1'b0, '0);
    end
    random_slots(RandomSlots / RandomParts);
    idle(10);

    while (schedule.size() != 0) begin
      slot_t next;
      next = schedule.pop_front();
      case (next.kind)
        SLOT_RESET: apply_reset();
        SLOT_RANDOM: begin
          logic valid;
          logic change_valid;
          valid = ($urandom_range(7, 0) != 0);
          change_valid = ($urandom_range(3, 0) == 0);
          step(valid, random_enables(), valid ? random_hits() : '0, change_valid,
               change_valid ? random_commit(model_commit) : '0);
        end
        default: step(next.valid, next.enables, next.hits, next.change_valid, next.change);
      endcase
    end

    if (results_checked < RandomSlots / 2 || hits_checked < RandomSlots / 8) begin
      $fatal(1, "too few results checked: %0d results, %0d hits", results_checked, hits_checked);
    end
    $display("%0d results checked, %0d of them hits", results_checked, hits_checked);
    $display("PASS match_resolver");
    $finish;
  end

endmodule
