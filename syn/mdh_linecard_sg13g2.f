rtl/cfg/mdh_cfg_linecard.sv
-f rtl/mdh_common.f
rtl/ram/sg13g2/mdh_sg13g2_1p.sv
rtl/ram/sg13g2/mdh_sg13g2_2p.sv
rtl/ram/sg13g2/mdh_ram_1p.sv
rtl/ram/sg13g2/mdh_ram_2p.sv
