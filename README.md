# Eyebright-PPR

Eyebright-PPR is a calorimeter trigger-tower preprocessor block in Verilog-2005.
Every bunch crossing (15 cycles of the 600 MHz core clock) it filters,
identifies, calibrates and frames the samples of 240 channels (60 in the small
build) at a fixed latency, and a triggered raw-sample readout ships a window of
samples and results for every Level-1 accept.

Release 1.5, which adds lossless compression of readout events to release
1.4 (local-maximum cluster seeding over the jet elements, with trigger objects
on the output port `m_object_data`), release 1.3 (an 80 MHz oversampled input
mode with sub-crossing timing), release 1.2 (coefficient sets switched by
bunch-train position) and release 1.1 (per-bunch-position pedestal
correction). With it every item of the later work in the requirements is
built. The ID register reads version 1.5 (major 1, minor 5), and the
`registers` test checks it.

```
 s_lane_data (16 lanes x 16 bit)
      |
 +----v------------------------------------------------------+
 | eb_slice x NUM_SLICES (15 channels each, lockstep)        |
 |  eb_align -> eb_playback -> eb_ped -> eb_fir -+-> eb_peak  |
 |                                |             |             |
 |                                +-> eb_sat    +-> eb_cal    |
 |                                     |           ^           |
 |                  eb_peak, eb_sat -> eb_decide --+           |
 |  eb_bunch_ped: correction table, into eb_fir's clip        |
 |  eb_fir: four coefficient sets, chosen by the tag's set    |
 |  eb_spy (sample or result words)                           |
 |  odd slices: eb_subtime, time from y'[n-1], y[n], y'[n]    |
 |  (y[n] and the candidate come over the pair link)          |
 +---+-----------------------------+-------------------------+
     | sample words (offset 24)    | result words, tower ET (offset 79)
     |                             +------> eb_sum -+----------> eb_frame -> m_tower_data
     |                             |                |              ^      -> m_jet_data
     |                             |                +-> eb_cluster +      -> m_object_data
     v                             |                                      -> m_lane_sof
 eb_readout <----------------------+
  pipeline memory, accept queue, copy engine, derandomizer,
  zero suppression, record encoder and bit packer -> m_axis_* (64 bit), busy

 eb_timing: counters, BCR/ECR, commit, bunch pattern, test pulses, accepts,
            train position, coefficient set and mode of every crossing
 eb_slice_array: the slices, their pair links, the read and table paths
 eb_tag_chain: timing tag delayed to every stage
 eb_regs: AXI4-Lite (s_axil_*), configuration bus, status, rate meters, irq
 eb_bunch_learn: learns the correction tables, one channel at a time
```

## Features

- Two builds from one parameter: `NUM_SLICES=16` (240 channels, 12 tower lanes,
  4 jet-element lanes) and `NUM_SLICES=4` (60 channels, 3 and 1 lanes).
- Lane lock to the frame marker, skew of 0 to 14 cycles, even parity with
  per-channel masking and sticky flags, coarse delay of 0 to 15 crossings.
  Every sample up to the second crossing after the first BCR after reset is
  masked, so the crossing that this BCR cuts short never pairs a result with
  another channel.
- Pedestal subtraction with a tracker on empty crossings, five-tap filter with a
  split multiply, peak finder, saturation identification with veto, a
  programmable decision table and final veto, calibration to 10-bit ET.
- Cluster seeding over the jet elements: every local maximum above
  SEED_THRESHOLD (strictly above its lower-numbered neighbours, at least its
  higher-numbered ones) becomes a trigger object with its row, the 3x3 cluster
  ET and a saturation bit, sent on one object lane per jet column (up to eight
  objects a column, in row order) in the same frames as the other lanes.
- 2x2 jet elements and a 24-bit crossing total, 15-word frames with CRC-16,
  header of crossing n exactly 105 cycles after its channel-0 input word.
