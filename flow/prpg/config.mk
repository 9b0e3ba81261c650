# OpenROAD flow settings for herd_tam_prpg on sky130hd at its default
# parameters (N_TILES 16, TAM_W 8, PRPG_W 32), timed at the slow and fast
# corners; the shared settings are in flow/common.mk.
# Run from a folder outside the repository (make pnr does so, in build/pnr/).
export DESIGN_NAME     = herd_tam_prpg
export DESIGN_NICKNAME = herd_tam_prpg
HERD_TAM_FLIST := prpg.f

# About 330 flops (a third of them the register file, a sixth the stage's
# WPI and WPC) and some 230 pins: a 170 um core holds them at well under
# half its area, with room along the edges for the pins.
export DIE_AREA  = 0 0 190 190
export CORE_AREA = 10 10 180 180

include $(dir $(DESIGN_CONFIG))../common.mk
