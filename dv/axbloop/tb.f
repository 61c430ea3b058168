+incdir+dv/axbloop
dv/axbloop/ptm_axbloop_tb_pkg.sv
dv/axbloop/ptm_axbloop_tb_master.sv
dv/axbloop/ptm_axbloop_tb_memory.sv
dv/axbloop/ptm_axbloop_tb_link.sv
dv/axbloop/ptm_axbloop_tb_ref.sv
dv/axbloop/ptm_axbloop_tb.sv
