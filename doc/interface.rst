==========================================
lyr_rnic_tx interface specification
==========================================

1. Design
=========

``lyr_rnic_tx`` is the transmit side of a RoCEv2 reliable-connected (RC) transport for 1,024 queue pairs
(QPs). Software posts work queue entries (WQEs) into per-QP rings in host memory and rings a doorbell through
the APB port. The block fetches the WQEs, cuts each message into packets of at most the path MTU, reads the
payload from host memory, builds the Ethernet, IPv4, UDP and InfiniBand transport headers, closes each frame
with the invariant CRC (ICRC) and sends it to the MAC on an AXI4-Stream port. Acknowledgements arrive as
parsed records on a second stream port. They retire messages and produce 32-byte completions written to
completion queues (CQs) in host memory. The same packet path builds ACK and RDMA Read response packets on
behalf of the responder, on build commands that arrive on the record port.

Header encodings follow the InfiniBand Architecture Specification Volume 1 (chapter 9, Transport Layer) and
its Annex A17, RoCEv2, as scapy's RoCE layer (``scapy.contrib.roce``) carries them. The WQE and completion
formats are specific to this block. The packet build itself follows the TX Packet Build chapter of the
reference documents (sections "Deep walkthrough" and "Scope").

2. Ports
========

The block has one clock and one reset. All ports are synchronous to ``clk``. The ports are listed in the
following table.

+------------------------+-----+-------+------------------------------------------------------------+
| Port                   | Dir | Width | Description                                                |
+========================+=====+=======+============================================================+
| ``clk``                | in  | 1     | core clock, 575 MHz                                        |
+------------------------+-----+-------+------------------------------------------------------------+
| ``rst_n``              | in  | 1     | asynchronous reset, active low                             |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axi_aw*``          | out | \-    | AXI4 write address: id 6, addr 64, len 8, size 3, burst 2, |
|                        |     |       | user 32                                                    |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axi_w*``           | out | \-    | AXI4 write data: data 256, strb 32, last                   |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axi_b*``           | in  | \-    | AXI4 write response: id 6, resp 2                          |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axi_ar*``          | out | \-    | AXI4 read address: id 6, addr 64, len 8, size 3, burst 2,  |
|                        |     |       | user 32                                                    |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axi_r*``           | in  | \-    | AXI4 read data: id 6, data 256, resp 2, last               |
+------------------------+-----+-------+------------------------------------------------------------+
| ``s_apb_*``            | in  | \-    | APB4 slave: paddr 16, pwdata 32, pstrb 4, pprot 3, psel,   |
|                        |     |       | penable, pwrite; out prdata 32, pready, pslverr            |
+------------------------+-----+-------+------------------------------------------------------------+
| ``m_axis_tx_*``        | out | \-    | AXI4-Stream to the MAC: tdata 256, tkeep 32, tlast, tvalid;|
|                        |     |       | in tready                                                  |
+------------------------+-----+-------+------------------------------------------------------------+
| ``s_axis_rec_*``       | in  | \-    | AXI4-Stream records: tdata 256, tvalid; out tready         |
+------------------------+-----+-------+------------------------------------------------------------+
| ``irq``                | out | 1     | level, high while any enabled interrupt status bit is set  |
+------------------------+-----+-------+------------------------------------------------------------+

2.1 Host memory master
----------------------

Every burst is INCR with AxSIZE = 5 (32 bytes). Byte *k* of a beat is ``data[8k+7:8k]``. The block uses the
IDs and user values in the following table.

+-------------------+------------+--------------------+--------------------------------------------+
| Traffic           | ID         | AxUSER             | Shape                                      |
+===================+============+====================+============================================+
| payload read      | 0 to 31    | lkey of the SGE or | 1 to 16 beats, never across a 512-byte     |
|                   | (read tag) | build command      | boundary                                   |
+-------------------+------------+--------------------+--------------------------------------------+
| WQE fetch         | 32 to 35   | 0                  | 2 to 8 beats, never across a 256-byte      |
|                   |            |                    | boundary                                   |
+-------------------+------------+--------------------+--------------------------------------------+
| completion write  | 0          | 0                  | 1 beat, all 32 strobes set                 |
+-------------------+------------+--------------------+--------------------------------------------+

Read data may return out of order across IDs and in order within an ID. A read response other than OKAY on
a payload read is a payload read error (section 9.5). Responses on WQE fetches and write responses are not
checked. No burst crosses a 4 KB boundary.

2.2 Frame output
----------------

Each frame runs from the Ethernet destination address through the ICRC, with no preamble and no FCS. Frame
byte 0 is on lane 0 (``tdata[7:0]``) of the first beat, every beat but the last is full, and the last beat has
``tkeep`` contiguous from lane 0. Once ``tvalid`` is asserted for the first beat of a frame it stays asserted,
with ``tdata``, ``tkeep`` and ``tlast`` stable while ``tready`` is low, until the beat with ``tlast`` is
accepted. The MAC may hold ``tready`` low for any time.

2.3 Record input
----------------

One record is one transfer of 256 bits. A record is accepted when both ``tvalid`` and ``tready`` are high.
``tready`` is driven from registers, and section 7 lists when it is low.

3. Clock, reset and power
=========================

``rst_n`` is asserted asynchronously and released through a two-stage synchronizer. While the block is in
reset, and in the first cycle after the synchronized release, no port accepts a transfer: ``s_apb_pready``,
``s_axis_rec_tready``, ``m_axi_rready`` and ``m_axi_bready`` are low, and ``m_axis_tx_tvalid``,
``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are low. A reset discards all state: registers,
QP contexts as far as software can observe them (a QP must be written before use), WQE buffers, tracking,
credits and frames in flight. Outstanding AXI transactions must be reset with the block, so the host memory
model is reset together with it. An APB access and a record offered in the first cycle after the release
are accepted one cycle later.

Every unit has its own clock gate, enabled by its input valids and its own pending work. With all QPs idle,
no timer armed and no record arriving, every unit clock enable and every RAM enable is low within 16 cycles.

4. Host memory formats
======================

All multi-byte fields in host memory are little-endian.

4.1 Send queue ring
-------------------

Each QP has a ring of 64-byte slots at a 256-byte aligned base address, of 2^n slots (n from 4 to 15).
Software writes WQEs at the producer index and writes the new producer index to DOORBELL. Indices are
free-running 16-bit slot counts, and slot *i* is at ``base + 64 * (i mod size)``. A WQE occupies 1 to 4
consecutive slots, which may wrap around the ring end. Software must not write a slot that has not
completed, and must not post more than ``size`` slots ahead of the oldest uncompleted WQE.

4.2 WQE
-------

The first slot of a WQE starts with a 16-byte control segment and a 16-byte remote segment, shown in the
following table. The remaining 32 bytes of the first slot and all 64 bytes of each extension slot are data.

+--------+------+---------------+------------------------------------------------------------------+
| Byte   | Size | Field         | Meaning                                                          |
+========+======+===============+==================================================================+
| 0      | 1    | opcode        | 0 Send, 1 RDMA Write, 2 RDMA Read; other values are sent as Send |
+--------+------+---------------+------------------------------------------------------------------+
| 1      | 1    | flags         | bit 0 INLINE, bit 1 SOLICITED; other bits ignored. INLINE is     |
|        |      |               | ignored on a Read                                                |
+--------+------+---------------+------------------------------------------------------------------+
| 2      | 1    | slot_count    | 1 to 4 (0 is taken as 1, above 4 as 4)                           |
+--------+------+---------------+------------------------------------------------------------------+
| 3      | 1    | sge_count     | 0 to 14, ignored when INLINE is set                              |
+--------+------+---------------+------------------------------------------------------------------+
| 4      | 4    | length        | message length in bytes                                          |
+--------+------+---------------+------------------------------------------------------------------+
| 8      | 8    | wr_id         | for software, not read by the block                              |
+--------+------+---------------+------------------------------------------------------------------+
| 16     | 8    | remote_addr   | remote virtual address (Write, Read)                             |
+--------+------+---------------+------------------------------------------------------------------+
| 24     | 4    | rkey          | remote key, forwarded unresolved                                 |
+--------+------+---------------+------------------------------------------------------------------+
| 28     | 4    | reserved      |                                                                  |
+--------+------+---------------+------------------------------------------------------------------+
| 32     | \-   | data          | SGEs, or inline payload                                          |
+--------+------+---------------+------------------------------------------------------------------+

The data area is WQE bytes 32 to ``64 * slot_count - 1``. SGE *k* is at WQE byte ``32 + 16k`` and holds an
8-byte address, a 4-byte length and a 4-byte lkey. With INLINE set, the payload is WQE bytes 32 to
``32 + length - 1``, and length must be at most 224 (a larger value is taken as 224) and at most
``64 * slot_count - 32``. Otherwise the payload is the concatenation of the SGEs, whose lengths must add up
to the message length. If they add up to less, the last SGE is read on past its end. SGEs of length 0
are skipped. SGE addresses have no alignment requirement, and an SGE may cross any 4 KB boundary. For a Read
the SGEs name where the response data will be written by the receive side, and the block does not read them.

4.3 Completion
--------------

Every WQE produces exactly one 32-byte completion queue entry (CQE), in the CQ named by its QP's context,
with the fields in the following table. Bytes not listed are written as zero.

