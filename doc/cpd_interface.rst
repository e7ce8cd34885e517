Color-polarization demosaic interface specification
===================================================

``dpl_cpd_top`` is the color-polarization demosaic of Dipolog-ISP. It
serves sensors whose 4×4 super-pixel puts a 2×2 Bayer color pattern over
2×2 micropolarizer blocks, so each 2×2 quadrant has one color filter (R,
Gr, Gb or B) and the four polarizer angles. The block takes the raw mosaic
at four pixels a clock, interpolates all sixteen (quadrant, angle) channels
at every pixel, and puts out s0, s1 and s2 of red, green and blue on an
AXI4-Stream master, four pixels a beat. This document states everything
that can be seen at its ports and registers. You can build a reference
model and a testbench from it alone.

The block is independent of the mono block ``dpl_top``. It has its own
registers, its own interrupt and its own file list (``rtl/dpl_cpd.f``). It
has one clock (``aclk``) and one synchronous, active-low reset
(``aresetn``). Pixels pass through five units::

   s_axis_video -> dpl_cpd_fe -> dpl_cpd_win -> dpl_cpd_interp -> dpl_cpd_stokes -> dpl_cpd_out -> m_axis_stokes
   s_axil <-> dpl_cpd_reg (registers, irq)

``dpl_cpd_fe`` checks the frame geometry and conditions the pixels,
``dpl_cpd_win`` holds six lines and forms a 7×7 window for each lane,
``dpl_cpd_interp`` interpolates the sixteen channels, ``dpl_cpd_stokes``
forms the per-color Stokes values and ``dpl_cpd_out`` packs the beats into
the output FIFO and drives the stream.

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
     - synchronous reset, active low, for the whole block and its three interfaces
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
     - 1
     - start of frame, on the first beat of a frame
   * - ``s_axis_video_tlast``
     - in
     - 1
     - end of line, on the last beat of a line
   * - ``m_axis_stokes_tvalid``, ``_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_axis_stokes_tdata``
     - out
     - 576
     - four output pixels of nine 16-bit components (see "Output beats")
   * - ``m_axis_stokes_tkeep``
     - out
     - 72
     - 18 bytes a pixel, set for the pixels that the beat carries
   * - ``m_axis_stokes_tuser``
     - out
     - 9
     - bit 0 start of frame, bit 2i + 1 saturated and bit 2i + 2 black-clamped for pixel i
   * - ``m_axis_stokes_tlast``
     - out
     - 1
     - end of output line
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave with 8-bit byte addresses and 32-bit data: ``aw``, ``w``, ``b``, ``ar``
       and ``r`` channels with ``awprot``, ``wstrb``, ``bresp``, ``arprot``, ``rresp``
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled bit of ``IRQ_STATUS`` is set

The stream carries 576 bits a clock at full rate, which no 256-bit memory
port takes, so the block ends in a stream for the SoC's own video DMA or for
a consumer.

Reset and enable
----------------

``aresetn`` resets every register, counter, FIFO and pointer of the block.
While it is low, ``s_axis_video_tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low, so no port accepts a
transfer. From the first rising edge of ``aclk`` with ``aresetn`` low,
``m_axis_stokes_tvalid``, ``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq``
are low too (they come from registers). In the first cycle after
``aresetn`` rises, every port can take a transfer, and a register access
in that cycle sees the reset values. ``aresetn`` is the reset of all three
interfaces, so the consumer of ``m_axis_stokes`` must be reset together
with the block. A beat that was on the output when the reset came is gone.

Drive ``aresetn`` from a reset synchronizer flop on the block's clock tree,
placed beside the block. The block is timed for ``aresetn`` arriving 20 ps
to 100 ps after the clock edge at its registers, because it gates the port
readies directly.

After reset the block is disabled. While ``CTRL.ENABLE`` is 0 the front end
accepts every input beat and drops it, so the source never stalls, and no
geometry error is recorded. When ``CTRL.ENABLE`` is set, the front end
waits for the next start of frame and drops the beats before it without
recording an error.

If ``CTRL.ENABLE`` is cleared in the middle of a frame, the front end
completes that frame at once with pad pixels (all its remaining pixels and
lines) and drops the rest of its input. The frame then goes through the
pipeline to the output as usual, and ``STATUS.IDLE`` sets once its last
beat has been taken, without any further input.

``STATUS.IDLE`` is 1 when no frame is open in the front end and no beat of
a frame is in the pipeline or the output FIFO. It is 1 after reset.

