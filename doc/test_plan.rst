Test plan
=========

Dipolog-ISP is verified at the top level by a C++ harness that drives
``dpl_tb`` through the simulator, checks every written word against the
transaction-level reference model and measures the throughput and latency
targets. Bound checkers carry the concurrent assertions. The statistics
unit, the write DMA and the edge mode of the demosaic also have unit
testbenches of their own in ``dv/unit/``. You run the top-level suite
(``dv/tests/suite.txt``) with ``make test`` and the coverage run with
``make coverage``.

Features
--------

Case names are lines of ``dv/tests/suite.txt``. A name ending in ``*``
stands for every case that starts with it.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - Feature
     - Suite cases
     - Unit testbenches
   * - Requirements commands as typed
     - ``req_malus_5328``, ``req_edges_defects``
     - 
   * - Geometry checker, each error code followed by clean frames
     - ``geom_*``
     - 
   * - ``STATUS.IDLE`` with no further input after a frame whose last line
       has W/4 beats or more and no ``tlast``, failing when the poll finds
       no transfer on either port for 4,000 cycles
     - ``idle_last_line_no_eol_*``
     - 
   * - ROI crop and effective layout
     - ``roi_layout_*``, ``min_frame_origin``, ``max_width``, ``max_height``,
       ``tiny_real_*``, ``random_mix_*``
     - 
   * - Pixel conditioning (bit widths, black level, codes above full scale)
     - ``floor_black``, ``over_full_scale_*``, ``uniform_*``
     - 
   * - Demosaic modes, borders and half resolution
     - ``uniform_*``, ``odd_beats_*``, ``edge_ratio_*``, ``tiny_real_*``,
       ``random_*``, ``half_change``
     - ``dpl_dms_tb.cpp``
   * - ``FORMAT.HALF`` set in bilinear and edge modes, where it is ignored,
       with a calibration grid or an ROI origin and the statistics read
     - ``half_ignored_*``
     - 
   * - Calibration grid, including a first pixel beyond the first cell or the
       last knot
     - ``cal_grid*``, ``cal_roi_*``
     - 
   * - Floor, DoLP clamp and AoLP invalid code
     - ``floor_black``, ``aolp_invalid``, ``rgb_floor_pad``
     - 
   * - Color map and plane packing
     - ``rgb_*``
     - 
   * - Write DMA (bursts, 4 KB boundary, outstanding limit, error responses)
     - ``back_to_back*``, ``err_resp_mid``, ``geom_early_err_resp``, ``flow_*``
     - ``dpl_dma_tb.cpp``
   * - Enable, commit and reset under traffic
     - ``disable_mid``, ``commit_last_line``, ``half_change``, ``reset_mid*``,
       ``shadow_without_commit``
     - 
   * - Reset at every second cycle of a frame's drain, from its last input
       beat to its last write as measured on a clean first frame, one frame
       a reset point
     - ``reset_frame_drain``
     - 
   * - Table loads into the idle bank while a frame runs
     - ``rgb_tone_swap``, ``cal_reload_last_line``, ``defect_reload_last_line``
     - 
   * - Table loads after ``COMMIT_TAKEN``: the busy bit set while the older
       frame drains its y0 rows, clear before its ``FRAME_DONE``, and every
       load preceded by a poll of the busy bit
     - ``reload_after_commit_*``, ``cal_bank_swap_one_row``, the bank-swap
       cases above
     - 
   * - A table write to a busy bank: ``SLVERR`` within four cycles with a
       register read beside it, ``ERR.TABLE_BUSY`` and ``ERR_FIRST``, the bit
       sticky until written with 1, and the dropped entry left out of the
       next load so that the next frame shows the bank's old value
     - ``reload_busy_write_*``
     - 
   * - A table load started while a commit that changes the table's bank is
       pending: the writable bank follows the shadow selection, the load
       spans the next frame's start of frame, and no frame reads a torn bank
     - ``load_pending_cal``, ``load_pending_tone``, ``load_pending_defect``,
       ``shadow_without_commit``
     - 
   * - ``COMMIT`` placed in each cycle from three before to three after the
       acceptance of a start of frame, with ``STATUS.PENDING`` and the grid
       bank's busy bit read after it
     - ``meet_commit_at_sof*``
     - 
   * - A bank field written while a commit is pending, away from a start of
       frame and in each cycle from three before to three after it, with the
       tone bank that the frame takes checked in its RGB plane
     - ``meet_bank_write_pending``
     - 
   * - ``CTRL.ENABLE`` cleared, ``COMMIT_TAKEN`` cleared and ``STATUS``
       sampled, each from three cycles before to three after the acceptance
       of a start of frame, and a read and a write of one register with the
       write from two cycles before to two after the read's sampling cycle
     - ``meet_disable_at_sof``, ``meet_irq_clear_at_sof``,
       ``meet_status_read_at_sof``, ``meet_read_write_one_register``
     - 
   * - A tone table write decided from three cycles before to three after the
       acceptance of a start of frame that takes a commit, answered within
       four cycles and read by the next frame
     - ``meet_table_write_at_sof``
     - 
   * - A table write decided, and ``STATUS`` sampled, from three cycles
       before to three after the last frame on the bank leaving the
       pipeline: ``SLVERR`` and ``ERR.TABLE_BUSY`` up to and in the leave
       cycle, ``OKAY`` after it, with the bank's contents read by the frame
       after next, and the busy bits set up to and in the leave cycle
     - ``meet_table_write_at_leave_*``, ``meet_status_read_at_leave``
     - 
   * - A W1C write placed from three cycles before to three after the event
       that sets its bit: each geometry code in ``ERR`` and ``GEOM_ERR``, an
       error response in ``ERR.DMA_RESP`` and ``DMA_ERR``, ``FRAME_DONE`` and
       ``STATUS.STS_OVERRUN``, with ``ERR`` and ``ERR_FIRST`` checked against
       the model, also where the write clears the last ``ERR`` bit, and
       ``DMA_ERR_FRAME`` and ``STATUS`` sampled at the same offsets
     - ``meet_err_clear_at_geom_code``, ``meet_err_clear_at_dma_error``,
       ``meet_irq_clear_at_frame_done``, ``meet_overrun_clear_at_event``
     - 
   * - Tile statistics and bank release
     - ``stats_*``
     - ``dpl_sts_tb.cpp``
   * - Throughput and latency targets
     - ``throughput_*``, ``latency_*``, ``large_roi_back_to_back``
     - 
   * - RAM wrappers
     - 
     - ``dpl_sram_tb.sv``

