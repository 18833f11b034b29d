-- =============================================================================
-- mc_credit_queue.m : credit delivery by queue, repeat and calendar
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CHANNELS   : 2;
  WINDOW     : 2;   -- T of every channel
  SLOTS      : 2;   -- updates on the wire
  GAP_NORMAL : 3;   -- headers without a calendar slot before it is due
  GAP_BOOST  : 1;
  MASKS      : 4;   -- 2^CHANNELS

-- =============================================================================
-- Types
-- =============================================================================

type
  chan_t   : 0..CHANNELS-1;
  fill_t   : 0..CHANNELS;
  credit_t : 0..WINDOW;
  lag_t    : 0..WINDOW;        -- advertised limit less the value
  gap_t    : 0..GAP_NORMAL;
  mask_t   : 0..MASKS-1;
  source_t : enum { FROM_QUEUE, FROM_REPEAT, FROM_CALENDAR };

  update_t: record
    valid : boolean;
    chan  : chan_t;
    lag   : lag_t;
  end;

  -- mc_txcred and the scheduler's view of one channel
  tx_t: record
    lag     : lag_t;      -- L_rx - L_tx
    avail   : credit_t;   -- A
    ready   : boolean;    -- eligibility bit read by the pick
    records : credit_t;   -- data records on the link
  end;

  -- mc_credgen and mc_rxbuf state of one channel
  rx_t: record
    held     : credit_t;   -- occupied cells
    freed    : boolean;    -- free event registered
    dirty    : boolean;    -- L differs from the last limit taken into a header
    pending  : boolean;
    repeat   : boolean;    -- a repeat is waiting
    owed     : boolean;    -- ghost, taken from the queue and not yet repeated
    unqueued : boolean;    -- ghost, changed and not yet taken from the queue
    swept    : boolean;    -- ghost, sent since the boosted sweep started
  end;

var
  tx        : array [chan_t] of tx_t;
  rx        : array [chan_t] of rx_t;
  wire      : array [0..SLOTS-1] of update_t;
  queue     : array [chan_t] of chan_t;
  qcount    : fill_t;
  append    : array [chan_t] of chan_t;   -- marks of the update stage
  acount    : fill_t;
  repeats   : array [chan_t] of chan_t;
  rcount    : fill_t;
  rdue      : fill_t;                     -- due repeats, counted from the head
  cal       : chan_t;
  gap       : gap_t;
  boost     : fill_t;                     -- calendar slots left in the sweep
  offer     : array [0..1] of source_t;
  restarted : boolean;                    -- the one link.init has pulsed

-- =============================================================================
-- Helpers
-- =============================================================================

function bit(m: mask_t; c: chan_t): boolean;
var v: mask_t;
begin
  v := m;
  for i: chan_t do
    if i < c then
      v := v / 2;
    end;
  end;
  return v % 2 = 1;
end;

procedure lose(s: 0..SLOTS-1);
begin
  wire[s].valid := false;
  undefine wire[s].chan;
  undefine wire[s].lag;
end;

-- Header slot reads L before this cycle's write, a full wire loses it
procedure send(c: chan_t);
var placed: boolean;
begin
  placed := false;
  for s: 0..SLOTS-1 do
    if !placed & !wire[s].valid then
      wire[s].valid := true;
      wire[s].chan  := c;
      wire[s].lag   := 0;
      placed := true;
    end;
  end;
  rx[c].dirty := false;
  rx[c].swept := true;
end;

-- L of channel c rises by one, every distance to it with it
procedure raise(c: chan_t);
begin
  tx[c].lag := tx[c].lag + 1;
  for s: 0..SLOTS-1 do
    if wire[s].valid then
      if wire[s].chan = c then
        wire[s].lag := wire[s].lag + 1;
      end;
    end;
  end;
end;

-- An update at or behind the accepted limit stays ignored however L moves,
-- so it is dropped at once, and the two slots are kept in order.
procedure tidy();
var swap: update_t;
begin
  for s: 0..SLOTS-1 do
    if wire[s].valid then
      if wire[s].lag >= tx[wire[s].chan].lag then
        lose(s);
      end;
    end;
  end;
  if !wire[0].valid & wire[1].valid then
    wire[0] := wire[1];
    lose(1);
  elsif wire[0].valid & wire[1].valid then
    if wire[1].chan < wire[0].chan |
       (wire[1].chan = wire[0].chan & wire[1].lag < wire[0].lag) then
      swap := wire[0];
      wire[0] := wire[1];
      wire[1] := swap;
    end;
  end;
end;

procedure pop_queue();
begin
  for j: chan_t do
    if j + 1 < qcount then
      queue[j] := queue[j+1];
    end;
  end;
  qcount := qcount - 1;
  undefine queue[qcount];
end;

procedure pop_repeat();
begin
  for j: chan_t do
    if j + 1 < rcount then
      repeats[j] := repeats[j+1];
    end;
  end;
  rcount := rcount - 1;
  undefine repeats[rcount];
  if rdue > 0 then
    rdue := rdue - 1;
  end;
