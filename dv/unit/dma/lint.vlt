`verilator_config
// Lint of mdh_bufmgr and mdh_dma through mdh_bufdma_wrap (with rtl/lint/mdh.vlt).
// Shared package and configuration constants serve every unit; these use a subset.
lint_off -rule UNUSEDPARAM -file "*mdh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*mdh_cfg_*.sv"