Requests in one cycle
---------------------

The ``meet_*`` cases (harness option ``--meet``) place a register access
in a chosen cycle around the acceptance of a start of frame. Before each
frame the harness holds the source and waits until the block is idle. It
then lets the start-of-frame beat in and offers the access so that the
write acts, or the read samples, in a cycle from three before to three
after the acceptance, one offset a frame. The rest of the frame waits
until both cycles have passed. A probe bound into ``dpl_tb`` beside the
cover module reports the cycle in which the front end takes the
start-of-frame beat and the cycle in which a write acts, and the harness
passes the write and the start of frame to the model in that order. It
also checks each row's rule directly (``STATUS``, ``IRQ_STATUS``,
``FRAME_COUNT``, the write response and the read data). A case fails unless the offsets −1, 0
and +1 each occur. The last frame of a case runs with nothing placed. The
probe outputs stay undriven in a netlist build, which runs no such case.

The ``*-leave`` values of ``--meet`` place the access around the cycle in
which the last frame on a bank leaves the pipeline instead. After the
frame's start of frame is accepted, the harness selects the other bank of
the table and writes ``COMMIT``, so that the frame's own bank is writable
and busy until the frame leaves. A second probe reports the leave, the
cycle in which the statistics unit retires the frame, and the harness
learns its distance from the frame's last input beat to aim the next
frame's access. With nothing learned yet, the first frame's access lands
well before the leave.

