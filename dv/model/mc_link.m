-- =============================================================================
-- mc_link.m : link protocol message model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SEQ       : 8;      -- sequence modulus
  HALF      : 4;      -- duplicate boundary, SEQ / 2
  WINDOW    : 2;      -- flits outstanding at most
  PAYLOADS  : 3;      -- payload tag values, coprime with SEQ
  CREDMOD   : 4;      -- credit counter modulus
  CREDHALF  : 2;
  CELLS     : 1;      -- receive cells of the modelled channel
  LIMIT     : 1;      -- replays without progress before a retrain
  CAPACITY  : 1;      -- messages in flight per direction
  RESETS    : 1;      -- side resets explored
  EPOCHS    : RESETS + 1;
  DUPLEX    : false;  -- side 1 sends data too
  RELEASE   : false;  -- release records
  LANEFAULT : false;  -- retrain from any active state

-- =============================================================================
-- Types
-- =============================================================================

type
  side_t  : 0..1;
  seq_t   : 0..SEQ-1;
  dist_t  : 0..SEQ;
  pay_t   : 0..PAYLOADS-1;
  cred_t  : 0..CREDMOD-1;
  count_t : 0..LIMIT+1;
  epoch_t : 0..EPOCHS-1;
  slot_t  : 0..CAPACITY-1;
  fill_t  : 0..CAPACITY;

  kind_t  : enum { K_DATA, K_IDLE, K_TRAIN, K_EXCH };
  rec_t   : enum { R_NONE, R_DATA, R_REL };
  nak_t   : enum { NK_NONE, NK_PEND, NK_SENT };
  state_t : enum { S_TRAIN, S_ACTIVE };
  phase_t : enum { PH_TRAIN, PH_EXCH };

  msg_t : record
    kind  : kind_t;
    epoch : epoch_t;  -- ghost
    stale : boolean;  -- ghost, sent before the last reset of its sender
    -- flit header
    seq   : seq_t;
    ack   : seq_t;
    nak   : boolean;
    limit : cred_t;
    -- data flit payload
    pay   : pay_t;    -- ghost
    rec   : rec_t;
    -- training word
    seen  : boolean;
    -- exchange word
    req   : boolean;
    grant : boolean;
    ready : boolean;
    exp   : seq_t;
  end;

  chan_t : record
    msgs : array [slot_t] of msg_t;
    fill : fill_t;
  end;

  side_rec_t : record
    state    : state_t;
    epoch    : epoch_t;  -- ghost
    silent   : boolean;  -- ghost, zeroed and not active since
    deaf     : boolean;  -- quiet time after reset

    -- training round
    phase    : phase_t;
    disc     : boolean;  -- peer training word seen this round
    req      : boolean;  -- own initialization request pending
    grant    : boolean;  -- peer request seen, acknowledge owed
    got      : boolean;  -- peer exchange without request seen
    peer_rdy : boolean;
    peer_exp : seq_t;

    -- transmitter
    next     : seq_t;    -- N
    oldest   : seq_t;    -- A
    replay   : seq_t;    -- next flit to send, N outside a replay
    pay_old  : pay_t;    -- ghost payload of flit A
    count    : count_t;
    stored   : array [seq_t] of rec_t;
    tx_limit : cred_t;
    consumed : cred_t;

    -- receiver
    expect   : seq_t;    -- E
    pay_exp  : pay_t;    -- ghost
    nak      : nak_t;
    received : cred_t;
    freed    : cred_t;
    held     : 0..CELLS;  -- cells in the receive buffer
  end;

var
  side    : array [side_t] of side_rec_t;
  link    : array [side_t] of chan_t;  -- link[s] carries messages from s
  g_epoch : epoch_t;

-- =============================================================================
-- Arithmetic
-- =============================================================================

function SeqDist(from: seq_t; upto: seq_t): dist_t;
begin
  return (upto + SEQ - from) % SEQ;
end;

function SeqAdd(a: seq_t; k: dist_t): seq_t;
begin
  return (a + k) % SEQ;
end;

