// herd-tam chip-level testbench: the engine list, the wrapper's own units
// (the package and the reset synchroniser are in the engine list already),
// then the testbench.
rtl/engine.f
rtl/herd_tam_wir.sv
rtl/herd_tam_wby.sv
rtl/herd_tam_wpp_bypass.sv
rtl/herd_tam_wbr_in_cell.sv
rtl/herd_tam_wbr_out_cell.sv
rtl/herd_tam_wbr.sv
rtl/herd_tam_wrapper.sv
tb/common/wb_host.sv
tb/common/wb_pattern_mem.sv
tb/top/tile_model.sv
tb/top/tam_pipe.sv
tb/top/cascade_ring.sv
tb/top/chip_tiles.sv
tb/top/herd_tam_top_tb.sv
