module ila_result_queue_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       result_tvalid_i,
    input logic       result_tready_i,
    input logic [4:0] queue_count_i
);

  result_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) result_tvalid_i && !result_tready_i);
  stall_with_full_pipeline :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result_tvalid_i && !result_tready_i && queue_count_i >= 5'd12);
  backlog_drains :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_i >= 5'd12 && result_tready_i ##1 result_tvalid_i && result_tready_i
      ##1 result_tvalid_i && result_tready_i);

endmodule
