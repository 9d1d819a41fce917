module tb_fifo;

  localparam int unsigned Width = 12;
  localparam int unsigned Cycles = 20_000;
  localparam int unsigned WatchdogCycles = Cycles + 100;
  localparam int unsigned NumDepths = 5;
  localparam int unsigned Depths[NumDepths] = '{1, 2, 3, 5, 16};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  logic [NumDepths-1:0] done;
  int unsigned checked[NumDepths];
  int unsigned sparse[NumDepths];

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  for (genvar index = 0; index < NumDepths; index++) begin : g_depth
    localparam int unsigned Depth = Depths[index];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic push = 1'b0;
    logic pop = 1'b0;
    logic [Width-1:0] data_in = '0;
    logic full;
    logic empty;
    logic [Width-1:0] data_out;
    logic [CountW-1:0] count;
    logic [Width-1:0] model[$];
    int unsigned fill_percent = 50;
    // cycles with push and pop together by occupancy, then push into empty and pop from full
    int unsigned both[Depth] = '{default: 0};
    int unsigned occupancy;
    int unsigned empty_pushes = 0;
    int unsigned full_pops = 0;

    ila_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (push),
        .data_i (data_in),
        .full_o (full),
        .pop_i  (pop),
        .data_o (data_out),
        .empty_o(empty),
        .count_o(count)
    );

    // check the flags and the head against the model, then pick this cycle's push and pop
    initial begin
      checked[index] = 0;
      done[index] = 1'b0;
      wait (rst_n);
      for (int unsigned step = 0; step < Cycles; step++) begin
        @(negedge clk);
        if (empty !== (model.size() == 0) || full !== (model.size() == Depth)
            || count !== CountW'(model.size())) begin
          $fatal(1, "depth %0d cycle %0d: empty %0d full %0d count %0d with %0d words", Depth,
                 cycle, empty, full, count, model.size());
        end
        if (model.size() != 0) begin
          if (data_out !== model[0]) begin
            $fatal(1, "depth %0d cycle %0d: head %h, expected %h", Depth, cycle, data_out,
                   model[0]);
          end
          checked[index]++;
        end

        if (step % 500 == 0) fill_percent = $urandom_range(90, 10);
        push = (model.size() < Depth) && ($urandom_range(99, 0) < fill_percent);
        pop  = (model.size() != 0) && ($urandom_range(99, 0) >= fill_percent);
        if (model.size() == Depth && $urandom_range(1, 0) == 1) pop = 1'b1;
        data_in = Width'($urandom());
        occupancy = model.size();
        if (push && pop) both[occupancy]++;
        if (push && occupancy == 0) empty_pushes++;
        if (pop && occupancy == Depth) full_pops++;
        if (pop) void'(model.pop_front());
        if (push) model.push_back(data_in);
      end
      @(negedge clk);
      push = 1'b0;
      pop = 1'b0;

      // push and pop together are legal from one entry up to one short of full
      sparse[index] = (empty_pushes < 10 || full_pops < 10) ? 1 : 0;
      for (int unsigned size = 1; size < Depth; size++) begin
        if (both[size] < 10) sparse[index]++;
      end
      done[index] = 1'b1;
    end
  end

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    for (int unsigned index = 0; index < NumDepths; index++) begin
      if (checked[index] < Cycles / 4) begin
        $fatal(1, "depth %0d: only %0d heads checked", Depths[index], checked[index]);
      end
      if (sparse[index] != 0) begin
        $fatal(1, "depth %0d: %0d occupancies seen fewer than 10 times", Depths[index],
               sparse[index]);
      end
    end
    $display("PASS fifo");
    $finish;
  end

endmodule
