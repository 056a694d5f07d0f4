Synthesis
=========

The block is synthesized and timed at the ASAP7 slow corner by ``make synth``.
The target builds two designs with ``MZ_ASAP7_MACROS`` defined, so that every
array of 4,096 bits or more is mapped onto the platform's fakeram and
fakeregfile macros:

- the decoder engine ``mz_dec_engine`` at ``ENGINE_LANES`` lanes (384 by
  default, 96 for the block that place and route lays out);
- the top ``mz_ldpc_top`` in its default build (two engines, 384 lanes, 8-bit
  LLRs).

``make synth`` fails while either design misses the clock. The synthesis tool
and its script are described in ``tools/README.rst``. Each build writes its
netlist and reports to ``build/synth/<design>/``, with the figures of the table
below in ``summary.txt`` and one full path for each group of failing endpoints
in ``failing_paths.txt``.

Setup
-----

- Standard cells are the ASAP7 RVT libraries at the slow corner (SS, 0.63 V,
  100 C). As in the platform, the x1p and xp sizes, scan flops and clock gates
  are not used.
- Macros are the platform's fakeram and fakeregfile Liberty and LEF files. They
  are characterized at a typical corner only (0.7 V, 25 C), so macro timing is
  optimistic at the slow corner.
- Wire loads come from the platform's technology and cell LEF and its
  per-layer RC values.
- Registers keep their polarity, so that the netlist can be proved equal to the
  RTL.
- The build runs on four threads.

Constraints
-----------

``syn/mz.sdc`` is written in OpenROAD's SDC commands and is meant for layout
too.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,604 ps (384 MHz)
   * - Input delay on every input but ``clk``
     - 781 ps maximum, 20 ps minimum
   * - Output delay on every output
     - 781 ps maximum, 0 ps minimum
   * - Input driver
     - ``BUFx2_ASAP7_75t_R``
   * - Output load
     - 4 fF

Each side of a block boundary gets 30% of the period. Synthesis times setup
only, so the minimum delays act in layout, where they set the hold checks at the
ports.

The only exception is a false path from ``rst_n`` into the asynchronous
clear and preset pins of the registers. It applies while the environment
variable ``MZ_BEFORE_PLACEMENT`` is set, because the reset net has no buffers
before placement. Synthesis sets the variable. The paths from ``rst_n`` into
data pins and outputs stay timed, because the engines gate their valid
outputs and the decoder control its command ready with ``rst_n``, and those
signals reach the dispatcher, the packer, SOR and TBM. Layout must drop the
exception once the reset tree is built, so that recovery and removal are timed
at sign-off.

Macro mapping
-------------

The RAM wrappers tile each array from copies of one macro shape, in rows
across the depth and columns across the width. For every array the wrapper
takes the shape that needs the fewest macros, and among those the least
macro area, then the fewest unused bits. A floorplan places each macro by
hand, so a few large macros are preferred even where they leave bits unused.
The single-port arrays use the fakeram shapes and the one-read one-write
arrays the fakeregfile shapes.

The fakeram has no write mask. A write there stores the whole word whenever
any lane enable is set, so a caller that enables only some lanes must drive
the held values of the others. The fakeregfile takes the lane enables as its
bit mask.

.. list-table::
   :header-rows: 1

   * - Build
     - Array (depth by width)
     - Macros
   * - Engine, 96 lanes
     - check messages (184 by 3,648)
     - 15 ``fakeram7_256x256`` (1 row of 15)
   * -
     - APP (272 by 1,056)
     - 51 ``fakeregfile_128x64`` (3 rows of 17)
   * -
     - Q (64 by 1,152)
     - 18 ``fakeregfile_64x64``
   * - Engine, 384 lanes
     - check messages (46 by 14,592)
     - 57 ``fakeram7_64x256``
   * -
     - APP (68 by 4,224)
     - 66 ``fakeregfile_128x64``
   * -
     - Q (64 by 4,608)
     - 72 ``fakeregfile_64x64``
   * - Top, default build
     - two engines at 384 lanes
     - 390, as above
   * -
     - DSP buffers, 4 of 68 by 3,072
     - 48 ``fakeram7_256x256``
   * -
     - receive buffer lanes, 64 of 512 by 8
     - 64 ``fakeram_512x8``
   * -
     - DMA write staging, 3 of 128 by 576
     - 27 ``fakeregfile_128x64``
   * -
     - HARQ prefetch FIFO (256 by 513)
     - 18 ``fakeregfile_128x64``
   * -
     - HARQ write-back staging (64 by 512)
     - 8 ``fakeregfile_64x64``
   * -
     - rate-recovery chunk FIFO (8 by 733)
     - 12 ``fakeregfile_64x64``
   * -
     - TBM job RAM (32 by 512)
     - 8 ``fakeregfile_64x64``
   * -
     - encoder (``u_core.u_store``, ``u_jobs.u_desc``, ``u_rd.u_beats``)
     - 20 ``fakeregfile_64x64`` (6, 5 and 9)
   * -
     - rate matcher code word (``u_cw``)
     - 12 ``fakeregfile_128x64``
   * -
     - rate matcher bank buffers, 8 of ``u_tps``
     - 16 ``fakeregfile_128x64``
   * -
     - rate matcher output beats (``u_out.u_beats``)
     - 9 ``fakeregfile_64x64``

