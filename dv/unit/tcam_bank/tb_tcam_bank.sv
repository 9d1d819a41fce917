module tb_tcam_bank;

  import ila_pkg::*;

  localparam int unsigned SearchLatency = 2;
  localparam int unsigned WatchdogCycles = 50_000;
  localparam int unsigned RandomCycles = 12_000;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BANK_ENTRIES-1:0] hits_t;

  logic clk = 1'b0;
  logic search_valid = 1'b0;
  key_t search_key = '0;
  logic write_valid = 1'b0;
  logic [BANK_ADDR_W-1:0] write_addr = '0;
  key_t write_value = '0;
  key_t write_care = '0;
  hits_t hits;

  ila_tcam_bank dut (
      .clk_i         (clk),
      .search_valid_i(search_valid),
      .search_key_i  (search_key),
      .write_valid_i (write_valid),
      .write_addr_i  (write_addr),
      .write_value_i (write_value),
      .write_care_i  (write_care),
      .hit_o         (hits)
  );

  always #5 clk = ~clk;

  // reference array, known once every entry has been written
  key_t model_value[BANK_ENTRIES];
  key_t model_care[BANK_ENTRIES];
  logic model_known = 1'b0;
  hits_t expected[SearchLatency];
  logic expected_known[SearchLatency];
  key_t base_key;
  int unsigned cycle = 0;
  int unsigned searches_checked = 0;
  int unsigned hits_seen = 0;

  // directed expectations on one entry, written from the contract rather than the model
  typedef struct {
    int unsigned due;
    int unsigned entry;
    logic hit;
  } probe_t;
  probe_t probes[$];
  int unsigned probes_checked = 0;

  // the search driven by the next step is answered SearchLatency cycles later
  function automatic void expect_next(int unsigned entry, logic hit);
    probes.push_back('{cycle + SearchLatency, entry, hit});
  endfunction

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic hits_t model_search(key_t key);
    hits_t result;
    for (int unsigned entry = 0; entry < BANK_ENTRIES; entry++) begin
      result[entry] = ((key ^ model_value[entry]) & model_care[entry]) == '0;
    end
    return result;
  endfunction

  // check the vector due now, then drive this cycle and predict its search
  task automatic step(logic valid, key_t key, logic write, int unsigned addr, key_t value,
                      key_t care);
    @(negedge clk);
    if (expected_known[SearchLatency-1]) begin
      if (hits !== expected[SearchLatency-1]) begin
        for (int unsigned entry = 0; entry < BANK_ENTRIES; entry++) begin
          if (hits[entry] !== expected[SearchLatency-1][entry]) begin
            $fatal(1, "cycle %0d: entry %0d hit %0d, expected %0d", cycle, entry, hits[entry],
                   expected[SearchLatency-1][entry]);
          end
        end
      end
      searches_checked++;
      hits_seen += $countones(hits);
    end
    while (probes.size() != 0 && probes[0].due == cycle) begin
      probe_t probe;
      probe = probes.pop_front();
      if (hits[probe.entry] !== probe.hit) begin
        $fatal(1, "cycle %0d: directed search gave entry %0d hit %0d", cycle, probe.entry,
               hits[probe.entry]);
      end
      probes_checked++;
    end
    for (int unsigned stage = SearchLatency - 1; stage > 0; stage--) begin
      expected[stage] = expected[stage-1];
      expected_known[stage] = expected_known[stage-1];
    end

    search_valid = valid;
    search_key = key;
    write_valid = write;
    write_addr = BANK_ADDR_W'(addr);
    write_value = value;
    write_care = care;

    // the search sees the array before this cycle's write
    expected[0] = valid ? model_search(key) : '0;
    expected_known[0] = model_known;
    if (write) begin
      model_value[addr] = value;
      model_care[addr]  = care;
    end
    cycle++;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(1'b0, '0, 1'b0, 0, '0, '0);
  endtask

  function automatic key_t random_bits();
    key_t bits;
    for (int unsigned word = 0; word < KEY_W / 32; word++) bits[word*32+:32] = $urandom();
    return bits;
  endfunction

  // keys differ from the base key in word 0 and in two bits of word 1
  function automatic key_t random_key();
    key_t key = base_key;
    key[0+:WORD_W] = WORD_W'($urandom());
    key[WORD_W+:2] = 2'($urandom());
    return key;
  endfunction

  // mostly sparse care in word 0, some entries that never match and some that always do
  task automatic random_entry(output key_t value, output key_t care);
    value = random_key();
    care = '1;
    care[0+:WORD_W] = WORD_W'($urandom() & $urandom() & $urandom());
    case ($urandom_range(
        9, 0
    ))
      0: value[KEY_W-1-:WORD_W] = ~base_key[KEY_W-1-:WORD_W];
      1: care = '0;
      2: care[WORD_W+:2] = '0;
      3: value = value ^ (random_bits() & ~care);
      default: ;
    endcase
  endtask

  initial begin
    key_t value;
    key_t care;
    key_t key;
    key_t other;
    int unsigned entry;

    for (int unsigned stage = 0; stage < SearchLatency; stage++) expected_known[stage] = 1'b0;
    base_key = random_bits();

    // fill every entry, with unchecked searches against the random power-up contents
    idle(3);
    for (int unsigned addr = 0; addr < BANK_ENTRIES; addr++) begin
      random_entry(value, care);
      step(addr % 3 != 0, random_key(), 1'b1, addr, value, care);
    end
    model_known = 1'b1;
    idle(3);

    // a write in the cycle after a search that hits the entry leaves that search's hit
    entry = 517;
    key   = random_key();
    other = key ^ key_t'(1);
    step(1'b0, '0, 1'b1, entry, key, '1);
    expect_next(entry, 1'b1);
    step(1'b1, key, 1'b0, 0, '0, '0);
    step(1'b0, '0, 1'b1, entry, other, '1);
    expect_next(entry, 1'b0);
    step(1'b1, key, 1'b0, 0, '0, '0);
    expect_next(entry, 1'b1);
    step(1'b1, other, 1'b0, 0, '0, '0);
    idle(3);

    // a write in the same cycle as the search does not reach it either
    step(1'b0, '0, 1'b1, entry, key, '1);
    expect_next(entry, 1'b1);
    step(1'b1, key, 1'b1, entry, other, '1);
    expect_next(entry, 1'b0);
    step(1'b1, key, 1'b1, entry, key, '1);
    expect_next(entry, 1'b1);
    step(1'b1, key, 1'b0, 0, '0, '0);
    idle(3);

    // a write that would make the entry hit, one cycle after the search
    expect_next(entry, 1'b0);
    step(1'b1, other, 1'b0, 0, '0, '0);
    step(1'b0, '0, 1'b1, entry, other, '1);
    expect_next(entry, 1'b1);
    step(1'b1, other, 1'b0, 0, '0, '0);
    idle(3);

    // no search, no hits, even with an entry that matches everything
    step(1'b0, '0, 1'b1, entry, '0, '0);
    expect_next(entry, 1'b0);
    step(1'b0, key, 1'b0, 0, '0, '0);
    expect_next(entry, 1'b1);
    step(1'b1, key, 1'b0, 0, '0, '0);
    idle(3);

    // searches and writes at random, idle cycles included
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      logic valid;
      logic write;
      valid = ($urandom_range(9, 0) < 8);
      write = ($urandom_range(9, 0) < 3);
      random_entry(value, care);
      if (write && $urandom_range(1, 0) == 1) begin
        // rewrite an entry that the search of this or the last cycle may hit
        value = search_key;
      end
      step(valid, random_key(), write, $urandom_range(BANK_ENTRIES - 1, 0), value, care);
    end
    idle(4);

    if (probes_checked != 10 || searches_checked < RandomCycles / 2
        || hits_seen < searches_checked) begin
      $fatal(1, "too little checked: %0d searches, %0d hits", searches_checked, hits_seen);
    end
    $display("%0d searches checked, %0d entry hits", searches_checked, hits_seen);
    $display("PASS tcam_bank");
    $finish;
  end

endmodule
