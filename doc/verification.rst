Verification
============

Every expected value comes from the C reference model in ``dv/model``, which
was written from ``doc/interface.rst`` without the RTL, or from py3gpp and
NumPy. The model is called over DPI-C by the engine and top-level testbenches.
Vectors are made at test time by the Python scripts in ``dv/py`` with the
seeds fixed in the Makefile, from the named cases in ``dv/tests/cases``.

Checks outside the simulator
----------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - What it compares
   * - ``bg_table_check``
     - every entry of ``mz_bg_table.vh`` against py3gpp's base graphs, the
       lifted code of all 102 (BG, Zc) pairs, and the table's schedule
       figures against ``dv/py/mz_schedule.py``
   * - ``model_check``
     - the model's CRCs, rate matching and recovery against py3gpp, its
       decoder and its count of APP lane writes by word and stored rotation
       against a NumPy transcription of the Decoding section, its
       schedule against ``mz_schedule.py``, the descriptor checks, and job
       cases decoded back to the transport blocks sent. The self-test also
       checks the soft output of a hand-worked block (see below). CBG decode
       jobs are compared block by block with ``nrRateRecoverLDPC`` applied to
       the scheduled blocks alone, G split over C' (see below), and the
       vectors of ``top_cbg_retx`` are run through the model for 20 seeds
   * - ``regs_header_check``
     - ``sw/mz_ldpc_regs.h`` against ``mz_defs.vh``
   * - ``model_dl_check``
     - the model's encoding (CRC attachment, segmentation, LDPC encoding, rate
       matching, output packing) against py3gpp over both base graphs, Zc = 2
       to 384, every Qm and rv, limited-buffer Ncb and E above Ncb. CBG jobs
       (C = 10 and 8 with N = 4, C = 8 with N = 6, C = 3 with N = 8 and 2)
       with a middle group, the last group or all but the first left out go
       against ``nrRateMatchLDPC`` applied to the scheduled blocks alone with
       G split over C', and so do the small jobs of ``enc_cbg``. The check
       also covers ``CB_PASSED`` = C', zero ``CBG_ACK`` and ``CBG_CTX_ERR``,
       and 19 descriptors for codes 13 to 16 and their place between codes 5
       and 6

For CBG decode jobs ``model_check`` segments real transport blocks by
TS 38.212 section 5.2.2 and schedules the groups of TS 38.214 section
6.1.5.1. It gives the model random LLRs of magnitude 12 or less for the C'
scheduled blocks, with E of each block taken from its scheduled index j, and
compares the HARQ bytes of each scheduled block with the column j of
``nrRateRecoverLDPC`` called with C' blocks. The filler positions must hold
zero in the model and infinity in py3gpp. Each job is then repeated with
``NEW_DATA`` clear over a random stored image, and the bytes written must be
the stored ones plus the same columns. The blocks that are not scheduled
must have no HARQ byte, CB status record or output byte written. The cases
are:

.. list-table::
   :header-rows: 1

   * - TBS, BG
     - C, N, groups
     - CBGTI
     - Qm, rv
     - Ncb
   * - 25,256, BG1
     - 4, 4, M1 = 0
     - 0b1011 (a middle group left out)
     - 4, 1
     - N
   * - 15,256, BG2
     - 5, 4, M1 = 1
     - 0b0111 (the last group left out)
     - 2, 2
     - N
   * - 76,056, BG1
     - 10, 4, M1 = 2
     - 0b1101
     - 6, 3
     - N
   * - 19,080, BG2
     - 6, 6, M1 = 0
     - 0b101010
     - 8, 0
     - N
   * - 15,256, BG2
     - 5, 8, M = C
     - 0b10110
     - 1, 3
     - N
   * - 25,256, BG1
     - 4, 2, M1 = 0
     - 0b01
     - 4, 2
     - 15,000
   * - 15,256, BG2
     - 5, 8, M = C
     - 0b10110
     - 6, 3
     - 9,000
   * - 76,056, BG1
     - 10, 4, M1 = 2
     - 0b0100
     - 2, 1
     - 12,000

``nrRateRecoverLDPC`` of py3gpp 0.6.0 always takes Ncb = N, so the three
limited-buffer cases are compared with the bit selection of
``mz_vectors.py`` instead. That bit selection matches ``nrRateMatchLDPC``
at Ncb = N in the same check, but for Ncb below N it is not an independent
reference. The model agreed with py3gpp in every case, so no disagreement had
to be settled from TS 38.212.

The vectors of ``top_cbg_retx`` are written by ``top_vectors.py`` with the
noise drawn from ``--seed``, which make passes as ``SEED``. Besides the first
transmission the generator writes a retransmission for every mask of groups
that the first can leave failed (``nack1`` to ``nacke``), each with its own
noise, and the bench loads the one that the seen ``CBG_ACK`` asks for.

We could not keep Zc small. The segmentation gives C = 4 or more only for
K' above about 2,860 on BG2, so the smallest Zc for such a block is 320. The
Es/N0 of -2.2 dB was chosen with the model in a sweep outside the tests,
where every block failed at -2.5 dB and nearly every block passed at
-2.0 dB. ``model_check`` runs the case for seeds 1 to 20 and the seed of the
run. In the run of ``make check-model_check`` with ``SEED`` = 1, 19 of the 20
seeds left a mix of failed and passed groups (seed 2 passed every group), and
every one of them ended OK after the retransmission. A seed that leaves every
group failed or every group passed makes ``top_cbg_retx`` fail with a message
that says so, and ``model_check`` names such a seed in its report. The
vectors are rebuilt when a generator changes, not when ``SEED`` does, so
``build/vectors/top`` must be removed after a change of ``SEED``.

``make sim-top_cbg_retx`` ran 10,462 cycles in 54 s of wall time, against
26 s for the 5,024 cycles of ``make sim-top_cbg_dr22`` run beside it on the
same shared machine.

The model keeps the final APP values of every decode, with +-A for a bit
still decided at the end. Two DPI-C functions give the soft output:

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``mz_dpi_dec_soft(k, llr_w)``
     - after ``mz_dpi_dec_run``, sat_W(APP(2Zc + k) - D(2Zc + k)) for
       0 <= k < (cols - 2) Zc, with D the input given by
       ``mz_dpi_dec_set_llr``, as a byte 0 to 255
   * - ``mz_dpi_job_soft_len()``, ``mz_dpi_job_soft_byte(i)``
     - the G bytes that a ``SOFT_EN`` job writes at ``IN_ADDR``, 0 bytes
       without ``SOFT_EN`` or after a descriptor error

The job model parses ``SOFT_EN`` and ``HARQ_KEEP``, applies check 12 after
check 11, and writes no HARQ image for a ``HARQ_KEEP`` job while combining as
usual. The self-test of ``model_check`` works one block out by hand: BG1,
Zc = 2, K' = 24 (filler 20 to 39), ``NCB`` = 48, rv 2, E = 32 and Qm = 2.
k0 = 24 falls in the filler, so e_0 to e_7 take positions 40 to 47, e_8 to
e_27 take 0 to 19, and a second lap gives e_28 to e_31 positions 40 to 43.
The table of the 32 positions that the bytes carry after the Qm interleave
is written in the test, and each soft byte must equal soft(k) at its
position, computed from the model's own rate recovery and decoder. The
model's position function must give the same table. The same block with
``HARQ_KEEP`` must decode alike and write no HARQ bytes, without
``HARQ_EN`` it must be refused with code 12, and without ``SOFT_EN`` it must
write no soft bytes.

Engine testbench
----------------

``dv/engine`` drives one engine with an input-buffer model and checks hard
bits, pass, CRC remainder, syndrome flag, iterations, fallback, early-decision
iterations, ``DECIDED_SUM`` and the APP write count against the model, and
the cycle of every iteration's first read and last write against the schedule
model. A case can also require a count to be nonzero (the ``expect`` field):
the bound checker's early-decision events (decisions, re-enables, fallbacks,
passes ended by the limit or by a CRC mismatch), result fields, or figures of
the model that the results are checked against: overturned decisions,
re-enables in the pass, how the pass ended, and decided bits carried into a
continued fallback. A directed case whose event no longer happens fails the
suite.

With ``soft_en`` the testbench takes every soft-output chunk, checks that
the chunks follow each other in k order with counts of 1 to 64, zero bytes
past the count and the last flag at ``NCB``, and compares every position
with the model's soft value at the bench's ``LLR_W``. The result must follow
the last chunk. With ready high and one word a column, the readout must take
exactly one cycle a chunk, ceil(Zc / 64) chunks a column. A case can require
values at the saturation bound (``softsat``).

Three abort actions are timed from the model's iteration figures into one
phase of a decode that falls back: the middle of the early-decision pass, the
cycle after its last write, and the first fallback iteration. The testbench
checks the phase from the engine's iteration pulses when it raises the abort.

.. list-table::
   :header-rows: 1

   * - Suites
     - Cover
   * - ``eng_sizes``, ``eng_lanes96``, ``eng_lanes192``
     - all 51 lifting sizes on both base graphs at 384 lanes, and the
       multi-pass layout
   * - ``eng_noisy``, ``eng_harq6``, ``eng_harq7``
     - codewords from py3gpp at several SNRs, random LLRs, a cap of 1,
       convergence in the last iteration, narrow widths
   * - ``eng_corner``
     - filler at Zc = 2, the second-reading case R1, resets in mid-decode,
       aborts, random start state, backpressure
   * - ``eng_ed_sizes``, ``eng_ed_384``, ``eng_ed_lanes96``,
       ``eng_ed_lanes192``, ``eng_ed_harq6``, ``eng_ed_harq7``, ``eng_ed_dev``
     - early decision on both base graphs from Zc = 2 to 384 at 96, 192 and
       384 lanes and ``HARQ_W`` 6 to 8, random ``T0``, ``TD`` and
       ``ED_LIMIT``, termination on and off
   * - ``eng_ed_directed``
     - a wrong decision corrected by re-enable, a CRC mismatch at zero
       syndrome that reloads (``ed_crc_fallback_term0``,
       ``ed_crc_fallback_term1``), a continued fallback with decided bits
       that passes (``ed_limit_fallback``), re-enables in the pass and then a
       continued fallback that uses up the cap (``ed_reenable_then_cap``,
       ``ed_reenable_then_cap_bg2``), a fallback with no iterations left,
       ``MAX_ITER`` = 1, and aborts in the pass, between the pass and the
       fallback (after the limit and after a CRC mismatch) and in the
       fallback
   * - ``eng_soft``, ``eng_soft_lanes192``, ``eng_soft_lanes96``,
       ``eng_soft_llr6``
     - the soft readout: BG1 at full ``NCB`` with ready high (396 cycles at
       Zc = 384), both base graphs with a random ``NCB``, Zc = 2, 15, 104 and
       384, random ready low, an abort, a reset in the hard-bit stream, bits
       still decided after a passing early-decision pass, a fallback, a block
       that fails at its cap, two and four words a column, and ``LLR_W`` = 6
       with values at +-31
   * - ``ed_sample_ci``
     - eight blocks of the early-decision experiment at its operating point
       (``make ed-sample`` runs fifty)
   * - ``macros_eng_lanes96``, ``macros_eng_sizes``
     - the same bench on the ASAP7 macro models

The directed inputs were found with the model at seed 1. With another seed a
case may no longer show its event, and the suite then fails.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Bench
     - Cover
   * - ``dv/common``
     - RAM wrappers (behavioural and on the macro models), FIFO, CRC against
       known answers, and the code-block group divider (``mz_cbg_divide``)
       for every C from 1 to 255 with N of 2, 4, 6 and 8 against groups
       filled one block at a time in the bench, with the done pulse exactly
       five cycles after the start, the result held until the next start,
       and starts in the cycle after a done
   * - ``dv/enc`` (``enc_*``)
     - the encoder against py3gpp code words: every lifting size of both base
       graphs at 96, 192 and 384 lanes, Zc = 2 with filler, C = 1 with CRC16,
       C > 1 with CRC24A, a CRC that starts in an earlier block, preemption,
       aborts, an input read error, a slow rate matcher, random start state,
       and code-block groups (``enc_cbg``): the blocks that CBGTI carries,
       found by the script from TS 38.214 section 5.1.7.1, with E from j, an
       end without a code word at a last block left out (review row DR21),
       groups of two sizes, ``CBG_MAX`` above C, and a queue-0 CBG job that
       preempts a CBG job whose later blocks are left out
   * - ``dv/rmt`` (``rmt_*``)
     - the rate matcher against py3gpp's rate matching: every Qm, rv 0 to 3,
       limited-buffer Ncb with rv 3 wrapping, Zc = 2 with filler, E above Ncb,
       a preempted job's carry, every tail strobe, and jobs that write only
       some of their blocks (``rmt_cbg``), packed with no gap, one of them
       ended by a header without a code word that writes its tail beat, and
       ``CB_PASSED`` the blocks written
   * - ``dv/dma`` (``dma_outstanding``, ``dma_split_error``)
     - the DMA alone against a memory with random latency and ID reordering:
       32 reads and 16 writes outstanding and never more, every beat checked,
       hazard holds against one and two open entries, four write clients with
       the soft output's urgent level high a quarter of the time and at least
       one urgent burst granted ahead of another client. In
       ``dma_split_error`` the bench answers the writes itself: the packer's
       request crosses 4 KB, the rate matcher's one-beat request on the same
       ID is issued between its two bursts, and the first burst gets DECERR.
       Each response must carry the error of its own bursts as the bench
       gave them, so only the packer's has it
   * - ``dv/sor`` (``sor_*``)
     - the soft-output rate matcher with three engines against a reference
       in the bench (bit selection from k0 with filler and laps, the Qm
       interleaver, byte placement): every Qm with rv 0 to 3, limited-buffer
       Ncb with wrap, repetition laps, Zc = 2 with filler, E = 32,768,
       back-to-back blocks from two engines, a queue-0 readout during a
       queue-1 walk, reset in mid-drain with a readout offered in the first
       cycle after it, random blocks, and the walk and drain cycle counts
       with every ready high
   * - ``dv/tbm`` (``tbm_cbg``, ``tbm_cbg_over_counts``, ``tbm_tally_check``)
     - the transport-block manager alone with code-block groups, against the
       C model over DPI-C: 22 directed jobs (no ``CBG_EN``, a first
       transmission, C below N, C = 1, M1 = 0 and M1 > 0, every N, a stored
       context, a read error, a mismatch in each of C, M and ``TBS``, zero
       remainders with the last group carried or stored, aborted jobs with
       and without a context, C of 253, 254 and 255), 60 random jobs and 13
       pairs of jobs at once
   * - ``dv/opk`` (``opk_ctx``, ``opk_soft``)
     - the output packer alone: CBG context writes, rewrites and done pulses
       (``opk_ctx``), and with four stub engines and a stub SOR the CB status
       record of a ``SOFT_EN`` block against its ``done`` pulse, given while
       another engine's block holds OPK and before the soft block's hard bits
       are taken, or after them with the block left pending (``opk_soft``).
       ``opk_soft`` checks the hard-bit beats, the status record and the
       written event of every block against the stub's own values
   * - ``dv/jfe`` (``jfe_check_cbg``)
     - the descriptor check's codes 13 to 16, C' and the partial-mask flag
       against group sizes formed by division in the bench: every ``C`` from
       0 to 255 with every ``CBG_MAX`` value, every ``CBGTI`` for ``C`` up to
       8 and every 17th above, ``EA_COUNT`` at C' and one above, and C' = ``C``
       with the CBG fields ignored when ``CBG_EN`` is clear. Code 5 against
       the segmentation rule worked out in the bench, with ``KP`` - L from 0
       to 72 around L_TB, 4 off a multiple of 8 and at ``KP`` 8448, ``TBS``
       exact and 8 above, for ``C`` 1 to 7 and every 37th above, and blocks
       that spread the CRC over two blocks or fill the last one with it

