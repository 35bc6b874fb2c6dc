+incdir+rtl/include
+define+SPH_RAM_MACROS
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_ram_1r1w.sv
rtl/common/sph_rr_arb.sv
rtl/front/sph_ingress_credit.sv
rtl/front/sph_ingress_grant.sv
rtl/front/sph_ingress_park.sv
rtl/front/sph_ingress_lane_r.sv
rtl/front/sph_ingress_lane_e.sv
rtl/front/sph_ingress.sv
rtl/front/sph_hazard.sv
dv/models/sph_regfile_model.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/unit/ingress/tb_ingress.sv
