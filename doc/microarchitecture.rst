Microarchitecture
=================

This document describes how the ten units of Tuloma-MXU talk to each other.
What software sees is in the interface specification, and the arithmetic is in
the numerical specification of the README. Widths, encodings and bus layouts
are defined once in ``rtl/include/tmx_defs.vh`` and the unit ports are the ones
connected in ``rtl/tmx_top.v``.

Geometry
--------

Two parameters set the build: the lane grid edge ``LANES`` and the scratchpad
size ``SPM_KB``. The block edge ``BLK`` is ``SPM_KB`` elements, but never less
than 32, so that one MX output block always fits in a block row. A chunk is
``CHUNK_BYTES = SPM_KB·1024 / (4·BLK)`` bytes of K for every operand row, so one
scratchpad half holds exactly one A tile and one B tile.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Shipped build
     - Layout build
   * - ``LANES``, ``SPM_KB``
     - 8, 128
     - 2, 16
   * - Block edge ``BLK``
     - 128
     - 32
   * - Chunk (bytes of K)
     - 256
     - 128
   * - K slices per chunk (``SLICES``)
     - 8
     - 4
   * - Sub-tiles per block edge (``SUB``)
     - 16
     - 16
   * - Scratchpad banks, lines per bank
     - 32, 128
     - 8, 64
   * - Steps per 8-bit chunk
     - 2,048
     - 1,024
   * - Steps per 2:4 sparse chunk
     - 1,024
     - 512
   * - Index store per half
     - 4 KB (64 × 512 bits)
     - 512 bytes (32 × 128 bits)

Because ``SUB`` is 16 in both builds, the ``tj`` sweep is 16 steps long
everywhere and two updates of one accumulator entry are always 16 steps apart.

Handshakes
----------

Buses named ``s_*``/``m_*`` with ``valid`` and ``ready`` follow the AXI rules:
a transfer happens in a cycle where both are high, and valid and payload stay
stable until then. The exceptions are the descriptor-stream request and the
SEM_SIGNAL request of tmx_cmd, which a drain withdraws before they are
granted. Buses with ``valid`` and no ``ready`` are single-cycle
events that the receiver must take. The step pipeline from tmx_seq to tmx_acc
has no backpressure at all: tmx_seq issues a step only when every resource the
step needs downstream is guaranteed, so each unit has a fixed latency.

``flush`` is a one-cycle pulse from tmx_cmd at the end of an abort or error
drain. Every unit that receives it returns its control state to the reset
values in that cycle. tmx_csr, tmx_cmd and tmx_pmu are not flushed.

Step pipeline
-------------

In cycle t tmx_seq drives ``m_step_valid`` with the half, the slice ``k``, the
A-load mark and the step tag. The tag carries the sub-tile coordinates
``ti`` and ``tj``, so tmx_spm derives every bank address itself. tmx_spm
presents the read addresses to its banks in cycle t and drives the lines in
cycle t+1, rotated so that lane row i finds its A line at ``m_line_a[256·i +:
256]`` and lane column j its B line at ``m_line_b[256·j +: 256]``. A lines are
read only on steps with the A-load mark (``tj`` = 0 of a sweep). tmx_unpack
registers its decoded rows and columns at the end of t+1, and tmx_array
delivers the group sums ``ARRAY_LAT`` cycles after its input.

A 16-bit slice takes two steps, one per half (``T_KHALF``). When the last
slice of a job holds 8 elements or fewer, its second half is all zeros from
the K tail, and the walker skips it. An FP16 job with K = 8 therefore takes
one step per sub-tile, not two.

Byte b of a line holds K element ``32·l + b`` of its row for 8-bit formats.
Lane (i, j) of a step with tag ``{ti, tj}`` computes output element
``(ti·LANES + i, tj·LANES + j)`` of the block.

Scratchpad mapping
------------------

Line ``l`` of operand row ``r`` (a row of A, or a column of B, both held
K-contiguous) sits in bank ``(r + l) mod LANES`` of its operand group at
address ``(r div LANES)·SLICES + l``. Bank groups are ordered half 0 A, half 0
B, half 1 A, half 1 B. A step with slice ``k`` therefore reads every A bank at
address ``ti·SLICES + k`` and every B bank at ``tj·SLICES + k``, rotated by
``k mod LANES``. tmx_spm owns this mapping. The DMA writes lines by half, row
and slice on four write ports. Ports 0 and 1 reach only the A banks and ports
2 and 3 only the B banks, so the A and B streams never wait on each other. A
port is not ready while its bank is read by compute or taken by the lower port
of its pair. Each cycle in which a write waits for a compute read counts as a
bank stall.

Loads and semaphores
--------------------

tmx_seq sends one load command per tile: the A tile of a chunk, the B tile of
a chunk, or the per-column parameters of a block. A command names the job,
the kind, the half (or the block parity for parameters), the address of the
first byte, the number of rows, the bytes per row and the row stride. The DMA
writes ``ceil(bytes / 32)`` lines per row and fills the tail of the last line
with zeros. For A it reports each completed group of ``LANES`` rows in order
(``m_ld_agrp``), for B it reports the completed tile (``m_ld_bdone``), and for
parameters it streams one record per column on ``m_prm_*`` and then reports
``m_ld_pdone``. A line counts as written when tmx_spm accepts it. Each
realigner holds the two commands whose bursts have started, and its fill moves
on to the second command's beats while the lines of the first are still being
cut, so back-to-back commands keep read data at full rate and ``rready`` drops
only for a refused scratchpad line. With ``LF_NIBBLE``, which only plain
``LD_A`` and ``LD_B`` loads carry, bits 7:4 of the last byte of every row are
written as zero. A parameter load is one row of 16-byte records, record n for
column n.

For each half tmx_seq keeps a B-complete flag and an A row-group count.
Sub-tile row ``ti`` of a half may issue once B is complete and more than
``ti`` row groups are in. After the last step of a chunk has read its lines,
the half is released and only then may a new load be sent to it. Parameter
buffers work the same way by block parity: the load walker may fill parity p
once tmx_post has released it (``m_prm_free``), and compute may start a block
once its parameters are in. Parameters are loaded only when the job needs
them (bias start value, or an output format other than INT32).

The load walker sends the next chunk only once the other half is free, or
holds its B side and at least half of its A row groups. In steady state this
costs nothing, because a half is claimed only after compute has released it,
and by then the other half was loaded long ago. It matters at the start of a
job, when both halves are free. There the second chunk's scale loads, which
win the read port, would otherwise overtake the first chunk's B tile, and its
A and B loads would take the port from the first chunk's A rows, which compute
needs one group every 128 steps. Without the hold, the first step of the
MXFP4 utilization job comes about 90 cycles later, and some placements
stall for about 100 cycles in the first chunk (``make test``,
``utilization_mxfp4_256``, shipped build).

Read bursts from the four streams and the descriptor reads share one AR
register, and one of the 16 read slots is always left for descriptors.
Descriptor reads go first, then scale and parameter bursts, which have few
bursts in flight and would otherwise wait behind every operand beat already
queued in memory. B comes next while it holds fewer than 12 slots and the A
stream loads the same half, or fewer than 2 while A still loads the other
half. Any other slot goes to the stream with the fewest beats in flight, so
4-beat A bursts and 16-beat B bursts share the port evenly. Each stream's
half is taken from the load command that its burst generator is working on.

The two B limits follow from what compute waits for. A chunk starts once its
whole B tile and its first A row group are in, so at the start of a job, when
both streams fill half 0, every A row read beyond group 0 only delays the
first step. With 12 slots of 16 beats for B and 3 slots of 4 beats for A, A
holds about 6% of the beats in flight while the first B tile of the MXFP4
utilization job loads, where a single limit of 6 slots leaves it about 27%.
The first step then comes 1,224 to 1,249 cycles after the doorbell over the
five seeds of the test list (``make test``, ``utilization_mxfp4_256``,
shipped build), where the MX scales, not A, arrive last. The test plan
gives the trace. Later in a job, the next
chunk's B tile loads while A still fills the half that compute is working
through. B then goes first for 2 slots only, and the fewest-beats rule gives
it about 3 or 4 in steady state, so its 16-beat bursts mix with the A rows
instead of arriving in a clump that holds the data port for about 21 cycles
each. A slot is free again in the cycle that its burst's last beat arrives,
and a write slot in the cycle of its response. With a limit of 6, the sparse
utilization jobs ran about 3 points lower (``make test``,
``utilization_sparse_int8_256``, shipped build).

tmx_seq keeps its own copy of each half's A row count for this hold,
because tmx_seq_step's copy is not a port, and only the assertion
``a_ti_last_matches`` ties the two together. "Half of the A row groups" is a
tuned threshold, not one derived from a bound.