The TBM bench takes every expected value from the C model. For each job it
gives the model the descriptor, the context that JFE would hand over and the
block results it sends to TBM, and ``mz_job_tally`` works out the grouping,
the context merge, the record and the context to write as ``mz_job_run``
does, without decoding. The bench compares the whole 512-bit record, the
context enable, carried groups and all eight groups of the context with the
model, and the context address with ``CBS_ADDR`` + 64 ceil(C/4). It asks for every scheduled index j and checks that the
answer names the model's r (``mz_dpi_cbg_block_of``), with E and the
soft-output address of j from the model, and the HARQ area, output
position, status record, ``LAST_CB``, K' - L and CRC selects of r from the
interface specification.

The random jobs draw C from 1 to 40, N from 2, 4, 6 and 8 (one in eight
without ``CBG_EN``), Zc from eight lifting sizes (so K' - L varies from 152
to 8,448 bits and both TB CRCs occur), any ``CBGTI`` below M, ``EA_COUNT``,
``EA`` and ``EB``. Their stored contexts hold random terms, counts from zero
to the group size and random words in the groups at M and above, and one in
ten is aborted. Blocks pass with probability 3/4 and give random partial
remainders and iteration counts. In a third of the jobs every block passes,
every stored group is full and the last block's remainder (or the last
stored group's term) is set through the model so that the combined
remainder is zero, which gives OK records. The single jobs send their events
in reverse order. In the pairs, two jobs of different queues get their
contexts in consecutive cycles while terms are being worked, their blocks
alternate, and their completions are taken with random ready. The bench
sends no drop, stop, HARQ error, fallback, aborted block or write error, and
an aborted job requests no block. ``+ROUNDS`` and ``+PAIRS`` set the number
of random jobs and pairs. ``make sim-tbm_cbg`` passed with seeds 1 to 3, and
with ``+ROUNDS=500 +PAIRS=60`` added to its arguments (644 jobs each) with
seeds 4 and 5.

``tbm_cbg_over_counts`` runs the same bench with stored counts above the
group size, up to 255. Its records and contexts match the model, and the
checker's ``a_done_cbg_counts`` holds ``CB_PASSED`` to the sum of the new
context's counts, where jobs without a context keep the bound of ``NUM_CB``
(``a_done_counts``). ``tbm_tally_check`` runs 18 decode jobs built as in the model's checks
(C 10 with every kind of context, a data write error, an abort, soft output
and a job without ``CBG_EN``, then C 7, 3, 1 and 13) through
``mz_dpi_job_run`` and again through the tally, from the CB status records and
the decoded bytes, and requires the same record, context, j order, E and
soft-output offsets. The checker ``mz_tbm_checker`` counts the passed blocks
of every group from the written events and keeps the stored context, and at
completion compares each group of the context to write with that model. Its
cover points ``c_cbg_*`` count the grouping cases, the three kinds of
context and an aborted job waiting for its context.

The SOR bench drives each engine's readout with random gaps and chunk
lengths that never cross a column, and keeps the parameters until some cycles
after ``done``, as an engine does. Its DMA model takes requests and beats with
random ready, and pulses ``wrreq_issued`` a random time after each request.
Every strobed byte is compared with the reference, and a byte written twice or
outside its block's [address, address + E) fails the test, as does a block
with fewer than E bytes. The bench also checks the request fields, that
``done`` comes once for the engine whose request was issued, that no block
outside queue 0 is taken while a queue-0 readout waits, the order of the other
readouts, and that ``urgent`` is high from a queue-0 block's first chunk
offered until its ``done``. ``sor_rate`` checks a walk against E/64 plus
three cycles a lap and one per chunk inside the filler (or the chunks of the
first pass, when more) plus 16, a
drain against one cycle per beat plus 2, and that the second of two blocks
walks while the first drains. Its Zc = 2 block with E = 32,768 is the
review's case of a walk made mostly of laps. The checker ``mz_sor_checker`` carries
the same byte accounting as concurrent assertions and the cover points
``c_qm_1`` to ``c_qm_8``, ``c_repetition_lap``, ``c_wrap_ncb``,
``c_unaligned_start``, ``c_unaligned_end``, ``c_readout_stall``,
``c_both_buffers_busy``, ``c_urgent``, ``c_flush_beat`` and
``c_gather_flush``, and asserts that each chunk reaches the gather stage at
the fill level chosen for its rotation two stages earlier.
``sor_same_arrival`` offers the first chunks of two engines in one cycle
while SOR is idle, after one engine was last served while the other had no
readout. It found that both engines then took the choice, because an engine
that was not waiting when the other arrived kept an entry saying it was
older, and SOR walked the OR of their parameters. Such an engine now falls
behind the one that arrives, so the two entries of a pair never both hold.
``sor_directed``, ``sor_reset_mid``, ``sor_random``, ``sor_rate`` and
``sor_same_arrival`` are in ``make test``, and two more random seeds with
heavier backpressure are in ``make regress``.

Top-level testbench
-------------------

``dv/top`` has a demapper with gaps and backpressure, a memory with random or
fixed latency, reordering between IDs, held write responses and injected
SLVERR, and a host that writes rings and serves interrupts. Bound checkers
hold every AXI, AXI4-Lite and stream handshake, the burst rules and
outstanding limits, per-queue completion order and the interrupt levels. The
unit checkers in ``rtl`` are bound in the same runs.

Every failed assertion of a bound checker is counted, and a bench prints no
``PASS`` line while a count is above zero. Every checker in ``rtl`` and
``dv/common`` adds to ``mz_check_pkg::failures`` (``dv/common/mz_check_pkg.sv``),
which the unit benches, the engine bench and the top-level bench read, and
the top checker and the engine checker report through the bench's own error
count. An assertion that fails in the time step in which the bench decides is
counted after the verdict. Such a failure still fails the test through the
simulator's exit code.

Soft output is checked in two places. The host compares the soft output of
every code block that wrote its CB status record with the model when the
job's completion record is read, also in an aborted job. A block without a
record must leave both its soft bytes and its CB status slot as they were,
and the bench fills every soft area with random bytes before the job is
posted, so that a missing write shows. The memory model enters every block
of a ``SOFT_EN`` job with its E_r bytes and its status slot, and checks the
write beats at the port in AW order:

- a soft byte is strobed by one block only, on the queue's ID;
- when a block's CB status record is written, every one of its E_r soft
  bytes has been strobed, so no record overtakes its data;
- no soft beat of a block follows its record.

These port checks are themselves run by ``soft_map`` (``dv/top/tb_soft_map.sv``),
which feeds made-up beats of two small blocks to the memory model's checker
and requires each case to give its number of failures: a record before its
block's bytes, a byte after its record, a byte on another ID, a beat across
two blocks, and a clean block of a new job at the same place.

The soft area is the only area of a job with ``SOFT_EN`` open to writes,
besides the areas of a decode job, and a ``HARQ_KEEP`` job opens no HARQ
area. After a ``HARQ_KEEP`` job the host compares its HARQ area with the
stored bytes as soon as no write-back to that area is out. Each test reads
the counts that the bench prints at its end: soft blocks compared, blocks
without a record, soft bytes at +-(2^(``LLR_W``-1) - 1), beats and records
checked at the port, and HARQ areas found unchanged.

The encoder monitor (``dv/top/mz_enc_monitor.sv``) sees only the ports, so it
runs on the netlist too. It takes each encode descriptor from the
descriptor-fetch read data and the transport block from the encoder input read
data. From the output write data it rebuilds the bits of d of every code block
(de-interleaving, then walking the circular buffer from k0 past the filler),
takes the bits that the job does not transmit from the model's code word, and
counts the unsatisfied checks over every row of the base graph. The
transmitted bits must also equal the model's, and a repeated bit must agree
with its earlier copy. A block is checked once all its output bytes and the
whole transport block have been seen at the ports. With ``CBG_EN`` the monitor
checks the scheduled blocks alone, in j order, block j starting at the sum of
E over the scheduled blocks before it.

The CBG encode tests were run against the encoder before code-block groups
(commit 42904a5) and against the one that followed it. On the first,
``enc_cbg`` failed on every job that leaves out a group ahead of a carried
one (monitor syndromes, output bytes, ``CB_PASSED`` and writes past
ceil(G/8)), ``enc_cbg_preempt_abort`` on bytes past the output, and the
encode mix on a CBG job's record. On the second, ``enc_cbg_preempt_abort`` and
``enc_random_mix`` passed, the preemption fell between block 0 and block 5 and
the abort stopped after block 0, hitting ``enc_cbg_preempt_at_skip`` and
``enc_cbg_abort_at_skip`` once each. ``enc_cbg`` passed its nine CBG jobs and
failed on codes 13 to 16, which the job front end did not yet check. With the
job front end that checks them, ``enc_cbg`` passed as well, and the three
tests hit every CBG cover point. ``make cover-points`` was not run over all
top tests. At RTL a column probe in
the same file also takes the syndrome of every column that the encoder hands
to the rate matcher, the untransmitted ones included, and records the
code-block headers and job events that ``enc_preempt`` compares.
With the encoder fault of mutant M38 planted in a copy and the column probe
left out, ``enc_graphs`` fails on the monitor alone as well, all 11 code words
with unsatisfied checks. At the ports a word is seen only as far as the job
transmits it: 1 of the 11 code words of ``enc_graphs`` has every bit of d
transmitted.

The ports do not show which blocks the loader had begun when an abort came,
so the encoder checker holds the exact boundary at RTL. Once a queue is
aborted, the loader begins no block of it, every code word handed to the rate
matcher belongs to a block already begun, and the skip that ends an aborted
job carries the index of its first block not begun. ``enc_abort`` shows the
drop at the ports by a block whose input was read before the abort. On a copy
with the encoder of commit d683bd0, which let issued blocks run to their end,
``top_enc_abort`` fails on the bytes of that block and the checker fails
``a_abort_no_begin`` there and 9 times in the encoder bench's ``enc_abort``.
The scheduler keeps the job of every block the loader has not begun, so an
abort kills only its own queue's blocks, and the checker's
``a_preempt_one_block`` counts every block of queues 1 to 7 begun after a
queue-0 job event, whichever job it belongs to.

