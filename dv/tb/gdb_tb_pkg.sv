// =============================================================================
// gdb_tb_pkg.sv : top-level testbench classes
// =============================================================================

package gdb_tb_pkg;

  import gdb_pkg::*;
  import gdb_ref_pkg::*;

  // Packed table fields are widened into int arithmetic on purpose
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  `include "gdb_tb_items.svh"
  `include "gdb_onu_population.svh"
  `include "gdb_port_setup.svh"
  `include "gdb_apb_driver.svh"
  `include "gdb_framer.svh"
  `include "gdb_burst_receiver.svh"
  `include "gdb_hint_source.svh"
  `include "gdb_tb_coverage.svh"
  `include "gdb_tb_sampler.svh"
  `include "gdb_scoreboard.svh"
  `include "gdb_reg_model.svh"
  `include "gdb_env.svh"
  `include "gdb_rand_config.svh"
  `include "gdb_test_base.svh"

endpackage
