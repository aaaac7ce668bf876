# =============================================================================
# layout.mk : layout, equivalence and gate-level runs of the units
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

LAYOUT_DIR       := $(BUILD)/pnr
LAYOUT_CONFIG    := syn/config.mk
LAYOUT_CHECK     := syn/check_layout.py
LAYOUT_ABSTRACT  := syn/fix_macro_abstract.py
LAYOUT_JOBS      ?= 2
LAYOUT_CORES     ?= 2
LAYOUT_TIMEOUT   ?= 7200
LAYOUT_MAX_CELLS := 600000
EQUIV_BUDGET     ?= 1800
EQUIV_TIMEOUT    ?= 2400
GATE_FROM        ?= synth

# Units taken by default, which are every unit of gdb_top
LAYOUT_UNITS := gdb_frame_timer gdb_discovery gdb_burst_supervisor gdb_placer \
                gdb_grant_output gdb_power gdb_credit_engine gdb_traffic_monitor \
                gdb_solver gdb_report_ingress gdb_regs
UNITS        ?= $(LAYOUT_UNITS)

# Every unit and gdb_top itself (UNITS=gdb_top) are taken at full size, with
# every RAM in the macro that the product uses. The limit on cells after
# synthesis stands just over gdb_top, whose flat layout of 582,229 cells the
# router took in 98 minutes on four cores and at most 10.4 GB. A unit can
# still be taken at a reduced size for a trial, with top parameters as
# NAME=VALUE words in LAYOUT_PARAMS_<unit>, and the README then names that
# size.

# Macros whose abstract the layout takes from a corrected copy, written at
# run time into the unit's folder. The power stripes of the platform's
# register file abstract crowd its pins (fix_macro_abstract.py).
LAYOUT_FIXED_MACROS := fakeregfile_128x64

# Floorplan settings that differ from syn/config.mk, as NAME=VALUE words in
# LAYOUT_FLOORPLAN_<unit>.

# The discovery unit has 1,845 ports for about 3,000 cells, and at the
# common utilization its edge holds 1,296 pin positions, and at 25% 1,704.
LAYOUT_FLOORPLAN_gdb_discovery := LAYOUT_UTILIZATION=20

# At the common utilization and density the global routes of gdb_top kept an
# overflow of 2,256 tracks after the router's 30 extra iterations, which left
# the detailed router to clear it, so the whole block is given more room.
LAYOUT_FLOORPLAN_gdb_top := LAYOUT_UTILIZATION=35 LAYOUT_DENSITY=0.50

# The flat gdb_top takes over an hour and a half on a shared machine, so it
# has a time limit of its own, at about two and a half times that.
LAYOUT_TIMEOUT_gdb_top ?= 14400

layout_empty     :=
layout_space     := $(layout_empty) $(layout_empty)
layout_params    = $(LAYOUT_PARAMS_$(1))
layout_floorplan = $(LAYOUT_FLOORPLAN_$(1))
layout_timeout   = $(or $(LAYOUT_TIMEOUT_$(1)),$(LAYOUT_TIMEOUT))
layout_results   = $(LAYOUT_DIR)/$(1)/flow/results/asap7/$(1)/base
layout_reports   = $(LAYOUT_DIR)/$(1)/flow/reports/asap7/$(1)/base
layout_logs      = $(LAYOUT_DIR)/$(1)/flow/logs/asap7/$(1)/base

LAYOUT_RESULTS := $(addprefix $(LAYOUT_DIR)/,$(addsuffix /layout.result,$(UNITS)))
EQUIV_RESULTS  := $(addprefix $(LAYOUT_DIR)/,$(addsuffix /equivalence.result,$(UNITS)))
GATE_RESULTS   := $(addprefix $(LAYOUT_DIR)/,$(addsuffix /gate-$(GATE_FROM).result,$(UNITS)))

