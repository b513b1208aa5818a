-- ============================================================================
-- wd_mhu_pipe.m  Cycle model of the snoop and migration pipeline
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes, timing and protocol switches
-- ----------------------------------------------------------------------------

const
  LINE_COUNT     : 2;
  QUEUE_DEPTH    : 2;
  SNOOP_BOUND    : 8;
  VALUE_MAX      : 1;

  DC_READ_CYCLES : 2;
  SC_READ_CYCLES : 1;
  AGE_MAX        : SNOOP_BOUND + 1;

  -- The data run leaves out the snoop ages and the bound run leaves out data
  -- values, each to stay within its time limit.
  TRACK_AGE      : true;
  AGENT_LINES    : LINE_COUNT;

  -- Proving reachability of quiescence takes one pass over the state space
  -- per cycle of depth, too slow at two lines, so the runs turn it off.
  CHECK_QUIESCENCE : true;

  -- Cycles with the channel held not ready do not count against the bound,
  -- so the bound run leaves backpressure and agent evictions out.
  READY_STALLS   : true;
  AGENT_EVICTS   : true;
  CORE_LOADS     : true;

  -- The first waiter of an installed line may be delayed any number of
  -- cycles, and a load waiter may be squashed; the line stays held meanwhile.
  WAITER_DELAYS  : true;

  -- Each switch set false reverts one decision, to reproduce its
  -- counterexample. VICTIM_AFTER_ANSWER has none here, because this model
  -- forms every answer before a later port write can report a victim, and
  -- answers go first on the channel.
  STORE_YIELDS_TO_PORT_WRITE : true;
  SNOOP_FIRST_ON_CHANNEL     : true;
  SILENT_UPGRADE_VICTIM      : true;
  SNOOP_WAITS_FOR_FILL_LINE  : true;
  FILL_WAITS_FOR_PROBE       : true;
  VICTIM_AFTER_ANSWER        : true;

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  Line   : 0..LINE_COUNT - 1;
  Value  : 0..VALUE_MAX;
  Side   : enum { SC, DC };
  Mesi   : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  Wait   : 0..DC_READ_CYCLES;
  Age    : 0..AGE_MAX;
  QSlot  : 0..QUEUE_DEPTH - 1;
  QCount : 0..QUEUE_DEPTH;

  Copy : record
    state : Mesi;
    data  : Value;
  end;

  Phase : enum {
    PH_IDLE,
    PH_LOOKUP,
    PH_LOOKUP_W,
    PH_MIGRATE,
    PH_VICTIM_W,
    PH_FLIGHT,
    PH_INSTALL_W,
    PH_REQUEST,
    PH_WAIT,
    PH_FILL,
    PH_DONE
  };

  Mshr : record
    phase  : Phase;
    side   : Side;
    write  : boolean;
    filled : boolean;
    buffer : Copy;
    wait   : Wait;
  end;

  WbKind : enum { WB_NONE, WB_PUTM, WB_CLEAN };

  WbEntry : record
    kind   : WbKind;
    sent   : boolean;
    behind : boolean;
    data   : Value;
  end;

  SnpKind : enum { SNP_INV, SNP_DOWN };
  SnpStage : enum { SN_PORT, SN_W, SN_DATA, SN_SEND };

  Snoop : record
    line     : Line;
    kind     : SnpKind;
    stage    : SnpStage;
    wait     : Wait;
    has_data : boolean;
    data     : Value;
    age      : Age;
  end;

  PortOwner : enum { PORT_FREE, PORT_SNOOP, PORT_MSHR };

  Port : record
    owner : PortOwner;
    line  : Line;
  end;

  ChanKind : enum { CH_IDLE, CH_SNOOP, CH_WB };

  Channel : record
    kind  : ChanKind;
    line  : Line;
    beats : 0..2;
  end;

  OpKind : enum { OP_NONE, OP_LOAD, OP_STORE };
  WaiterMove : enum { W_REPLAY, W_DELAY, W_SQUASH };

  DirState : enum { DIR_I, DIR_S, DIR_EM };
  BusyKind : enum { BUSY_IDLE, BUSY_GRANT_ACK, BUSY_SNOOP_ACK };

  L2Line : record
    dir      : DirState;
    busy     : BusyKind;
    agent_wr : boolean;
    mem      : Value;
  end;

  RspKind : enum { RSP_GRANT, RSP_EVICT_ACK };
  RspMsg : record
    kind  : RspKind;
    line  : Line;
    state : Mesi;
    data  : Value;
  end;

  ReqMsg : record
    write : boolean;
    line  : Line;
  end;

  SnpMsg : record
    kind : SnpKind;
    line : Line;
  end;

  Slot  : 0..LINE_COUNT - 1;
  Count : 0..LINE_COUNT;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  cache    : array [Side] of array [Line] of Copy;
  mshr     : array [Line] of Mshr;
  wb       : array [Line] of WbEntry;
  snoop    : array [QSlot] of Snoop;
  snoops   : QCount;
  port     : Port;
  chan     : Channel;

  l2       : array [Line] of L2Line;
  agent    : array [Line] of Copy;
  truth    : array [Line] of Value;

  req_n    : Count;
  req_q    : array [Slot] of ReqMsg;
  snp_n    : Count;
  snp_q    : array [Slot] of SnpMsg;
  rsp_n    : 0..2 * LINE_COUNT;
  rsp_q    : array [0..2 * LINE_COUNT - 1] of RspMsg;
  ack_n    : Count;
  ack_q    : array [Slot] of Line;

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

