// Bridge bench: model calls and shared state
package ptm_axb_tb_pkg;
  import ptm_axb_pkg::*;

  typedef bit [DATA_W-1:0] line_t;
  typedef bit [STRB_W-1:0] strb_t;
  typedef bit [HDR_W-1:0] hdr_t;

  // reference model
  import "DPI-C" function chandle ptm_axb_ref_new(input int axi_id_w);
  import "DPI-C" function void ptm_axb_ref_free(input chandle handle);
  import "DPI-C" function string ptm_axb_ref_last_error(input chandle handle);
  import "DPI-C" function void ptm_axb_ref_trace(input chandle handle, input int on);
  import "DPI-C" function void ptm_axb_ref_reset(input chandle handle, input longint t);
  import "DPI-C" function int ptm_axb_ref_apb_write(input chandle handle, input longint t,
                                                    input int addr, input int unsigned data,
                                                    input int strb, input int pslverr);
  import "DPI-C" function int ptm_axb_ref_apb_read(input chandle handle, input longint t,
                                                   input int addr, input int unsigned prdata,
                                                   input int pslverr);
  import "DPI-C" function void ptm_axb_ref_link(input chandle handle, input longint t,
                                                input int up);
  import "DPI-C" function void ptm_axb_ref_s_aw(input chandle handle, input longint t,
                                                input int id, input longint unsigned addr,
                                                input int len, input int size, input int burst,
                                                input int lock);
  import "DPI-C" function void ptm_axb_ref_s_w(input chandle handle, input longint t,
                                               input line_t data, input int unsigned strb,
                                               input int last);
  import "DPI-C" function void ptm_axb_ref_s_ar(input chandle handle, input longint t,
                                                input int id, input longint unsigned addr,
                                                input int len, input int size, input int burst,
                                                input int lock);
  import "DPI-C" function int ptm_axb_ref_s_b(input chandle handle, input longint t,
                                              input int id, input int resp);
  import "DPI-C" function int ptm_axb_ref_s_r(input chandle handle, input longint t,
                                              input int id, input line_t data, input int resp,
                                              input int last);
  import "DPI-C" function int ptm_axb_ref_m_aw(input chandle handle, input longint t,
                                               input int id, input longint unsigned addr,
                                               input int len, input int size, input int burst,
                                               input int lock, input int cache, input int prot);
  import "DPI-C" function int ptm_axb_ref_m_w(input chandle handle, input longint t,
                                              input line_t data, input int unsigned strb,
                                              input int last);
  import "DPI-C" function int ptm_axb_ref_m_ar(input chandle handle, input longint t,
                                               input int id, input longint unsigned addr,
                                               input int len, input int size, input int burst,
                                               input int lock, input int cache, input int prot);
  import "DPI-C" function void ptm_axb_ref_m_b(input chandle handle, input longint t,
                                               input int resp);
  import "DPI-C" function void ptm_axb_ref_m_r(input chandle handle, input longint t,
                                               input line_t data, input int resp, input int last);
  import "DPI-C" function void ptm_axb_ref_rx_beat(input chandle handle, input longint t,
                                                   input int sop, input int eop, input hdr_t hdr,
                                                   input line_t data);
  import "DPI-C" function int ptm_axb_ref_tx_beat(
      input chandle handle, input longint t, input int sop, input int eop, input hdr_t hdr,
      input line_t data, input int fc_ph, input int fc_pd, input int fc_nph, input int fc_npd,
      input int fc_cplh, input int fc_cpld, input int fc_inf);
  import "DPI-C" function int ptm_axb_ref_rx_credits(input chandle handle, input longint t,
                                                     input int ph, input int pd, input int nph,
                                                     input int npd);
  import "DPI-C" function int ptm_axb_ref_rx_empty(input chandle handle, input longint t,
                                                   input int empty);
  import "DPI-C" function int ptm_axb_ref_irq(input chandle handle, input longint t,
                                              input int irq);
  import "DPI-C" function int ptm_axb_ref_pending(input chandle handle);
  import "DPI-C" function int ptm_axb_ref_finish(input chandle handle, input longint t);
  import "DPI-C" function int unsigned ptm_axb_ref_counter(input chandle handle, input int n);
  import "DPI-C" function int unsigned ptm_axb_ref_err_status(input chandle handle);
  import "DPI-C" function int unsigned ptm_axb_ref_err_log(input chandle handle, input int k);

  // run state shared by every component
  int errors;
  int error_limit = 20;
  longint edges;
  bit trace;
  chandle model;
  bit model_on = 1'b1;

  function automatic void tb_error(string message);
    errors++;
    $error("[%0d] %s", edges, message);
    if (errors >= error_limit) $fatal(1, "stopped after %0d errors", errors);
  endfunction

  function automatic void note(string message);
    if (trace) $display("[%0d] %s", edges, message);
  endfunction

  // xorshift generator, one per component so that a knob change in one leaves the others alone
  class axb_rng;
    bit [63:0] state;

    function new(longint seed);
      state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : int'(next() % 64'(n));
    endfunction

    function int range(int low, int high);
      return (high <= low) ? low : low + int'(below(high - low + 1));
    endfunction

    function bit percent(int p);
      return int'(below(100)) < p;
    endfunction

    function line_t line();
      line_t value;
      for (int k = 0; k < DATA_W / 64; k++) value[64*k+:64] = next();
      return value;
    endfunction
  endclass

  //----------------------------------------------------------------------------
  // configuration as the bench programmed it
  //----------------------------------------------------------------------------

  typedef struct {
    bit enable;
    bit ro;
    bit ns;
    int size;
    bit [AXI_ADDR_W-1:0] axi_base;
    bit [PCIE_ADDR_W-1:0] pcie_base;
  } window_t;

  window_t ob_win[WINDOWS];
  window_t ib_win[WINDOWS];
  bit cfg_enable;
  bit [15:0] cfg_req_id;
  int cfg_mps = 128;
  int cfg_mrrs = 512;
  int cfg_rcb = 64;
  int cfg_cpl_timeout = 16384;
  bit link_state;

  // edge of the last register write or link change, for the outcomes the spec leaves free
  longint last_change = -100;
  localparam int CHANGE_SLACK = 4;

  function automatic bit settled(longint at);
    return at > last_change + CHANGE_SLACK;
  endfunction

  function automatic bit window_valid(window_t w);
    return w.enable && w.size >= WIN_SIZE_MIN && w.size <= WIN_SIZE_MAX;
  endfunction

  function automatic bit [63:0] size_mask(int size);
    return (64'd1 << size) - 1;
  endfunction

  // lowest enabled window holding the first byte, -1 when none, -2 when the rest lies outside
  function automatic int ob_window(bit [AXI_ADDR_W-1:0] first, bit [AXI_ADDR_W-1:0] last);
    for (int n = 0; n < WINDOWS; n++) begin
      bit [63:0] mask;
      if (!window_valid(ob_win[n])) continue;
      mask = size_mask(ob_win[n].size);
      if ((64'(first) & ~mask) != (64'(ob_win[n].axi_base) & ~mask)) continue;
      return ((64'(last) & ~mask) == (64'(first) & ~mask)) ? n : -2;
    end
    return -1;
  endfunction

  function automatic int ib_window(bit [63:0] first, bit [63:0] last);
    for (int n = 0; n < WINDOWS; n++) begin
      bit [63:0] mask;
      if (!window_valid(ib_win[n])) continue;
      mask = size_mask(ib_win[n].size);
      if ((first & ~mask) != (ib_win[n].pcie_base & ~mask)) continue;
      return ((last & ~mask) == (first & ~mask)) ? n : -2;
    end
    return -1;
  endfunction

  function automatic bit [63:0] ob_translate(int n, bit [AXI_ADDR_W-1:0] addr);
    bit [63:0] mask = size_mask(ob_win[n].size);
    return (ob_win[n].pcie_base & ~mask) | (64'(addr) & mask);
  endfunction

  function automatic bit [AXI_ADDR_W-1:0] ib_translate(int n, bit [63:0] addr);
    bit [63:0] mask = size_mask(ib_win[n].size);
    return AXI_ADDR_W'((64'(ib_win[n].axi_base) & ~mask) | (addr & mask));
  endfunction

  // window of an AXI address on the master port, as the memory model sees peripherals
  function automatic int axi_peripheral(bit [AXI_ADDR_W-1:0] addr);
    for (int n = 0; n < WINDOWS; n++) begin
      bit [63:0] mask = size_mask(ib_win[n].size);
      if (ib_win[n].size == 0) continue;
      if ((64'(addr) & ~mask) == (64'(ib_win[n].axi_base) & ~mask)) return n;
    end
    return -1;
  endfunction

  //----------------------------------------------------------------------------
  // memories: the link partner's (PCIe addresses) and the AXI fabric's
  //----------------------------------------------------------------------------

  bit [7:0] pcie_mem[bit [63:0]];
  bit [7:0] axi_mem[bit [63:0]];

  function automatic bit [7:0] fill_byte(bit [63:0] addr, bit [7:0] salt);
    bit [63:0] x = addr * 64'hD6E8_FEB8_6659_FD93 + 64'(salt);
    x ^= x >> 29;
    return x[7:0] ^ x[39:32];
  endfunction

  function automatic bit [7:0] pcie_peek(bit [63:0] addr);
    return pcie_mem.exists(addr) ? pcie_mem[addr] : fill_byte(addr, 8'h5A);
  endfunction

  function automatic bit [7:0] axi_peek(bit [63:0] addr);
    return axi_mem.exists(addr) ? axi_mem[addr] : fill_byte(addr, 8'hA5);
  endfunction

  //----------------------------------------------------------------------------
  // TLPs
  //----------------------------------------------------------------------------

  class tlp_c;
    hdr_t hdr;
    bit [31:0] dw[$];
    int serial;
    longint sop_edge;
    longint eop_edge;
    // what the sender expects of it, for the scoreboards
    string kind;
    bit ignore_credits;
    int extra_beats;

    function int length();
      return (hdr[H_LEN_LSB+:10] == 0) ? 1024 : int'(hdr[H_LEN_LSB+:10]);
    endfunction

    function bit has_data();
      return hdr[H_FMT_LSB+1];
    endfunction

    function int beats();
      return has_data() ? (length() + 7) / 8 + extra_beats : 1 + extra_beats;
    endfunction

    function bit [4:0] tlp_type();
      return hdr[H_TYPE_LSB+:5];
    endfunction

    function bit [2:0] fmt();
      return hdr[H_FMT_LSB+:3];
    endfunction

    function bit is_mem_req();
      return fmt() != FMT_PREFIX && tlp_type() == TYPE_MEM;
    endfunction

    function bit is_cpl();
      return fmt() != FMT_PREFIX && !fmt()[0] && (tlp_type() == TYPE_CPL ||
                                                   tlp_type() == TYPE_CPL_LOCK);
    endfunction

    function bit [63:0] address();
      ptm_req_hdr_t r = unpack_req_hdr(hdr);
      return r.address;
    endfunction

    function line_t beat(int k);
      line_t value = '0;
      for (int d = 0; d < DW_PER_BEAT; d++)
        if (8 * k + d < dw.size()) value[32*d+:32] = dw[8*k+d];
      return value;
    endfunction

    function string show();
      return $sformatf("%08x %08x %08x %08x len %0d", hdr[31:0], hdr[63:32], hdr[95:64],
                       hdr[127:96], dw.size());
    endfunction
  endclass

  // bytes of a request, from its address and byte enables
  function automatic int req_bytes(int length, bit [3:0] first_be, bit [3:0] last_be);
    int low = 0;
    int high = 0;
    if (length == 1) begin
      if (first_be == 0) return 1;
      for (int b = 3; b >= 0; b--) if (first_be[b]) begin
        high = b;
        break;
      end
      for (int b = 0; b < 4; b++) if (first_be[b]) begin
        low = b;
        break;
      end
      return high - low + 1;
    end
    for (int b = 0; b < 4; b++) if (first_be[b]) begin
      low = b;
      break;
    end
    for (int b = 3; b >= 0; b--) if (last_be[b]) begin
      high = 3 - b;
      break;
    end
    return length * 4 - low - high;
  endfunction

  function automatic int first_enabled(bit [3:0] be);
    for (int b = 0; b < 4; b++) if (be[b]) return b;
    return 0;
  endfunction

  // PCIe's byte-enable rules for a request of this length
  function automatic bit be_legal(int length, bit [3:0] first_be, bit [3:0] last_be,
                                  bit [63:0] addr);
    if (length == 1) return last_be == 0;
    if (first_be == 0 || last_be == 0) return 1'b0;
    if (length == 2 && !addr[2]) return 1'b1;
    if (!(first_be inside {4'b1111, 4'b1110, 4'b1100, 4'b1000})) return 1'b0;
    return last_be inside {4'b0001, 4'b0011, 4'b0111, 4'b1111};
  endfunction

  //----------------------------------------------------------------------------
  // queues between the components
  //----------------------------------------------------------------------------

  // one inbound write or read the link partner expects the bridge to issue on m_axi
  class ib_exp_c;
    bit write;
    int serial;
    int session;
    bit [AXI_ADDR_W-1:0] addr;
    int len;
    int window;
    line_t data[$];
    strb_t strb[$];
    // reads: inbound writes that must have their B first (index into ib_writes)
    int writes_before;
    // the bridge may issue it or drop it (configuration changed as it arrived)
    bit optional;
    bit issued;
    bit done;
    bit discarded;
    longint issue_edge;
    longint done_edge;
    line_t rdata[$];
    bit [1:0] rresp[$];
  endclass

  ib_exp_c ib_writes[$];
  ib_exp_c ib_reads[$];
  int session;

  // one outbound byte the AXI master wrote, waiting for its MWr
  typedef struct {
    bit [7:0] value;
    int burst;
    bit optional;
  } ob_byte_t;

  ob_byte_t ob_expect[bit [63:0]][$];
  int ob_bursts_bytes[int];

  // completions and raw TLPs waiting for tl_rx, and requests of the link partner
  tlp_c rx_cpl_queue[$];
  tlp_c rx_req_queue[$];
  tlp_c rx_raw_queue[$];
  // completions the bridge sent, for the link partner's requester
  tlp_c tx_cpls[$];

  // one AXI burst of the master model
  typedef enum {
    STRB_FULL,
    STRB_SPARSE,
    STRB_RANDOM,
    STRB_NONE
  } strobe_e;

  class axi_burst_c;
    int serial;
    bit write;
    int id;
    bit [AXI_ADDR_W-1:0] addr;
    int len;
    int size;
    bit [1:0] burst = AXI_BURST_INCR;
    bit lock;
    line_t data[$];
    strb_t strb[$];
    bit [1:0] expect_resp;
    bit resp_free;
    // its bytes are expected at the far end
    bit tracked;
    int window;
    longint queue_edge;
    longint accept_edge;
    // reads: per beat, the version of each line at acceptance (-1 when a write was open)
    int line_version[bit [63:0]];

    // first byte of beat k and the bytes it carries
    function bit [AXI_ADDR_W-1:0] beat_addr(int k);
      bit [AXI_ADDR_W-1:0] aligned = addr & ~AXI_ADDR_W'((1 << size) - 1);
      return (k == 0) ? addr : aligned + AXI_ADDR_W'(k << size);
    endfunction

    function int beat_bytes(int k);
      bit [AXI_ADDR_W-1:0] a = beat_addr(k);
      return (1 << size) - int'(a & AXI_ADDR_W'((1 << size) - 1));
    endfunction

    function bit [AXI_ADDR_W-1:0] last_byte();
      bit [AXI_ADDR_W-1:0] aligned = addr & ~AXI_ADDR_W'((1 << size) - 1);
      return aligned + AXI_ADDR_W'((len + 1) << size) - 1;
    endfunction

    function string show();
      return $sformatf("%s #%0d id %0d addr %012x len %0d size %0d burst %0d", write ? "AW" : "AR",
                       serial, id, addr, len, size, burst);
    endfunction
  endclass

  // faults of the far end's completer
  typedef enum {
    FAULT_NONE,
    FAULT_WITHHOLD,
    FAULT_DELAY,
    FAULT_POISON,
    FAULT_CORRUPT,
    FAULT_UR,
    FAULT_CA,
    FAULT_UNEXPECTED,
    FAULT_OTHER_STATUS
  } fault_e;

  // a request the far end's completer answers
  class far_req_c;
    int tag;
    bit [15:0] requester_id;
    bit [2:0] tc;
    bit ro;
    bit ns;
    bit [63:0] addr;
    int bytes;
    bit [7:0] data[$];
    int sent;
    longint sop_edge;
    longint ready_edge;
    fault_e fault;
    int fault_at;
    int count;
    bit done;
  endclass

  //----------------------------------------------------------------------------
  // results that tests read
  //----------------------------------------------------------------------------

  typedef struct {
    int id;
    bit [1:0] resp;
    longint edge_seen;
  } b_result_t;

  class read_result_c;
    int serial;
    int id;
    bit [AXI_ADDR_W-1:0] addr;
    int len;
    int size;
    bit [1:0] resp[$];
    line_t data[$];
    longint first_edge;
    longint last_edge;
  endclass

  b_result_t b_results[$];
  read_result_c r_results[$];

  // transmitted TLPs in order, for directed tests
  tlp_c tx_log[$];
  bit tx_log_on;

endpackage
