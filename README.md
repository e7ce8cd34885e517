# Dipolog-ISP 1.2

Dipolog-ISP is a polarization image signal processor for sensors with a 2×2
micropolarizer mosaic. It takes four pixels a clock of RAW8, RAW10 or RAW12
video over AXI4-Stream, checks and crops the frame, demosaics it, forms
calibrated Stokes parameters, computes the degree and angle of linear
polarization, and writes up to five planes to memory through a 256-bit
AXI4 write master. Firmware controls it over AXI4-Lite.

```
 s_axis_video ──► dpl_fe ──► dpl_dms ──► dpl_cal ──► dpl_pol ──┬──► dpl_map ──► dpl_dma ──► m_axi
   (64-bit,       geometry   demosaic    calibrated  CORDIC    │    plane        bursts,
    4 pixels)     ROI, black             Stokes      DoLP,AoLP │    packing      ring of 3
                  level,                                       └──► dpl_sts
                  window                                            tile statistics
 s_axil ◄──► dpl_reg: shadow and active registers, table windows, statistics read-out, irq
```

This is release 1.2 (`VERSION` reads 0x00010002). The specification is
[doc/interface.rst](doc/interface.rst). The register header for software is
[sw/dpl_regs.h](sw/dpl_regs.h). Release 1.2 mends three faults of 1.1:

- `FORMAT.HALF` now acts in superpixel mode only, as specified. In bilinear
  and edge modes it moved the calibration position to (2x + x0, 2y + y0)
  and halved the statistics tiles (`half_ignored_*`).
- `STATUS.IDLE` now reads 1 after a frame whose last line has no `tlast`,
  once the frame is done, without waiting for a further `tlast` or start
  of frame (`idle_last_line_no_eol_*`).
- A W1C write to `ERR` or to `IRQ_STATUS.GEOM_ERR` in the cycle after the
  event that records a geometry code now clears the bit, and `ERR_FIRST`
  keeps its value, because a code counts from the front end's cycle
  (`meet_err_clear_at_geom_code`).

Drive `aresetn` of each block from a reset synchronizer flop on the
block's clock tree, placed beside the block: the block gates its port
readies with it directly, and "Reset and enable" in each specification
gives the arrival time that its layout is timed for.

The repository also holds two companion blocks, each usable alone and
described in its own section below: the color-polarization demosaic
`dpl_cpd_top` and the HDR merge and temporal denoiser `dpl_hdr_top`.

## Features

- AXI4-Stream video input, four 16-bit pixels a beat, RAW8, RAW10 or RAW12,
  lines of 64 to 5,376 pixels and frames of 8 to 8,192 lines, taken through
  a register slice so that no input reaches `tready` in the same cycle.
- A geometry checker that makes every frame exactly W×H: it pads short
  lines, drops long ones, closes a line without `tlast`, pads a frame cut
  short by an early start of frame, drops extra lines, and records six error
  codes with the first one's frame.
- An ROI origin at any pixel, with pad pixels that leave the pipeline
  invalid and a mirror at the last real row and column, so no real result
  uses a pad pixel.
- Saturation clamp, black level per orientation and alignment to 12 bits.
- Static defect correction from a list of up to 4,096 sorted sensor
  coordinates in two banks, walked four a beat over every sensor row, so
  one list for the sensor serves any ROI origin, and dynamic hot and cold
  detection, both replacing the pixel with the median of its eight
  same-orientation neighbours.
- Three demosaic modes: the bilinear kernel of the Stokes imaging pipeline
  paper, an edge-directed Hamilton–Adams mode with a programmable fall-back
  ratio, and superpixel at full and half resolution.
- Calibrated Stokes from a grid of up to 33×33 knots of 3×4 Q2.14 matrices
  in two banks, any spacing from 32 to 256, bilinear in sensor coordinates,
  48 multiplies a clock, and an exact ideal-matrix bypass.
- DoLP and AoLP from four normalized vectoring CORDIC lanes and a
  table-seeded Newton-Raphson reciprocal, with the floor, clamp and invalid
  codes.
- An HSV color map to RGB888 with a two-bank tone table.
- Five plane slots, each any of S0, S1, S2, DoLP8/16, AoLP8/16 or RGB.
- 16×16 tile statistics (s0 sum, DoLP sum, count above a threshold and a
  32-bin AoLP histogram weighted by DoLP), double-buffered and handed to
  firmware by publish and release.
- A 256-bit AXI4 write DMA with per-plane FIFOs, bursts of up to 16 beats
  that never cross 4 KB, oldest-first arbitration, up to 16 bursts
  outstanding, a ring of three frame buffers and frame abort on an error
  response.
- Flow control on every beat that enters the pipeline, input or pad, so no
  plane FIFO overflows whatever the ROI and the memory's pace.
- AXI4-Lite registers with a shadow set committed at the start of a frame,
  table windows that write a bank that neither a frame in the pipeline nor a
  pending commit uses (`STATUS` shows each table's writable bank and whether
  a frame still uses it, and a write to a busy bank is answered at once with
  `SLVERR` and dropped), a version register and a level interrupt.

## Build and test

You need Verilator, slang, SymbiYosys with Yosys, Python 3 with NumPy and
SciPy, a C++17 compiler, the OpenROAD flow scripts for ASAP7, and the team's
simulator, synthesis tool, router and equivalence checker, which `tools/`
names with their versions and commands.

