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
holds a start-of-frame beat and the beats behind it until then. No
expected value is taken from the block: the cycle only orders the model's
inputs.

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
   * - each of the six geometry faults, followed by clean frames
     - ``fault_*``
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
       mid-frame, the output off
     - ``disable_mid``, ``enable_mid``, ``out_toggle_mid``, ``out_off``
   * - a read error response in mid-frame and on the frame's last row, a
       write error response, also on a frame's last burst and in a restart
       frame
     - ``read_error_*``, ``write_error*``
   * - memory stalls of 3,000 cycles on each channel, slow random memory
     - ``mem_stall_*``, ``mem_slow_random``
   * - COMMIT written over a window of cycles around each start of frame
       handled
     - ``commit_sweep*``
   * - reset with reads and writes outstanding and in the flush
     - ``reset_mid*``, ``reset_flush``
   * - 8, 10 and 12-bit input and the reserved code, black levels above the
       signal, clip levels of 0 and above full scale, wide output, the
       largest shift, zero and full weights, C_MAX = 0, the largest noise
       threshold, lanes at 0xFFFF
     - ``bits_*``, ``clip_*``, ``black_*``, ``out_*``, ``weights_*``,
       ``noise_*``, ``flat_*``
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

A reset is followed by a new configuration and at least one whole frame.
The frames cut by a reset are not compared.

Random configurations
~~~~~~~~~~~~~~~~~~~~~

``dv/hdr/tests/random_configs.py`` draws the harness's whole option space:
scene, geometry (including values that clamp), bits, phase, black and clip
levels, exposure count 0 to 7 in either mode with FIRST and SYNC, C_MAX,
gains, weight and noise tables, output shift, width and enable, ring,
base and stride, input, output and memory pacing, memory stalls, and at
most one fault, mid-run event or error response. A draw whose estimated
length passes the budget is drawn again. A combination that the harness
can't check is refused with a message, and a refusal fails the draw, so
the generator draws none. Known failing draws can be listed by name in
``dv/hdr/tests/known_issues.txt``.

What is not run
~~~~~~~~~~~~~~~

* A shadow register write, a disable or an ``OUT_ENABLE`` write in the cycle
  of a start of frame, an ``ENABLE`` write with a start of frame at the head
  of the slice, a W1C write in the cycle of the event that sets the bit,
  and a read and a write of one register in one cycle are not aimed. The
  harness feeds such meetings to the model in the stated order when they
  happen by chance.
* Before a disable in mid-frame the harness holds the input until the
  memory is quiet, so that the input slice is empty, because a beat in the
  slice is dropped by the block but was already given to the model.
* ``FRAME_COUNT`` and ``STATUS.FRAME`` do not wrap in any case.

Cover points
------------

The cover points are ``cover property`` statements in
``dv/hdr/checkers/dpl_hdr_cover.sv``, bound to ``dpl_hdr_top``. They see its
ports and ``fe_sof_take`` alone. Each point must be hit at least once, and
the suite case named is one that reaches it.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Name
     - Meaning
     - Suite case
   * - ``c_sof_take``
     - the front end handles a start of frame
     - every case
   * - ``c_commit_sof_same_cycle``
     - a COMMIT write taken in the cycle in which the front end handles a
       start of frame
     - ``commit_sweep``
   * - ``c_commit_cycle_before_sof``
     - a COMMIT write taken in the cycle before
     - ``commit_sweep``
   * - ``c_commit_cycle_after_sof``
     - a COMMIT write taken in the cycle after
     - ``commit_sweep``
   * - ``c_read_error``
     - a read beat with SLVERR or DECERR taken
     - ``read_error_mid``
   * - ``c_write_error``
     - a write response with SLVERR or DECERR taken
     - ``write_error``
   * - ``c_reads_outstanding_16``
     - 16 read bursts outstanding
     - ``mem_stall_r``
   * - ``c_writes_outstanding_16``
     - 16 write bursts outstanding
     - ``mem_stall_b``
   * - ``c_read_and_write_stalled``
     - a read and a write address both waiting for ready
     - ``mem_slow_random``
   * - ``c_reset_reads_outstanding``
     - ``aresetn`` low with read bursts outstanding
     - ``reset_mid``
   * - ``c_reset_writes_outstanding``
     - ``aresetn`` low with write bursts outstanding
     - ``reset_mid``
   * - ``c_input_stall``
     - ``s_axis_video_tvalid`` high with ``_tready`` low
     - ``perf_accept_lat200``
   * - ``c_output_stall``
     - ``m_axis_video_tvalid`` high with ``_tready`` low
     - ``out_slow``
   * - ``c_irq``
     - ``irq`` rises
     - every case

The units' own cover points (tags, grid phases, half blocks, merge rows,
restart causes, bursts cut at 4 KB and at a row end, full FIFOs) are in
their checkers in ``dv/hdr/checkers``.
