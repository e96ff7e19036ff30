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

Tests run with assertions on, from a random initial state, on fixed seeds. The seed also selects the
simulator's initial state, and a test module that names ``SIM_SEEDS`` is run once on each of them.

Each top-level test also logs the largest ACK path count of the top level and the longest wait of a
recovery job, RNR expiry or flush record at the retransmit unit's pick stage, counted from the cycle in
which the job can be taken to the cycle in which it is taken. ``python3 dv/run.py top --wait-figures``
runs the tests and then prints the largest of each over the run, with the tests that reached it.
The test run on the synthesized netlist logs neither figure, because the netlist keeps the ports but not
those inner signals.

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
| ``tests/test_units_edge::test_read_turns``  | payload reads and WQE fetches that wait together at the     |
|                                             | AXI master are granted in turn                              |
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
| ``tests/test_command_order::*``             | MODIFY to RESET and to ERROR of one QP while another QP's   |
|                                             | recovery holds the retransmit unit (a NAK stopped on a full |
|                                             | CQ, a NAK retiring 120 messages, payload read errors of     |
|                                             | several QPs), busy held through that recovery, a WRITE at   |
|                                             | CMD_DONE followed by new WQEs, a reset that discards a      |
|                                             | pending payload read error report, and a reset at several   |
|                                             | delays after the QP's own payload read error                |
+---------------------------------------------+-------------------------------------------------------------+

3. Random tests
===============

``tests/test_random`` runs mixed Send, Write and Read traffic on many QPs on fixed seeds, with random
backpressure on the MAC, random host read latency and reordering, write response delay and record port
backpressure.

4. Recovery, system and register tests
======================================

The recovery tests drive faults from the remote peer model (lost packets, lost ACKs, NAKs of every kind, RNR
NAKs, duplicate and stale records), from host memory (payload read errors) and from software (MODIFY to ERROR
or RESET). The model predicts the wire sequence, completions, counters and error log. The tests and what each
covers are listed in the following table. Tests that wait on a step not yet built are listed in
``dv/known_issues.txt``.