MX scales
---------

For MX operands tmx_seq sends two more load commands per chunk, ``LD_SCALE_A``
and ``LD_SCALE_B``, to the same half as the tiles, after ``LD_A`` and
``LD_B``. Each names the first scale
byte of the tile, the rows (columns of B), the scale bytes per row in the
chunk and the row stride, with ``LF_PAIR`` set for FP4, whose K slices hold two
32-element blocks. The DMA reads them on the scale stream (AXI ID 3), except
a transposed B-scale tile, which takes the B stream and the transposer as
described under Transposed loads. The scale writer gathers
``LANES`` rows and writes scale store lines on the ``ssw`` port: half, operand,
row group, slice and one ``SCL_LINE_W``-bit line laid out as
``rtl/include/tmx_defs.vh`` describes. Every row group of a scale load
writes all ``SLICES`` slices, and the bytes of rows past the command's row
count and of blocks past its scale bytes are zero. Slices past the end of K
are written as zeros without a read. Scale rows are read as one covering span whenever
the row stride is at most 64 bytes more than the row, which covers the
row-major A scales and the packed B scales, and otherwise one read per row.
The scale stream reserves up to 16 beats at issue. When every line of one scale command is accepted the
DMA pulses ``m_ld_sdone`` with the half. For MX jobs the B side of a half is
complete only after ``m_ld_bdone`` and two ``m_ld_sdone`` pulses, so every
scale of a half is in before its first step.

tmx_spm reads the B scale line ``{tj, k}`` on every step and the A scale line
``{ti, k}`` on A-load steps, in the same cycle as the operand banks, and drives
them on ``m_scale_a`` and ``m_scale_b`` with the lines. tmx_unpack places the
row's bytes in the scale fields of its decoded groups, and puts the E8M0 value
127 there for formats without scales. The scale store of a half is never
written while compute may read it, because both scale loads belong to the
B-side semaphore.

2:4 sparse B
------------

A sparse chunk covers the same dense K as a dense chunk (``CHUNK_BYTES``
positions), so the A tile is unchanged. The B tile holds only the kept
values, two per group of four, and beside it an index tile of one byte per
eight positions. A sparse slice ``ks`` spans 64 dense positions: A lines
``2ks`` and ``2ks + 1`` of each row, B value line ``ks`` of each column (32
kept values) and 64 index bits per column. A chunk has ``SLICES/2`` sparse
slices, so the walk (ti, ks, tj) takes 1,024 steps in the shipped build and
512 in the layout build, half the dense count for the same MACs. The 16-step
distance between two updates of one entry is unchanged.

For a sparse half tmx_seq sends ``LD_A`` as usual, ``LD_B`` with
``2·ceil(Kc/4)`` bytes per column for a chunk of ``Kc`` positions, and
``LD_INDEX`` with ``ceil(Kc/8)`` bytes per column, all from the Bᵀ address
form with the strides of the descriptor and of the extension record. The
index tile takes the scale stream (AXI ID 3), which a sparse job does not
otherwise use, and the scale writer gathers ``LANES`` columns and writes one
index line per sparse slice on the ``isw`` port. Bytes past the command's
length are written as zeros, like any K tail. The index tile reports on the
same ``m_ld_sdone`` event as a scale tile, so the B side of a half is
complete after ``m_ld_bdone`` and two ``sdone`` pulses for MX, one for
sparse and none otherwise. A job is never both, because sparse B has no MX
formats.

The index store sits in tmx_spm beside the scale store, one 1R1W RAM per
half with line ``{tj, ks}`` holding the ``LANES`` columns of a column group.
Every sparse step reads its line, and the bits come out with the B lines.
The shipped build maps each half to eight ``fakeregfile_64x64`` macros, and
the layout build's 4,096 bits per half stay in flops. The index tile belongs
to the B side, so a DMA write never meets a compute read of its RAM. If one
did, compute would win and the cycle would count as a bank stall.

An A-load step of a sparse sweep needs two lines from each of its ``LANES``
A rows, which the ``LANES`` A banks give in two reads. We read
the lower line ``2ks`` as a pre-read (``m_pre_*``) in the cycle before the
sweep's first step, and tmx_spm holds it in a register until the step's own
read of line ``2ks + 1`` comes out, so tmx_unpack sees both lines in one
cycle. The pre-read goes out only once that first step is certain to issue
in the next cycle. Inside a chunk the last step of the previous sweep reads
no A, so the pre-read shares its cycle and costs nothing. The first sweep of
a chunk and a sweep after a wait pay one idle cycle, and after a sweep
shorter than the update spacing the pre-read goes in the last gap cycle. A
sparse first update of a prior C block sends its pre-read only once all of
the block's C is in. The per-entry C flags are cleared when any prior C load
completes, and the seq proof cannot show that a flag survives until its
update issues, while "all C in" is never taken back. When the last dense
slice of a chunk is even, the upper A line of its last sparse slice lies
wholly past K, and the step carries ``T_SPZHI`` so that tmx_unpack decodes
that line as zeros instead of the stale bank contents.

tmx_unpack decodes a sparse A row into 64 terms, the lower line into the
usual slots and the upper one into the extra slots (``DR_XSLOT``), so the A
row registers and their broadcast to the lanes have twice the dense width. A B
column carries its 32 kept values in slots 0 to 31 and its index bits in
``DR_IDX``, which load on sparse steps only and hold on dense ones. In each
lane, multiplier ``2p`` takes A term ``4p + i0`` and multiplier ``2p + 1``
takes ``4p + i1`` through a 4:1 select, with ``i0`` in bits 1:0 and ``i1``
in bits 3:2 of index nibble ``p``. Because the selected A operand changes
with B's indices, the lane's A operand registers load on every live sparse
step instead of once per sweep. The decoded-A and B registers of tmx_unpack
still load as on dense steps.

An INT8 sparse step is one group of 32 products, summed exactly. An FP8
sparse step uses the split mode of FP4: multipliers 0 to 15 form group 0
(dense positions 0 to 31 of the slice) and multipliers 16 to 31 group 1
(positions 32 to 63), each half of the tree with its own largest exponent
and window, and each group special only from its own terms. tmx_acc adds
group 0 on the first adder and group 1 on the second, in series as for FP4,
so the two join lower K first with one rounding each.

Zero skipping keeps the dense rule per group: a group is skipped when either
operand group is all zero and the other holds no infinity or NaN. On a sparse
step both groups are the kept terms. The B group is the kept values (all 32
for INT8, 16 per FP8 group). For the A group, tmx_array turns the index pairs
of each B column once into a mask of the dense positions they select (two of
every group of four), and lane (i, j) masks A row i's per-term zero and
infinity or NaN flags with column j's mask and reduces them over the 64
positions of an INT8 step or over each half of 32 of an FP8 step. A group
whose kept A terms are all zero is therefore skipped even when a pruned A
term is not, and an A infinity or NaN at a pruned position never keeps a zero
B group running. The decision is made in the same cycle as the dense one,
and its path, from a B index bit through the mask and the reductions into
the lane's B load, is timed with the rest of tmx_array (Synthesis and
layout).
``CNT_ZERO_SKIP`` counts the two FP8 groups separately. The A-row group flags
that tmx_unpack still forms on sparse steps are not used by the lanes.

The sparse bit travels in every step tag (``T_SPARSE``). tmx_unpack, the
lanes and tmx_acc take it from the tag, so a dense and a sparse chunk of the
same formats can follow each other in the pipeline with no gap.

The architecture budgets a 256×256×1024 sparse GEMM with packed weights at
about 80% of the sparse peak of 4,096 dense MACs a cycle with INT8 or FP8
output, bound by its loads: 52 KB a chunk (32 KB of A in 128 row reads, a
16 KB value tile and a 4 KB index tile in long bursts) against 1,024 steps.
With INT32 or FP32 output the store path bounds it at about 70%, because
the last chunk of a block makes 64 KB of finals in 1,024 steps.

That budget counts bytes only, and the read slots bind first. A chunk takes
148 reads (128 A rows of 4 beats, 16 value and 4 index bursts of 16 beats),
and each holds one of the 15 operand read slots for the 120-cycle latency
plus its beats, at least 127 cycles for an A row and 143 for a burst of 16.
The slots alone then need about 1,264 cycles a chunk against 1,024 steps,
which caps the job near 81% before its first load and its last block's
store. Counting outstanding reads in every cycle showed the 15 slots
about 14.9 full on average past the first 500 cycles, and the average hold
near 140 cycles, because a read whose data is ready waits behind the 16-beat
bursts ahead of it on the 75% port. The block's 128 output rows of 128 bytes
then drain through 4 outstanding writes at about 13 cycles a row. The
jobs reach 67% to 70%, under the 75% target, and a wider read window would
need more outstanding reads or longer bursts than the specification allows.
The measured figures are in the README.

