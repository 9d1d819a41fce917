`include "ila_assert.svh"

module ila_reg_block
  import ila_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                     axil_awvalid_i,
    output logic                     axil_awready_o,
    // address bits 1:0 and the protection attributes are ignored
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXIL_ADDR_W-1:0] axil_awaddr_i,
    input  logic [              2:0] axil_awprot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                     axil_wvalid_i,
    output logic                     axil_wready_o,
    input  logic [  AXIL_DATA_W-1:0] axil_wdata_i,
    input  logic [AXIL_DATA_W/8-1:0] axil_wstrb_i,
    output logic                     axil_bvalid_o,
    input  logic                     axil_bready_i,
    output logic [              1:0] axil_bresp_o,
    input  logic                     axil_arvalid_i,
    output logic                     axil_arready_o,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  AXIL_ADDR_W-1:0] axil_araddr_i,
    input  logic [              2:0] axil_arprot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     axil_rvalid_o,
    input  logic                     axil_rready_i,
    output logic [  AXIL_DATA_W-1:0] axil_rdata_o,
    output logic [              1:0] axil_rresp_o,

    output profile_t [NUM_PROFILES-1:0] profiles_o,
    input  logic     [NUM_PROFILES-1:0] cmd_busy_i,
    input  logic     [   NUM_BANKS-1:0] bank_has_rule_i,
    input  logic                        commit_inflight_i,
    output logic                        write_waiting_o,
    input  logic     [       ENTRY_W:0] occupied_i,

    input logic                  lookup_accepted_i,
    input logic                  result_hit_i,
    input logic                  cpl_valid_i,
    input status_e               cpl_status_i,
    input logic    [COUNT_W-1:0] cpl_moves_i
);

  localparam int unsigned DataW = AXIL_DATA_W;
  localparam int unsigned StrobeW = DataW / 8;
  localparam int unsigned ProfileSpanW = $clog2(PROFILE_STRIDE);
  localparam int unsigned NumErrors = 2;
  localparam int unsigned NumKeySelRegs = (KEY_WORDS + SELS_PER_REG - 1) / SELS_PER_REG;
  localparam int unsigned NumEncodedSels = NUM_RANGES * ENC_WORDS;

  // field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlFirst = 4;
  localparam int unsigned CtrlLast = 8;
  localparam int unsigned RangeStride = 10;
  localparam int unsigned RangeEnable = 0;
  localparam int unsigned RangeMode = 1;
  localparam int unsigned RangeSource = 4;
  localparam int unsigned ErrorProfile = 0;
  localparam int unsigned ErrorAddress = 1;
  localparam int unsigned StatusPending = 4;
  localparam int unsigned StatusOccupied = 16;

  // identification
  localparam logic [DataW-1:0] ConfigValue = {
    7'(WRITE_SPACING), 5'(RANGE_W), 12'(BANK_ENTRIES), 8'(NUM_BANKS)
  };
  localparam logic [DataW-1:0] Worst0Value = 32'h070F_1C1E;
  localparam logic [DataW-1:0] Worst1Value = 32'h0007_0F1C;

  typedef enum logic [2:0] {
    PRF_REG_CTRL,
    PRF_REG_BUDGET,
    PRF_REG_RANGE,
    PRF_REG_KEY_SEL0,
    PRF_REG_KEY_SEL1,
    PRF_REG_KEY_SEL2,
    PRF_REG_KEY_SEL3
  } prf_reg_e;

  typedef enum logic [1:0] {
    ACCESS_UNMAPPED,
    ACCESS_READ_ONLY,
    ACCESS_ERROR,
    ACCESS_PROFILE
  } access_e;

  typedef enum logic [2:0] {
    COUNT_LOOKUPS,
    COUNT_HITS,
    COUNT_CMD_OK,
    COUNT_CMD_REFUSED,
    COUNT_MOVES
  } counter_e;

  localparam int unsigned NumCounters = 5;

  typedef struct packed {
    access_e access;
    logic [PROFILE_W-1:0] profile;
    prf_reg_e             target;
  } decode_t;

  // address decode
  function automatic decode_t decode(logic [AXIL_ADDR_W-1:2] word);
    logic [AXIL_ADDR_W-1:0] word_addr;
    logic [AXIL_ADDR_W-1:0] profile_end;
    decode_t result;
    word_addr = {word, 2'b00};
    profile_end = REG_PROFILE_BASE + AXIL_ADDR_W'(NUM_PROFILES * PROFILE_STRIDE);
    result.access = ACCESS_UNMAPPED;
    result.profile = '0;
    result.target = PRF_REG_CTRL;
    if (word_addr >= REG_PROFILE_BASE && word_addr < profile_end) begin
      result.profile = PROFILE_W'((word_addr - REG_PROFILE_BASE) >> ProfileSpanW);
      result.access  = ACCESS_PROFILE;
      case (word_addr[ProfileSpanW-1:0])
        PRF_CTRL: result.target = PRF_REG_CTRL;
        PRF_BUDGET: result.target = PRF_REG_BUDGET;
        PRF_RANGE: result.target = PRF_REG_RANGE;
        PRF_KEY_SEL0: result.target = PRF_REG_KEY_SEL0;
        PRF_KEY_SEL1: result.target = PRF_REG_KEY_SEL1;
        PRF_KEY_SEL2: result.target = PRF_REG_KEY_SEL2;
        PRF_KEY_SEL3: result.target = PRF_REG_KEY_SEL3;
        default: result.access = ACCESS_UNMAPPED;
      endcase
    end else begin
      case (word_addr)
        REG_ERROR: result.access = ACCESS_ERROR;
        REG_ID, REG_CONFIG, REG_STATUS, REG_WORST0, REG_WORST1, REG_LOOKUPS, REG_HITS,
        REG_CMD_OK, REG_CMD_REFUSED, REG_MOVES:
        result.access = ACCESS_READ_ONLY;
        default: result.access = ACCESS_UNMAPPED;
      endcase
    end
    return result;
  endfunction

  // register image of a profile
  function automatic logic [DataW-1:0] profile_image(profile_t profile, prf_reg_e target);
    logic [DataW-1:0] image;
    image = '0;
    case (target)
      PRF_REG_CTRL: begin
        image[CtrlEnable] = profile.enable;
        image[CtrlFirst+:BANK_SEL_W] = profile.first_bank;
        image[CtrlLast+:BANK_SEL_W] = profile.last_bank;
      end
      PRF_REG_BUDGET: image[COUNT_W-1:0] = profile.budget;
      PRF_REG_RANGE: begin
        for (int field = 0; field < NUM_RANGES; field++) begin
          image[field*RangeStride+RangeEnable] = profile.ranges[field].enable;
          image[field*RangeStride+RangeMode+:$bits(mode_e)] = profile.ranges[field].mode;
          image[field*RangeStride+RangeSource+:FV_SEL_W] = profile.ranges[field].source;
        end
      end
      default: begin
        for (int index = 0; index < NumKeySelRegs; index++) begin
          if (target == prf_reg_e'(PRF_REG_KEY_SEL0 + 3'(index))) begin
            for (int slot = 0; slot < SELS_PER_REG; slot++) begin
              if (index * SELS_PER_REG + slot < KEY_WORDS) begin
                image[slot*SEL_W+:SEL_W] = profile.key_sel[index*SELS_PER_REG+slot];
              end
            end
          end
        end
      end
    endcase
    return image;
  endfunction

  // profile with one register replaced, reserved bits dropped
  function automatic profile_t profile_update(profile_t profile, prf_reg_e target,
                                              logic [DataW-1:0] image);
    profile_t result;
    result = profile;
    case (target)
      PRF_REG_CTRL: begin
        result.enable = image[CtrlEnable];
        result.first_bank = image[CtrlFirst+:BANK_SEL_W];
        result.last_bank = image[CtrlLast+:BANK_SEL_W];
      end
      PRF_REG_BUDGET: result.budget = image[COUNT_W-1:0];
      PRF_REG_RANGE: begin
        for (int field = 0; field < NUM_RANGES; field++) begin
          result.ranges[field].enable = image[field*RangeStride+RangeEnable];
          result.ranges[field].mode   = mode_e'(image[field*RangeStride+RangeMode+:$bits(mode_e)]);
          result.ranges[field].source = image[field*RangeStride+RangeSource+:FV_SEL_W];
        end
      end
      default: begin
        for (int index = 0; index < NumKeySelRegs; index++) begin
          if (target == prf_reg_e'(PRF_REG_KEY_SEL0 + 3'(index))) begin
            for (int slot = 0; slot < SELS_PER_REG; slot++) begin
              if (index * SELS_PER_REG + slot < KEY_WORDS) begin
                result.key_sel[index*SELS_PER_REG+slot] = image[slot*SEL_W+:SEL_W];
              end
            end
          end
        end
      end
    endcase
    return result;
  endfunction

  function automatic profile_t profile_reset();
    profile_t result;
    result = '0;
    result.budget = COUNT_W'(BUDGET_RESET);
    for (int word = 0; word < KEY_WORDS; word++) begin
      result.key_sel[word] = SEL_ZERO;
    end
    return result;
  endfunction

  logic write_take;
  logic read_take;
  decode_t write_decode;
  decode_t read_decode;
  logic [DataW-1:0] strobe_mask;

  logic bvalid_q;
  logic bvalid_d;
  logic [1:0] bresp_q;
  logic [1:0] bresp_d;
  logic rvalid_q;
  logic rvalid_d;
  logic [1:0] rresp_q;
  logic [1:0] rresp_d;
  logic [DataW-1:0] rdata_q;
  logic [DataW-1:0] rdata_d;
  logic [DataW-1:0] read_value;

  logic pending_q;
  logic pending_d;
  logic [PROFILE_W-1:0] pending_profile_q;
  prf_reg_e pending_target_q;
  logic [DataW-1:0] pending_image_q;
  logic [DataW-1:0] merged_image;

  profile_t [NUM_PROFILES-1:0] profiles_q;
  profile_t [NUM_PROFILES-1:0] profiles_d;
  profile_t old_profile;
  profile_t new_profile;
  logic effect;
  logic refused;
  logic has_rules;
  logic bank_order_bad;
  logic overlap;
  logic mode_bad;
  logic word_unplaced;
  logic [NUM_BANKS-1:0] old_region;
  logic [NumEncodedSels-1:0] placed;

  logic [NumErrors-1:0] error_q;
  logic [NumErrors-1:0] error_d;
  logic [NumCounters-1:0][DataW-1:0] counters_q;
  logic [NumCounters-1:0][DataW-1:0] counters_d;

  // handshakes
  assign axil_awready_o = rst_ni && axil_awvalid_i && axil_wvalid_i && !bvalid_q && !pending_q;
  assign axil_wready_o = axil_awready_o;
  assign write_take = axil_awready_o;
  assign axil_arready_o = rst_ni && !rvalid_q;
  assign read_take = axil_arvalid_i && axil_arready_o;

  assign write_decode = decode(axil_awaddr_i[AXIL_ADDR_W-1:2]);
  assign read_decode = decode(axil_araddr_i[AXIL_ADDR_W-1:2]);

  always_comb begin
    for (int lane = 0; lane < StrobeW; lane++) begin
      strobe_mask[lane*8+:8] = {8{axil_wstrb_i[lane]}};
    end
  end

  // profile write, merged at acceptance
  assign merged_image = (profile_image(
      profiles_q[write_decode.profile], write_decode.target
  ) & ~strobe_mask) | (axil_wdata_i & strobe_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_profile_q <= '0;
      pending_target_q  <= PRF_REG_CTRL;
      pending_image_q   <= '0;
    end else if (write_take && write_decode.access == ACCESS_PROFILE) begin
      pending_profile_q <= write_decode.profile;
      pending_target_q  <= write_decode.target;
      pending_image_q   <= merged_image;
    end
  end

  // a profile write takes effect once older commit changes have reached the resolver, and
  // write_waiting_o holds off newer ones in the arbiter so that the wait is bounded
  assign effect = pending_q && !commit_inflight_i;
  assign write_waiting_o = pending_q;
  assign old_profile = profiles_q[pending_profile_q];
  assign new_profile = profile_update(old_profile, pending_target_q, pending_image_q);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      old_region[bank] = old_profile.enable &&
                         (BANK_SEL_W'(bank) >= old_profile.first_bank) &&
                         (BANK_SEL_W'(bank) <= old_profile.last_bank);
    end
    has_rules = |(old_region & bank_has_rule_i);

    bank_order_bad = new_profile.first_bank > new_profile.last_bank;

    overlap = 1'b0;
    for (int other = 0; other < NUM_PROFILES; other++) begin
      if ((PROFILE_W'(other) != pending_profile_q) && profiles_q[other].enable &&
          (new_profile.first_bank <= profiles_q[other].last_bank) &&
          (profiles_q[other].first_bank <= new_profile.last_bank)) begin
        overlap = 1'b1;
      end
    end

    placed = '0;
    for (int word = 0; word < KEY_WORDS; word++) begin
      for (int sel = 0; sel < NumEncodedSels; sel++) begin
        if (new_profile.key_sel[word] == SEL_ENC_BASE + SEL_W'(sel)) begin
          placed[sel] = 1'b1;
        end
      end
    end

    mode_bad = 1'b0;
    word_unplaced = 1'b0;
    for (int field = 0; field < NUM_RANGES; field++) begin
      if (new_profile.ranges[field].enable) begin
        if (new_profile.ranges[field].mode == MODE_RSVD) begin
          mode_bad = 1'b1;
        end
        for (int word = 0; word < ENC_WORDS; word++) begin
          if ((3'(word) < mode_words(
                  new_profile.ranges[field].mode
              )) && !placed[field*ENC_WORDS+word]) begin
            word_unplaced = 1'b1;
          end
        end
      end
    end

    refused = has_rules || cmd_busy_i[pending_profile_q] ||
              (new_profile.enable && (bank_order_bad || overlap || mode_bad || word_unplaced));
  end

  always_comb begin
    profiles_d = profiles_q;
    if (effect && !refused) begin
      profiles_d[pending_profile_q] = new_profile;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        profiles_q[profile] <= profile_reset();
      end
    end else begin
      profiles_q <= profiles_d;
    end
  end

  assign profiles_o = profiles_q;

  // write response and error bits
  always_comb begin
    pending_d = pending_q;
    bvalid_d  = bvalid_q && !axil_bready_i;
    bresp_d   = bresp_q;
    error_d   = error_q;

    if (write_take) begin
      case (write_decode.access)
        ACCESS_PROFILE: pending_d = 1'b1;
        ACCESS_ERROR: begin
          bvalid_d = 1'b1;
          bresp_d  = AXI_RESP_OKAY;
          error_d  = error_q & ~(axil_wdata_i[NumErrors-1:0] & strobe_mask[NumErrors-1:0]);
        end
        default: begin
          bvalid_d = 1'b1;
          bresp_d  = AXI_RESP_SLVERR;
        end
      endcase
    end

    if (effect) begin
      pending_d = 1'b0;
      bvalid_d  = 1'b1;
      bresp_d   = refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end

    // a new error wins over a clear in the same cycle
    if (effect && refused) begin
      error_d[ErrorProfile] = 1'b1;
    end
    if ((write_take && (write_decode.access inside {ACCESS_UNMAPPED, ACCESS_READ_ONLY})) ||
        (read_take && (read_decode.access == ACCESS_UNMAPPED))) begin
      error_d[ErrorAddress] = 1'b1;
    end
  end

  // read data, taken from the register state before this cycle
  always_comb begin
    case ({
      axil_araddr_i[AXIL_ADDR_W-1:2], 2'b00
    })
      REG_ID: read_value = ID_VALUE;
      REG_CONFIG: read_value = ConfigValue;
      REG_STATUS: begin
        read_value = '0;
        read_value[NUM_PROFILES-1:0] = cmd_busy_i;
        read_value[StatusPending] = pending_q;
        read_value[StatusOccupied+:ENTRY_W+1] = occupied_i;
      end
      REG_ERROR: read_value = DataW'(error_q);
      REG_WORST0: read_value = Worst0Value;
      REG_WORST1: read_value = Worst1Value;
      REG_LOOKUPS: read_value = counters_q[COUNT_LOOKUPS];
      REG_HITS: read_value = counters_q[COUNT_HITS];
      REG_CMD_OK: read_value = counters_q[COUNT_CMD_OK];
      REG_CMD_REFUSED: read_value = counters_q[COUNT_CMD_REFUSED];
      REG_MOVES: read_value = counters_q[COUNT_MOVES];
      default: read_value = '0;
    endcase
    if (read_decode.access == ACCESS_PROFILE) begin
      read_value = profile_image(profiles_q[read_decode.profile], read_decode.target);
    end
  end

  always_comb begin
    rvalid_d = rvalid_q && !axil_rready_i;
    rdata_d  = rdata_q;
    rresp_d  = rresp_q;
    if (read_take) begin
      rvalid_d = 1'b1;
      if (read_decode.access == ACCESS_UNMAPPED) begin
        rdata_d = '0;
        rresp_d = AXI_RESP_SLVERR;
      end else begin
        rdata_d = read_value;
        rresp_d = AXI_RESP_OKAY;
      end
    end
  end

  // counters
  always_comb begin
    counters_d = counters_q;
    counters_d[COUNT_LOOKUPS] = counters_q[COUNT_LOOKUPS] + DataW'(lookup_accepted_i);
    counters_d[COUNT_HITS] = counters_q[COUNT_HITS] + DataW'(result_hit_i);
    if (cpl_valid_i) begin
      if (cpl_status_i == ST_OK) begin
        counters_d[COUNT_CMD_OK] = counters_q[COUNT_CMD_OK] + 1'b1;
      end else begin
        counters_d[COUNT_CMD_REFUSED] = counters_q[COUNT_CMD_REFUSED] + 1'b1;
      end
      counters_d[COUNT_MOVES] = counters_q[COUNT_MOVES] + DataW'(cpl_moves_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      bvalid_q <= 1'b0;
      bresp_q <= AXI_RESP_OKAY;
      rvalid_q <= 1'b0;
      rresp_q <= AXI_RESP_OKAY;
      rdata_q <= '0;
      error_q <= '0;
      counters_q <= '0;
    end else begin
      pending_q <= pending_d;
      bvalid_q <= bvalid_d;
      bresp_q <= bresp_d;
      rvalid_q <= rvalid_d;
      rresp_q <= rresp_d;
      rdata_q <= rdata_d;
      error_q <= error_d;
      counters_q <= counters_d;
    end
  end

  assign axil_bvalid_o = bvalid_q;
  assign axil_bresp_o  = bresp_q;
  assign axil_rvalid_o = rvalid_q;
  assign axil_rresp_o  = rresp_q;
  assign axil_rdata_o  = rdata_q;

  // checks
  `ILA_ASSERT_KNOWN(a_awready_known, axil_awready_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_arready_known, axil_arready_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_bvalid_known, axil_bvalid_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_rvalid_known, axil_rvalid_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_profiles_known, profiles_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_b_stable, axil_bvalid_o, axil_bready_i, axil_bresp_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_r_stable, axil_rvalid_o, axil_rready_i, {axil_rresp_o, axil_rdata_o}, clk_i,
                     rst_ni)
  `ILA_ASSERT(a_pending_no_response, pending_q |-> !bvalid_q, clk_i, rst_ni)
  `ILA_ASSERT(a_aw_w_together, axil_awready_o == axil_wready_o, clk_i, rst_ni)

  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_profile_checks
    `ILA_ASSERT(a_bank_order,
                profiles_q[profile].enable |->
                profiles_q[profile].first_bank <= profiles_q[profile].last_bank,
                clk_i, rst_ni)
    for (genvar other = profile + 1; other < NUM_PROFILES; other++) begin : g_other
      `ILA_ASSERT(a_no_overlap,
                  !(profiles_q[profile].enable && profiles_q[other].enable &&
                  profiles_q[profile].first_bank <= profiles_q[other].last_bank &&
                  profiles_q[other].first_bank <= profiles_q[profile].last_bank),
                  clk_i, rst_ni)
    end
    for (genvar field = 0; field < NUM_RANGES; field++) begin : g_field
      `ILA_ASSERT(a_mode_legal,
                  profiles_q[profile].enable &&
                  profiles_q[profile].ranges[field].enable |->
                  profiles_q[profile].ranges[field].mode != MODE_RSVD,
                  clk_i, rst_ni)
    end
  end

  `ILA_COVER(c_write_waits, pending_q && commit_inflight_i, clk_i, rst_ni)
  `ILA_COVER(c_write_refused, effect && refused, clk_i, rst_ni)
  `ILA_COVER(c_write_applied, effect && !refused, clk_i, rst_ni)
  `ILA_COVER(
      c_read_meets_write,
      read_take && write_take && axil_araddr_i[AXIL_ADDR_W-1:2] == axil_awaddr_i[AXIL_ADDR_W-1:2],
      clk_i, rst_ni)

endmodule
