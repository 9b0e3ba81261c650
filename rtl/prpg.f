// herd_tam_prpg: packages first, units, top last
rtl/herd_tam_pkg.sv
rtl/herd_tam_prpg_pkg.sv
rtl/herd_tam_rst_sync.sv
rtl/herd_tam_prpg_regs.sv
rtl/herd_tam_prpg_seq.sv
rtl/herd_tam_prpg_gen.sv
rtl/herd_tam_prpg_stage.sv
rtl/herd_tam_prpg.sv
