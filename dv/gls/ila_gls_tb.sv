`timescale 1ps / 1ps

module ila_gls_tb;

  localparam integer ClockPs = 2222;
  localparam integer LookupLatency = 14;
  localparam integer OutstandingLimit = LookupLatency + 1;
  localparam integer WriteSpacing = 16;
  localparam integer CommandLimit = 4;
  localparam integer ResetCycles = 4;
  localparam integer WaitLimit = 2000;
  localparam integer QuietLimit = 2000;
  localparam integer CycleLimitDefault = 20000;
  localparam integer MaxLookups = 2048;
  localparam integer MaxSteps = 16384;
  localparam integer MaxCommands = 256;
  localparam integer MaxBeats = 8;
  localparam integer MaxBeatsTotal = MaxCommands * MaxBeats;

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

  integer errors = 0;
  integer case_line = 0;
  integer cycle_limit = CycleLimitDefault;
  reg verbose = 1'b0;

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

  // lookups in case order, each with its expected results as a step function of the version
  reg     [  1:0] lookup_profile_q[MaxLookups];
  reg     [ 31:0] lookup_tag_q    [MaxLookups];
  reg     [511:0] lookup_fields_q [MaxLookups];
  integer         lookup_stall_q  [MaxLookups];
  integer         lookup_line_q   [MaxLookups];
  integer         step_first      [MaxLookups];
  integer         step_count      [MaxLookups];
  integer         accept_cycle    [MaxLookups];
  integer         version_low     [MaxLookups];
  integer         version_high    [MaxLookups];
  reg     [ 63:0] step_position   [  MaxSteps];
  reg     [127:0] step_result     [  MaxSteps];
  integer         steps_stored = 0;
  integer         lookups_queued = 0;
  integer         lookups_accepted = 0;
  integer         lookups_done = 0;

  // commands in case order
  reg     [127:0] beat_q          [MaxBeatsTotal];
  integer         beat_first      [MaxCommands];
  integer         beat_count      [MaxCommands];
  integer         hold_q          [MaxCommands];
  reg     [127:0] cpl_expected    [MaxCommands];
  integer         cpl_line        [MaxCommands];
  integer         beats_stored = 0;
  integer         cmds_queued = 0;
  integer         cmds_sent = 0;
  integer         cmd_beat = 0;
  integer         cpls_done = 0;

  // versions: a command or a reset in case order each make one
  integer         versions = 0;
  integer         hdr_count = 0;
  integer         cpl_offered = 0;
  reg             cpl_counted = 1'b0;
  reg             in_packet = 1'b0;
  integer         cmds_in_progress = 0;
  reg     [ 63:0] last_position = 64'd0;

  // port state
  reg             checking = 1'b0;
  reg             in_reset = 1'b0;
  integer         lookup_shown = -1;
  integer         cmd_shown = -1;
  integer         result_stall_end = 0;
  integer         cpl_hold_end = 0;
  integer         last_result_move = -1000;
  integer         last_write_slot = -1000;
  reg             result_waiting = 1'b0;
  reg     [127:0] result_held = 128'd0;
  reg             cpl_waiting = 1'b0;
  reg     [127:0] cpl_held = 128'd0;
  integer         quiet = 0;

  // run totals
  integer         results_checked = 0;
  integer         results_late = 0;
  integer         latency_longest = 0;
  integer         results_open = 0;
  integer         results_either = 0;
  integer         results_changed = 0;
  integer         results_between = 0;
  integer         limit_cycles = 0;
  integer         write_cycles = 0;
  integer         stall_records = 0;
  integer         hold_records = 0;
  integer         resets = 0;
  integer         dropped_lookups = 0;
  integer         dropped_commands = 0;
  integer         shared_lookups = 0;
  integer         registers_checked = 0;

  wire    [  8:0] control = {
    lookup_tready, cmd_tready, awready, wready, arready, result_tvalid, cpl_tvalid, bvalid, rvalid
  };

  // step function of one lookup. A position {v, 0} is version v, and {v, j} the state after the first
  // j commit changes of command v + 1 while more are to come.
  function automatic integer first_above(input integer lookup, input [63:0] position);
    integer index;
    begin
      index = 0;
      while (index < step_count[lookup] && step_position[step_first[lookup]+index] <= position)
        index = index + 1;
      first_above = index;
    end
  endfunction

  function automatic [127:0] result_at(input integer lookup, input [63:0] position);
    integer index;
    begin
      index = first_above(lookup, position);
      result_at = step_result[step_first[lookup]+(index == 0 ? 0 : index - 1)];
    end
  endfunction

  function automatic [63:0] version_position(input integer version);
    version_position = {version[31:0], 32'd0};
  endfunction

  // Take the lowest position of the lookup's window that gives the result, never below the last one.
  // The positions of a correct design never descend, so this choice cannot reject it.
  task automatic check_result(input integer lookup, input [127:0] seen);
    reg     [63:0] start;
    reg     [63:0] limit;
    reg     [63:0] chosen;
    reg            found;
    integer        index;
    begin
      found = 1'b0;
      chosen = 64'd0;
      start = version_position(version_low[lookup]) > last_position ? version_position(version_low[lookup]) :
          last_position;
      limit = version_position(version_high[lookup]);
      if (start <= limit) begin
        index = first_above(lookup, start);
        if (result_at(lookup, start) === seen) begin
          found  = 1'b1;
          chosen = start;
        end
        while (!found && index < step_count[lookup] && step_position[step_first[lookup]+index] <= limit) begin
          if (step_result[step_first[lookup]+index] === seen) begin
            found  = 1'b1;
            chosen = step_position[step_first[lookup]+index];
          end
          index = index + 1;
        end
      end
      if (!found) begin
        fail("result differs from every result the model allows");
        $display("  lookup on case line %0d, tag %08h, accepted in cycle %0d at versions %0d to %0d,",
                 lookup_line_q[lookup], lookup_tag_q[lookup], accept_cycle[lookup],
                 version_low[lookup], version_high[lookup]);
        $display("  not below version %0d change %0d, observed %032h, allowed steps:", last_position[63:32],
                 last_position[31:0], seen);
        for (index = 0; index < step_count[lookup]; index = index + 1)
          $display("    version %0d change %0d %032h", step_position[step_first[lookup]+index][63:32],
                   step_position[step_first[lookup]+index][31:0], step_result[step_first[lookup]+index]);
      end else begin
        last_position = chosen;
        if (version_low[lookup] != version_high[lookup]) results_open = results_open + 1;
        if (result_at(lookup, version_position(version_low[lookup])) !==
            result_at(lookup, version_position(version_high[lookup])))
          results_either = results_either + 1;
        if (result_at(lookup, version_position(version_low[lookup])) !== seen)
          results_changed = results_changed + 1;
        if (chosen[31:0] != 0 && result_at(lookup, {chosen[63:32], 32'd0}) !== seen &&
            result_at(lookup, {chosen[63:32] + 32'd1, 32'd0}) !== seen)
          results_between = results_between + 1;
      end
    end
  endtask

  // a case-file position token, v or v.j, where v.j is the state after change j of command v
  task automatic parse_position(input [8*24:1] text, output [63:0] position, output ok);
    integer index;
    reg [7:0] letter;
    reg [31:0] version;
    reg [31:0] change;
    reg dotted;
    reg digits;
    begin
      version = 0;
      change  = 0;
      dotted  = 1'b0;
      digits  = 1'b0;
      ok      = 1'b1;
      for (index = 24; index >= 1; index = index - 1) begin
        letter = text[8*index-:8];
        if (letter == "." && digits && !dotted) begin
          dotted = 1'b1;
          digits = 1'b0;
        end else if (letter >= "0" && letter <= "9") begin
          digits = 1'b1;
          if (dotted) change = change * 10 + 32'(letter - "0");
          else version = version * 10 + 32'(letter - "0");
        end else if (letter != 8'd0) begin
          ok = 1'b0;
        end
      end
      if (!digits || (dotted && (version == 0 || change == 0))) ok = 1'b0;
      position = dotted ? {version - 32'd1, change} : {version, 32'd0};
    end
  endtask

  // Drivers change inputs just after a falling edge and the monitor reads the ports a little
  // later, so every transfer is known before the rising edge that makes it.
  always @(negedge clk) begin
    #1;
    drive_traffic;
    #1;
    if (checking) monitor_ports;
  end

  task automatic drive_traffic;
    integer next_edge;
    integer beat;
    begin
      next_edge = cycle + 1;
      if (in_reset) begin
        lookup_tvalid = 1'b0;
        cmd_tvalid    = 1'b0;
        cmd_tlast     = 1'b0;
        result_tready = 1'b1;
        cpl_tready    = 1'b1;
      end else begin
        // lookups
        if (lookups_accepted < lookups_queued) begin
          if (lookup_shown != lookups_accepted) begin
            lookup_shown = lookups_accepted;
            if (lookup_stall_q[lookups_accepted] > 0)
              result_stall_end = next_edge + lookup_stall_q[lookups_accepted];
          end
          lookup_tvalid = 1'b1;
          lookup_tdata  = lookup_fields_q[lookups_accepted];
          lookup_tuser  = {lookup_profile_q[lookups_accepted], lookup_tag_q[lookups_accepted]};
        end else begin
          lookup_tvalid = 1'b0;
        end
        result_tready = next_edge >= result_stall_end;

        // commands
        if (cmds_sent < cmds_queued) begin
          if (cmd_shown != cmds_sent) begin
            cmd_shown = cmds_sent;
            if (hold_q[cmds_sent] > 0) cpl_hold_end = next_edge + hold_q[cmds_sent];
          end
          beat       = beat_first[cmds_sent] + cmd_beat;
          cmd_tvalid = 1'b1;
          cmd_tdata  = beat_q[beat];
          cmd_tlast  = cmd_beat == beat_count[cmds_sent] - 1;
        end else begin
          cmd_tvalid = 1'b0;
          cmd_tlast  = 1'b0;
        end
        cpl_tready = next_edge >= cpl_hold_end;
      end
    end
  endtask

  task automatic monitor_ports;
    integer next_edge;
    integer outstanding;
    integer due;
    integer latency;
    reg     lookup_moved;
    reg     result_moved;
    reg     cmd_moved;
    reg     cpl_moved;
    begin
      next_edge    = cycle + 1;
      lookup_moved = lookup_tvalid && lookup_tready === 1'b1;
      result_moved = result_tvalid === 1'b1 && result_tready;
      cmd_moved    = cmd_tvalid && cmd_tready === 1'b1;
      cpl_moved    = cpl_tvalid === 1'b1 && cpl_tready;

      if (in_reset) begin
        if (control !== 9'd0) begin
          fail("a ready or valid output is not low in reset");
          $display("  ready and valid outputs %b", control);
        end
        result_waiting = 1'b0;
        cpl_waiting    = 1'b0;
      end else begin
        if (^control === 1'bx) begin
          fail("a ready or valid output is unknown");
          $display("  ready and valid outputs %b", control);
        end

        // held results and completions
        if (result_waiting && (result_tvalid !== 1'b1 || result_tdata !== result_held))
          fail("result dropped or changed before its transfer");
        if (cpl_waiting && (cpl_tvalid !== 1'b1 || cpl_tdata !== cpl_held))
          fail("completion dropped or changed before its transfer");
        result_waiting = result_tvalid === 1'b1 && !result_tready;
        result_held    = result_tdata;
        cpl_waiting    = cpl_tvalid === 1'b1 && !cpl_tready;
        cpl_held       = cpl_tdata;

        // lookup acceptance against the outstanding limit and the entry write spacing
        outstanding = lookups_accepted - lookups_done;
        if (outstanding >= OutstandingLimit) begin
          limit_cycles = limit_cycles + 1;
          if (lookup_tready === 1'b1) begin
            fail("lookup_tready high at the outstanding limit");
            $display("  %0d lookups outstanding", outstanding);
          end
        end else if (lookup_tready !== 1'b1) begin
          write_cycles = write_cycles + 1;
          if (cmds_in_progress == 0) begin
            fail("lookup_tready low below the limit with no command in progress");
            $display("  %0d lookups outstanding", outstanding);
          end else if (next_edge - last_write_slot < WriteSpacing) begin
            fail("lookup_tready low for entry writes closer than 16 cycles");
            $display("  cycles %0d and %0d", last_write_slot, next_edge);
          end
          last_write_slot = next_edge;
        end

        // result timing
        if (lookups_done < lookups_accepted) begin
          due = accept_cycle[lookups_done] + LookupLatency;
          if (last_result_move + 1 > due) due = last_result_move + 1;
          if (next_edge < due && result_tvalid === 1'b1) begin
            fail("result offered before it is due");
            $display("  lookup on case line %0d due in cycle %0d", lookup_line_q[lookups_done], due);
          end
          if (next_edge >= due && result_tvalid !== 1'b1) begin
            fail("result not offered when due");
            $display("  lookup on case line %0d due in cycle %0d", lookup_line_q[lookups_done], due);
          end
        end else if (result_tvalid === 1'b1) begin
          fail("result without an outstanding lookup");
        end

        // a completion counts as offered from its first cycle of valid
        if (cpl_tvalid === 1'b1 && !cpl_counted) begin
          cpl_offered = cpl_offered + 1;
          cpl_counted = 1'b1;
        end

        // results
        if (result_moved && lookups_done < lookups_accepted) begin
          if (verbose) $display("%0d result %032h", next_edge, result_tdata);
          check_result(lookups_done, result_tdata);
          latency = next_edge - accept_cycle[lookups_done];
          if (latency != LookupLatency) results_late = results_late + 1;
          if (latency > latency_longest) latency_longest = latency;
          results_checked  = results_checked + 1;
          last_result_move = next_edge;
          lookups_done     = lookups_done + 1;
        end

        // lookups, open from the completions offered to the headers taken
        if (lookup_moved) begin
          if (verbose) $display("%0d lookup %0d %09h", next_edge, lookups_accepted, lookup_tuser);
          accept_cycle[lookups_accepted] = next_edge;
          version_low[lookups_accepted]  = cpl_offered;
          version_high[lookups_accepted] = hdr_count;
          lookups_accepted               = lookups_accepted + 1;
        end

        // commands
        if (cmd_moved) begin
          if (!in_packet) begin
            if (verbose) $display("%0d header %032h", next_edge, cmd_tdata);
            if (cmds_in_progress >= CommandLimit) fail("header taken with four commands in progress");
            hdr_count        = hdr_count + 1;
            cmds_in_progress = cmds_in_progress + 1;
          end
          in_packet = !cmd_tlast;
          cmd_beat  = cmd_beat + 1;
          if (cmd_beat == beat_count[cmds_sent]) begin
            cmd_beat  = 0;
            cmds_sent = cmds_sent + 1;
          end
        end

        // completions, in command order
        if (cpl_moved) begin
          if (cpls_done >= cmds_sent) begin
            fail("completion without an outstanding command");
          end else begin
            if (cpl_tdata !== cpl_expected[cpls_done] || cpl_tlast !== 1'b1) begin
              fail("completion differs from the model");
              $display("  command on case line %0d expected %032h observed %032h last %b",
                       cpl_line[cpls_done], cpl_expected[cpls_done], cpl_tdata, cpl_tlast);
            end
            if (verbose) $display("%0d completion %032h", next_edge, cpl_tdata);
            cpls_done        = cpls_done + 1;
            cmds_in_progress = cmds_in_progress - 1;
          end
          cpl_counted = 1'b0;
        end
      end

      // cycle watchdogs
      if (lookup_moved || result_moved || cmd_moved || cpl_moved ||
          (lookups_done == lookups_queued && cpls_done == cmds_queued))
        quiet = 0;
      else quiet = quiet + 1;
      if (quiet > QuietLimit) begin
        $display("FAIL gls (cycle watchdog, no transfer for %0d cycles, %0d of %0d results, %0d of %0d completions)",
                 QuietLimit, lookups_done, lookups_queued, cpls_done, cmds_queued);
        $finish;
      end
      if (cycle >= cycle_limit) begin
        $display("FAIL gls (cycle watchdog at %0d cycles)", cycle_limit);
        $finish;
      end
    end
  endtask

  function automatic traffic_pending;
    begin
      traffic_pending = lookups_done < lookups_queued || cpls_done < cmds_queued;
    end
  endfunction

  task automatic register_write(input [11:0] address, input [31:0] data, input [3:0] strobe,
                                input [1:0] response);
    integer waited;
    reg address_taken;
    reg data_taken;
    begin
      if (traffic_pending()) fail("register write with lookups or commands pending");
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
      registers_checked = registers_checked + 1;
      @(negedge clk);
    end
  endtask

  task automatic register_read(input [11:0] address, input [31:0] data, input [1:0] response);
    integer waited;
    begin
      if (traffic_pending()) fail("register read with lookups or commands pending");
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
      registers_checked = registers_checked + 1;
      @(negedge clk);
    end
  endtask

  task automatic drain;
    begin
      while (traffic_pending() || lookup_tvalid || cmd_tvalid) @(negedge clk);
      #3;
    end
  endtask

  // Reset is asserted once every queued lookup and command has been taken, while their results and
  // completions are still in flight, and drops them all.
  task automatic reset_in_traffic(input integer hold_cycles);
    integer lookups_in_flight;
    begin
      while (lookups_accepted < lookups_queued || cmds_sent < cmds_queued) begin
        @(negedge clk);
        #3;
      end
      @(negedge clk);
      #3;
      lookups_in_flight = lookups_accepted - lookups_done;
      if (lookups_in_flight == 0 || cmds_in_progress == 0) begin
        fail("reset record found no lookup or no command in flight");
        $display("  %0d lookups and %0d commands in flight", lookups_in_flight, cmds_in_progress);
      end
      rst_ni   = 1'b0;
      in_reset = 1'b1;
      #1;
      if (control !== 9'd0) begin
        fail("a ready or valid output is not low right after rst_ni is asserted");
        $display("  ready and valid outputs %b", control);
      end
      resets            = resets + 1;
      dropped_lookups   = dropped_lookups + lookups_in_flight;
      dropped_commands  = dropped_commands + cmds_in_progress;
      lookups_done      = lookups_accepted;
      cpls_done         = cmds_sent;
      versions          = versions + 1;
      hdr_count         = versions;
      cpl_offered       = versions;
      last_position     = version_position(versions);
      cmds_in_progress  = 0;
      in_packet         = 1'b0;
      cpl_counted       = 1'b0;
      last_result_move  = -1000;
      last_write_slot   = -1000;
      result_stall_end  = 0;
      cpl_hold_end      = 0;
      repeat (hold_cycles) @(negedge clk);
      #3;
      rst_ni = 1'b1;
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      in_reset = 1'b0;
    end
  endtask

  // case file
  integer file;
  integer status;
  reg [8*16:1] word;
  reg [8*4096:1] rest;
  reg [511:0] fields;
  reg [127:0] expected;
  reg [31:0] address;
  reg [31:0] data;
  reg [31:0] strobe;
  reg [31:0] response;
  reg [31:0] profile;
  reg [31:0] tag;
  integer count;
  integer steps;
  reg [8*24:1] place;
  reg [63:0] position;
  reg place_ok;
  integer step;
  integer beat;
  integer pending_stall;
  integer pending_hold;
  reg [8*512:1] case_name;
  reg done;

  initial begin
    if (!$value$plusargs("case=%s", case_name)) begin
      $display("FAIL gls (no +case= file)");
      $finish;
    end
    if ($value$plusargs("cycle_limit=%d", count)) cycle_limit = count;
    verbose = $test$plusargs("verbose");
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

    pending_stall = 0;
    pending_hold = 0;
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
        if (status != 4) fail("cfg record not parsed");
        register_write(address[11:0], data, strobe[3:0], response[1:0]);
      end else if (word == "rd") begin
        status = $fscanf(file, "%h %h %h", address, data, response);
        if (status != 3) fail("rd record not parsed");
        register_read(address[11:0], data, response[1:0]);
      end else if (word == "cmd") begin
        status = $fscanf(file, "%d", count);
        if (status != 1 || count < 1 || count > MaxBeats) fail("command beat count out of range");
        if (cmds_queued >= MaxCommands || beats_stored + count > MaxBeatsTotal) begin
          fail("too many commands for the testbench");
          $finish;
        end
        beat_first[cmds_queued] = beats_stored;
        beat_count[cmds_queued] = count;
        for (beat = 0; beat < count; beat = beat + 1) begin
          status = $fscanf(file, "%h", beat_q[beats_stored]);
          if (status != 1) fail("command beat not parsed");
          beats_stored = beats_stored + 1;
        end
        status = $fscanf(file, "%s %h", word, expected);
        case_line = case_line + 1;
        if (status != 2 || word != "cpl") fail("command without its completion record");
        cpl_expected[cmds_queued] = expected;
        cpl_line[cmds_queued] = case_line - 1;
        hold_q[cmds_queued] = pending_hold;
        pending_hold = 0;
        versions = versions + 1;
        cmds_queued = cmds_queued + 1;
      end else if (word == "lkp") begin
        if (lookups_queued >= MaxLookups) begin
          fail("too many lookups for the testbench");
          $finish;
        end
        status = $fscanf(file, "%h %h %h", profile, tag, fields);
        if (status != 3) fail("lkp record not parsed");
        status = $fscanf(file, "%s %d", word, steps);
        case_line = case_line + 1;
        if (status != 2 || word != "exp" || steps < 1) fail("lookup without its expected results");
        if (steps_stored + steps > MaxSteps) begin
          fail("too many expected results for the testbench");
          $finish;
        end
        lookup_profile_q[lookups_queued] = profile[1:0];
        lookup_tag_q[lookups_queued] = tag;
        lookup_fields_q[lookups_queued] = fields;
        lookup_line_q[lookups_queued] = case_line - 1;
        lookup_stall_q[lookups_queued] = pending_stall;
        pending_stall = 0;
        step_first[lookups_queued] = steps_stored;
        step_count[lookups_queued] = steps;
        for (step = 0; step < steps; step = step + 1) begin
          status = $fscanf(file, "%s %h", place, expected);
          if (status != 2) fail("expected result not parsed");
          parse_position(place, position, place_ok);
          if (!place_ok) fail("step position not parsed");
          if (step == 0 && position != 64'd0) fail("step function does not start at version 0");
          if (step > 0 && position <= step_position[steps_stored-1]) fail("step positions not ascending");
          step_position[steps_stored] = position;
          step_result[steps_stored] = expected;
          steps_stored = steps_stored + 1;
        end
        if (steps > 1) shared_lookups = shared_lookups + 1;
        lookups_queued = lookups_queued + 1;
      end else if (word == "stall") begin
        status = $fscanf(file, "%d", count);
        if (status != 1 || count < 1) fail("stall record not parsed");
        pending_stall = count;
        stall_records = stall_records + 1;
      end else if (word == "hold") begin
        status = $fscanf(file, "%d", count);
        if (status != 1 || count < 1) fail("hold record not parsed");
        pending_hold = count;
        hold_records = hold_records + 1;
      end else if (word == "idle") begin
        status = $fscanf(file, "%d", count);
        if (status != 1) fail("idle record not parsed");
        repeat (count) @(negedge clk);
      end else if (word == "reset") begin
        status = $fscanf(file, "%d", count);
        if (status != 1 || count < 1) fail("reset record not parsed");
        reset_in_traffic(count);
      end else if (word == "sync" || word == "end") begin
        if (pending_stall != 0 || pending_hold != 0) fail("stall or hold record with no traffic after it");
        drain;
        done = word == "end";
      end else begin
        fail("record not supported by the gate-level testbench");
        done = 1'b1;
      end
    end

    repeat (LookupLatency + 4) @(negedge clk);
    $display("%0d lookups, %0d commands, %0d register accesses, %0d resets, %0d cycles", lookups_queued,
             cmds_queued, registers_checked, resets, cycle);
    $display("results: %0d checked, %0d later than %0d cycles behind a stall, longest %0d cycles",
             results_checked, results_late, LookupLatency, latency_longest);
    $display("results with a command in flight: %0d, %0d with an old and a new answer, %0d new, %0d between two commits",
             results_open, results_either, results_changed, results_between);
    $display("cycles at the outstanding limit %0d, entry write cycles %0d, %0d result stalls, %0d completion holds",
             limit_cycles, write_cycles, stall_records, hold_records);
    $display("reset dropped %0d lookups and %0d commands in flight", dropped_lookups, dropped_commands);

    // the case must reach what it was written for
    if (stall_records > 0 && limit_cycles == 0) fail("no result stall reached the outstanding limit");
    if (shared_lookups > 0 && results_either == 0) fail("no lookup in flight had an old and a new answer");
    if (errors == 0 && lookups_queued > 0 && lookups_done == lookups_queued && cpls_done == cmds_queued) begin
      $display("PASS gls");
    end else begin
      $display("FAIL gls (%0d errors, %0d of %0d results, %0d of %0d completions)", errors,
               lookups_done, lookups_queued, cpls_done, cmds_queued);
    end
    $finish;
  end

endmodule
