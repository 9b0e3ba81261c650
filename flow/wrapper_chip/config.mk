# OpenROAD flow settings for herd_tam_wrapper at the parameters of the chip
# test bench, for the gate-level run of the top-level test (make netlist,
# synthesis only): TAM_W, IN_W and OUT_W 8, the top bit of each side excluded
# (0x80), safe values 0xA5 on the inputs and 0xC3 on the outputs.
export DESIGN_NAME        = herd_tam_wrapper
export DESIGN_NICKNAME    = herd_tam_wrapper_chip
export VERILOG_TOP_PARAMS = IN_EXCLUDE 128 OUT_EXCLUDE 128 IN_SAFE 165 OUT_SAFE 195
HERD_TAM_FLIST := wrapper.f

export DIE_AREA  = 0 0 100 100
export CORE_AREA = 10 10 90 90

include $(dir $(DESIGN_CONFIG))../common.mk

# The clock and port budgets are those of the default wrapper.
export SDC_FILE = $(HERD_TAM_ROOT)/flow/wrapper/constraint.sdc
