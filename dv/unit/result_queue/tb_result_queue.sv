module tb_result_queue;

  import ila_pkg::*;

  localparam int unsigned MaxOutstanding = 15;
  localparam int unsigned WatchdogCycles = 100_000;
  localparam int unsigned PhaseCycles = 4_000;

  typedef enum {
    READY_ALWAYS,
    READY_HALF,
    READY_MOSTLY,
    READY_BURSTS,
    READY_RARE
  } ready_mode_e;

  typedef struct {
    result_t result;
    int unsigned accepted;
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic push_valid = 1'b0;
  result_t push = '0;
  logic result_tvalid;
  logic result_tready = 1'b0;
  logic [RESULT_W-1:0] result_tdata;
  logic result_taken;

  ila_result_queue dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_valid_i   (push_valid),
      .push_i         (push),
      .result_tvalid_o(result_tvalid),
      .result_tready_i(result_tready),
      .result_tdata_o (result_tdata),
      .result_taken_o (result_taken)
  );

  always #5 clk = ~clk;

  // stand-in for the lookup pipeline: accepted lookups return 14 cycles later
  item_t in_flight[LOOKUP_LATENCY];
  logic in_flight_valid[LOOKUP_LATENCY];
  item_t waiting[$];
  int unsigned outstanding = 0;
  int unsigned cycle = 0;
  int unsigned sequence_number = 0;
  int unsigned transfers = 0;
  int unsigned bypass_transfers = 0;
  int unsigned full_latency_transfers = 0;
  int unsigned deepest = 0;
  ready_mode_e ready_mode = READY_ALWAYS;
  int unsigned burst_left = 0;
  int unsigned offer_percent = 100;
  int unsigned phase_start = 0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  function automatic logic next_ready();
    case (ready_mode)
      READY_ALWAYS: return 1'b1;
      READY_HALF:   return ($urandom_range(1, 0) == 1);
      READY_MOSTLY: return ($urandom_range(9, 0) != 0);
      READY_RARE:   return ($urandom_range(9, 0) == 0);
      default: begin
        if (burst_left == 0) burst_left = $urandom_range(40, 1);
        burst_left--;
        return (burst_left % 2 == 1) && (burst_left > 20);
      end
    endcase
  endfunction

  function automatic result_t random_result(int unsigned number);
    result_t result;
    result.hit = 1'($urandom_range(1, 0));
    result.rsvd = '0;
    result.entry = result.hit ? 13'($urandom()) : '0;
    result.tag = number;
    result.action = result.hit ? {$urandom(), $urandom()} : '0;
    return result;
  endfunction

  // drive the cycle, then check the port against the in-order model before the edge
  task automatic step();
    logic offer;
    logic accept;
    @(negedge clk);

    push_valid = in_flight_valid[LOOKUP_LATENCY-1];
    push = in_flight[LOOKUP_LATENCY-1].result;
    if (push_valid) waiting.push_back(in_flight[LOOKUP_LATENCY-1]);
    for (int unsigned stage = LOOKUP_LATENCY - 1; stage > 0; stage--) begin
      in_flight[stage] = in_flight[stage-1];
      in_flight_valid[stage] = in_flight_valid[stage-1];
    end

    offer = ($urandom_range(99, 0) < offer_percent);
    accept = offer && (outstanding < MaxOutstanding);
    in_flight_valid[0] = accept;
    if (accept) begin
      in_flight[0].result   = random_result(sequence_number);
      in_flight[0].accepted = cycle;
      sequence_number++;
    end
    result_tready = next_ready();

    #1;
    if (waiting.size() > deepest) deepest = waiting.size();
    if (result_tvalid !== (waiting.size() != 0)) begin
      $fatal(1, "cycle %0d: valid %0d with %0d results due", cycle, result_tvalid, waiting.size());
    end
    if (result_taken !== (result_tvalid && result_tready)) begin
      $fatal(1, "cycle %0d: taken %0d disagrees with the handshake", cycle, result_taken);
    end
    if (waiting.size() != 0) begin
      if (result_tdata !== RESULT_W'(waiting[0].result)) begin
        $fatal(1, "cycle %0d: offered %h, expected %h", cycle, result_tdata, waiting[0].result);
      end
      if (result_tready) begin
        item_t done;
        done = waiting.pop_front();
        outstanding--;
        transfers++;
        if (push_valid && waiting.size() == 0) bypass_transfers++;
        if (cycle - done.accepted == LOOKUP_LATENCY) full_latency_transfers++;
        // lookups accepted once the port is steadily ready take exactly the pipeline latency
        if (ready_mode == READY_ALWAYS && done.accepted >= phase_start
            && cycle - done.accepted != LOOKUP_LATENCY) begin
          $fatal(1, "cycle %0d: latency %0d with the port always ready", cycle,
                 cycle - done.accepted);
        end
      end
    end
    if (accept) outstanding++;
    cycle++;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    push_valid = 1'b0;
    #1;
    if (result_tvalid !== 1'b0) $fatal(1, "cycle %0d: valid during reset", cycle);
    waiting.delete();
    outstanding = 0;
    for (int unsigned stage = 0; stage < LOOKUP_LATENCY; stage++) in_flight_valid[stage] = 1'b0;
    repeat (2) @(negedge clk);
    if (result_tvalid !== 1'b0) $fatal(1, "cycle %0d: valid during reset", cycle);
    cycle += 3;
    rst_n = 1'b1;
  endtask

  task automatic run_phase(ready_mode_e mode, int unsigned offer, int unsigned cycles);
    ready_mode = mode;
    offer_percent = offer;
    phase_start = cycle;
    repeat (cycles) step();
  endtask

  initial begin
    for (int unsigned stage = 0; stage < LOOKUP_LATENCY; stage++) in_flight_valid[stage] = 1'b0;
    apply_reset();

    run_phase(READY_ALWAYS, 100, PhaseCycles);
    run_phase(READY_HALF, 100, PhaseCycles);
    run_phase(READY_ALWAYS, 100, 100);
    run_phase(READY_BURSTS, 100, PhaseCycles);
    run_phase(READY_MOSTLY, 80, PhaseCycles);
    run_phase(READY_RARE, 100, PhaseCycles);
    run_phase(READY_ALWAYS, 30, PhaseCycles);

    // reset with a backlog, then traffic from the first cycle after it
    run_phase(READY_RARE, 100, 200);
    apply_reset();
    run_phase(READY_HALF, 100, PhaseCycles);
    run_phase(READY_ALWAYS, 0, 2 * LOOKUP_LATENCY);

    if (waiting.size() != 0 || outstanding != 0) begin
      $fatal(1, "%0d results never left", outstanding);
    end
    if (deepest != MaxOutstanding || bypass_transfers == 0 || full_latency_transfers == 0) begin
      $fatal(1, "scenario not reached: deepest %0d, %0d bypass transfers", deepest,
             bypass_transfers);
    end
    $display("%0d results transferred, %0d through the bypass, deepest backlog %0d", transfers,
             bypass_transfers, deepest);
    $display("PASS result_queue");
    $finish;
  end

endmodule
