-- =============================================================================
-- mc_sideband.m : build B sideband return path message model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  SEQ       : 4;      -- sequence modulus
  HALF      : 2;      -- duplicate boundary
  WINDOW    : 1;      -- flits outstanding at most
  CHANNELS  : 1;      -- channels of the credit updates
  AGES      : 2;      -- ghost take ages, saturating
  FLITS     : 1;      -- data flits on the lanes at once
  FRAMES    : 1;      -- frames on the sideband wire and in the frame FIFO
  INITS     : 1;      -- initializations explored
  RESETS    : 1;      -- sideband resets explored, either side

-- =============================================================================
-- Types
-- =============================================================================

type
  seq_t    : 0..SEQ-1;
  chan_t   : 0..CHANNELS-1;
  age_t    : 0..AGES-1;
  epoch_t  : 0..INITS;
  flits_t  : 0..FLITS;
  frames_t : 0..FRAMES;

  nak_t    : enum { NAK_NONE, NAK_REQUESTED, NAK_SENT };
  -- toggle handshake of the NAK, seen from both ends
  hs_t     : enum { HS_IDLE, HS_CROSSING, HS_PENDING, HS_RETURNING };
  -- F_CUT is the head of a frame cut by a framer reset, padded with zeros
  kind_t   : enum { F_NORMAL, F_TRAIN, F_CUT };
  body_t   : enum { B_ZERO, B_TRAIN, B_READY };

  -- credit FIFO entry. Limit values are replaced by the order of the takes,
  -- because L only rises within an epoch.
  pair_t: record
    chan  : chan_t;
    epoch : epoch_t;   -- epoch of the take cycle, its low bit is the epoch bit
    age   : age_t;     -- ghost, later takes
    fresh : boolean;   -- ghost, taken after every update accepted so far
  end;

  frame_t: record
    kind   : kind_t;
    body   : body_t;
    ack    : seq_t;
    epoch  : epoch_t;  -- ghost, epoch of mc_top_rx when built
    nak    : boolean;
    cred   : boolean;
    pair   : pair_t;
    gap    : boolean;  -- no sync follows the frame directly
  end;

var
  -- mc_top_tx core: mc_replay and mc_txcred
  tx_active : boolean;
  tx_ready  : boolean;   -- exchange frame with ready seen in this round
  tx_owed   : boolean;   -- initialization owed to the peer
  tx_epoch  : epoch_t;   -- ghost
  tx_a      : seq_t;
  tx_n      : seq_t;
  tx_r      : seq_t;

  -- mc_top_rx core: mc_rxchk, mc_credgen, mc_train_rx
  rx_active : boolean;
  rx_train  : boolean;   -- train_en
  rx_owed   : boolean;
  rx_epoch  : epoch_t;   -- ghost
  rx_bit    : boolean;   -- epoch bit toggled by link.init
  rx_e      : seq_t;
  rx_nak    : nak_t;
  naks      : 0..2;      -- ghost, NAKs taken and neither acted on nor lost

  -- mc_sbfc_tx crossings and sideband domain
  settled   : boolean;   -- synchronizers loaded since the sideband reset
  sb_train  : boolean;
  sb_bit    : boolean;
  sb_ack    : seq_t;
  ack_ready : boolean;   -- synchronizer has run since train_en was seen high
  jumped    : boolean;   -- E jumped since the last sample
  body_set  : boolean;   -- training body crossed since the reset
  handshake : hs_t;
  fifo      : pair_t;
  fifo_full : boolean;
  delivered : boolean;   -- credit FIFO has supplied an entry since the reset

  -- media
  lanes     : array [0..FLITS-1] of seq_t;
  lane_cnt  : flits_t;
  wire      : array [0..FRAMES-1] of frame_t;
  wire_cnt  : frames_t;

  resets    : 0..RESETS;
  inits     : 0..INITS;

-- =============================================================================
-- Helpers
-- =============================================================================

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ - b) % SEQ;
end;

