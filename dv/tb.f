+incdir+dv/tb
dv/tb/ptm_tb_pkg.sv
dv/tb/ptm_tb_link.sv
dv/tb/ptm_tb_fdi_driver.sv
dv/tb/ptm_tb_monitor.sv
dv/tb/ptm_tb_top.sv
dv/tb/ptm_tb_cover.sv
