package ila_pkg;

  // table and key geometry
`ifdef ILA_SMALL_TABLE
  // reduced table for the formal ordering harnesses
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_ENTRIES = 8;
  localparam int unsigned KEY_WORDS = 4;
  localparam int unsigned ACTION_W = 8;
  localparam int unsigned WRITE_SPACING = 4;
`elsif ILA_LAYOUT_TABLE
  // quarter-depth banks for the layout of the table-sized units
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_ENTRIES = 256;
  localparam int unsigned KEY_WORDS = 20;
  localparam int unsigned ACTION_W = 64;
  localparam int unsigned WRITE_SPACING = 16;
`elsif ILA_LAYOUT_NARROW_KEY
  // full-depth banks and a four-word key for the layouts of the write slots and write stage
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_ENTRIES = 1024;
  localparam int unsigned KEY_WORDS = 4;
  localparam int unsigned ACTION_W = 64;
  localparam int unsigned WRITE_SPACING = 16;
`else
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_ENTRIES = 1024;
  localparam int unsigned KEY_WORDS = 20;
  localparam int unsigned ACTION_W = 64;
  localparam int unsigned WRITE_SPACING = 16;
`endif

  localparam int unsigned NUM_ENTRIES = NUM_BANKS * BANK_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ENTRIES);
  localparam int unsigned BANK_SEL_W = 3;
  localparam int unsigned BANK_COUNT_W = BANK_SEL_W + 1;
  localparam int unsigned RECIPROCAL_W = 17;
  localparam int unsigned QUOTIENT_W = ENTRY_W + 1;
  localparam int unsigned RULE_W = ENTRY_W;
  localparam int unsigned WORD_W = 16;
  localparam int unsigned KEY_W = KEY_WORDS * WORD_W;

  // lookup, result and command streams
  localparam int unsigned FV_W = 512;
  localparam int unsigned FV_WORDS = FV_W / WORD_W;
  localparam int unsigned FV_SEL_W = $clog2(FV_WORDS);
  localparam int unsigned TAG_W = 32;
  localparam int unsigned NUM_PROFILES = 4;
  localparam int unsigned PROFILE_W = $clog2(NUM_PROFILES);
  localparam int unsigned LOOKUP_USER_W = PROFILE_W + TAG_W;
  localparam int unsigned RESULT_W = 128;
  localparam int unsigned CMD_W = 128;
  localparam int unsigned INSERT_BEATS = 7;
  localparam int unsigned KEY_WORDS_PER_BEAT = 4;

  // lookup pipeline
  localparam int unsigned LOOKUP_LATENCY = 14;
  // one more than the latency, so a ready result port never holds back intake
  localparam int unsigned MAX_OUTSTANDING = LOOKUP_LATENCY + 1;
  localparam int unsigned RESULT_DEPTH = 16;
  // write and commit slots, arbiter to banks and banks to action RAM
  localparam int unsigned KEY_STAGES = 3;
  localparam int unsigned ACTION_STAGES = 7;

  // range fields
  localparam int unsigned RANGE_W = 16;
  localparam int unsigned NUM_RANGES = 3;
  localparam int unsigned ENC_WORDS = 4;
  localparam int unsigned ENC_W = ENC_WORDS * WORD_W;
  localparam int unsigned FIELD_COUNT_W = 8;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BUDGET_RESET = 900;

  // key word selects
  localparam int unsigned SEL_W = 6;
  localparam logic [SEL_W-1:0] SEL_ENC_BASE = 6'd32;
  localparam logic [SEL_W-1:0] SEL_ZERO = 6'd63;

  // AXI4-Lite
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  typedef enum logic [2:0] {
    MODE_PREFIX = 3'd0,
    MODE_SRGE   = 3'd1,
    MODE_DIRPE2 = 3'd2,
    MODE_DIRPE4 = 3'd3,
    MODE_CGFE1  = 3'd4,
    MODE_CGFE2  = 3'd5,
    MODE_CGFE4  = 3'd6,
    MODE_RSVD   = 3'd7
  } mode_e;

  typedef enum logic [3:0] {
    OP_NONE   = 4'd0,
    OP_INSERT = 4'd1,
    OP_DELETE = 4'd2
  } opcode_e;

  typedef enum logic [3:0] {
    ST_OK        = 4'd0,
    ST_FORMAT    = 4'd1,
    ST_PROFILE   = 4'd2,
    ST_RULE      = 4'd3,
    ST_EXISTS    = 4'd4,
    ST_NOT_FOUND = 4'd5,
    ST_RANGE     = 4'd6,
    ST_BUDGET    = 4'd7,
    ST_FULL      = 4'd8
  } status_e;

  // chunk geometry of a range mode
  typedef enum logic [1:0] {
    CHUNK_1 = 2'd0,
    CHUNK_2 = 2'd1,
    CHUNK_4 = 2'd2
  } chunk_e;

  typedef struct packed {
    logic                enable;
    mode_e               mode;
    logic [FV_SEL_W-1:0] source;
  } range_cfg_t;

  typedef struct packed {
    logic                            enable;
    logic [BANK_SEL_W-1:0]           first_bank;
    logic [BANK_SEL_W-1:0]           last_bank;
    logic [COUNT_W-1:0]              budget;
    range_cfg_t [NUM_RANGES-1:0]     ranges;
    logic [KEY_WORDS-1:0][SEL_W-1:0] key_sel;
  } profile_t;

  typedef struct packed {
    logic [RANGE_W-1:0] hi;
    logic [RANGE_W-1:0] lo;
  } range_t;

  // command header beat, bit 0 is the least significant bit of TDATA
  typedef struct packed {
    range_t [NUM_RANGES-1:0] ranges;
    logic [10:0]             rsvd1;
    logic [12:0]             rule;
    logic [1:0]              rsvd0;
    logic [PROFILE_W-1:0]    profile;
    logic [3:0]              opcode;
  } cmd_header_t;

  typedef struct packed {
    logic [39:0]                              rsvd2;
    logic [NUM_RANGES-1:0][FIELD_COUNT_W-1:0] field_count;
    logic [COUNT_W-1:0]                       moves;
    logic [COUNT_W-1:0]                       entries;
    logic [2:0]                               rsvd1;
    logic [12:0]                              rule;
    logic [5:0]                               rsvd0;
    logic [PROFILE_W-1:0]                     profile;
    status_e                                  status;
    logic [3:0]                               opcode;
  } cpl_t;

  typedef struct packed {
    logic        hit;
    logic [17:0] rsvd;
    logic [12:0] entry;
    logic [31:0] tag;
    logic [63:0] action;
  } result_t;

  // ternary pattern, care bit set means the bit is compared
  typedef struct packed {
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] care;
  } tern_t;

  typedef struct packed {
    logic [FV_W-1:0]      fields;
    logic [TAG_W-1:0]     tag;
    logic [PROFILE_W-1:0] profile;
  } lookup_t;

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] lo;
    logic [ENTRY_W-1:0] hi;
  } entry_range_t;

  // banks of a profile's region, both inclusive
  typedef struct packed {
    logic [BANK_SEL_W-1:0] first_bank;
    logic [BANK_SEL_W-1:0] last_bank;
  } region_t;

  // one commit change, two position ranges of one region, the clear range applied first
  typedef struct packed {
    region_t      region;
    entry_range_t set;
    entry_range_t clr;
  } commit_t;

  // a position of a region as the entry row and the bank inside the region
  typedef struct packed {
    logic [BANK_ADDR_W-1:0] row;
    logic [BANK_SEL_W-1:0]  col;
  } pair_t;

  typedef struct packed {
    logic  valid;
    pair_t lo;
    pair_t hi;
  } pair_range_t;

  // a commit change as it reaches the match resolver
  typedef struct packed {
    region_t     region;
    pair_range_t set;
    pair_range_t clr;
  } pair_commit_t;

  // one entry loaded into a staging set, at its physical bank and row
  typedef struct packed {
    logic [BANK_SEL_W-1:0]  bank;
    logic [BANK_ADDR_W-1:0] row;
    tern_t                  pattern;
    logic [ACTION_W-1:0]    action;
  } slot_load_t;

  // write slot marker, carried down the pipeline to fire a staging set
  typedef struct packed {
    logic                 set;
    logic [NUM_BANKS-1:0] banks;
  } slot_marker_t;

  // parsed command handed from the command interface to the expander
  typedef struct packed {
    opcode_e                 opcode;
    logic [3:0]              raw_opcode;
    status_e                 status;
    logic [PROFILE_W-1:0]    profile;
    logic [RULE_W-1:0]       rule;
    range_t [NUM_RANGES-1:0] ranges;
    logic [ACTION_W-1:0]     action;
    tern_t                   pattern;
    profile_t                snapshot;
  } cmd_t;

  // counted rule handed from the expander to the update engine
  typedef struct packed {
    opcode_e                                  opcode;
    logic [3:0]                               raw_opcode;
    status_e                                  status;
    logic [PROFILE_W-1:0]                     profile;
    logic [RULE_W-1:0]                        rule;
    logic [ACTION_W-1:0]                      action;
    logic [COUNT_W-1:0]                       entries;
    logic [NUM_RANGES-1:0][FIELD_COUNT_W-1:0] field_count;
    logic [BANK_SEL_W-1:0]                    first_bank;
    logic [BANK_SEL_W-1:0]                    last_bank;
  } rule_hdr_t;

  // register map, byte offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CONFIG = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_WORST0 = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_WORST1 = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_LOOKUPS = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_HITS = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_OK = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_CMD_REFUSED = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_MOVES = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_PROFILE_BASE = 12'h100;
  localparam int unsigned PROFILE_STRIDE = 32'h20;
  localparam logic [4:0] PRF_CTRL = 5'h00;
  localparam logic [4:0] PRF_BUDGET = 5'h04;
  localparam logic [4:0] PRF_RANGE = 5'h08;
  localparam logic [4:0] PRF_KEY_SEL0 = 5'h10;
  localparam logic [4:0] PRF_KEY_SEL1 = 5'h14;
  localparam logic [4:0] PRF_KEY_SEL2 = 5'h18;
  localparam logic [4:0] PRF_KEY_SEL3 = 5'h1C;
  localparam int unsigned SELS_PER_REG = 5;
  localparam logic [31:0] ID_VALUE = 32'h494C_4131;

  // chunk size of a mode
  function automatic chunk_e mode_chunk(mode_e mode);
    case (mode)
      MODE_DIRPE2, MODE_CGFE2: return CHUNK_2;
      MODE_DIRPE4, MODE_CGFE4: return CHUNK_4;
      default: return CHUNK_1;
    endcase
  endfunction

  // reflected modes run the CGFE recursion, the others the DIRPE split
  function automatic logic mode_reflected(mode_e mode);
    return (mode == MODE_SRGE) || (mode == MODE_CGFE1) || (mode == MODE_CGFE2) || (mode == MODE_CGFE4);
  endfunction

  // encoded words that a mode uses at a 16-bit field
  function automatic logic [2:0] mode_words(mode_e mode);
    case (mode_chunk(
        mode
    ))
      CHUNK_2: return 3'd2;
      CHUNK_4: return 3'd4;
      default: return 3'd1;
    endcase
  endfunction

  // banks in a region
  function automatic logic [BANK_COUNT_W-1:0] region_banks(region_t region);
    return BANK_COUNT_W'(region.last_bank) - BANK_COUNT_W'(region.first_bank) + 1'b1;
  endfunction

  // ceil(2^16 / banks), the rounded-up reciprocal that replaces a divide by the bank count
  function automatic logic [RECIPROCAL_W-1:0] bank_reciprocal(logic [BANK_COUNT_W-1:0] banks);
    case (banks)
      4'd1: return 17'd65536;
      4'd2: return 17'd32768;
      4'd3: return 17'd21846;
      4'd4: return 17'd16384;
      4'd5: return 17'd13108;
      4'd6: return 17'd10923;
      4'd7: return 17'd9363;
      default: return 17'd8192;
    endcase
  endfunction

  // floor(value / banks) by the reciprocal, exact for every value below 13,107 and every bank
  // count up to eight, which covers positions and block sizes with room to spare
  function automatic logic [QUOTIENT_W-1:0] bank_quotient(logic [QUOTIENT_W-1:0] value,
                                                           logic [BANK_COUNT_W-1:0] banks);
    logic [QUOTIENT_W+RECIPROCAL_W-1:0] product;
    product = (QUOTIENT_W + RECIPROCAL_W)'(value) * (QUOTIENT_W + RECIPROCAL_W)'(bank_reciprocal(
        banks
    ));
    return QUOTIENT_W'(product >> 16);
  endfunction

endpackage