+--------+------+----------+-----------------------------------------------------------------------+
| Byte   | Size | Field    | Meaning                                                               |
+========+======+==========+=======================================================================+
| 0      | 2    | wqe_idx  | ring index of the WQE's first slot                                    |
+--------+------+----------+-----------------------------------------------------------------------+
| 2      | 2    | qpn      | local QP number                                                       |
+--------+------+----------+-----------------------------------------------------------------------+
| 4      | 1    | opcode   | WQE opcode (0, 1 or 2), values above 2 are written as 0               |
+--------+------+----------+-----------------------------------------------------------------------+
| 5      | 1    | status   | completion status, table below                                        |
+--------+------+----------+-----------------------------------------------------------------------+
| 6      | 1    | syndrome | AETH syndrome of the NAK that caused an error, else 0                 |
+--------+------+----------+-----------------------------------------------------------------------+
| 31     | 1    | phase    | bit 7: 1 on the first pass over the CQ ring, 0 on the second, and so  |
|        |      |          | on alternately                                                        |
+--------+------+----------+-----------------------------------------------------------------------+

The status codes are listed in the following table.

+------+-----------------------+--------------------------------------------------------------------+
| Code | Name                  | Cause                                                              |
+======+=======================+====================================================================+
| 0    | SUCCESS               | message acknowledged (Read: last response received)                |
+------+-----------------------+--------------------------------------------------------------------+
| 1    | LOCAL_ACCESS_ERROR    | a payload read of this WQE returned an error                       |
+------+-----------------------+--------------------------------------------------------------------+
| 2    | REMOTE_ACCESS_ERROR   | NAK remote access error on this WQE                                |
+------+-----------------------+--------------------------------------------------------------------+
| 3    | REMOTE_INVALID_REQ    | NAK invalid request on this WQE                                    |
+------+-----------------------+--------------------------------------------------------------------+
| 4    | REMOTE_OP_ERROR       | NAK remote operational error on this WQE                           |
+------+-----------------------+--------------------------------------------------------------------+
| 5    | RETRY_EXCEEDED        | retry count exhausted on this WQE                                  |
+------+-----------------------+--------------------------------------------------------------------+
| 6    | RNR_RETRY_EXCEEDED    | RNR retry count exhausted on this WQE                              |
+------+-----------------------+--------------------------------------------------------------------+
| 7    | FLUSHED               | the QP was in error when this WQE would have been sent or completed|
+------+-----------------------+--------------------------------------------------------------------+

4.4 Completion queue
--------------------

A CQ is a ring of 2^n CQEs (n from 4 to 15) at a 32-byte aligned base. The block writes CQE *i* at
``base + 32 * (i mod size)`` with the producer index PI, and software reports what it consumed by writing
the consumer index CI. Both are 16-bit free-running counts. The CQ is full when ``PI - CI`` (mod 2^16)
equals its size. A completion for a full CQ waits, and while it waits no later completion is written,
no acknowledgement record is processed and, once the issue record queue fills, no packet is issued
(STATUS.CQ_STALL is set).

5. Registers
============

The APB port decodes byte addresses of 32-bit registers. Every access takes one wait state, so ``pready`` is
asserted in the second cycle of the access phase. A DOORBELL write can wait longer (section 5.1). ``pstrb`` and
``pprot`` are ignored, so every write writes the whole register, and ``paddr[1:0]`` is ignored. Addresses from
0x0000 to 0x13FF that the map does not name read as zero and ignore writes, and write-only registers read
as zero. An access at 0x1400 or above
completes with ``pslverr`` and has no effect. A write to a read-only register or field has no effect. The
registers are listed in the following table.

+-----------------+------------------+--------+-----------+----------------------------------------------+
| Address         | Name             | Access | Reset     | Fields                                       |
+=================+==================+========+===========+==============================================+
| 0x0000          | ID               | RO     | 4C595254  | block identifier                             |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0004          | VERSION          | RO     | 00010000  | major [31:16], minor [15:0]                  |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0008          | CTRL             | RW     | 0         | [0] ENABLE, the scheduler grants packets     |
|                 |                  |        |           | only while set                               |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x000C          | STATUS           | RO     | 0         | [0] CQ_STALL, [1] QP_CMD_BUSY, [2] DB_FULL   |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0010          | SRC_MAC_LO       | RW     | 0         | source MAC [31:0]                            |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0014          | SRC_MAC_HI       | RW     | 0         | source MAC [47:32] in [15:0]                 |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0018          | IP_TTL           | RW     | 0x40      | [7:0] IPv4 TTL                               |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x001C          | TICK_PRESCALE    | RW     | 589       | [15:0] clock cycles per timer tick           |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0020          | CREDIT_FREE      | RO     | 4096      | [12:0] free PSN credits                      |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0024          | RSP_FREE         | RO     | 64        | [6:0] free build command entries             |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0028          | INT_STATUS       | W1C    | 0         | [6:0] interrupt causes (section 5.3)         |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x002C          | INT_ENABLE       | RW     | 0         | same bits as INT_STATUS                      |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0030          | DOORBELL         | WO     | \-        | [15:0] producer index, [25:16] QP            |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0034          | ACKREQ_INTERVAL  | RW     | 0         | [3:0] LOG2, AckReq interval (section 5.4)    |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0040          | QP_CMD           | WO     | \-        | [9:0] QP, [19:16] command, [26:24] new state |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0044          | QP_CMD_STATUS    | RO     | 0         | [0] busy                                     |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0080 + 4k     | QP_DATA0..15     | RW     | 0         | QP context image, QP_DATAk = bits            |
|                 |                  |        |           | [32k+31:32k]                                 |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x00C0 + 8s     | ERRs_QP          | W1C    | 0         | error log entry of status s, 1 to 6 (section |
|                 |                  |        |           | 5.5)                                         |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x00C4 + 8s     | ERRs_PSN         | RO     | 0         | [23:0] PSN of that entry                     |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x0100 to       | CNT_*            | RO     | 0         | event counters (section 5.6)                 |
| 0x013C          |                  |        |           |                                              |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x1000 + 32n    | CQn_BASE_LO      | RW     | 0         | CQ n base [31:5], bits [4:0] read as zero, n |
|                 |                  |        |           | from 0 to 31                                 |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x1004 + 32n    | CQn_BASE_HI      | RW     | 0         | CQ n base [63:32]                            |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x1008 + 32n    | CQn_LOG_SIZE     | RW     | 4         | [4:0] log2 of the CQ size, 4 to 15. A write  |
|                 |                  |        |           | also sets PI and CI to 0 and the phase to 1  |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x100C + 32n    | CQn_CI           | RW     | 0         | [15:0] consumer index                        |
+-----------------+------------------+--------+-----------+----------------------------------------------+
| 0x1010 + 32n    | CQn_PI           | RO     | 0x10000   | [15:0] producer index, [16] phase            |
+-----------------+------------------+--------+-----------+----------------------------------------------+

The source MAC is sent with MAC[47:40] as the first byte on the wire. The block's C register header gives
every offset, field (as a shift and a mask in register position) and reset value of this section, and the
layouts of sections 4, 6 and 7.

5.1 Doorbell
------------

A DOORBELL write names a QP and its new producer index. Doorbells wait in a queue of eight. While the queue
is full, STATUS.DB_FULL is set and a DOORBELL write is held in its access phase with ``pready`` low. Doorbells
of one QP take effect in order, and a doorbell that does not advance the producer index has no effect.
Doorbells to several QPs coalesce: each QP is fetched while its fetch index is behind its producer index,
whatever the number of doorbells.

5.2 QP commands
---------------

A QP command is started by writing QP_CMD and runs while QP_CMD_STATUS.busy (also STATUS.QP_CMD_BUSY) is set.
A QP_CMD write while a command is busy, or with a command code other than those in the following table,
completes with ``pslverr`` and is ignored.

+------+---------+---------------------------------------------------------------------------------+
| Code | Command | Action                                                                          |
+======+=========+=================================================================================+
| 1    | WRITE   | Writes QP_DATA0..15 as the QP's whole context. The send state is set from the   |
|      |         | image's ``psn`` and ``wqe_idx``, with message offset, SGE index and SGE offset  |
|      |         | zero. The ring producer, fetch and head indices are set to ``wqe_idx``, the QP's|
|      |         | buffered slots are dropped, and the scheduler and retransmit tables are set from|
|      |         | the image. ``ip_csum_part`` is computed by the block and the image's value is   |
|      |         | ignored.                                                                        |
+------+---------+---------------------------------------------------------------------------------+
| 2    | READ    | Reads the QP's context into QP_DATA0..15.                                       |
+------+---------+---------------------------------------------------------------------------------+
| 3    | MODIFY  | Sets the QP state to QP_CMD[26:24]. The send state and every other field keep   |
|      |         | the value that the context holds when the new state is written, so a MODIFY and |
|      |         | a recovery of the QP (section 10) that meet lose neither the new state nor the  |
|      |         | rewound send state. The state of a MODIFY to ERROR or RESET is written by its   |
|      |         | move, after any recovery of the QP under way.                                   |
+------+---------+---------------------------------------------------------------------------------+

A command holds the QP: the scheduler stops granting it and the command waits until packets already granted
have passed check-in. A WRITE takes the image from QP_DATA0..15 when QP_CMD is written, and a READ overwrites
all of QP_DATA0..15 when the context arrives, so software must not write QP_DATA0..15 while a command is
busy. A WRITE is meant for a QP that is in RESET or has no outstanding work, and is the way to bring a QP up.
A QP sends only in RTS. As in the InfiniBand state diagram, a QP leaves ERROR only through RESET or a WRITE,
so software must not MODIFY a QP in ERROR to INIT, RTR or RTS. Software must not MODIFY a QP in RTS to
INIT, RTR or RTS while any of its WQEs has not completed, because an error move of the QP can start at any
time then.

