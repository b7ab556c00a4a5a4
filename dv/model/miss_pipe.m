-- Instruction cache fetch and fill pipeline, cycle level

const
  NumThreads: 2;
  NumLines: 2;
  NumWays: 2;
  NumMshrs: 2;
  ProgramWindows: 2;
  MaxVersion: 1;
  MaxFences: 1;

  -- Clear of the valid bits by fence.i wins over a fill setting one in the same cycle
  FenceBeatsFill: true;
  -- The burst-end decision counts a thread that joins in the same cycle
  JoinSeenAtBurstEnd: true;

type
  thread_t: 0..NumThreads - 1;
  line_t: 0..NumLines - 1;
  way_t: 0..NumWays - 1;
  mshr_t: 0..NumMshrs - 1;
  half_t: 0..1;
  port_t: 0..1;
  window_t: 0..ProgramWindows - 1;
  version_t: 0..MaxVersion;
  sent_t: 0..2;
  pick_t: 0..NumMshrs;
  fence_pick_t: 0..1;

  choice_t: enum { C_IDLE, C_THREAD0, C_THREAD1, C_FILL };
  slot_kind_t: enum { S_IDLE, S_FETCH, S_FILL };
  mshr_state_t: enum { M_FREE, M_REQUEST, M_BURST };
  half_state_t: enum { H_BEATS, H_READY, H_GRANTED, H_WRITTEN, H_DROPPED };

  -- F1 register of one port
  slot_t: record
    kind: slot_kind_t;
    thread: thread_t;
    window: window_t;
    mshr: mshr_t;
    half: half_t;
  end;

  thread_rec_t: record
    fetch: window_t;
    deliver: window_t;
    waiting: boolean;
    wait_mshr: mshr_t;
    wait_half: half_t;
    clean_wake: boolean;
    fence_version: array [line_t] of version_t;
  end;

  -- Tags are kept per bank, valid bits per half in flops
  way_rec_t: record
    tag: array [half_t] of line_t;
    valid: array [half_t] of boolean;
    data: array [half_t] of version_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    way: way_t;
    critical: half_t;
    dropped: boolean;
    sent: sent_t;
    half: array [half_t] of half_state_t;
    data: array [half_t] of version_t;
  end;

var
  memory: array [line_t] of version_t;
  way: array [way_t] of way_rec_t;
  thread: array [thread_t] of thread_rec_t;
  mshr: array [mshr_t] of mshr_rec_t;
  slot: array [port_t] of slot_t;
  fences_left: 0..MaxFences;

-- Thread 0 loops over both halves of line 0, thread 1 over the first half of line 1
function line_of(t: thread_t; w: window_t): line_t;
begin
  return t;
end;

function half_of(t: thread_t; w: window_t): half_t;
begin
  return (t = 0) ? w : 0;
end;

function next_window(t: thread_t; w: window_t): window_t;
begin
  return (t = 0) ? (w + 1) % ProgramWindows : 0;
end;

function live(m: mshr_t): boolean;
begin
  return mshr[m].state != M_FREE;
end;

function terminal(s: half_state_t): boolean;
begin
  return s = H_WRITTEN | s = H_DROPPED;
end;

function fetchable(t: thread_t): boolean;
begin
  return !thread[t].waiting;
end;

function fill_ready(): boolean;
begin
  return exists m: mshr_t do exists h: half_t do
    mshr[m].state = M_BURST & mshr[m].half[h] = H_READY end end;
end;

-- The fill request offered to F0 is the lowest ready half
function fill_mshr(): mshr_t;
begin
  for m: mshr_t do
    for h: half_t do
      if mshr[m].state = M_BURST & mshr[m].half[h] = H_READY then
        return m;
      end;
    end;
  end;
  error "no fill request";
end;

function fill_half(): half_t;
begin
  for m: mshr_t do
    for h: half_t do
      if mshr[m].state = M_BURST & mshr[m].half[h] = H_READY then
        return h;
      end;
    end;
  end;
  error "no fill request";
end;

function choice_thread(c: choice_t): thread_t;
begin
  return (c = C_THREAD0) ? 0 : 1;
end;

function choice_bank(c: choice_t; second: boolean): half_t;
begin
  if c = C_FILL then
    return fill_half();
  elsif second then
    return half_of(choice_thread(c), next_window(choice_thread(c), thread[choice_thread(c)].fetch));
  else
    return half_of(choice_thread(c), thread[choice_thread(c)].fetch);
  end;
end;

