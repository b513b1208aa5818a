-- ============================================================================
-- wd_coherence_msg.m  Message model of the L1 coherence protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and protocol switches
-- ----------------------------------------------------------------------------

const
  LINE_COUNT      : 2;
  CHANNEL_DEPTH   : 4;

  -- The two-line run turns these off to stay within its time limit.
  TRACK_LOADS     : true;
  AGENT_READS     : true;
  REPLACEMENTS    : true;
  CORE_SLOTS      : 2;
  VALUE_MAX       : 1;

  -- Each switch set false reverts one decision of the protocol, so that the
  -- counterexample it prevents can be reproduced.
  HOLD_REQUEST_ON_EVICTION : true;
  SILENT_UPGRADE_VICTIM    : true;
  GRANT_ACK_AFTER_INSTALL  : true;
  SNOOP_NOTIFIES_LOADS     : true;
  PUTM_TURNS_CLEAN         : true;
  HOLD_REQUEST_ON_SNOOP    : true;
  VICTIM_AFTER_ANSWER      : true;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  Line     : scalarset(LINE_COUNT);
  Value    : 0..VALUE_MAX;
  Side     : enum { SC, DC };
  Mesi     : enum { MESI_I, MESI_S, MESI_E, MESI_M };

  Copy : record
    state : Mesi;
    data  : Value;
  end;

  WbKind : enum { WB_NONE, WB_PUTM, WB_CLEAN };

  WbEntry : record
    kind   : WbKind;
    sent   : boolean;
    behind : boolean;
    data   : Value;
  end;

  Answer : record
    open     : boolean;
    has_data : boolean;
    data     : Value;
  end;

  Phase : enum { PH_IDLE, PH_LOOKUP, PH_MIGRATE, PH_REQUEST, PH_WAIT, PH_FILL };

  Mshr : record
    phase  : Phase;
    side   : Side;
    write  : boolean;
    hint   : boolean;
    buffer : Copy;
  end;

  OpKind : enum { OP_NONE, OP_LOAD, OP_STORE };

  CoreOp : record
    kind : OpKind;
    line : Line;
  end;

  PendingLoad : record
    valid  : boolean;
    value  : Value;
    replay : boolean;
  end;

  DirState  : enum { DIR_I, DIR_S, DIR_EM };
  BusyKind  : enum { BUSY_IDLE, BUSY_GRANT_ACK, BUSY_SNOOP_ACK };

  L2Line : record
    dir       : DirState;
    busy      : BusyKind;
    agent_wr  : boolean;
    mem       : Value;
  end;

  -- channel payloads
  ReqKind   : enum { REQ_GETS, REQ_GETM };
  SnpKind   : enum { SNP_INV, SNP_DOWN };
  SrspKind  : enum { SRSP_ACK, SRSP_PUTM, SRSP_CLEAN };
  RspKind   : enum { RSP_GRANT, RSP_EVICT_ACK };

  ReqMsg : record
    kind : ReqKind;
    line : Line;
    hint : boolean;
  end;

  SnpMsg : record
    kind : SnpKind;
    line : Line;
  end;

  SrspMsg : record
    kind     : SrspKind;
    line     : Line;
    has_data : boolean;
    data     : Value;
  end;

  RspMsg : record
    kind  : RspKind;
    line  : Line;
    state : Mesi;
    data  : Value;
  end;

  Slot : 0..CHANNEL_DEPTH - 1;
  Count : 0..CHANNEL_DEPTH;

  ReqChannel  : record count : Count; slot : array [Slot] of ReqMsg;  end;
  SnpChannel  : record count : Count; slot : array [Slot] of SnpMsg;  end;
  SrspChannel : record count : Count; slot : array [Slot] of SrspMsg; end;
  RspChannel  : record count : Count; slot : array [Slot] of RspMsg;  end;
  AckChannel  : record count : Count; slot : array [Slot] of Line;    end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  cache   : array [Side] of array [Line] of Copy;
  wb      : array [Line] of WbEntry;
  mshr    : array [Line] of Mshr;
  op      : array [Side] of CoreOp;
  load    : array [Line] of PendingLoad;
  answer  : array [Line] of Answer;

  l2      : array [Line] of L2Line;
  agent   : array [Line] of Copy;
  truth   : array [Line] of Value;

  req_ch  : ReqChannel;
  snp_ch  : SnpChannel;
  srsp_ch : SrspChannel;
  rsp_ch  : RspChannel;
  ack_ch  : AckChannel;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function other(s : Side) : Side;