function older(a: age_t): age_t;
begin
  if a + 1 < AGES then
    return a + 1;
  else
    return a;
  end;
end;

procedure clear_fifo();
begin
  fifo_full := false;
  undefine fifo;
end;

procedure pop_lane();
begin
  for i: 0..FLITS-1 do
    if i + 1 < lane_cnt then
      lanes[i] := lanes[i+1];
    end;
  end;
  lane_cnt := lane_cnt - 1;
  undefine lanes[lane_cnt];
end;

procedure pop_wire();
begin
  for i: 0..FRAMES-1 do
    if i + 1 < wire_cnt then
      wire[i] := wire[i+1];
    end;
  end;
  wire_cnt := wire_cnt - 1;
  undefine wire[wire_cnt];
end;

procedure clear_lanes();
begin
  lane_cnt := 0;
  undefine lanes;
end;

procedure clear_wire();
begin
  wire_cnt := 0;
  undefine wire;
end;

-- Rotate every sequence number so that A reads zero. Every compare is
-- modular and both sides initialize to one common value, so this only merges
-- states that behave alike.
procedure normalize();
var base: seq_t;
begin
  base := tx_a;
  tx_a := 0;
  tx_n := dist(tx_n, base);
  tx_r := dist(tx_r, base);
  rx_e := dist(rx_e, base);
  sb_ack := dist(sb_ack, base);
  for i: 0..FLITS-1 do
    if i < lane_cnt then
      lanes[i] := dist(lanes[i], base);
    end;
  end;
  for i: 0..FRAMES-1 do
    if i < wire_cnt then
      if wire[i].kind != F_TRAIN then
        wire[i].ack := dist(wire[i].ack, base);
      end;
    end;
  end;
end;

-- A NAK lost with its frame or in a reset
procedure nak_lost();
begin
  assert naks > 0 "NAK sent in more than one frame";
  naks := naks - 1;
end;

-- Both sides leave active, flits on the lanes are lost
procedure retrain(init: boolean);
begin
  tx_active := false;
  tx_ready  := false;
  rx_active := false;
  rx_train  := true;
  rx_nak    := NAK_NONE;
  if init then
    tx_owed := true;
    rx_owed := true;
  end;
  clear_lanes();
end;

-- Acknowledge and NAK of a normal frame at mc_replay
procedure take_ack(f: frame_t);
var v: seq_t;
begin
  v := f.ack;
  if dist(v, tx_a) <= dist(tx_n, tx_a) then
    assert f.epoch = tx_epoch "acknowledge from before the initialization";
    assert dist(v, tx_a) <= dist(rx_e, tx_a) "acknowledge ahead of delivery";
    if dist(tx_r, tx_a) < dist(v, tx_a) then
      tx_r := v;
    end;
    tx_a := v;
    if f.nak then
      assert naks > 0 "NAK acted on twice";
      naks := naks - 1;
      tx_r := v;
    end;
  else
    -- with both sides in one epoch every acknowledge lies in the window
    assert f.epoch != tx_epoch "acknowledge outside the window";
    if f.nak then
      nak_lost();
    end;
  end;
end;

-- Credit update of a normal frame at mc_txcred. At the full size any limit
-- of an earlier epoch can pass the acceptance compare, so every one that
-- arrives counts as accepted.
procedure take_pair(p: pair_t);
begin
  assert p.epoch = tx_epoch "stale limit accepted after initialization";
  assert p.fresh "accepted limit moves backward";

  -- updates of the channel taken at or before this one are now behind
  if fifo_full then
    if fifo.chan = p.chan & fifo.age >= p.age then
      fifo.fresh := false;
    end;
  end;
  for i: 0..FRAMES-1 do
    if i < wire_cnt then
      if wire[i].kind = F_NORMAL & wire[i].cred then
        if wire[i].pair.chan = p.chan & wire[i].pair.age >= p.age then
          wire[i].pair.fresh := false;
        end;
      end;
    end;
  end;
end;

-- =============================================================================
-- mc_top_tx: data flits and replay
-- =============================================================================

