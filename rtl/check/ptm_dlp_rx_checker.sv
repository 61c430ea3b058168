// Assertions on the DLP receive outputs: pl_dllp framing and no NOP, pl_data beat order
module ptm_dlp_rx_checker
  import ptm_pkg::*;
#(
    parameter int DLLP_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input logic in_beat,
    input logic in_deliver,

    input logic fdi_pl_valid,
    input logic out_beat,

    input logic              fdi_pl_dllp_valid,
    input logic [DLLP_W-1:0] fdi_pl_dllp,
    input logic              fdi_pl_dllp_ofc,

    input logic hold_replaced,
    input logic hold_refused
);

  localparam int BEATS = DLLP_BITS / DLLP_W;

  int                   frame_beat;
  logic [DLLP_BITS-1:0] partial;
  logic [DLLP_BITS-1:0] whole;
  logic                 last;
  logic                 prev_ofc;
  logic                 prev_beat0;

  // pl_dllp framing as the protocol layer sees it
  assign last  = (frame_beat == BEATS - 1);
  assign whole = partial | (DLLP_BITS'(fdi_pl_dllp) << (frame_beat * DLLP_W));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      frame_beat <= 0;
      partial    <= '0;
    end else if (fdi_pl_dllp_valid) begin
      frame_beat <= last ? 0 : frame_beat + 1;
      partial    <= last ? '0 : whole;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_ofc   <= 1'b0;
      prev_beat0 <= 1'b0;
    end else begin
      prev_ofc   <= fdi_pl_dllp_ofc;
      prev_beat0 <= fdi_pl_valid && !out_beat;
    end
  end

  a_no_nop :
  assert property (@(posedge clk) disable iff (!rst_n) fdi_pl_dllp_valid && last |-> whole != '0)
  else $error("all-zero DLLP on pl_dllp");

  a_beats_consecutive :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fdi_pl_dllp_valid && !last && !flush |=> fdi_pl_dllp_valid)
  else $error("pl_dllp DLLP interrupted");

  a_ofc_constant :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fdi_pl_dllp_valid && !last && !flush |=> fdi_pl_dllp_ofc == prev_ofc)
  else $error("pl_dllp_ofc changed inside a DLLP");

  // One DLP arrives at most every two cycles and the serializer drains one DLLP in two, so a
  // hold is always free again by the next accept.
  a_holds_keep_up :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_replaced && !hold_refused)
  else $error("receive hold replaced or refused a DLLP");

  // pl_data beats
  // RDI receive makes the only Reset cut, so a flit marked for delivery always goes out.
  a_flit_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_beat && in_deliver |=> fdi_pl_valid && !out_beat)
  else $error("flit marked for delivery not started on pl_data");

  a_flit_beat1_follows :
  assert property (@(posedge clk) disable iff (!$sampled(
      rst_n
  )) fdi_pl_valid && !out_beat |=> fdi_pl_valid && out_beat)
  else $error("pl_data beat 0 not followed by beat 1");

  a_flit_beat1_after_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n) fdi_pl_valid && out_beat |-> prev_beat0)
  else $error("pl_data beat 1 without beat 0");

endmodule

bind ptm_dlp_rx ptm_dlp_rx_checker #(
    .DLLP_W(DLLP_W)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .in_valid         (in.valid),
    .in_beat          (in.beat),
    .in_deliver       (in.deliver),
    .fdi_pl_valid     (fdi_pl_valid),
    .out_beat         (out_beat),
    .fdi_pl_dllp_valid(fdi_pl_dllp_valid),
    .fdi_pl_dllp      (fdi_pl_dllp),
    .fdi_pl_dllp_ofc  (fdi_pl_dllp_ofc),
    .hold_replaced    (replaced),
    .hold_refused     (refused)
);
