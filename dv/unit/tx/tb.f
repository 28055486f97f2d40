dv/unit/tx/tb_mdh_tx_engine.sv