.. list-table::
   :header-rows: 1

   * - Tests
     - Cover
   * - ``single_cb``, ``multi_cb``, ``qm_all``, ``rv_all``, ``crc_types``,
       ``zc2_filler``, ``repetition``, ``lbrm_rv3``, ``harq_new_data``
     - the normal path, with variants for 1, 3 and 4 engines, 96 and 192
       lanes, widths of 6 and 7
   * - ``mixed_queues``, ``random_mix``, ``cq_full``, ``q0_preempt``,
       ``read_stall``
     - queue order, priority, full rings, the reserved buffer and engine, a
       saturated read channel
   * - ``bad_desc_drain``, ``desc_checks``, ``desc_tiny_tbs``,
       ``desc_ed_limit``, ``unknown_tag``, ``dup_tag``, ``drain_reuse``,
       ``unaligned_cb``
     - every descriptor check at its limits, encode descriptors, drain
       entries and held packets
   * - ``slverr_data``, ``slverr_cbs``, ``slverr_cpl``, ``slverr_harq_wr``,
       ``slverr_harq_rd``
     - error responses as the host sees them
   * - ``wr_err_split``
     - a decode job and then an encode job on one queue of 1 to 7, with
       write responses in 1 to 4 cycles. Each of the encode job's three
       blocks writes 64 beats from one beat past a 4 KB boundary, so its
       request goes out as bursts of 63 beats and 1 beat, and every burst
       into its output is answered DECERR. ``AWREADY`` is held low for 600
       cycles and raised for 20 in turn, so that the packer's and the rate
       matcher's requests wait together. A burst of the decode job must go
       out between the two bursts of one request, and the decode job's
       record must keep its decode status with ``DATA_WR_ERR`` clear while
       the encode job's has status 4 and ``DATA_WR_ERR``
   * - ``harq_hazard_hold``, ``harq_hazard_shift``
     - HARQ reads requested while an overlapping write-back has responses
       due, seen at the ports, for the same area and for an area that
       overlaps part of two
   * - ``abort_ingress``, ``abort_walk``, ``abort_decode``,
       ``abort_walk_seen``, ``abort_decode_seen``, ``stop_idle``,
       ``stop_pending``, ``reset_mid``, ``registers``
     - abort, stop, idle, reset in mid-traffic and the first access after it
   * - ``ed_queues``, ``ed_crc_fallback``, ``ed_limit``, ``ed_abort_pass``,
       ``ed_abort_fallback``, ``ed_random_mix``
     - early-decision jobs on several queues and in the one- and four-engine,
       96- and 192-lane and 6- and 7-bit builds, and an abort in the
       early-decision pass and in the fallback of a BG1 block at Zc = 384
       whose cap is lowered from 16 to 6 iterations
   * - ``ed_reenable_cap``
     - a BG2 Zc = 64 block of AWGN LLRs at -6 dB (the kind the engine case
       ``ed_reenable_then_cap_bg2`` uses, rate matched with Qm = 2 and
       E = 1,848) with ``T0`` = 10, ``TD`` = 0, ``ED_LIMIT`` = 3 and a cap of
       8. The engines' checkers must count re-enables before the fallback,
       and the CB status must show ``FALLBACK``, ``ED_ITER`` = ``ED_LIMIT``,
       ``ITER`` = ``MAX_ITER`` and no pass
   * - ``cbg_retx``
     - a transport block of TBS 15,256 on BG2, segmented into C = 5 blocks
       of K' = 3,080 (Zc = 320) in four groups, sent with Qm = 2 and
       E = 12,800 through AWGN at Es/N0 = -2.2 dB. The first transmission
       must end with some groups failed and the others passed. The bench
       then sends the groups that ``CBG_ACK`` leaves out, at rv 2, and the
       job must end OK after combining, with every group in ``CBG_ACK``,
       ``CB_PASSED`` = C, a zero TB CRC and the whole transport block in
       memory
   * - ``cbg_groupings``
     - first transmissions and retransmissions of C < N, C = 1, M1 = 0 and
       M1 > 0 with N of 2, 4, 6 and 8, one transport block at a time on two
       queues in turn, including the group of the last block carried alone
       and left out
   * - ``cbg_ctx_errors``
     - a context read SLVERR, headers of another ``TBS`` and another C, a
       context write SLVERR, and a hard-bit SLVERR (review row G1) followed
       by a retransmission of the other group that must not report OK, with
       ``CNT_AXI_ERR`` and ``ERR`` read back
   * - ``cbg_dr22``
     - a CBG first transmission, a whole-block retransmission with
       ``CBG_EN`` and every group set, then a CBG retransmission of one group
       (review row G3)
   * - ``cbg_abort``
     - an abort of the queue while a CBG retransmission decodes, then a
       retransmission of that block, with the context written by the aborted
       job compared with the model
   * - ``cbg_soft_keep``
     - ``SOFT_EN`` and ``HARQ_KEEP`` with ``CBG_EN`` (review row G4, the G
       bytes in j order and the bytes around them unchanged), ``NEW_DATA`` as
       the flush of the scheduled blocks, and a queue-0 job posted during a
       CBG job
   * - ``cbg_desc_checks``
     - each of codes 13 to 16 alone and together with code 6, with the
       packets of every refused job drained (review row G5)
   * - ``cbg_c253``
     - C = 253 (BG1, Zc = 3, K' = 64, TBS 10,096) with N = 8. Group 0
       (blocks 0 to 31) is carried with E = 32 and two iterations over a
       context placed at ``CBS_ADDR`` + 4,096, which is 64 ceil(253/4). Group
       1 then reads back the context that the first job wrote and must use
       it. Both contexts and every carried CB status record are compared with
       the model, and the records of blocks 0 to 3 once more after both jobs
   * - ``enc_graphs``, ``enc_qm_rv``, ``enc_small``
     - encode jobs on both base graphs, Zc = 2 with filler, Zc = 384, every
       Qm, rv 0 to 3, limited-buffer Ncb with rv 3 wrapping, CRC16 and
       CRC24A, E above Ncb, in every build
   * - ``enc_preempt``, ``enc_order``, ``enc_slverr_in``,
       ``enc_slverr_out``, ``enc_stop_idle``, ``enc_reset_mid``,
       ``enc_random_mix``, ``enc_loop``
     - queue-0 preemption of an encode job, record order across encode and
       decode jobs, errors, stop, reset, random mixes, and a transport block
       encoded and decoded by the block through a noiseless and a noisy
       channel
   * - ``enc_abort``
     - an abort of a running encode job just after the input read of a
       block that waits behind the one in the encoder, with a job of the
       queue not yet started. No byte of the waiting block or a later one is
       written, the written output has no gap and covers every block whose
       writes had begun, and the record has status 3 and follows the
       responses of the output writes. A queue-0 job then runs, and the
       queue restarts
   * - ``enc_back_to_back``
     - three one-block encode jobs on queue 3, then three on queue 0, posted
       together. Each job's input read comes before the header of the job
       before it, and the encoder checker's ``overlap`` (cover points
       ``c_overlap_low`` and ``c_overlap_zero``) must see blocks of two jobs
       of one slot in the loader at once. The monitor checks every output
       byte
   * - ``enc_cbg``
     - CBG encode jobs with a middle group left out, the last group left out,
       and all groups but the first left out, each with M1 = 0 and M1 > 0,
       every group carried, the two jobs of review row DR21 on queue 1, and
       descriptor codes 13 to 16, with code 13 ahead of code 6 and code 5
       ahead of code 14.
       Most jobs use small blocks outside the segmentation of TS 38.212 (C
       blocks of equal payload), which ``model_dl_check`` also runs through
       py3gpp. Before the doorbell the host fills the output with the
       complement of the model's bytes and the 192 bytes after it with random
       ones, so a byte left unwritten or written past ceil(G/8) fails
   * - ``enc_cbg_preempt_abort``
     - a queue-0 job posted at the first input read of a queue-1 CBG job
       whose blocks 1 to 4 are left out, which must write its output after
       block 0 and ahead of block 5 and complete first, with at most one CBG
       block begun after its job event. Then a queue-2 CBG job with blocks 0
       and 5 scheduled, aborted at block 0's first input read, must end with
       status 3 and leave every byte of block 5 and past the output as
       placed, and must have written block 0, or the case was not reached.
       Its ``ENC CBG`` lines give where the queue-0 output fell and the
       aborted job's reads, writes and headers. The queue then restarts with the two-block job of DR21
   * - ``fetch_err``
     - a descriptor read error, the halted queue, and the restart past the
       failed entry
   * - ``harq_slow_writes``
     - HARQ retransmissions on every queue with write latency of 2,500 to
       3,500 cycles, so that the write-back is held at the outstanding-write
       limit, which must be reached
   * - ``outstanding_limits``, ``outstanding_limits_q1``
     - read latency of 1,500 to 2,500 cycles and write latency of 2,500 to
       3,500 with decode and encode jobs on every queue, and on one
   * - ``ring_base``
     - ring base writes refused while the queue is enabled, and while it is
       busy and halted, taken while it is disabled and idle, and a write at
       each cycle from a completion record's AW to past the fall of ``BUSY``,
       with the job retried for every cycle and both outcomes required
   * - ``reads_max``
     - every read client at its cap of outstanding reads while the other two
       are at theirs, with the read latency set per phase, so that 27 reads
       are outstanding, the sum of the caps
   * - ``cq_tail_halt``
     - a descriptor read error behind a decode job that is still in its
       iterations, then ``CQ_TAIL`` written once with ``ENABLE`` set (must be
       ignored) and once with it cleared (must be taken, before the job's
       record is issued). Both records must land from the written slot on,
       no other slot may change, and the queue must stay halted with code 1
       and its interrupt high until it is enabled again. A job of another
       queue runs beside it
   * - ``cq_tail_flight``
     - the same halt with ``CQ_TAIL`` written between the AW of the live
       job's record and its response, under write responses of 400 cycles.
       The write must be refused with SLVERR and leave ``CQ_TAIL`` at the
       record's slot. ``CQ_HEAD`` is then set so that the ring is full once
       the response lands, and the retry made after ``CQ_TAIL`` moves must be
       taken. The fetch-error record must be written at the written slot and
       ``CQ_TAIL`` must end one past it, with no other slot written
   * - ``sq_head_reuse``, ``sq_head_reuse_e4``
     - three one-block encode jobs posted on a ring of four slots while the
       memory holds ``ARREADY`` low. ``SQ_HEAD`` must still read 0, and the
       host posts two more jobs as soon as ``SQ_HEAD`` shows room, the last
       in slot 0, with ``ARREADY`` rising 20 cycles later. Every job must
       complete once and in order with its own tag and cookie. The host
       reuses a slot only once ``SQ_HEAD`` has passed it, and the top checker
       fails any ``SQ_HEAD`` read that passes an entry whose descriptor beat
       has not come back
   * - ``abort_desc_err``
     - a decode job waiting for its packets, a job refused with code 11
       behind it (its drain entry must be seen first), and an abort. The
       refused job's record must have status 3 and ``DESC_ERR`` 11, as the
       model gives
   * - ``cq_retarget_j2``
     - the procedure of the interface that places a halted queue's later
       records at a new ``CQ_TAIL``, with ``JOBS_PER_QUEUE`` 2. With no
       record out (case A) ``RECORD_OUT`` must read 0 at once and the
       procedure must end in one pass. In case B the fetch-error record is
       out when the procedure starts, and the memory holds its response
       until ``RECORD_OUT`` has been read as 1. The procedure must take it in
       on a second pass and end. Every record must be read once, no other
       slot may change, and ``RECORD_OUT`` must read 1 whenever a record
       burst waits in the memory and 0 once every record has landed
   * - ``desc_crc_spread``
     - decode jobs of BG1 and Zc 4 whose transport-block CRC would reach
       past the last code block (C 3 with TBS 8, C 255 with TBS 4,056) and
       an encode job of the first kind, all refused with code 5 and writing
       nothing, and C 2 with 16 payload bits and TBS 16, whose CRC fills the
       last block. That job must decode from the encode model's bits and
       write bytes 0 and 1 alone
   * - ``ed_abort_switch``
     - a block whose one-iteration early-decision pass fails is aborted
       after the third iteration start seen at the engines, the second of
       its fallback. The record must be a status-3 record with ``FALLBACK``
       0, the block's CB status slot must keep its fill, because a block
       stopped by an abort writes no CB status record, and the queue must run
       its next job after a restart
   * - ``soft_cases``
     - soft output of every Qm, rv 0 to 3 of one HARQ process, limited
       buffers with rv 3 wrapping, a repetition lap, Zc = 2 with filler on
       both base graphs and rv 2 combined onto rv 0, each required among the
       compared blocks
   * - ``soft_decode``
     - a three-block job with EA and EB whose later blocks start inside a
       beat and must write their status before block 0 (its LLRs are cut to
       a sixteenth), early decision with decided bits, a CRC fallback and a
       limit fallback, and a block that fails at its cap
   * - ``soft_keep``
     - a write-back and two ``HARQ_KEEP`` passes back to back, the first
       pass's LLRs arriving before the write-back's last beat. Every line of
       the HARQ area must then have been written once and hold the
       write-back. After the last pass every line must have been written
       twice. A ``HARQ_KEEP`` job without ``HARQ_EN`` must be refused with
       check 12
   * - ``soft_abort``
     - an abort of queue 3 while its block has written its hard bits and
       waits behind a large queue-1 block in the soft path, and while its
       block's soft output is being written, each under a slow write channel
       and followed by a job of the restarted queue. Interrupt service is held
       while the abort is written, and the block's status record must not have
       been written when the register write ends. The aborted block must
       write its soft output and status record in full, the job must complete
       with status 3, and every byte and record is compared. The block
       aborted inside SOR has E = 16,896, more than the DMA's 128 beats of
       write staging. The first version used a block of 1,200 bytes, whose
       whole soft output sat in the staging with its last request issued, so
       its record had been chosen, and rightly completed with status 0,
       before its first soft bytes reached memory
   * - ``soft_traffic``
     - an error response on a soft write (status 4 with ``DATA_WR_ERR`` and
       ``ERR[10]``; a rewrite of the record is allowed, not required), write
       stalls and reordered responses, a queue-0 block whose packet arrives
       while a queue-1 block's soft output is being written, and a reset
       while soft output is being written, with a register access in the
       first cycle after it
   * - ``soft_stall_e4``
     - ten ``SOFT_EN`` decode jobs on two queues in the four-engine build
       (BG1 and BG2, Zc of 8, 15 or 30, C of 1 to 3, Qm of 1, 2 or 8, E of
       200 to 1,100, every other job with early decision), with ``AWREADY``
       and ``WREADY`` each held low in stretches of 30 to 430 cycles. A probe
       at the packer's ports counts SOR's done pulses for an engine whose hard
       bits are still offered, and the test requires one. In our runs of up
       to 16 jobs, with the stall stretches on one channel or both, the hard
       bits were always taken two cycles after they were offered and no such
       pulse was seen, so the test fails and is a known issue
   * - ``perf_latency``, ``perf_latency_ed``, ``perf_throughput``
     - the latency and throughput targets (``make latency``,
       ``make throughput``)
   * - ``perf_latency_soft``, ``perf_latency_ed_soft``,
       ``perf_latency_soft_dr18``, ``perf_throughput_soft``
     - the same targets with ``SOFT_EN``, and the latency case behind a
       queue-3 soft block of E = 32,768 that holds SOR, with ``SOFT_EN`` on
       the queue-0 job and without it
   * - ``perf_throughput_worst``, ``perf_throughput_worst_soft``
     - the throughput target on blocks that do not decode, so that every
       block takes the syndrome sweep, without and with ``SOFT_EN``
       (``make throughput``)

