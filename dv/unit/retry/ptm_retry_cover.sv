// Cover points of the retry unit bench
module ptm_retry_cover
  import ptm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    nak_valid,
    input bit                      replaying,
    input ptm_link_e               link_state,
    input ptm_link_e               last_state,
    input logic                    issue,
    input logic                    credit,
    input bit                      path_free,
    input logic                    flit_ready,
    input logic                    ack_owed,
    input logic                    nak_req,
    input logic                    avail,
    input bit                      nop_owed,
    input int                      owed_for,
    input logic      [TIMER_W-1:0] ack_delay,
    input logic      [TIMER_W-1:0] replay_timeout,
    input logic      [        7:0] nak_run,
    input int                      timer,
    input int                      next_seq,
    input int                      acked,
    input bit                      retired,
    input bit                      replay_started,
    input bit                      timed_out,
    input bit                      retrain
);

  localparam int SEQ_MOD = 1 << SEQ_W;

  // The bench's model steps at the rising edge, so we look at the falling edge. There the model
  // state is the one the next step starts from, the inputs are those of the cycle that step
  // samples, and the retired, replay_started, timed_out and retrain flags tell what the last step
  // did. The *_before registers hold the previous cycle's values for those flags.
  bit active;
  bit nothing_else_due;
  int unacked;
  bit run_step;

  bit active_before;
  bit replaying_before;
  bit nak_before;
  int timer_before;
  logic [TIMER_W-1:0] timeout_before;
  logic [7:0] nak_run_before;
  int quiet_cycles;
  int run_steps;
  bit credit_wait;

  assign active = link_state == LINK_ACTIVE && last_state == LINK_ACTIVE;
  assign nothing_else_due = !replaying && !flit_ready && !nak_req && !avail && !nop_owed;
  assign unacked = ((next_seq - 1 - acked) % SEQ_MOD + SEQ_MOD) % SEQ_MOD;
  // a replay started by a Nak or a timeout, not by the return to Active
  assign run_step = replay_started && (timed_out || nak_before);

  always @(negedge clk) begin
    if (!rst_n) begin
      active_before <= 1'b0;
      quiet_cycles <= 0;
      run_steps <= 0;
      credit_wait <= 1'b0;
    end else begin
      active_before <= active;
      replaying_before <= replaying;
      nak_before <= nak_valid;
      timer_before <= timer;
      timeout_before <= replay_timeout;
      nak_run_before <= nak_run;

      // flits unacked with the replay timer off
      if (active && replay_timeout == 0 && unacked > 0 && !retired && !replaying)
        quiet_cycles <= quiet_cycles + 1;
      else quiet_cycles <= 0;

      // replays from Naks and timeouts with no retirement between
      if (link_state != LINK_ACTIVE || retired) run_steps <= 0;
      else if (run_step) run_steps <= run_steps + 1;

      // a replay held by credit alone
      if (!replaying || link_state != LINK_ACTIVE || issue) credit_wait <= 1'b0;
      else if (active && path_free && !credit) credit_wait <= 1'b1;
    end
  end

  // a Nak during a replay
  nak_during_replay :
  cover property (@(posedge clk) disable iff (!rst_n) nak_valid && replaying);

  // a NOP flit for an owed ack in the first cycle ACK_DELAY allows
  ack_nop_at_delay_0 :
  cover property (@(negedge clk) disable iff (!rst_n)
      issue && ack_owed && ack_delay == 0 && owed_for == 0 && nothing_else_due);
  ack_nop_at_delay_1 :
  cover property (@(negedge clk) disable iff (!rst_n)
      issue && ack_owed && ack_delay == 1 && owed_for == 1 && nothing_else_due);

  // replay timer at 1, and off at 0 for longer than its reset value
  replay_timeout_at_1 :
  cover property (@(negedge clk) disable iff (!rst_n) timed_out && timeout_before == 1);
  replay_timer_off :
  cover property (@(negedge clk) disable iff (!rst_n) quiet_cycles > int'(REPLAY_TIMEOUT_RESET));

  // Nak run at 1, and off at 0 through a run of two
  retrain_at_nak_run_1 :
  cover property (@(negedge clk) disable iff (!rst_n) retrain && nak_run_before == 1);
  nak_run_off :
  cover property (@(negedge clk) disable iff (!rst_n) nak_run == 0 && run_steps >= 2 && !retrain);

  // meetings
  expiry_meets_retiring_ack :
  cover property (@(negedge clk) disable iff (!rst_n)
      retired && !replay_started && active_before && !replaying_before && timeout_before != 0 &&
      timer_before >= int'(timeout_before));
  retiring_nak_at_nak_run_1 :
  cover property (@(negedge clk) disable iff (!rst_n)
      retired && replay_started && retrain && nak_before && nak_run_before == 1);

  // a replayed flit that waited for a credit, so its bank 0 word was read again
  replay_after_credit_wait :
  cover property (@(negedge clk) disable iff (!rst_n) credit_wait && issue && replaying);

endmodule

bind ptm_retry_tb ptm_retry_cover u_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .nak_valid     (rx_valid && rx_nak),
    .replaying     (replay_on),
    .link_state    (link_state),
    .last_state    (last_state),
    .issue         (txbeat.issue),
    .credit        (credit),
    .path_free     (cycle - last_start >= 2),
    .flit_ready    (flit_ready),
    .ack_owed      (ack_owed),
    .nak_req       (nak_req),
    .avail         (avail),
    .nop_owed      (nop_owed_loose),
    .owed_for      (owed_for),
    .ack_delay     (ack_delay),
    .replay_timeout(replay_timeout),
    .nak_run       (nak_run),
    .timer         (timer),
    .next_seq      (next_seq),
    .acked         (acked),
    .retired       (retired_now),
    .replay_started(replay_start_now),
    .timed_out     (timeout_now),
    .retrain       (retrain_now)
);
