// =============================================================================
// test_burst_event_onu_range.svh : ONU field of usage and idle-energy events
// =============================================================================

// The ONU field of every burst event of a known kind is range-checked. At
// the default sizes the seven-bit field cannot leave the range, so every
// value must pass: usage events for one silent allocation carry ONU 0, the
// allocation's own ONU, 64 and 127, and idle-energy events carry 0 and 127.
// All are applied, none is counted as a burst-event error.
class test_burst_event_onu_range extends gdb_test_base;

  localparam int unsigned SILENT_ONU = 5;
  localparam int unsigned SILENT_ALLOC = 5;
  localparam int unsigned GRANTED = 16;

  int unsigned usage_onus [4] = '{0, SILENT_ONU, 64, ONUS_PER_PORT - 1};
  int unsigned energy_onus[2] = '{0, ONUS_PER_PORT - 1};

  function new();
    super.new("test_burst_event_onu_range");
    watchdog_cycles = 16 * FRAME_WORDS;
  endfunction

  function burst_event_t event_word(event_kind_e kind, int unsigned onu, int unsigned value_a,
                                    int unsigned value_b);
    burst_event_t word;
    word         = '0;
    word.kind    = kind;
    word.rx_tag  = TAG_W'(env.model.superframe(0));
    word.onu     = ONU_W'(onu);
    word.alloc   = ALLOC_W'(kind == EVENT_USAGE ? SILENT_ALLOC : 0);
    word.value_a = WORD_W'(value_a);
    word.value_b = 24'(value_b);
    return word;
  endfunction

  virtual task body();
    commit_result_t        result;
    gdb_port_setup         setup;
    logic           [31:0] data;
    longint                estimate;
    int unsigned           rogue;
    int unsigned           errors;

    setup = env.setups[0];
    reset_and_wait();
    standard_settings(0);
    standard_population(0, 8, 1, 200);
    setup.set_alloc(SILENT_ALLOC, SILENT_ONU, 0, TIER_BEST_EFFORT, 10, 0, 0, 400, 4000);
    env.populations[0].behaviour[SILENT_ONU] = ONU_SILENT;
    env.populations[0].set_load(SILENT_ALLOC, 0);
    env.configure_port(0, result);
    env.seed_reports(0);
    arm_lists(0);
    env.wait_frames(0, 2);
    check_port_events(0, 16'h1400, "before the events");

    // Far from the bursts and the cutoff of the frame
    env.wait_position(0, cutoff + 6000);
    env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW + APB_ADDR_W'(8 *
                                                                                    SILENT_ALLOC),
                     data);
    estimate = data[23:0];
    foreach (usage_onus[i]) begin
      env.receivers[0].event_queue.push_back(event_word(EVENT_USAGE, usage_onus[i], GRANTED, GRANTED
                                             ));
      estimate += (32 * GRANTED > estimate) ? (32 * GRANTED - estimate) >> 1 : 0;
    end
    foreach (energy_onus[i]) begin
      env.receivers[0].event_queue.push_back(event_word(EVENT_IDLE_ENERGY, energy_onus[i],
                                                        cutoff + 6000, 0));
    end
    env.wait_cycles(200);

    env.regs.read_ok(env.regs.port_base(0) + env.regs.ESTIMATE_WINDOW + APB_ADDR_W'(8 *
                                                                                    SILENT_ALLOC),
                     data);
    check(data[23:0] == estimate && data[23:0] == env.model.port[0].estimate[SILENT_ALLOC],
          $sformatf("estimate %0d after the usage events, %0d expected, model %0d", data[23:0],
                    estimate, env.model.port[0].estimate[SILENT_ALLOC]));
    env.regs.read_event_count(0, EVENT_ROGUE, rogue);
    env.regs.read_event_count(0, EVENT_BURST_ERROR, errors);
    check(rogue == $size(energy_onus) && errors == 0, $sformatf(
          "rogue events %0d, burst-event errors %0d after %0d idle-energy events",
          rogue,
          errors,
          $size(energy_onus)
          ));
    check(env.model.read_event_count(0, EVENT_ROGUE) == rogue &&
          env.model.read_event_count(0, EVENT_BURST_ERROR) == errors,
          "rogue and burst-event error counts differ from the model");
    env.wait_frames(0, 2);
    check_lists(0, 3);
  endtask

endclass
