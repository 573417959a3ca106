Design review
=============

Before design work started, the architecture was reviewed by engineers who
had no part in it. They worked concrete cases through the plan, step by step,
and reported only faults they could show with a failing case. Each finding
below was fixed in the architecture before the RTL was written. The last
column names the tests that check each fix. Top-level tests are listed in the
test plan with what they check, and unit tests are named with their
testbench. A test listed as a known failure runs and reports its figure but
still misses, and the README's Known issues say which and why. The results
of each named test at this release are in the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Lane enables, formats and accumulation mode were set per block. With
       N = 132 in INT8, block (0,1) masks lane columns 4 to 7 while the last
       steps of block (0,0) are still in flight, and their finals are lost. A
       job in FP32 followed at once by a job in INT32 adds the last FP32 sums
       as integers.
     - Data corruption
     - Every step carries its own masks, formats, accumulation mode, entry,
       init and final marks and job number.
     - ``int8_edge_block``, ``fp_edge_block``, ``fp_back_to_back`` (format,
       accumulation and output switch with no gap)
   * - 2
     - An FP4 step was one 64-term group with the scales folded into the
       product exponents. With A scales 2^0 and 2^20 on the two halves, the
       first block is truncated away, which a 32-element group sum never does.
     - Wrong numerics
     - An FP4 step forms two 32-term groups, each with its own window and
       scales, joined to the accumulator lower K first with one rounding each.
       Each group skips zeros on its own.
     - ``mxfp4_scale_gap``, ``mxfp4_two_groups_2p20`` and ``fp4_two_groups``
       (lane unit testbench), ``make formal`` (``tmx_lane.sby`` task ``fp4``)
   * - 3
     - An SLVERR on an early load of job n+1 also stopped the pending stores
       of job n, which then retired with part of D unwritten.
     - Data corruption
     - Commands and bursts carry the job number. An error stops the failing
       job and later ones, while earlier jobs finish and retire, and the ring
       halts at the failing job.
     - ``err_overlap_predecessor``
   * - 4
     - Abort and error drain only waited for AXI responses. A restart found a
       half still marked as holding B and five A row groups, and stale store
       commands in the queue.
     - Data corruption or hang
     - Before the interrupt, the drain returns walkers, semaphores, half
       ownership, parameter buffers, queues, drain buffer, post pipeline and
       the decoded-ahead descriptor to reset, and an assertion checks that
       they are empty at restart.
     - ``abort_restart``, ``slverr_restart``
   * - 5
     - FP16 and BF16 ran the two halves of a slice on consecutive steps of one
       sub-tile, so the second read a stale sum, or ran at 114 MACs per cycle
       with a spacing guard.
     - Data corruption or target miss
     - The walk order is ``ti``, ``k``, half, ``tj``, which keeps updates of a
       sub-tile 16 steps apart. A 16-bit chunk takes 4,096 steps.
     - ``fp16_half_walk``, ``fp16_bf16_halves`` (lane unit testbench),
       ``fp16_bf16_rate`` (512 MACs per cycle in steady state)
   * - 6
     - Zero skipping also skipped the init and final updates. A zero group on
       the first slice of a block kept the previous block's partial sums, and
       one on the last slice left a stale row in the drain buffer.
     - Data corruption
     - A skipping lane still hands the accumulator a zero group sum with its
       init and final marks.
     - ``toggle_zero_skip`` (the zero-skip target job, every result checked
       against the model), ``zero_groups_first_last``, and ``zero_groups`` of
       the lane unit testbench
   * - 7
     - The scale store held one line per row, so a step that needs the scales
       of 8 columns took 8 cycles, which puts MXFP4 at about 12%
       utilization by calculation.
     - Target miss
     - A scale line holds one K slice for a group of eight rows, so one read
       serves a step.
     - ``mx_scale_layout``, ``utilization_mxfp4_256`` and
       ``utilization_mxfp4_mxout_256`` (five seeds each)
   * - 8
     - A zero term kept its old operand value while held, and the INT8 path
       still summed its product. An old infinity flag could also meet a zero
       and raise a false NaN.
     - Data corruption
     - Per-term zero flags load on every step and force that term's product,
       exponent and special flags to zero.
     - ``int8_sparse_zeros``, ``zero_term_mask``, ``zero_term_after_inf``
       (lane unit testbench)
   * - 9
     - Bias and post parameters had one buffer each while loads ran a chunk
       ahead. The parameters of block 1 either overwrote those of block 0 or
       held up the read data channel, which hung the job.
     - Hang or data corruption
     - Both buffers are doubled by block parity with their own semaphores, and
       no read is issued without room at its destination.
     - ``two_blocks_params``
   * - 10
     - With the MX scales of A row-major, each chunk needed 128 one-beat reads,
       and by calculation MXFP4 became load-bound at about 88%.
     - Target miss
     - Rows at most 64 bytes apart are read as one covering span.
     - ``utilization_mxfp4_256`` (A scales row-major, five seeds),
       ``un_scale`` (DMA unit testbench)
   * - 11
     - The store path kept up only because the plan assumed a 32-cycle write
       response, and MX output spent two bursts per row.
     - Target miss
     - The store path is sized for a 48-cycle write response, and the targets
       are measured at 48. MX scales go out as one burst per sub-tile row.
     - Every utilization test runs at a 48-cycle write response.
       ``utilization_mxfp4_mxout_256`` (five seeds) counts the scale bursts
       per sub-tile row, and ``wr_rate_mx_span`` (DMA unit testbench) checks
       the store rate with MX scales
   * - 12
     - The 16 KB scratchpad of the layout build in 32 banks gave banks of
       4,096 bits, which stay flops (about 385,000 cells by estimate).
     - Build
     - Banks scale as ``4·LANES``, so the layout build has 8 banks of 64 ×
       256 bits, one macro each.
     - ``make elab`` checks that each of the 8 banks maps to one
       ``fakeram7_64x256`` macro. ``make pnr`` of the whole layout build was
       not run, because the layout build's size (README, Measured results)
       does not fit this machine

