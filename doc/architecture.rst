Microarchitecture
=================

The block is one clock domain. Jobs enter through the job front end (JFE),
uplink LLRs through the dispatcher (DSP), and every memory transfer goes
through one DMA unit. Decode work flows per code block: DSP matches an
ingress packet to its job, rate recovery (RRC) and the HARQ combiner (HCB)
turn it into decoder input in a pool buffer, DSP starts it on a free decoder
engine, and the output packer (OPK) writes the hard bits and the CB status
record. The transport-block manager (TBM) keeps per-job bookkeeping and tells
JFE when a job is complete. JFE writes completion records in descriptor order
through OPK. Encode jobs go from JFE to the encoder (ENC), which reads the
transport block, attaches the CRCs and encodes one code block at a time, and
the rate matcher (RMT) selects, interleaves and writes the bits and tells JFE
when the job is complete. A decode job with ``SOFT_EN`` also sends every
engine's extrinsic LLRs, in circular-buffer order, to the soft-output rate
matcher (SOR), which selects and interleaves them back into ingress order and
writes them next to the job's other data.

.. code-block:: text

                 AXI4-Lite                              irq[7:0]
                     |                                      ^
          +----------v--------------------------------------+-----+
          | JFE  registers, rings, fetch, checks, completion order |
          +--+--------------------+------------------------+-------+
             | job events         | job events             ^ job done
       +-----v------+      +------v------+  CB params  +---+---+
  AXIS | DSP        |<---->| TBM         |------------>| OPK   |
  ---->| tag match, |      | CB params,  |<------------|       |
       | drain,     |      | TB CRC      | CB written  +---+---+
       | pool       |      +-------------+                 ^
       +--+------+--+                                      | hard bits,
          |      ^ input buffers                           | results
       +--v--+ +-+---+     +-----------------+             |
       | RRC |-| HCB |     | engine 0..E-1   |-------------+
       +-----+ +--+--+     | DCT + DDP       |
                  |        +-----------------+   encode jobs from JFE
                  |                  +-----+ code  +-----+   job done to JFE
                  |                  | ENC |------>| RMT |
                  |                  +--+--+ words +--+--+
       +----------v---------------------v-------------v-------+
       | DMA  read and write engines, IDs, hazard tracker      |
       +-------------------------+-----------------------------+
                                 | AXI4 512b

Units and files
---------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Files
   * - Shared
     - ``mz_ram_sp``, ``mz_ram_1r1w``, ``mz_fifo``, ``mz_crc``, ``mz_lane_buf``, ``mz_run_rot``,
       ``mz_cbg_divide``
     - ``rtl/common``
   * - Decoder engine
     - ``mz_dec_engine`` (``mz_dct`` + ``mz_ddp``)
     - ``rtl/dec``
   * - Job front end
     - ``mz_jfe``
     - ``rtl/ul/mz_jfe*.v``
   * - Transport-block manager
     - ``mz_tbm``
     - ``rtl/ul/mz_tbm*.v``
   * - Output packer
     - ``mz_opk``
     - ``rtl/ul/mz_opk*.v``
   * - Dispatcher and input buffer pool
     - ``mz_dsp``
     - ``rtl/ul/mz_dsp*.v``
   * - Rate recovery
     - ``mz_rrc``
     - ``rtl/ul/mz_rrc*.v``
   * - HARQ combiner
     - ``mz_hcb``
     - ``rtl/ul/mz_hcb*.v``
   * - DMA
     - ``mz_dma``
     - ``rtl/ul/mz_dma*.v``
   * - Encoder
     - ``mz_enc``
     - ``rtl/dl/mz_enc*.v``
   * - Rate matcher
     - ``mz_rmt``
     - ``rtl/dl/mz_rmt*.v``
   * - Soft-output rate matcher
     - ``mz_sor``
     - ``rtl/ul/mz_sor*.v``
   * - Top level
     - ``mz_ldpc_top``
     - ``rtl/top``

The grouping of code blocks is computed in one place, ``mz_cbg_divide``, which
JFE, TBM and ENC each instantiate. A start pulse takes C and N, and five
cycles later a done pulse gives M = min(N, C), K2 = floor(C/M) and
M1 = C mod M, which hold until the next start. It divides by restoring steps,
two quotient bits a cycle over the four cycles after the start, so a cycle
holds two 5-bit compare-and-subtract steps in series. Each unit keeps its own
use of the result:

- JFE sums the sizes of the carried groups into C'.
- TBM walks the group boundaries by adds.
- ENC follows each slot's group, index in the group and j.

The divider's bench (``mz_cbg_divide``) compares every C from 1 to 255 with
N of 2, 4, 6 and 8 against groups filled one block at a time, and its bound
checker asserts the five-cycle latency and C = M K2 + M1 with M1 below M.

Decoder engine
--------------

The engine decodes one code block at a time from its input buffer, with
exact layered semantics, so results do not depend on stalls. Its ports are in
the table at the end of this document.

The control unit ``mz_dct`` holds the command, the edge generator, the
scoreboard, the read and write issue and the state machine. Its submodule
``mz_dct_ed`` decides each iteration: it tracks the parity evaluations and
changed hard bits, counts iterations, runs the early-decision pass with its
threshold, limit and fallback, computes the CRC of every readout and keeps
the result counters. The datapath ``mz_ddp`` holds the memories, the shifter,
the check processors and the hard-bit packer.

Schedule
~~~~~~~~

The engine follows a cycle model that the table generator
(``dv/py/mz_schedule.py``), the reference model and the engine testbench all
share. The testbench checks every iteration's cycle count against it.

* One word is read per cycle in phase 1 and one written per cycle in phase 2.
  A decode is a sequence of sub-layers u: for each iteration, each decoded
  layer in order, and sub-layers p = 0 to P - 1. Sub-layer u has n_u reads
  (the row degree) in the layer's read order and n_u writes in its write
  order.
* Reads issue in order. Read k of sub-layer u issues at
  R_u[k] = max(R_u[k-1] + 1, ready(word)), and the first read at
  max(R_(u-1)[last] + 1, ready(word), qfree_u). A word is pending from the
  issue of its read to the issue of its write, and ready(word) is the cycle
  after that write issue.
* W_u[0] = max(R_u[last] + DEPTH, W_(u-1)[last] + 1) and W_u[k] = W_u[0] + k,
  with DEPTH = 6.
* The Q store has three banks and sub-layer u uses bank u mod 3, so
  qfree_u = W_(u-3)[last] + 1.
* With termination or early decision on, the first read of an iteration
  issues no earlier than the previous iteration's last write plus
  DRAIN_GAP = 2, because the pass decision must be known first.
