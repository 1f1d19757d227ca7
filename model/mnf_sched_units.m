-- Channel units, multi-plane program groups, the lock on the other LUN of a
-- target, suspend and the next page or group of a cache-program chain: one
-- channel, LUNs 0 and 1 on one target, LUN 2 on another, four units, two
-- units a page

const
  NLUN: 3;
  NCMD: 12;
  UNITS: 4;
  PAGE: 2;
  MAXGRP: 3;
  FIFO: 2;
  OPQ: 2;
  -- the rule under test; with false the model finds the deadlock
  PAIR_RULE: true;
  -- a program that would open a group waits for a busy other LUN instead
  -- of going alone, and that LUN gets nothing new meanwhile
  WAIT_RULE: true;
  -- a program that would open a group waits while another LUN of the
  -- channel forms one, instead of going alone
  FORM_RULE: true;
  -- at most one staging job of the channel holds part of a page, and it gets
  -- every unit the stager wins until it has its page
  PART_RULE: true;
  -- a read queued behind a running program suspends it once, when the LUN
  -- has no staged page, and takes the LUN's next read while suspended
  SUSPEND_RULE: true;
  -- the next page of a chain stages while its LUN programs, only with no
  -- read queued for the LUN unless it has aged, never while the LUN is
  -- suspended, and is loaded ahead of reads
  CACHE_RULE: true;
  -- the next page of a chain may open a multi-plane group, which seq loads
  -- into the die's cache registers while the group before it is in the array
  CHAIN_GROUP_RULE: true;

type
  lun_t: 0..NLUN-1;
  tag_t: 0..NCMD-1;
  tagx_t: 0..NCMD;
  unit_t: 0..UNITS;
  fifo_t: 0..FIFO-1;
  fifon_t: 0..FIFO;
  opq_t: 0..OPQ-1;
  opqn_t: 0..OPQ;
  grp_t: 0..MAXGRP;
  kind_t: enum {K_READ, K_PROG};
  -- queued, staging (taking its units one at a time), fetching with all its
  -- units, staged and waiting in its slot, in the channel queue, in seq, done
  cst_t: enum {C_QUEUED, C_STAGING, C_FETCH, C_HELD, C_FLUSH, C_LOP, C_SEQ, C_DONE};
  -- seq context of one LUN
  dst_t: enum {D_IDLE, D_RCMD, D_RBUSY, D_RSTAT, D_RALLOC, D_ROUT, D_RDMA,
               D_PDATA, D_GROUP, D_PBUSY, D_PSTAT};
  -- cache registers of the die behind a running program: empty, part of a
  -- group loaded, the whole page or group loaded
  creg_t: enum {CR_EMPTY, CR_PART, CR_FULL};

  cmd_rec: record
    st: cst_t;
    kind: kind_t;
    lun: lun_t;
    more: boolean;
    last: boolean;
    units: unit_t;
  end;

var
  cmd: array [tag_t] of cmd_rec;
  -- sched
  grp: array [lun_t] of boolean;
  gcnt: array [lun_t] of grp_t;
  -- a chained group loads behind a running one, so a LUN can hold two groups
  ops: array [lun_t] of 0..2*MAXGRP;
  wrun: array [lun_t] of boolean;
  pwait: array [lun_t] of boolean;
  fwait: array [lun_t] of boolean;
  susp: array [lun_t] of boolean;
  nsusp: array [lun_t] of boolean;
  -- channel queue and seq
  fifo: array [fifo_t] of tag_t;
  fifo_n: fifon_t;
  opq: array [lun_t] of array [opq_t] of tag_t;
  opq_n: array [lun_t] of opqn_t;
  dst: array [lun_t] of dst_t;
  lock: array [lun_t] of boolean;
  members: array [lun_t] of array [grp_t] of tagx_t;
  creg: array [lun_t] of creg_t;
  cached: array [lun_t] of array [grp_t] of tagx_t;
  -- unit allocator; turn gives the stager the next contested unit
  free: unit_t;
  turn: boolean;

