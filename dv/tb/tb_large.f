+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
-f rtl/sph_large.f
-f dv/tb/tb_files.f
dv/tb/sph_tb_cover.sv
dv/tb/sph_tb_tracker_check.sv
dv/tb/sph_tb_tracker_bind.sv
