+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/common/sph_rr_arb.sv
rtl/engine/sph_snoop_collect.sv
rtl/engine/sph_engine_arb.sv
rtl/bi/sph_bi_slot.sv
rtl/bi/sph_bi_engine.sv
dv/unit/bi/tb_bi.sv
