# =============================================================================
# power.mk : power of routed netlists under the activity test
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

POWER_DIR      := $(BUILD)/power
POWER_TEST     := test_target_activity
POWER_WINDOWS  := all tenth
POWER_SCRIPT   := syn/power.tcl
POWER_NETLIST  := syn/power_netlist.py
POWER_ACTIVITY := syn/power_activity.py
POWER_SUMMARY  := syn/power_summary.py
POWER_JOBS     ?= 2
# The netlist runs of gdb_solver took 18 and 27 minutes for the two windows
# on a loaded machine, and those of gdb_power 9 and 14. gdb_top has not been
# run, and the limit leaves it room.
POWER_TIMEOUT  ?= 14400

# The testbench counts time in ps (dv/tests/tests.f), and so do its window
# lines and the activity file.
POWER_TIME_UNIT := 1 ps

# Below this share of pins with simulated activity the analysis would report
# mostly its own default activity rather than the test's.
POWER_MIN_ANNOTATED ?= 95

# Typical corner (TT, regular threshold, 0.7 V, 25 C) of the platform. The
# Liberty views of the macros that the netlist holds are added, which have
# one corner only.
POWER_CELL_LIBS := AO_RVT_TT_nldm_211120.lib.gz \
                   INVBUF_RVT_TT_nldm_220122.lib.gz \
                   OA_RVT_TT_nldm_211120.lib.gz \
                   SEQ_RVT_TT_nldm_220123.lib \
                   SIMPLE_RVT_TT_nldm_211120.lib.gz
POWER_LIBS      := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(POWER_CELL_LIBS))

# Instance of each block in the top-level testbench, as the simulator names
# it. Of the four frame timers the first is taken.
POWER_SCOPE_gdb_top              := tb_top.dut
POWER_SCOPE_gdb_regs             := tb_top.dut.u_regs
POWER_SCOPE_gdb_report_ingress   := tb_top.dut.u_ingress
POWER_SCOPE_gdb_credit_engine    := tb_top.dut.u_credit
POWER_SCOPE_gdb_solver           := tb_top.dut.u_solver
POWER_SCOPE_gdb_placer           := tb_top.dut.u_placer
POWER_SCOPE_gdb_grant_output     := tb_top.dut.u_grant_output
POWER_SCOPE_gdb_discovery        := tb_top.dut.u_discovery
POWER_SCOPE_gdb_power            := tb_top.dut.u_power
POWER_SCOPE_gdb_traffic_monitor  := tb_top.dut.u_monitor
POWER_SCOPE_gdb_burst_supervisor := tb_top.dut.u_supervisor
POWER_SCOPE_gdb_frame_timer      := tb_top.dut.g_timer[0].u_frame_timer

POWER_RTL_RESULT := $(POWER_DIR)/rtl.result
POWER_RESULTS    := $(foreach unit,$(UNITS),$(addprefix $(POWER_DIR)/$(unit)/,\
                      $(addsuffix .result,$(POWER_WINDOWS))))

power_unit   = $(firstword $(subst /, ,$(1)))
power_window = $(lastword $(subst /, ,$(1)))

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

.PHONY: power power-results

power:
	@rm -rf $(POWER_RTL_RESULT) $(POWER_RESULTS) $(POWER_DIR)/summary.txt
	@$(MAKE) --no-print-directory -j$(POWER_JOBS) -k power-results
	@first=1; \
	for result in $(POWER_RESULTS); do \
	  summary=$${result%.result}/summary.txt; \
	  if [[ -f $$summary ]]; then \
	    if ((first)); then head -n 1 $$summary; first=0; fi; \
	    tail -n 1 $$summary; \
	  fi; \
	done | tee $(POWER_DIR)/summary.txt
	@$(call summarize,power,$(POWER_RTL_RESULT) $(POWER_RESULTS))

power-results: $(POWER_RESULTS)

# -----------------------------------------------------------------------------
# Activity windows
# -----------------------------------------------------------------------------

# The activity test on the RTL prints the window of each of its two
# measurements. The netlist runs take their activity over the same windows
# and must print the same ones.
$(POWER_RTL_RESULT): force
	$(call run_test,$@,$(POWER_DIR)/rtl.log,$(TOP_TEST_LIST),$(TOP_TEST_TOP),$(SEED),\
	  +TEST=$(POWER_TEST),$(POWER_TEST))

# -----------------------------------------------------------------------------
# Netlist run and power of one window
# -----------------------------------------------------------------------------