function read_cycles(s : Side) : Wait;
begin
  if s = DC then return DC_READ_CYCLES; else return SC_READ_CYCLES; endif;
end;

procedure clear_copy(var c : Copy);
begin
  c.state := MESI_I;
  undefine c.data;
end;

procedure clear_mshr(l : Line);
begin
  undefine mshr[l];
  mshr[l].phase := PH_IDLE;
end;

-- From the fill start to the install the line is on its cache's fill port,
-- where neither the cache nor a probed buffer holds it
function on_fill_port(l : Line) : boolean;
begin
  return mshr[l].phase = PH_VICTIM_W | mshr[l].phase = PH_FLIGHT |
    mshr[l].phase = PH_INSTALL_W;
end;

function fill_port_free(s : Side) : boolean;
begin
  return forall x : Line do !(on_fill_port(x) & mshr[x].side = s) endforall;
end;

function snoop_open(l : Line) : boolean;
begin
  return exists q : QSlot do q < snoops & snoop[q].line = l endexists;
end;

-- accepted and not yet past its probe
function snoop_before_probe() : boolean;
begin
  return exists q : QSlot do
    q < snoops & (snoop[q].stage = SN_PORT | snoop[q].stage = SN_W)
  endexists;
end;

function wants_port(l : Line) : boolean;
begin
  return mshr[l].phase = PH_LOOKUP | mshr[l].phase = PH_FLIGHT |
    ((mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL) &
      mshr[l].wait = 0 & fill_port_free(mshr[l].side));
end;

-- A first waiter exists now, or an install in this cycle's port write makes
-- one, so that a delay or a squash can change the outcome of the cycle
function waiter_may_move() : boolean;
begin
  return (exists x : Line do mshr[x].phase = PH_DONE endexists) |
    (port.owner = PORT_MSHR & mshr[port.line].phase = PH_INSTALL_W);
end;

-- A victim reported while a snoop of its line was open waits for the answer
function eviction_ready(l : Line) : boolean;
begin
  return wb[l].kind != WB_NONE & !wb[l].sent &
    !(VICTIM_AFTER_ANSWER & wb[l].behind & snoop_open(l));
end;

function channel_candidate() : boolean;
begin
  return chan.kind != CH_IDLE |
    exists q : QSlot do q < snoops & snoop[q].stage = SN_SEND endexists |
    exists l : Line do eviction_ready(l) endexists;
