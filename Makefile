# =============================================================================
# Makefile : lint, tests, elaboration, synthesis and mutants
# =============================================================================

SHELL := bash

include tools/tools.mk

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

SEED          := 1
JOBS          ?= $(shell nproc)
# Wall-clock guard of a test run. A hang ends at the testbench's cycle
# watchdog, and the longest runs took up to ten minutes on a loaded machine.
TEST_TIMEOUT  ?= 1800
CHECK_TIMEOUT ?= 300
BUILD         := build

OPEN_TOOLS := verilator slang timeout sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# Every rtl/<top>.f is a shipped build with the top named after the file. The
# shared list holds the building blocks, each checked as a top of its own.
LIBRARY_LIST := rtl/gdb_common.f
LIBRARY_TOPS := $(filter-out %_pkg,$(notdir $(basename \
                  $(shell grep -v -E '^[[:space:]]*(//|#|$$)' $(LIBRARY_LIST)))))
BUILD_LISTS  := $(filter-out $(LIBRARY_LIST),$(wildcard rtl/*.f))
BUILD_TOPS   := $(notdir $(basename $(BUILD_LISTS)))

# Parameter sets of the building blocks checked besides the defaults
VARIANTS := gdb_ram_sp.flops gdb_ram_sp.rows gdb_ram_1r1w.flops gdb_ram_1r1w.rows \
            gdb_ram_1r1w_mask.flops gdb_ram_1r1w_mask.rows \
            gdb_ram_sp.code gdb_ram_sp.code_flops gdb_ram_1r1w.code gdb_ram_1r1w.code_staged \
            gdb_ram_1r1w.code_flops gdb_ram_1r1w_mask.code gdb_ram_1r1w_mask.code_flops \
            gdb_ram_code_merge.code gdb_ram_code_encode.code gdb_ram_code_decode.code \
            gdb_fifo.odd gdb_divider.narrow gdb_secded_encode.single \
            gdb_secded_decode.single gdb_secded_decode.odd
PARAMS_gdb_ram_sp.flops             := DEPTH=16 WIDTH=8
PARAMS_gdb_ram_sp.rows              := DEPTH=600 WIDTH=48
PARAMS_gdb_ram_1r1w.flops           := DEPTH=32 WIDTH=16
PARAMS_gdb_ram_1r1w.rows            := DEPTH=200 WIDTH=72
PARAMS_gdb_ram_1r1w_mask.flops      := DEPTH=32 WIDTH=16
PARAMS_gdb_ram_1r1w_mask.rows       := DEPTH=512 WIDTH=64
PARAMS_gdb_ram_sp.code              := DEPTH=256 WIDTH=97 SECDED=1 LANE_W=49 DECODE_STAGE=1
PARAMS_gdb_ram_sp.code_flops        := DEPTH=16 WIDTH=32 SECDED=1 LANE_W=32
PARAMS_gdb_ram_1r1w.code            := DEPTH=256 WIDTH=96 SECDED=1 LANE_W=48 DECODE_STAGE=1
PARAMS_gdb_ram_1r1w.code_staged     := DEPTH=512 WIDTH=40 SECDED=1 LANE_W=40 WRITE_STAGE=1
PARAMS_gdb_ram_1r1w.code_flops      := DEPTH=32 WIDTH=40 SECDED=1 LANE_W=20 WRITE_STAGE=1 \
                                       DECODE_STAGE=1
PARAMS_gdb_ram_1r1w_mask.code       := DEPTH=256 WIDTH=64 SECDED=1 LANE_W=16
PARAMS_gdb_ram_1r1w_mask.code_flops := DEPTH=32 WIDTH=64 SECDED=1 LANE_W=32 DECODE_STAGE=1
PARAMS_gdb_ram_code_merge.code      := SECDED=1 WIDTH=97 LANE_W=49
PARAMS_gdb_ram_code_encode.code     := SECDED=1 WIDTH=97 LANE_W=49
PARAMS_gdb_ram_code_decode.code     := SECDED=1 WIDTH=97 LANE_W=49
PARAMS_gdb_fifo.odd                 := WIDTH=8 DEPTH=5
PARAMS_gdb_divider.narrow           := NUM_W=8 DEN_W=12 QUO_W=4
PARAMS_gdb_secded_encode.single     := DATA_W=1
PARAMS_gdb_secded_decode.single     := DATA_W=1
PARAMS_gdb_secded_decode.odd        := DATA_W=39

CHECKS := $(BUILD_TOPS) $(LIBRARY_TOPS) $(VARIANTS)

check_top    = $(firstword $(subst ., ,$(1)))
check_list   = $(if $(filter $(call check_top,$(1)),$(BUILD_TOPS)),rtl/$(call check_top,$(1)).f,$(LIBRARY_LIST))
check_params = $(PARAMS_$(1))

# Simulation models of the SRAM macros. Synthesis takes the macros from their
# Liberty views, so no shipped file list names these models.
MACRO_LIST   := dv/models/gdb_macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
MACRO_NAMES  := $(filter-out gdb_%,$(notdir $(basename $(MACRO_MODELS))))

LINT_WAIVERS := rtl/waivers.vlt

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# A unit test is dv/unit/<name>/test.f with top tb_<name>. The top-level
# tests share one testbench, which runs the test named by +TEST=<name> and
# ends with the line "<name>: N passed, M failed". TESTS lists them as <name>
# or <name>@<seed>, and TEST_ARGS_<name> adds plusargs or sources.
UNIT_TESTS    := $(patsubst dv/unit/%/,%,$(wildcard dv/unit/*/))
TOP_TEST_LIST := dv/tests/tests.f
TOP_TEST_TOP  := tb_top
TESTS         := $(sort $(basename $(notdir $(wildcard dv/tests/test_*.svh))))

