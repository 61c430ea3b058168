// Assertions bound into ptm_axb_ctrl
module ptm_axb_ctrl_checker
  import ptm_axb_pkg::*;
#(
    parameter int UNITS = 7
) (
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
    input logic        tl_link_up,

    input logic                 link_up,
    input logic                 link_drop,
    input logic                 link_rise,
    input logic           [1:0] mps,
    input logic           [1:0] mrrs,
    input logic                 cpl_timeout_write,
    input ptm_ob_window_t       ob_window        [WINDOWS],
    input ptm_ib_window_t       ib_window        [WINDOWS],

    input logic [ERR_NUM-1:0] err_fire,
    input logic [ERR_NUM-1:0] err_status,
    input logic [ERR_NUM-1:0] irq_enable,
    input logic               irq,
    input logic [  UNITS-1:0] offer,
    input logic [  ERR_W-1:0] offer_class[  UNITS],
    input logic               log_valid,
    input logic [  ERR_W-1:0] log_class,
    input logic [  HDR_W-1:0] log_hdr,
    input logic [  CNT_W-1:0] counter    [CNT_NUM],
    input logic [CNT_NUM-1:0] cnt_clear
);

  logic transfer_done;
  logic map_hit;

  assign transfer_done = psel && penable && pready;

  // register map, decoded from the address ranges
  always_comb begin
    map_hit = 1'b0;
    if (paddr[1:0] == 2'b00) begin
      if (paddr <= AXB_CPL_TIMEOUT) map_hit = 1'b1;
      for (int n = 0; n < 2 * WINDOWS; n++) begin
        if ((int'(paddr) >= int'(AXB_OW_BASE) + 32 * n)
            && (int'(paddr) <= int'(AXB_OW_BASE) + 32 * n + int'(WIN_DST_HI))) begin
          map_hit = 1'b1;
        end
      end
      if ((paddr >= AXB_CNT_BASE) && (int'(paddr) < int'(AXB_CNT_BASE) + 4 * CNT_NUM)) begin
        map_hit = 1'b1;
      end
    end
  end

  // lowest class offered this cycle
  logic [ERR_W-1:0] lowest_offer;

  always_comb begin
    lowest_offer = '1;
    for (int u = 0; u < UNITS; u++) begin
      if (offer[u] && (offer_class[u] < lowest_offer)) lowest_offer = offer_class[u];
    end
  end

  // Checks follow the sampled reset, because a testbench may drive rst_n at the clock edge and
  // the current value would turn them on one edge early.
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
  assert property (transfer_done && !pwrite && (paddr == AXB_ID) |-> prdata == AXB_ID_VALUE)
  else $error("ID read returned %h", prdata);

  // link state
  link_registered :
  assert property ($past(rst_n) |-> link_up == $past(tl_link_up))
  else $error("link_up is not tl_link_up of the previous cycle");

  drop_on_fall :
  assert property ($past(rst_n) |-> link_drop == ($past(link_up) && !link_up))
  else $error("link_drop does not mark the fall of link_up");

  rise_on_rise :
  assert property ($past(rst_n) |-> link_rise == (!$past(link_up) && link_up))
  else $error("link_rise does not mark the rise of link_up");

  // configuration
  size_codes_legal :
  assert property ((mps != 2'd3) && (mrrs != 2'd3))
  else $error("MPS or MRRS holds the reserved code");

  timeout_write_pulse :
  assert property (cpl_timeout_write == $past(write_access && (paddr == AXB_CPL_TIMEOUT)))
  else $error("cpl_timeout_write does not follow a CPL_TIMEOUT write");

  for (genvar n = 0; n < WINDOWS; n++) begin : g_window
    ob_mask_contiguous :
    assert property (((ob_window[n].offset_mask >> 1) & ~ob_window[n].offset_mask) == '0)
    else $error("outbound window %0d mask %h has a gap", n, ob_window[n].offset_mask);

    ib_mask_contiguous :
    assert property (((ib_window[n].offset_mask >> 1) & ~ib_window[n].offset_mask) == '0)
    else $error("inbound window %0d mask %h has a gap", n, ib_window[n].offset_mask);

    ob_base_aligned :
    assert property (((ob_window[n].axi_base & ob_window[n].offset_mask) == '0)
        && ((ob_window[n].pcie_base[AXI_ADDR_W-1:PAGE_LSB] & ob_window[n].offset_mask) == '0))
    else $error("outbound window %0d base has bits under its size", n);

    ib_base_aligned :
    assert property (((ib_window[n].pcie_base & ib_window[n].offset_mask) == '0)
        && ((ib_window[n].axi_base & ib_window[n].offset_mask[AXI_ADDR_W-1:PAGE_LSB]) == '0))
    else $error("inbound window %0d base has bits under its size", n);

    ob_enabled_within_limit :
    assert property (ob_window[n].enable |-> !ob_window[n].offset_mask[AXI_ADDR_W-1])
    else $error("outbound window %0d enabled with a size over the limit", n);

    ib_enabled_within_limit :
    assert property (ib_window[n].enable |-> !ib_window[n].offset_mask[WIN_SIZE_MAX])
    else $error("inbound window %0d enabled with a size over the limit", n);
  end

  // status and interrupt
  irq_registered :
  assert property ($past(rst_n) |-> irq == $past(|(err_status & irq_enable)))
  else $error("irq is not last cycle's ERR_STATUS & IRQ_EN");

  error_sets_status :
  assert property (err_fire != '0 |=> (err_status & $past(err_fire)) == $past(err_fire))
  else $error("error class not raised in ERR_STATUS");

  // last cycle's values, kept per loop instance; a reset counts as a clear
  logic [ERR_NUM-1:0] status_before;
  logic [ERR_NUM-1:0] status_cleared;

  for (genvar i = 0; i < ERR_NUM; i++) begin : g_status
    always_ff @(posedge clk) begin
      status_before[i] <= err_status[i];
      status_cleared[i] <= (write_access && (paddr == AXB_ERR_STATUS) && pwdata[i] && pstrb[i/8])
          || !rst_n;
    end

    status_cleared_by_write :
    assert property (status_before[i] && !err_status[i] |-> status_cleared[i])
    else $error("ERR_STATUS bit %0d cleared without a write", i);
  end

  // first-error log
  logic log_cleared;

  assign log_cleared = write_access && (paddr == AXB_ERR_LOG);

  log_takes_first :
  assert property ((offer != '0) && (!log_valid || log_cleared)
      |=> log_valid && (log_class == $past(
      lowest_offer
  )))
  else $error("ERR_LOG did not take the lowest class offered");

  log_kept :
  assert property (log_valid && !log_cleared |=> log_valid && $stable({log_class, log_hdr}))
  else $error("ERR_LOG changed without a write");

  log_empty_reads_zero :
  assert property (!log_valid |-> (log_class == '0) && (log_hdr == '0))
  else $error("empty ERR_LOG holds a class or header");

  // counters only grow, by at most one per unit, and stop at all ones until written
  logic [  CNT_W-1:0] count_before  [CNT_NUM];
  logic [CNT_NUM-1:0] count_cleared;

  for (genvar n = 0; n < CNT_NUM; n++) begin : g_counter
    always_ff @(posedge clk) begin
      count_before[n]  <= counter[n];
      count_cleared[n] <= cnt_clear[n] || !rst_n;
    end

    counter_monotonic :
    assert property (counter[n] < count_before[n] |-> count_cleared[n])
    else $error("counter %0d went down without a write", n);

    counter_saturates :
    assert property (count_before[n] == '1 && !count_cleared[n] |-> counter[n] == '1)
    else $error("counter %0d left all ones without a write", n);

    counter_small_steps :
    assert property (!count_cleared[n] |-> counter[n] - count_before[n] <= CNT_W'(UNITS))
    else $error("counter %0d jumped from %h to %h", n, count_before[n], counter[n]);
  end

endmodule

bind ptm_axb_ctrl ptm_axb_ctrl_checker #(
    .UNITS(UNITS)
) u_ctrl_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .write_access     (write_access),
    .tl_link_up       (tl_link_up),
    .link_up          (link_up),
    .link_drop        (link_drop),
    .link_rise        (link_rise),
    .mps              (mps),
    .mrrs             (mrrs),
    .cpl_timeout_write(cpl_timeout_write),
    .ob_window        (cfg.ob_window),
    .ib_window        (cfg.ib_window),
    .err_fire         (err_fire),
    .err_status       (err_status),
    .irq_enable       (irq_enable),
    .irq              (irq),
    .offer            (offer),
    .offer_class      (offer_class),
    .log_valid        (log_valid),
    .log_class        (log_class),
    .log_hdr          (log_hdr),
    .counter          (counter),
    .cnt_clear        (cnt_clear)
);

bind ptm_axb_ctrl ptm_apb_checker u_apb_checker (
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
