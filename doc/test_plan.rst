Test plan
=========

Every test below is self-checking. The top-level tests compare the whole
memory image after each job with the reference model, which was written from
the interface specification and the numerical specification of the README.
They run with assertions on, random initial state, fixed seeds and a cycle
watchdog. Most random traffic uses the layout build, and the measurements and
a directed set use the shipped build. ``make test`` runs every test of the
list except the shipped toggle tests, whose simulator takes about 38 CPU
minutes to build, so they run in ``make test-toggle-ship``. A test named in
the known-failures list still runs and prints its figures, but its failure
does not fail the target. The README's Known issues give the reason for each
of them.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Build
     - What it shows
   * - ``model_selftest``
     - layout
     - The reference model against hand-worked INT8 and requantization cases
   * - ``int8_smoke``
     - both
     - One INT32 and one requantized INT8 GEMM
   * - ``int8_random`` (seven seeds)
     - both
     - Random shapes, strides, offsets, start values, activations and ring
       batches under random, throttled, fixed and fast memory
   * - ``xcheck_int8``
     - layout
     - The model's INT8 results against onnxruntime MatMulInteger, bit for bit
   * - ``csr_access``, ``ring_control``, ``ring_wrap``
     - layout
     - Register reset values, access types, strobes, shadowing, head writes,
       interrupt masking and ring wrap-around
   * - ``reject_unsupported``
     - layout
     - Each unsupported opcode, format, start value, activation and shape is
       rejected before any of its memory traffic
   * - ``fence_chain``
     - layout
     - A fenced job that reads the previous job's output
   * - ``address_carry``
     - both
     - Operands and outputs that cross a 4 GB boundary
   * - ``int8_edge_block``
     - both
     - A full-width block followed by a 4-wide edge block (review finding 1)
   * - ``int8_sparse_zeros``
     - layout
     - Sparse zeros next to large held operands (review finding 8)
   * - ``zero_groups_first_last``
     - layout
     - All-zero groups in the first and last slice of blocks (finding 6)
   * - ``two_blocks_params``
     - both
     - Two single-chunk blocks with different bias and requantization
       parameters under random latency (finding 9)
   * - ``abort_restart``
     - both
     - Abort in mid-chunk, then a restart of the same and of a different job
       (finding 4)
   * - ``slverr_restart``, ``abort_during_error``
     - layout
     - Read SLVERR on A, read DECERR on B, write SLVERR and DECERR on D, each
       followed by a restart, and an abort that widens an error drain
       (finding 4)
   * - ``err_overlap_predecessor``
     - both
     - An error on the first load of a job whose predecessor is still storing
       (finding 3)
   * - ``enable_toggle``
     - layout
     - ENABLE switched off and on while jobs are queued
   * - ``reset_mid_traffic``
     - layout
     - Reset with bursts outstanding (second review, case 2)
   * - ``reset_first_cycle``
     - both
     - A register access and a doorbell in the first cycle after reset
   * - ``qchannel_idle_accept``, ``qchannel_busy_deny``,
       ``qchannel_doorbell_deny``, ``qchannel_random``
     - layout
     - Quiesce accepted when idle, denied with work pending or a doorbell
   * - ``qchannel_access_wakes``
     - layout
     - A register write during quiescence raises ``qactive`` and completes
       after the exit (second review, case 1)
   * - ``latency_64x64x64``
     - shipped
     - The 64×64×64 INT8 latency target (finding 17)
   * - ``utilization_256x256x1024`` (five seeds)
     - shipped
     - INT8 utilization with INT32 output
   * - ``fp_random`` (four seeds, and ``fp_random_ship``)
     - both
     - Random jobs over every accepted format pair and MX variant, every
       accumulation, start value, output format and activation, ragged
       shapes, extreme and NaN scales and operands rich in specials
   * - ``xcheck_fp``
     - layout
     - The model's values of random floating-point jobs against ml-dtypes,
       exact rational group sums and softfloat roundings. Every finite
       accumulator is checked against the error bound after each group, and
       every infinite or NaN accumulator against the class that the exact
       group classes give, an overflow being accepted only where the bound of
       its prefix reaches the overflow threshold. Prior C start values are
       checked against the raw C rows
   * - ``fp_subnormal_groups``, ``fp_cancellation``, ``fp_specials``
     - layout
     - E4M3 and FP16 subnormals next to large operands, near-total
       cancellation decided by truncated bits, E5M2 infinity times zero,
       E4M3 NaN and an E8M0 NaN scale, with the README's worked values
   * - ``fp16_acc_overflow``
     - layout
     - FP16 accumulator overflow against E4M3 and E5M2 output saturation
   * - ``fp_back_to_back`` (and ``_ship``), ``fp_edge_block``
     - both
     - Jobs that switch format, accumulation and output with no gap, and a
       full block followed by an edge block (finding 1)
   * - ``prior_c_modes``
     - layout
     - Prior C with FP32, FP16 and INT32 accumulation beside zero and bias,
       BF16 × BF16 with prior C in FP32 and FP16 accumulation (FP32 subnormal
       start values stored as BF16 subnormals), and INT32 zeros from an
       all-zero row of A
   * - ``mx_output_blocks``
     - layout
     - MX output rows with one small and one huge block, all-zero blocks,
       blocks whose maximum lies at the top of the FP32 range (scale byte 254
       − emax, the largest a finite block can reach) and slow writes (second
       review, case 3)
   * - ``mxfp4_scale_gap`` (and ``_ship``)
     - both
     - Two MXFP4 blocks with 2^20 between their scales (finding 2)
   * - ``fp16_half_walk``, ``fp16_bf16_rate``
     - layout, shipped
     - The 16-bit walk over both slice halves and its 512 MACs per cycle
       (finding 5)
   * - ``mx_scale_layout``, ``zero_term_mask``
     - layout
     - The scale store layout (finding 7) and zero terms next to specials
       (finding 8)
   * - ``stall_counters``
     - layout
     - ``CNT_STALL_BANK`` and ``CNT_STALL_LOAD`` equal, round by round, the
       testbench's own count from port monitors of the scratchpad writes and
       steps and of the sequencer's load commands, DMA reports and steps,
       waits before a half is claimed included
   * - ``utilization_fp8_256``, ``utilization_mxfp4_256``,
       ``utilization_mxfp4_mxout_256`` (five seeds each)
     - shipped
     - FP8 and MXFP4 utilization with FP32 output, and MXFP4 output with at
       most one scale burst per sub-tile row (findings 7, 10, 11 and 16).
       Each run also prints the descriptor phase, the first step and the
       tail
   * - ``toggle_zero_skip``, ``toggle_idle``, ``toggle_stall_hold``,
       ``toggle_sram_sleep``, ``toggle_held_slices``
     - both, with toggle coverage (the shipped ones in
       ``make test-toggle-ship``)
     - The zero-skip and idle energy targets. Operands held on stalls: the
       same register toggles with and without stalls, valid flags and step
       tags aside, and no lane operand register ever zero in a stalled dense
       job. Every RAM wrapper asleep after the idle delay, none accessed
       while asleep, and all woken for a job rung while they sleep. BF16
       quad slots 1 to 3 and the unused FP16 high-part bits never toggle
   * - ``rready_pair_hold``
     - both (layout with toggle coverage, shipped without)
     - No read beat waits two cycles under bank conflicts, with A rows of
       two lines across beat boundaries, convolutions and K×N GEMMs

   * - ``nn_conv_random_a``, ``nn_conv_random_b``, ``nn_conv_mx_random``
     - layout
     - Random convolutions in the plain formats and, in the third, the MX
       formats: kernels 1 to 5, strides
       and dilations 1 to 3, padding up to the kernel size, channel counts
       that are not multiples of 32, batches of up to 3 images, and output
       rows and columns that lie wholly in the padding
   * - ``nn_qk_random``, ``nn_pv_random``, ``nn_bkn_random``
     - layout
     - Batched ATTN_QK and ATTN_PV products with batch strides on every
       operand and scale tensor, and GEMMs with B stored K×N (ragged K, odd
       FP4 widths). ``nn_pv_mx_random`` and ``nn_bkn_mx_random`` hold the MX
       cases, whose B scales are transposed on load
   * - ``nn_trans_random`` (and ``_ship``, three seeds)
     - both
     - ATTN_PV jobs of two batch entries and ``b_kn`` GEMMs in every operand
       pair in turn (INT8, FP8, MX8, FP4, MXFP4, FP16, BF16), with K and N
       drawn by transposer set. Each element width takes turns through the
       last-set row counts (a whole set, one row, all but one, another odd or
       even count) and the group counts of a block column, so the shipped
       runs reach the 3 to 8 groups of 8- and 16-bit tiles that the layout
       build cannot hold. Every B row stride, B-scale row stride and batch
       stride is padded off a multiple of its row
   * - ``nn_mix_random``, ``nn_mix_kn_random``
     - layout
     - Convolution, attention, K×N and plain GEMM jobs mixed in one ring
   * - ``nn_directed`` (and ``_kn``)
     - both
     - Directed convolution, attention and K×N cases at each build's block
       size. The K×N set has an
       MX8 ATTN_PV of two batch entries, an MXFP4 ``b_kn`` GEMM with odd N and
       6 chunks, and an MX8 ``b_kn`` GEMM whose B scales are 0 and 254 in
       alternate columns of the first group row with one 0xFF (NaN scale) in
       the third
   * - ``xcheck_conv_int8``, ``xcheck_gemm_bkn_int8``
     - layout
     - Strided, dilated and padded INT8 convolutions against onnxruntime
       ConvInteger, and K×N INT8 GEMMs against MatMulInteger, bit for bit
   * - ``conv_mxfp8_3x3_c48`` (and ``_ship``)
     - both
     - A 3×3 MXE4M3 convolution over 48 channels with different A scales per
       pixel and channel block, then MXE5M2 weights with BF16 output (second
       review, case 4)
   * - ``reject_nn``, ``reject_mx_release``
     - layout
     - The rejects of the new job types, each without any operand read of
       the rejected job, and a restart, and MX operands on ATTN_PV and on
       K×N GEMMs, which the previous release rejected, accepted and run to the
       model's result
   * - ``fence_long_write``
     - layout
     - A job behind a fence reads the previous job's output while write
       responses come 400 to 600 cycles late
   * - ``sem_producer_consumer``, ``sem_wait_abort``, ``sem_signal_slverr``,
       ``sem_signal_abort``, ``sem_wait_qchannel``
     - layout
     - Producer and consumer jobs coordinated with the testbench acting as a
       second engine, an aborted SEM_WAIT, SLVERR and DECERR on a semaphore
       write, an abort while a SEM_SIGNAL waits, and Q-channel requests
       denied while a SEM_WAIT polls
   * - ``trans_load_error`` (and ``_ship``)
     - both
     - SLVERR and DECERR on one B beat of a transposed load (ATTN_PV FP8 in
       the second chunk and block column, ``b_kn`` INT8 mid-K, ``b_kn`` FP16
       on the first B beat, ATTN_PV FP4 on the last K row of entry 2) between
       an earlier GEMM and a later ``b_kn`` job. The syndrome, head and error
       address are those of the failing job and burst, the earlier job
       retires complete, nothing is outstanding at the interrupt, no address
       or strobed beat of a stopped job appears later than 8 cycles after the
       error response, and a restart runs both to the model's result
   * - ``trans_load_abort`` (and ``_ship``)
     - both
     - An abort while transposed B reads are outstanding (read latency 100 to
       320 cycles), with the same checks and a restart
   * - ``trans_load_qchannel``
     - layout
     - A Q-channel request while a transposed B read is outstanding is
       denied within 50 cycles and held denied until ``qreqn`` rises, the job
       matches the model, and the idle block then accepts and wakes
   * - ``ext_record_error``
     - layout
     - SLVERR on the first and DECERR on the second beat of an extension
       record that spans two beats, and SLVERR on an aligned record: the job
       fails with the failing beat's address before any A, B or parameter
       read, the earlier job retires, and a restart completes it
   * - ``load_intake_stall``
     - layout
     - MX convolutions and MX GEMMs with 4 to 7 K chunks behind non-MX K×N
       and ATTN_PV jobs, with B and scale rows 70 to 130 bytes apart and one
       or two read IDs slowed by 250 to 500 cycles, so that load commands
       wait at the DMA's intake
   * - ``load_rate_trans_b``, ``load_rate_im2col_a``
     - shipped
     - Load rates of a transposed B and an im2col A, next to the packed B
       and row-major A of the same shape
   * - ``prior_c_fence_chain``
     - layout
     - GEMM, FENCE, GEMM with the first job's D as the second's prior C, in
       INT32, FP32 and FP16 accumulation, and a third job that reads the
       second's D behind the fence bit of its own descriptor (third review,
       case 13)
   * - ``prior_c_ragged`` (and ``_ship``)
     - both
     - Prior C on jobs whose second block column is nine sub-tiles wide
       (``N`` = ``blk`` + 9 × ``LANES``, 200 in the shipped build), so the
       next block row reuses entries that the ragged block left unused, with
       K of two chunks, of one chunk (every first update is also a final
       one) and under one slice
   * - ``prior_c_slverr_drain``
     - layout
     - SLVERR and DECERR on the first, a middle and the last prior C line of
       a job that follows a multi-block job without a fence. The earlier job
       retires complete, the ring halts at the prior-C job with the failing
       burst's address, and a restart runs both to the model's result. At
       least one round must fail a C read before the earlier job's
       interrupt, which shows the error met the earlier job's drain
   * - ``prior_c_abort``
     - layout
     - An abort 0 to 300 cycles after the first prior C read of a job behind
       a multi-block job, then a restart of the same jobs or of a different
       prior-C job in the head slot
   * - ``prior_c_switch``
     - layout
     - Jobs with and without prior C back to back in every order, with
       changing formats, accumulations and ragged block columns, no fence
       between them
   * - ``prior_c_multiblock``
     - layout
     - FP16 and FP32 prior C on jobs of several blocks and chunks, an FP32
       prior C of mixed sign and size beside a cancelling BF16 product, and
       INT32 prior C over three chunks
   * - ``drain_full_boundary`` (and ``_ship``)
     - both
     - The write path slowed to 12% to 25% ready with a 150 to 300 cycle
       response, so the finals of a one-chunk job fill the drain buffer,
       while the next job starts in another output format and accumulation
       (MXFP4 to requantized INT8 to FP16 with BF16 output, FP8 to INT32
       prior C to MX output, MXFP4 with FP16 accumulation to BF16 with MXFP4
       output). ``CNT_STALL_DRAIN`` must count in every round
   * - ``conv_channels``, ``conv_channels_b``
     - layout
     - 3×3 convolutions over 16, 48 and 64 INT8 channels and 32 MXFP4
       channels at strides 1 and 2, and 48 channels at stride 2 with
       dilation 2. Stride-1 cases start A on a line with unpadded rows, the
       others at random offsets. The INT8 results go to ConvInteger
   * - ``trans_ragged``
     - layout
     - ATTN_PV and ``b_kn`` jobs with transposed B of 4-, 8- and 16-bit
       elements (FP4, MXFP4, INT8, FP8, FP16, BF16) and ragged N and K,
       under read latencies of 60 to 250 cycles, 35% to 60% read-data
       valid, 40% address ready and, in every other round, 80 more cycles on
       the B stream
   * - ``toggle_held_format_change_layout``
     - layout, with toggle coverage
     - The unused FP16 high-part bits do not toggle in an FP16 job that
       follows an INT8, an FP8 or a BF16 job, so a design that loads zeros
       there at the format change is seen. A second FP16 job with the same
       operand profiles follows each one as a control
   * - ``utilization_conv3x3_c64``, ``utilization_conv3x3_c16``,
       ``utilization_conv3x3_c64_s2``
     - shipped
     - A 3×3 INT8 convolution with padding 1, 128 output channels, a 32×32
       output and requantized INT8 output, with 64 input channels (target
       at least 85%), 16 input channels and stride 2 (reported). The ideal
       step count uses K of the padded channels, 32 per tap
   * - ``utilization_attn_pv_int8``, ``utilization_gemm_bkn_int8``,
       ``utilization_attn_pv_mxfp4``
     - shipped
     - P of 256×1024 times V of 1024 rows by 128 columns in a tensor with a
       1 KB row stride: INT8 ATTN_PV (target at least 70%), and a ``b_kn``
       GEMM of the same shape and an MXFP4 ATTN_PV (reported)
   * - ``utilization_int8_prior_c_256``
     - shipped
     - The 256×256×1024 INT8 GEMM with an INT32 prior C (target at least
       80%, finding 14)
   * - ``utilization_int8_int8out_256``, ``utilization_fp8_e4m3out_256``
       (five seeds each)
     - shipped
     - The 256×256×1024 GEMM in INT8 with requantized INT8 output and in
       FP8 with E4M3 output (target at least 90%, as for wide output)
   * - ``sem_signal_queue``
     - layout
     - Three SEM_SIGNALs waiting behind GEMMs whose write responses come
       300 to 500 cycles late, two of them back to back, with later GEMMs
       fetched and loaded meanwhile. Each signal must be one single-beat
       write issued only after every store of the jobs before it and every
       earlier signal was answered, the GEMM behind the first signal must
       read its A before that signal is written, and in the second round a
       job with the fence bit must read nothing until every earlier job,
       signals included, has retired
   * - ``sram_sleep_halted``
     - layout
     - The ring stopped with descriptors on it after a read SLVERR, after
       an abort and with ENABLE clear. Every RAM wrapper must be asleep 400
       cycles later (``IDLE_DELAY`` of 32) and stay asleep for 200 more,
       must be asleep again 100 cycles after a ``STATUS`` read, may never
       be accessed asleep, and must wake for the restart or the enable,
       whose jobs run at once to the model's result
   * - ``prior_c_alternate`` (and ``_ship``)
     - both
     - Eight jobs with and without prior C in turn, with no fence, in
       INT32, FP32 and FP16 accumulation, including ragged block columns,
       so the loads of each job meet the last block of the one before
   * - ``prior_c_freed_stop``
     - layout
     - Abort, SLVERR and DECERR while prior C is written into the entries
       that the block before frees, then a restart: block (0,0) of a
       2×3-block, three-chunk INT32 prior-C job, and the last, ragged block
       of a job without prior C in front of an FP16 or FP32 prior-C job.
       Each stop comes just after the first store burst of the draining
       block, an abort 0 to 20 cycles later and a read error on the next C
       read (every C line not yet read is made to fail). The syndrome, head
       and error address are checked and the restart runs to the model's
       result. A stop counts as inside the window when a store burst of the
       draining block is still unanswered or not yet issued, and at least
       one abort and one read error must do so