+--------------------------------------------------------+--------------------------------------------------+
| Test                                                   | Covers                                           |
+========================================================+==================================================+
| ``tests/test_recovery::test_nak_in_write``,            | sequence error NAK inside Writes and Reads, a    |
| ``test_nak_in_read``, ``test_nak_psn_wrap``,           | 16 KB Write beside streaming QPs, PSN wrap, SGE  |
| ``test_nak_zero_length``, ``test_nak_sge_boundaries``, | boundaries, a zero-length Send resent, a         |
| ``test_nak_ring_wrap``, ``test_doorbell_race_refetch`` | doorbell racing ring wrap during a refetch       |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery::test_repeated_naks``,           | repeated NAKs, duplicate and stale ACKs, NAKs    |
| ``test_duplicate_stale_acks``,                         | beside other QPs' WQE releases                   |
| ``test_nak_beside_releases``                           |                                                  |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery::test_random_loss``,             | random loss, NAKs, RNR NAKs, fatal NAKs, payload |
| ``test_random_recovery``                               | read errors and MODIFY to ERROR on fixed seeds,  |
|                                                        | with the three invariants                        |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_errors::test_fatal_nak_mid_message``      | remote access, invalid request and remote        |
|                                                        | operational error NAKs mid-message, WQEs posted  |
|                                                        | before and after, one completion each            |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_errors::test_modify_error_mid_message``,  | MODIFY to ERROR mid-message and during a NAK     |
| ``test_modify_error_during_rewind``                    | rewind                                           |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_errors::test_payload_read_error``         | read error on the second of three WQEs           |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_read_failures::``                         | a failed Read response packet is the only packet |
| ``test_response_failure_alone``                        | missing, and nothing is reported                 |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_read_failures::``                         | a Write posted while a failing Read response     |
| ``test_response_failure_then_write``                   | read is outstanding is sent and completes, the   |
|                                                        | QP stays in RTS                                  |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_read_failures::``                         | every Read response of a QP whose request packet |
| ``test_request_failure_then_responses``                | failed its read is sent                          |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_read_failures::``                         | no inline, Read or zero-length request packet    |
| ``test_nothing_after_failed_request``                  | leaves after a failed one, so the wire skips no  |
|                                                        | PSN                                              |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_errors::test_cq_full_during_recovery``    | a NAK waiting behind a full CQ                   |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_errors::test_error_reset_busy_qps``,      | repeated error and reset of busy QPs, credits    |
| ``test_reset_doorbell_first_cycle``,                   | back to 4,096, a doorbell in the first cycle     |
| ``test_error_log_overrun``                             | after a reset, error log overrun                 |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_empty_moves::``                           | MODIFY to ERROR and to RESET of QPs with nothing |
| ``test_moves_of_emptied_qps``                          | tracked, from four power-up states (simulator    |
|                                                        | seeds 1, 3, 5 and 7)                             |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_timeouts::test_ack_timeout``,             | lost ACKs ending in a timeout, a lost            |
| ``test_lost_retransmission``,                          | retransmission, retry exhaustion by timeouts and |
| ``test_retry_exhausted_timeouts``,                     | by NAKs, retry count reload, copies of a         |
| ``test_retry_exhausted_naks``, ``test_retry_reload``,  | sequence NAK dropped                             |
| ``test_nak_copy_dropped``                              |                                                  |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_timeouts::test_rnr_delay``,               | RNR delay against the timer table, many QPs in   |
| ``test_rnr_many_waits``, ``test_rnr_exhausted``,       | RNR waits, RNR retry exhaustion, MODIFY to ERROR |
| ``test_rnr_then_modify_error``                         | during an RNR wait                               |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_rnr_wait::test_rnr_wait_holds_no_slots``  | eight QPs in an RNR wait with timer code 0 hold  |
|                                                        | no WQE slots, and a ninth QP's four-slot Send    |
|                                                        | leaves within 1,000 cycles                       |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_timeouts::test_max_rd``,                  | the Read limit, credit exhaustion with long      |
| ``test_credit_exhaustion_reads_nak``                   | Reads and a NAK on another message               |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_timeouts::test_replay_clamp``,            | the replay rules and the protocol models'        |
| ``test_replay_window``,                                | counterexamples: clamp at the live PSN, window   |
| ``test_replay_read_one_response``,                     | to the horizon, one-response Reads, implied      |
| ``test_implied_on_ack``, ``test_implied_on_nak``,      | sequence errors on ACKs and NAKs, one retry for  |
| ``test_stale_responses_one_retry``,                    | one lost response                                |
| ``test_stale_after_timeout``                           |                                                  |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_scenario::test_nak_in_long_write``        | a NAK inside a long Write on one QP while about  |
|                                                        | 190 others stream, shares reported (1 MB with    |
|                                                        | ``--full``)                                      |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_small::test_small_message_rate``          | zero-length and 64-byte Sends on 16 QPs, every   |
|                                                        | packet acknowledged, record port rate            |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_records::*``                              | back-to-back ACK, NAK and READ_RSP records of    |
|                                                        | one QP and across 2 to 32 QPs, NAK copies, stale |
|                                                        | and out-of-window ACKs, an RNR NAK after an ACK, |
|                                                        | swapped Read responses, build commands among ACK |
|                                                        | bursts, random record streams with edited ACKs   |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_holds::test_read_errors_many_qps``        | payload read errors on 7 and 12 QPs beside 12    |
|                                                        | streaming QPs with a 300-cycle read latency      |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_holds::test_hold_fragmented``             | a hold behind request packets of 14 SGEs that    |
|                                                        | each cross a 512-byte block, longest hold        |
|                                                        | reported                                         |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_contention::``                            | sequence error, RNR and remote error NAKs and    |
| ``test_recovery_under_small_packets``                  | ACK timeouts beside zero-length Sends on 32 QPs  |
|                                                        | at the MAC's packet rate, port waits reported    |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_contention::``                            | a payload read error kept pending behind 16      |
| ``test_read_error_after_rewrite``                      | other QPs' error moves across a MODIFY to RESET  |
|                                                        | and a WRITE, then a second failure on a later    |
|                                                        | WQE                                              |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_contention::test_write_at_reset_end``     | a context WRITE as soon as a MODIFY to RESET of  |
|                                                        | a QP with an unacknowledged packet ends, credits |
|                                                        | back to 4,096                                    |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_contention::``                            | ACK and Read response build commands beside full |
| ``test_builds_under_request_load``                     | request load on 16 QPs, response order and the   |
|                                                        | request packets ahead of each response           |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_cover::test_stale_response_after_replay`` | a stale Read response ignored after a replay     |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::test_reordered_nak_pair`` | a sequence error NAK 1 to 100 cycles after       |
|                                                        | another at the PSN before it, credits back once  |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::``                        | ACKs past the live PSN of a Write still being    |
| ``test_ack_past_live_unsent``                          | sent, cut back to it                             |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::``                        | MODIFY to ERROR and to RESET written around the  |
| ``test_modify_meets_timeout``                          | first ACK timeout rewind, credits back once      |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::test_modify_after_rnr``   | MODIFY to ERROR and to RESET 0 to 58 cycles      |
|                                                        | after an RNR NAK rewind, credits back once       |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::``                        | MODIFY to RTS around a timeout rewind, which the |
| ``test_modify_rts_meets_timeout``                      | QP keeps                                         |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::``                        | a remote access error NAK around the first ACK   |
| ``test_access_nak_meets_timeout``                      | timeout, status, syndrome and error log          |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_recovery_meets::``                        | a sequence error NAK at the live PSN during a    |
| ``test_sequence_nak_during_replay``                    | replay, with nothing tracked there               |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::test_stale_nak_reported``      | a sequence error NAK past a Read that an implied |
|                                                        | sequence error left unsent, with retry_cnt 1,    |
|                                                        | dropped without a count or a second rewind       |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::test_stale_nak_sweep``         | sequence, RNR and remote access error NAKs 1 to  |
|                                                        | 200 cycles after that implied sequence error,    |
|                                                        | before and after the Read is sent again, each    |
|                                                        | dropped                                          |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::test_stale_nak_rounds``        | six lost Read responses with a stale sequence    |
|                                                        | error NAK in every other round, six rewinds and  |
|                                                        | QP context accesses within the limit             |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::test_stale_nak_behind_send``   | a timeout rewind onto a Send with a Read behind  |
|                                                        | it, and a sequence error NAK past the Read one   |
|                                                        | cycle after the Send restarts, with retry_cnt 1, |
|                                                        | dropped without a count                          |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::``                             | sequence, RNR and remote access error NAKs past  |
| ``test_stale_nak_behind_send_sweep``                   | that Read 1 to 200 cycles after the rewind,      |
|                                                        | before the Read is sent again, each dropped      |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::test_stale_nak_second_read``   | the NAK past a second or third Read behind       |
|                                                        | Sends, after the earlier Reads were sent again   |
|                                                        | and answered, dropped                            |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_stale_nak::``                             | sequence and remote access error NAKs past the   |
| ``test_nak_before_unsent_read_acts``                   | live PSN but not past the unsent Read, acted on  |
|                                                        | as cut back to the live PSN                      |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_regs::*``                                 | reset values, read and write, address map and    |
|                                                        | PSLVERR, interrupts, counters, error log, the    |
|                                                        | first access after reset                         |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_reset::*``                                | ports in reset, block reset in mid-traffic, an   |
|                                                        | APB access and a record in the first cycle after |
|                                                        | reset, QP WRITE and RESET with a doorbell in the |
|                                                        | first cycle after                                |
+--------------------------------------------------------+--------------------------------------------------+
| ``tests/test_reset::test_record_ready_when_idle``      | the record port ready in 100 idle cycles after   |
|                                                        | setup, and an ACK record taken in its first      |
|                                                        | cycle                                            |
+--------------------------------------------------------+--------------------------------------------------+

