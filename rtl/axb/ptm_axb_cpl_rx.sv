// Completion receive for outbound reads. Each MRd takes a tag from the free list and a request
// slot that counts the buffer lines its completions have filled and the lines the ordering gate
// has released. A completion is checked against its request at sop, rotated into whole lines as
// it streams in, and accepted or refused at eop. R returns the bursts in AR order.
module ptm_axb_cpl_rx
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    ptm_axb_cfg_if.unit      cfg,
    ptm_axb_event_if.unit    ev,
    ptm_axb_status_if.cpl_rx status,
    ptm_axb_order_if.reader  order,
    ptm_axb_rdreq_if.cpl_rx  rdreq,
    ptm_axb_rxc_if.cpl_rx    rxc
);

  localparam int SLOTS = TAGS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PART_W = 5;
  localparam int COUNT_W = CPL_LINE_W + 1;
  localparam int HALF_LINES = CPL_LINES / 2;
  localparam int HALF_W = CPL_LINE_W - 1;
  localparam int DW_W = $clog2(DW_PER_BEAT);
  localparam int BEAT_COUNT_W = 8;
  localparam int PENDING_W = TAG_W + 2;

  logic link_live;

  assign link_live = cfg.link_up && !cfg.link_drop;

  // ------------------------------------------------------------------------------------------
  // tags

  logic              tag_take;
  logic              tag_head_valid;
  logic [ TAG_W-1:0] tag_head;
  logic              retire;
  logic [ TAG_W-1:0] retire_tag;
  logic [  TAGS-1:0] outstanding;
  logic [  TAGS-1:0] quarantined;
  logic [  TAGS-1:0] expire;
  logic [SLOT_W-1:0] tag_slot       [TAGS];
  logic [SLOT_W-1:0] tail_slot;

  ptm_axb_cpl_tags #(
      .SLOT_W(SLOT_W)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .cpl_timeout      (cfg.cpl_timeout),
      .cpl_timeout_write(cfg.cpl_timeout_write),
      .link_drop        (cfg.link_drop),
      .head_valid       (tag_head_valid),
      .head_tag         (tag_head),
      .take             (tag_take),
      .take_slot        (tail_slot),
      .np_sent          (rdreq.np_sent),
      .np_sent_tag      (rdreq.np_sent_tag),
      .retire           (retire),
      .retire_tag       (retire_tag),
      .outstanding      (outstanding),
      .quarantined      (quarantined),
      .expire           (expire),
      .tag_slot         (tag_slot)
  );

  // ------------------------------------------------------------------------------------------
  // space

  logic                  ar_accept;
  logic [   COUNT_W-1:0] ar_lines;
  logic [   COUNT_W-1:0] mrd_lines;
  logic [   COUNT_W-1:0] free_lines;
  logic [CPL_LINE_W-1:0] space_base;
  logic [   COUNT_W-1:0] unregistered;
  logic [   COUNT_W-1:0] orphan_lines;
  logic                  orphan_push;
  logic                  slots_full;
  logic                  line_free;

  assign ar_accept = rdreq.ar_valid && rdreq.ar_ready;
  assign ar_lines = ar_accept ? COUNT_W'(rdreq.ar.lines) : '0;
  assign mrd_lines = COUNT_W'((14'(rdreq.mrd.addr[4:0]) + 14'(rdreq.mrd.bytes) + 14'd31) >> 5);

  // An MRd takes the head tag and the tail slot. While orphan lines wait for their slot no MRd
  // registers, so the slots stay in line order.
  assign rdreq.tag_valid = rst_n && link_live && tag_head_valid && !slots_full
      && (orphan_lines == '0);
  assign rdreq.tag = tag_head;
  assign tag_take = rdreq.mrd_valid && rdreq.tag_valid;
  assign orphan_push = (orphan_lines != '0) && !slots_full;

  // Lines reserved while the link is down, or by a burst whose splitting stopped at a drop,
  // never get an MRd. They become orphans, answered SLVERR through a slot of their own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_lines   <= COUNT_W'(CPL_LINES);
      space_base   <= '0;
      unregistered <= '0;
      orphan_lines <= '0;
    end else begin
      free_lines <= free_lines - ar_lines + COUNT_W'(line_free);
      space_base <= space_base + CPL_LINE_W'(ar_lines);
      if (!link_live) begin
        unregistered <= '0;
        orphan_lines <= (orphan_push ? '0 : orphan_lines) + unregistered + ar_lines;
      end else begin
        unregistered <= unregistered + ar_lines - (tag_take ? mrd_lines : '0);
        if (orphan_push) orphan_lines <= '0;
      end
    end
  end

  assign rdreq.space_base  = space_base;
  assign rdreq.space_avail = free_lines;

  // ------------------------------------------------------------------------------------------
  // request slots

  logic [       SLOTS-1:0] live;
  logic [      SLOT_W-1:0] look_slot;
  logic [     COUNT_W-1:0] look_lines;
  logic [      PART_W-1:0] look_accepted;
  logic [  CPL_LINE_W-1:0] look_next_line;
  logic [             6:0] look_next_addr;
  logic [BYTE_COUNT_W-1:0] look_remaining;

  logic                    fill;
  logic                    fail;
  logic [      SLOT_W-1:0] done_slot;
  logic [      PART_W-1:0] done_end;
  logic                    done_final;
  logic                    done_ro;
  logic [       SEQ_W-1:0] done_seq;
  logic [  CPL_LINE_W-1:0] done_next_line;
  logic [             6:0] done_next_addr;
  logic [BYTE_COUNT_W-1:0] done_remaining;
  logic [             1:0] done_resp;

  logic                    head_valid;
  logic [     COUNT_W-1:0] head_lines;
  logic [      PART_W-1:0] head_released;
  logic [      PART_W-1:0] head_accepted;
  logic                    head_err_valid;
  logic [             1:0] head_err_resp;
  logic                    head_killed;
  logic                    head_pop;

  ptm_axb_cpl_slots #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .PART_W (PART_W),
      .COUNT_W(COUNT_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_drop     (cfg.link_drop),
      .posted_done   (order.posted_done),
      .expire        (expire),
      .full          (slots_full),
      .tail_slot     (tail_slot),
      .push          (tag_take),
      .push_orphan   (orphan_push),
      .push_tag      (tag_head),
      .push_line     (rdreq.mrd.line),
      .push_addr     (rdreq.mrd.addr[6:0]),
      .push_remaining(rdreq.mrd.bytes),
      .push_lines    (orphan_push ? orphan_lines : mrd_lines),
      .look_slot     (look_slot),
      .look_lines    (look_lines),
      .look_accepted (look_accepted),
      .look_next_line(look_next_line),
      .look_next_addr(look_next_addr),
      .look_remaining(look_remaining),
      .fill          (fill),
      .fill_slot     (done_slot),
      .fill_end      (done_end),
      .fill_final    (done_final),
      .fill_ro       (done_ro),
      .fill_seq      (done_seq),
      .fill_next_line(done_next_line),
      .fill_next_addr(done_next_addr),
      .fill_remaining(done_remaining),
      .fail          (fail),
      .fail_slot     (done_slot),
      .fail_resp     (done_resp),
      .head_valid    (head_valid),
      .head_lines    (head_lines),
      .head_released (head_released),
      .head_accepted (head_accepted),
      .head_err_valid(head_err_valid),
      .head_err_resp (head_err_resp),
      .head_killed   (head_killed),
      .pop           (head_pop),
      .live          (live)
  );

  // ------------------------------------------------------------------------------------------
  // completion header checks at sop

  logic [             7:0] hdr_tag_field;
  logic [             2:0] hdr_status;
  logic [             9:0] length_field;
  logic [            11:0] hdr_byte_count;
  logic [             6:0] hdr_lower_address;
  logic [       TAG_W-1:0] hdr_tag;
  logic [            10:0] length_dw;
  logic [            11:0] final_dws;
  logic                    tag_ok;
  logic                    unexpected;
  logic                    status_bad;
  logic                    is_final;
  logic                    on_grid;
  logic                    malformed;
  logic                    good;
  logic [             2:0] offset;
  logic [BEAT_COUNT_W-1:0] beats;
  logic [             3:0] last_dws;
  logic                    spill;
  logic [      PART_W-1:0] new_lines;
  logic [      PART_W-1:0] new_end;
  logic [  CPL_LINE_W-1:0] new_next_line;
  logic [             6:0] new_next_addr;
  logic [BYTE_COUNT_W-1:0] new_remaining;
  logic                    id_ok;
  logic                    locked;
  logic                    has_data;

  assign hdr_tag_field = rxc.hdr[H_CPL_TAG_LSB+:8];
  assign hdr_status = rxc.hdr[H_STATUS_LSB+:3];
  assign length_field = rxc.hdr[H_LEN_LSB+:10];
  assign hdr_byte_count = rxc.hdr[H_BYTE_COUNT_LSB+:12];
  assign hdr_lower_address = rxc.hdr[H_LOWER_ADDR_LSB+:7];
  assign hdr_tag = hdr_tag_field[TAG_W-1:0];
  assign look_slot = tag_slot[hdr_tag];
  assign tag_ok = (hdr_tag_field[7:TAG_W] == '0) && outstanding[hdr_tag];
  assign id_ok = (rxc.hdr[H_CPL_REQ_ID_LSB+:16] == cfg.requester_id);
  assign locked = (rxc.hdr[H_TYPE_LSB+:5] == TYPE_CPL_LOCK);
  assign has_data = rxc.hdr[H_FMT_LSB+1];
  assign unexpected = !tag_ok || !id_ok || locked;
  assign status_bad = (hdr_status != CPL_SC);

  // Length is either every DW the request still expects, or fewer that end on a 64-byte line
  assign length_dw = (length_field == '0) ? 11'd1024 : {1'b0, length_field};
  assign final_dws = 12'((15'(look_next_addr[1:0]) + 15'(look_remaining) + 15'd3) >> 2);
  assign is_final = ({1'b0, length_dw} == final_dws);
  assign on_grid = ((look_next_addr[5:2] + length_dw[3:0]) == 4'd0);
  assign malformed = !has_data || (hdr_lower_address != look_next_addr)
      || ({hdr_byte_count == '0, hdr_byte_count} != look_remaining)
      || !(is_final || (({1'b0, length_dw} < final_dws) && on_grid));
  assign good = !unexpected && !status_bad && !malformed;

  // write geometry
  assign offset = look_next_addr[4:2];
  assign beats = BEAT_COUNT_W'((length_dw + 11'd7) >> 3);
  assign last_dws = (length_dw[2:0] == '0) ? 4'd8 : {1'b0, length_dw[2:0]};
  assign spill = ({1'b0, offset} + last_dws) > 4'd8;
  assign new_lines = is_final ? PART_W'(look_lines - COUNT_W'(look_accepted))
      : PART_W'((11'(offset) + length_dw) >> 3);

  // request state after this completion
  assign new_end = look_accepted + new_lines;
  assign new_next_line = look_next_line + CPL_LINE_W'(new_lines);
  assign new_next_addr = {look_next_addr[6:2] + length_dw[4:0], 2'b00};
  assign new_remaining = look_remaining
      - BYTE_COUNT_W'({length_dw, 2'b00} - 13'(look_next_addr[1:0]));

  // ------------------------------------------------------------------------------------------
  // completion in progress

  logic                    beat_in;
  logic                    start;
  logic                    more;
  logic                    finish;

  logic                    cpl_active;
  logic [       HDR_W-1:0] cpl_hdr;
  logic [      SLOT_W-1:0] cpl_slot;
  logic [       TAG_W-1:0] cpl_tag;
  logic                    cpl_unexpected;
  logic                    cpl_status_bad;
  logic                    cpl_malformed;
  logic                    cpl_good;
  logic                    cpl_poison;
  logic                    cpl_final;
  logic                    cpl_ro;
  logic [       SEQ_W-1:0] cpl_seq;
  logic [      PART_W-1:0] cpl_accepted;
  logic [      PART_W-1:0] cpl_end;
  logic [  CPL_LINE_W-1:0] cpl_next_line;
  logic [             6:0] cpl_next_addr;
  logic [BYTE_COUNT_W-1:0] cpl_remaining;
  logic [             2:0] cpl_offset;
  logic [BEAT_COUNT_W-1:0] cpl_beats;
  logic                    cpl_spill;
  logic [  CPL_LINE_W-1:0] cpl_line;
  logic [BEAT_COUNT_W-1:0] cpl_beat;

  assign beat_in = rxc.valid && link_live;
  assign start = beat_in && rxc.sop;
  assign more = beat_in && !rxc.sop && cpl_active;
  assign finish = (start || more) && rxc.eop;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_live) begin
      cpl_active <= 1'b0;
    end else if (start) begin
      cpl_active <= !rxc.eop;
    end else if (finish) begin
      cpl_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cpl_hdr <= rxc.hdr;
      cpl_slot <= look_slot;
      cpl_tag <= hdr_tag;
      cpl_unexpected <= unexpected;
      cpl_status_bad <= status_bad;
      cpl_malformed <= malformed;
      cpl_good <= good;
      cpl_poison <= rxc.hdr[H_EP_BIT];
      cpl_final <= is_final;
      cpl_ro <= rxc.hdr[H_RO_BIT];
      cpl_seq <= rxc.posted_seq;
      cpl_accepted <= look_accepted;
      cpl_end <= new_end;
      cpl_next_line <= new_next_line;
      cpl_next_addr <= new_next_addr;
      cpl_remaining <= new_remaining;
      cpl_offset <= offset;
      cpl_beats <= beats;
      cpl_spill <= spill;
      cpl_line <= look_next_line + 1'b1;
      cpl_beat <= 8'd1;
    end else if (more) begin
      cpl_line <= cpl_line + 1'b1;
      if (cpl_beat != '1) cpl_beat <= cpl_beat + 1'b1;
    end
  end

  // this beat, from the header at sop and from the registers after it
  logic [       HDR_W-1:0] cur_hdr;
  logic [      SLOT_W-1:0] cur_slot;
  logic [       TAG_W-1:0] cur_tag;
  logic                    cur_unexpected;
  logic                    cur_status_bad;
  logic                    cur_malformed;
  logic                    cur_good;
  logic                    cur_poison;
  logic                    cur_final;
  logic                    cur_ro;
  logic [       SEQ_W-1:0] cur_seq;
  logic [             2:0] cur_offset;
  logic [BEAT_COUNT_W-1:0] cur_beats;
  logic                    cur_spill;
  logic [  CPL_LINE_W-1:0] cur_line;
  logic [BEAT_COUNT_W-1:0] cur_beat;
  logic                    cur_live;

  assign cur_hdr = start ? rxc.hdr : cpl_hdr;
  assign cur_slot = start ? look_slot : cpl_slot;
  assign cur_tag = start ? hdr_tag : cpl_tag;
  assign cur_unexpected = start ? unexpected : cpl_unexpected;
  assign cur_status_bad = start ? status_bad : cpl_status_bad;
  assign cur_malformed = start ? malformed : cpl_malformed;
  assign cur_good = start ? good : cpl_good;
  assign cur_poison = start ? rxc.hdr[H_EP_BIT] : cpl_poison;
  assign cur_final = start ? is_final : cpl_final;
  assign cur_ro = start ? rxc.hdr[H_RO_BIT] : cpl_ro;
  assign cur_seq = start ? rxc.posted_seq : cpl_seq;
  assign cur_offset = start ? offset : cpl_offset;
  assign cur_beats = start ? beats : cpl_beats;
  assign cur_spill = start ? spill : cpl_spill;
  assign cur_line = start ? look_next_line : cpl_line;
  assign cur_beat = start ? '0 : cpl_beat;
  assign cur_live = live[cur_slot];

  // ------------------------------------------------------------------------------------------
  // realign into lines

  // The payload is rotated up by the first byte's DW offset. A line takes its lanes below the
  // offset from the beat before (carry) and the rest from this beat. A final completion can
  // end one line past its last beat, and that line is the rotated beat itself, written to the
  // other half of the buffer in the same cycle.
  logic [    DATA_W-1:0] rotated;
  logic [    DATA_W-1:0] carry;
  logic [    DATA_W-1:0] main_data;
  logic                  writing;
  logic                  main_write;
  logic                  spill_write;
  logic [CPL_LINE_W-1:0] spill_line;

  always_comb begin
    for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
      logic [DW_W-1:0] source;
      source = DW_W'(unsigned'(lane)) - cur_offset;
      rotated[lane*32+:32] = rxc.data[source*32+:32];
      main_data[lane*32+:32] = (lane < int'(cur_offset)) ? carry[lane*32+:32]
          : rotated[lane*32+:32];
    end
  end

  always_ff @(posedge clk) begin
    if (start || more) carry <= rotated;
  end

  assign writing = (start || more) && cur_good && cur_live && !expire[cur_tag];
  assign main_write = writing && (cur_beat < cur_beats);
  assign spill_write = writing && cur_spill && (cur_beat == cur_beats - 1'b1);
  assign spill_line = cur_line + 1'b1;

  // completion buffer: even and odd lines, so a main line and a spill line write together
  logic                  read_half;
  logic                  read_half_q;
  logic                  rd_valid;
  logic                  rd_ready;
  logic [CPL_LINE_W-1:0] rd_line;
  logic [    DATA_W-1:0] rd_data;
  logic [    DATA_W-1:0] half_rd_data  [2];
  logic [           1:0] half_rd_ready;

  assign read_half = rd_line[0];

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic              wr_valid;
    logic [HALF_W-1:0] wr_index;
    logic [DATA_W-1:0] wr_data;
    logic              main_here;

    assign main_here = (cur_line[0] == 1'(h));
    assign wr_valid  = main_here ? main_write : spill_write;
    assign wr_index  = main_here ? cur_line[CPL_LINE_W-1:1] : spill_line[CPL_LINE_W-1:1];
    assign wr_data   = main_here ? main_data : rotated;

    ptm_axb_linebuf #(
        .LINES(HALF_LINES),
        .WIDTH(DATA_W)
    ) u_buffer (
        .clk     (clk),
        .rst_n   (rst_n),
        .wr_valid(wr_valid),
        .wr_line (wr_index),
        .wr_data (wr_data),
        .rd_valid(rd_valid && (read_half == 1'(h))),
        .rd_ready(half_rd_ready[h]),
        .rd_line (rd_line[CPL_LINE_W-1:1]),
        .rd_data (half_rd_data[h])
    );
  end

  assign rd_ready = half_rd_ready[read_half];

  always_ff @(posedge clk) begin
    if (rd_valid && rd_ready) read_half_q <= read_half;
  end

  assign rd_data = half_rd_data[read_half_q];

  // poisoned lines answer SLVERR
  logic [CPL_LINES-1:0] poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison <= '0;
    end else begin
      if (main_write) poison[cur_line] <= cur_poison;
      if (spill_write) poison[spill_line] <= cur_poison;
    end
  end

  // ------------------------------------------------------------------------------------------
  // outcome at eop

  // A timeout at the edge of the eop wins, so the completion is unexpected and never fills.
  logic fin_unexpected;
  logic fin_status;
  logic fin_malformed;
  logic fin_good;
  logic fin_poisoned;

  assign fin_unexpected = finish && (cur_unexpected || !cur_live || expire[cur_tag]);
  assign fin_status = finish && !fin_unexpected && cur_status_bad;
  assign fin_malformed = finish && !fin_unexpected && !cur_status_bad
      && (cur_malformed || !rxc.length_ok);
  assign fin_good = finish && !fin_unexpected && !cur_status_bad && !cur_malformed && rxc.length_ok;
  assign fin_poisoned = fin_good && cur_poison;

  assign fill = fin_good;
  assign fail = fin_status;
  assign retire = fin_status || (fin_good && cur_final);
  assign retire_tag = cur_tag;
  assign done_slot = cur_slot;
  assign done_final = cur_final;
  assign done_ro = cur_ro;
  assign done_seq = cur_seq;
  assign done_resp = (cur_hdr[H_STATUS_LSB+:3] == CPL_UR) ? AXI_DECERR : AXI_SLVERR;

  // from the header at sop, or from the registers
  logic [PART_W-1:0] fill_accepted;

  assign fill_accepted = start ? look_accepted : cpl_accepted;
  assign done_end = start ? new_end : cpl_end;
  assign done_next_line = start ? new_next_line : cpl_next_line;
  assign done_next_addr = start ? new_next_addr : cpl_next_addr;
  assign done_remaining = start ? new_remaining : cpl_remaining;

  // ------------------------------------------------------------------------------------------
  // R

  logic issue;
  logic issue_released;

  ptm_axb_cpl_rd #(
      .AXI_ID_W(AXI_ID_W),
      .PART_W  (PART_W),
      .COUNT_W (COUNT_W)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .ar_valid      (rdreq.ar_valid),
      .ar_ready      (rdreq.ar_ready),
      .ar            (rdreq.ar),
      .head_valid    (head_valid),
      .head_lines    (head_lines),
      .head_released (head_released),
      .head_accepted (head_accepted),
      .head_err_valid(head_err_valid),
      .head_err_resp (head_err_resp),
      .head_killed   (head_killed),
      .head_pop      (head_pop),
      .line          (rd_line),
      .line_poison   (poison[rd_line]),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_data       (rd_data),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .line_free     (line_free),
      .issue         (issue),
      .issue_released(issue_released)
  );

  // ------------------------------------------------------------------------------------------
  // events

  // Timeouts at one tick count one a cycle.
  logic [PENDING_W-1:0] timeouts_pending;
  logic [PENDING_W-1:0] expired_now;

  always_comb begin
    expired_now = '0;
    for (int t = 0; t < TAGS; t++) expired_now = expired_now + PENDING_W'(expire[t]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeouts_pending <= '0;
    end else begin
      timeouts_pending <= timeouts_pending + expired_now - PENDING_W'(timeouts_pending != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.count     <= '0;
      ev.error     <= '0;
      ev.log_valid <= 1'b0;
      ev.log_class <= '0;
      ev.log_hdr   <= '0;
    end else begin
      ev.count <= '0;
      ev.count[CNT_UNEXPECTED_CPL] <= fin_unexpected;
      ev.count[CNT_RX_UR] <= fin_status && (done_resp == AXI_DECERR);
      ev.count[CNT_RX_CA] <= fin_status && (done_resp == AXI_SLVERR);
      ev.count[CNT_MALFORMED] <= fin_malformed;
      ev.count[CNT_POISONED] <= fin_poisoned;
      ev.count[CNT_CPL_TIMEOUT] <= (timeouts_pending != '0);
      ev.error <= '0;
      ev.error[ERR_UNEXPECTED_CPL] <= fin_unexpected;
      ev.error[ERR_CPL_STATUS] <= fin_status;
      ev.error[ERR_MALFORMED] <= fin_malformed;
      ev.error[ERR_POISONED] <= fin_poisoned;
      ev.error[ERR_CPL_TIMEOUT] <= (expire != '0);
      ev.log_valid <= fin_unexpected || fin_status || fin_malformed || fin_poisoned;
      if (fin_unexpected) ev.log_class <= ERR_W'(ERR_UNEXPECTED_CPL);
      else if (fin_status) ev.log_class <= ERR_W'(ERR_CPL_STATUS);
      else if (fin_malformed) ev.log_class <= ERR_W'(ERR_MALFORMED);
      else ev.log_class <= ERR_W'(ERR_POISONED);
      ev.log_hdr <= cur_hdr;
    end
  end

  // ------------------------------------------------------------------------------------------
  // status

  logic [5:0] outstanding_count;
  logic [5:0] quarantined_count;

  always_comb begin
    outstanding_count = '0;
    quarantined_count = '0;
    for (int t = 0; t < TAGS; t++) begin
      outstanding_count = outstanding_count + 6'(outstanding[t]);
      quarantined_count = quarantined_count + 6'(quarantined[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status.tags_outstanding <= '0;
      status.tags_quarantined <= '0;
      status.cpl_lines <= '0;
    end else begin
      status.tags_outstanding <= outstanding_count;
      status.tags_quarantined <= quarantined_count;
      status.cpl_lines <= COUNT_W'(CPL_LINES) - free_lines;
    end
  end

endmodule