All throughput tests run under the conditions of the GEMM targets: the first
read beat 120 cycles after its address, the write response 48 cycles after
the last beat and three beats in four on each data channel. Each figure is
counted from the doorbell to the interrupt and prints a ``RESULT`` line, and
a figure with a target fails its test when it misses. Every 90% target runs
at five seeds, as ``<test>`` and ``<test>_2`` to ``<test>_5``. The seed
changes the operand values and where A, B and D start, because each region
is placed up to three lines past the previous one.

Same-bank line pairs
~~~~~~~~~~~~~~~~~~~~

``rready_pair_hold`` cannot form a same-bank line pair with the DMA as
built. Line ``l`` of row ``r`` sits in bank ``(r + l) mod LANES`` of its
group, and the DMA pairs only lines ``l`` and ``l + 1`` of one row on a port
pair, whose banks differ by one in both builds. The directed layout of the
test already places two lines of one source beat in one bank: with 64-byte A
rows read from 32 bytes past a beat boundary, a beat carries line 1 of row
``j`` and line 0 of row ``j + 1``, and both map to bank ``(j + 1) mod
LANES``. The DMA writes those as two single-line writes, so no pair forms and
no read beat is held. The check would see a pair only if the DMA began to
pair lines of different rows. The im2col bursts of one tap over a run of
output pixels pair line ``t`` of rows ``p`` and ``p + 1``, which also lie in
different banks.