The engine at 96 lanes thus holds 84 macros, the engine at 384 lanes 195 and
the top 632. The synthesized top has 631, because one column of the TBM job
RAM holds descriptor bits that nothing reads. The layout of the 96-lane
engine needs ``fakeram7_256x256``, ``fakeregfile_128x64`` and
``fakeregfile_64x64`` in ``ADDITIONAL_LEFS``. The rule replaced one that took the least unused bits first, which gave
645, 381 and 1,778 macros, with 438 ``fakeram7_64x25`` for the check messages
of the 96-lane engine.

The tests ``macros/macros_eng_lanes96``, ``macros/macros_eng_sizes`` and
``macros/macros_top_multi_cb`` run an engine suite at 96 and at 384 lanes and
one top test on the behavioural macro models of
``dv/common/asap7_macro_models.v``, against the same reference model as the
plain build.

Slack
-----

Two worst setup slacks are given for each build, and a build meets the clock
only when both are positive:

- The netlist slack times the synthesized netlist with ideal clocks and wire
  loads by fan-out, before layout repairs it. Nets of moderate fan-out are timed
  without buffers, so a path through a register that many gates read looks
  worse here than it will after repair.
- The estimate slack is the synthesis tool's own estimate of the layout, with
  wires, clock tree and port buffers.

Results
-------

