rtl/cfg/mdh_cfg_linecard.sv
-f rtl/mdh_common.f
rtl/ram/behav/mdh_ram_1p.sv
rtl/ram/behav/mdh_ram_2p.sv
