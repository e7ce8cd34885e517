Dipolog-ISP interface specification
====================================

Dipolog-ISP takes a 2×2 micropolarizer mosaic at four pixels a clock and
writes Stokes, polarization and color-map planes to memory. This document
states everything that can be seen at its ports and registers. You can
build a reference model and a testbench from it alone.

The block has one clock (``aclk``) and one synchronous, active-low reset
(``aresetn``). Pixels pass through the units in a fixed order::

   s_axis_video -> dpl_fe -> dpl_dms -> dpl_cal -> dpl_pol -+-> dpl_map -> dpl_dma -> m_axi
                                                            +-> dpl_sts
   s_axil <-> dpl_reg (registers, tables, statistics read-out, irq)

``dpl_fe`` checks the frame geometry, crops the region of interest and
conditions the pixels. ``dpl_dms`` demosaics, ``dpl_cal`` forms s0, s1 and s2,
``dpl_pol`` computes the degree and angle of linear polarization,
``dpl_map`` builds the color map and packs the planes, ``dpl_sts``
gathers tile statistics and ``dpl_dma`` writes the planes to memory.

Ports
-----

The top level is ``dpl_top``.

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
   * - ``m_axi_aw*``
     - out/in
     - 
     - ``awvalid``, ``awready``, ``awaddr[39:0]``, ``awlen[7:0]``, ``awsize[2:0]`` (always 5),
       ``awburst[1:0]`` (always INCR), ``awcache[3:0]`` (always 0011), ``awprot[2:0]`` (always 000)
   * - ``m_axi_w*``
     - out/in
     - 
     - ``wvalid``, ``wready``, ``wdata[255:0]``, ``wstrb[31:0]``, ``wlast``
   * - ``m_axi_b*``
     - in/out
     - 
     - ``bvalid``, ``bready``, ``bresp[1:0]``
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave with 18-bit byte addresses and 32-bit data: ``aw``, ``w``, ``b``, ``ar``
       and ``r`` channels with ``awprot``, ``wstrb``, ``bresp``, ``arprot``, ``rresp``
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled bit of ``IRQ_STATUS`` is set

The memory port has no ID signals. All bursts use one ID, so responses
come back in the order of the bursts.

Reset and enable
----------------

``aresetn`` resets every register, counter, queue and pointer of the block.
While it is low, ``s_axis_video_tready``, ``m_axi_bready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low, so no
port accepts a transfer. Out of reset ``m_axi_bready`` is always high. From the first rising edge of ``aclk`` with ``aresetn`` low,
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``
and ``irq`` are low too (they come from registers). In the first cycle after ``aresetn`` rises, every port can take a
transfer, and a register access in that cycle sees the reset values.

``aresetn`` is the reset of all three interfaces, as AXI requires, so the
interconnect port behind ``m_axi`` must be reset together with the block.
To stop the block cleanly before a reset, clear ``CTRL.ENABLE`` and wait
for ``STATUS.IDLE``.

Drive ``aresetn`` from a reset synchronizer flop on the block's clock tree,
placed beside the block. The block is timed for ``aresetn`` arriving 20 ps
to 100 ps after the clock edge at its registers, because it gates the port
readies directly.

After reset the block is disabled and every plane is off. While
``CTRL.ENABLE`` is 0 the front end accepts every input beat and drops it,
so the source never stalls, and no geometry error is recorded. When
``CTRL.ENABLE`` is set, the front end waits for the next start of frame and
drops the beats before it without recording an error.

If ``CTRL.ENABLE`` is cleared in the middle of a frame, the front end
completes that frame at once with pad pixels (all its remaining pixels and
lines) and drops the rest of its input. The frame then goes through the
pipeline and to memory as usual, and ``STATUS.IDLE`` sets without any
further input.

``STATUS.IDLE`` is 1 when no frame is open anywhere in the pipeline and
every burst has been answered. It is 1 after reset.

Frame geometry
--------------

``GEOM_SIZE`` gives the frame size W×H. W is 64 to 5,376 in steps of 4 and H
is 8 to 8,192. Every line is W/4 beats. A frame takes its geometry clamped
into that range: W is rounded down to a multiple of 4 and kept within 64 to
5,376, H within 8 to 8,192, and the ROI origin within the frame (X0 at most
W − 1, Y0 at most H − 1). The registers read back the values written. The geometry checker makes the input
exactly W×H while the block is enabled:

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
     - H lines (counted by ``tlast``) dropped while waiting for a start of frame
     - dropped, up to the next start of frame

Codes 1 to 5 are recorded once per occurrence. Code 5 is recorded on the
first dropped beat after a frame, and code 6 once per wait. The frame is
complete at its last line's W/4-th beat. The excess of a long last line
records code 2 alone (code 3 alone if a start of frame ends it), and the H
lines of ``NO_SOF`` are counted after the ``tlast`` that ends it. A line that
needs both the W/4-th beat rule and a start of frame records codes 3 and 4.
Each recorded code sets its bit in ``ERR`` and the ``GEOM_ERR`` interrupt bit.
The first code recorded since ``ERR`` was last all zero is kept in
``ERR_FIRST`` with the frame number of the frame open at that time (or of
the last frame started, between frames). For ``DMA_RESP`` it is the number
of the aborted frame, as in ``DMA_ERR_FRAME``. Codes recorded in one cycle
are taken in increasing order. Codes 3 and 4 that a start of frame records
are recorded in the cycle in which the front end first sees that beat at the
head of its input slice and starts the padding or closes the frame, before
the later cycle in which it takes the beat. For these two codes that cycle is
the event of "Requests that meet".

Padded pixels are zero and carry the pad flag. A ``tuser`` beat that starts a
frame also starts its first line. Lines whose ``tlast`` comes on the W/4-th
beat need no action, and the source can keep any horizontal and vertical
blanking.

Region of interest
------------------

``GEOM_ROI`` gives the origin (x0, y0), which can be any pixel of the frame.
Output pixel (x, y) comes from sensor pixel (x + x0, y + y0). The crop drops
the first x0 pixels of each line and the first y0 lines, and appends x0 pad
pixels to each line and y0 pad lines to the frame, so every plane is W×H
(see half resolution below). The real area is Wr = W − x0 columns by
Hr = H − y0 rows, at the top left of the output.

Pad pixels from the crop and from the geometry checker are treated alike.
Every pad pixel leaves the pipeline invalid: s0, s1 and s2 are 0, DoLP is 0,
AoLP carries the invalid code, RGB is 0 with the pad flag alone set,
because a pad pixel is never below the floor, and it is left out of the
statistics.

The orientation layout in ``FORMAT.LAYOUT`` is given in sensor coordinates.
Output pixel (x, y) has the orientation
``layout[(y + y0) mod 2][(x + x0) mod 2]``, the effective layout.