- Readout of 1 to 7 samples plus the result word per channel, 16-deep accept
  queue and a 64-entry overflow-run FIFO that give every accept its own event
  in accept order up to one stated limit (LOST_COUNT counts beyond it),
  data-lost detection, zero suppression, AXI4-Stream with busy.
- Bunch-position pedestal correction: per slice a table of 15 channels by
  4,096 crossing numbers of signed 13-bit corrections in ten fakeram7_2048x39
  macros, subtracted from the filter sum before the clip when a channel's apply
  and installed bits are set. One learning engine learns one channel at a time
  over 2^k orbits (k up to 12), installs the rounded per-position means at an
  orbit boundary, and discards a gate on a crossing-number restart, a setup
  change, a masked, test-pulse or played-back sample, or a cleared learn bit.
  Software reads and writes the tables through TABLE_ADDR and TABLE_DATA.
- Coefficient sets switched by bunch-train position: four sets of the five
  filter coefficients per channel, and a set map (SET_LIMITS) that gives every
  crossing a set from its train position (0 for an empty crossing, else one
  more than the crossing before, up to 255). The readout event header carries
  the set of the central crossing. The learning engine
  starts a gate only where the positions repeat from orbit to orbit, and a new
  set map, or a pattern commit under one, restarts the correction tables.
- Oversampled input mode (INPUT_MODE): lanes work in pairs, the even lane with
  the on-time samples and the odd lane with samples 12.5 ns later. The even
  slice identifies and calibrates as before, and the odd slice sends, for every
  pulse its primary identifies, a time word with the vertex of the parabola
  through three filter outputs, rounded to 25/16 ns and limited to ±8 units,
  from a pipelined restoring division in `eb_subtime`. Partner channels stay
  out of the sums and rate meters, frames flag oversampled crossings, and the
  event header carries the mode and set of the central crossing.
- Lossless compression of readout events (READOUT_CONFIG bit 17, stamped on
  every accept with the other readout settings): each record is coded on its
  own with the shortest of 14 Rice options on the differences of its samples
  or verbatim, at most 4 bits longer than its uncompressed form, and the
  records of an event leave as one bit stream. A nine-stage encoder
  (`eb_comp_encoder`) takes one record per cycle and a bit packer
  (`eb_comp_pack`) with a registered hold sends at most one beat per cycle.
  The event header (format version 4) carries the compress bit and the trailer
  the record count.
- A reset tree of two register stages per unit. `rst_n` reaches only the
  tree and the gates that close the transfer ports while a reset passes, and
  the output lanes, `busy`, `irq` and `tp_fire` leave from registers.
- AXI4-Lite register file with shadow registers committed at the orbit
  boundary, bunch-pattern RAM, test-pulse sequencer, spy and playback memories,
  per-channel rate meters. The C header is `sw/eb_regs.h`.

