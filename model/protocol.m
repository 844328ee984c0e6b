const
  -- fabric message kinds and granted states, encoded as in bd_pkg
  MSG_GETS: 1;
  MSG_GETX: 2;
  MSG_UPG: 3;
  MSG_FWDGETS: 4;
  MSG_FWDGETX: 5;
  MSG_INV: 6;
  MSG_UNBLOCK: 8;
  MSG_FWDACK: 9;
  MSG_SHACK: 10;
  MSG_INVACK: 11;
  MSG_NACKSD: 12;
  MSG_CLRESET: 13;
  MSG_GRANTX: 16;
  MSG_NACK: 17;
  MSG_WBACK: 18;
  MSG_CLRESETACK: 19;
  MSG_DATA: 24;
  MSG_SHWB: 25;
  MSG_PUTM: 26;
  GRANT_S: 1;
  GRANT_E: 2;
  GRANT_M: 3;

type
  cluster_t: 0..CLUSTER_COUNT-1;
  core_t: scalarset(CORE_COUNT);
  slot_t: 0..FABRIC_SLOTS-1;
  core_vec_t: array [core_t] of boolean;
  value_t: 0..1;
  tag_t: 0..TAG_MOD-1;
  epoch_t: 0..1;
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
  snooper_e: enum { BY_TRACKER, BY_FORWARD, BY_EVICT };

  msg_kind_t: 0..31;
  grant_t: 0..3;
  cl_state_e: enum { CL_I, CL_S, CL_E, CL_M };
  trk_state_e: enum { TRK_IDLE, TRK_WAIT, TRK_SNOOP, TRK_MISS, TRK_GRANT };
  rac_state_e: enum { RAC_IDLE, RAC_SENT, RAC_BACKOFF };
  fwd_state_e: enum { FWD_IDLE, FWD_WAIT, FWD_SNOOP };
  dir_state_e: enum { DIR_I, DIR_S, DIR_EM };

  -- cluster is the source of a message to the home and the destination otherwise
  fab_msg_t: record
    valid: boolean;
    kind: msg_kind_t;
    cluster: cluster_t;
    requester: cluster_t;
    tag: tag_t;
    seq: tag_t;
    grant: grant_t;
    data: value_t;
    poison: boolean;
    epoch: epoch_t;
    req_epoch: epoch_t;
  end;

  rsp_t: record
    op: rsp_op_e;
    data: value_t;
    poison: boolean;
  end;

  snp_t: record
    op: snp_op_e;
    snooper: snooper_e;
    trk: core_t;
  end;

  srsp_t: record
    op: srsp_op_e;
    data: value_t;
    poison: boolean;
    snooper: snooper_e;
    trk: core_t;
  end;

  port_t: record
    req: req_op_e;
    rsp: array [rsp_pos_t] of rsp_t;
    rsp_count: rsp_count_t;
    snp: array [snp_pos_t] of snp_t;
    snp_count: snp_count_t;
    srsp: array [srsp_pos_t] of srsp_t;
    srsp_count: srsp_count_t;
  end;

  l1_t: record
    state: l1_state_e;
    data: value_t;
    poison: boolean;
    pending: req_op_e;
    writeback: boolean;
  end;

  trk_t: record
    state: trk_state_e;
    op: req_op_e;
    pending: core_vec_t;
  end;

  waiter_t: record
    is_fwd: boolean;
    core: core_t;
  end;

  rac_t: record
    state: rac_state_e;
    kind: msg_kind_t;
    tag: tag_t;
  end;

  wbb_t: record
    valid: boolean;
    data: value_t;
    poison: boolean;
    seq: tag_t;
  end;

  fwd_t: record
    state: fwd_state_e;
    kind: msg_kind_t;
    requester: cluster_t;
    tag: tag_t;
    pending: core_vec_t;
    seq: tag_t;
    req_epoch: epoch_t;
  end;

  evict_t: record
    active: boolean;
    pending: core_vec_t;
  end;

  l2_t: record
    state: cl_state_e;
    data: value_t;
    poison: boolean;
    sharers: core_vec_t;
    l1_excl: boolean;
    trk: array [core_t] of trk_t;
    wait_list: array [wait_pos_t] of waiter_t;
    wait_count: wait_count_t;
    rac: rac_t;
    wbb: wbb_t;
    fwd: fwd_t;
    evict: evict_t;
    epoch: epoch_t;
    in_reset: boolean;
  end;

  home_t: record
    state: dir_state_e;
    owner: cluster_t;
    sharers: array [cluster_t] of boolean;
    memory: value_t;
    poison: boolean;
    busy: boolean;
    requester: cluster_t;
    kind: msg_kind_t;
    tag: tag_t;
    grant: grant_t;
    await_unblock: boolean;
    await_answer: boolean;
    target: cluster_t;
    await_inv: array [cluster_t] of boolean;
    owner_keeps_copy: boolean;
    granted: boolean;
    requester_put: boolean;
    requester_gone: boolean;
    last_request: array [cluster_t] of tag_t;
    last_putm: array [cluster_t] of tag_t;
    fwd_seq: array [cluster_t] of tag_t;
    epoch: array [cluster_t] of epoch_t;
  end;

var
  l1: array [cluster_t] of array [core_t] of l1_t;
  port: array [cluster_t] of array [core_t] of port_t;
  l2: array [cluster_t] of l2_t;
  home: home_t;
  fabric: array [slot_t] of fab_msg_t;
  latest: value_t;
  replays_left: 0..REPLAY_BUDGET;
  resets_left: 0..RESET_BUDGET;
  -- ghost: the home poisoned the line after a cache reset, and no store has followed
  lost: boolean;
  -- after a reset the requester may get data from both the old owner and the home
  extra_data: array [cluster_t] of boolean;

-- fabric

function msg_less(a: fab_msg_t; b: fab_msg_t): boolean;
begin
  if a.kind != b.kind then return a.kind < b.kind; endif;
  if a.cluster != b.cluster then return a.cluster < b.cluster; endif;
  if a.requester != b.requester then return a.requester < b.requester; endif;
  if a.tag != b.tag then return a.tag < b.tag; endif;
  if a.seq != b.seq then return a.seq < b.seq; endif;
  if a.grant != b.grant then return a.grant < b.grant; endif;
  if a.epoch != b.epoch then return a.epoch < b.epoch; endif;
  if a.req_epoch != b.req_epoch then return a.req_epoch < b.req_epoch; endif;
  if a.poison != b.poison then return b.poison; endif;
  return a.data < b.data;
end;

-- Messages are kept packed and sorted, so the slot order of the unordered fabric
-- adds no states.
procedure post_any(m: fab_msg_t);
var count: 0..FABRIC_SLOTS;
    i: 0..FABRIC_SLOTS;
    swap: fab_msg_t;
begin
  count := 0;
  for s: slot_t do
    if fabric[s].valid then
      count := count + 1;
    endif;
  endfor;
  if count = FABRIC_SLOTS then
    error "fabric full";
  endif;
  fabric[count] := m;
  fabric[count].valid := true;
  i := count;
  while i > 0 & msg_less(fabric[i], fabric[i - 1]) do
    swap := fabric[i];
    fabric[i] := fabric[i - 1];
    fabric[i - 1] := swap;
    i := i - 1;
  endwhile;
end;

procedure clear_slot(s: slot_t);
begin
  fabric[s].valid := false;
  fabric[s].kind := 0;
  fabric[s].cluster := 0;
  fabric[s].requester := 0;
  fabric[s].tag := 0;
  fabric[s].seq := 0;
  fabric[s].grant := 0;
  fabric[s].data := 0;
  fabric[s].poison := false;
  fabric[s].epoch := 0;
  fabric[s].req_epoch := 0;
