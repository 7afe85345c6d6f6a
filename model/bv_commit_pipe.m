-- rumur model/bv_commit_pipe.m -o build/model/bv_commit_pipe.c && cc -O2 -mcx16 -o build/model/bv_commit_pipe build/model/bv_commit_pipe.c -lpthread
-- build/model/bv_commit_pipe -t 4
-- Leaves out: chaining beyond per-element write order on one register, more than one element
-- in flight per tag, vsetvl settings other than two fixed ones, and memory ordering (the
-- protocol model has it). One commit decision is made per cycle.

const
  N: 4;                        -- program length
  T: 3;                        -- commit window
  Q: 2;                        -- instruction queue
  E: 2;                        -- elements per register
  BUDGET: 3;                   -- commit budget in element writes
  KEEP_VL_ON_FOF: false;       -- committed vl not updated when a fault-only-first load trims vl
  KEEP_VSTART: false;          -- committed vstart not cleared by later commits
  NO_RELOAD: false;            -- flush leaves decode's vtype, vl and vxrm as they are
  QUEUE_KEPT_ON_ABORT: false;   -- abort with no uncommitted tag leaves the queue as it is

type
  idx_t: 0..N-1;
  cnt_t: 0..N;
  slot_t: 0..T-1;
  wcnt_t: 0..T;
  qcnt_t: 0..Q;
  el_t: 0..E;
  vl_t: 1..E;
  val_t: 0..7;
  kind_t: enum {SETA, SETB, VXRM1, ARITH, LOAD, FOF, LONG};
  state_t: enum {RUN, DONE, EXC, INTR};
  status_t: enum {COMMITTED, EXCEPTION, INTERRUPTED};

  uop_t: record
    idx: idx_t;
    vtype: 0..1;
    vl: vl_t;
    vxrm: 0..1;
    vstart: el_t;
    committed: boolean;
    translated: boolean;
    fault_el: el_t;           -- E: no fault
    next_el: el_t;
    end_el: el_t;             -- vl, or the trimmed vl of a fault-only-first load
    inflight: boolean;        -- element next_el announced, written next cycle
    state: state_t;
  end;

  arch_t: record
    vtype: 0..1;
    vl: vl_t;
    vxrm: 0..1;
    vrf: array [0..1] of array [0..E-1] of val_t;
  end;

var
  prog: array [idx_t] of kind_t;

  -- core
  pc: cnt_t;
  responded: cnt_t;
  trap: boolean;
  trap_at: idx_t;
  abort_req: boolean;
  aborts_left: 0..1;
  faults_left: 0..1;

  -- commit response register
  rsp_valid: boolean;
  rsp_status: status_t;
  rsp_idx: idx_t;
  rsp_vstart: el_t;

  -- instruction queue and decode
  iq: array [0..Q-1] of idx_t;
  iq_n: qcnt_t;
  d_vtype: 0..1;
  d_vl: vl_t;
  d_vxrm: 0..1;
  d_vstart: el_t;
  fof_stall: boolean;

  -- commit window and committed state
  win: array [slot_t] of uop_t;
  win_n: wcnt_t;
  c_vtype: 0..1;
  c_vl: vl_t;
  c_vxrm: 0..1;
  c_vstart: el_t;
  abort_seen: boolean;
  quiesced: boolean;

  vrf: array [0..1] of array [0..E-1] of val_t;

function has_elems(k: kind_t): boolean;
begin
  return k = ARITH | k = LOAD | k = FOF | k = LONG;
end;

function is_mem(k: kind_t): boolean;
begin
  return k = LOAD | k = FOF;
end;

function kind(s: slot_t): kind_t;
begin
  return prog[win[s].idx];
end;

function oldest_uncommitted(): wcnt_t;
begin
  for s: slot_t do
    if s < win_n & !win[s].committed then return s; endif;
  endfor;
  return win_n;
end;

function may_write(s: slot_t): boolean;
begin
  return win[s].committed | oldest_uncommitted() = s;
end;

-- scoreboard: an older tag on the same register still to write at or below element e
function older_pending(s: slot_t; e: el_t): boolean;
begin
  for t: slot_t do
    if t < s & win[t].idx % 2 = win[s].idx % 2 & has_elems(kind(t)) & win[t].state = RUN &
       win[t].next_el <= e then
      return true;
    endif;
  endfor;
  return false;
end;

