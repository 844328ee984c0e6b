-- remote read path, two cores, two lines in two banks, cycle by cycle

const
  CORE_COUNT: 2;
  LINE_COUNT: 2;
  RSP_SLOTS: 2;
  SNP_SLOTS: 2;
  SRSP_SLOTS: 4;
  -- the lines core 1 may request, and whether it only reads, to keep the model small
  CORE1_LINES: 1;
  CORE1_READS_ONLY: true;
  -- requests each core may make in one run
  CORE0_REQUESTS: 2;
  CORE1_REQUESTS: 1;
  -- the home starts out recording this cluster as owner of the last line, which it dropped clean
  DROPPED_OWNER: true;
  -- the liveness check is slow, and is left to a smaller run
  CHECK_PROGRESS: false;
  -- the first line the home may forward
  FORWARD_FIRST_LINE: 1;
  -- rac_filling refers to the current request and clears at the entry's next miss, which
  -- is sent only once the previous fill is done; cleared, rac_filling clears only at
  -- EVT_FILL_DONE and a miss waits only for the previous readers
  FILLING_PER_REQUEST: true;
  -- cleared, a pass issued in a fill's P2 cycle reads the tag write register or the array
  TAG_BYPASS_FROM_P2: true;
  -- each can be set to try another fix
  RETRY_MISS_WHILE_FILLING: false;
  WAKE_FORWARD_ON_FILL_DONE: false;

  MSG_GETS: 1;
  MSG_GETX: 2;
  MSG_UPG: 3;
  MSG_FWDGETS: 4;
  MSG_FWDGETX: 5;
  MSG_INV: 6;

type
  core_t: 0..CORE_COUNT-1;
  line_t: 0..LINE_COUNT-1;
  core_vec_t: array [core_t] of boolean;
  value_t: 0..1;
  stage_t: 1..4;
  msg_kind_t: 0..6;
  wait_pos_t: 0..CORE_COUNT;
  wait_count_t: 0..CORE_COUNT+1;
  rsp_pos_t: 0..RSP_SLOTS-1;
  rsp_count_t: 0..RSP_SLOTS;
  snp_pos_t: 0..SNP_SLOTS-1;
  snp_count_t: 0..SNP_SLOTS;
  srsp_pos_t: 0..SRSP_SLOTS-1;
  srsp_count_t: 0..SRSP_SLOTS;

  l1_state_e: enum { L1_I, L1_S, L1_E, L1_M };
  req_op_e: enum { REQ_NONE, REQ_RDS, REQ_RDX, REQ_UPG };
  rsp_op_e: enum { RSP_DATAS, RSP_DATAE, RSP_DATAM, RSP_GRANTX, RSP_WBACK };
  snp_op_e: enum { SNP_SHARED, SNP_INV };
  srsp_op_e: enum { SRSP_SNPACK, SRSP_SNPACKDATA, SRSP_WBDATA, SRSP_GRANTACK };
  cl_state_e: enum { CL_I, CL_S, CL_E, CL_M };
  grant_e: enum { GRANT_S, GRANT_E, GRANT_M, GRANT_X };
  pass_kind_e: enum { PASS_REQ, PASS_WB, PASS_SNPDONE, PASS_FILL, PASS_FWD, PASS_FWDDONE };
  lookup_e: enum { LK_FREE, LK_HELD, LK_MERGE, LK_LOCAL };
  outcome_e: enum { OUT_GRANT, OUT_SNOOP, OUT_MISS };
  trk_state_e: enum { TRK_IDLE, TRK_QUEUED, TRK_WAIT, TRK_RETRY, TRK_SNOOP, TRK_DONE, TRK_PASS,
                      TRK_MISS, TRK_MERGED, TRK_GRANT };
  fwd_state_e: enum { FWD_IDLE, FWD_QUEUED, FWD_WAIT, FWD_SNOOP, FWD_DONE, FWD_PASS };
  evt_kind_e: enum { EVT_GRANT, EVT_WAIT, EVT_MERGE, EVT_SNOOP, EVT_MISS, EVT_FILL_DONE, EVT_WB_DONE,
                     EVT_FWD_RESULT, EVT_RETRY };
  fwd_result_e: enum { FWDR_WAIT, FWDR_RECALL, FWDR_DONE };
  req_side_e: enum { R_IDLE, R_SEND, R_WAIT };
  buf_state_e: enum { BUF_NONE, BUF_OWNER, BUF_READERS };
  view_e: enum { VIEW_NONE, VIEW_SHARER, VIEW_OWNER };
  remote_e: enum { REMOTE_NONE, REMOTE_SHARED, REMOTE_EXCL };

  dir_t: record
    state: cl_state_e;
    sharers: core_vec_t;
    l1_excl: boolean;
  end;

  pass_t: record
    valid: boolean;
    kind: pass_kind_e;
    core: core_t;
    lookup: lookup_e;
    owner: core_t;
    slot: boolean;
    has_rsp: boolean;
    rsp_op: rsp_op_e;
    rsp_data: value_t;
    grant: grant_e;
    data: value_t;
    cores: core_vec_t;
    tag: boolean;
  end;

  evt_t: record
    valid: boolean;
    kind: evt_kind_e;
    trk: core_t;
    owner: core_t;
    cores: core_vec_t;
    snp_op: snp_op_e;
    result: fwd_result_e;
    completion: boolean;
  end;

  rsp_t: record
    op: rsp_op_e;
    line: line_t;
    data: value_t;
  end;

  snp_t: record
    op: snp_op_e;
    line: line_t;
    by_fwd: boolean;
    trk: core_t;
  end;

  srsp_t: record
    op: srsp_op_e;
    line: line_t;
    data: value_t;
    by_fwd: boolean;
    trk: core_t;
  end;

  l1_t: record
    state: l1_state_e;
    data: value_t;
  end;

  core_rec_t: record
    l1: array [line_t] of l1_t;
    pending: req_op_e;
    pending_line: line_t;
    port: boolean;
    writeback: array [line_t] of boolean;
    rsp: array [rsp_pos_t] of rsp_t;
    rsp_count: rsp_count_t;
    reserved: rsp_count_t;
    snp: array [snp_pos_t] of snp_t;
    snp_count: snp_count_t;
    srsp: array [srsp_pos_t] of srsp_t;
    srsp_count: srsp_count_t;
  end;

  trk_t: record
    state: trk_state_e;
    op: req_op_e;
    line: line_t;
    owner: core_t;
    pending: core_vec_t;
    snooped: core_vec_t;
    dirty: boolean;
    data: value_t;
    replay: boolean;
  end;

  release_t: record
    main: boolean;
    line: line_t;
    fill_wait: boolean;
    fill_rac: core_t;
  end;

  rac_t: record
    req: req_side_e;
    req_kind: msg_kind_t;
    req_line: line_t;
    buf: buf_state_e;
    buf_line: line_t;
    buf_grant: grant_e;
    buf_data: value_t;
    readers: core_vec_t;
    unserved: core_vec_t;
    unblock: boolean;
    unblock_line: line_t;
    unblock_grant: grant_e;
    fill_done: boolean;
    filling: boolean;
    served: boolean;
    merge_closed: boolean;
  end;

  engine_t: record
    valid: boolean;
    entry: core_t;
    target: core_t;
    owner: boolean;
  end;

  fill_reg_t: record
    valid: boolean;
    first: boolean;
    rac: core_t;
    grant: grant_e;
    data: value_t;
    cores: core_vec_t;
  end;

  fab_in_t: record
    valid: boolean;
    entry: core_t;
    line: line_t;
    grant: grant_e;
    data: value_t;
  end;

  wb_src_t: record
    valid: boolean;
    line: line_t;
    data: value_t;
    slot: boolean;
  end;

  fwd_t: record
    state: fwd_state_e;
    kind: msg_kind_t;
    line: line_t;
    pending: core_vec_t;
    snooped: core_vec_t;
    dirty: boolean;
    data: value_t;
    replay: boolean;
  end;

  waiter_t: record
    is_fwd: boolean;
    core: core_t;
  end;

  wait_list_t: record
    entry: array [wait_pos_t] of waiter_t;
    count: wait_count_t;
  end;

  env_t: record
    view: view_e;
    busy_ours: boolean;
    request: msg_kind_t;
    requester: core_t;
    forward: msg_kind_t;
    remote: remote_e;
  end;

