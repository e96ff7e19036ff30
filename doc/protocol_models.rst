=========================
Recovery protocol models
=========================

1. Design
=========

Go-back-N recovery is checked with two Rumur (Murphi) models. The message model follows the packets,
acknowledgements and NAKs between the requester and a responder. The pipeline model follows the issue pipeline
and the retransmit unit's record pipeline cycle by cycle, with the scheduler's bitmaps, the checkout buffer,
the prefetch head, the issue record channel, the retransmit QP table, the tracking pool and its links, and the
holds. Each model is small enough to be checked exhaustively in under five minutes, and each property
that fails gives a counterexample trace.

``make model`` runs both models outside CI. The files are listed in the following table.

+---------------------------+------------------------------------------------------------------------------+
| File                      | Content                                                                      |
+===========================+==============================================================================+
| ``dv/model/requester.m``  | message model                                                                |
+---------------------------+------------------------------------------------------------------------------+
| ``dv/model/pipeline.m``   | pipeline model                                                               |
+---------------------------+------------------------------------------------------------------------------+
| ``dv/model/run.sh``       | generates, compiles and runs both verifiers in ``build/model/``, and fails   |
|                           | on any error, uncovered cover point or run longer than 300 s                 |
+---------------------------+------------------------------------------------------------------------------+

The verifiers are compiled with ``cc -O2 -mcx16 -pthread``. Deadlock detection is off in both, because every
run ends in a quiet state with nothing left to do. Stuck states are found by each model's liveness property
instead, which requires that from every reachable state some path completes every posted WQE.

2. Message model
================

2.1 Abstraction
---------------

The requester is the whole transmit engine. One rule issues one packet or one Read request, or applies one
record, as if every action that needs a hold got it at once. The pipeline model covers the hold itself. PSNs
run modulo 8 instead of 2^24, and the streams start at PSN 6 and 7 so that both wrap. Every packet carries its
stream position as a ghost field, which stands for its payload bytes, so a packet that carries the bytes of
another PSN is caught where it is accepted.

The responder follows the InfiniBand rules for a reliable connection. It accepts only the expected PSN, sends
one sequence NAK per gap and then drops out-of-sequence packets silently, acknowledges a duplicate Send or
Write with its newest PSN, and serves a duplicate Read only when it lies inside the Read request it repeats
(as the Linux soft-RoCE responder does). It sends the responses of a Read before any later acknowledgement.

Each QP has one in-order channel in each direction. The network loses any message and duplicates the message
at the head of a channel. The responder can answer a Send with an RNR NAK or any request with a remote access
NAK, after which it drops everything. An ACK timeout can fire early, while traffic is still in flight. These
events share a budget of faults per run, so the network delivers after the last one. A timeout that is not
early fires only when nothing is in flight on either QP and the QP cannot send, because a real timeout
outlasts a round trip. An RNR delay is taken to outlast the records already on their way back.

2.2 Sizes
---------

The model's sizes are listed in the following table.

+---------------------------+-----------------------------------------------------------------------------+
| Item                      | Size                                                                        |
+===========================+=============================================================================+
| QPs                       | 2                                                                           |
+---------------------------+-----------------------------------------------------------------------------+
| PSN space                 | 8, responder duplicate window 4                                             |
+---------------------------+-----------------------------------------------------------------------------+
| PSN credits               | 3, shared by both QPs                                                       |
+---------------------------+-----------------------------------------------------------------------------+
| QP 0 WQEs                 | a 2-packet Write, then a 2-response Read                                    |
+---------------------------+-----------------------------------------------------------------------------+
| QP 1 WQEs                 | a 1-response Read, then a 1-packet Send                                     |
+---------------------------+-----------------------------------------------------------------------------+
| channel depth             | 3 messages each way per QP                                                  |
+---------------------------+-----------------------------------------------------------------------------+
| faults per run            | 2                                                                           |
+---------------------------+-----------------------------------------------------------------------------+
| transport retry count     | 2, RNR retries unlimited                                                    |
+---------------------------+-----------------------------------------------------------------------------+

With three credits, QP 0's Read can be cut into two requests, so split Reads, their reissue and the credit
contention between the QPs are all reached.

2.3 Properties
--------------

The properties are listed in the following table.

+-----------------------------------------+---------------------------------------------------------------+
| Property                                | Check                                                         |
+=========================================+===============================================================+
| data and order at the responder         | every accepted packet carries the bytes of its PSN, so each   |
|                                         | message is accepted exactly once and in order                 |
+-----------------------------------------+---------------------------------------------------------------+
| Read data                               | every Read response taken carries the bytes of its PSN        |
+-----------------------------------------+---------------------------------------------------------------+
| completion                              | every WQE completes once, in order, a Send or Write only      |
|                                         | after the responder took its last packet, a Read only after   |
|                                         | all its responses were taken                                  |
+-----------------------------------------+---------------------------------------------------------------+
| acknowledgement                         | no record acknowledges a PSN that has not been sent           |
+-----------------------------------------+---------------------------------------------------------------+
| credits                                 | free credits plus each QP's live PSN minus its oldest         |
|                                         | unacknowledged PSN equal the total at all times               |
+-----------------------------------------+---------------------------------------------------------------+
| duplicate Reads                         | a repeated Read request lies inside the request it repeats    |
+-----------------------------------------+---------------------------------------------------------------+
| retries                                 | a QP runs out of retries only after more faults than retries  |
|                                         | struck it, or after its responder went to error               |
+-----------------------------------------+---------------------------------------------------------------+
| progress                                | from every state, every WQE can still complete (liveness)     |
+-----------------------------------------+---------------------------------------------------------------+

