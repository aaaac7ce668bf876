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
  `include "test_hint_copy.svh"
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
  `include "test_commit_moves_allocation.svh"
  `include "test_fallback_repeated.svh"
  `include "test_fallback_reevaluates_windows.svh"
  `include "test_receive_offset_reach.svh"
  `include "test_fixed_period_windows.svh"
  `include "test_assured_late_in_walk.svh"
  `include "test_list_slots_full_load.svh"
  `include "test_split_reserve_frame_end.svh"
  `include "test_poll_drained_allocation.svh"
  `include "test_polls_while_asleep.svh"
  `include "test_rotation_left_out_allocation.svh"
  `include "test_rotation_unlink_head.svh"
  `include "test_monitor_activation_freeze.svh"
  `include "test_leftover_fill_overhead.svh"
  `include "test_deadline_in_grant_phase.svh"
  `include "test_circuit_emulation_sizes.svh"
  `include "test_ranging.svh"
  `include "test_traffic_monitor.svh"
  `include "test_power_wake.svh"
  `include "test_fill_charge_without_grant.svh"
  `include "test_wake_report_discovery_frame.svh"
  `include "test_supervision_populations.svh"
  `include "test_wake_during_copy.svh"
  `include "test_wake_cutoff_backlog.svh"
  `include "test_power_write_after_copy.svh"
  `include "test_supervisor_settings_at_commit.svh"
  `include "test_supervisor_port_disable.svh"
  `include "test_burst_event_onu_range.svh"
  `include "test_burst_event_onu_out_of_range.svh"
  `include "test_ranging_limit_during_commit.svh"
  `include "test_ranging_cutoff.svh"
  `include "test_stream_stalls.svh"
  `include "test_table_read_at_copy_end.svh"
  `include "test_list_entries_exhausted.svh"
  `include "test_fallback_four_ports.svh"
  `include "test_frame_sync_pulses.svh"
  `include "test_supervisor_discovery_window.svh"
  `include "test_swap_sweep_onu.svh"
  `include "test_activation_release_cutoff.svh"
  `include "test_fallback_empty_late.svh"
  `include "test_fallback_two_ports.svh"
  `include "test_target_latency_swap_frame.svh"
  `include "test_supervisor_sync_pulse_drain.svh"
  `include "test_swap_frame_deadline.svh"
  `include "test_random.svh"
  `include "gdb_ecc_test_base.svh"
  `include "test_ecc_error_reporting.svh"
  `include "test_ecc_inject_scrub.svh"
  `include "test_ecc_table_copy_repair.svh"
  `include "test_ecc_link_rebuild.svh"
  `include "test_ecc_window_gap.svh"
  `include "test_ecc_phase_entry.svh"
  `include "test_ecc_cold_start.svh"
  `include "test_ecc_ranging_onu.svh"
  `include "test_ecc_scrub_meetings.svh"
  `include "test_ecc_demand_landing.svh"
  `include "test_ecc_occupancy_readers.svh"
  `include "test_ecc_link_writes.svh"
  `include "test_ecc_sla_size_column.svh"
  `include "test_ecc_sla_copy_stream.svh"
  `include "test_ecc_list_burst_marks.svh"
  `include "test_ecc_random.svh"

  // Tests are chosen with +TEST=name
  function automatic gdb_test_base create_test(string name);
    test_end_to_end                    end_to_end;
    test_commit_rejects                commit_rejects;
    test_commit_during_solve           commit_during_solve;
    test_shadow_write_during_commit    shadow_write_during_commit;
    test_report_after_cutoff           report_after_cutoff;
    test_hint_cutoff                   hint_cutoff;
    test_hint_copy                     hint_copy;
    test_fallback_missed_deadline      fallback_missed_deadline;
    test_deadline_four_queued_solves   deadline_four_queued_solves;
    test_wake_in_discovery_frame       wake_in_discovery_frame;
    test_eqd_change_against_lc_window  eqd_change_against_lc_window;
    test_report_fifo_full              report_fifo_full;
    test_grant_backpressure            grant_backpressure;
    test_reset_mid_traffic             reset_mid_traffic;
    test_random_initial_state          random_initial_state;
    test_target_latency                target_latency;
    test_target_efficiency             target_efficiency;
    test_target_activity               target_activity;
    test_target_stability              target_stability;
    test_report_tag_rule               report_tag_rule;
    test_sync_loss                     sync_loss;
    test_malformed_inputs              malformed_inputs;
    test_burst_supervisor              burst_supervisor;
    test_commit_moves_allocation       commit_moves_allocation;
    test_fallback_repeated             fallback_repeated;
    test_fallback_reevaluates_windows  fallback_reevaluates_windows;
    test_receive_offset_reach          receive_offset_reach;
    test_fixed_period_windows          fixed_period_windows;
    test_assured_late_in_walk          assured_late_in_walk;
    test_list_slots_full_load          list_slots_full_load;
    test_split_reserve_frame_end       split_reserve_frame_end;
    test_poll_drained_allocation       poll_drained_allocation;
    test_polls_while_asleep            polls_while_asleep;
    test_rotation_left_out_allocation  rotation_left_out_allocation;
    test_rotation_unlink_head          rotation_unlink_head;
    test_monitor_activation_freeze     monitor_activation_freeze;
    test_leftover_fill_overhead        leftover_fill_overhead;
    test_deadline_in_grant_phase       deadline_in_grant_phase;
    test_circuit_emulation_sizes       circuit_emulation_sizes;
    test_ranging                       ranging;
    test_traffic_monitor               traffic_monitor;
    test_power_wake                    power_wake;
    test_fill_charge_without_grant     fill_charge_without_grant;
    test_wake_report_discovery_frame   wake_report_discovery_frame;
    test_supervision_populations       supervision_populations;
    test_wake_during_copy              wake_during_copy;
    test_wake_cutoff_backlog           wake_cutoff_backlog;
    test_power_write_after_copy        power_write_after_copy;
    test_supervisor_settings_at_commit supervisor_settings_at_commit;
    test_supervisor_port_disable       supervisor_port_disable;
    test_burst_event_onu_range         burst_event_onu_range;
    test_burst_event_onu_out_of_range  burst_event_onu_out_of_range;
    test_ranging_limit_during_commit   ranging_limit_during_commit;
    test_ranging_cutoff                ranging_cutoff;
    test_stream_stalls                 stream_stalls;
    test_table_read_at_copy_end        table_read_at_copy_end;
    test_list_entries_exhausted        list_entries_exhausted;
    test_fallback_four_ports           fallback_four_ports;
    test_frame_sync_pulses             frame_sync_pulses;
    test_supervisor_discovery_window   supervisor_discovery_window;
    test_swap_sweep_onu                swap_sweep_onu;
    test_activation_release_cutoff     activation_release_cutoff;
    test_fallback_empty_late           fallback_empty_late;
    test_fallback_two_ports            fallback_two_ports;
    test_target_latency_swap_frame     target_latency_swap_frame;
    test_supervisor_sync_pulse_drain   supervisor_sync_pulse_drain;
    test_swap_frame_deadline           swap_frame_deadline;
    test_random                        random_banks;
    test_ecc_error_reporting           ecc_error_reporting;
    test_ecc_inject_scrub              ecc_inject_scrub;
    test_ecc_table_copy_repair         ecc_table_copy_repair;
    test_ecc_link_rebuild              ecc_link_rebuild;
    test_ecc_window_gap                ecc_window_gap;
    test_ecc_phase_entry               ecc_phase_entry;
    test_ecc_cold_start                ecc_cold_start;
    test_ecc_ranging_onu               ecc_ranging_onu;
    test_ecc_scrub_meetings            ecc_scrub_meetings;
    test_ecc_demand_landing            ecc_demand_landing;
    test_ecc_occupancy_readers         ecc_occupancy_readers;
    test_ecc_link_writes               ecc_link_writes;
    test_ecc_sla_size_column           ecc_sla_size_column;
    test_ecc_sla_copy_stream           ecc_sla_copy_stream;
    test_ecc_list_burst_marks          ecc_list_burst_marks;
    test_ecc_random                    ecc_random;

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
      "test_hint_copy": begin
        hint_copy = new();
        return hint_copy;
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
      "test_commit_moves_allocation": begin
        commit_moves_allocation = new();
        return commit_moves_allocation;
      end
      "test_fallback_repeated": begin
        fallback_repeated = new();
        return fallback_repeated;
      end
      "test_fallback_reevaluates_windows": begin
        fallback_reevaluates_windows = new();
        return fallback_reevaluates_windows;
      end
      "test_receive_offset_reach": begin
        receive_offset_reach = new();
        return receive_offset_reach;
      end
      "test_fixed_period_windows": begin
        fixed_period_windows = new();
        return fixed_period_windows;
      end
      "test_assured_late_in_walk": begin
        assured_late_in_walk = new();
        return assured_late_in_walk;
      end
      "test_list_slots_full_load": begin
        list_slots_full_load = new();
        return list_slots_full_load;
      end
      "test_split_reserve_frame_end": begin
        split_reserve_frame_end = new();
        return split_reserve_frame_end;
      end
      "test_poll_drained_allocation": begin
        poll_drained_allocation = new();
        return poll_drained_allocation;
      end
      "test_polls_while_asleep": begin
        polls_while_asleep = new();
        return polls_while_asleep;
      end
      "test_rotation_left_out_allocation": begin
        rotation_left_out_allocation = new();
        return rotation_left_out_allocation;
      end
      "test_rotation_unlink_head": begin
        rotation_unlink_head = new();
        return rotation_unlink_head;
      end
      "test_monitor_activation_freeze": begin
        monitor_activation_freeze = new();
        return monitor_activation_freeze;
      end
      "test_leftover_fill_overhead": begin
        leftover_fill_overhead = new();
        return leftover_fill_overhead;
      end
      "test_deadline_in_grant_phase": begin
        deadline_in_grant_phase = new();
        return deadline_in_grant_phase;
      end
      "test_circuit_emulation_sizes": begin
        circuit_emulation_sizes = new();
        return circuit_emulation_sizes;
      end
      "test_ranging": begin
        ranging = new();
        return ranging;
      end
      "test_traffic_monitor": begin
        traffic_monitor = new();
        return traffic_monitor;
      end
      "test_power_wake": begin
        power_wake = new();
        return power_wake;
      end
      "test_fill_charge_without_grant": begin
        fill_charge_without_grant = new();
        return fill_charge_without_grant;
      end
      "test_wake_report_discovery_frame": begin
        wake_report_discovery_frame = new();
        return wake_report_discovery_frame;
      end
      "test_supervision_populations": begin
        supervision_populations = new();
        return supervision_populations;
      end
      "test_wake_during_copy": begin
        wake_during_copy = new();
        return wake_during_copy;
      end
      "test_wake_cutoff_backlog": begin
        wake_cutoff_backlog = new();
        return wake_cutoff_backlog;
      end
      "test_power_write_after_copy": begin
        power_write_after_copy = new();
        return power_write_after_copy;
      end
      "test_supervisor_settings_at_commit": begin
        supervisor_settings_at_commit = new();
        return supervisor_settings_at_commit;
      end
      "test_supervisor_port_disable": begin
        supervisor_port_disable = new();
        return supervisor_port_disable;
      end
      "test_burst_event_onu_range": begin
        burst_event_onu_range = new();
        return burst_event_onu_range;
      end
      "test_burst_event_onu_out_of_range": begin
        burst_event_onu_out_of_range = new();
        return burst_event_onu_out_of_range;
      end
      "test_ranging_limit_during_commit": begin
        ranging_limit_during_commit = new();
        return ranging_limit_during_commit;
      end
      "test_ranging_cutoff": begin
        ranging_cutoff = new();
        return ranging_cutoff;
      end
      "test_stream_stalls": begin
        stream_stalls = new();
        return stream_stalls;
      end
      "test_table_read_at_copy_end": begin
        table_read_at_copy_end = new();
        return table_read_at_copy_end;
      end
      "test_list_entries_exhausted": begin
        list_entries_exhausted = new();
        return list_entries_exhausted;
      end
      "test_fallback_four_ports": begin
        fallback_four_ports = new();
        return fallback_four_ports;
      end
      "test_frame_sync_pulses": begin
        frame_sync_pulses = new();
        return frame_sync_pulses;
      end
      "test_supervisor_discovery_window": begin
        supervisor_discovery_window = new();
        return supervisor_discovery_window;
      end
      "test_swap_sweep_onu": begin
        swap_sweep_onu = new();
        return swap_sweep_onu;
      end
      "test_activation_release_cutoff": begin
        activation_release_cutoff = new();
        return activation_release_cutoff;
      end
      "test_fallback_empty_late": begin
        fallback_empty_late = new();
        return fallback_empty_late;
      end
      "test_fallback_two_ports": begin
        fallback_two_ports = new();
        return fallback_two_ports;
      end
      "test_target_latency_swap_frame": begin
        target_latency_swap_frame = new();
        return target_latency_swap_frame;
      end
      "test_supervisor_sync_pulse_drain": begin
        supervisor_sync_pulse_drain = new();
        return supervisor_sync_pulse_drain;
      end
      "test_swap_frame_deadline": begin
        swap_frame_deadline = new();
        return swap_frame_deadline;
      end
      "test_random": begin
        random_banks = new();
        return random_banks;
      end
      "test_ecc_error_reporting": begin
        ecc_error_reporting = new();
        return ecc_error_reporting;
      end
      "test_ecc_inject_scrub": begin
        ecc_inject_scrub = new();
        return ecc_inject_scrub;
      end
      "test_ecc_table_copy_repair": begin
        ecc_table_copy_repair = new();
        return ecc_table_copy_repair;
      end
      "test_ecc_link_rebuild": begin
        ecc_link_rebuild = new();
        return ecc_link_rebuild;
      end
      "test_ecc_occupancy_readers": begin
        ecc_occupancy_readers = new();
        return ecc_occupancy_readers;
      end
      "test_ecc_link_writes": begin
        ecc_link_writes = new();
        return ecc_link_writes;
      end
      "test_ecc_window_gap": begin
        ecc_window_gap = new();
        return ecc_window_gap;
      end
      "test_ecc_phase_entry": begin
        ecc_phase_entry = new();
        return ecc_phase_entry;
      end
      "test_ecc_cold_start": begin
        ecc_cold_start = new();
        return ecc_cold_start;
      end
      "test_ecc_ranging_onu": begin
        ecc_ranging_onu = new();
        return ecc_ranging_onu;
      end
      "test_ecc_scrub_meetings": begin
        ecc_scrub_meetings = new();
        return ecc_scrub_meetings;
      end
      "test_ecc_demand_landing": begin
        ecc_demand_landing = new();
        return ecc_demand_landing;
      end
      "test_ecc_sla_size_column": begin
        ecc_sla_size_column = new();
        return ecc_sla_size_column;
      end
      "test_ecc_sla_copy_stream": begin
        ecc_sla_copy_stream = new();
        return ecc_sla_copy_stream;
      end
      "test_ecc_list_burst_marks": begin
        ecc_list_burst_marks = new();
        return ecc_list_burst_marks;
      end
      "test_ecc_random": begin
        ecc_random = new();
        return ecc_random;
      end
      default: return null;
    endcase
  endfunction

endpackage
