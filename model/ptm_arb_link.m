-- Virtual link handshake of one stack between two stack arbiters

const
  STREAM_CAP: 4;
  TOGGLES: 8;
  LINK_RESETS: 2;
  RETRAINS: 2;
  DATA_FLITS: 3;
  SERIALS: 10;

type
  end_t: 0..1;
  serial_t: 0..SERIALS-1;
  kind_t: enum {ACTIVE, RESET, DATA};
  link_t: enum {LINK_ACTIVE, LINK_RETRAIN, LINK_RESET};

  -- Only the kind travels on the wire. The ghost fields name the ACTIVE
  -- message that the flit belongs to: an ACTIVE carries its own serial, a
  -- RESET the serial of the ACTIVE it withdraws, and a data flit the serials
  -- of its sender's session. A data flit is live when both ends were Active
  -- in its session as it left, and only the receiver's own disable may then
  -- drop it.
  flit_t: record
    kind: kind_t;
    serial: serial_t;
    far: serial_t;
    live: boolean;
  end;

  stream_t: record
    count: 0..STREAM_CAP;
    slot: array [0..STREAM_CAP-1] of flit_t;
  end;

  -- sent: our ACTIVE of this session has been granted
  -- got: the far end's ACTIVE has been received and not withdrawn
  -- reset_owed: a RESET must be granted before anything else
  end_state_t: record
    enable: boolean;
    sent: boolean;
    got: boolean;
    reset_owed: boolean;

    -- ghost
    my_serial: serial_t;
    far_serial: serial_t;
    withdrawn: serial_t;
    last_far: serial_t;
    next_serial: serial_t;
  end;

var
  arb: array [end_t] of end_state_t;
  stream: array [end_t] of stream_t;
  link: link_t;
  toggles: 0..TOGGLES;
  link_resets: 0..LINK_RESETS;
  retrains: 0..RETRAINS;
  data_flits: 0..DATA_FLITS;
  frozen: boolean;

-- stream
procedure push(var s: stream_t; f: flit_t);
begin
  assert s.count < STREAM_CAP "push into a full stream";
  s.slot[s.count] := f;
  s.count := s.count + 1;
end;

procedure pop(var s: stream_t);
begin
  for i := 0 to STREAM_CAP-1 do
    if i + 1 < s.count then
      s.slot[i] := s.slot[i+1];
    end;
  end;
  s.count := s.count - 1;
  undefine s.slot[s.count];
end;

procedure flush(var s: stream_t);
begin
  s.count := 0;
  undefine s.slot;
end;

function messages_in(s: stream_t): boolean;
begin
  for i := 0 to STREAM_CAP-1 do
    if i < s.count then
      if s.slot[i].kind != DATA then
        return true;
      end;
    end;
  end;
  return false;
end;

-- virtual link state
function active(e: end_t): boolean;
begin
  return arb[e].sent & arb[e].got;
end;

function same_session(): boolean;
begin
  return active(0) & active(1)
         & arb[0].my_serial = arb[1].far_serial
         & arb[1].my_serial = arb[0].far_serial;
end;

function active_owed(e: end_t): boolean;
begin
  return arb[e].enable & !arb[e].sent;
end;

procedure clear_sent(var a: end_state_t);
begin
  a.sent := false;
  undefine a.my_serial;
end;

procedure clear_got(var a: end_state_t);
begin
  a.got := false;
  undefine a.far_serial;
end;

procedure reset_end(var a: end_state_t);
begin
  clear_sent(a);
  clear_got(a);
  a.reset_owed := false;
  undefine a.withdrawn;
  undefine a.last_far;
end;

-- Our ACTIVE is withdrawn with a RESET only once the far ACTIVE has reached
-- us. A waiting end that is disabled keeps its ACTIVE standing and ends the
-- session as soon as the far ACTIVE arrives, because a RESET sent earlier
-- could cross a far ACTIVE that the far end has already paired with ours.
procedure end_session(e: end_t);
begin
  alias a: arb[e] do

  for i := 0 to STREAM_CAP-1 do
    if i < stream[1-e].count then
      stream[1-e].slot[i].live := false;
    end;
  end;
  a.reset_owed := true;
  a.withdrawn := a.my_serial;
  clear_sent(a);
  clear_got(a);

  end;
end;

procedure disable(e: end_t);
begin
  alias a: arb[e] do

  cover "ACTIVE withdrawn before its grant" !a.sent & !a.reset_owed & link = LINK_ACTIVE;
  cover "waiting end disabled" a.sent & !a.got;
  if active(e) then
    cover "disable with a far RESET in flight" messages_in(stream[1-e]);
    end_session(e);
  end;
  a.enable := false;

  end;
end;

