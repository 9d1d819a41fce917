module tb_rule_expander
  import ila_pkg::*;
  import tb_range_ref_pkg::*;
#(
    parameter int unsigned RangeW = 16
);

  localparam int unsigned MaxStrings = 2 * RangeW - 2;
  localparam int unsigned Watchdog = 20000;
  localparam int unsigned GroupModes = 7;

  typedef logic [ENC_W-1:0] code_t;

  // expected command as the checker sees it
  typedef struct {
    int        serial;
    rule_hdr_t header;
    int        entries;
    int        group_mode;
    int        lo;
    int        hi;
    longint    taken;
    longint    counting;
  } expect_t;

  logic clk;
  logic rst_n;
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic hdr_valid;
  logic hdr_ready;
  rule_hdr_t hdr;
  logic hdr_accept;
  logic entry_valid;
  logic entry_ready;
  tern_t entry;
  logic entry_last;

  ila_rule_expander #(
      .RangeW(RangeW)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_valid_i  (cmd_valid),
      .cmd_ready_o  (cmd_ready),
      .cmd_i        (cmd),
      .hdr_valid_o  (hdr_valid),
      .hdr_ready_i  (hdr_ready),
      .hdr_o        (hdr),
      .hdr_accept_i (hdr_accept),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_ready),
      .entry_o      (entry),
      .entry_last_o (entry_last)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // stimulus file
  int fd;
  string vectors;
  string test_name;
  int gap_pct;
  int entry_ready_pct;
  int hdr_ready_pct;
  int refuse_pct;
  int reset_wait;
  bit file_done;
  int rule_serial;
  int command_serial;

  cmd_t send_q[$];
  expect_t expect_q[$];
  tern_t entries_of[int][$];

  // field strings read for the command being built
  code_t str_value[NUM_RANGES][MaxStrings];
  code_t str_care[NUM_RANGES][MaxStrings];
  int str_count[NUM_RANGES];

  function automatic void fail(string msg);
    $display("FAIL tb_rule_expander: %s", msg);
    $fatal(1, msg);
  endfunction

  function automatic int scan_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) fail("vector file: integer expected");
    return value;
  endfunction

  // expected header, and the strings of every enabled field of an OK insert
  function automatic void read_expected(cmd_t c, int group_mode);
    expect_t e;
    string tag;
    int status;
    int field;
    int n;
    int counts[NUM_RANGES];
    if ($fscanf(fd, " %s", tag) != 1 || tag != "H") fail("vector file: H expected");
    status = scan_int();
    e.entries = scan_int();
    for (int f = 0; f < NUM_RANGES; f++) counts[f] = scan_int();
    e.header.opcode = c.opcode;
    e.header.raw_opcode = c.raw_opcode;
    e.header.status = status_e'(status);
    e.header.profile = c.profile;
    e.header.rule = c.rule;
    e.header.action = c.action;
    e.header.entries = COUNT_W'(e.entries);
    for (int f = 0; f < NUM_RANGES; f++) e.header.field_count[f] = FIELD_COUNT_W'(counts[f]);
    e.header.first_bank = c.snapshot.first_bank;
    e.header.last_bank = c.snapshot.last_bank;
    e.serial = command_serial++;
    e.group_mode = group_mode;
    e.lo = int'(c.ranges[0].lo);
    e.hi = int'(c.ranges[0].hi);
    if (!(status == ST_OK && c.opcode == OP_INSERT)) begin
      e.entries = 0;
      expect_q.push_back(e);
      return;
    end
    for (int f = 0; f < NUM_RANGES; f++) str_count[f] = 1;
    for (int f = 0; f < NUM_RANGES; f++) begin
      if (!c.snapshot.ranges[f].enable) continue;
      if ($fscanf(fd, " %s", tag) != 1 || tag != "S") fail("vector file: S expected");
      field = scan_int();
      n = scan_int();
      if (field != f || n < 1 || n > int'(MaxStrings)) fail("vector file: bad S line");
      str_count[f] = n;
      for (int i = 0; i < n; i++) begin
        if ($fscanf(fd, " %h %h", str_value[f][i], str_care[f][i]) != 2) begin
          fail("vector file: string expected");
        end
      end
    end
    if (str_count[0] * str_count[1] * str_count[2] != e.entries) fail("vector file: count");
    expect_q.push_back(e);
    entries_of[e.serial] = {};
    // cross product, highest-numbered field fastest
    for (int i0 = 0; i0 < str_count[0]; i0++) begin
      for (int i1 = 0; i1 < str_count[1]; i1++) begin
        for (int i2 = 0; i2 < str_count[2]; i2++) begin
          tern_t t;
          int index[NUM_RANGES];
          index[0] = i0;
          index[1] = i1;
          index[2] = i2;
          t = c.pattern;
          for (int word = 0; word < int'(KEY_WORDS); word++) begin
            int sel;
            int f;
            int k;
            sel = int'(c.snapshot.key_sel[word]);
            if (sel < 32 || sel > 43) continue;
            f = (sel - 32) / 4;
            k = (sel - 32) % 4;
            if (!c.snapshot.ranges[f].enable || k >= ref_chunk(c.snapshot.ranges[f].mode)) continue;
            t.value[16*word+:16] = str_value[f][index[f]][16*k+:16];
            t.care[16*word+:16]  = str_care[f][index[f]][16*k+:16];
          end
          entries_of[e.serial].push_back(t);
        end
      end
    end
  endfunction

  function automatic cmd_t blank_command();
    cmd_t c;
    c = '0;
    c.opcode = OP_INSERT;
    c.raw_opcode = 4'(OP_INSERT);
    c.status = ST_OK;
    c.snapshot.enable = 1'b1;
    c.snapshot.budget = COUNT_W'(BUDGET_RESET);
    for (int word = 0; word < int'(KEY_WORDS); word++) c.snapshot.key_sel[word] = SEL_ZERO;
    return c;
  endfunction

  // read the next group or command of the file into the send queue
  function automatic void read_next();
    string tag;
    if ($fscanf(fd, " %s", tag) != 1) fail("vector file: ended without E");
    if (tag == "E") begin
      file_done = 1'b1;
    end else if (tag == "R") begin
      gap_pct = scan_int();
      entry_ready_pct = scan_int();
      hdr_ready_pct = scan_int();
      refuse_pct = scan_int();
    end else if (tag == "T") begin
      reset_wait = scan_int();
    end else if (tag == "X") begin
      int lo;
      int hi;
      lo = scan_int();
      hi = scan_int();
      for (int mode = 0; mode < int'(GroupModes); mode++) begin
        cmd_t c;
        c = blank_command();
        c.rule = RULE_W'(rule_serial);
        c.action = ACTION_W'(rule_serial);
        rule_serial++;
        c.ranges[0].lo = RANGE_W'(lo);
        c.ranges[0].hi = RANGE_W'(hi);
        c.snapshot.ranges[0].enable = 1'b1;
        c.snapshot.ranges[0].mode = mode_e'(mode);
        for (int k = 0; k < 4; k++) c.snapshot.key_sel[k] = SEL_W'(32 + k);
        send_q.push_back(c);
        read_expected(c, mode);
      end
    end else if (tag == "C") begin
      cmd_t c;
      logic [63:0] action;
      logic [KEY_W-1:0] value;
      logic [KEY_W-1:0] care;
      c = blank_command();
      c.opcode = opcode_e'(scan_int());
      c.raw_opcode = 4'(scan_int());
      c.status = status_e'(scan_int());
      c.profile = PROFILE_W'(scan_int());
      c.rule = RULE_W'(scan_int());
      if ($fscanf(fd, " %h %h %h", action, value, care) != 3) fail("vector file: C line");
      c.action = action;
      c.pattern.value = value;
      c.pattern.care = care;
      c.snapshot.budget = COUNT_W'(scan_int());
      c.snapshot.first_bank = BANK_SEL_W'(scan_int());
      c.snapshot.last_bank = BANK_SEL_W'(scan_int());
      for (int f = 0; f < NUM_RANGES; f++) begin
        c.snapshot.ranges[f].enable = 1'(scan_int());
        c.snapshot.ranges[f].mode   = mode_e'(scan_int());
        c.snapshot.ranges[f].source = FV_SEL_W'(f);
      end
      for (int f = 0; f < NUM_RANGES; f++) begin
        c.ranges[f].lo = RANGE_W'(scan_int());
        c.ranges[f].hi = RANGE_W'(scan_int());
      end
      for (int word = 0; word < int'(KEY_WORDS); word++) begin
        c.snapshot.key_sel[word] = SEL_W'(scan_int());
      end
      send_q.push_back(c);
      read_expected(c, -1);
    end else begin
      fail({"vector file: unknown line ", tag});
    end
  endfunction

  // group checks on what the design emitted
  code_t group_value[GroupModes][$];
  code_t group_care[GroupModes][$];
  int group_count[GroupModes];
  int groups_checked;
  longint values_checked;

  function automatic void check_coverage(int mode, int lo, int hi);
    int top;
    int samples[$];
    top = (1 << RangeW) - 1;
    if (RangeW <= 8) begin
      for (int x = 0; x <= top; x++) samples.push_back(x);
    end else begin
      samples = '{0, top, lo, hi, top / 2, top / 2 + 1};
      if (lo > 0) samples.push_back(lo - 1);
      if (hi < top) samples.push_back(hi + 1);
      for (int i = 0; i < 24; i++) samples.push_back(int'($urandom_range(top, 0)));
      for (int i = 0; i < 8; i++) samples.push_back(lo + int'($urandom_range(hi - lo, 0)));
    end
    foreach (samples[i]) begin
      code_t code;
      bit hit;
      int x;
      x = samples[i];
      code = ref_code(RangeW, x, mode);
      hit = 1'b0;
      foreach (group_value[mode][s]) begin
        if (((code ^ group_value[mode][s]) & group_care[mode][s]) == '0) hit = 1'b1;
      end
      if (hit != (x >= lo && x <= hi)) begin
        fail($sformatf(
             "mode %0d [%0d, %0d]: value %0d %s",
             mode,
             lo,
             hi,
             x,
             hit ? "matches outside the range" : "inside the range matches no entry"
             ));
      end
      values_checked++;
    end
  endfunction

  function automatic void check_group(int lo, int hi);
    for (int mode = 0; mode < int'(GroupModes); mode++) check_coverage(mode, lo, hi);
    if (group_count[5] > group_count[2] || group_count[6] > group_count[3]
        || group_count[4] > group_count[0]) begin
      fail($sformatf("[%0d, %0d]: CGFE count above DIRPE at the same chunk", lo, hi));
    end
    if (group_count[4] > group_count[1] || group_count[5] > group_count[1]
        || group_count[6] > group_count[1]) begin
      fail($sformatf("[%0d, %0d]: CGFE count above SRGE", lo, hi));
    end
    if (group_value[4] != group_value[1] || group_care[4] != group_care[1]) begin
      fail($sformatf("[%0d, %0d]: CGFE at chunk 1 differs from SRGE", lo, hi));
    end
    groups_checked++;
  endfunction

  // driver and checker, sampled at the rising edge
  bit have_cmd;
  int idle_cycles;
  longint cycles;
  int commands_done;
  longint entries_done;
  int seen;
  int accepted;
  int refused;
  int resets;
  int header_overlaps;
  int refuse_overlaps;
  int count_overlaps;
  int held_headers;
  int min_held_headers;
  int min_header_overlaps;
  int min_refuse_overlaps;
  int min_count_overlaps;
  int reset_hold;
  expect_t rule_of[int];
  int accepted_q[$];
  longint take_cycle_q[$];
  longint counting_q[$];
  longint counting;
  longint longest_counting;
  longint longest_latency;
  longint longest_alone;
  longint longest_mode[GroupModes];
  longint longest_count_mode[GroupModes];
  longint least_excess;

  // intake, hand-over, header and two emission stages around the counting pass
  localparam longint Overhead = 4;

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) fail("no +vectors file");
    if (!$value$plusargs("min_header_overlaps=%d", min_header_overlaps)) min_header_overlaps = 0;
    if (!$value$plusargs("min_refuse_overlaps=%d", min_refuse_overlaps)) min_refuse_overlaps = 0;
    if (!$value$plusargs("min_count_overlaps=%d", min_count_overlaps)) min_count_overlaps = 0;
    if (!$value$plusargs("min_held_headers=%d", min_held_headers)) min_held_headers = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "rule_expander";
    fd = $fopen(vectors, "r");
    if (fd == 0) fail({"cannot open ", vectors});
    gap_pct = 20;
    entry_ready_pct = 80;
    hdr_ready_pct = 80;
    refuse_pct = 0;
    reset_wait = -1;
    least_excess = -1;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    hdr_ready = 1'b0;
    hdr_accept = 1'b0;
    entry_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  function automatic void finish_rule(expect_t rule);
    longint latency;
    longint alone;
    latency = cycles - rule.taken;
    alone   = rule.counting + longint'(rule.entries) + Overhead;
    if (latency < alone) fail($sformatf("rule %0d ended before its bound", rule.header.rule));
    if (least_excess < 0 || latency - alone < least_excess) least_excess = latency - alone;
    if (latency > longest_latency) longest_latency = latency;
    if (alone > longest_alone) longest_alone = alone;
    if (rule.group_mode >= 0) begin
      if (alone > longest_mode[rule.group_mode]) longest_mode[rule.group_mode] = alone;
      if (rule.counting > longest_count_mode[rule.group_mode]) begin
        longest_count_mode[rule.group_mode] = rule.counting;
      end
      group_count[rule.group_mode] = int'(rule.header.field_count[0]);
      if (rule.group_mode == int'(GroupModes) - 1) check_group(rule.lo, rule.hi);
    end
    commands_done++;
  endfunction

  // everything in flight is lost at a reset, and the file has been read up to the reset
  function automatic void flush();
    if (send_q.size() != 0 || have_cmd) fail("reset with commands still to send");
    expect_q.delete();
    entries_of.delete();
    rule_of.delete();
    accepted_q.delete();
    take_cycle_q.delete();
    counting_q.delete();
    counting = 0;
    seen = 0;
    for (int mode = 0; mode < int'(GroupModes); mode++) begin
      group_value[mode].delete();
      group_care[mode].delete();
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      if (reset_hold > 0) begin
        if (hdr_valid || entry_valid) fail("valid during reset");
        reset_hold--;
        if (reset_hold == 0) rst_n <= 1'b1;
      end
    end else begin
      bit progress;
      bit emitting;
      progress = 1'b0;
      cycles++;
      emitting = accepted_q.size() != 0;

      // command stream
      if (cmd_valid && cmd_ready) begin
        take_cycle_q.push_back(cycles);
        progress = 1'b1;
        have_cmd = 1'b0;
      end
      while (!have_cmd && !file_done && reset_wait < 0) begin
        if (send_q.size() == 0) read_next();
        if (send_q.size() != 0) begin
          cmd <= send_q.pop_front();
          have_cmd = 1'b1;
        end
      end
      if (cmd_valid && cmd_ready) cmd_valid <= 1'b0;
      if (have_cmd && !(cmd_valid && !cmd_ready)) begin
        cmd_valid <= ($urandom_range(99, 0) >= gap_pct);
      end

      // headers, one per command in command order
      if (hdr_valid && hdr_ready) begin
        expect_t current;
        progress = 1'b1;
        if (expect_q.size() == 0) fail("unexpected header");
        current = expect_q.pop_front();
        if (hdr !== current.header) begin
          fail($sformatf(
               "header of rule %0d: got %p, expected %p", current.header.rule, hdr, current.header
               ));
        end
        if (take_cycle_q.size() == 0 || counting_q.size() == 0) fail("header before its command");
        current.taken = take_cycle_q.pop_front();
        current.counting = counting_q.pop_front();
        if (emitting) header_overlaps++;
        if (accepted_q.size() == 2 && current.entries == 0) held_headers++;
        if (current.entries > 0 && hdr_accept) begin
          rule_of[current.serial] = current;
          accepted_q.push_back(current.serial);
          accepted++;
        end else begin
          if (current.entries > 0) begin
            refused++;
            if (emitting) refuse_overlaps++;
          end
          if (entries_of.exists(current.serial)) entries_of.delete(current.serial);
          commands_done++;
        end
      end

      // entries of accepted rules in header order
      if (entry_valid && entry_ready) begin
        int serial;
        expect_t rule;
        tern_t want;
        progress = 1'b1;
        if (accepted_q.size() == 0) fail("entry without an accepted insert");
        serial = accepted_q[0];
        rule   = rule_of[serial];
        if (entries_of[serial].size() == 0) fail("entry beyond the end of a rule");
        want = entries_of[serial].pop_front();
        if (entry !== want) begin
          fail($sformatf(
               "entry %0d of rule %0d differs: got %h, expected %h",
               seen,
               rule.header.rule,
               entry,
               want
               ));
        end
        seen++;
        entries_done++;
        if (entry_last !== (seen == rule.entries)) fail("entry_last_o misplaced");
        if (rule.group_mode >= 0) begin
          if (seen == 1) begin
            group_value[rule.group_mode].delete();
            group_care[rule.group_mode].delete();
          end
          group_value[rule.group_mode].push_back(entry.value[ENC_W-1:0]);
          group_care[rule.group_mode].push_back(entry.care[ENC_W-1:0]);
        end
        if (seen == rule.entries) begin
          void'(accepted_q.pop_front());
          entries_of.delete(serial);
          rule_of.delete(serial);
          seen = 0;
          finish_rule(rule);
        end
      end

      // engine side, group rules are always taken so that their groups can be checked
      entry_ready <= ($urandom_range(99, 0) < entry_ready_pct);
      hdr_ready <= ($urandom_range(99, 0) < hdr_ready_pct);
      hdr_accept <= ($urandom_range(
          99, 0
      ) >= refuse_pct) || (expect_q.size() != 0 && expect_q[0].group_mode >= 0);

      // cycles of the counting pass of each command, read inside the design
      if (dut.count_state_q inside {ila_rule_expander_pkg::COUNT_START,
                                    ila_rule_expander_pkg::COUNT_WAIT,
                                    ila_rule_expander_pkg::COUNT_CHECK}) begin
        counting++;
      end
      if (dut.count_state_q == ila_rule_expander_pkg::COUNT_DONE && dut.handoff) begin
        counting_q.push_back(counting);
        if (counting > longest_counting) longest_counting = counting;
        counting = 0;
      end

      // strings of a later rule written while this rule's entries are emitted
      if (emitting && dut.gen_string_valid) count_overlaps++;

      idle_cycles = progress ? 0 : idle_cycles + 1;
      if (idle_cycles > int'(Watchdog)) fail("watchdog: no progress");

      // reset with the file read up to here
      if (reset_wait == 0) begin
        rst_n <= 1'b0;
        cmd_valid <= 1'b0;
        reset_hold = 3;
        reset_wait = -1;
        resets++;
        flush();
      end else if (reset_wait > 0 && !have_cmd) begin
        reset_wait--;
      end

      if (file_done && !have_cmd && !cmd_valid && expect_q.size() == 0
          && accepted_q.size() == 0) begin
        if (entries_of.size() != 0) fail("expected entries left over");
        if (header_overlaps < min_header_overlaps) begin
          fail($sformatf(
               "only %0d headers were taken during an emission, %0d needed",
               header_overlaps,
               min_header_overlaps
               ));
        end
        if (refuse_overlaps < min_refuse_overlaps) begin
          fail($sformatf(
               "only %0d rules were refused during an emission, %0d needed",
               refuse_overlaps,
               min_refuse_overlaps
               ));
        end
        if (held_headers < min_held_headers) begin
          fail($sformatf(
               "only %0d headers without a bank were taken with both banks held, %0d needed",
               held_headers,
               min_held_headers
               ));
        end
        if (count_overlaps < min_count_overlaps) begin
          fail($sformatf(
               "only %0d strings were counted during an emission, %0d needed",
               count_overlaps,
               min_count_overlaps
               ));
        end
        $display("commands %0d, entries %0d, groups %0d, values %0d", commands_done, entries_done,
                 groups_checked, values_checked);
        $display("inserts taken %0d, refused %0d, resets %0d", accepted, refused, resets);
        $display("during an emission: headers %0d, refusals %0d, strings counted %0d",
                 header_overlaps, refuse_overlaps, count_overlaps);
        $display("headers without a bank taken with both banks held %0d", held_headers);
        $display("longest counting pass %0d cycles, longest from command to last entry %0d",
                 longest_counting, longest_latency);
        $display("longest expansion of a command alone %0d cycles, least wait beyond it %0d",
                 longest_alone, least_excess);
        $display("longest expansion alone by mode %p", longest_mode);
        $display("longest counting pass of one field by mode %p", longest_count_mode);
        $display("PASS %s", test_name);
        $finish;
      end
    end
  end

endmodule