# The random test runs on fixed seeds, a few frames each. Seed 7 resets the
# block and forces a missed deadline, and seed 12 has one ranging done and
# one failed on a single port.
RANDOM_SEEDS  := 1 2 3 4 5 6 7 12
TESTS         := $(filter-out test_random,$(TESTS)) $(addprefix test_random@,$(RANDOM_SEEDS))

# The random error test runs the random test's traffic on three seeds
ECC_RANDOM_SEEDS := 1 2 3
TESTS            := $(filter-out test_ecc_random,$(TESTS)) \
                    $(addprefix test_ecc_random@,$(ECC_RANDOM_SEEDS))

# Tests that also start from a drawn power-up state, in which every register
# and RAM word of gdb_top holds a value drawn from the seed, listed as
# drawn_<name>@<seed>. Their plain runs start the design from unknown
# values. On seed 9 the drawn state leaves the decode stage of the solver's
# work RAM with both error flags of a lane set until its first read.
DRAWN_TESTS := test_random_initial_state test_reset_mid_traffic
DRAWN_SEEDS := 3 7 9 21
TESTS       += $(foreach test,$(DRAWN_TESTS),$(addprefix drawn_$(test)@,$(DRAWN_SEEDS)))

# Tests on a build with other sizes than the package's, given as parameters
# of the harness. The coverage build has the package's sizes, so coverage
# leaves them out.
SIZED_TESTS := test_burst_event_onu_out_of_range
TEST_ARGS_test_burst_event_onu_out_of_range := -G DUT_ONUS_PER_PORT=16

# Tests that fail on a listed known issue (README, Known issues). They still
# run, and each failure is printed, but it does not fail the target.
KNOWN_FAILING :=

TEST_RESULTS := $(addprefix $(BUILD)/test/unit/,$(addsuffix .result,$(UNIT_TESTS))) \
                $(addprefix $(BUILD)/test/top/,$(addsuffix .result,$(TESTS)))

LINT_RESULTS := $(foreach check,$(CHECKS),$(BUILD)/lint/$(check).verilator.result \
                                          $(BUILD)/lint/$(check).slang.result) \
                $(addprefix $(BUILD)/lint/,$(addsuffix .testbench.result,$(UNIT_TESTS))) \
                $(if $(TESTS),$(BUILD)/lint/$(TOP_TEST_TOP).top.result)

ELAB_RESULTS := $(addprefix $(BUILD)/elab/,$(addsuffix .result,$(CHECKS)))