Prior C
-------

A job with the prior C start value loads C into the accumulator before each
block, and the load overlaps the last chunk of the block before it. tmx_seq
sends an ``LD_PRIOR`` command (rows of the block, bytes per row,
``c_stride``, ``LF_C16`` for FP16 accumulation) after the tile loads of the
block's first chunk, once the other half holds no first chunk and
``PRIOR_GAP`` cycles have passed since the last first update. At that point
every first update of the earlier blocks has reached tmx_acc. It keeps at
most one such command outstanding. The block's first chunk does not wait for
all of its C, because each first update waits only for the C of its own
entry, as described below.

The DMA reads C on the parameter stream, whose beat queue holds two sub-tile
rows of 32-bit C (128 beats in the shipped build, 8 in the layout build). As
for every parameter read, the beats are reserved when the burst is issued, so
up to 128 beats can be in flight. The DMA sends whole 256-bit lines of each C
row on the ``pc`` port (row, line index, ``c16``). tmx_acc cuts a line into
beats of one lane row of one sub-tile (``LANES`` values), so a beat writes one
entry half in the lane pairs of that row. A line is one beat in the shipped
build with 32-bit C and two with FP16, and four or eight in the layout build.

A beat is written on any cycle in which no step writes the same entry half and
the entry is not held. An entry is held from the arrival of its first update
until its final update reaches the write stage, so C goes into an entry as
soon as the previous block's final has left it, and at once into entries that
the previous block does not use (a ragged block). The hold is set three cycles
after the first update arrives. A final of the block before can reach the
write stage up to two cycles after the next block's first update of the same
entry has arrived, and its release must not clear the new hold.

C arrives in row order, so the beat of lane row ``LANES`` - 1 completes an
entry. tmx_acc reports that entry to tmx_seq one cycle after the beat
(``m_pc_done``, ``m_pc_entry``), and tmx_seq_step sets the entry's "C
written" flag. There is one flag per entry, ``SUB`` × ``SUB`` flops (256 in
both builds), and the walker reads the flag of ``{ti, tj}`` in the issue
cycle. In the first chunk of a prior C block a first update issues only when
its flag is set or the block's ``m_ld_cdone`` has arrived. ``s_pc_ready`` is
given with the last beat of a line, so that pulse means that all of the
block's C is in the banks. The first update carries ``T_INIT`` with
``T_INITSEL`` = ``INIT_PRIOR`` and starts from the stored value. For example,
block 1 of a prior C job can start its first sub-tile row as soon as the
first eight rows of its C are in, while the rest of its C is still being
written into the entries that block 0's finals free.

No other step looks at the flags, so a final step of an earlier block or job
never waits for C. A job whose prior C is the D of the job before it, behind
a FENCE, cannot hang, because that D is stored without any help from the next
job.

The flags are cleared in the cycle after the block's ``m_ld_cdone`` reaches
tmx_seq_step, and by the flush of a drain. By then every entry of the block
has been reported, because a report takes one cycle and the cdone pulse two,
and no line of the next block's C can have arrived, because its ``LD_PRIOR``
is sent only after this cdone. First updates that come later issue on the
cdone. The flags are therefore empty whenever no C load is out, which
includes the start of every job. Two cases rely on the cdone alone. A ragged
last sub-tile row has fewer than ``LANES`` rows and is never reported, so its
first updates wait for the cdone, which follows those rows at once. A
padding beat of a ragged last line (four entries per line in the layout
build) reports an entry that the block does not use, and the clear removes
it.

The last step of the block's first chunk also waits for the cdone. tmx_seq
clears a half's cdone mark when the chunk releases the half, so a cdone that
arrived after the release would mark the next chunk in that half as having
its C. This hold only costs cycles in a chunk of one K slice, where the last
step follows the last first update within one sweep, and that step then
belongs to the prior C block itself.

An abort or a read error drains the load like any other, and the flush at the
end of the drain clears the held entries, the beat position, the flags and
the prior C state of tmx_seq.

A 256×256×1024 INT8 GEMM with an INT32 prior C is bound by the read port,
as the performance budget expects (the README's measured results give its
utilization). Each block's C is complete before the walker
reaches the block's first chunk, so no first update issues ahead of its
block's cdone (cover point ``c_prior_init_early`` is not hit), and the flags
do not change the figure. They pay off where C is late against the operands.
In prior_c_ragged_ship, for example, 2,983 first updates issue ahead of their
block's cdone. The C path carries one 32-byte line a cycle, so the 64 KB of C of a block
need at least 2,048 cycles, one INT8 chunk.

Convolution and attention walks
-------------------------------

tmx_cmd turns a CONV descriptor into a GEMM over ``batch·OH·OW`` output pixels.
Between the descriptor beat and the extension record it works out the row
count, ``K = R·S·Cp`` and the image strides ``IH·a_row_stride`` and
``IH·sa_stride`` on one shift-add multiplier that takes one multiplier bit per
cycle, so a convolution descriptor spends about 50 cycles in decode. A row
count above 2^24 − 1 rejects the descriptor before its record is read. The
results travel to tmx_seq in ``J_M``, ``J_K``, ``J_CV_IMG`` and ``J_CV_SIMG``.

The load walker of tmx_seq walks every job in (batch, block row, block column)
order with the chunks innermost. For attention jobs it adds the six batch
strides (A, B, D and their scales) to the base addresses after the last block
of an entry, so no address needs a multiply. The keys of ATTN_QK are a plain
Bᵀ array that moves by ``BLK·b_stride`` per block column and by
``CHUNK_BYTES`` per chunk.

A B operand stored K×N (``b_kn`` and the values of ATTN_PV) is loaded with
``LF_TRANS`` set. The command of block column ``n0`` and chunk ``k0`` names
the first source byte ``B + k0·b_stride + n0·esize``, the K rows of the
chunk as ``L_ROWS`` (up to 512 for FP4), the column bytes of the tile as
``L_BYTES`` and ``b_stride`` as the row stride. Its scales come with
``LD_SCALE_B`` and ``LF_TRANS`` from ``SB + (k0/32)·sb_stride + n0``, with one
row per 32-element block of K and one byte per column. tmx_dma turns them into
Bᵀ lines as described under Transposed loads.

For a convolution tmx_seq_conv keeps the output pixel ``(b, oy, ox)`` where
the current block row starts and the tap ``(r, s)`` and channel offset where
the current chunk starts, all as counters. At job start two restoring
divisions of eight cycles each split ``BLK`` into digits,
``BLK = (db·OH + dy)·OW + dx``, and the next block row is then one add and one
compare per digit over two cycles. After each chunk the channel offset grows
by the chunk's 32-element blocks, and the tap walk takes off ``Cp/32`` once
per cycle until the offset lies inside a tap, which takes at most
``CHUNK_BYTES/16`` cycles. The A load of the chunk waits for the walk. The
``LD_A`` and ``LD_SCALE_A`` commands of a convolution carry ``LF_CONV`` and
the fields below, and tmx_dma builds the im2col rows from them.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Field
     - ``LD_A``
     - ``LD_SCALE_A``
   * - ``L_ADDR``
     - input tensor X, no offset
     - ``SA``, no offset
   * - ``L_ROWS``, ``L_BYTES``
     - pixels of the block row, K bytes of the chunk
     - pixels of the block row, scale bytes of the chunk
   * - ``L_STRIDE``
     - ``a_row_stride``
     - ``sa_stride``
   * - ``L_CV_B``, ``L_CV_OY``, ``L_CV_OX``
     - pixel of the block row's first row
     - same
   * - ``L_CV_R``, ``L_CV_S``, ``L_CV_C0``
     - tap of the chunk's first byte and its byte offset in the tap
     - same tap, offset in scale bytes
   * - ``L_CV_PIX``, ``L_CV_CBYTES``
     - ``C_in·esize``
     - ``Cp/32``
   * - ``L_CV_TBYTES``
     - ``Cp·esize``
     - ``Cp/32``
   * - ``L_CV_IMG``
     - ``IH·a_row_stride``
     - ``IH·sa_stride``
   * - geometry
     - ``OH``, ``OW``, ``IH``, ``IW``, ``S``, strides, dilations, padding
     - same

Byte ``j`` of tap ``(r, s)`` in the row of pixel ``(b, oy, ox)`` comes from
``L_ADDR + b·L_CV_IMG + iy·L_STRIDE + ix·L_CV_PIX + j``, with
``iy = oy·SY + r·DY − PT`` and ``ix = ox·SX + s·DX − PL``, and is zero when
the pixel lies outside the image or ``j`` is at least ``L_CV_CBYTES``. A row
runs through its tap up to ``L_CV_TBYTES`` bytes and goes on with the next
tap until it has ``L_BYTES`` bytes. For FP4 every byte count is half the
element count, which is why an odd ``C_in`` is rejected.

