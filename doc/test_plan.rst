Test plan
=========

Every test below is self-checking. The top-level tests compare the whole
memory image after each job with the reference model, which was written from
the interface specification and the numerical specification of the README.
They run with assertions on, random initial state, fixed seeds and a cycle
watchdog. Most random traffic uses the layout build, and the measurements and
a directed set use the shipped build. ``make test`` runs every test of the
list except the shipped toggle tests, whose simulator is too slow to build
in CI, so they run in ``make test-toggle-ship``. A test named in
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
   * - ``reset_waiting_valids``
     - layout
     - A reset while an AR, an AW and a W beat each wait with their ready
       held low, with ``rst_n`` lowered just after a rising edge and just
       after a falling edge, for one edge and for several. ``arvalid``,
       ``awvalid`` and ``wvalid`` must be low before the first edge that
       samples the reset, and a job after it runs to the model's result.
       In every test the testbench checks the outputs that the interface
       specification's Reset section fixes at power-on, in the first cycle
       of every reset (also when ``rst_n`` falls after a falling edge) and
       in every later reset cycle
   * - ``reset_one_edge``
     - layout
     - Resets of one edge, and some of two and three, before the doorbell,
       during descriptor and extension record reads, loads, compute and
       stores with write data pending, in the cycle of the interrupt, while
       halted after an error, during an abort drain, while quiescing and
       quiesced, and at random cycles. Each reset is followed by every
       register's reset value and fresh jobs checked against the model, every
       ready and valid output is checked low from the first reset cycle, and
       a planned point that is not reached fails the test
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
     - The 16-bit walk over both slice halves, and its steady state of 512
       MACs per cycle in FP16 and BF16 counted over the middle chunk of a
       three-chunk job (finding 5)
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
   * - ``toggle_zero_skip``, ``toggle_stall_hold``, ``toggle_sram_sleep``,
       ``toggle_held_slices``
     - both, with toggle coverage (the shipped ones in
       ``make test-toggle-ship``)
     - The zero-skip energy target. Operands held on stalls: the
       same register toggles with and without stalls, valid flags and step
       tags aside, and no lane operand register ever zero in a stalled dense
       job. Every RAM wrapper asleep after the idle delay, none accessed
       while asleep, and all woken for a job rung while they sleep. BF16
       quad slots 1 to 3 and the unused FP16 high-part bits never toggle
   * - ``toggle_idle``
     - both, with toggle coverage (the shipped one in
       ``make test-toggle-ship``)
     - No array or accumulator toggle in the 2,000 cycles that start 16
       cycles after the job retires, and ``BUSY`` clear after them. The
       retirement is the cycle in which ``RING_HEAD`` advances, one cycle
       before ``irq`` rises, and a window that opens any later fails the test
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
     - The rejects of the convolution and attention job types, each without
       any operand read of the rejected job, and a restart, and MX operands
       on ATTN_PV and on K×N GEMMs accepted and run to the model's result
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
   * - ``ext_record_abort``
     - layout
     - An abort around the record read of an E4M3 job whose record spans
       two beats, behind an INT8 GEMM whose held A and B reads keep 15 read
       slots, so that the first record read takes the last slot. Six rounds
       place the abort after the job's descriptor read and return, at and
       after the first record read's grant, and at and after its return,
       with offsets drawn from the seed. No address of either job, the
       second record beat included, may appear later than 8 cycles after
       the abort is accepted, the syndrome names the GEMM, and the restart
       and a later batch run to the model's result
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
   * - ``mx_store_order``
     - layout
     - An INT8 GEMM with INT32 output and an odd ``d_stride`` (16 rows of
       16 columns and K of 6 chunks, and variants), then with no fence a
       1×1×1 FP16 job with MXFP4 output whose scale byte lies in the GEMM's
       last D row, with write data taken on about one cycle in four and
       responses within 30 cycles. Every store burst of the GEMM must have
       its address before any burst of the MX job, and the scale byte must
       hold the MX job's value
   * - ``store_order_random`` (three seeds)
     - layout
     - Batches of four to six GEMMs with INT, float and MX outputs (tiny MX
       jobs among them) whose D regions and scale tensors overlap inside one
       area, under 10% to 50% write-data ready. The image must be that of
       the jobs applied in ring order, and the store bursts must go out in
       job order. A burst is given to the jobs whose outputs hold all of its
       strobed bytes, less any job that another burst owned by that job
       alone already writes one of those bytes for
   * - ``sparse_equal_indices``, ``sparse_one_nonzero``
     - layout
     - 2:4 sparse INT8 and FP8 GEMMs over ragged block columns and chunks
       whose groups mostly select one position twice, or keep one nonzero
       value with a zero in the spare place at any position (every group in
       the last round). The B tensors are written by the test, and the INT32
       results of the INT8 jobs are recomputed from the bytes in memory with
       the sum of the interface specification before the design is compared
       with the model
   * - ``sparse_zero_groups``
     - layout
     - All-zero value groups in INT8 and FP8, with every third column zero
       in its first and last 64 positions and every fourth A row zero in its
       first 64. ``CNT_ZERO_SKIP`` must move
   * - ``sparse_k_tail`` (and ``_ship``)
     - both
     - K of 3, 5, 27, 33, 65, 102, ``CHUNK_BYTES`` + 2, ``CHUNK_BYTES`` + 97
       and 2 × ``CHUNK_BYTES`` + 63, so that K mod 4 is 1, 2 and 3 and the
       upper A line of the last slice lies inside K or wholly past it. The
       last group of every column keeps two nonzero values, on two positions
       inside K or, with one position left, on that position twice or on a
       position past K (review finding 20)
   * - ``sparse_conv_c3``
     - layout
     - 3×3 sparse convolutions over 3 input channels in INT8 and FP8, at
       strides 1 and 2. K is 288, and every tap holds one group of three
       channels, mostly with two nonzero values, and seven groups of channel
       tail (finding 20)
   * - ``sparse_fp8_a_specials``
     - layout
     - FP8 sparse GEMMs whose columns keep the same positions in each group,
       with A infinities (E5M2) and NaNs at pruned positions of rows 4r, at
       one kept position of rows 4r + 1, at both in rows 4r + 2 and at none
       in rows 4r + 3. With FP32 output and accumulation, the model's rows
       must be finite, NaN or infinite as the specification says before the
       design is compared with the model. E4M3 output and FP16 accumulation
       are compared with the model only, and a generated job with specials
       at pruned and kept positions runs beside each (finding 19)
   * - ``sparse_index_error`` (and ``_ship``)
     - both
     - SLVERR and DECERR on one index beat: in the second chunk of block
       column 1 of an INT8 GEMM, on the first index beat of an FP8 GEMM, on
       the last index byte of an INT8 convolution, and in mid-tile of a
       column-strided FP8 B. Each failing job sits between an earlier dense
       or sparse job and a later sparse one, and the checks are those of
       ``trans_load_error``, with the index tensors of the stopped jobs added
       to the stopped regions
   * - ``sparse_index_abort``
     - layout
     - An abort while index reads are outstanding, with the scale stream
       slowed by 150 cycles, in an INT8 GEMM, an FP8 GEMM of three chunks and
       an FP8 convolution, then a restart of the same jobs
   * - ``sparse_index_qchannel``
     - layout
     - A Q-channel request while index reads are outstanding is denied
       within 50 cycles and held until ``qreqn`` rises, the job matches the
       model, and the idle block then accepts, wakes and runs a sparse job
   * - ``reject_sparse``
     - layout
     - The sparse bit on MXE4M3, MXFP4, FP4, FP16 and BF16 GEMMs, INT8 and
       E4M3 ``b_kn`` GEMMs, INT8 ATTN_QK, E4M3 ATTN_PV, INT8 × E4M3 and
       E5M2 × INT8 GEMMs, and MXE5M2 and FP16 convolutions. Each is rejected
       with ``ERR_FORMAT`` before any read of its operands, parameters or
       extension record, and a sparse job then runs in its slot
   * - ``sparse_dense_back_to_back`` (and ``_ship``)
     - both
     - Eight jobs of one shape, formats, accumulation and output, dense and
       sparse in the order dense, sparse, sparse, dense, sparse, dense,
       dense, sparse with no gap: INT8 with INT8 output, E4M3 with E4M3
       output, E5M2 × E4M3 in FP32 and E4M3 × E5M2 in FP16 (finding 22)
   * - ``sparse_random_chunks_a``, ``sparse_random_chunks_b``,
       ``sparse_random_chunks_c``
     - layout
     - Random sparse GEMMs and convolutions of one to four chunks with
       ragged edges, every pattern of the job generator, packed and
       column-strided B, FP8 A specials at pruned and kept positions, and
       dense jobs of the same formats between them, under random, throttled
       and fast memory (finding 21)
   * - ``sparse_random_a``, ``sparse_random_b``, ``sparse_random_c``,
       ``sparse_random_d``
     - layout
     - Random sparse GEMMs and convolutions in INT8 and FP8 on one ring with
       random dense jobs of every format, and sparse and dense jobs of the
       same shape and formats back to back in either order, under random,
       throttled, fast and fixed memory. A run that draws no sparse job fails
   * - ``sparse_dense_equiv_a``, ``sparse_dense_equiv_b``,
       ``sparse_dense_equiv_c``
     - layout
     - Random sparse GEMMs and convolutions with distinct indices, each
       followed on the ring by the dense job on its decompressed B. Where A
       holds no infinity or NaN at a pruned position, the two outputs must
       match bit for bit in the model's image and in the design's memory,
       and a run that compares no pair fails (finding 19)
   * - ``sparse_dense_equiv_sweep``
     - layout
     - One sparse job for each of the 74 combinations of pair, accumulation
       and output (INT8 with its 10 outputs, the four FP8 pairs with FP32
       and FP16 accumulation and 8 outputs each), about a third of them
       convolutions, each followed by the dense job on its decompressed B.
       Both outputs must match bit for bit in the model and in the design,
       and ``cg_sparse_equiv`` bins every matched combination
   * - ``latency_sparse_64x64x64``
     - shipped
     - The 64×64×64 sparse INT8 GEMM with INT32 and INT8 output, against the
       1,500-cycle target of the dense job
   * - ``utilization_sparse_int8_256``, ``utilization_sparse_fp8_256``
       (five seeds each)
     - shipped
     - The 256×256×1024 sparse GEMM with packed weights, INT8 with INT8
       output and E4M3 with E4M3 output (target at least 75% of the sparse
       peak, finding 18)
   * - ``utilization_sparse_int8_int32out_256``,
       ``utilization_sparse_fp8_fp32out_256``,
       ``utilization_sparse_conv3x3_c64``
     - shipped
     - The same GEMMs with INT32 and FP32 output, and the 3×3 INT8
       convolution of 64 to 128 channels of ``utilization_conv3x3_c64`` with
       sparse weights, reported without a target
   * - ``toggle_sparse_int8_layout``, ``toggle_sparse_int8``
     - both, with toggle coverage
     - Lane-array register toggles of a sparse INT8 GEMM of one block and two
       chunks against its dense equivalent on the decompressed B, each
       measured right after a job of the other kind. Both run the same dense
       MACs, so the ratio is also that of toggles per dense MAC. Reported
       without a target

