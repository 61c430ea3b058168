// AXI R for outbound reads, in AR order. We walk each burst beat by beat, find its line from
// the beat address, and issue it once the head request slot says the line is released or
// answered with an error. Data comes from the completion buffer one cycle after the read and
// waits in the R register or a one-beat skid, so a beat issues only when one of the two is
// sure to be free.
module ptm_axb_cpl_rd
  import ptm_axb_pkg::*;
#(
    parameter int AXI_ID_W = 6,
    parameter int PART_W   = 5,
    parameter int COUNT_W  = CPL_LINE_W + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic         ar_valid,
    output logic         ar_ready,
    input  ptm_ar_desc_t ar,

    // head request slot
    input  logic               head_valid,
    input  logic [COUNT_W-1:0] head_lines,
    input  logic [ PART_W-1:0] head_released,
    input  logic [ PART_W-1:0] head_accepted,
    input  logic               head_err_valid,
    input  logic [        1:0] head_err_resp,
    input  logic               head_killed,
    output logic               head_pop,

    // completion buffer
    output logic [CPL_LINE_W-1:0] line,
    input  logic                  line_poison,
    output logic                  rd_valid,
    input  logic                  rd_ready,
    input  logic [    DATA_W-1:0] rd_data,

    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // a beat that was the last to use its line has been returned
    output logic line_free,

    // issue stage, for the checker
    output logic issue,
    output logic issue_released
);

  // Beat addresses run past the 4 KB page only for a burst that breaks the AXI rule, and then
  // still reach their lines.
  localparam int ADDR_W = 14;

  typedef struct packed {
    logic [1:0]          resp;
    logic                last;
    logic [AXI_ID_W-1:0] id;
    logic                free;
  } beat_t;

  // AR queue
  localparam int DESC_W = $bits(ptm_ar_desc_t);

  ptm_ar_desc_t                            queue_head;
  logic                                    queue_empty;
  logic                                    queue_full;
  logic                                    queue_pop;
  logic         [              DESC_W-1:0] queue_data;

  logic         [$clog2(AR_QUEUE_DEPTH):0] queue_level;

  ptm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (ar_valid && ar_ready),
      .push_data(ar),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .full     (queue_full),
      .level    (queue_level)
  );

  assign queue_head = ptm_ar_desc_t'(queue_data);
  assign ar_ready   = rst_n && !queue_full;

  // current burst
  logic [AXI_ID_W-1:0] burst_id;
  logic [         7:0] burst_len;
  logic [         2:0] burst_size;
  logic [         1:0] burst_resp;
  logic                burst_valid;
  logic [         7:0] beat;
  logic [  ADDR_W-1:0] beat_addr;
  logic [ COUNT_W-1:0] offset;

  logic                error_burst;
  logic [         2:0] size;
  logic [  ADDR_W-1:0] size_mask;
  logic [  ADDR_W-1:0] next_addr;
  logic                line_step;
  logic                last_beat;
  logic                leave_line;
  logic                slot_end;
  logic                load;

  assign error_burst = (burst_resp != AXI_OKAY);
  assign size = (burst_size > AXI_SIZE_LINE) ? AXI_SIZE_LINE : burst_size;
  assign size_mask = (ADDR_W'(1) << size) - 1'b1;
  assign next_addr = (beat_addr & ~size_mask) + size_mask + 1'b1;
  assign line_step = (next_addr[ADDR_W-1:5] != beat_addr[ADDR_W-1:5]);
  assign last_beat = (beat == burst_len);
  assign leave_line = !error_burst && (last_beat || line_step);
  assign slot_end = (offset + 1'b1 == head_lines);

  // readiness of the beat's line
  logic       in_released;
  logic       in_accepted;
  logic       line_ready;
  logic       beat_ready;
  logic       needs_data;
  logic [1:0] beat_resp;
  logic       room;

  assign in_released = (offset < COUNT_W'(head_released));
  assign in_accepted = (offset < COUNT_W'(head_accepted));
  assign line_ready = head_valid
      && (head_killed || in_released || (!in_accepted && head_err_valid));
  assign beat_ready = burst_valid && (error_burst || line_ready);

  always_comb begin
    if (error_burst) beat_resp = burst_resp;
    else if (head_killed) beat_resp = AXI_SLVERR;
    else if (in_released) beat_resp = line_poison ? AXI_SLVERR : AXI_OKAY;
    else beat_resp = head_err_resp;
  end

  assign needs_data = (beat_resp == AXI_OKAY);

  // output room: R register and skid, less the beat leaving now, against the read in flight
  logic out_valid;
  logic skid_valid;
  logic flight_valid;
  logic out_pop;
  logic [1:0] held;

  assign out_pop = out_valid && s_axi_rready;
  assign held = 2'(out_valid) + 2'(skid_valid) + 2'(flight_valid) - 2'(out_pop);
  assign room = (held <= 2'd1);

  assign rd_valid = beat_ready && room && needs_data;
  assign issue = beat_ready && room && (!needs_data || rd_ready);
  assign issue_released = !error_burst && !head_killed && in_released;
  assign head_pop = issue && leave_line && slot_end;

  assign load = (!burst_valid || (issue && last_beat)) && !queue_empty;
  assign queue_pop = load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= 1'b0;
      offset <= '0;
    end else begin
      if (load) burst_valid <= 1'b1;
      else if (issue && last_beat) burst_valid <= 1'b0;
      if (issue && leave_line) offset <= slot_end ? '0 : offset + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      burst_id <= AXI_ID_W'(queue_head.id_low);
      burst_len <= queue_head.len;
      burst_size <= queue_head.size;
      burst_resp <= queue_head.resp;
      beat <= '0;
      beat_addr <= ADDR_W'(queue_head.addr);
      line <= queue_head.base_line;
    end else if (issue) begin
      beat <= beat + 1'b1;
      beat_addr <= next_addr;
      if (line_step) line <= line + 1'b1;
    end
  end

  // read in flight
  beat_t flight;
  beat_t flight_next;
  logic flight_needs_data;
  logic [DATA_W-1:0] flight_data;

  assign flight_next = '{resp: beat_resp, last: last_beat, id: burst_id, free: leave_line};

  always_ff @(posedge clk) begin
    if (!rst_n) flight_valid <= 1'b0;
    else flight_valid <= issue;
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      flight <= flight_next;
      flight_needs_data <= needs_data;
    end
  end

  // Data that is not OKAY goes out as 0.
  assign flight_data = flight_needs_data ? rd_data : '0;

  // R register and skid
  beat_t              out;
  beat_t              skid;
  logic  [DATA_W-1:0] out_data;
  logic  [DATA_W-1:0] skid_data;
  logic               take_skid;
  logic               take_flight;

  assign take_skid   = (out_pop || !out_valid) && skid_valid;
  assign take_flight = (out_pop || !out_valid) && !skid_valid && flight_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (take_skid) begin
        out_valid  <= 1'b1;
        skid_valid <= flight_valid;
      end else if (out_pop || !out_valid) begin
        out_valid <= flight_valid;
      end else if (flight_valid) begin
        skid_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_skid) begin
      out <= skid;
      out_data <= skid_data;
    end else if (take_flight) begin
      out <= flight;
      out_data <= flight_data;
    end
    if (flight_valid && (take_skid || (out_valid && !out_pop))) begin
      skid <= flight;
      skid_data <= flight_data;
    end
  end

  assign s_axi_rvalid = out_valid;
  assign s_axi_rid = out.id;
  assign s_axi_rdata = out_data;
  assign s_axi_rresp = out.resp;
  assign s_axi_rlast = out.last;
  assign line_free = out_pop && out.free;

endmodule
