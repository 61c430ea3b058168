// Bridge control unit: the APB registers, the configuration that every unit samples, status and
// buffer levels, event counters, error status with its first-error log, and irq.
// Read data and the transfer's error flag are fetched in the setup phase, as in the adapter, so
// the read mux has a whole cycle. The seven units' event counts are summed into a register and
// reach the 32-bit counters one cycle later, which keeps the adders off the units' late paths.
module ptm_axb_ctrl
  import ptm_axb_pkg::*;
  import ptm_apb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,

    input logic tl_link_up,

    ptm_axb_cfg_if.ctrl    cfg,
    ptm_axb_status_if.ctrl status,
    ptm_axb_event_if.ctrl  ev_ob_write,
    ptm_axb_event_if.ctrl  ev_ob_read,
    ptm_axb_event_if.ctrl  ev_cpl_rx,
    ptm_axb_event_if.ctrl  ev_rx_parse,
    ptm_axb_event_if.ctrl  ev_ib_write,
    ptm_axb_event_if.ctrl  ev_ib_read,
    ptm_axb_event_if.ctrl  ev_tx_arb
);

  localparam int REG_W = APB_DATA_W;
  localparam int ADDR_W = 12;
  localparam int WORD_LSB = 2;
  localparam int UNITS = 7;
  localparam int ADD_W = $clog2(UNITS + 1);
  localparam int HDR_DWS = HDR_W / 32;

  // counter block
  localparam int CNT_INDEX_W = $clog2(CNT_NUM);
  localparam int CNT_SPAN_LSB = WORD_LSB + CNT_INDEX_W;

  // window blocks: outbound windows first, then inbound, five words each
  localparam int WIN_REGS = 5;
  localparam int WIN_BLOCKS = 2 * WINDOWS;
  localparam int WIN_BLOCK_W = $clog2(WIN_BLOCKS);
  localparam int WIN_WORD_W = $clog2(AXB_WIN_STRIDE) - WORD_LSB;
  localparam int WIN_INDEX_LSB = WORD_LSB + WIN_WORD_W;
  localparam int WIN_SPAN_LSB = WIN_INDEX_LSB + WIN_BLOCK_W;
  localparam int REG_CTRL_WORD = 0;
  localparam int REG_SRC_LO_WORD = 1;
  localparam int REG_SRC_HI_WORD = 2;
  localparam int REG_DST_LO_WORD = 3;
  localparam int REG_DST_HI_WORD = 4;

  // bits that a window word keeps
  localparam logic [REG_W-1:0] OB_CTRL_BITS = 32'h0000_3F07;
  localparam logic [REG_W-1:0] IB_CTRL_BITS = 32'h0000_3F01;
  localparam logic [REG_W-1:0] BASE_LO_BITS = 32'hFFFF_F000;
  localparam logic [REG_W-1:0] AXI_HI_BITS = 32'h0000_FFFF;
  localparam logic [REG_W-1:0] PCIE_HI_BITS = 32'hFFFF_FFFF;
  localparam logic [REG_W-1:0] OB_KEEP[WIN_REGS] = '{
      OB_CTRL_BITS,
      BASE_LO_BITS,
      AXI_HI_BITS,
      BASE_LO_BITS,
      PCIE_HI_BITS
  };
  localparam logic [REG_W-1:0] IB_KEEP[WIN_REGS] = '{
      IB_CTRL_BITS,
      BASE_LO_BITS,
      PCIE_HI_BITS,
      BASE_LO_BITS,
      AXI_HI_BITS
  };

  // CTRL, STATUS, ERR_LOG and LEVELS fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int STATUS_LINK_UP_BIT = 0;
  localparam int STATUS_RX_EMPTY_BIT = 1;
  localparam int STATUS_TAGS_LSB = 8;
  localparam int STATUS_QUARANTINE_LSB = 16;
  localparam int LOG_CLASS_LSB = 0;
  localparam int LOG_VALID_BIT = 31;
  localparam int LEVELS_OB_POSTED_LSB = 0;
  localparam int LEVELS_CPL_LSB = 8;
  localparam int LEVELS_IB_POSTED_LSB = 24;
  localparam int LEVELS_IB_CPL_LSB = 0;
  localparam int LEVELS_NP_LSB = 8;

  localparam logic [1:0] SIZE_CODE_RESERVED = 2'd3;
  localparam logic [1:0] MRRS_RESET = SIZE_512;

  // APB phases
  logic access;
  logic transfer_done;
  logic write_access;

  assign pready = rst_n;
  assign access = psel && penable;
  assign transfer_done = access && pready;
  assign write_access = transfer_done && pwrite;

  // address decode
  logic                       word_aligned;
  logic                       sel_base;
  logic                       sel_log_hdr;
  logic                       sel_cnt;
  logic                       sel_win;
  logic                       in_map;
  logic [    CNT_INDEX_W-1:0] cnt_index;
  logic [    WIN_BLOCK_W-1:0] win_block;
  logic [     WIN_WORD_W-1:0] win_word;
  logic [ADDR_W-WORD_LSB-1:0] log_hdr_word;

  assign word_aligned = (paddr[WORD_LSB-1:0] == '0);
  assign cnt_index = paddr[WORD_LSB+:CNT_INDEX_W];
  assign win_block = paddr[WIN_INDEX_LSB+:WIN_BLOCK_W];
  assign win_word = paddr[WORD_LSB+:WIN_WORD_W];
  assign log_hdr_word = paddr[ADDR_W-1:WORD_LSB] - AXB_ERR_LOG_HDR[ADDR_W-1:WORD_LSB];

  assign sel_cnt = word_aligned
      && (paddr[ADDR_W-1:CNT_SPAN_LSB] == AXB_CNT_BASE[ADDR_W-1:CNT_SPAN_LSB])
      && (int'(cnt_index) < CNT_NUM);
  assign sel_win = word_aligned
      && (paddr[ADDR_W-1:WIN_SPAN_LSB] == AXB_OW_BASE[ADDR_W-1:WIN_SPAN_LSB])
      && (int'(win_word) < WIN_REGS);
  assign sel_log_hdr = word_aligned && (paddr >= AXB_ERR_LOG_HDR) && (int'(log_hdr_word) < HDR_DWS);

  always_comb begin
    case (paddr)
      AXB_ID, AXB_CTRL, AXB_STATUS, AXB_IRQ_EN, AXB_ERR_STATUS, AXB_ERR_LOG, AXB_LEVELS0,
      AXB_LEVELS1, AXB_REQ_ID, AXB_MPS, AXB_MRRS, AXB_RCB, AXB_CPL_TIMEOUT:
      sel_base = 1'b1;
      default: sel_base = 1'b0;
    endcase
  end

  assign in_map = sel_base || sel_log_hdr || sel_cnt || sel_win;

  // write data with byte strobes
  logic [REG_W-1:0] byte_mask;

  assign byte_mask = apb_byte_mask(pstrb);

  // global registers
  logic                     enable;
  logic [      ERR_NUM-1:0] irq_enable;
  logic [             15:0] requester_id;
  logic [              1:0] mps;
  logic [              1:0] mrrs;
  logic                     rcb;
  logic [CPL_TIMEOUT_W-1:0] cpl_timeout;
  logic                     cpl_timeout_write;
  logic [              1:0] mps_written;
  logic [              1:0] mrrs_written;

  assign mps_written  = 2'(apb_merge(REG_W'(mps), pwdata, pstrb));
  assign mrrs_written = 2'(apb_merge(REG_W'(mrrs), pwdata, pstrb));

  // A size code of 3 is reserved in PCIe, so a write of it leaves the register as it was.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      irq_enable <= '0;
      requester_id <= '0;
      mps <= SIZE_128;
      mrrs <= MRRS_RESET;
      rcb <= 1'b0;
      cpl_timeout <= CPL_TIMEOUT_RESET;
    end else if (write_access) begin
      case (paddr)
        AXB_CTRL: if (pstrb[0]) enable <= pwdata[CTRL_ENABLE_BIT];
        AXB_IRQ_EN: irq_enable <= ERR_NUM'(apb_merge(REG_W'(irq_enable), pwdata, pstrb));
        AXB_REQ_ID: requester_id <= 16'(apb_merge(REG_W'(requester_id), pwdata, pstrb));
        AXB_MPS: if (mps_written != SIZE_CODE_RESERVED) mps <= mps_written;
        AXB_MRRS: if (mrrs_written != SIZE_CODE_RESERVED) mrrs <= mrrs_written;
        AXB_RCB: if (pstrb[0]) rcb <= pwdata[0];
        AXB_CPL_TIMEOUT:
        cpl_timeout <= CPL_TIMEOUT_W'(apb_merge(REG_W'(cpl_timeout), pwdata, pstrb));
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) cpl_timeout_write <= 1'b0;
    else cpl_timeout_write <= write_access && (paddr == AXB_CPL_TIMEOUT);
  end

  assign cfg.enable = enable;
  assign cfg.requester_id = requester_id;
  assign cfg.mps = mps;
  assign cfg.mrrs = mrrs;
  assign cfg.rcb = rcb;
  assign cfg.cpl_timeout = cpl_timeout;
  assign cfg.cpl_timeout_write = cpl_timeout_write;

  // link state
  logic link_up;
  logic link_drop;
  logic link_rise;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up   <= 1'b0;
      link_drop <= 1'b0;
      link_rise <= 1'b0;
    end else begin
      link_up   <= tl_link_up;
      link_drop <= link_up && !tl_link_up;
      link_rise <= !link_up && tl_link_up;
    end
  end

  assign cfg.link_up   = link_up;
  assign cfg.link_drop = link_drop;
  assign cfg.link_rise = link_rise;

  // windows
  function automatic logic [PCIE_ADDR_W-1:PAGE_LSB] window_mask(input logic [WIN_SIZE_W-1:0] size);
    logic [PCIE_ADDR_W-1:PAGE_LSB] mask;
    for (int i = PAGE_LSB; i < PCIE_ADDR_W; i++) begin
      mask[i] = (i < int'(size));
    end
    return mask;
  endfunction

  function automatic logic window_size_ok(input logic [WIN_SIZE_W-1:0] size);
    return (int'(size) >= WIN_SIZE_MIN) && (int'(size) <= WIN_SIZE_MAX);
  endfunction

  logic [REG_W-1:0] win_reg[WIN_BLOCKS][WIN_REGS];
  logic [PCIE_ADDR_W-1:PAGE_LSB] win_mask[WIN_BLOCKS];
  logic [WIN_BLOCKS-1:0] win_on;

  // The mask and the on flag are taken from the written CTRL word at the same edge as the word
  // itself, so that a window never shows a new size with an old mask.
  for (genvar w = 0; w < WIN_BLOCKS; w++) begin : g_window
    localparam bit INBOUND = (w >= WINDOWS);

    logic [REG_W-1:0] current;
    logic [REG_W-1:0] merged;
    logic [WIN_SIZE_W-1:0] size_written;

    always_comb begin
      current = '0;
      for (int r = 0; r < WIN_REGS; r++) begin
        if (int'(win_word) == r) current = win_reg[w][r];
      end
    end

    assign merged = apb_merge(current, pwdata, pstrb);
    assign size_written = merged[WIN_SIZE_LSB+:WIN_SIZE_W];

    for (genvar r = 0; r < WIN_REGS; r++) begin : g_word
      localparam logic [REG_W-1:0] KEEP = INBOUND ? IB_KEEP[r] : OB_KEEP[r];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          win_reg[w][r] <= '0;
        end else if (write_access && sel_win && (int'(win_block) == w)
                     && (int'(win_word) == r)) begin
          win_reg[w][r] <= merged & KEEP;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        win_mask[w] <= '0;
        win_on[w]   <= 1'b0;
      end else if (write_access && sel_win && (int'(win_block) == w)
                   && (int'(win_word) == REG_CTRL_WORD)) begin
        win_mask[w] <= window_mask(size_written);
        win_on[w]   <= merged[WIN_ENABLE_BIT] && window_size_ok(size_written);
      end
    end
  end

  for (genvar n = 0; n < WINDOWS; n++) begin : g_cfg_window
    localparam int OB = n;
    localparam int IB = WINDOWS + n;

    logic [ AXI_ADDR_W-1:PAGE_LSB] ob_axi_base;
    logic [PCIE_ADDR_W-1:PAGE_LSB] ob_pcie_base;
    logic [PCIE_ADDR_W-1:PAGE_LSB] ib_pcie_base;
    logic [ AXI_ADDR_W-1:PAGE_LSB] ib_axi_base;

    assign ob_axi_base = {
      win_reg[OB][REG_SRC_HI_WORD][AXI_ADDR_W-REG_W-1:0],
      win_reg[OB][REG_SRC_LO_WORD][REG_W-1:PAGE_LSB]
    };
    assign ob_pcie_base = {
      win_reg[OB][REG_DST_HI_WORD], win_reg[OB][REG_DST_LO_WORD][REG_W-1:PAGE_LSB]
    };
    assign ib_pcie_base = {
      win_reg[IB][REG_SRC_HI_WORD], win_reg[IB][REG_SRC_LO_WORD][REG_W-1:PAGE_LSB]
    };
    assign ib_axi_base = {
      win_reg[IB][REG_DST_HI_WORD][AXI_ADDR_W-REG_W-1:0],
      win_reg[IB][REG_DST_LO_WORD][REG_W-1:PAGE_LSB]
    };

    ptm_ob_window_t ob_window;
    ptm_ib_window_t ib_window;

    // base bits under the size are cleared here, so a unit may merge without masking the base
    always_comb begin
      ob_window.enable = win_on[OB];
      ob_window.ro = win_reg[OB][REG_CTRL_WORD][WIN_RO_BIT];
      ob_window.ns = win_reg[OB][REG_CTRL_WORD][WIN_NS_BIT];
      ob_window.offset_mask = win_mask[OB][AXI_ADDR_W-1:PAGE_LSB];
      ob_window.axi_base = ob_axi_base & ~win_mask[OB][AXI_ADDR_W-1:PAGE_LSB];
      ob_window.pcie_base = ob_pcie_base & ~win_mask[OB];

      ib_window.enable = win_on[IB];
      ib_window.offset_mask = win_mask[IB];
      ib_window.pcie_base = ib_pcie_base & ~win_mask[IB];
      ib_window.axi_base = ib_axi_base & ~win_mask[IB][AXI_ADDR_W-1:PAGE_LSB];
    end

    assign cfg.ob_window[n] = ob_window;
    assign cfg.ib_window[n] = ib_window;
  end

  // event counts of all units
  logic [CNT_NUM-1:0] unit_count[UNITS];

  assign unit_count[0] = ev_ob_write.count;
  assign unit_count[1] = ev_ob_read.count;
  assign unit_count[2] = ev_cpl_rx.count;
  assign unit_count[3] = ev_rx_parse.count;
  assign unit_count[4] = ev_ib_write.count;
  assign unit_count[5] = ev_ib_read.count;
  assign unit_count[6] = ev_tx_arb.count;

  logic [ADD_W-1:0] count_sum[CNT_NUM];
  logic [ADD_W-1:0] count_add[CNT_NUM];

  always_comb begin
    for (int n = 0; n < CNT_NUM; n++) begin
      count_sum[n] = '0;
      for (int u = 0; u < UNITS; u++) begin
        count_sum[n] = count_sum[n] + ADD_W'(unit_count[u][n]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count_add <= '{default: '0};
    else count_add <= count_sum;
  end

  // saturating counters
  logic [CNT_W-1:0] counter[CNT_NUM];
  logic [CNT_NUM-1:0] cnt_clear;

  for (genvar n = 0; n < CNT_NUM; n++) begin : g_counter
    logic [CNT_W:0] sum;

    assign sum = {1'b0, counter[n]} + (CNT_W + 1)'(count_add[n]);
    assign cnt_clear[n] = write_access && sel_cnt && (int'(cnt_index) == n);

    // A clear keeps the count waiting in count_add, which holds the previous cycle's events.
    always_ff @(posedge clk) begin
      if (!rst_n) counter[n] <= '0;
      else if (cnt_clear[n]) counter[n] <= CNT_W'(count_add[n]);
      else if (sum[CNT_W]) counter[n] <= '1;
      else counter[n] <= sum[CNT_W-1:0];
    end
  end

  // error classes
  logic [ERR_NUM-1:0] err_fire;

  assign err_fire = ev_ob_write.error | ev_ob_read.error | ev_cpl_rx.error | ev_rx_parse.error
      | ev_ib_write.error | ev_ib_read.error | ev_tx_arb.error;

  // log offers
  logic [UNITS-1:0] offer;
  logic [ERR_W-1:0] offer_class[UNITS];
  logic [HDR_W-1:0] offer_hdr  [UNITS];

  assign offer = {
    ev_tx_arb.log_valid,
    ev_ib_read.log_valid,
    ev_ib_write.log_valid,
    ev_rx_parse.log_valid,
    ev_cpl_rx.log_valid,
    ev_ob_read.log_valid,
    ev_ob_write.log_valid
  };
  assign offer_class[0] = ev_ob_write.log_class;
  assign offer_class[1] = ev_ob_read.log_class;
  assign offer_class[2] = ev_cpl_rx.log_class;
  assign offer_class[3] = ev_rx_parse.log_class;
  assign offer_class[4] = ev_ib_write.log_class;
  assign offer_class[5] = ev_ib_read.log_class;
  assign offer_class[6] = ev_tx_arb.log_class;
  assign offer_hdr[0] = ev_ob_write.log_hdr;
  assign offer_hdr[1] = ev_ob_read.log_hdr;
  assign offer_hdr[2] = ev_cpl_rx.log_hdr;
  assign offer_hdr[3] = ev_rx_parse.log_hdr;
  assign offer_hdr[4] = ev_ib_write.log_hdr;
  assign offer_hdr[5] = ev_ib_read.log_hdr;
  assign offer_hdr[6] = ev_tx_arb.log_hdr;

  // lowest class wins, and the lower unit number among equal classes; every pair is compared
  // side by side instead of in a chain
  logic [UNITS-1:0] offer_wins;
  logic [ERR_W-1:0] first_class;
  logic [HDR_W-1:0] first_hdr;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      offer_wins[u] = offer[u];
      for (int v = 0; v < UNITS; v++) begin
        if (v < u && offer[v] && (offer_class[v] <= offer_class[u])) offer_wins[u] = 1'b0;
        if (v > u && offer[v] && (offer_class[v] < offer_class[u])) offer_wins[u] = 1'b0;
      end
    end
  end

  always_comb begin
    first_class = '0;
    first_hdr   = '0;
    for (int u = 0; u < UNITS; u++) begin
      first_class = first_class | (offer_wins[u] ? offer_class[u] : '0);
      first_hdr   = first_hdr | (offer_wins[u] ? offer_hdr[u] : '0);
    end
  end

  // sticky status, first-error log and interrupt
  logic [ERR_NUM-1:0] err_status;
  logic [ERR_NUM-1:0] err_clear;
  logic               log_clear;
  logic               log_valid;
  logic [  ERR_W-1:0] log_class;
  logic [  HDR_W-1:0] log_hdr;

  assign err_clear = (write_access && (paddr == AXB_ERR_STATUS)) ?
      ERR_NUM'(pwdata & byte_mask) : '0;
  assign log_clear = write_access && (paddr == AXB_ERR_LOG);

  // An error in the cycle of its clear stays set, to avoid losing it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      irq <= 1'b0;
    end else begin
      err_status <= (err_status & ~err_clear) | err_fire;
      irq <= |(err_status & irq_enable);
    end
  end

  // An offer in the cycle of a clear is logged, as if the clear came first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
      log_class <= '0;
      log_hdr   <= '0;
    end else if ((|offer) && (!log_valid || log_clear)) begin
      log_valid <= 1'b1;
      log_class <= first_class;
      log_hdr   <= first_hdr;
    end else if (log_clear) begin
      log_valid <= 1'b0;
      log_class <= '0;
      log_hdr   <= '0;
    end
  end

  // read mux
  logic [REG_W-1:0] status_word;
  logic [REG_W-1:0] log_word;
  logic [REG_W-1:0] levels0_word;
  logic [REG_W-1:0] levels1_word;
  logic [REG_W-1:0] base_read;
  logic [REG_W-1:0] reset_read;
  logic [REG_W-1:0] cnt_read;
  logic [REG_W-1:0] win_read;
  logic [REG_W-1:0] hdr_read;
  logic [REG_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_LINK_UP_BIT] = link_up;
    status_word[STATUS_RX_EMPTY_BIT] = status.rx_buffers_empty;
    status_word[STATUS_TAGS_LSB+:6] = status.tags_outstanding;
    status_word[STATUS_QUARANTINE_LSB+:6] = status.tags_quarantined;

    log_word = '0;
    log_word[LOG_VALID_BIT] = log_valid;
    log_word[LOG_CLASS_LSB+:ERR_W] = log_class;

    levels0_word = '0;
    levels0_word[LEVELS_OB_POSTED_LSB+:8] = status.ob_posted_lines;
    levels0_word[LEVELS_CPL_LSB+:9] = status.cpl_lines;
    levels0_word[LEVELS_IB_POSTED_LSB+:8] = status.ib_posted_lines;

    levels1_word = '0;
    levels1_word[LEVELS_IB_CPL_LSB+:8] = status.ib_cpl_lines;
    levels1_word[LEVELS_NP_LSB+:5] = status.np_entries;
  end

  always_comb begin
    case (paddr)
      AXB_ID: base_read = AXB_ID_VALUE;
      AXB_CTRL: base_read = REG_W'(enable);
      AXB_STATUS: base_read = status_word;
      AXB_IRQ_EN: base_read = REG_W'(irq_enable);
      AXB_ERR_STATUS: base_read = REG_W'(err_status);
      AXB_ERR_LOG: base_read = log_word;
      AXB_LEVELS0: base_read = levels0_word;
      AXB_LEVELS1: base_read = levels1_word;
      AXB_REQ_ID: base_read = REG_W'(requester_id);
      AXB_MPS: base_read = REG_W'(mps);
      AXB_MRRS: base_read = REG_W'(mrrs);
      AXB_RCB: base_read = REG_W'(rcb);
      AXB_CPL_TIMEOUT: base_read = REG_W'(cpl_timeout);
      default: base_read = '0;
    endcase
  end

  // reset values, for a transfer whose setup phase falls in reset
  always_comb begin
    case (paddr)
      AXB_ID: reset_read = AXB_ID_VALUE;
      AXB_MRRS: reset_read = REG_W'(MRRS_RESET);
      AXB_CPL_TIMEOUT: reset_read = REG_W'(CPL_TIMEOUT_RESET);
      default: reset_read = '0;
    endcase
  end

  always_comb begin
    cnt_read = '0;
    for (int n = 0; n < CNT_NUM; n++) begin
      if (int'(cnt_index) == n) cnt_read = counter[n];
    end
  end

  always_comb begin
    win_read = '0;
    for (int w = 0; w < WIN_BLOCKS; w++) begin
      for (int r = 0; r < WIN_REGS; r++) begin
        if ((int'(win_block) == w) && (int'(win_word) == r)) win_read = win_reg[w][r];
      end
    end
  end

  always_comb begin
    hdr_read = '0;
    for (int k = 0; k < HDR_DWS; k++) begin
      if (int'(log_hdr_word) == k) hdr_read = log_hdr[32*k+:32];
    end
  end

  always_comb begin
    if (!rst_n) read_word = reset_read;
    else if (sel_cnt) read_word = cnt_read;
    else if (sel_win) read_word = win_read;
    else if (sel_log_hdr) read_word = hdr_read;
    else read_word = base_read;
  end

  // APB response registers
  // We load read data and the error flag in the setup phase and in a held access phase (reset
  // only), so a read returns the register as it was in the cycle before the access phase.
  logic [REG_W-1:0] read_data;
  logic             slave_error;

  always_ff @(posedge clk) begin
    if (psel && !transfer_done) begin
      read_data   <= pwrite ? '0 : read_word;
      slave_error <= !in_map;
    end else if (!rst_n) begin
      read_data   <= '0;
      slave_error <= 1'b0;
    end else begin
      slave_error <= 1'b0;
    end
  end

  assign prdata  = read_data;
  assign pslverr = slave_error && access;

endmodule
