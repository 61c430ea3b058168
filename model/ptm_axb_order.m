-- Transaction ordering of the PCIe-to-AXI bridge, both directions at once.
--
-- One bridge (side A) and an abstract link partner (side B). The bridge's
-- AXI slave port is driven by one local master M, its AXI master port writes
-- and reads memory A. The partner is an in-order completer of memory B and
-- a requester that writes and reads memory A through the bridge. Each side
-- has a ghost memory: cells A0 and A1 (inbound windows 0 and 1), AF (a flag
-- that M writes locally), B0 (behind the outbound window) and BF (a flag that
-- the partner writes locally). A write is known by its index; a flag write
-- carries the count of the writer's earlier writes (its knowledge), and a
-- reader that sees the flag must see all of them.

const
  OB_W: 2;          -- outbound posted writes (M to B0)
  OB_R: 3;          -- outbound reads (M to B0 or BF)
  OBR_SLOTS: 2;     -- outbound reads between AR and R
  TAGS: 2;
  OB_SPACE: 2;      -- outbound completion buffer, in reads
  IB_W: 2;          -- inbound posted writes (partner to A0 or A1)
  IB_R: 1;          -- inbound reads (partner to A0, A1 or AF)
  IBP_CAP: 1;       -- inbound posted queue (PH credits)
  IBNP_CAP: 1;      -- inbound NP queue (NPH credits)
  CPLBUF: 1;        -- inbound completion data buffer, in reads
  TXCAP: 1;         -- partner's receive credits per class
  LINK_DOWNS: 1;
  TIMEOUTS: 1;
  OPS: 4;           -- requests and flag writes per run, both agents together
  OUT_CAP: 3;       -- 3 * TXCAP
  IN_CAP: 5;        -- IBP_CAP + IBNP_CAP + OB_R
  CR_MAX: 4;        -- room for a broken credit count to show

type
  tag_t: 0..TAGS-1;
  rid_t: 0..OB_R-1;
  obw_i: 0..OB_W-1;
  ibw_i: 0..IB_W-1;
  ibr_i: 0..IB_R-1;
  idx_t: 0..3;
  win_t: 0..1;
  cell_t: enum {A0, A1, AF, B0, BF};
  class_t: enum {CP, CNP, CCPL};
  kind_t: enum {MWR, MRD, CPL};

  -- Outbound (to partner): MWr idx = obw index; MRd rid, tag, ro, cell and
  -- ghost pbefore; Cpl idx = ibr index. Inbound (from partner): MWr idx =
  -- ibw index; MRd idx = ibr index; CplD rid, tag, ro and ghost know.
  tlp_t: record
    kind: kind_t;
    idx: idx_t;
    rid: rid_t;
    tag: tag_t;
    ro: boolean;
    cell: cell_t;
    pbefore: 0..OB_W;
    know: 0..IB_W;
  end;

  link_t: record
    count: 0..IN_CAP;
    slot: array [0..IN_CAP-1] of tlp_t;
  end;

  ow_t: enum {OW_NONE, OW_PQ, OW_LINK, OW_DONE, OW_LOST, OW_REFUSED};

  -- outbound read, in AR order
  or_t: enum {OR_NPQ, OR_SENT, OR_FILLED, OR_ERR};
  obr_t: record
    st: or_t;
    rid: rid_t;
    tag: tag_t;
    ro: boolean;
    cell: cell_t;
    pbefore: 0..OB_W;   -- P queued before the MRd
    ibseq: 0..IB_W;     -- inbound posted sequence at the completion's arrival
    know: 0..IB_W;      -- ghost: writes the data's flag knows of
    space: boolean;     -- completion space reserved
  end;

  tagst_t: enum {T_FREE, T_OUT, T_QUAR};

  iw_t: enum {IW_NONE, IW_LINK, IW_Q, IW_STALE, IW_AXI, IW_COMMIT, IW_DONE, IW_LOST};
  ibw_t: record
    st: iw_t;
    win: win_t;
  end;

  ir_t: enum {IR_NONE, IR_LINK, IR_Q, IR_STALE, IR_AR, IR_CPLQ, IR_CPLLINK, IR_DONE, IR_LOST};
  ibr_t: record
    st: ir_t;
    cell: cell_t;
    ro: boolean;
    seq: 0..IB_W;       -- posted writes that arrived before the MRd
    pbefore: 0..OB_W;   -- outbound P queued before the CplD
    know: 0..OB_W;      -- ghost: writes the data's flag knows of
    orphan: boolean;    -- started on AXI before a link down
  end;

  pend_t: record
    valid: boolean;
    tag: tag_t;
    ro: boolean;
    know: 0..IB_W;
  end;

