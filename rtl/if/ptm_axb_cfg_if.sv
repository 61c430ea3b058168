// Bridge control to every unit: enable, link state and the configuration registers
interface ptm_axb_cfg_if;
  import ptm_axb_pkg::*;

  // link_up is tl_link_up registered once; link_drop and link_rise pulse for one cycle as it
  // falls and rises. A unit samples the fields it needs at the edge that accepts a request and
  // keeps them with the request.
  logic                         enable;
  logic                         link_up;
  logic                         link_drop;
  logic                         link_rise;
  logic           [       15:0] requester_id;
  logic           [        1:0] mps;
  logic           [        1:0] mrrs;
  logic                         rcb;
  logic           [CPL_TIMEOUT_W-1:0] cpl_timeout;
  logic                         cpl_timeout_write;
  ptm_ob_window_t               ob_window[WINDOWS];
  ptm_ib_window_t               ib_window[WINDOWS];

  modport ctrl(
      output enable, link_up, link_drop, link_rise, requester_id, mps, mrrs, rcb, cpl_timeout,
      cpl_timeout_write, ob_window, ib_window
  );
  modport unit(
      input enable, link_up, link_drop, link_rise, requester_id, mps, mrrs, rcb, cpl_timeout,
      cpl_timeout_write, ob_window, ib_window
  );
endinterface
