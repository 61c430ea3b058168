// Control unit of the stack arbiter: APB registers, map rows, counters, error status and the
// virtual link state of each stack.
// We run one ptm_arb_vlink per stack and hand it each received ACTIVE or RESET message in the
// cycle the receive unit reports it, and the stack's state moves at the next edge. Read data and
// the transfer's error flags are fetched in the setup phase, as in the adapter, and a map write
// is refused in its access phase from flops alone.
module ptm_arb_ctrl
  import ptm_pkg::*;
  import ptm_apb_pkg::*;
  import ptm_arb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptm_arb_cfg_if.ctrl   cfg,
    ptm_arb_event_if.ctrl ev,
    ptm_arb_msg_if.ctrl   msg,

    input  logic [       1:0] ad_pl_state_sts,
    input  logic              ad_pl_nio_req,
    output logic [       1:0] pl_state_sts   [STACKS],
    output logic [STACKS-1:0] pl_nio_req,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int DATA_W = 32;
  localparam int ADDR_W = 12;
  localparam int WORD_LSB = 2;
  localparam int CNT_STACK_BIT = $clog2(ARB_CNT_STACK_STRIDE);
  localparam int CNT_INDEX_W = CNT_STACK_BIT - WORD_LSB;
  localparam int CNT_SPAN_LSB = CNT_STACK_BIT + $clog2(STACKS);
  localparam int MAP_INDEX_W = $clog2(MAP_ROWS);
  localparam int MAP_SPAN_LSB = WORD_LSB + MAP_INDEX_W;
  localparam int ADD_W = 3;
  localparam int ERR_CLASS_NUM = ptm_arb_pkg::ERR_NUM;

  // counters: every stack's block, then the two shared ones
  localparam int STACK_COUNTERS = STACKS * STACK_CNT_NUM;
  localparam int RX_UNMAPPED_COUNTER = STACK_COUNTERS;
  localparam int RX_PARTIAL_COUNTER = STACK_COUNTERS + 1;
  localparam int COUNTER_NUM = STACK_COUNTERS + 2;

  localparam logic [DATA_W-1:0] MAP_USED_BITS = 32'hF0FF_FFFF;
  localparam logic [DATA_W-1:0] WEIGHT_RESET_WORD =
      DATA_W'(WEIGHT_RESET) | (DATA_W'(WEIGHT_RESET) << WEIGHT_STRIDE);

  // APB phases
  logic access;
  logic transfer_done;
  logic write_access;

  assign pready = rst_n;
  assign access = psel && penable;
  assign transfer_done = access && pready;
  assign write_access = transfer_done && pwrite;

  // address decode
  logic                   word_aligned;
  logic                   sel_base;
  logic                   sel_stack_cnt;
  logic                   sel_cnt;
  logic                   sel_map;
  logic                   in_map;
  logic                   cnt_stack;
  logic [CNT_INDEX_W-1:0] cnt_index;
  logic [MAP_INDEX_W-1:0] map_index;
  logic [COUNTER_NUM-1:0] cnt_hit;

  assign word_aligned = (paddr[WORD_LSB-1:0] == '0);
  assign cnt_stack = paddr[CNT_STACK_BIT];
  assign cnt_index = paddr[WORD_LSB+:CNT_INDEX_W];
  assign map_index = paddr[WORD_LSB+:MAP_INDEX_W];
  assign sel_stack_cnt = word_aligned
      && (paddr[ADDR_W-1:CNT_SPAN_LSB] == ARB_CNT_BASE[ADDR_W-1:CNT_SPAN_LSB])
      && (int'(cnt_index) < STACK_CNT_NUM);
  assign sel_map = word_aligned
      && (paddr[ADDR_W-1:MAP_SPAN_LSB] == ARB_MAP_BASE[ADDR_W-1:MAP_SPAN_LSB]);

  always_comb begin
    cnt_hit = '0;
    for (int s = 0; s < STACKS; s++) begin
      for (int k = 0; k < STACK_CNT_NUM; k++) begin
        cnt_hit[s*STACK_CNT_NUM+k] = sel_stack_cnt && (int'(cnt_stack) == s)
            && (int'(cnt_index) == k);
      end
    end
    cnt_hit[RX_UNMAPPED_COUNTER] = (paddr == ARB_CNT_RX_UNMAPPED);
    cnt_hit[RX_PARTIAL_COUNTER]  = (paddr == ARB_CNT_RX_PARTIAL);
  end

  assign sel_cnt = |cnt_hit;

  always_comb begin
    case (paddr)
      ARB_ID, ARB_CTRL, ARB_STATUS, ARB_IRQ_EN, ARB_ERR_STATUS, ARB_WEIGHT: sel_base = 1'b1;
      default: sel_base = 1'b0;
    endcase
  end

  assign in_map = sel_base || sel_cnt || sel_map;

  // write data with byte strobes
  logic [DATA_W-1:0] byte_mask;

  assign byte_mask = apb_byte_mask(pstrb);

  // configuration registers
  logic [STACKS-1:0] stack_enable;
  logic [ERR_CLASS_NUM-1:0] irq_enable;
  logic [WEIGHT_W-1:0] weight[STACKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stack_enable <= '0;
      irq_enable   <= '0;
    end else if (write_access) begin
      case (paddr)
        ARB_CTRL: if (pstrb[0]) stack_enable <= pwdata[STACKS-1:0];
        ARB_IRQ_EN: irq_enable <= ERR_CLASS_NUM'(apb_merge(DATA_W'(irq_enable), pwdata, pstrb));
        default: ;
      endcase
    end
  end

  // A written weight of 0 is kept as 1, because a turn needs a limit of at least one flit.
  for (genvar s = 0; s < STACKS; s++) begin : g_weight
    logic [WEIGHT_W-1:0] written;

    assign written = pwdata[s*WEIGHT_STRIDE+:WEIGHT_W];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        weight[s] <= WEIGHT_RESET;
      end else if (write_access && (paddr == ARB_WEIGHT) && pstrb[s]) begin
        weight[s] <= (written == '0) ? WEIGHT_W'(1) : written;
      end
    end

    assign cfg.weight[s] = weight[s];
  end

  // link state
  ptm_link_e link_state;

  always_ff @(posedge clk) begin
    if (!rst_n) link_state <= LINK_RESET;
    else link_state <= ptm_link_e'(ad_pl_state_sts);
  end

  assign cfg.link_state = link_state;

  // received messages
  logic [STACKS-1:0] rx_active;
  logic [STACKS-1:0] rx_reset;
  logic [STACKS-1:0] rx_bad_code;

  always_comb begin
    for (int s = 0; s < STACKS; s++) begin
      rx_active[s] = msg.rx_valid && (int'(msg.rx_stack) == s) && (msg.rx_code == MSG_ACTIVE);
      rx_reset[s] = msg.rx_valid && (int'(msg.rx_stack) == s) && (msg.rx_code == MSG_RESET);
      rx_bad_code[s] = msg.rx_valid && (int'(msg.rx_stack) == s)
          && (msg.rx_code != MSG_ACTIVE) && (msg.rx_code != MSG_RESET);
    end
  end

  // virtual link states
  logic [STACKS-1:0] stack_active;
  logic [STACKS-1:0] stack_flush;
  logic [STACKS-1:0] rx_unexpected;
  logic [STACKS-1:0] active_sent;
  logic [STACKS-1:0] active_got;

  for (genvar s = 0; s < STACKS; s++) begin : g_vlink
    ptm_arb_vlink u_vlink (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (stack_enable[s]),
        .link_state   (ptm_link_e'(ad_pl_state_sts)),
        .rx_active    (rx_active[s]),
        .rx_reset     (rx_reset[s]),
        .msg_grant    (msg.grant[s]),
        .msg_req      (msg.req[s]),
        .msg_reset    (msg.reset[s]),
        .active       (stack_active[s]),
        .flush        (stack_flush[s]),
        .rx_unexpected(rx_unexpected[s]),
        .sent         (active_sent[s]),
        .got          (active_got[s])
    );
  end

  assign cfg.active = stack_active;
  assign cfg.flush  = stack_flush;

  // stack-side state and NIO requests
  always_ff @(posedge clk) begin
    if (!rst_n) pl_nio_req <= '0;
    else pl_nio_req <= {STACKS{ad_pl_nio_req}} & stack_active;
  end

  for (genvar s = 0; s < STACKS; s++) begin : g_state_sts
    assign pl_state_sts[s] = stack_active[s] ? link_state : LINK_RESET;
  end

  // map rows
  ptm_map_row_t              map_row      [MAP_ROWS];
  ptm_map_row_t              row_at_addr;
  ptm_map_row_t              row_written;
  logic         [DATA_W-1:0] row_merged;
  logic         [STACKS-1:0] names_before;
  logic         [STACKS-1:0] names_after;
  logic         [STACKS-1:0] map_names;
  logic                      map_write;
  logic                      map_refused;

  function automatic logic [STACKS-1:0] named_stacks(input logic valid, input logic stack_id);
    logic [STACKS-1:0] names;
    names = '0;
    if (valid) names[stack_id] = 1'b1;
    return names;
  endfunction

  assign row_at_addr  = map_row[map_index];
  assign row_merged   = apb_merge(DATA_W'(row_at_addr), pwdata, pstrb) & MAP_USED_BITS;
  assign row_written  = ptm_map_row_t'(row_merged);
  assign names_before = named_stacks(row_at_addr.valid, row_at_addr.stack_id);
  assign names_after  = named_stacks(row_written.valid, row_written.stack_id);

  // refusal, from the setup-phase flags and the access-phase states
  assign map_refused  = map_write && |(map_names & stack_active);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < MAP_ROWS; n++) map_row[n] <= '0;
    end else if (write_access && sel_map && !map_refused) begin
      map_row[map_index] <= row_written;
    end
  end

  assign cfg.map_row = map_row;

  // counter increments
  logic [ADD_W-1:0] cnt_add[COUNTER_NUM];

  always_comb begin
    cnt_add = '{default: '0};
    for (int s = 0; s < STACKS; s++) begin
      cnt_add[s*STACK_CNT_NUM+CNT_FLIT_TX] = ADD_W'(ev.flit_tx.flit_sent[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_FLIT_RX] = ADD_W'(ev.rx.flit_delivered[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_FLIT_FLUSH] =
          ADD_W'(ev.ingress[s].flush_flits) + ADD_W'(ev.flit_tx.flit_cut[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_FLIT_RX_DROP] = ADD_W'(ev.rx.flit_dropped[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_FLIT_BITS] = ADD_W'(ev.ingress[s].stack_bits);
      cnt_add[s*STACK_CNT_NUM+CNT_MSG_TX] = ADD_W'(ev.flit_tx.msg_sent[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_MSG_RX] = ADD_W'(rx_active[s] || rx_reset[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_MSG_BAD] = ADD_W'(rx_bad_code[s]) + ADD_W'(rx_unexpected[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_IN] = ADD_W'(ev.dllp_tx.dllp_in[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_TX] = ADD_W'(ev.dllp_tx.dllp_sent[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_REPLACED] = ADD_W'(ev.dllp_tx.replaced[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_MALFORMED] = ADD_W'(ev.dllp_tx.malformed[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_UNMAPPED] = ADD_W'(ev.dllp_tx.unmapped[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_FULL] = ADD_W'(ev.dllp_tx.full[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_OFC_CHANGE] = ADD_W'(ev.dllp_tx.ofc_change[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_DLLP_FLUSH] = (s == 0) ? ev.dllp_tx.flush_0 : ev.dllp_tx.flush_1;
      cnt_add[s*STACK_CNT_NUM+CNT_RX_DLLP_FWD] = ADD_W'(ev.rx.dllp_forwarded[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_RX_DLLP_DROP] = ADD_W'(ev.rx.dllp_dropped[s]);
      cnt_add[s*STACK_CNT_NUM+CNT_RX_DLLP_MALFORMED] = ADD_W'(ev.rx.dllp_malformed[s]);
    end
    cnt_add[RX_UNMAPPED_COUNTER] = ADD_W'(ev.rx.dllp_unmapped);
    cnt_add[RX_PARTIAL_COUNTER]  = ADD_W'(ev.rx.partial);
  end

  // saturating counters
  logic [CNT_W-1:0] counter[COUNTER_NUM];
  logic [COUNTER_NUM-1:0] cnt_clear;

  for (genvar n = 0; n < COUNTER_NUM; n++) begin : g_counter
    localparam int INDEX = n % STACK_CNT_NUM;
    localparam bit ADDS_COUNT = (n < STACK_COUNTERS)
        && ((INDEX == CNT_FLIT_FLUSH) || (INDEX == CNT_MSG_BAD) || (INDEX == CNT_DLLP_FLUSH));

    logic [CNT_W:0] sum;

    // Single-event counters select a precomputed +1. A late event then drives only the mux
    // select and never the carry chain.
    if (ADDS_COUNT) begin : g_add
      assign sum = {1'b0, counter[n]} + (CNT_W + 1)'(cnt_add[n]);
    end else begin : g_increment
      logic [CNT_W:0] plus_one;

      assign plus_one = {1'b0, counter[n]} + 1'b1;
      assign sum = cnt_add[n][0] ? plus_one : {1'b0, counter[n]};
    end

    assign cnt_clear[n] = write_access && cnt_hit[n];

    // A clear in the cycle of an event keeps that event's count.
    always_ff @(posedge clk) begin
      if (!rst_n) counter[n] <= '0;
      else if (cnt_clear[n]) counter[n] <= CNT_W'(cnt_add[n]);
      else if (sum[CNT_W]) counter[n] <= '1;
      else counter[n] <= sum[CNT_W-1:0];
    end
  end

  // error classes
  logic [ERR_CLASS_NUM-1:0] err_fire;

  always_comb begin
    err_fire = '0;
    for (int s = 0; s < STACKS; s++) begin
      err_fire[s*STACK_ERR_NUM+ERR_DLLP_MALFORMED] = ev.dllp_tx.malformed[s];
      err_fire[s*STACK_ERR_NUM+ERR_DLLP_UNMAPPED] = ev.dllp_tx.unmapped[s];
      err_fire[s*STACK_ERR_NUM+ERR_DLLP_FULL] = ev.dllp_tx.full[s];
      err_fire[s*STACK_ERR_NUM+ERR_DLLP_OFC_CHANGE] = ev.dllp_tx.ofc_change[s];
      err_fire[s*STACK_ERR_NUM+ERR_FLIT_BITS] = ev.ingress[s].stack_bits;
      err_fire[s*STACK_ERR_NUM+ERR_MSG_BAD] = rx_bad_code[s] || rx_unexpected[s];
      err_fire[s*STACK_ERR_NUM+ERR_RX_DROP] = ev.rx.flit_dropped[s] || ev.rx.dllp_dropped[s];
      err_fire[s*STACK_ERR_NUM+ERR_RX_DLLP_MALFORMED] = ev.rx.dllp_malformed[s];
    end
    err_fire[ERR_RX_UNMAPPED] = ev.rx.dllp_unmapped;
    err_fire[ERR_RX_PARTIAL]  = ev.rx.partial;
    err_fire[ERR_MAP_REFUSED] = transfer_done && map_refused;
  end

  // sticky status and interrupt
  logic [ERR_CLASS_NUM-1:0] err_status;
  logic [ERR_CLASS_NUM-1:0] err_clear;

  assign err_clear = (write_access && (paddr == ARB_ERR_STATUS)) ?
      ERR_CLASS_NUM'(pwdata & byte_mask) : '0;

  // An error in the cycle of a clear stays set, to avoid losing it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      irq <= 1'b0;
    end else begin
      err_status <= (err_status & ~err_clear) | err_fire;
      irq <= |(err_status & irq_enable);
    end
  end

  // read mux
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] weight_word;
  logic [DATA_W-1:0] base_read;
  logic [DATA_W-1:0] reset_read;
  logic [DATA_W-1:0] cnt_read;
  logic [DATA_W-1:0] read_word;

  always_comb begin
    status_word = '0;
    weight_word = '0;
    status_word[STATUS_LINK_LSB+:2] = link_state;
    for (int s = 0; s < STACKS; s++) begin
      status_word[STATUS_ACTIVE_LSB+s] = stack_active[s];
      status_word[STATUS_SENT_LSB+s] = active_sent[s];
      status_word[STATUS_GOT_LSB+s] = active_got[s];
      weight_word[s*WEIGHT_STRIDE+:WEIGHT_W] = weight[s];
    end
  end

  always_comb begin
    case (paddr)
      ARB_ID: base_read = ARB_ID_VALUE;
      ARB_CTRL: base_read = DATA_W'(stack_enable);
      ARB_STATUS: base_read = status_word;
      ARB_IRQ_EN: base_read = DATA_W'(irq_enable);
      ARB_ERR_STATUS: base_read = DATA_W'(err_status);
      ARB_WEIGHT: base_read = weight_word;
      default: base_read = '0;
    endcase
  end

  // reset values, for a transfer whose setup phase falls in reset
  always_comb begin
    case (paddr)
      ARB_ID: reset_read = ARB_ID_VALUE;
      ARB_WEIGHT: reset_read = WEIGHT_RESET_WORD;
      default: reset_read = '0;
    endcase
  end

  always_comb begin
    cnt_read = '0;
    for (int n = 0; n < COUNTER_NUM; n++) begin
      if (cnt_hit[n]) cnt_read = counter[n];
    end
  end

  always_comb begin
    if (!rst_n) read_word = reset_read;
    else if (sel_cnt) read_word = cnt_read;
    else if (sel_map) read_word = DATA_W'(row_at_addr);
    else read_word = base_read;
  end

  // APB response registers
  // We load read data and the error flags in the setup phase and in a held access phase
  // (reset only). The stacks that a map write names, before and after it, are taken there
  // too, and are checked against the virtual states of the access-phase cycle.
  logic [DATA_W-1:0] read_data;
  logic              slave_error;

  always_ff @(posedge clk) begin
    if (psel && !transfer_done) begin
      read_data   <= pwrite ? '0 : read_word;
      slave_error <= !in_map;
      map_write   <= pwrite && sel_map;
      map_names   <= names_before | names_after;
    end else if (!rst_n) begin
      read_data   <= '0;
      slave_error <= 1'b0;
      map_write   <= 1'b0;
      map_names   <= '0;
    end else begin
      slave_error <= 1'b0;
      map_write   <= 1'b0;
    end
  end

  assign prdata  = read_data;
  assign pslverr = access && (slave_error || map_refused);

endmodule