var
  link_up: boolean;
  link_downs: 0..LINK_DOWNS;
  timeouts: 0..TIMEOUTS;
  ops: 0..OPS;

  -- outbound
  obw: array [obw_i] of ow_t;
  obw_n: 0..OB_W;
  obr: array [0..OBR_SLOTS-1] of obr_t;
  obr_n: 0..OBR_SLOTS;
  obr_next: 0..OB_R;
  ob_space: 0..OB_SPACE;
  tags: array [tag_t] of tagst_t;
  tag_rid: array [tag_t] of rid_t;
  freeq: array [0..TAGS-1] of tag_t;
  free_n: 0..TAGS;
  tx_cr: array [class_t] of 0..TXCAP;
  rr_last: class_t;
  outl: link_t;

  -- inbound
  inl: link_t;
  ibw: array [ibw_i] of ibw_t;
  ibw_n: 0..IB_W;
  last_win: win_t;
  ibr: array [ibr_i] of ibr_t;
  ibr_n: 0..IB_R;
  pcr_p: 0..CR_MAX;
  pcr_np: 0..CR_MAX;
  owed_p: 0..CR_MAX;
  owed_np: 0..CR_MAX;

  -- partner
  pend: array [rid_t] of pend_t;

  -- local flags
  kAF: 0..OB_W;
  kBF: 0..IB_W;

----------------------------------------------------------------------------
-- helpers

procedure push(var l: link_t; t: tlp_t; cap: 0..IN_CAP);
begin
  assert l.count < cap "push into a full link";
  l.slot[l.count] := t;
  l.count := l.count + 1;
end;

procedure pop(var l: link_t);
begin
  for i := 0 to IN_CAP-1 do
    if i + 1 < l.count then
      l.slot[i] := l.slot[i+1];
    end;
  end;
  l.count := l.count - 1;
  undefine l.slot[l.count];
end;

procedure flush(var l: link_t);
begin
  l.count := 0;
  undefine l.slot;
end;

function in_link(l: link_t; k: kind_t): 0..IN_CAP;
var n: 0..IN_CAP;
begin
  n := 0;
  for i := 0 to IN_CAP-1 do
    if i < l.count then
      if l.slot[i].kind = k then n := n + 1; end;
    end;
  end;
  return n;
end;

-- an outbound write no longer needs to be waited for
function ow_gone(s: ow_t): boolean;
begin
  return s = OW_DONE | s = OW_LOST | s = OW_REFUSED;
end;

-- every outbound P queued before count n has left tx_arb
function p_left(n: 0..OB_W): boolean;
begin
  for j := 0 to OB_W-1 do
    if j < n & obw[j] = OW_PQ then return false; end;
  end;
  return true;
end;

-- every outbound write before n is committed at the partner (or lost)
function ob_seen(n: 0..OB_W): boolean;
begin
  for j := 0 to OB_W-1 do
    if j < n & !ow_gone(obw[j]) then return false; end;
  end;
  return true;
end;

-- posted_done has reached n: every inbound write before n has its B
-- (writes lost at link down count as done)
function posted_done(n: 0..IB_W): boolean;
begin
  for j := 0 to IB_W-1 do
    if j < n & !(ibw[j].st = IW_DONE | ibw[j].st = IW_LOST) then return false; end;
  end;
  return true;
end;

-- every inbound write before n is committed in memory A (or lost)
function ib_seen(n: 0..IB_W): boolean;
begin
  for j := 0 to IB_W-1 do
    if j < n & !(ibw[j].st = IW_COMMIT | ibw[j].st = IW_DONE | ibw[j].st = IW_LOST) then
      return false;
    end;
  end;
  return true;
end;