end;

-- Next pair from the queues as left by the take, before the append stage
procedure choose(due: boolean);
var reps  : 0..2;
var queued: 0..2;
begin
  reps   := 0;
  queued := 0;
  cover "due repeat goes ahead of a queued channel" rdue > 0 & qcount > 0;

  if rdue > 0 then
    offer[0] := FROM_REPEAT;
    reps := 1;
  elsif qcount > 0 then
    offer[0] := FROM_QUEUE;
    queued := 1;
  elsif rcount > 0 then
    offer[0] := FROM_REPEAT;
    reps := 1;
  else
    offer[0] := FROM_CALENDAR;
  end;

  if due then
    cover "due calendar goes ahead of a queued channel" qcount > queued;
    offer[1] := FROM_CALENDAR;
  elsif rdue > reps then
    offer[1] := FROM_REPEAT;
  elsif qcount > queued then
    offer[1] := FROM_QUEUE;
  elsif rcount > reps then
    offer[1] := FROM_REPEAT;
  else
    offer[1] := FROM_CALENDAR;
  end;
end;

procedure refill();
begin
  for c: chan_t do
    queue[c] := c;
    undefine append[c];
    undefine repeats[c];
    rx[c].pending  := true;
    rx[c].dirty    := true;
    rx[c].repeat   := false;
    rx[c].owed     := false;
    rx[c].unqueued := true;
    rx[c].swept    := false;
  end;
  qcount := CHANNELS;
  acount := 0;
  rcount := 0;
  rdue   := 0;
  boost  := CHANNELS;
  offer[0] := FROM_CALENDAR;
  offer[1] := FROM_CALENDAR;
end;

-- =============================================================================
-- Transmit side: pick and acceptance
-- =============================================================================

-- Every channel always has a staged cell, so the pick waits only for credit.

ruleset c: chan_t do
rule "grant data record"
  tx[c].ready & tx[c].avail >= 1
==>
begin
  tx[c].avail := tx[c].avail - 1;
  tx[c].ready := tx[c].avail >= 1;
  tx[c].records := tx[c].records + 1;
end;

rule "record arrives"
  tx[c].records > 0
==>
begin
  tx[c].records := tx[c].records - 1;
  rx[c].held := rx[c].held + 1;
end;
end;

ruleset s: 0..SLOTS-1 do
rule "update reaches the transmitter"
  wire[s].valid
==>
var c: chan_t;
begin
  c := wire[s].chan;
  if wire[s].lag < tx[c].lag then
    tx[c].avail := tx[c].avail + tx[c].lag - wire[s].lag;
    tx[c].ready := tx[c].avail >= 1;
    tx[c].lag := wire[s].lag;
  end;
  lose(s);
  tidy();
end;

rule "wire loses update"
  wire[s].valid
==>
begin
  lose(s);
  tidy();
end;
end;

rule "repeat comes due"
  rdue < rcount
==>
begin
  rdue := rdue + 1;
end;

-- =============================================================================
-- Receive cycle of mc_credgen: take, update stage, next pair, append stage
-- =============================================================================

-- Only one link.init pulses, because a later one would refill the queue and
-- mask a liveness failure.
ruleset take: boolean; read: mask_t; init: boolean do
rule "receive cycle"
  (!init | (!take & read = 0 & !restarted)) &
  (forall c: chan_t do !bit(read, c) | rx[c].held > 0 end)
