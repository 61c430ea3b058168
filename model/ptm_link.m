-- Ack, Nak, replay and retrain between two adapters over a lossy channel

const
  SEQ_MOD: 8;
  DEPTH: 2;
  FLITS: 3;
  CHANNEL_CAP: 2;
  START_SEQ: 6;
  NAK_RUN: 2;
  NAK_RETRY_RUN: 2;
  SILENT_LOSS: 1;
  FAULTS: 3;

type
  side_t: 0..1;
  seq_t: 0..SEQ_MOD-1;
  count_t: 0..FLITS;
  data_t: 0..FLITS-1;
  entry_t: 0..DEPTH-1;
  kind_t: enum {PAYLOAD, NOP};
  link_t: enum {ACTIVE, RETRAIN};

  flit_t: record
    kind: kind_t;
    seq: seq_t;
    data: data_t;
    nak: boolean;
    ack_seq: seq_t;
    bad: boolean;
  end;

  channel_t: record
    count: 0..CHANNEL_CAP;
    slot: array [0..CHANNEL_CAP-1] of flit_t;
  end;

  adapter_t: record
    -- transmit side
    sent: count_t;
    acked: count_t;
    retry_buffer: array [entry_t] of data_t;
    replaying: boolean;
    replay_next: count_t;
    nak_run: 0..NAK_RUN;
    nop_due: boolean;
    tx_retrain_req: boolean;

    -- receive side
    delivered: count_t;
    nak_pending: boolean;
    nak_req: boolean;
    ack_owed: boolean;
    nak_retries: 0..NAK_RETRY_RUN;
    rx_retrain_req: boolean;
  end;

var
  adapter: array [side_t] of adapter_t;
  channel: array [side_t] of channel_t;
  link: link_t;
  faults: 0..FAULTS;

-- sequence arithmetic on flit counts
function seq_of(count: 0..FLITS+SEQ_MOD): seq_t;
begin
  return (START_SEQ + count) % SEQ_MOD;
end;

function last_seq(count: count_t): seq_t;
begin
  return (START_SEQ + count + SEQ_MOD - 1) % SEQ_MOD;
end;

function distance(later: seq_t; earlier: seq_t): seq_t;
begin
  return (later + SEQ_MOD - earlier) % SEQ_MOD;
end;

function entry_of(count: count_t): entry_t;
begin
  return seq_of(count) % DEPTH;
end;

-- channel
procedure push(var ch: channel_t; f: flit_t);
begin
  assert ch.count < CHANNEL_CAP "push into a full channel";
  ch.slot[ch.count] := f;
  ch.count := ch.count + 1;
end;

procedure pop(var ch: channel_t);
begin
  for i := 0 to CHANNEL_CAP-1 do
    if i + 1 < ch.count then
      ch.slot[i] := ch.slot[i+1];
    end;
  end;
  ch.count := ch.count - 1;
  undefine ch.slot[ch.count];
end;

procedure flush(var ch: channel_t);
begin
  ch.count := 0;
  undefine ch.slot;
end;

function drained(side: side_t): boolean;
begin
  return channel[0].count = 0 & channel[1].count = 0
         & !adapter[1-side].ack_owed & !adapter[1-side].nak_req
         & !adapter[1-side].nop_due & !adapter[1-side].replaying;
end;

-- transmit side
procedure stop_replay(var a: adapter_t);
begin
  a.replaying := false;
  undefine a.replay_next;
end;

procedure start_replay(var a: adapter_t; first: count_t);
begin
  if first < a.sent then
    a.replaying := true;
    a.replay_next := first;
  else
    stop_replay(a);
  end;
end;

procedure count_nak_run(var a: adapter_t);
begin
  if a.tx_retrain_req then
    return;
  end;
  if a.nak_run + 1 = NAK_RUN then
    cover "Nak run requests retrain" true;
    a.nak_run := 0;
    a.tx_retrain_req := true;
  else
    a.nak_run := a.nak_run + 1;
  end;
end;

-- A retired entry keeps its flit until a new flit overwrites it, so a
-- replay in progress may still send it.
procedure retire(var a: adapter_t; n: count_t);
begin
  a.acked := a.acked + n;
  if n > 0 then
    a.nak_run := 0;
  end;
end;

procedure take_ack(var a: adapter_t; nak: boolean; ack_seq: seq_t);
var
  ahead: seq_t;
  outstanding: count_t;
begin
  ahead := distance(ack_seq, last_seq(a.acked));
  outstanding := a.sent - a.acked;
  if ahead > outstanding then
    error "ack or Nak outside acked..next-1";
  end;

  retire(a, ahead);
  if nak then
    if ahead < outstanding then
      cover "Nak during a replay" a.replaying;
      cover "Nak with a retirement" ahead > 0;
      start_replay(a, a.acked);
      count_nak_run(a);
    else
      cover "Nak asks for nothing" true;
      a.nop_due := true;
    end;
  end;
