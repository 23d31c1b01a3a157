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

# Verilator inlines every task a test process calls, so the testbench processes become very
# large C++ functions that take tens of minutes to optimize. They are compiled without
# optimization, which costs simulation speed but keeps a build to a few minutes.
VERILATOR_SIM := verilator --binary --timing --assert -j 0 \
	--x-initial unique --x-assign unique -Wno-fatal $(VDEFS) \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

TB_top := dv/tb/tb.f tvr_tb_top
TB_dpwm := dv/unit/dpwm/tb.f tb_dpwm
TBS := top dpwm

.PHONY: all check lint elab test tbs $(addprefix tb-,$(TBS)) clean

all: check

# Everything CI runs. Only the mutation rows of units with their own testbench run here,
# because every other row rebuilds the top testbench. make mutants runs them all.
check:
	$(MAKE) lint elab test BUILD=large
	$(MAKE) lint elab test formal coverage BUILD=small
	$(MAKE) mutants BUILD=small UNITS=comp,dpwm

lint:
	verilator --lint-only -Wall $(VDEFS) -f $(RTL_F) --top-module tvr_top
	slang $(SDEFS) -f $(RTL_F) --top tvr_top -q
	verible-verilog-format --verify --inplace $(RTL_SV) $(DV_SV)

elab: | $(BDIR)
	yosys -q -l $(BDIR)/elab.log -p "read_slang $(SDEFS) -f $(RTL_F) --top tvr_top; script syn/elab.ys"

tbs: $(addprefix tb-,$(TBS))

define TB_RULE
tb-$(1): | $(BDIR)
	mkdir -p $$(BDIR)/$(1)/obj
	$$(VERILATOR_SIM) -f $$(word 1,$$(TB_$(1))) --top-module $$(word 2,$$(TB_$(1))) \
		-Mdir $$(BDIR)/$(1)/obj -o ../sim > $$(BDIR)/$(1).build.log 2>&1 || \
		(tail -40 $$(BDIR)/$(1).build.log; exit 1)
endef
$(foreach tb,$(TBS),$(eval $(call TB_RULE,$(tb))))

test: tbs
	python3 dv/run_tests.py --build $(BUILD) --bdir $(BDIR) $(if $(ONLY),--only $(ONLY))

# MUTATION CHECK, faults of dv/mutants/mutants.tsv applied to copies under $(BDIR)/mutants
MUTANT_JOBS ?= 0

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --build $(BUILD) --bdir $(BDIR) --jobs $(MUTANT_JOBS) \
		$(if $(UNITS),--units $(UNITS)) $(if $(ONLY),--only $(ONLY)) $(if $(MUTANTS),--table $(MUTANTS))

$(BDIR):
	mkdir -p $@

clean:
	rm -rf build

# COVERAGE
# The top testbench is rebuilt with counters in its own folder. The unit tests are left
# out: the DPWM testbench holds the unit under another hierarchy, so each of its branches
# would be counted twice, and the compensator test builds its own model.
COV_DIR ?= $(BDIR)/coverage
COV_JOBS ?= 3

.PHONY: coverage
coverage:
	mkdir -p $(COV_DIR)/top/obj
	$(VERILATOR_SIM) --coverage-line --coverage-user dv/coverage/coverage.vlt \
		-f $(word 1,$(TB_top)) --top-module $(word 2,$(TB_top)) -Mdir $(COV_DIR)/top/obj \
		-o ../sim > $(COV_DIR)/top.build.log 2>&1 || (tail -40 $(COV_DIR)/top.build.log; exit 1)
	rm -rf $(COV_DIR)/data $(COV_DIR)/annotate
	python3 dv/run_tests.py --build $(BUILD) --bdir $(COV_DIR) --status pass \
		--coverage $(COV_DIR)/data --jobs $(COV_JOBS)
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/merged.dat \
		> $(COV_DIR)/annotate.log
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --out $(COV_DIR) \
		--exclusions dv/coverage/exclusions.txt --min 90 --build $(BUILD) --tests $(COV_DIR)/data

