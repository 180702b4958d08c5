-- ============================================================================
-- replay.m : go-back-N link replay at message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  SEQ_MOD      : 8;      -- sequence numbers modulo
  WINDOW       : 4;      -- replay buffer entries
  MESSAGES     : 10;     -- DATA flits submitted by the upper layer
  FORWARD_CAP  : 3;      -- DATA channel, flits in flight
  RETURN_CAP   : 2;      -- ack channel, flits in flight
  FAULT_LIMIT  : 3;      -- corrupted or dropped flits, both directions
  RETRAIN_RUN  : 3;      -- consecutive replays without ack progress
  EARLY_TIMER  : true;   -- replay timer may expire with flits still in flight

type
  seq_t      : 0 .. SEQ_MOD - 1;
  slot_t     : 0 .. WINDOW - 1;
  count_t    : 0 .. MESSAGES;
  payload_t  : 0 .. MESSAGES - 1;
  fwd_idx_t  : 0 .. FORWARD_CAP - 1;
  ret_idx_t  : 0 .. RETURN_CAP - 1;

  data_flit_t : record
    seq     : seq_t;
    payload : payload_t;
  end;

  ack_flit_t : record
    ack : seq_t;
    nak : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- transmitter
  tx_next      : seq_t;
  tx_una       : seq_t;
  tx_buffer    : array [slot_t] of payload_t;
  tx_replay    : boolean;
  tx_read      : seq_t;
  tx_fails     : 0 .. RETRAIN_RUN;

  -- receiver
  rx_expect    : seq_t;
  rx_discard   : boolean;
  rx_nak_due   : boolean;
  rx_ack_due   : boolean;

  -- channels
  fwd          : array [fwd_idx_t] of data_flit_t;
  fwd_count    : 0 .. FORWARD_CAP;
  ret          : array [ret_idx_t] of ack_flit_t;
  ret_count    : 0 .. RETURN_CAP;

  -- ghosts
  submitted    : count_t;
  delivered    : count_t;
  faults       : 0 .. FAULT_LIMIT;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function inc(s : seq_t) : seq_t;
begin
  return (s + 1) % SEQ_MOD;
end;

function dec(s : seq_t) : seq_t;
begin
  return (s + SEQ_MOD - 1) % SEQ_MOD;
end;

function distance(first : seq_t; last : seq_t) : 0 .. SEQ_MOD - 1;
begin
  return (last + SEQ_MOD - first) % SEQ_MOD;
end;

function outstanding() : 0 .. SEQ_MOD - 1;
begin
  return distance(tx_una, tx_next);
end;

procedure push_fwd(s : seq_t; p : payload_t);
begin
  assert fwd_count < FORWARD_CAP "forward channel overflow";
  fwd[fwd_count].seq := s;
  fwd[fwd_count].payload := p;
  fwd_count := fwd_count + 1;
end;

procedure pop_fwd();
begin
  for i : fwd_idx_t do
    if i < fwd_count - 1 then
      fwd[i] := fwd[i + 1];
    end;
  end;
  fwd_count := fwd_count - 1;
  undefine fwd[fwd_count];
end;

procedure push_ret(a : seq_t; n : boolean);
begin
  assert ret_count < RETURN_CAP "return channel overflow";
  ret[ret_count].ack := a;
  ret[ret_count].nak := n;
  ret_count := ret_count + 1;
end;

procedure pop_ret();
begin
  for i : ret_idx_t do
    if i < ret_count - 1 then
      ret[i] := ret[i + 1];
    end;
  end;
  ret_count := ret_count - 1;
  undefine ret[ret_count];
end;

-- cumulative ack: free every entry up to and including a
procedure apply_ack(a : seq_t);
begin
  assert distance(dec(tx_una), a) <= outstanding() "ack outside the window";
  if a != dec(tx_una) then
    while tx_una != inc(a) do
      undefine tx_buffer[tx_una % WINDOW];
      tx_una := inc(tx_una);
    end;
    tx_fails := 0;
  end;

  -- read pointer never trails the ack pointer, its entries are freed
  if tx_replay then
    if distance(tx_una, tx_read) > distance(tx_una, tx_next) then
      tx_read := tx_una;
    end;
    if tx_read = tx_next then
      tx_replay := false;
      undefine tx_read;
    end;
  end;
end;

procedure clear_channels();
begin
  undefine fwd;
  fwd_count := 0;
  undefine ret;
  ret_count := 0;
end;

-- retrain: channels flushed, resume handshake carries the receiver ack
procedure retrain();
begin
  clear_channels();
  rx_discard := false;
  rx_nak_due := false;
  rx_ack_due := false;
  tx_fails := 0;
  tx_replay := false;
  undefine tx_read;
  apply_ack(dec(rx_expect));
  if outstanding() > 0 then
    tx_replay := true;
    tx_read := tx_una;
  end;
  cover "retrain requested" true;
end;

procedure start_replay();
begin
  if tx_fails + 1 = RETRAIN_RUN then
    retrain();
  else
    tx_fails := tx_fails + 1;
    tx_replay := true;
    tx_read := tx_una;
  end;
end;

-- ----------------------------------------------------------------------------
-- Transmitter
-- ----------------------------------------------------------------------------

