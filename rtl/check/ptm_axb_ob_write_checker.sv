// Assertions on the outbound write unit's AXI handshakes, queues, posted buffer and P source
module ptm_axb_ob_write_checker
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W      = 6,
    parameter int BURST_COUNT_W = 3,
    parameter int W_QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [    DATA_W-1:0] s_axi_wdata,
    input logic [    STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,

    input logic link_drop,

    input logic                     burst_push,
    input logic                     burst_full,
    input logic                     burst_pop,
    input logic                     burst_empty,
    input logic [BURST_COUNT_W-1:0] burst_level,
    input logic [BURST_COUNT_W-1:0] burst_doom,
    input logic                     w_push,
    input logic                     w_full,
    input logic                     w_pop,
    input logic                     w_empty,
    input logic                     b_push,
    input logic                     b_full,
    input logic                     b_pop,
    input logic                     b_empty,
    input logic                     header_push,
    input logic                     header_full,
    input logic                     header_pop,
    input logic                     header_empty,
    input logic                     line_push,
    input logic                     line_queue_full,
    input logic                     line_queue_pop,
    input logic                     line_queue_empty,

    input logic                             line_write,
    input logic                             line_free,
    input logic [$clog2(OB_POSTED_LINES):0] lines_used,
    input logic                             line_held,
    input logic                             tlp_open,

    input logic                 tlp_valid,
    input logic                 tlp_ready,
    input logic                 tlp_sop,
    input logic                 tlp_eop,
    input logic [    HDR_W-1:0] tlp_hdr,
    input logic [   DATA_W-1:0] tlp_data,
    input logic [DCREDIT_W-1:0] tlp_dcredits,
    input logic [    SEQ_W-1:0] p_queued
);

  localparam int OUT_W = $clog2(B_QUEUE_DEPTH) + 1;
  localparam int PTR_W = $clog2(B_QUEUE_DEPTH);

  // Checks follow the sampled reset, because a testbench may drive rst_n at the clock edge and
  // the current value would turn them on at the edge that samples rst_n low.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // reset
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !s_axi_awready && !s_axi_wready && !s_axi_bvalid
      && !tlp_valid);

  // AXI handshakes; the master's side is checked too, since the unit relies on it
  a_aw_hold :
  assert property (s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));

  a_w_hold :
  assert property (s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_b_hold :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // B answers accepted bursts in AW order, at most B_QUEUE_DEPTH of them open
  logic [AXI_ID_W-1:0] accepted_id [B_QUEUE_DEPTH];
  logic [   PTR_W-1:0] accept_ptr;
  logic [   PTR_W-1:0] answer_ptr;
  logic [   OUT_W-1:0] open_bursts;
  logic                aw_take;
  logic                b_take;

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign b_take  = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_ptr  <= '0;
      answer_ptr  <= '0;
      open_bursts <= '0;
    end else begin
      if (aw_take) begin
        accepted_id[accept_ptr] <= s_axi_awid;
        accept_ptr <= accept_ptr + 1'b1;
      end
      if (b_take) answer_ptr <= answer_ptr + 1'b1;
      open_bursts <= open_bursts + OUT_W'(aw_take) - OUT_W'(b_take);
    end
  end

  a_b_accepted :
  assert property (s_axi_bvalid |-> open_bursts != '0);

  a_b_order :
  assert property (s_axi_bvalid |-> s_axi_bid == accepted_id[answer_ptr]);

  a_b_limit :
  assert property (open_bursts <= OUT_W'(B_QUEUE_DEPTH));

  // W beats taken ahead of their AW, at most one less than the W queue holds
  localparam int MAX_BURST_BEATS = 256;
  localparam int AHEAD_W = $clog2(B_QUEUE_DEPTH * MAX_BURST_BEATS) + 2;

  logic signed [AHEAD_W-1:0] w_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_ahead <= '0;
    end else begin
      w_ahead <= w_ahead + AHEAD_W'(s_axi_wvalid && s_axi_wready)
          - (aw_take ? AHEAD_W'(s_axi_awlen) + 1'b1 : '0);
    end
  end

  a_w_ahead :
  assert property (w_ahead < $signed(AHEAD_W'(W_QUEUE_DEPTH)));

  // queues
  a_burst_push :
  assert property (burst_push |-> !burst_full);
  a_burst_pop :
  assert property (burst_pop |-> !burst_empty);
  a_w_push :
  assert property (w_push |-> !w_full);
  a_w_pop :
  assert property (w_pop |-> !w_empty);
  a_b_push :
  assert property (b_push |-> !b_full);
  a_b_pop :
  assert property (b_pop |-> !b_empty);
  a_header_push :
  assert property (header_push |-> !header_full);
  a_header_pop :
  assert property (header_pop |-> !header_empty);
  a_line_push :
  assert property (line_push |-> !line_queue_full);
  a_line_pop :
  assert property (line_queue_pop |-> !line_queue_empty);

  // every line written is freed once: the count never leaves 0 .. OB_POSTED_LINES
  a_line_room :
  assert property (line_write |-> lines_used < ($clog2(OB_POSTED_LINES) + 1)'(OB_POSTED_LINES));
  a_line_freed_once :
  assert property (line_free |-> lines_used != '0 || line_write);
  a_lines_bound :
  assert property (lines_used <= ($clog2(OB_POSTED_LINES) + 1)'(OB_POSTED_LINES));

  // the pack stage holds a partial line only for an open TLP
  a_held_line :
  assert property (line_held |-> tlp_open);

  // P source: the sop beat is held until taken, except that a link drop withdraws it
  a_sop_hold :
  assert property (tlp_valid && tlp_sop && !tlp_ready && !link_drop |=> tlp_valid && tlp_sop
      && $stable(
      {tlp_hdr, tlp_data, tlp_dcredits, tlp_eop}
  ));

  // further beats of a started TLP are never withdrawn
  a_beat_hold :
  assert property (tlp_valid && !tlp_sop && !tlp_ready |=> tlp_valid && !tlp_sop && $stable(
      {tlp_data, tlp_eop}
  ));

  // beats per TLP follow Length, and a sop comes only after the last eop
  logic       in_tlp;
  logic [5:0] beats_left;
  logic [5:0] sop_beats;

  assign sop_beats = 6'((int'(hdr_length(tlp_hdr)) + DW_PER_BEAT - 1) / DW_PER_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_tlp     <= 1'b0;
      beats_left <= '0;
    end else if (tlp_valid && tlp_ready) begin
      in_tlp     <= !tlp_eop;
      beats_left <= (tlp_sop ? sop_beats : beats_left) - 1'b1;
    end
  end

  a_sop_between :
  assert property (tlp_valid |-> tlp_sop == !in_tlp);

  a_eop_length :
  assert property (tlp_valid |-> tlp_eop == ((tlp_sop ? sop_beats : beats_left) == 6'd1));

  a_dcredits :
  assert property (tlp_valid && tlp_sop |-> tlp_dcredits == data_credits(hdr_length(tlp_hdr)));

  // bursts marked at a link drop are queued ones
  a_burst_doom :
  assert property (burst_doom <= burst_level);

  // p_queued moves by one TLP at a time outside a link drop
  a_p_queued_step :
  assert property (!link_drop |=> p_queued == $past(
      p_queued
  ) || p_queued == $past(
      p_queued
  ) + 1'b1);

endmodule

bind ptm_axb_ob_write ptm_axb_ob_write_checker #(
    .AXI_ID_W     (AXI_ID_W),
    .BURST_COUNT_W(BURST_COUNT_W),
    .W_QUEUE_DEPTH(W_QUEUE_DEPTH)
) u_ob_write_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axi_awid      (s_axi_awid),
    .s_axi_awaddr    (s_axi_awaddr),
    .s_axi_awlen     (s_axi_awlen),
    .s_axi_awsize    (s_axi_awsize),
    .s_axi_awburst   (s_axi_awburst),
    .s_axi_awvalid   (s_axi_awvalid),
    .s_axi_awready   (s_axi_awready),
    .s_axi_wdata     (s_axi_wdata),
    .s_axi_wstrb     (s_axi_wstrb),
    .s_axi_wlast     (s_axi_wlast),
    .s_axi_wvalid    (s_axi_wvalid),
    .s_axi_wready    (s_axi_wready),
    .s_axi_bid       (s_axi_bid),
    .s_axi_bresp     (s_axi_bresp),
    .s_axi_bvalid    (s_axi_bvalid),
    .s_axi_bready    (s_axi_bready),
    .link_drop       (cfg.link_drop),
    .burst_push      (aw_take),
    .burst_full      (burst_full),
    .burst_pop       (burst_pop),
    .burst_empty     (burst_empty),
    .burst_level     (burst_level),
    .burst_doom      (burst_doom),
    .w_push          (w_take),
    .w_full          (w_full),
    .w_pop           (w_pop),
    .w_empty         (w_empty),
    .b_push          (b_push),
    .b_full          (b_full),
    .b_pop           (b_load),
    .b_empty         (b_empty),
    .header_push     (u_src.hq_push),
    .header_full     (u_src.header_full),
    .header_pop      (u_src.hq_pop),
    .header_empty    (u_src.hq_empty),
    .line_push       (u_src.f_push),
    .line_queue_full (u_src.f_full),
    .line_queue_pop  (u_src.f_pop),
    .line_queue_empty(u_src.f_empty),
    .line_write      (write_line),
    .line_free       (u_src.o_pop),
    .lines_used      (lines_used),
    .line_held       (line_held),
    .tlp_open        (tlp_open),
    .tlp_valid       (tlp.valid),
    .tlp_ready       (tlp.ready),
    .tlp_sop         (tlp.sop),
    .tlp_eop         (tlp.eop),
    .tlp_hdr         (tlp.hdr),
    .tlp_data        (tlp.data),
    .tlp_dcredits    (tlp.dcredits),
    .p_queued        (order.p_queued)
);
