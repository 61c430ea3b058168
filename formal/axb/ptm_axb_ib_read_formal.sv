// Proof harness for the read ordering gate of inbound reads, with buffer space and jobs cut off
module ptm_axb_ib_read_formal
  import ptm_axb_pkg::*;
(
    input logic clk,

    // free inputs, constrained below
    input logic       link_choice,
    input logic       push_choice,
    input logic [1:0] kind_choice,
    input logic       mark_choice,
    input logic       arrive_choice,
    input logic       done_choice,
    input logic       m_axi_arready
);

  // Writes that arrived and are not yet done sit in the posted buffer (32 records) or wait for
  // their B (at most 64 issued), so at most this many can be pending.
  localparam logic [SEQ_W-1:0] PENDING_MAX = SEQ_W'(IB_POSTED_ENTRIES + 64);
  localparam int TRACK_BIT = PAGE_LSB;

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
  ptm_axb_np_if np ();
  ptm_axb_tlp_if tlp ();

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

  // Posted writes arrive and get done in order, each done one after its arrival, one of each
  // at most a cycle.
  logic [SEQ_W-1:0] arrived;
  logic [SEQ_W-1:0] posted_done;
  logic [SEQ_W-1:0] pending;
  logic             arrive;
  logic             done;

  assign pending = arrived - posted_done;
  assign arrive = arrive_choice && (pending < PENDING_MAX);
  assign done = done_choice && (pending != '0);

  always_ff @(posedge clk) begin
    if (init) begin
      arrived     <= '0;
      posted_done <= '0;
    end else begin
      arrived     <= arrived + SEQ_W'(arrive);
      posted_done <= posted_done + SEQ_W'(done);
    end
  end

  always_comb begin
    order.p_queued = '0;
    order.p_sent = '0;
    order.posted_done = posted_done;
    tlp.ready = 1'b0;
    tlp.withdrawn = '0;
  end

  // Requests carry the writes arrived before them. One read, chosen freely, is marked in its
  // address and followed.
  logic         tracked_used;
  logic         mark;
  ptm_np_kind_e kind;

  assign kind = ptm_np_kind_e'(kind_choice);
  assign mark = push_choice && mark_choice && !tracked_used && (kind == NP_READ);

  always_comb begin
    np.push = push_choice;
    np.entry = '0;
    np.entry.kind = kind;
    np.entry.axi_addr[TRACK_BIT] = mark;
    np.entry.length = LEN_W'(1);
    np.entry.first_be = 4'hF;
    np.entry.posted_seq = arrived;
  end

  // unit
  logic                  m_axi_arvalid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;

  ptm_axb_ib_read #(
      .AXI_ID_W(1)
  ) u_ib_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_arid   (),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (1'b0),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (),
      .cfg          (cfg.unit),
      .ev           (events.unit),
      .status       (status.ib_read),
      .order        (order.reader),
      .np           (np.ib_read),
      .tlp          (tlp.src)
  );

  // read ordering gate on AR

  // writes ahead of the tracked read that are not yet done
  logic [SEQ_W-1:0] writes_left;
  logic             waited;
  logic             ar_held;
  logic             ar_new;
  logic             tracked_ar;

  assign ar_new = m_axi_arvalid && !ar_held;
  assign tracked_ar = ar_new && m_axi_araddr[TRACK_BIT];

  always_ff @(posedge clk) begin
    if (init) begin
      tracked_used <= 1'b0;
      writes_left  <= '0;
      waited       <= 1'b0;
      ar_held      <= 1'b0;
    end else begin
      ar_held <= m_axi_arvalid && !m_axi_arready;
      if (mark) begin
        tracked_used <= 1'b1;
        writes_left  <= pending - SEQ_W'(done);
        waited       <= (pending != '0);
      end else if (done && (writes_left != '0)) begin
        writes_left <= writes_left - 1'b1;
      end
    end
  end

  // the AR of a read only once every posted write that arrived before it is done
  read_gate :
  assert property (@(posedge clk) !rst_n || !tracked_ar || (tracked_used && (writes_left == '0)));

  // Invariants that make the property inductive, over the entries of the NP queue. An entry is
  // its request (kind, address, ..., posted_seq) over 66 bits of what its completions need, and
  // the address sits 55 bits up in the request.
  localparam int QUEUE_PTR_W = $clog2(NP_QUEUE_DEPTH);
  localparam int SLOT_MARK = 66 + 55 + TRACK_BIT;

  logic [NP_QUEUE_DEPTH-1:0] slot_ok;
  logic                      queue_ok;

  assign queue_ok = (u_ib_read.u_np_queue.level <= (QUEUE_PTR_W + 1)'(NP_QUEUE_DEPTH))
      && (u_ib_read.u_np_queue.write_ptr == u_ib_read.u_np_queue.read_ptr
          + QUEUE_PTR_W'(u_ib_read.u_np_queue.level));

  for (genvar i = 0; i < NP_QUEUE_DEPTH; i++) begin : g_slot
    logic [QUEUE_PTR_W-1:0] offset;
    logic                   live;
    logic                   marked;

    assign offset = QUEUE_PTR_W'(i) - u_ib_read.u_np_queue.read_ptr;
    assign live = (QUEUE_PTR_W + 1)'(offset) < u_ib_read.u_np_queue.level;
    assign marked = u_ib_read.u_np_queue.entry[i][SLOT_MARK];
    assign slot_ok[i] = !live || !marked || (tracked_used && ((writes_left == '0)
        ? (u_ib_read.u_np_queue.reached_q[i] || (u_ib_read.u_np_queue.entry_seq[i] == posted_done))
        : (!u_ib_read.u_np_queue.reached_q[i]
           && (writes_left == u_ib_read.u_np_queue.entry_seq[i] - posted_done))));
  end

  always_comb begin
    if (rst_n) begin
      assert (queue_ok && (slot_ok == '1));
      assert ((pending <= PENDING_MAX) && (writes_left <= pending));
      assert (!m_axi_arvalid || !m_axi_araddr[TRACK_BIT] || (tracked_used && (writes_left == '0)));
      assert (!ar_held || m_axi_arvalid);
    end
  end

  // reachability of the interesting cases
  logic discarded;

  always_ff @(posedge clk) begin
    if (init) discarded <= 1'b0;
    else if (events.count[CNT_RX_DISCARD]) discarded <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // the tracked read held by the gate, then issued
      cover (tracked_ar && waited);
      // a request discarded while the link is down
      cover (events.count[CNT_RX_DISCARD]);
      // the tracked read issued after a discard at a link drop
      cover (tracked_ar && discarded);
    end
  end

endmodule
