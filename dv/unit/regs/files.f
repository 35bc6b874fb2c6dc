+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/sf/sph_sf_pkg.sv
rtl/regs/sph_regs_pkg.sv
rtl/regs/sph_err_log.sv
rtl/regs/sph_regs.sv
dv/unit/regs/tb_regs_bench.sv
dv/unit/regs/tb_regs.sv
