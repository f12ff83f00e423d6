# Commands and options of the simulator and of synthesis, for the Makefile

# Simulator
SIM_RUN := poppy sim
# One simulation thread and one build thread a run. Under make -j the spare
# threads only compete with the other runs: at eight full-size runs at once
# each took about a third less CPU time this way and about a tenth longer.
SIM_FLAGS := --build-threads 1 --threads 1
SIM_DEFINE = +define+$(1)
SIM_FILELIST = -F $(1)
SIM_TOP = --top $(1)
SIM_SEED = --seed $(1)

# C library of DPI functions, given without its .so suffix
SIM_DPI_LIB = -sv_lib $(basename $(1))

# Random start state for the instances of one module, drawn from the seed
SIM_TWO_STATE = $(if $(1),--two-state=random:$(2) --two-state-module $(1))

# Lines of a log that mean the design did not compile
SIM_BUILD_ERROR_REGEX := ^[^ ]+:[0-9]+: error: 

# Elaboration check
ELAB_LINT = gatesyn lint --rules chip --no-latches --top $(1)
ELAB_TRUSTED = --ours $(1)
ELAB_BLACKBOX = --blackbox $(1)
ELAB_FILELIST = -F $(1)
ELAB_DEFINE = -D $(1)
ELAB_FINDING_REGEX := ^(ERROR|Error|Warning)

# Synthesis
SYNTH_RUN := $(ROOT)/tools/synth.sh

# Place and route: the flow runs the router in place of openroad
PNR_EXE := $(shell command -v laypnr)

# Equivalence of a routed netlist with its RTL
EQUIV_RUN := $(ROOT)/tools/equiv.sh

# Gate-level simulation from X: the simulator with timing checks and paths
# off, and Icarus Verilog, which prints "sorry" on the cells' edge paths and
# goes on
NETLIST_SIM := poppy sim -nospecify
NETLIST_ICARUS_BUILD := iverilog -g2012 -gno-specify
NETLIST_ICARUS_RUN := vvp -n
