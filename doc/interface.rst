Bundaberg-L2 interface specification
====================================

Bundaberg-L2 (``bd_l2``) is the L2 and coherence controller of one cluster of
eight cores. Inside the cluster it runs MESI with the eight L1s. Outside it is
one of eight clusters (node IDs 0 to 7) under one home node (node ID 8), which
keeps the global directory and memory. The fabric between them has four
virtual networks (REQ, FWD, RSP, DAT), each of which may deliver messages in
any order. This document specifies what is seen at the ports and registers.
Encodings are those of ``rtl/bd_pkg.sv``.

Ports
-----

Every channel is valid/ready. A transfer happens in a cycle in which both are
high. A sender must hold its payload stable while valid is high and ready is
low, and may not drop valid before the transfer. Vector ports are indexed by
core (``[7:0]``) where the name starts with ``core_``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 384 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous cache reset, active low
   * - ``apb_rst_n``
     - in
     - 1
     - synchronous register reset, active low
   * - ``por_n``
     - in
     - 1
     - synchronous power-on reset of the epoch counter, active low
   * - ``cluster_id``
     - in
     - 3
     - this cluster's node ID, static
   * - ``core_req_valid``, ``core_req_ready``
     - in, out
     - 8 x 1
     - request channel
   * - ``core_req_op``
     - in
     - 8 x 2
     - RdS 0, RdX 1, Upg 2 (3 is illegal)
   * - ``core_req_id``
     - in
     - 8 x 3
     - transaction ID
   * - ``core_req_addr``
     - in
     - 8 x 46
     - physical address; bits [5:0] are ignored
   * - ``core_rsp_valid``, ``core_rsp_ready``
     - out, in
     - 8 x 1
     - response channel
   * - ``core_rsp_op``
     - out
     - 8 x 3
     - DataS 0, DataE 1, DataM 2, GrantX 3, WbAck 4
   * - ``core_rsp_id``
     - out
     - 8 x 3
     - transaction ID of the request (0 for WbAck)
   * - ``core_rsp_addr``
     - out
     - 8 x 46
     - line address, bits [5:0] zero
   * - ``core_rsp_beat``
     - out
     - 8 x 1
     - beat number; GrantX and WbAck are one beat with ``beat`` 0
   * - ``core_rsp_data``
     - out
     - 8 x 256
     - beat 0 is bytes 0 to 31 of the line
   * - ``core_rsp_poison``
     - out
     - 8 x 1
     - the beat's data is poisoned (for an ECC error see ``ecc.rst``)
   * - ``core_snp_valid``, ``core_snp_ready``
     - out, in
     - 8 x 1
     - snoop channel
   * - ``core_snp_op``
     - out
     - 8 x 1
     - SnpShared 0, SnpInv 1
   * - ``core_snp_addr``
     - out
     - 8 x 46
     - line address
   * - ``core_snp_tag``
     - out
     - 8 x 7
     - snoop tag, returned with the response
   * - ``core_srsp_valid``, ``core_srsp_ready``
     - in, out
     - 8 x 1
     - snoop response and write-back channel
   * - ``core_srsp_op``
     - in
     - 8 x 2
     - SnpAck 0, SnpAckData 1, WbData 2, GrantAck 3
   * - ``core_srsp_id``
     - in
     - 8 x 3
     - transaction ID (GrantAck)
   * - ``core_srsp_tag``
     - in
     - 8 x 7
     - snoop tag (SnpAck, SnpAckData)
   * - ``core_srsp_addr``
     - in
     - 8 x 46
     - line address
   * - ``core_srsp_beat``
     - in
     - 8 x 1
     - beat number; SnpAckData and WbData send beat 0 then beat 1
   * - ``core_srsp_data``
     - in
     - 8 x 256
     - beat data
   * - ``core_srsp_poison``
     - in
     - 8 x 1
     - the beat's data is poisoned
   * - ``fab_req_out_valid``, ``fab_req_out_ready``, ``fab_req_out_msg``
     - out, in, out
     - 1, 1, ``FAB_MSG_W``
     - outbound REQ vnet
   * - ``fab_rsp_out_valid``, ``fab_rsp_out_ready``, ``fab_rsp_out_msg``
     - out, in, out
     - 1, 1, ``FAB_MSG_W``
     - outbound RSP vnet
   * - ``fab_dat_out_valid``, ``fab_dat_out_ready``, ``fab_dat_out_msg``
     - out, in, out
     - 1, 1, ``FAB_DAT_W``
     - outbound DAT vnet
   * - ``fab_fwd_in_valid``, ``fab_fwd_in_ready``, ``fab_fwd_in_msg``
     - in, out, in
     - 1, 1, ``FAB_MSG_W``
     - inbound FWD vnet
   * - ``fab_rsp_in_valid``, ``fab_rsp_in_ready``, ``fab_rsp_in_msg``
     - in, out, in
     - 1, 1, ``FAB_MSG_W``
     - inbound RSP vnet
   * - ``fab_dat_in_valid``, ``fab_dat_in_ready``, ``fab_dat_in_msg``
     - in, out, in
     - 1, 1, ``FAB_DAT_W``
     - inbound DAT vnet
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1
     - APB3 control
   * - ``apb_paddr``, ``apb_pwdata``
     - in
     - 12, 32
     - APB3 address and write data
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB3 read data, ready, error
   * - ``irq``
     - out
     - 1
     - error interrupt, a level

