`include "ila_assert.svh"

module ila_commit_convert
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_COUNT_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::BANK_SEL_W;
  import ila_pkg::ENTRY_W;
  import ila_pkg::QUOTIENT_W;
  import ila_pkg::commit_t;
  import ila_pkg::entry_range_t;
  import ila_pkg::pair_commit_t;
  import ila_pkg::pair_range_t;
  import ila_pkg::pair_t;
  import ila_pkg::region_t;
  import ila_pkg::bank_quotient;
  import ila_pkg::region_banks;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         commit_valid_i,
    input  commit_t      commit_i,
    output logic         commit_valid_o,
    output pair_commit_t commit_o
);

  // set low, set high, clear low, clear high
  localparam int unsigned NumEnds = 4;

  typedef logic [NumEnds-1:0][QUOTIENT_W-1:0] ends_t;

  function automatic ends_t region_offsets(commit_t commit);
    ends_t offsets;
    logic [NumEnds-1:0][ENTRY_W-1:0] positions;
    positions = {commit.clr.hi, commit.clr.lo, commit.set.hi, commit.set.lo};
    for (int unsigned index = 0; index < NumEnds; index++) begin
      offsets[index] = QUOTIENT_W'(positions[index])
          - (QUOTIENT_W'(commit.region.first_bank) << BANK_ADDR_W);
    end
    return offsets;
  endfunction

  logic offset_valid_q;
  region_t offset_region_q;
  logic [BANK_COUNT_W-1:0] offset_banks_q;
  logic offset_set_valid_q;
  logic offset_clear_valid_q;
  ends_t offset_q;

  logic quotient_valid_q;
  region_t quotient_region_q;
  logic [BANK_COUNT_W-1:0] quotient_banks_q;
  logic quotient_set_valid_q;
  logic quotient_clear_valid_q;
  ends_t quotient_offset_q;
  ends_t quotient_q;

  ends_t remainder;
  pair_t [NumEnds-1:0] pairs;

  // valid chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q   <= 1'b0;
      quotient_valid_q <= 1'b0;
      commit_valid_o   <= 1'b0;
    end else begin
      offset_valid_q   <= commit_valid_i;
      quotient_valid_q <= offset_valid_q;
      commit_valid_o   <= quotient_valid_q;
    end
  end

  // offsets from the first position of the region
  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      offset_region_q      <= commit_i.region;
      offset_banks_q       <= region_banks(commit_i.region);
      offset_set_valid_q   <= commit_i.set.valid;
      offset_clear_valid_q <= commit_i.clr.valid;
      offset_q             <= region_offsets(commit_i);
    end
  end

  // rows by the reciprocal multiply
  always_ff @(posedge clk_i) begin
    if (offset_valid_q) begin
      quotient_region_q      <= offset_region_q;
      quotient_banks_q       <= offset_banks_q;
      quotient_set_valid_q   <= offset_set_valid_q;
      quotient_clear_valid_q <= offset_clear_valid_q;
      quotient_offset_q      <= offset_q;
      for (int unsigned index = 0; index < NumEnds; index++) begin
        quotient_q[index] <= bank_quotient(offset_q[index], offset_banks_q);
      end
    end
  end

  // columns from the remainders
  always_comb begin
    for (int unsigned index = 0; index < NumEnds; index++) begin
      remainder[index] = quotient_offset_q[index]
          - QUOTIENT_W'(quotient_q[index] * QUOTIENT_W'(quotient_banks_q));
      pairs[index].row = quotient_q[index][BANK_ADDR_W-1:0];
      pairs[index].col = remainder[index][BANK_SEL_W-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (quotient_valid_q) begin
      commit_o.region    <= quotient_region_q;
      commit_o.set.valid <= quotient_set_valid_q;
      commit_o.set.lo    <= pairs[0];
      commit_o.set.hi    <= pairs[1];
      commit_o.clr.valid <= quotient_clear_valid_q;
      commit_o.clr.lo    <= pairs[2];
      commit_o.clr.hi    <= pairs[3];
    end
  end

  function automatic logic range_in_region(entry_range_t range, region_t region);
    int unsigned first;
    int unsigned limit;
    first = int'(region.first_bank) * BANK_ENTRIES;
    limit = (int'(region.last_bank) + 1) * BANK_ENTRIES;
    return !range.valid || ((range.lo <= range.hi) && (int'(range.lo) >= first)
                            && (int'(range.hi) < limit));
  endfunction

  function automatic logic range_ordered(pair_range_t range);
    return !range.valid || (range.lo <= range.hi);
  endfunction

  // checks
  `ILA_ASSERT_KNOWN(a_commit_valid_known, commit_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_commit_known, !commit_valid_i || !$isunknown(commit_i), clk_i, rst_ni)
  `ILA_ASSERT(a_region_ordered,
              !commit_valid_i || (commit_i.region.first_bank <= commit_i.region.last_bank), clk_i,
              rst_ni)
  `ILA_ASSERT(a_set_in_region, !commit_valid_i || range_in_region(commit_i.set, commit_i.region),
              clk_i, rst_ni)
  `ILA_ASSERT(a_clear_in_region, !commit_valid_i || range_in_region(commit_i.clr, commit_i.region),
              clk_i, rst_ni)
`ifndef SYNTHESIS
  logic [NumEnds-1:0] end_valid;
  assign end_valid = {{2{quotient_clear_valid_q}}, {2{quotient_set_valid_q}}};
`endif

  for (genvar index = 0; index < NumEnds; index++) begin : g_end_checks
    `ILA_ASSERT(
        a_row_in_bank,
        !(quotient_valid_q && end_valid[index]) || (quotient_q[index] < QUOTIENT_W'(BANK_ENTRIES)),
        clk_i, rst_ni)
    `ILA_ASSERT(a_remainder_below_banks,
                !(quotient_valid_q && end_valid[index])
                                         || (remainder[index] < QUOTIENT_W'(quotient_banks_q)),
                clk_i, rst_ni)
  end
  `ILA_ASSERT(a_set_pairs_ordered, !commit_valid_o || range_ordered(commit_o.set), clk_i, rst_ni)
  `ILA_ASSERT(a_clear_pairs_ordered, !commit_valid_o || range_ordered(commit_o.clr), clk_i, rst_ni)
  `ILA_COVER(c_region_of_three, commit_valid_i && (region_banks(commit_i.region) == 3), clk_i,
             rst_ni)
  `ILA_COVER(c_region_of_five, commit_valid_i && (region_banks(commit_i.region) == 5), clk_i,
             rst_ni)
  `ILA_COVER(c_region_of_seven, commit_valid_i && (region_banks(commit_i.region) == 7), clk_i,
             rst_ni)
  `ILA_COVER(c_set_wraps_row,
             commit_valid_o && commit_o.set.valid && (commit_o.set.lo.row != commit_o.set.hi.row),
             clk_i, rst_ni)
  `ILA_COVER(
      c_set_last_row,
      commit_valid_o && commit_o.set.valid && (commit_o.set.hi.row == BANK_ADDR_W'(BANK_ENTRIES - 1)),
      clk_i, rst_ni)

endmodule
