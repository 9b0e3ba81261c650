// herd_tam_tap: packages first, units, top last
rtl/herd_tam_pkg.sv
rtl/herd_tam_tap_pkg.sv
rtl/herd_tam_rst_sync.sv
rtl/herd_tam_sync.sv
rtl/herd_tam_tap_ctrl.sv
rtl/herd_tam_tap_ir.sv
rtl/herd_tam_tap_bridge.sv
rtl/herd_tam_tap.sv
