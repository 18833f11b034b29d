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
  BUF_CELLS : 4;   -- receive buffer
  RESV      : 1;   -- reservation per channel
  CAP       : 2;   -- borrow cap per channel
  WIN_MAX   : 3;   -- RESV + CAP, must stay below HALF
  SHARE_DIV : 1;   -- 2^share_shift
  FLOOR     : 1;   -- credit kept by an idle channel
  REL_MAX   : 2;   -- largest release record
  SLOTS     : 2;   -- updates on the wire at once
  RECV_MAX  : 2;   -- receives per cycle
  FREE_MAX  : 2;   -- frees per cycle
  COMBOS    : 9;   -- (RECV_MAX+1)^CHANNELS

type
  chan_t  : 0..CHANNELS-1;
  value_t : 0..MODULUS-1;
  credit_t: 0..WIN_MAX;
  cells_t : 0..BUF_CELLS;
  slot_t  : 0..SLOTS-1;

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

  -- mc_credgen state of one channel
  rx_t: record
    limit  : value_t;   -- advertised limit L
    unused : credit_t;  -- L - R
    held   : cells_t;   -- cells received and not yet freed
    window : RESV..WIN_MAX;
    dirty  : boolean;   -- L changed since it last went into a header
    queued : boolean;
  end;

var
  tx     : array [chan_t] of tx_t;
  flight : array [chan_t] of flight_t;
  rx     : array [chan_t] of rx_t;
  wire   : array [slot_t] of update_t;
  queue  : array [chan_t] of chan_t;
  qcount : 0..CHANNELS;
  cal    : chan_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function moddiff(a: value_t; b: value_t): value_t;
begin
  return (a + MODULUS - b) % MODULUS;
end;

function digit(v: 0..COMBOS-1; c: chan_t): 0..RECV_MAX;
var d: 0..COMBOS-1;
begin
  d := v;
  for i: chan_t do
    if i < c then
      d := d / (RECV_MAX + 1);
    end;
  end;
  return d % (RECV_MAX + 1);
end;

function digits(v: 0..COMBOS-1): 0..RECV_MAX * CHANNELS;
var sum: 0..RECV_MAX * CHANNELS;
begin
  sum := 0;
  for c: chan_t do
    sum := sum + digit(v, c);
  end;
  return sum;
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

procedure lose(s: slot_t);
begin
  wire[s].valid := false;
  undefine wire[s].chan;
  undefine wire[s].limit;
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

-- =============================================================================
-- Transmit cycle: pick, consume, accept updates from ret
-- =============================================================================

-- pick: 0 none, 1..2C data record bursts, 2C+1..3C release
ruleset pick: 0..3*CHANNELS; first: 0..SLOTS; second: 0..SLOTS;
        keep_first: boolean; keep_second: boolean do
rule "transmit cycle"
  (pick = 0 |
   (pick <= 2*CHANNELS &
    tx[(pick-1)/2].avail >= (pick-1)%2 + 1) |
   (pick > 2*CHANNELS &
    tx[pick-2*CHANNELS-1].avail > FLOOR &
    flight[pick-2*CHANNELS-1].release = 0)) &
  (first = SLOTS | wire[first].valid) &
  (second = SLOTS | (first != SLOTS & second != first & wire[second].valid)) &
  (first != SLOTS | !keep_first) &
  (second != SLOTS | !keep_second)
==>
var incr: array [chan_t] of credit_t;
var c: chan_t;
var n: 0..REL_MAX;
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

  -- two updates per cycle from ret
  if first != SLOTS then
    accept(first, incr[wire[first].chan]);
  end;
  if second != SLOTS then
    accept(second, incr[wire[second].chan]);
  end;
  if first != SLOTS & !keep_first then
    lose(first);
  end;
  if second != SLOTS & !keep_second then
    lose(second);
  end;

  for i: chan_t do
    tx[i].incr := incr[i];
  end;
end;
end;

-- =============================================================================
-- Receive cycle: combined update of mc_credgen, header take
-- =============================================================================

ruleset recv: 0..COMBOS-1; free: 0..COMBOS-1; rel: 0..CHANNELS;
        take: boolean do
rule "receive cycle"
  (forall c: chan_t do
     digit(recv, c) <= flight[c].records & digit(free, c) <= rx[c].held
   end) &
  digits(recv) <= RECV_MAX &
  digits(free) <= FREE_MAX &
  (rel = CHANNELS | flight[rel].release > 0)
