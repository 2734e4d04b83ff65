# Team tools: names, versions in README.rst, and the command lines the Makefile uses

SIM := poppy
SYN := gatesyn
PNR := laypnr
EQUIV := eqcheck

# Test runner call. The runner fills in {flist}, {cfiles}, {top}, {seed}, {dut} and {plusargs} per test and seed.
# $(INCDIRS) comes from the Makefile. The unit named by dut starts from a random two-state value drawn from the
# seed, so nothing can lean on initial values. Each test runs on one thread, because the runner already keeps one
# test per core busy and more threads a test oversubscribe the machine.
SIM_THREADS ?= 1
SIM_CMD = $(SIM) sim
SIM_ARGS = $(addprefix +incdir+,$(INCDIRS)) -f {flist} {cfiles} --top {top} --seed {seed} \
  --two-state=random:{seed} --two-state-module {dut} --threads $(SIM_THREADS) {plusargs}

# Elaboration check of one build, which fails on a latch, a combinational loop, an undriven or a multiply driven
# net. $(1) is the top, $(2) the file list, $(3) more options (parameters, defines, extra sources) and $(4) the
# modules read as black boxes.
SYN_ELAB = $(SYN) lint --top $(1) --rules chip --no-latches $(foreach box,$(4),--blackbox $(box)) $(3) -f $(2)

# Synthesis of one build. $(1) top, $(2) file list, $(3) SDC, $(4) netlist out, $(5) libraries (macros last),
# $(6) cells not to use, $(7) more options. The tool prints the cell count and its slack estimate at the end.
SYN_THREADS ?= 8
SYN_SYNTH = $(SYN) --top $(1) $(foreach lib,$(5),--lib $(lib)) --threads $(SYN_THREADS) $(foreach cell,$(6),--dont-use '$(cell)') \
  --sdc $(3) --same-polarity -o $(4) -DSYNTHESIS $(7) -f $(2)

# Options that keep the named modules as modules of the netlist, for $(7) of SYN_SYNTH
SYN_KEEP = $(foreach module,$(1),--keep $(module))

# Static timing by the layout tool's timing engine. $(1) is an OpenROAD Tcl script, which takes its inputs from
# the environment.
STA_RUN = $(PNR) -exit -no_splash -threads 8 $(1)

# Simulation of a synthesized netlist with the platform's cell models, timing paths and checks off. $(1) file list,
# $(2) C files, $(3) top, $(4) seed, $(5) more options and plusargs. Without a two-state option every register and
# RAM word starts at X.
SIM_NETLIST = $(SIM) sim -nospecify $(addprefix +incdir+,$(INCDIRS)) -f $(1) $(2) --top $(3) --seed $(4) \
  --threads $(SIM_THREADS) $(5)

# Random two-state start of module $(2) from seed $(1), for $(5) of SIM_NETLIST
SIM_TWO_STATE = --two-state=random:$(1) --two-state-module $(2)

# Synthesis option that writes the design's inner stages to folder $(1), which guide the equivalence check
SYN_STAGES = --stages $(1)

# The stock OpenROAD flow with the layout tool in OpenROAD's place. $(1) is the flow's config.mk, $(2) more make
# arguments (variables and targets).
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$(shell command -v $(PNR)) $(2)

# Equivalence of a routed netlist with its RTL. $(1) top, $(2) netlist, $(3) synthesis stages folder, $(4) work
# folder, $(5) libraries, $(6) RTL options and sources. Only exit 0 is a proof.
EQUIV_BUDGET_S ?= 1800
EQUIV_NETLIST = tools/equiv_netlist.sh --top $(1) --netlist $(2) --stages $(3) --out $(4) --budget $(EQUIV_BUDGET_S) \
  $(foreach lib,$(5),--lib $(lib)) -- $(6)