# Every task of a dv/formal/<name>.sby file is one proof, <name>.<task>.
FORMAL_FILES   := $(wildcard dv/formal/*.sby)
FORMAL_PROOFS  := $(foreach file,$(FORMAL_FILES),$(addprefix $(notdir $(basename $(file))).,\
                    $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(file))))
FORMAL_RESULTS := $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_PROOFS)))
FORMAL_TIMEOUT ?= 900

# The SECDED proofs, two tasks for every data width, are among them and can
# also be run alone.
SECDED_RESULTS := $(filter $(BUILD)/formal/fv_secded.%,$(FORMAL_RESULTS))

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------

.PHONY: all lint test elab formal formal-secded clean force lint-results test-results \
        elab-results formal-results secded-results

all: lint test elab

lint:
	@rm -rf $(BUILD)/lint
	@$(MAKE) --no-print-directory -j$(JOBS) -k lint-results
	@$(call summarize,lint,$(LINT_RESULTS))

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -j$(JOBS) -k test-results
	@$(call summarize,test,$(TEST_RESULTS),$(KNOWN_FAILING))

elab:
	@rm -rf $(BUILD)/elab
	@$(MAKE) --no-print-directory -j$(JOBS) -k elab-results
	@$(call summarize,elab,$(ELAB_RESULTS))

formal:
	@rm -rf $(BUILD)/formal
	@$(MAKE) --no-print-directory -j$(JOBS) -k formal-results
	@$(call summarize,formal,$(FORMAL_RESULTS))

formal-secded:
	@rm -rf $(BUILD)/formal/fv_secded.*
	@$(MAKE) --no-print-directory -j$(JOBS) -k secded-results
	@$(call summarize,formal,$(SECDED_RESULTS))

lint-results: $(LINT_RESULTS)
test-results: $(TEST_RESULTS)
elab-results: $(ELAB_RESULTS)
formal-results: $(FORMAL_RESULTS)
secded-results: $(SECDED_RESULTS)

clean:
	rm -rf $(BUILD)

force:

# -----------------------------------------------------------------------------
# Result files
# -----------------------------------------------------------------------------

# Every check writes one result file holding "pass" or "fail: reason", and
# its rule never fails, so one failure does not stop the others. A missing
# result file counts as a failure.

# $(1) step, $(2) result files, $(3) names whose failure is a known issue
define summarize
passed=0; failed=0; known=0; \
for result in $(2); do \
  name="$${result#$(BUILD)/$(1)/}"; \
  name="$${name%.result}"; \
  if [[ -f $$result ]] && [[ "$$(cat $$result)" == pass ]]; then \
    passed=$$((passed + 1)); \
  elif [[ " $(3) " == *" $${name##*/} "* ]]; then \
    known=$$((known + 1)); \
    echo "$(1) $$name: known issue, $$(cat $$result 2>/dev/null || echo 'fail: no result')"; \
  else \
    failed=$$((failed + 1)); \
    echo "$(1) $$name: $$(cat $$result 2>/dev/null || echo 'fail: no result')"; \
  fi; \
done; \
if [[ $$known -gt 0 ]]; then \
  echo "$(1): $$known known failures, not counted below (README, Known issues)"; \
fi; \
echo "$(1): $$passed passed, $$failed failed"; \
[[ $$failed -eq 0 && $$passed -gt 0 ]]
endef

# $(1) result file, $(2) log file, $(3) command
define run_check
@mkdir -p $(dir $(1))
@if timeout $(CHECK_TIMEOUT) $(3) > $(2) 2>&1; then \
  echo pass > $(1); \
else \
  status=$$?; \
  if [[ $$status -eq 124 ]]; then \
    echo "fail: timed out after $(CHECK_TIMEOUT) s, see $(2)" > $(1); \
  else \
    echo "fail: exit $$status, see $(2)" > $(1); \
  fi; \
fi
endef

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

$(BUILD)/lint/%.verilator.result: force
	$(call run_check,$@,$(BUILD)/lint/$*.verilator.log,\
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f $(MACRO_LIST) -f $(call check_list,$*) \
	  --top-module $(call check_top,$*) $(addprefix -G,$(call check_params,$*)))

