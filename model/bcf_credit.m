-- Credit exchange between a source VOQ and one egress port over lossy cells
--
-- Left out to finish within five minutes: the second source (FLOWS = 2 is
-- written but had not finished after 8 million states and five minutes), a
-- restart and a flush in one run, a second restart (so the 2-bit
-- incarnation never wraps), data sequence numbers and the reorder window,
-- and the choice among flows. Timing is abstracted: the old count is taken
-- whenever nothing of the flow is in flight, fewer than half the modulus
-- are granted within its age, a repeated slow grant may follow the last one
-- at any time, refresh vectors leave only on an empty path, and the
-- backstop fires only on a silent flow whose lost grants are written off.
-- The slow backlog is always one cell, so the one-cell grant for a flow
-- known only from a vector is not exercised.

const
  FLOWS: 1;
  STORE: 2;
  CREDIT: 2;
  BACKLOG: 2;
  SLOW_LIMIT: 2;
  MODULUS: 6;
  CAPACITY: 2;
  DATA_CAPACITY: 1;
  RESTARTS: 1;
  FLUSHES: 1;
  UNKNOWN: 4;

type
  flow_t: scalarset(FLOWS);
  cells_t: 0..STORE;
  backlog_t: 0..BACKLOG;
  count_t: 0..MODULUS-1;
  since_t: 0..MODULUS/2;
  inc_t: 0..3;
  seen_t: 0..UNKNOWN;
  slot_t: 0..CAPACITY-1;
  fill_t: 0..CAPACITY;
  data_slot_t: 0..DATA_CAPACITY-1;
  data_fill_t: 0..DATA_CAPACITY;
  key_t: 0..99999;
  status_t: enum { OFF, SLOW, NORMAL };
  verdict_t: enum { TAKE, DROP_CONTENT, DROP_CELL };

  -- egress to source: grants and the egress node's own status vectors
  down_kind_t: enum { GRANT_MSG, PEER_VECTOR_MSG };
  down_t: record
    kind: down_kind_t;
    cells: cells_t;
    src_inc: inc_t;
    dst_inc: seen_t;
  end;

  -- source to egress: status messages, status vector entries, returns
  up_kind_t: enum { STATUS_MSG, VECTOR_MSG, RETURN_MSG };
  up_t: record
    kind: up_kind_t;
    status: status_t;
    cells: cells_t;
    received: count_t;
    src_inc: inc_t;
    dst_inc: seen_t;
  end;

  data_t: record
    src_inc: inc_t;
    dst_inc: seen_t;
  end;

  down_channel_t: record
    fill: fill_t;
    slot: array [slot_t] of down_t;
  end;

  up_channel_t: record
    fill: fill_t;
    slot: array [slot_t] of up_t;
  end;

  data_channel_t: record
    fill: data_fill_t;
    slot: array [data_slot_t] of data_t;
  end;

  voq_t: record
    inc: inc_t;
    egress_inc: seen_t;
    backlog: backlog_t;
    balance: cells_t;
    received: count_t;
    reported: status_t;
    flushed: boolean;
  end;

  -- lost is a ghost: cells of counted grants that were lost or dropped and
  -- are not yet written off
  flow_state_t: record
    source_inc: seen_t;
    status: status_t;
    outstanding: cells_t;
    issued: count_t;
    old: count_t;
    since: since_t;
    lost: cells_t;
  end;

  -- ledger is issued minus consumed, returned and written off, which is
  -- what the four port counters give
  egress_t: record
    inc: inc_t;
    used: cells_t;
    ledger: -8..8;
    flow: array [flow_t] of flow_state_t;
  end;

var
  voq: array [flow_t] of voq_t;
  egress: egress_t;
  down: array [flow_t] of down_channel_t;
  up: array [flow_t] of up_channel_t;
  data: array [flow_t] of data_channel_t;
  restarts: 0..RESTARTS;
  flushes: 0..FLUSHES;

-- Small helpers

function next_inc(i: inc_t): inc_t;
begin
  return (i + 1) % 4;
end;

function modulo(x: -99..99): count_t;
begin
  return (x + 4 * MODULUS) % MODULUS;
end;

function status_code(s: status_t): 0..2;
begin
  if s = OFF then
    return 0;
  elsif s = SLOW then
    return 1;
  else
    return 2;
  end;
