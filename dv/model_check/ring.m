-- Build J descriptor ring, job table and AXI transactions (message level)
--
-- Software posts descriptors, moves RING_HEAD, sets and clears ENABLE and
-- starts soft resets. The memory accepts addresses, returns read data per ID
-- in order but across IDs in any order, answers OKAY or an error, and
-- returns B in write-address order. Each job has one H burst, one y burst,
-- one prior burst when software sets APRIORI, one pilot list burst when it
-- sets PILOT, and LLR_BURSTS LLR bursts of LLR_BEATS beats. Data is a tag:
-- the buffer's generation as software wrote it, or zeros after an error
-- response.

const
  SLOTS        : 3;    -- ring slots, so at most two jobs are posted
  TABLE        : 2;    -- job table, jobs fetched ahead of RING_TAIL
  READS_MAX    : 2;    -- read bursts outstanding in all
  H_ROOM       : 1;    -- H landing buffer, in bursts
  Y_ROOM       : 1;    -- y landing buffer, in bursts
  P_ROOM       : 1;    -- prior landing buffer, in bursts
  L_ROOM       : 1;    -- pilot list landing buffer, in bursts
  CORE_JOBS    : 2;    -- jobs inside the core, one per bank
  WRITES_MAX   : 2;    -- write bursts waiting for B
  LLR_BURSTS   : 2;
  LLR_BEATS    : 2;
  WBUF_BEATS   : 2;    -- LLR write buffer
  SOFT_RESET_ON : true;
  PRIORS_ON    : true;   -- software sets APRIORI on some jobs
  PILOTS_ON    : true;   -- software sets PILOT with a list on some jobs
  FAULT        : 0;      -- planted fault, 0 for none (see run_model.py)
  DESC_ERRORS  : false;  -- error responses, per channel
  H_ERRORS     : false;
  Y_ERRORS     : false;
  P_ERRORS     : false;
  L_ERRORS     : false;
  B_ERRORS     : false;

  LLR_TOTAL    : LLR_BURSTS * LLR_BEATS;
  ZEROS        : 2;

type
  slot_t    : 0..SLOTS - 1;
  gen_t     : 0..1;
  data_t    : 0..2;    -- generation 0, generation 1 or ZEROS
  owner_t   : enum { SOFTWARE, BLOCK };
  kind_t    : enum { PENDING, LEGAL, ILLEGAL, DESC_ERROR };
  read_id_t : enum { READ_DESC, READ_H, READ_Y, READ_P, READ_L };
  write_kind_t : enum { WRITE_LLR, WRITE_STATUS };
  reset_t   : enum { RUNNING, DRAINING };

  job_t : record
    kind          : kind_t;
    gen           : gen_t;
    priors        : boolean;
    pilots        : boolean;
    h_err         : boolean;
    y_err         : boolean;
    p_err         : boolean;
    l_err         : boolean;
    llr_err       : boolean;
    llr_issued    : 0..LLR_BURSTS;
    llr_done      : 0..LLR_BURSTS;
    status_issued : boolean;
  end;

  land_t : record
    slot   : slot_t;
    filled : boolean;
    data   : data_t;
  end;

  core_t : record
    slot      : slot_t;
    priors    : boolean;
    h_in      : boolean;
    y_in      : boolean;
    p_in      : boolean;
    h_data    : data_t;
    y_data    : data_t;
    beats_out : 0..LLR_TOTAL;
  end;

  beat_t : record
    slot   : slot_t;
    h_data : data_t;
    y_data : data_t;
  end;

  status_t : record
    illegal    : boolean;
    desc_err   : boolean;
    h_err      : boolean;
    y_err      : boolean;
    p_err      : boolean;
    l_err      : boolean;
    llr_err    : boolean;
  end;

  write_t : record
    kind       : write_kind_t;
    slot       : slot_t;
    gen        : gen_t;
    aw_taken   : boolean;
    beats_sent : 0..LLR_BEATS;
    status     : status_t;
  end;