5. Formal proofs
================

``make formal`` proves properties of the units whose ordering and ownership rules random traffic reaches
least often. Each proof runs the unit's own RTL at a reduced size inside a harness under ``dv/formal/``. The
harness drives the unit's inputs within the rules of its neighbours and numbers the transfers it hands over.
It either follows one transfer chosen freely at the start and checks that transfer where it leaves, or
writes each transfer's number into its data. The same checks then run as concurrent assertions in the
simulator for 20,000 random cycles with resets between runs, where the RTL's own assertions also check the
harness against the input rules of each unit. The harnesses share three small modules: the reset at the
start of a proof (``lyr_formal_reset``), the choice of the watched number (``lyr_formal_watch``) and a
request held until accepted (``lyr_formal_hold``).

The proofs and their sizes are listed in the following table. Every proof is unbounded: PDR proves the
property directly, and k-induction proves it together with lemmas that tie each pipeline stage to the
harness counts. The lemmas are checked in the same run and in the simulator.

+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| Proof                  | Unit                       | Properties                               | Size                  | Engine        |
+========================+============================+==========================================+=======================+===============+
| ``lyr_fifo_order``     | ``lyr_fifo``, ``lyr_skid`` | order, no loss, no invented transfer     | depth 3 and 4         | k-induction,  |
|                        |                            |                                          |                       | depth 6       |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_qpc_own``        | ``lyr_qpc_store``          | at most one checkout entry per QP, a     | 2 and 3 entries,      | PDR           |
|                        |                            | check-in finds its entry, an entry       | 4 QPs, 4 clients,     |               |
|                        |                            | exists exactly while its QP is checked   | RAM data not modelled |               |
|                        |                            | out                                      |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_dma_tags``       | ``lyr_dma_issue``          | no tag issued while outstanding, each    | 4 tags, 8 regions,    | k-induction,  |
|                        |                            | tag freed exactly once, every beat of a  | interleaved returns   | depth 8       |
|                        |                            | read written to its region and beat,     |                       |               |
|                        |                            | return and error reported for its packet |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_dma_regions``    | ``lyr_dma_tracker``        | no region handed out while its read is   | 3 and 5 regions,      | k-induction,  |
|                        |                            | in use, a region free exactly while      | 4 tags, skips of 0 to |               |
|                        |                            | fewer reads than regions are in use,     | 3 reads               | depth 8       |
|                        |                            | each read loaded or skipped once and in  |                       |               |
|                        |                            | order, a loaded read finds its own       |                       |               |
|                        |                            | region and fields                        |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_dma_drop``       | ``lyr_dma_tracker``        | a packet offered failed exactly when an  | 3 and 5 regions,      | k-induction,  |
|                        |                            | error hit one of its reads, a skip       | 4 tags, 2 QPs, up to  | depth 3       |
|                        |                            | starting at the packet's first read and  | 3 reads per packet    |               |
|                        |                            | covering exactly its read count, a kept  |                       |               |
|                        |                            | packet loading only its own reads and    |                       |               |
|                        |                            | ending with all of them taken, no region |                       |               |
|                        |                            | leaked                                   |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_closer_start``   | ``lyr_closer_fifo``        | start rule, ``tvalid`` held from the     | CRC latency 0, 4-beat | k-induction,  |
|                        |                            | first to the last beat of a frame,       | FIFO, 2 frames of up  | depth 6       |
|                        |                            | beats in order with dropped frames       | to 7 beats            |               |
|                        |                            | removed                                  |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
|                        |                            | the same at the shipped CRC latency of 5 | CRC latency 5,        | k-induction,  |
|                        |                            | cycles                                   | 16-beat FIFO, 2       | depth 10      |
|                        |                            |                                          | frames of up to 31    |               |
|                        |                            |                                          | beats, safe beat 1    |               |
|                        |                            |                                          | or 2                  |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_cmpl_order``     | ``lyr_cmpl_writer``        | each CQE written at the slot its CQ's    | 2 CQs of 16 entries,  | k-induction,  |
|                        |                            | producer index names with the phase of   | host consumes at will | depth 6       |
|                        |                            | that pass, the index advanced once per   |                       |               |
|                        |                            | write, completions in order with their   |                       |               |
|                        |                            | own data, none lost or invented          |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+
| ``lyr_axi_route``      | ``lyr_axi_master``         | every R beat reaches the client its ID   | full size, R data a   | k-induction,  |
|                        |                            | names, unchanged and in order, AR        | repeated byte         | depth 6       |
|                        |                            | requests leave unchanged and in order,   |                       |               |
|                        |                            | a read client waits at most two cycles   |                       |               |
|                        |                            | while ARREADY is high                    |                       |               |
+------------------------+----------------------------+------------------------------------------+-----------------------+---------------+

