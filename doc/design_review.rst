Design review
=============

The architecture was reviewed before any design work by reviewers who had
no part in it and got only the requirements and the plan. A second review
of the plan followed. Each reviewer worked concrete cases through the plan
and reported only faults that a case could show. The table keeps each
fault, its severity, the fix that went into the architecture and the test
that covers it. Test names are cases of ``dv/tests/suite.txt``, run by
``make test``. 

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64 × 8 frames back to back with 200 to 500 cycles of response
       latency overflow a frame queue that is filled by the DMA, and a frame
       with no plane never raises FRAME_DONE
     - serious
     - a frame entry is taken when the front end starts the frame, the
       barrier waits for a free entry, and every burst carries its frame tag
     - ``back_to_back``, ``back_to_back_no_planes``
   * - the statistics bank swaps under firmware that is still reading it,
       even before FRAME_DONE of the frame
     - serious
     - a bank is published only after firmware released the previous one,
       otherwise the frame's statistics are discarded with
       ``STS_OVERRUN``, and FRAME_DONE waits for the decision
     - ``stats_slow_reader``
   * - a reset of the block alone in the middle of a burst leaves the
       interconnect expecting the rest of the burst
     - serious
     - ``aresetn`` resets all three interfaces, firmware stops with
       ``CTRL.ENABLE`` and ``STATUS.IDLE``, and the block comes out of reset
       disabled with every plane off
     - ``reset_mid``, ``reset_mid_busy``, ``reset_mid_super``, ``disable_mid``
   * - the latency budget left out burst arbitration, a 75 % input pace and
       half resolution
     - serious
     - oldest-first arbitration and a ``BURST_AGE`` limit on how long a word
       waits for its burst
     - ``latency_*`` at full and 75 % pace, full and half resolution
   * - zero padding after an ROI shift entered the results of real pixels
       beside it
     - serious
     - the window units mirror at the last real column and row, and pad
       pixels leave invalid
     - ``uniform_*`` with odd and even ROI origins, ``roi_layout_*``
   * - half-resolution calibration was evaluated at the wrong sensor
       position
     - serious
     - a half-resolution pixel is evaluated at its block's top-left sensor
       pixel
     - ``cal_grid_half``, ``cal_spacing_192``
   * - lines with an odd number of beats overran the single-port line
       buffers
     - serious
     - the last odd beat of a line is kept in flops
     - ``odd_beats_68_*``, ``odd_beats_5324*``
   * - the accuracy targets cannot hold on the 8-bit formats
     - minor
     - the targets apply to the 16-bit formats, and the 8-bit formats are
       checked within one code
     - every case with DoLP8 or AoLP8
   * - the AoLP invalid code was also a valid angle
     - minor
     - the all-ones code is reserved and valid angles saturate below it
     - ``aolp_invalid``, ``floor_black``
   * - the ring slots moved when the output height changed
     - minor
     - a per-plane pitch register places the ring buffers
     - ``half_change``
   * - raw codes above full scale wrapped
     - minor
     - codes at or above full scale clamp and are marked saturated
     - ``over_full_scale_10``, ``over_full_scale_8``
   * - the frame barrier costs acceptance on back-to-back frames
     - minor
     - the throughput target is measured over one frame, or frames with at
       least four lines of vertical blanking
     - ``throughput_frames``
   * - 16 outstanding bursts do not cover a 200-cycle response at W = 64
     - minor
     - none in the design; the specification states the limit
     - not a test; stated in ``doc/interface.rst``
   * - the grid spacing was limited to powers of two
     - minor
     - any integer spacing, with fractions from a constant reciprocal table
     - ``cal_spacing_100``, ``cal_grid_half`` (spacing 50), ``cal_roi_moves``
       (spacing 60)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - a large ROI origin (y0 = 2,304 at H = 4,608) makes the crop emit
       thousands of pad lines after each frame, and the barrier then holds
       the next frame off long enough to lose sensor data at 65 frames/s
     - serious
     - the barrier and the load of the active set move to the frame's first
       kept line, so the next frame's first y0 lines are accepted and
       dropped while the pad lines drain
     - ``large_roi_back_to_back``
   * - ``STATUS.IDLE`` never sets when the source stops in the middle of a
       frame and firmware clears ``CTRL.ENABLE``
     - serious
     - clearing ``CTRL.ENABLE`` completes the open frame at once with pad
       pixels
     - ``disable_mid``
   * - the first calibration cell of a frame is found with the previous
       frame's geometry
     - serious
     - the search starts when the frame's active set is loaded
     - ``cal_roi_moves``, ``cal_roi_far``, ``cal_roi_far_rows``
   * - the half-resolution output height was undefined for an odd H
     - serious
     - Hout = ⌈H/2⌉, the last block row completed by the mirror rule, in
       every unit and the model
     - ``half_change``, ``stats_half_odd``, ``random_mix_*`` at odd H
   * - five planes at half resolution wait behind each other for longer
       than the latency allowance
     - serious
     - ``BURST_AGE`` resets to 64 cycles, so bursts close early enough for
       five planes to drain within the allowance
     - ``latency_five_planes_half``

