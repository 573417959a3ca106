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

Because ``SUB`` is 16 in both builds, the ``tj`` sweep is 16 steps long
everywhere and two updates of one accumulator entry are always 16 steps apart.

Handshakes
----------

Buses named ``s_*``/``m_*`` with ``valid`` and ``ready`` follow the AXI rules:
a transfer happens in a cycle where both are high, and valid and payload stay
stable until then. Buses with ``valid`` and no ``ready`` are single-cycle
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

MX scales
---------

For MX operands tmx_seq sends two more load commands per chunk, ``LD_SCALE_A``
and ``LD_SCALE_B``, to the same half as the tiles, after ``LD_A`` and
``LD_B``. Each names the first scale
byte of the tile, the rows (columns of B), the scale bytes per row in the
chunk and the row stride, with ``LF_PAIR`` set for FP4, whose K slices hold two
32-element blocks. The DMA reads them on the scale stream (AXI ID 3), gathers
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

Prior C
-------

A job with the prior C start value loads C into the accumulator before each
block. tmx_seq sends an ``LD_PRIOR`` command (rows of the block, bytes per
row, ``c_stride``, ``LF_C16`` for FP16 accumulation) after the tile loads of
the block's first chunk, once compute has issued the last step of every
earlier block and ``PRIOR_GAP`` cycles have passed since then. It keeps at
most one such command outstanding and issues no step of the block before the
DMA pulses ``m_ld_cdone``. tmx_acc holds ``s_pc_ready`` low while it writes a
line, which takes one cycle in the shipped build and two (32-bit) or four
(FP16) in the layout build, so the last write lands at most four cycles after
the last handshake, long before the first step can arrive. The DMA reads C on the
parameter stream and sends whole 256-bit lines of each C row on the ``pc``
port (row, line index, ``c16``), and
tmx_acc writes their values into the entries of the block through its RAM
write ports, which no step uses during that time. The first update of each
entry then carries ``T_INIT`` with ``T_INITSEL`` = ``INIT_PRIOR`` and starts
from the stored value.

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
is multiplied within a cycle. It then walks pixels in row order, ox wrapping
into oy and oy into the image. Each address level has its own step: the next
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
like the scale stream's, with 16 beats of room on the A stream. The row walk
and the im2col walk of a stream take turns: a command of the other kind waits
until the stream is empty.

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
and every other ``L_CV_*`` field is zero. The intake cuts it into one plain
row walk per 32-byte column group, and per half of K past 256 rows, column
group first. Each of those reads 32 bytes of every K row, so the stream's
realigner gives one line per K row.

tmx_dma_rd_tr feeds those lines to the transposer, ``tmx_dma_rd_xpose``, in
blocks of E rows and pads the last block of a group with zero lines. Output
line j of a block is the K slice of column ``group·E + j``, and it goes to
the B scratchpad port as that Bᵀ row's line. Columns past the tile width are
dropped, so the spare FP4 nibble of an odd width is never written. Plain B
lines that follow a transposed load wait until the transposer is empty, so B
lines reach the port in command order, and the B tile is reported complete
with its last written line. The transposer takes one line a cycle, which is
slower than two-line beats arrive, so the B stream reserves its 16 beats of
queue while a transposed load is issued or drains.

A transposed B-scale load (``LD_SCALE_B`` with ``LF_TRANS``) names the
32-element K blocks of the chunk as rows (``L_ROWS``, up to ``SLICES``, or
``2·SLICES`` with ``LF_PAIR``), the columns of the tile as bytes
(``L_BYTES``, one scale byte each) and ``sb_stride`` as the row stride. The
intake cuts it into one row walk per group of ``LANES`` columns, which
reads ``LANES`` bytes of every K block row, and numbers the rows of group
``g`` as ``g·2·SLICES + j`` for block ``j``. The scale writer puts byte
``i`` of the line for block ``j`` where the plain load would put block ``j``
of row ``i`` of the group, and the first block of a group clears the blocks
after it. The scale store lines are therefore exactly those of a plain
``LD_SCALE_B`` with the same scales, and tmx_unpack and the array see no
difference. A group buffer closes when the first block of the next group
arrives, or with the load's last line, which costs one cycle per group.
When ``sb_stride`` is more than ``LANES + 64`` bytes every block row of every
group is its own single-beat read, which is 256 reads for a full MXFP4 tile
of the shipped build, and the scale stream's first place in read
arbitration lets it hold most read slots meanwhile.