The static defect list and the calibration grid are in sensor coordinates.
The statistics tiles are in output coordinates.

Window borders
--------------

The demosaic and defect windows read up to two pixels away. A neighbor
outside the real area is replaced by its mirror image about the edge pixel,
so coordinate u (a column, with n = Wr, or a row, with n = Hr) maps to:

* u for 0 ≤ u ≤ n − 1;
* −u for u < 0, and 2(n − 1) − u for u > n − 1, when n ≥ 3;
* u mod 2 (taken non-negative) when n = 2;
* 0 for even u when n = 1. An odd u then has no pixel, and the neighbor
  counts as value zero with no flags.

The mirror keeps the mosaic phase, so a neighbor of orientation k is
replaced by a real pixel of orientation k, or by zero when n = 1. No real
pixel's result uses a pad pixel from the crop. A pad pixel from the
geometry checker inside the real area is used as a pixel of value zero.

Pixel conditioning
------------------

``FORMAT.BITS`` selects 8, 10 or 12-bit input, with full-scale code
F = 255, 1,023 or 4,095. Each real input pixel p (the low bits of its 16-bit
lane; higher bits are ignored when p is taken as min(p, F) below) is
conditioned as follows:

1. If p ≥ F, the pixel is clamped to F and marked saturated. Bits above the
   16-bit lane do not exist, so a RAW8 lane of 0x0100 is at full scale.
2. The black level of the pixel's orientation (``BLACK_*``, in input codes)
   is subtracted and the result clamped at zero.
3. RAW8 values are shifted left by 4 and RAW10 values by 2, giving 12 bits.

The saturation flag stays with the pixel through every later stage. Pad
pixels are not conditioned and are never saturated.

Defect correction
-----------------

The front end corrects defective pixels after conditioning and the crop, so
every later unit sees the corrected values. A pixel is corrected when the
static defect list marks it or when dynamic detection finds it hot or cold.
A corrected pixel is replaced by the median of its eight neighbors of the
same orientation. ``DPC.STATIC_EN`` enables the list and ``DPC.DYNAMIC_EN``
the detection. With both at 0 every pixel passes unchanged.

**Neighbors.** The neighbors of output pixel (x, y) are the eight pixels at
offsets (dx, dy) with dx and dy in {−2, 0, 2}, other than (0, 0), each
replaced by its mirror image as described in "Window borders". They have the
pixel's own orientation. Their values are the conditioned 12-bit codes
before correction, so two defects next to each other each use the other's
uncorrected value. Sorted in increasing order, the eight values are
v(0) to v(7). The minimum is v(0), the maximum v(7) and the median
``m = ⌊(v(3) + v(4)) / 2⌋``.

**Detection and replacement.** A pixel that is not a pad pixel, with value
v and saturation flag s, is corrected when none of its neighbors is a pad
pixel and at least one of the following holds:

* it is listed: ``STATIC_EN`` is 1 and the list marks it (see below);
* it is hot: ``DYNAMIC_EN`` is 1, s is 0 and ``v − v(7) > HOT``;
* it is cold: ``DYNAMIC_EN`` is 1, s is 0 and ``v(0) − v > COLD``.

``HOT`` and ``COLD`` are the fields of ``DPC_THRESH``, in the 12-bit codes
that conditioning produces, and the differences are exact integers. A
corrected pixel takes the value m, and its saturation flag becomes the OR of
the eight neighbors' flags. A pixel that is not corrected keeps its value and
flags. Pad pixels are never corrected.

A saturated pixel is clipped, so its distance to its neighbors says nothing
about a defect, and it is corrected only when listed. Its replacement is
computed from the neighbors alone, so it carries their saturation and not its
own, which is also how the demosaic forms its flags. With the reset
thresholds (4,095) no pixel is ever hot or cold.

**Static list.** Entry i of the list holds a sensor position, X in bits 12:0
and Y in bits 25:13, so the 26-bit entry read as an integer is the key
``8192·Y + X``, which increases in raster order. A frame uses entries 0 to
N − 1 of the bank that ``DPC.BANK`` selects, with N = min(``COUNT``, 4096),
or no entry when ``STATIC_EN`` is 0. ``STATIC_EN``, ``BANK`` and ``COUNT``
are those of the set that the frame takes at its start-of-frame beat. You
must write those entries before a frame uses them. An entry that was never
written since reset holds an unknown position, and an entry written for an
earlier list stays until it is overwritten. The list should be sorted by
key, with at most one entry per pixel. It holds sensor coordinates, so one
list for the whole sensor serves every ROI origin.

The list is walked once per frame, in list order, over the beats of every
row of the checked frame. These are sensor rows 0 to H − 1, W/4 beats each,
including the rows that the crop drops and the pixels that the geometry
checker pads. Beat b of row y holds sensor pixels 4b to 4b + 3, with keys
K = 8192·y + 4b to K + 3. At each beat, the walk takes entries in order,
starting with the first entry it has not yet taken, while all of these
hold:

* fewer than four entries have been taken at this beat;
* the entry's index is below N;
* the entry's key is at most K + 3.

A taken entry whose key is at least K marks the pixel at its position. A
taken entry whose key is below K lies behind the walk and has no effect. An
entry with a key above K + 3 stops the walk for this beat and is looked at
again at the next beat. A mark on a pixel that the crop drops (a row above
y0 or a column left of x0) has no effect.

A sorted list with one entry per pixel, whose entries all have X < W and
Y < H, marks every one of its positions, because one beat holds at most four
pixels, so every listed pixel in the real area is corrected whatever the ROI
origin. Leave out entries with X ≥ W when the frame is narrower than the
sensor list, because they are taken at the start of the next row and can
push the walk past that row's first listed pixels. The rules above give the
outcome of every other list:

.. list-table::
   :header-rows: 1

   * - List content
     - Outcome
   * - an entry with a key below that of an entry before it (an unsorted list)
     - it marks its pixel only if the walk reaches it at that pixel's beat, and otherwise it is
       taken behind the walk. An entry that lies ahead holds back every entry after it until its
       beat.
   * - two equal entries
     - both mark the pixel if they are taken at the same beat, otherwise the second has no effect
   * - entries with X ≥ W
     - never marked, and taken behind the walk from the first beat of the next row
   * - entries with Y ≥ H
     - never taken
   * - ``COUNT`` above 4,096
     - acts as 4,096
   * - ``COUNT`` beyond the entries written
     - the unwritten entries mark unknown positions and can hold back the walk
   * - an entry on a pixel that the geometry checker pads
     - the pixel is marked but not corrected