Figures of the RTL with the lane-group copies described below, measured by
``make build/synth/engine_384/summary.txt``,
``make build/synth/engine_96/summary.txt`` and
``make build/synth/top/summary.txt`` on a machine shared with other builds.
After the array reads were bounded and the soft readout joined the engine,
one more build of the top gave −72.7 ps of netlist slack on 12 endpoints
(``u_tbm.done_fields_q`` and the rate matcher's write address) and +1.1 ps
of estimate, with its worst estimate in the rate matcher's column walk and
none in the engines' lanes. The engines were not built again then. Cells
exclude the macros.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Engine, 96 lanes
     - 161,389
     - 84
     - −40.4
     - +2.3
     - 1
   * - Engine, 384 lanes
     - 525,600
     - 195
     - +186.7
     - +82.9
     - 0
   * - Top, default build
     - 1,452,059
     - 631
     - −255.9
     - +18.2
     - 463

Only the 384-lane engine meets the clock, so ``make synth`` fails (see the
known issues of the README). The top's cells take 207,115.1 um² and its
macros 418,361.1 um², 625,476.2 um² in all. Its worst estimate runs inside
the rate matcher's column walk (``u_rmt.u_walk.count_q``), and the
early-decision paths of the engines, which limited the top before, now have
+53.0 ps. Its failing netlist paths run from the burst take of the DMA's
write arbiter into ``act_addr_q`` of the write splitters (−255.9 ps) and from
the read pointer of the HARQ prefetch FIFO into the rate-recovery packer
(−124.0 ps). Along them single small cells drive 30 to 220 loads, which the
netlist timing counts without the buffers that layout will add. The 96-lane
engine fails from ``out_nbits_q`` of the hard-bit packer, which drives 133
loads, into the readout CRC. The run of the top took 6 minutes of wall time
with a peak of 5.3 GB.

The RTL before the lane-group copies below gave +52.7 ps of netlist slack
and +1.3 ps of estimate for the top on the same flow, with its worst
estimate from ``ed_thr_q`` of an engine. Once those paths had room, the
synthesis reported the clock as loose and traded speed for area across the
design, and the netlist paths above lost their margin. An earlier build of
the same RTL failed instead in the rate matcher, where the emit mask
(2^n − 1) had been built as a borrow chain of 64 stages (−255.2 ps). That
mask is now formed by shifting ones, and the next build moved the failure to
the DMA. The failing endpoints therefore change from one build to the next.

With the soft output in, the builds at the clock period gave the results
below, each by ``make build/synth/.../summary.txt`` at 2,604 ps. The first
build of the top stopped on SOR's transposer, whose cells synthesis took for an
8,192-bit memory. With the cells kept as single registers it missed by
99.9 ps (estimate +28.9 ps) on four groups: SOR's gather into the lap stage,
the choice of a block into its E/Qm product, the hard-bit packer into the
readout CRC and the rate matcher's write address. The first two were fixed in
SOR (the run's rank is carried through the gather stage, and E/Qm is taken a
cycle after the choice). The next build moved the failure to the read pointer
of the HARQ prefetch FIFO, whose logic drives the 435-load enable of the
rate-recovery packer's data register (−39.4 ps, estimate +37.6 ps), and the
384-lane engine missed by 261.3 ps (estimate +88.7 ps) from ``out_nbits_q``
of the hard-bit packer into the readout CRC. A limit of 32 on fan-out in the
SDC made the top worse (−382.0 ps on 618 endpoints) and was dropped.

``make synth`` therefore builds at a period of 2,344 ps, 90 % of the clock,
and times the netlist against the SDC's 2,604 ps. The layout's synthesis
still builds at the clock period, because layout repairs its own timing. The
margin is a setting of the synthesis and does not fix the paths above, which
need fewer loads in the RTL.

.. list-table::
   :header-rows: 1

   * - Design, built at 2,344 ps
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Engine, 384 lanes
     - 556,295
     - 195
     - +301.4
     - +17.0
     - 0
   * - Top, default build
     - 1,608,491
     - 769
     - +69.8
     - +17.3
     - 0

The engine's lane controls are copied for each group of 32 lanes in
``mz_ddp`` (12 copies at 384 lanes), and every copy loads from the same
source in the same cycle as the register it replaces:

- the early-decision threshold, T0, decide enable and release flag;
- the APP write enable, loaded from the datapath's own Q-read stage, which the
  sequencer's write enable follows by one cycle;
- the bank of the check-memory write.

The check processors keep their own flops of the Q-read bank, slot and bypass
flag, as the RTL always meant, because synthesis had joined the 384 copies
into one whose inverters drove every lane. All of these copies are under
``dont_touch``, and the datapath's checker asserts that every copy equals its
source. The per-lane flops add about 3,000 registers and 2,000 um² to the
384-lane engine.

The top met the clock after two changes to the RTL, each measured by
``make build/synth/top/summary.txt``:

- Before them the top missed by 13.1 ps of netlist slack (estimate +20.0 ps),
  in two runs alike. All 15 failing endpoints were transposer cells of
  ``u_rrc.u_tps``, reached from ``fill_half_q`` through select trees of
  fan-out 136 to 149 that synthesis left unbuffered. Each transposer row now
  runs its own copy of ``fill_half_q``, ``full_q`` and ``fill_count_q``, and
  its cells read only the row's copy, so the write enables fan out inside a
  row. Synthesis joins registers that are equal from reset on, so the copies
  and their sources carry the ``dont_touch`` attribute, and all 48 copy bits
  are in the netlist. The checker of ``mz_rrc`` asserts that every copy equals
  its source.
- The top then missed by 51.6 ps (estimate +15.6 ps) on 19 endpoints, all on
  ``act_addr_q`` of the DMA write splitters (14) and read splitters (5),
  while the worst transposer endpoint had +339.5 ps. The burst take of the
  arbiter reached that register through the fire, free and load terms of
  ``mz_dma_split`` in turn, each read by every field of the active request.
  Each field is now formed for a burst that fires and for one that does not,
  and the take selects last. The registers and their next values are
  unchanged, which eqy proved for the splitter with and without the hazard
  hold, in a check run once by hand and not kept as a make target. After this
  change the worst transposer endpoint has +373.8 ps and the worst splitter
  address +235.0 ps.

The transposer and the DMA splitter keep their cycle behaviour. The first
synthesis with the transposer change took 29 minutes of wall time on the
loaded machine. A second, with both changes, was stopped after 9 minutes by
the out-of-memory killer, and the run of the table above followed it.

Before the first attempt the top missed the clock by 99.7 ps and the engine
at 384 lanes by 87.7 ps. The first attempt made these changes to the RTL,
which are kept:

- The TBM adds each code-block offset to the low 32 bits of its 64-bit address
  and takes the high half from the base or from the base plus one, which
  stage C prepares, by the carry of the low sum.
- The edge queue chooses its next head before the head register, so the head
  fields leave a flop rather than a 2:1 select driven by a register of large
  fan-out.
- The CRC shifts a beat by 128 − n as one fixed step and the complement of the
  low bits of n, with n = 128 passed straight, so the bit count reaches the
  shifter without a subtractor.

That left the top at −21.1 ps on the queue registers of the JFE and the
engine at 384 lanes at −37.5 ps on the APP write address. The second attempt
had synthesis build the buffer trees of signals read by 32 or more data pins
of registers and macros. It cleared the APP write address, but the read
address tree then loaded the edge queue's head, and the engine fell to
−63.2 ps and the top to −78.8 ps, so the setting was dropped.

The third attempt closed the paths of the JFE and the engine:

- The APP write address is chosen a cycle ahead, between the stage before
  the write in the write-back sequencer (``p1``) and in the load pipeline
  (its second stage), and registered in the engine's control. The macro address pins are then driven
  by a flop and not by a select behind the write enable. The write itself
  keeps its cycle.
- The JFE keeps its fetch index + 1 and the wrap flag in registers loaded
  from the index's next value, so the next index that enters the ring address
  sum is a select of flops.
- The ``sq_base_up_q`` and ``cq_base_up_q`` registers take base[63:22] + 1
  from the base register, a cycle after a base write, and no longer from the
  write decode and byte merge. A ring base can be written only while its
  queue is disabled, and enabling takes a later write, so no descriptor fetch
  sees the old value. A queue halted by a fetch error could then still write
  completions while its ring was moved, so the completion address takes the
  base from a copy of ``CQ_BASE`` of the same cycle as ``cq_base_up_q``. Base
  writes are now refused while the queue holds a job, so the copy always
  equals ``CQ_BASE`` when a completion address is formed. It is kept because
  the top without it missed the clock by 332.1 ps on the netlist slack of an
  unrelated DMA write path in one run of ``make build/synth/top/summary.txt``.
- The descriptor check registers the segment K' − L in every busy step and
  multiplies C by that register. The product of the last step is unchanged
  because C and K' hold for the whole check, so the check still takes eight
  steps.

No cycle count of the engine or the JFE changes. The engine suites check every
iteration against the model's schedule, and the top tests of single and
multiple code blocks, registers, descriptor checks, a full completion ring and
latency pass as before.

A fourth change kept the rate matcher's column length and the bits taken per
row in registers loaded a column and an emit ahead, which closed its column
walk (−284.1 ps before). That left the top at −20.2 ps (estimate +2.3 ps) on
four endpoints in three groups, which the fifth attempt closed:

- The DMA read splitter increments the page number of its address
  (``u_dma.u_rd.g_client[1].u_split.act_addr_q``, −20.0 ps) in two halves of
  26 bits, and the carry of the low half selects the high half or the high
  half plus one. Synthesis had built the single 52-bit increment as a chain.
- The JFE keeps ``CQ_TAIL`` + 1 and its wrap flag in registers, as it does
  for the fetch index. The room of a completion ring (``cq_room_q``, −18.5 ps)
  is worked out both for a tail that advances and for one that holds, and the
  advance from the completion response, which arrives late, selects between
  the two last.
- The encoder loader no longer clears its window count
  (``u_enc.u_load.window_count_q``, −20.2 ps) when it takes a block. The
  count is already zero then, because the payload state ends only with an
  empty window, so the block take and the drop of queued blocks behind it
  leave the path.

No cycle count changes. The DMA splitter was proved equal to its previous
RTL by eqy, with the hazard hold built in. The 16 encoder tests give the same
cycle counts as before the change. The DMA test of outstanding reads and the
top tests ``single_cb``, ``multi_cb``, ``cq_full``, ``harq_hazard_hold``,
``read_stall``, ``enc_graphs``, ``q0_preempt``, ``desc_checks`` and
``perf_latency`` pass, the last with 3,660 cycles as before.

The synthesis of the top took 5 to 21 minutes of wall time on a shared
machine, as its load varied, and that of the engine at 384 lanes up to 10.
The run of the top reports a peak of 4.4 GB. In the fifth attempt four runs
of the top were stopped by the machine's out-of-memory killer while other work
ran, before the one that gave the figures above.

Soft readout
~~~~~~~~~~~~

The engine's soft readout was synthesized alone, without the top, by
``make build/synth/engine_384/summary.txt`` and
``make build/synth/engine_96/summary.txt``, on the tree of commit 0f82c12
and, for comparison, on a copy of the tree before the change (commit
819bee3), on a machine shared with other work. The copy gave the figures of
the table above again.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Registers
     - Netlist slack (ps)
     - Estimate slack (ps)
   * - Engine, 384 lanes, before
     - 509,947
     - 97,152
     - +228.7
     - +65.1
   * - Engine, 384 lanes, with the soft readout
     - 546,262
     - 103,032
     - +2.3
     - +46.7
   * - Engine, 96 lanes, before
     - 156,446
     - 30,697
     - +113.4
     - +8.2
   * - Engine, 96 lanes, with the soft readout
     - 180,449
     - 36,575
     - +60.0
     - +35.7

Both engines still meet the clock with no failing endpoint. The soft readout
adds about 5,880 registers: the gather register and the chunk queue at 8-bit
values, and their counters. Its own worst path starts at
``mz_eng_so_ready_i`` and reaches the chunk queue with +517 ps of netlist
slack (estimate +152 ps) at 384 lanes. The worst netlist path of the 384-lane
engine now runs from the hard-bit packer's ``out_nbits_q`` into the CRC of
``mz_dct_ed`` (+598.6 ps before), and that of the 96-lane engine from
``iter_finished_q`` into the edge sequence's ``base_q``. Neither path was
changed, so the move comes from the way synthesis builds the larger design.
The worst estimate at 384 lanes runs from ``s4_valid_q`` into the check
processors' ``release_p1_q``. The top was not synthesized with the soft
readout, and its estimate slack of +0.7 ps leaves it little room.

Code-block groups
~~~~~~~~~~~~~~~~~

With code-block groups in, the first ``make synth`` of the top gave
-378.2 ps of netlist slack (estimate +5.5 ps) on 146 endpoints, all in TBM's
CBG logic: the write enables of the group table's register files behind an
x1 cell with 33 loads, the reads of the group-end and job-field arrays from
DSP's parameter request, and the merge into the context to write. TBM's
table writes were then taken from registers a cycle later, the slot to merge
was chosen a cycle ahead of its read, and each slot sees DSP's request a
cycle late. The cycle counts of jobs without ``CBG_EN`` did not change
(``top_perf_latency`` 3,660 cycles, ``top_perf_throughput`` 3.559 and
2.832 Gb/s).

The next build gave -20.4 ps (estimate +19.9 ps) on 29 endpoints, none in
TBM. They start at the head pointer of the encoder's loader queue in
``mz_enc_jobs``, an x1 register with 39 loads, and end at the job slots'
byte and block positions and the reader's reservation. A second attempt kept
the head position once per queue entry. That build gave -130.6 ps on a path
from the same queue through the preemption decision to the command's bit
offset, so the change was taken back. The 384-lane engine gave +301.4 ps
(estimate +17.0 ps) in each build.

A third change to the queue takes the head pointer out of the preemption
decision:

- Each flight entry has a valid bit of its own, and the head is also kept
  one-hot. The live entries of the job in slot 0, the first of them, the
  entries that keep a job's skip and the live count of slot 0 are read from
  the entries where they are stored, and their order comes from the one-hot
  head. Only the checker's ordered view of the queue still reads the head
  pointer, and it is not synthesized.
- The command register takes an emit as its outer select and a skip as the
  inner one. Emit and skip never come in the same cycle, and the skip is
  decided after the drop, so it now drives the last select.

The checker of ``mz_enc`` asserts that the one-hot head, the tail and the
valid bits agree with the head pointer and the count. No cycle count
changes. The 17 encoder tests give the same counts as the RTL before
(``make enc-throughput`` 326 and 1,211 cycles per block), and the top tests
``enc_preempt``, ``enc_abort``, ``enc_cbg``, ``enc_cbg_preempt_abort``,
``enc_back_to_back`` and ``reads_max`` pass. This tree also holds SOR's
change to its arrival order. The top part of ``make synth``
(``make build/synth/top/summary.txt``) then met the clock:

.. list-table::
   :header-rows: 1

   * - Design, built at 2,344 ps
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Top, default build
     - 1,651,462
     - 783
     - +101.3
     - +31.9
     - 0

The endpoints that failed before now have +461.9 ps (``slot_byte_q``),
+467.4 ps (``slot_cb_q``) and +523.5 ps (``u_rd.reserved_q``), and the worst
endpoint in ``mz_enc_jobs`` has +231.9 ps (the read's beat count, from
``sel_q``). The worst netlist path runs from the rate matcher's output
address (``u_rmt.u_out.out_addr_q``) into its write request's address, and
the worst estimate through the rate matcher's column walk
(``u_rmt.u_walk.count_q`` into ``reserved_q``). The run took 6 minutes of
wall time and reports a peak of 6.0 GB. The engine part of ``make synth``
(``make build/synth/engine_384/summary.txt``), run on the same tree, gave
+301.4 ps (estimate +17.0 ps) as before, and the check of ``make synth``
over the two builds passes.

``make gls GLS_SYNTH=build/synth/top`` ran ``single_cb``, ``cbg_retx`` and
``enc_cbg`` on this netlist, each from unknown registers and macros. All
three passed against the model (in 69, 130 and 139 s), and none of the 19
control outputs was unknown in the 1,558, 4,743 and 9,191 cycles read after
the reset's release. ``cbg_retx`` and ``enc_cbg`` are not in the default
``GLS_TESTS`` and were named on the command line.

The grouping of code blocks then moved into one shared divider
(``mz_cbg_divide``), which JFE, TBM and ENC instantiate in place of their
own divisions. It takes two 5-bit compare-and-subtract steps a cycle. ``make
synth`` on that tree gave:

.. list-table::
   :header-rows: 1

   * - Design, built at 2,344 ps
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Top, default build
     - 1,654,577
     - 783
     - +129.3
     - +29.8
     - 0
   * - Engine, 384 lanes
     - 556,295
     - 195
     - +301.4
     - +17.0
     - 0

No endpoint of the three dividers is among the 5,000 worst of the top, the
last of which has +616.4 ps. The worst netlist path is still the rate
matcher's output address, and the worst estimate runs from ``u_rrc.prm_q``
into ``u_rrc.row_len_q``. The top reports a peak of 5.8 GB.

The final RTL of this tree (commit 4cae36c) adds TBM's rule for an abort
that finds every block of a CBG job completed and the prefixed ports of the
decoder's submodules. ``make synth`` on it gave the top +182.6 ps of netlist
slack and +66.3 ps of estimate (1,647,376 cells, 783 macros, no failing
endpoint), with its worst netlist endpoint in the job front end's ring room
(``u_jfe.u_regs.g_queue[5].cq_room_q``) and the estimate's in
``u_rrc.row_len_q``, and the engine +301.4 ps (estimate +17.0 ps). ``make
gls GLS_SYNTH=build/synth/top GLS_TESTS="single_cb cbg_retx enc_cbg"`` on
that netlist passed all three against the model, and none of the 19 control
outputs was unknown in the 1,558, 10,452 and 9,199 cycles read after the
reset's release. ``make pnr`` on the same commit gave the figures of the
layout below again.

The exception on ``rst_n`` was then narrowed to the asynchronous pins, and
the faults of review rows F1 to F8 of ``doc/design_review.rst`` were mended
(the fetch index of the job front end, the DMA's write error per ID and
client, TBM's context address and the engine's count of APP lane writes).
A first build of the top with the narrowed exception, on the RTL before the
mends, gave +25.0 ps of netlist slack and +16.4 ps of estimate (1,654,006
cells), its worst path running from ``rst_n`` through 13 gates into
``act_addr_q`` of a write splitter of the DMA. ``make synth`` on the mended
RTL (commit f8f4302) gave:

.. list-table::
   :header-rows: 1

   * - Design, built at 2,344 ps
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Top, default build
     - 1,653,579
     - 783
     - +143.1
     - +77.4
     - 0
   * - Engine, 384 lanes
     - 556,600
     - 195
     - +116.7
     - +15.6
     - 0

The top's worst netlist path runs inside SOR (``u_sor.row_e_q`` into
``ctx_row_q``). Of its 5,000 worst endpoints 2,586 start at ``rst_n``, the
worst of them with +181.9 ps, again into ``act_addr_q``. The spread between
the two builds of the top is larger than the change of the RTL, as before.
``make gls GLS_SYNTH=build/synth/top GLS_TESTS="single_cb cbg_retx enc_cbg
wr_err_split"`` on that netlist passed all four against the model, and none
of the 19 control outputs was unknown in the 1,558, 10,452, 9,199 and 3,770
cycles read after the reset's release.

