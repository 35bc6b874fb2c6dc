+incdir+rtl/include
+incdir+dv/unit/sf
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_rr_arb.sv
rtl/common/sph_secded_enc.sv
rtl/common/sph_secded_dec.sv
rtl/common/sph_ram_sp.sv
rtl/sf/sph_sf_pkg.sv
rtl/sf/sph_sf_queue.sv
rtl/sf/sph_sf_victim.sv
rtl/sf/sph_sf_busy.sv
rtl/sf/sph_sf_init.sv
rtl/sf/sph_sf_word_enc.sv
rtl/sf/sph_sf_lookup.sv
rtl/sf/sph_sf_bank.sv
rtl/sf/sph_sf_pipe.sv
dv/unit/sf/sf_model_pkg.sv
dv/unit/sf/tb_sf.sv
