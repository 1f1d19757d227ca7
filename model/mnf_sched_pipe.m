-- sched event pipeline, cycle by cycle: one channel, one target, two LUNs,
-- rows 0 and 1 in block 0 and row 2 in block 1, one hazard entry per LUN.
-- A move is represented by its source read, which takes its marks at fetch,
-- waits for a relocation slot in fetch order and then sits in the recovery
-- table of its LUN. Once that read has ended, the move may need one recovery
-- read of its source page from rr, which is never held. A write fetched after
-- a move of its LUN waits until that many moves of the LUN are decided, and
-- the moves of a LUN are decided in fetch order. One channel reset may
-- come at any point of a run, and it drops every command queued before it,
-- moves included. A read head held by a write is moved to the tail of its
-- list when another read is queued behind it, so that an issuable read
-- never waits behind a held one.

const
  NLUN: 2;
  NCMD: 3;
  NROW: 3;
  NHZ: 1;
  LEVQ: 2;
  -- false: the source read takes its marks when it enters the table
  MOVE_MARKS_AT_FETCH: true;
  -- false: a move gives its count back when its source read is sent
  RELEASE_AT_DECISION: true;

type
  lun_t: 0..NLUN-1;
  lunx_t: 0..NLUN;
  tag_t: 0..NCMD-1;
  tagx_t: 0..NCMD;
  cnt_t: 0..NCMD;
  row_t: 0..NROW-1;
  blk_t: 0..1;
  page_t: 0..2;
  hz_t: 0..NHZ-1;
  levi_t: 0..LEVQ-1;
  levn_t: 0..LEVQ;
  kind_t: enum {K_READ, K_PROG, K_ERASE, K_MOVE};
  cst_t: enum {C_FREE, C_QUEUED, C_SEQ, C_DIE, C_DONE};
  ev_t: enum {EV_TOK, EV_LEV, EV_DISP, EV_CLAIM};
  -- a move from its fetch to the return of its count: source read pending,
  -- source decoding, recovery read pending, decided
  mv_t: enum {MV_NONE, MV_SRC, MV_DECODE, MV_RCV, MV_DECIDED};

  hz_rec: record
    valid: boolean;
    blk: blk_t;
    lo: page_t;
    hi: page_t;
    pcnt: cnt_t;
    ecnt: cnt_t;
    all: boolean;
  end;

  -- one row of the per-LUN table
  lst_rec: record
    rh: tagx_t;
    rt: tagx_t;
    rhrow: row_t;
    wh: tagx_t;
    wt: tagx_t;
    whkind: kind_t;
    whrow: row_t;
    whnoent: boolean;
    whaged: boolean;
    hz: array [hz_t] of hz_rec;
    ovf_in: cnt_t;
    ovf_out: cnt_t;
    rhmark: cnt_t;
    rhseq: cnt_t;
    rhep: boolean;
    whep: boolean;
    wfetch: cnt_t;
    wdisp: cnt_t;
    wbase: cnt_t;
    wflight: cnt_t;
    -- queued reads, rotations since the last other event of the LUN, and
    -- whether the list has left fetch order since it was last empty
    rcnt: cnt_t;
    rrot: cnt_t;
    rturned: boolean;
    whmoves: cnt_t;
  end;

  -- next pointer with the next command's fields
  link_rec: record
    next: tagx_t;
    nkind: kind_t;
    nrow: row_t;
    nnoent: boolean;
    nmark: cnt_t;
    nseq: cnt_t;
    nep: boolean;
    nmoves: cnt_t;
  end;

  op_rec: record
    kind: kind_t;
    row: row_t;
    ep: boolean;
  end;

  stage_rec: record
    v: boolean;
    ev: ev_t;
    lun: lun_t;
    tag: tag_t;
    kind: kind_t;
    row: row_t;
    wr: boolean;
    rc: boolean;
    rr: boolean;
    ab: boolean;
    rot: boolean;
    ep: boolean;
    st: lst_rec;
    lnk: link_rec;
    op: op_rec;
  end;

  wb_rec: record
    v: boolean;
    lun: lun_t;
    st: lst_rec;
  end;

  lw_rec: record
    v: boolean;
    addr: tag_t;
    data: link_rec;
  end;

  cmd_rec: record
    st: cst_t;
    kind: kind_t;
    lun: lun_t;
    row: row_t;
  end;

  -- recovery read of a move's source page from rr
  rr_rec: record
    v: boolean;
    tag: tag_t;
  end;

  -- recovery table entry of a LUN, holding a move source read
  rcv_rec: record
    v: boolean;
    tag: tag_t;
    row: row_t;
    marked: boolean;
    preset: boolean;
    mark: cnt_t;
    seq: cnt_t;
  end;

