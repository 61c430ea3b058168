// Outbound posted writes. We decode each AW against the outbound windows as it is accepted,
// then walk the burst's DWs in address order and cut them into MWr TLPs at MPS boundaries and
// wherever the byte enables could not continue a TLP. The pack stage realigns each TLP to lane 0
// in fresh lines of the posted buffer and queues its header when it closes; B follows once the
// burst's last TLP is queued. The P source (ptm_axb_ob_write_src) streams queued TLPs to the
// arbiter.
module ptm_axb_ob_write
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [    DATA_W-1:0] s_axi_wdata,
    input  logic [    STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,

    ptm_axb_cfg_if.unit        cfg,
    ptm_axb_event_if.unit      ev,
    ptm_axb_status_if.ob_write status,
    ptm_axb_order_if.ob_write  order,
    ptm_axb_tlp_if.src         tlp
);

  localparam int BURST_QUEUE_DEPTH = 4;
  localparam int BURST_COUNT_W = $clog2(BURST_QUEUE_DEPTH) + 1;
  localparam int OUTSTANDING_W = $clog2(B_QUEUE_DEPTH) + 1;
  localparam int W_QUEUE_DEPTH = 2;
  localparam int MAX_BURST_BEATS = 256;
  localparam int SPAN_W = 13;
  localparam int PAGE_W = AXI_ADDR_W - PAGE_LSB;
  localparam int B_W = AXI_ID_W + 2;
  localparam int PAGE_DW_W = PAGE_LSB - 2;
  localparam int LINE_ADDR_LSB = $clog2(LINE_BYTES);
  localparam int TLP_DW_W = 8;
  localparam int TLP_LINE_W = 5;

  // What the open TLP's last DW lets the next DW do: nothing, join with any byte enables
  // (Length 1 at a QW-aligned address, first BE contiguous up to byte 3 or not), or join only
  // with byte enables contiguous from byte 0.
  typedef enum logic [1:0] {
    JOIN_NONE,
    JOIN_ANY,
    JOIN_ANY_HIGH,
    JOIN_LOW
  } join_e;

  // how the open TLP's last DW came in, which decides whether later bytes may merge into it
  typedef enum logic [1:0] {
    LAST_STARTED,
    LAST_FROM_ANY,
    LAST_FROM_ANY_HIGH,
    LAST_FROM_LOW
  } last_e;

  typedef struct packed {
    logic [AXI_ID_W-1:0]           id;
    logic [1:0]                    resp;
    logic [7:0]                    len;
    logic [2:0]                    size;
    logic [AXI_ADDR_W-1:0]         addr;
    logic [LINE_BYTES-1:0]         lanes;
    logic [PCIE_ADDR_W-1:PAGE_LSB] pcie_base;
    logic [AXI_ADDR_W-1:PAGE_LSB]  offset_mask;
    logic                          ro;
    logic                          ns;
    logic [15:0]                   requester_id;
    logic [1:0]                    mps;
  } burst_t;

  // byte enable shapes
  function automatic logic be_low(input logic [3:0] be);
    return (be == 4'b0001) || (be == 4'b0011) || (be == 4'b0111) || (be == 4'b1111);
  endfunction

  function automatic logic be_high(input logic [3:0] be);
    return (be == 4'b1000) || (be == 4'b1100) || (be == 4'b1110) || (be == 4'b1111);
  endfunction

  function automatic logic may_join(input join_e state, input logic [3:0] be);
    return (state == JOIN_ANY) || (state == JOIN_ANY_HIGH) || ((state == JOIN_LOW) && be_low(be));
  endfunction

  function automatic last_e joined_from(input join_e state);
    case (state)
      JOIN_ANY: return LAST_FROM_ANY;
      JOIN_ANY_HIGH: return LAST_FROM_ANY_HIGH;
      default: return LAST_FROM_LOW;
    endcase
  endfunction

  // join state once a DW with these byte enables is the TLP's last
  function automatic join_e state_after(input last_e how, input logic odd, input logic [3:0] be);
    case (how)
      LAST_STARTED: begin
        if (!odd) return be_high(be) ? JOIN_ANY_HIGH : JOIN_ANY;
        return be_high(be) ? JOIN_LOW : JOIN_NONE;
      end
      LAST_FROM_ANY: return JOIN_NONE;
      default: return (be == 4'b1111) ? JOIN_LOW : JOIN_NONE;
    endcase
  endfunction

  // byte lanes of a beat within the line
  function automatic logic [LINE_BYTES-1:0] beat_lanes(input logic [4:0] addr,
                                                       input logic [2:0] size);
    logic [4:0] top;
    top = addr | 5'((6'd1 << size) - 1'b1);
    for (int b = 0; b < LINE_BYTES; b++) beat_lanes[b] = (5'(b) >= addr) && (5'(b) <= top);
  endfunction

  // ------------------------------------------------------------------------------------------
  // AW: window match at the handshake

  // The whole decode, response included, runs in the handshake cycle and the burst is queued at
  // that edge, so that a W beat that comes with its AW or ahead of it is cut in the next cycle.
  logic                          aw_take;
  logic [           WINDOWS-1:0] window_hit;
  logic                          hit_any;
  logic [PCIE_ADDR_W-1:PAGE_LSB] hit_pcie_base;
  logic [ AXI_ADDR_W-1:PAGE_LSB] hit_offset_mask;
  logic                          hit_ro;
  logic                          hit_ns;
  logic [            SPAN_W-1:0] span;
  logic                          size_ok;
  logic [                   2:0] aw_size;
  logic                          aw_refused;
  logic                          aw_bad_burst;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign size_ok = (s_axi_awsize <= AXI_SIZE_LINE);
  assign aw_size = size_ok ? s_axi_awsize : AXI_SIZE_LINE;
  assign aw_refused = !cfg.enable || !cfg.link_up;
  assign aw_bad_burst = (s_axi_awburst != AXI_BURST_INCR) || !size_ok;

  always_comb begin
    for (int w = 0; w < WINDOWS; w++) begin
      window_hit[w] = cfg.ob_window[w].enable
          && (((s_axi_awaddr[AXI_ADDR_W-1:PAGE_LSB] ^ cfg.ob_window[w].axi_base)
              & ~cfg.ob_window[w].offset_mask) == '0);
    end
  end

  // lowest index wins
  always_comb begin
    hit_any = |window_hit;
    hit_pcie_base = cfg.ob_window[WINDOWS-1].pcie_base;
    hit_offset_mask = cfg.ob_window[WINDOWS-1].offset_mask;
    hit_ro = cfg.ob_window[WINDOWS-1].ro;
    hit_ns = cfg.ob_window[WINDOWS-1].ns;
    for (int w = WINDOWS - 2; w >= 0; w--) begin
      if (window_hit[w]) begin
        hit_pcie_base = cfg.ob_window[w].pcie_base;
        hit_offset_mask = cfg.ob_window[w].offset_mask;
        hit_ro = cfg.ob_window[w].ro;
        hit_ns = cfg.ob_window[w].ns;
      end
    end
  end

  // offset of the last byte from the aligned start
  assign span = (SPAN_W'(s_axi_awlen) << s_axi_awsize[2:0])
      | ((SPAN_W'(1) << s_axi_awsize[2:0]) - 1'b1);

  // Exclusive access is not supported, so awlock is answered like a normal write.
  logic unused_aw;
  assign unused_aw = ^{s_axi_awlock, s_axi_wlast};

  // ------------------------------------------------------------------------------------------
  // AW: last byte check, response and burst queue

  logic [SPAN_W:0] end_offset;
  logic [PAGE_W-1:0] page_change;
  logic crosses;
  logic [1:0] aw_resp;
  burst_t aw_burst;

  assign end_offset = {1'b0, s_axi_awaddr[SPAN_W-1:0] & ~((SPAN_W'(1) << aw_size) - 1'b1)}
      + {1'b0, span};

  // The carry out of bit 12 ripples up through the run of ones above it.
  always_comb begin
    logic ones;
    ones = end_offset[SPAN_W];
    page_change[0] = end_offset[PAGE_LSB] ^ s_axi_awaddr[PAGE_LSB];
    for (int b = 1; b < PAGE_W; b++) begin
      page_change[b] = ones;
      ones = ones && s_axi_awaddr[PAGE_LSB+b];
    end
  end

  assign crosses = |(page_change & ~hit_offset_mask);

  always_comb begin
    if (aw_refused || aw_bad_burst) aw_resp = AXI_SLVERR;
    else if (!hit_any || crosses) aw_resp = AXI_DECERR;
    else aw_resp = AXI_OKAY;
  end

  always_comb begin
    aw_burst.id = s_axi_awid;
    aw_burst.resp = aw_resp;
    aw_burst.len = s_axi_awlen;
    aw_burst.size = aw_size;
    aw_burst.addr = s_axi_awaddr;
    aw_burst.lanes = beat_lanes(s_axi_awaddr[4:0], aw_size);
    aw_burst.pcie_base = hit_pcie_base;
    aw_burst.offset_mask = hit_offset_mask;
    aw_burst.ro = hit_ro;
    aw_burst.ns = hit_ns;
    aw_burst.requester_id = cfg.requester_id;
    aw_burst.mps = cfg.mps;
  end

  logic [CNT_NUM-1:0] aw_count;
  logic [ERR_NUM-1:0] aw_error;

  always_comb begin
    aw_count = '0;
    aw_error = '0;
    if (aw_take) begin
      if (aw_refused) begin
        aw_count[CNT_REFUSED] = 1'b1;
        aw_error[ERR_REFUSED] = 1'b1;
      end else if (aw_bad_burst) begin
        aw_count[CNT_S_AXI_ERR] = 1'b1;
        aw_error[ERR_S_BURST]   = 1'b1;
      end else if (aw_resp == AXI_DECERR) begin
        aw_count[CNT_S_AXI_ERR] = 1'b1;
        aw_error[ERR_S_DECODE]  = 1'b1;
      end
    end
  end

  burst_t                     burst;
  logic                       burst_pop;
  logic                       burst_empty;
  logic                       burst_full;
  logic   [BURST_COUNT_W-1:0] burst_level;

  ptm_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_QUEUE_DEPTH)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (aw_take),
      .push_data(aw_burst),
      .pop      (burst_pop),
      .pop_data (burst),
      .empty    (burst_empty),
      .full     (burst_full),
      .level    (burst_level)
  );

  // Bursts accepted before the last link drop sit at the head of the queue. Every TLP cut from
  // them is discarded, also when their W beats arrive after the link is up again.
  logic [BURST_COUNT_W-1:0] burst_doom;
  logic                     head_doom;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_doom <= '0;
    end else if (cfg.link_drop) begin
      burst_doom <= burst_level - BURST_COUNT_W'(burst_pop);
    end else if (burst_pop && (burst_doom != '0)) begin
      burst_doom <= burst_doom - 1'b1;
    end
  end

  assign head_doom = (burst_doom != '0) || cfg.link_drop;

  // AW admission: queued bursts, and bursts not yet answered
  logic [BURST_COUNT_W-1:0] bursts_next;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [OUTSTANDING_W-1:0] outstanding_next;
  logic                     b_take;

  assign bursts_next = burst_level + BURST_COUNT_W'(aw_take) - BURST_COUNT_W'(burst_pop);
  assign outstanding_next = outstanding + OUTSTANDING_W'(aw_take) - OUTSTANDING_W'(b_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding   <= '0;
      s_axi_awready <= 1'b0;
    end else begin
      outstanding <= outstanding_next;
      s_axi_awready <= (bursts_next < BURST_COUNT_W'(BURST_QUEUE_DEPTH))
          && (outstanding_next < OUTSTANDING_W'(B_QUEUE_DEPTH));
    end
  end

  // ------------------------------------------------------------------------------------------
  // W input queue

  localparam int W_LEVEL_W = $clog2(W_QUEUE_DEPTH) + 1;
  localparam int W_BALANCE_W = $clog2(BURST_QUEUE_DEPTH * MAX_BURST_BEATS) + 1;

  logic                 w_take;
  logic                 w_pop;
  logic                 w_empty;
  logic                 w_full;
  logic [W_LEVEL_W-1:0] w_level;
  logic [W_LEVEL_W-1:0] w_level_next;
  logic [   DATA_W-1:0] w_data;
  logic [   STRB_W-1:0] w_strb;

  assign w_take = s_axi_wvalid && s_axi_wready;

  ptm_fifo #(
      .WIDTH(DATA_W + STRB_W),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (w_take),
      .push_data({s_axi_wdata, s_axi_wstrb}),
      .pop      (w_pop),
      .pop_data ({w_data, w_strb}),
      .empty    (w_empty),
      .full     (w_full),
      .level    (w_level)
  );

  // W beats taken less the beats of accepted AWs
  logic signed [W_BALANCE_W-1:0] w_balance;
  logic signed [W_BALANCE_W-1:0] w_balance_next;
  logic                          w_room;
  logic                          w_ahead_room;

  assign w_balance_next = w_balance + W_BALANCE_W'(w_take)
      - (aw_take ? W_BALANCE_W'(s_axi_awlen) + 1'b1 : '0);
  assign w_level_next = w_level + W_LEVEL_W'(w_take) - W_LEVEL_W'(w_pop);
  assign w_room = w_level_next < W_LEVEL_W'(W_QUEUE_DEPTH);

  // At most W_QUEUE_DEPTH - 1 beats are taken ahead of their AW. The spare entry lets the
  // first pop after the AW and the next beat share an edge, which the registered wready could
  // not otherwise allow, and it keeps the latency of a short burst counted from its last beat.
  assign w_ahead_room = w_balance_next < $signed(W_BALANCE_W'(W_QUEUE_DEPTH - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_balance    <= '0;
      s_axi_wready <= 1'b0;
    end else begin
      w_balance    <= w_balance_next;
      s_axi_wready <= w_room && w_ahead_room;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Cut stage: lanes, byte enables and the TLP start of every DW of one beat

  logic                   cut_go;
  logic                   cut_first;
  logic [            7:0] cut_beat;
  logic [ AXI_ADDR_W-1:0] cut_addr;
  logic [ LINE_BYTES-1:0] cut_lanes;
  logic [ AXI_ADDR_W-1:0] beat_addr;
  logic [ LINE_BYTES-1:0] lanes;
  logic                   beat_last;
  logic [            4:0] size_ones;
  logic [ AXI_ADDR_W-1:0] next_addr;
  logic                   drain;
  logic                   narrow;
  logic [            4:0] top_byte;
  logic                   mps_end;
  logic [ LINE_BYTES-1:0] strb;
  logic [DW_PER_BEAT-1:0] in_beat;
  logic [DW_PER_BEAT-1:0] filled;
  logic [            3:0] be        [DW_PER_BEAT];

  assign beat_addr = cut_first ? burst.addr : cut_addr;
  assign lanes = cut_first ? burst.lanes : cut_lanes;
  assign beat_last = (cut_beat == burst.len);
  assign size_ones = 5'((6'd1 << burst.size) - 1'b1);
  assign drain = (burst.resp != AXI_OKAY);
  assign narrow = (burst.size < 3'd2);
  assign top_byte = beat_addr[4:0] | size_ones;
  assign strb = drain ? '0 : (w_strb & lanes);

  // an MPS block ends with this beat
  always_comb begin
    logic [8:0] top;
    top = beat_addr[8:0] | {4'b0, size_ones};
    case (burst.mps)
      SIZE_128: mps_end = &top[6:0];
      SIZE_256: mps_end = &top[7:0];
      default:  mps_end = &top[8:0];
    endcase
  end

  always_comb begin
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      be[i] = strb[4*i+:4];
      in_beat[i] = |lanes[4*i+:4];
      filled[i] = |be[i];
    end
  end

  // next beat: the aligned address plus one beat; a page carry is an increment
  always_comb begin
    logic [PAGE_LSB:0] low;
    low = {1'b0, beat_addr[PAGE_LSB-1:0] & ~{7'b0, size_ones}} + (PAGE_LSB + 1)'(size_ones) + 1'b1;
    next_addr[PAGE_LSB-1:0] = low[PAGE_LSB-1:0];
    next_addr[AXI_ADDR_W-1:PAGE_LSB] = beat_addr[AXI_ADDR_W-1:PAGE_LSB] + PAGE_W'(low[PAGE_LSB]);
  end

  // TLP state seen by the cut stage
  logic                    open_q;
  join_e                   join_q;
  last_e                   how_q;
  logic  [            3:0] last_be_q;
  logic  [  PAGE_DW_W-1:0] last_dw_q;

  // wide beats (size 2 and up): one DW per slot, chained in address order
  join_e                   chain      [DW_PER_BEAT+1];
  logic  [DW_PER_BEAT-1:0] wide_start;

  always_comb begin
    chain[0] = join_q;
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      wide_start[i] = 1'b0;
      if (!in_beat[i]) begin
        chain[i+1] = chain[i];
      end else if (!filled[i]) begin
        chain[i+1] = JOIN_NONE;
      end else if (may_join(chain[i], be[i])) begin
        chain[i+1] = state_after(joined_from(chain[i]), 1'(i), be[i]);
      end else begin
        wide_start[i] = 1'b1;
        chain[i+1] = state_after(LAST_STARTED, 1'(i), be[i]);
      end
    end
  end

  // narrow beats (size 0 and 1): one DW, which may already hold bytes of earlier beats
  logic  [          2:0] slot;
  logic  [          3:0] slot_be;
  logic  [PAGE_DW_W-1:0] dw_index;
  logic                  same_dw;
  logic                  next_dw;
  logic  [          3:0] merged_be;
  logic                  narrow_merge;
  logic                  narrow_start;
  join_e                 narrow_join;
  last_e                 narrow_how;
  logic  [          3:0] narrow_last_be;

  assign slot = beat_addr[4:2];
  assign slot_be = be[slot];
  assign dw_index = beat_addr[PAGE_LSB-1:2];
  assign same_dw = open_q && (dw_index == last_dw_q);
  assign next_dw = open_q && (dw_index == last_dw_q + 1'b1);
  assign merged_be = last_be_q | slot_be;

  always_comb begin
    narrow_merge = 1'b0;
    narrow_start = 1'b0;
    narrow_join = join_q;
    narrow_how = how_q;
    narrow_last_be = last_be_q;
    if (slot_be != '0) begin
      if (same_dw && ((how_q != LAST_FROM_LOW) || be_low(merged_be))) begin
        narrow_merge = 1'b1;
        narrow_join = state_after(how_q, dw_index[0], merged_be);
        narrow_last_be = merged_be;
      end else if (next_dw && may_join(join_q, slot_be)) begin
        narrow_how = joined_from(join_q);
        narrow_join = state_after(narrow_how, dw_index[0], slot_be);
        narrow_last_be = slot_be;
      end else begin
        narrow_start = 1'b1;
        narrow_how = LAST_STARTED;
        narrow_join = state_after(LAST_STARTED, dw_index[0], slot_be);
        narrow_last_be = slot_be;
      end
    end
  end

  // A wide beat that leaves nothing to join closes its TLP at once; a narrow one may still
  // merge bytes into its last DW.
  join_e beat_join;
  logic  close_after;

  assign beat_join   = narrow ? narrow_join : chain[DW_PER_BEAT];
  assign close_after = beat_last || mps_end || (!narrow && (beat_join == JOIN_NONE));

  logic pack_free;

  assign cut_go = !w_empty && !burst_empty && pack_free;
  assign w_pop = cut_go;
  assign burst_pop = cut_go && beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_first <= 1'b1;
      cut_beat  <= '0;
      open_q    <= 1'b0;
      join_q    <= JOIN_NONE;
      how_q     <= LAST_STARTED;
      last_be_q <= '0;
      last_dw_q <= '0;
    end else if (cut_go) begin
      cut_first <= beat_last;
      cut_beat  <= beat_last ? '0 : cut_beat + 1'b1;
      if (close_after) begin
        open_q <= 1'b0;
        join_q <= JOIN_NONE;
      end else begin
        open_q <= open_q || (|filled);
        join_q <= beat_join;
      end
      if (narrow && (slot_be != '0)) begin
        how_q     <= narrow_how;
        last_be_q <= narrow_last_be;
        last_dw_q <= dw_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cut_go) begin
      cut_addr  <= next_addr;
      cut_lanes <= beat_lanes(next_addr[4:0], burst.size);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pack stage input register

  logic                               pack_valid;
  logic                               pack_doom;
  logic                               pack_pop;
  logic [                 DATA_W-1:0] pack_data;
  logic [             LINE_BYTES-1:0] pack_strb;
  logic [            DW_PER_BEAT-1:0] pack_filled;
  logic [            DW_PER_BEAT-1:0] pack_start;
  logic                               pack_merge;
  logic                               pack_close;
  logic                               pack_burst_last;
  logic [                    B_W-1:0] pack_b;
  logic [PCIE_ADDR_W-1:LINE_ADDR_LSB] pack_line_addr;
  logic [                        2:0] pack_top_slot;
  logic                               pack_top_whole;
  logic                               pack_ro;
  logic                               pack_ns;
  logic [                       15:0] pack_requester_id;

  assign pack_free = !pack_valid || pack_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
      pack_doom  <= 1'b0;
    end else begin
      if (pack_free) pack_valid <= cut_go;
      pack_doom <= (pack_free ? head_doom : pack_doom) || cfg.link_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (cut_go) begin
      pack_data <= w_data;
      pack_strb <= strb;
      pack_filled <= in_beat & filled;
      pack_start <= narrow ? (DW_PER_BEAT'(narrow_start) << slot) : wide_start;
      pack_merge <= narrow && narrow_merge;
      pack_close <= close_after;
      pack_burst_last <= beat_last;
      pack_b <= {burst.id, burst.resp};
      pack_line_addr <= {
        burst.pcie_base[PCIE_ADDR_W-1:AXI_ADDR_W],
        (burst.pcie_base[AXI_ADDR_W-1:PAGE_LSB] & ~burst.offset_mask)
            | (beat_addr[AXI_ADDR_W-1:PAGE_LSB] & burst.offset_mask),
        beat_addr[PAGE_LSB-1:LINE_ADDR_LSB]
      };
      pack_top_slot <= top_byte[4:2];
      pack_top_whole <= &top_byte[1:0];
      pack_ro <= burst.ro;
      pack_ns <= burst.ns;
      pack_requester_id <= burst.requester_id;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Pack stage: one run of DWs of one TLP per cycle

  logic [DW_PER_BEAT-1:0] done;
  logic [DW_PER_BEAT-1:0] left;
  logic [DW_PER_BEAT-1:0] first_slot;
  logic [DW_PER_BEAT-1:0] run;
  logic [DW_PER_BEAT-1:0] run_end;
  logic                   more;
  logic                   run_start;
  logic [            2:0] run_lo;
  logic [            3:0] run_dws;
  logic [            3:0] lo_be;
  logic [            3:0] end_be;
  logic                   tail_open;

  assign left = pack_filled & ~done;
  assign first_slot = left & (~left + 1'b1);
  assign run_start = |(first_slot & pack_start);
  assign tail_open = !pack_top_whole && run_end[pack_top_slot];

  always_comb begin
    logic joined;
    joined = 1'b0;
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      joined = first_slot[i] || (joined && left[i] && !pack_start[i]);
      run[i] = joined;
    end
    for (int i = 0; i < DW_PER_BEAT - 1; i++) run_end[i] = run[i] && !run[i+1];
    run_end[DW_PER_BEAT-1] = run[DW_PER_BEAT-1];
    more = |(left & ~run);
    run_lo = '0;
    run_dws = '0;
    lo_be = '0;
    end_be = '0;
    for (int i = 0; i < DW_PER_BEAT; i++) begin
      if (first_slot[i]) run_lo = 3'(i);
      run_dws = run_dws + 4'(run[i]);
      lo_be   = lo_be | (first_slot[i] ? pack_strb[4*i+:4] : 4'b0);
      end_be  = end_be | (run_end[i] ? pack_strb[4*i+:4] : 4'b0);
    end
  end

  // open TLP
  logic                   tlp_open;
  logic                   tlp_doom;
  logic [PCIE_ADDR_W-1:2] tlp_addr;
  logic [            2:0] tlp_rot;
  logic [   TLP_DW_W-1:0] tlp_dws;
  logic [            3:0] tlp_first_be;
  logic [            3:0] tlp_last_be;
  logic [ TLP_LINE_W-1:0] tlp_lines;
  logic                   tlp_ro;
  logic                   tlp_ns;
  logic [           15:0] tlp_requester_id;
  logic                   close_pending;
  logic                   b_pending;
  logic [     DATA_W-1:0] line_data;
  logic                   line_held;

  // rotate the beat so that the TLP's first DW sits in lane 0
  logic [            2:0] rot;
  logic [            2:0] first_lane;
  logic [DW_PER_BEAT-1:0] run_lanes;
  logic [DW_PER_BEAT-1:0] run_end_lanes;
  logic [DW_PER_BEAT-1:0] upper_lanes;
  logic [     DATA_W-1:0] rot_data;
  logic [ LINE_BYTES-1:0] rot_strb;
  logic [     DATA_W-1:0] merged_line;
  logic [     DATA_W-1:0] carry_line;
  logic                   wraps;
  logic                   lane7_done;

  assign rot = run_start ? run_lo : tlp_rot;
  assign first_lane = run_start ? 3'd0 : (run_lo - tlp_rot);

  always_comb begin
    for (int l = 0; l < DW_PER_BEAT; l++) begin
      logic [2:0] src;
      src = 3'(l) + rot;
      rot_data[32*l+:32] = pack_data[32*src+:32];
      rot_strb[4*l+:4] = pack_strb[4*src+:4];
      run_lanes[l] = run[src];
      run_end_lanes[l] = run_end[src];
      upper_lanes[l] = (3'(l) >= first_lane);
    end
  end

  always_comb begin
    for (int l = 0; l < DW_PER_BEAT; l++) begin
      for (int b = 0; b < 4; b++) begin
        logic [7:0] held;
        logic [7:0] fresh;
        held = line_held ? line_data[32*l+8*b+:8] : 8'h00;
        fresh = rot_strb[4*l+b] ? rot_data[32*l+8*b+:8] : 8'h00;
        merged_line[32*l+8*b+:8] = (run_lanes[l] && upper_lanes[l] && rot_strb[4*l+b])
            ? fresh : held;
        carry_line[32*l+8*b+:8] = (run_lanes[l] && !upper_lanes[l]) ? fresh : 8'h00;
      end
    end
  end

  assign wraps = |(run_lanes & ~upper_lanes);
  assign lane7_done = run_lanes[DW_PER_BEAT-1] && !(run_end_lanes[DW_PER_BEAT-1] && tail_open);

  // action of this cycle
  logic room;
  logic close_first;
  logic do_run;
  logic do_close;
  logic close_now;
  logic run_closes;
  logic write_line;
  logic [DATA_W-1:0] write_data;
  logic b_push;

  logic [TLP_DW_W-1:0] new_dws;
  logic [3:0] new_first_be;
  logic [3:0] new_last_be;
  logic [TLP_LINE_W-1:0] new_lines;
  logic [PCIE_ADDR_W-1:2] new_addr;

  logic hq_full;
  logic [$clog2(OB_POSTED_LINES):0] lines_used;

  assign room = (lines_used < ($clog2(OB_POSTED_LINES) + 1)'(OB_POSTED_LINES)) && !hq_full;
  assign close_first = tlp_open && (close_pending || (pack_valid && (|left) && run_start));
  assign do_close = room && close_first;
  assign do_run = room && !close_first && pack_valid && (|left);
  assign run_closes = more || pack_close;

  // an empty beat, or the end of a beat, may close the TLP with its held line
  logic empty_beat;
  assign empty_beat = room && !close_first && pack_valid && !(|left);

  always_comb begin
    new_addr = tlp_addr;
    new_dws = tlp_dws;
    new_first_be = tlp_first_be;
    new_last_be = tlp_last_be;
    new_lines = tlp_lines;
    if (do_run) begin
      if (run_start) begin
        new_addr = {pack_line_addr, run_lo};
        new_dws = TLP_DW_W'(run_dws);
        new_first_be = lo_be;
        new_last_be = end_be;
        new_lines = '0;
      end else if (pack_merge) begin
        new_last_be = tlp_last_be | lo_be;
        if (tlp_dws == TLP_DW_W'(1)) new_first_be = tlp_first_be | lo_be;
      end else begin
        new_dws = tlp_dws + TLP_DW_W'(run_dws);
        new_last_be = end_be;
      end
    end
    if (write_line) new_lines = new_lines + 1'b1;
  end

  always_comb begin
    write_line = 1'b0;
    write_data = merged_line;
    close_now  = 1'b0;
    if (do_close || (empty_beat && pack_close && tlp_open)) begin
      write_line = line_held;
      write_data = line_data;
      close_now  = 1'b1;
    end else if (do_run) begin
      write_line = wraps || lane7_done || run_closes;
      close_now  = run_closes && !wraps;
    end
  end

  assign pack_pop = (do_run && !more) || empty_beat;
  assign b_push = (pack_pop && pack_burst_last && !(do_run && run_closes && wraps))
      || (do_close && b_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done          <= '0;
      tlp_open      <= 1'b0;
      tlp_doom      <= 1'b0;
      close_pending <= 1'b0;
      b_pending     <= 1'b0;
      line_held     <= 1'b0;
    end else begin
      if (do_run) done <= more ? (done | run) : '0;
      else if (empty_beat) done <= '0;

      if (close_now) tlp_open <= 1'b0;
      else if (do_run) tlp_open <= 1'b1;

      if (do_run && run_start) tlp_doom <= pack_doom || cfg.link_drop;
      else tlp_doom <= tlp_doom || cfg.link_drop;

      if (do_close) begin
        close_pending <= 1'b0;
        b_pending     <= 1'b0;
      end else if (do_run && run_closes && wraps) begin
        close_pending <= 1'b1;
        b_pending     <= pack_burst_last && !more;
      end

      if (close_now) line_held <= 1'b0;
      else if (do_run) line_held <= wraps || !lane7_done;
    end
  end

  always_ff @(posedge clk) begin
    if (do_run) begin
      line_data <= wraps ? carry_line : merged_line;
      tlp_addr <= new_addr;
      tlp_dws <= new_dws;
      tlp_first_be <= new_first_be;
      tlp_last_be <= new_last_be;
      if (run_start) begin
        tlp_rot          <= run_lo;
        tlp_ro           <= pack_ro;
        tlp_ns           <= pack_ns;
        tlp_requester_id <= pack_requester_id;
      end
    end
    if (do_run || do_close || empty_beat) tlp_lines <= new_lines;
  end

  // attributes of the closing TLP
  logic        close_ro;
  logic        close_ns;
  logic [15:0] close_requester_id;
  logic        close_doom;

  assign close_ro = (do_run && run_start) ? pack_ro : tlp_ro;
  assign close_ns = (do_run && run_start) ? pack_ns : tlp_ns;
  assign close_requester_id = (do_run && run_start) ? pack_requester_id : tlp_requester_id;
  assign close_doom = ((do_run && run_start) ? pack_doom : tlp_doom) || cfg.link_drop;

  // ------------------------------------------------------------------------------------------
  // B in AW order

  logic [                B_W-1:0] b_saved;
  logic                           b_empty;
  logic                           b_full;
  logic [                B_W-1:0] b_head;
  logic                           b_load;
  logic [$clog2(B_QUEUE_DEPTH):0] b_level;

  ptm_fifo #(
      .WIDTH(B_W),
      .DEPTH(B_QUEUE_DEPTH)
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (b_push),
      .push_data(do_close ? b_saved : pack_b),
      .pop      (b_load),
      .pop_data (b_head),
      .empty    (b_empty),
      .full     (b_full),
      .level    (b_level)
  );

  // the deferred B waits with its burst's last TLP
  always_ff @(posedge clk) begin
    if (do_run && run_closes && wraps) b_saved <= pack_b;
  end

  assign b_take = s_axi_bvalid && s_axi_bready;
  assign b_load = !b_empty && (!s_axi_bvalid || s_axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (!s_axi_bvalid || s_axi_bready) begin
      s_axi_bvalid <= !b_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) {s_axi_bid, s_axi_bresp} <= b_head;
  end

  // ------------------------------------------------------------------------------------------
  // posted buffer and P source

  logic [CNT_NUM-1:0] src_count;
  logic [ERR_NUM-1:0] src_error;

  ptm_axb_ob_write_src #(
      .DWS_W  (TLP_DW_W),
      .LINES_W(TLP_LINE_W)
  ) u_src (
      .clk               (clk),
      .rst_n             (rst_n),
      .link_drop         (cfg.link_drop),
      .line_valid        (write_line),
      .line_data         (write_data),
      .close_valid       (close_now),
      .close_addr        (new_addr),
      .close_dws         (new_dws),
      .close_first_be    (new_first_be),
      .close_last_be     (new_last_be),
      .close_lines       (new_lines),
      .close_ro          (close_ro),
      .close_ns          (close_ns),
      .close_requester_id(close_requester_id),
      .close_doom        (close_doom),
      .header_full       (hq_full),
      .lines_used        (lines_used),
      .count             (src_count),
      .error             (src_error),
      .p_queued          (order.p_queued),
      .tlp               (tlp)
  );

  assign status.ob_posted_lines = lines_used;

  // ------------------------------------------------------------------------------------------
  // events

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev.count <= '0;
      ev.error <= '0;
    end else begin
      ev.count <= aw_count | src_count;
      ev.error <= aw_error | src_error;
    end
  end

  assign ev.log_valid = 1'b0;
  assign ev.log_class = '0;
  assign ev.log_hdr   = '0;

  logic unused_status;
  assign unused_status = ^{burst_full, w_full, b_full, b_level};

endmodule
