+incdir+dv/arb
dv/arb/ptm_arb_tb_pkg.sv
dv/arb/ptm_arb_tb_stack.sv
dv/arb/ptm_arb_tb_adapter.sv
dv/arb/ptm_arb_tb_scoreboard.sv
dv/arb/ptm_arb_tb.sv
dv/arb/ptm_arb_tb_cover.sv