end;

procedure drop_slot(s: slot_t);
begin
  for i := 0 to FABRIC_SLOTS - 2 do
    if i >= s then
      fabric[i] := fabric[i + 1];
    endif;
  endfor;
  clear_slot(FABRIC_SLOTS - 1);
end;

-- unused fields stay zero so that equal messages compare equal
function fresh(kind: msg_kind_t; c: cluster_t): fab_msg_t;
var m: fab_msg_t;
begin
  m.valid := true;
  m.kind := kind;
  m.cluster := c;
  m.requester := 0;
  m.tag := 0;
  m.seq := 0;
  m.grant := 0;
  m.data := 0;
  m.poison := false;
  m.epoch := 0;
  m.req_epoch := 0;
  return m;
end;

function to_home(kind: msg_kind_t): boolean;
begin
  switch kind
  case MSG_GETS, MSG_GETX, MSG_UPG, MSG_UNBLOCK, MSG_FWDACK, MSG_SHACK, MSG_INVACK,
       MSG_NACKSD, MSG_CLRESET, MSG_SHWB, MSG_PUTM:
    return true;
  else
    return false;
  endswitch;
end;

-- A message to a cluster under an epoch it has left is dropped on arrival whenever it
-- arrives, so it is never posted.
procedure post(m: fab_msg_t);
begin
  if to_home(m.kind) | m.epoch = l2[m.cluster].epoch then
    post_any(m);
  endif;
end;

-- drop messages of the old epoch in flight to or from the reset cluster
procedure drop_stale(c: cluster_t; towards_home: boolean);
begin
  for s := FABRIC_SLOTS - 1 to 0 by -1 do
    if fabric[s].valid & fabric[s].cluster = c & to_home(fabric[s].kind) = towards_home &
       fabric[s].kind != MSG_CLRESET & fabric[s].epoch != l2[c].epoch then
      drop_slot(s);
    endif;
  endfor;
end;

function is_request(kind: msg_kind_t): boolean;
begin
  return kind = MSG_GETS | kind = MSG_GETX | kind = MSG_UPG;
end;

function is_forward(kind: msg_kind_t): boolean;
begin
  return kind = MSG_FWDGETS | kind = MSG_FWDGETX | kind = MSG_INV;
end;

function next_tag(t: tag_t): tag_t;
begin
  return (t + 1) % TAG_MOD;
end;

-- A replayed copy lives no longer than one further message of its stream, so the
-- small sequence counters of the model never wrap onto a copy still in flight.
procedure retire_copies(kind_request: boolean; kind: msg_kind_t; c: cluster_t; seq: tag_t);
begin
  if REPLAY_BUDGET > 0 then
    for s := FABRIC_SLOTS - 1 to 0 by -1 do
      if fabric[s].valid & fabric[s].cluster = c then
        if kind_request & is_request(fabric[s].kind) & fabric[s].tag = next_tag(seq) then
          drop_slot(s);
        elsif !kind_request & (fabric[s].kind = kind | is_forward(kind) & is_forward(fabric[s].kind)) &
              fabric[s].seq = next_tag(seq) then
          drop_slot(s);
        endif;
      endif;
    endfor;
  endif;
end;

procedure post_request(kind: msg_kind_t; c: cluster_t; tag: tag_t);
var m: fab_msg_t;
begin
  retire_copies(true, kind, c, tag);
  m := fresh(kind, c);
  m.tag := tag;
  m.epoch := l2[c].epoch;
  post(m);
end;

procedure post_answer(kind: msg_kind_t; c: cluster_t; r: cluster_t; tag: tag_t);
var m: fab_msg_t;
begin
  m := fresh(kind, c);
  m.requester := r;
  m.tag := tag;
  m.epoch := l2[c].epoch;
  post(m);
end;

procedure post_shwb(c: cluster_t; r: cluster_t; tag: tag_t; v: value_t; p: boolean);
var m: fab_msg_t;
begin
  m := fresh(MSG_SHWB, c);
  m.requester := r;
  m.tag := tag;
  m.data := v;
  m.poison := p;
  m.epoch := l2[c].epoch;
  post(m);
end;

procedure post_putm(c: cluster_t; seq: tag_t; v: value_t; p: boolean);
var m: fab_msg_t;
begin
  retire_copies(false, MSG_PUTM, c, seq);
  m := fresh(MSG_PUTM, c);
  m.seq := seq;
  m.data := v;
  m.poison := p;
  m.epoch := l2[c].epoch;
  post(m);
end;

procedure post_forward(kind: msg_kind_t; c: cluster_t; r: cluster_t; tag: tag_t);
var m: fab_msg_t;
begin
  home.fwd_seq[c] := next_tag(home.fwd_seq[c]);
  retire_copies(false, kind, c, home.fwd_seq[c]);
  m := fresh(kind, c);
  m.requester := r;
  m.tag := tag;
  m.seq := home.fwd_seq[c];
  m.epoch := home.epoch[c];
  m.req_epoch := home.epoch[r];
  post(m);
end;

procedure post_reply(kind: msg_kind_t; c: cluster_t; tag: tag_t);
var m: fab_msg_t;
begin
  m := fresh(kind, c);
  m.tag := tag;
  m.epoch := home.epoch[c];
  post(m);
end;

procedure post_wback(c: cluster_t; seq: tag_t);
var m: fab_msg_t;
begin
  m := fresh(MSG_WBACK, c);
  m.seq := seq;
  m.epoch := home.epoch[c];
  post(m);
end;

-- data to requester c, from the home or from the owning cluster
procedure post_data(c: cluster_t; grant: grant_t; tag: tag_t; v: value_t; p: boolean; epoch: epoch_t);
var m: fab_msg_t;
begin
  m := fresh(MSG_DATA, c);
  m.grant := grant;
  m.tag := tag;
  m.data := v;
  m.poison := p;
  m.epoch := epoch;
  post(m);
end;

function shift(t: tag_t; d: tag_t): tag_t;
begin
  return (t + TAG_MOD - d) % TAG_MOD;
end;

function carries_requester_tag(m: fab_msg_t; c: cluster_t): boolean;
begin
  if is_request(m.kind) | m.kind = MSG_DATA | m.kind = MSG_GRANTX | m.kind = MSG_NACK then
    return m.cluster = c;
  endif;
  return (is_forward(m.kind) | m.kind = MSG_UNBLOCK | m.kind = MSG_FWDACK | m.kind = MSG_SHACK |
          m.kind = MSG_SHWB | m.kind = MSG_NACKSD | m.kind = MSG_INVACK) & m.requester = c;
end;

procedure sort_fabric();
var swap: fab_msg_t;
begin
  for round := 1 to FABRIC_SLOTS - 1 do
    for i := 0 to FABRIC_SLOTS - 2 do
      if fabric[i + 1].valid & msg_less(fabric[i + 1], fabric[i]) then
        swap := fabric[i];
        fabric[i] := fabric[i + 1];
        fabric[i + 1] := swap;
      endif;
    endfor;
  endfor;
end;

-- Only the distance between the counters of a stream matters, so every stream is
-- renumbered to start at zero after each step.
procedure normalize_tags();
var d: tag_t;
    moved: boolean;