# The units leave the RAM wrappers' error outputs open until they take the
# code into use, and slang can waive an open output only for every port.
SLANG_WAIVERS := -Wno-unconnected-output-port

$(BUILD)/lint/%.slang.result: force
	$(call run_check,$@,$(BUILD)/lint/$*.slang.log,\
	  slang -q -Werror $(SLANG_WAIVERS) -f $(MACRO_LIST) -f $(call check_list,$*) \
	  --top $(call check_top,$*) $(addprefix -G ,$(call check_params,$*)))

# Testbenches are held to what Verilator can build, for coverage runs.
$(BUILD)/lint/%.testbench.result: force
	$(call run_check,$@,$(BUILD)/lint/$*.testbench.log,\
	  verilator --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -f dv/unit/$*/test.f --top-module tb_$*)

$(BUILD)/lint/$(TOP_TEST_TOP).top.result: force
	$(call run_check,$@,$(BUILD)/lint/$(TOP_TEST_TOP).top.log,\
	  verilator --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -f $(TOP_TEST_LIST) --top-module $(TOP_TEST_TOP))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# A test passes when the simulator exits 0 within the time limit and the last
# line of the form "<label>: N passed, M failed" has M = 0 and N > 0.

# $(1) result file, $(2) log, $(3) file list, $(4) top, $(5) seed,
# $(6) plusargs, $(7) label of the result line
define run_test
@mkdir -p $(dir $(1))
@if [[ ! -f $(3) ]]; then \
  echo "fail: $(3) is missing" > $(1); \
  exit 0; \
fi; \
timeout $(TEST_TIMEOUT) $(call SIM_RUN,$(3),$(4),$(5),$(6)) > $(2) 2>&1 < /dev/null; \
status=$$?; \
line="$$(grep -E '^$(strip $(7)): [0-9]+ passed, [0-9]+ failed$$' $(2) | tail -n 1)"; \
passed="$$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<< "$$line")"; \
failed="$$(sed -E 's/.*, ([0-9]+) failed/\1/' <<< "$$line")"; \
if [[ $$status -eq 124 ]]; then \
  echo "fail: timed out after $(TEST_TIMEOUT) s, see $(2)" > $(1); \
elif [[ -z "$$line" ]]; then \
  echo "fail: exit $$status and no result line, see $(2)" > $(1); \
elif [[ $$status -ne 0 ]]; then \
  echo "fail: exit $$status ($$line), see $(2)" > $(1); \
elif [[ $$failed -ne 0 || $$passed -eq 0 ]]; then \
  echo "fail: $$line, see $(2)" > $(1); \
else \
  echo pass > $(1); \
fi
endef

$(BUILD)/test/unit/%.result: force
	$(call run_test,$@,$(BUILD)/test/unit/$*.log,dv/unit/$*/test.f,tb_$*,$(SEED),,tb_$*)

test_name  = $(patsubst drawn_%,%,$(firstword $(subst @, ,$(1))))
test_seed  = $(or $(word 2,$(subst @, ,$(1))),$(SEED))
test_drawn = $(if $(filter drawn_%,$(1)),$(call SIM_DRAWN_STATE,$(call test_seed,$(1)),gdb_top))

$(BUILD)/test/top/%.result: force
	$(call run_test,$@,$(BUILD)/test/top/$*.log,$(TOP_TEST_LIST),$(TOP_TEST_TOP),\
	  $(call test_seed,$*),+TEST=$(call test_name,$*) $(TEST_ARGS_$(call test_name,$*)) \
	  $(call test_drawn,$*),$(call test_name,$*))

# -----------------------------------------------------------------------------
# Formal proofs
# -----------------------------------------------------------------------------

# A proof passes only when the proof tool ends with PASS in time. A failed,
# undecided or timed-out proof is a failure.
$(BUILD)/formal/%.result: force
	@mkdir -p $(BUILD)/formal
	@name=$(firstword $(subst ., ,$*)); \
	task=$(word 2,$(subst ., ,$*)); \
	log=$(BUILD)/formal/$*.log; \
	started=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(BUILD)/formal/$* dv/formal/$$name.sby $$task \
	  > $$log 2>&1 < /dev/null; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - started )); \
	if [[ $$status -eq 124 ]]; then \
	  echo "fail: timed out after $(FORMAL_TIMEOUT) s, see $$log" > $@; \
	elif [[ $$status -eq 0 ]] && grep -q 'DONE (PASS' $$log; then \
	  echo pass > $@; \
	else \
	  echo "fail: exit $$status after $$seconds s, see $$log" > $@; \
	fi; \
	echo "$* $$seconds s" > $(BUILD)/formal/$*.time

