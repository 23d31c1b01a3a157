# UNIT names the module taken as the top. The whole controller is the default, and make pnr
# sets one unit at a time.
UNIT ?= tvr_top

export DESIGN_NAME = $(UNIT)
export PLATFORM = asap7
export DESIGN_NICKNAME = tvr_$(BUILD)

export VERILOG_FILES = $(addprefix $(REPO)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(REPO)/rtl/tvr.f))
export SDC_FILE = $(REPO)/syn/tvr.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
ifeq ($(BUILD),small)
export VERILOG_DEFINES = -DTVR_BUILD_SMALL
NUM_PHASES := 4
else
NUM_PHASES := 12
endif

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export PLACE_DENSITY = 0.60

# Timing is repaired on estimated parasitics, before the detailed router and extraction
# move the figures. Registered unit outputs came out of routing up to 25 ps short of their
# hold budget at the fast corner after a repair with 5 ps of margin, so the port paths are
# repaired with 25 ps more (syn/hold_repair.tcl). The hold repair inserts a buffer only
# where the setup slack exceeds the hold shortfall with its margin, and the setup repair of
# the next step takes back whatever goes past the setup margin. A larger margin therefore
# leaves a port with little setup slack less hold, not more, so no unit takes more.
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 5
export PORT_HOLD_MARGIN = 25
# Board inputs get their hold delay as one chain at the port before the design is resized
# (syn/port_pad.tcl); the repairs of the clock-tree and global-route steps take the rest.
# The flow clears its own margin variables before that step, so the chain takes copies.
export PRE_RESIZE_TCL = $(REPO)/syn/port_pad.tcl
export PORT_PAD_CELL = $(HOLD_BUF_CELL)
export PORT_PAD_HOLD_SLACK = $(shell echo $$(($(HOLD_SLACK_MARGIN) + $(PORT_HOLD_MARGIN))))
export PORT_PAD_SETUP_SLACK = $(SETUP_SLACK_MARGIN)
export PRE_CTS_TCL = $(REPO)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO)/syn/hold_repair.tcl

# UNIT OVERRIDES
# The comparator synchronizer is built as wide as the top builds it. Its few flops would
# give a core narrower than one pitch of the M5 and M6 power straps, so its core is fixed.
ifeq ($(UNIT),tvr_sync)
export VERILOG_TOP_PARAMS = WIDTH $(NUM_PHASES)
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 1.08 1.08 15.12 15.12
else ifeq ($(UNIT),tvr_dl_cal)
# Nearly every input of the calibration unit is a board input, and their hold delay for the
# block's clock latency more than doubles the unit's cells, so its core is spread thinner.
export CORE_UTILIZATION = 20
else ifeq ($(UNIT)-$(BUILD),tvr_regs-small)
# The four-phase register block carries the hold buffers of its bus inputs, which the
# global router cannot pass at a 45% core.
export CORE_UTILIZATION = 30
else ifeq ($(UNIT)-$(BUILD),tvr_adc_fe-large)
# The hold chains of the twelve-phase converter inputs congest the global router at a 45%
# core.
export CORE_UTILIZATION = 25
else ifeq ($(UNIT)-$(BUILD),tvr_regs-large)
# The twelve-phase register block has 3,041 ports, which the die perimeter of a 45% core
# cannot place (a 30% core gives 3,020 pin positions), so its core is spread thinner.
export CORE_UTILIZATION = 28
else
export CORE_UTILIZATION = 45
endif
