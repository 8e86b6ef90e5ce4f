`verilator_config
// The shared package defines constants and helper functions for every unit and both
// builds, so some are unused in a given build.
lint_off -rule UNUSEDPARAM -file "*/ist_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ist_cfg_native_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/ist_cfg_full_pkg.sv"
// Package functions take whole entries and use only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*/ist_pkg.sv"
// The configuration package is named ist_cfg_pkg in both builds and lives in a file per build.
lint_off -rule DECLFILENAME -file "*/ist_cfg_native_pkg.sv"
lint_off -rule DECLFILENAME -file "*/ist_cfg_full_pkg.sv"
