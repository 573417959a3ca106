Test plan
=========

Every test below is self-checking. The top-level tests compare the whole
memory image after each job with the reference model, which was written from
the interface specification and the numerical specification of the README.
They run with assertions on, random initial state, fixed seeds and a cycle
watchdog, and ``make test`` runs all of them. Most random traffic uses the
layout build, and the measurements and a directed set use the shipped build.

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
   * - ``abort_restart``, ``slverr_restart``, ``abort_during_error``
     - both
     - Abort and SLVERR in mid-chunk, restart of the same and of a different
       job, abort widening an error drain (finding 4)
   * - ``err_overlap_predecessor``
     - both
     - An error on the first load of a job whose predecessor is still storing
       (finding 3)
   * - ``enable_toggle``
     - layout
     - ENABLE switched off and on while jobs are queued
   * - ``reset_mid_traffic``, ``reset_first_cycle``
     - both
     - Reset with bursts outstanding, and a register access and a doorbell in
       the first cycle after reset (second review, case 2)
   * - ``qchannel_idle_accept``, ``qchannel_busy_deny``,
       ``qchannel_doorbell_deny``, ``qchannel_random``
     - layout
     - Quiesce accepted when idle, denied with work pending or a doorbell
   * - ``qchannel_access_wakes``
     - layout
     - A register write during quiescence raises ``qactive`` and completes
       after the exit (second review, case 1)
   * - ``latency_64x64x64``, ``utilization_256x256x1024``
     - shipped
     - The latency and utilization targets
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
     - both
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
       ``utilization_mxfp4_mxout_256``
     - shipped
     - FP8 and MXFP4 utilization, and MXFP4 output with one scale burst per
       sub-tile row (findings 7, 10 and 11)
   * - ``toggle_zero_skip``, ``toggle_idle``, ``toggle_stall_hold``,
       ``toggle_sram_sleep``, ``toggle_held_slices``
     - both, with toggle coverage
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
   * - ``nn_mix_random``, ``nn_mix_kn_random``, ``nn_directed`` (and
       ``_kn``)
     - both
     - Convolution, attention, K×N and plain GEMM jobs mixed in one ring,
       and directed cases at each build's block size. The K×N set has an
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
   * - ``utilization_int8_prior_c_256``, ``utilization_int8_int8out_256``,
       ``utilization_fp8_e4m3out_256``
     - shipped
     - The 256×256×1024 GEMM with an INT32 prior C (target at least 80%),
       and in INT8 with requantized INT8 output and FP8 with E4M3 output
       (target at least 90%, as for wide output)

All throughput tests run under the conditions of the GEMM targets: the first
read beat 120 cycles after its address, the write response 48 cycles after
the last beat and three beats in four on each data channel. Each figure is
counted from the doorbell to the interrupt and prints a ``RESULT`` line, and
a figure with a target fails its test when it misses.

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

The lane testbench drives tmx_unpack and tmx_array, and single lanes of 32, 4
and 2 multipliers, in every operand format against the reference model's
group sums, including ``skip_isolation`` (a skipped lane's multiplier inputs
do not toggle, second review case 5), ``bf16_held_slices`` and
``zero_skip_toggles``. The accumulator testbench drives tmx_acc and tmx_post
with the step walk of tmx_seq and checks every drained value against the
model's accumulation functions, with the bypass at 8, 9 and 10 steps, every
rounding edge, prior C and masked-lane toggles. The post-processor testbench
checks every output format, MX block and activation against the model's post
functions at 16 elements per cycle. The DMA testbench has its own AXI memory
with reordering between IDs, backpressure and injected errors, and covers 4
KB boundaries, unaligned rows, span reads, row merging, MX scale stores and
error drains. ``make test`` also runs the reference model alone through the
Python cross-check.

