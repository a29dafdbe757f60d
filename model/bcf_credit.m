-- Credit exchange between a source VOQ and one egress port over lossy cells
--
-- Left out to finish within five minutes: the second source, a second grant
-- in flight, a restart, a flush and a late grant in one run, a second
-- restart (so the 2-bit incarnation never wraps), data sequence numbers and
-- the reorder window, and the choice among flows. Timing is abstracted: the old count is taken
-- whenever nothing of the flow is in flight, fewer than half the modulus
-- are granted within its age, a repeated slow grant may follow the last one
-- at any time, refresh vectors leave only on an empty path, and the
-- backstop fires only on a silent flow whose lost grants are written off
-- and whose return has had its repeat. The slow backlog is always one cell,
-- so the one-cell grant for a flow known only from a vector is not
-- exercised.

const
  FLOWS: 1;
  STORE: 2;
  CREDIT: 2;
  BACKLOG: 2;
  SLOW_LIMIT: 2;
  MODULUS: 6;
  CAPACITY: 2;
  DOWN_CAPACITY: 1;
  DATA_CAPACITY: 1;
  RESTARTS: 1;
  FLUSHES: 1;
  LATES: 1;
  RESTART_RUN: 0;
  FLUSH_RUN: 1;
  LATE_RUN: 2;
  FIRST_RUN: 0;
  LAST_RUN: 2;
  UNKNOWN: 4;

type
  flow_t: scalarset(FLOWS);
  cells_t: 0..STORE;
  balance_t: 0..STORE+CREDIT;
  used_t: 0..STORE+CREDIT;
  backlog_t: 0..BACKLOG;
  count_t: 0..MODULUS-1;
  since_t: 0..MODULUS/2;
  inc_t: 0..3;
  seen_t: 0..UNKNOWN;
  slot_t: 0..CAPACITY-1;
  fill_t: 0..CAPACITY;
  data_slot_t: 0..DATA_CAPACITY-1;
  data_fill_t: 0..DATA_CAPACITY;
  key_t: 0..999999;
  status_t: enum { OFF, SLOW, NORMAL };
  verdict_t: enum { TAKE, DROP_CONTENT, DROP_CELL };
  run_t: FIRST_RUN..LAST_RUN;

  -- egress to source: grants and the egress node's own status vectors
  down_kind_t: enum { GRANT_MSG, PEER_VECTOR_MSG };
  down_t: record
    kind: down_kind_t;
    cells: cells_t;
    src_inc: inc_t;
    dst_inc: seen_t;
    late: boolean;
  end;

  -- source to egress: status messages, status vector entries, returns
  up_kind_t: enum { STATUS_MSG, VECTOR_MSG, RETURN_MSG };
  up_t: record
    kind: up_kind_t;
    status: status_t;
    cells: balance_t;
    received: count_t;
    total: count_t;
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
    balance: balance_t;
    received: count_t;
    returned: count_t;
    return_due: boolean;
    reported: status_t;
    flushed: boolean;
  end;

  -- lost and dead are ghosts: cells of counted grants that were lost or
  -- dropped and are not yet written off, and cells the source returned that
  -- the backstop wrote off before the egress saw the return
  flow_state_t: record
    source_inc: seen_t;
    status: status_t;
    outstanding: cells_t;
    issued: count_t;
    old: count_t;
    since: since_t;
    reported: count_t;
    returned: count_t;
    returned_unknown: boolean;
    lost: cells_t;
    dead: count_t;
  end;

  -- ledger is issued minus consumed, returned and written off, which is
  -- what the four port counters give
  egress_t: record
    inc: inc_t;
    used: used_t;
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
  lates: 0..LATES;
  run: run_t;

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
  if m.late then k := k * 2 + 1; else k := k * 2; end;
  return k;
end;

