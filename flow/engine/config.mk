# OpenROAD flow settings for herd_tam_engine on sky130hd at its default
# parameters (N_TILES 16, TAM_W 8, CHAIN_LEN 256, TAM_LATENCY 0), timed at
# the slow and fast corners; the shared settings are in flow/common.mk.
# Run from a folder outside the repository (make pnr does so, in build/pnr/).
export DESIGN_NAME     = herd_tam_engine
export DESIGN_NICKNAME = herd_tam_engine
HERD_TAM_FLIST := engine.f

# Synthesis gives about 6,200 cells and 87,000 um2, two thirds of it in about
# 2,000 flops (half of them the per-tile context); a 440 um core holds them
# at about 45% before buffering, with room for the clock tree and timing
# repair, and for about 390 pins on the edges.
export DIE_AREA  = 0 0 460 460
export CORE_AREA = 10 10 450 450

include $(dir $(DESIGN_CONFIG))../common.mk
