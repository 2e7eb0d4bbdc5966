-- sizes
const
  PAGES : 2;
  WRITES : 2;
  INVALS : 2;
  EPOCHS : 4;
  MISSES : 1;
  REPLAY_LIMIT : 1;

-- false selects the earlier rule, kept to reproduce its counterexample
  STALE_BY_REGION : true;
  RELEASE_COVERED_ONLY : true;
  COUNT_AT_TAKE : true;
  PERM_HIT_IS_MISS : true;

type
  page_t : 0..PAGES-1;
  write_t : 0..WRITES-1;
  inval_t : 0..INVALS-1;
  gen_t : 0..INVALS;
  epoch_t : 0..EPOCHS-1;
  miss_t : 0..MISSES-1;
  bank_t : scalarset(2);
  count_t : 0..WRITES;

  size_t : enum { SMALL, HUGE };
  perm_t : enum { READ, WRITE };
  verdict_t : enum { V_NONE, V_SUCCESS, V_FAILURE };

  xlat_t : record
    size : size_t;
    page : page_t;
    bank : bank_t;
    perm : perm_t;
    gen : gen_t;
  end;

  range_t : record
    size : size_t;
    page : page_t;
  end;

  frame_t : enum { F_FREE, F_MAPPED, F_RETIRING };

  miss_state_t : enum { M_FREE, M_REQUESTED, M_HANDING };
  miss_entry_t : record
    state : miss_state_t;
    page : page_t;
    size : size_t;
    stale : boolean;
    result : xlat_t;
    fill : boolean;
  end;

  link_t : enum { L_IDLE, L_REQ, L_CPL };

  write_state_t : enum { W_IDLE, W_WAITSLOT, W_STAGED, W_HELD, W_ACKED, W_DISCARDED };
  write_entry_t : record
    state : write_state_t;
    miss : miss_t;
    xl : xlat_t;
    counted : boolean;
    epoch : epoch_t;
  end;

  inval_state_t : enum { I_IDLE, I_SENT, I_OPEN, I_SEALED, I_DONE };
  inval_entry_t : record
    state : inval_state_t;
    range : range_t;
    wait : array[epoch_t] of boolean;
  end;

  prq_t : enum { P_IDLE, P_REQ, P_SUCCESS, P_FAILURE };

  cmd_state_t : enum { C_LOOKUP, C_MISS, C_NEEDPAGE, C_WAITPAGE, C_RUN, C_DONE };
  cmd_t : record
    state : cmd_state_t;
    miss : miss_t;
    size : size_t;
    force : boolean;
    pinned : boolean;
    cqe : boolean;
    replay : boolean;
    fault : boolean;
    replays : 0..REPLAY_LIMIT;
    count : count_t;
    completions : 0..2;
  end;

var
  -- translation agent
  huge : boolean;
  perm : array[page_t] of perm_t;
  bank : array[page_t] of bank_t;
  frame : array[page_t] of array[bank_t] of frame_t;
  retire_by : array[page_t] of array[bank_t] of inval_t;
  sent : gen_t;
  verdict : verdict_t;

  -- channels
  link : array[miss_t] of link_t;
  req_page : array[miss_t] of page_t;
  cpl : array[miss_t] of xlat_t;
  inv : array[inval_t] of inval_entry_t;
  prq : prq_t;
  prq_page : page_t;
  prq_inbound : boolean;

  -- translation cache, one set of one way
  atc_valid : boolean;
  atc : xlat_t;
  atc_pins : 0..1;
  utlb_valid : boolean;
  utlb : xlat_t;
  miss : array[miss_t] of miss_entry_t;

  -- epochs
  cur : epoch_t;
  cnt : array[epoch_t] of count_t;

  -- command and its writes
  cmd : cmd_t;
  wr : array[write_t] of write_entry_t;

function spare(b : bank_t) : bank_t;
begin
  for c : bank_t do
    if c != b then return c; endif;
  end;
  error "no spare bank";
end;

function next_epoch(e : epoch_t) : epoch_t;
begin
  if e = EPOCHS - 1 then return 0; else return e + 1; endif;
