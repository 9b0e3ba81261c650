// herd_tam_tap bound checker (Verilator only), after rtl/tap.f
sva/herd_tam_tap_sva.sv
