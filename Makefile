VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= $(shell nproc)
# the durations of the longest tests are printed, for the costs in dv/conftest.py
PYTEST_FLAGS ?= -q -rX -n $(JOBS) --durations=40
RUMUR ?= rumur
CC := cc
MODEL_CFLAGS := -O2 -mcx16 -pthread
MODEL_TIMEOUT := 300

BUILD_DIR := build

# A build is <file list>.<top>. Each file list rtl/<name>.f names its own unit's files only, and a
# build reads the package, the common RTL and then that list, gathered into build/lists/<build>.f.
# rtl/top.f is the exception. It lists the whole design in order, because the top-level testbench
# reads it as it stands, and its build uses it unchanged.
COMMON_TOPS := dcf_secded_enc dcf_secded_dec dcf_ram_sp dcf_ram_1r1w dcf_fifo dcf_rr_arb
BUILDS := $(addprefix common.,$(COMMON_TOPS))
BUILDS += alloc.dcf_write_alloc
BUILDS += valid.dcf_valid_tracker
BUILDS += port.dcf_die_port port.dcf_dram_port
BUILDS += regs.dcf_apb_regs
BUILDS += mount.dcf_format
BUILDS += mount.dcf_mount
BUILDS += top.dcf_top
BUILDS += map.dcf_map_cache map.dcf_map_arbiter
BUILDS += frontend.dcf_cmd_frontend
BUILDS += gc.dcf_victim_select
BUILDS += gc.dcf_gc_engine
BUILDS += journal.dcf_journal
BUILDS += health.dcf_health
BUILDS += checkpoint.dcf_checkpoint

# packages under rtl/ checked on their own
PACKAGES := dcf_pkg

# Murphi models under dv/murphi/
MODELS := map_protocol map_pipeline
MODEL_DIR := dv/murphi
# The pipeline model ends every run in a quiescent state with no rule enabled, so rumur's own deadlock
# check is off there and deadlock freedom is its liveness property that a drain is reachable from
# every state.
RUMUR_FLAGS_map_pipeline := --deadlock-detection off

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS := rtl/lint/slang.f
SLANG_PKG_WAIVERS := rtl/lint/slang_pkg.f

build_name = $(word 1,$(subst ., ,$(1)))
build_top = $(word 2,$(subst ., ,$(1)))

