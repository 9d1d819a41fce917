module ila_profile_write_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       header_fire_i,
    input logic [1:0] header_profile_i,
    input logic       write_effect_i,
    input logic [1:0] write_profile_i
);

  profile_write_meets_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_effect_i && header_fire_i && header_profile_i == write_profile_i);
  profile_write_after_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      header_fire_i ##1 write_effect_i && write_profile_i == $past(
      header_profile_i
  ));

endmodule
