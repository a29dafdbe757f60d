-- One bank of the bcf_voq_ctl pipeline, cycle by cycle, with one VOQ row
--
-- Both pipeline depths are checked in one run: two stages (read, then
-- modify and write) and three (read, modify, write). Left out: other rows
-- of the bank, which appear only as cycles in which the read port is taken,
-- status refresh scans, flush, and the data path behind the picker. The
-- merge queue holds one entry, because with one row every event merges.

const
  OCCUPANCY: 3;
  BALANCE: 3;
  GRANT: 2;
  MODULUS: 4;
  SLOW_LIMIT: 2;

type
  occupancy_t: 0..OCCUPANCY;
  balance_t: 0..BALANCE;
  count_t: 0..MODULUS-1;
  depth_t: 2..3;
  status_t: enum { OFF, SLOW, NORMAL };

  row_t: record
    occupancy: occupancy_t;
    balance: balance_t;
    status: status_t;
    received: count_t;
  end;

  -- Merged events carry the sum of their parts
  event_t: record
    enqueued: occupancy_t;
    granted: balance_t;
    report: boolean;
    sent: balance_t;
    age: boolean;
  end;

  slot_t: record
    valid: boolean;
    event: event_t;
  end;

  read_stage_t: record
    valid: boolean;
    event: event_t;
    data: row_t;
  end;

  write_stage_t: record
    valid: boolean;
    event: event_t;
    result: row_t;
    announce: boolean;
  end;

  last_write_t: record
    valid: boolean;
    row: row_t;
  end;

  eligibility_t: record
    valid: boolean;
    eligible: boolean;
    allowance: balance_t;
    report: boolean;
  end;

  picker_t: record
    eligible: boolean;
    allowance: balance_t;
    in_flight: boolean;
    job: balance_t;
    reported: boolean;
  end;

var
  depth: depth_t;
  ram: row_t;
  queue: slot_t;
  address: slot_t;
  modify: read_stage_t;
  write: write_stage_t;
  last_write: last_write_t;
  eligibility: eligibility_t;
  picker: picker_t;

  -- Ghosts: credit and data not yet sent, grant cells, last status sent
  credit: balance_t;
  backlog: occupancy_t;
  granted: count_t;
  status_sent: status_t;

function status_of(occupancy: occupancy_t; balance: balance_t): status_t;
begin
  if occupancy <= balance then
    return OFF;
  elsif occupancy - balance < SLOW_LIMIT then
    return SLOW;
  else
    return NORMAL;
  end;
end;

function smaller(a: occupancy_t; b: balance_t): balance_t;
begin
  if a < b then return a; else return b; end;
end;

-- Cells of the job in flight are still counted in the row
function job_cells(): balance_t;
begin
  if picker.in_flight then return picker.job; else return 0; end;
end;

procedure clear_event(var e: event_t);
begin
  e.enqueued := 0;
  e.granted := 0;
  e.report := false;
  e.sent := 0;
  e.age := false;
end;

procedure merge(var into: event_t; e: event_t);
begin
  into.enqueued := into.enqueued + e.enqueued;
  into.granted := into.granted + e.granted;
  assert !(into.report & e.report) "two job reports in one entry";
  cover "job report merged" into.report | e.report;
  into.report := into.report | e.report;
  into.sent := into.sent + e.sent;
  into.age := into.age | e.age;
end;

-- Modify step of the read-modify-write. The aging scan returns only the
-- balance above the occupancy, because the picker may already hold an
-- allowance of up to the occupancy that this row does not show yet.
procedure apply(base: row_t; e: event_t; var result: row_t; var announce: boolean);
begin
  assert base.balance + e.granted >= e.sent "balance negative";
  assert base.occupancy + e.enqueued >= e.sent "occupancy negative";
  result.occupancy := base.occupancy + e.enqueued - e.sent;
  result.balance := base.balance + e.granted - e.sent;
  if e.age & result.balance > result.occupancy then
    cover "aging scan returns credit" result.occupancy > 0;
    credit := credit - (result.balance - result.occupancy);
    result.balance := result.occupancy;
  end;
  result.received := (base.received + e.granted) % MODULUS;
  result.status := status_of(result.occupancy, result.balance);
  announce := result.status != base.status;
end;

-- Write step: the row goes to RAM and its events leave in order
procedure commit(result: row_t; e: event_t; announce: boolean; var next_eligibility: eligibility_t);
begin
  ram := result;
  next_eligibility.valid := true;
  next_eligibility.eligible := result.occupancy > 0 & result.balance > 0;
  next_eligibility.allowance := smaller(result.occupancy, result.balance);
  next_eligibility.report := e.report;
  if announce then
    status_sent := result.status;
  end;
end;

procedure reset_state(d: depth_t);
begin
  depth := d;
  ram.occupancy := 0;
  ram.balance := 0;
  ram.status := OFF;
  ram.received := 0;
  queue.valid := false;
  undefine queue.event;
  address.valid := false;
  undefine address.event;
  modify.valid := false;
  undefine modify.event;
  undefine modify.data;
  write.valid := false;
  undefine write.event;
  undefine write.result;
  undefine write.announce;
  last_write.valid := false;
  undefine last_write.row;
  eligibility.valid := false;
  undefine eligibility.eligible;
  undefine eligibility.allowance;
  undefine eligibility.report;
  picker.eligible := false;
  undefine picker.allowance;
  picker.in_flight := false;
  undefine picker.job;
  undefine picker.reported;
  credit := 0;
  backlog := 0;
  granted := 0;
  status_sent := OFF;