* S_i is the first read issue of iteration i. An iteration's cycle count is
  S_(i+1) - S_i, and for the last one its last write issue + 1 - S_i.

The constants are ``MZ_DEC_DEPTH``, ``MZ_DEC_DRAIN_GAP`` and
``MZ_DEC_Q_BANKS`` in ``mz_defs.vh``.

The engine, the reference model and the testbench use the read and write
orders of the base-graph table (``MZ_BGn_RD_ORDER`` and ``MZ_BGn_WR_ORDER``,
made by the table generator), which read the columns shared with the previous
layer late and write those shared with the next layer early. When a
sub-layer's first write is the edge it read last and its writes start at the
read-to-write depth, the Q entry is taken from a bypass register, because the
Q store is written and read at that slot in the same cycle.

We depart from the plan here. With two Q banks the generator found 447 cycles
per BG1 iteration at Zc = 384 with the best read and write orders, against the
380-cycle budget, because a sub-layer waits for the last write of the
sub-layer two back. A third bank brings the table's orders to 353 cycles
(natural order 461), which the engine measures (``make sim-eng_sizes``). The Q
store therefore holds three banks of 19 edge slots (64 entries), 295 kbit at
384 lanes instead of 221 kbit.

Datapath notes
~~~~~~~~~~~~~~

* Hard decisions are the sign bits of the APP memory, read back through the
  same shifter. There is no separate hard-decision shadow. The readout
  therefore runs at Zc bits per cycle for Zc below 128, and at 96 bits per
  cycle with P = 4.
* The check-message magnitude has ``HARQ_W`` - 1 bits, so the compressed row
  word is 2 (``HARQ_W`` - 1) + 5 + 19 bits per lane.
* Shifts V mod Zc are formed by conditional subtraction over three pipeline
  stages of the edge generator, with no divider.
* Abort stops issue at the next layer boundary during the load, the
  iterations or the sweep. Once the hard-bit stream has started, the decode
  completes normally and the result is not marked aborted.
* Each APP lane holds a decided flag beside its value, so an APP word is
  ``LANES`` x (``HARQ_W`` + 3) bits. Phase 1 carries the flag and the old hard
  bit in the Q entry, and phase 2 decides, keeps or re-enables the bit at the
  write, so each phase makes one read and one write per cycle.
* A word is stored in the rotation of the row that wrote it last, so a decided
  lane is rewritten with its forced value when its word moves to another
  rotation. Its lane enable is dropped only when the rotation stays. The
  logical APP value never changes and ``APP_WRITES`` does not count the lane.
* A passing iteration of the early-decision pass is followed by a readout into
  the CRC alone. A matching CRC starts the real readout. The early-decision
  schedule is the gated one, 363 cycles per BG1 iteration at Zc = 384 and 384
  lanes.
* A fallback at ``ED_LIMIT`` keeps the APP and check memories. The next
  iteration issues as any gated iteration does, with early decision off, and
  phase 2 treats a decided lane that it writes while early decision is off as
  a re-enable. The check processors fold this into the flag that selects a
  re-enable, so the wide stage of phase 2 is unchanged. A fallback after a CRC
  mismatch clears the scoreboard, the check messages and the decided count,
  and reloads the APP memory from the input buffer.
* An abort seen in the cycle that decides the last iteration of the pass ends
  the decode there, without a fallback. An abort seen after that cycle stops
  the fallback at its next layer boundary.
* The abort input is registered before the issue logic, so an abort stops one
  cycle later than the port shows it.

Soft readout
~~~~~~~~~~~~

With ``soft_en`` in the command, the final readout does not end with the
last hard bits. The edge sequence goes on from column 2 with code bits k = 0
to ``NCB`` - 1, and each APP word is read through the shifter while the
input-buffer word of the same column is read into the load register, so both
reach the unit ``mz_dec_soft`` at s3. Each lane gives sat(APP - L) at
``LLR_W`` bits, sign-extended to a byte at the port. A bit still decided at
the end is stored as +-A, so it needs no special case. The P words of a column
are gathered into bit order in one register of 384 positions, and the column
leaves in chunks of at most 64 consecutive positions that never cross a
column boundary. k0 and the end of the filler range both lie on column
boundaries, so they always start a chunk. The last chunk ends at ``NCB``.

* A chunk is one of the ceil(Zc / 64) aligned 64-position pieces of the
  gathered column, masked to its count. For Zc below 64 a chunk is the whole
  column.
* Chunks wait in a queue of five entries whose head drives the port. The
  datapath cannot stall, so the first word of a column is issued only when
  the gather register will be free when the word lands three cycles later,
  and when the queue has room for every chunk issued and not yet queued.
  Pushes therefore never wait on ``mz_dec_soft_so_ready_i``.
* At P = 1 the readout sends one chunk per cycle while SOR keeps up, for any
  Zc. BG1 at Zc = 384 and full ``NCB`` takes 396 cycles at 384 lanes. At
  P = 2 and P = 4 the gather register is not double-buffered, so a column
  takes ceil(Zc / 64) + P - 1 cycles (461 cycles for the same block at 192
  lanes). The two figures come from ``make sim-eng_soft`` and
  ``make sim-eng_soft_lanes192``.
* Columns past the loaded ones (the information columns and the decoded
  layers' parity columns) were never loaded and never updated, so their APP
  equals their input and their soft values are zero. Their words pass the
  pipeline without an APP or input-buffer read, and their chunks are sent as
  zeros.
* Positions in the filler range are sent like any other. SOR drops them.

The result handshake follows the last chunk, so the engine holds its input
buffer and its result until SOR has taken the whole readout. The readout into
the CRC alone of the early-decision pass emits nothing, and with ``soft_en``
clear the engine's schedule and cycle counts are those of a decode without
soft output. An abort is not seen once the hard-bit stream has started, so a
soft readout is never withdrawn.

Soft-output rate matcher
------------------------

SOR mirrors rate recovery. It serves one engine's readout at a time, queue 0
first and then in the order in which the readouts became valid (engine order
within a cycle), and takes
the block's E, k0, ``NCB``, Zc, K', K, Qm, job and soft-output address from
the engine's code-block parameters. The unit is split into ``mz_sor`` (engine
choice, buffer states, write request and ``done``), ``mz_sor_walk``,
``mz_lane_buf`` in ``rtl/common`` (one transmit buffer, the same module as the receive buffer of RRC), ``mz_sor_tps`` (drain and transposer)
and ``mz_sor_pack``. The walk and RRC's transposer put their runs onto the
RAM lanes through the same rotator, ``mz_run_rot`` in ``rtl/common``.