function PayAdd(a: pay_t; k: dist_t): pay_t;
begin
  return (a + k) % PAYLOADS;
end;

function CredDist(from: cred_t; upto: cred_t): cred_t;
begin
  return (upto + CREDMOD - from) % CREDMOD;
end;

function CredAdd(a: cred_t; k: cred_t): cred_t;
begin
  return (a + k) % CREDMOD;
end;

function Peer(s: side_t): side_t;
begin
  return 1 - s;
end;

function Occupied(s: side_t): cred_t;
begin
  return CredDist(side[s].freed, side[s].received);
end;

function RxLimit(s: side_t): cred_t;
begin
  return CredAdd(side[s].freed, CELLS);
end;

-- =============================================================================
-- Channels
-- =============================================================================

procedure Push(s: side_t; m: msg_t);
begin
  assert link[s].fill < CAPACITY "push into a full channel";
  link[s].msgs[link[s].fill] := m;
  link[s].fill := link[s].fill + 1;
end;

procedure Pop(s: side_t);
begin
  for i: slot_t do
    if i + 1 < link[s].fill then
      link[s].msgs[i] := link[s].msgs[i + 1];
    end;
  end;
  link[s].fill := link[s].fill - 1;
  undefine link[s].msgs[link[s].fill];
end;

-- =============================================================================
-- Side state changes
-- =============================================================================

procedure ClearProtocol(s: side_t);
begin
  side[s].next     := 0;
  side[s].oldest   := 0;
  side[s].replay   := 0;
  side[s].pay_old  := 0;
  side[s].count    := 0;
  undefine side[s].stored;
  side[s].tx_limit := 0;
  side[s].consumed := 0;
  side[s].expect   := 0;
  side[s].pay_exp  := 0;
  side[s].nak      := NK_NONE;
end;

procedure StartRound(s: side_t);
begin
  side[s].state    := S_TRAIN;
  side[s].phase    := PH_TRAIN;
  side[s].disc     := false;
  side[s].grant    := false;
  side[s].got      := false;
  side[s].peer_rdy := false;
  undefine side[s].peer_exp;
  side[s].nak      := NK_NONE;
end;

function FlitsInFlight(s: side_t): boolean;
begin
  for i: slot_t do
    if i < link[s].fill &
       (link[s].msgs[i].kind = K_DATA | link[s].msgs[i].kind = K_IDLE) then
      return true;
    end;
  end;
  return false;
end;

-- A peer that was zeroed, has not been active since and has no flit of this
-- side on the way holds exactly the state of a fresh epoch, so it joins it.
procedure EnterEpoch(s: side_t);
begin
  side[s].epoch  := g_epoch;
  side[s].silent := true;
  if side[Peer(s)].silent & !FlitsInFlight(s) then
    side[Peer(s)].epoch := g_epoch;
  end;
end;

-- Surviving side: cells still held stay charged to the channel
procedure Initialize(s: side_t);
begin
  ClearProtocol(s);
  side[s].received := 0;
  side[s].freed    := CredDist(side[s].held, 0);
  EnterEpoch(s);
end;

-- The quiet time after reset drops every word the peer sent before it
-- received the first training word of this side.
procedure Reset(s: side_t);
begin
  for i: slot_t do
    if i < link[s].fill then
      link[s].msgs[i].stale := true;
    end;
  end;
  undefine link[Peer(s)].msgs;
  link[Peer(s)].fill := 0;
  side[s].deaf := true;

  g_epoch := g_epoch + 1;
  ClearProtocol(s);
  side[s].received := 0;
  side[s].freed    := 0;
  side[s].held     := 0;
  EnterEpoch(s);
  StartRound(s);
  side[s].req      := true;
end;

