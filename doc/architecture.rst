=============================
lyr_rnic_tx microarchitecture
=============================

1. Overview
===========

The block runs on one clock at 575 MHz (1.739 ns) with a 256-bit datapath, which gives 147 Gb/s against a
100 Gb/s MAC. The spare capacity covers header bubbles, response packets and retransmission. It is built
from the units in the following table. Each unit has its own clock gate, enabled by its input valids and
its own pending work.

+----------------------------+-------------------------------------+--------------------------------------+
| Unit                       | Modules                             | Holds                                |
+============================+=====================================+======================================+
| Registers                  | ``lyr_regs``                        | APB decode, QP commands, CQ table,   |
|                            |                                     | counters, doorbell queue             |
+----------------------------+-------------------------------------+--------------------------------------+
| Doorbell and QP scheduler  | ``lyr_sched``                       | per-QP bitmaps, fetch picker, send   |
|                            |                                     | picker, holds, PSN credits           |
+----------------------------+-------------------------------------+--------------------------------------+
| WQE prefetch               | ``lyr_wqe_prefetch``                | ring table, WQE fetch, 128-slot      |
|                            |                                     | buffer, per-QP slot queues           |
+----------------------------+-------------------------------------+--------------------------------------+
| QP context store           | ``lyr_qpc_store``                   | context RAM, checkout buffer         |
+----------------------------+-------------------------------------+--------------------------------------+
| Segmenter                  | ``lyr_segmenter``                   | Decide, Walk, check-in, response     |
|                            |                                     | queue                                |
+----------------------------+-------------------------------------+--------------------------------------+
| Payload DMA                | ``lyr_payload_dma``                 | read tags, reorder buffer, streamer, |
|                            |                                     | aligner                              |
+----------------------------+-------------------------------------+--------------------------------------+
| Header builder             | ``lyr_hdr_builder``                 | header beats, IPv4 checksum          |
+----------------------------+-------------------------------------+--------------------------------------+
| ICRC and frame closer      | ``lyr_icrc_closer``,                | merge, pad, masked CRC-32, ICRC,     |
|                            | ``lyr_crc32_d256``                  | frame FIFO, output stream            |
+----------------------------+-------------------------------------+--------------------------------------+
| Retransmit and completion  | ``lyr_rtx``, ``lyr_cmpl_writer``    | tracking pool, ACK handling,         |
|                            |                                     | completions                          |
+----------------------------+-------------------------------------+--------------------------------------+
| Host port and records      | ``lyr_axi_master``,                 | AXI arbitration, record split        |
|                            | ``lyr_rec_demux``                   |                                      |
+----------------------------+-------------------------------------+--------------------------------------+

Common definitions are in ``lyr_pkg``: the configuration struct ``lyr_cfg_t``, the channel structs between
units, opcodes and layouts. Units take their channel structs as type parameters. RAMs sit behind
``lyr_ram_1p`` and ``lyr_ram_1r1w``, which map arrays over 4,096 bits to ASAP7 macros, clock gates behind
``lyr_clock_gate``, the reset synchronizer behind ``lyr_rst_sync`` and queues behind ``lyr_fifo`` and
``lyr_skid``.

2. Issue pipeline
=================

2.1 Posting and prefetch
------------------------

A doorbell writes the QP's producer index into the ring table. When the producer index is ahead of the fetch
index, the prefetch unit asks the scheduler to set the QP's fetch-needed bit, so doorbells coalesce into one
bit per QP. The fetch picker serves those bits round robin. A fetch reads the ring entry, takes up to four
free slots, links them into the QP's slot queue in ring order and issues one AXI read. A fetch ends at the
ring end and at each 256-byte boundary, and ring bases are 256-byte aligned, so no burst crosses 4 KB. Each
slot is marked valid when its data arrives, and a WQE is complete when all its slots are valid, whatever order
the fetches return in. A QP may hold 16 slots. A fetch for a QP that holds no incomplete head WQE may take
only slots beyond the last four free ones. A QP whose head slot has arrived but lacks m slots may fetch once m
slots are free, and takes at most the larger of m and the free count less four. The plain reserve rule of
"more than four free" alone can deadlock when two short heads each take part of the reserve, and this form
keeps the last fetcher able to finish its head. The per-QP lookup compares all 128 slot entries in parallel,
using the ring index modulo 16 as each slot's position, since a QP's slots have consecutive ring indices.
A QP configuration marks the QP's fetches in flight as stale, and their data is dropped when it returns.

