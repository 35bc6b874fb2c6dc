+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_rr_arb.sv
rtl/io/sph_io_bridge_addr.sv
rtl/io/sph_io_bridge.sv
dv/unit/io/tb_io.sv