The W1C cases (``--meet geom``, ``dma``, ``done`` and ``overrun``) place a
write to ``ERR``, ``IRQ_STATUS`` or ``STATUS`` in each cycle from three
before to three after the event that sets its bit. For a geometry code the
harness bends a frame, holds the source before the beat that records the
code and lets that beat in alone. The event is the cycle in which the
front end takes that beat, or for codes 3 and 4 the cycle in which the
beat first stands at the head of the front end's input slice, and the
probe reports both. For an error response and the last response of a
frame, the memory model holds the response and then lets it go. The event
is the second or the fifth cycle after its transfer on ``m_axi_b``, as the
interface specification states, and the case fails if the probe sees the
block record the error or raise ``FRAME_DONE`` in any other cycle. A read
of ``DMA_ERR_FRAME`` or ``STATUS`` samples at the same offset as the write
and must show the new frame only from the cycle after the event. For a
statistics overrun the source holds the frame's last beat, and the event
is the cycle in which the statistics unit reports the overrun to the
register block, taken from the probe, because the decision is internal
and no port shows its cycle. The model takes a clear before an error of
the same cycle. A write to ``ERR`` clears every bit, so where a bit was set before
it, the case also checks the row on the last ``ERR`` bit. ``TABLE_BUSY`` is
left out, because the block takes one write at a time, so a W1C write acts
at least two cycles away from the decision of a table write.

Random configurations
---------------------

``make random N=200 RSEED=1`` draws N configurations of the harness from
the seed RSEED and runs them on JOBS parallel jobs. A draw covers the
whole option space of the harness: scene, frame size, bit width, layout,
demosaic mode, ``FORMAT.HALF`` (in every mode), planes, memory acceptance
and response latency, ROI, black level, floor, noise, defects, calibration
grid, statistics and input pace, with at most one mid-run event (a
geometry fault, an error response, a commit in the last line, a shadow
write without commit, a reset or a disable). Each configuration is kept
short by an estimate of its cycles. The run prints every failing command
line, and it fails on any failure or refusal.

The harness refuses a contradictory command line with exit code 3, for
example an error response aimed at a frame that is never sent, or a
disable, shadow write or last-line commit that waits for a line of frame 0
after the line where a missing ``tlast`` or an early start of frame ends
it. It prints the checks that the options leave out. Both runners report a
refusal as such, never as a pass. ``make test`` includes
``random-short``, a fixed draw of 48 short configurations from seed 7.

Coverage
--------

``make coverage`` builds the harness with Verilator line and user coverage
in ``build/coverage/``, runs the whole suite with one coverage file for
each case, merges the files and runs ``dv/coverage/report.py``. The report
counts the files in ``rtl/`` only, per file and per unit, and fails when
the line or branch coverage of the RTL is below 90 %, when a cover point
below is missed, when a suite case fails outside the known issues, or when
a file or section it needs can't be read.

A line is coverable when a line or branch point of Verilator spans it, and
it is covered when every such point was reached in at least one instance
of its module. Each arm of an ``if`` or ``case`` is one branch. Lines
listed in ``dv/coverage/exclusions.txt`` are left out of both counts, and
every entry there gives its reason. An entry that no longer matches a
measured line fails the report, so the list can't go stale.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/checkers/dpl_cover.sv``, which is bound to ``dpl_top`` and sees its
ports, the wires between its units and, in the register unit, the write
that acts in each cycle, the pending flag, the interrupt events, the
``ERR`` bits and the table write that waits for its decision or is dropped. The count is the number of
``cover property`` statements of that name (numbered from ``_00`` where
there are several), and each must be hit.

