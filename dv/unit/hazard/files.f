+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/front/sph_hazard.sv
dv/unit/hazard/tb_hazard.sv
