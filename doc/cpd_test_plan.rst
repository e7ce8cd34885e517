Color-polarization demosaic test plan
=====================================

Scenes and independent checks
-----------------------------

The harness takes its input frames from ``dv/cpd/tb/cpd_scene.cpp``. A
scene is built for one frame size, bit width, channel map (``MAP0`` and
``MAP1``) and pair of black-level registers, and it renders the raw 16-bit
codes of any frame number from its seed. The black level of each quadrant
is added to the light, as a sensor's pedestal, so the front end's
subtraction returns the light itself.

.. list-table::
   :header-rows: 1

   * - Kind
     - Content
     - Truth
   * - ``malus``
     - rectangular regions, each with its own intensity, DoLP and AoLP per
       color, including unpolarized and fully polarized regions at exact
       angles
     - yes
   * - ``uniform``
     - one region over the frame, drawn from the seed or given per color
     - yes
   * - ``edges``
     - a vertical, a horizontal and a diagonal step between regions
     - yes
   * - ``random``
     - codes drawn uniformly over the whole 16-bit lane, new on every frame
     - no
   * - ``ramp``
     - unpolarized light rising across the frame past full scale
     - no

A pixel of quadrant angle θ and color k reads the quadrant's black level
plus I_k/2·(1 + DoLP_k·cos(2(θ − AoLP_k))), rounded to the nearest code.
Gr and Gb take the same green light. You can add Gaussian noise of a given
sigma in input codes, drawn anew for every frame, and saturating patches of
6×6 pixels whose codes run from full scale to 0xFFFF.

Truth in uniform regions
~~~~~~~~~~~~~~~~~~~~~~~~

An output pixel is checked against the true Stokes values when its whole
support lies in one region and holds no saturated code and no code below
its black level. The support is the 7×7 neighbourhood in bilinear mode and
the 4×4 block in superpixel mode, both after the border rule. The expected
codes of color k are four times its white-balance gain g (``WB0`` and
``WB1`` over 2^15) times s0 = I_k, s1 = I_k·DoLP_k·cos(2·AoLP_k) and
s2 = I_k·DoLP_k·sin(2·AoLP_k), with I_k scaled to 12-bit codes. Because
every sample of a channel is equal in such a region, interpolation adds no
error, and the error of every component is bounded by input quantization:

.. list-table::
   :header-rows: 1

   * - Source
     - Error of a component, in output codes
   * - rounding of each raw code to an integer
     - 1/2 input code per angle, two angles per component
   * - shift of RAW8 and RAW10 to 12 bits (m = 16, 4 or 1)
     - multiplies the above by m
   * - scaling to the output code
     - multiplies the above by 4g
   * - rounding of the output code
     - 1/2
   * - total, without noise
     - 4·g·m + 1/2 (4.5 codes for RAW12 at unit gain)

With noise of sigma σ, the bound is widened by six standard deviations of
the component, which is at most √2·σ·m·4g, since no sample weighs more than
one and the samples are independent. A false failure then has a chance of
about 2·10^-9 per component. The check reports the number of pixels
checked, the worst error, the bound and the first failure, and it names
every region in which no pixel could be checked, with the reason (saturated
codes, codes below the black level, or a region too small for the
support). A frame in which nothing was checked, a map that is not a
permutation, and the ``random`` and ``ramp`` scenes never count as a pass.

Independent recomputation
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/cpd/model/check_cpd.py`` recomputes the block with NumPy and
scipy.ndimage and compares it with the reference model's dump program. The
conditioned frame is extended by three pixels on every side with the
border rule, each channel's samples are placed on a plane of their own,
and the plane is correlated with the separable 7×7 kernel whose weights
per axis are 1, 2, 3, 4, 3, 2, 1. The flags are a 7×7 maximum filter over the same
extended planes. Superpixel output is read from the 4×4 blocks, and the
per-color Stokes values, white balance and rounding follow. Before it uses
the model, the script checks its own arithmetic on hand-worked frames (a
uniform frame, a fully polarized RAW8 frame, full-scale gain with one
saturated pixel, an impulse) and against the specification's bilinear
formula evaluated pixel by pixel.

Each configuration runs in both modes on frames of 64 to 96 by 8 to 13
pixels, with the reset map, three fixed Bayer orders and phases, and
random permutations of the sixteen codes. It draws 8, 10, 12 and the
reserved bit code, random black levels with some at full scale, and gains
that include 0 and 0xFFFF. The raw frames carry smooth polarized light on
the black level with saturated, above-full-scale, zero and random codes.
Every component and flag must agree exactly. You run it as::

   python3 dv/cpd/model/check_cpd.py --dump <model dump program> --seed 1

It prints a line per few cases and closes with ``N passed, M failed``. It
fails on any mismatch, on a self-test failure, and when the dump program
is missing or does not run.
