-- Squash protocol: scheduler, shared engine, DMA, fault unit and speculation controller

const
  TGT: 0;
  DRF: 1;
  CMAX: 15;
  NTRK: 2;
  NWB: 2;
  PBURSTS: 2;
  STEPS: 2;
  SQUASHES: 2;
  ERRORS: 1;
  RETRIES: 1;

type
  ctx_t: 0..1;
  ep_t: 0..1;
  bank_t: 0..1;
  pc_t: 0..3;
  cnt_t: 0..CMAX;
  trk_t: 0..NTRK-1;
  wb_t: 0..NWB-1;
  que_t: enum { LD, CMP, ST };
  ist_t: enum { Q_NONE, Q_WAIT, Q_ISSUED, Q_DONE };
  sch_st_t: enum { S_IDLE, S_RUN, S_DRAIN };
  ctl_st_t: enum { C_IDLE, C_RUN, C_SQ, C_HIST, C_PARK };
  cmd_t: enum { K_NONE, K_LAUNCH, K_SQUASH };
  smsg_t: enum { M_NONE, M_END, M_SQDONE };
  emsg_t: enum { E_NONE, E_DONE, E_IDLE };
  dmsg_t: enum { D_NONE, D_LDDONE, D_STDONE, D_DRAINED };
  hresp_t: enum { H_NONE, H_OKAY, H_ERR };
  load_t: enum { L_NONE, L_LOADING, L_READY, L_FAILED };
  kind_t: enum { T_DATA, T_PROG };

  sched_t: record
    st: sch_st_t;
    ep: ep_t;
    pc: pc_t;
    q: array [que_t] of ist_t;
    ld_cmp: cnt_t;
    cmp_st: cnt_t;
    eng_ok: boolean;
    dma_ok: boolean;
    fault: boolean;
    bank: bank_t;
    -- checks only
    first: boolean;
    rd_land: boolean;
    wr_land: boolean;
  end;

  cmd_msg_t: record
    kind: cmd_t;
    ep: ep_t;
  end;

  sched_msg_t: record
    kind: smsg_t;
    fault: boolean;
  end;

  eng_msg_t: record
    kind: emsg_t;
    ep: ep_t;
  end;

  dma_msg_t: record
    kind: dmsg_t;
    ep: ep_t;
  end;

  trk_entry_t: record
    used: boolean;
    kind: kind_t;
    ctx: ctx_t;
    ep: ep_t;
  end;

  wb_entry_t: record
    used: boolean;
    hist: boolean;
    ctx: ctx_t;
    ep: ep_t;
    sent: boolean;
  end;

  engine_t: record
    busy: boolean;
    ctx: ctx_t;
    ep: ep_t;
    abort: boolean;
  end;

  load_state_t: record
    st: load_t;
    left: 0..PBURSTS;
    out: 0..PBURSTS;
    err: boolean;
    done_once: boolean;
  end;

var
  sch: array [ctx_t] of sched_t;
  ctl: array [ctx_t] of ctl_st_t;
  steps: array [ctx_t] of 0..STEPS;
  retries: array [ctx_t] of 0..RETRIES;
  squashes: 0..SQUASHES;
  errs: 0..ERRORS;

  -- links
  cmd: array [ctx_t] of cmd_msg_t;
  abq: array [ctx_t] of ep_t;
  smsg: array [ctx_t] of sched_msg_t;
  emsg: array [ctx_t] of eng_msg_t;
  dmsg: array [ctx_t] of dma_msg_t;
  err: array [ctx_t] of ep_t;
  eabort: array [ctx_t] of boolean;
  dabort: array [ctx_t] of boolean;
  hresp: hresp_t;

  -- engine
  eng: engine_t;
  rr: ctx_t;

  -- DMA
  rdq: array [ctx_t] of ep_t;
  wrq: array [ctx_t] of ep_t;
  hq: boolean;
  trk: array [trk_t] of trk_entry_t;
  wb: array [wb_t] of wb_entry_t;
  drain: array [ctx_t] of boolean;
  load: load_state_t;
  bank_valid: array [bank_t] of boolean;

-- queries and clears