rule "send new data"
  tx_active & tx_r = tx_n & dist(tx_n, tx_a) < WINDOW & lane_cnt < FLITS
==>
begin
  lanes[lane_cnt] := tx_n;
  lane_cnt := lane_cnt + 1;
  tx_n := (tx_n + 1) % SEQ;
  tx_r := tx_n;
end;

rule "resend data"
  tx_active & tx_r != tx_n & lane_cnt < FLITS
==>
begin
  lanes[lane_cnt] := tx_r;
  lane_cnt := lane_cnt + 1;
  tx_r := (tx_r + 1) % SEQ;
end;

rule "replay timer expires"
  tx_active & tx_a != tx_n
==>
begin
  tx_r := tx_a;
end;

-- =============================================================================
-- Lanes
-- =============================================================================

rule "flit arrives"
  lane_cnt > 0
==>
var s: seq_t;
begin
  s := lanes[0];
  pop_lane();
  if rx_active then
    if s = rx_e then
      rx_e := (rx_e + 1) % SEQ;
      if rx_nak = NAK_SENT then
        rx_nak := NAK_NONE;
      end;
    elsif dist(s, rx_e) < HALF then
      if rx_nak = NAK_NONE then
        rx_nak := NAK_REQUESTED;
      end;
    end;
  end;
end;

rule "flit corrupted"
  lane_cnt > 0
==>
begin
  pop_lane();
  if rx_active & rx_nak = NAK_NONE then
    rx_nak := NAK_REQUESTED;
  end;
end;

-- =============================================================================
-- mc_top_rx core: NAK requests and credit takes
-- =============================================================================

rule "NAK taken by the framer"
  rx_nak = NAK_REQUESTED & handshake = HS_IDLE
==>
begin
  rx_nak := NAK_SENT;
  handshake := HS_CROSSING;
  naks := naks + 1;
end;

rule "NAK timer expires"
  rx_nak = NAK_SENT
==>
begin
  rx_nak := NAK_NONE;
end;

ruleset c: chan_t do
rule "credit update taken"
  rx_active & !fifo_full
==>
begin
  for i: 0..FRAMES-1 do
    if i < wire_cnt then
      if wire[i].kind = F_NORMAL & wire[i].cred then
        wire[i].pair.age := older(wire[i].pair.age);
      end;
    end;
  end;
  fifo.chan  := c;
  fifo.epoch := rx_epoch;
  fifo.age   := 0;
  fifo.fresh := true;
  fifo_full  := true;
end;
end;

-- =============================================================================
-- Training, abstracted to its effect on the sideband
-- =============================================================================

ruleset init: boolean do
rule "retrain starts"
  tx_active & rx_active & (!init | inits < INITS)
==>
begin
  if init then
    inits := inits + 1;
  end;
  retrain(init);
end;
end;

-- An active receiver sees training words on the lanes
rule "receiver follows a retrain"
  rx_active & !tx_active
==>
begin
  retrain(false);
end;

-- link.init or link.resume of mc_top_rx, after training has reached the
-- sideband domain
rule "receiver goes active"
  !rx_active & rx_train & !tx_active & (!settled | sb_train)
==>
begin
  if rx_owed then
    rx_owed  := false;
    rx_epoch := rx_epoch + 1;
    rx_bit   := !rx_bit;
    if rx_e != tx_a then
      jumped := true;
    end;
    rx_e := tx_a;
  end;
  rx_active := true;
end;

-- train_en stays high for 32 cycles after active, longer than the epoch bit
-- and the acknowledge need to cross
rule "train_en falls"
  rx_active & rx_train &
  (!settled | (sb_bit = rx_bit & !jumped))
==>
begin
  rx_train := false;
end;

-- =============================================================================
-- mc_sbfc_tx: synchronizers and handshakes in the sideband domain
-- =============================================================================

rule "synchronizers load after reset"
  !settled
==>
begin
  settled  := true;
  sb_train := rx_train;
  sb_bit   := rx_bit;
  sb_ack   := rx_e;
  jumped   := false;