procedure clear_slot(p: port_t);
begin
  slot[p].kind := S_IDLE;
  undefine slot[p].thread;
  undefine slot[p].window;
  undefine slot[p].mshr;
  undefine slot[p].half;
end;

procedure free_mshr(m: mshr_t);
begin
  mshr[m].state := M_FREE;
  undefine mshr[m].line;
  undefine mshr[m].way;
  undefine mshr[m].critical;
  undefine mshr[m].dropped;
  undefine mshr[m].sent;
  undefine mshr[m].half;
  undefine mshr[m].data;
end;

procedure start_request(m: mshr_t);
begin
  mshr[m].state := M_REQUEST;
  mshr[m].dropped := false;
  undefine mshr[m].sent;
  for h: half_t do
    mshr[m].half[h] := H_BEATS;
    undefine mshr[m].data[h];
  end;
end;

procedure stop_waiting(t: thread_t);
begin
  thread[t].waiting := false;
  undefine thread[t].wait_mshr;
  undefine thread[t].wait_half;
end;

procedure squash(t: thread_t);
begin
  thread[t].fetch := thread[t].deliver;
  thread[t].clean_wake := false;
  stop_waiting(t);
end;

startstate "reset"
begin
  for l: line_t do
    memory[l] := 0;
  end;
  for w: way_t do
    for h: half_t do
      undefine way[w].tag[h];
      way[w].valid[h] := false;
      undefine way[w].data[h];
    end;
  end;
  for t: thread_t do
    thread[t].fetch := 0;
    thread[t].deliver := 0;
    thread[t].clean_wake := false;
    stop_waiting(t);
    for l: line_t do
      thread[t].fence_version[l] := 0;
    end;
  end;
  for m: mshr_t do
    free_mshr(m);
  end;
  for p: port_t do
    clear_slot(p);
  end;
  fences_left := MaxFences;
end;

-- Stores to line 0 reach memory between cycles
rule "store"
  memory[0] < MaxVersion
==>
begin
  memory[0] := memory[0] + 1;
end;

