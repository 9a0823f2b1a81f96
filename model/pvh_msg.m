-- Pavlodar-HN message protocol: 3 agents, 2 lines, retry and credit grants

const
  NA: 3;
  NL: 2;
  NT: 3;
  RESV_WB: 1;
  RAS_CAP: 1;
  AMO_CAP: 1;
  QLEN: 2;
  -- cuts that keep the two-line run under five minutes
  ONE_LINE_CACHE: true;
  MAX_ACTIVE: 2;
  SILENT_DROP: false;
  FLUSH: false;
  ATOMICS: true;
  -- an I/O master whose writes may stash into an agent
  STASH: false;
  IO_CAP: 2;
  -- agents also send GET_INSTR
  INSTR: false;
  -- coarse sharer vector: a mark stands for a group of GROUP agents
  COARSE: false;
  GROUP: 2;
  NG: (NA + GROUP - 1) / GROUP;
  -- the precise UPGRADE rule kept in the coarse mode, which must fail
  UPG_PRECISE: false;

type
  Agent: scalarset(NA);
  Line: scalarset(NL);
  Trk: scalarset(NT);
  Grp: scalarset(NG);
  -- age of a data copy: 0 holds the latest store, 1 is older
  Val: 0..1;
  Cnt: 0..NA;
  QIdx: 0..QLEN-1;
  QCnt: 0..QLEN;
  CIdx: 0..NT-1;
  CCnt: 0..NT;

  DirSt: enum {DI, DS, DP, DPS};
  Dir: record
    st: DirSt;
    owner: Agent;
    sh: array[Agent] of boolean;
  end;

  -- agent side
  CSt: enum {CI, CS, CE, CM};
  Pend: enum {PN, PGETS, PGETX, PUPG, PAMO, PPUTX, PEJECT, PRETRY, PINSTR};
  ReqOp: enum {RGETS, RGETX, RUPG, RPUTX, REJECT, RAMO, RINSTR};
  AgentLine: record
    cst: CSt;
    val: Val;
    pend: Pend;
    rop: ReqOp;
    gotd: boolean;
    dval: Val;
    dst: CSt;
    nacks: Cnt;
    gacks: Cnt;
    ctrk: Trk;
    opsent: boolean;
  end;

  ReqMsg: record
    op: ReqOp;
    line: Line;
    granted: boolean;
  end;

  -- home side
  TOp: enum {TGETS, TGETX, TUPG, TPUTX, TEJECT, TAMO, TFLUSH, TIOW, TINSTR};
  Pool: enum {PO, PW, PR, PI};
  Expect: enum {XN, XOWN, XINV, XREC};
  Reply: enum {YN, YACC, YPUTS, YEJ, YPUTX, YRDATA, YRACK};
  WrCond: enum {WN, WFULL};
  -- stash of an I/O write: none, DATA_STASH armed, reply awaited, drop
  -- pass due
  StashSt: enum {SN, SSEND, SWAIT, SDROP};
  Tracker: record
    valid: boolean;
    op: TOp;
    pool: Pool;
    home: boolean;
    src: Agent;
    line: Line;
    look: boolean;
    resolve: boolean;
    rep: array[Agent] of Expect;
    owner: Agent;
    reply: Reply;
    needcomp: boolean;
    wbexp: boolean;
    early: boolean;
    wbsrc: Agent;
    slot: boolean;
    sval: Val;
    wr: WrCond;
    wrdone: boolean;
    gotop: boolean;
    alu: boolean;
    -- I/O write
    part: boolean;
    tgt: Agent;
    memrd: boolean;
    stored: boolean;
    mwr: boolean;
    bsent: boolean;
    sst: StashSt;
  end;

  -- channels, at most one message per slot
  FwdKind: enum {FN, FGETS, FGETX, FINV, FREC};
  FwdMsg: record
    kind: FwdKind;
    tohome: boolean;
    req: Agent;
    trk: Trk;
  end;
  RspOutKind: enum {ON, ORETRY, ODBID, OWBACK, OUPGACK};
  RspOutMsg: record
    kind: RspOutKind;
    acks: Cnt;
    trk: Trk;
  end;
  DatOutKind: enum {DN, DDATAS, DDATAE, DARES, DSTASH};
  DatOutMsg: record
    kind: DatOutKind;
    val: Val;
    acks: Cnt;
    trk: Trk;
  end;
  OwnerData: record
    valid: boolean;
    val: Val;
    dirty: boolean;
    trk: Trk;
  end;
  RspInKind: enum {IN, IACC, IPUTS, IEJ, IPUTX, IINVACK, IRACK, IRDATA,
                   IKEPT, IDROP};
  RspInMsg: record
    kind: RspInKind;
    trk: Trk;
  end;
  TrkMsg: record
    valid: boolean;
    trk: Trk;
  end;
  WbData: record
    valid: boolean;
    trk: Trk;
    val: Val;
  end;

var
  dir: array[Line] of Dir;
  mem: array[Line] of Val;

  al: array[Agent] of array[Line] of AgentLine;
  rq: array[Agent] of array[QIdx] of ReqMsg;
  rqn: array[Agent] of QCnt;

  trk: array[Trk] of Tracker;
  chain: array[Line] of array[CIdx] of Trk;
  clen: array[Line] of CCnt;

  rc: array[Agent] of 0..NL;
  rca: array[Agent] of 0..NL;
  gro: array[Agent] of 0..NL;
  gra: array[Agent] of 0..NL;
  resvo: CCnt;
  resva: CCnt;

  fwd: array[Agent] of array[Line] of FwdMsg;
  rspo: array[Agent] of array[Line] of RspOutMsg;
  dato: array[Agent] of array[Line] of DatOutMsg;
  od: array[Agent] of array[Line] of OwnerData;
  iack: array[Agent] of array[Line] of Cnt;
  rspi: array[Agent] of array[Line] of RspInMsg;
  comp: array[Agent] of array[Line] of TrkMsg;
  wbd: array[Agent] of array[Line] of WbData;
  opnd: array[Agent] of array[Line] of TrkMsg;

  -- the I/O master has a write without its B (one AWID)
  iow: boolean;

  -- group of each agent, fixed at the start (coarse mode only)
  gid: array[Agent] of Grp;

-- ---------------------------------------------------------------------
-- helpers
-- ---------------------------------------------------------------------