var
  -- software and registers
  head        : slot_t;
  tail        : slot_t;
  fetch       : slot_t;
  enable      : boolean;
  reset_state : reset_t;

  -- job table, indexed by ring slot, defined from tail to fetch
  job         : array [slot_t] of job_t;

  -- unit pointers, each walking the jobs in ring order
  ctx_ptr     : slot_t;
  h_ptr       : slot_t;
  y_ptr       : slot_t;
  p_ptr       : slot_t;
  l_ptr       : slot_t;
  llr_ptr     : slot_t;

  -- read address channel, one address presented at a time
  ar_valid    : boolean;
  ar_id       : read_id_t;
  ar_slot     : slot_t;

  -- reads taken by the memory and not yet answered, per ID in order
  read_queue  : array [read_id_t] of array [0..READS_MAX - 1] of slot_t;
  read_count  : array [read_id_t] of 0..READS_MAX;

  -- landing buffers, one entry per burst, allocated when the address is presented
  h_land       : array [0..H_ROOM - 1] of land_t;
  h_land_count : 0..H_ROOM;
  y_land       : array [0..Y_ROOM - 1] of land_t;
  y_land_count : 0..Y_ROOM;
  p_land       : array [0..P_ROOM - 1] of land_t;
  p_land_count : 0..P_ROOM;
  l_land       : array [0..L_ROOM - 1] of land_t;
  l_land_count : 0..L_ROOM;

  -- core, jobs in context order
  core        : array [0..CORE_JOBS - 1] of core_t;
  core_count  : 0..CORE_JOBS;

  -- LLR write buffer; its first beats belong to issued bursts
  wbuf        : array [0..WBUF_BEATS - 1] of beat_t;
  wbuf_count  : 0..WBUF_BEATS;

  -- write bursts from address to B, in address order
  writes      : array [0..WRITES_MAX - 1] of write_t;
  write_count : 0..WRITES_MAX;

  -- memory contents and what the memory has answered, per ring slot
  owner          : array [slot_t] of owner_t;
  buf_gen        : array [slot_t] of gen_t;
  desc_kind      : array [slot_t] of kind_t;
  desc_priors    : array [slot_t] of boolean;
  desc_pilots    : array [slot_t] of boolean;
  mem_desc_err   : array [slot_t] of boolean;
  mem_h_err      : array [slot_t] of boolean;
  mem_y_err      : array [slot_t] of boolean;
  mem_p_err      : array [slot_t] of boolean;
  mem_l_err      : array [slot_t] of boolean;
  mem_llr_err    : array [slot_t] of boolean;
  mem_llr_b      : array [slot_t] of 0..LLR_BURSTS;
  status_written : array [slot_t] of boolean;

-- Helpers

function next (s : slot_t) : slot_t;
begin
  return (s + 1) % SLOTS;
end;

-- position of a slot counted from RING_TAIL
function dist (s : slot_t) : 0..SLOTS - 1;
begin
  return (s + SLOTS - tail) % SLOTS;
end;

function reads_out () : 0..READS_MAX + 1;
begin
  return (ar_valid ? 1 : 0) + read_count[READ_DESC] + read_count[READ_H] + read_count[READ_Y]
         + read_count[READ_P] + read_count[READ_L];
end;

function aw_pending () : boolean;
begin
  for i : 0..WRITES_MAX - 1 do
    if i < write_count then
      if !writes[i].aw_taken then
        return true;
      end;
    end;
  end;
  return false;
end;

function status_pending () : boolean;
begin
  for i : 0..WRITES_MAX - 1 do
    if i < write_count then
      if writes[i].kind = WRITE_STATUS then
        return true;
      end;
    end;
  end;
  return false;
end;

function beats_of (k : write_kind_t) : 0..LLR_BEATS;
begin
  return (k = WRITE_LLR) ? LLR_BEATS : 1;
end;

-- first write burst that still owes W beats, or write_count
function w_next () : 0..WRITES_MAX;
begin
  for i : 0..WRITES_MAX - 1 do
    if i < write_count then
      if writes[i].beats_sent < beats_of(writes[i].kind) then
        return i;
      end;
    end;
  end;
  return write_count;
end;

function llr_beats_owed () : 0..WRITES_MAX * LLR_BEATS;
var n : 0..WRITES_MAX * LLR_BEATS;
begin
  n := 0;
  for i : 0..WRITES_MAX - 1 do
    if i < write_count then
      if writes[i].kind = WRITE_LLR then
        n := n + LLR_BEATS - writes[i].beats_sent;
      end;
    end;
  end;
  return n;
end;

-- first core job still waiting for its y packet, or core_count
function y_next () : 0..CORE_JOBS;
begin
  for i : 0..CORE_JOBS - 1 do
    if i < core_count then
      if !core[i].y_in then
        return i;
      end;
    end;
  end;
  return core_count;
end;

function fetched (s : slot_t) : boolean;
begin
  return s != fetch & dist(s) < dist(fetch);
end;

-- data of a beat must be the buffer's current generation, or zeros after an error
function data_ok (d : data_t; s : slot_t; err : boolean) : boolean;
begin
  return (d = ZEROS & err) | (d != ZEROS & d = buf_gen[s]);
end;

procedure clear_job (s : slot_t);
begin
  undefine job[s];
end;