end;

function covers(t : xlat_t; p : page_t) : boolean;
begin
  return t.size = HUGE | t.page = p;
end;

function range_has(r : range_t; p : page_t) : boolean;
begin
  return r.size = HUGE | r.page = p;
end;

function overlaps(r : range_t; t : xlat_t) : boolean;
begin
  if r.size = HUGE | t.size = HUGE then return true; endif;
  return r.page = t.page;
end;

-- completion sent for an invalidation that covers t
function revoked(t : xlat_t) : boolean;
begin
  for i : inval_t do
    if inv[i].state = I_DONE & t.gen <= i & overlaps(inv[i].range, t) then
      return true;
    endif;
  end;
  return false;
end;

function current(p : page_t) : xlat_t;
var t : xlat_t;
begin
  if huge then
    t.size := HUGE;
    undefine t.page;
  else
    t.size := SMALL;
    t.page := p;
  endif;
  t.bank := bank[p];
  t.perm := perm[p];
  t.gen := sent;
  return t;
end;

function counted_in(e : epoch_t) : count_t;
var n : count_t;
begin
  n := 0;
  for w : write_t do
    if wr[w].state = W_HELD & wr[w].counted & wr[w].epoch = e then
      n := n + 1;
    endif;
  end;
  return n;
end;

function in_flight() : count_t;
var n : count_t;
begin
  n := 0;
  for w : write_t do
    if wr[w].state = W_WAITSLOT | wr[w].state = W_STAGED | wr[w].state = W_HELD then
      n := n + 1;
    endif;
  end;
  return n;
end;

function pt_waits(m : miss_t) : boolean;
begin
  return cmd.state = C_MISS & cmd.miss = m;
end;

function write_waits(m : miss_t) : boolean;
begin
  return exists w : write_t do wr[w].state = W_STAGED & wr[w].miss = m end;
end;

function waiters(m : miss_t) : boolean;
begin
  return pt_waits(m) | write_waits(m);
end;

function may_take(t : xlat_t; p : page_t) : boolean;
begin
  return !RELEASE_COVERED_ONLY | covers(t, p);
end;

function can_take(m : miss_t) : boolean;
begin
  if pt_waits(m) & may_take(miss[m].result, 0) then return true; endif;
  return exists w : write_t do
    wr[w].state = W_STAGED & wr[w].miss = m & may_take(miss[m].result, w)
  end;
end;

-- the earlier rule tests the miss own 4 KiB address, the fixed rule its 2 MiB
-- region, which holds every address of the model
function stale_hit(r : range_t; m : miss_t) : boolean;
begin
  if STALE_BY_REGION then return true; endif;
  return range_has(r, miss[m].page);
end;

procedure uncount(e : epoch_t);
begin
  cnt[e] := cnt[e] - 1;
  if cnt[e] = 0 then
    for i : inval_t do
      if inv[i].state = I_SEALED then inv[i].wait[e] := false; endif;
    end;
  endif;
end;

procedure request(m : miss_t; p : page_t);
begin
  assert link[m] = L_IDLE "second translation request on one miss entry";
  link[m] := L_REQ;
  req_page[m] := p;
  miss[m].page := p;
end;

procedure free_miss(m : miss_t);
begin
  miss[m].state := M_FREE;
  undefine miss[m].page;
  undefine miss[m].size;
  undefine miss[m].stale;
  undefine miss[m].result;
  undefine miss[m].fill;
end;

procedure complete(success : boolean);
begin
  assert cmd.count = 0 "request completes with writes outstanding";
  for w : write_t do
    assert wr[w].state = W_IDLE | wr[w].state = W_ACKED | wr[w].state = W_DISCARDED
      "request completes before its data is acknowledged";
    if success then
      assert wr[w].state = W_ACKED "successful request with a byte not written";
    endif;
  end;
  assert cmd.completions = 0 "request completes twice";
  cmd.completions := cmd.completions + 1;
  cmd.state := C_DONE;

  -- no page request follows the completion
  undefine verdict;
  undefine cmd.miss;
  undefine cmd.size;
  undefine cmd.force;
  undefine cmd.cqe;
  undefine cmd.replay;
  undefine cmd.fault;
  undefine cmd.replays;
  for w : write_t do
    undefine wr[w];
    wr[w].state := W_IDLE;
  end;
