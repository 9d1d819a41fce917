module ila_top_tb;
  import ila_case_pkg::*;

  // port widths and rules of the interface specification, kept apart from the design's package
  localparam int FvWidth = 512;
  localparam int UserWidth = 34;
  localparam int BeatWidth = 128;
  localparam int AxilAddrWidth = 12;
  localparam int AxilDataWidth = 32;
  localparam int LookupLatency = 14;
  localparam int OutstandingLimit = LookupLatency + 1;
  localparam int WriteSpacing = 16;
  localparam int CommandLimit = 4;
  localparam int ProfileWriteWait = 9;
  localparam logic [3:0] OpInsert = 4'd1;
  localparam logic [3:0] OpDelete = 4'd2;
  localparam logic [3:0] StatusOk = 4'd0;
  localparam logic [11:0] StatusAddress = 12'h008;
  localparam int CommitSettle = 8;

  // limits of the command path: an intake pause, and the terms of a completion's latency
  localparam int PauseLimit = 285;
  localparam int CompletionBase = 316;
  localparam int CompletionPerRule = 6;
  localparam int CompletionPerSlot = 16;
  localparam int CompletionPerBlock = 6;
  localparam int CompletionPerWait = 9;

  localparam int ClockPs = 2222;
  localparam real ClockHz = 450.0e6;
  localparam int WatchdogCycles = 200000;
  localparam int CycleLimitDefault = 5000000;
  localparam int GapPercent = 30;
  localparam int ReadyPercent = 70;

  // targets of the requirements
  localparam real LookupRateTarget = 15.0 / 16.0;
  localparam int LatencyTarget = 16;
  localparam real CommandRateTarget = 1.0e6;

  // thresholds of the churn stress
  localparam int StressWinnersMin = 200;
  localparam int StressMovedMin = 1000;
  localparam int StressInsertedMin = 200;
  localparam int StressDeletedMin = 200;
  localparam int StressBetweenMin = 1;
  localparam int StressHeldInChainMin = 1;
  localparam int StressMissPercentMin = 5;

  // clock and reset
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  always #(ClockPs / 2) clk = ~clk;

  // dut ports
  logic                     lookup_tvalid = 1'b0;
  logic                     lookup_tready;
  logic [FvWidth-1:0]       lookup_tdata = '0;
  logic [UserWidth-1:0]     lookup_tuser = '0;
  logic                     result_tvalid;
  logic                     result_tready = 1'b0;
  logic [BeatWidth-1:0]     result_tdata;
  logic                     cmd_tvalid = 1'b0;
  logic                     cmd_tready;
  logic [BeatWidth-1:0]     cmd_tdata = '0;
  logic                     cmd_tlast = 1'b0;
  logic                     cpl_tvalid;
  logic                     cpl_tready = 1'b0;
  logic [BeatWidth-1:0]     cpl_tdata;
  logic                     cpl_tlast;
  logic                     awvalid = 1'b0;
  logic                     awready;
  logic [AxilAddrWidth-1:0] awaddr = '0;
  logic                     wvalid = 1'b0;
  logic                     wready;
  logic [AxilDataWidth-1:0] wdata = '0;
  logic [3:0]               wstrb = '0;
  logic                     bvalid;
  logic                     bready = 1'b0;
  logic [1:0]               bresp;
  logic                     arvalid = 1'b0;
  logic                     arready;
  logic [AxilAddrWidth-1:0] araddr = '0;
  logic                     rvalid;
  logic                     rready = 1'b0;
  logic [AxilDataWidth-1:0] rdata;
  logic [1:0]               rresp;
  logic [2:0]               awprot = '0;
  logic [2:0]               arprot = '0;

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
    .axil_awprot_i  (awprot),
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
    .axil_arprot_i  (arprot),
    .axil_rvalid_o  (rvalid),
    .axil_rready_i  (rready),
    .axil_rdata_o   (rdata),
    .axil_rresp_o   (rresp)
  );

  // the protection inputs are ignored by the block, so they change every cycle. They draw from a seed
  // of their own to leave the random sequence of the other drivers as it was.
  int prot_seed = 5;
  always @(posedge clk) {awprot, arprot} <= 6'($random(prot_seed));

  // cycle count and reset window
  int now = 0;
  always @(posedge clk) now <= now + 1;

  // in_reset covers the edges at which the block is still in reset, up to and including the
  // second edge that samples rst_ni high
  logic in_reset = 1'b1;
  int   high_edges = 0;
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_reset <= 1'b1;
      high_edges <= 0;
    end else if (in_reset) begin
      high_edges <= high_edges + 1;
      if (high_edges == 1) in_reset <= 1'b0;
    end
  end

  // skip the first edge of the power-on reset. Random initial state can leave a synchronized reset
  // inside the block already low at time zero, so it sees no falling edge until the first clock.
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // shared state
  string         test_name = "top";
  bit            always_ready;
  bit            verbose;
  int            cycle_limit = CycleLimitDefault;
  int            epoch;
  case_file      cases;
  lookup_item    lookup_queue[$];
  lookup_item    lookup_inflight[$];
  pending_lookup outstanding[$];
  cmd_item       cmd_queue[$];
  cmd_item       cpl_expect[$];
  axi_item       axi_queue[$];

  bit            measuring;
  bit            focus_on;
  bit            stress_check;
  int            stream_tag;
  bit            stall_mode;
  int            stall_end;
  bit            skew_cpl_hold;
  int            cpl_hold_end;
  bit            reset_probe;

  // ready patterns of the pace records, result port first
  int            pace_start[2];
  int            pace_end[2];
  int            pace_high[2];
  int            pace_low[2];

  // run totals
  int            total_results;
  int            total_hits;
  int            total_open_windows;
  int            total_middles;
  int            total_completions;
  int            total_refused;
  int            total_registers;
  int            total_resets;
  int            targets_missed;
  int            total_held;
  int            total_on_time;
  int            total_after_stall;
  int            latency_longest;

  // port-side queue reach. A result is waiting from its due cycle, 14 cycles after its lookup, until its
  // transfer, and each cycle is counted by the results waiting before it, an arrival and a transfer.
  int            result_bins[OutstandingLimit + 1][2][2];
  bit            result_bins_needed;
  // completion transfers one cycle after the one before, and completions offered one cycle after the
  // transfer before them, by the commands left in progress after that transfer
  int            cpl_back_to_back[CommandLimit];
  int            cpl_follow[CommandLimit];
  logic [1:0]    cpl_left;
  int            cpl_last_transfer = -10;
  bit            cpl_bins_needed;
  // resets asserted with results waiting and a completion offered
  int            resets_loaded;
  bit            reset_bins_needed;
  // settle inserts by change and by edge (exact or over): those seen, and those reached with no idle cycle at
  // the command port after the command before. Three spans place each reached one: its header after that
  // command's last beat, its header from the offer of that command's completion, and its own completion
  // offer after that offer. Own completions offered in the very next cycle are counted apart.
  int            cmd_idle = 1 << 20;
  int            settle_total;
  int            settle_seen[SettleChanges][2];
  int            settle_reached[SettleChanges][2];
  int            settle_low[SettleChanges][2][3];
  int            settle_high[SettleChanges][2][3];
  int            settle_next[SettleChanges][2];
  bit            settle_bins_needed;
  // settle inserts offered a set gap after the last beat before them: the gaps at which the header was
  // taken, the headers that the block held past their gap, and the header and own completion offer placed
  // against the offer of the change's completion
  localparam int SweepGapMost = 512;
  bit            sweep_bins_needed;
  int            sweep_gaps[SettleChanges][2];
  int            sweep_seen[SettleChanges][2];
  bit            sweep_taken[SettleChanges][2][SweepGapMost + 1];
  int            sweep_late[SettleChanges][2];
  int            sweep_after[SettleChanges][2];
  int            sweep_low[SettleChanges][2][2];
  int            sweep_high[SettleChanges][2][2];

  // write slots seen at the lookup port, against the model's count of each window
  int            slot_count;
  int            slot_hidden;
  int            total_slots;
  int            slot_windows_exact;
  int            slot_windows_bounded;
  int            slot_windows_cut;
  int            slot_cycles[$];
  int            spaced_pairs;
  int            spaced_min;

  // churn stress totals
  int            total_misses;
  int            total_between;
  int            total_held_in_chain;
  int            focus_results;
  int            focus_moved;
  int            focus_moved_seen;
  int            focus_inserted;
  int            focus_inserted_seen;
  int            focus_deleted;
  int            focus_deleted_seen;
  bit            winners[logic [63:0]];

  function automatic bit relaxed();
    return measuring || always_ready || stall_mode;
  endfunction

  function automatic int pick_gap();
    if (relaxed()) return 0;
    return ($urandom % 100 < GapPercent) ? 1 + $urandom % 4 : 0;
  endfunction

  function automatic logic paced(bit port);
    return (now - pace_start[port]) % (pace_high[port] + pace_low[port]) < pace_high[port];
  endfunction

  // a short random ready pattern with an occasional long stall, per port
  int ready_hold[4];
  function automatic logic pick_ready(logic [1:0] port);
    if (relaxed()) return 1'b1;
    if (ready_hold[port] > 0) begin
      ready_hold[port]--;
      return 1'b0;
    end
    if ($urandom % 100 < 2) begin
      ready_hold[port] = 5 + $urandom % 30;
      return 1'b0;
    end
    return ($urandom % 100) < ReadyPercent;
  endfunction

  function automatic void count_settle(cmd_item c);
    logic [2:0] change = 3'(c.settle);
    int over = int'(c.settle_over);
    int span[3];
    settle_total++;
    settle_seen[change][over]++;
    if (c.settle_gap > 0 && c.earlier != null && c.earlier.last_beat >= 0 && c.earlier.offered_at >= 0) begin
      automatic int gap = c.header_at - c.earlier.last_beat;
      automatic int place[2] = '{c.header_at - c.earlier.offered_at, c.offered_at - c.earlier.offered_at};
      if (gap <= SweepGapMost) sweep_taken[change][over][gap] = 1'b1;
      if (c.settle_gap > sweep_gaps[change][over]) sweep_gaps[change][over] = c.settle_gap;
      if (gap != c.settle_gap) sweep_late[change][over]++;
      if (place[0] > 0) sweep_after[change][over]++;
      foreach (place[k]) begin
        if (sweep_seen[change][over] == 0 || place[k] < sweep_low[change][over][k]) sweep_low[change][over][k] = place[k];
        if (sweep_seen[change][over] == 0 || place[k] > sweep_high[change][over][k]) sweep_high[change][over][k] = place[k];
      end
      sweep_seen[change][over]++;
    end
    if (c.earlier == null || c.earlier.offered_at < 0 || c.idle_cycles != 0) return;
    span = '{c.header_at - c.earlier.last_beat, c.header_at - c.earlier.offered_at, c.offered_at - c.earlier.offered_at};
    if (verbose)
      $display("%s", $sformatf({"%0d settle %s %s, case line %0d: header %0d after the last beat before, %0d from",
                                " its completion, own completion %0d after"}, now, SettleNames[change],
                               over != 0 ? string'("over") : string'("exact"), c.line, span[0], span[1], span[2]));
    foreach (span[k]) begin
      if (settle_reached[change][over] == 0 || span[k] < settle_low[change][over][k]) settle_low[change][over][k] = span[k];
      if (settle_reached[change][over] == 0 || span[k] > settle_high[change][over][k]) settle_high[change][over][k] = span[k];
    end
    if (span[2] == 1) settle_next[change][over]++;
    settle_reached[change][over]++;
  endfunction

  function automatic string quiet_image();
    return $sformatf({"ready or valid high in reset: lookup_tready %b cmd_tready %b awready %b wready %b arready %b",
                      " result_tvalid %b cpl_tvalid %b bvalid %b rvalid %b"}, lookup_tready, cmd_tready, awready, wready,
                     arready, result_tvalid, cpl_tvalid, bvalid, rvalid);
  endfunction

  function automatic string where(int line);
    return $sformatf("%s case line %0d, cycle %0d", test_name, line, now);
  endfunction

  // lookup driver
  lookup_item lookup_cur;
  int         lookup_wait;
  int         lookup_epoch;
  always @(posedge clk) begin
    automatic bit moved = lookup_tvalid && lookup_tready;
    if (lookup_epoch != epoch) begin
      lookup_epoch = epoch;
      lookup_cur = null;
      lookup_wait = 0;
      moved = 1'b1;
    end else if (moved) begin
      lookup_cur = null;
      lookup_wait = pick_gap();
    end
    if (lookup_tvalid && !moved) begin
      // held until the transfer
    end else if (lookup_wait > 0 && !relaxed()) begin
      lookup_wait--;
      lookup_tvalid <= 1'b0;
    end else begin
      if (lookup_queue.size() != 0) lookup_cur = lookup_queue.pop_front();
      else if (focus_on) lookup_cur = focus_pick();
      if (lookup_cur != null) begin
        lookup_inflight.push_back(lookup_cur);
        lookup_tvalid <= 1'b1;
        lookup_tdata <= lookup_cur.fv;
        lookup_tuser <= {lookup_cur.profile, lookup_cur.tag};
      end else begin
        lookup_tvalid <= 1'b0;
      end
    end
  end

  // command driver
  cmd_item cmd_cur;
  int      cmd_beat;
  int      cmd_wait;
  int      cmd_epoch;
  int      cmd_done_at = -1;
  always @(posedge clk) begin
    automatic bit moved = cmd_tvalid && cmd_tready;
    if (cmd_epoch != epoch) begin
      cmd_epoch = epoch;
      cmd_cur = null;
      cmd_wait = 0;
      moved = 1'b1;
    end else if (moved) begin
      cmd_beat++;
      if (cmd_beat == cmd_cur.beats.size()) begin
        cmd_done_at = now;
        cmd_cur = null;
      end
      cmd_wait = (cmd_cur != null && cmd_cur.gate >= 0) ? 0 : pick_gap();
    end
    if (cmd_tvalid && !moved) begin
      // held until the transfer
    end else begin
      // a gate one cycle short of the gap, because the header is offered in the cycle after the gate
      if (cmd_cur == null && cmd_queue.size() != 0 && cmd_queue[0].settle_gap > 0 && cmd_queue[0].gate < 0)
        cmd_queue[0].gate = cmd_done_at + cmd_queue[0].settle_gap - 1;
      if (cmd_cur == null && cmd_queue.size() != 0 && cmd_queue[0].gate >= 0) begin
        if (now >= cmd_queue[0].gate) begin
          cmd_cur = cmd_queue.pop_front();
          cmd_beat = 0;
          cmd_wait = 0;
          cpl_expect.push_back(cmd_cur);
        end
      end else if (cmd_wait > 0 && !relaxed()) begin
        cmd_wait--;
      end else if (cmd_cur == null && cmd_queue.size() != 0) begin
        cmd_cur = cmd_queue.pop_front();
        cmd_beat = 0;
        cpl_expect.push_back(cmd_cur);
      end
      if (cmd_cur != null && (cmd_wait == 0 || relaxed())) begin
        cmd_tvalid <= 1'b1;
        cmd_tdata <= cmd_cur.beats[cmd_beat];
        cmd_tlast <= cmd_beat == cmd_cur.beats.size() - 1;
      end else begin
        cmd_tvalid <= 1'b0;
      end
    end
  end

  // register driver in file order. A write may be offered while the response of the previous write
  // waits, and a read while the previous read's response waits, so that the block is seen to hold them.
  axi_item writes[$];
  axi_item reads[$];
  axi_item write_offer;
  axi_item read_offer;
  int      aw_wait;
  int      w_wait;
  int      axi_wait;
  int      axi_epoch;

  // STATUS reads of the poller, offered only while the read channel has no read of the case
  bit      status_poll;
  bit      poll_busy;
  logic    ar_poll = 1'b0;

  function automatic bit registers_idle();
    return writes.size() == 0 && reads.size() == 0;
  endfunction

  always @(posedge clk) begin
    automatic bit aw_moved = awvalid && awready;
    automatic bit w_moved = wvalid && wready;
    automatic bit b_moved = bvalid && bready;
    automatic bit ar_moved = arvalid && arready;
    automatic bit r_moved = rvalid && rready;
    if (axi_epoch != epoch) begin
      axi_epoch = epoch;
      writes.delete();
      reads.delete();
      write_offer = null;
      read_offer = null;
      axi_wait = 0;
      poll_busy = 1'b0;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      arvalid <= 1'b0;
      ar_poll <= 1'b0;
      aw_moved = 1'b0;
      w_moved = 1'b0;
      b_moved = 1'b0;
      ar_moved = 1'b0;
      r_moved = 1'b0;
    end

    // responses
    if (b_moved) begin
      if (writes.size() == 0 || writes[0] == write_offer) $fatal(1, "%s: write response without a write", where(0));
      if (bresp !== writes[0].resp)
        $fatal(1, "%s: cfg %03h %08h: bresp %0d, expected %0d", where(writes[0].line), writes[0].addr, writes[0].data,
               bresp, writes[0].resp);
      void'(writes.pop_front());
      total_registers++;
      axi_wait = pick_gap();
    end
    if (r_moved && poll_busy) begin
      poll_busy = 1'b0;
    end else if (r_moved) begin
      if (reads.size() == 0 || reads[0] == read_offer) $fatal(1, "%s: read response without a read", where(0));
      if (rdata !== reads[0].data || rresp !== reads[0].resp)
        $fatal(1, "%s: rd %03h: rdata %08h rresp %0d, expected %08h %0d", where(reads[0].line), reads[0].addr, rdata,
               rresp, reads[0].data, reads[0].resp);
      void'(reads.pop_front());
      total_registers++;
      axi_wait = pick_gap();
    end

    // address and data channels
    if (aw_moved) begin
      awvalid <= 1'b0;
      aw_wait = -2;
    end
    if (w_moved) begin
      wvalid <= 1'b0;
      w_wait = -2;
    end
    if (ar_moved) begin
      arvalid <= 1'b0;
      ar_poll <= 1'b0;
      read_offer = null;
    end
    if (write_offer != null && aw_wait == -2 && w_wait == -2) write_offer = null;
    if (write_offer != null && !awvalid && aw_wait >= 0) begin
      if (aw_wait == 0) begin
        awvalid <= 1'b1;
        aw_wait = -1;
      end else aw_wait--;
    end
    if (write_offer != null && !wvalid && w_wait >= 0) begin
      if (w_wait == 0) begin
        wvalid <= 1'b1;
        w_wait = -1;
      end else w_wait--;
    end

    // next access
    if (write_offer == null && read_offer == null && axi_queue.size() != 0) begin
      automatic axi_item head = axi_queue[0];
      automatic bit plain = head.gate < 0 && !head.after_cpl && !head.prompt && !head.together;
      automatic bit early = plain && !relaxed() && $urandom % 100 < 30 &&
                            (head.write ? writes.size() == 1 && reads.size() == 0 : reads.size() == 1 && writes.size() == 0);
      automatic bit start = 1'b0;
      if (!head.write && poll_busy) begin
        // the poll read is answered first
      end else if (!registers_idle() && !early) begin
        // wait for the responses
      end else if (head.after_cpl) begin
        if (head.gate < 0 && skew_cpl_hold && cpl_tvalid) head.gate = now + head.skew;
        start = head.gate >= 0 && now >= head.gate;
      end else if (head.gate >= 0) begin
        start = now >= head.gate;
      end else if (axi_wait > 0 && !relaxed() && !head.prompt) begin
        axi_wait--;
      end else begin
        start = 1'b1;
      end
      while (start) begin
        automatic axi_item item = axi_queue.pop_front();
        automatic bit exact = item.gate >= 0 || item.prompt || relaxed();
        if (item.write) begin
          writes.push_back(item);
          write_offer = item;
          awaddr <= item.addr;
          wdata <= item.data;
          wstrb <= item.strb;
          aw_wait = exact ? 0 : $urandom % 3;
          w_wait = exact ? 0 : $urandom % 3;
          if (aw_wait == 0) begin
            awvalid <= 1'b1;
            aw_wait = -1;
          end
          if (w_wait == 0) begin
            wvalid <= 1'b1;
            w_wait = -1;
          end
        end else begin
          reads.push_back(item);
          read_offer = item;
          araddr <= item.addr;
          arvalid <= 1'b1;
        end
        start = item.together && axi_queue.size() != 0 && axi_queue[0].write != item.write &&
                (axi_queue[0].write || !poll_busy);
      end
    end

    // status poll
    if (poll_wanted() && !poll_busy && read_offer == null && reads.size() == 0) begin
      poll_busy = 1'b1;
      araddr <= StatusAddress;
      arvalid <= 1'b1;
      ar_poll <= 1'b1;
    end
  end

  // ready drivers
  always @(posedge clk) begin
    if (in_reset) result_tready <= 1'b1;
    else if (stall_mode && now < stall_end) result_tready <= 1'b0;
    else if (now < pace_end[0]) result_tready <= paced(0);
    else result_tready <= pick_ready(0);

    if (in_reset) cpl_tready <= 1'b1;
    else if (skew_cpl_hold) begin
      if (cpl_tvalid && cpl_tready) begin
        skew_cpl_hold = 1'b0;
        cpl_tready <= 1'b1;
      end else cpl_tready <= cpl_tvalid;
    end else if (now < cpl_hold_end) cpl_tready <= 1'b0;
    else if (now < pace_end[1]) cpl_tready <= paced(1);
    else cpl_tready <= pick_ready(1);

    bready <= in_reset || writes.size() == 0 || writes[0].gate >= 0 || writes[0].after_cpl ? 1'b1 : pick_ready(2);
    rready <= in_reset ? 1'b1 : pick_ready(3);
  end

  // monitor and scoreboard
  int  hdr_count;
  int  cpl_offered;
  bit  cpl_counted;
  int  cmds_in_progress;
  bit  in_packet;
  position_t last_position = '0;
  int  last_result_move = -1000;
  int  last_write_slot = -1000;
  bit  b_pending;
  bit  r_pending;
  int  r_due;
  int  b_due = -1;
  bit  b_profile;
  bit  b_seen;
  int  profile_responses;
  int  profile_response_longest;
  int  quiet;
  bit  was_in_reset = 1'b1;
  int  last_hdr_move;
  int  last_write_move;
  int  last_read_move;

  // the command whose beats are on the port, and the prompt commands seen whole
  cmd_item packet;
  int      packet_beat;
  int      prompt_commands;
  int      prompt_beats;
  int      prompt_expected;

  // counters as the ports show them, for reads whose value is the count before the cycle of the read
  int unsigned tally_lookups = 0;
  int unsigned tally_hits = 0;
  int unsigned tally_ok = 0;
  int unsigned tally_refused = 0;
  int unsigned tally_moves = 0;
  int          total_live = 0;

  function automatic int unsigned tally(logic [11:0] address);
    case (address)
      12'h020: return tally_lookups;
      12'h024: return tally_hits;
      12'h028: return tally_ok;
      12'h02c: return tally_refused;
      default: return tally_moves;
    endcase
  endfunction

  int  last_cpl_move;
  int  occupancy;

  // command latency since the last reset: headers taken, completion transfers in command order, and
  // the last cycle in which a profile write was taken and not yet answered
  int  headers_since_reset;
  int  cpl_transfers[$];
  int  cpl_previous = -1;
  int  profile_wait_last = -1;
  int  completions_timed;
  int  completions_waited;
  real completion_margin;
  int  completion_margin_cycles;
  int  completion_margin_limit;
  int  completion_margin_line;
  bit  completion_margin_waited;
  bit  pause_on;
  int  pause_first;
  int  pause_after;
  int  pauses_timed;
  int  pauses_early;
  int  pauses_first_command;
  real pause_margin;
  int  pause_margin_cycles;
  int  pause_margin_line;

  // Every commit change of the command counts as waiting when a profile write waited anywhere in the
  // window, because the ports do not show which change waited.
  function automatic int completion_limit(cmd_item c, bit waited);
    return CompletionBase + CompletionPerRule * c.rules_before + CompletionPerSlot * c.slots_used +
           CompletionPerBlock * c.blocks_moved + (waited ? CompletionPerWait * c.commit_changes : 0);
  endfunction

  function automatic string terms_image(cmd_item c);
    return $sformatf("%0d rules before it, %0d write slots, %0d moved blocks, %0d commit changes", c.rules_before,
                     c.slots_used, c.blocks_moved, c.commit_changes);
  endfunction

  // The pause after command n ends at most PauseLimit cycles after the later of its first cycle and
  // the transfer of completion n - 2. Until that completion is transferred the pause has no bound yet.
  function automatic int pause_start();
    if (pause_after < 3) return pause_first;
    if (cpl_transfers.size() < pause_after - 2) return -1;
    return cpl_transfers[pause_after - 3] > pause_first ? cpl_transfers[pause_after - 3] : pause_first;
  endfunction

  // profile write waits seen through STATUS, whose entry count shows the commit changes made by the end
  // of the cycle before the read. Two reads with different counts place a commit change in the cycles
  // from the first read to the one before the second.
  int  read_taken[$];
  bit  read_status[$];
  bit  read_polled[$];
  int  status_taken[$];
  int  status_entries[$];
  int  write_taken[$];
  int  write_answered[$];
  bit  write_profile[$];
  bit  write_pruned;
  int  wait_taken[$];
  int  wait_answered[$];
  int  wait_writes;
  int  wait_constrained;
  int  waiting_high;
  int  waiting_low;
  int  total_polls;

  function automatic bit poll_wanted();
    bit plain = axi_queue.size() == 0 || (axi_queue[0].write && !axi_queue[0].prompt && !axi_queue[0].together);
    return status_poll && !in_reset && plain &&
           (cmds_in_progress != 0 || cmd_queue.size() != 0 || cmd_cur != null || writes.size() != 0 ||
            axi_queue.size() != 0);
  endfunction

  // The last commit change before a write taken in cycle t was accepted no earlier than the first read
  // of the latest pair with different counts whose second read is taken by cycle t. A commit change in
  // cycle t itself is left out, because the specification does not say whether the write waits for it.
  function automatic void check_wait(int taken, int answered);
    int first = -1;
    int second = -1;
    int due;
    for (int i = 0; i + 1 < status_taken.size(); i++) begin
      if (status_taken[i + 1] <= taken && status_entries[i] != status_entries[i + 1]) begin
        first = status_taken[i];
        second = status_taken[i + 1];
      end
    end
    wait_writes++;
    if (first < 0) return;
    due = first + CommitSettle + 2;
    if (due <= taken + 2) return;
    wait_constrained++;
    if (answered < due)
      $fatal(1, "%s", $sformatf({"%s: profile write taken in cycle %0d answered in cycle %0d, but STATUS reads taken",
                                 " in cycles %0d and %0d show a commit change made in or after cycle %0d, so the",
                                 " answer is due no earlier than cycle %0d"}, where(0), taken, answered, first, second,
                                first, due));
  endfunction

  // Bit 4 may show the cycle of the read or the one before, and a write may count as waiting in the
  // cycle it is taken and the one it takes effect, so only the cycles clear of both are checked.
  function automatic void check_waiting(int taken, logic flag);
    int k = write_taken.size() - 1;
    while (k >= 0 && write_taken[k] > taken) k--;
    if (k >= 0 && write_profile[k] && taken >= write_taken[k] + 2 &&
        (write_answered[k] < 0 || taken <= write_answered[k] - 2)) begin
      waiting_high++;
      if (flag !== 1'b1)
        $fatal(1, "%s: STATUS read taken in cycle %0d shows no waiting write, the profile write taken in cycle %0d %s",
               where(0), taken, write_taken[k], write_answered[k] < 0 ? "is not answered yet" :
               $sformatf("was answered in cycle %0d", write_answered[k]));
    end else if (k >= 0 ? write_answered[k] >= 0 && write_answered[k] <= taken - 2 : !write_pruned) begin
      waiting_low++;
      if (flag !== 1'b0)
        $fatal(1, "%s: STATUS read taken in cycle %0d shows a waiting write, %s", where(0), taken,
               k < 0 ? "no write was taken since reset" :
               $sformatf("the last write was taken in cycle %0d and answered in cycle %0d", write_taken[k],
                         write_answered[k]));
    end
  endfunction


  // a focus lookup takes a key of a command in flight, half of the time of the oldest one, whose
  // changes are being committed
  function automatic lookup_item focus_pick();
    int first = cpl_offered + 1;
    int last = hdr_count + 1;
    int version = first;
    pool_key key;
    lookup_item item;
    if (cmd_queue.size() == 0 && cmd_cur == null && cpl_expect.size() == 0) begin
      focus_on = 1'b0;
      return null;
    end
    if ($urandom % 2 != 0) version = first + int'($urandom % unsigned'(last - first + 1));
    if (!cases.focus.exists(version)) begin
      version = first;
      while (version <= last && !cases.focus.exists(version)) version++;
      if (version > last) return null;
    end
    key = cases.focus[version][$urandom % cases.focus[version].size()];
    item = new();
    item.profile = key.profile;
    item.tag = 32'(stream_tag++);
    item.fv = key.fv;
    item.step = key.step;
    item.streamed = 1'b1;
    item.key = key;
    return item;
  endfunction

  // measurement window
  int  window_start;
  int  window_cmds;
  int  window_cmds_done;
  int  window_offer_cycles;
  int  window_accepts;
  int  window_latency_max;
  int  window_latency_min;
  int  window_results;
  int  window_ok;
  int  window_refused;
  int  window_writes;
  int  window_inserts;
  int  window_slots;
  int  window_last_cpl;
  int  window_occ_min;
  int  window_occ_max;
  real window_occ_sum;
  int  window_cycles;
  int  stall_latency_max;
  int  stall_results;

  // Take the lowest position in the lookup's window that gives the result, never below the previous
  // result's. The positions of a correct design never descend, so this choice stays at or below the
  // true one of every result and cannot reject it, and a result with no such position is out of order.
  function automatic bit accepts(step_fn step, int lo, int hi, logic [127:0] seen, bit streamed, logic [31:0] tag,
                                 position_t last, output position_t chosen);
    position_t low = version_position(lo);
    return step.find(low > last ? low : last, version_position(hi), seen, streamed, tag, chosen);
  endfunction

  // The previous result bounds this one from below at a state inside a move chain, and a result of the
  // key that some state of that chain under the bound gives is given by no state from the bound to hi.
  // A bound that leaves every other result of the window reachable has excluded nothing.
  function automatic bit held_in_chain(step_fn step, int lo, int hi, logic [127:0] seen, bit streamed,
                                       logic [31:0] tag, position_t previous);
    position_t start;
    position_t limit = version_position(hi);
    int first;
    if (!inside_chain(previous) || previous <= version_position(lo)) return 0;
    start = version_position(previous[63:32]);
    if (start < version_position(lo)) start = version_position(lo);
    first = step.above(start);
    if (first > 0) first--;
    for (int i = first; i < step.position.size() && step.position[i] < previous; i++) begin
      automatic logic [127:0] other = step.result[i];
      automatic bit reached;
      if (streamed) other[95:64] = tag;
      reached = other === seen || step.gives_at(previous, other, streamed, tag);
      for (int k = step.above(previous); k < step.position.size() && step.position[k] <= limit && !reached; k++)
        reached = step.gives(k, other, streamed, tag);
      if (!reached) return 1;
    end
    return 0;
  endfunction

  function automatic void check_result(pending_lookup p, logic [127:0] seen);
    position_t chosen;
    position_t previous = last_position;
    if (!accepts(p.item.step, p.lo, p.hi, seen, p.item.streamed, p.item.tag, last_position, chosen))
      $fatal(1, "%s: result %032h of lookup tag %08h accepted in cycle %0d, versions %0d to %0d (not below v%s), expected%s",
             where(p.item.line), seen, p.item.tag, p.accepted, p.lo, p.hi, position_image(last_position),
             p.item.step.image());
    last_position = chosen;
    total_results++;
    if (seen[127]) begin
      total_hits++;
      winners[seen[63:0]] = 1'b1;
    end else begin
      total_misses++;
    end
    if (p.lo != p.hi) total_open_windows++;
    if (inside_chain(chosen)) begin
      automatic bit whole = 1'b0;
      total_middles++;
      for (int v = p.lo; v <= p.hi && !whole; v++)
        whole = p.item.step.gives_at(version_position(v), seen, p.item.streamed, p.item.tag);
      if (!whole) total_between++;
    end
    if (held_in_chain(p.item.step, p.lo, p.hi, seen, p.item.streamed, p.item.tag, previous)) total_held_in_chain++;
    if (p.item.key != null) count_events(p, seen);
  endfunction

  // The order check on a made-up insert, command 1, whose chain moves two blocks in its commit changes
  // 1 and 2 before the rule's own. Key a finds the first block, key b the second and key c the new rule.
  // Key d changes at the first move and again at the rule's commit, and key e returns to its old result
  // at the second move. Each sequence is looked up in the window of versions 0 to 1.
  function automatic bit order_accepted(step_fn step[$], logic [127:0] seen[$]);
    position_t last = '0;
    position_t chosen;
    foreach (step[i]) begin
      if (!accepts(step[i], 0, 1, seen[i], 1'b0, 32'd0, last, chosen)) return 0;
      last = chosen;
    end
    return 1;
  endfunction

  function automatic bit accepted_alone(step_fn step, int lo, int hi, logic [127:0] seen, bit streamed, logic [31:0] tag,
                                        output position_t chosen);
    return accepts(step, lo, hi, seen, streamed, tag, '0, chosen);
  endfunction

  function automatic int check_order_self();
    step_fn a = new();
    step_fn b = new();
    step_fn c = new();
    step_fn d = new();
    step_fn e = new();
    step_fn streamed = new();
    position_t first_move = {32'd0, 32'd1};
    position_t chosen;
    int checks = 0;
    a.position = '{version_position(0), first_move};
    a.result = '{128'ha0, 128'ha1};
    b.position = '{version_position(0), {32'd0, 32'd2}};
    b.result = '{128'hb0, 128'hb1};
    c.position = '{version_position(0), version_position(1)};
    c.result = '{128'hc0, 128'hc1};
    d.position = '{version_position(0), first_move, version_position(1)};
    d.result = '{128'hd0, 128'hd1, 128'hd2};
    e.position = '{version_position(0), first_move, {32'd0, 32'd2}, version_position(1)};
    e.result = '{128'he0, 128'he1, 128'he0, 128'he1};
    checks++;
    if (!order_accepted('{b, a, b, a, c, c, a}, '{128'hb0, 128'ha1, 128'hb1, 128'ha1, 128'hc0, 128'hc1, 128'ha1}))
      $fatal(1, "%s: order check refuses the commit changes of a chain in their order", test_name);
    checks++;
    if (order_accepted('{b, a}, '{128'hb1, 128'ha0}))
      $fatal(1, "%s: order check accepts the second block's move before the first block's", test_name);
    checks++;
    if (order_accepted('{a, a}, '{128'ha1, 128'ha0}))
      $fatal(1, "%s: order check accepts a block's move undone", test_name);
    checks++;
    if (order_accepted('{c, b}, '{128'hc1, 128'hb0}))
      $fatal(1, "%s: order check accepts the rule's commit change before a block's move", test_name);
    checks++;
    if (!order_accepted('{e, e}, '{128'he1, 128'he0}))
      $fatal(1, "%s: order check refuses a result that a later state of the chain gives again", test_name);
    checks++;
    if (accepted_alone(c, 0, 0, 128'hc1, 1'b0, 32'd0, chosen))
      $fatal(1, "%s: order check accepts a command after the last header", test_name);
    checks++;
    if (accepted_alone(a, 0, 0, 128'ha1, 1'b0, 32'd0, chosen))
      $fatal(1, "%s: order check accepts a block move of a command before its header", test_name);
    checks++;
    if (accepted_alone(a, 1, 1, 128'ha0, 1'b0, 32'd0, chosen))
      $fatal(1, "%s: order check accepts a state before the last completion", test_name);
    checks++;
    if (accepted_alone(d, 1, 1, 128'hd1, 1'b0, 32'd0, chosen))
      $fatal(1, "%s: order check accepts a state inside a command after its completion", test_name);
    checks++;
    foreach (d.position[i])
      if (!accepted_alone(d, 0, 1, d.result[i], 1'b0, 32'd0, chosen) || chosen != d.position[i])
        $fatal(1, "%s: order check places result %032h other than at v%s, the only state that gives it", test_name,
               d.result[i], position_image(d.position[i]));
    checks++;
    streamed.position = '{version_position(0)};
    streamed.result = '{{1'b1, 31'd0, 32'h0000_1111, 64'h77}};
    if (!accepted_alone(streamed, 0, 0, {1'b1, 31'd0, 32'h0000_2222, 64'h77}, 1'b1, 32'h0000_2222, chosen) ||
        accepted_alone(streamed, 0, 0, {1'b1, 31'd0, 32'h0000_3333, 64'h77}, 1'b1, 32'h0000_2222, chosen))
      $fatal(1, "%s: order check does not compare the tag of a streamed lookup", test_name);

    // results after a result of key a placed at the first move
    checks++;
    if (!held_in_chain(a, 0, 1, 128'ha1, 1'b0, 32'd0, first_move) ||
        !held_in_chain(d, 0, 1, 128'hd1, 1'b0, 32'd0, first_move))
      $fatal(1, "%s: chain count misses a result whose key's old result the order excluded", test_name);
    checks++;
    if (held_in_chain(c, 0, 1, 128'hc1, 1'b0, 32'd0, first_move) ||
        held_in_chain(e, 0, 1, 128'he1, 1'b0, 32'd0, first_move))
      $fatal(1, "%s: chain count takes a result whose key's other results stay in reach", test_name);
    return checks;
  endfunction

  // a focus result counts once for every kind of change that its window spans, and apart once more
  // when it differs from the key's result before that change
  function automatic void count_events(pending_lookup p, logic [127:0] seen);
    bit moved = 1'b0;
    bit moved_seen = 1'b0;
    bit inserted = 1'b0;
    bit inserted_seen = 1'b0;
    bit deleted = 1'b0;
    bit deleted_seen = 1'b0;
    pool_key key = p.item.key;
    focus_results++;
    foreach (key.event_version[i]) begin
      automatic int v = key.event_version[i];
      if (v > p.lo && v <= p.hi) begin
        automatic logic [127:0] earlier = key.step.at(version_position(v - 1));
        automatic bit changed;
        earlier[95:64] = p.item.tag;
        changed = earlier !== seen;
        case (key.event_kind[i])
          "m": begin
            moved = 1'b1;
            moved_seen |= changed;
          end
          "i": begin
            inserted = 1'b1;
            inserted_seen |= changed;
          end
          default: begin
            deleted = 1'b1;
            deleted_seen |= changed;
          end
        endcase
      end
    end
    focus_moved += int'(moved);
    focus_moved_seen += int'(moved_seen);
    focus_inserted += int'(inserted);
    focus_inserted_seen += int'(inserted_seen);
    focus_deleted += int'(deleted);
    focus_deleted_seen += int'(deleted_seen);
  endfunction

  always @(posedge clk) begin
    automatic bit lookup_moved = lookup_tvalid && lookup_tready;
    automatic bit result_moved = result_tvalid && result_tready;
    automatic bit cmd_moved = cmd_tvalid && cmd_tready;
    automatic bit cpl_moved = cpl_tvalid && cpl_tready;
    automatic bit aw_moved = awvalid && awready;
    automatic bit w_moved = wvalid && wready;
    automatic bit b_moved = bvalid && bready;
    automatic bit ar_moved = arvalid && arready;
    automatic bit r_moved = rvalid && rready;
    automatic bit first_after = was_in_reset && !in_reset;
    automatic bit read_counted = (ar_moved && !ar_poll) || (r_moved && !(read_polled.size() != 0 && read_polled[0]));
    automatic bit busy;
    was_in_reset = in_reset;
    if (verbose) begin
      if (lookup_moved) $display("%0d lookup %09h", now, lookup_tuser);
      if (result_moved) $display("%0d result %032h", now, result_tdata);
      if (cmd_moved) $display("%0d cmd %032h%s", now, cmd_tdata, cmd_tlast ? " last" : "");
      if (cpl_moved) $display("%0d cpl %032h", now, cpl_tdata);
      if (aw_moved) $display("%0d write %03h %08h", now, awaddr, wdata);
      if (b_moved) $display("%0d bresp %0d", now, bresp);
      if (ar_moved) $display("%0d read %03h", now, araddr);
      if (r_moved) $display("%0d rdata %08h %0d", now, rdata, rresp);
    end

    if (in_reset) begin
      read_taken.delete();
      read_status.delete();
      read_polled.delete();
      status_taken.delete();
      status_entries.delete();
      write_taken.delete();
      write_answered.delete();
      write_profile.delete();
      write_pruned = 1'b0;
      wait_taken.delete();
      wait_answered.delete();
      if (started && (lookup_tready || cmd_tready || awready || wready || arready || result_tvalid || cpl_tvalid || bvalid || rvalid))
        $fatal(1, "%s: %s", where(0), quiet_image());
    end else begin
      // first cycle after a reset in traffic
      if (first_after && reset_probe) begin
        reset_probe = 1'b0;
        if (!lookup_moved) $fatal(1, "%s: lookup not offered and taken in the first cycle after reset", where(0));
        if (!cmd_moved) $fatal(1, "%s: command not offered and taken in the first cycle after reset", where(0));
        if (!(aw_moved && w_moved)) $fatal(1, "%s: write not offered and taken in the first cycle after reset", where(0));
        if (!ar_moved) $fatal(1, "%s: read not offered and taken in the first cycle after reset", where(0));
      end

      // lookup acceptance
      if (outstanding.size() >= OutstandingLimit && lookup_tready)
        $fatal(1, "%s: lookup_tready high with %0d lookups outstanding", where(0), outstanding.size());
      if (outstanding.size() < OutstandingLimit && !lookup_tready) begin
        if (cmds_in_progress == 0)
          $fatal(1, "%s: lookup_tready low with %0d outstanding and no command in progress", where(0), outstanding.size());
        if (now - last_write_slot < WriteSpacing)
          $fatal(1, "%s: write slots in cycles %0d and %0d, closer than %0d", where(0), last_write_slot, now, WriteSpacing);
        if (now - last_write_slot == WriteSpacing) spaced_pairs++;
        last_write_slot = now;
        slot_cycles.push_back(now);
        slot_count++;
        if (measuring) window_slots++;
      end
      // a slot in a cycle at the outstanding limit cannot be seen at the port
      if (outstanding.size() >= OutstandingLimit) slot_hidden++;

      // result timing
      if (outstanding.size() != 0) begin
        automatic int due = outstanding[0].accepted + LookupLatency;
        if (last_result_move + 1 > due) due = last_result_move + 1;
        if (now < due && result_tvalid)
          $fatal(1, "%s: result offered in cycle %0d, due in cycle %0d", where(outstanding[0].item.line), now, due);
        if (now >= due && !result_tvalid)
          $fatal(1, "%s: result not offered in cycle %0d, due in cycle %0d", where(outstanding[0].item.line), now, due);
      end else if (result_tvalid) begin
        $fatal(1, "%s: result offered with no lookup outstanding", where(0));
      end

      // results waiting and arriving at the port
      begin
        automatic int waiting = 0;
        automatic bit arrival = 1'b0;
        foreach (outstanding[k]) begin
          if (outstanding[k].accepted + LookupLatency < now) waiting++;
          else if (outstanding[k].accepted + LookupLatency == now) arrival = 1'b1;
        end
        if (waiting != 0 || arrival) result_bins[waiting][arrival][result_moved]++;
      end

      // completions first offered, within the limit of their command
      if (cpl_tvalid && !cpl_counted) begin
        if (cpl_expect.size() != 0) begin
          automatic cmd_item c = cpl_expect[0];
          automatic int start = c.last_beat > cpl_previous ? c.last_beat : cpl_previous;
          automatic bit waited = profile_wait_last >= start;
          automatic int limit = completion_limit(c, waited);
          automatic real margin = real'(now - start) / real'(limit);
          if (c.last_beat < 0)
            $fatal(1, "%s: completion offered before the last beat of its command was taken", where(c.line));
          if (now - start > limit)
            $fatal(1, "%s: completion offered %0d cycles after cycle %0d, the limit is %0d for %s%s", where(c.line),
                   now - start, start, limit, terms_image(c), string'(waited ? " with a profile write waiting" : ""));
          completions_timed++;
          if (waited) completions_waited++;
          c.offered_at = now;
          if (c.settle >= 0) count_settle(c);
          if (margin > completion_margin) begin
            completion_margin = margin;
            completion_margin_cycles = now - start;
            completion_margin_limit = limit;
            completion_margin_line = c.line;
            completion_margin_waited = waited;
          end
        end
        cpl_offered++;
        cpl_counted = 1'b1;
      end
      // a completion not offered by the limit that a wait of every commit change would give is late
      // whatever comes after
      if (!cpl_counted && cpl_expect.size() != 0 && cpl_expect[0].last_beat >= 0) begin
        automatic cmd_item c = cpl_expect[0];
        automatic int start = c.last_beat > cpl_previous ? c.last_beat : cpl_previous;
        if (now - start >= completion_limit(c, 1'b1))
          $fatal(1, "%s: completion not offered %0d cycles after cycle %0d, the limit is %0d for %s", where(c.line),
                 now - start, start, completion_limit(c, 1'b1), terms_image(c));
      end
      if (cpl_tvalid && !cpl_tlast) $fatal(1, "%s: cpl_tlast low on a completion", where(0));

      // results
      if (result_moved && outstanding.size() != 0) begin
        automatic pending_lookup p = outstanding.pop_front();
        automatic int latency = now - p.accepted;
        check_result(p, result_tdata);
        last_result_move = now;
        if (latency == LookupLatency) total_on_time++;
        else total_after_stall++;
        if (latency > latency_longest) latency_longest = latency;
        if (p.in_window) begin
          window_results++;
          if (latency > window_latency_max) window_latency_max = latency;
          if (latency < window_latency_min) window_latency_min = latency;
        end
        if (p.after_stall) begin
          stall_results++;
          if (latency > stall_latency_max) stall_latency_max = latency;
        end
      end

      // lookups
      if (lookup_moved) begin
        automatic pending_lookup p = new();
        if (lookup_inflight.size() == 0) $fatal(1, "%s: lookup transfer with nothing offered", where(0));
        p.item = lookup_inflight.pop_front();
        if (lookup_tuser !== {p.item.profile, p.item.tag} || lookup_tdata !== p.item.fv)
          $fatal(1, "%s: lookup payload differs from the offered lookup", where(p.item.line));
        p.accepted = now;
        p.lo = cpl_offered;
        p.hi = hdr_count;
        if (p.item.key != null && (p.lo < p.item.key.first || p.hi > p.item.key.last))
          $fatal(1, "%s: focus key of command %0d taken at versions %0d to %0d, its results are known for %0d to %0d only",
                 where(0), p.item.key.command, p.lo, p.hi, p.item.key.first, p.item.key.last);
        p.in_window = measuring;
        p.after_stall = stall_mode && now > stall_end;
        outstanding.push_back(p);
      end

      // intake pauses on a header with fewer than four commands in progress
      if (cmd_tvalid && !cmd_tready && !in_packet && cmds_in_progress < CommandLimit) begin
        automatic int start;
        automatic int line = cmds_in_progress < cpl_expect.size() ? cpl_expect[cmds_in_progress].line : 0;
        if (!pause_on) begin
          pause_on = 1'b1;
          pause_first = now;
          pause_after = headers_since_reset;
        end
        start = pause_start();
        if (pause_after != 0 && start >= 0 && now - start >= PauseLimit)
          $fatal(1, "%s: header held from cycle %0d to cycle %0d after command %0d since reset, limit %0d from cycle %0d",
                 where(line), pause_first, now, pause_after, PauseLimit, start);
      end
      if (pause_on && cmd_moved && !in_packet) begin
        automatic int start = pause_start();
        automatic int line = cmds_in_progress < cpl_expect.size() ? cpl_expect[cmds_in_progress].line : 0;
        if (pause_after == 0) begin
          pauses_first_command++;
        end else if (start < 0) begin
          pauses_early++;
        end else begin
          automatic real margin = real'(now - start) / real'(PauseLimit);
          if (now - start > PauseLimit)
            $fatal(1, "%s: header taken %0d cycles after cycle %0d, limit %0d", where(line), now - start, start,
                   PauseLimit);
          pauses_timed++;
          if (margin > pause_margin) begin
            pause_margin = margin;
            pause_margin_cycles = now - start;
            pause_margin_line = line;
          end
        end
        pause_on = 1'b0;
      end

      // commands
      if (cmd_tvalid && !cmd_tready && in_packet && packet != null && packet.prompt > 0)
        $fatal(1, "%s: beat %0d after the header of a prompt command held back with %0d commands in progress",
               where(packet.line), packet_beat, cmds_in_progress);
      if (cmd_moved) begin
        if (!in_packet) begin
          automatic cmd_item previous = packet;
          if (cmds_in_progress >= CommandLimit)
            $fatal(1, "%s: header taken with %0d commands in progress", where(0), cmds_in_progress);
          packet = cmds_in_progress < cpl_expect.size() ? cpl_expect[cmds_in_progress] : null;
          packet_beat = 0;
          if (packet != null) begin
            packet.header_at = now;
            packet.idle_cycles = cmd_idle;
            packet.earlier = previous;
            if (packet.settle >= 0 && (previous == null || previous.line != packet.earlier_line))
              $fatal(1, "%s: settle command taken after the command of case line %0d, not after line %0d",
                     where(packet.line), previous == null ? 0 : previous.line, packet.earlier_line);
          end
          if (packet != null && packet.prompt > 0 && cmds_in_progress + 1 != packet.prompt)
            $fatal(1, "%s: header taken with %0d commands in progress, the case needs it to make %0d", where(packet.line),
                   cmds_in_progress, packet.prompt);
          hdr_count++;
          headers_since_reset++;
          cmds_in_progress++;
          last_hdr_move = now;
        end
        packet_beat++;
        in_packet = !cmd_tlast;
        if (cmd_tlast && packet != null) packet.last_beat = now;
        if (packet != null && packet.prompt > 0) begin
          if (packet_beat > 1) prompt_beats++;
          if (!in_packet) prompt_commands++;
        end
      end

      // cycles with no beat offered since the last beat of a command
      if (cmd_moved && cmd_tlast) cmd_idle = 0;
      else if (!cmd_tvalid) cmd_idle++;

      // completions
      if (cpl_tvalid && now == cpl_last_transfer + 1) cpl_follow[cpl_left]++;
      if (cpl_moved) begin
        automatic cmd_item c;
        if (cpl_expect.size() == 0) $fatal(1, "%s: completion with no command", where(0));
        c = cpl_expect.pop_front();
        if (cpl_tdata !== c.cpl) $fatal(1, "%s: completion %032h, expected %032h", where(c.line), cpl_tdata, c.cpl);
        cmds_in_progress--;
        cpl_left = cmds_in_progress < CommandLimit ? 2'(cmds_in_progress) : 2'(CommandLimit - 1);
        if (now == cpl_last_transfer + 1) cpl_back_to_back[cpl_left]++;
        cpl_last_transfer = now;
        cpl_counted = 1'b0;
        cpl_transfers.push_back(now);
        cpl_previous = now;
        total_completions++;
        if (cpl_tdata[7:4] != StatusOk) total_refused++;
        last_cpl_move = now;
        if (cpl_tdata[7:4] == StatusOk) begin
          if (cpl_tdata[3:0] == OpInsert) occupancy += int'(cpl_tdata[47:32]);
          if (cpl_tdata[3:0] == OpDelete) occupancy -= int'(cpl_tdata[47:32]);
        end
        if (measuring) begin
          window_cmds_done++;
          window_last_cpl = now;
          if (cpl_tdata[7:4] == StatusOk) window_ok++;
          else window_refused++;
          if (cpl_tdata[7:4] == StatusOk && cpl_tdata[3:0] == OpInsert) begin
            window_writes += int'(cpl_tdata[47:32]) + int'(cpl_tdata[63:48]);
            window_inserts++;
          end
        end
      end

      // register port
      if (aw_moved != w_moved) $fatal(1, "%s: awready and wready not together", where(0));
      if (awvalid && wvalid && !b_pending && !aw_moved)
        $fatal(1, "%s: write offered with no response waiting but not taken", where(0));
      if (bvalid && !b_pending) $fatal(1, "%s: write response with no write taken", where(0));
      if ((awvalid && wvalid && b_pending) || (arvalid && r_pending)) total_held++;
      if (aw_moved && b_pending) $fatal(1, "%s: write taken while the previous write's response waits", where(0));
      if (ar_moved && r_pending) $fatal(1, "%s: read taken while the previous read's response waits", where(0));
      // a profile write waits for older commit changes, every other write is answered at once
      if (b_pending && now == b_due && !bvalid) begin
        if (b_profile)
          $fatal(1, "%s: profile write response not offered within %0d cycles of the write", where(0),
                 ProfileWriteWait + 1);
        $fatal(1, "%s: write response not offered in the cycle after the write", where(0));
      end
      if (b_pending && b_profile && !b_seen && bvalid) begin
        if (now - last_write_move < 2)
          $fatal(1, "%s: profile write answered in the cycle after the write", where(0));
        b_seen = 1'b1;
        profile_responses++;
        if (now - last_write_move > profile_response_longest) profile_response_longest = now - last_write_move;
      end
      if (aw_moved) begin
        b_pending = 1'b1;
        b_seen = 1'b0;
        last_write_move = now;
        b_profile = awaddr inside {[12'h100 : 12'h17f]} && awaddr[4:2] != 3'd3;
        b_due = b_profile ? now + ProfileWriteWait + 1 : now + 1;
      end
      if (b_moved) b_pending = 1'b0;
      if (b_pending && b_profile && !b_seen) profile_wait_last = now;
      if (arvalid && !r_pending && !ar_moved) $fatal(1, "%s: read offered with no response waiting but not taken", where(0));
      if (rvalid && !r_pending) $fatal(1, "%s: read response with no read taken", where(0));
      if (r_pending && now == r_due && !rvalid) $fatal(1, "%s: read response not offered in the cycle after the read", where(0));
      if (ar_moved) begin
        r_pending = 1'b1;
        r_due = now + 1;
        last_read_move = now;
        if (!ar_poll) foreach (reads[k]) begin
          if (!reads[k].taken) begin
            reads[k].taken = 1'b1;
            if (reads[k].live) begin
              reads[k].data = tally(reads[k].addr);
              total_live++;
            end
            break;
          end
        end
      end

      // waits against STATUS
      if (bvalid && write_answered.size() != 0 && write_answered[$] < 0) begin
        write_answered[$] = now;
        if (write_profile[$]) begin
          wait_taken.push_back(write_taken[$]);
          wait_answered.push_back(now);
        end
      end
      if (aw_moved) begin
        write_taken.push_back(now);
        write_answered.push_back(-1);
        write_profile.push_back(b_profile);
        if (write_taken.size() > 16) begin
          void'(write_taken.pop_front());
          void'(write_answered.pop_front());
          void'(write_profile.pop_front());
          write_pruned = 1'b1;
        end
      end
      if (r_moved && read_taken.size() != 0) begin
        if (read_polled[0] && rresp !== 2'b00) $fatal(1, "%s: STATUS poll answered with rresp %0d", where(0), rresp);
        if (read_status[0] && rresp === 2'b00) begin
          status_taken.push_back(read_taken[0]);
          status_entries.push_back(int'(rdata[29:16]));
          if (status_taken.size() > 64) begin
            void'(status_taken.pop_front());
            void'(status_entries.pop_front());
          end
          check_waiting(read_taken[0], rdata[4]);
        end
        if (read_polled[0]) total_polls++;
        void'(read_taken.pop_front());
        void'(read_status.pop_front());
        void'(read_polled.pop_front());
      end
      if (ar_moved) begin
        read_taken.push_back(now);
        read_status.push_back(araddr[11:2] == StatusAddress[11:2]);
        read_polled.push_back(ar_poll);
      end
      while (wait_taken.size() != 0 && (read_taken.size() == 0 || read_taken[0] > wait_taken[0])) begin
        check_wait(wait_taken[0], wait_answered[0]);
        void'(wait_taken.pop_front());
        void'(wait_answered.pop_front());
      end

      // counters, after the reads of this cycle have taken their values
      if (lookup_moved) tally_lookups++;
      if (result_moved && result_tdata[127]) tally_hits++;
      if (cpl_moved) begin
        if (cpl_tdata[7:4] == StatusOk) tally_ok++;
        else tally_refused++;
        tally_moves += int'(cpl_tdata[63:48]);
      end
      if (r_moved) r_pending = 1'b0;

      // window statistics
      if (measuring) begin
        window_cycles++;
        window_occ_sum += occupancy;
        if (occupancy < window_occ_min) window_occ_min = occupancy;
        if (occupancy > window_occ_max) window_occ_max = occupancy;
        if (lookup_tvalid && (window_cmds == 0 || window_cmds_done < window_cmds)) begin
          window_offer_cycles++;
          if (lookup_moved) window_accepts++;
        end
      end
    end

    // watchdog
    busy = lookup_queue.size() != 0 || outstanding.size() != 0 || lookup_inflight.size() != 0 || cmd_queue.size() != 0 ||
           cpl_expect.size() != 0 || axi_queue.size() != 0 || !registers_idle();
    if (lookup_moved || result_moved || cmd_moved || cpl_moved || aw_moved || b_moved || read_counted || !busy) quiet = 0;
    else quiet++;
    if (quiet > WatchdogCycles) $fatal(1, "%s: watchdog, no transfer for %0d cycles", where(0), quiet);
    if (now > cycle_limit) $fatal(1, "%s: watchdog, run longer than %0d cycles", where(0), cycle_limit);
  end

  // handshake stability
  a_lookup_held :
  assert property (@(posedge clk) disable iff (in_reset)
    lookup_tvalid && !lookup_tready |=> lookup_tvalid && $stable(lookup_tdata) && $stable(lookup_tuser))
  else $fatal(1, "lookup payload changed before its transfer");
  a_result_held :
  assert property (@(posedge clk) disable iff (in_reset)
    result_tvalid && !result_tready |=> result_tvalid && $stable(result_tdata))
  else $fatal(1, "result dropped or changed before its transfer");
  a_cmd_held :
  assert property (@(posedge clk) disable iff (in_reset)
    cmd_tvalid && !cmd_tready |=> cmd_tvalid && $stable(cmd_tdata) && $stable(cmd_tlast))
  else $fatal(1, "command beat changed before its transfer");
  a_cpl_held :
  assert property (@(posedge clk) disable iff (in_reset)
    cpl_tvalid && !cpl_tready |=> cpl_tvalid && $stable(cpl_tdata) && $stable(cpl_tlast))
  else $fatal(1, "completion dropped or changed before its transfer");
  a_aw_held :
  assert property (@(posedge clk) disable iff (in_reset) awvalid && !awready |=> awvalid && $stable(awaddr))
  else $fatal(1, "write address changed before its transfer");
  a_w_held :
  assert property (@(posedge clk) disable iff (in_reset) wvalid && !wready |=> wvalid && $stable(wdata) && $stable(wstrb))
  else $fatal(1, "write data changed before its transfer");
  a_b_held :
  assert property (@(posedge clk) disable iff (in_reset) bvalid && !bready |=> bvalid && $stable(bresp))
  else $fatal(1, "write response dropped or changed before its transfer");
  a_ar_held :
  assert property (@(posedge clk) disable iff (in_reset) arvalid && !arready |=> arvalid && $stable(araddr))
  else $fatal(1, "read address changed before its transfer");
  a_r_held :
  assert property (@(posedge clk) disable iff (in_reset) rvalid && !rready |=> rvalid && $stable(rdata) && $stable(rresp))
  else $fatal(1, "read response dropped or changed before its transfer");

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset && started |->
    !(lookup_tready || cmd_tready || awready || wready || arready || result_tvalid || cpl_tvalid || bvalid || rvalid))
  else $fatal(1, "%s", quiet_image());

  // sequencing
  function automatic bit drained();
    return !in_reset && lookup_queue.size() == 0 && lookup_inflight.size() == 0 && outstanding.size() == 0 &&
           cmd_queue.size() == 0 && cmd_cur == null && cpl_expect.size() == 0 && axi_queue.size() == 0 &&
           registers_idle() && !poll_busy;
  endfunction

  function automatic bit ports_quiet();
    return !in_reset && cmd_queue.size() == 0 && cmd_cur == null && cpl_expect.size() == 0 && axi_queue.size() == 0 &&
           registers_idle() && !poll_busy;
  endfunction

  task automatic wait_drained();
    while (!drained()) @(negedge clk);
  endtask

  function automatic void open_window();
    measuring = 1'b1;
    window_start = now;
    window_cmds = 0;
    window_cmds_done = 0;
    window_offer_cycles = 0;
    window_accepts = 0;
    window_latency_max = 0;
    window_latency_min = 1 << 30;
    window_results = 0;
    window_ok = 0;
    window_refused = 0;
    window_writes = 0;
    window_inserts = 0;
    window_slots = 0;
    window_last_cpl = now;
    window_occ_min = occupancy;
    window_occ_max = occupancy;
    window_occ_sum = 0;
    window_cycles = 0;
  endfunction

  function automatic void close_window(string name);
    bit missed = 1'b0;
    measuring = 1'b0;
    if (window_results == 0 && window_cmds == 0) $fatal(1, "%s: measurement %s saw no traffic", where(0), name);
    if (window_results != 0) begin
      automatic real rate = window_offer_cycles == 0 ? 0.0 : real'(window_accepts) / real'(window_offer_cycles);
      $display("measure lookup_rate %0.4f target %0.4f (make test-%s)", rate, LookupRateTarget, test_name);
      $display("measure latency min %0d max %0d target %0d (make test-%s)", window_latency_min, window_latency_max,
               LatencyTarget, test_name);
      if (window_offer_cycles == 0 || rate < LookupRateTarget) missed = 1'b1;
      if (window_latency_max > LatencyTarget) missed = 1'b1;
    end
    if (window_cmds != 0) begin
      automatic int span = window_last_cpl - window_start;
      automatic real rate = span <= 0 ? 0.0 : real'(window_ok) * ClockHz / real'(span);
      $display("measure command_rate %0.3e target %0.0e (make test-%s)", rate, CommandRateTarget, test_name);
      $display("measure commands ok %0d refused %0d over %0d cycles (make test-%s)", window_ok, window_refused, span,
               test_name);
      $display("measure entry_writes %0d, %0.1f cycles each (make test-%s)", window_writes,
               window_writes == 0 ? 0.0 : real'(span) / real'(window_writes), test_name);
      $display("measure write_slots %0d, %0.1f cycles each (make test-%s)", window_slots,
               window_slots == 0 ? 0.0 : real'(span) / real'(window_slots), test_name);
      if (window_inserts != 0)
        $display("measure per insert over %0d inserts: write slots %0.2f, entry writes %0.2f (make test-%s)",
                 window_inserts, real'(window_slots) / real'(window_inserts),
                 real'(window_writes) / real'(window_inserts), test_name);
      $display("measure occupancy min %0d mean %0.1f max %0d entries (make test-%s)", window_occ_min,
               window_cycles == 0 ? 0.0 : window_occ_sum / window_cycles, window_occ_max, test_name);
      if (rate < CommandRateTarget) missed = 1'b1;
    end
    // the run goes on so that every later check is still made, and fails at its end
    if (missed) begin
      $display("measure %s missed a target (make test-%s)", name, test_name);
      targets_missed++;
    end
  endfunction

  // A window cut by a reset can have fewer slots than the model gives, and one with cycles at the
  // outstanding limit can hide some, so those windows are checked against bounds.
  function automatic void check_slots(case_record r, bit cut);
    if (cut) begin
      if (slot_count > r.slots)
        $fatal(1, "%s: %0d write slots before the reset, the model gives at most %0d", where(r.line), slot_count, r.slots);
      slot_windows_cut++;
    end else if (slot_hidden == 0) begin
      if (slot_count != r.slots)
        $fatal(1, "%s: %0d write slots in the window, the model gives %0d", where(r.line), slot_count, r.slots);
      slot_windows_exact++;
    end else begin
      if (slot_count > r.slots || slot_count + slot_hidden < r.slots)
        $fatal(1, "%s: %0d write slots seen and %0d cycles at the outstanding limit, the model gives %0d", where(r.line),
               slot_count, slot_hidden, r.slots);
      slot_windows_bounded++;
    end
    total_slots += slot_count;
    slot_count = 0;
    slot_hidden = 0;
  endfunction

  function automatic void flush(int base);
    epoch++;
    lookup_queue.delete();
    lookup_inflight.delete();
    outstanding.delete();
    cmd_queue.delete();
    cpl_expect.delete();
    axi_queue.delete();
    packet = null;
    hdr_count = base;
    cpl_offered = base;
    last_position = version_position(base);
    cpl_counted = 1'b0;
    cmds_in_progress = 0;
    in_packet = 1'b0;
    headers_since_reset = 0;
    cpl_transfers.delete();
    cpl_previous = -1;
    cmd_idle = 1 << 20;
    pause_on = 1'b0;
    b_pending = 1'b0;
    r_pending = 1'b0;
    last_result_move = -1000;
    last_write_slot = -1000;
    occupancy = 0;
    tally_lookups = 0;
    tally_hits = 0;
    tally_ok = 0;
    tally_refused = 0;
    tally_moves = 0;
    cpl_hold_end = 0;
    pace_end = '{0, 0};
    stall_mode = 1'b0;
    skew_cpl_hold = 1'b0;
    focus_on = 1'b0;
  endfunction

  function automatic cmd_item make_cmd(case_record r);
    cmd_item c = new();
    c.beats = r.beats;
    c.cpl = r.cpl;
    c.line = r.line;
    c.prompt = r.prompt;
    c.rules_before = r.rules_before;
    c.slots_used = r.slots_used;
    c.blocks_moved = r.blocks_moved;
    c.commit_changes = r.commit_changes;
    c.settle = r.settle;
    c.settle_over = r.settle_over;
    c.settle_gap = r.settle_gap;
    c.earlier_line = r.earlier != null ? r.earlier.line : -1;
    return c;
  endfunction

  function automatic axi_item make_axi(case_record r);
    axi_item a = new();
    a.write = r.kind == REC_CFG;
    a.addr = r.addr;
    a.data = r.data;
    a.strb = r.strb;
    a.resp = r.resp;
    a.line = r.line;
    a.live = r.live;
    return a;
  endfunction

  // Every count of waiting results is reached with an arrival and a transfer, with an arrival alone and
  // with a transfer alone, where the limit of 15 outstanding lookups allows it.
  function automatic void report_queues();
    int reached = 0;
    int needed = 0;
    string missed = "";
    string line;
    for (int kind = 0; kind < 3; kind++) begin
      automatic bit arrival = kind != 2;
      automatic bit moved = kind != 1;
      line = "";
      for (int waiting = 0; waiting <= OutstandingLimit; waiting++) begin
        line = {line, $sformatf(" %0d", result_bins[waiting][arrival][moved])};
        if (arrival ? waiting == OutstandingLimit : waiting == 0) continue;
        needed++;
        if (result_bins[waiting][arrival][moved] != 0) reached++;
        else missed = {missed, $sformatf(" %0d%s%s", waiting, arrival ? "a" : "", moved ? "t" : "")};
      end
      if (kind == 0)
        $display("results waiting 0 to %0d in cycles with an arrival and a transfer:%s", OutstandingLimit, line);
      if (kind == 1) $display("results waiting 0 to %0d in cycles with an arrival alone:%s", OutstandingLimit, line);
      if (kind == 2) $display("results waiting 0 to %0d in cycles with a transfer alone:%s", OutstandingLimit, line);
    end
    $display("measure result port cycles by results waiting, arrival and transfer: %0d of %0d reached (make test-%s)",
             reached, needed, test_name);
    if (result_bins_needed && reached != needed) begin
      $display("result port cycles never reached (waiting count, a for arrival, t for transfer):%s", missed);
      targets_missed++;
    end
    $display("measure completion transfers one cycle after the one before, by commands left in progress 0 to 3: %0d %0d %0d %0d (make test-%s)",
             cpl_back_to_back[0], cpl_back_to_back[1], cpl_back_to_back[2], cpl_back_to_back[3], test_name);
    $display("measure completions offered one cycle after the transfer before them, by commands left in progress 1 to 3: %0d %0d %0d (make test-%s)",
             cpl_follow[1], cpl_follow[2], cpl_follow[3], test_name);
    if (cpl_bins_needed && (cpl_back_to_back[0] == 0 || cpl_back_to_back[1] == 0 || cpl_back_to_back[2] == 0 ||
                            cpl_follow[1] == 0 || cpl_follow[2] == 0 || cpl_follow[3] == 0)) begin
      $display("completion port: a transfer count above is zero");
      targets_missed++;
    end
    if (total_resets != 0)
      $display("measure resets with results waiting and a completion offered: %0d of %0d (make test-%s)", resets_loaded,
               total_resets, test_name);
    if (reset_bins_needed && (total_resets == 0 || resets_loaded != total_resets)) begin
      $display("reset without results waiting or without a completion offered");
      targets_missed++;
    end
  endfunction

  // A negative span from a completion offer is a header taken before that offer.
  function automatic void report_settle();
    bit missed = 1'b0;
    for (int change = 0; change < SettleChanges; change++) begin
      // moves and other_delete are named only by the sweep cases
      if (change >= 4 && settle_seen[change][0] + settle_seen[change][1] == 0) continue;
      for (int over = 0; over < 2; over++) begin
        $display("%s", $sformatf({"measure settle %s %s: %0d of %0d inserts with no idle cycle after the command",
                                  " before, header taken %0d to %0d cycles after its last beat and %0d to %0d cycles",
                                  " from the offer of its completion, own completion offered %0d to %0d cycles",
                                  " after that offer and %0d times in the next cycle (make test-%s)"}, SettleNames[change],
                                 over != 0 ? string'("over") : string'("exact"),
                                 settle_reached[change][over], settle_seen[change][over],
                                 settle_low[change][over][0], settle_high[change][over][0], settle_low[change][over][1],
                                 settle_high[change][over][1], settle_low[change][over][2], settle_high[change][over][2],
                                 settle_next[change][over], test_name));
        if (settle_reached[change][over] == 0) missed = 1'b1;
      end
    end
    if (settle_bins_needed && missed) begin
      $display("settle inserts: a change and edge above was never reached");
      targets_missed++;
    end
    report_sweep();
  endfunction

  // With +settle_sweep every change and edge must have its header taken at every gap from 1 to the largest
  // gap that its records ask for.
  function automatic void report_sweep();
    bit missed = 1'b0;
    for (int change = 0; change < SettleChanges; change++) begin
      for (int over = 0; over < 2; over++) begin
        automatic int taken = 0;
        automatic int first_missing = 0;
        if (sweep_seen[change][over] == 0) begin
          if (sweep_bins_needed) missed = 1'b1;
          continue;
        end
        for (int gap = 1; gap <= sweep_gaps[change][over]; gap++) begin
          if (sweep_taken[change][over][gap]) taken++;
          else if (first_missing == 0) first_missing = gap;
        end
        $display("%s", $sformatf({"measure settle sweep %s %s: headers taken at %0d of gaps 1 to %0d after the last",
                                  " beat before%s, %0d inserts, %0d held past their gap, header %0d to %0d cycles from",
                                  " the offer of the change's completion and %0d after it, own completion offered %0d",
                                  " to %0d cycles after that offer (make test-%s)"}, SettleNames[change],
                                 over != 0 ? string'("over") : string'("exact"), taken, sweep_gaps[change][over],
                                 first_missing != 0 ? $sformatf(", first missing %0d", first_missing) : string'(""),
                                 sweep_seen[change][over], sweep_late[change][over], sweep_low[change][over][0],
                                 sweep_high[change][over][0], sweep_after[change][over], sweep_low[change][over][1],
                                 sweep_high[change][over][1], test_name));
        if (taken != sweep_gaps[change][over]) missed = 1'b1;
      end
    end
    if (sweep_bins_needed && missed) begin
      $display("settle sweep: a change and edge missed a gap or had no insert");
      targets_missed++;
    end
  endfunction

  function automatic void report_stress();
    int misses_needed = (total_results * StressMissPercentMin + 99) / 100;
    bit missed = 1'b0;
    $display("stress results %0d, misses %0d (at least %0d), distinct actions found %0d (at least %0d) (make test-%s)",
             total_results, total_misses, misses_needed, winners.num(), StressWinnersMin, test_name);
    $display("stress focus results %0d, each counted for a change of its key's winner in flight and apart when it differs from before the change",
             focus_results);
    $display("stress winner moved in flight %0d (at least %0d), %0d differ", focus_moved, StressMovedMin, focus_moved_seen);
    $display("stress winner inserted in flight %0d (at least %0d), %0d differ", focus_inserted, StressInsertedMin,
             focus_inserted_seen);
    $display("stress winner deleted in flight %0d (at least %0d), %0d differ", focus_deleted, StressDeletedMin,
             focus_deleted_seen);
    $display("stress results only possible between two commit changes of one command %0d (at least %0d)", total_between,
             StressBetweenMin);
    $display("stress results held above a state of a move chain by the result before them %0d (at least %0d)",
             total_held_in_chain, StressHeldInChainMin);
    if (total_misses < misses_needed || winners.num() < StressWinnersMin || focus_moved < StressMovedMin ||
        focus_inserted < StressInsertedMin || focus_deleted < StressDeletedMin || total_between < StressBetweenMin ||
        total_held_in_chain < StressHeldInChainMin)
      missed = 1'b1;
    if (missed) begin
      $display("stress below a threshold (make test-%s)", test_name);
      targets_missed++;
    end
  endfunction

  initial begin
    static string path;
    static int seed = 1;
    static int commands = 0;
    static int key_ids[$];
    static bit after_reset = 1'b0;
    static bit first_lookup = 1'b0;
    static bit first_cmd = 1'b0;
    static axi_item first_axi;
    static int axi_after_reset = 0;
    static string window_name = "";
    static bit finished = 1'b0;

    void'($value$plusargs("name=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    always_ready = $test$plusargs("always_ready");
    status_poll = $test$plusargs("status_poll");
    stress_check = $test$plusargs("stress");
    result_bins_needed = $test$plusargs("result_bins");
    cpl_bins_needed = $test$plusargs("cpl_bins");
    reset_bins_needed = $test$plusargs("reset_bins");
    settle_bins_needed = $test$plusargs("settle_bins");
    sweep_bins_needed = $test$plusargs("settle_sweep");
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("spaced_min=%d", spaced_min));
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", path)) $fatal(1, "%s: no +case=<file>", test_name);
    cases = new();
    if (!cases.load(path)) $fatal(1, "%s: %s: %s", test_name, path, cases.error);
    $display("checked the result order check and its chain count on %0d made-up sequences", check_order_self());
    foreach (cases.pool[id]) key_ids.push_back(id);

    // a falling edge at the start so that every asynchronous reset sees it
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk);
    rst_ni = 1'b1;
    while (in_reset) @(negedge clk);

    for (int i = 0; i < cases.records.size(); i++) begin
      automatic case_record r = cases.records[i];
      case (r.kind)
        REC_CFG, REC_RD: begin
          automatic axi_item a = make_axi(r);
          if (after_reset) begin
            axi_after_reset++;
            if (axi_after_reset == 1) begin
              a.prompt = 1'b1;
              first_axi = a;
            end else if (axi_after_reset == 2 && first_axi.write != a.write) begin
              a.prompt = 1'b1;
              first_axi.together = 1'b1;
            end
          end
          axi_queue.push_back(a);
        end
        REC_CMD: begin
          commands++;
          if (r.prompt > 0) prompt_expected++;
          if (measuring) window_cmds++;
          cmd_queue.push_back(make_cmd(r));
          first_cmd = 1'b1;
        end
        REC_LKP: begin
          automatic lookup_item l = new();
          l.profile = r.profile;
          l.tag = r.tag;
          l.fv = r.fv;
          l.step = r.step;
          l.line = r.line;
          lookup_queue.push_back(l);
          first_lookup = 1'b1;
        end
        REC_STREAM: begin
          for (int n = 0; n < r.count; n++) begin
            automatic lookup_item l = new();
            automatic pool_key k = cases.pool[key_ids[$urandom % key_ids.size()]];
            l.profile = k.profile;
            l.tag = 32'(stream_tag++);
            l.fv = k.fv;
            l.step = k.step;
            l.streamed = 1'b1;
            l.line = r.line;
            lookup_queue.push_back(l);
          end
          first_lookup = 1'b1;
        end
        REC_SYNC: begin
          wait_drained();
          check_slots(r, 1'b0);
          if (after_reset && (!first_lookup || !first_cmd || axi_after_reset < 2 || !first_axi.together))
            $fatal(1, "%s: a reset record needs a lookup, a command, a write and a read after it", where(r.line));
          after_reset = 1'b0;
          if (measuring) close_window(window_name);
          if (stall_mode) begin
            $display("measure latency_after_stall %0d target %0d over %0d results (make test-%s)", stall_latency_max,
                     LookupLatency, stall_results, test_name);
            if (stall_results == 0 || stall_latency_max != LookupLatency)
              $fatal(1, "%s: latency after the stall is not %0d", where(r.line), LookupLatency);
            stall_mode = 1'b0;
          end
        end
        REC_IDLE: repeat (r.count) @(negedge clk);
        REC_RESET: begin
          automatic int slots_before = slot_cycles.size();
          while (lookup_queue.size() != 0 || cmd_queue.size() != 0 || axi_queue.size() != 0 || in_reset)
            @(negedge clk);
          if (measuring) $fatal(1, "%s: reset inside a measurement", where(r.line));
          // the reset lands a set number of cycles after the first write slot of the commands before it
          if (r.after_slot >= 0) begin
            automatic int waited = 0;
            while (slot_cycles.size() == slots_before) begin
              waited++;
              if (waited > WatchdogCycles) $fatal(1, "%s: no write slot for the reset to follow", where(r.line));
              @(negedge clk);
            end
            // a delay of zero asserts the reset in the cycle after the slot
            if (now > slot_cycles[slots_before] + 1 + r.after_slot)
              $fatal(1, "%s: write slot in cycle %0d, but the lookups before the reset ran to cycle %0d", where(r.line),
                     slot_cycles[slots_before], now);
            while (now < slot_cycles[slots_before] + 1 + r.after_slot) @(negedge clk);
          end
          begin
            automatic int waiting = 0;
            foreach (outstanding[k]) if (outstanding[k].accepted + LookupLatency <= now) waiting++;
            $display("reset in cycle %0d with %0d results waiting, %0d commands in progress and a completion %s", now,
                     waiting, cmds_in_progress, cpl_tvalid ? "offered" : string'("not offered"));
            if (waiting != 0 && cpl_tvalid) resets_loaded++;
          end

          // the reset takes a version of its own, after the commands before it
          rst_ni = 1'b0;
          check_slots(r, 1'b1);
          commands++;
          total_resets++;
          flush(commands);
          reset_probe = 1'b1;
          after_reset = 1'b1;
          first_lookup = 1'b0;
          first_cmd = 1'b0;
          axi_after_reset = 0;
          #1;
          if (lookup_tready || cmd_tready || awready || wready || arready || result_tvalid || cpl_tvalid || bvalid || rvalid)
            $fatal(1, "%s: right after rst_ni is asserted, %s", where(r.line), quiet_image());
          fork
            begin
              repeat (r.count) @(negedge clk);
              rst_ni = 1'b1;
            end
          join_none
        end
        REC_FOCUS: focus_on = 1'b1;
        REC_MEASURE: begin
          if (measuring) $fatal(1, "%s: measurement %s opened inside %s", where(r.line), r.name, window_name);
          window_name = r.name;
          open_window();
        end
        REC_SKEW: begin
          automatic case_record pair[$];
          automatic cmd_item c;
          automatic axi_item a;
          automatic int gate;
          for (int j = i + 1; j < cases.records.size() && pair.size() < 2; j++) pair.push_back(cases.records[j]);
          if (pair.size() != 2 || pair[0].kind != REC_CMD || !(pair[1].kind == REC_CFG || (pair[1].kind == REC_RD && r.name == "hdr")))
            $fatal(1, "%s: skew must be followed by a cmd and a cfg record, or by a cmd and a rd for hdr", where(r.line));
          while (!ports_quiet()) @(negedge clk);
          c = make_cmd(pair[0]);
          a = make_axi(pair[1]);
          gate = now + 2;
          if (r.name == "cpl") begin
            c.gate = gate;
            a.after_cpl = 1'b1;
            a.skew = r.count;
            skew_cpl_hold = 1'b1;
          end else if (r.count >= 0) begin
            c.gate = gate;
            a.gate = gate + r.count;
          end else begin
            a.gate = gate;
            c.gate = gate - r.count;
          end
          commands++;
          if (measuring) window_cmds++;
          cmd_queue.push_back(c);
          axi_queue.push_back(a);
          while (!ports_quiet()) @(negedge clk);
          if (r.name == "cpl" && last_write_move - last_cpl_move != r.count)
            $fatal(1, "%s: write taken %0d cycles after the completion, %0d wanted", where(r.line),
                   last_write_move - last_cpl_move, r.count);
          if (r.name == "hdr" && a.write && last_write_move - last_hdr_move != r.count)
            $fatal(1, "%s: write taken %0d cycles after the header, %0d wanted", where(r.line),
                   last_write_move - last_hdr_move, r.count);
          if (r.name == "hdr" && !a.write && last_read_move - last_hdr_move != r.count)
            $fatal(1, "%s: read taken %0d cycles after the header, %0d wanted", where(r.line),
                   last_read_move - last_hdr_move, r.count);
        end
        REC_STALL: begin
          stall_mode = 1'b1;
          stall_end = now + r.count;
          stall_results = 0;
          stall_latency_max = 0;
        end
        REC_HOLD: cpl_hold_end = now + r.count;
        REC_PACE: begin
          automatic bit port = r.name == "cpl";
          pace_start[port] = now;
          pace_end[port] = now + r.count;
          pace_high[port] = r.high;
          pace_low[port] = r.low;
        end
        REC_PAIR: begin
          automatic axi_item read;
          automatic axi_item write;
          if (i + 2 >= cases.records.size() || cases.records[i + 1].kind != REC_RD || cases.records[i + 2].kind != REC_CFG)
            $fatal(1, "%s: pair must be followed by a rd and a cfg record", where(r.line));
          while (axi_queue.size() != 0 || !registers_idle() || poll_busy) @(negedge clk);
          read = make_axi(cases.records[i + 1]);
          write = make_axi(cases.records[i + 2]);
          read.prompt = 1'b1;
          read.together = 1'b1;
          write.prompt = 1'b1;
          axi_queue.push_back(read);
          axi_queue.push_back(write);
          while (axi_queue.size() != 0 || !registers_idle()) @(negedge clk);
          if (last_read_move != last_write_move)
            $fatal(1, "%s: read taken in cycle %0d and write in cycle %0d, one cycle wanted", where(r.line),
                   last_read_move, last_write_move);
        end
        REC_END: begin
          wait_drained();
          if (measuring) $fatal(1, "%s: measurement %s not closed by a sync", where(r.line), window_name);
          if (after_reset) $fatal(1, "%s: reset record not followed by a sync", where(r.line));
          finished = 1'b1;
          break;
        end
        default: $fatal(1, "%s: unexpected record", where(r.line));
      endcase
      // the two records after a skew or a pair record have been sent already
      if (r.kind == REC_SKEW || r.kind == REC_PAIR) i += 2;
    end
    if (!finished) $fatal(1, "%s: case file ended without an end record", test_name);
    $display("%s", $sformatf({"checked %0d results, %0d hits, %0d with a command in flight, %0d between the commit",
                              " changes of one command, %0d held above a state of a move chain by the result before"},
                             total_results, total_hits, total_open_windows, total_middles, total_held_in_chain));
    $display("checked %0d completions, %0d refused, %0d register responses (%0d cycles with a request held behind one), %0d resets",
             total_completions, total_refused, total_registers, total_held, total_resets);
    $display("checked %0d write slots: %0d windows exact, %0d bounded by cycles at the outstanding limit, %0d cut by a reset",
             total_slots, slot_windows_exact, slot_windows_bounded, slot_windows_cut);
    if (spaced_min > 0)
      $display("measure write slots %0d cycles after the one before: %0d (at least %0d) (make test-%s)", WriteSpacing,
               spaced_pairs, spaced_min, test_name);
    else
      $display("measure write slots %0d cycles after the one before: %0d (make test-%s)", WriteSpacing, spaced_pairs,
               test_name);
    if (spaced_pairs < spaced_min) begin
      $display("write slots at the minimum spacing below the threshold (make test-%s)", test_name);
      targets_missed++;
    end
    if (total_live != 0) $display("checked %0d counter reads against the transfers before their cycle", total_live);
    if (prompt_commands != prompt_expected)
      $fatal(1, "%s: %0d commands whose beats must be taken at once were sent whole, the case has %0d", test_name,
             prompt_commands, prompt_expected);
    if (prompt_expected != 0)
      $display("checked %0d beats after the header of %0d prompt commands, each taken in the cycle it was offered",
               prompt_beats, prompt_commands);
    if (profile_responses != 0)
      $display("checked %0d profile write responses, offered 2 to %0d cycles after the write, at most %0d allowed",
               profile_responses, profile_response_longest, ProfileWriteWait + 1);
    if (wait_writes != 0 || waiting_high != 0 || waiting_low != 0 || status_poll) begin
      $display("checked %0d profile write responses against the commit changes that STATUS reads show, %0d held to a later bound, over %0d STATUS polls",
               wait_writes, wait_constrained, total_polls);
      $display("checked STATUS bit 4 high in %0d reads taken while a profile write waited, low in %0d taken with none waiting",
               waiting_high, waiting_low);
    end
    if (wait_taken.size() != 0)
      $fatal(1, "%s: %0d profile write responses never checked against STATUS", test_name, wait_taken.size());
    if (status_poll && (wait_constrained == 0 || waiting_high == 0 || waiting_low == 0))
      $fatal(1, "%s: the STATUS polls held no profile write to a later bound or did not see bit 4 both high and low",
             test_name);
    $display("%s", $sformatf({"measure completion latency of %0d commands, %0d with a profile write waiting:",
                              " largest %0.3f of the limit, %0d of %0d cycles%s, case line %0d (make test-%s)"},
                             completions_timed, completions_waited, completion_margin, completion_margin_cycles,
                             completion_margin_limit, string'(completion_margin_waited ? " with a write waiting" : ""),
                             completion_margin_line, test_name));
    $display("%s", $sformatf({"measure intake pauses %0d bounded, %0d ended before the completion two commands",
                              " back, %0d before the first command since reset: largest %0.3f of %0d cycles, %0d",
                              " cycles, case line %0d (make test-%s)"}, pauses_timed, pauses_early,
                             pauses_first_command, pause_margin, PauseLimit, pause_margin_cycles, pause_margin_line,
                             test_name));
    $display("measure latency of every result: %0d at %0d cycles, %0d later behind a result-port stall, longest %0d (make test-%s)",
             total_on_time, LookupLatency, total_after_stall, latency_longest, test_name);
    if (stress_check) report_stress();
    if (settle_bins_needed || settle_total != 0 || sweep_bins_needed) report_settle();
    report_queues();
    $display("measure simulated %0d cycles (make test-%s)", now, test_name);
    if (targets_missed != 0)
      $fatal(1, "%s: every check passed, but %0d measurements missed a target or threshold", test_name, targets_missed);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
