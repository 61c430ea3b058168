// Looped two-stack system: settings, arbiter register names and the stack-level scoreboard
package ptm_sys_pkg;
  import ptm_pkg::*;
  import ptm_tb_pkg::*;

  localparam int END_A = 0;
  localparam int END_B = 1;
  localparam int BOTH_ENDS = 2;
  localparam int BOTH_STACKS = 2;

  // arbiter registers, as sw/ptm_arb_regs.h names them
  localparam int unsigned PTM_ARB_ID = 32'h000;
  localparam int unsigned PTM_ARB_CTRL = 32'h004;
  localparam int unsigned PTM_ARB_STATUS = 32'h008;
  localparam int unsigned PTM_ARB_IRQ_EN = 32'h00C;
  localparam int unsigned PTM_ARB_ERR_STATUS = 32'h010;
  localparam int unsigned PTM_ARB_WEIGHT = 32'h014;
  localparam int unsigned PTM_ARB_CNT_RX_UNMAPPED = 32'h040;
  localparam int unsigned PTM_ARB_CNT_RX_PARTIAL = 32'h044;
  localparam int unsigned PTM_ARB_MAP_BASE = 32'h080;
  localparam int unsigned PTM_ARB_CNT_BASE = 32'h100;
  localparam int unsigned PTM_ARB_CNT_STACK_STRIDE = 32'h080;
  localparam int unsigned PTM_ARB_ID_VALUE = 32'h5054_4D41;
  localparam int PTM_ARB_MAP_ROWS = 8;
  localparam int unsigned PTM_ARB_MAP_REPLACE = 32'h1000_0000;
  localparam int unsigned PTM_ARB_MAP_OFC = 32'h2000_0000;
  localparam int PTM_ARB_MAP_STACK_SHIFT = 30;
  localparam int unsigned PTM_ARB_MAP_VALID = 32'h8000_0000;
  localparam int unsigned PTM_ARB_ERR_RX_UNMAPPED = 32'h0001_0000;
  localparam int unsigned PTM_ARB_ERR_RX_PARTIAL = 32'h0002_0000;
  localparam int unsigned PTM_ARB_ERR_MAP_REFUSED = 32'h0004_0000;
  localparam int unsigned PTM_ARB_ERR_ALL = 32'h0007_FFFF;
  localparam int unsigned PTM_ARB_MSG_ACTIVE = 32'h01;
  localparam int unsigned PTM_ARB_MSG_RESET = 32'h02;

  typedef enum int {
    PTM_ARB_CNT_FLIT_TX,
    PTM_ARB_CNT_FLIT_RX,
    PTM_ARB_CNT_FLIT_FLUSH,
    PTM_ARB_CNT_FLIT_RX_DROP,
    PTM_ARB_CNT_FLIT_BITS,
    PTM_ARB_CNT_MSG_TX,
    PTM_ARB_CNT_MSG_RX,
    PTM_ARB_CNT_MSG_BAD,
    PTM_ARB_CNT_DLLP_IN,
    PTM_ARB_CNT_DLLP_TX,
    PTM_ARB_CNT_DLLP_REPLACED,
    PTM_ARB_CNT_DLLP_MALFORMED,
    PTM_ARB_CNT_DLLP_UNMAPPED,
    PTM_ARB_CNT_DLLP_FULL,
    PTM_ARB_CNT_DLLP_OFC_CHANGE,
    PTM_ARB_CNT_DLLP_FLUSH,
    PTM_ARB_CNT_RX_DLLP_FWD,
    PTM_ARB_CNT_RX_DLLP_DROP,
    PTM_ARB_CNT_RX_DLLP_MALFORMED,
    PTM_ARB_STACK_CNT_NUM
  } ptm_arb_cnt_t;

  typedef enum int {
    PTM_ARB_ERR_DLLP_MALFORMED,
    PTM_ARB_ERR_DLLP_UNMAPPED,
    PTM_ARB_ERR_DLLP_FULL,
    PTM_ARB_ERR_DLLP_OFC_CHANGE,
    PTM_ARB_ERR_FLIT_BITS,
    PTM_ARB_ERR_MSG_BAD,
    PTM_ARB_ERR_RX_DROP,
    PTM_ARB_ERR_RX_DLLP_MALFORMED,
    PTM_ARB_STACK_ERR_NUM
  } ptm_arb_err_t;

  function automatic int unsigned PTM_ARB_MAP(int n);
    return PTM_ARB_MAP_BASE + 4 * n;
  endfunction

  function automatic int unsigned PTM_ARB_CNT(int stack, int k);
    return PTM_ARB_CNT_BASE + PTM_ARB_CNT_STACK_STRIDE * stack + 4 * k;
  endfunction

  function automatic int unsigned PTM_ARB_CTRL_EN(int stack);
    return 1 << stack;
  endfunction

  function automatic int unsigned PTM_ARB_STATUS_ACTIVE(int stack);
    return 1 << (4 + stack);
  endfunction

  function automatic int unsigned PTM_ARB_STATUS_SENT(int stack);
    return 1 << (8 + stack);
  endfunction

  function automatic int unsigned PTM_ARB_STATUS_GOT(int stack);
    return 1 << (12 + stack);
  endfunction

  function automatic int unsigned PTM_ARB_WEIGHT_SHIFT(int stack);
    return 8 * stack;
  endfunction

  function automatic int unsigned PTM_ARB_ERR_BIT(int stack, int error_class);
    return 1 << (error_class + PTM_ARB_STACK_ERR_NUM * stack);
  endfunction

  function automatic int unsigned PTM_ARB_MAP_ROW(int stack, bit ofc, bit replace, int match,
                                                  int mask, int xor_value);
    return PTM_ARB_MAP_VALID | ((stack & 1) << PTM_ARB_MAP_STACK_SHIFT) |
        (ofc ? PTM_ARB_MAP_OFC : 0) | (replace ? PTM_ARB_MAP_REPLACE : 0) |
        ((xor_value & 'hFF) << 16) | ((mask & 'hFF) << 8) | (match & 'hFF);
  endfunction

  // arbiter reference: the map table
  import "DPI-C" function chandle ptm_arb_ref_new(input int dllp_w);
  import "DPI-C" function void ptm_arb_ref_map_write(input chandle handle, input int row,
                                                     input int unsigned value);
  import "DPI-C" function int ptm_arb_ref_map_tx(input chandle handle, input int stack_id,
                                                 input int ofc, input int byte0);
  import "DPI-C" function int ptm_arb_ref_map_rx(input chandle handle, input int ofc,
                                                 input int byte0);

  chandle map_model[2];

  // DLLP codes: Update_FC P, NP and Cpl of VC 0 and 1, and two plain types, so that the two
  // stacks' codes fill the adapter's 16 slots after the map
  localparam logic [7:0] STACK1_FC_XOR = 8'h04;
  localparam logic [7:0] STACK1_OTHER_XOR = 8'h08;
  localparam logic [7:0] BAD_RX_CODE = 8'h44;
  localparam logic [7:0] UNMAPPED_CODE = 8'h01;

  // Flit identity in the payload: a tag in byte 16 and the serial, session and index of the flit
  // in its stream, so that a flit found anywhere names the flit the stack sent.
  localparam int ID_SERIAL_BYTE = 4;
  localparam int ID_SESSION_BYTE = 8;
  localparam int ID_INDEX_BYTE = 12;
  localparam int ID_TAG_BYTE = 16;
  localparam logic [7:0] ID_TAG = 8'hA0;

  // DLLP identity: bits 29:8 count the DLLPs of a stack and bit 30 names the stack
  localparam int DLLP_SERIAL_W = 22;

  // per end and stack: flit traffic
  bit flits_on[2][2];
  int send_left[2][2];
  int flit_gap[2][2];
  int beat_gap[2][2];
  int marker_rate[2][2];
  int bad_bits[2][2];
  bit hold_beat1[2][2];

  // per end and stack: DLLP traffic
  typedef struct {
    bit raw;
    int unsigned value;
    bit ofc;
    bit toggle;
  } dllp_item_t;

  bit dllps_on[2][2];
  int dllp_period[2][2];
  int dllp_gap[2][2];
  int ofc_rate[2][2];
  int other_rate[2][2];
  int fixed_code[2][2];
  bit ofc_alternate[2][2];
  bit hold_dllp_beat1[2][2];
  dllp_item_t dllp_script[2][2][$];

  // flits offered by each stack, by serial
  flit_t sent_flit[2][2][$];
  int sent_session[2][2][$];
  int sent_index[2][2][$];
  longint sent_beat0_cycle[2][2][$];
  longint sent_beat1_cycle[2][2][$];
  int session[2][2];
  int session_flits[2][2];
  bit stack_up[2][2];

  // counts at the stack ports since the end's last reset
  int port_begun[2][2];
  int port_done[2][2];
  int port_partial[2][2];
  int port_bits[2][2];
  int port_dllps[2][2];
  int port_dllp_partial[2][2];
  int port_dllp_boundary[2][2];
  int port_malformed[2][2];
  int port_unmapped[2][2];
  int port_ofc_change[2][2];
  int port_delivered[2][2];
  int port_dllp_delivered[2][2];

  // DLLPs accepted from each stack, by serial
  int unsigned dllp_value[2][2][$];
  bit dllp_ofc[2][2][$];
  int dllp_mapped[2][2][$];
  int dllp_slot[2][2][$];
  int dllp_session[2][2][$];
  bit dllp_accepted[2][2][$];
  longint dllp_last_beat[2][2][$];

  // per sending end and stack
  typedef struct {
    bit any;
    int session;
    int index;
    longint decision;
  } order_t;

  order_t out_order[2][2];
  order_t far_order[2][2];
  int dllp_taken_last[2][2];
  int dllp_taken_slot[2][2][SLOTS];
  int dllp_newest_slot[2][2][SLOTS];
  int dllp_forwarded_slot[2][2][SLOTS];
  longint dllp_forwarded_cycle[2][2][SLOTS];
  int dllp_delivered_slot[2][2][SLOTS];

  // per end: what crossed the arbiter's adapter side, since the end's last reset
  int tap_flits_out[2][2];
  int tap_msgs_out[2][2];
  int tap_dllps_out[2][2];
  int tap_flits_in[2][2];
  int tap_msgs_in[2][2];
  int tap_dllps_in[2];
  int tap_adapter_dllps_out[2];
  int tap_dllps_unmapped[2];
  int tap_dllps_malformed[2][2];
  int tap_adapter_flits_in[2];

  // per receiving end and stack: the cycle at which each flit and DLLP left the adapter
  longint rx_flit_cycle[2][2][int];
  longint rx_dllp_cycle[2][2][int];

  // per end and stack: the receiving stack's last cycle in Reset
  longint last_reset[2][2];

  // measurements, per sending end and stack
  int measured_flits[2][2];
  longint measured_first[2][2];
  longint measured_last[2][2];
  bit measuring;
  longint share_flits[2][2];
  longint share_first[2];
  longint share_last[2];
  longint tx_latency_max_beat[2];
  longint tx_latency_min_beat[2];
  longint rx_latency_max_beat[2];
  longint rx_latency_min_beat[2];
  longint dllp_tx_latency_max[2];
  longint dllp_rx_latency_max[2];

  // message flits per end, stack and code (1 ACTIVE, 2 RESET, 3 any other): granted at this end,
  // received here, and what the handshake reference expects the counters to hold
  int msg_granted[2][2][4];
  longint msg_granted_cycle[2][2][4];
  int msg_received[2][2][4];
  longint msg_received_cycle[2][2][4];
  logic [1:0] msg_received_state[2][2][4];
  int expect_msg_rx[2][2];
  int expect_msg_bad[2][2];
  bit vlink_sent[2][2];
  bit vlink_got[2][2];
  bit vlink_reset_owed[2][2];
  bit vlink_enabled[2][2];

  // a message flit of a stack put in place of the next data flit that an adapter delivers,
  // counted by the data flit's stack and by the message's stack
  int inject_code[2][2];
  int injected_flits[2][2];
  int injected_msgs[2][2];
  bit injected_serial[2][2][int];

  // per end and stack: how often the stack entered Active, and whether it offers a beat and a
  // DLLP beat while it shows Reset
  int active_entries[2][2];
  bit offer_in_reset[2][2];

  // DLLPs given as a raw value, which the arbiter passes to its adapter after the map
  int unsigned raw_expected[2][$];
  bit raw_expected_ofc[2][$];
  int raw_expected_stack[2][$];

  // The newest DLLP of a slot must leave its arbiter only if it is at or after this serial and
  // no DLLP of the stack met a full queue since the count given.
  int fresh_from[2][2];
  int unsigned full_before[2][2];

  function automatic int code_index(int code);
    return code == PTM_ARB_MSG_ACTIVE ? 1 : code == PTM_ARB_MSG_RESET ? 2 : 3;
  endfunction

  function automatic string message_name(int code, int stack);
    string name = code == PTM_ARB_MSG_ACTIVE ? "ACTIVE" :
        code == PTM_ARB_MSG_RESET ? "RESET" : $sformatf("code %02x", code);
    return $sformatf("%s(%0d)", name, stack);
  endfunction

  function automatic string state_name(logic [1:0] state);
    case (state)
      LINK_RESET: return "Reset";
      LINK_ACTIVE: return "Active";
      LINK_RETRAIN: return "Retrain";
      LINK_ERROR: return "LinkError";
      default: return "X";
    endcase
  endfunction

  function automatic string end_name(int side);
    return side == END_A ? "A" : "B";
  endfunction

  function automatic string stream_name(int side, int stack);
    return $sformatf("stack %0d %s to %s", stack, end_name(side), end_name(1 - side));
  endfunction

  function automatic void stack_defaults();
    for (int side = 0; side < 2; side++) begin
      for (int stack = 0; stack < 2; stack++) begin
        flits_on[side][stack] = 1'b0;
        send_left[side][stack] = 0;
        flit_gap[side][stack] = 0;
        beat_gap[side][stack] = 0;
        marker_rate[side][stack] = 0;
        bad_bits[side][stack] = 0;
        hold_beat1[side][stack] = 1'b0;
        dllps_on[side][stack] = 1'b1;
        dllp_period[side][stack] = 4;
        dllp_gap[side][stack] = 0;
        ofc_rate[side][stack] = 25;
        other_rate[side][stack] = 10;
        fixed_code[side][stack] = -1;
        ofc_alternate[side][stack] = 1'b0;
        hold_dllp_beat1[side][stack] = 1'b0;
        dllp_script[side][stack].delete();
        offer_in_reset[side][stack] = 1'b0;
      end
      for (int stack = 0; stack < 2; stack++) inject_code[side][stack] = 0;
      stall_pct[side] = 0;
      stall_hold[side] = 1'b0;
      stall_after_beat0[side] = 1'b0;
      hit_kind[side] = HIT_NONE;
      hit_count[side] = 0;
      hit_skip[side] = 0;
      blackout[side] = 1'b0;
    end
  endfunction

  function automatic void clear_scoreboard();
    for (int side = 0; side < 2; side++) begin
      for (int stack = 0; stack < 2; stack++) begin
        out_order[side][stack] = '{any: 1'b0, session: 0, index: 0, decision: 0};
        far_order[side][stack] = '{any: 1'b0, session: 0, index: 0, decision: 0};
        dllp_taken_last[side][stack] = -1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          dllp_taken_slot[side][stack][slot] = -1;
          dllp_newest_slot[side][stack][slot] = -1;
          dllp_forwarded_slot[side][stack][slot] = -1;
          dllp_delivered_slot[side][stack][slot] = -1;
        end
        last_reset[side][stack] = 0;
        fresh_from[side][stack] = 0;
        full_before[side][stack] = 0;
      end
      raw_expected[side].delete();
      raw_expected_ofc[side].delete();
      raw_expected_stack[side].delete();
      tx_latency_max_beat[side] = 0;
      tx_latency_min_beat[side] = 64'h7FFF_FFFF;
      rx_latency_max_beat[side] = 0;
      rx_latency_min_beat[side] = 64'h7FFF_FFFF;
      dllp_tx_latency_max[side] = 0;
      dllp_rx_latency_max[side] = 0;
    end
  endfunction

  // Counts that the arbiter's counters are compared with restart with the end's reset.
  function automatic void clear_end_counts(int side);
    for (int stack = 0; stack < 2; stack++) begin
      port_begun[side][stack] = 0;
      port_done[side][stack] = 0;
      port_partial[side][stack] = 0;
      port_bits[side][stack] = 0;
      port_dllps[side][stack] = 0;
      port_dllp_partial[side][stack] = 0;
      port_dllp_boundary[side][stack] = 0;
      port_malformed[side][stack] = 0;
      port_unmapped[side][stack] = 0;
      port_ofc_change[side][stack] = 0;
      port_delivered[side][stack] = 0;
      port_dllp_delivered[side][stack] = 0;
      tap_flits_out[side][stack] = 0;
      tap_msgs_out[side][stack] = 0;
      tap_dllps_out[side][stack] = 0;
      tap_flits_in[side][stack] = 0;
      tap_msgs_in[side][stack] = 0;
      tap_dllps_malformed[side][stack] = 0;
      injected_flits[side][stack] = 0;
      injected_msgs[side][stack] = 0;
    end
    tap_dllps_in[side] = 0;
    tap_adapter_dllps_out[side] = 0;
    tap_dllps_unmapped[side] = 0;
    tap_adapter_flits_in[side] = 0;
  endfunction

  function automatic void clear_measurements_sys();
    for (int side = 0; side < 2; side++)
      for (int stack = 0; stack < 2; stack++) begin
        measured_flits[side][stack] = 0;
        share_flits[side][stack] = 0;
      end
  endfunction

  // flits

  function automatic flit_t expected_delivery(flit_t sent);
    flit_t flit = sent;
    bit marker = sent[HDR_DLP_FLAG_BIT] && sent[8*DLP_BYTE+MARKER_BIT];
    flit[7:6] = 2'b00;
    flit[3:0] = 4'h0;
    flit[8*SEQ_BYTE+:8] = 8'h00;
    flit[8*ACK_BYTE+:8] = 8'h00;
    flit[8*CRC_BYTE+:32] = '0;
    if (!marker) begin
      flit[HDR_DLP_FLAG_BIT] = 1'b0;
      flit[8*DLP_BYTE+:32] = '0;
    end
    return flit;
  endfunction

  // Returns the serial of a flit that a stack of the given end sent, or -1.
  function automatic int flit_serial(flit_t flit, int side, int stack);
    int serial;
    if (flit[8*ID_TAG_BYTE+:8] != (ID_TAG | 8'(2 * side + stack))) return -1;
    serial = flit[8*ID_SERIAL_BYTE+:32];
    if (serial < 0 || serial >= sent_flit[side][stack].size()) return -1;
    return serial;
  endfunction

  // Which end and stack a flit names in its identity, or -1.
  function automatic int flit_origin(flit_t flit);
    logic [7:0] tag = flit[8*ID_TAG_BYTE+:8];
    if (tag[7:2] != ID_TAG[7:2]) return -1;
    return tag[1:0];
  endfunction

  // The flits of one stream reach a point in the order they were sent. One may be missing only
  // as the tail of a session, and a new session starts with its first flit. Returns a problem
  // or an empty string.
  function automatic string next_in_order(ref order_t order, input int serial_session,
                                          input int index, input bit left_active,
                                          input bit check_left);
    string problem = "";
    if (order.any && serial_session < order.session)
      problem = $sformatf("flit %0d of session %0d after flit %0d of the newer session %0d",
                          index, serial_session, order.index, order.session);
    else if (order.any && serial_session == order.session) begin
      if (index <= order.index)
        problem = $sformatf("flit %0d of session %0d again or out of order after flit %0d",
                            index, serial_session, order.index);
      else if (index != order.index + 1)
        problem = $sformatf("flits %0d to %0d of session %0d lost within the session",
                            order.index + 1, index - 1, serial_session);
      else if (check_left && left_active)
        problem = $sformatf("%s %0d of session %0d, which began before the receiver's Reset",
                            "delivered flit", index, serial_session);
    end else begin
      if (index != 0)
        problem = $sformatf("session %0d begins with flit %0d, flits 0 to %0d lost",
                            serial_session, index, index - 1);
      else if (check_left && order.any && !left_active)
        problem = $sformatf("session %0d follows session %0d with no Reset at the receiver",
                            serial_session, order.session);
    end
    order.any = 1'b1;
    order.session = serial_session;
    order.index = index;
    return problem;
  endfunction

  // Flits of the current session of a stream that the far stack has not received yet, while
  // the sending stack is up.
  function automatic int pending_flits(int side, int stack);
    int received;
    order_t far = far_order[side][stack];
    if (!stack_up[side][stack]) return 0;
    received = far.any && far.session == session[side][stack] ? far.index + 1 : 0;
    return session_flits[side][stack] - received;
  endfunction

  // DLLPs

  function automatic int dllp_serial_of(logic [31:0] value);
    return int'(value[8+:DLLP_SERIAL_W]);
  endfunction

  function automatic int dllp_stack_of(logic [31:0] value);
    return int'(value[30]);
  endfunction

  // Finds a DLLP accepted from a stack of the given end by its value, or -1.
  function automatic int dllp_lookup(int side, int stack, logic [31:0] value);
    int serial = dllp_serial_of(value);
    if (value[31] || serial >= dllp_value[side][stack].size()) return -1;
    return serial;
  endfunction

  // message injection at a receiving end

  function automatic int inject_stack(int side);
    return inject_code[side][0] != 0 ? 0 : inject_code[side][1] != 0 ? 1 : -1;
  endfunction

  function automatic bit inject_now(int side, beat_t beat0);
    return inject_stack(side) >= 0 && !beat0[6];
  endfunction

  function automatic beat_t message_beat(int side);
    int stack = inject_stack(side);
    beat_t beat = '0;
    beat[7:0] = {1'(stack), 1'b1, 6'b0};
    beat[8*4+:8] = 8'(inject_code[side][stack]);
    return beat;
  endfunction

  function automatic void injected_flit(int side, beat_t beat0);
    int message_stack = inject_stack(side);
    int stack = beat0[7];
    int far = 1 - side;
    int serial = flit_serial({{BEAT_W{1'b0}}, beat0}, far, stack);
    $display("cycle %0d: %s arrives at end %s in place of a data flit of stack %0d", cycle,
             message_name(inject_code[side][message_stack], message_stack), end_name(side), stack);
    inject_code[side][message_stack] = 0;
    injected_flits[side][stack]++;
    injected_msgs[side][message_stack]++;
    if (serial >= 0) injected_serial[far][stack][serial] = 1'b1;
  endfunction

  function automatic real flit_rate(int count, longint first, longint last);
    if (count < 2 || last <= first) return 0.0;
    return 2.0 * real'(count - 1) / real'(last - first);
  endfunction

  // flits per two cycles from both stacks of an end into its adapter
  function automatic real adapter_rate(int side);
    return flit_rate(int'(share_flits[side][0] + share_flits[side][1]), share_first[side],
                     share_last[side]);
  endfunction

  function automatic real stream_rate(int side, int stack);
    return flit_rate(measured_flits[side][stack], measured_first[side][stack],
                measured_last[side][stack]);
  endfunction

endpackage
