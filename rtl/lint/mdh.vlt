`verilator_config
// Each configuration package has one file per configuration but the same name.
lint_off -rule DECLFILENAME -file "*rtl/cfg/mdh_cfg_*.sv"
// Register-word decoders take the whole 64-bit entry; each unit uses its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdh_pkg.sv" -match "*function variable are not used: 'raw'*"
