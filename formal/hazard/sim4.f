+incdir+rtl/include
+incdir+formal/include
formal/hazard/sph_cfg_formal4_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/front/sph_hazard.sv
formal/hazard/sph_hazard_formal.sv
formal/hazard/sph_hazard_sim_tb.sv