var
  core: array [core_t] of core_rec_t;
  pipe: array [line_t] of array [stage_t] of pass_t;
  evt: array [line_t] of evt_t;
  dir: array [line_t] of dir_t;
  array_data: array [line_t] of value_t;
  trk: array [core_t] of trk_t;
  rel: array [core_t] of release_t;
  rac: array [core_t] of rac_t;
  stage_b: engine_t;
  fill_reg: array [line_t] of fill_reg_t;
  tag_array: array [line_t] of boolean;
  tag_reg: array [line_t] of boolean;
  fab_in: fab_in_t;
  wb_src: array [core_t] of wb_src_t;
  wb_in_flight: core_vec_t;
  fwd: fwd_t;
  waits: array [line_t] of wait_list_t;
  env: array [line_t] of env_t;
  latest: array [line_t] of value_t;
  recent_release: array [line_t] of 0..3;
  budget: array [core_t] of 0..CORE0_REQUESTS+CORE1_REQUESTS;

-- helpers

function exclusive(s: cl_state_e): boolean;
begin
  return s = CL_E | s = CL_M;
end;

function none_set(v: core_vec_t): boolean;
begin
  for k: core_t do
    if v[k] then return false; endif;
  endfor;
  return true;
end;

function others(k: core_t; d: dir_t): boolean;
begin
  for j: core_t do
    if j != k & d.sharers[j] then return true; endif;
  endfor;
  return false;
end;

function free_slots(k: core_t): rsp_count_t;
begin
  return RSP_SLOTS - core[k].rsp_count - core[k].reserved;
end;

-- core channels

-- A snoop for a line must never reach a core that has not yet had its grant for the
-- line taken at the port.
procedure push_snp(k: core_t; op: snp_op_e; l: line_t; by_fwd: boolean; t: core_t);
begin
  alias p: core[k] do
    for i: rsp_pos_t do
      if i < p.rsp_count then
        if p.rsp[i].line = l & p.rsp[i].op != RSP_WBACK then error "snoop sent ahead of the core's grant"; endif;
      endif;
    endfor;
    for i: srsp_pos_t do
      if i < p.srsp_count then
        if p.srsp[i].line = l & p.srsp[i].op = SRSP_GRANTACK then
          error "snoop sent before the core's GrantAck was taken";
        endif;
      endif;
    endfor;
    if p.snp_count = SNP_SLOTS then error "snoop channel full"; endif;
    p.snp[p.snp_count].op := op;
    p.snp[p.snp_count].line := l;
    p.snp[p.snp_count].by_fwd := by_fwd;
    p.snp[p.snp_count].trk := t;
    p.snp_count := p.snp_count + 1;
  endalias;
end;

-- the writer holds a reservation unless it is the RAC writing in the cycle it asked
procedure write_rsp(k: core_t; op: rsp_op_e; l: line_t; v: value_t; reserved: boolean);
begin
  alias p: core[k] do
    if reserved then p.reserved := p.reserved - 1; endif;
    if p.rsp_count + p.reserved = RSP_SLOTS then error "response buffer overrun"; endif;
    p.rsp[p.rsp_count].op := op;
    p.rsp[p.rsp_count].line := l;
    if op != RSP_WBACK & op != RSP_GRANTX then p.rsp[p.rsp_count].data := v; endif;
    p.rsp_count := p.rsp_count + 1;
  endalias;
end;

procedure push_srsp(k: core_t; op: srsp_op_e; l: line_t; v: value_t; has_data: boolean;
                    is_snoop: boolean; by_fwd: boolean; t: core_t);
begin
  alias p: core[k] do
    if p.srsp_count = SRSP_SLOTS then error "snoop response channel full"; endif;
    p.srsp[p.srsp_count].op := op;
    p.srsp[p.srsp_count].line := l;
    if has_data then p.srsp[p.srsp_count].data := v; endif;
    if is_snoop then
      p.srsp[p.srsp_count].by_fwd := by_fwd;
      p.srsp[p.srsp_count].trk := t;
    endif;
    p.srsp_count := p.srsp_count + 1;
  endalias;
end;

procedure pop_rsp(k: core_t);
begin
  alias p: core[k] do
    for i: rsp_pos_t do
      if i < RSP_SLOTS - 1 then p.rsp[i] := p.rsp[i + 1]; endif;
    endfor;
    undefine p.rsp[RSP_SLOTS - 1];
    p.rsp_count := p.rsp_count - 1;
  endalias;
end;

procedure pop_snp(k: core_t);
begin
  alias p: core[k] do
    for i := 0 to SNP_SLOTS - 2 do p.snp[i] := p.snp[i + 1]; endfor;
    undefine p.snp[SNP_SLOTS - 1];
    p.snp_count := p.snp_count - 1;
  endalias;
end;

procedure pop_srsp(k: core_t);
begin
  alias p: core[k] do
    for i := 0 to SRSP_SLOTS - 2 do p.srsp[i] := p.srsp[i + 1]; endfor;
    undefine p.srsp[SRSP_SLOTS - 1];
    p.srsp_count := p.srsp_count - 1;
  endalias;
end;

-- line locks

function trk_holds(e: core_t; l: line_t): boolean;
begin
  if trk[e].state = TRK_IDLE | trk[e].state = TRK_QUEUED | trk[e].state = TRK_WAIT |
     trk[e].state = TRK_RETRY then
    return false;
  endif;
  return trk[e].line = l;
end;

function fwd_holds(l: line_t): boolean;
begin
  return (fwd.state = FWD_SNOOP | fwd.state = FWD_DONE | fwd.state = FWD_PASS) & fwd.line = l;
end;

function line_locked(l: line_t): boolean;
begin
  if fwd_holds(l) then return true; endif;
  for e: core_t do
    if trk_holds(e, l) then return true; endif;
    if rel[e].main & rel[e].line = l then return true; endif;
  endfor;
  return false;
end;

-- the phase is remote only for a missing entry whose RAC entry reads as not filling
function local_phase(l: line_t): boolean;
begin
  if fwd_holds(l) then return true; endif;
  for e: core_t do
    if rel[e].main & rel[e].line = l then return true; endif;
    if trk_holds(e, l) & !(trk[e].state = TRK_MISS & !rac[e].filling) then return true; endif;
  endfor;
  return false;
end;

function merge_owner(l: line_t; k: core_t; var owner: core_t): boolean;
begin
  for e: core_t do
    if e != k & trk[e].state = TRK_MISS & trk[e].line = l & trk[e].op = REQ_RDS & !rac[e].filling then
      owner := e;
      return true;
    endif;
  endfor;
  return false;
end;

-- wait lists

procedure wake_head(l: line_t);
begin
  alias w: waits[l] do
    if w.count > 0 then
      if w.entry[0].is_fwd then
        fwd.state := FWD_QUEUED;
        fwd.replay := true;
      else
        trk[w.entry[0].core].state := TRK_QUEUED;
        trk[w.entry[0].core].replay := true;
      endif;
      for i := 0 to CORE_COUNT - 1 do w.entry[i] := w.entry[i + 1]; endfor;
      undefine w.entry[CORE_COUNT];
      w.count := w.count - 1;
    endif;
  endalias;
end;

procedure wake_forward(l: line_t);
var found: boolean;
begin
  found := false;
  alias w: waits[l] do
    for i := 0 to CORE_COUNT do
      if i < w.count then
        if w.entry[i].is_fwd then found := true; endif;
        if found then
          if i < CORE_COUNT then w.entry[i] := w.entry[i + 1]; endif;
        endif;
      endif;
    endfor;
    if found then
      undefine w.entry[w.count - 1];
      w.count := w.count - 1;
      fwd.state := FWD_QUEUED;
      fwd.replay := true;
    endif;
  endalias;
end;

procedure release_line(l: line_t);
begin
  recent_release[l] := 3;
  if !line_locked(l) then
    wake_head(l);
  elsif !local_phase(l) then
    wake_forward(l);
  endif;
end;

