Registers
=========

The register block is an APB3 slave with a 12-bit byte address and 32-bit
data. Every register is word aligned. An address whose bits [1:0] are not zero
holds no register. Transfers complete with no wait states. An access to an
address that holds no register, and a write to a read-only register, complete
with PSLVERR asserted and change nothing.
Reserved bits read as zero and ignore writes. The C header
``sw/bd_l2_regs.h`` gives every offset below as ``BD_L2_<REGISTER>_OFFSET``
and every field as ``BD_L2_<REGISTER>_<FIELD>_SHIFT`` and ``_MASK``.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4244_4C32
     - block identifier ("BDL2")
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - MAJOR in bits 31:16, MINOR in bits 15:0
   * - 0x008
     - CTRL
     - RW
     - 0x0000_0001
     - control
   * - 0x00C
     - STATUS
     - RO
     - see fields
     - reset sequencing and identity
   * - 0x010
     - BACKOFF_BASE
     - RW
     - 0x0000_0010
     - base NACK backoff window
   * - 0x014
     - ESC_THRESHOLD
     - RW
     - 0x0000_0004
     - attempts before a request escalates
   * - 0x018
     - ECC_INJECT
     - RW
     - 0x0000_0000
     - ECC error injection
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - pending error classes
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - classes that raise ``irq``
   * - 0x028
     - CNT_CLEAR
     - WO
     - 0x0000_0000
     - clears counters
   * - 0x030
     - LOG_STATUS
     - RO
     - 0x0000_0000
     - log level and overflow count
   * - 0x034
     - LOG_POP
     - WO
     - 0x0000_0000
     - removes the oldest record
   * - 0x038
     - LOG_DATA0
     - RO
     - 0x0000_0000
     - oldest record, word 0
   * - 0x03C
     - LOG_DATA1
     - RO
     - 0x0000_0000
     - oldest record, word 1
   * - 0x040
     - LOG_DATA2
     - RO
     - 0x0000_0000
     - oldest record, word 2
   * - 0x080 + 4\ *c*
     - CNT0 to CNT7
     - RO
     - 0x0000_0000
     - error count of class *c*

Write-only registers read as zero.

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 18 16 8 58

   * - Register
     - Field
     - Bits
     - Description
   * - CTRL
     - LOG_EN
     - 0
     - 1 lets the log take records. While 0 no record enters the log and
       none is counted as overflow, but the class counters and interrupt
       status still count.
   * - STATUS
     - FABRIC_OPEN
     - 0
     - the directory sweep has ended and the fabric ports are open
   * - STATUS
     - PORTS_OPEN
     - 1
     - the home acknowledged the cluster reset and the core request ports
       are open
   * - STATUS
     - EPOCH
     - 5:4
     - current epoch
   * - STATUS
     - CLUSTER_ID
     - 10:8
     - value of the ``cluster_id`` input
   * - BACKOFF_BASE
     - CYCLES
     - 7:0
     - first backoff window in cycles
   * - ESC_THRESHOLD
     - ATTEMPTS
     - 3:0
     - attempt count at which the escalation flag is set
   * - ECC_INJECT
     - FLIP
     - 1:0
     - codeword bits of word 0 to invert on the next array write (1 or 2
       gives a single error, 3 a double error)
   * - ECC_INJECT
     - ARM
     - 8
     - writing 1 arms every bank's data array with FLIP, reads as 0
   * - IRQ_STATUS
     - CLASS
     - 7:0
     - bit *c* is set by any report of class *c* and cleared by writing 1.
       A report in the same cycle as the clear leaves the bit set.
   * - IRQ_ENABLE
     - CLASS
     - 7:0
     - ``irq`` is asserted while any bit is set in both IRQ_STATUS and
       IRQ_ENABLE
   * - CNT_CLEAR
     - CLASS
     - 7:0
     - writing 1 to bit *c* clears CNT\ *c*
   * - CNT_CLEAR
     - OVERFLOW
     - 8
     - writing 1 clears the overflow count
   * - LOG_STATUS
     - LEVEL
     - 4:0
     - records in the log, 0 to 16
   * - LOG_STATUS
     - OVERFLOW
     - 31:16
     - reports that found no room in the log, saturating at 0xFFFF
   * - LOG_POP
     - POP
     - 0
     - writing 1 removes the oldest record, ignored when the log is empty
   * - CNT0 to CNT7
     - COUNT
     - 15:0
     - reports of the class, saturating at 0xFFFF

Error classes
-------------

The class of a record selects its counter and interrupt bit.

.. list-table::
   :header-rows: 1
   :widths: 8 18 60

   * - Class
     - Name
     - Syndromes
   * - 0
     - INTEGRITY
     - CRC
   * - 1
     - FORMAT
     - BAD_TYPE, BAD_VNET, BAD_DST, BAD_SRC
   * - 2
     - STALE
     - STALE_EPOCH, STALE_TAG
   * - 3
     - REPLAY
     - SEQ_WINDOW, SEQ_REPLAY
   * - 4
     - PROTOCOL
     - NO_ENTRY, ADDR_MISMATCH, UNEXPECTED, FWD_ILLEGAL
   * - 5
     - CORE
     - REQ_ID_BUSY, REQ_OPCODE, SNP_NOT_PENDING, GRANTACK_NONE, WB_NOT_OWNER,
       SRSP_BEAT
   * - 6
     - ECC_CORR
     - ECC_CORRECTED
   * - 7
     - ECC_UNCORR
     - ECC_UNCORRECTED

