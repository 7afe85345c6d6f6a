-- rumur model/bv_protocol.m -o build/model/bv_protocol.c && cc -O2 -mcx16 -o build/model/bv_protocol build/model/bv_protocol.c -lpthread
-- build/model/bv_protocol -t 4
-- Leaves out: element progress inside an instruction (one page, one AXI transaction per memory
-- instruction), R data of flushed loads (it changes no state), and the trap handler's own code.

const
  N: 4;                       -- program length
  W: 2;                       -- commit window
  X: 2;                       -- translation requests outstanding
  RQ: 3;                      -- response queue
  SEND_PAST_LOADS: false;     -- core sends vector work past an older scalar load that has not read
  COUNT_AT_LAST_BEAT: false;  -- unit counts a vector access done at its last R or B, committed or not

type
  idx_t: 0..N-1;
  cnt_t: 0..N;
  slot_t: 0..W-1;
  wcnt_t: 0..W;
  xcnt_t: 0..X;
  rcnt_t: 0..RQ;
  epoch_t: 0..3;
  kind_t: enum {VLD, VST, VOP, SST, SLD};
  status_t: enum {COMMITTED, EXCEPTION, INTERRUPTED};
  xlat_t: enum {XNONE, XREQ, XOK, XFAULT};
  mem_t: enum {MNONE, MSENT, MREAD, MWRITTEN};

  -- instruction identity on every message
  id_t: record
    idx: idx_t;
    epoch: epoch_t;
  end;

  entry_t: record
    id: id_t;
    st_cnt: cnt_t;
    committed: boolean;
    xlat: xlat_t;
    mem: mem_t;
    done: boolean;
    counted: boolean;
  end;

  rsp_t: record
    status: status_t;
    id: id_t;
  end;

  xrsp_t: record
    id: id_t;
    fault: boolean;
  end;

var
  -- core
  prog: array [idx_t] of kind_t;
  epoch: epoch_t;
  dp: cnt_t;                               -- next to dispatch
  rp: cnt_t;                               -- next to retire
  sent: array [idx_t] of boolean;
  sent_epoch: array [idx_t] of epoch_t;
  responded: array [idx_t] of boolean;
  completed: array [idx_t] of boolean;
  vld_sent: cnt_t;
  vst_sent: cnt_t;
  vld_tag: array [idx_t] of cnt_t;
  vst_tag: array [idx_t] of cnt_t;
  st_drained: cnt_t;
  trap_pending: boolean;
  trap_at: cnt_t;
  abort_req: boolean;
  faults_left: 0..1;
  aborts_left: 0..1;

  -- ghost memory order, per program index
  sld_read: array [idx_t] of boolean;
  sst_drained: array [idx_t] of boolean;
  vld_read: array [idx_t] of boolean;
  vst_written: array [idx_t] of boolean;

  -- issue register
  iss_valid: boolean;
  iss_id: id_t;
  iss_st_cnt: cnt_t;

  -- commit responses, oldest first
  rsp_q: array [0..RQ-1] of rsp_t;
  rsp_n: rcnt_t;

  -- unit
  win: array [slot_t] of entry_t;
  win_n: wcnt_t;
  abort_seen: boolean;
  quiesced: boolean;
  discard: xcnt_t;
  b_orphans: 0..N;
  vld_done: cnt_t;
  vst_done: cnt_t;

  -- translation: requests at the TLB, then responses, each in order
  xreq_q: array [0..X-1] of id_t;
  xreq_n: xcnt_t;
  xrsp_q: array [0..X-1] of xrsp_t;
  xrsp_n: xcnt_t;

function is_vec(k: kind_t): boolean;
begin
  return k = VLD | k = VST | k = VOP;
end;

function is_mem(k: kind_t): boolean;
begin
  return k = VLD | k = VST;
end;

function older_count(k: kind_t; i: cnt_t): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for j: idx_t do
    if j < i & prog[j] = k then n := n + 1; endif;
  endfor;
  return n;
end;

-- only committed tags and the oldest uncommitted tag write
function may_write(s: slot_t): boolean;
begin
  if win[s].committed then return true; endif;
  for t: slot_t do
    if t < s & !win[t].committed then return false; endif;
  endfor;
  return true;
end;

