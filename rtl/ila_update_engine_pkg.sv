package ila_update_engine_pkg;

  import ila_pkg::*;

  // positions up to the table end
  localparam int unsigned SPAN_W = ENTRY_W + 1;

  // signed chain positions, which can run past either end of the table while a split is costed
  localparam int unsigned REACH_W = SPAN_W + 2;

  // map words and summary level
  localparam int unsigned WORD_BITS = (BANK_ENTRIES < 64) ? BANK_ENTRIES : 64;
  localparam int unsigned BIT_SEL_W = $clog2(WORD_BITS);
  localparam int unsigned MAP_WORDS = NUM_ENTRIES / WORD_BITS;
  localparam int unsigned WORD_SEL_W = $clog2(MAP_WORDS);
  localparam int unsigned WORDS_PER_BANK = BANK_ENTRIES / WORD_BITS;
  localparam int unsigned PE_W = (MAP_WORDS > WORD_BITS) ? MAP_WORDS : WORD_BITS;
  localparam int unsigned PE_SEL_W = $clog2(PE_W);

  // entry mirror parts, consecutive positions in different parts
  localparam int unsigned MIRROR_PARTS = 4;
  localparam int unsigned MIRROR_PART_W = $clog2(MIRROR_PARTS);
  localparam int unsigned MIRROR_DEPTH = NUM_ENTRIES / MIRROR_PARTS;
  localparam int unsigned MIRROR_ADDR_W = $clog2(MIRROR_DEPTH);

  // copies of a move read ahead of their loads, one per mirror part
  localparam int unsigned COPY_AHEAD = MIRROR_PARTS;
  localparam int unsigned COPY_AHEAD_W = $clog2(COPY_AHEAD + 1);

  typedef struct packed {
    logic [ENTRY_W-1:0] base;
    logic [SPAN_W-1:0]  count;
  } rule_loc_t;

  typedef struct packed {
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
    tern_t               pattern;
  } mirror_t;

  // rule neighbour link
  typedef struct packed {
    logic              found;
    logic [RULE_W-1:0] rule;
  } link_t;

  // order queue entries
  typedef enum logic [1:0] {
    ORDER_INSERT,
    ORDER_DELETE,
    ORDER_REFUSE
  } order_kind_e;

  typedef struct packed {
    order_kind_e  kind;
    region_t      region;
    entry_range_t clr;
    cpl_t         cpl;
  } order_t;

  // insert plan
  typedef struct packed {
    logic [RULE_W-1:0]   rule;
    logic [ACTION_W-1:0] action;
    logic [SPAN_W-1:0]   count;
    logic [SPAN_W-1:0]   place;
    link_t               next;
    link_t               prev;
    logic [SPAN_W-1:0]   region_lo;
    logic [SPAN_W-1:0]   region_end;
    logic                up;
    logic [RULE_W-1:0]   up_far_rule;
    logic [SPAN_W-1:0]   up_target;
    logic                down;
    logic [RULE_W-1:0]   down_far_rule;
    logic [SPAN_W-1:0]   down_target;
  } insert_plan_t;

  typedef enum logic [3:0] {
    PS_IDLE,
    PS_FIND_RULE,
    PS_FIND_PREV,
    PS_FULL,
    PS_REFUSE,
    PS_PLAN,
    PS_HANDOFF,
    PS_DEL_READ,
    PS_DEL_WAIT,
    PS_DEL_BOOK,
    PS_DEL_SETTLE
  } plan_stage_e;

  typedef enum logic [3:0] {
    WS_IDLE,
    WS_MOVE,
    WS_LINK,
    WS_BOOK,
    WS_SETTLE,
    WS_ENTRY,
    WS_COMMIT
  } write_stage_e;

  typedef enum logic [2:0] {
    PLAN_IDLE,
    PLAN_SETUP,
    PLAN_FIT,
    PLAN_WALK,
    PLAN_UP_END,
    PLAN_DOWN,
    PLAN_DOWN_END
  } plan_state_e;

  typedef enum logic [3:0] {
    MOVE_IDLE,
    MOVE_DOWN,
    MOVE_READ,
    MOVE_READ_WAIT,
    MOVE_BASE,
    MOVE_SHIFT,
    MOVE_SPAN,
    MOVE_SETUP,
    MOVE_LOCATE,
    MOVE_COPY,
    MOVE_COMMIT
  } move_state_e;

  // banks of a region given as its position bounds
  function automatic region_t span_region(input logic [SPAN_W-1:0] region_lo,
                                          input logic [SPAN_W-1:0] region_end);
    region_t region;
    region.first_bank = BANK_SEL_W'(region_lo >> BANK_ADDR_W);
    region.last_bank  = BANK_SEL_W'((region_end >> BANK_ADDR_W) - 1'b1);
    return region;
  endfunction

  // bank inside the region of an offset whose row is known
  function automatic logic [BANK_SEL_W-1:0] offset_column(input logic [SPAN_W-1:0] offset,
                                                          input logic [QUOTIENT_W-1:0] row,
                                                          input logic [BANK_COUNT_W-1:0] banks);
    return BANK_SEL_W'(offset - SPAN_W'(row * QUOTIENT_W'(banks)));
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_bit(input logic [BANK_SEL_W-1:0] bank);
    return NUM_BANKS'(1) << bank;
  endfunction

  // bit i is set when any bit below i is set, in log depth
  function automatic logic [PE_W-1:0] or_below(input logic [PE_W-1:0] bits);
    logic [PE_W-1:0] acc;
    acc = bits << 1;
    for (int unsigned step = 1; step < PE_W; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  // bit i is set when any bit above i is set
  function automatic logic [PE_W-1:0] or_above(input logic [PE_W-1:0] bits);
    logic [PE_W-1:0] acc;
    acc = bits >> 1;
    for (int unsigned step = 1; step < PE_W; step = step * 2) begin
      acc = acc | (acc >> step);
    end
    return acc;
  endfunction

  function automatic logic [PE_SEL_W-1:0] onehot_index(input logic [PE_W-1:0] onehot);
    logic [PE_SEL_W-1:0] index;
    index = '0;
    for (int unsigned bit_pos = 0; bit_pos < PE_W; bit_pos++) begin
      index = index | ({PE_SEL_W{onehot[bit_pos]}} & PE_SEL_W'(bit_pos));
    end
    return index;
  endfunction

  function automatic logic [PE_SEL_W-1:0] lowest_set(input logic [PE_W-1:0] bits);
    return onehot_index(bits & ~or_below(bits));
  endfunction

  function automatic logic [PE_SEL_W-1:0] highest_set(input logic [PE_W-1:0] bits);
    return onehot_index(bits & ~or_above(bits));
  endfunction

endpackage
