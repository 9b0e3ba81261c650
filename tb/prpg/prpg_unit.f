// herd_tam_prpg unit testbench: the PRPG list, the shared Wishbone host, then
// the testbench.
rtl/prpg.f
tb/common/wb_host.sv
tb/prpg/tb_prpg.sv
