# Hacksaw-FTL: lint, elaboration check and tests

include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -o pipefail -c

TOP := hsw_ftl_top
FILELIST := rtl/hsw_ftl.f
INCDIRS := rtl/common
BUILD := build
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

# Shipped builds: the default, each option left out alone, and all three left out
BUILDS := default no_hot_cold no_wear_level no_refresh minimal
PARAMS_default :=
PARAMS_no_hot_cold := -GHotColdEn=0
PARAMS_no_wear_level := -GWearLevelEn=0
PARAMS_no_refresh := -GRefreshEn=0
PARAMS_minimal := -GHotColdEn=0 -GWearLevelEn=0 -GRefreshEn=0

# Macro build of the RAM wrappers, with the platform macros as black boxes
MACRO_MODELS := $(sort $(wildcard rtl/common/macros/*.sv))
MACROS := $(notdir $(basename $(wildcard rtl/common/macros/fake*.sv)))

.PHONY: lint elab test model $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) elab-macros

# Lint: Verilator -Wall with the waivers in lint/verilator.vlt, and slang with its default warnings as errors
lint: $(addprefix lint-,$(BUILDS)) lint-benches

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(BUILD)/lint/$*
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(PARAMS_$*) lint/verilator.vlt -f $(FILELIST) \
	  2>&1 | tee $(BUILD)/lint/$*/verilator.log
	$(SLANG) --top $(TOP) $(PARAMS_$*) -Werror -f $(FILELIST) 2>&1 | tee $(BUILD)/lint/$*/slang.log

# Every unit bench and the top-level testbench, with the bench waivers of lint/benches.vlt besides
.PHONY: lint-benches
lint-benches:
	$(PYTHON) lint/benches.py --verilator $(VERILATOR) --slang $(SLANG) --out $(BUILD)/lint/benches \
	  --no-verilator hsw_tb_top

# Verilator's lint of the top-level testbench, run on the coverage build's copy of the testbench top with its probe
# defines (see the coverage section), and slang on the testbench with the cover points
.PHONY: lint-tb
lint-tb: coverage-split
	@mkdir -p $(BUILD)/lint/tb
	$(VERILATOR) --lint-only -Wall --timing --top-module hsw_tb_top $(addprefix +incdir+,$(INCDIRS)) +incdir+dv/tb \
	  $(addprefix +define+,$(COVERAGE_DEFINES)) lint/verilator.vlt lint/benches.vlt \
	  -f $(FILELIST) -f $(COVERAGE_DIR)/dv/tb/hsw_tb.f dv/tb/hsw_tb_cover.sv 2>&1 | tee $(BUILD)/lint/tb/verilator.log
	$(SLANG) --top hsw_tb_top -Werror $(addprefix +incdir+,$(INCDIRS)) +incdir+dv/tb \
	  -f $(FILELIST) -f dv/tb/hsw_tb.f dv/tb/hsw_tb_cover.sv 2>&1 | tee $(BUILD)/lint/tb/slang.log

# ---------------------------------------------------------------------------
# Coverage: line and branch coverage of the RTL and the test plan's cover points, measured on the Verilator build
# of the top-level testbench running every top-level test of dv/tests.txt that the build can run (dv/coverage/run.py
# prints the others and why). The testbench itself is not measured (dv/coverage/coverage.vlt). Outside CI.
VERILATOR_COVERAGE ?= verilator_coverage
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_BIN := $(COVERAGE_DIR)/obj/hsw_tb_top
# C++ compile jobs, and simulations at a time
COVERAGE_JOBS ?= 3
COVERAGE_RUNS ?= 2
# Named tests only, in the build as well as in the runs
COVERAGE_TESTS ?=
# The probes only read internal signals, so one build carries all three for the tests that need them
COVERAGE_DEFINES := HSW_TB_WA_PROBE HSW_TB_MAP_PROBE HSW_TB_COUNTERS
# Loops of more than 1,000 statements stay loops. Unrolled, the flash model's channel and die loops copied its
# per-packet functions into one C++ function of about 500,000 lines, which gcc could not optimize in reasonable time.
# Per-cycle code is built at -O2, and code that runs once, the test processes among it, at -O0.
COVERAGE_VERILATOR_OPT := --unroll-stmts 1000
COVERAGE_CXX_FAST ?= -O2
COVERAGE_CXX_SLOW ?= -O0
COVERAGE_SPLIT := $(COVERAGE_DIR)/dv/tb/hsw_tb_top.sv
COVERAGE_DEPS := $(FILELIST) dv/tb/hsw_tb.f dv/coverage/coverage.vlt lint/verilator.vlt lint/benches.vlt \
  $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.svh formal/*.sv) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/cmodel/*.c dv/cmodel/*.h)

.PHONY: coverage coverage-build coverage-split
coverage-build: $(COVERAGE_BIN)

# The build takes a copy of the testbench top with each test in a process of its own (see split_tests.py). The copy
# sits under a dv/ folder so that the bench waivers and the coverage rules of dv/ apply to it. It is rewritten only
# when it changes, and the model is rebuilt only then.
coverage-split:
	@mkdir -p $(COVERAGE_DIR)
	$(PYTHON) dv/coverage/split_tests.py $(addprefix --define ,$(COVERAGE_DEFINES)) --out $(COVERAGE_DIR)/dv/tb \
	  $(COVERAGE_TESTS)

$(COVERAGE_SPLIT): coverage-split ;

$(COVERAGE_BIN): $(COVERAGE_DEPS) $(COVERAGE_SPLIT) dv/coverage/slow_tests.py
	$(VERILATOR) --cc --exe --main --timing --assert -Wall -Wno-fatal --coverage-line --coverage-user \
	  $(COVERAGE_VERILATOR_OPT) $(addprefix +define+,$(COVERAGE_DEFINES)) \
	  --top-module hsw_tb_top $(addprefix +incdir+,$(INCDIRS)) +incdir+dv/tb \
	  lint/verilator.vlt lint/benches.vlt dv/coverage/coverage.vlt \
	  -f $(FILELIST) -f $(COVERAGE_DIR)/dv/tb/hsw_tb.f dv/tb/hsw_tb_cover.sv \
	  dv/cmodel/hsw_ref.c --Mdir $(COVERAGE_DIR)/obj -o hsw_tb_top 2>&1 | tee $(COVERAGE_DIR)/build.log
	@if grep -q '^%Warning' $(COVERAGE_DIR)/build.log; then \
	  echo "coverage-build: Verilator -Wall warnings in $(COVERAGE_DIR)/build.log"; exit 1; fi
	$(PYTHON) dv/coverage/slow_tests.py --obj $(COVERAGE_DIR)/obj --prefix Vhsw_tb_top
	$(MAKE) -C $(COVERAGE_DIR)/obj -f Vhsw_tb_top.mk -j $(COVERAGE_JOBS) OPT_FAST=$(COVERAGE_CXX_FAST) \
	  OPT_SLOW=$(COVERAGE_CXX_SLOW) OPT_GLOBAL=$(COVERAGE_CXX_FAST) 2>&1 | tee -a $(COVERAGE_DIR)/build.log

# Every run must pass. The report fails below 90% of lines or branches, on an exclusion without a reason or that
# matches nothing, and on a cover point of the test plan that was never hit.
coverage: $(COVERAGE_BIN)
	rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated
	status=0; \
	$(PYTHON) dv/coverage/run.py --binary $(COVERAGE_BIN) $(addprefix --define ,$(COVERAGE_DEFINES)) \
	  --out $(COVERAGE_DIR) -j $(COVERAGE_RUNS) $(COVERAGE_TESTS) 2>&1 | tee $(COVERAGE_DIR)/runs.log || status=1; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat || status=1; \
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
	  > /dev/null || status=1; \
	$(PYTHON) dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --cover-file dv/tb/hsw_tb_cover.sv --out $(COVERAGE_DIR) || status=1; \
	exit $$status

# Elaboration check of the whole design by the synthesis tool
elab: $(addprefix elab-,$(BUILDS)) elab-macros

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab/$*
	$(call SYN_ELAB,$(TOP),$(FILELIST),$(PARAMS_$*)) 2>&1 | tee $(BUILD)/elab/$*/elab.log

elab-macros:
	@mkdir -p $(BUILD)/elab/macros
	$(call SYN_ELAB,$(TOP),$(FILELIST),-DHSW_ASAP7_MACROS $(MACRO_MODELS),$(MACROS)) 2>&1 \
	  | tee $(BUILD)/elab/macros/elab.log

# Tests: every list in dv/, run by the simulator; the runner prints "N passed, N failed" last
export SIM_CMD
export SIM_ARGS

test:
	@mkdir -p $(BUILD)/test
	$(PYTHON) dv/run_tests.py --out $(BUILD)/test $(TESTS)

# Mutants: the planted faults of dv/mutants/mutants.tsv, each run in a copy of the RTL against its test.
# MUTANT_UNITS takes unit names (intake map valid sb gc alloc sched wm regs common wear ckpt) or all.
MUTANT_UNITS ?= all
# Rows proved equivalent, each by its script in dv/mutants/equiv/
MUTANT_PROOFS := $(sort $(basename $(notdir $(wildcard $(addprefix dv/mutants/equiv/m*.,eqy sby ys)))))

.PHONY: mutants synth
mutants:
	@mkdir -p $(BUILD)/mutants
	SLANG=$(SLANG) $(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --out $(BUILD)/mutants
	$(PYTHON) dv/mutants/equiv/prove.py --out $(BUILD)/mutants/equiv $(MUTANT_PROOFS)

# Protocol models, run outside CI
-include dv/model/model.mk

ifeq ($(wildcard dv/model/model.mk),)
model:
	@echo "model: dv/model/model.mk is missing, so the protocol models cannot run"
	@exit 1
endif

# Formal proofs of the progress properties. formal/prove.py runs every task of formal/proofs.txt and
# fails on any result but PASS, so a failed, undecided or timed-out proof fails the target.
SBY ?= sby
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS ?= 4

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	$(PYTHON) formal/prove.py --sby $(SBY) -j $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) --out $(abspath $(BUILD)/formal) $(PROOFS) \
	  2>&1 | tee $(BUILD)/formal/summary.txt

# Synthesis of the full-size design at the slow corner with the RAM macros; outside CI
FLOW_HOME ?= /opt/orfs/flow
include syn/asap7.mk

# SYNTH_BUILD picks one of the shipped builds; a build other than the default goes to a folder of its own
SYNTH_BUILD ?= default
SYNTH_DIR := $(BUILD)/synth$(if $(filter-out default,$(SYNTH_BUILD)),_$(SYNTH_BUILD))
SYNTH_NETLIST := $(SYNTH_DIR)/hsw_ftl_top.v

synth:
	@mkdir -p $(SYNTH_DIR)
	$(call SYN_SYNTH,$(TOP),$(FILELIST),$(SDC_FILE),$(SYNTH_NETLIST),\
	  $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),$(DONT_USE_CELLS),-DHSW_ASAP7_MACROS $(PARAMS_$(SYNTH_BUILD))) 2>&1 \
	  | tee $(SYNTH_DIR)/synth.log

$(SYNTH_NETLIST):
	$(MAKE) synth

# The same synthesis with each unit kept as a module, to count cells, registers and RAM macros per unit
UNIT_MODULES := hsw_regs hsw_format hsw_cmd_intake hsw_map_update hsw_valid_tracker hsw_sb_manager \
  hsw_victim_select hsw_gc_engine hsw_write_alloc hsw_flash_sched hsw_wm_ctrl hsw_axi_mux

.PHONY: synth-units
synth-units:
	@mkdir -p $(BUILD)/synth_units
	$(call SYN_SYNTH,$(TOP),$(FILELIST),$(SDC_FILE),$(BUILD)/synth_units/hsw_ftl_top.v,\
	  $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),$(DONT_USE_CELLS),-DHSW_ASAP7_MACROS $(call SYN_KEEP,$(UNIT_MODULES))) \
	  2>&1 | tee $(BUILD)/synth_units/synth.log
	$(PYTHON) syn/unit_counts.py $(BUILD)/synth_units/hsw_ftl_top.v --top $(TOP) | tee $(BUILD)/synth_units/units.txt