procedure pop_writes ();
var i : 0..WRITES_MAX;
begin
  i := 0;
  while i + 1 < write_count do
    writes[i] := writes[i + 1];
    i := i + 1;
  end;
  undefine writes[write_count - 1];
  write_count := write_count - 1;
end;

procedure pop_wbuf ();
var i : 0..WBUF_BEATS;
begin
  i := 0;
  while i + 1 < wbuf_count do
    wbuf[i] := wbuf[i + 1];
    i := i + 1;
  end;
  undefine wbuf[wbuf_count - 1];
  wbuf_count := wbuf_count - 1;
end;

procedure pop_core ();
var i : 0..CORE_JOBS;
begin
  i := 0;
  while i + 1 < core_count do
    core[i] := core[i + 1];
    i := i + 1;
  end;
  undefine core[core_count - 1];
  core_count := core_count - 1;
end;

procedure pop_h_land ();
var i : 0..H_ROOM;
begin
  i := 0;
  while i + 1 < h_land_count do
    h_land[i] := h_land[i + 1];
    i := i + 1;
  end;
  undefine h_land[h_land_count - 1];
  h_land_count := h_land_count - 1;
end;

procedure pop_y_land ();
var i : 0..Y_ROOM;
begin
  i := 0;
  while i + 1 < y_land_count do
    y_land[i] := y_land[i + 1];
    i := i + 1;
  end;
  undefine y_land[y_land_count - 1];
  y_land_count := y_land_count - 1;
end;

procedure pop_p_land ();
var i : 0..P_ROOM;
begin
  i := 0;
  while i + 1 < p_land_count do
    p_land[i] := p_land[i + 1];
    i := i + 1;
  end;
  undefine p_land[p_land_count - 1];
  p_land_count := p_land_count - 1;
end;

procedure pop_l_land ();
var i : 0..L_ROOM;
begin
  i := 0;
  while i + 1 < l_land_count do
    l_land[i] := l_land[i + 1];
    i := i + 1;
  end;
  undefine l_land[l_land_count - 1];
  l_land_count := l_land_count - 1;
end;

-- a job the list reader passes over: no data, or legal without PILOT
function no_list (s : slot_t) : boolean;
begin
  return job[s].kind != PENDING & (job[s].kind != LEGAL | !job[s].pilots);
end;

-- first core job with priors still waiting for them, or core_count
function p_next () : 0..CORE_JOBS;
begin
  for i : 0..CORE_JOBS - 1 do
    if i < core_count then
      if core[i].priors & !core[i].p_in then
        return i;
      end;
    end;
  end;
  return core_count;
end;

-- a job the prior reader passes over: no data, or legal without APRIORI
function no_priors (s : slot_t) : boolean;
begin
  return job[s].kind != PENDING & (job[s].kind != LEGAL | !job[s].priors);
end;

procedure pop_read (id : read_id_t);
var i : 0..READS_MAX;
begin
  i := 0;
  while i + 1 < read_count[id] do
    read_queue[id][i] := read_queue[id][i + 1];
    i := i + 1;
  end;
  undefine read_queue[id][read_count[id] - 1];
  read_count[id] := read_count[id] - 1;
end;

-- Reset state

startstate
begin
  head := 0;
  tail := 0;
  fetch := 0;
  enable := false;
  reset_state := RUNNING;
  undefine job;
  ctx_ptr := 0;
  h_ptr := 0;
  y_ptr := 0;
  p_ptr := 0;
  l_ptr := 0;
  llr_ptr := 0;
  ar_valid := false;
  undefine ar_id;
  undefine ar_slot;
  undefine read_queue;
  for id : read_id_t do
    read_count[id] := 0;
  end;
  undefine h_land;
  h_land_count := 0;
  undefine y_land;
  y_land_count := 0;
  undefine p_land;
  p_land_count := 0;
  undefine l_land;
  l_land_count := 0;
  undefine core;
  core_count := 0;
  undefine wbuf;
  wbuf_count := 0;
  undefine writes;
  write_count := 0;
  for s : slot_t do
    owner[s] := SOFTWARE;
    buf_gen[s] := 0;
    undefine desc_kind[s];
    desc_priors[s] := false;
    desc_pilots[s] := false;
    mem_desc_err[s] := false;
    mem_h_err[s] := false;
    mem_y_err[s] := false;
    mem_p_err[s] := false;
    mem_l_err[s] := false;
    mem_llr_err[s] := false;
    mem_llr_b[s] := 0;
    status_written[s] := false;
  end;
end;

-- Software

