rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_arb_pkg.sv
