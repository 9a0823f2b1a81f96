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
  end;

  Way: record
    valid: boolean;
    tag: Blk;
    dirty: boolean;
    pend: boolean;
    prot: 0..NC;
    data: Word;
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

function vbfree(): boolean;
begin
  return exists i: VbI do !vbuf[i].valid end;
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

procedure park(c: Client; on: ParkOn; s: SetI; w: WayI);
begin
  cl[c].st := CPARK;
  cl[c].park := on;
  cl[c].ps := s;
  if on = PFILL then cl[c].pw := w; end;
end;

procedure wakeway(s: SetI);
begin
  for c2: Client do
    if cl[c2].st = CPARK & cl[c2].park = PWAY & cl[c2].ps = s then
      cl[c2].st := CWANT;
      undefine cl[c2].park;
      undefine cl[c2].ps;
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
      wakeway(cl[c].prs);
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
      if !got then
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
      elsif RECHECK & vbfree() then
        replay(c);
      else
        park(c, PVCRD, s, 0);
      end;

    elsif !p.vok then
      -- no victim candidate in the set
      avail := exists x: WayI do candidate(s, x) end;
      if RECHECK & avail then
        replay(c);
      else
        park(c, PWAY, s, 0);
      end;

    else
      w := p.way;
      olddirty := cache[s][w].valid & cache[s][w].dirty;
      if olddirty & !vbfree() then
        park(c, PVCRD, s, 0);
      else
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
  end;
  clearpass(d1);
  clearpass(d2);
  clearpass(d3);
end;

-- ---------------------------------------------------------------------
-- trackers: new lookups, later resolutions
-- ---------------------------------------------------------------------

-- block 0 carries two lines in one word, the others one line each
ruleset c: Client; b: Blk; e: Ent; k: Kind do
  rule "tracker starts on a line"
    cl[c].st = CIDLE & (e = 0 | b = 0) & k != KRES
    & !exists x: Client do cl[x].st != CIDLE & cl[x].b = b & cl[x].e = e end
  ==>
  begin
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
    cl[c].st = CWAIT
  ==>
  begin
    cl[c].st := CWANT;
    cl[c].kind := KRES;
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
          for w2: WayI do
            if cache[s][w2].valid & cache[s][w2].tag = p.b then
              p.hit := true;
              p.hpend := cache[s][w2].pend;
              p.way := w2;
            end;
          end;
          -- victim: an empty way, else the PLRU way if it is a
          -- candidate, else any candidate
          if !p.hit then
            for w2: WayI do
              if !cache[s][w2].valid & !p.vok then
                p.vok := true;
                p.way := w2;
              end;
            end;
            if !p.vok & candidate(s, plru[s]) then
              p.vok := true;
              p.way := plru[s];
            end;
            for w2: WayI do
              if !p.vok & candidate(s, w2) then
                p.vok := true;
                p.way := w2;
              end;
            end;
          end;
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
            if n = 0 then wakeway(s2); end;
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
       | (cl[c].park = PWAY & !exists w: WayI do candidate(cl[c].ps, w) end)
       | (cl[c].park = PVCRD & !vbfree()))
  end;

liveness "every pass completes"
  forall c: Client do cl[c].st = CIDLE end;
