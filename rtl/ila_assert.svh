`ifndef ILA_ASSERT_SVH
`define ILA_ASSERT_SVH

// concurrent checks, compiled out for synthesis
`ifndef SYNTHESIS
`define ILA_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// known-value checks fire only in a four-state simulator, so Verilator builds leave them out
`ifdef VERILATOR
`define ILA_ASSERT_KNOWN(name, sig, clk, rst_n)
`else
`define ILA_ASSERT_KNOWN(name, sig, clk, rst_n) \
  always @(posedge clk) begin \
    if (rst_n) begin \
      name: assert (!$isunknown(sig)) else $error("%m: %s", `"name`"); \
    end \
  end
`endif

`define ILA_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// handshake payload held until the transfer
`define ILA_ASSERT_STABLE(name, valid, ready, data, clk, rst_n) \
  `ILA_ASSERT(name, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

// check of combinational logic, deferred so that it sees settled values
`define ILA_ASSERT_COMB(name, prop) \
  always_comb begin \
    name: assert final (prop) else $error("%m: %s", `"name`"); \
  end
`else
`define ILA_ASSERT(name, prop, clk, rst_n)
`define ILA_ASSERT_KNOWN(name, sig, clk, rst_n)
`define ILA_COVER(name, prop, clk, rst_n)
`define ILA_ASSERT_STABLE(name, valid, ready, data, clk, rst_n)

// The formal build defines SYNTHESIS as well. Combinational checks stay in the proof that asks
// for them, because yosys takes an immediate assertion where it cannot take the concurrent forms
// above. The encoder's own proof covers its checks for every input, so the larger harnesses
// leave them out rather than carry them as extra obligations.
`ifdef ILA_FORMAL_COMB_CHECKS
`define ILA_ASSERT_COMB(name, prop) \
  always_comb begin \
    name: assert final (prop); \
  end
`else
`define ILA_ASSERT_COMB(name, prop)
`endif
`endif

`endif