end;

procedure send(side: side_t; f: flit_t);
var
  out: flit_t;
begin
  out := f;
  out.bad := false;
  out.nak := adapter[side].nak_req;
  out.ack_seq := last_seq(adapter[side].delivered);
  adapter[side].ack_owed := false;
  adapter[side].nak_req := false;
  push(channel[side], out);
end;

-- receive side
procedure schedule_nak(var a: adapter_t);
begin
  if !a.nak_pending then
    a.nak_pending := true;
    a.nak_req := true;
  end;
end;

procedure receive(side: side_t; f: flit_t);
var
  ahead: seq_t;
begin
  alias rx: adapter[side] do

  if f.bad then
    cover "bad flit opens a Nak episode" !rx.nak_pending;
    schedule_nak(rx);
    return;
  end;

  rx.nak_retries := 0;
  take_ack(adapter[side], f.nak, f.ack_seq);

  if f.kind = PAYLOAD then
    ahead := distance(f.seq, seq_of(rx.delivered));
    if ahead = 0 then
      assert rx.delivered < FLITS "flit beyond the last one sent";
      assert f.data = rx.delivered "flit delivered out of order or twice";
      rx.delivered := rx.delivered + 1;
      rx.nak_pending := false;
      rx.ack_owed := true;
    elsif ahead >= SEQ_MOD - DEPTH then
      cover "duplicate flit" true;
      rx.ack_owed := true;
    elsif ahead < DEPTH then
      cover "sequence gap opens a Nak episode" !rx.nak_pending;
      cover "go-back-N fill" rx.nak_pending;
      schedule_nak(rx);
    else
      error "payload flit out of window";
    end;
  else
    ahead := distance(f.seq, last_seq(rx.delivered));
    if ahead = 0 then
      cover "NOP flit ends a Nak episode" rx.nak_pending;
      rx.nak_pending := false;
    elsif ahead <= DEPTH then
      cover "NOP flit opens a Nak episode" !rx.nak_pending;
      schedule_nak(rx);
    else
      error "NOP flit with a sequence behind the receiver";
    end;
  end;

  end;
end;

-- arbiter (replay, new flit, NOP flit) and timers
ruleset side: side_t do
  alias port: adapter[side] do

  rule "send replayed flit"
    link = ACTIVE & channel[side].count < CHANNEL_CAP & port.replaying
  ==>
  var
    f: flit_t;
  begin
    assert port.retry_buffer[entry_of(port.replay_next)] = port.replay_next "replay reads another flit";
    cover "replay resends a retired flit" port.replay_next < port.acked;
    f.kind := PAYLOAD;
    f.seq := seq_of(port.replay_next);
    f.data := port.retry_buffer[entry_of(port.replay_next)];
    send(side, f);
    if port.replay_next + 1 = port.sent then
      stop_replay(port);
    else
      port.replay_next := port.replay_next + 1;
    end;
  end;

  rule "send new flit"
    link = ACTIVE & channel[side].count < CHANNEL_CAP & !port.replaying
    & port.sent < FLITS & port.sent - port.acked < DEPTH
  ==>
  var
    f: flit_t;
  begin
    if !isundefined(port.retry_buffer[entry_of(port.sent)]) then
      assert port.retry_buffer[entry_of(port.sent)] < port.acked "new flit overwrites an unacked entry";
    end;
    cover "sequence wraps" seq_of(port.sent) = 0;
    port.retry_buffer[entry_of(port.sent)] := port.sent;
    f.kind := PAYLOAD;
    f.seq := seq_of(port.sent);
    f.data := port.sent;
    send(side, f);
    port.sent := port.sent + 1;
  end;

  -- ack delay is abstracted: an owed ack may make the NOP due at any time
  rule "send NOP flit"
    link = ACTIVE & channel[side].count < CHANNEL_CAP & !port.replaying
    & (port.nak_req | port.ack_owed | port.nop_due)
  ==>
  var
    f: flit_t;
  begin
    cover "NOP flit with the window full" port.sent - port.acked = DEPTH;
    f.kind := NOP;
    f.seq := last_seq(port.sent);
    undefine f.data;
    send(side, f);
    port.nop_due := false;
  end;

  -- The order is free when an ack retires flits that a replay has yet to
  -- send, and when a Nak episode closes before its Nak is sent.
  rule "replay skips retired flits"
    port.replaying & port.replay_next < port.acked
  ==>
  begin
    cover "retirement overtakes a replay" true;
    start_replay(port, port.acked);
  end;

  rule "Nak request withdrawn"
    port.nak_req & !port.nak_pending
  ==>
  begin
    port.nak_req := false;
  end;

  -- A timer is set above the round trip, so it expires when nothing that
  -- could answer it is still in flight. An earlier expiry is spent from the
  -- fault budget like a lost flit.
  ruleset early: boolean do
    rule "replay timer expires"
      link = ACTIVE & !port.replaying & port.sent > port.acked
      & (early -> (faults < FAULTS & !drained(side)))
      & (!early -> drained(side))
    ==>
    begin
      if early then
        faults := faults + 1;
      end;
      start_replay(port, port.acked);
      count_nak_run(port);
    end;

    rule "Nak retry timer expires"
      link = ACTIVE & port.nak_pending & !port.nak_req
      & (early -> (faults < FAULTS & !drained(side)))
      & (!early -> drained(side))
    ==>
    begin
      if early then
        faults := faults + 1;
      end;
      port.nak_req := true;
      if port.nak_retries + 1 = NAK_RETRY_RUN then
        cover "Nak retry run requests retrain" true;
        port.nak_retries := 0;
        port.rx_retrain_req := true;
      else
        port.nak_retries := port.nak_retries + 1;
      end;
    end;
  end;

  end;
