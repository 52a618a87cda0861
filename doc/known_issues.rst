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
   * - Overlap of a coder's jobs at the top level
     - A coder can take its next job while the last one drains
       (``coder_gap``), but fj_sched dispatches a coder's next job only after
       that coder's done report, so the overlap is unused in fj_top.
   * - Coder buffer overflow in the model
     - The specification gives no coder buffer size, so the model does not
       model ``CODER_OVERFLOW``. The top-level tests only check that no
       frame overflows.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``top_lossy_targets`` (outside CI)
     - Seed 1: ``COMPL_STATUS.CLIP`` is 0 for a frame whose quantizer clipped
       706 coefficients (see CLIP above). Seed 2 misses the fill and quality
       targets (see below).
   * - ``multi_drops`` (outside CI)
     - Seed 1 runs to its end with every drop right (18 good frames, 4
       dropped, no stall), but frames with ``TILE_PARTS`` set differ from the
       model: in RLCP and RPCL the block writes fewer tile-parts than the
       model (8419 bytes against 8461 and 256 against 270, 14 bytes per
       missing tile-part), and a trimmed LRCP frame with four tile-parts is
       one byte longer (2032 against 2031). The unit tests of fj_t2, fj_out
       and fj_rate pass, so the fault lies in what the units see at the top
       level or in how the model counts tile-parts; it has not been found.
   * - ``perf_lossy4`` (outside CI)
     - Four 9/7 channels reach 1.450 input samples per cycle against 1.75
       (see the throughput target below).

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target or check
     - State
   * - throughput target (1.75 input samples per cycle, four channels, 9/7)
     - Missed. On four channels of 128x96 9/7 frames with ICT, five levels,
       64x64 blocks and 10:1 budgets the block reaches 1.450 input samples
       per cycle with two frames per channel (``make test-full
       TESTS=perf_lossy4``), and 1.676 with four frames per channel and a
       common slot cap of 8 after the change to the 9/7 row stage. The front
       end limits it: ingest is busy 73 to 84% of the run, and fj_dwt holds
       its input 8.6% of the run, because level 1's FIFOs to the merge take
       bursts of only 12 entries (1.3 to 4.9 intake cycles lost per line from
       64 to 1024 wide, ``dwt_rate``) and level 1 stops its input while it
       flushes at each tile end. The last tile's coding, rate decision,
       packets and output add 7 to 16% at the end of a run. Coders (all six
       busy together in at most 12% of cycles), DRAM (reads under 50%, writes
       under 26% of beats) and the back end are not saturated. Larger FIFOs
       need ``fj_fifo`` to stop padding its flop array to a power of two. One
       channel alone reaches 0.853 (``perf_lossless1``), because fj_sched
       keys coded-area entries by channel and tile index, so a channel's next
       single-tile frame is admitted only after the previous tile is coded,
       and the reset value of ``CFG_SCHED.COMMON_CAP`` (0) leaves a channel
       its two reserved slots only.
   * - fairness target at the top level
     - Not measured. ``multi_fairness`` was stopped before its end on an
       earlier build. The dispatch share target is met at the unit level
       (``sched_fairness``: worst 3.06% off).
   * - rate and quality targets
     - Missed on the frames measured so far. On mandelbrot_96x64 with ICT
       (``make test-full TESTS=top_lossy_targets``, seed 2, byte-equal to the
       model), the mean fill after the threshold has settled is 98.35% at
       4:1, 96.87% at 10:1 and 95.66% at 20:1 (target 97% at 10:1), and the
       PSNR is 0.07 dB above, 4.00 dB below and 0.91 dB below the model's
       post-compression optimum (target within 0.5 dB). This run was made
       before the pass selection took planes down to the lowest plane that
       reaches the threshold, which the model shows to gain 10 to 40 dB on
       some frames, and has not been repeated. Whole passes are large against
       the budgets of the small test frames, so the fill stays at 95 to 97%
       in the model too, and cellauto_128x96 never settles. The figure runs
       load a settled threshold into their first frame and count frames 5 to
       8; from the reset threshold the adaptation settles in 4 to 16 frames
       on most frames in the model.
   * - coefficient accuracy
     - Met: every 9/7 coefficient within 1 LSB of double-precision lifting
       at the top level on one frame of each kind (``top_lossy_targets`` seed
       1), and within 1.01 LSB at every level in ``dwt_unit``.
   * - isolation target
     - Met on 5/3 frames with an RTL build from before this revision's back
       end changes: the mean latency of the other seven channels changes by
       -3.7% beside a pure-noise channel and -1.8% beside a held-full ring
       (``multi_isolation``, limit +10%). Not repeated on the final design.
   * - timing
     - ``make synth`` of the whole design misses 575 MHz at the slow corner by
       121 ps (2,437,444 cells, 619,596 registers). Its worst path runs from
       ``rst_n`` to ``m_axi_wvalid``, an input-to-output path through the
       reset gating of the AXI valid. Of the unit wrappers, fj_rate misses by
       51 ps (hull engines' exact slope compare) after the third round of
       pipelining, and a single-coder wrapper by 108 ps (140 ps before the
       job overlap), much of it at the wrapper's output port. fj_t2 (6 ps),
       fj_out (2 ps), fj_dwt (5 ps), fj_rdest (10 ps) and the quantizer
       (16 ps) meet by small margins.
   * - CI run time
     - One run of ``.ci/run`` from a clean clone on two cores of a shared
       machine (load 9 to 13) took 66.5 minutes, against 60: lint 1 minute,
       test 45, elab 3 seconds and mutants 20, with 96 CPU minutes in all.
       A run from a clean clone of the final revision on eight cores (load 5
       to 11) took 15 minutes: lint 1, test 11, elab 6 seconds and mutants
       3.5, with 92 CPU minutes in all, which on two idle cores would be about
       46 minutes; it was not repeated on two cores. Keeping the compiler
       cache between
       CI runs would remove most of the 28 CPU minutes of model compiles.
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
   * - mutants of the new logic
     - A unit's rows are drawn once, so the quantizer, the subband weights,
       the packet order and tile-parts, and the coders' job banks have no
       mutant of their own. M021 was dropped because the coders' per-bank
       lane tracking removed its line, and M028 because it did not build.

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
     - Verilator runs fj_top at about 600 cycles per CPU second, so the
       frame sets and corner cases of ``top_lossless``, ``top_corners``,
       ``top_trim``, ``top_blockpath``, ``top_lossy``, ``top_lossy_targets``
       and the ``multi_*`` tests run outside CI. CI runs ``top_short``,
       ``top_lossy_short``, ``multi_short``, ``top_blockpath_small`` and the
       model tests. Of the long runs, only ``multi_drops`` seed 1 was run on
       the final design (it fails, see above). On earlier builds of this
       revision,
       ``top_lossy`` seed 6 passed (before the coder, scheduler, read-back
       and 9/7 row-stage changes), ``multi_mixed`` passed on channels 0 to 3
       and 4 to 7 separately and ``multi_isolation`` passed (on a build from
       before the 9/7 path and tile-parts), and ``top_lossy_targets`` seeds 1
       and 2 failed as listed above. The other seeds of ``top_lossy``,
       ``top_lossy_targets`` seeds 3 to 8, the full eight-channel
       ``multi_mixed``, ``multi_fairness`` and ``multi_throughput`` with 9/7
       frames, and ``top_lossless``, ``top_corners``, ``top_trim`` and
       ``top_blockpath`` have not been run on this revision.
   * - measurement runs
     - Throughput and fairness tests run on one seed, in Verilator only. The
       activity monitor of ``dv/tests/perf`` has its own fj_top build and
       runs with ``make test-full``.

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
       1.85 samples per cycle. Level 1's two FIFOs to the merge take bursts of
       only 12 entries, so lines 64 to 1024 wide lose 1.3 to 4.9 intake
       cycles each (128-wide tiles run at 1.914 samples per cycle for the 9/7
       and 1.921 for the 5/3 in ``dwt_rate``).
       A 9/7 saturation raises CLIP when its tile leaves the transform, and
       the vertical flag also sees the discarded results of mirrored
       neighbours, which only combine samples of the same tile.
   * - fj_cbuild
     - The spill staging takes about 391 kbit of SRAM, which the
       architecture's on-chip budget does not include. One channel fills
       through one port at a time, so it tops out at two coefficients per
       cycle.
   * - fj_mq, fj_t1
     - The engines take the next job only once the current job is sealed, so
       a job's coding tail is serial with the next job's first decisions. A
       coder holds two jobs, so when the engines lag on a short job the third
       job is taken only after the current job's last coefficient
       (``coder_gap_shapes``: 56 and 234 cycles at most); the specification
       bounds only jobs taken in time. A dropped pass's symbols are still
       formed by fj_t1, because the symbol interface carries no drop signal
       back. A block with more open passes than pages drops passes even when
       its bytes are few. Synthesis warns that some data outputs of
       fj_mq_engine can be X after power-up; the netlist has not been run from
       X.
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
       time. Kept counts are held for at most 8192 blocks per tile, so
       a tile with more blocks is refused with CONFIG. The position orders compare one resolution and
       component pair per cycle, up to 22 cycles per packet for PCRL with
       three components and five levels, and LRCP and RLCP take 4 cycles per
       packet, which matters only with many small precincts.
   * - top-level tests
     - No lossless frame reaches 16 magnitude planes (the largest 12-bit RCT
       coefficient of the 5/3 path is below 2^15), so the peak frames reach
       15 planes and the 16-plane coder case rests on ``coder_unit``. ffmpeg
       cannot check CPRL with small precincts at tile origins off the
       precinct grid, a tile with an empty tile-component, or 4:2:2 with an
       odd image x offset, so those cases are checked by the model's own
       packet parser only (``codestream_selftest``).
   * - fj_rdest
     - The four-state short case never reaches a layer taken past a plane of
       low slope. Only the Verilator seeds of ``rdest_unit`` do.
   * - fj_out
     - The next frame of a channel waits for the previous frame's completion
       before its main header is written, and meanwhile the chunk stream
       stalls for every channel. A frame that ends with AXI or RING may have
       written part of its codestream into the free part of the ring, never
       committed.