``make formal`` runs the 13 proof tasks in parallel and then the simulation. It took 7 min 37 s on a
loaded machine, and every task passed. The longest tasks are ``lyr_dma_drop`` with 5 regions (456 s) and
with 3 regions (92 s) and ``lyr_closer_start`` at latency 5 (168 s), where the induction closes at a
length of 6. Every other task takes under 15 s. Only ``lyr_qpc_own`` still uses PDR.

5.1 Frame FIFO start rule
-------------------------

The closer writes each beat of a frame into the frame FIFO as it leaves the CRC, and the reader learns of
the frame at its safe beat, the last header beat. A frame that ends in a drop never reaches the reader. The
reader starts the oldest released frame once the FIFO holds its start count of beats, which is the whole
frame or one beat more than the frame's bubble count, and no more than the FIFO depth. The proof states the
rule as three properties:

- a frame starts only after its safe beat is written,
- the frame still being written starts only with its start count of beats in the FIFO,
- once a frame has started, ``tvalid`` stays high until its last beat is taken.

The third holds only for a writer that keeps pace. A frame that starts before it is whole may idle after its
first beat for its start count less one cycles, and for no more than the FIFO depth less the CRC latency
less three. Cycles in which the FIFO has no beat room are not counted. At full size this is 64 − 5 − 3 = 56
cycles, the limit given for the payload stream (lyr_rnic_tx microarchitecture, section 3.2). The harness
carries the parity of each beat's number in data bit 0 and checks it at the output.

The proof runs twice. The first task takes the CRC latency as zero, with a 4-beat FIFO, where the limit is
one idle cycle. The second runs the latency of the shipped closer (``CRC_LATENCY``, five register stages)
with a 16-beat FIFO, the smallest power of two that leaves idle cycles to spare at that latency, and the
limit is eight idle cycles. A beat then takes its reservation five cycles before it reaches the FIFO. The
lemmas count the beats in the delay line as reserved and compare the FIFO with the source state of five
cycles earlier, and the induction depth of 10 spans a beat's whole passage through the line. The safe or
drop beat is the last header beat, so with two or three header beats it is beat 1 or 2, and the harness
drives no later one (``SAFE_MAX``). This matters at latency because a dropped frame keeps its reservations
until its drop beat leaves the delay line. The simulator runs both sizes and also the full 64-beat FIFO at
the shipped latency, each with the lemmas.

