// Cover points of the test plan, on the ports of both adapters and testbench state
module ptm_tb_cover
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n            [2],
    input logic              fdi_lp_valid     [2],
    input beat_t             fdi_lp_data      [2],
    input logic              fdi_pl_trdy      [2],
    input logic              fdi_lp_dllp_valid[2],
    input logic [DLLP_W-1:0] fdi_lp_dllp      [2],
    input logic              fdi_lp_dllp_ofc  [2],
    input logic              fdi_pl_nio_req   [2],
    input logic              fdi_pl_valid     [2],
    input logic              fdi_pl_dllp_valid[2],
    input logic [       1:0] fdi_pl_state_sts [2],
    input logic              rdi_lp_valid     [2],
    input beat_t             rdi_lp_data      [2],
    input logic              rdi_pl_trdy      [2],
    input logic              rdi_pl_valid     [2],
    input beat_t             rdi_pl_data      [2],
    input logic [       1:0] rdi_pl_state_sts [2],
    input logic [       1:0] rdi_lp_state_req [2],
    input logic              psel             [2],
    input logic              penable          [2],
    input logic              pwrite           [2],
    input logic [      11:0] paddr            [2],
    input logic              pready           [2],
    input logic              pslverr          [2]
);

  localparam int DLLP_BEATS = DLLP_BITS / DLLP_W;
  // a transfer this recent on RDI counts as traffic in flight
  localparam int IN_FLIGHT_CYCLES = 32;
  // a half flit held on FDI this long counts as a stall between beats
  localparam int BEAT_STALL_CYCLES = 16;
  // the protocol layer counts as idle after this many cycles without a beat
  localparam int FDI_IDLE_CYCLES = 100;
  // a rst_n this recent explains a link Reset
  localparam int RESET_CAUSE_CYCLES = 64;
  localparam int RECOVERY_CYCLES = 3000;

  typedef enum int {
    EV_CRC_BAD,
    EV_CRC_BAD_SEQ_BYTE,
    EV_CRC_BAD_ACK_BYTE,
    EV_RESTART_BEAT,
    EV_ACCEPT_STANDARD_MARKER,
    EV_ACCEPT_LO_MARKER,
    EV_DUPLICATE,
    EV_GBN_FILL,
    EV_SEQ_GAP,
    EV_OUT_OF_WINDOW,
    EV_NOP_SEQ_BAD,
    EV_KIND_RSVD,
    EV_PARTIAL_DROP,
    EV_NOP_DLLP,
    EV_FLAG_ZERO,
    EV_LO_DLP_MARKER,
    EV_RX_UNCLASSIFIED,
    EV_RX_NO_REPLACE_BACK_TO_BACK,
    EV_ACK_BAD,
    EV_NAK_RETIRED,
    EV_NAK_NOOP_IDLE,
    EV_NAK_MID_REPLAY,
    EV_REPLAY_AFTER_FULL_STALL,
    EV_REPLAY_TIMEOUT,
    EV_MARKER_BEFORE_REPLAY,
    EV_SEQ_WRAP,
    EV_SEQ_WRAP_IN_REPLAY,
    EV_HALF_SENT_REWOUND,
    EV_NOP_DURING_BEAT_STALL,
    EV_DLLP_ON_IDLE_NOP,
    EV_FRESH_IN_TWO,
    EV_FRESH_IN_TWO_UNDER_STALL,
    EV_LATENCY_WITH_NOP,
    EV_FDI_MARKER_FLAG_BAD,
    EV_FDI_WRONG_MODE,
    EV_LP_UNCLASSIFIED,
    EV_LP_ZERO,
    EV_LP_OFC_BIT31,
    EV_LP_OFC_CHANGE,
    EV_LP_DROP_NO_REPLACE,
    EV_LP_REPLACED,
    EV_LP_REPLACED_FORMAT,
    EV_FC_REPLACED_IN_REPLAY,
    EV_OFC_ROW_SHARES_SLOT,
    EV_STRADDLE_UNDER_STALL,
    EV_LP_DLLP_CUT,
    EV_PL_DLLP_CUT,
    EV_PL_BACK_TO_BACK,
    EV_NIO_REQUEST,
    EV_RETRAIN_REQUEST,
    EV_RETRAIN_REQUEST_NOP_ONLY,
    EV_SHORT_RESET,
    EV_APB_SLAVE_ERROR,
    EV_APB_UNALIGNED,
    EV_APB_READ_ONLY_WRITE,
    EV_APB_AFTER_RST_N,
    EV_LP_REPLACED_IN_RETRAIN,
    EV_LP_STORED_IN_RETRAIN,
    EV_NIO_IN_RETRAIN,
    EV_ACCEPT_AT_RESET_EDGE,
    EV_ACCEPT_AT_LINK_ERROR_EDGE,
    EV_BAD_DLP_BEFORE_RESET,
    EV_ONE_CYCLE_RESET,
    EV_COUNT
  } event_e;

  // what took the link down last
  typedef enum int {
    DOWN_NONE,
    DOWN_RESET_A,
    DOWN_RESET_B,
    DOWN_LINK_RESET,
    DOWN_LINK_ERROR,
    DOWN_RETRAIN
  } down_e;

  typedef enum int {
    LINK_EV_RESET_A,
    LINK_EV_RESET_B,
    LINK_EV_LINK_RESET,
    LINK_EV_LINK_ERROR,
    LINK_EV_RETRAIN,
    LINK_EV_RETRAIN_RECOVERED,
    LINK_EV_SKEWED_LINK_UP,
    LINK_EV_COUNT
  } link_event_e;

  // one-cycle flags, per side and for the link
  logic [EV_COUNT-1:0] raised[2];
  logic [EV_COUNT-1:0] seen[2];
  logic [LINK_EV_COUNT-1:0] link_seen;
  logic [DOWN_RETRAIN:DOWN_RESET_A] apb_first_active;
  logic [DOWN_RETRAIN:DOWN_RESET_A] fdi_first_active;

  // tracker state, per side
  logic [1:0] state_previous[2];
  logic [1:0] report_previous[2];
  logic rst_previous[2];
  logic [1:0] request_previous[2];
  logic nio_previous[2];
  int since_transfer[2];
  int fdi_idle[2];

  // receive
  bit rx_second[2];
  beat_t rx_beat0[2];
  logic [7:0] rx_expected[2];
  bit nak_pending[2];
  // CRC syndrome of each nonzero error confined to the SEQ byte or the ACK_SEQ byte
  int unsigned byte_syndrome[2][256];
  int rx_last_hold[2];
  longint rx_last_hold_cycle[2];
  // beat 1 edges of the last payload flit taken in sequence and of the last bad DLP
  longint rx_accept_edge[2] = '{-100, -100};
  longint rx_bad_dlp_edge[2] = '{-100, -100};

  // transmit
  bit tx_second[2];
  beat_t tx_beat0[2];
  bit tx_beat0_new[2];
  logic [7:0] tx_sent[2];
  logic [7:0] tx_acked[2];
  int tx_new_count[2];
  bit replaying[2];
  bit replay_held_by_stall[2];
  logic [7:0] replay_last[2];
  bit marker_sent[2][256];
  bit stalled_previous[2];
  longint stall_since[2];

  // FDI transmit
  bit fdi_second[2];
  bit fdi_flag[2];
  int fdi_half_cycles[2];

  // fdi_lp_dllp and the slots as seen from the ports
  int lp_beat[2];
  logic [31:0] lp_value[2];
  bit lp_ofc[2];
  bit lp_ofc_changed[2];
  bit lp_gap[2];
  bit lp_stalled[2];
  bit slot_waiting[2][SLOTS];
  logic [31:0] slot_value[2][SLOTS];
  bit slot_ofc[2][SLOTS];
  longint slot_accept[2][SLOTS];
  int slot_flits[2][SLOTS];
  bit slot_fresh[2][SLOTS];
  bit slot_fresh_stall[2][SLOTS];

  // fdi_pl_dllp
  int pl_beat[2];
  int pl_run[2];

  // testbench measurements
  int timeouts_previous[2];
  longint latency_previous[2];

  // link
  down_e down_cause;
  bit first_active_done[2];
  int since_rst[2];
  int rst_low[2];
  bit rst_in_flight[2];
  bit retrain_requested;
  bit retrain_entered;
  int recovery_left;

  function automatic bit is_fc_code(logic [7:0] code);
    for (int kind = 0; kind < 3; kind++) if (code[7:2] == FC_CODE[kind][7:2]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void went_down(down_e cause);
    down_cause = cause;
    first_active_done = '{1'b0, 1'b0};
  endfunction

  function automatic bit down(logic [1:0] state);
    return state inside {LINK_RESET, LINK_ERROR};
  endfunction

  initial begin
    seen = '{'0, '0};
    link_seen = '0;
    apb_first_active = '0;
    fdi_first_active = '0;
    down_cause = DOWN_NONE;
    for (int side = 0; side < 2; side++) begin
      state_previous[side] = LINK_RESET;
      report_previous[side] = LINK_RESET;
      rst_previous[side] = 1'b0;
      request_previous[side] = LINK_RESET;
      since_transfer[side] = 1 << 30;
      since_rst[side] = 0;
      tx_sent[side] = 8'hFF;
      tx_acked[side] = 8'hFF;
      rx_last_hold[side] = -1;
    end
  end

  // The CRC is affine, so a flit whose error lies in one byte has a syndrome from that byte's
  // table whatever the rest of the flit holds.
  initial begin
    flit_t error;
    int unsigned base;
    error = '0;
    base  = ptm_ref_crc(error, CRC_COVER_BYTES);
    for (int field = 0; field < 2; field++) begin
      for (int value = 1; value < 256; value++) begin
        error = '0;
        error[8*(field == 0 ? SEQ_BYTE : ACK_BYTE)+:8] = 8'(value);
        byte_syndrome[field][value] = ptm_ref_crc(error, CRC_COVER_BYTES) ^ base;
      end
    end
  end

  function automatic bit error_in_byte(flit_t flit, int field);
    int unsigned syndrome = ptm_ref_crc(flit, CRC_COVER_BYTES) ^ flit[8*CRC_BYTE+:32];
    for (int value = 1; value < 256; value++)
      if (byte_syndrome[field][value] == syndrome) return 1'b1;
    return 1'b0;
  endfunction

  // session start: every tracker back to the state after a link Reset
  function automatic void flush(int side);
    rx_second[side] = 1'b0;
    rx_expected[side] = 8'h00;
    nak_pending[side] = 1'b0;
    rx_last_hold[side] = -1;
    tx_second[side] = 1'b0;
    tx_sent[side] = 8'hFF;
    tx_acked[side] = 8'hFF;
    tx_new_count[side] = 0;
    replaying[side] = 1'b0;
    replay_held_by_stall[side] = 1'b0;
    for (int seq = 0; seq < 256; seq++) marker_sent[side][seq] = 1'b0;
    fdi_second[side] = 1'b0;
    lp_beat[side] = 0;
    for (int slot = 0; slot < SLOTS; slot++) slot_waiting[side][slot] = 1'b0;
  endfunction

  // ack fields of a CRC-good payload or NOP flit that arrived at side
  function automatic void take_ack(int side, flit_t flit);
    logic [7:0] ack = flit[8*ACK_BYTE+:8];
    logic [7:0] unacked = tx_sent[side] - tx_acked[side];
    logic [7:0] distance = ack - tx_acked[side];
    if (!flit[HDR_NAK_BIT]) begin
      if (distance <= unacked) tx_acked[side] = ack;
      else raised[side][EV_ACK_BAD] = 1'b1;
    end else if (distance < unacked) begin
      tx_acked[side] = ack;
      if (replaying[side]) raised[side][EV_NAK_MID_REPLAY] = 1'b1;
      // transmit path full: FDI held off and the RDI output register stalled
      if (rdi_lp_valid[side] && !rdi_pl_trdy[side] && fdi_lp_valid[side] && !fdi_pl_trdy[side])
        replay_held_by_stall[side] = 1'b1;
    end else if (distance == unacked) begin
      tx_acked[side] = ack;
      if (unacked == 0) raised[side][EV_NAK_NOOP_IDLE] = 1'b1;
    end else if (distance >= 8'd192) begin
      raised[side][EV_NAK_RETIRED] = 1'b1;
    end else begin
      raised[side][EV_ACK_BAD] = 1'b1;
    end
  endfunction

  // DLP of a CRC-good payload or NOP flit that arrived at side, read with that side's rows
  function automatic void take_dlp(int side, flit_t flit);
    logic flag = flit[HDR_DLP_FLAG_BIT];
    logic [31:0] dlp = flit[8*DLP_BYTE+:32];
    int found;
    if (!flag && dlp == '0) begin
      raised[side][EV_NOP_DLLP] = 1'b1;
      return;
    end
    if (flag && dlp == '0) begin
      raised[side][EV_FLAG_ZERO] = 1'b1;
      rx_bad_dlp_edge[side] = cycle;
      return;
    end
    if (flag && dlp[MARKER_BIT]) begin
      if (mode_active[1-side]) raised[side][EV_LO_DLP_MARKER] = 1'b1;
      return;
    end
    found = ptm_ref_classify(model[side], int'(dlp[7:0]), int'(flag));
    if (found < 0) begin
      raised[side][EV_RX_UNCLASSIFIED] = 1'b1;
      rx_bad_dlp_edge[side] = cycle;
      return;
    end
    if (!found[8] && rx_last_hold[side] == (found & 32'hF) &&
        cycle - rx_last_hold_cycle[side] <= 3)
      raised[side][EV_RX_NO_REPLACE_BACK_TO_BACK] = 1'b1;
    rx_last_hold[side] = found & 32'hF;
    rx_last_hold_cycle[side] = cycle;
  endfunction

  // sequence window of side, as the specification's table sets it out
  function automatic void take_flit(int side, flit_t flit, logic [1:0] state);
    logic [1:0] kind = flit[1:0];
    logic [7:0] distance = flit[8*SEQ_BYTE+:8] - rx_expected[side];
    bit active = state == LINK_ACTIVE;
    if (ptm_ref_crc_ok(flit) == 0) begin
      raised[side][EV_CRC_BAD] = 1'b1;
      if (error_in_byte(flit, 0)) raised[side][EV_CRC_BAD_SEQ_BYTE] = 1'b1;
      if (error_in_byte(flit, 1)) raised[side][EV_CRC_BAD_ACK_BYTE] = 1'b1;
      if (active) nak_pending[side] = 1'b1;
      return;
    end
    if (kind inside {KIND_RSVD2, KIND_RSVD3}) begin
      raised[side][EV_KIND_RSVD] = 1'b1;
      return;
    end
    if (kind == KIND_PAYLOAD) begin
      if (distance == 0) begin
        rx_expected[side]++;
        rx_accept_edge[side] = cycle;
        nak_pending[side] = 1'b0;
        if (flit[HDR_DLP_FLAG_BIT] && flit[8*DLP_BYTE+MARKER_BIT] && !mode_active[1-side])
          raised[side][EV_ACCEPT_STANDARD_MARKER] = 1'b1;
        if (flit[8*LO_MARKER_BYTE+MARKER_BIT] && mode_active[1-side])
          raised[side][EV_ACCEPT_LO_MARKER] = 1'b1;
      end else if (distance >= 8'd192) begin
        raised[side][EV_DUPLICATE] = 1'b1;
      end else if (distance < 8'd64) begin
        if (nak_pending[side]) raised[side][EV_GBN_FILL] = 1'b1;
        else raised[side][EV_SEQ_GAP] = 1'b1;
        if (active) nak_pending[side] = 1'b1;
      end else begin
        raised[side][EV_OUT_OF_WINDOW] = 1'b1;
        if (active) nak_pending[side] = 1'b1;
      end
    end else begin
      if (distance == 8'd255) nak_pending[side] = 1'b0;
      else if (distance < 8'd64) begin
        if (active) nak_pending[side] = 1'b1;
      end else raised[side][EV_NOP_SEQ_BAD] = 1'b1;
    end
    take_ack(side, flit);
    take_dlp(side, flit);
  endfunction

  // beat 0 of a flit leaving side on RDI: new, replayed or NOP
  function automatic void sent_beat0(int side, beat_t beat);
    logic [1:0] kind = beat[1:0];
    logic [7:0] seq = beat[8*SEQ_BYTE+:8];
    tx_beat0_new[side] = 1'b0;
    if (kind != KIND_PAYLOAD) begin
      replaying[side] = 1'b0;
      if (kind == KIND_NOP && fdi_half_cycles[side] > BEAT_STALL_CYCLES)
        raised[side][EV_NOP_DURING_BEAT_STALL] = 1'b1;
      return;
    end
    if (seq == tx_sent[side] + 8'd1) begin
      if (seq == 0 && tx_new_count[side] > 0) raised[side][EV_SEQ_WRAP] = 1'b1;
      tx_sent[side] = seq;
      tx_new_count[side]++;
      tx_beat0_new[side] = 1'b1;
      replaying[side] = 1'b0;
      marker_sent[side][seq] = 1'b0;
      return;
    end
    if (!replaying[side] || seq != replay_last[side] + 8'd1) begin
      if (marker_sent[side][seq-8'd1]) raised[side][EV_MARKER_BEFORE_REPLAY] = 1'b1;
      if (replay_held_by_stall[side]) raised[side][EV_REPLAY_AFTER_FULL_STALL] = 1'b1;
      replay_held_by_stall[side] = 1'b0;
    end else if (seq == 0) begin
      raised[side][EV_SEQ_WRAP_IN_REPLAY] = 1'b1;
    end
    replaying[side] = 1'b1;
    replay_last[side] = seq;
  endfunction

  // whole flit that left side on RDI: its marker and the DLLP it carries
  function automatic void sent_flit(int side, flit_t flit);
    logic flag = flit[HDR_DLP_FLAG_BIT];
    logic [31:0] dlp = flit[8*DLP_BYTE+:32];
    bit standard_marker = flag && dlp[MARKER_BIT] && !mode_active[side];
    bit carried = dlp != '0 && !(flag && dlp[MARKER_BIT]);
    if (tx_beat0_new[side])
      marker_sent[side][flit[8*SEQ_BYTE+:8]] = mode_active[side] ?
          flit[8*LO_MARKER_BYTE+MARKER_BIT] : standard_marker;
    if (!standard_marker)
      for (int slot = 0; slot < SLOTS; slot++)
        if (slot_waiting[side][slot]) slot_flits[side][slot]++;
    if (!carried) return;
    if (flit[1:0] == KIND_NOP && fdi_idle[side] > FDI_IDLE_CYCLES)
      raised[side][EV_DLLP_ON_IDLE_NOP] = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_waiting[side][slot] && slot_value[side][slot] == dlp &&
          slot_ofc[side][slot] == flag) begin
        slot_waiting[side][slot] = 1'b0;
        if (slot_fresh[side][slot] && slot_flits[side][slot] <= 2) begin
          raised[side][EV_FRESH_IN_TWO] = 1'b1;
          if (slot_fresh_stall[side][slot]) raised[side][EV_FRESH_IN_TWO_UNDER_STALL] = 1'b1;
        end
        break;
      end
    end
  endfunction

  // a DLLP whose last beat was sampled on fdi_lp_dllp, checked as the store checks it
  function automatic void offered_dllp(int side);
    logic [31:0] value = lp_value[side];
    bit ofc = lp_ofc[side];
    bit stalled = rdi_lp_valid[side] && !rdi_pl_trdy[side];
    bit store_empty = 1'b1;
    int found;
    int other;
    int slot;
    if (DLLP_BEATS > 1 && lp_gap[side] && lp_stalled[side])
      raised[side][EV_STRADDLE_UNDER_STALL] = 1'b1;
    if (lp_ofc_changed[side]) begin
      raised[side][EV_LP_OFC_CHANGE] = 1'b1;
      return;
    end
    if (value == '0) begin
      raised[side][EV_LP_ZERO] = 1'b1;
      return;
    end
    if (ofc && value[MARKER_BIT]) begin
      raised[side][EV_LP_OFC_BIT31] = 1'b1;
      return;
    end
    found = ptm_ref_classify(model[side], int'(value[7:0]), int'(ofc));
    if (found < 0) begin
      raised[side][EV_LP_UNCLASSIFIED] = 1'b1;
      return;
    end
    other = ptm_ref_classify(model[side], int'(value[7:0]), int'(!ofc));
    if (ofc && other >= 0 && (other & 32'hF) == (found & 32'hF))
      raised[side][EV_OFC_ROW_SHARES_SLOT] = 1'b1;
    slot = found & 32'hF;
    for (int s = 0; s < SLOTS; s++) if (slot_waiting[side][s]) store_empty = 1'b0;
    if (slot_waiting[side][slot]) begin
      if (found[8]) begin
        raised[side][EV_LP_REPLACED] = 1'b1;
        if (fdi_pl_state_sts[side] == LINK_RETRAIN) raised[side][EV_LP_REPLACED_IN_RETRAIN] = 1'b1;
        if (slot_ofc[side][slot] != ofc) raised[side][EV_LP_REPLACED_FORMAT] = 1'b1;
        if (replaying[side] && is_fc_code(value[7:0]))
          raised[side][EV_FC_REPLACED_IN_REPLAY] = 1'b1;
        slot_value[side][slot] = value;
        slot_ofc[side][slot] = ofc;
        slot_fresh[side][slot] = 1'b0;
      end else if (stalled && slot_accept[side][slot] > stall_since[side] + 1) begin
        // no beat 0 was loaded since the waiting value came, so nothing can have picked it
        raised[side][EV_LP_DROP_NO_REPLACE] = 1'b1;
      end
      return;
    end
    if (store_empty && fdi_pl_state_sts[side] == LINK_RETRAIN)
      raised[side][EV_LP_STORED_IN_RETRAIN] = 1'b1;
    slot_waiting[side][slot] = 1'b1;
    slot_value[side][slot] = value;
    slot_ofc[side][slot] = ofc;
    slot_accept[side][slot] = cycle;
    slot_flits[side][slot] = 0;
    slot_fresh[side][slot] = store_empty && fdi_pl_state_sts[side] == LINK_ACTIVE;
    slot_fresh_stall[side][slot] = stalled;
  endfunction

  always @(posedge clk) begin
    logic [LINK_EV_COUNT-1:0] link_now;
    logic [DOWN_RETRAIN:DOWN_RESET_A] apb_now;
    logic [DOWN_RETRAIN:DOWN_RESET_A] fdi_now;
    logic [1:0] state_before[2];
    bit in_flight;
    raised = '{'0, '0};
    link_now = '0;
    apb_now = '0;
    fdi_now = '0;
    in_flight = since_transfer[0] < IN_FLIGHT_CYCLES && since_transfer[1] < IN_FLIGHT_CYCLES;

    // what takes the link down
    if (!rst_n[SIDE_A] && rst_previous[SIDE_A]) begin
      went_down(DOWN_RESET_A);
      if (rst_n[SIDE_B] && in_flight) link_now[LINK_EV_RESET_A] = 1'b1;
    end
    if (!rst_n[SIDE_B] && rst_previous[SIDE_B]) begin
      went_down(DOWN_RESET_B);
      if (rst_n[SIDE_A] && in_flight) link_now[LINK_EV_RESET_B] = 1'b1;
    end
    if (rst_n[SIDE_A] && rst_n[SIDE_B] && since_rst[SIDE_A] > RESET_CAUSE_CYCLES &&
        since_rst[SIDE_B] > RESET_CAUSE_CYCLES) begin
      automatic logic [1:0] state = fdi_pl_state_sts[SIDE_A];
      automatic logic [1:0] previous = state_previous[SIDE_A];
      if (state == LINK_ERROR && previous != LINK_ERROR) begin
        if (previous == LINK_ACTIVE && in_flight) link_now[LINK_EV_LINK_ERROR] = 1'b1;
        went_down(DOWN_LINK_ERROR);
      end else if (state == LINK_RESET && !down(previous)) begin
        if (previous == LINK_ACTIVE && in_flight) link_now[LINK_EV_LINK_RESET] = 1'b1;
        went_down(DOWN_LINK_RESET);
      end else if (state == LINK_RETRAIN && previous == LINK_ACTIVE) begin
        if (in_flight) link_now[LINK_EV_RETRAIN] = 1'b1;
        if (down_cause == DOWN_NONE) went_down(DOWN_RETRAIN);
        if (retrain_requested) retrain_entered = 1'b1;
      end
    end

    // link-up reported to the two ends in different cycles
    for (int side = 0; side < 2; side++)
      if (rdi_pl_state_sts[side] == LINK_ACTIVE && report_previous[side] == LINK_RESET &&
          rdi_pl_state_sts[1-side] == LINK_ACTIVE && report_previous[1-side] == LINK_ACTIVE)
        link_now[LINK_EV_SKEWED_LINK_UP] = 1'b1;
    report_previous = rdi_pl_state_sts;
    state_before = state_previous;

    for (int side = 0; side < 2; side++) begin
      automatic logic [1:0] state = fdi_pl_state_sts[side];
      automatic bit stalled = rdi_lp_valid[side] && !rdi_pl_trdy[side];
      automatic bit access = psel[side] && penable[side] && pready[side];
      automatic bit first_active = rst_n[side] && state == LINK_ACTIVE &&
          state_previous[side] != LINK_ACTIVE;
      automatic bit late_link_up = first_active && state_before[side] == LINK_RESET &&
          state_before[1-side] == LINK_ACTIVE;

      since_rst[side] = rst_n[side] ? since_rst[side] + 1 : 0;
      since_transfer[side] = rdi_lp_valid[side] && rdi_pl_trdy[side] ? 0 : since_transfer[side] + 1;
      fdi_idle[side] = fdi_lp_valid[side] ? 0 : fdi_idle[side] + 1;
      if (stalled && !stalled_previous[side]) stall_since[side] = cycle;
      stalled_previous[side] = stalled;

      // APB
      if (access && pslverr[side]) begin
        raised[side][EV_APB_SLAVE_ERROR] = 1'b1;
        if (paddr[side][1:0] != 2'b00) raised[side][EV_APB_UNALIGNED] = 1'b1;
      end
      if (access && pwrite[side] && !pslverr[side] && paddr[side] inside {REG_ID, REG_STATUS})
        raised[side][EV_APB_READ_ONLY_WRITE] = 1'b1;
      if (rst_n[side] && !rst_previous[side] && access) raised[side][EV_APB_AFTER_RST_N] = 1'b1;
      if (rst_n[side] && !rst_previous[side] && rdi_pl_state_sts[side] == LINK_ACTIVE)
        raised[side][EV_SHORT_RESET] = 1'b1;
      if (!rst_n[side] && rst_previous[side]) rst_in_flight[side] = in_flight;
      if (rst_n[side] && !rst_previous[side] && rst_low[side] == 1 && rst_in_flight[side])
        raised[side][EV_ONE_CYCLE_RESET] = 1'b1;
      rst_low[side] = rst_n[side] ? 0 : rst_low[side] + 1;

      // a beat in the late end's first Active cycle, where the beat count restarts
      if (late_link_up && rdi_pl_valid[side]) raised[side][EV_RESTART_BEAT] = 1'b1;

      // first cycle of Active after the link was down
      if (first_active && down_cause != DOWN_NONE && !first_active_done[side]) begin
        if (access && down_cause inside {DOWN_LINK_RESET, DOWN_LINK_ERROR, DOWN_RETRAIN})
          apb_now[down_cause] = 1'b1;
        if (fdi_lp_valid[side] && fdi_pl_trdy[side]) fdi_now[down_cause] = 1'b1;
        first_active_done[side] = 1'b1;
      end

      // link state and requests
      if (rdi_lp_state_req[side] == LINK_RETRAIN && request_previous[side] != LINK_RETRAIN) begin
        raised[side][EV_RETRAIN_REQUEST] = 1'b1;
        retrain_requested = 1'b1;
        if (tx_sent[0] == tx_acked[0] && tx_sent[1] == tx_acked[1])
          raised[side][EV_RETRAIN_REQUEST_NOP_ONLY] = 1'b1;
      end
      if (fdi_pl_nio_req[side] && !nio_previous[side]) begin
        raised[side][EV_NIO_REQUEST] = 1'b1;
        if (state == LINK_RETRAIN) raised[side][EV_NIO_IN_RETRAIN] = 1'b1;
      end

      // the first cycle of Reset or LinkError after a flit taken in sequence or a bad DLP
      if (rst_n[side] && down(state) && !down(state_previous[side])) begin
        if (cycle - rx_accept_edge[side] == 3)
          raised[side][state == LINK_ERROR ? EV_ACCEPT_AT_LINK_ERROR_EDGE :
                                             EV_ACCEPT_AT_RESET_EDGE] = 1'b1;
        if (cycle - rx_bad_dlp_edge[side] inside {4, 5})
          raised[side][EV_BAD_DLP_BEFORE_RESET] = 1'b1;
      end

      if (rst_n[side] && down(state) && !down(state_previous[side]) && lp_beat[side] != 0)
        raised[side][EV_LP_DLLP_CUT] = 1'b1;

      // receive side
      if (rst_n[side] && rx_second[side] &&
          (down(state) || (state == LINK_ACTIVE && state_previous[side] != LINK_ACTIVE)))
        raised[side][EV_PARTIAL_DROP] = 1'b1;
      if (!rst_n[side] || down(state)) flush(side);
      if (state == LINK_ACTIVE && state_previous[side] != LINK_ACTIVE) rx_second[side] = 1'b0;
      if (state != LINK_ACTIVE) nak_pending[side] = 1'b0;
      if (rst_n[side] && rdi_pl_valid[side] && state inside {LINK_ACTIVE, LINK_RETRAIN}) begin
        if (!rx_second[side]) rx_beat0[side] = rdi_pl_data[side];
        else take_flit(side, {rdi_pl_data[side], rx_beat0[side]}, state);
        rx_second[side] = !rx_second[side];
      end

      // transmit side, beat by beat as they transfer
      if (rst_n[side] && !down(state)) begin
        if (rdi_lp_valid[side] && rdi_pl_trdy[side]) begin
          if (!tx_second[side]) begin
            tx_beat0[side] = rdi_lp_data[side];
            sent_beat0(side, rdi_lp_data[side]);
          end else begin
            sent_flit(side, {rdi_lp_data[side], tx_beat0[side]});
          end
          tx_second[side] = !tx_second[side];
        end
        if (state != LINK_ACTIVE && state_previous[side] == LINK_ACTIVE && tx_second[side]) begin
          raised[side][EV_HALF_SENT_REWOUND] = 1'b1;
          if (tx_beat0_new[side]) begin
            tx_sent[side]--;
            tx_new_count[side]--;
          end else if (replaying[side]) begin
            replay_last[side]--;
          end
          tx_second[side] = 1'b0;
        end
      end

      // FDI transmit
      if (rst_n[side] && state == LINK_ACTIVE && fdi_lp_valid[side] && fdi_pl_trdy[side]) begin
        if (!fdi_second[side]) begin
          fdi_flag[side] = fdi_lp_data[side][HDR_DLP_FLAG_BIT];
          fdi_half_cycles[side] = 0;
        end else begin
          automatic flit_t flit = {fdi_lp_data[side], beat_t'(0)};
          if (!mode_active[side] && fdi_flag[side] && !flit[8*DLP_BYTE+MARKER_BIT])
            raised[side][EV_FDI_MARKER_FLAG_BAD] = 1'b1;
          if (mode_active[side] && fdi_flag[side]) raised[side][EV_FDI_WRONG_MODE] = 1'b1;
        end
        fdi_second[side] = !fdi_second[side];
      end else if (fdi_second[side]) begin
        fdi_half_cycles[side]++;
      end
      if (!fdi_second[side]) fdi_half_cycles[side] = 0;

      // fdi_lp_dllp
      if (rst_n[side] && !down(state)) begin
        if (lp_beat[side] > 0 && !fdi_lp_dllp_valid[side]) lp_gap[side] = 1'b1;
        if (lp_beat[side] > 0 && stalled) lp_stalled[side] = 1'b1;
        if (fdi_lp_dllp_valid[side]) begin
          if (lp_beat[side] == 0) begin
            lp_value[side] = '0;
            lp_ofc[side] = fdi_lp_dllp_ofc[side];
            lp_ofc_changed[side] = 1'b0;
            lp_gap[side] = 1'b0;
            lp_stalled[side] = stalled;
          end else if (fdi_lp_dllp_ofc[side] != lp_ofc[side]) begin
            lp_ofc_changed[side] = 1'b1;
          end
          lp_value[side][lp_beat[side]*DLLP_W+:DLLP_W] = fdi_lp_dllp[side];
          lp_beat[side]++;
          if (lp_beat[side] == DLLP_BEATS) begin
            offered_dllp(side);
            lp_beat[side] = 0;
          end
        end
      end

      // fdi_pl_dllp
      if (fdi_pl_dllp_valid[side]) begin
        pl_beat[side] = (pl_beat[side] + 1) % DLLP_BEATS;
        pl_run[side]++;
        if (pl_run[side] == 2 * DLLP_BEATS) raised[side][EV_PL_BACK_TO_BACK] = 1'b1;
      end else begin
        if (pl_beat[side] != 0 && rst_n[side] && down(state)) raised[side][EV_PL_DLLP_CUT] = 1'b1;
        pl_beat[side] = 0;
        pl_run[side]  = 0;
      end

      // testbench measurements
      if (replays_timeout[side] > timeouts_previous[side]) raised[side][EV_REPLAY_TIMEOUT] = 1'b1;
      timeouts_previous[side] = replays_timeout[side];
      if (tx_latency_max[side] >= 5 && latency_previous[side] < 5)
        raised[side][EV_LATENCY_WITH_NOP] = 1'b1;
      latency_previous[side] = tx_latency_max[side];

      state_previous[side] = state;
      rst_previous[side] = rst_n[side];
      request_previous[side] = rdi_lp_state_req[side];
      nio_previous[side] = fdi_pl_nio_req[side];
    end

    if (first_active_done[0] && first_active_done[1]) down_cause = DOWN_NONE;

    // a requested Retrain that ends in Active with flits delivered again
    if (retrain_entered && fdi_pl_state_sts[SIDE_A] == LINK_ACTIVE) begin
      recovery_left = RECOVERY_CYCLES;
      retrain_requested = 1'b0;
      retrain_entered = 1'b0;
    end
    if (down(fdi_pl_state_sts[SIDE_A])) begin
      recovery_left = 0;
      retrain_requested = 1'b0;
      retrain_entered = 1'b0;
    end
    if (recovery_left > 0) begin
      recovery_left--;
      if (fdi_pl_valid[SIDE_A] || fdi_pl_valid[SIDE_B]) begin
        link_now[LINK_EV_RETRAIN_RECOVERED] = 1'b1;
        recovery_left = 0;
      end
    end

    seen <= raised;
    link_seen <= link_now;
    apb_first_active <= apb_now;
    fdi_first_active <= fdi_now;
  end

  // receive: sequence window and DLP
  rx_crc_bad :
  cover property (@(posedge clk) seen[0][EV_CRC_BAD] || seen[1][EV_CRC_BAD]);
  rx_crc_bad_seq_byte :
  cover property (@(posedge clk) seen[0][EV_CRC_BAD_SEQ_BYTE] || seen[1][EV_CRC_BAD_SEQ_BYTE]);
  rx_crc_bad_ack_byte :
  cover property (@(posedge clk) seen[0][EV_CRC_BAD_ACK_BYTE] || seen[1][EV_CRC_BAD_ACK_BYTE]);
  rx_beat_at_late_link_up :
  cover property (@(posedge clk) seen[0][EV_RESTART_BEAT] || seen[1][EV_RESTART_BEAT]);
  rx_duplicate :
  cover property (@(posedge clk) seen[0][EV_DUPLICATE] || seen[1][EV_DUPLICATE]);
  rx_gbn_fill :
  cover property (@(posedge clk) seen[0][EV_GBN_FILL] || seen[1][EV_GBN_FILL]);
  rx_seq_gap :
  cover property (@(posedge clk) seen[0][EV_SEQ_GAP] || seen[1][EV_SEQ_GAP]);
  rx_out_of_window :
  cover property (@(posedge clk) seen[0][EV_OUT_OF_WINDOW] || seen[1][EV_OUT_OF_WINDOW]);
  rx_nop_seq_bad :
  cover property (@(posedge clk) seen[0][EV_NOP_SEQ_BAD] || seen[1][EV_NOP_SEQ_BAD]);
  rx_kind_reserved :
  cover property (@(posedge clk) seen[0][EV_KIND_RSVD] || seen[1][EV_KIND_RSVD]);
  rx_partial_drop :
  cover property (@(posedge clk) seen[0][EV_PARTIAL_DROP] || seen[1][EV_PARTIAL_DROP]);
  rx_nop_dllp :
  cover property (@(posedge clk) seen[0][EV_NOP_DLLP] || seen[1][EV_NOP_DLLP]);
  rx_flag_zero :
  cover property (@(posedge clk) seen[0][EV_FLAG_ZERO] || seen[1][EV_FLAG_ZERO]);
  rx_lo_dlp_marker :
  cover property (@(posedge clk) seen[0][EV_LO_DLP_MARKER] || seen[1][EV_LO_DLP_MARKER]);
  rx_dllp_unclassified :
  cover property (@(posedge clk) seen[0][EV_RX_UNCLASSIFIED] || seen[1][EV_RX_UNCLASSIFIED]);
  rx_hold_no_replace_back_to_back :
  cover property (@(posedge clk)
      seen[0][EV_RX_NO_REPLACE_BACK_TO_BACK] || seen[1][EV_RX_NO_REPLACE_BACK_TO_BACK]);
  rx_accept_at_reset_edge :
  cover property (@(posedge clk)
      seen[0][EV_ACCEPT_AT_RESET_EDGE] || seen[1][EV_ACCEPT_AT_RESET_EDGE]);
  rx_accept_at_link_error_edge :
  cover property (@(posedge clk)
      seen[0][EV_ACCEPT_AT_LINK_ERROR_EDGE] || seen[1][EV_ACCEPT_AT_LINK_ERROR_EDGE]);
  rx_bad_dlp_before_reset :
  cover property (@(posedge clk)
      seen[0][EV_BAD_DLP_BEFORE_RESET] || seen[1][EV_BAD_DLP_BEFORE_RESET]);

  // acks, Naks and replays
  ack_bad :
  cover property (@(posedge clk) seen[0][EV_ACK_BAD] || seen[1][EV_ACK_BAD]);
  nak_retired :
  cover property (@(posedge clk) seen[0][EV_NAK_RETIRED] || seen[1][EV_NAK_RETIRED]);
  nak_noop_idle :
  cover property (@(posedge clk) seen[0][EV_NAK_NOOP_IDLE] || seen[1][EV_NAK_NOOP_IDLE]);
  nak_mid_replay :
  cover property (@(posedge clk) seen[0][EV_NAK_MID_REPLAY] || seen[1][EV_NAK_MID_REPLAY]);
  replay_after_full_stall :
  cover property (@(posedge clk)
      seen[0][EV_REPLAY_AFTER_FULL_STALL] || seen[1][EV_REPLAY_AFTER_FULL_STALL]);
  replay_timeout :
  cover property (@(posedge clk) seen[0][EV_REPLAY_TIMEOUT] || seen[1][EV_REPLAY_TIMEOUT]);
  marker_before_replay :
  cover property (@(posedge clk)
      seen[0][EV_MARKER_BEFORE_REPLAY] || seen[1][EV_MARKER_BEFORE_REPLAY]);
  seq_wrap :
  cover property (@(posedge clk) seen[0][EV_SEQ_WRAP] || seen[1][EV_SEQ_WRAP]);
  seq_wrap_in_replay :
  cover property (@(posedge clk) seen[0][EV_SEQ_WRAP_IN_REPLAY] || seen[1][EV_SEQ_WRAP_IN_REPLAY]);
  half_sent_rewound :
  cover property (@(posedge clk) seen[0][EV_HALF_SENT_REWOUND] || seen[1][EV_HALF_SENT_REWOUND]);
  retrain_request :
  cover property (@(posedge clk) seen[0][EV_RETRAIN_REQUEST] || seen[1][EV_RETRAIN_REQUEST]);
  retrain_request_nop_only :
  cover property (@(posedge clk)
      seen[0][EV_RETRAIN_REQUEST_NOP_ONLY] || seen[1][EV_RETRAIN_REQUEST_NOP_ONLY]);

  // transmit flits and DLLPs
  nop_during_beat_stall :
  cover property (@(posedge clk)
      seen[0][EV_NOP_DURING_BEAT_STALL] || seen[1][EV_NOP_DURING_BEAT_STALL]);
  dllp_on_idle_nop :
  cover property (@(posedge clk) seen[0][EV_DLLP_ON_IDLE_NOP] || seen[1][EV_DLLP_ON_IDLE_NOP]);
  dllp_fresh_in_two_flits :
  cover property (@(posedge clk) seen[0][EV_FRESH_IN_TWO] || seen[1][EV_FRESH_IN_TWO]);
  dllp_fresh_in_two_flits_under_stall :
  cover property (@(posedge clk)
      seen[0][EV_FRESH_IN_TWO_UNDER_STALL] || seen[1][EV_FRESH_IN_TWO_UNDER_STALL]);
  latency_with_nop :
  cover property (@(posedge clk) seen[0][EV_LATENCY_WITH_NOP] || seen[1][EV_LATENCY_WITH_NOP]);
  fdi_marker_flag_bad :
  cover property (@(posedge clk)
      seen[0][EV_FDI_MARKER_FLAG_BAD] || seen[1][EV_FDI_MARKER_FLAG_BAD]);
  fdi_wrong_mode :
  cover property (@(posedge clk) seen[0][EV_FDI_WRONG_MODE] || seen[1][EV_FDI_WRONG_MODE]);
  lp_dllp_unclassified :
  cover property (@(posedge clk) seen[0][EV_LP_UNCLASSIFIED] || seen[1][EV_LP_UNCLASSIFIED]);
  lp_dllp_zero :
  cover property (@(posedge clk) seen[0][EV_LP_ZERO] || seen[1][EV_LP_ZERO]);
  lp_dllp_ofc_bit31 :
  cover property (@(posedge clk) seen[0][EV_LP_OFC_BIT31] || seen[1][EV_LP_OFC_BIT31]);
  lp_dllp_ofc_change :
  cover property (@(posedge clk) seen[0][EV_LP_OFC_CHANGE] || seen[1][EV_LP_OFC_CHANGE]);
  lp_dllp_drop_no_replace :
  cover property (@(posedge clk)
      seen[0][EV_LP_DROP_NO_REPLACE] || seen[1][EV_LP_DROP_NO_REPLACE]);
  lp_dllp_replaced :
  cover property (@(posedge clk) seen[0][EV_LP_REPLACED] || seen[1][EV_LP_REPLACED]);
  lp_dllp_replaced_other_format :
  cover property (@(posedge clk)
      seen[0][EV_LP_REPLACED_FORMAT] || seen[1][EV_LP_REPLACED_FORMAT]);
  update_fc_replaced_in_replay :
  cover property (@(posedge clk)
      seen[0][EV_FC_REPLACED_IN_REPLAY] || seen[1][EV_FC_REPLACED_IN_REPLAY]);
  ofc_row_shares_slot :
  cover property (@(posedge clk)
      seen[0][EV_OFC_ROW_SHARES_SLOT] || seen[1][EV_OFC_ROW_SHARES_SLOT]);
  lp_dllp_straddle_under_stall :
  cover property (@(posedge clk)
      seen[0][EV_STRADDLE_UNDER_STALL] || seen[1][EV_STRADDLE_UNDER_STALL]);
  lp_dllp_cut_by_reset :
  cover property (@(posedge clk) seen[0][EV_LP_DLLP_CUT] || seen[1][EV_LP_DLLP_CUT]);
  pl_dllp_cut_by_reset :
  cover property (@(posedge clk) seen[0][EV_PL_DLLP_CUT] || seen[1][EV_PL_DLLP_CUT]);
  pl_dllp_back_to_back :
  cover property (@(posedge clk) seen[0][EV_PL_BACK_TO_BACK] || seen[1][EV_PL_BACK_TO_BACK]);
  nio_request :
  cover property (@(posedge clk) seen[0][EV_NIO_REQUEST] || seen[1][EV_NIO_REQUEST]);
  lp_dllp_replaced_in_retrain :
  cover property (@(posedge clk)
      seen[0][EV_LP_REPLACED_IN_RETRAIN] || seen[1][EV_LP_REPLACED_IN_RETRAIN]);
  lp_dllp_stored_in_retrain :
  cover property (@(posedge clk)
      seen[0][EV_LP_STORED_IN_RETRAIN] || seen[1][EV_LP_STORED_IN_RETRAIN]);
  nio_request_in_retrain :
  cover property (@(posedge clk) seen[0][EV_NIO_IN_RETRAIN] || seen[1][EV_NIO_IN_RETRAIN]);

  // registers
  apb_slave_error :
  cover property (@(posedge clk) seen[0][EV_APB_SLAVE_ERROR] || seen[1][EV_APB_SLAVE_ERROR]);
  apb_unaligned :
  cover property (@(posedge clk) seen[0][EV_APB_UNALIGNED] || seen[1][EV_APB_UNALIGNED]);
  apb_read_only_write :
  cover property (@(posedge clk)
      seen[0][EV_APB_READ_ONLY_WRITE] || seen[1][EV_APB_READ_ONLY_WRITE]);

  // resets and link events
  reset_a_mid_traffic :
  cover property (@(posedge clk) link_seen[LINK_EV_RESET_A]);
  reset_b_mid_traffic :
  cover property (@(posedge clk) link_seen[LINK_EV_RESET_B]);
  link_reset_mid_traffic :
  cover property (@(posedge clk) link_seen[LINK_EV_LINK_RESET]);
  link_error_mid_traffic :
  cover property (@(posedge clk) link_seen[LINK_EV_LINK_ERROR]);
  retrain_mid_traffic :
  cover property (@(posedge clk) link_seen[LINK_EV_RETRAIN]);
  retrain_recovered :
  cover property (@(posedge clk) link_seen[LINK_EV_RETRAIN_RECOVERED]);
  link_up_skewed :
  cover property (@(posedge clk) link_seen[LINK_EV_SKEWED_LINK_UP]);
  short_reset :
  cover property (@(posedge clk) seen[0][EV_SHORT_RESET] || seen[1][EV_SHORT_RESET]);
  reset_one_cycle :
  cover property (@(posedge clk) seen[0][EV_ONE_CYCLE_RESET] || seen[1][EV_ONE_CYCLE_RESET]);

  // the first cycle after a reset ends
  apb_after_reset_a :
  cover property (@(posedge clk) seen[SIDE_A][EV_APB_AFTER_RST_N]);
  apb_after_reset_b :
  cover property (@(posedge clk) seen[SIDE_B][EV_APB_AFTER_RST_N]);
  apb_after_link_reset :
  cover property (@(posedge clk) apb_first_active[DOWN_LINK_RESET]);
  apb_after_link_error :
  cover property (@(posedge clk) apb_first_active[DOWN_LINK_ERROR]);
  apb_after_retrain :
  cover property (@(posedge clk) apb_first_active[DOWN_RETRAIN]);
  fdi_after_reset_a :
  cover property (@(posedge clk) fdi_first_active[DOWN_RESET_A]);
  fdi_after_reset_b :
  cover property (@(posedge clk) fdi_first_active[DOWN_RESET_B]);
  fdi_after_link_reset :
  cover property (@(posedge clk) fdi_first_active[DOWN_LINK_RESET]);
  fdi_after_link_error :
  cover property (@(posedge clk) fdi_first_active[DOWN_LINK_ERROR]);
  fdi_after_retrain :
  cover property (@(posedge clk) fdi_first_active[DOWN_RETRAIN]);

  // both flit modes at this build's DLLP width
  if (DLLP_W == 16) begin : g_w16
    standard_marker_delivered :
    cover property (@(posedge clk)
        seen[0][EV_ACCEPT_STANDARD_MARKER] || seen[1][EV_ACCEPT_STANDARD_MARKER]);
    lo_marker_delivered :
    cover property (@(posedge clk) seen[0][EV_ACCEPT_LO_MARKER] || seen[1][EV_ACCEPT_LO_MARKER]);
  end else begin : g_w32
    standard_marker_delivered :
    cover property (@(posedge clk)
        seen[0][EV_ACCEPT_STANDARD_MARKER] || seen[1][EV_ACCEPT_STANDARD_MARKER]);
    lo_marker_delivered :
    cover property (@(posedge clk) seen[0][EV_ACCEPT_LO_MARKER] || seen[1][EV_ACCEPT_LO_MARKER]);
  end

endmodule

bind ptm_tb_top ptm_tb_cover #(
    .DLLP_W(DLLP_W)
) u_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .fdi_lp_valid     (fdi_lp_valid),
    .fdi_lp_data      (fdi_lp_data),
    .fdi_pl_trdy      (fdi_pl_trdy),
    .fdi_lp_dllp_valid(fdi_lp_dllp_valid),
    .fdi_lp_dllp      (fdi_lp_dllp),
    .fdi_lp_dllp_ofc  (fdi_lp_dllp_ofc),
    .fdi_pl_nio_req   (fdi_pl_nio_req),
    .fdi_pl_valid     (fdi_pl_valid),
    .fdi_pl_dllp_valid(fdi_pl_dllp_valid),
    .fdi_pl_state_sts (fdi_pl_state_sts),
    .rdi_lp_valid     (rdi_lp_valid),
    .rdi_lp_data      (rdi_lp_data),
    .rdi_pl_trdy      (rdi_pl_trdy),
    .rdi_pl_valid     (rdi_pl_valid),
    .rdi_pl_data      (rdi_pl_data),
    .rdi_pl_state_sts (rdi_pl_state_sts),
    .rdi_lp_state_req (rdi_lp_state_req),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pready           (pready),
    .pslverr          (pslverr)
);
