// DLP receive. Every CRC-good flit from the RDI receive unit has its DLP parsed, and each DLLP or
// Optimized_Update_FC is classified into one of sixteen holds, which a serializer sends on
// pl_dllp oldest first with no gap between DLLPs. Accepted flits go to the protocol layer one
// cycle later with the adapter's own fields cleared.
module ptm_dlp_rx
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit        ctrl,
    ptm_event_if.dlp_rx_src ev,
    ptm_rxflit_if.dst       in,

    output logic              fdi_pl_valid,
    output logic [BEAT_W-1:0] fdi_pl_data,
    output logic              fdi_pl_dllp_valid,
    output logic [DLLP_W-1:0] fdi_pl_dllp,
    output logic              fdi_pl_dllp_ofc
);

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int BEAT_CNT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int BYTE_W = 8;
  localparam int FLAG_BIT = BYTE_W * HDR_BYTE + HDR_DLP_FLAG_BIT;
  localparam int DLP_MARKER_BIT = B1_DLP_LSB + MARKER_BIT;
  localparam int LO_MARKER_BIT = B1_LO_MARKER_LSB + MARKER_BIT;
  localparam int CRC_W = 32;

  // ack type, reserved bit and flit kind sit below the DLP flag
  localparam int HDR_OWN_W = HDR_DLP_FLAG_BIT;

  if (DLLP_W != 16 && DLLP_W != 32) begin : g_width_check
    $error("DLLP_W must be 16 or 32");
  end

  logic                             flush;

  logic                             beat0;
  logic                             beat1;
  logic                             flag;
  logic            [ DLLP_BITS-1:0] dlp;
  logic                             dlp_zero;
  logic                             std_marker;
  logic                             marker_delivered;
  logic            [    BEAT_W-1:0] beat0_clean;
  logic            [    BEAT_W-1:0] beat1_clean;
  logic                             deliver_beat;
  logic                             out_valid;
  logic                             out_beat;
  logic            [    BEAT_W-1:0] out_data;
  logic                             flag_keep;

  logic                             cand_valid;
  logic            [ DLLP_BITS-1:0] cand_dllp;
  logic                             cand_ofc;
  ptm_cls_result_t                  cls;
  logic                             accept;

  logic                             replaced;
  logic                             refused;
  logic                             head_avail;
  logic            [ DLLP_BITS-1:0] head_dllp;
  logic                             head_ofc;

  // The holds report fills and the head slot number, which only the transmit store uses.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             stored;
  logic            [    SLOT_W-1:0] head_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                             ser_valid;
  logic            [ DLLP_BITS-1:0] ser_word;
  logic                             ser_ofc;
  logic            [BEAT_CNT_W-1:0] ser_beat;
  logic                             ser_last;
  logic            [ DLLP_BITS-1:0] ser_shifted;
  logic                             take;

  ptm_dlp_rx_ev_t                   events;

  assign flush = (ctrl.state == LINK_RESET);

  // DLP fields
  assign beat0 = in.valid && !in.beat;
  assign beat1 = in.valid && in.beat;
  assign dlp = in.data[B1_DLP_LSB+:DLLP_BITS];
  assign dlp_zero = (dlp == '0);
  assign std_marker = flag && in.data[DLP_MARKER_BIT] && !ctrl.mode_lo;

  assign marker_delivered = beat1 && deliver_beat &&
      (ctrl.mode_lo ? in.data[LO_MARKER_BIT] : std_marker);

  always_ff @(posedge clk) begin
    if (beat0) flag <= in.data[FLAG_BIT];
  end

  // field cleanup
  always_comb begin
    beat0_clean = in.data;
    beat0_clean[BYTE_W*HDR_BYTE+:HDR_OWN_W] = '0;
    beat0_clean[B0_SEQ_LSB+:BYTE_W] = '0;
    beat0_clean[B0_ACK_LSB+:BYTE_W] = '0;

    beat1_clean = in.data;
    beat1_clean[B1_CRC_LSB+:CRC_W] = '0;
    if (!std_marker) beat1_clean[B1_DLP_LSB+:DLLP_BITS] = '0;
  end

  // flit delivery
  // RDI receive has already cut on the link state, so a flit marked for delivery goes out whole
  // even when it arrives in the first Reset cycles.
  assign deliver_beat = in.valid && in.deliver;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_beat  <= 1'b0;
    end else begin
      out_valid <= deliver_beat;
      out_beat  <= in.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver_beat) out_data <= in.beat ? beat1_clean : beat0_clean;
  end

  // Beat 0 leaves while beat 1, which says whether the DLP holds a marker, is on the input.
  // We gate the registered flag with that beat's marker bit so the flag needs no second stage.
  assign flag_keep = out_beat || (in.data[DLP_MARKER_BIT] && !ctrl.mode_lo);

  always_comb begin
    fdi_pl_data = out_data;
    fdi_pl_data[FLAG_BIT] = out_data[FLAG_BIT] && flag_keep;
  end

  assign fdi_pl_valid = out_valid;

  // DLP parse
  always_ff @(posedge clk) begin
    if (!rst_n) cand_valid <= 1'b0;
    else cand_valid <= beat1 && !dlp_zero && !(flag && in.data[DLP_MARKER_BIT]);
  end

  always_ff @(posedge clk) begin
    if (beat1) begin
      cand_dllp <= dlp;
      cand_ofc  <= flag;
    end
  end

  // classification and holds
  ptm_dllp_classify u_classify (
      .byte0     (cand_dllp[7:0]),
      .ofc       (cand_ofc),
      .table_rows(ctrl.cls),
      .result    (cls)
  );

  assign accept = cand_valid && cls.hit;

  ptm_dllp_slots u_holds (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .accept        (accept),
      .accept_slot   (cls.slot),
      .accept_replace(cls.replace),
      .accept_dllp   (cand_dllp),
      .accept_ofc    (cand_ofc),
      .take          (take),
      .head_avail    (head_avail),
      .head_slot     (head_slot),
      .head_dllp     (head_dllp),
      .head_ofc      (head_ofc),
      .stored        (stored),
      .replaced      (replaced),
      .refused       (refused)
  );

  // pl_dllp serializer
  if (BEATS > 1) begin : g_shift
    assign ser_shifted = {{DLLP_W{1'b0}}, ser_word[DLLP_BITS-1:DLLP_W]};
  end else begin : g_no_shift
    assign ser_shifted = '0;
  end

  assign ser_last = (ser_beat == BEAT_CNT_W'(BEATS - 1));
  assign take = head_avail && (!ser_valid || ser_last);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ser_valid <= 1'b0;
      ser_word  <= '0;
      ser_ofc   <= 1'b0;
      ser_beat  <= '0;
    end else if (take) begin
      ser_valid <= 1'b1;
      ser_word  <= head_dllp;
      ser_ofc   <= head_ofc;
      ser_beat  <= '0;
    end else if (ser_valid && !ser_last) begin
      ser_word <= ser_shifted;
      ser_beat <= ser_beat + 1'b1;
    end else begin
      ser_valid <= 1'b0;
      ser_word  <= '0;
      ser_ofc   <= 1'b0;
      ser_beat  <= '0;
    end
  end

  assign fdi_pl_dllp_valid = ser_valid;
  assign fdi_pl_dllp = ser_word[DLLP_W-1:0];
  assign fdi_pl_dllp_ofc = ser_ofc;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.dllp_fwd <= ser_valid && ser_last;
      events.marker_rx <= marker_delivered;
      events.replaced <= replaced;
      events.drop_noreplace <= refused;
      events.drop_unclassified <= cand_valid && !cls.hit;
      events.flag_zero <= beat1 && flag && dlp_zero;
      events.lo_dlp_marker <= beat1 && flag && in.data[DLP_MARKER_BIT] && ctrl.mode_lo;
    end
  end

  assign ev.dlp_rx = events;

endmodule
