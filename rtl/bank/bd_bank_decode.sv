module bd_bank_decode
  import bd_pkg::*;
(
    // the line itself and the replay flag go past the decode
    // verilator lint_off UNUSEDSIGNAL
    input pass_t pass,
    // verilator lint_on UNUSEDSIGNAL
    input logic hit,
    input way_t hit_way,
    input dir_entry_t hit_entry,
    input logic victim_found,
    input way_t victim_way,
    input dir_entry_t victim_entry,
    input line_addr_t victim_addr,
    input dir_entry_t way_entry,
    input logic way_tag_match,
    input logic trk_hit,
    input trk_idx_t trk_owner,
    input logic trk_remote,
    input logic trk_mergeable,
    input logic fwd_hit,
    input fwd_idx_t fwd_owner,
    input logic wbb_hit,
    input wbb_idx_t wbb_idx,
    input logic wbb_gnt,
    input wbb_idx_t wbb_gnt_idx,
    output logic evt_valid,
    output bank_evt_t evt,
    output logic dir_we,
    output way_t dir_way,
    output dir_entry_t dir_entry,
    output logic lru_touch,
    output way_t lru_way,
    output logic tag_we,
    output logic data_en,
    output logic data_we,
    output way_t data_way,
    output logic rsp_write,
    output core_rsp_op_e rsp_op,
    output logic out_from_pass,
    output logic line_poison,
    output logic wbb_req,
    output logic wbb_write,
    output logic fwd_send,
    output logic fwd_dirty,
    output logic wb_not_owner
);

  core_t req_core;
  core_vec_t req_bit;
  logic trk_other;
  logic fwd_other;
  logic is_snpdone;
  logic is_fwddone;
  logic l1_data;
  dir_entry_t cur;
  dir_entry_t next;
  core_vec_t others;
  logic owner_other;
  logic excl;
  logic want_write;
  logic upg_sharer;
  logic single_reader;
  logic evict_dirty;
  logic fwd_illegal;

  assign req_core = pass.trk[TRK_W-1-:CORE_W];
  assign req_bit = core_vec_t'(1) << req_core;
  assign trk_other = trk_hit && (trk_owner != pass.trk);
  assign fwd_other = fwd_hit && (fwd_owner != pass.fwd);
  assign is_snpdone = pass.kind == PASS_SNPDONE;
  assign is_fwddone = pass.kind == PASS_FWDDONE;
  assign l1_data = pass.has_data;
  assign single_reader = $countones(pass.cores) == 1;
  assign evict_dirty = (way_entry.state == CL_M) || l1_data;

  // snoop and recall results go in before the decode
  always_comb begin
    cur = hit ? hit_entry : '0;
    if (hit && is_snpdone) begin
      if (l1_data) begin
        cur.state  = CL_M;
        cur.poison = pass.poison;
      end
      if (pass.op != REQ_RDS) cur.sharers = cur.sharers & ~pass.cores;
      cur.l1_excl = 1'b0;
    end
    if (hit && is_fwddone) begin
      if (pass.fwd_type != MSG_FWDGETS) cur.sharers = cur.sharers & ~pass.cores;
      cur.l1_excl = 1'b0;
    end
  end

  assign others = cur.sharers & ~req_bit;
  assign owner_other = cur.l1_excl && (others != '0);
  assign excl = (cur.state == CL_E) || (cur.state == CL_M);
  assign want_write = (pass.op == REQ_RDX) || (pass.op == REQ_UPG);
  assign upg_sharer = (pass.op == REQ_UPG) && cur.sharers[req_core];

  assign fwd_illegal = (cur.state == CL_S) ? (pass.fwd_type != MSG_INV) :
      (pass.fwd_type == MSG_INV);

  always_comb begin
    evt = '0;
    evt.way = hit_way;
    evt.addr = pass.addr;
    evt.trk = pass.trk;
    evt.rac = pass.rac;
    evt.fwd = pass.fwd;
    evt_valid = 1'b1;
    next = cur;
    dir_we = 1'b0;
    dir_way = hit_way;
    lru_touch = 1'b0;
    lru_way = hit_way;
    tag_we = 1'b0;
    data_en = 1'b0;
    data_we = 1'b0;
    data_way = hit_way;
    rsp_write = 1'b0;
    rsp_op = RSP_DATAS;
    out_from_pass = 1'b0;
    line_poison = cur.poison;
    wbb_req = 1'b0;
    wbb_write = 1'b0;
    fwd_send = 1'b0;
    fwd_dirty = 1'b0;
    wb_not_owner = 1'b0;

    unique case (pass.kind)
      PASS_REQ, PASS_SNPDONE: begin
        dir_we = hit && is_snpdone;
        if (hit && is_snpdone && l1_data) begin
          data_en = 1'b1;
          data_we = 1'b1;
          out_from_pass = 1'b1;
        end

        if (!is_snpdone && wbb_hit) begin
          evt.kind  = EVT_WAIT;
          evt.owner = pass.trk;
          evt.wbb   = wbb_idx;
        end else if (!is_snpdone && pass.op == REQ_RDS && trk_other && trk_mergeable) begin
          evt.kind  = EVT_MERGE;
          evt.owner = trk_owner;
        end else if (!is_snpdone && (trk_other || fwd_hit)) begin
          evt.kind = EVT_WAIT;
          evt.owner = trk_other ? trk_owner : trk_idx_t'(fwd_owner);
          evt.owner_is_fwd = !trk_other;
        end else if (hit && !want_write) begin
          if (owner_other) begin
            evt.kind   = EVT_SNOOP;
            evt.snp_op = SNP_SHARED;
            evt.cores  = others;
          end else begin
            evt.kind = EVT_GRANT;
            next.sharers = cur.sharers | req_bit;
            next.l1_excl = (others == '0) && excl;
            rsp_op = next.l1_excl ? RSP_DATAE : RSP_DATAS;
            rsp_write = 1'b1;
            dir_we = 1'b1;
            lru_touch = 1'b1;
            data_en = 1'b1;
          end
        end else if (hit) begin
          if (others != '0) begin
            evt.kind   = EVT_SNOOP;
            evt.snp_op = SNP_INV;
            evt.cores  = others;
          end else if (excl) begin
            evt.kind = EVT_GRANT;
            next.sharers = req_bit;
            next.l1_excl = 1'b1;
            rsp_op = upg_sharer ? RSP_GRANTX : RSP_DATAM;
            rsp_write = 1'b1;
            dir_we = 1'b1;
            lru_touch = 1'b1;
            if (!upg_sharer) data_en = 1'b1;
          end else begin
            // a core without an S copy needs data, so only its own upgrade goes out as Upg
            evt.kind = EVT_MISS;
            evt.msg_type = upg_sharer ? MSG_UPG : MSG_GETX;
            evt.way = hit_way;
            evt.rac = rac_idx_t'(pass.trk);
            next.busy = 1'b1;
            dir_we = 1'b1;
            lru_touch = 1'b1;
          end
        end else if (victim_found) begin
          evt.kind = EVT_MISS;
          evt.msg_type = want_write ? MSG_GETX : MSG_GETS;
          evt.way = victim_way;
          evt.rac = rac_idx_t'(pass.trk);
          evt.victim_valid = victim_entry.state != CL_I;
          evt.victim_dirty = victim_entry.state == CL_M;
          evt.victim_sharers = victim_entry.sharers;
          evt.victim_addr = (victim_entry.state != CL_I) ? victim_addr : '0;
          next = victim_entry;
          next.busy = 1'b1;
          dir_we = 1'b1;
          dir_way = victim_way;
          lru_touch = 1'b1;
          lru_way = victim_way;
        end else begin
          evt.kind = EVT_RETRY;
          evt.msg_type = msg_type_e'({1'b0, pass.kind});
        end
      end

      PASS_WB: begin
        evt.kind  = EVT_WB_DONE;
        evt.cores = req_bit;
        if (hit && cur.l1_excl && cur.sharers == req_bit) begin
          next.state = CL_M;
          next.sharers = '0;
          next.l1_excl = 1'b0;
          next.poison = pass.poison;
          dir_we = 1'b1;
          data_en = 1'b1;
          data_we = 1'b1;
          rsp_write = 1'b1;
          rsp_op = RSP_WBACK;
          evt.dirty = 1'b1;
        end else begin
          wb_not_owner = 1'b1;
        end
      end

      PASS_EVICT: begin
        next = way_entry;
        dir_way = pass.way;
        data_way = pass.way;
        line_poison = way_entry.poison;
        wbb_req = evict_dirty;
        out_from_pass = l1_data;
        if (evict_dirty && !wbb_gnt) begin
          evt.kind = EVT_RETRY;
          evt.msg_type = msg_type_e'({1'b0, pass.kind});
        end else begin
          evt.kind = EVT_EVICT_DONE;
          evt.wbb = wbb_gnt_idx;
          evt.dirty = evict_dirty;
          wbb_write = evict_dirty;
          data_en = (way_entry.state == CL_M) && !l1_data;
          next.state = CL_I;
          next.sharers = '0;
          next.l1_excl = 1'b0;
          next.poison = 1'b0;
          next.busy = 1'b1;
          dir_we = 1'b1;
        end
      end

      PASS_FILL: begin
        evt.kind = EVT_FILL_DONE;
        evt.way = pass.way;
        evt.cores = pass.cores;
        next = way_entry;
        next.state = cl_state_e'(pass.grant);
        next.sharers = pass.cores;
        next.l1_excl = single_reader && (pass.grant == GRANT_E || pass.grant == GRANT_M);
        next.busy = 1'b0;
        if (pass.has_data) next.poison = pass.poison;
        dir_we = 1'b1;
        dir_way = pass.way;
        tag_we = 1'b1;
        lru_touch = 1'b1;
        lru_way = pass.way;
        data_en = pass.has_data;
        data_we = pass.has_data;
        data_way = pass.way;
      end

      PASS_FWD, PASS_FWDDONE: begin
        evt.kind = EVT_FWD_RESULT;
        evt.msg_type = pass.fwd_type;
        dir_we = hit && is_fwddone;
        fwd_dirty = (cur.state == CL_M) || (is_fwddone && l1_data);

        if (!is_fwddone && wbb_hit) begin
          evt.fwd_result = (pass.fwd_type == MSG_INV) ? FWDR_NOT_HELD : FWDR_WBB;
          evt.wbb = wbb_idx;
        end else if ((trk_hit && !trk_remote) || fwd_other) begin
          evt.fwd_result = FWDR_WAIT;
          evt.owner = (trk_hit && !trk_remote) ? trk_owner : trk_idx_t'(fwd_owner);
          evt.owner_is_fwd = !(trk_hit && !trk_remote);
        end else if (!hit) begin
          evt.fwd_result = FWDR_NOT_HELD;
        end else if (fwd_illegal) begin
          evt.fwd_result = FWDR_ILLEGAL;
        end else if (pass.fwd_type == MSG_FWDGETS && cur.l1_excl && cur.sharers != '0) begin
          evt.fwd_result = FWDR_RECALL;
          evt.snp_op = SNP_SHARED;
          evt.cores = cur.sharers;
        end else if (pass.fwd_type != MSG_FWDGETS && cur.sharers != '0) begin
          evt.fwd_result = FWDR_RECALL;
          evt.snp_op = SNP_INV;
          evt.cores = cur.sharers;
        end else begin
          evt.fwd_result = FWDR_DATA;
          evt.dirty = fwd_dirty;
          dir_we = 1'b1;
          if (pass.fwd_type == MSG_FWDGETS) begin
            next.state   = CL_S;
            next.l1_excl = 1'b0;
            if (is_fwddone && l1_data) next.poison = pass.poison;
          end else begin
            next.state   = CL_I;
            next.sharers = '0;
            next.l1_excl = 1'b0;
            next.poison  = 1'b0;
          end
          fwd_send = pass.fwd_type != MSG_INV;
          out_from_pass = is_fwddone && l1_data;
          data_we = out_from_pass && pass.fwd_type == MSG_FWDGETS;
          data_en = data_we || (fwd_send && !out_from_pass);
        end
        if (!fwd_send) fwd_dirty = 1'b0;
      end

      PASS_POISON: begin
        evt_valid = 1'b0;
        next = way_entry;
        next.poison = 1'b1;
        dir_we = way_tag_match && way_entry.state != CL_I;
        dir_way = pass.way;
      end

      default: begin
        evt_valid = 1'b0;
      end
    endcase

    dir_entry = next;
  end

endmodule