procedure add_waiter(l: line_t; k: core_t);
begin
  alias w: waits[l] do
    w.entry[w.count].is_fwd := false;
    w.entry[w.count].core := k;
    w.count := w.count + 1;
  endalias;
end;

-- a forward goes behind the leading waiters that the cluster's state satisfies
procedure add_forward_waiter(l: line_t);
var at: wait_count_t;
    i: wait_count_t;
    stop: boolean;
    op: req_op_e;
begin
  at := 0;
  stop := false;
  alias w: waits[l] do
    for i := 0 to CORE_COUNT do
      if !stop & i < w.count then
        op := trk[w.entry[i].core].op;
        if exclusive(dir[l].state) | (op = REQ_RDS & dir[l].state = CL_S) then
          at := i + 1;
        else
          stop := true;
        endif;
      endif;
    endfor;
    for n := 0 to CORE_COUNT - 1 do
      i := CORE_COUNT - n;
      if i > at & i <= w.count then w.entry[i] := w.entry[i - 1]; endif;
    endfor;
    w.entry[at].is_fwd := true;
    undefine w.entry[at].core;
    w.count := w.count + 1;
  endalias;
end;

-- environment: the home and the other clusters

-- the home takes an entry's next generation only once it has opened the previous one
procedure send_request(r: core_t; kind: msg_kind_t; l: line_t);
begin
  for m: line_t do
    if env[m].request != 0 & env[m].requester = r then
      error "request of an entry whose previous request the home has not opened";
    endif;
  endfor;
  if env[l].request != 0 then error "second request for one line at the home"; endif;
  env[l].request := kind;
  env[l].requester := r;
  rac[r].req := R_WAIT;
end;

procedure send_unblock(l: line_t; g: grant_e);
begin
  if !env[l].busy_ours then error "Unblock with no transaction open"; endif;
  env[l].busy_ours := false;
  env[l].view := (g = GRANT_S) ? VIEW_SHARER : VIEW_OWNER;
end;

procedure forward_answer(l: line_t; with_data: boolean; v: value_t; kept_shared: boolean);
begin
  if with_data & v != latest[l] then error "forward answered with stale data"; endif;
  if env[l].forward = MSG_FWDGETS & with_data then
    env[l].remote := REMOTE_SHARED;
    env[l].view := (kept_shared) ? VIEW_SHARER : VIEW_NONE;
  else
    env[l].remote := REMOTE_EXCL;
    env[l].view := VIEW_NONE;
  endif;
  env[l].forward := 0;
end;

-- a miss goes once the previous fill is done and its readers are served, and may leave
-- ahead of the previous Unblock
function miss_may_go(r: core_t): boolean;
begin
  return rac[r].buf = BUF_NONE & !(FILLING_PER_REQUEST & rac[r].unblock & !rac[r].fill_done);
end;

-- decode in P2

function effective_op(k: core_t; op: req_op_e; d: dir_t): req_op_e;
begin
  if op = REQ_UPG & !d.sharers[k] then return REQ_RDX; endif;
  return op;
end;

function outcome(k: core_t; op: req_op_e; d: dir_t): outcome_e;
begin
  if d.state = CL_I then return OUT_MISS; endif;
  if op = REQ_RDS then
    if d.l1_excl & others(k, d) then return OUT_SNOOP; endif;
    return OUT_GRANT;
  endif;
  if others(k, d) then return OUT_SNOOP; endif;
  if d.state = CL_S then return OUT_MISS; endif;
  return OUT_GRANT;
end;

procedure clear_dir(l: line_t);
begin
  dir[l].state := CL_I;
  for j: core_t do dir[l].sharers[j] := false; endfor;
  dir[l].l1_excl := false;
end;

procedure new_event(l: line_t; kind: evt_kind_e; k: core_t);
begin
  undefine evt[l];
  evt[l].valid := true;
  evt[l].kind := kind;
  evt[l].trk := k;
end;

procedure apply_snoops(var d: dir_t; snooped: core_vec_t; invalidate: boolean);
begin
  for j: core_t do
    if snooped[j] & invalidate then d.sharers[j] := false; endif;
  endfor;
  d.l1_excl := false;
end;

procedure serve(l: line_t; k: core_t; var p: pass_t; completion: boolean);
var op: req_op_e;
    o: outcome_e;
begin
  op := effective_op(k, trk[k].op, dir[l]);
  trk[k].op := op;
  o := outcome(k, op, dir[l]);
  switch o
  case OUT_GRANT:
    new_event(l, EVT_GRANT, k);
    p.has_rsp := true;
    p.rsp_data := array_data[l];
    if op = REQ_RDS then
      dir[l].l1_excl := exclusive(dir[l].state) & !others(k, dir[l]);
      dir[l].sharers[k] := true;
      p.rsp_op := (dir[l].l1_excl) ? RSP_DATAE : RSP_DATAS;
    else
      dir[l].sharers[k] := true;
      dir[l].l1_excl := true;
      p.rsp_op := (op = REQ_UPG) ? RSP_GRANTX : RSP_DATAM;
      if op = REQ_UPG then undefine p.rsp_data; endif;
    endif;
  case OUT_SNOOP:
    new_event(l, EVT_SNOOP, k);
    evt[l].snp_op := (op = REQ_RDS) ? SNP_SHARED : SNP_INV;
    for j: core_t do
      evt[l].cores[j] := j != k & dir[l].sharers[j];
    endfor;
  case OUT_MISS:
    if completion & op = REQ_RDS then error "completion pass for a read misses"; endif;
    if RETRY_MISS_WHILE_FILLING & (rac[k].filling | rac[k].buf != BUF_NONE) then
      new_event(l, EVT_RETRY, k);
      evt[l].completion := completion;
      return;
    endif;
    new_event(l, EVT_MISS, k);
    -- the RAC takes the miss from the unregistered P2 event
    if op = REQ_RDS then
      rac[k].req_kind := MSG_GETS;
    elsif op = REQ_UPG & dir[l].state = CL_S then
      rac[k].req_kind := MSG_UPG;
    else
      rac[k].req_kind := MSG_GETX;
    endif;
    rac[k].req_line := l;
    rac[k].req := R_SEND;
    if miss_may_go(k) then send_request(k, rac[k].req_kind, l); endif;
  endswitch;
end;

procedure forward_respond(l: line_t);
begin
  switch fwd.kind
  case MSG_FWDGETS:
    forward_answer(l, true, array_data[l], true);
    dir[l].state := CL_S;
    dir[l].l1_excl := false;
  case MSG_FWDGETX:
    forward_answer(l, true, array_data[l], false);
    clear_dir(l);
  case MSG_INV:
    forward_answer(l, false, 0, false);
    clear_dir(l);
  endswitch;
end;

procedure forward_act(l: line_t);
var recall: boolean;
begin
  recall := false;
  if dir[l].state = CL_I then
    forward_answer(l, false, 0, false);
    new_event(l, EVT_FWD_RESULT, 0);
    evt[l].result := FWDR_DONE;
    return;
  endif;
  if (fwd.kind = MSG_INV) != (dir[l].state = CL_S) then error "forward illegal for the line's state"; endif;
  new_event(l, EVT_FWD_RESULT, 0);
  for j: core_t do
    evt[l].cores[j] := dir[l].sharers[j] & (fwd.kind != MSG_FWDGETS | dir[l].l1_excl);
    if evt[l].cores[j] then recall := true; endif;
  endfor;
  if recall then
    evt[l].result := FWDR_RECALL;
    evt[l].snp_op := (fwd.kind = MSG_FWDGETS) ? SNP_SHARED : SNP_INV;
  else
    undefine evt[l].cores;
    evt[l].result := FWDR_DONE;
    forward_respond(l);
  endif;
end;

procedure decode(l: line_t; var p: pass_t);
var k: core_t;
    d: dir_t;
    o: outcome_e;