Layout
------

``make pnr`` lays out the decoder engine at 96 lanes (84 macros) on ASAP7 at
2,604 ps with the stock OpenROAD flow, and proves the synthesized and the
routed netlists equal to the RTL. The settings are in ``syn/pnr/config.mk``,
the macro placement in ``syn/pnr/macro_place.tcl`` and the constraints in
``syn/pnr/mz_dec_engine.sdc``. We time setup and hold at WC and BC on the
extracted wires. The reset's paths into asynchronous pins are false paths
until the clock tree step, where ``syn/pnr/reset_timed.tcl`` takes the
exception back, so recovery and removal are timed at sign-off.
``syn/pnr/signoff.tcl`` writes the figures, and ``make pnr`` fails on an open
net, a router DRC violation, a negative slack at either corner, an XOR2 or
XNOR2 input not timed at BC, a missing GDS or an equivalence check that does
not pass.

The equivalence checks let an x of the RTL take no value of its own choosing:
the netlist must agree whatever the x holds. This needs RTL that reads no
array past its end, so the edge generator's tables are padded with zeros to
every index their counters can form, and the check processors, the write-back
sequencer, the scoreboard and the check memory's valid bits read through
copies padded to every bank, slot or address number. The only x sources left
in the engine's reference are the unselected defaults of parallel
selections, which nothing reads. The synthesized 96-lane engine was proved
equal to the RTL this way (``make build/pnr/equivalence_synthesized/exit_code``,
exit code 0). The layout and the routed netlist's check were not run again
after this change, so the layout figures below still come from the earlier
checks, which let such an x take any value.

