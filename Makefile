BUILD ?= large

ifeq ($(BUILD),large)
VDEFS :=
SDEFS :=
else ifeq ($(BUILD),small)
VDEFS := +define+TVR_BUILD_SMALL
SDEFS := -DTVR_BUILD_SMALL
else
$(error BUILD must be large or small)
endif

BDIR := build/$(BUILD)
export TMPDIR := /tmp

RTL_F := rtl/tvr.f
RTL_SV := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F))
DV_SV := $(shell find dv -name '*.sv')

NPROC := $(shell nproc)

# Verilator inlines every task a test process calls, so each dispatch process of the testbench
# becomes one C++ function of several megabytes, and a large fork branch in a test becomes one
# of its own. gcc needs minutes for such a file even without optimization, so files over 2 MiB
# are compiled at -O0 and the rest, which hold the RTL, the models and the monitors, at -O2.
# The large files are started first, and the precompiled header is left out, because one
# header cannot serve both levels.
VERILATOR_SIM := verilator --cc --exe --main --timing --assert \
	--x-initial unique --x-assign unique -Wno-fatal $(VDEFS)
HEAVY_CPP := 2M
BUILD_JOBS ?= $(NPROC)

# $(call BUILD_TB,testbench,folder,options) builds folder/testbench/sim
BUILD_TB = mkdir -p $(2)/$(1)/obj && \
	{ $(VERILATOR_SIM) $(3) -f $(word 1,$(TB_$(1))) --top-module $(word 2,$(TB_$(1))) \
	    -Mdir $(2)/$(1)/obj -o ../sim && \
	  heavy="$$(find $(2)/$(1)/obj -maxdepth 1 -name '*.cpp' -size +$(HEAVY_CPP) -printf '%f ' | \
	    sed 's/\.cpp /.o /g')" && \
	  $(MAKE) -C $(2)/$(1)/obj -f V$(word 2,$(TB_$(1))).mk $(if $(BUILD_JOBS),-j $(BUILD_JOBS)) \
	    HEAVY="$$heavy" OPT_FAST='$$(if $$(filter $$(HEAVY),$$@),-O0,-O2)' OPT_SLOW=-O0 OPT_GLOBAL=-O2 \
	    VK_PCH_I_FAST= $$heavy default; \
	} > $(2)/$(1).build.log 2>&1 || { tail -40 $(2)/$(1).build.log; exit 1; }

TB_top := dv/tb/tb.f tvr_tb_top
TB_dpwm := dv/unit/dpwm/tb.f tb_dpwm
TB_phase_mgr := dv/unit/phase_mgr/tb.f tb_phase_mgr
TBS := top dpwm phase_mgr

.PHONY: all lint elab test tbs $(addprefix tb-,$(TBS)) clean

all: check

# CONTINUOUS INTEGRATION
# make check runs every CI step, each with its output in $(CHECK_LOGS). The proofs start at once,
# every other step starts after the lint of its build, and all of them run side by side.
# The small build's tests run once, on the coverage testbench, and are judged there as make
# test judges them. BUILD_JOBS is left empty, so every testbench compile draws from the one
# pool of CHECK_JOBS jobs. A generated test file takes up to 2.7 GB at -O0, and a core count
# per build would let three builds start more of them than the memory holds. The proofs run at
# a lower priority, because the builds and the simulations set the time.
CHECK_DIR ?= build
CHECK_LOGS := $(CHECK_DIR)/check
CHECK_JOBS ?= $(NPROC)
CHECK_TEST_JOBS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))
STEP_TIMEOUT ?= 3600

# $(call STEP,name,lines to show,command) prints the time of one step and the matching lines
# of its log, or the end of the log when it fails
STEP = @start=$$(date +%s); \
	timeout $(STEP_TIMEOUT) $(3) > $(CHECK_LOGS)/$(1).log 2>&1; status=$$?; end=$$(date +%s); \
	if [ $$status -eq 0 ]; then \
	  echo "check: $(1) passed in $$((end - start)) s, $$((end - $${CHECK_START:-$$start})) s from the start"; \
	  $(if $(2),grep -E '$(2)' $(CHECK_LOGS)/$(1).log | sed 's/^/  /';) \
	else \
	  echo "check: $(1) FAILED with status $$status in $$((end - start)) s, log in $(CHECK_LOGS)/$(1).log"; \
	  tail -n 40 $(CHECK_LOGS)/$(1).log | sed 's/^/  /'; \
	  exit 1; \
	fi

TEST_LINES := ^(FAIL|KNOWN)|known issues run|passed, [0-9]+ failed
CHECK_STEPS := check-test-large check-coverage-small check-formal check-mutants