PSN contiguity holds by construction here, since the send state drives the wire directly. The pipeline model
checks it on the packets leaving check-in.

2.4 What it leaves out
----------------------

The message model leaves out the issue pipeline and the hold, which the pipeline model covers, and all timing
other than the order of events. It has no WQE fetch, payload read error, MODIFY command, QP reset, ``max_rd``
limit, reordering network or responder that loses its Read table, and RNR retry exhaustion is not reached.

3. Pipeline model
=================

3.1 Abstraction
---------------

One clock rule is one cycle of every unit. Units talk through one-cycle channel registers, which the clock
reads at the start of the cycle and rewrites. The network, the host and software act between clocks.

The scheduler keeps has-work, busy and blocked bits and one held and one acknowledge-due bit per owner. Its
picker has two stages, and the last one rechecks eligibility, sets busy and takes a credit. A HOLD_ACK enters
the grant FIFO ahead of new packet grants. The segmenter has checkout, Decide and Walk stages, and Walk also
checks in. The QP context RAM has its checkout buffer, and the prefetch unit keeps each QP's head WQE and
applies releases and flushes.

The retransmit unit has its input queues (issue records, ACK records, configuration records and one offered
flush record), the hold of the QP under recovery, and the record pipeline of the architecture
(Microarchitecture, section 4.2) with its six stages P, A, C, B, W and F and the pick and hazard rules of
sections 4.2.1 and 4.2.2. B holds two records and is drained in order. The QP table row holds the oldest
unacknowledged PSN, one past the newest tracked PSN, the list head, tail and count, the tail entry's WQE and
first PSN, and an error flag. Every message and every Read request has its own pool entry. The entries are
linked per QP, and free entries are linked from a free head to a free tail. The table and the link RAM have
one read and one write port, and the pool has one port.

Every memory command is registered, so a read returns its data two cycles after the command, with every write
commanded in the same cycle or earlier. A row read in P therefore reaches C two cycles later. F forwards the
row it writes to the records of its QP in B and to one in A, whose read missed the write. F waits while C
holds a record of its QP or an issue record, and a record in B waits while one of its QP is in W or F. Every
row write must find the row exactly as its record read it or had it forwarded.

An append or extend pops the free head at P and reads its link, which lands in C and becomes the free head, so
a pick in that cycle takes the forwarded head. A pop of the last entry leaves the head to the next append. F
and the recovery's truncation append retired chains at the tail. An append writes its entry at P, and an
extend writes its own entry at C from the row's tail fields.

The head entry of a record that can walk is read as it passes from B to W, unless P pops or appends or C
extends in that cycle, and DECIDE then reads it. Each later read is commanded in the cycle in which the
previous entry is registered, from the link that came with it, and an extend's pool write at C defers a
command by one cycle. The walk stops on an entry that is not retired, on one that ends exactly at the
acknowledged PSN, or at the end of the list, and n counts the entries it decided on. A walk starts only when F
is empty or finishes in that cycle, and W takes no record from B in the cycle in which a NAK passes at DECIDE,
because that record must be cancelled with the others picked after the NAK. ACK records carry a tag, and a
record completes from the head of the ACK queue, except as section 5.14 describes.

The send state is the stream position of the next packet, without PSN wrap, which the message model covers.
ACK and NAK records name only PSNs on the wire, and records left over from before a rewind are dropped, which
stands for the window and clamp rules that the message model checks. The latencies are listed in the following
table.

+------------------------------------------------------+------------------------------------------------------+
| Step                                                 | Cycles                                               |
+======================================================+======================================================+
| hold request to the held bit                         | 1                                                    |
+------------------------------------------------------+------------------------------------------------------+
| first picker stage to the last stage                 | 1                                                    |
+------------------------------------------------------+------------------------------------------------------+
| grant FIFO                                           | 2 entries                                            |
+------------------------------------------------------+------------------------------------------------------+
| checkout (context read and head WQE)                 | 1                                                    |
+------------------------------------------------------+------------------------------------------------------+
| Decide                                               | 1, plus 3 for a Read's credit request and answer     |
+------------------------------------------------------+------------------------------------------------------+
| Walk and check-in                                    | 1                                                    |
+------------------------------------------------------+------------------------------------------------------+
| release applied by the prefetch unit                 | 2, then 1 for the work update                        |
+------------------------------------------------------+------------------------------------------------------+
| check-in write reaching the context RAM              | 6                                                    |
+------------------------------------------------------+------------------------------------------------------+
| issue record FIFO                                    | 2 entries                                            |
+------------------------------------------------------+------------------------------------------------------+
| record pipeline, P to A to C to B                    | 1 each                                               |
+------------------------------------------------------+------------------------------------------------------+
| QP table, pool and link RAM read data                | 2 after the command                                  |
+------------------------------------------------------+------------------------------------------------------+
| W for a walk over n entries                          | 2n + 1 with the head read on entry, 2n + 2 when      |
|                                                      | DECIDE reads it, 2n + 3 when that read is deferred   |
+------------------------------------------------------+------------------------------------------------------+
| recovery steps after F (HEAD to TRUNC, then APPLY)   | 1 and 1, then RELEASE waits for the flush handshake  |
+------------------------------------------------------+------------------------------------------------------+