A READ ends once the context has arrived. A WRITE or MODIFY ends only once the retransmit unit has applied
the command, and the QP stays held until then. The retransmit unit applies the command at the following
points:

- A MODIFY to ERROR or RESET, at the end of its error or reset move of the QP (section 10). The move starts
  only when no recovery of another QP holds the unit, and then waits for the QP's own hold, so the command
  stays busy through any recovery under way.
- A WRITE or a MODIFY to INIT, RTR or RTS, when the unit's QP table takes the new values, which happens once
  the unit's record pipeline is empty.

The hold is released and busy clears two cycles after that point, and INT_STATUS.CMD_DONE is set at the clock
edge at which busy clears. A command started after busy has cleared therefore finds the previous one applied
in every unit. In particular, a WRITE that follows a MODIFY to RESET of the same QP always comes after the
reset move, so the packets it lets the QP send are tracked and completed as those of a new QP. A recovery can
wait while a completion waits for a full CQ (section 10.4), so a command can stay busy until software frees
CQ entries, and software must keep serving its CQs while it polls busy.

5.3 Interrupts
--------------

INT_STATUS records interrupt causes, and ``irq`` is high while any bit is set in both INT_STATUS and
INT_ENABLE. A cause sets its bit, and writing one to the bit clears it. A cause in the same cycle as the
clearing write leaves the bit set. The causes are listed in the following table.

+-------+------------+-----------------------------------------------------------------------------------+
| Bit   | Name       | Set when                                                                          |
+=======+============+===================================================================================+
| 0     | CQ_STALL   | the completion writer waits on a full CQ (set again in every cycle while it       |
|       |            | waits)                                                                            |
+-------+------------+-----------------------------------------------------------------------------------+
| 1     | REC_DROP   | a record of an unknown type was dropped                                           |
+-------+------------+-----------------------------------------------------------------------------------+
| 2     | ACK_DROP   | an ACK or READ_RSP record was dropped (outside the window, or its QP not in RTS)  |
+-------+------------+-----------------------------------------------------------------------------------+
| 3     | NAK        | a NAK of any kind was accepted, or an implied sequence error occurred             |
+-------+------------+-----------------------------------------------------------------------------------+
| 4     | TIMEOUT    | a local ACK timeout fired                                                         |
+-------+------------+-----------------------------------------------------------------------------------+
| 5     | QP_ERROR   | an error was logged (section 5.5)                                                 |
+-------+------------+-----------------------------------------------------------------------------------+
| 6     | CMD_DONE   | a QP command finished                                                             |
+-------+------------+-----------------------------------------------------------------------------------+

5.4 AckReq interval
-------------------

ACKREQ_INTERVAL.LOG2 selects the PSN rule of section 8.4 for request packets inside a message. With 0 the rule
applies as written, so AckReq is set on a packet whose PSN bits [1:0] are 3. A value n from 1 to 12 sets
AckReq on every request packet whose PSN bits [n-1:0] are all ones, which is one PSN in 2^n. A write of 13 to
15 stores 12, because with a longer interval a single QP can spend all 4,096 PSN credits before any of its
packets asks for an acknowledgement. AckReq on LAST, ONLY and Read request packets does not depend on the
register. A QP sending a long message can hold up to 2^n - 1 credits without a requested acknowledgement, so
with n above 2 the block can stall until local ACK timeouts once more than 4,096 / (2^n - 1) QPs send such
messages at once. The register applies to packets decided after the write completes.

5.5 Error log
-------------

The error log keeps the last error of each kind, where the kind is the completion status s of the cause WQE,
from 1 to 6 (section 4.3). An error is logged when a QP is moved to error with a cause (section 10). A MODIFY
to ERROR has no cause and is not logged. Every logged error also sets INT_STATUS.QP_ERROR. The fields of an
entry are listed in the following table.

+------------+--------+-----------+-------------------------------------------------------------------------+
| Register   | Bits   | Field     | Meaning                                                                 |
+============+========+===========+=========================================================================+
| ERRs_QP    | 9:0    | QP        | the QP moved to error                                                   |
+------------+--------+-----------+-------------------------------------------------------------------------+
| ERRs_QP    | 30     | OVERRUN   | set when an error of this kind is logged while VALID is set, cleared by |
|            |        |           | writing one                                                             |
+------------+--------+-----------+-------------------------------------------------------------------------+
| ERRs_QP    | 31     | VALID     | set when an error is logged, cleared by writing one                     |
+------------+--------+-----------+-------------------------------------------------------------------------+
| ERRs_PSN   | 23:0   | PSN       | the PSN of the error, table below                                       |
+------------+--------+-----------+-------------------------------------------------------------------------+

A logged error replaces the entry's QP and PSN and sets VALID, even in the cycle of a clearing write. The PSN
of each kind is listed in the following table.

+-----------+----------------------+---------------------------------------------------------------------+
| Status s  | Kind                 | ERRs_PSN                                                            |
+===========+======================+=====================================================================+
| 1         | LOCAL_ACCESS_ERROR   | first PSN of the cause WQE's message                                |
+-----------+----------------------+---------------------------------------------------------------------+
| 2, 3, 4   | REMOTE_*             | PSN of the NAK                                                      |
+-----------+----------------------+---------------------------------------------------------------------+
| 5         | RETRY_EXCEEDED       | oldest unacknowledged PSN of the QP                                 |
+-----------+----------------------+---------------------------------------------------------------------+
| 6         | RNR_RETRY_EXCEEDED   | PSN of the last RNR NAK                                             |
+-----------+----------------------+---------------------------------------------------------------------+

5.6 Counters
------------

Counters are 32-bit, reset to zero and wrap. A NAK is counted by its kind when it is accepted, and a NAK that
is dropped counts only as a drop. CNT_BYTES_LO and CNT_BYTES_HI form a 64-bit count of frame bytes from the
Ethernet destination address through the ICRC. A read of CNT_BYTES_LO captures the high word, and a read of
CNT_BYTES_HI returns the captured value, so software reads the low word first.

Two counts depend on an order that the ports do not show. A sequence error NAK accepted before the QP_CMD
write of a MODIFY to ERROR of its QP may act before the error move, and then it counts in CNT_NAK_SEQ and its
discarded PSNs count in CNT_RETX although they are not sent again. It may also act after the move, and then
it is dropped and counted only in CNT_ACK_DROP_STATE. Whether an ACK past the last request on the wire is cut
back to the live PSN or acknowledges in full depends on check-in timing, so a later copy of it may or may not
count in CNT_ACK_DROP_WINDOW.

The counters are listed in the following table.

+----------+-----------------------+---------------------------------------------------------------------+
| Address  | Name                  | Counts                                                              |
+==========+=======================+=====================================================================+
| 0x0100   | CNT_FRAMES            | frames sent                                                         |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0104   | CNT_QPC_ACCESS        | QP context RAM accesses                                             |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0108   | CNT_REC_DROP          | records dropped for an unknown type                                 |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x010C   | CNT_ACK_DROP_WINDOW   | ACK and READ_RSP records dropped because their PSN lies outside the |
|          |                       | window of section 9.4                                               |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0110   | CNT_ACK_DROP_STATE    | ACK and READ_RSP records dropped because their QP is not in RTS     |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0114   | CNT_CMPL              | completions written                                                 |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0118   | CNT_RETX              | request PSNs discarded by rewinds, which are sent again             |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x011C   | CNT_TIMEOUT           | local ACK timeouts                                                  |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0120   | CNT_RNR_WAIT          | RNR delays started                                                  |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0124   | CNT_NAK_SEQ           | sequence error NAKs, implied ones included                          |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0128   | CNT_NAK_RNR           | RNR NAKs                                                            |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x012C   | CNT_NAK_REMOTE_ACCESS | remote access error NAKs                                            |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0130   | CNT_NAK_INVALID_REQ   | invalid request NAKs                                                |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0134   | CNT_NAK_REMOTE_OP     | remote operational error NAKs                                       |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x0138   | CNT_BYTES_LO          | frame bytes sent, bits [31:0]                                       |
+----------+-----------------------+---------------------------------------------------------------------+
| 0x013C   | CNT_BYTES_HI          | frame bytes sent, bits [63:32] as captured by the last read of      |
|          |                       | CNT_BYTES_LO                                                        |
+----------+-----------------------+---------------------------------------------------------------------+

6. QP context
=============

The QP context is a 512-bit word, read and written as QP_DATA0..15. Bit 0 is QP_DATA0 bit 0. The fields are
listed in the following table.