The expected scratchpad, scale store, prior C and parameter data of every
DMA load come from the load model of the reference model, which turns a
load command and the memory image into the lines the command must write
and the beats its reads may touch. It was written from the load, MX scale,
convolution and transposed load sections of the microarchitecture document
and the load command fields of the shared header, without the DMA's own
code. The testbench compares every line written, checks that each report
comes after all the lines it covers, and rejects any read of a beat that
holds no byte of a load. The semaphore writes (``sem_basic``,
``sem_slverr``, ``sem_decerr``, ``sem_abort``) are checked against bytes
computed in the testbench from the interface specification.

``make test-model`` checks the load model itself. For random GEMM, K×N
GEMM, attention and convolution jobs in every operand format it builds
the A, B and scale load commands of each chunk as the microarchitecture
document describes them and compares every line with the operand and
scale accessors of the job model, which follow the interface
specification's memory layouts. Worked cases with hand-written lines cover
a three-plane walk, an odd-length FP4 row, transposed 4-, 8- and 16-bit
elements, FP4 scale pairs, scale rows of a second row group, parameter
records and an im2col row with padding.

The DMA tests cover im2col loads (``un_conv``, ``un_conv_fp4``,
``un_conv_16``, ``un_conv_mx``, ``un_conv_slverr``, ``un_conv_decerr``),
transposed loads (``un_trans``, ``un_trans_fp4``, ``un_trans_8``,
``un_trans_16``), transposed B scales (``un_scale_trans``, ``un_mx_trans``,
``un_scale_trans_slverr``) and plane loads on every stream (``un_plane``,
``un_plane_mixed``, ``un_plane_decerr``, ``un_plane_prior_slverr``), and
measure the load rates (``un_conv_rate``, ``un_conv_rate_c16``,
``xf_conv_rate_s2``, ``un_trans_rate``) and the load time of a transposed
MXFP4 B-scale tile (``un_scale_trans_rate``). The ``xf_*`` tests load
transposed 4-, 8- and 16-bit tiles with ragged N and K under read latency
and back-pressure, and a 48-channel im2col at stride 2 and dilation 2. ``un_scale_trans`` takes FP4 pairs and 8-bit scales over
full and ragged widths (a partial last column group, one column, ``LANES``−1
columns) and ragged K, with spans, a span across a 4 KB boundary and rows one
page apart, mixed with plain scale loads and B tiles of both layouts.
``un_plane`` loads A, B, both scale streams, prior C and parameters in planes
with ragged last planes, unaligned plane strides, contiguous planes, planes
of one row and a plane edge 10 bytes before a 4 KB boundary, and then runs
random MX jobs with 70% of the plain loads in planes. The read errors hit the
last row of a transposed scale load, of a plane A tile and of a plane prior
C. The transposer
has a testbench of its own (``dv/unit/xpose``) that compares every output
line with the load model's lines under back-pressure, flush and reset, in
both builds. The RAM-backed FIFO has one too (``dv/unit/fifo``), which
pushes and pops at random and full rates against a queue, with flushes, on
the behavioral RAM and on the ASAP7 macro models. ``make
test-model`` runs random convolutions, K×N GEMMs and attention batches
through the model alone, with every INT8 one compared with ConvInteger or
MatMulInteger and the floating-point ones through the exact-arithmetic check.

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
MXFP4 NaN scale) and job modes with their crosses. Every bin must be hit by a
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
runs in every simulation. The lane proofs show a two-multiplier lane equal
to a combinational specification for every FP4 and FP8 operand value,
format pair and scale, by k-induction, and check the lane control on FP4
steps to a depth of 8 cycles. The cmd proof runs tmx_cmd with a small
environment to a depth of 16 cycles from reset and shows that each launch
reads the ring slot just past the jobs in flight, that jobs retire in ring
order with the head at the oldest, that a failing job never retires and
that a drain halts the ring at its slot.

Planned cases
-------------

These cases wait for features that are not built:

* ``make pnr`` on the layout build (finding 12), which does not fit this
  machine.
