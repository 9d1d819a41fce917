`include "ila_assert.svh"

module ila_update_engine_space
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input entry_range_t fill_i,
    input entry_range_t free_i,
    input logic         move_i,
    input logic         commit_i,

    input  logic [BANK_SEL_W-1:0] first_bank_i,
    input  logic [BANK_SEL_W-1:0] last_bank_i,
    output logic [    SPAN_W-1:0] region_free_o,
    output logic [     ENTRY_W:0] occupied_o
);

  localparam int unsigned BANK_COUNT_W = BANK_ADDR_W + 1;
  localparam int unsigned PAIR_W = BANK_COUNT_W + 1;
  localparam int unsigned PAIRS = NUM_BANKS / 2;

  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] bank_free_q;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] fill_part_q;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] free_part_q;
  logic [SPAN_W-1:0] fill_length_q;
  logic [SPAN_W-1:0] free_length_q;
  logic [ENTRY_W:0] occupied_q;
  logic [PAIRS-1:0][PAIR_W-1:0] region_pair_q;
  logic [SPAN_W-1:0] region_free_q;
  logic [SPAN_W-1:0] region_free;

  function automatic logic [BANK_COUNT_W-1:0] bank_part(input entry_range_t range,
                                                        input logic [BANK_SEL_W-1:0] bank);
    logic [  BANK_SEL_W-1:0] lo_bank;
    logic [  BANK_SEL_W-1:0] hi_bank;
    logic [BANK_COUNT_W-1:0] lo_offset;
    logic [BANK_COUNT_W-1:0] hi_offset;
    lo_bank = BANK_SEL_W'(range.lo[ENTRY_W-1:BANK_ADDR_W]);
    hi_bank = BANK_SEL_W'(range.hi[ENTRY_W-1:BANK_ADDR_W]);
    lo_offset = (bank == lo_bank) ? BANK_COUNT_W'(range.lo[BANK_ADDR_W-1:0]) : '0;
    hi_offset = (bank == hi_bank) ? BANK_COUNT_W'(range.hi[BANK_ADDR_W-1:0])
                                  : BANK_COUNT_W'(BANK_ENTRIES - 1);
    if (!range.valid || bank < lo_bank || bank > hi_bank) begin
      return '0;
    end
    return hi_offset - lo_offset + 1'b1;
  endfunction

  function automatic logic in_region(input logic [BANK_SEL_W-1:0] bank,
                                     input logic [BANK_SEL_W-1:0] first,
                                     input logic [BANK_SEL_W-1:0] last);
    return (bank >= first) && (bank <= last);
  endfunction

  // the ranges settle a cycle before the commit change is offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_part_q   <= '0;
      free_part_q   <= '0;
      fill_length_q <= '0;
      free_length_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        fill_part_q[bank] <= bank_part(fill_i, BANK_SEL_W'(bank));
        free_part_q[bank] <= bank_part(free_i, BANK_SEL_W'(bank));
      end
      fill_length_q <= fill_i.valid ? SPAN_W'(fill_i.hi - fill_i.lo) + 1'b1 : '0;
      free_length_q <= free_i.valid ? SPAN_W'(free_i.hi - free_i.lo) + 1'b1 : '0;
    end
  end

  // counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_free_q <= {NUM_BANKS{BANK_COUNT_W'(BANK_ENTRIES)}};
      occupied_q  <= '0;
    end else if (commit_i) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        bank_free_q[bank] <= bank_free_q[bank] + free_part_q[bank] - fill_part_q[bank];
      end
      occupied_q <= occupied_q + fill_length_q - free_length_q;
    end
  end

  // free entries of the command's region, two cycles behind the counts
  always_comb begin
    region_free = '0;
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      region_free = region_free + SPAN_W'(region_pair_q[pair]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_pair_q <= '0;
      region_free_q <= '0;
    end else begin
      for (int unsigned pair = 0; pair < PAIRS; pair++) begin
        region_pair_q[pair] <= (in_region(BANK_SEL_W'(2 * pair), first_bank_i, last_bank_i) ?
                                PAIR_W'(bank_free_q[2*pair]) : '0) +
            (in_region(BANK_SEL_W'(2 * pair + 1), first_bank_i, last_bank_i) ?
             PAIR_W'(bank_free_q[2*pair+1]) : '0);
      end
      region_free_q <= region_free;
    end
  end

  assign region_free_o = region_free_q;
  assign occupied_o = occupied_q;

  `ILA_ASSERT_KNOWN(a_commit_known, commit_i, clk_i, rst_ni)
  `ILA_ASSERT(a_ranges_settled, commit_i |-> $stable(fill_i) && $stable(free_i), clk_i, rst_ni)
  `ILA_ASSERT(a_move_balanced, commit_i && move_i |-> fill_length_q == free_length_q, clk_i, rst_ni)
  `ILA_ASSERT(a_occupied_bounded, occupied_q <= (ENTRY_W + 1)'(NUM_ENTRIES), clk_i, rst_ni)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `ILA_ASSERT(a_bank_free_bounded, bank_free_q[bank] <= BANK_COUNT_W'(BANK_ENTRIES), clk_i,
                rst_ni)
    `ILA_ASSERT(a_no_overfill,
                commit_i |-> bank_free_q[bank] + free_part_q[bank] >= fill_part_q[bank], clk_i,
                rst_ni)
  end

endmodule
