// Unit testbench of the retry controller
module ptm_retry_tb;
  import ptm_pkg::*;

  localparam int DEPTH = RETRY_DEPTH;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int OUT_FLITS = 4;
  localparam int INGRESS_BEATS = 4;
  // Checks of what has no timing rule to the cycle (a NOP flit for a Nak request, a waiting
  // DLLP or a Nak that asked for nothing, a new flit, replay_active) allow this many cycles.
  // The ack delay, the replay timer, replay starts and the Nak run are checked exactly.
  localparam int START_SLACK = 4;

  typedef enum int {
    START_NEW,
    START_REPLAY,
    START_NOP,
    START_OPEN
  } start_e;

  typedef struct {
    logic [BEAT_W-1:0] beat0;
    logic [BEAT_W-1:0] beat1;
    logic              dlp_fixed;
    logic              marker;
    int                serial;
  } flit_t;

  typedef struct {
    start_e     kind;
    int         seq;
    logic [7:0] ack_seq;
    logic       nak;
    int         next_at_start;
    int         acked_at_start;
    // what an open start may turn out to be
    bit         nop_allowed;
  } start_t;

  typedef struct {
    longint cycle;
    start_e kind;
    int     seq;
  } issue_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  ptm_ctrl_if ctrl_bus ();
  ptm_event_if events ();
  ptm_ingress_if #(.BEAT_W(BEAT_W)) ingress ();
  ptm_txbeat_if #(.BEAT_W(BEAT_W)) txbeat ();
  ptm_ack_if #(.SEQ_W(SEQ_W)) ack ();
  ptm_pick_if pick ();

  ptm_retry #(
      .DEPTH (DEPTH),
      .SEQ_W (SEQ_W),
      .BEAT_W(BEAT_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctrl   (ctrl_bus.unit),
      .ev     (events.retry_src),
      .in     (ingress.dst),
      .out    (txbeat.src),
      .ack    (ack.tx),
      .waiting(pick.waiting)
  );

  bind ptm_retry ptm_retry_order_sva #(
      .DEPTH (DEPTH),
      .SEQ_W (SEQ_W),
      .BEAT_W(BEAT_W)
  ) u_order_sva (
      .clk      (clk),
      .rst_n    (rst_n),
      .state    (ctrl.state),
      .pop      (in.pop),
      .head_beat(in.head_beat),
      .head_data(in.data),
      .issue    (out.issue),
      .credit   (out.credit),
      .valid    (out.valid),
      .beat     (out.beat),
      .data     (out.data),
      .replay   (out.replay),
      .rx_valid (ack.rx_valid),
      .rx_nak   (ack.rx_nak),
      .rx_seq   (ack.rx_seq)
  );

  //--------------------------------------------------------------------------
  // Driven inputs
  //--------------------------------------------------------------------------

  ptm_link_e link_state;
  logic mode_lo;
  logic [TIMER_W-1:0] ack_delay;
  logic [TIMER_W-1:0] replay_timeout;
  logic [7:0] nak_run;

  logic head_valid;
  logic head_beat;
  logic [BEAT_W-1:0] head_data;
  logic flit_ready;
  logic head_marker;
  logic head_dlp_fixed;
  logic credit;
  logic rx_valid;
  logic rx_nak;
  logic [SEQ_W-1:0] rx_seq;
  logic [SEQ_W-1:0] ack_seq;
  logic ack_owed;
  logic nak_req;
  logic avail;

  always_comb begin
    ctrl_bus.state = link_state;
    ctrl_bus.mode_lo = mode_lo;
    ctrl_bus.cfg.ack_delay = ack_delay;
    ctrl_bus.cfg.nak_retry = NAK_RETRY_RESET;
    ctrl_bus.cfg.replay_timeout = replay_timeout;
    ctrl_bus.cfg.refresh = REFRESH_RESET;
    ctrl_bus.cfg.nak_run = nak_run;
    ctrl_bus.cls = '0;
    ingress.head_valid = head_valid;
    ingress.head_beat = head_beat;
    ingress.data = head_data;
    ingress.flit_ready = flit_ready;
    ingress.dlp_fixed = head_dlp_fixed;
    txbeat.credit = credit;
    ack.rx_valid = rx_valid;
    ack.rx_nak = rx_nak;
    ack.rx_seq = rx_seq;
    ack.ack_seq = ack_seq;
    ack.ack_owed = ack_owed;
    ack.nak_req = nak_req;
    pick.avail = avail;
    pick.dllp = '0;
    pick.ofc = 1'b0;
  end

  //--------------------------------------------------------------------------
  // Test knobs
  //--------------------------------------------------------------------------

  string test_name;
  string case_name;
  int seed;
  int variant;
  int errors;
  longint cycle;
  bit trace;

  int unsigned arrive_permille;
  int unsigned marker_permille;
  int unsigned drain_permille;
  int unsigned credit_block_permille;
  int unsigned owed_permille;
  int unsigned nak_req_permille;
  int unsigned avail_permille;
  int unsigned ack_seq_permille;
  int unsigned garbage_permille;
  int unsigned corrupt_permille;
  int unsigned return_loss_permille;
  int link_delay;
  int far_period;
  int far_nak_retry;
  bit far_enable;
  bit traffic_on;
  bit hold_beat1;
  bit owed_now;
  bit nak_now;
  bit avail_hold;
  // inputs the directed tests place on a given cycle
  longint credit_low_from;
  longint credit_low_until;
  longint timeout_write_at;
  logic [TIMER_W-1:0] timeout_write_value;
  bit ack_seq_step;
  longint owed_rise_at;
  bit owed_last;

  //--------------------------------------------------------------------------
  // Reference model of the transmit side
  //--------------------------------------------------------------------------

  int next_seq;
  int next_at_cycle_start;
  int acked;
  flit_t store[SEQ_MOD];
  bit replay_on;
  int replay_ptr;
  longint replay_started_at;
  // replay timer: cycles since the last restart, and that restart
  int timer;
  longint timer_restart_at;
  int nak_run_count;
  bit run_stopped;
  // A Nak that asked for nothing owes a NOP flit. The flit must come unless another one starts
  // first (nop_owed), and a NOP flit stays allowed until one starts (nop_owed_loose).
  bit nop_owed;
  bit nop_owed_loose;
  // cycles up to the last one with ack_owed high and no issue
  int owed_for;
  // what happened in this cycle, for the timer and the event record of the next
  bit retired_now;
  bit replay_start_now;
  bit timeout_now;
  bit retrain_now;
  bit replay_start_shown;
  bit timeout_shown;
  bit retrain_shown;
  // logs for the directed tests: starts, and the cycles the event record shows an event in
  issue_t issue_log[$];
  longint timeout_events[$];
  longint replay_start_events[$];
  longint retrain_events[$];
  start_t starts[$];
  int beats_out;
  longint last_start;
  bit new_beat1_due;
  flit_t new_flit;
  ptm_link_e last_state;

  typedef struct {
    int flit_new;
    int flit_replay;
    int flit_nop;
    int replay_start;
    int replay_timeout;
    int nak_rx;
    int nak_noop;
    int nak_retired;
    int ack_bad;
    int retrain_req;
    int flush_flits;
  } counts_t;
  counts_t expected;
  counts_t seen;
  bit log_due;
  longint log_due_at;
  int log_seq_due;
  int log_ref_due;
  int replay_flag_off;
  int replay_flag_on;

  function automatic int wrap(input int value);
    return ((value % SEQ_MOD) + SEQ_MOD) % SEQ_MOD;
  endfunction

  function automatic int unacked();
    return wrap(next_seq - 1 - acked);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic void flush_model();
    next_seq = 0;
    acked = SEQ_MOD - 1;
    replay_on = 1'b0;
    replay_ptr = 0;
    timer = 0;
    timer_restart_at = cycle;
    nak_run_count = 0;
    run_stopped = 1'b0;
    nop_owed = 1'b0;
    nop_owed_loose = 1'b0;
    starts.delete();
    beats_out = 0;
    new_beat1_due = 1'b0;
  endfunction

  // two requests for the same restart in one cycle start one replay
  function automatic void start_replay(input int from);
    if (replay_started_at != cycle) expected.replay_start++;
    replay_started_at = cycle;
    replay_start_now  = 1'b1;
    if (from == next_seq) begin
      replay_on = 1'b0;
    end else begin
      replay_on  = 1'b1;
      replay_ptr = from;
    end
  endfunction

  // After a Retrain request the count stays at zero until the link leaves Active. NAK_RUN 0
  // holds it at zero. A retirement in the same cycle has already cleared it.
  function automatic void count_toward_run();
    if (run_stopped || nak_run == 0) begin
      nak_run_count = 0;
      return;
    end
    nak_run_count++;
    if (nak_run_count >= nak_run) begin
      nak_run_count = 0;
      run_stopped   = 1'b1;
      expected.retrain_req++;
      retrain_now = 1'b1;
    end
  endfunction

  // beat 0 without the adapter-owned fields
  function automatic logic [BEAT_W-1:0] payload0(input logic [BEAT_W-1:0] beat);
    logic [BEAT_W-1:0] result;
    result = beat;
    result[3:0] = '0;
    result[B0_SEQ_LSB+:8] = '0;
    result[B0_ACK_LSB+:8] = '0;
    return result;
  endfunction

  // A received ack or Nak, classified with the state from the start of its cycle
  task automatic receive_ack(input logic nak, input int seq);
    int u;
    int r;
    int ack_bad_before;
    int retired_before;
    // a flit started in this cycle is not yet unacked for the ack
    u = wrap(next_at_cycle_start - 1 - acked);
    r = wrap(seq - acked);
    ack_bad_before = expected.ack_bad;
    retired_before = expected.nak_retired;
    log_seq_due = seq;
    log_ref_due = acked;
    receive_row(nak, seq, u, r);
    log_due = expected.ack_bad != ack_bad_before || expected.nak_retired != retired_before;
    log_due_at = cycle;
  endtask

  task automatic receive_row(input logic nak, input int seq, input int u, input int r);
    if (!nak) begin
      if (r <= u) begin
        if (r > 0) retire(seq);
      end else begin
        expected.ack_bad++;
      end
      return;
    end
    expected.nak_rx++;
    if (r < u) begin
      if (r > 0) retire(seq);
      count_toward_run();
      start_replay(wrap(seq + 1));
    end else if (r == u) begin
      expected.nak_noop++;
      if (r > 0) retire(seq);
      nop_owed = 1'b1;
      nop_owed_loose = 1'b1;
    end else if (r >= SEQ_MOD - DEPTH) begin
      expected.nak_retired++;
      if (u > 0) begin
        count_toward_run();
        start_replay(wrap(acked + 1));
      end else begin
        nop_owed = 1'b1;
        nop_owed_loose = 1'b1;
      end
    end else begin
      expected.ack_bad++;
    end
  endtask

  task automatic retire(input int seq);
    acked = seq;
    retired_now = 1'b1;
    nak_run_count = 0;
    normalize_replay();
  endtask

  //--------------------------------------------------------------------------
  // Ingress source, as the FDI transmit unit presents flits
  //--------------------------------------------------------------------------

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              beat;
    logic              marker;
    logic              dlp_fixed;
  } ingress_beat_t;

  ingress_beat_t ingress_q[$];
  bit arrive_next;
  bit next_beat_index;
  flit_t arriving;
  int serial;
  flit_t sent_new[$];

  function automatic flit_t make_flit();
    flit_t flit;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      flit.beat0[word*32+:32] = $urandom;
      flit.beat1[word*32+:32] = $urandom;
    end
    serial++;
    flit.serial = serial;
    flit.beat0[32+:32] = serial;
    flit.dlp_fixed = !mode_lo && $urandom_range(999) < marker_permille;
    flit.marker = flit.dlp_fixed || (mode_lo && $urandom_range(999) < marker_permille);
    flit.beat0[HDR_DLP_FLAG_BIT] = flit.dlp_fixed;
    if (flit.dlp_fixed) flit.beat1[B1_DLP_LSB+MARKER_BIT] = 1'b1;
    if (mode_lo) flit.beat1[B1_LO_MARKER_LSB+MARKER_BIT] = flit.marker;
    return flit;
  endfunction

  //--------------------------------------------------------------------------
  // Output buffer and far link
  //--------------------------------------------------------------------------

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              beat;
  } out_beat_t;

  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] beat0;
    logic [BEAT_W-1:0] beat1;
    bit                corrupt;
  } wire_flit_t;

  typedef struct {
    longint due;
    logic   nak;
    int     seq;
  } wire_ack_t;

  out_beat_t out_q[$];
  bit half_sent;
  out_beat_t half_beat;
  int reserved;
  wire_flit_t forward_line[$];
  wire_ack_t return_line[$];
  wire_ack_t inject_q[$];

  int far_expected;
  bit far_episode;
  bit far_nak_wanted;
  int far_nak_timer;
  bit far_nak_sent;
  int far_countdown;
  int delivered;
  int duplicates;
  int flits_lost;

  function automatic void flush_link();
    out_q.delete();
    half_sent = 1'b0;
    reserved  = 0;
    forward_line.delete();
    return_line.delete();
    far_expected = 0;
    far_episode = 1'b0;
    far_nak_wanted = 1'b0;
    far_nak_sent = 1'b0;
    far_nak_timer = 0;
    sent_new.delete();
  endfunction

  task automatic far_receive(input wire_flit_t flit);
    int kind;
    int seq;
    int d;
    if (flit.corrupt) begin
      flits_lost++;
      if (!far_episode) begin
        far_episode = 1'b1;
        far_nak_wanted = 1'b1;
      end
      return;
    end
    kind = flit.beat0[1:0];
    seq = flit.beat0[B0_SEQ_LSB+:8];
    d = wrap(seq - far_expected);
    if (kind == KIND_PAYLOAD) begin
      if (d == 0) begin
        if (sent_new.size() == 0) begin
          fail($sformatf("far side accepted SEQ %0d, which was never started new", seq));
        end else begin
          flit_t reference;
          reference = sent_new.pop_front();
          if (payload0(flit.beat0) !== payload0(reference.beat0) || flit.beat1 !== reference.beat1)
            fail($sformatf(
                 "far side got SEQ %0d with data of serial %0d, expected serial %0d",
                 seq,
                 flit.beat0[32+:32],
                 reference.serial
                 ));
        end
        delivered++;
        far_expected = wrap(far_expected + 1);
        far_episode  = 1'b0;
      end else if (d >= SEQ_MOD - DEPTH) begin
        duplicates++;
      end else if (d < DEPTH) begin
        if (!far_episode) begin
          far_episode = 1'b1;
          far_nak_wanted = 1'b1;
        end
      end else begin
        fail($sformatf("far side got SEQ %0d out of window, expected %0d", seq, far_expected));
      end
    end else if (kind == KIND_NOP) begin
      if (d == SEQ_MOD - 1) begin
        far_episode = 1'b0;
      end else if (d < DEPTH) begin
        if (!far_episode) begin
          far_episode = 1'b1;
          far_nak_wanted = 1'b1;
        end
      end else begin
        fail($sformatf("far side got a NOP flit with SEQ %0d, expected %0d", seq, far_expected));
      end
    end else begin
      fail($sformatf("flit of reserved kind %0d", kind));
    end
  endtask

  // one step of the output buffer, the forward channel, the far side and the return channel
  task automatic link_step();
    // output buffer drains only in Active
    if (link_state != LINK_ACTIVE) begin
      if (half_sent) begin
        out_q.push_front(half_beat);
        half_sent = 1'b0;
      end
    end else if (out_q.size() != 0 && $urandom_range(999) < drain_permille) begin
      out_beat_t leaving;
      leaving = out_q.pop_front();
      if (!leaving.beat) begin
        half_sent = 1'b1;
        half_beat = leaving;
      end else begin
        wire_flit_t flit;
        if (!half_sent) fail("beat 1 left without its beat 0");
        half_sent = 1'b0;
        reserved--;
        flit.due = cycle + link_delay;
        flit.beat0 = half_beat.data;
        flit.beat1 = leaving.data;
        flit.corrupt = $urandom_range(999) < corrupt_permille;
        forward_line.push_back(flit);
      end
    end

    // far receiver
    while (forward_line.size() != 0 && forward_line[0].due <= cycle)
      far_receive(forward_line.pop_front());
    if (far_episode && far_nak_sent && link_state == LINK_ACTIVE) begin
      far_nak_timer++;
      if (far_nak_timer >= far_nak_retry) begin
        far_nak_wanted = 1'b1;
        far_nak_sent   = 1'b0;
      end
    end
    if (!far_episode && !far_nak_wanted) far_nak_sent = 1'b0;

    // far transmitter: a flit every far_period cycles carries the current ack
    if (!far_enable) return_line.delete();
    if (far_enable && link_state == LINK_ACTIVE) begin
      if (far_countdown > 0) far_countdown--;
      if (far_countdown == 0) begin
        wire_ack_t message;
        far_countdown = far_period;
        message.due   = cycle + link_delay;
        message.nak   = far_nak_wanted;
        message.seq   = wrap(far_expected - 1);
        if (far_nak_wanted) begin
          far_nak_wanted = 1'b0;
          far_nak_sent   = 1'b1;
          far_nak_timer  = 0;
        end
        if ($urandom_range(999) >= return_loss_permille) return_line.push_back(message);
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Per-cycle checks and model update
  //--------------------------------------------------------------------------

  function automatic bit seq_in_range(input int seq, input int low, input int high);
    return wrap(seq - low) <= wrap(high - low);
  endfunction

  task automatic check_beat(input logic is_valid, input logic beat_index,
                            input logic [BEAT_W-1:0] data, input logic dlp_fixed,
                            input logic is_replay);
    start_t start;
    int kind;
    int seq;
    if (!is_valid) return;
    if (starts.size() == 0) begin
      fail("beat on txbeat without a start");
      return;
    end
    start = starts[0];
    if (beat_index != beats_out)
      fail($sformatf("beat %b, expected beat %0d", beat_index, beats_out));

    if (!beat_index) begin
      kind = data[1:0];
      seq  = data[B0_SEQ_LSB+:8];
      if (data[HDR_RSVD_BIT] !== 1'b0) fail("reserved header bit set");
      if (data[B0_ACK_LSB+:8] !== start.ack_seq)
        fail($sformatf("ACK_SEQ %0d, ack_seq at the start %0d", data[B0_ACK_LSB+:8], start.ack_seq
             ));
      if (data[HDR_NAK_BIT] !== start.nak)
        fail($sformatf("ack type %b, nak_sent at the start %b", data[HDR_NAK_BIT], start.nak));

      // an open start is told by its content
      if (start.kind == START_OPEN) begin
        if (kind == KIND_NOP) begin
          start.kind = START_NOP;
          expected.flit_nop++;
        end else begin
          fail($sformatf(
               "start of kind %0d, replay flag %b, SEQ %0d where only a NOP flit was due (acked %0d, next %0d)",
               kind,
               is_replay,
               seq,
               start.acked_at_start,
               start.next_at_start
               ));
          start.kind = kind == KIND_NOP ? START_NOP : START_REPLAY;
          start.seq  = seq;
        end
        starts[0] = start;
      end

      if (start.kind == START_NOP) begin
        if (kind != KIND_NOP) fail($sformatf("flit kind %0d where a NOP flit was due", kind));
        nop_owed_loose = 1'b0;
        if (seq != wrap(start.next_at_start - 1))
          fail($sformatf("NOP SEQ %0d, next - 1 is %0d", seq, wrap(start.next_at_start - 1)));
        if (is_replay || dlp_fixed) fail("NOP flit marked replay or dlp_fixed");
        if (data[BEAT_W-1:32] !== '0 || data[7:4] !== 4'h0 || data[15:8] !== 8'h0)
          fail("NOP flit with nonzero payload in beat 0");
      end else begin
        if (kind != KIND_PAYLOAD)
          fail($sformatf("flit kind %0d where a payload flit was due", kind));
        if (seq != start.seq) fail($sformatf("SEQ %0d, expected %0d", seq, start.seq));
        if (is_replay !== (start.kind == START_REPLAY))
          fail($sformatf("replay flag %b for SEQ %0d", is_replay, seq));
        if (payload0(data) !== payload0(store[start.seq].beat0))
          fail($sformatf(
               "beat 0 of SEQ %0d differs from what was written (serial %0d, stored %0d)",
               start.seq,
               data[32+:32],
               store[start.seq].serial
               ));
        if (dlp_fixed !== store[start.seq].dlp_fixed)
          fail($sformatf("dlp_fixed %b for SEQ %0d", dlp_fixed, start.seq));
      end
      beats_out = 1;
    end else begin
      if (start.kind == START_NOP) begin
        if (data[B1_DLP_LSB-1:0] !== '0) fail("NOP flit with nonzero payload in beat 1");
      end else if (data !== store[start.seq].beat1) begin
        fail($sformatf("beat 1 of SEQ %0d differs from what was written", start.seq));
      end
      if (dlp_fixed !== (start.kind != START_NOP && store[start.seq].dlp_fixed))
        fail("dlp_fixed changed between the beats");
      void'(starts.pop_front());
      beats_out = 0;
    end

    if (out_q.size() >= 2 * OUT_FLITS) fail("output buffer overrun");
    out_q.push_back('{data: data, beat: beat_index});
  endtask

  // a replay pointer on retired flits moves to acked + 1, or the replay ends
  function automatic void normalize_replay();
    if (replay_on && wrap(replay_ptr - acked - 1) >= unacked()) begin
      if (wrap(acked + 1) == next_seq) replay_on = 1'b0;
      else replay_ptr = wrap(acked + 1);
    end
  endfunction

  // an ack owed in this cycle and the ACK_DELAY cycles before it, with no start in those
  function automatic bit ack_due();
    return ack_owed && owed_for >= ack_delay;
  endfunction

  // the reasons a NOP flit may be due in this cycle
  function automatic bit nop_due();
    return nak_req || avail || nop_owed_loose || ack_due();
  endfunction

  task automatic check_start(input logic popped_beat0, input logic sent_ack, input logic sent_nak,
                             input int u_before);
    start_t start;
    start.ack_seq = ack_seq;
    start.nak = sent_nak;
    start.next_at_start = next_seq;
    start.acked_at_start = acked;
    start.nop_allowed = 1'b0;

    if (!credit) fail("flit started without credit");
    if (link_state != LINK_ACTIVE || last_state != LINK_ACTIVE) fail("flit started outside Active");
    if (cycle - last_start < 2) fail("flits started less than two cycles apart");
    if (!sent_ack) fail("flit started without ack_sent");
    if (sent_nak && !nak_req) fail("nak_sent without nak_req");
    if (nak_req && !sent_nak) fail("flit started while a Nak was requested, without it");
    last_start = cycle;
    reserved++;

    if (popped_beat0) begin
      if (replay_on) fail("new flit started while a replay was pending");
      if (u_before >= DEPTH) fail($sformatf("new flit started with %0d unacked", u_before));
      start.kind = START_NEW;
      start.seq  = next_seq;
      expected.flit_new++;
      store[next_seq] = new_flit;
      next_seq = wrap(next_seq + 1);
    end else if (replay_on) begin
      start.kind = START_REPLAY;
      start.seq  = replay_ptr;
      expected.flit_replay++;
      replay_ptr = wrap(replay_ptr + 1);
      if (replay_ptr == next_seq) replay_on = 1'b0;
    end else begin
      start.kind = START_OPEN;
      start.nop_allowed = nop_due();
      if (!start.nop_allowed)
        fail($sformatf(
             "flit started with nothing to send (timer %0d, ack owed for %0d)", timer, owed_for));
    end
    starts.push_back(start);
    issue_log.push_back('{cycle: cycle, kind: start.kind == START_OPEN ? START_NOP : start.kind,
                        seq: start.kind == START_OPEN ? wrap(next_seq - 1) : start.seq});
    nop_owed = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Main loop
  //--------------------------------------------------------------------------

  int idle_due;
  int idle_new;
  int unresolved;

  always @(posedge clk) begin
    if (!rst_n) begin
      flush_model();
      flush_link();
      seen = '{default: 0};
      expected = '{default: 0};
      unresolved = 0;
      owed_for = 0;
      replay_start_shown = 1'b0;
      timeout_shown = 1'b0;
      retrain_shown = 1'b0;
      ingress_q.delete();
      arrive_next = 1'b0;
      next_beat_index = 1'b0;
      last_state = LINK_RESET;
      last_start = -10;
      beats_out = 0;
      head_valid <= 1'b0;
      head_beat <= 1'b0;
      head_data <= '0;
      flit_ready <= 1'b0;
      head_marker <= 1'b0;
      head_dlp_fixed <= 1'b0;
      credit <= 1'b0;
      rx_valid <= 1'b0;
      rx_nak <= 1'b0;
      rx_seq <= '0;
      ack_seq <= '1;
      ack_owed <= 1'b0;
      nak_req <= 1'b0;
      avail <= 1'b0;
    end else begin
      logic issue;
      logic popped;
      logic popped_beat;
      logic new_start;
      int   u_before;
      bit   got_ack;
      logic got_nak;
      int   got_seq;
      bit   replay_pending;
      bit   ack_was_due;

      issue = txbeat.issue;
      popped = ingress.pop;
      popped_beat = ingress.head_beat;
      u_before = unacked();
      next_at_cycle_start = next_seq;
      new_start = popped && !popped_beat && !new_beat1_due;
      replay_pending = replay_on;
      ack_was_due = ack_due();
      if (ack_owed && !owed_last) owed_rise_at = cycle;
      owed_last = ack_owed;
      retired_now = 1'b0;
      replay_start_now = 1'b0;
      timeout_now = 1'b0;
      retrain_now = 1'b0;

      // the event record shows last cycle's replay starts, timeouts and retrain request
      if (events.retry.replay_start !== replay_start_shown)
        fail($sformatf(
             "replay_start event %b, model %b", events.retry.replay_start, replay_start_shown));
      if (events.retry.replay_timeout !== timeout_shown)
        fail($sformatf(
             "replay_timeout event %b, model %b", events.retry.replay_timeout, timeout_shown));
      if (events.retry.retrain_req !== retrain_shown)
        fail($sformatf("retrain_req event %b, model %b", events.retry.retrain_req, retrain_shown));
      if (events.retry.replay_start) replay_start_events.push_back(cycle);
      if (events.retry.replay_timeout) timeout_events.push_back(cycle);
      if (events.retry.retrain_req) retrain_events.push_back(cycle);

      if (events.retry.flit_new) seen.flit_new++;
      if (events.retry.flit_replay) seen.flit_replay++;
      if (events.retry.flit_nop) seen.flit_nop++;
      if (events.retry.replay_start) seen.replay_start++;
      if (events.retry.replay_timeout) seen.replay_timeout++;
      if (events.retry.nak_rx) seen.nak_rx++;
      if (events.retry.nak_noop) seen.nak_noop++;
      if (events.retry.nak_retired) seen.nak_retired++;
      if (events.retry.ack_bad) seen.ack_bad++;
      if (events.retry.retrain_req) seen.retrain_req++;
      seen.flush_flits += events.retry.flush_flits;

      if (trace)
        $display(
            "%0d: tr %b q %0d st %0d cr %b iss %b pop %b/%b ready %b | v %b b %b k %0d seq %0d rp %b | rx %b %b %0d | next %0d acked %0d rp %b/%0d timer %0d flush %0d/%0d",
            cycle,
            traffic_on,
            ingress_q.size(),
            link_state,
            credit,
            issue,
            popped,
            popped_beat,
            flit_ready,
            txbeat.valid,
            txbeat.beat,
            txbeat.data[1:0],
            txbeat.data[B0_SEQ_LSB+:8],
            txbeat.replay,
            rx_valid,
            rx_nak,
            rx_seq,
            next_seq,
            acked,
            replay_on,
            replay_ptr,
            timer,
            seen.flush_flits,
            expected.flush_flits
        );

      // beats leaving the unit
      if (link_state == LINK_RESET) begin
        if (issue) fail("flit started in Reset");
        if (popped) fail("ingress popped in Reset");
      end else begin
        check_beat(txbeat.valid, txbeat.beat, txbeat.data, txbeat.dlp_fixed, txbeat.replay);
      end

      // ingress pops
      if (popped && link_state != LINK_RESET) begin
        if (!head_valid) fail("pop with no beat at the head");
        if (new_beat1_due) begin
          if (popped_beat !== 1'b1) fail("beat 0 popped where beat 1 was due");
          else begin
            store[wrap(next_seq-1)].beat1 = head_data;
            sent_new.push_back(store[wrap(next_seq-1)]);
          end
          new_beat1_due = 1'b0;
        end else begin
          if (popped_beat !== 1'b0) fail("beat 1 popped alone");
          if (!flit_ready) fail("beat 0 popped before the flit was complete");
          if (!issue) fail("beat 0 popped without a start");
          new_flit.beat0 = head_data;
          new_flit.dlp_fixed = head_dlp_fixed;
          new_flit.marker = head_marker;
          new_flit.serial = head_data[32+:32];
          new_beat1_due = 1'b1;
        end
        void'(ingress_q.pop_front());
      end else if (new_beat1_due && link_state != LINK_RESET) begin
        fail("beat 1 not popped in the cycle after beat 0");
        new_beat1_due = 1'b0;
      end

      // start decision, made with the state from the start of the cycle
      got_ack = rx_valid && link_state != LINK_RESET;
      got_nak = rx_nak;
      got_seq = rx_seq;
      if (issue && link_state != LINK_RESET)
        check_start(new_start, ack.ack_sent, ack.nak_sent, u_before);
      else if (ack.ack_sent || ack.nak_sent) fail("ack_sent or nak_sent without a start");

      // the log fields of an ignored ack or a Nak for a retired flit, one cycle later
      if (events.retry.ack_bad || events.retry.nak_retired) begin
        if (!log_due || cycle != log_due_at + 1)
          fail("ack_bad or nak_retired event without its ack one cycle before");
        else if (events.retry.log_seq != SEQ_W'(log_seq_due) || events.retry.log_ref != SEQ_W'(log_ref_due))
          fail($sformatf(
               "log_seq %0d log_ref %0d, model %0d %0d",
               events.retry.log_seq,
               events.retry.log_ref,
               log_seq_due,
               log_ref_due
               ));
        log_due = 1'b0;
      end else if (log_due && cycle > log_due_at + 1) begin
        fail("ack_bad or nak_retired event missing");
        log_due = 1'b0;
      end


      // received ack, after the start of this cycle
      if (got_ack) receive_ack(got_nak, got_seq);

      // return to Active: replay from acked + 1
      if (link_state == LINK_ACTIVE && last_state == LINK_RETRAIN && unacked() > 0)
        start_replay(wrap(acked + 1));

      // timers, liveness and link state
      step_timers(issue, u_before, replay_pending, ack_was_due);
      if (link_state == LINK_RESET && last_state != LINK_RESET) begin
        foreach (starts[i]) if (starts[i].kind == START_OPEN) unresolved++;
        expected.flush_flits += unacked();
      end
      if (link_state == LINK_RESET) begin
        flush_model();
        flush_link();
        ingress_q.delete();
      end
      link_step();
      if (link_state != LINK_ACTIVE) begin
        nak_run_count = 0;
        run_stopped   = 1'b0;
      end
      replay_start_shown = replay_start_now;
      timeout_shown = timeout_now;
      retrain_shown = retrain_now;

      drive_next();
      last_state = link_state;
    end
    cycle++;
  end

  task automatic step_timers(input logic issue, input int u_before, input bit replay_pending,
                             input bit ack_was_due);
    bit active_now;
    bit can_start;
    active_now = link_state == LINK_ACTIVE && last_state == LINK_ACTIVE;
    can_start  = active_now && credit && cycle - last_start >= 2;

    // A pending replay and a due ack start in the first cycle they can.
    if (can_start && !issue && replay_pending)
      fail("replay pending with the transmit path free, nothing started");
    if (can_start && !issue && ack_was_due)
      fail($sformatf("ack owed for %0d cycles, ACK_DELAY %0d, nothing started", owed_for, ack_delay
           ));

    // ack delay
    if (ack_owed && !issue) owed_for++;
    else owed_for = 0;

    // Replay timer. A retirement or a replay start in this cycle wins over the expiry, and an
    // expiry while a replay runs starts nothing.
    if (link_state != LINK_ACTIVE || u_before == 0 || replay_timeout == 0 || retired_now
        || replay_start_now) begin
      timer = 0;
      timer_restart_at = cycle;
    end else begin
      timer++;
      if (timer > int'(replay_timeout)) begin
        timer = 0;
        timer_restart_at = cycle;
        if (!replay_pending) begin
          expected.replay_timeout++;
          timeout_now = 1'b1;
          count_toward_run();
          start_replay(wrap(acked + 1));
        end
      end
    end

    // liveness of starts with credit and nothing in the way
    if (can_start && !issue) begin
      if (!replay_on && flit_ready && unacked() < DEPTH) idle_new++;
      else idle_new = 0;
      if (!replay_on && !flit_ready && (nak_req || avail || nop_owed)) idle_due++;
      else idle_due = 0;
    end else begin
      idle_new = 0;
      idle_due = 0;
    end
    if (idle_new > START_SLACK) fail("complete new flit with credit, nothing started");
    if (idle_due > START_SLACK) fail("NOP flit due with credit, nothing started");
    if (idle_new > START_SLACK) idle_new = 0;
    if (idle_due > START_SLACK) idle_due = 0;

    // replay_active follows the replay within a few cycles
    if (replay_on && !events.retry.replay_active) replay_flag_off++;
    else replay_flag_off = 0;
    if (!replay_on && events.retry.replay_active) replay_flag_on++;
    else replay_flag_on = 0;
    if (replay_flag_off > START_SLACK) fail("replay in progress, replay_active low");
    if (replay_flag_on > START_SLACK) fail("no replay in progress, replay_active high");
    if (replay_flag_off > START_SLACK) replay_flag_off = 0;
    if (replay_flag_on > START_SLACK) replay_flag_on = 0;
  endtask

  // next cycle's inputs
  task automatic drive_next();
    ingress_beat_t head;

    // ingress: the arriving beat joins the buffer
    if (arrive_next && link_state != LINK_RESET) begin
      ingress_beat_t incoming;
      if (!next_beat_index) arriving = make_flit();
      incoming.data = next_beat_index ? arriving.beat1 : arriving.beat0;
      incoming.beat = next_beat_index;
      incoming.marker = arriving.marker;
      incoming.dlp_fixed = arriving.dlp_fixed;
      ingress_q.push_back(incoming);
      next_beat_index = !next_beat_index;
    end
    if (link_state == LINK_RESET) next_beat_index = 1'b0;
    arrive_next = (traffic_on || next_beat_index) && !(hold_beat1 && next_beat_index)
                  && link_state != LINK_RESET && ingress_q.size() < INGRESS_BEATS
                  && $urandom_range(999) < arrive_permille;
    head_valid <= ingress_q.size() != 0;
    if (ingress_q.size() != 0) begin
      head = ingress_q[0];
      head_beat <= head.beat;
      head_data <= head.data;
      head_marker <= head.marker;
      head_dlp_fixed <= head.dlp_fixed;
      flit_ready <= !head.beat && (ingress_q.size() >= 2 || arrive_next && next_beat_index);
    end else begin
      head_beat  <= 1'b0;
      head_data  <= 'x;
      flit_ready <= 1'b0;
    end

    // output buffer credit
    credit <= reserved < OUT_FLITS && $urandom_range(
        999
    ) >= credit_block_permille && link_state != LINK_RESET &&
        !(cycle + 1 >= credit_low_from && cycle + 1 < credit_low_until);
    if (cycle + 1 == timeout_write_at) replay_timeout <= timeout_write_value;

    // acks from the far side, or injected ones
    // acks already in the receive pipeline may still arrive during Retrain
    rx_valid <= 1'b0;
    if (link_state != LINK_RESET) begin
      if (inject_q.size() != 0 && inject_q[0].due <= cycle + 1) begin
        wire_ack_t message;
        message = inject_q.pop_front();
        rx_valid <= 1'b1;
        rx_nak   <= message.nak;
        rx_seq   <= SEQ_W'(message.seq);
      end else if (rx_valid) begin
        // the receive side passes at most one ack per flit, so never two in a row
      end else if (return_line.size() != 0 && return_line[0].due <= cycle) begin
        wire_ack_t message;
        message = return_line.pop_front();
        rx_valid <= 1'b1;
        rx_nak   <= message.nak;
        rx_seq   <= SEQ_W'(message.seq);
      end else if ($urandom_range(999) < garbage_permille) begin
        // only acks the unit must ignore, or Naks for retired flits: an ack inside the window
        // would retire flits the far side never got
        int r;
        r = $urandom_range(1) ? $urandom_range(SEQ_MOD - DEPTH - 1, unacked() + 3) :
            $urandom_range(SEQ_MOD - 1, SEQ_MOD - DEPTH);
        rx_valid <= 1'b1;
        rx_nak   <= $urandom_range(1);
        rx_seq   <= SEQ_W'(acked + r);
      end
    end

    // receive-side state the flits carry
    if (ack.ack_sent && ack_owed) ack_owed <= 1'b0;
    if (($urandom_range(999) < owed_permille || owed_now) && link_state == LINK_ACTIVE)
      ack_owed <= 1'b1;
    owed_now = 1'b0;
    if (ack_seq_step) ack_seq <= ack_seq + 1'b1;
    ack_seq_step = 1'b0;
    if (ack.nak_sent) nak_req <= 1'b0;
    else if (!nak_req && ($urandom_range(
            999
        ) < nak_req_permille || nak_now) && link_state == LINK_ACTIVE)
      nak_req <= 1'b1;
    nak_now = 1'b0;
    if ($urandom_range(999) < ack_seq_permille) ack_seq <= ack_seq + SEQ_W'($urandom_range(3, 1));
    if (avail_hold) avail <= 1'b1;
    else if ($urandom_range(999) < avail_permille) avail <= !avail;
    else if (avail_permille == 0) avail <= 1'b0;
    if (link_state == LINK_RESET) begin
      ack_owed <= 1'b0;
      nak_req <= 1'b0;
      avail <= 1'b0;
    end
  endtask

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // one new flit whose beat 1 is held back, so that only its beat 0 waits in ingress
  task automatic hold_new_beat0();
    hold_beat1 = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(3);
    traffic_on = 1'b0;
    wait_cycles(3);
    if (ingress_q.size() != 1) fail("beat 0 not held");
  endtask

  task automatic link_up();
    link_state <= LINK_RESET;
    wait_cycles(4);
    link_state <= LINK_ACTIVE;
    wait_cycles(2);
  endtask

  task automatic inject(input logic nak, input int seq);
    inject_q.push_back('{due: 0, nak: nak, seq: wrap(seq)});
    @(posedge clk);
    while (inject_q.size() != 0) @(posedge clk);
  endtask

  task automatic wait_quiet(input int limit = 4000);
    int spent;
    spent = 0;
    while ((ingress_q.size() != 0 || starts.size() != 0 || replay_on || out_q.size() != 0
            || unacked() != 0 || forward_line.size() != 0) && spent < limit) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= limit)
      fail($sformatf(
           "no quiet after %0d cycles: %0d unacked, replay %b", limit, unacked(), replay_on));
  endtask

  // traffic until count flits are unacked, then let the ingress drain
  task automatic wait_sent(input int count, input int limit = 4000);
    int spent;
    spent = 0;
    traffic_on = 1'b1;
    while (unacked() < count && spent < limit) begin
      @(posedge clk);
      spent++;
    end
    traffic_on = 1'b0;
    while ((ingress_q.size() != 0 || starts.size() != 0 || arrive_next) && spent < limit) begin
      @(posedge clk);
      spent++;
    end
    if (spent >= limit) fail("wait_sent ran out of time");
  endtask

  task automatic set_defaults();
    arrive_permille = 1000;
    marker_permille = 100;
    drain_permille = 1000;
    credit_block_permille = 0;
    owed_permille = 0;
    nak_req_permille = 0;
    avail_permille = 0;
    ack_seq_permille = 20;
    garbage_permille = 0;
    corrupt_permille = 0;
    return_loss_permille = 0;
    link_delay = 20;
    far_period = 2;
    far_nak_retry = 120;
    far_enable = 1'b1;
    traffic_on = 1'b0;
    hold_beat1 = 1'b0;
    ack_delay = ACK_DELAY_RESET;
    replay_timeout = REPLAY_TIMEOUT_RESET;
    nak_run = NAK_RUN_RESET;
    credit_low_from = 0;
    credit_low_until = 0;
    timeout_write_at = -1;
    ack_seq_step = 1'b0;
  endtask

  // Send a burst with no acks, then walk every row of the ack and Nak table.
  task automatic test_ack_table();
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    traffic_on = 1'b1;
    wait_sent(10);
    traffic_on = 1'b0;
    wait_cycles(10);
    // Ack, r = 0 and r in 1..u
    inject(1'b0, acked);
    inject(1'b0, acked + 2);
    wait_cycles(4);
    // Ack beyond next - 1, and behind acked
    inject(1'b0, next_seq + 3);
    inject(1'b0, acked - 1);
    // Nak in 0..u-1: retire and replay
    inject(1'b1, acked + 1);
    wait_quiet_replay();
    // Nak r = 0 with flits unacked: replay everything
    inject(1'b1, acked);
    wait_quiet_replay();
    // Nak r = u: nothing to replay, a NOP becomes due
    inject(1'b1, next_seq - 1);
    wait_cycles(20);
    // Nak behind acked with nothing unacked, then with flits unacked
    inject(1'b1, acked - 5);
    wait_cycles(10);
    traffic_on = 1'b1;
    wait_sent(4);
    traffic_on = 1'b0;
    wait_cycles(6);
    inject(1'b1, acked - DEPTH);
    wait_quiet_replay();
    inject(1'b1, acked - DEPTH - 1);
    inject(1'b1, next_seq + 1);
    inject(1'b1, acked + 100);
    wait_cycles(10);
    inject(1'b0, next_seq - 1);
    wait_cycles(10);
  endtask

  task automatic wait_quiet_replay();
    int spent;
    spent = 0;
    @(posedge clk);
    while ((replay_on || starts.size() != 0) && spent < 1000) begin
      @(posedge clk);
      spent++;
    end
    wait_cycles(3);
  endtask

  // A second Nak while a replay runs restarts it at the next flit boundary.
  task automatic test_nak_mid_replay();
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    nak_run <= 8'd100;
    traffic_on = 1'b1;
    wait_sent(40);
    traffic_on = 1'b0;
    wait_cycles(10);
    for (int gap = 1; gap < 12; gap++) begin
      inject(1'b1, acked);
      wait_cycles(gap);
      inject(1'b1, acked + 3);
      wait_cycles(gap);
      inject(1'b0, acked + 1);
      wait_quiet_replay();
    end
    inject(1'b0, next_seq - 1);
    wait_cycles(10);
  endtask

  task automatic test_timeout();
    far_enable = 1'b0;
    nak_run <= 8'd100;
    replay_timeout <= 16'd60;
    traffic_on = 1'b1;
    wait_sent(8);
    traffic_on = 1'b0;
    wait_cycles(300);
    if (seen.replay_timeout == 0 && expected.replay_timeout == 0) fail("no replay timeout");
    // retirements keep restarting the timer
    for (int step = 0; step < 6; step++) begin
      wait_cycles(40);
      inject(1'b0, acked + 1);
    end
    inject(1'b0, next_seq - 1);
    wait_cycles(100);
  endtask

  // Naks and timeouts without retirement reach NAK_RUN and ask for a Retrain.
  task automatic test_nak_run();
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    nak_run <= 8'd4;
    traffic_on = 1'b1;
    wait_sent(6);
    traffic_on = 1'b0;
    wait_cycles(10);
    for (int n = 0; n < 4; n++) begin
      inject(1'b1, acked);
      wait_quiet_replay();
    end
    wait_cycles(5);
    if (seen.retrain_req != 1)
      fail($sformatf("%0d retrain requests after the Nak run", seen.retrain_req));

    // no second request until the link has left Active
    for (int n = 0; n < 6; n++) begin
      inject(1'b1, acked);
      wait_quiet_replay();
    end
    if (seen.retrain_req != 1)
      fail($sformatf("%0d retrain requests before Retrain", seen.retrain_req));
    link_state <= LINK_RETRAIN;
    wait_cycles(20);
    link_state <= LINK_ACTIVE;
    wait_quiet_replay();

    // a retirement in the middle of the run clears it
    for (int n = 0; n < 3; n++) begin
      inject(1'b1, acked);
      wait_quiet_replay();
    end
    inject(1'b1, acked + 1);
    wait_quiet_replay();
    for (int n = 0; n < 3; n++) begin
      inject(1'b1, acked);
      wait_quiet_replay();
    end
    if (seen.retrain_req != 2)
      fail($sformatf("%0d retrain requests, expected 2", seen.retrain_req));

    // replay timeouts count toward the run too
    replay_timeout <= 16'd50;
    wait_cycles(4 * 50 + 40);
    replay_timeout <= 16'd4000;
    inject(1'b0, next_seq - 1);
    wait_cycles(10);
  endtask

  // Traffic across Retrain and link reset.
  task automatic test_link_events();
    traffic_on = 1'b1;
    corrupt_permille = 20;
    for (int round = 0; round < 12; round++) begin
      wait_cycles($urandom_range(300, 50));
      if (round % 3 == 2) begin
        link_state <= LINK_RESET;
        wait_cycles($urandom_range(6, 2));
        link_state <= LINK_ACTIVE;
      end else begin
        link_state <= LINK_RETRAIN;
        wait_cycles($urandom_range(40, 3));
        link_state <= LINK_ACTIVE;
      end
    end
    traffic_on = 1'b0;
    corrupt_permille = 0;
    wait_quiet();

    // unit reset in mid-traffic, with traffic again from the first Active cycle after it;
    // the event counts start again with the reset
    wait_cycles(10);
    compare_counts();
    traffic_on = 1'b1;
    wait_cycles($urandom_range(200, 50));
    rst_n <= 1'b0;
    link_state <= LINK_RESET;
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    link_state <= LINK_ACTIVE;
    wait_cycles(400);
    traffic_on = 1'b0;
    wait_quiet();
  endtask

  task automatic test_random();
    arrive_permille = $urandom_range(1000, 300);
    drain_permille = $urandom_range(1000, 500);
    credit_block_permille = $urandom_range(200);
    owed_permille = $urandom_range(50);
    nak_req_permille = $urandom_range(10);
    avail_permille = $urandom_range(30);
    corrupt_permille = $urandom_range(30, 5);
    return_loss_permille = $urandom_range(30);
    garbage_permille = $urandom_range(3);
    link_delay = $urandom_range(60, 5);
    far_period = $urandom_range(4, 2);
    far_nak_retry = 4 * link_delay + 40;
    replay_timeout <= 16'(6 * link_delay + 200);
    nak_run <= 8'd30;
    ack_delay <= 16'($urandom_range(40, 4));
    traffic_on = 1'b1;
    wait_cycles(20000);
    traffic_on = 1'b0;
    garbage_permille = 0;
    corrupt_permille = 0;
    return_loss_permille = 0;
    wait_quiet(20000);
  endtask

  // At most 64 unacked: acks held back until the window is full, then the window slides over
  // several laps of the sequence numbers.
  task automatic test_window();
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    traffic_on = 1'b1;
    while (unacked() < DEPTH) @(posedge clk);
    wait_cycles(50);
    if (unacked() != DEPTH) fail($sformatf("%0d unacked with the window full", unacked()));
    for (int step = 0; step < 10 * SEQ_MOD / 8; step++) begin
      inject(1'b0, acked + 8);
      wait_cycles(16);
      if (unacked() > DEPTH) fail($sformatf("%0d unacked", unacked()));
    end
    traffic_on = 1'b0;
    wait_cycles(40);
    inject(1'b0, next_seq - 1);
    wait_cycles(20);
    inject(1'b0, next_seq - 1);
    wait_cycles(20);
  endtask

  // Each reason for a NOP flit on an idle link, also with beat 0 of a new flit held
  task automatic test_nop_due();
    int nops_before;
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    ack_delay <= 16'd30;
    @(posedge clk);
    for (int held = 0; held < 2; held++) begin
      if (held != 0) begin
        hold_new_beat0();
      end

      // ack owed for ACK_DELAY cycles
      nops_before = expected.flit_nop;
      owed_now = 1'b1;
      wait_cycles(ack_delay + 4);
      if (expected.flit_nop != nops_before + 1) fail("no NOP flit for an owed ack");
      wait_cycles(40);

      // Nak requested
      nops_before = expected.flit_nop;
      nak_now = 1'b1;
      wait_cycles(START_SLACK + 2);
      if (expected.flit_nop != nops_before + 1) fail("no NOP flit for a Nak request");
      wait_cycles(10);

      // DLLP waiting
      nops_before = expected.flit_nop;
      avail_hold  = 1'b1;
      wait_cycles(START_SLACK + 2);
      avail_hold = 1'b0;
      if (expected.flit_nop == nops_before) fail("no NOP flit for a waiting DLLP");
      wait_cycles(10);

      // Nak that asks for nothing
      nops_before = expected.flit_nop;
      inject(1'b1, next_seq - 1);
      wait_cycles(START_SLACK + 2);
      if (expected.flit_nop != nops_before + 1) fail("no NOP flit after a Nak for next - 1");
      wait_cycles(10);
    end
    hold_beat1 = 1'b0;
    wait_cycles(10);
    inject(1'b0, next_seq - 1);
    wait_cycles(10);
  endtask

  // Acks in back-to-back cycles, each retiring the flit at the replay pointer
  task automatic test_ack_burst();
    far_enable = 1'b0;
    replay_timeout <= 16'd4000;
    wait_sent(40);
    wait_cycles(10);
    inject(1'b1, acked);
    for (int step = 1; step <= 30; step++)
      inject_q.push_back('{due: 0, nak: 1'b0, seq: wrap(acked + step)});
    wait_cycles(40);
    inject(1'b0, next_seq - 1);
    wait_cycles(20);
  endtask

  //--------------------------------------------------------------------------
  // Directed timer and meeting tests
  //--------------------------------------------------------------------------

  task automatic check_equal(input string what, input longint seen_value, input longint want);
    if (seen_value != want) fail($sformatf("%s: %0d, expected %0d", what, seen_value, want));
  endtask

  function automatic int events_between(input longint log[$], input longint from,
                                        input longint through);
    int total;
    total = 0;
    foreach (log[i]) if (log[i] >= from && log[i] <= through) total++;
    return total;
  endfunction

  function automatic longint first_event_after(input longint log[$], input longint from);
    foreach (log[i]) if (log[i] > from) return log[i];
    return -1;
  endfunction

  // first start of this kind after the given cycle, or cycle -1
  function automatic issue_t first_issue_after(input start_e kind, input longint from);
    issue_t none;
    foreach (issue_log[i])
    if (issue_log[i].kind == kind && issue_log[i].cycle > from) return issue_log[i];
    none.cycle = -1;
    none.kind  = kind;
    none.seq   = -1;
    return none;
  endfunction

  function automatic bit replayed_between(input int seq, input longint from, input longint through);
    foreach (issue_log[i])
    if (issue_log[i].kind == START_REPLAY && issue_log[i].seq == seq
          && issue_log[i].cycle >= from && issue_log[i].cycle <= through)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic void clear_logs();
    issue_log.delete();
    timeout_events.delete();
    replay_start_events.delete();
    retrain_events.delete();
  endfunction

  // test code runs between edges, after the model has taken the last one
  task automatic next_negedge();
    @(negedge clk);
  endtask

  // an ack or Nak on the ack interface in exactly the given cycle
  task automatic inject_at(input logic nak, input int seq, input longint due);
    if (inject_q.size() != 0) fail("inject_at with an ack still queued");
    inject_q.push_back('{due: due, nak: nak, seq: wrap(seq)});
  endtask

  task automatic program_timeout_at(input int value, input longint due);
    timeout_write_value = TIMER_W'(value);
    timeout_write_at = due;
  endtask

  // one new flit, issued as soon as it is complete
  task automatic send_one();
    next_negedge();
    traffic_on = 1'b1;
    next_negedge();
    traffic_on = 1'b0;
    while (ingress_q.size() != 0 || arrive_next || new_beat1_due) next_negedge();
    next_negedge();
  endtask

  task automatic send(input int count);
    repeat (count) send_one();
    wait_cycles(4);
    if (unacked() != count) fail($sformatf("%0d unacked after sending %0d", unacked(), count));
  endtask

  // ack everything and leave the link idle, with the timer off
  task automatic settle();
    next_negedge();
    replay_timeout <= '0;
    next_negedge();
    if (unacked() != 0) inject(1'b0, next_seq - 1);
    wait_quiet();
    while (ack_owed || nak_req) @(posedge clk);
    wait_cycles(6);
    next_negedge();
  endtask

  // leave Active for a few cycles, which also ends a stopped Nak run
  task automatic retrain_round();
    next_negedge();
    link_state <= LINK_RETRAIN;
    wait_cycles(6);
    next_negedge();
    link_state <= LINK_ACTIVE;
    wait_cycles(2);
    wait_quiet_replay();
    next_negedge();
  endtask

  // first expiry after a replay of the given flits that starts in cycle start: every expiry
  // up to the cycle of its last flit is ignored and restarts the timer
  function automatic longint expiry_after_replay(input longint start, input int flits,
                                                 input int period);
    longint last_flit;
    longint expiry;
    last_flit = start + 1 + 2 * (flits - 1);
    expiry = start + period + 1;
    while (expiry <= last_flit) expiry += period + 1;
    return expiry;
  endfunction

  // A NOP flit for an owed ack starts exactly ACK_DELAY cycles after ack_owed rises.
  task automatic test_ack_delay_exact();
    int delays[7] = '{0, 1, 2, 3, 5, 16, 40};
    far_enable = 1'b0;
    ack_seq_permille = 0;
    foreach (delays[i]) begin
      for (int variant = 0; variant < 4; variant++) begin
        int delay;
        longint rise;
        longint due;
        issue_t nop;
        delay = delays[i];
        settle();
        ack_delay <= TIMER_W'(delay);

        // variant 1: beat 0 of a new flit held; 3: no credit for three cycles from the due cycle
        if (variant == 1) begin
          hold_new_beat0();
        end
        wait_cycles(2);
        next_negedge();
        clear_logs();
        rise = cycle + 1;
        due  = rise + delay;
        if (variant == 3) begin
          credit_low_from  = due;
          credit_low_until = due + 3;
          due += 3;
        end
        owed_now = 1'b1;

        // variant 2: further flits accepted while the ack is owed
        for (int step = 0; step <= delay + 4; step++) begin
          next_negedge();
          if (variant == 2 && step % 2 == 0 && step < delay - 1) begin
            ack_seq_step = 1'b1;
            owed_now = 1'b1;
          end
        end
        wait_cycles(4);
        next_negedge();
        check_equal($sformatf("ACK_DELAY %0d variant %0d: rise of ack_owed", delay, variant),
                    owed_rise_at, rise);
        nop = first_issue_after(START_NOP, rise - 1);
        check_equal($sformatf("ACK_DELAY %0d variant %0d: NOP flit start", delay, variant),
                    nop.cycle, due);
        if (issue_log.size() == 0 || issue_log[0].cycle != nop.cycle)
          fail($sformatf(
               "ACK_DELAY %0d variant %0d: another start before the NOP flit", delay, variant));
        credit_low_from  = 0;
        credit_low_until = 0;
        if (variant == 1) begin
          hold_beat1 = 1'b0;
          wait_cycles(6);
        end
      end
    end
    settle();
  endtask

  // The first flit of a timeout replay starts T + 1 cycles after the expiry's restart, from
  // every kind of restart, and consecutive timeouts come T + 1 apart.
  task automatic test_replay_timeout_exact();
    int periods[6] = '{1, 2, 3, 5, 8, 40};
    longint due;
    far_enable = 1'b0;
    nak_run <= 8'd250;
    foreach (periods[i]) begin
      int period;
      longint start;
      int first_seq;
      issue_t replay;
      period = periods[i];

      // first new flit while none is unacked, then three timeouts in a row
      settle();
      replay_timeout <= TIMER_W'(period);
      wait_cycles(3);
      clear_logs();
      first_seq = next_seq;
      send_one();
      start = issue_log[0].cycle;
      wait_cycles(3 * (period + 1) + 8);
      next_negedge();
      for (int n = 0; n < 3; n++) begin
        due = start + period + 2 + n * (period + 1);
        replay = first_issue_after(START_REPLAY, due - 1);
        check_equal($sformatf("T %0d, lone flit: timeout replay %0d", period, n), replay.cycle,
                    due);
        check_equal($sformatf("T %0d, lone flit: replay %0d SEQ", period, n), replay.seq,
                    first_seq);
        if (first_event_after(timeout_events, due - 1) != due)
          fail($sformatf("T %0d, lone flit: no replay_timeout event with replay %0d", period, n));
      end

      // an ack that retires one of three, with the timer turned on in the same cycle
      settle();
      send(3);
      clear_logs();
      due = cycle + 3;
      first_seq = acked + 1;
      inject_at(1'b0, acked + 1, due);
      program_timeout_at(period, due);
      wait_cycles(period + 8);
      next_negedge();
      replay = first_issue_after(START_REPLAY, due);
      check_equal($sformatf("T %0d, retiring ack: timeout replay", period), replay.cycle,
                  due + period + 2);
      check_equal($sformatf("T %0d, retiring ack: replay SEQ", period), replay.seq, wrap(
                  first_seq + 1));

      // a Nak that retires one of three and replays two, and one that retires nothing
      for (int retiring = 1; retiring >= 0; retiring--) begin
        int flits;
        settle();
        send(3);
        clear_logs();
        due   = cycle + 3;
        flits = retiring ? 2 : 3;
        inject_at(1'b1, acked + retiring, due);
        program_timeout_at(period, due);
        wait_cycles(3 * (period + 1) + 16);
        next_negedge();
        start = expiry_after_replay(due, flits, period);
        check_equal($sformatf("T %0d, Nak retiring %0d: replay_timeout event", period, retiring),
                    first_event_after(timeout_events, due), start + 1);
        replay = first_issue_after(START_REPLAY, start);
        check_equal($sformatf("T %0d, Nak retiring %0d: timeout replay", period, retiring),
                    replay.cycle, start + 1);
      end

      // the replay on the return to Active restarts the timer too
      settle();
      replay_timeout <= TIMER_W'(period);
      send_one();
      next_negedge();
      link_state <= LINK_RETRAIN;
      clear_logs();
      wait_cycles(5);
      next_negedge();
      link_state <= LINK_ACTIVE;
      wait_cycles(period + 8);
      next_negedge();
      if (issue_log.size() < 2 || issue_log[0].kind != START_REPLAY) begin
        fail($sformatf("T %0d: no replay on the return to Active", period));
      end else begin
        check_equal($sformatf("T %0d, after Retrain: timeout replay", period), issue_log[1].cycle,
                    issue_log[0].cycle + period + 1);
      end
    end

    // REPLAY_TIMEOUT 0 turns the timer off; a later write starts it from there
    settle();
    send(2);
    clear_logs();
    wait_cycles(3000);
    next_negedge();
    check_equal("T 0: replay_timeout events", timeout_events.size(), 0);
    check_equal("T 0: starts", issue_log.size(), 0);
    due = cycle + 3;
    program_timeout_at(5, due);
    wait_cycles(20);
    check_equal("T 0 then 5: first replay_timeout event", first_event_after(timeout_events, 0),
                due + 5 + 1);
    settle();
  endtask

  // The Nak run asks for a Retrain exactly at its NAK_RUN-th step, from Naks, from timeouts and
  // across retirements, and never at NAK_RUN 0.
  task automatic test_nak_run_exact();
    int limits[5] = '{0, 1, 2, 3, 5};
    far_enable = 1'b0;
    foreach (limits[i]) begin
      int limit;
      longint at[$];
      limit = limits[i];
      settle();
      retrain_round();
      nak_run <= 8'(limit);
      send(8);

      // Naks that replay and retire nothing
      clear_logs();
      at.delete();
      for (int n = 0; n < limit + 2; n++) begin
        at.push_back(cycle + 2);
        inject_at(1'b1, acked, cycle + 2);
        wait_quiet_replay();
        next_negedge();
      end
      check_equal($sformatf("NAK_RUN %0d, Naks: retrain requests", limit), retrain_events.size(),
                  limit == 0 ? 0 : 1);
      if (limit != 0 && retrain_events.size() != 0)
        check_equal($sformatf("NAK_RUN %0d, Naks: retrain request", limit), retrain_events[0],
                    at[limit-1] + 1);

      // timeouts
      retrain_round();
      clear_logs();
      program_timeout_at(6, cycle + 2);
      while (timeout_events.size() < limit + 2) next_negedge();
      replay_timeout <= '0;
      wait_quiet_replay();
      next_negedge();
      check_equal($sformatf("NAK_RUN %0d, timeouts: retrain requests", limit),
                  retrain_events.size(), limit == 0 ? 0 : 1);
      if (limit != 0 && retrain_events.size() != 0)
        check_equal($sformatf("NAK_RUN %0d, timeouts: retrain request", limit), retrain_events[0],
                    timeout_events[limit-1]);

      // An ack clears the run and a Nak that retires leaves it at 1.
      retrain_round();
      clear_logs();
      at.delete();
      for (int round = 0; round < 3; round++) begin
        // a retiring ack, then a retiring Nak, each after a run of NAK_RUN - 1
        for (int n = 0; n < limit - 1; n++) begin
          at.push_back(cycle + 2);
          inject_at(1'b1, acked, cycle + 2);
          wait_quiet_replay();
          next_negedge();
        end
        if (round == 2) break;
        at.push_back(cycle + 2);
        inject_at(round == 1, acked + 1, cycle + 2);
        if (round == 0) at.delete();
        wait_quiet_replay();
        next_negedge();
      end
      check_equal($sformatf("NAK_RUN %0d, with retirements: retrain requests", limit),
                  retrain_events.size(), limit == 0 ? 0 : 1);
      if (limit != 0 && retrain_events.size() != 0)
        check_equal($sformatf("NAK_RUN %0d, with retirements: retrain request", limit),
                    retrain_events[0], at[$] + 1);
    end
    settle();
    retrain_round();
  endtask

  // A timeout meeting a retiring ack, a Nak that replays or a replay under way, and a Nak that
  // retires and replays at NAK_RUN 1
  task automatic test_meetings();
    localparam int PERIOD = 40;
    longint expiry;
    longint due;
    int first_seq;
    issue_t replay;
    far_enable = 1'b0;
    nak_run <= 8'd250;

    // retiring ack one cycle before, in and one cycle after the expiry cycle
    for (int offset = -1; offset <= 1; offset++) begin
      settle();
      send(3);
      clear_logs();
      first_seq = wrap(acked + 1);
      due = cycle + 3;
      program_timeout_at(PERIOD, due);
      expiry = due - 1 + PERIOD + 1;
      inject_at(1'b0, acked + 2, expiry + offset);
      wait_cycles(2 * PERIOD + 20);
      next_negedge();
      if (offset <= 0) begin
        check_equal($sformatf("ack at expiry %0d: replay_timeout events at the expiry", offset),
                    events_between(timeout_events, expiry + 1, expiry + 1), 0);
        check_equal($sformatf("ack at expiry %0d: replay_start events at the expiry", offset),
                    events_between(replay_start_events, expiry + 1, expiry + 1), 0);
        check_equal($sformatf("ack at expiry %0d: next replay_timeout event", offset),
                    first_event_after(timeout_events, expiry), expiry + offset + PERIOD + 2);
        replay = first_issue_after(START_REPLAY, expiry);
        check_equal($sformatf("ack at expiry %0d: timeout replay", offset), replay.cycle,
                    expiry + offset + PERIOD + 2);
        check_equal($sformatf("ack at expiry %0d: replay SEQ", offset), replay.seq, wrap(
                    first_seq + 2));
      end else begin
        check_equal("ack after expiry: replay_timeout event", first_event_after(timeout_events, 0),
                    expiry + 1);
        check_equal("ack after expiry: replay_start event", first_event_after(replay_start_events, 0
                    ), expiry + 1);
        check_equal("ack after expiry: first replayed flit", first_issue_after(START_REPLAY, 0
                    ).cycle, expiry + 1);
        if (replayed_between(wrap(first_seq + 1), expiry + 2, expiry + PERIOD))
          fail("ack after expiry: the replay sent a flit retired in its first cycle");
        if (!replayed_between(wrap(first_seq + 2), expiry + 2, expiry + 8))
          fail("ack after expiry: the replay did not go on past the retired flits");
      end
    end

    // Nak that replays in the expiry cycle, retiring nothing or one flit, at NAK_RUN 2
    for (int retiring = 0; retiring < 2; retiring++) begin
      settle();
      retrain_round();
      nak_run <= 8'd2;
      send(3);
      clear_logs();
      first_seq = wrap(acked + 1);
      due = cycle + 3;
      program_timeout_at(PERIOD, due);
      expiry = due - 1 + PERIOD + 1;
      inject_at(1'b1, acked + retiring, expiry);
      wait_cycles(PERIOD + 12);
      next_negedge();
      check_equal($sformatf("Nak retiring %0d at expiry: replay_timeout events", retiring),
                  events_between(timeout_events, 0, expiry + PERIOD), 0);
      check_equal($sformatf("Nak retiring %0d at expiry: replay_start events", retiring),
                  events_between(replay_start_events, 0, expiry + PERIOD), 1);
      check_equal($sformatf("Nak retiring %0d at expiry: replay_start event", retiring),
                  first_event_after(replay_start_events, 0), expiry + 1);
      replay = first_issue_after(START_REPLAY, 0);
      check_equal($sformatf("Nak retiring %0d at expiry: first replayed flit", retiring),
                  replay.cycle, expiry + 1);
      check_equal($sformatf("Nak retiring %0d at expiry: replay SEQ", retiring), replay.seq, wrap(
                  first_seq + retiring));
      check_equal($sformatf("Nak retiring %0d at expiry: retrain requests", retiring),
                  retrain_events.size(), 0);

      // the meeting counted once, so the next Nak completes a run of 2
      due = cycle + 2;
      inject_at(1'b1, acked, due);
      wait_quiet_replay();
      next_negedge();
      check_equal($sformatf(
                  "Nak retiring %0d at expiry: retrain request after one more Nak", retiring),
                  first_event_after(retrain_events, 0), due + 1);
      nak_run <= 8'd250;
    end

    // expiries while a Nak's replay of four flits runs
    for (int period = 3; period <= 8; period++) begin
      longint expected_expiry;
      settle();
      send(4);
      clear_logs();
      due = cycle + 3;
      inject_at(1'b1, acked, due);
      program_timeout_at(period, due);
      expected_expiry = expiry_after_replay(due, 4, period);
      wait_cycles(3 * period + 30);
      next_negedge();
      check_equal($sformatf("T %0d, expiry during a replay: first replay_timeout event", period),
                  first_event_after(timeout_events, 0), expected_expiry + 1);
      check_equal($sformatf("T %0d, expiry during a replay: replay_start events up to it", period),
                  events_between(replay_start_events, 0, expected_expiry + 1), 2);
      replay = first_issue_after(START_REPLAY, expected_expiry);
      check_equal($sformatf("T %0d, expiry during a replay: timeout replay", period), replay.cycle,
                  expected_expiry + 1);
    end

    // Nak that retires one flit and replays two at NAK_RUN 1
    settle();
    retrain_round();
    nak_run <= 8'd1;
    send(3);
    clear_logs();
    first_seq = wrap(acked + 1);
    due = cycle + 3;
    inject_at(1'b1, acked + 1, due);
    wait_cycles(12);
    next_negedge();
    check_equal("retiring Nak at NAK_RUN 1: retrain_req event", first_event_after(retrain_events, 0
                ), due + 1);
    check_equal("retiring Nak at NAK_RUN 1: replay_start event", first_event_after(
                replay_start_events, 0), due + 1);
    replay = first_issue_after(START_REPLAY, 0);
    check_equal("retiring Nak at NAK_RUN 1: first replayed flit", replay.cycle, due + 1);
    check_equal("retiring Nak at NAK_RUN 1: replay SEQ", replay.seq, wrap(first_seq + 1));
    if (!replayed_between(wrap(first_seq + 2), due + 2, due + 4))
      fail("retiring Nak at NAK_RUN 1: the replay did not go ahead");

    // the count cleared and stays so until the link leaves Active, then runs again
    inject_at(1'b1, acked, cycle + 2);
    wait_quiet_replay();
    next_negedge();
    check_equal("retiring Nak at NAK_RUN 1: requests before Retrain", retrain_events.size(), 1);
    retrain_round();
    due = cycle + 2;
    inject_at(1'b1, acked + 1, due);
    wait_quiet_replay();
    next_negedge();
    check_equal("retiring Nak at NAK_RUN 1 after Retrain: retrain_req event", first_event_after(
                retrain_events, due - 1), due + 1);

    // at NAK_RUN 2 a retiring Nak after a Nak leaves the run at 1, not 2
    settle();
    retrain_round();
    nak_run <= 8'd2;
    send(4);
    clear_logs();
    inject_at(1'b1, acked, cycle + 2);
    wait_quiet_replay();
    next_negedge();
    inject_at(1'b1, acked + 1, cycle + 2);
    wait_quiet_replay();
    next_negedge();
    check_equal("retiring Nak after a Nak at NAK_RUN 2: retrain requests", retrain_events.size(),
                0);
    due = cycle + 2;
    inject_at(1'b1, acked, due);
    wait_quiet_replay();
    next_negedge();
    check_equal("retiring Nak after a Nak at NAK_RUN 2: retrain request after one more Nak",
                first_event_after(retrain_events, 0), due + 1);
    nak_run <= 8'd250;
    settle();
    retrain_round();
  endtask

  //--------------------------------------------------------------------------
  // Run
  //--------------------------------------------------------------------------

  task automatic compare_counts();
    if (seen.flit_new != expected.flit_new)
      fail($sformatf("flit_new %0d, model %0d", seen.flit_new, expected.flit_new));
    // a start cut off by link reset nops_before its content showed may be either kind
    if (seen.flit_replay < expected.flit_replay
        || seen.flit_replay > expected.flit_replay + unresolved)
      fail($sformatf("flit_replay %0d, model %0d", seen.flit_replay, expected.flit_replay));
    if (seen.flit_nop < expected.flit_nop || seen.flit_nop > expected.flit_nop + unresolved
        || seen.flit_nop + seen.flit_replay != expected.flit_nop + expected.flit_replay + unresolved)
      fail($sformatf("flit_nop %0d, model %0d", seen.flit_nop, expected.flit_nop));
    if (seen.replay_start != expected.replay_start)
      fail($sformatf("replay_start %0d, model %0d", seen.replay_start, expected.replay_start));
    if (seen.replay_timeout != expected.replay_timeout)
      fail($sformatf("replay_timeout %0d, model %0d", seen.replay_timeout, expected.replay_timeout
           ));
    if (seen.nak_rx != expected.nak_rx)
      fail($sformatf("nak_rx %0d, model %0d", seen.nak_rx, expected.nak_rx));
    if (seen.nak_noop != expected.nak_noop)
      fail($sformatf("nak_noop %0d, model %0d", seen.nak_noop, expected.nak_noop));
    if (seen.nak_retired != expected.nak_retired)
      fail($sformatf("nak_retired %0d, model %0d", seen.nak_retired, expected.nak_retired));
    if (seen.ack_bad != expected.ack_bad)
      fail($sformatf("ack_bad %0d, model %0d", seen.ack_bad, expected.ack_bad));
    if (seen.retrain_req != expected.retrain_req)
      fail($sformatf("retrain_req %0d, model %0d", seen.retrain_req, expected.retrain_req));
    if (seen.flush_flits != expected.flush_flits)
      fail($sformatf("flush_flits %0d, model %0d", seen.flush_flits, expected.flush_flits));
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ack_table";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    // several list lines may run one case with different settings
    if (!$value$plusargs("CASE=%s", case_name)) case_name = test_name;
    if (!$value$plusargs("VARIANT=%d", variant)) variant = 0;
    mode_lo = $test$plusargs("MODE_LO");
    trace   = $test$plusargs("TRACE");
    process::self().srandom(seed * 1000 + variant);

    link_state = LINK_RESET;
    serial = 0;
    set_defaults();

    wait_cycles(3);
    rst_n <= 1'b1;
    link_up();

    case (case_name)
      "ack_table": test_ack_table();
      "nak_mid_replay": test_nak_mid_replay();
      "timeout": test_timeout();
      "nak_run": test_nak_run();
      "link_events": test_link_events();
      "window": test_window();
      "ack_burst": test_ack_burst();
      "nop_due": test_nop_due();
      "random": test_random();
      "ack_delay_exact": test_ack_delay_exact();
      "replay_timeout_exact": test_replay_timeout_exact();
      "nak_run_exact": test_nak_run_exact();
      "meetings": test_meetings();
      default: fail($sformatf("unknown test case %s", case_name));
    endcase

    wait_cycles(10);
    compare_counts();
    $display("retry %s: %0d new, %0d replayed, %0d NOP flits, %0d delivered, %0d replays",
             test_name, expected.flit_new, expected.flit_replay, expected.flit_nop, delivered,
             expected.replay_start);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #100ms;
    $error("time limit");
    $finish;
  end

endmodule
