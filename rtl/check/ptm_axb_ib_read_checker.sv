// Assertions on inbound reads: AR and R handshakes, queue bounds, the read ordering gate, line
// ownership in the completion data buffer, and the Cpl class handshake and P order, bound into
// ptm_axb_ib_read
module ptm_axb_ib_read_checker
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic             link_up,
    input logic [SEQ_W-1:0] posted_done,
    input logic [SEQ_W-1:0] p_queued,
    input logic [SEQ_W-1:0] p_sent,

    // NP interface and queue
    input logic                          np_push,
    input ptm_np_kind_e                  np_kind,
    input logic         [AXI_ADDR_W-1:2] np_addr,
    input logic         [     SEQ_W-1:0] np_seq,
    input logic                          np_full,
    input logic                          np_empty,
    input logic         [     SEQ_W-1:0] np_head_seq,
    input logic                          gate_open,
    input logic                          np_pop,
    input logic                          issue_read,
    input logic                          issue_other,
    input logic         [           7:0] issue_lines,

    // AXI read
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  arready,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast,
    input logic                  reader_empty,
    input logic                  reader_full,
    input logic                  read_ends,

    // buffer lines and queues
    input logic [IB_CPL_LINE_W-1:0] alloc_line,
    input logic [  IB_CPL_LINE_W:0] reserved,
    input logic [  IB_CPL_LINE_W:0] freed,
    input logic [              4:0] job_count,
    input logic                     cpl_push,
    input logic                     cpl_full,

    // Cpl class
    input logic              tlp_valid,
    input logic              tlp_ready,
    input logic              tlp_sop,
    input logic              tlp_eop,
    input logic [ HDR_W-1:0] tlp_hdr,
    input logic [DATA_W-1:0] tlp_data,
    input logic              tlp_ro,
    input logic              tlp_p_clear,
    input logic              sop_gone,
    input logic [       1:0] lost_pending,
    input logic [       1:0] lost_now
);

  localparam int LINES = IB_CPL_LINES;
  localparam int LINE_W = IB_CPL_LINE_W;
  localparam int GHOST = 2 * NP_QUEUE_DEPTH;
  localparam int GHOST_W = $clog2(GHOST);
  localparam int COUNT_W = 32;

  typedef struct packed {
    ptm_np_kind_e          kind;
    logic [AXI_ADDR_W-1:2] axi_addr;
    logic [SEQ_W-1:0]      posted_seq;
    logic [COUNT_W-1:0]    posted_before;
  } ghost_t;

  // Ordering counts that never wrap in a test, each following its modular count by the step it
  // took since the cycle before. p_queued steps back at a link drop, by the P TLPs discarded.
  logic [  SEQ_W-1:0] done_before;
  logic [  SEQ_W-1:0] p_queued_before;
  logic [  SEQ_W-1:0] p_sent_before;
  logic [COUNT_W-1:0] ghost_done_before;
  logic [COUNT_W-1:0] ghost_queued_before;
  logic [COUNT_W-1:0] ghost_sent_before;
  logic [COUNT_W-1:0] ghost_done;
  logic [COUNT_W-1:0] ghost_queued;
  logic [COUNT_W-1:0] ghost_sent;

  assign ghost_done = ghost_done_before + COUNT_W'(SEQ_W'(posted_done - done_before));
  assign ghost_queued = ghost_queued_before + COUNT_W'($signed(SEQ_W'(p_queued - p_queued_before)));
  assign ghost_sent = ghost_sent_before + COUNT_W'(SEQ_W'(p_sent - p_sent_before));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_before <= '0;
      p_queued_before <= '0;
      p_sent_before <= '0;
      ghost_done_before <= '0;
      ghost_queued_before <= '0;
      ghost_sent_before <= '0;
    end else begin
      done_before <= posted_done;
      p_queued_before <= p_queued;
      p_sent_before <= p_sent;
      ghost_done_before <= ghost_done;
      ghost_queued_before <= ghost_queued;
      ghost_sent_before <= ghost_sent;
    end
  end

  // Entries in push order, kept apart from the queue, so the order and the gate of each entry
  // that leaves are checked against what arrived.
  ghost_t               ghost      [GHOST];
  logic   [GHOST_W-1:0] ghost_head;
  logic   [GHOST_W-1:0] ghost_tail;
  ghost_t               oldest;
  logic                 ghost_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_head <= '0;
      ghost_tail <= '0;
    end else begin
      if (np_push) ghost_tail <= ghost_tail + 1'b1;
      if (np_pop) ghost_head <= ghost_head + 1'b1;
    end
  end

  // A read's posted_seq is at most a posted buffer ahead of posted_done when it arrives.
  logic [COUNT_W-1:0] push_before;

  assign push_before = ghost_done + COUNT_W'($signed(SEQ_W'(np_seq - posted_done)));

  always_ff @(posedge clk) begin
    if (np_push) ghost[ghost_tail] <= '{np_kind, np_addr, np_seq, push_before};
  end

  assign oldest = ghost[ghost_head];

  logic [AXI_ADDR_W-1:2] oldest_addr_q;

  always_ff @(posedge clk) begin
    if (issue_read) oldest_addr_q <= oldest.axi_addr;
  end

  assign ghost_open = $signed(ghost_done - oldest.posted_before) >= 0;

  // Lines of the completion data buffer, set when a read reserves them and cleared as they are
  // freed in the same order around the buffer.
  logic [ LINES-1:0] owned;
  logic [ LINES-1:0] reserve_mask;
  logic [ LINES-1:0] free_mask;
  logic [LINE_W-1:0] free_line;
  logic              reserve_clash;
  logic              free_clash;

  always_comb begin
    reserve_mask = '0;
    free_mask = '0;
    for (int i = 0; i < LINES; i++) begin
      if (issue_read && (i < int'(issue_lines))) reserve_mask[(int'(alloc_line)+i)%LINES] = 1'b1;
      if (i < int'(freed)) free_mask[(int'(free_line)+i)%LINES] = 1'b1;
    end
    reserve_clash = (reserve_mask & owned) != '0;
    free_clash = (free_mask & ~owned) != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned     <= '0;
      free_line <= '0;
    end else begin
      owned     <= (owned & ~free_mask) | reserve_mask;
      free_line <= free_line + LINE_W'(freed);
    end
  end

  logic [LINE_W:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int i = 0; i < LINES; i++) owned_count = owned_count + (LINE_W + 1)'(owned[i]);
  end

  // Completions in Cpl order, each with the P TLPs queued before it. One sop leaves per completion,
  // sent or dropped.
  localparam int CPL_GHOST = 32;
  localparam int CPL_GHOST_W = $clog2(CPL_GHOST);

  logic [    COUNT_W-1:0] cpl_p_before[CPL_GHOST];
  logic [CPL_GHOST_W-1:0] cpl_head;
  logic [CPL_GHOST_W-1:0] cpl_tail;
  logic                   cpl_reached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_head <= '0;
      cpl_tail <= '0;
    end else begin
      if (cpl_push) cpl_tail <= cpl_tail + 1'b1;
      if (sop_gone) cpl_head <= cpl_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_push) cpl_p_before[cpl_tail] <= ghost_queued;
  end

  assign cpl_reached = $signed(ghost_sent - cpl_p_before[cpl_head]) >= 0;

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // read ordering gate
  a_gate_read :
  assert property (issue_read |-> (oldest.kind == NP_READ) && ghost_open)
  else
    $error(
        "AR for an entry of kind %0d with %0d posted writes done before its %0d",
        $sampled(
            oldest.kind
        ),
        $sampled(
            ghost_done
        ),
        $sampled(
            oldest.posted_before
        )
    );

  a_gate_flush :
  assert property (issue_other && (oldest.kind == NP_FLUSH) |-> ghost_open)
  else $error("flush completed before the writes ahead of it were done");

  // The gate bit opens as soon as the writes ahead are done, however long the entry waited.
  a_gate_bit :
  assert property (!np_empty |-> (gate_open == ghost_open) && (np_head_seq == oldest.posted_seq))
  else $error("NP head gate %0d against the posted writes done", $sampled(gate_open));

  a_push_seq :
  assert property (np_push |-> $signed(SEQ_W'(np_seq - posted_done)) >= 0)
  else $error("NP entry queued with a posted count behind posted_done");

  a_other_kind :
  assert property (issue_other |-> oldest.kind != NP_READ)
  else $error("read left the NP queue without an AR");

  a_issue_live :
  assert property (issue_read || issue_other |-> link_up)
  else $error("NP entry issued while the link is down");

  a_ar_address :
  assert property (issue_read |=> (araddr == {oldest_addr_q, 2'b00}) && arvalid)
  else $error("AR address %h is not the oldest entry's", $sampled(araddr));

  // queue bounds
  a_np_push_room :
  assert property (np_push |-> !np_full)
  else $error("NP entry pushed into a full queue");

  a_reader_room :
  assert property (issue_read |-> !reader_full)
  else $error("read pushed into a full reader FIFO");

  a_cpl_push_room :
  assert property (cpl_push |-> !cpl_full)
  else $error("completion pushed into a full Cpl queue");

  a_jobs_bound :
  assert property (job_count <= 5'(NP_QUEUE_DEPTH))
  else $error("%0d jobs held", $sampled(job_count));

  // AR handshake
  a_ar_held :
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen))
  else $error("AR withdrawn or changed before arready");

  a_ar_fields :
  assert property (arvalid |-> (arid == '0) && (arsize == AXI_SIZE_LINE)
      && (arburst == AXI_BURST_INCR))
  else $error("AR with an unexpected id, size or burst");

  a_ar_page :
  assert property (arvalid |-> (int'(araddr[PAGE_LSB-1:5]) + int'(arlen)) < (PAGE_BYTES / 32))
  else $error("AR crosses a 4 KB boundary");

  // R
  a_rready :
  assert property ($past(rst_n) |-> rready)
  else $error("rready low out of reset");

  a_r_expected :
  assert property (rvalid |-> !reader_empty)
  else $error("R beat with no read outstanding");

  a_rlast :
  assert property (rvalid && rready |-> rlast == read_ends)
  else $error("rlast does not mark the last beat of the burst");

  // buffer lines
  a_reserve_free_lines :
  assert property (!reserve_clash)
  else $error("line reserved while still owned");

  a_free_owned_lines :
  assert property (!free_clash)
  else $error("line freed that was not reserved");

  a_reserved_count :
  assert property (reserved == owned_count)
  else $error("%0d lines reserved, %0d owned", $sampled(reserved), $sampled(owned_count));

  // Cpl class
  a_tlp_held :
  assert property (tlp_valid && !tlp_ready |=> (tlp_valid && $stable(
      tlp_sop
  ) && $stable(
      tlp_eop
  ) && $stable(
      tlp_data
  ) && (!tlp_sop || $stable(
      tlp_hdr
  ))) || ($past(
      tlp_sop
  ) && !link_up))
  else $error("Cpl beat withdrawn or changed before ready");

  // PCIe ordering: a completion without RO starts only after every P TLP queued before it has
  // started, and is offered as clear as soon as they have
  a_cpl_after_p :
  assert property (tlp_valid && tlp_ready && tlp_sop && !tlp_ro |-> cpl_reached)
  else $error("completion without RO started before a P TLP queued ahead of it");

  a_cpl_clear :
  assert property (tlp_valid && tlp_sop |-> tlp_p_clear == cpl_reached)
  else
    $error("completion offered with p_clear %0d against the P TLPs started", $sampled(tlp_p_clear));

  a_cpl_ghost_room :
  assert property (cpl_push |-> (cpl_tail + 1'b1) != cpl_head)
  else $error("more completions in flight than the checker follows");

  a_lost_bound :
  assert property (3'(lost_pending) + 3'(lost_now) <= 3'd3)
  else $error("reads losing a completion overflow their count");

  a_no_sop_down :
  assert property (tlp_valid && tlp_sop |-> link_up)
  else $error("Cpl offered while the link is down");

  c_gate_wait :
  cover property (!ghost_open && !np_pop && (oldest.kind == NP_READ) && (ghost_head != ghost_tail));

  c_buffer_full :
  cover property (reserved == (LINE_W + 1)'(LINES));
`endif

  // proof forms
  f_gate :
  assert property (@(posedge clk) !rst_n || !issue_read || ghost_open);

  f_lines :
  assert property (@(posedge clk) !rst_n || (!reserve_clash && !free_clash));

endmodule

bind ptm_axb_ib_read ptm_axb_ib_read_checker #(
    .AXI_ID_W(AXI_ID_W)
) u_ib_read_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_up     (cfg.link_up),
    .posted_done (order.posted_done),
    .p_queued    (order.p_queued),
    .p_sent      (order.p_sent),
    .np_push     (np.push),
    .np_kind     (np.entry.kind),
    .np_addr     (np.entry.axi_addr[AXI_ADDR_W-1:2]),
    .np_seq      (np.entry.posted_seq),
    .np_full     (np_full),
    .np_empty    (np_empty),
    .np_head_seq (np_head_seq),
    .gate_open   (gate_open),
    .np_pop      (np_pop),
    .issue_read  (issue_read),
    .issue_other (issue_other),
    .issue_lines (np_head.lines),
    .arid        (m_axi_arid),
    .araddr      (m_axi_araddr),
    .arlen       (m_axi_arlen),
    .arsize      (m_axi_arsize),
    .arburst     (m_axi_arburst),
    .arvalid     (m_axi_arvalid),
    .arready     (m_axi_arready),
    .rvalid      (m_axi_rvalid),
    .rready      (m_axi_rready),
    .rlast       (m_axi_rlast),
    .reader_empty(reader_empty),
    .reader_full (reader_full),
    .read_ends   (r_done),
    .alloc_line  (alloc_line),
    .reserved    (reserved),
    .freed       (freed),
    .job_count   (job_count),
    .cpl_push    (cpl_push),
    .cpl_full    (cpl_full),
    .tlp_valid   (tlp.valid),
    .tlp_ready   (tlp.ready),
    .tlp_sop     (tlp.sop),
    .tlp_eop     (tlp.eop),
    .tlp_hdr     (tlp.hdr),
    .tlp_data    (tlp.data),
    .tlp_ro      (tlp.ro),
    .tlp_p_clear (tlp.p_clear),
    .sop_gone    (consume && show.sop),
    .lost_pending(lost_pending),
    .lost_now    (lost_now)
);
