package tb_range_ref_pkg;

  // key code of a range field, written from the table of range modes
  function automatic int unsigned ref_chunk(int unsigned mode);
    case (mode)
      2, 5: return 2;
      3, 6: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic bit ref_reflected(int unsigned mode);
    return mode == 1 || mode == 4 || mode == 5 || mode == 6;
  endfunction

  function automatic logic [63:0] ref_code(int unsigned width, int unsigned value,
                                           int unsigned mode);
    int unsigned chunk;
    int unsigned count;
    int unsigned top;
    int unsigned digit;
    int unsigned above;
    int unsigned written;
    logic [63:0] code;
    code = '0;
    if (mode == 7) return code;
    chunk = ref_chunk(mode);
    count = width / chunk;
    top   = (1 << chunk) - 1;
    for (int index = count - 1; index >= 0; index--) begin
      digit   = (value / (1 << (chunk * index))) % (1 << chunk);
      written = digit;
      if (ref_reflected(mode) && index < count - 1) begin
        above = (value / (1 << (chunk * (index + 1)))) % (1 << chunk);
        if (above % 2 == 1) written = top - digit;
      end
      code = (code << top) | ((64'd1 << written) - 64'd1);
    end
    return code;
  endfunction

endpackage