* The choice takes a cycle and the walk's setup two more, so the first chunk
  of a block is taken four cycles after the choice. An arrival matrix keeps
  the order of the waiting readouts. A block is chosen only when the walk is
  idle and the next transmit buffer is free.
* A gather stage joins consecutive chunks into runs of up to 64 positions.
  It drops the filler range and cuts a run at k0, at the filler range and at
  the end of the block, so a run maps to consecutive e-indices. For Zc below
  64 this keeps the walk near E/64 cycles, where one run per chunk and lap
  would cost 66 + 64 x 255 cycles for BG1 Zc = 2 with E = 32,768. The fill
  level of the run being gathered is known one stage ahead from the chunk
  lengths and the cuts, so each chunk is rotated to it in two pipelined
  stages and merged without a rotator in the loop. A cut with a gathered
  run, or a chunk that overflows a run at a cut, costs one cycle.
* The walk takes a run of n positions from k and turns it into one run of
  consecutive e-indices per lap. A run at k >= k0 starts at
  e = nf(k) - nf(k0) and one below k0 at e = L_nf - nf(k0) + nf(k), where nf
  counts non-filler positions below its argument and L_nf is the non-filler
  length of the circular buffer. The four offsets from k to e are formed in
  the setup, so a run needs one add. Each further lap adds L_nf while the
  run starts below E, and a run is cut at E. A run costs one cycle per lap,
  so a block walks in about E/64 + 3 laps + ``NCB``/64 cycles (see below).
  ``mz_run_rot`` then rotates the run and its lane mask onto the RAM lanes in
  two pipelined stages of three shift levels each, three cycles in all.
* Two transmit buffers, each 64 byte-wide single-port RAMs with their own
  addresses (bank b holds e-indices b mod 64), take a run at any alignment in
  one cycle. A buffer is free, walked, full or drained. One buffer is walked
  while the other drains, and a buffer is free again with the last read of
  its drain.
* The drain reads Qm runs of 64 e-indices, one per interleaver row starting
  at i E/Qm, rotates each back to column order and hands it to the
  transposer through a four-entry row FIFO. A RAM read cannot be held, so a
  read issues only against a free FIFO entry. The transposer holds two halves
  of 8 x 64 bytes. A half is filled one row per cycle and emits Qm beats of
  64 LLRs in ingress order while the other half fills, so the drain runs at
  64 LLRs per cycle. Beat b, lane l of a group takes row (64b + l) mod Qm,
  column (64b + l) / Qm. The last group of a block carries only its
  remaining columns, and its beats carry a byte count.
* The packer rotates each beat to the block's address offset, keeps the
  lanes below the offset as carry for the next beat, and sends one extra beat
  when the carry of a block's last beat is not empty. Strobes are exact on
  the first and last beat. Each beat carries its block's offset, so blocks
  follow each other through the drain without a gap.
* The write request (the soft-output address aligned down to 64 bytes,
  ceil((offset + E)/64) beats, ID the queue, tag {2'b00, 8'd0, job}) is
  raised when the drain of its block starts. Beats may go ahead of the
  request, which the DMA allows. The next drain starts only once the request
  has been accepted.

E/Qm is formed when the block is chosen, with Qm 6 taken as a multiply by a
constant, as in rate recovery, and with no divider. A block SOR has taken
runs to its end whatever aborts are raised, and its writes run to their
responses. The engines of accepted requests wait in a four-entry FIFO. Each
``wrreq_issued`` pulse takes the oldest, because the DMA issues a client's
requests in order, and ``done`` is pulsed for that engine in the next cycle.
An engine holds at most one block in SOR, so four entries cover every
engine. SOR does not check E, Qm or the filler against each other, and
relies on the descriptor checks for them.

From the first chunk that an engine offers for a queue-0 block until SOR's
``done`` for that block, SOR raises ``urgent`` and the DMA grants its write
bursts ahead of the other clients, so that the drain ahead of the queue-0
block and its own drain are not held behind other queues' writes. Each client
has its own staging in the DMA, so the priority cannot hold another client's
staged beats in front of SOR's. ``idle`` is high when no block is chosen,
walked, held in a buffer, drained or packed and no request waits for its
``issued`` pulse. A readout that SOR has not chosen does not make it busy.

With every ready high the unit bench measures (``make sim-sor_rate``) the
walk from the first chunk to the write request, which follows the walk's end
by two cycles. A BG1 block at Zc = 384 and full ``NCB`` walks in 413 cycles
with E = 25,344 and in 526 with E = 32,768, and a BG1 block at Zc = 2 with
E = 32,768 in 1,113 cycles (249 laps, about three runs each, against 16,386
cycles with one run per chunk and lap). A drain takes one cycle per write
beat (397 and 513). Back to back on two engines, two BG1 blocks take 1,463
cycles: one walk, the longer of the first drain and the second walk, and the
second drain, with 27 cycles of overhead. A lap has up to three stretches of
positions (k0 to the filler, the filler to ``NCB``, 0 to k0), so the walk
comes to about E/64 plus three cycles a lap rather than two. The stretch from
0 to k0 cannot be joined to the one from k0, because the positions from k0
onward are also written in the first lap.

OPK writes the CB status record of a block with ``SOFT_EN`` only after
``done`` for its engine, so the record and TBM's written event follow the
block's last soft-output request on the same ID. OPK does not wait for it on
the block. Once the block's hard bits are written, OPK leaves it with a
pending flag, the block's partial CRC and a sticky ``done`` for the engine,
and serves other engines' hard bits. It comes back for the status record
when the engine's result is valid and ``done`` was seen, queue 0 first, and
takes the result when the record's beat is written. An aborted result is
taken without waiting for ``done``.

We depart from the plan here. The plan frees the engine when SOR has taken its
readout. Here the engine also waits while SOR drains the block, because its
result is taken with the status record. This adds E/64 cycles and the write
latency to each soft block on an engine, about 300 cycles in the throughput
case, which ``make throughput`` measures.

Unit interfaces
---------------

Signals are named ``mz_<unit>_<name>`` after the unit that drives them.
Handshakes are valid/ready unless the table says pulse, and a pulse is taken
in its cycle by every receiver. A job is named by a 6-bit job id
{queue[2:0], slot[2:0]}.

Job events (JFE to DSP and TBM)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_jfe_job_valid``
     - 1
     - pulse: a descriptor was fetched and checked
   * - ``mz_jfe_job_id``
     - 6
     - job id
   * - ``mz_jfe_job_err``
     - 8
     - descriptor error code, 0 when the checks passed; 0xFF for a fetch
       error
   * - ``mz_jfe_job_desc``
     - 512
     - the descriptor
   * - ``mz_jfe_job_sched``
     - 8
     - C', the code blocks of the carried groups (``C`` without
       ``CBG_EN``). Not defined for error codes 1 to 5 and 13 to 16
   * - ``mz_jfe_abort``
     - 8
     - level: ``ABORT`` of each queue
   * - ``mz_jfe_stop``
     - 1
     - level: ``STOP``
   * - ``mz_jfe_discard``
     - 1
     - pulse: ``CMD.DISCARD``
   * - ``mz_jfe_drain_clear``, ``mz_jfe_drain_index``
     - 1, 3
     - pulse: ``CMD.DRAIN_CLEAR`` with its entry

