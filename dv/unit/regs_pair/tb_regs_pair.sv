module tb_regs_pair;
  import ila_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 5_000;
  localparam int unsigned ENGINE_DELAY = 3;
  localparam int PROFILE = 1;
  localparam logic [11:0] CTRL_ADDR = 12'h120;
  localparam logic [11:0] BUDGET_ADDR = 12'h124;
  localparam logic [11:0] ERROR_ADDR = 12'h00C;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cmd_tvalid = 1'b0;
  logic cmd_tready;
  logic [CMD_W-1:0] cmd_tdata = '0;
  logic cmd_valid;
  cmd_t cmd;
  logic cpl_valid = 1'b0;
  logic cpl_ready;
  cpl_t cpl = '0;
  logic cpl_tvalid;
  logic [CMD_W-1:0] cpl_tdata;
  logic cpl_tlast;
  logic [NUM_PROFILES-1:0] busy;
  logic stat_cpl_valid;
  status_e stat_cpl_status;
  logic [COUNT_W-1:0] stat_cpl_moves;
  profile_t [NUM_PROFILES-1:0] profiles;

  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic bvalid;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic commit_inflight = 1'b0;

  int cycle;
  int cpl_due;
  bit header_fire;
  bit cmd_fire;
  bit cpl_push;
  int commands;
  cmd_t last_cmd;
  event checked;

  always #5 clk = ~clk;

  ila_cmd_if u_cmd_if (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_tvalid_i     (cmd_tvalid),
      .cmd_tready_o     (cmd_tready),
      .cmd_tdata_i      (cmd_tdata),
      .cmd_tlast_i      (1'b1),
      .profiles_i       (profiles),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (1'b1),
      .cmd_o            (cmd),
      .cpl_valid_i      (cpl_valid),
      .cpl_ready_o      (cpl_ready),
      .cpl_i            (cpl),
      .cpl_tvalid_o     (cpl_tvalid),
      .cpl_tready_i     (1'b1),
      .cpl_tdata_o      (cpl_tdata),
      .cpl_tlast_o      (cpl_tlast),
      .busy_o           (busy),
      .stat_cpl_valid_o (stat_cpl_valid),
      .stat_cpl_status_o(stat_cpl_status),
      .stat_cpl_moves_o (stat_cpl_moves)
  );

  ila_reg_block u_reg_block (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .axil_awvalid_i   (awvalid),
      .axil_awready_o   (awready),
      .axil_awaddr_i    (awaddr),
      .axil_awprot_i    (3'b000),
      .axil_wvalid_i    (wvalid),
      .axil_wready_o    (wready),
      .axil_wdata_i     (wdata),
      .axil_wstrb_i     (4'hF),
      .axil_bvalid_o    (bvalid),
      .axil_bready_i    (1'b1),
      .axil_bresp_o     (bresp),
      .axil_arvalid_i   (arvalid),
      .axil_arready_o   (arready),
      .axil_araddr_i    (araddr),
      .axil_arprot_i    (3'b000),
      .axil_rvalid_o    (rvalid),
      .axil_rready_i    (1'b1),
      .axil_rdata_o     (rdata),
      .axil_rresp_o     (rresp),
      .profiles_o       (profiles),
      .cmd_busy_i       (busy),
      .bank_has_rule_i  ('0),
      .commit_inflight_i(commit_inflight),
      .write_waiting_o  (),
      .occupied_i       ('0),
      .lookup_accepted_i(1'b0),
      .result_hit_i     (1'b0),
      .cpl_valid_i      (stat_cpl_valid),
      .cpl_status_i     (stat_cpl_status),
      .cpl_moves_i      (stat_cpl_moves)
  );

  task automatic fail(string what);
    $fatal(1, "tb_regs_pair: cycle %0d: %s", cycle, what);
  endtask

  // observe at the falling edge
  always @(negedge clk) begin
    header_fire = cmd_tvalid && cmd_tready;
    cmd_fire = cmd_valid;
    cpl_push = cpl_valid && cpl_ready;
    if (cmd_fire) begin
      last_cmd = cmd;
      commands++;
    end
    ->checked;
  end

  // update engine stand-in, one completion a few cycles after each command
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    #1;
    if (cpl_push) cpl_valid = 1'b0;
    if (cmd_fire) cpl_due = cycle + ENGINE_DELAY;
    if (cpl_due != 0 && cycle >= cpl_due) begin
      cpl = '0;
      cpl.opcode = last_cmd.raw_opcode;
      cpl.status = last_cmd.status;
      cpl.profile = last_cmd.profile;
      cpl.rule = last_cmd.rule;
      cpl_valid = 1'b1;
      cpl_due = 0;
    end
  end

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp);
    int waited;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    awaddr  = addr;
    wdata   = data;
    waited  = 0;
    do begin
      @(checked);
      if (++waited > 50) fail("write not taken");
    end while (!awready);
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    waited  = 0;
    while (!bvalid) begin
      @(checked);
      if (++waited > 50) fail("write not answered");
    end
    resp = bresp;
    next_cycle();
  endtask

  task automatic read(logic [11:0] addr, output logic [31:0] data);
    arvalid = 1'b1;
    araddr  = addr;
    @(checked);
    if (!arready) fail("read not taken");
    next_cycle();
    arvalid = 1'b0;
    @(checked);
    if (!rvalid) fail("read not answered");
    data = rdata;
    next_cycle();
  endtask

  // a budget write released in cycle e meets a delete header for the profile in cycle e + offset
  task automatic meet(int offset, logic [15:0] budget, bit refused);
    logic [15:0] old_budget;
    int commands_before;
    logic [1:0] resp;
    logic [31:0] data;
    cmd_header_t header;
    old_budget = profiles[PROFILE].budget;
    commands_before = commands;
    header = '0;
    header.opcode = OP_DELETE;
    header.profile = PROFILE_W'(PROFILE);
    header.rule = 13'd2048;

    commit_inflight = 1'b1;
    awvalid = 1'b1;
    wvalid = 1'b1;
    awaddr = BUDGET_ADDR;
    wdata = 32'(budget);
    @(checked);
    if (!awready) fail("profile write not taken");
    next_cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (3) next_cycle();

    for (int step = -2; step <= 2; step++) begin
      if (step == 0) commit_inflight = 1'b0;
      cmd_tvalid = step == offset;
      cmd_tdata  = CMD_W'(header);
      @(checked);
      if (step == offset && !header_fire) fail("header not taken in its cycle");
      if (step == 1) begin
        if (!bvalid) fail("no write response after the effect cycle");
        resp = bresp;
      end
      next_cycle();
    end
    cmd_tvalid = 1'b0;

    while (commands == commands_before) @(checked);
    if (resp !== (refused ? 2'b10 : 2'b00)) begin
      fail($sformatf("header at %0d: write response %b", offset, resp));
    end
    if (refused && last_cmd.snapshot.budget !== old_budget) fail("snapshot lost the old settings");
    if (!refused && last_cmd.snapshot.budget !== budget) fail("snapshot missed the new settings");
    if (last_cmd.status !== ST_OK) fail("command status");
    if (profiles[PROFILE].budget !== (refused ? old_budget : budget)) fail("budget register");
    while (busy != '0) next_cycle();
    read(ERROR_ADDR, data);
    if (data[0] !== refused) fail("ERROR.PROFILE");
    if (refused) write(ERROR_ADDR, 32'h1, resp);
  endtask

  initial begin
    logic [1:0] resp;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    next_cycle();

    // profile 1 over bank 2, no range fields
    write(CTRL_ADDR, 32'h0000_0221, resp);
    if (resp !== 2'b00) fail("profile enable refused");

    meet(0, 16'd100, 1);
    meet(-1, 16'd101, 1);
    meet(1, 16'd102, 0);
    meet(2, 16'd103, 0);

    $display("PASS regs_pair");
    $finish;
  end

endmodule
