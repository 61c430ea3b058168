// Arbiter receive path. Every beat from the adapter passes through one stage register, so beat 0
// waits there until its beat 1 arrives, and the pair then goes to the stack that the stack bit
// names, with the arbiter's bits cleared, or to the control unit if it is a message flit.
// DLLPs are collected, restored through the map table in the cycle after their last beat and
// sent on the owning stack's pl_dllp by a serializer of its own.
module ptm_arb_rx
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    ptm_arb_cfg_if.unit     cfg,
    ptm_arb_event_if.rx_src ev,
    ptm_arb_msg_if.rx       msg,

    input logic [       1:0] ad_pl_state_sts,
    input logic              ad_pl_valid,
    input logic [BEAT_W-1:0] ad_pl_data,
    input logic              ad_pl_dllp_valid,
    input logic [DLLP_W-1:0] ad_pl_dllp,
    input logic              ad_pl_dllp_ofc,

    output logic [STACKS-1:0] pl_valid,
    output logic [BEAT_W-1:0] pl_data      [STACKS],
    output logic [STACKS-1:0] pl_dllp_valid,
    output logic [DLLP_W-1:0] pl_dllp      [STACKS],
    output logic [STACKS-1:0] pl_dllp_ofc
);

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int BEAT_CNT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int BYTE_W = 8;

  if (DLLP_W != 16 && DLLP_W != 32) begin : g_width_check
    $error("DLLP_W must be 16 or 32");
  end

  ptm_link_e                        ad_state;
  logic                             adapter_live;
  logic            [    STACKS-1:0] stack_open;

  logic                             beat0_in;
  logic                             held;
  logic                             held_stack;
  logic                             held_msg;
  logic            [    BEAT_W-1:0] stage_in;
  logic            [    BEAT_W-1:0] stage_data;
  logic                             pair;
  logic                             lone;
  logic                             message;
  logic            [    STACKS-1:0] deliver;
  logic            [    STACKS-1:0] flit_drop;
  logic            [    STACKS-1:0] out_valid;
  logic            [    STACKS-1:0] out_first;

  logic                             des_take;
  logic                             des_last;
  logic            [BEAT_CNT_W-1:0] des_beat;
  logic            [ DLLP_BITS-1:0] assembled;
  logic                             cand_valid;
  logic            [ DLLP_BITS-1:0] cand_word;
  logic                             cand_ofc;
  ptm_map_result_t                  restored;
  logic            [ DLLP_BITS-1:0] restored_word;
  logic                             malformed;
  logic            [    STACKS-1:0] owner;
  logic            [    STACKS-1:0] forward;
  logic            [    STACKS-1:0] dllp_drop;
  logic            [    STACKS-1:0] dllp_bad;
  logic                             unmapped;

  logic            [    STACKS-1:0] ser_valid;
  logic            [    STACKS-1:0] ser_ofc;
  logic            [    STACKS-1:0] ser_last;
  logic            [BEAT_CNT_W-1:0] ser_beat      [STACKS];
  logic            [ DLLP_BITS-1:0] ser_word      [STACKS];

  ptm_arb_rx_ev_t                   events;

  // The row's replace flag matters on transmit only. The flush pulses do not concern us, because
  // a delivery or a forwarded DLLP that has begun always completes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             unused_inputs;
  assign unused_inputs = ^{restored.replace, cfg.flush};
  /* verilator lint_on UNUSEDSIGNAL */

  // link and stack states
  assign ad_state = ptm_link_e'(ad_pl_state_sts);
  assign adapter_live = (ad_state == LINK_ACTIVE) || (ad_state == LINK_RETRAIN);

  // Flits and DLLPs go by the virtual state alone, which is what sN_pl_state_sts shows in the
  // cycle of the decision.
  assign stack_open = cfg.active;

  // flit stage
  // A beat is beat 1 only in the cycle right after a beat 0, so a lone beat 0 costs one flit
  // and the framing is right again from the next beat. The adapter can still start a delivery
  // in its first Reset or LinkError cycle. We take that flit too, and the virtual state, which
  // is Reset by the time we decide, drops and counts it.
  assign beat0_in = ad_pl_valid && !held;
  assign pair = held && ad_pl_valid;
  assign lone = held && !ad_pl_valid;
  assign message = pair && held_msg;

  always_comb begin
    stage_in = ad_pl_data;
    if (!held) begin
      stage_in[STACK_BIT] = 1'b0;
      stage_in[MSG_BIT]   = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= 1'b0;
      held_stack <= 1'b0;
      held_msg   <= 1'b0;
    end else begin
      held <= beat0_in;
      if (beat0_in) begin
        held_stack <= ad_pl_data[STACK_BIT];
        held_msg   <= ad_pl_data[MSG_BIT];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ad_pl_valid) stage_data <= stage_in;
  end

  // routing
  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      deliver[s]   = pair && !held_msg && (held_stack == 1'(s)) && stack_open[s];
      flit_drop[s] = pair && !held_msg && (held_stack == 1'(s)) && !stack_open[s];
    end
  end

  // delivery
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
      out_first <= '0;
    end else begin
      out_valid <= deliver | out_first;
      out_first <= deliver;
    end
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_deliver
    always_ff @(posedge clk) begin
      if (deliver[s] || out_first[s]) pl_data[s] <= stage_data;
    end
  end

  assign pl_valid = out_valid;

  // messages
  // A message goes to the control unit in the cycle its beat 1 arrives, so the virtual state
  // moves at the edge that samples beat 1. Stack and code come from flops, and only the pulse
  // waits for ad_pl_valid.
  assign msg.rx_valid = message;
  assign msg.rx_stack = held_stack;
  assign msg.rx_code = stage_data[MSG_CODE_LSB+:BYTE_W];

  // DLLP deserializer
  // Beats count only while the adapter shows Active or Retrain in the same cycle, so a Reset or
  // LinkError drops the partial DLLP and restarts the framing.
  assign des_take = ad_pl_dllp_valid && adapter_live;
  assign des_last = (des_beat == BEAT_CNT_W'(BEATS - 1));

  if (BEATS > 1) begin : g_assemble
    logic [DLLP_BITS-DLLP_W-1:0] partial;

    always_ff @(posedge clk) begin
      if (des_take) partial <= assembled[DLLP_BITS-1:DLLP_W];
    end

    assign assembled = {ad_pl_dllp, partial};
  end else begin : g_single
    assign assembled = ad_pl_dllp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !adapter_live) begin
      des_beat   <= '0;
      cand_valid <= 1'b0;
    end else begin
      cand_valid <= des_take && des_last;
      if (des_take) des_beat <= des_last ? '0 : des_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (des_take && des_last) begin
      cand_word <= assembled;
      cand_ofc  <= ad_pl_dllp_ofc;
    end
  end

  // map lookup and restore
  ptm_arb_map #(
      .RESTORE(1'b1)
  ) u_restore (
      .rows    (cfg.map_row),
      .stack_id(1'b0),
      .ofc     (cand_ofc),
      .byte0   (cand_word[BYTE_W-1:0]),
      .result  (restored)
  );

  assign restored_word = {cand_word[DLLP_BITS-1:BYTE_W], restored.byte0};
  assign malformed = (restored_word == '0) || (cand_ofc && cand_word[MARKER_BIT]);
  assign unmapped = cand_valid && !restored.hit;

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      owner[s]     = cand_valid && restored.hit && (restored.stack_id == 1'(s));
      dllp_drop[s] = owner[s] && !stack_open[s];
      dllp_bad[s]  = owner[s] && stack_open[s] && malformed;
      forward[s]   = owner[s] && stack_open[s] && !malformed;
    end
  end

  // pl_dllp serializers
  // The adapter sends one DLLP per BEATS cycles at most, so a stack's serializer is on its last
  // beat or idle whenever a new DLLP is forwarded to it.
  for (genvar s = 0; s < STACKS; s++) begin : g_serializer
    logic [DLLP_BITS-1:0] shifted;

    if (BEATS > 1) begin : g_shift
      assign shifted = {{DLLP_W{1'b0}}, ser_word[s][DLLP_BITS-1:DLLP_W]};
    end else begin : g_no_shift
      assign shifted = '0;
    end

    assign ser_last[s] = (ser_beat[s] == BEAT_CNT_W'(BEATS - 1));

    always_ff @(posedge clk) begin
      if (!rst_n || !adapter_live) begin
        ser_valid[s] <= 1'b0;
        ser_ofc[s]   <= 1'b0;
        ser_beat[s]  <= '0;
        ser_word[s]  <= '0;
      end else if (forward[s]) begin
        ser_valid[s] <= 1'b1;
        ser_ofc[s]   <= cand_ofc;
        ser_beat[s]  <= '0;
        ser_word[s]  <= restored_word;
      end else if (ser_valid[s] && !ser_last[s]) begin
        ser_beat[s] <= ser_beat[s] + 1'b1;
        ser_word[s] <= shifted;
      end else begin
        ser_valid[s] <= 1'b0;
        ser_ofc[s]   <= 1'b0;
        ser_beat[s]  <= '0;
        ser_word[s]  <= '0;
      end
    end

    assign pl_dllp[s] = ser_word[s][DLLP_W-1:0];
  end

  assign pl_dllp_valid = ser_valid;
  assign pl_dllp_ofc   = ser_ofc;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events.flit_delivered <= out_first;
      events.flit_dropped   <= flit_drop;
      events.dllp_forwarded <= forward;
      events.dllp_dropped   <= dllp_drop;
      events.dllp_malformed <= dllp_bad;
      events.dllp_unmapped  <= unmapped;
      events.partial        <= lone;
    end
  end

  assign ev.rx = events;

endmodule
