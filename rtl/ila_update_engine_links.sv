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

  logic next_req;
  logic next_we;
  logic [RULE_W-1:0] next_addr;
  link_t next_wdata;
  logic prev_req;
  logic prev_we;
  logic [RULE_W-1:0] prev_addr;
  link_t prev_wdata;
  link_t next_rdata;
  link_t prev_rdata;
  link_t next_q;
  link_t prev_q;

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

    // the deleted rule's links come from the read registers
    if (delete_write_q) begin
      next_req = prev_q.found;
      next_we = 1'b1;
      next_addr = prev_q.rule;
      next_wdata = next_q;
      prev_req = next_q.found;
      prev_we = 1'b1;
      prev_addr = next_q.rule;
      prev_wdata = prev_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= 1'b0;
      delete_read_q <= 1'b0;
      delete_data_q <= 1'b0;
      delete_write_q <= 1'b0;
    end else begin
      insert_q <= insert_i;
      delete_read_q <= delete_i;
      delete_data_q <= delete_read_q;
      delete_write_q <= delete_data_q;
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
      .rdata_o(next_rdata)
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
      .rdata_o(prev_rdata)
  );

  // The read words are registered before they leave the unit, because the macro output and its
  // row select do not fit a cycle together with the route to the planner and the mover. Every
  // user samples them three cycles after the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      prev_q <= '0;
    end else begin
      next_q <= next_rdata;
      prev_q <= prev_rdata;
    end
  end

  assign next_o = next_q;
  assign prev_o = prev_q;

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

`ifndef SYNTHESIS
  // reads in flight, for the checks below
  logic [1:0] next_reads_q;
  logic [1:0] prev_reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_reads_q <= '0;
      prev_reads_q <= '0;
    end else begin
      next_reads_q <= {next_reads_q[0], next_req && !next_we};
      prev_reads_q <= {prev_reads_q[0], prev_req && !prev_we};
    end
  end
`endif

  // the word that a read returns is on the port in the cycle after the RAM gives it
  `ILA_ASSERT(a_next_registered, next_reads_q[1] |=> next_o == $past(next_rdata), clk_i, rst_ni)
  `ILA_ASSERT(a_prev_registered, prev_reads_q[1] |=> prev_o == $past(prev_rdata), clk_i, rst_ni)

endmodule