function other(l: lun_t): lun_t;
begin
  if l = 0 then return 1; elsif l = 1 then return 0; else return 2; end;
end;

function paired(l: lun_t): boolean;
begin
  return l != 2;
end;

-- Head of a LUN's list in fetch order
function head(l: lun_t): tagx_t;
begin
  for t: tag_t do
    if cmd[t].lun = l & cmd[t].st = C_QUEUED then
      return t;
    end;
  end;
  return NCMD;
end;

function next_after(l: lun_t; h: tag_t): tagx_t;
begin
  for t: tag_t do
    if t > h & cmd[t].lun = l & cmd[t].st = C_QUEUED then
      return t;
    end;
  end;
  return NCMD;
end;

function staging(l: lun_t): boolean;
begin
  for t: tag_t do
    if cmd[t].lun = l & (cmd[t].st = C_STAGING | cmd[t].st = C_FETCH) then
      return true;
    end;
  end;
  return false;
end;

function slot(l: lun_t): boolean;
begin
  for t: tag_t do
    if cmd[t].lun = l & (cmd[t].st = C_STAGING | cmd[t].st = C_FETCH
                         | cmd[t].st = C_HELD | cmd[t].st = C_FLUSH) then
      return true;
    end;
  end;
  return false;
end;

function held(l: lun_t): tagx_t;
begin
  for t: tag_t do
    if cmd[t].lun = l & cmd[t].st = C_HELD then
      return t;
    end;
  end;
  return NCMD;
end;

function forming(l: lun_t): boolean;
begin
  for t: tag_t do
    if cmd[t].lun = l & (((cmd[t].st = C_STAGING | cmd[t].st = C_FETCH) & cmd[t].more)
                         | cmd[t].st = C_HELD | cmd[t].st = C_FLUSH) then
      return true;
    end;
  end;
  return false;
end;

function program_group(l: lun_t): boolean;
begin
  return grp[l] | forming(l);
end;

-- Another LUN of the channel forms a program group
function form_other(l: lun_t): boolean;
begin
  for o: lun_t do
    if o != l & forming(o) then
      return true;
    end;
  end;
  return false;
end;

-- The other LUN of the target may hold or take units
function pair_busy(l: lun_t): boolean;
var o: lun_t;
begin
  if !paired(l) then
    return false;
  end;
  o := other(l);
  return slot(o) | grp[o] | forming(o) | (ops[o] != 0 & !wrun[o]);
end;

function blocked(l: lun_t): boolean;
begin
  return PAIR_RULE & paired(l) & program_group(other(l));
end;

-- The other LUN of the target waits for this one to be quiet
function waited(l: lun_t): boolean;
begin
  return PAIR_RULE & WAIT_RULE & paired(l) & pwait[other(l)];
end;

-- A read of the LUN is queued
function read_queued(l: lun_t): boolean;
begin
  for t: tag_t do
    if cmd[t].lun = l & cmd[t].st = C_QUEUED & cmd[t].kind = K_READ then
      return true;
    end;
  end;
  return false;
end;

-- A program of the LUN is between sched and the die
function write_queued(l: lun_t): boolean;
begin
  for t: tag_t do
    if cmd[t].lun = l & cmd[t].kind = K_PROG & (cmd[t].st = C_LOP | cmd[t].st = C_SEQ) then
      return true;
    end;
  end;
  return false;
end;

-- An operation of the LUN waits in the channel queue or in seq
function pending(l: lun_t): boolean;
begin
  for f: fifo_t do
    if f < fifo_n & cmd[fifo[f]].lun = l then
      return true;
    end;
  end;
  return opq_n[l] > 0;
end;

-- The LUN's program or group is in its array time with nothing behind it
function running_alone(l: lun_t): boolean;
begin
  return dst[l] = D_PBUSY & !pending(l) & !slot(l) & !grp[l] & creg[l] = CR_EMPTY;
end;

-- The die takes program data into its cache registers while the page or
-- group before it is in the array
function cache_load(l: lun_t): boolean;
begin
  return (dst[l] = D_PBUSY | dst[l] = D_PSTAT) & creg[l] != CR_FULL & opq_n[l] > 0
         & cmd[opq[l][0]].kind = K_PROG;