DSP keeps, per queue, the uplink jobs in descriptor order with tag and C', and
builds drain entries. TBM keeps the descriptor of every valid job in its own
job RAM. JFE keeps only what the completion record needs (tag, cookie, ring
index) and the per-queue order.

Each queue has a fetch index beside ``SQ_HEAD``. The fetch index moves when a
descriptor read is requested and forms the ring address register, with its
step and wrap flag registered ahead because the request is decided late in
the cycle. ``SQ_HEAD`` moves when the descriptor beat is taken, so the two
differ exactly while fetches of the queue are in flight, and that difference
refuses ``SQ_HEAD`` and ``SQ_SIZE`` writes. ``Q_STATUS.RECORD_OUT`` is the
per-queue flag of a chosen record awaiting its response, which also refuses
``CQ_TAIL`` and ``CQ_SIZE`` writes.

The descriptor check runs in eight steps. The group divider starts with the
check and has M, K2 and M1 ready for step 4, and the last four steps add the
sizes of two carried groups a step, so C' is ready with the other results.

CBG context read (JFE to TBM)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A decode job that passes its checks, has ``CBG_EN`` and leaves a group below M
out of ``CBGTI`` reads its context record, one beat at ``CBS_ADDR`` + 64
ceil(``C``/4), on the descriptor read client. The request is queued in the
cycle of the job event and goes ahead of the next descriptor fetch, so each
context read holds fetching for one read at most. No fetch starts while a
request waits, so only the five descriptors already fetched or in the check
can add to the queue, and its eight entries never fill. A checked job is
therefore never held. Holding it would be unsafe, because its descriptor beat
could then stall the shared R channel while the context request waits for
an outstanding-read slot.

The pending-read FIFO marks the entry as a context read, so the beat bypasses
the descriptor check and is taken even while a descriptor is being checked.
Abort, stop, halt and a full job table do not hold a context read. A response
error is passed on and does not halt the queue.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_jfe_ctx_valid``
     - 1
     - pulse: the context beat of a job has arrived, once for every read
       issued and always after the job's event
   * - ``mz_jfe_ctx_job``
     - 6
     - job id
   * - ``mz_jfe_ctx_err``
     - 1
     - the read had an error response
   * - ``mz_jfe_ctx_rec``
     - 320
     - bits 319:0 of the beat (``MZ_X_USED``), zero with an error

Code-block parameters (DSP and TBM)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When DSP accepts the first beat of a packet it asks TBM for that code block's
parameters, which then travel with the block through RRC, HCB, the pool and
the engine.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_dsp_cbq_valid`` / ``mz_tbm_cbq_ready``
     - 1
     - request
   * - ``mz_dsp_cbq_job``, ``mz_dsp_cbq_cb``
     - 6, 8
     - job id and j, the packet's number among the job's C' scheduled
       blocks (j = r without ``CBG_EN``)
   * - ``mz_tbm_cbp_valid`` / ``mz_dsp_cbp_ready``
     - 1
     - answer, in request order
   * - ``mz_tbm_cbp_prm``
     - ``MZ_CBP_W``
     - packed code-block parameters (``mz_defs.vh``, CBP fields): E, k0,
       Ncb, Zc, BG, K', K, Qm, ``NEW_DATA``, ``HARQ_EN``, HARQ area address,
       iteration cap, termination, early decision, offset, ``COVER_COLS``,
       CRC select, job id and r, ``SOFT_EN``, ``HARQ_KEEP`` and the
       soft-output address

Code-block events (to TBM)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_hcb_wb_valid``, ``_job``, ``_cb``, ``_rd_err``, ``_wr_err``
     - 1, 6, 8, 1, 1
     - pulse: the HARQ write-back of a block has all its responses (or the
       block had none to do), with its error flags
   * - ``mz_dsp_drop_valid``, ``_job``, ``_cb``
     - 1, 6, 8
     - pulse: a block was released without decoding (abort)
   * - ``mz_opk_cbw_valid`` / ``mz_tbm_cbw_ready``, ``_job``, ``_cb``,
       ``_pass``, ``_iter``, ``_fallback``, ``_aborted``, ``_tbcrc``
     - 1, 6, 8, 1, 8, 1, 1, 24
     - the block's data and status writes have been issued, with its result
       and its partial transport-block CRC remainder over its payload bits.
       A handshake, because TBM takes about 28 cycles per block for the CRC
       term. ``aborted`` marks a block the engine stopped, which counts as
       neither passed nor failed
   * - ``mz_opk_werr_valid``, ``_job``
     - 1, 6
     - pulse: a data or status write of the job had an error

TBM completes a job when every one of its C' scheduled blocks has a
write-back event and either a written or a dropped event, and sends the
completion to JFE. The events name a block by r.
OPK also takes the write-back and drop events, because a block's status
record carries its HARQ error flags and is written only after its write-back
event. Blocks finish in any order, and the number that overtake one slow
block has no bound, so TBM does not reorder them. It XORs the term
p_r x^(S(C-1-r)) mod g of each block into the job's remainder as the block
arrives, where p_r is the block's partial remainder and S = K' - L, which
gives the remainder of the whole transport block.

Completion (TBM, JFE, OPK)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_tbm_done_valid`` / ``mz_jfe_done_ready``
     - 1
     - a job is complete
   * - ``mz_tbm_done_job``, ``mz_tbm_done_rec``
     - 6, 512
     - job id and record (JFE fills in tag, cookie, ring index and queue)
   * - ``mz_tbm_done_ctx``
     - ``MZ_XW_W``
     - context to write ahead of the record (``MZ_XW_*`` fields), zero when
       ``MZ_XW_EN`` is clear
   * - ``mz_jfe_cpl_valid`` / ``mz_opk_cpl_ready``
     - 1
     - write a completion record, oldest job of the queue first
   * - ``mz_jfe_cpl_addr``, ``_queue``, ``_job``, ``_rec``
     - 64, 3, 6, 512
     - where and what
   * - ``mz_jfe_cpl_ctx``
     - ``MZ_XW_W``
     - the job's ``mz_tbm_done_ctx``, kept in the record RAM beside the
       record. Zero for encode jobs, descriptor errors and fetch errors
   * - ``mz_opk_cpl_done_valid``, ``_queue``, ``_err``
     - 1, 3, 1
     - pulse: the record got its response (after a rewrite with status 4
       when the job had a data write error); JFE then moves ``CQ_TAIL``

