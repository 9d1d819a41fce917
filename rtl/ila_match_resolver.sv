`include "ila_assert.svh"

module ila_match_resolver
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_COUNT_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::BANK_SEL_W;
  import ila_pkg::ENTRY_W;
  import ila_pkg::NUM_BANKS;
  import ila_pkg::TAG_W;
  import ila_pkg::pair_commit_t;
  import ila_pkg::pair_range_t;
  import ila_pkg::region_t;
  import ila_pkg::region_banks;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           lookup_valid_i,
    input  logic         [    TAG_W-1:0]                   lookup_tag_i,
    input  logic         [NUM_BANKS-1:0]                   lookup_bank_enable_i,
    input  logic                                           commit_valid_i,
    input  pair_commit_t                                   commit_i,
    input  logic         [NUM_BANKS-1:0][BANK_ENTRIES-1:0] hits_i,
    output logic                                           result_valid_o,
    output logic         [    TAG_W-1:0]                   result_tag_o,
    output logic                                           result_hit_o,
    output logic         [  ENTRY_W-1:0]                   result_entry_o
);

  // entries are handled in groups of 32 inside a bank
  localparam int unsigned GroupWidth = (BANK_ENTRIES < 32) ? BANK_ENTRIES : 32;
  localparam int unsigned GroupBits = $clog2(GroupWidth);
  localparam int unsigned GroupsPerBank = BANK_ENTRIES / GroupWidth;
  // a bank of one group still carries a one-bit group number
  localparam int unsigned GroupSelW = (GroupsPerBank > 1) ? $clog2(GroupsPerBank) : 1;

  // one priority tree size serves both levels inside a bank
  localparam int unsigned TreeWidth = (GroupWidth > GroupsPerBank) ? GroupWidth : GroupsPerBank;
  localparam int unsigned TreeBits = $clog2(TreeWidth);

  // lookup to result, cycle 4 to cycle 11
  localparam int unsigned ResultStages = 7;
  // lookup to the group stage, cycle 4 to cycle 7
  localparam int unsigned EnableStages = 3;

  typedef struct packed {
    logic any;
    logic [TreeBits-1:0] index;
  } lowest_t;

  // lowest set bit by a balanced tree of two-way choices
  function automatic lowest_t lowest_set(logic [TreeWidth-1:0] bits);
    logic [TreeWidth-1:0] any;
    logic [TreeWidth-1:0][TreeBits-1:0] index;
    any   = bits;
    index = '0;
    for (int level = 0; level < TreeBits; level++) begin
      for (int node = 0; node < (TreeWidth >> (level + 1)); node++) begin
        index[node] = any[2*node] ? index[2*node] : (index[2*node+1] | TreeBits'(1 << level));
        any[node]   = any[2*node] | any[2*node+1];
      end
    end
    return '{any: any[0], index: index[0]};
  endfunction

  // rows of one bank inside a range, both inclusive, cycle 5
  typedef struct packed {
    logic                   valid;
    logic [BANK_ADDR_W-1:0] lo;
    logic [BANK_ADDR_W-1:0] hi;
  } bank_rows_t;

  // group codes and edge masks of one bank, cycle 6
  typedef struct packed {
    logic [GroupsPerBank-1:0] inner;
    logic [GroupsPerBank-1:0] lo_edge;
    logic [GroupsPerBank-1:0] hi_edge;
    logic [GroupWidth-1:0]    lo_mask;
    logic [GroupWidth-1:0]    hi_mask;
  } range_code_t;

  function automatic logic bank_in_region(region_t region, logic [BANK_SEL_W-1:0] bank);
    return (bank >= region.first_bank) && (bank <= region.last_bank);
  endfunction

  // Bank k of the region holds rows e1 + (k1 > k) to e2 - (k > k2) of the range from (e1, k1) to
  // (e2, k2). Whether that is empty comes from three comparisons of e1 and e2 that every bank
  // shares, selected by the two column tests, to keep the increment out of the compare path. The
  // row bounds can wrap at either end of the bank, and the comparisons then leave the bank empty.
  function automatic bank_rows_t bank_rows(pair_range_t range, region_t region,
                                           logic [BANK_SEL_W-1:0] bank);
    bank_rows_t rows;
    logic [BANK_SEL_W-1:0] col;
    logic starts_later;
    logic ends_earlier;
    logic fits;
    col = bank - region.first_bank;
    starts_later = (range.lo.col > col);
    ends_earlier = (col > range.hi.col);
    case ({
      starts_later, ends_earlier
    })
      2'b00:   fits = (range.lo.row <= range.hi.row);
      2'b11:   fits = (({1'b0, range.lo.row} + (BANK_ADDR_W + 1)'(2)) <= {1'b0, range.hi.row});
      default: fits = (range.lo.row < range.hi.row);
    endcase
    rows.valid = range.valid && bank_in_region(region, bank) && fits;
    rows.lo = range.lo.row + BANK_ADDR_W'(starts_later);
    rows.hi = range.hi.row - BANK_ADDR_W'(ends_earlier);
    return rows;
  endfunction

  function automatic range_code_t range_code(bank_rows_t rows);
    range_code_t code;
    logic [GroupSelW-1:0] lo_group;
    logic [GroupSelW-1:0] hi_group;
    logic [GroupWidth-1:0] from_lo;
    logic [GroupWidth-1:0] to_hi;
    // rows are widened first, so that a bank of a single group shifts down to group 0
    lo_group = GroupSelW'({GroupSelW'(0), rows.lo} >> GroupBits);
    hi_group = GroupSelW'({GroupSelW'(0), rows.hi} >> GroupBits);
    for (int offset = 0; offset < GroupWidth; offset++) begin
      from_lo[offset] = (GroupBits'(offset) >= rows.lo[GroupBits-1:0]);
      to_hi[offset]   = (GroupBits'(offset) <= rows.hi[GroupBits-1:0]);
    end
    for (int group = 0; group < GroupsPerBank; group++) begin
      code.inner[group] = rows.valid && (GroupSelW'(group) > lo_group)
                          && (GroupSelW'(group) < hi_group);
      code.lo_edge[group] = rows.valid && (GroupSelW'(group) == lo_group);
      code.hi_edge[group] = rows.valid && (GroupSelW'(group) == hi_group);
    end
    // a range that starts and ends in one group needs both thermometers on that group
    code.lo_mask = from_lo & ((lo_group == hi_group) ? to_hi : '1);
    code.hi_mask = to_hi & ((lo_group == hi_group) ? from_lo : '1);
    return code;
  endfunction

  function automatic logic [BANK_ENTRIES-1:0] range_mask(range_code_t code);
    logic [BANK_ENTRIES-1:0] mask;
    for (int group = 0; group < GroupsPerBank; group++) begin
      mask[group*GroupWidth+:GroupWidth] = {GroupWidth{code.inner[group]}}
          | ({GroupWidth{code.lo_edge[group]}} & code.lo_mask)
          | ({GroupWidth{code.hi_edge[group]}} & code.hi_mask);
    end
    return mask;
  endfunction

  logic commit_valid_q;
  pair_commit_t commit_q;
  bank_rows_t [NUM_BANKS-1:0] clear_rows;
  bank_rows_t [NUM_BANKS-1:0] set_rows;
  bank_rows_t [NUM_BANKS-1:0] clear_rows_q;
  bank_rows_t [NUM_BANKS-1:0] set_rows_q;
  range_code_t [NUM_BANKS-1:0] clear_code_q;
  range_code_t [NUM_BANKS-1:0] set_code_q;
  logic [NUM_BANKS-1:0][BANK_ENTRIES-1:0] committed_q;

  // rows of each bank, decoded in cycle 5
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      clear_rows[bank] = bank_rows(commit_q.clr, commit_q.region, BANK_SEL_W'(bank));
      set_rows[bank]   = bank_rows(commit_q.set, commit_q.region, BANK_SEL_W'(bank));
      if (!commit_valid_q) begin
        clear_rows[bank].valid = 1'b0;
        set_rows[bank].valid   = 1'b0;
      end
    end
  end

  // commit change, registered in cycle 4 and decoded in cycles 5 and 6
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      clear_rows_q   <= '0;
      set_rows_q     <= '0;
      clear_code_q   <= '0;
      set_code_q     <= '0;
    end else begin
      commit_valid_q <= commit_valid_i;
      clear_rows_q   <= clear_rows;
      set_rows_q     <= set_rows;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        clear_code_q[bank] <= range_code(clear_rows_q[bank]);
        set_code_q[bank]   <= range_code(set_rows_q[bank]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      commit_q <= commit_i;
    end
  end

  // commit vector, updated at the end of cycle 7 after that cycle's lookup has read it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        committed_q[bank] <= (committed_q[bank] & ~range_mask(clear_code_q[bank])) |
            range_mask(set_code_q[bank]);
      end
    end
  end

  logic [ResultStages-1:0] valid_q;
  logic [EnableStages-1:0][NUM_BANKS-1:0] bank_enable_q;
  logic [NUM_BANKS-1:0][BANK_ENTRIES-1:0] hits_q;
  logic [NUM_BANKS-1:0][BANK_ENTRIES-1:0] gated_hits;
  logic [NUM_BANKS-1:0][GroupsPerBank-1:0] group_any_q;
  logic [NUM_BANKS-1:0][GroupsPerBank-1:0][GroupBits-1:0] group_index_q;
  logic [NUM_BANKS-1:0] bank_any_q;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_row_q;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] bank_before;
  logic [NUM_BANKS-1:0] bank_first;
  logic [NUM_BANKS-1:0] first_q;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] first_row_q;

  // lookup valid, cycles 5 to 11
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ResultStages-2:0], lookup_valid_i};
    end
  end

  // bank enables, cycles 5 to 7
  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      bank_enable_q[0] <= lookup_bank_enable_i;
    end
    for (int stage = 1; stage < EnableStages; stage++) begin
      if (valid_q[stage-1]) begin
        bank_enable_q[stage] <= bank_enable_q[stage-1];
      end
    end
  end

  // the hits are registered as they leave the macros to give the macro output delay a whole cycle
  always_ff @(posedge clk_i) begin
    hits_q <= hits_i;
  end

  // A bank outside the lookup's region is dropped before any reduction, because a macro that is
  // not searched can hold its last hit vector or return any value.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      gated_hits[bank] = hits_q[bank] & committed_q[bank]
          & {BANK_ENTRIES{bank_enable_q[EnableStages-1][bank]}};
    end
  end

  // cycle 7, lowest hit per group
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int group = 0; group < GroupsPerBank; group++) begin
          lowest_t lowest;
          lowest = lowest_set(TreeWidth'(gated_hits[bank][group*GroupWidth+:GroupWidth]));
          group_any_q[bank][group]   <= lowest.any;
          group_index_q[bank][group] <= GroupBits'(lowest.index);
        end
      end
    end
  end

  // cycle 8, lowest row per bank
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        lowest_t lowest;
        logic [GroupBits-1:0] offset;
        lowest = lowest_set(TreeWidth'(group_any_q[bank]));
        offset = group_index_q[bank][int'(lowest.index)];
        bank_any_q[bank] <= lowest.any;
        bank_row_q[bank] <= BANK_ADDR_W'({lowest.index, offset});
      end
    end
  end

  // Cycle 9 finds the bank with the lowest (row, bank) pair and cycle 10 selects its row. One row
  // comparison per pair of banks serves both banks of the pair.
  always_comb begin
    bank_before = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int other = bank + 1; other < NUM_BANKS; other++) begin
        bank_before[bank][other] = (bank_row_q[bank] <= bank_row_q[other]);
        bank_before[other][bank] = !bank_before[bank][other];
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_first[bank] = bank_any_q[bank];
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank) begin
          bank_first[bank] &= !(bank_any_q[other] && bank_before[other][bank]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      first_q     <= bank_first;
      first_row_q <= bank_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      logic [ENTRY_W-1:0] entry;
      entry = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        entry |= {ENTRY_W{first_q[bank]}} & {(ENTRY_W - BANK_ADDR_W)'(bank), first_row_q[bank]};
      end
      result_hit_o   <= |first_q;
      result_entry_o <= entry;
    end
  end

  assign result_valid_o = valid_q[ResultStages-1];

  logic tag_valid;

  ila_delay #(
      .Width(TAG_W),
      .Depth(ResultStages)
  ) u_tag_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lookup_valid_i),
      .data_i (lookup_tag_i),
      .valid_o(tag_valid),
      .data_o (result_tag_o)
  );

  function automatic logic in_region(logic [NUM_BANKS-1:0] region,
                                     logic [ENTRY_W-BANK_ADDR_W-1:0] bank);
    return region[bank];
  endfunction

  function automatic logic pair_range_fits(pair_range_t range, region_t region);
    return !range.valid ||
        ((range.lo <= range.hi) && (BANK_COUNT_W'(range.lo.col) < region_banks(region)) &&
         (BANK_COUNT_W'(range.hi.col) < region_banks(region)));
  endfunction

  // positions of a range and rows that its bank parts hold, compared after the decode
  function automatic int unsigned range_span(pair_range_t range, region_t region);
    int unsigned banks;
    banks = int'(region_banks(region));
    if (!range.valid) return 0;
    return (int'(range.hi.row) * banks + int'(range.hi.col))
        - (int'(range.lo.row) * banks + int'(range.lo.col)) + 1;
  endfunction

  function automatic int unsigned rows_total(bank_rows_t [NUM_BANKS-1:0] rows);
    int unsigned total;
    total = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (rows[bank].valid) total += int'(rows[bank].hi) - int'(rows[bank].lo) + 1;
    end
    return total;
  endfunction

  function automatic logic part_empty(logic range_valid, region_t region,
                                      bank_rows_t [NUM_BANKS-1:0] rows);
    logic empty;
    empty = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      empty |= range_valid && bank_in_region(region, BANK_SEL_W'(bank)) && !rows[bank].valid;
    end
    return empty;
  endfunction

  function automatic logic part_outside(region_t region, bank_rows_t [NUM_BANKS-1:0] rows);
    logic outside;
    outside = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      outside |= rows[bank].valid && !bank_in_region(region, BANK_SEL_W'(bank));
    end
    return outside;
  endfunction

  // checks
  `ILA_ASSERT_KNOWN(a_lookup_valid_known, lookup_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_valid_known, commit_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_tag_known, !lookup_valid_i || !$isunknown(lookup_tag_i), clk_i, rst_ni)
  `ILA_ASSERT(a_commit_known, !commit_valid_i || !$isunknown(commit_i), clk_i, rst_ni)
  `ILA_ASSERT(a_region_ordered,
              !commit_valid_i || (commit_i.region.first_bank <= commit_i.region.last_bank), clk_i,
              rst_ni)
  `ILA_ASSERT(a_clear_fits, !commit_valid_i || pair_range_fits(commit_i.clr, commit_i.region),
              clk_i, rst_ni)
  `ILA_ASSERT(a_set_fits, !commit_valid_i || pair_range_fits(commit_i.set, commit_i.region), clk_i,
              rst_ni)
  `ILA_ASSERT(a_clear_rows_in_region, !part_outside(commit_q.region, clear_rows), clk_i, rst_ni)
  `ILA_ASSERT(a_set_rows_in_region, !part_outside(commit_q.region, set_rows), clk_i, rst_ni)
  `ILA_ASSERT(a_clear_rows_span, !commit_valid_q || (rows_total(clear_rows) == range_span(
              commit_q.clr, commit_q.region)), clk_i, rst_ni)
  `ILA_ASSERT(a_set_rows_span, !commit_valid_q || (rows_total(set_rows) == range_span(
              commit_q.set, commit_q.region)), clk_i, rst_ni)
  `ILA_ASSERT(a_bank_enable_known, !lookup_valid_i || !$isunknown(lookup_bank_enable_i), clk_i,
              rst_ni)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    `ILA_ASSERT(a_hits_known, !(valid_q[1] && bank_enable_q[1][bank]) || !$isunknown(hits_i[bank]),
                clk_i, rst_ni)
  end
  `ILA_ASSERT(a_one_first, !valid_q[4] || $onehot0(bank_first), clk_i, rst_ni)
  `ILA_ASSERT(a_first_when_any, !valid_q[4] || ((bank_first != '0) == (bank_any_q != '0)), clk_i,
              rst_ni)
  `ILA_ASSERT(a_hit_in_region, result_valid_o && result_hit_o |-> in_region(
                               $past(lookup_bank_enable_i, ResultStages),
                               result_entry_o[ENTRY_W-1:BANK_ADDR_W]), clk_i, rst_ni)
  `ILA_ASSERT(a_tag_aligned, tag_valid == result_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_miss_entry_zero, !result_valid_o || result_hit_o || (result_entry_o == '0), clk_i,
              rst_ni)
  `ILA_COVER(c_commit_with_lookup, commit_valid_i && lookup_valid_i, clk_i, rst_ni)
  `ILA_COVER(c_clear_and_set, commit_valid_i && commit_i.clr.valid && commit_i.set.valid, clk_i,
             rst_ni)
  `ILA_COVER(c_region_of_three, commit_valid_i && (region_banks(commit_i.region) == 3), clk_i,
             rst_ni)
  `ILA_COVER(c_region_of_five, commit_valid_i && (region_banks(commit_i.region) == 5), clk_i,
             rst_ni)
  `ILA_COVER(c_region_of_seven, commit_valid_i && (region_banks(commit_i.region) == 7), clk_i,
             rst_ni)
  `ILA_COVER(
      c_set_wraps_to_first_bank, commit_valid_i && commit_i.set.valid && (region_banks(
      commit_i.region) > 1) && (commit_i.set.lo.col == BANK_SEL_W'(region_banks(commit_i.region
      ) - 1)) && (commit_i.set.hi.row == commit_i.set.lo.row + 1'b1) && (commit_i.set.hi.col == '0),
      clk_i, rst_ni)
  `ILA_COVER(c_set_part_empty, commit_valid_q && part_empty(commit_q.set.valid, commit_q.region,
                                                            set_rows), clk_i, rst_ni)
  `ILA_COVER(c_clear_part_empty, commit_valid_q && part_empty(commit_q.clr.valid, commit_q.region,
                                                              clear_rows), clk_i, rst_ni)
  `ILA_COVER(c_idle_bank_hits, valid_q[2] && ((hits_q & committed_q) != (gated_hits)), clk_i,
             rst_ni)
  `ILA_COVER(c_row_before_bank, valid_q[4] && (bank_first != (bank_any_q & -bank_any_q)), clk_i,
             rst_ni)
  `ILA_COVER(c_result_hit, result_valid_o && result_hit_o, clk_i, rst_ni)
  `ILA_COVER(c_result_miss, result_valid_o && !result_hit_o, clk_i, rst_ni)

endmodule
