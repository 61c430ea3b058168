// Stack arbiter testbench: model calls, register names, run settings and shared results
package ptm_arb_tb_pkg;
  import ptm_pkg::*;

  typedef bit [BEAT_W-1:0] beat_t;
  typedef bit [2*BEAT_W-1:0] flit_t;

  // reference model
  import "DPI-C" function chandle ptm_arb_ref_new(input int dllp_w);
  import "DPI-C" function void ptm_arb_ref_map_write(input chandle handle, input int row,
                                                    input int unsigned value);
  import "DPI-C" function int ptm_arb_ref_map_tx(input chandle handle, input int stack_id,
                                                input int ofc, input int byte0);
  import "DPI-C" function int ptm_arb_ref_map_rx(input chandle handle, input int ofc,
                                                input int byte0);
  import "DPI-C" function void ptm_arb_ref_stack_in(
      input chandle handle, input int stack_id, input int lp_valid, input beat_t lp_data,
      input int pl_trdy, input int dllp_valid, input int unsigned dllp, input int dllp_ofc);
  import "DPI-C" function void ptm_arb_ref_adapter_in(
      input chandle handle, input int pl_trdy, input int pl_valid, input beat_t pl_data,
      input int dllp_valid, input int unsigned dllp, input int dllp_ofc, input int state,
      input int nio_req);
  import "DPI-C" function void ptm_arb_ref_apb_in(input chandle handle, input int psel,
                                                 input int penable, input int pwrite,
                                                 input int paddr, input int unsigned pwdata,
                                                 input int pstrb);
  import "DPI-C" function int ptm_arb_ref_edge(input chandle handle, input int rst_n);
  import "DPI-C" function int ptm_arb_ref_check_stack(
      input chandle handle, input int stack_id, input int rst_n, input int pl_trdy,
      input int pl_valid, input beat_t pl_data, input int dllp_valid, input int unsigned dllp,
      input int dllp_ofc, input int state_sts, input int nio_req);
  import "DPI-C" function int ptm_arb_ref_check_adapter(
      input chandle handle, input int lp_valid, input beat_t lp_data, input int dllp_valid,
      input int unsigned dllp, input int dllp_ofc);
  import "DPI-C" function int ptm_arb_ref_check_apb(input chandle handle, input int rst_n,
                                                   input int pready, input int pslverr,
                                                   input int unsigned prdata, input int irq);
  import "DPI-C" function string ptm_arb_ref_message(input chandle handle);
  import "DPI-C" function longint ptm_arb_ref_stat(input chandle handle, input int stack_id,
                                                  input int which);
  import "DPI-C" function void ptm_arb_ref_trace(input chandle handle, input int on);
  import "DPI-C" function int ptm_arb_ref_const(input string name);

  // model figures, as numbered in ptm_arb_ref.h
  localparam int STAT_WAIT_FLITS = 0;
  localparam int STAT_WAIT_CYCLES = 1;
  localparam int STAT_DLLP_ACCEPTED = 2;
  localparam int STAT_DLLP_DROPPED = 3;
  localparam int STAT_REPLACED_AT_TAKE = 4;
  localparam int STAT_FULL_AFTER_TAKE = 5;

  // register header, loaded through the model library
  int unsigned ARB_REG_ID;
  int unsigned ARB_REG_CTRL;
  int unsigned ARB_REG_STATUS;
  int unsigned ARB_REG_IRQ_EN;
  int unsigned ARB_REG_ERR_STATUS;
  int unsigned ARB_REG_WEIGHT;
  int unsigned ARB_REG_CNT_RX_UNMAPPED;
  int unsigned ARB_REG_CNT_RX_PARTIAL;
  int unsigned ARB_REG_MAP_BASE;
  int unsigned ARB_REG_CNT_BASE;
  int unsigned ARB_REG_CNT_STRIDE;
  int unsigned ID_VALUE;
  int unsigned MAP_VALID;
  int unsigned MAP_OFC;
  int unsigned MAP_REPLACE;
  int MAP_STACK_SHIFT;
  int MAP_XOR_SHIFT;
  int MAP_MASK_SHIFT;
  int STACK_COUNTERS;
  int STACK_CLASSES;
  int unsigned ERR_RX_UNMAPPED;
  int unsigned ERR_RX_PARTIAL;
  int unsigned ERR_MAP_REFUSED;
  int unsigned ERR_ALL;
  int MSG_ACTIVE;
  int MSG_RESET;
  int CNT_FLIT_TX;
  int CNT_FLIT_RX;
  int CNT_FLIT_FLUSH;
  int CNT_FLIT_RX_DROP;
  int CNT_FLIT_BITS;
  int CNT_MSG_TX;
  int CNT_MSG_RX;
  int CNT_MSG_BAD;
  int CNT_DLLP_IN;
  int CNT_DLLP_TX;
  int CNT_DLLP_REPLACED;
  int CNT_DLLP_MALFORMED;
  int CNT_DLLP_UNMAPPED;
  int CNT_DLLP_FULL;
  int CNT_DLLP_OFC_CHANGE;
  int CNT_DLLP_FLUSH;
  int CNT_RX_DLLP_FWD;
  int CNT_RX_DLLP_DROP;
  int CNT_RX_DLLP_MALFORMED;
  int ERR_DLLP_MALFORMED;
  int ERR_DLLP_UNMAPPED;
  int ERR_DLLP_FULL;
  int ERR_DLLP_OFC_CHANGE;
  int ERR_FLIT_BITS;
  int ERR_MSG_BAD;
  int ERR_RX_DROP;
  int ERR_RX_DLLP_MALFORMED;

  function automatic int header(string name);
    int value = ptm_arb_ref_const(name);
    if (value == -1) $fatal(1, "register header has no %s", name);
    return value;
  endfunction

  function automatic void load_header();
    ARB_REG_ID = header("PTM_ARB_ID");
    ARB_REG_CTRL = header("PTM_ARB_CTRL");
    ARB_REG_STATUS = header("PTM_ARB_STATUS");
    ARB_REG_IRQ_EN = header("PTM_ARB_IRQ_EN");
    ARB_REG_ERR_STATUS = header("PTM_ARB_ERR_STATUS");
    ARB_REG_WEIGHT = header("PTM_ARB_WEIGHT");
    ARB_REG_CNT_RX_UNMAPPED = header("PTM_ARB_CNT_RX_UNMAPPED");
    ARB_REG_CNT_RX_PARTIAL = header("PTM_ARB_CNT_RX_PARTIAL");
    ARB_REG_MAP_BASE = header("PTM_ARB_MAP_BASE");
    ARB_REG_CNT_BASE = header("PTM_ARB_CNT_BASE");
    ARB_REG_CNT_STRIDE = header("PTM_ARB_CNT_STACK_STRIDE");
    ID_VALUE = header("PTM_ARB_ID_VALUE");
    MAP_VALID = header("PTM_ARB_MAP_VALID");
    MAP_OFC = header("PTM_ARB_MAP_OFC");
    MAP_REPLACE = header("PTM_ARB_MAP_REPLACE");
    MAP_STACK_SHIFT = header("PTM_ARB_MAP_STACK_SHIFT");
    MAP_XOR_SHIFT = header("PTM_ARB_MAP_XOR_SHIFT");
    MAP_MASK_SHIFT = header("PTM_ARB_MAP_MASK_SHIFT");
    STACK_COUNTERS = header("PTM_ARB_STACK_CNT_NUM");
    STACK_CLASSES = header("PTM_ARB_STACK_ERR_NUM");
    ERR_RX_UNMAPPED = header("PTM_ARB_ERR_RX_UNMAPPED");
    ERR_RX_PARTIAL = header("PTM_ARB_ERR_RX_PARTIAL");
    ERR_MAP_REFUSED = header("PTM_ARB_ERR_MAP_REFUSED");
    ERR_ALL = header("PTM_ARB_ERR_ALL");
    MSG_ACTIVE = header("PTM_ARB_MSG_ACTIVE");
    MSG_RESET = header("PTM_ARB_MSG_RESET");
    CNT_FLIT_TX = header("PTM_ARB_CNT_FLIT_TX");
    CNT_FLIT_RX = header("PTM_ARB_CNT_FLIT_RX");
    CNT_FLIT_FLUSH = header("PTM_ARB_CNT_FLIT_FLUSH");
    CNT_FLIT_RX_DROP = header("PTM_ARB_CNT_FLIT_RX_DROP");
    CNT_FLIT_BITS = header("PTM_ARB_CNT_FLIT_BITS");
    CNT_MSG_TX = header("PTM_ARB_CNT_MSG_TX");
    CNT_MSG_RX = header("PTM_ARB_CNT_MSG_RX");
    CNT_MSG_BAD = header("PTM_ARB_CNT_MSG_BAD");
    CNT_DLLP_IN = header("PTM_ARB_CNT_DLLP_IN");
    CNT_DLLP_TX = header("PTM_ARB_CNT_DLLP_TX");
    CNT_DLLP_REPLACED = header("PTM_ARB_CNT_DLLP_REPLACED");
    CNT_DLLP_MALFORMED = header("PTM_ARB_CNT_DLLP_MALFORMED");
    CNT_DLLP_UNMAPPED = header("PTM_ARB_CNT_DLLP_UNMAPPED");
    CNT_DLLP_FULL = header("PTM_ARB_CNT_DLLP_FULL");
    CNT_DLLP_OFC_CHANGE = header("PTM_ARB_CNT_DLLP_OFC_CHANGE");
    CNT_DLLP_FLUSH = header("PTM_ARB_CNT_DLLP_FLUSH");
    CNT_RX_DLLP_FWD = header("PTM_ARB_CNT_RX_DLLP_FWD");
    CNT_RX_DLLP_DROP = header("PTM_ARB_CNT_RX_DLLP_DROP");
    CNT_RX_DLLP_MALFORMED = header("PTM_ARB_CNT_RX_DLLP_MALFORMED");
    ERR_DLLP_MALFORMED = header("PTM_ARB_ERR_DLLP_MALFORMED");
    ERR_DLLP_UNMAPPED = header("PTM_ARB_ERR_DLLP_UNMAPPED");
    ERR_DLLP_FULL = header("PTM_ARB_ERR_DLLP_FULL");
    ERR_DLLP_OFC_CHANGE = header("PTM_ARB_ERR_DLLP_OFC_CHANGE");
    ERR_FLIT_BITS = header("PTM_ARB_ERR_FLIT_BITS");
    ERR_MSG_BAD = header("PTM_ARB_ERR_MSG_BAD");
    ERR_RX_DROP = header("PTM_ARB_ERR_RX_DROP");
    ERR_RX_DLLP_MALFORMED = header("PTM_ARB_ERR_RX_DLLP_MALFORMED");
  endfunction

  function automatic int unsigned reg_map(int row);
    return ARB_REG_MAP_BASE + 4 * row;
  endfunction

  function automatic int unsigned reg_cnt(int stack, int index);
    return ARB_REG_CNT_BASE + ARB_REG_CNT_STRIDE * stack + 4 * index;
  endfunction

  function automatic int unsigned err_bit(int stack, int cls);
    return 32'd1 << (cls + STACK_CLASSES * stack);
  endfunction

  function automatic int unsigned map_row(int stack, bit ofc, bit replace, int match, int mask,
                                          int xor_value);
    return MAP_VALID | (int'(stack) << MAP_STACK_SHIFT) | (ofc ? MAP_OFC : 0) |
        (replace ? MAP_REPLACE : 0) | ((xor_value & 'hFF) << MAP_XOR_SHIFT) |
        ((mask & 'hFF) << MAP_MASK_SHIFT) | (match & 'hFF);
  endfunction

  // DLLP byte 0 codes: Update_FC P, NP and Cpl with the VC in bits 1:0, and four plain types
  localparam logic [7:0] FC_CODE[3] = '{8'h80, 8'hA0, 8'hE0};
  localparam logic [7:0] OTHER_CODE = 8'h20;
  localparam logic [7:0] UNMAPPED_CODE = 8'h01;
  // stack 1's zero byte 0 travels as this value, so a received one restores to zero
  localparam logic [7:0] ZERO_CODE_WIRE = 8'h10;

  // flit tag in bytes 8 to 15: a marker, the stack and a sequence number
  localparam int TAG_LSB = 64;
  localparam logic [15:0] TAG_MARK = 16'hA55A;

  function automatic flit_t tag_flit(flit_t flit, int stack, int unsigned seq);
    flit[TAG_LSB+:16] = TAG_MARK;
    flit[TAG_LSB+16+:8] = 8'(stack);
    flit[TAG_LSB+32+:32] = seq;
    return flit;
  endfunction

  function automatic bit tag_valid(beat_t beat0);
    return beat0[TAG_LSB+:16] == TAG_MARK;
  endfunction

  function automatic int tag_stack(beat_t beat0);
    return int'(beat0[TAG_LSB+16+:8]);
  endfunction

  function automatic int unsigned tag_seq(beat_t beat0);
    return beat0[TAG_LSB+32+:32];
  endfunction

  // DLLP value: bit 31 clear, the stack in bit 30, a per-stack count in bits 29:8
  function automatic logic [31:0] dllp_value(int stack, int unsigned count, logic [7:0] code);
    return {1'b0, 1'(stack), 22'(count), code};
  endfunction

  // small fast random source, the same in every simulator
  class ptm_arb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function bit percent(int chance);
      return below(100) < chance;
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction
  endclass

  // bad DLLPs a stack sends on request
  typedef enum int {
    BAD_NONE,
    BAD_UNMAPPED,
    BAD_ZERO,
    BAD_OFC_BIT31,
    BAD_OFC_CHANGE
  } bad_dllp_e;

  // run settings
  int seed = 1;
  longint cycle = 0;
  int errors = 0;
  int max_errors = 20;
  bit trace;
  chandle model;
  chandle far_map;

  // per stack: transmit traffic
  bit flits_on[2];
  int flit_gap_pct[2];
  int beat_gap_pct[2];
  bit beat1_hold[2];
  int bad_bits[2];
  bit dllps_on[2];
  int dllp_interval[2];
  int dllp_gap_pct[2];
  int ofc_pct[2];
  int other_pct[2];
  int dllp_code_only[2];
  bit dllp_ofc_alternate[2];
  bad_dllp_e dllp_bad[2];
  bit dllp_hold_last[2];
  int flit_budget[2];
  int dllp_budget[2];
  bit offer_in_reset[2];

  // adapter side
  int adapter_state;
  int link_downs;
  int ad_stall_pct;
  bit ad_stall_hold;
  int nio_pct;
  bit rx_flits_on[2];
  int rx_gap_pct;
  bit rx_dllps_on[2];
  int rx_dllp_gap_pct;
  int rx_ofc_pct;
  bit rx_in_retrain;
  bit far_enable[2];
  int far_delay_min = 8;
  int far_delay_max = 40;
  bit far_answer = 1'b1;

  // per stack: what the drivers and monitors saw
  int unsigned beats0_accepted[2];
  int unsigned dllps_sent[2];
  int unsigned ad_flits[2];
  int unsigned ad_flits_total[2];
  int unsigned ad_seq_gaps[2];
  int unsigned ad_dllp_gaps[2];
  int unsigned ad_dllps[2];
  int unsigned ad_messages[2][4];
  int unsigned delivered[2];
  int unsigned rx_dllps_delivered[2];
  int unsigned rx_dllps_all;
  int unsigned rx_data_flits[2];
  int flits_cut;
  int dllps_cut;
  longint tx_latency_max[2];
  int tx_latency_samples[2];
  longint rx_latency_max;
  int rx_latency_samples;
  longint dllp_tx_latency_max;
  int dllp_tx_latency_samples;
  longint dllp_rx_latency_max;
  int dllp_rx_latency_samples;
  longint ad_flit_transfers;
  longint tx_accept0[2][int unsigned];
  longint tx_accept1[2][int unsigned];
  longint tx_dllp_first[2][int unsigned];
  longint rx_sent_cycle[2][int unsigned];
  longint rx_dllp_first[2][int unsigned];

  function automatic void tb_error(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
    if (errors >= max_errors) $fatal(1, "too many errors");
  endfunction

  function automatic void clear_measurements();
    for (int s = 0; s < 2; s++) begin
      tx_latency_max[s] = 0;
      tx_latency_samples[s] = 0;
      ad_flits[s] = 0;
    end
    rx_latency_max = 0;
    rx_latency_samples = 0;
    dllp_tx_latency_max = 0;
    dllp_tx_latency_samples = 0;
    dllp_rx_latency_max = 0;
    dllp_rx_latency_samples = 0;
    ad_flit_transfers = 0;
  endfunction

endpackage