# Top-level tests that also run on the netlist of gdb_top when UNITS names
# it, as <name> or <name>@<seed> with the plusargs of TEST_ARGS_<name>. A
# netlist run takes fifteen to thirty times as long as the same test on the
# RTL.
GATE_TOP_TESTS   ?= test_end_to_end test_reset_mid_traffic
GATE_TOP_TIMEOUT ?= 5400
GATE_TOP_DIR     := $(LAYOUT_DIR)/gdb_top/gate-$(GATE_FROM)-top
GATE_TOP_RESULTS := $(if $(filter gdb_top,$(UNITS)),\
                      $(addprefix $(GATE_TOP_DIR)/,$(addsuffix .result,$(GATE_TOP_TESTS))))

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------

.PHONY: pnr equivalence gate-level layout-results equivalence-results gate-results

pnr:
	@rm -f $(LAYOUT_RESULTS) && mkdir -p $(LAYOUT_DIR)
	@$(MAKE) --no-print-directory -j$(LAYOUT_JOBS) -k layout-results
	@first=1; \
	for unit in $(UNITS); do \
	  summary=$(LAYOUT_DIR)/$$unit/summary.txt; \
	  if [[ -f $$summary ]]; then \
	    if ((first)); then head -n 1 $$summary; first=0; fi; \
	    tail -n +2 $$summary; \
	  fi; \
	done | tee $(LAYOUT_DIR)/summary.txt
	@$(call summarize,pnr,$(LAYOUT_RESULTS))

equivalence:
	@rm -f $(EQUIV_RESULTS)
	@$(MAKE) --no-print-directory -j$(LAYOUT_JOBS) -k equivalence-results
	@$(call summarize,pnr,$(EQUIV_RESULTS))

gate-level:
	@rm -f $(GATE_RESULTS) $(GATE_TOP_RESULTS)
	@$(MAKE) --no-print-directory -j$(LAYOUT_JOBS) -k gate-results
	@$(call summarize,pnr,$(GATE_RESULTS) $(GATE_TOP_RESULTS))

layout-results: $(LAYOUT_RESULTS)
equivalence-results: $(EQUIV_RESULTS)
gate-results: $(GATE_RESULTS) $(GATE_TOP_RESULTS)

# -----------------------------------------------------------------------------
# Synthesis and layout
# -----------------------------------------------------------------------------