Floorplan
~~~~~~~~~

The die is 500 by 500 um with the core 2 um inside it. Every macro keeps
orientation R0, so its pins lie on its left edge, and no two pin edges face
each other.

- The 15 check-message RAMs stand in two rows 6 um inside the core, columns 0
  to 7 along the top edge and 8 to 14 along the bottom, each with a channel
  of standard cells on its left (29 um wide at the top, 38 um at the
  bottom).
- The register files stand in 18 stacks along the middle, nine above the
  middle line and nine below, 55 um apart. A stack holds the three rows of one
  APP column and one Q column. The upper stacks take APP and Q columns 0 to
  8, the lower ones the rest, so each stack sits in a 47 um channel among the
  check processors of its lanes, with the shifter between the two halves.
- Rows stop 4 um short of every macro (``MACRO_ROWS_HALO_X``), which keeps
  cells out of the way of the pin wires.

The APP files (``fakeregfile_128x64``) draw their M4 supply rails 0.024 um
from the pin column, inside the 0.072 um that M4 keeps from wide metal. The Q
files start their rails 0.072 um from the pins and have no such fault. Where
the router reaches an APP pin from a track that crosses or grazes the pin
column, the via and wire there cannot clear the rails. The first hand
floorplan let the placement command snap each macro, and the router stopped
after four rounds with 91 violations, every one at APP files whose pins an M3
track crosses. Placing all files on the M3 grid alone moved the fault to the
stacks with an M5 track 0.004 um left of the pins, and that run was stopped at
2,187 violations. Only the stacks with the M3 tracks 0.007 um left and 0.029
um right of the pin column and the M5 tracks 0.016 um left and 0.032 um right
stayed clean in both runs, so every register file is now placed exactly at
such an x (0.124 um plus a multiple of 0.144 um), with its bottom edge on a
multiple of 0.048 um to keep its pins on M4 tracks.

