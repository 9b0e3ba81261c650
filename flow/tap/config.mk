# OpenROAD flow settings for herd_tam_tap on sky130hd at its default
# parameters (IR_W 4), timed at the slow and fast corners; the shared
# settings are in flow/common.mk.
# Run from a folder outside the repository (make pnr does so, in build/pnr/).
export DESIGN_NAME     = herd_tam_tap
export DESIGN_NICKNAME = herd_tam_tap
HERD_TAM_FLIST := tap.f

# About 210 flops (half of them the CTL_ACCESS register and the bridge's
# request and read data) and 106 pins: a 130 um core holds the synthesized
# cells at about half its area and, with the clock tree and the hold repair
# buffers, at about two thirds.
export DIE_AREA  = 0 0 150 150
export CORE_AREA = 10 10 140 140

include $(dir $(DESIGN_CONFIG))../common.mk
