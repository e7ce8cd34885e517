HDR merge and temporal denoiser interface specification
=======================================================

``dpl_hdr_top`` is the HDR merge and temporal denoiser of Dipolog-ISP. It
sits between the CSI-2 receiver and either processing block and works on the
raw polarization mosaic, four pixels a clock. The sensor repeats a cycle of
one to four exposures, and the block merges them into one linear
high-dynamic-range estimate per pixel while it averages noise over time. It
keeps that estimate, with a confidence and a bound flag, in a 32-bit state
word per pixel in external memory: each frame reads the state that the
previous frame wrote and writes its own to the next buffer of a ring. The
result leaves on a video stream in the input's own format, so ``dpl_top`` or
``dpl_cpd_top`` can take it directly, and the state buffer of a finished
frame is the full-precision result for software. This document states
everything that can be seen at the block's ports and registers. You can build
a reference model and a testbench from it alone.

The block is independent of the other blocks. It has its own registers, its
own interrupt and its own file list (``rtl/dpl_hdr.f``). It has one clock
(``aclk``) and one synchronous, active-low reset (``aresetn``). Beats pass
through these units::

   s_axis_video -> dpl_hdr_fe -> dpl_hdr_norm -> dpl_hdr_motion -> dpl_hdr_update -> dpl_hdr_out -> m_axis_video
                                     ^                                           \-> dpl_hdr_wr  -> m_axi AW, W, B
                  m_axi AR, R -> dpl_hdr_rd
   s_axil <-> dpl_hdr_reg (registers, irq)

``dpl_hdr_fe`` checks the frame geometry, conditions the samples and tags
the frame with its exposure, ``dpl_hdr_rd`` reads the previous state,
``dpl_hdr_norm`` joins each sample with its state, ``dpl_hdr_motion`` makes
the motion decision of every 2×2 block and replays the rows in raster order,
``dpl_hdr_update`` applies the merge and forms the output pixel,
``dpl_hdr_wr`` writes the new state and ``dpl_hdr_out`` drives the stream.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``aclk``
     - in
     - 1
     - clock for every unit and interface
   * - ``aresetn``
     - in
     - 1
     - synchronous reset, active low, for the whole block and its four interfaces
   * - ``s_axis_video_tvalid``, ``_tready``
     - in, out
     - 1
     - AXI4-Stream handshake
   * - ``s_axis_video_tdata``
     - in
     - 64
     - four pixels, pixel ``i`` of the beat in bits ``16i+15:16i``, LSB-aligned
   * - ``s_axis_video_tuser``
     - in
     - 3
     - bit 0 start of frame, on the first beat of a frame; bits 2:1 the exposure tag,
       read on the start-of-frame beat only
   * - ``s_axis_video_tlast``
     - in
     - 1
     - end of line, on the last beat of a line
   * - ``m_axis_video_tvalid``, ``_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_axis_video_tdata``
     - out
     - 64
     - four output pixels, pixel ``i`` in bits ``16i+15:16i``
   * - ``m_axis_video_tuser``
     - out
     - 1
     - start of frame, on the first beat of a frame
   * - ``m_axis_video_tlast``
     - out
     - 1
     - end of line
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels: ``araddr`` (40), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
       ``arcache`` (4), ``arprot`` (3), ``rdata`` (256), ``rresp`` (2), ``rlast``, with
       ``valid`` and ``ready``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: ``awaddr`` (40), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2),
       ``awcache`` (4), ``awprot`` (3), ``wdata`` (256), ``wstrb`` (32), ``wlast``,
       ``bresp`` (2), with ``valid`` and ``ready``
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave with 8-bit byte addresses and 32-bit data: ``aw``, ``w``, ``b``, ``ar``
       and ``r`` channels with ``awprot``, ``wstrb``, ``bresp``, ``arprot``, ``rresp``
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled bit of ``IRQ_STATUS`` is set

The memory port has no ID signals. Every transaction uses one ID, so the
interconnect returns read data and write responses in the order of their
addresses.

