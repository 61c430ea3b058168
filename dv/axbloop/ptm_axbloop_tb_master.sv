// AXI masters of one side on the bridge's slave port, fed by the agents' transaction queues
module ptm_axbloop_tb_master
  import ptm_axb_pkg::*;
  import ptm_axbloop_tb_pkg::*;
#(
    parameter int SIDE = 0,
    parameter int AXI_ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    output logic [  AXI_ID_W-1:0] s_axi_awid,
    output logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    output logic [           7:0] s_axi_awlen,
    output logic [           2:0] s_axi_awsize,
    output logic [           1:0] s_axi_awburst,
    output logic                  s_axi_awlock,
    output logic                  s_axi_awvalid,
    input  logic                  s_axi_awready,
    output logic [    DATA_W-1:0] s_axi_wdata,
    output logic [    STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_wlast,
    output logic                  s_axi_wvalid,
    input  logic                  s_axi_wready,
    input  logic [  AXI_ID_W-1:0] s_axi_bid,
    input  logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_bvalid,
    output logic                  s_axi_bready,

    output logic [  AXI_ID_W-1:0] s_axi_arid,
    output logic [AXI_ADDR_W-1:0] s_axi_araddr,
    output logic [           7:0] s_axi_arlen,
    output logic [           2:0] s_axi_arsize,
    output logic [           1:0] s_axi_arburst,
    output logic                  s_axi_arlock,
    output logic                  s_axi_arvalid,
    input  logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_rid,
    input  logic [    DATA_W-1:0] s_axi_rdata,
    input  logic [           1:0] s_axi_rresp,
    input  logic                  s_axi_rlast,
    input  logic                  s_axi_rvalid,
    output logic                  s_axi_rready
);

  loop_rng rng;
  axi_txn aw_now;
  axi_txn w_now;
  axi_txn ar_now;
  int w_beat;
  axi_txn b_wait[$];
  axi_txn r_wait[$];
  int r_beat;

  initial begin
    rng = new(1000 + SIDE);
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_rready = 1'b0;
  end

  function automatic void drop_all();
    abort_txn(aw_now);
    abort_txn(w_now);
    abort_txn(ar_now);
    for (int i = 0; i < aw_queue[SIDE].size(); i++) abort_txn(aw_queue[SIDE][i]);
    for (int i = 0; i < w_queue[SIDE].size(); i++) abort_txn(w_queue[SIDE][i]);
    for (int i = 0; i < ar_queue[SIDE].size(); i++) abort_txn(ar_queue[SIDE][i]);
    foreach (b_wait[i]) abort_txn(b_wait[i]);
    foreach (r_wait[i]) abort_txn(r_wait[i]);
    aw_queue[SIDE].delete();
    w_queue[SIDE].delete();
    ar_queue[SIDE].delete();
    b_wait.delete();
    r_wait.delete();
    aw_now = null;
    w_now  = null;
    ar_now = null;
    w_beat = 0;
    r_beat = 0;
  endfunction

  function automatic string describe();
    return $sformatf(
        "master %0d: %0d writes wait for B, %0d reads wait for R (beat %0d)",
        SIDE,
        b_wait.size(),
        r_wait.size(),
        r_beat
    );
  endfunction

  function automatic void load_aw();
    aw_now = aw_queue[SIDE].pop_front();
    s_axi_awid <= AXI_ID_W'(aw_now.id);
    s_axi_awaddr <= aw_now.addr;
    s_axi_awlen <= 8'(aw_now.len);
    s_axi_awsize <= 3'(aw_now.size);
    s_axi_awburst <= aw_now.burst;
    s_axi_awlock <= aw_now.lock;
    s_axi_awvalid <= 1'b1;
  endfunction

  function automatic void load_w();
    if (w_now == null) begin
      w_now  = w_queue[SIDE].pop_front();
      w_beat = 0;
    end
    s_axi_wdata  <= w_now.data[w_beat];
    s_axi_wstrb  <= w_now.strb[w_beat];
    s_axi_wlast  <= (w_beat == w_now.len);
    s_axi_wvalid <= 1'b1;
  endfunction

  function automatic void load_ar();
    ar_now = ar_queue[SIDE].pop_front();
    s_axi_arid <= AXI_ID_W'(ar_now.id);
    s_axi_araddr <= ar_now.addr;
    s_axi_arlen <= 8'(ar_now.len);
    s_axi_arsize <= 3'(ar_now.size);
    s_axi_arburst <= ar_now.burst;
    s_axi_arlock <= ar_now.lock;
    s_axi_arvalid <= 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && release_with_traffic[SIDE]) begin
      // requests that the test wants on the ports in the first cycle after reset
      release_with_traffic[SIDE] = 1'b0;
      if (aw_queue[SIDE].size() > 0) load_aw();
      if (w_queue[SIDE].size() > 0) load_w();
      if (ar_queue[SIDE].size() > 0) load_ar();
      s_axi_bready <= 1'b1;
      s_axi_rready <= 1'b1;
    end else if (!rst_n) begin
      drop_all();
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid  <= 1'b0;
      s_axi_arvalid <= 1'b0;
      s_axi_bready  <= 1'b0;
      s_axi_rready  <= 1'b0;
    end else begin
      // write address
      if (s_axi_awvalid && s_axi_awready) begin
        accepted(aw_now);
        b_wait.push_back(aw_now);
        aw_now = null;
        s_axi_awvalid <= 1'b0;
      end
      if (aw_now == null && aw_queue[SIDE].size() > 0 && !rng.chance(master_gap_pct[SIDE]))
        load_aw();

      // write data, in AW order, possibly ahead of its AW
      if (s_axi_wvalid && s_axi_wready) begin
        s_axi_wvalid <= 1'b0;
        if (w_beat == w_now.len) w_now = null;
        else w_beat++;
      end
      if (!(s_axi_wvalid && !s_axi_wready) && (w_now != null || w_queue[SIDE].size() > 0) &&
          !rng.chance(
              master_gap_pct[SIDE]
          ))
        load_w();

      // read address
      if (s_axi_arvalid && s_axi_arready) begin
        accepted(ar_now);
        r_wait.push_back(ar_now);
        ar_now = null;
        s_axi_arvalid <= 1'b0;
      end
      if (ar_now == null && ar_queue[SIDE].size() > 0 && !rng.chance(master_gap_pct[SIDE]))
        load_ar();

      // write response, in AW order
      if (s_axi_bvalid && s_axi_bready) begin
        if (b_wait.size() == 0) begin
          fail($sformatf("side %0d: B id %0d with no write outstanding", SIDE, s_axi_bid));
        end else begin
          automatic axi_txn t = b_wait.pop_front();
          if (s_axi_bid != AXI_ID_W'(t.id))
            fail($sformatf(
                 "side %0d: B id %0d, the oldest write is id %0d at %h",
                 SIDE,
                 s_axi_bid,
                 t.id,
                 t.addr
                 ));
          t.resp = s_axi_bresp;
          write_done(t);
        end
      end
      s_axi_bready <= !rng.chance(master_stall_pct[SIDE]);

      // read data, bursts in AR order
      if (s_axi_rvalid && s_axi_rready) begin
        if (r_wait.size() == 0) begin
          fail($sformatf("side %0d: R id %0d with no read outstanding", SIDE, s_axi_rid));
        end else begin
          automatic axi_txn t = r_wait[0];
          if (s_axi_rid != AXI_ID_W'(t.id))
            fail(
                $sformatf(
                "side %0d: R id %0d, the oldest read is id %0d at %h", SIDE, s_axi_rid, t.id, t.addr
                ));
          if (s_axi_rlast != (r_beat == t.len))
            fail($sformatf(
                 "side %0d: read id %0d at %h, RLAST %0d on beat %0d of %0d",
                 SIDE,
                 t.id,
                 t.addr,
                 s_axi_rlast,
                 r_beat,
                 t.len + 1
                 ));
          t.rdata.push_back(s_axi_rdata);
          t.rresp.push_back(s_axi_rresp);
          if (r_beat == t.len) begin
            void'(r_wait.pop_front());
            r_beat = 0;
            read_done(t);
          end else begin
            r_beat++;
          end
        end
      end
      s_axi_rready <= !rng.chance(master_stall_pct[SIDE]);
    end
  end

  // every valid holds with its payload until taken
  property held(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_b_held :
  assert property (held(s_axi_bvalid, s_axi_bready, 512'({s_axi_bid, s_axi_bresp})))
  else fail($sformatf("side %0d: B changed before it was taken", SIDE));
  a_r_held :
  assert property (held(
      s_axi_rvalid, s_axi_rready, 512'({s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata})
  ))
  else fail($sformatf("side %0d: R changed before it was taken", SIDE));

endmodule