Second review
-------------

A second review of the fixed architecture found five more cases. All five
were accepted.

.. list-table::
   :header-rows: 1
   :widths: 4 30 12 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A register access that arrives while the block is quiesced finds the
       port closed. It can be lost, and the bus master then waits forever.
     - Hang
     - Every AXI-Lite ready is held low while the block is stopped, and
       ``qactive`` includes the AXI-Lite valids, so the access wakes the block
       and completes after the exit.
     - ``qchannel_access_wakes``
   * - 2
     - A reset in the middle of traffic leaves old AXI bursts in the fabric,
       and their late responses are taken for new ones.
     - Data corruption or hang
     - The interface specification requires the SoC to reset the fabric side
       of both AXI ports with ``rst_n``, or to isolate them until ``rst_n``
       rises, with a bridge that finishes every cut write burst and drops
       late responses.
       The testbench resets its memory model with ``rst_n``.
     - ``reset_mid_traffic``
   * - 3
     - The layout build had 16-column blocks, so a 32-element MX output block
       did not fit in a block row.
     - Build
     - The block edge is ``max(32, SPM_KB)``, which gives the layout build
       32 × 32 blocks and 128-byte chunks.
     - ``mx_output_blocks`` (layout build), ``mx`` (post-processor unit
       testbench)
   * - 4
     - In MX convolution a 32-term group could hold channels of two kernel
       taps and so mix two block scales.
     - Wrong numerics
     - Every tap starts on a 32-element boundary of K with its channel tail
       filled with zeros. Weights and their scales are packed the same way,
       and activation scales are fetched with the same im2col walk. The rule
       is in the interface specification and the test plan.
     - ``conv_mxfp8_3x3_c48`` (both builds), ``nn_conv_random_a``,
       ``un_conv_mx`` (DMA unit testbench)
   * - 5
     - When an A group is zero the lane skips it, but the B operands still
       change every step and keep the multipliers switching.
     - Power target miss
     - The B operands are isolated at each lane while its group is skipped,
       and zero A terms are loaded as zero once per sweep.
     - ``skip_isolation`` (lane unit testbench)