begin
  if s = SC then return DC; else return SC; endif;
end;

function valid(c : Copy) : boolean;
begin
  return c.state != MESI_I;
end;

function writable(c : Copy) : boolean;
begin
  return c.state = MESI_E | c.state = MESI_M;
end;

procedure clear_copy(var c : Copy);
begin
  c.state := MESI_I;
  undefine c.data;
end;

procedure clear_mshr(l : Line);
begin
  mshr[l].phase := PH_IDLE;
  undefine mshr[l].side;
  undefine mshr[l].write;
  undefine mshr[l].hint;
  undefine mshr[l].buffer;
end;

procedure flag_loads(l : Line);
begin
  if load[l].valid then
    load[l].replay := true;
  endif;
end;

procedure send_req(k : ReqKind; l : Line; h : boolean);
begin
  assert req_ch.count < CHANNEL_DEPTH "request channel overflow";
  req_ch.slot[req_ch.count].kind := k;
  req_ch.slot[req_ch.count].line := l;
  req_ch.slot[req_ch.count].hint := h;
  req_ch.count := req_ch.count + 1;
end;

procedure send_snp(k : SnpKind; l : Line);
begin
  assert snp_ch.count < CHANNEL_DEPTH "snoop channel overflow";
  snp_ch.slot[snp_ch.count].kind := k;
  snp_ch.slot[snp_ch.count].line := l;
  snp_ch.count := snp_ch.count + 1;
end;

procedure send_srsp(k : SrspKind; l : Line; has : boolean; d : Value);
begin
  assert srsp_ch.count < CHANNEL_DEPTH "snoop-response channel overflow";
  srsp_ch.slot[srsp_ch.count].kind := k;
  srsp_ch.slot[srsp_ch.count].line := l;
  srsp_ch.slot[srsp_ch.count].has_data := has;
  if has then
    srsp_ch.slot[srsp_ch.count].data := d;
  endif;
  srsp_ch.count := srsp_ch.count + 1;
end;

procedure send_rsp(k : RspKind; l : Line; st : Mesi; d : Value);
begin
  assert rsp_ch.count < CHANNEL_DEPTH "response channel overflow";
  rsp_ch.slot[rsp_ch.count].kind := k;
  rsp_ch.slot[rsp_ch.count].line := l;
  if k = RSP_GRANT then
    rsp_ch.slot[rsp_ch.count].state := st;
    rsp_ch.slot[rsp_ch.count].data := d;
  endif;
  rsp_ch.count := rsp_ch.count + 1;
end;

procedure send_ack(l : Line);
begin
  assert ack_ch.count < CHANNEL_DEPTH "grant-ack channel overflow";
  ack_ch.slot[ack_ch.count] := l;
  ack_ch.count := ack_ch.count + 1;
end;

procedure pop_req();
begin
  for i : Slot do
    if i + 1 < req_ch.count then req_ch.slot[i] := req_ch.slot[i + 1]; endif;
  endfor;
  req_ch.count := req_ch.count - 1;
  undefine req_ch.slot[req_ch.count];
end;

procedure pop_snp();
begin
  for i : Slot do
    if i + 1 < snp_ch.count then snp_ch.slot[i] := snp_ch.slot[i + 1]; endif;
  endfor;
  snp_ch.count := snp_ch.count - 1;
  undefine snp_ch.slot[snp_ch.count];
end;

procedure pop_srsp();
begin
  for i : Slot do
    if i + 1 < srsp_ch.count then srsp_ch.slot[i] := srsp_ch.slot[i + 1]; endif;
  endfor;
  srsp_ch.count := srsp_ch.count - 1;
  undefine srsp_ch.slot[srsp_ch.count];