function remaining(s: slot_t): el_t;
begin
  return win[s].end_el - win[s].next_el;
end;

function committed_work(): 0..T * E;
var w: 0..T * E;
begin
  w := 0;
  for s: slot_t do
    if s < win_n & win[s].committed then w := w + remaining(s); endif;
  endfor;
  return w;
end;

function elem_value(i: idx_t; old: val_t; vtype: 0..1; vxrm: 0..1): val_t;
begin
  if prog[i] = LOAD | prog[i] = FOF then
    return (i + 4 * vtype + 1) % 8;
  endif;
  return (old + 1 + 2 * vxrm + 4 * vtype) % 8;
end;

-- the unbroken run, one instruction after another
function reference(): arch_t;
var a: arch_t; last: el_t;
begin
  a.vtype := 0;
  a.vl := E;
  a.vxrm := 0;
  for r: 0..1 do
    for e: 0..E-1 do a.vrf[r][e] := 0; endfor;
  endfor;
  for i: idx_t do
    switch prog[i]
      case SETA: a.vtype := 0; a.vl := E;
      case SETB: a.vtype := 1; a.vl := 1;
      case VXRM1: a.vxrm := 1;
    else
      last := a.vl;
      if prog[i] = FOF & a.vl > 1 then last := 1; endif;
      for e: 0..E-1 do
        if e < last then
          a.vrf[i % 2][e] := elem_value(i, a.vrf[i % 2][e], a.vtype, a.vxrm);
        endif;
      endfor;
      if prog[i] = FOF then a.vl := last; endif;
    endswitch;
  endfor;
  return a;
end;

procedure remove_head();
begin
  for s: slot_t do
    if s + 1 < win_n then win[s] := win[s + 1]; endif;
  endfor;
  win_n := win_n - 1;
  undefine win[win_n];
end;

procedure flush_after(s: slot_t);
begin
  while win_n > s + 1 do
    assert !win[win_n - 1].inflight "killed tag had a write in flight";
    win_n := win_n - 1;
    undefine win[win_n];
  endwhile;
  undefine iq;
  iq_n := 0;
end;

procedure restart();
begin
  pc := 0;
  responded := 0;
  trap := false;
  trap_at := 0;
  abort_req := false;
  aborts_left := 1;
  faults_left := 1;
  rsp_valid := false;
  undefine rsp_status;
  undefine rsp_idx;
  undefine rsp_vstart;
  undefine iq;
  iq_n := 0;
  d_vtype := 0;
  d_vl := E;
  d_vxrm := 0;
  d_vstart := 0;
  fof_stall := false;
  undefine win;
  win_n := 0;
  c_vtype := 0;
  c_vl := E;
  c_vxrm := 0;
  c_vstart := 0;
  abort_seen := false;
  quiesced := false;
  for r: 0..1 do
    for e: 0..E-1 do vrf[r][e] := 0; endfor;
  endfor;
end;

ruleset k0: kind_t; k1: kind_t; k2: kind_t; k3: kind_t do
  startstate "program"
  begin
    prog[0] := k0;
    prog[1] := k1;
    prog[2] := k2;
    prog[3] := k3;
    restart();
  end;
endruleset;

