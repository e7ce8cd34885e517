HDR merge and temporal denoiser test plan
=========================================

The block is verified at the top level against its transaction-level
reference model (``dv/hdr/model``), which was written from the
specification alone. The harness (``dv/hdr/tb``) wraps ``dpl_hdr_top`` in
``dv/hdr/dpl_hdr_tb.sv`` and drives every port cycle by cycle. It plays the
video source, the consumer of the output stream, the firmware on AXI4-Lite
and the memory behind ``m_axi``, and it feeds the model, in cycle order,
every beat that the front end handles, every register write and every
memory response that the block takes. Bound checkers on every unit and on
the top run in every case.

You build the harness with ``make hdr-harness`` and run the suite with
``make hdr-suite``. ``make hdr-random-short`` runs a fixed draw of 36 short
configurations, and ``make hdr-random N=200 RSEED=7`` draws and runs any
number from any seed. Each case writes a log in ``$(BUILD)/hdr/suite``, and
a single case runs as::

   build/hdr/obj/Vdpl_hdr_tb --scene moving --w 68 --h 9 --phase 1,0 --expo-count 2 --frames 4 --seed 232

Checks
------

Every case makes these checks, each against the model:

* Every output beat is compared bit for bit: the four pixels, ``tuser`` and
  ``tlast``. The harness also counts W×H pixels per frame from the stream's
  own markers, so a frame that the input cut short or stretched must still
  leave whole. A frame whose output is off sends no beat.
* Every write burst of a frame is matched with the model's cut of the
  frame's rows, and every bus word written (address, ``wstrb`` and the
  eight state words) is compared with the model's new state once the
  frame's last word is in. A later frame that writes the same buffer does
  not hide a fault, because each frame's words are kept apart.
* Every read burst is matched with the model's cut of the buffer that the
  frame reads, and every read beat taken goes to the model, which refuses
  an address that the block could not have asked for.
* ``FRAME_DONE`` must raise ``irq`` within two cycles of the later of the
  frame's last write response and its last output beat (the previous
  frame's ``FRAME_DONE`` when its output is off). The interrupt handler
  checks ``STATUS.FRAME`` against the frames done, ``STATUS.BUFFER`` against
  the buffer of the last of them, ``STATUS.EXPO`` against the model, and
  ``ERR`` and ``ERR_FIRST`` whenever an error bit is set. Each of
  ``GEOM_ERR``, ``MEM_ERR``, ``TAG_ERR`` and ``COMMIT_TAKEN`` may be seen no
  more often than its events happened.
* At the end of a case, ``STATUS``, ``FRAME_COUNT``, ``ERR``, ``ERR_FIRST``
  and ``IRQ_STATUS`` must equal the model's, every frame handled must have
  raised ``FRAME_DONE``, nothing may be outstanding on either memory
  channel, and masking and clearing the interrupt bits must move ``irq``.
* The registers are checked after reset: identification, reset values,
  read-only and write-only registers, unmapped addresses (including an
  address with its low bits set), reserved bits and byte strobes of the
  whole shadow set, and a ``COMMIT`` write without the strobe of ``GO``.
* In every reset cycle no port may be ready, and from the first edge every
  valid and ``irq`` must be low. In the first cycle after every reset the
  harness reads ``STATUS``, writes ``IRQ_ENABLE`` and offers a stream beat,
  and all three must be taken.
* Now and then the harness flips every stream input and the memory's read
  and response valids in the middle of a cycle, and ``s_axis_video_tready``
  must not follow them.

The model learns the cycle in which the front end handles a start of frame
from the cover module (``dpl_hdr_cover_sof_take``), because the
specification counts "Requests that meet" from that cycle. The harness
holds a start-of-frame beat and the beats behind it until then. The cover
module also reports the cycle in which the front end first sees each start
of frame (``dpl_hdr_cover_sof_seen``), its first cycle at the head of the
input slice or the cycle after a short line's pad, and the model records
codes 3 and 4 there. In the two
``CTRL.ENABLE`` sweeps it also learns the cycle in which a disabled front end
drops a start-of-frame beat from the head of its input slice
(``dpl_hdr_cover_sof_drop``), and it holds a beat that arrives while the
block is disabled until it is handled or dropped. No expected value is taken
from the block: the cycles only order the model's inputs.