function cmp_ready(c: ctx_t): boolean;
begin
  return sch[c].st = S_RUN & sch[c].q[CMP] = Q_WAIT & sch[c].ld_cmp > 0;
end;

function writes_out(c: ctx_t): boolean;
begin
  return exists j: wb_t do wb[j].used & !wb[j].hist & wb[j].ctx = c end;
end;

-- an epoch still carried by an outstanding read or error of the context
function ep_in_flight(c: ctx_t; e: ep_t): boolean;
begin
  return (exists i: trk_t do
            trk[i].used & trk[i].kind = T_DATA & trk[i].ctx = c & trk[i].ep = e
          end)
         | (!isundefined(err[c]) & err[c] = e);
end;

procedure clear_trk(i: trk_t);
begin
  trk[i].used := false;
  undefine trk[i].kind;
  undefine trk[i].ctx;
  undefine trk[i].ep;
end;

procedure clear_wb(j: wb_t);
begin
  wb[j].used := false;
  undefine wb[j].hist;
  undefine wb[j].ctx;
  undefine wb[j].ep;
  undefine wb[j].sent;
end;

procedure sched_idle(c: ctx_t);
begin
  sch[c].st := S_IDLE;
  undefine sch[c].pc;
  for k: que_t do sch[c].q[k] := Q_NONE; end;
  sch[c].ld_cmp := 0;
  sch[c].cmp_st := 0;
  undefine sch[c].eng_ok;
  undefine sch[c].dma_ok;
  undefine sch[c].fault;
  undefine sch[c].rd_land;
  undefine sch[c].wr_land;
end;

procedure init();
begin
  for c: ctx_t do
    sched_idle(c);
    sch[c].ep := 0;
    sch[c].bank := 0;
    sch[c].first := false;
    ctl[c] := C_IDLE;
    steps[c] := STEPS;
    retries[c] := RETRIES;
    cmd[c].kind := K_NONE;
    undefine cmd[c].ep;
    undefine abq[c];
    smsg[c].kind := M_NONE;
    undefine smsg[c].fault;
    emsg[c].kind := E_NONE;
    undefine emsg[c].ep;
    dmsg[c].kind := D_NONE;
    undefine dmsg[c].ep;
    undefine err[c];
    eabort[c] := false;
    dabort[c] := false;
    undefine rdq[c];
    undefine wrq[c];
    drain[c] := false;
  end;
  squashes := SQUASHES;
  errs := ERRORS;
  hresp := H_NONE;
  eng.busy := false;
  undefine eng.ctx;
  undefine eng.ep;
  undefine eng.abort;
  rr := 0;
  hq := false;
  for i: trk_t do clear_trk(i); end;
  for j: wb_t do clear_wb(j); end;
  load.st := L_NONE;
  undefine load.left;
  undefine load.out;
  undefine load.err;
  load.done_once := false;
  bank_valid[0] := true;
  bank_valid[1] := false;
end;

function run_done(): boolean;
begin
  return (forall c: ctx_t do
            (ctl[c] = C_PARK | (ctl[c] = C_IDLE & steps[c] = 0))
            & sch[c].st = S_IDLE
            & cmd[c].kind = K_NONE & isundefined(abq[c])
            & smsg[c].kind = M_NONE & emsg[c].kind = E_NONE & dmsg[c].kind = D_NONE
            & isundefined(err[c]) & !eabort[c] & !dabort[c] & !drain[c]
            & isundefined(rdq[c]) & isundefined(wrq[c])
          end)
         & (forall i: trk_t do !trk[i].used end)
         & (forall j: wb_t do !wb[j].used end)
         & !eng.busy & !hq & hresp = H_NONE & load.st != L_LOADING;
end;

startstate "reset"
begin
  init();
end;

rule "run complete, restart" run_done() ==>
begin
  init();
end;

-------------------------------------------------------------------------------
-- speculation controller

