dv/unit/rx/tb_mdh_rx_engine.sv
