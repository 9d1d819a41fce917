`include "ila_assert.svh"

module ila_update_engine_order
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic   push_i,
    input  order_t order_i,
    output logic   room_o,

    output logic               head_insert_o,
    input  logic               insert_commit_i,
    input  logic [COUNT_W-1:0] moves_i,

    output logic    commit_valid_o,
    input  logic    commit_ready_i,
    output commit_t commit_o,

    output logic cpl_room_o,
    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    output logic [ENTRY_W:0] occupied_o
);

  localparam int unsigned OrderDepth = 4;
  localparam int unsigned CompletionDepth = 2;

  order_t head;
  logic order_full;
  logic order_empty;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic cpl_push;
  cpl_t cpl_data;
  logic cpl_full;
  logic cpl_empty;
  logic [$clog2(CompletionDepth+1)-1:0] cpl_count;
  logic refuse_done;
  logic delete_done;
  logic pop;
  logic [ENTRY_W:0] occupied_q;

  // commands in order from plan to completion, so a delete or a refusal queued behind an insert
  // frees the plan stage for the next command
  ila_fifo #(
      .Width($bits(order_t)),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push_i),
      .data_i (order_i),
      .full_o (order_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  assign room_o = !order_full;

  // head of the queue
  assign head_insert_o = !order_empty && (head.kind == ORDER_INSERT);
  assign commit_valid_o = !order_empty && (head.kind == ORDER_DELETE) && !cpl_full;
  assign commit_o.region = head.region;
  assign commit_o.set = '0;
  assign commit_o.clr = head.clr;
  assign refuse_done = !order_empty && (head.kind == ORDER_REFUSE) && !cpl_full;
  assign delete_done = commit_valid_o && commit_ready_i;
  assign pop = refuse_done || delete_done || insert_commit_i;

  // completions
  always_comb begin
    cpl_data = head.cpl;
    if (head.kind == ORDER_INSERT) begin
      cpl_data.moves = moves_i;
    end
  end

  assign cpl_push = pop;

  ila_fifo #(
      .Width($bits(cpl_t)),
      .Depth(CompletionDepth)
  ) u_cpl_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cpl_push),
      .data_i (cpl_data),
      .full_o (cpl_full),
      .pop_i  (cpl_valid_o && cpl_ready_i),
      .data_o (cpl_o),
      .empty_o(cpl_empty),
      .count_o(cpl_count)
  );

  assign cpl_valid_o = !cpl_empty;
  assign cpl_room_o  = !cpl_full;

  // committed entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
    end else if (insert_commit_i) begin
      occupied_q <= occupied_q + (ENTRY_W + 1)'(head.cpl.entries);
    end else if (delete_done) begin
      occupied_q <= occupied_q - (ENTRY_W + 1)'(head.cpl.entries);
    end
  end

  assign occupied_o = occupied_q;

  // checks
  `ILA_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_insert_commit_known, insert_commit_i, clk_i, rst_ni)
  `ILA_ASSERT(a_no_overflow, push_i |-> !order_full, clk_i, rst_ni)
  `ILA_ASSERT(a_insert_at_head, insert_commit_i |-> head_insert_o && !cpl_full, clk_i, rst_ni)
  `ILA_ASSERT(a_one_leaves, $onehot0({refuse_done, delete_done, insert_commit_i}), clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_room, cpl_push |-> !cpl_full, clk_i, rst_ni)
  `ILA_ASSERT(a_order_count, 32'(order_count) <= OrderDepth, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_count, 32'(cpl_count) <= CompletionDepth, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_commit_stable, commit_valid_o, commit_ready_i, commit_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cpl_stable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)
  `ILA_ASSERT(a_delete_range, commit_valid_o |-> head.clr.valid && head.clr.lo <= head.clr.hi,
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_delete_in_region,
      commit_valid_o |-> head.region.first_bank <= head.region.last_bank && BANK_SEL_W'(head.clr.lo[ENTRY_W-1:BANK_ADDR_W]) >= head.region.first_bank && BANK_SEL_W'(head.clr.hi[ENTRY_W-1:BANK_ADDR_W]) <= head.region.last_bank,
      clk_i, rst_ni)
  `ILA_ASSERT(a_occupied_bounded, occupied_q <= (ENTRY_W + 1)'(NUM_ENTRIES), clk_i, rst_ni)

  `ILA_COVER(c_queue_full, order_full, clk_i, rst_ni)
  `ILA_COVER(c_delete_behind_insert, push_i && order_i.kind == ORDER_DELETE && head_insert_o,
             clk_i, rst_ni)
  `ILA_COVER(c_refusal_behind_insert, push_i && order_i.kind == ORDER_REFUSE && head_insert_o,
             clk_i, rst_ni)

endmodule