Convolution loads
-----------------

A load with ``LF_CONV`` (A data or A scales) does not walk rows with a
stride. Its rows are output pixels, and the DMA builds each one from the input
tensor by im2col with the fields above. The A scale load uses the same walk
over the scale bytes.

tmx_dma_rd_cv first computes the step sizes and the origin of the first
pixel with a shift-add unit, about 20 to 80 cycles per command, so no signal
is multiplied within a cycle. The setup of the next command runs while the
current one walks, and the walk takes the results over in one cycle once
its last piece is out. Pieces carry their own job, half and mode, so the
next walk starts while the last pieces of the previous command still wait
for the packer. The walk goes through pixels in row order, ox wrapping into
oy and oy into the image. Each address level has its own step: the next
pixel adds ``SX·PIX``, the next output row adds ``SY·L_STRIDE`` to the start
of the current output row, and the next image adds ``L_CV_IMG`` to the start
of the current image. This three-level walk (pixel, row and image strides) is
what the DMA has of 3D strides. Inside a row the walk goes tap by tap (``s``
wrapping at ``S`` into ``r``) until ``L_BYTES`` bytes are produced. Every step
gives one piece: ``CBYTES`` bytes read at the pixel's address for that tap, or
zeros for a padded pixel and for the channel tail up to ``TBYTES``. Pieces
that follow each other in memory, or are both zero, are merged into one, so a
row of adjacent taps without a channel tail is read as one run.

Read pieces go to the stream's burst generator as runs, and every piece goes
in order to tmx_dma_rd_gather. The packer fills a 64-byte staging register
from a two-beat window at any byte offset and writes two whole lines when it
is full, and one or two zero-padded lines at each row end. Because it places
bytes at any position, an FP4 tap of 16 bytes that starts in the middle of a
line is merged with the previous tap's half inside the staging register, and
every scratchpad write is still a whole line. Rows finish in order, so the
A row-group reports keep their meaning.

The packer is slower than the read port for short pieces (one piece per
cycle), so while a stream runs an im2col walk its beats are reserved at issue
like the scale stream's, up to the depth of the A beat queue. The row walk
and the im2col walk of a stream take turns: a command of the other kind waits
until the stream is empty.

