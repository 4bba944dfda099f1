-- Build J retire path, clock by clock
--
-- One rule firing is one clock. Registers take their next values from the
-- current ones and the clock's inputs: AWREADY, BVALID, the LLR writer's beats,
-- the descriptor data and one APB write. The write-kind queue routes each B
-- to the LLR count of its job or to the retire unit. There is no bypass: a
-- count, a pointer or a free table entry is seen one clock after its change.

const
  SLOTS         : 4;    -- ring slots
  TABLE         : 3;    -- job table
  LLR_BURSTS    : 2;    -- LLR bursts per legal job
  WRITES_MAX    : 3;    -- write bursts waiting for B
  RESET_CYCLES  : 2;    -- data path reset after the drain
  SOFT_RESET_ON : true;
  FAULT         : 0;    -- planted fault, 0 for none (see run_model.py)

type
  slot_t  : 0..SLOTS - 1;
  count_t : 0..LLR_BURSTS;
  kind_t  : enum { WRITE_LLR, WRITE_STATUS };
  reset_t : enum { RUNNING, DRAINING, RESETTING };
  apb_t   : enum { APB_NONE, APB_POST, APB_ENABLE, APB_SOFT_RESET };

  job_t : record
    ready    : boolean;   -- descriptor data in
    legal    : boolean;
    issued   : count_t;   -- LLR bursts granted
    answered : count_t;   -- LLR bursts with B
  end;

  write_t : record
    kind : kind_t;
    slot : slot_t;
  end;

var
  head        : slot_t;
  tail        : slot_t;
  fetch       : slot_t;
  enable      : boolean;
  reset_state : reset_t;
  reset_count : 0..RESET_CYCLES;
  job         : array [slot_t] of job_t;
  llr_ptr     : slot_t;

  -- AW channel register, held until AWREADY
  aw_valid    : boolean;
  aw          : write_t;

  -- kinds of the writes accepted and waiting for B, oldest first
  queue       : array [0..WRITES_MAX - 1] of write_t;
  queue_count : 0..WRITES_MAX;

  -- retire unit
  req         : boolean;
  wait_b      : boolean;

  -- B responses the memory has sent per slot, and ownership
  mem_b       : array [slot_t] of count_t;
  owned       : array [slot_t] of boolean;   -- the block owns the slot's buffers

function next (s : slot_t) : slot_t;
begin
  return (s + 1) % SLOTS;
end;

function dist (s : slot_t) : 0..SLOTS - 1;
begin
  return (s + SLOTS - tail) % SLOTS;
end;

function fetched (s : slot_t) : boolean;
begin
  return dist(s) < dist(fetch);
end;

function status_in_flight () : boolean;
begin
  if aw_valid & aw.kind = WRITE_STATUS then
    return true;
  end;
  for i : 0..WRITES_MAX - 1 do
    if i < queue_count then
      if queue[i].kind = WRITE_STATUS then
        return true;
      end;
    end;
  end;
  return false;
end;

-- oldest fetched job still waiting for its descriptor, or fetch
function desc_next () : slot_t;
var s : slot_t;
begin
  s := tail;
  while s != fetch do
    if !job[s].ready then
      return s;
    end;
    s := next(s);
  end;
  return fetch;
end;

startstate
begin
  head := 0;
  tail := 0;
  fetch := 0;
  enable := false;
  reset_state := RUNNING;
  reset_count := 0;
  undefine job;
  llr_ptr := 0;
  aw_valid := false;
  undefine aw;
  undefine queue;
  queue_count := 0;
  req := false;
  wait_b := false;
  for s : slot_t do
    mem_b[s] := 0;
    owned[s] := false;
  end;
end;