-- receive side
procedure receive(e: end_t; f: flit_t);
begin
  alias a: arb[e] do

  switch f.kind
  case ACTIVE:
    if a.got then
      error "duplicate ACTIVE";
    end;
    cover "far ACTIVE arrives first" !a.sent;
    cover "far ACTIVE arrives while disabled" !a.enable;
    cover "far ACTIVE arrives while our RESET waits" a.reset_owed;
    cover "far ACTIVE arrives during Retrain" link = LINK_RETRAIN;
    a.got := true;
    a.far_serial := f.serial;
    a.last_far := f.serial;
    if a.sent & !a.enable then
      cover "far ACTIVE reaches a disabled waiting end" true;
      end_session(e);
    end;

  case RESET:
    if isundefined(a.last_far) then
      error "RESET before any far ACTIVE";
    end;
    assert f.serial = a.last_far "RESET withdraws another ACTIVE";
    if a.got & !a.sent then
      error "RESET reaches a remembered ACTIVE";
    elsif a.got then
      cover "RESET ends an Active session" true;
      cover "RESET ends a session during Retrain" link = LINK_RETRAIN;
      clear_sent(a);
      clear_got(a);
    else
      -- We dropped the withdrawn ACTIVE ourselves when we ended the session,
      -- so the two RESETs crossed.
      cover "crossing RESET while waiting" a.sent;
      cover "crossing RESET while our RESET waits" a.reset_owed;
      cover "crossing RESET while disabled" !a.enable & !a.reset_owed;
    end;

  case DATA:
    if active(e) then
      assert f.serial = a.far_serial & f.far = a.my_serial "old-session flit accepted";
      cover "data flit accepted" true;
      cover "data flit accepted during Retrain" link = LINK_RETRAIN;
    else
      assert !f.live "live flit dropped";
      if a.sent then
        assert f.far != a.my_serial "flit of our standing session dropped";
      end;
      cover "data flit dropped in Reset" !a.sent;
      cover "data flit dropped before the far ACTIVE" a.sent;
    end;
  end;

  end;
end;

-- arbiter of each end
ruleset e: end_t do
  alias a: arb[e] do

  rule "grant RESET"
    link = LINK_ACTIVE & a.reset_owed & stream[e].count < STREAM_CAP
  ==>
  var
    f: flit_t;
  begin
    cover "RESET and ACTIVE owed together" active_owed(e);
    cover "both ends owe a RESET" arb[1-e].reset_owed;
    undefine f;
    f.kind := RESET;
    f.serial := a.withdrawn;
    push(stream[e], f);
    a.reset_owed := false;
    undefine a.withdrawn;
  end;

  rule "grant ACTIVE"
    link = LINK_ACTIVE & !a.reset_owed & active_owed(e) & stream[e].count < STREAM_CAP
  ==>
  var
    f: flit_t;
  begin
    assert a.next_serial < SERIALS - 1 "too few serials";
    cover "ACTIVE makes the end Active" a.got;
    undefine f;
    f.kind := ACTIVE;
    f.serial := a.next_serial;
    push(stream[e], f);
    a.sent := true;
    a.my_serial := a.next_serial;
    a.next_serial := a.next_serial + 1;
  end;

  rule "send data flit"
    link = LINK_ACTIVE & active(e) & data_flits > 0 & stream[e].count < STREAM_CAP
  ==>
  var
    f: flit_t;
  begin
    f.kind := DATA;
    f.serial := a.my_serial;
    f.far := a.far_serial;
    f.live := same_session();
    cover "data flit sent to a far end in another session" !f.live;
    push(stream[e], f);
    data_flits := data_flits - 1;
  end;

  rule "receive"
    (link = LINK_ACTIVE | link = LINK_RETRAIN) & stream[1-e].count > 0
  ==>
  var
    f: flit_t;
  begin
    f := stream[1-e].slot[0];
    pop(stream[1-e]);
    receive(e, f);
  end;

  rule "enable"
    !frozen & toggles > 0 & !a.enable
  ==>
  begin
    cover "enable while our ACTIVE still stands" a.sent;
    cover "enable while our RESET waits" a.reset_owed;
    cover "enable with a far ACTIVE remembered" a.got;
    a.enable := true;
    toggles := toggles - 1;
  end;

  rule "disable"
    !frozen & toggles > 0 & a.enable
  ==>
  begin
    cover "both ends disable an Active session" active(e) & arb[1-e].reset_owed & !arb[1-e].enable;
    disable(e);
    toggles := toggles - 1;
  end;

  end;
end;

-- adapter link state
rule "link reset"
  !frozen & link_resets > 0 & link != LINK_RESET
==>
begin
  cover "link reset with a message in flight" messages_in(stream[0]) | messages_in(stream[1]);
  cover "link reset while a RESET is owed" arb[0].reset_owed | arb[1].reset_owed;
  link := LINK_RESET;
  link_resets := link_resets - 1;
  for e: end_t do
    flush(stream[e]);
    reset_end(arb[e]);
  end;
end;

rule "retrain"
  !frozen & retrains > 0 & link = LINK_ACTIVE
==>
begin
  cover "retrain with a message in flight" messages_in(stream[0]) | messages_in(stream[1]);
  link := LINK_RETRAIN;
  retrains := retrains - 1;
end;

rule "link returns to Active"
  link != LINK_ACTIVE
==>
begin
  link := LINK_ACTIVE;
end;

-- From here on the ends keep their enables and the link only recovers, so
-- the liveness property is checked with a quiet environment.
rule "environment stops"
  !frozen
==>
begin
  frozen := true;
end;

startstate
begin
  link := LINK_ACTIVE;
  toggles := TOGGLES;
  link_resets := LINK_RESETS;
  retrains := RETRAINS;
  data_flits := DATA_FLITS;
  frozen := false;
  for e: end_t do
    flush(stream[e]);
    reset_end(arb[e]);
    arb[e].enable := true;
    arb[e].next_serial := 0;
  end;
end;

-- properties
invariant "agreement once the messages are drained"
  (active(0) & active(1) & !messages_in(stream[0]) & !messages_in(stream[1]))
  -> same_session();

invariant "an Active end is enabled and owes nothing"
  forall e: end_t do
    active(e) -> (arb[e].enable & !arb[e].reset_owed)
  end;

invariant "a RESET is owed only with our ACTIVE withdrawn"
  forall e: end_t do
    arb[e].reset_owed -> !arb[e].sent
  end;

liveness "both ends Active in one session when both stay enabled"
  !(arb[0].enable & arb[1].enable) | (link = LINK_ACTIVE & same_session());