function oldest_uncommitted(s: slot_t): boolean;
begin
  if win[s].committed then return false; endif;
  for t: slot_t do
    if t < s & !win[t].committed then return false; endif;
  endfor;
  return true;
end;

function trap_rsp_queued(): boolean;
begin
  for r: 0..RQ-1 do
    if r < rsp_n & rsp_q[r].status != COMMITTED then return true; endif;
  endfor;
  return false;
end;

procedure push_rsp(st: status_t; id: id_t);
begin
  assert rsp_n < RQ "response queue overflow";
  rsp_q[rsp_n].status := st;
  rsp_q[rsp_n].id := id;
  rsp_n := rsp_n + 1;
end;

procedure pop_rsp();
begin
  for r: 0..RQ-2 do
    if r + 1 < rsp_n then rsp_q[r] := rsp_q[r + 1]; endif;
  endfor;
  rsp_n := rsp_n - 1;
  undefine rsp_q[rsp_n];
end;

procedure remove_slot(s: slot_t);
begin
  for t: slot_t do
    if t >= s & t + 1 < win_n then win[t] := win[t + 1]; endif;
  endfor;
  win_n := win_n - 1;
  undefine win[win_n];
end;

-- flush slot s and every younger slot; their open translations are discarded by count
procedure flush_from(s: slot_t);
begin
  while win_n > s do
    if win[win_n - 1].xlat = XREQ then discard := discard + 1; endif;
    if prog[win[win_n - 1].id.idx] = VST & win[win_n - 1].mem = MWRITTEN & !win[win_n - 1].done then
      b_orphans := b_orphans + 1;
    endif;
    win_n := win_n - 1;
    undefine win[win_n];
  endwhile;
end;

procedure count_done(s: slot_t);
begin
  if prog[win[s].id.idx] = VLD then vld_done := vld_done + 1; endif;
  if prog[win[s].id.idx] = VST then vst_done := vst_done + 1; endif;
  win[s].counted := true;
end;

-- core: flush from trap point p, roll the sent counts back to the committed instructions
procedure take_trap(p: cnt_t);
begin
  for j: idx_t do
    if j >= p then
      sent[j] := false;
      undefine sent_epoch[j];
      responded[j] := false;
      sld_read[j] := false;
      vld_read[j] := false;
      vst_written[j] := false;
      vld_tag[j] := 0;
      vst_tag[j] := 0;
    endif;
  endfor;
  vld_sent := older_count(VLD, p);
  vst_sent := older_count(VST, p);
  dp := p;
  epoch := epoch + 1;
  trap_pending := false;
  trap_at := 0;
  iss_valid := false;
  undefine iss_id;
  iss_st_cnt := 0;
  abort_req := false;
end;

procedure reset_run();
begin
  epoch := 0;
  dp := 0;
  rp := 0;
  for j: idx_t do
    sent[j] := false;
    undefine sent_epoch[j];
    responded[j] := false;
    completed[j] := false;
    vld_tag[j] := 0;
    vst_tag[j] := 0;
    sld_read[j] := false;
    sst_drained[j] := false;
    vld_read[j] := false;
    vst_written[j] := false;
  endfor;
  vld_sent := 0;
  vst_sent := 0;
  st_drained := 0;
  trap_pending := false;
  trap_at := 0;
  abort_req := false;
  faults_left := 1;
  aborts_left := 1;
  iss_valid := false;
  undefine iss_id;
  iss_st_cnt := 0;
  undefine rsp_q;
  rsp_n := 0;
  undefine win;
  win_n := 0;
  abort_seen := false;
  quiesced := false;
  discard := 0;
  b_orphans := 0;
  vld_done := 0;
  vst_done := 0;
  undefine xreq_q;
  xreq_n := 0;
  undefine xrsp_q;
  xrsp_n := 0;
end;

ruleset k0: kind_t; k1: kind_t; k2: kind_t; k3: kind_t do
  startstate "program"
  begin
    prog[0] := k0;
    prog[1] := k1;
    prog[2] := k2;
    prog[3] := k3;
    reset_run();
  end;
endruleset;

-------------------------------------------------------------------------------
-- core

rule "core sends vector instruction"
  dp < N & is_vec(prog[dp]) & !iss_valid & !trap_pending & !abort_req &
  (SEND_PAST_LOADS | forall j: idx_t do (j < dp & prog[j] = SLD) -> sld_read[j] endforall)
