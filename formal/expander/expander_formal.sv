module expander_formal
  import ila_pkg::*;
#(
    parameter int unsigned RangeW = 8,
    // a mode from 0 to 6 fixes the mode, any other value leaves it free
    parameter int unsigned Mode   = 7,
    // every expansion must end by this cycle after reset, or the done check fails the proof
    parameter int unsigned Bound  = 72
) (
    input logic              clk_i,
    input logic [RangeW-1:0] lo_i,
    input logic [RangeW-1:0] hi_i,
    input logic [RangeW-1:0] value_i,
    input logic [       2:0] mode_i
);

  localparam int unsigned CycleW = 8;

  logic [RangeW-1:0] lo;
  logic [RangeW-1:0] hi;
  logic [RangeW-1:0] value;
  logic [2:0] mode_bits;

  logic [CycleW-1:0] cycle_q = '0;
  logic rst_n;
  mode_e mode;
  cmd_t cmd;
  logic sent_q = 1'b0;
  logic cmd_valid;
  logic cmd_ready;
  logic hdr_valid;
  rule_hdr_t hdr;
  logic entry_valid;
  tern_t entry;
  logic entry_last;
  logic [4*RangeW-1:0] code;
  logic [KEY_W-1:0] key;
  logic hit;
  logic matched_q = 1'b0;
  logic done_q = 1'b0;
  logic in_range;

  assign rst_n = (cycle_q != '0);
  assign mode = (Mode < 7) ? mode_e'(Mode) : mode_e'(mode_bits);
  assign in_range = (value >= lo) && (value <= hi);

  always_ff @(posedge clk_i) begin
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end

  // free inputs taken in the reset cycle and held for the whole run
  always_ff @(posedge clk_i) begin
    if (cycle_q == '0) begin
      lo <= lo_i;
      hi <= hi_i;
      value <= value_i;
      mode_bits <= mode_i;
    end
  end

  // one insert of field 0, encoded words 0 to 3 at key words 0 to 3
  always_comb begin
    cmd = '0;
    cmd.opcode = OP_INSERT;
    cmd.raw_opcode = 4'(OP_INSERT);
    cmd.status = ST_OK;
    cmd.ranges[0].lo = RANGE_W'(lo);
    cmd.ranges[0].hi = RANGE_W'(hi);
    cmd.snapshot.enable = 1'b1;
    cmd.snapshot.budget = COUNT_W'(BUDGET_RESET);
    cmd.snapshot.ranges[0].enable = 1'b1;
    cmd.snapshot.ranges[0].mode = mode;
    for (int word = 0; word < KEY_WORDS; word++) begin
      cmd.snapshot.key_sel[word] = (word < ENC_WORDS) ? SEL_W'(32 + word) : SEL_ZERO;
    end
  end

  assign cmd_valid = rst_n && !sent_q;

  always_ff @(posedge clk_i) begin
    if (cmd_valid && cmd_ready) sent_q <= 1'b1;
  end

  ila_rule_expander #(
      .RangeW(RangeW)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .hdr_valid_o  (hdr_valid),
      .hdr_ready_i  (1'b1),
      .hdr_o        (hdr),
      .hdr_accept_i (1'b1),
      .entry_valid_o(entry_valid),
      .entry_ready_i(1'b1),
      .entry_o      (entry),
      .entry_last_o (entry_last)
  );

  ila_range_encoder #(
      .RangeW(RangeW)
  ) u_encoder (
      .value_i(value),
      .mode_i (mode),
      .code_o (code)
  );

  assign key = KEY_W'(code);
  assign hit = entry_valid && (((key ^ entry.value) & entry.care) == '0);

  always_ff @(posedge clk_i) begin
    if (entry_valid) begin
      matched_q <= matched_q || hit;
      if (entry_last) done_q <= 1'b1;
    end
  end

  // immediate form for the proof
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      assume (mode != MODE_RSVD);
      assume (lo <= hi);
      if (hdr_valid) assert (hdr.status == ST_OK);
      if (entry_valid && entry_last) assert ((matched_q || hit) == in_range);
      if (cycle_q == CycleW'(Bound)) assert (done_q);
    end
  end

`ifdef VERILATOR
  // concurrent form for simulation
  MatchExactlyInside :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    entry_valid && entry_last |-> (matched_q || hit) == in_range);
  DoneByBound :
  assert property (@(posedge clk_i) disable iff (!rst_n) cycle_q == CycleW'(Bound) |-> done_q);
`endif

endmodule
