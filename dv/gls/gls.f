rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_crc_pkg.sv
rtl/pkg/ptm_crc_block_pkg.sv
rtl/asap7/fakeram7_64x256.sv