+-----------+------+-----------------+----------------------------------------------------------------+
| Bits      | Size | Field           | Meaning                                                        |
+===========+======+=================+================================================================+
| 2:0       | 3    | state           | 0 RESET, 1 INIT, 2 RTR, 3 RTS, 6 ERROR. Software must not      |
|           |      |                 | write 4, 5 or 7, by a WRITE or a MODIFY                        |
+-----------+------+-----------------+----------------------------------------------------------------+
| 5:3       | 3    | pmtu            | 1 = 256, 2 = 512, 3 = 1024, 4 = 2048, 5 = 4096 bytes           |
+-----------+------+-----------------+----------------------------------------------------------------+
| 29:6      | 24   | dest_qpn        | destination QP number                                          |
+-----------+------+-----------------+----------------------------------------------------------------+
| 45:30     | 16   | pkey            | partition key                                                  |
+-----------+------+-----------------+----------------------------------------------------------------+
| 93:46     | 48   | dst_mac         | destination MAC, [47:40] first on the wire                     |
+-----------+------+-----------------+----------------------------------------------------------------+
| 125:94    | 32   | src_ip          | IPv4 source, [31:24] first on the wire                         |
+-----------+------+-----------------+----------------------------------------------------------------+
| 157:126   | 32   | dst_ip          | IPv4 destination                                               |
+-----------+------+-----------------+----------------------------------------------------------------+
| 173:158   | 16   | udp_sport       | UDP source port                                                |
+-----------+------+-----------------+----------------------------------------------------------------+
| 181:174   | 8    | tos             | IPv4 TOS (DSCP and ECN)                                        |
+-----------+------+-----------------+----------------------------------------------------------------+
| 185:182   | 4    | weight          | scheduling weight minus one (1 to 16)                          |
+-----------+------+-----------------+----------------------------------------------------------------+
| 190:186   | 5    | cqn             | completion queue, 0 to 31                                      |
+-----------+------+-----------------+----------------------------------------------------------------+
| 246:191   | 56   | ring_base       | send queue ring address bits [63:8]                            |
+-----------+------+-----------------+----------------------------------------------------------------+
| 250:247   | 4    | ring_log_size   | log2 of the ring size in slots, 4 to 15                        |
+-----------+------+-----------------+----------------------------------------------------------------+
| 255:251   | 5    | timeout         | local ACK timeout code                                         |
+-----------+------+-----------------+----------------------------------------------------------------+
| 258:256   | 3    | retry_cnt       | transport retry count                                          |
+-----------+------+-----------------+----------------------------------------------------------------+
| 261:259   | 3    | rnr_retry       | RNR retry count, 7 is unlimited                                |
+-----------+------+-----------------+----------------------------------------------------------------+
| 266:262   | 5    | max_rd          | outstanding Read request limit, 1 to 16, 0 and above 16 are 16 |
+-----------+------+-----------------+----------------------------------------------------------------+
| 282:267   | 16   | ip_csum_part    | computed by the block (section 8.2)                            |
+-----------+------+-----------------+----------------------------------------------------------------+
| 378:283   | 96   | reserved        | written as zero                                                |
+-----------+------+-----------------+----------------------------------------------------------------+
| 402:379   | 24   | horizon         | send state: live PSN before the rewind that started a replay   |
+-----------+------+-----------------+----------------------------------------------------------------+
| 403       | 1    | replay          | send state: a replay is running (section 10)                   |
+-----------+------+-----------------+----------------------------------------------------------------+
| 435:404   | 32   | sge_ofs         | send state: offset in the current SGE                          |
+-----------+------+-----------------+----------------------------------------------------------------+
| 439:436   | 4    | sge_idx         | send state: current SGE                                        |
+-----------+------+-----------------+----------------------------------------------------------------+
| 471:440   | 32   | msg_ofs         | send state: bytes of the head message already sent             |
+-----------+------+-----------------+----------------------------------------------------------------+
| 487:472   | 16   | wqe_idx         | send state: ring index of the head WQE                         |
+-----------+------+-----------------+----------------------------------------------------------------+
| 511:488   | 24   | psn             | send state: next PSN to send                                   |
+-----------+------+-----------------+----------------------------------------------------------------+

Only the block advances the send state. A READ returns the send state as of the QP's last check-in.

7. Records
==========

Records share one 256-bit layout, listed in the following table. A field that a type does not use is
ignored.

+--------+------+-------------+-------------------------------------------------------------------+
| Byte   | Size | Field       | Use                                                               |
+========+======+=============+===================================================================+
| 0      | 1    | rtype       | record type, table below                                          |
+--------+------+-------------+-------------------------------------------------------------------+
| 1      | 1    | syndrome    | AETH syndrome                                                     |
+--------+------+-------------+-------------------------------------------------------------------+
| 2      | 2    | qpn         | local QP number, bits [9:0]                                       |
+--------+------+-------------+-------------------------------------------------------------------+
| 4      | 3    | psn         | PSN                                                               |
+--------+------+-------------+-------------------------------------------------------------------+
| 8      | 3    | msn         | MSN                                                               |
+--------+------+-------------+-------------------------------------------------------------------+
| 12     | 1    | bth_opcode  | BTH opcode of a received Read response                            |
+--------+------+-------------+-------------------------------------------------------------------+
| 16     | 8    | addr        | local bus address of Read response data                           |
+--------+------+-------------+-------------------------------------------------------------------+
| 24     | 4    | length      | Read response length in bytes                                     |
+--------+------+-------------+-------------------------------------------------------------------+
| 28     | 4    | lkey        | lkey for the Read response data reads                             |
+--------+------+-------------+-------------------------------------------------------------------+

The record types are listed in the following table. Records of any other type are dropped and counted in
CNT_REC_DROP.

+------+-----------+----------------------------------------------------------------------------------+
| Type | Name      | Meaning                                                                          |
+======+===========+==================================================================================+
| 1    | ACK       | an ACK or NAK was received for this QP: syndrome and PSN from its AETH and BTH   |
+------+-----------+----------------------------------------------------------------------------------+
| 2    | READ_RSP  | a Read response packet was received: PSN, bth_opcode, and the syndrome when it   |
|      |           | carried an AETH                                                                  |
+------+-----------+----------------------------------------------------------------------------------+
| 3    | BUILD_ACK | send an ACK with this PSN, MSN and syndrome                                      |
+------+-----------+----------------------------------------------------------------------------------+
| 4    | BUILD_RD  | send a Read response of ``max(1, ceil(length / MTU))`` packets                   |
+------+-----------+----------------------------------------------------------------------------------+

ACK and READ_RSP records go to a queue of the retransmit unit, and build commands to a 64-entry response
queue. The port holds up to two accepted records ahead of the split, and one record is accepted per cycle
while neither queue is full. ``tready`` is driven from registers, so it never depends on ``tdata`` or
``tvalid`` in the same cycle. It is low in a cycle only in the following cases:

- The port holds two records at the start of the cycle. It fills only while its oldest record is an ACK or
  READ_RSP record waiting for the retransmit unit's queue, which is full.
- The room flag is clear, and the record offered is a build command or was not already offered in the
  previous cycle.

The room flag is set in a cycle when the response queue's free entries at its start, not counting an entry
freed in the previous cycle, exceed the build commands accepted and not yet queued. A build command is
therefore accepted only while the response queue has a free entry for it after the build commands already
accepted and not yet queued, and ``tready`` may stay low for one cycle after an entry frees. While the flag
is clear, any other record is refused in the first cycle it is offered and accepted in the next, unless the
port holds two records, so such records are accepted at most every second cycle. The port relies on
``tdata`` staying stable while ``tvalid`` is high and ``tready`` is low, as AXI4-Stream requires.

RSP_FREE reads 64 less the commands in the response queue. A build command is written to the queue at the
earliest in the cycle after its acceptance, and later while an ACK record ahead of it waits at the port.
RSP_FREE counts it from the next cycle until the segmenter starts on it, so it does not count the at most
two build commands held at the port.
The record source must keep at most 64 build commands outstanding, counted from acceptance until their
first packet has been issued. With that rule, build commands never hold ACK records back. A source that
sends a build command only while RSP_FREE, less two and less the commands it sent since reading it, is above
zero never has a build command refused for want of room.

8. Packets
==========

8.1 Frame layout
----------------

Every frame is Ethernet II, IPv4 without options, UDP and the InfiniBand base transport header (BTH),
followed by at most one extended header, the payload, PadCnt zero bytes and the 4-byte ICRC. The fields are
listed in the following table, with byte offsets in the frame and values in network byte order.

+--------+------+----------------+----------------------------------------------------------------+
| Offset | Size | Field          | Value                                                          |
+========+======+================+================================================================+
| 0      | 6    | destination    | context dst_mac                                                |
+--------+------+----------------+----------------------------------------------------------------+
| 6      | 6    | source         | SRC_MAC                                                        |
+--------+------+----------------+----------------------------------------------------------------+
| 12     | 2    | EtherType      | 0x0800                                                         |
+--------+------+----------------+----------------------------------------------------------------+
| 14     | 1    | version, IHL   | 0x45                                                           |
+--------+------+----------------+----------------------------------------------------------------+
| 15     | 1    | TOS            | context tos                                                    |
+--------+------+----------------+----------------------------------------------------------------+
| 16     | 2    | total length   | frame length minus 14                                          |
+--------+------+----------------+----------------------------------------------------------------+
| 18     | 2    | identification | 0                                                              |
+--------+------+----------------+----------------------------------------------------------------+
| 20     | 2    | flags, offset  | 0x4000 (DF)                                                    |
+--------+------+----------------+----------------------------------------------------------------+
| 22     | 1    | TTL            | IP_TTL                                                         |
+--------+------+----------------+----------------------------------------------------------------+
| 23     | 1    | protocol       | 17                                                             |
+--------+------+----------------+----------------------------------------------------------------+
| 24     | 2    | checksum       | IPv4 header checksum                                           |
+--------+------+----------------+----------------------------------------------------------------+
| 26     | 8    | addresses      | context src_ip, dst_ip                                         |
+--------+------+----------------+----------------------------------------------------------------+
| 34     | 2    | UDP source     | context udp_sport                                              |
+--------+------+----------------+----------------------------------------------------------------+
| 36     | 2    | UDP dest       | 4791                                                           |
+--------+------+----------------+----------------------------------------------------------------+
| 38     | 2    | UDP length     | frame length minus 34                                          |
+--------+------+----------------+----------------------------------------------------------------+
| 40     | 2    | UDP checksum   | 0                                                              |
+--------+------+----------------+----------------------------------------------------------------+
| 42     | 1    | BTH opcode     | table in section 8.3                                           |
+--------+------+----------------+----------------------------------------------------------------+
| 43     | 1    | SE, M, Pad,    | SE in bit 7, MigReq 1 in bit 6, PadCnt in bits 5:4, TVer 0     |
|        |      | TVer           |                                                                |
+--------+------+----------------+----------------------------------------------------------------+
| 44     | 2    | P_Key          | context pkey                                                   |
+--------+------+----------------+----------------------------------------------------------------+
| 46     | 1    | FECN, BECN,    | 0                                                              |
|        |      | reserved       |                                                                |
+--------+------+----------------+----------------------------------------------------------------+
| 47     | 3    | DestQP         | context dest_qpn                                               |
+--------+------+----------------+----------------------------------------------------------------+
| 50     | 1    | AckReq         | AckReq in bit 7, reserved 0                                    |
+--------+------+----------------+----------------------------------------------------------------+
| 51     | 3    | PSN            | packet sequence number                                         |
+--------+------+----------------+----------------------------------------------------------------+
| 54     | 16   | RETH           | virtual address (8), rkey (4), DMA length (4), when present    |
+--------+------+----------------+----------------------------------------------------------------+
| 54     | 4    | AETH           | syndrome (1), MSN (3), when present                            |
+--------+------+----------------+----------------------------------------------------------------+