Each random mix, and each of its builds, runs with a seed of its own, so that
the builds draw different jobs. The decode mixes (``random_mix``,
``ed_random_mix``) set ``SOFT_EN`` on half of their jobs and ``HARQ_KEEP`` on
a fifth of their retransmissions, and must compare soft output. The 6- and
7-bit builds must also see a soft byte at the bound. ``single_cb``, which
runs in the one-, three- and four-engine builds, has soft output on its
second job. A wait for completions fails, and ends the
test, after 100,000 cycles without a memory burst, a stream beat or a record.

A test caps the iterations of blocks whose decoding is not its case: the
second queue-1 job of ``q0_preempt``, whose packets follow the held one (2),
the noisy and the unterminated blocks of ``multi_cb`` (6 and 4), and the
first two transmissions of the rv chain in ``rv_all`` (3), which do not
decode within the chain's own cap. Their records and data are compared with
the model like any others. ``enc_loop`` posts its six decode jobs together.
``read_stall`` runs one round in ``make test`` and both rounds in
``top_read_stall_r2`` of ``make regress``. ``random_mix`` runs 12 rounds in
``make test`` and 16 in ``top_random_mix_r16`` (see Test time).

``multi_cb``, ``rv_all`` and ``q0_preempt`` print every CB status record.
We ran ``multi_cb`` and ``rv_all`` before and after their caps were
lowered, and the other shortened tests after the change only. No outcome was
lost:

- ``multi_cb``: the noisy blocks fail at their cap with neither a matching
  CRC nor a zero syndrome, at 6 as they did at 20. The unterminated blocks
  pass at their cap, at 4 as they did at 12. The others terminate after 3 to
  5 iterations, and 4 pairs of status records are written out of order, as
  before. No block of either run has a zero syndrome with a failed CRC.
- ``rv_all``: rv 0 and rv 2 fail at their cap (3, before 10), and rv 3 and
  rv 1 decode after 7 and 5 iterations in both runs.
- ``q0_preempt``: the queue-0 block takes the engine freed while the other
  engine is still in a 20-iteration queue-1 block, which ends 1,063 cycles
  after the queue-0 record. Two blocks of the first queue-1 job pass and two
  fail at that cap. The second job carries the same transmission, so at 20
  iterations it added no other outcome.
- ``ed_abort_pass`` and ``ed_abort_fallback`` require the pass over the
  whole cap, or the single early-decision iteration and the fallback to the
  cap, in their own checks, and both pass at the cap of 6.

``multi_cb`` and ``rv_all`` now check these outcomes, so that a later change
of caps or vectors cannot drop them unseen. ``multi_cb`` requires a block
that fails at its cap, an unterminated block that passes at its cap and a
block that terminates early. ``rv_all`` requires both first transmissions to
fail at the cap and both later ones to decode before it.

The cycle counts and run times of the changed tests are below, each from
``make sim-<name>`` with its end line. The tree before the change is the
parent of the first shortening commit, whose RTL lacks the changes merged
since. The runs shared the machine with others at a load average near 40 on
eight cores, so the run times are a rough guide and the cycle counts are the
measure. The two ``perf_throughput`` runs of the table ran side by side.
``read_stall``, whose body is the same as before, was stopped after
1,683 s in its second round, which began at cycle 55,643, because it could
not finish within its 2,400 s wall-clock limit at that load.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles before
     - Cycles after
     - Run time before (s)
     - Run time after (s)
   * - ``multi_cb``
     - 13,948
     - 8,446
     - 638
     - 353
   * - ``rv_all``
     - 6,697
     - 4,271
     - 364
     - 198
   * - ``enc_loop``
     - 11,494
     - 6,857
     - 386
     - 308
   * - ``ed_abort_fallback``
     - 9,645
     - 7,147
     - 354
     - 228
   * - ``ed_abort_pass``
     - not run
     - 7,147
     - not run
     - 219
   * - ``q0_preempt``
     - not run
     - 15,065
     - not run
     - 585
   * - ``perf_throughput``
     - 29,526
     - 19,799
     - 465
     - 382
   * - ``perf_latency``, ``perf_latency_ed`` (unchanged)
     - not run
     - 4,316 and 4,386
     - not run
     - 222 and 124

Of the mutant rows whose test was shortened, M08 (``rv_all``), M16 and M24
(``multi_cb``) were run again by ``scripts/mutants.py run --ids`` against the
shortened tests, and all three are killed. The other rows of ``multi_cb``
were not run again.

``perf_throughput`` runs two jobs of four blocks in each phase and counts a
block when its CB status is written. Blocks end in pairs, one on each engine.
The figure is taken over the six blocks after the second block's end, and
again over the last four, and the two must agree within 3 %.

``perf_throughput_soft`` runs the same phases with ``SOFT_EN`` on every job,
and every block's soft output must have been compared with the model. With
``SOFT_EN`` a block's CB status record follows its last soft-output write, so
the block is counted at the same point.

``perf_throughput_worst`` and ``perf_throughput_worst_soft`` run the same
phases on the blocks of ``top_tput_nack`` (Es/N0 of -4 dB), which fail in
both transmissions, with the memory always ready at 150 cycles of latency.
The stored buffer of the retransmission is the model's image of the failed
first transmission. Each block runs its six iterations without a passing
last one and takes the syndrome sweep, and the test requires all 16 CB
status records to show the cap with ``PASS`` and ``SYN_ZERO`` clear. Note
that ``perf_throughput`` keeps the memory's random latencies (reads of 8 to
90 cycles) with every ready and valid high, and that the first transmissions
of ``top_tput`` do not decode either, so its rv 0 phase already runs blocks
that take the sweep. ``perf_throughput_worst_soft`` puts both jobs on queue
2, because the soft writes of a queue-0 block are urgent at the DMA and the
rate is lowest without them (``+QUEUE=Q`` puts every job on queue Q). It
misses the target with 1.967 Gb/s for rv 2 onto rv 0 and is listed in
``TOP_KNOWN_FAILS``, so it runs in CI without failing it.

The soft latency tests measure to the completion record's response as
before, which with ``SOFT_EN`` follows the job's last soft-output write. They
print the write beats seen at the port after the last LLR beat (hard bits,
soft output, CB status, record), require the soft output of every block
compared and written ahead of the record, and fail above 6,000 cycles.

``perf_latency_soft_dr18`` first runs the queue-0 latency job (soft) and a
queue-3 soft block of BG1 K = 8,448, E = 32,768 (a second lap of the circular
buffer, 11 iterations) each alone, and takes from each the time from its
first LLR beat to its hard-bit writes. It then submits both, sends the
contender's packet, and sends the queue-0 packet at the offset that puts the
contender's last hard-bit beat 24 cycles ahead of queue 0's first. The case
counts as reached when the contender's hard bits end 1 to 96 cycles before
queue 0's begin and the contender's soft output is still being written when
queue 0's hard bits end. A run that misses is repeated, up to three times,
with the offset moved by the error. The same is then done with ``SOFT_EN``
clear on the queue-0 job. The test fails if either case is never reached or
any queue-0 latency is above 6,000 cycles. The queue-0 packet cannot enter
before the contender's walk has ended, so with 10 iterations the contender's
hard bits ended at least 114 cycles ahead of queue 0's whatever the offset.
With 11 the first run reached the case, 56 cycles ahead with ``SOFT_EN`` and
38 without.

Cover points
~~~~~~~~~~~~

The test plan's cover points are worked out by ``dv/top/mz_top_cover.sv``,
which is bound to the top beside the checkers and sees only its ports. It
decodes every descriptor from the descriptor-fetch read data, finds its queue
and ring slot from the ring registers written on the AXI4-Lite port, and pairs
it with its completion record by queue and ring index. Each point is a
``cover property`` with a counter beside it, and a covergroup crosses the
operation with the queue class (queue 0 or queues 1 to 7), Qm and rv. Every
top test prints one ``COVER <name> <count>`` line per point at its end.

Job points (operation by queue class, every Qm and rv of each operation, both
base graphs, Zc = 2 and 384, limited-buffer Ncb, one or several code blocks,
HARQ combining and new data, early decision) count a job whose record has
status 0 or 1 and an OKAY response. The other points are:

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
   * - ``harq_read_after_write``
     - a HARQ read into a code block's area is issued after the B response of
       every write-back burst into that area that was still due at the
       block's first ingress beat
   * - ``queue0_during_decode``, ``queue0_during_encode``
     - a queue-0 descriptor arrives while a started job of another queue has
       no record yet
   * - ``abort_decode``, ``abort_encode``
     - ``ABORT`` is written while the queue holds a live job of that kind
   * - ``status_*``
     - a record with each status code 0 to 6 is written
   * - ``slverr_*``
     - SLVERR on descriptor fetch, HARQ prefetch, encoder input, decoded
       data, CB status, encoder output, completion record and HARQ
       write-back
   * - ``sq_wrap``, ``cq_wrap``, ``cq_full``
     - entry 0 follows the last entry of a ring, and a record leaves its ring
       full while the queue still holds jobs
   * - ``reads_at_max``, ``writes_at_max``
     - 32 read or 16 write bursts are outstanding
   * - ``irq_raised``, ``irq_cleared``
     - an interrupt line rises or falls
   * - ``enc_cbg_middle_skipped``, ``enc_cbg_last_skipped``,
       ``enc_cbg_first_only``
     - every scheduled block of a CBG encode job passed the encoder monitor,
       and the job leaves out a group with carried groups on both sides, the
       last group, or every group but the first (counted by the encoder
       monitor)
   * - ``enc_cbg_preempt_at_skip``
     - a queue-0 encode job writes its whole output while the output of a
       job of another queue stands at the end of a scheduled block that is
       followed by a block left out
   * - ``enc_cbg_abort_at_skip``
     - a CBG encode job completes with status 3 and its output ends exactly
       at the end of a scheduled block that is followed by a block left out

``make cover-points`` sums the COVER lines of every top test's log and lists
each point with its total and the tests that hit it. It fails when a point is
unhit, or when a log is missing or has no COVER lines, and leaves out the hits
of a test that did not pass. A point left out of the target is listed with
its reason in ``dv/coverage/cover_exclusions.txt`` and is printed with its
hits. ``make top-tests`` runs every top test first. Over 82 top tests, 65 of
the 66 points were hit, in a run made before ``ring_base`` and ``reads_max``
were added. On this tree ``make cover-points`` has not been run over all 88
top tests. The cover-point sum of ``make coverage`` over its 32 top runs hit
all 65 points of the target.

The point not hit, ``reads_at_max``, is excluded, because the read clients
are capped at 4, 13 and 10 read bursts by their own buffers (AXI4 master in
``doc/interface.rst``), so the block never has more than 27 reads
outstanding. The top checker holds each client to its cap and the total to
27 in every top test. ``reads_max`` reaches each cap, and all three at once.
On this tree ``make sim-top_reads_max`` passed with 27 reads outstanding
(4 descriptor, 13 HARQ and 10 encoder input) for 18 cycles and none at 32.
The limit of 32 is reached by the DMA's own bench (``dma_outstanding``). The
caps are shown by simulation, not proved.

The cover statements of SOR's checker (``mz_sor_checker``) are summed
separately, because the simulator reports no count for a ``cover
property``. ``make coverage`` runs the SOR bench's four tests of ``make
test`` on a Verilator coverage build of that bench beside the top runs, and
``scripts/cover_points.py --checker u_sor_checker`` adds up the user points
of that instance in the coverage files of the passing runs, once over the
top runs and once over the SOR runs. The sum fails when a point is not hit by
a top run, unless it stands in ``dv/coverage/sor_bench_only.txt`` with its
reason, and a listed point must then be hit by the SOR bench and not at the
top. It also fails when a run did not pass or left no data, and when a point
of ``SOR_COVER_REQUIRED`` is missing from the data. One point is listed as
hit in the SOR bench alone (``c_zero_ahead``, a queue-0 block taken ahead of
an older waiting readout). It needs a third engine whose readout waits while
SOR holds the blocks of the other two, and the coverage build of the top has
two engines.
``make cover-points`` prints the same sum after the top bench's points, from
the runs of ``make coverage``, which it makes first.

The four SOR runs under Verilator hit every one of the 14 points (for
example ``c_qm_1`` 17 times and ``c_urgent`` 2,351 times over the four). At
the top, a run of ``top_soft_cases`` in the simulator, with a counter of the
same 14 conditions bound beside the checker for that run only, hit each of
them (``c_qm_1``, ``c_qm_6`` and ``c_qm_8`` once, ``c_unaligned_start``
twice, ``c_urgent`` 445 times). Those counts predate ``c_offset_63`` and
``c_zero_ahead``.

The SOR bench's ``directed`` test places two blocks at byte 63 of a beat (one
of them BPSK with an odd E) and requires its urgent case to take a queue-0
block ahead of an older queue-2 readout. On a Verilator coverage build of the
bench, its four runs of ``make test`` passed and hit ``c_offset_63`` twice
(``sor_directed``) and ``c_zero_ahead`` five times (once in ``sor_directed``,
four times in ``sor_random``). At the top, ``soft_offset_63`` decodes a
two-block BPSK job with G = 7,807, so block 1 starts at ``IN_ADDR`` + 3,903,
which is byte 63 of its beat, and compares its 7,807 soft bytes against the
model. It passed in the simulator and on the Verilator coverage build of the
top, where it hit ``c_offset_63`` once. A four-engine top test for
``c_zero_ahead`` has not been written.

