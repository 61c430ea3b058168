rtl/pkg/ptm_axb_pkg.sv
rtl/asap7/fakeram7_64x256.sv
