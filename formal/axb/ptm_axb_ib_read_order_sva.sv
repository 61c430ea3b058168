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

  // Reads in arrival order, each with the posted writes ahead of it that are not yet done. UR
  // requests and flushes leave the NP queue without an AR, so they are never kept. At most
  // NP_QUEUE_DEPTH + 1 reads are held, because a read's AR goes out the cycle after it leaves
  // the queue. Every request while the link is down is discarded.
  logic [  SEQ_W-1:0] ahead       [ENTRIES];
  logic [  PTR_W-1:0] head;
  logic [  PTR_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic [  SEQ_W-1:0] done_before;
  logic               done_step;
  logic               read_push;
  logic               ar_held;
  logic               ar_new;
  logic               ar_found;
  logic               ar_pop;
  logic [  SEQ_W-1:0] push_ahead;

  assign done_step = rst_n && (posted_done != done_before);
  assign read_push = np_push && (np_kind == NP_READ);
  assign ar_new = m_axi_arvalid && !ar_held;
  assign ar_found = (count != '0);
  assign ar_pop = ar_new && ar_found;
  assign push_ahead = np_seq - posted_done;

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
        count <= COUNT_W'(read_push);
      end else begin
        if (ar_pop) head <= head + 1'b1;
        count <= count + COUNT_W'(read_push) - COUNT_W'(ar_pop);
      end
      if (read_push) begin
        ahead[tail] <= push_ahead;
        tail        <= tail + 1'b1;
      end
    end
  end

  logic room;
  logic push_ok;
  logic gate_ok;

  assign room = (count < COUNT_W'(ENTRIES));
  assign push_ok = !np_push || (!push_ahead[SEQ_W-1] && (room || !read_push));
  assign gate_ok = !ar_new || (ar_found && (ahead[head] == '0));

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  ib_read_push :
  assert property (push_ok)
  else $error("request queued behind posted_done, or more reads than the shadow holds");

  // An AR goes out only once every posted write that arrived before its read has its B.
  ib_read_gate :
  assert property (gate_ok)
  else $error("AR with %0d posted writes ahead of its read not done", $sampled(ahead[head]));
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