# Slow-corner timing of the synthesis netlist without wires and after a rough placement, with the worst path into
# each unit; outside CI. It fails while any setup path misses the clock.
.PHONY: sta
sta: $(SYNTH_NETLIST)
	@mkdir -p $(BUILD)/sta
	STA_LEFS="$(TECH_LEF) $(SC_LEF) $(ADDITIONAL_LEFS)" STA_LIBS="$(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)" \
	  STA_NETLIST=$(SYNTH_NETLIST) STA_TOP=$(TOP) STA_SDC=$(SDC_FILE) STA_DONT_USE='$(DONT_USE_CELLS)' \
	  STA_RC=$(SET_RC_TCL) STA_SITE=$(PLACE_SITE) STA_OUT=$(BUILD)/sta $(call STA_RUN,syn/sta.tcl) 2>&1 | tee $(BUILD)/sta/sta.log
	@cat $(BUILD)/sta/units_buffered.txt $(BUILD)/sta/units_placed.txt


# Gate-level simulation of the make synth netlist with the top-level testbench, the platform's cell models and the
# RAM macro models; outside CI. SYNTH_BUILD names the build, and the testbench takes the same parameters. The
# testbench reads only the block's ports there (HSW_TB_NO_PROBES), because the flat netlist keeps none of the
# internal nets that the probes name. netlist-smoke starts every register of the netlist from a random two-state
# value as make test does. netlist-x starts everything from X and fails on any control output, or payload under its
# valid, that is X or Z from the first cycle after reset.
NETLIST_SIM := $(BUILD)/netlist_sim$(if $(filter-out default,$(SYNTH_BUILD)),_$(SYNTH_BUILD))
NETLIST_FILES := $(NETLIST_SIM)/files.f
NETLIST_TB_ARGS := +define+HSW_TB_NETLIST +define+HSW_TB_NO_PROBES $(PARAMS_$(SYNTH_BUILD))
NETLIST_TEST ?= smoke
NETLIST_PLUSARGS ?= +blocks=16 +pages=16
NETLIST_SEED ?= 1