end;

procedure push_rsp(k : RspKind; l : Line; st : Mesi; d : Value);
begin
  assert rsp_n < 2 * LINE_COUNT "response queue overflow";
  rsp_q[rsp_n].kind := k;
  rsp_q[rsp_n].line := l;
  if k = RSP_GRANT then
    rsp_q[rsp_n].state := st;
    rsp_q[rsp_n].data := d;
  endif;
  rsp_n := rsp_n + 1;
end;

procedure pop_rsp();
begin
  for i : 0..2 * LINE_COUNT - 2 do
    if i + 1 < rsp_n then rsp_q[i] := rsp_q[i + 1]; endif;
  endfor;
  rsp_n := rsp_n - 1;
  undefine rsp_q[rsp_n];
end;

procedure pop_req();
begin
  if req_n > 1 then req_q[0] := req_q[1]; endif;
  req_n := req_n - 1;
  undefine req_q[req_n];
end;

procedure pop_snp();
begin
  if snp_n > 1 then snp_q[0] := snp_q[1]; endif;
  snp_n := snp_n - 1;
  undefine snp_q[snp_n];
end;

procedure pop_ack();
begin
  if ack_n > 1 then ack_q[0] := ack_q[1]; endif;
  ack_n := ack_n - 1;
  undefine ack_q[ack_n];
end;

procedure retire_snoop(q : QSlot);
begin
  if wb[snoop[q].line].kind != WB_NONE then
    wb[snoop[q].line].behind := false;
  endif;
  if q = 0 & snoops > 1 then
    snoop[0] := snoop[1];
  endif;
  snoops := snoops - 1;
  undefine snoop[snoops];
end;

-- ----------------------------------------------------------------------------
-- L2 side effects of a snoop-response message (last beat accepted)
-- ----------------------------------------------------------------------------

procedure l2_snoop_ack(l : Line; has : boolean; d : Value);
begin
  if l2[l].busy != BUSY_SNOOP_ACK then
    error "snoop acknowledgement with no snoop open";
  endif;
  if has then
    l2[l].mem := d;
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
end;

-- A clean notice from the listed owner tells the L2 that memory is current.
procedure l2_eviction(l : Line; putm : boolean; d : Value);
begin
  if putm then
    if l2[l].dir != DIR_EM then
      error "PutM from an L1 the directory does not list as owner";
    endif;
    l2[l].mem := d;
  elsif l2[l].dir = DIR_EM & l2[l].mem != truth[l] then
    error "clean eviction notice from the owner ahead of its data";
  endif;
  l2[l].dir := DIR_I;
  push_rsp(RSP_EVICT_ACK, l, MESI_I, 0);
end;

-- ----------------------------------------------------------------------------
-- Coherence port write cycle
-- ----------------------------------------------------------------------------

-- Snoop lookup of both caches, the MSHR migration buffer and the writeback
-- buffer. States are taken from the start of the cycle.
procedure snoop_write(q : QSlot; var old_sc : Copy; var old_dc : Copy);
var l : Line;
    k : SnpKind;
    hits : 0..4;