-- APRIORI is set on every other job posted into a slot, so that jobs with and
-- without priors follow each other in all four orders without doubling the
-- choices of software. PILOT is set on the others, so a job with a list
-- follows a job without one and the other way round.
ruleset legal : boolean do
  rule "software posts a descriptor"
    next(head) != tail
  ==>
  begin
    assert owner[head] = SOFTWARE "software posts into a slot the block owns";
    buf_gen[head] := 1 - buf_gen[head];
    desc_kind[head] := legal ? LEGAL : ILLEGAL;
    desc_priors[head] := PRIORS_ON & buf_gen[head] = 1;
    desc_pilots[head] := PILOTS_ON & buf_gen[head] = 0;
    mem_desc_err[head] := false;
    mem_h_err[head] := false;
    mem_y_err[head] := false;
    mem_p_err[head] := false;
    mem_l_err[head] := false;
    mem_llr_err[head] := false;
    mem_llr_b[head] := 0;
    status_written[head] := false;
    owner[head] := BLOCK;
    head := next(head);
  end;
end;

rule "software sets ENABLE"
  !enable & reset_state = RUNNING
==>
begin
  enable := true;
end;

rule "software clears ENABLE"
  enable
==>
begin
  enable := false;
end;

rule "software starts a soft reset"
  SOFT_RESET_ON & reset_state = RUNNING
==>
begin
  enable := false;
  reset_state := DRAINING;
end;

-- Fetcher

rule "descriptor read address"
  enable & reset_state = RUNNING & fetch != head & dist(fetch) < TABLE
  & !ar_valid & reads_out() < READS_MAX
==>
begin
  ar_valid := true;
  ar_id := READ_DESC;
  ar_slot := fetch;
  job[fetch].kind := PENDING;
  undefine job[fetch].gen;
  job[fetch].priors := false;
  job[fetch].pilots := false;
  job[fetch].h_err := false;
  job[fetch].y_err := false;
  job[fetch].p_err := false;
  job[fetch].l_err := false;
  job[fetch].llr_err := false;
  job[fetch].llr_issued := 0;
  job[fetch].llr_done := 0;
  job[fetch].status_issued := false;
  fetch := next(fetch);
end;

rule "context push"
  reset_state = RUNNING & fetched(ctx_ptr) & job[ctx_ptr].kind = LEGAL
  & core_count < CORE_JOBS
==>
begin
  core[core_count].slot := ctx_ptr;
  core[core_count].priors := job[ctx_ptr].priors;
  core[core_count].h_in := false;
  core[core_count].y_in := false;
  core[core_count].p_in := false;
  undefine core[core_count].h_data;
  undefine core[core_count].y_data;
  core[core_count].beats_out := 0;
  core_count := core_count + 1;
  ctx_ptr := next(ctx_ptr);
end;

-- A job without data moves every unit pointer past it
rule "pointers skip a job without data"
  reset_state = RUNNING
  & ((fetched(ctx_ptr) & job[ctx_ptr].kind != PENDING & job[ctx_ptr].kind != LEGAL)
   | (fetched(h_ptr) & job[h_ptr].kind != PENDING & job[h_ptr].kind != LEGAL)
   | (fetched(y_ptr) & job[y_ptr].kind != PENDING & job[y_ptr].kind != LEGAL)
   | (fetched(p_ptr) & no_priors(p_ptr))
   | (fetched(l_ptr) & no_list(l_ptr))
   | (fetched(llr_ptr) & job[llr_ptr].kind != PENDING & job[llr_ptr].kind != LEGAL))
==>
begin
  if fetched(ctx_ptr) then
    if job[ctx_ptr].kind != PENDING & job[ctx_ptr].kind != LEGAL then
      ctx_ptr := next(ctx_ptr);
    end;
  end;
  if fetched(h_ptr) then
    if job[h_ptr].kind != PENDING & job[h_ptr].kind != LEGAL then
      h_ptr := next(h_ptr);
    end;
  end;
  if fetched(y_ptr) then
    if job[y_ptr].kind != PENDING & job[y_ptr].kind != LEGAL then
      y_ptr := next(y_ptr);
    end;
  end;
  if fetched(p_ptr) then
    if no_priors(p_ptr) then
      p_ptr := next(p_ptr);
    end;
  end;
  if fetched(l_ptr) then
    if no_list(l_ptr) then
      l_ptr := next(l_ptr);
    end;
  end;
  if fetched(llr_ptr) then
    if job[llr_ptr].kind != PENDING & job[llr_ptr].kind != LEGAL then
      llr_ptr := next(llr_ptr);
    end;
  end;
end;

-- Readers