end;

ruleset d: depth_t do
  startstate "pipeline depth"
  begin
    reset_state(d);
  end;
end;

-- One clock cycle. The inputs are the enqueue, grant and aging scan events,
-- whether the picker picks and the dequeue engine reports, and whether the
-- bank read port is taken by another row. A read and a write of the same
-- address in one cycle return the old row, which is the case forwarding
-- must cover.
ruleset enqueue: 0..1; grant: 0..GRANT; scan: boolean; pick: boolean;
        finish: boolean; busy: boolean do
  rule "cycle"
    backlog + job_cells() + enqueue <= OCCUPANCY
    & credit + job_cells() + grant <= BALANCE
    & (!pick | (picker.eligible & !picker.in_flight & picker.allowance > 0))
    & (!finish | (picker.in_flight & !picker.reported))
    & (!busy | queue.valid)
  ==>
  var arriving: event_t;
      next_eligibility: eligibility_t;
      written: last_write_t;
      base: row_t;
      result: row_t;
      announce: boolean;
      ram_before: row_t;
      next_write: write_stage_t;
  begin
    clear_event(arriving);
    next_eligibility.valid := false;
    written.valid := false;
    next_write.valid := false;
    ram_before := ram;

    -- A pick takes the whole allowance. It sees the picker state of the
    -- cycle start, so an eligibility event that arrives with it is ignored.
    if pick then
      assert picker.allowance <= credit "cell sent without credit";
      assert picker.allowance <= backlog "cell sent without data";
      credit := credit - picker.allowance;
      backlog := backlog - picker.allowance;
      picker.in_flight := true;
      picker.job := picker.allowance;
      picker.reported := false;
      picker.eligible := false;
      undefine picker.allowance;
    end;

    -- Eligibility event from the last cycle
    if eligibility.valid then
      if eligibility.report then
        assert picker.in_flight & picker.reported "report event without a job";
        picker.in_flight := false;
        undefine picker.job;
        undefine picker.reported;
      end;
      cover "event ignored during a job" picker.in_flight;
      if !picker.in_flight then
        picker.eligible := eligibility.eligible;
        if eligibility.eligible then
          picker.allowance := eligibility.allowance;
        else
          undefine picker.allowance;
        end;
      end;
    end;

    if finish then
      arriving.report := true;
      arriving.sent := picker.job;
      picker.reported := true;
    end;

    arriving.enqueued := enqueue;
    arriving.granted := grant;
    arriving.age := scan;
    backlog := backlog + enqueue;
    credit := credit + grant;
    granted := (granted + grant) % MODULUS;

    -- Write stage
    if depth = 3 & write.valid then
      commit(write.result, write.event, write.announce, next_eligibility);
      written.valid := true;
      written.row := write.result;
    end;

    -- Modify stage, fed by the youngest write to the row
    if modify.valid then
      if depth = 3 & write.valid then
        base := write.result;
      elsif last_write.valid then
        cover "previous write forwarded" depth = 3;
        base := last_write.row;
      else
        base := modify.data;
      end;
      apply(base, modify.event, result, announce);
      if depth = 3 then
        next_write.valid := true;
        next_write.event := modify.event;
        next_write.result := result;
        next_write.announce := announce;
      else
        commit(result, modify.event, announce, next_eligibility);
        written.valid := true;
        written.row := result;
      end;
    end;

    -- Read stage: RAM data appears next cycle
    if address.valid then
      modify.valid := true;
      modify.event := address.event;
      modify.data := ram_before;
    else
      modify.valid := false;
      undefine modify.event;
      undefine modify.data;
    end;

    if depth = 3 then
      write := next_write;
      if !write.valid then
        undefine write.event;
        undefine write.result;
        undefine write.announce;
      end;
    end;

    last_write := written;
    if !last_write.valid then
      undefine last_write.row;
    end;

    eligibility := next_eligibility;
    if !eligibility.valid then
      undefine eligibility.eligible;
      undefine eligibility.allowance;
      undefine eligibility.report;
    end;

    -- Merge queue: the head enters the pipeline unless the read port is
    -- taken, and new events merge into whatever still waits
    if queue.valid & !busy then
      address := queue;
      queue.valid := false;
      undefine queue.event;
    else
      address.valid := false;
      undefine address.event;
    end;

    if arriving.enqueued > 0 | arriving.granted > 0 | arriving.report | arriving.age then
      if queue.valid then
        merge(queue.event, arriving);
      else
        queue.valid := true;
        queue.event := arriving;
      end;
    end;
  end;
end;

-- Properties

function idle(): boolean;
begin
  return !queue.valid & !address.valid & !modify.valid & !write.valid
       & !eligibility.valid & !picker.in_flight;
end;

invariant "idle row matches the ghosts"
  idle() ->
    ram.occupancy = backlog
    & ram.balance = credit
    & ram.received = granted
    & ram.status = status_of(ram.occupancy, ram.balance)
    & status_sent = ram.status;

invariant "eligible VOQ is never lost"
  idle() ->
    (picker.eligible = (ram.occupancy > 0 & ram.balance > 0))
    & (!picker.eligible | picker.allowance = smaller(ram.occupancy, ram.balance));

liveness "VOQ drains"
  backlog = 0 & !picker.in_flight;