Core channels
-------------

A core sends RdS to read, RdX to read for ownership and Upg to upgrade an S
copy it holds. Each request carries a transaction ID. A core may have one
request per ID in flight. It may offer the request that reuses an ID together
with that ID's GrantAck. If the request is taken first, it waits in the block
until the GrantAck has been taken. A core has at most one request per line in
flight.

Every data response is two beats, beat 0 first, on consecutive transfers of
the core's RSP channel with no other response between them. DataS grants S,
DataE grants E (clean, may be dropped silently), DataM grants M (the core must
write the line back on eviction). GrantX answers an Upg whose core still held
S: the core's copy becomes M. An Upg may also be answered with DataM, when the
core lost its copy to an invalidation before its Upg was served. RdX is
answered with DataM. RdS is answered with DataE when no other L1 of the
cluster holds the line and the cluster holds it exclusive, else DataS.

The core must send GrantAck, with the request's ID and line address, after it
has installed the line from DataS, DataE, DataM or GrantX. The line stays
locked in the L2 until then, so no snoop for it can reach the core before its
data.

SnpShared asks an E or M holder to keep S. SnpInv asks every holder to give
the line up. A core answers every snoop exactly once, with the snoop's tag and
line address: SnpAckData (two beats, with the line) if it held the line in M,
SnpAck otherwise, also when it no longer holds the line. A core must answer a
snoop within 1,024 cycles of the snoop's transfer, whatever its own requests
are waiting for.

WbData writes back a line the core holds in M (two beats). The core keeps the
line in a write-back state until WbAck and meanwhile answers snoops for it
with SnpAck, since the data is already on its way. It may not request the line
again before the WbAck. A core that drops an S or E line does so silently.

The two beats of SnpAckData and WbData are consecutive transfers of the core's
SRSP channel with no other message between them. The L2 takes each core's SRSP
messages in arrival order. A snoop response or GrantAck that follows a WbData
takes effect after that WbData has been written.

Fabric messages
---------------

Every fabric message carries a header (``fab_hdr_t``) and a CRC-32. DAT
messages also carry a whole line and a poison bit. The fields of the header,
from the most significant bit, are:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``msg_type``
     - 5
     - message type, table below
   * - ``src``
     - 4
     - sending node
   * - ``dst``
     - 4
     - receiving node
   * - ``addr``
     - 40
     - line address PA[45:6]
   * - ``tag.cluster``
     - 3
     - requester tag: requesting cluster
   * - ``tag.epoch``
     - 2
     - requester tag: the requesting cluster's epoch
   * - ``tag.entry``
     - 6
     - requester tag: RAC entry (write-back buffer entry for PutM and its WbAck)
   * - ``tag.gen``
     - 4
     - requester tag: generation of the entry
   * - ``tag.attempt``
     - 4
     - requester tag: attempt number, 0 for the first
   * - ``tag.escalated``
     - 1
     - requester tag: the request is escalated
   * - ``seq``
     - 16
     - forward sequence number, per destination cluster
   * - ``dst_epoch``
     - 2
     - epoch of the destination cluster (forwards), or the acknowledged epoch
       (ClusterReset, ClusterResetAck)
   * - ``grant``
     - 2
     - granted state of Data: S 1, E 2, M 3
   * - ``dirty``
     - 1
     - ShWb and PutM: always 1; other messages 0