JFE keeps at most one record in flight per queue. With a rewrite, the
response of a following record could otherwise return first and move
``CQ_TAIL`` past a record that is not final.

OPK writes the completion records and the CBG contexts on the queue's ID.
When ``MZ_XW_EN`` is set, OPK first requests one beat at ``MZ_XW_ADDR`` with
``MZ_XW_REC`` in bits 319:0 and zeros above, and requests the record in the
cycle after the context's beat. Nothing else is requested in between, so the
context's response returns before the record's and before ``CQ_TAIL`` moves.
This costs such a record one request and one beat, a few cycles. A record
without a context is written in the same cycles as before. The context's tag
is {2'b11, 8'd0, job}, so an error on it marks the job and pulses
``mz_opk_werr_valid`` as a data write does.

Beside each record in flight OPK keeps the context's address, the context
with the carried groups emptied (``TERM`` and ``PASSED`` zero) and the
carried mask, in ``mz_opk_ctx``. The context is issued before the job's data
responses are back, so after a data write error of any kind it may claim a
group whose bytes did not land, and a later retransmission of the other
groups could then report OK. When the record's response finds the job
marked, OPK therefore writes the emptied context and then the record with
status 4, ``DATA_WR_ERR`` and ``CBG_ACK`` & ~``MZ_XW_CARRIED``, again back to
back. An error on the rewritten context marks the job again but does not
start another rewrite. The done pulse follows the response of the last
record written, as before.

An engine is picked by a number of ``ENG_W`` bits, which can name more
engines than a one- or three-engine build has. OPK reads the engine inputs
through copies padded with zeros to every number that ``ENG_W`` bits can
form, so no read passes the end of a vector.

Code-block groups (JFE, DSP, TBM)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job with ``CBG_EN`` carries only the groups set in ``CBGTI``. DSP numbers
its packets j = 0 to C' - 1 and asks TBM for (job, j). TBM answers with the
block r that is the j-th scheduled block in r order, and everything after the
request names the block by r. E and the soft-output address follow j, while
the HARQ area, the output position, the status record, ``LAST_CB``, the
payload and the CRC fields follow r. Without ``CBG_EN``, j = r.

JFE reads the job's CBG context record with one beat on the descriptor client
when a decode job passes every check, has ``CBG_EN``, and leaves out a group
below M. The read is handed to TBM as a pulse, after the job event and
exactly once for every read, also when the queue is aborted.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_jfe_ctx_valid``
     - 1
     - pulse: a context read has its data or its error
   * - ``mz_jfe_ctx_job``
     - 6
     - job id
   * - ``mz_jfe_ctx_err``
     - 1
     - the read had an error
   * - ``mz_jfe_ctx_rec``
     - ``MZ_X_USED``
     - the low bits of the record (header and eight groups)

TBM works out the groups of a job after its job event. ``mz_tbm_groups``
starts the group divider when it takes the job, and walks the eight groups in
eight cycles once M, K2 and M1 are ready. It writes the end of every group,
the scheduled blocks up to the end of every group, and the offset r - j
inside every carried group. A CBG job's requests wait for this result, which
comes about 15 cycles after the job leaves the queue in front of the unit. Jobs without ``CBG_EN`` bypass it, so their timing is unchanged.
The parameter server finds the first group whose scheduled blocks end after
j, adds that group's offset to j in stage B, and forms ``LAST_CB`` and the
payload from r in stage C.

The group table (``mz_tbm_cbg``) holds, per job slot and group, the XOR of
the transport-block CRC terms of the group's blocks (low 24 bits) and the
count of its blocks that passed (high 8 bits), in the layout of a group of the
context record. It is a 1R1W RAM of 32 slots by eight 32-bit lanes in the
default build, with a RAM of group ends and one of ``TBS`` and ``CBS_ADDR``
beside it. One operation a cycle reads all three for a slot. The new lanes
are worked out in the next cycle and registered, and the table is written in
the cycle after that, so the write enables and address come straight from
registers. A term update goes first, then a context, then a merge.

* A term from the CRC unit finds the block's group from the group ends,
  adds the term and the pass flag into that lane and writes it back. The CRC
  unit gives at most one term in 27 cycles, so two updates of one slot never
  overlap. A lane counts as zero until this job first writes it, so carried
  groups start at zero without a write at job start.
* A context pulse waits in a four-entry queue. When the read had no error and
  its C, M and ``TBS`` match the job, the lanes of the groups not carried are
  written from the record. Otherwise nothing is written and the job's
  ``CBG_CTX_ERR`` is set, so those groups count as empty.
* A merge reads a finished job once no context is out for it. The slot is
  picked a cycle before the read and registered, so the read address of a
  merge also comes from a register. The read waits until no table write is
  pending in the two cycles behind it, because a read of a word written in the
  same cycle returns the old word. ``mz_tbm_checker`` asserts that no term or
  merge reads a lane whose write is still pending.
* The merge result stays in one holder while the job is finished. The holder
  drops it from the cycle after JFE takes the completion, or when the job
  becomes one that an abort ended early, and the merge is then repeated. A
  job counts as ended early when its queue's abort or close ended it and a
  block was dropped, a block ended by the abort, or a scheduled block never
  started. An abort that finds every block completed leaves the completed
  job's merge. Only one merge is out at a
  time, from the pick to the release of the holder. The pick adds a cycle to
  the completion of a CBG job, and the next merge starts a cycle after the
  take. Jobs without ``CBG_EN`` do not wait for either.

The merge (``mz_tbm_cbg_merge``) takes each group below M from exactly one
source: the table when the group is carried, the stored context otherwise.
Groups at M and above are zero. The remainder is the XOR of the eight
terms, ``CB_PASSED`` the sum of the counts, and group m has passed when its
count equals its size. ``CBG_ACK`` bit m is set when group m has passed. The
status is OK when every group below M has passed and the remainder is zero,
and 1 otherwise. A data write error still gives status 4. ``NUM_CB`` is C,
while ``MAX_ITER``, ``ITER_SUM``, ``FALLBACK`` and the error flags cover the
job's own blocks. ``make check-formal_tbm_cbg_merge`` proves these rules of
the merge for every input.

``mz_tbm_done_ctx`` is set for every CBG job that reaches TBM, aborted ones
included. It has ``MZ_XW_EN``, ``CBGTI`` as the carried groups, the address
``CBS_ADDR`` + 64 ceil(C/4), the header and the eight merged groups. A job
that an abort ended early returns its carried groups empty and the others as
stored or empty. The record of an aborted job is unchanged (status 3 and no other
field). A CBG job does not complete while its context read is out, whether
or not it was aborted.

