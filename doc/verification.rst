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
       decoder against a NumPy transcription of the Decoding section, its
       schedule against ``mz_schedule.py``, the descriptor checks, and job
       cases decoded back to the transport blocks sent
   * - ``regs_header_check``
     - ``sw/mz_ldpc_regs.h`` against ``mz_defs.vh``

Engine testbench
----------------

``dv/engine`` drives one engine with an input-buffer model and checks hard
bits, pass, CRC remainder, syndrome flag, iterations and the APP write count
against the model, and the cycle of every iteration's first read and last
write against the schedule model. Suites: ``eng_sizes`` (all 51 lifting
sizes on both base graphs at 384 lanes), ``eng_lanes96`` and
``eng_lanes192`` (multi-pass layout), ``eng_noisy`` (codewords from py3gpp
at several SNRs, random LLRs, cap of 1, convergence in the last iteration),
``eng_harq6`` and ``eng_harq7`` (narrow widths), and ``eng_corner`` (filler
at Zc = 2, the second-reading case R1, resets in mid-decode, aborts, random
start state, backpressure).

Top-level testbench
-------------------

``dv/top`` has a demapper with gaps and backpressure, a memory with random or
fixed latency, reordering between IDs and injected SLVERR, and a host that
writes rings and serves interrupts. Bound checkers hold every AXI, AXI4-Lite
and stream handshake, the burst rules and outstanding limits, per-queue
completion order and the interrupt levels. The unit checkers in ``rtl`` are
bound in the same runs.

.. list-table::
   :header-rows: 1

   * - Tests
     - Cover
   * - ``single_cb``, ``multi_cb``, ``qm_all``, ``rv_all``, ``crc_types``,
       ``zc2_filler``, ``repetition``, ``lbrm_rv3``, ``harq_new_data``
     - the normal path, with variants for 1 and 4 engines, 96 and 192
       lanes, widths of 6 and 7
   * - ``mixed_queues``, ``random_mix``, ``cq_full``, ``q0_preempt``,
       ``read_stall``
     - queue order, priority, full rings, the reserved buffer and engine, a
       saturated read channel
   * - ``bad_desc_drain``, ``desc_checks``, ``desc_tiny_tbs``,
       ``unknown_tag``, ``dup_tag``, ``drain_reuse``, ``unaligned_cb``
     - every descriptor check at its limits, drain entries and held packets
   * - ``slverr_data``, ``slverr_cbs``, ``slverr_cpl``, ``slverr_harq_wr``,
       ``slverr_harq_rd``
     - error responses as the host sees them
   * - ``abort_ingress``, ``abort_walk``, ``abort_decode``, ``stop_idle``,
       ``stop_pending``, ``reset_mid``, ``registers``
     - abort, stop, idle, reset in mid-traffic and the first access after it
   * - ``perf_latency``, ``perf_throughput``
     - the latency and throughput targets (``make latency``,
       ``make throughput``)

Tests for parts not built
-------------------------

These are planned and not written, because the RTL they test does not exist.

- Early decision: a forced wrong decision with a zero syndrome and a bad CRC
  that must fall back (DR11), termination off, a decided bit re-enabled by an
  unsatisfied check and written as s T0 + R_new without a new decision (R3),
  a fallback that uses up the cap, and the APP write count against the model
  over 50 blocks.
- Encoder and rate matcher: C = 1 with CRC16 and C > 1 with CRC24A against
  nrCRCEncode and nrLDPCEncode (DR13), and the rate-matched stream against
  the model.

Mutants
-------

``dv/mutants.tsv`` holds thirty one-line faults drawn once by
``scripts/mutants.py draw`` (lines picked with shuf, half in control logic,
operators from a fixed list). They are deliberate test bugs, planted only in
copies of the committed tree by ``make mutants``. A row names the make target
that must fail on it. A copy that does not compile is a build error, never a
kill. Rows that survived their tests and were then proved equal to the
product by eqy are marked ``eqy``. Two rows are waived with their reasons,
and the rows that still survive are listed in the README's known issues.