.PHONY: check $(CHECK_STEPS) check-lint-large check-lint-small check-tbs-large check-tbs-small
check:
	@mkdir -p $(CHECK_LOGS)
	@start=$$(date +%s); \
	CHECK_START=$$start $(MAKE) --no-print-directory -j $(CHECK_JOBS) BUILD_JOBS= $(CHECK_STEPS); \
	status=$$?; \
	echo "check: $$([ $$status -eq 0 ] && echo passed || echo FAILED) in $$(($$(date +%s) - start)) s"; \
	exit $$status

check-lint-large:
	$(call STEP,lint-large,,$(MAKE) lint elab BUILD=large BDIR=$(CHECK_DIR)/large)

check-lint-small:
	$(call STEP,lint-small,,$(MAKE) lint elab BUILD=small BDIR=$(CHECK_DIR)/small)

check-tbs-large: check-lint-large
	$(call STEP,tbs-large,,$(MAKE) tbs BUILD=large BDIR=$(CHECK_DIR)/large)

check-tbs-small: check-lint-small
	$(call STEP,tbs-small,,$(MAKE) tb-cov BUILD=small BDIR=$(CHECK_DIR)/small)

check-test-large: check-tbs-large
	$(call STEP,test-large,$(TEST_LINES),$(MAKE) test-run BUILD=large BDIR=$(CHECK_DIR)/large \
		TEST_JOBS=$(CHECK_TEST_JOBS))

check-coverage-small: check-tbs-small
	$(call STEP,coverage-small,$(TEST_LINES)|^total |^cover points hit|^COVERAGE,$(MAKE) \
		coverage-run BUILD=small BDIR=$(CHECK_DIR)/small TEST_JOBS=$(CHECK_TEST_JOBS))

check-formal:
	$(call STEP,formal,^sby ,nice $(MAKE) formal BUILD=small FORMAL_DIR=$(CHECK_DIR)/small/formal)

check-mutants: check-lint-small
	$(call STEP,mutants,^mutants: ,$(MAKE) mutants BUILD=small BDIR=$(CHECK_DIR)/small)

lint:
	verilator --lint-only -Wall $(VDEFS) -f $(RTL_F) --top-module tvr_top
	slang $(SDEFS) -f $(RTL_F) --top tvr_top -q
	verible-verilog-format --verify --inplace $(RTL_SV) $(DV_SV)
	python3 rtl/tvr_tune_sine_pkg.py --check

elab: | $(BDIR)
	yosys -q -l $(BDIR)/elab.log -p "read_slang $(SDEFS) -f $(RTL_F) --top tvr_top; script syn/elab.ys"

tbs: $(addprefix tb-,$(TBS))

# TB_OPTIONS adds Verilator options, such as the defines that leave test families out
define TB_RULE
tb-$(1): | $(BDIR)
	$$(call BUILD_TB,$(1),$$(BDIR),$$(TB_OPTIONS))
endef
$(foreach tb,$(TBS),$(eval $(call TB_RULE,$(tb))))

TEST_JOBS ?= 4
RUN_TESTS = python3 dv/run_tests.py --build $(BUILD) --bdir $(BDIR) --jobs $(TEST_JOBS) \
	$(if $(ONLY),--only $(ONLY)) $(if $(SEEDS),--seeds $(SEEDS))

# test-run takes the testbenches as they are
.PHONY: test-run
test: tbs
	$(RUN_TESTS)

test-run:
	$(RUN_TESTS)

# MUTATION CHECK, faults of dv/mutants/mutants.tsv under $(BDIR)/mutants
# Every row's line goes into one schemata copy, whose testbenches are built once, and a
# row is picked at run time with +MUTANT=<id>. A row whose line takes no selection, or
# one named in MUTANT_COPY (or all), gets its own faulty copy and build instead. The top
# testbench there leaves out the test families that hold none of the rows' tests.
# MUTANT_JOBS is simulations at once, 0 for one per core. MUTANT_WRAP is a command that
# every testbench build runs under, such as a wait for a shared build slot.
MUTANT_JOBS ?= 0
MUTANT_COPY ?=
MUTANT_WRAP ?=

.PHONY: mutants
mutants:
	BUILD_JOBS=$(BUILD_JOBS) python3 dv/mutants/run.py --build $(BUILD) --bdir $(BDIR) --jobs $(MUTANT_JOBS) \
		$(if $(ONLY),--only $(ONLY)) $(if $(MUTANTS),--table $(MUTANTS)) \
		$(if $(MUTANT_COPY),--copy $(MUTANT_COPY)) $(if $(MUTANT_WRAP),--wrap "$(MUTANT_WRAP)")

$(BDIR):
	mkdir -p $@

clean:
	rm -rf build