-- A store ages every other copy of the line: memory, data in flight and
-- data slots. Copies that agents still hold are aged too, so a missed
-- invalidation shows up as a stale copy.
procedure store(l: Line; w: Agent; home: boolean);
begin
  mem[l] := 1;
  for a: Agent do
    if (home | a != w) & al[a][l].cst != CI then al[a][l].val := 1; end;
    if al[a][l].gotd then al[a][l].dval := 1; end;
    if dato[a][l].kind = DDATAS | dato[a][l].kind = DDATAE
       | dato[a][l].kind = DSTASH then
      dato[a][l].val := 1;
    end;
    if od[a][l].valid then od[a][l].val := 1; end;
    if wbd[a][l].valid then wbd[a][l].val := 1; end;
  end;
  for t: Trk do
    if trk[t].valid & trk[t].line = l & trk[t].slot & !isundefined(trk[t].sval) then
      trk[t].sval := 1;
    end;
  end;
end;

function used(): CCnt;
var n: CCnt;
begin
  n := 0;
  for t: Trk do if trk[t].valid then n := n + 1; end; end;
  return n;
end;

function poolcount(p: Pool): CCnt;
var n: CCnt;
begin
  n := 0;
  for t: Trk do if trk[t].valid & trk[t].pool = p then n := n + 1; end; end;
  return n;
end;

function amoused(): CCnt;
var n: CCnt;
begin
  n := 0;
  for t: Trk do if trk[t].valid & trk[t].op = TAMO then n := n + 1; end; end;
  return n;
end;

-- free trackers not promised to a grant
function free(): CCnt;
begin
  return NT - used() - resvo - resva;
end;

-- trackers the write-back pool still has a claim on
function wbshort(): CCnt;
var w: CCnt;
begin
  w := poolcount(PW);
  if w >= RESV_WB then return 0; else return RESV_WB - w; end;
end;

function ordok(): boolean;
begin
  return free() > wbshort();
end;

function amook(): boolean;
begin
  return ordok() & amoused() + resva < AMO_CAP;
end;

function waitord(): boolean;
begin
  return exists a: Agent do rc[a] > 0 end;
end;

function waitamo(): boolean;
begin
  return exists a: Agent do rca[a] > 0 end;
end;

-- a write-back waits at the head of some source queue
function wbwaiting(): boolean;
begin
  return exists a: Agent do
    rqn[a] > 0 & (rq[a][0].op = RPUTX | rq[a][0].op = REJECT)
  end;
end;

function nsharers(l: Line; ex: Agent; useex: boolean): Cnt;
var n: Cnt;
begin
  n := 0;
  for a: Agent do
    if dir[l].sh[a] & !(useex & a = ex) then n := n + 1; end;
  end;
  return n;
end;

-- In the coarse mode the model keeps one mark per agent and sets or clears
-- a whole group at once, so a mark reads as its group's bit and the INV
-- fan-out and ack count come out as the RTL's.
function samegroup(a: Agent; b: Agent): boolean;
begin
  if COARSE then
    return gid[a] = gid[b];
  else
    return a = b;
  end;
end;

procedure mark(l: Line; a: Agent);
begin
  for b: Agent do
    if samegroup(a, b) then dir[l].sh[b] := true; end;
  end;
end;

function allreplied(t: Trk): boolean;
begin
  return forall a: Agent do trk[t].rep[a] = XN end;
end;

procedure clrdir(l: Line);
begin
  for a: Agent do dir[l].sh[a] := false; end;
  undefine dir[l].owner;
end;

procedure setdir(l: Line; st: DirSt);
begin
  clrdir(l);
  dir[l].st := st;
end;

-- ---------------------------------------------------------------------
-- message send
-- ---------------------------------------------------------------------

procedure sendfwd(a: Agent; l: Line; k: FwdKind; t: Trk);
begin
  assert fwd[a][l].kind = FN "forward slot busy";
  fwd[a][l].kind := k;
  fwd[a][l].tohome := true;
  fwd[a][l].trk := t;
end;

-- forward whose data or acks go to requester r
procedure sendfwdr(a: Agent; l: Line; k: FwdKind; r: Agent; t: Trk);
begin
  sendfwd(a, l, k, t);
  fwd[a][l].tohome := false;
  fwd[a][l].req := r;
end;

procedure sendrsp(a: Agent; l: Line; k: RspOutKind);
begin
  assert rspo[a][l].kind = ON "response slot busy";
  rspo[a][l].kind := k;
end;

procedure sendrspt(a: Agent; l: Line; k: RspOutKind; acks: Cnt; t: Trk);
begin
  sendrsp(a, l, k);
  if k = OUPGACK then rspo[a][l].acks := acks; end;
  rspo[a][l].trk := t;
end;

procedure senddat(a: Agent; l: Line; k: DatOutKind; v: Val; acks: Cnt; t: Trk);
begin
  assert dato[a][l].kind = DN "data slot busy";
  dato[a][l].kind := k;
  dato[a][l].val := v;
  if k = DDATAE then dato[a][l].acks := acks; end;
  dato[a][l].trk := t;
end;

procedure sendrspi(a: Agent; l: Line; k: RspInKind; t: Trk);
begin
  assert rspi[a][l].kind = IN "reply slot busy";
  rspi[a][l].kind := k;
  rspi[a][l].trk := t;
end;

procedure sendwb(a: Agent; l: Line; t: Trk; v: Val);
begin
  assert !wbd[a][l].valid "write-back data slot busy";
  wbd[a][l].valid := true;
  wbd[a][l].trk := t;
  wbd[a][l].val := v;
end;

procedure sendod(r: Agent; l: Line; v: Val; dirty: boolean; t: Trk);
begin
  assert !od[r][l].valid "owner data slot busy";
  od[r][l].valid := true;
  od[r][l].val := v;
  od[r][l].dirty := dirty;
  od[r][l].trk := t;
end;

procedure sendcomp(a: Agent; l: Line; t: Trk);
begin
  assert !comp[a][l].valid "comp_ack slot busy";
  comp[a][l].valid := true;
  comp[a][l].trk := t;
end;

procedure pushreq(a: Agent; l: Line; op: ReqOp; granted: boolean);
begin
  assert rqn[a] < QLEN "request queue full";
  rq[a][rqn[a]].op := op;
  rq[a][rqn[a]].line := l;
  rq[a][rqn[a]].granted := granted;
  rqn[a] := rqn[a] + 1;
end;