Memory model
------------

The memory (``dv/hdr/tb/hdr_axi_memory.cpp``) is an AXI4 slave on both the
read and the write channels. Its options are:

.. list-table::
   :header-rows: 1

   * - Option
     - Effect
   * - ``--mem-accept P``
     - ``arready``, ``awready`` and ``wready`` are high, and read data and
       write responses are shown, each on a random fraction P of cycles
   * - ``--mem-latency A:B`` or ``--mem-latency N``
     - a read burst's first beat and a write burst's response come a random
       A to B cycles (or N cycles) after its address, or after its last
       data beat
   * - ``--mem-stall CH:N``
     - stalls of N cycles on one channel (``ar``, ``r``, ``aw``, ``w`` or
       ``b``), one after another at random intervals
   * - ``--read-error F:B``, ``--write-error F:B``
     - SLVERR on burst B of frame F (counted from the last reset); B can be
       ``last``, which is the first burst of the frame's last row for reads
       and the frame's last burst for writes, and ``:decerr`` gives DECERR

It fails a run on any of these:

* ``arsize``, ``awsize`` other than 5, a burst type other than INCR, a cache
  value other than 0011, a protection value other than 000, a burst longer
  than 16 words, an address that is not 32-byte aligned, or a burst that
  crosses a 4 KB boundary;
* more than 16 read or 16 write bursts outstanding;
* a ``w`` beat taken before the ``aw`` transfer of its burst (the same
  cycle is allowed), ``wlast`` on any beat but a burst's last, and a
  ``wstrb`` other than all ones, or 0x0000FFFF on a burst's last beat;
* a payload or valid that changes while valid is high and ready low;
* ``rready`` or ``bready`` low out of reset;
* a read of a word whose last write has not been answered.

The memory is reset with the block, so bursts in flight are forgotten and
the contents are kept.

Cases
-----

``dv/hdr/tests/suite.txt`` holds one line per case.

