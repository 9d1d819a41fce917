module tb_match_resolver;

  import ila_pkg::*;

  // cycles from the slot, through the key builder and the commit conversion, to the resolver
  localparam int unsigned LookupAt = KEY_STAGES;
  localparam int unsigned HitsAt = LookupAt + 2;
  localparam int unsigned ResultAt = LookupAt + 7;
  localparam int unsigned VisibleAt = LookupAt + 4;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned RandomSlots = 40_000;
  localparam int unsigned RandomParts = 4;

  typedef logic [NUM_ENTRIES-1:0] vector_t;
  typedef logic [NUM_BANKS-1:0] banks_t;

  // priority groups of the resolver, whole banks in the reduced table
  localparam int unsigned Group = (BANK_ENTRIES < 32) ? BANK_ENTRIES : 32;

  typedef enum {
    SLOT_FIXED,
    SLOT_RANDOM,
    SLOT_RESET
  } slot_kind_e;

  // what the banks outside a lookup's region return
  typedef enum {
    IDLE_RANDOM,
    IDLE_HOLD
  } idle_e;

  typedef struct {
    slot_kind_e kind;
    logic valid;
    banks_t enables;
    vector_t hits;
    idle_e idle;
    logic change_valid;
    commit_t change;
  } slot_t;

  typedef struct {
    int unsigned due;
    logic [TAG_W-1:0] tag;
    logic hit;
    logic [ENTRY_W-1:0] entry;
  } expect_t;

  typedef struct {
    logic valid;
    commit_t change;
  } pending_commit_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lookup_valid = 1'b0;
  logic [TAG_W-1:0] lookup_tag = '0;
  banks_t lookup_bank_enable = '0;
  logic commit_valid = 1'b0;
  commit_t commit = '0;
  vector_t hits = '0;

  logic search_valid;
  logic [NUM_BANKS+TAG_W-1:0] search;
  logic pair_commit_valid;
  pair_commit_t pair_commit;
  logic result_valid;
  logic [TAG_W-1:0] result_tag;
  logic result_hit;
  logic [ENTRY_W-1:0] result_entry;

  // the key builder's latency, as the lookup sees it
  ila_delay #(
      .Width(NUM_BANKS + TAG_W),
      .Depth(LookupAt)
  ) u_lookup_delay (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(lookup_valid),
      .data_i ({lookup_bank_enable, lookup_tag}),
      .valid_o(search_valid),
      .data_o (search)
  );

  ila_commit_convert u_commit_convert (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .commit_valid_i(commit_valid),
      .commit_i      (commit),
      .commit_valid_o(pair_commit_valid),
      .commit_o      (pair_commit)
  );

  ila_match_resolver dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lookup_valid_i      (search_valid),
      .lookup_tag_i        (search[TAG_W-1:0]),
      .lookup_bank_enable_i(search[NUM_BANKS+TAG_W-1:TAG_W]),
      .commit_valid_i      (pair_commit_valid),
      .commit_i            (pair_commit),
      .hits_i              (hits),
      .result_valid_o      (result_valid),
      .result_tag_o        (result_tag),
      .result_hit_o        (result_hit),
      .result_entry_o      (result_entry)
  );

  always #5 clk = ~clk;

  // reference state, the commit vector by physical index
  vector_t model_commit;
  vector_t model_history[VisibleAt+1];
  vector_t pending_hits[HitsAt];
  banks_t pending_searched[HitsAt];
  idle_e pending_idle[HitsAt];
  pending_commit_t pending_commits[LookupAt];
  expect_t expected[$];
  int unsigned cycle = 0;
  int unsigned results_checked = 0;
  int unsigned hits_checked = 0;
  int unsigned conversions_checked = 0;
  int unsigned region_hits[NUM_BANKS+1];
  int unsigned next_tag = 0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic region_t make_region(int unsigned first, int unsigned banks);
    region_t region;
    region.first_bank = BANK_SEL_W'(first);
    region.last_bank  = BANK_SEL_W'(first + banks - 1);
    return region;
  endfunction

  function automatic int unsigned bank_count(region_t region);
    return int'(region.last_bank) - int'(region.first_bank) + 1;
  endfunction

  function automatic int unsigned region_start(region_t region);
    return int'(region.first_bank) * BANK_ENTRIES;
  endfunction

  function automatic int unsigned region_size(region_t region);
    return bank_count(region) * BANK_ENTRIES;
  endfunction

  function automatic banks_t region_enables(region_t region);
    banks_t enables = '0;
    for (int unsigned bank = int'(region.first_bank); bank <= int'(region.last_bank); bank++) begin
      enables[bank] = 1'b1;
    end
    return enables;
  endfunction

  // position to bank and row, written with / and % as the specification states it
  function automatic pair_t position_pair(region_t region, int unsigned position);
    pair_t pair;
    int unsigned offset = position - region_start(region);
    pair.row = BANK_ADDR_W'(offset / bank_count(region));
    pair.col = BANK_SEL_W'(offset % bank_count(region));
    return pair;
  endfunction

  function automatic int unsigned physical(region_t region, int unsigned position);
    int unsigned offset = position - region_start(region);
    return (int'(region.first_bank) + offset % bank_count(
        region
    )) * BANK_ENTRIES + offset / bank_count(
        region
    );
  endfunction

  function automatic vector_t range_vector(region_t region, entry_range_t range);
    vector_t vector = '0;
    if (range.valid) begin
      for (int unsigned position = 32'(range.lo); position <= 32'(range.hi); position++) begin
        vector[physical(region, position)] = 1'b1;
      end
    end
    return vector;
  endfunction

  function automatic vector_t bank_mask(banks_t enables);
    vector_t mask;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      mask[bank*BANK_ENTRIES+:BANK_ENTRIES] = {BANK_ENTRIES{enables[bank]}};
    end
    return mask;
  endfunction

  // the region that a set of enables forms, if it forms one
  function automatic logic enables_region(banks_t enables, output region_t region);
    int first = -1;
    int last = -1;
    region = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (enables[bank]) begin
        if (first < 0) first = bank;
        last = bank;
      end
    end
    if (first < 0) return 1'b0;
    for (int bank = first; bank <= last; bank++) begin
      if (!enables[bank]) return 1'b0;
    end
    region = make_region(first, last - first + 1);
    return 1'b1;
  endfunction

  // A region is searched position by position. Any other set of banks, which no profile forms,
  // is searched row by row and then bank by bank.
  function automatic void first_hit(vector_t candidates, banks_t enables, output logic hit,
                                    output logic [ENTRY_W-1:0] entry);
    region_t region;
    hit   = 1'b0;
    entry = '0;
    if (candidates == '0) return;
    if (enables_region(enables, region)) begin
      for (
          int unsigned position = region_start(region);
          position < region_start(region) + region_size(region);
          position++
      ) begin
        int unsigned index = physical(region, position);
        if (candidates[index]) begin
          hit   = 1'b1;
          entry = ENTRY_W'(index);
          return;
        end
      end
    end else begin
      for (int unsigned row = 0; row < BANK_ENTRIES; row++) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          if (candidates[bank*BANK_ENTRIES+row]) begin
            hit   = 1'b1;
            entry = ENTRY_W'(bank * BANK_ENTRIES + row);
            return;
          end
        end
      end
    end
    $fatal(1, "reference: candidates outside the enabled banks");
  endfunction

  function automatic logic range_matches(region_t region, entry_range_t range, pair_range_t pairs);
    if (pairs.valid !== range.valid) return 1'b0;
    if (!range.valid) return 1'b1;
    return (pairs.lo === position_pair(
        region, 32'(range.lo)
    )) && (pairs.hi === position_pair(
        region, 32'(range.hi)
    ));
  endfunction

  task automatic check_outputs();
    pending_commit_t sent;
    sent = pending_commits[LookupAt-1];
    if (pair_commit_valid !== sent.valid) begin
      $fatal(1, "cycle %0d: converted commit valid %0d, expected %0d", cycle, pair_commit_valid,
             sent.valid);
    end
    if (sent.valid) begin
      if (pair_commit.region !== sent.change.region || !range_matches(
              sent.change.region, sent.change.set, pair_commit.set
          ) || !range_matches(
              sent.change.region, sent.change.clr, pair_commit.clr
          )) begin
        $fatal(1, "cycle %0d: converted commit %p differs for %p", cycle, pair_commit, sent.change);
      end
      conversions_checked++;
    end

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
                                              vector_t searched_hits, idle_e idle);
    vector_t other;
    if (idle == IDLE_HOLD) begin
      other = previous;
    end else begin
      case ($urandom_range(
          3, 0
      ))
        0: other = '0;
        1: other = '1;
        2: other = random_words();
        default: other = previous;
      endcase
    end
    return (searched_hits & bank_mask(searched)) | (other & ~bank_mask(searched));
  endfunction

  // one cycle: check this cycle's outputs, then present this cycle's slot
  task automatic step(logic valid, banks_t enables, vector_t lookup_hits, idle_e idle,
                      logic change_valid, commit_t change);
    @(negedge clk);
    check_outputs();

    lookup_valid = valid;
    lookup_tag = {8'($urandom_range(255, 0)), 24'(next_tag)};
    lookup_bank_enable = enables;
    commit_valid = change_valid;
    commit = change;
    hits = unsearched_hits(hits, pending_searched[HitsAt-1], pending_hits[HitsAt-1],
                           pending_idle[HitsAt-1]);
    for (int unsigned stage = HitsAt - 1; stage > 0; stage--) begin
      pending_hits[stage] = pending_hits[stage-1];
      pending_searched[stage] = pending_searched[stage-1];
      pending_idle[stage] = pending_idle[stage-1];
    end
    pending_hits[0] = lookup_hits;
    pending_searched[0] = valid ? enables : '0;
    pending_idle[0] = idle;
    for (int unsigned stage = LookupAt - 1; stage > 0; stage--) begin
      pending_commits[stage] = pending_commits[stage-1];
    end
    pending_commits[0] = '{change_valid, change};

    if (valid) begin
      expect_t item;
      region_t region;
      item.due = cycle + ResultAt;
      item.tag = lookup_tag;
      first_hit(lookup_hits & bank_mask(enables) & model_commit, enables, item.hit, item.entry);
      expected.push_back(item);
      next_tag++;
      if (item.hit && enables_region(enables, region)) region_hits[bank_count(region)]++;
    end
    if (change_valid) begin
      model_commit = (model_commit & ~range_vector(change.region, change.clr)) |
          range_vector(change.region, change.set);
    end
    model_history[cycle%(VisibleAt+1)] = model_commit;
    cycle++;
  endtask

  // stimulus is queued as slots so that a single call site drives the ports
  slot_t schedule[$];

  function automatic void region_slot(logic valid, banks_t enables, vector_t lookup_hits,
                                      logic change_valid, commit_t change);
    schedule.push_back('{SLOT_FIXED, valid, enables, lookup_hits, IDLE_RANDOM, change_valid, change
                       });
  endfunction

  // lookup whose unsearched banks keep the vector they gave last
  function automatic void held_slot(banks_t enables, vector_t lookup_hits);
    schedule.push_back('{SLOT_FIXED, 1'b1, enables, lookup_hits, IDLE_HOLD, 1'b0, '0});
  endfunction

  function automatic void change_slot(commit_t change);
    region_slot(1'b0, '0, '0, 1'b1, change);
  endfunction

  function automatic void idle(int unsigned cycles);
    repeat (cycles) region_slot(1'b0, '0, '0, 1'b0, '0);
  endfunction

  function automatic void random_slots(int unsigned count);
    repeat (count) schedule.push_back('{SLOT_RANDOM, 1'b0, '0, '0, IDLE_RANDOM, 1'b0, '0});
  endfunction

  function automatic void reset_slot();
    schedule.push_back('{SLOT_RESET, 1'b0, '0, '0, IDLE_RANDOM, 1'b0, '0});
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
      pending_idle[stage] = IDLE_RANDOM;
    end
    for (int unsigned stage = 0; stage < LookupAt; stage++) pending_commits[stage] = '{1'b0, '0};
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

  // ranges by offset from the region's first position
  function automatic commit_t set_only(region_t region, int unsigned lo, int unsigned hi);
    commit_t change = '0;
    change.region = region;
    change.set = make_range(region_start(region) + lo, region_start(region) + hi);
    return change;
  endfunction

  function automatic commit_t clear_only(region_t region, int unsigned lo, int unsigned hi);
    commit_t change = '0;
    change.region = region;
    change.clr = make_range(region_start(region) + lo, region_start(region) + hi);
    return change;
  endfunction

  function automatic commit_t clear_region(region_t region);
    return clear_only(region, 0, region_size(region) - 1);
  endfunction

  function automatic vector_t one_hot(int unsigned index);
    vector_t vector = '0;
    vector[index] = 1'b1;
    return vector;
  endfunction

  function automatic vector_t at_offset(region_t region, int unsigned offset);
    return one_hot(physical(region, region_start(region) + offset));
  endfunction

  function automatic vector_t random_vector(int unsigned density_percent);
    vector_t vector;
    for (int unsigned bit_index = 0; bit_index < NUM_ENTRIES; bit_index++) begin
      vector[bit_index] = ($urandom_range(99, 0) < density_percent);
    end
    return vector;
  endfunction

  function automatic region_t random_region();
    int unsigned banks = $urandom_range(NUM_BANKS, 1);
    return make_region($urandom_range(NUM_BANKS - banks, 0), banks);
  endfunction

  function automatic int unsigned min_of(int unsigned left, int unsigned right);
    return (left < right) ? left : right;
  endfunction

  // range shapes by offset: single position, short run, last bank of a row into the next row,
  // whole region, whole rows, across a group boundary, first or last row, and anywhere
  function automatic entry_range_t random_range(region_t region);
    int unsigned banks = bank_count(region);
    int unsigned size = region_size(region);
    int unsigned lo;
    int unsigned hi;
    case ($urandom_range(
        8, 0
    ))
      0: begin
        lo = $urandom_range(size - 1, 0);
        hi = lo;
      end
      1: begin
        lo = $urandom_range(size - 1, 0);
        hi = min_of(size - 1, lo + $urandom_range(3 * banks, 0));
      end
      2: begin
        lo = $urandom_range(BANK_ENTRIES - 2, 0) * banks + banks - 1;
        hi = lo + 1 + $urandom_range(banks - 1, 0);
      end
      3: begin
        lo = 0;
        hi = size - 1;
      end
      4: begin
        int unsigned row = $urandom_range(BANK_ENTRIES - 1, 0);
        lo = row * banks;
        hi = min_of(BANK_ENTRIES - 1, row + $urandom_range(40, 0)) * banks + banks - 1;
      end
      5: begin
        int unsigned row = Group * $urandom_range(BANK_ENTRIES / Group, 1) - 1;
        lo = row * banks + $urandom_range(banks - 1, 0);
        hi = min_of(size - 1, lo + $urandom_range(2 * banks, 1));
      end
      6: begin
        if ($urandom_range(1, 0) == 0) begin
          lo = $urandom_range(banks - 1, 0);
          hi = $urandom_range(banks - 1, lo);
        end else begin
          lo = size - banks + $urandom_range(banks - 1, 0);
          hi = $urandom_range(size - 1, lo);
        end
      end
      7: begin
        lo = $urandom_range(size - 1, 0);
        hi = min_of(size - 1, lo + $urandom_range(63, 0));
      end
      default: begin
        lo = $urandom_range(size - 1, 0);
        hi = $urandom_range(size - 1, 0);
        if (lo > hi) {lo, hi} = {hi, lo};
      end
    endcase
    return make_range(region_start(region) + lo, region_start(region) + hi);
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

  // a region, the whole table, no bank (a disabled profile) or any set of banks
  function automatic banks_t random_enables();
    case ($urandom_range(
        7, 0
    ))
      0: return '1;
      1: return '0;
      2: return NUM_BANKS'($urandom());
      default: return region_enables(random_region());
    endcase
  endfunction

  // committed set between roughly a fifth and four fifths of the table
  function automatic commit_t random_commit(vector_t current);
    commit_t change = '0;
    int unsigned count = $countones(current);
    int unsigned bias = (count < NUM_ENTRIES / 5) ? 3 : (count > NUM_ENTRIES * 4 / 5) ? 0 : 1;
    change.region = random_region();
    if ($urandom_range(3, 0) >= bias) change.clr = random_range(change.region);
    if ($urandom_range(3, 0) < bias + 1) change.set = random_range(change.region);
    return change;
  endfunction

  // Every position against one later or one earlier position. The last bank of each row is
  // paired with the first bank of the next row, the lower bank at the higher position.
  function automatic void order_test(region_t region);
    int unsigned size = region_size(region);
    int unsigned banks = bank_count(region);
    banks_t enables = region_enables(region);
    change_slot(set_only(region, 0, size - 1));
    idle(VisibleAt);
    for (int unsigned offset = 0; offset < size; offset++) begin
      vector_t probe = at_offset(region, offset);
      if (banks > 1 && offset % banks == banks - 1 && offset + 1 < size) begin
        probe |= at_offset(region, offset + 1);
      end else if (offset % 2 == 0 && offset + 1 < size) begin
        probe |= at_offset(region, min_of(size - 1, offset + 1 + $urandom_range(2 * banks, 0)));
      end else if (offset > 0) begin
        probe |= at_offset(region, $urandom_range(offset - 1, 0));
      end
      region_slot(1'b1, enables, probe, 1'b0, '0);
    end
    idle(VisibleAt);
  endfunction

  // rows of the region's banks that one range sets, seen through lookups of the whole region
  function automatic void range_probe(region_t region, int unsigned lo, int unsigned hi);
    banks_t  enables = region_enables(region);
    vector_t all = bank_mask(enables);
    change_slot(clear_region(region));
    change_slot(set_only(region, lo, hi));
    idle(VisibleAt);
    region_slot(1'b1, enables, all, 1'b0, '0);
    region_slot(1'b1, enables, all & ~at_offset(region, lo), 1'b0, '0);
    region_slot(1'b1, enables, all & ~at_offset(region, lo) & ~at_offset(region, hi), 1'b0, '0);
    idle(2);
  endfunction

  function automatic void range_tests(region_t region);
    int unsigned banks = bank_count(region);
    int unsigned size = region_size(region);
    int unsigned row = $urandom_range(BANK_ENTRIES - 2, 1);
    commit_t change;

    // last bank of a row to the first bank of the next row
    range_probe(region, row * banks + banks - 1, (row + 1) * banks);
    range_probe(region, banks - 1, banks);
    range_probe(region, (BANK_ENTRIES - 2) * banks + banks - 1, (BANK_ENTRIES - 1) * banks);

    // parts of one row, which leave some banks empty, in the first, a middle and the last row
    range_probe(region, 0, 0);
    range_probe(region, banks - 1, banks - 1);
    range_probe(region, row * banks + banks / 2, row * banks + banks / 2 + (banks - 1) / 2);
    range_probe(region, size - 1, size - 1);
    range_probe(region, size - banks + banks / 2, size - 1);

    // a range that starts after its end column and ends a few rows on
    range_probe(region, row * banks + banks - 1, min_of(
                size - 1, (row + 3) * banks + (banks - 1) / 2));

    // clear before set in one change, and a change beside a lookup of the same slot
    change = clear_region(region);
    change.set = make_range(region_start(region) + row * banks + banks - 1,
                            region_start(region) + (row + 1) * banks);
    change_slot(set_only(region, 0, size - 1));
    region_slot(1'b1, region_enables(region), '1, 1'b1, change);
    repeat (VisibleAt) region_slot(1'b1, region_enables(region), '1, 1'b0, '0);
    region_slot(1'b1, region_enables(region), at_offset(region, 0), 1'b1, set_only(region, 0, 0));
    region_slot(1'b1, region_enables(region), at_offset(region, 0), 1'b0, '0);
    repeat (VisibleAt) region_slot(1'b1, region_enables(region), at_offset(region, 0), 1'b0, '0);
    idle(8);
  endfunction

  // Two profiles side by side. The banks of the other profile keep the vector of its last lookup,
  // committed entries included, and must not be reported.
  function automatic void isolation_test(region_t low, region_t high);
    banks_t low_banks = region_enables(low);
    banks_t high_banks = region_enables(high);
    change_slot(clear_region(make_region(0, NUM_BANKS)));
    change_slot(set_only(low, 3 * bank_count(low), 5 * bank_count(low)));
    change_slot(set_only(high, 0, bank_count(high) * 2));
    idle(VisibleAt);
    held_slot(high_banks, '1);
    held_slot(low_banks, '0);
    held_slot(low_banks, at_offset(low, 4 * bank_count(low)));
    held_slot(high_banks, '0);
    held_slot(low_banks, '1);
    held_slot(high_banks, at_offset(high, bank_count(high)));
    held_slot(low_banks, '0);
    held_slot(high_banks, '0);
    idle(8);
  endfunction

  int unsigned region_sizes[$];

  initial begin
    region_t region;

    for (int unsigned banks = 1; banks <= NUM_BANKS; banks++) region_hits[banks] = 0;
    for (int unsigned banks = 1; banks <= NUM_BANKS; banks++) begin
      if (banks inside {1, 3, 5, 7} || banks == NUM_BANKS) region_sizes.push_back(banks);
    end

    reset_slot();

    // empty after reset
    region_slot(1'b1, '1, '1, 1'b0, '0);
    idle(12);

    // regions of 1, 3, 5, 7 and every bank, each starting at its own bank
    foreach (region_sizes[index]) begin
      region = make_region((region_sizes[index] * 3) % (NUM_BANKS - region_sizes[index] + 1),
                           region_sizes[index]);
      order_test(region);
      range_tests(region);
      change_slot(clear_region(region));
    end

    isolation_test(make_region(0, NUM_BANKS / 2 - NUM_BANKS / 8), make_region(
                   NUM_BANKS / 2 - NUM_BANKS / 8, NUM_BANKS / 2 + NUM_BANKS / 8));
    isolation_test(make_region(0, 1), make_region(1, NUM_BANKS - 1));

    // random slots, with resets while lookups and commits are in flight
    for (int unsigned part = 0; part < RandomParts; part++) begin
      random_slots(RandomSlots / RandomParts);
      reset_slot();
      region = make_region(0, NUM_BANKS);
      region_slot(1'b1, '1, '1, 1'b1, set_only(region, NUM_ENTRIES / 4, NUM_ENTRIES / 2));
      repeat (VisibleAt) region_slot(1'b1, '1, '1, 1'b0, '0);
    end
    random_slots(RandomSlots / RandomParts);
    idle(ResultAt + 2);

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
          step(valid, random_enables(), valid ? random_hits() : '0, IDLE_RANDOM, change_valid,
               change_valid ? random_commit(model_commit) : '0);
        end
        default:
        step(next.valid, next.enables, next.hits, next.idle, next.change_valid, next.change);
      endcase
    end

    if (results_checked < RandomSlots / 2 || hits_checked < RandomSlots / 8) begin
      $fatal(1, "too few results checked: %0d results, %0d hits", results_checked, hits_checked);
    end
    for (int unsigned banks = 1; banks <= NUM_BANKS; banks++) begin
      if (region_hits[banks] < 100) begin
        $fatal(1, "too few hits in regions of %0d banks: %0d", banks, region_hits[banks]);
      end
    end
    $display("%0d results checked, %0d of them hits, %0d commit conversions", results_checked,
             hits_checked, conversions_checked);
    $display("PASS match_resolver");
    $finish;
  end

endmodule
