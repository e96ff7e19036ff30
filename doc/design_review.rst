=====================
Design review results
=====================

1. Method
=========

The architecture plan was given, with the requirements only, to reviewers who had no part in it. Each
worked concrete cases through the plan step by step (operations meeting on the same state, full queues,
errors and resets in mid-operation) and recomputed its budgets. Every finding below was shown with a failing
case and the plan was fixed before the RTL was written. A second reading of the plan against the
requirements found the cases C1 to C6, which were entered the same way. The cases C7 to C9 were found while
the recovery steps were integrated, each with its failing case worked through the design. The cases P1 to
P9 come from the review of the retransmit unit's overlapped record pipeline, which changed the
architecture: its plan was checked in the pipeline model (Protocol models of go-back-N recovery, sections 3
and 5), by back-to-back record stream tests written from the specification alone, and by top-level runs at
the model's worst cases. The cases P10 to P13 come from a code review of the retransmit unit and the
segmenter's front end, each with its failing case worked through the design, and P12 was also checked in
the pipeline model. The cases P14 to P18 come from a code review of the staged memory commands of the
retransmit unit (read stage, two-slot bound stage and early head read), each with its failing case worked
through the design, and P19 from the pipeline model with three ACK records. The cases S1 to S7 come from the unit-by-unit layout, equivalence and netlist
sign-off and from the mutant runs, each with the run that showed it. The cases D1 to D9 come from directed
tests at the block's ports on version 1.0, each with its failing case, and D10 and D11 from a reading of
the mends of D2 against the retransmit unit's moves. D12 comes from a directed test at the ports after those
mends, and D13 from a reading of the mend of D12 against the retransmit unit, confirmed by a directed test
at the ports.

2. Findings
===========

