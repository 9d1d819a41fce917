module tb_key_builder;

  import ila_pkg::*;
  import tb_range_ref_pkg::*;

  localparam logic [31:0] Seed = 32'h6b65_7931;
  localparam int Stages = 3;
  localparam int Cycles = 20000;
  localparam int ResetCycle = 9000;
  localparam int WatchdogCycles = 30000;
  localparam int SelectValues = 1 << SEL_W;
  localparam int ModeValues = 8;

  typedef struct {
    int due;
    logic [KEY_W-1:0] key;
    logic [NUM_BANKS-1:0] banks;
    logic [TAG_W-1:0] tag;
  } expect_t;

  logic clk;
  logic rst_n;
  logic lookup_valid;
  lookup_t lookup;
  profile_t [NUM_PROFILES-1:0] profiles;
  logic search_valid;
  logic [KEY_W-1:0] search_key;
  logic [NUM_BANKS-1:0] search_bank_enable;
  logic [TAG_W-1:0] search_tag;

  ila_key_builder u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .lookup_valid_i      (lookup_valid),
      .lookup_i            (lookup),
      .profiles_i          (profiles),
      .search_valid_o      (search_valid),
      .search_key_o        (search_key),
      .search_bank_enable_o(search_bank_enable),
      .search_tag_o        (search_tag)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [31:0] rng;
  int cycle;
  int checked;
  expect_t pending[$];

  // coverage of the settings seen by checked lookups
  int select_seen[SelectValues];
  int mode_seen[NUM_RANGES][ModeValues];
  int disabled_field_seen[NUM_RANGES];
  int profile_seen[NUM_PROFILES];
  int disabled_profile_seen;
  int empty_region_seen;
  int bank_seen[NUM_BANKS];

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  function automatic logic [31:0] draw();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic logic [SEL_W-1:0] new_select();
    int unsigned kind;
    kind = draw() % 10;
    if (kind < 4) return SEL_W'(draw() % FV_WORDS);
    if (kind < 8) return SEL_W'(32 + draw() % (NUM_RANGES * ENC_WORDS));
    return SEL_W'(44 + draw() % (SelectValues - 44));
  endfunction

  function automatic profile_t new_profile();
    profile_t value;
    value = '0;
    value.enable = (draw() % 4) != 0;
    value.first_bank = BANK_SEL_W'(draw());
    value.last_bank = BANK_SEL_W'(draw());
    if (draw() % 3 != 0 && value.first_bank > value.last_bank) begin
      value.first_bank = value.last_bank;
    end
    value.budget = COUNT_W'(draw());
    for (int field = 0; field < NUM_RANGES; field++) begin
      value.ranges[field].enable = (draw() % 5) != 0;
      value.ranges[field].mode   = mode_e'(draw() % ModeValues);
      value.ranges[field].source = FV_SEL_W'(draw());
    end
    for (int word = 0; word < KEY_WORDS; word++) value.key_sel[word] = new_select();
    return value;
  endfunction

  function automatic lookup_t new_lookup(int tag);
    lookup_t value;
    for (int word = 0; word < FV_W / 32; word++) value.fields[32*word+:32] = draw();
    // small and boundary values in the range words now and then
    if (draw() % 4 == 0) value.fields[WORD_W*(draw()%FV_WORDS)+:WORD_W] = WORD_W'(draw() % 4);
    if (draw() % 4 == 0) value.fields[WORD_W*(draw()%FV_WORDS)+:WORD_W] = '1;
    value.tag = TAG_W'(tag);
    value.profile = PROFILE_W'(draw());
    return value;
  endfunction

  // reference key, bank set and tag
  function automatic expect_t reference(lookup_t value, profile_t [NUM_PROFILES-1:0] settings);
    expect_t result;
    profile_t profile;
    logic [NUM_RANGES-1:0][63:0] codes;
    profile = settings[value.profile];
    for (int field = 0; field < NUM_RANGES; field++) begin
      int unsigned source_word;
      source_word  = 32'(value.fields[WORD_W*profile.ranges[field].source+:WORD_W]);
      codes[field] = '0;
      if (profile.ranges[field].enable) begin
        codes[field] = ref_code(RANGE_W, source_word, 32'(profile.ranges[field].mode));
      end
    end
    for (int word = 0; word < KEY_WORDS; word++) begin
      int select;
      select = int'(profile.key_sel[word]);
      if (select < 32) begin
        result.key[WORD_W*word+:WORD_W] = value.fields[WORD_W*select+:WORD_W];
      end else if (select < 44) begin
        result.key[WORD_W*word+:WORD_W] = codes[(select-32)/4][WORD_W*((select-32)%4)+:WORD_W];
      end else begin
        result.key[WORD_W*word+:WORD_W] = '0;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      result.banks[bank] = profile.enable && bank >= int'(profile.first_bank) &&
          bank <= int'(profile.last_bank);
    end
    result.tag = value.tag;
    return result;
  endfunction

  task automatic note_coverage(lookup_t value);
    profile_t profile;
    profile = profiles[value.profile];
    profile_seen[value.profile]++;
    if (!profile.enable) disabled_profile_seen++;
    if (profile.enable && profile.first_bank > profile.last_bank) empty_region_seen++;
    for (int word = 0; word < KEY_WORDS; word++) select_seen[profile.key_sel[word]]++;
    for (int field = 0; field < NUM_RANGES; field++) begin
      if (profile.ranges[field].enable) mode_seen[field][profile.ranges[field].mode]++;
      else disabled_field_seen[field]++;
    end
  endtask

  task automatic check_outputs();
    bit due;
    due = pending.size() > 0 && pending[0].due == cycle;
    if (pending.size() > 0 && pending[0].due < cycle)
      $fatal(1, "cycle %0d: a search is late", cycle);
    if (search_valid !== due) begin
      $fatal(1, "cycle %0d: search valid %b, expected %b", cycle, search_valid, due);
    end
    if (due) begin
      expect_t head;
      head = pending.pop_front();
      if (search_tag !== head.tag) begin
        $fatal(1, "cycle %0d: tag %h, expected %h", cycle, search_tag, head.tag);
      end
      if (search_bank_enable !== head.banks) begin
        $fatal(1, "cycle %0d: tag %0d banks %b, expected %b", cycle, head.tag, search_bank_enable,
               head.banks);
      end
      for (int word = 0; word < KEY_WORDS; word++) begin
        if (search_key[WORD_W*word+:WORD_W] !== head.key[WORD_W*word+:WORD_W]) begin
          $fatal(1, "cycle %0d: tag %0d key word %0d is %h, expected %h", cycle, head.tag, word,
                 search_key[WORD_W*word+:WORD_W], head.key[WORD_W*word+:WORD_W]);
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) if (head.banks[bank]) bank_seen[bank]++;
      checked++;
    end
  endtask

  initial begin
    int tag;
    rng = Seed;
    cycle = 0;
    checked = 0;
    tag = 0;
    disabled_profile_seen = 0;
    empty_region_seen = 0;
    foreach (select_seen[index]) select_seen[index] = 0;
    foreach (mode_seen[field, mode]) mode_seen[field][mode] = 0;
    foreach (disabled_field_seen[field]) disabled_field_seen[field] = 0;
    foreach (profile_seen[index]) profile_seen[index] = 0;
    foreach (bank_seen[index]) bank_seen[index] = 0;
    for (int index = 0; index < NUM_PROFILES; index++) profiles[index] = new_profile();
    lookup_valid = 1'b0;
    lookup = new_lookup(0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    while (cycle < Cycles) begin
      @(negedge clk);
      cycle++;
      check_outputs();

      // mid-traffic reset, with searches in flight
      if (cycle == ResetCycle) begin
        if (pending.size() == 0) $fatal(1, "nothing in flight at the reset");
        #1;
        rst_n = 1'b0;
        #1;
        if (search_valid !== 1'b0) $fatal(1, "cycle %0d: search valid held in reset", cycle);
        pending.delete();
        lookup_valid = 1'b0;
        repeat (2) begin
          @(negedge clk);
          cycle++;
          if (search_valid !== 1'b0) $fatal(1, "cycle %0d: search valid in reset", cycle);
        end
        @(posedge clk);
        #1;
        rst_n = 1'b1;
        continue;
      end

      // profile settings change under lookups in flight
      if (draw() % 8 == 0) profiles[draw()%NUM_PROFILES] = new_profile();
      lookup_valid = (draw() % 10) < 7;
      lookup = new_lookup(tag);
      if (lookup_valid) begin
        expect_t entry;
        entry = reference(lookup, profiles);
        entry.due = cycle + Stages;
        pending.push_back(entry);
        note_coverage(lookup);
        tag++;
      end
    end

    // coverage of the checked settings
    foreach (select_seen[index]) begin
      if (select_seen[index] == 0) $fatal(1, "select %0d never used", index);
    end
    foreach (mode_seen[field, mode]) begin
      if (mode_seen[field][mode] == 0) $fatal(1, "field %0d never in mode %0d", field, mode);
    end
    foreach (disabled_field_seen[field]) begin
      if (disabled_field_seen[field] == 0) $fatal(1, "field %0d never disabled", field);
    end
    foreach (profile_seen[index]) begin
      if (profile_seen[index] == 0) $fatal(1, "profile %0d never used", index);
    end
    foreach (bank_seen[index]) begin
      if (bank_seen[index] == 0) $fatal(1, "bank %0d never enabled", index);
    end
    if (disabled_profile_seen == 0 || empty_region_seen == 0) begin
      $fatal(1, "no lookup of a disabled profile or an empty region");
    end
    $display("key_builder: %0d searches checked, %0d of a disabled profile", checked,
             disabled_profile_seen);
    $display("PASS key_builder");
    $finish;
  end

endmodule
