dv/unit/hwy/tb_hwy_pkg.sv
dv/unit/hwy/tb_hwy_framer.sv
dv/unit/hwy/tb_mdh_hwy.sv