Unit tests
----------

Four units have testbenches of their own, and the transposer and the
RAM-backed FIFO have small ones. ``make test-unit`` runs all of them. Each
bench takes its expected values from the reference model's functions, never
from its own arithmetic, and runs with the unit's assertions bound in. The
DMA bench is the exception for stores and semaphore writes, whose bytes it
computes from the interface specification.

Lane
~~~~

The lane testbench (``dv/unit/lane``) drives tmx_unpack and tmx_array in
both builds and scores every group sum against the reference model. It then
runs single lanes of 32, 4 and 2 multipliers through the formal harness,
whose specification assertions run there too.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``dense_random``, ``extreme_values``
     - Dense INT8 steps back to back, and extremes starting with −128 × −128
       on every term
   * - ``sparse_zero_terms``, ``zero_groups``
     - Zero terms next to large held operands (finding 8), and all-zero
       groups on the first and last lane rows and at random (finding 6)
   * - ``masked_lanes``, ``bubbles``
     - Masked lanes deliver zero and keep still, and idle steps with exact
       and with free-running lane enables
   * - ``skip_isolation``
     - A zero A group on lane row 0 while B loads every step: the lanes of
       that row do not move (second review, case 5)
   * - ``flush_and_reset``
     - Flush and reset in mid-traffic, each followed by a step in the first
       cycle after it
   * - ``zero_skip_toggles``
     - Lane register toggles with half of the A groups zero are at most 60%
       of the dense run's
   * - ``fp8_dense``, ``fp8_wide_range``, ``fp8_cancellation``,
       ``fp8_sparse_zero_groups``, ``fp8_specials``
     - E4M3 and E5M2 in any pairing: dense values, subnormals beside large
       operands, near-total cancellation, sparse zeros and zero groups, and
       infinities and NaNs beside zeros, which must not skip
   * - ``format_switch``, ``format_switch_all``
     - INT8 and FP8 sweeps, then every format class, back to back with no gap
   * - ``mxfp8_scales``, ``fp4_two_groups``
     - MX block scales and NaN scales, and the two FP4 groups of a step
       skipping on their own (finding 2)
   * - ``fp16_bf16_halves``
     - FP16 and BF16 on both slice halves with subnormals, extremes,
       specials and zero groups (finding 5)
   * - ``e4m3_subnormals_with_large``, ``fp16_subnormals_with_large``,
       ``fp8_cancellation_sign``, ``e5m2_inf_times_zero``, ``e4m3_nan``,
       ``e8m0_nan_scale``
     - Single-lane directed cases of the requirements' corner cases
   * - ``mxfp4_two_groups_2p20``
     - Two MXFP4 groups of one step with 2^20 between their scales
       (finding 2)
   * - ``bf16_held_slices``, ``zero_term_after_inf``
     - BF16 leaves the last three multipliers of each quad holding, and a
       zero term next to an old infinity gives no NaN (finding 8)
   * - ``random_formats_<n>``, ``fp4_half_skips_<n>``, ``specials_<n>``
     - Random sweeps of every format class, FP4 half skips with held rows,
       and specials with NaN scales, on lanes of ``n`` = 32, 4 and 2
       multipliers