end;

function lun_free(l: lun_t): boolean;
begin
  return ops[l] = 0 & !slot(l) & !grp[l];
end;

function bus_ok(l: lun_t): boolean;
begin
  return !paired(l) | !lock[other(l)];
end;

function stage_want(): boolean;
begin
  for t: tag_t do
    if cmd[t].st = C_STAGING then
      return true;
    end;
  end;
  return false;
end;

function part_set(t: tag_t): boolean;
begin
  return cmd[t].st = C_STAGING & cmd[t].units > 0;
end;

-- The stager may give its next unit to this job
function stage_pick(t: tag_t): boolean;
begin
  if cmd[t].st != C_STAGING then
    return false;
  end;
  if !PART_RULE | cmd[t].units > 0 then
    return true;
  end;
  for o: tag_t do
    if part_set(o) then
      return false;
    end;
  end;
  return true;
end;

function seq_want(): boolean;
begin
  for l: lun_t do
    if dst[l] = D_RALLOC then
      return true;
    end;
  end;
  return false;
end;

function held_units(): 0..NCMD*PAGE;
var n: 0..NCMD*PAGE;
begin
  n := 0;
  for t: tag_t do
    n := n + cmd[t].units;
  end;
  return n;
end;

procedure push_lop(t: tag_t; last: boolean);
begin
  assert fifo_n < FIFO "channel queue overflow";
  fifo[fifo_n] := t;
  fifo_n := fifo_n + 1;
  cmd[t].st := C_LOP;
  cmd[t].last := last;
  ops[cmd[t].lun] := ops[cmd[t].lun] + 1;
  if cmd[t].kind = K_PROG & last then
    wrun[cmd[t].lun] := true;
  end;
end;

procedure pop_opq(l: lun_t);
begin
  if opq_n[l] > 1 then
    opq[l][0] := opq[l][1];
  else
    undefine opq[l][0];
  end;
  undefine opq[l][1];
  opq_n[l] := opq_n[l] - 1;
end;

procedure finish(t: tag_t);
var l: lun_t;
begin
  l := cmd[t].lun;
  cmd[t].st := C_DONE;
  ops[l] := ops[l] - 1;
  undefine cmd[t].more;
  undefine cmd[t].last;
end;

-- sched dispatch

