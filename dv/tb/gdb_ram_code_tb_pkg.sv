// =============================================================================
// gdb_ram_code_tb_pkg.sv : codeword layout of the RAM wrappers for tests
// =============================================================================

// Written from the lane and check-bit rules of the specification, apart from
// the RTL's own layout functions, so that the tests compare the two.
package gdb_ram_code_tb_pkg;

  // Least r with 2^(r-1) >= k + r
  function automatic int unsigned tb_check_width(int unsigned data_w);
    int unsigned check_w;
    check_w = 1;
    while ((2 ** (check_w - 1)) < (data_w + check_w)) begin
      check_w++;
    end
    return check_w;
  endfunction

  function automatic int unsigned tb_lane_count(int unsigned width, int unsigned lane_w);
    return (width + lane_w - 1) / lane_w;
  endfunction

  function automatic int unsigned tb_lane_width(int unsigned width, int unsigned lane_w,
                                                int unsigned lane);
    return ((lane + 1) * lane_w <= width) ? lane_w : width - lane * lane_w;
  endfunction

  function automatic int unsigned tb_code_offset(int unsigned width, int unsigned lane_w,
                                                 int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int unsigned previous = 0; previous < lane; previous++) begin
      offset += tb_lane_width(width, lane_w, previous) +
          tb_check_width(tb_lane_width(width, lane_w, previous));
    end
    return offset;
  endfunction

  function automatic int unsigned tb_code_width(int unsigned width, int unsigned lane_w);
    return tb_code_offset(width, lane_w, tb_lane_count(width, lane_w));
  endfunction

endpackage
