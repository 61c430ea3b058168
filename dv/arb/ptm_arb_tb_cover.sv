// Cover points of the arbiter's test plan rows, on the arbiter's ports and testbench state
module ptm_arb_tb_cover
  import ptm_pkg::*;
  import ptm_arb_tb_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_lp_valid      [2],
    input beat_t             s_lp_data       [2],
    input logic              s_pl_trdy       [2],
    input logic              s_lp_dllp_valid [2],
    input logic [DLLP_W-1:0] s_lp_dllp       [2],
    input logic              s_lp_dllp_ofc   [2],
    input logic [       1:0] s_pl_state_sts  [2],
    input logic              ad_lp_valid,
    input beat_t             ad_lp_data,
    input logic              ad_pl_trdy,
    input logic              ad_lp_dllp_valid,
    input logic [DLLP_W-1:0] ad_lp_dllp,
    input logic              ad_lp_dllp_ofc,
    input logic              ad_pl_valid,
    input beat_t             ad_pl_data,
    input logic              ad_pl_dllp_valid,
    input logic [DLLP_W-1:0] ad_pl_dllp,
    input logic              ad_pl_dllp_ofc,
    input logic [       1:0] ad_pl_state_sts,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      11:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  localparam int DLLP_BEATS = 32 / DLLP_W;
  localparam int MAP_ROWS = 8;
  // a transfer this recent counts as traffic in flight
  localparam int IN_FLIGHT_CYCLES = 32;
  // flits that start back to back at the adapter's full rate are this far apart
  localparam int FULL_RATE_CYCLES = 2;


  typedef enum int {
    EV_TX_UNMAPPED,
    EV_TX_OFC_CHANGE,
    EV_TX_ZERO,
    EV_TX_ZERO_MAPPED_NONZERO,
    EV_TX_OFC_BIT31,
    EV_RX_UNMAPPED,
    EV_RX_DLLP_STACK_RESET,
    EV_RX_RESTORED_BAD,
    EV_RX_LONE_BEAT0,
    EV_QUEUE_FULL,
    EV_FLIT_BITS,
    EV_MAP_REFUSED,
    EV_WEIGHT_MID_TRAFFIC,
    EV_LINK_RESET_MID_TRAFFIC,
    EV_RETRAIN_MID_TRAFFIC,
    EV_RESET_MID_TRAFFIC,
    EV_APB_AFTER_RESET,
    EV_SHARE_1_1,
    EV_SHARE_3_1,
    EV_SHARE_15_1,
    EV_MERGE_BACK_TO_BACK,
    EV_COUNT
  } event_e;

  logic [EV_COUNT-1:0] raised;
  logic [EV_COUNT-1:0] seen;
  longint edges;

  // registers as written over APB
  logic [31:0] map[MAP_ROWS];
  logic [3:0] weight[2];

  // link and traffic
  logic rst_previous;
  logic [1:0] ad_state_previous;
  int since_out;
  int since_in;
  int since_stack_flit[2];

  // stack ports
  bit stack_second[2];
  int stack_dllp_beat[2];
  logic [31:0] stack_dllp_value[2];
  bit stack_dllp_ofc[2];
  bit stack_dllp_ofc_changed[2];

  // adapter ports
  bit out_second;
  longint out_start_edge;
  int out_start_kind;
  int run_length;
  bit run_after_other;
  int out_dllp_beat;
  int out_dllp_stack;
  int out_dllp_last_stack;
  longint out_dllp_end_edge;
  bit in_second;
  int in_dllp_beat;
  logic [31:0] in_dllp_value;
  bit in_dllp_ofc;
  bit lookup_due;

  // reference model figures
  longint replaced_previous[2];
  bit replaced_at_take;

  function automatic bit down(logic [1:0] state);
    return state inside {LINK_RESET, LINK_ERROR};
  endfunction

  function automatic int map_tx(int stack, bit ofc, logic [7:0] byte0);
    for (int row = 0; row < MAP_ROWS; row++) begin
      automatic logic [7:0] mask = map[row][15:8];
      if (map[row][31] && map[row][30] == stack[0] && map[row][29] == ofc &&
          (byte0 & mask) == (map[row][7:0] & mask))
        return row;
    end
    return -1;
  endfunction

  function automatic int map_rx(bit ofc, logic [7:0] byte0);
    for (int row = 0; row < MAP_ROWS; row++) begin
      automatic logic [7:0] mask = map[row][15:8];
      if (map[row][31] && map[row][29] == ofc &&
          ((byte0 ^ map[row][23:16]) & mask) == (map[row][7:0] & mask))
        return row;
    end
    return -1;
  endfunction

  function automatic logic [31:0] with_lanes(logic [31:0] old, logic [31:0] data,
                                             logic [3:0] lanes);
    for (int lane = 0; lane < 4; lane++) if (lanes[lane]) old[8*lane+:8] = data[8*lane+:8];
    return old;
  endfunction

  function automatic bit stack_active(int stack);
    return s_pl_state_sts[stack] != LINK_RESET;
  endfunction

  function automatic void clear_registers();
    for (int row = 0; row < MAP_ROWS; row++) map[row] = '0;
    weight = '{4'd1, 4'd1};
  endfunction

  // a DLLP whose last beat a stack gave, in the order the arbiter checks it
  function automatic void stack_dllp_done(int stack);
    logic [31:0] value = stack_dllp_value[stack];
    bit ofc = stack_dllp_ofc[stack];
    int row;
    if (stack_dllp_ofc_changed[stack]) begin
      raised[EV_TX_OFC_CHANGE] = 1'b1;
      return;
    end
    if (value == '0) begin
      raised[EV_TX_ZERO] = 1'b1;
      row = map_tx(stack, ofc, 8'h00);
      if (row >= 0 && map[row][23:16] != 8'h00) raised[EV_TX_ZERO_MAPPED_NONZERO] = 1'b1;
      return;
    end
    if (ofc && value[31]) begin
      raised[EV_TX_OFC_BIT31] = 1'b1;
      return;
    end
    if (map_tx(stack, ofc, value[7:0]) < 0) raised[EV_TX_UNMAPPED] = 1'b1;
  endfunction

  // the lookup of a received DLLP, in the cycle after its last beat
  function automatic void received_dllp();
    int row = map_rx(in_dllp_ofc, in_dllp_value[7:0]);
    logic [31:0] restored;
    if (row < 0) begin
      raised[EV_RX_UNMAPPED] = 1'b1;
      return;
    end
    if (!stack_active(int'(map[row][30]))) begin
      raised[EV_RX_DLLP_STACK_RESET] = 1'b1;
      return;
    end
    restored = in_dllp_value ^ {24'h0, map[row][23:16]};
    if (restored == '0 || (in_dllp_ofc && restored[31])) raised[EV_RX_RESTORED_BAD] = 1'b1;
  endfunction

  // APB access that completes at this edge
  function automatic void apb_access();
    bit in_map = paddr >= ARB_REG_MAP_BASE && paddr < ARB_REG_MAP_BASE + 4 * MAP_ROWS &&
        paddr[1:0] == 2'b00;
    int row = int'((paddr - ARB_REG_MAP_BASE) >> 2);
    if (!rst_previous) raised[EV_APB_AFTER_RESET] = 1'b1;
    if (!pwrite) begin
      for (int stack = 0; stack < 2; stack++)
        if (!pslverr && paddr == 12'(reg_cnt(stack, CNT_DLLP_FULL)) && prdata != '0)
          raised[EV_QUEUE_FULL] = 1'b1;
      return;
    end
    if (in_map && pslverr) begin
      automatic logic [31:0] written = with_lanes(map[row], pwdata, pstrb);
      if ((map[row][31] && stack_active(int'(map[row][30]))) ||
          (written[31] && stack_active(int'(written[30]))))
        raised[EV_MAP_REFUSED] = 1'b1;
    end
    if (pslverr) return;
    if (in_map) map[row] = with_lanes(map[row], pwdata, pstrb);
    if (paddr == 12'(ARB_REG_WEIGHT)) begin
      for (int stack = 0; stack < 2; stack++)
        if (pstrb[stack]) weight[stack] = pwdata[8*stack+:4] == 4'd0 ? 4'd1 : pwdata[8*stack+:4];
      if (since_stack_flit[0] < IN_FLIGHT_CYCLES && since_stack_flit[1] < IN_FLIGHT_CYCLES)
        raised[EV_WEIGHT_MID_TRAFFIC] = 1'b1;
    end
  endfunction

  // A run of stack 0's flits at the full rate, with stack 1's flits just before and after,
  // is one turn of each stack while both have complete flits.
  function automatic void flit_started(int kind);
    bit back_to_back = edges - out_start_edge == FULL_RATE_CYCLES;
    if (kind == 0) begin
      if (out_start_kind == 0 && back_to_back) begin
        run_length++;
      end else begin
        run_length = 1;
        run_after_other = out_start_kind == 1 && back_to_back;
      end
    end else if (kind == 1) begin
      if (out_start_kind == 0 && back_to_back && run_after_other && weight[1] == 4'd1 &&
          run_length == int'(weight[0])) begin
        if (run_length == 1) raised[EV_SHARE_1_1] = 1'b1;
        if (run_length == 3) raised[EV_SHARE_3_1] = 1'b1;
        if (run_length == 15) raised[EV_SHARE_15_1] = 1'b1;
      end
      run_length = 0;
    end
    out_start_kind = kind;
    out_start_edge = edges;
  endfunction

  initial begin
    seen = '0;
    edges = 0;
    rst_previous = 1'b0;
    ad_state_previous = LINK_RESET;
    since_out = 1 << 30;
    since_in = 1 << 30;
    since_stack_flit = '{1 << 30, 1 << 30};
    out_start_kind = -1;
    out_dllp_last_stack = -1;
    replaced_previous = '{0, 0};
    replaced_at_take = 1'b0;
    clear_registers();
  end

  always @(posedge clk) begin
    bit in_flight;
    in_flight = since_out < IN_FLIGHT_CYCLES && since_in < IN_FLIGHT_CYCLES;
    raised = '0;
    edges++;

    // resets and link events
    if (!rst_n && rst_previous && in_flight) raised[EV_RESET_MID_TRAFFIC] = 1'b1;
    if (rst_n && in_flight) begin
      if (ad_pl_state_sts == LINK_RESET && ad_state_previous inside {LINK_ACTIVE, LINK_RETRAIN})
        raised[EV_LINK_RESET_MID_TRAFFIC] = 1'b1;
      if (ad_pl_state_sts == LINK_RETRAIN && ad_state_previous == LINK_ACTIVE)
        raised[EV_RETRAIN_MID_TRAFFIC] = 1'b1;
    end
    since_out = ad_lp_valid && ad_pl_trdy ? 0 : since_out + 1;
    since_in = ad_pl_valid ? 0 : since_in + 1;
    for (int stack = 0; stack < 2; stack++) since_stack_flit[stack]++;

    if (!rst_n) begin
      clear_registers();
      stack_second = '{1'b0, 1'b0};
      stack_dllp_beat = '{0, 0};
      out_second = 1'b0;
      out_dllp_beat = 0;
      in_second = 1'b0;
      in_dllp_beat = 0;
      lookup_due = 1'b0;
      run_length = 0;
      out_start_kind = -1;
    end else begin
      if (psel && penable && pready) apb_access();

      // stacks' flits and DLLPs, framed from each stack's entry into Active
      for (int stack = 0; stack < 2; stack++) begin
        if (!stack_active(stack)) begin
          stack_second[stack] = 1'b0;
          stack_dllp_beat[stack] = 0;
        end
        if (s_lp_valid[stack] && s_pl_trdy[stack]) begin
          if (!stack_second[stack] && s_lp_data[stack][7:6] != 2'b00)
            raised[EV_FLIT_BITS] = 1'b1;
          stack_second[stack] = !stack_second[stack];
        end
        if (down(ad_pl_state_sts)) stack_dllp_beat[stack] = 0;
        if (s_lp_dllp_valid[stack] &&
            s_pl_state_sts[stack] inside {LINK_ACTIVE, LINK_RETRAIN}) begin
          if (stack_dllp_beat[stack] == 0) begin
            stack_dllp_value[stack] = '0;
            stack_dllp_ofc[stack] = s_lp_dllp_ofc[stack];
            stack_dllp_ofc_changed[stack] = 1'b0;
          end else if (s_lp_dllp_ofc[stack] != stack_dllp_ofc[stack]) begin
            stack_dllp_ofc_changed[stack] = 1'b1;
          end
          stack_dllp_value[stack][stack_dllp_beat[stack]*DLLP_W+:DLLP_W] = s_lp_dllp[stack];
          stack_dllp_beat[stack]++;
          if (stack_dllp_beat[stack] == DLLP_BEATS) begin
            stack_dllp_done(stack);
            stack_dllp_beat[stack] = 0;
          end
        end
      end

      // flits to the adapter
      if (down(ad_pl_state_sts)) out_second = 1'b0;
      if (ad_lp_valid && ad_pl_trdy && !down(ad_pl_state_sts)) begin
        if (!out_second) begin
          automatic int kind = ad_lp_data[6] ? 2 : int'(ad_lp_data[7]);
          flit_started(kind);
          if (kind < 2) since_stack_flit[kind] = 0;
        end
        out_second = !out_second;
      end

      // merged DLLPs, each stack's found by the rows that restore it
      if (down(ad_pl_state_sts)) out_dllp_beat = 0;
      if (ad_lp_dllp_valid) begin
        if (out_dllp_beat == 0) begin
          automatic int row = map_rx(ad_lp_dllp_ofc, ad_lp_dllp[7:0]);
          out_dllp_stack = row < 0 ? -1 : int'(map[row][30]);
          if (out_dllp_end_edge == edges - 1 && out_dllp_stack >= 0 &&
              out_dllp_last_stack >= 0 && out_dllp_stack != out_dllp_last_stack)
            raised[EV_MERGE_BACK_TO_BACK] = 1'b1;
        end
        out_dllp_beat++;
        if (out_dllp_beat == DLLP_BEATS) begin
          out_dllp_beat = 0;
          out_dllp_end_edge = edges;
          out_dllp_last_stack = out_dllp_stack;
        end
      end else begin
        out_dllp_beat = 0;
      end

      // flits from the adapter, whose beat 1 must follow in the next cycle
      if (in_second) begin
        if (!ad_pl_valid) raised[EV_RX_LONE_BEAT0] = 1'b1;
        in_second = 1'b0;
      end else if (ad_pl_valid) begin
        in_second = 1'b1;
      end

      // DLLPs from the adapter
      if (lookup_due) received_dllp();
      lookup_due = 1'b0;
      if (down(ad_pl_state_sts)) in_dllp_beat = 0;
      if (ad_pl_dllp_valid) begin
        if (in_dllp_beat == 0) begin
          in_dllp_value = '0;
          in_dllp_ofc = ad_pl_dllp_ofc;
        end
        in_dllp_value[in_dllp_beat*DLLP_W+:DLLP_W] = ad_pl_dllp;
        in_dllp_beat++;
        if (in_dllp_beat == DLLP_BEATS) begin
          in_dllp_beat = 0;
          lookup_due = 1'b1;
        end
      end else begin
        in_dllp_beat = 0;
      end
    end

    rst_previous = rst_n;
    ad_state_previous = ad_pl_state_sts;
    seen <= raised;
  end

  // The model steps at the rising edge, so its figures are read at the falling one.
  always @(negedge clk) begin
    replaced_at_take = 1'b0;
    if (model != null)
      for (int stack = 0; stack < 2; stack++) begin
        automatic longint now = ptm_arb_ref_stat(model, stack, STAT_REPLACED_AT_TAKE);
        if (now > replaced_previous[stack]) replaced_at_take = 1'b1;
        replaced_previous[stack] = now;
      end
  end

  // DLLPs from the stacks
  tx_dllp_unmapped :
  cover property (@(posedge clk) seen[EV_TX_UNMAPPED]);
  tx_dllp_ofc_change :
  cover property (@(posedge clk) seen[EV_TX_OFC_CHANGE]);
  tx_dllp_zero :
  cover property (@(posedge clk) seen[EV_TX_ZERO]);
  tx_dllp_zero_mapped_nonzero :
  cover property (@(posedge clk) seen[EV_TX_ZERO_MAPPED_NONZERO]);
  tx_dllp_ofc_bit31 :
  cover property (@(posedge clk) seen[EV_TX_OFC_BIT31]);
  dllp_queue_full :
  cover property (@(posedge clk) seen[EV_QUEUE_FULL]);
  dllp_replaced_at_take :
  cover property (@(posedge clk) replaced_at_take);

  // DLLPs and flits from the adapter
  rx_dllp_unmapped :
  cover property (@(posedge clk) seen[EV_RX_UNMAPPED]);
  rx_dllp_stack_reset :
  cover property (@(posedge clk) seen[EV_RX_DLLP_STACK_RESET]);
  rx_dllp_restored_bad :
  cover property (@(posedge clk) seen[EV_RX_RESTORED_BAD]);
  rx_lone_beat0 :
  cover property (@(posedge clk) seen[EV_RX_LONE_BEAT0]);

  // flits and registers
  flit_bits_set :
  cover property (@(posedge clk) seen[EV_FLIT_BITS]);
  map_write_refused :
  cover property (@(posedge clk) seen[EV_MAP_REFUSED]);
  weight_write_mid_traffic :
  cover property (@(posedge clk) seen[EV_WEIGHT_MID_TRAFFIC]);
  share_1_1 :
  cover property (@(posedge clk) seen[EV_SHARE_1_1]);
  share_3_1 :
  cover property (@(posedge clk) seen[EV_SHARE_3_1]);
  share_15_1 :
  cover property (@(posedge clk) seen[EV_SHARE_15_1]);

  // resets and link events
  reset_mid_traffic :
  cover property (@(posedge clk) seen[EV_RESET_MID_TRAFFIC]);
  link_reset_mid_traffic :
  cover property (@(posedge clk) seen[EV_LINK_RESET_MID_TRAFFIC]);
  retrain_mid_traffic :
  cover property (@(posedge clk) seen[EV_RETRAIN_MID_TRAFFIC]);
  apb_after_reset :
  cover property (@(posedge clk) seen[EV_APB_AFTER_RESET]);

  // the DLLP merge at this build's width
  if (DLLP_W == 16) begin : g_w16
    merge_back_to_back :
    cover property (@(posedge clk) seen[EV_MERGE_BACK_TO_BACK]);
  end else begin : g_w32
    merge_back_to_back :
    cover property (@(posedge clk) seen[EV_MERGE_BACK_TO_BACK]);
  end

endmodule

bind ptm_arb_tb ptm_arb_tb_cover #(
    .DLLP_W(DLLP_W)
) u_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_lp_valid      (s_lp_valid),
    .s_lp_data       (s_lp_data),
    .s_pl_trdy       (s_pl_trdy),
    .s_lp_dllp_valid (s_lp_dllp_valid),
    .s_lp_dllp       (s_lp_dllp),
    .s_lp_dllp_ofc   (s_lp_dllp_ofc),
    .s_pl_state_sts  (s_pl_state_sts),
    .ad_lp_valid     (ad_lp_valid),
    .ad_lp_data      (ad_lp_data),
    .ad_pl_trdy      (ad_pl_trdy),
    .ad_lp_dllp_valid(ad_lp_dllp_valid),
    .ad_lp_dllp      (ad_lp_dllp),
    .ad_lp_dllp_ofc  (ad_lp_dllp_ofc),
    .ad_pl_valid     (ad_pl_valid),
    .ad_pl_data      (ad_pl_data),
    .ad_pl_dllp_valid(ad_pl_dllp_valid),
    .ad_pl_dllp      (ad_pl_dllp),
    .ad_pl_dllp_ofc  (ad_pl_dllp_ofc),
    .ad_pl_state_sts (ad_pl_state_sts),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr)
);