var
  -- tables
  lst: array [lun_t] of lst_rec;
  link: array [tag_t] of link_rec;
  op: array [tag_t] of op_rec;
  busy: array [lun_t] of boolean;
  rdy_rd: array [lun_t] of boolean;
  rdy_wr: array [lun_t] of boolean;
  aged: array [lun_t] of boolean;
  rot_ok: array [lun_t] of boolean;
  rcv: array [lun_t] of rcv_rec;
  rcv_held: array [lun_t] of boolean;
  claim_sel: array [lun_t] of boolean;
  slot_wait: array [tag_t] of boolean;
  mv: array [tag_t] of mv_t;
  rr: array [lun_t] of rr_rec;
  -- marks of a move taken at its fetch
  move_mark: array [tag_t] of cnt_t;
  move_seq: array [tag_t] of cnt_t;
  -- moves fetched per source LUN, their source reads sent or cut, and the
  -- fetched count that the write head took
  mfetch: array [lun_t] of cnt_t;
  mdone: array [lun_t] of cnt_t;
  head_moves: array [lun_t] of cnt_t;
  -- list heads for the drop at a channel reset
  rd_ne: array [lun_t] of boolean;
  rd_ep: array [lun_t] of boolean;
  wr_ne: array [lun_t] of boolean;
  wr_ep: array [lun_t] of boolean;
  drop_sel: array [lun_t] of boolean;
  -- the channel reset: its request, the epoch that flips when it starts,
  -- and one reset per run
  rst_on: boolean;
  rst_used: boolean;
  epoch: boolean;

  -- pipeline
  s1: stage_rec;
  s2: stage_rec;
  ram_rd: lst_rec;
  wb: wb_rec;
  lw: lw_rec;

  -- environment
  cmd: array [tag_t] of cmd_rec;
  nfetched: cnt_t;
  inseq: array [lun_t] of tagx_t;
  levq: array [levi_t] of tag_t;
  levn: levn_t;

function blk_of(r: row_t): blk_t;
begin
  if r = 2 then return 1; else return 0; end;
end;

function page_of(r: row_t): page_t;
begin
  if r = 1 then return 1; else return 0; end;
end;

-- A read waits for the overflowed writes fetched before it until they have
-- claimed an entry, and for the hazard row only while a write fetched
-- before it is still pending.
function held(st: lst_rec; r: row_t; mark: cnt_t; seq: cnt_t): boolean;
var oldest: cnt_t;
begin
  if st.ovf_out < mark then
    return true;
  end;
  if st.wflight > 0 then
    oldest := st.wbase;
  else
    oldest := st.wdisp;
  end;
  if oldest >= seq then
    return false;
  end;
  for e: hz_t do
    if st.hz[e].valid & st.hz[e].blk = blk_of(r)
       & (st.hz[e].ecnt > 0
          | (st.hz[e].pcnt > 0 & (st.hz[e].all | (st.hz[e].lo <= page_of(r)
             & page_of(r) <= st.hz[e].hi)))) then
      return true;
    end;
  end;
  return false;
end;

function claim_held(st: lst_rec; mark: cnt_t): boolean;
begin
  return st.ovf_out < mark;
end;

-- Hazard entry of a write: returns false when the row is full

function hz_enter(var st: lst_rec; k: kind_t; r: row_t): boolean;
var slot: 0..NHZ;
begin
  slot := NHZ;
  for e: hz_t do
    if st.hz[e].valid & st.hz[e].blk = blk_of(r) then
      slot := e;
    end;
  end;
  if slot = NHZ then
    for e: hz_t do
      if !st.hz[e].valid & slot = NHZ then
        slot := e;
        st.hz[e].valid := true;
        st.hz[e].blk := blk_of(r);
        st.hz[e].pcnt := 0;
        st.hz[e].ecnt := 0;
        st.hz[e].all := false;
        st.hz[e].lo := page_of(r);
        st.hz[e].hi := page_of(r);
      end;
    end;
  end;
  if slot = NHZ then
    return false;
  end;
  if k = K_PROG then
    -- A program behind an erase of its block holds the whole block.
    if st.hz[slot].ecnt > 0 then
      st.hz[slot].all := true;
    end;
    if st.hz[slot].pcnt = 0 then
      st.hz[slot].lo := page_of(r);
      st.hz[slot].hi := page_of(r);
    else
      if page_of(r) < st.hz[slot].lo then st.hz[slot].lo := page_of(r); end;
      if page_of(r) > st.hz[slot].hi then st.hz[slot].hi := page_of(r); end;
    end;
    st.hz[slot].pcnt := st.hz[slot].pcnt + 1;
  else
    st.hz[slot].ecnt := st.hz[slot].ecnt + 1;
  end;
  return true;
end;

