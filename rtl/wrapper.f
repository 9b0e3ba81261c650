// herd_tam_wrapper: package first, units, top last
rtl/herd_tam_pkg.sv
rtl/herd_tam_rst_sync.sv
rtl/herd_tam_wir.sv
rtl/herd_tam_wby.sv
rtl/herd_tam_wpp_bypass.sv
rtl/herd_tam_wbr_in_cell.sv
rtl/herd_tam_wbr_out_cell.sv
rtl/herd_tam_wbr.sv
rtl/herd_tam_wrapper.sv