5.2 Reorder regions and read skips
----------------------------------

The tracker hands out reorder regions as a ring in the order of the reads and counts the regions in use.
In ``lyr_dma_regions`` the harness streamer loads the oldest waiting read once its region is counted, holds
at most one loaded read, frees it before or as it loads the next, and skips any number of waiting reads
while it holds none. The region checks therefore hold for a skip of any length.

``lyr_dma_drop`` ties each skip to its packet. Its streamer follows the packet sequencing of the payload
DMA streamer. A packet is loaded when the streamer is idle or as the last chunk of the packet before it
issues. A kept packet loads its first read at once and each further read as the read before it is freed,
until a read that ends the packet. A failed or poisoned packet skips, in one step, the read count that was
offered with it, and a failed request packet halts its QP and poisons the QP's later packets. Packets of
two QPs mix requests, responses and inline packets, an error response may hit any read in flight, and a
context write may restart either QP at any time. The harness numbers packets as they open and reads as they
take a region, and follows one packet chosen at the start. The proof shows the following:

- the packet is offered failed exactly when an error response hit one of its reads,
- a skip for the packet starts at its first read and covers exactly its read count,
- a kept packet loads only its own reads, and the packet ends with every one of its reads loaded or skipped,
- every loaded read has a counted region, and a region is free exactly while fewer reads than regions are
  in use, so a skip leaks no region and frees none of another packet.

Error responses are driven on slots with a read outstanding. That a returned beat's error names the slot of
its own read is shown by ``lyr_dma_tags``. The streamer's copy of the offered read count (``drop_reads``)
is covered by the payload DMA unit tests of read errors and failed QPs (``unit/dma::test_read_errors``,
``unit/dma::test_failed_qp_halt``).

5.3 Planted faults
------------------

Each proof was shown to fail on a copy of its RTL with one planted fault, and the simulation of the same
checks failed on the same copy. The faults of the proofs added or changed last are listed in the following
table.

+------------------------+-----------------------------------------------------+------------------------------------+
| Proof                  | Planted fault                                       | Result                             |
+========================+=====================================================+====================================+
| ``lyr_fifo_order``     | ``lyr_fifo`` read pointer wraps one entry early     | lemma fails at step 4 (depth 3)    |
|                        |                                                     | and step 5 (depth 4), order check  |
|                        |                                                     | fails in simulation                |
+------------------------+-----------------------------------------------------+------------------------------------+
| ``lyr_dma_tags``       | a tag is freed at every returned beat, not only at  | freed-once check fails at step 7,  |
|                        | the last                                            | same check fails in simulation     |
+------------------------+-----------------------------------------------------+------------------------------------+
| ``lyr_dma_regions``    | skip wraps the read pointer only past the region    | lemma fails at step 6 (3 regions), |
|                        | count (``>`` for ``>=``)                            | load check fails in simulation     |
+------------------------+-----------------------------------------------------+------------------------------------+
| ``lyr_closer_start``   | frame starts one beat before its start count        | start count check fails at step 3  |
|                        | (``fill_now + 1 >= start_beats``)                   | (latency 0) and at step 8          |
|                        |                                                     | (latency 5), ``tvalid`` and start  |
|                        |                                                     | count checks fail in simulation    |
+------------------------+-----------------------------------------------------+------------------------------------+
| ``lyr_dma_drop``       | the first read of a packet is left out of its read  | slot and region lemmas fail at     |
|                        | count (``pkt_reads`` starts at 0)                   | step 2, skip, load and             |
|                        |                                                     | whole-packet checks fail in        |
|                        |                                                     | simulation                         |
+------------------------+-----------------------------------------------------+------------------------------------+
| ``lyr_dma_drop``       | a skip returns one region whatever its read count   | region lemma fails at step 7,      |
|                        |                                                     | region-free check fails in         |
|                        |                                                     | simulation                         |
+------------------------+-----------------------------------------------------+------------------------------------+

6. Coverage
===========

6.1 Line and branch coverage
----------------------------

``make coverage`` runs every unit and top-level test with line and branch coverage, merges the results and
compares the figures for the RTL files with the 90% goal, less the points listed with a reason in
``dv/coverage_exclusions.txt``. The RAM wrappers count, although their macro tiling is built only for
synthesis, so their figures are low in the generic build.

6.2 Cover points
----------------

