Synthesis
=========

The block is synthesized and timed at the ASAP7 slow corner by ``make synth``.
The target builds two designs with ``MZ_ASAP7_MACROS`` defined, so that every
array over 4,096 bits is mapped onto the platform's fakeram and fakeregfile
macros:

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

Slack
-----

Two worst setup slacks are given for each build, and a build meets the clock
only when both are positive:

- The netlist slack times the synthesized netlist with ideal clocks and wire
  loads by fan-out, before layout repairs it. Nets of moderate fan-out are timed
  without buffers, so a path into the enables of a row of macros looks worse
  here than it will after repair.
- The estimate slack is the synthesis tool's own estimate of the layout, with
  wires, clock tree and port buffers.

Results
-------

The engine at 96 lanes and the top were measured by
``make synth ENGINE_LANES=96``, and the engine at 384 lanes by ``make synth``,
on the RTL of commit c16f6a0. Cells and registers exclude the macros.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Registers
     - Macros
     - Cell area (um2)
     - Macro area (um2)
     - Netlist slack (ps)
     - Estimate slack (ps)
     - Failing endpoints
   * - Engine, 96 lanes
     - 150,318
     - 26,883
     - 645
     - 21,079
     - 49,131
     - 89.8
     - 21.1
     - 0
   * - Engine, 384 lanes
     - 465,873
     - 84,248
     - 381
     - 63,923
     - 123,772
     - −60.7
     - 13.3
     - 57
   * - Top, default build
     - 2,223,628
     - 501,658
     - 1,714
     - 316,793
     - 314,081
     - −65.0
     - 148.0
     - 121

The synthesis of the top took 276 s of CPU time and 6 GB of memory, the engine
at 384 lanes 94 s and the engine at 96 lanes 32 s.

The macros of each build are listed below. The layout of the 96-lane engine
needs the first three in ``ADDITIONAL_LEFS``.

.. list-table::
   :header-rows: 1

   * - Design
     - Macros
   * - Engine, 96 lanes
     - 438 ``fakeram7_64x25``, 189 ``fakeregfile_32x46``, 18 ``fakeregfile_64x64``
   * - Engine, 384 lanes
     - 57 ``fakeram7_64x256``, 252 ``fakeregfile_32x46``, 72 ``fakeregfile_64x64``
   * - Top, default build
     - 114 ``fakeram7_64x256``, 804 ``fakeram_32x46``, 626 ``fakeregfile_32x46``,
       152 ``fakeregfile_64x64``, 18 ``fakeregfile_128x64``

Missed paths
------------

The 384-lane engine and the top miss the clock in netlist timing on the paths
below. The estimate calls both builds met, but the clock counts as missed until
the RTL is changed or a layout shows the paths met.

.. list-table::
   :header-rows: 1

   * - Start and end
     - Worst slack (ps)
     - Logic on the path
   * - ``u_dct.tag_valid_q[1]`` (which also stands for ``u_ddp.s1_valid_q``)
       to ``ce_in`` of the 57 ``fakeram7_64x256`` columns of ``u_ddp.u_cm``, in
       every engine
     - −65.0 (top), −60.7 (engine)
     - The enable of the check-message RAM: three gates, the last two each
       driving about 58 macro pins (310 fF, 2.2 ns slew)
   * - ``u_dsp.u_ing.cur_job_q`` to ``u_dsp.u_ing.drain_count_q``
     - −4.7 (top)
     - Cancel pick by lowest queue, select of ``head_c`` and ``received_q``,
       8-bit subtract, zero test and the drain entry load

Notes
-----

- The 64 read buffers of ``u_rrc`` are arrays of exactly 4,096 bits (512 by 8),
  which stay in flops because only larger arrays go to macros. They are
  262,144 of the top's 501,658 registers.
- Nets that synthesis leaves to layout (the reset and wide selects) exceed the
  slew and capacitance limits of the library in every netlist. Layout buffers
  them.
- Hold is not timed here, and no layout has been run on these netlists.