Accumulator
~~~~~~~~~~~

The accumulator testbench (``dv/unit/acc``) drives tmx_acc and tmx_post
with the step walk of tmx_seq and checks every drained value, write beat and
entry free against the model's accumulation functions. Half of its prior C
blocks send their C beside the block's own steps, each first update waiting
for tmx_acc's report that its entry's C is written, and a case fails if no
first update went out ahead of the block's last line of C. The bench also
binds the prior C checker.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Builds
     - What it shows
   * - ``full``
     - shipped
     - Whole blocks of two chunks with zero and bias start values and INT32
       and requantized INT8 output
   * - ``narrow``
     - both
     - Blocks of up to eight sub-tile columns, which reach the bypass at 8,
       9 and 10 steps
   * - ``random``
     - both
     - Random blocks, at least one of which waits for a full drain buffer
   * - ``reset``, ``mixed_reset``
     - both
     - Reset and flush in mid-traffic, with a step in the first cycle after
       each, and a one-row sub-tile row before them
   * - ``queue``
     - both
     - Wide and narrow single-pass blocks in turn, so that rows complete
       while the previous row drains
   * - ``mixed``, ``mixed_narrow``
     - both
     - FP32, FP16 and INT32 accumulation with one and two adders, reaching
       every listed rounding situation (zero on −0, NaN and infinity,
       overflow, subnormal, signed zero, cancellation), and narrow blocks
       whose updates reach every forwarding point
   * - ``edges``
     - both
     - Prior C aimed at the rounding edge cases, one update per entry
   * - ``modes``
     - both
     - Short blocks back to back, each in another accumulation and start
       value