Frame geometry
--------------

``GEOM`` gives the frame size W×H. W is 64 to 5,376 in steps of 4 and H is
8 to 8,192. Every line is W/4 beats. A frame takes its geometry clamped
into that range: W is rounded down to a multiple of 4 and kept within 64
to 5,376, and H within 8 to 8,192. The register reads back the value
written. There is no region of interest: the sensor's readout window sets
the frame, and the channel map absorbs its phase.

The geometry checker makes the input exactly W×H while the block is
enabled:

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
     - a beat without ``tuser`` after the frame's H-th line
     - dropped, up to the next start of frame
   * - 6
     - ``NO_SOF``
     - H lines (counted by ``tlast``) dropped after a frame while waiting for a start of frame
     - dropped, up to the next start of frame

Codes 1 to 5 are recorded once per occurrence. Code 5 is recorded on the
first dropped beat after a frame, and code 6 once per wait, on the beat
whose ``tlast`` completes the H-th dropped line (H of the last frame). The
frame is complete at its last line's W/4-th beat. The excess of a long last
line records code 2 alone (code 3 alone if a start of frame ends it), and
the H lines of ``NO_SOF`` are counted after the ``tlast`` that ends it. A
line that needs both
the W/4-th beat rule and a start of frame records codes 3 and 4. Each
recorded code sets its bit in ``ERR`` and the ``GEOM_ERR`` interrupt bit.
The first code recorded since ``ERR`` was last all zero is kept in
``ERR_FIRST`` with the number of the frame open at that time (or of the
last frame started, between frames), so codes 3 and 4 recorded at a start
of frame carry the number of the frame that it cuts short. Codes recorded in one cycle are taken
in increasing order. Codes 3 and 4 of an early start of frame are recorded
in the cycle in which the front end first sees that beat and starts the
padding, so a later disable or the wait at the barrier does not change
them. The front end does not look at its input while it pads a short line,
so a start of frame that arrives then is first seen in the cycle after the
line's last pad beat.

A padded pixel is a pixel of value zero with neither flag. A ``tuser`` beat
that starts a frame also starts its first line. Lines whose ``tlast`` comes
on the W/4-th beat need no action, and the source can keep any horizontal
and vertical blanking.

Channel map
-----------

The sixteen channels are numbered by a 4-bit code c = 4q + a, with quadrant
q (0 R, 1 Gr, 2 Gb, 3 B) and angle a (0 for 0°, 1 for 45°, 2 for 90°, 3 for
135°). ``MAP0`` and ``MAP1`` give the code of each position of the 4×4
period: the code of pixel (x, y) is ``map[y mod 4][x mod 4]``, held in bits
4n + 3 : 4n of ``MAP0`` for n = 4(y mod 4) + (x mod 4) below 8, and of
``MAP1`` at n − 8 otherwise.

Any permutation of the sixteen codes is legal, which covers every Bayer
order, every polarizer layout and every readout phase. A map that is not a
permutation keeps the geometry, beat counts and flags, but the component
values are undefined.

The reset map is the common RGGB layout with polarizer blocks of 90°, 45° /
135°, 0°:

.. list-table::
   :header-rows: 1

   * - y mod 4
     - x mod 4 = 0
     - 1
     - 2
     - 3
   * - 0
     - R 90°
     - R 45°
     - Gr 90°
     - Gr 45°
   * - 1
     - R 135°
     - R 0°
     - Gr 135°
     - Gr 0°
   * - 2
     - Gb 90°
     - Gb 45°
     - B 90°
     - B 45°
   * - 3
     - Gb 135°
     - Gb 0°
     - B 135°
     - B 0°

Pixel conditioning
------------------

``FORMAT.BITS`` selects 8, 10 or 12-bit input, with full-scale code
F = 255, 1,023 or 4,095. Each input pixel p (its whole 16-bit lane) of a
real beat is conditioned as follows:

1. If p ≥ F, the pixel is clamped to F and marked saturated.
2. The black level of the pixel's quadrant (``BLACK0`` and ``BLACK1``, in
   input codes, the quadrant taken from the channel map) is subtracted. A
   negative result is clamped to zero and marked black-clamped.
3. RAW8 values are shifted left by 4 and RAW10 values by 2, giving 12 bits.

A black level at or above F clamps every pixel of its quadrant to zero, and a
pixel can be both saturated and black-clamped. Pad pixels are not
conditioned. The result P(x, y) is a 12-bit value with
a saturated flag and a black-clamped flag.

