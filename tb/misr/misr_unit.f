// herd_tam_misr unit testbench: the MISR list, then the testbench.
rtl/misr.f
tb/misr/tb_misr.sv
