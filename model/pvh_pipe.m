-- Pavlodar-HN home pipeline D0..D3, cycle by cycle, with fills and victims

const
  NC: 2;
  NSET: 2;
  NW: 2;
  NBANK: 2;
  NB: 4;
  NE: 2;
  NVB: 1;
  RECHECK: true;
  -- way partitioning, with a way mask per client standing for its class
  WAYPART: false;
  CLAIMS: true;
  LATEWAKE: true;
  NWRITE: 2;
  -- masks are written only before the first tracker starts
  WRITE_IDLE: false;
  NMASK: 3;
  POSTED: true;
  -- read-only lookups on every block, else on the last block alone
  READ_ANY: true;
  READS: true;
  -- without AGES a write leaves every other copy current
  AGES: true;

type
  Client: scalarset(NC);
  SetI: 0..NSET-1;
  WayI: 0..NW-1;
  -- way w of set s sits in bank w xor s, so the two ways of a set are in
  -- different banks and each bank holds one way of every set
  BankI: 0..NBANK-1;
  Blk: 0..NB-1;
  Ent: 0..NE-1;
  VbI: 0..NVB-1;
  -- age of an entry copy: 0 holds the last write, 1 is older
  Age: 0..1;
  Word: array[Ent] of Age;
  Mask: array[WayI] of boolean;
  -- a way that frees is withheld while its claim is decided
  ClaimSt: enum {UNCLAIMED, DECIDING, CLAIMED};
  -- place in the park order of PARK_WAY and PARK_VCRD, 0 when not parked
  Rank: 0..NC;

  -- KREAD leaves the entry as it was (a non-owner's write-back, say)
  Kind: enum {KLOOK, KREAD, KRES};

  -- a pass; D0 reads the set's flags, and what D1 derives from them is kept
  Pass: record
    valid: boolean;
    c: Client;
    kind: Kind;
    b: Blk;
    e: Ent;
    hit: boolean;
    hpend: boolean;
    way: WayI;
    vok: boolean;
    data: Word;
    mask: Mask;
  end;

  Way: record
    valid: boolean;
    tag: Blk;
    dirty: boolean;
    pend: boolean;
    prot: 0..NC;
    data: Word;
    claim: ClaimSt;
    claimer: Client;
  end;

  WBuf: record
    valid: boolean;
    s: SetI;
    data: Word;
  end;

  FillSt: enum {FNONE, FQ, FR, FD};
  Fill: record
    st: FillSt;
    b: Blk;
    data: Word;
    vb: VbI;
    hasv: boolean;
  end;

  -- pvh_dmem block buffer: a victim awaiting readout and write-back, or
  -- posted entry writes merged per block
  VBuf: record
    valid: boolean;
    b: Blk;
    rd: boolean;
    s: SetI;
    w: WayI;
    strb: array[Ent] of boolean;
    data: Word;
  end;

  CSt: enum {CIDLE, CWANT, CPIPE, CPARK, CWAIT};
  ParkOn: enum {PFILL, PWAY, PVCRD};
  ClientRec: record
    st: CSt;
    kind: Kind;
    b: Blk;
    e: Ent;
    park: ParkOn;
    ps: SetI;
    pw: WayI;
    protw: boolean;
    prs: SetI;
    prw: WayI;
    rank: Rank;
  end;

var
  cache: array[SetI] of array[WayI] of Way;
  plru: array[SetI] of WayI;
  wbuf: array[BankI] of WBuf;
  fill: array[SetI] of array[WayI] of Fill;
  vbuf: array[VbI] of VBuf;
  mem: array[Blk] of Word;
  cl: array[Client] of ClientRec;
  d1: Pass;
  d2: Pass;
  d3: Pass;
  classmask: array[Client] of Mask;
  writesleft: 0..NWRITE;
  wakeheld: boolean;
  reserved: boolean;
  reservedfor: Client;
  stolen: boolean;

-- ---------------------------------------------------------------------
-- helpers
-- ---------------------------------------------------------------------

-- blocks 0..2 share set 0, so that set takes victims
function setof(b: Blk): SetI;
begin
  if b = NB - 1 then return NSET - 1; else return 0; end;
end;

function bankof(s: SetI; w: WayI): BankI;
begin
  if s = w then return 0; else return 1; end;
end;

-- the way of set s that bank k holds
function wayof(k: BankI; s: SetI): WayI;
begin
  if k = s then return 0; else return 1; end;
end;

function candidate(s: SetI; w: WayI): boolean;
begin
  return !cache[s][w].pend & cache[s][w].prot = 0;
end;

-- a candidate that client c may take under mask m; a claimed way is
-- withheld from every pass but its claimer's
function victimfor(c: Client; m: Mask; s: SetI; w: WayI): boolean;
begin
  if !candidate(s, w) then return false; end;
  if !WAYPART then return true; end;
  if !m[w] then return false; end;
  if !CLAIMS then return true; end;
  return cache[s][w].claim = UNCLAIMED
    | (cache[s][w].claim = CLAIMED & cache[s][w].claimer = c);
end;

function vbfree(): boolean;
begin
  return exists i: VbI do !vbuf[i].valid end;
end;

-- a free buffer entry that client c may take
function creditfor(c: Client): boolean;
begin
  return vbfree() & (!WAYPART | !reserved | reservedfor = c);
end;

function maskbit(v: 0..NMASK; w: WayI): boolean;
var x: 0..NMASK;
begin
  x := v;
  for i: WayI do
    if i < w then x := x / 2; end;
  end;
  return x % 2 = 1;
end;

-- a pass in D1..D3 that read another mask than its class now has
function stalepass(): boolean;
begin
  return (d1.valid & d1.mask != classmask[d1.c])
    | (d2.valid & d2.mask != classmask[d2.c])
    | (d3.valid & d3.mask != classmask[d3.c]);
end;

function vbof(b: Blk): boolean;
begin
  return exists i: VbI do vbuf[i].valid & vbuf[i].b = b end;
end;

-- stall rule 1: one pass per set in D1..D3 or in a write buffer
function setbusy(s: SetI): boolean;
begin
  return (d1.valid & setof(d1.b) = s) | (d2.valid & setof(d2.b) = s)
    | (d3.valid & setof(d3.b) = s)
    | exists k: BankI do wbuf[k].valid & wbuf[k].s = s end;
end;

-- a write ages every other copy of the entry
procedure age(b: Blk; e: Ent);
begin
  if !AGES then return; end;
  mem[b][e] := 1;
  for s: SetI do
    for w: WayI do
      if cache[s][w].valid & cache[s][w].tag = b & !isundefined(cache[s][w].data[e]) then
        cache[s][w].data[e] := 1;
      end;
      if fill[s][w].st = FD & fill[s][w].b = b then
        fill[s][w].data[e] := 1;
      end;
      if fill[s][w].st = FR & fill[s][w].b = b then
        fill[s][w].data[e] := 1;
      end;
    end;
  end;
  for k: BankI do
    if wbuf[k].valid & cache[wbuf[k].s][wayof(k, wbuf[k].s)].valid
       & cache[wbuf[k].s][wayof(k, wbuf[k].s)].tag = b then
      wbuf[k].data[e] := 1;
    end;
  end;
  for i: VbI do
    if vbuf[i].valid & vbuf[i].b = b & !isundefined(vbuf[i].data[e]) then
      vbuf[i].data[e] := 1;
    end;
  end;
  if d1.valid & d1.b = b & !isundefined(d1.data[e]) then d1.data[e] := 1; end;
  if d2.valid & d2.b = b & !isundefined(d2.data[e]) then d2.data[e] := 1; end;
  if d3.valid & d3.b = b & !isundefined(d3.data[e]) then d3.data[e] := 1; end;
end;

procedure clearpass(var p: Pass);
begin
  undefine p;
  p.valid := false;
end;

procedure replay(c: Client);
begin
  cl[c].st := CWANT;
end;

-- park order: a pass joins at the back and the ones behind it move up
procedure enqueue(c: Client);
var n: Rank;
begin
  if WAYPART then
    n := 0;
    for x: Client do
      if x != c & cl[x].rank > 0 then n := n + 1; end;
    end;
    cl[c].rank := n + 1;
  end;
end;

procedure dequeue(c: Client);
begin
  if WAYPART & cl[c].rank > 0 then
    for x: Client do
      if cl[x].rank > cl[c].rank then cl[x].rank := cl[x].rank - 1; end;
    end;
    cl[c].rank := 0;
  end;
end;

procedure park(c: Client; on: ParkOn; s: SetI; w: WayI);
begin
  cl[c].st := CPARK;
  cl[c].park := on;
  cl[c].ps := s;
  if on = PFILL then cl[c].pw := w; else enqueue(c); end;
end;

procedure unpark(c: Client);
begin
  dequeue(c);
  cl[c].st := CWANT;
  undefine cl[c].park;
  undefine cl[c].ps;
end;

procedure wakeway(s: SetI);
begin
  for c2: Client do
    if cl[c2].st = CPARK & cl[c2].park = PWAY & cl[c2].ps = s then
      unpark(c2);
    end;
  end;
end;

function waitsfor(c: Client; s: SetI; w: WayI): boolean;
begin
  return cl[c].st = CPARK & cl[c].park = PWAY & cl[c].ps = s & classmask[c][w];
end;

-- the longest parked pass for a victim on set s whose mask holds way w
function oldestfor(c: Client; s: SetI; w: WayI): boolean;
begin
  return waitsfor(c, s, w)
    & !exists x: Client do x != c & waitsfor(x, s, w) & cl[x].rank < cl[c].rank end;
end;

procedure decide(s: SetI; w: WayI);
begin
  cache[s][w].claim := UNCLAIMED;
  undefine cache[s][w].claimer;
  for c: Client do
    if cache[s][w].claim = UNCLAIMED & oldestfor(c, s, w) then
      cache[s][w].claim := CLAIMED;
      cache[s][w].claimer := c;
      if CLAIMS then unpark(c); end;
    end;
  end;
end;

-- way w of set s has become a candidate. Without CLAIMS every waiter
-- wakes, and the claim is kept only to check that its holder gets the way.
procedure freed(s: SetI; w: WayI);
begin
  if !WAYPART then
    wakeway(s);
  elsif CLAIMS then
    assert cache[s][w].claim = UNCLAIMED "a claimed way freed again";
    cache[s][w].claim := DECIDING;
  else
    decide(s, w);
    wakeway(s);
  end;
end;

procedure dropclaim(c: Client);
begin
  if WAYPART then
    for s: SetI do
      for w: WayI do
        if cache[s][w].claim = CLAIMED & cache[s][w].claimer = c then
          undefine cache[s][w].claimer;
          if CLAIMS then
            cache[s][w].claim := DECIDING;
          else
            cache[s][w].claim := UNCLAIMED;
          end;
        end;
      end;
    end;
  end;
end;

function holdsclaim(c: Client): boolean;
begin
  return exists s: SetI do exists w: WayI do
    cache[s][w].claim = CLAIMED & cache[s][w].claimer = c end end;
end;

function oldestvcrd(c: Client): boolean;
begin
  return cl[c].st = CPARK & cl[c].park = PVCRD
    & !exists x: Client do x != c & cl[x].st = CPARK & cl[x].park = PVCRD
        & cl[x].rank < cl[c].rank end;
end;

-- a free credit goes to the pass that parked for one first
procedure givecredit();
begin
  if WAYPART & !reserved & vbfree() then
    for c: Client do
      if !reserved & oldestvcrd(c) then
        reserved := true;
        reservedfor := c;
        unpark(c);
      end;
    end;
  end;
end;

procedure usecredit(c: Client);
begin
  if WAYPART & reserved & reservedfor = c then
    reserved := false;
    undefine reservedfor;
  end;
end;

procedure dropcredit(c: Client);
begin
  if WAYPART & reserved & reservedfor = c then
    reserved := false;
    undefine reservedfor;
    givecredit();
  end;
end;

-- the wake of a mask write: every pass parked for a victim replays, and a
-- claim on a way outside its claimer's mask goes to the next waiter
procedure maskwake();
begin
  for c: Client do
    if cl[c].st = CPARK & cl[c].park = PWAY then unpark(c); end;
  end;
  for s: SetI do
    for w: WayI do
      if cache[s][w].claim = CLAIMED & !classmask[cache[s][w].claimer][w] then
        undefine cache[s][w].claimer;
        if CLAIMS then
          cache[s][w].claim := DECIDING;
        else
          cache[s][w].claim := UNCLAIMED;
        end;
      end;
    end;
  end;
end;

-- the pass has left D3
procedure passdone(c: Client);
begin
  if cl[c].protw then
    assert cache[cl[c].prs][cl[c].prw].prot > 0 "protection count underflow";
    cache[cl[c].prs][cl[c].prw].prot := cache[cl[c].prs][cl[c].prw].prot - 1;
    if cache[cl[c].prs][cl[c].prw].prot = 0 then
      freed(cl[c].prs, cl[c].prw);
    end;
    cl[c].protw := false;
    undefine cl[c].prs;
    undefine cl[c].prw;
  end;
end;

-- ---------------------------------------------------------------------
-- D3: decision, entry write, tag write, parks
-- ---------------------------------------------------------------------

-- Flags seen here already include this cycle's installs and credit
-- returns, which is what the re-check before parking needs. Without
-- RECHECK the park follows what D0 read.
procedure stage3();
var p: Pass; s: SetI; w: WayI; c: Client; nw: Word; old: Blk;
    olddirty: boolean; vi: VbI; got: boolean; avail: boolean;
begin
  p := d3;
  if p.valid then
    c := p.c;
    s := setof(p.b);
    passdone(c);

    -- a claim or a reserved credit is kept only by an allocation, or by a
    -- claimer that waits for a credit
    if p.hit | p.kind = KRES | !p.vok then
      dropclaim(c);
    end;
    if p.hit then
      dropcredit(c);
    end;

    if p.hit & p.hpend then
      -- way is waiting for its fill
      w := p.way;
      if RECHECK & !cache[s][w].pend then
        replay(c);
      else
        park(c, PFILL, s, w);
      end;

    elsif p.hit then
      w := p.way;
      if p.kind != KRES then
        assert p.data[p.e] = 0 "lookup reads a stale entry";
      end;
      nw := p.data;
      if p.kind != KREAD then
        age(p.b, p.e);
        nw[p.e] := 0;
        cache[s][w].dirty := true;
      end;
      assert !wbuf[bankof(s, w)].valid "write buffer still full at the D3 write";
      wbuf[bankof(s, w)].valid := true;
      wbuf[bankof(s, w)].s := s;
      wbuf[bankof(s, w)].data := nw;
      if w = 0 then plru[s] := 1; else plru[s] := 0; end;
      if p.kind = KLOOK then
        cl[c].st := CWAIT;
      elsif p.kind = KREAD then
        cl[c].st := CIDLE;
        undefine cl[c].kind;
        undefine cl[c].b;
        undefine cl[c].e;
      else
        cl[c].st := CIDLE;
        undefine cl[c].kind;
        undefine cl[c].b;
        undefine cl[c].e;
      end;

    elsif p.kind = KRES then
      -- blind write to an uncached block goes to pvh_dmem
      got := false;
      for i: VbI do
        if !got & vbuf[i].valid & vbuf[i].b = p.b then
          got := true;
          age(p.b, p.e);
          vbuf[i].strb[p.e] := true;
          vbuf[i].data[p.e] := 0;
        end;
      end;
      if got then
        dropcredit(c);
      elsif creditfor(c) then
        usecredit(c);
        for i: VbI do
          if !got & !vbuf[i].valid then
            got := true;
            age(p.b, p.e);
            undefine vbuf[i];
            vbuf[i].valid := true;
            vbuf[i].b := p.b;
            vbuf[i].rd := false;
            for e: Ent do vbuf[i].strb[e] := false; end;
            vbuf[i].strb[p.e] := true;
            vbuf[i].data[p.e] := 0;
          end;
        end;
      end;
      if got then
        cl[c].st := CIDLE;
        undefine cl[c].kind;
        undefine cl[c].b;
        undefine cl[c].e;
      elsif RECHECK & creditfor(c) then
        replay(c);
      else
        park(c, PVCRD, s, 0);
      end;

    elsif !p.vok then
      -- no victim candidate in the set, re-checked under the pass's mask
      dropcredit(c);
      avail := exists x: WayI do victimfor(c, p.mask, s, x) end;
      if RECHECK & avail then
        replay(c);
      else
        park(c, PWAY, s, 0);
      end;

    else
      w := p.way;
      olddirty := cache[s][w].valid & cache[s][w].dirty;
      if olddirty & !creditfor(c) then
        park(c, PVCRD, s, 0);
      else
        assert candidate(s, w) "victim no longer a candidate in D3";
        -- the way was owed to another pass; one that waits for this very
        -- block is served by this fill instead
        if WAYPART & (cache[s][w].claim = DECIDING
           | (cache[s][w].claim = CLAIMED & cache[s][w].claimer != c
              & cl[cache[s][w].claimer].b != p.b)) then
          stolen := true;
        end;
        if WAYPART & cache[s][w].claim = CLAIMED & cache[s][w].claimer = c then
          cache[s][w].claim := UNCLAIMED;
          undefine cache[s][w].claimer;
        end;
        dropclaim(c);
        if olddirty then usecredit(c); else dropcredit(c); end;
        -- allocate: tag written, way pending, victim handed to pvh_dmem
        got := false;
        if olddirty then
          old := cache[s][w].tag;
          for i: VbI do
            if !got & !vbuf[i].valid then
              got := true;
              vi := i;
              undefine vbuf[i];
              vbuf[i].valid := true;
              vbuf[i].b := old;
              vbuf[i].rd := true;
              vbuf[i].s := s;
              vbuf[i].w := w;
              for e: Ent do vbuf[i].strb[e] := false; end;
            end;
          end;
        end;
        cache[s][w].valid := true;
        cache[s][w].tag := p.b;
        cache[s][w].dirty := false;
        cache[s][w].pend := true;
        cache[s][w].prot := 0;
        if !olddirty then undefine cache[s][w].data; end;
        if w = 0 then plru[s] := 1; else plru[s] := 0; end;
        fill[s][w].st := FQ;
        fill[s][w].b := p.b;
        undefine fill[s][w].data;
        fill[s][w].hasv := olddirty;
        if olddirty then fill[s][w].vb := vi; else undefine fill[s][w].vb; end;
        park(c, PFILL, s, w);

        -- trackers of this block that wait for a victim or a credit now
        -- wait for this fill instead, and count toward its protection
        if WAYPART then
          for c2: Client do
            if c2 != c & cl[c2].st != CIDLE & cl[c2].b = p.b
               & ((cl[c2].st = CPARK & (cl[c2].park = PWAY | cl[c2].park = PVCRD))
                  | (cl[c2].st = CWANT
                     & (holdsclaim(c2) | (reserved & reservedfor = c2)))) then
              dequeue(c2);
              cl[c2].st := CPARK;
              cl[c2].park := PFILL;
              cl[c2].ps := s;
              cl[c2].pw := w;
              dropclaim(c2);
              dropcredit(c2);
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- ---------------------------------------------------------------------
-- start state
-- ---------------------------------------------------------------------

startstate
begin
  for s: SetI do
    plru[s] := 0;
    for w: WayI do
      undefine cache[s][w];
      cache[s][w].valid := false;
      cache[s][w].dirty := false;
      cache[s][w].pend := false;
      cache[s][w].prot := 0;
      cache[s][w].claim := UNCLAIMED;
      undefine fill[s][w];
      fill[s][w].st := FNONE;
    end;
  end;
  for k: BankI do
    undefine wbuf[k];
    wbuf[k].valid := false;
  end;
  for i: VbI do
    undefine vbuf[i];
    vbuf[i].valid := false;
  end;
  for b: Blk do
    for e: Ent do mem[b][e] := 0; end;
  end;
  for c: Client do
    undefine cl[c];
    cl[c].st := CIDLE;
    cl[c].protw := false;
    cl[c].rank := 0;
    for w: WayI do classmask[c][w] := true; end;
  end;
  clearpass(d1);
  clearpass(d2);
  clearpass(d3);
  if WAYPART then writesleft := NWRITE; else writesleft := 0; end;
  wakeheld := false;
  reserved := false;
  undefine reservedfor;
  stolen := false;
end;

-- ---------------------------------------------------------------------
-- trackers: new lookups, later resolutions
-- ---------------------------------------------------------------------

-- block 0 carries two lines in one word, the others one line each
ruleset c: Client; b: Blk; e: Ent; k: Kind do
  rule "tracker starts on a line"
    cl[c].st = CIDLE & (e = 0 | b = 0) & k != KRES
    & (READ_ANY | k = KLOOK | (READS & b = NB - 1))
    & !exists x: Client do cl[x].st != CIDLE & cl[x].b = b & cl[x].e = e end
  ==>
  begin
    if WRITE_IDLE then writesleft := 0; end;
    cl[c].st := CWANT;
    cl[c].kind := k;
    cl[c].b := b;
    cl[c].e := e;
  end;
end;

ruleset c: Client do
  rule "tracker finishes after its lookup"
    cl[c].st = CWAIT
  ==>
  begin
    cl[c].st := CIDLE;
    undefine cl[c].kind;
    undefine cl[c].b;
    undefine cl[c].e;
  end;

  rule "tracker resolves"
    POSTED & cl[c].st = CWAIT
  ==>
  begin
    cl[c].st := CWANT;
    cl[c].kind := KRES;
  end;
end;

-- Software writes a class mask between two cycles. Passes that enter D0
-- after it read the new mask. With LATEWAKE its wake waits until no pass
-- that read the old mask is left in D1..D3.
ruleset c: Client; v: 1..NMASK do
  rule "class mask write"
    WAYPART & writesleft > 0
  ==>
  begin
    writesleft := writesleft - 1;
    for w: WayI do classmask[c][w] := maskbit(v, w); end;
    if LATEWAKE & stalepass() then
      wakeheld := true;
    else
      maskwake();
    end;
  end;
end;

-- choices that change something, to keep the clock rule's fan-out small
function eligible(x: 0..NC): boolean;
var n: 0..NC; ok: boolean;
begin
  n := 0;
  ok := false;
  for c: Client do
    n := n + 1;
    if n = x & cl[c].st = CWANT & !setbusy(setof(cl[c].b)) then ok := true; end;
  end;
  return ok;
end;

function fillready(r: 0..NSET*NW): boolean;
var k: 0..NSET*NW; ok: boolean;
begin
  k := 0;
  ok := false;
  for s: SetI do
    for w: WayI do
      k := k + 1;
      if k = r & fill[s][w].st = FR then ok := true; end;
    end;
  end;
  return ok;
end;

-- ---------------------------------------------------------------------
-- one clock cycle: x picks the D0 client (0 for none), r the fill whose
-- memory data comes back (0 for none), acc whether pvh_axim takes the
-- ready dmem write
-- ---------------------------------------------------------------------

ruleset x: 0..NC; r: 0..NSET*NW; acc: boolean do
  rule "clock"
    (x = 0 | eligible(x)) & (r = 0 | fillready(r))
    & (!acc | exists i: VbI do vbuf[i].valid & !vbuf[i].rd end)
  ==>
  var d1hold: boolean; port: array[BankI] of boolean; p: Pass; c: Client;
      s: SetI; n: 0..NC; k: 0..NSET*NW; vs: SetI; vw: WayI; issue: boolean;
  begin
    for kb: BankI do port[kb] := false; end;

    -- stall rule 2: D3 writes a bank whose buffer is still full while D1
    -- reads that bank, so D1 holds and the buffer drains
    d1hold := d3.valid & d3.hit & !d3.hpend & wbuf[bankof(setof(d3.b), d3.way)].valid
      & d1.valid & d1.hit & !d1.hpend
      & bankof(setof(d1.b), d1.way) = bankof(setof(d3.b), d3.way);

    -- D0 reads the flags as they stand at the start of the cycle
    issue := false;
    if x > 0 & !d1hold then
      n := 0;
      for c2: Client do
        n := n + 1;
        if n = x & cl[c2].st = CWANT & !setbusy(setof(cl[c2].b)) then
          issue := true;
          c := c2;
          s := setof(cl[c2].b);
          undefine p;
          p.valid := true;
          p.c := c;
          p.kind := cl[c].kind;
          p.b := cl[c].b;
          p.e := cl[c].e;
          p.hit := false;
          p.hpend := false;
          p.vok := false;
          if WAYPART then p.mask := classmask[c]; end;
          for w2: WayI do
            if cache[s][w2].valid & cache[s][w2].tag = p.b then
              p.hit := true;
              p.hpend := cache[s][w2].pend;
              p.way := w2;
            end;
          end;
          -- victim: an empty way, else the PLRU way if it is a
          -- candidate, else any candidate, all within the class mask
          if !p.hit then
            for w2: WayI do
              if !cache[s][w2].valid & !p.vok & victimfor(c, p.mask, s, w2) then
                p.vok := true;
                p.way := w2;
              end;
            end;
            if !p.vok & victimfor(c, p.mask, s, plru[s]) then
              p.vok := true;
              p.way := plru[s];
            end;
            for w2: WayI do
              if !p.vok & victimfor(c, p.mask, s, w2) then
                p.vok := true;
                p.way := w2;
              end;
            end;
          end;
        end;
      end;
    end;

    -- claims of the ways freed last cycle, with the masks as they are now
    if WAYPART & CLAIMS then
      for s2: SetI do
        for w2: WayI do
          if cache[s2][w2].claim = DECIDING then decide(s2, w2); end;
        end;
      end;
    end;

    -- D1 reads the hit way's word from its bank
    if d1.valid & !d1hold & d1.hit & !d1.hpend then
      port[bankof(setof(d1.b), d1.way)] := true;
      for e: Ent do d1.data[e] := cache[setof(d1.b)][d1.way].data[e]; end;
    end;

    -- write buffers drain when the bank's port is free
    for kb: BankI do
      if wbuf[kb].valid & !port[kb] then
        cache[wbuf[kb].s][wayof(kb, wbuf[kb].s)].data := wbuf[kb].data;
        undefine wbuf[kb];
        wbuf[kb].valid := false;
        port[kb] := true;
      end;
    end;

    -- victim readout into the dmem buffer
    for i: VbI do
      if vbuf[i].valid & vbuf[i].rd then
        vs := vbuf[i].s;
        vw := vbuf[i].w;
        if !port[bankof(vs, vw)] then
          port[bankof(vs, vw)] := true;
          for e: Ent do
            if !vbuf[i].strb[e] then vbuf[i].data[e] := cache[vs][vw].data[e]; end;
            vbuf[i].strb[e] := true;
          end;
          vbuf[i].rd := false;
          undefine vbuf[i].s;
          undefine vbuf[i].w;
          -- the new block may now be written into the way
          fill[vs][vw].hasv := false;
          undefine fill[vs][vw].vb;
        end;
      end;
    end;

    -- fill installs take a free port and no pass
    for s2: SetI do
      for w2: WayI do
        if fill[s2][w2].st = FD & !port[bankof(s2, w2)] then
          if !fill[s2][w2].hasv then
            port[bankof(s2, w2)] := true;
            cache[s2][w2].data := fill[s2][w2].data;
            cache[s2][w2].pend := false;
            undefine fill[s2][w2];
            fill[s2][w2].st := FNONE;
            -- release the passes parked on this fill and protect the way
            -- until they have replayed
            n := 0;
            for c2: Client do
              if cl[c2].st = CPARK & cl[c2].park = PFILL & cl[c2].ps = s2 & cl[c2].pw = w2 then
                cl[c2].st := CWANT;
                undefine cl[c2].park;
                undefine cl[c2].ps;
                undefine cl[c2].pw;
                cl[c2].protw := true;
                cl[c2].prs := s2;
                cl[c2].prw := w2;
                n := n + 1;
              end;
            end;
            cache[s2][w2].prot := n;
            if n = 0 then freed(s2, w2); end;
          end;
        end;
      end;
    end;

    -- pvh_axim takes a ready dmem write, whose credit returns
    if acc then
      for i: VbI do
        if vbuf[i].valid & !vbuf[i].rd then
          for e: Ent do
            if vbuf[i].strb[e] then mem[vbuf[i].b][e] := vbuf[i].data[e]; end;
          end;
          undefine vbuf[i];
          vbuf[i].valid := false;
          if WAYPART then
            givecredit();
          else
            for c2: Client do
              if cl[c2].st = CPARK & cl[c2].park = PVCRD then
                cl[c2].st := CWANT;
                undefine cl[c2].park;
                undefine cl[c2].ps;
              end;
            end;
          end;
        end;
      end;
    end;

    -- D3
    stage3();

    -- memory data for one fill
    if r > 0 then
      k := 0;
      for s2: SetI do
        for w2: WayI do
          k := k + 1;
          if k = r & fill[s2][w2].st = FR then
            fill[s2][w2].st := FD;
          end;
        end;
      end;
    end;

    -- a fill starts once no write of its block is queued; memory is read
    -- at issue because pvh_axim orders a read behind older writes
    for s2: SetI do
      for w2: WayI do
        if fill[s2][w2].st = FQ & !vbof(fill[s2][w2].b) then
          fill[s2][w2].st := FR;
          fill[s2][w2].data := mem[fill[s2][w2].b];
        end;
      end;
    end;

    -- advance
    if d1hold then
      d3 := d2;
      clearpass(d2);
    else
      d3 := d2;
      d2 := d1;
      if issue then
        cl[c].st := CPIPE;
        d1 := p;
      else
        clearpass(d1);
      end;
    end;

    -- a held mask wake goes out once the last pass that read the old
    -- mask has left D3
    if WAYPART & wakeheld then
      if !stalepass() then
        wakeheld := false;
        maskwake();
      end;
    end;
  end;
end;

-- ---------------------------------------------------------------------
-- properties
-- ---------------------------------------------------------------------

invariant "cache never holds a stale entry"
  forall s: SetI do
    forall w: WayI do
      (cache[s][w].valid & !cache[s][w].pend
       & !(wbuf[bankof(s, w)].valid & wbuf[bankof(s, w)].s = s))
        -> forall e: Ent do cache[s][w].data[e] = 0 end
    end
  end;

invariant "write buffers hold the last write"
  forall k: BankI do
    wbuf[k].valid -> forall e: Ent do wbuf[k].data[e] = 0 end
  end;

invariant "an uncached block's entries are in memory or in pvh_dmem"
  forall b: Blk do
    (!exists s: SetI do exists w: WayI do cache[s][w].valid & cache[s][w].tag = b end end)
    -> forall e: Ent do
         mem[b][e] = 0
         | exists i: VbI do vbuf[i].valid & vbuf[i].b = b
             & (vbuf[i].rd | (vbuf[i].strb[e] & vbuf[i].data[e] = 0)) end
       end
  end;

-- a parked pass waits only for an event that is still to come, and that
-- event wakes it
invariant "no pass parks on something that already happened"
  forall c: Client do
    cl[c].st = CPARK ->
      ((cl[c].park = PFILL & cache[cl[c].ps][cl[c].pw].pend
        & cache[cl[c].ps][cl[c].pw].tag = cl[c].b)
       | (cl[c].park = PWAY
          & ((!exists w: WayI do victimfor(c, classmask[c], cl[c].ps, w) end)
             | wakeheld))
       | (cl[c].park = PVCRD & !creditfor(c)))
  end;

invariant "no pass takes a way owed to another"
  !stolen;

invariant "a claimed way is free, in its claimer's mask, and its claimer is on its way"
  forall s: SetI do
    forall w: WayI do
      (CLAIMS & cache[s][w].claim != UNCLAIMED -> candidate(s, w))
      & (CLAIMS & cache[s][w].claim = CLAIMED ->
           (classmask[cache[s][w].claimer][w] | wakeheld)
           & (cl[cache[s][w].claimer].st = CWANT
            | cl[cache[s][w].claimer].st = CPIPE
            | (cl[cache[s][w].claimer].st = CPARK
               & cl[cache[s][w].claimer].park = PVCRD))
           & setof(cl[cache[s][w].claimer].b) = s)
    end
  end;

invariant "a tracker holds at most one claim"
  forall c: Client do
    forall s: SetI do
      forall w: WayI do
        forall s2: SetI do
          forall w2: WayI do
            (cache[s][w].claim = CLAIMED & cache[s][w].claimer = c
             & cache[s2][w2].claim = CLAIMED & cache[s2][w2].claimer = c)
              -> (s = s2 & w = w2)
          end
        end
      end
    end
  end;

invariant "a reserved credit is free and its holder is on its way"
  reserved ->
    (vbfree() & (cl[reservedfor].st = CWANT | cl[reservedfor].st = CPIPE));

invariant "the park order ranks exactly the passes parked for a way or a credit"
  forall c: Client do
    ((cl[c].rank > 0)
      = (WAYPART & cl[c].st = CPARK & (cl[c].park = PWAY | cl[c].park = PVCRD)))
    & forall x: Client do
        (x != c & cl[c].rank > 0) -> cl[x].rank != cl[c].rank
      end
  end;

liveness "every pass completes"
  forall c: Client do cl[c].st = CIDLE end;
