module tb_reset_sync;

  localparam int unsigned Trials = 400;
  localparam int unsigned WatchdogCycles = 40_000;
  localparam int unsigned ReleaseEdges = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_n_sync;
  int unsigned cycle = 0;
  int unsigned glitches = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  ila_reset_sync dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_n_sync)
  );

  // the assertion reaches the output at once, between clock edges too
  always @(negedge rst_n) begin
    #1;
    if (rst_n_sync !== 1'b0) $fatal(1, "cycle %0d: output high after reset assertion", cycle);
  end

  // the output rises on the second edge that samples the input high, never earlier
  initial begin
    int unsigned high_edges;
    int unsigned hold;
    int unsigned offset;
    logic pulsed;

    repeat (2) @(posedge clk);
    for (int unsigned trial = 0; trial < Trials; trial++) begin
      offset = $urandom_range(9, 1);
      #(offset);
      rst_n = 1'b1;
      high_edges = 0;
      pulsed = 1'b0;
      while (high_edges < ReleaseEdges) begin
        @(posedge clk);
        #1;
        if (rst_n) high_edges++;
        if (high_edges < ReleaseEdges && rst_n_sync !== 1'b0) begin
          $fatal(1, "trial %0d: output high after %0d edges", trial, high_edges);
        end

        // a short pulse before release restarts the count
        if (trial % 4 == 1 && high_edges == 1 && !pulsed) begin
          rst_n = 1'b0;
          #2;
          glitches++;
          if (rst_n_sync !== 1'b0) $fatal(1, "trial %0d: pulse did not reset", trial);
          rst_n = 1'b1;
          high_edges = 0;
          pulsed = 1'b1;
        end
      end
      if (rst_n_sync !== 1'b1)
        $fatal(1, "trial %0d: output low after %0d edges", trial, high_edges);

      hold = $urandom_range(5, 1);
      repeat (hold) begin
        @(posedge clk);
        #1;
        if (rst_n_sync !== 1'b1) $fatal(1, "trial %0d: output fell without reset", trial);
      end

      // assert between edges or on an edge
      if (trial % 2 == 0) #($urandom_range(8, 1));
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) @(posedge clk);
    end

    if (glitches < Trials / 5) $fatal(1, "only %0d pulses", glitches);
    $display("PASS reset_sync");
    $finish;
  end

endmodule
