`verilator_config
// Both build configurations declare package sph_cfg_pkg; the file names say which build
lint_off -rule DECLFILENAME -file "*/sph_cfg_*_pkg.sv"
// Package constants and helper functions are shared by units that each use part of them
lint_off -rule UNUSEDPARAM -file "*/sph_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/sph_cfg_*_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/sph_pkg.sv"
// Assertions disable on the asynchronous reset, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// I/O slave and APB inputs are read by the bridge and register block, not built yet
