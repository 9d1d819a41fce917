`include "ila_assert.svh"

module ila_update_engine_map
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         update_i,
    input entry_range_t set_i,
    input entry_range_t clr_i,

    input  logic                  search_i,
    input  logic [   ENTRY_W-1:0] search_from_i,
    input  logic                  search_up_i,
    input  logic                  search_value_i,
    input  logic [BANK_SEL_W-1:0] first_bank_i,
    input  logic [BANK_SEL_W-1:0] last_bank_i,
    output logic                  search_busy_o,
    output logic                  search_done_o,
    output logic                  search_found_o,
    output logic [   ENTRY_W-1:0] search_index_o,

    output logic [NUM_BANKS-1:0] bank_any_o
);

  localparam logic [WORD_BITS-1:0] Ones = '1;

  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_FIRST,
    SEARCH_SECOND,
    SEARCH_THIRD
  } search_state_e;

  logic [MAP_WORDS-1:0][WORD_BITS-1:0] bits_q;
  logic [MAP_WORDS-1:0][WORD_BITS-1:0] bits_d;
  logic [MAP_WORDS-1:0] any_q;
  logic [MAP_WORDS-1:0] any_d;
  logic [MAP_WORDS-1:0] all_q;
  logic [MAP_WORDS-1:0] all_d;

  // range word masks
  function automatic logic [WORD_BITS-1:0] range_word(
      input logic [WORD_SEL_W-1:0] word, input entry_range_t range,
      input logic [WORD_BITS-1:0] lo_edge, input logic [WORD_BITS-1:0] hi_edge);
    logic [WORD_SEL_W-1:0] lo_word;
    logic [WORD_SEL_W-1:0] hi_word;
    logic [ WORD_BITS-1:0] lo_mask;
    logic [ WORD_BITS-1:0] hi_mask;
    lo_word = range.lo[ENTRY_W-1:BIT_SEL_W];
    hi_word = range.hi[ENTRY_W-1:BIT_SEL_W];
    lo_mask = (word > lo_word) ? Ones : ((word == lo_word) ? lo_edge : '0);
    hi_mask = (word < hi_word) ? Ones : ((word == hi_word) ? hi_edge : '0);
    return range.valid ? (lo_mask & hi_mask) : '0;
  endfunction

  logic [WORD_BITS-1:0] set_lo_edge;
  logic [WORD_BITS-1:0] set_hi_edge;
  logic [WORD_BITS-1:0] clear_lo_edge;
  logic [WORD_BITS-1:0] clear_hi_edge;

  assign set_lo_edge   = Ones << set_i.lo[BIT_SEL_W-1:0];
  assign set_hi_edge   = ~((Ones << set_i.hi[BIT_SEL_W-1:0]) << 1);
  assign clear_lo_edge = Ones << clr_i.lo[BIT_SEL_W-1:0];
  assign clear_hi_edge = ~((Ones << clr_i.hi[BIT_SEL_W-1:0]) << 1);

  // a clear and a set in one update, the set wins
  always_comb begin
    bits_d = bits_q;
    if (update_i) begin
      for (int unsigned word = 0; word < MAP_WORDS; word++) begin
        bits_d[word] =
            (bits_q[word] & ~range_word(WORD_SEL_W'(word), clr_i, clear_lo_edge, clear_hi_edge)) |
            range_word(WORD_SEL_W'(word), set_i, set_lo_edge, set_hi_edge);
      end
    end
    for (int unsigned word = 0; word < MAP_WORDS; word++) begin
      any_d[word] = |bits_d[word];
      all_d[word] = &bits_d[word];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
      any_q  <= '0;
      all_q  <= '0;
    end else if (update_i) begin
      bits_q <= bits_d;
      any_q  <= any_d;
      all_q  <= all_d;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_any
    assign bank_any_o[bank] = |any_q[bank*WORDS_PER_BANK+:WORDS_PER_BANK];
  end

  // search
  search_state_e state_q;
  logic [ENTRY_W-1:0] from_q;
  logic up_q;
  logic value_q;
  logic [WORD_SEL_W-1:0] region_lo_word_q;
  logic [WORD_SEL_W-1:0] region_hi_word_q;
  logic [WORD_BITS-1:0] first_bits_q;
  logic [WORD_SEL_W-1:0] second_word_q;
  logic second_found_q;
  logic [WORD_BITS-1:0] second_bits_q;
  logic done_q;
  logic found_q;
  logic [ENTRY_W-1:0] index_q;

  logic [WORD_SEL_W-1:0] from_word;
  logic [BIT_SEL_W-1:0] from_bit;
  logic [WORD_SEL_W-1:0] word_sel;
  logic [WORD_BITS-1:0] word_bits;
  logic [WORD_BITS-1:0] bit_keep;
  logic [MAP_WORDS-1:0] summary;
  logic [MAP_WORDS-1:0] word_keep;
  logic [MAP_WORDS-1:0] summary_hits;
  logic [WORD_SEL_W-1:0] summary_pick;
  logic [BIT_SEL_W-1:0] first_pick;
  logic [BIT_SEL_W-1:0] second_pick;

  assign from_word = from_q[ENTRY_W-1:BIT_SEL_W];
  assign from_bit  = from_q[BIT_SEL_W-1:0];

  // shared word multiplexer
  assign word_sel  = (state_q == SEARCH_FIRST) ? from_word : second_word_q;
  assign word_bits = bits_q[word_sel] ^ {WORD_BITS{!value_q}};

  always_comb begin
    if (up_q) begin
      bit_keep = Ones << from_bit;
    end else begin
      bit_keep = ~((Ones << from_bit) << 1);
    end
    summary = value_q ? any_q : ~all_q;
    for (int unsigned word = 0; word < MAP_WORDS; word++) begin
      if (up_q) begin
        word_keep[word] = (WORD_SEL_W'(word) > from_word) && (WORD_SEL_W'(word) <= region_hi_word_q);
      end else begin
        word_keep[word] = (WORD_SEL_W'(word) < from_word) && (WORD_SEL_W'(word) >= region_lo_word_q);
      end
    end
    summary_hits = summary & word_keep;
  end

  assign summary_pick = WORD_SEL_W'(up_q ? lowest_set(
      PE_W'(summary_hits)
  ) : highest_set(
      PE_W'(summary_hits)
  ));
  assign first_pick = BIT_SEL_W'(up_q ? lowest_set(
      PE_W'(first_bits_q)
  ) : highest_set(
      PE_W'(first_bits_q)
  ));
  assign second_pick = BIT_SEL_W'(up_q ? lowest_set(
      PE_W'(second_bits_q)
  ) : highest_set(
      PE_W'(second_bits_q)
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEARCH_IDLE;
      from_q <= '0;
      up_q <= 1'b0;
      value_q <= 1'b0;
      region_lo_word_q <= '0;
      region_hi_word_q <= '0;
      first_bits_q <= '0;
      second_word_q <= '0;
      second_found_q <= 1'b0;
      second_bits_q <= '0;
      done_q <= 1'b0;
      found_q <= 1'b0;
      index_q <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        SEARCH_IDLE: begin
          if (search_i) begin
            from_q <= search_from_i;
            up_q <= search_up_i;
            value_q <= search_value_i;
            region_lo_word_q <= WORD_SEL_W'(first_bank_i) * WORD_SEL_W'(WORDS_PER_BANK);
            region_hi_word_q <= WORD_SEL_W'(last_bank_i) * WORD_SEL_W'(WORDS_PER_BANK)
                                + WORD_SEL_W'(WORDS_PER_BANK - 1);
            state_q <= SEARCH_FIRST;
          end
        end
        SEARCH_FIRST: begin
          first_bits_q <= word_bits & bit_keep;
          second_word_q <= summary_pick;
          second_found_q <= |summary_hits;
          state_q <= SEARCH_SECOND;
        end
        SEARCH_SECOND: begin
          if (|first_bits_q) begin
            done_q  <= 1'b1;
            found_q <= 1'b1;
            index_q <= {from_word, first_pick};
            state_q <= SEARCH_IDLE;
          end else if (!second_found_q) begin
            done_q  <= 1'b1;
            found_q <= 1'b0;
            index_q <= from_q;
            state_q <= SEARCH_IDLE;
          end else begin
            second_bits_q <= word_bits;
            state_q <= SEARCH_THIRD;
          end
        end
        SEARCH_THIRD: begin
          done_q  <= 1'b1;
          found_q <= 1'b1;
          index_q <= {second_word_q, second_pick};
          state_q <= SEARCH_IDLE;
        end
        default: state_q <= SEARCH_IDLE;
      endcase
    end
  end

  assign search_busy_o  = (state_q != SEARCH_IDLE);
  assign search_done_o  = done_q;
  assign search_found_o = found_q;
  assign search_index_o = index_q;

  // checks
  `ILA_ASSERT_KNOWN(a_update_known, update_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_search_known, search_i, clk_i, rst_ni)
  `ILA_ASSERT(a_search_when_idle, search_i |-> state_q == SEARCH_IDLE, clk_i, rst_ni)
  `ILA_ASSERT(
      a_search_from_in_region,
      search_i |-> BANK_SEL_W'(search_from_i[ENTRY_W-1:BANK_ADDR_W]) >= first_bank_i && BANK_SEL_W'(search_from_i[ENTRY_W-1:BANK_ADDR_W]) <= last_bank_i,
      clk_i, rst_ni)
  `ILA_ASSERT(
      a_update_ranges_ordered,
      update_i |-> (!set_i.valid || set_i.lo <= set_i.hi) && (!clr_i.valid || clr_i.lo <= clr_i.hi),
      clk_i, rst_ni)
  `ILA_ASSERT(
      a_found_matches,
      search_done_o && search_found_o |-> bits_q[search_index_o[ENTRY_W-1:BIT_SEL_W]][search_index_o[BIT_SEL_W-1:0]] == value_q,
      clk_i, rst_ni)
  `ILA_ASSERT(a_summary_any, any_q == any_d || update_i, clk_i, rst_ni)

endmodule
