+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
+define+SPH_NETLIST
rtl/pkg/sph_cfg_small_pkg.sv
rtl/pkg/sph_pkg.sv
dv/models/sph_regfile_model.sv
dv/models/fakeram7_2048x39.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
-f dv/tb/tb_files.f
