`include "ila_assert.svh"

module ila_update_engine_mirror
  import ila_pkg::*;
  import ila_update_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               read_i,
    input logic [ENTRY_W-1:0] read_position_i,

    input  logic    [MIRROR_PART_W-1:0] data_part_i,
    output mirror_t                     data_o,

    input logic                  write_i,
    input logic    [ENTRY_W-1:0] write_position_i,
    input mirror_t               write_data_i
);

  logic [MIRROR_PART_W-1:0] read_part;
  logic [MIRROR_PART_W-1:0] write_part;
  logic [MIRROR_ADDR_W-1:0] read_word;
  logic [MIRROR_ADDR_W-1:0] write_word;
  mirror_t part_data[MIRROR_PARTS];

  assign read_part  = read_position_i[MIRROR_PART_W-1:0];
  assign write_part = write_position_i[MIRROR_PART_W-1:0];
  assign read_word  = read_position_i[ENTRY_W-1:MIRROR_PART_W];
  assign write_word = write_position_i[ENTRY_W-1:MIRROR_PART_W];

  // every part holds its last read word until it is read again, writes leave it alone
  for (genvar part = 0; part < MIRROR_PARTS; part++) begin : g_part
    logic read_here;
    logic write_here;

    assign read_here  = read_i && (read_part == MIRROR_PART_W'(part));
    assign write_here = write_i && (write_part == MIRROR_PART_W'(part));

    ila_sram_sp #(
        .Width($bits(mirror_t)),
        .Depth(MIRROR_DEPTH)
    ) u_part (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (read_here || write_here),
        .we_i   (write_here),
        .addr_i (write_here ? write_word : read_word),
        .wdata_i(write_data_i),
        .rdata_o(part_data[part])
    );
  end

  assign data_o = part_data[data_part_i];

  // checks
  `ILA_ASSERT_KNOWN(a_read_known, read_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)
  `ILA_ASSERT(a_one_access_per_part, !(read_i && write_i && read_part == write_part), clk_i, rst_ni)

endmodule
