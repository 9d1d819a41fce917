`include "ila_assert.svh"

module ila_update_engine
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      hdr_valid_i,
    output logic      hdr_ready_o,
    output logic      hdr_accept_o,
    input  rule_hdr_t hdr_i,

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

    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    output logic [NUM_BANKS-1:0] bank_has_rule_o,
    output logic [    ENTRY_W:0] occupied_o
);

  // plan stage
  logic plan_valid;
  insert_plan_t plan;
  logic order_push;
  order_t order;
  logic plan_search;
  logic [ENTRY_W-1:0] plan_search_from;
  logic plan_search_up;
  logic [BANK_SEL_W-1:0] plan_search_first_bank;
  logic [BANK_SEL_W-1:0] plan_search_last_bank;
  logic plan_map_clear;
  logic plan_rule_req;
  logic [RULE_W-1:0] plan_rule_addr;
  logic plan_link_read;
  logic [RULE_W-1:0] plan_link_rule;
  logic plan_link_delete;
  logic [RULE_W-1:0] plan_rule;
  logic [BANK_SEL_W-1:0] region_first_bank;
  logic [BANK_SEL_W-1:0] region_last_bank;
  logic plan_space_update;
  entry_range_t plan_space_free;

  // write stage
  logic book_done;
  logic write_owns;
  logic stage_commit_valid;
  commit_t stage_commit;
  logic insert_commit;
  logic [COUNT_W-1:0] insert_moves;
  logic stage_rule_req;
  logic stage_rule_we;
  logic [RULE_W-1:0] stage_rule_addr;
  rule_loc_t stage_rule_wdata;
  logic stage_link_read;
  logic [RULE_W-1:0] stage_link_rule;
  logic stage_link_insert;
  logic [RULE_W-1:0] stage_rule;
  link_t stage_rule_next;
  link_t stage_rule_prev;
  logic stage_map_set;
  logic stage_space_update;
  entry_range_t stage_space_fill;
  entry_range_t stage_space_free;

  // order queue
  logic order_room;
  logic head_insert;
  logic order_commit_valid;
  commit_t order_commit;
  logic cpl_room;

  // shared structures
  logic rule_req;
  logic rule_we;
  logic [RULE_W-1:0] rule_addr;
  rule_loc_t rule_wdata;
  rule_loc_t rule_rdata;
  link_t next_link;
  link_t prev_link;
  logic links_busy;
  entry_range_t map_set;
  entry_range_t map_clr;
  logic search_busy;
  logic search_done;
  logic search_found;
  logic [ENTRY_W-1:0] search_index;
  logic [COUNT_W-1:0] region_need;
  logic region_full;
  logic region_free_valid;

  ila_update_engine_plan_stage u_plan_stage (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .hdr_valid_i        (hdr_valid_i),
      .hdr_ready_o        (hdr_ready_o),
      .hdr_accept_o       (hdr_accept_o),
      .hdr_i              (hdr_i),
      .order_room_i       (order_room),
      .order_push_o       (order_push),
      .order_o            (order),
      .book_done_i        (book_done),
      .plan_valid_o       (plan_valid),
      .plan_o             (plan),
      .search_o           (plan_search),
      .search_from_o      (plan_search_from),
      .search_up_o        (plan_search_up),
      .search_first_bank_o(plan_search_first_bank),
      .search_last_bank_o (plan_search_last_bank),
      .search_busy_i      (search_busy),
      .search_done_i      (search_done),
      .search_found_i     (search_found),
      .search_index_i     (search_index),
      .map_clear_o        (plan_map_clear),
      .rule_req_o         (plan_rule_req),
      .rule_addr_o        (plan_rule_addr),
      .rule_rdata_i       (rule_rdata),
      .link_read_o        (plan_link_read),
      .link_rule_o        (plan_link_rule),
      .next_link_i        (next_link),
      .prev_link_i        (prev_link),
      .link_delete_o      (plan_link_delete),
      .links_busy_i       (links_busy),
      .rule_o             (plan_rule),
      .region_first_bank_o(region_first_bank),
      .region_last_bank_o (region_last_bank),
      .need_o             (region_need),
      .region_full_i      (region_full),
      .region_free_valid_i(region_free_valid),
      .space_update_o     (plan_space_update),
      .space_free_o       (plan_space_free)
  );

  ila_update_engine_write_stage u_write_stage (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .plan_valid_i   (plan_valid),
      .plan_i         (plan),
      .head_insert_i  (head_insert),
      .book_done_o    (book_done),
      .owns_table_o   (write_owns),
      .entry_valid_i  (entry_valid_i),
      .entry_ready_o  (entry_ready_o),
      .entry_i        (entry_i),
      .entry_last_i   (entry_last_i),
      .load_valid_o   (load_valid_o),
      .load_ready_i   (load_ready_i),
      .load_o         (load_o),
      .slot_valid_o   (slot_valid_o),
      .slot_ready_i   (slot_ready_i),
      .commit_valid_o (stage_commit_valid),
      .commit_ready_i (commit_ready_i),
      .commit_o       (stage_commit),
      .cpl_room_i     (cpl_room),
      .insert_commit_o(insert_commit),
      .moves_o        (insert_moves),
      .rule_req_o     (stage_rule_req),
      .rule_we_o      (stage_rule_we),
      .rule_addr_o    (stage_rule_addr),
      .rule_wdata_o   (stage_rule_wdata),
      .rule_rdata_i   (rule_rdata),
      .link_read_o    (stage_link_read),
      .link_rule_o    (stage_link_rule),
      .next_link_i    (next_link),
      .prev_link_i    (prev_link),
      .link_insert_o  (stage_link_insert),
      .rule_o         (stage_rule),
      .rule_next_o    (stage_rule_next),
      .rule_prev_o    (stage_rule_prev),
      .map_set_o      (stage_map_set),
      .space_update_o (stage_space_update),
      .space_fill_o   (stage_space_fill),
      .space_free_o   (stage_space_free)
  );

  ila_update_engine_order u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (order_push),
      .order_i        (order),
      .room_o         (order_room),
      .head_insert_o  (head_insert),
      .insert_commit_i(insert_commit),
      .moves_i        (insert_moves),
      .commit_valid_o (order_commit_valid),
      .commit_ready_i (commit_ready_i),
      .commit_o       (order_commit),
      .cpl_room_o     (cpl_room),
      .cpl_valid_o    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_o          (cpl_o),
      .occupied_o     (occupied_o)
  );

  // the write stage holds the commit stream while an insert is at the head of the queue
  assign commit_valid_o = stage_commit_valid || order_commit_valid;
  assign commit_o = head_insert ? stage_commit : order_commit;

  // table ports, the write stage owns them from an insert's start to its bookkeeping
  assign rule_req = write_owns ? stage_rule_req : plan_rule_req;
  assign rule_we = write_owns && stage_rule_we;
  assign rule_addr = write_owns ? stage_rule_addr : plan_rule_addr;
  assign rule_wdata = stage_rule_wdata;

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

  // rule neighbour links
  ila_update_engine_links u_links (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (write_owns ? stage_link_read : plan_link_read),
      .read_rule_i(write_owns ? stage_link_rule : plan_link_rule),
      .next_o     (next_link),
      .prev_o     (prev_link),
      .insert_i   (stage_link_insert),
      .delete_i   (plan_link_delete),
      .rule_i     (write_owns ? stage_rule : plan_rule),
      .rule_next_i(stage_rule_next),
      .rule_prev_i(stage_rule_prev),
      .busy_o     (links_busy)
  );

  // rule present map, set at an insert's bookkeeping and cleared as a delete is planned
  always_comb begin
    map_set = '0;
    map_clr = '0;
    map_set.valid = stage_map_set;
    map_set.lo = stage_rule;
    map_set.hi = stage_rule;
    map_clr.valid = plan_map_clear;
    map_clr.lo = plan_rule;
    map_clr.hi = plan_rule;
  end

  ila_update_engine_map u_rule_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_i      (stage_map_set || plan_map_clear),
      .set_i         (map_set),
      .clr_i         (map_clr),
      .search_i      (plan_search),
      .search_from_i (plan_search_from),
      .search_up_i   (plan_search_up),
      .search_value_i(1'b1),
      .first_bank_i  (plan_search_first_bank),
      .last_bank_i   (plan_search_last_bank),
      .search_busy_o (search_busy),
      .search_done_o (search_done),
      .search_found_o(search_found),
      .search_index_o(search_index),
      .bank_any_o    (bank_has_rule_o)
  );

  // free entry counts
  ila_update_engine_space u_space (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .update_i           (stage_space_update || plan_space_update),
      .fill_i             (stage_space_update ? stage_space_fill : '0),
      .free_i             (stage_space_update ? stage_space_free : plan_space_free),
      .first_bank_i       (region_first_bank),
      .last_bank_i        (region_last_bank),
      .need_i             (region_need),
      .region_full_o      (region_full),
      .region_free_valid_o(region_free_valid)
  );

`ifndef SYNTHESIS
  function automatic logic inside_region(input logic [ENTRY_W-1:0] lo, input logic [ENTRY_W-1:0] hi,
                                         input region_t region);
    return SPAN_W'(lo) >= SPAN_W'(region.first_bank) * SPAN_W'(BANK_ENTRIES)
        && SPAN_W'(hi) < (SPAN_W'(region.last_bank) + 1'b1) * SPAN_W'(BANK_ENTRIES) && lo <= hi;
  endfunction
