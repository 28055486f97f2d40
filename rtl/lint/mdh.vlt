`verilator_config
// Each configuration package has one file per configuration but the same name.
lint_off -rule DECLFILENAME -file "*rtl/cfg/mdh_cfg_*.sv"