The check-in write is held back for six cycles to stand for port contention. That is longer than the four
cycles from a check-in to the next checkout of the same QP, so the checkout buffer's bypass is used.

3.2 Sizes
---------

The model's sizes are listed in the following table.

+---------------------------+-----------------------------------------------------------------------------+
| Item                      | Size                                                                        |
+===========================+=============================================================================+
| QPs                       | 2                                                                           |
+---------------------------+-----------------------------------------------------------------------------+
| QP 0 WQEs                 | a 1-packet Send, then a 2-response Read                                     |
+---------------------------+-----------------------------------------------------------------------------+
| QP 1 WQEs                 | a 1-packet Send                                                             |
+---------------------------+-----------------------------------------------------------------------------+
| PSN credits               | 2                                                                           |
+---------------------------+-----------------------------------------------------------------------------+
| tracking entries          | 2, one per PSN credit, so entries are reused and the free list runs empty   |
+---------------------------+-----------------------------------------------------------------------------+
| issue record FIFO         | 2 entries                                                                   |
+---------------------------+-----------------------------------------------------------------------------+
| configuration record FIFO | 2 entries                                                                   |
+---------------------------+-----------------------------------------------------------------------------+
| recovery events per run   | 2, each a sequence NAK (at the oldest or newest PSN on the wire), a fatal   |
|                           | NAK or a MODIFY to ERROR                                                    |
+---------------------------+-----------------------------------------------------------------------------+
| ACK record FIFO           | 2 entries                                                                   |
+---------------------------+-----------------------------------------------------------------------------+
| bound stage               | 2 records                                                                   |
+---------------------------+-----------------------------------------------------------------------------+

With two credits the Read is still cut into two requests when the Send holds a credit, so the Read extension,
a walk over two entries and a rewind inside a Read are all reached. An entry is taken for each message and Read
request and returned at F, together with its credits, so two entries never run short, and a pop of the last
free entry meets F's append of a retired chain (Design review results, P14). Two ACK records already fill B
behind a walk. A third ACK record is needed for a walk to wait at DECIDE for F and for the case of section
5.14, so that size is run outside ``make model`` without the liveness check, which it would take hours to
prove (section 4). The size of the issue pipeline model before the record pipeline was added (a 2-packet Send
and three credits) is also run outside ``make model``.

3.3 Properties
--------------

The properties are listed in the following table.

+-----------------------------------------+---------------------------------------------------------------+
| Property                                | Check                                                         |
+=========================================+===============================================================+
| ownership                               | at most one packet of a QP between grant and check-in, and    |
|                                         | only while its busy bit is set                                |
+-----------------------------------------+---------------------------------------------------------------+
| holds                                   | no packet grant of a QP whose hold has been acknowledged and  |
|                                         | not released, for either owner                                |
+-----------------------------------------+---------------------------------------------------------------+
| data                                    | a checkout reads the send state last written by a check-in,   |
|                                         | a rewind or a command, and the prefetch head WQE is the one   |
|                                         | that send state names                                         |
+-----------------------------------------+---------------------------------------------------------------+
| order                                   | packets leave in PSN order, except that after a rewind the    |
|                                         | next packet starts exactly at the rewind PSN                  |
+-----------------------------------------+---------------------------------------------------------------+
| completion                              | every WQE completes once, in order, with SUCCESS only after   |
|                                         | its last PSN is acknowledged, and no issue record arrives     |
|                                         | after the QP's error move                                     |
+-----------------------------------------+---------------------------------------------------------------+
| credits                                 | free credits, credits in flight on the return channel and in  |
|                                         | the pipeline, and each QP's live minus oldest unacknowledged  |
|                                         | PSN add up to the total at all times                          |
+-----------------------------------------+---------------------------------------------------------------+
| hold bound                              | a retransmit hold's acknowledgement reaches the retransmit    |
|                                         | unit within 15 cycles of the cycle in which it asked, and a   |
|                                         | register hold's acknowledgement reaches the registers within  |
|                                         | 14 cycles                                                     |
+-----------------------------------------+---------------------------------------------------------------+
| record data                             | every QP table write finds the row exactly as its record read |
|                                         | it or had it forwarded, no port of the table, the pool or the |
|                                         | link RAM takes two accesses in one cycle, and B has a free    |
|                                         | slot for every record that leaves C for it                    |
+-----------------------------------------+---------------------------------------------------------------+
| tracking pool                           | every entry is in exactly one QP list, the free list or an    |
|                                         | issue record between P and C, each list's tail matches its    |
|                                         | row, and the free list ends at the free tail (invariant)      |
+-----------------------------------------+---------------------------------------------------------------+
| record order                            | ACK records complete from the head of their queue in arrival  |
|                                         | order (but see section 5.14), a passing NAK leaves no record  |
|                                         | in B, and an ACK record reaches DECIDE only after every issue |
|                                         | record of its QP queued before it has been applied            |
+-----------------------------------------+---------------------------------------------------------------+
| recovery ownership                      | a recovery move runs only while its QP is held with no packet |
|                                         | in flight and no other record in the pipeline, and every      |
|                                         | HOLD_ACK taken is one that the unit waits for                 |
+-----------------------------------------+---------------------------------------------------------------+
| walk time                               | a walk over n entries leaves W within 2n + 1 cycles with its  |
|                                         | head read on entry, 2n + 2 when DECIDE read it, and 2n + 3    |
|                                         | when DECIDE's read was deferred, and no other read is         |
|                                         | deferred                                                      |
+-----------------------------------------+---------------------------------------------------------------+
| tracking entries                        | no issue record waits for a free entry                        |
+-----------------------------------------+---------------------------------------------------------------+
| progress                                | from every state, every WQE can still complete (liveness)     |
+-----------------------------------------+---------------------------------------------------------------+