# COVERAGE
# The top testbench is built with counters in its own folder, and every test of the build
# runs there and is judged as make test judges it. The passing tests of status pass give the
# data. The unit tests run without counters: the DPWM and phase manager testbenches hold
# their units under another hierarchy, so each of their branches would be counted twice, and
# the compensator test builds its own model.
COV_DIR ?= $(BDIR)/coverage
COV_OPTIONS := --coverage-line --coverage-user dv/coverage/coverage.vlt

.PHONY: coverage tb-cov coverage-run
coverage: tb-cov
	$(MAKE) --no-print-directory coverage-run

tb-cov: $(addprefix tb-cov-,$(TBS))

tb-cov-%:
	$(call BUILD_TB,$*,$(COV_DIR),$(if $(filter top,$*),$(COV_OPTIONS)))

coverage-run:
	rm -rf $(COV_DIR)/data $(COV_DIR)/annotate $(COV_DIR)/merged.dat
	python3 dv/run_tests.py --build $(BUILD) --bdir $(COV_DIR) --coverage $(COV_DIR)/data \
		--jobs $(TEST_JOBS) $(if $(ONLY),--only $(ONLY))
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat \
		> $(COV_DIR)/annotate.log
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --out $(COV_DIR) \
		--exclusions dv/coverage/exclusions.txt --min 90 --build $(BUILD) --tests $(COV_DIR)/data

# FORMAL, small build
# longest first
FORMAL_RUNS := tvr_one_pulse:cover tvr_one_pulse:trail \
	tvr_one_pulse:dual tvr_phase_interlock:spec tvr_phase_interlock:free tvr_fault_off:prove \
	tvr_fault_off:cover tvr_regs_commit:prove tvr_regs_commit:cover tvr_tune:timeout_cover \
	tvr_tune:timeout tvr_tune:timeout_one tvr_tune:set_cover tvr_tune:set \
	tvr_phase_interlock:cover
FORMAL_DIR ?= build/small/formal

FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 1800

.PHONY: formal
formal:
	mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(addprefix formal-,$(subst :,.,$(FORMAL_RUNS)))

# The one-pulse proof over three periods and the bounded pin check of the output stage,
# outside make check because of their run time, which FORMAL_DEEP_TIMEOUT bounds
FORMAL_DEEP_RUNS := tvr_one_pulse:cover3 tvr_one_pulse:trail3 tvr_one_pulse:dual3 \
	tvr_phase_interlock:pins
FORMAL_DEEP_TIMEOUT ?= 7200

.PHONY: formal-deep
formal-deep:
	mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j $(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_DEEP_TIMEOUT) \
		$(addprefix formal-,$(subst :,.,$(FORMAL_DEEP_RUNS)))

# One sby task, formal-JOB.TASK. A task that ends without a pass, or runs past the time-out,
# fails.
formal-%:
	@run=$*; job=$${run%.*}; task=$${run##*.}; log=$(FORMAL_DIR)/$$job-$$task.log; \
	start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$$job-$$task dv/formal/$$job.sby $$task \
	  > $$log 2>&1 && grep -q "DONE (PASS" $$log || \
	  { status=$$?; tail -20 $$log; echo "sby $$job $$task FAILED (status $$status)"; exit 1; }; \
	echo "sby $$job $$task passed in $$(( $$(date +%s) - start )) s"

# SYNTHESIS AND SLOW-CORNER TIMING, outside the repository
SYN_DIR ?= /tmp/tvr-syn-$(BUILD)

.PHONY: synth
synth:
	mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		REPO=$(CURDIR) BUILD=$(BUILD) WORK_HOME=$(SYN_DIR) synth
	cd $(SYN_DIR) && BUILD=$(BUILD) sta -no_splash -exit $(CURDIR)/syn/sta.tcl

# PLACE AND ROUTE, unit by unit, outside the repository
# The controller is past what the flow routes in one piece, so every unit is taken as its
# own top. The DPWM is past it too, so it is taken by its sub-units, with one instance of
# the edge unit and of the output stage, which every phase builds alike. Both builds lay
# out every unit. Every unit starts from a clean folder, because the flow does not rebuild
# when the configuration changes. PNR_JOBS units run at once, each on PNR_THREADS threads,
# in the order of PNR_UNITS. The detailed router of a large unit holds up to 9.7 GB, so only two
# units run at once by default, to fit a 24 GB machine.
PNR_DIR ?= /tmp/tvr-pnr-$(BUILD)
PNR_THREADS ?= 2
PNR_JOBS ?= 2
PNR_DPWM := tvr_dpwm_edge tvr_dpwm_terms tvr_dpwm_phase tvr_dpwm_ontime tvr_dpwm_timebase
PNR_UNITS := tvr_regs tvr_tune tvr_adc_fe tvr_telemetry tvr_comp tvr_balance tvr_protect \
	tvr_phase_mgr tvr_setpoint tvr_transient tvr_dl_cal tvr_sync $(PNR_DPWM)
comma := ,
PNR_RUN := $(if $(ONLY),$(subst $(comma), ,$(ONLY)),$(PNR_UNITS))

# Port budgets of every unit, from the controller synthesized with each module kept whole
BUDGET_DIR := $(PNR_DIR)/budgets
BUDGET_NETLIST := $(BUDGET_DIR)/results/asap7/tvr_$(BUILD)/base/1_2_yosys.v
BUDGETS := $(BUDGET_DIR)/unit_budgets.tcl

$(BUDGET_NETLIST): $(RTL_F) $(RTL_SV) syn/config.mk
	rm -rf $(BUDGET_DIR)
	mkdir -p $(BUDGET_DIR)
	$(MAKE) -C $(BUDGET_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		REPO=$(CURDIR) BUILD=$(BUILD) WORK_HOME=$(BUDGET_DIR) NUM_CORES=$(PNR_THREADS) \
		SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=0 synth > $(BUDGET_DIR)/synth.log 2>&1 || \
		{ tail -n 20 $(BUDGET_DIR)/synth.log; exit 1; }

$(BUDGETS): $(BUDGET_NETLIST) syn/tvr.sdc syn/unit_budgets.tcl syn/corner_libs.tcl
	cd $(BUDGET_DIR) && RESULTS_DIR=$(dir $(BUDGET_NETLIST)) \
		UNITS="$(sort $(PNR_UNITS) $(PNR_DPWM))" BUDGETS=$@.new \
		sta -no_splash -exit $(CURDIR)/syn/unit_budgets.tcl > $(BUDGET_DIR)/sta.log 2>&1 || \
		{ tail -n 20 $(BUDGET_DIR)/sta.log; exit 1; }
	mv $@.new $@

.PHONY: pnr budgets
budgets: $(BUDGETS)

pnr: $(BUDGETS)
	@$(MAKE) --no-print-directory -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_RUN))
	python3 syn/pnr_check.py --dir $(PNR_DIR) --build $(BUILD) $(PNR_RUN)

