`include "ila_assert.svh"

module ila_search_arbiter
  import ila_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    lookup_valid_i,
    output logic    lookup_ready_o,
    input  lookup_t lookup_i,

    input  logic         write_valid_i,
    output logic         write_ready_o,
    input  slot_marker_t write_i,

    input  logic    commit_valid_i,
    output logic    commit_ready_o,
    input  commit_t commit_i,
    input  logic    commit_hold_i,

    input logic result_taken_i,

    output logic         slot_lookup_valid_o,
    output lookup_t      slot_lookup_o,
    output logic         slot_write_valid_o,
    output slot_marker_t slot_write_o,
    output logic         slot_commit_valid_o,
    output commit_t      slot_commit_o,

    output logic lookup_accepted_o,
    output logic commit_inflight_o
);

  localparam int unsigned MaxOutstanding = MAX_OUTSTANDING;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned GapW = $clog2(WRITE_SPACING + 1);
  // the resolver applies a commit change at the end of the seventh cycle after acceptance, and one
  // more cycle is kept as margin for profile writes
  localparam int unsigned CommitWindow = 8;
  localparam int unsigned WindowW = $clog2(CommitWindow + 1);

  logic [OutstandingW-1:0] outstanding_d;
  logic [OutstandingW-1:0] outstanding_q;
  logic below_limit_d;
  logic below_limit_q;
  logic [GapW-1:0] gap_d;
  logic [GapW-1:0] gap_q;
  logic [WindowW-1:0] window_d;
  logic [WindowW-1:0] window_q;

  logic write_take;
  logic lookup_open;
  logic lookup_take;
  logic commit_take;

  // slot choice, a waiting write wins once the spacing has run out
  assign write_take = write_valid_i && (gap_q == '0);
  assign lookup_open = below_limit_q && !write_take;
  assign lookup_take = lookup_valid_i && lookup_open;
  assign commit_take = commit_valid_i && !commit_hold_i;

  // the synchronized reset gates the handshakes, so transfers resume in the first cycle out of reset
  assign lookup_ready_o = rst_ni && lookup_open;
  assign write_ready_o = rst_ni && write_take;
  assign commit_ready_o = rst_ni && !commit_hold_i;
  assign lookup_accepted_o = rst_ni && lookup_take;

  // outstanding lookups
  always_comb begin
    outstanding_d = outstanding_q;
    if (lookup_take && !result_taken_i) begin
      outstanding_d = outstanding_q + 1'b1;
    end else if (!lookup_take && result_taken_i) begin
      outstanding_d = outstanding_q - 1'b1;
    end
  end

  assign below_limit_d = outstanding_d < OutstandingW'(MaxOutstanding);

  // write spacing
  always_comb begin
    gap_d = gap_q;
    if (write_take) begin
      gap_d = GapW'(WRITE_SPACING - 1);
    end else if (gap_q != '0) begin
      gap_d = gap_q - 1'b1;
    end
  end

  // commit window
  always_comb begin
    window_d = window_q;
    if (commit_take) begin
      window_d = WindowW'(CommitWindow);
    end else if (window_q != '0) begin
      window_d = window_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      below_limit_q <= 1'b1;
      gap_q <= '0;
      window_q <= '0;
      slot_lookup_valid_o <= 1'b0;
      slot_write_valid_o <= 1'b0;
      slot_commit_valid_o <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      below_limit_q <= below_limit_d;
      gap_q <= gap_d;
      window_q <= window_d;
      slot_lookup_valid_o <= lookup_take;
      slot_write_valid_o <= write_take;
      slot_commit_valid_o <= commit_take;
    end
  end

  // slot payloads
  always_ff @(posedge clk_i) begin
    if (lookup_take) begin
      slot_lookup_o <= lookup_i;
    end
    if (write_take) begin
      slot_write_o <= write_i;
    end
    if (commit_take) begin
      slot_commit_o <= commit_i;
    end
  end

  // a waiting profile write holds off new commit changes, so the window alone covers every
  // commit change accepted before the write and the flag stays registered
  assign commit_inflight_o = (window_q != '0);

  // checks
  // the disable of a temporal check samples rst_ni, which lint takes for a synchronous reset
  // verilator lint_off SYNCASYNCNET
  `ILA_ASSERT_KNOWN(a_lookup_ready_known, lookup_ready_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_ready_known, write_ready_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_lookup_held, lookup_valid_i, lookup_open, lookup_i, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_write_held, write_valid_i, write_take, write_i, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_commit_held, commit_valid_i, commit_take, commit_i, clk_i, rst_ni)
  `ILA_ASSERT(a_no_commit_under_hold, commit_hold_i |-> !commit_take, clk_i, rst_ni)
  `ILA_ASSERT(a_window_drains, commit_hold_i [* CommitWindow] |=> !commit_inflight_o, clk_i, rst_ni)
  // the counter has no headroom above the limit, and this checks that it does not step past it
  `ILA_ASSERT(
      a_outstanding_limit,
      (outstanding_q == OutstandingW'(MaxOutstanding)) |-> !(lookup_take && !result_taken_i),
      clk_i, rst_ni)
  `ILA_ASSERT(a_result_underflow, result_taken_i |-> outstanding_q != '0, clk_i, rst_ni)
  `ILA_ASSERT(a_limit_flag, below_limit_q == (outstanding_q < OutstandingW'(MaxOutstanding)),
              clk_i, rst_ni)
  `ILA_ASSERT(a_slot_exclusive, !(slot_lookup_valid_o && slot_write_valid_o), clk_i, rst_ni)
  `ILA_ASSERT(a_write_spacing, write_take |=> !write_take [* (WRITE_SPACING - 1)], clk_i, rst_ni)
  `ILA_COVER(c_write_under_lookups, write_take && lookup_valid_i, clk_i, rst_ni)
  `ILA_COVER(c_limit_reached, !below_limit_q && lookup_valid_i, clk_i, rst_ni)
  `ILA_COVER(c_commit_held, commit_valid_i && commit_hold_i, clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET

endmodule
