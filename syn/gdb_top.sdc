# =============================================================================
# gdb_top.sdc : clock and port timing of the scheduler
# =============================================================================

# The ASAP7 standard cell libraries count time in ps and capacitance in fF,
# so every figure below is in those units. The same file serves every unit
# top, which has the same clock and reset port names as gdb_top.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period        3215
set clock_insertion     800
set setup_uncertainty   100
set hold_uncertainty    20

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# The port delays are referred to a virtual clock that reaches the flops of
# the neighbouring blocks as late as the tree reaches ours. Without it, every
# flop behind a port, the synchronous reset included, sees the whole insertion
# delay as a hold violation once the tree is built. The figure is the
# insertion delay that the router's tree reached at the flops of the largest
# unit. It also stands for our own tree until that is built, so that port
# paths are neither helped nor hurt before clock tree synthesis.
create_clock -name io_clk -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks io_clk]
set_clock_latency $clock_insertion [get_clocks i_clk]

set_clock_uncertainty -setup $setup_uncertainty [get_clocks {i_clk io_clk}]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks {i_clk io_clk}]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# Every port is driven and sampled by a flop of the neighbouring block on
# the same clock. The late figures leave that block about a third of the
# period for its own logic and wire. The early figures stand for a direct
# flop to flop hop, and give hold repair something to check at the ports.
set input_delay_max     [expr {0.30 * $clock_period}]
set input_delay_min     50
set output_delay_max    [expr {0.30 * $clock_period}]
set output_delay_min    10

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock io_clk $data_inputs
set_input_delay  -min $input_delay_min  -clock io_clk $data_inputs
set_output_delay -max $output_delay_max -clock io_clk [all_outputs]
set_output_delay -min $output_delay_min -clock io_clk [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The synchronous reset comes from the line card's reset synchronizer, which
# must be placed at the edge of this block, so its flop is given a tenth of
# the period outside the block instead of the third of the data inputs.
# Inside, the reset reaches the reset gate of every flop and one gate at each
# stream ready, and no other logic, so every reset path is the reset tree and
# one gate. The layout builds that tree, which the synthesis path reports
# still show as one unbuffered net.
set reset_delay_max     [expr {0.10 * $clock_period}]

set_input_delay -max $reset_delay_max -clock io_clk [get_ports i_rst_n]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# None. The reset is synchronous and is timed as data within one cycle, with
# the input delay given above, and every other path stays within one cycle.