All throughput tests run under the conditions of the GEMM targets: the first
read beat 120 cycles after its address, the write response 48 cycles after
the last beat and three beats in four on each data channel. Each figure is
counted from the doorbell to the interrupt and prints a ``RESULT`` line, and
a figure with a target fails its test when it misses. Every 90% target runs
at five seeds, as ``<test>`` and ``<test>_2`` to ``<test>_5``. The seed
changes the operand values and where A, B and D start, because each region
is placed up to three lines past the previous one.

The FP16 and BF16 steady state is not taken from the job time. The
scratchpad monitor records the cycle of every step at the step port of
tmx_spm, and steps reach tmx_array from there through tmx_spm and tmx_unpack
with no backpressure, so that port carries the array input rate. The test
runs one 128×128 job of three chunks in each format, with M and N filling the
block and K whole chunks, so every step carries 8 terms in each of the 64
lanes. The figure is the MACs of the middle chunk's 4,096 steps over the
cycles from its first step to its last, so it is 512 exactly when no cycle
of that window lacks a step, and the test fails otherwise. The test also
prints the chunk period, from the middle chunk's first step to the next
chunk's first step, which includes the hand-over between chunks and has no
stated target. Both formats give 4,096 cycles for the 4,096 steps of the
window, and a chunk period of 4,096 cycles.

