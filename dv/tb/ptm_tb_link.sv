// Physical-layer model between the two adapters: link state, backpressure and both channels
module ptm_tb_link
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
(
    input  logic        clk,
    input  logic        a_lp_valid,
    input  beat_t       a_lp_data,
    output logic        a_pl_trdy,
    output logic        a_pl_valid,
    output beat_t       a_pl_data,
    output logic  [1:0] a_pl_state_sts,
    input  logic  [1:0] a_lp_state_req,
    input  logic        b_lp_valid,
    input  beat_t       b_lp_data,
    output logic        b_pl_trdy,
    output logic        b_pl_valid,
    output beat_t       b_pl_data,
    output logic  [1:0] b_pl_state_sts,
    input  logic  [1:0] b_lp_state_req
);

  typedef enum int {
    PHY_RESET,
    PHY_TRAIN,
    PHY_ACTIVE,
    PHY_RETRAIN,
    PHY_ERROR
  } phy_e;

  localparam int HISTORY = 512;
  localparam int STS_DELAY_BASE = 2;

  phy_e phy = PHY_RESET;
  int timer;
  logic [1:0] history[HISTORY];
  int history_at;
  bit beat_one[2];
  ptm_rng rng;
  ptm_channel a_to_b;
  ptm_channel b_to_a;

  // +RESET_DELAY=n: the link acts on a Reset request once it has lasted n cycles more
  int reset_delay;
  int reset_held;

  initial if (!$value$plusargs("RESET_DELAY=%d", reset_delay)) reset_delay = 0;

  // Skew between the two ends' state reports, in cycles, positive when B hears later. It is
  // drawn from the seed unless +LINK_SKEW=n forces it. A test may call set_skew once both ends
  // have heard Reset for longer than the new delays, so that no report is lost or repeated.
  int skew;
  bit skew_given;

  initial skew_given = $value$plusargs("LINK_SKEW=%d", skew);

  function automatic void set_skew(int cycles);
    int late = cycles < 0 ? -cycles : cycles;
    if (STS_DELAY_BASE + late > HISTORY) $fatal(1, "link skew %0d is beyond the model", cycles);
    skew = cycles;
    sts_delay[SIDE_A] = STS_DELAY_BASE + (cycles < 0 ? late : 0);
    sts_delay[SIDE_B] = STS_DELAY_BASE + (cycles > 0 ? late : 0);
    $display("cycle %0d: link: state reports reach A after %0d cycles and B after %0d", cycle,
             sts_delay[SIDE_A], sts_delay[SIDE_B]);
  endfunction

  // One bit flipped on the wire in beat 0 of the payload flit whose SEQ is flip_seq, once
  // armed. The CRC is left as it was.
  int flip_bit[2] = '{-1, -1};
  logic [7:0] flip_seq[2];

  function automatic beat_t flipped(int side, beat_t data, bit beat1);
    if (beat1 || flip_bit[side] < 0 || data[1:0] != KIND_PAYLOAD ||
        data[8*SEQ_BYTE+:8] != flip_seq[side])
      return data;
    data[flip_bit[side]] = !data[flip_bit[side]];
    $display("cycle %0d: channel %s: bit %0d of SEQ %0d flipped", cycle, side_name(side),
             flip_bit[side], flip_seq[side]);
    flip_bit[side] = -1;
    return data;
  endfunction

  initial begin
    a_pl_valid = 1'b0;
    b_pl_valid = 1'b0;
    a_pl_data = '0;
    b_pl_data = '0;
    a_pl_trdy = 1'b0;
    b_pl_trdy = 1'b0;
    a_pl_state_sts = LINK_RESET;
    b_pl_state_sts = LINK_RESET;
    for (int i = 0; i < HISTORY; i++) history[i] = LINK_RESET;
  end

  // link state
  always @(posedge clk) begin
    bit both_active;
    bit any_reset;
    bit any_retrain;
    logic [1:0] reported;
    logic [1:0] next_a;
    logic [1:0] next_b;

    phy_e previous;
    beat_t data;
    bit deliver_a;
    bit deliver_b;

    if (rng == null) begin
      rng = new(longint'(seed) * 1000 + 5);
      a_to_b = new(SIDE_A);
      b_to_a = new(SIDE_B);
      if (!skew_given) begin
        automatic ptm_rng skew_rng = new(longint'(seed) * 1000 + 7);
        skew = int'(skew_rng.below(7)) - 3;
      end
      set_skew(skew);
    end
    previous = phy;
    both_active = a_lp_state_req === LINK_ACTIVE && b_lp_state_req === LINK_ACTIVE;
    any_reset = !(a_lp_state_req inside {LINK_ACTIVE, LINK_RETRAIN}) ||
        !(b_lp_state_req inside {LINK_ACTIVE, LINK_RETRAIN});
    any_retrain = a_lp_state_req === LINK_RETRAIN || b_lp_state_req === LINK_RETRAIN;
    reset_held = any_reset ? reset_held + 1 : 0;
    any_reset = any_reset && reset_held > reset_delay;

    case (phy)
      PHY_RESET:
      if (both_active) begin
        phy = PHY_TRAIN;
        timer = train_cycles;
      end
      PHY_TRAIN:
      if (!both_active) phy = PHY_RESET;
      else if (timer == 0) begin
        phy = PHY_ACTIVE;
        phy_session++;
      end else timer--;
      PHY_ACTIVE:
      if (force_link_error) begin
        phy = PHY_ERROR;
        timer = 20;
        force_link_error = 1'b0;
        $display("cycle %0d: link: LinkError", cycle);
      end else if (force_phy_reset) begin
        phy = PHY_RESET;
        force_phy_reset = 1'b0;
        $display("cycle %0d: link: Reset", cycle);
      end else if (any_reset) phy = PHY_RESET;
      else if (any_retrain || force_retrain) begin
        phy = PHY_RETRAIN;
        timer = retrain_cycles < 0 ? rtt / 2 + 30 : retrain_cycles;
        force_retrain = 1'b0;
        phy_retrains++;
        $display("cycle %0d: link: retrain (%s)", cycle, any_retrain ? "requested" : "forced");
      end
      PHY_RETRAIN:
      if (any_reset) phy = PHY_RESET;
      else if (timer > 0) timer--;
      else if (both_active) phy = PHY_ACTIVE;
      PHY_ERROR:
      if (timer > 0) timer--;
      else phy = PHY_RESET;
      default: phy = PHY_RESET;
    endcase

    case (phy)
      PHY_ACTIVE: reported = LINK_ACTIVE;
      PHY_RETRAIN: reported = LINK_RETRAIN;
      PHY_ERROR: reported = LINK_ERROR;
      default: reported = LINK_RESET;
    endcase
    history_at = (history_at + 1) % HISTORY;
    history[history_at] = reported;
    next_a = history[(history_at + HISTORY + 1 - sts_delay[SIDE_A]) % HISTORY];
    next_b = history[(history_at + HISTORY + 1 - sts_delay[SIDE_B]) % HISTORY];

    // channels: beats fly on through Retrain, and any still in flight are lost at the next link-up
    if (phy inside {PHY_RESET, PHY_TRAIN, PHY_ERROR} ||
        (phy == PHY_ACTIVE && previous != PHY_ACTIVE)) begin
      a_to_b.flush();
      b_to_a.flush();
    end else begin
      if (a_lp_valid && a_pl_trdy) a_to_b.push(flipped(SIDE_A, a_lp_data, beat_one[SIDE_A]));
      if (b_lp_valid && b_pl_trdy) b_to_a.push(flipped(SIDE_B, b_lp_data, beat_one[SIDE_B]));
    end
    deliver_a = next_a inside {LINK_ACTIVE, LINK_RETRAIN} &&
        !(next_a == LINK_ACTIVE && a_pl_state_sts != LINK_ACTIVE);
    deliver_b = next_b inside {LINK_ACTIVE, LINK_RETRAIN} &&
        !(next_b == LINK_ACTIVE && b_pl_state_sts != LINK_ACTIVE);
    a_pl_valid <= 1'b0;
    b_pl_valid <= 1'b0;
    if (deliver_a && b_to_a.pop(data)) begin
      a_pl_valid <= 1'b1;
      a_pl_data  <= data;
    end
    if (deliver_b && a_to_b.pop(data)) begin
      b_pl_valid <= 1'b1;
      b_pl_data  <= data;
    end
    a_pl_state_sts <= next_a;
    b_pl_state_sts <= next_b;

    // backpressure
    if (a_pl_state_sts != LINK_ACTIVE) beat_one[SIDE_A] = 1'b0;
    else if (a_lp_valid && a_pl_trdy) begin
      if (!beat_one[SIDE_A] && stall_after_beat0[SIDE_A]) begin
        stall_hold[SIDE_A] = 1'b1;
        stall_after_beat0[SIDE_A] = 1'b0;
      end
      beat_one[SIDE_A] = !beat_one[SIDE_A];
    end
    if (b_pl_state_sts != LINK_ACTIVE) beat_one[SIDE_B] = 1'b0;
    else if (b_lp_valid && b_pl_trdy) begin
      if (!beat_one[SIDE_B] && stall_after_beat0[SIDE_B]) begin
        stall_hold[SIDE_B] = 1'b1;
        stall_after_beat0[SIDE_B] = 1'b0;
      end
      beat_one[SIDE_B] = !beat_one[SIDE_B];
    end
    a_pl_trdy <= next_a == LINK_ACTIVE && !stall_hold[SIDE_A] && !rng.percent(stall_pct[SIDE_A]);
    b_pl_trdy <= next_b == LINK_ACTIVE && !stall_hold[SIDE_B] && !rng.percent(stall_pct[SIDE_B]);
  end

endmodule
