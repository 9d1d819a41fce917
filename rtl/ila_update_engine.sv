`include "ila_assert.svh"

module ila_update_engine
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    input  rule_hdr_t hdr_i,

    input  logic  entry_valid_i,
    output logic  entry_ready_o,
    input  tern_t entry_i,
    input  logic  entry_last_i,
    output logic  entry_discard_o,

    output logic         write_valid_o,
    input  logic         write_ready_i,
    output entry_write_t write_o,

    output logic    commit_valid_o,
    input  logic    commit_ready_i,
    output commit_t commit_o,

    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    output logic [NUM_BANKS-1:0] bank_has_rule_o,
    output logic [    ENTRY_W:0] occupied_o
);

  localparam int unsigned CPL_DEPTH = 2;

  ue_state_e state_q;
  ue_state_e state_d;

  // command
  rule_hdr_t hdr_q;
  logic [SPAN_W-1:0] region_lo_q;
  logic [SPAN_W-1:0] region_end_q;
  logic [SPAN_W-1:0] count_q;
  status_e refuse_q;

  // neighbours and gap
  logic next_found_q;
  logic [RULE_W-1:0] next_rule_q;
  logic prev_found_q;
  logic [RULE_W-1:0] prev_rule_q;
  logic [SPAN_W-1:0] gap_lo_q;
  logic [SPAN_W-1:0] gap_end;

  // new rule writes, commit changes and deletes
  logic [SPAN_W-1:0] new_index_q;
  logic [SPAN_W-1:0] new_left_q;
  entry_write_t write_q;
  commit_t commit_q;
  entry_range_t fill_q;
  logic [SPAN_W-1:0] del_count_q;

  // free space
  logic [SPAN_W-1:0] region_free;

  // rams
  logic rule_req;
  logic rule_we;
  logic [RULE_W-1:0] rule_addr;
  rule_loc_t rule_wdata;
  rule_loc_t rule_rdata;
  logic mirror_req;
  logic mirror_we;
  logic [ENTRY_W-1:0] mirror_addr;
  mirror_t mirror_wdata;
  mirror_t mirror_rdata;
  logic link_read;
  logic [RULE_W-1:0] link_rule;
  link_t next_link;
  link_t prev_link;

  // rule map
  logic map_update;
  entry_range_t rule_set;
  entry_range_t rule_clr;
  logic rule_search;
  logic [ENTRY_W-1:0] rule_from;
  logic rule_up;
  logic rule_busy;
  logic rule_done;
  logic rule_found;
  logic [ENTRY_W-1:0] rule_index;

  // placement
  logic plan_start;
  logic plan_done;
  logic [SPAN_W-1:0] plan_place;
  logic plan_downward;
  logic [SPAN_W-1:0] plan_up_need;
  logic [RULE_W-1:0] plan_up_far_rule;
  logic [SPAN_W-1:0] plan_up_target;
  logic [SPAN_W-1:0] plan_down_need;
  logic [RULE_W-1:0] plan_down_far_rule;
  logic [SPAN_W-1:0] plan_down_target;
  logic plan_read;
  logic [RULE_W-1:0] plan_read_rule;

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

  // completions
  logic cpl_push;
  cpl_t cpl_data;
  logic cpl_full;
  logic cpl_empty;
  logic [$clog2(CPL_DEPTH+1)-1:0] cpl_count;

  logic hdr_take;
  logic entry_take;
  logic write_take;
  logic commit_take;
  logic [BANK_SEL_W-1:0] search_first_bank;
  logic [BANK_SEL_W-1:0] search_last_bank;

  assign hdr_take = hdr_valid_i && hdr_ready_o;
  assign entry_take = entry_valid_i && entry_ready_o;
  assign write_take = write_valid_o && write_ready_i;
  assign commit_take = commit_valid_o && commit_ready_i;

  // the first search starts in the cycle the header is taken
  assign search_first_bank = (state_q == UE_IDLE) ? hdr_i.first_bank : hdr_q.first_bank;
  assign search_last_bank = (state_q == UE_IDLE) ? hdr_i.last_bank : hdr_q.last_bank;

  assign hdr_ready_o = (state_q == UE_IDLE) && !cpl_full;
  assign entry_ready_o = (state_q == UE_NEW_ENTRY);
  assign write_valid_o = (state_q == UE_NEW_WAIT) || move_write_valid;
  assign write_o = (state_q == UE_MOVE) ? move_write : write_q;
  assign commit_valid_o = (state_q == UE_NEW_COMMIT) || (state_q == UE_DEL_COMMIT)
                          || move_commit_valid;
  assign commit_o = (state_q == UE_MOVE) ? move_commit : commit_q;

  function automatic cpl_t make_cpl(
      input logic [3:0] opcode, input logic [PROFILE_W-1:0] profile, input logic [RULE_W-1:0] rule,
      input status_e status, input logic [COUNT_W-1:0] entries,
      input logic [NUM_RANGES-1:0][FIELD_COUNT_W-1:0] fields, input logic [COUNT_W-1:0] moves);
    cpl_t cpl;
    cpl = '0;
    cpl.opcode = opcode;
    cpl.status = status;
    cpl.profile = profile;
    cpl.rule[RULE_W-1:0] = rule;
    cpl.entries = entries;
    cpl.moves = moves;
    cpl.field_count = fields;
    return cpl;
  endfunction

  // control
  always_comb begin
    state_d = state_q;
    entry_discard_o = 1'b0;
    rule_req = 1'b0;
    rule_we = 1'b0;
    rule_addr = hdr_q.rule;
    rule_wdata = '0;
    mirror_req = 1'b0;
    mirror_we = 1'b0;
    mirror_addr = write_q.index;
    mirror_wdata = '0;
    link_read = 1'b0;
    link_rule = plan_read_rule;
    rule_search = 1'b0;
    rule_from = hdr_q.rule;
    rule_up = 1'b1;
    plan_start = 1'b0;
    move_start = 1'b0;
    cpl_push = 1'b0;
    cpl_data = make_cpl(hdr_q.raw_opcode, hdr_q.profile, hdr_q.rule, refuse_q, '0, '0, '0);

    unique case (state_q)
      UE_IDLE: begin
        if (hdr_take) begin
          if (hdr_i.status != ST_OK) begin
            state_d = UE_REFUSE;
          end else begin
            rule_search = 1'b1;
            rule_from = hdr_i.rule;
            state_d = UE_FIND_RULE;
          end
        end
      end

      // the counts go back with every refusal but NOT_FOUND
      UE_REFUSE: begin
        cpl_push = 1'b1;
        if (hdr_q.status != ST_OK) begin
          cpl_data = make_cpl(
            hdr_q.raw_opcode,
            hdr_q.profile,
            hdr_q.rule,
            hdr_q.status,
            hdr_q.entries,
            hdr_q.field_count,
            '0
          );
        end else if (refuse_q != ST_NOT_FOUND) begin
          cpl_data = make_cpl(
            hdr_q.raw_opcode,
            hdr_q.profile,
            hdr_q.rule,
            refuse_q,
            hdr_q.entries,
            hdr_q.field_count,
            '0
          );
        end
        state_d = UE_IDLE;
      end

      // the search from the rule number tells presence and the next rule at once
      UE_FIND_RULE: begin
        if (rule_done) begin
          if (hdr_q.opcode == OP_DELETE) begin
            if (rule_found && rule_index == hdr_q.rule) begin
              state_d = UE_DEL_READ;
            end else begin
              state_d = UE_REFUSE;
            end
          end else if (rule_found && rule_index == hdr_q.rule) begin
            entry_discard_o = 1'b1;
            state_d = UE_REFUSE;
          end else if (SPAN_W'(hdr_q.rule) == region_lo_q) begin
            state_d = UE_READ_PREV;
          end else begin
            rule_search = 1'b1;
            rule_from = hdr_q.rule - 1'b1;
            rule_up = 1'b0;
            state_d = UE_FIND_PREV;
          end
        end
      end

      UE_FIND_PREV: begin
        if (rule_done) begin
          state_d = UE_READ_PREV;
        end
      end

      UE_READ_PREV: begin
        rule_req  = prev_found_q;
        rule_addr = prev_rule_q;
        state_d   = UE_READ_NEXT;
      end

      UE_READ_NEXT: begin
        rule_req  = next_found_q;
        rule_addr = next_rule_q;
        state_d   = UE_GAP;
      end

      // the region free count lags the header by two cycles, long past here
      UE_GAP: begin
        if (hdr_q.entries > COUNT_W'(region_free)) begin
          entry_discard_o = 1'b1;
          state_d = UE_REFUSE;
        end else begin
          plan_start = 1'b1;
          state_d = UE_PLAN;
        end
      end

      // both splits are costed before any block moves
      UE_PLAN: begin
        rule_req  = plan_read;
        rule_addr = plan_read_rule;
        link_read = plan_read;
        if (plan_done) begin
          if (plan_up_need != '0 || plan_down_need != '0) begin
            move_start = 1'b1;
            state_d = UE_MOVE;
          end else begin
            state_d = UE_LINK;
          end
        end
      end

      // the upper chain, then the lower chain, each farthest block first
      UE_MOVE: begin
        rule_req = move_rule_req;
        rule_we = move_rule_we;
        rule_addr = move_rule_addr;
        rule_wdata = move_rule_wdata;
        link_read = move_link_req;
        link_rule = move_rule_addr;
        mirror_req = move_mirror_req;
        mirror_we = move_mirror_we;
        mirror_addr = move_mirror_addr;
        mirror_wdata = move_mirror_wdata;
        if (move_done) begin
          state_d = UE_LINK;
        end
      end

      // the links take this cycle and the next
      UE_LINK: begin
        state_d = UE_NEW_SETUP;
      end

      // the new rule
      UE_NEW_SETUP: begin
        rule_req = 1'b1;
        rule_we = 1'b1;
        rule_addr = hdr_q.rule;
        rule_wdata.base = plan_place[ENTRY_W-1:0];
        rule_wdata.count = count_q;
        state_d = UE_NEW_ENTRY;
      end

      UE_NEW_ENTRY: begin
        if (entry_take) begin
          state_d = UE_NEW_MIRROR;
        end
      end

      // the mirror copy goes first, from a register, so the write handshake never drives the
      // wide mirror port; the entry is free until its commit, so the early copy is harmless
      UE_NEW_MIRROR: begin
        mirror_req = 1'b1;
        mirror_we = 1'b1;
        mirror_addr = write_q.index;
        mirror_wdata.rule = hdr_q.rule;
        mirror_wdata.action = write_q.action;
        mirror_wdata.pattern = write_q.pattern;
        state_d = UE_NEW_WAIT;
      end

      UE_NEW_WAIT: begin
        if (write_take) begin
          state_d = (new_left_q == SPAN_W'(1)) ? UE_NEW_COMMIT : UE_NEW_ENTRY;
        end
      end

      UE_NEW_COMMIT: begin
        if (commit_take) begin
          cpl_push = 1'b1;
          cpl_data = make_cpl(
            hdr_q.raw_opcode,
            hdr_q.profile,
            hdr_q.rule,
            ST_OK,
            hdr_q.entries,
            hdr_q.field_count,
            (plan_up_need != '0 || plan_down_need != '0) ? move_moves : '0
          );
          state_d = UE_IDLE;
        end
      end

      // delete, while the links join the neighbours of the rule
      UE_DEL_READ: begin
        rule_req  = 1'b1;
        rule_addr = hdr_q.rule;
        state_d   = UE_DEL_SETUP;
      end

      UE_DEL_SETUP: begin
        state_d = UE_DEL_SETTLE;
      end

      UE_DEL_SETTLE: begin
        state_d = UE_DEL_COMMIT;
      end

      UE_DEL_COMMIT: begin
        if (commit_take) begin
          cpl_push = 1'b1;
          cpl_data = make_cpl(hdr_q.raw_opcode, hdr_q.profile, hdr_q.rule, ST_OK,
                              COUNT_W'(del_count_q), '0, '0);
          state_d = UE_IDLE;
        end
      end

      default: state_d = UE_IDLE;
    endcase
  end

  // datapath
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UE_IDLE;
      hdr_q <= '0;
      region_lo_q <= '0;
      region_end_q <= SPAN_W'(NUM_ENTRIES);
      count_q <= '0;
      refuse_q <= ST_OK;
      next_found_q <= 1'b0;
      next_rule_q <= '0;
      prev_found_q <= 1'b0;
      prev_rule_q <= '0;
      gap_lo_q <= '0;
      new_index_q <= '0;
      new_left_q <= '0;
      write_q <= '0;
      commit_q <= '0;
      fill_q <= '0;
      del_count_q <= '0;
    end else begin
      state_q <= state_d;

      unique case (state_q)
        UE_IDLE: begin
          if (hdr_take) begin
            hdr_q <= hdr_i;
            region_lo_q <= SPAN_W'(hdr_i.first_bank) * SPAN_W'(BANK_ENTRIES);
            region_end_q <= (SPAN_W'(hdr_i.last_bank) + 1'b1) * SPAN_W'(BANK_ENTRIES);
            count_q <= SPAN_W'(hdr_i.entries);
            prev_found_q <= 1'b0;
            next_found_q <= 1'b0;
          end
        end

        UE_FIND_RULE: begin
          if (rule_done) begin
            next_found_q <= rule_found;
            next_rule_q  <= rule_index;
            if (hdr_q.opcode == OP_DELETE) begin
              refuse_q <= ST_NOT_FOUND;
            end else begin
              refuse_q <= ST_EXISTS;
            end
          end
        end

        UE_FIND_PREV: begin
          if (rule_done) begin
            prev_found_q <= rule_found;
            prev_rule_q  <= rule_index;
          end
        end

        UE_READ_NEXT: begin
          gap_lo_q <= prev_found_q ? SPAN_W'(rule_rdata.base) + rule_rdata.count : region_lo_q;
        end

        UE_GAP: begin
          refuse_q <= ST_FULL;
        end

        UE_NEW_SETUP: begin
          commit_q.set.valid <= 1'b1;
          commit_q.set.lo <= plan_place[ENTRY_W-1:0];
          commit_q.set.hi <= ENTRY_W'(plan_place + count_q - 1'b1);
          commit_q.clr <= '0;
          fill_q.valid <= 1'b1;
          fill_q.lo <= plan_place[ENTRY_W-1:0];
          fill_q.hi <= ENTRY_W'(plan_place + count_q - 1'b1);
          new_index_q <= plan_place;
          new_left_q <= count_q;
        end

        UE_NEW_ENTRY: begin
          if (entry_take) begin
            write_q.index   <= new_index_q[ENTRY_W-1:0];
            write_q.pattern <= entry_i;
            write_q.action  <= hdr_q.action;
          end
        end

        UE_NEW_WAIT: begin
          if (write_take) begin
            new_index_q <= new_index_q + 1'b1;
            new_left_q  <= new_left_q - 1'b1;
          end
        end

        UE_DEL_SETUP: begin
          commit_q.set <= '0;
          commit_q.clr.valid <= 1'b1;
          commit_q.clr.lo <= rule_rdata.base;
          commit_q.clr.hi <= ENTRY_W'(SPAN_W'(rule_rdata.base) + rule_rdata.count - 1'b1);
          fill_q <= '0;
          del_count_q <= rule_rdata.count;
        end

        default: ;
      endcase
    end
  end

  // rule table and entry mirror
  ila_sram_sp #(
      .Width($bits(rule_loc_t)),
      .Depth(NUM_ENTRIES)
  ) u_rule_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rule_req),
      .we_i   (rule_we),
      .addr_i (rule_addr),
      .wdata_i(rule_wdata),
      .rdata_o(rule_rdata)
  );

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

  // neighbours of each present rule, so that a chain is walked without searching the map
  ila_update_engine_links u_links (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (link_read),
      .read_rule_i(link_rule),
      .next_o     (next_link),
      .prev_o     (prev_link),
      .insert_i   (state_q == UE_LINK),
      .delete_i   (state_q == UE_DEL_READ),
      .rule_i     (hdr_q.rule),
      .rule_next_i({next_found_q, next_rule_q}),
      .rule_prev_i({prev_found_q, prev_rule_q})
  );

  // maps, updated as the arbiter takes each commit change
  assign map_update = commit_take;

  always_comb begin
    rule_set = '0;
    rule_clr = '0;
    if (state_q == UE_NEW_COMMIT) begin
      rule_set.valid = 1'b1;
      rule_set.lo = hdr_q.rule;
      rule_set.hi = hdr_q.rule;
    end
    if (state_q == UE_DEL_COMMIT) begin
      rule_clr.valid = 1'b1;
      rule_clr.lo = hdr_q.rule;
      rule_clr.hi = hdr_q.rule;
    end
  end

  ila_update_engine_map u_rule_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_i      (map_update),
      .set_i         (rule_set),
      .clr_i         (rule_clr),
      .search_i      (rule_search),
      .search_from_i (rule_from),
      .search_up_i   (rule_up),
      .search_value_i(1'b1),
      .first_bank_i  (search_first_bank),
      .last_bank_i   (search_last_bank),
      .search_busy_o (rule_busy),
      .search_done_o (rule_done),
      .search_found_o(rule_found),
      .search_index_o(rule_index),
      .bank_any_o    (bank_has_rule_o)
  );

  // placement and chain costing
  assign gap_end = next_found_q ? SPAN_W'(rule_rdata.base) : region_end_q;

  ila_update_engine_plan u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (plan_start),
      .rule_i         (hdr_q.rule),
      .count_i        (count_q),
      .gap_lo_i       (gap_lo_q),
      .gap_end_i      (gap_end),
      .next_found_i   (next_found_q),
      .next_rule_i    (next_rule_q),
      .prev_found_i   (prev_found_q),
      .prev_rule_i    (prev_rule_q),
      .region_lo_i    (region_lo_q),
      .region_end_i   (region_end_q),
      .done_o         (plan_done),
      .place_o        (plan_place),
      .downward_o     (plan_downward),
      .up_need_o      (plan_up_need),
      .up_far_rule_o  (plan_up_far_rule),
      .up_target_o    (plan_up_target),
      .down_need_o    (plan_down_need),
      .down_far_rule_o(plan_down_far_rule),
      .down_target_o  (plan_down_target),
      .read_o         (plan_read),
      .read_rule_o    (plan_read_rule),
      .read_data_i    (rule_rdata),
      .next_link_i    (next_link),
      .prev_link_i    (prev_link)
  );

  ila_update_engine_move u_move (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (move_start),
      .up_i            (plan_up_need != '0),
      .up_far_rule_i   (plan_up_far_rule),
      .up_target_i     (plan_up_target),
      .up_last_rule_i  (next_rule_q),
      .down_i          (plan_down_need != '0),
      .down_far_rule_i (plan_down_far_rule),
      .down_target_i   (plan_down_target),
      .down_last_rule_i(prev_rule_q),
      .region_lo_i     (region_lo_q),
      .region_end_i    (region_end_q),
      .done_o          (move_done),
      .moves_o         (move_moves),
      .rule_req_o      (move_rule_req),
      .rule_we_o       (move_rule_we),
      .rule_addr_o     (move_rule_addr),
      .rule_wdata_o    (move_rule_wdata),
      .rule_rdata_i    (rule_rdata),
      .link_req_o      (move_link_req),
      .next_link_i     (next_link),
      .prev_link_i     (prev_link),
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

  // free counts, from the entries that each commit change fills and frees. The set range of a
  // short move overlaps its old block, so the fill range is the copy destination instead.
  ila_update_engine_space u_space (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fill_i       ((state_q == UE_MOVE) ? move_fill : fill_q),
      .free_i       (commit_o.clr),
      .move_i       (state_q == UE_MOVE),
      .commit_i     (commit_take),
      .first_bank_i (hdr_q.first_bank),
      .last_bank_i  (hdr_q.last_bank),
      .region_free_o(region_free),
      .occupied_o   (occupied_o)
  );

  // completions wait here so the next command can start
  ila_fifo #(
      .Width($bits(cpl_t)),
      .Depth(CPL_DEPTH)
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

  // handshakes
  `ILA_ASSERT_KNOWN(a_hdr_valid_known, hdr_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_entry_valid_known, entry_valid_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_ready_known, write_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_ready_known, commit_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_cpl_ready_known, cpl_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_hdr_known, !hdr_take || !$isunknown(hdr_i), clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_entry_known, !entry_take || !$isunknown({entry_i, entry_last_i}), clk_i,
                    rst_ni)
  `ILA_ASSERT_KNOWN(a_write_known, !write_valid_o || !$isunknown(write_o), clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_known, !commit_valid_o || !$isunknown(commit_o), clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_write_stable, write_valid_o, write_ready_i, write_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_commit_stable, commit_valid_o, commit_ready_i, commit_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cpl_stable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)

  // the bank shares are registered from the ranges, so they settle a cycle before the offer
  `ILA_ASSERT(a_commit_settled, (state_q == UE_NEW_COMMIT || state_q == UE_DEL_COMMIT) |-> $stable
                                (commit_q) && $stable(fill_q), clk_i, rst_ni)
  `ILA_ASSERT(a_one_writer, !(move_write_valid && state_q == UE_NEW_WAIT), clk_i, rst_ni)
  `ILA_ASSERT(a_move_in_state, move_write_valid || move_commit_valid |-> state_q == UE_MOVE, clk_i,
              rst_ni)

  // the expander sends exactly the counted entries
  `ILA_ASSERT(a_entry_last, entry_take |-> entry_last_i == (new_left_q == SPAN_W'(1)), clk_i,
              rst_ni)
  `ILA_ASSERT(
      a_insert_counted,
      hdr_take && hdr_i.status == ST_OK && hdr_i.opcode == OP_INSERT |-> hdr_i.entries != '0,
      clk_i, rst_ni)
  `ILA_ASSERT(a_ok_opcode,
              hdr_take && hdr_i.status == ST_OK |-> hdr_i.opcode inside {OP_INSERT, OP_DELETE},
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_rule_in_region,
      hdr_take && hdr_i.status == ST_OK |-> BANK_SEL_W'(hdr_i.rule[RULE_W-1:BANK_ADDR_W]) >= hdr_i.first_bank && BANK_SEL_W'(hdr_i.rule[RULE_W-1:BANK_ADDR_W]) <= hdr_i.last_bank,
      clk_i, rst_ni)

  // placement
  `ILA_ASSERT(a_down_has_room,
              state_q == UE_PLAN && plan_done && plan_down_need != '0 |-> gap_lo_q > region_lo_q,
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_plan_in_region,
      state_q == UE_PLAN && plan_done |-> plan_place >= region_lo_q && plan_place + count_q <= region_end_q,
      clk_i, rst_ni)
  `ILA_ASSERT(a_rule_search_idle, rule_search |-> !rule_busy, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_room, cpl_push |-> !cpl_full, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_count, 32'(cpl_count) <= CPL_DEPTH, clk_i, rst_ni)

  `ILA_COVER(c_downward_split, state_q == UE_PLAN && plan_done && plan_downward, clk_i, rst_ni)

endmodule
