+incdir+rtl/include
+incdir+formal/include
formal/wb_stash/sph_cfg_formal_pkg.sv
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_ram_1r1w.sv
rtl/data/sph_mem_wb.sv
rtl/data/sph_mem_wb_issue.sv
formal/wb_stash/sph_wb_stash_formal.sv
formal/wb_stash/sph_wb_stash_sim_tb.sv
