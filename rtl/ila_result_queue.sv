`include "ila_assert.svh"

module ila_result_queue
  import ila_pkg::MAX_OUTSTANDING;
  import ila_pkg::RESULT_DEPTH;
  import ila_pkg::RESULT_W;
  import ila_pkg::result_t;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_valid_i,
    input  result_t                push_i,
    output logic                   result_tvalid_o,
    input  logic                   result_tready_i,
    output logic    [RESULT_W-1:0] result_tdata_o,
    output logic                   result_taken_o
);

  localparam int unsigned CountW = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned MaxOutstanding = MAX_OUTSTANDING;

  logic queue_push;
  logic queue_full;
  logic queue_pop;
  logic queue_empty;
  logic [RESULT_W-1:0] queue_head;
  logic [CountW-1:0] queue_count;
  logic bypass;

  // queue bypass
  assign bypass = push_valid_i && queue_empty;
  assign result_tvalid_o = !queue_empty || push_valid_i;
  assign result_tdata_o = queue_empty ? RESULT_W'(push_i) : queue_head;
  assign result_taken_o = result_tvalid_o && result_tready_i;

  assign queue_push = push_valid_i && !(bypass && result_tready_i);
  assign queue_pop = !queue_empty && result_tready_i;

  ila_fifo #(
      .Width(RESULT_W),
      .Depth(RESULT_DEPTH)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (RESULT_W'(push_i)),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // the arbiter keeps at most 15 lookups outstanding, so a push never finds the queue full
  `ILA_ASSERT(a_push_not_full, !(queue_push && queue_full), clk_i, rst_ni)
  `ILA_ASSERT(a_outstanding_bound, queue_count <= CountW'(MaxOutstanding), clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_push_valid_known, push_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_ready_known, result_tready_i, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_result_held, result_tvalid_o, result_tready_i, result_tdata_o, clk_i, rst_ni)
  `ILA_COVER(c_bypass_taken, bypass && result_tready_i, clk_i, rst_ni)
  `ILA_COVER(c_bypass_stalled, bypass && !result_tready_i, clk_i, rst_ni)
  `ILA_COVER(c_deep_backlog, queue_count >= CountW'(12), clk_i, rst_ni)

endmodule