| Command | What it does |
| --- | --- |
| `make test SEED=7` | model checks, unit testbenches, the model's transpose check, a fixed draw of 48 random configurations and the suite of `dv/tests/suite.txt`, then `make cpd-test` and `make hdr-test` |
| `make lint` | Verilator `-Wall` and slang on the shipped builds of the three blocks |
| `make elab` | the synthesis tool's elaboration check of the three blocks for latches, loops and bad drivers |
| `make coverage` | line and branch coverage of the RTL and the test plan's cover points, with Verilator, then `make cpd-coverage` and `make hdr-coverage` |
| `make formal` | the proofs of the DMA's burst accounting and the statistics forwarding, then `make formal-cpd` and `make formal-hdr` |
| `make mutants` | runs the 30 rows of the mutant table `dv/mutants/table.csv`, then `make cpd-mutants` and `make hdr-mutants` |
| `make random N=200 RSEED=1` | draws N configurations over the testbench's whole option space and runs them |
| `make dms-quality` | RMS error of bilinear and edge demosaic against the true Stokes values on synthetic scenes |
| `make pol-study` | the fixed-point study of the polarization datapath |
| `make synth` | synthesis of the full design for ASAP7 at the slow corner |
| `make pnr` | synthesis, then placement and routing of the whole block at both corners, and the report check |
| `make gl-test`, `make gl-reset` | the synthesized netlist in the simulator: one top-level test, and reset from unknown state |
| `make equiv` | equivalence of a synthesized or routed netlist (`EQ_NETLIST=`) with the RTL |

`.ci/run` installs the Python packages and runs
`make lint test elab coverage formal mutants` with as many jobs as the
machine has cores. On a clean clone with an empty HOME it took 51 minutes
on 8 cores. The 2-core time was last measured on an earlier tree, whose
`make test` takes the same time: 37 minutes under `taskset -c 0,1`, when
the same machine ran the whole job in 22 minutes on 8 cores. The
release steps (`make synth`, `pnr`, `gl-test`, `gl-reset` and `equiv`) run
outside it.
`tools/README.rst` names the tools that run each step.

The testbench binary takes the scene and configuration on its command line,
for example:

```
obj_dir/Vdpl_tb --scene malus --w 5328 --h 64 --bits 12 --mosaic 90,45,135,0 --dms edge --planes s0,dolp8,aolp8 --mem-accept 0.6 --seed 7
```

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, one module per file, with `.f` file lists (`rtl/dpl_top.f` is the whole mono block, `rtl/dpl_cpd.f` the whole color-polarization demosaic, `rtl/dpl_hdr.f` the whole HDR merge and temporal denoiser, and `rtl/dpl_shared.f` the modules that the two companion blocks share) |
| `dv/` | testbench top, C++ harness, reference model, bound checkers, unit testbenches and the test suite, with those of the color-polarization demosaic in `dv/cpd/` and those of the HDR block in `dv/hdr/` |
| `doc/` | specification, design review, test plan, fixed-point study and release sign-off |
| `syn/` | timing constraints, layout settings and memory macro models |
| `sw/` | register headers |
| `scripts/` | lint, table generators, the mutant script and the layout report reader |
| `tools/` | everything that names the team's own tools |

## Measured results

Every figure names the make target that measured it, on this repository's
default seed. The targets are those of the requirements.

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| input accepted, s0 + DoLP8 + AoLP8, memory accepting 60 %, one 5,328 × 64 frame, responses of 1 to 40 cycles | ≥ 99 % | 100.00 % in bilinear, edge and superpixel (`throughput_*`) | `make test` |
| the same with every response at 200 cycles, and spread over 150 to 250 cycles | ≥ 99 % | 100.00 % in all three modes (`throughput_resp200_*`, `throughput_resp150_250_*`) | `make test` |
| latency, bilinear, W = 5,328, full pace (8 idle cycles between lines) | ≤ 3 line periods + 256 cycles | 2.93 line periods + 256 (`latency_bilinear_100`) | `make test` |
| latency, bilinear, W = 1,024, 75 % pace | ≤ 3 line periods + 256 cycles | 2.81 line periods + 256 (`latency_bilinear_75`) | `make test` |
| latency, superpixel, W = 1,024, full and 75 % pace, full and half resolution | ≤ 3 line periods + 256 cycles | 2.61 to 2.80 line periods + 256 (`latency_super_*`) | `make test` |
| latency, edge mode, W = 1,024, full pace | ≤ 4 line periods + 256 cycles | 3.65 line periods + 256 (`latency_edge_100`) | `make test` |
| latency, five planes at half resolution, W = 1,024, full pace | ≤ 3 line periods + 256 cycles | 2.70 line periods + 256 (`latency_five_planes_half`) | `make test` |
| worst DoLP16 error inside the accuracy bounds, 8, 10 and 12 bits | ≤ 32 codes (2⁻¹¹) | 4.80, 5.00 and 4.88 codes; 7.23 over every s0 mantissa | `make pol-study` |
| worst AoLP16 error inside the accuracy bounds, 8, 10 and 12 bits | ≤ 0.05° | 0.0034°, 0.0036° and 0.0036° | `make pol-study` |
| polarization RTL against the study's fixed-point model | bit-exact | bit-exact on 200,000 vectors a seed | `make pol-unit` |
| RTL line coverage (Verilator points, after the listed exclusions) | ≥ 90 % | 99.9 % (90.6 % without the exclusions) | `make coverage` |
| RTL branch coverage | ≥ 90 % | 99.5 % (99.3 % without the exclusions) | `make coverage` |
| test plan cover points | all hit | 84 of 84 | `make coverage` |
| mutants killed or waived | 30 of 30, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived (rows 8 and 26) | `make mutants` |

`doc/pol_study.rst` describes the accuracy sweep. The top-level suite also
checks every DoLP and AoLP value against the reference model within the
specification's bounds.

### Demosaic quality

`make dms-quality` demosaics 128 × 128 synthetic scenes with the reference
model, which is bit-exact to the RTL through calibration, and gives the RMS
error against the true values over the pixels whose window crosses an edge
(every pixel of the ramp), without noise. An "s0" edge steps brightness
alone, and an "all" edge also steps DoLP and AoLP.

