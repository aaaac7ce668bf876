# =============================================================================
# Makefile : lint, unit and top-level tests, synthesis elaboration
# =============================================================================

SHELL := bash

include tools/tools.mk

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

SEED          := 1
JOBS          ?= $(shell nproc)
TEST_TIMEOUT  ?= 600
CHECK_TIMEOUT ?= 300
BUILD         := build

OPEN_TOOLS := verilator slang timeout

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
            gdb_fifo.odd gdb_divider.narrow
PARAMS_gdb_ram_sp.flops    := DEPTH=16 WIDTH=8
PARAMS_gdb_ram_sp.rows     := DEPTH=600 WIDTH=48
PARAMS_gdb_ram_1r1w.flops  := DEPTH=32 WIDTH=16
PARAMS_gdb_ram_1r1w.rows   := DEPTH=200 WIDTH=72
PARAMS_gdb_fifo.odd        := WIDTH=8 DEPTH=5
PARAMS_gdb_divider.narrow  := NUM_W=8 DEN_W=12 QUO_W=4

CHECKS := $(BUILD_TOPS) $(LIBRARY_TOPS) $(VARIANTS)

check_top    = $(firstword $(subst ., ,$(1)))
check_list   = $(if $(filter $(call check_top,$(1)),$(BUILD_TOPS)),rtl/$(call check_top,$(1)).f,$(LIBRARY_LIST))
check_params = $(PARAMS_$(1))

# Simulation models of the SRAM macros. Synthesis takes the macros from their
# Liberty views, so no shipped file list names these models.
MACRO_LIST   := dv/models/gdb_macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
MACRO_NAMES  := $(filter-out gdb_%,$(notdir $(basename $(MACRO_MODELS))))

# Under synthesis the clock gate wrapper holds the PDK's gate cell, which the
# elaboration keeps as a black box.
CELL_MODELS := dv/models/ICGx1_ASAP7_75t_R.sv
CELL_NAMES  := ICGx1_ASAP7_75t_R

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
TESTS         :=

TEST_RESULTS := $(addprefix $(BUILD)/test/unit/,$(addsuffix .result,$(UNIT_TESTS))) \
                $(addprefix $(BUILD)/test/top/,$(addsuffix .result,$(TESTS)))

LINT_RESULTS := $(foreach check,$(CHECKS),$(BUILD)/lint/$(check).verilator.result \
                                          $(BUILD)/lint/$(check).slang.result) \
                $(addprefix $(BUILD)/lint/,$(addsuffix .testbench.result,$(UNIT_TESTS))) \
                $(if $(TESTS),$(BUILD)/lint/$(TOP_TEST_TOP).top.result)

ELAB_RESULTS := $(addprefix $(BUILD)/elab/,$(addsuffix .result,$(CHECKS)))

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------

.PHONY: all lint test elab clean force lint-results test-results elab-results

all: lint test elab

lint:
	@rm -rf $(BUILD)/lint
	@$(MAKE) --no-print-directory -j$(JOBS) -k lint-results
	@$(call summarize,lint,$(LINT_RESULTS))

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -j$(JOBS) -k test-results
	@$(call summarize,test,$(TEST_RESULTS))

elab:
	@rm -rf $(BUILD)/elab
	@$(MAKE) --no-print-directory -j$(JOBS) -k elab-results
	@$(call summarize,elab,$(ELAB_RESULTS))

lint-results: $(LINT_RESULTS)
test-results: $(TEST_RESULTS)
elab-results: $(ELAB_RESULTS)

clean:
	rm -rf $(BUILD)

force:

# -----------------------------------------------------------------------------
# Result files
# -----------------------------------------------------------------------------

# Every check writes one result file holding "pass" or "fail: reason", and
# its rule never fails, so one failure does not stop the others. A missing
# result file counts as a failure.

# $(1) step, $(2) result files
define summarize
passed=0; failed=0; \
for result in $(2); do \
  if [[ -f $$result ]] && [[ "$$(cat $$result)" == pass ]]; then \
    passed=$$((passed + 1)); \
  else \
    failed=$$((failed + 1)); \
    reason="$$(cat $$result 2>/dev/null || echo 'fail: no result')"; \
    name="$${result#$(BUILD)/$(1)/}"; \
    echo "$(1) $${name%.result}: $$reason"; \
  fi; \
done; \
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

$(BUILD)/lint/%.slang.result: force
	$(call run_check,$@,$(BUILD)/lint/$*.slang.log,\
	  slang -q -Werror -f $(MACRO_LIST) -f $(call check_list,$*) \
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

test_name = $(firstword $(subst @, ,$(1)))
test_seed = $(or $(word 2,$(subst @, ,$(1))),$(SEED))

$(BUILD)/test/top/%.result: force
	$(call run_test,$@,$(BUILD)/test/top/$*.log,$(TOP_TEST_LIST),$(TOP_TEST_TOP),\
	  $(call test_seed,$*),+TEST=$(call test_name,$*) $(TEST_ARGS_$(call test_name,$*)),\
	  $(call test_name,$*))

# -----------------------------------------------------------------------------
# Synthesis elaboration
# -----------------------------------------------------------------------------

$(BUILD)/elab/%.result: force
	$(call run_check,$@,$(BUILD)/elab/$*.log,\
	  $(call ELAB_RUN,$(call check_list,$*),$(call check_top,$*),$(call check_params,$*)))