begin
  if p.kind != PASS_FWD & p.kind != PASS_FWDDONE then k := p.core; endif;
  switch p.kind
  case PASS_REQ:
    if p.lookup = LK_MERGE then
      new_event(l, EVT_MERGE, k);
      evt[l].owner := p.owner;
    elsif p.lookup = LK_HELD then
      new_event(l, EVT_WAIT, k);
    elsif !p.slot & outcome(k, effective_op(k, trk[k].op, dir[l]), dir[l]) = OUT_GRANT then
      new_event(l, EVT_RETRY, k);
      evt[l].completion := false;
    else
      serve(l, k, p, false);
    endif;
  case PASS_SNPDONE:
    d := dir[l];
    apply_snoops(d, trk[k].snooped, trk[k].op != REQ_RDS);
    if trk[k].dirty then d.state := CL_M; endif;
    o := outcome(k, effective_op(k, trk[k].op, d), d);
    if o = OUT_GRANT & !p.slot then
      new_event(l, EVT_RETRY, k);
      evt[l].completion := true;
    else
      dir[l] := d;
      if trk[k].dirty then array_data[l] := trk[k].data; endif;
      trk[k].dirty := false;
      undefine trk[k].data;
      for j: core_t do trk[k].snooped[j] := false; endfor;
      serve(l, k, p, true);
    endif;
  case PASS_FILL:
    switch p.grant
    case GRANT_S: dir[l].state := CL_S;
    case GRANT_E: dir[l].state := CL_E;
    case GRANT_M: dir[l].state := CL_M;
    case GRANT_X:
      if dir[l].state != CL_S then error "GrantX for a line not held shared"; endif;
      dir[l].state := CL_M;
    endswitch;
    dir[l].sharers := p.cores;
    dir[l].l1_excl := p.grant != GRANT_S;
    for j: core_t do
      if p.cores[j] & j != k then dir[l].l1_excl := false; endif;
    endfor;
    if p.grant != GRANT_X then array_data[l] := p.data; endif;
    new_event(l, EVT_FILL_DONE, k);
  case PASS_WB:
    if !(dir[l].sharers[k] & dir[l].l1_excl & exclusive(dir[l].state)) then
      error "WbData from a core that is not the owner";
    endif;
    array_data[l] := p.data;
    dir[l].state := CL_M;
    dir[l].sharers[k] := false;
    dir[l].l1_excl := false;
    p.has_rsp := true;
    p.rsp_op := RSP_WBACK;
    new_event(l, EVT_WB_DONE, k);
  case PASS_FWD:
    if p.lookup = LK_LOCAL then
      new_event(l, EVT_FWD_RESULT, 0);
      evt[l].result := FWDR_WAIT;
    else
      forward_act(l);
    endif;
  case PASS_FWDDONE:
    apply_snoops(dir[l], fwd.snooped, fwd.kind != MSG_FWDGETS);
    if fwd.dirty then
      array_data[l] := fwd.data;
      dir[l].state := CL_M;
    endif;
    forward_respond(l);
    new_event(l, EVT_FWD_RESULT, 0);
    evt[l].result := FWDR_DONE;
  endswitch;
end;

-- registered bank events, taken by the tracker, RAC and forward handler a cycle after P2

procedure take_event(l: line_t);
var k: core_t;
    r: core_t;
begin
  if !evt[l].valid then return; endif;
  k := evt[l].trk;
  switch evt[l].kind
  case EVT_GRANT:
    trk[k].state := TRK_GRANT;
  case EVT_WAIT:
    trk[k].state := TRK_WAIT;
    add_waiter(l, k);
    -- a wait decided from a lookup that missed a release is woken at once
    if recent_release[l] > 0 then release_line(l); endif;
  case EVT_MERGE:
    r := evt[l].owner;
    if rac[r].merge_closed then
      trk[k].state := TRK_RETRY;
    else
      for j: core_t do
        if rac[r].readers[j] & trk[j].line != l then error "reader merged onto a serve list of another line"; endif;
      endfor;
      trk[k].state := TRK_MERGED;
      trk[k].owner := r;
      rac[r].readers[k] := true;
      rac[k].served := false;
    endif;
  case EVT_SNOOP:
    trk[k].state := TRK_SNOOP;
    for j: core_t do
      trk[k].pending[j] := evt[l].cores[j];
      trk[k].snooped[j] := evt[l].cores[j];
      if evt[l].cores[j] then push_snp(j, evt[l].snp_op, l, false, k); endif;
    endfor;
  case EVT_MISS:
    trk[k].state := TRK_MISS;
    if FILLING_PER_REQUEST then rac[k].filling := false; endif;
    rac[k].served := false;
    rac[k].merge_closed := false;
    wake_forward(l);
  case EVT_FILL_DONE:
    if !rac[k].unblock | rac[k].unblock_line != l then error "fill done with no Unblock kept"; endif;
    rac[k].fill_done := true;
    rac[k].filling := false;
    for j: core_t do
      if ((j = k & trk[j].state = TRK_MISS) | (trk[j].state = TRK_MERGED & trk[j].owner = k)) & trk[j].line = l then
        trk[j].state := TRK_GRANT;
      endif;
      if rel[j].main & rel[j].fill_wait & rel[j].fill_rac = k & rel[j].line = l then
        rel[j].fill_wait := false;
        undefine rel[j].fill_rac;
      endif;
    endfor;
    if WAKE_FORWARD_ON_FILL_DONE then
      for l2: line_t do
        if fwd.state = FWD_WAIT & fwd.line = l2 & !local_phase(l2) then wake_forward(l2); endif;
      endfor;
    endif;
  case EVT_WB_DONE:
    wb_in_flight[k] := false;
  case EVT_FWD_RESULT:
    switch evt[l].result
    case FWDR_WAIT:
      fwd.state := FWD_WAIT;
      add_forward_waiter(l);
      if recent_release[l] > 0 then release_line(l); endif;
    case FWDR_RECALL:
      fwd.state := FWD_SNOOP;
      for j: core_t do
        fwd.pending[j] := evt[l].cores[j];
        fwd.snooped[j] := evt[l].cores[j];
        if evt[l].cores[j] then push_snp(j, evt[l].snp_op, l, true, j); endif;
      endfor;
    case FWDR_DONE:
      undefine fwd;
      fwd.state := FWD_IDLE;
      fwd.kind := 0;
      fwd.replay := false;
      fwd.dirty := false;
      for j: core_t do fwd.pending[j] := false; fwd.snooped[j] := false; endfor;
      release_line(l);
    endswitch;
  case EVT_RETRY:
    if evt[l].completion then
      trk[k].state := TRK_DONE;
    else
      trk[k].state := TRK_RETRY;
    endif;
  endswitch;
  undefine evt[l];
  evt[l].valid := false;
end;

-- arbitration into P0, highest priority first; the pass goes to P1 at the edge

procedure request_pass(var p: pass_t; k: core_t);
begin
  p.valid := true;
  p.kind := PASS_REQ;
  p.core := k;
  p.slot := false;
  p.has_rsp := false;
end;

procedure new_request(l: line_t; rsp_full: core_vec_t; var p: pass_t; var chosen: boolean);
begin
  for k: core_t do
    if !chosen & core[k].port & core[k].pending_line = l & trk[k].state = TRK_IDLE & !rsp_full[k] &
       !(rel[k].main & rel[k].line = l) then
      trk[k].state := TRK_QUEUED;
      trk[k].op := core[k].pending;
      trk[k].line := l;
      trk[k].replay := false;
      core[k].port := false;
      request_pass(p, k);
      chosen := true;
    endif;
  endfor;
end;

