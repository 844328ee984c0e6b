module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  localparam int NUM_WRITERS = NUM_BANKS + 1;
  localparam int CYCLES = 8000;

  typedef struct {
    int core;
    int slot;
    int age;
  } claim_t;

  typedef struct {
    rsp_line_t line;
    int slot;
  } queued_t;

  typedef enum int {
    S_FREE,
    S_RESERVED,
    S_WRITTEN
  } tb_slot_e;

  logic clk;
  logic rst_n;

  initial run_clock(clk);

  localparam int RAC = NUM_BANKS;

  bd_rsp_if rsp_wr[NUM_WRITERS] ();
  bd_snp_if snp_trk[NUM_CORES] ();
  bd_snp_if snp_fwd[NUM_CORES] ();

  // writer side
  logic [NUM_WRITERS-1:0] rsv_valid;
  core_t rsv_core[NUM_WRITERS];
  logic [NUM_WRITERS-1:0] rsv_grant;
  logic [NUM_CORES-1:0] full_seen[NUM_WRITERS];
  logic [RSP_SLOT_W-1:0] rsv_slot[NUM_WRITERS];
  logic [NUM_WRITERS-1:0] wr_valid;
  core_t wr_core[NUM_WRITERS];
  logic [RSP_SLOT_W-1:0] wr_slot[NUM_WRITERS];
  rsp_line_t wr_line[NUM_WRITERS];
  logic [NUM_WRITERS-1:0] cancel_valid;
  core_t cancel_core[NUM_WRITERS];
  logic [RSP_SLOT_W-1:0] cancel_slot[NUM_WRITERS];

  for (genvar w = 0; w < NUM_WRITERS; w++) begin : g_writer
    assign rsp_wr[w].rsv_valid = rsv_valid[w];
    assign rsp_wr[w].rsv_core = rsv_core[w];
    assign rsv_grant[w] = rsp_wr[w].rsv_grant;
    assign full_seen[w] = rsp_wr[w].rsp_full;
    assign rsv_slot[w] = rsp_wr[w].rsv_slot;
    assign rsp_wr[w].wr_valid = wr_valid[w];
    assign rsp_wr[w].wr_core = wr_core[w];
    assign rsp_wr[w].wr_slot = wr_slot[w];
    assign rsp_wr[w].wr_line = wr_line[w];
    assign rsp_wr[w].cancel_valid = cancel_valid[w];
    assign rsp_wr[w].cancel_core = cancel_core[w];
    assign rsp_wr[w].cancel_slot = cancel_slot[w];
  end

  // snoop sources: 0 tracker, 1 forward handler
  logic [1:0][NUM_CORES-1:0] snp_valid;
  logic [1:0][NUM_CORES-1:0] snp_ready;
  snoop_t snp_data[2][NUM_CORES];

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_snp
    assign snp_trk[c].valid = snp_valid[0][c];
    assign snp_trk[c].snp   = snp_data[0][c];
    assign snp_ready[0][c]  = snp_trk[c].ready;
    assign snp_fwd[c].valid = snp_valid[1][c];
    assign snp_fwd[c].snp   = snp_data[1][c];
    assign snp_ready[1][c]  = snp_fwd[c].ready;
  end

  logic [NUM_CORES-1:0] core_rsp_valid;
  logic [NUM_CORES-1:0] core_rsp_ready;
  logic [NUM_CORES-1:0][2:0] core_rsp_op;
  logic [NUM_CORES-1:0][TXN_ID_W-1:0] core_rsp_id;
  logic [NUM_CORES-1:0][PA_W-1:0] core_rsp_addr;
  logic [NUM_CORES-1:0] core_rsp_beat;
  logic [NUM_CORES-1:0][BEAT_W-1:0] core_rsp_data;
  logic [NUM_CORES-1:0] core_rsp_poison;
  logic [NUM_CORES-1:0] core_snp_valid;
  logic [NUM_CORES-1:0] core_snp_ready;
  logic [NUM_CORES-1:0] core_snp_op;
  logic [NUM_CORES-1:0][PA_W-1:0] core_snp_addr;
  logic [NUM_CORES-1:0][SNP_TAG_W-1:0] core_snp_tag;

  bd_core_egress dut (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_wr(rsp_wr),
      .snp_trk(snp_trk),
      .snp_fwd(snp_fwd),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_op(core_rsp_op),
      .core_rsp_id(core_rsp_id),
      .core_rsp_addr(core_rsp_addr),
      .core_rsp_beat(core_rsp_beat),
      .core_rsp_data(core_rsp_data),
      .core_rsp_poison(core_rsp_poison),
      .core_snp_valid(core_snp_valid),
      .core_snp_ready(core_snp_ready),
      .core_snp_op(core_snp_op),
      .core_snp_addr(core_snp_addr),
      .core_snp_tag(core_snp_tag)
  );

  // reference state
  tb_slot_e slot_state[NUM_CORES][RSP_LINES];
  queued_t line_q[NUM_CORES][$];
  claim_t claims[NUM_WRITERS][$];
  snoop_t snp_expect[2][NUM_CORES][$];
  logic [NUM_CORES-1:0] mid_line;
  int lines_out;
  int beats_out;
  int grants;
  int refusals;
  int cancels;
  int snoops_out;
  int full_refusals;
  int five_way;
  int rotated;
  int same_cycle;
  int direct_beats;
  int mode;
  // bank grants decided in one cycle and seen by the banks in the next
  logic [NUM_BANKS-1:0] bank_grant_due;
  int bank_slot_due[NUM_BANKS];
  int turn[NUM_CORES];
  core_t rsv_core_due[NUM_BANKS];
  logic traffic_on;
  int hot_core;

  function automatic rsp_line_t random_line();
    rsp_line_t l;
    int r;
    r = $urandom_range(0, 4);
    l.op = core_rsp_op_e'(r);
    l.id = txn_id_t'($urandom());
    l.addr = 40'({$urandom(), $urandom()});
    l.poison = 2'($urandom_range(0, 3) == 0 ? $urandom() : 0);
    for (int i = 0; i < LINE_W / 32; i++) l.data[i*32+:32] = $urandom();
    return l;
  endfunction

  function automatic snoop_t random_snoop(input int src, input int core);
    snoop_t s;
    s.core = core_t'(core);
    s.op = core_snp_op_e'($urandom_range(0, 1));
    s.addr = 40'({$urandom(), $urandom()});
    s.tag = snp_tag_t'($urandom());
    s.tag[SNP_TAG_FWD_BIT] = src[0];
    return s;
  endfunction

  function automatic int free_slots(input int core);
    int n = 0;
    for (int s = 0; s < RSP_LINES; s++) if (slot_state[core][s] == S_FREE) n++;
    return n;
  endfunction

  task automatic cycle();
    int free_left[NUM_CORES];
    int free_start[NUM_CORES];
    logic [NUM_CORES-1:0][RSP_LINES-1:0] taken;
    logic [NUM_CORES-1:0][RSP_LINES-1:0] release_slot;
    logic [1:0][NUM_CORES-1:0] snp_took;
    int reqs_core[NUM_CORES];

    @(negedge clk);

    // the RAC is served from the free slots in the same cycle, the banks
    // after it in rotating order per core, and see their grants a cycle later
    for (int c = 0; c < NUM_CORES; c++) begin
      free_left[c]  = free_slots(c);
      free_start[c] = free_left[c];
      reqs_core[c]  = 0;
      for (int w = 0; w < NUM_WRITERS; w++)
      if (full_seen[w][c] !== (free_start[c] == 0))
        fail($sformatf("writer %0d sees core %0d full %b with %0d slots free", w, c, full_seen[w][c], free_start[c]));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rsv_grant[b] !== bank_grant_due[b] ||
          (bank_grant_due[b] && int'(rsv_slot[b]) != bank_slot_due[b]))
        fail($sformatf("bank %0d: grant %b slot %0d, expected %b slot %0d", b, rsv_grant[b], rsv_slot[b], bank_grant_due[b], bank_slot_due[b]));
      if (bank_grant_due[b]) claims[b].push_back('{int'(rsv_core_due[b]), bank_slot_due[b], 0});
    end
    taken = '0;
    release_slot = '0;
    if (rsv_valid[RAC]) begin
      int c;
      c = int'(rsv_core[RAC]);
      reqs_core[c]++;
      if (rsv_grant[RAC] !== (free_left[c] > 0))
        fail($sformatf("RAC core %0d: grant %b with %0d slots free", c, rsv_grant[RAC], free_left[c]));
      if (rsv_grant[RAC]) begin
        int s;
        s = int'(rsv_slot[RAC]);
        if (slot_state[c][s] != S_FREE) fail($sformatf("RAC given slot %0d of core %0d, not free", s, c));
        taken[c][s] = 1'b1;
        free_left[c]--;
        slot_state[c][s] = S_RESERVED;
        if (wr_valid[RAC] && int'(wr_core[RAC]) == c && int'(wr_slot[RAC]) == s) same_cycle++;
        else claims[RAC].push_back('{c, s, 0});
        grants++;
      end else begin
        refusals++;
        if (free_start[c] == 0) full_refusals++;
      end
    end else if (rsv_grant[RAC]) begin
      fail("RAC granted without asking");
    end
    bank_grant_due = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      int served;
      int last;
      served = 0;
      last   = -1;
      for (int k = 0; k < NUM_BANKS; k++) begin
        int b;
        b = (turn[c] + k) % NUM_BANKS;
        if (rsv_valid[b] && int'(rsv_core[b]) == c) begin
          reqs_core[c]++;
          if (free_left[c] > 0) begin
            // lowest free slot left after the writers served before
            for (int s = RSP_LINES - 1; s >= 0; s--)
            if (slot_state[c][s] == S_FREE && !taken[c][s]) bank_slot_due[b] = s;
            taken[c][bank_slot_due[b]] = 1'b1;
            slot_state[c][bank_slot_due[b]] = S_RESERVED;
            free_left[c]--;
            bank_grant_due[b] = 1'b1;
            rsv_core_due[b]   = rsv_core[b];
            grants++;
            served++;
            if (k != 0) rotated++;
            last = b;
          end else begin
            refusals++;
            if (free_start[c] == 0) full_refusals++;
          end
        end
      end
      if (last >= 0) turn[c] = (last + 1) % NUM_BANKS;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (reqs_core[c] == NUM_WRITERS) five_way++;
    end

    // writes and cancels, the RAC's line first
    for (int k = 0; k < NUM_WRITERS; k++) begin
      int w;
      w = (k == 0) ? RAC : k - 1;
      if (wr_valid[w] && w == RAC && line_q[wr_core[w]].size() == 0 &&
          wr_line[w].op inside {RSP_DATAS, RSP_DATAE, RSP_DATAM}) begin
        if (!core_rsp_valid[wr_core[w]] || core_rsp_beat[wr_core[w]])
          fail($sformatf("core %0d: RAC data line to an empty buffer not on the port", wr_core[w]));
        direct_beats++;
      end
      if (wr_valid[w]) begin
        line_q[wr_core[w]].push_back('{wr_line[w], int'(wr_slot[w])});
        slot_state[wr_core[w]][wr_slot[w]] = S_WRITTEN;
      end
      if (cancel_valid[w]) begin
        release_slot[cancel_core[w]][cancel_slot[w]] = 1'b1;
        cancels++;
      end
    end

    // responses, oldest line first, beats back to back
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_rsp_valid[c] && core_rsp_ready[c]) begin
        rsp_line_t exp;
        logic two;
        int b;
        if (line_q[c].size() == 0) fail($sformatf("core %0d response with nothing written", c));
        exp = line_q[c][0].line;
        two = exp.op inside {RSP_DATAS, RSP_DATAE, RSP_DATAM};
        b   = mid_line[c] ? 1 : 0;
        if (core_rsp_op[c] !== 3'(exp.op) || core_rsp_id[c] !== exp.id ||
            core_rsp_addr[c] !== {exp.addr, 6'b0} || core_rsp_beat[c] !== 1'(b) ||
            core_rsp_poison[c] !== exp.poison[b] ||
            (two && core_rsp_data[c] !== exp.data[b*BEAT_W+:BEAT_W]))
          fail($sformatf("core %0d beat %0d: got op %0d id %0d addr %h beat %b, expected %p", c, b, core_rsp_op[c], core_rsp_id[c], core_rsp_addr[c], core_rsp_beat[c], exp));
        beats_out++;
        if (two && !mid_line[c]) begin
          mid_line[c] = 1'b1;
        end else begin
          // the slot is free again from the next cycle
          mid_line[c] = 1'b0;
          release_slot[c][line_q[c][0].slot] = 1'b1;
          void'(line_q[c].pop_front());
          lines_out++;
        end
      end else if (mid_line[c] && !core_rsp_valid[c]) begin
        fail($sformatf("core %0d dropped valid between beats", c));
      end
    end

    // snoops, per source in order
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int src = 0; src < 2; src++) begin
        snp_took[src][c] = snp_valid[src][c] && snp_ready[src][c];
        if (snp_took[src][c]) snp_expect[src][c].push_back(snp_data[src][c]);
      end
      if (snp_ready[0][c] && snp_ready[1][c]) fail("both snoop sources taken at once");
      if (core_snp_valid[c] && core_snp_ready[c]) begin
        snoop_t exp;
        int src;
        src = int'(core_snp_tag[c][SNP_TAG_FWD_BIT]);
        if (snp_expect[src][c].size() == 0) fail($sformatf("core %0d snoop nobody sent", c));
        exp = snp_expect[src][c].pop_front();
        if (core_snp_op[c] !== exp.op || core_snp_addr[c] !== {exp.addr, 6'b0} ||
            core_snp_tag[c] !== exp.tag)
          fail($sformatf("core %0d snoop %h/%h, expected %p", c, core_snp_addr[c], core_snp_tag[c], exp));
        snoops_out++;
      end
    end

    @(posedge clk);
    #1;
    update_slots(release_slot);
    drive_writers();
    drive_snoops(snp_took);
    drive_cores();
  endtask

  task automatic update_slots(input logic [NUM_CORES-1:0][RSP_LINES-1:0] release_slot);
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int s = 0; s < RSP_LINES; s++) if (release_slot[c][s]) slot_state[c][s] = S_FREE;
    end
    for (int w = 0; w < NUM_WRITERS; w++) begin
      for (int i = 0; i < claims[w].size(); i++) claims[w][i].age++;
    end
  endtask

  task automatic drive_writers();
    for (int w = 0; w < NUM_WRITERS; w++) begin
      rsv_valid[w] = 1'b0;
      wr_valid[w] = 1'b0;
      cancel_valid[w] = 1'b0;
      if (!traffic_on || !rst_n) continue;
      // write or give back the oldest claim after a short while
      if (claims[w].size() != 0 && claims[w][0].age >= $urandom_range(1, 6)) begin
        claim_t cl;
        cl = claims[w].pop_front();
        if ($urandom_range(0, 9) == 0 || mode == 3) begin
          cancel_valid[w] = 1'b1;
          cancel_core[w]  = core_t'(cl.core);
          cancel_slot[w]  = RSP_SLOT_W'(cl.slot);
        end else begin
          wr_valid[w] = 1'b1;
          wr_core[w]  = core_t'(cl.core);
          wr_slot[w]  = RSP_SLOT_W'(cl.slot);
          wr_line[w]  = random_line();
        end
      end
      if (claims[w].size() < 6 && $urandom_range(0, 2) != 0) begin
        rsv_valid[w] = 1'b1;
        case (mode)
          1: rsv_core[w] = core_t'(hot_core);
          default: rsv_core[w] = core_t'($urandom_range(0, NUM_CORES - 1));
        endcase
        // the RAC may write the slot it is granted in the same cycle
        if (w == RAC && !wr_valid[w] && !cancel_valid[w] && $urandom_range(0, 1) == 0) begin
          for (int s = RSP_LINES - 1; s >= 0; s--) begin
            if (slot_state[rsv_core[w]][s] == S_FREE) begin
              wr_valid[w] = 1'b1;
              wr_core[w]  = rsv_core[w];
              wr_slot[w]  = RSP_SLOT_W'(s);
            end
          end
          wr_line[w] = random_line();
        end
      end
    end
  endtask

  task automatic drive_snoops(input logic [1:0][NUM_CORES-1:0] took);
    for (int src = 0; src < 2; src++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        if (took[src][c]) snp_valid[src][c] = 1'b0;
        if (!snp_valid[src][c] && traffic_on && rst_n && $urandom_range(0, 3) == 0) begin
          snp_data[src][c]  = random_snoop(src, c);
          snp_valid[src][c] = 1'b1;
        end
      end
    end
  endtask

  task automatic drive_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      case (mode)
        0: core_rsp_ready[c] = 1'b1;
        1: core_rsp_ready[c] = ($urandom_range(0, 7) == 0);
        2: core_rsp_ready[c] = (c < 4) ? 1'b0 : 1'($urandom_range(0, 1));
        default: core_rsp_ready[c] = 1'($urandom_range(0, 1));
      endcase
      core_snp_ready[c] = (mode == 2) ? 1'b0 : 1'($urandom_range(0, 1));
    end
  endtask

  task automatic do_reset(input int cycles);
    rst_n = 1'b0;
    rsv_valid = '0;
    wr_valid = '0;
    cancel_valid = '0;
    snp_valid = '0;
    mid_line = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      line_q[c].delete();
      for (int s = 0; s < RSP_LINES; s++) slot_state[c][s] = S_FREE;
      for (int src = 0; src < 2; src++) snp_expect[src][c].delete();
    end
    for (int w = 0; w < NUM_WRITERS; w++) claims[w].delete();
    bank_grant_due = '0;
    for (int c = 0; c < NUM_CORES; c++) turn[c] = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // five writers on one core in one cycle: the RAC and the first three banks
  // get the four slots, the banks a cycle later
  task automatic five_writers(input int core);
    for (int w = 0; w < NUM_WRITERS; w++) begin
      rsv_valid[w] = 1'b1;
      rsv_core[w] = core_t'(core);
      wr_valid[w] = 1'b0;
      cancel_valid[w] = 1'b0;
    end
    @(negedge clk);
    if (rsv_grant[RAC] !== 1'b1) fail("five-way: RAC not granted in its cycle");
    if (rsv_grant[NUM_BANKS-1:0] !== '0) fail("five-way: bank granted in the asking cycle");
    @(posedge clk);
    #1;
    rsv_valid = '0;
    @(negedge clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rsv_grant[b] !== (b < RSP_LINES - 1))
        fail($sformatf("five-way: bank %0d grant %b", b, rsv_grant[b]));
    end
    if (full_seen[0][core] !== 1'b1) fail("five-way: core not full");
  endtask

  // a data line the RAC writes to an idle buffer is on the port in its write cycle
  task automatic latency_check();
    rsp_line_t l;
    logic [RSP_SLOT_W-1:0] slot;
    l = random_line();
    l.op = RSP_DATAE;
    rsv_valid = '0;
    rsv_valid[RAC] = 1'b1;
    rsv_core[RAC] = 3'd6;
    @(negedge clk);
    if (!rsv_grant[RAC]) fail("no grant on an idle buffer");
    slot = rsv_slot[RAC];
    @(posedge clk);
    #1;
    rsv_valid = '0;
    wr_valid[RAC] = 1'b1;
    wr_core[RAC] = 3'd6;
    wr_slot[RAC] = slot;
    wr_line[RAC] = l;
    @(negedge clk);
    if (!core_rsp_valid[6] || core_rsp_id[6] !== l.id || core_rsp_beat[6] !== 1'b0 ||
        core_rsp_data[6] !== l.data[BEAT_W-1:0])
      fail("beat 0 not on the port in the write cycle");
    @(posedge clk);
    #1;
    wr_valid = '0;
    @(negedge clk);
    if (!core_rsp_valid[6] || core_rsp_id[6] !== l.id || core_rsp_beat[6] !== 1'b1 ||
        core_rsp_data[6] !== l.data[LINE_W-1:BEAT_W])
      fail("beat 1 not on the port in the cycle after the write");
  endtask

  initial begin
    lines_out = 0;
    beats_out = 0;
    grants = 0;
    refusals = 0;
    cancels = 0;
    snoops_out = 0;
    full_refusals = 0;
    five_way = 0;
    rotated = 0;
    same_cycle = 0;
    direct_beats = 0;
    mode = 0;
    hot_core = 0;
    traffic_on = 1'b0;
    core_rsp_ready = '1;
    core_snp_ready = '1;
    for (int w = 0; w < NUM_WRITERS; w++) begin
      rsv_core[w] = '0;
      wr_core[w] = '0;
      wr_slot[w] = '0;
      wr_line[w] = '0;
      cancel_core[w] = '0;
      cancel_slot[w] = '0;
    end
    for (int src = 0; src < 2; src++) for (int c = 0; c < NUM_CORES; c++) snp_data[src][c] = '0;
    do_reset(4);

    // directed: first cycle after reset, five writers on core 3
    five_writers(3);
    do_reset(2);
    latency_check();
    do_reset(2);

    traffic_on = 1'b1;
    for (int i = 0; i < CYCLES; i++) begin
      mode = (i / 500) % 4;
      if (i % 500 == 0) hot_core = $urandom_range(0, NUM_CORES - 1);
      cycle();
      if (i == CYCLES / 2) do_reset(3);
    end

    traffic_on = 1'b0;
    mode = 0;
    repeat (100) cycle();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (line_q[c].size() != 0) fail($sformatf("core %0d: %0d lines never left", c, line_q[c].size()));
      for (int src = 0; src < 2; src++)
      if (snp_expect[src][c].size() != 0) fail($sformatf("core %0d snoops stuck", c));
    end
    if (dut.u_core_egress_chk.bank_slot_hits == 0 || dut.u_core_egress_chk.rac_slot_hits == 0 ||
        dut.u_core_egress_chk.full_asked_hits == 0)
      fail($sformatf("checker cover not reached: %0d %0d %0d", dut.u_core_egress_chk.bank_slot_hits, dut.u_core_egress_chk.rac_slot_hits, dut.u_core_egress_chk.full_asked_hits));
    if (full_refusals == 0 || cancels == 0 || five_way == 0 || rotated == 0 || same_cycle == 0 ||
        direct_beats == 0)
      fail($sformatf("corner not reached: full %0d cancels %0d five-way %0d rotated %0d same cycle %0d direct %0d", full_refusals, cancels, five_way, rotated, same_cycle, direct_beats));
    finish("io_core_egress", $sformatf(
           "%0d lines, %0d beats, %0d grants, %0d refusals, %0d cancels, %0d snoops, covers %0d %0d %0d",
           lines_out, beats_out, grants, refusals, cancels, snoops_out,
           dut.u_core_egress_chk.bank_slot_hits, dut.u_core_egress_chk.rac_slot_hits,
           dut.u_core_egress_chk.full_asked_hits));
  end

endmodule
