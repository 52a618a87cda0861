Known issues
============

This is the one list of what is missing, failing or below target. Each entry
is one line and a reason. A failing test listed here is also in
``dv/tests/expected_failures.txt``, so it keeps running without failing CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Missing
     - Reason
   * - Irreversible quantizer, ICT at the top level, subband weights
     - fj_dwt has the 9/7 lifting, but fj_cbuild has only the reversible
       quantizer and fj_rdest sets every subband weight to zero, so a 9/7
       frame is coded from unscaled fixed-point coefficients and does not
       match the model. The quantizer's frame-context reader in fj_top is
       tied idle until the step sizes are read.
   * - Precincts below the default size
     - fj_t2 builds packets for one precinct per resolution only, so a frame
       with a precinct exponent below 15 is refused with CONFIG. fj_rate and
       the model already handle smaller precincts.
   * - Tile-parts other than one per tile
     - fj_out writes one tile-part per tile (TPsot 0, TNsot 1).
   * - CLIP in the completion entry
     - No unit tracks clipping per frame, so the completion's ``CLIP`` bit is
       always 0. fj_cbuild still raises the sticky ``CLIP`` event. A 9/7
       saturation in fj_dwt is counted by its checker but raises no event,
       because fj_dwt has no event port.
   * - AXI status after a failed second record read in fj_rate
     - fj_rate has already sent the frame's decision as OK when its second
       read of the records fails. It then keeps no pass of the remaining
       blocks, so the codestream stays within budget, and pulses the poison
       report, but the completion says OK. Reporting AXI needs an error flag
       on ``block_keep_t`` that fj_t2 turns into a FRAME_END with AXI.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``coder_gap``
     - A coder starts its next job 25 cycles on average and 51 at most after
       the last coefficient of the previous one, against a bound of 16. The
       fetch and scan pipeline restarts for every job, and fj_mq takes the
       next job only after the previous job's drain and record writes.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target or check
     - State
   * - throughput target (1.75 input samples per cycle, four channels, 9/7)
     - Not measured. The irreversible path is incomplete and the top-level
       tests run one channel. On lossless frames of one channel the block
       reaches 0.43 to 0.55 input samples per cycle (``top_lossless`` seeds
       2, 4 and 5, from the first descriptor to the last completion), which
       says little about the target's configuration.
   * - rate and quality targets
     - Not measured, for the same reason. Trimming runs and matches the model
       at the unit level (``rate_unit``) and at the top level
       (``top_trim``).
   * - fairness target with a held-full ring or pure-noise input
     - Not measured at the top level. The dispatch share target is met at
       the unit level (``sched_fairness``).
   * - timing of fj_rate
     - ``make synth`` on the test wrapper of fj_rate misses 575 MHz at the
       slow corner by 206 ps after two rounds of pipelining (273 ps before).
       The worst path is now a 32-bit precinct counter that synthesis builds
       as a ripple chain, then the remaining 41-bit compares and sums of the
       trimming search and the histogram's group totals. fj_t2 (5 ps), fj_out
       (2 ps) and fj_dwt with the 9/7 path (20 ps) meet the clock by small
       margins, measured the same way. The whole design with the back end has
       not been synthesized.
   * - fj_rate speed
     - 92 to 99 cycles per block over both record reads at 400-cycle latency
       (``rate_unit``), with eight hull engines. The record reads, one pass
       entry per cycle and eight cycles per hull pop set it.
   * - fj_t2 speed
     - About 70 cycles of header building per 64x64 block and 11.2 to 12.8
       output bytes per cycle (``t2_unit`` throughput case). The header
       packer emits one byte per cycle.
   * - CI run time
     - One run of ``.ci/run`` from a clean clone took 39 minutes on an 8-core
       machine loaded by other work, against the aim of about ten. It used 167
       CPU minutes, so a two-core machine would take well over an hour; that
       run has not been made.
   * - coverage
     - Not measured and not in CI.
   * - formal
     - ``make formal`` passes (slot ownership and the dispatch lag bound by
       k-induction, ring reservations by a bounded check of depth 20) but
       is not in CI. The lag bound is proved at a small size only (two
       channels, two coders, one-unit jobs, 6-bit virtual time).
   * - place and route (``make pnr``), equivalence of the routed netlist
     - Not written. ``make synth`` synthesizes and times the design at the
       slow corner.
   * - mutants of fj_rate
     - Drawn into the table (M030, M031), not yet in ``make mutants``.

