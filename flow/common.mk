# OpenROAD flow settings shared by both tops on sky130hd: sources, synthesis,
# corners and repair. Each top's config.mk sets its name, file list and area,
# then includes this file.
export PLATFORM = sky130hd

# Paths are taken from the config's place in the repository, never from the
# machine: DESIGN_CONFIG is the absolute path given on the command line.
HERD_TAM_FLOW_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
HERD_TAM_ROOT     := $(abspath $(HERD_TAM_FLOW_DIR)/../..)

# The sources are the top's file list, package first; its '//' comments and
# blank lines are dropped.
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(HERD_TAM_ROOT)/,$(shell sed -e 's://.*::' \
  -e 's:#.*::' $(HERD_TAM_ROOT)/rtl/$(HERD_TAM_FLIST)))
export VERILOG_INCLUDE_DIRS = $(HERD_TAM_ROOT)/rtl
export SDC_FILE = $(HERD_TAM_FLOW_DIR)/constraint.sdc

# Without -noabc the flow's abc maps adders on sky130hd to slow ripple chains.
export SYNTH_ARGS = -noabc

# The platform ships the typical library only; sign-off is at the kit's slow
# (ss, 100 C, 1.60 V) and fast (ff, -40 C, 1.95 V) corners.
HERD_TAM_LIB_DIR := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS        = slow fast
export SLOW_LIB_FILES = $(HERD_TAM_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(HERD_TAM_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib

# Repair every failing path, not only the worst ones, and repair hold to
# 0.1 ns above the limit, a guard for the gap between the flow's extraction
# and the silicon at the fast corner.
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 0.1