procedure hz_leave(var st: lst_rec; k: kind_t; r: row_t);
var found: boolean;
begin
  found := false;
  for e: hz_t do
    if st.hz[e].valid & st.hz[e].blk = blk_of(r) then
      found := true;
      if k = K_PROG then
        assert st.hz[e].pcnt > 0 "program completion without a count";
        st.hz[e].pcnt := st.hz[e].pcnt - 1;
        if st.hz[e].pcnt = 0 then
          st.hz[e].all := false;
        end;
        if page_of(r) = st.hz[e].lo & st.hz[e].lo < 2 then
          st.hz[e].lo := st.hz[e].lo + 1;
        end;
      else
        assert st.hz[e].ecnt > 0 "erase completion without a count";
        st.hz[e].ecnt := st.hz[e].ecnt - 1;
      end;
      if st.hz[e].pcnt = 0 & st.hz[e].ecnt = 0 then
        undefine st.hz[e];
        st.hz[e].valid := false;
      end;
    end;
  end;
  assert found "completion of a write with no hazard entry";
end;

function is_write(k: kind_t): boolean;
begin
  return k = K_PROG | k = K_ERASE;
end;

procedure clear_stage(var s: stage_rec);
begin
  undefine s;
  s.v := false;
end;

-- Checks at dispatch, against fetch order

procedure check_dispatch(l: lun_t; t: tag_t);
begin
  assert cmd[t].st = C_QUEUED "command dispatched twice";
  assert cmd[t].lun = l "command dispatched on the wrong LUN";
  assert inseq[l] = NCMD "second operation on a busy LUN";
  if is_write(cmd[t].kind) then
    for u: tag_t do
      assert !(mv[u] != MV_NONE & u < t & cmd[u].lun = l)
        "write passed an earlier move that is not decided";
    end;
  end;
  for u: tag_t do
    if u < t & cmd[u].lun = l & cmd[u].st != C_DONE & cmd[u].st != C_DIE
       & is_write(cmd[u].kind) & blk_of(cmd[u].row) = blk_of(cmd[t].row) then
      if !is_write(cmd[t].kind) then
        assert cmd[u].kind = K_PROG & cmd[u].row != cmd[t].row
          "read passed an earlier program of its page or erase of its block";
      else
        error "write passed an earlier write of its block";
      end;
    end;
  end;
end;

-- A command dropped at a channel reset was queued and fetched before it

procedure check_drop(l: lun_t; t: tag_t);
begin
  assert rst_on "command dropped outside a channel reset";
  assert cmd[t].st = C_QUEUED "dropped command was not queued";
  assert cmd[t].lun = l "command dropped on the wrong LUN";
  assert op[t].ep != epoch "dropped a command fetched during the reset";
end;

-- A list head fetched before the reset, which a drop can take (a write once
-- it has a hazard entry)

function drop_read(l: lun_t): boolean;
begin
  return rst_on & !drop_sel[l] & rd_ne[l] & rd_ep[l] != epoch;
end;

function drop_write(l: lun_t): boolean;
begin
  return rst_on & !drop_sel[l] & wr_ne[l] & wr_ep[l] != epoch & rdy_wr[l];
end;

function in_flight(l: lun_t): boolean;
begin
  return (s1.v & s1.ev = EV_DISP & s1.lun = l) | (s2.v & s2.ev = EV_DISP & s2.lun = l);
end;

function drop_ready(l: lun_t): boolean;
begin
  return (drop_read(l) | drop_write(l)) & !in_flight(l);
end;

-- A write of a LUN goes ahead of a queued read only while a write fetched
-- before that read is pending (queued, in seq or with its final event not
-- yet taken).

procedure check_write_pick(l: lun_t);
var pending: boolean;
begin
  for r: tag_t do
    if cmd[r].st = C_QUEUED & cmd[r].kind = K_READ & cmd[r].lun = l then
      pending := false;
      for u: tag_t do
        if u < r & cmd[u].lun = l & is_write(cmd[u].kind)
           & (cmd[u].st = C_QUEUED | cmd[u].st = C_SEQ | cmd[u].st = C_DIE) then
          pending := true;
        end;
      end;
      assert pending "a read waited for a write fetched after it";
    end;
  end;
end;

-- One clock cycle. The firmware offers a token or not; a LUN event waiting
-- goes first, then a dispatch, then the token.

-- An aged write head goes ahead of the reads fetched after it. The age
-- input says that the write head of the LUN in stage 2 has just reached the
-- aging limit.

function move_wait(l: lun_t): boolean;
begin
  if !wr_ne[l] then
    return false;
  end;
  return head_moves[l] > mdone[l];
end;

function rcv_ready(e: rcv_rec; h: boolean): boolean;
begin
  return e.v & e.marked & !h;
end;

function claim_wanted(e: rcv_rec; c: boolean): boolean;
begin
  return e.v & !e.marked & !c;
end;