begin
  moved := false;
  for c: cluster_t do
    d := l2[c].rac.tag;
    if d != 0 then
      moved := true;
      l2[c].rac.tag := 0;
      home.last_request[c] := shift(home.last_request[c], d);
      if home.busy then
        if home.requester = c then
          home.tag := shift(home.tag, d);
        endif;
      endif;
      for x: cluster_t do
        if l2[x].fwd.state != FWD_IDLE then
          if l2[x].fwd.requester = c then
            l2[x].fwd.tag := shift(l2[x].fwd.tag, d);
          endif;
        endif;
      endfor;
      for s: slot_t do
        if fabric[s].valid & carries_requester_tag(fabric[s], c) then
          fabric[s].tag := shift(fabric[s].tag, d);
        endif;
      endfor;
    endif;

    d := l2[c].wbb.seq;
    if d != 0 then
      moved := true;
      l2[c].wbb.seq := 0;
      home.last_putm[c] := shift(home.last_putm[c], d);
      for s: slot_t do
        if fabric[s].valid & fabric[s].cluster = c &
           (fabric[s].kind = MSG_PUTM | fabric[s].kind = MSG_WBACK) then
          fabric[s].seq := shift(fabric[s].seq, d);
        endif;
      endfor;
    endif;

    d := home.fwd_seq[c];
    if d != 0 & !l2[c].in_reset then
      moved := true;
      home.fwd_seq[c] := 0;
      l2[c].fwd.seq := shift(l2[c].fwd.seq, d);
      for s: slot_t do
        if fabric[s].valid & fabric[s].cluster = c & is_forward(fabric[s].kind) then
          fabric[s].seq := shift(fabric[s].seq, d);
        endif;
      endfor;
    endif;
  endfor;
  if moved then
    sort_fabric();
  endif;
end;

-- core channels

procedure push_rsp(c: cluster_t; k: core_t; op: rsp_op_e; v: value_t; poison: boolean; has_data: boolean);
begin
  alias p: port[c][k] do
    if p.rsp_count = RSP_SLOTS then
      error "core response channel full";
    endif;
    p.rsp[p.rsp_count].op := op;
    if has_data then
      p.rsp[p.rsp_count].data := v;
      p.rsp[p.rsp_count].poison := poison;
    endif;
    p.rsp_count := p.rsp_count + 1;
  endalias;
end;

procedure push_snp(c: cluster_t; k: core_t; op: snp_op_e; snooper: snooper_e; t: core_t);
begin
  alias p: port[c][k] do
    if p.snp_count = SNP_SLOTS then
      error "snoop channel full";
    endif;
    p.snp[p.snp_count].op := op;
    p.snp[p.snp_count].snooper := snooper;
    p.snp[p.snp_count].trk := t;
    p.snp_count := p.snp_count + 1;
  endalias;
end;

procedure push_srsp(c: cluster_t; k: core_t; op: srsp_op_e; v: value_t; poison: boolean; has_data: boolean;
                    snooper: snooper_e; t: core_t; is_snoop: boolean);
begin
  alias p: port[c][k] do
    if p.srsp_count = SRSP_SLOTS then
      error "snoop response channel full";
    endif;
    p.srsp[p.srsp_count].op := op;
    if has_data then
      p.srsp[p.srsp_count].data := v;
      p.srsp[p.srsp_count].poison := poison;
    endif;
    if is_snoop then
      p.srsp[p.srsp_count].snooper := snooper;
      p.srsp[p.srsp_count].trk := t;
    endif;
    p.srsp_count := p.srsp_count + 1;
  endalias;
end;

procedure pop_rsp(c: cluster_t; k: core_t);
begin
  alias p: port[c][k] do
    for i := 0 to RSP_SLOTS - 2 do
      p.rsp[i] := p.rsp[i + 1];
    endfor;
    undefine p.rsp[RSP_SLOTS - 1];
    p.rsp_count := p.rsp_count - 1;
  endalias;
end;

procedure pop_snp(c: cluster_t; k: core_t);
begin
  alias p: port[c][k] do
    for i := 0 to SNP_SLOTS - 2 do
      p.snp[i] := p.snp[i + 1];
    endfor;
    undefine p.snp[SNP_SLOTS - 1];
    p.snp_count := p.snp_count - 1;
  endalias;
end;

procedure pop_srsp(c: cluster_t; k: core_t);
begin
  alias p: port[c][k] do
    for i := 0 to SRSP_SLOTS - 2 do
      p.srsp[i] := p.srsp[i + 1];
    endfor;
    undefine p.srsp[SRSP_SLOTS - 1];
    p.srsp_count := p.srsp_count - 1;
  endalias;
end;

function queued_wbdata(c: cluster_t; k: core_t): boolean;
begin
  for i := 0 to SRSP_SLOTS - 1 do
    if i < port[c][k].srsp_count then
      if port[c][k].srsp[i].op = SRSP_WBDATA then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- line lock

function local_phase(c: cluster_t): boolean;
begin
  if l2[c].evict.active | l2[c].fwd.state = FWD_SNOOP then
    return true;
  endif;
  for k: core_t do
    if l2[c].trk[k].state = TRK_SNOOP | l2[c].trk[k].state = TRK_GRANT then
      return true;
    endif;
  endfor;
  return false;
end;

function line_free(c: cluster_t): boolean;
begin
  if local_phase(c) | l2[c].wbb.valid then
    return false;
  endif;
  for k: core_t do
    if l2[c].trk[k].state = TRK_MISS then
      return false;
    endif;
  endfor;
  return true;
end;

function concrete(c: cluster_t): boolean;
begin
  return c < CONCRETE_COUNT;
end;

function exclusive(s: cl_state_e): boolean;
begin
  return s = CL_E | s = CL_M;
end;

function finishes_inside(c: cluster_t; op: req_op_e): boolean;
begin
  if op = REQ_RDS then
    return l2[c].state != CL_I;
  else
    return exclusive(l2[c].state);
  endif;
end;

function other_sharers(c: cluster_t; k: core_t): boolean;
begin
  for j: core_t do
    if j != k & l2[c].sharers[j] then
      return true;
    endif;
  endfor;
  return false;
end;

function none_pending(v: core_vec_t): boolean;
begin
  for k: core_t do
    if v[k] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure append_waiter(c: cluster_t; is_fwd: boolean; k: core_t);
begin
  alias l: l2[c] do
    l.wait_list[l.wait_count].is_fwd := is_fwd;
    if !is_fwd then
      l.wait_list[l.wait_count].core := k;
    endif;
    l.wait_count := l.wait_count + 1;
  endalias;
end;

procedure remove_waiter(c: cluster_t; pos: wait_pos_t);
begin
  alias l: l2[c] do
    for i := 0 to CORE_COUNT - 1 do
      if i >= pos then
        l.wait_list[i] := l.wait_list[i + 1];
      endif;
    endfor;
    undefine l.wait_list[CORE_COUNT];
    l.wait_count := l.wait_count - 1;
  endalias;
end;

-- The forward goes behind the queued requests that can finish inside the
-- cluster and ahead of the rest.
procedure queue_forward(c: cluster_t);
var pos: 0..CORE_COUNT+1;
    stop: boolean;
begin
  alias l: l2[c] do
    pos := 0;
    stop := false;
    for i := 0 to CORE_COUNT do
      if !stop & i < l.wait_count then
        if finishes_inside(c, l.trk[l.wait_list[i].core].op) then
          pos := i + 1;
        else
          stop := true;
        endif;
      endif;
    endfor;
    for i := CORE_COUNT to 1 by -1 do
      if i > pos & i <= l.wait_count then
        l.wait_list[i] := l.wait_list[i - 1];
      endif;
    endfor;
    undefine l.wait_list[pos];
    l.wait_list[pos].is_fwd := true;
    l.wait_count := l.wait_count + 1;
    l.fwd.state := FWD_WAIT;
  endalias;
