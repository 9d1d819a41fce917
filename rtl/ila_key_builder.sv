`include "ila_assert.svh"

module ila_key_builder
  import ila_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        lookup_valid_i,
    input lookup_t                     lookup_i,
    input profile_t [NUM_PROFILES-1:0] profiles_i,

    output logic                 search_valid_o,
    output logic [    KEY_W-1:0] search_key_o,
    output logic [NUM_BANKS-1:0] search_bank_enable_o,
    output logic [    TAG_W-1:0] search_tag_o
);

  localparam int unsigned EncodedWords = NUM_RANGES * ENC_WORDS;

  typedef logic [KEY_WORDS-1:0][SEL_W-1:0] key_sel_t;
  typedef logic [FV_WORDS-1:0][WORD_W-1:0] fields_t;
  typedef logic [EncodedWords-1:0][WORD_W-1:0] encoded_words_t;

  // the budget is a command setting and takes no part in a lookup
  // verilator lint_off UNUSEDSIGNAL
  profile_t profile;
  // verilator lint_on UNUSEDSIGNAL
  fields_t fields;
  logic [NUM_BANKS-1:0] bank_enable;
  logic [NUM_RANGES-1:0][RANGE_W-1:0] range_value;
  mode_e [NUM_RANGES-1:0] range_mode;

  logic stage1_valid_q;
  fields_t stage1_fields_q;
  logic [TAG_W-1:0] stage1_tag_q;
  key_sel_t stage1_key_sel_q;
  logic [NUM_BANKS-1:0] stage1_bank_enable_q;
  logic [NUM_RANGES-1:0][RANGE_W-1:0] stage1_range_value_q;
  mode_e [NUM_RANGES-1:0] stage1_range_mode_q;

  logic [NUM_RANGES-1:0][ENC_W-1:0] range_code;

  logic stage2_valid_q;
  fields_t stage2_fields_q;
  logic [TAG_W-1:0] stage2_tag_q;
  key_sel_t stage2_key_sel_q;
  logic [NUM_BANKS-1:0] stage2_bank_enable_q;
  encoded_words_t stage2_encoded_q;

  logic [KEY_WORDS-1:0][WORD_W-1:0] key;

  // stage 1, profile and range sources
  assign profile = profiles_i[lookup_i.profile];
  assign fields  = lookup_i.fields;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      bank_enable[bank] = profile.enable && (BANK_SEL_W'(bank) >= profile.first_bank) &&
          (BANK_SEL_W'(bank) <= profile.last_bank);
    end
  end

  // a disabled field takes the reserved mode, whose code is zero
  always_comb begin
    for (int unsigned field = 0; field < NUM_RANGES; field++) begin
      range_value[field] = RANGE_W'(fields[profile.ranges[field].source]);
      range_mode[field]  = profile.ranges[field].enable ? profile.ranges[field].mode : MODE_RSVD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      search_valid_o <= 1'b0;
    end else begin
      stage1_valid_q <= lookup_valid_i;
      stage2_valid_q <= stage1_valid_q;
      search_valid_o <= stage2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      stage1_fields_q <= fields;
      stage1_tag_q <= lookup_i.tag;
      stage1_key_sel_q <= profile.key_sel;
      stage1_bank_enable_q <= bank_enable;
      stage1_range_value_q <= range_value;
      stage1_range_mode_q <= range_mode;
    end
  end

  // stage 2, range encoding
  for (genvar field = 0; field < NUM_RANGES; field++) begin : g_encoder
    ila_range_encoder #(
        .RangeW(RANGE_W)
    ) u_range_encoder (
        .value_i(stage1_range_value_q[field]),
        .mode_i (stage1_range_mode_q[field]),
        .code_o (range_code[field])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_fields_q <= stage1_fields_q;
      stage2_tag_q <= stage1_tag_q;
      stage2_key_sel_q <= stage1_key_sel_q;
      stage2_bank_enable_q <= stage1_bank_enable_q;
      stage2_encoded_q <= encoded_words_t'(range_code);
    end
  end

  // stage 3, key word placement
  always_comb begin
    for (int unsigned word = 0; word < KEY_WORDS; word++) begin
      logic [SEL_W-1:0] select;
      select = stage2_key_sel_q[word];
      key[word] = '0;
      if (select < SEL_W'(FV_WORDS)) begin
        key[word] = stage2_fields_q[select[FV_SEL_W-1:0]];
      end else if (select < SEL_ENC_BASE + SEL_W'(EncodedWords)) begin
        key[word] = stage2_encoded_q[select-SEL_ENC_BASE];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      search_key_o <= key;
      search_bank_enable_o <= stage2_bank_enable_q;
      search_tag_o <= stage2_tag_q;
    end
  end

  // checks
  `ILA_ASSERT_KNOWN(a_search_valid_known, search_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_search_known, search_valid_o |-> !$isunknown({search_bank_enable_o, search_tag_o}),
              clk_i, rst_ni)
  `ILA_ASSERT(a_lookup_known, lookup_valid_i |-> !$isunknown(lookup_i.profile), clk_i, rst_ni)

endmodule
