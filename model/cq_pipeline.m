const
  CQ_COUNT: 2;
  CQ_SIZE: 4;
  SMALL_CQ_SIZE: 2;
  TAG_COUNT: 3;
  SQ_SIZE: 4;

  -- the counterexample runs change one of these
  -- stage 1 also takes the tail, phase and park state that stage 3 writes in its cycle
  WRITE_BYPASS: true;
  -- the park state is bypassed like tail and phase
  PARK_BYPASS: true;
  -- 0: drain check on head doorbells only
  -- 1: also after appends, each event seeing the other only a cycle later
  -- 2: after doorbells, appends and drained posts, against the state after both
  DRAIN_CHECK: 2;
  -- a drain that finds the cq full leaves its completion at the head of the park list
  DRAIN_ABORT: true;
  -- 0: fetch pointer, 1: landed head of the previous cycle, 2: landed head forwarded
  SQ_CHECK_HEAD: 2;

type
  cq_id: 0..CQ_COUNT-1;
  cq_input: 0..CQ_COUNT;
  cq_ptr: 0..CQ_SIZE-1;
  cq_count: 0..CQ_SIZE-1;
  tag_t: 0..TAG_COUNT-1;
  tag_count: 0..TAG_COUNT;
  phase_t: 0..1;
  sq_ptr: 0..SQ_SIZE-1;
  sq_value: 0..SQ_SIZE;
  sq_input: 0..SQ_SIZE+1;
  part_t: enum { PART_CQ, PART_SQ };

  stage: record
    tag: tag_t;
    cq: cq_id;
    drain: boolean;
    tail: cq_ptr;
    phase: phase_t;
    head: cq_ptr;
    parked: boolean;
    post: boolean;
  end;

var
  part: part_t;

  -- pipeline registers in front of stages 2 and 3
  s2: stage;
  s3: stage;

  -- cq state, park lists and drain requests
  cq_tail: array [cq_id] of cq_ptr;
  cq_phase: array [cq_id] of phase_t;
  cq_head: array [cq_id] of cq_ptr;
  park_head: array [cq_id] of tag_t;
  park_tail: array [cq_id] of tag_t;
  park_next: array [tag_t] of tag_t;
  drain_req: array [cq_id] of boolean;
  drain_busy: array [cq_id] of boolean;

  -- bookkeeping for the checks
  tag_cq: array [tag_t] of cq_id;
  tag_ahead: array [tag_t] of 0..TAG_COUNT-1;
  tag_parked: array [tag_t] of boolean;
  quiet: boolean;

  -- sq doorbell check
  sq_tail: sq_ptr;
  sq_fetch: sq_ptr;
  sq_head: sq_ptr;
  host_sq_head: sq_ptr;
  host_in_step: boolean;

-- cq 0 has four entries and cq 1 two
function cq_size(c: cq_id): 2..CQ_SIZE;
begin
  return c = 0 ? CQ_SIZE : SMALL_CQ_SIZE;
end;

function cq_dist(c: cq_id; start: cq_ptr; stop: cq_ptr): cq_count;
begin
  return (stop + cq_size(c) - start) % cq_size(c);
end;

function cq_next(c: cq_id; ptr: cq_ptr): cq_ptr;
begin
  return (ptr + 1) % cq_size(c);
end;

function has_space(c: cq_id; tail: cq_ptr; head: cq_ptr): boolean;
begin
  return cq_next(c, tail) != head;
end;

function sq_dist(start: sq_ptr; stop: sq_ptr): sq_ptr;
begin
  return (stop + SQ_SIZE - start) % SQ_SIZE;
end;

function sq_free(head: sq_ptr; tail: sq_ptr): sq_ptr;
begin
  return SQ_SIZE - 1 - sq_dist(head, tail);
end;

function parked(c: cq_id): boolean;
begin
  return !isundefined(park_head[c]);
end;

function busy(t: tag_t): boolean;
begin
  return !isundefined(tag_cq[t]);
end;

function in_pipe(c: cq_id): boolean;
begin
  return (!isundefined(s2.tag) & s2.cq = c) | (!isundefined(s3.tag) & s3.cq = c);
end;

function drain_ready(c: cq_id): boolean;
begin
  return drain_req[c] & !drain_busy[c];
end;

function all_free(): boolean;
begin
  return forall t: tag_t do !busy(t) end;
end;

startstate "cq pipeline"
begin
  part := PART_CQ;
  undefine s2;
  undefine s3;
  for c: cq_id do
    cq_tail[c] := 0;
    cq_phase[c] := 1;
    cq_head[c] := 0;
    drain_req[c] := false;
    drain_busy[c] := false;
  end;
  undefine park_head;
  undefine park_tail;
  undefine park_next;
  undefine tag_cq;
  undefine tag_ahead;
  for t: tag_t do
    tag_parked[t] := false;
  end;
  quiet := false;
  undefine sq_tail;
  undefine sq_fetch;
  undefine sq_head;
  undefine host_sq_head;
  undefine host_in_step;
end;

