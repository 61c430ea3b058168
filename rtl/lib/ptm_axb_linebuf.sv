// Line buffer of two single-port banks split by line parity, with a one-line write skid.
// A write that meets a read of its bank waits in the skid and is written in the next cycle
// that its bank is free. A waiting skid line goes ahead of the read, so the skid never holds
// more than one line and a stream that alternates banks on both ports loses no cycle.
module ptm_axb_linebuf #(
    parameter int LINES = 128,
    parameter int WIDTH = 256
) (
    input logic clk,
    input logic rst_n,

    input logic                     wr_valid,
    input logic [$clog2(LINES)-1:0] wr_line,
    input logic [        WIDTH-1:0] wr_data,

    input  logic                     rd_valid,
    output logic                     rd_ready,
    input  logic [$clog2(LINES)-1:0] rd_line,
    output logic [        WIDTH-1:0] rd_data
);

  localparam int LINE_W = $clog2(LINES);
  localparam int BANK_DEPTH = LINES / 2;
  localparam int INDEX_W = LINE_W - 1;

  logic              skid_valid;
  logic [LINE_W-1:0] skid_line;
  logic [ WIDTH-1:0] skid_data;

  logic              skid_write;
  logic              read_go;
  logic              direct_write;
  logic              skid_load;

  // bank use this cycle: skid, then read, then the new write
  assign skid_write = skid_valid;
  assign rd_ready = !(skid_valid && (skid_line[0] == rd_line[0]));
  assign read_go = rd_valid && rd_ready;
  assign direct_write = wr_valid
      && !(skid_valid && (skid_line[0] == wr_line[0]))
      && !(read_go && (rd_line[0] == wr_line[0]));
  assign skid_load = wr_valid && !direct_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else begin
      skid_valid <= skid_load;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_line <= wr_line;
      skid_data <= wr_data;
    end
  end

  // banks
  logic [WIDTH-1:0] bank_rdata[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic               bank_en;
    logic               bank_we;
    logic [INDEX_W-1:0] bank_addr;
    logic [  WIDTH-1:0] bank_wdata;

    always_comb begin
      bank_en    = 1'b0;
      bank_we    = 1'b0;
      bank_addr  = rd_line[LINE_W-1:1];
      bank_wdata = wr_data;
      if (skid_write && (skid_line[0] == 1'(b))) begin
        bank_en    = 1'b1;
        bank_we    = 1'b1;
        bank_addr  = skid_line[LINE_W-1:1];
        bank_wdata = skid_data;
      end else if (read_go && (rd_line[0] == 1'(b))) begin
        bank_en   = 1'b1;
        bank_addr = rd_line[LINE_W-1:1];
      end else if (direct_write && (wr_line[0] == 1'(b))) begin
        bank_en   = 1'b1;
        bank_we   = 1'b1;
        bank_addr = wr_line[LINE_W-1:1];
      end
    end

    ptm_ram_1rw #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WIDTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en),
        .we   (bank_we),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(bank_rdata[b])
    );
  end

  // A read of the line waiting in the skid meets the skid's bank and waits one cycle, so a
  // read always finds in the bank every line written in an earlier cycle.
  logic read_bank_q;

  always_ff @(posedge clk) begin
    if (read_go) read_bank_q <= rd_line[0];
  end

  assign rd_data = bank_rdata[read_bank_q];

endmodule
