// herd_tam_tap driving a wrapper chain with no engine: the wrapper, the TAP's
// units (the package and the reset synchroniser are in the wrapper list
// already), the shared testbench parts, then the testbench.
rtl/wrapper.f
rtl/herd_tam_tap_pkg.sv
rtl/herd_tam_sync.sv
rtl/herd_tam_tap_ctrl.sv
rtl/herd_tam_tap_ir.sv
rtl/herd_tam_tap_bridge.sv
rtl/herd_tam_tap.sv
tb/tap/tap_tb_pkg.sv
tb/tap/tap_pin_driver.sv
tb/tap/tap_ref_model.sv
tb/common/tap_harness.sv
tb/tap/herd_tam_tap_alone_tb.sv