| Scene | s0 (LSB), bilinear / edge | DoLP, bilinear / edge | AoLP (°), bilinear / edge |
| --- | --- | --- | --- |
| vertical, s0 | 505 / 372 | 0.217 / 0.296 | 13.3 / 13.7 |
| horizontal, s0 | 505 / 394 | 0.169 / 0.176 | 33.0 / 10.8 |
| diagonal, s0 | 533 / 532 | 0.152 / 0.154 | 6.3 / 6.1 |
| vertical, all | 620 / 671 | 0.192 / 0.219 | 2.5 / 43.9 |
| horizontal, all | 620 / 565 | 0.224 / 0.290 | 27.1 / 36.6 |
| diagonal, all | 550 / 395 | 0.095 / 0.193 | 26.4 / 29.4 |
| ramp | 1.37 / 3.72 | 0.0007 / 0.0018 | 0.13 / 0.17 |

### Synthesis and layout

Synthesis for ASAP7 at the slow corner (`make synth`, 1,876 ps clock) gives
261,264 cells, 69,572 of them registers, and 127,730 µm², macros included.
Its layout estimate meets the clock with 3 ps to spare, on the calibration
unit's reciprocal path. The synthesis tool trades spare time for area once
the clock is met, so that margin is small by construction.

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| `dpl_reg` | 8,704 | 1,334 |
| `dpl_fe` | 20,135 | 29,273 |
| `dpl_dms` | 22,309 | 18,223 |
| `dpl_cal` | 92,183 | 34,317 |
| `dpl_pol` | 32,022 | 5,616 |
| `dpl_map` | 41,055 | 5,227 |
| `dpl_sts` | 17,878 | 22,914 |
| `dpl_dma` | 26,945 | 10,823 |

The memories map to 120 single-port 128 × 64 macros, 119 single-port
256 × 32 macros and 25 register-file 128 × 64 macros.

`make pnr` lays out the whole block, not unit by unit, because floorplan
and macro placement of the whole block take under a minute and the flow
completes in about 8 minutes on 8 cores. It runs the stock OpenROAD flow
scripts for ASAP7 with the router, from `syn/pnr/config.mk` and
`syn/dpl_top.sdc`, at 1,876 ps, and times every step at the slow (WC) and
fast (BC) corners.

| Result | Target | Measured (`make pnr`) |
| --- | --- | --- |
| unrouted nets | 0 | 0 |
| router DRC violations | 0 | 0 |
| ports with separate minimum and maximum delays | all | 551 of 551 |
| setup WNS / TNS, WC | ≥ 0 | +2.9 ps / 0 |
| hold WNS / TNS, WC | ≥ 0 | +77.4 ps / 0 |
| setup WNS / TNS, BC | ≥ 0 | +319.2 ps / 0 |
| hold WNS / TNS, BC | ≥ 0 | +21.9 ps / 0 |
| area, utilization | | 146,985 µm², 45.0 % |