rule "H read address"
  reset_state = RUNNING & fetched(h_ptr) & job[h_ptr].kind = LEGAL
  & !ar_valid & reads_out() < READS_MAX & h_land_count < H_ROOM
==>
begin
  ar_valid := true;
  ar_id := READ_H;
  ar_slot := h_ptr;
  h_land[h_land_count].slot := h_ptr;
  h_land[h_land_count].filled := false;
  undefine h_land[h_land_count].data;
  h_land_count := h_land_count + 1;
  h_ptr := next(h_ptr);
end;

rule "y read address"
  reset_state = RUNNING & fetched(y_ptr) & job[y_ptr].kind = LEGAL
  & !ar_valid & reads_out() < READS_MAX & y_land_count < Y_ROOM
==>
begin
  ar_valid := true;
  ar_id := READ_Y;
  ar_slot := y_ptr;
  y_land[y_land_count].slot := y_ptr;
  y_land[y_land_count].filled := false;
  undefine y_land[y_land_count].data;
  y_land_count := y_land_count + 1;
  y_ptr := next(y_ptr);
end;

-- The prior reader reads only for legal jobs with APRIORI, and only once H
-- has read the job
rule "prior read address"
  reset_state = RUNNING & fetched(p_ptr) & job[p_ptr].kind = LEGAL & job[p_ptr].priors
  & dist(h_ptr) > dist(p_ptr)
  & !ar_valid & reads_out() < READS_MAX & p_land_count < P_ROOM
==>
begin
  ar_valid := true;
  ar_id := READ_P;
  ar_slot := p_ptr;
  p_land[p_land_count].slot := p_ptr;
  p_land[p_land_count].filled := false;
  undefine p_land[p_land_count].data;
  p_land_count := p_land_count + 1;
  p_ptr := next(p_ptr);
end;

-- The list reader reads only for legal jobs with PILOT
rule "list read address"
  reset_state = RUNNING & fetched(l_ptr) & job[l_ptr].kind = LEGAL & job[l_ptr].pilots
  & !ar_valid & reads_out() < READS_MAX & l_land_count < L_ROOM
==>
begin
  ar_valid := true;
  ar_id := READ_L;
  ar_slot := l_ptr;
  l_land[l_land_count].slot := l_ptr;
  l_land[l_land_count].filled := false;
  undefine l_land[l_land_count].data;
  l_land_count := l_land_count + 1;
  l_ptr := next(l_ptr);
end;

-- Memory, read side

rule "memory takes the read address"
  ar_valid
==>
begin
  read_queue[ar_id][read_count[ar_id]] := ar_slot;
  read_count[ar_id] := read_count[ar_id] + 1;
  ar_valid := false;
  undefine ar_id;
  undefine ar_slot;
end;

function error_allowed (id : read_id_t) : boolean;
begin
  switch id
    case READ_DESC: return DESC_ERRORS;
    case READ_H:    return H_ERRORS;
    case READ_Y:    return Y_ERRORS;
    case READ_P:    return P_ERRORS;
    else            return L_ERRORS;
  end;
end;

-- first landing entry still waiting for data, or the count
function h_waiting () : 0..H_ROOM;
begin
  for i : 0..H_ROOM - 1 do
    if i < h_land_count then
      if !h_land[i].filled then
        return i;
      end;
    end;
  end;
  return h_land_count;
end;

function p_waiting () : 0..P_ROOM;
begin
  for i : 0..P_ROOM - 1 do
    if i < p_land_count then
      if !p_land[i].filled then
        return i;
      end;
    end;
  end;
  return p_land_count;
end;

function l_waiting () : 0..L_ROOM;
begin
  for i : 0..L_ROOM - 1 do
    if i < l_land_count then
      if !l_land[i].filled then
        return i;
      end;
    end;
  end;
  return l_land_count;
end;

function y_waiting () : 0..Y_ROOM;
begin
  for i : 0..Y_ROOM - 1 do
    if i < y_land_count then
      if !y_land[i].filled then
        return i;
      end;
    end;
  end;
  return y_land_count;
end;