procedure popreq(a: Agent);
begin
  for i: QIdx do
    if i < rqn[a] - 1 then rq[a][i] := rq[a][i + 1]; end;
  end;
  undefine rq[a][rqn[a] - 1];
  rqn[a] := rqn[a] - 1;
end;

-- ---------------------------------------------------------------------
-- agent helpers
-- ---------------------------------------------------------------------

procedure clearreq(a: Agent; l: Line);
begin
  al[a][l].pend := PN;
  undefine al[a][l].rop;
  al[a][l].gotd := false;
  undefine al[a][l].dval;
  undefine al[a][l].dst;
  undefine al[a][l].nacks;
  al[a][l].gacks := 0;
  undefine al[a][l].ctrk;
  al[a][l].opsent := false;
end;

procedure dropcopy(a: Agent; l: Line);
begin
  al[a][l].cst := CI;
  undefine al[a][l].val;
end;

-- a read or write request ends once its data and every ack are in
procedure tryfinish(a: Agent; l: Line);
begin
  if al[a][l].gotd & !isundefined(al[a][l].nacks) then
    if al[a][l].gacks = al[a][l].nacks then
      al[a][l].cst := al[a][l].dst;
      al[a][l].val := al[a][l].dval;
      sendcomp(a, l, al[a][l].ctrk);
      clearreq(a, l);
    end;
  end;
end;

-- ---------------------------------------------------------------------
-- home helpers
-- ---------------------------------------------------------------------

procedure alloc(op: TOp; pool: Pool; home: boolean; l: Line; var tt: Trk);
var done: boolean;
begin
  done := false;
  for t: Trk do
    if !done & !trk[t].valid then
      done := true;
      trk[t].valid := true;
      trk[t].op := op;
      trk[t].pool := pool;
      trk[t].home := home;
      tt := t;
      trk[t].line := l;
      trk[t].resolve := false;
      for a: Agent do trk[t].rep[a] := XN; end;
      trk[t].reply := YN;
      trk[t].needcomp := false;
      trk[t].wbexp := false;
      trk[t].early := false;
      trk[t].slot := false;
      trk[t].wr := WN;
      trk[t].wrdone := false;
      trk[t].gotop := false;
      trk[t].alu := false;
      undefine trk[t].part;
      undefine trk[t].tgt;
      undefine trk[t].memrd;
      trk[t].stored := false;
      trk[t].mwr := false;
      trk[t].bsent := false;
      trk[t].sst := SN;
      -- link behind the line's chain tail
      chain[l][clen[l]] := t;
      trk[t].look := (clen[l] = 0);
      clen[l] := clen[l] + 1;
    end;
  end;
  assert done "no free tracker";
end;

procedure trywrite(t: Trk);
begin
  if trk[t].wr = WFULL & trk[t].slot & !trk[t].wrdone then
    mem[trk[t].line] := trk[t].sval;
    trk[t].wrdone := true;
    undefine trk[t].sval;
  end;
end;

procedure readmem(t: Trk);
begin
  assert !trk[t].slot "slot already full";
  trk[t].slot := true;
  trk[t].sval := mem[trk[t].line];
end;

-- INV to every sharer, acks to the home
procedure invhome(t: Trk; l: Line);
begin
  for a: Agent do
    if dir[l].sh[a] then
      sendfwd(a, l, FINV, t);
      trk[t].rep[a] := XINV;
    end;
  end;
end;

procedure recall(t: Trk; l: Line; o: Agent);
begin
  sendfwd(o, l, FREC, t);
  trk[t].rep[o] := XREC;
  trk[t].owner := o;
  trk[t].resolve := true;
end;

-- The home stores, so the writer named to store() is any agent
function anyagent(): Agent;
var w: Agent;
begin
  for a: Agent do w := a; end;
  return w;
end;