end;

function uncovered(f: flow_t): backlog_t;
begin
  if voq[f].backlog > voq[f].balance then
    return voq[f].backlog - voq[f].balance;
  else
    return 0;
  end;
end;

function status_of(u: backlog_t): status_t;
begin
  if u = 0 then
    return OFF;
  elsif u < SLOW_LIMIT then
    return SLOW;
  else
    return NORMAL;
  end;
end;

function outstanding_total(): 0..8;
var total: 0..8;
begin
  total := 0;
  for f: flow_t do
    total := total + egress.flow[f].outstanding;
  end;
  return total;
end;

function free_cells(): -8..8;
var total: -8..8;
begin
  total := STORE - egress.used;
  for f: flow_t do
    total := total - egress.flow[f].outstanding;
  end;
  return total;
end;

-- Channels are kept sorted so that their order carries no state

function down_key(m: down_t): key_t;
var k: key_t;
begin
  if m.kind = GRANT_MSG then k := 0; else k := 1; end;
  k := k * (STORE + 1) + m.cells;
  k := k * 4 + m.src_inc;
  k := k * 5 + m.dst_inc;
  return k;
end;

function up_key(m: up_t): key_t;
var k: key_t;
begin
  if m.kind = STATUS_MSG then k := 0; elsif m.kind = VECTOR_MSG then k := 1; else k := 2; end;
  k := k * 3 + status_code(m.status);
  k := k * (STORE + 1) + m.cells;
  k := k * MODULUS + m.received;
  k := k * 4 + m.src_inc;
  k := k * 5 + m.dst_inc;
  return k;
end;

function data_key(m: data_t): key_t;
begin
  return m.src_inc * 5 + m.dst_inc;
end;

procedure down_sort(f: flow_t);
var t: down_t;
begin
  for i: slot_t do
    for j: slot_t do
      if j + 1 < down[f].fill then
        if down_key(down[f].slot[j + 1]) < down_key(down[f].slot[j]) then
          t := down[f].slot[j];
          down[f].slot[j] := down[f].slot[j + 1];
          down[f].slot[j + 1] := t;
        end;
      end;
    end;
  end;
end;

procedure up_sort(f: flow_t);
var t: up_t;
begin
  for i: slot_t do
    for j: slot_t do
      if j + 1 < up[f].fill then
        if up_key(up[f].slot[j + 1]) < up_key(up[f].slot[j]) then
          t := up[f].slot[j];
          up[f].slot[j] := up[f].slot[j + 1];
          up[f].slot[j + 1] := t;
        end;
      end;
    end;
  end;
end;

procedure data_sort(f: flow_t);
var t: data_t;
begin
  for i: data_slot_t do
    for j: data_slot_t do
      if j + 1 < data[f].fill then
        if data_key(data[f].slot[j + 1]) < data_key(data[f].slot[j]) then
          t := data[f].slot[j];
          data[f].slot[j] := data[f].slot[j + 1];
          data[f].slot[j + 1] := t;
        end;
      end;
    end;
  end;
end;

procedure down_add(f: flow_t; m: down_t);
begin
  assert down[f].fill < CAPACITY "grant path full";
  down[f].slot[down[f].fill] := m;
  down[f].fill := down[f].fill + 1;
  down_sort(f);
end;