begin
  l := snoop[q].line;
  k := snoop[q].kind;
  hits := 0;
  snoop[q].has_data := false;
  snoop[q].wait := 0;

  if mshr[l].phase = PH_FILL | on_fill_port(l) & mshr[l].filled then
    error "snoop between grant and grant acknowledgement";
  endif;

  for s : Side do
    if (s = SC & valid(old_sc)) | (s = DC & valid(old_dc)) then
      hits := hits + 1;
      if (s = SC & old_sc.state = MESI_M) | (s = DC & old_dc.state = MESI_M) then
        snoop[q].has_data := true;
        snoop[q].data := cache[s][l].data;
        snoop[q].wait := read_cycles(s);
      endif;
      if k = SNP_INV then
        clear_copy(cache[s][l]);
      else
        cache[s][l].state := MESI_S;
      endif;
    endif;
  endfor;

  if mshr[l].phase = PH_MIGRATE then
    hits := hits + 1;
    if mshr[l].buffer.state = MESI_M then
      snoop[q].has_data := true;
      snoop[q].data := mshr[l].buffer.data;
      snoop[q].wait := mshr[l].wait;
    endif;
    if k = SNP_INV then
      -- migration cancelled, the waiter misses again to the L2
      undefine mshr[l].buffer;
      mshr[l].wait := 0;
      mshr[l].phase := PH_REQUEST;
    else
      mshr[l].buffer.state := MESI_S;
    endif;
  endif;

  if wb[l].kind != WB_NONE then
    hits := hits + 1;
    if wb[l].kind = WB_PUTM then
      snoop[q].has_data := true;
      snoop[q].data := wb[l].data;
      if !wb[l].sent & !(chan.kind = CH_WB & chan.line = l) then
        wb[l].kind := WB_CLEAN;
      endif;
    endif;
  endif;

  assert hits <= 1 "line found in more than one place";
  if !snoop[q].has_data then
    undefine snoop[q].data;
  endif;
  if snoop[q].wait = 0 then
    snoop[q].stage := SN_SEND;
  else
    snoop[q].stage := SN_DATA;
  endif;
end;

procedure mshr_write(l : Line; var old_sc : Copy; var old_dc : Copy);
var s : Side;
    o : Side;
    src : Copy;
begin
  s := mshr[l].side;
  o := other(s);
  if mshr[l].phase = PH_LOOKUP_W then
    if o = SC then src := old_sc; else src := old_dc; endif;
    if valid(src) then
      -- read out with the state of the start of the cycle
      mshr[l].buffer.state := src.state;
      mshr[l].buffer.data := cache[o][l].data;
      mshr[l].wait := read_cycles(o);
      mshr[l].filled := false;
      clear_copy(cache[o][l]);
      mshr[l].phase := PH_MIGRATE;
    else
      mshr[l].phase := PH_REQUEST;
    endif;
  elsif mshr[l].phase = PH_VICTIM_W then
    -- fill compare: the victim leaves in the state the last lookup left
    for v : Line do
      if v != l & valid(cache[s][v]) then
        assert wb[v].kind = WB_NONE "victim already has a writeback";
        if SILENT_UPGRADE_VICTIM & cache[s][v].state = MESI_S &
           (mshr[v].phase = PH_REQUEST | mshr[v].phase = PH_WAIT) &
           mshr[v].write & mshr[v].side = s then
          -- upgrade in flight: no notice, the GetM brings the line back
          wb[v].kind := WB_NONE;
        elsif cache[s][v].state = MESI_M then
          wb[v].kind := WB_PUTM;
        else
          wb[v].kind := WB_CLEAN;
        endif;
        if wb[v].kind != WB_NONE then
          wb[v].sent := false;
          wb[v].behind := snoop_open(v);
          wb[v].data := cache[s][v].data;
        endif;
        clear_copy(cache[s][v]);
      endif;
    endfor;
    mshr[l].phase := PH_FLIGHT;
  else
    -- install
    for v : Line do
      assert v = l | !valid(cache[s][v]) "install with a victim still resident";
    endfor;
    assert !valid(cache[o][l]) "install while the other cache holds the line";
    cache[s][l] := mshr[l].buffer;
    if mshr[l].filled then
      assert ack_n < LINE_COUNT "grant-ack queue overflow";
      ack_q[ack_n] := l;
      ack_n := ack_n + 1;
    endif;
    undefine mshr[l].buffer;
    mshr[l].wait := 0;
    mshr[l].phase := PH_DONE;
  endif;
end;

-- Message starts on the snoop-response channel
procedure start_snoop_answer();
begin
  for q : QSlot do
    if chan.kind = CH_IDLE & q < snoops & snoop[q].stage = SN_SEND then
      chan.kind := CH_SNOOP;
      chan.line := snoop[q].line;
      if snoop[q].has_data then chan.beats := 2; else chan.beats := 1; endif;
    endif;
  endfor;