The header is 54 bytes with the BTH only, 58 with an AETH and 70 with a RETH. The payload follows the header,
then PadCnt zero bytes, where ``PadCnt = (4 - payload length mod 4) mod 4``, then the ICRC.

8.2 IPv4 checksum
-----------------

The IPv4 header checksum is the ones' complement of the ones' complement sum of the header's 16-bit words,
as usual. The block keeps ``ip_csum_part``, the folded ones' complement sum of 0x4500 + tos, 0x4000, 0x0011,
and the four 16-bit halves of src_ip and dst_ip, in the QP context. Each packet adds the TTL in the upper
byte and the total length.

8.3 Opcodes
-----------

The BTH opcodes the block sends and the extended headers they carry are listed in the following table (the
InfiniBand Architecture Specification Volume 1, section 9.2, RC opcodes).

+--------+------------------------------+---------+-------------------------------------------------+
| Opcode | Name                         | Ext.    | Used for                                        |
+========+==============================+=========+=================================================+
| 0x00   | SEND_FIRST                   | \-      | Send, first of several packets                  |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x01   | SEND_MIDDLE                  | \-      | Send, neither first nor last                    |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x02   | SEND_LAST                    | \-      | Send, last of several packets                   |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x04   | SEND_ONLY                    | \-      | Send of one packet, also zero length            |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x06   | RDMA_WRITE_FIRST             | RETH    | Write, first of several packets                 |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x07   | RDMA_WRITE_MIDDLE            | \-      | Write, neither first nor last                   |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x08   | RDMA_WRITE_LAST              | \-      | Write, last of several packets                  |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x0A   | RDMA_WRITE_ONLY              | RETH    | Write of one packet, also zero length           |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x0C   | RDMA_READ_REQUEST            | RETH    | Read request, no payload                        |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x0D   | RDMA_READ_RESPONSE_FIRST     | AETH    | built Read response, first of several           |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x0E   | RDMA_READ_RESPONSE_MIDDLE    | \-      | built Read response, middle                     |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x0F   | RDMA_READ_RESPONSE_LAST      | AETH    | built Read response, last                       |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x10   | RDMA_READ_RESPONSE_ONLY      | AETH    | built Read response of one packet               |
+--------+------------------------------+---------+-------------------------------------------------+
| 0x11   | ACKNOWLEDGE                  | AETH    | built ACK                                       |
+--------+------------------------------+---------+-------------------------------------------------+

A RETH carries ``remote_addr`` plus the offset of the request, the WQE's rkey as it is, and the DMA length:
the whole message length on a Write FIRST or ONLY packet, and the length requested on a Read request.

8.4 Header flags
----------------

AckReq is set on every LAST and ONLY request packet, on every Read request, and on every request packet
whose PSN bits selected by ACKREQ_INTERVAL (section 5.4) are all ones, which are bits [1:0] at reset. The last rule makes the responder acknowledge inside long messages, so
that credits return before a message ends. SE is set on a Send LAST or ONLY packet whose WQE has the SOLICITED
flag. Response packets (ACK, Read response) have AckReq and SE clear.

8.5 ICRC
--------

The ICRC is the CRC-32 of IEEE 802.3 (reflected, initial value 0xFFFFFFFF, final inversion) over eight bytes
of 0xFF, standing in for the LRH, followed by the frame from byte 14 up to the last pad byte, with these
bytes replaced by 0xFF: TOS (frame byte 15), TTL (22), header checksum (24, 25), UDP checksum (40, 41) and
BTH byte 46. The 32-bit result is sent least significant byte first, as scapy's RoCE layer writes it (Annex
A17, section A17.4.1).

9. Transmit behaviour
=====================

9.1 Scheduling
--------------

A QP is eligible for a packet grant when it is in RTS, its head WQE is complete in the WQE buffer, it is not
held by a command or by recovery, no earlier packet of it is between grant and check-in, CTRL.ENABLE is set,
and a PSN credit is free. Among eligible QPs the scheduler grants by weighted round robin. In a round each QP
receives up to its weight (1 to 16) of grants. A QP that has spent its weight waits for the next round. The
round ends when no QP that has work and is neither held nor blocked remains unspent. QPs that are busy with a
granted packet still count as unspent in the round, so heavy QPs keep their share. One grant is one packet.

Each QP's packets are issued in PSN order, one at a time, so one QP alone sends one packet per pipeline loop
(about ten cycles plus one per host read). Packets of different QPs interleave at up to one packet every two
cycles.

9.2 Segmentation
----------------

A Send or Write of length L is sent as ``max(1, ceil(L / MTU))`` packets. Every packet but the last carries
exactly MTU bytes. The packets are numbered with consecutive PSNs from the QP's send PSN, modulo 2^24. A
zero-length Send or Write is one ONLY packet with no payload. The payload of a packet is the message's bytes
at its offset, taken from the inline data or from the SGE list in order.

A Read of length L is sent as one or more Read requests. Each request takes one PSN per expected response
packet, ``max(1, ceil(len / MTU))``, and its PSN is the first of them. A request asks for at most 256
responses and at most as many as there are free PSN credits when it is built, and never less than one. When a
request covers less than the remaining length, the next request of the same WQE asks for the rest from the
following remote address, on a later grant. Every request carries a RETH. The WQE completes once.

Build commands are sent in the order received, interleaved with requests. An ACK is one ACKNOWLEDGE packet
with the command's PSN, MSN and syndrome. A Read response of length L is ``max(1, ceil(L / MTU))`` packets
with PSNs from the command's PSN, payload read from ``addr`` with ``lkey`` at the QP's MTU, and an AETH with
the command's syndrome and MSN on FIRST, LAST and ONLY. Build commands take no PSN credit and do not change
the QP's send state.

9.3 PSN credits
---------------

At most 4,096 request PSNs are unacknowledged across all QPs. A PSN credit is taken for every request packet
and for every expected Read response. Credits return when an ACK or Read response acknowledges PSNs, when a
rewind discards them, and when a QP enters error or reset. CREDIT_FREE reads the free count.

9.4 Acknowledgement and completion
----------------------------------

The block tracks each message from its first packet until its last PSN is acknowledged. An ACK record with
syndrome bits [7:5] equal to 0 and PSN p, where p lies in the window from the QP's oldest unacknowledged PSN
to the last PSN of its newest tracked message, acknowledges every PSN up to p. Acknowledged messages complete with status SUCCESS, in
WQE order. A Read completes only when its last response has been reported by a READ_RSP record. A READ_RSP
record at the expected response PSN acknowledges PSNs up to it like an ACK. ACK and READ_RSP records outside
the window, and records for a QP not in RTS, are dropped.

No record acknowledges a PSN at or past the QP's live PSN (the next PSN it sends), in a replay or not. An ACK
or NAK in the window that names a PSN at or past the live PSN is cut back to it, so that it acknowledges only
the PSNs before the live PSN. A READ_RSP at or past the live PSN is dropped.

Completions of one QP are written in WQE order. Completions of different QPs may interleave. A completion is
visible in host memory when its write response has returned.

9.5 Payload read errors
-----------------------

A payload read that returns an error response marks its packet failed, and a failed packet is not sent.
After a failed request packet, no later request packet of the same QP is sent before the QP's context is
written again, and the QP is moved to error with that packet's WQE as the cause (status
LOCAL_ACCESS_ERROR). A failed Read response packet is not reported, and a response packet is never withheld
by a failure.

The payload DMA never waits to report a failed packet, whatever recovery is under way. The retransmit unit
keeps one pending report per QP and moves the pending QPs to error one at a time, in round-robin order of QP
number, so the order of error moves across QPs is free. A report for a QP that already has one pending is
dropped, and the error move takes the pending report's WQE as the cause.