-- inbound posted writes that have arrived (the posted sequence number)
function ib_arrived(): 0..IB_W;
var n: 0..IB_W;
begin
  n := 0;
  for j := 0 to IB_W-1 do
    if !(ibw[j].st = IW_NONE | ibw[j].st = IW_LINK) then n := n + 1; end;
  end;
  return n;
end;

function ibw_count(s: iw_t): 0..IB_W;
var n: 0..IB_W;
begin
  n := 0;
  for j := 0 to IB_W-1 do
    if ibw[j].st = s then n := n + 1; end;
  end;
  return n;
end;

function ibr_count(s: ir_t): 0..IB_R;
var n: 0..IB_R;
begin
  n := 0;
  for j := 0 to IB_R-1 do
    if ibr[j].st = s then n := n + 1; end;
  end;
  return n;
end;

procedure free_tag(t: tag_t);
begin
  assert free_n < TAGS "free list overflow";
  freeq[free_n] := t;
  free_n := free_n + 1;
  tags[t] := T_FREE;
  undefine tag_rid[t];
end;

-- heads of the transmit classes
function p_head_ok(): boolean;
begin
  return exists j: obw_i do obw[j] = OW_PQ end;
end;

function np_head(): 0..OBR_SLOTS;    -- OBR_SLOTS means none
begin
  for i := 0 to OBR_SLOTS-1 do
    if i < obr_n & obr[i].st = OR_NPQ then return i; end;
  end;
  return OBR_SLOTS;
end;

function cpl_head(): 0..IB_R;         -- IB_R means none
begin
  for j := 0 to IB_R-1 do
    if ibr[j].st = IR_CPLQ then return j; end;
  end;
  return IB_R;
end;

-- an NP entry leaves only after the P queued before it; RO is ignored
function np_ok(): boolean;
var i: 0..OBR_SLOTS;
begin
  i := np_head();
  if i = OBR_SLOTS then return false; end;
  return p_left(obr[i].pbefore);
end;

-- a Cpl entry leaves after the P queued before it, unless RO
function cpl_ok(): boolean;
var j: 0..IB_R;
begin
  j := cpl_head();
  if j = IB_R then return false; end;
  return ibr[j].ro | p_left(ibr[j].pbefore);
end;

function eligible(c: class_t): boolean;
begin
  if tx_cr[c] = 0 | outl.count >= OUT_CAP then return false; end;
  switch c
  case CP: return p_head_ok();
  case CNP: return np_ok();
  case CCPL: return cpl_ok();
  end;
end;

function next_class(c: class_t): class_t;
begin
  switch c
  case CP: return CNP;
  case CNP: return CCPL;
  case CCPL: return CP;
  end;
end;

function tl_rx_buffers_empty(): boolean;
begin
  return ibw_count(IW_Q) = 0 & ibw_count(IW_STALE) = 0
         & ibr_count(IR_Q) = 0 & ibr_count(IR_STALE) = 0;
end;

function finished(): boolean;
begin
  return link_up & obr_n = 0 & outl.count = 0 & inl.count = 0
         & (forall j: obw_i do obw[j] != OW_PQ & obw[j] != OW_LINK end)
         & (forall j: ibw_i do ibw[j].st = IW_NONE | ibw[j].st = IW_DONE | ibw[j].st = IW_LOST end)
         & (forall j: ibr_i do ibr[j].st = IR_NONE | ibr[j].st = IR_DONE | ibr[j].st = IR_LOST end)
         & (forall r: rid_t do !pend[r].valid end)
         & (forall t: tag_t do tags[t] = T_FREE end)
         & owed_p = 0 & owed_np = 0;
end;

----------------------------------------------------------------------------
-- local master M on side A

rule "M writes (B when the MWr is queued in P)"
  ops > 0 & obw_n < OB_W
==>
begin
  ops := ops - 1;
  if link_up then
    cover "write queued while P has no credit" tx_cr[CP] = 0;
    obw[obw_n] := OW_PQ;
  else
    cover "write refused while the link is down" true;
    obw[obw_n] := OW_REFUSED;
  end;
  obw_n := obw_n + 1;
end;

