Known issues
============

This is the one list of what is missing, failing or below target. Each entry
is one line and a reason. A failing test listed here is also in
``dv/tests/expected_failures.txt`` with the seeds and the check that fail, so
it keeps running, and any other failure of it fails the report.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Missing
     - Reason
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
   * - ``perf_lossy4`` seed 1 (outside CI)
     - Fails on its throughput check only. Four 9/7 channels with a common
       slot cap of 2, each coding the two test frames perlin_128x96_rgb8
       (8-bit) and flatdev_128x96_rgb12 (12-bit), reach 1.654 input samples
       per cycle from the first push to the last completion, against 1.75,
       with every codestream byte-equal with the model (see the throughput
       target below).
   * - ``perf_fairness`` seed 1 (outside CI)
     - Fails on its two fairness checks only. On the RTL of aee1ebc a
       weight-1 channel is 8.63% off its weight share of coder engine cycles
       in the worst 256-block window (limit 5%), and 16 of 1,987,336 engine
       cycles fell while a coder's engines held two jobs, which its monitor
       cannot give to a channel. Every codestream is byte-equal with the
       model. See the fairness target below.
   * - ``multi_fairness`` seed 1 (outside CI)
     - Fails on its fairness check only. On the RTL of aee1ebc a weight-1
       channel gets 12.9% more than its weight share of coded beats in the
       worst of 2,826 windows of 256 blocks (limit 5%), and all 68
       codestreams are byte-equal with the model and decoded exactly by
       ffmpeg.
   * - ``top_lossy_targets`` seeds 1, 5, 6, 7 and 8, ``top_lossy_figures``
       seeds 4, 6 and 8 (outside CI)
     - Both check each frame rather than the mean. On the RTL of aee1ebc
       ``top_lossy_targets`` seeds 2, 3 and 4 pass, and seeds 1, 5, 6, 7 and
       8 fail only on the fill at 10:1 of their own frame (96.42, 96.92,
       96.88, 95.45 and 96.86%), the figures that the model gives, with every
       codestream byte-equal with the model. The mean over the eight frames
       is 97.09%. The model puts the PSNR of ``top_lossy_figures`` seeds 4, 6
       and 8 more than 0.5 dB below the optimum on one frame each
       (testsrc_512x288_gray8 1.110 dB at 10:1, zoneplate_512x288_gray12
       0.614 dB at 20:1, colorspectrum_256x160_yuv422_8 0.512 dB at 4:1). On
       the RTL of aee1ebc ``top_lossy_figures`` seeds 1, 2, 3, 5 and 7 pass,
       and seeds 4, 6 and 8 fail only on those frames, with every codestream
       byte-equal with the model.

