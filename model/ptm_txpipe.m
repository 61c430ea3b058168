-- Transmit pipeline of one adapter, one rule firing per clock cycle

const
  SEQ_MOD: 8;
  DEPTH: 2;
  NEW_FLITS: 3;
  MARKER_FLIT: 1;
  FIFO_FLITS: 3;
  DLLPS: 2;
  START_SEQ: 6;
  RETRAINS: 1;

type
  count_t: 0..NEW_FLITS;
  index_t: 0..NEW_FLITS-1;
  data_t: 0..2*NEW_FLITS-1;
  entry_t: 0..DEPTH-1;
  beat_t: 0..1;
  version_t: 0..DLLPS;
  kind_t: enum {PAYLOAD, NOP};
  source_t: enum {REPLAY, FRESH, FILL};
  ack_t: enum {NO_ACK, ACK, NAK};
  link_t: enum {ACTIVE, RETRAIN};

  -- The index of a payload flit is its flit number. A NOP flit holds the
  -- number of flits assigned when it was issued, one more than its SEQ.
  flit_t: record
    kind: kind_t;
    index: count_t;
    replay_first: boolean;
  end;

  beat_reg_t: record
    valid: boolean;
    flit: flit_t;
    beat: beat_t;
    data: data_t;
  end;

  fifo_entry_t: record
    flit: flit_t;
    data: array [beat_t] of data_t;
    beats: 1..2;
    picked: boolean;
    dlp: version_t;
    started: boolean;
  end;

var
  link: link_t;
  retrains: 0..RETRAINS;

  -- arbiter and retry state
  next: count_t;
  acked: count_t;
  replaying: boolean;
  replay_next: count_t;
  replay_restart: boolean;
  nop_due: boolean;
  issuing: boolean;
  issue_flit: flit_t;
  issue_source: source_t;
  retry_ram: array [beat_t] of array [entry_t] of data_t;

  -- header insertion and datapath registers
  select_reg: beat_reg_t;
  header_reg: beat_reg_t;

  -- output FIFO, credits and output register
  fifo: array [0..FIFO_FLITS-1] of fifo_entry_t;
  fifo_count: 0..FIFO_FLITS;
  reserved: 0..FIFO_FLITS;
  credit: boolean;
  out_valid: boolean;
  out_beat: beat_t;

  -- DLLP slot and order queue
  slot_valid: boolean;
  slot_value: version_t;
  queue_count: 0..1;
  accepted: version_t;

  -- observers
  wire_half: boolean;
  wire_next: count_t;
  wire_high: count_t;
  sent_version: version_t;
  committed: version_t;
  retrain_accept: version_t;
  in_flight: array [1..DLLPS] of boolean;
  tracked: version_t;
  missed_starts: 0..2;

function entry_of(index: count_t): entry_t;
begin
  return ((START_SEQ + index) % SEQ_MOD) % DEPTH;
end;

function is_marker(f: flit_t): boolean;
begin
  return f.kind = PAYLOAD & f.index = MARKER_FLIT;
end;

procedure clear_beat(var r: beat_reg_t);
begin
  r.valid := false;
  undefine r.flit;
  undefine r.beat;
  undefine r.data;
end;

procedure pop_fifo();
begin
  for i := 0 to FIFO_FLITS-1 do
    if i + 1 < fifo_count then
      fifo[i] := fifo[i+1];
    end;
  end;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- wire observer, at beat 1 of a whole flit
procedure check_wire(e: fifo_entry_t);
begin
  if e.flit.kind = PAYLOAD then
    assert e.data[0] = 2 * e.flit.index & e.data[1] = 2 * e.flit.index + 1
      "payload beat carries another flit's data";
    if e.flit.replay_first then
      assert e.flit.index <= wire_next | acked >= e.flit.index
        "replay starts ahead of the wire";
    elsif e.flit.index != wire_next then
      assert e.flit.index > wire_next & acked >= e.flit.index
        "payload flit out of order between replays";
    end;
    wire_next := e.flit.index + 1;
    if wire_high < wire_next then
      wire_high := wire_next;
    end;
  else
    assert e.flit.index = wire_next | (e.flit.index > wire_next & acked >= e.flit.index)
      "NOP flit SEQ is not the last flit sent";
    wire_next := e.flit.index;
  end;

  if !is_marker(e.flit) then
    assert e.picked "flit left without a DLP";
    if e.dlp > 0 then
      assert e.dlp > sent_version "DLLP sent older than one already sent";
      assert in_flight[e.dlp] "DLLP sent that was never picked";
      for v := 1 to DLLPS do
        assert v >= e.dlp | !in_flight[v] "picked DLLP overtaken on the wire";
      end;
      in_flight[e.dlp] := false;
      sent_version := e.dlp;
    end;
  end;