-- One clock cycle. The parameters are the inputs of the cycle: the two F0 slots, an L2 half and a
-- fence.i pulse of thread 0. AR ready is always high.
ruleset choice0: choice_t; choice1: choice_t; beat: pick_t; fence: fence_pick_t do
  rule "cycle"
    -- F0 slots must be legal
    (choice0 != C_FILL | choice1 != C_FILL)
    & (choice0 = C_IDLE | choice0 = C_FILL | fetchable(choice_thread(choice0)))
    & (choice1 = C_IDLE | choice1 = C_FILL | fetchable(choice_thread(choice1)))
    & ((choice0 != C_FILL & choice1 != C_FILL) | fill_ready())
    & (choice0 = C_IDLE | choice1 = C_IDLE
       | choice_bank(choice0, false) != choice_bank(choice1, choice0 = choice1))
    & (beat = 0 | (mshr[beat - 1].state = M_BURST & mshr[beat - 1].sent < 2))
    & (fence = 0 | fences_left > 0)
  ==>
  var old_way: array [way_t] of way_rec_t;
      old_thread: array [thread_t] of thread_rec_t;
      old_mshr: array [mshr_t] of mshr_rec_t;
      old_slot: array [port_t] of slot_t;
      killed: array [thread_t] of boolean;
      joined: array [mshr_t] of boolean;
      filling: array [way_t] of boolean;
      hits: 0..NumWays;
      hit_way: way_t;
      t: thread_t;
      w: window_t;
      l: line_t;
      h: half_t;
      found: boolean;
      fill_m: mshr_t;
      fill_h: half_t;
      issue_t: thread_t;
      issue_w: window_t;
      m: mshr_t;
  begin
    old_way := way;
    old_thread := thread;
    old_mshr := mshr;
    old_slot := slot;
    for u: thread_t do
      killed[u] := (fence = u + 1);
    end;
    for k: mshr_t do
      joined[k] := false;
    end;
    for v: way_t do
      filling[v] := exists k: mshr_t do live(k) & mshr[k].way = v end;
    end;

    if fill_ready() then
      fill_m := fill_mshr();
      fill_h := fill_half();
    end;

    -- F1 fetch ports, port 0 first, so port 1 sees port 0's miss
    for p: port_t do
      if old_slot[p].kind = S_FETCH then
        t := old_slot[p].thread;
        w := old_slot[p].window;
        l := line_of(t, w);
        h := half_of(t, w);
        if !killed[t] then
          hits := 0;
          for v: way_t do
            if old_way[v].valid[h] & old_way[v].tag[h] = l then
              hits := hits + 1;
              hit_way := v;
            end;
          end;
          if hits > 1 then
            error "one half line hits in two ways";
          end;

          if hits = 1 then
            -- Deliver in program order
            if w != thread[t].deliver then
              error "window delivered out of order";
            end;
            thread[t].clean_wake := false;
            thread[t].deliver := next_window(t, w);
            if old_way[hit_way].data[h] < thread[t].fence_version[l] then
              error "hit returns data older than the thread's last fence.i";
            end;
          else
            if thread[t].clean_wake then
              error "woken waiter misses on replay";
            end;

            -- Compare with live MSHRs and with port 0's allocation
            found := false;
            for k: mshr_t do
              if live(k) & mshr[k].line = l then
                found := true;
                if !mshr[k].dropped & mshr[k].half[h] = H_WRITTEN then
                  -- Written and lost again: replay without waiting
                  stop_waiting(t);
                else
                  thread[t].waiting := true;
                  thread[t].wait_mshr := k;
                  thread[t].wait_half := h;
                  joined[k] := true;
                end;
              end;
            end;
            for k: mshr_t do
              if !found & !live(k) then
                for v: way_t do
                  -- Take an empty way first
                  if !found & !filling[v]
                     & (!old_way[v].valid[0] & !old_way[v].valid[1]
                        | forall x: way_t do
                            filling[x] | old_way[x].valid[0] | old_way[x].valid[1]
                          end)
                  then
                    found := true;
                    filling[v] := true;
                    mshr[k].line := l;
                    mshr[k].way := v;
                    mshr[k].critical := h;
                    start_request(k);
                    for j: half_t do
                      way[v].valid[j] := false;
                    end;
                    thread[t].waiting := true;
                    thread[t].wait_mshr := k;
                    thread[t].wait_half := h;
                    joined[k] := true;
                  end;
                end;
              end;
            end;

            -- Rewind; a younger window of the thread in this cycle is killed
            thread[t].fetch := w;
            thread[t].clean_wake := false;
            killed[t] := true;
          end;
        end;
      end;
    end;

    -- F1 fill: set valid and wake waiters
    for p: port_t do
      if old_slot[p].kind = S_FILL then
        m := old_slot[p].mshr;
        h := old_slot[p].half;
        if old_mshr[m].dropped | (FenceBeatsFill & fence != 0) then
          mshr[m].half[h] := H_DROPPED;
        else
          way[old_mshr[m].way].valid[h] := true;
          mshr[m].half[h] := H_WRITTEN;
          for u: thread_t do
            if old_thread[u].waiting & old_thread[u].wait_mshr = m & old_thread[u].wait_half = h
               & thread[u].waiting then
              stop_waiting(u);
              thread[u].clean_wake := true;
            end;
          end;
        end;
        undefine mshr[m].data[h];
      end;
    end;

    -- fence.i pulse: clear every valid bit, drop live MSHRs, squash the thread
    if fence != 0 then
      fences_left := fences_left - 1;
      for v: way_t do
        for j: half_t do
          if FenceBeatsFill | !(exists p: port_t do old_slot[p].kind = S_FILL
                                 & old_mshr[old_slot[p].mshr].way = v
                                 & old_slot[p].half = j end) then
            way[v].valid[j] := false;
          end;
        end;
      end;
      for k: mshr_t do
        if old_mshr[k].state != M_FREE then
          mshr[k].dropped := true;
        end;
      end;
      for u: thread_t do
        thread[u].clean_wake := false;
      end;
      t := 0;
      for j: line_t do
        thread[t].fence_version[j] := memory[j];
      end;
      squash(t);
    end;

    -- MSHR burst end
    for k: mshr_t do
      if old_mshr[k].state = M_BURST & terminal(old_mshr[k].half[0])
         & terminal(old_mshr[k].half[1]) then
        if old_mshr[k].dropped
           & ((exists u: thread_t do old_thread[u].waiting & old_thread[u].wait_mshr = k end)
              | (JoinSeenAtBurstEnd & joined[k])) then
          start_request(k);
        else
          free_mshr(k);
        end;
      end;
    end;

    -- AR channel takes the lowest requesting MSHR
    found := false;
    for k: mshr_t do
      if !found & old_mshr[k].state = M_REQUEST then
        found := true;
        mshr[k].state := M_BURST;
        mshr[k].sent := 0;
      end;
    end;

    -- L2 returns one half line, critical half first
    if beat != 0 then
      m := beat - 1;
      h := (old_mshr[m].sent = 0) ? old_mshr[m].critical : 1 - old_mshr[m].critical;
      mshr[m].sent := old_mshr[m].sent + 1;
      if old_mshr[m].dropped | fence != 0 then
        mshr[m].half[h] := H_DROPPED;
      else
        mshr[m].half[h] := H_READY;
        mshr[m].data[h] := memory[old_mshr[m].line];
      end;
    end;

    -- F0: fill slot writes tag and data, fetch slots move to F1
    for p: port_t do
      clear_slot(p);
    end;
    for p: port_t do
      if (p = 0 ? choice0 : choice1) = C_FILL then
        slot[p].kind := S_FILL;
        slot[p].mshr := fill_m;
        slot[p].half := fill_h;
        mshr[fill_m].half[fill_h] := H_GRANTED;
        way[old_mshr[fill_m].way].tag[fill_h] := old_mshr[fill_m].line;
        way[old_mshr[fill_m].way].data[fill_h] := old_mshr[fill_m].data[fill_h];
      elsif (p = 0 ? choice0 : choice1) != C_IDLE then
        issue_t := choice_thread(p = 0 ? choice0 : choice1);
        if p = 1 & choice0 = choice1 then
          issue_w := next_window(issue_t, old_thread[issue_t].fetch);
        else
          issue_w := old_thread[issue_t].fetch;
        end;
        -- A stall, fault or squash of the thread in this cycle kills its F0 windows, which the
        -- design does by epoch
        if !killed[issue_t] then
          slot[p].kind := S_FETCH;
          slot[p].thread := issue_t;
          slot[p].window := issue_w;
          thread[issue_t].fetch := next_window(issue_t, issue_w);
        end;
      end;
    end;
  end;
