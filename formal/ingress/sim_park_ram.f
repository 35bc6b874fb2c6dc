+define+PARK_RAM
+incdir+rtl/include
+incdir+formal/include
formal/ingress/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/common/sph_ram_1r1w.sv
rtl/front/sph_ingress_park.sv
formal/ingress/sph_park_formal.sv
formal/ingress/sph_park_sim_tb.sv
