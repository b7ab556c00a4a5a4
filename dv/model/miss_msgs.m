-- Instruction cache miss protocol, message level

const
  NumThreads: 2;
  NumLines: 2;
  NumMshrs: 2;
  MaxVersion: 1;
  MaxFences: 1;
  MaxErrors: 1;

type
  thread_t: scalarset(NumThreads);
  line_t: scalarset(NumLines);
  mshr_t: scalarset(NumMshrs);
  half_t: 0..1;
  version_t: 0..MaxVersion;
  sent_t: 0..2;

  thread_state_t: enum { T_RUN, T_WAIT, T_REPLAY, T_FAULT };
  mshr_state_t: enum { M_FREE, M_REQUEST, M_BURST };
  half_state_t: enum { H_BEATS, H_READY, H_WRITTEN, H_DROPPED };

  thread_rec_t: record
    state: thread_state_t;
    line: line_t;
    half: half_t;
    mshr: mshr_t;
    clean_wake: boolean;
    fence_version: array [line_t] of version_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    critical: half_t;
    dropped: boolean;
    half: array [half_t] of half_state_t;
    poison: array [half_t] of boolean;
    data: array [half_t] of version_t;
  end;

  -- A failed half stays invalid, the flag only marks it for the invariants
  cache_rec_t: record
    valid: boolean;
    failed: boolean;
    data: version_t;
  end;

  -- AR request on the MSHR's ID
  ar_msg_t: record
    valid: boolean;
    line: line_t;
    critical: half_t;
  end;

  -- Two R beats of one half line, same ID
  r_msg_t: record
    valid: boolean;
    half: half_t;
    failed: boolean;
    data: version_t;
  end;

  l2_burst_t: record
    active: boolean;
    line: line_t;
    critical: half_t;
    sent: sent_t;
  end;

var
  memory: array [line_t] of version_t;
  cache: array [line_t] of array [half_t] of cache_rec_t;
  thread: array [thread_t] of thread_rec_t;
  mshr: array [mshr_t] of mshr_rec_t;
  ar: array [mshr_t] of ar_msg_t;
  r: array [mshr_t] of r_msg_t;
  l2: array [mshr_t] of l2_burst_t;
  fences_left: 0..MaxFences;
  errors_left: 0..MaxErrors;

function live(m: mshr_t): boolean;
begin
  return mshr[m].state != M_FREE;
end;

function line_held(l: line_t): boolean;
begin
  return exists m: mshr_t do live(m) & mshr[m].line = l end;
end;

function waited_on(m: mshr_t): boolean;
begin
  return exists t: thread_t do thread[t].state = T_WAIT & thread[t].mshr = m end;
end;

function terminal(s: half_state_t): boolean;
begin
  return s = H_WRITTEN | s = H_DROPPED;
end;

procedure clear_thread_wait(t: thread_t);
begin
  undefine thread[t].mshr;
  thread[t].clean_wake := false;
end;

procedure go_run(t: thread_t);
begin
  thread[t].state := T_RUN;
  undefine thread[t].line;
  undefine thread[t].half;
  clear_thread_wait(t);
end;

procedure free_mshr(m: mshr_t);
begin
  mshr[m].state := M_FREE;
  undefine mshr[m].line;
  undefine mshr[m].critical;
  undefine mshr[m].dropped;
  undefine mshr[m].half;
  undefine mshr[m].poison;
  undefine mshr[m].data;
end;

procedure invalidate(l: line_t; h: half_t);
begin
  cache[l][h].valid := false;
  cache[l][h].failed := false;
  undefine cache[l][h].data;
end;

-- Wake the threads that wait on one half of an MSHR, into a fault if the half failed
procedure wake(m: mshr_t; h: half_t; failed: boolean);
begin
  for t: thread_t do
    if thread[t].state = T_WAIT & thread[t].mshr = m & thread[t].half = h then
      if failed then
        thread[t].state := T_FAULT;
        undefine thread[t].line;
        undefine thread[t].half;
        clear_thread_wait(t);
      else
        thread[t].state := T_REPLAY;
        undefine thread[t].mshr;
        thread[t].clean_wake := true;
      end;
    end;
  end;
end;

procedure send_request(m: mshr_t);
begin
  if ar[m].valid then
    error "second AR on an ID whose request is still on the channel";
  end;
  ar[m].valid := true;
  ar[m].line := mshr[m].line;
  ar[m].critical := mshr[m].critical;
  mshr[m].state := M_REQUEST;
  mshr[m].dropped := false;
  for h: half_t do
    mshr[m].half[h] := H_BEATS;
    undefine mshr[m].poison[h];
    undefine mshr[m].data[h];
  end;
end;