A REQ, FWD or RSP message on a port is ``{hdr, crc}`` (``fab_msg_t``). A DAT
message is ``{hdr, data, poison, crc}`` (``fab_dat_t``), with ``data[511:0]``
holding byte 0 of the line in bits [7:0].

The CRC is CRC-32 with polynomial 0x04C11DB7 and initial value 0xFFFFFFFF,
without reflection or final inversion. It runs over the header, most
significant bit first, and for DAT continues over the data (bit 511 first) and
the poison bit (``crc_hdr`` and ``crc_dat`` in ``bd_pkg``).

.. list-table::
   :header-rows: 1

   * - Type
     - Code
     - Vnet
     - From, to
     - Meaning
   * - GetS
     - 1
     - REQ
     - cluster, home
     - read request
   * - GetX
     - 2
     - REQ
     - cluster, home
     - ownership request with data
   * - Upg
     - 3
     - REQ
     - cluster, home
     - ownership request of a cluster that holds S
   * - FwdGetS
     - 4
     - FWD
     - home, owner
     - send the line to the requester and keep S
   * - FwdGetX
     - 5
     - FWD
     - home, owner
     - send the line to the requester and invalidate
   * - Inv
     - 6
     - FWD
     - home, sharer
     - invalidate
   * - Unblock
     - 8
     - RSP
     - requester, home
     - the granted line is installed
   * - FwdAck
     - 9
     - RSP
     - owner, home
     - FwdGetX served
   * - ShAck
     - 10
     - RSP
     - owner, home
     - FwdGetS served, line clean
   * - InvAck
     - 11
     - RSP
     - sharer, home
     - Inv served
   * - NackSD
     - 12
     - RSP
     - owner, home
     - forward met a line that was dropped silently
   * - ClusterReset
     - 13
     - RSP
     - cluster, home
     - the cluster has been reset and lost its lines
   * - GrantX
     - 16
     - RSP
     - home, requester
     - Upg granted without data
   * - Nack
     - 17
     - RSP
     - home, requester
     - retry later
   * - WbAck
     - 18
     - RSP
     - home, cluster
     - PutM accepted
   * - ClusterResetAck
     - 19
     - RSP
     - home, cluster
     - ClusterReset processed
   * - Data
     - 24
     - DAT
     - home or owner, requester
     - the line with its granted state
   * - ShWb
     - 25
     - DAT
     - owner, home
     - FwdGetS served, dirty line written back
   * - PutM
     - 26
     - DAT
     - cluster, home
     - dirty victim written back

The fabric round trip is counted at the block's ports, from the cycle a GetS
is taken on the REQ port to the first cycle its Data is presented on the DAT
port, with the home's own work included. Performance figures assume a round
trip of 120 cycles. The fabric delivers every message intact at least once.
It may also deliver copies of a message, corrupted or not, and every copy
arrives within 1,024 cycles of the sending of the original.

Every message about a request (Data, GrantX, Nack, Unblock, and the forwards
with their answers) carries the requester's tag unchanged. A PutM carries a
tag with the write-back buffer entry in ``entry``, that entry's generation and
attempt 0, and its WbAck returns it.

Forwards carry the destination's epoch in ``dst_epoch`` and a sequence number
in ``seq``. The home numbers the forwards to each cluster from 0 after each
ClusterResetAck, and keeps every forward within 128 numbers of the oldest one
that the cluster has not yet answered.

Cluster transactions
--------------------