The findings, their fixes and the test or run that covers each are listed in the following table. Tests are
named as ``module::test`` under ``dv/``. A finding whose covering test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - An unaligned 512-byte read (SGE at 0x2_0008, 4 KB) spans 17 beats but its reorder region holds 16,
       so the 17th beat overwrites the next read's data.
     - high
     - Reads are cut at 512-byte host address boundaries as well as at SGE ends, so every read is at most
       16 beats and reads of one SGE meet on beat boundaries.
     - ``tests/test_payload::test_sge_offsets``; ``unit/seg::test_sge_offsets``
   * - R2
     - A remote access NAK or a modify to error in the middle of a 1 MB Write completes the partly sent WQE
       from tracking, and the flush completes it again.
     - high
     - After an error completions have one source: tracking entries not acknowledged are discarded and the
       prefetch unit refetches from the oldest uncompleted WQE in flush mode, one flush record per WQE.
     - ``tests/test_errors::test_fatal_nak_mid_message``, ``tests/test_errors::test_modify_error_mid_message``;
       ``unit/prefetch::test_error_flush_records``
   * - R3
     - A 1 MB Read at MTU 256 waits for 4,096 credits at Decide with busy set, and a hold for a NAK waits on
       busy: hang.
     - high
     - Nothing between checkout and check-in waits on the ACK path. One credit is reserved at grant, a Read
       request takes what is free and is cut to match, and long Reads go out as several requests.
     - ``tests/test_reads::test_long_read_split``, ``tests/test_reads::test_read_limited_credits``,
       ``tests/test_timeouts::test_credit_exhaustion_reads_nak``; Rumur pipeline model
   * - R4
     - A QP moved to error or reset keeps its credits, and about ten such errors exhaust the pool.
     - high
     - Entering error or reset returns the QP's credits and disarms its timers.
     - ``tests/test_errors::test_error_reset_busy_qps`` (CREDIT_FREE back to 4,096 when idle)
   * - R5
     - A Read at PSN 100 to 103 and a Write at 104. Response 103 is lost and ACK 104 completes the Read.
     - high
     - Every Read response is reported. A Read retires only after its last response, and a response or ACK
       that passes a missing response is an implied sequence error.
     - ``tests/test_reads::test_lost_read_response``, ``tests/test_timeouts::test_implied_on_ack``
   * - R6
     - A grant already inside the pipelined picker when a hold is set checks the QP out after the hold is
       acknowledged.
     - medium
     - The last picker stage sets busy and rechecks held in the same cycle.
     - ``unit/sched::test_hold_offsets``
   * - R7
     - A NAK and a software modify hold the same QP, and the first release clears the other's hold.
     - medium
     - Held has one bit per owner.
     - ``unit/sched::test_hold_owners``; ``tests/test_errors::test_modify_error_during_rewind``
   * - R8
     - A payload read error names the oldest tracked WQE as the cause instead of the WQE whose read failed.
     - medium
     - The failure report carries the failed packet's WQE index.
     - ``unit/dma::test_read_errors``; ``tests/test_errors::test_payload_read_error``
   * - R9
     - A QP in an RNR wait is moved to error, and the later expiry rewinds a flushed QP.
     - medium
     - Error and reset disarm the QP's timers.
     - ``tests/test_timeouts::test_rnr_then_modify_error``
   * - R10
     - Counting every QP context access of a test pushes the figure over two per packet.
     - high
     - Flush records bypass the QP context, the count starts after QP setup, and recovery events are
       reported apart.
     - QP context check in every top-level traffic test (``tb/env.py``)
   * - R11
     - Store-and-forward in a 16 KB read buffer limits output to about 77 Gb/s at 1.3 us host latency.
     - medium
     - A 24 KB reorder buffer of 48 regions allocated in packet order.
     - ``tests/test_perf::test_throughput``
   * - R12
     - A tracking entry needs 81 bits against a 78-bit word, and an append costs four accesses.
     - medium
     - Link pointers move to their own RAM.
     - ``unit/rtx::test_pool_fill``; ``tests/test_acks::test_many_outstanding``
   * - R13
     - The walk computes a read's length with a subtract, a 32-bit minimum and a 64-bit add in one cycle.
     - medium
     - The walk takes two cycles per read or prepares per-SGE lengths ahead.
     - ``make synth``: the walk's read length has no failing endpoint and meets 575 MHz by the
       synthesis tool's layout estimate
   * - R14
     - The frame FIFO is over 4,096 bits but is missing from the memory table.
     - low
     - Listed as a 1R1W RAM.
     - ``make synth``: the frame FIFO maps to five fakeregfile_64x64 macros
   * - R15
     - QP 5 alone with W0 and W1 posted is granted again before W0's release is applied, and W0 is sent twice.
     - high
     - Busy clears only when the prefetch unit reports the release applied, with the has-work update. The
       checkout entry serves reads until its write reaches the RAM.
     - ``tests/test_basic::test_back_to_back_sends``; ``unit/qpc::test_hazards_directed``
   * - R16
     - Two fetches of one QP return in reverse order and the second fetch's slot is linked as the head.
     - high
     - Slots are linked in ring order at fetch issue and a WQE is complete only when all its slots arrived.
     - ``unit/prefetch::test_reverse_return``; ``tests/test_rings::test_fetch_reverse``
   * - R17
     - A 4 KB Write of one large SGE and twelve 8-byte SGEs starts with 16 beats buffered and runs dry.
     - high
     - The walk counts the streamer's bubbles and the frame FIFO starts a frame once it holds the frame or
       one beat more than that count.
     - ``tests/test_payload::test_tiny_sges``; ``unit/closer::closer_bubbles_ready_mac``
   * - R18
     - Weights 4 and 1 share 1:1 because the busy interlock hides that a QP spent its round.
     - medium
     - A spent bitmap excludes QPs that used their weight until the round ends.
     - ``unit/sched::test_wrr_shares``; ``tests/test_sched::test_wrr_shares``
   * - R19
     - A 128-slot ring at a 4 KB boundary fetches slots 62 to 65 in one burst across 4 KB.
     - medium
     - Fetches also end at 256-byte boundaries and ring bases are 256-byte aligned.
     - ``unit/prefetch::test_every_ring_size``; ``tests/test_rings::test_ring_sizes`` with the AXI
       check in ``tb/host.py``
   * - R20
     - An ACK for a message whose issue record is still queued is dropped as out of window.
     - medium
     - Pending issue records are applied before the next ACK record.
     - ``unit/rtx::test_ack_after_issue``; ``tests/test_acks::test_ack_fast``
   * - R21
     - Pad appended to a 4-byte boundary of the frame is off by two, since the BTH starts at byte 42.
     - high
     - PadCnt is minus the payload length modulo 4, from Decide.
     - ``tests/test_basic::test_payload_lengths``
   * - R22
     - A 1 MB Read response command at the head of a full response queue stalls ACK records for about
       60 us.
     - medium
     - A 64-entry response queue, at most 64 outstanding build commands, and responses alternating with
       grants.
     - ``tests/test_responses::test_interleaved``
   * - C1
     - 4,095 one-packet Sends and the first packet of a long Write fill the 4,096 credits and entries. The
       Write's ACK returns a credit but frees no entry, the next issue record finds no entry, and nothing can
       free one.
     - high
     - The pool has 5,120 entries (4,096 credits plus one partly acknowledged message per QP).
     - ``unit/rtx::test_pool_fill``
   * - C2
     - With AckReq only on LAST packets, 200 QPs in 1 MB Writes spend every credit with no ACK due, and
       healthy QPs time out until their retries run out.
     - high
     - AckReq is also set on every packet whose PSN ends in binary 11.
     - ``unit/seg::test_psn_wrap`` (AckReq rule); ``tests/test_basic::test_ackreq``
   * - C3
     - One lost response of a long Read causes an implied sequence error for each later stale response, and
       seven retries go within about 10 us.
     - high
     - After an implied sequence error, later out-of-order responses of the QP are dropped without action
       until the expected one arrives.
     - ``tests/test_timeouts::test_stale_responses_one_retry``, ``tests/test_timeouts::test_stale_after_timeout``
   * - C4
     - Nothing limits outstanding Read requests to what the responder accepts, so the 17th of 17 Reads gets
       an invalid request NAK.
     - high
     - A per-QP Read request limit ``max_rd`` in the context, counting split and reissued requests.
     - ``tests/test_timeouts::test_max_rd``; ``unit/rtx::test_read_limit``
   * - C5
     - QPs in an RNR wait keep their WQE slots, the buffer stays at the reserve, and all other QPs stop for
       the RNR delay.
     - high
     - A QP's slots are dropped when its RNR NAK is accepted, and it fetches nothing until the delay ends.
     - ``tests/test_timeouts::test_rnr_many_waits``
   * - C6
     - Weights 16 and 1: both QPs are busy, no eligible QP is unspent, the round ends and shares come out
       about 1:1.
     - medium
     - The round ends only when no QP that has work and is neither held nor blocked is unspent, busy QPs
       included.
     - ``unit/sched::test_wrr_shares``
   * - C7
     - A QP with ``max_rd`` 2 has one Read request outstanding and issues a second. Before the second
       request's issue record reaches the retransmit unit, the first request's last response retires it
       and reopens the gate, so a third request leaves and three are outstanding.
     - high
     - A retirement reopens the gate only for a QP held at its limit. Below the limit only the applied
       issue record of the request that closed the gate reopens it.
     - ``unit/rtx::test_read_limit``; ``tests/test_timeouts::test_max_rd``
   * - C8
     - An APB setup phase in the first cycle after the reset release is masked, so its access phase is
       taken as a second access cycle and the write is lost.
     - medium
     - The select is not masked after reset. The register unit's ready resets low and cannot rise before
       the second cycle after the release.
     - ``tests/test_regs::test_first_access_after_reset``; ``tests/test_reset::test_block_reset_first_cycle``
   * - C9
     - A flush record already offered when its QP is flushed again is still delivered, so a second error
       flush from an earlier index would record that WQE twice.
     - medium
     - A MODIFY to ERROR of a QP already in error does nothing, and the retransmit unit sends no second
       error flush for a QP in error.
     - ``unit/prefetch::test_flush_meets_record_release``; ``tests/test_errors::test_modify_error_mid_message``
   * - P1
     - A second ACK record of a QP is picked while the first one walks. Its row read returns the row before
       the first record's finish stage writes it, so the first record's retirements are lost.
     - high
     - The finish stage forwards the row it writes to a record of its QP in the bound or row stage, and no
       record is picked while another record of its QP is in the row stage.
     - ``unit/rtx::test_back_to_back_same_qp``; ``unit/rtx::test_back_to_back_alternating``; assertion
       ``a_qp_order``
   * - P2
     - A sequence NAK of QP 0 passes its check at DECIDE. In that cycle an ACK record of QP 1 is picked, and
       if only the bound and row stages are cancelled it walks, completes and pops the waiting NAK from the
       queue head.
     - high
     - The cancel also removes the record picked in the NAK's DECIDE cycle.
     - ``unit/rtx::test_nak_after_ack``; ``make model`` (pipeline model, rule taken out fails)
   * - P3
     - An append pops the free list at the pick stage while the finish stage splices a retired chain onto
       it, so one of the two updates of the free head is lost.
     - high
     - An issue record is picked only while the finish stage is empty and the walk cannot start it in the
       next cycle.
     - ``unit/rtx::test_issue_during_walk``; assertion ``a_free_list_order``
   * - P4
     - An ACK record of a QP is picked while an issue record of that QP waits in the issue queue, so it is
       applied before a packet that was sent ahead of it.
     - medium
     - An ACK record is picked only while no queued issue record names its QP, except while the head issue
       record waits for a free tracking entry.
     - ``unit/rtx::test_ack_with_append``; assertion ``a_issue_before_ack``
   * - P5
     - An ACK record enters DECIDE in the cycle in which a Read extension writes the pool, so its first walk
       read is deferred and a walk of n entries takes n + 3 cycles, not n + 2.
     - low
     - The architecture and the ACK path bound allow the extra cycle.
     - ``make model`` (walk time bound of the pipeline model)
   * - P6
     - Software moves QP 0 to error while an issue record of QP 0 waits behind an ACK record of QP 0. If
       issue records stop as soon as the MODIFY is queued, the HOLD_ACK behind that issue record is never
       taken and the hold never completes.
     - high
     - Only a configuration record that is not a MODIFY to ERROR or RESET stops issue records while it
       waits. A MODIFY takes its hold first.
     - ``make model`` (pipeline model); ``tests/test_errors::test_modify_error_mid_message``
   * - P7
     - Seven QPs fail a payload read while twelve others stream 4 KB Writes. The retransmit unit's four-entry
       read error queue fills with QPs waiting for their holds, the payload streamer waits to report the
       seventh, and the held QPs' HOLD_ACKs wait in the segmenter behind DMA commands that need reorder
       regions only the streamer frees. No frame leaves.
     - high
     - The retransmit unit keeps one pending read error per QP in place of the queue, so the streamer never
       waits on another QP's hold.
     - ``tests/test_holds::test_read_errors_many_qps``
   * - P8
     - Twelve QPs send 28-byte Sends of 14 SGEs that each start on the last byte of a 512-byte block while
       one request is lost. The hold for the rewind is acknowledged after 270 counted cycles, against the
       96 asserted.
     - medium
     - The hold bounds are derived from the segmenter's stages and token limits (882 cycles for the
       retransmit unit, 509 for the registers) and asserted at the top.
     - ``tests/test_holds::test_hold_fragmented``
   * - P9
     - A NAK reaches DECIDE while an older ACK record of another QP waits in the finish stage for a Read
       gate message. The passing NAK sends the pick pointer back to the queue head, which is that older
       record, so it is counted as not picked and applied twice.
     - high
     - A NAK enters the walk stage only when the finish stage will be empty in its DECIDE cycle, so a NAK
       that passes its check is at the head of the ACK queue.
     - ``unit/rtx::test_nak_behind_finish_wait``; ``tests/test_records::test_random_record_stream``
   * - P10
     - QP 20 takes a sequence error NAK while eight other QPs send single-packet Sends back to back. The
       recovery job is taken only in a cycle with no issue record picked and an empty pipeline, which never
       comes, so the rewind waits until the tracking pool runs out, past the ACK path bound.
     - medium
     - After four issue records are picked while a recovery job, RNR expiry or flush record waits, issue
       records stop until the pipeline drains and the job is taken. The ACK path bound counts the turn (999
       cycles) with no assumption on traffic.
     - ``unit/rtx::test_rewind_under_issue_stream``, ``unit/rtx::test_timeout_under_issue_stream``;
       ``tests/test_contention::test_recovery_under_small_packets``; assertions ``a_job_turn``,
       ``a_turn_drains``, ``a_ack_path_bound``
   * - P11
     - A payload read of QP 40 fails (WQE 0) while 24 lower QPs wait for their error moves. Software resets
       and writes QP 40, and a packet of the new WQE 2 fails before the old move. The second report is
       dropped, WQE 0 completes with LOCAL_ACCESS_ERROR, WQE 2 is FLUSHED and the error log holds the wrong
       PSN.
     - high
     - A WRITE or MODIFY to RESET reaching the retransmit unit discards the QP's pending report, unless its
       error move has already started, and a later report is taken as new. Making the write wait for the
       move was rejected, because the registers write the context before the unit sees the command.
     - ``unit/rtx::test_read_error_after_reset_and_write``, ``unit/rtx::test_read_error_after_write``,
       ``unit/rtx::test_read_error_write_after_move_started``;
       ``tests/test_contention::test_read_error_after_rewrite``,
       ``tests/test_command_order::test_reset_discards_pending_report``,
       ``tests/test_command_order::test_reset_after_started_move``
   * - P12
     - A MODIFY to RESET of QP q waits in the retransmit unit's configuration queue while the unit holds
       another QP for its recovery, but busy has already cleared. Software then WRITEs q, which sends again,
       and the new packets' issue records are applied to q's old tracking list and discarded with it by the
       reset, so their WQEs never complete.
     - high
     - A WRITE or MODIFY stays busy and keeps its hold until the retransmit unit reports the configuration
       record applied, at the table write or at the release of the move, so no command of the QP starts
       before the reset has ended.
     - ``unit/regs::test_command_waits_for_applied``; ``unit/rtx::test_cfg_applied``; ``make model``
       (pipeline model, registers hold until the move ends); ``tests/test_command_order::*`` (longest busy
       of a MODIFY to RESET behind another QP's recovery 5,065 cycles);
       ``tests/test_contention::test_write_at_reset_end``
   * - P13
     - Under full request load from 16 QPs a build command can wait behind request packets for a time that
       the specification does not state, so its response latency cannot be checked at the ports.
     - medium
     - Build commands and request grants take turns when both wait, asserted in the segmenter's front end,
       and interface section 11.1 bounds the request packets sent between a build command's acceptance and
       its first response byte.
     - ``unit/seg::test_response_turns``; ``tests/test_contention::test_builds_under_request_load``;
       assertions ``a_grant_turn``, ``a_response_turn``, ``a_command_order``
   * - P14
     - QP 5 pops the last free tracking entry at P while F returns QP 3's retired chain of two entries. With
       the link read of the pop returning two cycles later, a chain spliced in at the free head is linked to
       the entry that the pop is taking, so one entry is in QP 5's list and the free list at once.
     - high
     - F and TRUNC append retired chains at the free list's tail, so they never write the head. The pop's
       link read returns in C, where it becomes the free head, and a pop of the last entry leaves the head to
       the next append. No append or extend is picked while A holds one.
     - ``unit/rtx::test_pool_fill``, ``unit/rtx::test_issue_during_walk``, ``unit/rtx::test_coalesced_random``;
       assertions ``a_free_list_order``, ``a_link_write_port``
   * - P15
     - An ACK record of QP 7 is picked while F finishes the previous ACK record of QP 7. The row write is
       commanded while the new record waits in A, so the registered read returns the row from before the
       write, and C would compute the window from a stale oldest unacknowledged PSN.
     - high
     - F keeps the row it wrote for one cycle, and C takes it instead of the read data when the write was
       commanded while the record was in A. A record waiting in B takes F's row in the same way.
     - ``unit/rtx::test_back_to_back_same_qp``, ``unit/rtx::test_back_to_back_alternating`` (forwarding
       seen); ``tests/test_records::test_random_record_stream``; assertion ``a_row_interlock``
   * - P16
     - Three ACK records of different QPs are picked back to back while W walks a long list. B has two slots,
       and the third record reaches C with B full. A and C cannot hold a record, because its row is read
       data, so the record would be lost.
     - high
     - An ACK record is picked only while at most one other record bound for B is in A, C and B together, so
       a slot of B is free when it arrives.
     - ``unit/rtx::test_back_to_back_alternating``, ``unit/rtx::test_rates``;
       ``tests/test_small::test_small_message_rate``; assertion ``a_bound_free``
   * - P17
     - An ACK record passes from B to W and reads its head entry early in the cycle in which an append
       writes the pool at P, or a free-list pop reads the link RAM, or an extend writes the pool at C. Two
       accesses meet on one port and the walk registers the wrong entry.
     - high
     - The early head read is skipped in the cycle of an append or extend, and DECIDE reads the head instead
       (2n + 2 cycles in W). An extend's pool write at C defers that read by one more cycle (2n + 3). No
       issue record is picked while C holds an extend.
     - ``unit/rtx::test_ack_with_append``, ``unit/rtx::test_issue_during_walk``,
       ``unit/rtx::test_nak_behind_finish_wait``; assertions ``a_pool_port``, ``a_link_read_port``,
       ``a_early_alone``
   * - P18
     - A MODIFY to ERROR of QP 680 is queued while the unit holds another QP for its rewind. After the
       release it requests its own hold and waits about 130 cycles for the acknowledgement behind the issue
       queue. ACK records of QP 680 that arrived after the command are picked meanwhile and complete WQEs 2,
       4, 5 and 6 with SUCCESS, which the move must flush. The pick rule allowed ACK records past a queued
       move until its hold was taken, and the longer record pipeline made the window reach the records.
     - high
     - A MODIFY to ERROR or RESET parks the ACK queue from the cycle in which the unit takes it until its
       move ends, as the pipeline model already assumed. A NAK waiting for its hold parks the queue in the
       same way.
     - ``unit/rtx::test_ack_behind_queued_modify``; ``tests/test_recovery::test_random_recovery`` (seeds 41
       to 43); assertion ``a_move_parks_acks``
   * - P19
     - The queue holds an ACK of QP 0 for PSN 0, an ACK of QP 1 with nothing to acknowledge and an ACK of
       QP 0 for PSN 1. The first waits in F for the third, which is in C, while the second is dropped at
       DECIDE and completes first, so records leave the ACK queue out of order.
     - low
     - None needed in the RTL: the queue pops by count, and its head is taken again only after a passing
       NAK or an implied record, which has no older record in a stage. Architecture section 4.2.3 states it.
     - Protocol models of go-back-N recovery, section 5.14 (pipeline model with three ACK records); no unit
       test reaches it yet
   * - S1
     - The equivalence checker ends without an answer after 40 to 70 minutes on the whole synthesized top
       (367,590 cells) and on the routed top at the reduced size (284,377 cells), and stops at once on the
       top's reset synchronizer under its control rule, so no netlist is proved.
     - high
     - Each unit is synthesized, laid out and proved alone at full size, against its own synthesis and its
       own layout. The reduced top leaves the layout target.
     - ``make gates-equiv`` (every unit, synthesized and routed); ``tools/gates_runs.txt``
   * - S2
     - The layout's hold repair stops at its buffer limit and leaves paths short of hold at BC, by 0.03 ps on
       the reduced top and by 9.9 and 6.5 ps on the header builder and the completion writer.
     - high
     - Hold is repaired to a 20 ps margin and repaired again after the clock tree without the buffer limit.
       The check still fails on any negative slack.
     - ``make pnr``, every unit
   * - S3
     - Laid out alone, a unit has no neighbours, so its ports need delays that stand for them. The one
       class of 40 % for every port fails the ready paths that cross two units in one cycle.
     - medium
     - Every port of a unit gets the class of its driver in the synthesized top (registered, logic, chip,
       late, forward, return, early or gate), with its share of the cycle, as the constraint file states.
     - ``make pnr``, every unit
   * - S4
     - The segmenter's path from ``release_ready`` to ``qpc_ci_valid`` runs through the unit without a
       register, and is charged the 105 ps spread of the unit's own clock tree at WC, which clocks neither
       end (-62.2 ps setup, -48.5 ps hold).
     - high
     - The feed-through is timed without clock latency between 50 and 1,689 ps, keeping the port delays of
       its classes, and the segmenter's setup repair keeps 25 ps in hand.
     - ``make pnr PNR_UNIT=lyr_segmenter``
   * - S5
     - The retransmit unit's QP context request is formed from the row register through about 25 levels of
       logic and misses its port budget by 53 ps in the layout's synthesis estimate (16.3 ps at WC in a
       trial layout).
     - high
     - The request is launched from a register, one cycle later for the read and for the write, and the ACK
       path bound grows from 997 to 999 cycles.
     - ``make pnr PNR_UNIT=lyr_rtx``; ``unit/rtx``; ``tests/test_recovery``, ``tests/test_contention``
   * - S6
     - The single-port RAM wrapper with staged commands loads its write enables only with a command, so
       after reset from an unknown state the write enables of the tracking pool's macros stay unknown
       until the first access, and the netlist run from an unknown state fails.
     - medium
     - The staged enables load in every cycle, so they are known after the first clock edge in reset.
     - ``make pnr`` (``gates-sim``)
   * - S7
     - Mutant M62 sets the reset value of the walk stage's known flag. It is equivalent from reset, but eqy
       starts its partitions from any state, and its sat strategy passed the register although the reset
       values differ.
     - medium
     - A mutant row may name a SymbiYosys miter of the two copies proved from reset by k-induction, with
       every other register asserted equal. It passes only on a PASS with exit code 0.
     - ``make mutants`` (M62)
   * - D1
     - One QP at MTU 256 has a 1,536-byte Write (PSNs 0 to 5) and an inline Send (PSN 6) on the wire. A
       sequence NAK at 2 rewinds to 2, and a NAK at 3 in the next cycle passes the window, which ran to the
       Write's last PSN, and returns PSN 2's credit again. An ACK at PSN 30 after six packets of a
       40-packet Write returns 31 credits for 6 taken.
     - high
     - Every request packet sends an issue record, so the retransmit unit follows the live PSN, and every
       ACK and NAK past it is cut back to it, in a replay or not. A READ_RSP at or past it is dropped. A
       NAK's recovery is cut against the live PSN as it stands when the recovery runs.
     - ``tests/test_recovery_meets::test_reordered_nak_pair``, ``test_ack_past_live_unsent``;
       ``unit/rtx::test_naks_back_to_back``, ``test_ack_past_live``, ``test_cut_nak_follows_live``
   * - D2
     - A MODIFY reads the QP context, an ACK timeout rewinds the QP and writes its send state, and the
       MODIFY writes back the old send state. The error move then returns the rewound credits again, and
       a MODIFY to INIT, RTR or RTS would make the QP skip the rewound PSNs.
     - high
     - The context RAM has one write enable for each half of the word. A rewind writes the send half, a
       MODIFY to INIT, RTR or RTS the state half, and a MODIFY to ERROR or RESET makes no access, because
       its move writes the state after any recovery of the QP.
     - ``tests/test_recovery_meets::test_modify_meets_timeout``, ``test_modify_after_rnr``,
       ``test_modify_rts_meets_timeout``; ``unit/qpc::test_lane_writes``; ``unit/regs::test_modify_keeps_send_half``
   * - D3
     - A remote access NAK is accepted just before an ACK timeout rewind empties the QP's list, and its
       recovery drops it for the empty list, so the Send ends with RETRY_EXCEEDED. A sequence NAK checked
       during a replay is walked once the live PSN has reached it, empties the list, and the rewind takes
       a freed entry's WQE index into the send state.
     - high
     - During a replay a NAK in the window is taken with nothing tracked, with the send state's WQE as the
       cause. A rewind of an empty list leaves the send state at the live position.
     - ``tests/test_recovery_meets::test_access_nak_meets_timeout``, ``test_sequence_nak_during_replay``;
       ``unit/rtx::test_access_nak_meets_timeout``, ``test_rewind_of_emptied_list``
   * - D4
     - The payload read of a BUILD_RD packet fails, and every later packet of the QP is dropped, response
       packets and request packets alike, without a report.
     - high
     - A failure spreads only from a failed request packet, and only to request packets.
     - ``tests/test_read_failures::test_response_failure_alone``, ``test_response_failure_then_write``,
       ``test_request_failure_then_responses``; ``unit/dma::test_failed_response_alone``
   * - D5
     - Eight QPs get RNR NAKs with the longest delay, refetch their WQEs at once and keep the shared buffer
       at its reserve, so a ninth QP's WQE is not fetched for the whole delay.
     - high
     - A QP that the retransmit unit blocks outside flush mode fetches nothing and takes no slots. The block
       clear asks for a fetch, which starts at the rewound ring index.
     - ``tests/test_rnr_wait::test_rnr_wait_holds_no_slots``; ``unit/prefetch::test_rnr_wait_fetches_nothing``;
       ``unit/sched::test_unblock_refetch``
   * - D6
     - A Write's last payload read fails, and the Read request and zero-length Send behind it leave, so the
       wire skips PSNs.
     - high
     - Every request packet passes the payload DMA's packet slots, a packet without payload as one empty
       command, so the halt of its QP withholds it in order.
     - ``tests/test_read_failures::test_nothing_after_failed_request``; ``unit/dma::test_halt_without_payload``;
       ``unit/seg::test_empty_requests``
   * - D7
     - After reset a unit with no input valid gets no clock edge, because its clock enable's reset term falls
       at the releasing edge, so the record port's ``tready`` stays low until a record is offered.
     - medium
     - The reset term of every unit clock enable lasts until the cycle after the release.
     - ``tests/test_reset::test_record_ready_when_idle``
   * - D8
     - The last entry of a QP's list retires, and the row's head takes the tail's link word, which was never
       written. A later error or reset move reads the tracking RAMs at that address, out of range on some
       power-up contents.
     - medium
     - A list that empties keeps its retired tail as its head, and the head step reads nothing for an empty
       list.
     - ``tests/test_empty_moves::test_moves_of_emptied_qps``; ``unit/rtx::test_move_of_emptied_list``
   * - D9
     - The unit constraints set no port load or input edge, and time each unit's ``active`` output against
       a port clock with the unit's tree latency, although it is latched by a clock gate in front of that
       tree.
     - medium
     - Every port is loaded with 9.2 fF and every input has a 72 ps (slow) and 25 ps (fast) edge. The
       ``active`` outputs count from an ungated gate clock, and the synthesis of the whole design times a
       clock gating check at each gate.
     - ``make synth``; ``make pnr``, every unit
   * - D10
     - A MODIFY to RESET is written while an error move of the same QP waits on a full CQ between its
       context read and write. The move then writes back state ERROR over the new state.
     - medium
     - As D2, a MODIFY to ERROR or RESET leaves the context write to its own move, which runs after the
       one under way.
     - ``unit/regs::test_qp_commands``; ``unit/rtx::test_modify_reset``. No top-level test makes the two
       meet.
   * - D11
     - A MODIFY to RTS of a QP in RTS meets an error move of that QP. Its state write can land after the
       move's, and the QP is then in RTS with its WQEs flushed.
     - low
     - None in the design. Software must not MODIFY a QP in RTS to INIT, RTR or RTS while any of its WQEs
       has not completed (interface specification, section 5.2).
     - none
   * - D12
     - A QP with ``retry_cnt`` 1 sends a Read (PSN p), a Send (p + 1 to p + 3) and a Write (p + 4), and the
       Read response and the Send packet p + 2 are lost. The ACK at p + 1 raises an implied sequence error,
       whose rewind to p frees the Read's entry. The sequence NAK at p + 2 then walks an empty list, is cut
       back to p and acts, so the QP moves to error. A rewind inside a Read's responses keeps the entry, but
       such a NAK has nothing to acknowledge, skips the walk and acts the same way.
     - high
     - The fix of D13 covers this case. The rewind PSN takes the place of the Read's first PSN in the QP's
       Read queue, so a NAK past it, which is past the live PSN, is dropped at its check or its recovery job
       and is not counted.
     - ``tests/test_stale_nak::test_stale_nak_reported``, ``test_stale_nak_sweep``,
       ``test_stale_nak_rounds``; ``unit/rtx::test_stale_nak_after_implied``,
       ``test_stale_naks_after_timeout``, ``test_stale_nak_checked_before_timeout``,
       ``test_stale_nak_after_rewind_into_read_range``, ``test_stale_nak_checked_before_timeout_into_read_range``,
       ``test_nak_at_live_of_unsent_read``, ``test_read_sent_again_clears_unsent``
   * - D13
     - A timeout rewinds a QP to a Send with a Read behind it, which frees the Read's entry, and a NAK from
       the first transmission past the Read's expected response arrives before the Read is sent again. The
       NAK is cut back to the live PSN and acts, so a sequence NAK spends a retry, and with ``retry_cnt`` 1
       moves the QP to error. A second Read behind a first one that was sent again and answered is left the
       same way.
     - high
     - The QP row keeps the first PSNs of the QP's incomplete Read messages, up to 16, and how many of the
       oldest were sent since the last rewind. A NAK past the oldest one while it is unsent acknowledges the
       PSNs before the live PSN and is not counted, or is dropped when it has nothing to acknowledge. The
       row grows to 512 bits.
     - ``tests/test_stale_nak::test_stale_nak_behind_send``, ``test_stale_nak_behind_send_sweep``,
       ``test_stale_nak_second_read``, ``test_nak_before_unsent_read_acts``;
       ``unit/rtx::test_nak_past_read_behind_send``, ``test_stale_naks_past_read_behind_send``,
       ``test_stale_naks_past_read_behind_send_checked_before_timeout``, ``test_stale_nak_past_second_read``,
       ``test_stale_nak_past_second_read_checked_before_timeout``, ``test_stale_nak_past_third_read``,
       ``test_stale_naks_with_sixteen_reads``, ``test_stale_nak_past_read_behind_kept_read``,
       ``test_stale_nak_acknowledges_before_live``, ``test_nak_before_unsent_read_acts``
