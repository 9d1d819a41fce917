`include "ila_assert.svh"

module ila_range_encoder
  import ila_pkg::*;
#(
    parameter int unsigned RangeW = 16
) (
    input  logic  [  RangeW-1:0] value_i,
    input  mode_e                mode_i,
    output logic  [4*RangeW-1:0] code_o
);

  localparam int unsigned CodeW = 4 * RangeW;
  localparam int unsigned Pairs = RangeW / 2;
  localparam int unsigned Nibbles = RangeW / 4;
  localparam int unsigned Fence2W = 3;
  localparam int unsigned Fence4W = 15;

  if (RangeW % 4 != 0 || RangeW < 4) begin : g_bad_width
    $error("ila_range_encoder: RangeW must be a positive multiple of 4");
  end

  chunk_e chunk;
  logic reflect;
  logic [RangeW-1:0] flip1;
  logic [RangeW-1:0] flip2;
  logic [RangeW-1:0] flip4;
  logic [RangeW-1:0] flip;
  logic [RangeW-1:0] chunks;
  logic [Pairs*Fence2W-1:0] fence2;
  logic [Nibbles*Fence4W-1:0] fence4;

  assign chunk   = mode_chunk(mode_i);
  assign reflect = mode_reflected(mode_i);

  // reflection masks, every chunk below the top one follows the low bit of the chunk above
  assign flip1   = {1'b0, value_i[RangeW-1:1]};

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_flip2
    if (pair == Pairs - 1) begin : g_top
      assign flip2[2*pair+:2] = '0;
    end else begin : g_lower
      assign flip2[2*pair+:2] = {2{value_i[2*pair+2]}};
    end
  end

  for (genvar nibble = 0; nibble < Nibbles; nibble++) begin : g_flip4
    if (nibble == Nibbles - 1) begin : g_top
      assign flip4[4*nibble+:4] = '0;
    end else begin : g_lower
      assign flip4[4*nibble+:4] = {4{value_i[4*nibble+4]}};
    end
  end

  always_comb begin
    flip = '0;
    if (reflect) begin
      unique case (chunk)
        CHUNK_2: flip = flip2;
        CHUNK_4: flip = flip4;
        default: flip = flip1;
      endcase
    end
  end

  assign chunks = value_i ^ flip;

  // fence codes, a one-bit chunk is its own fence
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_fence2
    assign fence2[Fence2W*pair+:Fence2W] = {
      chunks[2*pair+1] & chunks[2*pair], chunks[2*pair+1], chunks[2*pair+1] | chunks[2*pair]
    };
  end

  for (genvar nibble = 0; nibble < Nibbles; nibble++) begin : g_fence4
    for (genvar level = 0; level < Fence4W; level++) begin : g_level
      assign fence4[Fence4W*nibble+level] = chunks[4*nibble+:4] > 4'(level);
    end
  end

  // code in the low bits
  always_comb begin
    code_o = '0;
    if (mode_i != MODE_RSVD) begin
      unique case (chunk)
        CHUNK_2: code_o = CodeW'(fence2);
        CHUNK_4: code_o = CodeW'(fence4);
        default: code_o = CodeW'(chunks);
      endcase
    end
  end

  // checks
  localparam int unsigned Code2W = Pairs * Fence2W;
  localparam int unsigned Code4W = Nibbles * Fence4W;

  logic chunk1_mode;
  logic chunk2_mode;
  logic chunk4_mode;
  logic gray_mode;
  logic mirror_mode;

  assign chunk1_mode = mode_i inside {MODE_PREFIX, MODE_SRGE, MODE_CGFE1};
  assign chunk2_mode = mode_i inside {MODE_DIRPE2, MODE_CGFE2};
  assign chunk4_mode = mode_i inside {MODE_DIRPE4, MODE_CGFE4};
  assign gray_mode   = mode_i inside {MODE_SRGE, MODE_CGFE1};
  assign mirror_mode = mode_i inside {MODE_CGFE2, MODE_CGFE4};

  `ILA_ASSERT_COMB(a_reserved_zero, (mode_i != MODE_RSVD) || (code_o == '0))
  `ILA_ASSERT_COMB(a_chunk1_width, !chunk1_mode || ((code_o >> RangeW) == '0))
  `ILA_ASSERT_COMB(a_chunk2_width, !chunk2_mode || ((code_o >> Code2W) == '0))
  `ILA_ASSERT_COMB(a_chunk4_width, !chunk4_mode || ((code_o >> Code4W) == '0))
  `ILA_ASSERT_COMB(a_prefix_binary, (mode_i != MODE_PREFIX) || (code_o[RangeW-1:0] == value_i))

  // a gray code reads back as the parity of its bits from the top down
  for (genvar bit_index = 0; bit_index < RangeW; bit_index++) begin : g_gray_checks
    localparam int unsigned Top = RangeW - 1;

    `ILA_ASSERT_COMB(a_gray_bit, !gray_mode || (value_i[bit_index] == ^code_o[Top:bit_index]))
  end

  // each field is a fence of as many ones as its chunk, mirrored below an odd chunk in CGFE
  for (genvar pair = 0; pair < Pairs; pair++) begin : g_fence2_checks
    localparam bit HasAbove = (pair < Pairs - 1);
    localparam int unsigned Above = HasAbove ? 2 * pair + 2 : 2 * pair;

    logic [Fence2W-1:0] field;
    logic [1:0] digit;
    logic [1:0] written;

    assign field   = code_o[Fence2W*pair+:Fence2W];
    assign digit   = value_i[2*pair+:2];
    assign written = digit ^ {2{mirror_mode && HasAbove && value_i[Above]}};

    `ILA_ASSERT_COMB(a_fence2_shape, !chunk2_mode || (((field >> 1) & ~field) == '0))
    `ILA_ASSERT_COMB(a_fence2_count, !chunk2_mode || ($countones(field) == int'(written)))
  end

  for (genvar nibble = 0; nibble < Nibbles; nibble++) begin : g_fence4_checks
    localparam bit HasAbove = (nibble < Nibbles - 1);
    localparam int unsigned Above = HasAbove ? 4 * nibble + 4 : 4 * nibble;

    logic [Fence4W-1:0] field;
    logic [3:0] digit;
    logic [3:0] written;

    assign field   = code_o[Fence4W*nibble+:Fence4W];
    assign digit   = value_i[4*nibble+:4];
    assign written = digit ^ {4{mirror_mode && HasAbove && value_i[Above]}};

    `ILA_ASSERT_COMB(a_fence4_shape, !chunk4_mode || (((field >> 1) & ~field) == '0))
    `ILA_ASSERT_COMB(a_fence4_count, !chunk4_mode || ($countones(field) == int'(written)))
  end

endmodule