procedure cycle(tok_v: boolean; tk: kind_t; tl: lun_t; tr: row_t; age: boolean);
var st: lst_rec;
var nl: link_rec;
var ok: boolean;
var n0: stage_rec;
var sel: lunx_t;
var dl: lun_t;
var ns1: stage_rec;
var lst_old: array [lun_t] of lst_rec;
var link_old: array [tag_t] of link_rec;
var busy_old: array [lun_t] of boolean;
var rdy_rd_old: array [lun_t] of boolean;
var rdy_wr_old: array [lun_t] of boolean;
var aged_old: array [lun_t] of boolean;
var rot_ok_old: array [lun_t] of boolean;
var wb_old: wb_rec;
var rcv_old: array [lun_t] of rcv_rec;
var rr_old: array [lun_t] of rr_rec;
var rcv_held_old: array [lun_t] of boolean;
var claim_sel_old: array [lun_t] of boolean;
var dsel: lunx_t;
var dread: boolean;
var wgo_old: array [lun_t] of boolean;
begin
  -- Drop candidate from the flags of the cycle start
  dsel := NLUN;
  dread := false;
  for l: lun_t do
    if dsel = NLUN & drop_ready(l) then
      dsel := l;
      dread := drop_read(l);
    end;
  end;

  -- The RAMs return the old word when a read meets a write.
  lst_old := lst;
  link_old := link;
  busy_old := busy;
  rdy_rd_old := rdy_rd;
  rdy_wr_old := rdy_wr;
  aged_old := aged;
  rot_ok_old := rot_ok;
  wb_old := wb;
  rcv_old := rcv;
  rr_old := rr;
  rcv_held_old := rcv_held;
  claim_sel_old := claim_sel;
  for l: lun_t do
    wgo_old[l] := rdy_wr[l] & !move_wait(l);
  end;

  -- Stage 2: merge, update, write back
  clear_stage(n0);
  n0.rot := false;
  if s2.v then
    if wb.v & wb.lun = s2.lun then
      st := s2.st;
      st := wb.st;
    else
      st := s2.st;
    end;
    switch s2.ev
    case EV_TOK:
      if s2.kind = K_MOVE then
        slot_wait[s2.tag] := true;
        -- The design counts the move at its token, and holds the token until
        -- the marks are taken, which comes to the same order as here.
        move_mark[s2.tag] := st.ovf_in;
        move_seq[s2.tag] := st.wfetch;
        mfetch[s2.lun] := mfetch[s2.lun] + 1;
      elsif s2.kind = K_READ then
        if st.rt = NCMD then
          st.rh := s2.tag;
          st.rhrow := s2.row;
          st.rhmark := st.ovf_in;
          st.rhseq := st.wfetch;
          st.rhep := s2.ep;
        else
          link[st.rt].next := s2.tag;
          link[st.rt].nkind := K_READ;
          link[st.rt].nrow := s2.row;
          link[st.rt].nnoent := false;
          link[st.rt].nmark := st.ovf_in;
          link[st.rt].nseq := st.wfetch;
          link[st.rt].nep := s2.ep;
          lw.v := true;
          lw.addr := st.rt;
          lw.data := link[st.rt];
        end;
        st.rt := s2.tag;
        st.rcnt := st.rcnt + 1;
      else
        if st.ovf_in != st.ovf_out then
          ok := false;
        else
          ok := hz_enter(st, s2.kind, s2.row);
        end;
        if !ok then
          st.ovf_in := st.ovf_in + 1;
        end;
        st.wfetch := st.wfetch + 1;
        if st.wt = NCMD then
          st.wh := s2.tag;
          st.whkind := s2.kind;
          st.whrow := s2.row;
          st.whnoent := !ok;
          st.whaged := false;
          st.whep := s2.ep;
          st.whmoves := mfetch[s2.lun];
        else
          link[st.wt].next := s2.tag;
          link[st.wt].nkind := s2.kind;
          link[st.wt].nrow := s2.row;
          link[st.wt].nnoent := !ok;
          link[st.wt].nep := s2.ep;
          link[st.wt].nmoves := mfetch[s2.lun];
          undefine link[st.wt].nmark;
          undefine link[st.wt].nseq;
          lw.v := true;
          lw.addr := st.wt;
          lw.data := link[st.wt];
        end;
        st.wt := s2.tag;
      end;
    case EV_LEV:
      busy[s2.lun] := false;
      cmd[s2.tag].st := C_DONE;
      if mv[s2.tag] = MV_SRC then
        mv[s2.tag] := MV_DECODE;
      elsif mv[s2.tag] = MV_RCV then
        mv[s2.tag] := MV_DECIDED;
      end;
      if is_write(s2.op.kind) then
        hz_leave(st, s2.op.kind, s2.op.row);
        st.wflight := st.wflight - 1;
        if st.wflight = 0 then
          undefine st.wbase;
        end;
      end;
    case EV_CLAIM:
      claim_sel[s2.lun] := false;
    case EV_DISP:
      -- a link written by the previous event is forwarded
      undefine nl;
      if !isundefined(s2.lnk.next) then
        nl := s2.lnk;
      end;
      if lw.v & lw.addr = s2.tag then
        nl := lw.data;
      end;
      if s2.rot then
        -- held head to the tail, the read behind it to the head
        assert st.rh = s2.tag & st.rt != s2.tag "rotation without a read behind the head";
        link[st.rt].next := s2.tag;
        link[st.rt].nkind := K_READ;
        link[st.rt].nrow := st.rhrow;
        link[st.rt].nnoent := false;
        link[st.rt].nmark := st.rhmark;
        link[st.rt].nseq := st.rhseq;
        link[st.rt].nep := st.rhep;
        lw.v := true;
        lw.addr := st.rt;
        lw.data := link[st.rt];
        undefine link[s2.tag];
        st.rh := nl.next;
        st.rhrow := nl.nrow;
        st.rhmark := nl.nmark;
        st.rhseq := nl.nseq;
        st.rhep := nl.nep;
        st.rt := s2.tag;
        st.rturned := true;
      elsif s2.ab then
        check_drop(s2.lun, s2.tag);
        cmd[s2.tag].st := C_DONE;
        drop_sel[s2.lun] := false;
      elsif s2.rr then
        assert mv[s2.tag] = MV_RCV & cmd[s2.tag].lun = s2.lun "recovery read of no recovering move";
        assert inseq[s2.lun] = NCMD "second operation on a busy LUN";
        cmd[s2.tag].st := C_SEQ;
        inseq[s2.lun] := s2.tag;
      else
        check_dispatch(s2.lun, s2.tag);
        cmd[s2.tag].st := C_SEQ;
        inseq[s2.lun] := s2.tag;
      end;
      if s2.rot then
        -- done above
      elsif s2.rc then
        -- taken from the recovery table at the pick
        if !RELEASE_AT_DECISION then
          mdone[s2.lun] := mdone[s2.lun] + 1;
        end;
      elsif s2.rr then
        -- touches no list
      elsif s2.wr then
        assert st.wh = s2.tag "write head moved under a dispatch";
        if s2.ab then
          -- dispatched and finished in one event
          hz_leave(st, op[s2.tag].kind, op[s2.tag].row);
        else
          if st.wflight = 0 then
            st.wbase := st.wdisp;
          end;
          st.wflight := st.wflight + 1;
        end;
        st.wdisp := st.wdisp + 1;
        if st.wt = s2.tag then
          st.wh := NCMD;
        else
          st.wh := nl.next;
        end;
        if st.wh = NCMD then
          st.wt := NCMD;
          undefine st.whkind;
          undefine st.whrow;
          undefine st.whmoves;
          st.whnoent := false;
        else
          st.whkind := nl.nkind;
          st.whrow := nl.nrow;
          st.whnoent := nl.nnoent;
          st.whep := nl.nep;
          st.whmoves := nl.nmoves;
        end;
        st.whaged := false;
      else
        assert st.rh = s2.tag "read head moved under a dispatch";
        if st.rt = s2.tag then
          st.rh := NCMD;
        else
          st.rh := nl.next;
        end;
        st.rcnt := st.rcnt - 1;
        if st.rh = NCMD then
          st.rt := NCMD;
          st.rturned := false;
          undefine st.rhrow;
          undefine st.rhmark;
          undefine st.rhseq;
        else
          st.rhrow := nl.nrow;
          st.rhmark := nl.nmark;
          st.rhseq := nl.nseq;
          st.rhep := nl.nep;
        end;
      end;
    end;
    if s2.ev != EV_TOK & !(s2.ev = EV_DISP & s2.rot) then
      undefine lw;
      lw.v := false;
    end;
    if s2.ev = EV_DISP & s2.rot then
      st.rrot := st.rrot + 1;
    else
      st.rrot := 0;
    end;

    -- A write head without an entry takes one as soon as one is free.
    if st.wh != NCMD & st.whnoent then
      if hz_enter(st, st.whkind, st.whrow) then
        st.whnoent := false;
        st.ovf_out := st.ovf_out + 1;
      end;
    end;

    if st.wh != NCMD & age then
      st.whaged := true;
    end;

    -- A move source read is looked up first in the event after it arrives.
    -- It brings the counts of its fetch, or else takes the LUN's counts then.
    if rcv[s2.lun].v & !rcv[s2.lun].marked then
      rcv[s2.lun].marked := true;
      if !rcv[s2.lun].preset then
        rcv[s2.lun].mark := st.ovf_in;
        rcv[s2.lun].seq := st.wfetch;
      end;
    end;
    if rcv[s2.lun].v then
      rcv_held[s2.lun] := held(st, rcv[s2.lun].row, rcv[s2.lun].mark, rcv[s2.lun].seq);
    end;

    rdy_rd[s2.lun] := st.rh != NCMD & !held(st, st.rhrow, st.rhmark, st.rhseq);
    -- Every read is visited once per other event. A head waiting for a
    -- claim has only claim waiters behind it while the list is in order.
    rot_ok[s2.lun] := st.rh != NCMD & !rdy_rd[s2.lun] & st.rcnt > 1 & st.rrot < st.rcnt
                      & (st.rturned | !claim_held(st, st.rhmark));
    rdy_wr[s2.lun] := st.wh != NCMD & !st.whnoent;
    rd_ne[s2.lun] := st.rh != NCMD;
    rd_ep[s2.lun] := st.rh != NCMD & st.rhep;
    wr_ne[s2.lun] := st.wh != NCMD;
    wr_ep[s2.lun] := st.wh != NCMD & st.whep;
    if st.wh != NCMD then
      head_moves[s2.lun] := st.whmoves;
    else
      undefine head_moves[s2.lun];
    end;
    aged[s2.lun] := st.wh != NCMD & st.whaged & (st.rh = NCMD | (st.wdisp < st.rhseq & !st.rturned));
    lst[s2.lun] := st;
    wb.v := true;
    wb.lun := s2.lun;
    wb.st := st;
  else
    undefine wb;
    wb.v := false;
    undefine lw;
    lw.v := false;
  end;

  -- Stage 1: table data, forwarded from the write-back
  ns1 := s1;
  if s1.v then
    if wb_old.v & wb_old.lun = s1.lun then
      ns1.st := wb_old.st;
    else
      ns1.st := ram_rd;
    end;
    if s1.ev = EV_DISP & !s1.rc & !s1.rr then
      if s1.wr then
        ns1.tag := ns1.st.wh;
      else
        ns1.tag := ns1.st.rh;
      end;
      if !isundefined(link_old[ns1.tag].next) then
        ns1.lnk := link_old[ns1.tag];
      end;
    end;
    if s1.ev = EV_LEV then
      ns1.op := op[s1.tag];
    end;
  end;

  -- Stage 0: pick the event
  -- A rotation needs no free LUN, and it goes ahead of a plain write of
  -- its LUN
  sel := NLUN;
  for l: lun_t do
    if sel = NLUN & !rst_on & !in_flight(l)
       & ((!busy_old[l] & (rdy_rd_old[l] | wgo_old[l] | rcv_ready(rcv_old[l], rcv_held_old[l])
                             | rr_old[l].v))
          | rot_ok_old[l]) then
      sel := l;
    end;
  end;
  if levn > 0 then
    n0.v := true;
    n0.ev := EV_LEV;
    n0.tag := levq[0];
    n0.lun := cmd[levq[0]].lun;
    for i: levi_t do
      if i < LEVQ - 1 then
        if isundefined(levq[i + 1]) then
          undefine levq[i];
        else
          levq[i] := levq[i + 1];
        end;
      end;
    end;
    undefine levq[LEVQ - 1];
    levn := levn - 1;
  elsif exists l: lun_t do claim_wanted(rcv_old[l], claim_sel_old[l]) end then
    for l: lun_t do
      if !n0.v & claim_wanted(rcv_old[l], claim_sel_old[l]) then
        n0.v := true;
        n0.ev := EV_CLAIM;
        n0.lun := l;
        claim_sel[l] := true;
      end;
    end;
  elsif dsel != NLUN then
    n0.v := true;
    n0.ev := EV_DISP;
    n0.lun := dsel;
    n0.rc := false;
    n0.rr := false;
    n0.rot := false;
    n0.ab := true;
    n0.wr := !dread;
    drop_sel[dsel] := true;
  elsif sel != NLUN then
    dl := sel;
    n0.ab := false;
    n0.v := true;
    n0.ev := EV_DISP;
    n0.lun := dl;
    n0.rot := rot_ok_old[dl] & !(!busy_old[dl] & (rcv_ready(rcv_old[dl], rcv_held_old[dl]) | rr_old[dl].v
                                                | (wgo_old[dl] & aged_old[dl])));
    -- rr's reads of a LUN go ahead of its move source read
    n0.rr := !n0.rot & rr_old[dl].v;
    n0.rc := !n0.rot & !n0.rr & rcv_ready(rcv_old[dl], rcv_held_old[dl]);
    n0.wr := !n0.rot & !n0.rr & !n0.rc & (!rdy_rd_old[dl] | (wgo_old[dl] & aged_old[dl]));
    if !n0.rot then
      busy[dl] := true;
    end;
    if n0.rot then
      -- the list moves in stage 2
    elsif n0.rr then
      n0.tag := rr_old[dl].tag;
      undefine rr[dl];
      rr[dl].v := false;
    elsif n0.rc then
      n0.tag := rcv_old[dl].tag;
      undefine rcv[dl];
      rcv[dl].v := false;
      rcv_held[dl] := false;
    elsif n0.wr then
      check_write_pick(dl);
    end;
  elsif tok_v then
    n0.v := true;
    n0.ev := EV_TOK;
    n0.tag := nfetched;
    n0.lun := tl;
    n0.kind := tk;
    n0.row := tr;
    n0.ep := epoch;
    op[nfetched].kind := tk;
    op[nfetched].row := tr;
    op[nfetched].ep := epoch;
    cmd[nfetched].st := C_QUEUED;
    cmd[nfetched].kind := tk;
    cmd[nfetched].lun := tl;
    cmd[nfetched].row := tr;
    if tk = K_MOVE then
      mv[nfetched] := MV_SRC;
    end;
    nfetched := nfetched + 1;
  end;
  if n0.v then
    ram_rd := lst_old[n0.lun];
  else
    undefine ram_rd;
  end;

  s2 := ns1;
  if !s2.v then
    clear_stage(s2);
  end;
  s1 := n0;