.. list-table::
   :header-rows: 1

   * - Feature
     - Cases
   * - acceptance of at least 99 % in the restart frame and in the steady
       frames, on 64 lines of 5,328 pixels with memory at 60 % and responses
       after 1 to 40 or 200 cycles
     - ``perf_accept_*``
   * - latency of at most 2 line periods plus 256 cycles
     - ``latency_*``
   * - one to four exposures, counted and tagged, and COUNT values 0 and 7
     - ``expo_*``
   * - a frame lost before the block in tagged mode, a bad tag, a bad tag in a
       restart frame, and ``EXPO.SYNC`` in counted and tagged mode
     - ``tag_*``, ``sync_commit*``
   * - the four grid phases with odd beat counts, odd heights and no
       blanking
     - ``phase_*``
   * - W = 64, 68, 5,324, 5,328 and 5,376, H = 8, 9 and 8,192, and GEOM
       values that clamp
     - ``size_*``
   * - each of the six geometry faults, followed by clean frames, also a
       short line of one beat at the start of frame, a long last line, a
       missing ``tlast`` on a middle line, and a frame of one beat whose
       start of frame waits at the frame barrier with the next one behind it
     - ``fault_*``
   * - a last line of 16, 17 or 18 beats at W = 64 without ``tlast``, then
       a blanking in which the frame is written and the block goes idle,
       then clean frames (code 3 alone)
     - ``idle_last_line_noeol_*``
   * - an early start of frame with a pending COMMIT that changes the
       exposure count and the height
     - ``early_commit*``
   * - restart by reset, by disable, by a commit of a geometry or layout
       change or of ``EXPO.RESTART``, and after a write error response
     - ``restart_*``
   * - commits that force no restart (gains, output, phase, exposure count)
     - ``commit_*``
   * - rings of two and three buffers, ``STATE_RING`` = 0, and a base just
       below a 4 KB boundary
     - ``ring_*``
   * - disable and enable in mid-frame, the output enable written in
       mid-frame, the output off, and 3 or 15 frames with the output off
       that finish while an earlier frame's last beats wait in a stalled
       output (15 fill the 16 frames that can wait for ``FRAME_DONE``)
     - ``disable_mid``, ``enable_mid``, ``out_toggle_mid``, ``out_off``,
       ``out_off_behind_stall``, ``out_off_fifteen_behind_stall``
   * - a read error response in mid-frame and on the frame's last row, a
       write error response, also on a frame's last burst and in a restart
       frame
     - ``read_error_*``, ``write_error*``
   * - memory stalls of 3,000 cycles on each channel, slow random memory
     - ``mem_stall_*``, ``mem_slow_random``
   * - COMMIT written over a window of cycles around each start of frame
       handled
     - ``commit_sweep*``
   * - the requests of the specification's "Requests that meet", each over
       the cycles from −3 to +3 of its event: W1C writes to ``ERR`` and
       ``IRQ_STATUS`` around a bad tag, a second COMMIT around the start of
       frame that takes a pending one, a shadow register write around that
       start of frame, ``CTRL.ENABLE`` cleared around a start of frame and
       set around one at the head of the slice, a COMMIT of a new exposure
       count around a start of frame whose tag the count judges, and a read
       and a write of one register
     - ``meet_*``
   * - reset with reads and writes outstanding and in the flush
     - ``reset_mid*``, ``reset_flush``
   * - 8, 10 and 12-bit input and the reserved code, black levels above the
       signal, clip levels of 0 and above full scale, wide output, the
       largest shift, zero and full weights, C_MAX = 0, the largest noise
       threshold, lanes at 0xFFFF
     - ``bits_*``, ``clip_*``, ``black_*``, ``out_*``, ``weights_*``,
       ``noise_*``, ``flat_*``
   * - the merge of an estimate at C = 63 with a weight of 15, and of an
       estimate with a weight of 0
     - ``merge_largest_sum``, ``merge_weight_zero``
   * - a frame's last write response and last output beat taken in one
       cycle
     - ``done_same_cycle``
   * - output back-pressure and input gaps
     - ``out_slow``, ``out_long_stalls``, ``pace_random_gaps``

In the early-commit cases the cut-short frame reads the state of the frame
before it, so its rows before the cut are merged and its padded rows keep
their old state. Both are compared word by word in the frame's state
buffer. The new frame then takes the new height, which forces a restart.

In ``commit_sweep`` the harness waits for ``STATUS.IDLE`` before each start
of frame, so that the frame barrier is open, and learns from the first
frame how many cycles pass from releasing the beat to the front end
handling it. It then writes ``COMMIT`` at offsets of −6 to +6 cycles from
the predicted cycle, with address and data together, and prints how often
each offset was reached. A write is taken in the cycle of the later of its
``aw`` and ``w`` transfers, and it acts from the next cycle. So a frame takes
a commit written in an earlier cycle, and a commit written in the cycle of
the start of frame stays pending for the next frame. The case fails if no
write met the start of frame in one cycle.

The ``meet_*`` cases place their writes the same way, from −3 to +3 cycles
of the event, and each fails if no write met its event in one cycle or if
the offsets −1 or +1 were not reached. The harness checks every placed
write through the model and also against the outcome that "Requests that
meet" gives for its offset, so a fault of the model shows too.

* ``meet_err_clear_at_event`` gives every frame a bad tag in tagged mode,
  so that the bad tag is recorded in the cycle in which the start of frame
  is handled. The placed writes go to ``ERR`` and ``IRQ_STATUS`` in turn,
  and the sweep has an odd number of offsets, so each register meets every
  offset. Before a write to ``ERR`` the register holds bit 9 alone, and the
  write clears it. In or before the cycle of the bad tag the bit must stay
  set and ``ERR_FIRST`` must name the new frame. After it ``ERR`` must read
  0 and ``ERR_FIRST`` must keep the earlier frame.