-- Acknowledge v: release A to v - 1, optionally go back to v
procedure TakeAck(s: side_t; v: seq_t; goback: boolean; counted: boolean);
var span: dist_t;
begin
  span := SeqDist(side[s].oldest, v);
  assert span <= SeqDist(side[s].oldest, side[s].next) "acknowledge outside the window";

  if span > 0 then
    if SeqDist(side[s].oldest, side[s].replay) < span then
      side[s].replay := v;
    end;
    for k: dist_t do
      if k < span then
        undefine side[s].stored[SeqAdd(side[s].oldest, k)];
      end;
    end;
    side[s].pay_old := PayAdd(side[s].pay_old, span);
    side[s].oldest  := v;
    side[s].count   := 0;
  end;

  if goback then
    side[s].replay := v;
    if counted & v != side[s].next then
      side[s].count := side[s].count + 1;
    end;
  end;
end;

procedure GoActive(s: side_t);
begin
  side[s].state  := S_ACTIVE;
  side[s].silent := false;
  TakeAck(s, side[s].peer_exp, true, false);
  side[s].count := 0;
  side[s].phase := PH_TRAIN;
  side[s].disc  := false;
  side[s].grant := false;
  side[s].got   := false;
  side[s].peer_rdy := false;
  undefine side[s].peer_exp;
end;

procedure CheckActive(s: side_t);
begin
  if side[s].state = S_TRAIN & !side[s].req & side[s].got & side[s].peer_rdy then
    GoActive(s);
  end;
end;

procedure NakTrigger(s: side_t);
begin
  if side[s].nak = NK_NONE then
    side[s].nak := NK_PEND;
  end;
end;

-- Header fields shared by data and idle flits
procedure FillHeader(s: side_t; var m: msg_t);
begin
  m.epoch := side[s].epoch;
  m.ack   := side[s].expect;
  m.nak   := side[s].nak = NK_PEND;
  m.limit := RxLimit(s);
  if side[s].nak = NK_PEND then
    side[s].nak := NK_SENT;
  end;
end;

-- =============================================================================
-- Receive
-- =============================================================================

procedure RxHeader(s: side_t; m: msg_t);
begin
  assert m.epoch = side[s].epoch "flit from another epoch";

  TakeAck(s, m.ack, m.nak, true);

  if CredDist(side[s].tx_limit, m.limit) > 0 &
     CredDist(side[s].tx_limit, m.limit) < CREDHALF then
    side[s].tx_limit := m.limit;
  end;
end;

procedure RxData(s: side_t; m: msg_t);
var ahead: dist_t;
begin
  ahead := SeqDist(side[s].expect, m.seq);
  if ahead = 0 then
    assert m.pay = side[s].pay_exp "data out of order or repeated";
    side[s].pay_exp := PayAdd(side[s].pay_exp, 1);
    side[s].expect  := SeqAdd(side[s].expect, 1);
    if side[s].nak = NK_SENT then
      side[s].nak := NK_NONE;
    end;
    if m.rec != R_NONE then
      assert CredDist(side[s].received, RxLimit(s)) >= 1 "record beyond the advertised limit";
      side[s].received := CredAdd(side[s].received, 1);
      if m.rec = R_REL then
        side[s].freed := CredAdd(side[s].freed, 1);
      else
        assert side[s].held < CELLS "receive buffer overflow";
        side[s].held := side[s].held + 1;
      end;
    end;
  elsif ahead >= HALF then
    -- duplicate, discarded
  else
    assert ahead < WINDOW "data flit beyond the window";
    NakTrigger(s);
  end;
end;

procedure RxIdle(s: side_t; m: msg_t);
var ahead: dist_t;
begin
  ahead := SeqDist(side[s].expect, m.seq);
  if ahead > 0 & ahead < HALF then
    assert ahead <= WINDOW "idle flit beyond the window";
    NakTrigger(s);
  end;
end;

