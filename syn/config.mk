export DESIGN_NAME = tvr_top
export PLATFORM = asap7
export DESIGN_NICKNAME = tvr_$(BUILD)

export VERILOG_FILES = $(addprefix $(REPO)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(REPO)/rtl/tvr.f))
export SDC_FILE = $(REPO)/syn/tvr.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
ifeq ($(BUILD),small)
export VERILOG_DEFINES = -DTVR_BUILD_SMALL
endif

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
