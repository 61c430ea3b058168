// Control unit: APB registers, counters, error log and link-state sequencing.
// Every unit reports its events here, where they feed saturating counters and sticky error bits.
// We hold the adapter's link state in Reset after reset, a cleared link enable or a LinkError
// until the physical layer has reported Reset, and then follow the physical layer's status.
// Read data is fetched in the APB setup phase, so the read mux gets a whole cycle.
module ptm_ctrl
  import ptm_pkg::*;
  import ptm_apb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.ctrl  ctrl,
    ptm_event_if.ctrl ev,

    input  logic [1:0] rdi_pl_state_sts,
    output logic [1:0] rdi_lp_state_req,
    output logic [1:0] fdi_pl_state_sts,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int DATA_W = 32;
  localparam int ADDR_W = 12;
  localparam int WORD_LSB = 2;
  localparam int CNT_INDEX_W = 6;
  localparam int DCLS_INDEX_W = $clog2(CLS_ROWS);
  localparam int CNT_SPAN_LSB = WORD_LSB + CNT_INDEX_W;
  localparam int DCLS_SPAN_LSB = WORD_LSB + DCLS_INDEX_W;
  localparam int ADD_W = 7;
  localparam int ERR_CLASS_W = 5;

  // STATUS fields
  localparam int STATUS_PL_STATE_LSB = 0;
  localparam int STATUS_LINK_STATE_LSB = 2;
  localparam int STATUS_MODE_LO_BIT = 4;
  localparam int STATUS_RETRAIN_BIT = 5;
  localparam int STATUS_REPLAY_BIT = 6;

  // ERR_LOG fields
  localparam int LOG_REF_LSB = 0;
  localparam int LOG_SEQ_LSB = 8;
  localparam int LOG_CLASS_LSB = 16;
  localparam int LOG_RX_RUN_BIT = 21;
  localparam int LOG_VALID_BIT = 31;

  ptm_link_e pl_state;
  assign pl_state = ptm_link_e'(rdi_pl_state_sts);

  // APB phases
  logic access;
  logic write_access;
  logic transfer_done;

  assign pready = rst_n;
  assign access = psel && penable;
  assign write_access = access && pwrite && pready;
  assign transfer_done = access && pready;

  // address decode
  logic                    word_aligned;
  logic                    sel_cnt;
  logic                    sel_dcls;
  logic                    sel_base;
  logic                    in_map;
  logic [ CNT_INDEX_W-1:0] cnt_index;
  logic [DCLS_INDEX_W-1:0] dcls_index;

  assign word_aligned = (paddr[WORD_LSB-1:0] == '0);
  assign cnt_index = paddr[WORD_LSB+:CNT_INDEX_W];
  assign dcls_index = paddr[WORD_LSB+:DCLS_INDEX_W];
  assign sel_cnt = word_aligned
      && (paddr[ADDR_W-1:CNT_SPAN_LSB] == REG_CNT_BASE[ADDR_W-1:CNT_SPAN_LSB])
      && (int'(cnt_index) < CNT_NUM);
  assign sel_dcls = word_aligned
      && (paddr[ADDR_W-1:DCLS_SPAN_LSB] == REG_DCLS_BASE[ADDR_W-1:DCLS_SPAN_LSB]);

  always_comb begin
    case (paddr)
      REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_EN, REG_ERR_STATUS, REG_ERR_LOG, REG_ACK_DELAY,
      REG_NAK_RETRY, REG_REPLAY_TIMEOUT, REG_REFRESH, REG_NAK_RUN:
      sel_base = 1'b1;
      default: sel_base = 1'b0;
    endcase
  end

  assign in_map = sel_base || sel_cnt || sel_dcls;

  // write data with byte strobes
  logic [DATA_W-1:0] byte_mask;

  assign byte_mask = apb_byte_mask(pstrb);

  // configuration registers
  logic                   link_enable;
  logic                   mode_select_lo;
  logic     [ERR_NUM-1:0] irq_enable;
  ptm_cfg_t               cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_enable <= 1'b0;
      mode_select_lo <= 1'b0;
      irq_enable <= '0;
      cfg.ack_delay <= ACK_DELAY_RESET;
      cfg.nak_retry <= NAK_RETRY_RESET;
      cfg.replay_timeout <= REPLAY_TIMEOUT_RESET;
      cfg.refresh <= REFRESH_RESET;
      cfg.nak_run <= NAK_RUN_RESET;
    end else if (write_access) begin
      case (paddr)
        REG_CTRL: begin
          if (pstrb[0]) begin
            link_enable <= pwdata[CTRL_LINK_EN_BIT];
            mode_select_lo <= pwdata[CTRL_MODE_LO_BIT];
          end
        end
        REG_IRQ_EN: irq_enable <= ERR_NUM'(apb_merge(DATA_W'(irq_enable), pwdata, pstrb));
        REG_ACK_DELAY: cfg.ack_delay <= TIMER_W'(apb_merge(DATA_W'(cfg.ack_delay), pwdata, pstrb));
        REG_NAK_RETRY: cfg.nak_retry <= TIMER_W'(apb_merge(DATA_W'(cfg.nak_retry), pwdata, pstrb));
        REG_REPLAY_TIMEOUT:
        cfg.replay_timeout <= TIMER_W'(apb_merge(DATA_W'(cfg.replay_timeout), pwdata, pstrb));
        REG_REFRESH: cfg.refresh <= TIMER_W'(apb_merge(DATA_W'(cfg.refresh), pwdata, pstrb));
        REG_NAK_RUN: cfg.nak_run <= 8'(apb_merge(DATA_W'(cfg.nak_run), pwdata, pstrb));
        default: ;
      endcase
    end
  end

  assign ctrl.cfg = cfg;

  // classification table
  ptm_cls_row_t [CLS_ROWS-1:0] cls_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cls_rows <= '0;
    end else if (write_access && sel_dcls) begin
      cls_rows[dcls_index] <=
          ptm_row_from_word(apb_merge(ptm_word_from_row(cls_rows[dcls_index]), pwdata, pstrb));
    end
  end

  assign ctrl.cls = cls_rows;

  // counter increments
  logic [ADD_W-1:0] cnt_add[CNT_NUM];

  always_comb begin
    cnt_add = '{default: '0};

    cnt_add[CNT_TX_FLIT_NEW] = ADD_W'(ev.retry.flit_new);
    cnt_add[CNT_TX_FLIT_REPLAY] = ADD_W'(ev.retry.flit_replay);
    cnt_add[CNT_TX_FLIT_NOP] = ADD_W'(ev.retry.flit_nop);
    cnt_add[CNT_REPLAY] = ADD_W'(ev.retry.replay_start);
    cnt_add[CNT_REPLAY_TIMEOUT] = ADD_W'(ev.retry.replay_timeout);
    cnt_add[CNT_NAK_RX] = ADD_W'(ev.retry.nak_rx);
    cnt_add[CNT_NAK_NOOP] = ADD_W'(ev.retry.nak_noop);
    cnt_add[CNT_NAK_RETIRED] = ADD_W'(ev.retry.nak_retired);
    cnt_add[CNT_ACK_BAD] = ADD_W'(ev.retry.ack_bad);
    cnt_add[CNT_RETRAIN_TX] = ADD_W'(ev.retry.retrain_req);
    cnt_add[CNT_TX_FLUSH_FLITS] = ADD_W'(ev.retry.flush_flits);

    cnt_add[CNT_RX_FLIT_GOOD] = ADD_W'(ev.rdi_rx.flit_good);
    cnt_add[CNT_RX_FLIT_ACCEPT] = ADD_W'(ev.rdi_rx.flit_accept);
    cnt_add[CNT_RX_CRC_BAD] = ADD_W'(ev.rdi_rx.crc_bad);
    cnt_add[CNT_RX_DUPLICATE] = ADD_W'(ev.rdi_rx.duplicate);
    cnt_add[CNT_RX_GBN_FILL] = ADD_W'(ev.rdi_rx.gbn_fill);
    cnt_add[CNT_RX_SEQ_GAP] = ADD_W'(ev.rdi_rx.seq_gap);
    cnt_add[CNT_RX_OUT_OF_WINDOW] = ADD_W'(ev.rdi_rx.out_of_window);
    cnt_add[CNT_RX_NOP_SEQ_BAD] = ADD_W'(ev.rdi_rx.nop_seq_bad);
    cnt_add[CNT_RX_KIND_RSVD] = ADD_W'(ev.rdi_rx.kind_rsvd);
    cnt_add[CNT_RX_NAK_SCHED] = ADD_W'(ev.rdi_rx.nak_sched);
    cnt_add[CNT_RX_NAK_RETRY] = ADD_W'(ev.rdi_rx.nak_retry);
    cnt_add[CNT_RX_PARTIAL_DROP] = ADD_W'(ev.rdi_rx.partial_drop);
    cnt_add[CNT_RETRAIN_RX] = ADD_W'(ev.rdi_rx.retrain_req);

    cnt_add[CNT_DLLP_TX_IN] = ADD_W'(ev.dllp_tx.dllp_in);
    cnt_add[CNT_DLLP_TX_SENT] = ADD_W'(ev.dllp_tx.dllp_sent);
    cnt_add[CNT_DLLP_TX_REPLACED] = ADD_W'(ev.dllp_tx.replaced);
    cnt_add[CNT_DLLP_TX_DROP_NOREPLACE] = ADD_W'(ev.dllp_tx.drop_noreplace);
    cnt_add[CNT_DLLP_TX_UNCLASSIFIED] = ADD_W'(ev.dllp_tx.drop_unclassified);
    cnt_add[CNT_DLLP_TX_ZERO] = ADD_W'(ev.dllp_tx.drop_zero);
    cnt_add[CNT_DLLP_TX_OFC_BIT31] = ADD_W'(ev.dllp_tx.drop_ofc_bit31);
    cnt_add[CNT_DLLP_TX_OFC_CHANGE] = ADD_W'(ev.dllp_tx.drop_ofc_change);
    cnt_add[CNT_NIO_REQ] = ADD_W'(ev.dllp_tx.nio_req);

    cnt_add[CNT_DLLP_RX_FWD] = ADD_W'(ev.dlp_rx.dllp_fwd);
    cnt_add[CNT_DLLP_RX_REPLACED] = ADD_W'(ev.dlp_rx.replaced);
    cnt_add[CNT_DLLP_RX_DROP_NOREPLACE] = ADD_W'(ev.dlp_rx.drop_noreplace);
    cnt_add[CNT_DLLP_RX_UNCLASSIFIED] = ADD_W'(ev.dlp_rx.drop_unclassified);
    cnt_add[CNT_DLP_FLAG_ZERO] = ADD_W'(ev.dlp_rx.flag_zero);
    cnt_add[CNT_LO_DLP_MARKER] = ADD_W'(ev.dlp_rx.lo_dlp_marker);
    cnt_add[CNT_MARKER_RX] = ADD_W'(ev.dlp_rx.marker_rx);

    cnt_add[CNT_FDI_FLIT_IN] = ADD_W'(ev.fdi_tx.flit_in);
    cnt_add[CNT_FDI_MARKER] = ADD_W'(ev.fdi_tx.marker);
    cnt_add[CNT_FDI_MARKER_FLAG_BAD] = ADD_W'(ev.fdi_tx.marker_flag_bad);
    cnt_add[CNT_FDI_WRONG_MODE] = ADD_W'(ev.fdi_tx.wrong_mode_flag);
    cnt_add[CNT_FDI_FLUSH_FLITS] = ADD_W'(ev.fdi_tx.flush_flits);

    cnt_add[CNT_RDI_FLIT_OUT] = ADD_W'(ev.rdi_tx.flit_out);
  end

  // saturating counters
  logic [CNT_W-1:0] counter[CNT_NUM];

  for (genvar n = 0; n < CNT_NUM; n++) begin : g_counter
    localparam bit ADDS_COUNT = (n == CNT_TX_FLUSH_FLITS) || (n == CNT_FDI_FLUSH_FLITS);

    logic [CNT_W:0] sum;
    logic           clear;

    // Single-event counters add a precomputed +1 under the event, because some events
    // come late in the cycle and must not ripple through the carry chain.
    if (ADDS_COUNT) begin : g_add
      assign sum = {1'b0, counter[n]} + (CNT_W + 1)'(cnt_add[n]);
    end else begin : g_increment
      logic [CNT_W:0] plus_one;

      assign plus_one = {1'b0, counter[n]} + 1'b1;
      assign sum = cnt_add[n][0] ? plus_one : {1'b0, counter[n]};
    end

    assign clear = write_access && sel_cnt && (int'(cnt_index) == n);

    // A clear in the cycle of an event keeps that event's count.
    always_ff @(posedge clk) begin
      if (!rst_n) counter[n] <= '0;
      else if (clear) counter[n] <= CNT_W'(cnt_add[n]);
      else if (sum[CNT_W]) counter[n] <= '1;
      else counter[n] <= sum[CNT_W-1:0];
    end
  end

  // error classes and their log fields
  logic [ERR_NUM-1:0] err_fire;
  logic [  SEQ_W-1:0] err_seq     [ERR_NUM];
  logic [  SEQ_W-1:0] err_ref     [ERR_NUM];
  logic [  SEQ_W-1:0] rx_run_seq;
  logic               rx_run_only;

  assign rx_run_seq  = ev.rdi_rx.log_ref - SEQ_W'(1);
  assign rx_run_only = ev.rdi_rx.retrain_req && !ev.retry.retrain_req;

  always_comb begin
    err_fire = '0;
    err_seq = '{default: '0};
    err_ref = '{default: '0};

    err_fire[ERR_RX_CRC] = ev.rdi_rx.crc_bad;
    err_fire[ERR_RX_SEQ_GAP] = ev.rdi_rx.seq_gap;
    err_fire[ERR_RX_OUT_OF_WINDOW] = ev.rdi_rx.out_of_window;
    err_fire[ERR_RX_NOP_SEQ] = ev.rdi_rx.nop_seq_bad;
    err_fire[ERR_RX_KIND_RSVD] = ev.rdi_rx.kind_rsvd;
    for (int c = ERR_RX_CRC; c <= ERR_RX_KIND_RSVD; c++) begin
      err_seq[c] = ev.rdi_rx.log_seq;
      err_ref[c] = ev.rdi_rx.log_ref;
    end

    err_fire[ERR_ACK_BAD] = ev.retry.ack_bad;
    err_fire[ERR_NAK_RETIRED] = ev.retry.nak_retired;
    err_fire[ERR_REPLAY_TIMEOUT] = ev.retry.replay_timeout;
    for (int c = ERR_ACK_BAD; c <= ERR_REPLAY_TIMEOUT; c++) begin
      err_seq[c] = ev.retry.log_seq;
      err_ref[c] = ev.retry.log_ref;
    end

    // Both units can ask for a retrain in one cycle, and the retry unit is logged then. The
    // receive run logs expected - 1 and expected, both from the expected sequence it reports.
    err_fire[ERR_RETRAIN] = ev.retry.retrain_req || ev.rdi_rx.retrain_req;
    err_seq[ERR_RETRAIN] = ev.retry.retrain_req ? ev.retry.log_seq : rx_run_seq;
    err_ref[ERR_RETRAIN] = ev.retry.retrain_req ? ev.retry.log_ref : ev.rdi_rx.log_ref;

    err_fire[ERR_DLLP_TX_UNCLASSIFIED] = ev.dllp_tx.drop_unclassified;
    err_fire[ERR_DLLP_TX_DROP] = ev.dllp_tx.drop_noreplace;
    err_fire[ERR_DLLP_TX_ZERO] = ev.dllp_tx.drop_zero;
    err_fire[ERR_DLLP_TX_OFC_BIT31] = ev.dllp_tx.drop_ofc_bit31;
    err_fire[ERR_DLLP_TX_OFC_CHANGE] = ev.dllp_tx.drop_ofc_change;

    err_fire[ERR_DLLP_RX_UNCLASSIFIED] = ev.dlp_rx.drop_unclassified;
    err_fire[ERR_DLLP_RX_DROP] = ev.dlp_rx.drop_noreplace;
    err_fire[ERR_DLP_FLAG_ZERO] = ev.dlp_rx.flag_zero;
    err_fire[ERR_LO_DLP_MARKER] = ev.dlp_rx.lo_dlp_marker;

    err_fire[ERR_FDI_MARKER_FLAG] = ev.fdi_tx.marker_flag_bad;
    err_fire[ERR_FDI_WRONG_MODE] = ev.fdi_tx.wrong_mode_flag;
  end

  // lowest class number of this cycle
  logic [ERR_CLASS_W-1:0] first_class;
  logic [      SEQ_W-1:0] first_seq;
  logic [      SEQ_W-1:0] first_ref;
  logic                   first_rx_run;

  always_comb begin
    first_class = '0;
    first_seq   = '0;
    first_ref   = '0;
    for (int c = ERR_NUM - 1; c >= 0; c--) begin
      if (err_fire[c]) begin
        first_class = ERR_CLASS_W'(c);
        first_seq   = err_seq[c];
        first_ref   = err_ref[c];
      end
    end
  end

  // the retrain source only counts when no lower class fires with it
  assign first_rx_run = rx_run_only && (err_fire[ERR_RETRAIN-1:0] == '0);

  // sticky status, first-error log and interrupt
  logic [    ERR_NUM-1:0] err_status;
  logic [    ERR_NUM-1:0] err_clear;
  logic                   log_write;
  logic                   log_valid;
  logic [ERR_CLASS_W-1:0] log_class;
  logic [      SEQ_W-1:0] log_seq;
  logic [      SEQ_W-1:0] log_ref;
  logic                   log_rx_run;

  assign err_clear = (write_access && paddr == REG_ERR_STATUS) ? ERR_NUM'(pwdata & byte_mask) : '0;
  assign log_write = write_access && (paddr == REG_ERR_LOG);

  // A new error wins over a clear in the same cycle, so that no error goes unseen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
    end else begin
      err_status <= (err_status & ~err_clear) | err_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid  <= 1'b0;
      log_class  <= '0;
      log_seq    <= '0;
      log_ref    <= '0;
      log_rx_run <= 1'b0;
    end else if ((|err_fire) && (!log_valid || log_write)) begin
      log_valid  <= 1'b1;
      log_class  <= first_class;
      log_seq    <= first_seq;
      log_ref    <= first_ref;
      log_rx_run <= first_rx_run;
    end else if (log_write) begin
      log_valid  <= 1'b0;
      log_class  <= '0;
      log_seq    <= '0;
      log_ref    <= '0;
      log_rx_run <= 1'b0;
    end
  end

  assign irq = |(err_status & irq_enable);

  // link-state sequencing
  logic      reset_hold;
  logic      reset_hold_next;
  logic      retrain_event;
  logic      retrain_wanted;
  logic      retrain_wanted_next;
  ptm_link_e link_state;
  ptm_link_e link_state_next;
  ptm_link_e link_request;
  logic      mode_lo;

  assign retrain_event = ev.retry.retrain_req || ev.rdi_rx.retrain_req;

  assign reset_hold_next = !link_enable || (pl_state == LINK_ERROR)
      || (reset_hold && (pl_state != LINK_RESET));
  assign link_state_next = reset_hold_next ? LINK_RESET : pl_state;
  assign retrain_wanted_next = !reset_hold_next && (pl_state == LINK_ACTIVE)
      && (retrain_wanted || retrain_event);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_hold <= 1'b1;
      retrain_wanted <= 1'b0;
      link_state <= LINK_RESET;
      link_request <= LINK_RESET;
      mode_lo <= 1'b0;
    end else begin
      reset_hold <= reset_hold_next;
      retrain_wanted <= retrain_wanted_next;
      link_state <= link_state_next;
      if (reset_hold_next) link_request <= LINK_RESET;
      else if (retrain_wanted_next) link_request <= LINK_RETRAIN;
      else link_request <= LINK_ACTIVE;
      if ((link_state == LINK_RESET) && (link_state_next == LINK_ACTIVE)) begin
        mode_lo <= mode_select_lo;
      end
    end
  end

  // fdi_pl_state_sts shows LinkError as long as the physical layer reports it
  always_ff @(posedge clk) begin
    if (!rst_n) fdi_pl_state_sts <= LINK_RESET;
    else if (pl_state == LINK_ERROR) fdi_pl_state_sts <= LINK_ERROR;
    else fdi_pl_state_sts <= link_state_next;
  end

  assign rdi_lp_state_req = link_request;
  assign ctrl.state = link_state;
  assign ctrl.state_next = link_state_next;
  assign ctrl.mode_lo = mode_lo;

  // read mux
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] log_word;
  logic [DATA_W-1:0] base_read;
  logic [DATA_W-1:0] reset_read;
  logic [DATA_W-1:0] cnt_read;
  logic [DATA_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_PL_STATE_LSB+:2] = rdi_pl_state_sts;
    status_word[STATUS_LINK_STATE_LSB+:2] = link_state;
    status_word[STATUS_MODE_LO_BIT] = mode_lo;
    status_word[STATUS_RETRAIN_BIT] = (link_request == LINK_RETRAIN);
    status_word[STATUS_REPLAY_BIT] = ev.retry.replay_active;
  end

  always_comb begin
    log_word = '0;
    log_word[LOG_VALID_BIT] = log_valid;
    log_word[LOG_RX_RUN_BIT] = log_rx_run;
    log_word[LOG_CLASS_LSB+:ERR_CLASS_W] = log_class;
    log_word[LOG_SEQ_LSB+:SEQ_W] = log_seq;
    log_word[LOG_REF_LSB+:SEQ_W] = log_ref;
  end

  always_comb begin
    case (paddr)
      REG_ID: base_read = PTM_ID_VALUE;
      REG_CTRL: begin
        base_read = '0;
        base_read[CTRL_LINK_EN_BIT] = link_enable;
        base_read[CTRL_MODE_LO_BIT] = mode_select_lo;
      end
      REG_STATUS: base_read = status_word;
      REG_IRQ_EN: base_read = DATA_W'(irq_enable);
      REG_ERR_STATUS: base_read = DATA_W'(err_status);
      REG_ERR_LOG: base_read = log_word;
      REG_ACK_DELAY: base_read = DATA_W'(cfg.ack_delay);
      REG_NAK_RETRY: base_read = DATA_W'(cfg.nak_retry);
      REG_REPLAY_TIMEOUT: base_read = DATA_W'(cfg.replay_timeout);
      REG_REFRESH: base_read = DATA_W'(cfg.refresh);
      REG_NAK_RUN: base_read = DATA_W'(cfg.nak_run);
      default: base_read = '0;
    endcase
  end

  // reset values, for a transfer whose setup phase falls in reset
  always_comb begin
    case (paddr)
      REG_ID: reset_read = PTM_ID_VALUE;
      REG_STATUS: reset_read = DATA_W'(rdi_pl_state_sts);
      REG_ACK_DELAY: reset_read = DATA_W'(ACK_DELAY_RESET);
      REG_NAK_RETRY: reset_read = DATA_W'(NAK_RETRY_RESET);
      REG_REPLAY_TIMEOUT: reset_read = DATA_W'(REPLAY_TIMEOUT_RESET);
      REG_REFRESH: reset_read = DATA_W'(REFRESH_RESET);
      REG_NAK_RUN: reset_read = DATA_W'(NAK_RUN_RESET);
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
    if (!rst_n) read_word = reset_read;
    else if (sel_cnt) read_word = cnt_read;
    else if (sel_dcls) read_word = ptm_word_from_row(cls_rows[dcls_index]);
    else read_word = base_read;
  end

  // APB response registers
  // We load read data and the error flag in the setup phase and in a held access phase
  // (reset only), so a read returns the register as it was in the cycle before the
  // access phase completes.
  logic [DATA_W-1:0] read_data;
  logic              slave_error;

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
