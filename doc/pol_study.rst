Polarization descriptor fixed-point study
========================================

Each lane of ``dpl_pol`` folds (s1, s2) into the first quadrant and shifts
both components left by a common amount, so the larger one has its top bit
at bit 15 of a 16-bit word. A vectoring CORDIC then turns the vector onto
the x axis, one iteration a stage, and gives the angle in turns and the
magnitude times the CORDIC gain. The angle is unfolded to the full circle
and rounded to AoLP16. The magnitude is rounded to 16 bits and multiplied
by the inverse gain. In parallel, s0 is normalized to a Q1.15 mantissa
whose reciprocal comes from a seed table and one Newton-Raphson iteration.
The product of the magnitude and the reciprocal is shifted right by the
difference of the two normalizing shifts, which leaves DoLP with 17
fraction bits, and is then rounded and clamped. The lane has no divider.
Its latency is 23 cycles, of which 15 are CORDIC iterations.

The choice of CORDIC follows the Stokes imaging pipeline paper (section
"Stokes parameters"), and the way the widths were chosen follows its
fixed-point study. ``scripts/pol_study.py`` models every register of the
lane bit for bit, sweeps it over the whole input range, and compares the
DoLP16 and AoLP16 codes with double precision applied to the same Stokes
codes. It also records the largest value that each register takes, and
fails if any of them would overflow its RTL width.

Chosen widths
-------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Chosen
     - Reason
   * - Normalized vector
     - 16 bits, 3 guard bits
     - 16 bits keep the angle quantization below 2⁻¹⁵ rad. With 0 or 1
       guard bits the truncation in the shifts raises the DoLP16 error to
       12.7 or 8.7 codes.
   * - CORDIC iterations
     - 15
     - The residual angle, atan(2⁻¹⁴), is less than one AoLP16 code, so
       AoLP16 stays within about one code of the rounded value. 14 and 12
       iterations give 0.0056° and 0.016°.
   * - CORDIC x and y
     - 22 bits signed
     - The largest value reached is 1,220,982, below 2²¹.
   * - Angle
     - 20 bits of a turn
     - Modulo one turn, so the unfold needs no range check. The 15 rounded
       table entries add less than half an AoLP16 code. 17 and 18 bits give
       0.0060° and 0.0045°.
   * - Magnitude
     - 16 bits, x rounded at bit 5
     - The largest value is 38,156.
   * - Inverse gain
     - 39,797 / 65,536
     - 1 / 1.646760, the gain of 15 iterations. The gained magnitude is
       rounded to 16 bits (largest 46,341).
   * - s0 mantissa
     - Q1.15, rounded
     - Saturates at 0xFFFF when rounding would reach 2.0.
   * - Reciprocal seed
     - 128 entries of 16 bits
     - Indexed by the 7 bits below the leading one, each entry holds 1/m at
       the middle of its interval. 64 and 32 entries give 9.3 and 19.7
       codes.
   * - Newton-Raphson
     - 1 iteration
     - The seed error is below 2⁻⁸, so one iteration reaches the 16-bit
       width of the reciprocal. A second one gains nothing (7.2 codes
       either way). A 1,024-entry table without iterations misses the
       target (35.7 codes).
   * - Newton-Raphson error
     - 16 bits signed
     - 2³¹ − m·r₀ is below 2²³ in magnitude for every mantissa, which the
       script checks exhaustively, so bits 23 to 8 of the product carry it.
   * - DoLP alignment
     - 20 bits, 17 fraction bits
     - A DoLP of 2 or more is found from the two shifts alone and clamps.

Every multiply is at most 16 by 16 bits and has its own stage, and the
rounding constants are added inside the multiplies.

Results
-------

The figures below came from running the command in the next section with
its default seed. Only points inside the specification's accuracy bounds
count (s0 above a floor of 0 and √(s1² + s2²) at least 16 codes). The DoLP16
error is in codes of 2⁻¹⁶ against min(DoLP × 65,536, 65,535). The AoLP16
error is circular, in degrees.

.. list-table::
   :header-rows: 1

   * - Set
     - Points
     - Worst DoLP16 (codes)
     - Worst AoLP16 (°)
   * - Malus, 8-bit
     - 1,258,968
     - 4.80
     - 0.0034
   * - Malus, 10-bit
     - 1,360,288
     - 5.00
     - 0.0036
   * - Malus, 12-bit
     - 1,341,247
     - 4.88
     - 0.0036
   * - Full range
     - 282,384
     - 5.43
     - 0.0036
   * - Small vectors
     - 11,256
     - 3.34
     - 0.0028
   * - Every s0 mantissa
     - 131,072
     - 7.23
     - 0.0029
   * - Range ends
     - 240
     - 1.00
     - 0.0001

The worst errors are 7.23 DoLP16 codes against a target of 32, and 0.0036°
against a target of 0.05°. The Malus sets take the four intensities from
Malus's law at 48 levels up to full scale, DoLP from 0 to 1 and AoLP in
steps of 0.25°, quantize them at 8, 10 or 12 bits, and form the ideal
Stokes codes. The full-range set draws s0 over the whole positive code
range with DoLP up to 1.1 and any angle. The small-vector set holds every
vector with components up to 24 codes. The mantissa set takes every s0
from 2¹⁷ to 2¹⁸ − 1 at DoLP 0.999, and the range ends combine the extreme
19-bit codes.

The variants that the reasons above quote change one quantity of the
model at a time. They were not built in RTL.

Running the study
-----------------

Run the sweep from the repository root. It takes about ten seconds, and
``--variants`` adds about two minutes. It exits with 1 if a target is
missed, a register would overflow, or a constant written in the RTL (the
iteration count, the widths, the inverse gain, the angle table or the seed
table) differs from the model's.

.. code-block:: sh

   python3 scripts/pol_study.py
   python3 scripts/pol_study.py --variants

``--rom`` writes the seed table ``rtl/dpl_pol_recip_rom.v``, which is
generated and must not be edited by hand. ``--vectors FILE --count N
--seed S`` writes N test vectors with the model's outputs, one pixel a
line (s0, s1, s2, floor, pad, DoLP16, AoLP16, clamp and floor flags). The
vectors hold the directed cases (zero vector, axis angles, the 180° wrap,
s0 at and around the floor, DoLP just below and above 1, pad pixels and
the extreme codes), samples of every sweep set and random codes. The RTL
was run on one million of them (seed 11) and matched the model on every
lane, with the same worst errors as the sweep.
