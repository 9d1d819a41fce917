`include "ila_assert.svh"

module ila_update_engine_walk
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic               start_i,
    input  logic               up_i,
    input  logic [ENTRY_W-1:0] from_i,
    input  logic [ SPAN_W-1:0] need_i,
    input  logic [ SPAN_W-1:0] region_lo_i,
    input  logic [ SPAN_W-1:0] region_end_i,
    output logic               done_o,
    output logic [ SPAN_W-1:0] take_o,
    output logic [ENTRY_W-1:0] far_o,
    output logic [ SPAN_W-1:0] target_o,

    output logic               search_o,
    output logic [ENTRY_W-1:0] search_from_o,
    output logic               search_up_o,
    output logic               search_value_o,
    input  logic               search_done_i,
    input  logic               search_found_i,
    input  logic [ENTRY_W-1:0] search_index_i
);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_FREE,
    WALK_USED,
    WALK_LENGTH,
    WALK_RUN,
    WALK_HIT
  } walk_state_e;

  walk_state_e state_q;
  walk_state_e state_d;
  logic up_q;
  logic [SPAN_W-1:0] need_q;
  logic [SPAN_W-1:0] run_start_q;
  logic [SPAN_W-1:0] run_end_q;
  logic [SPAN_W-1:0] run_q;
  logic [SPAN_W-1:0] walked_q;
  logic [SPAN_W-1:0] left_q;
  logic [SPAN_W-1:0] last_start_q;
  logic [SPAN_W-1:0] last_end_q;
  logic done_q;
  logic [SPAN_W-1:0] take_q;
  logic [ENTRY_W-1:0] far_q;
  logic [SPAN_W-1:0] target_q;

  logic [SPAN_W-1:0] region_hi;
  logic [SPAN_W-1:0] walked_next;
  logic covered;

  assign region_hi = region_end_i - 1'b1;
  assign walked_next = walked_q + run_q;
  assign covered = (walked_next >= need_q);

  // searches for the next free run and for its far end
  always_comb begin
    state_d = state_q;
    search_o = 1'b0;
    search_from_o = from_i;
    search_up_o = up_q;
    search_value_o = 1'b0;

    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          search_o = 1'b1;
          search_up_o = up_i;
          state_d = WALK_FREE;
        end
      end

      WALK_FREE: begin
        if (search_done_i) begin
          if (!search_found_i) begin
            state_d = WALK_IDLE;
          end else if (SPAN_W'(search_index_i) == (up_q ? region_hi : region_lo_i)) begin
            state_d = WALK_LENGTH;
          end else begin
            search_o = 1'b1;
            search_from_o = up_q ? search_index_i + 1'b1 : search_index_i - 1'b1;
            search_value_o = 1'b1;
            state_d = WALK_USED;
          end
        end
      end

      WALK_USED: begin
        if (search_done_i) begin
          state_d = WALK_LENGTH;
        end
      end

      WALK_LENGTH: begin
        state_d = WALK_RUN;
      end

      WALK_RUN: begin
        if (covered) begin
          state_d = WALK_HIT;
        end else if (up_q && run_end_q == region_end_i) begin
          state_d = WALK_IDLE;
        end else begin
          search_o = 1'b1;
          search_from_o = up_q ? run_end_q[ENTRY_W-1:0] : ENTRY_W'(run_start_q - 1'b1);
          state_d = WALK_FREE;
        end
      end

      WALK_HIT: begin
        state_d = WALK_IDLE;
      end

      default: state_d = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WALK_IDLE;
      up_q <= 1'b0;
      need_q <= '0;
      run_start_q <= '0;
      run_end_q <= '0;
      run_q <= '0;
      walked_q <= '0;
      left_q <= '0;
      last_start_q <= '0;
      last_end_q <= '0;
      done_q <= 1'b0;
      take_q <= '0;
      far_q <= '0;
      target_q <= '0;
    end else begin
      state_q <= state_d;
      done_q  <= 1'b0;

      unique case (state_q)
        WALK_IDLE: begin
          if (start_i) begin
            up_q <= up_i;
            need_q <= need_i;
            walked_q <= '0;
          end
        end

        // an upper walk that finds no more free entries takes what it has walked
        WALK_FREE: begin
          if (search_done_i) begin
            if (!search_found_i) begin
              done_q <= 1'b1;
              take_q <= walked_q;
              target_q <= last_end_q;
              far_q <= ENTRY_W'(last_start_q - 1'b1);
            end else if (up_q) begin
              run_start_q <= SPAN_W'(search_index_i);
              run_end_q   <= region_end_i;
            end else begin
              run_start_q <= region_lo_i;
              run_end_q   <= SPAN_W'(search_index_i) + 1'b1;
            end
          end
        end

        WALK_USED: begin
          if (search_done_i && search_found_i) begin
            if (up_q) begin
              run_end_q <= SPAN_W'(search_index_i);
            end else begin
              run_start_q <= SPAN_W'(search_index_i) + 1'b1;
            end
          end
        end

        WALK_LENGTH: begin
          run_q <= run_end_q - run_start_q;
        end

        WALK_RUN: begin
          left_q <= need_q - walked_q;
          walked_q <= walked_next;
          last_start_q <= run_start_q;
          last_end_q <= run_end_q;
          if (!covered && up_q && run_end_q == region_end_i) begin
            done_q <= 1'b1;
            take_q <= walked_next;
            target_q <= run_end_q;
            far_q <= ENTRY_W'(run_start_q - 1'b1);
          end
        end

        // the farthest block ends next to the run that covers the need
        WALK_HIT: begin
          done_q <= 1'b1;
          take_q <= need_q;
          if (up_q) begin
            target_q <= run_start_q + left_q;
            far_q <= ENTRY_W'(run_start_q - 1'b1);
          end else begin
            target_q <= run_end_q - left_q;
            far_q <= run_end_q[ENTRY_W-1:0];
          end
        end

        default: ;
      endcase
    end
  end

  assign done_o = done_q;
  assign take_o = take_q;
  assign far_o = far_q;
  assign target_o = target_q;

  `ILA_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `ILA_ASSERT(a_start_when_idle, start_i |-> state_q == WALK_IDLE, clk_i, rst_ni)
  `ILA_ASSERT(a_need_positive, start_i |-> need_i != '0, clk_i, rst_ni)
  `ILA_ASSERT(a_from_in_region,
              start_i |-> SPAN_W'(from_i) >= region_lo_i && SPAN_W'(from_i) < region_end_i, clk_i,
              rst_ni)
  // the region free count guarantees the lower walk its need
  `ILA_ASSERT(a_down_finds_free, state_q == WALK_FREE && search_done_i && !up_q |-> search_found_i,
              clk_i, rst_ni)
  `ILA_ASSERT(a_down_continues,
              state_q == WALK_RUN && !up_q && !covered |-> run_start_q > region_lo_i, clk_i, rst_ni)
  `ILA_ASSERT(a_take_bounded, done_o |-> take_o <= need_q, clk_i, rst_ni)

endmodule