* In the same case the interrupt handler leaves ``TAG_ERR`` alone, and the
  bit stays masked in ``IRQ_ENABLE`` between the placed writes. So the bit
  is still set from the frame before when a write to ``IRQ_STATUS``
  clears it. For that write ``IRQ_ENABLE`` holds ``TAG_ERR`` alone.
  ``TAG_ERR`` must read 1 after a write in or before the cycle of the bad
  tag and 0 after a later one. ``irq`` is compared in every cycle from the
  unmasking to the read with the bit of the cycle before, which is set up
  to the write cycle and set again from the cycle after the bad tag unless
  the write came later.
* ``meet_second_commit_at_sof`` commits a change of the output shift and
  the first gain well before the start of frame and then writes ``COMMIT``
  again at the offset. It checks ``STATUS.PENDING`` after the start of
  frame, changes the same registers again and lets the next frame start
  without a commit. A second commit in or after the cycle of the start of
  frame stays pending, so that next frame must raise ``COMMIT_TAKEN`` and
  its output and state must show the second change. An earlier one is
  taken with the first, and the next frame keeps its set.
* ``meet_shadow_write_at_sof`` commits a change of the output shift and
  the first gain, then writes ``OUT`` again at the offset. The frame must
  take the written shift only when the write came before its start of
  frame, and its output shows the shift it took.
* ``meet_disable_at_sof`` sends the start-of-frame beat alone and clears
  ``CTRL.ENABLE`` at the offset. Before the start of frame the beat must be
  dropped. In or after its cycle the frame must be handled, take that beat
  as its first beat and be completed with pads, which go to memory and to
  the output, and ``STATUS.IDLE`` must set without further input. The
  frame is not a restart frame, so its beat is taken only once its state
  has been read, which is mostly after the disable has acted. The harness
  then enables the block and sends the rest of the frame, which is
  dropped, and the next frame handled is a restart frame.
* ``meet_enable_at_sof_head`` disables the idle block and sets
  ``CTRL.ENABLE`` at the offset from the cycle in which the start-of-frame
  beat is at the head of the slice. The beat must be handled when the
  write came in an earlier cycle, and otherwise dropped, with the rest of
  its frame dropped without an error and the next start of frame handled.
* ``meet_bad_tag_commit_at_sof`` runs tagged frames and moves
  ``EXPO.COUNT`` between 2 and 3 with a COMMIT at the offset from a start
  of frame whose tag is 2, so that the count decides whether the tag is
  bad. A commit before the start of frame must be taken and its count must
  judge the tag. A later one must stay pending while the old count judges
  it, and the next frame, whose tag is good under either count, takes it.
  ``ERR`` is cleared before each placed commit, and bit 9, ``STATUS.PENDING``
  and ``STATUS.EXPO`` are read after the start of frame.
* ``meet_read_write_register`` reads and writes ``CTRL`` (its
  ``OUT_ENABLE`` bit), ``IRQ_ENABLE`` and four shadow registers before the
  first frame, with the write cycle at the offset from the cycle in which
  the read samples the register. The read must return the written value
  only when the write cycle came first.

A reset is followed by a new configuration and at least one whole frame.
The frames cut by a reset are not compared.

Random configurations
~~~~~~~~~~~~~~~~~~~~~

``dv/hdr/tests/random_configs.py`` draws the harness's whole option space:
scene, geometry (including values that clamp), bits, phase, black and clip
levels, exposure count 0 to 7 in either mode with FIRST and SYNC, C_MAX,
gains, weight and noise tables, output shift, width and enable, ring,
base and stride, input, output and memory pacing, memory stalls, and at
most one fault, mid-run event or error response. An output toggle always
turns the output off for one frame, and only suite cases give it more
(``--out-off-frames``). A draw whose estimated length passes the budget is
drawn again. A combination that the harness
can't check is refused with a message, and a refusal fails the draw, so
the generator draws none. Known failing draws can be listed by name in
``dv/hdr/tests/known_issues.txt``.

What is not run
~~~~~~~~~~~~~~~

