// Inbound posted writes. We pack each write's payload DW by DW into the 4 KB line buffer, right
// behind the write before it, and queue its record at the commit. Records leave in order as AXI
// INCR bursts, and a write to another window than the previous AW waits for every B first. A
// read engine streams the buffer lines of each issued write and realigns them to AXI lanes, and
// the B responses, in order, advance posted_done.
module ptm_axb_ib_write
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [    DATA_W-1:0] m_axi_wdata,
    output logic [    STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    ptm_axb_cfg_if.unit        cfg,
    ptm_axb_event_if.unit      ev,
    ptm_axb_status_if.ib_write status,
    ptm_axb_order_if.ib_write  order,
    ptm_axb_rxw_if.ib_write    rxw
);

  localparam int LANES = DW_PER_BEAT;
  localparam int LANE_W = $clog2(LANES);
  localparam int BUFFER_DWS = IB_POSTED_LINES * LANES;
  // DW pointers carry one wrap bit above the buffer index, so a full buffer differs from an
  // empty one
  localparam int PTR_W = $clog2(BUFFER_DWS) + 1;
  localparam int LINE_W = $clog2(IB_POSTED_LINES);
  localparam int LINE_NUM_W = PTR_W - LANE_W;
  localparam int DWS_W = LEN_W + 1;
  localparam int BEATS_W = 8;
  localparam int JOB_DEPTH = 8;
  localparam int W_DEPTH = 4;
  localparam int W_LEVEL_W = $clog2(W_DEPTH) + 1;
  // Writes issued and not yet answered are capped, so that the posted count never runs more
  // than half the sequence space ahead of posted_done.
  localparam int MAX_OUTSTANDING = 64;
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING) + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LINE_NUM_W-1:0] line_num_t;
  typedef logic [31:0] dw_t;

  typedef struct packed {
    ptm_ib_write_t write;
    ptr_t          start;
    logic          session;
  } record_t;

  typedef struct packed {
    ptr_t                 start;
    ptr_t                 finish;
    logic [LANE_W-1:0]    lane;
    logic [DWS_W-1:0]     dws;
    logic [3:0]           first_be;
    logic [3:0]           last_be;
    logic [BEATS_W-1:0]   last_beat;
    logic [DCREDIT_W-1:0] dcredits;
    logic                 session;
  } job_t;

  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic [STRB_W-1:0]    strb;
    logic                 last;
    logic                 session;
    logic [DCREDIT_W-1:0] dcredits;
    ptr_t                 finish;
  } w_beat_t;

  function automatic logic [DWS_W-1:0] length_dws(input logic [LEN_W-1:0] length);
    return (length == '0) ? DWS_W'(1024) : DWS_W'(length);
  endfunction

  logic session;

  always_ff @(posedge clk) begin
    if (!rst_n) session <= 1'b0;
    else if (cfg.link_drop) session <= !session;
  end

  // ------------------------------------------------------------------------------------------
  // payload store

  ptr_t              write_ptr;
  ptr_t              commit_ptr;
  logic [DATA_W-1:0] fill_line;
  logic [DATA_W-1:0] commit_line;
  logic [LANE_W-1:0] fill_lane;
  logic [DATA_W-1:0] rotated;
  logic [DATA_W-1:0] merged;
  logic [  LANE_W:0] fill_end;
  logic              line_done;
  ptr_t              write_ptr_next;
  logic [DATA_W-1:0] fill_line_next;

  assign fill_lane = write_ptr[LANE_W-1:0];
  assign fill_end  = {1'b0, fill_lane} + (LANE_W + 1)'(rxw.beat_dws);
  assign line_done = rxw.beat_valid && fill_end[LANE_W];

  // rotate the packed beat to the fill lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [LANE_W-1:0] source;
      source = LANE_W'(i) - fill_lane;
      rotated[32*i+:32] = rxw.beat_data[32*source+:32];
      merged[32*i+:32] = (LANE_W'(i) < fill_lane) ? fill_line[32*i+:32] : rotated[32*i+:32];
    end
  end

  always_comb begin
    write_ptr_next = write_ptr;
    fill_line_next = fill_line;
    if (rxw.beat_valid) begin
      write_ptr_next = write_ptr + PTR_W'(rxw.beat_dws);
      fill_line_next = line_done ? rotated : merged;
    end
  end

  // An aborted write goes back to the last commit. Lines it completed in the buffer hold the
  // committed lanes unchanged, and the rest is written over later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
    end else if (rxw.abort) begin
      write_ptr <= commit_ptr;
    end else begin
      write_ptr <= write_ptr_next;
      if (rxw.commit) commit_ptr <= write_ptr_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rxw.abort) fill_line <= commit_line;
    else fill_line <= fill_line_next;
    if (rxw.commit) commit_line <= fill_line_next;
  end

  // line buffer
  // Only whole lines go into the buffer. The line being filled stays in fill_line, where the
  // read engine picks it up, because a partial write could clobber the oldest write's lanes of a
  // line shared across the wrap when the buffer is within a line of full.
  logic              buffer_read;
  logic              buffer_ready;
  logic [LINE_W-1:0] buffer_read_line;
  logic [DATA_W-1:0] buffer_data;

  ptm_axb_linebuf #(
      .LINES(IB_POSTED_LINES),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(line_done),
      .wr_line (write_ptr[LANE_W+:LINE_W]),
      .wr_data (merged),
      .rd_valid(buffer_read),
      .rd_ready(buffer_ready),
      .rd_line (buffer_read_line),
      .rd_data (buffer_data)
  );

  // ------------------------------------------------------------------------------------------
  // write records

  record_t                               record_in;
  record_t                               head;
  logic                                  record_empty;
  logic                                  record_full;
  logic    [$clog2(IB_POSTED_ENTRIES):0] record_level;
  logic                                  record_pop;

  assign record_in.write   = rxw.write;
  assign record_in.start   = commit_ptr;
  assign record_in.session = session;

  ptm_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(IB_POSTED_ENTRIES)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (rxw.commit),
      .push_data(record_in),
      .pop      (record_pop),
      .pop_data (head),
      .empty    (record_empty),
      .full     (record_full),
      .level    (record_level)
  );

  // head decision
  // A write left from before a link drop issues nothing on AXI. It leaves once every earlier
  // write has its B, so that posted_done still counts in order.
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [        WIN_W-1:0] last_window;
  logic                     head_stale;
  logic                     skip;
  logic                     aw_slot;
  logic                     job_full;
  logic                     window_clear;
  logic                     issue;
  logic [        DWS_W-1:0] head_dws;
  logic [       LANE_W-1:0] head_lane;
  logic [        DWS_W-1:0] head_reach;

  assign head_stale = (head.session != session);
  assign skip = !record_empty && head_stale && (outstanding == '0);
  assign aw_slot = !m_axi_awvalid || m_axi_awready;
  assign window_clear = (head.write.window == last_window) || (outstanding == '0);
  assign issue = !record_empty && !head_stale && !cfg.link_drop && aw_slot && !job_full
      && window_clear && (outstanding < OUTSTANDING_W'(MAX_OUTSTANDING));
  assign record_pop = skip || issue;

  assign head_dws = length_dws(head.write.length);
  assign head_lane = head.write.axi_addr[2+:LANE_W];
  assign head_reach = DWS_W'(head_lane) + head_dws - 1'b1;

  // AW
  logic [AXI_ADDR_W-1:0] aw_addr;
  logic [           7:0] aw_len;
  logic                  aw_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid    <= 1'b0;
      last_window <= '0;
    end else if (issue) begin
      aw_valid    <= 1'b1;
      last_window <= head.write.window;
    end else if (m_axi_awready) begin
      aw_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      aw_addr <= {head.write.axi_addr[AXI_ADDR_W-1:2], 2'b00};
      aw_len  <= 8'(head_reach >> LANE_W);
    end
  end

  assign m_axi_awid = '0;
  assign m_axi_awaddr = aw_addr;
  assign m_axi_awlen = aw_len;
  assign m_axi_awsize = AXI_SIZE_LINE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = M_AXI_CACHE;
  assign m_axi_awprot = M_AXI_PROT;
  assign m_axi_awvalid = aw_valid;

  // ------------------------------------------------------------------------------------------
  // W jobs

  job_t                       job_in;
  job_t                       job_head;
  logic                       job_empty;
  logic [$clog2(JOB_DEPTH):0] job_level;
  logic                       job_load;

  always_comb begin
    job_in.start = head.start;
    job_in.finish = head.start + PTR_W'(head_dws);
    job_in.lane = head_lane;
    job_in.dws = head_dws;
    job_in.first_be = head.write.first_be;
    job_in.last_be = head.write.last_be;
    job_in.last_beat = BEATS_W'(head_reach >> LANE_W);
    job_in.dcredits = data_credits(head.write.length);
    job_in.session = head.session;
  end

  ptm_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (issue),
      .push_data(job_in),
      .pop      (job_load),
      .pop_data (job_head),
      .empty    (job_empty),
      .full     (job_full),
      .level    (job_level)
  );

  // ------------------------------------------------------------------------------------------
  // read engine
  // Beat k of a write takes buffer lines B+k and B+k+1, where B is the line of the write's
  // start less its AXI lane offset, rotated by the lane difference. Each write reads its own
  // lines in order, and one whose first line is line B starts with a read that emits nothing.

  logic                      job_active;
  line_num_t                 read_line;
  logic      [    BEATS_W:0] reads_left;
  logic                      pre_read;
  logic      [  BEATS_W-1:0] beat;
  logic      [  BEATS_W-1:0] job_last_beat;
  logic      [   LANE_W-1:0] job_lane;
  logic      [   LANE_W-1:0] job_end_lane;
  logic      [   LANE_W-1:0] job_shift;
  logic                      job_single;
  logic      [          3:0] job_first_be;
  logic      [          3:0] job_last_be;
  logic      [DCREDIT_W-1:0] job_dcredits;
  logic                      job_session;
  ptr_t                      job_finish;

  logic                      step;
  logic                      step_read;
  logic                      step_bypass;
  logic                      step_emit;
  logic                      step_last;
  logic                      w_room;
  logic      [W_LEVEL_W-1:0] w_level;
  logic                      d_emit;

  assign step_read = (reads_left != '0);
  assign step_bypass = step_read && (read_line == write_ptr[PTR_W-1:LANE_W]);
  assign step_emit = !pre_read;
  assign step_last = step_emit && (beat == job_last_beat);
  assign w_room = ({1'b0, w_level} + (W_LEVEL_W + 1)'(d_emit)) < (W_LEVEL_W + 1)'(W_DEPTH);
  assign buffer_read = job_active && w_room && step_read && !step_bypass;
  assign buffer_read_line = read_line[LINE_W-1:0];
  assign step = job_active && w_room && (!step_read || step_bypass || buffer_ready);
  assign job_load = !job_empty && (!job_active || (step && step_last));

  // job set-up
  logic [LANE_W-1:0] load_start_lane;
  logic [ BEATS_W:0] load_lines;

  assign load_start_lane = job_head.start[LANE_W-1:0];
  assign load_lines = (BEATS_W + 1)'((DWS_W'(load_start_lane) + job_head.dws - 1'b1) >> LANE_W)
      + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      reads_left <= '0;
      pre_read   <= 1'b0;
      beat       <= '0;
    end else if (job_load) begin
      job_active <= 1'b1;
      reads_left <= load_lines;
      pre_read   <= (load_start_lane > job_head.lane);
      beat       <= '0;
    end else if (step) begin
      job_active <= !step_last;
      if (step_read) reads_left <= reads_left - 1'b1;
      if (pre_read) pre_read <= 1'b0;
      else beat <= beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      read_line <= job_head.start[PTR_W-1:LANE_W];
      job_last_beat <= job_head.last_beat;
      job_lane <= job_head.lane;
      job_end_lane <= job_head.lane + LANE_W'(job_head.dws - 1'b1);
      job_shift <= load_start_lane - job_head.lane;
      job_single <= (job_head.dws == DWS_W'(1));
      job_first_be <= job_head.first_be;
      job_last_be <= job_head.last_be;
      job_dcredits <= job_head.dcredits;
      job_session <= job_head.session;
      job_finish <= job_head.finish;
    end else if (step && step_read) begin
      read_line <= read_line + 1'b1;
    end
  end

  // strobes of beat k
  logic [STRB_W-1:0] step_strb;
  logic [ LANES-1:0] step_lanes;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic       above_first;
      logic       below_last;
      logic [3:0] be;
      above_first = (beat != '0) || (LANE_W'(i) >= job_lane);
      below_last = (beat != job_last_beat) || (LANE_W'(i) <= job_end_lane);
      step_lanes[i] = above_first && below_last;
      be = 4'b1111;
      if ((beat == job_last_beat) && (LANE_W'(i) == job_end_lane) && !job_single) be = job_last_be;
      if ((beat == '0) && (LANE_W'(i) == job_lane)) be = job_first_be;
      step_strb[4*i+:4] = step_lanes[i] ? be : 4'b0000;
    end
  end

  // data stage
  logic                 d_valid;
  logic                 d_read;
  logic                 d_bypass;
  logic [   LANE_W-1:0] d_shift;
  logic [   STRB_W-1:0] d_strb;
  logic [    LANES-1:0] d_lanes;
  logic                 d_last;
  logic                 d_session;
  logic [DCREDIT_W-1:0] d_dcredits;
  ptr_t                 d_finish;
  logic [   DATA_W-1:0] fill_copy;
  logic [   DATA_W-1:0] previous_line;
  logic [   DATA_W-1:0] current_line;
  logic [ 2*DATA_W-1:0] line_pair;
  logic [   DATA_W-1:0] aligned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_emit  <= 1'b0;
      d_read  <= 1'b0;
      d_last  <= 1'b0;
    end else begin
      d_valid <= step;
      d_emit  <= step && step_emit;
      d_read  <= step && step_read;
      d_last  <= step && step_last;
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      d_bypass   <= step_bypass;
      d_shift    <= job_shift;
      d_strb     <= step_strb;
      d_lanes    <= step_lanes;
      d_dcredits <= job_dcredits;
      d_session  <= job_session;
      d_finish   <= job_finish;
    end
    if (step && step_bypass) fill_copy <= fill_line;
    if (d_read) previous_line <= current_line;
  end

  assign current_line = d_bypass ? fill_copy : buffer_data;
  assign line_pair = {current_line, previous_line};

  // A shift of 0 takes the current line whole, so that lane L reads pair lane L + 8.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [LANE_W:0] source;
      source = (d_shift == '0) ? (LANE_W + 1)'(i + LANES) : (LANE_W + 1)'(i) + d_shift;
      aligned[32*i+:32] = d_lanes[i] ? line_pair[32*source+:32] : 32'h0;
    end
  end

  // W beats
  w_beat_t w_in;
  w_beat_t w_head;
  logic    w_empty;
  logic    w_full;
  logic    w_load;
  logic    w_valid;
  w_beat_t w_out;

  assign w_in.data = aligned;
  assign w_in.strb = d_strb;
  assign w_in.last = d_last;
  assign w_in.session = d_session;
  assign w_in.dcredits = d_dcredits;
  assign w_in.finish = d_finish;

  ptm_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(W_DEPTH)
  ) u_w_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (d_emit),
      .push_data(w_in),
      .pop      (w_load),
      .pop_data (w_head),
      .empty    (w_empty),
      .full     (w_full),
      .level    (w_level)
  );

  assign w_load = !w_empty && (!w_valid || m_axi_wready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else if (w_load) begin
      w_valid <= 1'b1;
    end else if (m_axi_wready) begin
      w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) w_out <= w_head;
  end

  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;
  assign m_axi_wvalid = w_valid;

  // ------------------------------------------------------------------------------------------
  // B, credits and posted_done
  // Credits of a write from before a link drop are never returned, as the partner has started
  // over with the full initial credits.

  logic                 w_done;
  logic                 b_take;
  logic                 bready_q;
  logic [    SEQ_W-1:0] posted_done;
  ptr_t                 free_ptr;
  logic                 free_ph_q;
  logic [DCREDIT_W-1:0] free_pd_q;
  logic                 w_current;

  assign w_done = w_valid && m_axi_wready && w_out.last;
  assign b_take = m_axi_bvalid && bready_q;
  assign m_axi_bready = bready_q;
  assign w_current = (w_out.session == session) && !cfg.link_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bready_q    <= 1'b0;
      outstanding <= '0;
      posted_done <= '0;
      free_ptr    <= '0;
      free_ph_q   <= 1'b0;
      free_pd_q   <= '0;
    end else begin
      bready_q <= 1'b1;
      outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(b_take);
      posted_done <= posted_done + SEQ_W'(b_take) + SEQ_W'(skip);
      free_ph_q <= 1'b0;
      free_pd_q <= '0;
      if (w_done) begin
        free_ptr  <= w_out.finish;
        free_ph_q <= w_current;
        free_pd_q <= w_current ? w_out.dcredits : '0;
      end else if (skip) begin
        free_ptr <= head.start + PTR_W'(head_dws);
      end
    end
  end

  assign order.posted_done = posted_done;
  assign rxw.free_ph = free_ph_q;
  assign rxw.free_pd = free_pd_q;

  // ------------------------------------------------------------------------------------------
  // status and events

  logic [7:0] lines_span;
  logic [7:0] lines_used;
  logic       idle;
  logic [7:0] lines_q;
  logic       idle_q;

  // A full buffer whose oldest write starts mid-line spans one line twice, counted once here.
  assign lines_span = 8'((write_ptr + PTR_W'(LANES - 1)) >> LANE_W) - 8'(free_ptr >> LANE_W);
  assign lines_used = (write_ptr == free_ptr) ? '0
      : ((lines_span > 8'(IB_POSTED_LINES)) ? 8'(IB_POSTED_LINES) : lines_span);
  assign idle = record_empty && (outstanding == '0) && job_empty && !job_active && !d_valid
      && w_empty && !w_valid && (write_ptr == free_ptr);

  logic [CNT_NUM-1:0] count_q;
  logic [ERR_NUM-1:0] error_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_q <= '0;
      idle_q  <= 1'b0;
      count_q <= '0;
      error_q <= '0;
    end else begin
      lines_q <= lines_used;
      idle_q <= idle;
      count_q <= '0;
      error_q <= '0;
      count_q[CNT_M_AXI_ERR] <= b_take && m_axi_bresp[1];
      count_q[CNT_RX_DISCARD] <= skip;
      error_q[ERR_M_AXI] <= b_take && m_axi_bresp[1];
      error_q[ERR_LINK_DOWN] <= skip;
    end
  end

  assign status.ib_posted_lines = lines_q;
  assign status.ib_write_idle = idle_q;
  assign ev.count = count_q;
  assign ev.error = error_q;
  assign ev.log_valid = 1'b0;
  assign ev.log_class = '0;
  assign ev.log_hdr = '0;

endmodule