end;

procedure start_eviction();
begin
  for x : Line do
    if chan.kind = CH_IDLE & eviction_ready(x) then
      chan.kind := CH_WB;
      chan.line := x;
      if wb[x].kind = WB_PUTM then chan.beats := 2; else chan.beats := 1; endif;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle of the L1 side
-- ----------------------------------------------------------------------------

-- Core input: a load or store from one side to one line, performed at once
-- on a hit and handed to a new MSHR on a miss. A store that finds the line
-- in E or M writes in this cycle.
procedure core_access(s : Side; l : Line; k : OpKind; touched : boolean;
                      var old_sc : Copy; var old_dc : Copy);
var c : Copy;
begin
  if s = SC then c := old_sc; else c := old_dc; endif;
  if k = OP_LOAD & valid(c) & !(mshr[l].phase != PH_IDLE & mshr[l].write) then
    if valid(cache[s][l]) then
      assert cache[s][l].data = truth[l] "load returned a stale value";
    endif;
  elsif k = OP_STORE & writable(c) then
    if !(STORE_YIELDS_TO_PORT_WRITE & touched) then
      -- data array written; the state moves to M only if the port write of
      -- this cycle left it where it was
      truth[l] := VALUE_MAX - truth[l];
      if valid(cache[s][l]) then
        cache[s][l].data := truth[l];
        if cache[s][l].state = c.state then
          cache[s][l].state := MESI_M;
        endif;
      elsif mshr[l].phase = PH_MIGRATE then
        mshr[l].buffer.data := truth[l];
      else
        for q : QSlot do
          if q < snoops & snoop[q].line = l & snoop[q].has_data then
            snoop[q].data := truth[l];
          endif;
        endfor;
      endif;
    endif;
  elsif mshr[l].phase = PH_IDLE & k != OP_NONE then
    mshr[l].side := s;
    mshr[l].write := k = OP_STORE;
    mshr[l].wait := 0;
    mshr[l].filled := false;
    if valid(c) then
      mshr[l].phase := PH_REQUEST;
    else
      mshr[l].phase := PH_LOOKUP;
    endif;
  endif;
end;

procedure tick(s : Side; l : Line; k : OpKind; ready : boolean; pick : Line;
               move : WaiterMove);
var old_sc : array [Line] of Copy;
    old_dc : array [Line] of Copy;
    w_valid : boolean;
    touched : array [Line] of boolean;
    stall : boolean;
    done : boolean;
