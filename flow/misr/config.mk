# OpenROAD flow settings for herd_tam_misr on sky130hd at its default
# parameters (N_TILES 16, TAM_W 8, SIG_W 32, MISR_LATENCY 0), timed at the
# slow and fast corners; the shared settings are in flow/common.mk.
# Run from a folder outside the repository (make pnr does so, in build/pnr/).
export DESIGN_NAME     = herd_tam_misr
export DESIGN_NICKNAME = herd_tam_misr
HERD_TAM_FLIST := misr.f

# Synthesis gives about 4,000 cells and 52,000 um2, three fifths of it in
# about 1,100 flops (half of them the 512-bit signature RAM, most of the rest
# the register file, the configuration latched at ARM and the vote); a 340 um
# core holds them at 45% before buffering and about 54% after, with room for
# the RAM's two read muxes and some 270 pins on the edges.
export DIE_AREA  = 0 0 360 360
export CORE_AREA = 10 10 350 350

include $(dir $(DESIGN_CONFIG))../common.mk
