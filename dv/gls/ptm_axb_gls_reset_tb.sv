// Gate-level reset check of the PCIe-to-AXI bridge: the synthesized netlist starts from X, and
// from the first cycle after rst_n rises every control output must be known
module ptm_axb_gls_reset_tb;
  import ptm_axb_pkg::*;

  localparam int AXI_ID_W = 6;
  localparam int RESET_CYCLES = 3;
  localparam int CHECK_CYCLES = 200;
  localparam int LINK_UP_AT = 4;
  localparam int APB_AT = 6;
  localparam int WRITE_AT = 32;
  localparam int LOOP_DELAY = 4;  // cycles from tl_tx back to tl_rx
  localparam int BURST_LEN = 3;  // four lines, one MWr at the reset MPS of 128 bytes
  localparam int WRITE_ID = 5;
  localparam int READ_ID = 9;

  // One outbound and one inbound window meet at the same PCIe range, so every TLP that the
  // bridge sends comes back to it as an inbound request or a completion.
  localparam int WINDOW_SIZE = 20;
  localparam logic [AXI_ADDR_W-1:0] OB_AXI_BASE = 48'h0000_8000_0000;
  localparam logic [PCIE_ADDR_W-1:0] PCIE_BASE = 64'h0000_0012_3450_0000;
  localparam logic [AXI_ADDR_W-1:0] IB_AXI_BASE = 48'h0000_4000_0000;
  localparam logic [AXI_ADDR_W-1:0] OFFSET = 48'h1_2300;
  localparam logic [31:0] WINDOW_CTRL =
      (32'(WINDOW_SIZE) << WIN_SIZE_LSB) | (32'(1) << WIN_ENABLE_BIT);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // slave port
  logic [AXI_ID_W-1:0] s_axi_awid = '0, s_axi_arid = '0, s_axi_bid, s_axi_rid;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr = '0, s_axi_araddr = '0;
  logic [7:0] s_axi_awlen = '0, s_axi_arlen = '0;
  logic [2:0] s_axi_awsize = AXI_SIZE_LINE, s_axi_arsize = AXI_SIZE_LINE;
  logic [1:0] s_axi_awburst = AXI_BURST_INCR, s_axi_arburst = AXI_BURST_INCR;
  logic s_axi_awlock = 1'b0, s_axi_arlock = 1'b0;
  logic s_axi_awvalid = 1'b0, s_axi_wvalid = 1'b0, s_axi_arvalid = 1'b0;
  logic s_axi_bready = 1'b1, s_axi_rready = 1'b1;
  logic [DATA_W-1:0] s_axi_wdata = '0, s_axi_rdata;
  logic [STRB_W-1:0] s_axi_wstrb = '1;
  logic s_axi_wlast = 1'b0;
  logic s_axi_awready, s_axi_wready, s_axi_arready, s_axi_bvalid, s_axi_rvalid, s_axi_rlast;
  logic [1:0] s_axi_bresp, s_axi_rresp;

  // master port
  logic [AXI_ID_W-1:0] m_axi_awid, m_axi_arid, m_axi_bid = '0, m_axi_rid = '0;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  logic [1:0] m_axi_awburst, m_axi_arburst;
  logic m_axi_awlock, m_axi_arlock;
  logic [3:0] m_axi_awcache, m_axi_arcache;
  logic m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready, m_axi_wlast;
  logic m_axi_awready = 1'b1, m_axi_wready = 1'b1, m_axi_arready = 1'b1;
  logic [DATA_W-1:0] m_axi_wdata, m_axi_rdata = '0;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic [1:0] m_axi_bresp = AXI_OKAY, m_axi_rresp = AXI_OKAY;
  logic m_axi_bvalid = 1'b0, m_axi_rvalid = 1'b0, m_axi_rlast = 1'b0;

  // transaction layer
  logic tl_tx_valid, tl_tx_sop, tl_tx_eop;
  logic tl_tx_ready = 1'b1;
  logic [HDR_W-1:0] tl_tx_hdr, tl_rx_hdr;
  logic [DATA_W-1:0] tl_tx_data, tl_rx_data;
  logic [FC_HDR_W-1:0] tl_tx_fc_ph = '0, tl_tx_fc_nph = '0, tl_tx_fc_cplh = '0;
  logic [FC_DATA_W-1:0] tl_tx_fc_pd = '0, tl_tx_fc_npd = '0, tl_tx_fc_cpld = '0;
  logic [FC_NUM-1:0] tl_tx_fc_inf = '0;
  logic tl_rx_valid, tl_rx_sop, tl_rx_eop;
  logic [1:0] tl_rx_ret_ph, tl_rx_ret_nph, tl_rx_ret_npd;
  logic [8:0] tl_rx_ret_pd;
  logic tl_link_up = 1'b0;
  logic tl_rx_buffers_empty;

  // APB
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = 4'hF;
  logic [31:0] prdata;
  logic pready, pslverr, irq;

  ptm_axi_bridge u_bridge (.*);

  // register writes
  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] data;
  } reg_write_t;

  localparam int REG_WRITES = 11;
  localparam reg_write_t PROGRAM[REG_WRITES] = '{
      '{AXB_OW_BASE + 12'(WIN_SRC_LO), OB_AXI_BASE[31:0]},
      '{AXB_OW_BASE + 12'(WIN_SRC_HI), 32'(OB_AXI_BASE[47:32])},
      '{AXB_OW_BASE + 12'(WIN_DST_LO), PCIE_BASE[31:0]},
      '{AXB_OW_BASE + 12'(WIN_DST_HI), PCIE_BASE[63:32]},
      '{AXB_OW_BASE + 12'(WIN_CTRL), WINDOW_CTRL},
      '{AXB_IW_BASE + 12'(WIN_SRC_LO), PCIE_BASE[31:0]},
      '{AXB_IW_BASE + 12'(WIN_SRC_HI), PCIE_BASE[63:32]},
      '{AXB_IW_BASE + 12'(WIN_DST_LO), IB_AXI_BASE[31:0]},
      '{AXB_IW_BASE + 12'(WIN_DST_HI), 32'(IB_AXI_BASE[47:32])},
      '{AXB_IW_BASE + 12'(WIN_CTRL), WINDOW_CTRL},
      '{AXB_CTRL, 32'h1}
  };

  // bench state, updated at the negative edge for the transfers of the next rising edge
  int cycle = 0;
  int errors = 0;
  int reg_index = 0;
  logic [DATA_W-1:0] write_data[BURST_LEN+1];
  bit aw_done, ar_done, b_done;
  int w_beat = 0, r_beat = 0;
  int s_r_beats = 0, m_w_beats = 0, m_r_beats = 0, bytes_matched = 0;
  int tx_tlps = 0, tx_beats = 0;
  int returned[FC_NUM] = '{default: 0};

  // far-end memory on the master port
  logic [DATA_W-1:0] memory[logic [AXI_ADDR_W-1:0]];
  logic [AXI_ADDR_W-1:0] m_write_addr[$], m_read_addr[$];
  int m_read_len[$];
  int m_w_beat = 0, m_r_beat = 0, b_owed = 0;

  // transaction layer loop
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] data;
  } tl_beat_t;

  tl_beat_t sent;
  tl_beat_t loop [LOOP_DELAY];

  function automatic logic [AXI_ADDR_W-1:0] line_of(logic [AXI_ADDR_W-1:0] addr);
    return addr & ~AXI_ADDR_W'(LINE_BYTES - 1);
  endfunction

  function automatic logic [DATA_W-1:0] memory_line(logic [AXI_ADDR_W-1:0] addr);
    return memory.exists(addr) ? memory[addr] : {DW_PER_BEAT{addr[31:0]}};
  endfunction

  task automatic fail(string message);
    errors++;
    $error("cycle %0d after reset: %s", cycle, message);
  endtask

  // every control output, then the framing that goes with a valid
  task automatic check_outputs();
    if ($isunknown(
            {
              s_axi_awready,
              s_axi_wready,
              s_axi_bvalid,
              s_axi_arready,
              s_axi_rvalid,
              m_axi_awvalid,
              m_axi_wvalid,
              m_axi_bready,
              m_axi_arvalid,
              m_axi_rready,
              tl_tx_valid,
              tl_rx_ret_ph,
              tl_rx_ret_pd,
              tl_rx_ret_nph,
              tl_rx_ret_npd,
              tl_rx_buffers_empty,
              pready,
              pslverr,
              irq
            }
        ))
      fail($sformatf(
           "s_axi awready %b wready %b bvalid %b arready %b rvalid %b; m_axi awvalid %b wvalid %b bready %b arvalid %b rready %b; tl_tx_valid %b tl_rx_ret %b/%b/%b/%b tl_rx_buffers_empty %b; pready %b pslverr %b irq %b",
           s_axi_awready,
           s_axi_wready,
           s_axi_bvalid,
           s_axi_arready,
           s_axi_rvalid,
           m_axi_awvalid,
           m_axi_wvalid,
           m_axi_bready,
           m_axi_arvalid,
           m_axi_rready,
           tl_tx_valid,
           tl_rx_ret_ph,
           tl_rx_ret_pd,
           tl_rx_ret_nph,
           tl_rx_ret_npd,
           tl_rx_buffers_empty,
           pready,
           pslverr,
           irq
           ));
    if (tl_tx_valid === 1'b1 && $isunknown({tl_tx_sop, tl_tx_eop}))
      fail($sformatf("tl_tx_sop %b tl_tx_eop %b with tl_tx_valid", tl_tx_sop, tl_tx_eop));
    if (s_axi_bvalid === 1'b1 && $isunknown({s_axi_bid, s_axi_bresp}))
      fail($sformatf("s_axi_bid %b s_axi_bresp %b with bvalid", s_axi_bid, s_axi_bresp));
    if (s_axi_rvalid === 1'b1 && $isunknown({s_axi_rid, s_axi_rresp, s_axi_rlast}))
      fail($sformatf(
           "s_axi_rid %b s_axi_rresp %b s_axi_rlast %b with rvalid",
           s_axi_rid,
           s_axi_rresp,
           s_axi_rlast
           ));
    if (m_axi_awvalid === 1'b1 && $isunknown({m_axi_awaddr, m_axi_awlen}))
      fail($sformatf("m_axi_awaddr %h m_axi_awlen %h with awvalid", m_axi_awaddr, m_axi_awlen));
    if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wstrb, m_axi_wlast}))
      fail($sformatf("m_axi_wstrb %h m_axi_wlast %b with wvalid", m_axi_wstrb, m_axi_wlast));
    if (m_axi_arvalid === 1'b1 && $isunknown({m_axi_araddr, m_axi_arlen}))
      fail($sformatf("m_axi_araddr %h m_axi_arlen %h with arvalid", m_axi_araddr, m_axi_arlen));
  endtask

  // Outputs and inputs are settled here, half a cycle before the edge that samples them, so
  // the transfers of that edge are known now.
  task automatic observe();
    if (psel && penable && pready === 1'b1) begin
      if (pslverr !== 1'b0) fail($sformatf("pslverr %b on the write to %03x", pslverr, paddr));
      reg_index++;
    end

    // slave port
    if (s_axi_awvalid && s_axi_awready === 1'b1) aw_done = 1'b1;
    if (s_axi_wvalid && s_axi_wready === 1'b1) w_beat++;
    if (s_axi_bvalid === 1'b1 && s_axi_bready) begin
      if (b_done || s_axi_bid !== WRITE_ID || s_axi_bresp !== AXI_OKAY)
        fail($sformatf("B id %0d resp %b", s_axi_bid, s_axi_bresp));
      b_done = 1'b1;
    end
    if (s_axi_arvalid && s_axi_arready === 1'b1) ar_done = 1'b1;
    if (s_axi_rvalid === 1'b1 && s_axi_rready) begin
      if (r_beat > BURST_LEN || s_axi_rid !== READ_ID || s_axi_rresp !== AXI_OKAY ||
          s_axi_rlast !== (r_beat == BURST_LEN))
        fail($sformatf(
             "R beat %0d id %0d resp %b last %b", r_beat, s_axi_rid, s_axi_rresp, s_axi_rlast));
      else if (s_axi_rdata !== write_data[r_beat])
        fail($sformatf("R beat %0d reads %h, written %h", r_beat, s_axi_rdata, write_data[r_beat]));
      else bytes_matched += LINE_BYTES;
      r_beat++;
      s_r_beats++;
    end

    // master port
    if (m_axi_awvalid === 1'b1 && m_axi_awready) m_write_addr.push_back(line_of(m_axi_awaddr));
    if (m_axi_wvalid === 1'b1 && m_axi_wready) begin
      logic [AXI_ADDR_W-1:0] line;
      logic [DATA_W-1:0] merged;
      if (m_write_addr.size() == 0) begin
        fail("W beat before its AW");
      end else begin
        line   = m_write_addr[0] + AXI_ADDR_W'(m_w_beat * LINE_BYTES);
        merged = memory_line(line);
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (m_axi_wstrb[lane]) merged[8*lane+:8] = m_axi_wdata[8*lane+:8];
        end
        memory[line] = merged;
        m_w_beat++;
        if (m_axi_wlast === 1'b1) begin
          void'(m_write_addr.pop_front());
          m_w_beat = 0;
          b_owed++;
        end
      end
      m_w_beats++;
    end
    if (m_axi_bvalid && m_axi_bready === 1'b1) b_owed--;
    if (m_axi_arvalid === 1'b1 && m_axi_arready) begin
      m_read_addr.push_back(line_of(m_axi_araddr));
      m_read_len.push_back(int'(m_axi_arlen));
    end
    if (m_axi_rvalid && m_axi_rready === 1'b1) begin
      m_r_beats++;
      m_r_beat++;
      if (m_r_beat > m_read_len[0]) begin
        void'(m_read_addr.pop_front());
        void'(m_read_len.pop_front());
        m_r_beat = 0;
      end
    end

    // transaction layer: credits come back as the bridge returns them to its own far end
    sent = '{tl_tx_valid === 1'b1 && tl_tx_ready, tl_tx_sop, tl_tx_eop, tl_tx_hdr, tl_tx_data};
    if (sent.valid) begin
      tx_beats++;
      tx_tlps += int'(tl_tx_sop === 1'b1);
    end
    if (!$isunknown({tl_rx_ret_ph, tl_rx_ret_pd, tl_rx_ret_nph, tl_rx_ret_npd})) begin
      returned[FC_PH] += int'(tl_rx_ret_ph);
      returned[FC_PD] += int'(tl_rx_ret_pd);
      returned[FC_NPH] += int'(tl_rx_ret_nph);
      returned[FC_NPD] += int'(tl_rx_ret_npd);
    end
  endtask

  // inputs for the next cycle, applied at the edge so that the netlist samples the old ones
  task automatic drive();
    bit apb_busy = psel && !penable;
    bit reading = m_read_addr.size() > 0;
    int next_beat = w_beat > BURST_LEN ? BURST_LEN : w_beat;

    tl_link_up <= cycle >= LINK_UP_AT;
    tl_tx_fc_ph <= FC_HDR_W'(RX_PH_CREDITS + returned[FC_PH]);
    tl_tx_fc_pd <= FC_DATA_W'(RX_PD_CREDITS + returned[FC_PD]);
    tl_tx_fc_nph <= FC_HDR_W'(RX_NPH_CREDITS + returned[FC_NPH]);
    tl_tx_fc_npd <= FC_DATA_W'(RX_NPD_CREDITS + returned[FC_NPD]);
    tl_tx_fc_inf <= FC_NUM'((1 << FC_CPLH) | (1 << FC_CPLD));

    psel <= apb_busy || (cycle >= APB_AT && reg_index < REG_WRITES);
    penable <= apb_busy;
    pwrite <= 1'b1;
    if (!apb_busy && reg_index < REG_WRITES) begin
      paddr  <= PROGRAM[reg_index].addr;
      pwdata <= PROGRAM[reg_index].data;
    end

    // one write, then a read of the same lines once its B is back
    s_axi_awvalid <= cycle >= WRITE_AT && !aw_done;
    s_axi_awid <= AXI_ID_W'(WRITE_ID);
    s_axi_awaddr <= OB_AXI_BASE + OFFSET;
    s_axi_awlen <= 8'(BURST_LEN);
    s_axi_wvalid <= cycle >= WRITE_AT && w_beat <= BURST_LEN;
    s_axi_wdata <= write_data[next_beat];
    s_axi_wlast <= w_beat == BURST_LEN;
    s_axi_arvalid <= b_done && !ar_done;
    s_axi_arid <= AXI_ID_W'(READ_ID);
    s_axi_araddr <= OB_AXI_BASE + OFFSET;
    s_axi_arlen <= 8'(BURST_LEN);

    m_axi_bvalid <= b_owed > 0;
    m_axi_rvalid <= reading;
    if (reading) begin
      m_axi_rdata <= memory_line(m_read_addr[0] + AXI_ADDR_W'(m_r_beat * LINE_BYTES));
      m_axi_rlast <= m_r_beat == m_read_len[0];
    end

    for (int stage = LOOP_DELAY - 1; stage > 0; stage--) loop[stage] <= loop[stage-1];
    loop[0] <= sent;
  endtask

  assign {tl_rx_valid, tl_rx_sop, tl_rx_eop, tl_rx_hdr, tl_rx_data} = loop[LOOP_DELAY-1];

  initial begin
    sent = '0;
    foreach (loop[stage]) loop[stage] = '0;
    foreach (write_data[beat]) begin
      for (int word = 0; word < DW_PER_BEAT; word++) write_data[beat][32*word+:32] = $urandom;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);  // the first edge that samples rst_n high
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
      observe();
      @(posedge clk);
      drive();
    end

    if (!b_done || s_r_beats != BURST_LEN + 1 || m_w_beats != BURST_LEN + 1 ||
        m_r_beats != BURST_LEN + 1 || bytes_matched != (BURST_LEN + 1) * LINE_BYTES) begin
      errors++;
      $error(
          "the traffic did not finish: B %0d, %0d R beats, %0d and %0d W and R beats on the master port, %0d bytes matched",
          b_done, s_r_beats, m_w_beats, m_r_beats, bytes_matched);
    end
    $display(
        "%0d cycles checked, %0d TLPs (%0d beats) looped, %0d W and %0d R beats on the master port, %0d R beats and %0d bytes read back on the slave port",
        CHECK_CYCLES, tx_tlps, tx_beats, m_w_beats, m_r_beats, s_r_beats, bytes_matched);
    if (errors == 0) $display("TEST gls_axb_reset PASSED");
    $finish;
  end

endmodule
