`include "ila_assert.svh"

module ila_update_engine_move
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                       start_i,
    input  logic                       up_i,
    input  logic    [      RULE_W-1:0] up_far_rule_i,
    input  logic    [      SPAN_W-1:0] up_target_i,
    input  logic    [      RULE_W-1:0] up_last_rule_i,
    input  logic                       down_i,
    input  logic    [      RULE_W-1:0] down_far_rule_i,
    input  logic    [      SPAN_W-1:0] down_target_i,
    input  logic    [      RULE_W-1:0] down_last_rule_i,
    input  logic    [      SPAN_W-1:0] region_lo_i,
    input  logic    [      SPAN_W-1:0] region_end_i,
    input  region_t                    region_i,
    input  logic    [BANK_COUNT_W-1:0] banks_i,
    output logic                       done_o,
    output logic    [     COUNT_W-1:0] moves_o,

    output logic                   rule_req_o,
    output logic                   rule_we_o,
    output logic      [RULE_W-1:0] rule_addr_o,
    output rule_loc_t              rule_wdata_o,
    input  rule_loc_t              rule_rdata_i,
    output logic                   link_req_o,
    input  link_t                  next_link_i,
    input  link_t                  prev_link_i,

    output logic                        mirror_read_o,
    output logic    [      ENTRY_W-1:0] mirror_read_position_o,
    output logic    [MIRROR_PART_W-1:0] mirror_data_part_o,
    input  mirror_t                     mirror_data_i,
    output logic                        mirror_write_o,
    output logic    [      ENTRY_W-1:0] mirror_write_position_o,
    output mirror_t                     mirror_write_data_o,
    output logic                        copy_o,

    output logic       load_valid_o,
    input  logic       load_ready_i,
    output slot_load_t load_o,
    output logic       slot_valid_o,
    input  logic       slot_ready_i,

    output logic         commit_valid_o,
    input  logic         commit_ready_i,
    output commit_t      commit_o,
    output entry_range_t fill_o
);

  move_state_e state_q;
  move_state_e state_d;

  // block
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
  logic [SPAN_W-1:0] copy_total_q;
  logic [SPAN_W-1:0] offset_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic late_write_q;
  logic [COUNT_W-1:0] moves_q;
  commit_t commit_q;
  entry_range_t fill_q;

  // mirror reads
  logic [SPAN_W-1:0] read_position_q;
  logic [SPAN_W-1:0] reads_left_q;
  logic [COPY_AHEAD_W-1:0] ahead_q;
  logic [COPY_AHEAD_W-1:0] arrived_q;
  logic [2:0] flight_q;
  logic [MIRROR_PART_W-1:0] data_part_q;

  // copy register, written to the mirror once and loaded
  logic [SPAN_W-1:0] copies_left_q;
  logic [SPAN_W-1:0] target_position_q;
  logic [BANK_SEL_W-1:0] target_column_q;
  logic [BANK_ADDR_W-1:0] target_row_q;
  logic copy_valid_q;
  logic copy_fresh_q;
  mirror_t copy_data_q;
  logic [ENTRY_W-1:0] copy_position_q;
  logic [BANK_SEL_W-1:0] copy_bank_q;
  logic [BANK_ADDR_W-1:0] copy_row_q;

  // slots
  logic [SPAN_W-1:0] loads_left_q;
  logic [BANK_COUNT_W-1:0] slot_fill_q;
  logic slot_open_q;

  logic copying;
  logic read_go;
  logic arrive;
  logic copy_go;
  logic load_take;
  logic slot_take;
  logic commit_take;
  logic last_block;
  logic last_column;
  logic slot_close;

  assign load_take = load_valid_o && load_ready_i;
  assign slot_take = slot_valid_o && slot_ready_i;
  assign commit_take = commit_valid_o && commit_ready_i;
  assign last_block = chain_up_q ? (block_rule_q == up_last_rule_i)
                                 : (block_rule_q == down_last_rule_i);

  function automatic logic [SPAN_W-1:0] min_span(input logic [SPAN_W-1:0] a,
                                                 input logic [SPAN_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // copy pipeline
  assign copying = (state_q == MOVE_COPY);

  // a read may overwrite the held word of its part only after that part's previous copy has
  // left for the copy register, and it yields to a mirror write of the same part.
  assign read_go = copying && (reads_left_q != '0) && (ahead_q < COPY_AHEAD_W'(COPY_AHEAD))
                   && !(copy_fresh_q
                        && copy_position_q[MIRROR_PART_W-1:0] == read_position_q[MIRROR_PART_W-1:0]);

  // a block whose write part would meet its read part every cycle waits one more cycle for
  // each word, which staggers the two part sequences.
  assign arrive = late_write_q ? flight_q[2] : flight_q[1];
  assign copy_go = copying && (arrived_q != '0 || arrive) && (!copy_valid_q || load_take);

  assign last_column = (target_column_q == BANK_SEL_W'(banks_i - 1'b1));
  assign slot_close = (slot_fill_q + 1'b1 == banks_i) || (loads_left_q == SPAN_W'(1));

  always_comb begin
    state_d = state_q;
    rule_req_o = 1'b0;
    rule_we_o = 1'b0;
    rule_addr_o = block_rule_q;
    rule_wdata_o = '0;
    link_req_o = 1'b0;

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
        state_d = MOVE_LOCATE;
      end

      MOVE_LOCATE: begin
        state_d = MOVE_COPY;
      end

      MOVE_COPY: begin
        if (slot_take && loads_left_q == '0) begin
          state_d = MOVE_COMMIT;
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
      copy_total_q <= '0;
      offset_q <= '0;
      quotient_q <= '0;
      late_write_q <= 1'b0;
      moves_q <= '0;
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
        end

        MOVE_SHIFT: begin
          block_shift_q <= chain_up_q ? block_new_q - block_base_q : block_base_q - block_new_q;
          inner_rule_q  <= chain_up_q ? prev_link_i.rule : next_link_i.rule;
          inner_found_q <= chain_up_q ? prev_link_i.found : next_link_i.found;
        end

        // a block moved less than its length copies only its near end past its far end
        MOVE_SPAN: begin
          copy_total_q <= min_span(block_shift_q, block_count_q);
          if (block_shift_q >= block_count_q) begin
            copy_from_q <= block_base_q;
            copy_to_q   <= block_new_q;
            offset_q    <= block_new_q - region_lo_i;
          end else if (chain_up_q) begin
            copy_from_q <= block_base_q;
            copy_to_q   <= block_base_q + block_count_q;
            offset_q    <= block_base_q + block_count_q - region_lo_i;
          end else begin
            copy_from_q <= block_base_q + block_count_q - block_shift_q;
            copy_to_q   <= block_new_q;
            offset_q    <= block_new_q - region_lo_i;
          end
        end

        // first target row, and the write lag that keeps reads and writes on different parts
        MOVE_SETUP: begin
          quotient_q <= bank_quotient(QUOTIENT_W'(offset_q), banks_i);
          late_write_q <= (MIRROR_PART_W'(copy_from_q) - MIRROR_PART_W'(copy_to_q)
                           + MIRROR_PART_W'(3)) == '0;
          commit_q.region <= region_i;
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

  // reads ahead of the copy register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_position_q <= '0;
      reads_left_q <= '0;
      ahead_q <= '0;
      arrived_q <= '0;
      flight_q <= '0;
      data_part_q <= '0;
    end else begin
      flight_q  <= {flight_q[1:0], read_go};
      ahead_q   <= ahead_q + COPY_AHEAD_W'(read_go) - COPY_AHEAD_W'(copy_go);
      arrived_q <= arrived_q + COPY_AHEAD_W'(arrive) - COPY_AHEAD_W'(copy_go);
      if (state_q == MOVE_LOCATE) begin
        read_position_q <= copy_from_q;
        reads_left_q <= copy_total_q;
        data_part_q <= MIRROR_PART_W'(copy_from_q);
      end else begin
        if (read_go) begin
          read_position_q <= read_position_q + 1'b1;
          reads_left_q <= reads_left_q - 1'b1;
        end
        if (copy_go) begin
          data_part_q <= data_part_q + 1'b1;
        end
      end
    end
  end

  // copy register and target position, stepped across the region's banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copies_left_q <= '0;
      target_position_q <= '0;
      target_column_q <= '0;
      target_row_q <= '0;
      copy_valid_q <= 1'b0;
      copy_fresh_q <= 1'b0;
      copy_position_q <= '0;
      copy_bank_q <= '0;
      copy_row_q <= '0;
    end else begin
      copy_fresh_q <= copy_go;
      if (state_q == MOVE_LOCATE) begin
        copies_left_q <= copy_total_q;
        target_position_q <= copy_to_q;
        target_column_q <= offset_column(offset_q, quotient_q, banks_i);
        target_row_q <= BANK_ADDR_W'(quotient_q);
      end else if (copy_go) begin
        copies_left_q <= copies_left_q - 1'b1;
        target_position_q <= target_position_q + 1'b1;
        target_column_q <= last_column ? '0 : target_column_q + 1'b1;
        target_row_q <= last_column ? target_row_q + 1'b1 : target_row_q;
      end
      if (copy_go) begin
        copy_valid_q <= 1'b1;
        copy_position_q <= target_position_q[ENTRY_W-1:0];
        copy_bank_q <= region_i.first_bank + target_column_q;
        copy_row_q <= target_row_q;
      end else if (load_take) begin
        copy_valid_q <= 1'b0;
      end
    end
  end

  // wide data, no reset
  always_ff @(posedge clk_i) begin
    if (copy_go) begin
      copy_data_q <= mirror_data_i;
    end
  end

  // slot fill, a slot closes after b loads or the block's last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_left_q <= '0;
      slot_fill_q  <= '0;
      slot_open_q  <= 1'b0;
    end else begin
      if (state_q == MOVE_LOCATE) begin
        loads_left_q <= copy_total_q;
        slot_fill_q  <= '0;
      end else if (load_take) begin
        loads_left_q <= loads_left_q - 1'b1;
        slot_fill_q  <= slot_close ? '0 : slot_fill_q + 1'b1;
        slot_open_q  <= slot_close;
      end else if (slot_take) begin
        slot_open_q <= 1'b0;
      end
    end
  end

  assign mirror_read_o = read_go;
  assign mirror_read_position_o = read_position_q[ENTRY_W-1:0];
  assign mirror_data_part_o = data_part_q;
  assign mirror_write_o = copy_fresh_q;
  assign mirror_write_position_o = copy_position_q;
  assign mirror_write_data_o = copy_data_q;
  assign copy_o = copy_go;

  assign load_valid_o = copy_valid_q && !slot_open_q;
  assign load_o.bank = copy_bank_q;
  assign load_o.row = copy_row_q;
  assign load_o.pattern = copy_data_q.pattern;
  assign load_o.action = copy_data_q.action;
  assign slot_valid_o = slot_open_q;

  assign done_o = (state_q == MOVE_DOWN) && !down_i
                  || (state_q == MOVE_COMMIT) && commit_take && last_block && !chain_up_q;
  assign moves_o = moves_q;
  assign commit_valid_o = (state_q == MOVE_COMMIT);
  assign commit_o = commit_q;
  assign fill_o = fill_q;

`ifndef SYNTHESIS
  // banks loaded into the open slot, for the checks below
  logic [NUM_BANKS-1:0] slot_banks_q;
  logic [BANK_COUNT_W-1:0] slot_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_banks_q <= '0;
      slot_size_q  <= '0;
    end else if (slot_take) begin
      slot_banks_q <= '0;
    end else if (load_take) begin
      slot_banks_q <= slot_banks_q | bank_bit(load_o.bank);
      slot_size_q  <= slot_close ? BANK_COUNT_W'($countones(slot_banks_q)) + 1'b1 : slot_size_q;
    end
  end