begin
  for x : Line do
    old_sc[x] := cache[SC][x];
    old_dc[x] := cache[DC][x];
  endfor;
  w_valid := false;

  -- channel backpressure this cycle
  stall := chan.kind != CH_IDLE & !ready;

  -- snoop ages
  for q : QSlot do
    if TRACK_AGE & q < snoops & !stall & snoop[q].age < AGE_MAX then
      snoop[q].age := snoop[q].age + 1;
    endif;
  endfor;

  -- port write cycle
  if port.owner != PORT_FREE then
    -- the port write touches its own line and the victim it evicts
    w_valid := true;
    for x : Line do
      touched[x] := x = port.line |
        (port.owner = PORT_MSHR & mshr[port.line].phase = PH_VICTIM_W &
         valid(cache[mshr[port.line].side][x]));
    endfor;
    if port.owner = PORT_SNOOP then
      for q : QSlot do
        if q < snoops & snoop[q].stage = SN_W then
          snoop_write(q, old_sc[port.line], old_dc[port.line]);
        endif;
      endfor;
    else
      mshr_write(port.line, old_sc[port.line], old_dc[port.line]);
    endif;
    undefine port.line;
    port.owner := PORT_FREE;
  endif;

  -- core access
  core_access(s, l, k, w_valid & touched[l], old_sc[l], old_dc[l]);

  -- port read cycle: snoops first. A fill starts only while no snoop is
  -- between acceptance and its probe.
  if port.owner = PORT_FREE & !w_valid then
    done := false;
    if !FILL_WAITS_FOR_PROBE & wants_port(pick) &
       (mshr[pick].phase = PH_MIGRATE | mshr[pick].phase = PH_FILL) then
      port.owner := PORT_MSHR;
      port.line := pick;
      mshr[pick].phase := PH_VICTIM_W;
      done := true;
    endif;
    for q : QSlot do
      if !done & q < snoops & snoop[q].stage = SN_PORT then
        snoop[q].stage := SN_W;
        port.owner := PORT_SNOOP;
        port.line := snoop[q].line;
        done := true;
      endif;
    endfor;
    if !done & wants_port(pick) &
       (mshr[pick].phase = PH_LOOKUP | mshr[pick].phase = PH_FLIGHT |
        !snoop_before_probe()) then
      port.owner := PORT_MSHR;
      port.line := pick;
      if mshr[pick].phase = PH_LOOKUP then
        mshr[pick].phase := PH_LOOKUP_W;
      elsif mshr[pick].phase = PH_FLIGHT then
        mshr[pick].phase := PH_INSTALL_W;
      else
        mshr[pick].phase := PH_VICTIM_W;
      endif;
    endif;
  endif;

  -- snoop data reads
  for q : QSlot do
    if q < snoops & snoop[q].stage = SN_DATA then
      if snoop[q].wait > 1 then
        snoop[q].wait := snoop[q].wait - 1;
      else
        snoop[q].wait := 0;
        snoop[q].stage := SN_SEND;
      endif;
    endif;
  endfor;

  -- migration data reads and fill beats
  for x : Line do
    if (mshr[x].phase = PH_MIGRATE | mshr[x].phase = PH_FILL) &
       mshr[x].wait > 0 then
      mshr[x].wait := mshr[x].wait - 1;
    endif;
  endfor;

  -- snoop-response channel, one beat a cycle
  if chan.kind = CH_IDLE & SNOOP_FIRST_ON_CHANNEL then
    start_snoop_answer();
  endif;
  if chan.kind = CH_IDLE then
    start_eviction();
  endif;
  if chan.kind = CH_IDLE then
    start_snoop_answer();
  endif;
  if chan.kind != CH_IDLE & ready then
    chan.beats := chan.beats - 1;
    if chan.beats = 0 then
      if chan.kind = CH_SNOOP then
        assert snoop[0].line = chan.line | snoops > 1 & snoop[1].line = chan.line
          "channel lost its snoop";
        done := false;
        for q : QSlot do
          if !done & q < snoops & snoop[q].line = chan.line &
             snoop[q].stage = SN_SEND then
            done := true;
            assert snoop[q].age <= SNOOP_BOUND "snoop answered late";
            l2_snoop_ack(snoop[q].line, snoop[q].has_data, snoop[q].data);
            retire_snoop(q);
          endif;
        endfor;
      else
        wb[chan.line].sent := true;
        l2_eviction(chan.line, wb[chan.line].kind = WB_PUTM, wb[chan.line].data);
      endif;
      undefine chan;
      chan.kind := CH_IDLE;
    endif;
  endif;

  -- request channel, one request a cycle, held while an eviction is open
  done := false;
  for x : Line do
    if !done & mshr[x].phase = PH_REQUEST & wb[x].kind = WB_NONE &
       req_n < LINE_COUNT then
      req_q[req_n].write := mshr[x].write;
      req_q[req_n].line := x;
      req_n := req_n + 1;
      mshr[x].phase := PH_WAIT;
      done := true;
    endif;
  endfor;

  -- response channel, always accepted
  if rsp_n > 0 then
    if rsp_q[0].kind = RSP_GRANT then
      if mshr[rsp_q[0].line].phase != PH_WAIT then
        error "grant without a waiting MSHR";
      endif;
      if valid(cache[mshr[rsp_q[0].line].side][rsp_q[0].line]) then
        clear_copy(cache[mshr[rsp_q[0].line].side][rsp_q[0].line]);
      endif;
      mshr[rsp_q[0].line].buffer.state := rsp_q[0].state;
      mshr[rsp_q[0].line].buffer.data := rsp_q[0].data;
      mshr[rsp_q[0].line].filled := true;
      mshr[rsp_q[0].line].wait := 1;
      mshr[rsp_q[0].line].phase := PH_FILL;
    else
      if wb[rsp_q[0].line].kind = WB_NONE | !wb[rsp_q[0].line].sent then
        error "eviction acknowledgement without a writeback entry";
      endif;
      undefine wb[rsp_q[0].line];
      wb[rsp_q[0].line].kind := WB_NONE;
    endif;
    pop_rsp();
  endif;

  -- First waiter: it replays a cycle or more after the install, or a load
  -- waiter is squashed. The MSHR and its hold on the line end only then.
  for x : Line do
    if mshr[x].phase = PH_DONE & move = W_SQUASH & !mshr[x].write then
      clear_mshr(x);
    elsif mshr[x].phase = PH_DONE & move = W_REPLAY then
      if mshr[x].write & !writable(cache[mshr[x].side][x]) then
        if valid(cache[mshr[x].side][x]) then
          mshr[x].phase := PH_REQUEST;
        else
          mshr[x].phase := PH_LOOKUP;
        endif;
      elsif !valid(cache[mshr[x].side][x]) then
        mshr[x].phase := PH_LOOKUP;
      else
        if mshr[x].write then
          truth[x] := VALUE_MAX - truth[x];
          cache[mshr[x].side][x].data := truth[x];
          cache[mshr[x].side][x].state := MESI_M;
        else
          assert cache[mshr[x].side][x].data = truth[x]
            "load returned a stale value";
        endif;
        clear_mshr(x);
      endif;
    endif;
  endfor;

  -- snoop acceptance, ready low while two snoops are unanswered and while
  -- the offered line is on a fill port
  if snp_n > 0 & snoops < QUEUE_DEPTH &
     !(SNOOP_WAITS_FOR_FILL_LINE & on_fill_port(snp_q[0].line)) then
    snoop[snoops].line := snp_q[0].line;
    snoop[snoops].kind := snp_q[0].kind;
    snoop[snoops].stage := SN_PORT;
    snoop[snoops].wait := 0;
    snoop[snoops].has_data := false;
    snoop[snoops].age := 0;
    snoops := snoops + 1;
    pop_snp();
  endif;