procedure RxTraining(s: side_t; m: msg_t);
begin
  switch m.kind
  case K_DATA, K_IDLE:
    if !side[s].req & side[s].got then
      side[s].peer_rdy := true;
    end;

  case K_TRAIN:
    if side[s].phase = PH_TRAIN then
      side[s].disc := true;
      if m.seen then
        side[s].phase := PH_EXCH;
      end;
    elsif !m.seen then
      StartRound(s);
      side[s].disc := true;
    end;

  case K_EXCH:
    cover "exchange word of an earlier round after a retrain"
      !side[s].disc & !side[s].silent;
    if side[s].disc then
      side[s].phase := PH_EXCH;
      if m.grant & side[s].req then
        side[s].req      := false;
        side[s].got      := false;
        side[s].peer_rdy := false;
      end;
      if m.req then
        Initialize(s);
        side[s].grant    := true;
        side[s].got      := false;
        side[s].peer_rdy := false;
      else
        side[s].grant    := false;
        side[s].got      := true;
        side[s].peer_exp := m.exp;
        if m.ready then
          side[s].peer_rdy := true;
        end;
      end;
    end;
  end;

  CheckActive(s);
end;

procedure RxActive(s: side_t; m: msg_t);
begin
  switch m.kind
  case K_DATA:
    RxHeader(s, m);
    RxData(s, m);

  case K_IDLE:
    RxHeader(s, m);
    RxIdle(s, m);

  case K_TRAIN:
    assert !m.seen "training word that answers a round not started";
    StartRound(s);
    side[s].disc := true;

  case K_EXCH:
    -- trailing exchange words of the round just finished
    assert m.ready & !m.req "exchange word while active";
  end;

  if side[s].count > LIMIT then
    StartRound(s);
  end;
end;

-- =============================================================================
-- Rules
-- =============================================================================

ruleset s: side_t do

  -- Transmit
  ruleset r: rec_t do
    rule "send new data"
      (s = 0 | DUPLEX) &
      (r != R_REL | RELEASE) &
      side[s].state = S_ACTIVE &
      side[s].replay = side[s].next &
      SeqDist(side[s].oldest, side[s].next) < WINDOW &
      link[s].fill < CAPACITY &
      (r = R_NONE | CredDist(side[s].consumed, side[s].tx_limit) >= 1)
    ==>
    var m: msg_t;
    begin
      undefine m;
    m.stale := false;
      m.kind := K_DATA;
      m.seq  := side[s].next;
      m.pay  := PayAdd(side[s].pay_old, SeqDist(side[s].oldest, side[s].next));
      m.rec  := r;
      FillHeader(s, m);
      Push(s, m);
      side[s].stored[side[s].next] := r;
      side[s].next   := SeqAdd(side[s].next, 1);
      side[s].replay := side[s].next;
      if r != R_NONE then
        side[s].consumed := CredAdd(side[s].consumed, 1);
      end;
    end;
  end;

  rule "resend data"
    side[s].state = S_ACTIVE &
    side[s].replay != side[s].next &
    link[s].fill < CAPACITY
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.stale := false;
    m.kind := K_DATA;
    m.seq  := side[s].replay;
    m.pay  := PayAdd(side[s].pay_old, SeqDist(side[s].oldest, side[s].replay));
    m.rec  := side[s].stored[side[s].replay];
    FillHeader(s, m);
    Push(s, m);
    side[s].replay := SeqAdd(side[s].replay, 1);
  end;

  rule "send idle"
    side[s].state = S_ACTIVE &
    link[s].fill < CAPACITY
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.stale := false;
    m.kind := K_IDLE;
    m.seq  := side[s].next;
    FillHeader(s, m);
    Push(s, m);
  end;

  rule "send training word"
    side[s].state = S_TRAIN &
    side[s].phase = PH_TRAIN &
    link[s].fill < CAPACITY
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.stale := false;
    m.kind  := K_TRAIN;
    m.epoch := side[s].epoch;
    m.seen  := side[s].disc;
    Push(s, m);
  end;

  rule "send exchange word"
    side[s].state = S_TRAIN &
    side[s].phase = PH_EXCH &
    link[s].fill < CAPACITY
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.stale := false;
    m.kind  := K_EXCH;
    m.epoch := side[s].epoch;
    m.req   := side[s].req;
    m.grant := side[s].grant;
    m.ready := !side[s].req & side[s].got;
    m.exp   := side[s].expect;
    Push(s, m);
  end;

  -- Timers
  rule "replay timer expires"
    side[s].state = S_ACTIVE &
    side[s].oldest != side[s].next
  ==>
  begin
    side[s].replay := side[s].oldest;
    side[s].count  := side[s].count + 1;
    if side[s].count > LIMIT then
      StartRound(s);
    end;
  end;

  rule "NAK timer expires"
    side[s].nak = NK_SENT
  ==>
  begin
    side[s].nak := NK_NONE;
  end;

  -- Receive buffer drain
  rule "free a cell"
    side[s].held > 0
  ==>
  begin
    side[s].held  := side[s].held - 1;
    side[s].freed := CredAdd(side[s].freed, 1);
  end;

  -- Link events
  rule "lane fault starts a retrain"
    LANEFAULT &
    side[s].state = S_ACTIVE
  ==>
  begin
    StartRound(s);
  end;

  -- The epoch tag counts resets and must not wrap
  rule "reset"
    g_epoch < RESETS
  ==>
  begin
    Reset(s);
  end;

  -- Channel from s
  rule "receive"
    link[s].fill > 0
  ==>
  var m: msg_t;
  var p: side_t;
  begin
    m := link[s].msgs[0];
    p := Peer(s);
    Pop(s);
    if side[s].deaf & !m.stale then
      side[s].deaf := false;
      undefine link[p].msgs;
      link[p].fill := 0;
    end;
    if side[p].deaf then
      -- dropped in the quiet time
    elsif side[p].state = S_ACTIVE then
      RxActive(p, m);
    else
      RxTraining(p, m);
    end;
  end;

  rule "lose"
    link[s].fill > 0
  ==>
  begin
    Pop(s);
  end;

  rule "corrupt flit"
    (s = 0 | DUPLEX) &
    link[s].fill > 0 &
    (link[s].msgs[0].kind = K_DATA | link[s].msgs[0].kind = K_IDLE) &
    side[Peer(s)].state = S_ACTIVE
  ==>
  begin
    Pop(s);
    NakTrigger(Peer(s));
  end;