end;

procedure pop_rsp();
begin
  for i : Slot do
    if i + 1 < rsp_ch.count then rsp_ch.slot[i] := rsp_ch.slot[i + 1]; endif;
  endfor;
  rsp_ch.count := rsp_ch.count - 1;
  undefine rsp_ch.slot[rsp_ch.count];
end;

procedure pop_ack();
begin
  for i : Slot do
    if i + 1 < ack_ch.count then ack_ch.slot[i] := ack_ch.slot[i + 1]; endif;
  endfor;
  ack_ch.count := ack_ch.count - 1;
  undefine ack_ch.slot[ack_ch.count];
end;

-- ----------------------------------------------------------------------------
-- L1 core side
-- ----------------------------------------------------------------------------

-- A store waits while an older performed load of the line is uncommitted.
procedure perform(s : Side; l : Line; k : OpKind);
begin
  if k = OP_LOAD then
    assert cache[s][l].data = truth[l] "load returned a stale value";
    if !load[l].valid & TRACK_LOADS then
      load[l].valid := true;
      load[l].value := cache[s][l].data;
      load[l].replay := false;
    endif;
  else
    assert writable(cache[s][l]) "store without write permission";
    cache[s][l].state := MESI_M;
    cache[s][l].data := VALUE_MAX - truth[l];
    truth[l] := VALUE_MAX - truth[l];
  endif;
end;

-- A load never reads around a committed store still waiting in an MSHR,
-- because the commit buffer forwards that store's bytes.
function can_hit(s : Side; l : Line; k : OpKind) : boolean;
begin
  if k = OP_LOAD then
    return valid(cache[s][l]) & !(mshr[l].phase != PH_IDLE & mshr[l].write);
  else
    return writable(cache[s][l]) & !load[l].valid;
  endif;
end;

procedure retire_op(s : Side);
begin
  undefine op[s];
  op[s].kind := OP_NONE;
end;

-- A miss hands its access to the new MSHR, which performs it at install, so
-- the side can go on with an access to another line.
procedure access(s : Side);
var l : Line;
    k : OpKind;
begin
  l := op[s].line;
  k := op[s].kind;
  if can_hit(s, l, k) then
    perform(s, l, k);
    retire_op(s);
  elsif mshr[l].phase = PH_IDLE & !(k = OP_STORE & load[l].valid) then
    mshr[l].side := s;
    mshr[l].write := k = OP_STORE;
    if cache[s][l].state = MESI_S then
      -- upgrade of a line held in S
      mshr[l].phase := PH_REQUEST;
      mshr[l].hint := true;
    else
      mshr[l].phase := PH_LOOKUP;
      mshr[l].hint := false;
    endif;
    retire_op(s);
  endif;
end;

-- An S line whose MSHR waits to upgrade it is dropped without a notice: the
-- GetM in flight brings the line back, and a notice behind it would clear
-- the directory entry of the new owner.
procedure evict(s : Side; l : Line);
begin
  assert wb[l].kind = WB_NONE "eviction with a writeback already pending";
  if SILENT_UPGRADE_VICTIM & cache[s][l].state = MESI_S &
     (mshr[l].phase = PH_REQUEST | mshr[l].phase = PH_WAIT) &
     mshr[l].write & mshr[l].side = s then
    clear_copy(cache[s][l]);
    mshr[l].hint := false;
    flag_loads(l);
    return;
  endif;
  if cache[s][l].state = MESI_M then
    wb[l].kind := WB_PUTM;
  else
    wb[l].kind := WB_CLEAN;
  endif;
  wb[l].sent := false;
  wb[l].behind := VICTIM_AFTER_ANSWER & answer[l].open;
  wb[l].data := cache[s][l].data;
  clear_copy(cache[s][l]);
  flag_loads(l);
end;

