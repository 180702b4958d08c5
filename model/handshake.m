-- ============================================================================
-- handshake.m : link bring-up and resume with epochs
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  EPOCHS        : 4;      -- epoch generator range
  SESSIONS      : 4;      -- PARAM entries per side (ghost)
  CHANNEL_CAP   : 2;      -- CTRL and DATA flits in flight per direction
  FAULT_LIMIT   : 2;      -- lost flits plus early loss declarations
  RESET_LIMIT   : 1;      -- controller resets of side 0
  DROP_LIMIT    : 2;      -- PCS lock drops
  RESTART_LIMIT : 1;      -- extra rounds side 0 starts while side 1 waits
  RTT_LIMIT     : 1;      -- RETRAIN_TMO of side 1 in count steps
  SILENT        : true;   -- no flit for 2,048 cycles after a controller reset
  FOLLOW_ROUND  : true;   -- a side left behind in RETRAIN takes the new round
  WHOLE_BOUND   : true;   -- taking the new round keeps the RETRAIN_TMO count

type
  side_t    : 0 .. 1;
  epoch_t   : 0 .. EPOCHS - 1;
  session_t : 0 .. SESSIONS - 1;
  chan_idx_t: 0 .. CHANNEL_CAP - 1;
  state_t   : enum { DISABLED, WAIT_PCS, PARAM, UP, RETRAIN };
  kind_t    : enum { F_PARAM, F_CTRL, F_RESUME, F_DATA };

  -- DATA flits carry no epoch, only the ghost sessions
  flit_t : record
    kind       : kind_t;
    state      : state_t;
    epoch      : epoch_t;
    peer_epoch : epoch_t;
    round      : boolean;
    echo       : boolean;
    session    : session_t;
    peer_sess  : session_t;
  end;

  side_rec_t : record
    state       : state_t;
    silent      : boolean;
    generator   : epoch_t;
    epoch       : epoch_t;
    peer_epoch  : epoch_t;
    have_params : boolean;
    peer_up     : boolean;
    resuming    : boolean;
    have_resume : boolean;
    round       : boolean;
    rtt         : 0 .. RTT_LIMIT;
    age         : 0 .. RTT_LIMIT + 1;   -- ghost, count steps since UP
    session     : session_t;
    peer_sess   : session_t;
    sessions    : 0 .. SESSIONS;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  side      : array [side_t] of side_rec_t;
  chan      : array [side_t] of array [chan_idx_t] of flit_t;   -- indexed by sender
  count     : array [side_t] of 0 .. CHANNEL_CAP;
  faults    : 0 .. FAULT_LIMIT;
  resets    : 0 .. RESET_LIMIT;
  drops     : 0 .. DROP_LIMIT;
  restarts  : 0 .. RESTART_LIMIT;
  peer_lost : boolean;     -- side 1 declared loss during the silence

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function linked(s : side_t) : boolean;
begin
  return side[s].state = UP | side[s].state = RETRAIN;
end;

function sending(s : side_t) : boolean;
begin
  return side[s].state = PARAM | linked(s);
end;

procedure send(s : side_t; k : kind_t);
begin
  chan[s][count[s]].kind := k;
  chan[s][count[s]].state := side[s].state;
  chan[s][count[s]].session := side[s].session;
  if k != F_DATA then
    chan[s][count[s]].epoch := side[s].epoch;
    if !isundefined(side[s].peer_epoch) then
      chan[s][count[s]].peer_epoch := side[s].peer_epoch;
    end;
  end;
  if !isundefined(side[s].peer_sess) then
    chan[s][count[s]].peer_sess := side[s].peer_sess;
  end;
  if k = F_RESUME then
    chan[s][count[s]].round := side[s].round;
    chan[s][count[s]].echo := side[s].have_resume;
  end;
  count[s] := count[s] + 1;
end;

procedure pop(s : side_t);
begin
  for i : chan_idx_t do
    if i < count[s] - 1 then
      chan[s][i] := chan[s][i + 1];
    end;
  end;
  count[s] := count[s] - 1;
  undefine chan[s][count[s]];
end;

procedure clear_link(s : side_t);
begin
  undefine side[s].epoch;
  undefine side[s].peer_epoch;
  side[s].have_params := false;
  side[s].peer_up := false;
  side[s].resuming := false;
  side[s].have_resume := false;
  side[s].round := false;
  undefine side[s].rtt;
  undefine side[s].age;
  undefine side[s].session;
  undefine side[s].peer_sess;
end;

procedure lose(s : side_t);
begin
  if s = 1 & side[0].silent then
    peer_lost := true;
  end;
  side[s].state := WAIT_PCS;
  clear_link(s);
end;

procedure go_up(s : side_t);
begin
  side[s].state := UP;
  side[s].have_resume := false;
  undefine side[s].rtt;
  undefine side[s].age;
end;

-- the RETRAIN_TMO count starts at every entry from UP, side 1 only
procedure start_count(s : side_t);
begin
  if s = 1 then
    side[s].rtt := 0;
    side[s].age := 0;
  end;
