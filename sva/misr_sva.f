// herd_tam_misr bound checker (Verilator only), after rtl/misr.f
sva/herd_tam_misr_sva.sv
