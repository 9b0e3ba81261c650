# OpenROAD flow settings for herd_tam_wrapper on sky130hd at its default
# parameters (TAM_W 8, IN_W 8, OUT_W 8), timed at the slow and fast corners;
# the shared settings are in flow/common.mk.
# Run from a folder outside the repository (make pnr does so, in build/pnr/).
export DESIGN_NAME     = herd_tam_wrapper
export DESIGN_NICKNAME = herd_tam_wrapper
HERD_TAM_FLIST := wrapper.f

# A few hundred cells: the area is set by the power grid, which stops
# (PDN-0185) on a core under about 30 um, and by about 90 pins on the edges.
export DIE_AREA  = 0 0 100 100
export CORE_AREA = 10 10 90 90

include $(dir $(DESIGN_CONFIG))../common.mk