ruleset s : Side; l : Line do
  rule "core load"
    op[s].kind = OP_NONE & (CORE_SLOTS = 2 | op[other(s)].kind = OP_NONE)
  ==>
  begin
    op[s].kind := OP_LOAD;
    op[s].line := l;
    access(s);
  end;

  rule "core store"
    op[s].kind = OP_NONE & (CORE_SLOTS = 2 | op[other(s)].kind = OP_NONE)
  ==>
  begin
    op[s].kind := OP_STORE;
    op[s].line := l;
    access(s);
  end;

  rule "replacement eviction"
    REPLACEMENTS & valid(cache[s][l]) & mshr[l].phase = PH_IDLE
  ==>
  begin
    evict(s, l);
  end;
endruleset;

ruleset s : Side do
  rule "core retry"
    op[s].kind != OP_NONE
  ==>
  begin
    access(s);
  end;
endruleset;

ruleset l : Line do
  rule "load commit"
    load[l].valid
  ==>
  begin
    assert load[l].replay | load[l].value = truth[l]
      "performed load kept a value overwritten before commit";
    undefine load[l];
    load[l].valid := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- L1 miss handling
-- ----------------------------------------------------------------------------

ruleset l : Line do
  rule "mshr lookup of the other cache"
    mshr[l].phase = PH_LOOKUP
  ==>
  var o : Side;
  begin
    o := other(mshr[l].side);
    if valid(cache[o][l]) then
      mshr[l].buffer := cache[o][l];
      clear_copy(cache[o][l]);
      mshr[l].phase := PH_MIGRATE;
    else
      mshr[l].phase := PH_REQUEST;
    endif;
  end;

  -- A request waits for the L2 to take every snoop answer of its line
  rule "mshr request"
    mshr[l].phase = PH_REQUEST &
    (wb[l].kind = WB_NONE | !HOLD_REQUEST_ON_EVICTION) &
    (!HOLD_REQUEST_ON_SNOOP |
     !answer[l].open &
     !exists i : Slot do
        i < srsp_ch.count & srsp_ch.slot[i].kind = SRSP_ACK & srsp_ch.slot[i].line = l
      endexists)
  ==>
  begin
    if mshr[l].write then
      send_req(REQ_GETM, l, mshr[l].hint & valid(cache[mshr[l].side][l]));
    else
      send_req(REQ_GETS, l, false);
    endif;
    mshr[l].phase := PH_WAIT;
  end;

  -- Installs from the migration buffer or the fill buffer. The victim is the
  -- one other line resident in the destination.
  rule "mshr install"
    mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL
  ==>
  var s : Side;
  begin
    s := mshr[l].side;
    for v : Line do
      if v != l & valid(cache[s][v]) then
        evict(s, v);
      endif;
    endfor;
    assert !valid(cache[other(s)][l]) "install while the other cache holds the line";

    if mshr[l].phase = PH_FILL & GRANT_ACK_AFTER_INSTALL then
      send_ack(l);
    endif;
    cache[s][l] := mshr[l].buffer;

    -- first waiter completes before the line may move again
    if mshr[l].write & !writable(cache[s][l]) then
      undefine mshr[l].buffer;
      mshr[l].phase := PH_REQUEST;
      mshr[l].hint := true;
    else
      if mshr[l].write then
        perform(s, l, OP_STORE);
      else
        perform(s, l, OP_LOAD);
      endif;
      clear_mshr(l);
    endif;
  end;

  -- A notice that must follow the open answer of its line waits for it
  rule "writeback send"
    wb[l].kind != WB_NONE & !wb[l].sent & !(wb[l].behind & answer[l].open)
  ==>
  begin
    if wb[l].kind = WB_PUTM then
      send_srsp(SRSP_PUTM, l, true, wb[l].data);
    else
      send_srsp(SRSP_CLEAN, l, false, 0);
    endif;
    wb[l].sent := true;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- L1 response and snoop receivers
-- ----------------------------------------------------------------------------

rule "L1 receives response"
  rsp_ch.count > 0
