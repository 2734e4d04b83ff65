+incdir+dv/tb
dv/tb/hsw_tb_pkg.sv
dv/tb/hsw_tb_dram.sv
dv/tb/hsw_tb_flash.sv
dv/tb/hsw_tb_host.sv
dv/tb/hsw_tb_top.sv
formal/hsw_credit_gate_sva.sv
formal/hsw_meter_sva.sv
formal/hsw_reloc_sva.sv
formal/hsw_event_queue_sva.sv
formal/hsw_grant_sva.sv
formal/hsw_progress_bind.sv
