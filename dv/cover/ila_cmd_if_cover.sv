module ila_cmd_if_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       cmd_tvalid_i,
    input logic       cmd_tready_i,
    input logic       header_fire_i,
    input logic [3:0] header_opcode_i,
    input logic       last_fire_i,
    input logic [3:0] packet_opcode_i,
    input logic [2:0] beat_i,
    input logic       intake_open_i,
    input logic       cpl_tvalid_i,
    input logic       cpl_tready_i,
    input logic [3:0] cpl_opcode_i,
    input logic [3:0] cpl_status_i
);

  localparam logic [3:0] OpInsert = 4'd1;
  localparam logic [3:0] OpDelete = 4'd2;
  localparam logic [2:0] InsertLastBeat = 3'd6;

  logic cpl_fire_q;
  logic [3:0] cpl_opcode_q;
  logic [3:0] cpl_status_q;

  // covergroups read registered copies, which holds however the simulator orders their sampling
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_fire_q   <= 1'b0;
      cpl_opcode_q <= '0;
      cpl_status_q <= '0;
    end else begin
      cpl_fire_q   <= cpl_tvalid_i && cpl_tready_i;
      cpl_opcode_q <= cpl_opcode_i;
      cpl_status_q <= cpl_status_i;
    end
  end

  // status values as the completion format lists them
  covergroup completion_cg @(posedge clk_i);
    status: coverpoint cpl_status_q iff (cpl_fire_q) {
      bins ok = {0};
      bins format = {1};
      bins profile = {2};
      bins rule = {3};
      bins exists = {4};
      bins not_found = {5};
      bins range = {6};
      bins budget = {7};
      bins full = {8};
    }
    insert_status: coverpoint cpl_status_q iff (cpl_fire_q && cpl_opcode_q == OpInsert) {
      bins ok = {0};
      bins format = {1};
      bins profile = {2};
      bins rule = {3};
      bins exists = {4};
      bins range = {6};
      bins budget = {7};
      bins full = {8};
    }
    delete_status: coverpoint cpl_status_q iff (cpl_fire_q && cpl_opcode_q == OpDelete) {
      bins ok = {0}; bins format = {1}; bins profile = {2}; bins rule = {3}; bins not_found = {5};
    }
  endgroup

  completion_cg completion = new();

  // malformed packets
  unknown_opcode :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      header_fire_i && header_opcode_i != OpInsert && header_opcode_i != OpDelete);
  insert_too_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_fire_i && !header_fire_i && packet_opcode_i == OpInsert && beat_i < InsertLastBeat);
  insert_too_long :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_fire_i && !header_fire_i && packet_opcode_i == OpInsert && beat_i > InsertLastBeat);
  insert_without_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_fire_i && header_fire_i && header_opcode_i == OpInsert);
  delete_with_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      last_fire_i && !header_fire_i && packet_opcode_i == OpDelete);

  // intake and completion backpressure
  intake_held_at_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_tvalid_i && !intake_open_i);
  completion_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpl_tvalid_i && !cpl_tready_i);

endmodule