end;

procedure send_page_request(p : page_t; inbound : boolean);
begin
  prq := P_REQ;
  prq_page := p;
  prq_inbound := inbound;
end;

procedure hold(w : write_t; t : xlat_t; counted : boolean);
begin
  wr[w].state := W_HELD;
  undefine wr[w].miss;
  wr[w].xl := t;
  wr[w].counted := counted;
  if counted then
    wr[w].epoch := cur;
    cnt[cur] := cnt[cur] + 1;
  else
    undefine wr[w].epoch;
  endif;
end;

-- a not-present inbound write is discarded and its command marked for replay
procedure not_present(w : write_t);
begin
  undefine wr[w];
  wr[w].state := W_DISCARDED;
  cmd.count := cmd.count - 1;
  cmd.replay := true;
  if prq = P_IDLE then send_page_request(w, true); endif;
end;

procedure take_write(m : miss_t; w : write_t; counted : boolean);
var t : xlat_t;
begin
  t := miss[m].result;
  if t.perm != WRITE then
    not_present(w);
  else
    hold(w, t, counted);
  endif;
end;

procedure take_pt(m : miss_t; installed : boolean);
var t : xlat_t;
begin
  t := miss[m].result;
  undefine cmd.miss;
  if t.perm != WRITE then
    cmd.state := C_NEEDPAGE;
  else
    if installed then
      atc_pins := 1;
      cmd.pinned := true;
    endif;
    cmd.size := t.size;
    cmd.state := C_RUN;
  endif;
end;

-- waiters left outside the returned page ask again
procedure finish_handing(m : miss_t);
var again : boolean;
begin
  again := false;
  for w : write_t do
    if !again & wr[w].state = W_STAGED & wr[w].miss = m then
      again := true;
      miss[m].state := M_REQUESTED;
      miss[m].stale := false;
      undefine miss[m].result;
      undefine miss[m].fill;
      request(m, w);
    endif;
  end;
  if !again & pt_waits(m) then
    again := true;
    miss[m].state := M_REQUESTED;
    miss[m].stale := false;
    undefine miss[m].result;
    undefine miss[m].fill;
    request(m, 0);
  endif;
  if !again then free_miss(m); endif;
end;

procedure lookup_write(w : write_t);
var done : boolean;
begin
  done := false;

  -- micro-TLB, then SRAM, each from an entry of any size that holds the page
  if utlb_valid & covers(utlb, w) & utlb.perm = WRITE then
    hold(w, utlb, true);
    done := true;
  elsif atc_valid & covers(atc, w) & atc.perm = WRITE then
    utlb := atc;
    utlb_valid := true;
    hold(w, atc, true);
    done := true;
  endif;

  -- merge
  for m : miss_t do
    if !done & miss[m].state = M_REQUESTED &
       (miss[m].page = w | (miss[m].size = HUGE & cmd.size = HUGE)) then
      wr[w].state := W_STAGED;
      wr[w].miss := m;
      done := true;
    endif;
  end;

  -- allocate
  for m : miss_t do
    if !done & miss[m].state = M_FREE then
      miss[m].state := M_REQUESTED;
      miss[m].size := cmd.size;
      miss[m].stale := false;
      request(m, w);
      wr[w].state := W_STAGED;
      wr[w].miss := m;
      done := true;
    endif;
  end;

  if !done then
    wr[w].state := W_WAITSLOT;
    undefine wr[w].miss;
  endif;
end;