The prefetch unit runs its operations through a four-stage pipeline, one operation per cycle. Its modules
are listed in the following table.

+--------------------------------+-------------------------------------------------------------------------+
| Module                         | Task                                                                    |
+================================+=========================================================================+
| ``lyr_wqe_prefetch``           | stage 3 commit, fetch-needed and has-work messages                      |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_inputs``    | input registers, ring configuration and flush held until applied        |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_pick``      | stage 0 pick, stage registers and the stage 3 decode                    |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_ring``      | ring table, read in stage 0 and written in stage 3, flush rewrite       |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_decide``    | stage 2 fetch size, release and drop decisions                          |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_slots``     | slot table, per-QP views and slot allocation                            |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_fetch``     | fetch IDs, AXI read requests and read data                              |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_wait``      | QPs waiting for free slots or for the per-QP cap                        |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_stream``    | WQE buffer, head lookup and beat stream to the segmenter                |
+--------------------------------+-------------------------------------------------------------------------+
| ``lyr_wqe_prefetch_drain``     | flush records                                                           |
+--------------------------------+-------------------------------------------------------------------------+

Stage 0 picks round robin among fetch completions, releases, ring configurations, doorbells, fetch requests
and flushes, and issues the ring read. An operation waits while an earlier one of its QP is in stage 1 or 2,
so that it sees that operation's commit, and a ring operation also waits out a ring write in stage 3.
Stage 1 reads the QP's slot view, stage 2 decides and stage 3 commits to the ring table, the slot table, the
fetch IDs and the wait lists.

2.2 Scheduling
--------------

The scheduler keeps has-work, held (one bitmap per owner), busy, blocked and spent bitmaps of 1,024 bits in
flops. The send picker is a pipelined find-next-set with weighted round robin on top. The weights and round
credits sit in a small RAM that is read only for granted QPs, so idle QPs cost no RAM access and toggle no
flop. The round ends when no QP that has work and is neither held nor blocked is unspent. Busy QPs count as
unspent, which keeps the shares at the weights when the heavy QPs are all in the pipeline. The last picker
stage sets busy and rechecks held and blocked in the same cycle, so a hold can never be passed by a grant that
was already in the picker. A grant takes one PSN credit.

2.3 Checkout, Decide, Walk and check-in
---------------------------------------

For each grant the segmenter checks the QP's context out of the QP context store and asks the prefetch unit
for the head WQE, in parallel. Decide computes the packet from the send state: opcode, payload length, PSN,
extended header, AckReq, pad and the next send state. Walk cuts the payload into host reads at SGE ends and
at 512-byte host address boundaries, so no read is longer than 16 beats and the reads of one SGE meet on beat
boundaries. Inline payload is copied from the WQE into the inline FIFO of the payload DMA. The header
descriptor goes to the header builder and an issue record goes to the retransmit unit, which is a message
record for the first packet of a message and a live record for every later packet, so the unit's live PSN
follows the wire. Check-in writes the new send state back. If the packet ended its WQE, the head is released
to the prefetch unit, which clears busy in the same cycle as it updates has-work. Otherwise the segmenter
clears busy itself.

The busy interlock keeps the send state free of forwarding inside the segmenter. One QP alone issues one
packet per loop, and other QPs fill the gaps at up to one packet every two cycles.

The segmenter keeps up to eight head WQEs in a small staging RAM, so the walk can read SGEs while later WQEs
arrive. A packet that ends its WQE checks in straight from Decide, without waiting for the walk, so check-ins
of different QPs can pass each other; packets still leave in grant order.

A Read request takes one credit per expected response. Beyond the credit taken at grant it asks the scheduler
for what is free, up to 256 responses, and cuts its length to match. Nothing between checkout and check-in
waits on the acknowledgement path.

Build commands wait in the 64-entry response queue, and the command at its head is cut into response packets
that enter the same pipeline as request packets, with a context read in place of the checkout. The front end
issues one packet per cycle. When a response packet and a grant can both be issued they take turns, so neither
side can starve the other. A Read response longer than 256 bytes learns its packet size from the context word
of its first packet, so its second packet waits until Decide has taken that word, and grants fill the wait.
The wait is limited by the eight context slots, which also bounds the request packets that can come ahead of
a response.