-- An I/O write takes effect once every copy is gone and any dirty data is
-- in the slot. This is its final pass, which writes P(target) instead of I
-- when the write stashes.
procedure iostore(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  if trk[t].part then
    if trk[t].slot then
      assert trk[t].sval = 0 "partial write merged over stale owner data";
    else
      assert mem[l] = 0 "partial write merged over stale memory";
    end;
  end;
  trk[t].memrd := trk[t].part & !trk[t].slot;
  store(l, anyagent(), true);
  trk[t].slot := true;
  trk[t].sval := 0;
  trk[t].stored := true;
  trk[t].mwr := true;
  if !isundefined(trk[t].tgt) then
    setdir(l, DP);
    dir[l].owner := trk[t].tgt;
    trk[t].sst := SSEND;
  else
    undefine trk[t].memrd;
  end;
end;

-- the slot is free once the memory write and DATA_STASH have read it
procedure ioslot(t: Trk);
begin
  if !trk[t].mwr & trk[t].sst != SSEND then
    trk[t].slot := false;
    undefine trk[t].sval;
    undefine trk[t].memrd;
  end;
end;

-- LOOKUP pass: the transition table for agent requests and home operations
procedure lookup(t: Trk);
var l: Line; r: Agent; o: Agent; n: Cnt; st: DirSt;
begin
  l := trk[t].line;
  trk[t].look := false;
  st := dir[l].st;
  assert st != DPS "PS entry found by a lookup";
  if !trk[t].home then
    r := trk[t].src;
  else
    undefine r;
  end;
  if st = DP | st = DPS then
    o := dir[l].owner;
  else
    undefine o;
  end;

  switch trk[t].op
  case TGETS, TINSTR:
    trk[t].needcomp := true;
    if st = DI & trk[t].op = TINSTR then
      senddat(r, l, DDATAS, mem[l], 0, t);
      setdir(l, DS);
      mark(l, r);
    elsif st = DI then
      senddat(r, l, DDATAE, mem[l], 0, t);
      setdir(l, DP);
      dir[l].owner := r;
    elsif st = DS then
      senddat(r, l, DDATAS, mem[l], 0, t);
      mark(l, r);
    else
      assert o != r "read request from the owner";
      sendfwdr(o, l, FGETS, r, t);
      trk[t].rep[o] := XOWN;
      trk[t].owner := o;
      trk[t].resolve := true;
      setdir(l, DPS);
      dir[l].owner := o;
      mark(l, r);
    end;

  case TGETX, TUPG:
    trk[t].needcomp := true;
    if st = DI then
      senddat(r, l, DDATAE, mem[l], 0, t);
    elsif st = DS then
      n := nsharers(l, r, true);
      for a: Agent do
        if dir[l].sh[a] & a != r then
          sendfwdr(a, l, FINV, r, t);
        end;
      end;
      -- A coarse mark may have been set again by a group mate after an
      -- INV took the requester's copy, so every UPGRADE in S reads memory.
      if trk[t].op = TUPG & dir[l].sh[r] & (!COARSE | UPG_PRECISE) then
        sendrspt(r, l, OUPGACK, n, t);
      else
        senddat(r, l, DDATAE, mem[l], n, t);
      end;
    else
      assert o != r "write request from the owner";
      sendfwdr(o, l, FGETX, r, t);
    end;
    setdir(l, DP);
    dir[l].owner := r;

  case TPUTX:
    if st = DP & o = r then
      sendrspt(r, l, ODBID, 0, t);
      trk[t].wbexp := true;
      trk[t].wbsrc := r;
      trk[t].wr := WFULL;
      setdir(l, DI);
    else
      sendrsp(r, l, OWBACK);
    end;

  case TEJECT:
    sendrsp(r, l, OWBACK);
    if st = DP & o = r then
      setdir(l, DI);
    end;

  case TAMO:
    trk[t].needcomp := true;
    sendrspt(r, l, ODBID, 0, t);
    if st = DI then
      readmem(t);
    elsif st = DS then
      invhome(t, l);
      readmem(t);
    else
      recall(t, l, o);
    end;
    setdir(l, DI);

  case TFLUSH:
    if st = DS then
      invhome(t, l);
    elsif st = DP then
      recall(t, l, o);
    end;
    setdir(l, DI);

  case TIOW:
    if st = DI then
      iostore(t);
    elsif st = DS then
      invhome(t, l);
      setdir(l, DI);
      trk[t].resolve := true;
    else
      recall(t, l, o);
      setdir(l, DI);
    end;
  end;
end;

-- RESOLVE pass once every expected reply is in
procedure resolve(t: Trk);
var l: Line; o: Agent;
begin
  l := trk[t].line;
  -- an I/O write to a line in S resolves on INV acks alone
  if isundefined(trk[t].owner) then
    undefine o;
  else
    o := trk[t].owner;
  end;
  undefine trk[t].owner;
  trk[t].resolve := false;
  switch trk[t].op
  case TGETS, TINSTR:
    assert dir[l].st = DPS & dir[l].owner = o "resolve finds no PS";
    switch trk[t].reply
    case YACC:
      undefine dir[l].owner;
      dir[l].st := DS;
      mark(l, o);
    case YPUTS:
      undefine dir[l].owner;
      dir[l].st := DS;
      mark(l, o);
      trk[t].wr := WFULL;
    case YEJ:
      undefine dir[l].owner;
      dir[l].st := DS;
    case YPUTX:
      undefine dir[l].owner;
      dir[l].st := DS;
      trk[t].wr := WFULL;
    else
      error "bad owner reply at resolve";
    end;
  case TAMO:
    if trk[t].reply = YRACK then
      readmem(t);
    end;
  case TFLUSH:
    if trk[t].reply = YRDATA then
      trk[t].wr := WFULL;
    end;
  case TIOW:
    -- a full write discards the owner's data
    if !trk[t].part & trk[t].slot then
      trk[t].slot := false;
      undefine trk[t].sval;
    end;
    iostore(t);
  else
    error "resolve for an operation without replies";
  end;
  trk[t].reply := YN;
  trywrite(t);
end;

function ishead(t: Trk): boolean;
begin
  return clen[trk[t].line] > 0 & chain[trk[t].line][0] = t;
end;

function cancomplete(t: Trk): boolean;
begin
  return trk[t].valid & ishead(t) & !trk[t].look & !trk[t].resolve & allreplied(t)
    & !trk[t].needcomp & !trk[t].wbexp & !trk[t].early
    & (trk[t].wr = WN | trk[t].wrdone)
    & (trk[t].op != TAMO | trk[t].alu)
    & (trk[t].op != TIOW | (trk[t].bsent & !trk[t].mwr & trk[t].sst = SN));
end;

procedure complete(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  assert clen[l] > 0 & chain[l][0] = t "completing tracker is not the chain head";
  for i: CIdx do
    if i < clen[l] - 1 then chain[l][i] := chain[l][i + 1]; end;
  end;
  undefine chain[l][clen[l] - 1];
  clen[l] := clen[l] - 1;
  if clen[l] > 0 then
    trk[chain[l][0]].look := true;
  end;
  undefine trk[t];
  trk[t].valid := false;
end;

function amoready(t: Trk): boolean;
begin
  return trk[t].op = TAMO & !trk[t].look & !trk[t].resolve & allreplied(t)
    & trk[t].slot & !trk[t].early & !trk[t].wbexp & trk[t].gotop & !trk[t].alu;
end;

-- the atomic runs once its line and operand are both in
procedure alu(t: Trk);
var l: Line;
begin
  l := trk[t].line;
  assert trk[t].sval = 0 "atomic reads a stale value";
  undefine trk[t].sval;
  store(l, trk[t].src, true);
  mem[l] := 0;
  trk[t].alu := true;
  senddat(trk[t].src, l, DARES, 0, 0, t);
end;

-- Passes, the atomic and completion are taken as soon as they are due. They
-- touch only their own line's entry and tracker, so taking them at once
-- hides no interleaving with other lines or with the agents.
procedure settle(l: Line);
var go: boolean; t: Trk;
begin
  go := true;
  while go & clen[l] > 0 do
    go := false;
    t := chain[l][0];
    if trk[t].look then
      lookup(t);
      go := true;
    elsif trk[t].resolve & allreplied(t)
          & !(trk[t].op = TIOW & (trk[t].wbexp | trk[t].early)) then
      resolve(t);
      go := true;
    elsif trk[t].sst = SDROP then
      -- the second pass of a dropped stash
      assert dir[l].st = DP & dir[l].owner = trk[t].tgt "drop pass finds no P(target)";
      setdir(l, DI);
      trk[t].sst := SN;
      go := true;
    elsif amoready(t) then
      alu(t);
      go := true;
    elsif cancomplete(t) then
      complete(t);
      go := true;
    end;
  end;
end;

-- ---------------------------------------------------------------------
-- start state
-- ---------------------------------------------------------------------

startstate
var n: 0..NA; k: 0..NG;
begin
  for l: Line do
    dir[l].st := DI;
    clrdir(l);
    mem[l] := 0;
    undefine chain[l];
    clen[l] := 0;
  end;
  for a: Agent do
    for l: Line do
      undefine al[a][l];
      al[a][l].cst := CI;
      clearreq(a, l);
      undefine fwd[a][l];
      fwd[a][l].kind := FN;
      undefine rspo[a][l];
      rspo[a][l].kind := ON;
      undefine dato[a][l];
      dato[a][l].kind := DN;
      undefine od[a][l];
      od[a][l].valid := false;
      iack[a][l] := 0;
      undefine rspi[a][l];
      rspi[a][l].kind := IN;
      undefine comp[a][l];
      comp[a][l].valid := false;
      undefine wbd[a][l];
      wbd[a][l].valid := false;
      undefine opnd[a][l];
      opnd[a][l].valid := false;
    end;
    undefine rq[a];
    rqn[a] := 0;
    rc[a] := 0;
    rca[a] := 0;
    gro[a] := 0;
    gra[a] := 0;
  end;
  for t: Trk do
    undefine trk[t];
    trk[t].valid := false;
  end;
  resvo := 0;
  resva := 0;
  iow := false;

  -- agents fill the groups in turn, so the last group may be short
  undefine gid;
  if COARSE then
    n := 0;
    for a: Agent do
      k := 0;
      for g: Grp do
        if k = n / GROUP then gid[a] := g; end;
        k := k + 1;
      end;
      n := n + 1;
    end;
  end;
end;

-- An agent cache holds one line and has one request outstanding, so taking
-- the other line needs the first one gone.
function otherbusy(a: Agent; l: Line): boolean;
begin
  return ONE_LINE_CACHE
    & exists k: Line do k != l & (al[a][k].cst != CI | al[a][k].pend != PN) end;
end;

function nactive(): Cnt;
var n: Cnt;
begin
  n := 0;
  for a: Agent do
    if exists k: Line do al[a][k].pend != PN end then n := n + 1; end;
  end;
  return n;
end;

function mayask(a: Agent; l: Line): boolean;
begin
  return al[a][l].pend = PN & !otherbusy(a, l) & nactive() < MAX_ACTIVE;
end;

-- ---------------------------------------------------------------------
-- agents: new requests, stores, silent drops
-- ---------------------------------------------------------------------

ruleset a: Agent; l: Line do

  rule "agent read"
    mayask(a, l) & al[a][l].cst = CI
  ==>
  begin
    al[a][l].pend := PGETS;
    pushreq(a, l, RGETS, false);
  end;

  rule "agent fetches instructions"
    INSTR & mayask(a, l) & al[a][l].cst = CI
  ==>
  begin
    al[a][l].pend := PINSTR;
    pushreq(a, l, RINSTR, false);
  end;

  rule "agent write miss"
    mayask(a, l) & al[a][l].cst = CI
  ==>
  begin
    al[a][l].pend := PGETX;
    pushreq(a, l, RGETX, false);
  end;

  rule "agent upgrade"
    mayask(a, l) & al[a][l].cst = CS
  ==>
  begin
    al[a][l].pend := PUPG;
    pushreq(a, l, RUPG, false);
  end;

  rule "agent atomic"
    ATOMICS & mayask(a, l)
  ==>
  begin
    al[a][l].pend := PAMO;
    pushreq(a, l, RAMO, false);
  end;

  rule "agent store"
    al[a][l].pend = PN & (al[a][l].cst = CE | al[a][l].cst = CM)
  ==>
  begin
    al[a][l].cst := CM;
    store(l, a, false);
  end;

  rule "agent drops S silently"
    SILENT_DROP & al[a][l].pend = PN & al[a][l].cst = CS
  ==>
  begin
    dropcopy(a, l);
  end;

  rule "agent evicts dirty"
    mayask(a, l) & al[a][l].cst = CM
  ==>
  begin
    al[a][l].pend := PPUTX;
    pushreq(a, l, RPUTX, false);
  end;

  rule "agent evicts clean exclusive"
    mayask(a, l) & al[a][l].cst = CE
  ==>
  begin
    al[a][l].pend := PEJECT;
    pushreq(a, l, REJECT, false);
  end;

end;

-- ---------------------------------------------------------------------
-- agents: messages from the home and from other agents
-- ---------------------------------------------------------------------

ruleset a: Agent; l: Line do

  rule "agent gets forward"
    fwd[a][l].kind != FN
  ==>
  var m: FwdMsg; c: CSt; p: Pend;
  begin
    m := fwd[a][l];
    undefine fwd[a][l];
    fwd[a][l].kind := FN;
    c := al[a][l].cst;
    p := al[a][l].pend;

    switch m.kind
    case FGETS:
      assert !m.tohome "home-requested forward not modelled";
      if p = PEJECT & c = CE then
        sendod(m.req, l, al[a][l].val, false, m.trk);
        sendrspi(a, l, IEJ, m.trk);
        dropcopy(a, l);
      elsif p = PPUTX & c = CM then
        sendod(m.req, l, al[a][l].val, false, m.trk);
        sendrspi(a, l, IPUTX, m.trk);
        sendwb(a, l, m.trk, al[a][l].val);
        dropcopy(a, l);
      elsif c = CE then
        sendod(m.req, l, al[a][l].val, false, m.trk);
        sendrspi(a, l, IACC, m.trk);
        al[a][l].cst := CS;
      elsif c = CM then
        sendod(m.req, l, al[a][l].val, false, m.trk);
        sendrspi(a, l, IPUTS, m.trk);
        sendwb(a, l, m.trk, al[a][l].val);
        al[a][l].cst := CS;
      else
        error "FWD_GETS to an agent that owns nothing";
      end;

    case FGETX:
      assert !m.tohome "home-requested forward not modelled";
      if c = CE | c = CM then
        sendod(m.req, l, al[a][l].val, c = CM, m.trk);
        dropcopy(a, l);
      else
        error "FWD_GETX to an agent that owns nothing";
      end;

    case FINV:
      -- A group mate's read can mark an agent whose EJECT was served
      -- while it still waits for WB_ACK with its dead E copy.
      if (c = CE | c = CM) & !(COARSE & p = PEJECT & c = CE) then
        error "INV to an owner";
      end;
      if c != CI then dropcopy(a, l); end;
      if m.tohome then
        sendrspi(a, l, IINVACK, m.trk);
      else
        assert iack[m.req][l] < NA "ack counter overflow";
        iack[m.req][l] := iack[m.req][l] + 1;
      end;

    case FREC:
      if c = CM then
        sendrspi(a, l, IRDATA, m.trk);
        sendwb(a, l, m.trk, al[a][l].val);
      else
        sendrspi(a, l, IRACK, m.trk);
      end;
      dropcopy(a, l);
    end;
  end;

  rule "agent gets response"
    rspo[a][l].kind != ON
  ==>
  var m: RspOutMsg; p: Pend;
  begin
    m := rspo[a][l];
    undefine rspo[a][l];
    rspo[a][l].kind := ON;
    p := al[a][l].pend;

    switch m.kind
    case ORETRY:
      if p = PGETS | p = PINSTR | p = PGETX | p = PUPG | p = PAMO then
        assert !al[a][l].gotd & al[a][l].gacks = 0 "retry after progress";
        switch p
        case PGETS: al[a][l].rop := RGETS;
        case PINSTR: al[a][l].rop := RINSTR;
        case PGETX: al[a][l].rop := RGETX;
        case PUPG: al[a][l].rop := RUPG;
        case PAMO: al[a][l].rop := RAMO;
        end;
        al[a][l].pend := PRETRY;
      else
        error "RETRY without a request";
      end;

    case ODBID:
      if p = PPUTX & al[a][l].cst = CM then
        sendwb(a, l, m.trk, al[a][l].val);
        dropcopy(a, l);
        clearreq(a, l);
      elsif p = PAMO & !al[a][l].opsent then
        assert !opnd[a][l].valid "operand slot busy";
        opnd[a][l].valid := true;
        opnd[a][l].trk := m.trk;
        al[a][l].opsent := true;
      else
        error "unexpected DBID";
      end;

    case OWBACK:
      if p = PPUTX & al[a][l].cst != CM then
        clearreq(a, l);
      elsif p = PEJECT then
        dropcopy(a, l);
        clearreq(a, l);
      else
        error "unexpected WB_ACK";
      end;

    case OUPGACK:
      if p = PUPG & al[a][l].cst = CS & !al[a][l].gotd then
        al[a][l].gotd := true;
        al[a][l].dval := al[a][l].val;
        al[a][l].dst := CE;
        al[a][l].nacks := m.acks;
        al[a][l].ctrk := m.trk;
        assert al[a][l].gacks <= m.acks "more acks than expected";
        tryfinish(a, l);
      else
        error "unexpected UPG_ACK";
      end;
    end;
  end;

  rule "agent gets data"
    dato[a][l].kind != DN & dato[a][l].kind != DSTASH
  ==>
  var m: DatOutMsg; p: Pend;
  begin
    m := dato[a][l];
    undefine dato[a][l];
    dato[a][l].kind := DN;
    p := al[a][l].pend;

    switch m.kind
    case DDATAS:
      if (p = PGETS | p = PINSTR) & !al[a][l].gotd then
        al[a][l].gotd := true;
        al[a][l].dval := m.val;
        al[a][l].dst := CS;
        al[a][l].nacks := 0;
        al[a][l].ctrk := m.trk;
        tryfinish(a, l);
      else
        error "unexpected DATA_S";
      end;

    case DDATAE:
      if (p = PGETS | p = PGETX | p = PUPG) & !al[a][l].gotd then
        assert p != PGETS | m.acks = 0 "acks on a read";
        assert p != PUPG | al[a][l].cst = CI | COARSE
          "DATA_E to a sharer's upgrade";
        al[a][l].gotd := true;
        al[a][l].dval := m.val;
        al[a][l].dst := CE;
        al[a][l].nacks := m.acks;
        al[a][l].ctrk := m.trk;
        assert al[a][l].gacks <= m.acks "more acks than expected";
        tryfinish(a, l);
      else
        error "unexpected DATA_E";
      end;

    case DARES:
      if p = PAMO & al[a][l].opsent then
        sendcomp(a, l, m.trk);
        clearreq(a, l);
      else
        error "unexpected ATOMIC_RESULT";
      end;
    end;
  end;

  rule "agent gets owner data"
    od[a][l].valid
  ==>
  var m: OwnerData; p: Pend;
  begin
    m := od[a][l];
    undefine od[a][l];
    od[a][l].valid := false;
    p := al[a][l].pend;

    if (p = PGETS | p = PINSTR) & !al[a][l].gotd then
      assert !m.dirty "dirty owner data on a read";
      al[a][l].gotd := true;
      al[a][l].dval := m.val;
      al[a][l].dst := CS;
      al[a][l].nacks := 0;
      al[a][l].ctrk := m.trk;
      tryfinish(a, l);
    elsif (p = PGETX | p = PUPG) & !al[a][l].gotd then
      al[a][l].gotd := true;
      al[a][l].dval := m.val;
      if m.dirty then al[a][l].dst := CM; else al[a][l].dst := CE; end;
      al[a][l].nacks := 0;
      al[a][l].ctrk := m.trk;
      -- an UPGRADE served from the owner lost its S copy to an earlier INV
      if p = PUPG then
        assert al[a][l].cst = CI "owner data to a sharer";
      end;
      assert al[a][l].gacks = 0 "acks with owner data";
      tryfinish(a, l);
    else
      error "unexpected owner data";
    end;
  end;

  rule "agent gets invalidation ack"
    iack[a][l] > 0
  ==>
  var p: Pend;
  begin
    p := al[a][l].pend;
    iack[a][l] := iack[a][l] - 1;
    if p = PGETX | p = PUPG then
      al[a][l].gacks := al[a][l].gacks + 1;
      if !isundefined(al[a][l].nacks) then
        assert al[a][l].gacks <= al[a][l].nacks "more acks than expected";
      end;
      tryfinish(a, l);
    else
      error "unexpected INV_ACK";
    end;
  end;

  -- A stash is dropped whenever a request or eviction for the line is
  -- outstanding, and may be dropped for any reason
  rule "agent keeps stash"
    dato[a][l].kind = DSTASH & al[a][l].pend = PN & !otherbusy(a, l)
  ==>
  var t: Trk;
  begin
    assert al[a][l].cst = CI "stash to an agent that holds the line";
    t := dato[a][l].trk;
    al[a][l].cst := CE;
    al[a][l].val := dato[a][l].val;
    undefine dato[a][l];
    dato[a][l].kind := DN;
    sendrspi(a, l, IKEPT, t);
  end;

  rule "agent drops stash"
    dato[a][l].kind = DSTASH
  ==>
  var t: Trk;
  begin
    t := dato[a][l].trk;
    undefine dato[a][l];
    dato[a][l].kind := DN;
    sendrspi(a, l, IDROP, t);
  end;

  -- a grant is used for one retried request of its kind
  rule "agent uses grant"
    gro[a] > 0 & al[a][l].pend = PRETRY & al[a][l].rop != RAMO
  ==>
  begin
    gro[a] := gro[a] - 1;
    al[a][l].pend := PN;
    switch al[a][l].rop
    case RGETS: al[a][l].pend := PGETS;
    case RINSTR: al[a][l].pend := PINSTR;
    case RGETX: al[a][l].pend := PGETX;
    case RUPG: al[a][l].pend := PUPG;
    end;
    pushreq(a, l, al[a][l].rop, true);
    undefine al[a][l].rop;
  end;

  rule "agent uses atomic grant"
    gra[a] > 0 & al[a][l].pend = PRETRY & al[a][l].rop = RAMO
  ==>
  begin
    gra[a] := gra[a] - 1;
    al[a][l].pend := PAMO;
    pushreq(a, l, RAMO, true);
    undefine al[a][l].rop;
  end;

end;


-- ---------------------------------------------------------------------
-- home: request intake, retry and grants
-- ---------------------------------------------------------------------

ruleset a: Agent do

  rule "home takes request"
    rqn[a] > 0 & !(( rq[a][0].op = RPUTX | rq[a][0].op = REJECT) & free() = 0)
  ==>
  var m: ReqMsg; l: Line; op: TOp; t: Trk;
  begin
    m := rq[a][0];
    popreq(a);
    l := m.line;
    switch m.op
    case RGETS: op := TGETS;
    case RINSTR: op := TINSTR;
    case RGETX: op := TGETX;
    case RUPG: op := TUPG;
    case RPUTX: op := TPUTX;
    case REJECT: op := TEJECT;
    case RAMO: op := TAMO;
    end;

    if m.op = RPUTX | m.op = REJECT then
      alloc(op, PW, false, l, t);
      trk[t].src := a;
    elsif m.granted then
      if m.op = RAMO then
        assert resva > 0 "granted atomic without a reservation";
        resva := resva - 1;
      else
        assert resvo > 0 "granted request without a reservation";
        resvo := resvo - 1;
      end;
      alloc(op, PO, false, l, t);
      trk[t].src := a;
    elsif m.op = RAMO then
      if amook() & !waitamo() then
        alloc(op, PO, false, l, t);
        trk[t].src := a;
      else
        sendrsp(a, l, ORETRY);
        rca[a] := rca[a] + 1;
      end;
    else
      if ordok() & !waitord() & !(waitamo() & amook()) then
        alloc(op, PO, false, l, t);
        trk[t].src := a;
      else
        sendrsp(a, l, ORETRY);
        rc[a] := rc[a] + 1;
      end;
    end;
    settle(l);
  end;

  rule "home grants credit"
    rc[a] > 0 & ordok() & !wbwaiting()
  ==>
  begin
    rc[a] := rc[a] - 1;
    gro[a] := gro[a] + 1;
    resvo := resvo + 1;
  end;

  rule "home grants atomic credit"
    rca[a] > 0 & amook() & !wbwaiting()
  ==>
  begin
    rca[a] := rca[a] - 1;
    gra[a] := gra[a] + 1;
    resva := resva + 1;
  end;

end;

-- RAS flush, a home operation
ruleset l: Line do
  rule "home starts flush"
    FLUSH & ordok() & poolcount(PR) < RAS_CAP
  ==>
  var t: Trk;
  begin
    alloc(TFLUSH, PR, true, l, t);
    settle(l);
  end;
end;

-- I/O writes of one AWID, each allocated once the previous one has its B.
-- A write without the hint leaves its target undefined.
ruleset l: Line; g: Agent; part: boolean; hint: boolean do
  rule "I/O master writes"
    STASH & !iow & ordok() & poolcount(PI) < IO_CAP
  ==>
  var t: Trk;
  begin
    alloc(TIOW, PI, true, l, t);
    trk[t].part := part;
    if hint then trk[t].tgt := g; end;
    iow := true;
    settle(l);
  end;
end;

ruleset t: Trk do
  rule "home hands I/O write to memory"
    trk[t].valid & trk[t].op = TIOW & trk[t].mwr
  ==>
  begin
    mem[trk[t].line] := trk[t].sval;
    trk[t].mwr := false;
    ioslot(t);
    settle(trk[t].line);
  end;

  -- B needs the memory write handed over, never the stash reply
  rule "I/O master gets B"
    trk[t].valid & trk[t].op = TIOW & trk[t].stored & !trk[t].mwr & !trk[t].bsent
  ==>
  begin
    trk[t].bsent := true;
    iow := false;
    settle(trk[t].line);
  end;

  rule "home sends stash"
    trk[t].valid & trk[t].sst = SSEND
  ==>
  begin
    senddat(trk[t].tgt, trk[t].line, DSTASH, trk[t].sval, 0, t);
    trk[t].sst := SWAIT;
    ioslot(t);
  end;

  -- a poisoned or failed memory read sends nothing
  rule "home drops stash after a bad read"
    trk[t].valid & trk[t].sst = SSEND & trk[t].memrd
  ==>
  begin
    trk[t].sst := SDROP;
    ioslot(t);
    settle(trk[t].line);
  end;
end;

-- ---------------------------------------------------------------------
-- home: passes, replies, data and completion
-- ---------------------------------------------------------------------

ruleset a: Agent; l: Line do

  rule "home gets reply"
    rspi[a][l].kind != IN
  ==>
  var m: RspInMsg; t: Trk; x: Expect; dat: boolean;
  begin
    m := rspi[a][l];
    undefine rspi[a][l];
    rspi[a][l].kind := IN;
    t := m.trk;
    assert trk[t].valid & trk[t].line = l "reply to a free or other tracker";
    x := trk[t].rep[a];
    dat := false;

    switch m.kind
    case IACC, IPUTS, IEJ, IPUTX:
      assert x = XOWN "unexpected owner reply";
      switch m.kind
      case IACC: trk[t].reply := YACC;
      case IPUTS: trk[t].reply := YPUTS; dat := true;
      case IEJ: trk[t].reply := YEJ;
      case IPUTX: trk[t].reply := YPUTX; dat := true;
      end;
    case IINVACK:
      assert x = XINV "unexpected INV_ACK";
    case IRACK:
      assert x = XREC "unexpected RECALL_ACK";
      trk[t].reply := YRACK;
    case IRDATA:
      assert x = XREC "unexpected RECALL_DATA";
      trk[t].reply := YRDATA;
      dat := true;
    case IKEPT, IDROP:
      assert trk[t].op = TIOW & trk[t].sst = SWAIT & trk[t].tgt = a
        "unexpected stash reply";
      if m.kind = IKEPT then
        trk[t].sst := SN;
      else
        trk[t].sst := SDROP;
      end;
    end;
    trk[t].rep[a] := XN;

    if trk[t].early then
      assert trk[t].wbsrc = a & dat "data came with a clean reply";
      trk[t].early := false;
      undefine trk[t].wbsrc;
    elsif dat then
      trk[t].wbexp := true;
      trk[t].wbsrc := a;
    end;
    settle(l);
  end;

  rule "home gets write-back data"
    wbd[a][l].valid
  ==>
  var m: WbData; t: Trk;
  begin
    m := wbd[a][l];
    undefine wbd[a][l];
    wbd[a][l].valid := false;
    t := m.trk;
    assert trk[t].valid & trk[t].line = l "data to a free or other tracker";
    assert !trk[t].slot "data to a full slot";
    if trk[t].wbexp & trk[t].wbsrc = a then
      trk[t].wbexp := false;
      undefine trk[t].wbsrc;
    elsif trk[t].rep[a] = XOWN | trk[t].rep[a] = XREC then
      trk[t].early := true;
      trk[t].wbsrc := a;
    else
      error "unexpected write-back data";
    end;
    trk[t].slot := true;
    trk[t].sval := m.val;
    trywrite(t);
    settle(l);
  end;

  rule "home gets operand"
    opnd[a][l].valid
  ==>
  var t: Trk;
  begin
    t := opnd[a][l].trk;
    undefine opnd[a][l];
    opnd[a][l].valid := false;
    assert trk[t].valid & trk[t].line = l & trk[t].op = TAMO
      & trk[t].src = a & !trk[t].gotop "unexpected operand";
    trk[t].gotop := true;
    settle(l);
  end;

  rule "home gets COMP_ACK"
    comp[a][l].valid
  ==>
  var t: Trk;
  begin
    t := comp[a][l].trk;
    undefine comp[a][l];
    comp[a][l].valid := false;
    assert trk[t].valid & trk[t].line = l & trk[t].needcomp
      & !trk[t].home & trk[t].src = a "unexpected COMP_ACK";
    trk[t].needcomp := false;
    settle(l);
  end;

end;

-- ---------------------------------------------------------------------
-- properties
-- ---------------------------------------------------------------------

function stable(a: Agent; l: Line): boolean;
begin
  return al[a][l].cst != CI & al[a][l].pend != PPUTX & al[a][l].pend != PEJECT;
end;

-- an invalidating message to the agent is still in flight
function goingaway(a: Agent; l: Line): boolean;
begin
  return fwd[a][l].kind = FINV | fwd[a][l].kind = FGETX | fwd[a][l].kind = FREC;
end;

invariant "single writer or multiple readers"
  forall l: Line do
    forall a: Agent do
      (stable(a, l) & (al[a][l].cst = CE | al[a][l].cst = CM)) ->
        forall b: Agent do b = a | !stable(b, l) end
    end
  end;

-- every holder is the owner or in a marked group
invariant "directory covers every copy"
  forall l: Line do
    forall a: Agent do
      stable(a, l) ->
        (goingaway(a, l)
         | ((dir[l].st = DP | dir[l].st = DPS) & dir[l].owner = a)
         | ((dir[l].st = DS | dir[l].st = DPS) & dir[l].sh[a]))
    end
  end;

invariant "an agent in E or M is the recorded owner"
  forall l: Line do
    forall a: Agent do
      (stable(a, l) & (al[a][l].cst = CE | al[a][l].cst = CM)) ->
        (goingaway(a, l)
         | ((dir[l].st = DP | dir[l].st = DPS) & dir[l].owner = a))
    end
  end;

invariant "a mark covers its whole group"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        samegroup(a, b) -> dir[l].sh[a] = dir[l].sh[b]
      end
    end
  end;

-- a clean copy whose EJECT was already served may be stale, and the agent
-- no longer reads it
invariant "every copy holds the latest value"
  forall l: Line do
    forall a: Agent do
      ((stable(a, l) | al[a][l].cst = CM) -> al[a][l].val = 0)
      & (al[a][l].gotd -> al[a][l].dval = 0)
    end
  end;

invariant "a stash in flight has its target recorded as owner"
  forall t: Trk do
    (trk[t].valid & (trk[t].sst = SSEND | trk[t].sst = SWAIT))
      -> (dir[trk[t].line].st = DP & dir[trk[t].line].owner = trk[t].tgt)
  end;

invariant "the stashed copy is the written value"
  forall l: Line do
    forall a: Agent do
      dato[a][l].kind = DSTASH -> dato[a][l].val = 0
    end
  end;

invariant "memory holds the latest value of an idle uncached line"
  forall l: Line do
    (clen[l] = 0 & (dir[l].st = DI | dir[l].st = DS)) -> mem[l] = 0
  end;

function retriedord(a: Agent): Cnt;
var n: Cnt;
begin
  n := 0;
  for l: Line do
    if (al[a][l].pend = PRETRY & al[a][l].rop != RAMO)
       | (rspo[a][l].kind = ORETRY & al[a][l].pend != PAMO) then
      n := n + 1;
    end;
  end;
  return n;
end;

function retriedamo(a: Agent): Cnt;
var n: Cnt;
begin
  n := 0;
  for l: Line do
    if (al[a][l].pend = PRETRY & al[a][l].rop = RAMO)
       | (rspo[a][l].kind = ORETRY & al[a][l].pend = PAMO) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- a grant that overtook its RETRY waits for it at the agent
invariant "every grant has a retried request"
  forall a: Agent do
    gro[a] + rc[a] <= retriedord(a) & gra[a] + rca[a] <= retriedamo(a)
  end;

invariant "tracker and grant accounting"
  used() + resvo + resva <= NT & amoused() + resva <= AMO_CAP;

liveness "every request completes"
  forall l: Line do
    clen[l] = 0
    & forall a: Agent do al[a][l].pend = PN end
  end;