end;

-- channel: receive, corrupt, lose
ruleset side: side_t do
  rule "receive flit"
    link = ACTIVE & channel[1-side].count > 0
  ==>
  var
    f: flit_t;
  begin
    f := channel[1-side].slot[0];
    pop(channel[1-side]);
    receive(side, f);
  end;

  rule "corrupt flit"
    faults < FAULTS & channel[side].count > 0 & !channel[side].slot[0].bad
  ==>
  begin
    cover "NOP flit corrupted" channel[side].slot[0].kind = NOP;
    undefine channel[side].slot[0];
    channel[side].slot[0].bad := true;
    faults := faults + 1;
  end;

  rule "lose flit"
    SILENT_LOSS = 1 & faults < FAULTS & channel[side].count > 0
  ==>
  begin
    pop(channel[side]);
    faults := faults + 1;
  end;
end;

-- link state
rule "retrain starts"
  link = ACTIVE
  & (adapter[0].tx_retrain_req | adapter[0].rx_retrain_req
     | adapter[1].tx_retrain_req | adapter[1].rx_retrain_req)
==>
begin
  link := RETRAIN;
  cover "retrain with flits in flight" channel[0].count + channel[1].count > 0;
  for side: side_t do
    flush(channel[side]);
    adapter[side].tx_retrain_req := false;
    adapter[side].rx_retrain_req := false;
    adapter[side].nak_run := 0;
    adapter[side].nak_retries := 0;
    adapter[side].nak_pending := false;
  end;
end;

rule "retrain ends"
  link = RETRAIN
==>
begin
  link := ACTIVE;
  for side: side_t do
    start_replay(adapter[side], adapter[side].acked);
  end;
end;

startstate
begin
  link := ACTIVE;
  faults := 0;
  for side: side_t do
    flush(channel[side]);
    adapter[side].sent := 0;
    adapter[side].acked := 0;
    undefine adapter[side].retry_buffer;
    adapter[side].replaying := false;
    undefine adapter[side].replay_next;
    adapter[side].nak_run := 0;
    adapter[side].nop_due := false;
    adapter[side].tx_retrain_req := false;
    adapter[side].delivered := 0;
    adapter[side].nak_pending := false;
    adapter[side].nak_req := false;
    adapter[side].ack_owed := false;
    adapter[side].nak_retries := 0;
    adapter[side].rx_retrain_req := false;
  end;
end;

-- properties
invariant "no retrain on a lossless channel or after one fault"
  faults <= 1 ->
    (link = ACTIVE
     & forall side: side_t do
         !adapter[side].tx_retrain_req & !adapter[side].rx_retrain_req
       end);

invariant "no Nak or replay on a lossless channel"
  faults = 0 ->
    forall side: side_t do
      !adapter[side].nak_pending & !adapter[side].replaying
    end;

invariant "at most DEPTH flits unacked"
  forall side: side_t do
    adapter[side].acked <= adapter[side].sent
    & adapter[side].sent - adapter[side].acked <= DEPTH
    & adapter[1-side].delivered >= adapter[side].acked
  end;

liveness "every flit delivered and acked, no Nak pending"
  link = ACTIVE
  & forall side: side_t do
      adapter[side].delivered = FLITS & adapter[side].acked = FLITS
      & !adapter[side].nak_pending
    end;
