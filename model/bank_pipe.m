-- bank pipeline P0 to P4, cycle by cycle, two cores on one line of one set

const
  CORE_COUNT: 2;
  RSP_SLOTS: 2;
  SNP_SLOTS: 2;
  SRSP_SLOTS: 3;
  -- each can be cleared to show the failure it prevents
  DIR_BYPASS: true;
  SRSP_IN_ORDER: true;
  UNBLOCK_AFTER_INSTALL: true;

  MSG_GETS: 1;
  MSG_GETX: 2;
  MSG_UPG: 3;
  MSG_FWDGETS: 4;
  MSG_FWDGETX: 5;
  MSG_INV: 6;

type
  core_t: scalarset(CORE_COUNT);
  core_vec_t: array [core_t] of boolean;
  value_t: 0..1;
  stage_t: 0..4;
  msg_kind_t: 0..31;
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
  trk_state_e: enum { TRK_IDLE, TRK_QUEUED, TRK_WAIT, TRK_SNOOP, TRK_DONE, TRK_MISS, TRK_FILL, TRK_PASS, TRK_GRANT };
  fwd_state_e: enum { FWD_IDLE, FWD_QUEUED, FWD_WAIT, FWD_SNOOP, FWD_DONE, FWD_PASS };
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
    dir: dir_t;
    locked: boolean;
  end;

  rsp_t: record
    op: rsp_op_e;
    data: value_t;
  end;

  snp_t: record
    op: snp_op_e;
    by_fwd: boolean;
    trk: core_t;
  end;

  srsp_t: record
    op: srsp_op_e;
    data: value_t;
    by_fwd: boolean;
    trk: core_t;
  end;

  core_rec_t: record
    state: l1_state_e;
    data: value_t;
    pending: req_op_e;
    writeback: boolean;
    req: req_op_e;
    rsp: array [rsp_pos_t] of rsp_t;
    rsp_count: rsp_count_t;
    snp: array [snp_pos_t] of snp_t;
    snp_count: snp_count_t;
    srsp: array [srsp_pos_t] of srsp_t;
    srsp_count: srsp_count_t;
  end;

  trk_t: record
    state: trk_state_e;
    op: req_op_e;
    pending: core_vec_t;
    snooped: core_vec_t;
    dirty: boolean;
    data: value_t;
  end;

  wb_src_t: record
    valid: boolean;
    data: value_t;
  end;

  fwd_t: record
    state: fwd_state_e;
    kind: msg_kind_t;
    pending: core_vec_t;
    snooped: core_vec_t;
    dirty: boolean;
    data: value_t;
  end;

  rac_t: record
    kind: msg_kind_t;
    sent: boolean;
    filled: boolean;
    grant: grant_e;
    data: value_t;
  end;

  env_t: record
    view: view_e;
    busy_ours: boolean;
    request: msg_kind_t;
    forward: msg_kind_t;
    remote: remote_e;
  end;

var
  core: array [core_t] of core_rec_t;
  pipe: array [stage_t] of pass_t;
  dir: dir_t;
  array_data: value_t;
  trk: array [core_t] of trk_t;
  replay: array [core_t] of boolean;
  wb_src: array [core_t] of wb_src_t;
  wb_in_flight: core_vec_t;
  fwd: fwd_t;
  fwd_replay: boolean;
  wait_list: array [wait_pos_t] of record is_fwd: boolean; core: core_t; end;
  wait_count: wait_count_t;
  rac: rac_t;
  env: env_t;
  latest: value_t;

-- core channels

procedure push_rsp(k: core_t; op: rsp_op_e; v: value_t; has_data: boolean);
begin
  alias p: core[k] do
    if p.rsp_count = RSP_SLOTS then error "response channel full"; endif;
    p.rsp[p.rsp_count].op := op;
    if has_data then p.rsp[p.rsp_count].data := v; endif;
    p.rsp_count := p.rsp_count + 1;
  endalias;
end;

procedure push_snp(k: core_t; op: snp_op_e; by_fwd: boolean; t: core_t);
begin
  alias p: core[k] do
    if p.snp_count = SNP_SLOTS then error "snoop channel full"; endif;
    p.snp[p.snp_count].op := op;
    p.snp[p.snp_count].by_fwd := by_fwd;
    p.snp[p.snp_count].trk := t;
    p.snp_count := p.snp_count + 1;
  endalias;
end;