.. list-table:: Router violations of the hand floorplans, by rule and layer
   :header-rows: 1

   * - Floorplan
     - Rule and layer
     - APP files
     - Q files
     - Check-message RAMs
     - Elsewhere
   * - Snapped by the placement command, after four rounds
     - metal spacing M4, M6
     - 37, 1
     - 0
     - 0
     - 0
   * -
     - end of line M4, M5, M6
     - 21, 2, 1
     - 0
     - 0
     - 0
   * -
     - end-of-line keep-out M4, M5, M6
     - 4, 4, 2
     - 0
     - 0
     - 0
   * -
     - cut spacing V4, V5
     - 13, 1
     - 0
     - 0
     - 0
   * -
     - short M4
     - 5
     - 0
     - 0
     - 0
   * - On the M3 grid alone, stopped in the sixth round
     - spacing to fixed shapes M4
     - 2,035
     - 0
     - 0
     - 0
   * -
     - same-net spacing M4, V3, V4, V5, V6
     - 40, 3, 50, 25, 3
     - 0
     - 0
     - 0
   * -
     - metal spacing M5, V4
     - 26, 3
     - 0
     - 0
     - 0
   * -
     - short M3, M5
     - 1, 1
     - 0
     - 0
     - 0

Port timing
~~~~~~~~~~~

