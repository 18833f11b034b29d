-- =============================================================================
-- mc_credit.m : credit pipeline, scheduler to receive buffer and back
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  CHANNELS  : 2;
  MODULUS   : 8;   -- 2^cred_bits
  HALF      : 4;   -- 2^(cred_bits-1), accepted steps are 1 to HALF-1
  BUF_CELLS : 3;   -- receive buffer
  RESV      : 1;   -- reservation per channel
  CAP       : 1;   -- borrow cap per channel
  WIN_MAX   : 2;   -- RESV + CAP, must stay below HALF
  SHARE_DIV : 1;   -- 2^share_shift
  FLOOR     : 1;   -- credit kept by an idle channel
  REL_MAX   : 1;   -- largest release record
  SLOTS     : 2;   -- updates on the wire, two as the transmit rule expects
  FREE_MAX  : 2;   -- frees per cycle
  COMBOS    : 9;   -- (FREE_MAX+1)^CHANNELS
  NONE      : CHANNELS;
  REPEATS   : false; -- repeat queue and due slots

-- =============================================================================
-- Types
-- =============================================================================

type
  chan_t   : 0..CHANNELS-1;
  opt_t    : 0..CHANNELS;   -- channel or NONE
  fill_t   : 0..CHANNELS;
  value_t  : 0..MODULUS-1;
  credit_t : 0..WIN_MAX;
  cells_t  : 0..BUF_CELLS;
  slot_t   : 0..SLOTS-1;
  level_t  : 0..2;          -- avail_ge1 and avail_ge2 as one level
  source_t : enum { FROM_REPEAT, FROM_QUEUE, FROM_CALENDAR };

  update_t: record
    valid : boolean;
    chan  : chan_t;
    limit : value_t;
  end;

  -- mc_txcred and the scheduler's view of one channel
  tx_t: record
    limit : value_t;    -- last accepted limit L
    avail : credit_t;   -- A register read by the pick
    incr  : credit_t;   -- accepted increase, added to A next cycle
  end;

  -- records and release records between grant and receive buffer
  flight_t: record
    records : credit_t;
    release : 0..REL_MAX;
  end;

  -- mc_credgen registers of one channel
  rx_t: record
    limit   : value_t;   -- advertised limit L
    unused  : credit_t;  -- U = L - R
    held    : cells_t;   -- occupied cells R - F
    window  : RESV..WIN_MAX;
    avail   : level_t;   -- avail bitmaps seen by mc_rxbuf
    dirty   : boolean;   -- L differs from the last limit taken into a header
    pending : boolean;   -- in the changed queue or its append stage
    repeat  : boolean;   -- in the repeat queue
  end;

  -- event register in front of the update stage
  event_t: record
    recv      : array [0..1] of opt_t;   -- receive slots in order
    free      : array [chan_t] of 0..FREE_MAX;
    rel_chan  : opt_t;
    rel_count : 0..REL_MAX;
  end;

var
  tx      : array [chan_t] of tx_t;
  flight  : array [chan_t] of flight_t;
  rx      : array [chan_t] of rx_t;
  evt     : event_t;
  wire    : array [slot_t] of update_t;
  queue   : array [chan_t] of chan_t;
  qcount  : fill_t;
  append  : array [chan_t] of chan_t;   -- marked by the update stage
  acount  : fill_t;
  repeats : array [chan_t] of chan_t;
  rcount  : fill_t;
  rdue    : fill_t;                     -- repeats due, counted from the head
  cal     : chan_t;
  cal_due : boolean;
  offer   : array [0..1] of source_t;   -- sources of the offered pair

-- =============================================================================
-- Helpers
-- =============================================================================

function moddiff(a: value_t; b: value_t): value_t;
begin
  return (a + MODULUS - b) % MODULUS;
end;

function digit(v: 0..COMBOS-1; c: chan_t): 0..FREE_MAX;
begin
  if c = 0 then
    return v % (FREE_MAX + 1);
  else
    return v / (FREE_MAX + 1);
  end;
end;

function pool_free(): 0..BUF_CELLS;
var sum: 0..BUF_CELLS * 2;
begin
  sum := 0;
  for c: chan_t do
    sum := sum + rx[c].window;
  end;
  assert sum <= BUF_CELLS "sum of windows exceeds buffer";
  return BUF_CELLS - sum;
end;