procedure push_srsp(k: core_t; op: srsp_op_e; v: value_t; has_data: boolean; by_fwd: boolean; t: core_t;
                    is_snoop: boolean);
begin
  alias p: core[k] do
    if p.srsp_count = SRSP_SLOTS then error "snoop response channel full"; endif;
    p.srsp[p.srsp_count].op := op;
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
    for i := 0 to RSP_SLOTS - 2 do p.rsp[i] := p.rsp[i + 1]; endfor;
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

function none_pending(v: core_vec_t): boolean;
begin
  for k: core_t do
    if v[k] then return false; endif;
  endfor;
  return true;
end;

-- line lock and wait list

function exclusive(s: cl_state_e): boolean;
begin
  return s = CL_E | s = CL_M;
end;

function local_phase(): boolean;
begin
  if fwd.state = FWD_SNOOP | fwd.state = FWD_DONE | fwd.state = FWD_PASS then return true; endif;
  for k: core_t do
    switch trk[k].state
    case TRK_SNOOP, TRK_DONE, TRK_FILL, TRK_PASS, TRK_GRANT:
      return true;
    else
    endswitch;
  endfor;
  return false;
end;

function line_locked(): boolean;
begin
  if local_phase() then return true; endif;
  for k: core_t do
    if trk[k].state = TRK_MISS then return true; endif;
  endfor;
  return false;
end;

procedure wake_head();
begin
  if wait_count > 0 then
    if wait_list[0].is_fwd then
      fwd.state := FWD_QUEUED;
      fwd_replay := true;
    else
      trk[wait_list[0].core].state := TRK_QUEUED;
      replay[wait_list[0].core] := true;
    endif;
    for i := 0 to CORE_COUNT - 1 do wait_list[i] := wait_list[i + 1]; endfor;
    undefine wait_list[CORE_COUNT];
    wait_count := wait_count - 1;
  endif;
end;

-- A forward never waits behind a line in its remote phase, so it is woken wherever it
-- stands in the list.
procedure wake_forward();
var found: boolean;
begin
  found := false;
  for i := 0 to CORE_COUNT do
    if i < wait_count then
      if wait_list[i].is_fwd then found := true; endif;
      if found then wait_list[i] := wait_list[i + 1]; endif;
    endif;
  endfor;
  if found then
    undefine wait_list[wait_count - 1];
    wait_count := wait_count - 1;
    fwd.state := FWD_QUEUED;
    fwd_replay := true;
  endif;
end;

procedure release_line();
begin
  if !line_locked() then
    wake_head();
  elsif !local_phase() then
    wake_forward();
  endif;
end;

procedure add_waiter(k: core_t);
begin
  wait_list[wait_count].is_fwd := false;
  wait_list[wait_count].core := k;
  wait_count := wait_count + 1;
end;

-- environment: the home and the other clusters

procedure send_request(kind: msg_kind_t);
begin
  rac.kind := kind;
  rac.sent := true;
  env.request := kind;
end;

procedure send_unblock();
begin
  env.busy_ours := false;
  if rac.grant = GRANT_S then
    env.view := VIEW_SHARER;
  else
    env.view := VIEW_OWNER;
  endif;
end;

procedure forward_answer(with_data: boolean; v: value_t; kept_shared: boolean);
begin
  if with_data then
    if v != latest then error "forward answered with stale data"; endif;
  endif;
  if env.forward = MSG_FWDGETS & with_data then
    env.remote := REMOTE_SHARED;
    env.view := (kept_shared) ? VIEW_SHARER : VIEW_NONE;
  else
    env.remote := REMOTE_EXCL;
    env.view := VIEW_NONE;
  endif;
  env.forward := 0;
end;

-- decode in P2

procedure grant(k: core_t; op: rsp_op_e);
begin
  trk[k].state := TRK_GRANT;
  push_rsp(k, op, array_data, op != RSP_GRANTX);
  if op != RSP_GRANTX then
    if array_data != latest then error "grant reads stale data"; endif;
  endif;
end;