The SoC clocks the units around the engine from a tree balanced with the
engine's own, so a port's delays (781 and 20 ps on inputs, 781 and 0 ps on
outputs) count from the clock as it reaches a register of the engine, the
clock pin of ``u_dct.abort_in_q`` (``set_input_delay -reference_pin``). The
reference follows the tree at each corner. We tried two other forms first:

- Timed against the clock at the port, with no tree before it, the 20 ps
  minimum input delay had layout add about 27,000 hold buffers on input
  paths.
- A virtual clock with a source latency of 470 ps, the length of the tree at
  WC, cannot follow the tree at BC, which is far shorter. Layout then padded
  the outputs for hold at BC (the worst, ``mz_eng_res_ed_iter_o[4]``, at
  -115.7 ps before repair) and added 9,844 hold buffers by global route.

With the reference pin, the repair log names as the worst hold endpoints the
write data pins of the macros and the input registers of the input buffer
(``ib_q``), whose hold time at WC exceeds the 20 ps input delay plus skew.

Figures
~~~~~~~

The figures below are those of ``make pnr`` after the third hand floorplan
(the first two are above), read from ``build/pnr/summary.txt``. The first
column is the RTL before the decoder control was split and its fallback
changed, where ``make pnr`` passed from an empty build folder in 15.5 minutes
of wall time on a lightly loaded machine. An earlier layout of that RTL and
floorplan, on a loaded machine, took 1,177 s in the flow and gave the same
database at every stage and the same figures. The second column is the RTL
of this tree, laid out from an empty build folder on a clean clone of commit
1b2a641, where ``make pnr`` passed in 465 s of wall time on six cores of a
machine whose other two ran a two-core CI run. A layout of commit 5ac0a16,
whose engine RTL, constraints and scripts are the same, took 900 s on a
machine that also ran a synthesis of the top and gate-level runs, and gave
the same figures in every row but the run time. An earlier layout of the
same engine RTL, before the engine's checkers left its file list, gave a
setup slack of +375.1 ps at WC and +679.8 ps at BC, hold slacks of +25.7 and
+14.7 ps and 5,247 hold buffers, so the slacks and the buffer count differ
from one layout to the next. Slacks and clock figures are on the wires extracted after
routing. Latency is the clock arrival at the register and macro clock pins at
WC, and skew the largest between two registers joined by a path, over both
corners.

