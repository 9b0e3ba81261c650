// herd_tam_prpg chip-level testbench: the engine list, the wrapper's and the
// PRPG's own units (the package and the reset synchroniser are in the engine
// list already), the shared testbench parts, then the testbench.
rtl/engine.f
rtl/herd_tam_wir.sv
rtl/herd_tam_wby.sv
rtl/herd_tam_wpp_bypass.sv
rtl/herd_tam_wbr_in_cell.sv
rtl/herd_tam_wbr_out_cell.sv
rtl/herd_tam_wbr.sv
rtl/herd_tam_wrapper.sv
rtl/herd_tam_prpg_pkg.sv
rtl/herd_tam_prpg_regs.sv
rtl/herd_tam_prpg_seq.sv
rtl/herd_tam_prpg_gen.sv
rtl/herd_tam_prpg_stage.sv
rtl/herd_tam_prpg.sv
tb/common/wb_host.sv
tb/common/wb_pattern_mem.sv
tb/top/tile_model.sv
tb/top/tam_pipe.sv
tb/top/cascade_ring.sv
tb/top/chip_tiles.sv
tb/top/chip_engine.sv
tb/top/chip_source.sv
tb/prpg/herd_tam_prpg_chip_tb.sv
