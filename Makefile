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

VERILATOR_SIM := verilator --binary --timing --assert -j 0 \
	--x-initial unique --x-assign unique -Wno-fatal $(VDEFS)

TB_top := dv/tb/tb.f tvr_tb_top
TB_comp := dv/unit/comp/tb.f tb_comp
TB_dpwm := dv/unit/dpwm/tb.f tb_dpwm
TBS := top comp dpwm

.PHONY: all check lint elab test tbs $(addprefix tb-,$(TBS)) clean

all: check

# Everything CI runs, for both builds
check:
	$(MAKE) lint elab test BUILD=large
	$(MAKE) lint elab test BUILD=small

lint:
	verilator --lint-only -Wall $(VDEFS) -f $(RTL_F) --top-module tvr_top
	slang $(SDEFS) -f $(RTL_F) --top tvr_top -q
	verible-verilog-format --verify --inplace $(RTL_SV) $(DV_SV)

elab: | $(BDIR)
	yosys -q -l $(BDIR)/elab.log -p "read_slang $(SDEFS) -f $(RTL_F) --top tvr_top; script syn/elab.ys"

tbs: $(addprefix tb-,$(TBS))

tb-%: | $(BDIR)
	$(VERILATOR_SIM) -f $(word 1,$(TB_$*)) --top-module $(word 2,$(TB_$*)) \
		-Mdir $(BDIR)/$*/obj -o ../sim > $(BDIR)/$*.build.log 2>&1 || \
		(tail -40 $(BDIR)/$*.build.log; exit 1)

test: tbs
	python3 dv/run_tests.py --build $(BUILD) --bdir $(BDIR) $(if $(ONLY),--only $(ONLY))

$(BDIR):
	mkdir -p $@

clean:
	rm -rf build
