// herd-tam engine bound checkers (Verilator only), after rtl/engine.f
sva/herd_tam_regs_sva.sv
sva/herd_tam_serial_sva.sv
sva/herd_tam_fetch_sva.sv
sva/herd_tam_seq_sva.sv
sva/herd_tam_tam_port_sva.sv
sva/herd_tam_checker_sva.sv
sva/herd_tam_engine_sva.sv
