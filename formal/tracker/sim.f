+incdir+rtl/include
+incdir+formal/include
formal/tracker/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/engine/sph_engine_pkg.sv
dv/tb/sph_tb_bound_pkg.sv
rtl/engine/sph_snoop_collect.sv
rtl/engine/sph_tracker_slot.sv
rtl/engine/sph_tracker_name.sv
rtl/engine/sph_tracker_plan.sv
rtl/engine/sph_tracker_absorb.sv
rtl/engine/sph_tracker_victim.sv
rtl/engine/sph_tracker_stash.sv
rtl/engine/sph_tracker.sv
dv/tb/sph_tb_tracker_check.sv
formal/tracker/sph_tracker_formal.sv
formal/tracker/sph_tracker_sim_tb.sv