Post-processor
~~~~~~~~~~~~~~

The post-processor testbench (``dv/unit/post``) checks every output element
against the model's post functions at 16 elements per cycle in the shipped
build and ``2·LANES`` in the layout build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``readme``
     - The README's worked FP16 to E4M3 and E5M2 cases and MX blocks
   * - ``rate``
     - Whole blocks in FP32, MXE4M3, MXFP4, INT8 and BF16 output at full
       output rate: the drain is never held (finding 17)
   * - ``int``, ``ties``, ``requantize_ties``
     - Requantization with ties at every rounding point, including products
       of up to 62 bits, and INT32 values rounded to FP32 by the scale step
   * - ``scale``, ``special``
     - Per-column FP32 scale and bias, products in the FP32 subnormal range,
       and infinities and NaNs
   * - ``leaky``, ``clamp``
     - Leaky ReLU and clamp bounds in either order
   * - ``mx``
     - MXE4M3, MXE5M2 and MXFP4 output blocks with slow scale output
   * - ``random``
     - Random blocks of every kind under ready and output backpressure
   * - ``flush``, ``reset``
     - Flush and reset in mid-block, then three more blocks

DMA
~~~

The DMA testbench (``dv/unit/dma``) has its own AXI memory with reordering
between IDs, backpressure and injected errors. The write-path bench (``wr``)
holds the store path alone, and the unit bench holds the whole tmx_dma in
the shipped (``unit``) and layout (``layout``) builds. Every store is
checked byte by byte, every load line against the load model described
below, and every error against the interface specification's drain rules.