# -----------------------------------------------------------------------------
# Synthesis elaboration
# -----------------------------------------------------------------------------

$(BUILD)/elab/%.result: force
	$(call run_check,$@,$(BUILD)/elab/$*.log,\
	  $(call ELAB_RUN,$(call check_list,$*),$(call check_top,$*),$(call check_params,$*)))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# Slow corner (SS, regular threshold) of the ASAP7 platform of the flow, and
# the Liberty views of the macros behind the RAM wrappers. The standard cells
# come first, since the first library sets the time unit.
ASAP7_DIR       := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   := $(ASAP7_DIR)/lib/NLDM
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz \
                   INVBUF_RVT_SS_nldm_220122.lib.gz \
                   OA_RVT_SS_nldm_211120.lib.gz \
                   SEQ_RVT_SS_nldm_220123.lib \
                   SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_LIBS      := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CELL_LIBS)) \
                   $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACRO_NAMES)))
SYNTH_LEFS      := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                   $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC       := syn/gdb_top.sdc
SYNTH_JOBS      ?= 2
SYNTH_TIMEOUT   ?= 3600

# TOP names the build, and TOP=units takes every unit build on its own. So
# does the default while gdb_top has no file list.
TOP              ?= gdb_top
SYNTH_UNIT_TOPS  := $(filter-out gdb_top,$(BUILD_TOPS))
SYNTH_TOPS       := $(if $(filter units,$(TOP)),$(SYNTH_UNIT_TOPS),$(if $(or \
                      $(wildcard rtl/$(TOP).f),$(filter-out gdb_top,$(TOP))),$(TOP),$(SYNTH_UNIT_TOPS)))
SYNTH_RESULTS := $(addprefix $(BUILD)/synth/,$(addsuffix .result,$(SYNTH_TOPS)))

.PHONY: synth synth-results

synth:
	@rm -rf $(addprefix $(BUILD)/synth/,$(SYNTH_TOPS)) $(SYNTH_RESULTS) $(BUILD)/synth/summary.txt
	@$(MAKE) --no-print-directory -j$(SYNTH_JOBS) -k synth-results
	@mkdir -p $(BUILD)/synth
	@for table in summary sta_summary; do \
	  first=1; \
	  for top in $(SYNTH_TOPS); do \
	    summary=$(BUILD)/synth/$$top/$$table.txt; \
	    if [[ -f $$summary ]]; then \
	      if ((first)); then echo; head -n 1 $$summary; first=0; fi; \
	      tail -n 1 $$summary; \
	    fi; \
	  done; \
	done > $(BUILD)/synth/summary.txt; \
	cat $(BUILD)/synth/summary.txt
	@$(call summarize,synth,$(SYNTH_RESULTS))

synth-results: $(SYNTH_RESULTS)

