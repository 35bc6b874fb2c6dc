rtl/common/sph_secded_enc.sv
rtl/common/sph_secded_dec.sv
dv/unit/secded/tb_secded_width.sv
dv/unit/secded/tb_secded.sv
