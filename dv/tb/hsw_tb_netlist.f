+incdir+dv/tb
rtl/common/hsw_pkg.sv
dv/tb/hsw_tb_pkg.sv
dv/tb/hsw_tb_dram.sv
dv/tb/hsw_tb_flash.sv
dv/tb/hsw_tb_host.sv
dv/tb/hsw_tb_top.sv