==>
var l : Line;
begin
  l := rsp_ch.slot[0].line;
  if rsp_ch.slot[0].kind = RSP_GRANT then
    if mshr[l].phase != PH_WAIT then
      error "grant without a waiting MSHR";
    endif;
    mshr[l].buffer.state := rsp_ch.slot[0].state;
    mshr[l].buffer.data := rsp_ch.slot[0].data;
    mshr[l].phase := PH_FILL;
    -- an upgrade grant replaces the S copy in place
    if valid(cache[mshr[l].side][l]) then
      clear_copy(cache[mshr[l].side][l]);
    endif;
    if !GRANT_ACK_AFTER_INSTALL then
      send_ack(l);
    endif;
  else
    if wb[l].kind = WB_NONE | !wb[l].sent then
      error "eviction acknowledgement without a writeback entry";
    endif;
    undefine wb[l];
    wb[l].kind := WB_NONE;
  endif;
  pop_rsp();
end;

procedure send_answer(l : Line);
begin
  if answer[l].has_data then
    send_srsp(SRSP_ACK, l, true, answer[l].data);
  else
    send_srsp(SRSP_ACK, l, false, 0);
  endif;
  undefine answer[l];
  answer[l].open := false;
  if wb[l].kind != WB_NONE then
    wb[l].behind := false;
  endif;
end;

rule "L1 receives snoop"
  snp_ch.count > 0
==>
var l : Line;
    k : SnpKind;
    has : boolean;
    d : Value;
    hits : 0..4;
begin
  l := snp_ch.slot[0].line;
  k := snp_ch.slot[0].kind;
  has := false;
  d := 0;
  hits := 0;

  if mshr[l].phase = PH_FILL & GRANT_ACK_AFTER_INSTALL then
    error "snoop between grant and grant acknowledgement";
  endif;

  -- both caches
  for s : Side do
    if valid(cache[s][l]) then
      hits := hits + 1;
      if cache[s][l].state = MESI_M then
        has := true;
        d := cache[s][l].data;
      endif;
      if k = SNP_INV then
        clear_copy(cache[s][l]);
        if SNOOP_NOTIFIES_LOADS then flag_loads(l); endif;
      else
        cache[s][l].state := MESI_S;
      endif;
    endif;
  endfor;

  -- migration buffer
  if mshr[l].phase = PH_MIGRATE then
    hits := hits + 1;
    if mshr[l].buffer.state = MESI_M then
      has := true;
      d := mshr[l].buffer.data;
    endif;
    if k = SNP_INV then
      undefine mshr[l].buffer;
      mshr[l].phase := PH_REQUEST;
      mshr[l].hint := false;
      if SNOOP_NOTIFIES_LOADS then flag_loads(l); endif;
    else
      mshr[l].buffer.state := MESI_S;
    endif;
  endif;

  -- unsent fill buffer (only without the grant-ack rule)
  if mshr[l].phase = PH_FILL then
    hits := hits + 1;
    if mshr[l].buffer.state = MESI_M then
      has := true;
      d := mshr[l].buffer.data;
    endif;
    if k = SNP_INV then
      undefine mshr[l].buffer;
      mshr[l].phase := PH_REQUEST;
      mshr[l].hint := false;
      if SNOOP_NOTIFIES_LOADS then flag_loads(l); endif;
    else
      mshr[l].buffer.state := MESI_S;
    endif;
  endif;

  -- writeback buffer
  -- An unsent PutM becomes a clean notice, its data leaving with the answer,
  -- so that the L2 never sees a PutM from an L1 it no longer lists as owner.
  if wb[l].kind != WB_NONE then
    hits := hits + 1;
    if wb[l].kind = WB_PUTM then
      has := true;
      d := wb[l].data;
      if !wb[l].sent & PUTM_TURNS_CLEAN then
        wb[l].kind := WB_CLEAN;
        wb[l].behind := true;
      endif;
    endif;
  endif;

  assert hits <= 1 "line found in more than one place";
  answer[l].open := true;
  answer[l].has_data := has;
  if has then
    answer[l].data := d;
  endif;
  pop_snp();
end;