-- The window's RO attribute: set for B0's window, clear for BF's.
ruleset c: cell_t do
  rule "M reads"
    ops > 0 & (c = B0 | c = BF) & obr_next < OB_R & obr_n < OBR_SLOTS
    & (!link_up | (free_n > 0 & ob_space < OB_SPACE))
  ==>
  var r: obr_t;
  begin
    undefine r;
    ops := ops - 1;
    r.rid := obr_next;
    r.ro := (c = B0);
    r.cell := c;
    if link_up then
      r.st := OR_NPQ;
      r.tag := freeq[0];
      for i := 0 to TAGS-2 do
        if i + 1 < free_n then freeq[i] := freeq[i+1]; end;
      end;
      free_n := free_n - 1;
      undefine freeq[free_n];
      assert tags[r.tag] = T_FREE "a tag on the free list is in use";
      tags[r.tag] := T_OUT;
      tag_rid[r.tag] := r.rid;
      r.pbefore := obw_n;
      r.space := true;
      ob_space := ob_space + 1;
      cover "read of B0 after an unsent write" c = B0 & !p_left(obw_n);
      cover "read with RO behind an unsent write" c = B0 & !p_left(obw_n);
    else
      r.st := OR_ERR;
      r.space := false;
    end;
    obr[obr_n] := r;
    obr_n := obr_n + 1;
    obr_next := obr_next + 1;
  end;
end;

rule "M writes flag AF locally"
  ops > 0 & isundefined(kAF)
==>
begin
  ops := ops - 1;
  cover "flag AF written after an unsent write" !p_left(obw_n);
  kAF := obw_n;
end;

-- R in AR order
rule "s_axi R"
  obr_n > 0
  & (obr[0].st = OR_ERR
     | (obr[0].st = OR_FILLED & (obr[0].ro | posted_done(obr[0].ibseq))))
==>
begin
  alias r: obr[0] do
  if r.st = OR_FILLED then
    if !r.ro then
      assert ib_seen(r.ibseq) "completion data passes an earlier inbound posted write";
      if !isundefined(r.know) then
        assert ib_seen(r.know) "reader of flag BF misses a write ordered before it";
        cover "flag BF seen, data in A checked" r.know > 0;
      end;
      cover "completion released after posted_done caught up" r.ibseq > 0;
    else
      cover "RO completion returned before posted_done" !posted_done(r.ibseq);
    end;
  else
    cover "read answered SLVERR" true;
  end;
  if r.space then
    ob_space := ob_space - 1;
  end;
  end;
  for i := 0 to OBR_SLOTS-2 do
    if i + 1 < obr_n then obr[i] := obr[i+1]; end;
  end;
  obr_n := obr_n - 1;
  undefine obr[obr_n];
end;

----------------------------------------------------------------------------
-- tx_arb: round robin among eligible classes with credits

rule "tx_arb sends"
  link_up & (eligible(CP) | eligible(CNP) | eligible(CCPL))
==>
var c: class_t; t: tlp_t; i: 0..OBR_SLOTS; j: 0..IB_R; w: 0..OB_W;
begin
  c := next_class(rr_last);
  while !eligible(c) do c := next_class(c); end;
  rr_last := c;
  tx_cr[c] := tx_cr[c] - 1;
  undefine t;
  switch c
  case CP:
    w := OB_W;
    for k := 0 to OB_W-1 do
      if w = OB_W & obw[k] = OW_PQ then w := k; end;
    end;
    t.kind := MWR;
    t.idx := w;
    obw[w] := OW_LINK;
    cover "P sent while Cpl waits for it" cpl_head() != IB_R & !cpl_ok();
  case CNP:
    i := np_head();
    cover "NP with RO sent after waiting for P" obr[i].ro & obr[i].pbefore > 0;
    t.kind := MRD;
    t.rid := obr[i].rid;
    t.tag := obr[i].tag;
    t.ro := obr[i].ro;
    t.cell := obr[i].cell;
    t.pbefore := obr[i].pbefore;
    obr[i].st := OR_SENT;
  case CCPL:
    j := cpl_head();
    cover "RO Cpl passes a queued P" ibr[j].ro & !p_left(ibr[j].pbefore);
    cover "Cpl passes a queued NP" np_head() != OBR_SLOTS;
    cover "Cpl sent while P has no credit" tx_cr[CP] = 0 & p_head_ok();
    t.kind := CPL;
    t.idx := j;
    ibr[j].st := IR_CPLLINK;
  end;
  push(outl, t, OUT_CAP);