On this tree ``make coverage`` passed with the sum: all 14 points were hit
by the 32 top runs, most of them in ``top_soft_cases``, which alone hit
``c_qm_1``, ``c_qm_8``, ``c_repetition_lap`` and ``c_both_buffers_busy``
(``build/coverage/sor_cover_points.txt``). Lines and branches of ``rtl/``
came to 98.7 % (5,049 of 5,114) and 95.2 % (1,893 of 1,988), with the SOR
bench's runs merged in, SOR 99.8 % and 96.6 %, and the top's 65 points were
all hit. With a run left out or a point name added the sum failed as it
should. ``make cover-points`` was not run, because it needs every top test's
log.

Coverage
--------

``vl_eng_corner`` builds the engine testbench with Verilator and runs one
suite on it under ``make test``. ``vl_top_single_cb`` runs ``single_cb`` with
the plusargs of the simulator on the top's coverage build (``make
cov-build-top``), so that CI builds the top testbench under Verilator once.
Its counts go to ``build/verilator/top_single_cb.dat`` and are not merged.
Every helper and test of the top testbench is a method of one class
(``mz_top_tests`` in ``tb_mz_ldpc_top.sv``), so that Verilator builds each as
a function of its own. As module tasks they were inlined at every call, into
one function of about 270,000 lines. A new test file included there must
hold only methods, variables and types, and any module item (a DPI import, a
continuous assignment, a generate loop) goes into the package or the module.

An element of a fixed-size string array must be copied into a variable before
it is passed to a task that waits. Verilator wraps the element in a range
check, a conditional expression whose string temporary then lives across the
wait, and the C++ compiler of the build (GCC 12.4) then frees the inline
buffer of that temporary through a copy of it. The coverage run of
``top_cbg_groupings`` ended on ``free(): invalid size`` that way. A hardware
watchpoint in gdb on the rejected chunk header showed its last write to be
the length of the case name, stored by the string's constructor in the
test's coroutine frame. With the name copied first, the test runs in ``make
coverage`` and hits ``cbg_n6`` twice and ``cbg_n8`` four times. ``make
coverage`` then passed on this tree with 42 top runs, every top point hit
or excluded, 99.1 % of lines and 96.1 % of branches.

The build of the top testbench without coverage (``make vl-top``), measured with ``/usr/bin/time`` on a shared machine under
heavy load, so that the wall times are long:

.. list-table::
   :header-rows: 1

   * - Testbench
     - Wall time
     - Processor time
     - Peak memory of one process
   * - Tests as module tasks
     - not finished after 43.6 minutes
     - over 11 minutes (3.1 in Verilator, 8.3 in the compile unit of the
       test function when it was stopped)
     - 2.2 GB
   * - Tests as class methods
     - 15.0 minutes
     - 8.2 minutes
     - 1.6 GB

``make coverage`` measures line and branch coverage of the default build
(two engines, 384 lanes, 8-bit LLRs) under Verilator. It builds the top,
encoder, rate-matcher, DMA and SOR testbenches once each with line and user
coverage, runs the tests listed below on them, merges the counts of the
passing runs and reports them over ``rtl/``, per unit and in total, in
``build/coverage/summary.txt``. It then sums the top's cover points over the
simulator logs of every top test, as ``make cover-points`` does, into
``build/coverage/cover_points.txt``. A log that ``make test`` has left is
used as it is, and a missing one is made by running its test. The target
fails on a missing tool, a failed build, a failing run that is not listed as
known, under 90 % of lines or of branches, on an exclusion that matches
nothing, on a line it cannot parse, and on a cover point that no top test
hits and that is neither excluded (``dv/coverage/cover_exclusions.txt``, each
with its reason) nor listed as known (``COV_POINTS_KNOWN``).

A Verilator line point is a block of statements and lists its source lines,
and a line counts as reached when a point that lists it was counted. A branch
is one arm of an if, a case item or a conditional expression. Declarations,
instances and plain continuous assignments carry no points and are in neither
count. Bound checkers, functions evaluated only at elaboration and one
unreachable state default are excluded, each with its reason in
``dv/coverage/exclusions.txt``.

The runs are the 32 top tests of ``COV_TOP_TESTS`` in
``dv/coverage/tests.mk``, the encoder suites at 384 lanes, the five
rate-matcher suites, ``dma_outstanding`` and the four SOR tests of ``make
test``. The top tests were chosen so
that together they hit every cover point of the top that any test hits, and
each is among the shorter tests that hit its points. The other top tests, the
engine bench and every test that sets parameters or defines are not run, and
the summary lists each of them. The engine is reached through the top, and
its own coverage build takes about four processor minutes. The 96-lane top
and the macro models are no longer built, so the figures are those of the
default build alone.

The coverage tables, which list every point of every instance, are split
into functions of 2,000 statements. The coverage builds compile the code that
runs every cycle at ``-O1`` and the rest, the tables' set-up included, without
optimization. The other Verilator builds are compiled without optimization.

Without optimization, ``make cov-build-top`` from an empty folder took 704
processor seconds at a load average of about 50 (Verilator 5.052 joins the 245
generated files into two fast and two slow compile units). Its runs then took
5,578 s in all on a loaded machine, 32 to 903 s for a top test. With the
fast units at ``-O1`` the build took 889 processor seconds (865 user, 24
system) and 11 minutes wall, with a peak of 2.2 GB, at a lower load. Run side
by side with the unoptimized build of the same bench, ``top_single_cb`` took
5.0 against 19.1 processor seconds and ``top_harq_new_data`` 17.6 against
75.0, about four times faster. These runs were timed by hand, with
``/usr/bin/time``, not by a make target. ``vl_top_single_cb`` runs on the
same build.

The rate-matcher bench failed every suite under Verilator and passed in the
simulator. Its encoder stand-in cleared the column write enable after each
column and set it again for the next column in the same time step. Verilator
keeps the first of two non-blocking writes to one signal in a time step from
a process that waits on the clock, where the standard keeps the last, so only
the first column of each block reached the code-word buffer. The bench now
writes each signal at most once per time step. The rate matcher's RTL was
not at fault.

In the two-core CI run of commit 907555f, with code-block groups in,
``make coverage`` gave 99.1 % of lines and 96.1 % of branches, all 92 of the
top's points hit over 43 top runs with ``reads_at_max`` excluded, and 15 of
SOR's 16 points at the top, ``c_zero_ahead`` in the SOR bench alone. The
line, branch and cover-point figures below are older, those of ``make
coverage`` in a six-core CI run of commit bf64542 (``taskset -c 2-7 bash
.ci/run`` on a clean clone, beside a two-core run on the other cores), with
SOR in. The build and run times are those of the two-core CI run of commit
1b2a641 (``taskset -c 0,1 bash .ci/run``, on a clean clone), which
passed. There ``make -j2`` ran the coverage builds and runs among the other
tests, while the machine's other six cores ran synthesis, layout, gate-level
and FER runs for the first 26 minutes of the run and were idle after.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - Lines of ``rtl/``, default build
     - 98.7 % (5,048 of 5,115), every unit 93 % or more, SOR 99.4 %
     - 90 %
   * - Branches of ``rtl/``, default build
     - 95.2 % (1,894 of 1,990), every unit 90 % or more, SOR 96.2 %
     - 90 %
   * - Cover points of the top over the 32 top runs
     - 65 of 65 hit, ``reads_at_max`` excluded with its reason
     - every point hit, excluded or known
   * - Coverage build of the top
     - 409 s wall (Verilator's report: 10 s elaboration, 57 s conversion,
       335 s C++ build), 76 processor seconds in Verilator, 959 MB
       allocated by Verilator
     - 24 GB, two cores
   * - Runs
     - 184 s wall for all 46, 2 to 33 s a top test
       (``top_harq_slow_writes`` the longest)
     - none set

The files of the datapath checker, the checker of ``mz_jfe_check`` and the
TBM checker are left out like those of the other checkers. Before they were,
their functions and tracking logic added 25 lines and 2 branches, all hit, to
the counts. The figures per unit, from ``build/coverage/summary.txt``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``crc``
     - 93.3 % (14 of 15)
     - 100.0 % (8 of 8)
   * - ``dct``
     - 95.5 % (214 of 224)
     - 98.5 % (67 of 68)
   * - ``ddp``
     - 100.0 % (103 of 103)
     - 96.4 % (27 of 28)
   * - ``dec``
     - 98.4 % (488 of 496)
     - 93.5 % (200 of 214)
   * - ``dma``
     - 100.0 % (186 of 186)
     - 99.2 % (117 of 118)
   * - ``dsp``
     - 93.3 % (237 of 254)
     - 92.6 % (100 of 108)
   * - ``enc``
     - 99.6 % (695 of 698)
     - 97.8 % (262 of 268)
   * - ``fifo``
     - 100.0 % (47 of 47)
     - 100.0 % (18 of 18)
   * - ``hcb``
     - 100.0 % (181 of 181)
     - 94.7 % (72 of 76)
   * - ``jfe``
     - 98.0 % (490 of 500)
     - 97.6 % (162 of 166)
   * - ``opk``
     - 100.0 % (313 of 313)
     - 96.5 % (83 of 86)
   * - ``ram``
     - 100.0 % (12 of 12)
     - 100.0 % (8 of 8)
   * - ``rmt``
     - 100.0 % (474 of 474)
     - 96.5 % (139 of 144)
   * - ``rrc``
     - 98.1 % (464 of 473)
     - 90.6 % (230 of 254)
   * - ``tbm``
     - 99.5 % (387 of 389)
     - 91.0 % (91 of 100)

The branches of ``rrc`` (90.6 %) and ``tbm`` (91.0 %) are closest to the
target. Eight cover points of the unit checkers were not hit in these runs:
``c_drop`` of the ingress, ``c_staging_full`` of the HARQ combiner,
``c_ncb_above_n`` of the descriptor checks, ``c_cq_refused`` and
``c_fetch_and_beat`` of the job front end, ``c_data_stalled`` of the packer,
``c_walk_restart`` of rate recovery and ``c_cbw_stalled`` of the TBM.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``. Each is also a
check of ``make test`` (``check-formal_<name>``). A harness module per proof
holds the unit at a small size, constrains its inputs with assumptions and
states the properties as immediate assertions. Where k-induction needs it,
helper assertions tie the harness's counters to the unit's own registers.
Reset is held in the first cycle and released after it. Clients follow the
rules of ``doc/interface.rst`` (aligned, nonempty and held requests, an area
that covers the first HARQ request), a slave answers only while a burst is
outstanding, and the front end offers one record per queue at a time. The
same properties are concurrent assertions in the unit checkers and run in the
simulations.

.. list-table::
   :header-rows: 1

   * - Check
     - Unit and size
     - Property
     - Depth
   * - ``formal_fifo_flops``
     - ``mz_fifo``, 4 x 8 bits in flops
     - a freely chosen word leaves after exactly the words ahead of it and
       with its data, the count equals pushes less pops, ready is low only
       when full, a stored word reaches the output within two cycles
     - unbounded (PDR)
   * - ``formal_fifo_ram``
     - ``mz_fifo``, 4 x 1,025 bits behind the RAM, with a RAM model whose
       read data is valid only in the cycle after a read
     - as above, with bit 0 marking the tracked word
     - unbounded (PDR)
   * - ``formal_dma_rd_limit``
     - ``mz_dma_rd``
     - at most 32 read bursts between AR and their last R beat, AR IDs 0 to
       2, read data to one client at a time
     - unbounded (k-induction, 2)
   * - ``formal_dma_rd_requests``
     - ``mz_dma_rd`` with 4 reads outstanding
     - a client gets data only while it has a request open, and only data of
       its own ID
     - unbounded (k-induction, 3)
   * - ``formal_dma_wr_limit``
     - ``mz_dma_wr``
     - at most 16 write bursts between AW and B
     - unbounded (k-induction, 2)
   * - ``formal_dma_wr_responses``
     - ``mz_dma_wr`` with 2 writes outstanding and bursts of 4 beats,
       requests of 1 to 3 beats starting at beat 0, 62 or 63 of the first
       4 KB, IDs 0, 1 and 8
     - a response goes to a client with a request open, and the response of
       a freely chosen tag goes once to the one client that sent it, after
       the request, with the OR of the errors of that request's own bursts
     - 13 cycles
   * - ``formal_dma_wr_reach``
     - as above
     - the response of a three-beat request is reached at step 12
     - cover at step 12
   * - ``formal_dma_hz``
     - ``mz_dma_hz`` with 2 entries and a read splitter that holds on them,
       addresses below 2^63
     - a first request taken while an overlapping area is open issues no
       burst before that area closes
     - unbounded (k-induction, 4)
   * - ``formal_dsp_sch``
     - ``mz_dsp_sch``, 2 engines and 4 buffers
     - one command start per cycle, of a ready buffer not started since its
       claim, every busy engine owns a running buffer that names it, no two
       engines share a buffer, every running buffer has its engine, a claim
       takes a free buffer
     - unbounded (PDR)
   * - ``formal_opk``
     - ``mz_opk``, 2 engines
     - a completion names a queue with a record taken and not yet done, and
       every record write belongs to such a queue. With SOR's ``done`` pulses
       free, before or after a block's hard bits, the CB status record of a
       ``SOFT_EN`` block is requested and its result taken only after a
       ``done`` of its engine given since the engine's last result
     - unbounded (k-induction, 3)
   * - ``formal_hcb_wb``
     - ``mz_hcb_wb`` with its staging FIFO one bit wide
     - at most 64 combined beats are taken without a write request, and the
       staging FIFO holds at most 64
     - unbounded (PDR)
   * - ``formal_harq_order``
     - the block sequence of ``mz_rrc``, ``mz_hcb`` and ``mz_dma_hz`` with 3
       entries
     - when a block's first prefetch request is taken, the write-back of every
       earlier HARQ block without ``HARQ_KEEP`` has an open hazard entry with
       its tag until its last write request is answered
     - unbounded (k-induction, 2)
   * - ``formal_sor_pack``
     - ``mz_sor_pack`` without its data path, blocks of 1 to 192 bytes at
       any offset, random gaps and write ready, up to three blocks in flight
     - each write beat strobes exactly the bytes of the oldest unfinished
       block that fall in it, and a block's beats end with the one holding
       its last byte, so every byte is written once and none outside the
       block
     - unbounded (k-induction, 2)
   * - ``formal_jfe``
     - ``mz_jfe`` with 2 jobs per queue, software writing the global
       registers and queues 0 and 1, decode and encode jobs
     - every record of a queue names the oldest job event of the queue whose
       record was not yet taken, with its job number, tag and cookie, and
       ``CQ_TAIL`` keeps the value the record was formed from until the
       record's response
     - unbounded (k-induction, 2)

   * - ``formal_tbm_cbg_merge``
     - ``mz_tbm_cbg_merge``, M from 1 to 8, any table row, group ends,
       carried and written groups
     - every group below M has exactly one source (the table when carried,
       the stored context otherwise), groups at M and above are zero, an
       aborted job's carried groups are left out of the context, and
       ``CB_PASSED``, ``CBG_ACK``, the remainder and the all-passed flag
       follow from the merged groups
     - unbounded (k-induction, 1, the merge holds no state)

