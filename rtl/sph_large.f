rtl/pkg/sph_cfg_large_pkg.sv
-f rtl/sph_core.f