end;

----------------------------------------------------------------------------
-- partner: receives our TLPs in order and returns their credits

rule "partner receives"
  link_up & outl.count > 0
==>
var t: tlp_t;
begin
  t := outl.slot[0];
  pop(outl);
  switch t.kind
  case MWR:
    assert obw[t.idx] = OW_LINK "an MWr arrives twice";
    obw[t.idx] := OW_DONE;
    tx_cr[CP] := tx_cr[CP] + 1;
  case MRD:
    assert ob_seen(t.pbefore) "an outbound read passes an earlier posted write";
    assert !pend[t.rid].valid "an MRd arrives twice";
    pend[t.rid].valid := true;
    pend[t.rid].tag := t.tag;
    pend[t.rid].ro := t.ro;
    if t.cell = BF & !isundefined(kBF) then
      pend[t.rid].know := kBF;
    end;
    tx_cr[CNP] := tx_cr[CNP] + 1;
  case CPL:
    alias r: ibr[t.idx] do
    assert r.st = IR_CPLLINK "a completion the partner does not expect";
    if !r.ro then
      assert ob_seen(r.pbefore) "a completion passes an earlier outbound posted write";
      if !isundefined(r.know) then
        assert ob_seen(r.know) "reader of flag AF misses a write ordered before it";
        cover "flag AF seen, data in B checked" r.know > 0;
      end;
    end;
    r.st := IR_DONE;
    undefine r.cell; undefine r.ro; undefine r.seq; undefine r.pbefore;
    undefine r.know; undefine r.orphan;
    end;
    tx_cr[CCPL] := tx_cr[CCPL] + 1;
  end;
end;

ruleset w: win_t do
  rule "partner sends MWr"
    ops > 0 & link_up & ibw_n < IB_W & pcr_p > 0 & inl.count < IN_CAP
  ==>
  var t: tlp_t;
  begin
    ops := ops - 1;
    undefine t;
    t.kind := MWR;
    t.idx := ibw_n;
    ibw[ibw_n].st := IW_LINK;
    ibw[ibw_n].win := w;
    ibw_n := ibw_n + 1;
    pcr_p := pcr_p - 1;
    push(inl, t, IN_CAP);
  end;
end;

-- The partner sets RO on its reads of A0 and A1, not on those of AF.
ruleset c: cell_t do
  rule "partner sends MRd"
    ops > 0 & (c = A0 | c = A1 | c = AF) & link_up & ibr_n < IB_R & pcr_np > 0 & inl.count < IN_CAP
  ==>
  var t: tlp_t;
  begin
    ops := ops - 1;
    undefine t;
    t.kind := MRD;
    t.idx := ibr_n;
    ibr[ibr_n].st := IR_LINK;
    ibr[ibr_n].cell := c;
    ibr[ibr_n].ro := (c != AF);
    ibr[ibr_n].seq := ibw_n;
    ibr[ibr_n].orphan := false;
    ibr_n := ibr_n + 1;
    pcr_np := pcr_np - 1;
    push(inl, t, IN_CAP);
  end;
end;

-- completions of different tags in any order
ruleset r: rid_t do
  rule "partner sends CplD"
    link_up & pend[r].valid & inl.count < IN_CAP
  ==>
  var t: tlp_t;
  begin
    undefine t;
    t.kind := CPL;
    t.rid := r;
    t.tag := pend[r].tag;
    t.ro := pend[r].ro;
    if !isundefined(pend[r].know) then t.know := pend[r].know; end;
    push(inl, t, IN_CAP);
    undefine pend[r];
    pend[r].valid := false;
  end;
end;

rule "partner writes flag BF locally"
  ops > 0 & isundefined(kBF)
==>
begin
  ops := ops - 1;
  kBF := ibw_n;
end;

rule "bridge returns a PH credit"
  link_up & owed_p > 0
==>
begin
  owed_p := owed_p - 1;
  pcr_p := pcr_p + 1;
end;

rule "bridge returns an NPH credit"
  link_up & owed_np > 0
==>
begin
  owed_np := owed_np - 1;
  pcr_np := pcr_np + 1;
end;

----------------------------------------------------------------------------
-- rx_parse and cpl_rx: the bridge receives in order

