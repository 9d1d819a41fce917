`include "ila_assert.svh"

module ila_tcam_bank
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::KEY_W;
(
    input  logic                    clk_i,
    input  logic                    search_valid_i,
    input  logic [       KEY_W-1:0] search_key_i,
    input  logic                    write_valid_i,
    input  logic [ BANK_ADDR_W-1:0] write_addr_i,
    input  logic [       KEY_W-1:0] write_value_i,
    input  logic [       KEY_W-1:0] write_care_i,
    output logic [BANK_ENTRIES-1:0] hit_o
);

  ila_tcam_macro u_macro (
      .clk_i         (clk_i),
      .search_valid_i(search_valid_i),
      .search_key_i  (search_key_i),
      .write_valid_i (write_valid_i),
      .write_addr_i  (write_addr_i),
      .write_data_i  (write_value_i),
      .write_mask_i  (write_care_i),
      .hit_o         (hit_o)
  );

  // the bank has no reset, so these checks run from the first edge
  `ILA_ASSERT_KNOWN(a_search_valid_known, search_valid_i, clk_i, 1'b1)
  `ILA_ASSERT_KNOWN(a_write_valid_known, write_valid_i, clk_i, 1'b1)

endmodule