function up_key(m: up_t): key_t;
var k: key_t;
begin
  if m.kind = STATUS_MSG then k := 0; elsif m.kind = VECTOR_MSG then k := 1; else k := 2; end;
  k := k * 3 + status_code(m.status);
  k := k * (STORE + CREDIT + 1) + m.cells;
  k := k * MODULUS + m.received;
  k := k * MODULUS + m.total;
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
  assert down[f].fill < DOWN_CAPACITY "grant path full";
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
       & !m.late
       & m.src_inc = egress.inc
       & m.dst_inc = egress.flow[f].source_inc;
end;

function pair_current(f: flow_t; src_inc: inc_t; dst_inc: seen_t): boolean;
begin
  return src_inc = egress.flow[f].source_inc & dst_inc = egress.inc;
end;

-- Cells the source has returned and the egress has not taken yet, dead
-- ones included
function pending_returned(f: flow_t): count_t;
begin
  if pair_current(f, voq[f].inc, voq[f].egress_inc) then
    return modulo(voq[f].returned - egress.flow[f].returned);
  else
    return 0;
  end;
end;

function live_returned(f: flow_t): count_t;
begin
  if pair_current(f, voq[f].inc, voq[f].egress_inc) then
    return modulo(pending_returned(f) - egress.flow[f].dead);
  else
    return 0;
  end;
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
  end;
  total := total + live_returned(f);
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

-- A late grant has outlived the delivery bound, so the old count may pass it
function grant_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do
    i < down[f].fill & down[f].slot[i].kind = GRANT_MSG & !down[f].slot[i].late
  end;
end;

function return_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do i < up[f].fill & up[f].slot[i].kind = RETURN_MSG end;
end;

function report_in_flight(f: flow_t): boolean;
begin
  return exists i: slot_t do i < up[f].fill & up[f].slot[i].kind != RETURN_MSG end;
end;

-- Only differences of counts matter, and both ends clear them when the
-- incarnations change. While the VOQ and the flow agree on both
-- incarnations we therefore move every count of that pair so that the
-- egress's own counts are 0, which keeps equivalent states apart no longer.
procedure canonicalize(f: flow_t);
var r: count_t;
    g: count_t;
begin
  if pair_current(f, voq[f].inc, voq[f].egress_inc) then
    r := egress.flow[f].returned;
    g := egress.flow[f].issued;
    voq[f].returned := modulo(voq[f].returned - r);
    voq[f].received := modulo(voq[f].received - g);
    egress.flow[f].returned := 0;
    egress.flow[f].issued := 0;
    egress.flow[f].old := modulo(egress.flow[f].old - g);
    egress.flow[f].reported := modulo(egress.flow[f].reported - g);
    for i: slot_t do
      if i < up[f].fill then
        if pair_current(f, up[f].slot[i].src_inc, up[f].slot[i].dst_inc) then
          if up[f].slot[i].kind = RETURN_MSG then
            up[f].slot[i].total := modulo(up[f].slot[i].total - r);
          else
            up[f].slot[i].received := modulo(up[f].slot[i].received - g);
          end;
        end;
      end;
    end;
    up_sort(f);
  end;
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
  canonicalize(f);
end;

-- Source VOQ

procedure send_report(f: flow_t; kind: up_kind_t);
var m: up_t;
begin
  m.kind := kind;
  m.status := status_of(uncovered(f));
  m.cells := 0;
  m.received := voq[f].received;
  m.total := 0;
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

-- A return carries the VOQ's returned count, so the egress also takes the
-- cells of earlier returns that were lost
procedure send_return_message(f: flow_t; cells: balance_t);
var m: up_t;
begin
  m.kind := RETURN_MSG;
  m.status := OFF;
  m.cells := cells;
  m.received := 0;
  m.total := voq[f].returned;
  m.src_inc := voq[f].inc;
  m.dst_inc := voq[f].egress_inc;
  up_add(f, m);
end;