* An ``OUT_ENABLE`` write in the cycle of a start of frame is not aimed,
  and neither are W1C writes to ``ERR`` and ``IRQ_STATUS`` in the cycle of
  an event other than a bad tag (a geometry code, an error response,
  ``FRAME_DONE`` or ``COMMIT_TAKEN``). The harness knows the cycle in which
  a start of frame is handled, but not the cycle in which the front end
  records a geometry code. It feeds such meetings to the model in the
  stated order when they happen by chance.
* Before a disable in mid-frame the harness holds the input until the
  memory is quiet, so that the input slice is empty, because a beat in the
  slice is dropped by the block but was already given to the model. For the
  same reason ``meet_disable_at_sof`` sends no beat behind the start of
  frame until the disable has acted.
* ``FRAME_COUNT`` and ``STATUS.FRAME`` do not wrap in any case.

Coverage
--------

``make hdr-coverage`` builds the harness with Verilator line and user
coverage in ``build/hdr/coverage/``, runs ``dv/hdr/tests/suite.txt`` on
three jobs with one coverage file for each case, merges the files and runs
``dv/coverage/report.py`` on them. The report counts the ``dpl_hdr_*``
files of ``rtl/dpl_hdr.f`` and the shared modules that they instantiate
(``dpl_geom_check``, ``dpl_axil_port``, ``dpl_skid``, ``dpl_fifo`` and the
RAM wrappers). It fails when their line or branch coverage is below 90 %,
when a cover point below is missed, when a suite case fails outside the
known issues, or when a file it needs can't be read. Lines left out are
listed with their reasons in ``dv/hdr/coverage/exclusions.txt``, and an
entry that no longer matches a measured line fails the report.

The report also compares the count of ``c_frame_done`` in each case's
coverage file with the number of frames that the case's log reports as
done, and fails on any difference, because counters read after the model
has been freed hold stale values that look like hits.

With seed 1 the whole target, build included, takes under two minutes on
three jobs and gives:

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
     - Target
   * - lines
     - 522 of 522 (100 %)
     - 90 %
   * - branches
     - 434 of 434 (100 %)
     - 90 %
   * - cover points of the table below
     - 74 of 74
     - every point
   * - cover points of the unit checkers
     - 95 of 96, and the 1 listed as unreached
     - every point hit or listed

Four exclusions leave out lines that no run can execute: the two constant
functions of the shadow set, evaluated at elaboration only, and the two arms
of the shared geometry checker that only the single-step start of frame of
the other blocks selects.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/hdr/checkers/dpl_hdr_cover.sv``, bound to ``dpl_hdr_top``. They see the
block's ports, ``fe_sof_take``, the head of the front end's input slice and
its removal, a few signals of the motion unit (the grid phase, the height,
the first beat of a frame and the replay of the flush) and signals that the
unit checkers derive as the specification states them: the exposure index,
bad tag and restart causes from the front-end checker, each lane's row of
the merge table from the update checker, the error codes recorded from the
register checker, and the read FIFO's full flag and the write FIFO's
admission limit from the memory checkers. Points that count
several values are written out one by one, because Verilator merges the
cover points of a generate loop into one.

The units' own cover points stay in their checkers. After the report,
``dv/hdr/coverage/unit_points.py`` reads the same merged data and fails on
every point of ``dv/hdr/checkers`` and of
``dv/checkers/dpl_geom_check_checker.sv`` (bound to the geometry checker,
which the color-polarization block shares) that no case hits, unless the
point is listed with its reason in ``dv/hdr/coverage/unreached.txt``. A listed point
that is hit fails too, so the list stays current. One point is listed: a
frame end at the head of the output FIFO while frames with the output off
behind an earlier frame end are still being released. The W1C writes to
``ERR`` and ``IRQ_STATUS`` in the cycle that records an error and in the
cycle after it are reached by ``meet_err_clear_at_event``, and a second
``COMMIT`` in the cycle of a start of frame while one is pending by
``meet_second_commit_at_sof``. A W1C write to ``IRQ_STATUS`` meets other
events only by chance: the raising of ``FRAME_DONE`` or ``COMMIT_TAKEN`` in
``out_off_fifteen_behind_stall``, and the cycle after a read error is
recorded in ``read_error_mid`` and ``read_error_last_row``.

