# =============================================================================
# tools.mk : commands and options of the team's EDA tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

SIMULATOR := poppy

# $(1) file list, $(2) top, $(3) seed, $(4) plusargs and extra sources
SIM_RUN = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) $(4)

# Compiles and elaborates without running. $(1) file list, $(2) top
SIM_BUILD = $(SIMULATOR) sim --lint-only -f $(1) --top $(2)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYNTHESIS := gatesyn

# The synthesis reader defines SYNTHESIS, so the clock gate wrapper holds the
# library cell there. The cell and the SRAM macros stay black boxes, and their
# models are read as trusted files that declare the ports.
ELAB_RULES := --rules chip --no-latches

# $(1) file list, $(2) top, $(3) parameters as NAME=VALUE
ELAB_RUN = $(SYNTHESIS) lint --top $(2) $(ELAB_RULES) \
           $(addprefix --ours ,$(CELL_MODELS) $(MACRO_MODELS)) \
           $(addprefix --blackbox ,$(CELL_NAMES) $(MACRO_NAMES)) \
           $(addprefix -G ,$(3)) -f $(1)

# The synthesis script takes its settings as name=value words. It writes
# the netlist and the reports into the output folder.
SYNTH_SCRIPT  := tools/synth.tcl
SYNTH_THREADS ?= 4

# $(1) top, $(2) file list, $(3) constraints, $(4) output folder
SYNTH_RUN = $(SYNTHESIS) $(SYNTH_SCRIPT) top=$(1) list=$(2) sdc=$(3) out=$(4) \
            "libs=$(SYNTH_LIBS)" "lefs=$(SYNTH_LEFS)" "dont_use=$(SYNTH_DONT_USE)" \
            threads=$(SYNTH_THREADS)

# -----------------------------------------------------------------------------
# Presence and versions
# -----------------------------------------------------------------------------

EDA_TOOLS := $(SIMULATOR) $(SYNTHESIS)

.PHONY: tools-check tools-versions

tools-check:
	@status=0; \
	for tool in $(EDA_TOOLS) $(OPEN_TOOLS); do \
	  if ! command -v $$tool > /dev/null 2>&1; then \
	    echo "missing tool: $$tool is not on PATH"; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

tools-versions:
	@$(SYNTHESIS) --version 2>&1 | head -n 1
	@$(SIMULATOR) --version 2>&1 | head -n 1
	@laypnr -version 2>&1 | head -n 1
	@eqcheck --version 2>&1 | head -n 1