procedure lookup_pt();
var done : boolean;
begin
  done := false;
  if !cmd.force & atc_valid & covers(atc, 0) then
    if atc.perm = WRITE then
      atc_pins := 1;
      cmd.pinned := true;
      cmd.size := atc.size;
      cmd.state := C_RUN;
      done := true;
    elsif !PERM_HIT_IS_MISS then
      cmd.state := C_NEEDPAGE;
      done := true;
    endif;
  endif;

  -- a forced lookup never merges into a request sent before the page response
  for m : miss_t do
    if !done & !cmd.force & miss[m].state = M_REQUESTED & miss[m].page = 0 then
      cmd.state := C_MISS;
      cmd.miss := m;
      done := true;
    endif;
  end;

  for m : miss_t do
    if !done & miss[m].state = M_FREE then
      miss[m].state := M_REQUESTED;
      miss[m].size := SMALL;
      miss[m].stale := false;
      request(m, 0);
      cmd.state := C_MISS;
      cmd.miss := m;
      cmd.force := false;
      done := true;
    endif;
  end;
end;

procedure send_inval(s : size_t; p : page_t);
begin
  inv[sent].state := I_SENT;
  inv[sent].range.size := s;
  if s = SMALL then
    inv[sent].range.page := p;
  else
    undefine inv[sent].range.page;
  endif;
  sent := sent + 1;
end;


-- ghost generations
-- A translation's generation is raised past every sent invalidation that misses it, and the
-- range of a completed invalidation is dropped once no translation older than it is left.
-- Neither changes what revoked() returns, and both merge states that differ only there.
function first_cover(t : xlat_t) : gen_t;
begin
  for i : inval_t do
    if t.gen <= i & i < sent then
      if overlaps(inv[i].range, t) then return i; endif;
    endif;
  end;
  return sent;
end;

function exposed(i : inval_t) : boolean;
begin
  if atc_valid & atc.gen <= i then return true; endif;
  if utlb_valid & utlb.gen <= i then return true; endif;
  for m : miss_t do
    if link[m] = L_CPL & cpl[m].gen <= i then return true; endif;
    if miss[m].state = M_HANDING & miss[m].result.gen <= i then return true; endif;
  end;
  for w : write_t do
    if wr[w].state = W_HELD & wr[w].xl.gen <= i then return true; endif;
  end;
  return false;
end;

procedure settle();
begin
  if atc_valid then atc.gen := first_cover(atc); endif;
  if utlb_valid then utlb.gen := first_cover(utlb); endif;
  for m : miss_t do
    if link[m] = L_CPL then cpl[m].gen := first_cover(cpl[m]); endif;
    if miss[m].state = M_HANDING then miss[m].result.gen := first_cover(miss[m].result); endif;
  end;
  for w : write_t do
    if wr[w].state = W_HELD then wr[w].xl.gen := first_cover(wr[w].xl); endif;
  end;
  for i : inval_t do
    if inv[i].state = I_DONE & !isundefined(inv[i].range.size) then
      if !exposed(i) then undefine inv[i].range; endif;
    endif;
  end;
end;

ruleset h : boolean; p : perm_t; first : bank_t do
startstate "agent page table"
begin
  huge := h;
  sent := 0;
  verdict := V_NONE;
  for q : page_t do
    perm[q] := p;
    bank[q] := first;
    frame[q][first] := F_MAPPED;
    frame[q][spare(first)] := F_FREE;
    undefine retire_by[q];
  end;

  for m : miss_t do
    link[m] := L_IDLE;
    undefine req_page[m];
    undefine cpl[m];
    undefine miss[m];
    miss[m].state := M_FREE;
  end;
  for i : inval_t do
    undefine inv[i];
    inv[i].state := I_IDLE;
  end;
  prq := P_IDLE;
  undefine prq_page;
  undefine prq_inbound;

  atc_valid := false;
  undefine atc;
  atc_pins := 0;
  utlb_valid := false;
  undefine utlb;

  cur := 0;
  for e : epoch_t do cnt[e] := 0; end;

  undefine cmd;
  cmd.state := C_LOOKUP;
  cmd.force := false;
  cmd.pinned := false;
  cmd.cqe := false;
  cmd.replay := false;
  cmd.fault := false;
  cmd.replays := 0;
  cmd.count := 0;
  cmd.completions := 0;
  for w : write_t do
    undefine wr[w];
    wr[w].state := W_IDLE;
  end;
end;
end;

