`include "ila_assert.svh"

module ila_match_resolver
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::ENTRY_W;
  import ila_pkg::NUM_BANKS;
  import ila_pkg::NUM_ENTRIES;
  import ila_pkg::TAG_W;
  import ila_pkg::commit_t;
  import ila_pkg::entry_range_t;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      lookup_valid_i,
    input  logic    [    TAG_W-1:0]                   lookup_tag_i,
    input  logic    [NUM_BANKS-1:0]                   lookup_bank_enable_i,
    input  logic                                      commit_valid_i,
    input  commit_t                                   commit_i,
    input  logic    [NUM_BANKS-1:0][BANK_ENTRIES-1:0] hits_i,
    output logic                                      result_valid_o,
    output logic    [    TAG_W-1:0]                   result_tag_o,
    output logic                                      result_hit_o,
    output logic    [  ENTRY_W-1:0]                   result_entry_o
);

  // entries are handled in groups of 32 inside a bank
  localparam int unsigned GroupWidth = (BANK_ENTRIES < 32) ? BANK_ENTRIES : 32;
  localparam int unsigned GroupBits = $clog2(GroupWidth);
  localparam int unsigned GroupsPerBank = BANK_ENTRIES / GroupWidth;
  localparam int unsigned NumGroups = NUM_ENTRIES / GroupWidth;
  localparam int unsigned GroupSelW = ENTRY_W - GroupBits;

  // one priority tree size serves all three levels
  localparam int unsigned UpperWidth = (GroupWidth > GroupsPerBank) ? GroupWidth : GroupsPerBank;
  localparam int unsigned TreeWidth = (UpperWidth > NUM_BANKS) ? UpperWidth : NUM_BANKS;
  localparam int unsigned TreeBits = $clog2(TreeWidth);

  // lookup to result, cycle 4 to cycle 11
  localparam int unsigned ResultStages = 7;
  // lookup to the bank stage, cycle 4 to cycle 8
  localparam int unsigned EnableStages = 4;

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

  // range ends and offset thermometers, cycle 4
  typedef struct packed {
    logic                  valid;
    logic [GroupSelW-1:0]  lo_group;
    logic [GroupSelW-1:0]  hi_group;
    logic                  same_group;
    logic [GroupWidth-1:0] from_lo;
    logic [GroupWidth-1:0] to_hi;
  } range_ends_t;

  // group codes and edge masks, cycle 5
  typedef struct packed {
    logic [NumGroups-1:0]  inner;
    logic [NumGroups-1:0]  lo_edge;
    logic [NumGroups-1:0]  hi_edge;
    logic [GroupWidth-1:0] lo_mask;
    logic [GroupWidth-1:0] hi_mask;
  } range_code_t;

  function automatic range_ends_t range_ends(entry_range_t range);
    range_ends_t ends;
    ends.valid = range.valid && (range.lo <= range.hi);
    ends.lo_group = range.lo[ENTRY_W-1:GroupBits];
    ends.hi_group = range.hi[ENTRY_W-1:GroupBits];
    ends.same_group = (ends.lo_group == ends.hi_group);
    for (int offset = 0; offset < GroupWidth; offset++) begin
      ends.from_lo[offset] = (GroupBits'(offset) >= range.lo[GroupBits-1:0]);
      ends.to_hi[offset]   = (GroupBits'(offset) <= range.hi[GroupBits-1:0]);
    end
    return ends;
  endfunction

  function automatic range_code_t range_code(range_ends_t ends);
    range_code_t code;
    for (int group = 0; group < NumGroups; group++) begin
      code.inner[group] = ends.valid && (GroupSelW'(group) > ends.lo_group)
                          && (GroupSelW'(group) < ends.hi_group);
      code.lo_edge[group] = ends.valid && (GroupSelW'(group) == ends.lo_group);
      code.hi_edge[group] = ends.valid && (GroupSelW'(group) == ends.hi_group);
    end
    // a range that starts and ends in one group needs both thermometers on that group
    code.lo_mask = ends.from_lo & (ends.same_group ? ends.to_hi : '1);
    code.hi_mask = ends.to_hi & (ends.same_group ? ends.from_lo : '1);
    return code;
  endfunction

  function automatic logic [NUM_ENTRIES-1:0] range_mask(range_code_t code);
    logic [NUM_ENTRIES-1:0] mask;
    for (int group = 0; group < NumGroups; group++) begin
      mask[group*GroupWidth+:GroupWidth] = {GroupWidth{code.inner[group]}}
          | ({GroupWidth{code.lo_edge[group]}} & code.lo_mask)
          | ({GroupWidth{code.hi_edge[group]}} & code.hi_mask);
    end
    return mask;
  endfunction

  logic commit_valid_q;
  commit_t commit_q;
  range_ends_t clear_ends_q;
  range_ends_t set_ends_q;
  range_code_t clear_code_q;
  range_code_t set_code_q;
  logic [NUM_ENTRIES-1:0] committed_q;

  // commit change, registered in cycle 4 and decoded in cycles 5 and 6
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      clear_ends_q   <= '0;
      set_ends_q     <= '0;
      clear_code_q   <= '0;
      set_code_q     <= '0;
    end else begin
      commit_valid_q <= commit_valid_i;
      clear_ends_q   <= range_ends(commit_q.clr);
      set_ends_q     <= range_ends(commit_q.set);
      if (!commit_valid_q) begin
        clear_ends_q.valid <= 1'b0;
        set_ends_q.valid   <= 1'b0;
      end
      clear_code_q <= range_code(clear_ends_q);
      set_code_q   <= range_code(set_ends_q);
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
      committed_q <= (committed_q & ~range_mask(clear_code_q)) | range_mask(set_code_q);
    end
  end

  logic [ResultStages-1:0] valid_q;
  logic [EnableStages-1:0][NUM_BANKS-1:0] bank_enable_q;
  logic [NUM_BANKS-1:0][BANK_ENTRIES-1:0] hits_q;
  logic [NUM_ENTRIES-1:0] gated_hits;
  logic [NumGroups-1:0] group_any_q;
  logic [NumGroups-1:0][GroupBits-1:0] group_index_q;
  logic [NUM_BANKS-1:0] bank_any_q;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_addr_q;
  logic entry_hit_q;
  logic [ENTRY_W-1:0] entry_q;

  // lookup valid, cycles 5 to 11
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ResultStages-2:0], lookup_valid_i};
    end
  end

  // bank enables, cycles 5 to 8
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

  assign gated_hits = hits_q & committed_q;

  // cycle 7, lowest hit per group
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      for (int group = 0; group < NumGroups; group++) begin
        lowest_t lowest;
        lowest = lowest_set(TreeWidth'(gated_hits[group*GroupWidth+:GroupWidth]));
        group_any_q[group]   <= lowest.any;
        group_index_q[group] <= GroupBits'(lowest.index);
      end
    end
  end

  // cycle 8, lowest group per bank
  // banks outside the lookup's region are dropped here because a macro that is not searched can
  // hold its last hit vector or return any value
  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        lowest_t lowest;
        logic [GroupBits-1:0] offset;
        lowest = lowest_set(TreeWidth'(group_any_q[bank*GroupsPerBank+:GroupsPerBank]));
        offset = group_index_q[bank*GroupsPerBank+int'(lowest.index)];
        bank_any_q[bank]  <= lowest.any && bank_enable_q[EnableStages-1][bank];
        bank_addr_q[bank] <= BANK_ADDR_W'({lowest.index, offset});
      end
    end
  end

  // cycle 9, lowest bank
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      lowest_t lowest;
      lowest = lowest_set(TreeWidth'(bank_any_q));
      entry_hit_q <= lowest.any;
      entry_q <= lowest.any ? ENTRY_W'({lowest.index, bank_addr_q[lowest.index]}) : '0;
    end
  end

  // cycle 10, spare stage ahead of the result
  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      result_hit_o   <= entry_hit_q;
      result_entry_o <= entry_q;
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

  // checks
  `ILA_ASSERT_KNOWN(a_lookup_valid_known, lookup_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_valid_known, commit_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_tag_known, !lookup_valid_i || !$isunknown(lookup_tag_i), clk_i, rst_ni)
  `ILA_ASSERT(a_commit_known, !commit_valid_i || !$isunknown(commit_i), clk_i, rst_ni)
  `ILA_ASSERT(a_clear_ordered,
              !(commit_valid_i && commit_i.clr.valid) || (commit_i.clr.lo <= commit_i.clr.hi),
              clk_i, rst_ni)
  `ILA_ASSERT(a_set_ordered,
              !(commit_valid_i && commit_i.set.valid) || (commit_i.set.lo <= commit_i.set.hi),
              clk_i, rst_ni)
  `ILA_ASSERT(a_bank_enable_known, !lookup_valid_i || !$isunknown(lookup_bank_enable_i), clk_i,
              rst_ni)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    `ILA_ASSERT(a_hits_known, !(valid_q[1] && bank_enable_q[1][bank]) || !$isunknown(hits_i[bank]),
                clk_i, rst_ni)
  end
  `ILA_ASSERT(a_hit_in_region, result_valid_o && result_hit_o |-> in_region(
                               $past(lookup_bank_enable_i, ResultStages),
                               result_entry_o[ENTRY_W-1:BANK_ADDR_W]), clk_i, rst_ni)
  `ILA_ASSERT(a_tag_aligned, tag_valid == result_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_miss_entry_zero, !result_valid_o || result_hit_o || (result_entry_o == '0), clk_i,
              rst_ni)
  `ILA_COVER(c_commit_with_lookup, commit_valid_i && lookup_valid_i, clk_i, rst_ni)
  `ILA_COVER(c_clear_and_set, commit_valid_i && commit_i.clr.valid && commit_i.set.valid, clk_i,
             rst_ni)
  `ILA_COVER(c_result_hit, result_valid_o && result_hit_o, clk_i, rst_ni)
  `ILA_COVER(c_result_miss, result_valid_o && !result_hit_o, clk_i, rst_ni)

endmodule
