// Cover points of the arbiter's test plan rows, on the ports of both arbiters and testbench state
module ptm_sys_cover
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n           [2],
    input logic              s_lp_valid      [2][2],
    input logic              s_pl_trdy       [2][2],
    input logic              s_lp_dllp_valid [2][2],
    input logic              s_pl_valid      [2][2],
    input logic              s_pl_dllp_valid [2][2],
    input logic [       1:0] s_pl_state_sts  [2][2],
    input logic              ad_lp_valid     [2],
    input beat_t             ad_lp_data      [2],
    input logic              ad_pl_trdy      [2],
    input logic              ad_pl_valid     [2],
    input beat_t             ad_pl_data      [2],
    input logic [       1:0] ad_pl_state_sts [2],
    input logic              psel            [4],
    input logic              penable         [4],
    input logic              pwrite          [4],
    input logic [      11:0] paddr           [4],
    input logic [      31:0] pwdata          [4],
    input logic [       3:0] pstrb           [4],
    input logic              pready          [4]
);

  localparam int DLLP_BEATS = 32 / DLLP_W;
  // the arbiter's APB port of an end is 2 * end + 1
  localparam int ARBITER_PORT = 1;
  localparam logic [11:0] ADDR_CTRL = 12'(ptm_sys_pkg::PTM_ARB_CTRL);
  localparam logic [7:0] CODE_ACTIVE = 8'(ptm_sys_pkg::PTM_ARB_MSG_ACTIVE);
  localparam logic [7:0] CODE_RESET = 8'(ptm_sys_pkg::PTM_ARB_MSG_RESET);
  // a transfer this recent counts as traffic in flight
  localparam int IN_FLIGHT_CYCLES = 32;
  // a reset this recent explains the link going down
  localparam int RESET_CAUSE_CYCLES = 64;
  // the far end follows a reset within a few round trips
  localparam int FOLLOW_CYCLES = 2000;

  typedef enum int {
    // messages and received flits
    EV_MSG_UNKNOWN,
    EV_MSG_UNEXPECTED,
    EV_RX_FLIT_STACK_RESET,
    EV_DELIVER_IN_RETRAIN,
    // enables
    EV_DISABLE_ONE_END,
    EV_DISABLE_BOTH_ENDS,
    EV_DISABLE_TWICE,
    EV_DISABLE_MID_TRAFFIC,
    EV_DISABLE_MID_FLIT,
    EV_DISABLE_MID_DLLP,
    EV_FAR_FOLLOWS_DISABLE,
    // resets and link events
    EV_RESET_A_MID_TRAFFIC,
    EV_RESET_B_MID_TRAFFIC,
    EV_RESET_IN_DELIVERY,
    EV_FAR_FOLLOWS_RESET,
    EV_LINK_ERROR_MID_TRAFFIC,
    EV_RETRAIN_MID_TRAFFIC,
    EV_APB_AFTER_RESET_A,
    EV_APB_AFTER_RESET_B,
    EV_RESET_ONE_CYCLE,
    EV_ALL_STACKS_DELIVERED,
    // rows of the virtual link table
    EV_HS_RESET_GRANTED,
    EV_HS_ACTIVE_GRANTED,
    EV_HS_ACTIVE_WITHDRAWN,
    EV_HS_DISABLE_ACTIVE,
    EV_HS_DISABLE_WAITING,
    EV_HS_REENABLE_WAITING,
    EV_HS_REENABLE_RESET_OWED,
    EV_HS_ACTIVE_RX_ENABLED,
    EV_HS_ACTIVE_RX_SENT,
    EV_HS_ACTIVE_RX_HELD,
    EV_HS_RESET_RX_ACTIVE,
    EV_HS_RESET_RX_CROSSED,
    EV_HS_LINK_DOWN,
    EV_HS_RETRAIN,
    EV_COUNT
  } event_e;

  logic [EV_COUNT-1:0] raised;
  logic [EV_COUNT-1:0] seen;
  longint edges;

  // per end
  logic rst_previous[2];
  logic low_before[2];
  logic [1:0] ad_before[2];
  logic [1:0] ad_before_previous[2];
  int since_rst[2];
  int since_out[2];
  logic [1:0] enables[2];
  bit follow_reset[2];
  longint follow_reset_until[2];
  int low_edges[2];
  bit reset_in_traffic[2];

  // per end and stack at the stack ports
  bit tx_second[2][2];
  bit rx_second[2][2];
  int dllp_beat[2][2];
  int since_tx[2][2];
  int since_rx[2][2];
  longint disabled_at[2][2];
  // since the last disable of an Active stack: enabled again, and Reset shown at this end
  bit after_disable[2][2];
  bit enabled_again[2][2];
  bit reset_shown[2][2];
  bit one_end[2][2];
  bit follow_disable[2][2];
  bit got_flit[2][2];
  bit got_dllp[2][2];

  // The handshake flags, followed from the ports as the arbiter applies its events: the grant
  // loaded at the last edge, then the message received there, the enable written an edge
  // before, and the adapter's state.
  bit sent[2][2];
  bit got[2][2];
  bit reset_owed[2][2];
  bit enabled[2][2];
  bit out_second[2];
  bit shown_before[2];
  bit moved_before[2];
  bit in_second[2];
  beat_t in_beat0[2];
  bit received[2];
  int received_stack[2];
  logic [7:0] received_code[2];
  bit written[2];
  logic [1:0] written_value[2];
  bit held_written[2];
  logic [1:0] held_value[2];

  function automatic bit down(logic [1:0] state);
    return state inside {LINK_RESET, LINK_ERROR};
  endfunction

  function automatic bit active(int side, int stack);
    return s_pl_state_sts[side][stack] != LINK_RESET;
  endfunction

  function automatic void forget(int side, int stack);
    sent[side][stack] = 1'b0;
    got[side][stack] = 1'b0;
    reset_owed[side][stack] = 1'b0;
  endfunction

  function automatic void grant(int side, int stack, logic [7:0] code);
    if (code == CODE_RESET) begin
      if (reset_owed[side][stack]) raised[EV_HS_RESET_GRANTED] = 1'b1;
      reset_owed[side][stack] = 1'b0;
    end else if (code == CODE_ACTIVE) begin
      if (enabled[side][stack] && !sent[side][stack] && !reset_owed[side][stack])
        raised[EV_HS_ACTIVE_GRANTED] = 1'b1;
      sent[side][stack] = 1'b1;
    end
  endfunction

  function automatic void receive(int side, int stack, logic [7:0] code);
    if (code == CODE_ACTIVE) begin
      if (got[side][stack]) begin
        raised[EV_MSG_UNEXPECTED] = 1'b1;
      end else if (enabled[side][stack]) begin
        raised[EV_HS_ACTIVE_RX_ENABLED] = 1'b1;
        got[side][stack] = 1'b1;
      end else if (sent[side][stack]) begin
        raised[EV_HS_ACTIVE_RX_SENT] = 1'b1;
        sent[side][stack] = 1'b0;
        reset_owed[side][stack] = 1'b1;
      end else begin
        raised[EV_HS_ACTIVE_RX_HELD] = 1'b1;
        got[side][stack] = 1'b1;
      end
    end else if (code == CODE_RESET) begin
      if (sent[side][stack] && got[side][stack]) begin
        raised[EV_HS_RESET_RX_ACTIVE] = 1'b1;
        forget(side, stack);
      end else if (!got[side][stack]) begin
        raised[EV_HS_RESET_RX_CROSSED] = 1'b1;
      end else begin
        raised[EV_MSG_UNEXPECTED] = 1'b1;
      end
    end
  endfunction

  function automatic void enable(int side, logic [1:0] value);
    for (int stack = 0; stack < 2; stack++) begin
      if (enabled[side][stack] && !value[stack]) begin
        if (sent[side][stack] && got[side][stack]) begin
          raised[EV_HS_DISABLE_ACTIVE] = 1'b1;
          sent[side][stack] = 1'b0;
          got[side][stack] = 1'b0;
          reset_owed[side][stack] = 1'b1;
        end else if (!sent[side][stack]) begin
          raised[EV_HS_ACTIVE_WITHDRAWN] = 1'b1;
        end else begin
          raised[EV_HS_DISABLE_WAITING] = 1'b1;
        end
      end
      if (!enabled[side][stack] && value[stack]) begin
        if (reset_owed[side][stack]) raised[EV_HS_REENABLE_RESET_OWED] = 1'b1;
        else if (sent[side][stack] && !got[side][stack]) raised[EV_HS_REENABLE_WAITING] = 1'b1;
      end
      enabled[side][stack] = value[stack];
    end
  endfunction

  // handshake events of the last edge, then this edge's for the next step
  function automatic void handshake(int side);
    bit shown_new = ad_lp_valid[side] && (!shown_before[side] || moved_before[side]);
    bit moved = ad_lp_valid[side] && ad_pl_trdy[side];
    if (!rst_n[side]) begin
      for (int stack = 0; stack < 2; stack++) begin
        forget(side, stack);
        enabled[side][stack] = 1'b0;
      end
      received[side] = 1'b0;
      written[side] = 1'b0;
      held_written[side] = 1'b0;
    end else if (!low_before[side]) begin
      if (shown_new && !out_second[side] && ad_lp_data[side][6])
        grant(side, int'(ad_lp_data[side][7]), ad_lp_data[side][8*4+:8]);
      if (received[side]) receive(side, received_stack[side], received_code[side]);
      if (held_written[side]) enable(side, held_value[side]);
      if (down(ad_before[side])) begin
        if (!down(ad_before_previous[side]))
          for (int stack = 0; stack < 2; stack++)
            if (sent[side][stack] || got[side][stack] || reset_owed[side][stack])
              raised[EV_HS_LINK_DOWN] = 1'b1;
        forget(side, 0);
        forget(side, 1);
      end
      if (ad_before[side] == LINK_RETRAIN && ad_before_previous[side] == LINK_ACTIVE &&
          ((sent[side][0] && got[side][0]) || (sent[side][1] && got[side][1])))
        raised[EV_HS_RETRAIN] = 1'b1;
    end

    if (!rst_n[side] || down(ad_pl_state_sts[side])) out_second[side] = 1'b0;
    else if (moved) out_second[side] = !out_second[side];
    received[side] = 1'b0;
    if (!rst_n[side] || !ad_pl_valid[side]) begin
      in_second[side] = 1'b0;
    end else if (!in_second[side]) begin
      in_beat0[side] = ad_pl_data[side];
      in_second[side] = 1'b1;
    end else begin
      automatic int stack = int'(in_beat0[side][7]);
      automatic logic [7:0] code = in_beat0[side][8*4+:8];
      in_second[side] = 1'b0;
      if (!in_beat0[side][6]) begin
        // the stack's state in the cycle after beat 0 decides
        if (!active(side, stack)) raised[EV_RX_FLIT_STACK_RESET] = 1'b1;
      end else if (code == CODE_ACTIVE || code == CODE_RESET) begin
        received[side] = 1'b1;
        received_stack[side] = stack;
        received_code[side] = code;
      end else begin
        raised[EV_MSG_UNKNOWN] = 1'b1;
      end
    end
    held_written[side] = written[side];
    held_value[side] = written_value[side];
    written[side] = rst_n[side] && ctrl_written(side);
    written_value[side] = pwdata[2*side+ARBITER_PORT][1:0];
    shown_before[side] = ad_lp_valid[side] && rst_n[side];
    moved_before[side] = moved;
    ad_before_previous[side] = ad_before[side];
    ad_before[side] = ad_pl_state_sts[side];
    low_before[side] = !rst_n[side];
  endfunction

  function automatic bit ctrl_written(int side);
    int port = 2 * side + ARBITER_PORT;
    return psel[port] && penable[port] && pready[port] && pwrite[port] &&
        paddr[port] == ADDR_CTRL && pstrb[port][0];
  endfunction

  // a write of CTRL at an end, as the stacks at both ends stand when it completes
  function automatic void ctrl_write(int side, logic [1:0] value);
    int far = 1 - side;
    for (int stack = 0; stack < 2; stack++) begin
      if (enables[side][stack] && !value[stack]) begin
        // a second disable before the stack is Active again
        if (after_disable[side][stack] && enabled_again[side][stack])
          raised[EV_DISABLE_TWICE] = 1'b1;
        if (active(side, stack)) begin
          if (since_tx[side][stack] < IN_FLIGHT_CYCLES && since_rx[side][stack] < IN_FLIGHT_CYCLES)
            raised[EV_DISABLE_MID_TRAFFIC] = 1'b1;
          if (tx_second[side][stack]) raised[EV_DISABLE_MID_FLIT] = 1'b1;
          if (dllp_beat[side][stack] != 0) raised[EV_DISABLE_MID_DLLP] = 1'b1;
          if (disabled_at[far][stack] == edges) raised[EV_DISABLE_BOTH_ENDS] = 1'b1;
          disabled_at[side][stack] = edges;
          after_disable[side][stack] = 1'b1;
          enabled_again[side][stack] = 1'b0;
          reset_shown[side][stack] = 1'b0;
          one_end[side][stack] = enables[far][stack];
          follow_disable[side][stack] = enables[far][stack] && active(far, stack);
        end
      end
      if (!enables[side][stack] && value[stack]) enabled_again[side][stack] = 1'b1;
    end
    enables[side] = value;
  endfunction

  initial begin
    seen = '0;
    edges = 0;
    for (int side = 0; side < 2; side++) begin
      rst_previous[side] = 1'b0;
      low_before[side] = 1'b1;
      ad_before[side] = LINK_RESET;
      ad_before_previous[side] = LINK_RESET;
      since_rst[side] = 0;
      since_out[side] = 1 << 30;
      enables[side] = 2'b00;
      follow_reset[side] = 1'b0;
      low_edges[side] = 0;
      reset_in_traffic[side] = 1'b0;
      for (int stack = 0; stack < 2; stack++) begin
        since_tx[side][stack] = 1 << 30;
        since_rx[side][stack] = 1 << 30;
        disabled_at[side][stack] = -(1 << 30);
        forget(side, stack);
        enabled[side][stack] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bit in_flight;
    raised = '0;
    edges++;
    in_flight = since_out[0] < IN_FLIGHT_CYCLES && since_out[1] < IN_FLIGHT_CYCLES;

    for (int side = 0; side < 2; side++) begin
      automatic int far = 1 - side;
      automatic int port = 2 * side + ARBITER_PORT;

      // the reset of one end
      if (!rst_n[side] && rst_previous[side]) begin
        reset_in_traffic[side] = rst_n[far] && in_flight;
        if (reset_in_traffic[side])
          raised[side == 0 ? EV_RESET_A_MID_TRAFFIC : EV_RESET_B_MID_TRAFFIC] = 1'b1;
        if ((ad_pl_valid[side] && !in_second[side] && !ad_pl_data[side][6]) ||
            (in_second[side] && !in_beat0[side][6]))
          raised[EV_RESET_IN_DELIVERY] = 1'b1;
        for (int stack = 0; stack < 2; stack++)
          if (s_pl_valid[side][stack] && !rx_second[side][stack])
            raised[EV_RESET_IN_DELIVERY] = 1'b1;
        if (active(0, 0) && active(0, 1) && active(1, 0) && active(1, 1)) begin
          follow_reset[side] = 1'b1;
          follow_reset_until[side] = edges + FOLLOW_CYCLES;
        end
      end
      if (follow_reset[side]) begin
        if (rst_n[far] && !active(far, 0) && !active(far, 1)) begin
          raised[EV_FAR_FOLLOWS_RESET] = 1'b1;
          follow_reset[side] = 1'b0;
        end
        if (edges > follow_reset_until[side]) follow_reset[side] = 1'b0;
      end
      if (rst_n[side] && !rst_previous[side] && psel[port] && penable[port] && pready[port]) begin
        raised[side == 0 ? EV_APB_AFTER_RESET_A : EV_APB_AFTER_RESET_B] = 1'b1;
        if (low_edges[side] == 1 && reset_in_traffic[side]) raised[EV_RESET_ONE_CYCLE] = 1'b1;
      end

      // link events not caused by a reset
      if (rst_n[0] && rst_n[1] && since_rst[0] > RESET_CAUSE_CYCLES &&
          since_rst[1] > RESET_CAUSE_CYCLES && in_flight && ad_before[side] == LINK_ACTIVE) begin
        if (ad_pl_state_sts[side] == LINK_ERROR) raised[EV_LINK_ERROR_MID_TRAFFIC] = 1'b1;
        if (ad_pl_state_sts[side] == LINK_RETRAIN) raised[EV_RETRAIN_MID_TRAFFIC] = 1'b1;
      end

      if (!rst_n[side]) begin
        enables[side] = 2'b00;
        for (int stack = 0; stack < 2; stack++) begin
          tx_second[side][stack] = 1'b0;
          rx_second[side][stack] = 1'b0;
          dllp_beat[side][stack] = 0;
          after_disable[side][stack] = 1'b0;
          one_end[side][stack] = 1'b0;
          follow_disable[side][stack] = 1'b0;
          got_flit[side][stack] = 1'b0;
          got_dllp[side][stack] = 1'b0;
        end
      end else begin
        if (ctrl_written(side)) ctrl_write(side, pwdata[port][1:0]);

        for (int stack = 0; stack < 2; stack++) begin
          // stack ports, framed from the stack's entry into Active
          if (!active(side, stack)) begin
            tx_second[side][stack] = 1'b0;
            dllp_beat[side][stack] = 0;
          end
          if (down(ad_pl_state_sts[side])) dllp_beat[side][stack] = 0;
          if (s_lp_valid[side][stack] && s_pl_trdy[side][stack]) begin
            tx_second[side][stack] = !tx_second[side][stack];
            since_tx[side][stack] = 0;
          end
          if (s_lp_dllp_valid[side][stack] &&
              s_pl_state_sts[side][stack] inside {LINK_ACTIVE, LINK_RETRAIN})
            dllp_beat[side][stack] = (dllp_beat[side][stack] + 1) % DLLP_BEATS;
          if (s_pl_valid[side][stack]) begin
            rx_second[side][stack] = !rx_second[side][stack];
            since_rx[side][stack] = 0;
            got_flit[side][stack] = 1'b1;
            if (s_pl_state_sts[side][stack] == LINK_RETRAIN) raised[EV_DELIVER_IN_RETRAIN] = 1'b1;
          end else begin
            rx_second[side][stack] = 1'b0;
          end
          if (s_pl_dllp_valid[side][stack]) got_dllp[side][stack] = 1'b1;

          // stack states after a disable at this end
          if (after_disable[side][stack]) begin
            if (!active(side, stack)) reset_shown[side][stack] = 1'b1;
            else if (reset_shown[side][stack]) begin
              if (one_end[side][stack] && enabled_again[side][stack] && active(far, stack))
                raised[EV_DISABLE_ONE_END] = 1'b1;
              if (active(far, stack)) after_disable[side][stack] = 1'b0;
            end
          end
          if (!enables[far][stack] || !rst_n[far]) begin
            one_end[side][stack] = 1'b0;
            follow_disable[side][stack] = 1'b0;
          end
          if (down(ad_pl_state_sts[far])) follow_disable[side][stack] = 1'b0;
          if (follow_disable[side][stack] && !active(far, stack)) begin
            raised[EV_FAR_FOLLOWS_DISABLE] = 1'b1;
            follow_disable[side][stack] = 1'b0;
          end
        end
      end

      since_rst[side] = rst_n[side] ? since_rst[side] + 1 : 0;
      low_edges[side] = rst_n[side] ? 0 : low_edges[side] + 1;
      since_out[side] = ad_lp_valid[side] && ad_pl_trdy[side] ? 0 : since_out[side] + 1;
      for (int stack = 0; stack < 2; stack++) begin
        since_tx[side][stack]++;
        since_rx[side][stack]++;
      end
      rst_previous[side] = rst_n[side];
    end

    for (int side = 0; side < 2; side++) handshake(side);

    if (got_flit[0][0] && got_flit[0][1] && got_flit[1][0] && got_flit[1][1] &&
        got_dllp[0][0] && got_dllp[0][1] && got_dllp[1][0] && got_dllp[1][1])
      raised[EV_ALL_STACKS_DELIVERED] = 1'b1;

    seen <= raised;
  end

  // bad messages and received flits
  msg_unknown_code :
  cover property (@(posedge clk) seen[EV_MSG_UNKNOWN]);
  msg_unexpected :
  cover property (@(posedge clk) seen[EV_MSG_UNEXPECTED]);
  rx_flit_stack_reset :
  cover property (@(posedge clk) seen[EV_RX_FLIT_STACK_RESET]);

  // enables
  disable_one_end :
  cover property (@(posedge clk) seen[EV_DISABLE_ONE_END]);
  disable_both_ends :
  cover property (@(posedge clk) seen[EV_DISABLE_BOTH_ENDS]);
  disable_twice :
  cover property (@(posedge clk) seen[EV_DISABLE_TWICE]);
  disable_mid_traffic :
  cover property (@(posedge clk) seen[EV_DISABLE_MID_TRAFFIC]);
  disable_mid_flit :
  cover property (@(posedge clk) seen[EV_DISABLE_MID_FLIT]);
  disable_mid_dllp :
  cover property (@(posedge clk) seen[EV_DISABLE_MID_DLLP]);
  far_follows_disable :
  cover property (@(posedge clk) seen[EV_FAR_FOLLOWS_DISABLE]);

  // resets and link events
  reset_a_mid_traffic :
  cover property (@(posedge clk) seen[EV_RESET_A_MID_TRAFFIC]);
  reset_b_mid_traffic :
  cover property (@(posedge clk) seen[EV_RESET_B_MID_TRAFFIC]);
  reset_in_delivery :
  cover property (@(posedge clk) seen[EV_RESET_IN_DELIVERY]);
  far_follows_reset :
  cover property (@(posedge clk) seen[EV_FAR_FOLLOWS_RESET]);
  link_error_mid_traffic :
  cover property (@(posedge clk) seen[EV_LINK_ERROR_MID_TRAFFIC]);
  retrain_mid_traffic :
  cover property (@(posedge clk) seen[EV_RETRAIN_MID_TRAFFIC]);
  apb_after_reset_a :
  cover property (@(posedge clk) seen[EV_APB_AFTER_RESET_A]);
  apb_after_reset_b :
  cover property (@(posedge clk) seen[EV_APB_AFTER_RESET_B]);
  reset_one_cycle :
  cover property (@(posedge clk) seen[EV_RESET_ONE_CYCLE]);

  // rows of the virtual link table that a correct far end can bring about
  hs_reset_granted :
  cover property (@(posedge clk) seen[EV_HS_RESET_GRANTED]);
  hs_active_granted :
  cover property (@(posedge clk) seen[EV_HS_ACTIVE_GRANTED]);
  hs_active_withdrawn :
  cover property (@(posedge clk) seen[EV_HS_ACTIVE_WITHDRAWN]);
  hs_disable_active :
  cover property (@(posedge clk) seen[EV_HS_DISABLE_ACTIVE]);
  hs_disable_waiting :
  cover property (@(posedge clk) seen[EV_HS_DISABLE_WAITING]);
  hs_reenable_waiting :
  cover property (@(posedge clk) seen[EV_HS_REENABLE_WAITING]);
  hs_reenable_reset_owed :
  cover property (@(posedge clk) seen[EV_HS_REENABLE_RESET_OWED]);
  hs_active_rx_enabled :
  cover property (@(posedge clk) seen[EV_HS_ACTIVE_RX_ENABLED]);
  hs_active_rx_sent :
  cover property (@(posedge clk) seen[EV_HS_ACTIVE_RX_SENT]);
  hs_active_rx_held :
  cover property (@(posedge clk) seen[EV_HS_ACTIVE_RX_HELD]);
  hs_reset_rx_active :
  cover property (@(posedge clk) seen[EV_HS_RESET_RX_ACTIVE]);
  hs_reset_rx_crossed :
  cover property (@(posedge clk) seen[EV_HS_RESET_RX_CROSSED]);
  hs_link_down :
  cover property (@(posedge clk) seen[EV_HS_LINK_DOWN]);
  hs_retrain :
  cover property (@(posedge clk) seen[EV_HS_RETRAIN]);
  hs_deliver_in_retrain :
  cover property (@(posedge clk) seen[EV_DELIVER_IN_RETRAIN]);

  // every stack at both ends takes flits and DLLPs at this build's width
  if (DLLP_W == 16) begin : g_w16
    all_stacks_delivered :
    cover property (@(posedge clk) seen[EV_ALL_STACKS_DELIVERED]);
  end else begin : g_w32
    all_stacks_delivered :
    cover property (@(posedge clk) seen[EV_ALL_STACKS_DELIVERED]);
  end

endmodule

bind ptm_sys_tb ptm_sys_cover #(
    .DLLP_W(DLLP_W)
) u_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_lp_valid     (s_lp_valid),
    .s_pl_trdy      (s_pl_trdy),
    .s_lp_dllp_valid(s_lp_dllp_valid),
    .s_pl_valid     (s_pl_valid),
    .s_pl_dllp_valid(s_pl_dllp_valid),
    .s_pl_state_sts (s_pl_state_sts),
    .ad_lp_valid    (ad_lp_valid),
    .ad_lp_data     (ad_lp_data),
    .ad_pl_trdy     (ad_pl_trdy),
    .ad_pl_valid    (ad_pl_valid),
    .ad_pl_data     (ad_pl_data),
    .ad_pl_state_sts(ad_pl_state_sts),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready)
);