When every tap of a chunk is a whole number of lines (``CBYTES = TBYTES``,
both a multiple of 32, and the chunk's start and length too) and the taps of
neighbouring output pixels lie less than 64 bytes apart (``SX·PIX < TBYTES +
64``), the A walk goes tap-major. It cuts the tile into runs of output pixels
that end at the end of an output row or of the tile, and for each tap segment
of the chunk it walks every pixel of the run, one piece per pixel, so each
piece is whole lines of one row from its own first slice on. Pieces less than
64 bytes apart join one read of at most 15 pieces and 2 KB, so every beat of
a read holds a byte of the load. A piece that starts in the beat where the
previous one ends carries a keep mark, so that the packer does not drop that
beat. The packer writes each tap-major piece's lines by themselves, so no
line waits for bytes of a later burst. Rows still finish in order, because
the last tap segment of a run goes over its pixels in order, so the A
row-group reports keep their meaning. The A piece queue holds 64 pieces,
about as many as the A beat queue holds beats.

A tap of part of a line (16 or 48 INT8 channels, 32 FP4 channels), a layer
whose pixels lie 64 bytes or more apart, and every scale walk go row by row:
each piece is read as part of its own row's run, so a burst carries at most
the adjacent taps of one output pixel. The rates below were measured in the
shipped build at a 120-cycle read latency and three beats in four (3×3
kernel, padding 1, 32×32 output, ``make -f dv/unit/dma/run.mk``). The
stride-2 layer goes row by row. A covering span across pieces exactly 64
bytes apart is not read, because it would carry beats that hold no byte of
the load.

.. list-table::
   :header-rows: 1

   * - Test
     - Layer
     - Bytes a cycle
   * - ``un_conv_rate``
     - 64 channels, stride 1
     - 27.36
   * - ``un_conv_rate_c16``
     - 16 channels, stride 1
     - 4.08
   * - ``xf_conv_rate_s2``
     - 64 channels, stride 2
     - 14.56

Plane stride
------------

A plain load (neither ``LF_CONV`` nor ``LF_TRANS``) on any read stream can
name planes. Row ``i`` starts at ``L_ADDR + (i div L_PL_ROWS)·L_PL_STRIDE +
(i mod L_PL_ROWS)·L_STRIDE``, and ``L_PL_ROWS = 0`` is one plane. The command
intake cuts such a load into one row walk per plane with counters: each
plane adds ``L_PL_STRIDE`` to the plane address and ``L_PL_ROWS`` to the
number of its first row, and the last plane takes the rows that are left.
Inside a plane, contiguous rows still merge and rows at most 64 bytes apart
are still read as their covering span. Rows of two planes never share a
burst or a span, even when the planes happen to be contiguous, so a plane
edge costs at most one extra burst. Every part keeps the destination row
numbers of the whole load and only the last part marks the load's last
line, so row-group reports, done pulses and scale groups are the same as
for one plane. A part takes one cycle at the intake.

Every tile that tmx_seq loads lies in one plane of its descriptor's memory
layout in both builds (a Bᵀ tile is exactly one ``BLK`` block column, attention
blocks never span two batch entries, and convolution images are stepped by
the im2col walk), so tmx_seq sends ``L_PL_ROWS = 0`` on every plain load and
the plane walk is exercised by the DMA testbench only.

Transposed loads
----------------

A B load with ``LF_TRANS`` reads a source whose rows run along K (B stored
K×N, or V in P·V). The command gives the first K row and column of the tile,
the K rows (``L_ROWS``, up to 512 for FP4), the column bytes per row
(``L_BYTES``), the row stride, the element width (``L_CV_PIX[1:0]``, 0 for
FP4, 1 for 8-bit and 2 for 16-bit) and the column count (``L_CV_CBYTES``),
and every other ``L_CV_*`` field is zero. The intake sends it to the B stream
as one row walk, or two past 256 K rows, and every read carries the whole row
segment of the tile's columns. A 128-column INT8 row is two beats, and the
realigner gives G lines per K row, where G is the number of 32-byte groups in
the segment. Rows merge into longer bursts as in any plain load. They are read
as their covering span only when the model of the load allows that read too,
which is when a row is one line, the rows are contiguous, or the stride is at
most 96 bytes. Rows 97 bytes or more apart are therefore read one by one,
even where the interface specification allows their covering span, because
the load model reads each 32-byte column group on its own.

With 16 reads in flight and the first beat 120 cycles after the address, a
128-column INT8 tile whose rows do not merge loads at 14.98 bytes a cycle
(``make -f dv/unit/dma/run.mk`` test ``un_trans_rate``, shipped build). The
bound is the read slots, 15 data reads of 128 bytes per round trip of about
128 cycles.

tmx_dma_rd_tr cuts the lines of a load into sets of E K rows, where E is 64,
32 or 16 for 4-, 8- and 16-bit elements, and feeds them to the transposer,
``tmx_dma_rd_xpose``, one line a cycle. The last set of a load may be short,
and the transposer gives zeros for its missing rows, so no padding lines are
fed. Each group of a set is an E × E element block. Output line c of group g
is the K slice of column ``g·E + c`` and goes to the B scratchpad port as that
Bᵀ row's line, two lines a cycle. Columns past the tile width are neither
written nor counted, so the spare FP4 nibble of an odd width is never written.
Plain B lines that follow a transposed load wait until the transposer is
empty, so B lines reach the port in command order, and the B tile is reported
complete with its last written line, which the transposer marks.

The transposer takes one line a cycle, half of what the port delivers, so a
transposed load reserves its beats in the 64-beat B queue at issue, as an
im2col A load does, and plain B beats are reserved while the transposer
drains. A transposed load whose rows merge into long bursts is then held to
about 30 bytes a cycle by the queue at a 120-cycle latency and to 32 by the
transposer, and loads at 24.25 operand bytes a cycle (``load_rate_trans_b``).
Rows that do not merge are held by the read slots to about 15 bytes a cycle,
well below either limit. A transposed load of
another element width or column count is not issued until the transposer is
empty, because its lines would stall the read data channel behind the
previous shape.

A transposed B-scale load (``LD_SCALE_B`` with ``LF_TRANS``) names the
32-element K blocks of the chunk as rows (``L_ROWS``, up to ``SLICES``, or
``2·SLICES`` with ``LF_PAIR``), the columns of the tile as bytes (``L_BYTES``,
one scale byte each) and ``sb_stride`` as the row stride. It takes the B
stream as one 8-bit transposed load of ``L_ROWS`` rows by ``L_BYTES``
columns, so every read carries a whole K block row of the tile. The
transposer reads this set in column order, and each output line then holds
one column's scales along K, which is the line that a plain ``LD_SCALE_B``
row brings. These lines go to the scale writer instead of the B port, so the
scale store lines are exactly those of a plain load with the same scales, and
tmx_unpack and the array see no difference.

The scale writer's input takes lines from the scale stream or from the
transposer. Each scale load leaves a one-bit tag with its first part, in
command order, and the tag names the source of that load's lines. The source
changes only after a load's last line, so a group buffer never holds rows of
two loads. Lines of a stopped job leave the transposer even while the tag
names the scale stream, because the B beats behind them must drain. A B-scale
tile is issued only when the transposer is empty, since its lines leave at
the scale writer's pace of one a cycle. A stopped transposed scale load leaves its
tag at the head of its queue until the drain's flush. A full MXFP4 B-scale tile of the
shipped build loads in 389 cycles at a 120-cycle read latency (test
``un_scale_trans_rate`` of ``make -f dv/unit/dma/run.mk``).

The transposer stores one set, E rows of at most ``BLK`` columns (128 × 256
bits in the shipped build, 64 × 256 in the layout build because a 4-bit set
is 64 rows deep). It keeps the set in 64 element banks, one per nibble
position, each with one entry per stored line (512 bits a bank in the shipped
build). Each bank has one write port and is split into its even and odd
entries, each read through its own multiplexer. The two columns of a pair
always sit at one even and one odd entry of a bank, so two half-depth
multiplexers give two columns a cycle for about the cells of one full-depth
one. Element (r, c) of group g sits in the bank of position
``(r + c) mod E``, so a K row touches every position once and so does a
column. A row is written with its elements rotated by r, and a column read
takes one element from every position and rotates it back by c. These banks
stay in flops because every bank is read at its own entry in the same cycle,
which a macro with one word per access cannot do.

Consecutive sets alternate between two placements. A set stored by rows keeps
element (r, c) at entry ``g·E + r`` and reads column c by giving each bank its
own entry. A set stored by columns keeps it at entry ``g·E + c``, writes each
bank at its own entry and reads a column from one entry of every bank. Either
way, reading column c of group g frees exactly the entries that row c of
group g of the next set needs. The read side goes through column pairs
``(2m, 2m + 1)`` with the group innermost, so two output lines of a cycle sit
in different scratchpad banks, and a write of row r in group g waits only for
the read of that group's column pair ``r div 2``. For example, with 8-bit
elements and 128 columns (G = 4), the next set's row 6 of group 2 can be
written once pair 3 of group 2 has been read.

Sets of one shape stream at one line a cycle in and two columns a cycle
out. The read of a column pair runs ahead of the two rows that reuse its
entries, so no line waits, and a set moves to the read side with its last
line. Sixteen full shipped-build 8-bit sets of 128 lines pass in 2,112
cycles, half a set time after the last line (test ``stream8`` of ``make -f
dv/unit/xpose/run.mk run``). A set of another width or group count, and a set read
in column order, waits until the read side is empty. The transposer bench (``make -f dv/unit/xpose/run.mk
run``) checks every column against the load model for full and ragged sets of
all widths, the column order where it is asked for, at random input and
output rates and across flushes and resets.

Accumulator and drain
---------------------

tmx_acc reads the entry of each arriving step, adds the group sums and writes
the entry back ten cycles later, bypassing any pending write to the same
entry. Two stages normalize the group sums while the RAM is read, and then two
floating-point adders of four stages each (align, add, normalize, round) run
in series. The second adder serves the second group of an FP4 step. Every
other step passes through it as an exact-zero group, which loads only its
pass-through registers, so no separate delay line is needed. FP4 steps never
accumulate in INT32, so the second normalizer and adder have no INT32 path.
Forwarding covers updates 8, 9 and 10 cycles apart, so the
sequencer rule stays at least 8 steps between two updates of one entry.
The two forwarding selects after the RAM read are compared a cycle early,
between the stage before write-back and the stages that move into the read
stages, and every accumulator lane registers its own copy, as it does with
the accumulation mode of its steps. The pipeline never stalls, so the early
compare is exact, and no select fans out from tmx_acc into all 64 lanes in
the cycle that uses it. These per-lane registers have no reset of their own.
tmx_acc holds their next values at zero during reset and flush, so they are
cleared one cycle into either. The assertion ``a_hit_early`` checks each
lane's copy against the compare it replaces. A planted fault that drops the
flush gating of the second select survives the accumulator bench, because
the select is then unused. The
first update of an entry (``T_INIT``) starts from zero or from the column's
bias instead of the stored value. The last update (``T_FINAL``) goes to the
drain buffer instead of the RAM.

The bias of both block parities (``2·BLK`` words) sits in ``2·LANES`` flop
banks, column ``c`` of parity ``p`` in bank ``c mod 2·LANES`` at word
``{p, c div 2·LANES}``, so an init step takes the ``LANES`` columns of its
sub-tile from ``LANES`` different banks. The banks stay in flops (512 bits each
in the shipped build) because the bias is written one column at a time and
read ``LANES`` columns a step, which a RAM macro without a write mask cannot
serve.

The drain buffer has four row slots, each holding one sub-tile row of finals
(``LANES`` output rows by ``BLK`` columns of 32-bit values). It is built from
``2·LANES`` banks of 1R1W RAM, one per lane row and half sub-tile, addressed
by ``{slot, tj}``. Lane row ``i`` of sub-tile ``tj`` is placed in bank row
``(i + tj mod 2) mod LANES``. A final write then puts at most one word into
each bank, and the segment read of output row ``r`` takes sub-tile ``2p``
from bank row ``r`` and sub-tile ``2p+1`` from bank row ``r+1``. For example,
in the shipped build a segment of row 3 covering columns 32 to 47 reads
sub-tile 4 from bank row 3 and sub-tile 5 from bank row 4, two 128-bit words
from each. Reads and writes use separate ports, so a final write and a
segment read proceed in the same cycle every cycle.

.. list-table::
   :header-rows: 1

   * - Build
     - Banks
     - Bank shape
     - Implementation
     - Capacity
   * - Shipped
     - 16
     - 64 × 128 bits
     - two fakeregfile_64x64 macros each
     - 16 KB
   * - Layout
     - 4
     - 64 × 32 bits
     - flops
     - 1 KB

The drain buffer's credit port is 16 bits wide with 4 bits used, and its
slot count of 4 is written in tmx_acc_drain, tmx_acc and tmx_seq_step, so
only the assertions would see them disagree. The layout build's bank
rotation cannot show some mapping faults (a shift by one is the same mod 2
there), which only the shipped accumulator bench configurations check.

tmx_seq hands the slots out in turn. The first final step of a sub-tile row
(``tj`` 0) takes the next slot and waits only while that slot still holds a
row, that is, while all four slots are in use. The rest of the row's finals
follow without a check. tmx_acc pulses bit ``s`` of ``m_drain_free`` in the
cycle after the last segment of slot ``s`` has been read, and both sides count
slots from 0 after a reset or flush.

When the final step marked ``T_ROWEND`` has been written, the sub-tile row is
complete. tmx_acc then streams, for every lane row in the row mask and in
output order, segments of ``2·LANES`` values (``m_drn_*``): the column of the
first value, the count of valid values, the row end and, on the last segment
of a block, the block end. A segment is read when the output stage is empty
or is being taken, one per cycle while tmx_post is ready. The RAM word is
valid only in the cycle after the read, so a segment that tmx_post does not
take at once moves into a hold register.
tmx_post converts the values with the parameters and block information
of the segment's parity and packs each output row into 64-byte beats starting
at byte 0, the last beat of a row carrying ``m_out_last`` and its byte count.
After the block end it releases the parity.
Every output format passes the same 22 stages of tmx_post (16 front stages
for the scale multiply, rounding, requantization and activation, four for the
MX block maximum and two for the conversion) and then the beat register.
Its drain ready comes from a skid register, so ``m_out_ready`` never reaches
the drain control of tmx_acc. MX scale records leave one per output row, up
to a few cycles before the row's data beats. When two records wait and a
third is due, the post pipeline stops, data included.

Each element has one 32×32 multiplier and one FP32 rounder, shared by the
FP32 scale and the INT8 requantization, since an element only ever needs one
of them. For INT8 output we give the product the exponent −(149 + shift). The
integer quotient then sits on the FP32 subnormal grid, so the rounder's round
to nearest even is exactly the requantization's round half to even, and any
normal result (at least 2^23) saturates. For example, a product of 1004·2^30
with a shift of 33 is 125.5, which the rounder turns into 126. Leaky ReLU
multiplies and rounds the same element a second time, so it keeps a
multiplier and rounder of its own.

The per-column parameters (scale, requantization multiplier and shift, 70 bits
a column) are held in ``2·LANES`` flop banks. Bank e holds the columns whose
index modulo ``2·LANES`` is e, for both parities, which is 16 records or 1,120
bits in both builds. Every element reads its own column record in every cycle
(16 records at once in the shipped build) and a RAM delivers one word a cycle,
so these banks stay in flops (row 17 of the design review).

The MX segment queue of tmx_post_mx holds the segments of the block being
gathered and of the block being read out. A block's segments stay three
cycles after its last one is written while its maximum is formed, so
``BLOCK_SEGS + 3`` slots keep the full rate: 5 words of 680 bits in the
shipped build (3,400 bits) and 11 words of 172 bits in the layout build, both
in flops. The depth is not a power of two, so every pointer carries a lap bit
and wraps at the last slot. The block-end marks sit in flops next to the RAM because the reader
needs the head's mark in the cycle it reads. The queue never fills, and an
assertion checks that no slot is written and read in one cycle. tmx_post takes ``sleep``
from tmx_pmu and passes it to the queue RAM, which is empty whenever the SRAMs
sleep.

The shipped tmx_post splits as follows (``make synth``, the per-module
counts of its synthesis report), each row summed over its 16 instances where
it has them.

========================================================  =========
Function                                                  Cells
========================================================  =========
Parameter banks, skid register, stage tags, beat packing  116,670
Scale and requantization multipliers (32×32)              114,944
Leaky slope multipliers (24×24)                           66,048
Element decode, activation, exponent key, registers       60,474
Output conversion                                         23,104
FP32 rounders for scale and requantization                20,338
FP32 rounders for the leaky slope                         20,335
MX segment queue in flops                                 18,522
MX block maximum and scale records                        6,237
========================================================  =========

Stores
------

tmx_seq sends one store command per block: the address of the block's first
output byte, the rows, the bytes per row and the row stride. The DMA takes the
rows from tmx_post in order, aligns them to their addresses with strobes and
reports ``m_st_done`` with the job once every write response of the block is
back. tmx_seq reports a job done to tmx_cmd when all its blocks are stored.

MX output scales travel on their own stream. For every output row of a block
tmx_post sends one record on ``m_sout`` with the row's scale bytes (one per
32-column block) and their count, in row order. The store command carries
``S_SCALE``, the address of the block's first scale byte and the scale row
stride. tmx_dma packs the scale records in a second packer with beat and
burst queues of its own. Scale rows whose beats touch or follow each other
merge into one burst, closed at 16 beats, a 4 KB boundary, a gap or the block
end, so a sub-tile row goes out in one burst when the scale row stride is at
most 64 bytes. ``m_st_done`` waits for the last data and the last scale
response of the block.

