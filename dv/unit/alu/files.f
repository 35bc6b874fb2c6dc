+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/data/sph_atomic_alu.sv
dv/unit/alu/tb_alu.sv