.. list-table::
   :header-rows: 1
   :widths: 36 16 48

   * - Test
     - Benches
     - What it shows
   * - ``wr_directed``, ``wr_tiles``, ``wr_random``
     - wr, and unit for ``wr_directed``, unit and layout for ``wr_random``
     - Directed rows at every alignment and 4 KB boundary, whole output
       tiles, and random blocks with merging rows
   * - ``wr_slverr``, ``wr_decerr``, ``wr_slverr_wstall``,
       ``wr_slverr_b2b``, ``wr_decerr_b2b``
     - wr, and unit for ``wr_slverr_wstall``
     - A write error in the middle of a job, with W held back, with a second
       error of the same job, and with the block's last burst OK right
       after it. Later errors are not reported
   * - ``wr_abort``, ``wr_abort_wstall``, ``wr_reset``
     - wr, and unit for ``wr_abort``
     - A drain of every job in flight at a random point, with W held back,
       and reset in mid-traffic with a command in the first cycle after it
   * - ``wr_rate``, ``wr_rate_packed``
     - wr, unit
     - One 512-byte row every 16 cycles at a 48-cycle write response, with
       rows apart and packed
   * - ``wr_mx_random``, ``wr_mx_hold``, ``wr_mx_slverr``,
       ``wr_mx_decerr``, ``wr_mx_abort``
     - wr, unit for ``wr_mx_random``, ``wr_mx_hold`` and ``wr_mx_slverr``,
       layout for ``wr_mx_random``
     - MX output with its scale stream: random blocks, neither stream
       waiting for the other, errors on a scale burst and an abort
   * - ``wr_rate_mx``, ``wr_rate_mx_span``, ``wr_rate_mx_packed``
     - wr, and unit for ``wr_rate_mx``
     - The store rate with MX scales, one scale burst per sub-tile row
       (finding 11)
   * - ``sem_basic``, ``sem_slverr``, ``sem_decerr``, ``sem_abort``
     - wr, unit except ``sem_decerr``, layout for ``sem_basic``
     - Semaphore writes between store bursts, their errors and an abort
       caught with the write queued, out or answered
   * - ``un_mixed``, ``un_span``
     - unit, layout
     - Jobs of one or two chunks with parameters and stores, and rows at
       most 64 bytes apart read as their covering span
   * - ``un_rd_slverr``, ``un_rd_decerr``, ``un_scale_slverr``,
       ``un_prior_decerr``
     - unit, and layout for ``un_rd_slverr``
     - A read error on A, B scales or prior C of one job while the jobs
       before it store
   * - ``un_two_errors``, ``un_two_errors_rd``
     - unit
     - A read and a write error on two jobs in either order: the drain ends
       at the earlier job
   * - ``un_abort``, ``un_reset``
     - unit, and layout for ``un_abort``
     - An abort and a reset in mid-traffic, then more jobs
   * - ``un_scale``, ``un_prior``, ``un_mx_mixed``
     - unit, layout
     - Scale tiles in every read shape (finding 10), prior C of 32- and
       16-bit values with the accumulator holding its ready low, and random
       MX jobs
   * - ``un_rready``, ``un_rready_throttled``
     - unit
     - ``rready`` drops for one cycle at a time only, with same-bank pairs
       at row ends and compute refusing the A ports one cycle in sixteen
   * - ``un_conv``, ``un_conv_fp4``, ``un_conv_16``, ``un_conv_mx``
     - unit, layout
     - im2col A loads of 8-, 4- and 16-bit elements, and MX convolutions
       with their activation scales
   * - ``un_conv_slverr``, ``un_conv_decerr``
     - unit, and layout for ``un_conv_slverr``
     - An error on a source beat of an im2col load
   * - ``un_trans``, ``un_trans_fp4``, ``un_trans_8``, ``un_trans_16``
     - unit, and layout except ``un_trans_8``
     - Transposed B tiles of mixed and of single element widths
   * - ``un_scale_trans``, ``un_mx_trans``, ``un_scale_trans_slverr``
     - unit, layout
     - Transposed B scales over full and ragged widths and ragged K, with
       spans, a span across a 4 KB boundary and rows a page apart, mixed
       with plain scale loads, and an error on the last row
   * - ``un_plane``, ``un_plane_mixed``, ``un_plane_decerr``,
       ``un_plane_prior_slverr``
     - unit, and layout except ``un_plane_prior_slverr``
     - Loads of every stream in planes with ragged last planes, unaligned
       plane strides and a plane edge just before a 4 KB boundary, and read
       errors on a plane A tile and a plane prior C
   * - ``xf_trans_ragged4``, ``xf_trans_ragged8``, ``xf_trans_ragged16``
     - unit, layout
     - Ragged transposed tiles of one width back to back under long,
       varying read latency and refused scratchpad ports
   * - ``xf_trans_rready``, ``xf_trans_rready16``
     - unit
     - Full transposed tiles at full read rate, with ``rready`` dropping for
       one cycle at most
   * - ``xf_conv_s2_d2``
     - unit, layout
     - A 48-channel layer with stride 2 and dilation 2 and MXFP8 scales
   * - ``xf_conv_tap``
     - unit, layout
     - Tap-major im2col layers with whole-line taps, strides and dilations 1
       to 3, padding, unaligned starts and tiles that start inside an output
       row, at a read latency of 20 to 200 cycles, read data on 80% of the
       cycles and scratchpad ports refused on 20%
   * - ``un_conv_rate``, ``un_conv_rate_c16``, ``xf_conv_rate_s2``,
       ``un_trans_rate``, ``un_scale_trans_rate``
     - unit
     - Load rates of im2col A with 64 and 16 channels and at stride 2, of a
       transposed 128-column B tile, and the load time of a transposed MXFP4
       B-scale tile. These print their figures and have no threshold
       (finding 17)