-- Read data is taken whatever the block's state. A response that no
-- outstanding read of the block expects is an error.
ruleset id : read_id_t; err : boolean do
  rule "memory returns read data"
    read_count[id] > 0 & (error_allowed(id) | !err)
  ==>
  var s : slot_t;
  var i : 0..READS_MAX;
  var data : data_t;
  begin
    s := read_queue[id][0];
    pop_read(id);
    assert owner[s] = BLOCK "read from a buffer that software owns";
    data := err ? ZEROS : buf_gen[s];
    switch id
      case READ_DESC:
        if err then
          mem_desc_err[s] := true;
        end;
        -- read data is dropped during the drain
        if reset_state = RUNNING then
          assert fetched(s) "descriptor data that no job waits for";
          assert job[s].kind = PENDING "descriptor data for a job that is not waiting";
          job[s].kind := err ? DESC_ERROR : desc_kind[s];
          job[s].gen := buf_gen[s];
          job[s].priors := !err & desc_priors[s];
          job[s].pilots := !err & desc_pilots[s];
        end;
      case READ_H:
        if err then
          mem_h_err[s] := true;
        end;
        i := h_waiting();
        assert i < h_land_count "H data that no burst waits for";
        assert h_land[i].slot = s "H data taken for another job";
        h_land[i].filled := true;
        h_land[i].data := data;
        if err & reset_state = RUNNING then
          job[s].h_err := true;
        end;
      case READ_Y:
        if err then
          mem_y_err[s] := true;
        end;
        i := y_waiting();
        assert i < y_land_count "y data that no burst waits for";
        assert y_land[i].slot = s "y data taken for another job";
        y_land[i].filled := true;
        y_land[i].data := data;
        if err & reset_state = RUNNING then
          job[s].y_err := true;
        end;
      case READ_P:
        if err then
          mem_p_err[s] := true;
        end;
        i := p_waiting();
        assert i < p_land_count "prior data that no burst waits for";
        assert p_land[i].slot = s "prior data taken for another job";
        p_land[i].filled := true;
        p_land[i].data := data;
        if err & reset_state = RUNNING then
          job[s].p_err := true;
        end;
      case READ_L:
        if err then
          mem_l_err[s] := true;
        end;
        i := l_waiting();
        assert i < l_land_count "list data that no burst waits for";
        assert l_land[i].slot = s "list data taken for another job";
        l_land[i].filled := true;
        l_land[i].data := data;
        if err & reset_state = RUNNING then
          job[s].l_err := true;
        end;
    end;
  end;
end;

-- Core: H packet, y packet and LLR beats of each job in context order

rule "core takes an H packet"
  reset_state = RUNNING & h_land_count > 0 & h_land[0].filled
  & core_count > 0 & !core[core_count - 1].h_in
==>
var i : 0..CORE_JOBS - 1;
begin
  i := 0;
  while core[i].h_in do
    i := i + 1;
  end;
  assert h_land[0].slot = core[i].slot "H packet of another job than the context";
  core[i].h_in := true;
  core[i].h_data := h_land[0].data;
  pop_h_land();
end;

-- A job with a list sends its y packet only once its list has landed, and
-- the list leaves with the y packet, which carries its marks
rule "core takes a y packet"
  reset_state = RUNNING & y_land_count > 0 & y_land[0].filled
  & y_next() < core_count & core[y_next()].h_in
  & (!job[y_land[0].slot].pilots | (l_land_count > 0 & l_land[0].filled))
==>
var i : 0..CORE_JOBS - 1;
var s : slot_t;
begin
  i := y_next();
  s := core[i].slot;
  assert y_land[0].slot = s "y packet of another job than the context";
  if job[s].pilots then
    assert l_land[0].slot = s "pilot marks of another job than the y packet";
    assert desc_kind[s] = LEGAL & desc_pilots[s] "pilot list read for a job without PILOT";
    assert data_ok(l_land[0].data, s, mem_l_err[s]) "pilot marks of a wrong buffer or generation";
    pop_l_land();
  end;
  core[i].y_in := true;
  core[i].y_data := y_land[0].data;
  pop_y_land();
end;

-- The prior stream is framed on its own, so a job's priors may come before
-- its H. Software owns the buffers until the job retires, so the prior data
-- is checked where the core takes it.
rule "core takes a prior packet"
  reset_state = RUNNING & p_land_count > 0 & p_land[0].filled & p_next() < core_count
==>
var i : 0..CORE_JOBS - 1;
var s : slot_t;
begin
  i := p_next();
  s := core[i].slot;
  assert p_land[0].slot = s "prior packet of another job than the context";
  assert desc_kind[s] = LEGAL & desc_priors[s] "priors taken for a job without APRIORI";
  assert data_ok(p_land[0].data, s, mem_p_err[s]) "priors of a wrong buffer or generation";
  core[i].p_in := true;
  pop_p_land();
end;

rule "core writes an LLR beat"
  reset_state = RUNNING & core_count > 0 & core[0].y_in & (!core[0].priors | core[0].p_in)
  & wbuf_count < WBUF_BEATS
==>
begin
  wbuf[wbuf_count].slot := core[0].slot;
  wbuf[wbuf_count].h_data := core[0].h_data;
  wbuf[wbuf_count].y_data := core[0].y_data;
  wbuf_count := wbuf_count + 1;
  core[0].beats_out := core[0].beats_out + 1;
  if core[0].beats_out = LLR_TOTAL then
    pop_core();
  end;
