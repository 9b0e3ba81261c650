// herd-tam engine: package first, units, top last
rtl/herd_tam_pkg.sv
rtl/herd_tam_rst_sync.sv
rtl/herd_tam_fifo.sv
rtl/herd_tam_ctx_ram.sv
rtl/herd_tam_regs.sv
rtl/herd_tam_serial.sv
rtl/herd_tam_fetch.sv
rtl/herd_tam_seq.sv
rtl/herd_tam_tam_port.sv
rtl/herd_tam_checker.sv
rtl/herd_tam_engine.sv