end;

-- Ownership
invariant "one MSHR per line"
  forall m1: mshr_t do forall m2: mshr_t do
    (m1 != m2 & live(m1) & live(m2)) -> mshr[m1].line != mshr[m2].line
  end end;

invariant "one MSHR per way"
  forall m1: mshr_t do forall m2: mshr_t do
    (m1 != m2 & live(m1) & live(m2)) -> mshr[m1].way != mshr[m2].way
  end end;

invariant "a half line sits in one way"
  forall h: half_t do forall v1: way_t do forall v2: way_t do
    (v1 != v2 & way[v1].valid[h] & way[v2].valid[h]) -> way[v1].tag[h] != way[v2].tag[h]
  end end end;

-- Data
invariant "no valid copy older than a thread's fence.i"
  forall t: thread_t do forall v: way_t do forall h: half_t do
    way[v].valid[h] -> way[v].data[h] >= thread[t].fence_version[way[v].tag[h]]
  end end end;

-- A waiter names a live MSHR of its window's line whose half is still to come
invariant "waiter has a live MSHR"
  forall t: thread_t do
    thread[t].waiting ->
      (live(thread[t].wait_mshr)
       & mshr[thread[t].wait_mshr].line = line_of(t, thread[t].fetch)
       & (mshr[thread[t].wait_mshr].dropped
          | !terminal(mshr[thread[t].wait_mshr].half[thread[t].wait_half])))
  end;

invariant "no partial line without an MSHR"
  forall v: way_t do
    way[v].valid[0] != way[v].valid[1] -> exists m: mshr_t do live(m) & mshr[m].way = v end
  end;

-- Reached cases
cover "both ports miss one line in one cycle"
  slot[0].kind = S_FETCH & slot[1].kind = S_FETCH
  & line_of(slot[0].thread, slot[0].window) = line_of(slot[1].thread, slot[1].window)
  & !(exists m: mshr_t do live(m) end);

cover "two misses allocate in one cycle"
  slot[0].kind = S_FETCH & slot[1].kind = S_FETCH & slot[0].thread != slot[1].thread
  & !(exists m: mshr_t do live(m) end)
  & !way[0].valid[0] & !way[1].valid[0];

cover "waiter on a dropped MSHR"
  exists t: thread_t do thread[t].waiting & mshr[thread[t].wait_mshr].dropped end;

cover "both lines cached"
  forall v: way_t do way[v].valid[0] & way[v].valid[1] end;

-- Progress: every thread can go on delivering its program
liveness "threads deliver"
  thread[0].deliver = 0 & thread[1].deliver = 0 & !thread[0].waiting & !thread[1].waiting;