-- translation agent

ruleset m : miss_t do
rule "agent answers translation request"
  link[m] = L_REQ
==>
begin
  cpl[m] := current(req_page[m]);
  undefine req_page[m];
  link[m] := L_CPL;
  settle();
end;
end;

rule "agent splits the 2 MiB page"
  sent < INVALS & huge
==>
begin
  huge := false;
  send_inval(HUGE, 0);
  settle();
end;

ruleset p : page_t do
rule "agent remaps a 4 KiB page"
  sent < INVALS & frame[p][spare(bank[p])] = F_FREE
==>
var old : bank_t;
begin
  old := bank[p];
  frame[p][old] := F_RETIRING;
  retire_by[p][old] := sent;
  frame[p][spare(old)] := F_MAPPED;
  bank[p] := spare(old);
  huge := false;
  send_inval(SMALL, p);
  settle();
end;

rule "agent removes write permission"
  sent < INVALS & perm[p] = WRITE
==>
begin
  if huge then
    for q : page_t do perm[q] := READ; end;
    send_inval(HUGE, 0);
  else
    perm[p] := READ;
    send_inval(SMALL, p);
  endif;
  settle();
end;
end;

-- the agent grants write access on success, and answers a page the same way every time
-- an Invalid Request response takes the bridge's Response Failure path, so it is not modelled
ruleset v : verdict_t do
rule "agent answers page request"
  prq = P_REQ & v != V_NONE & (verdict = V_NONE | verdict = v)
==>
begin
  verdict := v;
  switch verdict
  case V_SUCCESS:
    if huge then
      for q : page_t do perm[q] := WRITE; end;
    else
      perm[prq_page] := WRITE;
    endif;
    prq := P_SUCCESS;
  case V_FAILURE:
    prq := P_FAILURE;
  endswitch;
  settle();
end;
end;

-- bridge, inbound messages

ruleset m : miss_t do
rule "translation completion"
  link[m] = L_CPL
==>
var t : xlat_t;
    installed : boolean;
begin
  t := cpl[m];
  undefine cpl[m];
  link[m] := L_IDLE;
  if miss[m].state != M_REQUESTED then
    error "translation completion for an entry that is not waiting";
  endif;

  if miss[m].stale then
    -- discard and ask again
    miss[m].stale := false;
    if waiters(m) then
      request(m, miss[m].page);
    else
      free_miss(m);
    endif;
  else
    miss[m].state := M_HANDING;
    miss[m].result := t;
    if !COUNT_AT_TAKE then
      -- earlier rule: waiters take the translation with the fill, counted only when it installs
      installed := false;
      if !atc_valid | atc_pins = 0 then
        atc := t;
        atc_valid := true;
        installed := true;
      endif;
      miss[m].fill := false;
      if pt_waits(m) & may_take(t, 0) then take_pt(m, installed); endif;
      for w : write_t do
        if wr[w].state = W_STAGED & wr[w].miss = m & may_take(t, w) then
          take_write(m, w, installed);
        endif;
      end;
      finish_handing(m);
    else
      -- the install runs beside the hand-over, and staged writes may take the translation first
      miss[m].fill := true;
    endif;
  endif;
  settle();
end;

-- the install is dropped if an invalidation reached the entry since its completion, which then
-- ended the hand-over. The pre-translation pins, so it waits for the install.
rule "miss entry installs its completion"
  miss[m].state = M_HANDING & miss[m].fill
==>
var installed : boolean;
begin
  installed := false;
  if !atc_valid | atc_pins = 0 then
    atc := miss[m].result;
    atc_valid := true;
    installed := true;
  endif;
  miss[m].fill := false;
  if pt_waits(m) & may_take(miss[m].result, 0) then take_pt(m, installed); endif;
  if !can_take(m) then finish_handing(m); endif;
  settle();
end;

rule "miss entry hands over its last waiter"
  miss[m].state = M_HANDING & !miss[m].fill & !can_take(m)
==>
begin
  finish_handing(m);
  settle();
end;
end;