# A build is synthesized only when it is lint clean. The netlist is then
# timed again by OpenSTA, which reads the same constraints and is the only
# one of the two that times hold. A build fails on negative setup slack in
# the layout estimate of the synthesis or on negative hold slack.
$(BUILD)/synth/%.result: force $(BUILD)/lint/%.verilator.result $(BUILD)/lint/%.slang.result
	@mkdir -p $(BUILD)/synth/$*
	@missing=""; \
	for file in rtl/$*.f $(SYNTH_SDC) $(SYNTH_LIBS) $(SYNTH_LEFS); do \
	  [[ -f $$file ]] || missing="$$missing $$file"; \
	done; \
	log=$(BUILD)/synth/$*/synth.log; \
	if [[ -n "$$missing" ]]; then \
	  echo "fail: missing$$missing" > $@; \
	elif [[ "$$(cat $(BUILD)/lint/$*.verilator.result $(BUILD)/lint/$*.slang.result)" != $$'pass\npass' ]]; then \
	  echo "fail: lint is not clean, see $(BUILD)/lint/$*.*.log" > $@; \
	elif ! timeout $(SYNTH_TIMEOUT) $(call SYNTH_RUN,$*,rtl/$*.f,$(SYNTH_SDC),$(BUILD)/synth/$*) \
	         > $$log 2>&1 < /dev/null; then \
	  echo "fail: synthesis stopped, see $$log" > $@; \
	elif ! TIMING_TOP=$* TIMING_NETLIST=$(BUILD)/synth/$*/$*.v TIMING_SDC=$(SYNTH_SDC) \
	       TIMING_LIBS="$(SYNTH_LIBS)" TIMING_OUT=$(BUILD)/synth/$* \
	       timeout $(SYNTH_TIMEOUT) sta -no_splash -exit syn/timing.tcl \
	       > $(BUILD)/synth/$*/sta.log 2>&1 < /dev/null; then \
	  echo "fail: the timing check stopped, see $(BUILD)/synth/$*/sta.log" > $@; \
	else \
	  setup="$$(awk 'NR == 2 { print $$2 }' $(BUILD)/synth/$*/summary.txt)"; \
	  hold="$$(awk 'NR == 2 { print $$3 }' $(BUILD)/synth/$*/sta_summary.txt)"; \
	  if [[ -z "$$setup" || -z "$$hold" ]]; then \
	    echo "fail: no summary, see $$log" > $@; \
	  elif awk -v slack="$$setup" 'BEGIN { exit !(slack < 0) }'; then \
	    echo "fail: worst setup slack $$setup ps, see $(BUILD)/synth/$*/estimate.txt" > $@; \
	  elif awk -v slack="$$hold" 'BEGIN { exit !(slack < 0) }'; then \
	    echo "fail: worst hold slack $$hold ps, see $(BUILD)/synth/$*/sta_hold.txt" > $@; \
	  else \
	    echo pass > $@; \
	  fi; \
	fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

# Each mutant of dv/mutants/mutants.csv is applied to its own copy of rtl/
# and dv/ and run against its unit test. Only the unit tests listed here
# take part, and each must pass on the unchanged tree, which runs first,
# before its mutants count.
MUTANT_TABLE   := dv/mutants/mutants.csv
MUTANT_TESTS   := burst_supervisor credit discovery frame_timer gdb_divider gdb_fifo \
                  gdb_ram_1r1w gdb_ram_1r1w_mask gdb_ram_sp grant_output ingress placer \
                  power regs regs_ecc secded solver traffic_monitor
MUTANT_IDS      = $(shell python3 scripts/mutants/apply.py list $(MUTANT_TABLE) $(MUTANT_TESTS))
MUTANT_JOBS    ?= $(JOBS)

# Survivors waived, at most two, each with its reason (mutants.rst, Waivers).
# M88 gives the port of a kept entry RAM by adding 70 to the instance where
# the RTL subtracts it. 70 is 2 modulo 4, so the two low bits that make the
# port come out the same for every instance.
# M90 runs the solver's work RAM sweep from 0 down through 511 to 256. It
# still writes each of the 256 words once in the same 256 cycles, only in
# another order, and no read or scrub slot may meet the sweep.
MUTANT_WAIVED  := M88 M90
MUTANT_TIMEOUT ?= 600

MUTANT_BASELINES := $(addprefix $(BUILD)/mutants/baseline/,$(addsuffix .result,$(MUTANT_TESTS)))
MUTANT_RESULTS    = $(addprefix $(BUILD)/mutants/,$(addsuffix .result,$(MUTANT_IDS)))

.PHONY: mutants mutant-baselines mutant-results

