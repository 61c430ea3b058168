// Control to every arbiter unit: link and stack states, weights and map rows
interface ptm_arb_cfg_if;
  import ptm_pkg::*;
  import ptm_arb_pkg::*;

  // link_state is ad_pl_state_sts registered once. active is each stack's virtual state and
  // flush pulses for one cycle when a stack leaves Active or the link state enters Reset or
  // LinkError.
  ptm_link_e                   link_state;
  logic         [  STACKS-1:0] active;
  logic         [  STACKS-1:0] flush;
  logic         [WEIGHT_W-1:0] weight  [  STACKS];
  ptm_map_row_t                map_row [MAP_ROWS];

  modport ctrl(output link_state, active, flush, weight, map_row);
  modport unit(input link_state, active, flush, weight, map_row);
endinterface