end;

-- remote access cache

-- One RAC entry per cluster, so once the requester has taken one of two answers the
-- other can only be the second, which the cluster drops as stale on arrival.
procedure drop_extra_data(c: cluster_t);
begin
  if extra_data[c] then
    for s := FABRIC_SLOTS - 1 to 0 by -1 do
      if fabric[s].valid & fabric[s].kind = MSG_DATA & fabric[s].cluster = c then
        drop_slot(s);
      endif;
    endfor;
    extra_data[c] := false;
  endif;
end;

procedure rac_send(c: cluster_t; kind: msg_kind_t);
begin
  alias r: l2[c].rac do
    if l2[c].wbb.valid then
      error "request for a line in the write-back buffer";
    endif;
    drop_extra_data(c);
    r.state := RAC_SENT;
    r.kind := kind;
    r.tag := next_tag(r.tag);
    post_request(kind, c, r.tag);
  endalias;
end;

-- tracker

procedure grant_core(c: cluster_t; k: core_t; op: rsp_op_e);
begin
  alias l: l2[c] do
    push_rsp(c, k, op, l.data, l.poison, op != RSP_GRANTX);
    l.trk[k].state := TRK_GRANT;
  endalias;
end;

procedure trk_serve(c: cluster_t; k: core_t);
var snooped: boolean;
begin
  alias l: l2[c] do
  alias t: l2[c].trk[k] do
    if t.op = REQ_UPG & !l.sharers[k] then
      t.op := REQ_RDX;
    endif;
    snooped := false;

    if t.op = REQ_RDS then
      if l.state = CL_I then
        t.state := TRK_MISS;
        rac_send(c, MSG_GETS);
      else
        if l.l1_excl then
          for j: core_t do
            if j != k & l.sharers[j] then
              push_snp(c, j, SNP_SHARED, BY_TRACKER, k);
              t.pending[j] := true;
              snooped := true;
            endif;
          endfor;
        endif;
        if snooped then
          t.state := TRK_SNOOP;
        elsif exclusive(l.state) & !other_sharers(c, k) then
          l.sharers[k] := true;
          l.l1_excl := true;
          grant_core(c, k, RSP_DATAE);
        else
          l.sharers[k] := true;
          l.l1_excl := false;
          grant_core(c, k, RSP_DATAS);
        endif;
      endif;
    else
      if l.state = CL_I then
        t.state := TRK_MISS;
        rac_send(c, MSG_GETX);
      elsif l.state = CL_S then
        t.state := TRK_MISS;
        rac_send(c, MSG_UPG);
      else
        for j: core_t do
          if j != k & l.sharers[j] then
            push_snp(c, j, SNP_INV, BY_TRACKER, k);
            t.pending[j] := true;
            snooped := true;
          endif;
        endfor;
        if snooped then
          t.state := TRK_SNOOP;
        else
          l.sharers[k] := true;
          l.l1_excl := true;
          if t.op = REQ_UPG then
            grant_core(c, k, RSP_GRANTX);
          else
            grant_core(c, k, RSP_DATAM);
          endif;
        endif;
      endif;
    endif;
  endalias;
  endalias;
end;

-- forward handler

procedure fwd_done(c: cluster_t);
begin
  alias f: l2[c].fwd do
    f.state := FWD_IDLE;
    undefine f.kind;
    undefine f.requester;
    undefine f.tag;
    undefine f.req_epoch;
    for k: core_t do
      f.pending[k] := false;
    endfor;
  endalias;
end;

procedure clear_line(c: cluster_t);
begin
  alias l: l2[c] do
    l.state := CL_I;
    undefine l.data;
    undefine l.poison;
    for k: core_t do
      l.sharers[k] := false;
    endfor;
    l.l1_excl := false;
  endalias;
end;

procedure fwd_finish(c: cluster_t);
begin
  alias l: l2[c] do
  alias f: l2[c].fwd do
    switch f.kind
    case MSG_FWDGETS:
      post_data(f.requester, GRANT_S, f.tag, l.data, l.poison, f.req_epoch);
      if l.state = CL_M then
        post_shwb(c, f.requester, f.tag, l.data, l.poison);
      else
        post_answer(MSG_SHACK, c, f.requester, f.tag);
      endif;
      l.state := CL_S;
      l.l1_excl := false;
    case MSG_FWDGETX:
      post_data(f.requester, GRANT_M, f.tag, l.data, l.poison, f.req_epoch);
      post_answer(MSG_FWDACK, c, f.requester, f.tag);
      clear_line(c);
    case MSG_INV:
      post_answer(MSG_INVACK, c, f.requester, f.tag);
      clear_line(c);
    endswitch;
    fwd_done(c);
  endalias;
  endalias;
end;

procedure fwd_act(c: cluster_t);
var snooped: boolean;
begin
  alias l: l2[c] do
  alias f: l2[c].fwd do
    snooped := false;
    if l.state = CL_I then
      if f.kind = MSG_INV then
        post_answer(MSG_INVACK, c, f.requester, f.tag);
      else
        post_answer(MSG_NACKSD, c, f.requester, f.tag);
      endif;
      fwd_done(c);
    elsif l.state = CL_S & f.kind != MSG_INV then
      error "forwarded request for a line held shared";
    elsif exclusive(l.state) & f.kind = MSG_INV then
      error "invalidation of a line held exclusive";
    else
      for k: core_t do
        if l.sharers[k] & (f.kind != MSG_FWDGETS | l.l1_excl) then
          if f.kind = MSG_FWDGETS then
            push_snp(c, k, SNP_SHARED, BY_FORWARD, k);
          else
            push_snp(c, k, SNP_INV, BY_FORWARD, k);
          endif;
          f.pending[k] := true;
          snooped := true;
        endif;
      endfor;
      if snooped then
        f.state := FWD_SNOOP;
      else
        fwd_finish(c);
      endif;
    endif;
  endalias;
  endalias;
end;

procedure fwd_from_wbb(c: cluster_t);
begin
  alias w: l2[c].wbb do
  alias f: l2[c].fwd do
    switch f.kind
    case MSG_FWDGETS:
      post_data(f.requester, GRANT_S, f.tag, w.data, w.poison, f.req_epoch);
      post_shwb(c, f.requester, f.tag, w.data, w.poison);
    case MSG_FWDGETX:
      post_data(f.requester, GRANT_M, f.tag, w.data, w.poison, f.req_epoch);
      post_answer(MSG_FWDACK, c, f.requester, f.tag);
    case MSG_INV:
      post_answer(MSG_INVACK, c, f.requester, f.tag);
    endswitch;
    fwd_done(c);
  endalias;
  endalias;
end;

-- eviction

procedure evict_finish(c: cluster_t);
begin
  alias l: l2[c] do
    if l.state = CL_M then
      l.wbb.valid := true;
      l.wbb.data := l.data;
      l.wbb.poison := l.poison;
      l.wbb.seq := next_tag(l.wbb.seq);
      post_putm(c, l.wbb.seq, l.data, l.poison);
    endif;
    clear_line(c);
    l.evict.active := false;
    for k: core_t do
      l.evict.pending[k] := false;
    endfor;
  endalias;
end;

-- wake the head of the wait list, and a waiting forward once the line leaves its local phase
procedure wake(c: cluster_t);
var progress: boolean;
    k: core_t;
    fwd_pos: wait_pos_t;
