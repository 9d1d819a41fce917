module tb_range_encoder;

  import ila_pkg::*;
  import tb_range_ref_pkg::*;

  localparam int unsigned SmallW = 8;
  localparam int unsigned FullW = 16;
  localparam int unsigned RandomValues = 20000;
  localparam logic [31:0] Seed = 32'h2545_f491;
  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk;
  int unsigned cycles;
  int unsigned checks;
  logic [31:0] rng;

  logic [SmallW-1:0] small_value;
  mode_e small_mode;
  logic [4*SmallW-1:0] small_code;
  logic [FullW-1:0] full_value;
  mode_e full_mode;
  logic [4*FullW-1:0] full_code;

  ila_range_encoder #(
      .RangeW(SmallW)
  ) u_small (
      .value_i(small_value),
      .mode_i (small_mode),
      .code_o (small_code)
  );

  ila_range_encoder #(
      .RangeW(FullW)
  ) u_full (
      .value_i(full_value),
      .mode_i (full_mode),
      .code_o (full_code)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  function automatic logic [31:0] next_random(logic [31:0] state);
    logic [31:0] x;
    x = state;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  task automatic check_small(int unsigned value, int unsigned mode);
    logic [63:0] expected;
    small_value = SmallW'(value);
    small_mode  = mode_e'(mode);
    #1;
    expected = ref_code(SmallW, value, mode);
    if (64'(small_code) !== expected) begin
      $fatal(1, "W=%0d mode %0d value %0h: code %h, expected %h", SmallW, mode, value, small_code,
             expected);
    end
    checks++;
  endtask

  task automatic check_full(int unsigned value, int unsigned mode);
    logic [63:0] expected;
    full_value = FullW'(value);
    full_mode  = mode_e'(mode);
    #1;
    expected = ref_code(FullW, value, mode);
    if (full_code !== expected) begin
      $fatal(1, "W=%0d mode %0d value %0h: code %h, expected %h", FullW, mode, value, full_code,
             expected);
    end
    // binary and Gray forms as a second opinion at chunk 1
    if ((mode == 0) && full_code !== 64'(value))
      $fatal(1, "prefix code of %0h is not binary", value);
    if ((mode == 1 || mode == 4) && full_code !== (64'(value) ^ (64'(value) >> 1))) begin
      $fatal(1, "SRGE code of %0h is not the Gray code", value);
    end
    checks++;
  endtask

  initial begin
    int unsigned corners[$];
    cycles = 0;
    checks = 0;
    rng = Seed;
    small_value = '0;
    small_mode = MODE_PREFIX;
    full_value = '0;
    full_mode = MODE_PREFIX;

    // worked example of the range modes section, CGFE chunk 2 of 01001110
    small_value = 8'b0100_1110;
    small_mode = MODE_CGFE2;
    #1;
    if (small_code !== 32'b001_111_111_001) $fatal(1, "CGFE chunk 2 example gives %b", small_code);
    checks++;

    // every mode and value at 8 bits
    for (int unsigned mode = 0; mode < 8; mode++) begin
      for (int unsigned value = 0; value < (1 << SmallW); value++) begin
        @(posedge clk);
        check_small(value, mode);
      end
    end

    // corner values at 16 bits: ends, chunk boundaries and their neighbours, stripes
    for (int unsigned bit_index = 0; bit_index <= FullW; bit_index++) begin
      for (int unsigned multiple = 1; multiple < 16; multiple++) begin
        int unsigned base;
        base = multiple << bit_index;
        if (base < (1 << FullW)) begin
          corners.push_back(base);
          corners.push_back(base - 1);
          if (base + 1 < (1 << FullW)) corners.push_back(base + 1);
        end
      end
    end
    corners.push_back(0);
    corners.push_back(32'hFFFF);
    corners.push_back(32'hFFFE);
    corners.push_back(32'h5555);
    corners.push_back(32'hAAAA);
    corners.push_back(32'h3333);
    corners.push_back(32'hCCCC);
    corners.push_back(32'h0F0F);
    corners.push_back(32'hF0F0);
    corners.push_back(32'h7FFF);
    corners.push_back(32'h8000);
    for (int unsigned mode = 0; mode < 8; mode++) begin
      foreach (corners[index]) begin
        @(posedge clk);
        check_full(corners[index], mode);
      end
    end

    // random values at 16 bits
    for (int unsigned mode = 0; mode < 8; mode++) begin
      for (int unsigned draw = 0; draw < RandomValues; draw++) begin
        rng = next_random(rng);
        @(posedge clk);
        check_full(32'(rng[FullW-1:0]), mode);
      end
    end

    $display("range_encoder: %0d codes checked, %0d corner values at 16 bits", checks,
             corners.size());
    $display("PASS range_encoder");
    $finish;
  end

endmodule
