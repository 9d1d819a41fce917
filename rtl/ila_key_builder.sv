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

  localparam int unsigned EncTotal = NUM_RANGES * ENC_WORDS;

  typedef logic [KEY_WORDS-1:0][SEL_W-1:0] key_sel_t;
  typedef logic [FV_WORDS-1:0][WORD_W-1:0] fields_t;
  typedef logic [EncTotal-1:0][WORD_W-1:0] enc_words_t;

  // the budget is a command setting and takes no part in a lookup
  /* verilator lint_off UNUSEDSIGNAL */
  profile_t profile;
  /* verilator lint_on UNUSEDSIGNAL */
  fields_t fields;
  logic [NUM_BANKS-1:0] bank_enable;
  logic [NUM_RANGES-1:0][RANGE_W-1:0] range_value;
  mode_e [NUM_RANGES-1:0] range_mode;

  logic s1_valid_q;
  fields_t s1_fields_q;
  logic [TAG_W-1:0] s1_tag_q;
  key_sel_t s1_key_sel_q;
  logic [NUM_BANKS-1:0] s1_bank_enable_q;
  logic [NUM_RANGES-1:0][RANGE_W-1:0] s1_range_value_q;
  mode_e [NUM_RANGES-1:0] s1_range_mode_q;

  logic [NUM_RANGES-1:0][ENC_W-1:0] range_code;

  logic s2_valid_q;
  fields_t s2_fields_q;
  logic [TAG_W-1:0] s2_tag_q;
  key_sel_t s2_key_sel_q;
  logic [NUM_BANKS-1:0] s2_bank_enable_q;
  enc_words_t s2_enc_q;

  logic [KEY_WORDS-1:0][WORD_W-1:0] key;

  // stage 1, profile sample and range sources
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
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      search_valid_o <= 1'b0;
    end else begin
      s1_valid_q <= lookup_valid_i;
      s2_valid_q <= s1_valid_q;
      search_valid_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      s1_fields_q <= fields;
      s1_tag_q <= lookup_i.tag;
      s1_key_sel_q <= profile.key_sel;
      s1_bank_enable_q <= bank_enable;
      s1_range_value_q <= range_value;
      s1_range_mode_q <= range_mode;
    end
  end

  // stage 2, range encoding
  for (genvar field = 0; field < NUM_RANGES; field++) begin : g_encoder
    ila_range_encoder #(
        .RangeW(RANGE_W)
    ) u_range_encoder (
        .value_i(s1_range_value_q[field]),
        .mode_i (s1_range_mode_q[field]),
        .code_o (range_code[field])
    );
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_fields_q <= s1_fields_q;
      s2_tag_q <= s1_tag_q;
      s2_key_sel_q <= s1_key_sel_q;
      s2_bank_enable_q <= s1_bank_enable_q;
      s2_enc_q <= enc_words_t'(range_code);
    end
  end

  // stage 3, key word placement
  always_comb begin
    for (int unsigned word = 0; word < KEY_WORDS; word++) begin
      logic [SEL_W-1:0] select;
      select = s2_key_sel_q[word];
      key[word] = '0;
      if (select < SEL_W'(FV_WORDS)) begin
        key[word] = s2_fields_q[select[FV_SEL_W-1:0]];
      end else if (select < SEL_ENC_BASE + SEL_W'(EncTotal)) begin
        key[word] = s2_enc_q[select-SEL_ENC_BASE];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      search_key_o <= key;
      search_bank_enable_o <= s2_bank_enable_q;
      search_tag_o <= s2_tag_q;
    end
  end

  // checks
  `ILA_ASSERT_KNOWN(SearchValidKnown_A, search_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(SearchKnown_A, search_valid_o |-> !$isunknown({search_bank_enable_o, search_tag_o}),
              clk_i, rst_ni)
  `ILA_ASSERT(LookupKnown_A, lookup_valid_i |-> !$isunknown(lookup_i.profile), clk_i, rst_ni)

endmodule