end;

function legal(k: kind_t; l: lun_t; r: row_t): boolean;
var ok: boolean;
begin
  ok := true;
  if k = K_PROG then
    for u: tag_t do
      if u < nfetched & cmd[u].lun = l & cmd[u].kind = K_PROG & cmd[u].row = r then
        ok := false;
      elsif u < nfetched & cmd[u].lun = l & cmd[u].kind = K_ERASE
            & blk_of(cmd[u].row) = blk_of(r) then
        ok := true;
      end;
    end;
  end;
  return ok;
end;

ruleset tk: kind_t; tl: lun_t; tr: row_t; age: boolean do
  rule "cycle with a token"
    nfetched < NCMD & legal(tk, tl, tr)
  ==>
  begin
    cycle(true, tk, tl, tr, age);
  end;
end;

ruleset age: boolean do
  rule "cycle"
    s1.v | s2.v | levn > 0
    | exists l: lun_t do (!rst_on & !busy[l] & (rdy_rd[l] | (rdy_wr[l] & !move_wait(l))
                                                | rcv_ready(rcv[l], rcv_held[l]) | rr[l].v))
                         | (!rst_on & rot_ok[l]) | claim_wanted(rcv[l], claim_sel[l]) | drop_ready(l) end
  ==>
  begin
    cycle(false, K_READ, 0, 0, age);
  end;
