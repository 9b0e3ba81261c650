// herd_tam_tap chip-level testbench: the engine, the wrapper's units and the
// TAP's units (the package and the reset synchroniser are in the engine list
// already), the shared testbench parts, then the testbench.
rtl/engine.f
rtl/herd_tam_wir.sv
rtl/herd_tam_wby.sv
rtl/herd_tam_wpp_bypass.sv
rtl/herd_tam_wbr_in_cell.sv
rtl/herd_tam_wbr_out_cell.sv
rtl/herd_tam_wbr.sv
rtl/herd_tam_wrapper.sv
rtl/herd_tam_tap_pkg.sv
rtl/herd_tam_sync.sv
rtl/herd_tam_tap_ctrl.sv
rtl/herd_tam_tap_ir.sv
rtl/herd_tam_tap_bridge.sv
rtl/herd_tam_tap.sv
tb/common/wb_pattern_mem.sv
tb/top/tile_model.sv
tb/top/tam_pipe.sv
tb/top/cascade_ring.sv
tb/top/chip_tiles.sv
tb/top/chip_engine.sv
tb/tap/tap_tb_pkg.sv
tb/tap/tap_pin_driver.sv
tb/tap/tap_ref_model.sv
tb/common/tap_harness.sv
tb/tap/herd_tam_tap_chip_tb.sv