`endif

  // checks
  `ILA_ASSERT_KNOWN(a_load_ready_known, load_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_slot_ready_known, slot_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_ready_known, commit_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_cpl_ready_known, cpl_ready_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_load_known, !load_valid_o || !$isunknown(load_o), clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_commit_known, !commit_valid_o || !$isunknown(commit_o), clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_load_stable, load_valid_o, load_ready_i, load_o, clk_i, rst_ni)
  `ILA_ASSERT(a_slot_held, slot_valid_o && !slot_ready_i |=> slot_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_no_load_in_slot, !(load_valid_o && slot_valid_o), clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_commit_stable, commit_valid_o, commit_ready_i, commit_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cpl_stable, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)

  // command order in the stream
  `ILA_ASSERT(a_load_at_head, load_valid_o || slot_valid_o |-> head_insert, clk_i, rst_ni)
  `ILA_ASSERT(a_stage_commit_at_head, stage_commit_valid |-> head_insert, clk_i, rst_ni)
  `ILA_ASSERT(a_one_committer, !(stage_commit_valid && order_commit_valid), clk_i, rst_ni)
  `ILA_ASSERT(a_commit_region,
              commit_valid_o |-> commit_o.region.first_bank <= commit_o.region.last_bank, clk_i,
              rst_ni)
  `ILA_ASSERT(a_commit_set_in_region, commit_valid_o && commit_o.set.valid |-> inside_region(
                                      commit_o.set.lo, commit_o.set.hi, commit_o.region), clk_i,
              rst_ni)
  `ILA_ASSERT(a_commit_clear_in_region, commit_valid_o && commit_o.clr.valid |-> inside_region(
                                        commit_o.clr.lo, commit_o.clr.hi, commit_o.region), clk_i,
              rst_ni)
  `ILA_ASSERT(a_entry_at_head, entry_ready_o |-> head_insert, clk_i, rst_ni)

  // table ownership
  `ILA_ASSERT(a_rule_table_owned, write_owns |-> !plan_rule_req, clk_i, rst_ni)
  `ILA_ASSERT(a_links_owned, write_owns |-> !plan_link_read && !plan_link_delete, clk_i, rst_ni)
  `ILA_ASSERT(a_plan_rule_read_only, !write_owns |-> !stage_rule_req && !stage_link_read, clk_i,
              rst_ni)
  `ILA_ASSERT(a_map_one_update, !(stage_map_set && plan_map_clear), clk_i, rst_ni)
  `ILA_ASSERT(a_map_idle_update, stage_map_set |-> !search_busy, clk_i, rst_ni)
  `ILA_ASSERT(a_space_one_update, !(stage_space_update && plan_space_update), clk_i, rst_ni)
  `ILA_ASSERT(a_owner_open, write_owns |-> plan_valid, clk_i, rst_ni)

  `ILA_COVER(c_plan_during_writes, plan_search && head_insert, clk_i, rst_ni)

endmodule
