Design review
=============

The plan was reviewed before design work by reviewers who worked concrete
cases through it. A second reading of the plan and the requirements found
five more cases (R1 to R5), and the schedule generator found one (S1) when it
first ran. Each row gives the failing case, its severity, the fix, and the
test or run that covers it. The status column says whether that test exists
and passes in this tree, as run by ``make test`` unless it names another
target.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR1
     - BG1 K = 8,448, E = 16,896, rv 2 onto rv 0 covers every column, so all
       46 layers are decoded. At 6.6 stall cycles per layer two engines give
       1.68 Gb/s against 2 Gb/s, and the limit used K instead of the 8,424
       information bits.
     - high
     - Iteration budget of 380 cycles (316 edges, at most 64 stalls) at 46
       layers, confirmed by the generator. Information bits used.
     - ``make throughput`` (rv 0 alone and rv 2 onto rv 0, two engines)
     - passes: 3.56 Gb/s for rv 0 and 2.83 Gb/s for rv 2 onto rv 0 (``make throughput``)
   * - DR2
     - Phase 2 read Q from a FIFO, so the write order equalled the read order.
       Rows 0 to 9 of BG1 all hold column 0, which costs at least 46 stall
       cycles per iteration in that order alone.
     - high
     - Q store is a RAM addressed by edge slot. The table carries read and
       write orders with generated stall counts.
     - engine testbench, every iteration's cycle count against the schedule
       model, BG1 and BG2
     - passes in ``eng_sizes``, ``eng_lanes96``, ``eng_lanes192`` and the other engine suites, with the table's orders: 353 cycles per BG1 iteration at 384 lanes
   * - DR3
     - A job completed with a descriptor error, a fetch failure or an abort
       still has packets coming, no job matches their tag and the ingress
       hangs. Duplicate tags let one job take another's LLRs.
     - high
     - Drain table, discard command for a held packet, duplicate live tag
       is a descriptor error, no completion waits on a drain.
     - top tests: bad descriptor then its packets then a queue-0 job,
       unknown tag discarded, duplicate tag
     - passes: ``top_bad_desc_drain``, ``top_unknown_tag``, ``top_dup_tag``
   * - DR4
     - Reset of the block alone in mid-burst leaves the slave waiting for W
       beats and lets old read data return onto reused IDs.
     - high
     - Reset is specified together with the AXI interface and the stream
       source. Stop bit and idle status give a clean quiesce first.
     - top tests: reset in mid-traffic with the models reset too, an access
       in the first cycle after reset; stop, idle, reset in mid-job
     - passes: ``top_reset_mid``, ``top_stop_idle``, ``top_stop_pending``
   * - DR5
     - The completion record was issued without waiting on responses, so a
       data-write error could arrive after the host read a passed record.
     - high
     - CQ tail and interrupt move only on the record's OKAY response, which
       follows the job's data responses on the same ID. On an error the
       record is rewritten first.
     - top tests: SLVERR on a data write, a CB status write and a completion
       write
     - passes: ``top_slverr_data``, ``top_slverr_cbs``, ``top_slverr_cpl``
   * - DR6
     - Aborting a queue mid-packet left prefetched beats in the FIFO for the
       next block, and dropped mid-walk the hazard entry never cleared.
     - high
     - The receive path acts on abort only at packet boundaries. A started
       block is received, walked and written back, then released.
     - top tests: abort at ingress beat 100 of 264, mid-walk and mid-decode,
       each followed by a queue-0 job
     - passes: ``top_abort_ingress``, ``top_abort_walk``, ``top_abort_decode``, and ``top_abort_decode_seen_l384`` and ``top_abort_walk_seen``, which see the abort reach a decoding engine (aborted result 40 cycles later, against the longest layer's 59) and a walk in progress (the block walked to its end and released without decoding)
   * - DR7
     - A HARQ write-back error was reported nowhere.
     - medium
     - A job completes only after its HARQ entries clear, and the CB status
       has a HARQ write error flag.
     - top test: SLVERR on a HARQ write-back
     - passes: ``top_slverr_harq_wr``
   * - DR8
     - A queue-0 block waits for a buffer while lower-priority blocks fill
       the pool, and loses the first code-block boundary.
     - medium
     - One pool buffer reserved for queue 0, and the next free engine kept
       for a queue-0 block.
     - top test: loaded two-engine run with a queue-0 block behind full
       buffers
     - passes: ``top_q0_preempt``
   * - DR9
     - Full-beat write-back of Ncb = 13,728 bytes overwrote 32 bytes of the
       next block's area.
     - medium
     - 64-byte aligned HARQ base, stride of Ncb rounded up to 64 bytes, tail
       written as zeros, hazard ranges stride-rounded.
     - top tests: multi-CB retransmissions with Zc = 208, Zc = 2 and a
       limited-buffer Ncb not a multiple of 64
     - passes: ``top_lbrm_rv3`` (Zc = 208 with C = 2, Ncb = 5,000), ``top_zc2_filler``
   * - DR10
     - A 128-beat prefetch FIFO is smaller than the 150-cycle read latency,
       and nothing held write-back beats while another client owned W.
     - medium
     - 256-beat prefetch FIFO with 16- to 32-beat refills, two-burst write
       staging.
     - ``make latency`` at 150-cycle read latency
     - passes: 3,660 cycles (``top_perf_latency``). The walk itself is not visible at the ports, so the test reports the HARQ read and write-back span instead
   * - DR11
     - In early-decision mode a zero syndrome with a CRC mismatch stopped the
       block as failed with iterations left.
     - medium
     - The early-decision pass checks every iteration, and a CRC mismatch or
       the limit triggers the fallback while the cap allows.
     - early-decision engine test with a forced wrong decision, termination
       off
     - passes: ``eng_ed_directed`` cases ``ed_crc_fallback_term0`` and ``ed_crc_fallback_term1`` (a code word with a wrong CRC, each required to show the checker's CRC-mismatch and fallback events and the model's CRC end of the pass, with no decided bit carried, so the fallback reloads), ``ed_crc_at_cap`` (a mismatch at the cap, no fallback), ``ed_abort_at_crc_switch`` (an abort raised right after the pass's last write), and ``top_ed_crc_fallback`` at the ports. A wrong decision forced by the inputs is not written
   * - DR12
     - A block that converged in its last iteration was reported failed,
       because the rule needs an iteration without changes.
     - low
     - Syndrome sweep over the hard decisions when the last iteration has
       not passed by the rule.
     - engine tests: cap of 1, convergence in the last iteration
     - passes in ``eng_noisy`` (cap of 1, last-iteration convergence)
   * - DR13
     - The encoder read two or three bytes past the TB for the last block
       and misplaced the TB CRC.
     - low
     - The last block reads (K' - L - L_TB)/8 bytes and gets the TB CRC.
     - encode tests against nrCRCEncode and nrLDPCEncode
     - passes: ``model_dl_check`` (model against py3gpp), the encoder's unit tests ``enc_*`` (C = 1 with CRC16, C > 1 with CRC24A, a transport-block CRC that starts in an earlier block), and ``top_enc_graphs`` (C = 3 with CRC24A, reads limited to the transport block's last beat)
   * - DR14
     - A per-column scoreboard stalled sub-layers that touch disjoint words,
       about 970 cycles per iteration at 96 lanes.
     - low
     - Scoreboard per column word (68P bits).
     - engine tests at 96 lanes with Zc = 384 and 208, cycle counts checked
     - passes in ``eng_lanes96`` (Zc = 384 and 208, every iteration's cycle count)
   * - DR15
     - Phase 1 and phase 2 needed two reads per cycle of the decided-flag
       array.
     - low
     - Decided flag and old hard bit carried in the Q entry.
     - engine test with early decision and termination at full edge rate
     - passes in every ``eng_ed_*`` suite, with each iteration's cycles checked against the schedule model, termination on and off: 363 cycles per BG1 iteration at Zc = 384 and 384 lanes (``eng_ed_384``)

Second reading and schedule generator
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - R1
     - A first transmission of BG2 with K' = 304, Zc = 40 and E = 330 covers
       column 12 only in part, so row 3 was dropped, and rows 0 to 2 leave
       fewer equations than unknowns. The block could never decode, even
       without noise.
     - high
     - The four core rows are always decoded. Coverage selects only the
       extension rows, in the engine, the sweep and the model.
     - engine test of that case, noiseless; model check of the same case
     - passes: ``eng_corner`` case of BG2 K' = 304, Zc = 40, and ``model_check``
   * - R2
     - A drain entry with count "until another tag" swallowed the packets of
       a corrected descriptor posted again with the same tag, and the job
       hung.
     - high
     - A tag with a drain entry is refused with descriptor error 9. The
       entries are shown in registers and cleared by software.
     - top test: reused tag refused, then accepted after the clear
     - passes: ``top_drain_reuse``
   * - R3
     - A decided bit re-enabled by an unsatisfied check was written from its
       forced value of +-A, so the same write decided it again and the
       re-enable had no effect.
     - medium
     - The re-enabled bit is written as s T0 + R_new, without a decision
       test on that write. Specified for the model too.
     - early-decision engine test against the model
     - passes: ``eng_ed_directed`` cases ``ed_wrong_reenabled`` and ``ed_wrong_reenabled_bg2`` (re-enables counted by the checker, decisions the model overturns), ``ed_reenable_then_cap`` and ``ed_reenable_then_cap_bg2`` (bits re-enabled by an unsatisfied check in the pass, then a continued fallback at ``ED_LIMIT`` that carries decided bits, re-enables them at their first write and uses up the cap), ``ed_limit_fallback`` (a continued fallback with carried bits that passes), with hard bits and counts bit-exact, and ``top_ed_limit`` and ``top_ed_reenable_cap`` (re-enables counted by the checkers before the fallback, then the cap used up without a pass) at the ports. The value written at a re-enable is seen only through these results
   * - R4
     - A lower-priority block waiting in the single receive buffer for a
       pool buffer kept a queue-0 packet out of the reserved buffer and the
       next engine.
     - medium
     - Lower-priority packets are accepted only when a non-reserved buffer
       is free for them. The next free engine is kept for queue 0 from its
       packet's first beat.
     - top test: queue-0 packet behind a full pool of queue-1 blocks
     - passes: ``top_q0_preempt``
   * - R5
     - Stop closed the ingress while fetched jobs still needed packets, so
       idle was never reached.
     - medium
     - When stop closes the ingress, every fetched decode job that still
       needs packets completes as aborted.
     - top test: stop with a job half received and one not started
     - passes: ``top_stop_pending``
   * - S1
     - With two Q banks a sub-layer waits for the last write of the
       sub-layer two back, and the generator's best orders gave 447 cycles
       per BG1 iteration against the 380-cycle budget.
     - high
     - Three Q banks. The optimized orders then give 353 cycles.
     - ``bg_table_check`` (figures against the schedule model), engine
       cycle checks
     - passes: ``bg_table_check``, and every engine suite checks the three-bank schedule (353 cycles at 384 lanes)

Findings while building
-----------------------

Early decision, the downlink path and the timing work changed the design, and
the cases below were found by the tests of that work or by reasoning about it.
Each was worked through and fixed the same way.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - B1
     - A retransmission whose HARQ area overlaps part of two open write-back
       areas read the second one while its responses were still due, because
       the hazard snapshot compared only the first 32-beat prefetch request.
     - high
     - The prefetch gives the block's whole area with its first request, and
       the DMA compares the open entries against that area.
     - ``top_harq_hazard_shift``, ``top_harq_hazard_hold``,
       ``dma_outstanding`` (a case beyond the first request)
     - passes
   * - B2
     - A word of APP moves to the rotation of the row that writes it. A
       decided lane that is simply not written then holds a wrong bit.
     - high
     - A decided lane is rewritten with its forced value when its word
       changes rotation, and held back only while the rotation stays.
     - ``eng_ed_dev`` and every ``eng_ed_*`` suite against the model
     - passes
   * - B3
     - A one-beat completion record could reach AW before the last burst of
       an encode job's output, which waits for its beats to be staged.
     - high
     - The rate matcher completes a job only after every write request of
       the job has had its issued pulse from the AW queue.
     - ``a_encode_record_after_output`` in ``mz_ldpc_top_checker``,
       ``rmt_*``, ``top_enc_*``
     - passes
   * - B4
     - A queue-0 encode job waited for three blocks of the running job,
       because the encoder reads input ahead.
     - medium
     - Blocks not yet begun are dropped and read again on resume, and a
       block of queues 1 to 7 begins only after the previous one has written
       its first column.
     - ``enc_preempt``, ``enc_preempt_small``, ``top_enc_preempt``
     - passes
   * - B5
     - The last output beat of a job holding 505 to 511 bits was written with
       a zero byte strobe.
     - medium
     - The tail strobe is formed from the byte count of the beat.
     - ``rmt_small``
     - passes
   * - B6
     - When K' - L is below L_TB, the transport-block CRC starts in an earlier
       code block than the last.
     - low
     - The CRC bytes are placed by position in the bit stream.
     - ``enc_*`` unit tests against py3gpp
     - passes
   * - T1
     - Choosing macro shapes by least waste mapped one 96-lane check-message
       array onto 438 macros (645 in the engine, 1,778 in the top), which no
       floorplan can place.
     - high
     - Fewest macros first, then area, then waste.
     - ``macros_eng_lanes96``, ``macros_eng_sizes``,
       ``macros_top_multi_cb``, ``make synth``
     - passes: 84, 195 and 631 macros
   * - T2
     - The TBM's address sums, the CRC's bit count, the edge queue's head,
       the JFE's ring addresses and completion-ring room, the APP write
       address, the rate matcher's column walk, the DMA's page increment and
       the encoder loader's window count missed 384 MHz.
     - medium
     - Carry-selected high halves, a shift without a subtractor, the head
       chosen before its register, ring increments held in registers, the
       APP address registered a stage earlier, the walk's column length and
       row take loaded a step ahead, the page increment in two
       carry-selected halves, the ring room worked out for both tail cases
       with the advance selecting last, the window count kept off the block
       take.
     - ``make synth``
     - fails: top −255.9 ps of netlist slack (estimate +18.2 ps) and 96-lane
       engine −40.4 ps on paths outside this row, 384-lane engine +186.7 ps
       (the README's known issues)
   * - F1
     - The RTL model of the 1R1W RAM holds its read data and the macros do
       not, so a FIFO fault that used stale read data passed a proof against
       the RTL model.
     - medium
     - The FIFO's RAM proof uses a RAM model whose read data is defined only
       in the cycle after a read.
     - ``check-formal_fifo_ram``, ``check-formal_faults``
     - passes
   * - L1
     - The detailed router leaves M4 spacing violations at the pins of the
       96-lane engine's APP register files, with a 5 um and a 12 by 3 um
       halo.
     - high
     - Every register file is placed at an x where the M3 and M5 tracks
       clear the APP files' rails, with its pins on M4 tracks.
     - ``make pnr``
     - passes in the last run: no violation, setup and hold met at WC and
       BC
   * - B7
     - With write responses 2,500 to 3,500 cycles late, HCB's write-back
       requests wait at the outstanding-write limit while the DMA's write
       staging keeps taking their data. The count of unrequested write-back
       beats passed 64 and wrapped at 128, and HARQ areas were written out of
       place.
     - high
     - HCB takes no combined beat while 64 beats have no write request,
       unless a request issues in the same cycle.
     - ``top_harq_slow_writes``, ``top_outstanding_limits``,
       ``top_outstanding_limits_q1``, ``formal_hcb_wb``
     - passes
   * - B8
     - On a queue halted by a descriptor fetch error and disabled, a
       ``CQ_TAIL`` write between a record's AW and its response was taken,
       and the response then advanced the written tail. The next record went
       one past the written slot, which software read as a record.
     - high
     - A ``CQ_TAIL`` or ``CQ_SIZE`` write is refused with SLVERR from the
       choice of a record of the queue until its response moves ``CQ_TAIL``
       or halts the queue, and the register keeps its value.
     - ``top_cq_tail_flight`` (refused in the window, retry taken after the
       response), ``top_cq_tail_halt``, and the JFE checker's assertions
       that a refused write leaves the register unchanged and that no
       response advances a tail written after its record's AW, and
       ``formal_jfe``, which proves that ``CQ_TAIL`` holds from a record's
       choice to its response
     - fixed, passes

Continued fallback
------------------

The fallback after ``ED_LIMIT`` iterations without a pass was changed to
continue from the current APP and check memories, and the change was reviewed
before its RTL by working cases through the interface specification and the
engine's cycle model. The figures below use ``HARQ_W`` = 8 (A = 511, B = 127)
and ``OFFSET`` = 1. The status column gives what was built and run after the
review.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - DR16
     - ``T0`` = 60. A correct bit of a degree-3 column (rows a, b and c in
       layer order) is still decided at the switch. Its neighbors are
       decided too, so each of its stored messages is +126. In the first
       fallback iteration row a writes it as 60 + 126 = 186. Row b subtracts
       its old +126 and writes 60 + 59 = 119, and row c reads
       Q = 119 - 126 = -7 and writes -1 or -13, with the other bits of each
       row in the same state. The hard decision flips although the bit and
       its checks were right. The re-enable value holds none of the bit's
       other messages while the later rows still subtract them, so for
       ``T0`` below B the decode goes on as if the bit had the intrinsic value
       s ``T0`` minus its other messages, which here has the wrong sign. With
       ``ED_LIMIT`` = ``MAX_ITER`` - 1 the one fallback iteration ends the
       block in that state.
     - high
     - None in this release. The rebuild was tried in a variant of the model
       outside the tree, on the 2,000 tuning blocks of seed 21 at 1.95 dB
       (21 block errors in standard decoding). At ``ED_LIMIT`` 7, ``T0`` 160
       it cut the errors from 201 to 112, and at ``ED_LIMIT`` 6, ``T0`` 128,
       ``TD`` 16 from 417 to 31, so the fault is real where ``T0`` is below
       B. At the chosen ``ED_LIMIT`` 7, ``T0`` 192, ``TD`` 0 the specified rule
       gave 22 errors and the rebuild 21, with the same write count. The rebuild costs a reload of
       the decided lanes and a sweep over every edge, so it was not built, and
       ``T0`` above B is a condition of the measured figures.
     - ``make ed`` (1,234 of 5,000 blocks fell back, 1,191 of them passed,
       FER 1.10 times standard decoding), ``eng_ed_directed`` cases
       ``ed_limit_fallback`` and ``ed_reenable_then_cap`` against the model,
       and ``top_ed_reenable_cap`` at the ports. The case
       ``ed_limit_correct_decided`` was not written
     - not fixed, measured
   * - DR17
     - The interface specification says that a decided bit's APP is not
       written, and the datapath notes drop a decided lane's enable while its
       word keeps its rotation. The fallback needs exactly that write to
       re-enable the bit. A decided bit of BG1 column 26 (degree 1, shift 0
       in row 4) keeps rotation 0 at every write, so read this way it is
       never written in the fallback and stays at +-A until the cap. Neither
       document says whether ``APP_WRITES`` counts the re-enabling write of
       the fallback.
     - medium
     - The rule that a decided bit is not written holds in the pass only.
       With early decision off no lane enable is dropped, and a lane whose
       Q entry carries the decided flag is written with the re-enable value
       and counted, so every fallback iteration adds Zc times the sum of the
       decoded row degrees to ``APP_WRITES``.
     - The model's self-test in ``model_check`` (every lane written in the
       first fallback iteration), ``eng_ed_directed`` cases ``ed_limit_fallback``,
       ``ed_reenable_then_cap`` and ``ed_reenable_then_cap_bg2`` (``APP_WRITES``
       and hard bits against the model), and the decoder control checker's
       assertion that no write keeps a decided lane while early decision is
       off. The case ``ed_limit_degree1`` was not written
     - fixed, passes
   * - DR18
     - An abort seen in the cycle before the first fallback read, or in that
       cycle, stops the block with no fallback iteration issued or with one
       stopped at its first layer boundary. The interface specification does
       not say what ``FALLBACK``, ``ITER``, ``ED_ITER`` and the counters hold
       for a block stopped inside an engine, so the two records differ with
       no rule to check them. An abort during the readout into the CRC alone,
       after a passing iteration of the pass, falls under neither the stop
       rule (load, iterations, sweep) nor the rule for a started hard-bit
       stream, so with a matching CRC the block can end passed or aborted.
     - low
     - An abort seen before the real readout starts ends the block as
       aborted, the CRC-only readout included. A block stopped inside an
       engine writes no CB status record (DR19), so its ``FALLBACK``,
       ``ITER``, ``ED_ITER`` and counters are never seen.
     - ``eng_ed_directed`` cases ``ed_abort_in_pass``,
       ``ed_abort_pass_to_fallback``, ``ed_abort_at_switch``,
       ``ed_abort_at_crc_switch`` and ``ed_abort_in_fallback``, each placed by
       the iteration pulses, and ``top_ed_abort_pass`` and
       ``top_ed_abort_fallback``. A sweep of the abort over every cycle
       around the switch and an abort during the readout into the CRC alone
       with a matching CRC were not written
     - fixed in the specification, passes
   * - DR19
     - A top test that aborts a block in the second iteration of its fallback
       (``top_ed_abort_switch``) found no CB status record for the block,
       while the interface specification gave ``FALLBACK``, ``ITER``,
       ``ED_ITER`` and the counters of an aborted block and a ``SKIPPED`` bit
       for a block not decoded. The packer drops the result of every block
       stopped by an abort and never sets ``SKIPPED``, so those rules could
       not be seen at the ports.
     - low
     - The specification now says that a code block stopped by an abort
       writes no CB status record and that its 16 bytes keep what they held,
       and bit 6 is reserved. A status-3 record already defines only its
       identifying fields, so software ignores the job's CB status area.
     - ``top_ed_abort_switch`` (status-3 record, CB status slot untouched,
       queue restarted and its next job checked against the model)
     - fixed in the specification, passes

Soft output
-----------

The soft extrinsic output and ``HARQ_KEEP`` were reviewed twice before their
RTL. The plan's own review gave S1 to S3. The specification written from it
(``doc/interface.rst`` and ``doc/architecture.rst``) was then read by a
reviewer who had no part in it, working from the requirements and the plan,
who gave S4 to S7 and the notes below the table. Cycle figures use the plan's
budgets unless they say otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - S1
     - Two engines. Engine 1's queue-1 block with E = 32,768 occupies SOR.
       Engine 0 finishes a queue-3 block with ``SOFT_EN``, streams its hard
       bits and stalls at its soft readout. An abort of queue 3 finds no
       layer boundary, and if the engine dropped its readout, SOR would never
       report the block's last soft request, OPK would never write its CB
       status record and queue 3's aborted completions would never come.
     - high
     - An abort acts on an engine only until its final readout starts. The
       soft readout is part of that readout, so it is never withdrawn.
     - ``top_soft_abort``: an abort of queue 3 once its block has written its
       hard bits and none of its soft bytes while a queue-1 block of
       E = 25,344 is still in the soft path, and again once its block has
       written some of its soft bytes, each followed by a job of the
       restarted queue, with every byte and record compared
     - passes. The second case aborts a block of E = 16,896 while its soft
       output drains, so that its last request is not yet issued
   * - S2
     - The latency case on queue 0 (E = 25,344, 8 iterations with the sweep)
       finishes its hard bits while SOR has just taken a queue-3 block with
       E = 32,768. With one transmit buffer and a transposer that loads and
       emits in turn, queue 0's record lands at about 6,885 cycles, and the
       queue-3 drain also waits behind other queues' writes.
     - high
     - Two transmit buffers, a ping-pong transposer, and queue-0 priority for
       SOR's writes while a queue-0 block waits (about 5,580 cycles).
     - ``make latency``: ``perf_latency_soft`` alone, and
       ``perf_latency_soft_dr18`` behind a queue-3 soft block of E = 32,768,
       with and without ``SOFT_EN`` on the queue-0 job
     - passes: 4,487 cycles alone, 5,068 behind the queue-3 block whose hard
       bits end 56 cycles before queue 0's, 3,715 without ``SOFT_EN``
   * - S3
     - The budgets counted the walk as E/64 where the engine emits all
       ``NCB`` positions, and started from measured figures. From the plan's
       budgets an engine needs 2,816 cycles per block (2.30 Gb/s) and an
       isolated latency case 4,954 cycles.
     - medium
     - Budgets restated, with the walk at ``NCB``/64 plus one cycle per extra
       lap. A measured miss is redesigned, for example with a staging buffer
       that frees the engine at one word per cycle.
     - ``make throughput``: ``perf_throughput_worst_soft`` on blocks that
       do not decode, and ``perf_throughput_soft`` on blocks that do, rv 0
       alone and rv 2 onto rv 0
     - on blocks that do not decode, with both jobs on queue 2, 2.60 Gb/s
       for rv 0 alone and 1.97 Gb/s for rv 2 onto rv 0 over six blocks, a
       miss (2.64 and 2.20 on blocks that decode). The redesign is not
       done, and the miss is in the known-issues list of the README
   * - S4
     - The engine is held until SOR has issued the drain of its block. In
       the throughput case that adds 264 beats and the write latency to the
       2,816 cycles, about 3,116 cycles per block (2.08 Gb/s), and 1.89 Gb/s
       if every block needs the syndrome sweep. A drain that shares the W
       channel with a 396-beat HARQ write-back can take twice as long.
     - high
     - None in the first design. The throughput case is measured with the
       hold, and the engine is freed when SOR has taken its readout if the
       measurement misses.
     - ``make throughput``: ``perf_throughput_worst_soft`` and
       ``perf_throughput_soft``
     - measured with the hold: 1.97 Gb/s for rv 2 onto rv 0 when every
       block needs the syndrome sweep and both jobs are on queue 2, a miss,
       and 2.20 Gb/s on blocks that decode. The engine is not yet freed at
       SOR's take
   * - S5
     - OPK locked on one block from its hard bits to its status record. A
       queue-3 soft block whose hard bits OPK took just before queue 0's then
       holds OPK through its whole walk and drain (about 1,024 cycles), and
       the queue-0 block's hard bits wait for it, about 6,100 cycles in all,
       also for a queue-0 job without ``SOFT_EN``.
     - high
     - OPK leaves a soft block after its hard bits, keeping per engine a
       pending flag, the block's partial CRC and a sticky ``done``. It comes
       back for the status record when the engine's result is valid and
       ``done`` was seen, queue 0 first.
     - ``make latency``: ``perf_latency_soft_dr18``
     - passes: a queue-0 job without ``SOFT_EN`` takes 3,715 cycles behind
       the soft block, against 3,660 alone
   * - S6
     - ``urgent`` was high only while a queue-0 readout waited to be taken.
       The walk of the block ahead makes no writes, so the priority was gone
       by the time its drain and queue 0's own drain ran, and both shared
       the W channel in turn with HARQ write-backs.
     - medium
     - ``urgent`` is high from the first chunk a queue-0 block offers until
       SOR's ``done`` for it.
     - ``make latency``: ``perf_latency_soft_dr18``
     - passes: queue 0's soft output starts 2 cycles after the queue-3
       drain ends, 5,068 cycles in all
   * - S7
     - Chunks never cross a column, so for Zc below 64 each chunk costs one
       cycle per lap. BG1 Zc = 2, ``NCB`` = 132, E = 32,768 walks in
       66 + 64 x 255 = 16,386 cycles, and a queue-0 block behind it in SOR
       waits that long.
     - medium
     - SOR gathers consecutive chunks into runs of up to 64 positions, cut at
       k0 and at the filler range, before the walk, so a block walks in
       about E/64 + 2 laps + ``NCB``/64 cycles.
     - SOR bench with Zc = 2 and E = 32,768, walk cycles against that bound
       (``sor_rate``: 1,113 cycles, with three runs a lap where the bound
       counts two, see Microarchitecture, Soft-output rate matcher)
     - fixed, passes
   * - S8
     - Found while SOR was built. With K' at most 2Zc the filler range starts
       at position 0, and check 10 let ``NCB`` = K - 2Zc, which leaves no
       position outside the filler. The walk of SOR would add a lap of
       length 0 forever, and bit selection maps no E to such a buffer.
     - medium
     - Check 10 also refuses ``NCB`` = K - 2Zc when K' <= 2Zc.
     - ``check-model_check`` (``NCB`` 96 refused and 97 taken for K' 24,
       Zc 12) and the job front end's checker, which holds code 10 to the
       rule in every top test
     - fixed, passes

Notes from the same reading, each now stated in the specification:

* HCB stages no beats for a ``HARQ_KEEP`` block, so the rule that stops its
  walk while 64 beats have no write request never applies to it.
* An aborted result is taken without waiting for ``done``.
* SOR takes two readouts that become valid in the same cycle in engine order.
* A soft-output area that overlaps another area of the same job has
  undefined contents, like overlapping areas of two jobs.
* The HARQ area of an aborted ``HARQ_KEEP`` block keeps what it held.

Code-block groups
-----------------

Code-block-group retransmission was reviewed from the requirements and the
plan before its RTL, by a reviewer who followed CBG jobs through every unit
they touch. That review gave G1 to G6. The specification written from it
(``doc/interface.rst`` and the unit interfaces of ``doc/architecture.rst``)
was then read by a reviewer who had no part in it, working from the
requirements and the plan, who gave G7 to G16. The specification was fixed
before the units were merged.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - G1
     - C = 2, N = 2. The first transmission carries both groups, block 0
       passes and block 1 fails, and one hard-bit burst of block 0 gets
       SLVERR (status 4). The context, issued before that response, says
       group 0 passed. A retransmission of group 1 passes, the two terms XOR
       to zero, and the job reports OK over bytes of block 0 that never
       landed.
     - high
     - A data write error of any kind in a CBG job rewrites the context with
       the carried groups emptied, ahead of the rewritten record, whose
       ``CBG_ACK`` clears them.
     - ``top_cbg_ctx_errors`` (hard-bit SLVERR, then a retransmission of the
       other group), ``opk_ctx`` (unit bench of the rewrite order)
     - passes. The rewritten context and record are compared with the model, and the retransmission reports a failed decode
   * - G2
     - Encode, queue 1, C = 4, N = 4, ``CBGTI`` = 0b1001. Block 1 must pass
       the loader for the TB CRC but writes no column, and the loader begins
       a block of queues 1 to 7 only after the block before has written its
       first column, so block 2 is never begun and the job hangs. With
       ``CBGTI`` = 0b0001 the job can end only through the skip, which ends
       a job as aborted.
     - high
     - A block that is not scheduled passes the loader for the CRCs alone,
       counts as begun and as a code-block boundary once its payload has
       entered them, the first-column gate applies to scheduled blocks only,
       and a job whose last blocks are not scheduled ends normally.
     - ``top_enc_cbg`` (a middle group, the last group and all but the first
       left out), ``top_enc_cbg_preempt_abort``, ``enc_cbg`` and
       ``rmt_cbg`` (unit benches against py3gpp)
     - passes, including a job that ends on a skipped block with a normal status
   * - G3
     - C = 2, N = 2. A CBG first transmission fails both groups. A
       retransmission of the whole block without ``CBG_EN`` passes block 0
       but writes no context. A CBG retransmission of group 1 then reads the
       first context, whose header matches, counts group 0 as failed with
       its old term, and reports a failed decode although memory holds the
       right transport block.
     - medium
     - Software sets ``CBG_EN`` on every transmission of a transport block
       that may later be retransmitted by group, with every group set for a
       whole-block retransmission. The interface specification states the
       rule.
     - ``top_cbg_dr22``, and the rule in ``doc/interface.rst``
     - passes
   * - G4
     - C = 2, N = 2, ``SOFT_EN``, the same ``IN_ADDR`` on both
       transmissions. The first writes blocks 0 and 1 at bytes 0 to 15,999.
       The retransmission carries block 1 alone as j = 0 and writes bytes 0
       to 15,999 again, over block 0's soft output, which the plan claimed
       was kept.
     - medium
     - A CBG job's soft-output buffer holds the G bytes of its scheduled
       blocks in j order and nothing of a block that is not scheduled, and
       software gives each transmission a buffer of its own.
     - ``top_cbg_soft_keep``
     - passes, with the bytes around the G bytes unchanged
   * - G5
     - C = 10, ``CBG_MAX`` = 4, ``CBGTI`` = 0, ``EA_COUNT`` = 5. If the CBG
       checks came after check 12, the job would fail check 6 with C' = 0
       instead of the empty mask, and leave no drain entry, so the
       demapper's packets for its tag would be held.
     - medium
     - Codes 13 to 16 are checked right after code 5, check 6 compares with
       C' only for a valid mask, and a failing job leaves the drain table as
       codes 2 to 5 do.
     - ``top_cbg_desc_checks``, ``jfe_check_cbg`` (unit bench of the codes)
     - passes, each code alone and with code 6, with the packets drained
   * - G6
     - The plan cited the downlink clause of TS 38.214 for the uplink
       grouping.
     - low
     - Uplink grouping cited from section 6.1.5.1 and downlink from section
       5.1.7.1, which give the same rule.
     - none needed
     - fixed in the specification
   * - G7
     - C = 4, N = 4, ``CBGTI`` = 0b0010, ``SOFT_EN``. The unit interfaces
       still completed a job after C blocks, named r on the parameter
       request, placed the soft output by r and had no path for the
       context, so one packet would never complete the job, and block 3
       alone would write at ``IN_ADDR`` + 3E.
     - high
     - The unit interfaces give C' to DSP and TBM, j on the request with r
       in the answer, E and the soft-output address from j, the context pulse
       from JFE to TBM and the context beside the completion record.
     - ``top_cbg_groupings``, ``top_cbg_soft_keep``, ``tbm_cbg``
     - fixed in the microarchitecture notes, and the top tests pass
   * - G8
     - C = 4, N = 4. The second transmission carries groups 2 and 3, its
       context read gets SLVERR and the queue is then aborted. Writing the
       other groups "as read" would store undefined bytes under a valid
       header, and a later job would trust them.
     - medium
     - A context that was not used (read error or header mismatch) counts
       and is written back with the groups not carried empty. The reviewer's
       alternative, a partial ``WSTRB`` that leaves those groups in memory,
       was not taken, so a read error costs the stored groups and software
       retransmits them.
     - ``top_cbg_ctx_errors``, ``top_cbg_ctx_rules``, ``tbm_cbg``
     - passes for a read error and for a header of another C, M or ``TBS``
   * - G9
     - The context lies past the C status records. Software that reserved
       16 C bytes gets DECERR on the context write, and "a data write error
       rewrites the context" would repeat without end.
     - medium
     - The context and the record are rewritten once, and an error on the
       rewritten context is not acted on again. The area to reserve is
       stated.
     - ``opk_ctx`` (random errors on first and rewritten contexts),
       ``top_cbg_ctx_rules`` (every context write of a retransmission
       refused)
     - passes. At the top the first context and one rewrite are written,
       each ahead of its record, both are refused and nothing follows. The
       record has status 4 and ``CBG_ACK`` without the carried group
   * - G10
     - A CBG job that failed check 8 (unaligned ``CBS_ADDR``) is completed
       as aborted. The abort rule would write its context at an unaligned
       address.
     - medium
     - A job that failed its checks never reads or writes a context, also
       when aborted.
     - ``top_cbg_ctx_rules`` (a job refused by check 8 waits behind a job
       that has packets to come when the queue is aborted)
     - passes. The refused job completes with status 3, and no read or write
       touches its status area or context
   * - G11
     - A CBG job is aborted before its context read is issued. The rule
       waited only for a read that is out, then wrote the other groups "as
       read".
     - medium
     - The context read is issued right after the job's checks whatever
       aborts follow, so an aborted job always waits for it.
     - ``top_cbg_ctx_rules`` (``ABORT`` written while the job's descriptor
       read is out, and at its descriptor beat with AR held low)
     - passes. In both cases the context is read once, with one beat on ID
       0, after the ``ABORT`` write, and then written with the carried group
       emptied and the other as read
   * - G12
     - C = 2, N = 2, both groups pass, then SLVERR on a hard-bit burst. Only
       ``CBG_ACK`` was stated for the rewritten record.
     - medium
     - The rewritten record keeps the other fields of the first record,
       apart from ``STATUS`` and ``DATA_WR_ERR``.
     - ``top_cbg_ctx_errors``, ``opk_ctx``
     - passes. ``top_cbg_ctx_errors`` compares every field of the rewritten
       record with the model after a hard-bit SLVERR, in a job whose group 1
       fails rather than one where both groups pass
   * - G13
     - Encode, C = 2, N = 2, ``CBGTI`` = 0b01, Qm = 2, ``EB`` = 4,096, so G
       fills exactly eight beats and the last block is not scheduled. The
       job's end with no partial beat could write a tail beat past
       ceil(G/8).
     - low
     - The rate matcher writes a tail beat only when it holds a partial
       beat.
     - ``top_cbg_ctx_rules`` (this job, and C = 3, N = 4, ``CBGTI`` = 0b011,
       Qm = 4, G = 2,048)
     - passes. Each job writes exactly G/512 beats and none past them, its
       output matches the model, and the 192 bytes after it keep their
       values
   * - G14
     - A CBG decode job with valid group fields and ``EA_COUNT`` > C' leaves
       a drain entry of 0xFFFF, which never frees by itself.
     - low
     - None. The plan and its review row (G5) keep codes 13 to 16 with codes
       2 to 5, and software frees such an entry with ``DRAIN_CLEAR``.
     - ``top_cbg_desc_checks``
     - not changed, by the plan's rule
   * - G15
     - The specification gave no read ID, cap or ``ERR`` bit for the
       context read.
     - low
     - Read ID 0 under the descriptor client's cap of 4, counted in
       ``CNT_AXI_ERR``, no ``ERR`` bit, never a queue halt.
     - top checker (read caps in every top test), ``top_cbg_ctx_errors``,
       ``top_cbg_ctx_rules``
     - passes. A context read SLVERR adds one to ``CNT_AXI_ERR``, sets no
       ``ERR`` bit and the queue goes on. The context reads of
       ``top_cbg_ctx_rules`` are one beat on ID 0
   * - G16
     - The rules for a read context's groups at M and above, a ``PASSED``
       above the group size, the header written, a reset between
       transmissions and an abort in the cycle of a job's completion were
       open.
     - low
     - Stated: groups at M and above are ignored, a count other than the
       size fails, the job's own header is written, software retransmits
       every group after a reset, and a completed job aborted before its
       record writes a completed job's context.
     - ``check-model_check`` known answers, ``formal_tbm_cbg_merge``,
       ``top_cbg_ctx_rules``, ``top_cbg_abort_late``
     - ``check-model_check`` and ``formal_tbm_cbg_merge`` pass, and a header
       that differs in M alone fails the groups not carried at the top
       (``top_cbg_ctx_rules``). A job whose blocks had all completed writes
       a completed job's context when ``ABORT`` comes with its record held
       by a full ring (``top_cbg_ctx_rules``) and when it comes 4 cycles
       after its last CB status request (``top_cbg_abort_late``). The later
       case first found TBM repeating the merge as for a job aborted
       mid-way, and TBM now empties the carried groups only when a block
       was dropped or ended by the abort, or not every block completed

Faults of the implementation
----------------------------

A reading of the implementation against the interface specification and
the requirements found eight faults (F1 to F8), each with a failing case.
A check of the measured figures found two measured under easier conditions
than the ones claimed (F9 and F10). The tests of F1 to F6 and F8 failed
before their fixes and pass after them, unless the status says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 5 30 7 25 20 13

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
     - Status
   * - F1
     - ``SQ_SIZE`` 4, ``ARREADY`` held low. Three descriptors are posted and
       ``SQ_HEAD`` reads 3 before any of them is read, so software writes
       slot 0 again. The read of slot 0 returns the new descriptor: the
       first job is lost and the new one completes twice.
     - high
     - Fetching runs on an internal fetch index. ``SQ_HEAD`` passes an entry
       only once its descriptor beat is taken, and ``SQ_HEAD`` and
       ``SQ_SIZE`` writes are refused while a fetch of the queue is in
       flight.
     - ``top_sq_head_reuse``, the checker of ``mz_jfe`` in every top test
     - passes
   * - F2
     - A decode job and an encode job on one queue. The encode job's output
       requests are split at 4 KB and their first bursts get DECERR, while
       the decode job's single-burst requests interleave on the same ID.
       The decode job's record takes the error and the encode job's is lost.
     - high
     - The DMA keeps the error of a split request per ID and client, so it
       is reported with that request's own last response.
     - ``dma_split_error``, ``top_wr_err_split``,
       ``formal_dma_wr_responses``
     - passes
   * - F3
     - A CBG decode job with C of 253 to 255. ceil(C/4) wraps in eight
       bits, so the context is written at ``CBS_ADDR`` over the CB status
       records of blocks 0 to 3.
     - high
     - ceil(C/4) is formed from the upper six bits of C and the OR of the
       lower two. No other count of the RTL can wrap for legal inputs.
     - ``tbm_cbg`` (C = 253, 254 and 255), ``top_cbg_c253``
     - passes
   * - F4
     - C = 3, ``KP`` - L = 8 and ``TBS`` = 8, so the transport-block CRC
       spreads over blocks 1 and 2. The job passes every check, and the
       last block's payload underflows, writing a byte past the transport
       block.
     - medium
     - Check 5 also refuses C > 1 with ``KP`` - L < L_TB, for decode and
       encode jobs, in the RTL and the model.
     - ``jfe_check_cbg``, ``top_desc_crc_spread``
     - passes
   * - F5
     - A descriptor-error job in a queue that is then aborted completes
       with status 3 and ``DESC_ERR`` 0.
     - low
     - The record keeps the job's ``DESC_ERR`` whatever its status.
     - ``top_abort_desc_err``
     - passes
   * - F6
     - Four engines with write stalls. SOR reports the end of a block's soft
       output while its hard bits still wait at the packer, and the packer's
       checker fires, although the sticky done flag keeps the order of the
       CB status record.
     - low
     - The checker states the order that the design guarantees: a soft
       block's result and CB status record follow its done, held by the
       sticky flag.
     - ``opk_soft``, ``formal_opk``, ``top_soft_stall_e4``
     - ``opk_soft`` and ``formal_opk`` pass. ``top_soft_stall_e4`` has not
       reached the case and is a known failure
   * - F7
     - The top's synthesis constraints dropped every path from ``rst_n``,
       which also reaches data pins and outputs through the gated valid and
       ready signals, so those paths were timed nowhere.
     - medium
     - Before placement only the paths into asynchronous pins are dropped.
     - ``make synth``
     - met
   * - F8
     - A halted queue whose records have all landed: software leaves the
       ring no room and waits for ``CQ_TAIL`` to move, for ever. With
       ``JOBS_PER_QUEUE`` 2, a record lands between the software's read and
       write of ``CQ_TAIL`` and is never seen.
     - medium
     - ``Q_STATUS`` bit 3 ``RECORD_OUT`` shows a record that is out, and
       the interface gives a procedure that uses it and always ends.
     - ``top_cq_retarget_j2``
     - passes
   * - F9
     - The throughput rows were measured on blocks that converge. When no
       block decodes, every block takes the final syndrome sweep, and the
       rate with ``SOFT_EN`` for rv 2 onto rv 0 is 1.97 Gb/s with both jobs
       on queue 2.
     - medium
     - The rows give the worst case, with the miss listed.
     - ``make throughput``: ``perf_throughput_worst``,
       ``perf_throughput_worst_soft``
     - ``perf_throughput_worst_soft`` misses 2 Gb/s and is a known failure
   * - F10
     - The early-decision write cut counted every decided lane as not
       written, while most decided lanes are written when their word moves
       to another rotation.
     - medium
     - ``APP_WRITES`` counts the lane enables that the APP memory receives.
     - ``make ed``, ``make ed-sample``, the engine suites
     - the count matches the model, and the cut is 0.6 %, a miss
