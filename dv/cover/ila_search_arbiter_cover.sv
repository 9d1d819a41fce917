module ila_search_arbiter_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic lookup_valid_i,
    input logic lookup_ready_i,
    input logic write_valid_i,
    input logic write_ready_i,
    input logic write_full_i,
    input logic write_single_i,
    input logic commit_valid_i,
    input logic below_limit_i,
    input logic slot_lookup_valid_i,
    input logic slot_write_valid_i,
    input logic slot_commit_valid_i
);

  commit_in_lookup_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_lookup_valid_i && slot_commit_valid_i);
  commit_in_write_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) slot_write_valid_i && slot_commit_valid_i);
  write_under_full_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && write_ready_i && lookup_valid_i);
  full_slot_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && write_ready_i && write_full_i);
  single_bank_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && write_ready_i && write_single_i);
  write_held_by_spacing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i && !write_ready_i);
  lookup_held_at_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i && !below_limit_i);
  write_then_lookups :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_i && write_ready_i && lookup_valid_i ##1 lookup_valid_i && lookup_ready_i);

endmodule
