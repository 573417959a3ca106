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

Unit tests
----------

The lane testbench drives tmx_unpack and tmx_array, and single lanes of 32, 4
and 2 multipliers, in INT8 and FP8 against an exact model, including
``skip_isolation`` (a skipped lane's multiplier inputs do not toggle, second
review case 5) and ``zero_skip_toggles``. The accumulator testbench drives
tmx_acc and tmx_post with the step walk of tmx_seq and checks every drained
value and output byte, including the bypass at exactly 8 steps. The DMA
testbench has its own AXI memory with reordering between IDs, backpressure
and injected errors, and checks every scratchpad line, report and memory byte
for 4 KB boundaries, unaligned rows, span reads, row merging and error drains.

Planned cases
-------------

These cases wait for features that are not built:

* Back-to-back jobs that switch format and accumulation mode with no gap
  (finding 1).
* MXFP4 with 2^20 between neighbouring block scales, and the formal FP4 lane
  proof (finding 2).
* FP16 and BF16 GEMMs with 512 MACs per cycle in steady state (finding 5).
* MXFP8 and MXFP4 utilization with row-major A scales and MXFP4 output at a
  48-cycle write response (findings 7, 10 and 11).
* The layout build with N = 32 and MXFP8 output whose two 16-column halves
  have maxima 1 and 1,000 (second review, case 3).
* A 3×3 MXFP8 convolution with 48 input channels and different scales for
  channels 0 to 31 and 32 to 47, checked against a model that applies one
  scale per channel block of each tap (second review, case 4).
* ``make pnr`` on the layout build (finding 12).
* The corner cases of the requirements: E4M3 and FP16 subnormals grouped with
  large operands, near-total cancellation, E5M2 infinity times zero, E4M3
  NaN, an E8M0 NaN scale, and FP16 accumulator overflow against FP8 output
  saturation.