3. Packet path
==============

3.1 Payload DMA
---------------

The payload DMA has 32 read tags and a 24 KB reorder buffer of 48 regions of 512 bytes. Regions are
allocated in packet order and freed as the streamer drains them, so the allocation is a pair of counters.
Reads return out of order by ID and are written to their region. A packet is released to the streamer only
when all its reads have returned, so a frame never waits for the host in the middle. The aligner rotates each
read's bytes from its host lane to its frame lane.

A payload read error marks its packet failed. A failed request packet halts its QP, so every later request
packet of the QP is dropped until the QP's context is written again, and a failed response packet is dropped
alone. A request packet without payload passes the packet slots as one empty command, so the halt reaches it
in packet order, and the closer merges its one empty beat with the header. A response packet without payload
does not pass the payload DMA.

The AXI master shares its read address channel between payload reads and WQE fetches. When both wait, they
are served in turn, so neither client is granted twice in a row while the other waits.

3.2 Header builder and closer
-----------------------------

The header builder produces two or three header beats per packet from its descriptor. The IPv4 checksum
adds the TTL and total length to the partial sum stored in the QP context. The closer merges the last
header beat with the first payload beat, appends the pad, runs the CRC-32 at 256 bits per cycle with the
mask applied in-line, and appends the ICRC. Every field is final before the closer, so the ICRC is computed
once in a single pass. An incremental CRC per field would need the header builder and payload path to agree on
byte positions and a combine step per field, with no gain in latency. The CRC takes five register stages.
A short first beat is handled by advancing the initial value over its valid lanes, and a short last beat is
run as if full and the trailing zero bytes are taken back. In the closer the CRC starts at lane 6 of beat 0,
where bytes 6 to 13 stand in for the eight 0xFF bytes. The ICRC follows the last pad byte and wraps into one
extra beat when fewer than four lanes are free. Frames pass through a 64-beat frame
FIFO. A frame starts once the FIFO holds the whole frame or one beat more than the streamer's bubble count,
which the walk computes, so ``tvalid`` never drops inside a frame. The start threshold is capped by the
64-beat FIFO, so a packet may take at most 56 idle cycles of the payload stream after its first beat, far
above what the walk can produce.

4. Acknowledgement and completion
=================================

Records enter through ``lyr_rec_demux``, which holds up to two of them in a skid buffer and then sends ACK
and READ_RSP records to the retransmit unit, build commands to the segmenter's response queue, and drops the
rest. The port's ``tready`` comes from registers alone, so every path from the record inputs ends at a
register. The room flag for build commands is computed a cycle ahead, with both outcomes prepared from
internal state so that the record type selects between them at the end of the input path. Because a refused
record must be offered again unchanged, its type is registered too, and a refused record that is not a build
command is taken in the next cycle even while the flag is clear.

4.1 Tracking and completion
---------------------------

The retransmit unit keeps one tracking entry per message in a pool of 5,120 entries linked per QP, with the
links in a RAM of their own so that an append costs one entry write, one free-list read and one link write.
There are 4,096 credits and at most one partly acknowledged message per QP, so 5,120 entries are always
enough. Every issue record already queued is applied before the next ACK record of its QP. An ACK retires
every entry whose last PSN it covers, one per cycle, and each retired entry becomes a completion. A Read
retires only when its last response has been reported. The completion writer writes CQEs in order per QP
with AWID 0.

Every Read request has a tracking entry of its own, so the unit counts each QP's outstanding Read requests
and keeps the scheduler's Read gate for ``max_rd``. A request that does not end its WQE completes nothing when
it retires.

A rewind frees the entries of every Read at or past the rewind PSN, but such a Read stays incomplete until
its last response arrives. The QP row therefore also queues the low 12 bits of the first PSN of each Read
message whose last response has not arrived, up to 16, with the number of the oldest ones whose requests
went out since the last rewind. A NAK past the first queued PSN while that Read is unsent has passed a
response that the repeated request will bring (interface specification, section 10). The queue is what
doubles the row to 512 bits.

