-- Scheduler issue pipeline of one context, one rule per clock cycle

const
  NINSTR: 8;
  END_IDX: 8;
  QDEPTH: 2;
  ODEPTH: 2;
  CMAX: 15;
  SQUASHES: 2;

type
  idx_t: 0..END_IDX;
  pc_t: 0..END_IDX+1;
  ins_t: 0..NINSTR-1;
  ep_t: 0..1;
  que_t: enum { LD, CMP, ST };
  cnt_t: 0..CMAX;
  slot_t: 0..1;
  st_t: enum { S_IDLE, S_RUN, S_DRAIN, S_DONE };

  out_entry_t: record
    ins: ins_t;
    ep: ep_t;
  end;

  fifo_t: record
    n: 0..QDEPTH;
    e: array [slot_t] of ins_t;
  end;

  out_fifo_t: record
    n: 0..ODEPTH;
    e: array [slot_t] of out_entry_t;
  end;

var
  st: st_t;
  ep: ep_t;
  pc: pc_t;
  fd: idx_t;
  dq: idx_t;
  q: array [que_t] of fifo_t;
  out: array [que_t] of out_fifo_t;
  cnt: array [que_t] of array [que_t] of cnt_t;
  sq_pend: boolean;
  squashes: 0..SQUASHES;
  -- checks only
  issued: array [ins_t] of boolean;
  done: array [ins_t] of boolean;
  first: boolean;

-- program 0 LD, 1 LD, 2 CMP, 3 CMP, 4 ST, 5 ST, 6 LD, 7 CMP, 8 END
function queue_of(i: ins_t): que_t;
begin
  switch i
  case 0, 1, 6: return LD;
  case 2, 3, 7: return CMP;
  else return ST;
  end;
end;

function waits(i: ins_t; p: que_t): boolean;
begin
  switch i
  case 2, 3, 7: return p = LD;
  case 4, 5: return p = CMP;
  case 6: return p = ST;
  else return false;
  end;
end;

function signals(i: ins_t; c: que_t): boolean;
begin
  switch i
  case 0, 1, 6: return c = CMP;
  case 2, 3: return c = ST;
  case 4: return c = LD;
  else return false;
  end;
end;

-- counter value implied by what the current epoch issued and completed
function expected(p: que_t; c: que_t): 0..NINSTR;
var n: 0..NINSTR;
begin
  n := 0;
  for i: ins_t do
    if done[i] & queue_of(i) = p & signals(i, c) then n := n + 1; end;
  end;
  for i: ins_t do
    if issued[i] & queue_of(i) = c & waits(i, p) then n := n - 1; end;
  end;
  return n;
end;

procedure fifo_clear(var f: fifo_t);
begin
  f.n := 0;
  undefine f.e;
end;

procedure ghost_clear();
begin
  for i: ins_t do
    issued[i] := false;
    done[i] := false;
  end;
end;

procedure init();
begin
  st := S_IDLE;
  ep := 0;
  undefine pc;
  undefine fd;
  undefine dq;
  for k: que_t do
    fifo_clear(q[k]);
    out[k].n := 0;
    undefine out[k].e;
    for c: que_t do cnt[k][c] := 0; end;
  end;
  sq_pend := false;
  squashes := SQUASHES;
  ghost_clear();
  first := false;
end;

function pipe_empty(): boolean;
begin
  return forall k: que_t do q[k].n = 0 & out[k].n = 0 end;
end;

-- outstanding work still tagged with epoch e
function ep_in_flight(e: ep_t): boolean;
begin
  return exists k: que_t do
           (out[k].n >= 1 & out[k].e[0].ep = e) | (out[k].n = 2 & out[k].e[1].ep = e)
         end;
end;

startstate "reset"
begin
  init();
end;

rule "run complete, restart" st = S_DONE & (forall k: que_t do out[k].n = 0 end) ==>
begin
  init();
end;

