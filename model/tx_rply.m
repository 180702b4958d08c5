-- ============================================================================
-- tx_rply.m : transmit replay unit, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  SEQ_MOD      : 8;      -- sequence numbers modulo
  WINDOW       : 4;      -- replay SRAM entries
  MESSAGES     : 9;      -- DATA flits offered by the packer
  FIFO_DEPTH   : 2;      -- output FIFO towards the PCS, credit-gated
  FORWARD_CAP  : 2;      -- flits on the wire
  RETURN_CAP   : 2;      -- ack flits on the wire
  EVENT_LIMIT  : 2;      -- faults plus early replay timer expiries
  RETRAIN_RUN  : 2;      -- consecutive replays without ack progress

type
  seq_t      : 0 .. SEQ_MOD - 1;
  slot_t     : 0 .. WINDOW - 1;
  count_t    : 0 .. MESSAGES;
  payload_t  : 0 .. MESSAGES - 1;
  fifo_idx_t : 0 .. FIFO_DEPTH - 1;
  fwd_idx_t  : 0 .. FORWARD_CAP - 1;
  ret_idx_t  : 0 .. RETURN_CAP - 1;
  kind_t     : enum { KIND_DATA, KIND_CTRL };

  -- payload and seq are undefined for CTRL flits
  flit_t : record
    kind    : kind_t;
    seq     : seq_t;
    payload : payload_t;
  end;

  stage_t : record
    valid : boolean;
    flit  : flit_t;
  end;

  ack_flit_t : record
    ack : seq_t;
    nak : boolean;
  end;

  ack_reg_t : record
    valid : boolean;
    ack   : seq_t;
    nak   : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- pointers and control
  next_seq       : seq_t;
  ack_seq        : seq_t;           -- oldest unacknowledged
  rply_read_seq  : seq_t;
  rply_active    : boolean;
  rply_fails     : 0 .. RETRAIN_RUN;
  retrain_req    : boolean;

  -- replay SRAM, its ghost valid bits and the write one cycle after select
  sram           : array [slot_t] of payload_t;
  entry_valid    : array [slot_t] of boolean;
  write_pend     : boolean;

  -- ack register between extraction and apply
  ack_reg        : ack_reg_t;

  -- CRC pipeline and output FIFO
  crc_s1         : stage_t;
  crc_s2         : stage_t;
  fifo           : array [fifo_idx_t] of flit_t;
  fifo_count     : 0 .. FIFO_DEPTH;

  -- peer receiver
  rx_expect      : seq_t;
  rx_discard     : boolean;
  rx_nak_due     : boolean;
  rx_ack_due     : boolean;

  -- wires
  fwd            : array [fwd_idx_t] of flit_t;
  fwd_count      : 0 .. FORWARD_CAP;
  ret            : array [ret_idx_t] of ack_flit_t;
  ret_count      : 0 .. RETURN_CAP;

  -- ghosts
  submitted      : count_t;
  delivered      : count_t;
  events         : 0 .. EVENT_LIMIT;
  last_data_seq  : seq_t;
  round_restart  : boolean;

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
  return distance(ack_seq, next_seq);
end;

function in_flight() : 0 .. FIFO_DEPTH + 2;
begin
  return fifo_count + (crc_s1.valid ? 1 : 0) + (crc_s2.valid ? 1 : 0);
end;

-- nothing left that could still bring an ack
function quiet() : boolean;
begin
  return in_flight() = 0 & fwd_count = 0 & ret_count = 0 & !ack_reg.valid
         & !rx_ack_due & !rx_nak_due;
end;

procedure clear_stage(var stage : stage_t);
begin
  stage.valid := false;
  undefine stage.flit;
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

procedure push_ret(a : seq_t; n : boolean);
begin
  ret[ret_count].ack := a;
  ret[ret_count].nak := n;
  ret_count := ret_count + 1;
end;

procedure rx_error();
begin
  if !rx_discard then
    rx_discard := true;
    rx_nak_due := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Transmit replay unit, one clock edge
-- ----------------------------------------------------------------------------

ruleset ctrl_req : boolean; pcs_ready : boolean; ack_extract : boolean; timer_expire : boolean do
rule "clock"
  (!ack_extract | ret_count > 0)
  & (!timer_expire | (outstanding() > 0 & (events < EVENT_LIMIT | quiet())))
  & (!pcs_ready | fwd_count < FORWARD_CAP)
==>
var
  credit     : boolean;
  sel_ctrl   : boolean;
  sel_rply   : boolean;
  sel_new    : boolean;
  selected   : stage_t;
  ack_new    : seq_t;
  progress   : boolean;
  resent     : boolean;
  start      : boolean;
  read_after : seq_t;
  act_after  : boolean;
  head       : flit_t;
  pending    : payload_t;