The transposer works on square blocks of E lines of E elements, where E is
64, 32 or 16 for 4-, 8- and 16-bit elements, so a block never exceeds 64 × 256
bits. Input line i is K row i of the block, and output line j holds element j
of every input line, which is one line of Bᵀ. The element width is taken with
the first line of each block.

The transposer keeps one 64 × 256-bit buffer and alternates the write
direction from block to block. A block written by rows is read by columns,
and meanwhile the next block is written into the columns that have already
been read, so it is read back by rows. For example, with 8-bit elements,
reading output line 5 of a row-written block takes byte 5 of rows 0 to 31,
which frees exactly the bytes that input line 5 of the next block needs in
column order. Blocks of one width therefore stream at one line per cycle each
way with half the flops of a double buffer. A block is read only once it is
complete, so its first output line leaves two cycles after its last input
line. When the element width changes between blocks, the new block waits for
the cells it needs, which costs throughput only at that change.

Accumulator and drain
---------------------

tmx_acc reads the entry of each arriving step, adds the group sums and writes
the entry back ten cycles later, bypassing any pending write to the same
entry. Two stages normalize the group sums while the RAM is read, and then two
floating-point adders of four stages each (align, add, normalize, round) run
in series. The second adder serves the second group of an FP4 step and holds
still otherwise. Forwarding covers updates 8, 9 and 10 cycles apart, so the
sequencer rule stays at least 8 steps between two updates of one entry. The first update of an entry (``T_INIT``) starts from zero or
from the column's bias instead of the stored value. The last update
(``T_FINAL``) goes to the drain buffer slot ``tj`` instead of the RAM.
tmx_seq keeps one busy bit per drain slot, sets it when it issues a final step
and issues no further final step to that slot until tmx_acc pulses the slot in
``m_drain_free``.

When the final step marked ``T_ROWEND`` has been written, the sub-tile row is
complete. tmx_acc then streams, for every lane row in the row mask and in
output order, segments of ``2·LANES`` values (``m_drn_*``): the column of the
first value, the count of valid values, the row end and, on the last segment
of a block, the block end. A slot is released once its last valid row has been
read. tmx_post converts the values with the parameters and block information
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
stride. tmx_dma accepts scale records into a buffer of its own and never
makes the data stream wait for a scale record or the reverse, so the two
streams cannot block each other. Scale rows whose beats touch or follow each other merge into one burst,
closed at 16 beats, a 4 KB boundary, a gap or the block end, so a sub-tile
row goes out in one burst when the scale row stride is at most 64 bytes.
Data and scale bursts alternate on the write address channel, and
``m_st_done`` waits for the last data and the last scale response of the
block.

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
that job, with the 64-byte beat address.

Descriptor fetch
----------------

tmx_cmd reads one descriptor at a time on the command stream and checks it in
the cycle its beat arrives, so a rejected descriptor issues no other read. A
job that needs its extension record then reads the one or two 64-byte beats
that hold P − 64 as single-beat reads on the same ID. When the record spans
two beats, the second read is requested in the cycle after the first is
accepted, not after its data returns, so the descriptor phase costs two read
latencies wherever the record lies. A drain that starts between the two
requests holds the second one back, and the first response then ends the
phase. A read error on the first beat is reported with that beat's address,
which tmx_cmd recovers by taking 64 from the address of the second request.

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

A SEM_SIGNAL leaves the job slot of tmx_cmd for a register of its own, so
later descriptors are still fetched while it waits. Once it is the oldest job
in flight tmx_cmd offers the write on ``m_sem_*``, and it retires on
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
each lane's registers through the clock-gate wrapper with that enable. The
SRAMs sleep after the configured idle delay and wake as soon as work is
pending, well before the first access.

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
