// PCIe-to-AXI bridge: TLP header fields, buffer sizes, windows, registers, counters and errors
package ptm_axb_pkg;

  // datapath
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int DW_PER_BEAT = DATA_W / 32;
  localparam int HDR_W = 128;
  localparam int AXI_ADDR_W = 48;
  localparam int PCIE_ADDR_W = 64;
  localparam int LINE_BYTES = DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int LEN_W = 10;
  localparam int BYTE_COUNT_W = 13;

  // buffers, in lines of 256 bits
  localparam int OB_POSTED_LINES = 128;
  localparam int OB_POSTED_ENTRIES = 32;
  localparam int CPL_LINES = 256;
  localparam int IB_POSTED_LINES = 128;
  localparam int IB_POSTED_ENTRIES = 32;
  localparam int IB_CPL_LINES = 128;
  localparam int NP_QUEUE_DEPTH = 16;
  localparam int OB_NP_DEPTH = 8;
  localparam int CPL_QUEUE_DEPTH = 16;
  localparam int AR_QUEUE_DEPTH = 16;
  localparam int B_QUEUE_DEPTH = 16;

  localparam int TAGS = 32;
  localparam int TAG_W = $clog2(TAGS);
  localparam int CPL_LINE_W = $clog2(CPL_LINES);
  localparam int IB_CPL_LINE_W = $clog2(IB_CPL_LINES);
  localparam int SEQ_W = 8;
  localparam int DCREDIT_W = 9;

  // receive credits advertised by the bridge
  localparam int RX_PH_CREDITS = 32;
  localparam int RX_PD_CREDITS = 256;
  localparam int RX_NPH_CREDITS = 16;
  localparam int RX_NPD_CREDITS = 2;

  // transmit credit classes, the order of the tl_tx_fc_inf bits
  typedef enum logic [2:0] {
    FC_PH,
    FC_PD,
    FC_NPH,
    FC_NPD,
    FC_CPLH,
    FC_CPLD
  } ptm_fc_e;
  localparam int FC_NUM = 6;
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;

  // ------------------------------------------------------------------------------------------
  // TLP header: DW n in bits 32n+31:32n, fields as PCIe draws them (bit 31 is byte 0 bit 7)

  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [2:0] FMT_PREFIX = 3'b100;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCK = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCK = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;

  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // DW0
  localparam int H_FMT_LSB = 29;
  localparam int H_TYPE_LSB = 24;
  localparam int H_TC_LSB = 20;
  localparam int H_TD_BIT = 15;
  localparam int H_EP_BIT = 14;
  localparam int H_RO_BIT = 13;
  localparam int H_NS_BIT = 12;
  localparam int H_LEN_LSB = 0;
  // DW1 of a request
  localparam int H_REQ_ID_LSB = 32 + 16;
  localparam int H_TAG_LSB = 32 + 8;
  localparam int H_LBE_LSB = 32 + 4;
  localparam int H_FBE_LSB = 32 + 0;
  // DW1 and DW2 of a completion
  localparam int H_CPL_ID_LSB = 32 + 16;
  localparam int H_STATUS_LSB = 32 + 13;
  localparam int H_BCM_BIT = 32 + 12;
  localparam int H_BYTE_COUNT_LSB = 32 + 0;
  localparam int H_CPL_REQ_ID_LSB = 64 + 16;
  localparam int H_CPL_TAG_LSB = 64 + 8;
  localparam int H_LOWER_ADDR_LSB = 64 + 0;
  // address: 3 DW header DW2, 4 DW header DW2 (upper) and DW3 (lower)
  localparam int H_ADDR3_LSB = 64;
  localparam int H_ADDR4_HI_LSB = 64;
  localparam int H_ADDR4_LO_LSB = 96;

  typedef struct packed {
    logic [2:0]  fmt;
    logic [4:0]  tlp_type;
    logic [2:0]  tc;
    logic        ep;
    logic        ro;
    logic        ns;
    logic [9:0]  length;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
    logic [63:0] address;
  } ptm_req_hdr_t;

  typedef struct packed {
    logic [2:0]  fmt;
    logic [2:0]  tc;
    logic        ep;
    logic        ro;
    logic        ns;
    logic [9:0]  length;
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic [11:0] byte_count;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [6:0]  lower_address;
  } ptm_cpl_hdr_t;

  function automatic logic [2:0] hdr_fmt(input logic [HDR_W-1:0] hdr);
    return hdr[H_FMT_LSB+:3];
  endfunction

  function automatic logic [4:0] hdr_type(input logic [HDR_W-1:0] hdr);
    return hdr[H_TYPE_LSB+:5];
  endfunction

  function automatic logic [9:0] hdr_length(input logic [HDR_W-1:0] hdr);
    return hdr[H_LEN_LSB+:10];
  endfunction

  function automatic logic hdr_has_data(input logic [HDR_W-1:0] hdr);
    return hdr[H_FMT_LSB+1];
  endfunction

  function automatic logic hdr_is_4dw(input logic [HDR_W-1:0] hdr);
    return hdr[H_FMT_LSB];
  endfunction

  // request header from fields; a 3 DW header whenever the address is below 4 GB
  function automatic logic [HDR_W-1:0] pack_req_hdr(input ptm_req_hdr_t r);
    logic [HDR_W-1:0] hdr;
    logic             wide;
    hdr = '0;
    wide = (r.address[63:32] != '0);
    hdr[H_FMT_LSB+:3] = {1'b0, r.fmt[1], wide};
    hdr[H_TYPE_LSB+:5] = r.tlp_type;
    hdr[H_TC_LSB+:3] = r.tc;
    hdr[H_EP_BIT] = r.ep;
    hdr[H_RO_BIT] = r.ro;
    hdr[H_NS_BIT] = r.ns;
    hdr[H_LEN_LSB+:10] = r.length;
    hdr[H_REQ_ID_LSB+:16] = r.requester_id;
    hdr[H_TAG_LSB+:8] = r.tag;
    hdr[H_LBE_LSB+:4] = r.last_be;
    hdr[H_FBE_LSB+:4] = r.first_be;
    if (wide) begin
      hdr[H_ADDR4_HI_LSB+:32] = r.address[63:32];
      hdr[H_ADDR4_LO_LSB+:32] = {r.address[31:2], 2'b00};
    end else begin
      hdr[H_ADDR3_LSB+:32] = {r.address[31:2], 2'b00};
    end
    return hdr;
  endfunction

  function automatic ptm_req_hdr_t unpack_req_hdr(input logic [HDR_W-1:0] hdr);
    ptm_req_hdr_t r;
    r.fmt = hdr[H_FMT_LSB+:3];
    r.tlp_type = hdr[H_TYPE_LSB+:5];
    r.tc = hdr[H_TC_LSB+:3];
    r.ep = hdr[H_EP_BIT];
    r.ro = hdr[H_RO_BIT];
    r.ns = hdr[H_NS_BIT];
    r.length = hdr[H_LEN_LSB+:10];
    r.requester_id = hdr[H_REQ_ID_LSB+:16];
    r.tag = hdr[H_TAG_LSB+:8];
    r.last_be = hdr[H_LBE_LSB+:4];
    r.first_be = hdr[H_FBE_LSB+:4];
    if (hdr[H_FMT_LSB]) begin
      r.address = {hdr[H_ADDR4_HI_LSB+:32], hdr[H_ADDR4_LO_LSB+2+:30], 2'b00};
    end else begin
      r.address = {32'h0, hdr[H_ADDR3_LSB+2+:30], 2'b00};
    end
    return r;
  endfunction

  function automatic logic [HDR_W-1:0] pack_cpl_hdr(input ptm_cpl_hdr_t c);
    logic [HDR_W-1:0] hdr;
    hdr = '0;
    hdr[H_FMT_LSB+:3] = c.fmt;
    hdr[H_TYPE_LSB+:5] = TYPE_CPL;
    hdr[H_TC_LSB+:3] = c.tc;
    hdr[H_EP_BIT] = c.ep;
    hdr[H_RO_BIT] = c.ro;
    hdr[H_NS_BIT] = c.ns;
    hdr[H_LEN_LSB+:10] = c.length;
    hdr[H_CPL_ID_LSB+:16] = c.completer_id;
    hdr[H_STATUS_LSB+:3] = c.status;
    hdr[H_BYTE_COUNT_LSB+:12] = c.byte_count;
    hdr[H_CPL_REQ_ID_LSB+:16] = c.requester_id;
    hdr[H_CPL_TAG_LSB+:8] = c.tag;
    hdr[H_LOWER_ADDR_LSB+:7] = c.lower_address;
    return hdr;
  endfunction

  function automatic ptm_cpl_hdr_t unpack_cpl_hdr(input logic [HDR_W-1:0] hdr);
    ptm_cpl_hdr_t c;
    c.fmt = hdr[H_FMT_LSB+:3];
    c.tc = hdr[H_TC_LSB+:3];
    c.ep = hdr[H_EP_BIT];
    c.ro = hdr[H_RO_BIT];
    c.ns = hdr[H_NS_BIT];
    c.length = hdr[H_LEN_LSB+:10];
    c.completer_id = hdr[H_CPL_ID_LSB+:16];
    c.status = hdr[H_STATUS_LSB+:3];
    c.byte_count = hdr[H_BYTE_COUNT_LSB+:12];
    c.requester_id = hdr[H_CPL_REQ_ID_LSB+:16];
    c.tag = hdr[H_CPL_TAG_LSB+:8];
    c.lower_address = hdr[H_LOWER_ADDR_LSB+:7];
    return c;
  endfunction

  // data credits of a TLP with payload: one per 4 DW, Length 0 meaning 1024 DW
  function automatic logic [DCREDIT_W-1:0] data_credits(input logic [9:0] length);
    logic [10:0] dws;
    dws = (length == '0) ? 11'd1024 : {1'b0, length};
    return DCREDIT_W'((dws + 11'd3) >> 2);
  endfunction

  // An ordering count has reached seq when it is less than half the sequence space past it. This
  // holds only while the count is at most that far ahead, so an entry that can wait longer must
  // compare every cycle and keep the result.
  function automatic logic seq_reached(input logic [SEQ_W-1:0] count, input logic [SEQ_W-1:0] seq);
    logic [SEQ_W-1:0] ahead;
    ahead = count - seq;
    return !ahead[SEQ_W-1];
  endfunction

  // ------------------------------------------------------------------------------------------
  // AXI

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  localparam logic [2:0] AXI_SIZE_LINE = 3'd5;
  localparam logic [3:0] M_AXI_CACHE = 4'b0000;
  localparam logic [2:0] M_AXI_PROT = 3'b010;

  // ------------------------------------------------------------------------------------------
  // configuration

  localparam int WINDOWS = 4;
  localparam int WIN_W = $clog2(WINDOWS);
  localparam int PAGE_LSB = 12;
  localparam int WIN_SIZE_MIN = 12;
  localparam int WIN_SIZE_MAX = 47;

  // Masks are ones over the bits that translation keeps from the incoming address. The control
  // unit derives them from the size field, so that the units compare and merge without a shifter.
  typedef struct packed {
    logic                              enable;
    logic                              ro;
    logic                              ns;
    logic [AXI_ADDR_W-1:PAGE_LSB]      axi_base;
    logic [AXI_ADDR_W-1:PAGE_LSB]      offset_mask;
    logic [PCIE_ADDR_W-1:PAGE_LSB]     pcie_base;
  } ptm_ob_window_t;

  typedef struct packed {
    logic                              enable;
    logic [PCIE_ADDR_W-1:PAGE_LSB]     pcie_base;
    logic [PCIE_ADDR_W-1:PAGE_LSB]     offset_mask;
    logic [AXI_ADDR_W-1:PAGE_LSB]      axi_base;
  } ptm_ib_window_t;

  // MPS and MRRS codes as PCIe encodes them, RCB 0 for 64 and 1 for 128 bytes
  localparam logic [1:0] SIZE_128 = 2'd0;
  localparam logic [1:0] SIZE_256 = 2'd1;
  localparam logic [1:0] SIZE_512 = 2'd2;

  function automatic logic [9:0] size_bytes(input logic [1:0] code);
    return 10'd128 << code;
  endfunction

  // ------------------------------------------------------------------------------------------
  // registers

  localparam logic [31:0] AXB_ID_VALUE = 32'h5054_4D42;
  localparam logic [11:0] AXB_ID = 12'h000;
  localparam logic [11:0] AXB_CTRL = 12'h004;
  localparam logic [11:0] AXB_STATUS = 12'h008;
  localparam logic [11:0] AXB_IRQ_EN = 12'h00C;
  localparam logic [11:0] AXB_ERR_STATUS = 12'h010;
  localparam logic [11:0] AXB_ERR_LOG = 12'h014;
  localparam logic [11:0] AXB_ERR_LOG_HDR = 12'h018;
  localparam logic [11:0] AXB_LEVELS0 = 12'h028;
  localparam logic [11:0] AXB_LEVELS1 = 12'h02C;
  localparam logic [11:0] AXB_REQ_ID = 12'h030;
  localparam logic [11:0] AXB_MPS = 12'h034;
  localparam logic [11:0] AXB_MRRS = 12'h038;
  localparam logic [11:0] AXB_RCB = 12'h03C;
  localparam logic [11:0] AXB_CPL_TIMEOUT = 12'h040;
  localparam logic [11:0] AXB_OW_BASE = 12'h100;
  localparam logic [11:0] AXB_IW_BASE = 12'h180;
  localparam logic [11:0] AXB_WIN_STRIDE = 12'h020;
  localparam logic [11:0] AXB_CNT_BASE = 12'h200;

  // offsets inside a window's block
  localparam logic [4:0] WIN_CTRL = 5'h00;
  localparam logic [4:0] WIN_SRC_LO = 5'h04;
  localparam logic [4:0] WIN_SRC_HI = 5'h08;
  localparam logic [4:0] WIN_DST_LO = 5'h0C;
  localparam logic [4:0] WIN_DST_HI = 5'h10;

  // window CTRL fields
  localparam int WIN_ENABLE_BIT = 0;
  localparam int WIN_RO_BIT = 1;
  localparam int WIN_NS_BIT = 2;
  localparam int WIN_SIZE_LSB = 8;
  localparam int WIN_SIZE_W = 6;

  localparam int CPL_TIMEOUT_W = 24;
  localparam logic [CPL_TIMEOUT_W-1:0] CPL_TIMEOUT_RESET = 24'd16384;

  // ------------------------------------------------------------------------------------------
  // error classes (ERR_STATUS bits) and counters

  typedef enum int {
    ERR_MALFORMED,
    ERR_UNSUPPORTED,
    ERR_POISONED,
    ERR_UNEXPECTED_CPL,
    ERR_CPL_TIMEOUT,
    ERR_CPL_STATUS,
    ERR_RX_OVERFLOW,
    ERR_M_AXI,
    ERR_S_DECODE,
    ERR_S_BURST,
    ERR_REFUSED,
    ERR_LINK_DOWN,
    ERR_NUM
  } ptm_axb_err_e;
  localparam int ERR_W = 4;

  typedef enum int {
    CNT_TX_MWR,
    CNT_TX_MRD,
    CNT_TX_CPL,
    CNT_RX_P,
    CNT_RX_NP,
    CNT_RX_CPL,
    CNT_TX_UR,
    CNT_TX_CA,
    CNT_RX_UR,
    CNT_RX_CA,
    CNT_MALFORMED,
    CNT_UNEXPECTED_CPL,
    CNT_CPL_TIMEOUT,
    CNT_POISONED,
    CNT_DROPPED_WR,
    CNT_RX_OVERFLOW,
    CNT_M_AXI_ERR,
    CNT_S_AXI_ERR,
    CNT_REFUSED,
    CNT_TX_DISCARD,
    CNT_RX_DISCARD,
    CNT_CPL_DISCARD,
    CNT_NUM
  } ptm_axb_cnt_e;
  localparam int CNT_W = 32;

  // ------------------------------------------------------------------------------------------
  // records passed between units

  // one AXI read burst, queued for R in AR order
  typedef struct packed {
    logic [7:0]            id_low;
    logic [11:0]           addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            resp;
    logic [CPL_LINE_W-1:0] base_line;
    logic [7:0]            lines;
  } ptm_ar_desc_t;

  // one MRd registered in the tag table
  typedef struct packed {
    logic [CPL_LINE_W-1:0]   line;
    logic [11:0]             addr;
    logic [BYTE_COUNT_W-1:0] bytes;
  } ptm_mrd_desc_t;

  // one inbound posted write, committed to the posted buffer
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] axi_addr;
    logic [LEN_W-1:0]      length;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic [WIN_W-1:0]      window;
  } ptm_ib_write_t;

  typedef enum logic [1:0] {
    NP_READ,
    NP_FLUSH,
    NP_UR_MEM,
    NP_UR_OTHER
  } ptm_np_kind_e;

  // one inbound non-posted request
  typedef struct packed {
    ptm_np_kind_e          kind;
    logic [AXI_ADDR_W-1:0] axi_addr;
    logic [LEN_W-1:0]      length;
    logic [3:0]            first_be;
    logic [3:0]            last_be;
    logic [15:0]           requester_id;
    logic [7:0]            tag;
    logic [2:0]            tc;
    logic                  ro;
    logic                  ns;
    logic [SEQ_W-1:0]      posted_seq;
  } ptm_np_entry_t;

endpackage