The write address channel takes the bursts of the two packers in block order,
because the outputs of two jobs may overlap and the later job's values must
win. A burst of a block gets its address only once every burst of every
earlier block has had its address, and within a block the data and scale
bursts take turns when both are ready. We keep the blocks whose bursts are not
all issued in a queue with their scale marks. Two flags belong to the block at
its head and clear when its last data burst and its last scale burst, which
their packers mark, are loaded into the address register. The next block
moves up in that same cycle. If, for example, the scale records of block n+1
arrive while the last rows of block n are still in tmx_post, the scale bursts
of block n+1 wait in the scale packer until the last data burst of block n
has its address. A burst of a stopped job at the head holds back every burst
behind it, all of which belong to stopped jobs too, and the flush clears the
queue and the flags.

The two streams therefore wait for each other at block boundaries, and they
cannot deadlock. tmx_post pushes a row's scale record when the row's last
32-column block is released, several stages before the row's last data beat
leaves it, and its record buffer empties whether or not the pipeline moves.
So once a data beat of block n+1 has left tmx_post, every scale record of
block n is on its way to the scale packer, which takes them because block n's
bursts are free to go. In the other direction the
scale packer can fill up with records of block n+1 while the last row of
block n is still in tmx_post. That row reaches the output within 32 / (2 ×
LANES) + 4 pipeline advances after its block is released, and each advance
can push at most one later record. The scale packer takes 16 one-burst
records before it refuses one (its 16-entry beat buffer and burst queue) and
tmx_post buffers two more, so no advance is held up while LANES is 2 or more
(12 records at most in the layout build, 6 in the shipped build). With an
8-entry burst queue, as in the data packer, the scale packer would refuse the
tenth record, which is too few for the layout build.

A SEM_SIGNAL job reaches the DMA on ``s_sem`` once every earlier job has
retired, and the write path holds one such write at a time. It goes out as a
single-beat burst on AXI ID 9, ahead of any store burst waiting for an
address, and counts against the four outstanding writes. The beat repeats the
value in every 32-bit word and strobes only the four bytes of the semaphore
word. Because W beats follow address order, the beat is sent once every store
burst issued before it has sent its beats, and store bursts issued after it
wait for it. Its response is matched on its own ID, since AXI does not order
responses of different IDs. An OKAY or EXOKAY response raises
``m_sem_done_valid``, and SLVERR or DECERR is reported like a store error of
that job. The error address is then the semaphore word address (bits 1:0
zero), not the address of the 64-byte beat that carried it.

DMA storage
-----------

Every queue in tmx_dma that holds whole 64-byte beats sits in register-file
macros behind ``tmx_fifo_ram``. The four read beat queues take 512-bit words
and the two write beat buffers take 576-bit words (data and strobes), so each
read queue is eight ``fakeregfile_64x64`` macros and each write buffer nine.
A queue shows its head from a two-entry register stage, so a beat can enter
and leave every cycle and the realigners see the head from flops. A beat
pushed into an empty queue reaches the head in the next cycle, as with a flop
FIFO, but one that went into the RAM can take up to two cycles more. The
read streams still issue a burst only when the queue has room for it, and
``count`` includes the register stage, so the reservations are unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Queue
     - Words
     - Width
     - Macros
   * - A and B read beats
     - 64 each
     - 512
     - 8 each
   * - Scale read beats
     - 32
     - 512
     - 8
   * - Parameter read beats
     - 16
     - 512
     - 8
   * - Store and scale write beats
     - 16 each
     - 576
     - 9 each

The parameter queue holds 16 words although its reservation is 8 beats. At 8
words it would be exactly 4,096 bits, which the RAM wrapper keeps as flops.
``sleep`` comes from tmx_pmu and reaches every one of these RAMs. tmx_pmu
raises it only while the block is idle, and the assertions of the RAM wrapper
check that no queue is read or written while it is high.

The line queues behind the realigners, the realigner windows and the
transposer stay in flops. A line queue takes and gives two lines a cycle,
which one macro port cannot do, and each one holds at most 2,296 bits. The
parameter and scale writers take one line a cycle, so their realigners have
one line cutter and their line queues one read port. The parameter queue has
two entries. The scale queue keeps four, because the im2col gather of the
scale stream can push two lines a cycle. A and B have two cutters and eight
entries in the shipped build, and four entries in the layout build, whose
array needs a quarter of the operand bytes a cycle.

Descriptor fetch
----------------

tmx_cmd reads one descriptor at a time on the command stream and checks it in
the cycle its beat arrives, so a rejected descriptor issues no other read. A
job that needs its extension record then reads the one or two 64-byte beats
that hold P − 64 as single-beat reads on the same ID. When the record spans
two beats, the second read is requested in the cycle after the first is
accepted, not after its data returns, so the record costs one read latency
wherever it lies. A read error on the first beat is reported with that
beat's address, which tmx_cmd recovers by taking 64 from the address of the
second request.

Every drain stops the job being fetched, because it is the newest in flight.
tmx_cmd therefore withdraws a descriptor, record or poll request that the read
arbiter has not granted at the edge where the drain starts, and raises no new
one until the drain ends. The arbiter takes the address only in the cycle of
its grant, so nothing is lost. A request granted in the cycle the drain starts
still goes out, and its response is dropped. When the second record request
is withdrawn, the first beat's response ends the record phase, or the
withdrawal does if that response is already in.

A GEMM or attention job that needs its record is offered to tmx_seq in the
cycle after its descriptor is checked, so its parameter load and the A and B
loads of its first chunk go out while the record is read, and the descriptor
phase costs one read latency instead of two. tmx_seq takes such a job twice.
The first take starts the load walker, which claims the block's parameter
parity and its first half as usual. The second take, offered once the record
is in (at once if it came first), loads the record fields (scale addresses
and strides, store-scale address and stride, float clamps and leaky slope).
Until then the walker holds everything that reads a record field:

