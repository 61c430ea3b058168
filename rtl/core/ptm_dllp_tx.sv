// DLLP transmit store. We collect each DLLP from lp_dllp, check and classify it, and keep it in
// the slot its table row names until the last transmit stage picks it, oldest first.
// Each slot also tracks how long its DLLP has waited, and when the oldest one has waited the
// refresh period we ask the protocol layer for an NIO flit until a flit carries a DLLP.
module ptm_dllp_tx
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    ptm_ctrl_if.unit         ctrl,
    ptm_event_if.dllp_tx_src ev,
    ptm_pick_if.store        pick,

    input  logic              fdi_lp_dllp_valid,
    input  logic [DLLP_W-1:0] fdi_lp_dllp,
    input  logic              fdi_lp_dllp_ofc,
    output logic              fdi_pl_nio_req
);

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int BEAT_CNT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  if (DLLP_W != 16 && DLLP_W != 32) begin : g_width_check
    $error("DLLP_W must be 16 or 32");
  end

  logic                             flush;

  logic            [BEAT_CNT_W-1:0] beat_count;
  logic                             first_beat;
  logic                             last_beat;
  logic            [ DLLP_BITS-1:0] word;
  logic                             word_valid;
  logic                             word_ofc;
  logic                             word_ofc_bad;
  logic                             word_live;

  ptm_cls_result_t                  cls;
  logic                             word_zero;
  logic                             word_bit31;
  logic                             drop_ofc_change;
  logic                             drop_zero;
  logic                             drop_ofc_bit31;
  logic                             drop_unclassified;
  logic                             accept;

  logic                             stored;
  logic                             replaced;
  logic                             refused;
  logic                             head_avail;
  logic            [    SLOT_W-1:0] head_slot;
  logic                             pop;

  logic            [   TIMER_W-1:0] slot_age          [SLOTS];
  logic                             refresh_on;
  logic                             head_expired;
  logic                             nio_req;
  logic                             nio_req_next;
  ptm_dllp_tx_ev_t                  events;

  assign flush = (ctrl.state == LINK_RESET);

  // lp_dllp deserializer
  assign first_beat = (beat_count == '0);
  assign last_beat = (beat_count == BEAT_CNT_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_count   <= '0;
      word_valid   <= 1'b0;
      word_ofc     <= 1'b0;
      word_ofc_bad <= 1'b0;
    end else begin
      word_valid <= fdi_lp_dllp_valid && last_beat;
      if (fdi_lp_dllp_valid) begin
        beat_count <= last_beat ? '0 : beat_count + 1'b1;
        if (first_beat) begin
          word_ofc     <= fdi_lp_dllp_ofc;
          word_ofc_bad <= 1'b0;
        end else if (fdi_lp_dllp_ofc != word_ofc) begin
          word_ofc_bad <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fdi_lp_dllp_valid) word[beat_count*DLLP_W+:DLLP_W] <= fdi_lp_dllp;
  end

  // checks and classification
  ptm_dllp_classify u_classify (
      .byte0     (word[7:0]),
      .ofc       (word_ofc),
      .table_rows(ctrl.cls),
      .result    (cls)
  );

  // An Optimized_Update_FC with bit 31 set would read as a Flit_Marker at the far end.
  assign word_zero = (word == '0);
  assign word_bit31 = word_ofc && word[MARKER_BIT];

  assign word_live = word_valid && !flush;
  assign drop_ofc_change = word_live && word_ofc_bad;
  assign drop_zero = word_live && !word_ofc_bad && word_zero;
  assign drop_ofc_bit31 = word_live && !word_ofc_bad && !word_zero && word_bit31;
  assign drop_unclassified = word_live && !word_ofc_bad && !word_zero && !word_bit31 && !cls.hit;
  assign accept = word_live && !word_ofc_bad && !word_zero && !word_bit31 && cls.hit;

  // slots and pick port
  ptm_dllp_slots u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .accept        (accept),
      .accept_slot   (cls.slot),
      .accept_replace(cls.replace),
      .accept_dllp   (word),
      .accept_ofc    (word_ofc),
      .take          (pick.pick),
      .head_avail    (head_avail),
      .head_slot     (head_slot),
      .head_dllp     (pick.dllp),
      .head_ofc      (pick.ofc),
      .stored        (stored),
      .replaced      (replaced),
      .refused       (refused)
  );

  assign pick.avail = head_avail;
  assign pop = pick.pick && head_avail;

  // waiting time per slot
  // A slot reads 1 in its first waiting cycle, and a replacement keeps the age of the DLLP it
  // overwrites because the slot has been waiting since then.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int s = 0; s < SLOTS; s++) slot_age[s] <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (stored && (cls.slot == SLOT_W'(s))) slot_age[s] <= TIMER_W'(1);
        else if (slot_age[s] != '1) slot_age[s] <= slot_age[s] + 1'b1;
      end
    end
  end

  // refresh request
  // REFRESH of 0 turns the request off, also one already raised.
  assign refresh_on   = ctrl.cfg.refresh != '0;
  assign head_expired = head_avail && (slot_age[head_slot] >= ctrl.cfg.refresh);
  assign nio_req_next = refresh_on && !pop && (nio_req || head_expired);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) nio_req <= 1'b0;
    else nio_req <= nio_req_next;
  end

  assign fdi_pl_nio_req = nio_req;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.dllp_in           <= word_live;
      events.dllp_sent         <= pop;
      events.replaced          <= replaced;
      events.drop_noreplace    <= refused;
      events.drop_unclassified <= drop_unclassified;
      events.drop_zero         <= drop_zero;
      events.drop_ofc_bit31    <= drop_ofc_bit31;
      events.drop_ofc_change   <= drop_ofc_change;
      events.nio_req           <= nio_req_next && !nio_req && !flush;
    end
  end

  assign ev.dllp_tx = events;

endmodule