ruleset w : write_t do
rule "staged write takes its translation"
  COUNT_AT_TAKE & wr[w].state = W_STAGED & miss[wr[w].miss].state = M_HANDING &
  may_take(miss[wr[w].miss].result, w)
==>
begin
  take_write(wr[w].miss, w, true);
  settle();
end;
end;

ruleset i : inval_t do
rule "invalidation request"
  inv[i].state = I_SENT
==>
var r : range_t;
begin
  r := inv[i].range;

  -- stale marking
  for m : miss_t do
    if miss[m].state = M_REQUESTED & stale_hit(r, m) then
      miss[m].stale := true;
    elsif miss[m].state = M_HANDING & stale_hit(r, m) then
      finish_handing(m);
    endif;
  end;

  -- clear
  if atc_valid & overlaps(r, atc) then
    atc_valid := false;
    undefine atc;
  endif;
  if utlb_valid & overlaps(r, utlb) then
    utlb_valid := false;
    undefine utlb;
  endif;

  inv[i].state := I_OPEN;
  settle();
end;
end;

rule "epoch advances"
  (exists i : inval_t do inv[i].state = I_OPEN end) & cnt[next_epoch(cur)] = 0
==>
var n : epoch_t;
begin
  n := next_epoch(cur);
  for i : inval_t do
    if inv[i].state = I_OPEN then
      inv[i].state := I_SEALED;
      for e : epoch_t do
        inv[i].wait[e] := e != n & cnt[e] > 0;
      end;
    endif;
  end;
  cur := n;
  settle();
end;

ruleset i : inval_t do
rule "invalidation completion sent"
  inv[i].state = I_SEALED & forall e : epoch_t do !inv[i].wait[e] end
==>
begin
  undefine inv[i].wait;
  inv[i].state := I_DONE;

  -- the agent frees the old frames on receipt
  for q : page_t do
    for b : bank_t do
      if frame[q][b] = F_RETIRING & retire_by[q][b] = i then
        frame[q][b] := F_FREE;
        undefine retire_by[q][b];
      endif;
    end;
  end;
  settle();
end;
end;

rule "page response"
  prq = P_SUCCESS | prq = P_FAILURE
==>
begin
  if prq_inbound then
    if prq != P_SUCCESS then cmd.fault := true; endif;
  elsif cmd.state = C_WAITPAGE then
    if prq = P_SUCCESS then
      cmd.force := PERM_HIT_IS_MISS;
      cmd.state := C_LOOKUP;
    else
      complete(false);
    endif;
  else
    error "page response with no page request waiting";
  endif;
  prq := P_IDLE;
  undefine prq_page;
  undefine prq_inbound;
  settle();
end;

-- pre-translation and submission

rule "pre-translation lookup"
  cmd.state = C_LOOKUP
==>
begin
  lookup_pt();
  settle();
end;

rule "page request sent"
  cmd.state = C_NEEDPAGE & prq = P_IDLE
==>
begin
  send_page_request(0, false);
  cmd.state := C_WAITPAGE;
  settle();
end;

-- drive traffic

ruleset w : write_t do
rule "drive writes data"
  cmd.state = C_RUN & !cmd.cqe & wr[w].state = W_IDLE
==>
begin
  cmd.count := cmd.count + 1;
  if cmd.replay then
    wr[w].state := W_DISCARDED;
    cmd.count := cmd.count - 1;
  else
    lookup_write(w);
  endif;

  -- the drive posts its completion entry with the last write
  if forall v : write_t do wr[v].state != W_IDLE end then cmd.cqe := true; endif;
  settle();
end;

rule "staged write finds a miss entry"
  wr[w].state = W_WAITSLOT &
  exists m : miss_t do miss[m].state = M_FREE | miss[m].state = M_REQUESTED end
==>
begin
  lookup_write(w);
  settle();
end;

-- the 256-cycle limit is a nondeterministic event
rule "staging timeout"
  wr[w].state = W_STAGED | wr[w].state = W_WAITSLOT
==>
begin
  undefine wr[w];
  wr[w].state := W_DISCARDED;
  cmd.count := cmd.count - 1;
  cmd.replay := true;
  settle();
