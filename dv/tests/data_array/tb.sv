module tb;
  import bd_pkg::*;
  import bd_unit_pkg::*;

  // storage layout: 4,096 rows of 582 bits on two rows of 2048x39 macros in
  // the full build, 1,024 rows on four rows of 256x256 in the reduced one
  localparam int ROW_W = LINE_ECC_W + 2 * 3;
`ifdef BD_REDUCED
  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 256;
  localparam int TILE_ROWS = 4;
  localparam int TILE_COLS = 3;
`else
  localparam int TILE_DEPTH = 2048;
  localparam int TILE_WIDTH = 39;
  localparam int TILE_ROWS = 2;
  localparam int TILE_COLS = 15;
`endif
  localparam int NUM_LINES = 1 << LINE_INDEX_W;
  localparam int RANDOM_OPS = 3000;
  localparam int POOL = 40;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_write;
  logic [LINE_INDEX_W-1:0] req_index;
  line_t req_data;
  logic [BEATS-1:0] req_poison;
  logic rsp_valid;
  line_t rsp_data;
  logic [BEATS-1:0] rsp_poison;
  logic rsp_corrected;
  logic rsp_uncorrected;
  logic [WORDS_PER_LINE-1:0] rsp_corrected_words;
  logic [WORDS_PER_LINE-1:0] rsp_uncorrected_words;

  bd_cfg_if cfg ();

  line_t model_data[int];
  logic [BEATS-1:0] model_poison[int];
  logic [LINE_INDEX_W-1:0] pool[POOL];
  int reads_checked;

  // backdoor bit flip into the macro models
  int flip_count;
  int flip_index;
  int flip_bit;

  bd_data_array u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.user),
      .req_valid(req_valid),
      .req_write(req_write),
      .req_index(req_index),
      .req_data(req_data),
      .req_poison(req_poison),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data),
      .rsp_poison(rsp_poison),
      .rsp_corrected(rsp_corrected),
      .rsp_uncorrected(rsp_uncorrected),
      .rsp_corrected_words(rsp_corrected_words),
      .rsp_uncorrected_words(rsp_uncorrected_words)
  );

  for (genvar r = 0; r < TILE_ROWS; r++) begin : g_flip_row
    for (genvar c = 0; c < TILE_COLS; c++) begin : g_flip_col
      always @(flip_count) begin
        if (flip_index / TILE_DEPTH == r && flip_bit / TILE_WIDTH == c) begin
          u_dut.u_ram.g_tiles.g_row[r].g_col[c].g_m.u_macro.mem[flip_index%TILE_DEPTH][flip_bit%TILE_WIDTH] =
              !u_dut.u_ram.g_tiles.g_row[r].g_col[c].g_m.u_macro.mem[flip_index%TILE_DEPTH][flip_bit%TILE_WIDTH];
        end
      end
    end
  end

  initial run_clock(clk);

  assign cfg.cluster_id = '0;
  assign cfg.epoch = '0;
  assign cfg.backoff_base = '0;
  assign cfg.esc_threshold = '0;

  function automatic line_t random_line();
    line_t value;
    for (int b = 0; b < LINE_W; b += 32) value = LINE_W'({value, $urandom()});
    return value;
  endfunction

  task automatic flip_stored(input int index, input int bit_index);
    flip_index = index;
    flip_bit   = bit_index;
    flip_count++;
    #0;
  endtask

  task automatic idle();
    @(negedge clk);
    req_valid = 1'b0;
    req_write = 1'b0;
  endtask

  task automatic write_line(input int index, input line_t data, input logic [BEATS-1:0] poison);
    @(negedge clk);
    req_valid = 1'b1;
    req_write = 1'b1;
    req_index = LINE_INDEX_W'(index);
    req_data = data;
    req_poison = poison;
    model_data[index] = data;
    model_poison[index] = poison;
  endtask

  // read a line and compare against what the test expects of it
  task automatic read_expect(input int index, input logic [WORDS_PER_LINE-1:0] corrected,
                             input logic [WORDS_PER_LINE-1:0] uncorrected);
    logic [BEATS-1:0] poison;
    @(negedge clk);
    req_valid = 1'b1;
    req_write = 1'b0;
    req_index = LINE_INDEX_W'(index);
    req_data  = random_line();
    @(negedge clk);
    req_valid = 1'b0;
    reads_checked++;
    poison = model_poison[index];
    if (|uncorrected[3:0]) poison[0] = 1'b1;
    if (|uncorrected[7:4]) poison[1] = 1'b1;
    if (rsp_valid !== 1'b1) fail($sformatf("no response for line %0d", index));
    if (rsp_corrected_words !== corrected || rsp_uncorrected_words !== uncorrected)
      fail($sformatf(
           "line %0d flags %b %b, expected %b %b",
           index,
           rsp_corrected_words,
           rsp_uncorrected_words,
           corrected,
           uncorrected
           ));
    if (rsp_corrected !== (|corrected) || rsp_uncorrected !== (|uncorrected))
      fail($sformatf("line %0d summary flags %b %b", index, rsp_corrected, rsp_uncorrected));
    if (rsp_poison !== poison)
      fail($sformatf("line %0d poison %b, expected %b", index, rsp_poison, poison));
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (!uncorrected[w] && rsp_data[w*WORD_W+:WORD_W] !== model_data[index][w*WORD_W+:WORD_W])
        fail($sformatf(
             "line %0d word %0d read %h, model %h",
             index,
             w,
             rsp_data[w*WORD_W+:WORD_W],
             model_data[index][w*WORD_W+:WORD_W]
             ));
    end
  endtask

  // the request is dropped while arming, because a write still held from the
  // last task would be repeated and take the injection
  task automatic arm_inject(input logic [1:0] bits);
    @(negedge clk);
    req_valid = 1'b0;
    req_write = 1'b0;
    cfg.ecc_inject_valid = 1'b1;
    cfg.ecc_inject_bits = bits;
    @(negedge clk);
    cfg.ecc_inject_valid = 1'b0;
    cfg.ecc_inject_bits  = '0;
  endtask

  // a clean write issued in the cycle of the arming pulse and held for cycles
  task automatic arm_while_writing(input int index, input logic [1:0] bits, input int cycles);
    @(negedge clk);
    cfg.ecc_inject_valid = 1'b1;
    cfg.ecc_inject_bits = bits;
    req_valid = 1'b1;
    req_write = 1'b1;
    req_index = LINE_INDEX_W'(index);
    req_data = random_line();
    req_poison = '0;
    model_data[index] = req_data;
    model_poison[index] = '0;
    @(negedge clk);
    cfg.ecc_inject_valid = 1'b0;
    cfg.ecc_inject_bits  = '0;
    repeat (cycles - 1) @(negedge clk);
    req_valid = 1'b0;
  endtask

  initial begin
    reads_checked = 0;
    flip_count = 0;
    rst_n = 1'b0;
    req_valid = 1'b0;
    req_write = 1'b0;
    req_index = '0;
    req_data = '0;
    req_poison = '0;
    cfg.ecc_inject_valid = 1'b0;
    cfg.ecc_inject_bits = '0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;

    // ends, tile boundary and distinct random lines
    pool[0] = '0;
    pool[1] = LINE_INDEX_W'(NUM_LINES - 1);
    pool[2] = LINE_INDEX_W'(TILE_DEPTH - 1);
    pool[3] = LINE_INDEX_W'(TILE_DEPTH % NUM_LINES);
    for (int p = 4; p < POOL; p++) begin
      logic taken;
      do begin
        pool[p] = LINE_INDEX_W'($urandom_range(NUM_LINES - 1));
        taken   = 1'b0;
        for (int q = 0; q < p; q++) if (pool[q] == pool[p]) taken = 1'b1;
      end while (taken);
    end
    for (int p = 0; p < POOL; p++) write_line(int'(pool[p]), random_line(), BEATS'($urandom()));

    // random traffic, back to back
    for (int n = 0; n < RANDOM_OPS; n++) begin
      int index;
      index = int'(pool[$urandom_range(POOL-1)]);
      case ($urandom_range(
          3
      ))
        0: write_line(index, random_line(), BEATS'($urandom()));
        1: idle();
        default: read_expect(index, '0, '0);
      endcase
    end

    // injected single flips in word 0, armed right after a write
    write_line(int'(pool[4]), random_line(), 2'b00);
    arm_inject(2'b01);
    write_line(int'(pool[5]), random_line(), 2'b00);
    write_line(int'(pool[6]), random_line(), 2'b00);
    read_expect(int'(pool[5]), 8'h01, 8'h00);
    read_expect(int'(pool[6]), 8'h00, 8'h00);
    arm_inject(2'b10);
    idle();
    idle();
    write_line(int'(pool[7]), random_line(), 2'b10);
    read_expect(int'(pool[7]), 8'h01, 8'h00);

    // injected double flip poisons beat 0
    arm_inject(2'b11);
    write_line(int'(pool[8]), random_line(), 2'b00);
    read_expect(int'(pool[8]), 8'h00, 8'h01);

    // arming and writing in one cycle: the write is clean and the next one flips
    arm_while_writing(int'(pool[9]), 2'b01, 1);
    write_line(int'(pool[10]), random_line(), 2'b00);
    read_expect(int'(pool[9]), 8'h00, 8'h00);
    read_expect(int'(pool[10]), 8'h01, 8'h00);
    read_expect(int'(pool[4]), 8'h00, 8'h00);

    // a write held through the pulse and the next cycle is flipped the second time
    arm_while_writing(int'(pool[31]), 2'b10, 2);
    read_expect(int'(pool[31]), 8'h01, 8'h00);

    // stored flips in every word, singles and doubles
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      int index;
      int first;
      int second;
      index = int'(pool[11+w]);
      write_line(index, random_line(), 2'b00);
      idle();
      first = w * CODEWORD_W + $urandom_range(CODEWORD_W - 1);
      flip_stored(index, first);
      read_expect(index, WORDS_PER_LINE'(1) << w, '0);
      second = w * CODEWORD_W + $urandom_range(CODEWORD_W - 1);
      if (second == first) second = (second == w * CODEWORD_W) ? second + 1 : second - 1;
      flip_stored(index, second);
      read_expect(index, '0, WORDS_PER_LINE'(1) << w);
    end

    // one bad copy of a poison bit is outvoted
    for (int b = 0; b < BEATS; b++) begin
      for (int copy = 0; copy < 3; copy++) begin
        int index;
        index = int'(pool[20+3*b+copy]);
        write_line(index, random_line(), BEATS'(1) << b);
        idle();
        flip_stored(index, LINE_ECC_W + 3 * b + copy);
        read_expect(index, '0, '0);
        write_line(index, random_line(), 2'b00);
        idle();
        flip_stored(index, LINE_ECC_W + 3 * b + copy);
        read_expect(index, '0, '0);
      end
    end

    // a cache reset drops an armed injection and keeps the array
    arm_inject(2'b11);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    if (rsp_valid !== 1'b0) fail("response valid after reset");
    req_valid = 1'b1;
    req_write = 1'b0;
    req_index = pool[0];
    @(negedge clk);
    req_valid = 1'b0;
    if (rsp_valid !== 1'b1 || rsp_data !== model_data[int'(pool[0])] ||
        rsp_poison !== model_poison[int'(pool[0])])
      fail("read in the first cycle after reset");
    write_line(int'(pool[30]), random_line(), 2'b00);
    read_expect(int'(pool[30]), '0, '0);

    idle();
    if (reads_checked <= RANDOM_OPS / 4) fail($sformatf("only %0d reads checked", reads_checked));
    finish("data_array", $sformatf("%0d reads checked", reads_checked));
  end

endmodule
