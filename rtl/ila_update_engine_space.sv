`include "ila_assert.svh"

module ila_update_engine_space
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         update_i,
    input entry_range_t fill_i,
    input entry_range_t free_i,

    input  logic [BANK_SEL_W-1:0] first_bank_i,
    input  logic [BANK_SEL_W-1:0] last_bank_i,
    input  logic [   COUNT_W-1:0] need_i,
    output logic                  region_full_o,
    output logic                  region_free_valid_o
);

  localparam int unsigned BankCountW = BANK_ADDR_W + 1;
  localparam int unsigned PairW = BankCountW + 1;
  localparam int unsigned Pairs = NUM_BANKS / 2;

  // region count settle time
  localparam int unsigned SettleCycles = 4;
  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  logic [NUM_BANKS-1:0][BankCountW-1:0] bank_free_q;
  logic [NUM_BANKS-1:0][BankCountW-1:0] fill_part_q;
  logic [NUM_BANKS-1:0][BankCountW-1:0] free_part_q;
  logic apply_q;
  logic [Pairs-1:0][PairW-1:0] region_pair_q;
  logic [SPAN_W-1:0] region_free;
  logic region_full_q;
  logic [BANK_SEL_W-1:0] first_bank_q;
  logic [BANK_SEL_W-1:0] last_bank_q;
  logic [SettleW-1:0] settle_q;

  function automatic logic [BankCountW-1:0] bank_part(input entry_range_t range,
                                                      input logic [BANK_SEL_W-1:0] bank);
    logic [BANK_SEL_W-1:0] lo_bank;
    logic [BANK_SEL_W-1:0] hi_bank;
    logic [BankCountW-1:0] lo_offset;
    logic [BankCountW-1:0] hi_offset;
    lo_bank = BANK_SEL_W'(range.lo[ENTRY_W-1:BANK_ADDR_W]);
    hi_bank = BANK_SEL_W'(range.hi[ENTRY_W-1:BANK_ADDR_W]);
    lo_offset = (bank == lo_bank) ? BankCountW'(range.lo[BANK_ADDR_W-1:0]) : '0;
    hi_offset = (bank == hi_bank) ? BankCountW'(range.hi[BANK_ADDR_W-1:0])
                                  : BankCountW'(BANK_ENTRIES - 1);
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

  // bank shares of an update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_part_q <= '0;
      free_part_q <= '0;
      apply_q <= 1'b0;
    end else begin
      apply_q <= update_i;
      if (update_i) begin
        for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
          fill_part_q[bank] <= bank_part(fill_i, BANK_SEL_W'(bank));
          free_part_q[bank] <= bank_part(free_i, BANK_SEL_W'(bank));
        end
      end
    end
  end

  // counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_free_q <= {NUM_BANKS{BankCountW'(BANK_ENTRIES)}};
    end else if (apply_q) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        bank_free_q[bank] <= bank_free_q[bank] + free_part_q[bank] - fill_part_q[bank];
      end
    end
  end

  // free entries of the command's region, two cycles behind the counts
  always_comb begin
    region_free = '0;
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      region_free = region_free + SPAN_W'(region_pair_q[pair]);
    end
  end

  // The FULL check is registered here, because in the plan stage it would lie between an input
  // and an output port. The flag lags need_i by a cycle, and the plan stage reads it no earlier
  // than the second cycle after it loads a header.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_pair_q <= '0;
      region_full_q <= 1'b0;
    end else begin
      for (int unsigned pair = 0; pair < Pairs; pair++) begin
        region_pair_q[pair] <= (in_region(BANK_SEL_W'(2 * pair), first_bank_i, last_bank_i) ?
                                PairW'(bank_free_q[2*pair]) : '0) +
            (in_region(BANK_SEL_W'(2 * pair + 1), first_bank_i, last_bank_i) ?
             PairW'(bank_free_q[2*pair+1]) : '0);
      end
      region_full_q <= COUNT_W'(region_free) < need_i;
    end
  end

  // settle timer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_bank_q <= '0;
      last_bank_q <= '0;
      settle_q <= SettleW'(SettleCycles);
    end else begin
      first_bank_q <= first_bank_i;
      last_bank_q  <= last_bank_i;
      if (update_i || first_bank_i != first_bank_q || last_bank_i != last_bank_q) begin
        settle_q <= SettleW'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  assign region_full_o = region_full_q;
  assign region_free_valid_o = (settle_q == '0);

  // checks
  `ILA_ASSERT_KNOWN(a_update_known, update_i, clk_i, rst_ni)
  `ILA_ASSERT(
      a_update_ranges_ordered,
      update_i |-> (!fill_i.valid || fill_i.lo <= fill_i.hi) && (!free_i.valid || free_i.lo <= free_i.hi),
      clk_i, rst_ni)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `ILA_ASSERT(a_bank_free_bounded, bank_free_q[bank] <= BankCountW'(BANK_ENTRIES), clk_i, rst_ni)
    `ILA_ASSERT(a_no_overfill,
                apply_q |-> bank_free_q[bank] + free_part_q[bank] >= fill_part_q[bank], clk_i,
                rst_ni)
  end
  `ILA_ASSERT(a_full_of_count,
              region_free_valid_o && $stable(need_i) |-> region_full_q == (COUNT_W'(region_free) < need_i),
              clk_i, rst_ni)

endmodule
