`include "ila_assert.svh"

module ila_write_slots
  import ila_pkg::ACTION_W;
  import ila_pkg::BANK_ADDR_W;
  import ila_pkg::BANK_SEL_W;
  import ila_pkg::NUM_BANKS;
  import ila_pkg::WRITE_SPACING;
  import ila_pkg::slot_load_t;
  import ila_pkg::slot_marker_t;
  import ila_pkg::tern_t;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          load_valid_i,
    output logic                                          load_ready_o,
    input  slot_load_t                                    load_i,
    input  logic                                          slot_valid_i,
    output logic                                          slot_ready_o,
    output logic                                          write_valid_o,
    input  logic                                          write_ready_i,
    output slot_marker_t                                  write_o,
    input  logic                                          bank_marker_valid_i,
    input  slot_marker_t                                  bank_marker_i,
    output logic         [NUM_BANKS-1:0]                  bank_write_valid_o,
    output logic         [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_write_row_o,
    output tern_t        [NUM_BANKS-1:0]                  bank_write_pattern_o,
    input  logic                                          action_marker_valid_i,
    input  slot_marker_t                                  action_marker_i,
    output logic         [NUM_BANKS-1:0]                  action_write_valid_o,
    output logic         [NUM_BANKS-1:0][BANK_ADDR_W-1:0] action_write_row_o,
    output logic         [NUM_BANKS-1:0][   ACTION_W-1:0] action_write_action_o
);

  localparam int unsigned NumSets = 2;

  typedef enum logic [1:0] {
    SET_FREE,
    SET_BANK,
    SET_ACTION
  } set_state_e;

  typedef struct packed {
    logic [BANK_ADDR_W-1:0] row;
    tern_t                  pattern;
    logic [ACTION_W-1:0]    action;
  } staged_t;

  set_state_e [NumSets-1:0] state_d;
  set_state_e [NumSets-1:0] state_q;
  logic [NumSets-1:0][NUM_BANKS-1:0] mask_d;
  logic [NumSets-1:0][NUM_BANKS-1:0] mask_q;
  logic fill_d;
  logic fill_q;
  staged_t [NumSets-1:0][NUM_BANKS-1:0] staged_q;
  logic bank_marker_valid_q;
  slot_marker_t bank_marker_q;
  logic action_marker_valid_q;
  slot_marker_t action_marker_q;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] bank_row_q;
  tern_t [NUM_BANKS-1:0] bank_pattern_q;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] action_row_q;
  logic [NUM_BANKS-1:0][ACTION_W-1:0] action_data_q;

  logic [NUM_BANKS-1:0] load_bank;
  logic fill_free;
  logic fill_loaded;
  logic load_fire;
  logic slot_fire;

  // load bank decode
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_load_bank
    assign load_bank[bank] = (load_i.bank == BANK_SEL_W'(bank));
  end

  // A set takes loads again only in the cycle after its action writes have fired. Its entries
  // must not change between the grant and that firing, because both stages read them.
  assign fill_free = (state_q[fill_q] == SET_FREE);
  assign fill_loaded = fill_free && (mask_q[fill_q] != '0);
  assign load_ready_o = rst_ni && fill_free && !slot_valid_i;
  assign load_fire = load_valid_i && load_ready_o;

  // slot request
  assign write_valid_o = slot_valid_i && fill_loaded;
  assign write_o = '{set: fill_q, banks: mask_q[fill_q]};
  assign slot_ready_o = write_ready_i;
  assign slot_fire = write_valid_o && write_ready_i;

  // set states and masks
  always_comb begin
    state_d = state_q;
    mask_d  = mask_q;
    fill_d  = fill_q;
    for (int unsigned set = 0; set < NumSets; set++) begin
      if (load_fire && (fill_q == 1'(set))) begin
        mask_d[set] = mask_q[set] | load_bank;
      end
      if (slot_fire && (fill_q == 1'(set))) begin
        state_d[set] = SET_BANK;
      end
      if (bank_marker_valid_q && (bank_marker_q.set == 1'(set))) begin
        state_d[set] = SET_ACTION;
      end
      if (action_marker_valid_q && (action_marker_q.set == 1'(set))) begin
        state_d[set] = SET_FREE;
        mask_d[set]  = '0;
      end
    end
    if (slot_fire) begin
      fill_d = !fill_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSets{SET_FREE}};
      mask_q  <= '0;
      fill_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      mask_q  <= mask_d;
      fill_q  <= fill_d;
    end
  end

  // staged entries
  always_ff @(posedge clk_i) begin
    for (int unsigned set = 0; set < NumSets; set++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        if (load_fire && (fill_q == 1'(set)) && load_bank[bank]) begin
          staged_q[set][bank] <= '{
              row: load_i.row,
              pattern: load_i.pattern,
              action: load_i.action
          };
        end
      end
    end
  end

  // marker registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_marker_valid_q <= 1'b0;
      bank_marker_q <= '0;
      action_marker_valid_q <= 1'b0;
      action_marker_q <= '0;
    end else begin
      bank_marker_valid_q   <= bank_marker_valid_i;
      action_marker_valid_q <= action_marker_valid_i;
      if (bank_marker_valid_i) begin
        bank_marker_q <= bank_marker_i;
      end
      if (action_marker_valid_i) begin
        action_marker_q <= action_marker_i;
      end
    end
  end

  // The write ports come straight from flops, loaded from the set that the marker names in the
  // cycle it arrives, a cycle ahead of its firing. The set bit selects 650 bits per bank for the
  // TCAM and 74 for the action RAM, and a select tree between a flop and an output port can take
  // more than the 100 ps that layout gets beyond the synthesized delay. The marker input is valid
  // early in the cycle, so the trees fit on the input side.
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_marker_valid_i && bank_marker_i.banks[bank]) begin
        bank_row_q[bank] <= staged_q[bank_marker_i.set][bank].row;
        bank_pattern_q[bank] <= staged_q[bank_marker_i.set][bank].pattern;
      end
      if (action_marker_valid_i && action_marker_i.banks[bank]) begin
        action_row_q[bank] <= staged_q[action_marker_i.set][bank].row;
        action_data_q[bank] <= staged_q[action_marker_i.set][bank].action;
      end
    end
  end

  // firing at the bank and action stages
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_fire
    assign bank_write_valid_o[bank] = bank_marker_valid_q && bank_marker_q.banks[bank];
    assign action_write_valid_o[bank] = action_marker_valid_q && action_marker_q.banks[bank];
  end

  assign bank_write_row_o = bank_row_q;
  assign bank_write_pattern_o = bank_pattern_q;
  assign action_write_row_o = action_row_q;
  assign action_write_action_o = action_data_q;

  // checks
`ifndef SYNTHESIS
  // granted sets, tracked from the ports alone
  logic [NumSets-1:0] granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int unsigned set = 0; set < NumSets; set++) begin
        if (write_valid_o && write_ready_i && (write_o.set == 1'(set))) begin
          granted_q[set] <= 1'b1;
        end else if (action_marker_valid_q && (action_marker_q.set == 1'(set))) begin
          granted_q[set] <= 1'b0;
        end
      end
    end
  end
`endif

  // the disable of a temporal check samples rst_ni, which lint takes for a synchronous reset
  // verilator lint_off SYNCASYNCNET
  `ILA_ASSERT_KNOWN(a_load_ready_known, load_ready_o, clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_write_valid_known, write_valid_o, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_load_held, load_valid_i, load_ready_o, load_i, clk_i, rst_ni)
  `ILA_ASSERT_STABLE(a_write_held, write_valid_o, write_ready_i, write_o, clk_i, rst_ni)
  `ILA_ASSERT(a_slot_held, slot_valid_i && !slot_ready_o |=> slot_valid_i, clk_i, rst_ni)
  `ILA_ASSERT(a_slot_loaded, slot_valid_i |-> fill_loaded, clk_i, rst_ni)
  `ILA_ASSERT(a_grant_requested, write_ready_i |-> write_valid_o, clk_i, rst_ni)
  `ILA_ASSERT(a_load_free_set, load_fire |-> fill_free && !granted_q[fill_q], clk_i, rst_ni)
  `ILA_ASSERT(a_load_bank_once, load_fire |-> (mask_q[fill_q] & load_bank) == '0, clk_i, rst_ni)
  `ILA_ASSERT(a_load_bank_exists, load_fire |-> load_bank != '0, clk_i, rst_ni)
  `ILA_ASSERT(a_grant_free_set, slot_fire |-> !granted_q[fill_q], clk_i, rst_ni)
  `ILA_ASSERT(
      a_bank_marker_loaded,
      bank_marker_valid_q |-> granted_q[bank_marker_q.set] && (state_q[bank_marker_q.set] == SET_BANK),
      clk_i, rst_ni)
  `ILA_ASSERT(
      a_action_marker_loaded,
      action_marker_valid_q |-> granted_q[action_marker_q.set] && (state_q[action_marker_q.set] == SET_ACTION),
      clk_i, rst_ni)
  `ILA_ASSERT(a_bank_marker_mask,
              bank_marker_valid_q |-> bank_marker_q.banks == mask_q[bank_marker_q.set], clk_i,
              rst_ni)
  `ILA_ASSERT(a_action_marker_mask,
              action_marker_valid_q |-> action_marker_q.banks == mask_q[action_marker_q.set],
              clk_i, rst_ni)
  `ILA_ASSERT(a_state_granted,
              (state_q[0] != SET_FREE) == granted_q[0] && (state_q[1] != SET_FREE) == granted_q[1],
              clk_i, rst_ni)
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_fire_checks
    `ILA_ASSERT(a_bank_write_staged,
                bank_write_valid_o[bank] |->
                    bank_write_row_o[bank] == staged_q[bank_marker_q.set][bank].row &&
                    bank_write_pattern_o[bank] == staged_q[bank_marker_q.set][bank].pattern,
                clk_i, rst_ni)
    `ILA_ASSERT(a_action_write_staged,
                action_write_valid_o[bank] |->
                    action_write_row_o[bank] == staged_q[action_marker_q.set][bank].row &&
                    action_write_action_o[bank] == staged_q[action_marker_q.set][bank].action,
                clk_i, rst_ni)
  end
  `ILA_COVER(c_two_sets_in_flight, (state_q[0] != SET_FREE) && (state_q[1] != SET_FREE), clk_i,
             rst_ni)
  `ILA_COVER(c_load_under_flight, load_fire && (state_q[!fill_q] != SET_FREE), clk_i, rst_ni)
  `ILA_COVER(c_slots_at_spacing, slot_fire ##WRITE_SPACING slot_fire, clk_i, rst_ni)
  `ILA_COVER(c_full_slot, slot_fire && (write_o.banks == '1), clk_i, rst_ni)
  `ILA_COVER(c_single_bank_slot, slot_fire && $onehot(write_o.banks), clk_i, rst_ni)
  // verilator lint_on SYNCASYNCNET

endmodule