end;

procedure clock(trdy: boolean; ack: ack_t; ack_to: count_t; timer: boolean;
                fresh_ready: boolean; accept: boolean; link_toggle: boolean);
var
  leaving: boolean;
  newest: version_t;
  flit_left: boolean;
  issued_flit: boolean;
  retired: boolean;
  f: flit_t;
  r: beat_reg_t;
begin
  leaving := link = ACTIVE & link_toggle;
  newest := accepted;
  flit_left := false;
  issued_flit := false;
  retired := false;

  -- output register and wire
  if link = ACTIVE & out_valid & trdy then
    if out_beat = 0 then
      assert !wire_half "beat 0 twice on the wire";
      wire_half := true;
      if fifo[0].beats = 2 then
        out_beat := 1;
      else
        out_valid := false;
        undefine out_beat;
      end;
    else
      assert wire_half "beat 1 without its beat 0";
      wire_half := false;
      check_wire(fifo[0]);
      pop_fifo();
      flit_left := true;
      out_valid := false;
      undefine out_beat;
    end;
  end;

  -- output register load, with the DLLP pick on beat 0
  if link = ACTIVE & !out_valid & fifo_count > 0 then
    if !wire_half then
      out_valid := true;
      out_beat := 0;

      -- A beat 0 loaded as the link leaves Active is never driven, so it takes
      -- no pick here. The flit picks when it loads again after the Retrain.
      if leaving then
        cover "beat 0 loaded as the link leaves Active"
          !fifo[0].picked & !is_marker(fifo[0].flit) & slot_valid;
      elsif !fifo[0].picked & !is_marker(fifo[0].flit) then
        fifo[0].picked := true;
        cover "pick and accept in one cycle" accept & slot_valid;
        if slot_valid then
          assert queue_count = 1 "picked slot not queued";
          fifo[0].dlp := slot_value;
          in_flight[slot_value] := true;
          slot_valid := false;
          undefine slot_value;
          queue_count := 0;
        else
          fifo[0].dlp := 0;
        end;
      end;
    elsif fifo[0].beats = 2 then
      out_valid := true;
      out_beat := 1;
    end;
  end;
  cover "beat 1 waits for rdi_pl_trdy" link = ACTIVE & out_valid & out_beat = 1 & !trdy;

  -- combine and FIFO write
  if header_reg.valid then
    if header_reg.beat = 0 then
      assert fifo_count < FIFO_FLITS "output FIFO overflow";
      assert fifo_count = 0 | fifo[fifo_count-1].beats = 2 "beat 0 behind a half flit";
      fifo[fifo_count].flit := header_reg.flit;
      undefine fifo[fifo_count].data;
      if header_reg.flit.kind = PAYLOAD then
        fifo[fifo_count].data[0] := header_reg.data;
      end;
      fifo[fifo_count].beats := 1;
      fifo[fifo_count].picked := false;
      undefine fifo[fifo_count].dlp;
      fifo[fifo_count].started := false;
      fifo_count := fifo_count + 1;
    else
      assert fifo_count > 0 & fifo[fifo_count-1].beats = 1
        & fifo[fifo_count-1].flit = header_reg.flit "beat 1 apart from its beat 0";
      if header_reg.flit.kind = PAYLOAD then
        fifo[fifo_count-1].data[1] := header_reg.data;
      end;
      fifo[fifo_count-1].beats := 2;
    end;
  end;

  -- header insertion
  header_reg := select_reg;

  -- arbiter and retry RAM port
  clear_beat(r);
  if issuing then
    r.valid := true;
    r.flit := issue_flit;
    r.beat := 1;
    if issue_source = REPLAY then
      r.data := retry_ram[1][entry_of(issue_flit.index)];
    elsif issue_source = FRESH then
      if !isundefined(retry_ram[1][entry_of(issue_flit.index)]) then
        assert retry_ram[1][entry_of(issue_flit.index)] / 2 < acked "new flit overwrites an unacked entry";
      end;
      retry_ram[1][entry_of(issue_flit.index)] := 2 * issue_flit.index + 1;
      r.data := 2 * issue_flit.index + 1;
    end;
    issuing := false;
    undefine issue_flit;
    undefine issue_source;
  elsif link = ACTIVE & credit then
    if replaying then
      f.kind := PAYLOAD;
      f.index := replay_next;
      f.replay_first := replay_restart;
      issue_source := REPLAY;
      cover "marker flit replayed" replay_next = MARKER_FLIT;
      r.data := retry_ram[0][entry_of(replay_next)];
      replay_restart := false;
      if replay_next + 1 = next then
        replaying := false;
        undefine replay_next;
      else
        replay_next := replay_next + 1;
      end;
      issued_flit := true;
    elsif fresh_ready & next < NEW_FLITS & next - acked < DEPTH then
      if !isundefined(retry_ram[0][entry_of(next)]) then
        assert retry_ram[0][entry_of(next)] / 2 < acked "new flit overwrites an unacked entry";
      end;
      retry_ram[0][entry_of(next)] := 2 * next;
      f.kind := PAYLOAD;
      f.index := next;
      f.replay_first := false;
      issue_source := FRESH;
      r.data := 2 * next;
      next := next + 1;
      issued_flit := true;
    elsif nop_due | slot_valid then
      cover "NOP flit while a DLLP waits" slot_valid;
      cover "second NOP flit for one waiting DLLP"
        slot_valid & ((header_reg.valid & header_reg.flit.kind = NOP)
                      | (select_reg.valid & select_reg.flit.kind = NOP));
      f.kind := NOP;
      f.index := next;
      f.replay_first := false;
      issue_source := FILL;
      nop_due := false;
      issued_flit := true;
    end;
    if issued_flit then
      r.valid := true;
      r.flit := f;
      r.beat := 0;
      issuing := true;
      issue_flit := f;
    else
      undefine issue_source;
    end;
  end;
  select_reg := r;

  -- received ack or Nak
  if ack != NO_ACK then
    assert ack_to >= acked & ack_to <= wire_high "ack outside the flits sent";
    if ack_to > acked then
      retired := true;
      acked := ack_to;
    end;
    if ack = NAK then
      cover "Nak in the middle of a replayed flit" issuing & issue_source = REPLAY;
      cover "Nak restarts a replay" replaying;
      if acked < next then
        replaying := true;
        replay_next := acked;
        replay_restart := true;
      else
        nop_due := true;
      end;
    end;
  end;

  -- A replay skips flits that are retired before it sends them. The order is
  -- free here, and the link model covers the other choice.
  if replaying & replay_next < acked then
    cover "replay skips retired flits" true;
    if acked = next then
      replaying := false;
      undefine replay_next;
      replay_restart := false;
    else
      replay_next := acked;
    end;
  end;

  -- replay timer: a retirement in the same cycle wins, and an expiry during
  -- a replay is ignored
  cover "timer expiry loses to a retirement" timer & retired;
  if timer & link = ACTIVE & !retired & !replaying & acked < next then
    replaying := true;
    replay_next := acked;
    replay_restart := true;
  end;

  -- DLLP accept. A pick in this cycle has already taken the old value, so
  -- the accept sees an empty slot and joins the queue tail. The flit that
  -- picked reaches RDI after the accept, so the commit point below counts it
  -- against the bound.
  if accept then
    accepted := accepted + 1;
    if !slot_valid | tracked > 0 then
      tracked := accepted;
      if !slot_valid then
        missed_starts := 0;
      end;
    end;
    if link = RETRAIN then
      retrain_accept := accepted;
    end;
    if !slot_valid then
      queue_count := 1;
    end;
    slot_valid := true;
    slot_value := accepted;
  end;

  -- credits
  if issued_flit then
    reserved := reserved + 1;
  end;
  if flit_left then
    reserved := reserved - 1;
  end;
  credit := reserved < FIFO_FLITS;
  cover "output FIFO full" fifo_count = FIFO_FLITS;

  -- link state
  if link_toggle then
    if link = ACTIVE then
      link := RETRAIN;
      retrains := retrains + 1;
      cover "retrain rewinds a half-sent flit" wire_half & fifo[0].picked & fifo[0].dlp > 0;
      wire_half := false;
      out_valid := false;
      undefine out_beat;
    else
      link := ACTIVE;
      if acked < next then
        replaying := true;
        replay_next := acked;
        replay_restart := true;
      end;
    end;
  end;

  -- Commit point. Beat 0 left in the register with the link Active is driven
  -- from the next cycle on, so this step commits the flit's DLP. We check it
  -- against the accepts before this step, wherever the model picked it.
  if link = ACTIVE & out_valid & out_beat = 0 then
    if !fifo[0].started & !is_marker(fifo[0].flit) then
      assert fifo[0].picked "flit driven without a DLP pick";
      if fifo[0].dlp > 0 then
        assert fifo[0].dlp = newest
          "DLLP older than one accepted into its slot before the commit point";
        committed := fifo[0].dlp;
      else
        assert committed = newest "waiting DLLP passed over at the commit point";
      end;
      cover "DLLP accepted during Retrain rides the first flit after it"
        retrain_accept > 0 & fifo[0].dlp = retrain_accept;

      -- bound on the flits that start while a DLLP waits
      if tracked > 0 then
        if fifo[0].dlp >= tracked then
          tracked := 0;
          missed_starts := 0;
        else
          missed_starts := missed_starts + 1;
        end;
      end;
    end;
    fifo[0].started := true;
    retrain_accept := 0;
  end;
