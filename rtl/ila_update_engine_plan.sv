`include "ila_assert.svh"

module ila_update_engine_plan
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input logic [RULE_W-1:0] rule_i,
    input logic [SPAN_W-1:0] count_i,
    input logic [SPAN_W-1:0] gap_lo_i,
    input logic [SPAN_W-1:0] gap_end_i,
    input logic              next_found_i,
    input logic [RULE_W-1:0] next_rule_i,
    input logic              prev_found_i,
    input logic [RULE_W-1:0] prev_rule_i,
    input logic [SPAN_W-1:0] region_lo_i,
    input logic [SPAN_W-1:0] region_end_i,

    output logic              done_o,
    output logic [SPAN_W-1:0] place_o,
    output logic              downward_o,
    output logic [SPAN_W-1:0] up_need_o,
    output logic [RULE_W-1:0] up_far_rule_o,
    output logic [SPAN_W-1:0] up_target_o,
    output logic [SPAN_W-1:0] down_need_o,
    output logic [RULE_W-1:0] down_far_rule_o,
    output logic [SPAN_W-1:0] down_target_o,

    output logic                   read_o,
    output logic      [RULE_W-1:0] read_rule_o,
    input  rule_loc_t              read_data_i,
    input  link_t                  next_link_i,
    input  link_t                  prev_link_i
);

  // tracker 0 walks the upper chain and then the lower chain of the upward split, and tracker 1
  // walks the lower chain of the downward split in the same walk
  localparam int unsigned Trackers = 2;

  plan_state_e state_q;
  plan_state_e state_d;

  // command
  logic [RULE_W-1:0] rule_q;
  logic [SPAN_W-1:0] count_q;
  logic [SPAN_W-1:0] gap_lo_q;
  logic [SPAN_W-1:0] gap_end_q;
  logic next_found_q;
  logic [RULE_W-1:0] next_rule_q;
  logic prev_found_q;
  logic [RULE_W-1:0] prev_rule_q;
  logic [SPAN_W-1:0] region_lo_q;
  logic [SPAN_W-1:0] region_end_q;
  logic [BANK_COUNT_W-1:0] banks_q;
  logic [SPAN_W-1:0] short_q;

  // fitting rule
  logic anchor_low_q;
  logic [SPAN_W-1:0] anchor_q;
  logic [SPAN_W-1:0] anchor_max_q;

  // upward split
  logic second_pass_q;
  logic [SPAN_W-1:0] up_take_q;
  logic [SPAN_W-1:0] up_cost_q;
  logic [SPAN_W-1:0] down_take_q;

  // walk
  logic walk_up_q;
  logic [RULE_W-1:0] block_rule_q;
  logic read_valid_q;
  logic data_valid_q;
  logic link_valid_q;
  logic block_valid_q;
  logic stopping_q;
  logic no_more_q;
  logic ran_out_q;
  logic walk_again_q;
  logic early_q;
  logic stopped_early_q;
  logic [SPAN_W-1:0] block_base_q;
  logic [SPAN_W-1:0] block_count_q;
  logic [SPAN_W-1:0] block_end_q;

  // trackers
  logic [Trackers-1:0] active_q;
  logic [Trackers-1:0][REACH_W-1:0] reach_q;
  logic [Trackers-1:0] moved_q;
  logic [Trackers-1:0][SPAN_W-1:0] padded_q;
  logic [Trackers-1:0] counted_q;
  logic [Trackers-1:0][SPAN_W-1:0] slots_q;
  logic [Trackers-1:0][SPAN_W-1:0] cost_q;
  logic [Trackers-1:0][RULE_W-1:0] far_rule_q;

  // results
  logic done_q;
  logic [SPAN_W-1:0] place_q;
  logic downward_q;
  logic [SPAN_W-1:0] up_need_q;
  logic [RULE_W-1:0] up_far_rule_q;
  logic [SPAN_W-1:0] up_target_q;
  logic [SPAN_W-1:0] down_need_q;
  logic [RULE_W-1:0] down_far_rule_q;
  logic [SPAN_W-1:0] down_target_q;

  logic gap_fits_q;

  link_t link;
  logic step;
  logic [RULE_W-1:0] step_rule;
  logic step_up;
  logic walk_on;
  logic walk_end;
  logic settled;
  logic [REACH_W-1:0] overflow;
  logic retry;
  logic [SPAN_W-1:0] upward_cost;
  logic down_short;
  logic down_out;
  logic downward;
  logic [Trackers-1:0][REACH_W-1:0] shift;
  logic [Trackers-1:0] whole;
  logic [Trackers-1:0] moves;

  function automatic logic [REACH_W-1:0] reach_of(input logic [SPAN_W-1:0] position);
    return REACH_W'(position);
  endfunction

  // The link word comes registered from the link tables and is used as it arrives, three cycles
  // after its read. Another register here would make the walk four cycles a block.
  assign link = walk_up_q ? next_link_i : prev_link_i;

  // walk control, the next block is read before the current one is costed, so a walk reads one
  // block past the end of its chain, which the stopped trackers ignore
  assign walk_on = (state_q == PLAN_WALK) && link_valid_q && !stopping_q && link.found
                   && (|active_q) && !early_q;
  assign settled = !(|moved_q) && !(|counted_q);
  assign walk_end = (state_q == PLAN_WALK) && stopping_q && !read_valid_q && !data_valid_q
                    && !link_valid_q && !block_valid_q && settled;

  // the first pass of an upper chain that overruns the region end shows the free entries above
  assign overflow = reach_q[0] - reach_of(region_end_q);
  assign retry = ran_out_q && !overflow[REACH_W-1] && (overflow != '0);

  assign upward_cost = up_cost_q + cost_q[0];
  assign down_short = $signed(reach_q[1]) < $signed(reach_of(region_lo_q));
  assign down_out = !prev_found_q || stopped_early_q || (ran_out_q && down_short);
  assign downward = !down_out && (cost_q[1] < upward_cost);

  always_comb begin
    state_d = state_q;
    step = 1'b0;
    step_rule = link.rule;
    step_up = walk_up_q;

    unique case (state_q)
      PLAN_IDLE: begin
        if (start_i) begin
          state_d = PLAN_SETUP;
        end
      end

      PLAN_SETUP: begin
        if (gap_fits_q) begin
          state_d = PLAN_FIT;
        end else if (next_found_q) begin
          step = 1'b1;
          step_rule = next_rule_q;
          step_up = 1'b1;
          state_d = PLAN_WALK;
        end else begin
          state_d = PLAN_DOWN;
        end
      end

      PLAN_FIT: begin
        state_d = PLAN_IDLE;
      end

      PLAN_WALK: begin
        if (walk_on) begin
          step = 1'b1;
        end else if (walk_end) begin
          state_d = walk_up_q ? PLAN_UP_END : PLAN_DOWN_END;
        end
      end

      PLAN_UP_END: begin
        if (walk_again_q) begin
          step = 1'b1;
          step_rule = next_rule_q;
          step_up = 1'b1;
          state_d = PLAN_WALK;
        end else begin
          state_d = PLAN_DOWN;
        end
      end

      PLAN_DOWN: begin
        if (prev_found_q) begin
          step = 1'b1;
          step_rule = prev_rule_q;
          step_up = 1'b0;
          state_d = PLAN_WALK;
        end else begin
          state_d = PLAN_DOWN_END;
        end
      end

      PLAN_DOWN_END: begin
        state_d = PLAN_IDLE;
      end

      default: state_d = PLAN_IDLE;
    endcase
  end

  // block and link reads
  assign read_o = step;
  assign read_rule_o = step_rule;

  // block shift and writes per split
  always_comb begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (walk_up_q) begin
        shift[tracker] = reach_q[tracker] - reach_of(block_base_q);
        whole[tracker] = $signed(reach_q[tracker]) >= $signed(reach_of(block_end_q));
      end else begin
        shift[tracker] = reach_of(block_end_q) - reach_q[tracker];
        whole[tracker] = $signed(reach_q[tracker]) <= $signed(reach_of(block_base_q));
      end
      moves[tracker] = active_q[tracker] && !shift[tracker][REACH_W-1] && (shift[tracker] != '0);
    end
  end

  // command and placement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PLAN_IDLE;
      rule_q <= '0;
      count_q <= '0;
      gap_lo_q <= '0;
      gap_end_q <= '0;
      next_found_q <= 1'b0;
      next_rule_q <= '0;
      prev_found_q <= 1'b0;
      prev_rule_q <= '0;
      region_lo_q <= '0;
      region_end_q <= '0;
      banks_q <= BANK_COUNT_W'(1);
      short_q <= '0;
      anchor_low_q <= 1'b0;
      anchor_q <= '0;
      anchor_max_q <= '0;
      second_pass_q <= 1'b0;
      up_take_q <= '0;
      up_cost_q <= '0;
      down_take_q <= '0;
      done_q <= 1'b0;
      place_q <= '0;
      downward_q <= 1'b0;
      up_need_q <= '0;
      up_far_rule_q <= '0;
      up_target_q <= '0;
      down_need_q <= '0;
      down_far_rule_q <= '0;
      down_target_q <= '0;
      gap_fits_q <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= 1'b0;

      unique case (state_q)
        PLAN_IDLE: begin
          if (start_i) begin
            rule_q <= rule_i;
            count_q <= count_i;
            gap_lo_q <= gap_lo_i;
            gap_end_q <= gap_end_i;
            next_found_q <= next_found_i;
            next_rule_q <= next_rule_i;
            prev_found_q <= prev_found_i;
            prev_rule_q <= prev_rule_i;
            region_lo_q <= region_lo_i;
            region_end_q <= region_end_i;
            banks_q <= BANK_COUNT_W'((region_end_i - region_lo_i) >> BANK_ADDR_W);
            gap_fits_q <= (gap_end_i - gap_lo_i) >= count_i;
          end
        end

        PLAN_SETUP: begin
          short_q <= count_q + gap_lo_q - gap_end_q;
          second_pass_q <= 1'b0;
          up_take_q <= next_found_q ? count_q + gap_lo_q - gap_end_q : '0;
          up_cost_q <= '0;
          anchor_low_q <= SPAN_W'(rule_q) < gap_lo_q + (count_q >> 1);
          anchor_q <= SPAN_W'(rule_q) - (count_q >> 1);
          anchor_max_q <= gap_end_q - count_q;
        end

        // the anchor n - floor(C/2), clamped to the gap
        PLAN_FIT: begin
          if (anchor_low_q) begin
            place_q <= gap_lo_q;
          end else if (anchor_q > anchor_max_q) begin
            place_q <= anchor_max_q;
          end else begin
            place_q <= anchor_q;
          end
          done_q <= 1'b1;
          downward_q <= 1'b0;
          up_need_q <= '0;
          down_need_q <= '0;
        end

        PLAN_UP_END: begin
          if (retry && !second_pass_q) begin
            second_pass_q <= 1'b1;
            up_take_q <= short_q - SPAN_W'(overflow);
          end else begin
            up_cost_q <= cost_q[0];
            up_far_rule_q <= far_rule_q[0];
            up_target_q <= SPAN_W'(reach_q[0]);
          end
        end

        PLAN_DOWN: begin
          down_take_q <= short_q - up_take_q;
        end

        PLAN_DOWN_END: begin
          done_q <= 1'b1;
          downward_q <= downward;
          place_q <= gap_lo_q - (downward ? short_q : down_take_q);
          up_need_q <= downward ? '0 : up_take_q;
          down_need_q <= downward ? short_q : down_take_q;
          down_far_rule_q <= downward ? far_rule_q[1] : far_rule_q[0];
          down_target_q <= SPAN_W'(downward ? reach_q[1] : reach_q[0]);
        end

        default: ;
      endcase
    end
  end

  // walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_up_q <= 1'b0;
      block_rule_q <= '0;
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      link_valid_q <= 1'b0;
      block_valid_q <= 1'b0;
      stopping_q <= 1'b0;
      no_more_q <= 1'b0;
      ran_out_q <= 1'b0;
      walk_again_q <= 1'b0;
      early_q <= 1'b0;
      stopped_early_q <= 1'b0;
      block_base_q <= '0;
      block_count_q <= '0;
      block_end_q <= '0;
      active_q <= '0;
      reach_q <= '0;
      moved_q <= '0;
      padded_q <= '0;
      counted_q <= '0;
      slots_q <= '0;
      cost_q <= '0;
      far_rule_q <= '0;
    end else begin
      read_valid_q <= step;
      data_valid_q <= read_valid_q;
      link_valid_q <= data_valid_q;
      block_valid_q <= data_valid_q;
      moved_q <= '0;
      counted_q <= moved_q;

      // early stop of the lower walk. Wait for the upward split's last slots to be summed,
      // because a lower chain compared with a partial upward cost could stop too soon.
      early_q <= !walk_up_q && !active_q[0] && !moved_q[0] && !counted_q[0]
                 && (cost_q[1] >= upward_cost);

      if (step) begin
        walk_up_q <= step_up;
        block_rule_q <= step_rule;
        stopping_q <= 1'b0;
      end
      if ((state_q == PLAN_WALK) && link_valid_q && !walk_on) begin
        stopping_q <= 1'b1;
        no_more_q <= !link.found;
        stopped_early_q <= early_q;
      end

      // A tracker still moving blocks after the last one has run out of room. The second pass
      // of the upper chain is decided here from the same terms as retry, a cycle before
      // PLAN_UP_END, so that the overflow sum stays out of the path to read_rule_o.
      if (walk_end) begin
        ran_out_q <= (|active_q) && no_more_q;
        walk_again_q <= (|active_q) && no_more_q && !overflow[REACH_W-1] && (overflow != '0)
                        && !second_pass_q && (SPAN_W'(overflow) != short_q);
      end

      // tracker starts
      if (state_q == PLAN_SETUP) begin
        active_q <= 2'b01;
        reach_q[0] <= reach_of(gap_lo_q + count_q);
        cost_q <= '0;
        ran_out_q <= 1'b0;
        stopped_early_q <= 1'b0;
      end
      if (state_q == PLAN_UP_END && step) begin
        active_q <= 2'b01;
        reach_q[0] <= reach_of(gap_end_q + short_q - SPAN_W'(overflow));
        cost_q <= '0;
        ran_out_q <= 1'b0;
      end
      if (state_q == PLAN_DOWN) begin
        active_q <= {1'b1, short_q != up_take_q};
        reach_q[0] <= reach_of(gap_lo_q) - reach_of(short_q - up_take_q);
        reach_q[1] <= reach_of(gap_lo_q) - reach_of(short_q);
        cost_q <= '0;
        ran_out_q <= 1'b0;
        stopped_early_q <= 1'b0;
      end

      if (data_valid_q) begin
        block_base_q  <= SPAN_W'(read_data_i.base);
        block_count_q <= read_data_i.count;
        block_end_q   <= SPAN_W'(read_data_i.base) + read_data_i.count;
      end

      // writes of a moved block plus b - 1, so that the slot quotient rounds up
      if (block_valid_q) begin
        for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
          moved_q[tracker] <= moves[tracker];
          padded_q[tracker] <= (whole[tracker] ? block_count_q : SPAN_W'(shift[tracker]))
                               + SPAN_W'(banks_q) - 1'b1;
          if (moves[tracker]) begin
            reach_q[tracker] <= walk_up_q ? reach_q[tracker] + reach_of(
                block_count_q
            ) : reach_q[tracker] - reach_of(
                block_count_q
            );
            far_rule_q[tracker] <= block_rule_q;
          end else begin
            active_q[tracker] <= 1'b0;
          end
        end
      end

      // slots of a block, the multiply alone in its stage
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        if (moved_q[tracker]) begin
          slots_q[tracker] <= SPAN_W'(bank_quotient(QUOTIENT_W'(padded_q[tracker]), banks_q));
        end
      end

      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        if (counted_q[tracker]) begin
          cost_q[tracker] <= cost_q[tracker] + slots_q[tracker];
        end
      end
    end
  end

  assign done_o = done_q;
  assign place_o = place_q;
  assign downward_o = downward_q;
  assign up_need_o = up_need_q;
  assign up_far_rule_o = up_far_rule_q;
  assign up_target_o = up_target_q;
  assign down_need_o = down_need_q;
  assign down_far_rule_o = down_far_rule_q;
  assign down_target_o = down_target_q;

  // checks
  `ILA_ASSERT_KNOWN(a_start_known, start_i, clk_i, rst_ni)
  `ILA_ASSERT(a_start_when_idle, start_i |-> state_q == PLAN_IDLE, clk_i, rst_ni)
  `ILA_ASSERT(a_count_positive, start_i |-> count_i != '0, clk_i, rst_ni)
  `ILA_ASSERT(a_gap_ordered, start_i |-> gap_lo_i <= gap_end_i, clk_i, rst_ni)
  `ILA_ASSERT(
      a_region_whole_banks,
      start_i |-> region_lo_i < region_end_i && region_end_i <= SPAN_W'(NUM_ENTRIES) && region_lo_i[BANK_ADDR_W-1:0] == '0 && region_end_i[BANK_ADDR_W-1:0] == '0,
      clk_i, rst_ni)
  `ILA_ASSERT(a_step_spaced, step |-> !read_valid_q && !data_valid_q, clk_i, rst_ni)
  `ILA_ASSERT(a_link_known, link_valid_q |-> !$isunknown(link), clk_i, rst_ni)
  `ILA_ASSERT(a_pass_fits, state_q == PLAN_UP_END && second_pass_q |-> !retry, clk_i, rst_ni)
  // the region free count leaves the upward split room below the gap
  `ILA_ASSERT(a_down_take_fits, state_q == PLAN_DOWN_END && ran_out_q |-> $signed(reach_q[0])
                                >= $signed(reach_of(region_lo_q)), clk_i, rst_ni)
  `ILA_ASSERT(a_place_in_gap,
              done_q |-> place_q >= region_lo_q && place_q + count_q <= region_end_q, clk_i, rst_ni)
  `ILA_ASSERT(a_needs_sum,
              done_q && !downward_q |-> up_need_q + down_need_q == (gap_fits_q ? '0 : short_q),
              clk_i, rst_ni)
  `ILA_ASSERT(a_gap_fits_held,
              state_q != PLAN_IDLE |-> gap_fits_q == ((gap_end_q - gap_lo_q) >= count_q), clk_i,
              rst_ni)
  `ILA_ASSERT(
      a_walk_again_held,
      state_q == PLAN_UP_END |-> walk_again_q == (retry && !second_pass_q && SPAN_W'(overflow) != short_q),
      clk_i, rst_ni)

  // walk results
  `ILA_ASSERT(a_data_after_read, data_valid_q |-> $past(read_valid_q), clk_i, rst_ni)
  `ILA_ASSERT(a_ran_out_at_end, $rose(ran_out_q) |-> $past(walk_end), clk_i, rst_ni)
  `ILA_ASSERT(a_settled_at_end, state_q inside {PLAN_UP_END, PLAN_DOWN_END} |-> settled, clk_i,
              rst_ni)
  `ILA_ASSERT(a_early_costlier,
              state_q == PLAN_DOWN_END && stopped_early_q |-> cost_q[1] >= upward_cost, clk_i,
              rst_ni)
  `ILA_ASSERT(a_early_at_stop, $rose(stopped_early_q) |-> $past
                               ((state_q == PLAN_WALK) && link_valid_q && !walk_on), clk_i, rst_ni)

  // slots of a block, ceil(writes / banks)
  for (genvar tracker = 0; tracker < Trackers; tracker++) begin : g_slot_checks
    `ILA_ASSERT(a_slots_rounded,
                counted_q[tracker] |-> 32'(slots_q[tracker]) * 32'(banks_q) <= 32'(padded_q[tracker])
                && 32'(slots_q[tracker] + 1'b1) * 32'(banks_q) > 32'(padded_q[tracker]),
                clk_i, rst_ni)
    `ILA_ASSERT(a_slots_positive, counted_q[tracker] |-> slots_q[tracker] != '0, clk_i, rst_ni)
  end

  `ILA_COVER(c_downward, done_q && downward_q, clk_i, rst_ni)
  `ILA_COVER(
      c_block_in_one_slot,
      counted_q[0] && banks_q != BANK_COUNT_W'(1) && slots_q[0] == SPAN_W'(1) && padded_q[0] > SPAN_W'(banks_q),
      clk_i, rst_ni)
  `ILA_COVER(c_block_over_slots,
             counted_q[0] && banks_q != BANK_COUNT_W'(1) && slots_q[0] > SPAN_W'(1), clk_i, rst_ni)
  `ILA_COVER(c_lower_block_slots, counted_q[1] && banks_q != BANK_COUNT_W'(1), clk_i, rst_ni)
  `ILA_COVER(c_second_pass, state_q == PLAN_UP_END && retry && !second_pass_q, clk_i, rst_ni)
  `ILA_COVER(c_early_stop, walk_end && early_q, clk_i, rst_ni)
  `ILA_COVER(c_clamp_low, state_q == PLAN_FIT && anchor_low_q, clk_i, rst_ni)
  `ILA_COVER(c_clamp_high, state_q == PLAN_FIT && !anchor_low_q && anchor_q > anchor_max_q, clk_i,
             rst_ni)

endmodule
