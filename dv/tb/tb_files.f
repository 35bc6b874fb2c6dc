dv/agent/sph_tb_agent_pkg.sv
dv/agent/sph_tb_agent.sv
dv/model/sph_model.c
dv/tb/sph_tb_regs_dpi.c
dv/tb/sph_tb_pkg.sv
dv/tb/sph_tb_bound_pkg.sv
dv/tb/sph_tb_fabric.sv
dv/tb/sph_tb_mem.sv
dv/tb/sph_tb_monitor.sv
dv/tb/sph_tb_home_check.sv
dv/tb/sph_tb_io_master.sv
dv/tb/sph_tb_apb.sv
dv/tb/sph_tb_top.sv