-- One clock cycle. go[s]: the unit of slot s makes progress; fe: fault element offered to a
-- translation (E: none); ab: the core raises abort_req.
ruleset g0: boolean; g1: boolean; g2: boolean; fe: el_t; ab: boolean do
  rule "cycle"
    !(pc = N & responded = N & win_n = 0 & !abort_req & !rsp_valid) &
    (g0 -> win_n > 0) & (g1 -> win_n > 1) & (g2 -> win_n > 2) &
    (ab -> aborts_left > 0 & !abort_req & !trap) &
    (fe < E -> faults_left > 0 &
               exists s: slot_t do s < win_n & is_mem(kind(s)) & !win[s].translated endexists)
  ==>
  var
    go: array [slot_t] of boolean;
    o: wcnt_t;
    flush: boolean;
    rsp_next: boolean;
    translated_one: boolean;
  begin
    go[0] := g0;
    go[1] := g1;
    go[2] := g2;
    flush := false;
    rsp_next := false;
    translated_one := false;
    o := oldest_uncommitted();

    -- core takes last cycle's response
    if rsp_valid then
      assert !trap "response after a trap response";
      assert rsp_idx = responded & responded < pc "response out of program order";
      if rsp_status = COMMITTED then
        responded := responded + 1;
      else
        trap := true;
        trap_at := rsp_idx;
      endif;
      rsp_valid := false;
    endif;

    -- units: write announced elements, announce the next, translate, report
    for s: slot_t do
      if s < win_n & go[s] & has_elems(kind(s)) & win[s].state = RUN then
        if win[s].inflight then
          assert may_write(s) "register write without permission";
          assert win[s].next_el < win[s].fault_el "register write at or past the faulting element";
          vrf[win[s].idx % 2][win[s].next_el] :=
            elem_value(win[s].idx, vrf[win[s].idx % 2][win[s].next_el], win[s].vtype, win[s].vxrm);
          win[s].next_el := win[s].next_el + 1;
          win[s].inflight := false;
        elsif is_mem(kind(s)) & !win[s].translated then
          if !translated_one then
            translated_one := true;
            win[s].translated := true;
            if kind(s) = LOAD & fe < E & fe >= win[s].vstart & faults_left > 0 then
              win[s].fault_el := fe;
              faults_left := 0;
            elsif kind(s) = FOF & fe = 0 & win[s].vstart = 0 & faults_left > 0 then
              win[s].fault_el := 0;
              faults_left := 0;
            elsif kind(s) = FOF then
              -- element 1 always faults: vl is trimmed, decode goes on with it
              if win[s].vl > 1 then win[s].end_el := 1; endif;
              fof_stall := false;
              d_vl := win[s].end_el;
            endif;
          endif;
        elsif win[s].next_el >= win[s].end_el then
          win[s].state := DONE;
        elsif win[s].next_el >= win[s].fault_el then
          win[s].state := EXC;
        elsif abort_seen & !win[s].committed then
          win[s].state := INTR;
        elsif may_write(s) & !older_pending(s, win[s].next_el) then
          win[s].inflight := true;
        endif;
      endif;
    endfor;

    -- commit stage: one decision a cycle, from the reports registered last cycle
    if o < win_n then
      if win[o].state = EXC then
        rsp_next := true;
        rsp_status := EXCEPTION;
        rsp_vstart := win[o].fault_el;
      elsif win[o].state = DONE then
        rsp_next := true;
        rsp_status := COMMITTED;
      elsif abort_seen then
        if win[o].state = INTR | !has_elems(kind(o)) then
          rsp_next := true;
          rsp_status := INTERRUPTED;
          rsp_vstart := (has_elems(kind(o)) ? win[o].next_el : c_vstart);
        endif;
      else
        switch kind(o)
          case SETA, SETB, VXRM1:
            rsp_next := true;
          case ARITH:
            rsp_next := committed_work() + remaining(o) <= BUDGET;
          case LOAD, FOF:
            rsp_next := win[o].translated & win[o].fault_el >= win[o].end_el &
                        committed_work() + remaining(o) <= BUDGET;
          case LONG:
            rsp_next := false;
        endswitch;
        if rsp_next then rsp_status := COMMITTED; endif;
      endif;
      if rsp_next then
        rsp_valid := true;
        rsp_idx := win[o].idx;
        if rsp_status = COMMITTED then
          win[o].committed := true;
          switch kind(o)
            case SETA: c_vtype := 0; c_vl := E;
            case SETB: c_vtype := 1; c_vl := 1;
            case VXRM1: c_vxrm := 1;
            case FOF: if !KEEP_VL_ON_FOF then c_vl := win[o].end_el; endif;
          else
          endswitch;
          if !KEEP_VSTART then c_vstart := 0; endif;
          undefine rsp_vstart;
        else
          c_vstart := rsp_vstart;
          flush := true;
          flush_after(o);
          win_n := win_n - 1;
          undefine win[win_n];
        endif;
      endif;
    elsif abort_seen & iq_n > 0 & !QUEUE_KEPT_ON_ABORT then
      -- no uncommitted tag: the queue is flushed with no response and the core re-sends it
      flush := true;
      undefine iq;
      iq_n := 0;
    endif;

    -- retire committed and finished tags in order
    if win_n > 0 then
      if win[0].committed & (!has_elems(prog[win[0].idx]) | win[0].state = DONE) then
        remove_head();
      endif;
    endif;

    -- decode: reload from the committed state on a flush, else dispatch the queue head
    if flush then
      if !NO_RELOAD then
        d_vtype := c_vtype;
        d_vl := c_vl;
        d_vxrm := c_vxrm;
      endif;
      d_vstart := c_vstart;
      fof_stall := false;
    elsif iq_n > 0 & win_n < T & !fof_stall & !abort_seen then
      win[win_n].idx := iq[0];
      win[win_n].vtype := d_vtype;
      win[win_n].vl := d_vl;
      win[win_n].vxrm := d_vxrm;
      win[win_n].vstart := d_vstart;
      win[win_n].committed := false;
      win[win_n].translated := false;
      win[win_n].fault_el := E;
      win[win_n].next_el := d_vstart;
      win[win_n].end_el := d_vl;
      win[win_n].inflight := false;
      win[win_n].state := RUN;
      if d_vstart >= d_vl then win[win_n].next_el := d_vl; endif;
      switch prog[iq[0]]
        case SETA: d_vtype := 0; d_vl := E;
        case SETB: d_vtype := 1; d_vl := 1;
        case VXRM1: d_vxrm := 1;
        case FOF: fof_stall := true;
      else
      endswitch;
      d_vstart := 0;
      win_n := win_n + 1;
      for q: 0..Q-2 do
        if q + 1 < iq_n then iq[q] := iq[q + 1]; endif;
      endfor;
      iq_n := iq_n - 1;
      undefine iq[iq_n];
    endif;

    -- issue port: closed while flushing, aborting or with a trap response outstanding
    if pc < N & !trap & !abort_req & !flush & !abort_seen & !quiesced & iq_n < Q &
       !(rsp_valid & rsp_status != COMMITTED) then
      iq[iq_n] := pc;
      iq_n := iq_n + 1;
      pc := pc + 1;
    endif;

    -- abort and quiesce
    if quiesced & !abort_req then
      quiesced := false;
      abort_seen := false;
    elsif abort_seen & !quiesced & oldest_uncommitted() = win_n & !rsp_valid & iq_n = 0 &
          forall s: slot_t do s < win_n -> !win[s].inflight & win[s].state = DONE endforall then
      quiesced := true;
    endif;
    abort_seen := abort_seen | (abort_req & !quiesced);
    if ab & aborts_left > 0 & !abort_req & !trap then
      abort_req := true;
      aborts_left := 0;
    endif;

    -- core takes the trap: exceptions at once, interrupts at quiesced
    if trap & (!abort_req | quiesced) then
      pc := trap_at;
      responded := trap_at;
      trap := false;
      abort_req := false;
    elsif abort_req & quiesced & !trap & !rsp_valid then
      -- re-send every instruction that had no response
      pc := responded;
      abort_req := false;
    endif;
  end;