Both bounds are tight at this size, since the model fails with 14 and 13. With three credits and a 2-packet
Send the retransmit bound is 18. The longest case is a hold that arrives in the
cycle in which the last picker stage grants the QP a Read request that ends its WQE. The request asks for
credits, checks in, and its release is applied before busy clears. The HOLD_ACK then passes the grant FIFO,
the three segmenter stages and the issue record FIFO. The RTL's bound is derived in section 3.5.

3.4 What it leaves out
----------------------

The pipeline model leaves out PSN wrap, the window rules and the responder, which the message model covers,
and the payload path, the header builder and the closer, so that a packet leaves at check-in. It has no RNR
NAK or timeout of its own, since both act as a sequence NAK here, no read error, QP reset, WQE fetch other
than the refetch after a flush, and no weighted round robin or round bookkeeping.

In the record pipeline, ACK records also cover Read responses, so there are no READ_RSP records, no implied
sequence error and no ACK record that stays at F. The ACK window is clamped at the live PSN as in the issue
pipeline. The replay state, retry counts, the copy rule, ``max_rd`` and the Read gate, timer expiries and the
timer command queue, the completion writer and a full CQ are left out, so F waits only for C. The recovery
steps HEAD, SEARCH, CTX and TRUNC take one cycle together, and APPLY cuts the list and writes the row at once,
which is safe only because a recovery job runs alone. The pool has as many entries as there are credits, so
the rule that lets ACK records pass an issue record waiting for an entry is never needed, and the model checks
that it is not.

The record pipeline is the one with registered memory commands (Microarchitecture, section 4.2). A NAK does
not walk at DECIDE, as in the retransmit unit, and its recovery job walks the entries before the NAK's PSN
once the QP is held and the pipeline is empty. No ACK record can meet an extend at C in its DECIDE cycle after
its head read was skipped, so the deferred DECIDE read (2n + 3) is not reached (section 5.10), and the model
checks that no other read is deferred. The
only configuration records are moves to ERROR, so the rule that stops issue records behind any other
configuration record is not modelled. A recovery job or flush record gets its turn after four issue records
(``TURN_PICKS``). The counter is modelled, but no cover point shows it reaching four at this size. RNR expiries, the row writes of a flush record and the timer's row write are left out, so the QP
table's write port is shared only by C, F and the recovery.

3.5 Hold acknowledgement bound in the RTL
-----------------------------------------

The bound follows the same path through the RTL's own stages. It counts cycles as the top-level check does,
leaving out every cycle in which a segmenter output (header descriptor, DMA command, inline beat, issue
record) or the completion path is stalled. In an idle block a HOLD_ACK reaches the segmenter's issue record
output 12 counted cycles after the hold request: 1 to the held bit, 2 in the acknowledgement picker, 1 into
the grant FIFO, 2 through the token queue and its skid buffer, 1 in Decide, and 5 through the walk queue,
preparation, start queue, walk and the retire join.

Tokens leave the segmenter in grant order, and the walk handles one token at a time, so the HOLD_ACK waits
for the walk of every token ahead of it. The walk time of one token is listed in the following table.

+------------------------------------------------------------+--------+
| Token                                                      | Cycles |
+============================================================+========+
| request packet with 14 SGEs                                | 41     |
+------------------------------------------------------------+--------+
| Read response packet of 4,096 bytes                        | 9      |
+------------------------------------------------------------+--------+
| HOLD_ACK, ACK or Read request                              | 1      |
+------------------------------------------------------------+--------+

A host read ends at every SGE end and at every 512-byte host address boundary. An SGE of at least 2 bytes
that starts on the last byte of a 512-byte block takes two reads, so 14 such SGEs take 28 reads and the rest
of a 4,096-byte packet adds 7 more. The walk holds two SGEs per WQE beat, and moving on from an odd SGE that
is not the last waits for the next beat, one cycle when the SGE takes two reads and two when it takes one.
Either way the six odd SGEs before the last add 6 cycles to the 35 reads, which gives 41. A 4,096-byte Read response from an unaligned address
spans 9 blocks of 512 bytes.

Between the grant FIFO and the retire join the segmenter holds at most the tokens listed in the following
table.

+-------------------------------------------+--------+------------------------------------------------+
| Place                                     | Tokens | Limit                                          |
+===========================================+========+================================================+
| grant FIFO                                | 2      | depth                                          |
+-------------------------------------------+--------+------------------------------------------------+
| token queue, skid buffer, context reads   | 8      | context words in flight (``SEG_CTX``)          |
+-------------------------------------------+--------+------------------------------------------------+
| Decide                                    | 1      | one stage                                      |
+-------------------------------------------+--------+------------------------------------------------+
| walk, up to the retire join               | 4      | side queue depth (``SEG_SIDE``)                |
+-------------------------------------------+--------+------------------------------------------------+

Of these 15 tokens at most 10 are request packets, since a packet holds a WQE staging entry (8) from the
front end to the end of its walk, and 2 more can wait in the grant FIFO. The rest are response packets.