end;

-- mnf_sched_move grants slots in fetch order and offers the source read
-- with the marks of its fetch

ruleset t: tag_t do
  rule "move slot granted"
    slot_wait[t] & !rcv[cmd[t].lun].v & !rst_on
    & forall u: tag_t do !(u < t & slot_wait[u]) end
  ==>
  begin
    slot_wait[t] := false;
    rcv[cmd[t].lun].v := true;
    rcv[cmd[t].lun].tag := t;
    rcv[cmd[t].lun].row := cmd[t].row;
    rcv[cmd[t].lun].marked := false;
    rcv[cmd[t].lun].preset := MOVE_MARKS_AT_FETCH;
    if MOVE_MARKS_AT_FETCH then
      rcv[cmd[t].lun].mark := move_mark[t];
      rcv[cmd[t].lun].seq := move_seq[t];
    else
      undefine rcv[cmd[t].lun].mark;
      undefine rcv[cmd[t].lun].seq;
    end;
    undefine move_mark[t];
    undefine move_seq[t];
    rcv_held[cmd[t].lun] := false;
  end;
end;

-- rr decodes the source page once its read has ended. A failing codeword
-- takes one recovery read of the page, and the move is decided when that
-- read ends. rr runs one context per LUN.

ruleset t: tag_t; fail: boolean do
  rule "move source decoded"
    mv[t] = MV_DECODE & (!fail | !rr[cmd[t].lun].v)
  ==>
  begin
    if fail then
      rr[cmd[t].lun].v := true;
      rr[cmd[t].lun].tag := t;
      mv[t] := MV_RCV;
    else
      mv[t] := MV_DECIDED;
    end;
  end;