Error log
---------

The log is a FIFO of 16 records. Several units can report in one cycle.
Every report is counted in its class counter and sets its IRQ_STATUS bit.
The log takes at most one record a cycle, from the lowest-numbered
reporting source. The other reports of that cycle, and any report that
arrives while the log holds 16 records, are counted in LOG_STATUS.OVERFLOW.
A record still enters a full log in a cycle in which LOG_POP removes one.
A counter cleared in the same cycle as a report restarts at the count of
that cycle's reports.

LOG_DATA0 to LOG_DATA2 show the oldest record and read as zero while the log
is empty. Reading them has no side effect. Software reads the three words
and then writes LOG_POP to move to the next record.

.. list-table::
   :header-rows: 1
   :widths: 14 14 8 60

   * - Register
     - Field
     - Bits
     - Description
   * - LOG_DATA0
     - SYNDROME
     - 4:0
     - syndrome code (``BD_L2_SYN_*``)
   * - LOG_DATA0
     - SOURCE
     - 10:8
     - reporting unit (``BD_L2_SRC_*``)
   * - LOG_DATA0
     - MSG_TYPE
     - 20:16
     - message type of the offending message
   * - LOG_DATA0
     - SRC_NODE
     - 27:24
     - fabric node that sent it
   * - LOG_DATA0
     - CORE
     - 30:28
     - core that sent it
   * - LOG_DATA0
     - VALID
     - 31
     - a record is present
   * - LOG_DATA1
     - ADDR_LO
     - 31:0
     - line address bits 31:0 (PA[37:6])
   * - LOG_DATA2
     - ADDR_HI
     - 7:0
     - line address bits 39:32 (PA[45:38])

SOURCE is FABRIC for the port checks (CRC to STALE_EPOCH), RAC for the entry
checks of Data, GrantX and Nack, WBB for those of WbAck, FWD for the sequence
and legality checks of forwards and for SNP_NOT_PENDING of a snoop tag that
names a forward entry, TRACKER for GRANTACK_NONE and the other
SNP_NOT_PENDING, CORE for REQ_ID_BUSY, REQ_OPCODE, WB_NOT_OWNER and
SRSP_BEAT, and ECC for the ECC syndromes.

The other fields of a record about a message are taken from the message as
received, also for a CRC error. For a core message MSG_TYPE is its opcode and
SRC_NODE is 0. For a fabric message CORE is 0, except in a RAC record, where it
is the core of the tag's RAC entry.

Interrupt
---------

``irq`` is a level output. It stays asserted until software clears the
pending classes in IRQ_STATUS or disables them in IRQ_ENABLE.

Resets and the epoch
--------------------

``apb_rst_n`` resets the register file, the log, the counters and the
interrupt status and nothing else, so traffic continues through it. While it
is asserted PREADY is low, and a transfer already in its access phase
completes in the first cycle after the reset ends.

``rst_n`` resets the cache and leaves every register, the log and the
counters as they were. The 2-bit epoch is cleared only by ``por_n``. It
advances by one in the first cycle of each ``rst_n`` assertion, so it counts
cache resets modulo 4. A reset in which ``por_n`` and ``rst_n`` are both
asserted leaves the epoch at zero.

After ``rst_n`` is released the block initializes in three steps.

.. list-table::
   :header-rows: 1
   :widths: 16 64

   * - Step
     - Behavior
   * - sweep
     - From the first cycle in which ``rst_n`` is sampled high,
       ``sweep_valid`` is asserted for ``SWEEP_CYCLES`` cycles (256, or 64 in
       the reduced build) with ``sweep_set`` counting up from 0, and every
       bank clears that directory set. No port takes a transfer.
   * - cluster reset
     - In the next cycle FABRIC_OPEN rises and the fabric ports open, and in
       the cycle after that the ClusterReset is presented on the outbound RSP
       network with ``dst`` the home node, ``src`` and ``tag.cluster`` the
       cluster ID, and ``dst_epoch`` and ``tag.epoch`` the new epoch.
   * - open
     - A ClusterResetAck whose ``dst_epoch`` equals the current epoch, taken
       on ``fab_rsp_in`` in cycle *t*, raises PORTS_OPEN and opens the core
       request ports in cycle *t* + 2.

If no matching ClusterResetAck arrives within 4,096 cycles of the
ClusterReset being accepted, the ClusterReset is sent again, and again after
each further 4,096 cycles. An acknowledgement that arrives while a resend
waits for the port still opens the ports once the resend has gone. A
ClusterResetAck with another epoch is dropped and logged as STALE_EPOCH.
Messages of other types are checked as at any other time, so a Nack, GrantX or
Data that arrives before the ports open finds no RAC entry (NO_ENTRY).
Once the ports are open, a further ClusterResetAck with the current epoch is
an expected duplicate of a resend and is dropped without a report.