function receives(r0: opt_t; r1: opt_t; c: chan_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if r0 = c then
    n := n + 1;
  end;
  if r1 = c then
    n := n + 1;
  end;
  return n;
end;

-- Receives and release credits of the event register, not yet in U
function staged(c: chan_t): 0..2 + REL_MAX;
var n: 0..2 + REL_MAX;
begin
  n := receives(evt.recv[0], evt.recv[1], c);
  if evt.rel_chan = c then
    n := n + evt.rel_count;
  end;
  return n;
end;

function level(v: 0..WIN_MAX): level_t;
begin
  if v > 2 then
    return 2;
  else
    return v;
  end;
end;

procedure lose(s: slot_t);
begin
  wire[s].valid := false;
  undefine wire[s].chan;
  undefine wire[s].limit;
end;

-- Header slot: a full wire loses the update
procedure send(c: chan_t);
var placed: boolean;
begin
  placed := false;
  for s: slot_t do
    if !placed & !wire[s].valid then
      wire[s].valid := true;
      wire[s].chan  := c;
      wire[s].limit := rx[c].limit;
      placed := true;
    end;
  end;
  rx[c].dirty := false;
end;

-- Rotate every limit so that the advertised one reads zero. Every compare
-- in the model is modular, so this only merges states that behave alike.
procedure normalize();
var base: value_t;
begin
  for c: chan_t do
    base := rx[c].limit;
    tx[c].limit := moddiff(tx[c].limit, base);
    for s: slot_t do
      if wire[s].valid then
        if wire[s].chan = c then
          wire[s].limit := moddiff(wire[s].limit, base);
        end;
      end;
    end;
    rx[c].limit := 0;
  end;
end;

-- Transmit side acceptance, second update compared against the first
procedure accept(s: slot_t; var incr: credit_t);
var step: value_t;
var c: chan_t;
begin
  c    := wire[s].chan;
  step := moddiff(wire[s].limit, tx[c].limit);
  if step >= 1 & step <= HALF - 1 then
    assert moddiff(rx[c].limit, wire[s].limit) < moddiff(rx[c].limit, tx[c].limit)
      "accepted limit moves backward";
    tx[c].limit := wire[s].limit;
    incr := incr + step;
  end;
end;

-- Next pair, chosen from the queues as left by this cycle's take
procedure choose();
var used_repeat: 0..2;
var used_queue : 0..2;
begin
  used_repeat := 0;
  used_queue  := 0;

  if rdue > 0 then
    offer[0] := FROM_REPEAT;
    used_repeat := 1;
  elsif qcount > 0 then
    offer[0] := FROM_QUEUE;
    used_queue := 1;
  elsif rcount > 0 then
    offer[0] := FROM_REPEAT;
    used_repeat := 1;
  else
    offer[0] := FROM_CALENDAR;
  end;

  if cal_due then
    offer[1] := FROM_CALENDAR;
  elsif rdue > used_repeat then
    offer[1] := FROM_REPEAT;
  elsif qcount > used_queue then
    offer[1] := FROM_QUEUE;
  elsif rcount > used_repeat then
    offer[1] := FROM_REPEAT;
  else
    offer[1] := FROM_CALENDAR;
  end;
end;

-- =============================================================================
-- Transmit cycle: pick, consume, accept updates from ret
-- =============================================================================

-- pick: 0 none, 1..2C data record bursts, 2C+1..3C release
-- order: 0 no update, 1 slot 0, 2 slot 1, 3 slot 0 then 1, 4 slot 1 then 0
ruleset pick: 0..3*CHANNELS; order: 0..4 do
rule "transmit cycle"
  (pick = 0 |
   (pick <= 2*CHANNELS &
    tx[(pick-1)/2].avail >= (pick-1)%2 + 1) |
   (pick > 2*CHANNELS &
    tx[pick-2*CHANNELS-1].avail > FLOOR &
    flight[pick-2*CHANNELS-1].release = 0)) &
  (order != 1 | wire[0].valid) &
  (order != 2 | wire[1].valid) &
  (order < 3 | (wire[0].valid & wire[1].valid))
==>
var incr: array [chan_t] of credit_t;
var c: chan_t;
var n: 0..WIN_MAX;
begin
  -- consumption at the grant, earlier increases land now
  for i: chan_t do
    tx[i].avail := tx[i].avail + tx[i].incr;
    incr[i] := 0;
  end;

  if pick >= 1 & pick <= 2*CHANNELS then
    c := (pick-1)/2;
    n := (pick-1)%2 + 1;
    tx[c].avail := tx[c].avail - n;
    flight[c].records := flight[c].records + n;
  elsif pick > 2*CHANNELS then
    c := pick-2*CHANNELS-1;
    n := tx[c].avail - FLOOR;
    if n > REL_MAX then
      n := REL_MAX;
    end;
    tx[c].avail := tx[c].avail - n;
    flight[c].release := n;
  end;

  -- two updates per cycle from ret, in either order
  switch order
  case 1:
    accept(0, incr[wire[0].chan]);
  case 2:
    accept(1, incr[wire[1].chan]);
  case 3:
    accept(0, incr[wire[0].chan]);
    accept(1, incr[wire[1].chan]);
  case 4:
    accept(1, incr[wire[1].chan]);
    accept(0, incr[wire[0].chan]);
  end;
  if order = 1 | order >= 3 then
    lose(0);
  end;
  if order >= 2 then
    lose(1);
  end;

  for i: chan_t do
    tx[i].incr := incr[i];
  end;
end;
end;

-- =============================================================================
-- Receive cycle of mc_credgen: header take, update stage of the registered
-- events, early avail, append stage, next pair, new events registered
-- =============================================================================

ruleset r0: 0..CHANNELS; r1: 0..CHANNELS; free: 0..COMBOS-1;
        rel: 0..CHANNELS; take: boolean do
rule "receive cycle"
  (r1 = NONE | r0 != NONE) &
  digit(free, 0) + digit(free, 1) <= FREE_MAX &
  (forall c: chan_t do
     receives(r0, r1, c) <= flight[c].records &
     digit(free, c) + evt.free[c] <= rx[c].held
   end) &
  (rel = NONE | flight[rel].release > 0)
==>
var grow    : array [chan_t] of 0..2;
var shrink  : 0..FREE_MAX;
var fall    : 0..REL_MAX;
var count   : 0..REL_MAX;
var raise   : 0..WIN_MAX + REL_MAX + FREE_MAX;
var unused  : array [chan_t] of credit_t;
var changed : array [chan_t] of boolean;
var popped  : array [chan_t] of boolean;
var queued  : array [chan_t] of boolean;
var owned   : boolean;
var spare   : 0..BUF_CELLS;
var share   : 0..BUF_CELLS;
var borrow  : 0..CAP + 2;
var nth     : 0..2;
var early   : -(2 * WIN_MAX)..WIN_MAX;
var c       : chan_t;
begin
  -- header take reads the limit registers before this cycle's write
  for i: chan_t do
    popped[i] := false;
    queued[i] := rx[i].pending;
  end;
  if take then
    for k: 0..1 do
      switch offer[k]
      case FROM_QUEUE:
        assert qcount > 0 "offered queue entry missing";
        c := queue[0];
        for j: chan_t do
          if j + 1 < qcount then
            queue[j] := queue[j+1];
          end;
        end;
        qcount := qcount - 1;
        undefine queue[qcount];
        rx[c].pending := false;
        popped[c] := true;
        if REPEATS & !rx[c].repeat then
          repeats[rcount] := c;
          rcount := rcount + 1;
          rx[c].repeat := true;
        end;
      case FROM_REPEAT:
        assert rcount > 0 "offered repeat missing";
        c := repeats[0];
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
        rx[c].repeat := false;
      case FROM_CALENDAR:
        c := cal;
        cal := (cal + 1) % CHANNELS;
        cal_due := false;
      end;
      send(c);
    end;
  end;

  -- update stage, growth in receive slot order against the registered
  -- pool_free: the n-th receive grows only while pool_free is at least n
  spare := pool_free();
  share := spare / SHARE_DIV;
  for i: chan_t do
    grow[i] := 0;
  end;
  nth := 0;
  for k: 0..1 do
    if evt.recv[k] != NONE then
      nth := nth + 1;
      c := evt.recv[k];
      borrow := rx[c].window - RESV + grow[c];
      if borrow < share & borrow < CAP & spare >= nth then
        grow[c] := grow[c] + 1;
      end;
    end;
  end;

  for i: chan_t do
    count := 0;
    if evt.rel_chan = i then
      count := evt.rel_count;
    end;
    borrow := rx[i].window - RESV + grow[i];
    shrink := 0;
    if borrow > share then
      shrink := borrow - share;
      if shrink > evt.free[i] then
        shrink := evt.free[i];
      end;
    end;
    fall := count;
    if fall > borrow - shrink then
      fall := borrow - shrink;
    end;
    raise := grow[i] + (evt.free[i] - shrink) + (count - fall);
    owned := staged(i) + evt.free[i] > 0;

    unused[i] := rx[i].unused + raise - staged(i);

    -- records of this cycle, checked by mc_rxbuf against the bitmaps
    if receives(r0, r1, i) > rx[i].avail then
      error "legal record refused by the avail bitmap";
    end;
    if receives(r0, r1, i) + flight[i].release * (rel = i ? 1 : 0) > unused[i] then
      error "receive overflow";
    end;

    -- early avail from U less every staged decrement, increases a cycle later
    if receives(r0, r1, i) > 0 | rel = i then
      early := rx[i].unused - staged(i) - receives(r0, r1, i);
      if rel = i then
        early := early - flight[i].release;
      end;
      if early < 0 then
        early := 0;
      end;
      rx[i].avail := level(early);
    elsif owned then
      rx[i].avail := level(unused[i]);
    end;

    rx[i].unused := unused[i];
    rx[i].held   := rx[i].held + receives(evt.recv[0], evt.recv[1], i) - evt.free[i];
    rx[i].window := rx[i].window + grow[i] - shrink - fall;
    rx[i].limit  := (rx[i].limit + raise) % MODULUS;
    changed[i]   := raise > 0;
  end;

  -- append stage writes last cycle's marks, then the pair is chosen from
  -- the queue as left by the take
  choose();
  for j: chan_t do
    if j < acount then
      queue[qcount] := append[j];
      qcount := qcount + 1;
      undefine append[j];
    end;
  end;
  acount := 0;

  -- a change marks its channel when not pending or when its entry was
  -- taken in this cycle
  for i: chan_t do
    if changed[i] then
      if !queued[i] | popped[i] then
        append[acount] := i;
        acount := acount + 1;
      end;
      rx[i].pending := true;
      rx[i].dirty   := true;
    end;
  end;

  -- an update that would read as ahead of L has outlived the wire
  for i: chan_t do
    for s: slot_t do
      if wire[s].valid then
        if wire[s].chan = i & moddiff(rx[i].limit, wire[s].limit) >= HALF then
          lose(s);
        end;
      end;
    end;
  end;

  -- register this cycle's events
  for i: chan_t do
    flight[i].records := flight[i].records - receives(r0, r1, i);
    evt.free[i] := digit(free, i);
  end;
  evt.recv[0] := r0;
  evt.recv[1] := r1;
  evt.rel_chan := rel;
  evt.rel_count := 0;
  if rel != NONE then
    evt.rel_count := flight[rel].release;
    flight[rel].release := 0;
  end;

  normalize();
end;
end;

-- =============================================================================
-- Timers: a repeat or the calendar comes due
-- =============================================================================

rule "repeat comes due"
  REPEATS & rdue < rcount
==>
begin
  rdue := rdue + 1;
end;

rule "calendar comes due"
  REPEATS & !cal_due
==>
begin
  cal_due := true;
end;

-- =============================================================================
-- Wire loss
-- =============================================================================

ruleset s: slot_t do
rule "wire loses update"
  wire[s].valid
==>
begin
  lose(s);
end;
end;

-- =============================================================================
-- Start after initialization: T = reservation, L = T, every channel queued
-- =============================================================================

startstate
begin
  for c: chan_t do
    tx[c].limit := 0;
    tx[c].avail := 0;
    tx[c].incr  := 0;
    flight[c].records := 0;
    flight[c].release := 0;
    rx[c].limit   := RESV;
    rx[c].unused  := RESV;
    rx[c].held    := 0;
    rx[c].window  := RESV;
    rx[c].avail   := level(RESV);
    rx[c].dirty   := true;
    rx[c].pending := true;
    rx[c].repeat  := false;
    queue[c] := c;
    undefine append[c];
    undefine repeats[c];
    evt.free[c] := 0;
  end;
  evt.recv[0] := NONE;
  evt.recv[1] := NONE;
  evt.rel_chan := NONE;
  evt.rel_count := 0;
  qcount := CHANNELS;
  acount := 0;
  rcount := 0;
  rdue := 0;
  cal := 0;
  cal_due := false;
  for s: slot_t do
    lose(s);
  end;
  choose();
  normalize();
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "credit conserved per channel"
  forall c: chan_t do
    moddiff(rx[c].limit, tx[c].limit) + tx[c].avail + tx[c].incr +
    flight[c].records + flight[c].release + staged(c) = rx[c].unused
  end;

invariant "window covers held and advertised cells"
  forall c: chan_t do
    rx[c].unused + rx[c].held = rx[c].window
  end;

invariant "buffer never overcommitted"
  pool_free() >= 0;

invariant "unsent limit is pending"
  forall c: chan_t do
    rx[c].dirty -> rx[c].pending
  end;

invariant "avail bitmap within unused credit"
  forall c: chan_t do
    rx[c].avail + staged(c) <= rx[c].unused
  end;

invariant "available credit within half range"
  forall c: chan_t do
    tx[c].avail + tx[c].incr < HALF
  end;

invariant "pending bit set exactly for queued or appended channels"
  forall c: chan_t do
    rx[c].pending = ((exists k: chan_t do k < qcount & queue[k] = c end) |
                     (exists k: chan_t do k < acount & append[k] = c end))
  end;

invariant "no channel queued twice"
  forall c: chan_t do
    forall k: chan_t do
      forall j: chan_t do
        (k < j & j < qcount -> queue[k] != queue[j]) &
        (k < acount & j < qcount -> append[k] != queue[j]) &
        (k < j & j < acount -> append[k] != append[j])
      end
    end
  end;

invariant "repeat bit set exactly for repeated channels"
  forall c: chan_t do
    rx[c].repeat = (exists k: chan_t do k < rcount & repeats[k] = c end)
  end;

liveness "every credit returns and every channel can send"
  forall c: chan_t do
    tx[c].limit = rx[c].limit & tx[c].avail >= 1
  end;
