// =============================================================================
// gdb_solver_pkg.sv : solver work entry, bucket function and widths
// =============================================================================

package gdb_solver_pkg;

  import gdb_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned HIST_BUCKETS = 47;
  localparam int unsigned BUCKET_W = 6;
  localparam int unsigned LEVEL_W = 24;  // 16.8 fixed point
  localparam int unsigned LEVEL_FRAC_W = 8;
  localparam int unsigned SUM_W = 24;  // demand sums over one list
  localparam int unsigned WSUM_W = 16;  // weight sums over one list
  localparam int unsigned CHARGE_W = 18;  // ONU charge sums
  localparam int unsigned POOL_W = 27;  // signed pool, capacity and leftover
  localparam int unsigned WORK_ADDR_W = ENTRY_W;
  localparam int unsigned WORK_COUNT_W = ENTRY_W + 1;
  localparam int unsigned PRODUCT_W = 42;  // bucket value times weight sum
  localparam int unsigned SETTING_W = 8;  // byte-wide port settings
  localparam int unsigned ESTIMATE_FRAC_W = 4;  // estimate in sixteenths
  localparam int unsigned IN_FLIGHT_W = 4;
  localparam int unsigned SHARE_PRODUCT_W = WEIGHT_W + LEVEL_W;  // weight times level

  localparam logic [WORD_W-1:0] DEMAND_MAX = '1;

  // ===========================================================================
  // Work entry
  // ===========================================================================

  // base holds the assured grant, or the poll grant when poll_grant is set
  typedef struct packed {
    logic [ALLOC_W-1:0]   alloc;
    logic [ONU_W-1:0]     onu;
    logic [PROFILE_W-1:0] profile;
    logic                 mgmt;
    logic                 reporting;
    logic                 poll_mark;
    logic                 poll_grant;
    logic [1:0]           tier;
    logic [WEIGHT_W-1:0]  weight;
    logic [WORD_W-1:0]    base;
    logic [WORD_W-1:0]    catchup;
    logic [WORD_W-1:0]    extra;
    logic [WORD_W-1:0]    granted;
  } work_entry_t;

  localparam int unsigned WORK_W = $bits(work_entry_t);

  // ===========================================================================
  // Tier treatment after the Level phase
  // ===========================================================================

  typedef enum logic [1:0] {
    SHARE_NONE  = 2'd0,
    SHARE_WHOLE = 2'd1,
    SHARE_LEVEL = 2'd2
  } share_mode_e;

  // ===========================================================================
  // Rotation report to the ingress
  // ===========================================================================

  typedef struct packed {
    logic               left_out;  // alloc and onu name the next start
    logic [ONU_W-1:0]   onu;
    logic [ALLOC_W-1:0] alloc;
  } rotation_t;

  // ===========================================================================
  // Bucket function
  // ===========================================================================

  function automatic logic [3:0] leading_one16(logic [15:0] value);
    logic [3:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
      if (value[bit_index]) begin
        position = 4'(bit_index);
      end
    end
    return position;
  endfunction

  function automatic logic [2:0] leading_one8(logic [7:0] value);
    logic [2:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        position = 3'(bit_index);
      end
    end
    return position;
  endfunction

  // 2 * (px - pw) + ax - aw + 15, always in 0 to 46 for x, w >= 1
  function automatic logic [BUCKET_W-1:0] bucket_of(logic [WORD_W-1:0] extra,
                                                    logic [WEIGHT_W-1:0] weight);
    logic [         3:0] extra_msb;
    logic [         2:0] weight_msb;
    logic                extra_next;
    logic                weight_next;
    logic [BUCKET_W-1:0] index;
    extra_msb = leading_one16(extra);
    weight_msb = leading_one8(weight);
    extra_next = (extra_msb != '0) ? extra[extra_msb-4'd1] : 1'b0;
    weight_next = (weight_msb != '0) ? weight[weight_msb-3'd1] : 1'b0;
    // Modulo 64 on the way, the result is never negative
    index = BUCKET_W'(15) + BUCKET_W'({extra_msb, 1'b0}) + BUCKET_W'(extra_next)
          - BUCKET_W'({weight_msb, 1'b0}) - BUCKET_W'(weight_next);
    return index;
  endfunction

  // Bfx(b) = 256 * B(b) is 0, 1, 2, 2^(b/2) for even b, 5 * 2^((b-5)/2) for odd
  // b from 5. It is applied as a shift and an optional times five.
  function automatic logic [4:0] bucket_shift(logic [BUCKET_W-1:0] bucket);
    if (bucket[0]) begin
      return (bucket < BUCKET_W'(5)) ? 5'(bucket >> 1) : 5'((bucket - BUCKET_W'(5)) >> 1);
    end
    return 5'(bucket >> 1);
  endfunction

  function automatic logic bucket_five(logic [BUCKET_W-1:0] bucket);
    return bucket[0] && (bucket >= BUCKET_W'(5));
  endfunction

endpackage
