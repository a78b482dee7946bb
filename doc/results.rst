Measured results
================

The requirements set four targets for the block: a fixed latency, a readout that
keeps pace with the accept rate, and two identification efficiencies. Each one
is measured on the RTL by a top-level test of the class-based testbench. While a
test measures, the reference model holds every frame word and every event
bit-exact, so a figure only counts from a run that is otherwise clean. The
targets are defined in the verification plan (Target definitions). The
identification settings are those of ``dv/tests/cases/bcid_settings.txt``,
described in ``bcid_settings.rst``.

Every test prints a line beginning with ``target``.
``dv/scripts/target_report.py`` collects these lines from the test logs into a
table like the one below.

Summary
-------

The figures below come from Verilator 5.052 runs with seed 1, started through
the make rules of the test list.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Measured
     - Build
     - Test
   * - PF-01 latency
     - ET no later than 8 crossings (120 cycles) after the input word of its peak
       sample, identical for every channel
     - 115 cycles at most (95 to 115, fixed per channel); on every channel the
       ET of crossing ``n`` leaves in the frame of crossing ``n``, whose header
       leaves at ``T0(n) + 105``
     - small, large
     - ``latency_small``, ``latency_large``
   * - PF-02 throughput
     - no accept lost, busy on under 1 % of crossings
     - 2,597 of 2,597 accepts out as events, none flagged, busy on 0 of 100,260
       crossings
     - small
     - ``throughput_small``
   * - PF-02 throughput
     - as above
     - 512 of 512 accepts out as events, none flagged, busy on 0 of 21,042
       crossings
     - large
     - ``throughput_large``
   * - PF-03 efficiency
     - at least 99.5 % of unsaturated pulses in the right crossing
     - 99.933 % of 60,000 pulses
     - small
     - ``efficiency_unsat_small``
   * - PF-03 efficiency
     - as above
     - 99.935 % of 60,000 pulses
     - large
     - ``efficiency_unsat_large``
   * - PF-04 efficiency
     - at least 99 % of pulses from 1.5 to 50 times saturation in the right
       crossing
     - 99.485 % of 20,000 pulses
     - small
     - ``efficiency_sat_small``
   * - PF-04 efficiency
     - as above
     - 99.470 % of 20,000 pulses
     - large
     - ``efficiency_sat_large``

Every target is met on both builds, with one reading of PF-01. The latency is
identical for every channel in crossings (the ET of crossing ``n`` always leaves
in the frame of crossing ``n``) and fixed for each channel, but the cycle count
from a channel's own input word ranges from 95 to 115 between channels, as the
next section explains. Read strictly in cycles, "identical for every channel" is
not met, and the known issues list it.

Latency
-------

The latency test runs with every lane skew and coarse delay at zero, so each
word arrives in its nominal cycle ``T0(n) + c``. In each round every channel
gets either a spike on one crossing ``n`` or a CR-RC² pulse whose maximum falls
on the sampling instant of ``n``. Either way the largest input sample, and the
identified crossing, is ``n``. The test finds the frame whose tower payload
carries the channel's ET. It counts the cycles from ``T0(n) + c`` to the payload
word that holds the last bit of that ET, and to the header of that frame. There
are four rounds after reset, four after a commit of new coefficients and drop
on every channel, and four after a reset in the middle of the run.

In all twelve rounds, on both builds, the ET of crossing ``n`` left in the frame
of crossing ``n``, and the header of that frame left 105 cycles (seven crossings)
after ``T0(n)``. Counted from the channel's own input word, the latency of
channel ``g`` is ``105 + k - c``. Here ``c = g mod 15`` is the phase in which its
word arrives, and ``k = 1 + (10j + 9) div 16`` is the payload word that holds the
last bit of its ET, with ``j = g mod 20``. That gives 95 cycles for channel 44
(``c = 14``, ``k = 4``) and 115 cycles for channels 15 to 17 of every group of 60. Every channel
showed one value in all rounds, and channels 0 to 59 show the same values on
both builds.

Note that "identical for every channel" can only hold in crossings. The
interface fixes both the phase in which a channel's word arrives and the payload
word that carries its ET, so the cycle count from a channel's own input word
must differ between channels. The test checks that every channel leaves in the
frame of its own crossing at ``T0(n) + 105``, that each channel's cycle count
never changes, and that the largest is at most 120.

Readout throughput
------------------

The throughput test commits window 5, pre-samples 2, readout latency 80 and no
zero suppression. Accepts then arrive at a geometric spacing with a minimum of 3
and a mean of 40 crossings, in a random phase of the crossing, and are never
held back by busy. TREADY is low in a random 20 % of cycles. Random pulses (0.5 %
per channel and crossing, 2 % of them saturated) give the records some content.
The scoreboard checks every beat of every event against the model. On top of
that, the test checks that event numbers follow each other without gaps, that
every event has the length of the event format (93 beats in the small build, 363
in the large), and that no event carries the overflow, data-lost or accept-lost
flag. Busy is counted per crossing, from the crossing after busy first falls
after reset to the end of the accepts.

