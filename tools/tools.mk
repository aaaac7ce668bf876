# =============================================================================
# tools.mk : commands and options of the team's EDA tools
# =============================================================================

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

SIMULATOR := poppy

# Threads of one run, the simulator's own choice when empty. One thread
# each gave more frames per core than two when several long runs share the
# machine.
SIM_THREADS ?=

# $(1) file list, $(2) top, $(3) seed, $(4) plusargs and extra sources
SIM_RUN = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3) \
          $(if $(SIM_THREADS),--threads $(SIM_THREADS) --build-threads $(SIM_THREADS)) $(4)

# Two-state run of every instance of a module from register and memory
# values drawn from the seed. $(1) seed, $(2) module
SIM_DRAWN_STATE = --two-state=random:$(1) --two-state-module $(2)

# Compiles and elaborates without running. $(1) file list, $(2) top
SIM_BUILD = $(SIMULATOR) sim --lint-only -f $(1) --top $(2)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYNTHESIS := gatesyn

# The SRAM macros stay black boxes, and their models are read as trusted
# files that declare the ports.
ELAB_RULES := --rules chip --no-latches

# $(1) file list, $(2) top, $(3) parameters as NAME=VALUE
ELAB_RUN = $(SYNTHESIS) lint --top $(2) $(ELAB_RULES) \
           $(addprefix --ours ,$(MACRO_MODELS)) \
           $(addprefix --blackbox ,$(MACRO_NAMES)) \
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

# -----------------------------------------------------------------------------
# Synthesis for layout
# -----------------------------------------------------------------------------

# Registers store the value of their source, never its complement, and the
# inner stages are kept to guide the equivalence check. Neither changes the
# timing of the netlist.
# $(1) top, $(2) file list, $(3) constraints, $(4) output folder,
# $(5) stages folder, $(6) top parameters as NAME=VALUE
SYNTH_LAYOUT_RUN = $(call SYNTH_RUN,$(1),$(2),$(3),$(4)) stages=$(5) \
                   "params=$(6)" rules=-same_polarity

# -----------------------------------------------------------------------------
# Router
# -----------------------------------------------------------------------------

# The stock flow runs the router in place of OpenROAD, which takes the same
# command line and scripts. The virtual clock of the port delays follows the
# built tree from the floorplan on (tools/layout_clocks.tcl), as the
# constraints intend. Left at its synthesis figure of 800 ps, it put 540 ps
# of hold at the outputs of a unit whose tree reached 210 ps at the fast
# corner. The flow's PNR_ALIGN_VIRTUAL_CLOCKS=1 was set and had no effect.
# From global routing on each corner is timed in a mode of its own
# (tools/layout_modes.tcl), so that the virtual clock follows the tree of
# that corner and not a span of both.
# After detailed routing the router repairs hold, slew and load once more on
# extracted parasitics (tools/layout_route_repair.tcl).
ROUTER     := laypnr
ROUTER_EXE  = $(shell command -v $(ROUTER))

LAYOUT_FLOW_TOOLS = OPENROAD_EXE=$(ROUTER_EXE) \
                    POST_FLOORPLAN_TCL=$(abspath tools/layout_clocks.tcl) \
                    PRE_GLOBAL_ROUTE_TCL=$(abspath tools/layout_modes.tcl) \
                    PRE_DETAIL_ROUTE_TCL=$(abspath tools/layout_modes.tcl) \
                    PRE_FINAL_REPORT_TCL=$(abspath tools/layout_modes.tcl) \
                    POST_DETAIL_ROUTE_TCL=$(abspath tools/layout_route_repair.tcl)

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

EQUIVALENCE := eqcheck

# Word-level reference of the RTL. The macros stay black boxes and are
# compared at their pins.
# $(1) top, $(2) file list, $(3) reference file, $(4) top parameters
EQUIV_REF_RUN = $(SYNTHESIS) ref --top $(1) --ignore-assertions \
                $(addprefix --lib ,$(SYNTH_LIBS)) \
                $(addprefix --blackbox ,$(MACRO_NAMES)) \
                --findings $(3).found -o $(3) $(addprefix -G ,$(4)) -f $(2)

# Job lines that one unit adds, separated by semicolons, in EQUIV_KEYS_<top>.
# The solver's write-back and debit FIFOs hold five entries, and its
# reference gives x where their read index would pass the end, a value the
# language leaves free. Its job therefore takes an x of the reference as any
# value. Every other unit is laid out at full size, where the reference holds
# no x, and keeps the common golden_x: free.
EQUIV_KEYS_gdb_solver := golden_x: dont_care

# The job file is written by tools/equivalence.sh, which runs the check in
# the folder given. $(1) folder, $(2) top, $(3) wall budget in seconds
EQUIV_RUN = bash tools/equivalence.sh $(1) $(2) $(3) "$(SYNTH_LIBS)" "$(EQUIV_KEYS_$(2))"

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------

# Timing checks and specify paths are off, so the cells act at zero delay.
# The thread cap holds a netlist run to its share of a shared machine.
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs
GATE_SIM_THREADS ?= 3
GATE_SIM_RUN      = $(SIMULATOR) sim -nospecify --threads $(GATE_SIM_THREADS) \
                    --build-threads $(GATE_SIM_THREADS) -f $(1) --top $(2) --seed $(3) $(4)

# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------

# A netlist run of a top-level test that writes the switching activity of the
# nets of one instance as SAIF, from the start of a window, and ends at the
# end of the window, in the time unit of the testbench. The simulator writes
# the nets of the instance but not the pins of its library cells.
# $(1) file list, $(2) top, $(3) seed, $(4) plusargs, $(5) activity file,
# $(6) instance, $(7) window start, $(8) window end
POWER_SIM_THREADS ?= 2
POWER_SIM_RUN      = $(SIMULATOR) sim -nospecify --threads $(POWER_SIM_THREADS) \
                     --build-threads $(POWER_SIM_THREADS) -f $(1) --top $(2) --seed $(3) \
                     --activity $(5) --activity-scope $(6) --activity-from $(7) -timeout $(8) $(4)

# The router runs the OpenROAD script of the power analysis. $(1) script
POWER_RUN = $(ROUTER) -exit $(1)
