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

The engine at 384 lanes and the top were measured by ``make synth`` on the
RTL as delivered, and the engine at 96 lanes by ``make synth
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
     - 154,256
     - 645
     - 159.1
     - 147.9
     - 0
   * - Engine, 384 lanes
     - 469,986
     - 381
     - −87.7
     - 31.3
     - 55
   * - Top, default build
     - 1,248,948
     - 1,778
     - −99.7
     - 0.9
     - 107

The clock is missed after two attempts, and the miss stands in the README's
known issues. The first round of fixes took the top from −181 ps to the
figures above by splitting the code-block address sums of the TBM over two
stages, holding the edge queue's head in registers and keeping the
descriptor fetch address per queue in a register. The worst paths left are:

- the 64-bit address sum of the TBM's last parameter stage (−99.7 ps), and
  the per-queue fetch address of the JFE (−92.8 ps), both ripple adders in
  one cycle;
- in the engine, the CRC register fed from the hard-bit packer's bit count
  (−87.7 ps) and the edge queue's head into the shifter's first stage
  (−80.3 ps).

The synthesis of the top takes about 5 minutes of CPU time and 6 GB of
memory.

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
     - 114 ``fakeram7_64x256``, 804 ``fakeram_32x46``, 64 ``fakeram_512x8``,
       626 ``fakeregfile_32x46``, 152 ``fakeregfile_64x64``,
       18 ``fakeregfile_128x64``

Notes
-----

- The 64 receive-buffer lanes of ``u_rrc`` are arrays of exactly 4,096 bits
  (512 by 8). The wrappers map arrays from 4,096 bits up onto macros, so each
  lane is one ``fakeram_512x8``.
- Nets that synthesis leaves to layout (the reset and wide selects) exceed the
  slew and capacitance limits of the library in every netlist. Layout buffers
  them.
- Hold is not timed here, and no layout has been run on these netlists.