begin
  alias l: l2[c] do
    progress := true;
    while progress do
      progress := false;
      if l.wait_count > 0 & !l.wait_list[0].is_fwd & line_free(c) then
        k := l.wait_list[0].core;
        remove_waiter(c, 0);
        trk_serve(c, k);
        progress := true;
      elsif l.fwd.state = FWD_WAIT & !local_phase(c) then
        for i := 0 to CORE_COUNT do
          if i < l.wait_count & l.wait_list[i].is_fwd then
            fwd_pos := i;
          endif;
        endfor;
        remove_waiter(c, fwd_pos);
        l.fwd.state := FWD_IDLE;
        if l.wbb.valid then
          fwd_from_wbb(c);
        else
          fwd_act(c);
        endif;
        progress := true;
      endif;
    endwhile;
  endalias;
end;

-- cluster receives a fabric message

procedure cluster_forward(c: cluster_t; m: fab_msg_t);
begin
  alias l: l2[c] do
    if m.seq != next_tag(l.fwd.seq) then
      return;
    endif;
    l.fwd.seq := m.seq;
    if l.fwd.state != FWD_IDLE then
      error "second forward for the line";
    endif;
    l.fwd.kind := m.kind;
    l.fwd.requester := m.requester;
    l.fwd.tag := m.tag;
    l.fwd.req_epoch := m.req_epoch;
    if l.wbb.valid then
      fwd_from_wbb(c);
    elsif local_phase(c) then
      queue_forward(c);
    else
      fwd_act(c);
    endif;
  endalias;
end;

procedure cluster_fill(c: cluster_t; m: fab_msg_t);
begin
  alias l: l2[c] do
    if l.rac.state != RAC_SENT | m.tag != l.rac.tag then
      error "data with no outstanding request";
    endif;
    drop_extra_data(c);
    if l.fwd.state = FWD_SNOOP then
      error "fill while a forward snoops the line";
    endif;
    if m.kind = MSG_GRANTX then
      if l.rac.kind != MSG_UPG | l.state != CL_S then
        error "GrantX for a cluster that holds no shared copy";
      endif;
      l.state := CL_M;
    else
      if l.rac.kind = MSG_GETS & m.grant = GRANT_M then
        error "GetS answered with M";
      endif;
      if l.rac.kind != MSG_GETS & m.grant != GRANT_M then
        error "write request answered without ownership";
      endif;
      switch m.grant
      case GRANT_S: l.state := CL_S;
      case GRANT_E: l.state := CL_E;
      case GRANT_M: l.state := CL_M;
      endswitch;
      l.data := m.data;
      l.poison := m.poison;
    endif;
    post_answer(MSG_UNBLOCK, c, c, l.rac.tag);
    l.rac.state := RAC_IDLE;
    undefine l.rac.kind;
    for k: core_t do
      if l.trk[k].state = TRK_MISS then
        trk_serve(c, k);
        if l.trk[k].state = TRK_MISS then
          error "fill did not satisfy the request";
        endif;
      endif;
    endfor;
    wake(c);
  endalias;
end;

procedure cluster_receive(c: cluster_t; m: fab_msg_t);
begin
  alias l: l2[c] do
    if m.epoch != l.epoch then
      return;
    endif;
    switch m.kind
    case MSG_FWDGETS, MSG_FWDGETX, MSG_INV:
      cluster_forward(c, m);
    case MSG_DATA, MSG_GRANTX:
      cluster_fill(c, m);
    case MSG_NACK:
      if l.rac.state != RAC_SENT | m.tag != l.rac.tag then
        error "Nack with no outstanding request";
      endif;
      l.rac.state := RAC_BACKOFF;
    case MSG_WBACK:
      if !l.wbb.valid | m.seq != l.wbb.seq then
        error "WbAck with no write-back";
      endif;
      l.wbb.valid := false;
      undefine l.wbb.data;
      undefine l.wbb.poison;
      wake(c);
    case MSG_CLRESETACK:
      if !l.in_reset then
        error "ClusterResetAck outside a reset";
      endif;
      l.in_reset := false;
    else
      error "message kind not expected by a cluster";
    endswitch;
  endalias;
end;

-- home

procedure home_send_data(c: cluster_t; grant: grant_t);
begin
  home.grant := grant;
  if !home.requester_gone then
    post_data(c, grant, home.tag, home.memory, home.poison, home.epoch[c]);
    home.granted := true;
  endif;
end;

-- the last invalidation ack is in
procedure home_grant_write();
begin
  if home.requester_gone then
    return;
  endif;
  if home.kind = MSG_UPG then
    post_reply(MSG_GRANTX, home.requester, home.tag);
    home.granted := true;
  else
    home_send_data(home.requester, GRANT_M);
  endif;
end;

-- Poisoned memory holds no value, so its data is kept at zero.
procedure home_poison();
begin
  home.memory := 0;
  home.poison := true;
  lost := true;
end;

procedure home_try_end();
begin
  if home.await_unblock | home.await_answer then
    return;
  endif;
  for c: cluster_t do
    if home.await_inv[c] then
      return;
    endif;
  endfor;

  -- the reset requester may have written the line it was granted
  if home.requester_gone & home.granted then
    home_poison();
  endif;

  if home.requester_gone then
    if home.grant = GRANT_S & home.state = DIR_EM then
      for c: cluster_t do
        home.sharers[c] := false;
      endfor;
      if home.owner_keeps_copy then
        home.sharers[home.target] := true;
      endif;
    elsif home.grant != GRANT_S then
      for c: cluster_t do
        home.sharers[c] := false;
      endfor;
    endif;
    home.sharers[home.requester] := false;
    home.state := DIR_I;
    undefine home.owner;
    for c: cluster_t do
      if home.sharers[c] then
        home.state := DIR_S;
      endif;
    endfor;
  elsif home.requester_put then
    home.state := DIR_I;
    undefine home.owner;
    for c: cluster_t do
      home.sharers[c] := false;
    endfor;
  elsif home.grant = GRANT_S then
    if home.state = DIR_EM then
      for c: cluster_t do
        home.sharers[c] := false;
      endfor;
      if home.owner_keeps_copy then
        home.sharers[home.target] := true;
      endif;
    endif;
    home.state := DIR_S;
    undefine home.owner;
    home.sharers[home.requester] := true;
  else
    home.state := DIR_EM;
    home.owner := home.requester;
    for c: cluster_t do
      home.sharers[c] := false;
    endfor;
  endif;

  home.busy := false;
  undefine home.requester;
  undefine home.kind;
  undefine home.tag;
  undefine home.grant;
  undefine home.target;
  home.owner_keeps_copy := false;
  home.granted := false;
  home.requester_put := false;
  home.requester_gone := false;
end;

procedure home_request(m: fab_msg_t);
var c: cluster_t;
    invalidating: boolean;
