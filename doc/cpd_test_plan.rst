Color-polarization demosaic test plan
=====================================

The block is verified at the top level against its transaction-level
reference model (``dv/cpd/model``), which was written from the
specification alone. Every case of ``dv/cpd/tests/suite.txt`` compares
every output beat (components, flags, ``tkeep``, ``tuser`` and ``tlast``)
with the model bit for bit, counts Wout × Hout pixels per frame from the
stream's own markers, checks FRAME_DONE and ``irq`` against the frame's last
beat, and reads ``ERR``, ``ERR_FIRST``, ``STATUS`` and ``FRAME_COUNT``
against the model. Bound checkers on every unit and on the top run in every
case. ``make cpd-test`` runs the suite, a fixed draw of 48 random
configurations, the model's self-test and NumPy check, and the unit
testbenches of the window and of interpolation with Stokes.

Cases
-----

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
   * - both modes, the four Bayer orders with two polarizer layouts each
     - ``order_*``
   * - the sixteen readout phases of the map
     - ``phase_*``
   * - a random permutation, and a map that is not one (geometry and flags only)
     - ``map_random_*``, ``map_repeat``
   * - W = 64, 68, 72, 5,324, 5,328 and 5,376, H = 8 to 11, 4,099 and 8,192, and
       GEOM values that clamp
     - ``size_*``
   * - odd beat counts with lines and frames back to back
     - ``odd_beats_*``
   * - gains just below 2.0 on full-scale unsaturated pixels, saturated pixels
       beside black-level clamps, the reserved bits code
     - ``gain_*``, ``saturated_*``, ``bits_reserved``
   * - random input gaps, long output stalls and slow output
     - ``pace_random_gaps``, ``out_*``
   * - each of the six geometry faults, followed by clean frames, also a
       middle line of exactly W/4 beats without ``tlast`` (codes 3 and 4)
     - ``fault_*``
   * - a last line of exactly W/4 beats without ``tlast``, then a blanking
       in which the block goes idle, then clean frames (code 3 alone)
     - ``idle_last_line_noeol_16``
   * - an early start of frame with a pending COMMIT that changes H and the mode
     - ``early_commit``, ``early_commit_super``
   * - COMMIT during the last line changing gain, map and mode under slow output
     - ``commit_last_line*``
   * - disable and enable in mid-frame, with the input register slice empty
     - ``disable_mid*``, ``enable_mid``
   * - disable in mid-frame with the input register slice full and the output
       stalled, then enable two lines later while the slice passes beats
     - ``meet_enable_slice_full``
   * - ``COMMIT``, a ``FORMAT`` write with a commit pending, and a disable or
       an enable, each acting from three cycles before to three after the
       cycle in which the front end handles a start of frame
     - ``meet_commit_at_sof``, ``meet_shadow_write_at_sof``,
       ``meet_enable_at_sof``
   * - W1C of ``FRAME_DONE`` around the frame's last output beat, of
       ``COMMIT_TAKEN`` around the start of frame that takes the commit, and
       of ``ERR.EXTRA_LINES`` and ``GEOM_ERR`` around the dropped beat that
       records the code again, with ``ERR_FIRST``
     - ``meet_irq_clear_at_event``, ``meet_err_clear_at_event``
   * - a read and a write of one register, the write acting from two cycles
       before to two after the read's sampling cycle
     - ``meet_read_write_one_register``
   * - reset in mid-traffic and in the flush, each followed by a register
       access and a stream beat in the first cycle after reset
     - ``reset_mid*``, ``reset_flush*``
   * - throughput and latency targets of the specification
     - ``perf_*``, ``latency_*``, ``req_malus_5328``

Requests in one cycle
~~~~~~~~~~~~~~~~~~~~~

The ``meet_*`` cases (harness option ``--meet``) place one request in a
chosen cycle against a frame event. Before each experiment the harness
holds the source at the event, lets the pipeline drain, then releases the
source and offers the write so that it acts at an offset from three cycles
before to three after the event, one offset a frame. The events are the
cycle in which the front end handles a start of frame or a dropped beat,
and the cycle in which the frame's last output beat is taken. A probe bound
into ``dpl_cpd_tb`` beside the cover module reports the cycles in which the
front end handles each beat, in which a register write acts and in which
the interrupt and error events reach the register unit. In these cases the
harness passes every beat to the model in the cycle in which the front end
handles it, and each placed write in its own cycle, so the model gives the
outcome of every offset. The harness also checks the rule of each row
directly (``STATUS.PENDING``, ``IRQ_STATUS``, ``ERR``, ``ERR_FIRST``,
``FRAME_COUNT`` and the read data), and a case fails unless the offsets −1,
0 and +1 each occur. ``meet_enable_slice_full`` places no offsets, and it
fails unless an enable acts while the front end drops a beat from the
slice. The probe outputs stay undriven in a netlist build, which runs no
such case.