begin
  undefine pending;
  if write_pend then
    pending := submitted - 1;
  end;

  -- select, from registered state. A replay read waits while the SRAM is
  -- written.
  credit   := in_flight() < FIFO_DEPTH;
  sel_ctrl := credit & ctrl_req;
  sel_rply := credit & !ctrl_req & rply_active & !retrain_req & !write_pend;
  cover "replay waits for a write" credit & !ctrl_req & rply_active & !retrain_req & write_pend;
  sel_new  := credit & !ctrl_req & !rply_active & !retrain_req
              & outstanding() < WINDOW & submitted < MESSAGES;
  clear_stage(selected);

  if sel_ctrl then
    selected.valid := true;
    selected.flit.kind := KIND_CTRL;
  elsif sel_rply then
    assert entry_valid[rply_read_seq % WINDOW] "replay read of a freed entry";
    selected.valid := true;
    selected.flit.kind := KIND_DATA;
    selected.flit.seq := rply_read_seq;
    selected.flit.payload := sram[rply_read_seq % WINDOW];
  elsif sel_new then
    assert !entry_valid[next_seq % WINDOW] "replay entry overwritten while unacknowledged";
    entry_valid[next_seq % WINDOW] := true;
    selected.valid := true;
    selected.flit.kind := KIND_DATA;
    selected.flit.seq := next_seq;
    selected.flit.payload := submitted;
    submitted := submitted + 1;
  end;

  -- SRAM write of the new DATA flit selected in the previous cycle, after
  -- the read because the SRAM has one port
  assert !(write_pend & sel_rply) "replay SRAM read and written in one cycle";
  if write_pend then
    sram[dec(next_seq) % WINDOW] := pending;
  end;

  -- go-back-N order of DATA selections
  if selected.valid & selected.flit.kind = KIND_DATA then
    assert selected.flit.seq = inc(last_data_seq) | round_restart "DATA flit out of go-back-N order";
    last_data_seq := selected.flit.seq;
    round_restart := false;
  end;

  -- select-stage pointer updates
  undefine read_after;
  if rply_active then
    read_after := rply_read_seq;
  end;
  act_after := rply_active;
  if sel_rply then
    read_after := inc(rply_read_seq);
    if read_after = next_seq then
      act_after := false;
    end;
  end;

  -- apply stage, ack registered last cycle
  ack_new := ack_seq;
  if ack_reg.valid then
    assert distance(dec(ack_seq), ack_reg.ack) <= outstanding() "ack outside the window";
    ack_new := inc(ack_reg.ack);
  end;
  progress := ack_new != ack_seq;
  while ack_seq != ack_new do
    entry_valid[ack_seq % WINDOW] := false;
    ack_seq := inc(ack_seq);
  end;
  if progress then
    rply_fails := 0;
  end;

  -- read pointer catch-up: never replay an acknowledged flit
  if act_after & distance(ack_new, read_after) > distance(ack_new, next_seq) then
    read_after := ack_new;
    round_restart := true;
    cover "read pointer catch-up" true;
  end;
  if act_after & read_after = next_seq then
    act_after := false;
  end;

  -- replay start: NAK resent this round, NAK while idle, or timer
  resent := rply_active & rply_read_seq != ack_new
            & distance(ack_new, rply_read_seq) <= distance(ack_new, next_seq);
  start := false;
  if ack_reg.valid & ack_reg.nak & ack_new != next_seq & (!rply_active | resent) then
    start := true;
    cover "NAK during replay restarts" rply_active;
  end;
  cover "NAK during replay ignored" ack_reg.valid & ack_reg.nak & rply_active & !resent;
  if timer_expire then
    if !quiet() then
      events := events + 1;
    end;
    if ack_new != next_seq then
      start := true;
    end;
  end;
  if start & !retrain_req then
    if rply_fails + 1 = RETRAIN_RUN then
      retrain_req := true;
      act_after := false;
      cover "retrain requested" true;
    else
      rply_fails := rply_fails + 1;
      read_after := ack_new;
      act_after := true;
      round_restart := true;
    end;
  end;

  rply_active := act_after;
  if rply_active then
    rply_read_seq := read_after;
  else
    undefine rply_read_seq;
  end;
  if sel_new then
    next_seq := inc(next_seq);
  end;
  write_pend := sel_new;

  -- ack extraction into the register
  if ack_extract then
    ack_reg.valid := true;
    ack_reg.ack := ret[0].ack;
    ack_reg.nak := ret[0].nak;
    pop_ret();
  else
    ack_reg.valid := false;
    undefine ack_reg.ack;
    undefine ack_reg.nak;
  end;

  -- output FIFO pop to the PCS
  if pcs_ready & fifo_count > 0 then
    head := fifo[0];
    for i : fifo_idx_t do
      if i < fifo_count - 1 then
        fifo[i] := fifo[i + 1];
      end;
    end;
    fifo_count := fifo_count - 1;
    undefine fifo[fifo_count];
    if head.kind = KIND_DATA then
      fwd[fwd_count] := head;
      fwd_count := fwd_count + 1;
    end;
  end;

  -- CRC pipeline advance, no stall
  if crc_s2.valid then
    assert fifo_count < FIFO_DEPTH "output FIFO overflow";
    fifo[fifo_count] := crc_s2.flit;
    fifo_count := fifo_count + 1;
  end;
  crc_s2 := crc_s1;
  crc_s1 := selected;