procedure serve(k: core_t);
var snooped: boolean;
begin
  alias t: trk[k] do
    if t.op = REQ_UPG & !dir.sharers[k] then t.op := REQ_RDX; endif;
    snooped := false;
    if t.op = REQ_RDS then
      if dir.state = CL_I then
        t.state := TRK_MISS;
        send_request(MSG_GETS);
      else
        if dir.l1_excl then
          for j: core_t do
            if j != k & dir.sharers[j] then
              push_snp(j, SNP_SHARED, false, k);
              t.pending[j] := true;
              t.snooped[j] := true;
              snooped := true;
            endif;
          endfor;
        endif;
        if snooped then
          t.state := TRK_SNOOP;
        else
          dir.l1_excl := exclusive(dir.state);
          for j: core_t do
            if j != k & dir.sharers[j] then dir.l1_excl := false; endif;
          endfor;
          dir.sharers[k] := true;
          grant(k, (dir.l1_excl) ? RSP_DATAE : RSP_DATAS);
        endif;
      endif;
    else
      if dir.state = CL_I then
        t.state := TRK_MISS;
        send_request(MSG_GETX);
      elsif dir.state = CL_S then
        t.state := TRK_MISS;
        send_request(MSG_UPG);
      else
        for j: core_t do
          if j != k & dir.sharers[j] then
            push_snp(j, SNP_INV, false, k);
            t.pending[j] := true;
              t.snooped[j] := true;
            snooped := true;
          endif;
        endfor;
        if snooped then
          t.state := TRK_SNOOP;
        else
          dir.sharers[k] := true;
          dir.l1_excl := true;
          grant(k, (t.op = REQ_UPG) ? RSP_GRANTX : RSP_DATAM);
        endif;
      endif;
    endif;
  endalias;
end;

procedure clear_dir();
begin
  dir.state := CL_I;
  for j: core_t do dir.sharers[j] := false; endfor;
  dir.l1_excl := false;
end;

procedure forward_respond();
begin
  switch fwd.kind
  case MSG_FWDGETS:
    forward_answer(true, array_data, true);
    dir.state := CL_S;
    dir.l1_excl := false;
  case MSG_FWDGETX:
    forward_answer(true, array_data, false);
    clear_dir();
  case MSG_INV:
    forward_answer(false, 0, false);
    clear_dir();
  endswitch;
  fwd.state := FWD_IDLE;
  fwd.kind := 0;
end;

procedure forward_act();
var snooped: boolean;
begin
  snooped := false;
  if dir.state = CL_I then
    forward_answer(false, 0, false);
    fwd.state := FWD_IDLE;
    fwd.kind := 0;
  else
    for j: core_t do
      if dir.sharers[j] & (fwd.kind != MSG_FWDGETS | dir.l1_excl) then
        push_snp(j, (fwd.kind = MSG_FWDGETS) ? SNP_SHARED : SNP_INV, true, j);
        fwd.pending[j] := true;
        fwd.snooped[j] := true;
        snooped := true;
      endif;
    endfor;
    if snooped then
      fwd.state := FWD_SNOOP;
    else
      forward_respond();
    endif;
  endif;
end;

-- snoop results reach the directory only through the completion pass in P2
procedure apply_snoops(var snooped: core_vec_t; invalidate: boolean);
begin
  for j: core_t do
    if snooped[j] & invalidate then dir.sharers[j] := false; endif;
    snooped[j] := false;
  endfor;
  dir.l1_excl := false;
end;

procedure decode(p: pass_t);
var k: core_t;
begin
  if p.dir != dir then
    error "pass decodes a stale directory entry";
  endif;
  if p.kind != PASS_FWD & p.kind != PASS_FWDDONE then
    k := p.core;
  endif;
  switch p.kind
  case PASS_REQ:
    if p.locked then
      trk[k].state := TRK_WAIT;
      add_waiter(k);
    else
      serve(k);
    endif;
  case PASS_WB:
    if !(dir.sharers[k] & dir.l1_excl & exclusive(dir.state)) then
      error "WbData from a core that is not the owner";
    endif;
    array_data := wb_src[k].data;
    dir.state := CL_M;
    dir.sharers[k] := false;
    dir.l1_excl := false;
    wb_in_flight[k] := false;
    undefine wb_src[k].data;
    push_rsp(k, RSP_WBACK, 0, false);
  case PASS_SNPDONE:
    apply_snoops(trk[k].snooped, trk[k].op != REQ_RDS);
    if trk[k].dirty then
      array_data := trk[k].data;
      dir.state := CL_M;
      trk[k].dirty := false;
      undefine trk[k].data;
    endif;
    serve(k);
  case PASS_FILL:
    switch rac.grant
    case GRANT_S: dir.state := CL_S;
    case GRANT_E: dir.state := CL_E;
    case GRANT_M: dir.state := CL_M;
    case GRANT_X:
      if dir.state != CL_S then error "GrantX for a line not held shared"; endif;
      dir.state := CL_M;
    endswitch;
    if rac.grant != GRANT_X then
      array_data := rac.data;
    endif;
    if UNBLOCK_AFTER_INSTALL then
      send_unblock();
    endif;
    rac.filled := false;
    rac.kind := 0;
    undefine rac.grant;
    undefine rac.data;
    trk[k].state := TRK_QUEUED;
    serve(k);
    if trk[k].state = TRK_MISS then error "fill did not satisfy the request"; endif;
  case PASS_FWD:
    if p.locked & local_phase() then
      fwd.state := FWD_WAIT;
      wait_list[wait_count].is_fwd := true;
      wait_count := wait_count + 1;
    else
      forward_act();
    endif;
  case PASS_FWDDONE:
    apply_snoops(fwd.snooped, fwd.kind != MSG_FWDGETS);
    if fwd.dirty then
      array_data := fwd.data;
      dir.state := CL_M;
      fwd.dirty := false;
      undefine fwd.data;
    endif;
    forward_respond();
  endswitch;
  release_line();