ruleset l: lun_t do
  rule "dispatch read"
    head(l) != NCMD & cmd[head(l)].kind = K_READ & lun_free(l) & !blocked(l)
    & !waited(l) & fifo_n < FIFO
  ==>
  begin
    push_lop(head(l), true);
  end;

  -- The read behind the program goes once the LUN is suspended. Reads
  -- fetched after a program are its successors in the list, so we take the
  -- first queued read rather than the head.
  rule "suspend"
    SUSPEND_RULE & running_alone(l) & !susp[l] & !nsusp[l] & read_queued(l)
  ==>
  begin
    susp[l] := true;
    nsusp[l] := true;
    dst[l] := D_IDLE;
  end;

  rule "dispatch read while suspended"
    susp[l] & dst[l] = D_IDLE & !pending(l) & read_queued(l) & fifo_n < FIFO
  ==>
  var r: tagx_t;
  begin
    r := NCMD;
    for t: tag_t do
      if r = NCMD & cmd[t].lun = l & cmd[t].st = C_QUEUED & cmd[t].kind = K_READ then
        r := t;
      end;
    end;
    push_lop(r, true);
  end;

  rule "resume"
    susp[l] & dst[l] = D_IDLE & !pending(l)
  ==>
  begin
    susp[l] := false;
    dst[l] := D_PBUSY;
  end;

  -- An aged page stages whatever reads are queued, so both choices are open
  -- whenever a read is queued
  -- The choice to stage or hold is made here, before the first plane. A
  -- group started here takes its later members through "dispatch program"
  -- whatever reads arrive, so it is always completed. A page that would
  -- open a group while the other LUN of its target is busy waits for it,
  -- as a program on an idle LUN does, rather than going alone.
  rule "stage the next cache page"
    CACHE_RULE & head(l) != NCMD & cmd[head(l)].kind = K_PROG & running_alone(l) & !susp[l]
    & !blocked(l) & !waited(l) & !form_other(l) & !(pwait[l] & pair_busy(l))
  ==>
  var h: tag_t;
  var n: tagx_t;
  var more: boolean;
  begin
    h := head(l);
    n := next_after(l, h);
    more := CHAIN_GROUP_RULE & n != NCMD & cmd[n].kind = K_PROG;
    if PAIR_RULE & WAIT_RULE & more & pair_busy(l) then
      pwait[l] := true;
    else
      pwait[l] := false;
      more := more & !(PAIR_RULE & pair_busy(l));
      cmd[h].st := C_STAGING;
      cmd[h].more := more;
      grp[l] := more;
      if more then gcnt[l] := 1; else gcnt[l] := 0; end;
    end;
  end;

  rule "dispatch program"
    head(l) != NCMD & cmd[head(l)].kind = K_PROG & !blocked(l) & !staging(l)
    & (grp[l] | (lun_free(l) & !waited(l) & !(pwait[l] & pair_busy(l))
                 & !(fwait[l] & form_other(l))))
  ==>
  var h: tag_t;
  var n: tagx_t;
  var joins: boolean;
  var more: boolean;
  begin
    h := head(l);
    n := next_after(l, h);
    joins := n != NCMD & cmd[n].kind = K_PROG & gcnt[l] < MAXGRP - 1;
    more := joins & !form_other(l);
    if FORM_RULE & gcnt[l] = 0 & joins & form_other(l) then
      fwait[l] := true;
    elsif PAIR_RULE & WAIT_RULE & gcnt[l] = 0 & pair_busy(l) & more then
      fwait[l] := false;
      pwait[l] := true;
    else
      fwait[l] := false;
      if PAIR_RULE & gcnt[l] = 0 & pair_busy(l) then
        more := false;
      end;
      pwait[l] := false;
      cmd[h].st := C_STAGING;
      cmd[h].more := more;
      grp[l] := more;
      if more then
        gcnt[l] := gcnt[l] + 1;
      else
        gcnt[l] := 0;
      end;
    end;
  end;

  -- seq and the die

  rule "seq takes an operation"
    fifo_n > 0 & cmd[fifo[0]].lun = l & opq_n[l] < OPQ
  ==>
  begin
    opq[l][opq_n[l]] := fifo[0];
    opq_n[l] := opq_n[l] + 1;
    cmd[fifo[0]].st := C_SEQ;
    if fifo_n > 1 then
      fifo[0] := fifo[1];
    else
      undefine fifo[0];
    end;
    undefine fifo[1];
    fifo_n := fifo_n - 1;
  end;

  rule "seq starts"
    (dst[l] = D_IDLE | dst[l] = D_GROUP) & opq_n[l] > 0
    & !(susp[l] & cmd[opq[l][0]].kind = K_PROG)
  ==>
  begin
    if cmd[opq[l][0]].kind = K_READ then
      assert dst[l] = D_IDLE "read inside a program group";
      dst[l] := D_RCMD;
    else
      dst[l] := D_PDATA;
    end;
  end;

  rule "read command"
    dst[l] = D_RCMD & bus_ok(l)
  ==>
  begin
    dst[l] := D_RBUSY;
  end;

  rule "array done"
    dst[l] = D_RBUSY | dst[l] = D_PBUSY
  ==>
  begin
    if dst[l] = D_RBUSY then dst[l] := D_RSTAT; else dst[l] := D_PSTAT; end;
  end;

  rule "read status"
    dst[l] = D_RSTAT & bus_ok(l)
  ==>
  begin
    dst[l] := D_RALLOC;
  end;

  rule "read data out"
    dst[l] = D_ROUT & bus_ok(l)
  ==>
  begin
    dst[l] := D_RDMA;
  end;

  rule "read DMA done"
    dst[l] = D_RDMA
  ==>
  var t: tag_t;
  begin
    t := opq[l][0];
    free := free + cmd[t].units;
    cmd[t].units := 0;
    pop_opq(l);
    finish(t);
    dst[l] := D_IDLE;
  end;

  -- one codeword goes out, and its unit is freed
  rule "program data in"
    dst[l] = D_PDATA & bus_ok(l) & cmd[opq[l][0]].units > 1
  ==>
  var t: tag_t;
  begin
    t := opq[l][0];
    free := free + 1;
    cmd[t].units := cmd[t].units - 1;
  end;

  rule "program data in, last codeword"
    dst[l] = D_PDATA & bus_ok(l) & cmd[opq[l][0]].units = 1
  ==>
  var t: tag_t;
  var g: grp_t;
  begin
    t := opq[l][0];
    free := free + 1;
    cmd[t].units := 0;
    g := 0;
    while members[l][g] != NCMD do g := g + 1; end;
    members[l][g] := t;
    pop_opq(l);
    if cmd[t].last then
      lock[l] := false;
      dst[l] := D_PBUSY;
    else
      lock[l] := true;
      dst[l] := D_GROUP;
    end;
  end;

  -- seq sees the end of the running program only once the page or group
  -- behind it is loaded whole, and that one then goes into the array
  rule "program status"
    dst[l] = D_PSTAT & bus_ok(l) & creg[l] != CR_PART
  ==>
  begin
    for g: grp_t do
      if members[l][g] != NCMD then
        finish(members[l][g]);
        members[l][g] := NCMD;
      end;
    end;
    nsusp[l] := false;
    if creg[l] = CR_FULL then
      for g: grp_t do
        members[l][g] := cached[l][g];
        cached[l][g] := NCMD;
      end;
      creg[l] := CR_EMPTY;
      dst[l] := D_PBUSY;
    else
      wrun[l] := write_queued(l);
      dst[l] := D_IDLE;
    end;
  end;

  -- One codeword of a chained page into the die's cache register
  rule "cache data in"
    CACHE_RULE & cache_load(l) & bus_ok(l) & cmd[opq[l][0]].units > 1
  ==>
  var t: tag_t;
  begin
    t := opq[l][0];
    free := free + 1;
    cmd[t].units := cmd[t].units - 1;
  end;

  rule "cache data in, last codeword"
    CACHE_RULE & cache_load(l) & bus_ok(l) & cmd[opq[l][0]].units = 1
  ==>
  var t: tag_t;
  var g: grp_t;
  begin
    t := opq[l][0];
    free := free + 1;
    cmd[t].units := 0;
    g := 0;
    while cached[l][g] != NCMD do g := g + 1; end;
    cached[l][g] := t;
    pop_opq(l);
    if cmd[t].last then
      lock[l] := false;
      creg[l] := CR_FULL;
    else
      lock[l] := true;
      creg[l] := CR_PART;
    end;
  end;
