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
  logic [ENTRY_W-1:0] next_base_q;
  logic [SPAN_W-1:0] gap_q;
  logic [SPAN_W-1:0] short_q;
  logic [SPAN_W-1:0] up_take_q;
  logic [SPAN_W-1:0] down_take_q;
  logic [SPAN_W-1:0] place_q;


  // chain of blocks
  logic chain_up_q;
  logic [ENTRY_W-1:0] far_q;
  logic [SPAN_W-1:0] target_q;
  logic [RULE_W-1:0] block_rule_q;
  logic [SPAN_W-1:0] block_base_q;
  logic [SPAN_W-1:0] block_count_q;
  logic [SPAN_W-1:0] block_new_q;
  logic [SPAN_W-1:0] block_shift_q;
  logic [SPAN_W-1:0] copy_src_q;
  logic [SPAN_W-1:0] copy_dst_q;
  logic [SPAN_W-1:0] copy_left_q;
  logic [SPAN_W-1:0] copy_total_q;
  logic [COUNT_W-1:0] moves_q;

  // write and commit ports
  entry_write_t write_q;
  logic [RULE_W-1:0] write_rule_q;
  commit_t commit_q;
  entry_range_t fill_q;
  commit_kind_e commit_kind_q;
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

  // maps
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
  logic used_search;
  logic [ENTRY_W-1:0] used_from;
  logic used_up;
  logic used_value;
  logic walk_start;
  logic walk_up;
  logic [ENTRY_W-1:0] walk_from;
  logic [SPAN_W-1:0] walk_need;
  logic walk_done;
  logic [SPAN_W-1:0] walk_take;
  logic [ENTRY_W-1:0] walk_far;
  logic [SPAN_W-1:0] walk_target;
  logic used_busy;
  logic used_done;
  logic used_found;
  logic [ENTRY_W-1:0] used_index;
  logic [NUM_BANKS-1:0] used_bank_any;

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
  assign write_valid_o = (state_q == UE_COPY_WAIT) || (state_q == UE_NEW_WAIT);
  assign write_o = write_q;
  assign commit_valid_o = (state_q == UE_BLOCK_COMMIT) || (state_q == UE_NEW_COMMIT)
                          || (state_q == UE_DEL_COMMIT);
  assign commit_o = commit_q;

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

  function automatic logic [SPAN_W-1:0] min_span(input logic [SPAN_W-1:0] a,
                                                 input logic [SPAN_W-1:0] b);
    return (a < b) ? a : b;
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
    rule_search = 1'b0;
    rule_from = hdr_q.rule;
    rule_up = 1'b1;
    walk_start = 1'b0;
    walk_up = 1'b1;
    walk_from = next_base_q;
    walk_need = down_take_q;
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

      UE_REFUSE: begin
        cpl_push = 1'b1;
        unique case (refuse_q)
          ST_NOT_FOUND:
          cpl_data = make_cpl(hdr_q.raw_opcode, hdr_q.profile, hdr_q.rule, refuse_q, '0, '0, '0);
          ST_EXISTS, ST_FULL: begin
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
          default:
          cpl_data = make_cpl(
            hdr_q.raw_opcode,
            hdr_q.profile,
            hdr_q.rule,
            hdr_q.status,
            hdr_q.entries,
            hdr_q.field_count,
            '0
          );
        endcase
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
          state_d = UE_PLACE;
        end
      end

      UE_PLACE: begin
        if (gap_q >= count_q) begin
          state_d = UE_PLACE_FIT;
        end else if (!next_found_q) begin
          state_d = UE_DOWN_START;
        end else begin
          walk_start = 1'b1;
          walk_up = 1'b1;
          walk_from = next_base_q;
          walk_need = count_q - gap_q;
          state_d = UE_UP_WALK;
        end
      end

      UE_PLACE_FIT: begin
        state_d = UE_NEW_SETUP;
      end

      UE_UP_WALK: begin
        if (walk_done) begin
          state_d = (walk_take == '0) ? UE_DOWN_START : UE_FAR_READ;
        end
      end

      UE_DOWN_START: begin
        state_d = UE_DOWN_SETUP;
      end

      UE_DOWN_SETUP: begin
        if (down_take_q == '0) begin
          state_d = UE_NEW_SETUP;
        end else begin
          walk_start = 1'b1;
          walk_up = 1'b0;
          walk_from = ENTRY_W'(gap_lo_q - 1'b1);
          walk_need = down_take_q;
          state_d = UE_DOWN_WALK;
        end
      end

      UE_DOWN_WALK: begin
        if (walk_done) begin
          state_d = UE_FAR_READ;
        end
      end

      // the farthest block of a chain is named by the mirror
      UE_FAR_READ: begin
        mirror_req = 1'b1;
        mirror_addr = far_q;
        state_d = UE_FAR_RULE;
      end

      UE_FAR_RULE: begin
        state_d = UE_BLOCK_READ;
      end

      UE_BLOCK_READ: begin
        rule_req  = 1'b1;
        rule_addr = block_rule_q;
        state_d   = UE_BLOCK_BASE;
      end

      UE_BLOCK_BASE: begin
        state_d = UE_BLOCK_SHIFT;
      end

      UE_BLOCK_SHIFT: begin
        state_d = UE_BLOCK_SPAN;
      end

      UE_BLOCK_SPAN: begin
        state_d = UE_BLOCK_SETUP;
      end

      UE_BLOCK_SETUP: begin
        rule_req = 1'b1;
        rule_we = 1'b1;
        rule_addr = block_rule_q;
        rule_wdata.base = block_new_q[ENTRY_W-1:0];
        rule_wdata.count = block_count_q;
        state_d = UE_COPY_READ;
      end

      UE_COPY_READ: begin
        mirror_req = 1'b1;
        mirror_addr = copy_src_q[ENTRY_W-1:0];
        state_d = UE_COPY_LOAD;
      end

      UE_COPY_LOAD: begin
        state_d = UE_COPY_WAIT;
      end

      UE_COPY_WAIT: begin
        if (write_take) begin
          mirror_req = 1'b1;
          mirror_we = 1'b1;
          mirror_addr = write_q.index;
          mirror_wdata.rule = write_rule_q;
          mirror_wdata.action = write_q.action;
          mirror_wdata.pattern = write_q.pattern;
          state_d = (copy_left_q == SPAN_W'(1)) ? UE_BLOCK_COMMIT : UE_COPY_READ;
        end
      end

      UE_BLOCK_COMMIT: begin
        if (commit_take) begin
          if (chain_up_q ? (block_rule_q == next_rule_q) : (block_rule_q == prev_rule_q)) begin
            state_d = chain_up_q ? UE_DOWN_START : UE_NEW_SETUP;
          end else begin
            rule_search = 1'b1;
            rule_from = chain_up_q ? block_rule_q - 1'b1 : block_rule_q + 1'b1;
            rule_up = !chain_up_q;
            state_d = UE_BLOCK_NEXT;
          end
        end
      end

      UE_BLOCK_NEXT: begin
        if (rule_done) begin
          state_d = UE_BLOCK_READ;
        end
      end

      // the new rule
      UE_NEW_SETUP: begin
        rule_req = 1'b1;
        rule_we = 1'b1;
        rule_addr = hdr_q.rule;
        rule_wdata.base = place_q[ENTRY_W-1:0];
        rule_wdata.count = count_q;
        state_d = UE_NEW_ENTRY;
      end

      UE_NEW_ENTRY: begin
        if (entry_take) begin
          state_d = UE_NEW_WAIT;
        end
      end

      UE_NEW_WAIT: begin
        if (write_take) begin
          mirror_req = 1'b1;
          mirror_we = 1'b1;
          mirror_addr = write_q.index;
          mirror_wdata.rule = hdr_q.rule;
          mirror_wdata.action = write_q.action;
          mirror_wdata.pattern = write_q.pattern;
          state_d = (copy_left_q == SPAN_W'(1)) ? UE_NEW_COMMIT : UE_NEW_ENTRY;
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
            moves_q
          );
          state_d = UE_IDLE;
        end
      end

      // delete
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
      next_base_q <= '0;
      gap_q <= '0;
      short_q <= '0;
      up_take_q <= '0;
      down_take_q <= '0;
      place_q <= '0;
      chain_up_q <= 1'b0;
      far_q <= '0;
      target_q <= '0;
      block_rule_q <= '0;
      block_base_q <= '0;
      block_count_q <= '0;
      block_new_q <= '0;
      block_shift_q <= '0;
      copy_src_q <= '0;
      copy_dst_q <= '0;
      copy_left_q <= '0;
      copy_total_q <= '0;
      moves_q <= '0;
      write_q <= '0;
      write_rule_q <= '0;
      commit_q <= '0;
      fill_q <= '0;
      commit_kind_q <= COMMIT_MOVE;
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
            refuse_q <= hdr_i.status;
            moves_q <= '0;
            up_take_q <= '0;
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
          next_base_q <= rule_rdata.base;
          gap_q <= (next_found_q ? SPAN_W'(rule_rdata.base) : region_end_q) - gap_lo_q;
          refuse_q <= ST_FULL;
        end

        UE_PLACE: begin
          short_q <= count_q - gap_q;
        end

        UE_PLACE_FIT: begin
          place_q <= gap_lo_q + ((gap_q - count_q) >> 1);
        end

        UE_UP_WALK: begin
          if (walk_done) begin
            up_take_q <= walk_take;
            target_q <= walk_target;
            far_q <= walk_far;
            chain_up_q <= 1'b1;
          end
        end

        UE_DOWN_START: begin
          down_take_q <= short_q - up_take_q;
          chain_up_q  <= 1'b0;
        end

        UE_DOWN_SETUP: begin
          place_q <= gap_lo_q - down_take_q;
        end

        UE_DOWN_WALK: begin
          if (walk_done) begin
            target_q <= walk_target;
            far_q <= walk_far;
          end
        end

        UE_FAR_RULE: begin
          block_rule_q <= mirror_rdata.rule;
        end

        UE_BLOCK_BASE: begin
          block_base_q  <= SPAN_W'(rule_rdata.base);
          block_count_q <= rule_rdata.count;
          block_new_q   <= chain_up_q ? target_q - rule_rdata.count : target_q;
        end

        UE_BLOCK_SHIFT: begin
          block_shift_q <= chain_up_q ? block_new_q - block_base_q : block_base_q - block_new_q;
        end

        // a block moved less than its length copies only its near end past its far end
        UE_BLOCK_SPAN: begin
          copy_left_q  <= min_span(block_shift_q, block_count_q);
          copy_total_q <= min_span(block_shift_q, block_count_q);
          if (block_shift_q >= block_count_q) begin
            copy_src_q <= block_base_q;
            copy_dst_q <= block_new_q;
          end else if (chain_up_q) begin
            copy_src_q <= block_base_q;
            copy_dst_q <= block_base_q + block_count_q;
          end else begin
            copy_src_q <= block_base_q + block_count_q - block_shift_q;
            copy_dst_q <= block_new_q;
          end
        end

        UE_BLOCK_SETUP: begin
          commit_q.set.valid <= 1'b1;
          commit_q.set.lo <= block_new_q[ENTRY_W-1:0];
          commit_q.set.hi <= ENTRY_W'(block_new_q + block_count_q - 1'b1);
          commit_q.clr.valid <= 1'b1;
          commit_q.clr.lo <= copy_src_q[ENTRY_W-1:0];
          commit_q.clr.hi <= ENTRY_W'(copy_src_q + copy_total_q - 1'b1);
          fill_q.valid <= 1'b1;
          fill_q.lo <= copy_dst_q[ENTRY_W-1:0];
          fill_q.hi <= ENTRY_W'(copy_dst_q + copy_total_q - 1'b1);
          commit_kind_q <= COMMIT_MOVE;
        end

        UE_COPY_LOAD: begin
          write_q.index <= copy_dst_q[ENTRY_W-1:0];
          write_q.pattern <= mirror_rdata.pattern;
          write_q.action <= mirror_rdata.action;
          write_rule_q <= mirror_rdata.rule;
        end

        UE_COPY_WAIT: begin
          if (write_take) begin
            copy_src_q  <= copy_src_q + 1'b1;
            copy_dst_q  <= copy_dst_q + 1'b1;
            copy_left_q <= copy_left_q - 1'b1;
          end
        end

        UE_BLOCK_COMMIT: begin
          if (commit_take) begin
            moves_q  <= moves_q + COUNT_W'(copy_total_q);
            target_q <= chain_up_q ? block_new_q : block_new_q + block_count_q;
          end
        end

        UE_BLOCK_NEXT: begin
          if (rule_done) begin
            block_rule_q <= rule_index;
          end
        end

        UE_NEW_SETUP: begin
          commit_q.set.valid <= 1'b1;
          commit_q.set.lo <= place_q[ENTRY_W-1:0];
          commit_q.set.hi <= ENTRY_W'(place_q + count_q - 1'b1);
          commit_q.clr <= '0;
          fill_q.valid <= 1'b1;
          fill_q.lo <= place_q[ENTRY_W-1:0];
          fill_q.hi <= ENTRY_W'(place_q + count_q - 1'b1);
          commit_kind_q <= COMMIT_INSERT;
          copy_dst_q <= place_q;
          copy_left_q <= count_q;
        end

        UE_NEW_ENTRY: begin
          if (entry_take) begin
            write_q.index   <= copy_dst_q[ENTRY_W-1:0];
            write_q.pattern <= entry_i;
            write_q.action  <= hdr_q.action;
          end
        end

        UE_NEW_WAIT: begin
          if (write_take) begin
            copy_dst_q  <= copy_dst_q + 1'b1;
            copy_left_q <= copy_left_q - 1'b1;
          end
        end

        UE_DEL_SETUP: begin
          commit_q.set <= '0;
          commit_q.clr.valid <= 1'b1;
          commit_q.clr.lo <= rule_rdata.base;
          commit_q.clr.hi <= ENTRY_W'(SPAN_W'(rule_rdata.base) + rule_rdata.count - 1'b1);
          fill_q <= '0;
          commit_kind_q <= COMMIT_DELETE;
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
      .req_i  (mirror_req),
      .we_i   (mirror_we),
      .addr_i (mirror_addr),
      .wdata_i(mirror_wdata),
      .rdata_o(mirror_rdata)
  );

  // maps, updated as the arbiter takes each commit change
  assign map_update = commit_take;

  always_comb begin
    rule_set = '0;
    rule_clr = '0;
    if (commit_kind_q == COMMIT_INSERT) begin
      rule_set.valid = 1'b1;
      rule_set.lo = hdr_q.rule;
      rule_set.hi = hdr_q.rule;
    end
    if (commit_kind_q == COMMIT_DELETE) begin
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

  ila_update_engine_map u_used_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_i      (map_update),
      .set_i         (commit_q.set),
      .clr_i         (commit_q.clr),
      .search_i      (used_search),
      .search_from_i (used_from),
      .search_up_i   (used_up),
      .search_value_i(used_value),
      .first_bank_i  (search_first_bank),
      .last_bank_i   (search_last_bank),
      .search_busy_o (used_busy),
      .search_done_o (used_done),
      .search_found_o(used_found),
      .search_index_o(used_index),
      .bank_any_o    (used_bank_any)
  );

  // free-run walks on the entry map
  ila_update_engine_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (walk_start),
      .up_i          (walk_up),
      .from_i        (walk_from),
      .need_i        (walk_need),
      .region_lo_i   (region_lo_q),
      .region_end_i  (region_end_q),
      .done_o        (walk_done),
      .take_o        (walk_take),
      .far_o         (walk_far),
      .target_o      (walk_target),
      .search_o      (used_search),
      .search_from_o (used_from),
      .search_up_o   (used_up),
      .search_value_o(used_value),
      .search_done_i (used_done),
      .search_found_i(used_found),
      .search_index_i(used_index)
  );

  // free counts, from the entries that each commit change fills and frees. The set range of a
  // short move overlaps its old block, so the fill range is the copy destination instead.
  ila_update_engine_space u_space (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fill_i       (fill_q),
      .free_i       (commit_q.clr),
      .move_i       (commit_kind_q == COMMIT_MOVE),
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
  `ILA_ASSERT(a_commit_settled, commit_valid_o |-> $stable(commit_o) && $stable(fill_q), clk_i,
              rst_ni)

  // the expander sends exactly the counted entries
  `ILA_ASSERT(a_entry_last, entry_take |-> entry_last_i == (copy_left_q == SPAN_W'(1)), clk_i,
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

  // chain invariants
  `ILA_ASSERT(a_chain_rule_found, state_q == UE_BLOCK_NEXT && rule_done |-> rule_found, clk_i,
              rst_ni)
  `ILA_ASSERT(a_down_has_room,
              state_q == UE_DOWN_SETUP && down_take_q != '0 |-> gap_lo_q > region_lo_q, clk_i,
              rst_ni)
  `ILA_ASSERT(a_down_walk_full, state_q == UE_DOWN_WALK && walk_done |-> walk_take == down_take_q,
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_block_moves,
      state_q == UE_BLOCK_SPAN |-> block_shift_q != '0 && block_shift_q < SPAN_W'(NUM_ENTRIES),
      clk_i, rst_ni)
  `ILA_ASSERT(a_block_rule_matches, state_q == UE_COPY_LOAD |-> mirror_rdata.rule == block_rule_q,
              clk_i, rst_ni)
  `ILA_ASSERT(
      a_block_inside_region,
      state_q == UE_BLOCK_SETUP |-> block_new_q >= region_lo_q && block_new_q + block_count_q <= region_end_q,
      clk_i, rst_ni)
  `ILA_ASSERT(a_rule_search_idle, rule_search |-> !rule_busy, clk_i, rst_ni)
  `ILA_ASSERT(a_used_search_idle, used_search |-> !used_busy, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_room, cpl_push |-> !cpl_full, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_count, 32'(cpl_count) <= CPL_DEPTH, clk_i, rst_ni)
  `ILA_ASSERT(a_used_banks, (used_bank_any == '0) == (occupied_o == '0), clk_i, rst_ni)

  `ILA_COVER(c_up_chain, state_q == UE_BLOCK_COMMIT && commit_take && chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_down_chain, state_q == UE_BLOCK_COMMIT && commit_take && !chain_up_q, clk_i, rst_ni)
  `ILA_COVER(c_partial_move, state_q == UE_BLOCK_SPAN && block_shift_q < block_count_q, clk_i,
             rst_ni)

endmodule