end;

-- arbitration into P0, highest priority first
procedure arbitrate(var p: pass_t);
var chosen: boolean;
begin
  chosen := false;
  undefine p;
  p.valid := false;

  if rac.filled & !chosen then
    for k: core_t do
      if !chosen & trk[k].state = TRK_FILL then
        p.kind := PASS_FILL; p.core := k; chosen := true;
      endif;
    endfor;
  endif;
  for k: core_t do
    if !chosen & trk[k].state = TRK_DONE & none_pending(trk[k].pending) then
      p.kind := PASS_SNPDONE; p.core := k; chosen := true;
      trk[k].state := TRK_PASS;
    endif;
  endfor;
  if !chosen & fwd.state = FWD_DONE & none_pending(fwd.pending) then
    p.kind := PASS_FWDDONE; chosen := true;
    fwd.state := FWD_PASS;
  endif;
  if !chosen & fwd.state = FWD_QUEUED & fwd_replay then
    p.kind := PASS_FWD; chosen := true;
    fwd_replay := false;
  endif;
  for k: core_t do
    if !chosen & wb_src[k].valid then
      p.kind := PASS_WB; p.core := k; chosen := true;
      wb_src[k].valid := false;
    endif;
  endfor;
  for k: core_t do
    if !chosen & replay[k] then
      p.kind := PASS_REQ; p.core := k; chosen := true;
      replay[k] := false;
    endif;
  endfor;
  for k: core_t do
    if !chosen & core[k].req != REQ_NONE & trk[k].state = TRK_IDLE then
      p.kind := PASS_REQ; p.core := k; chosen := true;
      trk[k].op := core[k].req;
      trk[k].state := TRK_QUEUED;
      core[k].req := REQ_NONE;
    endif;
  endfor;

  if chosen then
    p.valid := true;
    p.dir := dir;
    p.locked := false;
    if p.kind = PASS_FILL then
      trk[p.core].state := TRK_PASS;
    endif;
  endif;
end;