ruleset c: ctx_t do
  rule "ctl launch"
    ctl[c] = C_IDLE & steps[c] > 0 & cmd[c].kind = K_NONE
  ==>
  begin
    cmd[c].kind := K_LAUNCH;
    undefine cmd[c].ep;
    ctl[c] := C_RUN;
  end;

  rule "ctl takes scheduler message"
    smsg[c].kind != M_NONE
  ==>
  begin
    switch smsg[c].kind
    case M_END:
      switch ctl[c]
      case C_RUN:
        if c = TGT then
          assert !hq "second token-history write";
          hq := true;
          ctl[c] := C_HIST;
        else
          steps[c] := steps[c] - 1;
          ctl[c] := C_IDLE;
        end;
      case C_SQ:
        -- step retired before the squash, rerun it
        ctl[c] := C_IDLE;
      else
        error "END in unexpected controller state";
      end;
    case M_SQDONE:
      switch ctl[c]
      case C_SQ:
        ctl[c] := C_IDLE;
      case C_RUN:
        assert smsg[c].fault "squash done without squash or fault";
        if retries[c] > 0 then
          retries[c] := retries[c] - 1;
          ctl[c] := C_IDLE;
        else
          ctl[c] := C_PARK;
        end;
      else
        error "squash done in unexpected controller state";
      end;
    end;
    smsg[c].kind := M_NONE;
    undefine smsg[c].fault;
  end;
end;

ruleset reject: boolean do
  rule "ctl takes token-history response"
    hresp != H_NONE
  ==>
  begin
    assert ctl[TGT] = C_HIST "token-history response not expected";
    if hresp = H_OKAY then
      -- commit
      assert !writes_out(TGT) & isundefined(wrq[TGT]) "commit with a step write outstanding";
      steps[TGT] := steps[TGT] - 1;
      if reject & squashes > 0 & ctl[DRF] = C_RUN & cmd[DRF].kind = K_NONE then
        squashes := squashes - 1;
        cmd[DRF].kind := K_SQUASH;
        cmd[DRF].ep := sch[DRF].ep;
        ctl[DRF] := C_SQ;
      end;
    end;
    -- a failed history write reruns the step from the previous commit
    ctl[TGT] := C_IDLE;
    hresp := H_NONE;
  end;
end;

-------------------------------------------------------------------------------
-- host program load into the draft's idle bank

rule "host starts program load"
  load.st = L_NONE & !load.done_once
==>
begin
  load.st := L_LOADING;
  load.left := PBURSTS;
  load.out := PBURSTS;
  load.err := false;
  load.done_once := true;
  bank_valid[1 - sch[DRF].bank] := false;
end;

-------------------------------------------------------------------------------
-- scheduler

