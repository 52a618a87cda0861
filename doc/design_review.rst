Design review
=============

The architecture was reviewed against the requirements before design work
started, and reviewed again later by reading the plan and the requirements.
Each row below is a case that broke the plan, the fix that the architecture
and the interface specification now carry, and the test or run that covers it.
A test that has not landed yet is marked so. The cases of the second review
are numbered R1 to R6, those of the code reviews of the RTL C1 to C7, and the
faults that the irreversible path's model and the top-level tests found in the
specification and the RTL D1 to D14. Rows 14 to 16 come from a review of the
changes for the complete block and continue the first numbering.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - 9/7 at 10 bits on a one-pixel checkerboard or a full-scale zone plate.
       The first column lifting step exceeds an 18-bit word, and rounding at
       every lifting step leaves 5 to 9 LSB of error after five levels.
     - high
     - A 22-bit lifting datapath, line buffers and LL cascade with 18 - B
       fractional bits, constants to about 22 fractional bits, rounding only
       at the level outputs. The exact rule is in the interface
       specification, Sample transforms.
     - ``dwt_unit``: every 9/7 coefficient of every level against the NumPy
       double-precision lifting model, at 8 to 12 bits on one-pixel
       checkerboards, zone plates, extremes and noise, zero to five levels,
       widths 1 to 1024 and heights 1 to 2048 at odd and even origins,
       one-sample subbands. Worst error 1.01 LSB.
   * - 2
     - A single-tile frame at 10:1. The allotment ignored SOT, SOD, empty
       packets, inclusion bits of left-out blocks and alignment, and
       multi-tile frames never paid for the main header, so the last tile
       could push the codestream over its budget.
     - high
     - One frame-level allotment that subtracts every cost fixed by the
       geometry, with pass costs as upper bounds of data plus header bits.
     - ``rate_unit``: a budget sweep from below the fixed costs to the full
       cost, and random geometries with up to 16 tiles, 1 to 4 layers, 0 to 5
       levels, 4:2:2 and several precinct sizes. Every decision, kept count
       and final size matches the model, whose final size never exceeds the
       budget. ``top_trim``: budget sweeps on single and multi-tile frames at
       the top level, byte for byte with the model and never over budget.
       ``top_corners``: a budget below the headers. ``encoder_selftest``: a
       probe of 20,000 random block sets per seed never exceeds its
       allotment.
   * - 3
     - A 1920 x 1080 frame split into a noise tile and a flat tile at 10:1.
       Per-tile allotment capped the noise tile at 53% of the budget and fill
       stayed near 54%.
     - high
     - Truncation is decided per frame from all its block records, and the
       coded ring holds a frame's worst case.
     - ``rate_unit``: multi-tile frames trimmed with one cut bin for the
       whole frame and filled in frame order, against the model.
       ``top_lossy_tiles``: a noise tile beside a flat tile at 10:1, where the
       noise tile takes 4493 of the 4915 bytes (fill 89.3%, see the known
       issues).
   * - 4
     - 64x64 blocks with 9-beat row bursts. Rows 28 and 56 of every block
       cross a 4 KiB boundary, which AXI4 forbids.
     - high
     - fj_mem splits every burst at a 4 KiB boundary and keeps its ID.
     - ``mem_unit``: client bursts across 4 KiB. ``frontend_chain`` and
       ``cbuild_unit``: scratch bases on and off 4 KiB alignment. The memory
       model refuses a burst across 4 KiB in every test that uses it.
   * - 5
     - One channel with single-tile frames. Both frame contexts start after
       reset, and the main header of frame 1 was written before the data of
       frame 0.
     - high
     - fj_out writes the main header when the frame's first tile-part starts,
       at the write pointer as it stands once the channel's previous frame has
       completed.
     - ``out_unit``: eight back-to-back single-tile frames of one channel,
       each codestream byte for byte against the model. ``top_corners``:
       back-to-back frames at the top level.
   * - 6
     - Lossless 12-bit noise, an HH1 block of about 14 planes. About 7 KB of
       data plus a part-filled 64-byte page per pass overflowed 8 KiB, and
       with all passes open at once the overflow cut the top planes.
     - high
     - A 12 KiB coder buffer, 3 bytes per coefficient in the coded area, and
       on exhaustion the highest open pass is dropped first.
     - ``coder_small_buffer`` builds fj_mq with 24 pages and checks the kept
       prefix and the warning (see C3). ``top_lossless`` and ``top_corners``
       round-trip lossless 12-bit noise exactly, with ``CODER_OVERFLOW``
       clear.
   * - 7
     - A driver stops popping completions on a channel whose ring is held
       full. Six RING completions arrive for four entries, so the output
       stage must stall everyone or lose a status.
     - high
     - A frame starts only while the channel's completion entries in use plus
       frames in flight are below four.
     - ``sched_unit``: a channel that never pops its completions starts
       exactly four frames while the others finish. The completion queue's
       overflow assertion runs in ``csr_unit``. ``out_unit``: six frames on a
       held-full ring each complete with RING at their first beat, one entry
       per frame, while another channel's frames commit. ``top_corners``: a
       held-full ring at the top level.
   * - 8
     - Software writes FILTER and then LEVELS while a frame waits for a frame
       context. Depending on DRAM timing the frame gets the old set, a mix, or
       the new set.
     - high
     - An apply bit in the descriptor, a per-channel pending copy, and SLVERR
       on a second apply push before the copy is used.
     - ``csr_unit`` test: shadow writes between pushes, apply pushes, SLVERR
       on a second apply, snapshot contents at frame start.
       ``multi_features`` and ``multi_mixed``: channels change filter, level
       count and format through APPLY between frames while the others run,
       every codestream byte for byte with the model.
   * - 9
     - Frame n + 1 in read-back when frame n + 2 starts, so one channel
       threshold changed mid-frame, and a frame with status AXI fed garbage
       sizes into the next threshold.
     - high
     - Thresholds snapshotted per frame context, the update from frame n
       applied at frame n + 2, no update from AXI, CONFIG or BUDGET frames.
     - ``rdest_unit``: frames whose blocks are decided out of frame order,
       feedback of frame s - 1 arriving before frame s, loads, and no update
       from AXI, CONFIG or BUDGET frames, against the model. ``top_corners``
       checks ``CH_THRESHOLD`` after BUDGET, AXI and RING frames.
   * - 10
     - A 96 x 64 frame with 9/7 and five levels. Narrow subbands make spill
       bursts of about 22 samples, and 16 write slots at 400 cycles carry
       0.86 samples per cycle.
     - medium
     - Dense packing at the block's actual width, consecutive rows merged
       into bursts of up to 16 beats.
     - ``frontend_chain``: input rate per frame size and the spill burst
       lengths (every burst one 9-beat group or the two pieces of a 4 KiB
       split).
   * - 11
     - A 96 x 64 frame. Two fill ports each wait a full read latency per
       256-coefficient block, about 0.97 samples per cycle at 400 cycles.
     - medium
     - Read-back prefetch across blocks of at least 4 KiB.
     - ``cbuild_unit`` reports the fill rate (1.94 coefficients per cycle on
       one channel at 400-cycle latency). ``perf_lossy4`` measures the whole
       block (see the known issues).
   * - 12
     - Weights 1:1:2:2:4:4:8:8 and a 256-block window. A weight-1 channel's
       share is 8.5 blocks, so whole-block dispatch is 5.5 to 6.3% off even
       when perfect.
     - high
     - Coder jobs under a per-channel job cap, dispatched by WF2Q+ with exact
       work charges. A channel stays backlogged while it has a block ready or
       in a coder and keeps up to one largest charge of credit behind the
       system virtual time, so it does not lose its place between two jobs of
       a block. Fairness is measured with the coder pool as the bottleneck.
     - ``sched_fairness`` over every 256-block window: weights
       1:1:2:2:4:4:8:8 have no window beyond 5% (worst 2.70%), and weights
       1 and 8 none either (worst 0.55%). ``make formal`` proves the lag bound
       by k-induction at a small size. The top-level measure is in the known
       issues.
   * - 13
     - A coded ring smaller than one frame's worst case. The frame's early
       tiles fill it and its last tile is never admitted.
     - high
     - Ring sizes are checked at frame start, status CONFIG.
     - ``sched_unit``: rings at, one beat below and far below their need,
       each a CONFIG completion with nothing admitted. ``top_blockpath``: a
       coded ring 16 bytes too small at the top level. ``top_short`` and
       ``top_corners``: a CONFIG completion, its events and the next frame.
   * - 14
     - One layer at 10:1. A block keeps 7 short passes (exact header 39
       bits), and a fill of the bytes left at exact costs adds passes of 15,
       20 and 130 bytes. Lblock must rise to 8 and the header grows by 56
       bits against 24 charged, so the frame can exceed its budget. With two
       layers, passes moved into layer 1 pay nothing for that layer's pass
       count.
     - critical
     - A block's exact cost is taken only for the whole block, when the
       extra fill leaves it, and the groups it adds are charged as the exact
       change of its own codewords (pass counts per layer, Lblock increments,
       length fields). Tag trees, first inclusion and packet padding stay
       bounded, and fj_t2 does no header-only build. The rule is in the
       interface specification, Rate control, steps 4 and 5.
     - ``rate_unit``: every decision, kept count and final size against the
       model, on random frames of one to four layers with random layer
       counts in the records, and on blocks of seven short passes followed
       by 15, 20 and 130-byte passes, so that the extra fill raises Lblock.
       The model's codestream size never exceeds the budget.
   * - 15
     - The fill stops at block Y, block Y + 1 skipped its cut-bin group, and
       a later fill offers that block's next group, so fj_t2 would keep the
       skipped group uncounted. With a start test instead, all leftover bytes
       went to the first tiles' groups of near-zero slope.
     - high
     - A second histogram of the groups that the first fill leaves (for
       each block from its first untaken group on), a second cut bin from
       the bytes left, and a fill of that bin in frame order with the start
       test, so a block never skips a group. A block that the first fill
       stopped on a skipped group of the cut bin stays out of the second
       histogram, because that group alone costs more than what is left and
       would pin the second cut bin to the cut bin.
     - ``rate_unit``: multi-tile frames trimmed with a second cut bin, kept
       counts a prefix and equal to the model's. ``top_lossy_tiles``: a noise
       tile beside a flat tile at 10:1 (outside CI, not run on this
       revision).
   * - 16
     - 4x4 blocks, with slots given back at the last coefficient fetch.
       Block X frees slot 5 at its last fetch, Z is read into slot 5, coded
       and freed, and W takes the slot. Then X's done report names slot 5,
       so the tile counts go wrong, and a frame hangs or reaches rate control
       before its records are written.
     - high
     - Each block takes one of 30 tags (24 slots and one draining last job
       per coder) when it becomes ready. The tag holds the block's channel,
       frame context and tile and counts its jobs not yet done. Jobs carry
       the tag, and done reports, tile counts and frame counts are keyed by
       it. A slot is freed by the last fetch report of its block's last job.
     - ``make formal`` (``fj_sched_dispatch``, task ``ownership``):
       no slot or tag lost or duplicated and every slot freed exactly once per
       block, bounded at a depth of 16 cycles at the small size, which is
       shorter than the case of three blocks through one slot. The checker
       ``fj_sched_dispatch_chk`` states the same as concurrent assertions in
       every simulation. ``sched_unit``: slots
       granted again before their block's last done, jobs of one block on
       two coders, jobs sent behind a job without bytes, poison, coder
       errors and a reset in mid-traffic with tags in use. ``coder_unit``:
       every last fetch report against the job's slot reads, before its
       done, with the slot overwritten after it. ``multi_small_blocks``
       (outside CI): four channels of 4x4-block frames with every write
       response 400 cycles late, byte for byte with the model and every block
       parsed into its packets.
   * - R1
     - A one-tile 96 x 64 frame. The last coder's record write takes 400
       cycles to answer, rate control reads the record at once and gets a
       stale record of an earlier frame from the recycled ring.
     - high
     - A job counts as coded only when every write response of its data and
       record has returned, and rate control starts only when every block of
       the frame has reached that state. The memory model makes written data
       visible only when the write response is issued.
     - The memory model makes written data visible only at the write
       response in every test. ``coder_unit`` checks that a job's done comes
       only after all its write responses. The top-level tests decide every
       frame from records written under random write latency.
   * - R2
     - Channel 0 runs alone for a minute, then channel 1 of equal weight is
       enabled. Its virtual counter is a minute behind, so it wins every
       admission and dispatch and starves channel 0.
     - high
     - When a channel becomes backlogged, its virtual time is raised to at
       least the smallest virtual time among the backlogged channels, and
       counters are compared modulo their width.
     - ``sched_fairness``: a channel started after 300,000 cycles of others
       gets its share within 1.6% at once.
   * - R3
     - An LL block from a flat bright area with one small coefficient. An
       empty significance pass has slope zero, and a running minimum of slopes
       gives every later pass slope zero, so LL keeps about one bit plane.
     - high
     - Passes are grouped at the points of each block's convex hull, with the
       slope of a group from its summed distortion and length.
     - ``rate_unit``: every block's hull groups and kept passes against the
       model on random pass data. The quality target is not measured.
   * - R4
     - A 64 KiB ring with the read pointer at 0 and the write pointer at
       49152 takes a codestream of exactly 16384 bytes. No beat passes the
       read pointer, the pointers become equal, which means empty, and the
       next frame overwrites unread codestreams.
     - high
     - Equal pointers mean empty and one 16-byte beat always stays free. A
       frame that would make the pointers equal is dropped with RING.
     - ``out_unit``: with a 2 KiB ring, a frame that would end exactly on the
       read pointer is dropped with RING and one 16 bytes shorter commits. The
       checker of the byte packer asserts that no beat is written onto the
       read pointer. ``top_corners`` holds the read pointer at 0 so that a
       frame would end exactly on it, then releases it and wraps.
   * - R5
     - 32x32 code-blocks. A block row is 72 bytes, so the spill needs about
       22 outstanding writes at 400 cycles and 16 carry only 1.28 samples per
       cycle.
     - medium
     - The spill writes whole 64-word groups, which for 32-wide blocks are
       two rows in one 9-beat burst, in subbands of any width.
     - ``frontend_chain`` with 32x32 blocks: every spill burst is a 9-beat
       group.
   * - R6
     - A limit of three jobs per block. A block with twice the mean work
       has a job of at least two thirds of a mean block, 7.8% of a weight-1
       channel's window share.
     - high
     - A block may be cut into up to 16 jobs, down to one plane each, and the
       512-byte block record holds every job's coded-area address.
     - ``rdest_unit``: job caps down to one plane per job, up to 16 jobs.
       ``sched_unit`` dispatches them in order. The fairness target is met
       (``sched_fairness``).
   * - C1
     - Lossless 16-plane blocks, where every MQ engine holds five or six
       passes. The engines took 0.65 decisions per cycle, because round robin
       gave a dense pass a third of the cycles behind two other passes, and a
       pass can issue only every other cycle.
     - medium
     - The pass that issued two cycles earlier goes first, so a dense pass
       keeps every other cycle. The output-queue credit is a registered check
       off the issue path.
     - ``engine_unit``: one engine with two or more lanes holding symbols
       takes a decision in every such cycle, checked by a count and by the
       ``a_full_rate`` assertion. ``coder_throughput``.
   * - C2
     - No coder rate followed from the engines, and lossless jobs ran at
       86.7% of what the engines allow.
     - medium
     - A coder needs at least max(C, E, 2P) cycles for a job of C
       coefficients whose busiest engine takes E decisions and busiest pass
       P, and every job must reach 90% of that rate. The pass FIFOs are not
       pooled, because no job was found whose scan stalls on FIFO depth.
     - ``coder_throughput`` checks every job against 90% of its bound
       (lossless 99.3%, top three planes 95.1%, 10:1 mix 98.3%). A coder
       takes its next job while the last one drains (two job banks in fj_t1,
       a sealed copy of the finished job in fj_mq): ``coder_gap`` measures
       the start of the next job at 2.8 cycles on average and 5 at most
       against 16, and ``coder_gap_shapes`` at 4 and 7 at most for jobs taken
       in time.
   * - C3
     - A 24-page coder buffer. fj_mq dropped the highest open pass while
       higher passes had already ended and were kept, so the block kept
       passes after a gap and could not be decoded past it.
     - high
     - The highest pass not yet dropped, ended or open, is dropped, its bytes
       taken out of the kept total and its pages returned. A dropped pass's
       symbols are discarded without taking engine cycles.
     - ``coder_small_buffer``, ``engine_unit`` (drops) and the
       ``a_kept_prefix`` assertion.
   * - C4
     - A read client holds ``r_ready`` low, for example a prefetch buffer
       whose slot pool is full. Its beats block the shared R register of
       fj_mem and every other client's reads stop, so one channel's full
       slots or ring delay the others. The same holds for ``b_ready``.
     - high
     - A read client issues a request only with room reserved for the whole
       burst, and every client takes every R beat and B response at once.
       fj_mem keeps RREADY and BREADY high and asserts at each client port
       that every beat offered is taken in the same cycle.
     - ``mem_unit``: one read client stops consuming and issues nothing for
       6,000 cycles while the others read at 1.000 and write at 1.000 beats
       per cycle. The assertions run in every test that includes fj_mem.
   * - C5
     - Weights 1:1:2:2:4:4:8:8. Every job was charged at least 256 work
       while the jobs were 40 to 170, so dispatch shared out job counts
       rather than work, and 315 of 700 windows were more than 5% off.
     - high
     - WF2Q+ with the job's own work as its charge, see row 12.
     - ``sched_fairness`` and ``make formal``, see row 12.
   * - C6
     - Array reads that can index past their arrays (component index 3,
       subband entries past 47, coder index 6 and 7, pass index 46 to 63).
       Simulation gives X there and another synthesis any value.
     - low
     - Each array is sized to its index range or the index is clamped.
     - ``make elab`` gives no such warning.
   * - C7
     - The coefficient spill issued a burst's address when the first of its
       nine beats left staging, and staging yields to RAM writes. fj_mem
       serves W data in address order, so a spill burst whose beats lag
       holds the W channel and stalls the coders' and fj_out's writes.
     - medium
     - A write client issues an address only once it holds the whole burst,
       and then offers a beat in every cycle. The spill counts its staged
       beats and queues up to three groups. fj_mem's checker asserts the
       rule at every write port, that its W stage never waits on a client,
       and that ``wvalid`` stays high while accepted bursts owe beats.
     - ``mem_unit`` (write 1.000 beats per cycle), ``cbuild_unit``,
       ``frontend_chain``, ``out_unit`` and the top-level tests with the
       assertions; ``coder_unit`` with the same rule in the coders' checker.
   * - D1
     - Pass selection stopped at the first plane below the threshold. A plane
       with ``d[p]`` below 1, or one low plane in the middle of a block, ended
       the selection although the planes below it had high slopes, which
       cost 10 to 40 dB at 10:1 (step_128x96 at one threshold step: 41.6 dB
       against 81.1 dB).
     - high
     - A layer takes the planes down to the lowest plane whose slope reaches
       its threshold (Pass selection).
     - ``encoder_selftest`` (a 2x2 block with ``d[p]`` of -16 in its middle
       plane), ``rdest_unit`` (notch blocks), ``top_lossy`` seed 6.
   * - D2
     - The coders code one plane below the last layer's selection, and
       trimming counted and kept its passes, but the last layer sent only the
       selected count, so a frame driven to its budget filled 71 to 87% of it.
     - high
     - After the last layer a block has sent its kept count (Packets).
     - ``encoder_selftest`` (sent equals kept after the last layer),
       ``t2_unit`` (last-layer counts below the coded pass count).
   * - D3
     - The first group of the cut bin that did not fit ended the visit for the
       whole frame, so later blocks with small groups stayed out and the fill
       fell short.
     - medium
     - A group that fails is skipped and the visit goes on; a block still
       stops at its first skipped group (Rate control, step 3).
     - ``encoder_selftest`` (directed case and outcome checks on 20,000
       random frames per seed), ``rate_unit``.
   * - D4
     - The threshold update added half of ``L(C) - L(B + B / 32)``, and the
       coded size moves much less than an octave per octave of threshold, so
       from the reset value the threshold had not settled after 24 frames at
       10:1 on several test frames.
     - medium
     - The update adds the whole difference; in the model it settles in 4 to
       16 frames on six of eight frames and does not oscillate where the half
       step had not arrived.
     - ``encoder_selftest`` (hand-worked updates, the two-frame lag,
       saturation and load), ``rdest_unit``.
   * - D5
     - fj_rate left out of the final size the cost of a frame's last group
       when that group was kept from the cut bin in the last cycle of the
       second record read.
     - medium
     - The kept units are taken one cycle after the read ends.
     - ``rate_unit``.
   * - D6
     - A 9/7 flush or token operation in fj_dwt lifted the word in its input
       register, which could be the next tile's first sample, and raised CLIP
       for the previous tile's channel.
     - medium
     - The sample of a non-data 9/7 operation is zero.
     - ``dwt_unit``, 9/7 saturation group.
   * - D7
     - fj_t1 could insert padding columns between the next job's columns
       once jobs overlapped, which gave wrong contexts.
     - high
     - Stripe columns enter the scan back to back, asserted by
       ``fj_t1_scan_chk``.
     - ``coder_job_overlap``.
   * - D8
     - Eight channels with three small frames each. fj_sched reported a frame
       to rate control as soon as its last block was coded, so a channel's
       newer frame could be decided and completed before its older one, and
       its threshold feedback arrived first.
     - high
     - A frame goes to rate control only when its channel's other frame
       context holds no older frame that is still being admitted or coded.
     - ``fj_sched_chk`` ``a_coded_in_order`` (its own start stamps),
       ``multi_short`` with ``+depth=3``.
   * - D9
     - Eight channels busy with drops. The read-back prefetch pool has 64
       chunks and a channel may hold 16, so channels that were not being
       filled held every chunk while both fill ports waited for a burst that
       got none, and the whole block stopped. Four channels cannot reach it.
     - high
     - Every channel may always take three chunks, enough for its longest
       burst, and a channel above that takes a chunk only while more than
       the sum of the floors is free.
     - ``fj_cbuild_readback_fetch_chk`` (free count and floors).
       ``multi_drops`` seed 1 now runs to its end with every drop right; it
       still fails on tile-part frames (see the known issues).
   * - D10
     - Frames with ``TILE_PARTS`` set at the top level. The register unit
       did not store ``CFG_FORMAT.TILE_PARTS`` in the shadow registers, and
       the register model left it out the same way, so every frame was
       written with one tile-part per tile and the unit tests could not see
       it.
     - high
     - The shadow mask and the register model hold the field.
     - ``multi_parts``: tile-part frames of every order and a read-back of
       ``CFG_FORMAT``, byte for byte with the model.
   * - D11
     - The adaptation steered the coded bytes C to B + B / 32, so trimming
       had 3% of coded bytes to choose from, and the PSNR at 10:1 was 0.4 to
       2.5 dB below the post-compression optimum on the 352 x 288 and
       512 x 288 test frames (8.2 dB on a 4:2:2 frame at 20:1).
     - medium
     - The update steers C to B + B / 2 (Rate control).
     - ``top_lossy_model`` with ``+figures=large``, ``top_lossy_targets``.
   * - D12
     - Small precincts shrink code-blocks down to one sample, so a 1024-wide
       4:4:4 tile could need 3072 staging columns in the spill and millions
       of blocks, beyond the spill's 330 staging columns and the packet
       builder's 8192 kept counts.
     - high
     - A tile may have at most 8192 blocks and 330 block columns, and the
       scheduler refuses a frame beyond either with CONFIG at frame start
       (Coefficient area).
     - ``sched_walker``: 10240 blocks and 360 columns refused, 8192 blocks
       and 330 columns accepted. ``t2_unit`` ``blocks_8192``: a tile of
       exactly 8192 blocks. ``encoder_selftest``: the model's limits.
   * - D13
     - Back-to-back 128 x 96 three-component 9/7 tiles. Level 1 stopped its
       intake for the flush lines of every component at each tile end, and
       the merge could not start the next tile until levels 2 to 5 had
       drained, about 700 cycles per tile (1.858 samples per cycle).
     - medium
     - Level 1 keeps two line-buffer banks that alternate by tile and runs
       the next tile's first lines between the flush's words, and its output
       FIFOs hold 512 entries in RAM (about 438 kbit more SRAM).
     - ``dwt_rate`` (multi-tile frames, 1.987 samples per cycle on the 9/7
       frames above), ``dwt_unit`` (back-to-back tiles with filter changes).
   * - D14
     - A coder handed its second job as soon as it had a free bank. A channel
       with ten slots kept two jobs in every coder, so the weight-1 channel
       of a 1:8 pair (caps 0 and 8) took 16.7% of the coder work instead of
       11.1%.
     - high
     - A coder takes its second job only once its first has fetched its last
       coefficient, so it fetches and scans the second while the first
       finishes and drains.
     - ``sched_fairness``: the 1:8 pair 0.55% off, eight channels 2.53% at
       worst. ``sched_unit`` checks that no job goes to a coder whose job has
       not reported its last fetch.
