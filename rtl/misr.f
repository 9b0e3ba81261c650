// herd_tam_misr: packages first, units, top last
rtl/herd_tam_pkg.sv
rtl/herd_tam_misr_pkg.sv
rtl/herd_tam_rst_sync.sv
rtl/herd_tam_misr_ram.sv
rtl/herd_tam_misr_regs.sv
rtl/herd_tam_misr_seq.sv
rtl/herd_tam_misr_obs.sv
rtl/herd_tam_misr_sig.sv
rtl/herd_tam_misr_vote.sv
rtl/herd_tam_misr.sv