A request from a core that the L2 cannot serve with its own permission is sent
to the home: GetS for RdS of a line the cluster does not hold, GetX for RdX or
Upg of a line it does not hold, and for RdX of a line it holds in S (the core
has no copy, so it needs the data), Upg for an Upg of a line the cluster holds
in S from a core that still holds it in S.
The home answers exactly one of Data, GrantX or Nack per attempt. After a
Nack the cluster retries with the attempt number advanced by one. It draws a
delay *d* from 1 to *W* cycles, and the retry is taken on the REQ port *d* + 3
cycles after the Nack was taken, when the port is ready and no other request
waits ahead of it. *W* is ``BACKOFF_BASE`` for the first retry and for
escalated ones, doubles for each further attempt up to 256, and is 1 where
that gives 0. *W* is taken from the value ``BACKOFF_BASE`` holds in the cycle
after the Nack is taken, which includes a write whose access completes in the
Nack's cycle but not one that completes a cycle later. Attempts numbered
``ESC_THRESHOLD`` and above are escalated, so 0 escalates the first request,
and a request stays escalated until it ends, whatever ``ESC_THRESHOLD`` does
meanwhile. Each new request of a RAC entry has
the entry's generation advanced by one and attempt 0, and so does each PutM of
a write-back buffer entry. A RAC entry's next request may leave before the
Unblock of its previous request, and the Unblocks of one entry leave in the
order of its requests.

When the granted line has been written into the L2's tags and directory, the
cluster sends Unblock with the requester tag. Later messages from the cluster
about the line are sent only after that.

A victim that is dirty in the cluster is written back with PutM and kept in
the write-back buffer until its WbAck. A clean victim is dropped silently.
Requests from the cluster for a line in the write-back buffer wait until the
entry is acknowledged.

For a forward the cluster answers as follows. It always answers exactly once,
and its Data to the requester leaves the DAT port before its answer to the
home leaves the RSP port, so a cache reset can never leave the home with an
answer while the requester waits for data that was lost.

.. list-table::
   :header-rows: 1

   * - Forward
     - Cluster holds
     - Answer
   * - FwdGetS
     - E or M, or the line is in the write-back buffer
     - Data (grant S) to the requester, and ShWb with the line to the home
       if it was dirty, else ShAck; the cluster keeps S (none if from the
       buffer)
   * - FwdGetX
     - E or M, or the line is in the write-back buffer
     - Data (grant M if dirty, else E) to the requester and FwdAck to the
       home; the cluster keeps nothing
   * - FwdGetS, FwdGetX
     - nothing (dropped silently)
     - NackSD
   * - Inv
     - S, nothing, or the line is in the write-back buffer
     - InvAck; the cluster keeps nothing but the buffer entry, which stays
       until its WbAck

Remote read timing
------------------

The fabric round trip of a request is counted at the block's ports, from the
cycle its GetS, GetX or Upg is taken on the REQ port to the cycle its Data is
first presented on the DAT port (or its GrantX on the RSP port). It includes
the home's own work. The block is sized for a round trip of 120 cycles. At no
load, with the fabric ports ready, the block adds these cycles around it:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - request taken on ``core_req``
     - its GetS taken on ``fab_req_out``
     - 4
   * - Data presented on ``fab_dat_in``
     - beat 0 presented on ``core_rsp``
     - 1
   * - GrantAck taken on ``core_srsp``
     - a request on the same ID taken on ``core_req``
     - 0 (the same cycle)

A core that takes beat 1 in the cycle after beat 0, sends its GrantAck in the
cycle after beat 1, and offers its next request on that ID with the GrantAck
therefore turns each ID around in 127 cycles, and the 64 IDs of the cluster
carry more than 0.5 line a cycle. A GrantAck that follows a WbData of the same
core still waiting to be written, a request whose bank queue is full, and a
Data answer for a core with an older response still waiting take longer.

Rules of the home
-----------------

The home and the other clusters are testbench models. The home follows these
rules, which the cluster depends on.

1. The home handles one transaction per line. While busy it answers GetS,
   GetX and Upg with Nack, except as rule 8 says for attempt 15.
2. A transaction ends when the home has the requester's Unblock and, if it
   sent a forward, the owner's answer (FwdAck, ShWb, ShAck or NackSD). The
   owner of the line changes to the requester when the transaction ends.
3. When the home Nacks an escalated request, it reserves the line for the
   first escalated requester it Nacked while the line was busy, and Nacks
   every other request for the line until that requester's retry arrives.
4. Every PutM is accepted at once, busy or not, and answered with WbAck
   (held back only as rule 8 says). A
   PutM from the owner of record writes memory and leaves the line with no
   owner, unless a transaction is open whose requester has already sent a
   PutM for the line, because the requester's data is then newer. While a
   transaction is open, a PutM from its requester writes memory, and the line
   has no owner when the transaction ends. Any other PutM is stale, does not
   write memory and is answered with WbAck.
