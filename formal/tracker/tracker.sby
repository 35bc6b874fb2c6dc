[tasks]
invariant
bounded
bound
reach

[options]
invariant: mode prove
bounded: mode bmc
bounded: depth 30
bound: mode bmc
bound: depth 49
~bound: timeout 900
bound: timeout 3600
reach: mode cover
reach: depth 40

[engines]
invariant: abc pdr
~invariant: smtbmc yices

[script]
bounded: read_slang -DFORMAL -DSYNTHESIS -DTRACKER_BOUND -I rtl/include -I formal/include formal/tracker/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/engine/sph_engine_pkg.sv dv/tb/sph_tb_bound_pkg.sv rtl/engine/sph_snoop_collect.sv rtl/engine/sph_tracker_slot.sv rtl/engine/sph_tracker_name.sv rtl/engine/sph_tracker_plan.sv rtl/engine/sph_tracker_absorb.sv rtl/engine/sph_tracker_victim.sv rtl/engine/sph_tracker_stash.sv rtl/engine/sph_tracker.sv dv/tb/sph_tb_tracker_check.sv formal/tracker/sph_tracker_formal.sv --top sph_tracker_formal
bound: read_slang -DFORMAL -DSYNTHESIS -DTRACKER_BOUND -I rtl/include -I formal/include formal/tracker/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/engine/sph_engine_pkg.sv dv/tb/sph_tb_bound_pkg.sv rtl/engine/sph_snoop_collect.sv rtl/engine/sph_tracker_slot.sv rtl/engine/sph_tracker_name.sv rtl/engine/sph_tracker_plan.sv rtl/engine/sph_tracker_absorb.sv rtl/engine/sph_tracker_victim.sv rtl/engine/sph_tracker_stash.sv rtl/engine/sph_tracker.sv dv/tb/sph_tb_tracker_check.sv formal/tracker/sph_tracker_formal.sv --top sph_tracker_formal
reach: read_slang -DFORMAL -DSYNTHESIS -DTRACKER_BOUND -DTRACKER_REACH -I rtl/include -I formal/include formal/tracker/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/engine/sph_engine_pkg.sv dv/tb/sph_tb_bound_pkg.sv rtl/engine/sph_snoop_collect.sv rtl/engine/sph_tracker_slot.sv rtl/engine/sph_tracker_name.sv rtl/engine/sph_tracker_plan.sv rtl/engine/sph_tracker_absorb.sv rtl/engine/sph_tracker_victim.sv rtl/engine/sph_tracker_stash.sv rtl/engine/sph_tracker.sv dv/tb/sph_tb_tracker_check.sv formal/tracker/sph_tracker_formal.sv --top sph_tracker_formal
invariant: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/tracker/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/engine/sph_engine_pkg.sv dv/tb/sph_tb_bound_pkg.sv rtl/engine/sph_snoop_collect.sv rtl/engine/sph_tracker_slot.sv rtl/engine/sph_tracker_name.sv rtl/engine/sph_tracker_plan.sv rtl/engine/sph_tracker_absorb.sv rtl/engine/sph_tracker_victim.sv rtl/engine/sph_tracker_stash.sv rtl/engine/sph_tracker.sv dv/tb/sph_tb_tracker_check.sv formal/tracker/sph_tracker_formal.sv --top sph_tracker_formal
prep -top sph_tracker_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
formal/tracker/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/engine/sph_engine_pkg.sv ../../rtl/engine/sph_engine_pkg.sv
dv/tb/sph_tb_bound_pkg.sv ../../dv/tb/sph_tb_bound_pkg.sv
rtl/engine/sph_snoop_collect.sv ../../rtl/engine/sph_snoop_collect.sv
rtl/engine/sph_tracker_slot.sv ../../rtl/engine/sph_tracker_slot.sv
rtl/engine/sph_tracker_name.sv ../../rtl/engine/sph_tracker_name.sv
rtl/engine/sph_tracker_plan.sv ../../rtl/engine/sph_tracker_plan.sv
rtl/engine/sph_tracker_absorb.sv ../../rtl/engine/sph_tracker_absorb.sv
rtl/engine/sph_tracker_victim.sv ../../rtl/engine/sph_tracker_victim.sv
rtl/engine/sph_tracker_stash.sv ../../rtl/engine/sph_tracker_stash.sv
rtl/engine/sph_tracker.sv ../../rtl/engine/sph_tracker.sv
dv/tb/sph_tb_tracker_check.sv ../../dv/tb/sph_tb_tracker_check.sv
formal/tracker/sph_tracker_formal.sv sph_tracker_formal.sv