Engines (DSP, OPK)
~~~~~~~~~~~~~~~~~~

DSP drives every engine's command, abort and input-buffer read data, and
owns the pool. OPK takes every engine's hard-bit stream and result directly,
with ``mz_dsp_eng_job[e]`` and ``mz_dsp_eng_cb[e]`` naming the block on
engine e. DSP frees the engine and its buffer when OPK accepts the result.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_dsp_eng_job``, ``mz_dsp_eng_cb``
     - 6 x E, 8 x E
     - the block on each engine
   * - ``mz_dsp_eng_prm``
     - ``MZ_CBP_W`` x E
     - its parameters (OPK needs K', r, C and the output address)

Soft output (engines, SOR, OPK, DMA)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine's command gains ``mz_eng_cmd_soft_en_i`` and
``mz_eng_cmd_ncb_i`` (16 bits), which DSP takes from the block's parameters
(``MZ_P_SOFT_EN``, ``MZ_P_NCB``), and the engine gains the parameter
``LLR_W``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_eng_so_valid_o`` / ``mz_eng_so_ready_i``
     - 1
     - a chunk of the soft readout
   * - ``mz_eng_so_data_o``
     - 512
     - byte j is the soft value of position ``k`` + j, for j < ``count``;
       the other bytes are zero
   * - ``mz_eng_so_k_o``, ``mz_eng_so_count_o``, ``mz_eng_so_last_o``
     - 16, 7, 1
     - first position of the chunk, its length (1 to 64), last chunk of the
       block (``k`` + ``count`` = ``NCB``)
   * - ``mz_sor_done_o``
     - E
     - pulse per engine: the last soft-output write request of the block on
       that engine has entered the AW queue
   * - ``mz_sor_urgent_o``
     - 1
     - level: an engine holds a queue-0 readout that SOR has not taken
   * - ``mz_sor_wrreq_*``, ``mz_sor_wr_*``
     - 
     - DMA write client 3, with ``wrreq_id`` the queue and ``wrreq_tag``
       {2'b00, 8'd0, job}, so OPK marks the job on an error response as for
       its own data writes
   * - ``mz_sor_idle_o``
     - 1
     - no block is held, walked or drained, and no beat is staged

The code-block parameters gain ``MZ_P_SOFT_EN``, ``MZ_P_HARQ_KEEP`` and
``MZ_P_SOFT_ADDR``, the byte address of the block's soft output, which TBM
forms as ``IN_ADDR`` plus the E of the scheduled blocks before it.

We form that sum without a running total per job. With m = min(j,
``EA_COUNT``), the offset is m ``EA`` + (j - m) ``EB``, and the two 8 x 16
products sit in the same pipeline stage as the HARQ and output offsets. The
address then takes the same carry-select add as the other addresses, so the
answer does not depend on the order in which blocks are requested.

HCB reads ``MZ_P_HARQ_KEEP``. Such a block opens no hazard entry, stages no
beats and makes no write request, and its write-back event follows its walk
with the read error flag only. Its first read request still takes the hazard
snapshot. The block still takes one of the four entries of the write-back
queue, so its event comes in walk order behind the write-backs opened before
it. Its combined beats are dropped once the walk before it has all its write
requests. Responses go to the oldest entry that still owes them, and a kept
entry never does.

OPK keeps per engine a pending flag, the partial CRC of the block's hard bits
and a sticky ``done``, which is set by the engine's ``mz_sor_done_o`` pulse
and cleared when OPK takes the engine's result. A block with ``MZ_P_SOFT_EN``
whose hard bits are written, and whose result or ``done`` is still missing,
is left pending. An engine that is pending, has its result valid and has seen
``done`` competes for OPK with the engines offering hard bits, by queue and
then engine, and OPK then goes straight to the block's status record. The
job, index and status address come back from the engine's own parameters,
which DSP holds until the result is taken. Soft-output write responses
(``mz_dma_wrrsp_valid[3]``) share the tag and error lines with OPK's own and
mark the job in the same way.

While ``mz_sor_urgent_o`` is high, a soft-output burst that is ready wins the
DMA's write arbitration. Such a grant leaves the round-robin turn where it
was, so the other three clients keep their order. ``STATUS.IDLE`` also waits
for ``mz_sor_idle_o``, which the top combines with OPK's idle.

Stop and abort
~~~~~~~~~~~~~~

DSP sends no cancel event. When ``STOP`` closes the ingress, or a queue is
aborted, TBM ends the affected jobs itself from ``mz_dsp_closed`` and
``mz_jfe_abort``, using its own count of code-block requests, and DSP removes
them from its lists and leaves their drain entries. TBM waits until the level
has held for 7 cycles, because DSP raises ``mz_dsp_cbq_valid`` within 6 cycles
of accepting a first beat, so a block whose packet has started is always
counted. TBM registers each slot's request before it holds back the job's
end, which keeps DSP's request register off the completion select. The
request is then seen at most 7 cycles after the first beat, still in time,
and ``mz_tbm_checker`` asserts that no job finishes in the first cycle of its
request. ``mz_dsp_drop_*`` marks a block released without entering an engine.
A block stopped inside an engine returns through OPK with ``aborted`` set, and
OPK writes no CB status record for it, so the other fields of that result are
not used.

A fetch error leaves no drain entry, because the descriptor and its tag are
unknown.

Receive path (DSP, RRC, HCB, pool)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_dsp_rx_valid`` / ``mz_rrc_rx_ready``
     - 1
     - beats of the accepted packet
   * - ``mz_dsp_rx_data``, ``_last``
     - 512, 1
     - LLR bytes as received
   * - ``mz_dsp_rx_prm``, ``mz_dsp_rx_buf``, ``mz_dsp_rx_drop``
     - ``MZ_CBP_W``, 3, 1
     - parameters and pool buffer of the block, valid with its first beat;
       drop marks a block of an aborted job (received and written back, not
       decoded)
   * - ``mz_rrc_ib_wr_en``, ``_buf``, ``_addr``, ``_data``
     - 1, 3, 9, LANES x HARQ_W
     - full-word writes into a pool buffer (word col P + p, lane layout)
   * - ``mz_rrc_cb_done_valid``, ``_buf``
     - 1, 3
     - pulse: the buffer holds the whole decoder input
   * - ``mz_rrc_pf_*``, ``mz_rrc_walk_*``, ``mz_rrc_chk_*``,
       ``mz_hcb_dec_*``
     - 
     - the pair's own streams: block start at the first beat (prefetch),
       walk start (hazard entry), the walk's chunks of 64 positions to HCB,
       and the combined values back to RRC for packing

A HARQ read error can arrive after the walk has already combined earlier
beats. RRC then walks the block a second time with stored values of zero and
rewrites the pool buffer and the HARQ area, and the write-back event follows
all responses of both passes. A block with ``HARQ_KEEP`` rewrites the pool
buffer only, and its event follows the second walk.

DMA clients
~~~~~~~~~~~

Every client sees requests of any length in beats. DMA splits them into
bursts of at most 64 beats that never cross 4 KB.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``rdreq_valid`` / ``rdreq_ready``
     - 1
     - read request
   * - ``rdreq_addr``, ``rdreq_beats``, ``rdreq_first``
     - 64, 16, 1
     - 64-byte aligned address and length; ``first`` marks the first
       request of a HARQ code block, which takes the hazard snapshot
   * - ``rdreq_area``
     - 16
     - HCB only: length in beats of the code block's HARQ area (the stride
       S in beats), read with ``rdreq_first``
   * - ``rd_valid`` / ``rd_ready``, ``rd_data``, ``rd_err``, ``rd_last``
     - 1, 512, 1, 1
     - data in request order, error per beat, last beat of a request
   * - ``wrreq_valid`` / ``wrreq_ready``
     - 1
     - write request
   * - ``wrreq_addr``, ``wrreq_beats``, ``wrreq_id``, ``wrreq_tag``
     - 64, 16, 4, 16
     - address, length, AXI ID, and a tag returned with the response
   * - ``wr_valid`` / ``wr_ready``, ``wr_data``, ``wr_strb``
     - 1, 512, 64
     - data beats in request order
   * - ``wrrsp_valid``, ``wrrsp_tag``, ``wrrsp_err``
     - 1, 16, 1
     - pulse: every burst of the request has its response
   * - ``wrreq_issued``
     - 1
     - pulse: the last burst of the request has entered the AW queue, which
       issues bursts in order
   * - ``hz_valid`` / ``hz_ready``, ``hz_addr``, ``hz_bytes``, ``hz_tag``
     - 1, 64, 16, 16
     - HCB only: open a hazard entry for a code block's HARQ area at its
       walk start; it closes when the write request with the same tag and
       ``wrreq_last`` set has all its responses