begin
  c := m.cluster;
  if m.tag != next_tag(home.last_request[c]) then
    return;
  endif;
  home.last_request[c] := m.tag;
  if home.busy then
    post_reply(MSG_NACK, c, m.tag);
    return;
  endif;

  home.busy := true;
  home.requester := c;
  home.tag := m.tag;
  home.kind := m.kind;
  home.await_unblock := true;
  home.await_answer := false;
  if m.kind = MSG_UPG & !(home.state = DIR_S & home.sharers[c]) then
    home.kind := MSG_GETX;
  endif;

  if home.kind = MSG_GETS then
    switch home.state
    case DIR_I:
      home_send_data(c, GRANT_E);
    case DIR_S:
      home_send_data(c, GRANT_S);
    case DIR_EM:
      if home.owner = c then
        home_send_data(c, GRANT_E);
      else
        home.grant := GRANT_S;
        home.target := home.owner;
        home.await_answer := true;
        post_forward(MSG_FWDGETS, home.owner, c, m.tag);
      endif;
    endswitch;
  else
    home.grant := GRANT_M;
    if home.state = DIR_EM & home.owner != c then
      home.target := home.owner;
      home.await_answer := true;
      post_forward(MSG_FWDGETX, home.owner, c, m.tag);
    else
      invalidating := false;
      if home.state = DIR_S then
        for d: cluster_t do
          if d != c & home.sharers[d] then
            home.await_inv[d] := true;
            invalidating := true;
            post_forward(MSG_INV, d, c, m.tag);
          endif;
        endfor;
      endif;
      if !invalidating then
        home_grant_write();
      endif;
    endif;
  endif;
end;

procedure home_putm(m: fab_msg_t);
var c: cluster_t;
begin
  c := m.cluster;
  if m.seq != next_tag(home.last_putm[c]) then
    return;
  endif;
  home.last_putm[c] := m.seq;
  if home.busy & home.requester = c then
    if home.grant = GRANT_S then
      error "PutM from a requester granted S";
    endif;
    home.memory := m.data;
    home.poison := m.poison;
    home.requester_put := true;
  elsif home.state = DIR_EM & home.owner = c & !(home.busy & home.requester_put) then
    -- While a forward chases the line, the WbAck can free the owner's buffer before
    -- the forward arrives. The owner then answers NackSD, so memory must take this data.
    home.memory := m.data;
    home.poison := m.poison;
    if !home.busy then
      home.state := DIR_I;
      undefine home.owner;
    endif;
  endif;
  post_wback(c, m.seq);
end;

function answers_current(m: fab_msg_t): boolean;
begin
  return home.busy & m.requester = home.requester & m.tag = home.tag;
end;

-- the requester has installed the line of the current transaction
function requester_filled(): boolean;
begin
  if !home.await_unblock then
    return true;
  endif;
  for s: slot_t do
    if fabric[s].valid & fabric[s].kind = MSG_UNBLOCK & fabric[s].cluster = home.requester then
      return true;
    endif;
  endfor;
  return false;
end;

-- A transaction of the reset cluster still waits for the answers of other clusters,
-- since they may still hold the line, and poisons the line when it ends.
procedure home_reset(m: fab_msg_t);
var c: cluster_t;
    invalidating: boolean;
begin
  c := m.cluster;
  if m.epoch = home.epoch[c] then
    return;
  endif;
  home.epoch[c] := m.epoch;
  drop_stale(c, true);
  home.last_request[c] := 0;
  home.last_putm[c] := 0;
  home.fwd_seq[c] := 0;
  home.sharers[c] := false;

  if home.busy then
    if home.requester = c then
      home.await_unblock := false;
      home.requester_gone := true;
    endif;
    if home.owner_keeps_copy then
      if home.target = c then
        home.owner_keeps_copy := false;
      endif;
    endif;

    -- unanswered forward counts as NackSD
    if home.await_answer & home.target = c then
      home.await_answer := false;
      home_poison();
      -- The owner may have sent the requester its line with grant S already, so the
      -- home grants S as well. Granting E would leave the directory and the cluster apart.
      if home.kind = MSG_GETS then
        home.grant := GRANT_S;
      else
        home.grant := GRANT_M;
      endif;
      -- Data for a request already filled is dropped as stale by the cluster. The model
      -- leaves it out, because its short tags cannot tell it from a later request's.
      if !requester_filled() then
        extra_data[home.requester] := true;
        home_send_data(home.requester, home.grant);
      endif;
    endif;

    if home.await_inv[c] then
      home.await_inv[c] := false;
      invalidating := false;
      for d: cluster_t do
        if home.await_inv[d] then invalidating := true; endif;
      endfor;
      if !invalidating then
        home_grant_write();
      endif;
    endif;
    home_try_end();
  else
    if home.state = DIR_EM & home.owner = c then
      home_poison();
      home.state := DIR_I;
      undefine home.owner;
    elsif home.state = DIR_S then
      home.state := DIR_I;
      for d: cluster_t do
        if home.sharers[d] then home.state := DIR_S; endif;
      endfor;
    endif;
  endif;

  post_reply(MSG_CLRESETACK, c, 0);
end;

procedure home_receive(m: fab_msg_t);
var c: cluster_t;
    invalidating: boolean;
begin
  c := m.cluster;
  if m.kind = MSG_CLRESET then
    home_reset(m);
    return;
  endif;
  if m.epoch != home.epoch[c] then
    return;
  endif;
  switch m.kind
  case MSG_GETS, MSG_GETX, MSG_UPG:
    home_request(m);
  case MSG_PUTM:
    home_putm(m);
  case MSG_UNBLOCK:
    if !(answers_current(m) & c = home.requester & home.await_unblock) then
      error "Unblock for no transaction";
    endif;
    home.await_unblock := false;
    home_try_end();
  case MSG_FWDACK, MSG_SHACK, MSG_SHWB, MSG_NACKSD:
    if !(answers_current(m) & home.await_answer & c = home.target) then
      error "owner answer for no forward";
    endif;
    if (m.kind = MSG_FWDACK & home.kind = MSG_GETS) |
       ((m.kind = MSG_SHACK | m.kind = MSG_SHWB) & home.kind != MSG_GETS) then
      error "owner answer does not match the forward";
    endif;
    home.await_answer := false;
    switch m.kind
    case MSG_SHWB:
      home.memory := m.data;
      home.poison := m.poison;
      home.owner_keeps_copy := true;
    case MSG_SHACK:
      home.owner_keeps_copy := true;
    case MSG_FWDACK:
      home.granted := true;
    case MSG_NACKSD:
      if home.kind = MSG_GETS then
        home_send_data(home.requester, GRANT_E);
      else
        home_send_data(home.requester, GRANT_M);
      endif;
    endswitch;
    home_try_end();
  case MSG_INVACK:
    if !(answers_current(m) & home.await_inv[c]) then
      error "InvAck for no invalidation";
    endif;
    home.await_inv[c] := false;
    invalidating := false;
    for d: cluster_t do
      if home.await_inv[d] then
        invalidating := true;
      endif;
    endfor;
    if !invalidating then
      home_grant_write();
    endif;
    home_try_end();
  else
    error "message kind not expected by the home";
  endswitch;
end;

-- start state

