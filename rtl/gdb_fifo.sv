// =============================================================================
// gdb_fifo.sv : first-word fall-through FIFO in flops
// =============================================================================

module gdb_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Drops every stored entry, and keeps a push of the same cycle
    input  logic               i_clear = 1'b0,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] storage       [DEPTH];
  logic [INDEX_W-1:0] write_index_r;
  logic [INDEX_W-1:0] read_index_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push_ready_r;
  logic               pop_valid_r;
  logic               push;
  logic               pop;

  assign push = i_push_valid && o_push_ready;
  assign pop  = o_pop_valid && i_pop_ready;

  // Occupancy
  always_comb begin
    count_nxt = count_r;
    if (i_clear) begin
      count_nxt = COUNT_W'(push);
    end else if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // Ready and valid come from flops, so neither side sees a path from the
  // other.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      push_ready_r  <= 1'b1;
      pop_valid_r   <= 1'b0;
      write_index_r <= '0;
      read_index_r  <= '0;
    end else begin
      count_r      <= count_nxt;
      push_ready_r <= (count_nxt != FULL_COUNT);
      pop_valid_r  <= (count_nxt != '0);
      if (push) begin
        write_index_r <= (write_index_r == LAST_INDEX) ? '0 : write_index_r + 1'b1;
      end
      if (i_clear) begin
        read_index_r <= write_index_r;
      end else if (pop) begin
        read_index_r <= (read_index_r == LAST_INDEX) ? '0 : read_index_r + 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage[write_index_r] <= i_push_data;
    end
  end

  // Both handshakes come straight from flops, also in reset. A transfer in
  // the first reset cycle is lost with everything else the reset clears, and
  // the block's stream readies are held low in reset at its own ports.
  assign o_push_ready = push_ready_r;
  assign o_pop_valid  = pop_valid_r;
  assign o_pop_data   = storage[read_index_r];
  assign o_count      = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
  else $error("gdb_fifo: count %0d past depth %0d", count_r, DEPTH);

  if (2 ** INDEX_W != DEPTH) begin : g_index_check
    a_indexes_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (write_index_r <= LAST_INDEX) && (read_index_r <= LAST_INDEX))
    else $error("gdb_fifo: index past the last entry");
  end

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r != FULL_COUNT))
  else $error("gdb_fifo: push into a full FIFO");

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (count_r != '0))
  else $error("gdb_fifo: pop from an empty FIFO");

  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (push_ready_r == (count_r != FULL_COUNT))
                   && (pop_valid_r == (count_r != '0)))
  else $error("gdb_fifo: ready or valid disagrees with the count");

  a_clear_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> (count_r == COUNT_W'($past(
      push
  ))))
  else $error("gdb_fifo: entries left after a clear");

  // The handshake rules name the reset in the property rather than in
  // disable iff, which reads its value after the edge and so misses a reset
  // released at the edge where the property starts.
  a_push_held :
  assert property (@(posedge i_clk) i_rst_n && i_push_valid && !o_push_ready
                   |=> !i_rst_n || (i_push_valid && $stable(
      i_push_data
  )))
  else $error("gdb_fifo: push valid or data changed before it was accepted");

  a_pop_held :
  assert property (@(posedge i_clk) i_rst_n && o_pop_valid && !i_pop_ready && !i_clear
                   |=> !i_rst_n || (o_pop_valid && $stable(
      o_pop_data
  )))
  else $error("gdb_fifo: pop valid or data changed before it was taken");

`endif

endmodule
