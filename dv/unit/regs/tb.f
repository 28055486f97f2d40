// Register-unit testbench (mdh_regs, mdh_cmd, mdh_evq); the runner adds rtl/mdh_<cfg>.f and rtl/mdh_sva.f.
dv/unit/regs/tb_regs_pkg.sv
dv/unit/regs/tb_regs_wb.sv
dv/unit/regs/tb_regs_win.sv
dv/unit/regs/tb_regs_cpl.sv
dv/unit/regs/tb_regs_fence.sv
dv/unit/regs/tb_regs_evsrc.sv
dv/unit/regs/tb_mdh_regs.sv