-- Only the balance above the backlog goes back, because the picker may
-- hold the rest as an allowance
-- A return in flight is never overtaken by half the modulus of later
-- returns of its flow, which stands for the delivery bound and a limit on
-- the cells a flow returns within it
function overtakes_in_window(f: flow_t; cells: balance_t): boolean;
begin
  return forall i: slot_t do
    i < up[f].fill & up[f].slot[i].kind = RETURN_MSG
    & up[f].slot[i].src_inc = voq[f].inc & up[f].slot[i].dst_inc = voq[f].egress_inc
    -> modulo(voq[f].returned + cells - up[f].slot[i].total) < MODULUS / 2
  end;
end;

procedure send_return(f: flow_t);
var cells: balance_t;
begin
  cells := voq[f].balance - voq[f].backlog;
  assume overtakes_in_window(f, cells);
  voq[f].returned := modulo(voq[f].returned + cells);
  voq[f].return_due := true;
  send_return_message(f, cells);
  voq[f].balance := voq[f].backlog;
end;

-- The next vector repeats the latest return with no cells
procedure send_vector(f: flow_t);
begin
  send_report(f, VECTOR_MSG);
  if voq[f].return_due then
    send_return_message(f, 0);
    voq[f].return_due := false;
  end;
end;

-- On first contact with the egress node or on its restart the VOQ sends a
-- vector, because the egress has no status for it.
procedure voq_header(f: flow_t; src_inc: inc_t; dst_inc: seen_t; var verdict: verdict_t);
begin
  cover "source sees egress restart" run != RESTART_RUN
    | (voq[f].egress_inc != UNKNOWN & src_inc = next_inc(voq[f].egress_inc) & voq[f].backlog > 0);
  -- With one cell in flight on the grant path, no cell of the egress's old
  -- incarnation can follow one of its new incarnation, so the source never
  -- sees a stale cell here
  if voq[f].egress_inc = UNKNOWN then
    voq[f].egress_inc := src_inc;
    send_vector(f);
  elsif src_inc = voq[f].egress_inc then
  elsif src_inc = next_inc(voq[f].egress_inc) then
    voq[f].egress_inc := src_inc;
    voq[f].balance := 0;
    voq[f].received := 0;
    voq[f].returned := 0;
    voq[f].return_due := false;
    voq[f].reported := status_of(uncovered(f));
    send_vector(f);
  else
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
  voq[f].returned := 0;
  voq[f].return_due := false;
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
  egress.flow[f].reported := 0;
  egress.flow[f].returned := 0;
  egress.flow[f].returned_unknown := false;
  egress.flow[f].lost := 0;
  egress.flow[f].dead := 0;
end;

-- After a late grant the ghost can only bound the loss by the outstanding
procedure add_lost(f: flow_t; cells: cells_t);
begin
  if egress.flow[f].lost + cells > egress.flow[f].outstanding then
    assert run = LATE_RUN "lost credit beyond the outstanding";
    egress.flow[f].lost := egress.flow[f].outstanding;
  else
    egress.flow[f].lost := egress.flow[f].lost + cells;
  end;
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
  cover "source restart writes off credit" run != RESTART_RUN
    | (egress.flow[f].source_inc != UNKNOWN & src_inc = next_inc(egress.flow[f].source_inc)
       & egress.flow[f].outstanding > 0);
  cover "egress drops stale cell" run != RESTART_RUN
    | (egress.flow[f].source_inc != UNKNOWN & src_inc != egress.flow[f].source_inc
       & src_inc != next_inc(egress.flow[f].source_inc));
  if egress.flow[f].source_inc = UNKNOWN then
    egress.flow[f].source_inc := src_inc;
  elsif src_inc = egress.flow[f].source_inc then
  elsif src_inc = next_inc(egress.flow[f].source_inc) then
    write_off(f, egress.flow[f].outstanding);
    flow_reset(f);
    egress.flow[f].source_inc := src_inc;
  else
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
--
-- A report ahead of the grant count can only follow a grant that arrived
-- after it was written off. The egress takes the report's count as its
-- own, so the grants in flight do not look like half the modulus.
procedure check_received(f: flow_t; received: count_t);
var behind: count_t;
    ahead: count_t;