ruleset ctl: boolean; stall: boolean; cpl_ld: boolean; cpl_cmp: boolean; cpl_st: boolean do
  rule "clock"
    !(st = S_DONE & (forall k: que_t do out[k].n = 0 end))
  ==>
  var
    cpl: array [que_t] of boolean;
    inc: array [que_t] of array [que_t] of 0..1;
    dec: array [que_t] of array [que_t] of 0..1;
    pop: array [que_t] of boolean;
    held: array [que_t] of 0..ODEPTH;
    head: out_entry_t;
    i: ins_t;
    ok: boolean;
    sq: boolean;
    fd_move: boolean;
    dq_move: boolean;
    retire: boolean;
    n: 0..CMAX+1;
  begin
    cpl[LD] := cpl_ld;
    cpl[CMP] := cpl_cmp;
    cpl[ST] := cpl_st;
    for p: que_t do
      pop[p] := false;
      for c: que_t do
        inc[p][c] := 0;
        dec[p][c] := 0;
      end;
    end;

    -- Hold the squash while a bump could alias an outstanding epoch.
    sq := st = S_RUN & (sq_pend | (ctl & squashes > 0)) & !ep_in_flight(1 - ep);
    if st = S_RUN & ctl & squashes > 0 & !sq_pend then
      squashes := squashes - 1;
      sq_pend := true;
    end;

    -- completion posting, oldest first per queue
    for k: que_t do
      held[k] := out[k].n;
      if cpl[k] & out[k].n > 0 then
        head := out[k].e[0];
        if head.ep = ep & st = S_RUN then
          assert issued[head.ins] & !done[head.ins] "completion duplicated";
          done[head.ins] := true;
          for c: que_t do
            if signals(head.ins, c) then inc[k][c] := 1; end;
          end;
        elsif k != LD then
          -- Old work is dropped here, but its CMP result or ST data has landed.
          assert !first "discarded write lands after restart issue";
        end;
        if out[k].n = 2 then
          out[k].e[0] := out[k].e[1];
          undefine out[k].e[1];
        else
          undefine out[k].e;
        end;
        out[k].n := out[k].n - 1;
      end;
    end;

    -- issue from registered queue heads, counters and fill levels
    -- An issue in the squash cycle still goes out with the old epoch and is drained.
    if st = S_RUN & !stall then
      for k: que_t do
        if q[k].n > 0 then
          i := q[k].e[0];
          ok := k = CMP ? held[k] = 0 : held[k] < ODEPTH;
          for p: que_t do
            if waits(i, p) & cnt[p][k] = 0 then ok := false; end;
          end;
          if ok then
            for p: que_t do
              if waits(i, p) then dec[p][k] := 1; end;
            end;
            pop[k] := true;
            issued[i] := true;
            first := true;
            out[k].e[out[k].n].ins := i;
            out[k].e[out[k].n].ep := ep;
            out[k].n := out[k].n + 1;
          end;
        end;
      end;
    end;

    -- counters: one decrement and one increment per counter and cycle
    for p: que_t do
      for c: que_t do
        n := cnt[p][c] + inc[p][c];
        assert n >= dec[p][c] "counter negative";
        assert n - dec[p][c] <= CMAX "counter overflow";
        cnt[p][c] := n - dec[p][c];
      end;
    end;

    -- END waits in the D/Q register for an empty context
    retire := st = S_RUN & !sq & !isundefined(dq) & dq = END_IDX
              & (forall k: que_t do q[k].n = 0 & out[k].n = 0 end)
              & (forall p: que_t do forall c: que_t do cnt[p][c] = 0 end end);

    -- queue write from the D/Q register, against the registered fill level
    dq_move := false;
    if st = S_RUN & !isundefined(dq) & dq != END_IDX then
      if q[queue_of(dq)].n < QDEPTH then dq_move := true; end;
    end;

    -- queue pops, then the write
    for k: que_t do
      if pop[k] then
        if q[k].n = 2 then
          q[k].e[0] := q[k].e[1];
          undefine q[k].e[1];
        else
          undefine q[k].e;
        end;
        q[k].n := q[k].n - 1;
      end;
    end;
    if dq_move then
      q[queue_of(dq)].e[q[queue_of(dq)].n] := dq;
      q[queue_of(dq)].n := q[queue_of(dq)].n + 1;
      undefine dq;
    end;

    -- decode and fetch advance when the next register frees
    fd_move := st = S_RUN & !isundefined(fd) & isundefined(dq);
    if fd_move then
      dq := fd;
      undefine fd;
    end;
    if st = S_RUN & pc <= END_IDX & isundefined(fd) then
      fd := pc;
      pc := pc + 1;
    end;

    if retire then
      for k: que_t do assert forall c: que_t do cnt[k][c] = 0 end "counter not zero at END"; end;
      assert forall j: ins_t do done[j] end "completion lost";
      st := S_DONE;
      undefine pc;
      undefine fd;
      undefine dq;
    end;

    -- squash: flush every unissued stage, bump the epoch
    if sq then
      sq_pend := false;
      undefine pc;
      undefine fd;
      undefine dq;
      for k: que_t do fifo_clear(q[k]); end;
      ep := 1 - ep;
      first := false;
      ghost_clear();
      st := S_DRAIN;
    elsif st = S_DRAIN & out[CMP].n = 0 & out[ST].n = 0 then
      -- squash done, counters cleared
      for p: que_t do
        for c: que_t do cnt[p][c] := 0; end;
      end;
      st := S_IDLE;
    elsif st = S_IDLE & ctl then
      -- launch
      assert forall p: que_t do forall c: que_t do cnt[p][c] = 0 end end "counters not clear at launch";
      st := S_RUN;
      pc := 0;
      ghost_clear();
    end;
  end;
end;

invariant "counters in step"
  st = S_RUN -> forall p: que_t do forall c: que_t do cnt[p][c] = expected(p, c) end end;

invariant "counters clear while idle"
  st = S_IDLE -> forall p: que_t do forall c: que_t do cnt[p][c] = 0 end end;

liveness "END or launch reachable"
  st = S_DONE | (st = S_RUN & pc = 0);