The hold request can arrive just after the held QP's own packet was granted. Its busy bit clears only at its
check-in, which for a packet that does not end its WQE follows its walk, so the picker sees the QP idle only
after every token ahead of that packet has been walked. By then the scheduler has filled the segmenter again
with grants of other QPs, and the HOLD_ACK enters the grant FIFO behind them. The sum is listed in the
following table.

+------------------------------------------------------------------+------------------------------+--------+
| Step                                                             | Count                        | Cycles |
+==================================================================+==============================+========+
| hold request to the held bit                                     |                              | 1      |
+------------------------------------------------------------------+------------------------------+--------+
| tokens up to and including the held QP's packet                  | 10 x 41 + 5 x 9              | 455    |
+------------------------------------------------------------------+------------------------------+--------+
| retire join, check-in queue, context store port, busy clear,     |                              | 9      |
| acknowledgement picker and grant FIFO push                       |                              |        |
+------------------------------------------------------------------+------------------------------+--------+
| tokens granted between that packet and the HOLD_ACK              | 9 x 41 + 5 x 9               | 414    |
+------------------------------------------------------------------+------------------------------+--------+
| HOLD_ACK walk, retire join and issue record FIFO                 |                              | 3      |
+------------------------------------------------------------------+------------------------------+--------+
| retransmit hold                                                  |                              | 882    |
+------------------------------------------------------------------+------------------------------+--------+

A register hold is acknowledged from the picker, so it skips the second group of tokens. It can instead wait
behind a retransmit hold's acknowledgement that the picker is offering to a full grant FIFO, at most one
packet walk (41) plus 2 cycles, which gives 1 + 455 + 9 + 43 + 1 = 509 cycles.

With one SGE per packet a request packet walks in 9 cycles, and the retransmit bound becomes
1 + 135 + 9 + 126 + 3 = 274 cycles. All three figures are above the 96 cycles that the top level asserts, so that check can fail on legal
traffic. The present tests do not reach it, because the header and DMA backpressure of long packets is not
counted and none of them sends many fragmented packets of other QPs during a hold. A top-level run with 12
QPs, each posting twelve 28-byte Sends of 14 SGEs of 2 bytes that start on the last byte of a 512-byte block,
host read latency 4 cycles, the MAC always ready and one request lost on QP 12, failed the 96-cycle check.
With the check's limit raised it measured 270 cycles for that hold. The acknowledgement picker, the context
store port and the check-in queue were counted from the RTL.

4. Results
==========

The runs are listed in the following table. They used eight threads on a shared machine, so times vary, and
a full run of both models took about two minutes with the C compilation. Every cover point in both models was
reached.

+-------------------------------+--------------+-------------+---------+----------------------------------+
| Run                           | States       | Rules fired | Time    | Result                           |
+===============================+==============+=============+=========+==================================+
| message model (``make model``)| 794,895      | 2,929,521   | 24 s    | no error                         |
+-------------------------------+--------------+-------------+---------+----------------------------------+
| pipeline model (``make        | 878,309      | 2,339,684   | 92 s    | no error                         |
| model``)                      |              |             |         |                                  |
+-------------------------------+--------------+-------------+---------+----------------------------------+
| pipeline model with 3 ACK     | 4,340,420    | 11,904,378  | 107 s   | no error (section 5.14 allowed), |
| records, no liveness check    |              |             |         | walk waits at DECIDE for F       |
| (not part of ``make model``)  |              |             |         |                                  |
+-------------------------------+--------------+-------------+---------+----------------------------------+
| pipeline model with 3 credits | 2,764,601    | 7,424,359   | 259 s   | no error, retransmit hold bound  |
| and a 2-packet Send (not part |              |             |         | 18                               |
| of ``make model``)            |              |             |         |                                  |
+-------------------------------+--------------+-------------+---------+----------------------------------+
| message model with 3 faults   | 8,397,280    | 35,718,629  | 543 s   | no error                         |
| (not part of ``make model``)  |              |             |         |                                  |
+-------------------------------+--------------+-------------+---------+----------------------------------+

The run with three credits comes close to the five-minute limit on a shared machine, which is why
``make model`` runs the smaller size. It was not repeated after the register hold was extended to the end of
the move, nor after the record pipeline was registered. With three ACK records the liveness check proved
fewer than a thousand states a second and would take hours, so that run checks safety and cover points only.
It ran on two threads.

To show that the checks can fail, rules of section 5 and of the architecture were taken out of the models
again, one at a time. Each model then failed as listed in the following table.