ruleset aw_ready : boolean; b_valid : boolean; beats : boolean;
        desc_in : boolean; desc_legal : boolean; pick_status : boolean;
        apb : apb_t do
  rule "clock"
    (b_valid -> queue_count > 0)
    & (desc_in -> desc_next() != fetch)
    & (!desc_in -> !desc_legal)
    & (apb != APB_SOFT_RESET | SOFT_RESET_ON)
  ==>
  var
    head_n   : slot_t;
    tail_n   : slot_t;
    fetch_n  : slot_t;
    ptr_n    : slot_t;
    enable_n : boolean;
    req_n    : boolean;
    wait_n   : boolean;
    job_n    : array [slot_t] of job_t;
    owned_n  : array [slot_t] of boolean;
    state_n  : reset_t;
    count_n  : 0..RESET_CYCLES;
    queue_n  : array [0..WRITES_MAX - 1] of write_t;
    qcount_n : 0..WRITES_MAX;
    aw_n     : write_t;
    aw_valid_n : boolean;
    aw_free  : boolean;
    room     : boolean;
    llr_want : boolean;
    s        : slot_t;
    d        : slot_t;
  begin
    head_n := head;
    tail_n := tail;
    fetch_n := fetch;
    ptr_n := llr_ptr;
    enable_n := enable;
    req_n := req;
    wait_n := wait_b;
    job_n := job;
    owned_n := owned;
    state_n := reset_state;
    count_n := reset_count;
    queue_n := queue;
    qcount_n := queue_count;
    aw_n := aw;
    aw_valid_n := aw_valid;

    -- B, routed by the oldest queued kind
    if b_valid then
      s := queue[0].slot;
      if queue[0].kind = WRITE_LLR then
        assert fetched(s) & job[s].legal "LLR B for a job that is not in the table";
        assert job[s].answered < job[s].issued "LLR B that no burst of the job waits for";
        job_n[s].answered := job[s].answered + 1;
        mem_b[s] := mem_b[s] + 1;
      else
        assert wait_b "status B while the retire unit waits for none";
        assert s = tail "status B for a job other than the oldest";
        assert tail != fetch & tail != head "RING_TAIL passes RING_FETCH or RING_HEAD";
        wait_n := false;
        undefine job_n[s];
        owned_n[s] := false;
        tail_n := next(tail);
      end;
      for i : 0..WRITES_MAX - 2 do
        queue_n[i] := queue_n[i + 1];
      end;
      undefine queue_n[WRITES_MAX - 1];
      qcount_n := qcount_n - 1;
    end;

    -- AW handshake pushes the kind
    aw_free := !aw_valid;
    if aw_valid & aw_ready then
      assert qcount_n < WRITES_MAX "write-kind queue overflows";
      queue_n[qcount_n] := aw;
      qcount_n := qcount_n + 1;
      aw_free := true;
    end;

    -- Grant a new address from the registered counts, none during the drain
    room := queue_count + (aw_valid ? 1 : 0) < WRITES_MAX;
    llr_want := beats & fetched(llr_ptr) & job[llr_ptr].ready & job[llr_ptr].legal
                & job[llr_ptr].issued < LLR_BURSTS;
    if aw_free & room & reset_state = RUNNING & req & (pick_status | !llr_want) then
      assert !status_in_flight() "status write while the previous one waits for B";
      assert !job[tail].legal | mem_b[tail] = LLR_BURSTS
        "status write before every LLR B of the job";
      aw_n.kind := WRITE_STATUS;
      aw_n.slot := tail;
      aw_valid_n := true;
      req_n := false;
      wait_n := true;
    elsif aw_free & room & reset_state = RUNNING & llr_want then
      aw_n.kind := WRITE_LLR;
      aw_n.slot := llr_ptr;
      aw_valid_n := true;
      job_n[llr_ptr].issued := job[llr_ptr].issued + 1;
      if job[llr_ptr].issued + 1 = LLR_BURSTS then
        ptr_n := next(llr_ptr);
      end;
    elsif aw_free then
      aw_valid_n := false;
      undefine aw_n;
    end;

    -- LLR writer passes a job without data
    if fetched(llr_ptr) then
      if job[llr_ptr].ready & !job[llr_ptr].legal then
        ptr_n := next(llr_ptr);
      end;
    end;

    -- Retire unit asks for the status write of the oldest job
    if !req & !wait_b & reset_state = RUNNING & tail != fetch then
      if job[tail].ready
         & (job[tail].legal
            -> (job[tail].issued = LLR_BURSTS
                & (job[tail].answered = LLR_BURSTS | FAULT = 1)))
         & (!job[tail].legal -> llr_ptr != tail) then
        req_n := true;
      end;
    end;

    -- Descriptor data
    if desc_in then
      d := desc_next();
      job_n[d].ready := true;
      job_n[d].legal := desc_legal;
    end;

    -- Fetch into a free table entry
    if enable & reset_state = RUNNING & fetch != head & dist(fetch) < TABLE then
      job_n[fetch].ready := false;
      job_n[fetch].legal := false;
      job_n[fetch].issued := 0;
      job_n[fetch].answered := 0;
      fetch_n := next(fetch);
    end;

    -- Soft reset: drain, data path reset, cancel in the last reset clock
    switch reset_state
      case DRAINING:
        if !aw_valid & queue_count = 0 then
          state_n := RESETTING;
          count_n := 1;
        end;
      case RESETTING:
        if reset_count = RESET_CYCLES then
          assert !wait_b "status B lost in the reset";
          s := tail_n;
          while s != head do
            owned_n[s] := false;
            s := next(s);
          end;
          undefine job_n;
          tail_n := head;
          fetch_n := head;
          ptr_n := head;
          req_n := false;
          state_n := RUNNING;
          count_n := 0;
        else
          count_n := reset_count + 1;
        end;
    end;

    -- APB lands at the end of the clock
    switch apb
      case APB_POST:
        if next(head) != tail then
          assert !owned[head] "software posts into a slot the block owns";
          owned_n[head] := true;
          mem_b[head] := 0;
          head_n := next(head);
        end;
      case APB_ENABLE:
        if reset_state = RUNNING then
          enable_n := true;
        end;
      case APB_SOFT_RESET:
        if reset_state = RUNNING then
          state_n := DRAINING;
          enable_n := false;
        end;
    end;

    head := head_n;
    tail := tail_n;
    fetch := fetch_n;
    llr_ptr := ptr_n;
    enable := enable_n;
    req := req_n;
    wait_b := wait_n;
    job := job_n;
    owned := owned_n;
    reset_state := state_n;
    reset_count := count_n;
    queue := queue_n;
    queue_count := qcount_n;
    aw := aw_n;
    aw_valid := aw_valid_n;
  end;
end;

invariant "the block owns exactly the slots from RING_TAIL to RING_HEAD"
  forall s : slot_t do
    owned[s] = (dist(s) < dist(head))
  end;

invariant "RING_FETCH between RING_TAIL and RING_HEAD"
  dist(fetch) <= dist(head) & dist(fetch) <= TABLE;

invariant "LLR writer between RING_TAIL and RING_FETCH"
  dist(llr_ptr) <= dist(fetch);

invariant "a status write in flight is the one the retire unit waits for"
  wait_b | !status_in_flight();

liveness "soft reset ends"
  reset_state = RUNNING;

liveness "every posted job retires or is cancelled"
  tail = head & queue_count = 0 & !aw_valid;