end;

-- buf: units, data and std

ruleset t: tag_t do
  rule "stager gets a unit"
    stage_pick(t) & free > 0 & (!seq_want() | turn)
  ==>
  begin
    free := free - 1;
    cmd[t].units := cmd[t].units + 1;
    if cmd[t].units = PAGE then
      cmd[t].st := C_FETCH;
    end;
    if seq_want() then
      turn := false;
    end;
  end;

  rule "std"
    cmd[t].st = C_FETCH & fifo_n < FIFO
  ==>
  var l: lun_t;
  var h: tagx_t;
  begin
    l := cmd[t].lun;
    h := held(l);
    if h != NCMD then
      push_lop(h, false);
    end;
    if cmd[t].more then
      cmd[t].st := C_HELD;
    elsif h != NCMD then
      cmd[t].st := C_FLUSH;
    else
      push_lop(t, true);
    end;
  end;

  rule "flush"
    cmd[t].st = C_FLUSH & held(cmd[t].lun) = NCMD & fifo_n < FIFO
  ==>
  begin
    push_lop(t, true);
  end;
end;

-- Allocator: when a read and the stager both wait, the units alternate
ruleset l: lun_t do
  rule "seq gets a unit"
    dst[l] = D_RALLOC & free > 0 & !(stage_want() & turn)
  ==>
  begin
    free := free - 1;
    cmd[opq[l][0]].units := 1;
    dst[l] := D_ROUT;
    if stage_want() then
      turn := true;
    end;
  end;