``FRAME_COUNT`` does not wrap in any case. The smallest frame (64×8) takes
about 143 cycles, so 65,536 frames take about 9.4 million cycles, and the
simulator runs the block at about 12,000 cycles a second. One such case
would take about 13 minutes, beyond the suite's 300 s a case.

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

Cover points
------------

``make cpd-coverage`` builds the harness with Verilator line and user
coverage in ``build/cpd/coverage/``, runs ``dv/cpd/tests/suite.txt`` with
one coverage file for each case, merges the files and runs
``dv/coverage/report.py`` on them. The report counts the ``dpl_cpd_*``
files of ``rtl/dpl_cpd.f`` and the shared primitives that they
instantiate (``dpl_skid``, ``dpl_fifo``, ``dpl_sram_sp`` and, inside the
FIFO, ``dpl_sram_1r1w``). It fails when their line or branch coverage is
below 90 %, when a cover point below is missed, when a suite case fails
outside the known issues, or when a file it needs can't be read. Lines left
out are listed with their reasons in ``dv/cpd/coverage/exclusions.txt``,
and an entry that no longer matches a measured line fails the report.

The report also compares the count of ``c_frame_done`` in each case's
coverage file with the number of frames that the case's log reports as
done, and fails on any difference. Counters read after the model has been
freed hold stale values that look like hits, and this comparison is what
catches them.

The cover points are ``cover property`` statements in
``dv/cpd/checkers/dpl_cpd_cover.sv``, bound to ``dpl_cpd_top``. They see its
ports and the wires between its units, and a few signals inside the
register unit and the geometry checker (the commit decode, the write's
address, strobe and low data byte, the pending flag, the input register
slice, and the checker's state, row, barrier and the codes it records in
the cycle).
Settings are sampled on the front end's first beat of a frame, once the
frame has loaded its set. The output side takes each frame's mode and
height from a queue filled at the start of frame, because a small
superpixel frame can sit whole in the output FIFO while the next frame has
already loaded its own set. Each point must be hit at least once, and the
suite case named is one that reaches it.