In ``formal_sor_pack`` the harness keeps a shadow of each packer stage (the
block's slot, offset and length and the beat's index), moved by the stage's
own handshake, and helper assertions give each stage's strobes, the carry and
the extra beat from it. Each stage holds the beat that follows the one ahead
of it, and the port's beat count per block matches the oldest stage. The
same byte accounting is the concurrent assertion ``a_strb_exact`` of
``mz_sor_checker``, which runs in the SOR bench over the whole unit.

In ``formal_dma_rd_requests`` helper assertions count each client's open
requests as the last flags set in its flag FIFO plus the requests in its
splitter, and each flag FIFO's entries as the bursts in the AR slice, at the
slave and as last beats in the R FIFO. The newest flag of a client is clear
only while its splitter still holds the request, and a beat in the R FIFO
that is not last has its burst still open or its last beat behind it. The
flag rule and a splitter's nonempty request are also assertions of the DMA
checker (``a_read_last_flag``, ``a_read_pending_nonempty``).

``formal_dma_wr_responses`` is bounded. We tried to close it by induction
with helper assertions that count each client's open requests as the
requests in its splitter, the last bursts of its requests in the burst FIFOs
of all IDs and its response in flight, that count each ID's FIFO entries as
its bursts in the AW slice, at the slave and in the B FIFO, and that hold the
tracked tag in exactly one of these places between its request and its
response. The one-step induction did not end within 15 minutes with yices,
nor in shorter runs with bitwuzla and boolector, and PDR did not end within
15 minutes. With those assertions a bounded run to the planted fault's step
did not end within 15 minutes either, so the harness keeps only the counter
helpers.

The longest path of a request through the unit is worked out from the RTL for
a client and a slave that answer at once. A request taken at step 1, the first
after reset, is in its splitter's pending stage at step 2 and its active stage
at step 3. Its data can be pushed from step 2, when the staging FIFO first
takes data, and a beat counts as staged four steps after its push, so the
third beat is staged at step 8. A request of three beats, in one burst or in
two at the end of a page, issues its last burst at step 8. The AW slice hands
it to the slave at step 9, the slave answers at step 10, the B FIFO holds the
answer at step 11 and the response reaches the client at step 12. A two-beat
request is answered at step 11 and a one-beat request at step 10, which is
where the planted fault fails. The longest path is therefore 12 cycles from
reset, and the proof runs to depth 13, which covers steps 0 to 12. The
harness's slave may answer a burst before its W data, which AXI does not
allow, and the path counts that. The unit's response side does not read the
W engine. A slave that waits for the last W beat answers later, and such a
trace is followed only as far as the depth.

For the error of the tracked response the harness chooses the request's
lines freely and assumes that no other request writes them, so a burst that
starts in them is one of the tracked request's. A flag per burst, kept per ID
in AW order, marks the responses of those bursts, and the tracked response
must carry the OR of their errors. Other requests on the same ID, split or
not, may get errors at any time. The second planted fault keeps the error of
a split request per ID alone, which hands it to whichever request of the ID
finishes next. With this check ``make check-formal_dma_wr_responses`` passed
in 81 s, of which 63 s were processor time, on the shared machine.

``formal_dma_wr_reach`` checks that path on the same harness. It covers the
response of a tracked three-beat request and looks only at step 12, so it
fails if the path grows past the bound. Its planted fault stages a beat one
cycle later. Two cover runs of the harness were made once outside ``make
formal``, with one cover for a request in one burst and one for a request in
two. The run without the skip found neither reachable before step 12 and
reached the two-burst request at step 12. The run for the one-burst request
reached it at step 12.

To fit depth 13 into the time of one proof, the harness is narrowed further
than the bound needed at depth 12:

- At most 2 writes are outstanding. A request of up to three beats has at
  most two bursts, so every fastest path above still fits, and the limit
  still holds back a client while two bursts are open. The limit itself is
  proved at full size by ``formal_dma_wr_limit``.
- A request starts at beat 0, 62 or 63 of its page. With at most three beats
  only a start on the last two beats splits the request, and a start below
  62 gives the same bursts as beat 0 and differs only in the AW address.
- The packer, the rate matcher and the soft output use IDs 0 and 1 only, and
  HARQ write-back ID 8. This keeps one ID shared by several clients and one
  that is not. The burst FIFOs of IDs 2 to 7 are the same RTL as those of 0
  and 1. The soft output's urgent level is free.

With all three, ``make check-formal_dma_wr_responses`` passed in 517 s, of
which 124 s were processor time, and ``make check-formal_dma_wr_reach`` in
244 s with 106 s of processor time, on a machine running about 40 jobs on 8
cores. In the two-core CI run of commit 1b2a641 they took 72 s and 62 s. A
run to depth 14, made once outside ``make formal``, passed in 363 s
with 240 s of processor time, so we keep depth 13 to stay within the time of
one proof. On the same machine a run to depth 13 at 4 writes outstanding and
without the other two restrictions was stopped after 13 minutes, 8 of them
in step 12, and one at 2 writes outstanding alone after 8 minutes, 4 of them
in step 12. Earlier runs to depth 13 at 4 writes outstanding were stopped
after 13 minutes with yices and after 4 minutes with ABC's bmc3. A request taken later, or one that waits for the slave, its data
or another client's burst, is followed only as far as the depth.

Per-queue completion order is proved in the packer and in ``mz_jfe``. In the
front end's proof the descriptor contents and fetch errors are free, a
descriptor beat comes only for a request taken, a unit reports a job done once
and only for a job it was given without a descriptor error, and the packer
answers a record once after taking it. Its planted fault shows only after two
fetches of one queue that follow the four register writes enabling it. The
proof reads its own harness and does not bind the JFE checker, so the
checker's ``CQ_TAIL``, ``CQ_SIZE`` and ``SQ_HEAD`` assertions run in the top
tests only.
A deliberate test bug that takes a ``CQ_TAIL`` write while a record is out,
planted in a copy of ``mz_jfe_regs.v``, fails the ``CQ_TAIL`` property at
step 19 of a run bounded to 32 with ABC's bmc3. That run took 8 minutes on a
loaded machine, so it is not a row of ``formal_faults``, which keeps one fault
for each proof.

In ``formal_hcb_wb`` the combiner flags the first beat of a walk only when
the previous walk has closed, and the DMA side and the keep flag of an opened
block are free.

``formal_harq_order`` checks the order that the hazard snapshot relies on. The
property is stronger than the one needed, because it leaves out the overlap
test, so addresses play no part. The proof script cuts the transposer, the
walk, the packer and the RAMs of rate recovery and of the combiner, so walk
and transposer completion, the chunks and the stored data are free. The block
sequence of ``mz_rrc``, all of ``mz_hcb``'s control and the tracker are the
real RTL. The DMA's requests, read data and write responses are free, with
these assumptions:

- one block, chosen freely by its tag, is tracked, and no other block in the
  trace uses that tag (a tag is the job and code-block number, which no two
  blocks in flight share),
- the tracked block's entry closes only after its last write request has
  been taken, as the write engine closes it on that request's response,
- Ncb is at most 25,344, which is 66 Zc at Zc = 384.

Helper assertions tie the harness to the block state of ``mz_rrc`` and to the
prefetch's first-request flag. The top checker states the same order with
overlap on the running block (``a_harq_write_open_at_read`` in
``mz_ldpc_top_checker``), against the tracker's own entries.

The proof checks an entry's tag and not its range, and that the write engine
closes an entry only on the response of its block's last request is assumed
here and not proved by any of the DMA proofs. Reaching a later block's first
request takes about 12 cycles from reset, and the planted fault already fails
a helper assertion at step 6, where its bounded run stops. A cover run of the same harness, made once outside ``make formal``, reached a
first request checked against an open write-back in 12 steps.

The depth of a k-induction proof is the number of steps that its induction
needs, and its base case covers the same steps from reset. A base case that
short does not reach the planted faults, so those are checked by bounded runs.

``check-formal_faults`` plants one deliberate test bug per proof in a copy of
the RTL (``dv/formal/faults.tsv``) and passes only when each run ends in
FAIL. A PDR proof runs as it is. A k-induction proof runs as a bounded check
with the depth and engine of its row, which must reach the step where the
fault's counterexample fails, so a bounded run that passes leaves the fault
uncaught and fails the check. The steps found are:

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault run
     - Failing step
   * - ``formal_fifo_flops``
     - PDR
     - 3
   * - ``formal_fifo_ram``
     - PDR
     - 8 and 7
   * - ``formal_dma_rd_limit``
     - bounded to 8
     - 6
   * - ``formal_dma_rd_requests``
     - bounded to 9
     - 7
   * - ``formal_dma_wr_limit``
     - bounded to 12
     - 10
   * - ``formal_dma_wr_responses``
     - bounded to 12, and bounded to 13 as it is, two faults
     - 10 and 11
   * - ``formal_dma_wr_reach``
     - cover at step 12
     - not reached
   * - ``formal_dma_hz``
     - bounded to 9
     - 7
   * - ``formal_dsp_sch``
     - PDR
     - 6
   * - ``formal_opk``
     - bounded to 6, and to 8 for the status record of a soft block
       requested without its ``done``
     - 4 and 5
   * - ``formal_hcb_wb``
     - PDR
     - 79
   * - ``formal_harq_order``
     - bounded to 8
     - 6
   * - ``formal_jfe``
     - bounded to 17
     - 15
   * - ``formal_tbm_cbg_merge``
     - k-induction as it is, two faults
     - 0

The two limit proofs catch theirs through the counter invariant, because
breaking the bound itself takes 33 or 17 bursts. ``formal_dma_rd_requests``
catches its fault through the request count helper, and PDR finds the fault of
``formal_hcb_wb`` as a count above 64 after 79 cycles.
The two faults of ``formal_tbm_cbg_merge`` give a group at M or above a
source, and acknowledge such a group. The merge holds no state, so both fail
in the base case at step 0.

Gate-level simulation
---------------------

``make gls`` synthesizes the default top with the script and constraints of
``make synth`` and runs each top test of ``GLS_TESTS`` (``tools/gls.mk``)
against the netlist with the ASAP7 cell models and the behavioural macro
models, without delays. No start value is given, so every register and macro
word starts unknown. The bench in ``dv/gls`` wraps the netlist in a module
with the top's name, so the top-level testbench, its bound port checker and
the encoder monitor run unchanged and every result is still compared with the
model. A checker bound to the wrapper reads the 19 control outputs (the
valids and readies of the AXI master, the AXI4-Lite slave and the LLR stream,
and the eight interrupts) at every falling clock edge after a reset release,
and fails the run on an unknown value. It also fails a run in which no
control output is unknown before the reset, since the registers then did not
start unknown. ``GLS_TESTS`` can be set on the command line, the tests run
side by side under ``make -j``, and ``GLS_PARAMETERS`` builds another
configuration. With ``GLS_SYNTH=build/synth/top`` the tests take the netlist
of ``make build/synth/top/summary.txt``, which the same command builds, instead
of synthesizing the top again. That netlist is refused when an RTL source, a
checker, a file list, the constraints or the synthesis script is newer than its
summary.

The bench defines ``MZ_GLS``, which leaves out the encoder's column probe,
and the unit checkers bind to internal names and are left out too. The list
therefore leaves out the four gap tests that read unit signals and
``enc_preempt``, which compares the probe's code-block headers. The random
mixes and the performance tests are left out for their length.

The encoder monitor is bound to the ports of the wrapper, which are the
netlist's ports, so it checks the code words that leave the netlist.

An earlier netlist was synthesized by ``make synth`` on a clean clone
of commit 1b2a641 (1,430,063 cells, 286,489 of them registers, and 631
macros) and run by ``make -j6 gls GLS_SYNTH=build/synth/top`` on six cores
of a machine whose other two ran a two-core CI run, in 864 s. All 30 tests
pass. Over them the encoder monitor checked 133 code words at the ports, two
of them with every bit of d transmitted, and the reset-exit checker found
every control output known after each reset. The netlist of commit 5ac0a16,
whose RTL, file lists, constraints and synthesis script are the same, had
passed them before with the same counts. An earlier netlist, synthesized
while the engine's file list still named its checkers, differed from this one
only in the names of four registers, and the same 30 tests passed on it. The
first run of ``ed_queues`` there stopped at its first load, because ``make
gls`` had not built the early-decision tests' wrong-CRC vectors. The target
now builds them.