Window borders
--------------

Interpolation reads up to three pixels away. A pixel outside the frame
takes the value and flags of the pixel four positions further in, so
coordinate u (a column, with n = W, or a row, with n = H) maps to u + 4 for
u < 0 and to u − 4 for u > n − 1. Each channel repeats every four pixels,
so the substitute is a pixel of the same channel. H need not be a multiple
of 4, and rows and columns map independently.

Interpolation
-------------

``FORMAT.MODE`` selects bilinear (0) or superpixel (1) output. Every
channel value is kept as an unsigned 16-bit code N in sixteenths of a
12-bit code (12.4).

**Bilinear.** Each channel is sampled once per 4×4 period, on a square
lattice of pitch 4. Let (cx, cy), both 0 to 3, be the position of channel c
in the map. At output pixel (x, y) let dx = (x − cx) mod 4, dy = (y − cy)
mod 4, xa = x − dx and ya = y − dy. Then

   N_c = (4 − dx)(4 − dy)·P(xa, ya) + dx(4 − dy)·P(xa + 4, ya)
   + (4 − dx)dy·P(xa, ya + 4) + dx·dy·P(xa + 4, ya + 4)

with the border rule applied to each coordinate. A term whose weight is
zero is not read. The sum is exact, at most 65,520. The output is W×H.

**Superpixel.** There is one output pixel per 4×4 block. Output pixel
(X, Y) takes the sixteen samples of the block at (4X, 4Y) as
N_c = 16·P(4X + cx, 4Y + cy), with the border rule for rows at or past H.
The output is Wout = W/4 by Hout = ⌈H/4⌉.

**Flags.** In bilinear mode the saturated flag of output pixel (x, y) is the
OR of the saturated flags of the 49 pixels (x + i, y + j), i and j in −3 to
3, after the border rule, and the black-clamped flag is the OR of their
black-clamped flags. For a permutation map these are exactly the samples
that enter some channel with a nonzero weight. In superpixel mode each flag
is the OR over the block's sixteen samples after the border rule.

Stokes parameters
-----------------

Green has two quadrants, Gr and Gb, and they are averaged per angle, which
also cancels a Gr/Gb imbalance. With N_{q,a} the channel value of quadrant
q and angle a, the per-angle values in thirty-seconds of a 12-bit code are

* A_R,a = 2·N_{R,a}
* A_G,a = N_{Gr,a} + N_{Gb,a}
* A_B,a = 2·N_{B,a}

and for each color k the ideal analysis of the Stokes imaging pipeline
paper (section "DRM", equation 10), as the mono block uses it in bypass,
gives

* T0 = A_0° + A_90° (unsigned, at most 262,080)
* T1 = A_0° − A_90° (signed, −131,040 to 131,040)
* T2 = A_45° − A_135° (signed, the same range)

Each value is multiplied by the color's white-balance gain g (``WB0`` and
``WB1``, unsigned Q1.15, 0 to 65,535 for 0 to just under 2.0) and rounded
to the output code, which is four times the value in 12-bit codes:

   code = floor((g·T + 2^17) / 2^18)

where floor rounds toward minus infinity, so a value halfway between two
codes rounds up, for negative values too.

The output codes are those of the mono block's S0, S1 and S2 planes: s0
unsigned, s1 and s2 signed two's complement, 16 bits each. With a gain below
2.0 and 12-bit values, s0 stays within 0 to 65,519 and s1 and s2 within
−32,760 to 32,760, so no component reaches the ends of its code range and
none is clamped. Firmware that needs a ratio of more than 2.0 between two
colors lowers the other gains.

Output beats
------------

Component k of pixel i of a beat is in ``tdata[16(9i + k) + 15 : 16(9i + k)]``,
in the order R s0, R s1, R s2, G s0, G s1, G s2, B s0, B s1, B s2. Pixel i
owns ``tkeep[18i + 17 : 18i]``, ``tuser[2i + 1]`` (saturated) and
``tuser[2i + 2]`` (black-clamped).

In bilinear mode, beat b of output line y carries pixels 4b to 4b + 3, and
every ``tkeep`` bit is set. A line is W/4 beats.

In superpixel mode, an output line of Wout = W/4 pixels is packed four
pixels a beat in ⌈Wout/4⌉ beats. The last beat of a line carries 1 to 4
pixels, in pixel positions 0 upward. The ``tkeep`` bits, ``tdata`` and
flags of the positions it does not carry are zero.

