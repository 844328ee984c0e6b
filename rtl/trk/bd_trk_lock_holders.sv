module bd_trk_lock_holders
  import bd_pkg::*;
  import bd_trk_pkg::*;
#(
    parameter int SERIAL_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CORES-1:0] alloc_valid,
    input core_req_t [NUM_CORES-1:0] alloc_req,
    // verilator lint_off UNUSEDSIGNAL
    // each entry is passed whole and only its lock fields are read here
    input trk_entry_t entries[NUM_TRK],
    // verilator lint_on UNUSEDSIGNAL
    output logic [TRK_W+SERIAL_W-1:0] request[NUM_TRK],
    output logic [TRK_W+SERIAL_W-1:0] record[NUM_TRK],
    output logic [NUM_TRK-1:0] clash,
    output logic [NUM_TRK-1:0] shared,
    output logic [NUM_TRK-1:0] record_shared
);

  // The request a hold belongs to: an entry and its count of requests, or for a merged
  // reader the owner's request. A release record keeps the request of the hold it took
  // over, which is the one before if the entry took a request in the record's first
  // cycle. A count that wraps lets holds 2**SERIAL_W requests of one entry apart pass
  // for one request.
  typedef logic [SERIAL_W-1:0] serial_t;
  typedef logic [TRK_W+SERIAL_W-1:0] request_t;

  logic [NUM_TRK-1:0] allocated;
  serial_t serial_q[NUM_TRK];
  request_t request_q[NUM_TRK];
  request_t previous_q[NUM_TRK];
  logic [NUM_TRK-1:0] allocated_q;
  request_t record_q[NUM_TRK];
  logic [NUM_TRK-1:0] record_seen_q;
  logic [NUM_TRK-1:0] merged_seen_q;

  always_comb begin
    allocated = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (alloc_valid[c]) allocated[{core_t'(c), alloc_req[c].id}] = 1'b1;
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      record[e] = record_q[e];
      if (entries[e].release_main && !record_seen_q[e])
        record[e] = allocated_q[e] ? previous_q[e] : request_q[e];
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      trk_idx_t owner;
      owner = entries[e].merge_owner;
      request[e] = request_q[e];
      if (entries[e].state == TRK_MERGED && !merged_seen_q[e]) begin
        // an owner that has acked already holds the line by its record
        if (holds_line(entries[owner].state) && entries[owner].addr == entries[e].addr)
          request[e] = request_q[owner];
        else request[e] = record[owner];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_TRK; e++) begin
      if (!rst_n) begin
        serial_q[e] <= '0;
        request_q[e] <= '0;
        previous_q[e] <= '0;
        allocated_q[e] <= 1'b0;
        record_q[e] <= '0;
        record_seen_q[e] <= 1'b0;
        merged_seen_q[e] <= 1'b0;
      end else begin
        record_q[e] <= record[e];
        record_seen_q[e] <= entries[e].release_main;
        request_q[e] <= request[e];
        merged_seen_q[e] <= entries[e].state == TRK_MERGED;
        allocated_q[e] <= allocated[e];
        previous_q[e] <= request[e];
        if (allocated[e]) begin
          serial_q[e]  <= serial_q[e] + 1'b1;
          request_q[e] <= {trk_idx_t'(e), serial_q[e] + 1'b1};
        end
      end
    end
  end

  // holds that clash with another request's, and holds shared by one fill
  logic [NUM_TRK-1:0] main_hold;
  logic [NUM_TRK-1:0] victim_lock;

  always_comb begin
    for (int e = 0; e < NUM_TRK; e++) begin
      main_hold[e]   = holds_line(entries[e].state);
      victim_lock[e] = holds_victim(entries[e].vstate, entries[e].release_victim);
    end
    for (int e = 0; e < NUM_TRK; e++) begin
      trk_entry_t own;
      own = entries[e];
      clash[e] = (main_hold[e] && own.release_main && own.rel_addr == own.addr) ||
          (victim_lock[e] && ((main_hold[e] && own.addr == own.victim_addr) ||
                              (own.release_main && own.rel_addr == own.victim_addr)));
      shared[e] = 1'b0;
      record_shared[e] = 1'b0;
      for (int f = 0; f < NUM_TRK; f++) begin
        trk_entry_t other;
        other = entries[f];
        if (f != e) begin
          if (victim_lock[e] && ((victim_lock[f] && other.victim_addr == own.victim_addr) ||
                                 (main_hold[f] && other.addr == own.victim_addr) ||
                                 (other.release_main && other.rel_addr == own.victim_addr)))
            clash[e] = 1'b1;
          if (main_hold[e] && main_hold[f] && other.addr == own.addr) begin
            if (request[e] != request[f]) clash[e] = 1'b1;
            else shared[e] = 1'b1;
          end
          if (main_hold[e] && other.release_main && other.rel_addr == own.addr) begin
            if (request[e] != record[f]) clash[e] = 1'b1;
            else record_shared[e] = 1'b1;
          end
          if (own.release_main && other.release_main && other.rel_addr == own.rel_addr &&
              record[e] != record[f])
            clash[e] = 1'b1;
        end
      end
    end
  end

endmodule
