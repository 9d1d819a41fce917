module ila_top_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic rst_n_i,
    input logic lookup_fire_i,
    input logic cmd_fire_i,
    input logic write_fire_i,
    input logic read_fire_i,
    input logic lookups_outstanding_i,
    input logic command_in_progress_i,
    input logic entry_write_waiting_i,
    input logic register_write_waiting_i,
    input logic result_stalled_i,
    input logic delete_commit_i
);

  logic rst_n_q;
  logic first_cycle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rst_n_q <= 1'b0;
    else rst_n_q <= rst_n_i;
  end

  assign first_cycle = rst_n_i && !rst_n_q;

  // reset asserted with work in flight, judged on the cycle before
  reset_with_lookups :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(lookups_outstanding_i));
  reset_with_command :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(command_in_progress_i));
  reset_with_entry_write :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(entry_write_waiting_i));
  reset_with_register_write :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(register_write_waiting_i));
  reset_with_result_stall :
  cover property (@(posedge clk_i) $fell(rst_ni) && $past(result_stalled_i));

  // transfers in the first cycle out of reset
  lookup_first_cycle :
  cover property (@(posedge clk_i) first_cycle && lookup_fire_i);
  command_first_cycle :
  cover property (@(posedge clk_i) first_cycle && cmd_fire_i);
  register_write_first_cycle :
  cover property (@(posedge clk_i) first_cycle && write_fire_i);
  register_read_first_cycle :
  cover property (@(posedge clk_i) first_cycle && read_fire_i);

  delete_under_lookups :
  cover property (@(posedge clk_i) disable iff (!rst_n_i) delete_commit_i && lookups_outstanding_i);

endmodule