The unit is split along its record pipeline. ``lyr_rtx_pick`` chooses the next record through
``lyr_rtx_select``, which holds the input queues and runs the hold of the QP under recovery.
``lyr_rtx_lookup`` is the row stage, ``lyr_rtx_bound`` the bound stage, and ``lyr_rtx_decide`` the walk stage
with the retirement walk (``lyr_rtx_walk``) and the rewind, error and reset moves of a held QP
(``lyr_rtx_recover``). ``lyr_rtx_finish`` is the finish stage, with the row updates (``lyr_rtx_rows``), the
completions and credits, and the timer commands, the scheduler's block and gate messages and the statistics
(``lyr_rtx_notify``). ``lyr_rtx_mem`` holds the QP table, the tracking pool, the link RAM, their port sharing
and the free list. ``lyr_rtx_errors`` keeps one pending payload read error per QP, as a
bit in flops and the failed WQE's index in a RAM, and offers the pending QPs in round-robin order through the
scheduler's picker. It takes every report at once, because the hold of a reported QP can wait for the
segmenter, whose DMA commands can wait for reorder regions that only the payload streamer frees.
``lyr_rtx_timer`` keeps one deadline per QP in a RAM of its own, so that
its scanner never takes a QP table port from the engine, with an armed bitmap in flops and a tick counter
that runs only while a timer is armed.

The prefetch unit serves the three flush modes. A rewind refetches and sends again, an error flush refetches
in flush mode and turns every complete WQE into a flush record (``lyr_wqe_prefetch_drain``), and a reset
flush stops fetching until the QP is configured again. A flush record goes to the retransmit unit with no QP
context access, which completes it with the recorded cause or as flushed. The scheduler passes its bitmap of
QPs blocked by the retransmit unit to the prefetch unit, and a blocked QP outside flush mode, which is one in
an RNR wait, fetches nothing and takes no slots. The block clear asks for a fetch, which starts at the ring
index that the rewind flush left.

4.2 Record pipeline
-------------------

Records flow through six stages: pick (P), read (A), row (C), bound (B), walk (W) and finish (F). B holds up
to two records and every other stage at most one. Issue records end in C. ACK, READ_RSP and NAK records go on
through B and W, and those whose walk ran end in F. The stages are listed in the following table.

+-------+-------------------------------------------+-------------------------------+------------------------------+
| Stage | Work                                      | Reads (commanded)             | Writes (commanded)           |
+=======+===========================================+===============================+==============================+
| P     | choose a record, pop an issue record      | QP row, link of the free head | pool entry (append)          |
|       |                                           | (append, extend)              |                              |
+-------+-------------------------------------------+-------------------------------+------------------------------+
| A     | wait for the row                          | none                          | none                         |
+-------+-------------------------------------------+-------------------------------+------------------------------+
| C     | issue and configuration records apply the | none                          | QP row, link of the old tail |
|       | row update and leave, flush records       |                               | (list not empty), pool entry |
|       | complete and leave, other records         |                               | (extend), timer command,     |
|       | register the row                          |                               | Read gate                    |
+-------+-------------------------------------------+-------------------------------+------------------------------+
| B     | relative PSNs and window checks from the  | pool entry and link of the    | none                         |
|       | registered row, then wait for W           | list head, as the record      |                              |
|       |                                           | enters W                      |                              |
+-------+-------------------------------------------+-------------------------------+------------------------------+
| W     | DECIDE, then the retirement walk          | pool entry and link, one      | completions, QP row (RNR     |
|       | (``lyr_rtx_walk``) at one entry every two | entry every two cycles        | expiry)                      |
|       | cycles                                    |                               |                              |
+-------+-------------------------------------------+-------------------------------+------------------------------+
| F     | write back the row and append the retired | none                          | QP row, link of the free     |
|       | chain to the free list                    |                               | list's tail, credits, timer  |
|       |                                           |                               | command, Read gate           |
+-------+-------------------------------------------+-------------------------------+------------------------------+

The QP table and the link RAM have one read and one write port, and the pool has one port. The row is read
only in P and written only in C and F. ACK records register the row in C and compute their relative PSNs in
B, so no arithmetic follows the table read in the cycle of the read.