5. NackSD means the owner dropped the line clean. The home clears the owner
   and serves the requester from memory.
6. An Upg from a cluster that is not a sharer is served as a GetX.
7. Invalidation acks are collected at the home.
8. For each cluster and RAC entry the home keeps the one request tag that
   the entry may send next, and drops every other request from it. After a
   Nack this is the same generation with the attempt one higher. Once the
   home has opened the request's transaction it is the next generation with
   attempt 0. Until the entry's first request after a ClusterReset any
   generation with attempt 0 is taken. A request with attempt 15 is never
   Nacked. It waits until the line has no transaction and is then served in
   arrival order, ahead of any reservation, and other requests for the line
   are Nacked meanwhile, so the attempt number never wraps. A generation
   number comes back after 16 transactions of the entry, so the home opens
   a transaction for generation *g* only when more than 1,024 cycles have
   passed since it opened the last one for generation *g* + 1 (modulo 16),
   and a request that would open one sooner waits. Every copy of that older
   request has then arrived. PutM follows the same rule per cluster and
   write-back buffer entry. The next PutM has the next generation, and the
   WbAck for generation *g* is held until more than 1,024 cycles after the
   home took the last PutM for generation *g* + 1. A replayed request or
   PutM is therefore never taken as new.
   An Unblock or forward answer counts only if it matches the open
   transaction. Any other message is dropped and logged.
9. On ClusterReset the home removes the cluster as sharer and owner,
   restarts its forward sequence at 0, and answers ClusterResetAck with the
   epoch of the ClusterReset. A transaction with another requester that
   waits for the reset cluster's answer to a forward counts that answer as
   NackSD, and its requester is served the line poisoned, with the state the
   forward would have granted (S for FwdGetS, M for FwdGetX), unless its
   Unblock has already arrived, in which case the data it received stands. A
   transaction that the reset cluster requested stops waiting for its Unblock
   but still waits for the other clusters' answers, and then ends. The data of
   a line that the cluster held in E or M, and of a line whose transaction
   for it had sent it data (Data or GrantX from the home, or FwdAck from the
   owner), is lost, so the home marks that line poisoned in memory when its
   transaction ends, or at once if none is open, unless a PutM has written
   the line to memory since the ClusterReset. A ClusterReset with an epoch
   the home has already processed is acknowledged and otherwise ignored.

A cache reset therefore never lets another cluster read a stale value of a
line the reset cluster may have written. It reads the line poisoned instead,
until a full-line write clears the poison.

Checks on inbound messages
--------------------------

Every inbound fabric message is checked before it can change any state. A
message that fails a check is dropped, is never acted on, is counted in its
class, and is written to the error log with its syndrome.

.. list-table::
   :header-rows: 1

   * - Check, in order
     - Syndrome
     - Class
   * - CRC mismatch
     - ``SYN_CRC``
     - integrity
   * - type code not in the table
     - ``SYN_BAD_TYPE``
     - format
   * - type not carried on this vnet or not sent to a cluster
     - ``SYN_BAD_VNET``
     - format
   * - ``dst`` is not this cluster
     - ``SYN_BAD_DST``
     - format
   * - ``src`` is not the home (FWD, RSP) or not another cluster or the home
       (DAT)
     - ``SYN_BAD_SRC``
     - format
   * - epoch differs from the current one: ``dst_epoch`` of a forward or
       ClusterResetAck, ``tag.epoch`` of Data, GrantX, Nack, WbAck; or
       ``tag.cluster`` is not this cluster
     - ``SYN_STALE_EPOCH``
     - stale
   * - forward sequence number more than 127 ahead of the oldest unanswered
       one, or behind it
     - ``SYN_SEQ_WINDOW``
     - replay
   * - forward sequence number already seen in the window
     - ``SYN_SEQ_REPLAY``
     - replay
   * - Data, GrantX or Nack for a RAC entry that holds no request, not even
       one whose fill is still being finished; WbAck for a free buffer entry
     - ``SYN_NO_ENTRY``
     - protocol
   * - generation or attempt differs from the entry's (such as a copy of a
       Nack, because the Nack advances the attempt)
     - ``SYN_STALE_TAG``
     - stale
   * - address differs from the entry's
     - ``SYN_ADDR_MISMATCH``
     - protocol
   * - type the entry does not expect (GrantX to a GetS or GetX, Data with
       grant S or 0 to a GetX or Upg, Data with grant 0 or M to a GetS), any
       answer for an entry that is not waiting for one (a second answer to one
       attempt)
     - ``SYN_UNEXPECTED``
     - protocol
   * - forward illegal for the line's state (table below)
     - ``SYN_FWD_ILLEGAL``
     - protocol

