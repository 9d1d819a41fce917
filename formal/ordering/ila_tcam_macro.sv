module ila_tcam_macro (
    input  logic                             clk_i,
    input  logic                             search_valid_i,
    input  logic [       ila_pkg::KEY_W-1:0] search_key_i,
    input  logic                             write_valid_i,
    input  logic [ ila_pkg::BANK_ADDR_W-1:0] write_addr_i,
    input  logic [       ila_pkg::KEY_W-1:0] write_data_i,
    input  logic [       ila_pkg::KEY_W-1:0] write_mask_i,
    output logic [ila_pkg::BANK_ENTRIES-1:0] hit_o
);

  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::KEY_W;

  // packed arrays with no initial value, so the proof starts from any contents
  logic [BANK_ENTRIES-1:0][KEY_W-1:0] value_q;
  logic [BANK_ENTRIES-1:0][KEY_W-1:0] care_q;
  logic [BANK_ENTRIES-1:0] match;
  logic [BANK_ENTRIES-1:0] match_q;
  logic [BANK_ENTRIES-1:0] hit_q;
  logic [1:0] searched_q;
  logic [BANK_ENTRIES-1:0] idle_hits;

  // array write
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
      if (write_valid_i && (int'(write_addr_i) == entry)) begin
        value_q[entry] <= write_data_i;
        care_q[entry]  <= write_mask_i;
      end
    end
  end

  // compare against the array as it stood before this edge's write
  always_comb begin
    for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
      match[entry] = search_valid_i && (((search_key_i ^ value_q[entry]) & care_q[entry]) == '0);
    end
  end

  // two search stages
  always_ff @(posedge clk_i) begin
    match_q <= match;
    hit_q <= match_q;
    searched_q <= {searched_q[0], search_valid_i};
  end

  // a bank that was not searched two cycles earlier may hold its last vector or show any value
`ifdef FORMAL
  // left undriven, so sby gives it a free value in every cycle
  (* anyseq *) logic [BANK_ENTRIES-1:0] idle_free;
  assign idle_hits = idle_free;
`else
  always_ff @(posedge clk_i) begin
    idle_hits <= ($urandom_range(1) == 0) ? hit_o : BANK_ENTRIES'($urandom);
  end
`endif

  assign hit_o = searched_q[1] ? hit_q : idle_hits;

endmodule
