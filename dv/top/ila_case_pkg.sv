package ila_case_pkg;

  typedef enum {
    REC_CFG,
    REC_RD,
    REC_CMD,
    REC_LKP,
    REC_KEY,
    REC_STREAM,
    REC_SYNC,
    REC_IDLE,
    REC_RESET,
    REC_MEASURE,
    REC_FOCUS,
    REC_SKEW,
    REC_STALL,
    REC_HOLD,
    REC_PACE,
    REC_PAIR,
    REC_END
  } rec_kind_e;

  // changes of a free count that a settle record names, met by the FULL decision of the next insert
  localparam int SettleChanges = 6;
  localparam string SettleNames[SettleChanges] = '{"insert", "delete", "freed", "other_region", "moves", "other_delete"};

  function automatic int settle_change(string name);
    foreach (SettleNames[i]) if (SettleNames[i] == name) return i;
    return -1;
  endfunction

  // A position {v, 0} is version v, the state after command v, and {v, j} is the state after the
  // first j commit changes of command v + 1 while more are to come. The case file writes the latter as
  // v+1.j, and positions order every commit change of a run.
  typedef logic [63:0] position_t;

  function automatic position_t version_position(int unsigned v);
    return {32'(v), 32'd0};
  endfunction

  function automatic bit inside_chain(position_t p);
    return p[31:0] != 0;
  endfunction

  function automatic string position_image(position_t p);
    if (!inside_chain(p)) return $sformatf("%0d", p[63:32]);
    return $sformatf("%0d.%0d", p[63:32] + 1, p[31:0]);
  endfunction

  // result beat as a step function of the position
  class step_fn;
    position_t    position[$];
    logic [127:0] result[$];

    // index of the first step above p. Positions ascend, so a search halves.
    function int above(position_t p);
      int low = 0;
      int high = position.size();
      while (low < high) begin
        int half = (low + high) / 2;
        if (position[half] <= p) low = half + 1;
        else high = half;
      end
      return low;
    endfunction

    function logic [127:0] at(position_t p);
      int i = above(p);
      return i == 0 ? result[0] : result[i - 1];
    endfunction

    // a streamed lookup carries a tag of its own
    function bit gives(int i, logic [127:0] seen, bit streamed, logic [31:0] tag);
      logic [127:0] e = result[i];
      if (streamed) e[95:64] = tag;
      return e === seen;
    endfunction

    function bit gives_at(position_t p, logic [127:0] seen, bit streamed, logic [31:0] tag);
      int i = above(p);
      return gives(i == 0 ? 0 : i - 1, seen, streamed, tag);
    endfunction

    // lowest position from start to limit at which the result is seen
    function bit find(position_t start, position_t limit, logic [127:0] seen, bit streamed, logic [31:0] tag,
                      output position_t found);
      int i = above(start);
      found = start;
      if (start > limit) return 0;
      if (gives_at(start, seen, streamed, tag)) return 1;
      for (; i < position.size() && position[i] <= limit; i++) begin
        if (gives(i, seen, streamed, tag)) begin
          found = position[i];
          return 1;
        end
      end
      return 0;
    endfunction

    // whether some position from start to below limit gives a result other than seen
    function bit differs(position_t start, position_t limit, logic [127:0] seen, bit streamed, logic [31:0] tag);
      int i = above(start);
      if (start >= limit) return 0;
      if (!gives_at(start, seen, streamed, tag)) return 1;
      for (; i < position.size() && position[i] < limit; i++) if (!gives(i, seen, streamed, tag)) return 1;
      return 0;
    endfunction

    function string image();
      string s = "";
      foreach (position[i]) s = {s, $sformatf(" v%s:%032h", position_image(position[i]), result[i])};
      return s;
    endfunction
  endclass

  class case_record;
    rec_kind_e    kind;
    int           line;
    logic [11:0]  addr;
    logic [31:0]  data;
    logic [3:0]   strb;
    logic [1:0]   resp;
    logic [127:0] beats[$];
    logic [127:0] cpl;
    bit           has_cpl;
    // terms of the completion limit that the model gives: rules of the profile before the command,
    // write slots, moved blocks and commit changes
    int           rules_before;
    int           slots_used;
    int           blocks_moved;
    int           commit_changes;
    bit           has_terms;
    bit           live;
    logic [1:0]   profile;
    logic [31:0]  tag;
    logic [511:0] fv;
    step_fn       step;
    int           count;
    string        name;
    // write slots that the model gives for the window that this sync or reset closes
    int           slots = -1;
    // a reset waits this many cycles after the next write slot, when not negative
    int           after_slot = -1;
    // beats after the header must be taken as offered, and the header must bring the commands in progress
    // to this count
    int           prompt;
    // ready pattern of a pace record, high and low cycles in turn
    int           high;
    int           low;
    // change of the free count that the command before this insert makes, whether the insert needs
    // one entry more than the count, and the cycles from that command's last beat to the header offer
    int           settle = -1;
    bit           settle_over;
    int           settle_gap = -1;
    case_record   earlier;
  endclass

  // a focus key belongs to one command and its results are known from version first to last. Its
  // events name the commands that insert, move or delete the rule it finds.
  class pool_key;
    logic [1:0]   profile;
    logic [511:0] fv;
    step_fn       step;
    int           command;
    int           first;
    int           last;
    byte          event_kind[$];
    int           event_version[$];
  endclass

  // tokens of one line
  function automatic void split(string line, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (word.len() != 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() != 0) tokens.push_back(word);
  endfunction

  function automatic logic [511:0] hex_value(string s, int max_digits, output bit ok);
    logic [511:0] v = '0;
    ok = s.len() > 0 && s.len() <= max_digits;
    for (int i = 0; i < s.len(); i++) begin
      byte c = s[i];
      logic [3:0] d;
      if (c >= "0" && c <= "9") d = 4'(int'(c) - int'("0"));
      else if (c >= "a" && c <= "f") d = 4'(int'(c) - int'("a") + 10);
      else if (c >= "A" && c <= "F") d = 4'(int'(c) - int'("A") + 10);
      else begin
        d = 0;
        ok = 0;
      end
      v = {v[507:0], d};
    end
    return v;
  endfunction

  function automatic int dec_value(string s, output bit ok);
    int v = 0;
    bit negative = 0;
    int first = 0;
    ok = s.len() > 0;
    if (ok && s[0] == "-") begin
      negative = 1;
      first = 1;
      ok = s.len() > 1;
    end
    for (int i = first; i < s.len(); i++) begin
      if (s[i] < "0" || s[i] > "9") ok = 0;
      else v = v * 10 + int'(s[i]) - int'("0");
    end
    return negative ? -v : v;
  endfunction

  class case_file;
    case_record records[$];
    pool_key    pool[int];
    pool_key    focus[int][$];
    string      error;

    local bit   bad;
    local int   lineno;

    local function void fail(string what);
      if (!bad) error = $sformatf("line %0d: %s", lineno, what);
      bad = 1;
    endfunction

    local function logic [511:0] hex(const ref string tokens[$], input int index, input int digits);
      bit ok;
      logic [511:0] v;
      if (index >= tokens.size()) begin
        fail("missing field");
        return '0;
      end
      v = hex_value(tokens[index], digits, ok);
      if (!ok) fail($sformatf("bad hex field '%s'", tokens[index]));
      return v;
    endfunction

    local function int dec(const ref string tokens[$], input int index);
      bit ok;
      int v;
      if (index >= tokens.size()) begin
        fail("missing field");
        return 0;
      end
      v = dec_value(tokens[index], ok);
      if (!ok) fail($sformatf("bad decimal field '%s'", tokens[index]));
      return v;
    endfunction

    // a position token, v or v.j
    local function position_t place(const ref string tokens[$], input int index);
      bit ok;
      bit ok_change;
      int version;
      int change;
      int dot = -1;
      string s;
      if (index >= tokens.size()) begin
        fail("missing field");
        return '0;
      end
      s = tokens[index];
      for (int i = 0; i < s.len(); i++) if (s[i] == ".") dot = i;
      if (dot < 0) begin
        version = dec_value(s, ok);
        if (!ok || version < 0) fail($sformatf("bad position '%s'", s));
        return version_position(version);
      end
      version = dec_value(s.substr(0, dot - 1), ok);
      change = dec_value(s.substr(dot + 1, s.len() - 1), ok_change);
      if (!ok || !ok_change || version < 1 || change < 1) fail($sformatf("bad position '%s'", s));
      return {32'(version - 1), 32'(change)};
    endfunction

    local function step_fn steps(const ref string tokens[$], input int first, input bit more = 1'b0);
      step_fn s = new();
      int n = dec(tokens, first);
      if (n < 1) fail("empty step function");
      if (more ? tokens.size() < first + 1 + 2 * n : tokens.size() != first + 1 + 2 * n) fail("step function length");
      for (int i = 0; i < n && !bad; i++) begin
        s.position.push_back(place(tokens, first + 1 + 2 * i));
        s.result.push_back(128'(hex(tokens, first + 2 + 2 * i, 32)));
        if (i == 0 && s.position[0] != 0) fail("step function must start at version 0");
        if (i > 0 && s.position[i] <= s.position[i - 1]) fail("step positions not ascending");
      end
      return s;
    endfunction

    local function void count_record(case_record r, const ref string tokens[$], input rec_kind_e kind);
      if (tokens.size() != 2) fail({tokens[0], " takes one field"});
      r.kind = kind;
      r.count = dec(tokens, 1);
    endfunction

    // The model's completions must show the change that a settle record names: an insert or a delete
    // done with OK just before, in the same region or for other_region and other_delete in another, then OK
    // at the exact free count or FULL one entry above it. A freed delete leaves exactly the insert's
    // entries free, a plain delete leaves more, and a moves insert moves entries of other rules.
    local function void check_settle(case_record r);
      case_record b = r.earlier;
      int entries = int'(r.cpl[47:32]);
      int deleted;
      bit other = r.settle inside {settle_change("other_region"), settle_change("other_delete")};
      bit by_delete = r.settle inside {settle_change("delete"), settle_change("freed"), settle_change("other_delete")};
      if (b == null) begin
        fail("settle command without a command just before it");
        return;
      end
      deleted = int'(b.cpl[47:32]);
      if (r.beats.size() != 7 || r.beats[0][3:0] != 4'd1) fail("settle command is not an insert");
      if (r.cpl[7:4] != (r.settle_over ? 4'd8 : 4'd0)) fail("settle command not completed OK at exact or FULL over");
      if (b.cpl[7:4] != 4'd0 || b.cpl[3:0] != (by_delete ? 4'd2 : 4'd1))
        fail($sformatf("command before a settle %s is not an OK %s", SettleNames[r.settle],
                       by_delete ? "delete" : "insert"));
      if ((b.cpl[9:8] != r.cpl[9:8]) != other) fail("command before a settle command in the wrong region");
      if (r.settle == settle_change("freed") && entries != deleted + int'(r.settle_over))
        fail("freed delete does not leave exactly the insert's entries free");
      if (r.settle == settle_change("delete") && entries <= deleted + int'(r.settle_over))
        fail("delete before a settle command leaves no other entry free");
      if (r.settle == settle_change("moves") && b.cpl[63:48] == '0) fail("insert before a settle moves command moves no entry");
    endfunction

    function bit load(string path);
      int fd;
      string line;
      string tokens[$];
      case_record last_lkp;
      case_record last_cmd;
      bit ended = 0;
      int pending_slots = -1;
      int pending_prompt = 0;
      int pending_settle = -1;
      bit pending_over;
      int pending_gap = -1;
      bit cmd_next;
      bad = 0;
      lineno = 0;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        error = {"cannot open case file ", path};
        return 0;
      end
      while (!bad && $fgets(line, fd) > 0) begin
        case_record r;
        lineno++;
        split(line, tokens);
        if (tokens.size() == 0 || tokens[0][0] == "#") continue;
        if (ended) begin
          fail("record after end");
          break;
        end
        r = new();
        r.line = lineno;
        if (pending_slots >= 0 && !(tokens[0] inside {"sync", "reset"})) fail("slots record not followed by sync or reset");
        if (pending_prompt > 0 && tokens[0] != "cmd") fail("prompt record not followed by a cmd");
        if (pending_settle >= 0 && tokens[0] != "cmd") fail("settle record not followed by a cmd");
        case (tokens[0])
          "cfg": begin
            if (tokens.size() != 5) fail("cfg takes four fields");
            r.kind = REC_CFG;
            r.addr = 12'(hex(tokens, 1, 3));
            r.data = 32'(hex(tokens, 2, 8));
            r.strb = 4'(hex(tokens, 3, 1));
            r.resp = 2'(hex(tokens, 4, 1));
          end
          "rd": begin
            if (tokens.size() != 4) fail("rd takes three fields");
            r.kind = REC_RD;
            r.addr = 12'(hex(tokens, 1, 3));
            r.data = 32'(hex(tokens, 2, 8));
            r.resp = 2'(hex(tokens, 3, 1));
          end
          "live": begin
            if (tokens.size() != 2) fail("live takes one field");
            r.kind = REC_RD;
            r.addr = 12'(hex(tokens, 1, 3));
            r.live = 1'b1;
            r.data = '0;
            r.resp = 2'b00;
            if (!(r.addr inside {12'h020, 12'h024, 12'h028, 12'h02c, 12'h030})) fail("live reads a counter only");
          end
          "cmd": begin
            int n = dec(tokens, 1);
            r.kind = REC_CMD;
            if (n < 1 || tokens.size() != n + 2) fail("cmd beat count");
            for (int i = 0; i < n && !bad; i++) r.beats.push_back(128'(hex(tokens, 2 + i, 32)));
            if (pending_prompt > 0 && n < 2) fail("a prompt command needs beats after its header");
            r.prompt = pending_prompt;
            pending_prompt = 0;
            r.settle = pending_settle;
            r.settle_over = pending_over;
            r.settle_gap = pending_gap;
            pending_settle = -1;
            if (cmd_next) r.earlier = last_cmd;
            last_cmd = r;
          end
          "cpl": begin
            if (tokens.size() != 2) fail("cpl takes one field");
            if (last_cmd == null || last_cmd.has_cpl) fail("cpl without its cmd");
            else begin
              last_cmd.cpl = 128'(hex(tokens, 1, 32));
              last_cmd.has_cpl = 1;
            end
            continue;
          end
          "terms": begin
            if (tokens.size() != 5) fail("terms takes four fields");
            if (last_cmd == null || !last_cmd.has_cpl || last_cmd.has_terms) fail("terms without its cmd and cpl");
            else begin
              last_cmd.rules_before = dec(tokens, 1);
              last_cmd.slots_used = dec(tokens, 2);
              last_cmd.blocks_moved = dec(tokens, 3);
              last_cmd.commit_changes = dec(tokens, 4);
              last_cmd.has_terms = 1;
              if (last_cmd.rules_before < 0 || last_cmd.slots_used < 0 || last_cmd.blocks_moved < 0 ||
                  last_cmd.commit_changes < 0)
                fail("terms need counts of zero or more");
            end
            continue;
          end
          "lkp": begin
            if (tokens.size() != 4) fail("lkp takes three fields");
            r.kind = REC_LKP;
            r.profile = 2'(hex(tokens, 1, 1));
            r.tag = 32'(hex(tokens, 2, 8));
            r.fv = hex(tokens, 3, 128);
            last_lkp = r;
          end
          "exp": begin
            if (last_lkp == null || last_lkp.step != null) fail("exp without its lkp");
            else last_lkp.step = steps(tokens, 1);
            continue;
          end
          "key": begin
            pool_key k = new();
            int id = dec(tokens, 1);
            k.profile = 2'(hex(tokens, 2, 1));
            k.fv = hex(tokens, 3, 128);
            k.step = steps(tokens, 4);
            if (pool.exists(id)) fail("key id used twice");
            pool[id] = k;
            continue;
          end
          "stream": begin
            count_record(r, tokens, REC_STREAM);
            if (pool.num() == 0) fail("stream before any key");
          end
          "slots": begin
            if (tokens.size() != 2) fail("slots takes one field");
            pending_slots = dec(tokens, 1);
            if (pending_slots < 0) fail("slots needs a count of zero or more");
            continue;
          end
          "prompt": begin
            if (tokens.size() != 2) fail("prompt takes one field");
            pending_prompt = dec(tokens, 1);
            if (pending_prompt < 1) fail("prompt needs a command count of one or more");
            continue;
          end
          "settle": begin
            if (!(tokens.size() inside {3, 4}) || settle_change(tokens[1]) < 0 || !(tokens[2] inside {"exact", "over"}))
              fail("settle takes a change (insert, moves, delete, freed, other_region or other_delete), exact or over, and a gap");
            pending_settle = settle_change(tokens[1]);
            pending_over = tokens[2] == "over";
            pending_gap = tokens.size() == 4 ? dec(tokens, 3) : -1;
            if (tokens.size() == 4 && pending_gap < 1) fail("settle gap below one cycle");
            continue;
          end
          "sync": r.kind = REC_SYNC;
          "idle": count_record(r, tokens, REC_IDLE);
          "reset": begin
            if (tokens.size() != 2 && tokens.size() != 3) fail("reset takes one or two fields");
            r.kind = REC_RESET;
            r.count = dec(tokens, 1);
            if (tokens.size() == 3) begin
              r.after_slot = dec(tokens, 2);
              if (r.after_slot < 0) fail("reset after a slot needs a delay of zero or more");
            end
            if (r.count < 1) fail("reset needs at least one cycle");
          end
          "measure": begin
            if (tokens.size() != 2) fail("measure takes one field");
            r.kind = REC_MEASURE;
            r.name = tokens[1];
          end
          "focus": begin
            if (tokens.size() != 1) fail("focus takes no field");
            r.kind = REC_FOCUS;
          end
          "fkey": begin
            pool_key k = new();
            int n;
            k.command = dec(tokens, 1);
            k.first = dec(tokens, 2);
            k.last = dec(tokens, 3);
            k.profile = 2'(hex(tokens, 4, 1));
            k.fv = hex(tokens, 5, 128);
            k.step = steps(tokens, 6, 1'b1);
            if (k.first >= k.command || k.last < k.command) fail("focus key versions do not hold its command");
            n = 6 + 1 + 2 * k.step.position.size();
            for (int i = n; i < tokens.size() && !bad; i++) begin
              bit ok;
              string word = tokens[i];
              if (word.len() < 2 || !(word[0] inside {"i", "m", "d"})) fail($sformatf("bad event '%s'", word));
              else begin
                k.event_kind.push_back(word[0]);
                k.event_version.push_back(dec_value(word.substr(1, word.len() - 1), ok));
                if (!ok) fail($sformatf("bad event '%s'", word));
              end
            end
            focus[k.command].push_back(k);
            continue;
          end
          "skew": begin
            if (tokens.size() != 3 || !(tokens[1] inside {"hdr", "cpl"})) fail("skew takes hdr or cpl and a count");
            r.kind = REC_SKEW;
            r.name = tokens[1];
            r.count = dec(tokens, 2);
            if (r.name == "cpl" && r.count < 0) fail("skew cpl needs a count of zero or more");
          end
          "stall": count_record(r, tokens, REC_STALL);
          "hold": begin
            count_record(r, tokens, REC_HOLD);
            if (r.count < 0) fail("hold needs a count of zero or more");
          end
          "pace": begin
            if (tokens.size() != 5 || !(tokens[1] inside {"result", "cpl"}))
              fail("pace takes result or cpl, high and low cycles and a count");
            r.kind = REC_PACE;
            r.name = tokens[1];
            r.high = dec(tokens, 2);
            r.low = dec(tokens, 3);
            r.count = dec(tokens, 4);
            if (r.high < 1 || r.low < 0 || r.count < 0) fail("pace needs a high time of one or more");
          end
          "pair": begin
            if (tokens.size() != 1) fail("pair takes no field");
            r.kind = REC_PAIR;
          end
          "end": begin
            r.kind = REC_END;
            ended = 1;
          end
          default: fail($sformatf("unknown record '%s'", tokens[0]));
        endcase
        if (r.kind inside {REC_SYNC, REC_RESET}) begin
          if (pending_slots < 0) fail({tokens[0], " without its slots record"});
          r.slots = pending_slots;
          pending_slots = -1;
        end
        // a command follows the one before it at the port unless a record that waits lies between them
        if (r.kind == REC_CMD) cmd_next = 1;
        else if (!(r.kind inside {REC_LKP, REC_STREAM, REC_FOCUS})) cmd_next = 0;
        records.push_back(r);
      end
      $fclose(fd);
      if (!bad && !ended) fail("no end record");
      foreach (records[i]) begin
        if (bad) break;
        lineno = records[i].line;
        if (records[i].kind == REC_CMD && !records[i].has_cpl) fail("cmd without cpl");
        if (records[i].kind == REC_CMD && !records[i].has_terms) fail("cmd without terms");
        if (records[i].kind == REC_LKP && records[i].step == null) fail("lkp without exp");
        if (records[i].kind == REC_CMD && records[i].settle >= 0) check_settle(records[i]);
      end
      return !bad;
    endfunction
  endclass

  class lookup_item;
    logic [1:0]   profile;
    logic [31:0]  tag;
    logic [511:0] fv;
    step_fn       step;
    bit           streamed;
    pool_key      key;
    int           line;
  endclass

  class cmd_item;
    logic [127:0] beats[$];
    logic [127:0] cpl;
    int           line;
    int           gate = -1;
    int           prompt;
    int           rules_before;
    int           slots_used;
    int           blocks_moved;
    int           commit_changes;
    // cycle of the last beat's transfer
    int           last_beat = -1;
    // a settle insert, the line of the command before it, and the port cycles that place it against that
    // command: its header, its first completion offer, and the cycles without a beat offered in between
    int           settle = -1;
    bit           settle_over;
    int           settle_gap = -1;
    int           earlier_line;
    cmd_item      earlier;
    int           header_at = -1;
    int           offered_at = -1;
    int           idle_cycles;
  endclass

  class axi_item;
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [1:0]  resp;
    int          line;
    int          gate = -1;
    bit          after_cpl;
    int          skew;
    bit          together;
    bit          prompt;
    bit          live;
    bit          taken;
  endclass

  class pending_lookup;
    lookup_item item;
    int         accepted;
    int         lo;
    int         hi;
    bit         in_window;
    bit         after_stall;
  endclass

endpackage