mutants:
	@rm -rf $(BUILD)/mutants
	@$(MAKE) --no-print-directory -j$(MUTANT_JOBS) -k mutant-baselines
	@$(MAKE) --no-print-directory -j$(MUTANT_JOBS) -k mutant-results
	@for id in $(MUTANT_IDS); do \
	  result="$$(cat $(BUILD)/mutants/$$id.result 2>/dev/null || echo 'no result')"; \
	  if [[ " $(MUTANT_WAIVED) " == *" $$id "* && $$result == survived* ]]; then \
	    result="waived, $$result"; \
	  fi; \
	  printf '%-5s %s\n' $$id "$$result"; \
	done | tee $(BUILD)/mutants/summary.txt
	@for outcome in killed waived survived 'timed out' 'no build' gone 'not run'; do \
	  printf '%s %s, ' "$$(grep -c "^M[0-9]* *$$outcome" $(BUILD)/mutants/summary.txt)" "$$outcome"; \
	done; echo "of $(words $(MUTANT_IDS))"
	@! grep -q -E '^M[0-9]+ +(survived|timed out|no result|not run)' $(BUILD)/mutants/summary.txt

mutant-baselines: $(MUTANT_BASELINES)
mutant-results: $(MUTANT_RESULTS)

$(BUILD)/mutants/baseline/%.result: force
	$(call run_test,$@,$(BUILD)/mutants/baseline/$*.log,dv/unit/$*/test.f,tb_$*,$(SEED),,tb_$*)

# A kill is a failed test, a failed assertion or the cycle watchdog of the
# test. A mutant that does not build is no kill, and its row leaves the table.
# A run past the wall-clock limit is no kill either and fails the target.
$(BUILD)/mutants/%.result: force
	@mkdir -p $(BUILD)/mutants
	@folder=$(BUILD)/mutants/$*; \
	started=$$(date +%s); \
	test="$$(python3 scripts/mutants/apply.py apply $(MUTANT_TABLE) $* $$folder 2> $$folder.log)"; \
	status=$$?; \
	if [[ $$status -eq 3 ]]; then \
	  echo "gone: its line is no longer in the file" > $@; \
	  exit 0; \
	elif [[ $$status -ne 0 ]]; then \
	  echo "not run: could not apply, see $$folder.log" > $@; \
	  exit 0; \
	fi; \
	if [[ "$$(cat $(BUILD)/mutants/baseline/$$test.result 2>/dev/null)" != pass ]]; then \
	  echo "not run: $$test fails without the mutant" > $@; \
	  exit 0; \
	fi; \
	if ! (cd $$folder && timeout $(MUTANT_TIMEOUT) $(call SIM_BUILD,dv/unit/$$test/test.f,tb_$$test)) \
	     > $$folder.build.log 2>&1 < /dev/null; then \
	  echo "no build: see $$folder.build.log" > $@; \
	  exit 0; \
	fi; \
	(cd $$folder && timeout $(MUTANT_TIMEOUT) $(call SIM_RUN,dv/unit/$$test/test.f,tb_$$test,$(SEED),)) \
	  > $$folder.log 2>&1 < /dev/null; \
	status=$$?; \
	seconds=$$(( $$(date +%s) - started )); \
	line="$$(grep -E "^tb_$$test: [0-9]+ passed, [0-9]+ failed$$" $$folder.log | tail -n 1)"; \
	if [[ $$status -eq 124 ]]; then \
	  echo "timed out: no kill after $(MUTANT_TIMEOUT) s ($$test)" > $@; \
	elif [[ $$status -ne 0 ]]; then \
	  echo "killed: exit $$status, $${line:-no result line} ($$test, $$seconds s)" > $@; \
	elif [[ -z "$$line" || ! "$$line" =~ ' 0 failed'$$ ]]; then \
	  echo "killed: $${line:-no result line} ($$test, $$seconds s)" > $@; \
	else \
	  echo "survived: $$line ($$test, $$seconds s)" > $@; \
	fi

include dv/coverage.mk
include syn/layout.mk
include syn/power.mk

# -----------------------------------------------------------------------------
# Long stability run
# -----------------------------------------------------------------------------