`endif

  // checks
  `ILA_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_load_ready_known, load_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_slot_ready_known, slot_ready_i, clk_i, rst_ni)
  `ILA_ASSERT(a_start_when_idle, start_i |-> state_q == MOVE_IDLE, clk_i, rst_ni)
  `ILA_ASSERT(a_start_has_chain, start_i |-> up_i || down_i, clk_i, rst_ni)
  `ILA_ASSERT(a_inner_found, state_q == MOVE_COMMIT && !last_block |-> inner_found_q, clk_i, rst_ni)
  `ILA_ASSERT(a_block_moves,
              state_q == MOVE_SPAN |-> block_shift_q != '0 && block_shift_q < SPAN_W'(NUM_ENTRIES),
              clk_i, rst_ni)
  `ILA_ASSERT(a_block_rule_matches, copy_go |-> mirror_data_i.rule == block_rule_q, clk_i, rst_ni)
  `ILA_ASSERT(
      a_block_inside_region,
      state_q == MOVE_SETUP |-> block_new_q >= region_lo_i && block_new_q + block_count_q <= region_end_i,
      clk_i, rst_ni)
  `ILA_ASSERT(a_commit_settled, commit_valid_o |-> $stable(commit_o) && $stable(fill_q), clk_i,
              rst_ni)

  // copy pipeline
  `ILA_ASSERT(a_copy_counts, copy_go |-> copies_left_q != '0 && ahead_q != '0, clk_i, rst_ni)
  `ILA_ASSERT(a_ahead_bound, 32'(ahead_q) <= COPY_AHEAD, clk_i, rst_ni)
  `ILA_ASSERT(a_arrived_bound, arrived_q <= ahead_q, clk_i, rst_ni)
  `ILA_ASSERT(a_read_inside_region,
              mirror_read_o |-> read_position_q >= region_lo_i && read_position_q < region_end_i,
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_write_inside_region,
      mirror_write_o |-> SPAN_W'(copy_position_q) >= region_lo_i && SPAN_W'(copy_position_q) < region_end_i,
      clk_i, rst_ni)
  `ILA_ASSERT(
      a_copy_bank_row,
      copy_valid_q |-> SPAN_W'(copy_position_q) == region_lo_i + SPAN_W'(copy_row_q) * SPAN_W'(banks_i) + SPAN_W'(copy_bank_q - region_i.first_bank) && copy_bank_q >= region_i.first_bank && copy_bank_q <= region_i.last_bank,
      clk_i, rst_ni)
  `ILA_ASSERT(a_banks_match_region,
              state_q != MOVE_IDLE |-> banks_i == region_banks(region_i
              ) && region_lo_i == SPAN_W'(region_i.first_bank) * SPAN_W'(BANK_ENTRIES), clk_i,
              rst_ni)

  // loads and slots
  `ILA_ASSERT_STABLE(a_load_stable, load_valid_o, load_ready_i, load_o, clk_i, rst_ni)
  `ILA_ASSERT(a_load_counted_on_ready, $past(state_q) == MOVE_COPY && loads_left_q != $past
                                       (loads_left_q) |-> $past(load_valid_o && load_ready_i),
              clk_i, rst_ni)
  `ILA_ASSERT(a_no_load_in_slot, !(load_valid_o && slot_valid_o), clk_i, rst_ni)
  `ILA_ASSERT(a_slot_held, slot_valid_o && !slot_ready_i |=> slot_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_load_in_copy, load_valid_o || slot_valid_o |-> state_q == MOVE_COPY, clk_i, rst_ni)
  `ILA_ASSERT(
      a_slot_one_block,
      state_q == MOVE_LOCATE |-> !slot_open_q && !copy_valid_q && ahead_q == '0 && flight_q == '0,
      clk_i, rst_ni)
  `ILA_ASSERT(
      a_commit_after_last_grant,
      commit_valid_o |-> loads_left_q == '0 && !slot_open_q && !copy_valid_q && reads_left_q == '0,
      clk_i, rst_ni)
  `ILA_ASSERT(a_slot_size, 32'(slot_fill_q) < 32'(banks_i), clk_i, rst_ni)
  `ILA_ASSERT(a_one_load_per_bank, load_take |-> (slot_banks_q & bank_bit(load_o.bank)) == '0,
              clk_i, rst_ni)
  `ILA_ASSERT(a_full_slots_first, slot_take && loads_left_q != '0 |-> slot_size_q == banks_i,
              clk_i, rst_ni)

  `ILA_COVER(c_up_chain, state_q == MOVE_COMMIT && commit_take && chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_down_chain, state_q == MOVE_COMMIT && commit_take && !chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_partial_move, state_q == MOVE_SPAN && block_shift_q < block_count_q, clk_i, rst_ni)
  `ILA_COVER(c_full_slot, slot_take && banks_i > BANK_COUNT_W'(1) && slot_size_q == banks_i, clk_i,
             rst_ni)
  `ILA_COVER(c_late_write, state_q == MOVE_COPY && late_write_q, clk_i, rst_ni)
  `ILA_COVER(c_read_yields,
             copying && reads_left_q != '0 && ahead_q < COPY_AHEAD_W'(COPY_AHEAD) && !read_go,
             clk_i, rst_ni)

endmodule
