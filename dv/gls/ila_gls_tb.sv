`timescale 1ps / 1ps

module ila_gls_tb;

  localparam integer ClockPs = 2222;
  localparam integer LookupLatency = 14;
  localparam integer ResetCycles = 4;
  localparam integer WaitLimit = 20000;
  localparam integer CycleLimit = 400000;
  localparam integer MaxLookups = 4096;
  localparam integer MaxCommands = 512;
  localparam integer MaxBeats = 8;

  // clock
  reg clk = 1'b0;
  always #(ClockPs / 2) clk = ~clk;

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // dut ports
  reg          rst_ni = 1'b1;
  reg          lookup_tvalid = 1'b0;
  wire         lookup_tready;
  reg  [511:0] lookup_tdata = 512'd0;
  reg  [ 33:0] lookup_tuser = 34'd0;
  wire         result_tvalid;
  reg          result_tready = 1'b1;
  wire [127:0] result_tdata;
  reg          cmd_tvalid = 1'b0;
  wire         cmd_tready;
  reg  [127:0] cmd_tdata = 128'd0;
  reg          cmd_tlast = 1'b0;
  wire         cpl_tvalid;
  reg          cpl_tready = 1'b1;
  wire [127:0] cpl_tdata;
  wire         cpl_tlast;
  reg          awvalid = 1'b0;
  wire         awready;
  reg  [ 11:0] awaddr = 12'd0;
  reg          wvalid = 1'b0;
  wire         wready;
  reg  [ 31:0] wdata = 32'd0;
  reg  [  3:0] wstrb = 4'd0;
  wire         bvalid;
  reg          bready = 1'b1;
  wire [  1:0] bresp;
  reg          arvalid = 1'b0;
  wire         arready;
  reg  [ 11:0] araddr = 12'd0;
  wire         rvalid;
  reg          rready = 1'b1;
  wire [ 31:0] rdata;
  wire [  1:0] rresp;

  ila_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .lookup_tvalid_i(lookup_tvalid),
      .lookup_tready_o(lookup_tready),
      .lookup_tdata_i (lookup_tdata),
      .lookup_tuser_i (lookup_tuser),
      .result_tvalid_o(result_tvalid),
      .result_tready_i(result_tready),
      .result_tdata_o (result_tdata),
      .cmd_tvalid_i   (cmd_tvalid),
      .cmd_tready_o   (cmd_tready),
      .cmd_tdata_i    (cmd_tdata),
      .cmd_tlast_i    (cmd_tlast),
      .cpl_tvalid_o   (cpl_tvalid),
      .cpl_tready_i   (cpl_tready),
      .cpl_tdata_o    (cpl_tdata),
      .cpl_tlast_o    (cpl_tlast),
      .axil_awvalid_i (awvalid),
      .axil_awready_o (awready),
      .axil_awaddr_i  (awaddr),
      .axil_awprot_i  (3'b000),
      .axil_wvalid_i  (wvalid),
      .axil_wready_o  (wready),
      .axil_wdata_i   (wdata),
      .axil_wstrb_i   (wstrb),
      .axil_bvalid_o  (bvalid),
      .axil_bready_i  (bready),
      .axil_bresp_o   (bresp),
      .axil_arvalid_i (arvalid),
      .axil_arready_o (arready),
      .axil_araddr_i  (araddr),
      .axil_arprot_i  (3'b000),
      .axil_rvalid_o  (rvalid),
      .axil_rready_i  (rready),
      .axil_rdata_o   (rdata),
      .axil_rresp_o   (rresp)
  );

  // scoreboard
  integer errors = 0;
  reg [127:0] result_expected[MaxLookups];
  integer accept_cycle[MaxLookups];
  integer lookups_issued = 0;
  integer lookups_checked = 0;
  reg [127:0] cpl_expected[MaxCommands];
  integer cpls_expected = 0;
  integer cpls_checked = 0;
  integer case_line = 0;

  task automatic fail(input [8*200:1] message);
    begin
      errors = errors + 1;
      $display("ERROR cycle %0d, case line %0d: %0s", cycle, case_line, message);
      if (errors >= 10) begin
        $display("FAIL gls (too many errors)");
        $finish;
      end
    end
  endtask

  // control outputs, low in reset and known after it
  reg checking = 1'b0;
  reg in_reset = 1'b0;
  wire [8:0] control = {
    lookup_tready, cmd_tready, awready, wready, arready, result_tvalid, cpl_tvalid, bvalid, rvalid
  };
  always @(negedge clk) begin
    #2;
    if (checking && in_reset && control !== 9'd0) begin
      fail("a ready or valid output is not low in reset");
      $display("  ready and valid outputs %b", control);
    end
    if (checking && !in_reset && ^control === 1'bx) begin
      fail("a ready or valid output is unknown");
      $display("  ready and valid outputs %b", control);
    end
  end

  // results, checked in order with the lookup latency
  always @(negedge clk) begin
    #2;
    if (checking && !in_reset && result_tvalid === 1'b1) begin
      if (lookups_checked >= lookups_issued) begin
        fail("result without an outstanding lookup");
      end else begin
        if (result_tdata !== result_expected[lookups_checked]) begin
          fail("result differs from the model");
          $display("  lookup %0d expected %032h observed %032h", lookups_checked,
                   result_expected[lookups_checked], result_tdata);
        end
        if (cycle + 1 - accept_cycle[lookups_checked] != LookupLatency) begin
          fail("lookup latency differs from the specification");
          $display("  lookup %0d took %0d cycles", lookups_checked,
                   cycle + 1 - accept_cycle[lookups_checked]);
        end
        lookups_checked = lookups_checked + 1;
      end
    end
  end

  // completions, in command order
  always @(negedge clk) begin
    #2;
    if (checking && !in_reset && cpl_tvalid === 1'b1) begin
      if (cpls_checked >= cpls_expected) begin
        fail("completion without an outstanding command");
      end else begin
        if (cpl_tdata !== cpl_expected[cpls_checked] || cpl_tlast !== 1'b1) begin
          fail("completion differs from the model");
          $display("  command %0d expected %032h observed %032h last %b", cpls_checked,
                   cpl_expected[cpls_checked], cpl_tdata, cpl_tlast);
        end
        cpls_checked = cpls_checked + 1;
      end
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (cycle >= CycleLimit) begin
      $display("FAIL gls (cycle watchdog at %0d cycles)", CycleLimit);
      $finish;
    end
  end

  // Drivers change inputs just after a falling edge and read a ready a little later, so a
  // transfer is known before the rising edge that makes it.
  task automatic wait_ready(input integer which, output integer accepted);
    integer waited;
    begin
      waited = 0;
      #1;
      while ((which == 0 && lookup_tready !== 1'b1) || (which == 1 && cmd_tready !== 1'b1)) begin
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("ready never came");
          $finish;
        end
        @(negedge clk);
        #1;
      end
      accepted = cycle + 1;
      @(negedge clk);
    end
  endtask

  task automatic lookup(input [1:0] profile, input [31:0] tag, input [511:0] fields,
                        input [127:0] expected);
    integer accepted;
    begin
      lookup_tvalid = 1'b1;
      lookup_tdata = fields;
      lookup_tuser = {profile, tag};
      result_expected[lookups_issued] = expected;
      wait_ready(0, accepted);
      accept_cycle[lookups_issued] = accepted;
      lookups_issued = lookups_issued + 1;
      lookup_tvalid = 1'b0;
    end
  endtask

  task automatic command_beat(input [127:0] beat, input last);
    integer accepted;
    begin
      cmd_tvalid = 1'b1;
      cmd_tdata  = beat;
      cmd_tlast  = last;
      wait_ready(1, accepted);
      cmd_tvalid = 1'b0;
      cmd_tlast  = 1'b0;
    end
  endtask

  task automatic register_write(input [11:0] address, input [31:0] data, input [3:0] strobe,
                                input [1:0] response);
    integer waited;
    reg address_taken;
    reg data_taken;
    begin
      awvalid = 1'b1;
      awaddr  = address;
      wvalid  = 1'b1;
      wdata   = data;
      wstrb   = strobe;
      waited  = 0;
      #1;
      while (awvalid || wvalid) begin
        address_taken = awvalid && awready === 1'b1;
        data_taken = wvalid && wready === 1'b1;
        @(negedge clk);
        if (address_taken) awvalid = 1'b0;
        if (data_taken) wvalid = 1'b0;
        #1;
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("register write address or data never accepted");
          $finish;
        end
      end
      while (bvalid !== 1'b1) begin
        @(negedge clk);
        #1;
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("register write response never came");
          $finish;
        end
      end
      if (bresp !== response) begin
        fail("register write response differs from the model");
        $display("  address %03h expected %0d observed %b", address, response, bresp);
      end
      @(negedge clk);
    end
  endtask

  task automatic register_read(input [11:0] address, input [31:0] data, input [1:0] response);
    integer waited;
    begin
      arvalid = 1'b1;
      araddr  = address;
      waited  = 0;
      #1;
      while (arready !== 1'b1) begin
        @(negedge clk);
        #1;
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("register read address never accepted");
          $finish;
        end
      end
      @(negedge clk);
      arvalid = 1'b0;
      #1;
      while (rvalid !== 1'b1) begin
        @(negedge clk);
        #1;
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("register read data never came");
          $finish;
        end
      end
      if (rdata !== data || rresp !== response) begin
        fail("register read differs from the model");
        $display("  address %03h expected %08h/%0d observed %08h/%b", address, data, response,
                 rdata, rresp);
      end
      @(negedge clk);
    end
  endtask

  task automatic drain;
    integer waited;
    begin
      waited = 0;
      while (lookups_checked < lookups_issued || cpls_checked < cpls_expected) begin
        @(negedge clk);
        waited = waited + 1;
        if (waited > WaitLimit) begin
          fail("results or completions missing");
          $display("  lookups %0d of %0d, completions %0d of %0d", lookups_checked, lookups_issued,
                   cpls_checked, cpls_expected);
          $finish;
        end
      end
      #2;
    end
  endtask

  // case file
  integer file;
  integer status;
  reg [8*16:1] word;
  reg [8*4096:1] rest;
  reg [511:0] fields;
  reg [127:0] beats[MaxBeats];
  reg [127:0] expected;
  reg [31:0] address;
  reg [31:0] data;
  reg [31:0] strobe;
  reg [31:0] response;
  reg [31:0] profile;
  reg [31:0] tag;
  integer count;
  integer steps;
  integer version;
  integer beat;
  reg [8*512:1] case_name;
  reg done;

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("FAIL gls (no +case= file)");
      $finish;
    end
    file = $fopen(case_name, "r");
    if (file == 0) begin
      $display("FAIL gls (cannot open the case file)");
      $finish;
    end

    // power up from X, reset before the first clock edge
    #1;
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    #1;
    checking = 1'b1;
    repeat (ResetCycles) @(negedge clk);
    rst_ni = 1'b1;
    @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    in_reset = 1'b0;

    done = 1'b0;
    while (!done) begin
      status = $fscanf(file, "%s", word);
      case_line = case_line + 1;
      if (status != 1) begin
        fail("case file ends without an end record");
        done = 1'b1;
      end else if (word == "#") begin
        status = $fgets(rest, file);
      end else if (word == "cfg") begin
        status = $fscanf(file, "%h %h %h %h", address, data, strobe, response);
        register_write(address[11:0], data, strobe[3:0], response[1:0]);
      end else if (word == "rd") begin
        status = $fscanf(file, "%h %h %h", address, data, response);
        register_read(address[11:0], data, response[1:0]);
      end else if (word == "cmd") begin
        status = $fscanf(file, "%d", count);
        if (count < 1 || count > MaxBeats) fail("command beat count out of range");
        for (beat = 0; beat < count; beat = beat + 1) begin
          status = $fscanf(file, "%h", beats[beat]);
        end
        status = $fscanf(file, "%s %h", word, expected);
        case_line = case_line + 1;
        if (word != "cpl") fail("command without its completion record");
        cpl_expected[cpls_expected] = expected;
        cpls_expected = cpls_expected + 1;
        for (beat = 0; beat < count; beat = beat + 1) begin
          command_beat(beats[beat], beat == count - 1);
        end
      end else if (word == "lkp") begin
        status = $fscanf(file, "%h %h %h", profile, tag, fields);
        status = $fscanf(file, "%s %d %d %h", word, steps, version, expected);
        case_line = case_line + 1;
        if (word != "exp" || steps != 1) fail("lookup without a single expected result");
        lookup(profile[1:0], tag, fields, expected);
      end else if (word == "sync") begin
        drain;
      end else if (word == "end") begin
        drain;
        done = 1'b1;
      end else begin
        fail("record not supported by the gate-level testbench");
        done = 1'b1;
      end
    end

    repeat (LookupLatency + 4) @(negedge clk);
    if (errors == 0 && lookups_issued > 0 && lookups_checked == lookups_issued &&
        cpls_checked == cpls_expected) begin
      $display("%0d lookups, %0d commands, %0d cycles", lookups_issued, cpls_expected, cycle);
      $display("PASS gls");
    end else begin
      $display("FAIL gls (%0d errors, %0d of %0d results, %0d of %0d completions)", errors,
               lookups_checked, lookups_issued, cpls_checked, cpls_expected);
    end
    $finish;
  end

endmodule
