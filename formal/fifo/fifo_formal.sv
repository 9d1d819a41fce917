module fifo_formal #(
    parameter int unsigned Width = 3,
    parameter int unsigned Depth = 4
) (
    input logic             clk_i,
    input logic             push_i,
    input logic             pop_i,
    input logic [Width-1:0] data_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  // reset in the first cycle only
  logic rst_nq = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_nq <= 1'b1;
  end

  // design and reference on the same inputs
  logic design_full;
  logic design_empty;
  logic [Width-1:0] design_data;
  logic [CountW-1:0] design_count;
  logic reference_full;
  logic reference_empty;
  logic [Width-1:0] reference_data;
  logic [CountW-1:0] reference_count;

  ila_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_nq),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (design_full),
      .pop_i  (pop_i),
      .data_o (design_data),
      .empty_o(design_empty),
      .count_o(design_count)
  );

  fifo_reference #(
      .Width(Width),
      .Depth(Depth)
  ) reference (
      .clk_i  (clk_i),
      .rst_ni (rst_nq),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (reference_full),
      .pop_i  (pop_i),
      .data_o (reference_data),
      .empty_o(reference_empty),
      .count_o(reference_count)
  );

  // slot that lies offset places after base, both below size
  function automatic int unsigned wrap(int unsigned base, int unsigned offset, int unsigned size);
    return (base + offset >= size) ? base + offset - size : base + offset;
  endfunction

  int unsigned count;
  int unsigned reference_read;
  int unsigned reference_write;

  assign count = 32'(reference_count);
  assign reference_read = 32'(reference.read_ptr_q);
  assign reference_write = 32'(reference.write_ptr_q);

  // contract and port equality
  always_ff @(posedge clk_i) begin
    assume (!(push_i && reference_full));
    assume (!(pop_i && reference_empty));
    assert (design_full == reference_full);
    assert (design_empty == reference_empty);
    assert (design_count == reference_count);
    if (!reference_empty) assert (design_data == reference_data);
  end

  // reference pointers and count agree
  always_ff @(posedge clk_i) begin
    assert (count <= Depth);
    assert (reference_read < Depth);
    assert (reference_write == wrap(reference_read, count % Depth, Depth));
  end

  // Entry n behind the head lies in design slot read_ptr + n - 1 and in reference slot
  // read_ptr + n. Without these the induction can start from slots that disagree, and a run of
  // idle cycles of any length hides them until a pop.
  if (Depth > 1) begin : g_design_invariants
    localparam int unsigned Slots = Depth - 1;

    int unsigned design_read;
    int unsigned design_write;

    assign design_read = 32'(dut.g_slots.read_ptr_q);
    assign design_write = 32'(dut.g_slots.write_ptr_q);

    always_ff @(posedge clk_i) begin
      assert (design_read < Slots);
      assert (design_write == wrap(design_read, (count == 0) ? 0 : (count - 1) % Slots, Slots));
      for (int unsigned entry = 1; entry < Depth; entry++) begin
        if (entry < count) begin
          assert (dut.g_slots.slots_q[wrap(design_read, entry - 1, Slots)]
              == reference.slots_q[wrap(reference_read, entry, Depth)]);
        end
      end
    end
  end

endmodule
