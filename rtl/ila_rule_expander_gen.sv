`include "ila_assert.svh"

module ila_rule_expander_gen
  import ila_pkg::*;
  import ila_rule_expander_pkg::*;
#(
    parameter int unsigned RangeW = 16
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  reflected_i,
    input  chunk_e                chunk_i,
    input  logic   [  RangeW-1:0] lo_i,
    input  logic   [  RangeW-1:0] hi_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  string_valid_o,
    output logic   [2*RangeW-1:0] string_o
);

  localparam int unsigned LevelW = $clog2(RangeW);
  localparam int unsigned SumW = RangeW + 2;

  // node values are kept left-aligned to hold the top chunk in the top bits, and a child takes
  // the tail shifted up by one chunk
  typedef logic [RangeW-1:0] value_t;
  typedef logic [CHUNK_VALUE_W-1:0] chunk_t;

  typedef struct packed {
    node_kind_e kind;
    logic       mirror;
    logic       flip;
    value_t     lo;
    value_t     hi;
  } node_t;

  typedef struct packed {
    chunk_t lo;
    chunk_t hi;
  } interval_t;

  // work left at one level once its node is planned
  typedef struct packed {
    logic      leaf_pending;
    interval_t leaf;
    logic      child_pending;
    interval_t prefix;
    node_t     child;
  } plan_t;

  typedef struct packed {
    interval_t leaf;
    interval_t prefix;
    node_t     child;
  } plan_data_t;

  // classification of the top node, registered ahead of the plan
  typedef struct packed {
    chunk_t start_chunk;
    chunk_t end_chunk;
    logic   last;
    logic   start_zero;
    logic   end_full;
    logic   start_fits_end;
    logic   ends_meet;
    logic   partial_empty;
    logic   partial_none;
    logic   partial_fits;
    value_t start_tail;
    value_t end_tail;
    value_t tail_ones;
    value_t start_count;
    value_t mirror_end;
    value_t end_count;
  } class_t;

  gen_state_e state_q;
  gen_state_e state_d;
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;
  node_t top_q;
  node_t top_d;
  class_t class_q;
  class_t class_d;
  plan_data_t [RangeW-1:0] plan_q;
  logic [RangeW-1:0] leaf_pending_q;
  logic [RangeW-1:0] child_pending_q;
  plan_t plan_write;
  logic plan_we;
  logic [RangeW-1:0] leaf_pending_clear;
  logic [RangeW-1:0] child_pending_clear;
  value_t prefix_lo_q;
  value_t prefix_hi_q;
  logic prefix_we;
  interval_t prefix_write;
  logic string_valid_q;
  logic [2*RangeW-1:0] string_q;
  logic emit;
  interval_t emit_interval;
  logic finish_q;
  logic done_q;

  // chunk geometry
  chunk_t chunk_max;
  logic [LevelW-1:0] last_level;
  logic [LevelW-1:0] level_shift;
  value_t top_mask;
  value_t unit;
  value_t low_mask;
  value_t above_mask;
  value_t level_mask;
  value_t below_mask;

  always_comb begin
    unique case (chunk_i)
      CHUNK_2: begin
        chunk_max = chunk_t'(3);
        last_level = LevelW'(RangeW / 2 - 1);
        level_shift = level_q << 1;
        top_mask = {2'b11, {(RangeW - 2) {1'b0}}};
      end
      CHUNK_4: begin
        chunk_max = chunk_t'(15);
        last_level = LevelW'(RangeW / 4 - 1);
        level_shift = level_q << 2;
        top_mask = {4'b1111, {(RangeW - 4) {1'b0}}};
      end
      default: begin
        chunk_max = chunk_t'(1);
        last_level = LevelW'(RangeW - 1);
        level_shift = level_q;
        top_mask = {1'b1, {(RangeW - 1) {1'b0}}};
      end
    endcase
  end

  assign unit = value_t'(1) << level_shift;
  assign low_mask = unit - value_t'(1);
  assign above_mask = ~({RangeW{1'b1}} >> level_shift);
  assign level_mask = top_mask >> level_shift;
  assign below_mask = ~above_mask & ~level_mask;

  function automatic chunk_t top_chunk(value_t value, chunk_e chunk);
    unique case (chunk)
      CHUNK_2: return chunk_t'(value[RangeW-1-:2]);
      CHUNK_4: return chunk_t'(value[RangeW-1-:4]);
      default: return chunk_t'(value[RangeW-1]);
    endcase
  endfunction

  function automatic value_t next_level(value_t value, chunk_e chunk);
    unique case (chunk)
      CHUNK_2: return value << 2;
      CHUNK_4: return value << 4;
      default: return value << 1;
    endcase
  endfunction

  function automatic value_t spread(chunk_t value, chunk_e chunk);
    unique case (chunk)
      CHUNK_2: return {(RangeW / 2) {value[1:0]}};
      CHUNK_4: return {(RangeW / 4) {value[3:0]}};
      default: return {RangeW{value[0]}};
    endcase
  endfunction

  // classify
  always_comb begin
    value_t start_tail_level;
    value_t end_tail_level;
    value_t ones_level;
    logic [SumW-1:0] cover_sum;
    logic [SumW-1:0] partial_sum;
    value_t child_unit;

    start_tail_level = top_q.lo & ~top_mask;
    end_tail_level = top_q.hi & ~top_mask;
    ones_level = ~top_mask & ~low_mask;
    child_unit = next_level(unit, chunk_i);

    class_d.start_chunk = top_chunk(top_q.lo, chunk_i);
    class_d.end_chunk = top_chunk(top_q.hi, chunk_i);
    class_d.last = (level_q == last_level);
    class_d.start_zero = (start_tail_level == '0);
    class_d.end_full = (end_tail_level == ones_level);

    class_d.start_tail = next_level(start_tail_level, chunk_i);
    class_d.end_tail = next_level(end_tail_level, chunk_i);
    class_d.tail_ones = next_level(ones_level, chunk_i);

    // n1 <= n3 is ts + te + 1 >= T, the carry out of the child-aligned sum
    cover_sum = SumW'(class_d.start_tail) + SumW'(class_d.end_tail) + SumW'(child_unit);
    class_d.start_fits_end = cover_sum[RangeW];

    // n1 + n3 >= T is te + 1 >= ts
    class_d.ends_meet = (SumW'(class_d.end_tail) + SumW'(child_unit)) >= SumW'(class_d.start_tail);

    // partial encoding, lo holds k and hi holds t
    class_d.partial_empty = (top_q.lo > top_q.hi);
    class_d.partial_none = (top_q.lo == '0);
    partial_sum = SumW'(end_tail_level) + SumW'(unit) + SumW'(top_q.lo);
    class_d.partial_fits = partial_sum >= SumW'(top_q.hi & top_mask);

    class_d.start_count = value_t'(-class_d.start_tail);
    class_d.mirror_end = class_d.tail_ones ^ class_d.start_tail;
    class_d.end_count = class_d.end_tail + child_unit;
  end

  // plan the top node
  interval_t plan_leaf;
  interval_t plan_first;
  interval_t plan_second;
  node_t plan_first_node;
  node_t plan_second_node;
  logic plan_has_first;
  logic plan_has_leaf;
  logic plan_has_second;
  logic plan_retype;

  function automatic node_t make_node(node_kind_e kind, logic mirror, logic flip, value_t lo,
                                      value_t hi);
    node_t node;
    node.kind = kind;
    node.mirror = mirror;
    node.flip = flip;
    node.lo = lo;
    node.hi = hi;
    return node;
  endfunction

  always_comb begin
    chunk_t start_chunk;
    chunk_t end_chunk;
    chunk_t above_start;
    chunk_t below_end;
    logic   middle_exists;
    logic   odd;
    chunk_t inner_lo;
    chunk_t inner_hi;

    start_chunk = class_q.start_chunk;
    end_chunk = class_q.end_chunk;
    above_start = start_chunk + chunk_t'(1);
    below_end = end_chunk - chunk_t'(1);
    middle_exists = (end_chunk > above_start);
    odd = start_chunk[0] ^ end_chunk[0];
    inner_lo = class_q.start_zero ? start_chunk : above_start;
    inner_hi = class_q.end_full ? end_chunk : below_end;

    plan_has_first = 1'b0;
    plan_has_leaf = 1'b0;
    plan_has_second = 1'b0;
    plan_retype = 1'b0;
    plan_leaf = '{lo: start_chunk, hi: end_chunk};
    plan_first = '{lo: start_chunk, hi: start_chunk};
    plan_second = '{lo: end_chunk, hi: end_chunk};
    plan_first_node = make_node(top_q.kind, 1'b0, 1'b0, class_q.start_tail, class_q.end_tail);
    plan_second_node = make_node(top_q.kind, 1'b0, 1'b0, '0, class_q.end_tail);

    unique case (top_q.kind)
      NODE_D: begin
        if (class_q.last) begin
          plan_has_leaf = 1'b1;
        end else if (start_chunk == end_chunk) begin
          plan_has_first = 1'b1;
        end else begin
          plan_has_first = !class_q.start_zero;
          plan_first_node.hi = class_q.tail_ones;
          plan_has_leaf = (inner_lo <= inner_hi);
          plan_leaf = '{lo: inner_lo, hi: inner_hi};
          plan_has_second = !class_q.end_full;
        end
      end

      NODE_B: begin
        if (class_q.partial_empty) begin
          // nothing to cover
        end else if (class_q.partial_none) begin
          plan_retype = 1'b1;
        end else if (class_q.last) begin
          plan_has_leaf = 1'b1;
          plan_leaf = '{lo: '0, hi: end_chunk};
        end else if (start_chunk == end_chunk) begin
          plan_has_first = 1'b1;
          plan_first = '{lo: end_chunk, hi: end_chunk};
          plan_first_node =
              make_node(NODE_B, 1'b0, end_chunk[0], class_q.start_tail, class_q.end_tail);
        end else if (class_q.partial_fits) begin
          plan_has_first = 1'b1;
          plan_first = '{lo: '0, hi: end_chunk};
          plan_first_node = make_node(NODE_G, 1'b0, end_chunk[0], '0, class_q.end_tail);
        end else begin
          plan_retype = 1'b1;
        end
      end

      default: begin
        plan_first_node.flip  = start_chunk[0];
        plan_second_node.flip = end_chunk[0];
        if (class_q.last) begin
          plan_has_leaf = 1'b1;
        end else if (start_chunk == end_chunk) begin
          plan_has_first = 1'b1;
        end else if (class_q.start_zero && class_q.end_full) begin
          plan_has_leaf = 1'b1;
        end else if (class_q.start_zero) begin
          plan_has_leaf = 1'b1;
          plan_leaf = '{lo: start_chunk, hi: below_end};
          plan_has_second = 1'b1;
        end else if (class_q.end_full) begin
          plan_has_first = 1'b1;
          plan_first_node.hi = class_q.tail_ones;
          plan_has_leaf = 1'b1;
          plan_leaf = '{lo: above_start, hi: end_chunk};
        end else begin
          plan_has_first = 1'b1;
          plan_first_node.hi = class_q.tail_ones;
          plan_has_leaf = middle_exists;
          plan_leaf = '{lo: above_start, hi: below_end};
          plan_has_second = 1'b1;
          if (odd && class_q.start_fits_end) begin
            plan_first = '{lo: start_chunk, hi: end_chunk};
            plan_second_node =
                make_node(NODE_B, 1'b0, end_chunk[0], class_q.start_count, class_q.end_tail);
          end else if (odd) begin
            plan_first_node =
                make_node(NODE_B, 1'b1, start_chunk[0], class_q.end_count, class_q.mirror_end);
            plan_second = '{lo: start_chunk, hi: end_chunk};
          end else if (class_q.ends_meet) begin
            plan_has_leaf = 1'b0;
            plan_first = '{lo: start_chunk, hi: below_end};
            plan_second = '{lo: above_start, hi: end_chunk};
          end
        end
      end
    endcase
  end

  // intervals of this level are mirrored by the parent's odd chunk or by a U node
  function automatic interval_t reflect(interval_t interval, logic flip, chunk_t limit);
    interval_t out;
    out = interval;
    if (flip) begin
      out.lo = limit - interval.hi;
      out.hi = limit - interval.lo;
    end
    return out;
  endfunction

  logic [RangeW-1:0] pending;
  logic [RangeW-1:0] ancestor_pending;
  logic ancestor_found;
  logic [LevelW-1:0] ancestor;
  logic level_flip;
  plan_t top_plan;

  assign level_flip = top_q.flip ^ top_q.mirror;

  always_comb begin
    top_plan.leaf_pending = leaf_pending_q[level_q];
    top_plan.child_pending = child_pending_q[level_q];
    top_plan.leaf = plan_q[level_q].leaf;
    top_plan.prefix = plan_q[level_q].prefix;
    top_plan.child = plan_q[level_q].child;
  end

  always_comb begin
    for (int unsigned i = 0; i < RangeW; i++) begin
      pending[i] = leaf_pending_q[i] | child_pending_q[i];
      ancestor_pending[i] = pending[i] && (i < 32'(level_q));
    end
    ancestor_found = |ancestor_pending;
    ancestor = '0;
    for (int unsigned i = 0; i < RangeW; i++) begin
      if (ancestor_pending[i]) ancestor = LevelW'(i);
    end
  end

  // walk
  always_comb begin
    logic finish;
    state_d = state_q;
    level_d = level_q;
    top_d = top_q;
    plan_we = 1'b0;
    plan_write = '0;
    leaf_pending_clear = '0;
    child_pending_clear = '0;
    prefix_we = 1'b0;
    prefix_write = '0;
    emit = 1'b0;
    emit_interval = '0;
    finish = 1'b0;

    unique case (state_q)
      GEN_IDLE: begin
        if (start_i) begin
          state_d = GEN_CLASSIFY;
          level_d = '0;
          top_d   = make_node(reflected_i ? NODE_G : NODE_D, 1'b0, 1'b0, lo_i, hi_i);
        end
      end

      GEN_CLASSIFY: begin
        state_d = GEN_PLAN;
      end

      GEN_PLAN: begin
        if (plan_retype) begin
          top_d   = make_node(NODE_G, top_q.mirror, top_q.flip, '0, top_q.hi);
          state_d = GEN_CLASSIFY;
        end else begin
          plan_we = 1'b1;
          plan_write.leaf_pending = plan_has_leaf && plan_has_first;
          plan_write.leaf = reflect(plan_leaf, level_flip, chunk_max);
          plan_write.child_pending = plan_has_second;
          plan_write.prefix = reflect(plan_second, level_flip, chunk_max);
          plan_write.child = plan_second_node;
          if (plan_has_first) begin
            prefix_we = 1'b1;
            prefix_write = reflect(plan_first, level_flip, chunk_max);
            top_d = plan_first_node;
            level_d = level_q + LevelW'(1);
            state_d = GEN_CLASSIFY;
          end else begin
            if (plan_has_leaf) begin
              emit = 1'b1;
              emit_interval = reflect(plan_leaf, level_flip, chunk_max);
            end
            if (plan_has_second) begin
              state_d = GEN_ACT;
            end else begin
              finish = 1'b1;
            end
          end
        end
      end

      default: begin
        if (top_plan.leaf_pending) begin
          emit = 1'b1;
          emit_interval = top_plan.leaf;
          leaf_pending_clear[level_q] = 1'b1;
          finish = !top_plan.child_pending;
        end else begin
          child_pending_clear[level_q] = 1'b1;
          prefix_we = 1'b1;
          prefix_write = top_plan.prefix;
          top_d = top_plan.child;
          level_d = level_q + LevelW'(1);
          state_d = GEN_CLASSIFY;
        end
      end
    endcase

    // return to the nearest level with work left, or end the walk
    if (finish) begin
      if (ancestor_found) begin
        level_d = ancestor;
        state_d = GEN_ACT;
      end else begin
        state_d = GEN_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GEN_IDLE;
      level_q <= '0;
      finish_q <= 1'b0;
      done_q <= 1'b0;
      string_valid_q <= 1'b0;
      leaf_pending_q <= '0;
      child_pending_q <= '0;
    end else begin
      state_q <= state_d;
      level_q <= level_d;
      finish_q <= (state_q != GEN_IDLE) && (state_d == GEN_IDLE);
      done_q <= finish_q;
      string_valid_q <= emit;
      for (int unsigned i = 0; i < RangeW; i++) begin
        if (plan_we && (32'(level_q) == i)) begin
          leaf_pending_q[i]  <= plan_write.leaf_pending;
          child_pending_q[i] <= plan_write.child_pending;
        end else begin
          if (leaf_pending_clear[i]) leaf_pending_q[i] <= 1'b0;
          if (child_pending_clear[i]) child_pending_q[i] <= 1'b0;
        end
      end
    end
  end

  // datapath, qualified by the control flops above
  always_ff @(posedge clk_i) begin
    top_q   <= top_d;
    class_q <= class_d;
    if (plan_we) begin
      plan_q[level_q].leaf   <= plan_write.leaf;
      plan_q[level_q].prefix <= plan_write.prefix;
      plan_q[level_q].child  <= plan_write.child;
    end
    if (prefix_we) begin
      prefix_lo_q <= (prefix_lo_q & ~level_mask) | (spread(prefix_write.lo, chunk_i) & level_mask);
      prefix_hi_q <= (prefix_hi_q & ~level_mask) | (spread(prefix_write.hi, chunk_i) & level_mask);
    end
    if (emit) begin
      string_q <= {
        (prefix_lo_q & above_mask) | (spread(emit_interval.lo, chunk_i) & level_mask),
        (prefix_hi_q & above_mask) | (spread(emit_interval.hi, chunk_i) & level_mask) | below_mask
      };
    end
  end

  assign busy_o = (state_q != GEN_IDLE) || finish_q || done_q;
  assign done_o = done_q;
  assign string_valid_o = string_valid_q;
  assign string_o = string_q;

  // checks
  `ILA_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `ILA_ASSERT(a_level_in_range, busy_o |-> level_q <= last_level, clk_i, rst_ni)
  `ILA_ASSERT(a_no_start_while_busy, busy_o |-> !start_i, clk_i, rst_ni)
  `ILA_ASSERT(a_act_has_work, state_q == GEN_ACT |-> pending[level_q], clk_i, rst_ni)
  `ILA_ASSERT(
      a_push_below_last,
      (state_q != GEN_IDLE) && (state_d == GEN_CLASSIFY) && (level_d != level_q) |-> level_q < last_level,
      clk_i, rst_ni)
  `ILA_ASSERT_KNOWN(a_string_known, string_valid_o ? string_o : '0, clk_i, rst_ni)

endmodule