Review of the storage and throughput changes
--------------------------------------------

The deeper drain buffer, prior C written into freed accumulator entries, the
longer transposed and im2col bursts and the move of large storage into
macros were reviewed again by an engineer who had no part in the change. The
rows continue the numbering of the first review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 13
     - Prior C went only into entries freed by the previous block's final
       steps, and a final step waited for it. When job n writes D0, a FENCE
       follows and job n+1 reads D0 as prior C, job n's first final step
       waits for C, C waits for the fence and the fence for job n's stores,
       so no interrupt is raised. With N = 200, block (0,1) has 9 sub-tile
       columns, and columns 72 to 127 of block (1,0) start from block
       (0,0)'s partial sums.
     - Hang, data corruption
     - Prior C goes into any entry whose final step has issued or which the
       previous block does not use, on any free write slot. A "C written"
       flag per entry holds the first update, never a final step. The drain
       and the completion of each block's C clear the flags, so they are
       empty at every job start.
     - ``prior_c_fence_chain`` (the hang of the plan's first form),
       ``prior_c_ragged`` (both builds, N = 200 in the shipped one),
       ``prior_c_slverr_drain`` (SLVERR on a C read while the previous job
       drains), ``prior_c_abort``, ``prior_c_freed_stop`` (abort, SLVERR and
       DECERR while C goes into freed entries, then a restart),
       ``prior_c_switch``, ``prior_c_multiblock`` and ``prior_c_alternate``
       (jobs with and without prior C in turn, the second in both builds),
       the accumulator bench with C arriving beside its block's steps, and
       ``a_written_clear`` in the sequencer proof
   * - 14
     - A prior C reservation of 32 beats holds only 4 rows of 32-bit C, but
       the first sub-tile row needs 8, so every prior-C job of two or more
       blocks hangs. 32 beats per round trip also carry only about 15 bytes
       a cycle.
     - Hang, target miss
     - A queue of one sub-tile row of C (64 beats of 32-bit values) with
       about 100 beats in flight. Prior-C jobs are budgeted as load-bound,
       at about 88%.
     - ``utilization_int8_prior_c_256`` (the INT32 prior C job checked
       against the model and measured against its 80% target),
       ``prior_c_multiblock`` (FP16 and FP32 prior C on multi-block jobs)
   * - 15
     - Tap-major im2col bursts with a tap of half a line (MXFP4 with 32
       channels, INT8 with 16 or 48) complete a line only after the rest of
       the burst. The banks have no write mask, so the realigner either
       writes a zero-padded half line that is overwritten later or stalls
       the stream behind bytes that arrive later on the same ID.
     - Data corruption or hang
     - Tap-major bursts only when a tap is a whole number of lines, and row
       by row otherwise. The MX scale walk follows the same rule.
     - ``conv_channels``, ``conv_channels_b`` (16, 48 and 64 INT8 channels
       against ConvInteger and the model, 32 MXFP4 channels against the
       model, each at strides 1 and 2)
   * - 16
     - A deeper drain buffer hides the store deficit of every block but the
       last, which has no next chunk to catch up in. With a 376-cycle
       descriptor phase, MXFP4 with FP32 output reaches about 89.7%.
     - Target miss
     - The first chunk's loads are issued from the descriptor's first beat
       while the extension record is read, and the last block's tail is
       budgeted, about 91% in all.
     - ``utilization_mxfp4_256`` at five seeds (``utilization_mxfp4_256``
       and ``_2`` to ``_5``), each of which prints the descriptor phase, the
       first step and the tail
   * - 17
     - The transposer and the post parameters were planned as 1R1W macros,
       but both are read across their words, so a transposed tile would
       load at about 1 byte a cycle and every non-INT32 output would drain
       at one element a cycle.
     - Target miss
     - Both are flop banks of under 4,096 bits each, with the reason written
       beside them.
     - ``rate`` of the post-processor testbench (whole blocks drained with
       the ready never low), ``latency_64x64x64`` (1,500-cycle target) and
       ``utilization_attn_pv_int8`` (70% target) check the rates.
       ``un_trans_rate`` and ``un_scale_trans_rate`` (DMA unit testbench) and
       ``load_rate_trans_b`` print the transposed load rates without a
       threshold

Review of 2:4 structured sparsity on B
--------------------------------------

Sparse B changed the load layout, the step, the lanes and the tags, so the
plan was reviewed once more by an engineer who had no part in it and who got
the requirements and the plan with its section on 2:4 sparsity. The rows
continue the numbering above.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 18
     - Each column first stored its values and indices in one column-strided
       run. At K = 1024 a chunk then needs 128 value reads of 2 beats and 128
       index reads of 1 beat beside the 128 reads of A, about 3,150 cycles a
       chunk over 15 read slots, so a 256×256×1024 sparse GEMM runs at about
       0.66 times the dense rate.
     - Target miss
     - The value and index tensors use the Bᵀ address form of dense weights
       with block and chunk strides, so packed weights put each chunk's value
       tile and index tile in one piece. The budget assumes packed weights and
       gives about 80% with INT8 or FP8 output and about 70% with INT32 or
       FP32 output. The read slots bind first, at about 1,264 cycles a chunk,
       and the jobs reach 67% to 70%, a listed known issue.
     - ``utilization_sparse_int8_256`` and ``utilization_sparse_fp8_256``,
       each with ``_2`` to ``_5`` (target at least 75%), and
       ``utilization_sparse_int8_int32out_256`` and
       ``utilization_sparse_fp8_fp32out_256`` (reported), all with packed
       weights, ``sp_index`` (DMA unit testbench, packed and column-strided
       tiles) and ``sp_index_rate`` (packed index tile load rate)
   * - 19
     - An E4M3 NaN or E5M2 infinity of A at a pruned position makes the dense
       job's group NaN (NaN or infinity times the stored zero), while the
       sparse job never selects it, so a bit-for-bit check against the dense
       job fails on the required special values.
     - Wrong check
     - The numerical specification says that a pruned position takes no part
       in its group. The dense-equivalence check runs only on jobs without an
       A infinity or NaN at a pruned position, and the reference model
       computes sparse steps directly.
     - ``sparse_fp8_a_specials`` (A NaN and infinity at pruned and at kept
       positions, the model's row classes checked against the specification
       and the design against the model), ``sparse_random_chunks_a`` to
       ``_c`` (generated specials at pruned and kept positions),
       ``sparse_dense_equiv_a`` to ``_c`` (the dense twin only where no A
       special sits at a pruned position), ``sparse_dense_equiv_sweep``
       (every pair, accumulation and output), and ``sparse_fp8_specials``
       (lane unit testbench)
   * - 20
     - With K = 102 the last group of a column holds positions 100 and 101,
       both nonzero, but a value tensor of K/2 = 51 bytes loses the second
       kept value, and an odd K has no K/2 at all. A 3×3 convolution with 3
       input channels hits the same case.
     - Data corruption
     - Every group, the last partial one included, stores two values, so a
       column has 2·ceil(K/4) value bytes and ceil(K/8) index bytes. An index
       at or past K meets the zeros that the realigner inserts for the K
       tail.
     - ``sparse_k_tail`` (both builds, K mod 4 of 1, 2 and 3 with both tail
       values nonzero, K = 102 among them), ``sparse_conv_c3``, and
       ``sp_index`` (DMA unit testbench, value and index tiles of K = 102
       and of every K mod 4)
   * - 21
     - A sparse chunk of 256 dense positions needs 8 KB of A per half in the
       layout build, whose A region holds 4 KB (one 128-byte chunk of 32
       rows).
     - Build
     - A sparse chunk covers the same dense K as a dense chunk in each build,
       which in the layout build is 128 positions, 512 steps and a 512-byte
       index slot.
     - ``sparse_random_chunks_a``, ``_b`` and ``_c`` (random sparse jobs of
       one to four chunks in the layout build), ``sparse_random_a`` to
       ``_d``, every other layout-build sparse test, and the scratchpad
       testbench's sparse chunks in the layout build
   * - 22
     - A dense E4M3 job followed by a sparse E4M3 job with the same
       accumulation carries identical step tags, yet unpack, the lanes and
       the accumulator must treat the two differently while they share the
       pipeline.
     - Data corruption
     - Every step carries a sparse bit in its tags, and the B side of a
       sparse half is complete only with both its value tile and its index
       tile.
     - ``sparse_dense_back_to_back`` (both builds, dense and sparse jobs of
       the same formats in both orders with no gap), ``sparse_random_a`` to
       ``_d``, ``sparse_dense_switch`` (lane unit testbench) and ``sparse``
       (accumulator unit testbench)

Faults found in release 1.1
---------------------------

Four faults were found at the ports of tmx_top after release 1.1 was out,
each with a failing case in both builds. The first changed the write path's
issue rule, so it is kept here with the others.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - An INT8 GEMM of 16×16×768 with INT32 output and a D row stride of
       91 is followed with no fence by an FP16 1×1×1 job with MXFP4 output
       whose scale byte lies in the GEMM's last D row. The scale burst of
       the second job takes the write address channel ahead of the GEMM's
       last data burst, so the byte ends with the older job's value.
     - Data corruption
     - The data and scale bursts get their addresses in block order. A
       small queue of blocks and their scale marks lets a burst go only
       when every burst of the earlier blocks has its address. The scale
       packer's burst queue is 16 deep so that scale records of later
       blocks never hold back the last row of the block ahead.
     - ``mx_store_order``, ``store_order_random_a`` to ``_c``, and
       ``wr_mx_order_lead``, ``wr_mx_order_lag`` and ``wr_mx_random`` (DMA
       testbench)
   * - 24
     - The operand reads of a large GEMM hold 15 read slots, and the next
       job's extension record spans two 64-byte beats. An abort is accepted
       while the first record read is out, and the second record read is
       still issued 27 cycles later, when the first one's slot frees.
     - Protocol
     - A drain withdraws every descriptor, record or poll request that the
       read arbiter has not granted yet, and the first response ends the
       record phase.
     - ``ext_record_abort``, ``make formal`` (``tmx_cmd.sby`` tasks
       ``ring`` and ``withdraw``)
   * - 25
     - An AR, an AW or a W beat waits for its ready when ``rst_n`` falls.
       In the cycle before the first edge that samples the reset the three
       valids are still high, and at power-on they are unknown, so a slave
       can take a transfer that the block forgets.
     - Protocol
     - ``m_axi_arvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid`` are gated
       with ``rst_n``. The testbench checks every output that the Reset
       section fixes from power-on and from the first cycle of each reset.
     - ``reset_waiting_valids``, ``reset_one_edge_layout``, the port check
       of every top-level test, and ``wr_reset_edge`` (DMA testbench)
   * - 26
     - After a job retires, a reset of exactly one edge makes the RING_HEAD
       property of the tmx_cmd checker fail at the first edge after the
       release, because its ``$past`` reaches across the reset edge.
     - Checker
     - Every checker property whose ``$past``, ``$rose`` or ``$fell`` can
       reach across a reset edge also requires the previous cycle out of
       reset.
     - ``reset_one_edge_layout``
