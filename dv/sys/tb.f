+incdir+dv/tb
+incdir+dv/sys
dv/tb/ptm_tb_pkg.sv
dv/tb/ptm_tb_link.sv
dv/tb/ptm_tb_monitor.sv
dv/sys/ptm_sys_pkg.sv
dv/sys/ptm_sys_stack_driver.sv
dv/sys/ptm_sys_stack_monitor.sv
dv/sys/ptm_sys_fdi_tap.sv
dv/sys/ptm_sys_vlink_model.sv
dv/sys/ptm_sys_tb.sv
dv/sys/ptm_sys_cover.sv