.. list-table::
   :header-rows: 1
   :widths: 26 6 48 20

   * - Name
     - Count
     - Meaning
     - Measured at
   * - ``c_geom_short_line``
     - 1
     - geometry code 1 (``SHORT_LINE``) recorded
     - ``fe_err``
   * - ``c_geom_long_line``
     - 1
     - geometry code 2 (``LONG_LINE``) recorded
     - ``fe_err``
   * - ``c_geom_missing_eol``
     - 1
     - geometry code 3 (``MISSING_EOL``) recorded
     - ``fe_err``
   * - ``c_geom_early_sof``
     - 1
     - geometry code 4 (``EARLY_SOF``) recorded
     - ``fe_err``
   * - ``c_geom_extra_lines``
     - 1
     - geometry code 5 (``EXTRA_LINES``) recorded
     - ``fe_err``
   * - ``c_geom_no_sof``
     - 1
     - geometry code 6 (``NO_SOF``) recorded
     - ``fe_err``
   * - ``c_early_sof_error_response``
     - 1
     - an error response after an early start of frame
     - ``fe_err``, ``m_axi_b*``
   * - ``c_dms_bilinear``
     - 1
     - a frame leaves the demosaic in bilinear mode
     - ``dms_sof``, ``act_dms``
   * - ``c_dms_edge``
     - 1
     - a frame leaves the demosaic in edge mode
     - ``dms_sof``, ``act_dms``
   * - ``c_dms_super_full``
     - 1
     - a superpixel frame at full resolution
     - ``dms_sof``, ``act_half``
   * - ``c_dms_super_half``
     - 1
     - a superpixel frame at half resolution
     - ``dms_sof``, ``act_half``
   * - ``c_half_two_lanes``
     - 1
     - a half-resolution line ends on a beat of two lanes
     - ``dms_mask``
   * - ``c_bits_8``
     - 1
     - a frame of 8-bit input
     - ``act_bits``
   * - ``c_bits_10``
     - 1
     - a frame of 10-bit input
     - ``act_bits``
   * - ``c_bits_12``
     - 1
     - a frame of 12-bit input
     - ``act_bits``
   * - ``c_odd_beats``
     - 1
     - a frame whose lines have an odd number of beats
     - ``act_width``
   * - ``c_max_width``
     - 1
     - a frame 5,376 pixels wide
     - ``act_width``
   * - ``c_max_height``
     - 1
     - a frame 8,192 lines high
     - ``act_height``
   * - ``c_cal_grid``
     - 1
     - a frame calibrated from the grid (bypass off)
     - ``act_cal_bypass``
   * - ``c_odd_roi_layout``
     - 24
     - an odd x0 or y0 on each of the 24 orientation layouts
     - ``act_layout``, ``act_x0``, ``act_y0``
   * - ``c_dolp_clamp``
     - 1
     - a pixel with DoLP clamped to 1
     - ``pol_clamp``
   * - ``c_below_floor``
     - 1
     - a real pixel at or below the floor
     - ``pol_floor``
   * - ``c_pad_pixel``
     - 1
     - a pad pixel leaves the polarization unit
     - ``pol_pad``
   * - ``c_saturated``
     - 1
     - a saturated pixel leaves the polarization unit
     - ``pol_sat``
   * - ``c_aolp_near_0``
     - 1
     - a valid AoLP16 code below 0x0100
     - ``pol_aolp``
   * - ``c_aolp_near_180``
     - 1
     - a valid AoLP16 code from 0xFF00 (the wrap at 180°)
     - ``pol_aolp``
   * - ``c_fifo_space_low``
     - 1
     - the plane FIFOs run short of space and ``space_ok`` falls
     - ``space_ok``
   * - ``c_outstanding_16``
     - 1
     - 16 bursts outstanding at the memory port
     - ``m_axi_aw*``, ``m_axi_b*``
   * - ``c_split_4k``
     - 1
     - a burst of fewer than 16 beats ends on a 4 KB boundary, judged from
       its own ``AWADDR`` and ``AWLEN`` (a line that ends there with a short
       burst also counts)
     - ``m_axi_aw*``
   * - ``c_partial_strobes``
     - 1
     - a line's last word with part of its strobes
     - ``m_axi_w*``
   * - ``c_error_response``
     - 1
     - a ``SLVERR`` or ``DECERR`` response
     - ``m_axi_bresp``
   * - ``c_ring_wrap``
     - 1
     - a frame done in slot 0 after one done in slot 2
     - ``dma_done_slot``
   * - ``c_commit_last_line``
     - 1
     - ``COMMIT`` written while the last line of a frame comes in
     - ``s_axil_*``, ``s_axis_video_tlast``
   * - ``c_cal_write_in_frame``
     - 1
     - a calibration knot stored while a frame is in the pipeline
     - ``cal_wr_en``
   * - ``c_tone_write_in_frame``
     - 1
     - a tone table entry written while a frame is in the pipeline
     - ``tone_wr_en``
   * - ``c_defect_write_in_frame``
     - 1
     - a defect list entry written while a frame is in the pipeline
     - ``dpc_wr_en``
   * - ``c_disable_in_frame``
     - 1
     - ``CTRL.ENABLE`` cleared while a frame is in the pipeline
     - ``cfg_enable``
   * - ``c_table_write_dropped``
     - 1
     - a table write to a busy bank dropped with ``SLVERR``
     - ``u_reg.wr_reject``
   * - ``c_commit_at_sof``
     - 1
     - ``COMMIT`` acts in the cycle in which a start of frame is accepted
     - ``u_reg.wr_*``, ``fe_sof_accept``
   * - ``c_bank_write_pending``
     - 1
     - a write to ``CAL``, ``DPC`` or ``MAP`` acts while a commit is pending
     - ``u_reg.wr_*``, ``u_reg.pending``
   * - ``c_bank_write_pending_at_sof``
     - 1
     - the same in the cycle in which a start of frame is accepted
     - ``u_reg.wr_*``, ``u_reg.pending``, ``fe_sof_accept``
   * - ``c_disable_at_sof``
     - 1
     - ``CTRL.ENABLE`` cleared in the cycle in which a start of frame is
       accepted
     - ``u_reg.wr_*``, ``fe_sof_accept``
   * - ``c_table_write_at_sof``
     - 1
     - a table write waits for its decision in the cycle in which a start of
       frame is accepted, so it is decided in the next cycle
     - ``u_reg.u_table.requested``, ``fe_sof_accept``
   * - ``c_irq_clear_at_event``
     - 1
     - a W1C write to ``IRQ_STATUS`` acts in the cycle of an event that sets
       one of the bits it clears
     - ``u_reg.wr_*``, ``u_reg.irq_set``
   * - ``c_status_read_at_sof``
     - 1
     - ``STATUS`` sampled in the cycle in which a start of frame is accepted
     - ``s_axil_ar*``, ``fe_sof_accept``
   * - ``c_read_write_one_register``
     - 1
     - a write acts on the register that a read samples in the same cycle
     - ``s_axil_ar*``, ``u_reg.wr_*``
   * - ``c_reset_in_flight``
     - 1
     - ``aresetn`` low with bursts outstanding
     - ``aresetn``, ``m_axi_aw*``, ``m_axi_b*``
   * - ``c_irq``
     - 1
     - ``irq`` rises
     - ``irq``
   * - ``c_input_stall``
     - 1
     - the block holds ``s_axis_video_tready`` low against a valid beat
     - ``s_axis_video_*``
   * - ``c_sts_published``
     - 1
     - a statistics bank is published
     - ``sts_published``
   * - ``c_sts_release``
     - 1
     - firmware releases the published bank
     - ``sts_release``
   * - ``c_sts_overrun``
     - 1
     - a frame's statistics are discarded because a bank is still published
     - ``sts_overrun``
   * - ``c_table_write_at_leave``
     - 1
     - a storing table write is decided, against a busy bank, in the cycle in
       which the last frame on that bank leaves the pipeline
     - ``u_reg.u_axil.defer_reg``, ``u_reg.u_table.*_req_reg``,
       ``u_reg.table_busy``, ``sts_frame_done``
   * - ``c_status_read_at_leave``
     - 1
     - ``STATUS`` sampled in the cycle in which a frame leaves the pipeline
       with a busy bit set that falls in the next cycle
     - ``s_axil_ar*``, ``u_reg.table_busy``, ``sts_frame_done``
   * - ``c_err_clear_at_geom_code``
     - 1
     - a W1C write to ``ERR`` acts in the cycle in which the front end
       records a geometry code that the write clears
     - ``u_reg.wr_*``, ``fe_err``
   * - ``c_err_clear_at_dma_resp``
     - 1
     - a W1C write of ``ERR.DMA_RESP`` acts in the cycle in which the DMA
       reports an error response
     - ``u_reg.wr_*``, ``dma_err``
   * - ``c_irq_clear_at_frame_done``
     - 1
     - a W1C write of ``FRAME_DONE`` acts in the cycle in which the bit is
       raised
     - ``u_reg.wr_*``, ``u_reg.irq_set``
   * - ``c_irq_clear_at_geom_err``
     - 1
     - a W1C write of ``GEOM_ERR`` acts in the cycle in which the front end
       records a geometry code
     - ``u_reg.wr_*``, ``fe_err``
   * - ``c_irq_clear_at_dma_err``
     - 1
     - a W1C write of ``DMA_ERR`` acts in the cycle in which the bit is raised
     - ``u_reg.wr_*``, ``u_reg.irq_set``
   * - ``c_overrun_clear_at_event``
     - 1
     - a W1C write of ``STATUS.STS_OVERRUN`` acts in the cycle in which the
       statistics unit reports an overrun
     - ``u_reg.wr_*``, ``sts_overrun``
   * - ``c_err_first_at_clear``
     - 1
     - a W1C write to ``ERR`` clears every bit that is set in the cycle in
       which a geometry code or an error response is recorded
     - ``u_reg.wr_*``, ``u_reg.err_*``, ``fe_err``, ``dma_err``

