module tb_cmd_if;
  import ila_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0002;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned RANDOM_PACKETS = 6000;
  localparam int unsigned MAX_IN_PROGRESS = 4;
  localparam int unsigned DRAIN_LIMIT = 2000;

  class packet;
    logic [CMD_W-1:0] beats[$];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic cmd_tvalid = 1'b0;
  logic cmd_tready;
  logic [CMD_W-1:0] cmd_tdata = '0;
  logic cmd_tlast = 1'b0;
  profile_t [NUM_PROFILES-1:0] profiles;
  logic cmd_valid;
  logic cmd_ready = 1'b0;
  cmd_t cmd;
  logic cpl_valid = 1'b0;
  logic cpl_ready;
  cpl_t cpl = '0;
  logic cpl_tvalid;
  logic cpl_tready = 1'b0;
  logic [CMD_W-1:0] cpl_tdata;
  logic cpl_tlast;
  logic [NUM_PROFILES-1:0] busy;
  logic stat_cpl_valid;
  status_e stat_cpl_status;
  logic [COUNT_W-1:0] stat_cpl_moves;

  always #5 clk = ~clk;

  ila_cmd_if dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cmd_tvalid_i     (cmd_tvalid),
      .cmd_tready_o     (cmd_tready),
      .cmd_tdata_i      (cmd_tdata),
      .cmd_tlast_i      (cmd_tlast),
      .profiles_i       (profiles),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_i      (cmd_ready),
      .cmd_o            (cmd),
      .cpl_valid_i      (cpl_valid),
      .cpl_ready_o      (cpl_ready),
      .cpl_i            (cpl),
      .cpl_tvalid_o     (cpl_tvalid),
      .cpl_tready_i     (cpl_tready),
      .cpl_tdata_o      (cpl_tdata),
      .cpl_tlast_o      (cpl_tlast),
      .busy_o           (busy),
      .stat_cpl_valid_o (stat_cpl_valid),
      .stat_cpl_status_o(stat_cpl_status),
      .stat_cpl_moves_o (stat_cpl_moves)
  );

  // stimulus controls
  int valid_percent = 100;
  int cmd_ready_percent = 100;
  int cpl_tready_percent = 100;
  int profile_change_percent = 0;
  int engine_delay_max = 0;

  // command driver state
  packet send_q[$];
  packet current;
  int beat_index;

  // reference model state
  cmd_t expected_cmd_q[$];
  bit expected_payload_q[$];
  profile_t snapshot;
  cpl_t engine_q[$];
  int engine_ready_cycle_q[$];
  cpl_t issued_q[$];
  int in_progress;
  int profile_count[NUM_PROFILES];
  int oldest_profile_q[$];
  int status_log[$];

  // observations of the last checked cycle
  bit beat_fire;
  bit cmd_fire;
  bit cpl_in_fire;
  bit cpl_out_fire;
  int cycle;
  int headers;
  int completions;
  int intake_stalls;
  int status_seen[9];
  int max_in_progress;
  event checked;

  task automatic fail(string what);
    $fatal(1, "tb_cmd_if: cycle %0d: %s", cycle, what);
  endtask

  // expected command from its beats and the snapshot
  function automatic cmd_t reference_cmd(packet pkt, profile_t snap, output bit payload);
    cmd_header_t header;
    cmd_t expected;
    int beats;
    int first_rule;
    int last_rule;
    bit format_bad;
    header = cmd_header_t'(pkt.beats[0]);
    beats = pkt.beats.size();
    expected = '0;
    expected.raw_opcode = header.opcode;
    expected.opcode = (header.opcode == 4'd1) ? OP_INSERT :
                      (header.opcode == 4'd2) ? OP_DELETE : OP_NONE;
    expected.profile = header.profile;
    expected.rule = header.rule;
    expected.ranges = header.ranges;
    expected.snapshot = snap;
    format_bad = !((header.opcode == 4'd1 && beats == 7) || (header.opcode == 4'd2 && beats == 1));
    first_rule = 1024 * int'(snap.first_bank);
    last_rule = 1024 * (int'(snap.last_bank) + 1) - 1;
    if (format_bad) expected.status = ST_FORMAT;
    else if (!snap.enable) expected.status = ST_PROFILE;
    else if (int'(header.rule) < first_rule || int'(header.rule) > last_rule)
      expected.status = ST_RULE;
    else expected.status = ST_OK;
    payload = (header.opcode == 4'd1) && (beats == 7);
    if (payload) begin
      expected.action = pkt.beats[1][63:0];
      for (int word = 0; word < KEY_WORDS; word++) begin
        expected.pattern.value[16*word+:16] = pkt.beats[2+word/4][16*(word%4)+:16];
        expected.pattern.care[16*word+:16]  = pkt.beats[2+word/4][64+16*(word%4)+:16];
      end
    end
    return expected;
  endfunction

  function automatic void model_reset();
    expected_cmd_q.delete();
    expected_payload_q.delete();
    engine_q.delete();
    engine_ready_cycle_q.delete();
    issued_q.delete();
    oldest_profile_q.delete();
    in_progress = 0;
    for (int p = 0; p < NUM_PROFILES; p++) profile_count[p] = 0;
  endfunction

  always @(negedge clk) begin
    beat_fire = 0;
    cmd_fire = 0;
    cpl_in_fire = 0;
    cpl_out_fire = 0;
    if (!rst_n) begin
      if (cmd_tready || cpl_tvalid || cmd_valid) fail("handshake active in reset");
      model_reset();
    end else begin
      bit header_fire;
      int header_profile;
      header_fire = 0;
      header_profile = 0;
      beat_fire = cmd_tvalid && cmd_tready;

      // intake limit, judged on the commands in progress at the start of the cycle
      if (cmd_tvalid && beat_index == 0 && in_progress >= MAX_IN_PROGRESS) begin
        intake_stalls++;
        if (cmd_tready) fail("header accepted with four commands in progress");
      end

      if (beat_fire && beat_index == 0) begin
        header_fire = 1;
        header_profile = int'(cmd_tdata[5:4]);
        snapshot = profiles[header_profile];
        headers++;
      end

      // busy per profile, including a header in this cycle
      for (int p = 0; p < NUM_PROFILES; p++) begin
        bit expected_busy;
        expected_busy = profile_count[p] > 0 || (header_fire && header_profile == p);
        if (busy[p] !== expected_busy) begin
          fail($sformatf("busy[%0d] is %b, expected %b", p, busy[p], expected_busy));
        end
      end

      if (beat_fire && beat_index == current.beats.size() - 1) begin
        bit   payload;
        cmd_t expected;
        if (!cmd_tlast) fail("driver error, last beat without tlast");
        expected = reference_cmd(current, snapshot, payload);
        expected_cmd_q.push_back(expected);
        expected_payload_q.push_back(payload);
      end

      // command to the expander
      if (cmd_valid && cmd_ready) begin
        cmd_t expected;
        bit   payload;
        cpl_t completion;
        cmd_fire = 1;
        if (expected_cmd_q.size() == 0) fail("command offered with none expected");
        expected = expected_cmd_q.pop_front();
        payload  = expected_payload_q.pop_front();
        if (cmd.raw_opcode !== expected.raw_opcode || cmd.opcode !== expected.opcode ||
            cmd.status !== expected.status || cmd.profile !== expected.profile ||
            cmd.rule !== expected.rule || cmd.ranges !== expected.ranges ||
            cmd.snapshot !== expected.snapshot) begin
          fail($sformatf(
               "command %h status %0d, expected %h status %0d",
               cmd.raw_opcode,
               cmd.status,
               expected.raw_opcode,
               expected.status
               ));
        end
        if (payload && (cmd.action !== expected.action || cmd.pattern !== expected.pattern)) begin
          fail("insert action or pattern differs");
        end
        status_seen[int'(expected.status)]++;
        status_log.push_back(int'(cmd.status));
        completion = '0;
        completion.opcode = cmd.raw_opcode;
        completion.status = cmd.status;
        completion.profile = cmd.profile;
        completion.rule = cmd.rule;
        completion.entries = 16'($urandom);
        completion.moves = 16'($urandom);
        completion.field_count = 24'($urandom);
        engine_q.push_back(completion);
        engine_ready_cycle_q.push_back(cycle + $urandom_range(0, engine_delay_max));
      end

      // completion port
      if (cpl_tvalid) begin
        if (issued_q.size() == 0) fail("completion offered with none issued");
        if (cpl_tdata !== issued_q[0]) fail("completion out of order or altered");
        if (cpl_tlast !== 1'b1) fail("cpl_tlast low on a completion beat");
      end
      if (stat_cpl_valid !== (cpl_tvalid && cpl_tready)) fail("stat_cpl_valid mismatch");
      if (cpl_tvalid && cpl_tready) begin
        cpl_t done;
        int   profile;
        cpl_out_fire = 1;
        done = issued_q.pop_front();
        if (stat_cpl_status !== done.status || stat_cpl_moves !== done.moves) begin
          fail("completion statistics differ");
        end
        profile = oldest_profile_q.pop_front();
        profile_count[profile]--;
        in_progress--;
        completions++;
      end
      if (cpl_valid && cpl_ready) begin
        cpl_in_fire = 1;
        issued_q.push_back(cpl);
      end
      if (header_fire) begin
        oldest_profile_q.push_back(header_profile);
        profile_count[header_profile]++;
        in_progress++;
        if (in_progress > max_in_progress) max_in_progress = in_progress;
      end
    end
    ->checked;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  function automatic profile_t random_profile();
    profile_t value;
    logic [191:0] bits;
    bits = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    value = bits[$bits(profile_t)-1:0];
    value.enable = $urandom_range(0, 3) != 0;
    value.first_bank = 3'($urandom_range(0, 7));
    value.last_bank = ($urandom_range(0, 7) == 0) ? 3'($urandom_range(0, 7)) :
        3'($urandom_range(int'(value.first_bank), 7));
    return value;
  endfunction

  // drive every input just after the rising edge
  always @(posedge clk) begin
    #1;
    if (!rst_n) begin
      // a packet cut by reset is dropped, a new header may wait through reset
      cmd_ready  = 1'b0;
      cpl_valid  = 1'b0;
      cpl_tready = 1'b0;
      if (current != null && beat_index != 0) current = null;
      if (current == null && send_q.size() != 0) current = send_q.pop_front();
      beat_index = 0;
      cmd_tvalid = current != null;
      if (current != null) begin
        cmd_tdata = current.beats[0];
        cmd_tlast = current.beats.size() == 1;
      end
    end else begin
      // command stream
      if (beat_fire) begin
        beat_index++;
        if (beat_index == current.beats.size()) begin
          current = null;
          beat_index = 0;
        end
      end
      if (current == null && send_q.size() != 0) begin
        current = send_q.pop_front();
        beat_index = 0;
      end
      if (current != null && (beat_fire || !cmd_tvalid)) begin
        cmd_tvalid = $urandom_range(1, 100) <= valid_percent;
        cmd_tdata  = current.beats[beat_index];
        cmd_tlast  = beat_index == current.beats.size() - 1;
      end else if (current == null) begin
        cmd_tvalid = 1'b0;
      end else if (!cmd_tvalid) begin
        cmd_tvalid = $urandom_range(1, 100) <= valid_percent;
      end

      // expander and update engine stand-in
      cmd_ready = $urandom_range(1, 100) <= cmd_ready_percent;
      if (cpl_in_fire || !cpl_valid) begin
        if (engine_q.size() != 0 && engine_ready_cycle_q[0] <= cycle) begin
          cpl = engine_q.pop_front();
          void'(engine_ready_cycle_q.pop_front());
          cpl_valid = 1'b1;
        end else begin
          cpl_valid = 1'b0;
        end
      end

      // completion sink
      cpl_tready = $urandom_range(1, 100) <= cpl_tready_percent;

      // profile settings move under the command stream
      for (int p = 0; p < NUM_PROFILES; p++) begin
        if ($urandom_range(1, 100) <= profile_change_percent) profiles[p] = random_profile();
      end
    end
  end

  // packet builders
  function automatic logic [CMD_W-1:0] header_beat(int opcode, int profile, int rule);
    cmd_header_t header;
    header = cmd_header_t'({$urandom, $urandom, $urandom, $urandom});
    header.opcode = 4'(opcode);
    header.profile = 2'(profile);
    header.rule = 13'(rule);
    return CMD_W'(header);
  endfunction

  function automatic packet make_packet(int opcode, int profile, int rule, int beats);
    packet pkt;
    pkt = new();
    pkt.beats.push_back(header_beat(opcode, profile, rule));
    for (int i = 1; i < beats; i++) pkt.beats.push_back({$urandom, $urandom, $urandom, $urandom});
    return pkt;
  endfunction

  task automatic send(int opcode, int profile, int rule, int beats);
    send_q.push_back(make_packet(opcode, profile, rule, beats));
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (send_q.size() != 0 || current != null || expected_cmd_q.size() != 0 ||
           engine_q.size() != 0 || issued_q.size() != 0 || in_progress != 0) begin
      @(checked);
      waited++;
      if (waited > DRAIN_LIMIT) fail("commands did not drain");
    end
    @(posedge clk);
  endtask

  // expect the statuses of the next commands in order
  task automatic expect_statuses(int expected[$]);
    drain();
    if (status_log.size() != expected.size()) begin
      fail($sformatf("%0d commands seen, expected %0d", status_log.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (status_log[i] != expected[i]) begin
        fail($sformatf("command %0d status %0d, expected %0d", i, status_log[i], expected[i]));
      end
    end
    status_log.delete();
  endtask

  function automatic profile_t fixed_profile(bit enable, int first, int last);
    profile_t value;
    value = '0;
    value.enable = enable;
    value.first_bank = 3'(first);
    value.last_bank = 3'(last);
    value.budget = 16'd900;
    for (int word = 0; word < KEY_WORDS; word++) value.key_sel[word] = SEL_ZERO;
    return value;
  endfunction

  task automatic directed_formats();
    // profile 0 enabled over banks 2 to 3, profile 1 disabled
    profiles[0] = fixed_profile(1, 2, 3);
    profiles[1] = fixed_profile(0, 0, 7);
    profiles[2] = fixed_profile(1, 4, 4);
    profiles[3] = fixed_profile(1, 5, 7);
    @(posedge clk);
    send(1, 0, 2048, 7);
    send(2, 0, 2048, 1);
    // unknown opcodes, single and several beats
    send(0, 0, 2048, 1);
    send(3, 0, 2048, 1);
    send(15, 0, 2048, 7);
    send(7, 0, 2048, 12);
    // insert short and long
    for (int beats = 1; beats <= 6; beats++) send(1, 0, 2048, beats);
    send(1, 0, 2048, 8);
    send(1, 0, 2048, 11);
    // delete with more beats
    send(2, 0, 2048, 2);
    send(2, 0, 2048, 5);
    expect_statuses('{0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1});
  endtask

  task automatic directed_precedence();
    // FORMAT before PROFILE and RULE
    send(1, 1, 0, 3);
    send(9, 1, 8000, 1);
    // PROFILE before RULE
    send(1, 1, 8191, 7);
    send(2, 1, 0, 1);
    // RULE at the region edges of banks 2 to 3
    send(2, 0, 2047, 1);
    send(2, 0, 2048, 1);
    send(1, 0, 4095, 7);
    send(1, 0, 4096, 7);
    send(2, 2, 4096, 1);
    send(2, 2, 5119, 1);
    send(2, 2, 5120, 1);
    send(2, 3, 8191, 1);
    send(2, 3, 5119, 1);
    expect_statuses('{1, 1, 2, 2, 3, 0, 0, 3, 0, 0, 3, 0, 3});
  endtask

  // the settings toggle every cycle, so a snapshot taken a cycle early or late differs
  task automatic directed_snapshot();
    profile_t disabled;
    profile_t enabled;
    int seen_ok;
    int seen_profile;
    disabled = fixed_profile(0, 1, 1);
    enabled = fixed_profile(1, 1, 1);
    enabled.budget = 16'd17;
    enabled.ranges[1].enable = 1'b1;
    enabled.ranges[1].mode = MODE_CGFE4;
    valid_percent = 60;
    cmd_ready_percent = 70;
    for (int i = 0; i < 40; i++) send(2, 3, 1500, 1);
    while (send_q.size() != 0 || current != null) begin
      #2;
      profiles[3] = (cycle % 2 == 0) ? enabled : disabled;
      @(posedge clk);
    end
    drain();
    seen_ok = 0;
    seen_profile = 0;
    foreach (status_log[i]) begin
      if (status_log[i] == int'(ST_OK)) seen_ok++;
      if (status_log[i] == int'(ST_PROFILE)) seen_profile++;
    end
    if (seen_ok == 0 || seen_profile == 0) fail("snapshot test saw one setting only");
    status_log.delete();
    valid_percent = 100;
    cmd_ready_percent = 100;
    profiles[3] = fixed_profile(1, 5, 7);
  endtask

  // four commands in progress stop intake while the completion port stalls
  task automatic directed_intake_limit();
    int headers_before;
    int completions_before;
    cpl_tready_percent = 0;
    headers_before = headers;
    completions_before = completions;
    for (int i = 0; i < 6; i++) send(2, 0, 2048 + i, 1);
    send(1, 0, 2100, 7);
    repeat (60) @(posedge clk);
    if (headers - headers_before != MAX_IN_PROGRESS) begin
      fail($sformatf("%0d headers taken with the completion port stalled", headers - headers_before
           ));
    end
    if (completions != completions_before) fail("completion transferred while stalled");
    if (!cpl_tvalid) fail("no completion offered while stalled");
    // release one completion at a time
    cpl_tready_percent = 100;
    expect_statuses('{0, 0, 0, 0, 0, 0, 0});
  endtask

  // reset in the middle of a packet and with commands in progress
  task automatic directed_reset();
    int headers_before;
    cpl_tready_percent = 0;
    send(2, 0, 2048, 1);
    send(2, 0, 2049, 1);
    send(1, 0, 2050, 30);
    repeat (12) @(posedge clk);
    if (!(current != null && beat_index > 0)) fail("reset test did not stop mid-packet");
    if (busy[0] !== 1'b1) fail("profile 0 not busy before reset");
    #3;
    rst_n = 1'b0;
    #1;
    if (cmd_tready || cpl_tvalid || cmd_valid || busy != '0) fail("outputs active in reset");
    status_log.delete();
    // a header waits through reset and must be taken in the first cycle after it
    send(2, 0, 2051, 1);
    repeat (3) @(posedge clk);
    cpl_tready_percent = 100;
    #3;
    headers_before = headers;
    rst_n = 1'b1;
    @(checked);
    if (headers != headers_before + 1) fail("header not taken in the first cycle after reset");
    expect_statuses('{0});
  endtask

  task automatic random_phase();
    for (int i = 0; i < RANDOM_PACKETS; i++) begin
      int kind;
      int opcode;
      int beats;
      int profile;
      int rule;
      kind = $urandom_range(0, 99);
      profile = $urandom_range(0, 3);
      rule = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 8191) :
          1024 * $urandom_range(0, 8) + $urandom_range(0, 2) - 1;
      if (rule < 0) rule = 0;
      if (kind < 45) begin
        opcode = 1;
        beats  = 7;
      end else if (kind < 80) begin
        opcode = 2;
        beats  = 1;
      end else if (kind < 88) begin
        opcode = 1;
        beats  = $urandom_range(1, 10);
      end else if (kind < 93) begin
        opcode = 2;
        beats  = $urandom_range(1, 4);
      end else begin
        opcode = $urandom_range(0, 15);
        beats  = $urandom_range(1, 9);
      end
      send(opcode, profile, rule, beats);
      // phases of backpressure
      if (i % 500 == 0) begin
        valid_percent = $urandom_range(30, 100);
        cmd_ready_percent = $urandom_range(20, 100);
        cpl_tready_percent = ($urandom_range(0, 3) == 0) ? 5 : $urandom_range(30, 100);
        engine_delay_max = $urandom_range(0, 40);
      end
      while (send_q.size() > 8) @(posedge clk);
    end
    cpl_tready_percent = 100;
    drain();
    status_log.delete();
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($urandom(seed));
    for (int p = 0; p < NUM_PROFILES; p++) profiles[p] = fixed_profile(0, 0, 0);
    model_reset();
    current = null;
    beat_index = 0;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    @(posedge clk);

    directed_formats();
    directed_precedence();
    directed_snapshot();
    directed_intake_limit();
    directed_reset();

    valid_percent = 70;
    cmd_ready_percent = 60;
    cpl_tready_percent = 50;
    engine_delay_max = 10;
    profile_change_percent = 20;
    random_phase();

    for (int s = 0; s <= 3; s++) begin
      if (status_seen[s] == 0) fail($sformatf("status %0d never produced", s));
    end
    if (max_in_progress != MAX_IN_PROGRESS || intake_stalls == 0) fail("intake limit not reached");
    $display("tb_cmd_if: %0d headers, %0d completions, statuses %0d %0d %0d %0d, %0d intake stalls",
             headers, completions, status_seen[0], status_seen[1], status_seen[2], status_seen[3],
             intake_stalls);
    $display("PASS cmd_if");
    $finish;
  end

endmodule
