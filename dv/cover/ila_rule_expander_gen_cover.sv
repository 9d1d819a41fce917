module ila_rule_expander_gen_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       plan_i,
    input logic [1:0] kind_i,
    input logic [1:0] chunk_i,
    input logic       last_i,
    input logic       same_chunk_i,
    input logic       start_zero_i,
    input logic       end_full_i,
    input logic       odd_i,
    input logic       start_fits_end_i,
    input logic       ends_meet_i,
    input logic       partial_empty_i,
    input logic       partial_none_i,
    input logic       partial_fits_i
);

  // node kinds and chunk codes as the expander package numbers them
  localparam logic [1:0] KindB = 2'd1;
  localparam logic [1:0] KindD = 2'd2;

  // rows of the case tables of the specification
  typedef enum logic [4:0] {
    D_SINGLE,
    D_SAME,
    D_SPLIT,
    G_SINGLE,
    G_LOCAL,
    G_MIDDLE,
    G_BOTTOM,
    G_TOP,
    G_ODD_START,
    G_ODD_END,
    G_EVEN_MEET,
    G_EVEN_APART,
    B_EMPTY,
    B_NONE,
    B_SINGLE,
    B_SAME,
    B_FITS,
    B_OTHER
  } case_e;

  case_e case_row;
  logic sample_q;
  logic [1:0] chunk_q;
  case_e case_q;

  always_comb begin
    if (kind_i == KindD) begin
      if (last_i) case_row = D_SINGLE;
      else if (same_chunk_i) case_row = D_SAME;
      else case_row = D_SPLIT;
    end else if (kind_i == KindB) begin
      if (partial_empty_i) case_row = B_EMPTY;
      else if (partial_none_i) case_row = B_NONE;
      else if (last_i) case_row = B_SINGLE;
      else if (same_chunk_i) case_row = B_SAME;
      else if (partial_fits_i) case_row = B_FITS;
      else case_row = B_OTHER;
    end else begin
      if (last_i) case_row = G_SINGLE;
      else if (same_chunk_i) case_row = G_LOCAL;
      else if (start_zero_i && end_full_i) case_row = G_MIDDLE;
      else if (start_zero_i) case_row = G_BOTTOM;
      else if (end_full_i) case_row = G_TOP;
      else if (odd_i && start_fits_end_i) case_row = G_ODD_START;
      else if (odd_i) case_row = G_ODD_END;
      else if (ends_meet_i) case_row = G_EVEN_MEET;
      else case_row = G_EVEN_APART;
    end
  end

  // covergroups read registered copies, which holds however the simulator orders their sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= 1'b0;
      chunk_q  <= '0;
      case_q   <= D_SINGLE;
    end else begin
      sample_q <= plan_i;
      chunk_q  <= chunk_i;
      case_q   <= case_row;
    end
  end

  // a regular range at chunk 1 always has an odd difference of its top chunks
  covergroup expansion_cases_cg @(posedge clk_i);
    chunk1: coverpoint case_q iff (sample_q && chunk_q == 2'd0) {
      bins row[] = {D_SINGLE, D_SAME, D_SPLIT, G_SINGLE, G_LOCAL, G_MIDDLE, G_BOTTOM, G_TOP,
                    G_ODD_START, G_ODD_END, B_EMPTY, B_NONE, B_SINGLE, B_SAME, B_FITS, B_OTHER};
    }
    chunk2: coverpoint case_q iff (sample_q && chunk_q == 2'd1) {
      bins row[] = {[D_SINGLE : B_OTHER]};
    }
    chunk4: coverpoint case_q iff (sample_q && chunk_q == 2'd2) {
      bins row[] = {[D_SINGLE : B_OTHER]};
    }
  endgroup

  expansion_cases_cg expansion_cases = new();

endmodule