# One unit. A unit whose flow or timing fails leaves its log ends here, and pnr_check fails it.
pnr-%: $(BUDGETS)
	@unit=$*; work=$(PNR_DIR)/$$unit; start=$$(date +%s); \
	echo "pnr $$unit"; \
	rm -rf $$work; mkdir -p $$work; \
	$(MAKE) -j1 -C $$work -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  REPO=$(CURDIR) BUILD=$(BUILD) UNIT=$$unit WORK_HOME=$$work NUM_CORES=$(PNR_THREADS) \
	  PORT_BUDGETS=$(BUDGETS) \
	  $$work/logs/asap7/tvr_$(BUILD)/base/6_report.log \
	  $$work/results/asap7/tvr_$(BUILD)/base/6_final.sdc > $$work/flow.log 2>&1 && \
	(cd $$work && RESULTS_DIR=$$work/results/asap7/tvr_$(BUILD)/base FIGURES=$$work/figures.txt \
	  DESIGN_NAME=$$unit PORT_BUDGETS=$(BUDGETS) \
	  openroad -no_init -threads $(PNR_THREADS) -exit $(CURDIR)/syn/pnr_sta.tcl \
	  > $$work/sta.log 2>&1) || \
	  tail -n 5 $$work/flow.log $$work/sta.log; \
	echo "pnr $$unit done in $$(( $$(date +%s) - start )) s"

# GATE-LEVEL SIMULATION of the netlist from make synth, in Icarus
GLS_NETLIST ?= $(SYN_DIR)/results/asap7/tvr_$(BUILD)/base/1_2_yosys.v
GLS_DIR ?= $(BDIR)/gls
GLS_PHASES := $(if $(filter small,$(BUILD)),4,12)
CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

.PHONY: gls
gls:
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth first"; exit 1; }
	@test -n "$(CELL_MODELS)" || { echo "no cell models under $(FLOW_HOME)"; exit 1; }
	mkdir -p $(GLS_DIR)
	iverilog -g2012 -o $(GLS_DIR)/sim -s tvr_gls_tb -Ptvr_gls_tb.NUM_PHASES=$(GLS_PHASES) \
		dv/gls/tvr_gls_tb.sv $(GLS_NETLIST) $(CELL_MODELS) > $(GLS_DIR)/build.log 2>&1 || \
		{ tail -20 $(GLS_DIR)/build.log; exit 1; }
	vvp -n $(GLS_DIR)/sim > $(GLS_DIR)/sim.log 2>&1; tail -20 $(GLS_DIR)/sim.log
	@grep -q "^GLS PASS" $(GLS_DIR)/sim.log
