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

The only exception is a false path from ``rst_n``. It applies while the
environment variable ``MZ_BEFORE_PLACEMENT`` is set, because the reset net has
no buffers before placement. Synthesis sets the variable. Layout must drop the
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
     - APP (272 by 960)
     - 45 ``fakeregfile_128x64`` (3 rows of 15)
   * -
     - Q (64 by 1,152)
     - 18 ``fakeregfile_64x64``
   * - Engine, 384 lanes
     - check messages (46 by 14,592)
     - 57 ``fakeram7_64x256``
   * -
     - APP (68 by 3,840)
     - 60 ``fakeregfile_128x64``
   * -
     - Q (64 by 4,608)
     - 72 ``fakeregfile_64x64``
   * - Top, default build
     - two engines at 384 lanes
     - 378, as above
   * -
     - DSP buffers, 4 of 68 by 3,072
     - 48 ``fakeram7_256x256``
   * -
     - receive buffer lanes, 64 of 512 by 8
     - 64 ``fakeram_512x8``
   * -
     - DMA write staging, 2 of 128 by 576
     - 18 ``fakeregfile_128x64``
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

The engine at 96 lanes thus holds 78 macros, the engine at 384 lanes 189 and
the top 554. The synthesized top has 553, because one column of the TBM job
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

Figures of the RTL as committed. The engine at 384 lanes and the top were
measured by ``make synth``, and the engine at 96 lanes by ``make synth
ENGINE_LANES=96``. Cells exclude the macros.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Engine, 96 lanes
     - 145,387
     - 78
     - +179.2
     - +37.6
     - 0
   * - Engine, 384 lanes
     - 468,131
     - 189
     - −37.5
     - +143.0
     - 420
   * - Top, default build
     - 1,234,462
     - 553
     - −21.1
     - +2.4
     - 47

The clock is missed after two attempts. Before them the top missed it by
99.7 ps and the engine at 384 lanes by 87.7 ps. The first attempt changed the
RTL, and its changes are kept:

- The TBM adds each code-block offset to the low 32 bits of its 64-bit address
  and takes the high half from the base or from the base plus one, which
  stage C prepares, by the carry of the low sum.
- The edge queue chooses its next head before the head register, so the head
  fields leave a flop rather than a 2:1 select driven by a register of large
  fan-out.
- The CRC shifts a beat by 128 − n as one fixed step and the complement of the
  low bits of n, with n = 128 passed straight, so the bit count reaches the
  shifter without a subtractor.

None of these changes a cycle count. The engine suites check every iteration
against the model's schedule, and ``make latency`` and ``make throughput``
print the same figures as before.

The paths left after the first attempt are these:

- In the top, only the queue registers of the JFE fail. The submission ring
  address ``sq_addr_q`` of each queue (−21.1 ps) takes the next head pointer,
  with its 16-bit increment and its compare with the ring size, into the
  16-bit offset sum, whose carry then selects 42 high bits. The
  ``sq_base_up_q`` registers (up to −15.4 ps) take a 42-bit increment behind
  the register write decode and the byte merge, and ``cq_base_up_q``, of the
  same form, has 37.1 ps to spare. A product of the descriptor checks
  (``product_q`` of ``u_check``) misses by 2.4 ps.
- In the engine at 384 lanes, every failing endpoint is an address pin of the
  APP array's row of 60 macros. The write address is chosen between the
  decoder's writes and the input load by one gate, which drives all 60 pins
  without buffers. The estimate, which counts the buffers that layout will
  add, times no path of the engine below +143.0 ps.

The second attempt had synthesis build the buffer trees of signals read by 32
or more data pins of registers and macros, so that the netlist held the
address trees of the macro rows. It cleared the APP write address, but the
read address tree then loaded the edge queue's head. The head's APP address
also selects the stored rotation and the pending bit of its word among 68,
is compared with the last write address, and feeds two ripple sums into the
right rotation amount of the shifter (``s1_right_q`` of the datapath). The
engine at 384 lanes fell to −63.2 ps there (estimate +134.5 ps, 2 endpoints)
and the top to −78.8 ps on the same JFE registers (estimate +18.3 ps, 133
endpoints), so the setting was dropped. The engine at 96 lanes gave +247.0 ps
(estimate +55.2 ps) with it. These figures were measured by ``make synth`` and
``make synth ENGINE_LANES=96`` with the setting in place.

The synthesis of the top took 5 to 21 minutes of wall time on a shared
machine, as its load varied, and that of the engine at 384 lanes up to 10.

Notes
-----

- The 64 receive-buffer lanes of ``u_rrc`` are arrays of exactly 4,096 bits
  (512 by 8). The wrappers map arrays from 4,096 bits up onto macros, so each
  lane is one ``fakeram_512x8``.
- Nets that synthesis leaves to layout (the reset, wide selects and macro
  addresses) exceed the slew and capacitance limits of the library in every
  netlist. Layout buffers them.
- Hold is not timed here, and no layout has been run on these netlists.
