=========
Test plan
=========

1. Approach
===========

The block is verified at two levels. Unit testbenches cover the units whose corners are hardest to reach
from the ports: the CRC and frame closer against an independent CRC, the aligner, the QP context store's
forwarding, and the scheduler, prefetch, segmenter, payload DMA, retransmit, register and completion units
against Python models of their rules. The top-level testbench drives the ports only. It holds a transaction
model of the RC requester written from the interface specification, host memory with latency and reordering,
a 100 Gb/s MAC model, a remote peer that follows the InfiniBand responder rules and a local responder that
sends build commands. Expected values come from the models, never from the design.

Every top-level test checks the following on every frame and completion:

- scapy parses the frame, and the IPv4 checksum and ICRC recomputed by scapy and by the model match it,
- tshark dissects the capture and reports no malformed packet,
- wire PSNs of each QP are contiguous modulo 2^24,
- every posted WQE completes exactly once, in order per QP, and never before it was acknowledged,
- payload bytes equal host memory,
- ``tvalid`` never drops inside a frame, and the AXI rules of the interface specification hold (lkey in
  ARUSER, no burst across 4 KB or a 512-byte payload boundary, one-beat completion writes),
- QP context accesses stay at or below two per packet from the end of QP setup.

Tests run with assertions on, from a random initial state, on fixed seeds.

2. Directed tests
=================

The directed tests and what each covers are listed in the following table. Tests are named as
``module::test`` under ``dv/``.

+---------------------------------------------+-------------------------------------------------------------+
| Test                                        | Covers                                                      |
+=============================================+=============================================================+
| ``tests/test_basic::test_opcodes``          | every opcode in FIRST, MIDDLE, LAST and ONLY form           |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_every_mtu``        | MTU 256 to 4,096                                            |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_multi_slot``       | WQEs of one to four slots                                   |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_zero_length``      | zero-length Send and Write                                  |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_psn_wrap``         | PSN wrap at 2^24                                            |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_payload_lengths``  | every payload length 0 to 67, pad count                     |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_ackreq``           | AckReq rule inside long messages                            |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_payload::*``                   | SGEs at every byte offset, 4 KB crossings, tiny and empty   |
|                                             | SGEs, inline and SGL payloads                               |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_rings::*``                     | every ring size, ring wrap, doorbell racing ring wrap,      |
|                                             | fetches returned in reverse                                 |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_reads::*``                     | Read lengths, long Reads split by credits, lost Read        |
|                                             | response                                                    |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_acks::*``                      | coalesced ACKs, 4,096 outstanding messages, fast ACKs, CQ   |
|                                             | wrap                                                        |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_responses::*``                 | ACK and Read response builds interleaved with requests,     |
|                                             | RSP_FREE                                                    |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_sched::*``                     | weighted round robin shares, inline Send latency            |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_perf::test_throughput``        | wire throughput target                                      |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_reset::*``                     | ports in reset, block reset in mid-traffic, access in the   |
|                                             | first cycle after reset                                     |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_registers``        | register map, reset values, masks, PSLVERR, interrupts      |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_basic::test_ackreq_interval``  | AckReq interval register                                    |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_rules::*``                     | slot count and inline clamps, short SGE lists, CQ sizes     |
|                                             | 2^4 and 2^15, the build command rule                        |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_idle::*``                      | idle target after each kind of traffic                      |
+---------------------------------------------+-------------------------------------------------------------+
| ``tests/test_recovery::*``                  | sequence error NAK inside Writes and Reads, across the PSN  |
|                                             | wrap and the ring wrap, zero-length retransmit, random loss |
+---------------------------------------------+-------------------------------------------------------------+

3. Random tests
===============

``tests/test_random`` runs mixed Send, Write and Read traffic on many QPs on fixed seeds, with random
backpressure on the MAC, random host read latency and reordering, write response delay and record port
backpressure.

4. Planned recovery tests
=========================

The recovery cases below are part of the plan and wait for the recovery steps that are not built yet (the
interface specification, section 10.1). The counterexamples of the protocol models (Protocol models of
go-back-N recovery, section 4) join this list as top-level tests when those steps are built.

+------------------------------------------------------------+----------------------------------------------+
| Case                                                       | Expected                                     |
+============================================================+==============================================+
| NAK inside a 1 MB Write on one QP while 200 others stream  | wire PSNs restart exactly at the NAKed PSN,  |
| (a 16 KB Write beside 8 streaming QPs runs in              | payload re-read, one completion per WQE      |
| ``tests/test_recovery``)                                   |                                              |
+------------------------------------------------------------+----------------------------------------------+
| lost Read response (a NAK inside a Read runs in            | Read reissued from the missing PSN with the  |
| ``tests/test_recovery``)                                   | address and length adjusted                  |
+------------------------------------------------------------+----------------------------------------------+
| one lost response inside a long Read with stale responses  | exactly one retry spent                      |
| still arriving                                             |                                              |
+------------------------------------------------------------+----------------------------------------------+
| QP forced to error mid-message, WQEs posted before and     | acknowledged WQEs SUCCESS, cause WQE its     |
| after                                                      | status, the rest FLUSHED, each exactly once  |
+------------------------------------------------------------+----------------------------------------------+
| lost ACKs ending in a timeout, retry exhaustion            | rewind to the oldest unacknowledged PSN,     |
|                                                            | then RETRY_EXCEEDED                          |
+------------------------------------------------------------+----------------------------------------------+
| RNR NAK with its delay measured, eight QPs in RNR waits    | delay per the RNR timer table, other QPs     |
| while a ninth rings                                        | keep sending                                 |
+------------------------------------------------------------+----------------------------------------------+
| 17 Reads of 64 KB against a limit of 16                    | at most ``max_rd`` Read requests outstanding |
+------------------------------------------------------------+----------------------------------------------+
| payload read error on the second of three WQEs             | the second completes LOCAL_ACCESS_ERROR      |
+------------------------------------------------------------+----------------------------------------------+
| repeated error and reset of busy QPs, then full traffic    | CREDIT_FREE returns to 4,096 when idle       |
+------------------------------------------------------------+----------------------------------------------+
| QP reset with a doorbell in the first cycle after it       | the doorbell is handled                      |
+------------------------------------------------------------+----------------------------------------------+