Found in design
---------------

Work on the units found one more fault in the plan. It was worked through
the same way and fixed before the unit landed.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - statistics memories banked by tile column modulo 4 let a read and a
       write-back two or three beats behind it meet on one single-port
       memory at half resolution with fewer than 16 beats a line (for
       example W = 96, where tile columns step by one or two beats)
     - serious
     - the tile memories are banked by pairs of tile columns modulo 4
       (column bits 2 and 1), with both statistics banks in each of the
       four memories, and an assertion and the forwarding proof check
       that a read and a write never meet on one memory
     - ``sts-unit`` half-resolution cases, ``stats_half_odd``,
       ``make formal``

Release 1.0 changes
-------------------

A code review of the landed block and random runs of its testbench found
the first four faults below. Their fixes changed how pad beats are admitted,
how the defect list is walked and how table writes pick a bank, so the
changed rules of the specification were then given to a reviewer who had
no part in them, with the requirements. That review worked the cases of the
first four rows again and found the last three.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - W = 3,548 with ROI x0 = 1,590 and memory accepting 10 % of cycles:
       the crop emits each line's pad tail of x0/4 beats back to back with
       no space check, and a plane's word FIFO overflows
     - serious
     - the geometry checker sends each kept row from the beat that holds
       pixel x0 and follows it with the pad tail, every beat admitted under
       the space signal, while the next row's dropped beats are taken
     - ``flow_fifo_*``, ``flow_x0_sweep_*``, ``flow_pad_*``
   * - W = 5,328 with ROI (1, 40) and one sorted list for the sensor: the
       entries above row 40 are walked at four a beat from row 40's first
       beat, so the defects in that row's first beats are missed
     - serious
     - the list is walked over every sensor row, the dropped rows included,
       with the list settings that the frame takes at its start of frame
     - ``dpc_roi_row_start_4096``, ``large_roi_back_to_back_defects``
   * - the statistics tile memories were eight banks of 64 words, so each
       macro was half used
     - minor
     - four banks of 128 words by pairs of tile columns (see above)
     - ``sts-unit`` ``half_narrow``, ``make formal``
   * - a grid written after ``COMMIT_TAKEN`` of a frame with y0 > 0 went to
       the bank that the active set did not use, which was the bank the new
       frame was about to use, so its calibration was corrupted
     - serious
     - a table write goes to the bank that the newest frame does not use,
       and waits while the older frame in the pipeline still uses it
     - ``reload_after_commit_*``, ``cal_bank_swap_one_row``
   * - W = 64 and a sorted list that starts with entries at X ≥ W in row 0:
       they are taken at the start of row 1 and push the walk past the
       entry of pixel (0, 1), which the specification said was always
       corrected
     - minor
     - the specification limits the rule to entries inside W×H and tells
       you to leave the others out
     - specification text
   * - a frame that enables fewer planes than the frame still draining: the
       space rule named only the enabled FIFOs, and read with the new
       frame's set it would let the older frame's pad rows overflow a FIFO
     - minor
     - the space signal already counts every FIFO; the specification now
       says so
     - the FIFO overflow assertion in every case; no case yet changes the
       planes while an older frame drains under slow memory
   * - pairs of tile columns are safe only because a segment is written back
       when the next segment's first beat reaches the add stage; a fixed
       write-back delay after a segment's last beat would let the next
       column's read meet it
     - minor
     - none in the design; the reason is stated at the memories in the RTL
       so that a retiming keeps it
     - ``make formal`` (statistics forwarding proof, any input gaps)

