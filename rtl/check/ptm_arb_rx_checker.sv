// Assertions on the arbiter receive path, bound into ptm_arb_rx
module ptm_arb_rx_checker
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic      [STACKS-1:0] active,
    input ptm_link_e              link_state,
    input logic      [       1:0] ad_pl_state_sts,

    input logic              ad_pl_valid,
    input logic [BEAT_W-1:0] ad_pl_data,
    input logic [STACKS-1:0] pl_valid,
    input logic [BEAT_W-1:0] pl_data    [STACKS],

    input logic [STACKS-1:0] pl_dllp_valid,
    input logic [DLLP_W-1:0] pl_dllp      [STACKS],
    input logic [STACKS-1:0] pl_dllp_ofc,
    input logic [STACKS-1:0] forward,
    input logic [STACKS-1:0] ser_valid,
    input logic [STACKS-1:0] ser_last,

    input logic       msg_valid,
    input logic       msg_stack,
    input logic [7:0] msg_code,

    input ptm_arb_rx_ev_t events
);

  localparam int BEATS = DLLP_BITS / DLLP_W;

  ptm_link_e                 ad_state;
  logic                      adapter_down;
  logic      [   STACKS-1:0] stack_open;
  logic      [   STACKS-1:0] second;
  logic                      ad_second;
  logic                      ad_beat0;
  logic                      ad_beat1;
  logic                      ad_msg;
  logic                      ad_stack;
  logic      [          7:0] ad_code;
  logic      [   BEAT_W-1:0] ad_clean;
  logic      [   STACKS-1:0] routed_data;
  logic      [   STACKS-1:0] routed_open;
  logic                      gap_after_beat0;
  logic      [   STACKS-1:0] prev_dllp_ofc;
  int                        frame_beat      [STACKS];
  logic      [DLLP_BITS-1:0] frame_word      [STACKS];
  logic      [DLLP_BITS-1:0] whole           [STACKS];
  logic      [   STACKS-1:0] last;

  assign ad_state = ptm_link_e'(ad_pl_state_sts);
  assign adapter_down = (ad_state == LINK_RESET) || (ad_state == LINK_ERROR);

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      stack_open[s] = active[s] && (link_state != LINK_RESET);
    end
  end

  // adapter beat pairs, a delivery that starts in the adapter's first Reset cycle included
  assign ad_beat0 = ad_pl_valid && !ad_second;
  assign ad_beat1 = ad_pl_valid && ad_second;

  always_comb begin
    ad_clean = ad_pl_data;
    if (!ad_second) begin
      ad_clean[STACK_BIT] = 1'b0;
      ad_clean[MSG_BIT]   = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ad_second <= 1'b0;
      ad_msg    <= 1'b0;
      ad_stack  <= 1'b0;
      ad_code   <= '0;
    end else begin
      ad_second <= ad_beat0;
      if (ad_beat0) begin
        ad_msg   <= ad_pl_data[MSG_BIT];
        ad_stack <= ad_pl_data[STACK_BIT];
        ad_code  <= ad_pl_data[MSG_CODE_LSB+:8];
      end
    end
  end

  // what the pair that completed in the previous cycle was, and how it was routed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      routed_data     <= '0;
      routed_open     <= '0;
      gap_after_beat0 <= 1'b0;
      prev_dllp_ofc   <= '0;
    end else begin
      routed_open     <= stack_open;
      gap_after_beat0 <= ad_second && !ad_pl_valid;
      prev_dllp_ofc   <= pl_dllp_ofc;
      for (int s = 0; s < STACKS; s++) begin
        routed_data[s] <= ad_beat1 && !ad_msg && (ad_stack == 1'(s));
      end
    end
  end

  // delivered beat pairs, as a stack frames them
  always_ff @(posedge clk) begin
    if (!rst_n) second <= '0;
    else second <= pl_valid & ~second;
  end

  // pl_dllp framing, restarted where the adapter's Reset cuts a DLLP off
  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      last[s]  = (frame_beat[s] == BEATS - 1);
      whole[s] = frame_word[s] | (DLLP_BITS'(pl_dllp[s]) << (frame_beat[s] * DLLP_W));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STACKS; s++) begin
      if (!rst_n || adapter_down) begin
        frame_beat[s] <= 0;
        frame_word[s] <= '0;
      end else if (pl_dllp_valid[s]) begin
        frame_beat[s] <= last[s] ? 0 : frame_beat[s] + 1;
        frame_word[s] <= last[s] ? '0 : whole[s];
      end
    end
  end

  // Checks are disabled on the sampled reset. A testbench may drive rst_n at the clock edge,
  // and the current value would then turn the checks on one edge before the design leaves reset.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // flit delivery
  one_stack_at_a_time :
  assert property ($onehot0(pl_valid))
  else $error("pl_valid high for both stacks");

  message_one_cycle :
  assert property (msg_valid |=> !msg_valid)
  else $error("msg.rx_valid high for two cycles");

  message_never_missed :
  assert property (ad_beat1 && ad_msg |-> msg_valid)
  else $error("message flit not reported");

  message_from_message_flit :
  assert property (msg_valid |-> ad_beat1 && ad_msg && msg_stack == ad_stack && msg_code == ad_code)
  else $error("message pulse without a message flit on ad_pl_data");

  partial_only_on_gap :
  assert property (events.partial |-> gap_after_beat0)
  else $error("partial flit reported after a whole pair");

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    no_lone_beat0 :
    assert property (second[s] |-> pl_valid[s])
    else $error("stack %0d: beat 0 on pl_valid without beat 1 in the next cycle", s);

    stack_bits_clear :
    assert property (pl_valid[s] && !second[s] |-> pl_data[s][STACK_BIT] == 1'b0
        && pl_data[s][MSG_BIT] == 1'b0)
    else $error("stack %0d: byte 0 bits 7:6 set on pl_data", s);

    beat_as_received :
    assert property (pl_valid[s] |-> pl_data[s] == $past(ad_clean, 2))
    else $error("stack %0d: pl_data differs from the beat on ad_pl_data two cycles before", s);

    data_flit_of_stack :
    assert property (pl_valid[s] && !second[s] |-> routed_data[s])
    else $error("stack %0d: delivered beat 0 is not a data flit of this stack", s);

    delivery_to_open_stack :
    assert property (pl_valid[s] && !second[s] |-> routed_open[s])
    else $error("stack %0d: flit delivered while the stack showed Reset at its routing", s);

    dropped_for_closed_stack :
    assert property (events.flit_dropped[s] |-> routed_data[s] && !routed_open[s])
    else $error("stack %0d: flit dropped while the stack was open", s);

    data_flit_routed :
    assert property (routed_data[s] |-> events.flit_dropped[s] || (pl_valid[s] && !second[s]))
    else $error("stack %0d: data flit neither delivered nor dropped", s);

    delivered_at_beat1 :
    assert property (events.flit_delivered[s] == (pl_valid[s] && second[s]))
    else $error("stack %0d: flit_delivered does not match beat 1 on pl_valid", s);

    // DLLPs
    serializer_free :
    assert property (forward[s] |-> !ser_valid[s] || ser_last[s])
    else $error("stack %0d: DLLP forwarded while the serializer is busy", s);

    dllp_beats_consecutive :
    assert property (pl_dllp_valid[s] && !last[s] && !adapter_down |=> pl_dllp_valid[s])
    else $error("stack %0d: pl_dllp DLLP interrupted", s);

    dllp_ofc_constant :
    assert property (pl_dllp_valid[s] && !last[s] && !adapter_down |=>
        pl_dllp_ofc[s] == prev_dllp_ofc[s])
    else $error("stack %0d: pl_dllp_ofc changed inside a DLLP", s);

    dllp_not_zero :
    assert property (pl_dllp_valid[s] && last[s] |-> whole[s] != '0)
    else $error("stack %0d: all-zero DLLP on pl_dllp", s);

    dllp_no_false_marker :
    assert property (pl_dllp_valid[s] && last[s] && pl_dllp_ofc[s] |-> !whole[s][MARKER_BIT])
    else $error("stack %0d: Optimized_Update_FC with bit 31 set on pl_dllp", s);

    dllp_low_after_adapter_reset :
    assert property (adapter_down |=> !pl_dllp_valid[s])
    else $error("stack %0d: pl_dllp_valid high after the adapter showed Reset", s);
  end

  // one outcome per looked-up DLLP
  dllp_one_outcome :
  assert property ($onehot0(
      {events.dllp_forwarded, events.dllp_dropped, events.dllp_malformed, events.dllp_unmapped}
  ))
  else $error("more than one outcome for one received DLLP");

endmodule

bind ptm_arb_rx ptm_arb_rx_checker #(
    .DLLP_W(DLLP_W)
) u_rx_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .active         (cfg.active),
    .link_state     (cfg.link_state),
    .ad_pl_state_sts(ad_pl_state_sts),
    .ad_pl_valid    (ad_pl_valid),
    .ad_pl_data     (ad_pl_data),
    .pl_valid       (pl_valid),
    .pl_data        (pl_data),
    .pl_dllp_valid  (pl_dllp_valid),
    .pl_dllp        (pl_dllp),
    .pl_dllp_ofc    (pl_dllp_ofc),
    .forward        (forward),
    .ser_valid      (ser_valid),
    .ser_last       (ser_last),
    .msg_valid      (msg.rx_valid),
    .msg_stack      (msg.rx_stack),
    .msg_code       (msg.rx_code),
    .events         (ev.rx)
);