procedure arbitrate(l: line_t; rsp_full: core_vec_t; offer: pass_t; var p: pass_t; var offer_taken: boolean);
var chosen: boolean;
begin
  chosen := false;
  undefine p;
  p.valid := false;

  -- only a new request goes ahead of a fill in its first cycle in the fill register
  if fill_reg[l].valid & fill_reg[l].first then new_request(l, rsp_full, p, chosen); endif;
  if !chosen & fill_reg[l].valid then
    p.kind := PASS_FILL; p.core := fill_reg[l].rac; p.grant := fill_reg[l].grant;
    if fill_reg[l].grant != GRANT_X then p.data := fill_reg[l].data; endif;
    p.cores := fill_reg[l].cores;
    undefine fill_reg[l];
    fill_reg[l].valid := false;
    chosen := true;
  elsif !chosen & offer.valid then
    p := offer;
    offer_taken := true;
    chosen := true;
  endif;
  for k: core_t do
    if !chosen & trk[k].state = TRK_DONE & trk[k].line = l & none_set(trk[k].pending) & !rsp_full[k] then
      p.kind := PASS_SNPDONE; p.core := k; p.slot := false;
      trk[k].state := TRK_PASS;
      chosen := true;
    endif;
  endfor;
  if !chosen & fwd.state = FWD_DONE & fwd.line = l & none_set(fwd.pending) then
    p.kind := PASS_FWDDONE;
    fwd.state := FWD_PASS;
    chosen := true;
  endif;
  if !chosen & fwd.state = FWD_QUEUED & fwd.replay & fwd.line = l then
    p.kind := PASS_FWD;
    fwd.replay := false;
    chosen := true;
  endif;
  for k: core_t do
    if !chosen & wb_src[k].valid & wb_src[k].line = l & wb_src[k].slot then
      p.kind := PASS_WB; p.core := k; p.slot := true; p.data := wb_src[k].data;
      undefine wb_src[k];
      wb_src[k].valid := false;
      chosen := true;
    endif;
  endfor;
  for k: core_t do
    if !chosen & trk[k].replay & trk[k].line = l & !rsp_full[k] then
      trk[k].replay := false;
      request_pass(p, k);
      chosen := true;
    endif;
  endfor;
  if !chosen then new_request(l, rsp_full, p, chosen); endif;
  if chosen then
    p.valid := true;
    if p.kind != PASS_REQ & p.kind != PASS_SNPDONE & p.kind != PASS_WB then p.slot := false; endif;
    p.has_rsp := false;
  endif;
end;

procedure lookup(l: line_t; var p: pass_t);
var o: core_t;
begin
  switch p.kind
  case PASS_REQ:
    if trk[p.core].op = REQ_RDS & merge_owner(l, p.core, o) then
      p.lookup := LK_MERGE;
      p.owner := o;
    elsif line_locked(l) then
      p.lookup := LK_HELD;
    else
      p.lookup := LK_FREE;
    endif;
  case PASS_FWD:
    p.lookup := (line_locked(l) & local_phase(l)) ? LK_LOCAL : LK_FREE;
  else
    p.lookup := LK_FREE;
  endswitch;
end;

-- RAC: owner and reader responses, direct path and fill engine

function owner_rsp(r: core_t): rsp_op_e;
begin
  alias b: rac[r] do
    if b.buf_grant = GRANT_X then return RSP_GRANTX; endif;
    if b.req_kind != MSG_GETS then return RSP_DATAM; endif;
    if b.buf_grant = GRANT_S | !none_set(b.readers) then return RSP_DATAS; endif;
    return RSP_DATAE;
  endalias;
end;

-- the direct path takes a Data answer when nothing of the entry's previous request is kept,
-- its Unblock included, the bank's fill register and stage B are empty and the owner's core
-- has a free slot
function direct_path_open(): boolean;
begin
  if !fab_in.valid then return false; endif;
  if fab_in.grant = GRANT_X then return false; endif;
  return rac[fab_in.entry].buf = BUF_NONE & !rac[fab_in.entry].unblock & !fill_reg[fab_in.line].valid &
         !stage_b.valid & free_slots(fab_in.entry) > 0;
end;

procedure owner_written(r: core_t; l: line_t);
begin
  alias b: rac[r] do
    if b.unblock then error "fill loaded over the previous request's Unblock"; endif;
    b.served := true;
    b.merge_closed := true;
    b.unblock := true;
    b.unblock_line := l;
    b.unblock_grant := b.buf_grant;
    b.fill_done := false;
    b.unserved := b.readers;
    if none_set(b.readers) then
      b.buf := BUF_NONE;
      undefine b.buf_line;
      undefine b.buf_grant;
      undefine b.buf_data;
    else
      b.buf := BUF_READERS;
    endif;
    undefine b.req_kind;
    undefine b.req_line;
  endalias;
end;

procedure reader_written(r: core_t; j: core_t);
begin
  alias b: rac[r] do
    b.unserved[j] := false;
    rac[j].served := true;
    if none_set(b.unserved) then
      b.buf := BUF_NONE;
      undefine b.buf_line;
      undefine b.buf_grant;
      undefine b.buf_data;
      for i: core_t do b.readers[i] := false; endfor;
    endif;
  endalias;
end;

startstate "reset"
begin
  undefine core;
  undefine pipe;
  undefine evt;
  undefine trk;
  undefine rel;
  undefine rac;
  undefine stage_b;
  undefine fill_reg;
  undefine fab_in;
  undefine wb_src;
  undefine fwd;
  undefine waits;
  undefine env;
  for k: core_t do
    core[k].pending := REQ_NONE;
    core[k].port := false;
    core[k].rsp_count := 0;
    core[k].reserved := 0;
    core[k].snp_count := 0;
    core[k].srsp_count := 0;
    trk[k].state := TRK_IDLE;
    trk[k].dirty := false;
    trk[k].replay := false;
    rel[k].main := false;
    rac[k].req := R_IDLE;
    rac[k].buf := BUF_NONE;
    rac[k].unblock := false;
    rac[k].fill_done := false;
    rac[k].filling := false;
    rac[k].served := false;
    rac[k].merge_closed := false;
    wb_src[k].valid := false;
    wb_in_flight[k] := false;
    for j: core_t do
      trk[k].pending[j] := false;
      trk[k].snooped[j] := false;
      rac[k].readers[j] := false;
      rac[k].unserved[j] := false;
      fwd.pending[j] := false;
      fwd.snooped[j] := false;
    endfor;
    for l: line_t do
      core[k].l1[l].state := L1_I;
      core[k].writeback[l] := false;
    endfor;
  endfor;
  for l: line_t do
    for s: stage_t do pipe[l][s].valid := false; endfor;
    evt[l].valid := false;
    clear_dir(l);
    array_data[l] := 0;
    fill_reg[l].valid := false;
    tag_array[l] := false;
    tag_reg[l] := false;
    waits[l].count := 0;
    env[l].view := VIEW_NONE;
    env[l].busy_ours := false;
    env[l].request := 0;
    env[l].forward := 0;
    env[l].remote := REMOTE_NONE;
    latest[l] := 0;
    recent_release[l] := 0;
  endfor;
  if DROPPED_OWNER then env[LINE_COUNT - 1].view := VIEW_OWNER; endif;
  budget[0] := CORE0_REQUESTS;
  budget[1] := CORE1_REQUESTS;
  stage_b.valid := false;
  fab_in.valid := false;
  fwd.state := FWD_IDLE;
  fwd.kind := 0;
  fwd.dirty := false;
  fwd.replay := false;
end;

-- one clock edge of the whole block
rule "clock"
  true
==>
var free: array [core_t] of rsp_count_t;
    taken: array [core_t] of rsp_count_t;
    rsp_full: core_vec_t;
    looked: array [line_t] of pass_t;
    entering: array [line_t] of pass_t;
    moves: array [line_t] of boolean;
    fill_in_p2: array [line_t] of boolean;
    fill_reg_was: array [line_t] of boolean;
    offer: array [line_t] of pass_t;
    offer_taken: array [line_t] of boolean;
    direct: boolean;
    engine_fires: boolean;
    b: engine_t;
    r: core_t;
    l: line_t;
    g: grant_e;
    ask_core: core_t;
    ask_where: 0..3;
    head: srsp_t;
    matches: boolean;
    owner: core_t;
    leaving: pass_t;