end;

rule "train_en crosses"
  settled & sb_train != rx_train
==>
begin
  sb_train := rx_train;
  if rx_train then
    ack_ready := false;
  end;
end;

rule "epoch bit crosses"
  settled & sb_bit != rx_bit
==>
begin
  sb_bit := rx_bit;
end;

-- A sample taken while E jumps may be any value. A single step is safe
-- because the value is Gray coded.
ruleset v: seq_t do
rule "acknowledge sampled"
  settled & (jumped | v = rx_e) & (sb_ack != v | (!ack_ready & !sb_train))
==>
begin
  if jumped then
    jumped := false;
  else
    if !sb_train then
      ack_ready := true;
    end;
  end;
  sb_ack := v;
end;
end;

rule "training body crosses"
  settled & !body_set
==>
begin
  body_set := true;
end;

rule "NAK toggle crosses"
  settled & handshake = HS_CROSSING
==>
begin
  handshake := HS_PENDING;
end;

rule "NAK toggle returns"
  handshake = HS_RETURNING
==>
begin
  handshake := HS_IDLE;
end;

rule "entry of another epoch dropped"
  settled & fifo_full & (fifo.epoch % 2 = 1) != sb_bit
==>
begin
  clear_fifo();
end;

-- One frame every eight sideband cycles. No frame leaves before the training
-- body has crossed since the reset, so a training frame never carries the
-- zero body that the reset left in the register.
rule "frame sent"
  settled & body_set & wire_cnt < FRAMES &
  !(fifo_full & (fifo.epoch % 2 = 1) != sb_bit)
==>
var f: frame_t;
begin
  undefine f;
  f.epoch := rx_epoch;
  f.gap   := false;
  if ack_ready & !sb_train & (delivered | fifo_full) then
    f.kind := F_NORMAL;
    f.ack  := sb_ack;
    f.nak  := handshake = HS_PENDING;
    if f.nak then
      handshake := HS_RETURNING;
    end;
    f.cred := fifo_full;
    if fifo_full then
      f.pair := fifo;
      clear_fifo();
      delivered := true;
    end;
  else
    f.kind := F_TRAIN;
    if !body_set then
      f.body := B_ZERO;
    elsif rx_active then
      f.body := B_READY;
    else
      f.body := B_TRAIN;
    end;
  end;
  wire[wire_cnt] := f;
  wire_cnt := wire_cnt + 1;
end;

-- =============================================================================
-- Sideband wire and mc_sbfc_rx
-- =============================================================================

rule "frame dropped for its CRC"
  wire_cnt > 0
==>
begin
  if wire[0].kind = F_NORMAL then
    if wire[0].nak then
      nak_lost();
    end;
  end;
  pop_wire();
end;

rule "frame arrives"
  wire_cnt > 0
==>
var f: frame_t;
begin
  f := wire[0];
  pop_wire();
  if f.gap then
    -- dropped by the next-sync rule, whatever its CRC-8 says
    if f.kind = F_NORMAL then
      if f.nak then
        nak_lost();
      end;
    end;
  elsif f.kind = F_TRAIN then
    if tx_active then
      -- mc_top_rx is not reset here, so a zero body can only be left by a
      -- sideband reset, which must not retrain the link
      assert f.body != B_ZERO "active transmitter retrains on a zero body";
      if f.body != B_READY then
        tx_active := false;
        tx_ready  := false;
      end;
    elsif f.body = B_READY then
      tx_ready := true;
    end;
  elsif tx_active then
    take_ack(f);
    if f.cred then
      take_pair(f.pair);
    end;
  else
    -- ignored while training, and may complete the handshake
    if f.nak then
      nak_lost();
    end;
  end;
  if f.kind = F_NORMAL & !f.gap & !tx_active & tx_ready & rx_active & !rx_owed then
    -- the handshake is complete: link.init or link.resume of mc_top_tx
    if tx_owed then
      tx_owed  := false;
      tx_epoch := rx_epoch;
      tx_a := rx_e;
      tx_n := rx_e;
      tx_r := rx_e;
    else
      tx_r := tx_a;
    end;
    tx_active := true;
  end;
  normalize();