# Lint and elaboration run their builds in a sub-make with JOBS jobs. Output is grouped per build,
# and -k reports every failing build before the target fails.
PARALLEL = $(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target

.PHONY: all lint test coverage elab model mutants header clean FORCE

all: lint test elab

lint:
	@$(PARALLEL) $(addprefix lint-verilator.,$(BUILDS)) $(addprefix lint-slang.,$(BUILDS)) \
	  $(addprefix lint-package.,$(PACKAGES))

# A list is rewritten once per run, so the Verilator and slang jobs of one build never race on it.
.PRECIOUS: $(BUILD_DIR)/lists/%.f
$(BUILD_DIR)/lists/%.f: FORCE
	@mkdir -p $(@D)
	@if [ $(call build_name,$*) = top ]; then cp rtl/top.f $@; else { echo rtl/dcf_pkg.sv; \
	  cat rtl/common.f; if [ $(call build_name,$*) != common ]; then cat rtl/$(call build_name,$*).f; fi; \
	  } > $@; fi

lint-verilator.%: $(BUILD_DIR)/lists/%.f
	$(VERILATOR) --lint-only --quiet -Wall $(VERILATOR_WAIVERS) -f $< --top-module $(call build_top,$*)

lint-slang.%: $(BUILD_DIR)/lists/%.f
	$(SLANG) -q -f $(SLANG_WAIVERS) -f $< --top $(call build_top,$*)

lint-package.%:
	$(VERILATOR) --lint-only --quiet -Wall $(VERILATOR_WAIVERS) rtl/$*.sv
	$(SLANG) -q -f $(SLANG_WAIVERS) -f $(SLANG_PKG_WAIVERS) rtl/$*.sv

# The longest tests run first (dv/conftest.py), and the workers that take them wait for the builds
# of the full-size and write-amplification top levels, so those builds get more compile jobs.
TOP_BUILD_JOBS ?= 4

# Every simulation of make test writes its line, branch and cover-property coverage under
# build/coverage, which make coverage merges and checks.
test:
	rm -rf $(BUILD_DIR)/coverage
	DCF_COVERAGE=1 DCF_TOP_BUILD_JOBS=$(TOP_BUILD_JOBS) $(PYTHON) -m pytest $(PYTEST_FLAGS) dv

coverage:
	$(PYTHON) scripts/coverage.py

elab:
	@$(PARALLEL) $(addprefix elab.,$(BUILDS))

elab.%: $(BUILD_DIR)/lists/%.f
	@mkdir -p $(BUILD_DIR)/elab
	ELAB_FILE_LIST=$< ELAB_TOP=$(call build_top,$*) \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -c scripts/elab.tcl

model: $(addprefix model.,$(MODELS))

model.%:
	@test -f $(MODEL_DIR)/$*.m || { echo "missing model $(MODEL_DIR)/$*.m"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	$(RUMUR) $(RUMUR_FLAGS_$*) --output $(BUILD_DIR)/model/$*.c $(MODEL_DIR)/$*.m
	$(CC) $(MODEL_CFLAGS) -o $(BUILD_DIR)/model/$* $(BUILD_DIR)/model/$*.c
	timeout $(MODEL_TIMEOUT) $(BUILD_DIR)/model/$*

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

# The register header is generated from the register table of the interface specification, and a
# unit test fails when the committed header differs from the generator's output.
header:
	$(PYTHON) scripts/gen_regs_header.py

clean:
	rm -rf $(BUILD_DIR)
	find dv -name __pycache__ -type d -prune -exec rm -rf {} +

# SymbiYosys proofs under dv/formal/, one .sby file each, every task of which must pass. A proof
# that fails, ends undecided or runs past the time limit fails the target.
SBY ?= sby
FORMAL_PROOFS := map_cas map_commit_once gc_progress
FORMAL_TIMEOUT := 600

.PHONY: formal

formal: $(addprefix formal.,$(FORMAL_PROOFS))

formal.%:
	@test -f dv/formal/$*.sby || { echo "missing proof dv/formal/$*.sby"; exit 1; }
	@mkdir -p $(BUILD_DIR)/formal
	timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $(BUILD_DIR)/formal/$* dv/formal/$*.sby

# Synthesis with OpenROAD-flow-scripts, which must be installed with FLOW_HOME set. The flow works
# in build/syn, and the netlist is then timed at the slow corner before placement. SYN_TOP picks a
# unit to synthesize alone.
STA ?= sta
SYN_TOP ?= dcf_top
SYN_CORES ?= 2
SYN_WORK := $(abspath $(BUILD_DIR)/syn)
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_SUMMARY = $(SYN_WORK)/$(SYN_TOP)_timing_summary.txt
SYN_PATHS = $(SYN_WORK)/$(SYN_TOP)_timing_paths.txt
# SYN_PARAMS overrides top-level parameters as name and value pairs, for example
# SYN_PARAMS="NUM_DIES 4 NUM_PLANES 2 NUM_SBS 32 NUM_WLS 6 NUM_LBAS 8192" for the reduced geometry
SYN_PARAMS ?=
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) TMPDIR=/tmp \
  VERILOG_TOP_PARAMS="$(SYN_PARAMS)"

.PHONY: synth synth-flow synth-sta

synth: synth-sta
	$(PYTHON) syn/report.py $(SYN_SUMMARY) $(SYN_PATHS)

synth-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not name an OpenROAD-flow-scripts flow folder"; exit 1; }
	@mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(SYN_FLOW) synth

synth-sta: synth-flow
	rm -f $(SYN_SUMMARY) $(SYN_PATHS)
	SYN_TOP=$(SYN_TOP) SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v SYN_SDC=$(abspath syn/constraint.sdc) \
	  SYN_LIBS="$$(cd $(SYN_WORK) && $(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  SYN_SUMMARY=$(SYN_SUMMARY) SYN_PATHS=$(SYN_PATHS) $(STA) -no_init -exit syn/sta.tcl
