+define+PTM_SRAM_MACRO
rtl/asap7/fakeram7_64x256.sv
-f rtl/ptm_axi_bridge.f