==>
var grow    : array [chan_t] of credit_t;
var shrink  : array [chan_t] of credit_t;
var fall    : array [chan_t] of 0..REL_MAX;
var count   : array [chan_t] of 0..REL_MAX;
var raise   : 0..WIN_MAX + REL_MAX + FREE_MAX;
var spare   : 0..BUF_CELLS;
var share   : 0..BUF_CELLS;
var borrow  : 0..CAP;
var c       : chan_t;
begin
  -- header takes two entries, the calendar fills what the queue leaves
  if take then
    for k: 0..1 do
      if qcount > 0 then
        c := queue[0];
        for j: chan_t do
          if j + 1 < qcount then
            queue[j] := queue[j+1];
          end;
        end;
        qcount := qcount - 1;
        undefine queue[qcount];
        rx[c].queued := false;
        send(c);
      else
        send(cal);
        cal := (cal + 1) % CHANNELS;
      end;
    end;
  end;

  -- growth in channel order, never beyond pool_free
  spare := pool_free();
  share := spare / SHARE_DIV;
  for i: chan_t do
    count[i] := 0;
    if rel = i then
      count[i] := flight[i].release;
    end;
    if digit(recv, i) + count[i] > rx[i].unused then
      error "receive overflow";
    end;
    borrow := rx[i].window - RESV;
    grow[i] := 0;
    for k: 1..RECV_MAX do
      if k <= digit(recv, i) & borrow + grow[i] < share &
         borrow + grow[i] < CAP & spare > 0 then
        grow[i] := grow[i] + 1;
        spare := spare - 1;
      end;
    end;
    shrink[i] := 0;
    if borrow > share then
      shrink[i] := borrow - share;
      if shrink[i] > digit(free, i) then
        shrink[i] := digit(free, i);
      end;
    end;
    fall[i] := count[i];
    if fall[i] > borrow + grow[i] - shrink[i] then
      fall[i] := borrow + grow[i] - shrink[i];
    end;
  end;

  -- apply per channel
  for i: chan_t do
    raise := grow[i] + (digit(free, i) - shrink[i]) + (count[i] - fall[i]);
    rx[i].unused := rx[i].unused + raise - digit(recv, i) - count[i];
    rx[i].held   := rx[i].held + digit(recv, i) - digit(free, i);
    rx[i].window := rx[i].window + grow[i] - shrink[i] - fall[i];
    rx[i].limit  := (rx[i].limit + raise) % MODULUS;
    flight[i].records := flight[i].records - digit(recv, i);
    if rel = i then
      flight[i].release := 0;
    end;

    -- a change in the cycle the entry is taken queues the channel again
    if raise > 0 then
      rx[i].dirty := true;
      if !rx[i].queued then
        queue[qcount] := i;
        qcount := qcount + 1;
        rx[i].queued := true;
      end;
    end;

    -- an update that would read as ahead of L has outlived the wire
    for s: slot_t do
      if wire[s].valid then
        if wire[s].chan = i & moddiff(rx[i].limit, wire[s].limit) >= HALF then
          lose(s);
        end;
      end;
    end;
  end;

  normalize();
end;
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
    rx[c].limit  := RESV;
    rx[c].unused := RESV;
    rx[c].held   := 0;
    rx[c].window := RESV;
    rx[c].dirty  := true;
    rx[c].queued := true;
    queue[c] := c;
  end;
  qcount := CHANNELS;
  cal := 0;
  for s: slot_t do
    lose(s);
  end;
  normalize();
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "credit conserved per channel"
  forall c: chan_t do
    moddiff(rx[c].limit, tx[c].limit) + tx[c].avail + tx[c].incr +
    flight[c].records + flight[c].release = rx[c].unused
  end;

invariant "window covers held and advertised cells"
  forall c: chan_t do
    rx[c].unused + rx[c].held = rx[c].window
  end;

invariant "buffer never overcommitted"
  pool_free() >= 0;

invariant "changed limit is queued"
  forall c: chan_t do
    rx[c].dirty -> rx[c].queued
  end;

invariant "available credit within half range"
  forall c: chan_t do
    tx[c].avail + tx[c].incr < HALF
  end;

invariant "queue matches pending bits"
  forall c: chan_t do
    rx[c].queued = (exists k: chan_t do k < qcount & queue[k] = c end)
  end;

liveness "every credit returns and every channel can send"
  forall c: chan_t do
    tx[c].limit = rx[c].limit & tx[c].avail >= 1
  end;