.. list-table::
   :header-rows: 1

   * - Build
     - Crossings with accepts
     - Accepts
     - Events
     - Flagged events
     - Crossings with busy
   * - small
     - 100,000
     - 2,597
     - 2,597
     - 0
     - 0 of 100,260
   * - large
     - 20,000
     - 512
     - 512
     - 0
     - 0 of 21,042

Busy never rose at the target load. The large build has the busier stream: a
363-beat event every 40 crossings (600 cycles) needs about 76 % of the cycles in
which TREADY is high. To check that the test can see busy at all, we also ran it on the small
build with 20 % TREADY and a mean spacing of 8 crossings for 3,000 crossings
(``+TARGET_TREADY=20 +TARGET_ACCEPT_MEAN=8 +CROSSINGS=3000``). Busy was then on
in 47 % of crossings, 203 events carried the overflow flag and 97 the data-lost
flag, and the test failed as it should.

Identification efficiency
-------------------------

The efficiency tests generate the pulses of the verification plan with
``dv/scripts/pulses.py``. The pulse table has 40 steps per ns and is 500 ns
long. The pedestal is 100 counts, the noise is Gaussian with a sigma of 2.0
counts (from a cycled table of 65,536 values), and the ADC clips to 0..16383.
Every channel gets one pulse every 16 crossings (20 for saturated pulses),
starting in a random crossing, so pulses never overlap and all channels work
in parallel. Each pulse owns a window of 16 (or 20) crossings of its channel. It
counts as right when its window holds exactly one identification and that one
is in its right crossing, computed from the time of the pulse maximum alone.
Calibration is set to unity (offset 0, slope 256, no noise cut), so the tower
ET in the frames is nonzero exactly in the identified crossings, and the test
reads the identifications from the frames.

The random phases lie on a grid of 0.05 ns whose points sit halfway between
crossing boundaries, so no pulse lands exactly on a boundary. On a discrete
grid a pulse on the boundary is a coin toss and carries the weight of a whole
grid step. Our first runs used a 0.25 ns grid that included the boundary, and
PF-03 came out at 99.48 % on 6,000 pulses, almost all misses at exactly
-12.5 ns.

.. list-table:: Headline figures, seed 1
   :header-rows: 1

   * - Figure
     - Small build
     - Large build
     - NumPy study
   * - PF-03: uniform 10 sigma to saturation, random phase
     - 99.933 % (59,960 of 60,000)
     - 99.935 % (59,961 of 60,000)
     - 99.916 %
   * - Log-uniform 10 sigma to saturation, random phase
     - 98.520 % (19,704 of 20,000)
     - 98.525 % (19,705 of 20,000)
     - 98.521 %
   * - PF-04: log-uniform 1.5 to 50 times saturation, phase -7 ns ± 5 ns
     - 99.485 % (19,897 of 20,000)
     - 99.470 % (19,894 of 20,000)
     - 99.450 %
   * - Log-uniform 1.5 to 50 times saturation, random phase
     - 80.930 % (8,093 of 10,000)
     - 80.550 % (8,055 of 10,000)
     - 81.103 %

The RTL figures agree with the NumPy study of ``bcid_settings.rst`` within one
and a half standard errors. The binomial error of the RTL figure is about
0.011 % for PF-03 and 0.05 % for PF-04.

.. list-table:: Unsaturated pulses per amplitude bin, small build
   :header-rows: 1

   * - Amplitude (sigma)
     - Uniform spectrum
     - Log-uniform spectrum
   * - 10 to 15
     - 93.0 % (40 of 43)
     - 92.4 % (1,066 of 1,154)
   * - 15 to 20
     - 92.0 % (23 of 25)
     - 94.4 % (799 of 846)
   * - 20 to 30
     - 97.0 % (65 of 67)
     - 95.4 % (1,152 of 1,207)
   * - 30 to 50
     - 96.1 % (172 of 179)
     - 97.7 % (1,518 of 1,553)
   * - 50 to 100
     - 99.2 % (362 of 365)
     - 98.2 % (2,082 of 2,121)
   * - 100 to 300
     - 99.27 % (1,501 of 1,512)
     - 99.33 % (3,275 of 3,297)
   * - 300 to 1000
     - 99.83 % (5,252 of 5,261)
     - 99.78 % (3,669 of 3,677)
   * - 1000 to 3000
     - 99.98 % (14,746 of 14,749)
     - 99.94 % (3,232 of 3,234)
   * - 3000 to saturation
     - 100 % (37,799)
     - 100 % (2,911)

