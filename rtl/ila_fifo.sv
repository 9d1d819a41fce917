`include "ila_assert.svh"

module ila_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  logic [          Width-1:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [          Width-1:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);

  // The oldest entry is held in its own register and the slots hold the entries behind it, so
  // data_o leaves a flop and the head needs no slot of its own.
  logic [Width-1:0] head_q;
  logic [Width-1:0] next_slot;
  logic [CountW-1:0] count_q;
  logic head_only;
  logic head_from_push;
  logic head_from_slot;

  // source of the next head
  assign head_only = (count_q == CountW'(1));
  assign head_from_push = push_i && (empty_o || (pop_i && head_only));
  assign head_from_slot = pop_i && !head_only;

  // occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push_i && !pop_i) begin
      count_q <= count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  // head
  always_ff @(posedge clk_i) begin
    if (head_from_push) begin
      head_q <= data_i;
    end else if (head_from_slot) begin
      head_q <= next_slot;
    end
  end

  // entries behind the head
  if (Depth > 1) begin : g_slots
    localparam int unsigned Slots = Depth - 1;
    localparam int unsigned PtrW = (Slots > 1) ? $clog2(Slots) : 1;
    localparam logic [PtrW-1:0] LastSlot = PtrW'(Slots - 1);

    logic [Width-1:0] slots_q[Slots];
    logic [PtrW-1:0] write_ptr_q;
    logic [PtrW-1:0] read_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
      end else begin
        if (push_i && !head_from_push) begin
          write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
        end
        if (head_from_slot) begin
          read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
        end
      end
    end

    // A push that goes to the head also writes the slot under the write pointer. The slots are
    // empty then, and the write enable stays free of pop_i.
    always_ff @(posedge clk_i) begin
      if (push_i) begin
        slots_q[write_ptr_q] <= data_i;
      end
    end

    assign next_slot = slots_q[read_ptr_q];

    `ILA_ASSERT(a_pointers_agree,
                (write_ptr_q == read_ptr_q) == (count_q <= CountW'(1) || full_o), clk_i, rst_ni)
  end else begin : g_no_slots
    assign next_slot = '0;
  end

  assign data_o  = head_q;
  assign full_o  = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

`ifndef SYNTHESIS
  // every entry in push order, tracked from the ports alone for the head check
  localparam int unsigned TrackW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [TrackW-1:0] LastTrack = TrackW'(Depth - 1);

  logic [Width-1:0] pushed_q[Depth];
  logic [TrackW-1:0] pushed_write_q;
  logic [TrackW-1:0] pushed_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_write_q <= '0;
      pushed_read_q <= '0;
    end else begin
      if (push_i) begin
        pushed_write_q <= (pushed_write_q == LastTrack) ? '0 : pushed_write_q + 1'b1;
      end
      if (pop_i) begin
        pushed_read_q <= (pushed_read_q == LastTrack) ? '0 : pushed_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      pushed_q[pushed_write_q] <= data_i;
    end
  end
`endif

  `ILA_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_data_known, push_i ? data_i : '0, clk_i, rst_ni)
  `ILA_ASSERT(a_no_overflow, !(push_i && full_o), clk_i, rst_ni)
  `ILA_ASSERT(a_no_underflow, !(pop_i && empty_o), clk_i, rst_ni)
  `ILA_ASSERT(a_head_matches, !empty_o |-> data_o == pushed_q[pushed_read_q], clk_i, rst_ni)

endmodule
