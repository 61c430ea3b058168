// Posted buffer and P source of the outbound write unit. Lines are fetched from the buffer in
// the order they were written, whether or not their TLP has closed, so the sop line is usually
// waiting when the header arrives. A closing header goes straight to the output when nothing
// is queued, and a line written while the fetch has caught up goes straight to the output line.
// At link drop every TLP whose sop has not been taken is marked, and its beats are dropped here.
module ptm_axb_ob_write_src
  import ptm_axb_pkg::*;
#(
    parameter int DWS_W   = 8,
    parameter int LINES_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic link_drop,

    input logic              line_valid,
    input logic [DATA_W-1:0] line_data,

    input  logic                   close_valid,
    input  logic [PCIE_ADDR_W-1:2] close_addr,
    input  logic [      DWS_W-1:0] close_dws,
    input  logic [            3:0] close_first_be,
    input  logic [            3:0] close_last_be,
    input  logic [    LINES_W-1:0] close_lines,
    input  logic                   close_ro,
    input  logic                   close_ns,
    input  logic [           15:0] close_requester_id,
    input  logic                   close_doom,
    output logic                   header_full,

    output logic [$clog2(OB_POSTED_LINES):0] lines_used,
    output logic [              CNT_NUM-1:0] count,
    output logic [              ERR_NUM-1:0] error,
    output logic [                SEQ_W-1:0] p_queued,

    ptm_axb_tlp_if.src tlp
);

  localparam int LINE_W = $clog2(OB_POSTED_LINES);
  localparam int HQ_COUNT_W = $clog2(OB_POSTED_ENTRIES) + 1;
  localparam int LINE_QUEUE_DEPTH = 4;
  localparam int LINE_SLOTS = LINE_QUEUE_DEPTH + 1;
  localparam int SLOT_W = $clog2(LINE_SLOTS + 1);

  typedef struct packed {
    logic [PCIE_ADDR_W-1:2] addr;
    logic [DWS_W-1:0]       dws;
    logic [3:0]             first_be;
    logic [3:0]             last_be;
    logic                   ro;
    logic                   ns;
    logic [15:0]            requester_id;
  } fields_t;

  typedef struct packed {
    fields_t            fields;
    logic [LINES_W-1:0] lines;
    logic               doom;
  } header_t;

  header_t closing;

  assign closing.fields.addr = close_addr;
  assign closing.fields.dws = close_dws;
  assign closing.fields.first_be = close_first_be;
  assign closing.fields.last_be = close_last_be;
  assign closing.fields.ro = close_ro;
  assign closing.fields.ns = close_ns;
  assign closing.fields.requester_id = close_requester_id;
  assign closing.lines = close_lines;
  assign closing.doom = close_doom;

  // ------------------------------------------------------------------------------------------
  // header queue and output header

  header_t                  hq_head;
  logic                     hq_push;
  logic                     hq_pop;
  logic                     hq_empty;
  logic    [HQ_COUNT_W-1:0] hq_level;

  logic                     h_valid;
  logic                     h_sop;
  logic                     h_doom;
  logic    [   LINES_W-1:0] h_lines_left;
  logic    [     HDR_W-1:0] h_hdr;
  logic    [ DCREDIT_W-1:0] h_dcredits;
  logic                     h_ro;
  logic                     h_last;
  logic                     h_done;
  logic                     h_load;
  logic                     h_bypass;
  header_t                  h_next;
  logic    [HQ_COUNT_W-1:0] doom_left;
  logic                     doom_pop;

  logic                     o_valid;
  logic    [    DATA_W-1:0] o_data;
  logic                     o_pop;
  logic                     take;

  assign h_bypass = close_valid && hq_empty && !h_valid;
  assign hq_push  = close_valid && !h_bypass;
  assign h_last   = (h_lines_left == LINES_W'(1));
  assign h_done   = o_pop && h_last;
  assign hq_pop   = !hq_empty && (!h_valid || h_done);
  assign h_load   = hq_pop || h_bypass;
  assign h_next   = hq_pop ? hq_head : closing;
  assign doom_pop = hq_pop && (doom_left != '0);

  ptm_fifo #(
      .WIDTH($bits(header_t)),
      .DEPTH(OB_POSTED_ENTRIES)
  ) u_header_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (hq_push),
      .push_data(closing),
      .pop      (hq_pop),
      .pop_data (hq_head),
      .empty    (hq_empty),
      .full     (header_full),
      .level    (hq_level)
  );

  // Headers queued before a link drop are counted here and dropped as they reach the output.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doom_left <= '0;
    end else if (link_drop) begin
      doom_left <= hq_level - HQ_COUNT_W'(hq_pop);
    end else if (doom_pop) begin
      doom_left <= doom_left - 1'b1;
    end
  end

  function automatic logic [HDR_W-1:0] mwr_header(input fields_t h);
    ptm_req_hdr_t r;
    r.fmt = FMT_3DW_DATA;
    r.tlp_type = TYPE_MEM;
    r.tc = '0;
    r.ep = 1'b0;
    r.ro = h.ro;
    r.ns = h.ns;
    r.length = 10'(h.dws);
    r.requester_id = h.requester_id;
    r.tag = '0;
    r.last_be = (h.dws == DWS_W'(1)) ? 4'b0 : h.last_be;
    r.first_be = (h.dws == DWS_W'(1)) ? (h.first_be | h.last_be) : h.first_be;
    r.address = {h.addr, 2'b00};
    return pack_req_hdr(r);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      h_valid      <= 1'b0;
      h_sop        <= 1'b0;
      h_doom       <= 1'b0;
      h_lines_left <= '0;
    end else if (h_load) begin
      h_valid      <= 1'b1;
      h_sop        <= 1'b1;
      h_doom       <= h_next.doom || doom_pop || link_drop;
      h_lines_left <= h_next.lines;
    end else begin
      if (h_done) h_valid <= 1'b0;
      if (o_pop) begin
        h_sop        <= 1'b0;
        h_lines_left <= h_lines_left - 1'b1;
      end
      if (link_drop && h_sop && !take) h_doom <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (h_load) begin
      h_hdr      <= mwr_header(h_next.fields);
      h_dcredits <= data_credits(10'(h_next.fields.dws));
      h_ro       <= h_next.fields.ro;
    end
  end

  // ------------------------------------------------------------------------------------------
  // posted buffer and line fetch

  logic [                LINE_W-1:0] write_ptr;
  logic [                LINE_W-1:0] read_ptr;
  logic [                  LINE_W:0] unread;
  logic [                SLOT_W-1:0] slots_used;
  logic                              fetch_valid;
  logic                              fetch_ready;
  logic                              fetch_go;
  logic                              arriving;
  logic [                DATA_W-1:0] buffer_data;
  logic                              line_bypass;

  logic                              f_push;
  logic                              f_pop;
  logic                              f_empty;
  logic                              f_full;
  logic [                DATA_W-1:0] f_head;
  logic [$clog2(LINE_QUEUE_DEPTH):0] f_level;
  logic                              o_free;

  assign fetch_valid = (unread != '0) && (slots_used < SLOT_W'(LINE_SLOTS));
  assign fetch_go = fetch_valid && fetch_ready;
  assign o_free = !o_valid || o_pop;
  assign line_bypass = line_valid && (unread == '0) && !arriving && f_empty && o_free;
  assign f_pop = o_free && !f_empty;
  assign f_push = arriving && !(o_free && f_empty);

  ptm_axb_linebuf #(
      .LINES(OB_POSTED_LINES),
      .WIDTH(DATA_W)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(line_valid),
      .wr_line (write_ptr),
      .wr_data (line_data),
      .rd_valid(fetch_valid),
      .rd_ready(fetch_ready),
      .rd_line (read_ptr),
      .rd_data (buffer_data)
  );

  ptm_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(LINE_QUEUE_DEPTH)
  ) u_line_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (f_push),
      .push_data(buffer_data),
      .pop      (f_pop),
      .pop_data (f_head),
      .empty    (f_empty),
      .full     (f_full),
      .level    (f_level)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      read_ptr   <= '0;
      unread     <= '0;
      slots_used <= '0;
      lines_used <= '0;
      arriving   <= 1'b0;
      o_valid    <= 1'b0;
    end else begin
      if (line_valid) write_ptr <= write_ptr + 1'b1;
      if (fetch_go || line_bypass) read_ptr <= read_ptr + 1'b1;
      unread <= unread + (LINE_W + 1)'(line_valid) - (LINE_W + 1)'(fetch_go || line_bypass);
      slots_used <= slots_used + SLOT_W'(fetch_go || line_bypass) - SLOT_W'(o_pop);
      lines_used <= lines_used + (LINE_W + 1)'(line_valid) - (LINE_W + 1)'(o_pop);
      arriving <= fetch_go;
      if (o_free) o_valid <= !f_empty || arriving || line_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (o_free) begin
      if (!f_empty) o_data <= f_head;
      else if (arriving) o_data <= buffer_data;
      else if (line_bypass) o_data <= line_data;
    end
  end

  // ------------------------------------------------------------------------------------------
  // output to the arbiter

  assign tlp.valid = o_valid && h_valid && !h_doom;
  assign tlp.sop = h_sop;
  assign tlp.eop = h_last;
  assign tlp.hdr = h_hdr;
  assign tlp.data = o_data;
  assign tlp.dcredits = h_dcredits;
  assign tlp.p_clear = 1'b1;
  assign tlp.ro = h_ro;

  assign take = tlp.valid && tlp.ready;
  assign o_pop = o_valid && h_valid && (h_doom || tlp.ready);

  // p_queued follows the sops taken at a link drop, since every TLP not yet started is dropped
  logic [SEQ_W-1:0] p_taken;
  logic [SEQ_W-1:0] p_taken_next;

  assign p_taken_next = p_taken + SEQ_W'(take && h_sop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_taken  <= '0;
      p_queued <= '0;
    end else begin
      p_taken <= p_taken_next;
      if (link_drop) p_queued <= p_taken_next;
      else if (close_valid && !close_doom) p_queued <= p_queued + 1'b1;
    end
  end

  always_comb begin
    count = '0;
    error = '0;
    count[CNT_TX_DISCARD] = h_done && h_doom;
    error[ERR_LINK_DOWN] = h_done && h_doom;
  end

  logic unused_levels;
  assign unused_levels = ^{f_full, f_level};

endmodule
