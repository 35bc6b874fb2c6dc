+incdir+rtl/include
+define+SPH_RAM_MACROS
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_rr_arb.sv
rtl/common/sph_ram_1r1w.sv
rtl/data/sph_atomic_alu.sv
rtl/data/sph_mem_modify.sv
rtl/data/sph_mem_rd.sv
rtl/data/sph_mem_wb.sv
rtl/data/sph_mem_wb_issue.sv
rtl/data/sph_mem_axi.sv
rtl/data/sph_data_buf.sv
rtl/data/sph_rsp_router.sv
dv/models/sph_regfile_model.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
dv/unit/mem/tb_mem_slave.sv
dv/unit/mem/tb_mem.sv
