# OpenROAD flow settings for herd_tam_engine at its largest legal size,
# N_TILES 64 (other parameters at their defaults), where the WPO return mux
# and the context array peak; timed at the slow and fast corners like the
# default build, whose shared settings are in flow/common.mk.
export DESIGN_NAME        = herd_tam_engine
export DESIGN_NICKNAME    = herd_tam_engine64
export VERILOG_TOP_PARAMS = N_TILES 64
HERD_TAM_FLIST := engine.f

# About 4,000 context bits in flops plus 64 tiles' maps and strobes: roughly
# three times the default build's area; a 760 um core keeps the utilisation
# near the default's and leaves the edges room for about 830 pins.
export DIE_AREA  = 0 0 780 780
export CORE_AREA = 10 10 770 770

include $(dir $(DESIGN_CONFIG))../common.mk
