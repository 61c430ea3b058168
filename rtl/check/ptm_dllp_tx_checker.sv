// Assertions on the DLLP transmit store, its order queue and its pick port
module ptm_dllp_tx_checker
  import ptm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [SLOTS-1:0] slot_valid,
    input logic [SLOT_W-1:0] order[SLOTS],
    input logic [SLOT_W:0] order_count,

    input logic                 accept,
    input logic [   SLOT_W-1:0] accept_slot,
    input logic                 accept_replace,
    input logic [DLLP_BITS-1:0] accept_dllp,
    input logic                 accept_ofc,
    input logic                 stored,
    input logic                 replaced,
    input logic                 refused,

    input logic                 take,
    input logic                 head_avail,
    input logic [   SLOT_W-1:0] head_slot,
    input logic [DLLP_BITS-1:0] head_dllp,
    input logic                 head_ofc,

    input logic               nio_req,
    input logic [TIMER_W-1:0] head_age,
    input logic [TIMER_W-1:0] refresh
);

  logic                 pop;
  logic                 model_busy;
  logic                 model_write;
  logic [    SLOTS-1:0] model_valid;
  logic [DLLP_BITS-1:0] model_dllp  [SLOTS];
  logic [    SLOTS-1:0] model_ofc;
  logic [         31:0] model_gen   [SLOTS];
  logic [         31:0] sent_gen    [SLOTS];
  logic [     SLOT_W:0] queued      [SLOTS];

  // Counted in logic, not in a function called from the property, so that the assertion sees
  // sampled values.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      queued[s] = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if ((i < int'(order_count)) && (order[i] == SLOT_W'(s))) queued[s] = queued[s] + 1'b1;
      end
    end
  end

  // reference slots
  // Kept from the accept inputs alone, so the store's own fill and refuse decisions are checked
  // against the rule instead of being copied.
  assign pop = take && head_avail;
  assign model_busy = model_valid[accept_slot] && !(pop && (head_slot == accept_slot));
  assign model_write = accept && (!model_busy || accept_replace);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      model_valid <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        model_gen[s] <= '0;
        sent_gen[s]  <= '0;
      end
    end else begin
      if (pop) begin
        model_valid[head_slot] <= 1'b0;
        sent_gen[head_slot] <= model_gen[head_slot];
      end
      if (model_write) begin
        model_valid[accept_slot] <= 1'b1;
        model_dllp[accept_slot]  <= accept_dllp;
        model_ofc[accept_slot]   <= accept_ofc;
        model_gen[accept_slot]   <= model_gen[accept_slot] + 1;
      end
    end
  end

  // Checks follow the sampled reset, because a testbench may drive rst_n at the clock edge and
  // the current value would turn them on at the edge that samples rst_n low.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // order queue
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_queued_once :
    assert property (queued[s] == (SLOT_W + 1)'(slot_valid[s]))
    else
      $error(
          "slot %0d valid %0b but queued %0d times", s, $sampled(slot_valid[s]), $sampled(queued[s])
      );
  end

  a_count_bound :
  assert property (order_count <= (SLOT_W + 1)'(SLOTS))
  else $error("order queue holds %0d entries", order_count);

  a_no_overflow :
  assert property (stored |-> (order_count < (SLOT_W + 1)'(SLOTS)) || pop)
  else $error("push into a full order queue");

  a_avail :
  assert property (head_avail == (order_count != '0))
  else $error("pick avail disagrees with the queue");

  // accept decisions
  a_slots_match :
  assert property (slot_valid == model_valid)
  else $error("slot valid bits %h, expected %h", slot_valid, model_valid);

  a_refuse_rule :
  assert property (refused == (accept && model_busy && !accept_replace))
  else $error("refuse decision wrong for slot %0d", accept_slot);

  a_replace_rule :
  assert property (replaced == (accept && model_busy && accept_replace))
  else $error("replace decision wrong for slot %0d", accept_slot);

  a_accept_legal :
  assert property (accept |-> (accept_dllp != '0) && !(accept_ofc && accept_dllp[MARKER_BIT]))
  else $error("all-zero DLLP or marker-like Optimized_Update_FC accepted");

  // pick port
  a_pick_latest :
  assert property (pop |-> model_valid[head_slot] && (head_dllp == model_dllp[head_slot]) &&
          (head_ofc == model_ofc[head_slot]))
  else $error("slot %0d picked %h, last accepted %h", head_slot, head_dllp, model_dllp[head_slot]);

  a_pick_not_older :
  assert property (pop |-> model_gen[head_slot] != sent_gen[head_slot])
  else $error("slot %0d sent a value it had already sent", head_slot);

  a_idle_zero :
  assert property (!head_avail |-> (head_dllp == '0) && !head_ofc)
  else $error("pick port not zero while empty");

  // refresh request
  a_nio_hold :
  assert property (nio_req && !pop && !flush && (refresh != '0) |=> nio_req)
  else $error("nio request dropped before a DLLP was picked");

  a_nio_rise :
  assert property (!nio_req ##1 nio_req |-> $past(
      head_avail && !pop && (refresh != '0) && (head_age >= refresh)
  ))
  else $error("nio request raised before the head had waited REFRESH cycles");

  a_nio_off_at_zero :
  assert property (refresh == '0 |=> !nio_req)
  else $error("nio request high with REFRESH 0");

  c_nio_rise :
  cover property (!nio_req ##1 nio_req);

endmodule

bind ptm_dllp_tx ptm_dllp_tx_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .slot_valid    (u_slots.slot_valid),
    .order         (u_slots.order),
    .order_count   (u_slots.order_count),
    .accept        (accept),
    .accept_slot   (cls.slot),
    .accept_replace(cls.replace),
    .accept_dllp   (word),
    .accept_ofc    (word_ofc),
    .stored        (stored),
    .replaced      (replaced),
    .refused       (refused),
    .take          (pick.pick),
    .head_avail    (head_avail),
    .head_slot     (head_slot),
    .head_dllp     (pick.dllp),
    .head_ofc      (pick.ofc),
    .nio_req       (nio_req),
    .head_age      (slot_age[head_slot]),
    .refresh       (ctrl.cfg.refresh)
);
