module tb_update_engine;

  import ila_pkg::*;
  import ila_update_engine_pkg::*;

  localparam int unsigned TOTAL_CYCLES = 40_000_000;
  localparam int unsigned STALL_CYCLES = 400_000;
  localparam int unsigned FUNC_SEED = 7;
  localparam int unsigned CHURN_FILL = 6144;
  localparam int unsigned CYCLE_TARGET = 450;
  localparam int FREE = -1;

  typedef struct {
    entry_range_t set;
    entry_range_t clr;
    int           writes;
    bit           last;
    int           serial;
    int           command;
  } exp_commit_t;

  typedef struct {
    int index;
    int serial;
    int part;
  } exp_write_t;

  typedef struct {
    int serial;
    int count;
  } rule_feed_t;

  // how the reference placed an insert
  typedef enum {
    PLACED_ANCHOR,
    PLACED_LOW,
    PLACED_HIGH,
    PLACED_UP,
    PLACED_TIE,
    PLACED_DOWN,
    PLACED_UP_NO_ROOM
  } placed_e;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  logic hdr_valid = 1'b0;
  logic hdr_ready;
  rule_hdr_t hdr = '0;
  logic entry_valid = 1'b0;
  logic entry_ready;
  tern_t entry = '0;
  logic entry_last = 1'b0;
  logic hdr_accept;
  logic write_valid;
  logic write_ready = 1'b0;
  entry_write_t write_data;
  logic commit_valid;
  logic commit_ready = 1'b0;
  commit_t commit_data;
  logic cpl_valid;
  logic cpl_ready = 1'b0;
  cpl_t cpl_data;
  logic [NUM_BANKS-1:0] bank_has_rule;
  logic [ENTRY_W:0] occupied;

  always #1 clk_i = ~clk_i;

  ila_update_engine u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hdr_valid_i    (hdr_valid),
      .hdr_ready_o    (hdr_ready),
      .hdr_accept_o   (hdr_accept),
      .hdr_i          (hdr),
      .entry_valid_i  (entry_valid),
      .entry_ready_o  (entry_ready),
      .entry_i        (entry),
      .entry_last_i   (entry_last),
      .write_valid_o  (write_valid),
      .write_ready_i  (write_ready),
      .write_o        (write_data),
      .commit_valid_o (commit_valid),
      .commit_ready_i (commit_ready),
      .commit_o       (commit_data),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl_data),
      .bank_has_rule_o(bank_has_rule),
      .occupied_o     (occupied)
  );

  // patterns and actions, unique per rule instance
  function automatic logic [63:0] mix(input logic [63:0] seed);
    logic [63:0] x;
    x = seed + 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  function automatic tern_t gen_pattern(input int serial, input int part);
    tern_t pattern;
    for (int word = 0; word < KEY_W / 64; word++) begin
      pattern.value[word*64+:64] = mix({16'(word), 16'(part), 32'(serial)});
      pattern.care[word*64+:64]  = mix({16'(word + 8), 16'(part), 32'(serial)});
    end
    pattern.value[31:0]  = 32'(serial);
    pattern.value[47:32] = 16'(part);
    return pattern;
  endfunction

  function automatic logic [ACTION_W-1:0] gen_action(input int serial);
    return mix({32'hAC71_0000, 32'(serial)});
  endfunction

  // reference layout
  bit ref_present[NUM_ENTRIES];
  int ref_base[NUM_ENTRIES];
  int ref_count[NUM_ENTRIES];
  int ref_serial[NUM_ENTRIES];
  int ref_first_bank[NUM_ENTRIES];
  int ref_last_bank[NUM_ENTRIES];
  int cell_serial[NUM_ENTRIES];
  int cell_part[NUM_ENTRIES];
  int serial_rule[int];
  int serial_count[int];
  bit serial_committed[int];
  int next_serial = 1;

  exp_commit_t exp_commits[$];
  int exp_cpl_command[$];
  bit exp_cpl_commits[$];
  exp_write_t exp_writes[$];
  cpl_t exp_cpls[$];
  rule_feed_t feed[$];

  // shadow of the TCAM as the arbiter would apply it
  bit shadow_valid[NUM_ENTRIES];
  tern_t shadow_pattern[NUM_ENTRIES];
  logic [ACTION_W-1:0] shadow_action[NUM_ENTRIES];
  entry_write_t seen_writes[$];

  // run statistics
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int commands_done = 0;
  int write_count = 0;
  int checks_done = 0;
  int chains_up = 0;
  int chains_down = 0;
  int longest_chain = 0;
  int edge_chains = 0;
  int full_count = 0;
  int exists_count = 0;
  int missing_count = 0;
  bit perf_mode = 1'b0;
  placed_e last_placed = PLACED_ANCHOR;
  int placed_count[placed_e];
  int both_chains = 0;
  int stat_inserts = 0;
  int stat_deletes = 0;
  longint stat_moves = 0;
  longint stat_new = 0;

  string last_command = "none";
  bit trace = 1'b0;
  bit rate_check = 1'b0;
  int churn_commands = 1000;

  function automatic void fail(input string text);
    $display("FAIL update_engine cycle %0d, last command %s: %s", cycle, last_command, text);
    $fatal(1, text);
  endfunction

  function automatic int region_free(input int first_bank, input int last_bank, input int from,
                                     input int upto);
    int total = 0;
    for (int index = from; index <= upto; index++) begin
      if (index >= first_bank * BANK_ENTRIES && index < (last_bank + 1) * BANK_ENTRIES
          && cell_serial[index] == FREE) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic int find_rule(input int from, input int step, input int lo, input int hi);
    for (int rule = from; rule >= lo && rule <= hi; rule += step) begin
      if (ref_present[rule]) return rule;
    end
    return -1;
  endfunction

  function automatic cpl_t make_cpl(input rule_hdr_t command, input status_e status,
                                    input int entries, input bit fields, input int moves);
    cpl_t value;
    value = '0;
    value.opcode = command.raw_opcode;
    value.status = status;
    value.profile = command.profile;
    value.rule = command.rule;
    value.entries = 16'(entries);
    value.moves = 16'(moves);
    if (fields) value.field_count = command.field_count;
    return value;
  endfunction

  function automatic entry_range_t make_range(input bit valid, input int lo, input int hi);
    entry_range_t range;
    range.valid = valid;
    range.lo = ENTRY_W'(valid ? lo : 0);
    range.hi = ENTRY_W'(valid ? hi : 0);
    return range;
  endfunction

  // one block of a chain, as the specification places its copies
  function automatic void model_move(input int rule, input int shift, inout int moves);
    int count = ref_count[rule];
    int base = ref_base[rule];
    int distance = (shift < 0) ? -shift : shift;
    int new_base = base + shift;
    int src_lo;
    int writes;
    int copy_serial[$];
    int copy_part[$];
    int copy_dst[$];
    exp_commit_t change;
    if (distance >= count) begin
      for (int part = 0; part < count; part++) begin
        copy_dst.push_back(new_base + part);
        copy_serial.push_back(cell_serial[base+part]);
        copy_part.push_back(cell_part[base+part]);
      end
      src_lo = base;
      writes = count;
    end else if (shift > 0) begin
      for (int part = 0; part < distance; part++) begin
        copy_dst.push_back(base + count + part);
        copy_serial.push_back(cell_serial[base+part]);
        copy_part.push_back(cell_part[base+part]);
      end
      src_lo = base;
      writes = distance;
    end else begin
      for (int part = count - distance; part < count; part++) begin
        copy_dst.push_back(base + part - count);
        copy_serial.push_back(cell_serial[base+part]);
        copy_part.push_back(cell_part[base+part]);
      end
      src_lo = base + count - distance;
      writes = distance;
    end
    for (int index = src_lo; index < src_lo + writes; index++) begin
      cell_serial[index] = FREE;
    end
    foreach (copy_dst[item]) begin
      if (cell_serial[copy_dst[item]] != FREE) fail("reference copies onto a used entry");
      cell_serial[copy_dst[item]] = copy_serial[item];
      cell_part[copy_dst[item]]   = copy_part[item];
      exp_writes.push_back('{copy_dst[item], copy_serial[item], copy_part[item]});
    end
    for (int index = new_base; index < new_base + count; index++) begin
      if (cell_serial[index] != ref_serial[rule]) fail("reference move broke a block");
    end
    change.set = make_range(1'b1, new_base, new_base + count - 1);
    change.clr = make_range(1'b1, src_lo, src_lo + writes - 1);
    change.writes = writes;
    change.last = 1'b0;
    change.serial = ref_serial[rule];
    change.command = command_number;
    exp_commits.push_back(change);
    ref_base[rule] = new_base;
    moves += writes;
  endfunction

  // blocks moved away from the gap by a split, and their writes, without changing the layout
  function automatic int plan_chain(input int first, input int step, input int distance,
                                    input int lo, input int hi, ref int rules[$], ref int shift[$],
                                    ref bit reaches_edge);
    int block = first;
    int cost = 0;
    rules.delete();
    shift.delete();
    reaches_edge = 1'b0;
    while (distance > 0) begin
      int neighbour;
      int room;
      if (block < 0) fail("reference chain ran out of blocks");
      rules.push_back(block);
      shift.push_back(distance);
      cost += (distance < ref_count[block]) ? distance : ref_count[block];
      neighbour = find_rule(block + step, step, lo, hi);
      if (step > 0) begin
        room = ((neighbour >= 0) ? ref_base[neighbour] : hi + 1) - (ref_base[block] + ref_count[block]);
      end else begin
        room = ref_base[block] - ((neighbour >= 0) ? ref_base[neighbour] + ref_count[neighbour] : lo);
      end
      distance = (distance > room) ? distance - room : 0;
      if (neighbour < 0 && distance == 0) reaches_edge = 1'b1;
      block = neighbour;
    end
    return cost;
  endfunction

  function automatic void model_insert(input rule_hdr_t command, input int serial);
    int lo = int'(command.first_bank) * BANK_ENTRIES;
    int hi = (int'(command.last_bank) + 1) * BANK_ENTRIES - 1;
    int rule = int'(command.rule);
    int count = int'(command.entries);
    int prev;
    int next;
    int gap_lo;
    int gap_hi;
    int gap;
    int place;
    int moves = 0;
    exp_commit_t change;
    if (ref_present[rule]) begin
      exp_cpls.push_back(make_cpl(command, ST_EXISTS, count, 1'b1, 0));
      exists_count++;
      return;
    end
    if (count > region_free(command.first_bank, command.last_bank, lo, hi)) begin
      exp_cpls.push_back(make_cpl(command, ST_FULL, count, 1'b1, 0));
      full_count++;
      return;
    end
    prev = find_rule(rule - 1, -1, lo, hi);
    next = find_rule(rule + 1, 1, lo, hi);
    gap_lo = (prev >= 0) ? ref_base[prev] + ref_count[prev] : lo;
    gap_hi = (next >= 0) ? ref_base[next] - 1 : hi;
    gap = gap_hi - gap_lo + 1;
    if (gap >= count) begin
      // first entry n - floor(C/2), raised or lowered into the gap
      place = rule - count / 2;
      last_placed = PLACED_ANCHOR;
      if (place < gap_lo) begin
        place = gap_lo;
        last_placed = PLACED_LOW;
      end else if (place > gap_hi - (count - 1)) begin
        place = gap_hi - (count - 1);
        last_placed = PLACED_HIGH;
      end
    end else begin
      int shortfall = count - gap;
      int free_up = region_free(command.first_bank, command.last_bank, gap_hi + 1, hi);
      int free_down = region_free(command.first_bank, command.last_bank, lo, gap_lo - 1);
      int up_rules[$];
      int up_shift[$];
      int down_rules[$];
      int down_shift[$];
      int take_up = (shortfall < free_up) ? shortfall : free_up;
      int take_down = shortfall - take_up;
      bit up_edge;
      bit down_edge;
      int cost;
      cost = plan_chain(next, 1, take_up, lo, hi, up_rules, up_shift, up_edge) +
          plan_chain(prev, -1, take_down, lo, hi, down_rules, down_shift, down_edge);
      last_placed = PLACED_UP_NO_ROOM;
      if (free_down >= shortfall) begin
        int other_rules[$];
        int other_shift[$];
        bit other_edge;
        int other_cost = plan_chain(
            prev, -1, shortfall, lo, hi, other_rules, other_shift, other_edge
        );
        last_placed = (other_cost == cost) ? PLACED_TIE : PLACED_UP;
        if (other_cost < cost) begin
          last_placed = PLACED_DOWN;
          take_up = 0;
          take_down = shortfall;
          up_rules.delete();
          up_shift.delete();
          down_rules = other_rules;
          down_shift = other_shift;
          up_edge = 1'b0;
          down_edge = other_edge;
        end
      end
      edge_chains += int'(up_edge) + int'(down_edge);
      if (take_up != 0 && take_down != 0) both_chains++;
      if (up_rules.size() > 0) chains_up++;
      if (down_rules.size() > 0) chains_down++;
      if (up_rules.size() > longest_chain) longest_chain = up_rules.size();
      if (down_rules.size() > longest_chain) longest_chain = down_rules.size();
      // farthest block first, the upper chain before the lower
      for (int item = up_rules.size() - 1; item >= 0; item--) begin
        model_move(up_rules[item], up_shift[item], moves);
      end
      for (int item = down_rules.size() - 1; item >= 0; item--) begin
        model_move(down_rules[item], -down_shift[item], moves);
      end
      place = gap_lo - take_down;
    end
    placed_count[last_placed]++;
    if (place < lo || place + count - 1 > hi) fail("reference placed a rule outside its region");
    for (int part = 0; part < count; part++) begin
      if (cell_serial[place+part] != FREE) fail("reference places onto a used entry");
      cell_serial[place+part] = serial;
      cell_part[place+part]   = part;
      exp_writes.push_back('{place + part, serial, part});
    end
    change.set = make_range(1'b1, place, place + count - 1);
    change.clr = make_range(1'b0, 0, 0);
    change.writes = count;
    change.last = 1'b1;
    change.serial = serial;
    change.command = command_number;
    exp_commits.push_back(change);
    ref_present[rule] = 1'b1;
    ref_base[rule] = place;
    ref_count[rule] = count;
    ref_serial[rule] = serial;
    ref_first_bank[rule] = int'(command.first_bank);
    ref_last_bank[rule] = int'(command.last_bank);
    serial_rule[serial] = rule;
    serial_count[serial] = count;
    exp_cpls.push_back(make_cpl(command, ST_OK, count, 1'b1, moves));
    feed.push_back('{serial, count});
    stat_inserts++;
    stat_moves += moves;
    stat_new += count;
  endfunction

  function automatic void model_delete(input rule_hdr_t command);
    int rule = int'(command.rule);
    exp_commit_t change;
    if (!ref_present[rule]) begin
      exp_cpls.push_back(make_cpl(command, ST_NOT_FOUND, 0, 1'b0, 0));
      missing_count++;
      return;
    end
    for (int index = ref_base[rule]; index < ref_base[rule] + ref_count[rule]; index++) begin
      cell_serial[index] = FREE;
    end
    change.set = make_range(1'b0, 0, 0);
    change.clr = make_range(1'b1, ref_base[rule], ref_base[rule] + ref_count[rule] - 1);
    change.writes = 0;
    change.last = 1'b1;
    change.serial = ref_serial[rule];
    change.command = command_number;
    exp_commits.push_back(change);
    ref_present[rule] = 1'b0;
    exp_cpls.push_back(make_cpl(command, ST_OK, ref_count[rule], 1'b0, 0));
    stat_deletes++;
  endfunction

  // Expected results from the Python model, by command number, for the cases that carry them.
  typedef struct {
    status_e status;
    int      entries;
    int      moves;
    int      base;
  } model_result_t;

  int command_number = 0;
  bit cpl_hold = 1'b0;
  longint hdr_cycle[int];
  longint commit_cycle[int];
  int committed_command = -1;
  int committed_base[int];
  model_result_t model_results[int];
  bit tight = 1'b0;
  bit accept_seen;
  int model_checks = 0;

  // command issue, the reference runs as the header is taken
  task automatic issue(input opcode_e opcode, input logic [3:0] raw_opcode, input status_e status,
                       input int profile, input int first_bank, input int last_bank, input int rule,
                       input int entries);
    rule_hdr_t command;
    int serial = 0;
    int transfers;
    command = '0;
    command.opcode = opcode;
    command.raw_opcode = raw_opcode;
    command.status = status;
    command.profile = PROFILE_W'(profile);
    command.rule = RULE_W'(rule);
    command.entries = 16'(entries);
    command.field_count[0] = 8'($urandom_range(1, 15));
    command.field_count[1] = 8'($urandom_range(1, 15));
    command.field_count[2] = 8'd1;
    command.first_bank = BANK_SEL_W'(first_bank);
    command.last_bank = BANK_SEL_W'(last_bank);
    if (opcode == OP_INSERT && status == ST_OK) begin
      serial = next_serial++;
      command.action = gen_action(serial);
    end
    // drive and sample at the falling edge, the transfer happens at the next rising edge
    @(negedge clk_i);
    if (!perf_mode && !tight) begin
      repeat ($urandom_range(0, 3)) @(negedge clk_i);
    end
    // the expander counts an insert only into a free buffer bank
    if (opcode == OP_INSERT && status == ST_OK) begin
      while (feed.size() >= 2) @(negedge clk_i);
    end
    hdr = command;
    hdr_valid = 1'b1;
    transfers = hdr_transfers;
    do @(negedge clk_i); while (hdr_transfers == transfers);
    hdr_valid = 1'b0;
    accept_seen = hdr_accept_taken;
    if (tight) hdr_cycle[command_number] = longint'(cycle);
    if (trace)
      $display(
          "%0d header opcode %0d status %0d rule %0d entries %0d",
          cycle,
          raw_opcode,
          status,
          rule,
          entries
      );
    last_command = $sformatf(
        "opcode %0d status %0d rule %0d entries %0d banks %0d-%0d",
        raw_opcode,
        status,
        rule,
        entries,
        first_bank,
        last_bank
    );
    begin
      int commits_before;
      int feed_before;
      commits_before = exp_commits.size();
      feed_before = feed.size();
      if (status != ST_OK) begin
        exp_cpls.push_back(make_cpl(command, status, entries, 1'b1, 0));
      end else if (opcode == OP_INSERT) begin
        model_insert(command, serial);
        if (accept_seen != (feed.size() != feed_before)) begin
          fail($sformatf("hdr_accept_o %0d for an insert the reference %s", accept_seen,
                         accept_seen ? "refuses" : "takes"));
        end
      end else begin
        model_delete(command);
      end
      exp_cpl_command.push_back(command_number);
      exp_cpl_commits.push_back(exp_commits.size() != commits_before);
      command_number++;
    end
  endtask

  task automatic insert(input int profile, input int first_bank, input int last_bank,
                        input int rule, input int entries);
    issue(OP_INSERT, 4'd1, ST_OK, profile, first_bank, last_bank, rule, entries);
  endtask

  task automatic delete_rule(input int profile, input int first_bank, input int last_bank,
                             input int rule);
    issue(OP_DELETE, 4'd2, ST_OK, profile, first_bank, last_bank, rule, 0);
  endtask

  // the structures are compared with the reference once every command has completed
  task automatic drain();
    while (exp_cpls.size() != 0 || exp_commits.size() != 0 || feed.size() != 0) begin
      @(posedge clk_i);
    end
    repeat (4) @(posedge clk_i);
    @(negedge clk_i);
    check_tables();
  endtask

  // expander, entries of accepted inserts in order
  int feed_part = 0;
  int entry_gap = 0;
  always @(posedge clk_i) begin
    if (entry_valid && entry_ready) begin
      if (feed.size() == 0) fail("entry taken with no rule pending");
      feed_part++;
      if (feed_part == feed[0].count) begin
        void'(feed.pop_front());
        feed_part = 0;
      end
    end
    // gaps in the entry stream, also while the engine waits for the next entry
    if (entry_valid && entry_ready && !perf_mode && $urandom_range(0, 7) == 0) begin
      entry_gap = $urandom_range(1, 30);
    end else if (entry_gap != 0) begin
      entry_gap--;
    end
    if (feed.size() != 0 && (entry_valid && !entry_ready || perf_mode || entry_gap == 0 && $urandom_range(
            0, 3
        ) != 0)) begin
      entry_valid <= 1'b1;
      entry <= gen_pattern(feed[0].serial, feed_part);
      entry_last <= (feed_part == feed[0].count - 1);
    end else begin
      entry_valid <= 1'b0;
    end
  end

  // header transfers, seen with the values before the clock edge
  int hdr_transfers = 0;
  bit hdr_accept_taken;
  always @(posedge clk_i) begin
    if (rst_ni && hdr_valid && hdr_ready) begin
      hdr_accept_taken = hdr_accept;
      hdr_transfers++;
    end
  end

  // arbiter write slots, commit stalls and the completion port
  longint last_write = -1000;
  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > TOTAL_CYCLES) fail("watchdog, run too long");
    if (cycle - last_progress > STALL_CYCLES) fail("watchdog, no completion");
    if (write_valid && write_ready) begin
      last_write = longint'(cycle);
    end
    write_ready <= (longint'(cycle) + 1 - last_write >= WRITE_SPACING)
                   && (perf_mode || $urandom_range(
        0, 4
    ) != 0);
    commit_ready <= perf_mode || ($urandom_range(0, 3) != 0);
    cpl_ready <= !cpl_hold && (perf_mode || ($urandom_range(0, 2) != 0));
  end

  // writes land in the shadow, never on a committed entry
  always @(posedge clk_i) begin
    if (rst_ni && write_valid && write_ready) begin
      int index;
      index = int'(write_data.index);
      if (shadow_valid[index]) fail($sformatf("write to committed entry %0d", index));
      shadow_pattern[index] = write_data.pattern;
      shadow_action[index]  = write_data.action;
      seen_writes.push_back(write_data);
      write_count++;
    end
  end


  always @(posedge clk_i) begin
    if (rst_ni && commit_valid && commit_ready) begin
      exp_commit_t change;
      exp_write_t  want;
      if (trace) $display("%0d commit %p", cycle, commit_data);
      if (exp_commits.size() == 0) fail("commit change not expected");
      change = exp_commits.pop_front();
      if (commit_data.set.valid != change.set.valid || commit_data.clr.valid != change.clr.valid
          || (change.set.valid && (commit_data.set.lo != change.set.lo
                                   || commit_data.set.hi != change.set.hi))
          || (change.clr.valid && (commit_data.clr.lo != change.clr.lo
                                   || commit_data.clr.hi != change.clr.hi))) begin
        fail($sformatf(
             "commit set %0d:%0d-%0d clr %0d:%0d-%0d, expected set %0d:%0d-%0d clr %0d:%0d-%0d",
             commit_data.set.valid,
             commit_data.set.lo,
             commit_data.set.hi,
             commit_data.clr.valid,
             commit_data.clr.lo,
             commit_data.clr.hi,
             change.set.valid,
             change.set.lo,
             change.set.hi,
             change.clr.valid,
             change.clr.lo,
             change.clr.hi
             ));
      end
      if (seen_writes.size() != change.writes) begin
        fail($sformatf(
             "%0d writes before a commit change, expected %0d", seen_writes.size(), change.writes));
      end
      for (int outer = 1; outer < seen_writes.size(); outer++) begin
        for (
            int inner = outer;
            inner > 0 && seen_writes[inner-1].index > seen_writes[inner].index;
            inner--
        ) begin
          entry_write_t swap;
          swap = seen_writes[inner];
          seen_writes[inner] = seen_writes[inner-1];
          seen_writes[inner-1] = swap;
        end
      end
      for (int item = 0; item < change.writes; item++) begin
        want = exp_writes.pop_front();
        if (int'(seen_writes[item].index) != want.index || seen_writes[item].pattern != gen_pattern(
                want.serial, want.part
            ) || seen_writes[item].action != gen_action(
                want.serial
            )) begin
          fail($sformatf(
               "write at %0d does not match rule %0d entry %0d at %0d",
               seen_writes[item].index,
               want.serial,
               want.part,
               want.index
               ));
        end
      end
      seen_writes.delete();
      // clear before set
      if (commit_data.clr.valid) begin
        for (int index = commit_data.clr.lo; index <= commit_data.clr.hi; index++) begin
          shadow_valid[index] = 1'b0;
        end
      end
      if (commit_data.set.valid) begin
        for (int index = commit_data.set.lo; index <= commit_data.set.hi; index++) begin
          shadow_valid[index] = 1'b1;
        end
      end
      if (change.last && change.set.valid) serial_committed[change.serial] = 1'b1;
      if (change.last && !change.set.valid) serial_committed.delete(change.serial);
      check_atomic();
      if (change.last) begin
        if (change.command <= committed_command) fail("commit changes out of command order");
        committed_command = change.command;
        if (tight) commit_cycle[change.command] = longint'(cycle);
        if (change.set.valid) committed_base[change.command] = int'(commit_data.set.lo);
      end
    end
  end

  // committed entries form whole blocks of live rules
  function automatic void check_atomic();
    int runs = 0;
    int index = 0;
    bit seen_serial[int];
    while (index < NUM_ENTRIES) begin
      if (!shadow_valid[index]) begin
        index++;
      end else begin
        int serial = int'(shadow_pattern[index].value[31:0]);
        int length;
        bit parts[];
        if (!serial_count.exists(serial)) fail($sformatf("entry %0d holds no known rule", index));
        if (seen_serial.exists(serial)) fail($sformatf("rule %0d is split", serial));
        if (!serial_committed.exists(serial)) begin
          fail($sformatf("entry %0d of rule instance %0d is committed but not live", index, serial
               ));
        end
        seen_serial[serial] = 1'b1;
        length = serial_count[serial];
        parts = new[length];
        for (int offset = 0; offset < length; offset++) begin
          int part;
          if (index + offset >= NUM_ENTRIES || !shadow_valid[index + offset]
              || int'(shadow_pattern[index + offset].value[31:0]) != serial) begin
            fail($sformatf("rule instance %0d is committed in part at %0d", serial, index));
          end
          part = int'(shadow_pattern[index+offset].value[47:32]);
          if (part >= length || parts[part])
            fail($sformatf("rule instance %0d repeats an entry", serial));
          parts[part] = 1'b1;
          if (shadow_pattern[index+offset] != gen_pattern(
                  serial, part
              ) || shadow_action[index+offset] != gen_action(
                  serial
              )) begin
            fail($sformatf("entry %0d is corrupt", index + offset));
          end
        end
        runs++;
        index += length;
      end
    end
    if (runs != serial_committed.size()) begin
      fail($sformatf("%0d committed blocks for %0d live rules", runs, serial_committed.size()));
    end
    checks_done++;
  endfunction

  // completions
  always @(posedge clk_i) begin
    if (rst_ni && cpl_valid && cpl_ready) begin
      cpl_t want;
      int command;
      bit has_commit;
      if (trace) $display("%0d cpl %032h", cycle, cpl_data);
      if (exp_cpls.size() == 0) fail("completion not expected");
      want = exp_cpls.pop_front();
      command = exp_cpl_command.pop_front();
      has_commit = exp_cpl_commits.pop_front();
      if (cpl_data != want) begin
        fail($sformatf("completion %032h, expected %032h", cpl_data, want));
      end
      if (has_commit && committed_command < command) fail("completion before its commit change");
      if (model_results.exists(command)) begin
        model_result_t result;
        result = model_results[command];
        if (cpl_data.status != result.status || int'(cpl_data.entries) != result.entries
            || int'(cpl_data.moves) != result.moves) begin
          fail($sformatf("command %0d completed with status %0d, %0d entries, %0d moves, the model gives %0d, %0d, %0d",
                         command, cpl_data.status, cpl_data.entries, cpl_data.moves,
                         result.status, result.entries, result.moves));
        end
        if (result.status == ST_OK && cpl_data.opcode == 4'(OP_INSERT)
            && committed_base[command] != result.base) begin
          fail($sformatf("command %0d placed at %0d, the model places it at %0d", command,
                         committed_base[command], result.base));
        end
        model_results.delete(command);
        model_checks++;
      end
      committed_base.delete(command);
      commands_done++;
      last_progress = cycle;
    end
  end


  function automatic void check_tables();
    int used = 0;
    logic [NUM_BANKS-1:0] banks = '0;
    int bank_free[NUM_BANKS];
    int last_end[NUM_BANKS];
    int last_first = -1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free[bank] = BANK_ENTRIES;
    end
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      bit busy = (cell_serial[index] != FREE);
      if (u_dut.u_rule_map.bits_q[index/64][index%64] != ref_present[index]) begin
        fail($sformatf("rule map bit %0d", index));
      end
      if (shadow_valid[index] != busy) fail($sformatf("committed state of entry %0d", index));
      if (busy) begin
        logic [RULE_W-1:0] owner = RULE_W'(serial_rule[cell_serial[index]]);
        used++;
        bank_free[index/BANK_ENTRIES]--;
        if (u_dut.u_write_stage.u_mirror.g_flops.words_q[index] != {owner, gen_action(
                cell_serial[index]
            ), gen_pattern(
                cell_serial[index], cell_part[index]
            )}) begin
          fail($sformatf("mirror entry %0d", index));
        end
        if (shadow_pattern[index] != gen_pattern(cell_serial[index], cell_part[index])) begin
          fail($sformatf("entry %0d holds the wrong pattern", index));
        end
      end
      if (ref_present[index]) begin
        int rule_bank = index / BANK_ENTRIES;
        banks[rule_bank] = 1'b1;
        if (u_dut.u_rule_table.g_flops.words_q[index] != {ENTRY_W'(ref_base[index]),
                                                  (ENTRY_W+1)'(ref_count[index])}) begin
          fail($sformatf("rule table entry %0d", index));
        end
        // neighbours in the region, as the link memories hold them
        begin
          int lo = ref_first_bank[index] * BANK_ENTRIES;
          int hi = (ref_last_bank[index] + 1) * BANK_ENTRIES - 1;
          int above = find_rule(index + 1, 1, lo, hi);
          int below = find_rule(index - 1, -1, lo, hi);
          if (u_dut.u_links.u_next.g_flops.words_q[index] != {above >= 0, RULE_W'((above >= 0) ? above : 0)}
              && !(above < 0 && !u_dut.u_links.u_next.g_flops.words_q[index][RULE_W])) begin
            fail($sformatf("next link of rule %0d", index));
          end
          if (u_dut.u_links.u_prev.g_flops.words_q[index] != {below >= 0, RULE_W'((below >= 0) ? below : 0)}
              && !(below < 0 && !u_dut.u_links.u_prev.g_flops.words_q[index][RULE_W])) begin
            fail($sformatf("previous link of rule %0d", index));
          end
        end
        // blocks inside the region and in rule-number order
        if (ref_first_bank[index] != last_first) begin
          last_first  = ref_first_bank[index];
          last_end[0] = ref_first_bank[index] * BANK_ENTRIES;
        end
        if (ref_base[index] < last_end[0]
            || ref_base[index] + ref_count[index] > (ref_last_bank[index] + 1) * BANK_ENTRIES) begin
          fail($sformatf("block of rule %0d out of order or outside its region", index));
        end
        last_end[0] = ref_base[index] + ref_count[index];
        for (int part = 0; part < ref_count[index]; part++) begin
          if (cell_serial[ref_base[index]+part] != ref_serial[index]) begin
            fail($sformatf("block of rule %0d is not contiguous", index));
          end
        end
      end
    end
    if (int'(occupied) != used) fail($sformatf("occupied_o %0d, expected %0d", occupied, used));
    if (bank_has_rule != banks) fail("bank_has_rule_o");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (int'(u_dut.u_space.bank_free_q[bank]) != bank_free[bank]) begin
        fail($sformatf("free count of bank %0d", bank));
      end
    end
  endfunction

  // scenarios
  int churn_counts[$];

  function automatic int present_in(input int lo, input int hi);
    int total = 0;
    for (int rule = lo; rule <= hi; rule++) total += ref_present[rule];
    return total;
  endfunction

  function automatic int pick_absent(input int lo, input int hi);
    int rule;
    do rule = $urandom_range(lo, hi); while (ref_present[rule]);
    return rule;
  endfunction

  function automatic int pick_present(input int lo, input int hi);
    int rule;
    do rule = $urandom_range(lo, hi); while (!ref_present[rule]);
    return rule;
  endfunction

  task automatic delete_all(input int profile, input int first_bank, input int last_bank);
    for (int rule = first_bank * BANK_ENTRIES; rule < (last_bank + 1) * BANK_ENTRIES; rule++) begin
      if (ref_present[rule]) delete_rule(profile, first_bank, last_bank, rule);
    end
  endtask

  task automatic directed_basic();
    // placement in the middle of the gap, then neighbours
    insert(0, 0, 0, 500, 10);
    insert(0, 0, 0, 100, 1);
    insert(0, 0, 0, 900, 30);
    insert(0, 0, 0, 0, 4);
    insert(0, 0, 0, 1023, 7);
    // refusals
    insert(0, 0, 0, 500, 3);
    delete_rule(0, 0, 0, 501);
    delete_rule(0, 0, 0, 0);
    delete_rule(0, 0, 0, 1023);
    insert(0, 0, 0, 0, 2);
    issue(OP_NONE, 4'd9, ST_FORMAT, 0, 0, 0, 12, 0);
    issue(OP_INSERT, 4'd1, ST_PROFILE, 3, 0, 0, 13, 0);
    issue(OP_DELETE, 4'd2, ST_RULE, 1, 0, 0, 2000, 0);
    issue(OP_INSERT, 4'd1, ST_RANGE, 0, 0, 0, 14, 0);
    issue(OP_INSERT, 4'd1, ST_BUDGET, 0, 0, 0, 15, 901);
    insert(0, 0, 0, 0, 2);
    drain();
  endtask

  // chains that reach both edges of a one-bank region, then a full region
  task automatic directed_edges();
    insert(0, 2, 2, 3071, 500);
    insert(0, 2, 2, 3070, 300);
    insert(0, 2, 2, 3000, 100);
    insert(0, 2, 2, 2100, 50);
    insert(0, 2, 2, 2048, 20);
    drain();
    // the upper chain takes every free entry above the gap
    insert(0, 2, 2, 2049, 1024 - used_in(2) - 10);
    drain();
    insert(0, 2, 2, 2050, 11);
    insert(0, 2, 2, 2051, 10);
    insert(0, 2, 2, 2052, 1);
    delete_rule(0, 2, 2, 2048);
    delete_rule(0, 2, 2, 3071);
    drain();
    delete_all(0, 2, 2);
    // the lower chain reaches the first entry
    insert(0, 3, 3, 3072 + 1000, 100);
    insert(0, 3, 3, 3072 + 20, 30);
    insert(0, 3, 3, 3072 + 1023, 1024 - used_in(3));
    insert(0, 3, 3, 3072 + 1022, 1);
    drain();
    delete_all(0, 3, 3);
    drain();
  endtask

  // each insert here must be placed the way its comment says
  task automatic insert_placed(input int bank, input int rule, input int entries,
                               input placed_e want);
    insert(0, bank, bank, rule, entries);
    if (last_placed != want) begin
      fail($sformatf(
           "rule %0d placed as %s, the case needs %s", rule, last_placed.name(), want.name()));
    end
  endtask

  // the placement policy, each case with its block layout
  task automatic directed_policy();
    int chains_before;
    // 2600 [2599,2600], then 2602 raised from 2582 to the gap start 2601
    insert_placed(2, 2600, 2, PLACED_ANCHOR);
    insert_placed(2, 2602, 40, PLACED_LOW);
    // no gap, and moving 2602 up by 2 costs as much as moving 2600 down by 2
    insert_placed(2, 2601, 2, PLACED_TIE);
    // lowered from 2593 so that the rule ends at 2598, below the block of 2600
    insert_placed(2, 2598, 10, PLACED_HIGH);
    drain();
    // moving 2712 and 2713 up costs 10, moving 2700 down by 5 of its 20 entries costs 5
    insert_placed(2, 2700, 20, PLACED_ANCHOR);
    insert_placed(2, 2712, 100, PLACED_LOW);
    insert_placed(2, 2713, 100, PLACED_LOW);
    insert_placed(2, 2711, 5, PLACED_DOWN);
    drain();
    // upward 8, downward 5 over two whole blocks with one free entry between them
    insert_placed(2, 2300, 3, PLACED_ANCHOR);
    insert_placed(2, 2304, 2, PLACED_ANCHOR);
    insert_placed(2, 2306, 60, PLACED_LOW);
    insert_placed(2, 2365, 60, PLACED_LOW);
    insert_placed(2, 2305, 4, PLACED_DOWN);
    drain();
    // downward would cost 2 but has one free entry below the gap, so the upward split moves 6
    insert_placed(2, 2050, 2, PLACED_ANCHOR);
    insert_placed(2, 2052, 50, PLACED_LOW);
    insert_placed(2, 2053, 50, PLACED_LOW);
    insert_placed(2, 2051, 3, PLACED_UP_NO_ROOM);
    drain();
    delete_all(0, 2, 2);
    // three free entries above 4000 and eight between 3500 and 3890. Upward costs 3 above and
    // 7 below, downward costs 10 for 3890 and 2 for 3500.
    insert_placed(3, 4095, 200, PLACED_HIGH);
    insert_placed(3, 4090, 3, PLACED_HIGH);
    insert_placed(3, 4000, 10, PLACED_HIGH);
    delete_rule(0, 3, 3, 4090);
    insert_placed(3, 3500, 10, PLACED_ANCHOR);
    insert_placed(3, 3890, 370, PLACED_HIGH);
    chains_before = both_chains;
    insert_placed(3, 3950, 10, PLACED_UP);
    if (both_chains != chains_before + 1) fail("the upward split did not use both chains");
    drain();
    delete_all(0, 3, 3);
    drain();
  endtask

  function automatic int used_in(input int bank);
    int total = 0;
    for (int index = bank * BANK_ENTRIES; index < (bank + 1) * BANK_ENTRIES; index++) begin
      total += (cell_serial[index] != FREE);
    end
    return total;
  endfunction

  // two profiles in adjacent regions, inserts at both edges
  task automatic adjacent_regions();
    insert(1, 4, 5, 6143, 200);
    insert(2, 6, 7, 6144, 200);
    insert(1, 4, 5, 4096, 100);
    insert(2, 6, 7, 8191, 100);
    for (int round = 0; round < 120; round++) begin
      int big = $urandom_range(0, 9) == 0;
      int count = big ? $urandom_range(50, 300) : $urandom_range(1, 40);
      if (round % 2 == 0) begin
        insert(1, 4, 5, ($urandom_range(0, 3) == 0) ? 6143 - $urandom_range(0, 3) : pick_absent(
               4096, 6143), count);
      end else begin
        insert(2, 6, 7, ($urandom_range(0, 3) == 0) ? 6144 + $urandom_range(0, 3) : pick_absent(
               6144, 8191), count);
      end
      if (round % 7 == 6 && present_in(4096, 6143) > 0)
        delete_rule(1, 4, 5, pick_present(4096, 6143));
      if (round % 7 == 3 && present_in(6144, 8191) > 0)
        delete_rule(2, 6, 7, pick_present(6144, 8191));
    end
    drain();
    delete_all(1, 4, 5);
    delete_all(2, 6, 7);
    drain();
  endtask

  // a dense region, where inserts need long chains both ways
  task automatic dense_churn(input int commands);
    for (int step = 0; step < commands; step++) begin
      int used = used_in(1);
      int count = ($urandom_range(0, 7) == 0) ? $urandom_range(20, 120) : $urandom_range(1, 6);
      if (used < 960 || $urandom_range(0, 2) == 0 || present_in(1024, 2047) == 0) begin
        insert(0, 1, 1, pick_absent(1024, 2047), count);
      end else if ($urandom_range(0, 9) == 0) begin
        insert(0, 1, 1, pick_present(1024, 2047), count);
      end else begin
        delete_rule(0, 1, 1, pick_present(1024, 2047));
      end
      if (step % 100 == 99) drain();
    end
    drain();
    reset_in_chain();
  endtask

  // an asynchronous reset while a long chain is under way empties the table
  int resets_done = 0;
  string reset_state = "";

  task automatic reset_in_chain();
    int wait_cycles = 0;
    while (1024 - used_in(1) < 200) delete_rule(0, 1, 1, pick_present(1024, 2047));
    drain();
    insert(0, 1, 1, pick_absent(1024, 2047), 1024 - used_in(1) - 2);
    while (wait_cycles < 20000 && !(u_dut.u_write_stage.u_move.state_q inside {MOVE_COPY_WAIT, MOVE_COMMIT})) begin
      @(negedge clk_i);
      wait_cycles++;
    end
    if (!(u_dut.u_write_stage.u_move.state_q inside {MOVE_COPY_WAIT, MOVE_COMMIT})) fail("no chain to reset in");
    repeat ($urandom_range(0, 40)) @(negedge clk_i);
    reset_state = u_dut.u_write_stage.u_move.state_q.name();
    apply_reset();
    check_tables();
    resets_done++;
    $display("reset in state %s of a chain, table empty afterwards", reset_state);
  endtask

  // an asynchronous reset discards every command in flight and empties the reference
  task automatic apply_reset();
    rst_ni = 1'b0;
    hdr_valid = 1'b0;
    entry_valid <= 1'b0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      ref_present[index]  = 1'b0;
      cell_serial[index]  = FREE;
      shadow_valid[index] = 1'b0;
    end
    exp_commits.delete();
    exp_writes.delete();
    exp_cpls.delete();
    feed.delete();
    feed_part = 0;
    seen_writes.delete();
    serial_committed.delete();
    exp_cpl_command.delete();
    exp_cpl_commits.delete();
    committed_base.delete();
    model_results.delete();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
  endtask

  // reset with an insert in its write stage, a command queued behind it and the next insert
  // planned, then a command in the first cycle after reset
  task automatic reset_busy();
    int wait_cycles = 0;
    while (wait_cycles < 50000
           && !(u_dut.u_write_stage.state_q inside {WS_MOVE, WS_ENTRY, WS_MIRROR, WS_WRITE}
                && u_dut.u_plan_stage.insert_open_q && u_dut.u_order.order_count >= 3)) begin
      @(negedge clk_i);
      wait_cycles++;
    end
    if (wait_cycles >= 50000) fail("both stages and the queue were never busy at once");
    reset_state = u_dut.u_write_stage.state_q.name();
    apply_reset();
    if (occupied != '0 || bank_has_rule != '0 || cpl_valid || write_valid || commit_valid) begin
      fail("state left over after reset");
    end
    check_tables();
    resets_done++;
    $display("reset in write stage state %s with the next insert planned, table empty afterwards",
             reset_state);
  endtask

  // command overlap cases, expected values from the Python model
  typedef struct {
    bit            insert;
    int            profile;
    int            first_bank;
    int            last_bank;
    int            rule;
    int            count;
    model_result_t result;
  } case_command_t;

  int last_insert = -1;
  int overlaps_seen = 0;
  int overlap_pairs[$];

  task automatic case_issue(input case_command_t command);
    if (command.insert && command.result.status == ST_OK) last_insert = command_number;
    model_results[command_number] = command.result;
    if (command.insert) begin
      insert(command.profile, command.first_bank, command.last_bank, command.rule, command.count);
    end else begin
      delete_rule(command.profile, command.first_bank, command.last_bank, command.rule);
    end
  endtask

  // the held commands run alongside until intake stops, then the completion port opens
  task automatic run_held(input case_command_t held[$]);
    int stalled = 0;
    int wait_cycles = 0;
    bit issued = 1'b0;
    fork
      begin
        foreach (held[item]) case_issue(held[item]);
        issued = 1'b1;
      end
    join_none
    while (wait_cycles < 50000 && stalled < 500) begin
      @(negedge clk_i);
      wait_cycles++;
      stalled = (hdr_valid && !hdr_ready) ? stalled + 1 : 0;
    end
    if (stalled < 500 || issued) fail("intake never stopped with the completion port held");
    if (!cpl_valid || !u_dut.u_order.cpl_full || !u_dut.u_order.order_full) begin
      fail("completion and order queues not held full");
    end
    $display("intake stopped with %0d commands queued and the completion port held",
             u_dut.u_order.order_count);
    cpl_hold = 1'b0;
    wait fork;
  endtask

  task automatic overlap_cases(input string path);
    int file;
    string line;
    string word;
    string name;
    int insert_flag;
    int status;
    bit holding = 1'b0;
    case_command_t command;
    case_command_t held[$];
    file = $fopen(path, "r");
    if (file == 0) fail("cannot open the overlap case file");
    tight = 1'b1;
    while ($fgets(line, file) != 0) begin
      if ($sscanf(line, "%s", word) != 1) continue;
      command = '{default: 0};
      insert_flag = 0;
      if (word == "case") begin
        void'($sscanf(line, "case %s", name));
        $display("overlap case %s", name);
      end else if (word == "insert") begin
        if ($sscanf(line, "insert %d %d %d %d %d %d %d %d %d", command.profile, command.first_bank,
                    command.last_bank, command.rule, command.count, status,
                    command.result.entries, command.result.moves, command.result.base) != 9) begin
          fail({"bad case line: ", line});
        end
        command.insert = 1'b1;
        insert_flag = 1;
      end else if (word == "delete") begin
        if ($sscanf(line, "delete %d %d %d %d %d %d", command.profile, command.first_bank,
                    command.last_bank, command.rule, status, command.result.entries) != 6) begin
          fail({"bad case line: ", line});
        end
        insert_flag = 1;
      end else if (word == "drain") begin
        drain();
      end else if (word == "hold") begin
        holding = 1'b1;
        cpl_hold = 1'b1;
      end else if (word == "release") begin
        run_held(held);
        held.delete();
        holding = 1'b0;
      end else if (word == "reset") begin
        reset_busy();
      end else if (word == "overlap") begin
        overlap_pairs.push_back(last_insert);
        overlap_pairs.push_back(command_number);
      end else begin
        fail({"bad case line: ", line});
      end
      if (insert_flag != 0) begin
        command.result.status = status_e'(status);
        if (holding) held.push_back(command);
        else case_issue(command);
      end
    end
    $fclose(file);
    tight = 1'b0;
    // each marked header was taken while the insert before it still had its commit change ahead
    while (overlap_pairs.size() != 0) begin
      int earlier = overlap_pairs.pop_front();
      int later = overlap_pairs.pop_front();
      if (!hdr_cycle.exists(later) || !commit_cycle.exists(earlier)
          || hdr_cycle[later] >= commit_cycle[earlier]) begin
        fail($sformatf("command %0d was not planned during the writes of command %0d", later,
                       earlier));
      end
      overlaps_seen++;
    end
    if (model_results.size() != 0) fail("a model result was never compared");
    $display("overlap cases done, %0d completions compared with the model, %0d overlaps seen",
             model_checks, overlaps_seen);
  endtask

  // the churn of the specification over the whole table
  task automatic table_churn();
    int count_index = 0;
    longint start_cycle;
    longint start_writes;
    int start_commands;
    int start_inserts;
    int start_deletes;
    longint start_moves;
    longint start_new;
    int table_used = 0;
    int refusals;
    real cycles_per_command;
    perf_mode = 1'b1;
    while (table_used < CHURN_FILL) begin
      insert(0, 0, 7, pick_absent(0, NUM_ENTRIES - 1), churn_counts[count_index]);
      table_used += churn_counts[count_index++];
    end
    drain();
    start_cycle = longint'(cycle);
    start_writes = write_count;
    start_commands = commands_done;
    start_inserts = stat_inserts;
    start_deletes = stat_deletes;
    start_moves = stat_moves;
    start_new = stat_new;
    refusals = full_count + exists_count + missing_count;
    for (int step = 0; step < churn_commands; step++) begin
      table_used = used_in(0) + used_in(1) + used_in(2) + used_in(3) + used_in(4) + used_in(5) +
          used_in(6) + used_in(7);
      if (table_used < CHURN_FILL) begin
        insert(0, 0, 7, pick_absent(0, NUM_ENTRIES - 1), churn_counts[count_index++]);
      end else begin
        delete_rule(0, 0, 7, pick_present(0, NUM_ENTRIES - 1));
      end
    end
    drain();
    cycles_per_command = real'(longint'(cycle) - start_cycle) / real'(commands_done - start_commands);
    $display("churn: %0d commands (%0d inserts, %0d deletes, %0d refused) in %0d cycles",
             commands_done - start_commands, stat_inserts - start_inserts,
             stat_deletes - start_deletes, full_count + exists_count + missing_count - refusals,
             longint'(cycle) - start_cycle);
    $display("churn: %.1f entry writes per insert (%.1f new, %.1f moves), %.1f cycles per command",
             real'(write_count - start_writes) / real'(stat_inserts - start_inserts),
             real'(stat_new - start_new) / real'(stat_inserts - start_inserts),
             real'(stat_moves - start_moves) / real'(stat_inserts - start_inserts),
             cycles_per_command);
    $display("churn: %.1f cycles per entry write, the write-slot spacing is %0d",
             real'(longint'(cycle) - start_cycle) / real'(write_count - start_writes),
             WRITE_SPACING);
    $display(
        "churn: %.2f million commands a second at 450 MHz, target at most %0d cycles per command",
        450.0 / cycles_per_command, CYCLE_TARGET);
    if (rate_check && cycles_per_command > real'(CYCLE_TARGET)) begin
      fail("churn command rate below the target");
    end
    perf_mode = 1'b0;
  endtask

  initial begin
    int file;
    int value;
    string path;
    int seed;
    seed = FUNC_SEED;
    void'($value$plusargs("seed=%d", seed));
    process::self().srandom(seed);
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      cell_serial[index]  = FREE;
      shadow_valid[index] = 1'b0;
    end
    trace = $test$plusargs("trace");
    rate_check = $test$plusargs("rate_check");
    void'($value$plusargs("churn=%d", churn_commands));
    if (!$value$plusargs("counts=%s", path)) fail("no +counts= file");
    file = $fopen(path, "r");
    if (file == 0) fail("cannot open the churn count file");
    while ($fscanf(file, "%h", value) == 1) churn_counts.push_back(value);
    $fclose(file);
    if (churn_counts.size() < churn_commands + 1000) fail("churn count file too short");

    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    // statements after a $finish still run in its time step, so the rate run waits here
    if ($test$plusargs("rate_only")) begin
      table_churn();
      $display("PASS update_engine_rate seed %0d", seed);
      $finish;
      forever @(negedge clk_i);
    end

    if (!$value$plusargs("overlap=%s", path)) fail("no +overlap= file");
    overlap_cases(path);
    directed_basic();
    $display("directed placement and refusals done, %0d commands", commands_done);
    directed_edges();
    $display("region edge chains done, %0d commands", commands_done);
    directed_policy();
    $display("placement policy cases done, %0d commands", commands_done);
    adjacent_regions();
    $display("adjacent regions done, %0d commands", commands_done);
    dense_churn(1500);
    $display("dense churn done, %0d commands, %0d up and %0d down chains, longest %0d blocks",
             commands_done, chains_up, chains_down, longest_chain);
    $display(
        "placements: %0d anchored, %0d raised, %0d lowered, %0d upward, %0d ties, %0d downward, %0d upward without room below, %0d on both chains",
        placed_count[PLACED_ANCHOR], placed_count[PLACED_LOW], placed_count[PLACED_HIGH],
        placed_count[PLACED_UP], placed_count[PLACED_TIE], placed_count[PLACED_DOWN],
        placed_count[PLACED_UP_NO_ROOM], both_chains);
    delete_all(0, 0, 0);
    drain();
    table_churn();

    if (edge_chains == 0) fail("no chain reached a region edge");
    if (full_count == 0 || exists_count == 0 || missing_count == 0)
      fail("a refusal was not exercised");
    $display("%0d commands, %0d entry writes, %0d atomicity checks, %0d chains to a region edge",
             commands_done, write_count, checks_done, edge_chains);
    $display("PASS update_engine");
    $finish;
  end

endmodule