rule "bridge receives"
  link_up & inl.count > 0
==>
var t: tlp_t; i: 0..OBR_SLOTS;
begin
  t := inl.slot[0];
  pop(inl);
  switch t.kind
  case MWR:
    assert ibw_count(IW_Q) < IBP_CAP "receiver overflow: posted";
    assert ibw[t.idx].st = IW_LINK "an inbound MWr arrives twice";
    ibw[t.idx].st := IW_Q;
  case MRD:
    assert ibr_count(IR_Q) < IBNP_CAP "receiver overflow: non-posted";
    assert ibr[t.idx].st = IR_LINK "an inbound MRd arrives twice";
    ibr[t.idx].st := IR_Q;
  case CPL:
    if tags[t.tag] = T_OUT then
      assert tag_rid[t.tag] = t.rid "a timed-out tag fills a new request";
      i := OBR_SLOTS;
      for k := 0 to OBR_SLOTS-1 do
        if i = OBR_SLOTS & k < obr_n then
          if obr[k].st = OR_SENT & obr[k].rid = t.rid then i := k; end;
        end;
      end;
      assert i < OBR_SLOTS "a completion for an outstanding tag has no request";
      obr[i].st := OR_FILLED;
      obr[i].ibseq := ib_arrived();
      if !isundefined(t.know) then obr[i].know := t.know; end;
      undefine obr[i].tag;
      cover "completion arrives behind an unfinished inbound write" !posted_done(ib_arrived());
      free_tag(t.tag);
    else
      cover "late completion for a quarantined tag dropped" tags[t.tag] = T_QUAR;
      assert tags[t.tag] = T_QUAR "a completion for a free tag";
    end;
  end;
end;

rule "completion timeout"
  timeouts > 0 & exists i: 0..OBR_SLOTS-1 do i < obr_n & obr[i].st = OR_SENT end
==>
var i: 0..OBR_SLOTS;
begin
  -- the oldest sent request times out first
  i := OBR_SLOTS;
  for k := 0 to OBR_SLOTS-1 do
    if i = OBR_SLOTS & k < obr_n then
      if obr[k].st = OR_SENT then i := k; end;
    end;
  end;
  timeouts := timeouts - 1;
  tags[obr[i].tag] := T_QUAR;
  obr[i].st := OR_ERR;
  undefine obr[i].tag;
end;

-- The late completion, if any, arrives within one more timeout period, so
-- the quarantine ends only when none is left in flight.
ruleset t: tag_t do
  rule "quarantine ends"
    tags[t] = T_QUAR & !pend[tag_rid[t]].valid
    & !(exists i: 0..IN_CAP-1 do i < inl.count & inl.slot[i].kind = CPL & inl.slot[i].rid = tag_rid[t] end)
    & !(exists i: 0..IN_CAP-1 do i < outl.count & outl.slot[i].kind = MRD & outl.slot[i].rid = tag_rid[t] end)
  ==>
  begin
    free_tag(t);
  end;
end;

----------------------------------------------------------------------------
-- ib_write: AW/W in order; a write to another window than the last one
-- waits until every earlier write is done

function ibw_head(): 0..IB_W;          -- IB_W means none
begin
  for j := 0 to IB_W-1 do
    if ibw[j].st = IW_Q then return j; end;
  end;
  return IB_W;
end;

function aw_ok(): boolean;
var j: 0..IB_W;
begin
  j := ibw_head();
  if j = IB_W then return false; end;
  return isundefined(last_win) | ibw[j].win = last_win | posted_done(j);
end;

rule "m_axi AW/W"
  aw_ok()
==>
var j: 0..IB_W;
begin
  j := ibw_head();
  cover "write to the other window after the last one is done"
    !isundefined(last_win) & ibw[j].win != last_win;
  cover "write to the same window streams" ibw_count(IW_AXI) > 0;
  ibw[j].st := IW_AXI;
  last_win := ibw[j].win;
  owed_p := owed_p + 1;
end;

-- the fabric commits same-ID writes to different windows in any order
ruleset j: ibw_i do
  rule "fabric commits a write"
    ibw[j].st = IW_AXI
    & !(exists k: ibw_i do k < j & ibw[k].st = IW_AXI & ibw[k].win = ibw[j].win end)
  ==>
  begin
    ibw[j].st := IW_COMMIT;
  end;