startstate "reset"
begin
  undefine l1;
  undefine port;
  undefine l2;
  undefine home;
  undefine fabric;

  for c: cluster_t do
    for k: core_t do
      l1[c][k].state := L1_I;
      l1[c][k].pending := REQ_NONE;
      l1[c][k].writeback := false;
      port[c][k].req := REQ_NONE;
      port[c][k].rsp_count := 0;
      port[c][k].snp_count := 0;
      port[c][k].srsp_count := 0;
    endfor;

    alias l: l2[c] do
      l.state := CL_I;
      l.l1_excl := false;
      for k: core_t do
        l.sharers[k] := false;
        l.trk[k].state := TRK_IDLE;
        for j: core_t do
          l.trk[k].pending[j] := false;
        endfor;
        l.fwd.pending[k] := false;
        l.evict.pending[k] := false;
      endfor;
      l.wait_count := 0;
      l.rac.state := RAC_IDLE;
      l.rac.tag := 0;
      l.wbb.valid := false;
      l.wbb.seq := 0;
      l.fwd.state := FWD_IDLE;
      l.fwd.seq := 0;
      l.evict.active := false;
      l.epoch := 0;
      l.in_reset := false;
    endalias;

    home.sharers[c] := false;
    home.await_inv[c] := false;
    home.last_request[c] := 0;
    home.last_putm[c] := 0;
    home.fwd_seq[c] := 0;
    home.epoch[c] := 0;
    extra_data[c] := false;
  endfor;

  home.state := DIR_I;
  home.memory := 0;
  home.poison := false;
  home.busy := false;
  home.await_unblock := false;
  home.await_answer := false;
  home.owner_keeps_copy := false;
  home.granted := false;
  home.requester_put := false;
  home.requester_gone := false;

  for s: slot_t do
    clear_slot(s);
  endfor;
  latest := 0;
  replays_left := REPLAY_BUDGET;
  resets_left := RESET_BUDGET;
  lost := false;
end;

-- L1 behaviour

ruleset c: cluster_t; k: core_t do
  alias a: l1[c][k]; p: port[c][k] do

  rule "core RdS"
    concrete(c) & a.state = L1_I & a.pending = REQ_NONE & !a.writeback & !l2[c].in_reset
  ==>
  begin
    a.pending := REQ_RDS;
    p.req := REQ_RDS;
  endrule;

  rule "core RdX"
    concrete(c) & a.state = L1_I & a.pending = REQ_NONE & !a.writeback & !l2[c].in_reset
  ==>
  begin
    a.pending := REQ_RDX;
    p.req := REQ_RDX;
  endrule;

  rule "core Upg"
    concrete(c) & a.state = L1_S & a.pending = REQ_NONE & !l2[c].in_reset
  ==>
  begin
    a.pending := REQ_UPG;
    p.req := REQ_UPG;
  endrule;

  rule "core store"
    a.state = L1_E | a.state = L1_M
  ==>
  begin
    a.state := L1_M;
    a.data := 1 - a.data;
    a.poison := false;
    latest := a.data;
    lost := false;
  endrule;

  rule "core drops clean line"
    (a.state = L1_S | a.state = L1_E) & a.pending = REQ_NONE
  ==>
  begin
    a.state := L1_I;
    undefine a.data;
    undefine a.poison;
  endrule;

  rule "core writes back"
    a.state = L1_M & a.pending = REQ_NONE
  ==>
  begin
    push_srsp(c, k, SRSP_WBDATA, a.data, a.poison, true, BY_EVICT, k, false);
    a.state := L1_I;
    undefine a.data;
    undefine a.poison;
    a.writeback := true;
  endrule;

  rule "core takes response"
    p.rsp_count > 0
  ==>
  var r: rsp_t;
  begin
    r := p.rsp[0];
    pop_rsp(c, k);
    switch r.op
    case RSP_DATAS, RSP_DATAE:
      if a.pending != REQ_RDS | a.state != L1_I then
        error "read data without a read";
      endif;
      a.state := (r.op = RSP_DATAS) ? L1_S : L1_E;
      a.data := r.data;
      a.poison := r.poison;
    case RSP_DATAM:
      if a.pending != REQ_RDX & a.pending != REQ_UPG then
        error "DataM without a write request";
      endif;
      a.state := L1_M;
      a.data := r.data;
      a.poison := r.poison;
    case RSP_GRANTX:
      if a.pending != REQ_UPG | a.state != L1_S then
        error "GrantX to a core that holds no shared copy";
      endif;
      a.state := L1_E;
    case RSP_WBACK:
      if !a.writeback then
        error "WbAck without a write-back";
      endif;
      a.writeback := false;
    endswitch;
    if r.op != RSP_WBACK then
      a.pending := REQ_NONE;
      push_srsp(c, k, SRSP_GRANTACK, 0, false, false, BY_EVICT, k, false);
    endif;
  endrule;

  rule "core takes snoop"
    p.snp_count > 0
  ==>
  var s: snp_t;
  begin
    s := p.snp[0];
    pop_snp(c, k);
    if a.state = L1_M then
      push_srsp(c, k, SRSP_SNPACKDATA, a.data, a.poison, true, s.snooper, s.trk, true);
    else
      push_srsp(c, k, SRSP_SNPACK, 0, false, false, s.snooper, s.trk, true);
    endif;
    if s.op = SNP_INV | a.state = L1_I then
      a.state := L1_I;
      undefine a.data;
      undefine a.poison;
    else
      a.state := L1_S;
    endif;
  endrule;

  endalias;
endruleset;

-- L2 behaviour

ruleset c: cluster_t; k: core_t do
  alias l: l2[c]; p: port[c][k] do

  rule "l2 takes request"
    p.req != REQ_NONE & l.trk[k].state = TRK_IDLE
  ==>
  begin
    l.trk[k].op := p.req;
    p.req := REQ_NONE;
    if l.wait_count = 0 & line_free(c) then
      trk_serve(c, k);
    else
      l.trk[k].state := TRK_WAIT;
      append_waiter(c, false, k);
    endif;
    normalize_tags();
  endrule;

  rule "l2 takes snoop response"
    p.srsp_count > 0
  ==>
  var r: srsp_t;
      t: core_t;
      invalidate: boolean;
      done: boolean;
  begin
    r := p.srsp[0];
    pop_srsp(c, k);
    switch r.op
    case SRSP_WBDATA:
      if !(l.sharers[k] & l.l1_excl & exclusive(l.state)) then
        error "WbData from a core that is not the owner";
      endif;
      l.data := r.data;
      l.poison := r.poison;
      l.state := CL_M;
      l.sharers[k] := false;
      l.l1_excl := false;
      push_rsp(c, k, RSP_WBACK, 0, false, false);
    case SRSP_GRANTACK:
      if l.trk[k].state != TRK_GRANT then
        error "GrantAck with no grant";
      endif;
      l.trk[k].state := TRK_IDLE;
      undefine l.trk[k].op;
    case SRSP_SNPACK, SRSP_SNPACKDATA:
      switch r.snooper
      case BY_TRACKER:
        t := r.trk;
        if l.trk[t].state != TRK_SNOOP | !l.trk[t].pending[k] then
          error "snoop response not pending for the tracker";
        endif;
        invalidate := l.trk[t].op != REQ_RDS;
        l.trk[t].pending[k] := false;
      case BY_FORWARD:
        if l.fwd.state != FWD_SNOOP | !l.fwd.pending[k] then
          error "snoop response not pending for the forward";
        endif;
        invalidate := l.fwd.kind != MSG_FWDGETS;
        l.fwd.pending[k] := false;
      case BY_EVICT:
        if !l.evict.active | !l.evict.pending[k] then
          error "snoop response not pending for the eviction";
        endif;
        invalidate := true;
        l.evict.pending[k] := false;
      endswitch;
      if r.op = SRSP_SNPACKDATA then
        if !(exclusive(l.state) & l.l1_excl & l.sharers[k]) then
          error "dirty snoop data from a core that is not the owner";
        endif;
        l.data := r.data;
        l.poison := r.poison;
        l.state := CL_M;
      endif;
      if invalidate then
        l.sharers[k] := false;
      endif;
      l.l1_excl := false;
      switch r.snooper
      case BY_TRACKER:
        if none_pending(l.trk[t].pending) then
          trk_serve(c, t);
        endif;
      case BY_FORWARD:
        if none_pending(l.fwd.pending) then
          fwd_finish(c);
        endif;
      case BY_EVICT:
        if none_pending(l.evict.pending) then
          evict_finish(c);
        endif;
      endswitch;
    endswitch;
    wake(c);
    normalize_tags();
  endrule;

  endalias;
