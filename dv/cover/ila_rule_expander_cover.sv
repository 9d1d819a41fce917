module ila_rule_expander_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       insert_take_i,
    input logic [2:0] field0_mode_i,
    input logic [2:0] field1_mode_i,
    input logic [2:0] field2_mode_i,
    input logic       count_busy_i,
    input logic       emit_busy_i
);

  logic sample_q;
  logic [2:0][2:0] mode_q;

  // covergroups read registered copies, which holds however the simulator orders their sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
      mode_q   <= '0;
    end else begin
      sample_q <= insert_take_i;
      mode_q   <= {field2_mode_i, field1_mode_i, field0_mode_i};
    end
  end

  // a disabled range field shows as mode 7
  covergroup rule_modes_cg @(posedge clk_i);
    field0: coverpoint mode_q[0] iff (sample_q) {bins mode[] = {[0 : 6]};}
    field1: coverpoint mode_q[1] iff (sample_q) {bins mode[] = {[0 : 6]};}
    field2: coverpoint mode_q[2] iff (sample_q) {bins mode[] = {[0 : 6]};}
  endgroup

  rule_modes_cg rule_modes = new();

  count_during_emission :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_busy_i && emit_busy_i);

endmodule