ruleset c: ctx_t do
  rule "sched takes launch"
    cmd[c].kind = K_LAUNCH
  ==>
  begin
    assert sch[c].st = S_IDLE "launch while context busy";
    assert sch[c].ld_cmp = 0 & sch[c].cmp_st = 0 "counters not clear at launch";
    if c = DRF & load.st = L_READY then
      sch[c].bank := 1 - sch[c].bank;
      load.st := L_NONE;
    end;
    assert bank_valid[sch[c].bank] "launch from a bank that is not valid";
    sch[c].st := S_RUN;
    sch[c].pc := 0;
    sch[c].rd_land := false;
    sch[c].wr_land := false;
    cmd[c].kind := K_NONE;
  end;

  rule "sched fetch"
    sch[c].st = S_RUN & sch[c].pc < 3
  ==>
  begin
    switch sch[c].pc
    case 0: sch[c].q[LD] := Q_WAIT;
    case 1: sch[c].q[CMP] := Q_WAIT;
    case 2: sch[c].q[ST] := Q_WAIT;
    end;
    sch[c].pc := sch[c].pc + 1;
  end;

  rule "sched issue LD"
    sch[c].st = S_RUN & sch[c].q[LD] = Q_WAIT & isundefined(rdq[c])
  ==>
  begin
    rdq[c] := sch[c].ep;
    sch[c].q[LD] := Q_ISSUED;
    sch[c].first := true;
  end;

  rule "sched issue CMP"
    cmp_ready(c) & !eng.busy & (rr = c | !cmp_ready(1 - c))
  ==>
  begin
    eng.busy := true;
    eng.ctx := c;
    eng.ep := sch[c].ep;
    eng.abort := false;
    rr := 1 - c;
    sch[c].ld_cmp := sch[c].ld_cmp - 1;
    sch[c].q[CMP] := Q_ISSUED;
    sch[c].first := true;
  end;

  rule "sched issue ST"
    sch[c].st = S_RUN & sch[c].q[ST] = Q_WAIT & sch[c].cmp_st > 0 & isundefined(wrq[c])
  ==>
  begin
    wrq[c] := sch[c].ep;
    sch[c].cmp_st := sch[c].cmp_st - 1;
    sch[c].q[ST] := Q_ISSUED;
    sch[c].first := true;
  end;

  rule "sched retires END"
    sch[c].st = S_RUN & sch[c].pc = 3
    & (forall k: que_t do sch[c].q[k] = Q_DONE end)
    & smsg[c].kind = M_NONE
  ==>
  begin
    assert sch[c].ld_cmp = 0 & sch[c].cmp_st = 0 "counter not zero at END";
    assert sch[c].rd_land & sch[c].wr_land "step data lost";
    assert !writes_out(c) "END with a write outstanding";
    sched_idle(c);
    smsg[c].kind := M_END;
    smsg[c].fault := false;
  end;

  -- squash and fault abort of one epoch merge into one
  rule "sched starts squash"
    sch[c].st = S_RUN
    & ((cmd[c].kind = K_SQUASH & cmd[c].ep = sch[c].ep)
       | (!isundefined(abq[c]) & abq[c] = sch[c].ep))
    & !ep_in_flight(c, 1 - sch[c].ep)
  ==>
  begin
    assert isundefined(abq[c]) | abq[c] = sch[c].ep "abort charged to the wrong epoch";
    sch[c].fault := !isundefined(abq[c]);
    if cmd[c].kind = K_SQUASH then
      cmd[c].kind := K_NONE;
      undefine cmd[c].ep;
    end;
    undefine abq[c];
    undefine sch[c].pc;
    for k: que_t do
      if sch[c].q[k] = Q_WAIT then sch[c].q[k] := Q_NONE; end;
    end;
    sch[c].ep := 1 - sch[c].ep;
    sch[c].first := false;
    eabort[c] := true;
    dabort[c] := true;
    sch[c].eng_ok := false;
    sch[c].dma_ok := false;
    sch[c].st := S_DRAIN;
  end;

  rule "sched drops stale squash"
    cmd[c].kind = K_SQUASH & (sch[c].st != S_RUN | cmd[c].ep != sch[c].ep)
  ==>
  begin
    cmd[c].kind := K_NONE;
    undefine cmd[c].ep;
  end;

  rule "sched drops stale abort"
    !isundefined(abq[c]) & (sch[c].st != S_RUN | abq[c] != sch[c].ep)
  ==>
  begin
    undefine abq[c];
  end;

  rule "sched squash done"
    sch[c].st = S_DRAIN & sch[c].eng_ok & sch[c].dma_ok & smsg[c].kind = M_NONE
  ==>
  begin
    assert !writes_out(c) "squash done with a write outstanding";
    assert !(eng.busy & eng.ctx = c) "squash done with the engine busy";
    smsg[c].kind := M_SQDONE;
    smsg[c].fault := sch[c].fault;
    sched_idle(c);
  end;

  rule "sched takes engine message"
    emsg[c].kind != E_NONE
  ==>
  begin
    switch emsg[c].kind
    case E_DONE:
      if emsg[c].ep = sch[c].ep then
        assert sch[c].st = S_RUN & sch[c].q[CMP] = Q_ISSUED "unexpected CMP completion";
        assert sch[c].cmp_st < CMAX "counter overflow";
        sch[c].q[CMP] := Q_DONE;
        sch[c].cmp_st := sch[c].cmp_st + 1;
      end;
    case E_IDLE:
      assert sch[c].st = S_DRAIN & !sch[c].eng_ok "unexpected engine idle";
      sch[c].eng_ok := true;
    end;
    emsg[c].kind := E_NONE;
    undefine emsg[c].ep;
  end;

  rule "sched takes DMA message"
    dmsg[c].kind != D_NONE
  ==>
  begin
    switch dmsg[c].kind
    case D_LDDONE:
      if dmsg[c].ep = sch[c].ep then
        assert sch[c].st = S_RUN & sch[c].q[LD] = Q_ISSUED "unexpected LD completion";
        assert sch[c].ld_cmp < CMAX "counter overflow";
        sch[c].q[LD] := Q_DONE;
        sch[c].ld_cmp := sch[c].ld_cmp + 1;
      end;
    case D_STDONE:
      if dmsg[c].ep = sch[c].ep then
        assert sch[c].st = S_RUN & sch[c].q[ST] = Q_ISSUED "unexpected ST completion";
        sch[c].q[ST] := Q_DONE;
      end;
    case D_DRAINED:
      assert sch[c].st = S_DRAIN & !sch[c].dma_ok "unexpected DMA drained";
      sch[c].dma_ok := true;
    end;
    dmsg[c].kind := D_NONE;
    undefine dmsg[c].ep;
  end;
