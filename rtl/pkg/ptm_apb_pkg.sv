// APB slave helpers shared by the control units
package ptm_apb_pkg;

  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  // byte lanes selected by pstrb
  function automatic logic [APB_DATA_W-1:0] apb_byte_mask(input logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    for (int b = 0; b < APB_STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // register word after a write: strobed lanes from wdata, the others kept
  function automatic logic [APB_DATA_W-1:0] apb_merge(input logic [APB_DATA_W-1:0] old_word,
                                                      input logic [APB_DATA_W-1:0] wdata,
                                                      input logic [APB_STRB_W-1:0] strb);
    logic [APB_DATA_W-1:0] mask;
    mask = apb_byte_mask(strb);
    return (old_word & ~mask) | (wdata & mask);
  endfunction

endpackage