Release 1.1 changes
-------------------

A reading of the released block found the first three faults below. The
fix of the first changes the register interface, and a reviewer who had no
part in it found the last three in that fix.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - a grid write after ``COMMIT_TAKEN`` of a 5,376-pixel frame with a
       large y0 holds its write response until the older frame has left,
       up to about 20 ms, so an interconnect that times a slave out fires
       first and every other access of the CPU stalls meanwhile
     - serious
     - ``STATUS`` shows per table whether its writable bank is busy, and a
       write to a busy bank is answered within four cycles with
       ``SLVERR``, dropped and recorded in ``ERR.TABLE_BUSY``
     - ``reload_busy_write_*``, ``reload_after_commit_*``,
       ``cal_bank_swap_one_row``
   * - the proof of mutant row 28 instantiated the statistics accumulator
       with a bank width of 3, while the unit ships with 2, so the shipped
       accumulator was never proved equal to its mutant
     - minor
     - the miter takes the shipped sizes, and ``make formal-mutant-28``
       checks them against ``rtl/dpl_sts.v`` before it proves
     - ``make formal-mutant-28``
   * - a change of one cycle in the latency of calibration, polarization or
       the color map moves the reset of ``reset_frame_drain`` out of the two
       cycles in which it kills mutant row 12, and the case then kills
       nothing
     - minor
     - the case measures the drain of a clean first frame, from its last
       input beat to its last write, and resets once in every later frame,
       two cycles further into the drain each time, until the drain is
       covered
     - ``reset_frame_drain``, ``make mutants`` (row 12)
   * - frame N runs on grid bank 0, and firmware loads bank 1, sets
       ``CAL.BANK`` to 1, commits and starts the next grid load before frame
       N + 1 is accepted. The writable bank still followed frame N, so the
       first knots went into bank 1 with ``OKAY`` and frame N + 1 read a mix
       of two grids, the knots after its start of frame were dropped, and
       sent again they went to bank 0. ``STATUS`` showed no writable bank.
     - serious
     - the writable bank is the one that the shadow selection does not use
       while a commit is pending, and the one that the newest frame does not
       use otherwise. A bank is busy while any frame in the pipeline uses
       it, and ``STATUS`` shows each table's writable bank.
     - ``load_pending_cal``, ``load_pending_tone``,
       ``load_pending_defect``, ``shadow_without_commit``, and the register
       checker's writable-bank assertions in every case
   * - after a write dropped in mid-load, a CPU that posts its writes sees
       only the sticky ``ERR.TABLE_BUSY``, ``ERR_FIRST`` names no table or
       address, every later write to the busy bank is dropped too, and many
       CPUs take the ``SLVERR`` as an asynchronous abort, so firmware cannot
       send the dropped write again
     - minor
     - the specification asks for the whole table again after
       ``ERR.TABLE_BUSY``, says why, and has firmware poll the busy bit and
       the writable-bank field before a load. ``ERR_FIRST`` still records no
       table.
     - the specification ("Tables")
   * - a table write whose later transfer is in cycle t, with a frame that
       changes the bank selection accepted in t + 1 and the store in t + 2,
       could be read as stored with ``OKAY`` or as dropped, and a ``STATUS``
       read in the cycle of an accepted start of frame was not defined
     - minor
     - the specification fixes the decision in the second cycle after the
       later transfer, one cycle later at an accepted start of frame, and a
       ``STATUS`` read shows the value before the events of its sampling
       cycle. With the first fix an accepted start of frame no longer moves
       a writable bank or a busy bit.
     - the specification ("Tables", "Requests that meet"), and the register
       checker's ``assert_writable_kept``, ``assert_busy_rise`` and
       ``assert_held_*`` in every case