end;

-------------------------------------------------------------------------------
-- fault unit

ruleset c: ctx_t do
  rule "fault takes error"
    !isundefined(err[c])
  ==>
  begin
    -- old-epoch errors are only logged
    if err[c] = sch[c].ep & sch[c].st = S_RUN then
      abq[c] := err[c];
    end;
    undefine err[c];
  end;

  rule "fault watchdog"
    sch[c].st = S_RUN & errs > 0 & isundefined(abq[c])
  ==>
  begin
    errs := errs - 1;
    abq[c] := sch[c].ep;
  end;
end;

-------------------------------------------------------------------------------
-- engine shared by both contexts, whole instructions

rule "engine completes"
  eng.busy & !eng.abort & emsg[eng.ctx].kind = E_NONE
==>
begin
  -- result lands
  if eng.ep != sch[eng.ctx].ep then
    assert !sch[eng.ctx].first "discarded engine result lands after restart issue";
  end;
  emsg[eng.ctx].kind := E_DONE;
  emsg[eng.ctx].ep := eng.ep;
  eng.busy := false;
  undefine eng.ctx;
  undefine eng.ep;
  undefine eng.abort;
end;

rule "engine safe point"
  eng.busy & eng.abort & emsg[eng.ctx].kind = E_NONE
==>
begin
  emsg[eng.ctx].kind := E_IDLE;
  undefine emsg[eng.ctx].ep;
  eng.busy := false;
  undefine eng.ctx;
  undefine eng.ep;
  undefine eng.abort;
end;

ruleset c: ctx_t do
  rule "engine takes abort"
    eabort[c] & (eng.busy & eng.ctx = c | emsg[c].kind = E_NONE)
  ==>
  begin
    if eng.busy & eng.ctx = c then
      eng.abort := true;
    else
      emsg[c].kind := E_IDLE;
      undefine emsg[c].ep;
    end;
    eabort[c] := false;
  end;
end;

-------------------------------------------------------------------------------
-- DMA read path

ruleset i: trk_t; c: ctx_t do
  rule "dma issues read burst"
    !trk[i].used & !isundefined(rdq[c])
  ==>
  begin
    trk[i].used := true;
    trk[i].kind := T_DATA;
    trk[i].ctx := c;
    trk[i].ep := rdq[c];
    undefine rdq[c];
  end;
end;

ruleset i: trk_t do
  rule "dma issues program burst"
    !trk[i].used & load.st = L_LOADING & load.left > 0
  ==>
  begin
    trk[i].used := true;
    trk[i].kind := T_PROG;
    trk[i].ctx := DRF;
    undefine trk[i].ep;
    load.left := load.left - 1;
  end;
end;