Reset and enable
----------------

``aresetn`` resets every register, counter, FIFO and pointer of the block.
While it is low, ``s_axis_video_tready``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready`` and ``m_axi_bready``
are low, so no port accepts a transfer. From the first rising edge of
``aclk`` with ``aresetn`` low, ``m_axis_video_tvalid``, ``m_axi_arvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``
and ``irq`` are low too. In the first cycle after ``aresetn`` rises, every
port can take a transfer, and a register access in that cycle sees the
reset values. ``aresetn`` is the reset of all four interfaces: the consumer
of the output stream and the interconnect behind ``m_axi`` must be reset with
the block, because bursts in flight are forgotten. The state buffers in
memory keep their contents, but the first frame after reset is a restart
frame and reads none of them.

Drive ``aresetn`` from a reset synchronizer flop on the block's clock tree,
placed beside the block. The block is timed for ``aresetn`` arriving 20 ps
to 100 ps after the clock edge at its registers, because it gates the port
readies directly.

After reset the block is disabled. While ``CTRL.ENABLE`` is 0 the front end
accepts every input beat and drops it, so the source never stalls, and no
geometry error is recorded. When ``CTRL.ENABLE`` is set, the front end waits
for the next start of frame and drops the beats before it without recording
an error.

If ``CTRL.ENABLE`` is cleared in the middle of a frame, the front end
completes that frame at once with pad beats (all its remaining pixels and
lines) and drops the rest of its input. The frame then goes through the
pipeline to memory and to the output as usual, and ``STATUS.IDLE`` sets
once its ``FRAME_DONE`` has been raised, without any further input.

``STATUS.IDLE`` is 1 when no frame is open in the front end and every frame
handled since reset has raised ``FRAME_DONE``. It is 1 after reset.

Frame geometry
--------------

``GEOM`` gives the frame size W×H. W is 64 to 5,376 in steps of 4 and H is
8 to 8,192. Every line is W/4 beats. A frame takes its geometry clamped into
that range: W is rounded down to a multiple of 4 and kept within 64 to 5,376,
and H within 8 to 8,192. The register reads back the value written.

The geometry checker makes the input exactly W×H while the block is enabled:

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Input
     - Action
   * - 1
     - ``SHORT_LINE``
     - ``tlast`` on a beat before the line's W/4-th beat
     - the rest of the line is padded
   * - 2
     - ``LONG_LINE``
     - no ``tlast`` on the W/4-th beat, and the next ``tlast`` comes before any start of frame
     - the line ends at W pixels; the beats up to and including the next ``tlast`` are dropped
   * - 3
     - ``MISSING_EOL``
     - no ``tlast`` on the W/4-th beat, and a start of frame comes before any ``tlast``
     - the line ends at W pixels; the beats up to the start of frame are dropped
   * - 4
     - ``EARLY_SOF``
     - a start of frame before the frame's H lines are complete (also in the middle of a line)
     - the open line and the missing lines are padded, then the new frame starts with that beat
   * - 5
     - ``EXTRA_LINES``
     - a beat without a start of frame after the frame's H-th line
     - dropped, up to the next start of frame
   * - 6
     - ``NO_SOF``
     - H lines (counted by ``tlast``) dropped after a frame while waiting for a start of frame
     - dropped, up to the next start of frame

Codes 1 to 5 are recorded once per occurrence. Code 5 is recorded on the
first dropped beat after a frame, and code 6 once per wait, on the beat whose
``tlast`` completes the H-th dropped line (H of the last frame). The frame is
complete at its last line's W/4-th beat. The excess of a long last line
records code 2 alone (code 3 alone if a start of frame ends it), and the H
lines of ``NO_SOF`` are counted after the ``tlast`` that ends it. A line that
needs both the W/4-th beat rule and a start of frame records codes 3 and 4.
Codes 3 and 4 of an early start of frame are recorded in the cycle in which
the front end first sees that beat and starts the padding. The front end
does not look at its input while it pads a short line, so a start of frame
that arrives then is first seen in the cycle after the line's last pad beat.