end;

-- mnf_sched_move gives the counts of a LUN back in fetch order

ruleset t: tag_t do
  rule "move count given back"
    mv[t] = MV_DECIDED
    & forall u: tag_t do !(mv[u] != MV_NONE & u < t & cmd[u].lun = cmd[t].lun) end
  ==>
  begin
    mv[t] := MV_NONE;
    if RELEASE_AT_DECISION then
      mdone[cmd[t].lun] := mdone[cmd[t].lun] + 1;
    end;
  end;
end;

-- Channel reset. seq goes on answering the operations it holds, as
-- ABORTED in the design, which makes no difference here. The reset ends
-- once no list head of the older epoch is left, no dispatch, drop or such
-- token is in the pipeline and no move of the older epoch waits for a slot or sits
-- in the recovery table. A move source read is not loaded while the reset
-- runs, so a move fetched during it waits for the end.

-- Only a reset with a command queued is explored, and one per run, to keep
-- the state space within reach.
rule "channel reset starts"
  !rst_on & !rst_used & exists t: tag_t do cmd[t].st = C_QUEUED end
==>
begin
  rst_on := true;
  rst_used := true;
  epoch := !epoch;
end;

-- Recovery table entries of the channel and moves of the older epoch that
-- wait for a slot end ABORTED at once, outside the pipeline

