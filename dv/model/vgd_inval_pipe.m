-- sizes
const
  PAGES : 3;
  BURSTS : 2;
  INVALS : 2;
  EPOCHS : 4;

-- false selects the earlier rule, kept to reproduce its counterexample
  COUNT_AT_READ : true;
  DROP_STALE_INSTALL : true;
  MARK_SENT_ONCE : true;
  MARK_DONE_ONCE : true;

type
  page_t : 0..PAGES-1;
  burst_t : 0..BURSTS-1;
  inval_t : 0..INVALS-1;
  gen_t : 0..INVALS;
  epoch_t : 0..EPOCHS-1;
  count_t : 0..BURSTS;

  xlat_t : record
    page : page_t;
    gen : gen_t;
  end;

  burst_state_t : enum { B_IDLE, B_S1, B_S2, B_S3, B_STAGED, B_DRAIN, B_ISSUED, B_DONE };
  burst_entry_t : record
    state : burst_state_t;
    page : page_t;
    xl : xlat_t;
    counted : boolean;
    epoch : epoch_t;
  end;

  inval_state_t : enum { I_IDLE, I_PROBE, I_SWEEP, I_OPEN, I_SEALED, I_DONE };
  inval_entry_t : record
    state : inval_state_t;
    whole : boolean;
    page : page_t;
    steps : 0..PAGES;
    wait : array[epoch_t] of boolean;
  end;

  line_t : record
    valid : boolean;
    xl : xlat_t;
  end;

  inval_set_t : array[inval_t] of boolean;

var
  -- hit pipeline and staging
  burst : array[burst_t] of burst_entry_t;

  -- micro-TLB of one entry, SRAM of one way per set, set = page
  utlb : line_t;
  sram : array[page_t] of line_t;

  -- SRAM read to micro-TLB install, two cycles
  refill : array[0..1] of line_t;
  refill_cleared : array[0..1] of boolean;

  -- one miss outstanding at the agent
  req_valid : boolean;
  req_page : page_t;
  req_stale : boolean;
  -- sent before the first item of a sweep that has not yet reached its set
  req_owed : boolean;
  fill : line_t;
  fill_stale : boolean;
  -- waiting at the first item of a sweep, or from a request that was owed, and not yet marked
  fill_owed : boolean;

  -- ghost: generation when the request was sent, and the invalidations begun by then
  req_gen : gen_t;
  req_after : inval_set_t;
  fill_after : inval_set_t;

  -- invalidation engine
  inv : array[inval_t] of inval_entry_t;
  sent : gen_t;
  sweep_ptr : page_t;
  inval_had_port : boolean;

  -- epochs
  cur : epoch_t;
  cnt : array[epoch_t] of count_t;

function next_epoch(e : epoch_t) : epoch_t;
begin
  if e = EPOCHS - 1 then return 0; else return e + 1; endif;
end;

function in_range(i : inval_t; p : page_t) : boolean;
begin
  return inv[i].whole | inv[i].page = p;
end;

function revoked(t : xlat_t) : boolean;
begin
  for i : inval_t do
    if inv[i].state = I_DONE & t.gen <= i & in_range(i, t.page) then return true; endif;
  end;
  return false;
end;

function begun(i : inval_t) : boolean;
begin
  return inv[i].state = I_OPEN | inv[i].state = I_SEALED | inv[i].state = I_DONE |
    (inv[i].state = I_SWEEP & inv[i].steps < PAGES);
end;

-- some sweep in its lap began after the request was sent
function owed_by_sweep(after : inval_set_t) : boolean;
begin
  return exists i : inval_t do inv[i].state = I_SWEEP & !after[i] end;
end;

procedure send_request();
begin
  req_valid := true;
  req_stale := false;
  req_owed := false;
  req_gen := sent;
  for i : inval_t do req_after[i] := begun(i); end;
end;

function at(s : burst_state_t) : boolean;
begin
  return exists b : burst_t do burst[b].state = s end;
end;

function inval_work() : boolean;
begin
  return exists i : inval_t do inv[i].state = I_PROBE | inv[i].state = I_SWEEP end;
end;

function counted_in(e : epoch_t) : count_t;
var n : count_t;
begin
  n := 0;
  for b : burst_t do
    if (burst[b].state = B_S3 | burst[b].state = B_DRAIN | burst[b].state = B_ISSUED) &
       burst[b].counted & burst[b].epoch = e then
      n := n + 1;
    endif;
  end;
  return n;
