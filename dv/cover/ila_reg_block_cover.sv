module ila_reg_block_cover (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        read_take_i,
    input logic [11:0] read_addr_i,
    input logic        read_unmapped_i,
    input logic        write_take_i,
    input logic [11:0] write_addr_i,
    input logic        write_unmapped_i,
    input logic [ 3:0] write_strobe_i,
    input logic        effect_i,
    input logic        refused_i,
    input logic [ 1:0] profile_i,
    input logic [ 2:0] target_i,
    input logic        has_rules_i,
    input logic        busy_i,
    input logic        new_enable_i,
    input logic        bank_order_bad_i,
    input logic        overlap_i,
    input logic        mode_bad_i,
    input logic        word_unplaced_i,
    input logic        error_write_i,
    input logic        error_set_i
);

  logic read_q;
  logic write_q;
  logic effect_q;
  logic [11:0] read_addr_q;
  logic [11:0] write_addr_q;
  logic refused_q;
  logic [1:0] profile_q;
  logic [2:0] target_q;

  // covergroups read registered copies, which holds however the simulator orders their sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      write_q      <= 1'b0;
      effect_q     <= 1'b0;
      read_addr_q  <= '0;
      write_addr_q <= '0;
      refused_q    <= 1'b0;
      profile_q    <= '0;
      target_q     <= '0;
    end else begin
      read_q       <= read_take_i && !read_unmapped_i;
      write_q      <= write_take_i && !write_unmapped_i;
      effect_q     <= effect_i;
      read_addr_q  <= {read_addr_i[11:2], 2'b00};
      write_addr_q <= {write_addr_i[11:2], 2'b00};
      refused_q    <= refused_i;
      profile_q    <= profile_i;
      target_q     <= target_i;
    end
  end

  // every mapped offset, profile registers once per profile
  covergroup read_cg @(posedge clk_i);
    address: coverpoint read_addr_q iff (read_q) {
      bins id = {12'h000};
      bins config_reg = {12'h004};
      bins status = {12'h008};
      bins error = {12'h00C};
      bins worst0 = {12'h010};
      bins worst1 = {12'h014};
      bins lookups = {12'h020};
      bins hits = {12'h024};
      bins cmd_ok = {12'h028};
      bins cmd_refused = {12'h02C};
      bins moves = {12'h030};
      bins profile_ctrl[] = {12'h100, 12'h120, 12'h140, 12'h160};
      bins profile_budget[] = {12'h104, 12'h124, 12'h144, 12'h164};
      bins profile_range[] = {12'h108, 12'h128, 12'h148, 12'h168};
      bins profile_key_sel0[] = {12'h110, 12'h130, 12'h150, 12'h170};
      bins profile_key_sel1[] = {12'h114, 12'h134, 12'h154, 12'h174};
      bins profile_key_sel2[] = {12'h118, 12'h138, 12'h158, 12'h178};
      bins profile_key_sel3[] = {12'h11C, 12'h13C, 12'h15C, 12'h17C};
    }
  endgroup

  // read-only registers are the refused writes
  covergroup write_cg @(posedge clk_i);
    address: coverpoint write_addr_q iff (write_q) {
      bins id = {12'h000};
      bins config_reg = {12'h004};
      bins status = {12'h008};
      bins error = {12'h00C};
      bins worst0 = {12'h010};
      bins worst1 = {12'h014};
      bins lookups = {12'h020};
      bins hits = {12'h024};
      bins cmd_ok = {12'h028};
      bins cmd_refused = {12'h02C};
      bins moves = {12'h030};
      bins profile_ctrl[] = {12'h100, 12'h120, 12'h140, 12'h160};
      bins profile_budget[] = {12'h104, 12'h124, 12'h144, 12'h164};
      bins profile_range[] = {12'h108, 12'h128, 12'h148, 12'h168};
      bins profile_key_sel0[] = {12'h110, 12'h130, 12'h150, 12'h170};
      bins profile_key_sel1[] = {12'h114, 12'h134, 12'h154, 12'h174};
      bins profile_key_sel2[] = {12'h118, 12'h138, 12'h158, 12'h178};
      bins profile_key_sel3[] = {12'h11C, 12'h13C, 12'h15C, 12'h17C};
    }
  endgroup

  // outcome of every profile register, in the cycle it takes effect
  covergroup profile_write_cg @(posedge clk_i);
    target: coverpoint target_q iff (effect_q) {
      bins ctrl = {0};
      bins budget = {1};
      bins range = {2};
      bins key_sel0 = {3};
      bins key_sel1 = {4};
      bins key_sel2 = {5};
      bins key_sel3 = {6};
    }
    profile: coverpoint profile_q iff (effect_q) {bins profile[] = {[0 : 3]};}
    outcome: coverpoint refused_q iff (effect_q) {bins applied = {0}; bins refused = {1};}
    target_outcome: cross target, outcome;
    profile_outcome: cross profile, outcome;
  endgroup

  read_cg read_registers = new();
  write_cg write_registers = new();
  profile_write_cg profile_writes = new();

  // each cause of a profile refusal
  refused_rules_present :
  cover property (@(posedge clk_i) disable iff (!rst_ni) effect_i && has_rules_i);
  refused_command_in_progress :
  cover property (@(posedge clk_i) disable iff (!rst_ni) effect_i && busy_i && !has_rules_i);
  refused_bank_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      effect_i && new_enable_i && bank_order_bad_i);
  refused_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      effect_i && new_enable_i && overlap_i && !bank_order_bad_i);
  refused_reserved_mode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) effect_i && new_enable_i && mode_bad_i);
  refused_unplaced_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      effect_i && new_enable_i && word_unplaced_i && !mode_bad_i);

  // address errors and the error register
  read_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_take_i && read_unmapped_i);
  write_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_take_i && write_unmapped_i);
  write_no_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_take_i && write_strobe_i == 4'b0000);
  error_clear_meets_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) error_write_i && error_set_i);

endmodule