Transposer and FIFO
~~~~~~~~~~~~~~~~~~~

The transposer testbench (``dv/unit/xpose``) compares every output line with
the load model's transposed lines in both builds: ``stream4``, ``stream8``
and ``stream16`` stream full tiles of one width, ``ragged4``, ``ragged8``
and ``ragged16`` ragged ones, ``mixed``, ``natural`` and ``random`` mix
widths and tiles of natural order under backpressure, ``slow_out`` and
``slow_in`` starve either side, and ``flush`` and ``reset`` cut sets in the
middle. The FIFO testbench (``dv/unit/fifo``) pushes and pops tmx_fifo_ram
at random and at full rate against a queue, with flushes, once on the
behavioral RAM (``fifo_model``) and once on the ASAP7 macro models
(``fifo_macros``).

Load model
~~~~~~~~~~

The expected scratchpad, scale store, prior C and parameter data of every
DMA load come from the load model of the reference model, which turns a
load command and the memory image into the lines the command must write
and the beats its reads may touch. It was written from the load, MX scale,
convolution and transposed load sections of the microarchitecture document
and the load command fields of the shared header, without the DMA's own
code. The testbench compares every line written, checks that each report
comes after all the lines it covers, and rejects any read of a beat that
holds no byte of a load.

``make test-model`` checks the load model itself. For random GEMM, K×N
GEMM, attention and convolution jobs in every operand format it builds
the A, B and scale load commands of each chunk as the microarchitecture
document describes them and compares every line with the operand and
scale accessors of the job model, which follow the interface
specification's memory layouts. Worked cases with hand-written lines cover
a three-plane walk, an odd-length FP4 row, transposed 4-, 8- and 16-bit
elements, FP4 scale pairs, scale rows of a second row group, parameter
records and an im2col row with padding. It also runs random convolutions,
K×N GEMMs and attention batches through the model alone, with every INT8
one compared with ConvInteger or MatMulInteger and the floating-point ones
through the exact-arithmetic check. ``make test`` runs the reference model
alone through the Python cross-check as well.