end;

startstate
begin
  for b : burst_t do
    undefine burst[b];
    burst[b].state := B_IDLE;
  end;
  undefine utlb;
  utlb.valid := false;

  -- SRAM warm from pre-translation
  for p : page_t do
    sram[p].valid := true;
    sram[p].xl.page := p;
    sram[p].xl.gen := 0;
  end;

  for k : 0..1 do
    undefine refill[k];
    refill[k].valid := false;
    undefine refill_cleared[k];
  end;
  req_valid := false;
  undefine req_page;
  undefine req_stale;
  req_owed := false;
  undefine fill;
  fill.valid := false;
  undefine fill_stale;
  fill_owed := false;
  undefine req_gen;
  undefine req_after;
  undefine fill_after;

  for i : inval_t do
    undefine inv[i];
    inv[i].state := I_IDLE;
  end;
  sent := 0;
  sweep_ptr := 0;
  inval_had_port := false;
  cur := 0;
  for e : epoch_t do cnt[e] := 0; end;
end;

-- one rule firing is one clock cycle; the rulesets choose the inputs of that cycle:
-- arrival (0 none, else page + 1), invalidation (0 none, page + 1, or PAGES + 1 for a
-- sweep), translation completion, write response and staging timeout (0 none, else
-- burst + 1), and whether the master accepts the stage 3 write
ruleset arrive : 0..PAGES; inval_in : 0..PAGES + 1; tcpl : boolean;
        bresp : 0..BURSTS; timeout : 0..BURSTS; ready : boolean do
rule "cycle"
  (arrive = 0 | at(B_IDLE)) &
  (inval_in = 0 | sent < INVALS) &
  (!tcpl | (req_valid & !fill.valid)) &
  (bresp = 0 | burst[bresp - 1].state = B_ISSUED) &
  (timeout = 0 | burst[timeout - 1].state = B_STAGED) &
  (ready | at(B_S3))
==>
var stall : boolean;
    old_cur : epoch_t;
    old_cnt : array[epoch_t] of count_t;
    old_utlb : line_t;
    old_sram : array[page_t] of line_t;
    old_staged : array[burst_t] of boolean;
    old_open : array[inval_t] of boolean;
    use_inval : boolean;
    use_fill : boolean;
    use_lookup : boolean;
    cleared : array[page_t] of boolean;
    read_page : page_t;
    read_burst : burst_t;
    done_stage : array[burst_t] of boolean;
    n : epoch_t;
    arrived : boolean;
