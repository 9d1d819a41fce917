`include "ila_assert.svh"

module ila_action_fetch
  import ila_pkg::ACTION_W;
  import ila_pkg::ENTRY_W;
  import ila_pkg::NUM_ENTRIES;
  import ila_pkg::TAG_W;
  import ila_pkg::result_t;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   lookup_valid_i,
    input  logic    [   TAG_W-1:0] lookup_tag_i,
    input  logic                   lookup_hit_i,
    input  logic    [ ENTRY_W-1:0] lookup_entry_i,
    input  logic                   write_valid_i,
    input  logic    [ ENTRY_W-1:0] write_entry_i,
    input  logic    [ACTION_W-1:0] write_action_i,
    output logic                   result_valid_o,
    output result_t                result_o
);

  // read latency of the RAM wrapper
  localparam int unsigned ReadStages = 2;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic               hit;
    logic [ENTRY_W-1:0] entry;
  } pending_t;

  logic [ACTION_W-1:0] action;
  pending_t lookup;
  logic pending_valid;
  pending_t pending;
  result_t result_d;

  // action read in cycle 11, skipped on a miss
  ila_sram_sp #(
      .Width(ACTION_W),
      .Depth(NUM_ENTRIES)
  ) u_actions (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (write_valid_i || (lookup_valid_i && lookup_hit_i)),
      .we_i   (write_valid_i),
      .addr_i (write_valid_i ? write_entry_i : lookup_entry_i),
      .wdata_i(write_action_i),
      .rdata_o(action)
  );

  // lookup delay in cycles 12 and 13
  assign lookup = '{tag: lookup_tag_i, hit: lookup_hit_i, entry: lookup_entry_i};

  ila_delay #(
      .Width($bits(pending_t)),
      .Depth(ReadStages)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lookup_valid_i),
      .data_i (lookup),
      .valid_o(pending_valid),
      .data_o (pending)
  );

  // action and entry are zero on a miss
  always_comb begin
    result_d     = '0;
    result_d.hit = pending.hit;
    result_d.tag = pending.tag;
    if (pending.hit) begin
      result_d.entry[ENTRY_W-1:0]   = pending.entry;
      result_d.action[ACTION_W-1:0] = action;
    end
  end

  // result register in cycle 13
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= pending_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_valid) begin
      result_o <= result_d;
    end
  end

  // a write slot carries no lookup, so the one port is never contended
  `ILA_ASSERT(a_write_alone, !(lookup_valid_i && write_valid_i), clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_lookup_valid_known, lookup_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_valid_known, write_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_lookup_known, !lookup_valid_i || !$isunknown
              ({lookup_tag_i, lookup_hit_i, lookup_entry_i}), clk_i, rst_ni)
  `ILA_ASSERT(a_write_known, !write_valid_i || !$isunknown({write_entry_i, write_action_i}), clk_i,
              rst_ni)
  `ILA_ASSERT(a_miss_result_zero,
              !result_valid_o || result_o.hit || (result_o.entry == '0 && result_o.action == '0),
              clk_i, rst_ni)
  `ILA_COVER(c_hit_result, result_valid_o && result_o.hit, clk_i, rst_ni)
  `ILA_COVER(c_write_then_lookup, $past(write_valid_i)
             && lookup_valid_i && lookup_hit_i && (lookup_entry_i == $past(write_entry_i)), clk_i,
             rst_ni)

endmodule
