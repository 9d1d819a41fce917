module tb_reg_block;
  import ila_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0001;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned HANDSHAKE_LIMIT = 200;
  localparam int unsigned NUM_PRF_REGS = 7;
  localparam int unsigned NUM_REASONS = 7;

  // refusal reasons of the reference model
  localparam int REASON_NONE = 0;
  localparam int REASON_RULES = 1;
  localparam int REASON_BUSY = 2;
  localparam int REASON_ORDER = 3;
  localparam int REASON_OVERLAP = 4;
  localparam int REASON_MODE = 5;
  localparam int REASON_UNPLACED = 6;

  localparam logic [31:0] PRF_MASK[NUM_PRF_REGS] = '{
      32'h0000_0771,
      32'h0000_FFFF,
      32'h1FF7_FDFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF
  };
  localparam logic [31:0] PRF_RESET[NUM_PRF_REGS] = '{
      32'h0,
      32'd900,
      32'h0,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF,
      32'h3FFF_FFFF
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;

  profile_t [NUM_PROFILES-1:0] profiles;
  logic [NUM_PROFILES-1:0] cmd_busy = '0;
  logic [NUM_BANKS-1:0] bank_has_rule = '0;
  logic commit_inflight = 1'b0;
  logic write_waiting;
  logic [ENTRY_W:0] occupied = '0;
  logic lookup_accepted = 1'b0;
  logic result_hit = 1'b0;
  logic cpl_valid = 1'b0;
  status_e cpl_status = ST_OK;
  logic [COUNT_W-1:0] cpl_moves = '0;

  always #5 clk = ~clk;

  ila_reg_block dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axil_awvalid_i   (awvalid),
      .axil_awready_o   (awready),
      .axil_awaddr_i    (awaddr),
      .axil_awprot_i    (3'b000),
      .axil_wvalid_i    (wvalid),
      .axil_wready_o    (wready),
      .axil_wdata_i     (wdata),
      .axil_wstrb_i     (wstrb),
      .axil_bvalid_o    (bvalid),
      .axil_bready_i    (bready),
      .axil_bresp_o     (bresp),
      .axil_arvalid_i   (arvalid),
      .axil_arready_o   (arready),
      .axil_araddr_i    (araddr),
      .axil_arprot_i    (3'b000),
      .axil_rvalid_o    (rvalid),
      .axil_rready_i    (rready),
      .axil_rdata_o     (rdata),
      .axil_rresp_o     (rresp),
      .profiles_o       (profiles),
      .cmd_busy_i       (cmd_busy),
      .bank_has_rule_i  (bank_has_rule),
      .commit_inflight_i(commit_inflight),
      .write_waiting_o  (write_waiting),
      .occupied_i       (occupied),
      .lookup_accepted_i(lookup_accepted),
      .result_hit_i     (result_hit),
      .cpl_valid_i      (cpl_valid),
      .cpl_status_i     (cpl_status),
      .cpl_moves_i      (cpl_moves)
  );

  // reference model state
  typedef struct {
    logic [31:0] regs[NUM_PROFILES][NUM_PRF_REGS];
    logic [1:0] error;
    logic [31:0] count[5];
    logic pending;
    int pend_profile;
    int pend_reg;
    logic [31:0] pend_value;
    logic bvalid;
    logic [1:0] bresp;
    logic rvalid;
    logic [31:0] rdata;
    logic [1:0] rresp;
  } model_t;

  model_t model_q;
  model_t model_d;

  int reason_hits[NUM_REASONS];
  int applied_writes;
  int effect_cycles_waited;
  int longest_wait;
  int cycle;
  bit aw_fire;
  bit ar_fire;
  bit b_fire;
  bit r_fire;
  bit last_effect;
  bit last_refused;
  int checks;
  event checked;

  function automatic void model_reset();
    for (int p = 0; p < NUM_PROFILES; p++) begin
      for (int r = 0; r < NUM_PRF_REGS; r++) begin
        model_q.regs[p][r] = PRF_RESET[r];
      end
    end
    model_q.error = '0;
    for (int c = 0; c < 5; c++) model_q.count[c] = '0;
    model_q.pending = 1'b0;
    model_q.pend_profile = 0;
    model_q.pend_reg = 0;
    model_q.pend_value = '0;
    model_q.bvalid = 1'b0;
    model_q.bresp = 2'b00;
    model_q.rvalid = 1'b0;
    model_q.rdata = '0;
    model_q.rresp = 2'b00;
  endfunction

  // address classes: -1 unmapped, -2 read only, -3 error, else profile*8+reg
  function automatic int classify(logic [11:0] addr);
    int word;
    int offset;
    word = int'(addr) & ~3;
    if (word >= 'h100 && word < 'h180) begin
      offset = word & 'h1F;
      case (offset)
        'h00: return ((word - 'h100) / 'h20) * 8 + 0;
        'h04: return ((word - 'h100) / 'h20) * 8 + 1;
        'h08: return ((word - 'h100) / 'h20) * 8 + 2;
        'h10, 'h14, 'h18, 'h1C: return ((word - 'h100) / 'h20) * 8 + 3 + (offset - 'h10) / 4;
        default: return -1;
      endcase
    end
    case (word)
      'h00C: return -3;
      'h000, 'h004, 'h008, 'h010, 'h014, 'h020, 'h024, 'h028, 'h02C, 'h030: return -2;
      default: return -1;
    endcase
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int kind;
    kind = classify(addr);
    if (kind >= 0) return model_q.regs[kind/8][kind%8];
    case (int'(addr) & ~3)
      'h000:   return 32'h494C_4131;
      'h004:   return 32'h2104_0008;
      'h008:   return (32'(occupied) << 16) | (32'(model_q.pending) << 4) | 32'(cmd_busy);
      'h00C:   return 32'(model_q.error);
      'h010:   return 32'h070F_1C1E;
      'h014:   return 32'h0007_0F1C;
      'h020:   return model_q.count[0];
      'h024:   return model_q.count[1];
      'h028:   return model_q.count[2];
      'h02C:   return model_q.count[3];
      'h030:   return model_q.count[4];
      default: return 32'h0;
    endcase
  endfunction

  function automatic int key_select(logic [31:0] regs[NUM_PRF_REGS], int word);
    return int'((regs[3+word/5] >> (6 * (word % 5))) & 32'h3F);
  endfunction

  function automatic int mode_word_count(int mode);
    if (mode == 2 || mode == 5) return 2;
    if (mode == 3 || mode == 6) return 4;
    return 1;
  endfunction

  // first refusal reason that applies to a profile write
  function automatic int model_refusal(int p, int r, logic [31:0] value);
    logic [31:0] after[NUM_PRF_REGS];
    int old_first;
    int old_last;
    int new_first;
    int new_last;
    for (int i = 0; i < NUM_PRF_REGS; i++) after[i] = model_q.regs[p][i];
    after[r]  = value;
    old_first = int'(model_q.regs[p][0][6:4]);
    old_last  = int'(model_q.regs[p][0][10:8]);
    if (model_q.regs[p][0][0]) begin
      for (int b = old_first; b <= old_last; b++) begin
        if (bank_has_rule[b]) return REASON_RULES;
      end
    end
    if (cmd_busy[p]) return REASON_BUSY;
    if (!after[0][0]) return REASON_NONE;
    new_first = int'(after[0][6:4]);
    new_last  = int'(after[0][10:8]);
    if (new_first > new_last) return REASON_ORDER;
    for (int q = 0; q < NUM_PROFILES; q++) begin
      if (q != p && model_q.regs[q][0][0]) begin
        if (!(new_last < int'(model_q.regs[q][0][6:4]) || int'(model_q.regs[q][0][10:8]) < new_first)) begin
          return REASON_OVERLAP;
        end
      end
    end
    for (int f = 0; f < 3; f++) begin
      if (after[2][10*f] && ((after[2] >> (10 * f + 1)) & 7) == 7) return REASON_MODE;
    end
    for (int f = 0; f < 3; f++) begin
      if (after[2][10*f]) begin
        int mode;
        mode = int'((after[2] >> (10 * f + 1)) & 7);
        for (int k = 0; k < mode_word_count(mode); k++) begin
          bit found;
          found = 0;
          for (int j = 0; j < 20; j++) begin
            if (key_select(after, j) == 32 + 4 * f + k) found = 1;
          end
          if (!found) return REASON_UNPLACED;
        end
      end
    end
    return REASON_NONE;
  endfunction

  function automatic logic [31:0] dut_image(int p, int r);
    logic [31:0] image;
    image = '0;
    case (r)
      0:
      image = 32'(profiles[p].enable) | (32'(profiles[p].first_bank) << 4) |
                 (32'(profiles[p].last_bank) << 8);
      1: image = 32'(profiles[p].budget);
      2: begin
        for (int f = 0; f < 3; f++) begin
          image |= (32'(profiles[p].ranges[f].enable) | (32'(profiles[p].ranges[f].mode) << 1) |
                    (32'(profiles[p].ranges[f].source) << 4)) << (10 * f);
        end
      end
      default: begin
        for (int i = 0; i < 5; i++) begin
          image |= 32'(profiles[p].key_sel[(r-3)*5+i]) << (6 * i);
        end
      end
    endcase
    return image;
  endfunction

  task automatic fail(string what);
    $fatal(1, "tb_reg_block: cycle %0d: %s", cycle, what);
  endtask

  // compare and step the model at the falling edge, when inputs are stable
  always @(negedge clk) begin
    aw_fire = 0;
    ar_fire = 0;
    b_fire = 0;
    r_fire = 0;
    last_effect = 0;
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) fail("handshake active in reset");
      model_reset();
    end else begin
      bit exp_awready;
      bit exp_arready;
      exp_awready = awvalid && wvalid && !model_q.bvalid && !model_q.pending;
      exp_arready = !model_q.rvalid;
      if (awready !== exp_awready || wready !== exp_awready) begin
        fail($sformatf("awready %b wready %b, expected %b", awready, wready, exp_awready));
      end
      if (arready !== exp_arready) fail($sformatf("arready %b, expected %b", arready, exp_arready));
      if (write_waiting !== model_q.pending)
        fail($sformatf("write waiting %b, expected %b", write_waiting, model_q.pending));
      if (bvalid !== model_q.bvalid)
        fail($sformatf("bvalid %b, expected %b", bvalid, model_q.bvalid));
      if (model_q.bvalid && bresp !== model_q.bresp)
        fail($sformatf("bresp %b, expected %b", bresp, model_q.bresp));
      if (rvalid !== model_q.rvalid)
        fail($sformatf("rvalid %b, expected %b", rvalid, model_q.rvalid));
      if (model_q.rvalid && (rdata !== model_q.rdata || rresp !== model_q.rresp)) begin
        fail($sformatf("read %h/%b, expected %h/%b", rdata, rresp, model_q.rdata, model_q.rresp));
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        for (int r = 0; r < NUM_PRF_REGS; r++) begin
          logic [31:0] image;
          image = dut_image(p, r);
          if (image !== model_q.regs[p][r]) begin
            fail($sformatf(
                 "profile %0d register %0d is %h, expected %h", p, r, image, model_q.regs[p][r]));
          end
        end
      end
      checks++;

      model_d = model_q;
      model_d.bvalid = model_q.bvalid && !bready;
      model_d.rvalid = model_q.rvalid && !rready;
      b_fire = model_q.bvalid && bready;
      r_fire = model_q.rvalid && rready;

      // read channel
      if (arvalid && exp_arready) begin
        ar_fire = 1;
        model_d.rvalid = 1'b1;
        if (classify(araddr) == -1) begin
          model_d.rdata = '0;
          model_d.rresp = 2'b10;
        end else begin
          model_d.rdata = model_read(araddr);
          model_d.rresp = 2'b00;
        end
      end

      // write channel
      if (exp_awready) begin
        int kind;
        logic [31:0] strobe;
        aw_fire = 1;
        kind = classify(awaddr);
        for (int lane = 0; lane < 4; lane++) strobe[8*lane+:8] = {8{wstrb[lane]}};
        if (kind >= 0) begin
          model_d.pending = 1'b1;
          model_d.pend_profile = kind / 8;
          model_d.pend_reg = kind % 8;
          model_d.pend_value = ((model_q.regs[kind/8][kind%8] & ~strobe) | (wdata & strobe)) & PRF_MASK[kind%8];
        end else if (kind == -3) begin
          model_d.bvalid = 1'b1;
          model_d.bresp  = 2'b00;
          model_d.error  = model_q.error & ~(wdata[1:0] & strobe[1:0]);
        end else begin
          model_d.bvalid = 1'b1;
          model_d.bresp  = 2'b10;
        end
      end

      // profile write takes effect
      if (model_q.pending && !commit_inflight) begin
        int reason;
        reason = model_refusal(model_q.pend_profile, model_q.pend_reg, model_q.pend_value);
        reason_hits[reason]++;
        last_effect = 1;
        last_refused = reason != REASON_NONE;
        model_d.pending = 1'b0;
        model_d.bvalid = 1'b1;
        if (reason == REASON_NONE) begin
          model_d.regs[model_q.pend_profile][model_q.pend_reg] = model_q.pend_value;
          model_d.bresp = 2'b00;
          applied_writes++;
        end else begin
          model_d.bresp = 2'b10;
        end
      end else if (model_q.pending) begin
        effect_cycles_waited++;
      end

      // sticky errors, a set wins over a clear
      if (last_effect && last_refused) model_d.error[0] = 1'b1;
      if ((aw_fire && classify(
              awaddr
          ) inside {-1, -2}) || (ar_fire && classify(
              araddr
          ) == -1)) begin
        model_d.error[1] = 1'b1;
      end

      // counters
      model_d.count[0] = model_q.count[0] + 32'(lookup_accepted);
      model_d.count[1] = model_q.count[1] + 32'(result_hit);
      if (cpl_valid) begin
        if (cpl_status == ST_OK) model_d.count[2] = model_q.count[2] + 1;
        else model_d.count[3] = model_q.count[3] + 1;
        model_d.count[4] = model_q.count[4] + 32'(cpl_moves);
      end
    end
    ->checked;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      model_q = model_d;
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // directed access tasks, driven just after the rising edge
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int waited;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    wstrb   = strb;
    bready  = 1'b1;
    waited  = 0;
    do begin
      @(checked);
      waited++;
      if (waited > HANDSHAKE_LIMIT) fail("write address not taken");
    end while (!aw_fire);
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    waited  = 0;
    while (1) begin
      @(checked);
      if (b_fire) break;
      waited++;
      if (waited > HANDSHAKE_LIMIT) fail("write response missing");
    end
    resp = bresp;
    next_cycle();
    bready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited;
    arvalid = 1'b1;
    araddr  = addr;
    rready  = 1'b1;
    waited  = 0;
    do begin
      @(checked);
      waited++;
      if (waited > HANDSHAKE_LIMIT) fail("read address not taken");
    end while (!ar_fire);
    next_cycle();
    arvalid = 1'b0;
    @(checked);
    if (!r_fire) fail("read response not in the cycle after acceptance");
    data = rdata;
    resp = rresp;
    next_cycle();
    rready = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input logic [1:0] resp);
    logic [31:0] data;
    logic [ 1:0] got;
    read(addr, data, got);
    if (data !== value || got !== resp) begin
      fail($sformatf("read %h gave %h/%b, expected %h/%b", addr, data, got, value, resp));
    end
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] resp);
    logic [1:0] got;
    write(addr, data, strb, got);
    if (got !== resp) fail($sformatf("write %h gave %b, expected %b", addr, got, resp));
  endtask

  function automatic logic [11:0] prf(int p, int offset);
    return 12'('h100 + 'h20 * p + offset);
  endfunction

  task automatic clear_errors();
    expect_write(12'h00C, 32'h3, 4'hF, 2'b00);
    expect_read(12'h00C, 32'h0, 2'b00);
  endtask

  // profile refusal cases
  task automatic check_profile_write(int p, int offset, logic [31:0] data, bit refuse);
    logic [31:0] previous;
    logic [ 1:0] resp;
    previous = model_q.regs[p][classify(prf(p, offset))%8];
    write(prf(p, offset), data, 4'hF, resp);
    if (resp !== (refuse ? 2'b10 : 2'b00)) begin
      fail($sformatf("profile %0d offset %h write %h gave %b", p, offset, data, resp));
    end
    if (refuse) begin
      expect_read(prf(p, offset), previous, 2'b00);
      expect_read(12'h00C, 32'h1, 2'b00);
      clear_errors();
    end else begin
      expect_read(prf(p, offset), data & PRF_MASK[classify(prf(p, offset))%8], 2'b00);
      expect_read(12'h00C, 32'h0, 2'b00);
    end
  endtask

  task automatic directed_reset_values();
    expect_read(12'h000, 32'h494C_4131, 2'b00);
    expect_read(12'h003, 32'h494C_4131, 2'b00);
    expect_read(12'h004, 32'h2104_0008, 2'b00);
    expect_read(12'h008, 32'h0, 2'b00);
    expect_read(12'h00C, 32'h0, 2'b00);
    expect_read(12'h010, 32'h070F_1C1E, 2'b00);
    expect_read(12'h014, 32'h0007_0F1C, 2'b00);
    for (int a = 'h20; a <= 'h30; a += 4) expect_read(12'(a), 32'h0, 2'b00);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      expect_read(prf(p, 'h00), 32'h0, 2'b00);
      expect_read(prf(p, 'h04), 32'd900, 2'b00);
      expect_read(prf(p, 'h08), 32'h0, 2'b00);
      for (int r = 0; r < 4; r++) expect_read(prf(p, 'h10 + 4 * r), 32'h3FFF_FFFF, 2'b00);
      expect_read(prf(p, 'h0C), 32'h0, 2'b10);
    end
    expect_read(12'h00C, 32'h2, 2'b00);
    clear_errors();
  endtask

  task automatic directed_access_types();
    logic [11:0] read_only[10] = '{
        12'h000,
        12'h004,
        12'h008,
        12'h010,
        12'h014,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h030
    };
    logic [11:0] unmapped[10] = '{
        12'h018,
        12'h01C,
        12'h034,
        12'h0FC,
        12'h10C,
        12'h12C,
        12'h16C,
        12'h180,
        12'h800,
        12'hFFC
    };
    for (int i = 0; i < 10; i++) begin
      expect_write(read_only[i], 32'hFFFF_FFFF, 4'hF, 2'b10);
      expect_read(12'h00C, 32'h2, 2'b00);
      clear_errors();
    end
    expect_read(12'h000, 32'h494C_4131, 2'b00);
    expect_read(12'h004, 32'h2104_0008, 2'b00);
    for (int i = 0; i < 10; i++) begin
      expect_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, 2'b10);
      expect_read(12'h00C, 32'h2, 2'b00);
      clear_errors();
      expect_read(unmapped[i], 32'h0, 2'b10);
      expect_read(12'h00C, 32'h2, 2'b00);
      clear_errors();
    end

    // read-write registers of a disabled profile, reserved bits read as zero
    for (int p = 0; p < NUM_PROFILES; p++) begin
      check_profile_write(p, 'h04, 32'hFFFF_FFFF, 0);
      check_profile_write(p, 'h08, 32'hFFFF_FFFF, 0);
      check_profile_write(p, 'h10, 32'hFFFF_FFFF, 0);
      check_profile_write(p, 'h00, 32'hFFFF_F770, 0);
      check_profile_write(p, 'h00, 32'h0, 0);
      check_profile_write(p, 'h04, 32'd900, 0);
      check_profile_write(p, 'h08, 32'h0, 0);
      for (int r = 0; r < 4; r++) begin
        check_profile_write(p, 'h10 + 4 * r, 32'hD555_5555, 0);
        check_profile_write(p, 'h10 + 4 * r, 32'h3FFF_FFFF, 0);
      end
    end
  endtask

  task automatic directed_wstrb();
    check_profile_write(1, 'h04, 32'h0000_1234, 0);
    expect_write(prf(1, 'h04), 32'hAAAA_AA56, 4'b0001, 2'b00);
    expect_read(prf(1, 'h04), 32'h0000_1256, 2'b00);
    expect_write(prf(1, 'h04), 32'hAAAA_78AA, 4'b0010, 2'b00);
    expect_read(prf(1, 'h04), 32'h0000_7856, 2'b00);
    expect_write(prf(1, 'h04), 32'hFFFF_0000, 4'b1100, 2'b00);
    expect_read(prf(1, 'h04), 32'h0000_7856, 2'b00);
    expect_write(prf(1, 'h04), 32'h0000_0000, 4'b0000, 2'b00);
    expect_read(prf(1, 'h04), 32'h0000_7856, 2'b00);
    expect_write(prf(1, 'h14), 32'h1234_5678, 4'b0100, 2'b00);
    expect_read(prf(1, 'h14), 32'h3F34_FFFF, 2'b00);
    expect_write(prf(1, 'h14), 32'h3FFF_FFFF, 4'hF, 2'b00);
    expect_write(prf(1, 'h04), 32'd900, 4'hF, 2'b00);

    // error bits cleared only through byte 0
    expect_write(12'h018, 32'h0, 4'hF, 2'b10);
    expect_write(12'h00C, 32'h0000_0002, 4'b1110, 2'b00);
    expect_read(12'h00C, 32'h2, 2'b00);
    expect_write(12'h00C, 32'h0000_0001, 4'b0001, 2'b00);
    expect_read(12'h00C, 32'h2, 2'b00);
    expect_write(12'h00C, 32'h0000_0002, 4'b0001, 2'b00);
    expect_read(12'h00C, 32'h0, 2'b00);
  endtask

  task automatic directed_counters();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int i = 0; i < 37; i++) begin
      lookup_accepted = (i % 3) != 0;
      result_hit = (i % 5) == 1;
      cpl_valid = (i % 4) == 2;
      cpl_status = status_e'((i / 4) % 9);
      cpl_moves = 16'(i * 1000 + 7);
      next_cycle();
    end
    lookup_accepted = 1'b1;
    result_hit = 1'b1;
    cpl_valid = 1'b1;
    cpl_status = ST_OK;
    cpl_moves = 16'hFFFF;
    // reads taken while the counters step, the model predicts the value
    for (int a = 'h20; a <= 'h30; a += 4) read(12'(a), data, resp);
    lookup_accepted = 1'b0;
    result_hit = 1'b0;
    cpl_valid = 1'b0;
    next_cycle();
    if (model_q.count[0] == 0 || model_q.count[1] == 0 || model_q.count[2] == 0 || model_q.count[3] == 0 ||
        model_q.count[4] == 0) begin
      fail("a counter did not count");
    end
    expect_read(12'h020, model_q.count[0], 2'b00);
    expect_read(12'h030, model_q.count[4], 2'b00);
  endtask

  // write and read offered in one cycle, both must be taken in it
  task automatic write_with_read(input logic [11:0] write_addr, input logic [31:0] data,
                                 input logic [11:0] read_addr, input string what);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = write_addr;
    wdata   = data;
    arvalid = 1'b1;
    araddr  = read_addr;
    @(checked);
    if (!aw_fire || !ar_fire) fail(what);
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    @(checked);
  endtask

  // read and write of one register in one cycle
  task automatic directed_same_cycle();
    logic [31:0] old_budget;
    old_budget = model_q.regs[2][1];
    wstrb = 4'hF;
    bready = 1'b1;
    rready = 1'b1;
    write_with_read(prf(2, 'h04), 32'h0000_0321, prf(2, 'h04),
                    "same-cycle read and write not both taken");
    if (rdata !== old_budget) fail("same-cycle read did not return the old value");
    repeat (4) next_cycle();
    expect_read(prf(2, 'h04), 32'h321, 2'b00);

    // error register, the clear and the read meet
    expect_write(12'h01C, 32'h0, 4'hF, 2'b10);
    write_with_read(12'h00C, 32'h2, 12'h00C, "same-cycle error access not both taken");
    if (rdata !== 32'h2) fail("same-cycle error read did not return the old value");
    next_cycle();
    expect_read(12'h00C, 32'h0, 2'b00);

    // an address error in the cycle of its clear leaves the bit set
    expect_write(12'h01C, 32'h0, 4'hF, 2'b10);
    wstrb  = 4'hF;
    bready = 1'b1;
    rready = 1'b1;
    write_with_read(12'h00C, 32'h3, 12'h018, "error clear and unmapped read not both taken");
    if (rresp !== 2'b10) fail("unmapped read met by an error clear was not refused");
    next_cycle();
    expect_read(12'h00C, 32'h2, 2'b00);
    clear_errors();

    bready = 1'b0;
    rready = 1'b0;
    expect_write(prf(2, 'h04), 32'd900, 4'hF, 2'b00);
  endtask

  // key selects placing encoded words of fields 0 and 1
  task automatic place_words(int p);
    // key words 0 to 4: field 0 words 0 to 3, field 1 word 0
    expect_write(prf(p, 'h10), {2'b00, 6'd36, 6'd35, 6'd34, 6'd33, 6'd32}, 4'hF, 2'b00);
    // key words 5 to 9: field 1 words 1 to 3, field 2 words 0 and 1
    expect_write(prf(p, 'h14), {2'b00, 6'd41, 6'd40, 6'd39, 6'd38, 6'd37}, 4'hF, 2'b00);
  endtask

  task automatic directed_profile_rules();
    // profile 0 over banks 0 to 3 with two fields, CGFE chunk 2 and DIRPE chunk 4
    place_words(0);
    check_profile_write(0, 'h08,
                        (32'(1 | (3 << 1) | (5 << 4)) << 10) | 32'(1 | (5 << 1) | (0 << 4)), 0);
    check_profile_write(0, 'h00, 32'h0000_0301, 0);
    expect_read(prf(0, 'h00), 32'h301, 2'b00);

    // enabled with a rule present in its region
    bank_has_rule = 8'b0000_0100;
    check_profile_write(0, 'h04, 32'd500, 1);
    check_profile_write(0, 'h00, 32'h0000_0000, 1);
    check_profile_write(0, 'h08, 32'h0000_0000, 1);
    for (int r = 0; r < 4; r++) check_profile_write(0, 'h10 + 4 * r, 32'h3FFF_FFFF, 1);
    // a rule outside the region does not count
    bank_has_rule = 8'b0001_0000;
    check_profile_write(0, 'h04, 32'd500, 0);
    bank_has_rule = '0;

    // command in progress
    cmd_busy = 4'b0001;
    check_profile_write(0, 'h04, 32'd600, 1);
    for (int r = 0; r < 4; r++) check_profile_write(0, 'h10 + 4 * r, 32'h3FFF_FFFF, 1);
    cmd_busy = 4'b0010;
    check_profile_write(0, 'h04, 32'd600, 0);
    cmd_busy = '0;

    // first bank above last bank
    check_profile_write(1, 'h00, 32'h0000_0451, 1);
    check_profile_write(1, 'h00, 32'h0000_0450, 0);
    check_profile_write(1, 'h00, 32'h0000_0000, 0);

    // overlap with profile 0 over banks 0 to 3
    check_profile_write(1, 'h00, 32'h0000_0331, 1);
    check_profile_write(1, 'h00, 32'h0000_0521, 1);
    check_profile_write(1, 'h00, 32'h0000_0741, 0);
    // widening an enabled profile onto another
    check_profile_write(0, 'h00, 32'h0000_0401, 1);
    check_profile_write(1, 'h00, 32'h0000_0000, 0);

    // reserved mode on an enabled field, and on a disabled one
    check_profile_write(0, 'h08, 32'h0000_000F, 1);
    check_profile_write(0, 'h08, 32'h0000_000E, 0);
    check_profile_write(2, 'h08, 32'h0000_000F, 0);
    check_profile_write(2, 'h00, 32'h0000_0771, 1);
    check_profile_write(2, 'h08, 32'h0000_0000, 0);
    check_profile_write(2, 'h00, 32'h0000_0771, 0);
    check_profile_write(2, 'h00, 32'h0000_0000, 0);

    // encoded word not placed: DIRPE chunk 4 on field 2 needs words 0 to 3
    check_profile_write(0, 'h08, 32'(1 | (3 << 1)) << 20, 1);
    // prefix on field 2 needs word 0 only, which key word 8 places
    check_profile_write(0, 'h08, 32'(1 | (0 << 1)) << 20, 0);
    // CGFE chunk 2 on field 2 needs word 1, placed by key word 9
    check_profile_write(0, 'h08, 32'(1 | (5 << 1)) << 20, 0);
    // removing the select of an enabled field's word
    check_profile_write(0, 'h14, 32'h3FFF_FFFF, 1);
    // disabling the field first, then the select may go
    check_profile_write(0, 'h08, 32'h0, 0);
    check_profile_write(0, 'h14, 32'h3FFF_FFFF, 0);
    check_profile_write(0, 'h10, 32'h3FFF_FFFF, 0);
    // enabling a profile whose field word is not placed
    check_profile_write(0, 'h00, 32'h0, 0);
    check_profile_write(0, 'h08, 32'h0000_0001, 0);
    check_profile_write(0, 'h00, 32'h0000_0001, 1);
    check_profile_write(0, 'h08, 32'h0000_0000, 0);
    check_profile_write(0, 'h00, 32'h0000_0001, 0);
    check_profile_write(0, 'h00, 32'h0000_0000, 0);
  endtask

  // a profile write waits for older commit changes
  task automatic directed_commit_wait();
    logic [31:0] data;
    logic [1:0] resp;
    int accept_cycle;
    commit_inflight = 1'b1;
    awvalid = 1'b1;
    wvalid = 1'b1;
    awaddr = prf(3, 'h04);
    wdata = 32'd77;
    wstrb = 4'hF;
    bready = 1'b1;
    @(checked);
    if (!aw_fire) fail("profile write not taken");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    // the status register shows the waiting write
    read(12'h008, data, resp);
    if (!data[4]) fail("STATUS bit 4 low while a profile write waits");
    repeat (10) begin
      @(checked);
      if (bvalid) fail("write response while commit changes are in flight");
      if (dut_image(3, 1) !== 32'd900) fail("profile changed while commit changes in flight");
      next_cycle();
    end
    commit_inflight = 1'b0;
    @(checked);
    next_cycle();
    @(checked);
    if (!b_fire || bresp !== 2'b00) fail("write response missing after the commit changes");
    next_cycle();
    bready = 1'b0;
    expect_read(prf(3, 'h04), 32'd77, 2'b00);
    expect_read(12'h008, 32'h0, 2'b00);
  endtask

  // start a profile write held by commit_inflight, release it in a known cycle
  task automatic held_write(int p, int offset, logic [31:0] data, int busy_from, bit refuse);
    awvalid = 1'b1;
    wvalid = 1'b1;
    awaddr = prf(p, offset);
    wdata = data;
    wstrb = 4'hF;
    bready = 1'b1;
    commit_inflight = 1'b1;
    @(checked);
    if (!aw_fire) fail("held write not taken");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (3) next_cycle();
    // cycle e is the one in which commit_inflight falls
    for (int offset_cycle = -2; offset_cycle <= 3; offset_cycle++) begin
      if (offset_cycle == 0) commit_inflight = 1'b0;
      if (offset_cycle == busy_from) cmd_busy[p] = 1'b1;
      @(checked);
      if (offset_cycle == 0 && !last_effect) fail("write did not take effect when expected");
      if (offset_cycle == 1) begin
        if (!b_fire || bresp !== (refuse ? 2'b10 : 2'b00)) begin
          fail($sformatf("header meeting write, busy from %0d: response %b", busy_from, bresp));
        end
      end
      next_cycle();
    end
    cmd_busy = '0;
    bready   = 1'b0;
    if (refuse) clear_errors();
  endtask

  task automatic directed_header_meeting();
    // header in the cycle of the effect: busy rises combinationally, command wins
    held_write(2, 'h04, 32'd111, 0, 1);
    // header one cycle before the effect: the command is in progress
    held_write(2, 'h04, 32'd222, -1, 1);
    // header one cycle after the effect: the write has landed
    held_write(2, 'h04, 32'd333, 1, 0);
    expect_read(prf(2, 'h04), 32'd333, 2'b00);
    expect_write(prf(2, 'h04), 32'd900, 4'hF, 2'b00);
  endtask

  // reset during a waiting profile write and during a read response
  task automatic directed_reset();
    logic [1:0] resp;
    commit_inflight = 1'b1;
    awvalid = 1'b1;
    wvalid = 1'b1;
    awaddr = prf(1, 'h04);
    wdata = 32'd5;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = 12'h008;
    @(checked);
    if (!aw_fire || !ar_fire) fail("accesses before reset not taken");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    next_cycle();
    #2;
    rst_n = 1'b0;
    #1;
    if (awready || wready || arready || bvalid || rvalid) fail("outputs active in reset");
    // offer transfers during reset, none may be taken
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = prf(1, 'h04);
    araddr  = 12'h000;
    repeat (3) next_cycle();
    commit_inflight = 1'b0;
    // release between edges, the next cycle is the first out of reset
    #2;
    rst_n = 1'b1;
    @(checked);
    if (!aw_fire || !ar_fire) fail("access in the first cycle after reset not taken");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b1;
    bready  = 1'b1;
    @(checked);
    if (!r_fire || rdata !== 32'h494C_4131) fail("read after reset returned the wrong value");
    next_cycle();
    @(checked);
    if (!b_fire) fail("write after reset not answered");
    next_cycle();
    rready = 1'b0;
    bready = 1'b0;
    expect_read(prf(1, 'h04), 32'd5, 2'b00);
    write(prf(1, 'h04), 32'd900, 4'hF, resp);
  endtask

  // random traffic on every channel
  logic [11:0] random_addrs[] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h020,
      12'h024,
      12'h028,
      12'h02C,
      12'h030,
      12'h034,
      12'h0F0,
      12'h100,
      12'h104,
      12'h108,
      12'h10C,
      12'h110,
      12'h114,
      12'h118,
      12'h11C,
      12'h120,
      12'h124,
      12'h128,
      12'h130,
      12'h134,
      12'h140,
      12'h144,
      12'h148,
      12'h150,
      12'h154,
      12'h160,
      12'h164,
      12'h168,
      12'h170,
      12'h17C,
      12'h180,
      12'hFFC
  };

  function automatic logic [31:0] random_data(logic [11:0] addr);
    int kind;
    logic [31:0] value;
    kind  = classify(addr);
    value = $urandom;
    if (kind >= 0 && kind % 8 == 0) begin
      // mostly small regions, sometimes enabled
      value = 32'($urandom_range(0, 1)) | (32'($urandom_range(0, 7)) << 4) |
          (32'($urandom_range(0, 7)) << 8);
    end else if (kind >= 0 && kind % 8 == 2) begin
      value = '0;
      for (int f = 0; f < 3; f++) begin
        value |= (32'($urandom_range(0, 1)) | (32'($urandom_range(0, 7)) << 1) |
                  (32'($urandom_range(0, 31)) << 4)) << (10 * f);
      end
    end else if (kind >= 0 && kind % 8 >= 3) begin
      value = '0;
      for (int i = 0; i < 5; i++) value |= 32'($urandom_range(30, 47)) << (6 * i);
    end
    return value;
  endfunction

  // commit_inflight is either random or follows the arbiter: a commit change offered in most cycles
  // is accepted only while no profile write waits, and is in flight for the eight cycles after that
  task automatic random_traffic(int cycles, bit arbiter);
    int remaining;
    int window;
    int wait_run;
    remaining = cycles;
    window = 0;
    wait_run = 0;
    while (remaining > 0) begin
      // write channel holds its request until taken
      if (!awvalid || aw_fire) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
        if ($urandom_range(0, 3) == 0) begin
          awaddr = random_addrs[$urandom_range(0, random_addrs.size()-1)] |
              12'($urandom_range(0, 3));
          wdata = random_data(awaddr);
          wstrb = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
          awvalid = 1'b1;
          wvalid = ($urandom_range(0, 4) != 0);
        end
      end else if (!wvalid) begin
        wvalid = 1'($urandom_range(0, 1));
      end
      if (!arvalid || ar_fire) begin
        arvalid = $urandom_range(0, 2) == 0;
        araddr = random_addrs[$urandom_range(0, random_addrs.size()-1)] | 12'($urandom_range(0, 3));
      end
      bready = $urandom_range(0, 3) != 0;
      rready = $urandom_range(0, 3) != 0;
      if (arbiter) begin
        commit_inflight = window != 0;
        if ($urandom_range(0, 9) != 0 && !write_waiting) window = 8;
        else if (window != 0) window--;
      end else begin
        commit_inflight = $urandom_range(0, 2) == 0;
      end
      cmd_busy = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'h0;
      bank_has_rule = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'h0;
      occupied = 14'($urandom);
      lookup_accepted = 1'($urandom_range(0, 1));
      result_hit = 1'($urandom_range(0, 1));
      cpl_valid = $urandom_range(0, 7) == 0;
      cpl_status = status_e'($urandom_range(0, 8));
      cpl_moves = 16'($urandom);
      @(checked);
      if (arbiter) begin
        // taken in cycle t, the write takes effect by cycle t + 9 and waits nine cycles at most
        wait_run = model_q.pending ? wait_run + 1 : 0;
        if (wait_run > 9) fail($sformatf("profile write waited %0d cycles", wait_run));
        if (wait_run > longest_wait) longest_wait = wait_run;
      end
      next_cycle();
      remaining--;
    end
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b1;
    rready = 1'b1;
    commit_inflight = 1'b0;
    cmd_busy = '0;
    bank_has_rule = '0;
    lookup_accepted = 1'b0;
    result_hit = 1'b0;
    cpl_valid = 1'b0;
    repeat (8) next_cycle();
    bready = 1'b0;
    rready = 1'b0;
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($urandom(seed));
    model_reset();
    for (int i = 0; i < NUM_REASONS; i++) reason_hits[i] = 0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    next_cycle();

    directed_reset_values();
    directed_access_types();
    directed_wstrb();
    directed_counters();
    directed_same_cycle();
    directed_profile_rules();
    directed_commit_wait();
    directed_header_meeting();
    directed_reset();
    random_traffic(RANDOM_CYCLES, 1'b0);
    longest_wait = 0;
    random_traffic(RANDOM_CYCLES / 2, 1'b1);

    for (int i = 1; i < NUM_REASONS; i++) begin
      if (reason_hits[i] == 0) fail($sformatf("refusal reason %0d never exercised", i));
    end
    if (applied_writes == 0 || effect_cycles_waited == 0) fail("profile writes not exercised");
    if (longest_wait != 9) fail($sformatf("longest wait under commit changes %0d cycles", longest_wait));
    $display(
        "tb_reg_block: %0d cycles checked, %0d profile writes applied, refusals %0d %0d %0d %0d %0d %0d",
        checks, applied_writes, reason_hits[1], reason_hits[2], reason_hits[3], reason_hits[4],
        reason_hits[5], reason_hits[6]);
    $display("tb_reg_block: longest profile write wait under commit changes %0d cycles", longest_wait);
    $display("PASS reg_block");
    $finish;
  end

endmodule
