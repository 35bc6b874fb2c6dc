+incdir+rtl/include
+incdir+formal/include
formal/done_ack/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/engine/sph_engine_arb.sv
rtl/engine/sph_done_ack.sv
formal/done_ack/sph_done_ack_formal.sv
formal/done_ack/sph_done_ack_sim_tb.sv
