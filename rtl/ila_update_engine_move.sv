`include "ila_assert.svh"

module ila_update_engine_move
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic               up_i,
    input  logic [ RULE_W-1:0] up_far_rule_i,
    input  logic [ SPAN_W-1:0] up_target_i,
    input  logic [ RULE_W-1:0] up_last_rule_i,
    input  logic               down_i,
    input  logic [ RULE_W-1:0] down_far_rule_i,
    input  logic [ SPAN_W-1:0] down_target_i,
    input  logic [ RULE_W-1:0] down_last_rule_i,
    input  logic [ SPAN_W-1:0] region_lo_i,
    input  logic [ SPAN_W-1:0] region_end_i,
    output logic               done_o,
    output logic [COUNT_W-1:0] moves_o,

    output logic                   rule_req_o,
    output logic                   rule_we_o,
    output logic      [RULE_W-1:0] rule_addr_o,
    output rule_loc_t              rule_wdata_o,
    input  rule_loc_t              rule_rdata_i,
    output logic                   link_req_o,
    input  link_t                  next_link_i,
    input  link_t                  prev_link_i,

    output logic                  mirror_req_o,
    output logic                  mirror_we_o,
    output logic    [ENTRY_W-1:0] mirror_addr_o,
    output mirror_t               mirror_wdata_o,
    input  mirror_t               mirror_rdata_i,

    output logic         write_valid_o,
    input  logic         write_ready_i,
    output entry_write_t write_o,

    output logic         commit_valid_o,
    input  logic         commit_ready_i,
    output commit_t      commit_o,
    output entry_range_t fill_o
);

  move_state_e state_q;
  move_state_e state_d;

  logic chain_up_q;
  logic [SPAN_W-1:0] target_q;
  logic [RULE_W-1:0] block_rule_q;
  logic [RULE_W-1:0] inner_rule_q;
  logic inner_found_q;
  logic [SPAN_W-1:0] block_base_q;
  logic [SPAN_W-1:0] block_count_q;
  logic [SPAN_W-1:0] block_new_q;
  logic [SPAN_W-1:0] block_shift_q;
  logic [SPAN_W-1:0] copy_from_q;
  logic [SPAN_W-1:0] copy_to_q;
  logic [SPAN_W-1:0] copy_left_q;
  logic [SPAN_W-1:0] copy_total_q;
  logic [COUNT_W-1:0] moves_q;
  entry_write_t write_q;
  logic [RULE_W-1:0] write_rule_q;
  commit_t commit_q;
  entry_range_t fill_q;

  logic write_take;
  logic commit_take;
  logic last_block;

  assign write_take = write_valid_o && write_ready_i;
  assign commit_take = commit_valid_o && commit_ready_i;
  assign last_block = chain_up_q ? (block_rule_q == up_last_rule_i)
                                 : (block_rule_q == down_last_rule_i);

  function automatic logic [SPAN_W-1:0] min_span(input logic [SPAN_W-1:0] a,
                                                 input logic [SPAN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    state_d = state_q;
    rule_req_o = 1'b0;
    rule_we_o = 1'b0;
    rule_addr_o = block_rule_q;
    rule_wdata_o = '0;
    link_req_o = 1'b0;
    mirror_req_o = 1'b0;
    mirror_we_o = 1'b0;
    mirror_addr_o = write_q.index;
    mirror_wdata_o = '0;

    unique case (state_q)
      MOVE_IDLE: begin
        if (start_i) begin
          state_d = up_i ? MOVE_READ : MOVE_DOWN;
        end
      end

      MOVE_DOWN: begin
        state_d = down_i ? MOVE_READ : MOVE_IDLE;
      end

      // block and inner neighbour
      MOVE_READ: begin
        rule_req_o = 1'b1;
        link_req_o = 1'b1;
        state_d = MOVE_READ_WAIT;
      end

      MOVE_READ_WAIT: begin
        state_d = MOVE_BASE;
      end

      MOVE_BASE: begin
        state_d = MOVE_SHIFT;
      end

      MOVE_SHIFT: begin
        state_d = MOVE_SPAN;
      end

      MOVE_SPAN: begin
        state_d = MOVE_SETUP;
      end

      MOVE_SETUP: begin
        rule_req_o = 1'b1;
        rule_we_o = 1'b1;
        rule_wdata_o.base = block_new_q[ENTRY_W-1:0];
        rule_wdata_o.count = block_count_q;
        state_d = MOVE_COPY_READ;
      end

      MOVE_COPY_READ: begin
        mirror_req_o = 1'b1;
        mirror_addr_o = copy_from_q[ENTRY_W-1:0];
        state_d = MOVE_COPY_WAIT_DATA;
      end

      MOVE_COPY_WAIT_DATA: begin
        state_d = MOVE_COPY_LOAD;
      end

      MOVE_COPY_LOAD: begin
        state_d = MOVE_COPY_MIRROR;
      end

      // the copy reaches the mirror before the TCAM, so no handshake drives the mirror port
      MOVE_COPY_MIRROR: begin
        mirror_req_o = 1'b1;
        mirror_we_o = 1'b1;
        mirror_wdata_o.rule = write_rule_q;
        mirror_wdata_o.action = write_q.action;
        mirror_wdata_o.pattern = write_q.pattern;
        state_d = MOVE_COPY_WAIT;
      end

      MOVE_COPY_WAIT: begin
        if (write_take) begin
          state_d = (copy_left_q == SPAN_W'(1)) ? MOVE_COMMIT : MOVE_COPY_READ;
        end
      end

      MOVE_COMMIT: begin
        if (commit_take) begin
          if (!last_block) begin
            state_d = MOVE_READ;
          end else begin
            state_d = chain_up_q ? MOVE_DOWN : MOVE_IDLE;
          end
        end
      end

      default: state_d = MOVE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= MOVE_IDLE;
      chain_up_q <= 1'b0;
      target_q <= '0;
      block_rule_q <= '0;
      inner_rule_q <= '0;
      inner_found_q <= 1'b0;
      block_base_q <= '0;
      block_count_q <= '0;
      block_new_q <= '0;
      block_shift_q <= '0;
      copy_from_q <= '0;
      copy_to_q <= '0;
      copy_left_q <= '0;
      copy_total_q <= '0;
      moves_q <= '0;
      write_q <= '0;
      write_rule_q <= '0;
      commit_q <= '0;
      fill_q <= '0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        // farthest block from the plan
        MOVE_IDLE: begin
          if (start_i) begin
            moves_q <= '0;
            chain_up_q <= 1'b1;
            block_rule_q <= up_far_rule_i;
            target_q <= up_target_i;
          end
        end

        MOVE_DOWN: begin
          chain_up_q <= 1'b0;
          block_rule_q <= down_far_rule_i;
          target_q <= down_target_i;
        end

        MOVE_BASE: begin
          block_base_q  <= SPAN_W'(rule_rdata_i.base);
          block_count_q <= rule_rdata_i.count;
          block_new_q   <= chain_up_q ? target_q - rule_rdata_i.count : target_q;
          inner_rule_q  <= chain_up_q ? prev_link_i.rule : next_link_i.rule;
          inner_found_q <= chain_up_q ? prev_link_i.found : next_link_i.found;
        end

        MOVE_SHIFT: begin
          block_shift_q <= chain_up_q ? block_new_q - block_base_q : block_base_q - block_new_q;
        end

        // a block moved less than its length copies only its near end past its far end
        MOVE_SPAN: begin
          copy_left_q  <= min_span(block_shift_q, block_count_q);
          copy_total_q <= min_span(block_shift_q, block_count_q);
          if (block_shift_q >= block_count_q) begin
            copy_from_q <= block_base_q;
            copy_to_q   <= block_new_q;
          end else if (chain_up_q) begin
            copy_from_q <= block_base_q;
            copy_to_q   <= block_base_q + block_count_q;
          end else begin
            copy_from_q <= block_base_q + block_count_q - block_shift_q;
            copy_to_q   <= block_new_q;
          end
        end

        MOVE_SETUP: begin
          commit_q.set.valid <= 1'b1;
          commit_q.set.lo <= block_new_q[ENTRY_W-1:0];
          commit_q.set.hi <= ENTRY_W'(block_new_q + block_count_q - 1'b1);
          commit_q.clr.valid <= 1'b1;
          commit_q.clr.lo <= copy_from_q[ENTRY_W-1:0];
          commit_q.clr.hi <= ENTRY_W'(copy_from_q + copy_total_q - 1'b1);
          fill_q.valid <= 1'b1;
          fill_q.lo <= copy_to_q[ENTRY_W-1:0];
          fill_q.hi <= ENTRY_W'(copy_to_q + copy_total_q - 1'b1);
        end

        MOVE_COPY_LOAD: begin
          write_q.index <= copy_to_q[ENTRY_W-1:0];
          write_q.pattern <= mirror_rdata_i.pattern;
          write_q.action <= mirror_rdata_i.action;
          write_rule_q <= mirror_rdata_i.rule;
        end

        MOVE_COPY_WAIT: begin
          if (write_take) begin
            copy_from_q <= copy_from_q + 1'b1;
            copy_to_q   <= copy_to_q + 1'b1;
            copy_left_q <= copy_left_q - 1'b1;
          end
        end

        MOVE_COMMIT: begin
          if (commit_take) begin
            moves_q <= moves_q + COUNT_W'(copy_total_q);
            target_q <= chain_up_q ? block_new_q : block_new_q + block_count_q;
            block_rule_q <= inner_rule_q;
          end
        end

        default: ;
      endcase
    end
  end

  assign done_o = (state_q == MOVE_DOWN) && !down_i
                  || (state_q == MOVE_COMMIT) && commit_take && last_block && !chain_up_q;
  assign moves_o = moves_q;
  assign write_valid_o = (state_q == MOVE_COPY_WAIT);
  assign write_o = write_q;
  assign commit_valid_o = (state_q == MOVE_COMMIT);
  assign commit_o = commit_q;
  assign fill_o = fill_q;

  // checks
  `ILA_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `ILA_ASSERT(a_start_when_idle, start_i |-> state_q == MOVE_IDLE, clk_i, rst_ni)
  `ILA_ASSERT(a_start_has_chain, start_i |-> up_i || down_i, clk_i, rst_ni)
  `ILA_ASSERT(a_inner_found, state_q == MOVE_COMMIT && !last_block |-> inner_found_q, clk_i, rst_ni)
  `ILA_ASSERT(a_block_moves,
              state_q == MOVE_SPAN |-> block_shift_q != '0 && block_shift_q < SPAN_W'(NUM_ENTRIES),
              clk_i, rst_ni)
  `ILA_ASSERT(a_block_rule_matches,
              state_q == MOVE_COPY_LOAD |-> mirror_rdata_i.rule == block_rule_q, clk_i, rst_ni)
  `ILA_ASSERT(
      a_block_inside_region,
      state_q == MOVE_SETUP |-> block_new_q >= region_lo_i && block_new_q + block_count_q <= region_end_i,
      clk_i, rst_ni)
  `ILA_ASSERT(a_commit_settled, commit_valid_o |-> $stable(commit_o) && $stable(fill_q), clk_i,
              rst_ni)

  `ILA_COVER(c_up_chain, state_q == MOVE_COMMIT && commit_take && chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_down_chain, state_q == MOVE_COMMIT && commit_take && !chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_partial_move, state_q == MOVE_SPAN && block_shift_q < block_count_q, clk_i, rst_ni)

endmodule