**Borders and padding.** A pixel on an edge of the real area, at the frame
edge or at the ROI edge, takes its mirrored neighbors and is corrected like
any other. When Wr is 1 or 2, the neighbors at dx = ±2 map back to the
pixel's own column, and when Hr is 1 or 2, those at dy = ±2 map back to its
own row. The pixel is then one of its own neighbors and can never be hot or
cold, but a listed pixel is still replaced. Pad pixels from the crop are
never neighbors of a real pixel. A pad pixel from the geometry checker inside
the real area is not corrected, and a real pixel with such a pixel among its
eight neighbors is not corrected either, so that padding never makes a pixel
look hot or cold and never enters a median.

**Loading the list.** A frame walks its list from its start-of-frame beat,
which can come before the frame becomes active, while the previous frame
drains and the crop drops the new frame's first rows. Writes through
``DEFECT_WIN`` follow the bank rule of "Tables", so they never reach a list
that a frame walks.

Demosaic
--------

Each mode produces four intensities I0, I45, I90 and I135 for every output
pixel, as unsigned 12.2 fixed point (14 bits, code = 4 × value).
``FORMAT.DMS`` selects the mode.

**Bilinear** (``DMS`` = 0) applies the 3×3 kernel of the Stokes imaging
pipeline paper (section "Demosaicing", equations 7 to 9) to each
orientation's sampled plane. With v(u, w) the conditioned value of the
mirrored neighbor and o(u, w) its orientation, the code for orientation k at
(x, y) is

``code_k = Σ c(dx, dy) · v(x+dx, y+dy)`` over dx, dy in {−1, 0, 1} with
o(x+dx, y+dy) = k,

with c = 4 at the center, 2 for the four edge neighbors and 1 for the four
corners. The sum is exact, so the result is I_k scaled by four. The
saturation flag of the pixel is the OR of the saturation flags of the nine
window pixels.

**Edge** (``DMS`` = 1) estimates each missing orientation from its
difference to the pixel's own orientation, in the Hamilton–Adams manner,
over the 5×5 neighborhood of the pixel. Here P(i, j) is the conditioned
value of the mirrored neighbor at column offset i and row offset j (each
−2 to 2), so P(0, 0) is the pixel itself. The parity of (i, j) gives the
orientation of a neighbor: the pixel's own orientation at even i and even
j, its horizontal neighbor h at odd i and even j, its vertical neighbor v
at even i and odd j, and its diagonal d at odd i and odd j. The mirror rule
above applies to every offset, and a neighbor without a pixel (n = 1) is
zero with no flags.

The horizontal and vertical gradients are

* ``GH = |P(−1, 0) − P(1, 0)| + |2·P(0, 0) − P(−2, 0) − P(2, 0)|``
* ``GV = |P(0, −1) − P(0, 1)| + |2·P(0, 0) − P(0, −2) − P(0, 2)|``

With R the ``DMS_RATIO`` field (unsigned 4.4, so 24 stands for 1.5), the
pixel falls back to bilinear when ``16·max(GH, GV) ≤ R·min(GH, GV)``, which
is tested exactly in integers. Its four codes are then those of bilinear
mode. Note that two zero gradients always fall back, and that for R < 16
nothing else does. Otherwise the direction is horizontal when GH ≤ GV and
vertical when GH > GV.

The own orientation's code is ``4·P(0, 0)``. The h and v orientations share
samples with the own orientation only along the pixel's row and column, so
their differences to it are always interpolated there:

* ``E_h = 2·(P(−1, 0) + P(1, 0)) + 2·P(0, 0) − P(−2, 0) − P(2, 0)``
* ``E_v = 2·(P(0, −1) + P(0, 1)) + 2·P(0, 0) − P(0, −2) − P(0, 2)``

Both are exact, in units of the 12.2 code. The direction decides how d is
reached. In the horizontal direction, the difference between d and v is
interpolated along rows −1 and +1, where v is sampled at column 0, and
added to E_v. In the vertical direction, the difference between d and h is
interpolated along columns −1 and +1 and added to E_h. With

* ``D = P(−1, −1) + P(1, −1) + P(−1, 1) + P(1, 1)``
* ``Q_v = P(−2, −1) + 2·P(0, −1) + P(2, −1) + P(−2, 1) + 2·P(0, 1) + P(2, 1)``
* ``Q_h = P(−1, −2) + 2·P(−1, 0) + P(−1, 2) + P(1, −2) + 2·P(1, 0) + P(1, 2)``

the diagonal estimate is

* ``E_d = E_v + ⌊(2·D − Q_v + 1) / 2⌋`` in the horizontal direction;
* ``E_d = E_h + ⌊(2·D − Q_h + 1) / 2⌋`` in the vertical direction.

The term (2·D − Q)/2 carries one fraction bit more than a 12.2 code, and
the floor after adding 1 rounds its halves up, towards plus infinity. Every
other step is exact. The codes of h, v and d are E_h, E_v and E_d, each
clamped to 0 … 16,383.

The saturation flag is the OR of the saturation flags of the window
positions that the result used:

.. list-table::
   :header-rows: 1

   * - Result
     - Positions (i, j)
   * - bilinear fall-back
     - the 3×3 block (i and j from −1 to 1), and (±2, 0) and (0, ±2)
   * - horizontal
     - rows −1, 0 and +1 at every column, and (0, ±2)
   * - vertical
     - columns −1, 0 and +1 at every row, and (±2, 0)

Each set holds the pixels of both gradients. The corners (±2, ±2) are never
used.

**Superpixel** (``DMS`` = 2) takes the four values of the pixel's 2×2 block
without interpolation. The blocks are aligned to even output coordinates:
pixel (x, y) belongs to the block whose top-left pixel is
(x − x mod 2, y − y mod 2). Block pixels outside the real area are mirrored
as above. ``code_k`` is four times the value of the block pixel of
orientation k, and the saturation flag is the OR of the four.

At full resolution (``FORMAT.HALF`` = 0) every pixel carries its block's
values, and the output is W×H. At half resolution (``FORMAT.HALF`` = 1, in
superpixel mode only; ignored otherwise) there is one output pixel per
block: Wout = W/2 and Hout = ⌈H/2⌉. For odd H the last block row is
completed by the mirror rule. A half-resolution pixel (x, y) stands for the
block at output position (2x, 2y), which is sensor pixel (2x + x0, 2y + y0),
and it is a pad pixel exactly when that top-left pixel is.

In the rest of this document Wout × Hout is the output size: W × H, or
W/2 × ⌈H/2⌉ at half resolution. A pixel that is not a pad pixel takes its
pad flag from nothing else, so a real pixel next to a pad pixel is real.

Stokes parameters
-----------------