+-----------------------------------------------------------+---------------------------------------------------+
| Rule taken out                                            | Failure                                           |
+===========================================================+===================================================+
| clamp at the live PSN (5.1)                               | credits returned beyond the total                 |
+-----------------------------------------------------------+---------------------------------------------------+
| window to the horizon (5.1)                               | retries run out with one fault                    |
+-----------------------------------------------------------+---------------------------------------------------+
| horizon carried by a rewind during a replay (5.1)         | duplicate Read reaches past its original request  |
+-----------------------------------------------------------+---------------------------------------------------+
| one-response Read requests below the horizon (5.2)        | duplicate Read reaches past its original request  |
+-----------------------------------------------------------+---------------------------------------------------+
| implied sequence error on an ACK (5.3)                    | Read completed before its last response           |
+-----------------------------------------------------------+---------------------------------------------------+
| implied sequence error on a NAK (5.3)                     | Read completed before its last response           |
+-----------------------------------------------------------+---------------------------------------------------+
| ignoring after a timeout rewind (5.3)                     | retries run out with one fault                    |
+-----------------------------------------------------------+---------------------------------------------------+
| dropping a copy of a sequence NAK (5.4)                   | a PSN acknowledged before it was sent             |
+-----------------------------------------------------------+---------------------------------------------------+
| retry count reload (5.5)                                  | retries run out with fewer faults than retries    |
+-----------------------------------------------------------+---------------------------------------------------+
| hold released after the flush (5.7)                       | head WQE does not match the send state            |
+-----------------------------------------------------------+---------------------------------------------------+
| recheck of held in the last picker stage                  | grant after a hold acknowledgement                |
+-----------------------------------------------------------+---------------------------------------------------+
| busy cleared only when the release is applied             | grant before the release is applied               |
+-----------------------------------------------------------+---------------------------------------------------+
| checkout buffer bypass                                    | send state read before its write reached the RAM  |
+-----------------------------------------------------------+---------------------------------------------------+
| one held bit per owner                                    | grant after a hold acknowledgement                |
+-----------------------------------------------------------+---------------------------------------------------+
| issue records drained while a hold waits                  | hold not acknowledged within the bound            |
+-----------------------------------------------------------+---------------------------------------------------+
| ACK record waits while C or B holds its QP                | row written back over an update it did not read   |
+-----------------------------------------------------------+---------------------------------------------------+
| F waits while C holds a record of its QP                  | completion out of order or repeated               |
+-----------------------------------------------------------+---------------------------------------------------+
| F forwards its row to B                                   | completion out of order or repeated               |
+-----------------------------------------------------------+---------------------------------------------------+
| B waits while W or F holds its QP                         | completion out of order or repeated               |
+-----------------------------------------------------------+---------------------------------------------------+
| ACK record waits while an issue record of its QP is       | ACK record applied before an issue record queued  |
| queued                                                    | ahead of it                                       |
+-----------------------------------------------------------+---------------------------------------------------+
| no issue record picked while C holds one                  | two tracking pool accesses in one cycle           |
+-----------------------------------------------------------+---------------------------------------------------+
| issue record picked only with the ports free in this      | two tracking pool accesses in one cycle           |
| cycle and the next                                        |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| walk read deferred for an extend's pool write             | two tracking pool accesses in one cycle           |
+-----------------------------------------------------------+---------------------------------------------------+
| cancel of the record picked in a passing NAK's DECIDE     | ACK record completed out of order or twice (5.11) |
| cycle                                                     |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| issue records picked while a configuration record waits   | hold not acknowledged within the bound (5.12)     |
| for its hold                                              |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| C takes the row that F kept when F wrote it while the     | completion out of order or repeated               |
| record was in A                                           |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| F waits while C holds a record of its QP                  | completion out of order or repeated               |
+-----------------------------------------------------------+---------------------------------------------------+
| F waits while C holds an issue record                     | two QP table writes in one cycle                  |
+-----------------------------------------------------------+---------------------------------------------------+
| no append or extend picked while A holds one              | tracking lists and free list hold every entry     |
|                                                           | once (invariant)                                  |
+-----------------------------------------------------------+---------------------------------------------------+
| a pop of the last entry leaves the head to the next       | free head taken from a link never written         |
| append                                                    |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| no issue record picked while C holds an extend            | two tracking pool accesses in one cycle           |
+-----------------------------------------------------------+---------------------------------------------------+
| head read on entry skipped for an append, pop or extend   | two tracking pool accesses in one cycle           |
+-----------------------------------------------------------+---------------------------------------------------+
| W takes no record in the cycle in which a NAK passes      | passing NAK is not at the head                    |
+-----------------------------------------------------------+---------------------------------------------------+
| a NAK enters W only when F is empty in its DECIDE cycle   | passing NAK is not at the head                    |
+-----------------------------------------------------------+---------------------------------------------------+
| a MODIFY to ERROR parks the ACK queue from the cycle in   | hold not acknowledged within the bound            |
| which it is queued                                        |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| ACK record picked only while at most one other record     | no failure                                        |
| bound for B is in A, C and B                              |                                                   |
+-----------------------------------------------------------+---------------------------------------------------+
| issue record picked only with the walk's ports free       | no failure                                        |
+-----------------------------------------------------------+---------------------------------------------------+
| a walk starts only when F is empty or finishes            | no failure                                        |
+-----------------------------------------------------------+---------------------------------------------------+

The pipeline rows down to the issue records drained during a hold were run before the record pipeline was
added, and the rows from the ACK record's wait to the configuration record's were run on the record pipeline
before its memory commands were registered. The rows below them were run on the registered pipeline with three
ACK records and no liveness check. Two rules of the earlier architecture were taken out without a failure,
because the model has only two QPs. An ACK record picked while B is full would need a third QP, since B, W and
the new record would all hold different QPs. A recovery job or flush record that did not wait for an empty
pipeline still found it empty, because ACK records stop while one waits and the hold takes longer than the
pipeline needs to drain.

Three rules of the registered pipeline were taken out without a failure. Records in A, C and B belong to
different QPs, so with two QPs no more than two of them are bound for B, and B never overflows. A walk over
two entries holds both credits, so no issue record of the other QP can meet it, and a walk over one entry
reads only its head, which yields to the pick on entry. The model keeps F's result apart from the walk's, and
no walk reached its stop while F still waited, so the walk-start rule is not needed at this size either. All
three need a third QP or a third credit to show their failure, and the unit tests of Design review results,
P16 and P17, cover them.

