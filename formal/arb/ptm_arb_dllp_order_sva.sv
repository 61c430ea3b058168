// DLLP order and freshness of the stack arbiter, seen from its ports
module ptm_arb_dllp_order_sva
  import ptm_arb_pkg::*;
#(
    parameter int DLLP_W  = 16,
    parameter int HISTORY = 32
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic         [       1:0] ad_pl_state_sts,
    input logic         [       1:0] link_state,
    input logic         [STACKS-1:0] active,
    input logic         [STACKS-1:0] flush,
    input ptm_map_row_t              map_row         [MAP_ROWS],
    input logic         [STACKS-1:0] lp_dllp_valid,
    input logic         [DLLP_W-1:0] lp_dllp_0,
    input logic         [DLLP_W-1:0] lp_dllp_1,
    input logic         [STACKS-1:0] lp_dllp_ofc,
    input logic                      ad_lp_dllp_valid,
    input logic         [DLLP_W-1:0] ad_lp_dllp,
    input logic                      ad_lp_dllp_ofc
);

  import ptm_pkg::*;

  localparam int BEATS = DLLP_BITS / DLLP_W;
  localparam int INDEX_W = $clog2(HISTORY);

  typedef struct packed {
    logic                 ofc;
    logic [DLLP_BITS-1:0] dllp;
  } entry_t;

  ptm_link_e ad_state;
  ptm_link_e held_state;
  logic link_cut;
  assign ad_state   = ptm_link_e'(ad_pl_state_sts);
  assign held_state = ptm_link_e'(link_state);
  assign link_cut   = ad_state == LINK_RESET || ad_state == LINK_ERROR;

  // The transmit map as the specification gives it: the lowest valid row of the stack and kind
  // whose masked match takes byte 0.
  function automatic logic [8:0] rewrite(input ptm_map_row_t rows[MAP_ROWS], input logic stack_id,
                                         input logic ofc, input logic [7:0] byte0);
    logic [8:0] result;
    result = '0;
    for (int i = MAP_ROWS - 1; i >= 0; i--) begin
      if (rows[i].valid && rows[i].stack_id == stack_id && rows[i].ofc == ofc
          && (byte0 & rows[i].mask) == (rows[i].match & rows[i].mask))
        result = {1'b1, byte0 ^ rows[i].xor_value};
    end
    return result;
  endfunction

  // Stack side. Every DLLP that the checks let through is kept with its number, which rises
  // with every DLLP of its stack, in a history long enough for the oldest one still queued.
  logic [DLLP_W-1:0] lp_dllp[STACKS];
  logic [STACKS-1:0] live;
  logic [STACKS-1:0] taken;
  int unsigned in_beat[STACKS];
  logic [DLLP_BITS-1:0] in_word[STACKS];
  logic [STACKS-1:0] in_ofc;
  logic [STACKS-1:0] in_ofc_bad;
  logic [STACKS-1:0] complete;
  entry_t history[STACKS][HISTORY];
  int unsigned history_number[STACKS][HISTORY];
  logic [HISTORY-1:0] history_valid[STACKS];
  logic [INDEX_W-1:0] history_write[STACKS];
  int unsigned number[STACKS];

  assign lp_dllp[0] = lp_dllp_0;
  assign lp_dllp[1] = lp_dllp_1;

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    logic [8:0] mapped;

    assign live[s]  = active[s] && (held_state == LINK_ACTIVE || held_state == LINK_RETRAIN);
    assign taken[s] = lp_dllp_valid[s] && live[s];
    assign mapped   = rewrite(map_row, 1'(s), in_ofc[s], in_word[s][7:0]);

    always_ff @(posedge clk) begin
      if (!rst_n || flush[s] || !live[s]) begin
        in_beat[s]  <= 0;
        complete[s] <= 1'b0;
      end else begin
        complete[s] <= taken[s] && in_beat[s] == BEATS - 1;
        if (taken[s]) begin
          in_beat[s] <= (in_beat[s] == BEATS - 1) ? 0 : in_beat[s] + 1;
          in_word[s][in_beat[s]*DLLP_W+:DLLP_W] <= lp_dllp[s];
          if (in_beat[s] == 0) begin
            in_ofc[s] <= lp_dllp_ofc[s];
            in_ofc_bad[s] <= 1'b0;
          end else if (lp_dllp_ofc[s] != in_ofc[s]) begin
            in_ofc_bad[s] <= 1'b1;
          end
        end
      end

      if (!rst_n) begin
        history_valid[s] <= '0;
        history_write[s] <= '0;
        number[s] <= 0;
      end else if (complete[s]) begin
        number[s] <= number[s] + 1;
        if (!in_ofc_bad[s] && in_word[s] != '0 && !(in_ofc[s] && in_word[s][MARKER_BIT])
            && mapped[8]) begin
          history[s][history_write[s]] <= {in_ofc[s], in_word[s][DLLP_BITS-1:8], mapped[7:0]};
          history_number[s][history_write[s]] <= number[s];
          history_valid[s][history_write[s]] <= 1'b1;
          history_write[s] <= history_write[s] + 1'b1;
        end
      end
    end
  end

  // Adapter side. A DLLP leaves in BEATS consecutive beats, and the one sent at its last beat
  // must be a kept DLLP of some stack that is newer than the last one that stack sent.
  int unsigned out_beat;
  logic out_last;
  logic [DLLP_BITS-1:0] out_word;
  entry_t sent;
  logic [STACKS-1:0] found;
  int unsigned found_number[STACKS];
  int unsigned last_sent[STACKS];
  logic [STACKS-1:0] sent_any;

  assign out_last = ad_lp_dllp_valid && out_beat == BEATS - 1;

  always_comb begin
    sent.ofc = ad_lp_dllp_ofc;
    sent.dllp = out_word;
    sent.dllp[(BEATS-1)*DLLP_W+:DLLP_W] = ad_lp_dllp;
    for (int s = 0; s < STACKS; s++) begin
      found[s] = 1'b0;
      found_number[s] = 0;
      for (int i = 0; i < HISTORY; i++) begin
        if (history_valid[s][i] && history[s][i] == sent
            && (!sent_any[s] || history_number[s][i] > last_sent[s])
            && (!found[s] || history_number[s][i] < found_number[s])) begin
          found[s] = 1'b1;
          found_number[s] = history_number[s][i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat <= 0;
      sent_any <= '0;
    end else begin
      if (!ad_lp_dllp_valid || out_last) out_beat <= 0;
      else out_beat <= out_beat + 1;
      if (out_last && $onehot(found)) begin
        sent_any[found[1]]  <= 1'b1;
        last_sent[found[1]] <= found_number[found[1]];
      end
    end
    if (ad_lp_dllp_valid) out_word[out_beat*DLLP_W+:DLLP_W] <= ad_lp_dllp;
  end

  // verilog_format: off
  default clocking @(posedge clk);
  endclocking
  default disable iff (!$sampled(rst_n));

  // A DLLP leaves in consecutive beats unless the adapter's Reset cuts it.
  beats_consecutive :
  assert property (ad_lp_dllp_valid && !out_last && !link_cut |=> ad_lp_dllp_valid)
  else $error("DLLP on ad_lp_dllp stopped after beat %0d", $sampled(out_beat));

  // Each stack's DLLPs leave in the order they were taken, none twice, so no replaceable value
  // leaves after a newer one of its stack.
  sent_in_order :
  assert property (out_last |-> found != '0)
  else $error("DLLP %h on ad_lp_dllp is not a stack's DLLP newer than the last one it sent",
              $sampled(sent.dllp));
  // verilog_format: on

endmodule

bind ptm_stack_arb ptm_arb_dllp_order_sva #(
    .DLLP_W(DLLP_W)
) u_dllp_order_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ad_pl_state_sts (ad_pl_state_sts),
    .link_state      (cfg.link_state),
    .active          (cfg.active),
    .flush           (cfg.flush),
    .map_row         (cfg.map_row),
    .lp_dllp_valid   ({s1_lp_dllp_valid, s0_lp_dllp_valid}),
    .lp_dllp_0       (s0_lp_dllp),
    .lp_dllp_1       (s1_lp_dllp),
    .lp_dllp_ofc     ({s1_lp_dllp_ofc, s0_lp_dllp_ofc}),
    .ad_lp_dllp_valid(ad_lp_dllp_valid),
    .ad_lp_dllp      (ad_lp_dllp),
    .ad_lp_dllp_ofc  (ad_lp_dllp_ofc)
);