The top-level testbench samples the cover points of this section at the ports and in the transaction model,
never inside the RTL. Each simulator run writes the hits of its tests to ``cover.json`` beside its
``results.xml`` (``cover_1.json`` beside ``results_1.xml`` after a restart). ``make coverage`` adds up the hits
of the tests that passed, lists every point with its hits and the number of tests that hit it, and fails when a
point was never hit. A point can be excluded only by a line ``cover:<point>`` with a reason in
``dv/coverage_exclusions.txt``, so a point whose sampling never runs fails like any other. The sampling sites
are listed in the following table.

+--------------+-------------------------------------------------------------------------------------------+
| Site         | Sampled                                                                                   |
+==============+===========================================================================================+
| frame        | by the frame monitor on ``m_axis_tx`` once the model has checked the frame                |
+--------------+-------------------------------------------------------------------------------------------+
| record       | by the record port driver when a record is accepted, with the model's action on it        |
+--------------+-------------------------------------------------------------------------------------------+
| completion   | by the CQ poller once the model has matched the completion                                |
+--------------+-------------------------------------------------------------------------------------------+
| register     | by the APB master when the access completes                                               |
+--------------+-------------------------------------------------------------------------------------------+
| host         | by host memory when it takes an AR request                                                |
+--------------+-------------------------------------------------------------------------------------------+
| command      | by the environment's MODIFY and block reset steps, before the model moves                 |
+--------------+-------------------------------------------------------------------------------------------+

The packet points are listed in the following table. Every frame is checked in full by the model, so a hit
means that the packet left the block in the stated form.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``wire.send_first``,               | a Send packet of that form                                 | frame      |
| ``wire.send_middle``,              |                                                            |            |
| ``wire.send_last``,                |                                                            |            |
| ``wire.send_only``                 |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.write_first``,              | a Write packet of that form, with a RETH on FIRST and ONLY | frame      |
| ``wire.write_middle``,             |                                                            |            |
| ``wire.write_last``,               |                                                            |            |
| ``wire.write_only``                |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.read_request``              | a Read request, with a RETH                                | frame      |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.read_response_first``,      | a Read response packet of that form built from BUILD_RD,   | frame      |
| ``wire.read_response_middle``,     | with an AETH on FIRST, LAST and ONLY                       |            |
| ``wire.read_response_last``,       |                                                            |            |
| ``wire.read_response_only``        |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.acknowledge``               | an ACK built from BUILD_ACK                                | frame      |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.mtu_256``,                  | a FIRST or MIDDLE Send or Write packet carries exactly the | frame      |
| ``wire.mtu_512``,                  | MTU of the point's name                                    |            |
| ``wire.mtu_1024``,                 |                                                            |            |
| ``wire.mtu_2048``,                 |                                                            |            |
| ``wire.mtu_4096``                  |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.psn_wrap``                  | a request packet has PSN 0 on a QP whose initial PSN is    | frame      |
|                                    | not 0                                                      |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.zero_length_send``,         | a SEND_ONLY packet without payload, or a WRITE_ONLY packet | frame      |
| ``wire.zero_length_write``         | with DMA length 0                                          |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.ackreq_inside``,            | AckReq is set on a FIRST or MIDDLE packet with             | frame      |
| ``wire.ackreq_interval``           | ACKREQ_INTERVAL at 0, or at a LOG2 above 0                 |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.solicited``                 | SE is set on a Send LAST or ONLY packet                    | frame      |
+------------------------------------+------------------------------------------------------------+------------+
| ``wire.frame_backpressure``        | a frame takes more cycles from its first to its last beat  | frame      |
|                                    | than it has beats, because ``tready`` was low              |            |
+------------------------------------+------------------------------------------------------------+------------+

The WQE and ring points are listed in the following table.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``wqe.inline``                     | an inline WQE completes with SUCCESS                       | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.sge_crosses_4k``             | a WQE with an SGE across a 4 KB boundary completes with    | completion |
|                                    | SUCCESS                                                    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.sge_unaligned``              | a WQE with an SGE address that is not a multiple of 32     | completion |
|                                    | completes with SUCCESS                                     |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.sge_empty``                  | a WQE with an SGE of length 0 completes with SUCCESS       | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.sge_list_short``             | a WQE whose SGE lengths add up to less than its message    | completion |
|                                    | length completes with SUCCESS                              |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.four_slots``                 | a WQE of four slots completes with SUCCESS                 | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``wqe.ring_wrap``                  | a WQE whose slots wrap around the ring end completes with  | completion |
|                                    | SUCCESS                                                    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``ring.doorbell_race_wrap``        | a DOORBELL write moves the producer index into a later     | register   |
|                                    | pass over the ring than the QP's previous doorbell while a |            |
|                                    | WQE fetch from that ring is outstanding                    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``doorbell.queue_full``            | a DOORBELL write started with no other APB access queued   | register   |
|                                    | takes more than 4 cycles, because the doorbell queue was   |            |
|                                    | full                                                       |            |
+------------------------------------+------------------------------------------------------------+------------+