Every command to the QP table, the link RAM and the pool is registered in the RAM wrapper before it reaches
the macros, in one copy per macro row, so that no decision of the pipeline drives the address, enable or data
pins of tens of macros spread over the floorplan. Read data therefore arrives two cycles after the command,
and a record picked in P finds its row in C. A read returns the word of a write commanded in the same cycle
or earlier, so only a write commanded while the record waits in A can miss it. The unit stays active until
its last command has reached the macros.

The head entry of a record that can walk is read as the record passes from B to W, unless an issue record
uses the pool or link port in that cycle. A record for one entry then spends three cycles in W: DECIDE takes
the read over, the next cycle registers the entry, and the third decides to retire it and stops the walk.
The record passes to F in the cycle after the stop, and the next record enters DECIDE in that same cycle, so
ACK records of different QPs that each retire one message leave W one every three cycles. An ACK or NAK that
is dropped or has nothing to acknowledge leaves at DECIDE without a walk or F. A walk reads the next entry
in the cycle in which it registers one, so a walk over n entries takes 2n + 1 cycles in W. When the head
entry was not read on entry, DECIDE reads it and the walk takes 2n + 2 cycles, or 2n + 3 when an
extension's pool write at C defers that read by one more cycle.

4.2.1 Pick rules
^^^^^^^^^^^^^^^^

P picks at most one record per cycle, in this order of priority:

1. A configuration record, a recovery job for the held QP, a timer expiry or a flush record waits until every
   stage is empty and then runs alone, so nothing else is picked until it has left the pipeline. While any of
   them waits, no ACK record is picked. A MODIFY to ERROR or RESET waits from the cycle in which it is queued,
   through the wait for its hold, so an ACK record that arrives behind it cannot complete a WQE that the move
   must flush. A recovery job, timer expiry or flush record that waits lets at most four issue records pass it
   (``TURN_PICKS``), and then issue records stop until the pipeline has drained and the job has been taken. A
   configuration record also stops issue records while it waits, unless it is a MODIFY to ERROR or RESET. Such
   a record first takes the hold of its QP and runs as the recovery job, and the hold's acknowledgement
   reaches the unit through the issue queue, behind issue records that must be picked first. A recovery job
   takes B, W and F like an ACK record and then takes the recovery steps in W (HEAD, SEARCH, CTX, TRUNC,
   APPLY, RELEASE). The QP context read of CTX and the write of APPLY are offered from registers one cycle
   after they are formed, because the write data is built from the row register. A configuration record leaves
   its queue when C writes its row, or at RELEASE for a move, and the pop is reported to the registers
   (``rtx_cfg_applied``). The registers keep the command busy and the QP held until then, so software cannot
   start a command of the QP, such as a WRITE behind a MODIFY to RESET, while a move still waits here.
2. A hold acknowledgement at the head of the issue queue is popped. It uses no port.
3. An issue record is picked when its QP is in no stage, A holds no record that takes a tracking entry
   (append or extend), C holds no extend, and the back end leaves the ports free. The ports are free when
   W is not in DECIDE with a walk to start whose head entry was not read on entry, the walk has no further
   entry to read (no link pointer to follow and none waiting), and the walk holds neither a registered
   entry nor a decision, so that F cannot start in the record's C cycle. An issue record that needs a
   tracking entry also waits while none is free.
4. An ACK record (the first one in the ACK queue not yet picked) is picked when no issue record of its QP is
   queued, no record of its QP is in A, C or B, at most one record bound for B is in A, C and B together, no
   completion waits on a full CQ and the ACK queue head is not waiting for a hold. While the head issue record waits for a free tracking
   entry, ACK records pass it whatever their QP, because only their retirements can free entries. A NAK with
   a code the block does not define is dropped at P, and only when no earlier ACK record is in a stage.

Every pick also needs an empty scheduler message queue and room in the timer command queue.

4.2.2 Hazards
^^^^^^^^^^^^^

An issue record is never picked while another record of its QP is in A, C, B, W or F. An ACK record is not
picked while a record of its QP is in A, C or B, but it may follow one in W or F, because F forwards the row
that it writes. When F writes the row of a QP whose record waits in B, the written row replaces the copy in B,
and B computes its window again from it. When F writes the row while the younger record waits in A, the read
misses the write, so C takes the written row instead, which F keeps for one cycle. F does not finish while a
record of its QP is in C, and a record in B does not enter W while a record of its QP is in W
or F. Records of one QP are therefore applied in pick order, and a second ACK record of a QP enters DECIDE
five cycles after the first, against three for records of different QPs. The other hazards and the rules
that cover them are listed in the following table.