On this tree, with the soft readout and SOR in, ``make gls
GLS_TESTS=single_cb`` synthesized the default top (1,607,778 cells, 327,273
of them registers, and 769 macros) and ``single_cb`` passed on it in 24 s,
with every control output unknown before the reset and known in the 1,558
cycles after it. ``make gls GLS_TESTS=single_cb GLS_PARAMETERS=LANES=96``
passed the same way on the 96-lane build (835,498 cells, 521 macros). The
other tests of the list were not run on this tree. The table lists the 30
tests of ``GLS_TESTS`` as they ran on commit 1b2a641.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Run time (s)
   * - ``single_cb``
     - passes
     - 61
   * - ``multi_cb``
     - passes
     - 191
   * - ``qm_all``
     - passes
     - 72
   * - ``rv_all``
     - passes
     - 106
   * - ``lbrm_rv3``
     - passes
     - 172
   * - ``zc2_filler``
     - passes
     - 55
   * - ``harq_new_data``
     - passes
     - 123
   * - ``crc_types``
     - passes
     - 77
   * - ``mixed_queues``
     - passes
     - 97
   * - ``cq_full``
     - passes
     - 97
   * - ``registers``
     - passes
     - 12
   * - ``bad_desc_drain``
     - passes
     - 39
   * - ``slverr_cpl``
     - passes
     - 84
   * - ``slverr_harq_rd``
     - passes
     - 73
   * - ``fetch_err``
     - passes
     - 111
   * - ``abort_decode``
     - passes
     - 103
   * - ``stop_idle``
     - passes
     - 105
   * - ``reset_mid``
     - passes
     - 114
   * - ``ed_queues``
     - passes
     - 130
   * - ``enc_graphs``
     - passes
     - 72
   * - ``enc_qm_rv``
     - passes
     - 97
   * - ``enc_small``
     - passes
     - 37
   * - ``enc_order``
     - passes
     - 59
   * - ``enc_abort``
     - passes
     - 55
   * - ``enc_slverr_in``
     - passes
     - 40
   * - ``enc_slverr_out``
     - passes
     - 41
   * - ``enc_stop_idle``
     - passes
     - 61
   * - ``enc_reset_mid``
     - passes
     - 64
   * - ``enc_loop``
     - passes
     - 108
   * - ``ring_base``
     - passes
     - 404

Test time
---------

Every simulation and check writes its wall time to ``NAME.time`` and the
processor time of its commands, user and system, to ``NAME.cpu``, beside its
log in ``build/sim`` or ``build/check``. The summary of ``make test`` and
``make regress`` prints both. On a shared machine the wall times follow the
load, so we compare runs by their processor times.

Each top test compiles the top testbench again, because it loads the C model.
The simulator's cache keeps no bench with DPI-C code, and its batch mode,
which runs many plusarg rows on one compile, compiles once for every row when
the rows may call foreign code. Both were tried on a small bench with a DPI-C
function. The compile is cheap, though. ``make sim-top_registers``, which
builds the bench and runs 237 cycles, took 5 processor seconds, against 43
for ``top_harq_hazard_hold`` and 84 for ``top_q0_preempt``, so sharing the
build would save about 4 s a top test, some 450 s over the top tests of CI.

The two-core CI run of commit bdb2607 (``taskset -c 0,1 bash .ci/run`` on a
clean clone, with nothing else on the machine) took 4,527 s, about 3,540 s for
``make -j2 lint test elab coverage`` and about 990 s for ``make mutants``. The
simulator runs on one thread, so there a test's processor time is close to
its wall time. The simulations and checks of the first call took 5,511
processor seconds and its coverage runs 383 s of wall time, and the builds,
lint, elaboration and vectors, which record no processor time, come on top.
The first call is therefore bound by processor time, and a shorter test saves
about half its processor time on two cores. The longest runs of that build are below.

.. list-table::
   :header-rows: 1

   * - Run
     - Processor time (s)
   * - Coverage build of the top (``make cov-build-top``)
     - 435 s of wall time on two threads
   * - ``top_read_stall``
     - 317
   * - ``top_random_mix``
     - 185
   * - ``top_outstanding_limits``
     - 166
   * - ``formal_faults``, ``top_desc_checks``
     - 152 each
   * - ``top_perf_throughput_soft``, ``top_perf_throughput``
     - 139 and 138
   * - ``top_perf_latency_soft_dr18``
     - 123
   * - ``top_ed_random_mix``, ``formal_dma_wr_responses``
     - 107 and 104
   * - ``eng_sizes``, ``eng_ed_sizes``
     - 90 and 83
   * - ``top_q0_preempt``
     - 82

A top test's cost follows the work of its 384-lane engines more than its
cycles. ``top_multi_cb`` ran 8,446 cycles in 61 s and its 96-lane build
22,278 cycles in 23 s.

Schedule
~~~~~~~~

``make -j`` walks the prerequisites of its goals in order and starts each job
when a slot is free. A target whose prerequisite is still being made is passed
over, and it is started only on make's next pass over the goals, after every
other test and coverage run has started. In the run of bdb2607 each mix of the
top had a vector job of its own after the top's vectors, and the early-decision
sample's vectors came after the FER library. These jobs were still running
when make reached their tests, so ``top_random_mix``, ``ed_sample_ci`` and the
eight early-decision mixes started from 3,226 s on, after the last coverage
run. Three changes fix this:

- The top's vector job (``build/vectors/top/done``) also writes the mixes of
  ``make test`` and the codewords with a wrong CRC. It touches their markers
  after its own, so that their rules, which ``make regress`` still uses, find
  them up to date.
- ``make test`` lists the sample's vectors (``TEST_INPUTS``) ahead of the tests.
- ``SLOW_FIRST`` follows the processor times of the run of bdb2607.

With the first call bound by processor time, the order saves little by itself
(the last 14 s of that call ran a single job), but no long test can now start
last. We checked the new rules with ``make -n`` on an empty build folder and
made the vector job once in a build folder of its own, after which ``make
-q`` found the markers of the mixes and of the codewords up to date. Its
files were the same as those that the separate rules had made. The schedule
of a full two-core run was not measured.

Shortened tests and mutant rows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below were changed, and the cycle counts are the measure, because
our runs shared the machine with other work at a load average of 10 to 35 on
eight cores. The processor time after a change is estimated from the run of
bdb2607 in proportion to the cycles. Each changed test was run by ``make
sim-NAME`` and passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Before
     - After
     - How
   * - ``top_read_stall``
     - 104,191 cycles, 317 s
     - 54,665 cycles, about 166 s (207 s measured at load 25)
     - one round in ``make test``, both rounds in ``top_read_stall_r2`` of
       ``make regress``
   * - ``top_random_mix``
     - 43,284 cycles, 185 s
     - 33,491 cycles, about 143 s (178 s measured at load 35)
     - 12 rounds in ``make test``, the 16-round run of the same seed in
       ``top_random_mix_r16`` of ``make regress``
   * - ``top_desc_checks``
     - 48,953 cycles, 152 s
     - 48,199 cycles, about 150 s (177 s measured at load 10)
     - its NCB and E cases first, for M04 and M09 below

The first round of ``read_stall`` posts all 24 descriptors of its bursts and
its four full-size retransmissions, and it reached the same depths as the two
rounds (17 reads outstanding, 4 of descriptor fetches, 13 of HARQ prefetch),
with 26 of its 28 descriptor fetches waiting behind another queue's. Its
second round had drawn other blocks for the same bursts.

The first 12 rounds of ``random_mix`` draw the same jobs as before. They
still compare soft output (20 blocks), keep a ``HARQ_KEEP`` area unchanged
and take the ``cbg_c10_n4`` and ``cbg_c7_n6`` groups through the mix. The
rounds left to ``make regress`` drew ``top_repeat``, ``mix_seed3/job06``,
``top_z208_c2`` and ``top_qm8``, so the mix of ``make test`` no longer shows
a soft repetition lap, which ``soft_cases`` still covers. They also wrapped
a submission queue (``sq_wrap``), which ``desc_checks`` and ``ring_base``
still hit, so ``make cover-points`` reaches the same points.

M47, M50 and M55 ran a short set in which earlier tests passed before the
one that failed. M10 ran the whole of ``read_stall``, and M19 and M54 failed
``top_multi_cb``, which is longer than ``top_single_cb``. Each row now names
one test of ``make test`` that fails on it, the failing test of the set in
the CI log of bdb2607 for M47, M50 and M55, and a shorter test tried here for
the others. M04 and M09 fail only on the NCB and E cases of
``desc_checks``, which came late in it and now open it. ``python3
scripts/mutants.py run --ids`` killed each row with its test, M04, M09 and
M47 after the change of ``desc_checks``. The new row times are those runs on
the loaded machine. M19 and M54 were also run with their old tests minutes
later, and took 103 s and 108 s against
44 s and 29 s with the new ones. Both runs of that pair remade the top's
vectors in the copy, because the committed sources were newer than the
vectors in ``build``. In copies with the vectors up to date,
``top_single_cb`` failed on M19 after 34 s and on M54 after 10 s.

.. list-table::
   :header-rows: 1

   * - Row
     - Old test, row time in CI
     - New test, row time here
     - Failure
   * - M04
     - ``top_desc_checks``, 70 s
     - ``top_desc_checks``, 30 s
     - code 10 of the descriptor-check checker (NCB 11,617 for BG1)
   * - M09
     - ``top_desc_checks``, 62 s
     - ``top_desc_checks``, 41 s
     - code 6 of the descriptor-check checker (EA 6 with QM 6)
   * - M10
     - ``top_read_stall``, 229 s
     - ``top_reads_max``, 7 s
     - ``a_rdreq_held`` of the job front end's checker
   * - M47
     - ``mut-top``, 192 s
     - ``top_desc_checks``, 36 s
     - not kept, because a row's log holds only the end of the test's log
   * - M50
     - ``mut-top``, 210 s
     - ``top_slverr_cpl``, 82 s
     - not kept
   * - M55
     - ``mut-dl``, 104 s
     - ``top_enc_cbg``, 7 s
     - not kept
   * - M19
     - ``top_multi_cb``, 90 s
     - ``top_single_cb``, 44 s
     - the first job does not complete in 100,000 cycles
   * - M54
     - ``mut-top``, 46 s
     - ``top_single_cb``, 29 s
     - ``a_known_beat`` of the CRC checker

The eight rows took 1,003 s in CI and 276 s here. With the rows run two at
a time, ``make mutants`` should take about 630 s instead of 990 s, because
the other rows are unchanged and their times add up to 922 s.

Estimate
~~~~~~~~

From the run of bdb2607, the shortened tests save about 190 processor
seconds, about 95 s of the first call, and the mutant rows about 360 s.
We therefore expected about 4,080 s (68 minutes) for ``.ci/run`` on two
cores, against 4,527 s before. The two-core run of commit 907555f, with the
CBG tests of ``top_cbg_ctx_rules``, ``top_cbg_abort_late``, the longer
``top_cbg_retx``, the TBM bench and the divider's bench added, took 4,268 s:
about 3,840 s for the first make call and about 420 s for ``make mutants``. The runs with the most processor
time left are cases of their own (the outstanding limits on all eight queues,
the descriptor checks, the throughput and latency figures, the lifting sizes
of the engine), and ``make latency`` and ``make throughput`` report figures
that a shorter run would change.

``top_soft_cases`` took 71 and 76 processor seconds on this tree and 64 and 61
on the tree before RRC and SOR shared ``mz_lane_buf``, in two pairs of runs of
the simulator one after the other, with the same 13,471 cycles. The change of
module may therefore cost the top tests some processor time in the simulator,
but two pairs on a loaded machine do not settle it.

``make regress`` holds the runs that repeat a case of ``make test`` with
another seed or more rounds. The early-decision mixes of the builds other
than the default stay in CI, because with code-block groups they are the only runs that take
CBG jobs through those builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Why it is outside CI
   * - ``top_random_mix_s2``
     - a second seed of the default build's decode mix, with 24 rounds
   * - ``top_random_mix_r16``
     - the default build's decode mix with the seed of ``make test`` and 16
       rounds, as ``make test`` ran it before
   * - ``top_read_stall_r2``
     - ``read_stall`` with a second round of newly drawn blocks
   * - ``sor_random_s2``, ``sor_random_s3``
     - further seeds of ``sor_random`` with heavier backpressure

Measurements outside CI
-----------------------

``make accuracy`` compares the model's FER with a floating-point sum-product
decoder in NumPy (``dv/fer``). ``make ed`` runs the early-decision experiment
on the model, and ``make ed-sample`` takes fifty of its blocks through the
engine.

Mutants
-------