end;

-- B in order, delayed arbitrarily
rule "m_axi B"
  exists j: ibw_i do ibw[j].st = IW_COMMIT & posted_done(j) end
==>
begin
  for j := 0 to IB_W-1 do
    if ibw[j].st = IW_COMMIT & posted_done(j) then
      ibw[j].st := IW_DONE;
    end;
  end;
end;

-- a TLP not started before the link went down leaves the queue
ruleset j: ibw_i do
  rule "discard a stale posted write"
    ibw[j].st = IW_STALE
  ==>
  begin
    ibw[j].st := IW_LOST;
  end;
end;

----------------------------------------------------------------------------
-- ib_read: the ordering gate, AR, R and CplD formation

function ibr_head(): 0..IB_R;          -- IB_R means none
begin
  for j := 0 to IB_R-1 do
    if ibr[j].st = IR_Q then return j; end;
  end;
  return IB_R;
end;

-- RO is ignored by the gate
function ar_ok(): boolean;
var j: 0..IB_R;
begin
  j := ibr_head();
  if j = IB_R then return false; end;
  return ibr_count(IR_AR) + ibr_count(IR_CPLQ) < CPLBUF & posted_done(ibr[j].seq);
end;

rule "m_axi AR"
  ar_ok()
==>
var j: 0..IB_R;
begin
  j := ibr_head();
  cover "read gated by posted_done" ibr[j].seq > 0;
  cover "read with RO after a posted write" ibr[j].ro & ibr[j].seq > 0;
  ibr[j].st := IR_AR;
  owed_np := owed_np + 1;
end;

ruleset j: ibr_i do
  rule "m_axi R and CplD formation"
    ibr[j].st = IR_AR
  ==>
  begin
    alias r: ibr[j] do
    assert ib_seen(r.seq) "an inbound read passes an earlier posted write";
    if r.orphan then
      cover "completion of a read started before link down discarded" true;
      r.st := IR_LOST;
      undefine r.cell; undefine r.ro; undefine r.seq; undefine r.orphan;
    else
      if r.cell = AF & !isundefined(kAF) then
        r.know := kAF;
      end;
      r.pbefore := obw_n;
      r.st := IR_CPLQ;
    end;
    end;
  end;
end;

ruleset j: ibr_i do
  rule "discard a stale read"
    ibr[j].st = IR_STALE
  ==>
  begin
    alias r: ibr[j] do
    r.st := IR_LOST;
    undefine r.cell; undefine r.ro; undefine r.seq; undefine r.orphan;
    end;
  end;
end;

----------------------------------------------------------------------------
-- link down and up

rule "link down"
  link_up & link_downs > 0
==>
begin
  cover "link down with an inbound write on AXI" ibw_count(IW_AXI) > 0;
  cover "link down with an inbound write queued" ibw_count(IW_Q) > 0;
  link_downs := link_downs - 1;
  link_up := false;

  -- outbound: unsent TLPs are discarded, outstanding tags end with SLVERR
  for j := 0 to OB_W-1 do
    if obw[j] = OW_PQ | obw[j] = OW_LINK then obw[j] := OW_LOST; end;
  end;
  for i := 0 to OBR_SLOTS-1 do
    if i < obr_n then
      if obr[i].st = OR_NPQ | obr[i].st = OR_SENT then
        obr[i].st := OR_ERR;
        undefine obr[i].tag;
      end;
    end;
  end;
  for t := 0 to TAGS-1 do
    if tags[t] != T_FREE then free_tag(t); end;
  end;
  for r := 0 to OB_R-1 do
    undefine pend[r];
    pend[r].valid := false;
  end;

  -- inbound: not started is discarded, started finishes without completion
  for j := 0 to IB_W-1 do
    if ibw[j].st = IW_LINK then ibw[j].st := IW_LOST; end;
    if ibw[j].st = IW_Q then ibw[j].st := IW_STALE; end;
  end;
  for j := 0 to IB_R-1 do
    alias r: ibr[j] do
    if r.st = IR_Q then r.st := IR_STALE; end;
    if r.st = IR_AR then r.orphan := true; end;
    if r.st = IR_LINK | r.st = IR_CPLQ | r.st = IR_CPLLINK then
      r.st := IR_LOST;
      undefine r.cell; undefine r.ro; undefine r.seq; undefine r.pbefore;
      undefine r.know; undefine r.orphan;
    end;
    end;
  end;
  flush(outl);
  flush(inl);

  -- old-session credits are never returned
  for c: class_t do tx_cr[c] := 0; end;
  pcr_p := 0;
  pcr_np := 0;
  owed_p := 0;
  owed_np := 0;