Formal proofs
-------------

``make formal`` runs SymbiYosys on the write DMA at a reduced size: one
plane slot, 16-word slot FIFOs and four outstanding bursts. The
environment in ``formal/dpl_dma_formal.sv`` resets at random, stalls every
channel at random, starts and ends frames, and answers bursts in order with
any response code, errors included. The properties are the immediate
assertions of ``dv/checkers/dpl_dma_flight_checker.sv``. Their concurrent
forms in the same file run in every case of the DMA unit testbench
(``make dma-unit``).

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Property
     - Proof
   * - At most the limit of bursts are outstanding at the port, and a
       response is accepted only while a burst is outstanding
     - unbounded
   * - The DMA's outstanding count equals the bursts in flight plus its
       pending AW and response registers, the tag queue holds the bursts in
       flight plus the pending response, and neither is empty when a
       response is taken
     - unbounded
   * - No W beat is sent unless an accepted AW waits for data, and no more
       bursts have started data than are outstanding
     - unbounded
   * - ``WLAST`` is set on exactly the beat that the burst's ``AWLEN`` gives
     - 21 cycles
   * - With an accepted burst waiting for data, the data channel is idle for
       at most two cycles at a time, apart from cycles that drain a dropped
       burst
     - 21 cycles
   * - The burst count of each frame entry never falls below zero
     - 21 cycles
   * - A burst carries words of one frame, that frame is still open, and a
       frame is done only after all its bursts are answered
     - 21 cycles

The unbounded task uses property-directed reachability and fails on
anything but a proof, including its 15-minute limit. The bounded task
checks every property from reset to a depth of 21 cycles. The properties
of the bounded rows relate the contents of the job, tag and slot queues to
each other, and unbounded runs of them ended undecided after 10 to 20
minutes each. The cover task reaches four bursts outstanding, a response
taken at that limit, a multi-beat burst ending, the last response of a
frame entry and a frame done after a response.
