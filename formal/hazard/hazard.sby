[tasks]
prove
reach
prove4
reach4

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 12
prove4: mode prove
prove4: depth 3
reach4: mode cover
reach4: depth 12
# Cover traces are written by replaying each witness in Yosys. Reading every
# signal back from the solver took most of the cover sets' time.
reach: vcd_sim on
reach4: vcd_sim on
timeout 240

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/hazard/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/front/sph_hazard.sv formal/hazard/sph_hazard_formal.sv --top sph_hazard_formal
reach: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/hazard/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/front/sph_hazard.sv formal/hazard/sph_hazard_formal.sv --top sph_hazard_formal
prove4: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/hazard/sph_cfg_formal4_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/front/sph_hazard.sv formal/hazard/sph_hazard_formal.sv --top sph_hazard_formal
reach4: read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/hazard/sph_cfg_formal4_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/front/sph_hazard.sv formal/hazard/sph_hazard_formal.sv --top sph_hazard_formal
prep -top sph_hazard_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/front/sph_hazard.sv ../../rtl/front/sph_hazard.sv
formal/hazard/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/hazard/sph_cfg_formal4_pkg.sv sph_cfg_formal4_pkg.sv
formal/hazard/sph_hazard_formal.sv sph_hazard_formal.sv