* the block's store command and its announcement on ``m_blk_*``, which wait in
  the walker and go out in the cycle after the second take,
* the scale loads of an MX job, and for other jobs the end of the first chunk
  (a prior C job's ``LD_PRIOR`` included),
* every step of the claimed half, so that no final step can reach tmx_post
  before its block announcement.

Only the first job after an idle period waits for its record like this.
tmx_cmd fetches the next descriptor and its record as soon as tmx_seq has
taken the current job (both takes of an early job) and fewer than four jobs
are in flight. The record of a job is therefore in by the time the load
walker has sent the last load of the job before it, unless those loads took
less than about two read latencies, and both takes then happen in two
consecutive cycles.

Both sides tell an early job by the same rule, an MX operand, a float output
or leaky ReLU on any job but a convolution. A convolution needs
``sa_stride`` from its record for its image strides, so it is offered once,
after the record. As the first job after an idle period, such a convolution
therefore spends about 50 cycles of products and two read latencies before
its first load. A prior-C GEMM that needs its record and starts after an
idle period likewise sends its ``LD_PRIOR`` only once the record is in. A job
that follows another job does not wait, because tmx_cmd reads the next
descriptor and its record while the earlier job runs. The reject checks all run on the descriptor beat,
so a rejected descriptor still issues no memory traffic. A read error on the
record stops the job like any load error, and the drain removes the loads it
has already issued.

Jobs, errors and flush
----------------------

tmx_cmd numbers jobs modulo 16 in ring order and keeps at most four in flight.
Jobs retire in order. A read or write error response makes the DMA report the
code, the job and the address. tmx_cmd then drives ``drain_active`` with the
failing job, and an abort does the same with the oldest job. The DMA stops
every job from the failing one on (ordered relative to ``oldest_job``): it
issues no new address for them, finishes the write bursts it has already
started with all strobes low, drops their read data and commands, and keeps
serving older jobs. Once every older job has retired and the DMA reports
``quiet`` (nothing outstanding on AXI), tmx_cmd pulses ``flush``, sets the
syndrome, halts the ring with its head at the failing job and raises the
interrupt.

A SEM_SIGNAL leaves the job slot of tmx_cmd for a four-entry queue of its own,
as deep as the number of jobs in flight, so later descriptors are still
fetched while one or more SEM_SIGNALs wait. Once the SEM_SIGNAL at the head of
the queue is the oldest job in flight, tmx_cmd offers its write on
``m_sem_*``, and it retires on
``s_sem_done_valid``. A drain that stops the job withdraws the offer, and the
DMA answers a stopped write with neither done nor error and keeps ``quiet``
low while it is outstanding. A write error is reported like any store error of
the job.

A drain that stops a semaphore job before its address is issued drops the
write, so the word is untouched. If the address is already out, the beat goes
with all strobes low unless it was loaded before the stop was seen, and no
done or error is reported for it. ``quiet`` stays low while a semaphore write
is queued or outstanding and until its done pulse has been sent. The write
path applies the stop to address issue, strobes, responses and done in the
cycle it arrives. Only its two packers, whose ready outputs go to tmx_post,
see the stop one cycle later through a register, so they may add beats and
bursts of a stopped job to the queues but never to the bus. The read path
sees the whole drain one cycle late, so tmx_dma also holds ``quiet`` low in
the first cycle after ``drain_active`` rises or ``drain_job`` changes.

Power
-----

tmx_pmu derives one clock enable per lane from the valid bit and masks of the
step at the array input and of the steps inside the array. tmx_array gates
each lane's registers through the clock-gate wrapper with that enable.

The SRAMs sleep after the configured idle delay and wake as soon as a job can
start, well before the first access. tmx_cmd drives ``cmd_idle`` while no job
is in flight and no descriptor can be fetched, so a ring that is halted or
disabled with descriptors left in it counts as idle. ``work_pending`` still
covers those descriptors, and the Q-channel denies a quiesce request while it
is set, so the two rules stay apart. A restart, a doorbell or ``ENABLE`` makes
a fetch possible, which drops ``cmd_idle`` and wakes the SRAMs at the next
edge. The first SRAM access of that job comes after at least one descriptor
read.

Operand registers are loaded only where a step uses them. A B column keeps the
nibbles, sign and exponent of a zero term from the step before, and a lane
half whose group is skipped loads nothing. On BF16 steps the last three
multipliers of each quad keep their operands. On FP16 steps the high part of
an element has three bits (significand bits 8 to 10), so bits 3 to 7 of the
high-part slots (A quarters 2 and 3, B quarters 1 and 3) keep whatever the
previous format left there, and the multiplier masks them to zero while the
lane is in FP16 mode. For example, an FP16 job right after an INT8 job leaves
the INT8 bytes in those bits for its whole length, instead of loading zeros
over them on its first step.

Synthesis and layout
--------------------

The flat shipped build is too large for one Yosys run, so ``make synth``
synthesizes it block by block. One lane and one accumulator lane are
synthesized once for all of their instances, every other unit and the top
level alone with those blocks as blackboxes, and OpenSTA times the stitched
netlists with the top-level constraints (30% of the cycle at every port of
tmx_top). No unit is optimized together with its neighbours. In the shipped
build the 64 lanes are replaced by a Liberty timing model that OpenSTA
writes from the lane's own netlist, while the layout build uses the real
lane netlists. ``make -j2 synth JOBS=1`` runs the blocks two at a time, each
Yosys run limited to ``SYN_VMEM_KB``. The README gives the total cells and
worst slack of both builds.

The worst path of the shipped build runs inside tmx_dma, from the A stream's
im2col piece queue through the gather into the A beat reservation. Into the
lanes of the array the margin is 1,147.7 ps and out of them 1,637.7 ps
(``make synth``). The im2col packer and walker of the DMA (a 1024-bit rotate
with masks, and 40-bit address adds) lie inside the tmx_dma figure, without
a report of their own paths. The accumulator's two forwarding selects are
compared a cycle early in every lane, so that no single gate drives the
select of all 64 lanes, which a synthesized netlist without a buffer tree
cannot time.

``make sta-block`` times each block of the shipped build's ``make synth``
alone at the slow corner (SS, RVT) at 2.5 ns with ideal clocks, no wire load
and 30% of the cycle at every port. Cell counts include submodules, and
every SRAM or register-file macro counts as one cell. The shipped tmx_array
is timed with the lane's Liberty model, as in the whole build, and counts
each of its 64 lane models as one cell, where the whole build's total
counts a lane's 57,410.

=====================================  =====================  ===========  =====================================
Unit                                   Cells                  Setup slack  Make target
=====================================  =====================  ===========  =====================================
tmx_lane (one of 64)                   57,410                 +95.4 ps     ``make sta-block SYN_BLOCK=lane``
tmx_array                              24,814 without lanes   +844.6 ps    ``make sta-block SYN_BLOCK=array``
tmx_acc with its 64 accumulator lanes  790,305 and 96 macros  +422.7 ps    ``make sta-block SYN_BLOCK=acc``
tmx_acc_lane (one of 64)               10,977                 +1,140.5 ps  ``make sta-block SYN_BLOCK=acc_lane``
tmx_dma                                585,271 and 50 macros  +154.6 ps    ``make sta-block SYN_BLOCK=dma``
tmx_post                               446,672                +515.8 ps    ``make sta-block SYN_BLOCK=post``
tmx_unpack                             190,141                +988.8 ps    ``make sta-block SYN_BLOCK=unpack``
tmx_spm                                106,777 and 88 macros  +8.6 ps      ``make sta-block SYN_BLOCK=spm``
tmx_cmd                                28,548                 +360.5 ps    ``make sta-block SYN_BLOCK=cmd``
tmx_seq                                25,068                 +855.0 ps    ``make sta-block SYN_BLOCK=seq``
tmx_csr                                2,768                  +824.5 ps    ``make sta-block SYN_BLOCK=csr``
tmx_pmu                                490                    +839.0 ps    ``make sta-block SYN_BLOCK=pmu``
=====================================  =====================  ===========  =====================================

The tmx_spm figure is a path from the input ``s_step_half`` to the output
``stall_bank``, which alone has both 30% port budgets and a 619 ps gate
driving the input's whole fanout, because synthesis builds no buffer tree.
In the whole build the same path runs between registers of tmx_seq and
tmx_spm and is not among the worst.

The splits below are the per-module counts of the synthesis reports of
``make synth``, summed over the instances of each module. The lane's
multipliers, alignment shifters, slot keys, FP4 products and FP16 quad joins
sit in its own module, 51,678 cells, while its two adder-tree halves
(``tmx_compress``) take 3,156 and its two exponent maxima (``tmx_max``)
2,576. The lane's worst path runs from ``key_reg`` to ``max0_reg``, the
exponent maximum of the first group.

The accumulator lane is 3,902 cells of first adder, 3,665 of second adder,
1,149 of first normalizer and 2,261 for the second normalizer, which
synthesis merges into the lane, and the lane's own flops and start select.
The second adder and normalizer serve the second group of an FP4 step, which
needs two roundings a cycle, so sharing them with the first would halve the
MXFP4 rate.

tmx_dma splits as follows. The transposer holds 64 nibble banks of 128
entries (32,768 flops), each with one write port and one 64:1 read
multiplexer for each of its even and odd halves. No logic that the streams
duplicate is shared, for example the A and scale streams each keep a
realigner and an im2col gather that never work at once.

========================================================================  =======
Part of tmx_dma                                                           Cells
========================================================================  =======
Transposer (211,085 element banks, 4,628 output queue, 1,248 control)     216,961
Read realigners (35,610 of them six byte shifters)                        88,254
Line queues of A, B and the scales                                        44,806
Read stream control                                                       40,781
im2col gathers                                                            36,542
im2col walkers                                                            29,353
Write packers                                                             24,652
Read beat queues without their 32 macros                                  21,264
Scale writer                                                              19,962
im2col piece queue                                                        16,441
Write beat buffers without their 18 macros                                11,790
Write control                                                             11,764
Read path top level, output stage and arbiter                             11,388
Address generators                                                        6,364
Scratchpad write port                                                     4,344
Top level                                                                 605
========================================================================  =======

In the layout build (``make synth SYN_LANES=2 SYN_SPM_KB=16``) tmx_dma is
452,045 cells, tmx_array 232,204, tmx_post 123,590, tmx_acc 105,263, tmx_spm
101,837, tmx_unpack 47,762, tmx_cmd 28,548, tmx_seq 24,520, tmx_csr 2,673
and tmx_pmu 253. Its tmx_spm holds each half's 4,096-bit index slot in
flops, because the wrapper maps only arrays over 4,096 bits to macros, so
the two slots take 44,574 of its cells. The layout build's tmx_dma has
+182.9 ps of slack alone (``make sta-block SYN_BLOCK=dma SYN_LANES=2
SYN_SPM_KB=16``), and its transposer, with banks of 64 entries, is 123,429
cells with its output queue and control.

``make pnr`` lays out one block of the layout build (``PNR_BLOCK``, a module
name without its ``tmx_`` prefix) through the stock flow from
``syn/config.mk`` and ``syn/constraints.sdc``. At about 30,000 cells routed
an hour and 18 GB of memory per 60,000 cells, the whole layout build would
take more than a day and several hundred GB. A block is laid out whole when
its own synthesis gives at most 40,000 cells (``PNR_MAX_CELLS``), about what
fits in 12 GB, and is refused otherwise. A larger unit is laid out at a
reduced size set by its own parameters, which the Makefile gives as
``PNR_PARAMS_<block>``:

* tmx_lane with 8 of its 32 multipliers (``MULTS=8``).
* tmx_array with one such lane (``LANES=1 MULTS=8``). Below 32 multipliers
  each lane takes the first ``MULTS`` slots of its row and column, so its
  FP4 second group sums terms of the first group, and this size serves the
  layout only.
* tmx_spm with 8 KB (``SPM_KB=8``), which keeps the layout build's 8 banks,
  rotators and scale RAMs at half the depth.

The reduced tmx_array is laid out and the reduced tmx_spm only synthesized,
and neither is simulated. The one-lane tmx_acc and tmx_spm were proved
equivalent to their earlier code by Yosys at the layout build's size, and
tmx_array and three changed modules of tmx_acc also at the shipped size,
while the shipped-size proof of tmx_spm stopped undecided after 37 minutes.
After the flow, ``syn/pnr_corners.tcl`` reports the worst setup and hold
slack of each corner on the final parasitics and counts the signal nets
without a routed wire, and ``syn/pnr_report.py`` prints a row of the
README's layout table. A row passes with no unrouted net, no router DRC
violation and no negative slack at either corner. Hold repair runs at the
margin of ``syn/config.mk`` (5 ps) except where the table below gives
another. The layouts have these areas:

==============================================  =========  ===========  ===========
Block                                           Area       Utilization  Hold margin
==============================================  =========  ===========  ===========
tmx_pmu                                         42 µm²     41.4%        5 ps
tmx_csr                                         439 µm²    38.2%        5 ps
tmx_cmd                                         3,507 µm²  37.2%        5 ps
tmx_acc_lane                                    1,427 µm²  35.7%        5 ps
tmx_lane with ``MULTS=8``                       1,904 µm²  36.1%        5 ps
tmx_seq                                         3,707 µm²  40.7%        0 ps
tmx_array with ``LANES=1 MULTS=8``              2,114 µm²  37.5%        5 ps
==============================================  =========  ===========  ===========

The areas of the tmx_unpack layout (20 ps margin) and of the tmx_post and
tmx_dma submodule layouts (5 ps) were not recorded.

The reduced tmx_array has 3,045 ports, so its pins sit one track apart. Its
clock pin is placed alone in the middle of the left edge
(``syn/pins_array.tcl``), because a data pin one track from it leaves an M5
spacing violation at the die edge that the router cannot clear.

The units that are not laid out are these:

* tmx_seq. Its layout stops in clock tree synthesis when hold repair reaches
  the flow's limit of added buffers, at a margin of 20 ps and at 5 ps alike.
  The 5% minimum input delay of its ports lies 140 ps short of the clock
  tree's delay to the registers that the inputs reach, so at 20 ps 2,199
  endpoints start short of hold, and at 5 ps the worst hold slack left when
  repair stops is −43.4 ps after 5,289 hold buffers. These figures are of
  the layout attempts on the RTL of the README's tmx_seq row (commit
  59b040d), which has since gained its per-entry prior C flags, the
  next-chunk hold and the sparse walk. tmx_seq is 24,520 cells in the layout
  build.