==>
begin
  iss_valid := true;
  iss_id.idx := dp;
  iss_id.epoch := epoch;
  iss_st_cnt := older_count(SST, dp);
  sent[dp] := true;
  sent_epoch[dp] := epoch;
  if prog[dp] = VLD then vld_sent := vld_sent + 1; endif;
  if prog[dp] = VST then vst_sent := vst_sent + 1; endif;
  dp := dp + 1;
end;

rule "core dispatches scalar access"
  dp < N & !is_vec(prog[dp]) & !trap_pending & !abort_req
==>
begin
  vld_tag[dp] := vld_sent;
  vst_tag[dp] := vst_sent;
  dp := dp + 1;
end;

ruleset j: idx_t do
  rule "core scalar load reads"
    prog[j] = SLD & j < dp & !sld_read[j] & vst_done >= vst_tag[j]
  ==>
  begin
    for i: idx_t do
      if i < j & prog[i] = VST then
        assert vst_written[i] "scalar load passed an older vector store";
      endif;
    endfor;
    sld_read[j] := true;
  end;
endruleset;

rule "core retires"
  rp < dp &
  ((is_vec(prog[rp]) & responded[rp]) | prog[rp] = SST | (prog[rp] = SLD & sld_read[rp]))
==>
begin
  rp := rp + 1;
end;

ruleset j: idx_t do
  rule "core drains scalar store"
    prog[j] = SST & j < rp & !sst_drained[j] &
    (forall i: idx_t do (i < j & prog[i] = SST) -> sst_drained[i] endforall) &
    vld_done >= vld_tag[j] & vst_done >= vst_tag[j]
  ==>
  begin
    for i: idx_t do
      if i < j & prog[i] = VLD then
        assert vld_read[i] "scalar store drained before an older vector load read";
      endif;
      if i < j & prog[i] = VST then
        assert vst_written[i] "scalar store drained before an older vector store wrote";
      endif;
    endfor;
    sst_drained[j] := true;
    st_drained := st_drained + 1;
  end;
endruleset;

rule "core takes commit response"
  rsp_n > 0
==>
var r: rsp_t; expect: cnt_t;
begin
  r := rsp_q[0];
  pop_rsp();
  if trap_pending then
    error "response after a trap response";
  endif;
  expect := N;
  for i: idx_t do
    if sent[i] & !responded[i] & expect = N then expect := i; endif;
  endfor;
  if expect = N | r.id.idx != expect | r.id.epoch != epoch then
    error "response for an instruction that was not sent or was flushed";
  endif;
  if r.status = COMMITTED then
    responded[expect] := true;
  else
    -- younger sent instructions are dropped and the issue register withdrawn
    trap_pending := true;
    trap_at := expect;
    iss_valid := false;
    undefine iss_id;
    iss_st_cnt := 0;
  endif;
end;

rule "core takes trap"
  trap_pending & rp = trap_at & (!abort_req | quiesced)
==>
begin
  take_trap(trap_at);
end;

rule "core raises abort"
  aborts_left > 0 & !abort_req & !trap_pending
==>
begin
  abort_req := true;
  aborts_left := 0;
end;

rule "core takes interrupt"
  abort_req & quiesced & !trap_pending & rsp_n = 0 &
  forall i: idx_t do (i >= rp & sent[i]) -> !responded[i] endforall
==>
begin
  for i: idx_t do
    if sent[i] & !responded[i] then
      assert iss_valid & iss_id.idx = i "accepted instruction lost at quiesced";
    endif;
  endfor;
  take_trap(rp);
end;

rule "program finished"
  rp = N & !trap_pending & !abort_req & !abort_seen & !quiesced & discard = 0 & win_n = 0 & rsp_n = 0 & b_orphans = 0 &
  xreq_n = 0 & xrsp_n = 0 & (forall j: idx_t do prog[j] = SST -> sst_drained[j] endforall)
==>
begin
  assert vld_done = vld_sent & vst_done = vst_sent "done counts differ from sent counts";
  for j: idx_t do
    assert !is_vec(prog[j]) | completed[j] "committed instruction without a completion report";
  endfor;
  reset_run();
end;