end;

ruleset s : Side; l : Line; k : OpKind; ready : boolean; pick : Line; move : WaiterMove do
  rule "clock"
    (k != OP_NONE | (s = SC & l = 0)) & (k != OP_LOAD | CORE_LOADS) &
    (ready | (READY_STALLS & channel_candidate())) &
    (pick = 0 | wants_port(pick)) &
    (move = W_REPLAY | WAITER_DELAYS & waiter_may_move())
  ==>
  begin
    tick(s, l, k, ready, pick, move);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- L2 ordering point and the second agent (asynchronous to the clock)
-- ----------------------------------------------------------------------------

rule "L2 takes request"
  req_n > 0 & l2[req_q[0].line].busy = BUSY_IDLE
==>
var l : Line;
    st : Mesi;
begin
  l := req_q[0].line;
  if agent[l].state = MESI_M then
    l2[l].mem := agent[l].data;
  endif;
  if !req_q[0].write then
    if l2[l].dir != DIR_I then
      error "GetS from an L1 the directory already lists";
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
    clear_copy(agent[l]);
    st := MESI_M;
    l2[l].dir := DIR_EM;
  endif;
  push_rsp(RSP_GRANT, l, st, l2[l].mem);
  l2[l].busy := BUSY_GRANT_ACK;
  pop_req();
end;

