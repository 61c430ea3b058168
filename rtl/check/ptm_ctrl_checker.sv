// Assertions bound into ptm_ctrl
module ptm_ctrl_checker
  import ptm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        write_access,

    input logic      [1:0] rdi_pl_state_sts,
    input logic      [1:0] rdi_lp_state_req,
    input logic      [1:0] fdi_pl_state_sts,
    input ptm_link_e       state,
    input logic            mode_lo,
    input logic            link_enable,
    input logic            retrain_event,

    input logic [ERR_NUM-1:0] err_status,
    input logic [ERR_NUM-1:0] irq_enable,
    input logic               irq,
    input logic               log_valid,
    input logic [        4:0] log_class,
    input logic               log_rx_run,
    input logic [  CNT_W-1:0] counter   [CNT_NUM]
);

  ptm_link_e pl_state;
  ptm_link_e request;
  logic      transfer_done;
  logic      map_hit;

  assign pl_state = ptm_link_e'(rdi_pl_state_sts);
  assign request = ptm_link_e'(rdi_lp_state_req);
  assign transfer_done = psel && penable && pready;

  // register map, decoded from the address ranges
  always_comb begin
    map_hit = 1'b0;
    if (paddr[1:0] == 2'b00) begin
      case (paddr)
        REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_EN, REG_ERR_STATUS, REG_ERR_LOG, REG_ACK_DELAY,
        REG_NAK_RETRY, REG_REPLAY_TIMEOUT, REG_REFRESH, REG_NAK_RUN:
        map_hit = 1'b1;
        default: map_hit = 1'b0;
      endcase
      if ((paddr >= REG_CNT_BASE) && (int'(paddr) < int'(REG_CNT_BASE) + 4 * CNT_NUM)) begin
        map_hit = 1'b1;
      end
      if ((paddr >= REG_DCLS_BASE) && (int'(paddr) < int'(REG_DCLS_BASE) + 4 * CLS_ROWS)) begin
        map_hit = 1'b1;
      end
    end
  end

  // Reset has been reported since the last reset, cleared enable or LinkError
  logic reset_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b0;
    else if (!link_enable || (pl_state == LINK_ERROR)) reset_seen <= 1'b0;
    else if (pl_state == LINK_RESET) reset_seen <= 1'b1;
  end

  // Checks are disabled on the sampled reset. A testbench may drive rst_n at the clock edge,
  // and the current value would then turn the checks on one edge before the design leaves reset.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // APB slave
  no_write_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !write_access)
  else $error("write accepted in reset");

  error_for_unmapped :
  assert property (transfer_done |-> pslverr == !map_hit)
  else $error("pslverr does not match the register map at %h", paddr);

  unmapped_reads_zero :
  assert property (transfer_done && !pwrite && !map_hit |-> prdata == '0)
  else $error("out-of-map read returned data");

  id_read :
  assert property (transfer_done && !pwrite && (paddr == REG_ID) |-> prdata == PTM_ID_VALUE)
  else $error("ID read returned %h", prdata);

  // link state after reset
  reset_state :
  assert property (disable iff (1'b0) !rst_n |=> (state == LINK_RESET)
      && (request == LINK_RESET) && (fdi_pl_state_sts == LINK_RESET))
  else $error("link state or request not Reset after reset");

  // link state rules
  request_never_error :
  assert property (request != LINK_ERROR)
  else $error("LinkError requested");

  state_never_error :
  assert property (state != LINK_ERROR)
  else $error("adapter link state is LinkError");

  error_sends_to_reset :
  assert property (pl_state == LINK_ERROR |=> (state == LINK_RESET)
      && (request == LINK_RESET) && (fdi_pl_state_sts == LINK_ERROR))
  else $error("LinkError did not take the link state to Reset");

  disable_sends_to_reset :
  assert property (!link_enable |=> state == LINK_RESET && request == LINK_RESET)
  else $error("cleared link enable did not request Reset");

  state_held_until_reset_seen :
  assert property (state != LINK_RESET |-> reset_seen)
  else $error("link state left Reset before the physical layer reported Reset");

  active_request_needs_reset_seen :
  assert property (request != LINK_RESET |-> reset_seen && $past(link_enable))
  else $error("Active or Retrain requested before Reset was reported");

  state_follows_status :
  assert property (reset_seen |-> state == $past(pl_state))
  else $error("link state does not follow the physical layer");

  fdi_shows_state :
  assert property ($past(pl_state) != LINK_ERROR |-> fdi_pl_state_sts == state)
  else $error("fdi_pl_state_sts differs from the link state");

  // retrain
  retrain_requested :
  assert property (retrain_event && (pl_state == LINK_ACTIVE) && link_enable && reset_seen
      |=> request == LINK_RETRAIN)
  else $error("retrain request not passed on");

  retrain_held :
  assert property ((request == LINK_RETRAIN) && (pl_state == LINK_ACTIVE) && link_enable
      |=> request == LINK_RETRAIN)
  else $error("Retrain request dropped while the link is Active");

  retrain_only_from_active :
  assert property (request == LINK_RETRAIN |-> $past(pl_state) == LINK_ACTIVE)
  else $error("Retrain requested while the link is not Active");

  // mode
  mode_sampled_at_link_up :
  assert property ($past(
      rst_n
  ) && $changed(
      mode_lo
  ) |-> (state == LINK_ACTIVE) && ($past(
      state
  ) == LINK_RESET))
  else $error("mode changed outside a link-up");

  // status, log and interrupt
  irq_from_status :
  assert property (irq == |(err_status & irq_enable))
  else $error("irq does not match ERR_STATUS and IRQ_EN");

  // These loops keep their own copy of last cycle's values instead of using $past, which
  // returned another loop instance's value in our Verilator runs. An edge that sampled rst_n low
  // counts as a clear, because the copy still holds the value from before a one-cycle reset.
  logic [ERR_NUM-1:0] status_before;
  logic [ERR_NUM-1:0] status_cleared;
  logic [  CNT_W-1:0] count_before   [CNT_NUM];
  logic [CNT_NUM-1:0] count_cleared;

  for (genvar i = 0; i < ERR_NUM; i++) begin : g_status
    always_ff @(posedge clk) begin
      status_before[i] <= err_status[i];
      status_cleared[i] <= (write_access && (paddr == REG_ERR_STATUS) && pwdata[i] && pstrb[i/8])
          || !rst_n;
    end

    status_cleared_by_write :
    assert property (status_before[i] && !err_status[i] |-> status_cleared[i])
    else $error("ERR_STATUS bit %0d cleared without a write", i);
  end

  rx_run_only_for_retrain :
  assert property (log_rx_run |-> log_valid && (log_class == 5'(ERR_RETRAIN)))
  else $error("ERR_LOG rx_run set for class %0d", log_class);

  log_cleared_by_write :
  assert property ($fell(log_valid) |-> $past((write_access && (paddr == REG_ERR_LOG)) || !rst_n))
  else $error("ERR_LOG cleared without a write");

  // counters only grow, until written
  for (genvar n = 0; n < CNT_NUM; n++) begin : g_counter
    always_ff @(posedge clk) begin
      count_before[n]  <= counter[n];
      count_cleared[n] <= (write_access && (int'(paddr) == int'(REG_CNT_BASE) + 4 * n)) || !rst_n;
    end

    counter_monotonic :
    assert property (counter[n] < count_before[n] |-> count_cleared[n])
    else $error("counter %0d went down without a write", n);
  end

endmodule

bind ptm_ctrl ptm_ctrl_checker u_ctrl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .write_access    (write_access),
    .rdi_pl_state_sts(rdi_pl_state_sts),
    .rdi_lp_state_req(rdi_lp_state_req),
    .fdi_pl_state_sts(fdi_pl_state_sts),
    .state           (link_state),
    .mode_lo         (mode_lo),
    .link_enable     (link_enable),
    .retrain_event   (retrain_event),
    .err_status      (err_status),
    .irq_enable      (irq_enable),
    .irq             (irq),
    .log_valid       (log_valid),
    .log_class       (log_class),
    .log_rx_run      (log_rx_run),
    .counter         (counter)
);

bind ptm_ctrl ptm_apb_checker u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready),
    .pslverr(pslverr)
);
