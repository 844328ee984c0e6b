module tb;
  import bd_pkg::*;

  localparam int MESSAGE_MAX = 1024;
  localparam int DAT_BITS = FAB_HDR_W + LINE_W + 1;
  localparam int RANDOM_MESSAGES = 2000;
  // CRC-32/MPEG-2 check value of the ASCII string "123456789"
  localparam logic [CRC_W-1:0] CHECK_VALUE = 32'h0376_E6E7;

  import "DPI-C" function int unsigned ref_crc32(
    input bit [MESSAGE_MAX-1:0] message,
    input int count
  );

  int errors;
  int checks;

  task automatic expect_equal(input string what, input logic [CRC_W-1:0] got,
                              input logic [CRC_W-1:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 10) $display("FAIL: %s: got %h, expected %h", what, got, want);
    end
  endtask

  task automatic check_hdr(input string what, input fab_hdr_t hdr);
    bit [MESSAGE_MAX-1:0] message;
    message = MESSAGE_MAX'(hdr);
    expect_equal(what, crc_hdr(hdr), ref_crc32(message, FAB_HDR_W));
  endtask

  task automatic check_dat(input string what, input fab_hdr_t hdr, input line_t data,
                           input logic poison);
    bit [MESSAGE_MAX-1:0] message;
    message = MESSAGE_MAX'({hdr, data, poison});
    expect_equal(what, crc_dat(hdr, data, poison), ref_crc32(message, DAT_BITS));
  endtask

  function automatic logic [DAT_BITS-1:0] random_bits();
    logic [DAT_BITS-1:0] bits;
    for (int i = 0; i < DAT_BITS; i += 32) bits = {bits, 32'($urandom())};
    return bits;
  endfunction

  initial begin
    logic [DAT_BITS-1:0] bits;
    bit [MESSAGE_MAX-1:0] message;
    errors  = 0;
    checks  = 0;

    // the reference against the published check value
    message = MESSAGE_MAX'("123456789");
    expect_equal("reference check value", ref_crc32(message, 72), CHECK_VALUE);

    // all zero, all one
    check_hdr("header zero", '0);
    check_hdr("header ones", '1);
    check_dat("data zero", '0, '0, 1'b0);
    check_dat("data ones", '1, '1, 1'b1);

    // every single bit, which covers each column of the tables
    for (int i = 0; i < FAB_HDR_W; i++)
    check_hdr($sformatf("header bit %0d", i), fab_hdr_t'(1) << i);
    for (int i = 0; i < DAT_BITS; i++) begin
      bits = DAT_BITS'(1) << i;
      check_dat($sformatf("data bit %0d", i), bits[DAT_BITS-1-:FAB_HDR_W], bits[LINE_W:1], bits[0]);
    end

    // random messages
    for (int n = 0; n < RANDOM_MESSAGES; n++) begin
      bits = random_bits();
      check_hdr($sformatf("random header %0d", n), bits[DAT_BITS-1-:FAB_HDR_W]);
      check_dat($sformatf("random message %0d", n), bits[DAT_BITS-1-:FAB_HDR_W], bits[LINE_W:1],
                bits[0]);
    end

    if (errors == 0) begin
      $display("PASS: crc, %0d checks", checks);
      $finish;
    end else begin
      $display("FAIL: crc, %0d of %0d checks failed", errors, checks);
      $fatal(1, "crc test failed");
    end
  end

endmodule
