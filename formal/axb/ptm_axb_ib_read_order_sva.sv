// Read ordering gate of inbound reads, seen from the ports of ptm_axb_ib_read
module ptm_axb_ib_read_order_sva
  import ptm_axb_pkg::*;
#(
    parameter int ENTRIES = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                     link_up,
    input logic                     np_push,
    input ptm_np_kind_e             np_kind,
    input logic         [SEQ_W-1:0] np_seq,
    input logic         [SEQ_W-1:0] posted_done,

    input logic m_axi_arvalid,
    input logic m_axi_arready
);

  localparam int PTR_W = $clog2(ENTRIES);
  localparam int COUNT_W = PTR_W + 1;

  // Requests in arrival order, each with the posted writes ahead of it that are not yet done.
  // Requests other than reads leave without an AR, so an AR belongs to the oldest read, and
  // every request while the link is down is discarded.
  ptm_np_kind_e               kind        [ENTRIES];
  logic         [  SEQ_W-1:0] ahead       [ENTRIES];
  logic         [  PTR_W-1:0] head;
  logic         [  PTR_W-1:0] tail;
  logic         [COUNT_W-1:0] count;
  logic         [  SEQ_W-1:0] done_before;
  logic                       done_step;
  logic                       ar_held;
  logic                       ar_new;
  logic                       ar_found;
  logic         [  PTR_W-1:0] ar_index;
  logic         [COUNT_W-1:0] ar_skipped;
  logic         [  SEQ_W-1:0] push_ahead;

  assign done_step = rst_n && (posted_done != done_before);
  assign ar_new = m_axi_arvalid && !ar_held;
  assign push_ahead = np_seq - posted_done;

  always_comb begin
    ar_found   = 1'b0;
    ar_index   = head;
    ar_skipped = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if ((COUNT_W'(i) < count) && (kind[head+PTR_W'(i)] == NP_READ)) begin
        ar_found   = 1'b1;
        ar_index   = head + PTR_W'(i);
        ar_skipped = COUNT_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head        <= '0;
      tail        <= '0;
      count       <= '0;
      done_before <= '0;
      ar_held     <= 1'b0;
    end else begin
      done_before <= posted_done;
      ar_held <= m_axi_arvalid && !m_axi_arready;
      for (int i = 0; i < ENTRIES; i++) begin
        if (done_step && (ahead[i] != '0)) ahead[i] <= ahead[i] - 1'b1;
      end
      if (!link_up) begin
        head  <= tail;
        count <= '0;
      end else if (ar_new && ar_found) begin
        head  <= ar_index + 1'b1;
        count <= count - ar_skipped - 1'b1;
      end
      if (np_push) begin
        kind[tail]  <= np_kind;
        ahead[tail] <= push_ahead;
        tail        <= tail + 1'b1;
        if (!link_up) count <= COUNT_W'(1);
        else if (ar_new && ar_found) count <= count - ar_skipped;
        else count <= count + 1'b1;
      end
    end
  end

  logic push_ok;
  logic gate_ok;

  assign push_ok = !np_push || ((count < COUNT_W'(ENTRIES)) && !push_ahead[SEQ_W-1]);
  assign gate_ok = !ar_new || (ar_found && (ahead[ar_index] == '0));

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  ib_read_push :
  assert property (push_ok)
  else $error("request queued behind posted_done, or more requests than the shadow holds");

  // An AR goes out only once every posted write that arrived before its read has its B.
  ib_read_gate :
  assert property (gate_ok)
  else $error("AR with %0d posted writes ahead of its read not done", $sampled(ahead[ar_index]));
`endif

endmodule

bind ptm_axb_ib_read ptm_axb_ib_read_order_sva u_ib_read_order_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .link_up      (cfg.link_up),
    .np_push      (np.push),
    .np_kind      (np.entry.kind),
    .np_seq       (np.entry.posted_seq),
    .posted_done  (order.posted_done),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready)
);