end;

procedure init();
begin
  -- LUN 0: three programs of one page; LUN 1 (same target): a read, a
  -- program and a read; LUN 2 (other target): a read and two programs of
  -- one page
  for t: tag_t do
    cmd[t].st := C_QUEUED;
    cmd[t].units := 0;
    undefine cmd[t].more;
    undefine cmd[t].last;
  end;
  cmd[0].kind := K_READ; cmd[0].lun := 1;
  cmd[1].kind := K_PROG; cmd[1].lun := 0;
  cmd[2].kind := K_PROG; cmd[2].lun := 0;
  cmd[3].kind := K_PROG; cmd[3].lun := 0;
  cmd[4].kind := K_PROG; cmd[4].lun := 1;
  cmd[5].kind := K_READ; cmd[5].lun := 2;
  cmd[6].kind := K_PROG; cmd[6].lun := 2;
  cmd[7].kind := K_PROG; cmd[7].lun := 2;
  -- a fourth and fifth program of LUN 0 go as the next cache page or
  -- group, a read of LUN 2 suspends that LUN's group, and a read of LUN 0
  -- comes after the chain
  cmd[8].kind := K_PROG; cmd[8].lun := 0;
  cmd[9].kind := K_READ; cmd[9].lun := 2;
  cmd[10].kind := K_PROG; cmd[10].lun := 0;
  cmd[11].kind := K_READ; cmd[11].lun := 0;
  for l: lun_t do
    grp[l] := false;
    gcnt[l] := 0;
    ops[l] := 0;
    wrun[l] := false;
    pwait[l] := false;
    fwait[l] := false;
    susp[l] := false;
    nsusp[l] := false;
    opq_n[l] := 0;
    dst[l] := D_IDLE;
    lock[l] := false;
    creg[l] := CR_EMPTY;
    for g: grp_t do members[l][g] := NCMD; cached[l][g] := NCMD; end;
  end;
  fifo_n := 0;
  free := UNITS;
  turn := false;
end;

startstate
begin
  init();
end;

-- A run that has finished every command starts again, so a state with no
-- rule to leave it is a deadlock.
rule "finished"
  forall t: tag_t do cmd[t].st = C_DONE end
==>
begin
  init();
end;

invariant "units are conserved"
  free + held_units() = UNITS;

invariant "one program group forms per channel"
  forall l: lun_t do forall o: lun_t do
    (l != o & forming(l)) -> !forming(o)
  end end;

invariant "the other LUN of a forming group holds no unit"
  !PAIR_RULE | forall l: lun_t do
    (paired(l) & lock[l] & program_group(l)) ->
      forall t: tag_t do (cmd[t].lun = other(l) & cmd[t].st != C_DONE) -> cmd[t].units = 0 end
  end;

invariant "one staging job holds part of a page"
  !PART_RULE | forall t: tag_t do forall o: tag_t do
    (t != o & part_set(t)) -> !part_set(o)
  end end;

invariant "one LUN of a target waits at a time"
  !(pwait[0] & pwait[1]);

invariant "a suspended LUN has no staged page"
  forall l: lun_t do susp[l] -> !slot(l) end;

invariant "a suspended LUN has nothing in its cache registers"
  forall l: lun_t do susp[l] -> creg[l] = CR_EMPTY end;

invariant "a partly loaded group keeps the other LUN of its target off the bus"
  forall l: lun_t do creg[l] = CR_PART -> lock[l] end;

invariant "a suspended LUN takes only reads"
  forall l: lun_t do
    susp[l] -> forall t: tag_t do
      (cmd[t].lun = l & cmd[t].st = C_LOP) -> cmd[t].kind = K_READ
    end
  end;
