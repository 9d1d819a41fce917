`include "ila_assert.svh"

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

  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_ENTRIES;
  import ila_pkg::KEY_W;
  import ila_pkg::KEY_WORDS;
  import ila_pkg::WORD_W;

  localparam int unsigned SearchStages = 2;

  // output of a bank that is not searched, chosen by +tcam_idle=zero|hold|random
  typedef enum {
    IDLE_ZERO,
    IDLE_HOLD,
    IDLE_RANDOM
  } idle_mode_e;

  idle_mode_e idle_mode;

  initial begin
    string mode;
    idle_mode = IDLE_ZERO;
    if ($value$plusargs("tcam_idle=%s", mode)) begin
      case (mode)
        "zero":   idle_mode = IDLE_ZERO;
        "hold":   idle_mode = IDLE_HOLD;
        "random": idle_mode = IDLE_RANDOM;
        default:  $fatal(1, "%m: +tcam_idle=%s is not zero, hold or random", mode);
      endcase
    end
  end

  logic [KEY_W-1:0] value_q[BANK_ENTRIES];
  logic [KEY_W-1:0] care_q[BANK_ENTRIES];
  logic [BANK_ENTRIES-1:0] match_q;
  logic [BANK_ENTRIES-1:0] hit_q;

  // array write, the care mask marks the compared bits
  always @(posedge clk_i) begin
    if (write_valid_i) begin
      value_q[write_addr_i] <= write_data_i;
      care_q[write_addr_i]  <= write_mask_i;
    end
  end

  // the compare reads the array before this edge's write lands
  always @(posedge clk_i) begin
    logic [BANK_ENTRIES-1:0] match;
    match = '0;
    if (search_valid_i) begin
      for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
        match[entry] = ((search_key_i ^ value_q[entry]) & care_q[entry]) == '0;
      end
    end else if (idle_mode == IDLE_RANDOM) begin
      logic [31:0] bits;
      bits = '0;
      for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
        if (entry % 32 == 0) bits = $urandom();
        match[entry] = bits[entry%32];
      end
    end
    if (search_valid_i || idle_mode != IDLE_HOLD) begin
      match_q <= match;
    end
    hit_q <= match_q;
  end

  assign hit_o = hit_q;

  // shadow copy of the array
  // Writes reach the shadow two edges late, so while a hit vector is on hit_o the shadow
  // holds the array of its presentation cycle. The compare is redone against it.
  logic [KEY_W-1:0] shadow_value_q[BANK_ENTRIES];
  logic [KEY_W-1:0] shadow_care_q[BANK_ENTRIES];
  logic [SearchStages-1:0] late_write_valid_q;
  logic [SearchStages-1:0][BANK_ADDR_W-1:0] late_write_addr_q;
  logic [SearchStages-1:0][KEY_W-1:0] late_write_data_q;
  logic [SearchStages-1:0][KEY_W-1:0] late_write_mask_q;
  logic [SearchStages-1:0] late_search_valid_q;
  logic [SearchStages-1:0][KEY_W-1:0] late_search_key_q;
  logic [SearchStages:0] primed_q;
  logic shadow_mismatch_q;

  always @(posedge clk_i) begin
    late_write_valid_q <= {late_write_valid_q[0], write_valid_i};
    late_write_addr_q  <= {late_write_addr_q[0], write_addr_i};
    late_write_data_q  <= {late_write_data_q[0], write_data_i};
    late_write_mask_q  <= {late_write_mask_q[0], write_mask_i};
    if (late_write_valid_q[SearchStages-1]) begin
      shadow_value_q[late_write_addr_q[SearchStages-1]] <= late_write_data_q[SearchStages-1];
      shadow_care_q[late_write_addr_q[SearchStages-1]]  <= late_write_mask_q[SearchStages-1];
    end
  end

  always @(posedge clk_i) begin
    logic [BANK_ENTRIES-1:0] expected;
    late_search_valid_q <= {late_search_valid_q[0], search_valid_i};
    late_search_key_q <= {late_search_key_q[0], search_key_i};
    primed_q <= {primed_q[SearchStages-1:0], 1'b1};

    expected = '0;
    if (late_search_valid_q[SearchStages-1]) begin
      for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
        expected[entry] = 1'b1;
        for (int word = 0; word < KEY_WORDS; word++) begin
          if ((late_search_key_q[SearchStages-1][word*WORD_W+:WORD_W]
               & shadow_care_q[entry][word*WORD_W+:WORD_W])
              != (shadow_value_q[entry][word*WORD_W+:WORD_W]
               & shadow_care_q[entry][word*WORD_W+:WORD_W])) begin
            expected[entry] = 1'b0;
            break;
          end
        end
      end
    end
    shadow_mismatch_q <= primed_q[SearchStages] && (hit_o != expected) &&
        (late_search_valid_q[SearchStages-1] || idle_mode == IDLE_ZERO);
  end

  // random power-up contents, the same in the array and its shadow
  initial begin
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] care;
    for (int entry = 0; entry < BANK_ENTRIES; entry++) begin
      for (int word = 0; word < KEY_W / 32; word++) begin
        value[word*32+:32] = $urandom();
        care[word*32+:32]  = $urandom();
      end
      value_q[entry] = value;
      care_q[entry] = care;
      shadow_value_q[entry] = value;
      shadow_care_q[entry] = care;
    end
    late_write_valid_q = '0;
    primed_q = '0;
    shadow_mismatch_q = 1'b0;
  end

  `ILA_ASSERT_KNOWN(a_search_valid_known, search_valid_i, clk_i, 1'b1)
  `ILA_ASSERT_KNOWN(a_write_valid_known, write_valid_i, clk_i, 1'b1)
  `ILA_ASSERT(a_search_key_known, !search_valid_i || !$isunknown(search_key_i), clk_i, 1'b1)
  `ILA_ASSERT(a_write_known, !write_valid_i || !$isunknown
              ({write_addr_i, write_data_i, write_mask_i}), clk_i, 1'b1)
  `ILA_ASSERT(a_hits_match_shadow, !shadow_mismatch_q, clk_i, 1'b1)

endmodule