end;

procedure enter_retrain(s : side_t);
begin
  side[s].state := RETRAIN;
  side[s].round := !side[s].round;
  side[s].resuming := true;
  side[s].peer_up := false;
  side[s].have_resume := false;
  start_count(s);
end;

procedure flush(s : side_t);
begin
  undefine chan[s];
  count[s] := 0;
end;

-- flit agrees with the epochs this side holds
function current(s : side_t; f : flit_t) : boolean;
begin
  return !isundefined(side[s].peer_epoch) & !isundefined(f.peer_epoch)
         & f.epoch = side[s].peer_epoch & f.peer_epoch = side[s].epoch;
end;

-- an ack taken from this flit must belong to this session
procedure take_ack(s : side_t; f : flit_t);
begin
  assert f.session = side[s].peer_sess & f.peer_sess = side[s].session
    "ack taken from a flit of another session";
end;

-- ----------------------------------------------------------------------------
-- Receive
-- ----------------------------------------------------------------------------

procedure receive(s : side_t; f : flit_t);
begin
  switch side[s].state
  case PARAM:
    if f.kind = F_PARAM then
      side[s].peer_epoch := f.epoch;
      side[s].peer_sess := f.session;
      side[s].have_params := true;
      if !isundefined(f.peer_epoch) & f.peer_epoch = side[s].epoch then
        go_up(s);
        side[s].peer_up := f.state = UP;
      end;
    elsif f.kind = F_CTRL & side[s].have_params & current(s, f) then
      take_ack(s, f);
      go_up(s);
      side[s].peer_up := true;
    end;

  case UP:
    if f.kind = F_PARAM then
      if f.epoch != side[s].peer_epoch then
        cover "PARAM with a new peer epoch forces a loss" true;
        lose(s);
      elsif f.state = UP & current(s, f) then
        side[s].peer_up := true;
      end;
    elsif f.kind = F_CTRL & current(s, f) then
      take_ack(s, f);
      side[s].peer_up := true;
    elsif f.kind = F_RESUME & current(s, f) then
      take_ack(s, f);
      if f.round = side[s].round then
        if f.state = UP then
          side[s].peer_up := true;
        end;
      elsif f.state = RETRAIN then
        side[s].state := RETRAIN;
        side[s].round := f.round;
        side[s].resuming := true;
        side[s].peer_up := false;
        side[s].have_resume := true;
        start_count(s);
      end;
    elsif f.kind = F_DATA then
      assert f.session = side[s].peer_sess & f.peer_sess = side[s].session
        "DATA accepted into another session";
    end;

  case RETRAIN:
    if f.kind = F_PARAM & f.epoch != side[s].peer_epoch then
      lose(s);
    elsif f.kind = F_RESUME & current(s, f) & f.round != side[s].round
          & f.state = RETRAIN & side[s].have_resume & FOLLOW_ROUND then
      -- the peer went UP on this side's echo and retrained again
      take_ack(s, f);
      side[s].round := f.round;
      if !WHOLE_BOUND & s = 1 then
        side[s].rtt := 0;
      end;
    elsif f.kind = F_RESUME & current(s, f) & f.round = side[s].round then
      take_ack(s, f);
      side[s].have_resume := true;
      if f.echo | f.state = UP then
        go_up(s);
        side[s].peer_up := f.state = UP;
        cover "resume handshake completes" true;
      end;
    end;

  else
    -- DISABLED and WAIT_PCS discard everything
  end;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