endruleset;

rule "program finished"
  pc = N & responded = N & win_n = 0 & !abort_req & !rsp_valid
==>
var a: arch_t;
begin
  a := reference();
  assert c_vtype = a.vtype & c_vl = a.vl & c_vxrm = a.vxrm & c_vstart = 0 "committed CSRs differ from the unbroken run";
  for r: 0..1 do
    for e: 0..E-1 do
      assert vrf[r][e] = a.vrf[r][e] "registers differ from the unbroken run";
    endfor;
  endfor;
  restart();
end;

invariant "quiesced only when nothing can write"
  quiesced -> forall s: slot_t do s < win_n -> (win[s].committed & !win[s].inflight) endforall;

invariant "decode matches committed state when the window and queue are empty"
  (win_n = 0 & iq_n = 0 & !fof_stall & !rsp_valid & !trap) ->
  (d_vtype = c_vtype & d_vl = c_vl & d_vxrm = c_vxrm);

cover "flush restores a nonzero vstart"
  d_vstart > 0;

cover "trimmed fault-only-first load committed"
  exists s: slot_t do s < win_n & prog[win[s].idx] = FOF & win[s].committed & win[s].end_el < win[s].vl endexists;

cover "exception after a partial write"
  rsp_valid & rsp_status = EXCEPTION & rsp_vstart > 0;

cover "interrupt in mid-instruction"
  rsp_valid & rsp_status = INTERRUPTED & rsp_vstart > 0;

cover "commit held by the budget"
  exists s: slot_t do s < win_n & !win[s].committed & oldest_uncommitted() = s & prog[win[s].idx] = ARITH &
    committed_work() + remaining(s) > BUDGET endexists;

cover "decode runs ahead of the committed vtype"
  d_vtype != c_vtype;