begin
  ahead := modulo(received - egress.flow[f].issued);
  cover "report ahead of the grant count" run != LATE_RUN | (ahead > 0 & ahead < MODULUS / 2);
  if ahead > 0 & ahead < MODULUS / 2 then
    assert run = LATE_RUN "resynchronization without a late grant";
    egress.flow[f].issued := received;
    egress.flow[f].old := received;
    egress.flow[f].since := 0;
  end;
  -- The normal rows' rule on the grant cells in flight is kept only where
  -- a late grant can upset it, to keep the other runs small
  if run = LATE_RUN then
    egress.flow[f].reported := received;
  end;

  behind := modulo(egress.flow[f].old - received);
  if egress.flow[f].since < MODULUS / 2 then
    assert run = LATE_RUN | behind <= egress.flow[f].lost | behind >= MODULUS - egress.flow[f].since
      "received count outside the window";
    if behind > 0 & behind < MODULUS / 2 & behind <= egress.flow[f].outstanding then
      assert run = LATE_RUN | behind <= egress.flow[f].lost "wrote off a grant that was not lost";
      cover "lost grant written off" true;
      write_off(f, behind);
      if behind <= egress.flow[f].lost then
        egress.flow[f].lost := egress.flow[f].lost - behind;
      else
        egress.flow[f].lost := 0;
      end;
      egress.flow[f].issued := modulo(egress.flow[f].issued - behind);
      egress.flow[f].old := received;
    end;
  end;
end;

-- A return is taken by the distance of its total from the flow's returned
-- count. The cells beyond the outstanding are excess. After a backstop
-- write-off that count is unknown, since the written-off credit may hold
-- returns that never arrived, so the next return takes only its own cells.
procedure take_return(f: flow_t; cells: balance_t; total: count_t);
var d: count_t;
    taken: balance_t;
begin
  d := modulo(total - egress.flow[f].returned);
  if egress.flow[f].returned_unknown then
    cover "return after a backstop write-off" cells > 0;
    if cells > egress.flow[f].outstanding then
      taken := egress.flow[f].outstanding;
    else
      taken := cells;
    end;
    assert run = LATE_RUN | taken = cells "excess return of live credit";
    egress.flow[f].outstanding := egress.flow[f].outstanding - taken;
    egress.ledger := egress.ledger - taken;
    egress.flow[f].dead := 0;
    egress.flow[f].returned := total;
    egress.flow[f].returned_unknown := false;
  elsif d = 0 then
    cover "repeated return ignored" true;
  elsif d < MODULUS / 2 then
    cover "lost return repaired" d > cells;
    if d > egress.flow[f].outstanding then
      taken := egress.flow[f].outstanding;
    else
      taken := d;
    end;
    assert run = LATE_RUN | d = taken "excess return of live credit";
    cover "excess return" run != LATE_RUN | (d > taken);
    egress.flow[f].outstanding := egress.flow[f].outstanding - taken;
    egress.ledger := egress.ledger - taken;
    egress.flow[f].returned := total;
  else
    cover "stale return ignored" true;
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
  m.late := false;
  down_add(f, m);
end;

-- Grants wait while half the modulus has been granted since the old count,
-- which stands for a copy age that is short next to the grant rate
function within_window(f: flow_t; cells: cells_t): boolean;
begin
  return egress.flow[f].since + cells < MODULUS / 2;
end;

-- Start. One run restarts a node, one flushes the VOQ and one delays a grant
-- past the bound, because any two in one run take too long to check.

