`include "ila_assert.svh"

module ila_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o
);

  if (Depth == 0) begin : g_wire
    assign valid_o = valid_i;
    assign data_o  = data_i;
  end else begin : g_stages
    logic [Depth-1:0] valid_q;
    logic [Depth-1:0][Width-1:0] data_q;

    // valid chain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q[0] <= valid_i;
        for (int unsigned stage = 1; stage < Depth; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
        end
      end
    end

    // data stages, loaded with their valid only
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        data_q[0] <= data_i;
      end
      for (int unsigned stage = 1; stage < Depth; stage++) begin
        if (valid_q[stage-1]) begin
          data_q[stage] <= data_q[stage-1];
        end
      end
    end

    assign valid_o = valid_q[Depth-1];
    assign data_o  = data_q[Depth-1];
  end

  // checks
  `ILA_ASSERT_KNOWN(a_valid_known, valid_o, clk_i, rst_ni)

endmodule