Color-polarization demosaic
---------------------------

The plan of ``dpl_cpd_top`` was reviewed before design by a reviewer who had
no part in it, and the first five faults below were fixed in the plan. The
specification then departed from the plan in the Stokes clamp, and a second
reviewer who had no part in the block checked the specification as built
against the plan and found the last two faults. Test names are cases of
``dv/cpd/tests/suite.txt``, run by ``make cpd-test``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - a COMMIT during the last line changes the R gain from 1.0 to 2.0, the
       map or the mode. The barrier opened when the flush rows left the
       window, so the old frame's last beats in interpolation and Stokes took
       the new set, and under back-pressure FRAME_DONE counted FIFO beats
       against the new geometry
     - serious
     - the barrier opens when the frame's last beat is in the output FIFO,
       superpixel beats are packed before the FIFO, every entry carries an
       end-of-frame bit, and FRAME_DONE is raised when that beat is taken
     - ``commit_last_line``, ``commit_last_line_stalls``,
       ``commit_last_line_back_to_back``, ``make formal-cpd``
   * - H = 64 with a pending COMMIT to H = 32, and a start of frame after
       line 40. The beat was taken at the handshake and loaded H = 32, the
       padding found 40 lines done, and every later frame was 8 rows off
     - serious
     - the early start of frame waits in the input register slice while the
       cut-short frame is padded with its own geometry, and the set loads
       when the geometry checker takes that beat after the barrier
     - ``early_commit``, ``early_commit_super``
   * - with horizontal blanking, the last beat of a row waited for the next
       row's first beat, because lane 3 needs the next beat's columns, and
       missed the latency target
     - minor
     - the window emits a row's last beat by itself in the cycle after the
       row's last input beat, under the space signal
     - ``latency_bilinear_hblank``, ``latency_super_hblank``,
       ``make cpd-win-unit``
   * - a white-balance gain of 3.0 with I0 = I90 = 2,800 gives an s0 code of
       67,200, so unsaturated pixels clip
     - minor
     - gains are unsigned Q1.15 below 2.0, and firmware lowers the other
       gains for a larger ratio
     - ``gain_full_scale_12``, ``gain_full_scale_10``, ``gain_full_scale_8``
   * - in bilinear mode with the output ready on 60 % of cycles, the first
       three rows make no output, so a frame accepts 61.15 % and a target of
       at least 60 % of valid cycles can fail either way
     - minor
     - the target is at least 59 %, counted from the frame's first output
       beat
     - ``perf_bilinear_ready60``
   * - the plan clamps each Stokes component and flags the pixel, but with
       gains below 2.0 no component of a 12-bit input can reach the ends of
       its code range, so the clamp and its flag could never act
     - minor
     - the Stokes stage has no clamp, a checker asserts the ranges, and the
       flag bit reports a pixel whose neighbourhood holds a pixel below its
       black level
     - the Stokes checker's range assertions in every case,
       ``make cpd-interp-unit`` extremes, ``saturated_black``,
       ``saturated_black_super``
   * - two 5,328 × 64 frames with no vertical blanking: the second start of
       frame waits at the barrier for the flush, so acceptance is about
       95.5 % and the latency of its first lines exceeds the target, while
       the performance section stated neither condition
     - minor
     - the specification states the targets for one frame or for frames
       that follow at least four lines of vertical blanking
     - specification text; ``perf_*`` run one frame
   * - an early start of frame while the open frame is padded, then a
       disable: the specification counted every rule from the cycle in which
       the front end handles a beat, so codes 3 and 4 could be read as
       recorded at the padding's start or never
     - minor
     - codes 3 and 4 are recorded in the cycle in which the front end first
       sees the beat and starts the padding
     - specification text; ``fault_early``, ``fault_early_line_start``
       (the testbench refuses a disable together with a fault)

