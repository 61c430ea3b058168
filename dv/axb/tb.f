+incdir+dv/axb
dv/axb/ptm_axb_tb_pkg.sv
dv/axb/ptm_axb_tb_master.sv
dv/axb/ptm_axb_tb_memory.sv
dv/axb/ptm_axb_tb_link_tx.sv
dv/axb/ptm_axb_tb_link_rx.sv
dv/axb/ptm_axb_tb_scoreboard.sv
dv/axb/ptm_axb_tb.sv