Sparse figures count against the sparse peak of 4,096 dense MACs a cycle.
A sparse step covers one sub-tile and 64 dense K positions, so the ideal
of an M×N×K job is ceil(M/8)·ceil(N/8)·ceil(K/64) steps, 16,384 for the
256×256×1024 GEMM, or 1,024 a chunk. The figure is that count over the
cycles from the doorbell to the interrupt, as for the dense jobs, and the
convolution counts K with its padded channels.

The INT8 ATTN_PV job is bound by the number of reads, not by bytes. A chunk
needs 128 reads of 256 bytes for P and 256 reads of 128 bytes for V, because
rows 1 KB apart never merge. Of the 16 outstanding reads one is kept for
descriptors, and each of the other 15 is held for about 124 cycles (the
120-cycle latency and its beats), so a chunk takes at least 384 × 124 / 15,
about 3,170 cycles, against 2,048 steps. The test measures about 3,140 cycles
a chunk. Eight chunks of reads and the last chunk's steps take at least about
27,400 cycles, so no order of these reads within 16 outstanding gets past
about 60%.

The MXFP4 job with FP32 output meets 90% by a small margin where one output
row in four of the last block crosses a 4 KB page. Each crossing row needs
two write bursts, and with 4 writes outstanding at a 48-cycle response the
last block's tail grows from about 210 to about 500 cycles. Beside the ten
seeds of the test list, ten more seeds of each MXFP4 job were run by hand on
the shipped simulator of ``make test`` (``+TEST=<test>
+verilator+seed+<seed> +verilator+rand+reset+2 +MEM=fixed``):

.. list-table::
   :header-rows: 1

   * - Job
     - Seeds
     - Utilization
     - First step
   * - FP32 output
     - 177, 377, 877, 977, 1077
     - 91.96%, 91.85%, 91.82%, 91.95%, 91.73%
     - 1,224 to 1,268 cycles
   * - FP32 output, page-crossing rows in the last block
     - 277, 577, 677, 777, 1177
     - 90.47%, 90.22%, 90.28%, 90.17%, 90.34%
     - 1,226 to 1,280 cycles
   * - MXFP4 output
     - 178, 278, 378, 478, 578, 678, 778, 878, 978, 1078
     - 91.64%, 91.78%, 91.69%, 91.74%, 91.85%, 91.84%, 91.90%, 91.56%,
       91.82%, 91.80%
     - 1,225 to 1,279 cycles