5. Findings and decisions
=========================

5.1 Records during a replay
---------------------------

After a local ACK timeout the responder may already hold PSNs that the rewind is about to send again. The
model found a coalesced ACK that then acknowledged PSNs that had not been sent again. The block returned more
credits than the QP held, so CREDIT_FREE exceeded 4,096, the oldest unacknowledged PSN passed the live PSN,
and a WQE could complete while its replay was still reading its payload. An implied sequence error leaves the
responder ahead in the same way, and a NAK can also name a PSN past the live one.

A timeout rewind and an implied sequence error therefore start a replay, whose horizon is the live PSN before
the rewind. A rewind during a replay keeps it and moves the horizon on if the live PSN is further. The replay
ends when the oldest unacknowledged PSN reaches the horizon, because only then have all reordered packets
become duplicates at the responder. During a replay the following rules apply.

- The segmenter sends an issue record for every packet and Read request whose PSN is before the horizon, so
  the retransmit unit knows the live PSN. It uses the spare issue record kind (value 3).
- An ACK, NAK or Read response acknowledges no PSN at or past the live PSN. A Read response at or past it is
  dropped.
- The acknowledgement window runs at least to the PSN before the horizon.

Each of these rules was needed (section 4). The block applies the first two outside a replay as well, because
a reordering network can bring a record past the live PSN at any time, such as a NAK at PSN 3 just after a
sequence NAK at 2 has rewound the QP to 2. The models check them during a replay only.

5.2 Repeated Read requests
--------------------------

A Read is cut into several requests when credits are short, so its request boundaries depend on the credits
free at the time. The model found a reissue after an implied sequence error that reached past the original
request it repeated. A responder serves a duplicate Read only inside the original request, so the QP would
time out until its retries ran out. During a replay, a Read request that starts before the horizon asks for
exactly one response, which always lies inside one original request. The rewind writes the horizon into the
send state for the segmenter.

A rewind to p inside a Read leaves only the responses before p in its tracking entry, which then ends at p - 1
with its done flag cleared. The reissue's issue record extends it again, and the tracking list always ends at
the PSN where the next issue record starts.

5.3 Missing Read responses
--------------------------

An ACK that passes a missing Read response is an implied sequence error (Design review results, R5). The model
found that a NAK does the same. A sequence, RNR or fatal NAK for a Send after a Read acknowledged the PSNs
before it and completed the Read without its last response. Every NAK whose PSN is past the expected response
of the oldest incomplete Read is therefore handled as an implied sequence error at the expected PSN, and the
NAK itself has no further effect.

After a timeout rewind, records from the original transmission still arrive and pass the response that the
repeated request will bring. The model found that each raised a further implied sequence error, so one fault
cost two retries. The rule of Design review results, C3 (ignore out-of-order responses until the expected one
arrives) therefore covers ACKs and NAKs as well as Read responses, starts at a timeout rewind as well as at an
implied sequence error, and ends when the expected response arrives or the replay ends.

5.4 Copies of a sequence NAK
----------------------------

A network copy of a sequence NAK can arrive after the retransmission it caused has been accepted, and rewinds
the QP behind the responder again. The responder sends one NAK per gap, so a sequence NAK at the PSN of the
QP's last sequence NAK rewind, with no acknowledgement since, is a copy and is dropped.

5.5 Retry counts
----------------

The retry count is reloaded from the QP context whenever an ACK or Read response acknowledges new PSNs. The
model found that without the reload, losses far apart add up until the QP goes to error. A NAK's implied
acknowledgement does not reload the count. The RNR retry count is reloaded the same way.

5.6 RNR NAK
-----------

An RNR NAK rewinds the QP to p at once and blocks it, and the delay's expiry only unblocks it. A QP that
waited up to 655 ms with its PSNs outstanding would hold their credits for that long and could starve every
other QP. The rewind also clears the QP's slots, as Design review results, C5 asks. During the wait the QP's
one deadline is the RNR delay, and no ACK timeout is armed. A copy of the RNR NAK that arrives during the wait
finds nothing in the window.

5.7 Hold release after a rewind
-------------------------------

The retransmit unit released its hold in the cycle in which it sent the flush to the prefetch unit. The model
found the flush waiting one cycle behind another QP's release for the work update channel, while the scheduler
saw the hold released and the old has-work bit still set. It granted the QP, and the packet paired the rewound
send state with the old head WQE. The flush from the retransmit unit to the prefetch unit is therefore a
valid/ready channel whose ready is high only in the cycle in which the prefetch unit applies the flush and
sends the work update that clears has-work. The retransmit unit releases the hold only after that handshake.
An error move needs no wait, because it blocks the QP in the same cycle.

5.8 A hold and a grant in the same cycle
----------------------------------------

The model registers a hold request, so its last picker stage sees the hold one cycle later and a grant made
in the cycle in which the hold request arrives stands. The hold is then acknowledged after that packet has
checked in. The model reaches this case, which gives the bounds of section 3.3. The scheduler RTL also
checks a hold request arriving in its decision cycle and cancels that grant, as the interface specification
(section 11) states. Both orders keep the QP's ownership, and the model's is the slower one for the bound.

5.9 Error moves from software
-----------------------------

