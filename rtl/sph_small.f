rtl/pkg/sph_cfg_small_pkg.sv
-f rtl/sph_core.f