end;
end;

-- ----------------------------------------------------------------------------
-- Wire and peer receiver
-- ----------------------------------------------------------------------------

rule "rx receive good"
  fwd_count > 0
==>
var
  flit : flit_t;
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
    rx_error();
  end;
end;

rule "rx receive corrupted"
  fwd_count > 0 & events < EVENT_LIMIT
==>
begin
  pop_fwd();
  events := events + 1;
  rx_error();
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

rule "ack flit corrupted"
  ret_count > 0 & events < EVENT_LIMIT
==>
begin
  pop_ret();
  events := events + 1;
end;

-- retrain: wires flushed, resume ack applied and replay started in one edge
rule "resume after retrain"
  retrain_req & in_flight() = 0 & !ack_reg.valid
==>
var
  ack_new : seq_t;
begin
  undefine fwd;
  fwd_count := 0;
  undefine ret;
  ret_count := 0;
  rx_discard := false;
  rx_nak_due := false;
  rx_ack_due := false;

  ack_new := rx_expect;
  assert distance(ack_seq, ack_new) <= outstanding() "resume ack outside the window";
  while ack_seq != ack_new do
    entry_valid[ack_seq % WINDOW] := false;
    ack_seq := inc(ack_seq);
  end;
  rply_fails := 0;
  retrain_req := false;
  round_restart := true;
  if ack_seq != next_seq then
    rply_active := true;
    rply_read_seq := ack_seq;
  end;
end;

rule "quiescent"
  submitted = MESSAGES & delivered = MESSAGES & outstanding() = 0 & in_flight() = 0
  & fwd_count = 0 & ret_count = 0 & !ack_reg.valid & !rx_ack_due & !rx_nak_due
==>
begin
end;

startstate
begin
  next_seq := 0;
  ack_seq := 0;
  undefine rply_read_seq;
  rply_active := false;
  rply_fails := 0;
  retrain_req := false;
  undefine sram;
  for i : slot_t do
    entry_valid[i] := false;
  end;
  write_pend := false;
  ack_reg.valid := false;
  undefine ack_reg.ack;
  undefine ack_reg.nak;
  clear_stage(crc_s1);
  clear_stage(crc_s2);
  undefine fifo;
  fifo_count := 0;
  rx_expect := 0;
  rx_discard := false;
  rx_nak_due := false;
  rx_ack_due := false;
  undefine fwd;
  fwd_count := 0;
  undefine ret;
  ret_count := 0;
  submitted := 0;
  delivered := 0;
  events := 0;
  last_data_seq := SEQ_MOD - 1;
  round_restart := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "window never above W"
  outstanding() <= WINDOW;

invariant "valid entries are exactly the unacknowledged flits"
  forall k : slot_t do
    entry_valid[(ack_seq + k) % WINDOW] = (k < outstanding())
  end;

invariant "unacknowledged entries hold their own flit, the newest once written"
  forall k : slot_t do
    k < outstanding() & !(write_pend & k = outstanding() - 1)
    -> sram[(ack_seq + k) % WINDOW] = submitted - outstanding() + k
  end;

invariant "a pending write holds an unacknowledged flit"
  write_pend -> outstanding() > 0;

invariant "acknowledged implies delivered"
  submitted - outstanding() <= delivered & delivered <= submitted;

invariant "read pointer inside the window while replaying"
  rply_active -> distance(ack_seq, rply_read_seq) < outstanding();

invariant "no replay while a retrain is requested"
  retrain_req -> !rply_active;

liveness "everything delivered and acknowledged"
  delivered = MESSAGES & outstanding() = 0;

cover "sequence wrap delivered"
  delivered = MESSAGES & outstanding() = 0;