endruleset;

ruleset c: cluster_t do
  alias l: l2[c] do

  rule "l2 evicts line"
    l.state != CL_I & !l.evict.active & l.fwd.state = FWD_IDLE & l.wait_count = 0 &
    line_free(c) & l.rac.state = RAC_IDLE
  ==>
  var snooped: boolean;
  begin
    l.evict.active := true;
    snooped := false;
    for k: core_t do
      if l.sharers[k] then
        push_snp(c, k, SNP_INV, BY_EVICT, k);
        l.evict.pending[k] := true;
        snooped := true;
      endif;
    endfor;
    if !snooped then
      evict_finish(c);
      wake(c);
    endif;
    normalize_tags();
  endrule;

  rule "rac retries after backoff"
    l.rac.state = RAC_BACKOFF
  ==>
  begin
    rac_send(c, l.rac.kind);
    normalize_tags();
  endrule;

  endalias;
endruleset;

-- abstracted clusters keep their L2 state, RAC, write-back buffer and forward
-- handler, and lose their L1s, trackers and core channels

ruleset c: cluster_t; write: boolean do
  alias l: l2[c] do

  rule "abstract cluster misses"
    !concrete(c) & l.rac.state = RAC_IDLE & !l.wbb.valid & l.fwd.state = FWD_IDLE &
    (l.state = CL_I | l.state = CL_S & write) & !l.in_reset
  ==>
  begin
    if l.state = CL_S then
      rac_send(c, MSG_UPG);
    elsif write then
      rac_send(c, MSG_GETX);
    else
      rac_send(c, MSG_GETS);
    endif;
    normalize_tags();
  endrule;

  endalias;
endruleset;

-- An L1 write-back or dirty snoop answer in an abstracted cluster writes any value
-- into its L2, or the L2's own line when the L1 took it with DataM and did not
-- store. The lemma limits both to a cluster that holds the line exclusive.
ruleset c: cluster_t; v: value_t do
  alias l: l2[c] do

  rule "abstract cluster takes L1 data"
    !concrete(c) & (!LEMMA_WB_EXCLUSIVE | exclusive(l.state))
  ==>
  begin
    l.state := CL_M;
    l.data := v;
    l.poison := false;
    latest := v;
    lost := false;
  endrule;

  endalias;
endruleset;

ruleset c: cluster_t do
  alias l: l2[c] do

  rule "abstract cluster takes unmodified L1 data"
    !concrete(c) & (l.state = CL_E | !LEMMA_WB_EXCLUSIVE & l.state = CL_S)
  ==>
  begin
    l.state := CL_M;
  endrule;

  endalias;
endruleset;

-- cache reset of one cluster

-- The cluster's L1s are reset with it, since the lines they hold are no longer in the
-- directory. Core request ports stay closed until the ClusterResetAck. Only the last
-- cluster is reset, because the whole clusters are alike.
ruleset c: cluster_t do
  rule "cluster cache reset"
    resets_left > 0 & !l2[c].in_reset & c = CLUSTER_COUNT - 1
  ==>
  var m: fab_msg_t;
  begin
    resets_left := resets_left - 1;
    for k: core_t do
      undefine l1[c][k];
      l1[c][k].state := L1_I;
      l1[c][k].pending := REQ_NONE;
      l1[c][k].writeback := false;
      undefine port[c][k];
      port[c][k].req := REQ_NONE;
      port[c][k].rsp_count := 0;
      port[c][k].snp_count := 0;
      port[c][k].srsp_count := 0;
    endfor;
    alias l: l2[c] do
      clear_line(c);
      for k: core_t do
        undefine l.trk[k];
        l.trk[k].state := TRK_IDLE;
        for j: core_t do
          l.trk[k].pending[j] := false;
        endfor;
        l.fwd.pending[k] := false;
        l.evict.pending[k] := false;
      endfor;
      undefine l.wait_list;
      l.wait_count := 0;
      undefine l.rac;
      l.rac.state := RAC_IDLE;
      l.rac.tag := 0;
      undefine l.wbb;
      l.wbb.valid := false;
      l.wbb.seq := 0;
      fwd_done(c);
      l.fwd.seq := 0;
      l.evict.active := false;
      l.epoch := 1 - l.epoch;
      l.in_reset := true;
    endalias;
    drop_stale(c, false);
    extra_data[c] := false;
    m := fresh(MSG_CLRESET, c);
    m.epoch := l2[c].epoch;
    post(m);
    normalize_tags();
  endrule;
endruleset;

-- fabric delivery

ruleset s: slot_t do
  alias m: fabric[s] do

  rule "fabric delivers"
    m.valid
  ==>
  var msg: fab_msg_t;
  begin
    msg := m;
    drop_slot(s);
    if to_home(msg.kind) then
      home_receive(msg);
    else
      cluster_receive(msg.cluster, msg);
    endif;
    normalize_tags();
  endrule;

  rule "fabric replays a message"
    m.valid & replays_left > 0 &
    (REPLAY_TO_HOME & (is_request(m.kind) | m.kind = MSG_PUTM) | REPLAY_FORWARDS & is_forward(m.kind))
  ==>
  begin
    replays_left := replays_left - 1;
    post(m);
  endrule;

  endalias;
endruleset;

-- properties

invariant "single writer across L1s"
  forall c1: cluster_t do forall k1: core_t do
  forall c2: cluster_t do forall k2: core_t do
    (l1[c1][k1].state = L1_E | l1[c1][k1].state = L1_M) & !(c1 = c2 & k1 = k2)
      -> l1[c2][k2].state = L1_I
  endforall endforall endforall endforall;

invariant "single exclusive cluster"
  forall c1: cluster_t do forall c2: cluster_t do
    c1 != c2 & exclusive(l2[c1].state) -> l2[c2].state = CL_I
  endforall endforall;

-- A poisoned copy is allowed only while the latest store is lost to a cache reset.
invariant "every valid L1 copy holds the latest store or poison"
  forall c: cluster_t do forall k: core_t do
    l1[c][k].state != L1_I ->
      (l1[c][k].poison ? lost : l1[c][k].data = latest)
  endforall endforall;

invariant "memory is current when no cluster owns the line"
  !home.busy & home.state != DIR_EM -> (home.poison ? lost : home.memory = latest);

invariant "abstracted cluster copy holds the latest store or poison"
  forall c: cluster_t do
    !concrete(c) & l2[c].state != CL_I ->
      (l2[c].poison ? lost : l2[c].data = latest)
  endforall;

invariant "lemma: an L1 write-back implies its cluster holds the line exclusive"
  forall c: cluster_t do forall k: core_t do
    concrete(c) & queued_wbdata(c, k) ->
      exclusive(l2[c].state) & l2[c].sharers[k] & l2[c].l1_excl
  endforall endforall;

invariant "inclusion"
  forall c: cluster_t do forall k: core_t do
    (l1[c][k].state != L1_I -> l2[c].state != CL_I & l2[c].sharers[k]) &
    (l1[c][k].state = L1_E | l1[c][k].state = L1_M ->
       exclusive(l2[c].state) & l2[c].l1_excl)
  endforall endforall;

liveness "every request completes"
  !CHECK_PROGRESS |
  forall c: cluster_t do forall k: core_t do
    l1[c][k].pending = REQ_NONE & !l1[c][k].writeback
  endforall endforall;