Every seed meets 90%, the closest at 90.17% (seed 777, about 34 cycles of
margin). The first step comes about 1,230 to 1,280 cycles after the doorbell
against the plan's about 1,150. A trace of seed 477 shows why: the B tile is
complete about 1,155 cycles after the doorbell and A's first row group
after about 300, but the first step then waits for the chunk's MX scales.
The scale stream's 32-beat queue lets only two scale bursts be in flight, the
memory returns data in request order, and with B holding up to 12 slots of
16 beats each scale burst waits behind about 200 beats, so the seven scale
bursts of the first chunk finish last. Capping B at 8 slots while scale
beats are in flight brought the first step to 1,156 to 1,181 cycles in a
scratch build, but also lengthened the sparse 64×64×64 job by up to 90
cycles, because the sparse index tile uses the same stream, so it is not in
the design.

Same-bank line pairs
~~~~~~~~~~~~~~~~~~~~

Two lines that the DMA writes in one cycle on the two ports of an operand
never share a bank, so the upper port waits only for a compute read of its
bank group and never for its partner. Line ``l`` of row ``r`` sits in bank
``(r + l) mod LANES`` of its group, and the DMA checks the two lines at the
head of each stream before it puts them on a port pair. Two lines that would
meet in one bank go out as two single lines. For example, with 64-byte A rows
read from 32 bytes past a beat boundary, a beat carries line 1 of row ``j``
and line 0 of row ``j + 1``, which both map to bank ``(j + 1) mod LANES``,
and the two lines are written in two cycles. Lines ``l`` and ``l + 1`` of one
row, and the im2col lines ``t`` of rows ``p`` and ``p + 1``, always lie in
different banks and go out as pairs.

Because no test can make such a pair, the fact is an assertion on the ports
of tmx_spm (``tmx_spw_pair_sva``), which runs in every simulation of either
build. ``a_pair_banks`` fails when both ports of a pair hold lines for one
half in the same bank, and ``a_pair_wait`` fails when the upper port is
refused while compute reads none of its banks and the scratchpad is awake.
``c_pair_same_half`` covers two lines of one half on a pair. To show that
the checker can fail, the DMA's split of a same-bank pair was removed in a
copy of the RTL, which is a deliberate test bug and was not committed (the
clash term of ``tmx_dma_rd_spw`` tied to zero). On that copy
``int8_smoke_layout`` and ``int8_random_a`` of the layout build both stop on
``a_pair_banks`` of the B pair within their first job, while on the RTL they
pass, as do ``nn_conv_random_a``, ``nn_bkn_random``, ``stall_counters`` and
``conv_channels``, in which ``c_pair_same_half`` is hit 141 to 12,971 times.

Unit tests
----------

The lane, the accumulator, the post-processor and the DMA have testbenches
of their own. The scratchpad and the unpacker have small ones for the sparse
paths, and so do the transposer and the RAM-backed FIFO. ``make test-unit`` runs all of them. Each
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
   * - ``sparse_int8``
     - 2:4 sparse INT8 sweeps with random and equal indices, zero pairs,
       extremes, the upper A line past K, masks and bubbles, each group sum
       against the model's sparse group sum
   * - ``sparse_fp8_pairs``
     - Sparse FP8 in the four pairs of E4M3 and E5M2, with subnormals beside
       large values, cancellation and the upper A line past K
   * - ``sparse_fp8_specials``
     - A infinities and NaNs at pruned positions only, which must not reach
       the sums, then at kept positions, then anywhere with B specials and
       kept zeros beside them (finding 19)
   * - ``sparse_fp8_group_skips``, ``sparse_skip_isolation``
     - The two groups of a sparse FP8 step skipping on their own, and a zero
       A row on lane row 0 of sparse sweeps, whose lanes must not move
   * - ``sparse_dense_switch``
     - Sparse and dense INT8 and FP8 sweeps back to back with FP4 and BF16
       sweeps between them, holds and bubbles (finding 22)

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
   * - ``sparse``, ``sparse_narrow``
     - both
     - Dense, FP4 and sparse steps picked anew for every update, so the two
       sparse FP8 group sums join in series and one entry sees every change
       of step kind, and the same on narrow blocks that reach every
       forwarding point. A run without a sparse INT8 step, a step of each
       kind in FP32 and FP16, or a change between each kind and sparse fails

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
     - MX output with its scale stream: random blocks, each stream waiting
       for the other only at a block boundary, errors on a scale burst and
       an abort. ``wr_mx_random`` also checks that bursts get their
       addresses in block order
   * - ``wr_mx_order_lead``, ``wr_mx_order_lag``
     - wr, unit, layout
     - Seven MX blocks with the scale stream far ahead of the data stream
       and far behind it, under W and AW backpressure. Every AW burst is
       matched to its block by address, and no burst may come before a
       burst of an earlier block
   * - ``wr_reset_edge``
     - wr, unit, layout
     - Twenty resets of one edge during MX store traffic, with the checkers
       on, each followed by blocks checked byte by byte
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
   * - ``sp_index``
     - unit, layout
     - Sparse value and index tiles, packed and column-strided, with K of
       1, 102, one and four chunks, a chunk plus 27, a chunk less 3 and two
       chunks plus 45 (findings 18 and 20), partial block columns and
       unaligned starts, then random sparse jobs between MX jobs that share
       the scale stream
   * - ``sp_index_stall``
     - unit, layout
     - The index store refuses 80% of the index lines, and must refuse at
       least one
   * - ``sp_index_slverr``, ``sp_index_decerr``
     - unit, and layout for ``sp_index_slverr``
     - A read error on the last row of one job's index tile while earlier
       jobs store: one error report, the older blocks stored, the failed
       read inside the index tile, and a clean sparse job after the flush
   * - ``sp_index_abort``, ``sp_index_reset``
     - unit, layout
     - An abort, and a reset, while an index read is outstanding at a read
       latency of 100 to 120 cycles, then more sparse jobs, after the reset
       from its first cycle
   * - ``sp_index_rate``
     - unit
     - Load rate of four packed 128-column index tiles at a 120-cycle read
       latency and three beats in four. It prints its figure and has no
       threshold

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

