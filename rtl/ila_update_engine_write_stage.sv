`include "ila_assert.svh"

module ila_update_engine_write_stage
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         plan_valid_i,
    input  insert_plan_t plan_i,
    input  logic         head_insert_i,
    output logic         book_done_o,
    output logic         owns_table_o,

    input  logic  entry_valid_i,
    output logic  entry_ready_o,
    input  tern_t entry_i,
    input  logic  entry_last_i,

    output logic         write_valid_o,
    input  logic         write_ready_i,
    output entry_write_t write_o,

    output logic    commit_valid_o,
    input  logic    commit_ready_i,
    output commit_t commit_o,

    input  logic               cpl_room_i,
    output logic               insert_commit_o,
    output logic [COUNT_W-1:0] moves_o,

    output logic                   rule_req_o,
    output logic                   rule_we_o,
    output logic      [RULE_W-1:0] rule_addr_o,
    output rule_loc_t              rule_wdata_o,
    input  rule_loc_t              rule_rdata_i,

    output logic               link_read_o,
    output logic  [RULE_W-1:0] link_rule_o,
    input  link_t              next_link_i,
    input  link_t              prev_link_i,
    output logic               link_insert_o,
    output logic  [RULE_W-1:0] rule_o,
    output link_t              rule_next_o,
    output link_t              rule_prev_o,

    output logic map_set_o,

    output logic         space_update_o,
    output entry_range_t space_fill_o,
    output entry_range_t space_free_o
);

  write_stage_e state_q;
  write_stage_e state_d;

  insert_plan_t plan_q;
  logic move_up;
  logic [RULE_W-1:0] move_up_far_rule;
  logic [SPAN_W-1:0] move_up_target;
  logic move_down;
  entry_range_t block_q;
  logic [SPAN_W-1:0] new_index_q;
  logic [SPAN_W-1:0] new_left_q;
  entry_write_t write_q;
  commit_t own_commit;

  // mirror
  logic mirror_req;
  logic mirror_we;
  logic [ENTRY_W-1:0] mirror_addr;
  mirror_t mirror_wdata;
  mirror_t mirror_rdata;

  // chains
  logic move_start;
  logic move_done;
  logic [COUNT_W-1:0] move_moves;
  logic move_rule_req;
  logic move_rule_we;
  logic [RULE_W-1:0] move_rule_addr;
  rule_loc_t move_rule_wdata;
  logic move_link_req;
  logic move_mirror_req;
  logic move_mirror_we;
  logic [ENTRY_W-1:0] move_mirror_addr;
  mirror_t move_mirror_wdata;
  logic move_write_valid;
  entry_write_t move_write;
  logic move_commit_valid;
  commit_t move_commit;
  entry_range_t move_fill;

  logic start;
  logic entry_take;
  logic write_take;
  logic commit_take;

  // insert start at the queue head
  assign start = (state_q == WS_IDLE) && plan_valid_i && head_insert_i;
  assign entry_take = entry_valid_i && entry_ready_o;
  assign write_take = write_valid_o && write_ready_i;
  assign commit_take = commit_valid_o && commit_ready_i;

  always_comb begin
    state_d = state_q;
    move_start = 1'b0;
    rule_req_o = 1'b0;
    rule_we_o = 1'b0;
    rule_addr_o = plan_q.rule;
    rule_wdata_o = '0;
    link_read_o = 1'b0;
    link_insert_o = 1'b0;
    mirror_req = 1'b0;
    mirror_we = 1'b0;
    mirror_addr = write_q.index;
    mirror_wdata = '0;
    map_set_o = 1'b0;
    space_update_o = 1'b0;
    space_fill_o = block_q;
    space_free_o = '0;

    unique case (state_q)
      WS_IDLE: begin
        if (start) begin
          move_start = plan_i.up || plan_i.down;
          state_d = (plan_i.up || plan_i.down) ? WS_MOVE : WS_LINK;
        end
      end

      // chain moves, upper chain first
      WS_MOVE: begin
        rule_req_o = move_rule_req;
        rule_we_o = move_rule_we;
        rule_addr_o = move_rule_addr;
        rule_wdata_o = move_rule_wdata;
        link_read_o = move_link_req;
        mirror_req = move_mirror_req;
        mirror_we = move_mirror_we;
        mirror_addr = move_mirror_addr;
        mirror_wdata = move_mirror_wdata;
        space_update_o = move_commit_valid && commit_ready_i;
        space_fill_o = move_fill;
        space_free_o = move_commit.clr;
        if (move_done) begin
          state_d = WS_LINK;
        end
      end

      // links, two cycles
      WS_LINK: begin
        link_insert_o = 1'b1;
        state_d = WS_BOOK;
      end

      WS_BOOK: begin
        rule_req_o = 1'b1;
        rule_we_o = 1'b1;
        rule_wdata_o.base = plan_q.place[ENTRY_W-1:0];
        rule_wdata_o.count = plan_q.count;
        map_set_o = 1'b1;
        space_update_o = 1'b1;
        state_d = WS_SETTLE;
      end

      WS_SETTLE: begin
        state_d = WS_ENTRY;
      end

      WS_ENTRY: begin
        if (entry_take) begin
          state_d = WS_MIRROR;
        end
      end

      // the mirror copy is written first from a register to keep the write handshake off the wide
      // mirror port, which is harmless because the entry stays free until its commit
      WS_MIRROR: begin
        mirror_req = 1'b1;
        mirror_we = 1'b1;
        mirror_wdata.rule = plan_q.rule;
        mirror_wdata.action = write_q.action;
        mirror_wdata.pattern = write_q.pattern;
        state_d = WS_WRITE;
      end

      WS_WRITE: begin
        if (write_take) begin
          state_d = (new_left_q == SPAN_W'(1)) ? WS_COMMIT : WS_ENTRY;
        end
      end

      WS_COMMIT: begin
        if (commit_take) begin
          state_d = WS_IDLE;
        end
      end

      default: state_d = WS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WS_IDLE;
      plan_q <= '0;
      block_q <= '0;
      new_index_q <= '0;
      new_left_q <= '0;
      write_q <= '0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        WS_IDLE: begin
          if (start) begin
            plan_q <= plan_i;
            block_q.valid <= 1'b1;
            block_q.lo <= plan_i.place[ENTRY_W-1:0];
            block_q.hi <= ENTRY_W'(plan_i.place + plan_i.count - 1'b1);
            new_index_q <= plan_i.place;
            new_left_q <= plan_i.count;
          end
        end

        WS_ENTRY: begin
          if (entry_take) begin
            write_q.index   <= new_index_q[ENTRY_W-1:0];
            write_q.pattern <= entry_i;
            write_q.action  <= plan_q.action;
          end
        end

        WS_WRITE: begin
          if (write_take) begin
            new_index_q <= new_index_q + 1'b1;
            new_left_q  <= new_left_q - 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  assign owns_table_o = (state_q == WS_MOVE) || (state_q == WS_LINK) || (state_q == WS_BOOK);
  assign book_done_o = (state_q == WS_SETTLE);
  assign entry_ready_o = (state_q == WS_ENTRY);
  assign write_valid_o = (state_q == WS_WRITE) || move_write_valid;
  assign write_o = (state_q == WS_MOVE) ? move_write : write_q;
  assign commit_valid_o = (state_q == WS_COMMIT) && cpl_room_i || move_commit_valid;
  assign own_commit.set = block_q;
  assign own_commit.clr = '0;
  assign commit_o = (state_q == WS_MOVE) ? move_commit : own_commit;
  assign insert_commit_o = (state_q == WS_COMMIT) && commit_take;
  assign moves_o = (plan_q.up || plan_q.down) ? move_moves : '0;
  assign link_rule_o = move_rule_addr;
  assign rule_o = plan_q.rule;
  assign rule_next_o = plan_q.next;
  assign rule_prev_o = plan_q.prev;

  ila_sram_sp #(
      .Width($bits(mirror_t)),
      .Depth(NUM_ENTRIES)
  ) u_mirror (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (mirror_req),
      .we_i   (mirror_we),
      .addr_i (mirror_addr),
      .wdata_i(mirror_wdata),
      .rdata_o(mirror_rdata)
  );

  // the mover takes its first block in the start cycle, before the plan is registered
  assign move_up = (state_q == WS_IDLE) ? plan_i.up : plan_q.up;
  assign move_up_far_rule = (state_q == WS_IDLE) ? plan_i.up_far_rule : plan_q.up_far_rule;
  assign move_up_target = (state_q == WS_IDLE) ? plan_i.up_target : plan_q.up_target;
  assign move_down = (state_q == WS_IDLE) ? plan_i.down : plan_q.down;

  ila_update_engine_move u_move (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (move_start),
      .up_i            (move_up),
      .up_far_rule_i   (move_up_far_rule),
      .up_target_i     (move_up_target),
      .up_last_rule_i  (plan_q.next.rule),
      .down_i          (move_down),
      .down_far_rule_i (plan_q.down_far_rule),
      .down_target_i   (plan_q.down_target),
      .down_last_rule_i(plan_q.prev.rule),
      .region_lo_i     (plan_q.region_lo),
      .region_end_i    (plan_q.region_end),
      .done_o          (move_done),
      .moves_o         (move_moves),
      .rule_req_o      (move_rule_req),
      .rule_we_o       (move_rule_we),
      .rule_addr_o     (move_rule_addr),
      .rule_wdata_o    (move_rule_wdata),
      .rule_rdata_i    (rule_rdata_i),
      .link_req_o      (move_link_req),
      .next_link_i     (next_link_i),
      .prev_link_i     (prev_link_i),
      .mirror_req_o    (move_mirror_req),
      .mirror_we_o     (move_mirror_we),
      .mirror_addr_o   (move_mirror_addr),
      .mirror_wdata_o  (move_mirror_wdata),
      .mirror_rdata_i  (mirror_rdata),
      .write_valid_o   (move_write_valid),
      .write_ready_i   (write_ready_i),
      .write_o         (move_write),
      .commit_valid_o  (move_commit_valid),
      .commit_ready_i  (commit_ready_i),
      .commit_o        (move_commit),
      .fill_o          (move_fill)
  );

  // checks
  `ILA_ASSERT_KNOWN(a_entry_valid_known, entry_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_entry_known, !entry_take || !$isunknown({entry_i, entry_last_i}), clk_i,
                    rst_ni)
  `ILA_ASSERT(a_one_writer, !(move_write_valid && state_q == WS_WRITE), clk_i, rst_ni)
  `ILA_ASSERT(a_move_in_state, move_write_valid || move_commit_valid |-> state_q == WS_MOVE, clk_i,
              rst_ni)
  `ILA_ASSERT(a_start_has_plan, start |-> plan_valid_i, clk_i, rst_ni)

  // entry count
  `ILA_ASSERT(a_entry_last, entry_take |-> entry_last_i == (new_left_q == SPAN_W'(1)), clk_i,
              rst_ni)

  // nothing else fills the completion queue, so an offered commit change stays offered
  `ILA_ASSERT(a_commit_held,
              state_q == WS_COMMIT && commit_valid_o && !commit_ready_i |=> commit_valid_o, clk_i,
              rst_ni)
  `ILA_ASSERT(
      a_block_in_region,
      state_q == WS_SETTLE |-> SPAN_W'(block_q.lo) >= plan_q.region_lo && SPAN_W'(block_q.hi) < plan_q.region_end,
      clk_i, rst_ni)

  `ILA_COVER(c_commit_waits_for_room, state_q == WS_COMMIT && !cpl_room_i, clk_i, rst_ni)

endmodule