* tmx_spm at 8 KB is 59,253 cells and 8 macros, above the 40,000 of a
  layout. At that size the two index slots (22,146) and the four scale
  stores (21,732) fall below the macro threshold of 4,096 bits and sit in
  flops. Its layout attempts on earlier RTL, at 35,899 cells, stopped in clock tree synthesis like tmx_seq's, with 6,258
  endpoints short of hold at 20 ps and −273.7 ps left after 8,033 hold
  buffers at 5 ps, because the minimum input delay lies 421 ps short of the
  clock tree's delay to the macro write data.
* tmx_unpack is 47,762 cells in the layout build, above the 40,000 of a
  whole layout, so it needs a reduced size or its submodules. The README's
  tmx_unpack row is of its release 1.0 RTL, without the sparse decode.
* tmx_acc is 54,044 cells at ``LANES=1``. The drain buffer's flop banks
  (21,620), the prior C entry flags (7,932) and the bias banks, drain control
  and step pipeline (12,655) scale with the 32-element block edge, not with
  ``LANES``.
* tmx_post is 84,149 cells at ``LANES=1``. Its own top level (33,061, with
  the column parameters and the 512-bit packing), the MX segment queue
  (13,089 with its block maximum) and the two element pipes (37,999
  together) do not shrink further.
* tmx_dma is more than ten times the 40,000 cells of a layout in the layout
  build, and no parameter shrinks its realigners, beat queues and
  transposer.

The cell counts of tmx_spm, tmx_acc and tmx_post above are those of ``make
pnr PNR_BLOCK=<unit> PNR_MAX_CELLS=0`` with the size given (``LANES=1`` on
the command line as ``PNR_PARAMS_acc`` and ``PNR_PARAMS_post``), which stops
after synthesis, and the others are those of the layout build's ``make
synth``.

tmx_post and tmx_dma are laid out by their submodules instead, each alone
with ``make pnr PNR_BLOCK=<submodule>`` at the layout build's size. A
submodule whose width comes from its parent takes it from
``PNR_PARAMS_<submodule>`` (``ENT_W 287`` for the read stream's beat
queues). tmx_post_elem, tmx_post_mx and tmx_post_cvt are laid out (the
README's table), tmx_post_mul and tmx_post_round sit inside tmx_post_elem,
and tmx_post's own top level has not been laid out. Of tmx_dma,
tmx_dma_rd_cv and tmx_dma_rd_align are laid out, and tmx_dma_rd_agen,
tmx_dma_rd_gather, tmx_dma_rd_spw, tmx_dma_rd_prm, tmx_dma_rd_pc,
tmx_dma_rd_scl, tmx_dma_rd_arb, tmx_dma_wr and tmx_dma_wr_pack have not been
started. The transposer, tmx_dma_rd_xpose, is over 40,000 cells at the
layout build's size and needs a reduced size of its own parameters.