begin
  old_cur := cur;
  old_cnt := cnt;
  old_utlb := utlb;
  old_sram := sram;
  for b : burst_t do
    old_staged[b] := burst[b].state = B_STAGED & sram[burst[b].page].valid;
  end;
  for i : inval_t do old_open[i] := inv[i].state = I_OPEN; end;
  for p : page_t do cleared[p] := false; end;
  for b : burst_t do done_stage[b] := false; end;

  -- SRAM port: invalidation work first but only every other cycle when others wait,
  -- then fills, then staged lookups
  use_inval := inval_work() &
    (!inval_had_port | !(fill.valid | exists b : burst_t do old_staged[b] end));
  use_fill := !use_inval & fill.valid;
  use_lookup := !use_inval & !use_fill & exists b : burst_t do old_staged[b] end;
  inval_had_port := use_inval;
  read_burst := 0;
  for b : burst_t do
    if old_staged[b] then read_burst := b; endif;
  end;

  -- write responses
  if bresp != 0 then
    if burst[bresp - 1].counted then
      cnt[burst[bresp - 1].epoch] := cnt[burst[bresp - 1].epoch] - 1;
    endif;
    undefine burst[bresp - 1];
    burst[bresp - 1].state := B_DONE;
  endif;

  -- staging timeout, lost to a lookup in the same cycle
  if timeout != 0 & !(use_lookup & timeout - 1 = read_burst) then
    undefine burst[timeout - 1];
    burst[timeout - 1].state := B_DONE;
  endif;

  -- staged drain issues
  for b : burst_t do
    if burst[b].state = B_DRAIN then
      if !burst[b].counted then
        burst[b].counted := true;
        burst[b].epoch := old_cur;
        cnt[old_cur] := cnt[old_cur] + 1;
      endif;
      assert !revoked(burst[b].xl) "staged write issued under a revoked translation";
      burst[b].state := B_ISSUED;
      done_stage[b] := true;
    endif;
  end;

  -- stage 3, physical address and issue
  stall := false;
  for b : burst_t do
    if burst[b].state = B_S3 & !done_stage[b] then
      if ready then
        if !burst[b].counted then
          burst[b].counted := true;
          burst[b].epoch := old_cur;
          cnt[old_cur] := cnt[old_cur] + 1;
        endif;
        assert !revoked(burst[b].xl) "write issued under a revoked translation";
        burst[b].state := B_ISSUED;
      else
        stall := true;
      endif;
      done_stage[b] := true;
    endif;
  end;

  -- stage 2, micro-TLB lookup and epoch count in the same cycle
  for b : burst_t do
    if burst[b].state = B_S2 & !done_stage[b] & !stall then
      if old_utlb.valid & old_utlb.xl.page = burst[b].page then
        burst[b].xl := old_utlb.xl;
        if COUNT_AT_READ then
          burst[b].counted := true;
          burst[b].epoch := old_cur;
          cnt[old_cur] := cnt[old_cur] + 1;
        else
          burst[b].counted := false;
        endif;
        burst[b].state := B_S3;
      else
        burst[b].state := B_STAGED;
      endif;
      done_stage[b] := true;
    endif;
  end;

  -- stage 1, decode and tag table read
  for b : burst_t do
    if burst[b].state = B_S1 & !done_stage[b] then
      if !stall then burst[b].state := B_S2; endif;
      done_stage[b] := true;
    endif;
  end;

  -- arrival, held off while stage 1 is stalled
  arrived := false;
  if arrive != 0 & !(stall & at(B_S1)) then
    for b : burst_t do
      if !arrived & burst[b].state = B_IDLE then
        burst[b].state := B_S1;
        burst[b].page := arrive - 1;
        burst[b].counted := false;
        arrived := true;
      endif;
    end;
  endif;

  if use_inval then
    -- probes before the sweep
    if exists i : inval_t do inv[i].state = I_PROBE end then
      for i : inval_t do
        if inv[i].state = I_PROBE & !cleared[inv[i].page] then
          cleared[inv[i].page] := true;
          inv[i].state := I_OPEN;

          -- a probe marks the sent miss and the waiting fill of its region when applied
          if req_valid then
            req_stale := true;
            req_owed := false;
          endif;
          if fill.valid then
            fill_stale := true;
            fill_owed := false;
          endif;
        endif;
      end;
    else
      cleared[sweep_ptr] := true;

      -- the first item of a lap notes the sent miss and the waiting fill as owed a mark
      if exists i : inval_t do inv[i].state = I_SWEEP & inv[i].steps = PAGES end then
        if req_valid then req_owed := true; endif;
        if fill.valid then fill_owed := true; endif;
      endif;

      -- an owed mark is paid in the set that the miss installs into. A second mark of a miss
      -- that is already stale sends nothing again, so the checks pass over it.
      if req_valid & (req_owed | !MARK_SENT_ONCE) & req_page = sweep_ptr then
        assert req_stale | owed_by_sweep(req_after) "sweep marks a request sent after it began";
        req_stale := true;
        req_owed := false;
      endif;
      if fill.valid & (fill_owed | !MARK_DONE_ONCE) & fill.xl.page = sweep_ptr then
        assert fill_stale | owed_by_sweep(fill_after) "sweep marks a fill whose request was sent after it began";
        fill_stale := true;
        fill_owed := false;
      endif;
      for i : inval_t do
        if inv[i].state = I_SWEEP then
          inv[i].steps := inv[i].steps - 1;
          if inv[i].steps = 0 then
            inv[i].state := I_OPEN;
            undefine inv[i].steps;
          endif;
        endif;
      end;
      if sweep_ptr = PAGES - 1 then sweep_ptr := 0; else sweep_ptr := sweep_ptr + 1; endif;
    endif;
  endif;

  if use_fill then
    if fill_stale then
      -- dropped, asked again
      send_request();
    else
      sram[fill.xl.page] := fill;
      undefine req_page;
    endif;
    undefine fill;
    fill.valid := false;
    undefine fill_stale;
    fill_owed := false;
    undefine fill_after;
  endif;

  -- staged lookup, counted in the cycle of the read
  if use_lookup then
    read_page := burst[read_burst].page;
    burst[read_burst].xl := old_sram[read_page].xl;
    if COUNT_AT_READ then
      burst[read_burst].counted := true;
      burst[read_burst].epoch := old_cur;
      cnt[old_cur] := cnt[old_cur] + 1;
    else
      burst[read_burst].counted := false;
    endif;
    burst[read_burst].state := B_DRAIN;
  endif;

  -- staged bursts with no SRAM entry ask the agent
  if !req_valid & !fill.valid then
    for b : burst_t do
      if burst[b].state = B_STAGED & !sram[burst[b].page].valid & !req_valid then
        req_page := burst[b].page;
        send_request();
      endif;
    end;
  endif;

  -- micro-TLB: install the refill read two cycles ago unless a clear covered it since
  for p : page_t do
    if cleared[p] then
      sram[p].valid := false;
      undefine sram[p].xl;
    endif;
  end;
  if utlb.valid & cleared[utlb.xl.page] then
    undefine utlb;
    utlb.valid := false;
  endif;
  if refill[1].valid then
    if !(DROP_STALE_INSTALL & (refill_cleared[1] | cleared[refill[1].xl.page])) then
      utlb := refill[1];
    endif;
  endif;
  refill[1] := refill[0];
  if refill[0].valid then
    refill_cleared[1] := refill_cleared[0] | cleared[refill[0].xl.page];
  else
    undefine refill_cleared[1];
  endif;
  if use_lookup then
    refill[0] := old_sram[read_page];
    refill_cleared[0] := false;
  else
    undefine refill[0];
    refill[0].valid := false;
    undefine refill_cleared[0];
  endif;

  -- translation completion from the agent, as old as the request
  if tcpl then
    fill.valid := true;
    fill.xl.page := req_page;
    fill.xl.gen := req_gen;
    fill_stale := req_stale;
    fill_owed := req_owed;
    fill_after := req_after;
    req_valid := false;
    undefine req_stale;
    req_owed := false;
    undefine req_gen;
    undefine req_after;
  endif;

  -- invalidation request into a slot
  if inval_in != 0 then
    if inval_in = PAGES + 1 then
      inv[sent].whole := true;
      undefine inv[sent].page;
      inv[sent].steps := PAGES;
      inv[sent].state := I_SWEEP;
    else
      inv[sent].whole := false;
      inv[sent].page := inval_in - 1;
      inv[sent].state := I_PROBE;
    endif;
    sent := sent + 1;
  endif;

  -- epoch advance from the registered counters, never into a non-zero epoch
  n := next_epoch(old_cur);
  if (exists i : inval_t do old_open[i] end) & old_cnt[n] = 0 then
    for i : inval_t do
      if old_open[i] then
        inv[i].state := I_SEALED;
        for e : epoch_t do inv[i].wait[e] := e != n & old_cnt[e] > 0; end;
      endif;
    end;
    cur := n;
  endif;

  -- drained epochs release the sealed batches
  for i : inval_t do
    if inv[i].state = I_SEALED & !old_open[i] then
      for e : epoch_t do
        if old_cnt[e] = 0 then inv[i].wait[e] := false; endif;
      end;
      if forall e : epoch_t do !inv[i].wait[e] end then
        undefine inv[i].wait;
        inv[i].state := I_DONE;
      endif;
    endif;
  end;
end;
end;

invariant "no write in flight under a translation whose invalidation has completed"
  forall b : burst_t do
    (burst[b].state = B_S3 | burst[b].state = B_DRAIN | burst[b].state = B_ISSUED) ->
      !revoked(burst[b].xl)
  end;

invariant "no cached translation survives its invalidation completion"
  (utlb.valid -> !revoked(utlb.xl)) &
  forall p : page_t do sram[p].valid -> !revoked(sram[p].xl) end;

invariant "entries sit in their own set"
  forall p : page_t do sram[p].valid -> sram[p].xl.page = p end;

invariant "epoch counters match the counted writes"
  forall e : epoch_t do cnt[e] = counted_in(e) end;

invariant "at most three epochs drain at once"
  exists e : epoch_t do cnt[e] = 0 end;

liveness "every burst finishes" forall b : burst_t do burst[b].state = B_IDLE | burst[b].state = B_DONE end;

liveness "every invalidation completes" forall i : inval_t do inv[i].state = I_IDLE | inv[i].state = I_DONE end;