ruleset s : side_t do

  rule "enable"
    side[s].state = DISABLED
  ==>
  begin
    side[s].state := WAIT_PCS;
  end;

  rule "enter PARAM"
    side[s].state = WAIT_PCS & !side[s].silent & side[s].sessions < SESSIONS
  ==>
  begin
    side[s].state := PARAM;
    side[s].epoch := side[s].generator;
    side[s].generator := (side[s].generator + 1) % EPOCHS;
    side[s].session := side[s].sessions;
    side[s].sessions := side[s].sessions + 1;
  end;

  -- the silence outlasts the loss limit and the wire delay, so a peer that
  -- was sending has declared loss and every older flit has drained
  rule "silence ends"
    side[s].silent & (peer_lost | !sending(1 - s)) & count[s] = 0
    & forall i : chan_idx_t do
        i < count[1 - s] -> (sending(1 - s) & chan[1 - s][i].session = side[1 - s].session)
      end
  ==>
  begin
    side[s].silent := false;
  end;

  rule "send PARAM"
    (side[s].state = PARAM | (side[s].state = UP & !side[s].peer_up & !side[s].resuming))
    & count[s] < CHANNEL_CAP
  ==>
  begin
    send(s, F_PARAM);
  end;

  rule "send RESUME"
    (side[s].state = RETRAIN | (side[s].state = UP & !side[s].peer_up & side[s].resuming))
    & count[s] < CHANNEL_CAP
  ==>
  begin
    send(s, F_RESUME);
  end;

  rule "send CTRL"
    side[s].state = UP & side[s].peer_up & count[s] < CHANNEL_CAP
  ==>
  begin
    send(s, F_CTRL);
  end;

  rule "send DATA"
    side[s].state = UP & side[s].peer_up & count[s] < CHANNEL_CAP
  ==>
  begin
    send(s, F_DATA);
  end;

  -- A retrain request is this rule too, since pcs_retrain drops the lock.
  -- The drop and the return of the lock are one step, and both wires lose
  -- what is in flight. A drop in PARAM is left out, as it only returns to
  -- WAIT_PCS like the loss timer.
  rule "PCS lock drops"
    linked(s) & drops < DROP_LIMIT
  ==>
  begin
    drops := drops + 1;
    flush(0);
    flush(1);
    -- before DATA is allowed nothing needs resuming, and PARAM repeats
    if side[s].state = UP & (side[s].peer_up | side[s].resuming) then
      enter_retrain(s);
    elsif side[s].state = UP then
      cover "lock drop in UP before DATA is allowed" true;
    end;
  end;

  rule "receive"
    count[1 - s] > 0
  ==>
  var
    f : flit_t;
  begin
    f := chan[1 - s][0];
    pop(1 - s);
    receive(s, f);
  end;

  rule "flit lost"
    count[1 - s] > 0 & faults < FAULT_LIMIT
  ==>
  begin
    pop(1 - s);
    faults := faults + 1;
  end;

  -- loss limit: the peer sends nothing, or its flits are corrupted
  rule "loss timer"
    sending(s) & ((!sending(1 - s) & count[1 - s] = 0) | faults < FAULT_LIMIT)
  ==>
  begin
    if sending(1 - s) | count[1 - s] > 0 then
      faults := faults + 1;
    end;
    lose(s);
  end;

  -- Side 0 in UP with a resume in progress retrains again before its
  -- UP-marked RESUME flits arrive, on top of the lock drops
  rule "peer restarts a round"
    s = 0 & side[s].state = UP & side[s].resuming & !side[s].peer_up
    & side[1 - s].state = RETRAIN & restarts < RESTART_LIMIT
  ==>
  begin
    restarts := restarts + 1;
    flush(0);
    flush(1);
    enter_retrain(s);
  end;

  -- Time in RETRAIN, counted at side 1 only to keep the state space small
  rule "RETRAIN_TMO count"
    s = 1 & side[s].state = RETRAIN & side[s].rtt < RTT_LIMIT
  ==>
  begin
    side[s].rtt := side[s].rtt + 1;
    if side[s].age <= RTT_LIMIT then
      side[s].age := side[s].age + 1;
    end;
  end;

  -- RETRAIN_TMO counts as a fault, because a resume that works never needs
  -- it. Side 0 has no count and may expire at any time in RETRAIN.
  rule "retrain timeout"
    side[s].state = RETRAIN & (s = 0 | side[s].rtt = RTT_LIMIT) & faults < FAULT_LIMIT
  ==>
  begin
    faults := faults + 1;
    lose(s);
  end;

end;

-- side 0 only, to keep the state space small
rule "controller reset"
  resets < RESET_LIMIT & side[0].state = UP
==>
begin
  resets := resets + 1;
  side[0].state := DISABLED;
  side[0].silent := SILENT;
  side[0].generator := 0;
  clear_link(0);
  peer_lost := false;
end;

-- end of the explored space, not a deadlock of the protocol
rule "session bound reached"
  exists s : side_t do
    side[s].state = WAIT_PCS & side[s].sessions = SESSIONS
  end
==>
begin
end;

startstate
begin
  for s : side_t do
    side[s].state := DISABLED;
    side[s].silent := false;
    side[s].generator := 0;
    side[s].sessions := 0;
    clear_link(s);
    undefine chan[s];
    count[s] := 0;
  end;
  faults := 0;
  resets := 0;
  drops := 0;
  restarts := 0;
  peer_lost := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "two linked sides agree on the session"
  (side[0].state = UP & side[1].state = UP & side[0].peer_up & side[1].peer_up)
  -> (side[0].peer_sess = side[1].session & side[1].peer_sess = side[0].session);

invariant "RETRAIN lasts at most RETRAIN_TMO since the side left UP"
  side[1].state = RETRAIN -> side[1].age <= RTT_LIMIT;

invariant "a side that knows the peer UP has its parameters"
  forall s : side_t do
    side[s].peer_up -> (side[s].have_params & linked(s))
  end;

liveness "both sides UP and agreed"
  (side[0].state = UP & side[1].state = UP & side[0].peer_up & side[1].peer_up)
  | (side[0].sessions = SESSIONS | side[1].sessions = SESSIONS);

cover "one-sided reset recovered"
  resets = 1 & side[0].state = UP & side[1].state = UP & side[0].peer_up & side[1].peer_up;

cover "sides in RETRAIN in different rounds after one resumed"
  exists s : side_t do
    side[s].state = RETRAIN & side[1 - s].state = RETRAIN
    & side[s].round != side[1 - s].round & side[s].have_resume
  end;