ruleset i: trk_t; okay: boolean do
  rule "dma read response"
    trk[i].used & (okay | errs > 0)
    & (trk[i].kind = T_PROG
       | trk[i].ep != sch[trk[i].ctx].ep
       | (okay & dmsg[trk[i].ctx].kind = D_NONE)
       | (!okay & isundefined(err[trk[i].ctx])))
  ==>
  var c: ctx_t;
  begin
    c := trk[i].ctx;
    if !okay then errs := errs - 1; end;
    if trk[i].kind = T_PROG then
      assert load.st = L_LOADING "program burst without a load";
      load.out := load.out - 1;
      if !okay then load.err := true; end;
      if load.out = 0 & load.left = 0 then
        if load.err then
          load.st := L_FAILED;
        else
          load.st := L_READY;
          bank_valid[1 - sch[DRF].bank] := true;
        end;
      end;
    elsif trk[i].ep = sch[c].ep then
      if okay then
        assert sch[c].st = S_RUN & sch[c].q[LD] = Q_ISSUED & !sch[c].rd_land "read data landed twice";
        sch[c].rd_land := true;
        dmsg[c].kind := D_LDDONE;
        dmsg[c].ep := trk[i].ep;
      else
        err[c] := trk[i].ep;
      end;
    end;
    clear_trk(i);
  end;
end;

-------------------------------------------------------------------------------
-- DMA write path

ruleset c: ctx_t do
  rule "dma takes abort"
    dabort[c]
  ==>
  begin
    -- unissued bursts of the context only
    undefine rdq[c];
    undefine wrq[c];
    drain[c] := true;
    dabort[c] := false;
  end;

  rule "dma writes drained"
    drain[c] & !writes_out(c) & dmsg[c].kind = D_NONE
  ==>
  begin
    dmsg[c].kind := D_DRAINED;
    undefine dmsg[c].ep;
    drain[c] := false;
  end;
end;

ruleset j: wb_t; c: ctx_t do
  rule "dma issues write burst"
    !wb[j].used & !isundefined(wrq[c])
  ==>
  begin
    wb[j].used := true;
    wb[j].hist := false;
    wb[j].ctx := c;
    wb[j].ep := wrq[c];
    wb[j].sent := false;
    undefine wrq[c];
  end;
end;

ruleset j: wb_t do
  rule "dma issues token-history write"
    !wb[j].used & hq
  ==>
  begin
    wb[j].used := true;
    wb[j].hist := true;
    wb[j].ctx := TGT;
    undefine wb[j].ep;
    wb[j].sent := false;
    hq := false;
  end;

  rule "dma sends write data"
    wb[j].used & !wb[j].sent
  ==>
  var c: ctx_t;
  begin
    c := wb[j].ctx;
    -- data lands
    if !wb[j].hist then
      if wb[j].ep = sch[c].ep then
        assert sch[c].st = S_RUN & sch[c].q[ST] = Q_ISSUED & !sch[c].wr_land "write landed twice";
        sch[c].wr_land := true;
      else
        assert !sch[c].first "discarded write lands after restart issue";
      end;
    end;
    wb[j].sent := true;
  end;
end;

ruleset j: wb_t; okay: boolean do
  rule "dma write response"
    wb[j].used & wb[j].sent & (okay | errs > 0)
    & (wb[j].hist & hresp = H_NONE
       | !wb[j].hist & (wb[j].ep != sch[wb[j].ctx].ep
                       | (okay & dmsg[wb[j].ctx].kind = D_NONE)
                       | (!okay & isundefined(err[wb[j].ctx]))))
  ==>
  var c: ctx_t;
  begin
    c := wb[j].ctx;
    if !okay then errs := errs - 1; end;
    if wb[j].hist then
      hresp := okay ? H_OKAY : H_ERR;
    elsif wb[j].ep = sch[c].ep then
      if okay then
        dmsg[c].kind := D_STDONE;
        dmsg[c].ep := wb[j].ep;
      else
        err[c] := wb[j].ep;
      end;
    end;
    clear_wb(j);
  end;
end;

-------------------------------------------------------------------------------
-- properties

invariant "counters clear while idle"
  forall c: ctx_t do
    sch[c].st = S_IDLE -> (sch[c].ld_cmp = 0 & sch[c].cmp_st = 0)
  end;

invariant "draft bank in use is valid"
  bank_valid[sch[DRF].bank];

-- every state can reach an END or a launch
liveness "END or launch reachable"
  exists c: ctx_t do cmd[c].kind = K_LAUNCH | smsg[c].kind = M_END end;