.. list-table::
   :header-rows: 1

   * - Figure
     - Earlier RTL
     - This tree
   * - Die and core
     - 500 x 500 um, core 245,845 um2
     - 500 x 500 um, core 245,845 um2
   * - Utilization (cells and macros over the core)
     - 34.5 %
     - 34.6 %
   * - Standard cells (without taps, end caps and fillers) and macros
     - 181,475 and 84
     - 185,587 and 84
   * - Clock tree latency at WC
     - 431.2 to 487.2 ps
     - 388.7 to 463.4 ps
   * - Clock skew (setup, hold)
     - 50.2 ps, 47.0 ps
     - 61.6 ps, 61.6 ps
   * - Worst setup slack, WC and BC
     - +576.8 ps, +792.0 ps
     - +638.8 ps, +814.4 ps
   * - Worst hold slack, WC and BC
     - +52.3 ps, +10.7 ps
     - +37.8 ps, +12.3 ps
   * - Hold buffers
     - 3,074 (1,446 after the clock tree, 1,628 after global route)
     - 6,368
   * - Router DRC violations, open nets
     - 0, 0
     - 0, 0
   * - GDS
     - written (286 MB)
     - written (287 MB)
   * - Equivalence with the RTL, synthesized and routed netlist
     - proved for both (exit code 0)
     - proved for both (exit code 0)
   * - Run time (wall)
     - 15.5 minutes: synthesis 44 s, layout flow 510 s (detailed route
       143 s), equivalence 151 s (synthesized) and 168 s (routed)
     - 465 s on six cores of a shared machine

The worst setup path at WC runs from the reset input to
``u_ddp.ed_thr_q[7]``, and the worst hold paths at BC also start at the
reset input. At BC the tree is about 265 to 285 ps
long in the sign-off hold paths.

The fast-corner library gives each XOR2 and XNOR2 cell a third,
unconditional group from each input beside the two conditional ones, and the
slow-corner library has none. The router's timer maps the conditional groups
onto the cell and passes the third by, which was earlier taken for a dropped
arc. The unconditional group is the envelope of the conditional ones, so no
early arrival is lost. ``signoff.tcl`` takes the first 20 cells of each such
master, and every input of them that has a hold path at WC must have one at
BC, with arc delays below three quarters of those at WC. An input without a
hold path at WC is not counted. In the layout of this tree 98 inputs were
checked and none was untimed.

The engine's count of APP lane writes (review row F10) and the narrowed
reset exception of ``syn/mz.sdc``, which the layout's synthesis also reads,
changed the laid-out block. ``make pnr`` on commit 40a6183, from an empty
build folder, passed with setup slacks of +466.2 ps (WC) and +730.3 ps (BC),
hold slacks of +28.8 and +10.1 ps, no router violation and no open net,
both netlists proved equal to the RTL, 215,194 cells and 84 macros at 36.3 %
utilization, a clock tree of 409.1 to 502.1 ps with 75.0 ps of setup skew,
4,307 hold buffers and 86 XOR inputs checked at BC. A layout of commit
0cdafb4, whose engine differs only by a define that it does not read, gave
the same figures. The worst setup slack at WC is 216.6 ps below that of the
layout before, which is within the spread seen between layouts of one RTL
above, but it was not traced to a path. No ECO or metal patch belongs to
this layout or to the ones before it.

The detailed router peaks at 3.6 GB. The machine's out-of-memory killer ended
several earlier runs, and ``PNR_RESUME=1`` continues from the last finished
stage.

Notes
-----

- The 64 receive-buffer lanes of ``u_rrc`` are arrays of exactly 4,096 bits
  (512 by 8). The wrappers map arrays from 4,096 bits up onto macros, so each
  lane is one ``fakeram_512x8``.
- Nets that synthesis leaves to layout (the reset, wide selects and macro
  addresses) exceed the slew and capacitance limits of the library in every
  netlist. Layout buffers them.
- Hold is not timed here. The layout times it (see above).
