-Irtl/include
-Idv/unit/engine
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_rr_arb.sv
rtl/engine/sph_engine_pkg.sv
rtl/engine/sph_engine_arb.sv
rtl/engine/sph_decide.sv
rtl/engine/sph_snoop_collect.sv
rtl/engine/sph_snoop.sv
rtl/engine/sph_tracker_slot.sv
rtl/engine/sph_tracker_name.sv
rtl/engine/sph_tracker_plan.sv
rtl/engine/sph_tracker_absorb.sv
rtl/engine/sph_tracker_victim.sv
rtl/engine/sph_tracker_stash.sv
rtl/engine/sph_tracker.sv
rtl/engine/sph_done_ack.sv
rtl/engine/sph_engine_release.sv
rtl/engine/sph_engine_decide.sv
rtl/engine/sph_engine_ports.sv
rtl/engine/sph_engine_err.sv
rtl/engine/sph_tracker_array.sv
dv/unit/engine/tb_engine.sv