-------------------------------------------------------------------------------
-- translation port (the core's TLB)

rule "tlb answers"
  xreq_n > 0 & xrsp_n < X
==>
begin
  xrsp_q[xrsp_n].id := xreq_q[0];
  xrsp_q[xrsp_n].fault := false;
  xrsp_n := xrsp_n + 1;
  for r: 0..X-2 do
    if r + 1 < xreq_n then xreq_q[r] := xreq_q[r + 1]; endif;
  endfor;
  xreq_n := xreq_n - 1;
  undefine xreq_q[xreq_n];
end;

rule "tlb answers with a page fault"
  xreq_n > 0 & xrsp_n < X & faults_left > 0
==>
begin
  xrsp_q[xrsp_n].id := xreq_q[0];
  xrsp_q[xrsp_n].fault := true;
  xrsp_n := xrsp_n + 1;
  faults_left := 0;
  for r: 0..X-2 do
    if r + 1 < xreq_n then xreq_q[r] := xreq_q[r + 1]; endif;
  endfor;
  xreq_n := xreq_n - 1;
  undefine xreq_q[xreq_n];
end;

-------------------------------------------------------------------------------
-- unit

rule "unit accepts issue"
  iss_valid & !abort_req & !abort_seen & !quiesced & win_n < W & !trap_rsp_queued()
==>
begin
  win[win_n].id := iss_id;
  win[win_n].st_cnt := iss_st_cnt;
  win[win_n].committed := false;
  win[win_n].xlat := XNONE;
  win[win_n].mem := MNONE;
  win[win_n].done := false;
  win[win_n].counted := false;
  win_n := win_n + 1;
  iss_valid := false;
  undefine iss_id;
  iss_st_cnt := 0;
end;

ruleset s: slot_t do
  rule "unit requests translation"
    s < win_n & is_mem(prog[win[s].id.idx]) & win[s].xlat = XNONE & !abort_req & !abort_seen &
    xreq_n + xrsp_n < X &
    forall t: slot_t do (t < s & is_mem(prog[win[t].id.idx])) -> win[t].xlat != XNONE endforall
  ==>
  begin
    xreq_q[xreq_n] := win[s].id;
    xreq_n := xreq_n + 1;
    win[s].xlat := XREQ;
  end;

  rule "unit commits"
    s < win_n & oldest_uncommitted(s) & rsp_n < RQ &
    (prog[win[s].id.idx] = VOP |
     (win[s].xlat = XOK & st_drained >= win[s].st_cnt))
  ==>
  begin
    win[s].committed := true;
    push_rsp(COMMITTED, win[s].id);
  end;

  rule "unit reports page fault"
    s < win_n & oldest_uncommitted(s) & rsp_n < RQ &
    win[s].xlat = XFAULT
  ==>
  begin
    push_rsp(EXCEPTION, win[s].id);
    flush_from(s);
  end;

  rule "unit load sends reads"
    s < win_n & prog[win[s].id.idx] = VLD & win[s].xlat = XOK & win[s].mem = MNONE &
    st_drained >= win[s].st_cnt
  ==>
  begin
    for j: idx_t do
      if j < win[s].id.idx & prog[j] = SST then
        assert sst_drained[j] "vector load read before an older scalar store drained";
      endif;
    endfor;
    win[s].mem := MSENT;
  end;

  rule "unit load receives last beat"
    s < win_n & win[s].mem = MSENT
  ==>
  begin
    win[s].mem := MREAD;
    vld_read[win[s].id.idx] := true;
    if COUNT_AT_LAST_BEAT then count_done(s); endif;
  end;

  rule "unit load writes registers"
    s < win_n & win[s].mem = MREAD & !win[s].done & may_write(s)
  ==>
  begin
    win[s].done := true;
  end;

  rule "unit store writes"
    s < win_n & prog[win[s].id.idx] = VST & win[s].xlat = XOK & win[s].mem = MNONE &
    st_drained >= win[s].st_cnt & may_write(s) &
    forall t: slot_t do (t < s & prog[win[t].id.idx] = VST) -> win[t].mem = MWRITTEN endforall
  ==>
  begin
    for j: idx_t do
      if j < win[s].id.idx & prog[j] = SST then
        assert sst_drained[j] "vector store wrote before an older scalar store drained";
      endif;
      if j < win[s].id.idx & prog[j] = SLD then
        assert sld_read[j] "vector store overwrote data an older scalar load had not read";
      endif;
    endfor;
    win[s].mem := MWRITTEN;
    vst_written[win[s].id.idx] := true;
  end;

  rule "unit arithmetic writes registers"
    s < win_n & prog[win[s].id.idx] = VOP & !win[s].done & may_write(s)
  ==>
  begin
    win[s].done := true;
  end;
endruleset;

-- B responses come back in order, the interrupted copies' first
rule "unit receives write response"
  b_orphans > 0 | exists s: slot_t do s < win_n & win[s].mem = MWRITTEN & !win[s].done endexists
==>
var found: boolean;
begin
  if b_orphans > 0 then
    b_orphans := b_orphans - 1;
  else
    found := false;
    for s: slot_t do
      if !found & s < win_n & win[s].mem = MWRITTEN & !win[s].done then
        win[s].done := true;
        if COUNT_AT_LAST_BEAT then count_done(s); endif;
        found := true;
      endif;
    endfor;
  endif;
end;

rule "unit takes translation response"
  xrsp_n > 0
==>
var r: xrsp_t; found: boolean;
begin
  r := xrsp_q[0];
  for q: 0..X-2 do
    if q + 1 < xrsp_n then xrsp_q[q] := xrsp_q[q + 1]; endif;
  endfor;
  xrsp_n := xrsp_n - 1;
  undefine xrsp_q[xrsp_n];
  if discard > 0 then
    discard := discard - 1;
  else
    found := false;
    for s: slot_t do
      if !found & s < win_n & win[s].xlat = XREQ then
        found := true;
        assert win[s].id.idx = r.id.idx & win[s].id.epoch = r.id.epoch "translation response matched to the wrong request";
        win[s].xlat := (r.fault ? XFAULT : XOK);
      endif;
    endfor;
    if !found then error "translation response with no request"; endif;
  endif;
end;

rule "unit reports completion"
  win_n > 0 & win[0].committed & win[0].done
==>
var i: idx_t;
begin
  i := win[0].id.idx;
  assert sent[i] & sent_epoch[i] = win[0].id.epoch "completion report for a flushed instruction";
  if !win[0].counted & !COUNT_AT_LAST_BEAT then count_done(0); endif;
  for j: idx_t do
    if j < i & is_vec(prog[j]) then
      assert completed[j] "completion report out of order";
    endif;
  endfor;
  assert !completed[i] "second completion report";
  completed[i] := true;
  remove_slot(0);
end;

rule "unit sees abort"
  abort_req & !abort_seen & rsp_n < RQ
==>
var first: wcnt_t;
begin
  abort_seen := true;
  first := win_n;
  for s: slot_t do
    if s < win_n & !win[s].committed & first = win_n then first := s; endif;
  endfor;
  if first < win_n then
    push_rsp(INTERRUPTED, win[first].id);
    flush_from(first);
  endif;
end;

rule "unit raises quiesced"
  abort_seen & !quiesced &
  forall s: slot_t do s < win_n -> (win[s].committed & (win[s].done | win[s].mem = MWRITTEN)) endforall
==>
begin
  quiesced := true;
end;

rule "unit resumes"
  quiesced & !abort_req
==>
begin
  quiesced := false;
  abort_seen := false;
end;

-------------------------------------------------------------------------------
-- properties

invariant "done counts never pass sent counts"
  vld_done <= vld_sent & vst_done <= vst_sent;

invariant "quiesced only when nothing can write"
  quiesced -> forall s: slot_t do s < win_n -> (win[s].committed & (win[s].done | win[s].mem = MWRITTEN)) endforall;

invariant "uncommitted work only without abort"
  abort_seen -> forall s: slot_t do s < win_n -> win[s].committed endforall;

cover "interrupted store with its write response outstanding"
  b_orphans > 0;

cover "stale translation responses being discarded"
  discard > 0;

cover "quiesced with a committed store waiting for its write response"
  quiesced & exists s: slot_t do s < win_n & win[s].mem = MWRITTEN & !win[s].done endexists;

cover "page fault trap pending"
  trap_pending & !abort_req;

cover "scalar load held by an older vector store"
  exists j: idx_t do prog[j] = SLD & j < dp & !sld_read[j] & vst_done < vst_tag[j] endexists;

cover "vector access held by an older scalar store"
  exists s: slot_t do s < win_n & win[s].xlat = XOK & st_drained < win[s].st_cnt endexists;
