module tb_expansion;

  import ila_pkg::*;

  localparam int unsigned RangeW = 8;
  localparam int unsigned Modes = 7;
  localparam int Runs = 4000;
  localparam int RunCycles = 80;
  localparam int WatchdogCycles = Runs * (RunCycles + 1) + 100;

  // cycle by which each mode's longest expansion has ended, as in the proof
  localparam int unsigned Bounds[Modes] = '{72, 68, 44, 26, 68, 44, 26};

  logic clk;
  logic restart;
  logic [RangeW-1:0] lo[Modes];
  logic [RangeW-1:0] hi[Modes];
  logic [RangeW-1:0] value[Modes];
  logic [Modes-1:0] done;
  logic [Modes-1:0] matched;
  logic [Modes-1:0] in_range;

  int cycle;
  int inside_runs[Modes];
  int outside_runs[Modes];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar mode = 0; mode < Modes; mode++) begin : g_mode
    expander_formal #(
        .RangeW(RangeW),
        .Mode  (mode),
        .Bound (Bounds[mode])
    ) u_harness (
        .clk_i    (clk),
        .restart_i(restart),
        .lo_i     (lo[mode]),
        .hi_i     (hi[mode]),
        .value_i  (value[mode]),
        .mode_i   (3'(mode))
    );

    assign done[mode] = u_harness.done_q;
    assign matched[mode] = u_harness.matched_q;
    assign in_range[mode] = u_harness.in_range;
  end

  // a range with lo no higher than hi, and a value that is often at or next to an end
  task automatic pick(int mode);
    int unsigned first;
    int unsigned second;
    int unsigned probe;
    int unsigned choice;
    first = $urandom_range(2 ** RangeW - 1);
    second = $urandom_range(2 ** RangeW - 1);
    lo[mode] = RangeW'((first < second) ? first : second);
    hi[mode] = RangeW'((first < second) ? second : first);
    choice = $urandom_range(5);
    unique case (choice)
      0: probe = int'(lo[mode]) - 1;
      1: probe = int'(lo[mode]);
      2: probe = int'(hi[mode]);
      3: probe = int'(hi[mode]) + 1;
      default: probe = $urandom_range(2 ** RangeW - 1);
    endcase
    value[mode] = RangeW'(probe);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  initial begin
    cycle   = 0;
    restart = 1'b0;
    for (int mode = 0; mode < Modes; mode++) pick(mode);
    for (int run = 0; run < Runs; run++) begin
      repeat (RunCycles) @(negedge clk);
      for (int mode = 0; mode < Modes; mode++) begin
        if (!done[mode]) $fatal(1, "mode %0d run %0d: no last entry", mode, run);
        if (matched[mode] != in_range[mode])
          $fatal(1, "mode %0d run %0d: match differs", mode, run);
        if (in_range[mode]) inside_runs[mode]++;
        else outside_runs[mode]++;
        pick(mode);
      end
      restart = 1'b1;
      @(negedge clk);
      restart = 1'b0;
    end
    for (int mode = 0; mode < Modes; mode++) begin
      $display("mode %0d: %0d runs inside the range, %0d outside", mode, inside_runs[mode],
               outside_runs[mode]);
      if (inside_runs[mode] == 0 || outside_runs[mode] == 0) $fatal(1, "mode %0d one-sided", mode);
    end
    $display("expansion: passed after %0d runs per mode", Runs);
    $finish;
  end

endmodule