end;

-- =============================================================================
-- Sideband resets
-- =============================================================================

-- The reset either cuts a frame, whose zero-padded head may pass the CRC-8
-- with any acknowledge and credit update, or falls between the last edge of
-- a frame and the next sync. Either way the last frame on the wire is not
-- followed by a sync.
ruleset cut: boolean; v: seq_t; cred: boolean do
rule "reset of the mc_top_rx sideband domain"
  resets < RESETS & (cut | (v = 0 & !cred)) & !(cut & wire_cnt = FRAMES)
==>
var f: frame_t;
begin
  resets    := resets + 1;
  if cut then
    undefine f;
    f.kind       := F_CUT;
    f.epoch      := rx_epoch;
    f.ack        := v;
    f.nak        := false;
    f.cred       := cred;
    f.pair.chan  := 0;
    f.pair.epoch := rx_epoch;
    f.pair.age   := 0;
    f.pair.fresh := false;
    f.gap        := true;
    wire[wire_cnt] := f;
    wire_cnt := wire_cnt + 1;
  elsif wire_cnt > 0 then
    wire[wire_cnt - 1].gap := true;
  end;
  if handshake != HS_IDLE & handshake != HS_RETURNING then
    nak_lost();
  end;
  settled   := false;
  sb_train  := false;
  sb_bit    := false;
  sb_ack    := 0;
  ack_ready := false;
  jumped    := false;
  body_set  := false;
  handshake := HS_IDLE;
  delivered := false;
  clear_fifo();
end;
end;

rule "reset of the mc_top_tx sideband domain"
  resets < RESETS
==>
begin
  resets := resets + 1;
  for i: 0..FRAMES-1 do
    if i < wire_cnt then
      if wire[i].kind = F_NORMAL then
        if wire[i].nak then
          nak_lost();
        end;
      end;
    end;
  end;
  clear_wire();
end;

-- =============================================================================
-- Start: both sides active in epoch 0, every limit known
-- =============================================================================

startstate
begin
  tx_active := true;
  tx_ready  := false;
  tx_owed   := false;
  tx_epoch  := 0;
  tx_a := 0;
  tx_n := 0;
  tx_r := 0;
  rx_active := true;
  rx_train  := false;
  rx_owed   := false;
  rx_epoch  := 0;
  rx_bit    := false;
  rx_e      := 0;
  rx_nak    := NAK_NONE;
  naks      := 0;
  settled   := true;
  sb_train  := false;
  sb_bit    := false;
  sb_ack    := 0;
  ack_ready := true;
  jumped    := false;
  body_set  := true;
  handshake := HS_IDLE;
  delivered := true;
  clear_fifo();
  clear_lanes();
  clear_wire();
  resets := 0;
  inits  := 0;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "only delivered flits are released"
  (tx_epoch = rx_epoch & tx_active & rx_active) ->
  dist(rx_e, tx_a) <= dist(tx_n, tx_a);

liveness "link makes progress"
  tx_active & rx_active & !rx_train & tx_epoch = rx_epoch &
  tx_a = tx_n & rx_e = tx_n;

cover "training frame reaches an active transmitter"
  tx_active & wire_cnt > 0 &
  (wire[0].kind = F_TRAIN ? wire[0].body = B_READY : false);

cover "framer waits for the training body after a reset"
  settled & !body_set & wire_cnt < FRAMES & rx_active & !sb_train;

cover "update of the previous epoch waits at the framer"
  fifo_full & fifo.epoch != rx_epoch & rx_active;

cover "cut frame reaches mc_sbfc_rx of an active transmitter"
  tx_active & (wire_cnt > 0 ? wire[0].kind = F_CUT : false);

cover "NAK frame on the wire while the transmitter trains"
  !tx_active & wire_cnt > 0 &
  (wire[0].kind = F_NORMAL ? wire[0].nak : false);
