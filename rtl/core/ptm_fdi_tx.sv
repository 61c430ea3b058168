// FDI transmit ingress.
// We take beats from the protocol layer while the link is Active, clear the fields that the
// adapter owns and queue the beats in a small flop FIFO for the retry arbiter. The marker
// decision needs both beats, so we make it when beat 1 arrives, keep it in a second FIFO with
// one entry per flit and rewrite the DLP flag of beat 0 from it on the way out.
module ptm_fdi_tx
  import ptm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit        ctrl,
    ptm_event_if.fdi_tx_src ev,
    ptm_ingress_if.src      out,

    input  logic              fdi_lp_valid,
    input  logic [BEAT_W-1:0] fdi_lp_data,
    output logic              fdi_pl_trdy
);

  localparam int FIFO_BEATS = 4;
  localparam int FIFO_FLITS = FIFO_BEATS / 2;
  localparam int LEVEL_W = $clog2(FIFO_BEATS) + 1;
  localparam int INFO_LEVEL_W = $clog2(FIFO_FLITS) + 1;
  localparam int DLP_W = 8 * (CRC_BYTE - DLP_BYTE);
  localparam int CRC_W = 8 * (FLIT_BYTES - CRC_BYTE);

  typedef struct packed {
    logic              beat;
    logic [BEAT_W-1:0] data;
  } beat_entry_t;

  typedef struct packed {logic dlp_fixed;} flit_info_t;

  logic                              active;
  logic                              flush;
  logic                              room_q;
  logic                              accept;
  logic                              beat_q;
  logic                              flag_q;
  logic                              beat1_arriving;

  beat_entry_t                       entry_in;
  beat_entry_t                       head;
  logic                              empty;
  logic                              full;
  logic           [     LEVEL_W-1:0] level;
  logic           [     LEVEL_W-1:0] level_after_push;

  flit_info_t                        arriving;
  flit_info_t                        info_head;
  flit_info_t                        info_now;
  logic                              info_empty;
  logic                              info_full;
  logic           [INFO_LEVEL_W-1:0] info_level;

  logic                              flag_in;
  logic                              dlp_bit31;
  logic                              lo_marker_bit;
  logic                              arriving_marker;
  logic           [     LEVEL_W-1:0] flits_held;
  ptm_fdi_tx_ev_t                    ev_q;
  logic                              unused_fifo_status;

  localparam int FLUSH_W = $bits(ev_q.flush_flits);

  assign active = (ctrl.state == LINK_ACTIVE);
  assign flush = (ctrl.state == LINK_RESET);

  // We gate trdy with rst_n itself, because the room flop only clears at the first edge in
  // reset and no beat may be taken in that cycle.
  assign fdi_pl_trdy = room_q && active && rst_n;
  assign accept = fdi_lp_valid && fdi_pl_trdy;
  assign beat1_arriving = accept && beat_q;

  // Room is judged one cycle ahead without counting pops, so trdy comes from a flop and a
  // beat accepted in the same cycle as the decision always fits.
  assign level_after_push = level + LEVEL_W'(accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= 1'b0;
      beat_q <= 1'b0;
      flag_q <= 1'b0;
    end else if (flush) begin
      room_q <= 1'b1;
      beat_q <= 1'b0;
      flag_q <= 1'b0;
    end else begin
      room_q <= (level_after_push < LEVEL_W'(FIFO_BEATS));
      if (accept) begin
        beat_q <= !beat_q;
        if (!beat_q) flag_q <= flag_in;
      end
    end
  end

  // marker decode at beat 1
  assign flag_in = fdi_lp_data[HDR_DLP_FLAG_BIT];
  assign dlp_bit31 = fdi_lp_data[B1_DLP_LSB+MARKER_BIT];
  assign lo_marker_bit = fdi_lp_data[B1_LO_MARKER_LSB+MARKER_BIT];

  always_comb begin
    arriving.dlp_fixed = !ctrl.mode_lo && flag_q && dlp_bit31;
    arriving_marker = ctrl.mode_lo ? lo_marker_bit : arriving.dlp_fixed;
  end

  // adapter-owned fields
  always_comb begin
    entry_in.beat = beat_q;
    entry_in.data = fdi_lp_data;
    if (!beat_q) begin
      entry_in.data[HDR_NAK_BIT:HDR_KIND_LSB] = '0;
      entry_in.data[B0_SEQ_LSB+:8] = '0;
      entry_in.data[B0_ACK_LSB+:8] = '0;
    end else begin
      entry_in.data[B1_CRC_LSB+:CRC_W] = '0;
      if (!arriving.dlp_fixed) entry_in.data[B1_DLP_LSB+:DLP_W] = '0;
    end
  end

  // beat and flit queues
  ptm_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(FIFO_BEATS)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (accept),
      .push_data(entry_in),
      .pop      (out.pop),
      .pop_data (head),
      .empty    (empty),
      .full     (full),
      .level    (level)
  );

  ptm_fifo #(
      .WIDTH($bits(flit_info_t)),
      .DEPTH(FIFO_FLITS)
  ) u_flit_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (beat1_arriving),
      .push_data(arriving),
      .pop      (out.pop && head.beat),
      .pop_data (info_head),
      .empty    (info_empty),
      .full     (info_full),
      .level    (info_level)
  );

  // head to the arbiter
  assign info_now = info_empty ? arriving : info_head;

  assign out.head_valid = !empty;
  assign out.head_beat = head.beat;
  assign out.flit_ready = !empty && !head.beat && (level > LEVEL_W'(1) || beat1_arriving);
  assign out.dlp_fixed = info_now.dlp_fixed;

  always_comb begin
    out.data = head.data;
    if (!head.beat) out.data[HDR_DLP_FLAG_BIT] = info_now.dlp_fixed;
  end

  assign unused_fifo_status = ^{full, info_full, info_level};

  // events
  assign flits_held = empty ? '0 : (level + LEVEL_W'(!head.beat)) >> 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else begin
      ev_q.flit_in <= beat1_arriving;
      ev_q.marker <= beat1_arriving && arriving_marker;
      ev_q.marker_flag_bad <= beat1_arriving && !ctrl.mode_lo && flag_q && !dlp_bit31;
      ev_q.wrong_mode_flag <= beat1_arriving && ctrl.mode_lo && flag_q;
      ev_q.flush_flits <= flush ? FLUSH_W'(flits_held) : '0;
    end
  end

  assign ev.fdi_tx = ev_q;

endmodule