Scratchpad and unpacker
~~~~~~~~~~~~~~~~~~~~~~~

The scratchpad testbench (``dv/unit/spm``) runs twelve dense and sparse
chunks in random order on alternating halves in both builds (the shipped one
on the macro models) while its DMA side writes the other half, index lines
included, and counts the A pre-reads and the ones that share a cycle with a
step. The bound tmx_spm checker compares every line, index line and stall
against its own copy of the writes. The unpacker testbench
(``dv/unit/unpack``) sends 4,000 random steps, three in four of them sparse
(INT8 or any FP8 pair, with the upper A line sometimes past K), the rest
dense in every format, with random masks and bubbles, and checks every
decoded sparse term and index field against the reference model's element
decode, and that a dense step leaves the index bits alone. Each bench is one case and prints its count of passed steps or
chunks.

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
through the exact-arithmetic check. Random 2:4 sparse INT8 GEMMs and
convolutions, packed and column-strided, go the same way: the script
rebuilds two dense B halves from the value and index bytes, one for the
first and one for the second kept value of each group, so that equal
indices are summed, and compares the model with MatMulInteger or
ConvInteger bit for bit. Sparse FP8 has no such check of its own. Its model
results are compared with the model's dense FP8 results by the
dense-equivalence runs, and where they cannot be (A specials at pruned
positions) only by ``sparse_fp8_a_specials``. ``make test`` runs the
reference model alone through the Python cross-check as well.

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
transposed B scales, read in column order, their groups and K blocks.
Sparse jobs are binned by operand pair, by pair and accumulation, by output
within the INT8 and FP8 families, by start value, by opcode and by K mod 4,
and every group of four of a sparse B is binned from the value and index
tensors in memory: its position pair (the six distinct pairs and the four
equal ones), the position of each slot with their cross, the order of the
two positions, and which of its values are zero. Bins
that need a block column of more than 32 elements are reached only by the
shipped-build tests, so a summary of the layout tests alone reports them as
holes. Every bin must be hit by a
passing test of either build, unless ``dv/cov/known_holes.tsv`` lists it with
its reason. The rare bins are reached by directed jobs in ``prior_c_modes``
(BF16 with prior C, BF16 subnormal output, INT32 zeros) and
``mx_output_blocks`` (MX scales at the top of their range). The check also
fails on an exclusion without a reason and on any line of the coverage data
it cannot parse, and it writes its report, with the largest holes of each
unit, to ``build/tb/cov/report.txt``.

The points of the parameter stream's realigner that earlier exclusions named
are no longer matched under that instance, so they count as holes of
tmx_dma. Line coverage slows the layout tests by about 1.7 times. The
transposer shape bins are worked out from each job's descriptor as the
specification tiles it, not sampled at the DMA's load command port, so a
sequencer that cut its loads differently would still hit them. Whether a
transposed load is read as one span or row by row is not binned.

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
that a drain halts the ring at its slot. It also shows that a descriptor,
record or poll request keeps its address until it is granted unless a drain
withdraws it, and that no such request is up while a drain runs. Its
``withdraw`` task covers each way a drain meets a request: the second record
read withdrawn with the first response due, arriving or already in, the
first read withdrawn, a poll withdrawn, a grant in the cycle the drain
starts and a fetch after a withdrawal. The cmd proof uses the layout
parameters and a ring of at most 4 slots, and assumes one answer per
semaphore write, done and error reports only for jobs that tmx_seq holds, a
head and tail inside the ring, and ring settings that change only when
tmx_csr commits them or across a reset. ``make formal`` also proves mutant m34 (a reset value of
the read realigner) equivalent to the original at the realigner's ports by
k-induction.