.PHONY: netlist-smoke netlist-x netlist-files
netlist-files: $(NETLIST_FILES)

$(NETLIST_FILES): $(SYNTH_NETLIST) dv/tb/hsw_tb_netlist.f
	@mkdir -p $(NETLIST_SIM)
	printf '%s\n' $(CELL_MODELS) $(MACRO_MODELS) $(abspath $(SYNTH_NETLIST)) > $@
	cat dv/tb/hsw_tb_netlist.f >> $@

netlist-smoke: $(NETLIST_FILES)
	@mkdir -p $(NETLIST_SIM)/smoke
	$(call SIM_NETLIST,$(NETLIST_FILES),dv/cmodel/hsw_ref.c,hsw_tb_top,$(NETLIST_SEED),\
	  $(call SIM_TWO_STATE,$(NETLIST_SEED),$(TOP)) $(NETLIST_TB_ARGS) +test=$(NETLIST_TEST) $(NETLIST_PLUSARGS)) \
	  2>&1 | tee $(NETLIST_SIM)/smoke/sim.log
	grep -q '^PASS: $(NETLIST_TEST)$$' $(NETLIST_SIM)/smoke/sim.log

netlist-x: $(NETLIST_FILES)
	@mkdir -p $(NETLIST_SIM)/x
	$(call SIM_NETLIST,$(NETLIST_FILES),dv/cmodel/hsw_ref.c,hsw_tb_top,$(NETLIST_SEED),\
	  $(NETLIST_TB_ARGS) +test=$(NETLIST_TEST) $(NETLIST_PLUSARGS) +known_outputs +reset_check) \
	  2>&1 | tee $(NETLIST_SIM)/x/sim.log
	grep -q '^known outputs: checked for [1-9][0-9]* cycles after reset$$' $(NETLIST_SIM)/x/sim.log
	grep -q '^PASS: $(NETLIST_TEST)$$' $(NETLIST_SIM)/x/sim.log