procedure down_remove(f: flow_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j + 1 < down[f].fill then
      down[f].slot[j] := down[f].slot[j + 1];
    end;
  end;
  down[f].fill := down[f].fill - 1;
  undefine down[f].slot[down[f].fill];
end;

-- A message sent into a full path is lost like any other
procedure up_add(f: flow_t; m: up_t);
begin
  if up[f].fill < CAPACITY then
    up[f].slot[up[f].fill] := m;
    up[f].fill := up[f].fill + 1;
    up_sort(f);
  end;
end;

procedure up_remove(f: flow_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j + 1 < up[f].fill then
      up[f].slot[j] := up[f].slot[j + 1];
    end;
  end;
  up[f].fill := up[f].fill - 1;
  undefine up[f].slot[up[f].fill];
end;

procedure data_add(f: flow_t; m: data_t);
begin
  assert data[f].fill < DATA_CAPACITY "data path full";
  data[f].slot[data[f].fill] := m;
  data[f].fill := data[f].fill + 1;
  data_sort(f);
end;

procedure data_remove(f: flow_t; i: data_slot_t);
begin
  for j: data_slot_t do
    if j >= i & j + 1 < data[f].fill then
      data[f].slot[j] := data[f].slot[j + 1];
    end;
  end;
  data[f].fill := data[f].fill - 1;
  undefine data[f].slot[data[f].fill];
end;

-- Ghost views of what the egress still counts

function grant_counted(f: flow_t; m: down_t): boolean;
begin
  return m.kind = GRANT_MSG
       & m.src_inc = egress.inc
       & m.dst_inc = egress.flow[f].source_inc;
end;

function pair_current(f: flow_t; src_inc: inc_t; dst_inc: seen_t): boolean;
begin
  return src_inc = egress.flow[f].source_inc & dst_inc = egress.inc;
end;

function live_credit(f: flow_t): 0..20;
var total: 0..20;
begin
  total := 0;
  for i: slot_t do
    if i < down[f].fill then
      if grant_counted(f, down[f].slot[i]) then
        total := total + down[f].slot[i].cells;
      end;
    end;
    if i < up[f].fill then
      if up[f].slot[i].kind = RETURN_MSG
       & pair_current(f, up[f].slot[i].src_inc, up[f].slot[i].dst_inc) then
        total := total + up[f].slot[i].cells;
      end;
    end;
  end;
  for i: data_slot_t do
    if i < data[f].fill then
      if pair_current(f, data[f].slot[i].src_inc, data[f].slot[i].dst_inc) then
        total := total + 1;
      end;
    end;
  end;
  if voq[f].inc = egress.flow[f].source_inc & voq[f].egress_inc = egress.inc then
    total := total + voq[f].balance;
  end;
  return total;
end;

function grant_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do i < down[f].fill & down[f].slot[i].kind = GRANT_MSG end;
end;

function return_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do i < up[f].fill & up[f].slot[i].kind = RETURN_MSG end;
end;

function report_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do i < up[f].fill & up[f].slot[i].kind != RETURN_MSG end;
end;

-- The old count is taken whenever no grant and no report of the flow is in
-- flight. Every grant it covers has then arrived or been lost, and every
-- report still to come was sent after that. This is the youngest old count
-- that a round trip allows, so it is the one most likely to write off a
-- grant that is only slow.
procedure settle(f: flow_t);
begin
  if !grant_in_flight(f) & !report_in_flight(f) then
    egress.flow[f].old := egress.flow[f].issued;
    egress.flow[f].since := 0;
  end;
end;

-- Source VOQ

procedure send_report(f: flow_t; kind: up_kind_t);
var m: up_t;
begin
  m.kind := kind;
  m.status := status_of(uncovered(f));
  m.cells := 0;
  m.received := voq[f].received;
  m.src_inc := voq[f].inc;
  m.dst_inc := voq[f].egress_inc;
  up_add(f, m);
end;

procedure status_update(f: flow_t);
begin
  if status_of(uncovered(f)) != voq[f].reported then
    voq[f].reported := status_of(uncovered(f));
    send_report(f, STATUS_MSG);
  end;
end;

-- Only the balance above the backlog goes back, because the picker may
-- hold the rest as an allowance
procedure send_return(f: flow_t);
var m: up_t;
begin
  m.kind := RETURN_MSG;
  m.status := OFF;
  m.cells := voq[f].balance - voq[f].backlog;
  m.received := 0;
  m.src_inc := voq[f].inc;
  m.dst_inc := voq[f].egress_inc;
  up_add(f, m);
  voq[f].balance := voq[f].backlog;
end;

-- On first contact with the egress node or on its restart the VOQ sends a
-- vector, because the egress has no status for it.
procedure voq_header(f: flow_t; src_inc: inc_t; dst_inc: seen_t; var verdict: verdict_t);
begin
  if voq[f].egress_inc = UNKNOWN then
    voq[f].egress_inc := src_inc;
    send_report(f, VECTOR_MSG);
  elsif src_inc = voq[f].egress_inc then
  elsif src_inc = next_inc(voq[f].egress_inc) then
    cover "source sees egress restart" voq[f].backlog > 0;
    voq[f].egress_inc := src_inc;
    voq[f].balance := 0;
    voq[f].received := 0;
    voq[f].reported := status_of(uncovered(f));
    send_report(f, VECTOR_MSG);
  else
    cover "source drops stale cell" true;
    verdict := DROP_CELL;
    return;
  end;

  if dst_inc != voq[f].inc then
    verdict := DROP_CONTENT;
  else
    verdict := TAKE;
  end;
end;

procedure voq_restart(f: flow_t);
begin
  voq[f].inc := next_inc(voq[f].inc);
  voq[f].egress_inc := UNKNOWN;
  voq[f].backlog := 0;
  voq[f].balance := 0;
  voq[f].received := 0;
  voq[f].reported := OFF;
  voq[f].flushed := false;
end;

-- Egress flow

procedure flow_reset(f: flow_t);
begin
  egress.flow[f].status := OFF;
  egress.flow[f].outstanding := 0;
  egress.flow[f].issued := 0;
  egress.flow[f].old := 0;
  egress.flow[f].since := 0;
  egress.flow[f].lost := 0;
end;

procedure write_off(f: flow_t; cells: cells_t);
begin
  assert cells <= egress.flow[f].outstanding "write-off exceeds outstanding";
  egress.flow[f].outstanding := egress.flow[f].outstanding - cells;
  egress.ledger := egress.ledger - cells;
end;

-- Only control cells change the incarnation held for a peer
procedure egress_header(f: flow_t; src_inc: inc_t; dst_inc: seen_t; var verdict: verdict_t);
begin
  if egress.flow[f].source_inc = UNKNOWN then
    egress.flow[f].source_inc := src_inc;
  elsif src_inc = egress.flow[f].source_inc then
  elsif src_inc = next_inc(egress.flow[f].source_inc) then
    cover "source restart writes off credit" egress.flow[f].outstanding > 0;
    write_off(f, egress.flow[f].outstanding);
    flow_reset(f);
    egress.flow[f].source_inc := src_inc;
  else
    cover "egress drops stale cell" true;
    verdict := DROP_CELL;
    return;
  end;

  if dst_inc != egress.inc then
    verdict := DROP_CONTENT;
  else
    verdict := TAKE;
  end;
end;

-- A report whose received count is behind the old count by d, with d below
-- half the modulus, shows d cells of grants known to be lost, as long as
-- fewer than half the modulus were granted since the old count was taken.
-- The write-off moves the counts back, so the loss is not found twice.
procedure check_received(f: flow_t; received: count_t);
var behind: count_t;
begin
  behind := modulo(egress.flow[f].old - received);
  if egress.flow[f].since < MODULUS / 2 then
    assert behind <= egress.flow[f].lost | behind >= MODULUS - egress.flow[f].since
      "received count outside the window";
    if behind > 0 & behind < MODULUS / 2 & behind <= egress.flow[f].outstanding then
      assert behind <= egress.flow[f].lost "wrote off a grant that was not lost";
      cover "lost grant written off" true;
      write_off(f, behind);
      egress.flow[f].lost := egress.flow[f].lost - behind;
      egress.flow[f].issued := modulo(egress.flow[f].issued - behind);
      egress.flow[f].old := received;
    end;
  end;
end;

procedure egress_restart();
begin
  egress.inc := next_inc(egress.inc);
  egress.used := 0;
  egress.ledger := 0;
  for f: flow_t do
    flow_reset(f);
    egress.flow[f].source_inc := UNKNOWN;
  end;
end;

procedure issue(f: flow_t; cells: cells_t);
var m: down_t;
begin
  egress.flow[f].outstanding := egress.flow[f].outstanding + cells;
  egress.flow[f].issued := modulo(egress.flow[f].issued + cells);
  if egress.flow[f].since + cells < MODULUS / 2 then
    egress.flow[f].since := egress.flow[f].since + cells;
  else
    egress.flow[f].since := MODULUS / 2;
  end;
  egress.ledger := egress.ledger + cells;
  m.kind := GRANT_MSG;
  m.cells := cells;
  m.src_inc := egress.inc;
  m.dst_inc := egress.flow[f].source_inc;
  down_add(f, m);
end;

-- Grants wait while half the modulus has been granted since the old count,
-- which stands for a copy age that is short next to the grant rate
function within_window(f: flow_t; cells: cells_t): boolean;
begin
  return egress.flow[f].since + cells < MODULUS / 2;
end;

-- Start. One run restarts a node, the other flushes the VOQ, because both
-- in one run take too long to check.

ruleset restart_run: boolean do
startstate "restart or flush"
begin
  for f: flow_t do
    voq[f].inc := 0;
    voq[f].egress_inc := 0;
    voq[f].backlog := 0;
    voq[f].balance := 0;
    voq[f].received := 0;
    voq[f].reported := OFF;
    voq[f].flushed := false;
    egress.flow[f].source_inc := 0;
    flow_reset(f);
    down[f].fill := 0;
    undefine down[f].slot;
    up[f].fill := 0;
    undefine up[f].slot;
    data[f].fill := 0;
    undefine data[f].slot;
  end;
  egress.inc := 0;
  if restart_run then
    restarts := RESTARTS;
    flushes := 0;
  else
    restarts := 0;
    flushes := FLUSHES;
  end;
  egress.used := 0;
  egress.ledger := 0;
end;
end;

ruleset f: flow_t do

  -- Source VOQ

  rule "packet arrives"
    !voq[f].flushed & voq[f].backlog < BACKLOG
  ==>
  begin
    voq[f].backlog := voq[f].backlog + 1;
    status_update(f);
    settle(f);
  end;

  rule "cell sent"
    voq[f].backlog > 0 & voq[f].balance > 0 & data[f].fill < DATA_CAPACITY
  ==>
  var m: data_t;
  begin
    voq[f].backlog := voq[f].backlog - 1;
    voq[f].balance := voq[f].balance - 1;
    m.src_inc := voq[f].inc;
    m.dst_inc := voq[f].egress_inc;
    data_add(f, m);
    status_update(f);
    settle(f);
  end;

  rule "balance returned"
    voq[f].balance > voq[f].backlog & up[f].fill < CAPACITY
  ==>
  begin
    send_return(f);
    status_update(f);
    settle(f);
  end;

  -- A refresh vector is rare next to the control latency, so it is sent
  -- only while no other report of the VOQ is in flight.
  rule "vector sent"
    up[f].fill = 0
  ==>
  begin
    send_report(f, VECTOR_MSG);
    settle(f);
  end;

  -- The flush drops queued data and returns the balance it discards
  rule "VOQ flushed"
    !voq[f].flushed & flushes > 0
  ==>
  begin
    flushes := flushes - 1;
    voq[f].flushed := true;
    voq[f].backlog := 0;
    if voq[f].balance > 0 then
      send_return(f);
    end;
    status_update(f);
    settle(f);
  end;

  rule "VOQ reopened"
    voq[f].flushed
  ==>
  begin
    voq[f].flushed := false;
    settle(f);
  end;

  rule "source restarts"
    restarts > 0
  ==>
  begin
    restarts := restarts - 1;
    voq_restart(f);
    settle(f);
  end;

  ruleset i: slot_t do
    rule "source takes grant path cell"
      i < down[f].fill
    ==>
    var m: down_t;
        verdict: verdict_t;
    begin
      m := down[f].slot[i];
      down_remove(f, i);
      voq_header(f, m.src_inc, m.dst_inc, verdict);

      if m.kind = GRANT_MSG then
        cover "grant for a flushed VOQ dropped" verdict = TAKE & voq[f].flushed;
        if verdict != TAKE | voq[f].flushed then
          if grant_counted(f, m) then
            egress.flow[f].lost := egress.flow[f].lost + m.cells;
          end;
        else
          assert voq[f].balance + m.cells <= STORE "balance above port share";
          voq[f].balance := voq[f].balance + m.cells;
          voq[f].received := modulo(voq[f].received + m.cells);
        end;
      end;

      status_update(f);
      settle(f);
    end;
  end;

  -- Egress

  rule "grant issued"
    egress.flow[f].status != OFF
    & egress.flow[f].source_inc != UNKNOWN
    & down[f].fill < CAPACITY
  ==>
  var cells: cells_t;
  begin
    if egress.flow[f].status = NORMAL then
      cells := CREDIT;
      assume egress.flow[f].outstanding + cells <= STORE;
    else
      cells := 1;
      assume egress.flow[f].outstanding = 0;
    end;
    assume cells <= free_cells() & within_window(f, cells);
    issue(f, cells);
    settle(f);
  end;

  -- Once the newest slow grant is older than the reorder timeout another
  -- may go out
  rule "slow grant repeated"
    egress.flow[f].status = SLOW
    & egress.flow[f].outstanding > 0
    & free_cells() > 0
    & within_window(f, 1)
    & down[f].fill < CAPACITY
  ==>
  begin
    cover "second slow grant" true;
    issue(f, 1);
    settle(f);
  end;

  -- The egress node sends its own vectors to every node. Only those that
  -- tell a source of a new incarnation are modelled.
  rule "vector sent to source"
    down[f].fill < CAPACITY & voq[f].egress_inc != egress.inc
  ==>
  var m: down_t;
  begin
    m.kind := PEER_VECTOR_MSG;
    m.cells := 0;
    m.src_inc := egress.inc;
    m.dst_inc := egress.flow[f].source_inc;
    down_add(f, m);
    settle(f);
  end;

  -- The backstop limit is far above every latency and the lost-grant bound,
  -- so it fires only on a silent flow.
  rule "backstop write-off"
    egress.flow[f].outstanding > 0
    & egress.flow[f].lost = 0
    & !grant_in_flight(f)
    & !return_in_flight(f)
    & data[f].fill = 0
    & voq[f].balance = 0
  ==>
  begin
    cover "backstop write-off" true;
    write_off(f, egress.flow[f].outstanding);
    settle(f);
  end;

  ruleset i: slot_t do
    rule "egress takes request path cell"
      i < up[f].fill
    ==>
    var m: up_t;
        verdict: verdict_t;
    begin
      m := up[f].slot[i];
      up_remove(f, i);
      egress_header(f, m.src_inc, m.dst_inc, verdict);

      if verdict = TAKE then
        if m.kind = RETURN_MSG then
          assert m.cells <= egress.flow[f].outstanding "return exceeds outstanding";
          egress.flow[f].outstanding := egress.flow[f].outstanding - m.cells;
          egress.ledger := egress.ledger - m.cells;
        else
          egress.flow[f].status := m.status;
          check_received(f, m.received);
        end;
      end;
      settle(f);
    end;

    -- Loss

    rule "grant path cell lost"
      i < down[f].fill
    ==>
    begin
      if grant_counted(f, down[f].slot[i]) then
        egress.flow[f].lost := egress.flow[f].lost + down[f].slot[i].cells;
      end;
      down_remove(f, i);
      settle(f);
    end;

    rule "request path cell lost"
      i < up[f].fill
    ==>
    begin
      up_remove(f, i);
      settle(f);
    end;
  end;

  ruleset i: data_slot_t do
    rule "egress takes data cell"
      i < data[f].fill
    ==>
    var m: data_t;
    begin
      m := data[f].slot[i];
      data_remove(f, i);
      cover "data cell for an old incarnation dropped"
        !pair_current(f, m.src_inc, m.dst_inc);

      if pair_current(f, m.src_inc, m.dst_inc) then
        assert egress.flow[f].outstanding > 0 "data cell without credit";
        egress.flow[f].outstanding := egress.flow[f].outstanding - 1;
        egress.ledger := egress.ledger - 1;
        assert egress.used < STORE "store over its share";
        egress.used := egress.used + 1;
      end;
      settle(f);
    end;

    rule "data cell lost"
      i < data[f].fill
    ==>
    begin
      data_remove(f, i);
      settle(f);
    end;
  end;

end;

rule "egress transmits a cell"
  egress.used > 0
==>
begin
  egress.used := egress.used - 1;
end;

rule "egress restarts"
  restarts > 0
==>
begin
  restarts := restarts - 1;
  egress_restart();
end;

-- Properties

invariant "port conservation"
  egress.ledger = outstanding_total();

invariant "store within port share"
  egress.used + outstanding_total() <= STORE;

invariant "outstanding covers live and lost credit"
  forall f: flow_t do
    live_credit(f) + egress.flow[f].lost <= egress.flow[f].outstanding
  end;

liveness "credit drains"
  forall f: flow_t do egress.flow[f].outstanding = 0 end;

liveness "VOQs drain"
  forall f: flow_t do voq[f].backlog = 0 end;