end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  g_epoch := 0;
  for s: side_t do
    undefine side[s];
    undefine link[s].msgs;
    link[s].fill := 0;
    ClearProtocol(s);
    side[s].received := 0;
    side[s].freed    := 0;
    side[s].held     := 0;
    side[s].epoch    := 0;
    side[s].silent   := true;
    side[s].deaf     := false;
    StartRound(s);
    side[s].req      := true;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "both active sides agree on the epoch"
  side[0].state = S_ACTIVE & side[1].state = S_ACTIVE ->
    side[0].epoch = side[1].epoch;

invariant "only accepted flits are released"
  forall s: side_t do
    side[s].epoch = side[Peer(s)].epoch ->
      SeqDist(side[s].oldest, side[Peer(s)].expect) <=
        SeqDist(side[s].oldest, side[s].next)
  end;

invariant "replay pointer inside the window"
  forall s: side_t do
    SeqDist(side[s].oldest, side[s].replay) <= SeqDist(side[s].oldest, side[s].next) &
    SeqDist(side[s].oldest, side[s].next) <= WINDOW
  end;

invariant "credit accounting matches the receive buffer"
  forall s: side_t do
    Occupied(s) = side[s].held
  end;

invariant "transmit credit never exceeds the buffer"
  forall s: side_t do
    CredDist(side[s].consumed, side[s].tx_limit) <= CELLS
  end;

-- From every state the link can reach full recovery: both sides active in
-- one epoch, every flit acknowledged, every cell freed and its credit known.
liveness "link recovers"
  side[0].state = S_ACTIVE & side[1].state = S_ACTIVE &
  side[0].epoch = side[1].epoch &
  forall s: side_t do
    side[s].oldest = side[s].next &
    side[s].replay = side[s].next &
    side[Peer(s)].expect = side[s].next &
    Occupied(Peer(s)) = 0 &
    side[s].tx_limit = RxLimit(Peer(s)) &
    side[s].consumed = side[Peer(s)].received
  end;