``tuser[0]`` is set on the first beat of a frame and on no other.
``tlast`` is set on the last beat of every output line. A frame is exactly
Wout × Hout pixels, whatever the input did.

Configuration and frames
------------------------

The front end takes its input through a two-entry register slice, so
``s_axis_video_tready`` depends on no input of the same cycle. It handles a
beat one or more cycles after the beat's transfer on the port. The rules
of this section and of "Requests that meet" count from the cycle in which
the front end handles the beat.

Registers in the shadow set (marked S in the register table) are written by
firmware at any time, and read back the written value. Writing 1 to
``COMMIT`` marks the set pending (``STATUS.PENDING``). When the front end
handles the start-of-frame beat of a frame while a commit is pending, that
frame takes the shadow set as it stood at the end of the previous cycle,
``STATUS.PENDING`` clears and ``COMMIT_TAKEN`` is raised. Otherwise the
frame keeps the previous frame's set. The set never changes inside a frame,
and it is the set of the frame that the front end handles next, so a frame
cut short by an early start of frame is padded with its own geometry and
the new frame then takes the committed set.

The front end handles a start-of-frame beat only when the previous frame's
last beat has been written into the output FIFO (the frame barrier). Until
then the start-of-frame beat waits in the input register slice and
``s_axis_video_tready`` goes low. The barrier costs the three flush rows
and the pipeline depth once per frame, which four lines of vertical
blanking hide while the output keeps pace.

Every beat that enters the pipeline, from the input or padded, and every
flush beat is admitted only while the output FIFO has room for all the
beats that can still be in flight, so ``s_axis_video_tready`` is also low
while the output stalls.

``FRAME_DONE`` is raised in the cycle after the frame's last output beat
has been taken. ``STATUS.FRAME`` then holds the number of frames done.

Requests that meet
------------------

A register write acts in the cycle after the later of its address and
data transfers, and a read samples its register in the cycle after its
address transfer. The event that sets ``FRAME_DONE`` is the cycle in which
the frame's last output beat is taken, the event of ``COMMIT_TAKEN`` is the
cycle in which the front end handles the start of frame, and the event of
a geometry code is the cycle in which the front end handles the beat that
records it (for an early start of frame, the cycle in which it first sees
that beat). The last column names the case of ``dv/cpd/tests/suite.txt``
that runs the row.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Requests in one cycle
     - Outcome
     - Case
   * - ``COMMIT`` write and the start-of-frame beat handled
     - the frame keeps the set it would have had without the write;
       the commit stays pending for the next frame
     - ``meet_commit_at_sof``
   * - shadow register write and the start-of-frame beat handled
     - the frame does not see the write
     - ``meet_shadow_write_at_sof``
   * - ``COMMIT`` pending and an early start of frame
     - the cut-short frame is padded with its own set, then the start of frame is handled and
       the new frame takes the committed set
     - ``early_commit``, ``early_commit_super``
   * - ``CTRL.ENABLE`` cleared in the middle of a frame
     - the frame is completed at once with pad pixels and goes to the output
     - ``disable_mid*``, ``meet_enable_slice_full``
   * - ``CTRL.ENABLE`` cleared and the start-of-frame beat handled
     - the frame is opened with that beat's pixels and at once completed with pad pixels
     - ``meet_enable_at_sof``
   * - ``CTRL.ENABLE`` set and a start-of-frame beat handled
     - the write acts from the next cycle, so the beat is dropped and the block waits for the
       next start of frame
     - ``meet_enable_at_sof``
   * - W1C write to ``IRQ_STATUS`` or ``ERR`` and the event that sets the bit
     - the bit stays set
     - ``meet_irq_clear_at_event``, ``meet_err_clear_at_event``
   * - W1C write that clears the last ``ERR`` bit and a new error
     - ``ERR_FIRST`` records the new error
     - ``meet_err_clear_at_event``
   * - read and write of one register
     - the read returns the value before the write
     - ``meet_read_write_one_register``
   * - AXI4-Lite read and write
     - independent; the block takes one read and one write at a time, and
       ``aw`` and ``w`` can come in either order
     - every case (a read and a write in the first cycle after reset),
       ``meet_read_write_one_register``

Registers
---------