s0, s1 and s2 are signed fixed point with two fraction bits (19-bit codes,
code = 4 × value, range −65,536 to 65,535.75). With calibration bypassed
(``CAL.BYPASS`` = 1) they are the ideal analysis of the Stokes imaging
pipeline paper (section "DRM", equation 10):

* s0 = I0 + I90
* s1 = I0 − I90
* s2 = I45 − I135

computed exactly on the 12.2 codes. With ``CAL.BYPASS`` = 0 each pixel
takes its own matrix from the calibration grid below.

Calibration grid
----------------

The calibration grid gives every pixel its own 3×4 analysis matrix M, so
that s0, s1 and s2 correct for the sensor's polarizer response. M is
interpolated bilinearly between knots placed on a square grid in sensor
coordinates. Each knot holds twelve signed Q2.14 coefficients, coefficient
c = 4r + i standing in row r (s0, s1, s2) and column i (I0, I45, I90, I135)
of the matrix.

``CAL`` sets up the grid of the bank that ``CAL.BANK`` selects:

.. list-table::
   :header-rows: 1

   * - Field
     - Range
     - Meaning
   * - ``KNOTS_X``, ``KNOTS_Y``
     - 2 to 33
     - knots in each direction (KX, KY)
   * - ``SPACING``
     - 32 to 256
     - distance S between knots, in sensor pixels
   * - ``BANK``
     - 0, 1
     - bank that the frame reads
   * - ``BYPASS``
     - 0, 1
     - 1 uses the ideal matrix for every pixel

Knot (kx, ky) sits at sensor position (kx·S, ky·S). A field value below its
range acts as the lowest value and one above it as the highest. You must
write every knot with kx < KX and ky < KY of the bank before a frame uses
it. Other knots are not used. Beyond the last knot column or row, a pixel
takes the values of that column or row, so the grid need not cover the
whole sensor.

Output pixel (x, y) is evaluated at sensor position (sx, sy) = (x + x0,
y + y0), and at half resolution at (2x + x0, 2y + y0), the top-left pixel
of its block. In the steps below ``⌊·⌋`` rounds towards minus infinity,
``K[c](kx, ky)`` is coefficient c of a knot, and every product is exact:

1. Reciprocal of the spacing, 2^21 / S rounded to nearest:
   ``R = ⌊(2^22 + S) / (2·S)⌋``.
2. Row of the pixel: ``cy = min(⌊sy / S⌋, KY − 1)`` and
   ``cy' = min(cy + 1, KY − 1)``. The offset is ``t = sy − cy·S`` when
   cy < KY − 1, and t = 0 otherwise. The vertical fraction is
   ``fy = ⌊(t·R + 32) / 64⌋``.
