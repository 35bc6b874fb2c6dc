+incdir+rtl/include
+incdir+formal/include
formal/release/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/engine/sph_engine_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/engine/sph_engine_arb.sv
rtl/engine/sph_engine_release.sv
formal/release/sph_release_formal.sv
formal/release/sph_release_sim_tb.sv