A row of several points matches the names that add a number to it
(``c_tag`` matches ``c_tag_0`` to ``c_tag_3``). Each point must be hit at
least once, and the suite case named is one that reaches it.

.. list-table::
   :header-rows: 1
   :widths: 28 6 44 22

   * - Name
     - Count
     - Meaning
     - Suite case
   * - ``c_sof_take``
     - 1
     - the front end handles a start of frame
     - every case
   * - ``c_frame_done``
     - 1
     - ``STATUS.FRAME`` counts a frame done
     - every case
   * - ``c_commit_acts_at_sof``
     - 1
     - a ``COMMIT`` write acts in the cycle in which the front end handles a
       start of frame (its transfer is in the cycle before)
     - ``commit_sweep``
   * - ``c_commit_acts_cycle_after_sof``
     - 1
     - a ``COMMIT`` write acts in the cycle after
     - ``commit_sweep``
   * - ``c_commit_acts_two_after_sof``
     - 1
     - a ``COMMIT`` write acts two cycles after
     - ``commit_sweep``
   * - ``c_tag``
     - 4
     - a tagged frame with a good tag of each index 0 to 3
     - ``expo_4_tagged``
   * - ``c_counted``
     - 4
     - a counted frame of each index 0 to 3
     - ``expo_4_counted``
   * - ``c_counted_sync``
     - 1
     - a counted frame that takes ``EXPO.FIRST`` from a commit with
       ``EXPO.SYNC``
     - ``expo_counted_first``
   * - ``c_bad_tag``
     - 1
     - a frame with a bad tag (a pass frame)
     - ``tag_bad``
   * - ``c_bad_tag_restart``
     - 1
     - a bad tag in a restart frame
     - ``tag_bad_restart``
   * - ``c_count``
     - 4
     - a frame whose exposure count acts as 1, 2, 3 and 4
     - ``expo_1_counted`` to ``expo_4_counted``
   * - ``c_count_zero``
     - 1
     - ``EXPO.COUNT`` = 0, which acts as 1
     - ``expo_0_acts_as_1``
   * - ``c_count_above_4``
     - 1
     - ``EXPO.COUNT`` of 5 to 7, which acts as 4
     - ``expo_7_acts_as_4``
   * - ``c_restart_reset``
     - 1
     - a restart frame after reset
     - every case
   * - ``c_restart_disable``
     - 1
     - a restart frame after ``CTRL.ENABLE`` was 0
     - ``restart_enable``
   * - ``c_restart_write_error``
     - 1
     - a restart frame after a write error response
     - ``restart_write_error``
   * - ``c_restart_commit``
     - 1
     - a restart frame forced by the committed set alone (a geometry or
       layout change, or ``EXPO.RESTART``)
     - ``restart_geom``, ``restart_layout``
   * - ``c_phase``
     - 4
     - a frame in each grid phase (px, py)
     - ``phase_0_0`` to ``phase_1_1``
   * - ``c_half_block_last_row``
     - 1
     - a frame whose last row forms half blocks (H − py odd)
     - ``phase_0_0``
   * - ``c_flush_alone``
     - 1
     - the flush replays a last row whose blocks have no partner row
     - ``phase_0_0``
   * - ``c_flush_partner``
     - 1
     - the flush replays a row decided with its partner
     - ``expo_2_counted``
   * - ``c_merge_pad_or_pass``
     - 1
     - a lane on the first row of the merge table (pad, or a pass frame)
     - ``tag_bad``, ``fault_short``
   * - ``c_merge_clean_first``
     - 1
     - not clipped, no estimate
     - ``expo_2_counted``
   * - ``c_merge_clean_moved``
     - 1
     - not clipped, an estimate, moved
     - ``expo_2_counted``
   * - ``c_merge_clean_static``
     - 1
     - not clipped, an estimate, not moved
     - ``expo_2_counted``
   * - ``c_merge_clip_first``
     - 1
     - clipped, C = 0 and B = 0
     - ``flat_full_scale``
   * - ``c_merge_clip_bound``
     - 1
     - clipped, a lower bound
     - ``flat_full_scale``
   * - ``c_merge_clip_moved``
     - 1
     - clipped, an estimate, moved
     - ``expo_2_counted``
   * - ``c_merge_clip_static``
     - 1
     - clipped, an estimate, not moved
     - ``expo_2_counted``
   * - ``c_err_code``
     - 9
     - each error code 1 to 9 recorded
     - ``fault_*``, ``read_error_mid``, ``write_error``, ``tag_bad``
   * - ``c_read_slverr``
     - 1
     - a read beat with SLVERR taken
     - ``read_error_mid``
   * - ``c_read_decerr``
     - 1
     - a read beat with DECERR taken
     - ``read_error_last_row``
   * - ``c_write_slverr``
     - 1
     - a write response with SLVERR taken
     - ``restart_write_error``
   * - ``c_write_decerr``
     - 1
     - a write response with DECERR taken
     - ``write_error``
   * - ``c_read_cut_page``
     - 1
     - a read burst of fewer than 16 words that ends at a 4 KB boundary
     - ``ring_0_acts_as_2``
   * - ``c_read_cut_row``
     - 1
     - a read burst of fewer than 16 words cut at a row end
     - ``size_w68_h9``
   * - ``c_write_cut_page``
     - 1
     - a write burst of fewer than 16 words that ends at a 4 KB boundary
     - ``ring_0_acts_as_2``
   * - ``c_write_cut_row``
     - 1
     - a write burst of fewer than 16 words cut at a row end
     - ``size_w68_h9``
   * - ``c_read_fifo_full``
     - 1
     - the read FIFO full
     - ``latency_hblank``
   * - ``c_write_fifo_high``
     - 1
     - the write FIFO at its admission limit, so no beat is admitted
     - ``mem_stall_w``
   * - ``c_reads_outstanding_16``
     - 1
     - 16 read bursts outstanding
     - ``mem_stall_r``
   * - ``c_writes_outstanding_16``
     - 1
     - 16 write bursts outstanding
     - ``mem_stall_b``
   * - ``c_read_and_write_stalled``
     - 1
     - a read and a write address both waiting for ready
     - ``perf_accept_lat40``
   * - ``c_reset_reads_outstanding``
     - 1
     - ``aresetn`` low with read bursts outstanding
     - ``reset_mid``
   * - ``c_reset_writes_outstanding``
     - 1
     - ``aresetn`` low with write bursts outstanding
     - ``reset_mid``
   * - ``c_input_stall``
     - 1
     - ``s_axis_video_tvalid`` high with ``_tready`` low
     - ``perf_accept_lat200``
   * - ``c_output_stall``
     - 1
     - ``m_axis_video_tvalid`` high with ``_tready`` low
     - ``out_slow``
   * - ``c_irq``
     - 1
     - ``irq`` rises
     - every case
   * - ``c_shadow_write_sof_same_cycle``
     - 1
     - the write cycle of a shadow register in the cycle of a start of frame
       handled with a commit pending
     - ``meet_shadow_write_at_sof``
   * - ``c_disable_sof_same_cycle``
     - 1
     - a write cycle that clears ``CTRL.ENABLE`` in the cycle of a start of
       frame handled
     - ``meet_disable_at_sof``
   * - ``c_enable_sof_head_same_cycle``
     - 1
     - a write cycle that sets ``CTRL.ENABLE`` while a start-of-frame beat is
       at the head of the slice
     - ``meet_enable_at_sof_head``
   * - ``c_tag_commit_taken``
     - 1
     - a tagged start of frame that takes a commit whose count changes the
       judgement of its tag
     - ``meet_bad_tag_commit_at_sof``
   * - ``c_tag_commit_same_cycle``
     - 1
     - the write cycle of a COMMIT in the cycle of a tagged start of frame,
       with a count that would change the judgement of its tag
     - ``meet_bad_tag_commit_at_sof``
   * - ``c_read_write_same_cycle``
     - 1
     - a read that samples a register in the write cycle of a write to it
     - ``meet_read_write_register``