# ---------------------------------------------------------------------------
# Place and route, one unit at a time as its own top, through the stock OpenROAD flow from syn/pnr/config.mk and
# the one SDC; outside CI. Each unit is synthesized, placed, routed and finished, its routed netlist is proved equal
# to its RTL, and syn/pnr/pnr_table.py gathers the reports. PNR_JOBS units run side by side, each on PNR_CORES
# threads, and each unit's own output goes to pnr/UNIT.log. The target fails if any unit misses.
# The largest units come first, so that the small ones fill in at the end
PNR_UNITS := hsw_write_alloc hsw_rebuild hsw_map_update hsw_flash_sched hsw_cmd_intake hsw_valid_tracker \
  hsw_victim_select hsw_sb_manager hsw_journal hsw_gc_engine hsw_checkpoint hsw_regs hsw_axi_mux hsw_wm_ctrl \
  hsw_wear hsw_refresh hsw_format hsw_format_ctrl hsw_sysop_arb hsw_sys_arb
UNIT ?= $(PNR_UNITS)
PNR_DIR := $(abspath $(BUILD)/pnr)
PNR_JOBS ?= 3
PNR_CORES ?= 2
# A flow run past this many seconds is stopped and the unit counts as missed
PNR_TIMEOUT ?= 2400

# Units past 40,000 cells run on 2 channels of 2 dies, set as package localparams of a copy of the package
PNR_REDUCED := NumChannels=2 DiesPerChannel=2 ChannelWidth=1 DieInChannelWidth=1 DieWidth=2
PNR_SIZES_hsw_flash_sched := $(PNR_REDUCED)
PNR_SIZES_hsw_write_alloc := $(PNR_REDUCED)
PNR_SIZES_hsw_rebuild := $(PNR_REDUCED)