The Read and credit points are listed in the following table.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``read.split_credits``             | a Read request covers less than the rest of its WQE and    | frame      |
|                                    | fewer than 256 responses, because PSN credits ran short    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``read.split_256``                 | a Read request asks for 256 responses and leaves part of   | frame      |
|                                    | its WQE                                                    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``read.reissue_inside``            | a Read request restarted by a rewind has a RETH address    | frame      |
|                                    | past the WQE's remote address                              |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``read.max_rd_reached``            | a Read request brings its QP's outstanding Read requests   | frame      |
|                                    | to ``max_rd``                                              |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``dma.all_tags``                   | a payload read is taken while 32 payload reads are         | host       |
|                                    | outstanding                                                |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``credit.exhausted``               | CREDIT_FREE reads 0                                        | register   |
+------------------------------------+------------------------------------------------------------+------------+

The acknowledgement and NAK points are listed in the following table. A point is hit by the model's action on
the record, which the block must take as well.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``ack.coalesced``                  | an ACK acknowledges the last PSN of two or more messages   | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``ack.duplicate``                  | an ACK at an acknowledged PSN is dropped                   | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``ack.outside_window``             | an ACK or NAK past the window is dropped                   | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``ack.past_live``                  | outside a replay an ACK or a sequence error NAK at or past | record     |
|                                    | the live PSN is cut back to it                             |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``ack.drop_state``                 | an ACK, NAK or READ_RSP of a QP not in RTS is dropped      | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``record.backpressure``            | an ACK or READ_RSP record waits at least one cycle with    | record     |
|                                    | ``tready`` low                                             |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``record.unknown_type``            | a record of a type other than 1 to 4 is accepted           | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.sequence``                   | a sequence error NAK starts a rewind                       | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.sequence_copy``              | a copy of a sequence error NAK is dropped                  | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.rnr``                        | an RNR NAK starts an RNR wait                              | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.rnr_unlimited``              | an RNR NAK starts the eighth RNR wait of a QP with         | record     |
|                                    | ``rnr_retry`` 7                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.remote_access``,             | a NAK of that code moves its QP to error                   | record     |
| ``nak.invalid_request``,           |                                                            |            |
| ``nak.remote_operational``         |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.inside_message``,            | a sequence error, NAKed or implied, lands after the first  | record     |
| ``nak.inside_read``                | PSN of a Send or Write message, or inside the response     |            |
|                                    | range of a Read                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``nak.implied_by_read_response``,  | a READ_RSP, an ACK or a NAK past the expected response     | record     |
| ``nak.implied_by_ack``,            | raises an implied sequence error                           |            |
| ``nak.implied_by_nak``             |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+

The recovery points are listed in the following table.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``recovery.restart_sequence``,     | the request at the rewind PSN of a sequence error NAK, an  | frame      |
| ``recovery.restart_rnr``,          | RNR wait or an implied sequence error appears on the wire  |            |
| ``recovery.restart_implied``       |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``recovery.ack_timeout``           | a restart at the oldest unacknowledged PSN that only a     | frame      |
|                                    | local ACK timeout explains appears on the wire             |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``recovery.retry_reload``          | an ACK of new PSNs restores a spent retry count            | record     |
+------------------------------------+------------------------------------------------------------+------------+
| ``replay.clamp``                   | during a replay an ACK or a sequence error NAK at or past  | record     |
|                                    | the live PSN is cut back to it                             |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``replay.ignore``                  | an out-of-order record is ignored after an implied         | record     |
|                                    | sequence error or a timeout                                |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``replay.drop_live``               | during a replay a READ_RSP at or past the live PSN is      | record     |
|                                    | dropped                                                    |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``replay.read_one_response``       | during a replay a Read request before the horizon asks for | frame      |
|                                    | one response and leaves part of its WQE                    |            |
+------------------------------------+------------------------------------------------------------+------------+