A QP command WRITE of the QP, and a MODIFY of it to RESET, discard its pending report, because the command
starts the QP afresh. The QP is not moved to error for the discarded report, and a report that follows the
command is taken as new, with its own WQE as the cause. A report is discarded when it reached the
retransmit unit before QP_CMD was written, and kept when it reached the unit after QP_CMD_STATUS.busy
cleared. For a report that arrives while the command is busy, either outcome is correct. The payload DMA
reports a failed packet in packet order, once the packets granted ahead of it have passed the payload DMA,
and a report reaches the unit in the cycle after it is offered. The exception is a report whose
error move has already started when the command reaches the retransmit unit. That move runs to its end and
writes the completions of an error move, the cause WQE with LOCAL_ACCESS_ERROR and the other posted WQEs
FLUSHED. A MODIFY to RESET is applied after the move. A WRITE is applied first, and the QP then ends in error
with that report's WQE as the cause. Software cannot tell which case a command met, so it must accept both. A QP that a MODIFY to ERROR or RESET
has already taken out of RTS is never moved to error by a pending report, which is dropped when its turn
comes.

A pending report waits for its error move while any of the following holds:

- The retransmit unit works on another recovery. It holds one QP at a time, for a NAK or implied sequence
  error, an ACK timeout, a MODIFY to ERROR or RESET, or another QP's error move. An error move holds the
  unit from its hold request to its release, which takes the hold acknowledgement, the QP context read and
  write, the prefetch flush, and three cycles for each tracked message of the QP ahead of the cause WQE.
- A MODIFY to ERROR or RESET of any QP waits for the unit, because it goes ahead of pending reports.
- Pending reports of other QPs come first in round-robin order. The first pick after reset is the lowest
  pending QP number.
- A NAK recovery that holds the unit waits while a completion waits for a full CQ.

A test can therefore keep the report of QP q pending across a MODIFY to RESET, a WRITE and a new failed
packet of q by failing payload reads of many QPs numbered below q at the same time as q's first failure.
The MODIFY to RESET of q is then taken at the next free turn of the unit, ahead of the other QPs' moves,
and q's second report is moved after them.

10. Recovery
============

Recovery changes a QP's send state only while the QP is held: the scheduler stops granting the QP and
acknowledges the hold once its last granted packet has passed check-in. Packets already past check-in still
leave the block, ahead of any retransmitted packet, so the wire shows the PSN sequence running on and then
restarting exactly at the rewind PSN. The actions are listed in the following table.

+--------------------------------------+-------------------------------------------------------------+
| Event                                | Action                                                      |
+======================================+=============================================================+
| ACK or Read response, PSN p          | retire messages up to p, return credits, restart or stop    |
|                                      | the ACK timer                                               |
+--------------------------------------+-------------------------------------------------------------+
| sequence error NAK, PSN p            | acknowledge PSNs before p, decrement the retry count,       |
|                                      | rewind to p                                                 |
+--------------------------------------+-------------------------------------------------------------+
| RNR NAK, PSN p, timer code           | acknowledge PSNs before p, decrement the RNR retry count (7 |
|                                      | is unlimited), rewind to p and drop the QP's buffered WQEs  |
|                                      | at once, and block the QP, which sends and fetches nothing  |
|                                      | until the RNR delay expires                                 |
+--------------------------------------+-------------------------------------------------------------+
| remote access, invalid request or    | acknowledge PSNs before p, move the QP to error with the WQE|
| remote operational error NAK, PSN p  | holding p as the cause                                      |
+--------------------------------------+-------------------------------------------------------------+
| Read response past the expected PSN  | implied sequence error: as a sequence error NAK at the      |
|                                      | expected PSN, then ignore later out-of-order responses of   |
|                                      | that QP until the expected one arrives                      |
+--------------------------------------+-------------------------------------------------------------+
| local ACK timeout                    | decrement the retry count, rewind to the oldest             |
|                                      | unacknowledged PSN                                          |
+--------------------------------------+-------------------------------------------------------------+
| retry count exhausted                | move the QP to error, cause the oldest uncompleted WQE,     |
|                                      | status RETRY_EXCEEDED (RNR_RETRY_EXCEEDED for RNR)          |
+--------------------------------------+-------------------------------------------------------------+
| payload read error                   | move the QP to error, cause the failed packet's WQE         |
+--------------------------------------+-------------------------------------------------------------+
| MODIFY to ERROR                      | move the QP to error with no cause, every WQE flushed       |
+--------------------------------------+-------------------------------------------------------------+
| MODIFY to RESET                      | discard tracking, indices, slots, credits and timers, with  |
|                                      | no completions                                              |
+--------------------------------------+-------------------------------------------------------------+

A rewind to PSN p restarts the QP at the message holding p, at offset ``(p - first PSN) * MTU``, and
re-reads the payload from host memory. A Read rewound into its response range is reissued from p with the
remote address and length adjusted by the same offset. Moving a QP to error completes each acknowledged WQE
with SUCCESS, the cause WQE with its status, and every other posted WQE, including those posted later, with
FLUSHED, each exactly once and in order. The QP stays in error until software writes it again.

The local ACK timeout is 4.096 us times 2^timeout, and the RNR delay follows the RNR timer table of the
InfiniBand Architecture Specification Volume 1 (section 9.7.5.2.8). A timer fires no earlier than its
deadline and no later than one scan period after it. A QP may have at most ``max_rd`` Read requests
outstanding, counting split and reissued requests; a further Read waits until a request's last response
arrives.

The protocol models (Protocol models of go-back-N recovery, section 5) settled the following rules, which
the block follows.

- A local ACK timeout or an implied sequence error starts a replay whose horizon is the live PSN before the
  rewind. A rewind during a replay keeps it and moves the horizon on if the live PSN is further. The replay
  ends when the oldest unacknowledged PSN reaches the horizon. During a replay the window of section 9.4
  runs at least to the PSN before the horizon, also while nothing is tracked. A NAK in that window that is
  not out of order (next rule) is therefore acted on with an empty list, and a remote error NAK then takes
  the WQE that starts at the live PSN as its cause.
- During a replay a Read request that starts before the horizon asks for exactly one response.
- A NAK of any kind whose PSN is past the expected response of the oldest incomplete Read is an implied
  sequence error at the expected PSN, and has no other effect. Once an implied sequence error or a timeout
  rewind has happened, later out-of-order ACKs, NAKs and responses of the QP are ignored until the expected
  response arrives or the replay ends. A Read is incomplete from its first request until its last response
  arrives, whether or not a rewind has freed its tracking entry. A Read that a rewind left unsent expects
  its next response at its first PSN, or at the rewind PSN when the rewind fell inside its responses, until
  its request is sent again. That PSN is at or past the live PSN, where the send state stands, so a NAK past
  it which passes the state, window, RNR wait and copy checks of section 10.4 only acknowledges the PSNs
  before the live PSN, whether or not records are being ignored, and is not counted. One with nothing to
  acknowledge is dropped at those checks without a hold, or at its recovery when the checks came before the
  rewind. The retransmit unit keeps the first PSNs of a QP's incomplete Reads, up to 16.
- A sequence error NAK at the PSN of the QP's last sequence error rewind, with no new PSN acknowledged since,
  is a copy and is dropped.
- The retry count and the RNR retry count reload from the QP context whenever an ACK or READ_RSP record
  acknowledges new PSNs.
- An RNR NAK rewinds to p at once, returning the discarded credits, and drops the QP's buffered WQEs. The
  expiry of the delay only unblocks the QP, and no ACK timeout is armed while it waits.
- After a rewind the hold is released only once the prefetch unit has applied the flush.
- For a MODIFY to ERROR the retransmit unit takes its own hold after the registers' hold, so queued issue
  records are applied before the error move. The registers keep their hold until the move has ended.

10.1 Replay and the Read limit
------------------------------

Every request packet sends an issue record to the retransmit unit, so that the unit follows the live PSN. A
message's first packet sends a message record, which the unit tracks, and every later Send or Write packet
sends a live record, which only moves the live PSN on. Every Read request, first, split or replayed, is
tracked as a request of its own and moves the live PSN past its last PSN.

While ``send.replay`` is set, a packet or Read request is before the horizon when ``(horizon - psn) mod 2^24``
is between 1 and 2^23 - 1. A Read request before the horizon asks for exactly one response of ``min(MTU,
remaining length)`` bytes and takes only the credit reserved at its grant. Every check-in writes the horizon
back unchanged and clears ``send.replay`` once the next PSN is no longer before the horizon.

The Read limit is kept by a gate in the scheduler. The segmenter sets the QP's gate for every Read request it
issues (first, split or replayed), before the QP can be granted again, and a gated QP is not granted. The
retransmit unit counts the QP's Read requests whose last response has not arrived. It clears the gate when it
has applied the request's issue record and the count is below ``max_rd``, or, for a QP at its limit, when a
request's last response arrives. While the gate is set the QP sends nothing, so a Send or Write behind a Read
at the limit also waits.

10.2 Flush, error flush and reset
---------------------------------

A flush from the retransmit unit to the prefetch unit names a QP, a ring index and a mode. Every mode drops
the QP's buffered WQE slots, and its WQE fetches in flight are discarded when they return. The modes are
listed in the following table.

+--------------+-------------------------------------------------------------------------------------------+
| Mode         | Effect                                                                                    |
+==============+===========================================================================================+
| rewind       | refetch from the index and send the WQEs again (sequence error, timeout). After an RNR    |
|              | NAK the QP holds no slots and fetches nothing while it waits, and it fetches from the     |
|              | index once the delay expires, including WQEs posted during the wait.                      |
+--------------+-------------------------------------------------------------------------------------------+
| error        | refetch from the index in flush mode: each complete WQE becomes one flush record          |
+--------------+-------------------------------------------------------------------------------------------+
| reset        | stop fetching for the QP; doorbells have no effect until the QP context is written again  |
+--------------+-------------------------------------------------------------------------------------------+