The ports, registers and formats are specified in `doc/interface.rst`, the
unit split in `doc/design.rst`, the tests in `doc/verification_plan.rst` and
the design review in `doc/design_review.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is

    make lint test test-second elab coverage formal mutants

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` runs
every self-checking test (unit tests, the top-level tests on both builds, the
target measurements and the model cross-check) and prints the pass and fail
count, `make test-second` runs the top-level tests of the small build again in
the second simulator from a random initial state, and `make elab` checks the whole design with the synthesis elaboration
rules (no latches, loops, undriven or multiply driven nets). `make coverage`
measures line and branch coverage of the RTL, `make formal` runs the
SymbiYosys proofs and `make mutants` the mutation runs, which plant every row
of a testbench behind a run-time select in one copy of `rtl/` and build that
testbench once for all its rows. Goals given together
run their checks side by side in one pool of `JOBS` job slots (every core
unless set), the longest first, and each goal then prints its own summary.
Simulation builds compile through ccache where it is installed. Outside CI, `make
synth` synthesizes both builds, `make pnr` lays out the units one by one,
proves each routed netlist equal to its RTL and runs the synthesized netlists
from unknown values (a reset run of each, and the top-level smoke test on the
small build's netlist), and
`make bcid-study` reruns the study that chose the identification settings. Which tool
runs each step, and the tool versions, are in `tools/README.rst`.

The layout is: `rtl/` (RTL and file lists `eb.f`, `eb_sim.f`), `dv/` (unit
testbenches, the top-level testbench, the C reference model, bound checkers,
scripts and test inputs), `doc/`, `syn/` (constraints and layout settings),
`formal/`, `sw/` and `tools/`.

## Measured results

All figures are in `doc/results.rst`, with the test that measured each.

| Target | Requirement | Measured | Make target (test) |
|---|---|---|---|
| Latency | ET within 8 crossings (120 cycles) of its peak sample's input word | at most 115 cycles, ET of crossing n always in the frame of crossing n (header at T0(n)+105), both builds | `make test` (`latency_small`, `latency_large`) |
| Readout throughput | no accept lost, busy under 1 % of crossings | small 2,606 of 2,606 accepts, busy 0 %; large 546 of 546, busy 0 %; with compression the same, record beats 0.453 (small) and 0.448 (large) of the uncompressed form; with uniform random codes (no target) 497 of 497 and 141 of 141 accepts, busy 0 % | `make test` (`throughput_small`, `throughput_large`, `throughput_comp_*`, `throughput_incompressible_*`) |
| Efficiency, unsaturated | at least 99.5 %, amplitudes uniform from 10 sigma to saturation at random phase (PF-03) | 99.967 % (small), 99.963 % (large); the Identification settings study gives 92.08 % at 10 to 15 sigma and 98.521 % for a log-uniform spectrum | `make test` (`efficiency_unsat_*`) |
| Efficiency, unsaturated, train baseline | at least 99.5 %, PF-03 population and phase | with the learned correction 99.908 % (small), 99.925 % (large); without it 89.108 % and 88.488 % | `make test` (`efficiency_bunch_*`) |
| Efficiency, saturated | at least 99 %, amplitudes log-uniform from 1.5 to 50 times saturation at a tuned phase of -7 ns with ±5 ns jitter (PF-04) | 99.405 % (small), 99.495 % (large); at random phase the Identification settings study gives 81.103 % | `make test` (`efficiency_sat_*`) |
| Efficiency, unsaturated, four coefficient sets across trains | at least 99.5 %, PF-03 population and phase | 99.930 % (small), 99.922 % (large); against the crossing nearest the pulse maximum away from set changes 99.924 % and 99.937 % | `make test` (`efficiency_sets_unsat_*`) |
| Efficiency, saturated, four coefficient sets across trains | at least 99 %, PF-04 population and phase | 99.700 % (small), 99.680 % (large); against the crossing nearest the pulse maximum away from set changes 99.400 % and 99.362 % | `make test` (`efficiency_sets_sat_*`) |
| Efficiency, unsaturated, oversampled mode (primary channels) | at least 99.5 %, PF-03 population and phase | 99.932 % (small), 99.938 % (large) | `make test` (`efficiency_os_unsat_*`) |
| Efficiency, saturated, oversampled mode (primary channels) | at least 99 %, PF-04 population and phase | 99.395 % (small), 99.345 % (large) | `make test` (`efficiency_os_sat_*`) |
| Latency, oversampled mode | as above | at most 115 cycles (primaries 95 to 112, partner time words 98 to 115), every ET and time word in the frame of its own crossing, header at T0(n)+105 in both modes | `make test` (`latency_os_small`, `latency_os_large`) |
| Time resolution, oversampled mode | no figure set (printed only) | bias 0.348 ns, RMS 0.837 ns over 19,981 timed pulses (large); 0.343 ns and 0.840 ns (small); per sixteenth of a crossing in `doc/results.rst` | `make test` (`time_resolution_*`) |
| Clock | 600 MHz at the ASAP7 slow corner | synthesis met on both builds on the current RTL (large 18 ps, small 3 ps); `eb_regs` and `eb_timing` laid out again after the table-address and test-pulse repairs, and the small build's reset run and top-level smoke test on its netlist: both routed with no DRC violation, met setup and hold at WC and BC (`eb_timing` 9.3 ps and `eb_regs` 10.2 ps hold at BC), proved equal to their RTL, reset runs and the netlist smoke test passing; the layouts of `eb_readout`, `eb_bunch_ped`, `eb_slice` and `eb_slice_odd` are those of release 1.5 (thinnest `eb_slice_odd` 11.9 ps hold at BC, `eb_readout` 44.0 ps setup at WC), the other layout runs those of releases 1.4 (thinnest `eb_frame` 3.7 ps hold at BC) and 1.3 | `make synth`, `make pnr` |
| Coverage | 90 % of lines and branches, every plan cover point | line 100 %, branch 100 %, 84 of 85 cover points hit and one excluded (the bent plateau needs two columns, and coverage is measured on the small build), six line and branch exclusions, each with its reason | `make coverage` |
| Invariants | every accept one event, in order; one identification per veto window; frame content of its crossing | all three proved, the veto window also for an even and an odd slice joined by the pair link with the mode free; the readout order without a bound in two halves that meet at the descriptor FIFO; frame content also for the object lanes; no two neighbouring seeds and the seed count of every column without a bound, every seed in its slot bounded at depth 10 (two columns); 21 checks pass; for compression the packer and its handoff from the encoder unbounded (every bit sent once and in order, also with the stream stalled and the encoder full), the codes bounded at depth 11; 25 checks pass | `make formal` |
| Mutants | 30 one-line faults a draw, each caught or proved equivalent, at most two waived | 201 rows in eight draws (row m39 left the table when its line went): 188 killed, 11 proved equivalent, 2 waived | `make mutants` |
| CI run time | half an hour (aim); under 180 minutes of processor time; a two-core run within 90 minutes | current code (commit d1e7cbf) on 8 cores: 35 min 33 s, 238 min 15 s user and 9 min 19 s system (248 minutes of processor time), every goal passing, on a machine that took about twice the processor time of the one of the release 1.5 run (22 min 4 s, 122 minutes); the half hour and the 180 minutes are missed there, and no two-core run of this code was made; before compression (commit 6b5f871) on two cores of the faster machine: 50 min 50 s | `.ci/run` (`make lint test test-second elab coverage formal mutants`) |

## Known issues

The full list, with reasons, is in `doc/results.rst` (Known issues). None of
them is a failing test, a hang, data corruption or a missing feature of this
release. In short: the latency is identical for every channel in crossings but
not in cycles (95 to 115, fixed per channel); an accept is lost, and counted,
only past the specification's overflow limit of 64 waiting runs; some status
timing is left open by the interface, so the model accepts a window there;
windows of 1 and 2 samples without zero suppression leave at under one beat
per cycle; the CI run takes 248 minutes of processor time on the machine of the
latest run, past the 180 aimed for; the playback write timing that the
interface gives is not checked by a test; the layout margins of `eb_slice`, `eb_frame` and `eb_readout` and
the synthesis margins of both builds (18 ps large, 3 ps small) are thin; coverage is measured on the
small build; mutant row m65 is the second waived row; a software table write
and the learning status have windows in which the model accepts either value;
an eqy pass is not trusted alone; the slot proof of
`eb_cluster` is bounded (depth 10) and both cluster proofs limit the element
values to 0 to 15 and 4095; the compression encoder and packer are proved in
parts (the codes bounded at depth 11, the packer and handoff unbounded), the
stream buffer's room promise to the packer is checked in simulation only, and
the encoder holds 3,102 flip-flops against a planned 2,000; in oversampled mode the time word of
pulses that peak 6 to 11 ns after the on-time instant falls up to 1.8 ns late
on average; `latency_os` measures only the late lanes sent as soon as they are
sampled, and review case R36 is reached in a unit test only. Because the small build is
far past 40,000 cells, the block is laid out unit by unit from one config and
SDC, and the chip-level units (`eb_sum`, `eb_frame`, `eb_readout`, `eb_regs`,
`eb_bunch_learn`) at the small build's size only, so those of the large build,
its readout among them, have no layout.