.PHONY: pnr pnr-unit
pnr:
	@mkdir -p $(PNR_DIR)
	status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-one-,$(UNIT)) BUILD=$(BUILD) || status=1; \
	$(PYTHON) syn/pnr/pnr_table.py $(addprefix $(PNR_DIR)/,$(UNIT)) | tee $(PNR_DIR)/table.txt || status=1; \
	exit $$status

pnr-one-%:
	@echo "pnr: $* started"
	@$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$* BUILD=$(BUILD) SYN_THREADS=$(PNR_CORES) > $(PNR_DIR)/$*.log 2>&1 \
	  && echo "pnr: $* finished" || { echo "pnr: $* failed, see $(PNR_DIR)/$*.log"; exit 1; }

PNR_UNIT_DIR = $(PNR_DIR)/$(PNR_UNIT)
PNR_RESULTS = $(PNR_UNIT_DIR)/flow/results/asap7/$(PNR_UNIT)/base
PNR_FLOW_VARS = PNR_TOP=$(PNR_UNIT) WORK_HOME=$(PNR_UNIT_DIR)/flow NUM_CORES=$(PNR_CORES) \
  PNR_NETLIST=$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v PNR_SDC=$(abspath $(SDC_FILE)) \
  PNR_REPORT_TCL=$(abspath syn/pnr/unit_report.tcl)
pnr-unit:
	rm -rf $(PNR_UNIT_DIR)
	mkdir -p $(PNR_UNIT_DIR)/synth $(PNR_RESULTS)
	$(PYTHON) syn/pnr/sizes.py --package rtl/common/hsw_pkg.sv --filelist $(FILELIST) --out $(PNR_UNIT_DIR)/synth \
	  $(PNR_SIZES_$(PNR_UNIT))
	$(call SYN_SYNTH,$(PNR_UNIT),$(PNR_UNIT_DIR)/synth/files.f,$(SDC_FILE),$(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v,\
	  $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),$(DONT_USE_CELLS),\
	  -DHSW_ASAP7_MACROS $(call SYN_STAGES,$(PNR_UNIT_DIR)/synth/stages)) 2>&1 | tee $(PNR_UNIT_DIR)/synth/synth.log
	cp -p $(PNR_UNIT_DIR)/synth/$(PNR_UNIT).v $(PNR_RESULTS)/1_2_yosys.v
	cp -p $(SDC_FILE) $(PNR_RESULTS)/1_2_yosys.sdc
	timeout $(PNR_TIMEOUT) $(call PNR_FLOW,$(abspath syn/pnr/config.mk),$(PNR_FLOW_VARS) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish) > $(PNR_UNIT_DIR)/flow.log 2>&1 \
	  || { echo "pnr: the flow of $(PNR_UNIT) failed or ran out of time, see $(PNR_UNIT_DIR)/flow.log"; exit 1; }
	$(call EQUIV_NETLIST,$(PNR_UNIT),$(PNR_RESULTS)/6_final.v,$(PNR_UNIT_DIR)/synth/stages,$(PNR_UNIT_DIR)/equiv,\
	  $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS),-DSYNTHESIS -DHSW_ASAP7_MACROS -f $(PNR_UNIT_DIR)/synth/files.f)
	$(PYTHON) syn/pnr/pnr_table.py $(PNR_UNIT_DIR)
