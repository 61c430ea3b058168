// Assertions on the arbiter's flit ingress, bound into every ptm_arb_ingress
module ptm_arb_ingress_checker
  import ptm_pkg::ptm_link_e;
  import ptm_arb_pkg::*;
#(
    parameter int STACK  = 0,
    parameter int DEPTH  = 4,
    parameter int BEAT_W = ptm_pkg::BEAT_W
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        active,
    input ptm_link_e                   link_state,
    input logic                        flush,
    input logic                        lp_valid,
    input logic                        pl_trdy,
    input logic      [$clog2(DEPTH):0] level,
    input logic                        next_beat,
    input logic                        head_valid,
    input logic                        head_beat,
    input logic      [     BEAT_W-1:0] head_data,
    input logic                        flit_ready,
    input logic                        pop,
    input logic      [            1:0] flush_flits,
    input logic                        stack_bits,
    input logic                        flit_in
);

  import ptm_pkg::*;

  localparam int LEVEL_W = $clog2(DEPTH) + 1;

  logic accept;
  logic pop_beat0;
  logic pop_beat1;
  logic sees_active;

  assign accept = lp_valid && pl_trdy;
  assign pop_beat0 = pop && !head_beat;
  assign pop_beat1 = pop && head_beat;
  assign sees_active = active && (link_state == LINK_ACTIVE);

  // flit ownership kept from the ports
  // owed is high from the pop of a beat 0 until the pop of its beat 1, whatever flush comes.
  logic owed;
  logic popped_beat0;
  logic flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed         <= 1'b0;
      popped_beat0 <= 1'b0;
      flushed      <= 1'b0;
    end else begin
      if (pop_beat0) owed <= 1'b1;
      else if (pop_beat1) owed <= 1'b0;
      popped_beat0 <= pop_beat0;
      flushed      <= flush;
    end
  end

  // Concurrent properties run in simulation only. The proof tools read the one-expression
  // forms further down.
`ifndef FORMAL
  // Checks are disabled on the sampled reset. A testbench may drive rst_n at the clock edge,
  // and the current value would then turn the checks on one edge before the design leaves reset.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // stack handshake
  trdy_only_active :
  assert property (pl_trdy |-> sees_active)
  else $error("stack %0d pl_trdy high while the stack does not see Active", STACK);

  trdy_follows_room :
  assert property (sees_active && level < LEVEL_W'(DEPTH) |-> pl_trdy)
  else $error("stack %0d pl_trdy low with room in the buffer", STACK);

  no_overflow :
  assert property (accept |-> level < LEVEL_W'(DEPTH))
  else $error("stack %0d beat accepted into a full buffer", STACK);

  level_in_range :
  assert property (level <= LEVEL_W'(DEPTH))
  else $error("stack %0d buffer level above depth", STACK);

  level_follows_accept_pop :
  assert property (!flush |=> level == $past(level + LEVEL_W'(accept) - LEVEL_W'(pop)))
  else $error("stack %0d buffer level does not follow accepts and pops", STACK);

  // flit transmit handshake
  no_underflow :
  assert property (pop |-> head_valid)
  else $error("stack %0d popped with an empty buffer", STACK);

  pop_beat0_complete :
  assert property (pop_beat0 |-> flit_ready)
  else $error("stack %0d beat 0 popped without a complete flit", STACK);

  ready_at_beat0 :
  assert property (flit_ready |-> head_valid && !head_beat && active)
  else $error("stack %0d flit_ready without beat 0 at the head", STACK);

  beat1_after_beat0 :
  assert property (pop_beat0 |=> head_valid && head_beat)
  else $error("stack %0d beat 1 not at the head after its beat 0 left", STACK);

  head_stable :
  assert property (head_valid && !pop && !flush |=> head_valid && $stable(
      head_beat
  ) && $stable(
      head_data
  ))
  else $error("stack %0d head changed without a pop", STACK);

  // flush
  flush_keeps_started_beat1 :
  assert property (flush && (owed || pop_beat0) && !pop_beat1 |=> level == LEVEL_W'(1) && head_beat)
  else $error("stack %0d flush dropped beat 1 of a started flit", STACK);

  flush_drops_the_rest :
  assert property (flush |=> level <= LEVEL_W'(1) && next_beat == 1'b0)
  else $error("stack %0d flush left unstarted beats or the beat count", STACK);

  flush_count_only_on_flush :
  assert property (flush_flits != '0 |-> $past(flush))
  else $error("stack %0d flush count without a flush", STACK);

  // events
  stack_bits_at_beat0 :
  assert property (stack_bits |-> $past(accept && !next_beat))
  else $error("stack %0d stack bits reported for a beat that was not a beat 0", STACK);

  flit_in_at_beat1 :
  assert property (flit_in |-> $past(accept && next_beat))
  else $error("stack %0d flit_in without a beat 1 accepted", STACK);

`endif

  // formal forms
  // The same ordering and ownership rules as one-expression properties over the flops above.
  owed_is_head_beat1_f :
  assert property (@(posedge clk) !rst_n || owed == (head_valid && head_beat))
  else $error("stack %0d beat 1 at the head disagrees with the started flits", STACK);

  beat1_after_beat0_f :
  assert property (@(posedge clk) !rst_n || !popped_beat0 || (head_valid && head_beat))
  else $error("stack %0d beat 1 missing after its beat 0 left", STACK);

  pop_beat0_complete_f :
  assert property (@(posedge clk) !rst_n || !pop_beat0 || flit_ready)
  else $error("stack %0d beat 0 popped without a complete flit", STACK);

  no_overflow_f :
  assert property (@(posedge clk) !rst_n || !accept || (level < LEVEL_W'(DEPTH)))
  else $error("stack %0d buffer overflow", STACK);

  no_underflow_f :
  assert property (@(posedge clk) !rst_n || !pop || head_valid)
  else $error("stack %0d buffer underflow", STACK);

  trdy_only_active_f :
  assert property (@(posedge clk) !rst_n || !pl_trdy || sees_active)
  else $error("stack %0d pl_trdy outside Active", STACK);

  flush_leaves_beat1_f :
  assert property (@(posedge clk) !rst_n || !flushed || level == '0 || (level == LEVEL_W'(1) && head_beat))
  else $error("stack %0d flush left a beat 0 behind", STACK);

endmodule

bind ptm_arb_ingress ptm_arb_ingress_checker #(
    .STACK (STACK),
    .DEPTH (DEPTH),
    .BEAT_W(BEAT_W)
) u_ingress_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .active     (cfg.active[STACK]),
    .link_state (cfg.link_state),
    .flush      (cfg.flush[STACK]),
    .lp_valid   (lp_valid),
    .pl_trdy    (pl_trdy),
    .level      (level),
    .next_beat  (next_beat),
    .head_valid (out.head_valid),
    .head_beat  (out.head_beat),
    .head_data  (out.data),
    .flit_ready (out.flit_ready),
    .pop        (out.pop),
    .flush_flits(ev_q.flush_flits),
    .stack_bits (ev_q.stack_bits),
    .flit_in    (ev_q.flit_in)
);