end;

-- the partner finishes flow-control init only once tl_rx_buffers_empty is high
rule "link up"
  !link_up & tl_rx_buffers_empty()
==>
begin
  link_up := true;
  for c: class_t do tx_cr[c] := TXCAP; end;
  pcr_p := IBP_CAP;
  pcr_np := IBNP_CAP;
end;

----------------------------------------------------------------------------

startstate
begin
  link_up := true;
  link_downs := LINK_DOWNS;
  timeouts := TIMEOUTS;
  ops := OPS;
  for j := 0 to OB_W-1 do obw[j] := OW_NONE; end;
  obw_n := 0;
  undefine obr;
  obr_n := 0;
  obr_next := 0;
  ob_space := 0;
  undefine tag_rid;
  for t := 0 to TAGS-1 do
    tags[t] := T_FREE;
    freeq[t] := t;
  end;
  free_n := TAGS;
  for c: class_t do tx_cr[c] := TXCAP; end;
  rr_last := CCPL;
  flush(outl);
  flush(inl);
  undefine ibw;
  for j := 0 to IB_W-1 do ibw[j].st := IW_NONE; end;
  ibw_n := 0;
  undefine last_win;
  undefine ibr;
  for j := 0 to IB_R-1 do ibr[j].st := IR_NONE; end;
  ibr_n := 0;
  pcr_p := IBP_CAP;
  pcr_np := IBNP_CAP;
  owed_p := 0;
  owed_np := 0;
  undefine pend;
  for r := 0 to OB_R-1 do pend[r].valid := false; end;
  undefine kAF;
  undefine kBF;
end;

----------------------------------------------------------------------------
-- properties

invariant "inbound writes commit in arrival order (a reader of a flag sees the data)"
  forall j: ibw_i do
    (ibw[j].st = IW_COMMIT | ibw[j].st = IW_DONE) -> ib_seen(j)
  end;

invariant "PH credits never exceed the posted queue"
  pcr_p + owed_p + in_link(inl, MWR) + ibw_count(IW_Q) + ibw_count(IW_STALE) <= IBP_CAP;

invariant "NPH credits never exceed the NP queue"
  pcr_np + owed_np + in_link(inl, MRD) + ibr_count(IR_Q) + ibr_count(IR_STALE) <= IBNP_CAP;

invariant "transmit credits never exceed the partner's buffers"
  tx_cr[CP] + in_link(outl, MWR) <= TXCAP
  & tx_cr[CNP] + in_link(outl, MRD) <= TXCAP
  & tx_cr[CCPL] + in_link(outl, CPL) <= TXCAP;

invariant "no tag outstanding twice, a quarantined tag is never issued"
  forall i: 0..OBR_SLOTS-1 do
    (i < obr_n & (obr[i].st = OR_NPQ | obr[i].st = OR_SENT))
    -> (tags[obr[i].tag] = T_OUT & tag_rid[obr[i].tag] = obr[i].rid
        & forall k: 0..OBR_SLOTS-1 do
            (k < obr_n & k != i & (obr[k].st = OR_NPQ | obr[k].st = OR_SENT))
            -> obr[k].tag != obr[i].tag
          end)
  end;

invariant "free list and tag states agree"
  forall t: tag_t do
    (tags[t] = T_FREE) = (exists i: 0..TAGS-1 do i < free_n & freeq[i] = t end)
  end;

invariant "reads wait for R in AR order, each once"
  forall i: 0..OBR_SLOTS-1 do
    i < obr_n -> (obr[i].rid < obr_next
                  & forall k: 0..OBR_SLOTS-1 do (k < obr_n & k > i) -> obr[k].rid > obr[i].rid end)
  end;

liveness "every transaction answered and the bridge idle with the link up"
  finished();
