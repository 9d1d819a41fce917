`include "ila_assert.svh"

module ila_action_fetch
  import ila_pkg::ACTION_W;
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::ENTRY_W;
  import ila_pkg::NUM_BANKS;
  import ila_pkg::TAG_W;
  import ila_pkg::result_t;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     lookup_valid_i,
    input  logic    [    TAG_W-1:0]                  lookup_tag_i,
    input  logic                                     lookup_hit_i,
    input  logic    [  ENTRY_W-1:0]                  lookup_entry_i,
    input  logic    [NUM_BANKS-1:0]                  write_valid_i,
    input  logic    [NUM_BANKS-1:0][BANK_ADDR_W-1:0] write_row_i,
    input  logic    [NUM_BANKS-1:0][   ACTION_W-1:0] write_action_i,
    output logic                                     result_valid_o,
    output result_t                                  result_o
);

  // read latency of the RAM wrapper
  localparam int unsigned ReadStages = 2;
  localparam int unsigned PartSelW = ENTRY_W - BANK_ADDR_W;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic                 hit;
    logic [ENTRY_W-1:0]   entry;
    logic [NUM_BANKS-1:0] part;
  } pending_t;

  logic [PartSelW-1:0] lookup_part;
  logic [BANK_ADDR_W-1:0] lookup_row;
  logic [NUM_BANKS-1:0] part_read;
  logic [NUM_BANKS-1:0][ACTION_W-1:0] part_action;
  logic [ACTION_W-1:0] action;
  pending_t lookup;
  logic pending_valid;
  pending_t pending;
  result_t result_d;

  assign lookup_part = lookup_entry_i[ENTRY_W-1:BANK_ADDR_W];
  assign lookup_row  = lookup_entry_i[BANK_ADDR_W-1:0];

  // action read in cycle 11, from the winner's part only and skipped on a miss
  for (genvar part = 0; part < NUM_BANKS; part++) begin : g_part
    assign part_read[part] = lookup_valid_i && lookup_hit_i && (lookup_part == PartSelW'(part));

    ila_sram_sp #(
        .Width(ACTION_W),
        .Depth(BANK_ENTRIES)
    ) u_actions (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write_valid_i[part] || part_read[part]),
        .we_i   (write_valid_i[part]),
        .addr_i (write_valid_i[part] ? write_row_i[part] : lookup_row),
        .wdata_i(write_action_i[part]),
        .rdata_o(part_action[part])
    );

    // a write slot carries no lookup, so the one port of a part is never contended
    `ILA_ASSERT(a_write_alone, !(lookup_valid_i && write_valid_i[part]), clk_i, rst_ni)
    `ILA_ASSERT(a_write_known, !write_valid_i[part] || !$isunknown(
                {write_row_i[part], write_action_i[part]}), clk_i, rst_ni)
    `ILA_COVER(c_write_then_lookup, $past(write_valid_i[part]
               ) && part_read[part] && (lookup_row == $past(write_row_i[part])), clk_i, rst_ni)
  end

  // lookup delay in cycles 12 and 13, with the part select as a one-hot vector
  assign lookup = '{
          tag: lookup_tag_i,
          hit: lookup_hit_i,
          entry: lookup_entry_i,
          part: part_read
      };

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

  // part select, zero on a miss
  always_comb begin
    action = '0;
    for (int unsigned part = 0; part < NUM_BANKS; part++) begin
      action |= pending.part[part] ? part_action[part] : '0;
    end
  end

  // action and entry are zero on a miss
  always_comb begin
    result_d                      = '0;
    result_d.hit                  = pending.hit;
    result_d.tag                  = pending.tag;
    result_d.action[ACTION_W-1:0] = action;
    if (pending.hit) begin
      result_d.entry[ENTRY_W-1:0] = pending.entry;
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

  `ILA_ASSERT_KNOWN(a_lookup_valid_known, lookup_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_valid_known, write_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_lookup_known, !lookup_valid_i || !$isunknown
              ({lookup_tag_i, lookup_hit_i, lookup_entry_i}), clk_i, rst_ni)
  `ILA_ASSERT(a_one_part_read, $onehot0(part_read), clk_i, rst_ni)
  `ILA_ASSERT(a_pending_part, !pending_valid || (pending.hit ? $onehot(pending.part)
              : pending.part == '0), clk_i, rst_ni)
  `ILA_ASSERT(a_miss_result_zero,
              !result_valid_o || result_o.hit || (result_o.entry == '0 && result_o.action == '0),
              clk_i, rst_ni)
  `ILA_COVER(c_hit_result, result_valid_o && result_o.hit, clk_i, rst_ni)
  `ILA_COVER(c_full_slot_write, write_valid_i == '1, clk_i, rst_ni)

endmodule
