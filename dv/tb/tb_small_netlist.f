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
dv/agent/sph_tb_agent_pkg.sv
dv/agent/sph_tb_agent.sv
dv/model/sph_model.c
dv/tb/sph_tb_regs_dpi.c
dv/tb/sph_tb_pkg.sv
dv/tb/sph_tb_fabric.sv
dv/tb/sph_tb_mem.sv
dv/tb/sph_tb_monitor.sv
dv/tb/sph_tb_home_check.sv
dv/tb/sph_tb_io_master.sv
dv/tb/sph_tb_apb.sv
dv/tb/sph_tb_top.sv