A pad beat carries no samples. Its pixels keep their state unchanged (see
"Merge"), and their output pixels come from that state. A start-of-frame
beat also starts its first line. Lines whose ``tlast`` comes on the W/4-th
beat need no action, and the source can keep any horizontal and vertical
blanking.

Frames and configuration
------------------------

The front end takes its input through a two-entry register slice, so
``s_axis_video_tready`` depends on no input of the same cycle. The rules of
this section and of "Requests that meet" count from the cycle in which the
front end handles a start-of-frame beat, which is a cycle in which that beat
is at the head of the slice, the block is enabled and the frame barrier is
open.

A register write acts in its write cycle, the cycle after the later of its
``aw`` and ``w`` transfers, and the register holds the new value from the
next cycle. A register read samples its register in the cycle after its
``ar`` transfer, so it sees every write whose write cycle came before.

Registers in the shadow set (marked S in the register table) are written by
firmware at any time and read back the written value. Writing 1 to
``COMMIT`` marks the set pending (``STATUS.PENDING``). When the front end
handles a start-of-frame beat while a commit is pending, that frame takes the
shadow set as it stood at the end of the previous cycle, ``STATUS.PENDING``
clears and ``COMMIT_TAKEN`` is raised. Otherwise the frame keeps the previous
frame's set. ``CTRL.OUT_ENABLE`` is also taken when the start of frame is
handled. The set never changes inside a frame, so a frame cut short by an
early start of frame is padded with its own geometry, and the new frame then
takes the committed set.

The start-of-frame beat stays at the head of the slice after it is handled
while the frame's first state is read (not in a restart frame), and it is
taken as the frame's first beat once its state is in the block. So a start
of frame costs one memory read latency in which ``s_axis_video_tready`` is
low.

The front end handles a start of frame only when the previous frame's last
state write has been answered and its last output beat is in the output FIFO
(the frame barrier). Until then the start-of-frame beat waits in the slice
and ``s_axis_video_tready`` goes low. A frame therefore never reads a state
word before the frame that wrote it has received its response. The barrier
costs one row, the pipeline depth, the last write response and the next
frame's first read, about W/4 + 450 cycles with 200-cycle responses, which
vertical blanking of at least four lines and at least 500 cycles hides.

Every beat that enters the pipeline, from the input or padded, is admitted
only while its state is in the block (except in a restart frame) and while
the output FIFO and the write FIFO have room for every beat that can still
be in flight, so ``s_axis_video_tready`` is also low while memory or the
output stalls. A frame whose output is off does not wait for the output
FIFO.

``FRAME_COUNT`` counts the start-of-frame beats handled, and a frame's number
is ``FRAME_COUNT`` − 1 taken in the cycle after it was handled, so the first
frame is number 0. ``FRAME_DONE`` is raised once for every frame handled, in
frame order, within two cycles after the later of these events: the frame's
last write response is taken, and the frame's last output beat is taken at
the port (with the frame's output off, the previous frame's ``FRAME_DONE``
instead). ``STATUS.FRAME`` counts the frames done. At most 16 frames can wait for
their ``FRAME_DONE``, and while 16 wait the barrier stays closed. That can
happen only when a frame's last beats wait in a stalled output while 15 later
frames run with the output off, and then the stalled output holds the block
back.

Exposures
---------

Each frame carries one exposure index e of a cycle of n exposures, where n is
``EXPO.COUNT`` (0 acts as 1, and 5 to 7 act as 4). The index is fixed when
the start of frame is handled, from the set that the frame takes:

* With ``EXPO.SOURCE_COUNT`` = 0 (tagged), e is ``s_axis_video_tuser[2:1]``
  of the start-of-frame beat. A tag e ≥ n is a bad tag: error code 9 is
  recorded, ``TAG_ERR`` is raised and the frame passes every state through
  unchanged (a pass frame).