Sparse B is part of three of these proofs. The seq proof shows that a
sparse half takes its index tile once per chunk after its B tile, that a
sparse step issues only on a half whose index tile is reported, and that the
A pre-read goes out only for a row group that is in and never beside an
A-load step, and its cover task reaches a sparse sweep and a sparse chunk
after a dense one. The INT8 and FP8 lane proofs pick a dense or a sparse
sweep freely on every sweep, so the 4:1 select sees every index pair, equal
ones included, and a pruned A byte may hold any value, infinities and NaNs
included. The cmd proof's ``sparse_decode`` task shows, without a bound,
that every descriptor with the sparse bit set decodes exactly as without it
apart from the sparse rule's ``ERR_FORMAT``, the sparse bit and the read of
the extension record, which every sparse compute job makes.

``make formal-full`` adds, outside CI, the proofs that take too long for it.
It proves the INT8 multipliers of a lane with one multiplier of each quad
position (four), takes the lane control proofs on INT8 and FP4 steps from 9
to 12 cycles, and adds the control proof on FP8 steps at 9 cycles. Run alone
with the sby command of its recipe on the shared 8-core machine, its tasks
took 36 s (multiplier proof), 39 s (INT8 control), 150 s (FP4 control) and
296 s (FP8 control) of process time. The recipe with the four tasks side by
side took 9.2 CPU minutes, and ``make formal`` 7.3.

The proofs have these limits:

* The lane proofs run on a lane of two multipliers. The other 28
  multipliers of the shipped lane are the same code, but a proof of all 32
  at once was stopped undecided after 13 minutes.
* The INT8 lane proof holds only together with the multiplier proof, because
  it takes the multiplier outputs as free values.
* The FP8 value proof's base case (depth 7) checks no step, so a fault there
  shows as a failed induction rather than a trace.
* FP16 and BF16 steps, the FP16 high-part masking of the multipliers and the
  decoder's byte positions past the first bytes of each line are checked in
  simulation only, because the lane proofs cover INT8, FP8 and FP4 steps and
  put the step's bytes in the first bytes of each line.
* The seq shadow model takes the parity claim from an internal signal of
  tmx_seq, and ``a_short_slice`` restates the sequencer's own condition. The
  step shape, store queue, idle, convolution walker and prior C assertions of
  tmx_seq run in simulation only, and the seq proof does not constrain the
  job fields of convolution and attention jobs.

Mutants
-------

``make mutants`` applies the one-line faults of ``dv/mutants/table.tsv``,
which are deliberate test bugs, to copies of the committed sources and runs
the tests or the proof named for each until one fails. A fault that survives
without a written waiver, times out, does not build, leaves a proof undecided
or no longer finds its statement fails the run. A row starts as soon as the
unmutated build of its own bench or simulator (the one of ``make test``) has
filled ccache, so a fault recompiles only the files it changes. Proof rows go
first, then the unit-bench rows and the top-level rows. A row builds only the
benches that compile the mutated file, first the one of the test that killed
it in the last full run (``dv/mutants/order.tsv``, written by ``run.py
--save-order``), and runs that test first. A survivor still runs every listed
test of those benches.

The table has 47 rows. Rows m17, m21, m23, m26, m27 and m28 (drain buffer),
m30 (post parameters) and m54 (transposer) left it because the rework
removed their statements, and an earlier m58 was left out because it did not
build. A later draw (``draw.py --since``) added the share of the 2:4 sparse
RTL, six rows from the lines added or changed for it: m58, m64 and m65
(tmx_seq_load and tmx_seq_addr) and m61 to m63 (the lane's sparse special
groups), after m59 and m60 left because they do not build. Because the
address walker moved into its own file, git counts its lines as new, so
every new control row landed in it and none in the sparse decode of tmx_cmd,
the B-side count of tmx_seq or the index stream of tmx_dma. m64 is killed by
the prior C tests, because the sparse random tests no longer draw an FP16
prior C. Two rows survive under written waivers
in ``dv/mutants/waivers.tsv``. m34 is proved equivalent at the realigner's
ports by ``make formal``, and m52 is equivalent by inspection and not proved,
because it is equivalent only at the level of the whole block. m53 survives
every simulation of the layout build and is killed by the seq proof.

Netlist checks
--------------

``make gate-x`` runs the synthesized netlist of ``make synth`` in Icarus with
the ASAP7 cell models and the macro models, started from X. Every control
output must be known in the 8 cycles after 16 cycles of reset, and a data
output may be unknown only while its channel's valid is low. It checks the
whole ``tmx_top`` by default, stitched from the block netlists, or one block
(``GATE_BLOCK``), and ``GATE_FROM=netlist`` takes the netlist and RTL blocks
of ``make test-netlist`` instead. On the whole layout build's netlist ``make
gate-x SYN_LANES=2 SYN_SPM_KB=16`` takes 80 s and 10.8 GB to compile and 65 s
and 4.0 GB to simulate. Its testbench written with no reset cycles
(``syn/gate_x.py --reset-cycles 0``, then Icarus as in the target) fails on
the same netlist with 180 unknown control outputs, so the check can fail.