startstate "sq doorbell"
begin
  part := PART_SQ;
  undefine s2;
  undefine s3;
  undefine cq_tail;
  undefine cq_phase;
  undefine cq_head;
  undefine park_head;
  undefine park_tail;
  undefine park_next;
  undefine drain_req;
  undefine drain_busy;
  undefine tag_cq;
  undefine tag_ahead;
  undefine tag_parked;
  quiet := false;
  sq_tail := 0;
  sq_fetch := 0;
  sq_head := 0;
  host_sq_head := 0;
  host_in_step := true;
end;

-- one clock of the completion pipeline; new_cq = CQ_COUNT offers no completion,
-- db_count = 0 rings no head doorbell, pick chooses among ready drains
ruleset new_cq: cq_input; db_cq: cq_id; db_count: cq_count; pick: cq_id do
  rule "clock"
    part = PART_CQ &
    (new_cq = CQ_COUNT | !quiet) &
    (db_count = 0 | db_count <= cq_dist(db_cq, cq_head[db_cq], cq_tail[db_cq])) &
    (db_count != 0 | db_cq = 0) &
    (pick = 0 | drain_ready(pick))
  ==>
  var
    tail_next: array [cq_id] of cq_ptr;
    phase_next: array [cq_id] of phase_t;
    head_next: array [cq_id] of cq_ptr;
    parked_before: array [cq_id] of boolean;
    first_parked: array [cq_id] of tag_t;
    ready: array [cq_id] of boolean;
    doorbell_event: array [cq_id] of boolean;
    append_event: array [cq_id] of boolean;
    drained_event: array [cq_id] of boolean;
    result_valid: boolean;
    result: stage;
    next2: stage;
    next3: stage;
    chosen: cq_input;
    injected: boolean;
    new_tag: tag_count;
    ahead_count: tag_count;
  begin
    for c: cq_id do
      tail_next[c] := cq_tail[c];
      phase_next[c] := cq_phase[c];
      head_next[c] := cq_head[c];
      parked_before[c] := parked(c);
      ready[c] := drain_ready(c);
      if parked(c) then
        first_parked[c] := park_head[c];
      else
        undefine first_parked[c];
      end;
      doorbell_event[c] := false;
      append_event[c] := false;
      drained_event[c] := false;
    end;
    undefine result;
    undefine next2;
    undefine next3;

    -- head doorbell lands at the end of the cycle
    if db_count > 0 then
      head_next[db_cq] := (cq_head[db_cq] + db_count) % cq_size(db_cq);
      doorbell_event[db_cq] := true;
    end;

    -- stage 3: write the entry or append to the park list
    result_valid := !isundefined(s3.tag);
    if result_valid then
      alias c: s3.cq; t: s3.tag do
        if s3.post then
          assert "entry written away from the tail" s3.tail = cq_tail[c] & s3.phase = cq_phase[c];
          assert "entry posted into a full cq" has_space(c, cq_tail[c], cq_head[c]);
          assert "entry posted out of acceptance order" tag_ahead[t] = 0;
          if s3.drain then
            assert "drained completion is not the park list head" park_head[c] = t;
            if park_tail[c] = t then
              undefine park_head[c];
              undefine park_tail[c];
            else
              park_head[c] := park_next[t];
            end;
            undefine park_next[t];
            tag_parked[t] := false;
          end;
          tail_next[c] := cq_next(c, cq_tail[c]);
          if tail_next[c] = 0 then
            phase_next[c] := 1 - cq_phase[c];
          end;
          for other: tag_t do
            if other != t & busy(other) then
              if tag_cq[other] = c then
                tag_ahead[other] := tag_ahead[other] - 1;
              end;
            end;
          end;
          undefine tag_cq[t];
          undefine tag_ahead[t];
        elsif s3.drain then
          assert "drained completion finds the cq full" DRAIN_ABORT;
          cover "drained completion finds the cq full" true;
        else
          assert "completion appended twice" !tag_parked[t];
          if parked(c) then
            park_next[park_tail[c]] := t;
          else
            park_head[c] := t;
          end;
          park_tail[c] := t;
          tag_parked[t] := true;
          append_event[c] := true;
          cover "completion parked" true;
        end;
        if s3.drain then
          drain_busy[c] := false;
          drained_event[c] := true;
        end;
        result.cq := c;
        result.tail := tail_next[c];
        result.phase := phase_next[c];
        result.parked := parked(c);
      end;
    end;

    -- stage 2: full check with tail, phase and park state bypassed from stage 3
    if !isundefined(s2.tag) then
      next3 := s2;
      if result_valid then
        if result.cq = s2.cq then
          next3.tail := result.tail;
          next3.phase := result.phase;
          if PARK_BYPASS then
            next3.parked := result.parked;
          end;
        end;
      end;
      if s2.drain then
        next3.post := has_space(s2.cq, next3.tail, s2.head);
      else
        next3.post := has_space(s2.cq, next3.tail, s2.head) & !next3.parked;
      end;
    end;

    -- stage 1: a ready drain goes ahead of a new completion
    injected := false;
    chosen := CQ_COUNT;
    for c: cq_id do
      if ready[c] & chosen = CQ_COUNT then
        chosen := c;
      end;
    end;
    if ready[pick] then
      chosen := pick;
    end;
    if chosen < CQ_COUNT then
      drain_req[chosen] := false;
      if parked_before[chosen] then
        next2.tag := first_parked[chosen];
        next2.cq := chosen;
        next2.drain := true;
        drain_busy[chosen] := true;
        injected := true;
      end;
    end;
    if !injected & new_cq < CQ_COUNT then
      new_tag := TAG_COUNT;
      for t: tag_t do
        if new_tag = TAG_COUNT & !busy(t) then
          new_tag := t;
        end;
      end;
      if new_tag < TAG_COUNT then
        ahead_count := 0;
        for t: tag_t do
          if busy(t) then
            if tag_cq[t] = new_cq then
              ahead_count := ahead_count + 1;
            end;
          end;
        end;
        tag_cq[new_tag] := new_cq;
        tag_ahead[new_tag] := ahead_count;
        next2.tag := new_tag;
        next2.cq := new_cq;
        next2.drain := false;
      end;
    end;
    if !isundefined(next2.tag) then
      alias c: next2.cq do
        next2.tail := cq_tail[c];
        next2.phase := cq_phase[c];
        next2.parked := parked_before[c];
        next2.head := cq_head[c];
        if WRITE_BYPASS & result_valid then
          if result.cq = c then
            next2.tail := result.tail;
            next2.phase := result.phase;
            next2.parked := result.parked;
          end;
        end;
      end;
    end;

    -- drain check
    for c: cq_id do
      if DRAIN_CHECK = 2 then
        if (doorbell_event[c] | append_event[c] | drained_event[c]) &
           parked(c) & has_space(c, tail_next[c], head_next[c]) then
          drain_req[c] := true;
        end;
      else
        if doorbell_event[c] & parked_before[c] & has_space(c, cq_tail[c], head_next[c]) then
          drain_req[c] := true;
        end;
        if DRAIN_CHECK = 1 & append_event[c] & has_space(c, cq_tail[c], cq_head[c]) then
          drain_req[c] := true;
        end;
        if drained_event[c] & parked(c) & has_space(c, tail_next[c], cq_head[c]) then
          drain_req[c] := true;
        end;
      end;
    end;

    for c: cq_id do
      cq_tail[c] := tail_next[c];
      cq_phase[c] := phase_next[c];
      cq_head[c] := head_next[c];
    end;
    s2 := next2;
    s3 := next3;
  end;
