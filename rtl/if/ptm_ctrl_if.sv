// Control to every unit: link state, active mode, timers and the classification table
interface ptm_ctrl_if;
  import ptm_pkg::*;

  // state is LINK_RESET until the physical layer has reported Reset after our own reset,
  // a cleared link enable or a LinkError; units flush while it is LINK_RESET.
  ptm_link_e                   state;
  // state_next is what state becomes at the coming edge. It comes combinationally from this
  // cycle's rdi_pl_state_sts, so it carries the input delay of that port.
  ptm_link_e                   state_next;
  logic                        mode_lo;
  ptm_cfg_t                    cfg;
  ptm_cls_row_t [CLS_ROWS-1:0] cls;

  modport ctrl(output state, state_next, mode_lo, cfg, cls);
  modport unit(input state, state_next, mode_lo, cfg, cls);
endinterface