==>
var was_pending : array [chan_t] of boolean;
var popped      : array [chan_t] of boolean;
var changed     : array [chan_t] of boolean;
var chan        : array [0..1] of chan_t;
var pushed      : array [0..1] of boolean;
var was_repeat  : array [chan_t] of boolean;
var calendar    : 0..2;
var next_gap    : gap_t;
var next_boost  : fill_t;
var due         : boolean;
begin
  for i: chan_t do
    was_pending[i] := rx[i].pending;
    was_repeat[i] := rx[i].repeat;
    popped[i] := false;
    changed[i] := false;
  end;

  -- header take
  calendar := 0;
  if take then
    for k: 0..1 do
      switch offer[k]
      case FROM_QUEUE:
        chan[k] := queue[0];
        pop_queue();
        popped[chan[k]] := true;
      case FROM_REPEAT:
        chan[k] := repeats[0];
        pop_repeat();
      case FROM_CALENDAR:
        chan[k] := cal;
        cal := (cal + 1) % CHANNELS;
        calendar := calendar + 1;
      end;
    end;

    assert gap < GAP_NORMAL | calendar > 0 "header without calendar slot past the gap";

    -- a queue take is repeated unless a repeat of its channel still waits
    for k: 0..1 do
      if offer[k] = FROM_QUEUE then
        pushed[k] := !was_repeat[chan[k]] |
                     (offer[1-k] = FROM_REPEAT & chan[1-k] = chan[k]);
        cover "queue take meets the repeat of its channel"
          was_repeat[chan[k]] & offer[1-k] = FROM_REPEAT & chan[1-k] = chan[k];
      else
        pushed[k] := false;
      end;
    end;
    for k: 0..1 do
      if offer[k] = FROM_REPEAT then
        rx[chan[k]].repeat := false;
        rx[chan[k]].owed := false;
      end;
    end;
    for k: 0..1 do
      if pushed[k] then
        repeats[rcount] := chan[k];
        rcount := rcount + 1;
        rx[chan[k]].repeat := true;
      end;
      if offer[k] = FROM_QUEUE then
        rx[chan[k]].pending := false;
        rx[chan[k]].owed := true;
        rx[chan[k]].unqueued := false;
      end;
      send(chan[k]);
    end;
  end;

  -- calendar gap and boosted sweep
  next_gap := gap;
  if take then
    if calendar > 0 then
      next_gap := 0;
    elsif gap < GAP_NORMAL then
      next_gap := gap + 1;
    end;
  end;
  if init then
    next_boost := CHANNELS;
  elsif boost > calendar then
    next_boost := boost - calendar;
  else
    next_boost := 0;
  end;
  if !init & boost > 0 & next_boost = 0 then
    assert forall c: chan_t do rx[c].swept end "boosted sweep missed a channel";
  end;
  gap := next_gap;
  boost := next_boost;
  due := (boost > 0) ? gap >= GAP_BOOST : gap >= GAP_NORMAL;

  -- update stage on the registered frees
  for i: chan_t do
    if rx[i].freed then
      raise(i);
      changed[i] := true;
    end;
  end;

  choose(due);

  -- append stage writes the marks of the previous cycle
  for j: chan_t do
    if j < acount then
      queue[qcount] := append[j];
      qcount := qcount + 1;
      undefine append[j];
    end;
  end;
  acount := 0;

  -- a change marks its channel when not pending or when its entry left now
  for i: chan_t do
    if changed[i] then
      cover "change lands in the cycle its entry is taken"
        was_pending[i] & popped[i];
      if !was_pending[i] | popped[i] then
        append[acount] := i;
        acount := acount + 1;
      end;
      rx[i].pending := true;
      rx[i].dirty := true;
      rx[i].unqueued := true;
    end;
  end;

  -- link.init: L = F + T, the transmitter zeroed, the link emptied
  if init then
    for i: chan_t do
      tx[i].lag := WINDOW - rx[i].held;
      tx[i].avail := 0;
      tx[i].ready := false;
      tx[i].records := 0;
    end;
    for s: 0..SLOTS-1 do
      lose(s);
    end;
    refill();
    restarted := true;
  end;

  -- cell reads registered as free events
  for i: chan_t do
    rx[i].freed := bit(read, i);
    if rx[i].freed then
      rx[i].held := rx[i].held - 1;
    end;
  end;
  tidy();
end;
end;

-- =============================================================================
-- Start after initialization: L = T, every channel queued in order
-- =============================================================================

startstate
begin
  for c: chan_t do
    tx[c].lag := WINDOW;
    tx[c].avail := 0;
    tx[c].ready := false;
      tx[c].records := 0;
    rx[c].held := 0;
    rx[c].freed := false;
  end;
  for s: 0..SLOTS-1 do
    lose(s);
  end;
  cal := 0;
  gap := 0;
  refill();
  restarted := false;
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "credit conserved per channel"
  forall c: chan_t do
    tx[c].lag + tx[c].avail + tx[c].records + rx[c].held +
    (rx[c].freed ? 1 : 0) = WINDOW
  end;

invariant "pending bit set exactly for queued channels"
  forall c: chan_t do
    rx[c].pending = ((exists k: chan_t do k < qcount & queue[k] = c end) |
                     (exists k: chan_t do k < acount & append[k] = c end))
  end;

invariant "no channel queued twice"
  forall k: chan_t do
    forall j: chan_t do
      (k < j & j < qcount -> queue[k] != queue[j]) &
      (k < acount & j < qcount -> append[k] != queue[j]) &
      (k < j & j < acount -> append[k] != append[j])
    end
  end;

invariant "unsent limit is pending"
  forall c: chan_t do
    rx[c].dirty -> rx[c].pending
  end;

invariant "repeat bit set exactly for repeated channels"
  forall c: chan_t do
    rx[c].repeat = (exists k: chan_t do k < rcount & repeats[k] = c end)
  end;

invariant "queue take has its repeat"
  forall c: chan_t do
    rx[c].owed -> rx[c].repeat
  end;

liveness "every limit reaches the transmitter"
  forall c: chan_t do
    tx[c].lag = 0
  end;

liveness "every change leaves through the queue"
  forall c: chan_t do
    !rx[c].unqueued
  end;

liveness "every queue take is repeated"
  forall c: chan_t do
    !rx[c].owed
  end;

liveness "a sender with credit sends"
  forall c: chan_t do
    tx[c].avail = 0
  end;
