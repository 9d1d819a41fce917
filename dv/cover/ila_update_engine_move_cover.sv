module ila_update_engine_move_cover #(
    parameter int unsigned SpanW  = 14,
    parameter int unsigned BanksW = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              start_i,
    input logic              up_i,
    input logic              down_i,
    input logic              done_i,
    input logic              commit_fire_i,
    input logic              block_placed_i,
    input logic              chain_up_i,
    input logic [ SpanW-1:0] block_new_i,
    input logic [ SpanW-1:0] block_count_i,
    input logic [ SpanW-1:0] region_lo_i,
    input logic [ SpanW-1:0] region_end_i,
    input logic [ SpanW-1:0] block_shift_i,
    input logic [BanksW-1:0] banks_i,
    input logic              slot_fire_i,
    input logic [BanksW-1:0] slot_size_i,
    input logic              copy_wrap_i
);

  localparam int unsigned LongChain = 8;

  logic running_q;
  logic [7:0] blocks_q;
  logic chain_done_q;
  logic [7:0] chain_blocks_q;

  // blocks moved by the current insert, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      blocks_q  <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      blocks_q  <= '0;
    end else begin
      if (done_i) running_q <= 1'b0;
      if (running_q && commit_fire_i && blocks_q != '1) blocks_q <= blocks_q + 1'b1;
    end
  end

  // covergroups read registered copies, which holds however the simulator orders their sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_done_q   <= 1'b0;
      chain_blocks_q <= '0;
    end else begin
      chain_done_q   <= running_q && done_i;
      chain_blocks_q <= blocks_q;
    end
  end

  covergroup chain_cg @(posedge clk_i);
    blocks: coverpoint chain_blocks_q iff (chain_done_q) {
      bins one = {1};
      bins few = {[2 : 3]};
      bins several = {[4 : LongChain - 1]};
      bins long_chain = {[LongChain : 255]};
    }
  endgroup

  chain_cg chain = new();

  upward_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && up_i && !down_i);
  downward_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && down_i && !up_i);
  split_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && up_i && down_i);
  chain_to_region_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_placed_i && chain_up_i && block_new_i + block_count_i == region_end_i);
  chain_to_region_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_placed_i && !chain_up_i && block_new_i == region_lo_i);

  // slots of moved copies
  full_move_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_fire_i && banks_i > 1 && slot_size_i == banks_i);
  wide_block_moved_less :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_placed_i && banks_i > 1 && block_count_i > SpanW'(banks_i)
      && block_shift_i < block_count_i);
  wide_block_moved_more :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      block_placed_i && banks_i > 1 && block_count_i > SpanW'(banks_i)
      && block_shift_i > block_count_i);
  copies_wrap_banks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) copy_wrap_i);

endmodule
