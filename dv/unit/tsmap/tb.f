dv/unit/tsmap/tb_mdh_tsmap.sv
