// Assertions on inbound writes: AXI master handshakes, burst framing, B count, the window order
module ptm_axb_ib_write_checker
  import ptm_axb_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [    DATA_W-1:0] m_axi_wdata,
    input logic [    STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    // records, jobs and W beats
    input logic             commit,
    input logic             record_full,
    input logic             record_empty,
    input logic             record_pop,
    input logic             issue,
    input logic             skip,
    input logic [WIN_W-1:0] head_window,
    input logic             head_session,
    input logic             session,
    input logic             job_full,
    input logic             job_empty,
    input logic             job_load,
    input logic             w_push,
    input logic             w_full,
    input logic             w_empty,
    input logic             w_load,
    input logic [      6:0] outstanding,

    // posted_done and credits
    input logic [    SEQ_W-1:0] posted_done,
    input logic                 free_ph,
    input logic [DCREDIT_W-1:0] free_pd
);

  localparam int LEN_DEPTH = 64;
  localparam int LEN_PTR_W = $clog2(LEN_DEPTH);
  localparam int COUNT_W = 32;

  // AW presented, W bursts framed by the awlen of each presented AW
  // W may run ahead of the AW handshake, never ahead of the AW being shown.
  logic                 aw_held;
  logic                 aw_new;
  logic [          7:0] len_queue   [LEN_DEPTH];
  logic [LEN_PTR_W-1:0] len_head;
  logic [LEN_PTR_W-1:0] len_tail;
  logic [  COUNT_W-1:0] presented;
  logic [  COUNT_W-1:0] bursts_done;
  logic [          7:0] w_beat;
  logic                 w_take;
  logic                 b_take;
  logic [  COUNT_W-1:0] aw_taken;
  logic [  COUNT_W-1:0] b_count;

  assign aw_new = m_axi_awvalid && !aw_held;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held     <= 1'b0;
      len_head    <= '0;
      len_tail    <= '0;
      presented   <= '0;
      bursts_done <= '0;
      w_beat      <= '0;
      aw_taken    <= '0;
      b_count     <= '0;
    end else begin
      aw_held <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        len_queue[len_tail] <= m_axi_awlen;
        len_tail <= len_tail + 1'b1;
        presented <= presented + 1'b1;
      end
      if (w_take) begin
        if (m_axi_wlast) begin
          w_beat      <= '0;
          len_head    <= len_head + 1'b1;
          bursts_done <= bursts_done + 1'b1;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) aw_taken <= aw_taken + 1'b1;
      if (b_take) b_count <= b_count + 1'b1;
    end
  end

  // window order, from the records as they are issued
  logic [WIN_W-1:0] previous_window;
  logic             any_issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_issued <= 1'b0;
    end else if (issue) begin
      previous_window <= head_window;
      any_issued <= 1'b1;
    end
  end

  // posted_done steps
  logic [SEQ_W-1:0] done_step;

  always_ff @(posedge clk) begin
    if (!rst_n) done_step <= '0;
    else done_step <= posted_done + SEQ_W'(b_take) + SEQ_W'(skip);
  end

  logic credit_due;

  always_ff @(posedge clk) begin
    if (!rst_n) credit_due <= 1'b0;
    else credit_due <= w_take && m_axi_wlast;
  end

`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // reset, from the edge after one that sampled rst_n low
  a_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("AW or W valid, or bready, high after a reset edge");

  // AXI handshakes
  a_aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW withdrawn or changed before awready");

  a_w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W withdrawn or changed before wready");

  a_w_after_aw :
  assert property (m_axi_wvalid |-> (presented != bursts_done) || aw_new)
  else $error("W beat for a burst whose AW has not been shown");

  a_wlast :
  assert property (w_take |-> m_axi_wlast == (w_beat == len_queue[len_head]))
  else
    $error(
        "wlast %0b on beat %0d of a burst with awlen %0d",
        $sampled(
            m_axi_wlast
        ),
        $sampled(
            w_beat
        ),
        $sampled(
            len_queue[len_head]
        )
    );

  // Equality, since the counts wrap and a B never passes its AW
  a_b_bound :
  assert property (b_take |-> aw_taken != b_count)
  else $error("B beyond the AWs issued");

  a_bready :
  assert property ($past(rst_n) |-> m_axi_bready)
  else $error("bready low out of reset");

  // ordering invariant
  a_window_order :
  assert property (issue && any_issued && (head_window != previous_window)
      |-> (presented == b_count) && (!m_axi_awvalid || m_axi_awready))
  else
    $error(
        "AW to window %0d while %0d earlier writes lack their B",
        $sampled(
            head_window
        ),
        $sampled(
            presented - b_count
        )
    );

  a_issue_current :
  assert property (issue |-> head_session == session)
  else $error("write from before a link drop issued on AW");

  a_skip_drained :
  assert property (skip |-> (outstanding == '0) && !m_axi_awvalid)
  else $error("write skipped while earlier writes lack their B");

  a_outstanding_cap :
  assert property (outstanding <= 7'(MAX_OUTSTANDING))
  else $error("%0d writes outstanding", $sampled(outstanding));

  // posted_done moves by the B and skips of the cycle before
  a_posted_done_step :
  assert property ($past(rst_n) |-> posted_done == done_step)
  else $error("posted_done moved without a B or a skip");

  // credits
  a_credit_after_w :
  assert property (free_ph || (free_pd != '0) |-> credit_due && free_ph && (free_pd != '0))
  else $error("credits returned without a finished write");

  // queues
  a_record_room :
  assert property (commit |-> !record_full)
  else $error("write committed into a full record queue");

  a_record_pop :
  assert property (record_pop |-> !record_empty)
  else $error("record queue popped while empty");

  a_one_pop :
  assert property (!(issue && skip))
  else $error("record both issued and skipped");

  a_job_room :
  assert property (issue |-> !job_full)
  else $error("job pushed into a full queue");

  a_job_pop :
  assert property (job_load |-> !job_empty)
  else $error("job queue popped while empty");

  a_w_room :
  assert property (w_push |-> !w_full)
  else $error("W beat pushed into a full queue");

  a_w_pop :
  assert property (w_load |-> !w_empty)
  else $error("W beat queue popped while empty");

  c_window_wait :
  cover property (!issue && !record_empty && (head_window != previous_window) && !skip);

  c_skip :
  cover property (skip);

  c_b_outstanding :
  cover property (outstanding > 7'd4);
`endif

endmodule

bind ptm_axb_ib_write ptm_axb_ib_write_checker #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_ib_write_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .commit       (rxw.commit),
    .record_full  (record_full),
    .record_empty (record_empty),
    .record_pop   (record_pop),
    .issue        (issue),
    .skip         (skip),
    .head_window  (head.write.window),
    .head_session (head.session),
    .session      (session),
    .job_full     (job_full),
    .job_empty    (job_empty),
    .job_load     (job_load),
    .w_push       (d_emit),
    .w_full       (w_full),
    .w_empty      (w_empty),
    .w_load       (w_load),
    .outstanding  (outstanding),
    .posted_done  (order.posted_done),
    .free_ph      (rxw.free_ph),
    .free_pd      (rxw.free_pd)
);
