[tasks]
prove

[options]
mode prove
timeout 180

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl/include formal/hazard/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_rr_arb.sv rtl/front/sph_hazard.sv formal/hazard/sph_hazard_formal.sv --top sph_hazard_formal
prep -top sph_hazard_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/front/sph_hazard.sv ../../rtl/front/sph_hazard.sv
formal/hazard/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/hazard/sph_hazard_formal.sv sph_hazard_formal.sv