In flush mode every complete WQE of the QP becomes one flush record, in ring order, and its slots are freed
once the record is taken. A QP in flush mode is never reported to the scheduler as having work. WQEs posted
after the error are fetched and flushed the same way. Flush mode ends with a reset, a rewind or a context
WRITE of the QP. A flush record carries the QP, the ring index of the WQE's first slot, its slot count and its
opcode (WQE byte 0, with values above 2 taken as 0), and makes no QP context access. The retransmit unit
completes it with the recorded cause status when its index is the cause WQE, and as FLUSHED otherwise. At most
one flush record is offered at a time, so a full completion queue holds back the flush records of every QP.

10.3 Timers
-----------

A tick lasts TICK_PRESCALE clock cycles (0 counts as 1), and a new value applies from the next tick. The tick
counter runs only while a timer is armed. Each QP has at most one deadline, either its local ACK timeout of
4 x 2^timeout ticks or an RNR delay, which is the RNR timer table value rounded up to whole ticks of 1.024 us.
A new deadline replaces the old one. The deadline is the tick count at arming plus the delay plus one, so a
timer fires no earlier than ``delay x TICK_PRESCALE`` cycles after it was armed. A scanner visits the armed
QPs round robin with at most one deadline read in four cycles, so a timer fires no later than ``(delay + 1) x
TICK_PRESCALE`` cycles plus two scan rounds after it was armed, where a scan round takes 4 cycles per armed QP
and 2 per group of 32 QPs holding an armed one. The ACK timer of a QP is armed when its first message is
tracked, armed again when an acknowledgement retires PSNs and messages remain, and disarmed when none remain.
Moving a QP to error or reset disarms its timer.

10.4 Recovery details
---------------------

The completion status, syndrome and error log entry of an error move are given in the following table. The
syndrome is the NAK's when a NAK caused the error and zero otherwise. A MODIFY to ERROR has no cause, so every
WQE completes FLUSHED and nothing is logged.

+---------------------------+-------------------------------+------------------------------------------------+
| Cause                     | Cause WQE                     | Error log PSN                                  |
+===========================+===============================+================================================+
| remote error NAK at p     | the WQE holding p             | p                                              |
+---------------------------+-------------------------------+------------------------------------------------+
| retries spent             | the oldest uncompleted WQE    | the oldest unacknowledged PSN after the NAK's  |
|                           |                               | implied acknowledgement                        |
+---------------------------+-------------------------------+------------------------------------------------+
| RNR retries spent         | the oldest uncompleted WQE    | the RNR NAK's PSN                              |
+---------------------------+-------------------------------+------------------------------------------------+
| payload read error        | the failed packet's WQE       | the first PSN of that WQE's oldest tracked     |
|                           |                               | message, or the oldest unacknowledged PSN      |
|                           |                               | when it is not tracked                         |
+---------------------------+-------------------------------+------------------------------------------------+

A retry count that is already zero when a sequence error NAK, a timeout or an implied sequence error is
accepted moves the QP to error, and otherwise the count is decremented, so ``retry_cnt`` retries are made.
An RNR retry count of 7 is never decremented. An error or reset move writes state ERROR or RESET and clears
``send.replay`` in the QP context, and returns the credits from the context's send PSN back to the oldest
unacknowledged PSN.

Records and events that find a QP in no state to take them are handled as follows.

- A NAK is checked against its QP's state, the window of section 9.4, an RNR wait and the copy rule before any
  hold, and a NAK that fails the check is dropped without a hold. ACK, READ_RSP and NAK records for a QP not
  in RTS are dropped and counted in CNT_ACK_DROP_STATE.
- A payload read error of a QP not in RTS is ignored, and so is a flush record of a QP not in ERROR.
- An ACK timer expiry with nothing tracked, during an RNR wait or for a QP not in RTS is dropped after its
  hold. An RNR timer expiry of a QP not waiting is dropped.
- Any NAK during an RNR wait is dropped and counted in CNT_ACK_DROP_WINDOW, and so is a copy of a sequence
  error NAK, which leaves the retry count alone. A NAK with a code this block does not define (syndrome bits
  [7:5] not 001 or 011, or 011 with a code above 4) is dropped without a hold or a count.
- A MODIFY to ERROR of a QP already in error does nothing. A MODIFY to INIT, RTR or RTS records the state.
  A context WRITE of a QP with nothing tracked starts it afresh, and lifts the block and Read gate of a QP
  that was in error or in an RNR wait.

An implied sequence error counts once in CNT_NAK_SEQ, whether an ACK, a READ_RSP or a NAK raised it, and a
NAK that raises one is not counted by its own kind. While out-of-order records are ignored after an implied sequence
error or a timeout, such a record still acknowledges the PSNs before the incomplete Read and has no other
effect. An ACK cut back to the live PSN with nothing left to acknowledge is not counted as a drop, and a
READ_RSP dropped at or past the live PSN is counted in CNT_ACK_DROP_WINDOW. The recovery of a NAK is cut
back against the live PSN as it stands when the recovery runs, so a NAK cut back at its check is taken
uncut once the live PSN has passed it, and a rewind in between cuts it back further. No replay starts when
the horizon equals the rewind PSN.

The retransmit unit queues up to eight ACK and READ_RSP records, counting the ones it is working on, so
``tready`` for them is low only while eight are queued. With completions flowing, a record that retires n
messages (n at least one) occupies the retirement walk for 2n + 1 cycles. It takes 2n + 2 cycles when an
issue record used the tracking ports as the record entered the walk, and 2n + 3 when a Read extension's pool
write also defers its first read. A record of another QP follows it at once, so records of different QPs that
each retire one message are taken one every 3 cycles. A record of the same QP as the one before it takes that
one's row as it is written, and starts 5 cycles after it. A record that acknowledges nothing new, or is
dropped, takes one cycle. Issue records go first, and no ACK record starts while a configuration, a recovery,
an RNR expiry or a flush record waits for the unit. A MODIFY to ERROR or RESET waits from the cycle in which
the unit takes it until its move ends, the wait for its hold included.

A recovery job, an RNR expiry and a flush record each run alone, and are taken only once the record pipeline
is empty. While one of them waits, at most four issue records are picked ahead of it. After the fourth, no
issue record is picked until the pipeline has drained and the job has been taken. Issue records of one QP
are picked one every 3 cycles and those of different QPs one every 2 cycles, so a job that waits only for
issue records is taken within 12 cycles. Issue records are picked again once the job has left the
pipeline. Meanwhile the issue queue can fill and the segmenter waits for it. This cannot block the job, because
draining the pipeline needs nothing from the segmenter, and a recovery job is only ever waiting once its
QP's HOLD_ACK has been applied. Recovery jobs go before RNR expiries, and RNR expiries before flush records.

A NAK whose check passes stays at the head of the queue until its recovery ends, and holds the ACK path for
its check (about 4 cycles), its hold acknowledgement, about 35 cycles of recovery steps, its retirement walk,
the QP context read and write and the prefetch flush. While a completion waits for a full CQ, no record in
the ACK queue starts and no hold for a NAK starts, so the ACK path stops until software frees an entry.

Between two releases of a hold of the retransmit unit, an ACK or READ_RSP record waits at the record port
for at most 999 counted cycles, whatever the traffic. A release starts the count again, because the recovery
of another QP can come first, so recoveries of other QPs that follow one another can hold a record at the
port for longer. The count leaves out cycles in which the segmenter's outputs or the completion path are stalled, a completion is
offered by the retransmit unit, the unit waits on the QP context store or the prefetch unit, a flush record is
offered, an RNR expiry waits for the unit, or the unit searches a QP's list for the WQE of a payload read
error (three cycles for each entry ahead of that WQE). The top level asserts the bound, and the
retransmit unit asserts that no more than four issue records pass a waiting job. In the top-level tests
(``python3 dv/run.py top --wait-figures``) the longest count is 33 cycles, and the longest wait of a job at
the pick stage, from the cycle in which it can be taken, is 39 cycles, by a flush record behind a recovery.

The longest wait is a NAK at the head of a full ACK queue, which waits for its hold and then for its
recovery. Nothing older than the head is in the record pipeline, and every other recovery ends in a release.
A retired entry that completes a WQE offers a completion, so only Read requests that do not end their WQE
(at most 16, the largest ``max_rd``) are counted in the walk. The steps are listed in the following table.

+--------------------------------------------------------------------------+--------+
| Step                                                                     | Cycles |
+==========================================================================+========+
| issue records of the NAK's QP queued ahead of it (8, three cycles each)  | 24     |
+--------------------------------------------------------------------------+--------+
| NAK in P, A, C and B                                                     | 4      |
+--------------------------------------------------------------------------+--------+
| DECIDE, window check registered, hold request                            | 3      |
+--------------------------------------------------------------------------+--------+
| hold acknowledgement to the retransmit unit                              | 882    |
+--------------------------------------------------------------------------+--------+
| issue records ahead of the HOLD_ACK in the issue queue (7, three cycles  | 22     |
| each) and the held bit                                                   |        |
+--------------------------------------------------------------------------+--------+
| issue records of other QPs picked ahead of the waiting recovery job (4,  | 12     |
| three cycles each)                                                       |        |
+--------------------------------------------------------------------------+--------+
| recovery job in P, A, C, B and DECIDE                                    | 5      |
+--------------------------------------------------------------------------+--------+
| walk over 16 entries that complete nothing (2n + 3)                      | 35     |
+--------------------------------------------------------------------------+--------+
| FINISH, HEAD, head entry read, CTX, TRUNC, APPLY and RELEASE             | 12     |
+--------------------------------------------------------------------------+--------+
| total                                                                    | 999    |
+--------------------------------------------------------------------------+--------+