3. Knot column k interpolated to the row:
   ``V[c](k) = ⌊((K[c](k, cy') − K[c](k, cy))·fy + 2^15·K[c](k, cy) + 2^14 + 2^12) / 2^13⌋``.
4. Column of the pixel: ``cx = min(⌊sx / S⌋, KX − 1)``. The offset is
   ``j = sx − cx·S`` when cx < KX − 1, and j = 0 otherwise.
5. Slope along the line: ``D[c] = ⌊(V[c](cx + 1) − V[c](cx))·R / 2^13⌋``
   when cx < KX − 1, and D[c] = 0 otherwise.
6. Coefficient: ``M[c] = ⌊(2^8·V[c](cx) + j·D[c]) / 2^10⌋``.

The term 2^14 in step 3 is a bias of half a coefficient step, which makes
the floor of step 6 round to nearest. M[c] always lies between −32,768 and
32,767. The Stokes codes are then

``s_r = ⌊(M[4r]·code_0 + M[4r+1]·code_45 + M[4r+2]·code_90 + M[4r+3]·code_135 + 2^13) / 2^14⌋``

for r = 0, 1, 2, where code_k are the 12.2 intensity codes from the
demosaic. The sum stays below 2^31 in magnitude, so every s_r fits its
19-bit code and never saturates. Pad pixels give 0.

With ``BYPASS`` = 1 every knot reads as the ideal matrix (16,384 for +1 and
−16,384 for −1), and the steps above return exactly that matrix. Compared
with exact bilinear interpolation of the knots, M[c] is within two codes
wherever neighboring knots differ by less than 4,096 codes, and within ten
codes for any knots.

Polarization descriptors
------------------------

The degree and angle of linear polarization follow the paper's section
"Descriptor computation" (equations 4 and 5):

* DoLP = √(s1² + s2²) / s0
* AoLP = θ/2 for θ ≥ 0 and θ/2 + 180° for θ < 0, where θ = atan2(s2, s1)
  in (−180°, 180°]; so AoLP is in [0°, 180°), and atan2(0, 0) = 0.

They are computed with CORDIC and a Newton-Raphson reciprocal and encoded as
follows, where round() rounds halves up.

.. list-table::
   :header-rows: 1

   * - Plane
     - Encoding of a valid pixel
   * - DoLP16
     - min(65,535, round(DoLP × 65,536))
   * - DoLP8
     - min(255, round(DoLP × 256))
   * - AoLP16
     - round(AoLP / 180° × 65,536) mod 65,536, with 65,535 replaced by 65,534
   * - AoLP8
     - round(AoLP / 180° × 256) mod 256, with 255 replaced by 254

The all-ones code of each AoLP format (0xFFFF and 0xFF) means invalid and
is never a valid angle.

A pixel is below the floor when its s0 code is at or below ``POL_FLOOR``
(an unsigned code, compared with the signed s0 code, so every s0 ≤ 0 is below a floor of 0). It then
has DoLP 0 and AoLP invalid, and its floor flag is set. Its Stokes planes
carry their values. If DoLP exceeds 1, it is clamped to 1 (DoLP16 65,535,
DoLP8 255) and the clamp flag is set. Near DoLP = 1 the clamp flag may
differ from the exact value where ``|DoLP − 1| < 2⁻¹¹``.

Accuracy: wherever s0 is above the floor and √(s1² + s2²) is at least 16
LSBs of the Stokes codes (4.0 in value), DoLP16 is within 2⁻¹¹ (32 codes) and
AoLP16 within 0.05° (circular) of the double-precision value computed from
the block's own Stokes codes. DoLP8 and AoLP8 are within one code
(circular for AoLP8) of the double-precision value encoded as in the table.
These bounds hold at 8, 10 and 12 bits.

Output planes
-------------

The five plane slots ``PLANE0`` to ``PLANE4`` each take any format. Several
slots can take one format.

.. list-table::
   :header-rows: 1

   * - ``FMT``
     - Plane
     - Bytes a pixel
     - Content of a valid pixel
   * - 0
     - off
     - 
     - nothing is written
   * - 1
     - S0
     - 2
     - unsigned, s0 code clamped to 0 … 65,535
   * - 2
     - S1
     - 2
     - signed, s1 code clamped to −32,768 … 32,767
   * - 3
     - S2
     - 2
     - signed, s2 code clamped to −32,768 … 32,767
   * - 4
     - DoLP8
     - 1
     - as above
   * - 5
     - DoLP16
     - 2
     - as above
   * - 6
     - AoLP8
     - 1
     - as above
   * - 7
     - AoLP16
     - 2
     - as above
   * - 8
     - RGB
     - 4
     - bits 23:0 the color (blue in 7:0, green in 15:8, red in 23:16),
       bits 27:24 the flags (saturated, DoLP clamped, below floor, pad), bits 31:28 zero

Codes 9 to 15 are reserved and act as off. Multi-byte pixels are little
endian.

Line y of the frame written into ring slot k of a plane starts at byte
address A = BASE + k × PITCH + y × STRIDE. Its Wout pixels are packed with
pixel x at byte A + x × bytes. A line of L = Wout × bytes bytes takes
⌈L/32⌉ 256-bit words at A, A + 32, and so on. Every word has all strobes
set, except a line's last word, whose strobes cover the L − 32(⌈L/32⌉ − 1)
bytes from its low end. BASE, STRIDE and PITCH are multiples of 32, and
firmware must give STRIDE ≥ L and PITCH ≥ Hout × STRIDE to keep lines and
frames apart.

Frames are numbered from 1 after reset, modulo 65,536. Frame n is written
into ring slot (n − 1) mod 3, so the slot advances by one for every frame,
including frames with no plane enabled and aborted frames.

Color map
---------

The RGB plane shows the polarization in the HSV color space, as in the
Stokes imaging pipeline paper (section "Visualization application",
equation 6): AoLP gives the hue, DoLP the saturation and s0 the value. For a
valid pixel, with the pixel's own DoLP16 and AoLP16 codes:

* H = 2 × AoLP16 × 180° / 65,536, so a full turn of hue is 180° of AoLP.
* S = min(1, DoLP16 / 65,536 × GAIN / 16), with ``MAP.GAIN``.
* V = tone[i] / 255, where i = min(255, s0 code >> ``MAP.SHIFT``) for a
  positive s0 code and 0 otherwise, and tone is the bank of the tone table
  that ``MAP.TONE_BANK`` selects.

The color is the usual hexcone conversion. With C = V·S, H' = H / 60°,
``X = C·(1 − |(H' mod 2) − 1|)`` and m = V − C, the pair (R', G', B') is (C, X, 0),
(X, C, 0), (0, C, X), (0, X, C), (X, 0, C) or (C, 0, X) for H' in [0, 1),
[1, 2) and so on up to [5, 6), and each channel is round(255 × (R' + m)).

A pixel below the floor has S = 0 and shows the gray of its value. A pad
pixel is 0. The flag byte (bits 27:24) holds the saturation, clamp, floor
and pad flags of every pixel.

Each channel of a valid pixel is within 2 + ⌈GAIN / 64⌉ codes of the
double-precision result computed from the reference DoLP and AoLP of the
pixel, which covers the tolerance of the DoLP16 code. The flag byte is exact.

Write bursts
------------

* Bursts are INCR with 32-byte beats, 1 to 16 beats long. A burst never
  crosses a 4 KB address boundary and never holds words of two lines.
* The write data of a burst follows the AW transfers in order. A burst's
  first W beat is never sent before its AW transfer, and a burst's W beats
  are sent without gaps once it has started only when ``wready`` allows.
* At most 16 bursts are outstanding (AW transferred, response not yet
  received).
* In a frame that is not aborted, every byte of every line of every enabled
  plane is written exactly once. The order of bursts across planes and
  lines is free.
* Bursts carry words that have waited at most ``BURST_AGE`` cycles before
  the burst is ready, which bounds latency at any input pace.

An ``OKAY`` or ``EXOKAY`` response is success. A ``SLVERR`` or ``DECERR``
response aborts the frame the burst belongs to. An AW of that frame can
still be offered up to two cycles after the error response. The bursts
whose AW has not been offered by then are dropped, the rest of its data is discarded,
the bursts already started are completed, ``ERR.DMA_RESP``, the
``DMA_ERR`` interrupt bit and ``DMA_ERR_FRAME`` record it, and the next frame
starts normally. The error response is recorded in the second cycle after the
cycle of its transfer on ``m_axi_b``. A frame is done when all its data has
reached the DMA and every burst it issued has been answered. Then ``STATUS``
takes its number and slot, and ``FRAME_DONE`` is raised, also for an aborted
frame and for a frame with no plane enabled. A frame that waits only for its
last response is recorded as done in the fifth cycle after the cycle of that
response's transfer. These two cycles are the events of "Requests that
meet", and the registers read the new values from the cycle after them.

Configuration and frames
------------------------

The front end takes its input through a two-entry register slice, so
``s_axis_video_tready`` depends on no input of the same cycle. It handles a
beat one or more cycles after the beat's transfer on the port. The rules of
this section and of "Requests that meet" count from the cycle in which the
front end handles the beat.

Registers in the shadow set (marked S in the register table) are written
by firmware at any time, and read back the written value. Writing 1 to
``COMMIT`` marks the set pending (``STATUS.PENDING``). When the front end
accepts the start-of-frame beat of a frame while a commit is pending, that
frame takes the shadow set as it stood at the end of the previous cycle,
``STATUS.PENDING`` clears and ``COMMIT_TAKEN`` is raised. Otherwise the
frame keeps the previous frame's set. The set never changes inside a frame.

The front end starts a frame's output only when the previous frame has left
the pipeline and the DMA has a free frame entry (two frames can wait for
write responses). Until then ``s_axis_video_tready`` is low, except while
the crop drops the new frame's input before its first output beat (the
first y0 lines, and the beats of line y0 before the one that holds pixel
x0).

Every beat that enters the pipeline, from the input or padded, is admitted
only while every plane FIFO has room for all the beats that can still be in
flight. This counts the FIFOs of planes that the frame does not enable,
because they can still hold the previous frame's words. So
``s_axis_video_tready`` is also low while memory keeps the FIFOs near full. The crop appends ⌈x0/4⌉ pad beats to each kept
line. They enter the pipeline one a cycle while the next line's dropped
beats are taken, and the next line's first kept beat waits for them. When x0
is not a multiple of 4 and lines come back to back, a line therefore takes
one cycle more than its W/4 beats. A start of frame is handled no earlier
than eight cycles after the last beat of the previous frame, and after the
pad beats of that frame's last line.

Tables
------

The calibration grid, the defect list and the tone table each have two
banks. A frame uses the banks that its set selects (``CAL.BANK``,
``DPC.BANK`` and ``MAP.TONE_BANK``) from the cycle its start-of-frame beat is
accepted until it has left the color map and the statistics unit. The next
frame's start-of-frame beat and its first y0 lines are accepted while the
previous frame drains, so up to two frames can be in the pipeline.

A write through a table window goes to the table's writable bank, which is
the bank that the next frame will not use. While a commit is pending
(``STATUS.PENDING`` is 1), it is the bank that the bank field of the shadow
set does not select. Otherwise it is the bank that the frame accepted last
does not use (bank 1 after reset). ``STATUS.CAL_WR_BANK``,
``STATUS.DEFECT_WR_BANK`` and ``STATUS.TONE_WR_BANK`` show the writable bank
of each table.

The writable bank is busy while a frame in the pipeline uses it, and
``STATUS.CAL_BUSY``, ``STATUS.DEFECT_BUSY`` and ``STATUS.TONE_BUSY`` show
this for each table. A write that stores into a busy bank is dropped. It is
answered with ``SLVERR``, the bank keeps its contents and
``ERR.TABLE_BUSY`` is set. Only writes that store are checked (every defect
list and tone table write, and word 5 of a knot). Words 0 to 4 of a knot
are always staged and answered with ``OKAY``, and they stay staged after a
dropped word 5. A table write therefore never changes a bank that a frame in
the pipeline uses, or the bank that a pending commit selects.

Only your own register writes move the writable bank: a write to
``COMMIT``, and a write to a bank field of the shadow set while a commit is
pending. An accepted start of frame changes neither the writable banks nor
the busy bits, because the frame that takes a pending commit uses the bank
that was already not writable, and the frame before it keeps the bank it
used. A busy bit therefore rises only after such a write of yours, and a
table write after a read of 0, with no ``COMMIT`` or bank field written in
between, is never dropped.

Table windows are write-only and read as 0.

* Defect list: entry i at ``DEFECT_WIN + 4i``, X in bits 12:0 and Y in bits
  25:13, in sensor coordinates.
* Calibration grid: knot (kx, ky) has six words at ``CAL_WIN + 32(33 ky + kx) +
  4w``. Word w holds coefficient 2w in bits 15:0 and 2w + 1 in bits 31:16.
  Coefficient c = 4r + i is row r (s0, s1, s2) and column i (I0, I45, I90,
  I135) of the knot's matrix, in signed Q2.14. Words 0 to 4 are staged, and
  writing word 5 stores the whole knot. One staging register serves every
  knot, so word 5 stores the words 0 to 4 written last, whatever knot they
  addressed.
* Tone table: entry i at ``TONE_WIN + 4i``, in bits 7:0.

To load a table:

1. Read ``STATUS`` until the table's busy bit is 0. Its writable-bank field
   gives the bank that you load.
2. Write the whole table through its window. Write neither ``COMMIT`` nor a
   bank field of the shadow set until the load is done.
3. Read ``ERR``. If ``TABLE_BUSY`` is set, write 1 to it and start again at
   step 1.
4. Select the bank you wrote in the shadow set, and commit.

The table must be written again in full after ``ERR.TABLE_BUSY``, because
the error does not tell you which writes were dropped. A CPU that posts its
writes sees only the sticky bit, ``ERR_FIRST`` names neither the table nor
the address, and every later write to the bank is dropped as well until the
bank is free. The ``SLVERR`` reaches the CPU as an error response to its
store, which many CPUs take as an asynchronous abort. Poll the busy bit and
the writable-bank field before a load rather than rely on the response.

For example, a frame with y0 = 40 runs on grid bank 0. You load bank 1, set
``CAL.BANK`` to 1 and commit. From the commit on, the writable grid bank is
bank 0, and ``STATUS.CAL_BUSY`` reads 1 until the frame on bank 0 has left
the pipeline, whether or not the next frame, which takes bank 1, has been
accepted. Once the bit reads 0 you can load bank 0, before or after the next
frame is accepted, and that frame reads bank 1 unchanged.

A busy bit clears no later than the cycle in which ``FRAME_DONE`` of the
last frame that uses the bank is raised. When that frame is the older of two,
it drains without further input. While memory keeps pace, the bit then stays
set for about y0 + 4 lines of W/4 cycles (W and y0 of the older frame), the
time the older frame needs for its pad and flush rows. When it is the frame
accepted last (after a commit that selects the other bank), the bit stays
set until that frame's input has ended and the frame has drained. Firmware
that waits for ``FRAME_DONE`` of the last frame that uses a bank before it
writes that bank finds the bit clear.

Every table write is decided in one cycle, which fixes both its bank and its
busy check. This is the second cycle after the later of its address and data
transfers, or after the transfer of the previous write's response if that
comes later. If a start-of-frame beat is accepted in that cycle, the decision
moves to the next cycle, so the write is ordered after that frame. The
decision sees every event of the cycles before it (a ``COMMIT`` or bank field
write, a frame accepted or leaving) and none of its own cycle. The write is
answered in the cycle after its decision, so within four cycles of the later
of its address and data transfers, and no write response waits on a frame.

A register read samples its register in the cycle after its address
transfer. ``STATUS`` read in this way shows every event up to the cycle of
the address transfer and none of the sampling cycle, so a start of frame
accepted in the sampling cycle is not seen. The busy bits and writable banks
are the same before and after that event. A frame that leaves in the
sampling cycle still shows its busy bit set.

Tile statistics
---------------

The statistics unit divides the output image into 16 × 16 tiles and sums
four figures over the valid pixels of each tile. A valid pixel is neither a
pad pixel nor below the floor. With B = ⌈Wout/4⌉ beats in an output line,
tile column i holds the beats floor(i·B/16) to floor((i+1)·B/16) − 1, and
tile row j holds the lines floor(j·Hout/16) to floor((j+1)·Hout/16) − 1, so
all four pixels of a beat fall in one tile. When B or Hout is below 16, some
tiles hold no pixels and read as zero. Tile t = 16j + i.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Content
   * - 0, 1
     - ``S0_SUM``
     - sum of the S0 plane codes (s0 code clamped to 0 … 65,535), low and high word
   * - 2, 3
     - ``DOLP_SUM``
     - sum of the DoLP16 codes, low and high word
   * - 4
     - ``COUNT``
     - number of pixels whose DoLP16 code is above ``STS_THRESH``
   * - 8 to 39
     - ``HIST``
     - bin b holds the sum of (DoLP16 >> 8) over the pixels whose AoLP16 code >> 11 is b

The word of tile t is read at ``STS_WIN + 256t + 4w``. Other words read 0.
The sums cannot overflow at the largest frame (5,376 × 8,192).

The unit accumulates into one of two banks. When a frame's last beat
reaches the unit, its bank is published if no bank is published at that
time: ``STS_INFO`` then shows the frame number with ``PUBLISHED`` set, and
the window reads that bank. If a bank is still published, the new frame's
statistics are discarded and ``STATUS.STS_OVERRUN`` is set. Writing 1 to
``STS_RELEASE`` clears ``PUBLISHED``, which lets the next frame publish. A
release and a frame end in the same cycle are taken in that order, so the
frame publishes. ``STS_INFO`` and ``STATUS.STS_OVERRUN`` show the outcome
one cycle after the decision, and a window read of a newly published bank
waits until its last tile has been written. The decision cycle is the event
of ``STS_OVERRUN`` in "Requests that meet". While no bank is published,
the window reads 0. The
pipeline never waits for firmware. ``FRAME_DONE`` of a frame is raised only
after its statistics were published or discarded.

Because DoLP16 and AoLP16 carry the tolerances of their planes, the
statistics do too. ``S0_SUM`` is exact. ``DOLP_SUM`` is within 32 codes per
valid pixel of the sum of the reference codes. ``COUNT`` and ``HIST`` are
exact except for pixels whose reference DoLP16 lies within 32 codes of the
threshold or of a multiple of 256, or whose reference AoLP16 lies within 18
codes of a bin edge.

Registers
---------

Addresses are byte offsets. Reserved bits read 0 and ignore writes.
Reads of unmapped addresses return 0 and writes to them are ignored. Every
response is ``OKAY``, except ``SLVERR`` for a table write that is dropped
because its bank is busy (see "Tables"). Byte strobes are honored on every
register. A write changes only the bytes whose strobe is set, so
``COMMIT.GO``, ``STS_RELEASE`` and the W1C bits act only with the strobe of
their byte. A table window write stores its whole word whatever its
strobes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x44504C01
     - identification
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - 0 ENABLE
   * - 0x008
     - ``COMMIT``
     - WO
     - 0
     - 0 GO: write 1 to commit the shadow set
   * - 0x00C
     - ``STATUS``
     - RO, bit 2 W1C
     - 0x7001
     - 0 IDLE, 1 PENDING, 2 STS_OVERRUN, 5:4 SLOT and 31:16 FRAME of the last
       done frame (0 before the first), 8 CAL_BUSY, 9 DEFECT_BUSY, 10 TONE_BUSY,
       12 CAL_WR_BANK, 13 DEFECT_WR_BANK, 14 TONE_WR_BANK
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 FRAME_DONE, 1 GEOM_ERR, 2 DMA_ERR, 3 COMMIT_TAKEN
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x018
     - ``ERR``
     - W1C
     - 0
     - bit n for geometry code n (1 to 6), 8 DMA_RESP, 9 TABLE_BUSY
   * - 0x01C
     - ``ERR_FIRST``
     - RO
     - 0
     - 3:0 first code (8 for DMA_RESP, 9 for TABLE_BUSY), 31:16 its frame number
   * - 0x020
     - ``DMA_ERR_FRAME``
     - RO
     - 0
     - 15:0 number of the last frame aborted by an error response
   * - 0x024
     - ``FRAME_COUNT``
     - RO
     - 0
     - frames accepted since reset, modulo 2\ :sup:`32`
   * - 0x028
     - ``SAT_COUNT``
     - RO
     - 0
     - saturated pixels in the last frame to leave the pipeline
   * - 0x02C
     - ``CLAMP_COUNT``
     - RO
     - 0
     - DoLP-clamped pixels in that frame
   * - 0x030
     - ``STS_RELEASE``
     - WO
     - 0
     - 0 write 1 to release the published statistics bank
   * - 0x034
     - ``STS_INFO``
     - RO
     - 0
     - 15:0 frame number of the published bank, 16 PUBLISHED
   * - 0x038
     - ``VERSION``
     - RO
     - 0x00010002
     - 15:0 MINOR, 31:16 MAJOR (release 1.2)
   * - 0x040
     - ``GEOM_SIZE``
     - S
     - 0x00080040
     - 12:0 WIDTH, 29:16 HEIGHT
   * - 0x044
     - ``GEOM_ROI``
     - S
     - 0
     - 12:0 X0, 28:16 Y0
   * - 0x048
     - ``FORMAT``
     - S
     - 0x00000362
     - 1:0 BITS (0: 8, 1: 10, 2: 12, 3: reserved, acts as 12), 11:4 LAYOUT,
       13:12 DMS (0 bilinear, 1 edge, 2 superpixel, 3 reserved, acts as bilinear),
       16 HALF
   * - 0x04C
     - ``BLACK_0_45``
     - S
     - 0
     - 11:0 black level of 0°, 27:16 of 45°, in input codes
   * - 0x050
     - ``BLACK_90_135``
     - S
     - 0
     - 11:0 black level of 90°, 27:16 of 135°
   * - 0x054
     - ``CAL``
     - S
     - 0x81000202
     - 5:0 KNOTS_X, 13:8 KNOTS_Y, 24:16 SPACING, 28 BANK, 31 BYPASS
   * - 0x058
     - ``POL_FLOOR``
     - S
     - 0
     - 17:0 floor, in s0 codes
   * - 0x05C
     - ``DMS_RATIO``
     - S
     - 0x18
     - 7:0 edge fall-back ratio, unsigned 4.4
   * - 0x060
     - ``DPC``
     - S
     - 0
     - 0 STATIC_EN, 1 DYNAMIC_EN, 4 BANK, 28:16 COUNT
   * - 0x064
     - ``DPC_THRESH``
     - S
     - 0x0FFF0FFF
     - 11:0 HOT, 27:16 COLD, in 12-bit codes
   * - 0x068
     - ``MAP``
     - S
     - 0x00000710
     - 7:0 GAIN (unsigned 4.4), 11:8 SHIFT, 16 TONE_BANK
   * - 0x06C
     - ``STS_THRESH``
     - S
     - 0
     - 15:0 DoLP16 threshold
   * - 0x070
     - ``BURST_AGE``
     - S
     - 64
     - 7:0 cycles a word may wait before its burst is ready (0 acts as 1)
   * - 0x100 + 0x20p
     - ``PLANEp_FMT``
     - S
     - 0
     - 3:0 format
   * - 0x104 + 0x20p
     - ``PLANEp_ADDR_LO``
     - S
     - 0
     - 31:5 base address bits 31:5 (bits 4:0 read 0)
   * - 0x108 + 0x20p
     - ``PLANEp_ADDR_HI``
     - S
     - 0
     - 7:0 base address bits 39:32
   * - 0x10C + 0x20p
     - ``PLANEp_STRIDE``
     - S
     - 0
     - 23:5 line stride in bytes (bits 4:0 read 0)
   * - 0x110 + 0x20p
     - ``PLANEp_PITCH``
     - S
     - 0
     - 31:5 frame pitch in bytes (bits 4:0 read 0)
   * - 0x01000
     - ``TONE_WIN``
     - WO
     - 
     - 256 entries
   * - 0x04000
     - ``DEFECT_WIN``
     - WO
     - 
     - 4,096 entries
   * - 0x10000
     - ``CAL_WIN``
     - WO
     - 
     - 33 × 33 knots of six words
   * - 0x20000
     - ``STS_WIN``
     - RO
     - 
     - 256 tiles of 64 words

``LAYOUT`` holds the orientation codes (0: 0°, 1: 45°, 2: 90°, 3: 135°) of the
sensor's 2×2 cell: bits 5:4 for (row 0, column 0), 7:6 for (0, 1), 9:8 for
(1, 0) and 11:10 for (1, 1). The four codes must be a permutation. The reset
value is 90°, 45° / 135°, 0°. Other values are reserved: the output
geometry, writes and flags are kept, but the plane values are undefined.

``FRAME_COUNT`` counts start-of-frame beats accepted while enabled.
``ERR.TABLE_BUSY`` is set by a dropped table write and raises no interrupt,
because the write's own ``SLVERR`` response reports it. Its ``ERR_FIRST``
frame number is that of the frame accepted last.
``SAT_COUNT`` and ``CLAMP_COUNT`` count the pixels of the last frame that
left the pipeline whose saturation or clamp flag was set.

``C`` and Verilog definitions of every address and field are in
``sw/dpl_regs.h``.

Interrupts
----------

``IRQ_STATUS`` bits set on their event and clear when firmware writes 1 to
them. ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - FRAME_DONE
     - a frame is done (see write bursts) and its statistics were published or discarded
   * - GEOM_ERR
     - a geometry error code is recorded
   * - DMA_ERR
     - an error response aborted a frame
   * - COMMIT_TAKEN
     - a frame took the committed shadow set

Requests that meet
------------------

A register write other than a table write acts in the cycle after the later
of its address and data transfers, or after the transfer of the previous
write's response if that comes later. A table write is decided, and a
read samples its register, in the cycles that "Tables" states. The event
that sets ``COMMIT_TAKEN`` is the cycle in which the front end accepts the
start of frame. The last column
names the case of ``dv/tests/suite.txt`` that runs the row.

.. list-table::
   :header-rows: 1
   :widths: 30 42 28

   * - Requests in one cycle
     - Outcome
     - Case
   * - ``COMMIT`` write and the start-of-frame beat accepted
     - the frame keeps the set it would have had without the write;
       the commit stays pending for the next frame, and the writable banks
       are those that the shadow set does not select from the next cycle
     - ``meet_commit_at_sof``, ``meet_commit_at_sof_roi``
   * - shadow register write and the start-of-frame beat accepted
     - the frame does not see the write; a bank field written while a
       commit is pending does not move the writable bank, because the frame
       takes the commit
     - ``meet_bank_write_pending``
   * - bank field write (``CAL.BANK``, ``DPC.BANK``, ``MAP.TONE_BANK``) and
       a pending commit
     - the next frame takes the new value, and the writable bank follows it
       from the next cycle
     - ``meet_bank_write_pending``
   * - bank field write and no pending commit
     - the writable bank stays until you write ``COMMIT``
     - ``shadow_without_commit``
   * - table write and the start-of-frame beat accepted in its decision
       cycle
     - the write is decided in the next cycle, after the frame; the frame
       moves neither the writable bank nor its busy bit, so the outcome is
       the one without the frame
     - ``meet_table_write_at_sof``
   * - table write and a busy bank (``STATUS`` busy bit 1) in its decision
       cycle
     - the write is dropped with ``SLVERR`` and ``ERR.TABLE_BUSY`` is set
     - ``reload_busy_write_*``
   * - table write and the last frame that uses its bank leaving in its
       decision cycle
     - the write sees the bank busy and is dropped with ``SLVERR``
     - ``meet_table_write_at_leave_*``
   * - table write and a ``COMMIT`` or bank field write
     - the writes are applied one at a time in the order of their
       transfers, so the table write is decided after the writes before it
       and before those after it
     - ``load_pending_*``, ``reload_after_commit_*`` (one write at a time)
   * - ``STATUS`` read and the start-of-frame beat accepted in its sampling
       cycle
     - the read returns the value before the frame; its busy bits and
       writable banks are the same after the frame
     - ``meet_status_read_at_sof``
   * - ``STATUS`` read and a frame leaving in its sampling cycle
     - the read shows the busy bit of that frame's bank still set
     - ``meet_status_read_at_leave``
   * - W1C write to ``IRQ_STATUS``, ``ERR`` or ``STATUS.STS_OVERRUN`` and the event that sets the bit
     - the bit stays set
     - ``meet_irq_clear_at_sof``, ``meet_err_clear_at_geom_code``,
       ``meet_err_clear_at_dma_error``, ``meet_irq_clear_at_frame_done``,
       ``meet_overrun_clear_at_event``
   * - W1C write that clears the last ``ERR`` bit and a new error
     - ``ERR_FIRST`` records the new error
     - ``meet_err_clear_at_geom_code``, ``meet_err_clear_at_dma_error``
   * - read and write of one register
     - the read returns the value before the write
     - ``meet_read_write_one_register``
   * - AXI4-Lite read and write
     - independent; the block takes one read and one write at a time, and
       ``aw`` and ``w`` can come in either order
     - every case (a read and a write in the first cycle after reset),
       ``reload_busy_write_*``, ``meet_read_write_one_register``
   * - ``CTRL.ENABLE`` cleared and the start-of-frame beat accepted
     - the frame is opened with that beat's pixels and at once completed with pad pixels
     - ``meet_disable_at_sof``

Performance
-----------

With the planes s0, DoLP8 and AoLP8 and memory accepting on a random 60 %
of cycles, the block accepts input on at least 99 % of the cycles in which
``s_axis_video_tvalid`` is high, over one frame of 64 lines of 5,328 pixels,
in every demosaic mode. The barrier between frames costs the flush time
(three to four lines), so back-to-back frames need at least four lines of
vertical blanking to reach that rate.

Latency is measured with memory always ready, from the cycle an input beat
is accepted to the W beat that carries the last of its results in any
enabled plane. It is at most three line periods plus 256 cycles in bilinear
and superpixel modes, and four line periods plus 256 cycles in edge mode,
where a line period is the number of cycles between the starts of two input
lines, at a steady input pace in which every line takes the same number of
cycles.

At W = 64 a line makes three short bursts in 16 cycles, and 16 outstanding
bursts cover a 200-cycle response latency only at about 42 % of the full
input rate. No throughput target applies there.