# The routed netlist of make pnr takes the place of its block's RTL in the
# top-level testbench, which runs the activity test up to the end of the
# window and writes the activity of the block's nets from its start. The
# nets' activity is carried to the cell pins, and the analysis reads it into
# the routed database with the extracted parasitics at the typical corner.
# A block laid out at a reduced size does not fit the testbench.
$(POWER_DIR)/%.result: force $(POWER_RTL_RESULT)
	@unit=$(call power_unit,$*); \
	window=$(call power_window,$*); \
	folder=$(POWER_DIR)/$*; \
	results=$(call layout_results,$(call power_unit,$*)); \
	scope='$(POWER_SCOPE_$(call power_unit,$*))'; \
	rm -rf $$folder && mkdir -p $$folder; \
	line="$$(grep -E "^activity window $$window: from [0-9]+ to [0-9]+$$" $(POWER_DIR)/rtl.log | tail -n 1)"; \
	if [[ "$$(cat $(POWER_RTL_RESULT) 2>/dev/null)" != pass ]]; then \
	  echo "fail: $(POWER_TEST) does not pass on the RTL, see $(POWER_DIR)/rtl.log" > $@; \
	  exit 0; \
	elif [[ -z "$$line" ]]; then \
	  echo "fail: no window $$window in $(POWER_DIR)/rtl.log" > $@; \
	  exit 0; \
	elif [[ -z "$$scope" ]]; then \
	  echo "fail: no instance of $$unit in the testbench (POWER_SCOPE_$$unit)" > $@; \
	  exit 0; \
	elif [[ -n "$(call layout_params,$(call power_unit,$*))" ]]; then \
	  echo "fail: $$unit is laid out at a reduced size ($(call layout_params,$(call power_unit,$*))), which does not fit the testbench" > $@; \
	  exit 0; \
	fi; \
	for file in 6_final.v 6_final.odb 6_final.spef; do \
	  if [[ ! -f $$results/$$file ]]; then \
	    echo "fail: no $$results/$$file, run make pnr first" > $@; \
	    exit 0; \
	  fi; \
	done; \
	start="$$(awk '{ print $$5 }' <<< "$$line")"; \
	end="$$(awk '{ print $$7 }' <<< "$$line")"; \
	macros="$$(grep -o -w -E '$(subst $(layout_space),|,$(MACRO_NAMES))' $$results/6_final.v | sort -u)"; \
	if ! python3 $(POWER_NETLIST) --unit $$unit --netlist $$results/6_final.v \
	       --tests $(TOP_TEST_LIST) --top-list rtl/gdb_top.f --cells $(GATE_CELL_MODELS) \
	       --out $$folder > $$folder/netlist.log 2>&1; then \
	  echo "fail: no file list, see $$folder/netlist.log" > $@; \
	  exit 0; \
	fi; \
	started=$$(date +%s); \
	timeout $(POWER_TIMEOUT) $(call POWER_SIM_RUN,$$folder/sim.f,$(TOP_TEST_TOP),$(SEED),\
	  +TEST=$(POWER_TEST),$$folder/nets.saif,"$$scope",$$start,$$end) \
	  > $$folder/sim.log 2>&1 < /dev/null; \
	status=$$?; \
	echo "$* $$(( $$(date +%s) - started )) s" > $$folder/sim.time; \
	if [[ $$status -eq 124 ]]; then \
	  echo "fail: netlist run timed out after $(POWER_TIMEOUT) s, see $$folder/sim.log" > $@; \
	  exit 0; \
	elif grep -q -E '^ERROR: |[Ee]rror:|[Ff]atal' $$folder/sim.log; then \
	  echo "fail: the netlist run reported an error, see $$folder/sim.log" > $@; \
	  exit 0; \
	elif ! grep -q -x -F "$$line" $$folder/sim.log; then \
	  echo "fail: the netlist run did not reach the window of the RTL, see $$folder/sim.log" > $@; \
	  exit 0; \
	fi; \
	if ! python3 $(POWER_ACTIVITY) --saif $$folder/nets.saif --netlist $$results/6_final.v \
	       --top $$unit --scope "$$(tr . / <<< "$$scope")" --window $$start $$end \
	       --time-unit "$(POWER_TIME_UNIT)" --out $$folder/pins.saif \
	       > $$folder/activity.txt 2>&1; then \
	  echo "fail: no pin activity, see $$folder/activity.txt" > $@; \
	  exit 0; \
	fi; \
	libs="$(POWER_LIBS)"; \
	for macro in $$macros; do \
	  libs="$$libs $(ASAP7_LIB_DIR)/$$macro.lib"; \
	done; \
	if ! POWER_LIBS="$$libs" POWER_DB=$$results/6_final.odb POWER_SDC=$(SYNTH_SDC) \
	     POWER_SPEF=$$results/6_final.spef POWER_SAIF=$$folder/pins.saif \
	     POWER_SCOPE="$$(tr . / <<< "$$scope")" POWER_OUT=$$folder \
	     timeout $(POWER_TIMEOUT) $(call POWER_RUN,$(POWER_SCRIPT)) \
	     > $$folder/power.log 2>&1 < /dev/null; then \
	  echo "fail: the power analysis stopped, see $$folder/power.log" > $@; \
	elif python3 $(POWER_SUMMARY) --unit $$unit --window $$window --folder $$folder \
	       --min-annotated $(POWER_MIN_ANNOTATED) > $$folder/summary.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "fail: $$(tail -n 1 $$folder/summary.log)" > $@; \
	fi