HDR merge and temporal denoiser
-------------------------------

The plan of ``dpl_hdr_top`` was reviewed before design by reviewers who had
no part in it, and the nine faults below were fixed in the plan before the
specification was written. Test names are cases of ``dv/hdr/tests/suite.txt``,
run by ``make hdr-test``, and the quality figures come from ``make
hdr-quality``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - two exposures with gains 1.0 and 16.0 and a static pixel whose long
       samples average 4,080 with a deviation of 30: about one long sample
       in three reached 4,095, which reset the estimate, and the next short
       sample replaced it, while the long samples kept were censored about
       15 codes low
     - serious
     - a clipped sample changes an estimate only when its block moved, and
       the clip level is a register set a few noise deviations below full
       scale
     - ``make hdr-quality`` static scenes with pixels near each exposure's
       clip level
   * - three exposures with gains 1, 4 and 16 and a pixel clipped in all of
       them: every sample replaced V, so the output cycled through 256,
       1,024 and 4,095 at a shift of 8
     - serious
     - a bound flag in the state word; a lower bound keeps the largest bound
       seen and leaves the block as the full-scale code
     - ``make hdr-quality`` pixels clipped in every exposure
   * - two counted exposures and the short frame 7 lost before the block:
       frame 8 took gain 16, every block moved and the output alternated 16
       times too bright and too dark with no error
     - serious
     - the exposure tag comes from ``tuser[2:1]`` of the start-of-frame
       beat, counting stays as a mode, a tag at or above the count is an
       error and passes the state through, and ``STATUS`` shows the index of
       the last frame
     - ``tag_lost_frame``, ``tag_bad``, ``tag_bad_restart``
   * - W = 64, x phase 1 and no blanking: the row's last beat completes the
       blocks of two beats, which needs two accesses of one row buffer in a
       cycle
     - minor
     - the motion unit works one beat behind on both rows throughout, with
       one more flush beat
     - ``phase_1_0``, ``phase_1_1``, ``make hdr-motion-unit``
   * - an odd x phase makes three block thresholds in one beat, more
       products than the budget holds
     - minor
     - a threshold per pixel, t = g_e × ``NOISE``, summed per block, so four
       products a clock in any phase, with 12-bit table entries
     - ``phase_*``, ``make hdr-motion-unit``
   * - an early start of frame in mid-row: a pad's d was V, so every block of
       the strip moved and split from its pad partners
     - minor
     - pad pixels take no part in the decision
     - ``fault_early``, ``early_commit``, ``early_commit_tagged``
   * - at W = 64 the barrier takes about 460 cycles with 200-cycle
       responses, about 29 lines, so four lines of blanking do not hide it
     - minor
     - the performance targets hold with vertical blanking of at least four
       lines and at least 500 cycles
     - specification text; ``perf_*``, ``latency_narrow``
   * - one weight per exposure: a short exposure with weight 1 adds noise in
       the dark, where the long one is far better, and weight 0 stops the
       averaging where the long one clips
     - minor
     - a weight table of 16 levels per exposure
     - ``make hdr-quality`` noise reduction in the dark and bright range
   * - the output enable switched off and on in mid-frame sent a partial
       frame with no start of frame
     - minor
     - the output enable and ``OUT`` take effect at a frame start
     - ``out_toggle_mid``