The completion and QP state points are listed in the following table.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``cqe.local_access_error``         | a completion with status LOCAL_ACCESS_ERROR                | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``cqe.retry_exceeded_timeout``,    | a completion with status RETRY_EXCEEDED and syndrome 0     | completion |
| ``cqe.retry_exceeded_nak``         | (timeouts or implied sequence errors), or syndrome 0x60    |            |
|                                    | (sequence error NAKs)                                      |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``cqe.rnr_retry_exceeded``         | a completion with status RNR_RETRY_EXCEEDED                | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``cqe.flush_several``              | a QP's second FLUSHED completion in a row                  | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``cqe.flush_posted_after_error``   | a FLUSHED completion of a WQE posted while its QP was in   | completion |
|                                    | error                                                      |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``cq.full``                        | the CQ holds as many completions past the CI last written  | completion |
|                                    | as its size                                                |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``cq.wrap``                        | the poller passes the end of a CQ ring                     | completion |
+------------------------------------+------------------------------------------------------------+------------+
| ``qp.modify_error``,               | a MODIFY to ERROR of a QP in RTS, or a MODIFY to RESET     | command    |
| ``qp.modify_reset``                |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``qp.error_mid_message``           | a MODIFY to ERROR while the QP's head message is partly    | command    |
|                                    | sent                                                       |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``qp.error_during_recovery``       | a MODIFY to ERROR while a rewind or an RNR wait is pending | command    |
+------------------------------------+------------------------------------------------------------+------------+
| ``reset.mid_traffic``              | a block reset while WQEs or build commands are outstanding | command    |
+------------------------------------+------------------------------------------------------------+------------+

The register points are listed in the following table.

+------------------------------------+------------------------------------------------------------+------------+
| Point                              | Hit when                                                   | Site       |
+====================================+============================================================+============+
| ``counter.frames``,                | the counter of that name reads above 0 (``counter.bytes``  | register   |
| ``counter.qpc_access``,            | is CNT_BYTES_LO)                                           |            |
| ``counter.rec_drop``,              |                                                            |            |
| ``counter.ack_drop_window``,       |                                                            |            |
| ``counter.ack_drop_state``,        |                                                            |            |
| ``counter.cmpl``,                  |                                                            |            |
| ``counter.retx``,                  |                                                            |            |
| ``counter.timeout``,               |                                                            |            |
| ``counter.rnr_wait``,              |                                                            |            |
| ``counter.nak_seq``,               |                                                            |            |
| ``counter.nak_rnr``,               |                                                            |            |
| ``counter.nak_remote_access``,     |                                                            |            |
| ``counter.nak_invalid_req``,       |                                                            |            |
| ``counter.nak_remote_op``,         |                                                            |            |
| ``counter.bytes``                  |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``interrupt.cq_stall``,            | INT_STATUS reads with the bit of that name set             | register   |
| ``interrupt.rec_drop``,            |                                                            |            |
| ``interrupt.ack_drop``,            |                                                            |            |
| ``interrupt.nak``,                 |                                                            |            |
| ``interrupt.timeout``,             |                                                            |            |
| ``interrupt.qp_error``,            |                                                            |            |
| ``interrupt.cmd_done``             |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``interrupt.irq``                  | ``irq`` is high when INT_STATUS is read                    | register   |
+------------------------------------+------------------------------------------------------------+------------+
| ``error_log.local_access``,        | the error log entry of that status reads with VALID set    | register   |
| ``error_log.remote_access``,       |                                                            |            |
| ``error_log.remote_invalid``,      |                                                            |            |
| ``error_log.remote_op``,           |                                                            |            |
| ``error_log.retry_exceeded``,      |                                                            |            |
| ``error_log.rnr_retry_exceeded``   |                                                            |            |
+------------------------------------+------------------------------------------------------------+------------+
| ``error_log.overrun``              | an error log entry reads with OVERRUN set                  | register   |
+------------------------------------+------------------------------------------------------------+------------+
| ``register.slverr``                | an APB access completes with ``pslverr``                   | register   |
+------------------------------------+------------------------------------------------------------+------------+

The tests of sections 2 to 4 hit every point. ``replay.ignore`` is hit by a stale Read response after a
replay has been sent in full (``tests/test_cover::test_stale_response_after_replay``) and by the stale
records of ``tests/test_records::test_swapped_responses``, ``tests/test_timeouts::test_stale_responses_one_retry``
and ``tests/test_stale_nak``.

6.3 Results
-----------

The figures of the last full run are listed in the following table. The run was ``make coverage`` on the
final RTL, and it passed all 375 unit and top-level tests. No line, branch or cover point is excluded.

+----------------+----------------------------+--------------+
| Measure        | Result                     | Goal         |
+================+============================+==============+
| line           | 96.6% (4,300 of 4,452)     | 90%          |
+----------------+----------------------------+--------------+
| branch         | 96.4% (5,214 of 5,408)     | 90%          |
+----------------+----------------------------+--------------+
| cover points   | 113 of 113 hit             | every point  |
+----------------+----------------------------+--------------+

In that run eight points were hit by one test each, so a change to that test can lose them:
``wire.ackreq_interval``, ``wqe.sge_list_short``, ``doorbell.queue_full``, ``credit.exhausted``,
``nak.rnr_unlimited``, ``nak.implied_by_nak``, ``cqe.rnr_retry_exceeded`` and
``error_log.rnr_retry_exceeded``.
