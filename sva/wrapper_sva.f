// herd_tam_wrapper bound checkers (Verilator only)
sva/herd_tam_wrapper_sva.sv
sva/herd_tam_wir_sva.sv