+-----------------------------------------------+---------------------------------------------------------------+
| Hazard                                        | Rule                                                          |
+===============================================+===============================================================+
| two row or link writes in one cycle (C and F) | an issue record is not picked while the walk holds a          |
|                                               | registered entry or decision, and F waits while C holds an    |
|                                               | issue record                                                  |
+-----------------------------------------------+---------------------------------------------------------------+
| append's pool write or free-list read at P    | an issue record is not picked in a cycle in which the walk    |
| against a walk read                           | can read, and the head entry of a record entering W is not    |
|                                               | read in the cycle of an append or extend                      |
+-----------------------------------------------+---------------------------------------------------------------+
| extend's pool write at C against a walk read  | the walk defers its read by one cycle, and no issue record is |
| or an append                                  | picked while C holds an extend                                |
+-----------------------------------------------+---------------------------------------------------------------+
| free-list pop at P, free head updated at C    | the link read of a pop returns in C, where it becomes the     |
|                                               | free head and the entry of a pick in that cycle, and no       |
|                                               | append or extend is picked while A holds one. F and TRUNC     |
|                                               | append their chains at the tail, so they never meet the head, |
|                                               | and a pop of the last entry leaves the head to the next       |
|                                               | append                                                        |
+-----------------------------------------------+---------------------------------------------------------------+
| walk result registers reused by the next walk | a walk starts only in a cycle in which F is empty or finishes |
+-----------------------------------------------+---------------------------------------------------------------+
| row of a QP written by F after the next       | the written row replaces the copy in B, or the read data in C |
| record of the QP read it                      | when the write was commanded while the record was in A, and F |
|                                               | waits while that record is in C                               |
+-----------------------------------------------+---------------------------------------------------------------+
| record passing the older one of its QP        | a record in B waits while a record of its QP is in W or F     |
+-----------------------------------------------+---------------------------------------------------------------+
| A and C cannot hold their record (the row is  | a record bound for B is picked only while at most one other   |
| read data)                                    | is in A, C and B, so a slot of B is free when it arrives      |
+-----------------------------------------------+---------------------------------------------------------------+
| Read gate message or timer command of F       | F waits for an empty gate message queue and timer command     |
|                                               | room                                                          |
+-----------------------------------------------+---------------------------------------------------------------+
| NAK passing its check while an older ACK      | a NAK enters W only when F is empty or finishes in that       |
| record waits in F                             | cycle, and not in the cycle in which the walk stops           |
+-----------------------------------------------+---------------------------------------------------------------+

4.2.3 Records that stay queued
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The ACK queue holds eight records. An ACK record leaves it when it completes, not when it is picked. It
completes at DECIDE when it is dropped or has nothing to acknowledge, at F when its row is written, or at the
release of the hold that it caused. Up to two records complete in one cycle (one at F and one at DECIDE). P
reads the queue through a second pointer that runs ahead of the head. The queue pops by count, so a record
dropped at DECIDE can complete before an older record of another QP that waits in F. The order of
completion is therefore free across QPs, and the head is taken again only after a passing NAK or an implied
record, neither of which has an older record in a stage.

A NAK whose window check passes at DECIDE stays at the head to wait for its hold. An ACK whose walk passed a
missing Read response stays at F, to act again as an implied sequence error once its QP is held. In both
cases the records picked after it are cancelled from A, C and B and the pick pointer returns to the head, so
they are picked again after the recovery. The head is the NAK or the implied record itself, because a NAK in
B waits until F will be empty in its DECIDE cycle, so nothing older is left in a stage when it passes. The
cancel also covers the ACK record picked in the cycle of the cancel, which never enters A, because the NAK's
wait is not registered yet in that cycle. Any of these records would otherwise walk, complete and pop the
waiting NAK from the head of the queue. A, C and B change no state, so cancelling them has no other effect.
A record in W is never cancelled, because W takes the next record at a stop only when the walk saw no
missing Read response, and never after a passing NAK.

5. Memories
===========