``make test-netlist`` runs ``int8_smoke_layout`` and ``fp_subnormal_groups``
on the layout build's netlist from ``make synth SYN_LANES=2 SYN_SPM_KB=16``
in Verilator with the macro models, checked against the reference model as
in RTL simulation. ``NETLIST_BLOCKS`` picks the blocks that are taken as
netlists (all by default), ``NETLIST_RTL`` leaves blocks as RTL, and
``NETLIST_NICK=layout`` takes the unit netlists of ``make pnr`` instead. The
build is stopped after ``NETLIST_BUILD_LIMIT`` seconds (45 minutes) or at
``NETLIST_VMEM_KB`` per process (8 GB). The checkers of ``dv/sva`` and the
testbench's monitors bind to RTL internals and are left out.

Verilator spends most of a netlist build inlining cell instances. On an
earlier tmx_post netlist alone (129,172 cells) it took 9.1 minutes and 2.4 GB
with the stock cell models, 6.2 minutes of them in its inlining pass, against
1.1 minutes and 1.0 GB with the cells written as assigns. The target therefore
writes each combinational cell as one assign of its stock model's gate
primitives and each flip-flop as one bit of a register per clock
(``dv/netlist/cell_assigns.py``). Before the build, ``cell_check.v`` drives
every input pattern into each replaced cell kind beside its stock model in
Icarus, and a random bit stream through each flip-flop kind
(``NETLIST_CELLS=stock`` keeps the cell instances). The two runs below check
69 and 73 cell kinds, 75 in all, and all of them match. The integrated clock
gates of tmx_array stay stock cells. The flip-flops update with nonblocking
assignments, as the models of ``dv/netlist/asap7_flops.v`` do, because with
the stock UDP flip-flops Verilator updates a netlist flop before the RTL
registers that sample it on the same edge, so ``int8_smoke_layout`` hangs
until its watchdog with the tmx_seq netlist. Verilator simulates two states,
so unknown values in the netlist are checked by ``make gate-x`` only.