end;

-- LLR writer: an address only once every beat of the burst is buffered

-- The writer waits while its pointer is on a job without data, so beats of the
-- next legal job never take an illegal job's LLR_ADDR.
rule "LLR write address"
  reset_state = RUNNING & !aw_pending() & write_count < WRITES_MAX
  & wbuf_count >= llr_beats_owed() + (FAULT = 4 ? 1 : LLR_BEATS)
  & fetched(llr_ptr) & job[llr_ptr].kind = LEGAL
==>
begin
  assert wbuf[llr_beats_owed()].slot = llr_ptr "LLR beats of another job than the writer's";
  writes[write_count].kind := WRITE_LLR;
  writes[write_count].slot := llr_ptr;
  writes[write_count].gen := job[llr_ptr].gen;
  writes[write_count].aw_taken := false;
  writes[write_count].beats_sent := 0;
  undefine writes[write_count].status;
  write_count := write_count + 1;
  job[llr_ptr].llr_issued := job[llr_ptr].llr_issued + 1;
  if job[llr_ptr].llr_issued = LLR_BURSTS then
    llr_ptr := next(llr_ptr);
  end;
end;

-- Retire unit: status write of the oldest job

-- A job's status goes only once every unit pointer is past it. The prior
-- reader passes over a legal job without APRIORI, so the LLR responses alone
-- do not put its pointer past the job.
-- Fault 1 lets a job without data go ahead of older jobs (the case of DR5).
-- Fault 5 lets a job retire while the prior reader's pointer rests on it,
-- and fault 6 while the list reader's does.
ruleset s : slot_t do
  rule "status write address"
    reset_state = RUNNING & !aw_pending() & write_count < WRITES_MAX
    & (s = tail | (FAULT = 1 & !status_pending()))
    & fetched(s) & job[s].kind != PENDING & !job[s].status_issued
    & (job[s].kind != LEGAL
       | (job[s].llr_issued = LLR_BURSTS & job[s].llr_done = LLR_BURSTS))
    & ctx_ptr != s & h_ptr != s & y_ptr != s & llr_ptr != s & (FAULT = 5 | p_ptr != s)
    & (FAULT = 6 | l_ptr != s)
  ==>
  begin
    assert !status_pending() "status write while the previous one waits for B";
    assert job[s].kind != LEGAL | mem_llr_b[s] = LLR_BURSTS
      "status write before every LLR B of the job";
    writes[write_count].kind := WRITE_STATUS;
    writes[write_count].slot := s;
    writes[write_count].gen := job[s].gen;
    writes[write_count].aw_taken := false;
    writes[write_count].beats_sent := 0;
    writes[write_count].status.illegal := job[s].kind = ILLEGAL;
    writes[write_count].status.desc_err := job[s].kind = DESC_ERROR;
    writes[write_count].status.h_err := job[s].h_err;
    writes[write_count].status.y_err := job[s].y_err;
    writes[write_count].status.p_err := job[s].p_err;
    writes[write_count].status.l_err := job[s].l_err;
    writes[write_count].status.llr_err := job[s].llr_err;
    write_count := write_count + 1;
    job[s].status_issued := true;
  end;
end;

-- Memory, write side

rule "memory takes the write address"
  aw_pending()
==>
var i : 0..WRITES_MAX - 1;
begin
  i := 0;
  while writes[i].aw_taken do
    i := i + 1;
  end;
  writes[i].aw_taken := true;
end;

-- W may be taken before its address; the block raises WVALID with the address.
-- An LLR beat can only go once it is in the write buffer.
rule "memory takes a W beat"
  w_next() < write_count
  & (writes[w_next()].kind = WRITE_STATUS | wbuf_count > 0)