Targets and checks not met or not run
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Target or check
     - State
   * - throughput target (1.75 input samples per cycle, four channels, 9/7)
     - Missed on the two test frames of the measurement (second attempt).
       On four channels with a common slot cap of 2, each coding
       perlin_128x96_rgb8 (8-bit) and flatdev_128x96_rgb12 (12-bit) as 9/7
       frames with ICT, five levels, 64x64 blocks and 10:1 budgets, every
       codestream checked against the model, the block reaches 1.654 input
       samples per cycle from the first push to the last completion on the
       RTL of aee1ebc (``make test-full TESTS=perf_lossy4``). Read-back waits
       for a slot 45.3% of the run. The front end limits it: ingest and the
       transform are busy 82.9% of the run at two samples a cycle, admission
       holds a tile waiting for ingest 72.5% of it, and the front end has no tile for 13.9% of it at the
       start and the end, while the coders and back end drain the last
       frames. The coders (all six busy 7.2%, all idle 34.4%), DRAM (49.6%
       read and 25.4% write beats) and the back end (rate control busy 8.2%,
       the packet builder 0.4%) are not saturated. With two frames per channel
       the start and end alone take more than the 12.5% the target leaves.
       An earlier run with four frames per channel and the reset common cap
       of 8 reached 1.775 (656fac8).
   * - fairness target at the top level
     - Missed (second attempt). With eight backlogged channels weighted
       1:1:2:2:4:4:8:8, a common cap of 2 and a job cap of 2500, the worst
       256-block window gives a weight-1 channel 8.63% more than its weight
       share of coder engine cycles on the RTL of aee1ebc (``make test-full
       TESTS=perf_fairness``, 869 windows). Over the whole run the weight-8
       channels get 26.29 and 26.30% against 26.67%, and by the scheduler's
       estimated work the worst window is 5.93% off. Read-back still waits
       for a slot 91.3% of the run: a block's jobs run one after another from
       its slot, so with four slots per channel the weight-8 channels cannot
       always keep a job ready, and dispatch gives their share to others. The scheduler's
       own test meets the target (``sched_fairness``, 2.53% worst).
   * - rate target (mean fill at least 97% at 10:1)
     - Met on the means in the model, whose codestreams the RTL matches byte
       for byte. With the second cut bin and exact block costs the model
       fills 97.09% on the small test frames (was 91.82%), 98.81% on the
       352 x 288 and 512 x 288 frames and 97.34% over the 29 frames of the
       whole test set that have more to code than their budget (``make test
       TESTS=top_lossy_model RUN_ARGS=+figures=1``, ``=large`` and
       ``=all``). The lowest single frame is noise_96x64_gray8 at 86.20%. A
       noise tile beside a flat tile fills 98.57% in the RTL (``make
       test-full TESTS=top_lossy_tiles``). No codestream of any run exceeded
       its budget.
   * - quality target (mean PSNR within 0.5 dB of the post-compression
       optimum at 4:1, 10:1 and 20:1)
     - Met in the model. On the large test frames the mean gap is 0.07,
       0.18 and 0.11 dB at 4:1, 10:1 and 20:1, and over the whole test set
       -0.01, -0.15 and -0.15 dB (``make test TESTS=top_lossy_model
       RUN_ARGS=+figures=large`` and ``=all``). The worst single frame is
       1.11 dB below at 10:1 (testsrc_512x288_gray8).
   * - coefficient accuracy
     - Met: every 9/7 coefficient within 1 LSB of double-precision lifting
       at the top level on one frame of each kind (``top_lossy_targets`` seed
       1, RTL of aee1ebc), and within 1.01 LSB at every level in
       ``dwt_unit``.
   * - isolation target
     - Met on 5/3 and 9/7 frames (RTL of aee1ebc, one seed). Beside a
       pure-noise channel the other channels' mean latency changes by +1.1%
       (5/3) and +1.9% (9/7), and beside a held-full ring by -0.9% and -0.3%
       (limit +10%), with identical codestreams (``make test-full
       TESTS=multi_isolation``). The target names no baseline. The test
       compares both with a run in which the same channel codes two flat
       frames of the noise frames' size (flatdev_128x96_rgb12 against
       noise_128x96_rgb12) into a free ring. The other seven channels run the
       same frames in all three runs.
   * - timing
     - Met in synthesis. ``make synth`` of the whole design on the RTL of
       24e958c, with the units kept as modules, meets 575 MHz at the slow
       corner by 47 ps (2,511,870 cells, 653,723 registers), with the latest
       path in a vertical 9/7 lifting step of fj_dwt's first level. Every
       unit wrapper met the clock
       with 100 ps to spare (``SYNTH_MARGIN=100``) in its last run: fj_rate,
       fj_sched, fj_mem, fj_t1_coder and fj_mq_coder on this revision's
       timing changes (6, 6, 8, 4 and 1 ps beyond the margin) but before the
       frame-context loader was merged, and fj_dwt, fj_out, fj_csr, fj_t2,
       fj_ingest, fj_rdest and fj_cbuild on earlier revisions. A met run stops
       improving once the clock is met, so these spare figures stay small. A
       flat run of the whole design, where fj_t1's pass statistics and
       fj_sched's coded-ring sum missed before they were pipelined, was not
       repeated.
   * - registered unit outputs
     - The readies between fj_t1 and fj_mq and fj_sched's readies are flops
       that reset to 0, and fj_rate's decision, keep and feedback valids come
       straight from flops. Other readies still carry a reset gate, so the
       reset input reaches the next unit through one gate: fj_mem's client
       readies (through ``fj_skid``), fj_rate's frame ready and fj_sched's
       valids. fj_t1's lane valids toward fj_mq are decoded from registers
       through the lane FIFO's read mux. Each of these units' wrappers meets
       the clock with the 100 ps margin all the same.
   * - on-chip memory
     - 5,558 kbit of macros against the architecture's budget of 4,534
       kbit. The coder buffers (958 against 590 kbit) and fj_t2's tables are
       over their lines (doc/architecture.rst, On-chip memory).
   * - place and route (``make pnr``)
     - All twelve layout units pass under the port budgets: fj_mem, fj_out,
       fj_ingest, fj_rate_hull, fj_t1_coder, fj_t2, fj_dwt_level, fj_rdest,
       fj_csr, fj_mq_coder, fj_sched and fj_cbuild route with no violation
       and no unrouted net, meet setup and hold at WC and BC and are proved
       equal to their RTL. fj_dwt_level meets hold at BC by only 0.6 ps,
       with a further hold repair of its own (``pnr/hold_repair.tcl``).
       fj_dwt and fj_rate are laid out as
       parts (the first level of the cascade and one of eight hull engines),
       and their other parts and fj_mq's write arbiter are timed only by
       the whole-design synthesis at the slow corner. Every layout ran on
       RTL that is the same for its unit as on this revision (76a2fc7,
       aee1ebc or 24e958c).
   * - formal
     - ``make formal`` passes. The scheduler's ownership task (slots and
       block tags) is a bounded check of 16 cycles, which reaches one slot
       release but not a tag's reuse or three blocks through one slot. Its
       k-induction did not finish. The lag bound is proved by k-induction at
       a small size only (two channels, two coders, one-unit jobs, 6-bit
       virtual time), and ring reservations by a bounded check of depth 20.
   * - CI run time
     - Met. ``.ci/run`` took 37.7 minutes on two cores (e34ae94, other work
       on the rest of the machine). An earlier revision (bbc90d5) took 85
       minutes on two cores under a machine load of 30 to 50, so a slow
       machine leaves little room below 100 minutes. The run was not
       repeated on eight cores.
   * - mutants
     - Every row is killed except M011 and M033, which are waived as
       equivalent (the two waivers the table allows). M037 left the table
       because its line is gone (the register moved into fj_rate_fill), and
       M045 because the MQ drain's beat now comes from a register.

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
     - Verilator runs fj_top at about 2,000 cycles per CPU second, so the
       frame sets and corner cases of ``top_lossless``, ``top_corners``,
       ``top_trim``, ``top_blockpath``, ``top_lossy``, ``top_lossy_targets``,
       ``top_lossy_figures``, ``top_lossy_tiles``, the ``multi_*`` tests and
       the ``perf_*`` measurements run outside CI. CI runs ``top_short``,
       ``top_lossy_short``, ``multi_short``, ``top_blockpath_small``,
       ``reset_idle`` and the model tests.
   * - long runs made on this revision
     - Every long test ran on the RTL of aee1ebc (``make test-full
       TESTS=<test>``, in Verilator, 5.4 CPU hours in all): every seed of
       ``top_lossless``, ``top_lossy``, ``top_corners``, ``top_trim``,
       ``top_blockpath``, ``top_lossy_targets``, ``top_lossy_figures``,
       ``multi_mixed`` and ``multi_small_blocks``, and the one seed of
       ``top_lossy_tiles``, the other ``multi_*`` tests and the ``perf_*``
       tests. All of them passed except the target misses of
       ``perf_lossy4``, ``perf_fairness``, ``multi_fairness``,
       ``top_lossy_targets`` and ``top_lossy_figures`` listed above, and no
       run showed a byte mismatch, hang or assertion. Each test's cycle limit
       is about twice its longest seed in these runs (Verification, Runs
       outside CI). RTL changes after aee1ebc have not had these runs.
   * - measurement runs
     - Throughput and fairness tests run on one seed, in Verilator only. The
       activity monitor of ``dv/tests/perf`` has its own fj_top build and
       runs with ``make test-full``.
   * - ``make pnr`` and ``make pnr-gate``
     - A unit's layout takes minutes to an hour, the synthesis of the whole
       block about 6 minutes on three threads, and the gate-level runs of its
       netlist about 10 minutes in four states.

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
     - Levels 2 to 5 still flush one after another at each tile end, so
       16-line 9/7 tiles 1024 wide reach 1.805 samples per cycle
       (``dwt_rate``). A 9/7 saturation raises CLIP when its tile leaves the
       transform. The doubled high-pass sample of a one-sample 9/7 signal at
       an odd coordinate is not saturated, where the model saturates it. We
       bound the value before doubling by the L1 norms of the analysis
       filters at about 5.3 times the largest input word, below the 8 times
       at which the doubling would wrap, so the two should never differ. The
       bound was computed numerically and is not proved.
   * - fj_cbuild
     - One channel fills through one port at a time, so it tops out at two
       coefficients per cycle. Small blocks are slow: every block has its own
       spill and read-back burst, coder job and record, so one-sample blocks
       take about 130 cycles each at the top level. No target covers the
       throughput of small precincts.
   * - fj_mq, fj_t1
     - The engines take the next job only once the current job is sealed, so
       a job's coding tail is serial with the next job's first decisions. A
       dropped pass's symbols are still formed by fj_t1, because the symbol
       interface carries no drop signal back. A block with more open passes
       than pages drops passes even when its bytes are few.
   * - fj_mem
     - A client that breaks the response contract loses the beat, which only
       the bound checkers catch.
   * - fj_sched
     - Coded-ring space is reserved per frame, not per tile. Coders can hold
       two last jobs past their last fetch, so up to 36 blocks could want one
       of the 30 tags, and a ready block then waits at intake (``sched_unit``
       saw at most 16 in use).
   * - fj_rate
     - A trimmed frame's records are read three times and the slope test is
       12 stages deep, so rate control takes 183 to 197 cycles per block
       (``rate_unit``), against 116 to 125 with two reads and no second cut
       bin. The eight hull engines hold their points in flops, about 43k
       register bits in all, each engine under 4 kbit. A poisoned frame reports ``CODER_OVERFLOW`` as 0, because
       its records are never read.
   * - fj_rdest
     - The block table (12.6 kbit) stays in flops, because both fill ports
       write whole entries in the same cycle. The four-state short case never
       reaches a layer taken past a plane of low slope.
   * - fj_t2
     - Each block record is read three times. The keep store, tag-tree nodes
       and receive buffers take about 249 kbit of RAM. Frames pass one at a
       time. Kept counts are held for at most 8192 blocks per tile, so a tile
       with more blocks is refused with CONFIG. With small precincts the
       packet builder takes about 44 cycles per block, so a stream of such
       frames is limited by packet building at about 0.3 to 0.4 samples per
       cycle.
   * - top-level tests
     - No lossless frame reaches 16 magnitude planes, so the 16-plane coder
       case rests on ``coder_unit``. ffmpeg cannot check CPRL with small
       precincts at tile origins off the precinct grid, a tile with an empty
       tile-component, or 4:2:2 with an odd image x offset, so those cases
       are checked by the model's own packet parser only. ffmpeg also refuses a tile
       with an empty tile-component ("Picture size 0x96 is invalid"), which
       the standard allows. Where ffmpeg fails on such a frame, or on a CPRL
       frame with a tile origin off a small precinct's grid,
       ``encoder_selftest`` leaves it to the model's parser and counts it, so
       the model's packets for an empty tile-component are checked by that
       parser only.
   * - fj_out
     - The next frame of a channel waits for the previous frame's completion
       before its main header is written, and meanwhile the chunk stream
       stalls for every channel. A frame that ends with AXI or RING may have
       written part of its codestream into the free part of the ring, never
       committed.