end;

rule "no more completions"
  part = PART_CQ & !quiet
==>
begin
  quiet := true;
end;

-- one clock of the sq tail doorbell check; value SQ_SIZE is past the queue end and
-- SQ_SIZE + 1 is no doorbell, learn moves the host head to the landed head
ruleset value: sq_input; issue: boolean; land: boolean; learn: boolean do
  rule "sq clock"
    part = PART_SQ &
    (!issue | sq_fetch != sq_tail) &
    (!land | sq_head != sq_fetch)
  ==>
  var
    head_next: sq_ptr;
    check_head: sq_ptr;
    accept: boolean;
    good: boolean;
  begin
    head_next := land ? (sq_head + 1) % SQ_SIZE : sq_head;

    if value <= SQ_SIZE then
      check_head := SQ_CHECK_HEAD = 0 ? sq_fetch : (SQ_CHECK_HEAD = 1 ? sq_head : head_next);
      accept := value < SQ_SIZE & sq_dist(sq_tail, value) <= sq_free(check_head, sq_tail);
      good := value < SQ_SIZE & sq_dist(sq_tail, value) <= sq_free(host_sq_head, sq_tail);
      assert "good tail doorbell dropped" !host_in_step | !good | accept;
      cover "tail doorbell accepted through the forwarded head"
        accept & sq_dist(sq_tail, value) > sq_free(sq_head, sq_tail);
      cover "in-range tail doorbell dropped" !accept & value < SQ_SIZE;
      -- a value the host could not know to be free leaves its head no longer a bound
      if accept & !good then
        host_in_step := false;
      end;
      if accept then
        sq_tail := value;
      end;
    end;

    if issue then
      sq_fetch := (sq_fetch + 1) % SQ_SIZE;
    end;
    if learn then
      host_sq_head := sq_head;
    end;
    sq_head := head_next;
  end;
end;

invariant "fetch pointer between head and tail"
  part != PART_SQ | sq_dist(sq_head, sq_fetch) <= sq_dist(sq_head, sq_tail);

invariant "a parked cq with space has a drain on its way"
  part != PART_CQ |
  forall c: cq_id do
    !parked(c) | !has_space(c, cq_tail[c], cq_head[c]) | in_pipe(c) | drain_req[c]
  end;

rule "completions resume"
  part = PART_CQ & quiet & all_free()
==>
begin
  quiet := false;
end;

liveness "every completion is posted"
  part != PART_CQ | all_free();