.. list-table:: Saturated pulses per amplitude bin, small build
   :header-rows: 1

   * - Amplitude (times saturation)
     - Tuned phase
     - Random phase
   * - 1.5 to 2
     - 93.68 % (1,527 of 1,630)
     - 41.9 % (339 of 809)
   * - 2 to 3
     - 100 % (2,318)
     - 58.6 % (674 of 1,151)
   * - 3 to 5
     - 100 % (2,912)
     - 70.5 % (1,057 of 1,500)
   * - 5 to 10
     - 100 % (3,950)
     - 83.5 % (1,664 of 1,993)
   * - 10 to 20
     - 100 % (3,860)
     - 92.6 % (1,847 of 1,995)
   * - 20 to 50
     - 100 % (5,330)
     - 98.4 % (2,512 of 2,552)

The tests print every miss of the headline figure (amplitude, phase of the
maximum from the sampling instant of the right crossing, right crossing and the
identified crossings) and the first 40 misses of the other figure. On the small
build the 40 misses of PF-03 all lie within 3.2 ns of a crossing boundary, 30 of
them one crossing early and 10 one crossing late. The excess of early misses
comes from the tie rule: where ``y[n-1]`` and ``y[n]`` are equal after the drop,
the peak goes to the first. All 103 misses of PF-04 are pulses below 1.75 times
saturation placed one crossing late, as the study predicts.

Cycle counts
------------

The ``cycle_counts`` test counts an AXI4-Lite access from the clock edge that
first samples the VALID signals high to the edge that completes the response
handshake, with BREADY and RREADY held high. An event is counted from the edge
that samples the accept to its first beat, and from its first beat to its last,
with TREADY held high. Both builds give the same access counts.

.. list-table:: AXI4-Lite accesses
   :header-rows: 1

   * - Access
     - Cycles
   * - write of a global register (IRQ_ENABLE, VETO) or a channel register
       (COEF01), address and data taken after 2
     - 4
   * - read of ID or STATUS
     - 3
   * - read of RATE
     - 4
   * - read of a channel register or of the bunch pattern
     - 8
   * - shadow write with VALID at ``T0(B)`` of a commit boundary
     - taken at ``T0(B) + 128``, response 130 cycles after VALID
   * - read of ID during that hold-off
     - 3

.. list-table:: Events at 100 % TREADY
   :header-rows: 1

   * - Event
     - Beats (small, large)
     - Accept to first beat (small, large)
     - First to last beat (small, large)
   * - records, window 5
     - 93, 363
     - 26, 38
     - 101, 371
   * - records, window 7
     - 123, 483
     - 30, 46
     - 133, 493
   * - empty (accept in the first cycle after reset, data lost)
     - 3, 3
     - 11, 11
     - 2, 2

The interface gives bounds for only some of these. Shadow writes are held off
from ``T0(B)`` to ``T0(B) + 127`` and reads are not, and an event has
``3 + ceil(channels * (W + 1) / 4)`` beats with records and 3 when empty. The
test checks these and prints the rest. An event with records leaves 9 (window 5)
or 11 (window 7) cycles without a beat even with TREADY always high.

Run times
---------

Wall times of the simulations seen on this machine while it was shared with
other work, builds not included:

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``latency``
     - 0 to 2 s
     - 5 to 7 s
   * - ``throughput``
     - 36 to 87 s
     - 32 to 61 s
   * - ``efficiency_unsat``
     - 8 to 24 s
     - 10 to 16 s
   * - ``efficiency_sat``
     - 4 to 14 s
     - 6 to 9 s
   * - ``cycle_counts``
     - 0 to 1 s
     - 2 to 3 s

Implementation
--------------

``make synth`` synthesizes both builds at the ASAP7 slow corner with the RAM
macros as black boxes. ``make pnr`` lays out the units one by one, because the
small build alone is far past 40,000 cells.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells (registers)
     - Area
     - Macros
     - Setup slack at 1,667 ps
   * - large (``make synth``)
     - 682,342 (203,876)
     - 171,592 um²
     - 8 fakeram7_256x256, 1 fakeram7_256x32, 176 fakeregfile_128x64
     - 0 ps (met), estimate of the layout by synthesis
   * - small (``make synth``)
     - 196,446 (61,048)
     - 47,426 um²
     - 2 fakeram7_256x256, 1 fakeram7_256x32, 44 fakeregfile_128x64
     - 10 ps (met), same estimate

The worst paths of the large build run from ``rst_n`` to the output lanes,
which are gated by the reset so that they are zero in every reset cycle, then
through the filter adder tree.

