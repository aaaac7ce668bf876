# =============================================================================
# coverage.mk : line and branch coverage of the RTL under Verilator
# =============================================================================

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

COVERAGE_DIR      := $(BUILD)/coverage
COVERAGE_TARGET   ?= 90
COVERAGE_WAIVERS  := dv/coverage_waivers.txt
COVERAGE_REPORT   := dv/coverage_report.py
COVERAGE_JOBS     ?= $(JOBS)
# Wall-clock guards only, since a hang ends at the testbench's cycle
# watchdog. On a loaded machine the top-level build took 1,124 s and one
# run passed 600 s, so both limits stand at about three times that.
COVERAGE_TIMEOUT     ?= 3600
COVERAGE_RUN_TIMEOUT ?= 1800
COVERAGE_CXX_JOBS ?= 2
COVERAGE_TOP_JOBS ?= $(JOBS)

# Toggle coverage stays off. Branch points (if, else, case items and both
# sides of ?:) come with the line coverage, and the cover points of the
# testbenches with the user coverage.
COVERAGE_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
                  --no-coverage-toggle -Wno-fatal -Wno-lint -Wno-style

# The top-level tests are those of TESTS, or while TESTS is empty every test
# that the test package can create. A coverage run takes the plusargs of
# TEST_ARGS_<name> unless COVERAGE_ARGS_<name> is set, so a long measured
# target can run at its default length here. Tests that fail on a known
# issue leave no coverage data and are left out, and so are the tests of
# builds with other sizes. The runs from a drawn power-up state repeat
# tests that coverage already runs, in a form that Verilator does not take.
# The RAM wrapper tests drive their eight code testers from tasks that wait
# on clock edges, and under Verilator's timing they read wrong data or stop
# advancing, so they run under the simulator only (README, Known issues).
COVERAGE_SKIPPED   := gdb_ram_sp gdb_ram_1r1w gdb_ram_1r1w_mask
COVERAGE_UNITS     := $(filter-out $(COVERAGE_SKIPPED),$(UNIT_TESTS))
COVERAGE_TOP_TESTS := $(filter-out $(KNOWN_FAILING) $(SIZED_TESTS) drawn_%,$(or $(TESTS),$(shell sed -n -E \
                        's/^[[:space:]]*"(test_[a-z0-9_]+)":.*/\1/p' dv/tests/gdb_tests_pkg.sv)))

coverage_args = $(if $(filter undefined,$(origin COVERAGE_ARGS_$(1))),\
                  $(filter +%,$(TEST_ARGS_$(1))),$(COVERAGE_ARGS_$(1)))

COVERAGE_BUILDS := top $(addprefix unit.,$(COVERAGE_UNITS))
COVERAGE_RUNS   := $(addprefix top.,$(COVERAGE_TOP_TESTS)) $(addprefix unit.,$(COVERAGE_UNITS))

COVERAGE_BUILD_RESULTS := $(addprefix $(COVERAGE_DIR)/build/,$(addsuffix .result,$(COVERAGE_BUILDS)))
COVERAGE_RUN_RESULTS   := $(addprefix $(COVERAGE_DIR)/runs/,$(addsuffix .result,$(COVERAGE_RUNS)))
COVERAGE_LISTS         := $(TOP_TEST_LIST) $(addprefix dv/unit/,$(addsuffix /test.f,$(COVERAGE_UNITS)))

# A run reads its build's result, which make must not delete afterwards
.SECONDARY: $(COVERAGE_BUILD_RESULTS)

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

.PHONY: coverage coverage-results

