`include "ila_assert.svh"

module ila_update_engine_links
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               read_i,
    input  logic  [RULE_W-1:0] read_rule_i,
    output link_t              next_o,
    output link_t              prev_o,

    input logic               insert_i,
    input logic               delete_i,
    input logic  [RULE_W-1:0] rule_i,
    input link_t              rule_next_i,
    input link_t              rule_prev_i,

    output logic busy_o
);

  logic insert_q;
  logic delete_read_q;
  logic delete_data_q;
  logic delete_write_q;
  link_t deleted_next_q;
  link_t deleted_prev_q;

  logic next_req;
  logic next_we;
  logic [RULE_W-1:0] next_addr;
  link_t next_wdata;
  logic prev_req;
  logic prev_we;
  logic [RULE_W-1:0] prev_addr;
  link_t prev_wdata;

  // insert and delete sequences
  always_comb begin
    next_req = read_i;
    next_we = 1'b0;
    next_addr = read_rule_i;
    next_wdata = '0;
    prev_req = read_i;
    prev_we = 1'b0;
    prev_addr = read_rule_i;
    prev_wdata = '0;

    if (insert_i) begin
      next_req = 1'b1;
      next_we = 1'b1;
      next_addr = rule_i;
      next_wdata = rule_next_i;
      prev_req = 1'b1;
      prev_we = 1'b1;
      prev_addr = rule_i;
      prev_wdata = rule_prev_i;
    end

    if (insert_q) begin
      next_req = rule_prev_i.found;
      next_we = 1'b1;
      next_addr = rule_prev_i.rule;
      next_wdata = '{found: 1'b1, rule: rule_i};
      prev_req = rule_next_i.found;
      prev_we = 1'b1;
      prev_addr = rule_next_i.rule;
      prev_wdata = '{found: 1'b1, rule: rule_i};
    end

    if (delete_i) begin
      next_req  = 1'b1;
      next_addr = rule_i;
      prev_req  = 1'b1;
      prev_addr = rule_i;
    end

    if (delete_write_q) begin
      next_req = deleted_prev_q.found;
      next_we = 1'b1;
      next_addr = deleted_prev_q.rule;
      next_wdata = deleted_next_q;
      prev_req = deleted_next_q.found;
      prev_we = 1'b1;
      prev_addr = deleted_next_q.rule;
      prev_wdata = deleted_prev_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= 1'b0;
      delete_read_q <= 1'b0;
      delete_data_q <= 1'b0;
      delete_write_q <= 1'b0;
      deleted_next_q <= '0;
      deleted_prev_q <= '0;
    end else begin
      insert_q <= insert_i;
      delete_read_q <= delete_i;
      delete_data_q <= delete_read_q;
      delete_write_q <= delete_data_q;
      if (delete_data_q) begin
        deleted_next_q <= next_o;
        deleted_prev_q <= prev_o;
      end
    end
  end

  ila_sram_sp #(
      .Width($bits(link_t)),
      .Depth(NUM_ENTRIES)
  ) u_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (next_req),
      .we_i   (next_we),
      .addr_i (next_addr),
      .wdata_i(next_wdata),
      .rdata_o(next_o)
  );

  ila_sram_sp #(
      .Width($bits(link_t)),
      .Depth(NUM_ENTRIES)
  ) u_prev (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (prev_req),
      .we_i   (prev_we),
      .addr_i (prev_addr),
      .wdata_i(prev_wdata),
      .rdata_o(prev_o)
  );

  assign busy_o = insert_q || delete_read_q || delete_data_q || delete_write_q;

  // checks
  `ILA_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_insert_known, insert_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_delete_known, delete_i, clk_i, rst_ni)
  `ILA_ASSERT(a_one_access, $onehot0({read_i, insert_i, insert_q, delete_i, delete_read_q,
                                      delete_data_q, delete_write_q}), clk_i, rst_ni)
  `ILA_ASSERT(a_insert_held, insert_q |-> $stable(rule_i) && $stable(rule_next_i) && $stable
                             (rule_prev_i), clk_i, rst_ni)
  `ILA_ASSERT(a_delete_held, delete_read_q || delete_data_q || delete_write_q |-> $stable(rule_i),
              clk_i, rst_ni)

endmodule
