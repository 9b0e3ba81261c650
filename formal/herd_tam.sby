# SymbiYosys proofs: one task per property and parameter set (see the Makefile's
# formal target). Every task is an unbounded proof.
[tasks]
rr_n4 rr
rr_n5 rr
rr_n16 rr
rr_n64 rr
stall_n16_l0 stall
stall_n16_l3 stall
rmw_n4_l0 rmw
rmw_n4_l3 rmw
rmw_n64_l0 rmw
rmw_n64_l3 rmw
normal_def wrp
normal_odd wrp
isolate_def wrp
isolate_odd wrp
bbm_def wrp
bbm_odd wrp

[options]
mode prove
~rmw: depth 3
rmw: depth 8

[engines]
rr: smtbmc yices
stall: smtbmc yices
rmw: smtbmc yices
wrp: abc pdr

[script]
rr_n4: read_slang -Irtl -f rtl/engine.f formal/herd_tam_seq_rr_fv.sv --top herd_tam_seq_rr_fv -G N_TILES=4
rr_n5: read_slang -Irtl -f rtl/engine.f formal/herd_tam_seq_rr_fv.sv --top herd_tam_seq_rr_fv -G N_TILES=5
rr_n16: read_slang -Irtl -f rtl/engine.f formal/herd_tam_seq_rr_fv.sv --top herd_tam_seq_rr_fv -G N_TILES=16
rr_n64: read_slang -Irtl -f rtl/engine.f formal/herd_tam_seq_rr_fv.sv --top herd_tam_seq_rr_fv -G N_TILES=64
stall_n16_l0: read_slang -Irtl -f rtl/engine.f formal/herd_tam_stall_fv.sv --top herd_tam_stall_fv -G N_TILES=16 -G TAM_LATENCY=0
stall_n16_l3: read_slang -Irtl -f rtl/engine.f formal/herd_tam_stall_fv.sv --top herd_tam_stall_fv -G N_TILES=16 -G TAM_LATENCY=3
rmw_n4_l0: read_slang -Irtl -f rtl/engine.f formal/herd_tam_rmw_fv.sv --top herd_tam_rmw_fv -G N_TILES=4 -G TAM_LATENCY=0
rmw_n4_l3: read_slang -Irtl -f rtl/engine.f formal/herd_tam_rmw_fv.sv --top herd_tam_rmw_fv -G N_TILES=4 -G TAM_LATENCY=3
rmw_n64_l0: read_slang -Irtl -f rtl/engine.f formal/herd_tam_rmw_fv.sv --top herd_tam_rmw_fv -G N_TILES=64 -G TAM_LATENCY=0
rmw_n64_l3: read_slang -Irtl -f rtl/engine.f formal/herd_tam_rmw_fv.sv --top herd_tam_rmw_fv -G N_TILES=64 -G TAM_LATENCY=3
normal_def: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=0
normal_odd: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=0 -G TAM_W=3 -G IN_W=7 -G OUT_W=5 -G IN_EXCLUDE=7'h08 -G OUT_EXCLUDE=5'h02 -G IN_SAFE=7'h05 -G OUT_SAFE=5'h11
isolate_def: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=1
isolate_odd: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=1 -G TAM_W=3 -G IN_W=7 -G OUT_W=5 -G IN_EXCLUDE=7'h08 -G OUT_EXCLUDE=5'h02 -G IN_SAFE=7'h05 -G OUT_SAFE=5'h11
bbm_def: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=2
bbm_odd: read_slang -Irtl -f rtl/wrapper.f formal/herd_tam_wir_model_fv.sv formal/herd_tam_wrapper_fv.sv --top herd_tam_wrapper_fv -G PROPERTY=2 -G TAM_W=3 -G IN_W=7 -G OUT_W=5 -G IN_EXCLUDE=7'h08 -G OUT_EXCLUDE=5'h02 -G IN_SAFE=7'h05 -G OUT_SAFE=5'h11
prep

[files]
rtl rtl
formal formal