* With ``EXPO.SOURCE_COUNT`` = 1 (counted), e is ``EXPO.FIRST`` if the frame
  takes a commit whose ``EXPO.SYNC`` is set, and otherwise the previous
  frame's index plus 1, modulo 4. An index e ≥ n becomes 0. Counted frames
  never have a bad tag.

``STATUS.EXPO`` holds the index of the last frame handled (a bad tag too). It
reads 3 after reset, so the first counted frame has index 0. A receiver that
drives only ``tuser[0]`` works in counted mode.

Exposure e has a gain g_e (``GAINe``, unsigned Q8.8, the ratio of the longest
exposure time to its own, so the longest has 1.0) and a weight table of 16
entries w_e[L] of 4 bits (``WEIGHT``), and all exposures share a noise table
N[L] of 16 entries of 12 bits (``NOISE``). L is the sample's level (next
section).

Sample conditioning
-------------------

``FORMAT.BITS`` selects 8, 10 or 12-bit input, with full-scale code
F = 255, 1,023 or 4,095 and shift k = 4, 2 or 0. Each input pixel p (its
whole 16-bit lane) of a real beat at frame position (x, y) becomes:

1. p' = min(p, F).
2. The sample is clipped if p' ≥ ``CLIP_LEVEL`` (in input codes).
3. The level L is bits 11:8 of p'·2^k.
4. x = max(0, p' − b)·2^k, where b is the black level of the pixel's phase
   (x mod 2, y mod 2) from ``BLACK0`` and ``BLACK1``, in input codes.
5. y = ⌊(x·g_e + 8) / 16⌋, the sample in unsigned 20.4 fixed point (units of
   1/16 of a 12-bit code).

Firmware sets ``CLIP_LEVEL`` a few noise deviations below full scale, so that
samples near saturation, whose noise is cut off, are never averaged in. A
``CLIP_LEVEL`` above F clips no sample, and 0 clips every sample.

State word
----------

Each pixel has a 32-bit state word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 23:0
     - V
     - value, unsigned 20.4, in units of the longest exposure
   * - 29:24
     - C
     - confidence, 0 to 63
   * - 30
     - B
     - bound flag
   * - 31
     - 
     - written 0, ignored when read

A state with C > 0 is an estimate. A state with C = 0 is a lower bound when
B = 1 (only clipped samples have been seen) and no estimate when B = 0.

Restarts
--------

A restart frame reads no state. Every one of its pixels starts from V = 0,
C = 0, B = 0. A restart is pending after reset, in every cycle in which
``CTRL.ENABLE`` is 0, and after a write error response, and the next frame
handled is then a restart frame. A frame is also a restart frame when the set
it takes with a commit has ``EXPO.RESTART`` set, or differs from the set
before it in ``GEOM``, ``STATE_BASE_LO``, ``STATE_BASE_HI``,
``STATE_PITCH``, ``STATE_STRIDE`` or ``STATE_RING`` (any bit of their
fields). A frame handled while a restart is pending clears it.

Motion
------

The motion decision is made per 2×2 block of the mosaic, so the four
polarizer angles of a block are always treated alike. ``FORMAT.PHASE_X`` and
``FORMAT.PHASE_Y`` (px and py) place the grid: the block of pixel (x, y) is
the set of frame pixels in columns 2⌊(x − px)/2⌋ + px and the one after it,
and rows 2⌊(y − py)/2⌋ + py and the one after it. With px = 1 the first
column and, because W is even, the last column form half blocks, and the same
holds for rows with py = 1, and for the last row when H − py is odd.

For each pixel of a real beat whose state has C > 0:

* d = \|y − V\| for a sample that is not clipped, and max(0, y − V) for a
  clipped one;
* t = ⌊(N[L]·g_e + 8) / 16⌋.

Every other pixel has d = t = 0, and pad pixels take no part at all. A block
moved when the sum of its pixels' d is greater than the sum of their t.

Merge
-----

Each pixel's new state follows from its sample, its old state and its
block's decision. C_MAX is ``EXPO.C_MAX`` (0 acts as 1), and w = w_e[L].

.. list-table::
   :header-rows: 1

   * - Sample
     - Old state
     - Moved
     - New V
     - New C
     - New B
   * - pad, or any pixel of a pass frame
     - any
     - any
     - V
     - C
     - B
   * - not clipped
     - C = 0
     - any
     - y
     - min(w, C_MAX)
     - 0
   * - not clipped
     - C > 0
     - yes
     - y
     - min(w, C_MAX)
     - 0
   * - not clipped
     - C > 0
     - no
     - V + Δ
     - min(C + w, C_MAX)
     - 0
   * - clipped
     - C = 0, B = 0
     - any
     - y
     - 0
     - 1
   * - clipped
     - C = 0, B = 1
     - any
     - max(V, y)
     - 0
     - 1
   * - clipped
     - C > 0
     - yes
     - y
     - 0
     - 1
   * - clipped
     - C > 0
     - no
     - V
     - C
     - 0

The update Δ of an estimate uses a constant table of reciprocals
R[n] = ⌊(65,536 + ⌊n/2⌋) / n⌋ for n = 1 to 78, the largest C + w:

* q = w·R[C + w]
* Δ = ⌊((y − V)·q + 32,768) / 65,536⌋, with y − V signed and ⌊⌋ rounding
  toward minus infinity.

q stays below 65,536, so V + Δ lies between V and y and needs no clamp. A
weight of 0 leaves an estimate unchanged. For a static scene the block forms
the weighted mean of the first samples and then settles to a recursive
filter with factor w / (C_MAX + w). A lower bound keeps the largest bound
seen, so a pixel that clips in every exposure holds still.

Output
------

Each pixel's output code comes from its new state. With s = ``OUT.SHIFT``
(13 to 15 act as 12) and M = 4,095 (``OUT.WIDE`` = 0) or 65,535
(``OUT.WIDE`` = 1):

* a lower bound (new C = 0 and new B = 1) gives M, so a processing block
  downstream flags the pixel saturated;
* every other state gives min(⌊(V + 2^(s+3)) / 2^(s+4)⌋, M).

The output carries exactly W×H pixels per frame, whatever the input did,
W/4 beats a line, in raster order, with ``tuser[0]`` on the frame's first
beat and ``tlast`` on every line's last beat. While ``CTRL.OUT_ENABLE`` as
taken by the frame is 0, none of the frame's beats reach the port, and the
output never holds the block back. ``OUT`` and ``CTRL.OUT_ENABLE`` take
effect at the next start of frame handled, so the stream never carries part
of a frame.

State in memory
---------------

The state buffers form a ring of R buffers (``STATE_RING``: 3 gives three,
every other value two). Buffer k starts at ``STATE_BASE`` + k ×
``STATE_PITCH``, and row r of a buffer at + r × ``STATE_STRIDE``, modulo
2^40. ``STATE_BASE`` is ``STATE_BASE_HI`` bits 7:0 above ``STATE_BASE_LO``.
All three are multiples of 32 bytes. A row holds W words of 32 bits, pixel x
at byte offset 4x, so it takes ⌈W/8⌉ bus words, and when W/4 is odd its last
bus word holds four pixels in bits 127:0. Firmware must choose a stride of at
least 32·⌈W/8⌉ bytes and a pitch and base that keep the buffers apart.

A restart frame writes buffer 0. Every other frame reads the buffer that the
previous frame handled wrote and writes the next buffer of the ring, modulo
R. ``STATUS.BUFFER`` names the buffer written by the last frame that raised
``FRAME_DONE``, and ``STATUS.BUFFER_VALID`` is set from the first
``FRAME_DONE`` after reset.

Memory transfers
----------------

Both channels move every row of the frame in order, row 0 first, and cut each
row into bursts the same way: a burst starts at the row's first bus word or
where the previous burst ended, and takes min(16, the words left in the row,
the words left before the next 4 KB boundary) words. So no burst crosses a
4 KB boundary or a row end. A restart frame issues no read.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``arsize``, ``awsize``
     - 5 (32 bytes)
   * - ``arburst``, ``awburst``
     - 1 (INCR)
   * - ``arlen``, ``awlen``
     - words of the burst − 1
   * - ``arcache``, ``awcache``
     - 0011 (normal, non-cacheable, bufferable)
   * - ``arprot``, ``awprot``
     - 000
   * - ``wstrb``
     - all ones, except 0x0000FFFF on a row's last word when W/4 is odd, whose bits
       255:128 are zero

The block keeps at most 16 read bursts outstanding (from the ``ar`` transfer
to the ``rlast`` beat) and 16 write bursts outstanding (from the ``aw``
transfer to the ``b`` transfer). It issues a read burst only when it can
take all its data, so ``m_axi_rready`` and ``m_axi_bready`` are high whenever
the block is out of reset. The first ``w`` beat of a burst follows its ``aw``
transfer, and the ``w`` beats of the bursts come in the order of their
addresses. Payloads are held while ``valid`` is high and ``ready`` low.

A read beat with ``rresp`` SLVERR or DECERR carries no state: the eight
pixels of its word start from V = 0, C = 0, B = 0, error code 7 is recorded
and ``MEM_ERR`` is raised. The frame goes on. A write response with ``bresp``
SLVERR or DECERR records error code 8, raises ``MEM_ERR`` and makes the next
frame handled a restart frame. The frame goes on, and every burst of it is
still written and answered.

Errors
------

Error codes 1 to 6 are the geometry codes, 7 a read error response, 8 a write
error response and 9 a bad exposure tag. Each recorded code sets its bit in
``ERR``. Codes 1 to 6 raise ``GEOM_ERR``, 7 and 8 raise ``MEM_ERR`` and 9
raises ``TAG_ERR``. The first code recorded since ``ERR`` was last all zero is
kept in ``ERR_FIRST`` with the number of the frame open at that time (or of
the last frame handled, between frames). Codes recorded in one cycle are taken
in increasing order. A code's bits set in the cycle after the cycle that
records it. A bad tag is recorded in the cycle in which its start of
frame is handled, with that frame's number. A read or write error is
recorded in the cycle in which its read beat or write response is taken.

Registers
---------

Addresses are byte offsets of 32-bit words, and an address whose two low bits
are not zero is unmapped. Reserved bits read 0 and ignore writes. Reads of
unmapped addresses and of write-only registers return 0, writes to unmapped
addresses are ignored, and every response is ``OKAY``. Byte strobes are
honored on every register: a write changes only the bytes whose strobe is
set, so ``COMMIT.GO`` and the W1C bits act only with the strobe of their
byte. The block takes one write at a time, and ``awready`` and ``wready``
stay low until its response is taken.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00
     - ``ID``
     - RO
     - 0x48445201
     - identification
   * - 0x04
     - ``VERSION``
     - RO
     - 0x00010002
     - 15:0 MINOR, 31:16 MAJOR (release 1.2)
   * - 0x08
     - ``CTRL``
     - RW
     - 0x2
     - 0 ENABLE, 1 OUT_ENABLE
   * - 0x0C
     - ``COMMIT``
     - WO
     - 0
     - 0 GO: write 1 to commit the shadow set
   * - 0x10
     - ``STATUS``
     - RO
     - 0x31
     - 0 IDLE, 1 PENDING, 5:4 EXPO, 9:8 BUFFER, 12 BUFFER_VALID, 31:16 FRAME: frames done
       since reset (modulo 2^16)
   * - 0x14
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 FRAME_DONE, 1 GEOM_ERR, 2 MEM_ERR, 3 TAG_ERR, 4 COMMIT_TAKEN
   * - 0x18
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x1C
     - ``ERR``
     - W1C
     - 0
     - bit n for error code n (1 to 9)
   * - 0x20
     - ``ERR_FIRST``
     - RO
     - 0
     - 3:0 first code, 31:16 its frame number
   * - 0x24
     - ``FRAME_COUNT``
     - RO
     - 0
     - 15:0 start-of-frame beats handled since reset (modulo 2^16)
   * - 0x40
     - ``GEOM``
     - S
     - 0x00080040
     - 12:0 WIDTH, 29:16 HEIGHT
   * - 0x44
     - ``FORMAT``
     - S
     - 0x00000002
     - 1:0 BITS (0: 8, 1: 10, 2: 12, 3: reserved, acts as 12), 4 PHASE_X, 5 PHASE_Y
   * - 0x48
     - ``CLIP_LEVEL``
     - S
     - 0x00000FFF
     - 11:0 clip level in input codes
   * - 0x4C
     - ``BLACK0``
     - S
     - 0
     - 11:0 phase (0, 0), 27:16 phase (1, 0), as (x mod 2, y mod 2)
   * - 0x50
     - ``BLACK1``
     - S
     - 0
     - 11:0 phase (0, 1), 27:16 phase (1, 1)
   * - 0x54
     - ``EXPO``
     - S
     - 0x00100011
     - 2:0 COUNT, 4 SOURCE_COUNT, 9:8 FIRST, 12 SYNC, 13 RESTART, 21:16 C_MAX
   * - 0x58 to 0x64
     - ``GAIN0`` to ``GAIN3``
     - S
     - 0x00000100
     - 15:0 gain of exposure 0 to 3, unsigned Q8.8
   * - 0x68 to 0x84
     - ``WEIGHT0`` to ``WEIGHT7``
     - S
     - 0x11111111
     - ``WEIGHT(2e)`` holds w_e[0] to w_e[7] and ``WEIGHT(2e+1)`` w_e[8] to w_e[15], entry
       j of a register in bits 4j+3:4j
   * - 0x88 to 0xA4
     - ``NOISE0`` to ``NOISE7``
     - S
     - 0
     - ``NOISEj`` holds N[2j] in 11:0 and N[2j+1] in 27:16
   * - 0xA8
     - ``STATE_BASE_LO``
     - S
     - 0
     - 31:5 address bits 31:5
   * - 0xAC
     - ``STATE_BASE_HI``
     - S
     - 0
     - 7:0 address bits 39:32
   * - 0xB0
     - ``STATE_PITCH``
     - S
     - 0
     - 31:5 buffer pitch in bytes
   * - 0xB4
     - ``STATE_STRIDE``
     - S
     - 0
     - 15:5 row stride in bytes
   * - 0xB8
     - ``STATE_RING``
     - S
     - 0x2
     - 1:0 buffers in the ring (3: three, other values: two)
   * - 0xBC
     - ``OUT``
     - S
     - 0
     - 3:0 SHIFT, 8 WIDE (0: 12-bit codes, 1: 16-bit codes)

C definitions of every address and field are in ``sw/dpl_hdr_regs.h``.

Interrupts
----------

``IRQ_STATUS`` bits set on their event and clear when firmware writes 1 to
them. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, from the
cycle after the bit sets.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - FRAME_DONE
     - a frame is done (see "Frames and configuration")
   * - GEOM_ERR
     - a geometry error code is recorded
   * - MEM_ERR
     - a read or write error response is taken
   * - TAG_ERR
     - a bad exposure tag is recorded
   * - COMMIT_TAKEN
     - a frame took the committed shadow set

Requests that meet
------------------

The last column names the case of ``dv/hdr/tests/suite.txt`` that runs the
row. Where it says the cycle is not placed, the case runs both
requests close together but no case puts them into one cycle on purpose.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Requests in one cycle
     - Outcome
     - Case
   * - ``COMMIT`` write cycle and the start of frame handled
     - the frame keeps the set it would have had without the write;
       the commit stays pending for the next frame
     - ``commit_sweep*``, ``meet_second_commit_at_sof`` (a commit already
       pending)
   * - shadow register write cycle and the start of frame handled
     - the frame does not see the write
     - ``meet_shadow_write_at_sof`` (``OUT``, a commit pending)
   * - ``COMMIT`` pending and an early start of frame
     - the cut-short frame is padded with its own set, then the start of frame is handled and
       the new frame takes the committed set (a restart frame if the geometry or the state
       layout changed) and its exposure count
     - ``early_commit*``
   * - ``CTRL.ENABLE`` cleared in the middle of a frame
     - the frame is completed at once with pad beats, which keep their state, and goes to
       memory and to the output; the next frame is a restart frame
     - ``disable_mid``, ``restart_enable``
   * - ``CTRL.ENABLE`` cleared and the start of frame handled
     - the frame takes the start-of-frame beat as its first beat and is then completed with pad
       beats
     - ``meet_disable_at_sof``
   * - ``CTRL.ENABLE`` set and a start-of-frame beat at the head of the slice
     - the write acts from the next cycle, so the beat is dropped and the block waits for the
       next start of frame
     - ``meet_enable_at_sof_head``
   * - ``CTRL.OUT_ENABLE`` written in the middle of a frame
     - the frame keeps the output enable that it took; the next frame handled takes the new one
     - ``out_toggle_mid``
   * - read error response on a frame's last row
     - the words of the beat start from no estimate, the frame completes as usual, and no
       restart follows
     - ``read_error_last_row``
   * - write error response on a frame's last burst
     - the barrier waits for that response, so the next frame handled is a restart frame
     - ``write_error_last_burst``
   * - bad tag and a pending commit
     - the frame takes the commit, and its tag is judged against the committed count
     - ``meet_bad_tag_commit_at_sof``
   * - bad tag in a restart frame
     - the frame is a pass frame that starts from no estimate, so it writes V = 0, C = 0, B = 0
     - ``tag_bad_restart``
   * - ``EXPO.SYNC`` committed in tagged mode
     - no effect on the index
     - ``sync_commit_tagged``
   * - W1C write cycle of ``IRQ_STATUS`` or ``ERR`` and the cycle of the event of the bit (for
       an error code, the cycle that records it)
     - the event wins, so the bit is set afterwards
     - ``meet_err_clear_at_event`` (``ERR`` and ``IRQ_STATUS`` and a bad tag),
       ``out_off_fifteen_behind_stall`` (``IRQ_STATUS`` and ``FRAME_DONE`` or
       ``COMMIT_TAKEN``, the cycle is not placed)
   * - W1C write that clears the last ``ERR`` bit and a new error
     - ``ERR_FIRST`` records the new error
     - ``meet_err_clear_at_event``
   * - read and write of one register
     - the read returns the value before the write
     - ``meet_read_write_register``
   * - AXI4-Lite read and write
     - independent; the block takes one read and one write at a time, and
       ``aw`` and ``w`` can come in either order
     - every case (a read and a write in the first cycle after reset)

Performance
-----------

Performance is stated for frames of 64 lines of 5,328 pixels, with the output
always ready, memory accepting addresses and data and presenting read data
and responses on a random 60 % of cycles, and every frame after the first
following vertical blanking of at least four lines and at least 500 cycles.
It counts the cycles in which ``s_axis_video_tvalid`` is high and the input
is accepted.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - responses after 1 to 40 cycles, a restart frame and steady frames
     - input accepted on at least 99 % of valid cycles
   * - every response after 200 cycles, a restart frame and steady frames
     - input accepted on at least 99 % of valid cycles
   * - latency, output and memory always ready
     - at most 2 line periods plus 256 cycles

Latency runs from the cycle an input beat is accepted to the cycle in which
the output beat that carries its pixels is taken. A line period is the mean
number of cycles between the starts of two input lines of the frame. The
block holds one row for the motion decision, so its latency is about one
line period plus the pipeline depth.
