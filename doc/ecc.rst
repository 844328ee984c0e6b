Data arrays and ECC
===================

Each bank keeps its line data in one single-port array of
``NUM_SETS * NUM_WAYS`` rows (4,096 in the full build, 1,024 in the reduced
build), indexed by ``{set, way}``. A row holds a whole line as eight 72-bit
SECDED codewords and two poison bits, each kept three times, so one access
reads or writes a line. Every 64-bit word is protected on its own, and a
single error in any word is corrected on the way out.

SECDED code
-----------

The code is a (72,64) Hsiao code. Codeword bits 63:0 carry the data word
unchanged and bits 71:64 carry the check bits, with check bit *r* in
codeword bit 64 + *r*. Check bit *r* is the even parity of the data bits whose
column of the H matrix has bit *r* set. The check-bit columns form the
identity.

The 64 data columns are every odd-weight 8-bit column that can be spread
evenly over the rows:

* data bits 0 to 55 take the 56 columns of weight 3, in rising numeric order
  (0x07, 0x0B, 0x0D, 0x0E, 0x13, and so on up to 0xE0)
* data bits 56 to 63 take the eight rotations of 0x1F, data bit 56 + *k*
  taking 0x1F rotated left by *k* bits (0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3,
  0xC7, 0x8F)

Every row then has 26 ones, so each check bit is the parity of 26 data bits
and the encoder is five levels of 2-input XOR. The rows as data-bit masks
are:

.. list-table::
   :header-rows: 1
   :widths: 20 40

   * - Check bit
     - Data bits (mask)
   * - 0
     - 0xF104_2258_44B1_2CB7
   * - 1
     - 0xE308_44A8_8952_555B
   * - 2
     - 0xC710_8931_1264_9A6D
   * - 3
     - 0x8F21_11C2_2388_E38E
   * - 4
     - 0x1F42_1E04_3C0F_03F0
   * - 5
     - 0x3E83_E007_C00F_FC00
   * - 6
     - 0x7CFC_0007_FFF0_0000
   * - 7
     - 0xF8FF_FFF8_0000_0000

Decoding
~~~~~~~~

The syndrome is the recomputed check bits XOR the stored ones. The decoder
(``bd_secded_dec``) reports:

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - Syndrome
     - Result
   * - zero
     - no error, data passed through
   * - equal to a data column
     - single error, that data bit is flipped back, ``single_error`` asserted
   * - weight 1
     - single error in a check bit, data passed through, ``single_error``
       asserted
   * - any other nonzero value
     - uncorrectable, ``double_error`` asserted, data passed through
       uncorrected

Every double error gives an even-weight syndrome and is always detected.
Three or more errors in one word may be miscorrected, as with any SECDED code.

A read that finds a double error delivers the beat that holds the word
poisoned, and sets the line's poison bit, so that every read after the bit is
set delivers both beats poisoned until the line is written. A line written
with either beat poisoned, from a core's write-back or snoop data or from a
fill, is stored with both beats poisoned.

Array row
---------

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - Row bits
     - Contents
   * - 72\ *w* + 71 : 72\ *w*
     - codeword of word *w* (line bits 64\ *w* + 63 : 64\ *w*), *w* = 0 to 7
   * - 578:576
     - three copies of the poison bit of beat 0 (words 0 to 3)
   * - 581:579
     - three copies of the poison bit of beat 1 (words 4 to 7)

Poison is kept in its own bits rather than as a reserved check pattern,
because a single upset on top of a reserved pattern can decode as a
correctable error and silently clear the poison. The three copies are
majority-voted on a read, so one upset in them is tolerated. Data of a
poisoned line is still encoded normally.

The array is built through ``bd_ram_sp`` from fakeram7_2048x39 macros (two
rows of 15 macros, 585 bits wide) in the full build and fakeram7_256x256
macros (four rows of three) in the reduced build.

Interface of bd_data_array
--------------------------

One request is taken per cycle. The bank issues it in P2 and the response
is valid in P3, the following cycle. The response is combinational from the
macro outputs through the decoder, so the bank registers it at the end of P3.
A read and a write cannot be issued in the same cycle.

.. list-table::
   :header-rows: 1
   :widths: 25 8 12 55

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous cache reset, clears the response valid and an armed
       injection (the array contents are kept)
   * - ``cfg``
     - in
     - ``bd_cfg_if.user``
     - only ``ecc_inject_valid`` and ``ecc_inject_bits`` are used
   * - ``req_valid``
     - in
     - 1
     - access this cycle (P2)
   * - ``req_write``
     - in
     - 1
     - 1 writes the line, 0 reads it
   * - ``req_index``
     - in
     - ``LINE_INDEX_W``
     - ``{set, way}``
   * - ``req_data``
     - in
     - ``LINE_W``
     - line to write, word *w* in bits 64\ *w* + 63 : 64\ *w*
   * - ``req_poison``
     - in
     - ``BEATS``
     - poison to store per beat (bit 0 for words 0 to 3)
   * - ``rsp_valid``
     - out
     - 1
     - read data below is valid (P3)
   * - ``rsp_data``
     - out
     - ``LINE_W``
     - corrected line
   * - ``rsp_poison``
     - out
     - ``BEATS``
     - stored poison of the beat, or an uncorrectable error in one of its
       words
   * - ``rsp_corrected``
     - out
     - 1
     - at least one word had a corrected error
   * - ``rsp_uncorrected``
     - out
     - 1
     - at least one word had an uncorrectable error
   * - ``rsp_corrected_words``
     - out
     - ``WORDS_PER_LINE``
     - corrected error per word
   * - ``rsp_uncorrected_words``
     - out
     - ``WORDS_PER_LINE``
     - uncorrectable error per word