Runs outside CI
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Run
     - Reason
   * - four-state cases at full length (``make test-long``)
     - CI runs one short case per test bench from X. The full cases would take
       several times the CI limit in four states.
   * - four-state runs from a random start (``make test-long``)
     - Verilator draws a random start state on every seed in CI.
   * - long whole-block runs (``make test-full``)
     - Verilator runs fj_top at about 600 cycles per CPU second, so
       ``top_lossless`` (every test frame, six seeds of about 15 CPU minutes
       each), ``top_corners``, ``top_trim`` and ``top_blockpath`` run outside
       CI. CI runs ``top_short`` (a CONFIG frame, two exact frames with their
       ffmpeg round trips, a reset in mid-frame and accesses in the first
       cycle after it) and ``top_blockpath_small``. Of the long runs,
       ``top_lossless`` seeds 2, 4, 5 and 6, ``top_trim`` seed 2,
       ``top_corners`` seeds 1 and 2 and ``top_blockpath`` seed 1 passed on
       the design as it stands, and ``top_lossless`` seeds 1 and 3 and
       ``top_trim`` seed 1 on an earlier build of the back end.
       ``top_blockpath`` seed 2 has not been run to the end.
   * - measurement runs
     - Throughput and fairness tests run on one seed, in Verilator only.

Weaknesses found by the unit designers and verifiers
-----------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Unit
     - Weakness
   * - fj_ingest
     - Narrow lines are limited by one burst per tag: 32-wide tiles reach
       about 1.15 samples per cycle at 400-cycle latency.
   * - fj_dwt
     - At each tile end level 1 stalls its input while it flushes two lines
       per component, which takes a multi-tile frame of 1024 x 16 tiles to
       1.85 samples per cycle. A 9/7 line leaves two idle decision slots, so
       the 9/7 runs at 1.974 samples per cycle against 1.987 for the 5/3.
   * - fj_cbuild
     - The spill staging takes about 391 kbit of SRAM, which the
       architecture's on-chip budget does not include. One channel fills
       through one port at a time, so it tops out at two coefficients per
       cycle.
   * - fj_mq
     - The drain of a job is serial with the next job's coding. A dropped
       pass's symbols are still formed by fj_t1, because the symbol interface
       carries no drop signal back. A block with more open passes than pages
       drops passes even when its bytes are few.
   * - fj_mem
     - W data is served in the order the write addresses were accepted, so a
       write client whose data lags its accepted address holds the shared W
       channel. A client that breaks the response contract loses the beat,
       which only the bound checkers catch.
   * - fj_sched
     - CONFIG completions report offset 0, because the scheduler does not see
       the output ring's write pointer. Coded-ring space is reserved per
       frame, not per tile.
   * - fj_rate
     - The eight hull engines hold their points in flops, about 48k registers
       in all.
   * - fj_t2
     - Each block record is read three times. The keep store, tag-tree nodes
       and receive buffers take about 249 kbit of RAM, more than the
       architecture's budget gives the packet builder. Frames pass one at a
       time.
   * - top-level tests
     - No lossless frame reaches 16 magnitude planes (the largest 12-bit RCT
       coefficient of the 5/3 path is below 2^15), so the peak frames reach
       15 planes and the 16-plane coder case rests on ``coder_unit``. 4:2:2
       is not run at the top level: the 4:2:2 test frames are coded as their
       luma plane only. Only channel 0 runs at the top level.
   * - fj_out
     - The next frame of a channel waits for the previous frame's completion
       before its main header is written, and meanwhile the chunk stream
       stalls for every channel. A frame that ends with AXI or RING may have
       written part of its codestream into the free part of the ring, never
       committed.