Coverage
--------

The layout simulator of ``make test`` counts Verilator line and branch
coverage of the RTL, and the summary merges it over the passing layout
tests. Every unit must reach 90% of its lines and of its branches. Code that
no layout test can reach is excluded in ``dv/cov/exclusions.tsv``, one row
per statement with its reason, which are two arms of tmx_post_mx that only
the shipped build takes. An exclusion that a test
reaches, or that matches no point, fails the check. The testbench's
covergroups are the cover points of this plan: job shapes and layouts, the
value classes of operands, MX scales and outputs per format, MX output scale
bytes (zero, middle, the top that a finite block maximum reaches, and the
MXFP4 NaN scale) and job modes with their crosses. The transposer shapes of
every load with B along K are counted from the jobs as tmx_seq tiles them:
element width times the groups of a block column, width times the rows of
the last set, the last group of the columns (whole, part, odd FP4), and for
transposed B scales, read in column order, their groups and K blocks. Bins
that need a block column of more than 32 elements are reached only by the
shipped-build tests, so a summary of the layout tests alone reports them as
holes. Every bin must be hit by a
passing test of either build, unless ``dv/cov/known_holes.tsv`` lists it with
its reason. The rare bins are reached by directed jobs in ``prior_c_modes``
(BF16 with prior C, BF16 subnormal output, INT32 zeros) and
``mx_output_blocks`` (MX scales at the top of their range).

Formal proofs
-------------

``make formal`` proves the sequencer by k-induction at depth 12, in the
layout and shipped builds. The DMA's ready and reports, the drain frees and
the parameter frees are left free within their handshake rules. The proof
shows that compute reads a half only after its semaphores (A row groups, B
side, both MX scale loads) allow it, that loads go only to halves that
compute has released, and that a half the load walker has left holds every
tile and scale load of its chunk, each sent exactly once. It also proves the
accumulator's 8-step update spacing and the drain-slot and parameter-parity
rules. Every one of these properties is also a concurrent assertion that
runs in every simulation. The lane proofs feed a two-multiplier lane
from raw operand bytes through tmx_unpack and show it equal to a
combinational specification of those bytes for every INT8, FP8 and FP4
operand value, format pair and scale, by k-induction, and check the lane
control on INT8 and FP4 steps to a depth of 9 cycles. The INT8 proof takes
the multiplier outputs as free values tied to the specification's products,
and a separate proof shows each multiplier equal to that product of its
operand registers. The cmd proof runs tmx_cmd with a small
environment to a depth of 16 cycles from reset and shows that each launch
reads the ring slot just past the jobs in flight, that jobs retire in ring
order with the head at the oldest, that a failing job never retires and
that a drain halts the ring at its slot.

Planned cases
-------------

These cases wait for features that are not built:

* ``make pnr`` on the layout build (finding 12), which does not fit this
  machine.