.. list-table::
   :header-rows: 1
   :widths: 26 6 46 22

   * - Name
     - Count
     - Meaning
     - Suite case
   * - ``c_mode_bilinear``
     - 1
     - a bilinear frame
     - ``req_malus_5328``
   * - ``c_mode_super``
     - 1
     - a superpixel frame
     - ``perf_super_ready``
   * - ``c_bits_8``
     - 1
     - a frame of RAW8 input
     - ``order_grbg_b``
   * - ``c_bits_10``
     - 1
     - a frame of RAW10 input
     - ``order_grbg_a``
   * - ``c_bits_12``
     - 1
     - a frame of RAW12 input
     - ``req_malus_5328``
   * - ``c_bits_reserved``
     - 1
     - a frame with the reserved ``FORMAT.BITS`` code, which acts as 12
     - ``bits_reserved``
   * - ``c_size_min``
     - 1
     - a frame of 64×8 pixels
     - ``size_w64_h8_super``
   * - ``c_width_max``
     - 1
     - a frame 5,376 pixels wide
     - ``size_w5376_h8``
   * - ``c_height_max``
     - 1
     - a frame 8,192 lines high
     - ``size_h8192``
   * - ``c_super_rows_past_h``
     - 1
     - a superpixel frame whose height is not a multiple of 4, so its last
       blocks take rows past H by the border rule
     - ``size_w68_h11_super``
   * - ``c_geom_short_line``
     - 1
     - geometry code 1 (``SHORT_LINE``) recorded
     - ``fault_short``
   * - ``c_geom_long_line``
     - 1
     - geometry code 2 (``LONG_LINE``) recorded
     - ``fault_long``
   * - ``c_geom_missing_eol``
     - 1
     - geometry code 3 (``MISSING_EOL``) recorded
     - ``fault_noeol``
   * - ``c_geom_early_sof``
     - 1
     - geometry code 4 (``EARLY_SOF``) recorded
     - ``fault_early``
   * - ``c_geom_extra_lines``
     - 1
     - geometry code 5 (``EXTRA_LINES``) recorded
     - ``fault_extra``
   * - ``c_geom_no_sof``
     - 1
     - geometry code 6 (``NO_SOF``) recorded
     - ``fault_nosof``
   * - ``c_early_sof_pending``
     - 1
     - an early start of frame recorded while a commit is pending
     - ``early_commit``
   * - ``c_commit_taken``
     - 1
     - a frame takes the committed shadow set
     - ``commit_last_line``
   * - ``c_commit_last_line``
     - 1
     - ``COMMIT`` written while the front end handles the last line of a frame
     - ``commit_last_line``
   * - ``c_disable_mid_frame``
     - 1
     - ``CTRL.ENABLE`` cleared while a frame is open in the front end
     - ``disable_mid``
   * - ``c_enable_mid_stream``
     - 1
     - a beat other than a start of frame dropped after ``CTRL.ENABLE`` is set
     - ``enable_mid``
   * - ``c_barrier_hold``
     - 1
     - a start-of-frame beat held in the input register slice by the frame
       barrier
     - ``odd_beats_bilinear``
   * - ``c_commit_at_sof``
     - 1
     - ``COMMIT`` acts in the cycle in which the front end handles a start of
       frame
     - ``meet_commit_at_sof``
   * - ``c_shadow_write_at_sof``
     - 1
     - a shadow register write acts, with a commit pending, in the cycle in
       which the front end handles a start of frame
     - ``meet_shadow_write_at_sof``
   * - ``c_disable_at_sof``
     - 1
     - ``CTRL.ENABLE`` cleared in the cycle in which the front end handles a
       start of frame
     - ``meet_enable_at_sof``
   * - ``c_enable_at_sof``
     - 1
     - ``CTRL.ENABLE`` set in the cycle in which the front end handles a
       start of frame
     - ``meet_enable_at_sof``
   * - ``c_irq_clear_at_event``
     - 1
     - a W1C write to ``IRQ_STATUS`` acts in the cycle of an event that sets
       one of the bits it clears
     - ``meet_irq_clear_at_event``
   * - ``c_err_clear_at_event``
     - 1
     - a W1C write to ``ERR`` acts in the cycle in which the front end
       handles a beat that records a code whose bit it clears
     - ``meet_err_clear_at_event``
   * - ``c_err_first_after_clear``
     - 1
     - a W1C write clears the last ``ERR`` bits in the cycle in which the
       front end handles a beat that records a new code
     - ``meet_err_clear_at_event``
   * - ``c_read_write_one_register``
     - 1
     - a write acts on the register that a read samples in the same cycle
     - ``meet_read_write_one_register``
   * - ``c_disable_slice_full``
     - 1
     - ``CTRL.ENABLE`` cleared with a frame open and the input register slice
       full
     - ``meet_enable_slice_full``
   * - ``c_enable_slice_busy``
     - 1
     - ``CTRL.ENABLE`` set while the front end drops a beat from the input
       register slice
     - ``meet_enable_slice_full``
   * - ``c_odd_lines_back_to_back``
     - 1
     - a line of an odd number of beats followed in the next cycle by an input
       beat
     - ``odd_beats_bilinear``
   * - ``c_input_stall``
     - 1
     - ``s_axis_video_tvalid`` high with ``s_axis_video_tready`` low
     - ``perf_bilinear_ready60``
   * - ``c_space_ok_threshold``
     - 1
     - the output FIFO reaches the admission threshold, so ``space_ok`` falls
     - ``out_long_stalls``
   * - ``c_out_stall_last_line``
     - 1
     - ``m_axis_stokes_tvalid`` high with ``_tready`` low on the last output
       line of a frame
     - ``req_malus_5328``
   * - ``c_super_last_beat_1``
     - 1
     - a superpixel line ending on a beat of one pixel (W/4 mod 4 = 1)
     - ``size_w68_h11_super``
   * - ``c_super_last_beat_2``
     - 1
     - a superpixel line ending on a beat of two pixels (W/4 mod 4 = 2)
     - none yet (W = 72 in superpixel mode reaches it)
   * - ``c_super_last_beat_3``
     - 1
     - a superpixel line ending on a beat of three pixels (W/4 mod 4 = 3)
     - ``odd_beats_super``
   * - ``c_super_last_beat_4``
     - 1
     - a superpixel line ending on a full beat
     - ``perf_super_ready``
   * - ``c_out_saturated``
     - 1
     - an output pixel with its saturated flag
     - ``saturated_patches``
   * - ``c_out_black_clamped``
     - 1
     - an output pixel with its black-clamped flag
     - ``saturated_black``
   * - ``c_out_saturated_and_clamped``
     - 1
     - an output pixel with both flags
     - ``saturated_black``
   * - ``c_reset_mid_frame``
     - 1
     - ``aresetn`` low while a frame is open in the front end or a beat waits
       in the pipeline or the output FIFO
     - ``reset_mid``
   * - ``c_frame_done``
     - 1
     - the last beat of a frame taken at the output
     - every case
   * - ``c_irq``
     - 1
     - ``irq`` rises
     - every case
