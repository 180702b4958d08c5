-- ============================================================================
-- owner.m : port ownership claim and release, two managers
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  MANAGERS      : 2;
  OPERATIONS    : 3;      -- transactions per manager (claim, release, claim)
  QUEUE_CAP     : 2;      -- requests or responses in flight per manager
  LOSS_LIMIT    : 3;      -- lost requests plus lost responses
  OWNER_RESET   : true;   -- reset of the owner succeeds only for the owner
  IN_ORDER      : true;   -- requests of one manager executed in issue order

type
  manager_t : 1 .. MANAGERS;
  owner_t   : 0 .. MANAGERS;          -- 0 is the reset value
  tid_t     : 0 .. OPERATIONS - 1;
  queue_t   : 0 .. QUEUE_CAP - 1;
  op_t      : enum { OP_CLAIM, OP_RELEASE };

  request_t : record
    op  : op_t;
    tid : tid_t;
  end;

  response_t : record
    tid   : tid_t;
    value : owner_t;
  end;

  manager_state_t : record
    pending : boolean;
    op      : op_t;
    tid     : tid_t;
    done    : 0 .. OPERATIONS;
    owns    : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  port_owner   : owner_t;
  managers     : array [manager_t] of manager_state_t;
  requests     : array [manager_t] of array [queue_t] of request_t;
  req_count    : array [manager_t] of 0 .. QUEUE_CAP;
  responses    : array [manager_t] of array [queue_t] of response_t;
  rsp_count    : array [manager_t] of 0 .. QUEUE_CAP;
  losses       : 0 .. LOSS_LIMIT;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

procedure send_request(m : manager_t);
begin
  requests[m][req_count[m]].op := managers[m].op;
  requests[m][req_count[m]].tid := managers[m].tid;
  req_count[m] := req_count[m] + 1;
end;

-- any entry may be lost, responses may be taken in any order
procedure remove_request(m : manager_t; i : queue_t);
begin
  for j : queue_t do
    if j >= i & j < req_count[m] - 1 then
      requests[m][j] := requests[m][j + 1];
    end;
  end;
  req_count[m] := req_count[m] - 1;
  undefine requests[m][req_count[m]];
end;

procedure remove_response(m : manager_t; i : queue_t);
begin
  for j : queue_t do
    if j >= i & j < rsp_count[m] - 1 then
      responses[m][j] := responses[m][j + 1];
    end;
  end;
  rsp_count[m] := rsp_count[m] - 1;
  undefine responses[m][rsp_count[m]];
end;

-- ----------------------------------------------------------------------------
-- Managers
-- ----------------------------------------------------------------------------

ruleset m : manager_t do

  rule "manager starts a claim"
    !managers[m].pending & !managers[m].owns & managers[m].done < OPERATIONS
    & req_count[m] < QUEUE_CAP
  ==>
  begin
    managers[m].pending := true;
    managers[m].op := OP_CLAIM;
    managers[m].tid := managers[m].done;
    send_request(m);
  end;

  -- the manager stops using the port before it asks for the release
  rule "manager starts a release"
    !managers[m].pending & managers[m].owns & managers[m].done < OPERATIONS
    & req_count[m] < QUEUE_CAP
  ==>
  begin
    managers[m].owns := false;
    managers[m].pending := true;
    managers[m].op := OP_RELEASE;
    managers[m].tid := managers[m].done;
    send_request(m);
  end;

  rule "manager retries"
    managers[m].pending & req_count[m] < QUEUE_CAP
  ==>
  begin
    send_request(m);
  end;

  ruleset i : queue_t do
    rule "manager receives a response"
      i < rsp_count[m]
    ==>
    var
      rsp : response_t;
    begin
      rsp := responses[m][i];
      remove_response(m, i);
      if managers[m].pending & rsp.tid = managers[m].tid then
        if managers[m].op = OP_CLAIM then
          assert rsp.value != 0 "claim response shows the reset value";
          managers[m].owns := rsp.value = m;
          cover "claim reads back the other owner" rsp.value != m;
        else
          assert rsp.value != m "release response still shows the requester";
        end;
        managers[m].pending := false;
        undefine managers[m].op;
        undefine managers[m].tid;
        managers[m].done := managers[m].done + 1;
      end;
    end;

    rule "response lost"
      i < rsp_count[m] & losses < LOSS_LIMIT
    ==>
    begin
      remove_response(m, i);
      losses := losses + 1;
    end;

    rule "request lost"
      i < req_count[m] & losses < LOSS_LIMIT
    ==>
    begin
      remove_request(m, i);
      losses := losses + 1;
    end;

    -- management agent: one compare-and-write per request
    rule "agent executes a request"
      i < req_count[m] & rsp_count[m] < QUEUE_CAP & (!IN_ORDER | i = 0)
    ==>
    var
      req : request_t;
    begin
      req := requests[m][i];
      remove_request(m, i);
      if req.op = OP_CLAIM then
        if port_owner = 0 then
          port_owner := m;
        end;
      else
        if port_owner = m | (!OWNER_RESET & port_owner != 0) then
          port_owner := 0;
        end;
      end;
      responses[m][rsp_count[m]].tid := req.tid;
      responses[m][rsp_count[m]].value := port_owner;
      rsp_count[m] := rsp_count[m] + 1;
    end;
  end;

end;

rule "quiescent"
  forall m : manager_t do
    !managers[m].pending & managers[m].done = OPERATIONS & req_count[m] = 0 & rsp_count[m] = 0
  end
==>
begin
end;

startstate
begin
  port_owner := 0;
  for m : manager_t do
    managers[m].pending := false;
    undefine managers[m].op;
    undefine managers[m].tid;
    managers[m].done := 0;
    managers[m].owns := false;
    undefine requests[m];
    req_count[m] := 0;
    undefine responses[m];
    rsp_count[m] := 0;
  end;
  losses := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "never two managers that both believe they own the port"
  !(managers[1].owns & managers[2].owns);

invariant "a manager that believes it owns the port is the owner"
  forall m : manager_t do
    managers[m].owns -> port_owner = m
  end;

liveness "every transaction completes"
  forall m : manager_t do
    !managers[m].pending
  end;

cover "both managers finish every transaction"
  managers[1].done = OPERATIONS & managers[2].done = OPERATIONS;