ruleset start_run: run_t do
startstate "restart, flush or late grant"
begin
  for f: flow_t do
    voq[f].inc := 0;
    voq[f].egress_inc := 0;
    voq[f].backlog := 0;
    voq[f].balance := 0;
    voq[f].received := 0;
    voq[f].returned := 0;
    voq[f].return_due := false;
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
  run := start_run;
  restarts := 0;
  flushes := 0;
  lates := 0;
  if start_run = RESTART_RUN then
    restarts := RESTARTS;
  elsif start_run = FLUSH_RUN then
    flushes := FLUSHES;
  else
    lates := LATES;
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
    send_vector(f);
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
        cover "grant for a flushed VOQ dropped" run != FLUSH_RUN | (verdict = TAKE & voq[f].flushed);
        if verdict != TAKE | voq[f].flushed then
          if grant_counted(f, m) then
            add_lost(f, m.cells);
          end;
        else
          assert run = LATE_RUN | voq[f].balance + m.cells <= STORE "balance above port share";
          -- A late grant lifts the balance above what the egress counts,
          -- and the slow rows may grant on top of it. Keep the search finite.
          assume voq[f].balance + m.cells <= STORE + CREDIT;
          cover "late grant taken" run != LATE_RUN | (m.late);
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
    & down[f].fill < DOWN_CAPACITY
  ==>
  var cells: cells_t;
  begin
    if egress.flow[f].status = NORMAL then
      cells := CREDIT;
      assume egress.flow[f].outstanding + cells <= STORE;
      assume run != LATE_RUN | modulo(egress.flow[f].issued - egress.flow[f].reported) < SLOW_LIMIT;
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
    & down[f].fill < DOWN_CAPACITY
  ==>
  begin
    cover "second slow grant" true;
    issue(f, 1);
    settle(f);
  end;

  -- The egress node sends its own vectors to every node. Only those that
  -- tell a source of a new incarnation are modelled.
  rule "vector sent to source"
    down[f].fill < DOWN_CAPACITY & voq[f].egress_inc != egress.inc
  ==>
  var m: down_t;
  begin
    m.kind := PEER_VECTOR_MSG;
    m.cells := 0;
    m.src_inc := egress.inc;
    m.dst_inc := egress.flow[f].source_inc;
    m.late := false;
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
    & !voq[f].return_due
    & data[f].fill = 0
    & voq[f].balance = 0
  ==>
  begin
    cover "backstop write-off" true;
    cover "return and its repeat lost" pending_returned(f) > 0;
    egress.flow[f].dead := pending_returned(f);
    egress.flow[f].returned_unknown := true;
    write_off(f, egress.flow[f].outstanding);
    settle(f);
  end;

  -- A grant outlives the delivery bound, which the age limits of the
  -- control path are meant to rule out
  ruleset i: slot_t do
    rule "grant delayed past the bound"
      lates > 0
      & i < down[f].fill
      & down[f].slot[i].kind = GRANT_MSG
      & !down[f].slot[i].late
    ==>
    begin
      lates := lates - 1;
      down[f].slot[i].late := true;
      down_sort(f);
      settle(f);
    end;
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
          take_return(f, m.cells, m.total);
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
        add_lost(f, down[f].slot[i].cells);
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
        run != RESTART_RUN | (!pair_current(f, m.src_inc, m.dst_inc));

      if pair_current(f, m.src_inc, m.dst_inc) then
        cover "late cell" run != LATE_RUN | (egress.flow[f].outstanding = 0);
        if egress.flow[f].outstanding > 0 then
          egress.flow[f].outstanding := egress.flow[f].outstanding - 1;
          egress.ledger := egress.ledger - 1;
        else
          assert run = LATE_RUN "data cell without credit";
        end;
        assert run = LATE_RUN | egress.used < STORE "store over its share";
        assume egress.used < STORE + CREDIT;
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
  run = LATE_RUN | egress.used + outstanding_total() <= STORE;

invariant "outstanding covers live and lost credit"
  run = LATE_RUN
  | forall f: flow_t do
      live_credit(f) + egress.flow[f].lost <= egress.flow[f].outstanding
    end;

invariant "returned counts within half the modulus"
  run = LATE_RUN
  | forall f: flow_t do live_returned(f) < MODULUS / 2 end;

liveness "credit drains"
  forall f: flow_t do egress.flow[f].outstanding = 0 end;

liveness "VOQs drain"
  forall f: flow_t do voq[f].backlog = 0 end;