A client raises ``rd_ready`` only for data it can take at once, because the
read data path is shared by every client and a stalled client would hold the
R channel for all. A write request carries ``wrreq_last`` to close a hazard
entry (OPK ties it low).

The hazard snapshot is taken when a request with ``rdreq_first`` is accepted.
It compares the open entries against the block's whole HARQ area, from
``rdreq_addr`` for ``rdreq_area`` beats, and not against the request itself.
HCB prefetches in requests of 32 beats, so the first request alone covers only
the start of the area. The overlapping entries form a mask that holds the first
request, and each entry leaves the mask when it closes. Requests of one client
are issued in order, so the later requests of the block wait behind the first
for the same entries.

Read clients are 0 descriptor fetch and CBG context reads (JFE, ID 0), 1 HARQ
prefetch (HCB, ID 1) and 2 encoder input (ENC, ID 2). Write clients are 0 HARQ write-back (HCB,
ID 8), 1 OPK (IDs 0 to 7), 2 encoder output (RMT, IDs 0 to 7) and 3 soft
output (SOR, IDs 0 to 7), served in turn, except that client 3 goes first
while ``mz_sor_urgent_o`` is high.

The DMA takes up to 128 beats of a client's write data into its staging
before the request of those beats is accepted, so a client's own staging does
not bound the beats it has sent without a request. HCB's write-back therefore
stops taking combined beats while 64 of them have no write request. Its count
of such beats then stays within its staging FIFO while the outstanding-write
limit holds its requests back.

Downlink (ENC, RMT)
~~~~~~~~~~~~~~~~~~~

ENC takes encode jobs (``OP`` = 1, no descriptor error) from the job events,
picks one by priority, reads its transport block over read client 2, attaches
the CRCs, encodes one code block at a time and writes the code word into one
of two code-word buffers that RMT owns. RMT selects and interleaves the bits
and writes them over write client 2 with the queue's ID. TBM and DSP ignore
encode jobs without a descriptor error, and TBM still completes an encode job
that failed its checks.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mz_enc_cw_wr_en``, ``_buf``, ``_col``, ``_data``
     - 1, 1, 7, 384
     - write column ``col`` of the code word d into buffer ``buf``: bit z is
       d_(col Zc + z), for col 0 to N/Zc - 1. Filler positions hold 0 and
       bits from Zc up are zero
   * - ``mz_rmt_cw_free``
     - 2
     - level: the buffer may be written. It rises when RMT has read the
       buffer and falls only in the cycle after a header for that buffer is
       accepted
   * - ``mz_enc_cb_valid`` / ``mz_rmt_cb_ready``
     - 1
     - a code block is in its buffer, or a job ends without one
   * - ``mz_enc_cb_buf``, ``_job``, ``_cb``, ``_first``, ``_last``
     - 1, 6, 8, 1, 1
     - buffer, job id, index r, first and last code block of the job
   * - ``mz_enc_cb_bg``, ``_zc``, ``_kp``, ``_k``, ``_ncb``, ``_e``, ``_qm``,
       ``_rv``
     - 1, 9, 16, 16, 16, 16, 4, 2
     - code-block parameters
   * - ``mz_enc_cb_out_addr``, ``_bit_offset``
     - 64, 32
     - the job's ``OUT_ADDR`` and the position of the block's first bit in
       the output
   * - ``mz_enc_cb_skip``
     - 1
     - no code word: the job ends here as aborted (with ``last``), at the
       index of its first block not begun. Only job, index, ``first``,
       ``last`` and ``in_rd_err`` are defined
   * - ``mz_enc_cb_end``
     - 1
     - with ``skip`` and ``last``: the job ends here normally at its last
       block, which CBGTI leaves out. ``bit_offset`` is G, and ``num_cb``,
       ``tb_crc`` and ``in_rd_err`` are defined as for a last block
   * - ``mz_enc_cb_num_cb``, ``_tb_crc``, ``_in_rd_err``
     - 8, 24, 1
     - for the record, valid with ``last``
   * - ``mz_rmt_done_valid`` / ``_ready``, ``_job``, ``_rec``
     - 1, 6, 512
     - completion of an encode job, raised only after its last output burst
       has been issued on AW, so the record follows it on the same ID