-- The answer leaves in a step of its own, so that evictions and requests of
-- its line can meet it open
ruleset l : Line do
  rule "L1 sends snoop answer"
    answer[l].open
  ==>
  begin
    send_answer(l);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- L2 ordering point and the second agent
-- ----------------------------------------------------------------------------

-- Requests are taken in channel order; a busy line blocks the head. A
-- request can be sent before the snoop of its line reaches the L1, so the
-- L2 must hold it until the snoop is answered.
rule "L2 takes request"
  req_ch.count > 0 & l2[req_ch.slot[0].line].busy = BUSY_IDLE
==>
var l : Line;
    st : Mesi;
begin
  l := req_ch.slot[0].line;
  if req_ch.slot[0].kind = REQ_GETS then
    if l2[l].dir != DIR_I then
      error "GetS from an L1 the directory already lists";
    endif;
    if agent[l].state = MESI_M then
      l2[l].mem := agent[l].data;
    endif;
    if valid(agent[l]) then
      agent[l].state := MESI_S;
      st := MESI_S;
      l2[l].dir := DIR_S;
    else
      st := MESI_E;
      l2[l].dir := DIR_EM;
    endif;
  else
    if l2[l].dir = DIR_EM then
      error "GetM from an L1 the directory lists as owner";
    endif;
    if agent[l].state = MESI_M then
      l2[l].mem := agent[l].data;
    endif;
    clear_copy(agent[l]);
    st := MESI_M;
    l2[l].dir := DIR_EM;
  endif;
  send_rsp(RSP_GRANT, l, st, l2[l].mem);
  l2[l].busy := BUSY_GRANT_ACK;
  pop_req();
end;

rule "L2 takes grant acknowledgement"
  ack_ch.count > 0
==>
var l : Line;
begin
  l := ack_ch.slot[0];
  if l2[l].busy != BUSY_GRANT_ACK then
    error "grant acknowledgement with no grant open";
  endif;
  l2[l].busy := BUSY_IDLE;
  pop_ack();
end;

-- The snoop-response channel is always accepted, whatever the line state.
rule "L2 takes snoop response"
  srsp_ch.count > 0
==>
var l : Line;
begin
  l := srsp_ch.slot[0].line;
  switch srsp_ch.slot[0].kind
  case SRSP_ACK:
    if l2[l].busy != BUSY_SNOOP_ACK then
      error "snoop acknowledgement with no snoop open";
    endif;
    if srsp_ch.slot[0].has_data then
      l2[l].mem := srsp_ch.slot[0].data;
    endif;
    agent[l].data := l2[l].mem;
    if l2[l].agent_wr then
      l2[l].dir := DIR_I;
      agent[l].state := MESI_M;
      agent[l].data := VALUE_MAX - truth[l];
      truth[l] := VALUE_MAX - truth[l];
    else
      if l2[l].dir = DIR_EM then l2[l].dir := DIR_S; endif;
      agent[l].state := MESI_S;
      assert agent[l].data = truth[l] "second agent read a stale value";
    endif;
    l2[l].busy := BUSY_IDLE;
    undefine l2[l].agent_wr;
  case SRSP_PUTM:
    if l2[l].dir != DIR_EM then
      error "PutM from an L1 the directory does not list as owner";
    endif;
    l2[l].mem := srsp_ch.slot[0].data;
    l2[l].dir := DIR_I;
    send_rsp(RSP_EVICT_ACK, l, MESI_I, 0);
  case SRSP_CLEAN:
    -- a clean notice from the listed owner says that memory is current
    if l2[l].dir = DIR_EM & l2[l].mem != truth[l] then
      error "clean eviction notice for a line the owner holds dirty";
    endif;
    l2[l].dir := DIR_I;
    send_rsp(RSP_EVICT_ACK, l, MESI_I, 0);
  endswitch;
  pop_srsp();
end;

