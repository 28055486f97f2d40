dv/unit/dma/tb_mdh_dma.sv