-- Look up one window and, on a miss, join or allocate
procedure lookup(t: thread_t; l: line_t; h: half_t);
var joined: boolean;
begin
  if cache[l][h].valid then
    if cache[l][h].data < thread[t].fence_version[l] then
      error "hit returns data older than the thread's last fence.i";
    end;
    go_run(t);
    return;
  end;

  thread[t].line := l;
  thread[t].half := h;
  joined := false;
  for m: mshr_t do
    if live(m) & mshr[m].line = l then
      joined := true;
      if !mshr[m].dropped & mshr[m].half[h] = H_WRITTEN & mshr[m].poison[h] then
        -- The half failed in this burst, so fault at once
        thread[t].state := T_FAULT;
        undefine thread[t].line;
        undefine thread[t].half;
        clear_thread_wait(t);
      elsif !mshr[m].dropped & mshr[m].half[h] = H_WRITTEN then
        -- The half was written and lost again, so replay at once
        thread[t].state := T_REPLAY;
        undefine thread[t].mshr;
        thread[t].clean_wake := false;
      else
        thread[t].state := T_WAIT;
        thread[t].mshr := m;
        thread[t].clean_wake := false;
      end;
    end;
  end;
  if joined then
    return;
  end;

  for m: mshr_t do
    if !joined & !live(m) then
      joined := true;
      mshr[m].line := l;
      mshr[m].critical := h;
      send_request(m);
      -- The other half is valid only when it is the good half of a failed line, and it stays so
      invalidate(l, h);
      thread[t].state := T_WAIT;
      thread[t].mshr := m;
      thread[t].clean_wake := false;
    end;
  end;
  if !joined then
    error "miss found no free MSHR";
  end;
end;

startstate "reset"
begin
  for l: line_t do
    memory[l] := 0;
    for h: half_t do
      invalidate(l, h);
    end;
  end;
  for t: thread_t do
    go_run(t);
    for l: line_t do
      thread[t].fence_version[l] := 0;
    end;
  end;
  for m: mshr_t do
    free_mshr(m);
    ar[m].valid := false;
    undefine ar[m].line;
    undefine ar[m].critical;
    r[m].valid := false;
    undefine r[m].half;
    undefine r[m].failed;
    undefine r[m].data;
    l2[m].active := false;
    undefine l2[m].line;
    undefine l2[m].critical;
    undefine l2[m].sent;
  end;
  fences_left := MaxFences;
  errors_left := MaxErrors;
end;

-- Threads
ruleset t: thread_t; l: line_t; h: half_t do
  rule "fetch"
    thread[t].state = T_RUN
  ==>
  begin
    lookup(t, l, h);
  end;
end;

ruleset t: thread_t do
  rule "replay"
    thread[t].state = T_REPLAY
  ==>
  var l: line_t;
      h: half_t;
  begin
    l := thread[t].line;
    h := thread[t].half;
    if thread[t].clean_wake & !cache[l][h].valid then
      error "woken waiter misses on replay";
    end;
    lookup(t, l, h);
  end;

  -- A fault holds the thread until the back end redirects it
  rule "redirect after fault"
    thread[t].state = T_FAULT
  ==>
  begin
    go_run(t);
  end;

  rule "fence.i"
    fences_left > 0
  ==>
  begin
    fences_left := fences_left - 1;
    for l: line_t do
      thread[t].fence_version[l] := memory[l];
      for h: half_t do
        invalidate(l, h);
      end;
    end;
    for m: mshr_t do
      if live(m) then
        mshr[m].dropped := true;
        for h: half_t do
          if mshr[m].half[h] = H_READY then
            mshr[m].half[h] := H_DROPPED;
            undefine mshr[m].poison[h];
            undefine mshr[m].data[h];
          end;
        end;
      end;
    end;
    for u: thread_t do
      thread[u].clean_wake := false;
    end;
    go_run(t);
  end;
end;

-- Back end stores that change code
ruleset l: line_t do
  rule "store"
    memory[l] < MaxVersion
  ==>
  begin
    memory[l] := memory[l] + 1;
  end;
end;

-- L2
ruleset m: mshr_t do
  rule "L2 takes AR"
    ar[m].valid
  ==>
  begin
    if l2[m].active then
      error "AR on an ID whose burst is still running";
    end;
    if mshr[m].state != M_REQUEST then
      error "AR from an MSHR that is not requesting";
    end;
    l2[m].active := true;
    l2[m].line := ar[m].line;
    l2[m].critical := ar[m].critical;
    l2[m].sent := 0;
    ar[m].valid := false;
    undefine ar[m].line;
    undefine ar[m].critical;
    mshr[m].state := M_BURST;
  end;
end;

ruleset m: mshr_t; bad: boolean do
  rule "L2 sends a half"
    l2[m].active & !r[m].valid & (!bad | errors_left > 0)
  ==>
  begin
    if bad then
      errors_left := errors_left - 1;
    end;
    r[m].valid := true;
    r[m].half := (l2[m].sent = 0) ? l2[m].critical : 1 - l2[m].critical;
    r[m].failed := bad;
    if bad then
      undefine r[m].data;
    else
      r[m].data := memory[l2[m].line];
    end;
    l2[m].sent := l2[m].sent + 1;
    if l2[m].sent = 2 then
      l2[m].active := false;
      undefine l2[m].line;
      undefine l2[m].critical;
      undefine l2[m].sent;
    end;
  end;
