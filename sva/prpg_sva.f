// herd_tam_prpg bound checker (Verilator only), after rtl/prpg.f
sva/herd_tam_prpg_sva.sv
