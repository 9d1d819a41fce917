module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] words_q[2048];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      words_q[addr_in] <= wd_in;
    end
  end

  // The read port is undefined after a write or an idle cycle, so it goes to X there to
  // expose any user that relies on it.
  always @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= words_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