``make pnr`` was run on every unit. Twelve units (``eb_timing``,
``eb_tag_chain``, ``eb_align``, ``eb_ped``, ``eb_fir``, ``eb_peak``, ``eb_sat``,
``eb_decide``, ``eb_cal``, ``eb_sum``, ``eb_frame``, ``eb_regs``) routed with no
unrouted net and no DRC violation, met setup and hold at both corners (worst
routed setup slack 233 ps at WC in ``eb_fir``, worst hold slack 2.4 ps at BC in
``eb_frame``), passed equivalence of the routed netlist and left reset with
every control output known. ``eb_readout`` did not route (see the known issues),
so ``make pnr`` fails.

Verification runs
-----------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make coverage``
     - line 99.8 %, branch 98.8 % of the RTL (minimum 90 %)
   * - ``make formal``
     - 15 checks pass
   * - ``make mutants``
     - 30 rows: 25 killed, 3 proved equivalent by a miter proof from reset, 2
       waived with reasons

IV-02 is proved without a bound across the readout in two halves, the accept
queue and copy engine (``formal.eb_readout_front.prove``, 33 s) and the output
stage (``formal.eb_event_out.prove``, 15 s), both by k-induction of depth 1.
TVALID, TDATA and TLAST holding until TREADY is proved on ``eb_readout``
itself. The end-to-end properties on ``eb_readout`` are checked to depth 18
only (152 s), and a picked accept reaches its trailer there in 12 cycles. A
single proof over the whole readout was tried and gave no answer in 10
minutes, so it is not part of ``make formal``. The ECR wrap check of the accept
queue passes since runs check the event number. Times are wall times of one
``make formal`` run with two checks at a time on a loaded machine.

The three equivalent mutants (m22, m23 and m26) were not proved by eqy, which
compares next-state logic and so cannot show a reset value that is overwritten
before use. They were proved with a sequential miter from a common reset in
SymbiYosys (``dv/mutants/prove_seq.py``). mcy is not installed here.

Known issues
------------

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - PF-01 read strictly in cycles
     - The ET of every channel leaves in the frame of its own crossing, but from
       the channel's own input word the latency is 95 to 115 cycles, fixed per
       channel, because the input phase and the payload position of a channel
       are both fixed by the interface.
   * - ``eb_readout`` does not route
     - Its 32 fakeregfile_128x64 and 2 fakeram7_256x256 macros leave M4 spacing
       violations at their pins. Two attempts: 2,396 violations left with a
       10 um halo at 20 % utilization, 2,560 with a 20 um halo at 12 %. A
       placement of the pipeline memory macros by hand is the next step.
   * - Whole-block layout
     - Not run: the small build is 196,446 cells, so the layout is taken unit
       by unit.
   * - Combinational paths from ``rst_n``
     - Ready, valid, ``irq`` and the output lanes are gated by ``rst_n`` so that
       no transfer is taken in the first reset cycle. This gives port-to-port
       paths from ``rst_n``, which set the worst slack of the large build.
   * - Busy does not follow the level rule
     - ``random_busy`` and ``pedestal_busy`` fail on both builds. With one event
       on its way out, busy drops when about 43 to 50 beats of it are still
       held, whatever the level (13, 28, 39 and 91 were seen). At the lower
       levels busy is therefore low while more than the level is held, and at a
       level of 91 it stays high while fewer than 91 beats are held.
   * - Status timing left open
     - The interface does not give the cycle at which a tracker update, a gate
       copy, a spy trigger or a busy condition shows, so the model accepts a
       window (see the verification plan, Status reads and busy). Not compared
       at the top level: RATE saturation at 65535 (a gate of 65,536 crossings),
       the first gate after reset and gates next to a RATE_CONFIG commit, spy
       arm and trigger in one write, and busy in the hold-off of a BUSY_CONFIG
       commit.
   * - Readout rate at small windows
     - Without zero suppression, windows of 1 and 2 samples send 0.5 and 0.75
       beats per cycle, because the record stage makes one record per cycle.
   * - Mutants of later units
     - The mutant table was drawn from the units whose tests passed first. The
       readout, identification, calibration, spy, playback, slice and top
       files have no rows yet.
   * - Cover points of the plan
     - Most coverpoints of the top-level covergroups are unbinned integers, so
       Verilator gives them 64 automatic bins and a hit on 0 and on 1 land in
       one bin. They do not yet measure the plan's cover points, and 17 of the
       44 cover points in ``dv/coverage/cover_points.tsv`` have no covergroup.
       ``make coverage`` reports them. Line and branch figures are not
       affected.
   * - Coverage of the large build
     - ``make coverage`` takes the small build and the unit tests only, because
       the instrumented large-build testbench did not finish compiling in 32
       minutes. The large build adds no statement that the small build lacks
       apart from the RAM mapping, which the RAM unit tests cover.