The worst setup path at WC runs from `s_axil_wvalid` into the AXI4-Lite
port's write data register, and the worst hold path at BC from the
register block's read data to `s_axil_rdata`. Hold repair adds about
142,700 buffers.
The port delays refer to a virtual clock that takes the clock tree's
insertion delay (the neighbours' registers are clocked by the same tree),
and one latency, midway between the corners' trees, serves both corners.
Before global routing the outputs are padded for hold by 60 ps more than
the other ends, because at the fast corner each output carries the routed
tree's difference from the placement estimate against that latency.

The release checks of `doc/signoff.rst` passed on this layout. The
equivalence checker proves both the synthesized netlist and the routed
netlist (`6_final.v`) equal to the RTL from one cycle of reset, with the 264
macros compared at their pins (`make equiv`, about 3 minutes each). The
synthesized netlist leaves reset from unknown state with every control
output known, and reads `ID` and `STATUS` in the first cycles after it
(`make gl-reset`). It also passes a 64 × 8 case with all five plane slots
and statistics over two frames against the reference model, with 0
mismatches (`make gl-test`).

## Color-polarization demosaic

`dpl_cpd_top` is the first companion block. It serves sensors whose 4×4
super-pixel puts a 2×2 Bayer pattern over 2×2 micropolarizer blocks, and
it puts out s0, s1 and s2 of red, green and blue for every pixel on a
576-bit AXI4-Stream, four pixels a beat. It has its own ports, registers,
file list (`rtl/dpl_cpd.f`), specification
([doc/cpd_interface.rst](doc/cpd_interface.rst)), register header
([sw/dpl_cpd_regs.h](sw/dpl_cpd_regs.h)), reference model and testbench,
and it shares only the primitives (`dpl_fifo`, `dpl_skid`, the RAM
wrappers and `rtl/dpl_defs.vh`) with the mono block. Its geometry checker
and AXI4-Lite port are shared modules (`rtl/dpl_geom_check.v`,
`rtl/dpl_axil_port.v`) that the HDR block uses too. This is its release
1.1 (`VERSION` reads 0x00010001). It differs from 1.0 in one fault mended:
a W1C write to `ERR` or to `IRQ_STATUS.GEOM_ERR` in the cycle after the
front end handles a beat that records a geometry code now clears the bit,
and `ERR_FIRST` takes a new code only when `ERR` is empty after the clear
of the code's own cycle, as the specification's "Requests that meet"
states (`meet_err_clear_at_event`).

You can repeat the proof that moving the geometry checker and the AXI4-Lite
port into shared modules left the demosaic unchanged with `make
cpd-move-equiv`. It takes `dpl_cpd_top` from the revision before the move
with git and proves it equal to the work tree with eqy, matching both sides
at their registers and ports. The unchanged units behind unchanged parents
are kept as black boxes whose inputs are compared. All 112 partitions close
by induction, so the proof is unbounded, in about 15 s.

```
 s_axis_video ──► dpl_cpd_fe ──► dpl_cpd_win ──► dpl_cpd_interp ──► dpl_cpd_stokes ──► dpl_cpd_out ──► m_axis_stokes
   (64-bit,       geometry,      six line        sixteen           per-color         packing,          (576-bit,
    4 pixels)     black level    buffers,        channels,         s0, s1, s2,       output FIFO,       4 pixels)
                  per quadrant   7×7 window      bilinear or       white balance     space signal
                                                 superpixel
 s_axil ◄──► dpl_cpd_reg: shadow and active sets, status, errors, irq
```

### Features

- The mono block's input stream and its geometry checker's six error
  codes, with an early start of frame held in the input register slice
  while the cut-short frame is padded with its own geometry.
- A 4×4 channel map (`MAP0`, `MAP1`) that takes any permutation of the
  sixteen (quadrant, angle) codes, so every Bayer order, polarizer layout
  and readout phase works.
- Full-scale clamp with a saturated flag, black level per quadrant with a
  black-clamped flag, and alignment of RAW8 and RAW10 to 12 bits.
- Six line buffers in single-port SRAM, two beats a word, with an odd last
  beat in flops, and a border rule that reads the pixel four positions
  further in, so every channel keeps its phase for any W and H.
- Separable bilinear interpolation of all sixteen channels on the pitch-4
  lattice, exact in 12.4 with shift and add only, or superpixel output of
  one pixel per 4×4 block.
- Per-color Stokes with Gr and Gb averaged per angle, a white-balance gain
  per color in Q1.15 with 36 multiplies a clock, and round-half-up output
  codes that match the mono block's S0, S1 and S2 planes.
- Superpixel packing before the output FIFO, `tkeep` on the partial last
  beat of a line, FRAME_DONE when the frame's last beat is taken, and a
  frame barrier at the FIFO, so a commit never changes a frame in flight.

### Build and test

| Command | What it does |
| --- | --- |
| `make cpd-test SEED=7` | the model's self-test and NumPy check, the window and datapath unit testbenches, the suite of `dv/cpd/tests/suite.txt` and a fixed draw of 48 random configurations (also part of `make test`) |
| `make cpd-random N=200 RSEED=1` | draws N configurations over the testbench's whole option space and runs them |
| `make cpd-coverage` | line, branch and cover-point coverage of the block (also part of `make coverage`) |
| `make formal-cpd` | the proof of the output FIFO's accounting (also part of `make formal`) |
| `make cpd-mutants` | the 30 rows of `dv/cpd/mutants/table.csv` (also part of `make mutants`) |
| `make cpd-synth` | synthesis of the block for ASAP7 at the slow corner |
| `make cpd-pnr` | synthesis, then placement and routing of the whole block at both corners, and the report check |
| `make cpd-gl-test`, `make cpd-gl-reset` | the synthesized netlist in the simulator: two top-level cases, and reset from unknown state |
| `make cpd-equiv` | equivalence of a synthesized or routed netlist (`EQ_NETLIST=`) with the RTL |

The testbench binary is `build/cpd/obj/Vdpl_cpd_tb`, for example:

```
build/cpd/obj/Vdpl_cpd_tb --scene malus --w 5328 --h 64 --bits 12 --mode bilinear --map rggb --out-ready 0.6 --seed 7
```

### Measured results

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| input accepted, output always ready, 5,328 × 64 | ≥ 99 % | 100.00 % in bilinear and superpixel (`perf_bilinear_ready`, `perf_super_ready`) | `make cpd-test` |
| input accepted, superpixel, output ready on a random 60 % | ≥ 99 % | 100.00 % (`perf_super_ready60`) | `make cpd-test` |
| input accepted from the first output beat, bilinear, output ready on a random 60 % | ≥ 59 % | 60.06 % (`perf_bilinear_ready60`) | `make cpd-test` |
| latency, output always ready | ≤ 3 line periods + 128 cycles | 3 line periods + 17 (bilinear) and + 20 (superpixel) at W = 5,328 with lines back to back, also with 300 and 400 cycles of horizontal blanking (`perf_*_ready`, `latency_*_hblank`) | `make cpd-test` |
| model against the NumPy and SciPy recomputation | exact | exact on 200 small frames | `make cpd-test` |
| RTL line and branch coverage | ≥ 90 % | 100 % of 315 line points and 98.8 % of 258 branch points (the three missed are in the shared geometry checker), after 2 listed exclusions of that module's SOF_SPLIT logic | `make cpd-coverage` |
| test plan cover points | all hit | 46 of 46 | `make cpd-coverage` |
| mutants killed or waived | 30 of 30, at most 2 waived | 24 killed, 5 proved equivalent, 1 waived (row 20) | `make cpd-mutants` |

`make formal-cpd` proves the output FIFO's accounting at a FIFO depth of 8
with four beats in flight: no push while full, the space signal's headroom,
the packer's count and `frame_written` on the end-of-frame beat, without a
bound. The order and content of the beats, each taken exactly once, and
FRAME_DONE after the frame is in the FIFO are checked to a depth of 18
cycles only.

### Synthesis and layout

Synthesis for ASAP7 at the slow corner (`make cpd-synth`, 1,876 ps clock)
gives 66,291 cells, 12,665 of them registers, and 32,899 µm², macros
included. Its layout estimate meets the clock with 8 ps to spare, on the
path from the white-balance gain register into the Stokes products.

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| `dpl_cpd_reg` | 2,174 | 282 |
| `dpl_cpd_fe` | 1,534 | 202 |
| `dpl_cpd_win` | 12,245 | 23,444 |
| `dpl_cpd_interp` | 17,646 | 2,279 |
| `dpl_cpd_stokes` | 25,223 | 3,271 |
| `dpl_cpd_out` | 7,359 | 3,415 |

The line buffers map to 63 single-port 256 × 32 macros and the output FIFO
to 10 register-file 64 × 64 macros.

`make cpd-pnr` lays out the whole block from the same layout settings
(`syn/pnr/config.mk`) and constraints (`syn/dpl_top.sdc`) as the mono
block, at 1,876 ps, in about 8 minutes on 4 cores.

| Result | Target | Measured (`make cpd-pnr`) |
| --- | --- | --- |
| unrouted nets | 0 | 0 |
| router DRC violations | 0 | 0 |
| ports with separate minimum and maximum delays | all | 834 of 834 |
| setup WNS / TNS, WC | ≥ 0 | +94.4 ps / 0 |
| hold WNS / TNS, WC | ≥ 0 | +100.9 ps / 0 |
| setup WNS / TNS, BC | ≥ 0 | +421.8 ps / 0 |
| hold WNS / TNS, BC | ≥ 0 | +6.1 ps / 0 |
| area, utilization | | 36,678 µm², 44.0 % |

The worst setup path at WC runs from the register block's white-balance
gain into the Stokes products, and the worst hold path at BC from the
output FIFO to a `tdata` port. Hold repair adds about 27,900 buffers, most
of them at the line-buffer macros' data pins and the 576 output bits,
because the one port clock latency is about 100 ps later than the fast
corner's tree.

The equivalence checker proves the synthesized and the routed netlists
equal to the RTL (`make cpd-equiv`, under a minute each), the synthesized
netlist leaves reset from unknown state with every control output known
and reads every register's reset value (`make cpd-gl-reset`), and it passes
a bilinear 64 × 8 and a superpixel 68 × 9 case over two frames against the
reference model (`make cpd-gl-test`).

## HDR merge and temporal denoiser

`dpl_hdr_top` is the second companion block. It sits between the CSI-2
receiver and either processing block and works on the raw polarization
mosaic. The sensor repeats a cycle of one to four exposures, and the block
merges them into one linear 20.4 estimate per pixel while it averages noise
over time. Each pixel's estimate, with a confidence and a bound flag, lives
in a 32-bit state word in external memory: a frame reads the state that the
previous frame wrote and writes its own to the next buffer of a ring,
through a 256-bit AXI4 master with 40-bit addresses. The result leaves in
the input's own format, so `dpl_top` or `dpl_cpd_top` can take it, and the
state buffer of a finished frame is the full-precision result for software.
The block has its own ports, registers, file list (`rtl/dpl_hdr.f`),
specification ([doc/hdr_interface.rst](doc/hdr_interface.rst)), register
header ([sw/dpl_hdr_regs.h](sw/dpl_hdr_regs.h)), reference model and
testbench. It shares the primitives and two modules with the
color-polarization demosaic: the geometry checker (`rtl/dpl_geom_check.v`)
and the AXI4-Lite port (`rtl/dpl_axil_port.v`). This is release 1.2 of the
block, and `VERSION` reads 0x00010002. Release 1.1 mended one fault of 1.0:
an error code reached `ERR`, `ERR_FIRST`, the interrupt bits and `irq` a
cycle late, so a W1C write to `ERR` one cycle after the start of frame that
records a bad tag left the bit set and `ERR_FIRST` took the new frame
(`meet_err_clear_at_event`). A code now shows in the cycle after the cycle
that records it, as the specification states. Release 1.2 behaves as 1.1 at
its ports. Its input slice loads the skid register whenever that entry is
empty and the main entry stalls, so `s_axis_video_tvalid` drives only the
two valid flags, and the layout meets setup at the slow corner on that
input, which 1.1 missed.

```
 s_axis_video ──► dpl_hdr_fe ──► dpl_hdr_norm ──► dpl_hdr_motion ──► dpl_hdr_update ──┬──► dpl_hdr_out ──► m_axis_video
   (64-bit,       geometry,      join with the    2×2 block         merge table,       │    output FIFO,
    4 pixels,     clip, black    state, y, d, t   decisions, one    reciprocal,        │    space signal
    exposure tag) level, tags        ▲            row delay         output code        └──► dpl_hdr_wr ──► m_axi AW, W, B
                                     │                                                      state words,
                  m_axi AR, R ──► dpl_hdr_rd: state of the previous frame, credits          bursts
 s_axil ◄──► dpl_hdr_reg: shadow and active sets, status, errors, irq
```

### Features

- The mono block's input stream with an exposure tag in `tuser[2:1]` on
  the start-of-frame beat, or counted exposures with a sync on a commit,
  and a bad-tag error that passes every state through.
- The shared geometry checker with the six error codes, and a start of
  frame handled in two steps: the frame's set and its first state read
  start at once, and the beat waits in the input slice until its state is
  in the block.
- Clip flag against `CLIP_LEVEL`, black level per 2×2 phase and alignment
  of RAW8 and RAW10 to 12 bits.
- A per-pixel gain (Q8.8) per exposure into unsigned 20.4, weights per
  exposure and level, and a noise table for the motion threshold.
- A motion decision per 2×2 block with any grid phase, half blocks at the
  edges and pad pixels taking no part, made with two single-port row
  buffers and a one-row delay.
- The merge table with lower bounds that keep the largest bound seen, and
  an estimate update by a generated reciprocal table and a 25 × 17 product
  in two stages.
- Output codes shifted, rounded half up and clamped to 12 or 16 bits, with
  the full-scale code for a lower bound, and an output enable taken at a
  frame start, so a disabled output never holds the block back.
- State buffers in a ring of two or three, read and written in bursts of up
  to 16 words that never cross 4 KB or a row end, up to 16 bursts
  outstanding each way, a read error marking its words as no estimate and a
  write error forcing a restart.
- A frame barrier, so no frame reads a state word before the frame that
  wrote it has its last response.

### Build and test

| Command | What it does |
| --- | --- |
| `make hdr-test SEED=7` | the model's self-test and NumPy check, the motion, update and state unit testbenches, the suite of `dv/hdr/tests/suite.txt` and a fixed draw of 36 random configurations (also part of `make test`) |
| `make hdr-random N=200 RSEED=1` | draws N configurations over the testbench's whole option space and runs them |
| `make hdr-quality` | convergence, noise reduction, clipped pixels and moving scenes on scene sequences from a sensor model, run on the reference model |
| `make hdr-coverage` | line, branch and cover-point coverage of the block (also part of `make coverage`) |
| `make formal-hdr` | the proofs of the read credits, the write burst accounting, admission and the frame barrier (also part of `make formal`) |
| `make hdr-mutants` | the 30 rows of `dv/hdr/mutants/table.csv` (also part of `make mutants`) |
| `make hdr-synth` | synthesis of the block for ASAP7 at the slow corner |
| `make hdr-pnr` | synthesis, then placement and routing of the whole block at both corners, and the report check |
| `make hdr-gl-test`, `make hdr-gl-reset` | the synthesized netlist in the simulator: one top-level case, and reset from unknown state |
| `make hdr-equiv` | equivalence of a synthesized or routed netlist (`EQ_NETLIST=`) with the RTL |

The testbench binary is `build/hdr/obj/Vdpl_hdr_tb`, for example:

```
build/hdr/obj/Vdpl_hdr_tb --scene moving --w 5328 --h 64 --expo-count 3 --tagged --mem-accept 0.6 --mem-latency 200 --frames 3 --seed 7
```

### Measured results

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| input accepted, 5,328 × 64, memory accepting and answering on a random 60 %, responses of 1 to 40 cycles | ≥ 99 % | 100.00 % in the restart frame, 99.96 % in steady frames (`perf_accept_lat40`); tagged, four exposures: 100.00 % and 99.97 % (`perf_accept_tagged`) | `make hdr-test` |
| the same with every response at 200 cycles | ≥ 99 % | 100.00 % in the restart frame, 99.75 % in steady frames (`perf_accept_lat200`) | `make hdr-test` |
| latency, output always ready | ≤ 2 line periods + 256 cycles | 1 line period + 59 cycles at W = 5,328 with lines back to back (`latency_wide`), 1 line period + 48 at W = 2,048 with 300 cycles of horizontal blanking (`latency_hblank`) | `make hdr-test` |
| model against the NumPy recomputation of merge and motion | exact | exact on 60 ten-frame sequences | `make hdr-test` |
| static scenes, worst converged error | ≤ 1.0 σ of the best exposure below its clip | 0.52 σ (gains 1, 8), 0.55 σ (gains 1, 4, 16) | `make hdr-quality` |
| noise reduction after 32 frames against the filter's theory | ratio within 1 ± 0.074 | dark 2.89× (theory 2.91×) and bright 3.99× (4.00×) with two exposures, 2.67× (2.69×) and 3.16× (3.16×) with three | `make hdr-quality` |
| pixels clipped in every exposure, frames off the full-scale code | 0 | 0 of 144 frames | `make hdr-quality` |
| moving scenes, pixels more than one exposure cycle behind, blocks split by the decision | 0 | 0 and 0 in both grid phases tried | `make hdr-quality` |
| RTL line and branch coverage | ≥ 90 % | 100 % of 522 line and 434 branch points, after 4 listed exclusions | `make hdr-coverage` |
| test plan cover points | all hit | 74 of 74, and 95 of the unit checkers' 96 (1 listed as unreached) | `make hdr-coverage` |
| mutants killed or waived | 30 of 30, at most 2 waived | 27 killed, 3 proved equivalent, none waived | `make hdr-mutants` |

`make formal-hdr` proves without a bound, by k-induction or PDR, the
reader's outstanding count, FIFO reservation and state credits, the
writer's outstanding count, W beats after their AW, responses and the
frame's done pulse only with every burst answered, the front end's
admission with a credit and space, and the frame barrier of the register
unit and the writer together. The reader's data order and the writer's
WLAST and beat count per frame are checked to a depth of 20 cycles, on small
sizes (the known issues give the assumptions). The proofs take about 100 s.

### Synthesis and layout

Synthesis for ASAP7 at the slow corner (`make hdr-synth`, 1,876 ps clock)
gives 48,869 cells, 11,751 of them registers, and 44,343 µm², macros
included. Its layout estimate meets the clock with 6 ps to spare, on a path
in lane 3 of the update unit (`q_reg` to `low_reg`). Synthesis trades spare
time for area once the clock is met, so this margin moves with the whole
netlist.

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| `dpl_hdr_reg` | 6,715 | 859 |
| `dpl_hdr_fe` | 1,653 | 214 |
| `dpl_hdr_rd` | 4,260 | 2,847 |
| `dpl_hdr_norm` | 7,722 | 1,024 |
| `dpl_hdr_motion` | 10,692 | 35,573 |
| `dpl_hdr_update` | 10,634 | 1,407 |
| `dpl_hdr_wr` | 6,059 | 1,805 |
| `dpl_hdr_out` | 1,049 | 609 |

The motion unit's row buffers map to 99 single-port 128 × 64 macros, the
read unit's FIFO to 8 register-file 128 × 64 macros, and the write and
output FIFOs to 6 register-file 64 × 64 macros (4 and 2).

`make hdr-pnr` lays out the whole block, not unit by unit, although it is
past 40,000 cells, because the flow completes in 4 to 9 minutes on 4 cores.
It uses the same layout settings (`syn/pnr/config.mk`) and constraints
(`syn/dpl_top.sdc`) as the other two blocks, at 1,876 ps. The table below
is of release 1.2, laid out in about 4.5 minutes.

| Result | Target | Measured (`make hdr-pnr`) |
| --- | --- | --- |
| unrouted nets | 0 | 0 |
| router DRC violations | 0 | 0 |
| ports with separate minimum and maximum delays | all | 924 of 924 |
| setup WNS / TNS, WC | ≥ 0 | +73.6 ps / 0 |
| hold WNS / TNS, WC | ≥ 0 | +91.6 ps / 0 |
| setup WNS / TNS, BC | ≥ 0 | +446.4 ps / 0 |
| hold WNS / TNS, BC | ≥ 0 | +31.2 ps / 0 |
| area, utilization | | 50,116 µm², 43.5 % |

The worst setup path at WC runs inside the normalization unit (lane 2,
`fields_round_reg` to `d_out_reg`), and the worst hold path at BC from a
motion-unit register to a data pin of a row-buffer macro. The input path
from `s_axis_video_tvalid` to the slice's valid flag has 503 ps to spare at
WC. Hold repair adds about 31,800 buffers.

For release 1.2 the equivalence checker proves both the synthesized and the
routed netlist equal to the RTL (`make hdr-equiv`, 37 s and 34 s, 113
macros compared at their pins). The synthesized netlist
leaves reset from unknown
state with every control output known and reads every register's reset
value, with `ID` read in the first cycle (`make hdr-gl-reset`, which also
passes on the routed netlist), and it passes a moving 68 × 9 case with
grid phase (1, 1), two exposures and memory accepting on a random 60 % of
cycles over four frames against the reference model, with 0 mismatches in
612 output beats and 324 state words (`make hdr-gl-test`).

## Known issues

Each line is a missed target, a check not yet run or a weakness found by a
test, a probe or by reasoning. None of them is known data corruption or a
hang in the specified range of operation.

- `make formal` proves the DMA's outstanding-burst accounting without a
  bound, at one plane slot and four outstanding bursts. Its properties that
  relate the contents of two queues (WLAST against AWLEN, progress of the
  data channel, the per-entry burst counts and the frame tags) are checked
  to 21 cycles only, because unbounded runs ended undecided after 10 to 20
  minutes. The statistics forwarding is proved without a bound at 2 × 16
  tiles with narrow sums, for frames that start after the previous one has
  left the accumulator. Back-to-back frames and the bound on the statistics
  window's read wait are checked in simulation only.
- Four rows of the mutant table are not killed by a test. Two are waived as
  equivalent by reasoning (rows 8 and 26, with their reasons in the table),
  and two are proved equivalent by `make formal-mutant-25` and
  `make formal-mutant-28`, which `make mutants` runs. The proof of row 28
  runs on the statistics accumulator with the shipped sizes, which the
  target checks against `rtl/dpl_sts.v` before it proves.
- Edge mode, as specified, interpolates across an edge where polarization
  changes: on a vertical edge that steps DoLP and AoLP its AoLP RMS error is
  43.9° against 2.5° for bilinear, it clamps DoLP on up to 297 pixels of a
  128 × 128 frame against 5, and on a smooth ramp its s0 error is 3.72 LSB
  against 1.37 (`make dms-quality`).
- The latency of edge mode and of five planes at half resolution is
  measured at W = 1,024 only (`latency_edge_100`,
  `latency_five_planes_half`). No case measures it at W = 5,328.
- Input acceptance at W = 5,328 falls once write responses take more than
  about 300 cycles: 88.0 % at 350 cycles and 84.2 % with responses spread
  over 200 to 400 cycles (`throughput_resp350_edge`,
  `throughput_resp200_400_bilinear`, `make test`). The target, at a
  200-cycle response, is met.
- At W = 64, 16 outstanding bursts cover a 200-cycle response only at about
  42 % of the full input rate, as the specification states. No target
  applies there.
- With x0 not a multiple of 4 and lines back to back, a line takes W/4 + 1
  cycles, because the pad tail and the next line's dropped beats share a
  cycle. That is 0.075 % of the input rate at W = 5,328 and about 6 % at
  W = 64.
- A table bank stays busy until the last frame that uses it has left the
  pipeline. For the older of two frames that is about y0 + 4 line periods,
  or about 20 ms at the largest frame with a large y0. After a commit that
  selects the other bank it is the frame accepted last, which also needs the
  rest of its input. A write in that time is dropped with `SLVERR`, and the
  whole table must then be loaded again, so firmware polls the busy bit and
  the writable-bank field before a load. The defect list stays busy by the
  same rule, although the older frame's walk has already ended.
- No case changes the enabled planes while an older frame drains under slow
  memory. The space signal counts every plane FIFO, and the FIFO overflow
  assertion runs in every case.
- The layout's port timing uses one port clock latency for both corners,
  midway between the corners' clock trees, so each corner's port paths are
  timed against a latency up to about 160 ps from its own tree. Hold at the
  fast corner has 21.9 ps to spare in the mono block and 6.1 ps in the
  color-polarization demosaic, with the outputs padded 60 ps more than the
  other ends before global routing, and 31.2 ps in the HDR block, which
  takes the same padding. Hold repair adds about 142,700
  buffers to the mono block, about 27,900 to the color-polarization
  demosaic and about 31,800 to the HDR block, most of them at
  macro data pins and ports. Setup at the slow corner has 2.9 ps to spare
  in the mono block, on the input path from `s_axil_wvalid`, whose hold
  padding at the slow corner lengthens it. `aresetn` reaches the port
  readies through the reset's buffer tree, which the specification's
  combinational gating needs.
- Synthesis merges the per-coefficient copies of the calibration unit's
  reciprocal, fraction and offset registers, so one register drives all 12
  multipliers, and that path is the latest in synthesis.
- The netlist test (`make gl-test`) runs one case in two-state simulation
  from a random start and without delays, and no simulation of the routed
  netlist has been run. The equivalence proofs assume a run that starts
  with reset. Refuting a planted fault takes far longer than a proof: two
  swapped `s_axil_rdata` bits were refuted after about 29 minutes, and a
  gate fault in the DMA, in a job without the reset cycle, ended undecided
  at the 3,600 s budget. An undecided run fails the check.
- The register checkers of the mono block and the color-polarization
  demosaic compare every read of `ERR`, `ERR_FIRST` and `IRQ_STATUS` with
  the register and the codes of its sampling cycle, but no case reads one
  of them in the cycle in which a code is reported, so a read path that
  leaves out that cycle's code passes both suites. The mono checker takes
  the `FRAME_DONE` event from the register unit's own done signal, and its
  front-end checker does not tie each geometry code to the cycle of the
  beat that records it, as the companion blocks' checkers do.
- The coverage figures come from the top-level suite only; the unit
  testbenches are not merged in. Line coverage is 90.6 % before the
  exclusions of `dv/coverage/exclusions.txt`, most of which is the
  calibration reciprocal table, of which a frame reads one entry.
- The cover point of bursts cut at a 4 KB boundary judges from the burst's
  own address and length, so it also counts a line whose last, short burst
  ends on the boundary.
- The testbench refuses `--reset-mid` together with any other mid-run
  event, aims `--err-resp` at frames 1 to 3 only, and skips the whole frame
  in the check against the true Stokes values when geometry padding falls
  inside the real area. The random draw does not use
  `--reload-after-commit`, `--busy-write`, `--load-pending`, `--reset-sweep`,
  `--meet` or the `kept` defect pattern.
- Reserved `FORMAT.LAYOUT` values (not a permutation) keep the geometry and
  the writes, but the plane values are undefined.
- Color-polarization demosaic: `FRAME_COUNT` never wraps in a case. The
  smallest frame takes about 143 cycles, so 65,536 frames take about 9.4
  million cycles, about 13 minutes in the simulator, beyond the suite's
  300 s a case.
- Color-polarization demosaic: the testbench refuses more than one mid-run
  event, and a geometry fault counts as one, so no case runs a fault with a
  disable, an enable or a commit around it. It also refuses a fault
  together with an early commit, and the latency target with any event or
  fault. H = 8,192 runs at W = 64 only, and the largest frame
  (5,376 × 8,192) is not simulated.
- Color-polarization demosaic: `make formal-cpd` checks the order and
  content of the output FIFO's beats and FRAME_DONE after the frame is in
  the FIFO to 18 cycles only, because unbounded runs did not converge in
  about 10 minutes, and it compares one data bit and both flags of each
  pixel, which move under the same enables as the other bits.
- Color-polarization demosaic: mutant row 20 is waived. It reads two bits
  past the top of `act_width` in a difference stored in 10 bits, so it
  equals the original under the language rules and in simulation, but the
  open equivalence front ends read the out-of-range select as unknown and
  can't prove it.
- Color-polarization demosaic: Verilator counts 311 line and 248 branch
  points in the block, one per block of statements, so its 100 % is a
  coarse measure. The unit testbenches are not merged into the figures.
- The two companion blocks share the geometry checker and the AXI4-Lite
  port (`rtl/dpl_geom_check.v`, `rtl/dpl_axil_port.v`), but these and the
  demosaic's line buffer still repeat the mono block's logic, and the
  demosaic testbench's AXI4-Lite driver repeats the mono harness's, because
  the mono block keeps its released modules.
- HDR merge and temporal denoiser: `make formal-hdr` proves without a
  bound the reader's outstanding count, FIFO reservation and credits, the
  writer's outstanding count, W after AW, responses and `wr_frame_done`
  only with every burst answered, the front end's admission and one start
  of frame per barrier, and the barrier of the register unit and the
  writer together. The unbounded reader proof assumes rows of an even beat
  count and a next start of frame only once the reader is idle, and the
  unbounded writer and barrier proofs assume that the write FIFO is never
  offered a word while full. The data order and content of the reader,
  rows of an odd beat count, WLAST on each burst's last beat, the frame's W
  beat count and the write FIFO under the real space rule are checked to a
  depth of 20 cycles only, on frames of at most 124 pixels and 4 rows, so
  they never fill the read FIFO or reach 16 outstanding bursts. That no
  frame reads a buffer before its writer's last response follows from the
  barrier proof and the reader's rule that it reads only after
  `frame_start`, which are proved in two models.
- HDR merge and temporal denoiser: the moving-scene check of `make
  hdr-quality` counts a lower bound at or below the true radiance as
  current. That rule was set after the first run, which counted such
  bounds as behind and failed on 700, 420, 408 and 423 pixel-frames: a
  clipped sample in a block that moved turns a good estimate into a lower
  bound, as the merge table specifies. The static ramp leaves out the five
  or six columns between those that converge and those that clip in every
  exposure, where only some samples of the shortest exposure clip.
- HDR merge and temporal denoiser: the testbench repeats parts of the
  color-polarization harness (the AXI4-Lite driver, the reset and
  first-access sequence and option parsing) in `dv/hdr/tb/` instead of
  sharing them. It shares the stream driver with its six faults and the
  random source.
- HDR merge and temporal denoiser: the testbench refuses a geometry fault
  together with a mid-run event other than `--early-commit`. Like the
  color-polarization demosaic's, it has no option that ends the input on a
  faulty last line, so that input is reached only through a long vertical
  blanking (`idle_last_line_noeol_*`). The random draw gives a fault on the
  last line followed by a blanking in which the block goes idle in about
  one draw of 400, and the fixed draw of `make hdr-test` contains none. The
  netlist test has no cover module, so its model records codes 3 and 4
  when a start of frame is handled instead of when it is first seen, which
  its one clean case never meets.
- HDR merge and temporal denoiser: at W = 64 the steady frames of
  `latency_narrow` accept 96.8 % of valid cycles with 600 cycles of
  vertical blanking. No target applies at that width.
- HDR merge and temporal denoiser: `FRAME_COUNT` never wraps in a case, for
  the reason given for the color-polarization demosaic.
- HDR merge and temporal denoiser: one cover point of the unit checkers is
  not reached by any case, with its reason in
  `dv/hdr/coverage/unreached.txt`: a frame end at the head of the output
  FIFO while output-off frames are still released behind an earlier one.
  Every cover point of the test plan is hit.
- HDR merge and temporal denoiser: mutant runs build each mutant's harness
  from the live `dv/` sources, so a run while the testbench is being edited
  can build a broken harness and count its crash as a kill. The recorded
  results come from runs on a tree that did not change under them.