# test_target_stability and test_random each run STABILITY_FRAMES frames,
# split evenly over the seeds of each test, and every seed runs as its own
# job beside the others with one simulator thread. Each seed of the stability
# test draws its own four banks and keeps them for its whole run. The random
# test keeps committing new banks at random positions, ranges ONUs, writes the
# live state, forces missed deadlines and resets the block throughout, with
# resets made rarer than in make test to keep the frames for traffic.
STABILITY_FRAMES         ?= 10000
STABILITY_TARGET_SEEDS   ?= 1 2 3 4 5 6
STABILITY_RANDOM_SEEDS   ?= 1 2 3 4 5 6 7 8 9 10
stability_share           = $(shell expr \( $(STABILITY_FRAMES) + $(words $(1)) - 1 \) / $(words $(1)))
STABILITY_TARGET_FRAMES  := $(call stability_share,$(STABILITY_TARGET_SEEDS))
STABILITY_RANDOM_FRAMES  := $(call stability_share,$(STABILITY_RANDOM_SEEDS))
STABILITY_RANDOM_ARGS    ?= +RESET_PCT=2
STABILITY_JOBS           ?= $(words $(STABILITY_TARGET_SEEDS) $(STABILITY_RANDOM_SEEDS))
STABILITY_THREADS        ?= 1
# At one thread on a loaded machine a frame took 0.7 to 0.9 s of CPU time in
# the stability test and 1.5 to 2.0 s in the random test, so with these
# splits each of the 16 jobs holds about half an hour of CPU time and the
# whole run takes about an hour on eight cores. The limit of a job is three
# times that.
STABILITY_TIMEOUT        ?= 10800

STABILITY_TARGET_RESULTS := $(addprefix $(BUILD)/stability/test_target_stability@,\
                              $(addsuffix .result,$(STABILITY_TARGET_SEEDS)))
STABILITY_RANDOM_RESULTS := $(addprefix $(BUILD)/stability/test_random@,\
                              $(addsuffix .result,$(STABILITY_RANDOM_SEEDS)))

STABILITY_ARGS_test_target_stability := +FRAMES=$(STABILITY_TARGET_FRAMES) +STABILITY
STABILITY_ARGS_test_random           := +FRAMES=$(STABILITY_RANDOM_FRAMES) $(STABILITY_RANDOM_ARGS)

$(BUILD)/stability/%.result: TEST_TIMEOUT := $(STABILITY_TIMEOUT)
$(BUILD)/stability/%.result: force
	$(call run_test,$@,$(BUILD)/stability/$*.log,$(TOP_TEST_LIST),$(TOP_TEST_TOP),\
	  $(call test_seed,$*),+TEST=$(call test_name,$*) $(STABILITY_ARGS_$(call test_name,$*)),\
	  $(call test_name,$*))

.PHONY: stability stability-target stability-random stability-results

# stability-target and stability-random each run one of the two tests. The
# figure lines of the stability seeds are printed ahead of the summary.
stability:
	@rm -f $(STABILITY_TARGET_RESULTS) $(STABILITY_RANDOM_RESULTS)
	@$(MAKE) --no-print-directory -j$(STABILITY_JOBS) -k SIM_THREADS=$(STABILITY_THREADS) \
	  stability-results STABILITY_RESULTS="$(STABILITY_TARGET_RESULTS) $(STABILITY_RANDOM_RESULTS)"
	@grep -H '^measured:' $(STABILITY_TARGET_RESULTS:.result=.log) 2> /dev/null; true
	@$(call summarize,stability,$(STABILITY_TARGET_RESULTS) $(STABILITY_RANDOM_RESULTS),$(KNOWN_FAILING))

stability-target:
	@rm -f $(STABILITY_TARGET_RESULTS)
	@$(MAKE) --no-print-directory -j$(STABILITY_JOBS) -k SIM_THREADS=$(STABILITY_THREADS) \
	  stability-results STABILITY_RESULTS="$(STABILITY_TARGET_RESULTS)"
	@grep -H '^measured:' $(STABILITY_TARGET_RESULTS:.result=.log) 2> /dev/null; true
	@$(call summarize,stability,$(STABILITY_TARGET_RESULTS),$(KNOWN_FAILING))

stability-random:
	@rm -f $(STABILITY_RANDOM_RESULTS)
	@$(MAKE) --no-print-directory -j$(STABILITY_JOBS) -k SIM_THREADS=$(STABILITY_THREADS) \
	  stability-results STABILITY_RESULTS="$(STABILITY_RANDOM_RESULTS)"
	@$(call summarize,stability,$(STABILITY_RANDOM_RESULTS),$(KNOWN_FAILING))

stability-results: $(STABILITY_RESULTS)