begin
  -- slot states at the start of the cycle
  for k: core_t do
    free[k] := free_slots(k);
    taken[k] := 0;
    rsp_full[k] := free[k] = 0;
  endfor;
  for m: line_t do
    fill_reg_was[m] := fill_reg[m].valid;
    fill_in_p2[m] := pipe[m][2].valid & pipe[m][2].kind = PASS_FILL;
  endfor;
  direct := direct_path_open();

  -- P1 lookups against the registered lock state
  for m: line_t do
    looked[m] := pipe[m][1];
    if looked[m].valid then lookup(m, looked[m]); endif;
    moves[m] := !pipe[m][2].valid & !pipe[m][3].valid;
  endfor;

  for m: line_t do
    if recent_release[m] > 0 then recent_release[m] := recent_release[m] - 1; endif;
  endfor;

  -- release engine hands lines on
  for e: core_t do
    if rel[e].main & !rel[e].fill_wait then
      l := rel[e].line;
      undefine rel[e];
      rel[e].main := false;
      release_line(l);
    endif;
  endfor;

  -- fills offered to P0 by the direct path and stage B
  for m: line_t do
    undefine offer[m];
    offer[m].valid := false;
    offer_taken[m] := false;
  endfor;
  if direct then
    l := fab_in.line;
    offer[l].valid := true;
    offer[l].kind := PASS_FILL;
    offer[l].core := fab_in.entry;
    offer[l].grant := fab_in.grant;
    offer[l].data := fab_in.data;
  endif;
  engine_fires := false;
  if stage_b.valid & stage_b.owner then
    alias a: rac[stage_b.entry] do
      if !fill_reg_was[a.buf_line] then
        engine_fires := true;
        offer[a.buf_line].valid := true;
        offer[a.buf_line].kind := PASS_FILL;
        offer[a.buf_line].core := stage_b.entry;
        offer[a.buf_line].grant := a.buf_grant;
        if a.buf_grant != GRANT_X then offer[a.buf_line].data := a.buf_data; endif;
      endif;
    endalias;
  endif;

  -- P0 is closed while P1 is held, and while a fill in P2 meets a loaded tag write register,
  -- whose tags then take the array's port
  for m: line_t do
    undefine entering[m];
    entering[m].valid := false;
    if (!pipe[m][1].valid | moves[m]) & !(fill_in_p2[m] & tag_reg[m]) then
      arbitrate(m, rsp_full, offer[m], entering[m], offer_taken[m]);
    endif;
    if fill_reg[m].valid then fill_reg[m].first := false; endif;
    if entering[m].valid then
      entering[m].tag := (fill_in_p2[m] & TAG_BYPASS_FROM_P2) | tag_reg[m] | tag_array[m];
    endif;
  endfor;

  -- registered events of last cycle's P2
  for m: line_t do take_event(m); endfor;

  -- ingress retires SRSP in arrival order
  for k: core_t do
    if core[k].srsp_count > 0 then
      head := core[k].srsp[0];
      switch head.op
      case SRSP_WBDATA:
        if !wb_in_flight[k] then
          wb_src[k].valid := true;
          wb_src[k].line := head.line;
          wb_src[k].data := head.data;
          wb_src[k].slot := false;
          wb_in_flight[k] := true;
          pop_srsp(k);
        endif;
      case SRSP_GRANTACK:
        if !wb_in_flight[k] then
          alias t: trk[k] do
            matches := (t.state = TRK_GRANT | t.state = TRK_MISS | t.state = TRK_MERGED) &
                       t.line = head.line;
            if !matches then error "GrantAck with no grant"; endif;
            if (t.state = TRK_GRANT | rac[k].served) & !rel[k].main then
              rel[k].main := true;
              rel[k].line := t.line;
              rel[k].fill_wait := t.state != TRK_GRANT;
              if t.state = TRK_MISS then
                rel[k].fill_rac := k;
              elsif t.state = TRK_MERGED then
                rel[k].fill_rac := t.owner;
              endif;
              undefine trk[k];
              trk[k].state := TRK_IDLE;
              trk[k].dirty := false;
              trk[k].replay := false;
              for j: core_t do trk[k].pending[j] := false; trk[k].snooped[j] := false; endfor;
              pop_srsp(k);
            endif;
          endalias;
        endif;
      case SRSP_SNPACK, SRSP_SNPACKDATA:
        if !wb_in_flight[k] then
          pop_srsp(k);
          if head.by_fwd then
            if fwd.state != FWD_SNOOP | !fwd.pending[k] | fwd.line != head.line then
              error "snoop response not pending";
            endif;
            fwd.pending[k] := false;
            if head.op = SRSP_SNPACKDATA then
              fwd.dirty := true;
              fwd.data := head.data;
            endif;
            if none_set(fwd.pending) then fwd.state := FWD_DONE; endif;
          else
            r := head.trk;
            if trk[r].state != TRK_SNOOP | !trk[r].pending[k] | trk[r].line != head.line then
              error "snoop response not pending";
            endif;
            trk[r].pending[k] := false;
            if head.op = SRSP_SNPACKDATA then
              trk[r].dirty := true;
              trk[r].data := head.data;
            endif;
            if none_set(trk[r].pending) then trk[r].state := TRK_DONE; endif;
          endif;
        endif;
      endswitch;
    endif;
  endfor;

  -- fill engine stage B writes the line it read last cycle
  if stage_b.valid then
    b := stage_b;
    alias a: rac[b.entry] do
      if b.owner then
        if engine_fires then
          if a.buf_grant = GRANT_X then
            write_rsp(b.target, RSP_GRANTX, a.buf_line, 0, true);
          else
            write_rsp(b.target, owner_rsp(b.entry), a.buf_line, a.buf_data, true);
          endif;
          -- a merge seen in this cycle is in both the response and the pass
          for j: core_t do offer[a.buf_line].cores[j] := j = b.entry | a.readers[j]; endfor;
          owner_written(b.entry, a.buf_line);
          undefine stage_b;
          stage_b.valid := false;
        endif;
      else
        write_rsp(b.target, RSP_DATAS, a.buf_line, a.buf_data, true);
        reader_written(b.entry, b.target);
        undefine stage_b;
        stage_b.valid := false;
      endif;
    endalias;
  endif;

  -- Data or GrantX in the fabric-in register
  if fab_in.valid then
    r := fab_in.entry;
    l := fab_in.line;
    g := fab_in.grant;
    alias a: rac[r] do
      if a.req != R_WAIT | a.req_line != l then error "answer for no request"; endif;
      if a.buf != BUF_NONE then error "answer while the line buffer is in use"; endif;
      a.req := R_IDLE;
      a.filling := true;
      a.buf_line := l;
      a.buf_grant := g;
      if g != GRANT_X then a.buf_data := fab_in.data; endif;
      if direct then
        write_rsp(r, owner_rsp(r), l, fab_in.data, false);
        taken[r] := taken[r] + 1;
        for j: core_t do offer[l].cores[j] := j = r | a.readers[j]; endfor;
        owner_written(r, l);
      else
        a.buf := BUF_OWNER;
      endif;
    endalias;
    undefine fab_in;
    fab_in.valid := false;
  elsif !stage_b.valid then
    -- stage A: the first entry with work, owner before its readers
    undefine b;
    b.valid := false;
    for e: core_t do
      if !b.valid & rac[e].buf = BUF_OWNER & !rac[e].unblock then
        b.valid := true; b.entry := e; b.target := e; b.owner := true;
      endif;
      for j: core_t do
        if !b.valid & rac[e].buf = BUF_READERS & rac[e].unserved[j] then
          b.valid := true; b.entry := e; b.target := j; b.owner := false;
        endif;
      endfor;
    endfor;
    if b.valid then
      if free[b.target] > taken[b.target] then
        taken[b.target] := taken[b.target] + 1;
        core[b.target].reserved := core[b.target].reserved + 1;
        stage_b := b;
      endif;
    endif;
  endif;

  -- a fill that P0 did not take waits in its bank's fill register
  for m: line_t do
    if offer[m].valid then
      if offer_taken[m] then
        entering[m].cores := offer[m].cores;
      else
        fill_reg[m].valid := true;
        fill_reg[m].first := true;
        fill_reg[m].rac := offer[m].core;
        fill_reg[m].grant := offer[m].grant;
        if offer[m].grant != GRANT_X then fill_reg[m].data := offer[m].data; endif;
        fill_reg[m].cores := offer[m].cores;
      endif;
    endif;
  endfor;

  -- a held miss goes once the previous fill is done and its readers are served
  for e: core_t do
    if rac[e].req = R_SEND & miss_may_go(e) then
      send_request(e, rac[e].req_kind, rac[e].req_line);
    endif;
  endfor;

  -- pipelines
  for m: line_t do
    alias q: pipe[m] do
      -- P4 writes the response line or gives the slot back
      if q[4].valid then
        if q[4].has_rsp then
          if q[4].rsp_op = RSP_WBACK | q[4].rsp_op = RSP_GRANTX then
            write_rsp(q[4].core, q[4].rsp_op, m, 0, true);
          else
            write_rsp(q[4].core, q[4].rsp_op, m, q[4].rsp_data, true);
          endif;
        elsif q[4].slot then
          core[q[4].core].reserved := core[q[4].core].reserved - 1;
        endif;
      endif;
      q[4] := q[3];
      leaving := q[2];
      undefine q[3];
      q[3].valid := false;
      undefine q[2];
      q[2].valid := false;
      if leaving.valid then
        if leaving.tag != (tag_reg[m] | tag_array[m]) then error "pass decodes with stale tags"; endif;
        decode(m, leaving);
        q[3] := leaving;
        if !q[3].has_rsp then
          undefine q[3].rsp_op;
          undefine q[3].rsp_data;
        endif;
        undefine q[3].grant;
        undefine q[3].data;
        undefine q[3].cores;
        undefine q[3].lookup;
        undefine q[3].owner;
        undefine q[3].tag;
      endif;

      -- tag write register, written to the array in a cycle in which P0 issues nothing
      if fill_in_p2[m] then
        if tag_reg[m] then tag_array[m] := true; endif;
        tag_reg[m] := true;
        if q[1].valid then q[1].tag := true; endif;
      elsif tag_reg[m] & !entering[m].valid then
        tag_array[m] := true;
        tag_reg[m] := false;
      endif;

      if looked[m].valid & moves[m] then
        q[2] := looked[m];
        undefine q[1];
        q[1].valid := false;
      endif;
      if entering[m].valid then
        q[1] := entering[m];
      endif;
    endalias;
  endfor;

  -- bank slot asks, granted after the RAC and lower bank first, valid next cycle
  for m: line_t do
    ask_where := 0;
    if looked[m].valid & (looked[m].kind = PASS_REQ | looked[m].kind = PASS_SNPDONE) & !looked[m].slot then
      ask_where := (moves[m]) ? 2 : 1;
      ask_core := looked[m].core;
    else
      for k: core_t do
        if ask_where = 0 & wb_src[k].valid & wb_src[k].line = m & !wb_src[k].slot then
          ask_where := 3;
          ask_core := k;
        endif;
      endfor;
      if ask_where = 0 & entering[m].valid &
         (entering[m].kind = PASS_REQ | entering[m].kind = PASS_SNPDONE) then
        ask_where := 1;
        ask_core := entering[m].core;
      endif;
    endif;
    if ask_where != 0 then
      if free[ask_core] > taken[ask_core] then
        taken[ask_core] := taken[ask_core] + 1;
        core[ask_core].reserved := core[ask_core].reserved + 1;
        switch ask_where
        case 1: pipe[m][1].slot := true;
        case 2: pipe[m][2].slot := true;
        case 3: wb_src[ask_core].slot := true;
        endswitch;
      endif;
    endif;
  endfor;