# FORMAL, small build
FORMAL_RUNS := tvr_phase_interlock:free tvr_phase_interlock:spec tvr_fault_off:prove \
	tvr_fault_off:cover tvr_regs_commit:prove tvr_regs_commit:cover \
	tvr_one_pulse:trail tvr_one_pulse:dual tvr_one_pulse:cover
FORMAL_DIR ?= build/small/formal

.PHONY: formal
formal:
	mkdir -p $(FORMAL_DIR)
	@set -e; for run in $(FORMAL_RUNS); do \
	  job=$${run%%:*}; task=$${run##*:}; start=$$(date +%s); \
	  echo "sby $$job $$task"; \
	  sby -f -d $(FORMAL_DIR)/$$job-$$task dv/formal/$$job.sby $$task > $(FORMAL_DIR)/$$job-$$task.log 2>&1 || \
	    { tail -20 $(FORMAL_DIR)/$$job-$$task.log; exit 1; }; \
	  grep -q "DONE (PASS" $(FORMAL_DIR)/$$job-$$task.log || { tail -20 $(FORMAL_DIR)/$$job-$$task.log; exit 1; }; \
	  echo "  passed in $$(( $$(date +%s) - start )) s"; \
	done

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
# own top, and the DPWM as its time base and one of each per-phase module. ONLY=tvr_dpwm
# routes the DPWM whole. Every unit starts from a clean folder, because the flow does not
# rebuild when the configuration changes. The machine is shared, so the flow runs on
# PNR_THREADS threads.
PNR_DIR ?= /tmp/tvr-pnr-$(BUILD)
PNR_THREADS ?= 2
PNR_UNITS := tvr_sync tvr_dl_cal tvr_transient tvr_balance tvr_phase_mgr tvr_setpoint \
	tvr_protect tvr_telemetry tvr_adc_fe tvr_comp tvr_regs tvr_dpwm_timebase tvr_dpwm_phase \
	tvr_dpwm_edge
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

$(BUDGETS): $(BUDGET_NETLIST) syn/tvr.sdc syn/unit_budgets.tcl
	cd $(BUDGET_DIR) && RESULTS_DIR=$(dir $(BUDGET_NETLIST)) \
		UNITS="$(PNR_UNITS) tvr_dpwm" BUDGETS=$@.new \
		sta -no_splash -exit $(CURDIR)/syn/unit_budgets.tcl > $(BUDGET_DIR)/sta.log 2>&1 || \
		{ tail -n 20 $(BUDGET_DIR)/sta.log; exit 1; }
	mv $@.new $@

.PHONY: pnr budgets
budgets: $(BUDGETS)

pnr: $(BUDGETS)
	@for unit in $(PNR_RUN); do \
	  work=$(PNR_DIR)/$$unit; start=$$(date +%s); \
	  echo "pnr $$unit"; \
	  rm -rf $$work; mkdir -p $$work; \
	  $(MAKE) -C $$work -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	    REPO=$(CURDIR) BUILD=$(BUILD) UNIT=$$unit WORK_HOME=$$work NUM_CORES=$(PNR_THREADS) \
	    PORT_BUDGETS=$(BUDGETS) \
	    $$work/logs/asap7/tvr_$(BUILD)/base/6_report.log \
	    $$work/results/asap7/tvr_$(BUILD)/base/6_final.sdc > $$work/flow.log 2>&1 && \
	  (cd $$work && RESULTS_DIR=$$work/results/asap7/tvr_$(BUILD)/base FIGURES=$$work/figures.txt \
	    openroad -no_init -threads $(PNR_THREADS) -exit $(CURDIR)/syn/pnr_sta.tcl \
	    > $$work/sta.log 2>&1) || \
	    tail -n 5 $$work/flow.log $$work/sta.log; \
	  echo "  done in $$(( $$(date +%s) - start )) s"; \
	done
	python3 syn/pnr_check.py --dir $(PNR_DIR) --build $(BUILD) $(PNR_RUN)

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
