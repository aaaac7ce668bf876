// =============================================================================
// fv_gather_charges.sv : Gather with its ONU charges seen as their sum
// =============================================================================

module fv_gather_charges
  import gdb_pkg::*;
  import gdb_solver_pkg::*;
#(
    parameter int unsigned LIST_SIZE = GRANTS_PER_LIST,
    parameter int unsigned PROFILES  = PROFILES_PER_PORT
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,
    input  logic           [       SFC_W-1:0]             i_frame,
    input  logic           [      WORD_W-1:0]             i_min_grant,
    input  logic           [   SETTING_W-1:0]             i_report_words,
    input  logic           [   SETTING_W-1:0]             i_mgmt_words,
    input  logic           [      WORD_W-1:0]             i_probe_words,
    input  logic           [   SETTING_W-1:0]             i_poll_slots,
    input  logic           [    PROFILES-1:0][WORD_W-1:0] i_overheads,
    input  logic           [WORK_COUNT_W-1:0]             i_extra_limit,
    input  logic                                          i_walk_valid,
    input  walk_entry_t                                   i_walk_entry,
    input  logic                                          i_walk_empty,
    output logic                                          o_decision_valid,
    output walk_decision_t                                o_decision,
    output logic                                          o_entitle_valid,
    output logic           [     ALLOC_W-1:0]             o_entitle_alloc,
    input  entitlement_t                                  i_entitlement,
    output logic                                          o_estimate_valid,
    output logic           [     ALLOC_W-1:0]             o_estimate_alloc,
    input  logic           [       OCC_W-1:0]             i_estimate,
    output logic                                          o_onu_read_valid,
    output logic           [       ONU_W-1:0]             o_onu_read_index,
    input  onu_entry_t                                    i_onu_entry,
    input  onu_live_t                                     i_onu_live,
    output logic                                          o_work_write,
    output logic           [ WORK_ADDR_W-1:0]             o_work_addr,
    output work_entry_t                                   o_work_data,
    output logic                                          o_hist_valid,
    output logic                                          o_hist_best_effort,
    output logic           [      WORD_W-1:0]             o_hist_extra,
    output logic           [    WEIGHT_W-1:0]             o_hist_weight,
    output logic                                          o_busy,
    output logic                                          o_done,
    output logic           [      POOL_W-1:0]             o_charges,
    output logic           [       SUM_W-1:0]             o_catchup,
    output logic           [       SUM_W-1:0]             o_na_demand,
    output logic           [      WSUM_W-1:0]             o_na_weight,
    output logic           [       SUM_W-1:0]             o_be_demand,
    output logic           [      WSUM_W-1:0]             o_be_weight,
    output logic           [WORK_COUNT_W-1:0]             o_work_count,
    output rotation_t                                     o_rotation
);

  logic [  POOL_W-1:0] guaranteed;
  logic [CHARGE_W-1:0] sharing_charge;

  gdb_solver_gather #(
      .LIST_SIZE(LIST_SIZE),
      .PROFILES (PROFILES)
  ) u_gather (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_start),
      .i_frame           (i_frame),
      .i_min_grant       (i_min_grant),
      .i_report_words    (i_report_words),
      .i_mgmt_words      (i_mgmt_words),
      .i_probe_words     (i_probe_words),
      .i_poll_slots      (i_poll_slots),
      .i_overheads       (i_overheads),
      .i_extra_limit     (i_extra_limit),
      .i_walk_valid      (i_walk_valid),
      .i_walk_entry      (i_walk_entry),
      .i_walk_empty      (i_walk_empty),
      .o_decision_valid  (o_decision_valid),
      .o_decision        (o_decision),
      .o_entitle_valid   (o_entitle_valid),
      .o_entitle_alloc   (o_entitle_alloc),
      .i_entitlement     (i_entitlement),
      .o_estimate_valid  (o_estimate_valid),
      .o_estimate_alloc  (o_estimate_alloc),
      .i_estimate        (i_estimate),
      .o_onu_read_valid  (o_onu_read_valid),
      .o_onu_read_index  (o_onu_read_index),
      .i_onu_entry       (i_onu_entry),
      .i_onu_live        (i_onu_live),
      .o_work_write      (o_work_write),
      .o_work_addr       (o_work_addr),
      .o_work_data       (o_work_data),
      .o_hist_valid      (o_hist_valid),
      .o_hist_best_effort(o_hist_best_effort),
      .o_hist_extra      (o_hist_extra),
      .o_hist_weight     (o_hist_weight),
      .o_busy            (o_busy),
      .o_done            (o_done),
      .o_guaranteed      (guaranteed),
      .o_sharing_charge  (sharing_charge),
      .o_catchup         (o_catchup),
      .o_na_demand       (o_na_demand),
      .o_na_weight       (o_na_weight),
      .o_be_demand       (o_be_demand),
      .o_be_weight       (o_be_weight),
      .o_work_count      (o_work_count),
      .o_rotation        (o_rotation)
  );

  // The solver takes both charges off its pool in one sum
  assign o_charges = guaranteed + POOL_W'(sharing_charge);

endmodule
