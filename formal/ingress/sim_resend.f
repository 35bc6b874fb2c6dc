+incdir+rtl/include
+incdir+formal/include
formal/ingress/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/common/sph_fifo.sv
rtl/common/sph_ram_1r1w.sv
rtl/front/sph_ingress_grant.sv
rtl/front/sph_ingress_park.sv
rtl/front/sph_ingress_lane_r.sv
formal/ingress/sph_formal_requesters.sv
formal/ingress/sph_resend_formal.sv
formal/ingress/sph_resend_sim_tb.sv
