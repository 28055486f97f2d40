`verilator_config
// Shared files: the configuration package is named mdh_cfg_pkg in every mdh_cfg_<cfg>.sv
// (the file list picks one), so its name never matches the file name.
lint_off -rule DECLFILENAME -file "*mdh_cfg_*.sv"
// Shared package and configuration constants serve every unit; this unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*mdh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*mdh_cfg_*.sv"