endrule;

-- Data is kept relative to the latest store: after a store every value of the line is
-- flipped so that the latest is 0, which halves the states of each line.
procedure flip(var v: value_t);
begin
  v := 1 - v;
end;

procedure normalize(l: line_t);
begin
  if latest[l] = 0 then return; endif;
  latest[l] := 0;
  array_data[l] := 1 - array_data[l];
  for k: core_t do
    alias a: core[k] do
      if a.l1[l].state != L1_I then flip(a.l1[l].data); endif;
      for i: rsp_pos_t do
        if i < a.rsp_count then
          if a.rsp[i].line = l & a.rsp[i].op != RSP_WBACK & a.rsp[i].op != RSP_GRANTX then flip(a.rsp[i].data); endif;
        endif;
      endfor;
      for i: srsp_pos_t do
        if i < a.srsp_count then
          if a.srsp[i].line = l & (a.srsp[i].op = SRSP_WBDATA | a.srsp[i].op = SRSP_SNPACKDATA) then
            flip(a.srsp[i].data);
          endif;
        endif;
      endfor;
    endalias;
    if trk[k].dirty & trk[k].line = l then flip(trk[k].data); endif;
    if rac[k].buf != BUF_NONE & rac[k].buf_line = l & rac[k].buf_grant != GRANT_X then flip(rac[k].buf_data); endif;
    if wb_src[k].valid & wb_src[k].line = l then flip(wb_src[k].data); endif;
  endfor;
  if fill_reg[l].valid then flip(fill_reg[l].data); endif;
  for s: stage_t do
    alias p: pipe[l][s] do
      if p.valid then
        if (p.kind = PASS_FILL & s <= 2 & p.grant != GRANT_X) | (p.kind = PASS_WB & s <= 2) then flip(p.data); endif;
        if s >= 3 & p.has_rsp then
          if p.rsp_op != RSP_WBACK & p.rsp_op != RSP_GRANTX then flip(p.rsp_data); endif;
        endif;
      endif;
    endalias;
  endfor;
  if fab_in.valid & fab_in.line = l & fab_in.grant != GRANT_X then flip(fab_in.data); endif;
  if fwd.state != FWD_IDLE & fwd.dirty & fwd.line = l then flip(fwd.data); endif;
end;

-- cores

ruleset k: core_t; l: line_t do
  alias a: core[k] do
  alias c: core[k].l1[l] do

  rule "core RdS"
    budget[k] > 0 & c.state = L1_I & a.pending = REQ_NONE & !a.writeback[l] & (k = 0 | l < CORE1_LINES)
  ==>
  begin
    a.pending := REQ_RDS;
    a.pending_line := l;
    a.port := true;
    budget[k] := budget[k] - 1;
  endrule;

  rule "core RdX"
    budget[k] > 0 & c.state = L1_I & a.pending = REQ_NONE & !a.writeback[l] & (k = 0 | (l < CORE1_LINES & !CORE1_READS_ONLY))
  ==>
  begin
    a.pending := REQ_RDX;
    a.pending_line := l;
    a.port := true;
    budget[k] := budget[k] - 1;
  endrule;

  rule "core Upg"
    budget[k] > 0 & c.state = L1_S & a.pending = REQ_NONE
  ==>
  begin
    a.pending := REQ_UPG;
    a.pending_line := l;
    a.port := true;
    budget[k] := budget[k] - 1;
  endrule;

  rule "core store"
    c.state = L1_E | c.state = L1_M
  ==>
  begin
    c.state := L1_M;
    c.data := 1 - c.data;
    latest[l] := c.data;
    normalize(l);
  endrule;

  rule "core drops clean line"
    (c.state = L1_S | c.state = L1_E) & !(a.pending != REQ_NONE & a.pending_line = l)
  ==>
  begin
    c.state := L1_I;
    undefine c.data;
  endrule;

  rule "core writes back"
    c.state = L1_M & !(a.pending != REQ_NONE & a.pending_line = l) & a.srsp_count < SRSP_SLOTS
  ==>
  begin
    push_srsp(k, SRSP_WBDATA, l, c.data, true, false, false, k);
    c.state := L1_I;
    undefine c.data;
    a.writeback[l] := true;
  endrule;

  endalias;
  endalias;
endruleset;