end;

-- issue and write response in one step
rule "write issues and is acknowledged"
  wr[w].state = W_HELD
==>
var t : xlat_t;
    target : page_t;
begin
  t := wr[w].xl;
  if covers(t, w) then target := w; else target := t.page; endif;
  assert t.perm = WRITE "write issued without write permission";
  assert target = w "write lands in another page";
  assert frame[w][t.bank] != F_FREE "write lands in a frame the agent has freed";
  if wr[w].counted then uncount(wr[w].epoch); endif;
  undefine wr[w];
  wr[w].state := W_ACKED;
  cmd.count := cmd.count - 1;
  settle();
end;
end;

-- a replay waits for the page response of the write that marked it
rule "command done"
  cmd.state = C_RUN & cmd.cqe & cmd.count = 0 & (prq = P_IDLE | !prq_inbound)
==>
begin
  if cmd.pinned then
    atc_pins := 0;
    cmd.pinned := false;
  endif;
  if cmd.fault then
    complete(false);
  elsif cmd.replay & cmd.replays < REPLAY_LIMIT then
    cmd.replays := cmd.replays + 1;
    cmd.replay := false;
    cmd.cqe := false;
    undefine cmd.size;
    for w : write_t do
      undefine wr[w];
      wr[w].state := W_IDLE;
    end;
    cmd.state := C_LOOKUP;
  else
    complete(!cmd.replay);
  endif;
  settle();
end;

rule "quiescent"
  cmd.state = C_DONE & prq = P_IDLE &
  forall m : miss_t do link[m] = L_IDLE & miss[m].state = M_FREE end &
  forall i : inval_t do inv[i].state = I_IDLE | inv[i].state = I_DONE end
==>
begin
end;

-- invariants

invariant "no write holds a translation after its invalidation completion"
  forall w : write_t do
    wr[w].state = W_HELD -> !revoked(wr[w].xl)
  end;

invariant "no cached translation survives its invalidation completion"
  (atc_valid -> !revoked(atc)) & (utlb_valid -> !revoked(utlb)) &
  forall m : miss_t do miss[m].state = M_HANDING -> !revoked(miss[m].result) end;

invariant "epoch counters match the counted writes"
  forall e : epoch_t do cnt[e] = counted_in(e) end;

invariant "command count matches its writes in flight"
  cmd.state = C_RUN -> cmd.count = in_flight();

invariant "every frame is mapped by exactly one page version"
  forall q : page_t do frame[q][bank[q]] = F_MAPPED & frame[q][spare(bank[q])] != F_MAPPED end;

invariant "completion entry only after every write was sent"
  (cmd.state = C_RUN & cmd.cqe) -> forall w : write_t do wr[w].state != W_IDLE end;

-- the cases of the second review, reached with the fixed rules

cover "late 2 MiB completion after a 4 KiB invalidation elsewhere in the region"
  miss[0].state = M_REQUESTED & miss[0].stale & link[0] = L_CPL & cpl[0].size = HUGE &
  exists i : inval_t do
    inv[i].state != I_IDLE & !isundefined(inv[i].range.size) & inv[i].range.size = SMALL & inv[i].range.page != miss[0].page
  end;

cover "merged waiter outside the returned 4 KiB page"
  miss[0].state = M_HANDING & miss[0].result.size = SMALL &
  exists w : write_t do wr[w].state = W_STAGED & wr[w].miss = 0 & miss[0].result.page != w end;

cover "waiter takes a translation that was not installed"
  miss[0].state = M_HANDING & atc_valid & atc_pins = 1 &
  exists w : write_t do
    wr[w].state = W_STAGED & wr[w].miss = 0 & covers(miss[0].result, w) & !covers(atc, w)
  end;

cover "page response success with a read-only entry cached"
  prq = P_SUCCESS & !prq_inbound & atc_valid & atc.perm = READ & covers(atc, 0);

liveness "every request completes" cmd.state = C_DONE;

liveness "every invalidation completes" forall i : inval_t do inv[i].state = I_IDLE | inv[i].state = I_DONE end;
