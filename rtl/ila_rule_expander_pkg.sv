package ila_rule_expander_pkg;

  import ila_pkg::*;

  // widest chunk value and the fields of a key word placement
  localparam int unsigned CHUNK_VALUE_W = 4;
  localparam int unsigned FIELD_SEL_W = 2;
  localparam int unsigned WORD_SEL_W = 2;

  // recursion node, U is a B node with its own intervals mirrored
  typedef enum logic [1:0] {
    NODE_G = 2'd0,
    NODE_B = 2'd1,
    NODE_D = 2'd2
  } node_kind_e;

  typedef enum logic [1:0] {
    GEN_IDLE     = 2'd0,
    GEN_CLASSIFY = 2'd1,
    GEN_PLAN     = 2'd2,
    GEN_ACT      = 2'd3
  } gen_state_e;

  typedef enum logic [2:0] {
    COUNT_IDLE  = 3'd0,
    COUNT_BANK  = 3'd1,
    COUNT_START = 3'd2,
    COUNT_WAIT  = 3'd3,
    COUNT_CHECK = 3'd4,
    COUNT_DONE  = 3'd5
  } count_state_e;

  // source of one key word in an entry
  typedef struct packed {
    logic                   placed;
    logic [FIELD_SEL_W-1:0] field;
    logic [WORD_SEL_W-1:0]  word;
  } placement_t;

  // a command between intake and emission
  typedef struct packed {
    rule_hdr_t                   header;
    tern_t                       pattern;
    placement_t [KEY_WORDS-1:0]  place;
    range_cfg_t [NUM_RANGES-1:0] fields;
    range_t [NUM_RANGES-1:0]     ranges;
    logic [COUNT_W-1:0]          budget;
  } record_t;

  // what the emitting pass needs of a rule, kept beside its strings
  typedef struct packed {
    tern_t                                    pattern;
    placement_t [KEY_WORDS-1:0]               place;
    chunk_e [NUM_RANGES-1:0]                  chunks;
    logic [NUM_RANGES-1:0][FIELD_COUNT_W-1:0] counts;
  } bank_rule_t;

  function automatic placement_t place_word(logic [SEL_W-1:0] sel, logic [NUM_RANGES-1:0] enable,
                                            mode_e [NUM_RANGES-1:0] mode);
    placement_t place;
    place.field  = sel[WORD_SEL_W+:FIELD_SEL_W];
    place.word   = sel[WORD_SEL_W-1:0];
    place.placed = 1'b0;
    for (int unsigned field = 0; field < NUM_RANGES; field++) begin
      if (sel[SEL_W-1:WORD_SEL_W+FIELD_SEL_W] == SEL_ENC_BASE[SEL_W-1:WORD_SEL_W+FIELD_SEL_W]
          && 32'(place.field) == field) begin
        place.placed = enable[field] && ({1'b0, place.word} < mode_words(mode[field]));
      end
    end
    return place;
  endfunction

endpackage
