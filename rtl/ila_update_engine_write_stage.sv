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

    output logic       load_valid_o,
    input  logic       load_ready_i,
    output slot_load_t load_o,
    output logic       slot_valid_o,
    input  logic       slot_ready_i,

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
  region_t region_q;
  logic [BANK_COUNT_W-1:0] banks_q;
  logic move_up;
  logic [RULE_W-1:0] move_up_far_rule;
  logic [SPAN_W-1:0] move_up_target;
  logic move_down;
  entry_range_t block_q;
  commit_t own_commit;

  // next own entry and its place
  logic [SPAN_W-1:0] new_index_q;
  logic [SPAN_W-1:0] new_left_q;
  logic [SPAN_W-1:0] new_offset_q;
  logic [QUOTIENT_W-1:0] new_quotient_q;
  logic [BANK_SEL_W-1:0] new_column_q;
  logic [BANK_ADDR_W-1:0] new_row_q;
  logic new_last_column;

  // own entry register, written to the mirror once and loaded
  logic own_valid_q;
  logic own_fresh_q;
  logic own_last_q;
  logic [ENTRY_W-1:0] own_position_q;
  logic [BANK_SEL_W-1:0] own_bank_q;
  logic [BANK_ADDR_W-1:0] own_row_q;
  logic [BANK_COUNT_W-1:0] slot_fill_q;
  logic slot_open_q;
  logic own_done_q;
  logic own_load_valid;
  logic own_slot_close;

  // load word
  tern_t load_pattern_q;
  logic [ACTION_W-1:0] load_action_q;

  // mirror
  logic mirror_read;
  logic [ENTRY_W-1:0] mirror_read_position;
  logic [MIRROR_PART_W-1:0] mirror_data_part;
  mirror_t mirror_data;
  logic mirror_write;
  logic [ENTRY_W-1:0] mirror_write_position;
  mirror_t mirror_write_data;

  // chains
  logic move_start;
  logic move_done;
  logic [COUNT_W-1:0] move_moves;
  logic move_rule_req;
  logic move_rule_we;
  logic [RULE_W-1:0] move_rule_addr;
  rule_loc_t move_rule_wdata;
  logic move_link_req;
  logic move_mirror_read;
  logic [ENTRY_W-1:0] move_mirror_read_position;
  logic move_mirror_write;
  logic [ENTRY_W-1:0] move_mirror_write_position;
  mirror_t move_mirror_write_data;
  logic move_copy;
  logic move_load_valid;
  slot_load_t move_load;
  logic move_slot_valid;
  logic move_commit_valid;
  commit_t move_commit;
  entry_range_t move_fill;

  logic start;
  logic entry_take;
  logic load_take;
  logic slot_take;
  logic commit_take;

  // insert start at the queue head
  assign start = (state_q == WS_IDLE) && plan_valid_i && head_insert_i;
  assign move_start = start && (plan_i.up || plan_i.down);
  assign entry_take = entry_valid_i && entry_ready_o;
  assign load_take = load_valid_o && load_ready_i;
  assign slot_take = slot_valid_o && slot_ready_i;
  assign commit_take = commit_valid_o && commit_ready_i;

  assign own_load_valid = own_valid_q && !slot_open_q;
  assign own_slot_close = (slot_fill_q + 1'b1 == banks_q) || own_last_q;
  assign new_last_column = (new_column_q == BANK_SEL_W'(banks_q - 1'b1));

  always_comb begin
    state_d = state_q;
    rule_req_o = 1'b0;
    rule_we_o = 1'b0;
    rule_addr_o = plan_q.rule;
    rule_wdata_o = '0;
    link_read_o = 1'b0;
    link_insert_o = 1'b0;
    mirror_read = 1'b0;
    mirror_read_position = move_mirror_read_position;
    mirror_write = own_fresh_q;
    mirror_write_position = own_position_q;
    mirror_write_data.rule = plan_q.rule;
    mirror_write_data.action = plan_q.action;
    mirror_write_data.pattern = load_pattern_q;
    map_set_o = 1'b0;
    space_update_o = 1'b0;
    space_fill_o = block_q;
    space_free_o = '0;

    unique case (state_q)
      WS_IDLE: begin
        if (start) begin
          state_d = move_start ? WS_MOVE : WS_LINK;
        end
      end

      // chain moves, upper chain first
      WS_MOVE: begin
        rule_req_o = move_rule_req;
        rule_we_o = move_rule_we;
        rule_addr_o = move_rule_addr;
        rule_wdata_o = move_rule_wdata;
        link_read_o = move_link_req;
        mirror_read = move_mirror_read;
        mirror_write = move_mirror_write;
        mirror_write_position = move_mirror_write_position;
        mirror_write_data = move_mirror_write_data;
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

      // own entries, one a cycle, b to a slot
      WS_ENTRY: begin
        if (slot_take && own_done_q) begin
          state_d = WS_COMMIT;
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
      region_q <= '0;
      banks_q <= BANK_COUNT_W'(1);
      block_q <= '0;
      new_index_q <= '0;
      new_left_q <= '0;
      new_offset_q <= '0;
      new_quotient_q <= '0;
      new_column_q <= '0;
      new_row_q <= '0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        WS_IDLE: begin
          if (start) begin
            plan_q <= plan_i;
            region_q <= span_region(plan_i.region_lo, plan_i.region_end);
            banks_q <= BANK_COUNT_W'((plan_i.region_end - plan_i.region_lo) >> BANK_ADDR_W);
            block_q.valid <= 1'b1;
            block_q.lo <= plan_i.place[ENTRY_W-1:0];
            block_q.hi <= ENTRY_W'(plan_i.place + plan_i.count - 1'b1);
            new_index_q <= plan_i.place;
            new_left_q <= plan_i.count;
            new_offset_q <= plan_i.place - plan_i.region_lo;
          end
        end

        // bank and row of the rule's first position
        WS_LINK: begin
          new_quotient_q <= bank_quotient(QUOTIENT_W'(new_offset_q), banks_q);
        end

        WS_BOOK: begin
          new_column_q <= offset_column(new_offset_q, new_quotient_q, banks_q);
          new_row_q <= BANK_ADDR_W'(new_quotient_q);
        end

        WS_ENTRY: begin
          if (entry_take) begin
            new_index_q <= new_index_q + 1'b1;
            new_left_q <= new_left_q - 1'b1;
            new_column_q <= new_last_column ? '0 : new_column_q + 1'b1;
            new_row_q <= new_last_column ? new_row_q + 1'b1 : new_row_q;
          end
        end

        default: ;
      endcase
    end
  end

  // own entry register and its slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
      own_fresh_q <= 1'b0;
      own_last_q <= 1'b0;
      own_position_q <= '0;
      own_bank_q <= '0;
      own_row_q <= '0;
      slot_fill_q <= '0;
      slot_open_q <= 1'b0;
      own_done_q <= 1'b0;
    end else begin
      own_fresh_q <= entry_take;
      if (entry_take) begin
        own_valid_q <= 1'b1;
        own_last_q <= (new_left_q == SPAN_W'(1));
        own_position_q <= new_index_q[ENTRY_W-1:0];
        own_bank_q <= region_q.first_bank + new_column_q;
        own_row_q <= new_row_q;
      end else if (load_take) begin
        own_valid_q <= 1'b0;
      end

      if (start) begin
        slot_fill_q <= '0;
        own_done_q  <= 1'b0;
      end else if (state_q == WS_ENTRY && load_take) begin
        slot_fill_q <= own_slot_close ? '0 : slot_fill_q + 1'b1;
        slot_open_q <= own_slot_close;
        own_done_q  <= own_last_q;
      end else if (state_q == WS_ENTRY && slot_take) begin
        slot_open_q <= 1'b0;
      end
    end
  end

  // Pattern and action reach load_o from these flops only. They take the mirror read data in the
  // cycle the mover's copy register does, because that register is placed by the mirror's RAMs,
  // far from the output pins.
  always_ff @(posedge clk_i) begin
    if (move_copy) begin
      load_pattern_q <= mirror_data.pattern;
      load_action_q <= mirror_data.action;
    end else if (entry_take) begin
      load_pattern_q <= entry_i;
      load_action_q <= plan_q.action;
    end
  end

  assign owns_table_o = (state_q == WS_MOVE) || (state_q == WS_LINK) || (state_q == WS_BOOK);
  assign book_done_o = (state_q == WS_SETTLE);
  assign entry_ready_o = (state_q == WS_ENTRY) && (new_left_q != '0) && (!own_valid_q || load_take);
  assign load_valid_o = (state_q == WS_MOVE) ? move_load_valid : own_load_valid;
  assign load_o.bank = (state_q == WS_MOVE) ? move_load.bank : own_bank_q;
  assign load_o.row = (state_q == WS_MOVE) ? move_load.row : own_row_q;
  assign load_o.pattern = load_pattern_q;
  assign load_o.action = load_action_q;
  assign slot_valid_o = (state_q == WS_MOVE) ? move_slot_valid : slot_open_q;
  assign commit_valid_o = (state_q == WS_COMMIT) && cpl_room_i || move_commit_valid;
  assign own_commit.region = region_q;
  assign own_commit.set = block_q;
  assign own_commit.clr = '0;
  assign commit_o = (state_q == WS_MOVE) ? move_commit : own_commit;
  assign insert_commit_o = (state_q == WS_COMMIT) && commit_take;
  assign moves_o = (plan_q.up || plan_q.down) ? move_moves : '0;
  assign link_rule_o = move_rule_addr;
  assign rule_o = plan_q.rule;
  assign rule_next_o = plan_q.next;
  assign rule_prev_o = plan_q.prev;

  ila_update_engine_mirror u_mirror (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_i          (mirror_read),
      .read_position_i (mirror_read_position),
      .data_part_i     (mirror_data_part),
      .data_o          (mirror_data),
      .write_i         (mirror_write),
      .write_position_i(mirror_write_position),
      .write_data_i    (mirror_write_data)
  );

  // the mover takes its first block in the start cycle, before the plan is registered
  assign move_up = (state_q == WS_IDLE) ? plan_i.up : plan_q.up;
  assign move_up_far_rule = (state_q == WS_IDLE) ? plan_i.up_far_rule : plan_q.up_far_rule;
  assign move_up_target = (state_q == WS_IDLE) ? plan_i.up_target : plan_q.up_target;
  assign move_down = (state_q == WS_IDLE) ? plan_i.down : plan_q.down;

  ila_update_engine_move u_move (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .start_i                (move_start),
      .up_i                   (move_up),
      .up_far_rule_i          (move_up_far_rule),
      .up_target_i            (move_up_target),
      .up_last_rule_i         (plan_q.next.rule),
      .down_i                 (move_down),
      .down_far_rule_i        (plan_q.down_far_rule),
      .down_target_i          (plan_q.down_target),
      .down_last_rule_i       (plan_q.prev.rule),
      .region_lo_i            (plan_q.region_lo),
      .region_end_i           (plan_q.region_end),
      .region_i               (region_q),
      .banks_i                (banks_q),
      .done_o                 (move_done),
      .moves_o                (move_moves),
      .rule_req_o             (move_rule_req),
      .rule_we_o              (move_rule_we),
      .rule_addr_o            (move_rule_addr),
      .rule_wdata_o           (move_rule_wdata),
      .rule_rdata_i           (rule_rdata_i),
      .link_req_o             (move_link_req),
      .next_link_i            (next_link_i),
      .prev_link_i            (prev_link_i),
      .mirror_read_o          (move_mirror_read),
      .mirror_read_position_o (move_mirror_read_position),
      .mirror_data_part_o     (mirror_data_part),
      .mirror_data_i          (mirror_data),
      .mirror_write_o         (move_mirror_write),
      .mirror_write_position_o(move_mirror_write_position),
      .mirror_write_data_o    (move_mirror_write_data),
      .copy_o                 (move_copy),
      .load_valid_o           (move_load_valid),
      .load_ready_i           (load_ready_i),
      .load_o                 (move_load),
      .slot_valid_o           (move_slot_valid),
      .slot_ready_i           (slot_ready_i),
      .commit_valid_o         (move_commit_valid),
      .commit_ready_i         (commit_ready_i),
      .commit_o               (move_commit),
      .fill_o                 (move_fill)
  );

`ifndef SYNTHESIS
  // banks loaded into the open own slot, for the checks below
  logic [NUM_BANKS-1:0] slot_banks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_banks_q <= '0;
    end else if (slot_take) begin
      slot_banks_q <= '0;
    end else if (state_q == WS_ENTRY && load_take) begin
      slot_banks_q <= slot_banks_q | bank_bit(load_o.bank);
    end
  end

  // pattern and action as selected by state, for the load word check
  tern_t own_pattern_q;
  tern_t selected_pattern;
  logic [ACTION_W-1:0] selected_action;

  always_ff @(posedge clk_i) begin
    if (entry_take) begin
      own_pattern_q <= entry_i;
    end
  end

  assign selected_pattern = (state_q == WS_MOVE) ? move_load.pattern : own_pattern_q;
  assign selected_action = (state_q == WS_MOVE) ? move_load.action : plan_q.action;
`endif

  // checks
  `ILA_ASSERT_KNOWN(a_entry_valid_known, entry_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_entry_known, !entry_take || !$isunknown({entry_i, entry_last_i}), clk_i,
                    rst_ni)
  `ILA_ASSERT(a_one_loader, !(move_load_valid && own_load_valid), clk_i, rst_ni)
  `ILA_ASSERT(a_move_in_state,
              move_load_valid || move_slot_valid || move_commit_valid |-> state_q == WS_MOVE,
              clk_i, rst_ni)
  `ILA_ASSERT(a_own_in_state, own_valid_q || slot_open_q |-> state_q == WS_ENTRY, clk_i, rst_ni)
  `ILA_ASSERT(a_start_has_plan, start |-> plan_valid_i, clk_i, rst_ni)

  // entry count
  `ILA_ASSERT(a_entry_last, entry_take |-> entry_last_i == (new_left_q == SPAN_W'(1)), clk_i,
              rst_ni)

  // own loads and slots
  `ILA_ASSERT_STABLE(a_load_stable, load_valid_o, load_ready_i, load_o, clk_i, rst_ni)
  `ILA_ASSERT(a_load_word,
              load_valid_o |-> load_o.pattern == selected_pattern
              && load_o.action == selected_action, clk_i, rst_ni)
  `ILA_ASSERT(a_no_load_in_slot, !(load_valid_o && slot_valid_o), clk_i, rst_ni)
  `ILA_ASSERT(a_slot_held, slot_valid_o && !slot_ready_i |=> slot_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_own_slot_size, 32'(slot_fill_q) < 32'(banks_q), clk_i, rst_ni)
  `ILA_ASSERT(a_own_load_per_bank, state_q == WS_ENTRY && load_take |-> (slot_banks_q & bank_bit(
                                   load_o.bank)) == '0, clk_i, rst_ni)
  `ILA_ASSERT(a_own_commit_after_grant,
              state_q == WS_COMMIT |-> !own_valid_q && !slot_open_q && new_left_q == '0, clk_i,
              rst_ni)
  `ILA_ASSERT(
      a_own_bank_row,
      own_valid_q |-> SPAN_W'(own_position_q) == plan_q.region_lo + SPAN_W'(own_row_q) * SPAN_W'(banks_q) + SPAN_W'(own_bank_q - region_q.first_bank) && own_bank_q >= region_q.first_bank && own_bank_q <= region_q.last_bank,
      clk_i, rst_ni)
  `ILA_ASSERT(a_own_inside_block,
              own_valid_q |-> own_position_q >= block_q.lo && own_position_q <= block_q.hi, clk_i,
              rst_ni)
  `ILA_ASSERT(a_region_banks, state_q != WS_IDLE |-> banks_q == region_banks(region_q), clk_i,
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
  `ILA_COVER(c_own_full_slot,
             state_q == WS_ENTRY && slot_take && banks_q > BANK_COUNT_W'(1) && $countones
             (slot_banks_q) == 32'(banks_q), clk_i, rst_ni)
  `ILA_COVER(c_own_entry_every_cycle, entry_take && $past(entry_take), clk_i, rst_ni)

endmodule