end;

-- Inputs that cannot matter in a state are tied low, so that each successor
-- is generated once.
ruleset trdy: boolean; ack: ack_t; ack_to: count_t; timer: boolean;
        fresh_ready: boolean; accept: boolean; link_toggle: boolean do
  rule "clock"
    (ack = NO_ACK -> ack_to = 0)
    & (ack = ACK -> (ack_to > acked & ack_to <= wire_high))
    & (ack = NAK -> (ack_to >= acked & ack_to <= wire_high))
    & (accept -> accepted < DLLPS)
    & (link_toggle -> (link = RETRAIN | retrains < RETRAINS))
    & (trdy -> (link = ACTIVE & out_valid))
    & (timer -> (link = ACTIVE & !replaying & acked < next))
    & (fresh_ready -> (link = ACTIVE & credit & !issuing & !replaying
                       & next < NEW_FLITS & next - acked < DEPTH))
  ==>
  begin
    clock(trdy, ack, ack_to, timer, fresh_ready, accept, link_toggle);
  end;
end;

startstate
begin
  link := ACTIVE;
  retrains := 0;
  next := 0;
  acked := 0;
  replaying := false;
  undefine replay_next;
  replay_restart := false;
  nop_due := false;
  issuing := false;
  undefine issue_flit;
  undefine issue_source;
  undefine retry_ram;
  clear_beat(select_reg);
  clear_beat(header_reg);
  undefine fifo;
  fifo_count := 0;
  reserved := 0;
  credit := true;
  out_valid := false;
  undefine out_beat;
  slot_valid := false;
  undefine slot_value;
  queue_count := 0;
  accepted := 0;
  wire_half := false;
  wire_next := 0;
  wire_high := 0;
  sent_version := 0;
  committed := 0;
  retrain_accept := 0;
  for v := 1 to DLLPS do
    in_flight[v] := false;
  end;
  tracked := 0;
  missed_starts := 0;
end;

invariant "valid slot always queued"
  slot_valid = (queue_count = 1);

invariant "slot holds the newest accepted value"
  slot_valid -> slot_value = accepted;

invariant "accepted DLLP rides one of the next two flits"
  missed_starts < 2;

invariant "at most DEPTH flits unacked"
  acked <= next & next - acked <= DEPTH;

invariant "credits cover the FIFO and the flits in flight"
  fifo_count + (header_reg.valid & header_reg.beat = 0 ? 1 : 0)
  + (select_reg.valid & select_reg.beat = 0 ? 1 : 0) <= reserved;

liveness "every flit acked and every DLLP sent"
  acked = NEW_FLITS & fifo_count = 0 & !slot_valid & sent_version = accepted
  & forall v: 1..DLLPS do !in_flight[v] end;