For a MODIFY to ERROR the registers hold the QP, write the state, block the QP and tell the retransmit unit.
The retransmit unit then takes its own hold before the error move, so every issue record of the QP is applied
before the flush starts. Without it an issue record still queued would land on a QP in error and leak a
tracking entry.

The registers keep their hold, and software cannot start another command, until the retransmit unit reports
that the move has ended. Otherwise a WRITE that follows a MODIFY to RESET could bring the QP up while the
reset move still waits for the unit, and the new packets' issue records would be discarded by that move. The
model has no WRITE or RESET, but it checks that the longer register hold cannot deadlock: both owners then
hold the QP at once, and the command can wait for another QP's recovery, which the model reaches.

5.10 Deferred walk read
-----------------------

The architecture states that a walk over n entries takes n + 2 cycles in W. The model found a walk that took
n + 3. An ACK record of QP 1 is picked while a Read extension of QP 0 is queued. In the next cycle the ACK
record is in B, W and F are empty and the walk has nothing to read, so the extension is picked. One cycle later
the ACK record enters DECIDE in the cycle in which the extension writes the pool at C, and the walk defers its
first read. Only the first read can be deferred, because no issue record is picked while the walk has an entry
to read, so a walk takes at most n + 3 cycles in W, and a record of another QP can follow 4 cycles after it
instead of 3. The figures for the ACK path in the interface specification must allow for the extra cycle.

The case was found in the pipeline before the memory commands were registered. In the registered pipeline the
ACK record reads its head entry as it enters W, and that read is skipped only for an append or pop at P or an
extend at C, none of which leaves an extend at C in the next cycle, and no issue record is picked while
DECIDE waits to read the head. The model no longer reaches a deferred read, so the 2n + 3 cycles that the
architecture allows for it stand as a bound that is not met (section 3.4).

5.11 Records picked in the DECIDE cycle of a NAK
------------------------------------------------

A NAK that passes its window check at DECIDE cancels the ACK records picked after it. The pick rules keep B
and C free of ACK records in that cycle, but P can pick the next ACK record of another QP in the same cycle,
since the NAK's wait for its hold is not yet registered. If only the records standing in B and C are
cancelled, that record escapes. The model found it walking, retiring its message and completing at F, where
it removed the waiting NAK from the head of the ACK queue in its place. The cancel must therefore also remove
the record picked in the NAK's DECIDE cycle, as the model does, and the architecture must say so. The same
holds for an ACK record that stays at F for an implied sequence error.

5.12 Configuration records and issue records
--------------------------------------------

The architecture stops issue records while a configuration record waits. A MODIFY to ERROR or RESET reaches
the retransmit unit as a configuration record, which first takes its own hold (section 5.9), and the HOLD_ACK
comes through the issue record queue. If issue records stop as soon as the configuration record is at the
head of its queue, an issue record queued ahead of the HOLD_ACK is never picked. The model found this with an
issue record of QP 0 held back by an ACK record of QP 0 in the pipeline when software moved QP 0 to error. The
hold was never acknowledged. The rule must apply only to configuration records that are not moves. Once its
QP is held, a move runs as the recovery job, which lets up to four issue records pass it and then stops them
until the pipeline has drained. The model follows that rule, and no stall or missed hold was found with it.

5.13 Read error queue
---------------------

The payload streamer reports a failed packet into the retransmit unit's read error queue (4 entries) and
waits while the queue and its output register are full. The retransmit unit holds each failing QP in turn,
and the hold's HOLD_ACK passes the segmenter behind request packets whose DMA commands need reorder buffer
regions, which only the streamer frees. Neither model has the payload path, so this was run at the top level.
The run used 19 QPs at MTU 4,096. QPs 1 to 7 each posted a 4,096-byte Write whose payload read fails, then a good
one, and QPs 8 to 19 each posted four 4,096-byte Writes, with host read latency 300 cycles and the MAC always
ready. QP 1 moved to error, and then the streamer waited to report QP 7 while the queue held QPs 2 to 6. No
further hold was acknowledged and no frame left the block for 20,000 cycles. The same run with 6 failing
QPs completed. A failed packet must therefore be reported without waiting on the hold of another QP, for
example by a pending bit per QP in the retransmit unit in place of the queue.

5.14 Completion at DECIDE behind F
----------------------------------

The architecture lets up to two ACK records complete in one cycle, one at F and one at DECIDE, and lets an ACK
record follow one of its QP that is in W or F. The model found a younger record completing before an older
one. QP 0 has two Sends on the wire, and QP 1 has been moved to error. The ACK queue holds an ACK of QP 0 for
PSN 0, an ACK of QP 1 and an ACK of QP 0 for PSN 1, picked in that order, the last one while the first walks.
The first retires its entry and passes to F, and the ACK of QP 1 enters DECIDE in the same cycle. F then waits,
because the second ACK of QP 0 is in C, and the ACK of QP 1, which has nothing to acknowledge, is dropped and
completes at DECIDE while the older record is still in F.

The retransmit unit pops the ACK queue by count, so the slot freed is the older record's, which F still holds
as its own copy, and no completion changes order. The head of the queue is used again only by a passing NAK
or an implied sequence error, and neither can have an older record in F at that moment, so the early pop is
harmless. The architecture must still say that a record dropped at DECIDE may complete before an older one
that waits in F, and the model allows exactly that case. The walk-start rule of section 4.2.2 (a walk starts
only when F is empty or finishes) is reached in the same run.
