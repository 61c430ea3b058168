// Window order of inbound writes, seen from the ports of ptm_axb_ib_write
module ptm_axb_ib_write_order_sva
  import ptm_axb_pkg::*;
#(
    // the unit holds IB_POSTED_ENTRIES (32) records, and one more may be issued but not yet on AW
    parameter int RECORDS = 64
) (
    input logic clk,
    input logic rst_n,

    input logic             link_drop,
    input logic             commit,
    input logic [WIN_W-1:0] commit_window,

    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  localparam int PTR_W = $clog2(RECORDS);
  localparam int COUNT_W = PTR_W + 1;
  localparam int AW_W = 32;

  // Windows of the committed writes not yet shown on AW, in order. We empty it at a link drop,
  // because the unit discards every write of the old session without an AW.
  logic [  WIN_W-1:0] window         [RECORDS];
  logic [  PTR_W-1:0] head;
  logic [  PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic               aw_held;
  logic               aw_new;
  logic [  WIN_W-1:0] aw_window;
  logic [COUNT_W-1:0] count_after_aw;

  assign aw_new = m_axi_awvalid && !aw_held;
  assign aw_window = window[head];
  assign count_after_aw = aw_new ? (count - 1'b1) : count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head    <= '0;
      tail    <= '0;
      count   <= '0;
      aw_held <= 1'b0;
    end else begin
      aw_held <= m_axi_awvalid && !m_axi_awready;
      if (commit) begin
        window[tail] <= commit_window;
        tail <= tail + 1'b1;
      end

      if (link_drop) begin
        head  <= tail + PTR_W'(commit);
        count <= '0;
      end else begin
        if (aw_new) head <= head + 1'b1;
        count <= count_after_aw + COUNT_W'(commit);
      end
    end
  end

  // AWs shown and Bs taken
  logic [AW_W-1:0] shown;
  logic [AW_W-1:0] answered;
  logic [WIN_W-1:0] previous_window;
  logic any_shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown     <= '0;
      answered  <= '0;
      any_shown <= 1'b0;
    end else begin
      if (aw_new) begin
        shown <= shown + 1'b1;
        previous_window <= aw_window;
        any_shown <= 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) answered <= answered + 1'b1;
    end
  end

  logic record_ok;
  logic window_ok;

  assign record_ok = (!commit || (count_after_aw < COUNT_W'(RECORDS)))
      && (!aw_new || (count != '0));
  assign window_ok = !aw_new || !any_shown || (aw_window == previous_window) || (shown == answered);

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  ib_write_records :
  assert property (record_ok)
  else $error("AW without a committed write behind it, or more writes than the shadow holds");

  // A write to another window than the AW before it waits until every earlier write has its B.
  ib_write_window_order :
  assert property (window_ok)
  else
    $error(
        "AW to window %0d while %0d earlier writes lack their B",
        $sampled(
            aw_window
        ),
        $sampled(
            shown - answered
        )
    );
`endif

endmodule

bind ptm_axb_ib_write ptm_axb_ib_write_order_sva u_ib_write_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_drop    (cfg.link_drop),
    .commit       (rxw.commit),
    .commit_window(rxw.write.window),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