.. list-table:: Forward legality
   :header-rows: 1

   * - Line in the cluster
     - FwdGetS
     - FwdGetX
     - Inv
   * - absent or I
     - legal (NackSD)
     - legal (NackSD)
     - legal (InvAck)
   * - S
     - illegal
     - illegal
     - legal
   * - E or M
     - legal
     - legal
     - illegal
   * - in the write-back buffer
     - legal
     - legal
     - legal (InvAck)

A forward judged illegal is not answered, and its sequence number is treated
as seen. The core-side checks are these:

.. list-table::
   :header-rows: 1

   * - Check
     - Syndrome
   * - request with an ID whose entry is active and not waiting for GrantAck
     - ``SYN_REQ_ID_BUSY``
   * - request opcode 3
     - ``SYN_REQ_OPCODE``
   * - snoop response whose core is not pending in the tagged entry, or whose
       address differs
     - ``SYN_SNP_NOT_PENDING``
   * - GrantAck for an entry that is not waiting for one, or with another
       address
     - ``SYN_GRANTACK_NONE``
   * - WbData from a core that is not the line's L1 owner (dropped without
       WbAck)
     - ``SYN_WB_NOT_OWNER``
   * - beat 1 without beat 0, or beat 0 twice
     - ``SYN_SRSP_BEAT``

Requests that meet
------------------

Requests of different cores to one line are served one at a time in the order
they reach the line's bank pipeline, except that RdS requests that arrive
while a GetS for the line is at the home are all served from that one fill.
The order of requests of different cores that reach the bank in the same
cycle is free. Requests of one core to different banks may complete in any
order. A forward for a line that the cluster is snooping, evicting, or
installing waits for that step and then goes behind the requests already
waiting that the cluster can serve with the permission it holds. A forward
for a line whose only pending activity is a request at the home is served at
once, from the state the line has then.

An L1 write-back always takes effect, also on a line that another transaction
holds. Write-back buffer entries are independent of one another. RAC retries
of different entries are independent.

Reset
-----

``rst_n`` resets the cache: the pipelines, tracker, RAC, forward handler,
write-back buffer and queues. While it is asserted and for 256 cycles after
(64 in the reduced build) the directory is swept clear, and no port except
APB accepts a transfer. The fabric ports then open, the cluster sends
ClusterReset with its new epoch and waits for ClusterResetAck with that
epoch, and only then do the core REQ ports open. If no ClusterResetAck with
that epoch arrives within 4,096 cycles, the ClusterReset is sent again. Every line in the cluster,
dirty ones included, is lost. The epoch advances by one at every cache reset,
so messages sent before the reset are dropped as stale. The L1s must be reset
and emptied whenever ``rst_n`` is asserted. They may hold a request valid
while the REQ ports are closed, and it is taken in the first cycle they open.

``apb_rst_n`` resets the registers, the error log and the counters to their
reset values. Traffic continues through it. The APB port answers no transfer
(``apb_pready`` low) while it is asserted.

``por_n`` resets the epoch counter to 0. It must be asserted with ``rst_n``
at power-on, and only when the whole chip and its fabric are reset. A cache
reset with ``por_n`` leaves the epoch at 0. A cache reset without it advances
the epoch by one, modulo 4.
Asserted alone, ``por_n`` clears only the epoch counter and traffic
continues through it. That is harmless at epoch 0. At any other epoch the
messages already in flight carry the old epoch and are dropped as stale when
they return, which is why ``por_n`` goes with ``rst_n``.

The reset is synchronous, but the ports are closed combinationally, so no port
accepts a transfer in any cycle in which ``rst_n`` is low.

Registers
---------

The register map is in ``registers.rst``.
