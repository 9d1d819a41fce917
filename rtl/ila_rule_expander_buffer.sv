`include "ila_assert.svh"

module ila_rule_expander_buffer
  import ila_pkg::*;
  import ila_rule_expander_pkg::*;
#(
    parameter int unsigned RangeW = 16,
    parameter int unsigned IndexW = $clog2(2 * RangeW - 2),
    parameter int unsigned Banks  = 2,
    parameter int unsigned BankW  = $clog2(Banks)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 write_i,
    input  logic [      BankW-1:0]               write_bank_i,
    input  logic [FIELD_SEL_W-1:0]               write_field_i,
    input  logic [     IndexW-1:0]               write_index_i,
    input  logic [   2*RangeW-1:0]               write_string_i,
    input  logic [      BankW-1:0]               read_bank_i,
    input  logic [ NUM_RANGES-1:0][  IndexW-1:0] read_index_i,
    output logic [ NUM_RANGES-1:0][2*RangeW-1:0] read_string_o
);

  localparam int unsigned Strings = 2 * RangeW - 2;

  logic [2*RangeW-1:0] strings_q[Banks][NUM_RANGES][Strings];

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      strings_q[write_bank_i][write_field_i][write_index_i] <= write_string_i;
    end
  end

  for (genvar field = 0; field < NUM_RANGES; field++) begin : g_read
    assign read_string_o[field] = strings_q[read_bank_i][field][read_index_i[field]];
  end

  `ILA_ASSERT(a_write_in_range,
              write_i |-> (32'(write_index_i) < Strings) && (32'(write_field_i) < NUM_RANGES),
              clk_i, rst_ni)

endmodule