The memories and their macro mapping are listed in the following table.

+---------------------+-------------------+----------------+-------+---------------------------------+
| Memory              | Unit              | Words x bits   | Ports | ASAP7 macros                    |
+=====================+===================+================+=======+=================================+
| QP context          | QP context store  | 1,024 x 512    | 1     | 8 x fakeram7_256x256            |
+---------------------+-------------------+----------------+-------+---------------------------------+
| WQE buffer          | WQE prefetch      | 256 x 256      | 1R1W  | 8 x fakeregfile_128x64          |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Ring table          | WQE prefetch      | 1,024 x 128    | 1     | 4 x fakeram_256x128             |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Reorder buffer      | Payload DMA       | 768 x 256      | 1R1W  | 24 x fakeregfile_128x64         |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Frame FIFO          | Closer            | 64 x 289       | 1R1W  | 5 x fakeregfile_64x64           |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Response queue      | Segmenter         | 64 x 195       | 1R1W  | 4 x fakeregfile_64x64           |
+---------------------+-------------------+----------------+-------+---------------------------------+
| WQE staging         | Segmenter         | 64 x 256       | 1R1W  | 4 x fakeregfile_64x64           |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Retransmit QP table | Retransmit        | 1,024 x 512    | 1R1W  | 64 x fakeregfile_128x64         |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Tracking pool       | Retransmit        | 5,120 x 78     | 1     | 6 x fakeram7_2048x39            |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Tracking links      | Retransmit        | 5,120 x 13     | 1R1W  | 40 x fakeregfile_128x64         |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Timer deadlines     | Retransmit        | 1,024 x 38     | 1     | 1 x fakeram7_2048x39            |
+---------------------+-------------------+----------------+-------+---------------------------------+
| Read error WQEs     | Retransmit        | 1,024 x 16     | 1R1W  | 8 x fakeregfile_128x64          |
+---------------------+-------------------+----------------+-------+---------------------------------+

The QP context RAM is single-ported and has one write enable for each half of the word, each half a column
of four macros. The upper half (bits 511:256) holds the send state and the lower half (bits 255:0) the QP
state. Every other field of a half is static between context WRITE commands, so a writer's copy of it is
current. A write names the halves it replaces, as listed in the following table, and takes one RAM access
whatever it replaces.

+------------------------------+----------------+
| Write                        | Halves         |
+==============================+================+
| Check-in                     | both           |
+------------------------------+----------------+
| Context WRITE command        | both           |
+------------------------------+----------------+
| MODIFY to INIT, RTR or RTS   | lower          |
+------------------------------+----------------+
| Rewind                       | upper          |
+------------------------------+----------------+
| Error or reset move          | both           |
+------------------------------+----------------+

A MODIFY to INIT, RTR or RTS reads the word and writes back only the lower half, because a rewind of the QP
can write the send state between its read and its write. A MODIFY to ERROR or RESET makes no access, and its
move in the retransmit unit writes the new state after any recovery of the QP that was under way. The checkout buffer holds the current word of every checked-out QP
(eight entries). A check-in merges the send state into that word and writes it without a second read, any
other client's access to a checked-out QP is served from the buffer, and a write to a checked-out QP
replaces the same halves of its entry as of the RAM word. A packet costs one read and one write of the RAM.

The buffer is searched for every client's QP in the arbitration stage, a cycle ahead of the RAM access, and
the result is registered as a one-hot match vector. An entry that the RAM stage frees in that cycle is taken
out of the vector, and an entry that it allocates is put in when its QP equals the granted one. A stalled
request keeps its vector, because a stall neither allocates nor frees an entry. The check-in merge uses the
vector directly, so the RAM write data no longer waits for the stall decision.

The retransmit QP table and the tracking links have separate read and write ports because a small message
costs an issue record and an ACK record, each with a row read and a row write, and the link RAM sees a
free-list read, a walk read, an append write and a splice write, all within the 3.8 cycles that a
minimum-size packet takes at 100 Gb/s. One port cannot carry four accesses in that time. The QP table takes
17,978 um2 in 64 register-file macros instead of 22,344 um2 in eight single-port macros, and the links take
11,236 um2 in 40 macros instead of 10,161 um2 in three. The tracking pool keeps one port, because it sees
one write per append and one read per retired entry.