end;

-- MSHRs
ruleset m: mshr_t do
  rule "MSHR takes a half"
    r[m].valid
  ==>
  var h: half_t;
  begin
    h := r[m].half;
    if mshr[m].state != M_BURST then
      error "R beats for an MSHR without a burst";
    end;
    if mshr[m].half[h] != H_BEATS then
      error "R beats for a half that already arrived";
    end;
    if h != mshr[m].critical & mshr[m].half[mshr[m].critical] = H_BEATS then
      error "second half arrived before the critical half";
    end;
    if mshr[m].dropped then
      mshr[m].half[h] := H_DROPPED;
    else
      mshr[m].half[h] := H_READY;
      mshr[m].poison[h] := r[m].failed;
      if !r[m].failed then
        mshr[m].data[h] := r[m].data;
      end;
    end;
    r[m].valid := false;
    undefine r[m].half;
    undefine r[m].failed;
    undefine r[m].data;
  end;

  -- Burst over: free, or ask again for a dropped line that has waiters
  rule "MSHR ends its burst"
    mshr[m].state = M_BURST & terminal(mshr[m].half[0]) & terminal(mshr[m].half[1]) & !r[m].valid
  ==>
  begin
    if mshr[m].dropped & waited_on(m) then
      send_request(m);
    else
      if waited_on(m) then
        error "MSHR freed with a thread still waiting on it";
      end;
      free_mshr(m);
    end;
  end;
end;

-- The fill slot and its write are one step here; their timing against fence.i is in miss_pipe.m
ruleset m: mshr_t; h: half_t do
  rule "fill write"
    mshr[m].state = M_BURST & mshr[m].half[h] = H_READY
  ==>
  begin
    if mshr[m].dropped then
      error "fill write of a dropped MSHR";
    else
      if mshr[m].poison[h] then
        invalidate(mshr[m].line, h);
        cache[mshr[m].line][h].failed := true;
      else
        cache[mshr[m].line][h].valid := true;
        cache[mshr[m].line][h].failed := false;
        cache[mshr[m].line][h].data := mshr[m].data[h];
      end;
      mshr[m].half[h] := H_WRITTEN;
      undefine mshr[m].data[h];
      wake(m, h, mshr[m].poison[h]);
    end;
  end;
end;

-- Ownership
invariant "one MSHR per line"
  forall m1: mshr_t do forall m2: mshr_t do
    (m1 != m2 & live(m1) & live(m2)) -> mshr[m1].line != mshr[m2].line
  end end;

-- Data
invariant "no valid copy older than a thread's fence.i"
  forall t: thread_t do forall l: line_t do forall h: half_t do
    cache[l][h].valid -> cache[l][h].data >= thread[t].fence_version[l]
  end end end;

invariant "valid data never newer than memory"
  forall l: line_t do forall h: half_t do
    cache[l][h].valid -> cache[l][h].data <= memory[l]
  end end;

-- A line is whole in its way unless an MSHR is still filling it or one half failed
invariant "no partial line without an MSHR"
  forall l: line_t do
    cache[l][0].valid != cache[l][1].valid
      -> (line_held(l) | cache[l][0].failed | cache[l][1].failed)
  end;

-- A waiter names a live MSHR of its line whose half is still to come
invariant "waiter has a live MSHR"
  forall t: thread_t do
    thread[t].state = T_WAIT ->
      (live(thread[t].mshr) & mshr[thread[t].mshr].line = thread[t].line
       & (mshr[thread[t].mshr].dropped
          | mshr[thread[t].mshr].half[thread[t].half] = H_BEATS
          | mshr[thread[t].mshr].half[thread[t].half] = H_READY))
  end;

-- Order: a written half matches the burst that wrote it
invariant "written half is valid until a fence.i"
  forall m: mshr_t do forall h: half_t do
    (live(m) & !mshr[m].dropped & mshr[m].half[h] = H_WRITTEN & !mshr[m].poison[h]) ->
      cache[mshr[m].line][h].valid
  end end;

-- Reached cases
cover "second thread joins a burst"
  exists m: mshr_t do
    (forall t: thread_t do thread[t].state = T_WAIT & thread[t].mshr = m end)
  end;

cover "waiter on a dropped MSHR"
  exists t: thread_t do
    thread[t].state = T_WAIT & mshr[thread[t].mshr].dropped
  end;

cover "failed half written"
  exists l: line_t do exists h: half_t do cache[l][h].failed end end;

cover "good half valid while its failed half is requested again"
  exists m: mshr_t do exists h: half_t do
    live(m) & !mshr[m].dropped & mshr[m].half[h] = H_BEATS & cache[mshr[m].line][h].valid
  end end;

-- Progress: from every state the protocol can drain every waiter and every MSHR
liveness "waiters woken and MSHRs freed"
  (forall t: thread_t do thread[t].state != T_WAIT end)
  & (forall m: mshr_t do !live(m) end);