A hold of a QP is acknowledged to the retransmit unit within 882 cycles and to the registers within 509
cycles, not counting cycles in which the segmenter's outputs or the completion path are stalled. Both bounds
are derived in Protocol models of go-back-N recovery, section 3, from the walk time of a request packet of 14
SGEs. The longest case is a hold that arrives just after the QP's own packet was granted, with the segmenter
full of request packets whose SGEs each start on the last byte of a 512-byte block. The top level asserts
both bounds. The longest retransmit hold seen in the top-level tests (``make test``, ``tests/test_holds``)
is 270 cycles, with twelve QPs sending such packets and one request lost.

11. Ordering and contention
===========================

The following table states the outcome wherever two requests can meet on one QP, slot, tag or queue.

+-----------------------------------------------+---------------------------------------------------+
| Meeting                                       | Outcome                                           |
+===============================================+===================================================+
| two doorbells of one QP                       | applied in order; the producer index is the last  |
|                                               | value written                                     |
+-----------------------------------------------+---------------------------------------------------+
| doorbell and fetch of the same QP             | the fetch uses the producer index as of its ring  |
|                                               | table read; a later doorbell fetches again        |
+-----------------------------------------------+---------------------------------------------------+
| WQE fetches of one QP returning out of order  | slots are linked in ring order at issue; a WQE is |
|                                               | sent only when all its slots arrived              |
+-----------------------------------------------+---------------------------------------------------+
| grant and hold of the same QP in one cycle    | the grant is cancelled, the hold is acknowledged  |
|                                               | after every earlier grant has checked in          |
+-----------------------------------------------+---------------------------------------------------+
| two packets of one QP                         | never in the pipeline together; the second grant  |
|                                               | sees the first one's send state and head WQE      |
+-----------------------------------------------+---------------------------------------------------+
| QP command and traffic on the same QP         | the command waits for its hold acknowledgement    |
+-----------------------------------------------+---------------------------------------------------+
| two QP commands                               | the second starts after the retransmit unit has   |
|                                               | applied the first (section 5.2)                   |
+-----------------------------------------------+---------------------------------------------------+
| packets of different QPs                      | leave in grant order                              |
+-----------------------------------------------+---------------------------------------------------+
| build commands and request grants             | a response packet and a request grant take turns  |
|                                               | whenever both can be issued; build commands are   |
|                                               | sent in the order accepted, all packets of one    |
|                                               | before the next; bound in section 11.1            |
+-----------------------------------------------+---------------------------------------------------+
| issue record and ACK record of one QP         | every issue record already sent is applied before |
|                                               | the next ACK record                               |
+-----------------------------------------------+---------------------------------------------------+
| ACK or READ_RSP record and a MODIFY of its QP | a record accepted before the QP_CMD write or      |
|                                               | while the command is busy may act before the      |
|                                               | move, and its WQEs then complete with SUCCESS,    |
|                                               | also under a MODIFY to RESET; a record accepted   |
|                                               | after busy clears finds the new state             |
+-----------------------------------------------+---------------------------------------------------+
| completions of different QPs                  | order free                                        |
+-----------------------------------------------+---------------------------------------------------+
| completions of one QP                         | WQE order                                         |
+-----------------------------------------------+---------------------------------------------------+
| two completions to one CQ                     | consecutive CQE slots in the order produced       |
+-----------------------------------------------+---------------------------------------------------+
| payload reads returning out of order          | each lands in its own reorder region; a packet is |
|                                               | sent once all its reads returned                  |
+-----------------------------------------------+---------------------------------------------------+
| software CI write and a completion to the     | the completion sees the CI before or after the    |
| same CQ                                       | write; either is correct                          |
+-----------------------------------------------+---------------------------------------------------+

11.1 Request packets ahead of a response
----------------------------------------

Packets leave the frame output in the order in which the segmenter issues them. The segmenter issues at most
one packet per cycle, either the next packet of the oldest build command or the next request grant, and the
two take turns whenever both can be issued. Between the acceptance of a build command on the record input
and the acceptance of the first beat of its first response packet on the frame output, the first beats of at
most ``46 + R + C + 7M + W`` request packets are accepted. The terms are counted at the cycle of acceptance
and are listed in the following table.

+------+-------------------------------------------------------------------------------------------------+
| Term | Count                                                                                           |
+======+=================================================================================================+
| R    | response packets of earlier build commands whose first beat has not been accepted               |
+------+-------------------------------------------------------------------------------------------------+
| C    | earlier build commands with at least one such packet                                            |
+------+-------------------------------------------------------------------------------------------------+
| M    | earlier BUILD_RD commands longer than 256 bytes whose first beat has not been accepted          |
+------+-------------------------------------------------------------------------------------------------+
| W    | cycles after the acceptance until ``tready`` of the record input is next high, if the record    |
|      | accepted just before the command is an ACK or READ_RSP record, and 0 otherwise                  |
+------+-------------------------------------------------------------------------------------------------+

The bound is the sum of the request packets that can come ahead of the response at each step, given in the
following table.

+-----------------------------------------------------------------------------------------+----------+
| Step                                                                                    | Packets  |
+=========================================================================================+==========+
| granted before the acceptance and not yet begun (pipeline table below)                  | 40       |
+-----------------------------------------------------------------------------------------+----------+
| command passed from the record input to an idle response stage (five cycles), and the   | 6        |
| grant in turn ahead of its first packet                                                 |          |
+-----------------------------------------------------------------------------------------+----------+
| one grant in turn ahead of every earlier response packet                                | R        |
+-----------------------------------------------------------------------------------------+----------+
| one grant in the cycle that loads the next command from the response queue              | C        |
+-----------------------------------------------------------------------------------------+----------+
| grants while a BUILD_RD command over 256 bytes waits for the MTU from the context of    | 7M       |
| its first packet, limited by the eight context slots, one of which that packet holds    |          |
+-----------------------------------------------------------------------------------------+----------+
| grants while the command waits at the record input behind an ACK or READ_RSP record,    | W        |
| which happens only while the retransmit unit's ACK queue is full                        |          |
+-----------------------------------------------------------------------------------------+----------+

A packet that has been granted is held at one of the places in the following table until its first beat is
accepted. Each place counts request and response packets together, and a packet's payload reads in the
payload DMA belong to a packet counted by its header.

+---------------------------------------------------------------+---------+--------------------------------+
| Place                                                         | Packets | Limit                          |
+===============================================================+=========+================================+
| segmenter, grant to Decide                                    | 8       | context slots                  |
+---------------------------------------------------------------+---------+--------------------------------+
| segmenter, Decide to the header output                        | 8       | two Decide stages, side queue  |
|                                                               |         | (4), header FIFO (2)           |
+---------------------------------------------------------------+---------+--------------------------------+
| header builder                                                | 4       | input buffer (2), two stages   |
+---------------------------------------------------------------+---------+--------------------------------+
| closer, header beats not yet merged                           | 2       | header input buffer (2 beats)  |
+---------------------------------------------------------------+---------+--------------------------------+
| closer, from the merge until the frame FIFO starts the frame  | 16      | frame count of the FIFO        |
+---------------------------------------------------------------+---------+--------------------------------+
| closer, started and first beat not accepted                   | 2       | output buffer (4 beats),       |
|                                                               |         | frames of at least two beats   |
+---------------------------------------------------------------+---------+--------------------------------+
| total                                                         | 40      |                                |
+---------------------------------------------------------------+---------+--------------------------------+

12. Targets
===========

The block's performance targets are listed in the following table. The README reports the measured figures
and the make target that measured each one.

+----------------------+------------------------------+-----------------------------------------------+
| Target               | Figure                       | Conditions                                    |
+======================+==============================+===============================================+
| wire throughput      | at least 97 Gb/s of frame    | 8 QPs posting 4,096-byte Writes at MTU 4,096  |
|                      | bytes                        | from buffers at random offsets, MAC at        |
|                      |                              | 100 Gb/s with preamble, IFG and FCS, host     |
|                      |                              | read latency 1 us with reordering             |
+----------------------+------------------------------+-----------------------------------------------+
| inline Send latency  | first byte accepted by the   | 64-byte inline Send, WQE already in the       |
|                      | MAC within 40 cycles of the  | buffer, MAC ready. No port shows the grant.   |
|                      | grant                        | With no other QP ready, the grant comes 3     |
|                      |                              | cycles after the clock edge that completes    |
|                      |                              | the APB write setting CTRL.ENABLE (``pready`` |
|                      |                              | high), so the first byte is accepted within   |
|                      |                              | 43 cycles of that edge                        |
+----------------------+------------------------------+-----------------------------------------------+
| QP context accesses  | at most 2 per packet         | CNT_QPC_ACCESS from the end of QP setup, in   |
|                      |                              | every top-level traffic test. Each rewind,    |
|                      |                              | error or reset move and QP command adds at    |
|                      |                              | most 2 accesses and is not a packet, and a    |
|                      |                              | packet dropped after a payload read error     |
|                      |                              | counts as a packet                            |
+----------------------+------------------------------+-----------------------------------------------+
| idle                 | every RAM enable and unit    | all QPs idle after traffic                    |
|                      | clock enable low within 16   |                                               |
|                      | cycles                       |                                               |
+----------------------+------------------------------+-----------------------------------------------+
