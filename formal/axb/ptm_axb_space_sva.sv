// Completion buffer regions of outbound reads: each burst frees exactly its own lines on R
module ptm_axb_space_sva
  import ptm_axb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ar_valid,
    input logic                          ar_ready,
    input ptm_ar_desc_t                  ar,
    input logic         [CPL_LINE_W-1:0] space_base,
    input logic                          line_free,
    input logic                          rvalid,
    input logic                          rready,
    input logic                          rlast
);

  logic [CPL_LINE_W-1:0] region_end   [$];
  logic [CPL_LINE_W-1:0] free_ptr;
  logic [CPL_LINE_W-1:0] free_next;
  logic                  burst_end;
  logic                  end_known;
  logic [CPL_LINE_W-1:0] end_expected;

  assign free_next = free_ptr + CPL_LINE_W'(line_free);
  assign burst_end = rvalid && rready && rlast;

  always_comb begin
    end_known = region_end.size() != 0;
    end_expected = end_known ? region_end[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_end.delete();
      free_ptr <= '0;
    end else begin
      free_ptr <= free_next;
      if (burst_end && end_known) void'(region_end.pop_front());
      if (ar_valid && ar_ready) region_end.push_back(space_base + CPL_LINE_W'(ar.lines));
    end
  end

  // verilog_format: off
  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  region_freed :
  assert property (burst_end |-> end_known && free_next == end_expected)
  else $error("burst ended on R with line %0d next to free, its region ends at %0d",
              $sampled(free_next), $sampled(end_expected));
  // verilog_format: on

endmodule

bind ptm_axb_cpl_rx ptm_axb_space_sva u_space_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ar_valid  (rdreq.ar_valid),
    .ar_ready  (rdreq.ar_ready),
    .ar        (rdreq.ar),
    .space_base(space_base),
    .line_free (line_free),
    .rvalid    (s_axi_rvalid),
    .rready    (s_axi_rready),
    .rlast     (s_axi_rlast)
);