The outputs hold their last read value after a write or an idle cycle, and
``rsp_valid`` marks the one cycle in which they belong to a read. The array
does not log errors. The bank reports ``SYN_ECC_CORRECTED`` or
``SYN_ECC_UNCORRECTED`` with the line address from its own P3 state, and a
double error is written back as poison through a pass of its own.

Error injection
~~~~~~~~~~~~~~~

A one-cycle pulse on ``cfg.ecc_inject_valid`` (from a write of ECC_INJECT with
ARM set) arms every bank's array with ``cfg.ecc_inject_bits``. The next write
to that array stores word 0 with codeword bit *i* inverted for each bit *i*
set in ``ecc_inject_bits``, which gives a single error (1 or 2) or a double
error (3) on data bits 0 and 1. The injection then disarms. A write in the
cycle of the pulse is stored clean and the following write is flipped. A
cache reset drops an armed injection.

RAM wrappers
------------

Every array goes through ``bd_ram_sp`` (single port) or ``bd_ram_1r1w`` (one
read and one write port, same clock). Both take ``DEPTH`` and ``WIDTH`` and
return read data in the cycle after the read. An array of up to 4,096 bits
is built of flops inside the wrapper. A larger one is tiled from the PDK
macros. Unused macro bits are tied to zero on writes, and depth tiles are
selected by the upper address bits, with the read row registered for the
output multiplexer.

.. list-table::
   :header-rows: 1
   :widths: 20 40

   * - bd_ram_sp port
     - Description
   * - ``en``
     - access this cycle
   * - ``we``
     - 1 writes ``wdata`` to ``addr``, 0 reads ``addr``
   * - ``addr``
     - word address, ``$clog2(DEPTH)`` bits
   * - ``wdata``
     - whole word, no write mask
   * - ``rdata``
     - word read in the previous cycle

A write does not read, so no write-first or read-first choice arises.
``rdata`` holds the last read word through write and idle cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 40

   * - bd_ram_1r1w port
     - Description
   * - ``ren``, ``raddr``
     - read this cycle
   * - ``rdata``
     - word read in the previous cycle, held until the next read
   * - ``wen``, ``waddr``, ``wdata``
     - write this cycle, whole word

A read of the address written in the same cycle returns the old word. Users
that need the new word bypass it themselves.

.. list-table::
   :header-rows: 1
   :widths: 30 30 30

   * - Wrapper and size
     - Macro
     - Tiling
   * - single-port, depth 2,048 or more
     - fakeram7_2048x39
     - ``ceil(DEPTH/2048)`` rows of ``ceil(WIDTH/39)``
   * - single-port, depth 129 to 2,047, width up to 32
     - fakeram7_256x32
     - ``ceil(DEPTH/256)`` rows, one column
   * - single-port, depth 129 to 2,047, width 33 or 34
     - fakeram7_256x34
     - ``ceil(DEPTH/256)`` rows, one column
   * - single-port, depth 129 to 2,047, wider
     - fakeram7_256x256
     - ``ceil(DEPTH/256)`` rows of ``ceil(WIDTH/256)``
   * - single-port, depth 65 to 128
     - fakeram7_128x64
     - one row of ``ceil(WIDTH/64)``
   * - single-port, depth up to 64
     - fakeram7_64x256
     - one row of ``ceil(WIDTH/256)``
   * - 1R1W, depth up to 32
     - fakeregfile_32x46
     - one row of ``ceil(WIDTH/46)``
   * - 1R1W, depth 33 to 64
     - fakeregfile_64x64
     - one row of ``ceil(WIDTH/64)``
   * - 1R1W, deeper
     - fakeregfile_128x64
     - ``ceil(DEPTH/128)`` rows of ``ceil(WIDTH/64)``

The macros are black boxes for synthesis. The simulation models in
``dv/models`` follow the same pin names and the behavior above.

Verification
------------

.. list-table::
   :header-rows: 1
   :widths: 20 60

   * - Test
     - What it checks
   * - ``ecc``
     - Encoder against an H matrix built separately in the testbench, every
       single-bit error on 200 words, every double error on 8 words and
       20,000 random double errors.
   * - ``ram``
     - Both wrappers against a behavioral array at flop size and at every
       tiling, and the old-word rule of the 1R1W wrapper.
   * - ``data_array``
     - Random line traffic, injected single and double errors (including
       a write held through the arming pulse), stored single and double
       errors in every word, outvoted poison copies, and a read in the first
       cycle after a cache reset.
   * - ``data_array_reduced``
     - The same test on the reduced build's tiling.