``dv/mutants.tsv`` holds one-line faults drawn by ``scripts/mutants.py draw``
(lines picked with shuf, half in control logic, operators from a fixed list):
thirty across the uplink units and the engine, then ten in the encoder and
rate matcher once their tests passed, then four in SOR (M41 to M44) once its
bench passed. SOR holds about 9 % of the units' lines, which gives it under
three rows of thirty, and it takes the four that a unit needs at least. Its
walk and its top (``mz_sor_walk``, ``mz_sor``) are drawn as control and its
transposer, packer and buffer wrapper as data, two rows each, and its rows
run the SOR bench's short set (``mut-sor``). M41 followed its line into the
rotator ``mz_run_rot`` that the walk now shares with RRC's transposer, so the
planted fault also reaches RRC in a full build. M33 left the table when the
retiming of the rate matcher's walk rewrote its line, and new rows are
numbered after the highest in the table. M45 was written by hand rather than
drawn. It makes the group at index C mod M one block longer in the descriptor
check's C', and ``jfe_check_cbg`` must fail on it. Ten more rows (M46 to
M55) were then drawn from the units that code-block groups changed (the job
front end, the dispatcher, the transport-block manager, the output packer,
the encoder and the rate matcher), five as control and five as data, and
``mut-dl`` gained ``top_enc_cbg``. Seven were killed by their sets. M48
survived ``mut-top``, which posts no ``HARQ_KEEP`` job, and is killed by
``top_soft_keep``. M46 is waived and M49 stands in ``MUTANT_KNOWN``, for the
reasons in their notes and in the README. M55 left the table when the
group divider of JFE, TBM and the encoder became one module
(``mz_cbg_divide``) and its line went with the encoder's own divider. M56 and
M57 were then drawn from that module, as control (unit ``cbg``), and its
bench (``sim-mz_cbg_divide``) kills both. All rows are deliberate test bugs,
planted only in copies of the committed tree by ``make mutants``. A row names
the make target that must fail on it, the cheapest test of ``make test`` found
to kill it where one is known, otherwise a short set that stops at its first
failure. A
copy that does not compile is a build error, never a kill, and a run stopped
by the wall-clock limit is no kill either. A mutant's simulations end at
their first error (``make FIRST_ERROR=1``), because one error decides a kill,
and a failed test stops the row's set. ``make test`` runs every test to its
end and counts every error.

Rows that survived their tests are proved equal to the product by eqy and
are marked ``eqy``. The proof runs on the module that holds the line, or on
the top that the row's harness in ``dv/mutants`` names, and the modules below
it are black boxes unless the harness flattens them in. eqy cuts both copies
at the nets that they share by name, with the bits of a net kept together, and
proves each part by induction over one step. A part that this leaves
undecided is proved by PDR (ABC's ``pdr`` engine under eqy's ``sby``
strategy). A gold register starts unknown, and an unknown gold value is
compared with nothing, so every register is compared from its reset on. A
part shown unequal, a part that neither strategy decides and a run that ends
in an error all fail the row.

A harness widens the parts and qualifies outputs:

- ``nomatch`` leaves nets out of the cut. A register whose reset value
  differs is then proved in one part with the state machine that decides when
  it is read, and PDR finds the invariant that ties them.
- ``valid`` compares output fields only while their valid is high. The proof
  then runs on a wrapper that leaves each field unknown in the product while
  its valid is low, and compares the valid through its complement, so that no
  cut falls on the valid itself.
- ``fails`` names faults that the proof must find. ``python3
  scripts/mutants.py harness ID`` runs them, and then the row itself.

The copies are read without merging equal cells. Merged, a state comparison
that the state machine shares with the pin of a black box takes the cut at
that pin into the state machine, and M01 failed on it. M27's harness asks for
the merged reading with memories kept whole, and for a part per bit, because
its wide gather nets then take seconds where they took minutes. By default
the bits of a net share one part, which cut ``mz_opk`` from 3,352 parts to
about 220.

.. list-table::
   :header-rows: 1

   * - Row
     - Module proved
     - Harness
     - Run time
   * - M01
     - ``mz_dct``
     - result fields under ``mz_dct_res_valid_o``; the result flag, the
       state, the result handshake and the nets named by synthesis left out
       of the cut
     - 63 s
   * - M02
     - ``mz_tbm_gfmul``
     - none
     - 15 s
   * - M12
     - ``mz_jfe``
     - none
     - 113 s
   * - M17
     - ``mz_opk``
     - ``mz_opk_cbw_aborted_o`` under ``mz_opk_cbw_valid_o``; the field,
       the block state and the event's handshake left out of the cut
     - 147 s
   * - M22
     - ``mz_opk``
     - the chosen engine's nets and ``best_key`` left out of the cut
     - 131 s
   * - M27
     - ``mz_dec_hbpack``
     - a part per bit, equal cells merged and memories kept whole
     - 152 s
   * - M39
     - ``mz_enc_jobs``
     - none
     - 53 s
   * - M26, M30, M40
     - ``mz_hcb_wb``, ``mz_hcb_wb``, ``mz_enc_rd``
     - none
     - 15 s, 15 s, 2 s
   * - M43
     - ``mz_sor_pack``
     - none
     - 34 s

M15 is waived, the only waived row. Its fault is the reset value of the edge
queue's read pointer, which every start clears before the queue can pop. With
the units below the decoder control as black boxes, eqy cuts the pop at their
pins and at the read enable port, which is the same net, and PDR then finds
pops of an empty queue that cannot happen. The harness therefore flattens
every unit below the control in and compares the read enable through its
complement. The parts that had failed (the read port's rotation outputs) are
then proved by PDR in about two minutes each, but the run decided 338 of its
714 parts in 17 minutes on one core, and none unequal, far past CI's time. ``python3
scripts/mutants.py equiv M15`` runs it outside CI.

M49 survives and stands in ``MUTANT_KNOWN``. Its fault sets the interleave
stage's valid in reset, so the chunk read from the transposer banks at reset
reaches the packer at the second clock edge. Setup clears the packer before
a block streams, and in ``mz_rmt`` no block can reach setup that early,
because the transposer's full flags are reset. ``mz_rmt_out`` alone is not
equal, because there a block may be offered at the first edge. The harness
therefore runs the proof on ``mz_rmt`` with ``mz_rmt_out`` flattened in, and
it keeps the read, interleave and pack stages in one part with the output's
state, the nets worked out from it and the full flags. The beat FIFO and the RAM wrapper
are flattened in as well, with memories kept whole, because the stale beat
sits on the FIFO's write data while nothing is pushed. As a black box the
FIFO would have that pin compared in every cycle, and there the copy differs
from the product.

``python3 scripts/mutants.py equiv M49`` proved 61 of the run's 321
parts and found none unequal. PDR then held the part of the FIFO's write
data, which contains the packer, the interleave stage and both copies of
every bit of them, for 35 minutes without a result, and the run was
stopped. The parts of the two carry slots take the packer's beat too and were
not reached. A bounded check of the write-data part, run with sby from its
partition, found no difference in its first seven steps, after an earlier
harness that cut the finish and chunk-count nets had failed it at step 2.
The harness's two planted faults were not run. The row keeps ``mut-dl`` as
its test and stays a known surviving row.

The lines of M02 and M27 do not reach the logic of the default build. M02
changes the start value of a function that is evaluated at elaboration and
returns the same rows in both copies, and M27 sits in a generate branch that
is built only below 384 lanes. M27 is therefore proved at 384 lanes only, and
at 96 or 192 lanes, where its branch is built, it is not checked. That the
consumers of the fields of M01 and M17 sample them only under their valid was
read in the RTL, not proved.

The first-error stop was timed on the planted copies of three killed rows,
with the row's make target run twice side by side on cores 4 and 5, once with
``FIRST_ERROR=1`` and once without. Both runs of each row failed and printed
no ``PASS`` line. Where the kill comes from the testbench's cycle watchdog,
the first error is the watchdog itself, so the stop gains nothing. Both runs
of M04 stopped at the same cycle (142,484), so the 60 % between their
processor times is the noise of the machine's load, and the figures of this
section carry noise of that size.

.. list-table::
   :header-rows: 1

   * - Row and test
     - Errors without the stop
     - Processor time without the stop
     - Processor time with the stop
   * - M03, ``top_multi_cb``
     - 2 (watchdog)
     - 104 s
     - 104 s
   * - M04, ``top_desc_checks``
     - 2 (watchdog)
     - 189 s
     - 305 s
   * - M31, ``top_enc_graphs``
     - 86
     - 26 s
     - 16 s

The other 25 killed rows were not run again with the stop. A run that ends
at its first error still exits with an error, so a killed row stays killed.

Mutant run time
~~~~~~~~~~~~~~~

``make mutants JOBS=3`` ran once on the merged tree, bound to cores 2 to 7 of
the shared machine at a load average of 35 to 57. It killed all 28 simulated
rows and proved all 11 rows then marked ``eqy`` or ``seq``, in 4,045 s of wall time and
3,215 s of processor time. The row times, each the wall time of one row from
the copy's compile check to its verdict, add up to 12,032 s. The watchdog
kills are the longest rows: M04 (``top_desc_checks``) took 2,742 s, M10
(``top_read_stall``) 1,602 s and M07 (``top_multi_cb``) 1,322 s. The vectors
and the DPI-C library were not yet in ``build`` when the run started, so each
row up to M20 made its own in its copy. The later rows found them in ``build``,
as in CI, where ``make test`` runs first. From the fifth simulated row on, up
to two other simulations ran beside it on the same cores.

Each row whose test took more than about 30 s was then planted in a copy with
the functions of ``scripts/mutants.py`` and run against shorter tests of
``make test``, cheapest first, with ``FIRST_ERROR=1``. Each of these tests
passed on the product in a CI run of the same commit. A test counted when it
failed on a check or on the bench's watchdog. Where it also beat the old test in a run of ``python3
scripts/mutants.py run --ids`` on the same rows, once with the old tests and
once with the new ones, at a load average of 25 to 35, the row now names it.

.. list-table::
   :header-rows: 1

   * - Row
     - Old test, row time
     - New test, row time
     - First failure
   * - M03
     - ``top_multi_cb``, 141 s
     - ``rmt_small``, 5 s
     - the bench's watchdog, no job done
   * - M05
     - ``top_multi_cb``, 254 s
     - ``top_single_cb``, 74 s
     - a register poll of the second job times out
   * - M06
     - ``top_multi_cb``, 27 s
     - ``top_desc_tiny_tbs``, 16 s
     - the job's record differs from the model's
   * - M07
     - ``top_multi_cb``, 296 s
     - ``top_single_cb``, 67 s
     - the first job does not complete in 100,000 cycles
   * - M08
     - ``top_rv_all``, 17 s
     - ``dma_outstanding``, 13 s
     - a read overlaps an open write entry
   * - M11
     - ``top_multi_cb``, 16 s
     - ``top_registers``, 9 s
     - ``a_quiet_in_reset`` of the job front end's checker
   * - M13
     - ``top_multi_cb``, 104 s
     - ``top_desc_tiny_tbs``, 31 s
     - the job's record differs from the model's
   * - M20
     - ``top_multi_cb``, 26 s
     - ``top_desc_tiny_tbs``, 12 s
     - ``a_known_enable`` of a RAM checker
   * - M24
     - ``top_multi_cb``, 102 s
     - ``top_desc_tiny_tbs``, 29 s
     - a write outside every buffer
   * - M25
     - ``top_multi_cb``, 176 s
     - ``top_registers``, 45 s
     - a register poll times out
   * - M31
     - ``top_enc_graphs``, 25 s
     - ``rmt_qm``, 9 s
     - output bytes differ from the model's
   * - M32
     - ``top_enc_graphs``, 122 s
     - ``rmt_small``, 7 s
     - the bench's watchdog, no job done
   * - M35
     - ``top_enc_graphs``, 46 s
     - ``rmt_qm``, 7 s
     - output bytes differ from the model's

Measured this way, the thirteen rows took 1,352 s with their old tests and
324 s with the new ones. In the full run above, at the higher load, the same
rows took 4,382 s of the 12,032 s. With the new table and the checker of
``mz_jfe_check``, ``make mutants`` took 12 minutes in the two-core CI run of
commit 7149420 (``JOBS=2``) and 6 minutes in the six-core one (``JOBS=6``),
with M10 (333 s), M04 (174 s), M19 (114 s) and M09 (106 s) the longest rows
of the two-core run, on a machine shared with other work. In the two-core CI
run of commit 1b2a641, with the machine's other six cores idle by then, it
took 353 s, with M10 (155 s), M04 (70 s), M19 (61 s) and
M07 (55 s) the longest rows. The
pairs of figures were taken minutes apart on a shared machine, and a row of a
few seconds carries noise of its own size.

Cheaper tests that kill M14, M16 and M18 were found (``top_desc_tiny_tbs``
and ``top_single_cb``), but they were no faster than ``top_multi_cb`` in the
same pair of runs, so those rows keep it. M19 fails ``top_desc_tiny_tbs``
only at the bench's wait limit, later than ``top_multi_cb``, and now names
``top_single_cb`` (see Test time). No shorter test
was found for M04 and M09, whose checks only ``top_desc_checks`` reaches
(NCB above N for base graph 1, and E equal to QM), and those cases now open
that test (see Test time). M04 was killed only by
the watchdog until a checker of ``mz_jfe_check`` was added, which works out
codes 3, 6 and 10 again from the descriptor and compares them with the unit's
result. On a planted copy ``top_desc_checks`` with ``FIRST_ERROR=1`` then
stopped at that checker's code-10 assertion (NCB 11,617 against N = 11,616 for
Zc = 176) after 145 s of wall time and 203 s of processor time, on the same
shared machine. M34, M36 and M38
also fail ``rmt_small`` or ``enc_basic``, but their rows took under 40 s and
were not measured again, so they keep ``top_enc_graphs``.

After the move to eqy and the draw of SOR's rows, the proved rows and SOR's
killed rows were run by ``python3 scripts/mutants.py run --ids`` and
``equiv``, with one other proof or simulation beside each on the shared
machine at a load average of 5 to 19. The run times of the table above are
the wall times of those runs. They add up to 734 s of one core, about 370 s
of CI's two, against 353 s for all of ``make mutants`` on two cores at release
1.0, whose sequential miters took 30 s to 70 s each. ``make mutants JOBS=2``
was not run in full after the change, because its simulated rows other than
SOR's are unchanged, so the new total of ``make mutants`` is not measured.
SOR's three killed rows each failed ``sor_directed`` within 7 s. After the
move, ``python3 scripts/mutants.py harness`` was run for M01 and M17, the two
rows whose fields are compared under their valid. Each of their two planted
faults was found unequal and each row was proved. The harnesses of the other
rows were not run after the move.