==>
var i : 0..WRITES_MAX;
var s : slot_t;
begin
  i := w_next();
  s := writes[i].slot;
  assert owner[s] = BLOCK "write into a buffer that software owns";
  assert writes[i].gen = buf_gen[s] "write of an old job into a reused buffer";
  if writes[i].kind = WRITE_LLR then
    assert wbuf[0].slot = s "LLR beat written to another job's buffer";
    assert data_ok(wbuf[0].h_data, s, mem_h_err[s]) "LLR beat made from wrong H data";
    assert data_ok(wbuf[0].y_data, s, mem_y_err[s]) "LLR beat made from wrong y data";
    pop_wbuf();
  else
    assert s = tail "status write out of ring order";
    assert mem_llr_b[s] = ((desc_kind[s] = LEGAL & !mem_desc_err[s]) ? LLR_BURSTS : 0)
      "status written before the job's LLR responses";
    assert writes[i].status.illegal = (desc_kind[s] = ILLEGAL & !mem_desc_err[s])
      "status ILLEGAL wrong";
    assert writes[i].status.desc_err = mem_desc_err[s] "status DESC_ERR wrong";
    assert writes[i].status.h_err = mem_h_err[s] "status H_ERR wrong";
    assert writes[i].status.y_err = mem_y_err[s] "status Y_ERR wrong";
    assert writes[i].status.p_err = mem_p_err[s] "status PRIOR_ERR wrong";
    assert writes[i].status.l_err = mem_l_err[s] "status LIST_ERR wrong";
    assert writes[i].status.llr_err = mem_llr_err[s] "status LLR_ERR wrong";
    status_written[s] := true;
  end;
  writes[i].beats_sent := writes[i].beats_sent + 1;
end;

ruleset err : boolean do
  rule "memory returns B"
    (B_ERRORS | !err) & write_count > 0 & writes[0].aw_taken
    & writes[0].beats_sent = beats_of(writes[0].kind)
  ==>
  var s : slot_t;
  begin
    s := writes[0].slot;
    if writes[0].kind = WRITE_LLR then
      mem_llr_b[s] := mem_llr_b[s] + 1;
      if err then
        mem_llr_err[s] := true;
        job[s].llr_err := true;
      end;
      job[s].llr_done := job[s].llr_done + 1;
      pop_writes();
    elsif FAULT = 2 & reset_state = DRAINING then
      -- fault 2: the drain drops a status B and leaves the job to be cancelled
      pop_writes();
    else
      -- a status B retires the job, during a drain as well
      assert FAULT = 1 | s = tail "status B for a job other than the oldest";
      assert tail != head & tail != fetch "RING_TAIL passes RING_HEAD or RING_FETCH";
      pop_writes();
      clear_job(s);
      owner[tail] := SOFTWARE;
      tail := next(tail);
    end;
  end;
end;

-- Soft reset: drained once nothing is outstanding, then every job left is cancelled

-- Fault 3 ends the drain without waiting for read data.
rule "soft reset ends"
  reset_state = DRAINING & !ar_valid & (reads_out() = 0 | FAULT = 3) & write_count = 0
==>
var s : slot_t;
begin
  s := tail;
  while s != head do
    assert !status_written[s] "status written for a job that is cancelled";
    owner[s] := SOFTWARE;
    s := next(s);
  end;
  for t : slot_t do
    clear_job(t);
  end;
  tail := head;
  fetch := head;
  ctx_ptr := head;
  h_ptr := head;
  y_ptr := head;
  p_ptr := head;
  l_ptr := head;
  llr_ptr := head;
  undefine h_land;
  h_land_count := 0;
  undefine y_land;
  y_land_count := 0;
  undefine p_land;
  p_land_count := 0;
  undefine l_land;
  l_land_count := 0;
  undefine core;
  core_count := 0;
  undefine wbuf;
  wbuf_count := 0;
  reset_state := RUNNING;
end;

-- Properties

invariant "software owns exactly the slots outside RING_TAIL to RING_HEAD"
  forall s : slot_t do
    (owner[s] = BLOCK) = (s != head & dist(s) < dist(head))
  end;

invariant "RING_FETCH stays between RING_TAIL and RING_HEAD"
  dist(fetch) <= dist(head);

invariant "job table holds at most TABLE jobs"
  dist(fetch) <= TABLE;

invariant "unit pointers stay between RING_TAIL and RING_FETCH"
  dist(ctx_ptr) <= dist(fetch) & dist(h_ptr) <= dist(fetch)
  & dist(y_ptr) <= dist(fetch) & dist(p_ptr) <= dist(fetch) & dist(l_ptr) <= dist(fetch)
  & dist(llr_ptr) <= dist(fetch);

invariant "outstanding reads within the limit"
  reads_out() <= READS_MAX;

invariant "at most one status write in flight"
  forall i : 0..WRITES_MAX - 1 do
    forall j : 0..WRITES_MAX - 1 do
      (i < write_count & j < write_count & i != j)
        -> !(writes[i].kind = WRITE_STATUS & writes[j].kind = WRITE_STATUS)
    end
  end;

invariant "every issued LLR burst has its unsent beats buffered"
  FAULT = 4 | llr_beats_owed() <= wbuf_count;

liveness "soft reset ends"
  reset_state = RUNNING;

liveness "every posted job retires or is cancelled"
  tail = head & reads_out() = 0 & write_count = 0;