procedure clear_pass(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

startstate "reset"
begin
  undefine core;
  undefine pipe;
  undefine trk;
  undefine wb_src;
  undefine fwd;
  undefine wait_list;
  undefine rac;
  undefine env;
  for k: core_t do
    core[k].state := L1_I;
    core[k].pending := REQ_NONE;
    core[k].writeback := false;
    core[k].req := REQ_NONE;
    core[k].rsp_count := 0;
    core[k].snp_count := 0;
    core[k].srsp_count := 0;
    trk[k].state := TRK_IDLE;
    trk[k].dirty := false;
    for j: core_t do
      trk[k].pending[j] := false;
      trk[k].snooped[j] := false;
    endfor;
    replay[k] := false;
    wb_src[k].valid := false;
    wb_in_flight[k] := false;
    fwd.pending[k] := false;
    fwd.snooped[k] := false;
  endfor;
  for s: stage_t do pipe[s].valid := false; endfor;
  clear_dir();
  array_data := 0;
  fwd.state := FWD_IDLE;
  fwd.kind := 0;
  fwd.dirty := false;
  fwd_replay := false;
  wait_count := 0;
  rac.kind := 0;
  rac.sent := false;
  rac.filled := false;
  env.view := VIEW_NONE;
  env.busy_ours := false;
  env.request := 0;
  env.forward := 0;
  env.remote := REMOTE_NONE;
  latest := 0;
end;

-- one clock edge of the bank
rule "clock"
  true
==>
var held: boolean;
    entering: pass_t;
    leaving: pass_t;
begin
  -- P4 routes, nothing left to decide
  clear_pass(4);

  -- P3 to P4
  pipe[4] := pipe[3];
  clear_pass(3);

  -- P2 decodes and writes the directory
  leaving := pipe[2];
  clear_pass(2);
  if leaving.valid then
    pipe[3] := leaving;
  endif;

  -- P1 is held while an older pass of the same set is in P2 to P4
  held := pipe[3].valid | pipe[4].valid;
  if pipe[1].valid & !held then
    pipe[1].locked := line_locked();
    pipe[2] := pipe[1];
    clear_pass(1);
  endif;
  if !pipe[1].valid & pipe[0].valid then
    pipe[1] := pipe[0];
    clear_pass(0);
  endif;

  -- P0 reads the directory before this edge's write lands
  if !pipe[0].valid then
    arbitrate(entering);
    if entering.valid then
      pipe[0] := entering;
    endif;
  endif;

  if leaving.valid then
    decode(leaving);
    if DIR_BYPASS then
      for s := 0 to 2 do
        if pipe[s].valid then pipe[s].dir := dir; endif;
      endfor;
    endif;
  endif;
endrule;

-- cores

ruleset k: core_t do
  alias a: core[k] do

  rule "core RdS"
    a.state = L1_I & a.pending = REQ_NONE & !a.writeback
  ==>
  begin
    a.pending := REQ_RDS;
    a.req := REQ_RDS;
  endrule;

  rule "core RdX"
    a.state = L1_I & a.pending = REQ_NONE & !a.writeback
  ==>
  begin
    a.pending := REQ_RDX;
    a.req := REQ_RDX;
  endrule;

  rule "core Upg"
    a.state = L1_S & a.pending = REQ_NONE
  ==>
  begin
    a.pending := REQ_UPG;
    a.req := REQ_UPG;
  endrule;

  rule "core store"
    a.state = L1_E | a.state = L1_M
  ==>
  begin
    a.state := L1_M;
    a.data := 1 - a.data;
    latest := a.data;
  endrule;

  rule "core drops clean line"
    (a.state = L1_S | a.state = L1_E) & a.pending = REQ_NONE
  ==>
  begin
    a.state := L1_I;
    undefine a.data;
  endrule;

  rule "core writes back"
    a.state = L1_M & a.pending = REQ_NONE
  ==>
  begin
    push_srsp(k, SRSP_WBDATA, a.data, true, false, k, false);
    a.state := L1_I;
    undefine a.data;
    a.writeback := true;
  endrule;

  rule "core takes response"
    a.rsp_count > 0
  ==>
  var r: rsp_t;
  begin
    r := a.rsp[0];
    pop_rsp(k);
    switch r.op
    case RSP_DATAS, RSP_DATAE:
      if a.pending != REQ_RDS | a.state != L1_I then error "read data without a read"; endif;
      a.state := (r.op = RSP_DATAS) ? L1_S : L1_E;
      a.data := r.data;
    case RSP_DATAM:
      if a.pending != REQ_RDX & a.pending != REQ_UPG then error "DataM without a write request"; endif;
      a.state := L1_M;
      a.data := r.data;
    case RSP_GRANTX:
      if a.pending != REQ_UPG | a.state != L1_S then error "GrantX to a core without a shared copy"; endif;
      a.state := L1_E;
    case RSP_WBACK:
      if !a.writeback then error "WbAck without a write-back"; endif;
      a.writeback := false;
    endswitch;
    if r.op != RSP_WBACK then
      a.pending := REQ_NONE;
      push_srsp(k, SRSP_GRANTACK, 0, false, false, k, false);
    endif;
  endrule;

  rule "core takes snoop"
    a.snp_count > 0
  ==>
  var s: snp_t;
  begin
    s := a.snp[0];
    pop_snp(k);
    if a.state = L1_M then
      push_srsp(k, SRSP_SNPACKDATA, a.data, true, s.by_fwd, s.trk, true);
    else
      push_srsp(k, SRSP_SNPACK, 0, false, s.by_fwd, s.trk, true);
    endif;
    if s.op = SNP_INV | a.state = L1_I then
      a.state := L1_I;
      undefine a.data;
    else
      a.state := L1_S;
    endif;
  endrule;

  -- ingress retires SRSP in arrival order
  rule "ingress takes SRSP"
    a.srsp_count > 0 &
    (a.srsp[0].op = SRSP_WBDATA -> !wb_src[k].valid & !wb_in_flight[k]) &
    (a.srsp[0].op != SRSP_WBDATA & SRSP_IN_ORDER -> !wb_in_flight[k])
  ==>
  var r: srsp_t;
      t: core_t;
  begin
    r := a.srsp[0];
    pop_srsp(k);
    switch r.op
    case SRSP_WBDATA:
      wb_src[k].valid := true;
      wb_src[k].data := r.data;
      wb_in_flight[k] := true;
    case SRSP_GRANTACK:
      if trk[k].state != TRK_GRANT then error "GrantAck with no grant"; endif;
      trk[k].state := TRK_IDLE;
      undefine trk[k].op;
      release_line();
    case SRSP_SNPACK, SRSP_SNPACKDATA:
      if r.by_fwd then
        if fwd.state != FWD_SNOOP | !fwd.pending[k] then error "snoop response not pending"; endif;
        fwd.pending[k] := false;
        if r.op = SRSP_SNPACKDATA then
          fwd.dirty := true;
          fwd.data := r.data;
        endif;
        if none_pending(fwd.pending) then fwd.state := FWD_DONE; endif;
      else
        t := r.trk;
        if trk[t].state != TRK_SNOOP | !trk[t].pending[k] then error "snoop response not pending"; endif;
        trk[t].pending[k] := false;
        if r.op = SRSP_SNPACKDATA then
          trk[t].dirty := true;
          trk[t].data := r.data;
        endif;
        if none_pending(trk[t].pending) then trk[t].state := TRK_DONE; endif;
      endif;
    endswitch;
  endrule;

  endalias;
endruleset;

-- environment

rule "home answers request"
  env.request != 0 & env.forward = 0 & !env.busy_ours
==>
begin
  switch env.request
  case MSG_GETS:
    if env.remote = REMOTE_NONE then
      rac.grant := GRANT_E;
    else
      rac.grant := GRANT_S;
      env.remote := REMOTE_SHARED;
    endif;
  case MSG_GETX:
    rac.grant := GRANT_M;
    env.remote := REMOTE_NONE;
  case MSG_UPG:
    rac.grant := (env.view = VIEW_SHARER) ? GRANT_X : GRANT_M;
    env.remote := REMOTE_NONE;
  endswitch;
  if rac.grant != GRANT_X then
    rac.data := latest;
  endif;
  rac.filled := true;
  rac.sent := false;
  env.request := 0;
  env.busy_ours := true;
  if !UNBLOCK_AFTER_INSTALL then
    send_unblock();
  endif;
  for k: core_t do
    if trk[k].state = TRK_MISS then trk[k].state := TRK_FILL; endif;
  endfor;
endrule;

ruleset kind: 4..6 do
  rule "home forwards"
    env.forward = 0 & !env.busy_ours & fwd.state = FWD_IDLE &
    ((kind = MSG_INV) = (env.view = VIEW_SHARER)) & env.view != VIEW_NONE
  ==>
  begin
    env.forward := kind;
    fwd.kind := kind;
    fwd.state := FWD_QUEUED;
    fwd_replay := true;
  endrule;
endruleset;

rule "remote store"
  env.remote = REMOTE_EXCL
==>
begin
  latest := 1 - latest;
endrule;

rule "remote drops its copy"
  env.remote != REMOTE_NONE & env.forward = 0 & !env.busy_ours
==>
begin
  env.remote := REMOTE_NONE;
endrule;

-- properties

invariant "single writer"
  forall k1: core_t do forall k2: core_t do
    k1 != k2 & (core[k1].state = L1_E | core[k1].state = L1_M) -> core[k2].state = L1_I
  endforall endforall &
  forall k: core_t do
    (env.remote = REMOTE_EXCL -> core[k].state = L1_I) &
    (env.remote = REMOTE_SHARED -> core[k].state = L1_I | core[k].state = L1_S)
  endforall;

invariant "every valid L1 copy holds the latest store"
  forall k: core_t do
    core[k].state != L1_I -> core[k].data = latest
  endforall;

liveness "every request completes"
  forall k: core_t do
    core[k].pending = REQ_NONE & !core[k].writeback
  endforall;