ENC keeps two job slots, each with its own transport-block CRC, so a
preempted job keeps its CRC state and position. It reads input ahead through
a 32-beat FIFO and stores the systematic words of two code blocks. A sequencer
issues one rotated word per cycle into the core parity and then the extension
rows, 326 cycles per BG1 block at Zc = 384 and 384 lanes. ``mz_enc_idle``
tells JFE that no encode job is held.

ENC keeps every block command that the loader has not taken, with its slot,
its job and its position, in the order of the loader's command FIFO, so the
head of that list is the loader's next block. Jobs of one slot overlap in the
loader: a queue-0 job starts as soon as the one before has issued its last
block, and a job of queues 1 to 7 as soon as at most one block of slot 0 waits
not begun. A block that is not to begin is marked dead, and the loader drops
it with the beats already read for it.

When a queue-0 encode job arrives, the blocks of the job in slot 0 that the
loader has not begun die, and that job is wound back to the first of them. The
beats read for them are read again when the job resumes. A block of the job
before it, of which at most one waits, is left to begin. The transport-block
CRC of queues 1 to 7 has its own register, which dropped blocks never update.
The loader begins a block of queues 1 to 7 only after the previous one has
written its first column, so at most one block of queues 1 to 7 begins after
the queue-0 job arrives.

An abort kills the blocks of its queue only, and the loader begins no block of
an aborted queue. The first dead block of each aborted job carries the job's
skip, and the loader gives that skip in its place, at the index of the job's
first block not begun, after the beats of the block are drained. A job with no
block waiting gets its skip from the scheduler, at the index after its last
block, ahead of any new block. The blocks already begun run to their end, so
the job stops at the next code-block boundary. A block in the command register
keeps its mark until it enters the loader, since the abort may fall once the
skip has gone out.

A job with ``CBG_EN`` reads its whole transport block and forms every CRC,
but encodes and writes only the blocks of the groups that CBGTI carries. When
its first block is loaded, the scheduler starts the group divider with C and
``CBG_MAX`` and waits five cycles for K2 and M1, which it keeps per slot. A
job without ``CBG_EN`` takes no such step. The scheduler then follows each slot's group, the block's index in the
group and j, the blocks carried before it, by adds and compares: the first M1
groups hold K2 + 1 blocks and the others K2. A block carried takes E = ``EA``
when j < ``EA_COUNT`` and ``EB`` otherwise, and its bit offset is the sum of
the E of the blocks carried before it, so G sums E over those blocks only. A
block left out has E = 0 and goes to the loader marked not scheduled, with its
read. These positions travel with every block in flight, so a preempted job
winds back to a block left out as to any other.

The loader passes a block left out through the payload and transport-block
CRC states only, with no code-block CRC, no filler and no write into the word
store, and takes no bank for it. It waits neither for a free bank nor for the
first column of the block before it (the first-column gate holds scheduled
blocks of queues 1 to 7 only), so a job whose next block is left out never
waits on a column that will not come (review row DR21). Such a block counts
as begun when the loader takes it and is not dropped after that, so
preemption and abort find a code-block boundary after it, once its payload
has entered the CRCs, like after any block. It then hands the core a meta word
with ``skip``: ``quiet`` for a block before the last, which the core takes
only for the read-error flag of its job and which gives no header, and
``end`` for the last block, which gives a header with ``skip`` and ``end``
carrying G as its bit offset, C, the TB CRC and the read error. RMT starts no
walk for it: it restores the job's partial beat, writes it as the job's tail
beat with ``WSTRB`` over ceil(G/8) bytes, and completes the job with status 0
or 6, not 3. ``CB_PASSED`` counts the blocks written. A scheduled block whose
index is above 0 but which is the job's first written one finds no partial
beat of its job and starts a new one.

RMT keeps both code-word buffers in one 1R1W RAM of 136 x 384 bits. For each
block it computes k0 with a divider of the TBM's kind, then k0/Zc and E/Qm by
shift-subtract steps. The walker reads one column per cycle from the column of
k0, wraps after Ncb and skips the filler range, which ends on a column
boundary. Up to 128 bits per cycle go into a transposer of eight banks, where
row i and word w sit in bank (i + w) mod 8, so the reader takes word w of
every row in one cycle and interleaves them into 64 Qm output bits. These are
packed at the block's bit offset into 512-bit beats with one write request per
block. RMT keeps the partial output beat of two jobs, the running one and one
that a queue-0 job has preempted, so the output of both stays one bit-packed
stream. The job's last beat is written with ``WSTRB`` covering ceil(G/8)
bytes.

JFE takes one completion per cycle from TBM or RMT, with TBM first. RMT
raises its completion only when every write request of the job has had its
``wrreq_issued`` pulse from the DMA, which marks the request's last burst
entering the AW queue, so the record that OPK writes later on the same ID
cannot overtake the output. Responses of write client 2 carry the job id, and
OPK takes them with its own to mark a job's write error and rewrite its
record.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Organization
     - Ports
   * - receive buffer
     - RRC
     - 64 x (512 x 8) byte lanes, one fakeram each
     - 1RW each
   * - prefetch FIFO
     - HCB
     - 256 x 512
     - 1R1W
   * - input buffer pool
     - DSP
     - 2 ``NUM_ENGINES`` x 68 P words of LANES x HARQ_W
     - 1RW each
   * - APP with decided flags
     - engine
     - 68 P x LANES x (HARQ_W + 3)
     - 1R1W
   * - check messages
     - engine
     - 46 P x LANES x 38
     - 1RW
   * - Q store
     - engine
     - 64 x LANES x (HARQ_W + 4)
     - 1R1W
   * - job RAM
     - TBM
     - 32 x 512
     - 1R1W
   * - encode job descriptors
     - ENC
     - 64 x 262
     - 1R1W
   * - input FIFO
     - ENC
     - 32 x 513
     - 1R1W
   * - systematic and parity words
     - ENC
     - 64 P x LANES
     - 1R1W
   * - code-word buffers
     - RMT
     - 136 x 384
     - 1R1W
   * - transposer
     - RMT
     - 8 banks of 144 x 64
     - 1R1W
   * - transmit buffers
     - SOR
     - 2 x 64 x (512 x 8) byte lanes, one fakeram each
     - 1RW each
   * - transposer
     - SOR
     - 2 x 8 x 64 bytes
     - flops
   * - row FIFO
     - SOR
     - 4 x (512 + 19)
     - flops
   * - CBG contexts
     - OPK
     - 8 x (320 + 58 + 8 + 1)
     - flops
   * - CBG table
     - TBM
     - 32 x (8 groups x 32), one slot a row
     - 1R1W
   * - CBG group ends and job fields
     - TBM
     - 32 x 64 and 32 x 88
     - 1R1W
   * - completion records with their contexts
     - JFE
     - 32 x (104 + 393)
     - 1R1W