With every unit but tmx_dma as a netlist (666,651 cells, the four lanes and
four accumulator lanes included), ``make test-netlist NETLIST_RTL=dma``
passes ``int8_smoke_layout`` (two INT8 GEMMs with INT32 and INT8 output,
2,593 cycles) and ``fp_subnormal_groups`` (two FP8 GEMMs among FP16 and BF16
jobs, 4,480 cycles) in 17 s and 27 s. With tmx_dma as the only netlist
(``NETLIST_RTL="top lane acc_lane csr cmd seq spm unpack array acc post
pmu"``) the same two tests pass in 10 s and 21 s, so every block netlist of
the layout build passes a top-level test in one of the two runs. The builds
take:

=====================================================  =======  =============  ====================
Blocks taken as netlists (``make test-netlist``)       Cells    Verilator      Whole build, largest
                                                                               process
=====================================================  =======  =============  ====================
``NETLIST_RTL=dma`` (all but tmx_dma)                  666,651  373 s, 5.0 GB  13.1 minutes, 5.0 GB
tmx_dma alone (``NETLIST_RTL`` of every other block)   452,045  320 s, 4.0 GB  11.0 minutes, 4.0 GB
=====================================================  =======  =============  ====================

The whole netlist at once is not built, because at the rate of these two
rows Verilator would need about 9 GB, above the 8 GB limit per build. To
see that the gates are what runs, one deliberate test bug was applied to a
copy of an earlier tmx_unpack netlist, tying the data input of the flop that
holds bit 5 of lane row 0's decoded A operands to 0. With that copy,
``int8_smoke_layout`` failed with 689 bytes of its first job's result
different from the reference model.

Limits of the checks
--------------------

* Two of the prior C assertions of tmx_seq (``a_written_first``,
  ``a_written_final_free``) restate the issue condition of tmx_seq_step, so
  they only see a later edit of that condition. The checks that stand apart
  from it are ``a_prior_first`` and ``a_prior_done_rows`` in tmx_acc (bank
  writes per lane row), ``a_prior_init_reported`` and the proof of
  ``a_written_clear``.
* ``a_rready_hold`` bounds ``m_axi_rready`` low to one cycle only when the
  scratchpad refuses lines in at most one cycle of 16.
* ``sem_signal_queue`` requires the loads of later jobs to start before the
  first waiting SEM_SIGNAL is written, and checks only the order of the
  other signals.
* ``prior_c_freed_stop`` judges that a stop fell into the window of prior C
  writes from the draining block's store bursts at the ports, not from the
  accumulator's C writes.
* The stall monitor of ``stall_counters`` models the per-entry prior C wait
  and the wait of a prior C block's last first-chunk step for the whole
  block's C from the microarchitecture's rules, and sees the second only
  when the next chunk starts, so a wait of a job's very last step would go
  uncounted.
* Verilator 5.052 reported 6 one-to-zero and no zero-to-one toggles of one
  clock-gated lane register bit, which a register cannot do, so toggle
  counts on gated wide registers may be off.
* The shipped toggle tests run in ``make test-toggle-ship`` only, outside CI,
  so a change that breaks only the shipped build's toggle rules is seen
  when that target runs. The layout toggle tests of ``make test`` check the
  same rules on every run.
* The Python cross-check checks every floating-point result, by the error
  bound where it is finite and by the exact classes of its groups where it
  is infinite or NaN. Where the exact prefix of a sum lies within its bound
  of the overflow threshold, both a finite result and an overflow are
  accepted. The C rows of prior C jobs are written to the vector file by the
  reference model from C + m·c_stride, so the row address is the model's
  own.
* The MatMulInteger check of batched and K×N INT8 products takes A and B
  through the reference model's own address functions, so it checks the
  arithmetic, and the addressing is checked by the comparison of the whole
  memory image. ConvInteger rebuilds the im2col walk from the raw input
  independently.
* The DMA unit testbench takes its expected lines from the reference model's
  load model, but its stimulus is the DMA designers', and the load model and
  the DMA were written from the same text of the load command in the
  microarchitecture document. The load model takes the memory image at the
  moment a command is accepted. The DMA benches hold ``sleep`` low, so sleep
  is exercised by the top-level sleep tests only, and they answer writes in
  order across IDs.
* The accumulator unit test ``queue`` reaches its meet and wait points only
  because the testbench drives the ready signal between tmx_acc and tmx_post
  into them.
* The transposer shape bins are counted from each job's descriptor as the
  specification tiles it, not at the DMA's load command port, so a
  sequencer that cut its loads differently would still hit them.
* The single-lane tmx_acc of the reduced layout size passed 13 accumulator
  unit tests run by hand, which the test list does not run.

Running the tests
-----------------

``make ci`` runs ``make lint``, ``elab``, ``test``, ``formal`` and
``mutants`` side by side, each timed into ``build/ci_<target>.log``. ``make
test`` holds the longest chain (the shipped simulator's build and its long
tests), so it runs at normal priority. On more than two cores the other four
run at nice 10 on the cores it leaves idle. On two cores all five run at
normal priority, because ``make test`` keeps both cores busy and a mutant
proof at the lower priority would pass the mutant runner's time limit. The
mutant runner takes half of the cores, or both on a 2-core machine, and
every Verilator build compiles on half of them, or both on 2 cores. The
layout simulator and the unit benches of ``make test`` are also the
unmutated builds of ``make mutants``. Both targets build them in
the same folder, each build under its own lock (``build/tb/layout.lock``,
``build/unit/<bench>.lock``), so a CI run compiles each of them once. They
are compiled without Verilator's grouping of the C++ files, and every mutant
copy is compiled with the same flags, so ccache recompiles only the files
that a fault changes. The shipped toggle simulator is left out of CI because
its build alone takes about 38 CPU minutes.

Most of the CI time is Verilator and C++ builds. Measured cold, without
ccache and with two compiler jobs, by timing every recipe line of each
build, they cost (CPU seconds):

====================================================  ==========  ============  =====
Build (make target that builds it)                    Verilator   C++           Total
====================================================  ==========  ============  =====
Layout simulator with line coverage (test-top)        33          307           340
Layout toggle simulator (test-top)                    49          264           313
Lane bench, shipped size (test-unit)                  126         256           382
Lane bench, layout size (test-unit)                   20          78            97
Accumulator bench, shipped and layout (test-unit)     32 and 9    67 and 44     152
Post-processor bench, shipped and layout (test-unit)  10 and 9    47 and 46     112
DMA benches, write path, unit and layout (test-unit)  2, 7 and 7  56, 132, 108  312
Transposer and FIFO benches (test-unit)               3 and 1     68 and 19     91
Reference model (test-model)                          15          48            63
====================================================  ==========  ============  =====

The shipped simulator has not been measured this way. The runs are small
beside the builds. As each test's ``cpu`` line reports, a shipped
utilization run costs about 12 to 15 CPU seconds and a layout test about 4,
and the 82 shipped tests have not been timed together. The unit bench runs
take 68 (accumulator), 40 (DMA), 30 (lane), 23 (post-processor) and under 2
seconds (transposer, FIFO).

The top-level simulators compile their evaluation code at -O1, and the code
that runs once and the test class at -O0, because Verilator inlines the
reference model's self-check into the test class as one function of about
500,000 lines. The shipped and toggle simulators are grouped into 16 C++
files whatever the core count, so that the test class keeps a file of its
own, and the layout simulator is not grouped at all. The lane, accumulator
and post-processor benches and the model tests compile at -O0, the DMA
benches at Verilator's default -Os and the transposer bench at -O1, which
they need for their run times. Grouping the shipped lane bench into four
files saves only 21 of its 382 CPU seconds, because its cost is code rather
than the number of files.

Planned cases
-------------

These cases wait for features that are not built:

* ``make pnr`` on the layout build (finding 12), which does not fit this
  machine.