# The netlist comes from the same synthesis script as make synth, with the
# stages kept for the equivalence check. The flow takes it as it is, and
# reads the macros that it holds. The stock flow runs in a make of its own,
# which must not see the settings of this one.
$(LAYOUT_DIR)/%/layout.result: force
	@rm -rf $(LAYOUT_DIR)/$* && mkdir -p $(LAYOUT_DIR)/$*/synth
	@folder=$(LAYOUT_DIR)/$*; \
	stages=$$folder/synth/stages; \
	if ! timeout $(SYNTH_TIMEOUT) $(call SYNTH_LAYOUT_RUN,$*,rtl/$*.f,$(SYNTH_SDC),$$folder/synth,$$stages,$(call layout_params,$*)) \
	     > $$folder/synth.log 2>&1 < /dev/null; then \
	  echo "fail: synthesis stopped, see $$folder/synth.log" > $@; \
	  exit 0; \
	fi; \
	cells="$$(awk 'NR == 2 { print $$4 }' $$folder/synth/summary.txt)"; \
	if [[ -z "$$cells" ]]; then \
	  echo "fail: no cell count in $$folder/synth/summary.txt" > $@; \
	  exit 0; \
	elif (( cells > $(LAYOUT_MAX_CELLS) )); then \
	  echo "fail: $$cells cells after synthesis, over $(LAYOUT_MAX_CELLS); take it at a reduced size (LAYOUT_PARAMS_$*)" > $@; \
	  exit 0; \
	fi; \
	macros="$$(grep -o -w -E '$(subst $(layout_space),|,$(MACRO_NAMES))' $$folder/synth/$*.v | sort -u | tr '\n' ' ')"; \
	mkdir -p $$folder/lef; \
	for macro in $$macros; do \
	  if [[ " $(LAYOUT_FIXED_MACROS) " == *" $$macro "* ]] && \
	     ! python3 $(LAYOUT_ABSTRACT) --platform $(FLOW_HOME)/platforms/asap7/lef/$$macro.lef \
	         --out $$folder/lef/$$macro.lef >> $$folder/abstract.log 2>&1; then \
	    echo "fail: no corrected abstract of $$macro, see $$folder/abstract.log" > $@; \
	    exit 0; \
	  fi; \
	done; \
	started=$$(date +%s); \
	env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS timeout $(call layout_timeout,$*) \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
	  WORK_HOME=$(abspath $(LAYOUT_DIR)/$*/flow) NUM_CORES=$(LAYOUT_CORES) \
	  LAYOUT_TOP=$* LAYOUT_NETLIST=$(abspath $(LAYOUT_DIR)/$*/synth/$*.v) \
	  LAYOUT_SYN_DIR=$(abspath syn) LAYOUT_MACROS="$$macros" \
	  LAYOUT_LEF_DIR=$(abspath $(LAYOUT_DIR)/$*/lef) LAYOUT_FIXED_MACROS="$(LAYOUT_FIXED_MACROS)" \
	  $(call layout_floorplan,$*) $(LAYOUT_FLOW_TOOLS) \
	  > $$folder/flow.log 2>&1 < /dev/null; \
	status=$$?; \
	echo "$* $$(( $$(date +%s) - started )) s" > $$folder/flow.time; \
	if [[ $$status -eq 124 ]]; then \
	  echo "fail: layout timed out after $(call layout_timeout,$*) s, see $$folder/flow.log" > $@; \
	elif [[ $$status -ne 0 ]]; then \
	  echo "fail: layout stopped with exit $$status, see $$folder/flow.log" > $@; \
	elif python3 $(LAYOUT_CHECK) --top $* \
	       --reports $(call layout_reports,$*) --logs $(call layout_logs,$*) \
	       --results $(call layout_results,$*) --out $$folder/summary.txt \
	       > $$folder/check.log 2>&1; then \
	  echo pass > $@; \
	else \
	  echo "fail: $$(tail -n 1 $$folder/check.log)" > $@; \
	fi

# -----------------------------------------------------------------------------
# Equivalence of the routed netlist
# -----------------------------------------------------------------------------

# The checker runs in a folder of its own with its inputs one folder below.
# Only its exit 0 passes: no answer within the budget is a failure.
$(LAYOUT_DIR)/%/equivalence.result: force
	@folder=$(LAYOUT_DIR)/$*/equivalence; \
	rm -rf $$folder && mkdir -p $$folder/in; \
	routed=$(call layout_results,$*)/6_final.v; \
	if [[ ! -f $$routed || ! -d $(LAYOUT_DIR)/$*/synth/stages ]]; then \
	  echo "fail: no routed netlist or stages, run make pnr first" > $@; \
	  exit 0; \
	fi; \
	cp $$routed $$folder/in/net.v; \
	cp -r $(LAYOUT_DIR)/$*/synth/stages $$folder/in/stages; \
	if ! timeout $(SYNTH_TIMEOUT) $(call EQUIV_REF_RUN,$*,rtl/$*.f,$$folder/in/ref.v,$(call layout_params,$*)) \
	     > $$folder/reference.log 2>&1 < /dev/null; then \
	  echo "fail: no reference, see $$folder/reference.log" > $@; \
	  exit 0; \
	fi; \
	started=$$(date +%s); \
	timeout $(EQUIV_TIMEOUT) $(call EQUIV_RUN,$$folder,$*,$(EQUIV_BUDGET)) > $$folder/run.log 2>&1 < /dev/null; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - started )); \
	echo "$* $$seconds s" > $$folder/time.txt; \
	case $$status in \
	  0) echo pass > $@ ;; \
	  1) echo "fail: not equivalent after $$seconds s, see $$folder/run.log" > $@ ;; \
	  2) echo "fail: no answer after $$seconds s, see $$folder/run.log" > $@ ;; \
	  124) echo "fail: timed out after $(EQUIV_TIMEOUT) s, see $$folder/run.log" > $@ ;; \
	  *) echo "fail: exit $$status after $$seconds s, see $$folder/run.log" > $@ ;; \
	esac

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

