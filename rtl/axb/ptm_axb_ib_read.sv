// Inbound reads. Requests wait in the NP queue in arrival order, and a read leaves it once the
// posted writes that arrived before it are done and its lines of the completion data buffer
// are reserved, becoming one AXI burst whose beats fill those lines in order. A former cuts each
// request into completions at RCB and MPS and queues one as soon as all its data is in, and the
// source reads the lines back, realigned to DW-packed payload, for the Cpl class of tx_arb.
module ptm_axb_ib_read
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [    DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    ptm_axb_cfg_if.unit       cfg,
    ptm_axb_event_if.unit     ev,
    ptm_axb_status_if.ib_read status,
    ptm_axb_order_if.reader   order,
    ptm_axb_np_if.ib_read     np,
    ptm_axb_tlp_if.src        tlp
);

  localparam int LINE_W = IB_CPL_LINE_W;
  localparam int SPACE_W = LINE_W + 1;
  localparam int JOBS = NP_QUEUE_DEPTH;
  localparam int JOB_W = $clog2(JOBS);
  localparam int JOB_COUNT_W = JOB_W + 1;
  localparam int OFFSET_W = PAGE_LSB + 1;
  localparam int DW_COUNT_W = LEN_W + 1;
  localparam int CPL_LINES_W = 5;
  localparam int OUT_DEPTH = 2;
  localparam int OUT_W = $clog2(OUT_DEPTH);

  // ------------------------------------------------------------------------------------------
  // records

  // an NP queue entry with what its completions need later
  typedef struct packed {
    ptm_np_entry_t       entry;
    logic [15:0]         completer_id;
    logic [1:0]          mps;
    logic                rcb;
    logic [SPACE_W-1:0]  lines;
    logic [OFFSET_W-1:0] first_byte;
    logic [OFFSET_W-1:0] end_dw;
    logic [OFFSET_W-1:0] end_byte;
  } np_slot_t;

  // a request that has left the NP queue, in order
  typedef struct packed {
    ptm_np_kind_e        kind;
    logic [15:0]         completer_id;
    logic [15:0]         requester_id;
    logic [7:0]          tag;
    logic [2:0]          tc;
    logic                ro;
    logic                ns;
    logic [1:0]          mps;
    logic                rcb;
    logic [LINE_W-1:0]   first_line;
    logic [SPACE_W-1:0]  lines;
    logic [OFFSET_W-1:0] first_byte;
    logic [OFFSET_W-1:0] end_dw;
    logic [OFFSET_W-1:0] end_byte;
  } job_t;

  // one completion to send
  typedef struct packed {
    logic                   data;
    logic                   zero;
    logic                   last;
    logic [2:0]             status;
    logic [11:0]            byte_count;
    logic [6:0]             lower_address;
    logic [LEN_W-1:0]       length;
    logic [15:0]            completer_id;
    logic [15:0]            requester_id;
    logic [7:0]             tag;
    logic [2:0]             tc;
    logic                   ro;
    logic                   ns;
    logic [LINE_W-1:0]      first_line;
    logic [2:0]             offset;
    logic [CPL_LINES_W-1:0] lines;
    logic [CPL_LINES_W-1:0] beats;
    logic [SPACE_W-1:0]     free_lines;
    logic                   first;
  } cpl_desc_t;

  // one beat on its way to tx_arb
  typedef struct packed {
    logic                 sop;
    logic                 eop;
    logic                 drop;
    logic                 first;
    logic                 last;
    logic [HDR_W-1:0]     hdr;
    logic [DCREDIT_W-1:0] dcredits;
    logic                 ro;
  } out_beat_t;

  // ------------------------------------------------------------------------------------------
  // NP queue

  np_slot_t                  np_in;
  np_slot_t                  np_head;
  logic     [     SEQ_W-1:0] np_head_seq;
  logic                      np_empty;
  logic                      np_full;
  logic     [$clog2(JOBS):0] np_level;
  logic                      gate_open;
  logic     [DW_COUNT_W-1:0] np_dws;
  logic     [           1:0] lead_bytes;
  logic     [           1:0] trail_bytes;
  logic     [  OFFSET_W-1:0] np_addr_dw;
  logic                      np_pop;

  // first enabled byte, and the bytes above the last enabled one
  always_comb begin
    lead_bytes = 2'd0;
    if (!np.entry.first_be[0]) lead_bytes = 2'd1;
    if (np.entry.first_be[1:0] == 2'b00) lead_bytes = 2'd2;
    if (np.entry.first_be[2:0] == 3'b000) lead_bytes = 2'd3;
    if (np.entry.first_be == 4'b0000) lead_bytes = 2'd0;
  end

  logic [3:0] end_be;

  assign end_be = (np_dws == DW_COUNT_W'(1)) ? np.entry.first_be : np.entry.last_be;

  always_comb begin
    trail_bytes = 2'd0;
    if (!end_be[3]) trail_bytes = 2'd1;
    if (end_be[3:2] == 2'b00) trail_bytes = 2'd2;
    if (end_be[3:1] == 3'b000) trail_bytes = 2'd3;
    if (end_be == 4'b0000) trail_bytes = 2'd0;
  end

  // The push comes one edge after the request's only beat, so we keep the registers as they
  // stood in the cycle before. Those are the values its window was decoded with.
  logic [15:0] taken_requester_id;
  logic [ 1:0] taken_mps;
  logic        taken_rcb;

  always_ff @(posedge clk) begin
    taken_requester_id <= cfg.requester_id;
    taken_mps          <= cfg.mps;
    taken_rcb          <= cfg.rcb;
  end

  // A zero-length read gets one byte of count, so its end is one past its first byte.
  assign np_dws = (np.entry.length == '0) ? DW_COUNT_W'(1024) : DW_COUNT_W'(np.entry.length);
  assign np_addr_dw = {1'b0, np.entry.axi_addr[PAGE_LSB-1:2], 2'b00};

  always_comb begin
    np_in.entry = np.entry;
    np_in.completer_id = taken_requester_id;
    np_in.mps = taken_mps;
    np_in.rcb = taken_rcb;
    np_in.lines = SPACE_W'(((DW_COUNT_W'(np.entry.axi_addr[4:2]) + np_dws - 1'b1) >> 3) + 1'b1);
    np_in.first_byte = np_addr_dw + OFFSET_W'(lead_bytes);
    np_in.end_dw = np_addr_dw + OFFSET_W'({np_dws, 2'b00});
    np_in.end_byte = np_in.end_dw - OFFSET_W'(trail_bytes);
    if (np.entry.first_be == '0 && np_dws == DW_COUNT_W'(1)) begin
      np_in.end_byte = np_in.first_byte + 1'b1;
    end
  end

  // The read ordering gate: an entry is clear once posted_done has reached its posted_seq.
  ptm_axb_wait_fifo #(
      .WIDTH($bits(np_slot_t)),
      .DEPTH(NP_QUEUE_DEPTH)
  ) u_np_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .count      (order.posted_done),
      .push       (np.push),
      .push_data  (np_in),
      .push_seq   (np.entry.posted_seq),
      .pop        (np_pop),
      .pop_data   (np_head),
      .pop_seq    (np_head_seq),
      .pop_reached(gate_open),
      .empty      (np_empty),
      .full       (np_full),
      .level      (np_level)
  );

  // ------------------------------------------------------------------------------------------
  // head of the NP queue: gate, space, AR

  logic [    SPACE_W-1:0] reserved;
  logic [    SPACE_W-1:0] freed;
  logic                   space_ok;
  logic                   job_room;
  logic                   ar_free;
  logic                   head_read;
  logic                   issue_read;
  logic                   issue_other;
  logic                   np_take;
  logic                   np_discard;
  logic [     LINE_W-1:0] alloc_line;
  logic                   arvalid_q;
  logic [ AXI_ADDR_W-1:0] araddr_q;
  logic [            7:0] arlen_q;
  logic                   free_nph_q;

  logic [JOB_COUNT_W-1:0] job_count;
  logic                   job_pop;

  assign space_ok = ((SPACE_W + 1)'(reserved) + (SPACE_W + 1)'(np_head.lines))
      <= (SPACE_W + 1)'(IB_CPL_LINES);
  assign job_room = (job_count != JOB_COUNT_W'(JOBS)) || job_pop;
  assign ar_free = !arvalid_q || m_axi_arready;
  assign head_read = !np_empty && cfg.link_up && (np_head.entry.kind == NP_READ);

  assign issue_read = head_read && gate_open && space_ok && job_room && ar_free;
  assign issue_other = !np_empty && cfg.link_up && job_room && ((np_head.entry.kind == NP_UR_MEM)
      || (np_head.entry.kind == NP_UR_OTHER) || ((np_head.entry.kind == NP_FLUSH) && gate_open));
  assign np_take = issue_read || issue_other;
  assign np_discard = !np_empty && !cfg.link_up;
  assign np_pop = np_take || np_discard;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid_q  <= 1'b0;
      alloc_line <= '0;
      reserved   <= '0;
      free_nph_q <= 1'b0;
    end else begin
      if (issue_read) arvalid_q <= 1'b1;
      else if (m_axi_arready) arvalid_q <= 1'b0;
      if (issue_read) alloc_line <= alloc_line + LINE_W'(np_head.lines);
      reserved   <= reserved + (issue_read ? np_head.lines : '0) - freed;
      free_nph_q <= np_take;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read) begin
      araddr_q <= {np_head.entry.axi_addr[AXI_ADDR_W-1:2], 2'b00};
      arlen_q  <= 8'(np_head.lines - 1'b1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // jobs: requests that left the NP queue, with what R has brought for each read

  job_t               jobs      [JOBS];
  job_t               job_in;
  job_t               job;
  logic [  JOB_W-1:0] job_head;
  logic [  JOB_W-1:0] job_tail;
  logic [SPACE_W-1:0] beats_in  [JOBS];
  logic [SPACE_W-1:0] beats_ok  [JOBS];
  logic [        1:0] read_error[JOBS];

  always_comb begin
    job_in.kind = np_head.entry.kind;
    job_in.completer_id = np_head.completer_id;
    job_in.requester_id = np_head.entry.requester_id;
    job_in.tag = np_head.entry.tag;
    job_in.tc = np_head.entry.tc;
    job_in.ro = np_head.entry.ro;
    job_in.ns = np_head.entry.ns;
    job_in.mps = np_head.mps;
    job_in.rcb = np_head.rcb;
    job_in.first_line = alloc_line;
    job_in.lines = np_head.lines;
    job_in.first_byte = np_head.first_byte;
    job_in.end_dw = np_head.end_dw;
    job_in.end_byte = np_head.end_byte;
    // an unsupported request other than a memory read answers Byte Count 4, Lower Address 0
    if (np_head.entry.kind == NP_UR_OTHER) begin
      job_in.first_byte = '0;
      job_in.end_byte   = OFFSET_W'(4);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_head  <= '0;
      job_tail  <= '0;
      job_count <= '0;
    end else begin
      if (np_take) job_tail <= job_tail + 1'b1;
      if (job_pop) job_head <= job_head + 1'b1;
      job_count <= job_count + JOB_COUNT_W'(np_take) - JOB_COUNT_W'(job_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (np_take) jobs[job_tail] <= job_in;
  end

  assign job = jobs[job_head];

  // ------------------------------------------------------------------------------------------
  // R: beats fill the reserved lines in AR order

  logic [ JOB_W-1:0] reader_job;
  logic              reader_empty;
  logic              reader_full;
  logic [ JOB_W+1:0] reader_level;
  logic              r_fire;
  logic              r_error;
  logic              r_first_error;
  logic              r_done;
  logic [LINE_W-1:0] r_line;
  logic              rready_q;

  // Twice the jobs, because a read can be pushed in the cycle the reader is full and pops.
  ptm_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(2 * JOBS)
  ) u_reader (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue_read),
      .push_data(job_tail),
      .pop      (r_done),
      .pop_data (reader_job),
      .empty    (reader_empty),
      .full     (reader_full),
      .level    (reader_level)
  );

  assign r_fire = m_axi_rvalid && rready_q;
  assign r_error = (m_axi_rresp == AXI_SLVERR) || (m_axi_rresp == AXI_DECERR);
  assign r_first_error = r_fire && r_error && (read_error[reader_job] == '0);
  assign r_done = r_fire && ((beats_in[reader_job] + 1'b1) == jobs[reader_job].lines);

  // A job slot is cleared as it is taken, and R only writes slots of reads still in the reader.
  always_ff @(posedge clk) begin
    for (int j = 0; j < JOBS; j++) begin
      if (!rst_n || (np_take && (JOB_W'(j) == job_tail))) begin
        beats_in[j]   <= '0;
        beats_ok[j]   <= '0;
        read_error[j] <= '0;
      end else if (r_fire && (JOB_W'(j) == reader_job)) begin
        beats_in[j] <= beats_in[j] + 1'b1;
        if (!r_error && (read_error[j] == '0)) beats_ok[j] <= beats_ok[j] + 1'b1;
        if (r_first_error) read_error[j] <= m_axi_rresp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_line   <= '0;
      rready_q <= 1'b0;
    end else begin
      if (r_fire) r_line <= r_line + 1'b1;
      rready_q <= 1'b1;
    end
  end

  // completion data buffer
  logic              rd_valid;
  logic              rd_ready;
  logic [LINE_W-1:0] rd_line;
  logic [DATA_W-1:0] rd_data;

  ptm_axb_linebuf #(
      .LINES(IB_CPL_LINES),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(r_fire),
      .wr_line (r_line),
      .wr_data (m_axi_rdata),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_line (rd_line),
      .rd_data (rd_data)
  );

  // ------------------------------------------------------------------------------------------
  // source state

  cpl_desc_t                                desc_head;
  cpl_desc_t                                cur;
  cpl_desc_t                                slot_desc;
  logic                                     cur_valid;
  logic         [          CPL_LINES_W-1:0] cur_slot;
  logic         [          CPL_LINES_W-1:0] slot_index;
  logic                                     slot_first;
  logic                                     slot_go;
  logic                                     slot_shift;
  logic         [          CPL_LINES_W-1:0] slot_count;
  logic                                     slot_reads;
  logic                                     slot_beat;
  logic                                     slot_last;
  logic                                     slot_drop;
  logic         [          CPL_LINES_W-1:0] beat_index;
  logic                                     out_room;

  // in flight to the beat stage
  logic                                     stage_valid;
  logic                                     stage_read;
  logic                                     stage_shift;
  logic         [                      2:0] stage_offset;
  logic                                     stage_zero;
  out_beat_t                                stage_beat;
  logic         [               DATA_W-1:0] carry;

  // output
  out_beat_t                                out_fifo         [OUT_DEPTH];
  logic         [               DATA_W-1:0] out_data         [OUT_DEPTH];
  logic         [                  OUT_W:0] out_level;
  logic         [                OUT_W-1:0] out_head;
  logic         [                OUT_W-1:0] out_tail;
  out_beat_t                                show;
  logic                                     show_valid;
  logic                                     dropping;
  logic                                     drop_now;
  logic                                     consume;
  logic                                     out_push;

  logic                                     stage_beat_valid;
  logic         [               DATA_W-1:0] aligned;
  logic         [               DATA_W-1:0] show_data;
  logic         [               DATA_W-1:0] line_now;
  ptm_cpl_hdr_t                             slot_hdr;

  // ------------------------------------------------------------------------------------------
  // former: the head job's next completion

  logic                                     job_valid;
  logic                                     job_is_read;
  logic         [              SPACE_W-1:0] ok_now;
  logic         [                      1:0] error_now;
  logic         [              SPACE_W-1:0] in_now;
  logic                                     form_first;
  logic         [             OFFSET_W-1:0] form_start;
  logic                                     form_done;
  logic                                     plan_valid;

  // plan, computed the cycle before it is used
  logic         [             OFFSET_W-1:0] start;
  logic         [             OFFSET_W-1:0] start_dw;
  logic         [             OFFSET_W-1:0] mps_bytes;
  logic         [             OFFSET_W-1:0] rest_dw;
  logic                                     final_cpl;
  logic         [             OFFSET_W-1:6] cut_high;
  logic         [             OFFSET_W-1:0] cut;
  logic         [             OFFSET_W-1:0] rcb_low;
  logic         [              SPACE_W-1:0] base_line;
  logic         [              SPACE_W-1:0] first_rel;
  logic         [              SPACE_W-1:0] last_rel;

  logic         [             OFFSET_W-1:0] plan_end;
  logic                                     plan_final;
  logic         [              SPACE_W-1:0] plan_last_rel;
  logic         [              SPACE_W-1:0] plan_rest_lines;
  cpl_desc_t                                plan;

  cpl_desc_t                                desc_in;
  logic                                     cpl_push;
  logic                                     cpl_full;
  logic                                     cpl_empty;
  logic         [$clog2(CPL_QUEUE_DEPTH):0] cpl_level;
  logic                                     form_ready;
  logic                                     form_error;

  assign job_valid = (job_count != '0);
  assign job_is_read = (job.kind == NP_READ);

  // R of this cycle counts at once, so a completion can be queued in the cycle its last beat lands
  assign in_now = beats_in[job_head]
      + SPACE_W'(r_fire && !reader_empty && (reader_job == job_head));
  assign ok_now = beats_ok[job_head] + SPACE_W'(r_fire && !reader_empty && (reader_job == job_head)
      && !r_error && (read_error[job_head] == '0));
  assign error_now = (read_error[job_head] != '0) ? read_error[job_head]
      : ((r_fire && !reader_empty && (reader_job == job_head) && r_error) ? m_axi_rresp : 2'b00);

  assign start = form_first ? job.first_byte : form_start;
  assign start_dw = {start[OFFSET_W-1:2], 2'b00};
  assign mps_bytes = OFFSET_W'(128) << job.mps;
  assign rest_dw = job.end_dw - start_dw;
  assign final_cpl = (rest_dw <= mps_bytes);
  assign rcb_low = job.rcb ? {6'b0, start_dw[6:0]} : {7'b0, start_dw[5:0]};
  assign cut_high = start_dw[OFFSET_W-1:6] + mps_bytes[OFFSET_W-1:6];
  assign cut = {cut_high[OFFSET_W-1:7], cut_high[6] && !job.rcb, 6'b0};
  assign base_line = SPACE_W'(job.first_byte[PAGE_LSB-1:5]);
  assign first_rel = SPACE_W'(start_dw[OFFSET_W-1:5]) - base_line;
  assign last_rel = final_cpl ? (job.lines - 1'b1)
      : (SPACE_W'(cut[OFFSET_W-1:5]) - base_line - 1'b1);

  always_comb begin
    desc_in = '0;
    desc_in.last = final_cpl || (job.kind != NP_READ);
    desc_in.status = CPL_SC;
    desc_in.byte_count = 12'(job.end_byte - start);
    desc_in.lower_address = start[6:0];
    desc_in.completer_id = job.completer_id;
    desc_in.requester_id = job.requester_id;
    desc_in.tag = job.tag;
    desc_in.tc = job.tc;
    desc_in.ro = job.ro;
    desc_in.ns = job.ns;
    desc_in.first_line = job.first_line + LINE_W'(first_rel);
    desc_in.offset = start_dw[4:2];
    desc_in.lines = CPL_LINES_W'(last_rel - first_rel + 1'b1);
    desc_in.free_lines = SPACE_W'(desc_in.lines);
    case (job.kind)
      NP_READ: begin
        desc_in.data   = 1'b1;
        desc_in.length = LEN_W'(final_cpl ? (rest_dw >> 2) : ((mps_bytes - rcb_low) >> 2));
        desc_in.beats  = CPL_LINES_W'((DW_COUNT_W'(desc_in.length) + DW_COUNT_W'(7)) >> 3);
      end
      NP_FLUSH: begin
        desc_in.data = 1'b1;
        desc_in.zero = 1'b1;
        desc_in.length = LEN_W'(1);
        desc_in.beats = CPL_LINES_W'(1);
        desc_in.free_lines = '0;
      end
      default: begin
        desc_in.status = CPL_UR;
        desc_in.beats = CPL_LINES_W'(1);
        desc_in.free_lines = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plan_valid <= 1'b0;
    end else begin
      plan_valid <= job_valid && !form_done && !cpl_push && !job_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid && !plan_valid) begin
      plan            <= desc_in;
      plan_end        <= final_cpl ? job.end_dw : cut;
      plan_final      <= final_cpl || (job.kind != NP_READ);
      plan_last_rel   <= last_rel;
      plan_rest_lines <= job.lines - first_rel;
    end
  end

  // Completions of a read are queued once every line they cover came back OKAY. The first
  // error ends the read with one Cpl for the rest, which also frees its remaining lines.
  assign form_ready = plan_valid && !form_done && (!job_is_read || (ok_now > plan_last_rel));
  assign form_error = plan_valid && !form_done && job_is_read && !form_ready && (error_now != '0);
  assign cpl_push   = (form_ready || form_error) && !cpl_full;

  cpl_desc_t desc_push;

  always_comb begin
    desc_push = plan;
    desc_push.first = form_first;
    if (form_error) begin
      desc_push.data = 1'b0;
      desc_push.last = 1'b1;
      desc_push.status = (error_now == AXI_DECERR) ? CPL_UR : CPL_CA;
      desc_push.length = '0;
      desc_push.beats = CPL_LINES_W'(1);
      desc_push.free_lines = plan_rest_lines;
    end
  end

  // A read's job stays until its last beat is in, so R never writes a slot taken again.
  assign job_pop = job_valid && (form_done || (cpl_push && (plan_final || form_error)))
      && (!job_is_read || (in_now == job.lines));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_first <= 1'b1;
      form_start <= '0;
      form_done  <= 1'b0;
    end else if (job_pop) begin
      form_first <= 1'b1;
      form_done  <= 1'b0;
    end else if (cpl_push) begin
      form_first <= 1'b0;
      form_start <= plan_end;
      form_done  <= plan_final || form_error;
    end
  end

  // Each completion waits for the P TLPs queued before it, and is clear once they have started.
  logic [SEQ_W-1:0] desc_p_count;
  logic             desc_p_clear;

  ptm_axb_wait_fifo #(
      .WIDTH($bits(cpl_desc_t)),
      .DEPTH(CPL_QUEUE_DEPTH)
  ) u_cpl_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .count      (order.p_sent),
      .push       (cpl_push),
      .push_data  (desc_push),
      .push_seq   (order.p_queued),
      .pop        (slot_first),
      .pop_data   (desc_head),
      .pop_seq    (desc_p_count),
      .pop_reached(desc_p_clear),
      .empty      (cpl_empty),
      .full       (cpl_full),
      .level      (cpl_level)
  );

  // ------------------------------------------------------------------------------------------
  // source: one slot a cycle, each reading at most one line

  assign slot_desc = cur_valid ? cur : desc_head;
  assign slot_index = cur_valid ? cur_slot : '0;
  assign slot_drop = !cur_valid && !cfg.link_up;
  assign slot_shift = slot_desc.data && !slot_desc.zero && (slot_desc.offset != '0)
      && (slot_desc.lines > CPL_LINES_W'(1));
  assign slot_count = slot_drop ? CPL_LINES_W'(1) : (slot_desc.beats + CPL_LINES_W'(slot_shift));
  assign slot_reads = !slot_drop && slot_desc.data && !slot_desc.zero
      && (slot_index < slot_desc.lines);
  assign slot_beat = slot_drop || !slot_shift || (slot_index != '0);
  assign slot_last = (slot_index == slot_count - 1'b1);
  assign beat_index = slot_index - CPL_LINES_W'(slot_shift && !slot_drop);

  // Room counts the beat still in the stage, so a beat is never issued without a place to land.
  assign out_room = (out_level + (OUT_W + 1)'(stage_beat_valid)) < (OUT_W + 1)'(OUT_DEPTH);
  assign slot_go = (cur_valid || !cpl_empty) && (!slot_beat || out_room)
      && (!slot_reads || rd_ready);
  assign slot_first = slot_go && !cur_valid;

  assign rd_valid = slot_go && slot_reads;
  assign rd_line = slot_desc.first_line + LINE_W'(slot_index);
  assign freed = (slot_go && slot_last) ? slot_desc.free_lines : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_slot  <= '0;
    end else if (slot_go) begin
      cur_valid <= !slot_last;
      cur_slot  <= slot_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_first) cur <= desc_head;
  end

  // P order of the completion being walked
  // It can wait here behind the beats of the one before, so it keeps comparing like a queue entry.
  logic [SEQ_W-1:0] cur_p_count;
  logic             cur_p_clear;
  logic             cur_p_clear_now;
  logic [SEQ_W-1:0] slot_p_count;
  logic             slot_p_clear;

  assign cur_p_clear_now = cur_p_clear || seq_reached(order.p_sent, cur_p_count);
  assign slot_p_count = cur_valid ? cur_p_count : desc_p_count;
  assign slot_p_clear = cur_valid ? cur_p_clear_now : desc_p_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_p_count <= '0;
      cur_p_clear <= 1'b0;
    end else if (slot_first || cur_valid) begin
      cur_p_count <= slot_p_count;
      cur_p_clear <= slot_p_clear;
    end
  end

  // beat stage
  always_comb begin
    slot_hdr.fmt = slot_desc.data ? FMT_3DW_DATA : FMT_3DW;
    slot_hdr.tc = slot_desc.tc;
    slot_hdr.ep = 1'b0;
    slot_hdr.ro = slot_desc.ro;
    slot_hdr.ns = slot_desc.ns;
    slot_hdr.length = slot_desc.length;
    slot_hdr.completer_id = slot_desc.completer_id;
    slot_hdr.status = slot_desc.status;
    slot_hdr.byte_count = slot_desc.byte_count;
    slot_hdr.requester_id = slot_desc.requester_id;
    slot_hdr.tag = slot_desc.tag;
    slot_hdr.lower_address = slot_desc.lower_address;
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid      <= 1'b0;
      stage_beat_valid <= 1'b0;
    end else begin
      stage_valid      <= slot_go;
      stage_beat_valid <= slot_go && slot_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_go) begin
      stage_read          <= slot_reads;
      stage_shift         <= slot_shift;
      stage_offset        <= slot_desc.offset;
      stage_zero          <= slot_drop || !slot_desc.data || slot_desc.zero;
      stage_beat.sop      <= (beat_index == '0);
      stage_beat.eop      <= slot_drop || (beat_index == slot_desc.beats - 1'b1);
      stage_beat.drop     <= slot_drop;
      stage_beat.first    <= slot_desc.first;
      stage_beat.last     <= slot_desc.last;
      stage_beat.hdr      <= pack_cpl_hdr(slot_hdr);
      stage_beat.dcredits <= slot_desc.data ? data_credits(slot_desc.length) : '0;
      stage_beat.ro       <= slot_desc.ro;
    end
  end

  // Read data is valid only in the cycle after the read, so the line is kept as the carry for
  // the next beat of a completion that straddles lines.
  always_ff @(posedge clk) begin
    if (stage_valid && stage_read) carry <= rd_data;
  end

  // realign: lane i takes DW offset + i of the pair of lines
  assign line_now = rd_data;

  always_comb begin
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      aligned[32*i+:32] = '0;
      for (int k = 0; k < DW_PER_BEAT; k++) begin
        if (int'(stage_offset) == k) begin
          if (i + k < DW_PER_BEAT) begin
            aligned[32*i+:32] = stage_shift ? carry[32*(i+k)+:32] : line_now[32*(i+k)+:32];
          end else begin
            aligned[32*i+:32] = line_now[32*(i+k-DW_PER_BEAT)+:32];
          end
        end
      end
    end
    if (stage_zero) aligned = '0;
  end

  // P order of the beats in the stage and the output FIFO, checked every cycle as in the queue
  logic [    SEQ_W-1:0] stage_p_count;
  logic                 stage_p_clear;
  logic                 stage_p_clear_now;
  logic [    SEQ_W-1:0] out_p_count       [OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_p_clear;
  logic [OUT_DEPTH-1:0] out_p_clear_now;
  logic                 show_p_clear;

  assign stage_p_clear_now = stage_p_clear || seq_reached(order.p_sent, stage_p_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_p_count <= '0;
      stage_p_clear <= 1'b0;
    end else if (slot_go) begin
      stage_p_count <= slot_p_count;
      stage_p_clear <= slot_p_clear;
    end
  end

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out_order
    assign out_p_clear_now[i] = out_p_clear[i] || seq_reached(order.p_sent, out_p_count[i]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_p_count[i] <= '0;
        out_p_clear[i] <= 1'b0;
      end else if (out_push && (out_tail == OUT_W'(i))) begin
        out_p_count[i] <= stage_p_count;
        out_p_clear[i] <= stage_p_clear_now;
      end else begin
        out_p_clear[i] <= out_p_clear_now[i];
      end
    end
  end

  // output: the live beat, or the oldest beat waiting
  assign show = (out_level == '0) ? stage_beat : out_fifo[out_head];
  assign show_p_clear = (out_level == '0) ? stage_p_clear_now : out_p_clear_now[out_head];
  assign show_data = (out_level == '0) ? aligned : out_data[out_head];
  assign show_valid = (out_level != '0) || stage_beat_valid;

  // A completion whose first beat has not gone when the link is down is dropped whole.
  assign drop_now = show_valid && (dropping || (show.sop && (show.drop || !cfg.link_up)));
  assign consume = show_valid && (drop_now || tlp.ready);
  assign out_push = stage_beat_valid && !((out_level == '0) && consume);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_level <= '0;
      out_head  <= '0;
      out_tail  <= '0;
      dropping  <= 1'b0;
    end else begin
      if (out_push) out_tail <= out_tail + 1'b1;
      if (consume && (out_level != '0)) out_head <= out_head + 1'b1;
      out_level <= out_level + (OUT_W + 1)'(out_push) - (OUT_W + 1)'(consume && (out_level != '0));
      if (consume && drop_now) dropping <= !show.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_fifo[out_tail] <= stage_beat;
      out_data[out_tail] <= aligned;
    end
  end

  assign tlp.valid = show_valid && !drop_now;
  assign tlp.sop = show.sop;
  assign tlp.eop = show.eop;
  assign tlp.hdr = show.hdr;
  assign tlp.data = show_data;
  assign tlp.dcredits = show.dcredits;
  assign tlp.p_clear = show_p_clear;
  assign tlp.ro = show.ro;

  // ------------------------------------------------------------------------------------------
  // events and status

  logic [CNT_NUM-1:0] count_q;
  logic [ERR_NUM-1:0] error_q;
  logic               idle_q;
  logic               cpl_discard;

  assign cpl_discard = consume && drop_now && show.sop;

  // reads that lose a completion at a link drop
  // The lost completions of all reads follow one another in Cpl order: up to two that tx_arb
  // withdraws from its output stage after we handed them over, then those we drop here. A read
  // counts at its first lost completion, which is the first one lost overall or the first
  // completion of its read. req_dropped marks a read that has counted and has more to come.
  localparam int LOST_W = 2;

  logic              handed_sop;
  logic              handed_first;
  logic              read_closed;
  logic              req_dropped;
  logic              withdrawn_any;
  logic              counted_before;
  logic [LOST_W-1:0] lost_now;
  logic [LOST_W-1:0] lost_total;
  logic [LOST_W-1:0] lost_pending;

  assign handed_sop = consume && !drop_now && show.sop;
  assign withdrawn_any = (tlp.withdrawn != '0);
  assign counted_before = withdrawn_any ? !read_closed : req_dropped;
  assign lost_now = LOST_W'(withdrawn_any)
      + LOST_W'((tlp.withdrawn == 2'd2) && handed_first)
      + LOST_W'(cpl_discard && !counted_before);
  assign lost_total = lost_pending + lost_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed_first <= 1'b0;
      read_closed  <= 1'b1;
      req_dropped  <= 1'b0;
      lost_pending <= '0;
    end else begin
      if (handed_sop) handed_first <= show.first;
      if (consume) read_closed <= show.eop && show.last;
      if (consume && show.eop && show.last) req_dropped <= 1'b0;
      else if (cpl_discard) req_dropped <= 1'b1;
      else if (withdrawn_any) req_dropped <= !read_closed;
      lost_pending <= lost_total - LOST_W'(lost_total != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      error_q <= '0;
      idle_q  <= 1'b0;
    end else begin
      count_q <= '0;
      error_q <= '0;
      count_q[CNT_RX_DISCARD] <= np_discard;
      count_q[CNT_M_AXI_ERR] <= r_first_error;
      count_q[CNT_TX_DISCARD] <= cpl_discard;
      count_q[CNT_CPL_DISCARD] <= (lost_total != '0);
      error_q[ERR_LINK_DOWN] <= np_discard || cpl_discard;
      error_q[ERR_M_AXI] <= r_first_error;
      idle_q <= np_empty && !np.push && (job_count == '0) && (reserved == '0) && !arvalid_q
          && reader_empty && cpl_empty && !cur_valid && !stage_valid && (out_level == '0);
    end
  end

  assign ev.count = count_q;
  assign ev.error = error_q;
  assign ev.log_valid = 1'b0;
  assign ev.log_class = '0;
  assign ev.log_hdr = '0;

  assign status.ib_cpl_lines = 8'(reserved);
  assign status.np_entries = np_level;
  assign status.ib_read_idle = idle_q;

  assign np.free_nph = free_nph_q;

  // AXI read address
  assign m_axi_arid = '0;
  assign m_axi_araddr = araddr_q;
  assign m_axi_arlen = arlen_q;
  assign m_axi_arsize = AXI_SIZE_LINE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = M_AXI_CACHE;
  assign m_axi_arprot = M_AXI_PROT;
  assign m_axi_arvalid = arvalid_q;
  assign m_axi_rready = rready_q;

endmodule
