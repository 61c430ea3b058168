// Proof harness for the window gate of inbound writes, with the W path cut off
module ptm_axb_ib_write_formal
  import ptm_axb_pkg::*;
(
    input logic clk,

    // free inputs, constrained below
    input logic       link_choice,
    input logic       commit_choice,
    input logic       window_choice,
    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic [1:0] m_axi_bresp
);

  localparam int OWED_W = 8;

  // reset in the first cycle, then free
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // environment
  logic link_up;
  logic link_drop;
  logic link_rise;

  always_ff @(posedge clk) begin
    if (init) begin
      link_up   <= 1'b0;
      link_drop <= 1'b0;
      link_rise <= 1'b0;
    end else begin
      link_up   <= link_choice;
      link_drop <= link_up && !link_choice;
      link_rise <= !link_up && link_choice;
    end
  end

  ptm_axb_cfg_if cfg ();
  ptm_axb_event_if events ();
  ptm_axb_status_if status ();
  ptm_axb_order_if order ();
  ptm_axb_rxw_if rxw ();

  always_comb begin
    cfg.enable = 1'b1;
    cfg.link_up = link_up;
    cfg.link_drop = link_drop;
    cfg.link_rise = link_rise;
    cfg.requester_id = '0;
    cfg.mps = '0;
    cfg.mrrs = '0;
    cfg.rcb = 1'b0;
    cfg.cpl_timeout = '0;
    cfg.cpl_timeout_write = 1'b0;
    cfg.ob_window = '{default: '0};
    cfg.ib_window = '{default: '0};
  end

  // Writes of one DW, committed in any cycle, to windows 0 and 1, which is enough for the window
  // compare. Each carries its window in the bits above the page, so the window of every AW can
  // be read from awaddr.
  always_comb begin
    rxw.beat_valid = 1'b0;
    rxw.beat_data = '0;
    rxw.beat_dws = '0;
    rxw.commit = commit_choice;
    rxw.abort = 1'b0;
    rxw.write = '0;
    rxw.write.axi_addr[PAGE_LSB] = window_choice;
    rxw.write.length = LEN_W'(1);
    rxw.write.first_be = 4'hF;
    rxw.write.window = WIN_W'(window_choice);
  end

  logic                  m_axi_awvalid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic                  m_axi_bready;

  // unit
  ptm_axb_ib_write #(
      .AXI_ID_W(1)
  ) u_ib_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (1'b0),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .cfg          (cfg.unit),
      .ev           (events.unit),
      .status       (status.ib_write),
      .order        (order.ib_write),
      .rxw          (rxw.ib_write)
  );

  // window order on AW
  logic              aw_held;
  logic              aw_new;
  logic              any_shown;
  logic              aw_window;
  logic              previous_window;
  logic [OWED_W-1:0] owed;

  assign aw_new = m_axi_awvalid && !aw_held;
  assign aw_window = m_axi_awaddr[PAGE_LSB];

  // An AXI slave returns a B only for an AW it has been shown and not yet answered. It would
  // wait for the handshake too, and leaving that out only lets more happen.
  always_comb assume (!m_axi_bvalid || (owed != '0));

  always_ff @(posedge clk) begin
    if (init) begin
      aw_held   <= 1'b0;
      any_shown <= 1'b0;
      owed      <= '0;
    end else begin
      aw_held <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        any_shown <= 1'b1;
        previous_window <= aw_window;
      end
      owed <= owed + OWED_W'(aw_new) - OWED_W'(m_axi_bvalid && m_axi_bready);
    end
  end

  // a write to another window than the AW before it only once every earlier write has its B
  window_order :
  assert property (@(posedge clk) !rst_n || !aw_new || !any_shown
                   || (aw_window == previous_window) || (owed == '0));

  // Invariants that make the property inductive. An AW shown for the first cycle was issued at
  // the edge before, so it is counted in outstanding and not yet in owed, and the AW address
  // and last_window are loaded from the same record.
  outstanding_count :
  assert property (@(posedge clk) !rst_n
                   || (OWED_W'(u_ib_write.outstanding) == owed + OWED_W'(aw_new)));

  outstanding_cap :
  assert property (@(posedge clk) !rst_n || ((u_ib_write.outstanding <= 7'd64)
                                          && (owed <= OWED_W'(64))));

  window_kept :
  assert property (@(posedge clk) !rst_n || !any_shown || aw_new
                   || (u_ib_write.last_window == WIN_W'(previous_window)));

  window_loaded :
  assert property (@(posedge clk) !rst_n || !(any_shown || aw_new)
                   || (u_ib_write.last_window == WIN_W'(aw_window)));

  // Every queued record has its window in its address too. A record is its session, its start
  // pointer (11 bits) and the write fields, with the window at the bottom of those.
  localparam int RECORD_PTR_W = $clog2(IB_POSTED_ENTRIES);
  localparam int RECORD_WINDOW = 12;
  localparam int RECORD_ADDR = RECORD_WINDOW + WIN_W + 4 + 4 + LEN_W;

  logic [IB_POSTED_ENTRIES-1:0] record_consistent;

  for (genvar i = 0; i < IB_POSTED_ENTRIES; i++) begin : g_record
    logic [RECORD_PTR_W-1:0] offset;

    assign offset = RECORD_PTR_W'(i) - u_ib_write.u_records.read_ptr;
    assign record_consistent[i] = ((RECORD_PTR_W + 1)'(offset) >= u_ib_write.u_records.level)
        || (u_ib_write.u_records.entry[i][RECORD_WINDOW+:WIN_W]
            == WIN_W'(u_ib_write.u_records.entry[i][RECORD_ADDR+PAGE_LSB]));
  end

  records_marked :
  assert property (@(posedge clk) !rst_n || ((record_consistent == '1)
                   && (u_ib_write.u_records.level <= (RECORD_PTR_W + 1)'(IB_POSTED_ENTRIES))
                   && (u_ib_write.u_records.write_ptr == u_ib_write.u_records.read_ptr
                       + RECORD_PTR_W'(u_ib_write.u_records.level))));

  held_valid :
  assert property (@(posedge clk) !rst_n || !aw_held || m_axi_awvalid);

  // reachability of the interesting cases
  logic [1:0] b_before;

  always_ff @(posedge clk) begin
    if (init) b_before <= '0;
    else b_before <= {b_before[0], m_axi_bvalid && m_axi_bready};
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // a window change that had to wait for a B
      cover (aw_new && any_shown && aw_window != previous_window && b_before[1]);
      // two writes to one window outstanding
      cover (aw_new && any_shown && aw_window == previous_window && owed == OWED_W'(2));
      // a write discarded at a link drop
      cover (events.count[CNT_RX_DISCARD]);
    end
  end

endmodule
