`include "ila_assert.svh"

module ila_cmd_if
  import ila_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             cmd_tvalid_i,
    output logic             cmd_tready_o,
    input  logic [CMD_W-1:0] cmd_tdata_i,
    input  logic             cmd_tlast_i,

    input profile_t [NUM_PROFILES-1:0] profiles_i,

    output logic cmd_valid_o,
    input  logic cmd_ready_i,
    output cmd_t cmd_o,

    input  logic cpl_valid_i,
    output logic cpl_ready_o,
    input  cpl_t cpl_i,

    output logic             cpl_tvalid_o,
    input  logic             cpl_tready_i,
    output logic [CMD_W-1:0] cpl_tdata_o,
    output logic             cpl_tlast_o,

    output logic [NUM_PROFILES-1:0] busy_o,

    output logic                  stat_cpl_valid_o,
    output status_e               stat_cpl_status_o,
    output logic    [COUNT_W-1:0] stat_cpl_moves_o
);

  localparam int unsigned MaxInProgress = 4;
  localparam int unsigned ProgressW = $clog2(MaxInProgress + 1);
  localparam int unsigned CompletionDepth = 2;
  localparam int unsigned BeatW = 3;
  localparam logic [BeatW-1:0] BeatAction = 3'd1;
  localparam logic [BeatW-1:0] BeatPattern = 3'd2;
  localparam logic [BeatW-1:0] BeatInsertLast = BeatW'(INSERT_BEATS - 1);
  localparam logic [BeatW-1:0] BeatOver = '1;
  localparam int unsigned HeaderRuleW = 13;
  localparam int unsigned RuleBankW = HeaderRuleW - BANK_ADDR_W;
  localparam int unsigned HalfBeatW = CMD_W / 2;

  // reserved header bits are ignored on purpose
  // verilator lint_off UNUSEDSIGNAL
  cmd_header_t header;
  // verilator lint_on UNUSEDSIGNAL
  logic beat_fire;
  logic header_fire;
  logic last_fire;
  logic format_ok;
  logic output_free;
  logic intake_open;

  logic in_packet_q;
  logic in_packet_d;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] beat_d;
  logic cmd_valid_q;
  logic cmd_valid_d;
  cmd_t cmd_q;
  cmd_t cmd_d;

  profile_t snapshot;
  logic [RuleBankW-1:0] rule_bank;
  logic rule_inside;
  status_e early_status;
  opcode_e opcode;

  logic cpl_fire;
  logic [ProgressW-1:0] in_progress_q;
  logic [ProgressW-1:0] in_progress_d;
  logic [NUM_PROFILES-1:0][ProgressW-1:0] profile_busy_q;
  logic [NUM_PROFILES-1:0][ProgressW-1:0] profile_busy_d;
  logic [PROFILE_W-1:0] oldest_profile;
  cpl_t cpl_head;
  logic cpl_full;
  logic cpl_empty;

  // read by the checks only
  // verilator lint_off UNUSEDSIGNAL
  logic order_full;
  logic order_empty;
  logic [$clog2(MaxInProgress+1)-1:0] order_count;
  logic [$clog2(CompletionDepth+1)-1:0] cpl_count;
  // verilator lint_on UNUSEDSIGNAL

  // command stream intake
  assign header = cmd_header_t'(cmd_tdata_i);
  assign output_free = !cmd_valid_q || cmd_ready_i;
  assign intake_open = in_packet_q || (in_progress_q < ProgressW'(MaxInProgress));
  assign cmd_tready_o = rst_ni && output_free && intake_open;

  assign beat_fire = cmd_tvalid_i && cmd_tready_o;
  assign header_fire = beat_fire && !in_packet_q;
  assign last_fire = beat_fire && cmd_tlast_i;

  always_comb begin
    if (!in_packet_q) begin
      format_ok = header.opcode == OP_DELETE;
    end else begin
      format_ok = (cmd_q.raw_opcode == OP_INSERT) && (beat_q == BeatInsertLast);
    end
  end

  // early status from the snapshot
  assign snapshot = profiles_i[header.profile];
  assign rule_bank = header.rule[HeaderRuleW-1:BANK_ADDR_W];
  assign rule_inside = (int'(rule_bank) >= int'(snapshot.first_bank)) &&
                       (int'(rule_bank) <= int'(snapshot.last_bank));

  always_comb begin
    if (!snapshot.enable) begin
      early_status = ST_PROFILE;
    end else if (!rule_inside) begin
      early_status = ST_RULE;
    end else begin
      early_status = ST_OK;
    end
  end

  always_comb begin
    case (header.opcode)
      OP_INSERT: opcode = OP_INSERT;
      OP_DELETE: opcode = OP_DELETE;
      default:   opcode = OP_NONE;
    endcase
  end

  // packet state
  always_comb begin
    in_packet_d = in_packet_q;
    beat_d = beat_q;
    if (beat_fire) begin
      in_packet_d = !cmd_tlast_i;
      if (!in_packet_q) begin
        beat_d = BeatAction;
      end else if (beat_q != BeatOver) begin
        beat_d = beat_q + 1'b1;
      end
    end
  end

  assign cmd_valid_d = (cmd_valid_q && !cmd_ready_i) || last_fire;

  // command assembly
  always_comb begin
    cmd_d = cmd_q;

    if (header_fire) begin
      cmd_d.opcode = opcode;
      cmd_d.raw_opcode = header.opcode;
      cmd_d.status = early_status;
      cmd_d.profile = header.profile;
      cmd_d.rule = header.rule[RULE_W-1:0];
      cmd_d.ranges = header.ranges;
      cmd_d.snapshot = snapshot;
    end

    if (beat_fire && in_packet_q && (beat_q == BeatAction)) begin
      cmd_d.action = cmd_tdata_i[ACTION_W-1:0];
    end

    for (int word = 0; word < KEY_WORDS; word++) begin
      if (beat_fire && in_packet_q &&
          (beat_q == BeatPattern + BeatW'(word / KEY_WORDS_PER_BEAT))) begin
        cmd_d.pattern.value[word*WORD_W+:WORD_W] =
            cmd_tdata_i[(word%KEY_WORDS_PER_BEAT)*WORD_W+:WORD_W];
        cmd_d.pattern.care[word*WORD_W+:WORD_W] =
            cmd_tdata_i[HalfBeatW+(word%KEY_WORDS_PER_BEAT)*WORD_W+:WORD_W];
      end
    end

    if (last_fire && !format_ok) begin
      cmd_d.status = ST_FORMAT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      beat_q <= '0;
      cmd_valid_q <= 1'b0;
    end else begin
      in_packet_q <= in_packet_d;
      beat_q <= beat_d;
      cmd_valid_q <= cmd_valid_d;
    end
  end

  // the payload is only read while cmd_valid_q is set, so it needs no reset
  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      cmd_q <= cmd_d;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // commands in progress
  assign cpl_fire = cpl_tvalid_o && cpl_tready_i;

  ila_fifo #(
      .Width(PROFILE_W),
      .Depth(MaxInProgress)
  ) u_order_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (header_fire),
      .data_i (header.profile),
      .full_o (order_full),
      .pop_i  (cpl_fire),
      .data_o (oldest_profile),
      .empty_o(order_empty),
      .count_o(order_count)
  );

  always_comb begin
    in_progress_d = in_progress_q;
    if (header_fire && !cpl_fire) begin
      in_progress_d = in_progress_q + 1'b1;
    end else if (!header_fire && cpl_fire) begin
      in_progress_d = in_progress_q - 1'b1;
    end

    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      profile_busy_d[profile] = profile_busy_q[profile];
      if (header_fire && (header.profile == PROFILE_W'(profile))) begin
        profile_busy_d[profile] = profile_busy_d[profile] + 1'b1;
      end
      if (cpl_fire && (oldest_profile == PROFILE_W'(profile))) begin
        profile_busy_d[profile] = profile_busy_d[profile] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_progress_q  <= '0;
      profile_busy_q <= '0;
    end else begin
      in_progress_q  <= in_progress_d;
      profile_busy_q <= profile_busy_d;
    end
  end

  // a header in this cycle counts, so a profile write meeting it is refused
  always_comb begin
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      busy_o[profile] = (profile_busy_q[profile] != '0) ||
                        (header_fire && (header.profile == PROFILE_W'(profile)));
    end
  end

  // completion queue
  ila_fifo #(
      .Width($bits(cpl_t)),
      .Depth(CompletionDepth)
  ) u_cpl_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (cpl_valid_i && cpl_ready_o),
      .data_i (cpl_i),
      .full_o (cpl_full),
      .pop_i  (cpl_fire),
      .data_o (cpl_head),
      .empty_o(cpl_empty),
      .count_o(cpl_count)
  );

  assign cpl_ready_o = !cpl_full;
  assign cpl_tvalid_o = !cpl_empty;
  assign cpl_tdata_o = cpl_head;
  assign cpl_tlast_o = 1'b1;

  assign stat_cpl_valid_o = cpl_fire;
  assign stat_cpl_status_o = cpl_head.status;
  assign stat_cpl_moves_o = cpl_head.moves;

  // checks
  `ILA_ASSERT_KNOWN(a_cmd_tready_known, cmd_tready_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_cmd_valid_known, cmd_valid_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_cpl_tvalid_known, cpl_tvalid_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(
      a_cmd_status_known,
      cmd_valid_o ? {cmd_o.opcode, cmd_o.raw_opcode, cmd_o.status, cmd_o.profile, cmd_o.rule} : '0,
      clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_cpl_known, cpl_tvalid_o ? cpl_tdata_o : '0, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cmd_in_held, cmd_tvalid_i, cmd_tready_o, {cmd_tdata_i, cmd_tlast_i}, clk_i,
                     rst_ni)
  `ILA_ASSERT_STABLE(a_cpl_in_held, cpl_valid_i, cpl_ready_o, cpl_i, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cmd_stable, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_cpl_stable, cpl_tvalid_o, cpl_tready_i, cpl_tdata_o, clk_i, rst_ni)
  `ILA_ASSERT(a_in_progress_limit, in_progress_q <= ProgressW'(MaxInProgress), clk_i, rst_ni)
  `ILA_ASSERT(a_order_count, order_count == in_progress_q, clk_i, rst_ni)
  `ILA_ASSERT(a_order_push, !(header_fire && order_full && !cpl_fire), clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_without_cmd, cpl_fire |-> !order_empty, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_excess, ProgressW'(cpl_count) <= in_progress_q, clk_i, rst_ni)
  `ILA_ASSERT(a_cpl_profile, cpl_tvalid_o |-> cpl_head.profile == oldest_profile, clk_i, rst_ni)
  `ILA_ASSERT(a_last_needs_room, last_fire |-> output_free, clk_i, rst_ni)
  `ILA_COVER(c_intake_full, cmd_tvalid_i && !in_packet_q && !intake_open, clk_i, rst_ni)
  `ILA_COVER(c_format, cmd_valid_o && cmd_ready_i && cmd_o.status == ST_FORMAT, clk_i, rst_ni)
  `ILA_COVER(c_header_meets_cpl, header_fire && cpl_fire, clk_i, rst_ni)

endmodule