rule "tx new data"
  !tx_replay & outstanding() < WINDOW & submitted < MESSAGES & fwd_count < FORWARD_CAP
==>
begin
  assert isundefined(tx_buffer[tx_next % WINDOW]) "replay entry overwritten";
  tx_buffer[tx_next % WINDOW] := submitted;
  push_fwd(tx_next, submitted);
  tx_next := inc(tx_next);
  submitted := submitted + 1;
end;

rule "tx replay data"
  tx_replay & fwd_count < FORWARD_CAP
==>
begin
  assert !isundefined(tx_buffer[tx_read % WINDOW]) "replay of a freed entry";
  push_fwd(tx_read, tx_buffer[tx_read % WINDOW]);
  tx_read := inc(tx_read);
  if tx_read = tx_next then
    tx_replay := false;
    undefine tx_read;
  end;
end;

rule "tx replay timer"
  outstanding() > 0 & (EARLY_TIMER | (fwd_count = 0 & ret_count = 0))
==>
begin
  start_replay();
end;

rule "tx receive ack"
  ret_count > 0
==>
var
  flit : ack_flit_t;
begin
  flit := ret[0];
  pop_ret();
  apply_ack(flit.ack);

  -- NAK asks for tx_una; during a replay restart only when already resent
  if flit.nak & outstanding() > 0 then
    if !tx_replay then
      start_replay();
    elsif tx_read != tx_una then
      cover "NAK during replay restarts" true;
      start_replay();
    else
      cover "NAK during replay ignored" true;
    end;
  end;
end;

rule "return flit corrupted or dropped"
  ret_count > 0 & faults < FAULT_LIMIT
==>
begin
  cover "only ack corrupted"
    ret_count = 1 & !ret[0].nak & !rx_ack_due & !rx_nak_due & delivered = MESSAGES;
  pop_ret();
  faults := faults + 1;
end;

-- ----------------------------------------------------------------------------
-- Receiver
-- ----------------------------------------------------------------------------

rule "rx receive good"
  fwd_count > 0
==>
var
  flit : data_flit_t;
  gap  : 0 .. SEQ_MOD - 1;
begin
  flit := fwd[0];
  pop_fwd();
  gap := distance(rx_expect, flit.seq);
  if gap = 0 then
    assert flit.payload = delivered "DATA delivered out of order or twice";
    delivered := delivered + 1;
    rx_expect := inc(rx_expect);
    rx_discard := false;
    rx_ack_due := true;
  elsif gap >= SEQ_MOD - WINDOW then
    rx_ack_due := true;
  else
    assert gap < WINDOW "sequence outside both windows";
    if !rx_discard then
      rx_discard := true;
      rx_nak_due := true;
    end;
  end;
end;

rule "rx receive corrupted"
  fwd_count > 0 & faults < FAULT_LIMIT
==>
begin
  pop_fwd();
  faults := faults + 1;
  if !rx_discard then
    rx_discard := true;
    rx_nak_due := true;
  end;
end;

rule "forward flit dropped"
  fwd_count > 0 & faults < FAULT_LIMIT
==>
begin
  pop_fwd();
  faults := faults + 1;
end;

rule "rx send nak"
  rx_nak_due & ret_count < RETURN_CAP
==>
begin
  push_ret(dec(rx_expect), true);
  rx_nak_due := false;
  rx_ack_due := false;
end;

rule "rx send ack"
  rx_ack_due & !rx_nak_due & ret_count < RETURN_CAP
==>
begin
  push_ret(dec(rx_expect), false);
  rx_ack_due := false;
end;

-- ----------------------------------------------------------------------------
-- End state
-- ----------------------------------------------------------------------------

rule "quiescent"
  submitted = MESSAGES & delivered = MESSAGES & outstanding() = 0
  & fwd_count = 0 & ret_count = 0 & !rx_ack_due & !rx_nak_due
==>
begin
end;

startstate
begin
  tx_next := 0;
  tx_una := 0;
  undefine tx_buffer;
  tx_replay := false;
  undefine tx_read;
  tx_fails := 0;
  rx_expect := 0;
  rx_discard := false;
  rx_nak_due := false;
  rx_ack_due := false;
  clear_channels();
  submitted := 0;
  delivered := 0;
  faults := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "window never above W"
  outstanding() <= WINDOW;

invariant "next sequence follows the submissions"
  tx_next = submitted % SEQ_MOD;

invariant "replay buffer holds exactly the unacknowledged flits"
  forall k : slot_t do
    (k < outstanding() -> tx_buffer[(tx_una + k) % WINDOW] = submitted - outstanding() + k)
    & (k >= outstanding() -> isundefined(tx_buffer[(tx_una + k) % WINDOW]))
  end;

invariant "acknowledged implies delivered"
  submitted - outstanding() <= delivered & delivered <= submitted;

invariant "replay read pointer inside the window"
  tx_replay -> distance(tx_una, tx_read) < outstanding();

liveness "everything delivered and acknowledged"
  delivered = MESSAGES & outstanding() = 0;

cover "sequence wrap delivered"
  delivered = MESSAGES & outstanding() = 0;