GATE_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RESET_CHECK := dv/gate/reset_check.py
GATE_RESET_CYCLES ?= 16
GATE_WATCH_CYCLES ?= 256

# Unit tests that also run on the synthesized netlist. Their testbenches
# instantiate the unit at its default size and reach no signal inside it.
GATE_UNIT_TESTS ?= gdb_power:power gdb_top:top_smoke

# GATE_FROM=routed takes the routed netlist of make pnr. Otherwise a block
# takes the synthesized netlist of make pnr, or that of make synth where it
# is too large for layout.
gate_netlist = $(strip $(if $(filter routed,$(GATE_FROM)),$(call layout_results,$(1))/6_final.v,\
                 $(firstword $(wildcard $(LAYOUT_DIR)/$(1)/synth/$(1).v $(BUILD)/synth/$(1)/$(1).v) \
                 $(LAYOUT_DIR)/$(1)/synth/$(1).v)))

gate_unit_test = $(patsubst $(1):%,%,$(filter $(1):%,$(GATE_UNIT_TESTS)))

# The synthesized netlist starts from unknown values. A generated testbench
# holds the inputs at zero through reset and lists every output that is
# unknown on the last reset cycle or after it. It runs on the RTL first. The
# outputs that the RTL leaves unknown come from registers without a reset
# (data words, qualified by a known valid), and the netlist may leave those
# unknown too, but no other. Where a unit test is listed, it then runs on
# the same netlist in place of the RTL of the unit.
$(LAYOUT_DIR)/%/gate-$(GATE_FROM).result: force
	@folder=$(LAYOUT_DIR)/$*/gate-$(GATE_FROM); \
	netlist=$(call gate_netlist,$*); \
	rm -rf $$folder && mkdir -p $$folder/rtl; \
	if [[ ! -f $$netlist ]]; then \
	  echo "fail: no netlist, run make pnr or make synth first" > $@; \
	  exit 0; \
	fi; \
	if ! python3 $(GATE_RESET_CHECK) --netlist $$netlist --top $* \
	       --reset-cycles $(GATE_RESET_CYCLES) --watch-cycles $(GATE_WATCH_CYCLES) \
	       --out $$folder/tb_reset_$*.sv > $$folder/generate.log 2>&1 || \
	   ! python3 $(GATE_RESET_CHECK) --netlist $$netlist --top $* \
	       --reset-cycles $(GATE_RESET_CYCLES) --watch-cycles $(GATE_WATCH_CYCLES) \
	       --params "$(call layout_params,$*)" \
	       --out $$folder/rtl/tb_reset_$*.sv >> $$folder/generate.log 2>&1; then \
	  echo "fail: no reset testbench, see $$folder/generate.log" > $@; \
	  exit 0; \
	fi; \
	{ cat $(MACRO_LIST) rtl/$*.f; echo $$folder/rtl/tb_reset_$*.sv; } > $$folder/reset_rtl.f; \
	{ cat $(MACRO_LIST); printf '%s\n' $(GATE_CELL_MODELS) $$netlist $$folder/tb_reset_$*.sv; } \
	  > $$folder/reset.f; \
	for run in reset_rtl reset; do \
	  timeout $(TEST_TIMEOUT) $(call GATE_SIM_RUN,$$folder/$$run.f,tb_reset_$*,$(SEED)) \
	    > $$folder/$$run.log 2>&1 < /dev/null; \
	  status=$$?; \
	  if [[ $$status -ne 0 ]] || ! grep -q -E '^tb_reset_$*: [1-9][0-9]* passed, [0-9]+ failed$$' $$folder/$$run.log; then \
	    echo "fail: $$run run stopped with exit $$status, see $$folder/$$run.log" > $@; \
	    exit 0; \
	  fi; \
	  grep -E '^unknown output ' $$folder/$$run.log | awk '{ print $$3 }' | sort > $$folder/$$run.unknown; \
	done; \
	extra="$$(comm -13 $$folder/reset_rtl.unknown $$folder/reset.unknown | tr '\n' ' ')"; \
	if [[ -n "$$extra" ]]; then \
	  echo "fail: unknown after reset in the netlist alone: $$extra, see $$folder/reset.log" > $@; \
	  exit 0; \
	fi; \
	test=$(call gate_unit_test,$*); \
	if [[ -z $$test ]]; then \
	  echo pass > $@; \
	  exit 0; \
	fi; \
	packages="$$(grep -E '_pkg\.sv$$' rtl/$*.f | tr '\n' ' ')"; \
	unit_files="$$(grep -v -E '^-f' rtl/$*.f | tr '\n' ' ')"; \
	{ cat $(MACRO_LIST); printf '%s\n' $(GATE_CELL_MODELS) $$packages $$netlist; \
	  grep -v -x -F -f <(printf '%s\n' $$unit_files) dv/unit/$$test/test.f | grep -v '^-f'; } \
	  > $$folder/test.f; \
	timeout $(TEST_TIMEOUT) $(call GATE_SIM_RUN,$$folder/test.f,tb_$$test,$(SEED)) \
	  > $$folder/test.log 2>&1 < /dev/null; \
	status=$$?; \
	line="$$(grep -E "^tb_$$test: [0-9]+ passed, [0-9]+ failed$$" $$folder/test.log | tail -n 1)"; \
	if [[ $$status -ne 0 || -z "$$line" || ! "$$line" =~ ' 0 failed'$$ ]]; then \
	  echo "fail: unit test $$test on the netlist, exit $$status, $${line:-no result line}, see $$folder/test.log" > $@; \
	else \
	  echo pass > $@; \
	fi