ruleset l : Line do
  rule "agent load"
    AGENT_READS & l2[l].busy = BUSY_IDLE &
    (valid(agent[l]) | l2[l].dir != DIR_EM)
  ==>
  begin
    if !valid(agent[l]) then
      agent[l].data := l2[l].mem;
      if l2[l].dir = DIR_I then
        agent[l].state := MESI_E;
      else
        agent[l].state := MESI_S;
      endif;
    endif;
    assert agent[l].data = truth[l] "second agent read a stale value";
  end;

  rule "agent store"
    l2[l].busy = BUSY_IDLE & (writable(agent[l]) | l2[l].dir = DIR_I)
  ==>
  begin
    if !valid(agent[l]) then
      agent[l].data := l2[l].mem;
    endif;
    agent[l].state := MESI_M;
    agent[l].data := VALUE_MAX - truth[l];
    truth[l] := VALUE_MAX - truth[l];
  end;

  rule "agent read miss snoops the L1"
    AGENT_READS & l2[l].busy = BUSY_IDLE & l2[l].dir = DIR_EM & !valid(agent[l])
  ==>
  begin
    send_snp(SNP_DOWN, l);
    l2[l].agent_wr := false;
    l2[l].busy := BUSY_SNOOP_ACK;
  end;

  rule "agent write miss snoops the L1"
    l2[l].busy = BUSY_IDLE & l2[l].dir != DIR_I & !writable(agent[l])
  ==>
  begin
    send_snp(SNP_INV, l);
    l2[l].agent_wr := true;
    l2[l].busy := BUSY_SNOOP_ACK;
  end;

  rule "agent eviction"
    l2[l].busy = BUSY_IDLE & valid(agent[l])
  ==>
  begin
    if agent[l].state = MESI_M then
      l2[l].mem := agent[l].data;
    endif;
    clear_copy(agent[l]);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  for l : Line do
    for s : Side do
      clear_copy(cache[s][l]);
    endfor;
    undefine wb[l];
    wb[l].kind := WB_NONE;
    clear_mshr(l);
    undefine load[l];
    load[l].valid := false;
    undefine answer[l];
    answer[l].open := false;
    l2[l].dir := DIR_I;
    l2[l].busy := BUSY_IDLE;
    undefine l2[l].agent_wr;
    l2[l].mem := 0;
    clear_copy(agent[l]);
    truth[l] := 0;
  endfor;
  for s : Side do
    undefine op[s];
    op[s].kind := OP_NONE;
  endfor;
  undefine req_ch;  req_ch.count := 0;
  undefine snp_ch;  snp_ch.count := 0;
  undefine srsp_ch; srsp_ch.count := 0;
  undefine rsp_ch;  rsp_ch.count := 0;
  undefine ack_ch;  ack_ch.count := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "exclusivity: no line valid in both caches"
  forall l : Line do
    !(valid(cache[SC][l]) & valid(cache[DC][l]))
  endforall;

invariant "single writer"
  forall l : Line do
    ((exists s : Side do writable(cache[s][l]) endexists |
      ((mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL) &
       writable(mshr[l].buffer)))
      -> !valid(agent[l])) &
    (writable(agent[l]) ->
      (forall s : Side do !valid(cache[s][l]) endforall &
       mshr[l].phase != PH_MIGRATE))
  endforall;

invariant "data: every readable copy holds the last written value"
  forall l : Line do
    (forall s : Side do valid(cache[s][l]) -> cache[s][l].data = truth[l]
     endforall) &
    ((mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL) ->
      mshr[l].buffer.data = truth[l]) &
    (valid(agent[l]) -> agent[l].data = truth[l])
  endforall;

invariant "at most one line in each one-way cache"
  forall s : Side do
    forall a : Line do
      forall b : Line do
        (a != b) -> !(valid(cache[s][a]) & valid(cache[s][b]))
      endforall
    endforall
  endforall;

liveness "quiescence is always reachable"
  req_ch.count = 0 & snp_ch.count = 0 & srsp_ch.count = 0 &
  rsp_ch.count = 0 & ack_ch.count = 0 &
  forall s : Side do op[s].kind = OP_NONE endforall &
  forall l : Line do
    mshr[l].phase = PH_IDLE & wb[l].kind = WB_NONE & !answer[l].open &
    l2[l].busy = BUSY_IDLE
  endforall;