ruleset k: core_t do
  alias a: core[k] do

  rule "core takes response"
    a.rsp_count > 0 & a.srsp_count < SRSP_SLOTS
  ==>
  var p: rsp_t;
  begin
    p := a.rsp[0];
    pop_rsp(k);
    alias c: a.l1[p.line] do
      if p.op != RSP_WBACK & p.op != RSP_GRANTX then
        if p.data != latest[p.line] then error "read returns stale data"; endif;
      endif;
      if p.op != RSP_WBACK & (a.pending = REQ_NONE | a.port | a.pending_line != p.line) then
        error "response without a request";
      endif;
      switch p.op
      case RSP_DATAS, RSP_DATAE:
        if a.pending != REQ_RDS | c.state != L1_I then error "read data without a read"; endif;
        c.state := (p.op = RSP_DATAS) ? L1_S : L1_E;
        c.data := p.data;
      case RSP_DATAM:
        if a.pending = REQ_RDS then error "DataM without a write request"; endif;
        c.state := L1_M;
        c.data := p.data;
      case RSP_GRANTX:
        if a.pending != REQ_UPG | c.state != L1_S then error "GrantX to a core without a shared copy"; endif;
        c.state := L1_E;
      case RSP_WBACK:
        if !a.writeback[p.line] then error "WbAck without a write-back"; endif;
        a.writeback[p.line] := false;
      endswitch;
      if p.op != RSP_WBACK then
        a.pending := REQ_NONE;
        undefine a.pending_line;
        push_srsp(k, SRSP_GRANTACK, p.line, 0, false, false, false, k);
      endif;
    endalias;
  endrule;

  rule "core takes snoop"
    a.snp_count > 0 & a.srsp_count < SRSP_SLOTS
  ==>
  var s: snp_t;
  begin
    s := a.snp[0];
    pop_snp(k);
    alias c: a.l1[s.line] do
      if c.state = L1_M then
        push_srsp(k, SRSP_SNPACKDATA, s.line, c.data, true, true, s.by_fwd, s.trk);
      else
        push_srsp(k, SRSP_SNPACK, s.line, 0, false, true, s.by_fwd, s.trk);
      endif;
      if s.op = SNP_INV | c.state = L1_I then
        c.state := L1_I;
        undefine c.data;
      else
        c.state := L1_S;
      endif;
    endalias;
  endrule;

  rule "tracker retry timer ends"
    trk[k].state = TRK_RETRY
  ==>
  begin
    trk[k].state := TRK_QUEUED;
    trk[k].replay := true;
  endrule;

  endalias;
endruleset;

-- fabric out, which moves an Unblock to the RSP port some time after EVT_FILL_DONE

ruleset r: core_t do
  rule "Unblock leaves"
    rac[r].unblock & rac[r].fill_done
  ==>
  begin
    send_unblock(rac[r].unblock_line, rac[r].unblock_grant);
    rac[r].unblock := false;
    rac[r].fill_done := false;
    undefine rac[r].unblock_line;
    undefine rac[r].unblock_grant;
  endrule;
endruleset;

-- environment

ruleset l: line_t do
  alias v: env[l] do

  rule "home answers request"
    v.request != 0 & v.forward = 0 & !v.busy_ours & !fab_in.valid
  ==>
  var g: grant_e;
  begin
    switch v.request
    case MSG_GETS:
      if v.remote = REMOTE_NONE then
        g := GRANT_E;
      else
        g := GRANT_S;
        v.remote := REMOTE_SHARED;
      endif;
    case MSG_GETX:
      g := GRANT_M;
      v.remote := REMOTE_NONE;
    case MSG_UPG:
      g := (v.view = VIEW_SHARER) ? GRANT_X : GRANT_M;
      v.remote := REMOTE_NONE;
    endswitch;
    fab_in.valid := true;
    fab_in.entry := v.requester;
    fab_in.line := l;
    fab_in.grant := g;
    if g != GRANT_X then fab_in.data := latest[l]; endif;
    v.request := 0;
    undefine v.requester;
    v.busy_ours := true;
  endrule;

  ruleset kind: 4..6 do
    rule "home forwards"
      l >= FORWARD_FIRST_LINE & v.forward = 0 & !v.busy_ours & fwd.state = FWD_IDLE &
      ((kind = MSG_INV) = (v.view = VIEW_SHARER)) & v.view != VIEW_NONE
    ==>
    begin
      v.forward := kind;
      fwd.kind := kind;
      fwd.line := l;
      fwd.state := FWD_QUEUED;
      fwd.replay := true;
    endrule;
  endruleset;

  rule "remote store"
    v.remote = REMOTE_EXCL
  ==>
  begin
    latest[l] := 1 - latest[l];
    normalize(l);
  endrule;

  rule "remote drops its copy"
    v.remote != REMOTE_NONE & v.forward = 0 & !v.busy_ours
  ==>
  begin
    v.remote := REMOTE_NONE;
  endrule;

  endalias;
endruleset;

-- properties

function installing(l: line_t; k: core_t): boolean;
begin
  if fill_reg[l].valid then
    if fill_reg[l].cores[k] then return true; endif;
  endif;
  for s: stage_t do
    if pipe[l][s].valid & s <= 2 then
      if pipe[l][s].kind = PASS_FILL & pipe[l][s].cores[k] then return true; endif;
    endif;
  endfor;
  for r: core_t do
    if rac[r].buf != BUF_NONE & rac[r].buf_line = l & (r = k | rac[r].readers[k]) then return true; endif;
  endfor;
  return false;
end;

invariant "single writer"
  forall l: line_t do
    forall k1: core_t do forall k2: core_t do
      k1 != k2 & (core[k1].l1[l].state = L1_E | core[k1].l1[l].state = L1_M) -> core[k2].l1[l].state = L1_I
    endforall endforall &
    forall k: core_t do
      (env[l].remote = REMOTE_EXCL -> core[k].l1[l].state = L1_I) &
      (env[l].remote = REMOTE_SHARED -> core[k].l1[l].state = L1_I | core[k].l1[l].state = L1_S)
    endforall
  endforall;

invariant "every valid L1 copy holds the latest store"
  forall l: line_t do forall k: core_t do
    core[k].l1[l].state != L1_I -> core[k].l1[l].data = latest[l]
  endforall endforall;

invariant "the directory agrees with the L1s"
  forall l: line_t do forall k: core_t do
    (core[k].l1[l].state != L1_I -> dir[l].sharers[k] | installing(l, k)) &
    ((core[k].l1[l].state = L1_E | core[k].l1[l].state = L1_M) ->
      (exclusive(dir[l].state) & dir[l].l1_excl) | installing(l, k))
  endforall endforall;

-- A waiter must have a lock to wait on that will be released. A forward cannot wait on
-- a remote phase, because the home holds that request until the forward is answered.
invariant "a waiting forward waits on a local phase"
  fwd.state = FWD_WAIT -> local_phase(fwd.line);

invariant "a waiting request waits on a lock"
  forall k: core_t do
    trk[k].state = TRK_WAIT -> line_locked(trk[k].line)
  endforall;

liveness "every request completes"
  !CHECK_PROGRESS |
  forall k: core_t do
    core[k].pending = REQ_NONE & !rac[k].unblock & forall l: line_t do !core[k].writeback[l] endforall
  endforall &
  forall l: line_t do env[l].forward = 0 endforall;

-- cases the model must reach, left out of the progress run
cover "a merge is taken in the cycle its owner's Data is in the fabric-in register"
  exists l: line_t do
    evt[l].valid & fab_in.valid & evt[l].kind = EVT_MERGE & evt[l].owner = fab_in.entry
  endexists;

cover "the direct path takes a fill with a merged reader"
  direct_path_open() &
  (exists j: core_t do rac[fab_in.entry].readers[j] endexists |
   exists l: line_t do evt[l].valid & evt[l].kind = EVT_MERGE & evt[l].owner = fab_in.entry endexists);

cover "a fill waits in its bank's fill register"
  exists l: line_t do fill_reg[l].valid endexists;

cover "a pass holds tags that only the tag write register has"
  exists l: line_t do
    pipe[l][1].valid & pipe[l][1].tag & !tag_array[l]
  endexists;

cover "the fill engine offers an owner's fill"
  stage_b.valid & stage_b.owner;

cover "an entry misses on one line while its fill of the other is still in the bank"
  exists k: core_t do
    rac[k].unblock & !rac[k].fill_done & trk[k].state = TRK_MISS & trk[k].line != rac[k].unblock_line
  endexists;

cover "an entry's request is sent before its previous Unblock"
  exists k: core_t do rac[k].unblock & rac[k].req = R_WAIT endexists;

cover "an answer waits in the line buffer for the previous Unblock"
  exists k: core_t do rac[k].unblock & rac[k].buf = BUF_OWNER endexists;

cover "a GrantAck waits behind a WbData of the same core"
  exists k: core_t do
    wb_in_flight[k] & core[k].srsp_count > 0 & core[k].srsp[0].op = SRSP_GRANTACK
  endexists;

cover "a forward waits on a release record"
  fwd.state = FWD_WAIT &
  exists e: core_t do rel[e].main & rel[e].line = fwd.line endexists;
