[tasks]
prove

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/release/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/engine/sph_engine_pkg.sv rtl/common/sph_rr_arb.sv rtl/engine/sph_engine_arb.sv rtl/engine/sph_engine_release.sv formal/release/sph_release_formal.sv --top sph_release_formal
prep -top sph_release_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/engine/sph_engine_pkg.sv ../../rtl/engine/sph_engine_pkg.sv
rtl/common/sph_rr_arb.sv ../../rtl/common/sph_rr_arb.sv
rtl/engine/sph_engine_arb.sv ../../rtl/engine/sph_engine_arb.sv
rtl/engine/sph_engine_release.sv ../../rtl/engine/sph_engine_release.sv
formal/release/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/release/sph_release_formal.sv sph_release_formal.sv
