[tasks]
prove

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS -I rtl/include -I formal/include formal/wb_stash/sph_cfg_formal_pkg.sv rtl/pkg/sph_pkg.sv rtl/common/sph_fifo.sv rtl/common/sph_ram_1r1w.sv rtl/data/sph_mem_wb.sv rtl/data/sph_mem_wb_issue.sv formal/wb_stash/sph_wb_stash_formal.sv --top sph_wb_stash_formal
prep -top sph_wb_stash_formal

[files]
rtl/include/sph_assert.svh ../../rtl/include/sph_assert.svh
formal/include/sph_formal.svh ../include/sph_formal.svh
rtl/pkg/sph_pkg.sv ../../rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv ../../rtl/common/sph_fifo.sv
rtl/common/sph_ram_1r1w.sv ../../rtl/common/sph_ram_1r1w.sv
rtl/data/sph_mem_wb.sv ../../rtl/data/sph_mem_wb.sv
rtl/data/sph_mem_wb_issue.sv ../../rtl/data/sph_mem_wb_issue.sv
formal/wb_stash/sph_cfg_formal_pkg.sv sph_cfg_formal_pkg.sv
formal/wb_stash/sph_wb_stash_formal.sv sph_wb_stash_formal.sv
