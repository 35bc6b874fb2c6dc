[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 30
# Cover traces are written by replaying each witness in Yosys. Reading every
# signal back from the solver took most of the set's time.
reach: vcd_sim on
timeout 240

[engines]
prove: abc pdr
reach: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/done_ack/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/engine/sph_engine_arb.sv rtl/engine/sph_done_ack.sv formal/done_ack/sph_done_ack_formal.sv --top sph_done_ack_formal
prep -top sph_done_ack_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/engine/sph_engine_arb.sv ../../rtl/engine/sph_engine_arb.sv
rtl/engine/sph_done_ack.sv ../../rtl/engine/sph_done_ack.sv
formal/done_ack/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/done_ack/sph_done_ack_formal.sv sph_done_ack_formal.sv