# Every run is made even when one fails, and the data of those that passed
# is merged and reported. The target fails on a failed run, on missing data
# and on figures below the target.
coverage:
	@rm -rf $(COVERAGE_DIR)/runs $(COVERAGE_DIR)/build/*.result $(COVERAGE_DIR)/merged.dat \
	  $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/annotate
	@started=$$(date +%s); \
	$(MAKE) --no-print-directory -j$(COVERAGE_JOBS) -k coverage-results; \
	data="$$(find $(COVERAGE_DIR)/runs -name '*.dat' -size +0 | sort)"; \
	if [[ -n "$$data" ]]; then \
	  verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$data && \
	  verilator_coverage --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat && \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotate --annotate-min 1 \
	    $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log 2>&1; \
	fi; \
	set -o pipefail; \
	python3 $(COVERAGE_REPORT) --merged $(COVERAGE_DIR)/merged.dat --runs $(COVERAGE_DIR)/runs \
	  --waivers $(COVERAGE_WAIVERS) --target $(COVERAGE_TARGET) \
	  --details $(COVERAGE_DIR)/uncovered.txt --lists $(COVERAGE_LISTS) | tee $(COVERAGE_DIR)/summary.txt; \
	status=$$?; \
	echo "coverage: $$(( $$(date +%s) - started )) s"; \
	exit $$status

coverage-results: $(COVERAGE_RUN_RESULTS)

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# The build named top is the top-level testbench, unit.<name> a unit test.
coverage_list = $(if $(filter top,$(1)),$(TOP_TEST_LIST),dv/unit/$(patsubst unit.%,%,$(1))/test.f)
coverage_top  = $(if $(filter top,$(1)),$(TOP_TEST_TOP),tb_$(patsubst unit.%,%,$(1)))

$(COVERAGE_DIR)/build/%.result: force
	@mkdir -p $(COVERAGE_DIR)/build
	@if [[ ! -f $(call coverage_list,$*) ]]; then \
	  echo "fail: $(call coverage_list,$*) is missing" > $@; \
	elif timeout $(COVERAGE_TIMEOUT) verilator $(COVERAGE_FLAGS) \
	       -j $(if $(filter top,$*),$(COVERAGE_TOP_JOBS),$(COVERAGE_CXX_JOBS)) \
	       -f $(call coverage_list,$*) --top-module $(call coverage_top,$*) \
	       -Mdir $(COVERAGE_DIR)/build/$* -o sim \
	       > $(COVERAGE_DIR)/build/$*.log 2>&1 < /dev/null; then \
	  echo pass > $@; \
	else \
	  echo "fail: build stopped, see $(COVERAGE_DIR)/build/$*.log" > $@; \
	fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# A run passes like a test: exit 0 in time and a last result line with no
# failure. It must also leave its coverage data.

# $(1) build, $(2) run, $(3) seed, $(4) plusargs, $(5) label of the result line
define coverage_run
@mkdir -p $(COVERAGE_DIR)/runs
@result=$(COVERAGE_DIR)/runs/$(2).result; \
log=$(COVERAGE_DIR)/runs/$(2).log; \
data=$(COVERAGE_DIR)/runs/$(2).dat; \
if [[ "$$(cat $(COVERAGE_DIR)/build/$(1).result 2>/dev/null)" != pass ]]; then \
  echo "fail: not built, see $(COVERAGE_DIR)/build/$(1).log" > $$result; \
  exit 0; \
fi; \
timeout $(COVERAGE_RUN_TIMEOUT) $(COVERAGE_DIR)/build/$(1)/sim +verilator+seed+$(3) \
  +verilator+coverage+file+$$data $(4) > $$log 2>&1 < /dev/null; \
status=$$?; \
line="$$(grep -E '^$(strip $(5)): [0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1)"; \
passed="$$(sed -E 's/.*: ([0-9]+) passed.*/\1/' <<< "$$line")"; \
failed="$$(sed -E 's/.*, ([0-9]+) failed/\1/' <<< "$$line")"; \
if [[ $$status -eq 124 ]]; then \
  echo "fail: timed out after $(COVERAGE_RUN_TIMEOUT) s, see $$log" > $$result; \
elif [[ -z "$$line" ]]; then \
  echo "fail: exit $$status and no result line, see $$log" > $$result; \
elif [[ $$status -ne 0 ]]; then \
  echo "fail: exit $$status ($$line), see $$log" > $$result; \
elif [[ $$failed -ne 0 || $$passed -eq 0 ]]; then \
  echo "fail: $$line, see $$log" > $$result; \
elif [[ ! -s $$data ]]; then \
  echo "fail: no coverage data, see $$log" > $$result; \
else \
  echo pass > $$result; \
fi
endef

$(COVERAGE_DIR)/runs/unit.%.result: $(COVERAGE_DIR)/build/unit.%.result
	$(call coverage_run,unit.$*,unit.$*,$(SEED),,tb_$*)

$(COVERAGE_DIR)/runs/top.%.result: $(COVERAGE_DIR)/build/top.result
	$(call coverage_run,top,top.$*,$(call test_seed,$*),\
	  +TEST=$(call test_name,$*) $(call coverage_args,$(call test_name,$*)),$(call test_name,$*))
