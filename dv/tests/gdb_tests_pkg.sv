// =============================================================================
// gdb_tests_pkg.sv : top-level tests and their selection by name
// =============================================================================

package gdb_tests_pkg;

  import gdb_pkg::*;
  import gdb_ref_pkg::*;
  import gdb_tb_pkg::*;

  // Packed table fields are widened into int arithmetic on purpose
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  `include "test_end_to_end.svh"
  `include "test_commit_rejects.svh"
  `include "test_commit_during_solve.svh"
  `include "test_shadow_write_during_commit.svh"
  `include "test_report_after_cutoff.svh"
  `include "test_hint_cutoff.svh"
  `include "test_fallback_missed_deadline.svh"
  `include "test_deadline_four_queued_solves.svh"
  `include "test_wake_in_discovery_frame.svh"
  `include "test_eqd_change_against_lc_window.svh"
  `include "test_report_fifo_full.svh"
  `include "test_grant_backpressure.svh"
  `include "test_reset_mid_traffic.svh"
  `include "test_random_initial_state.svh"
  `include "test_target_latency.svh"
  `include "test_target_efficiency.svh"
  `include "test_target_activity.svh"
  `include "test_target_stability.svh"
  `include "test_report_tag_rule.svh"
  `include "test_sync_loss.svh"
  `include "test_malformed_inputs.svh"
  `include "test_burst_supervisor.svh"

  // Tests are chosen with +TEST=name
  function automatic gdb_test_base create_test(string name);
    test_end_to_end                   end_to_end;
    test_commit_rejects               commit_rejects;
    test_commit_during_solve          commit_during_solve;
    test_shadow_write_during_commit   shadow_write_during_commit;
    test_report_after_cutoff          report_after_cutoff;
    test_hint_cutoff                  hint_cutoff;
    test_fallback_missed_deadline     fallback_missed_deadline;
    test_deadline_four_queued_solves  deadline_four_queued_solves;
    test_wake_in_discovery_frame      wake_in_discovery_frame;
    test_eqd_change_against_lc_window eqd_change_against_lc_window;
    test_report_fifo_full             report_fifo_full;
    test_grant_backpressure           grant_backpressure;
    test_reset_mid_traffic            reset_mid_traffic;
    test_random_initial_state         random_initial_state;
    test_target_latency               target_latency;
    test_target_efficiency            target_efficiency;
    test_target_activity              target_activity;
    test_target_stability             target_stability;
    test_report_tag_rule              report_tag_rule;
    test_sync_loss                    sync_loss;
    test_malformed_inputs             malformed_inputs;
    test_burst_supervisor             burst_supervisor;

    case (name)
      "test_end_to_end": begin
        end_to_end = new();
        return end_to_end;
      end
      "test_commit_rejects": begin
        commit_rejects = new();
        return commit_rejects;
      end
      "test_commit_during_solve": begin
        commit_during_solve = new();
        return commit_during_solve;
      end
      "test_shadow_write_during_commit": begin
        shadow_write_during_commit = new();
        return shadow_write_during_commit;
      end
      "test_report_after_cutoff": begin
        report_after_cutoff = new();
        return report_after_cutoff;
      end
      "test_hint_cutoff": begin
        hint_cutoff = new();
        return hint_cutoff;
      end
      "test_fallback_missed_deadline": begin
        fallback_missed_deadline = new();
        return fallback_missed_deadline;
      end
      "test_deadline_four_queued_solves": begin
        deadline_four_queued_solves = new();
        return deadline_four_queued_solves;
      end
      "test_wake_in_discovery_frame": begin
        wake_in_discovery_frame = new();
        return wake_in_discovery_frame;
      end
      "test_eqd_change_against_lc_window": begin
        eqd_change_against_lc_window = new();
        return eqd_change_against_lc_window;
      end
      "test_report_fifo_full": begin
        report_fifo_full = new();
        return report_fifo_full;
      end
      "test_grant_backpressure": begin
        grant_backpressure = new();
        return grant_backpressure;
      end
      "test_reset_mid_traffic": begin
        reset_mid_traffic = new();
        return reset_mid_traffic;
      end
      "test_random_initial_state": begin
        random_initial_state = new();
        return random_initial_state;
      end
      "test_target_latency": begin
        target_latency = new();
        return target_latency;
      end
      "test_target_efficiency": begin
        target_efficiency = new();
        return target_efficiency;
      end
      "test_target_activity": begin
        target_activity = new();
        return target_activity;
      end
      "test_target_stability": begin
        target_stability = new();
        return target_stability;
      end
      "test_report_tag_rule": begin
        report_tag_rule = new();
        return report_tag_rule;
      end
      "test_sync_loss": begin
        sync_loss = new();
        return sync_loss;
      end
      "test_malformed_inputs": begin
        malformed_inputs = new();
        return malformed_inputs;
      end
      "test_burst_supervisor": begin
        burst_supervisor = new();
        return burst_supervisor;
      end
      default: return null;
    endcase
  endfunction

endpackage