Addresses are byte offsets of 32-bit words, and an address whose two low
bits are not zero is unmapped. Reserved bits read 0 and ignore writes.
Reads of unmapped addresses and of write-only registers return 0, writes to
unmapped addresses are ignored, and every response is ``OKAY``. Byte strobes are honored on every register: a write
changes only the bytes whose strobe is set, so ``COMMIT.GO`` and the W1C
bits act only with the strobe of their byte. The block takes one write at a
time, and ``awready`` and ``wready`` stay low until its response is taken.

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
     - 0x43504401
     - identification
   * - 0x04
     - ``VERSION``
     - RO
     - 0x00010001
     - 15:0 MINOR, 31:16 MAJOR (release 1.1)
   * - 0x08
     - ``CTRL``
     - RW
     - 0
     - 0 ENABLE
   * - 0x0C
     - ``COMMIT``
     - WO
     - 0
     - 0 GO: write 1 to commit the shadow set
   * - 0x10
     - ``STATUS``
     - RO
     - 0x1
     - 0 IDLE, 1 PENDING, 31:16 FRAME: frames done since reset (modulo 2^16)
   * - 0x14
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 FRAME_DONE, 1 GEOM_ERR, 2 COMMIT_TAKEN
   * - 0x18
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x1C
     - ``ERR``
     - W1C
     - 0
     - bit n for geometry code n (1 to 6)
   * - 0x20
     - ``ERR_FIRST``
     - RO
     - 0
     - 3:0 first code, 31:16 its frame number
   * - 0x24
     - ``FRAME_COUNT``
     - RO
     - 0
     - 15:0 frames started since reset (modulo 2^16)
   * - 0x40
     - ``GEOM``
     - S
     - 0x00080040
     - 12:0 WIDTH, 29:16 HEIGHT
   * - 0x44
     - ``FORMAT``
     - S
     - 0x00000002
     - 1:0 BITS (0: 8, 1: 10, 2: 12, 3: reserved, acts as 12), 4 MODE (0 bilinear, 1 superpixel)
   * - 0x48
     - ``MAP0``
     - S
     - 0x47035612
     - channel codes of map rows 0 and 1
   * - 0x4C
     - ``MAP1``
     - S
     - 0xCF8BDE9A
     - channel codes of map rows 2 and 3
   * - 0x50
     - ``BLACK0``
     - S
     - 0
     - 11:0 R, 27:16 Gr, in input codes
   * - 0x54
     - ``BLACK1``
     - S
     - 0
     - 11:0 Gb, 27:16 B
   * - 0x58
     - ``WB0``
     - S
     - 0x80008000
     - 15:0 R gain, 31:16 G gain, unsigned Q1.15
   * - 0x5C
     - ``WB1``
     - S
     - 0x00008000
     - 15:0 B gain

The frame number of the first frame is 0, so ``FRAME_COUNT`` reads 1 once it
has started. A frame's number is ``FRAME_COUNT`` − 1 taken in the cycle it
starts. ``FRAME_COUNT`` counts start-of-frame beats handled while enabled.
C definitions of every address and field are in ``sw/dpl_cpd_regs.h``.

Interrupts
----------

``IRQ_STATUS`` bits set on their event and clear when firmware writes 1 to
them. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, from
the cycle after the bit sets.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - FRAME_DONE
     - the last beat of a frame has been taken at the output
   * - GEOM_ERR
     - a geometry error code is recorded
   * - COMMIT_TAKEN
     - a frame took the committed shadow set

Performance
-----------

Performance is stated for one frame of 64 lines of 5,328 pixels, or for
frames that each follow at least four lines of vertical blanking, counting
the cycles in which ``s_axis_video_tvalid`` is high and the input is
accepted. Without that blanking a start of frame waits at the barrier for
the previous frame's flush, which costs about 5 % of the input rate at this
size and adds the wait to the latency of the new frame's first lines.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - output always ready, both modes
     - input accepted on at least 99 % of valid cycles
   * - superpixel, output ready on a random 60 % of cycles
     - input accepted on at least 99 % of valid cycles
   * - bilinear, output ready on a random 60 % of cycles
     - input accepted on at least 59 % of the valid cycles from the frame's first output beat
   * - latency, output always ready, both modes, with and without horizontal blanking
     - at most 3 line periods plus 128 cycles

In bilinear mode the output takes one beat for every input beat, so the
accepted fraction can only follow the output's ready fraction. Latency runs
from the cycle an input beat is accepted to the cycle in which the output
beat that carries the first of its results is taken. A bilinear input beat
carries its own four pixels' results, and a superpixel input beat its
block's pixel. A line period is the mean number of cycles between the
starts of two input lines of the frame. The accepted fraction with slow
output in bilinear mode counts the valid cycles from the frame's first
output beat to its last input beat.