ruleset l: lun_t do
  rule "recovery entry dropped"
    rst_on & rcv[l].v
  ==>
  begin
    check_drop(l, rcv[l].tag);
    cmd[rcv[l].tag].st := C_DONE;
    mv[rcv[l].tag] := MV_DECIDED;
    if !RELEASE_AT_DECISION then
      mdone[l] := mdone[l] + 1;
    end;
    undefine rcv[l];
    rcv[l].v := false;
    rcv_held[l] := false;
  end;
end;

ruleset t: tag_t do
  rule "move without a slot dropped"
    rst_on & slot_wait[t] & op[t].ep != epoch
  ==>
  begin
    check_drop(cmd[t].lun, t);
    slot_wait[t] := false;
    undefine move_mark[t];
    undefine move_seq[t];
    mv[t] := MV_DECIDED;
    if !RELEASE_AT_DECISION then
      mdone[cmd[t].lun] := mdone[cmd[t].lun] + 1;
    end;
    cmd[t].st := C_DONE;
  end;
end;

-- A recovery read not yet sent is dropped, and rr gives the move up

ruleset l: lun_t do
  rule "move recovery read dropped"
    rst_on & rr[l].v
  ==>
  begin
    mv[rr[l].tag] := MV_DECIDED;
    undefine rr[l];
    rr[l].v := false;
  end;
end;

rule "channel reset ends"
  rst_on
  & !(s1.v & (s1.ev = EV_DISP | (s1.ev = EV_TOK & s1.ep != epoch)))
  & !(s2.v & (s2.ev = EV_DISP | (s2.ev = EV_TOK & s2.ep != epoch)))
  & forall l: lun_t do !(rd_ne[l] & rd_ep[l] != epoch) & !(wr_ne[l] & wr_ep[l] != epoch) & !rcv[l].v
                       & !rr[l].v end
  & forall t: tag_t do !(slot_wait[t] & op[t].ep != epoch) end
==>
begin
  for t: tag_t do
    if t < nfetched then
      assert cmd[t].st != C_QUEUED | op[t].ep = epoch "command fetched before the reset still queued";
    end;
  end;
  rst_on := false;
end;

-- seq finishes the operation of a LUN and sends its final event

ruleset l: lun_t do
  rule "seq final event"
    inseq[l] != NCMD & levn < LEVQ
  ==>
  begin
    cmd[inseq[l]].st := C_DIE;
    levq[levn] := inseq[l];
    levn := levn + 1;
    inseq[l] := NCMD;
  end;
end;

procedure init();
begin
  for l: lun_t do
    undefine lst[l];
    lst[l].rh := NCMD;
    lst[l].rt := NCMD;
    lst[l].wh := NCMD;
    lst[l].wt := NCMD;
    lst[l].whnoent := false;
    lst[l].whaged := false;
    for e: hz_t do
      lst[l].hz[e].valid := false;
    end;
    lst[l].ovf_in := 0;
    lst[l].ovf_out := 0;
    lst[l].wfetch := 0;
    lst[l].wdisp := 0;
    lst[l].wflight := 0;
    lst[l].rcnt := 0;
    lst[l].rrot := 0;
    lst[l].rturned := false;
    busy[l] := false;
    rdy_rd[l] := false;
    rdy_wr[l] := false;
    aged[l] := false;
    rot_ok[l] := false;
    inseq[l] := NCMD;
    undefine rcv[l];
    rcv[l].v := false;
    rcv_held[l] := false;
    undefine rr[l];
    rr[l].v := false;
    claim_sel[l] := false;
    rd_ne[l] := false;
    rd_ep[l] := false;
    wr_ne[l] := false;
    wr_ep[l] := false;
    drop_sel[l] := false;
    lst[l].rhep := false;
    lst[l].whep := false;
    mfetch[l] := 0;
    mdone[l] := 0;
    undefine head_moves[l];
  end;
  rst_on := false;
  rst_used := false;
  epoch := false;
  for t: tag_t do
    undefine link[t];
    undefine op[t];
    undefine cmd[t];
    cmd[t].st := C_FREE;
    slot_wait[t] := false;
    mv[t] := MV_NONE;
    undefine move_mark[t];
    undefine move_seq[t];
  end;
  clear_stage(s1);
  clear_stage(s2);
  undefine ram_rd;
  undefine wb;
  wb.v := false;
  undefine lw;
  lw.v := false;
  nfetched := 0;
  undefine levq;
  levn := 0;
end;

rule "finished"
  nfetched = NCMD & levn = 0 & !s1.v & !s2.v & !rst_on
  & forall t: tag_t do cmd[t].st = C_DONE & mv[t] = MV_NONE end
==>
begin
  init();
end;

startstate
begin
  init();
end;

invariant "one operation per LUN in seq"
  forall t: tag_t do
    cmd[t].st = C_SEQ -> inseq[cmd[t].lun] = t
  end;
