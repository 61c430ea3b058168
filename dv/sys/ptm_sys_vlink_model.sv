// Reference of one end's virtual link handshake: follows the messages granted and received, the
// enables and the adapter's state, and checks each stack's state and every message grant
module ptm_sys_vlink_model
  import ptm_pkg::*;
  import ptm_tb_pkg::*;
  import ptm_sys_pkg::*;
#(
    parameter int SIDE = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] ad_state,
    input logic [ 1:0] state_0,
    input logic [ 1:0] state_1,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        lp_valid,
    input beat_t       lp_data,
    input logic        pl_trdy,
    input logic        pl_valid,
    input beat_t       pl_data
);

  localparam int side = SIDE;

  // the tx beat framing, as the adapter counts it
  bit out_beat_one;
  bit shown_before;
  bit moved_before;
  bit start_possible;

  // events sampled at the previous edge
  bit received;
  int received_stack;
  int received_code;
  bit written;
  logic [1:0] written_enables;
  bit held_written;
  logic [1:0] held_enables;
  logic [1:0] ad_before = LINK_RESET;
  bit low_before = 1'b1;

  bit in_beat_one;
  beat_t in_beat0;

  function automatic bit owes_reset(int stack);
    return vlink_reset_owed[side][stack];
  endfunction

  function automatic bit owes_active(int stack);
    return vlink_enabled[side][stack] && !vlink_sent[side][stack];
  endfunction

  function automatic bit owes_any(int stack);
    return owes_reset(stack) || owes_active(stack);
  endfunction

  function automatic void forget(int stack);
    vlink_sent[side][stack] = 1'b0;
    vlink_got[side][stack] = 1'b0;
    vlink_reset_owed[side][stack] = 1'b0;
  endfunction

  function automatic void grant(int stack, int code);
    string name = message_name(code, stack);
    if (stack == 1 && owes_any(0))
      tb_error($sformatf("end %s: %s granted while a message of stack 0 was owed", end_name(side),
                         name));
    if (code == PTM_ARB_MSG_RESET) begin
      if (!owes_reset(stack))
        tb_error($sformatf("end %s: %s granted, none was owed", end_name(side), name));
      vlink_reset_owed[side][stack] = 1'b0;
    end else if (code == PTM_ARB_MSG_ACTIVE) begin
      if (owes_reset(stack) || !owes_active(stack))
        tb_error($sformatf("end %s: %s granted while %s", end_name(side), name,
                           owes_reset(stack) ? "a RESET was owed first" :
                           vlink_sent[side][stack] ? "the last one still stands" :
                           "the stack is disabled"));
      vlink_sent[side][stack] = 1'b1;
    end
  endfunction

  // Every ACTIVE and RESET received counts in CNT_MSG_RX, expected or not.
  function automatic void receive(int stack, int code);
    bit sent = vlink_sent[side][stack];
    bit got = vlink_got[side][stack];
    bit enabled = vlink_enabled[side][stack];
    if (code == PTM_ARB_MSG_ACTIVE || code == PTM_ARB_MSG_RESET) expect_msg_rx[side][stack]++;
    if (code == PTM_ARB_MSG_ACTIVE) begin
      if (got) expect_msg_bad[side][stack]++;
      else if (!enabled && sent) begin
        vlink_sent[side][stack] = 1'b0;
        vlink_reset_owed[side][stack] = 1'b1;
      end else vlink_got[side][stack] = 1'b1;
    end else if (code == PTM_ARB_MSG_RESET) begin
      if (sent && got) begin
        vlink_sent[side][stack] = 1'b0;
        vlink_got[side][stack] = 1'b0;
      end else if (got) expect_msg_bad[side][stack]++;
    end else expect_msg_bad[side][stack]++;
  endfunction

  function automatic void enables(logic [1:0] value);
    for (int stack = 0; stack < 2; stack++) begin
      if (vlink_enabled[side][stack] && !value[stack] && vlink_sent[side][stack] &&
          vlink_got[side][stack]) begin
        vlink_sent[side][stack] = 1'b0;
        vlink_got[side][stack] = 1'b0;
        vlink_reset_owed[side][stack] = 1'b1;
      end
      vlink_enabled[side][stack] = value[stack];
    end
  endfunction

  always @(posedge clk) begin
    automatic logic [1:0] shown_state[2] = '{state_0, state_1};
    automatic bit shown_new = lp_valid === 1'b1 && rst_n && (!shown_before || moved_before);
    automatic bit moved = lp_valid === 1'b1 && pl_trdy === 1'b1;

    if (!rst_n) begin
      for (int stack = 0; stack < 2; stack++) begin
        forget(stack);
        vlink_enabled[side][stack] = 1'b0;
        expect_msg_rx[side][stack] = 0;
        expect_msg_bad[side][stack] = 0;
      end
      received = 1'b0;
      written = 1'b0;
      held_written = 1'b0;
    end else if (!low_before) begin
      // events of the previous edge: a grant, a received message, an enable, the adapter's state
      if (shown_new && !out_beat_one) begin
        if (lp_data[6]) begin
          automatic int stack = lp_data[7];
          automatic int code = lp_data[8*4+:8];
          grant(stack, code);
          msg_granted[side][stack][code_index(code)]++;
          msg_granted_cycle[side][stack][code_index(code)] = cycle;
        end else if (start_possible)
          for (int stack = 0; stack < 2; stack++)
            if (owes_any(stack))
              tb_error($sformatf("end %s: a data flit started while %s was owed", end_name(side),
                                 message_name(owes_reset(stack) ? PTM_ARB_MSG_RESET :
                                              PTM_ARB_MSG_ACTIVE, stack)));
      end else if (start_possible)
        for (int stack = 0; stack < 2; stack++)
          if (owes_any(stack))
            tb_error($sformatf("end %s: no flit started while %s was owed", end_name(side),
                               message_name(owes_reset(stack) ? PTM_ARB_MSG_RESET :
                                            PTM_ARB_MSG_ACTIVE, stack)));
      if (received) begin
        receive(received_stack, received_code);
        msg_received[side][received_stack][code_index(received_code)]++;
        msg_received_cycle[side][received_stack][code_index(received_code)] = cycle - 1;
        msg_received_state[side][received_stack][code_index(received_code)] = ad_before;
      end
      if (held_written) enables(held_enables);
      if (ad_before == LINK_RESET || ad_before == LINK_ERROR) begin
        forget(0);
        forget(1);
      end

      // each stack shows Active exactly while its reference has sent and got
      for (int stack = 0; stack < 2; stack++) begin
        automatic bit active = vlink_sent[side][stack] && vlink_got[side][stack];
        if (active != (shown_state[stack] != LINK_RESET))
          tb_error($sformatf("end %s: stack %0d shows %s, the handshake has sent %0d got %0d",
                             end_name(side), stack, state_name(shown_state[stack]),
                             vlink_sent[side][stack], vlink_got[side][stack]));
      end
    end

    // this edge's events, for the next step
    if (!rst_n || ad_state == LINK_RESET || ad_state == LINK_ERROR) out_beat_one = 1'b0;
    else if (moved) out_beat_one = !out_beat_one;
    received = 1'b0;
    if (!rst_n) in_beat_one = 1'b0;
    else if (pl_valid === 1'b1) begin
      if (!in_beat_one) begin
        in_beat0 = pl_data;
        in_beat_one = 1'b1;
      end else begin
        in_beat_one = 1'b0;
        if (in_beat0[6]) begin
          received = 1'b1;
          received_stack = in_beat0[7];
          received_code = in_beat0[8*4+:8];
        end
      end
    end else in_beat_one = 1'b0;
    held_written = written;
    held_enables = written_enables;
    written = rst_n && psel && penable && pwrite && pready && paddr == PTM_ARB_CTRL[11:0] &&
        pstrb[0];
    written_enables = pwdata[1:0];
    start_possible = rst_n && ad_state == LINK_ACTIVE &&
        (lp_valid !== 1'b1 || (moved && !out_beat_one));
    shown_before = lp_valid === 1'b1 && rst_n;
    moved_before = moved;
    ad_before = ad_state;
    low_before = !rst_n;
  end

endmodule
