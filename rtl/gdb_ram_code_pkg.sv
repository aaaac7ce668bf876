// =============================================================================
// gdb_ram_code_pkg.sv : lane layout of the RAM wrappers' codewords
// =============================================================================

package gdb_ram_code_pkg;

  import gdb_secded_pkg::*;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  // A word of width bits is cut into lanes of lane_w data bits from bit 0 up,
  // and the last lane takes what is left.
  function automatic int unsigned lane_count(int unsigned width, int unsigned lane_w);
    return (lane_w == 0) ? 1 : (width + lane_w - 1) / lane_w;
  endfunction

  function automatic int unsigned lane_data_offset(int unsigned lane_w, int unsigned lane);
    return lane * lane_w;
  endfunction

  function automatic int unsigned lane_data_width(int unsigned width, int unsigned lane_w,
                                                  int unsigned lane);
    int unsigned rest;
    rest = width - lane * lane_w;
    return (rest < lane_w) ? rest : lane_w;
  endfunction

  function automatic int unsigned lane_check_width(bit secded, int unsigned width,
                                                   int unsigned lane_w, int unsigned lane);
    return secded ? check_width(lane_data_width(width, lane_w, lane)) : 0;
  endfunction

  // ===========================================================================
  // Codeword
  // ===========================================================================

  // Each lane is stored as {check bits, data bits}, and the lanes sit side by
  // side from bit 0 in lane order. Without the code a lane is its data bits.
  function automatic int unsigned lane_code_offset(bit secded, int unsigned width,
                                                   int unsigned lane_w, int unsigned lane);
    int unsigned offset;
    offset = 0;
    for (int unsigned previous = 0; previous < lane; previous++) begin
      offset += lane_data_width(width, lane_w, previous) +
          lane_check_width(secded, width, lane_w, previous);
    end
    return offset;
  endfunction

  function automatic int unsigned code_width(bit secded, int unsigned width, int unsigned lane_w);
    return lane_code_offset(secded, width, lane_w, lane_count(width, lane_w));
  endfunction

  // Lane widths that the code takes
  function automatic bit lane_width_valid(int unsigned lane_w);
    return (lane_w >= 1) && (lane_w <= MAX_DATA_W);
  endfunction

endpackage