# The top-level testbench takes the netlist in place of the RTL of gdb_top,
# with the seed, plusargs and result line of make test. The netlist is flat,
# so the testbench is built without its fault hook (GDB_NETLIST), and a test
# that stalls a solve through the hook fails on it.
$(GATE_TOP_DIR)/%.result: force
	@folder=$(GATE_TOP_DIR); \
	netlist=$(call gate_netlist,gdb_top); \
	mkdir -p $$folder && rm -f $$folder/$*.f $$folder/$*.log; \
	if [[ ! -f $$netlist ]]; then \
	  echo "fail: no netlist, run make synth first" > $@; \
	  exit 0; \
	fi; \
	if ! grep -q -x -F -e '-f rtl/gdb_top.f' $(TOP_TEST_LIST); then \
	  echo "fail: $(TOP_TEST_LIST) does not name rtl/gdb_top.f" > $@; \
	  exit 0; \
	fi; \
	packages="$$(grep -E '_pkg\.sv$$' rtl/gdb_top.f | tr '\n' ' ')"; \
	{ echo '+define+GDB_NETLIST'; \
	  while read -r line; do \
	    if [[ "$$line" == '-f rtl/gdb_top.f' ]]; then \
	      printf '%s\n' $(GATE_CELL_MODELS) $$packages $$netlist; \
	    else \
	      echo "$$line"; \
	    fi; \
	  done < $(TOP_TEST_LIST); } > $$folder/$*.f; \
	timeout $(GATE_TOP_TIMEOUT) $(call GATE_SIM_RUN,$$folder/$*.f,$(TOP_TEST_TOP),$(call test_seed,$*),\
	  +TEST=$(call test_name,$*) $(TEST_ARGS_$(call test_name,$*))) \
	  > $$folder/$*.log 2>&1 < /dev/null; \
	status=$$?; \
	line="$$(grep -E '^$(call test_name,$*): [0-9]+ passed, [0-9]+ failed$$' $$folder/$*.log | tail -n 1)"; \
	if [[ $$status -eq 124 ]]; then \
	  echo "fail: timed out after $(GATE_TOP_TIMEOUT) s, see $$folder/$*.log" > $@; \
	elif [[ $$status -ne 0 || -z "$$line" || ! "$$line" =~ ' 0 failed'$$ || "$$line" =~ ': 0 passed' ]]; then \
	  echo "fail: $* on the netlist, exit $$status, $${line:-no result line}, see $$folder/$*.log" > $@; \
	else \
	  echo pass > $@; \
	fi