rule "L2 takes grant acknowledgement"
  ack_n > 0
==>
begin
  if l2[ack_q[0]].busy != BUSY_GRANT_ACK then
    error "grant acknowledgement with no grant open";
  endif;
  l2[ack_q[0]].busy := BUSY_IDLE;
  pop_ack();
end;

ruleset l : Line do
  rule "agent store"
    l < AGENT_LINES & l2[l].busy = BUSY_IDLE & (writable(agent[l]) | l2[l].dir = DIR_I)
  ==>
  begin
    agent[l].state := MESI_M;
    truth[l] := VALUE_MAX - truth[l];
    agent[l].data := truth[l];
  end;

  rule "agent read miss snoops the L1"
    l < AGENT_LINES & l2[l].busy = BUSY_IDLE & l2[l].dir = DIR_EM & !valid(agent[l]) &
    snp_n < LINE_COUNT
  ==>
  begin
    snp_q[snp_n].kind := SNP_DOWN;
    snp_q[snp_n].line := l;
    snp_n := snp_n + 1;
    l2[l].agent_wr := false;
    l2[l].busy := BUSY_SNOOP_ACK;
  end;

  rule "agent write miss snoops the L1"
    l < AGENT_LINES & l2[l].busy = BUSY_IDLE & l2[l].dir != DIR_I & !writable(agent[l]) &
    snp_n < LINE_COUNT
  ==>
  begin
    snp_q[snp_n].kind := SNP_INV;
    snp_q[snp_n].line := l;
    snp_n := snp_n + 1;
    l2[l].agent_wr := true;
    l2[l].busy := BUSY_SNOOP_ACK;
  end;

  rule "agent eviction"
    AGENT_EVICTS & l < AGENT_LINES & l2[l].busy = BUSY_IDLE & valid(agent[l])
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
    clear_copy(cache[SC][l]);
    clear_copy(cache[DC][l]);
    clear_mshr(l);
    undefine wb[l];
    wb[l].kind := WB_NONE;
    l2[l].dir := DIR_I;
    l2[l].busy := BUSY_IDLE;
    undefine l2[l].agent_wr;
    l2[l].mem := 0;
    clear_copy(agent[l]);
    truth[l] := 0;
  endfor;
  undefine snoop;
  snoops := 0;
  undefine port;
  port.owner := PORT_FREE;
  undefine chan;
  chan.kind := CH_IDLE;
  undefine req_q;  req_n := 0;
  undefine snp_q;  snp_n := 0;
  undefine rsp_q;  rsp_n := 0;
  undefine ack_q;  ack_n := 0;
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
      ((mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL |
        on_fill_port(l)) & writable(mshr[l].buffer)))
      -> !valid(agent[l])) &
    (writable(agent[l]) ->
      (forall s : Side do !valid(cache[s][l]) endforall &
       !(mshr[l].phase = PH_MIGRATE | on_fill_port(l))))
  endforall;

invariant "data: every readable copy holds the last written value"
  forall l : Line do
    (forall s : Side do valid(cache[s][l]) -> cache[s][l].data = truth[l]
     endforall) &
    ((mshr[l].phase = PH_MIGRATE | mshr[l].phase = PH_FILL |
      on_fill_port(l)) -> mshr[l].buffer.data = truth[l]) &
    (valid(agent[l]) -> agent[l].data = truth[l])
  endforall;

invariant "snoop answered within the bound"
  forall q : QSlot do
    q < snoops -> snoop[q].age <= SNOOP_BOUND
  endforall;

liveness "quiescence is always reachable"
  !CHECK_QUIESCENCE |
  snoops = 0 & chan.kind = CH_IDLE & port.owner = PORT_FREE &
  req_n = 0 & snp_n = 0 & rsp_n = 0 & ack_n = 0 &
  forall l : Line do
    mshr[l].phase = PH_IDLE & wb[l].kind = WB_NONE & l2[l].busy = BUSY_IDLE
  endforall;
