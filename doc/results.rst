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
the make rules of the test list, in one ``.ci/run`` on a clean clone of the
release 1.4 code (commit 3cc9efc) with an empty HOME. The latency,
throughput and efficiency figures of that run are those of the run of release
1.3 (commit 0dd72eb), figure for figure, and so are those of the ``.ci/run``
of the release 1.5 code (commit 0946d3b), which adds the compressed
throughput runs below. The ``.ci/run`` of commit d1e7cbf, after the
table-address and test-pulse repairs, gave the same figures but for the two
rows with four coefficient sets, which were measured again with the tuned sets
(see Coefficient sets). The other figures of this document were not compared
between the runs.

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
     - 2,606 of 2,606 accepts out as events, none flagged, busy on 0 of 100,266
       crossings
     - small
     - ``throughput_small``
   * - PF-02 throughput
     - as above
     - 546 of 546 accepts out as events, none flagged, busy on 0 of 21,056
       crossings
     - large
     - ``throughput_large``
   * - PF-03 efficiency
     - at least 99.5 % of unsaturated pulses in the right crossing
     - 99.967 % of 60,000 pulses
     - small
     - ``efficiency_unsat_small``
   * - PF-03 efficiency
     - as above
     - 99.963 % of 60,000 pulses
     - large
     - ``efficiency_unsat_large``
   * - PF-03 efficiency, train baseline
     - at least 99.5 % of unsaturated pulses in the right crossing, on a
       baseline that follows the bunch trains, after learning, with the
       correction applied
     - 99.908 % of 60,000 pulses (89.108 % without the correction)
     - small
     - ``efficiency_bunch_small``
   * - PF-03 efficiency, train baseline
     - as above
     - 99.925 % of 60,000 pulses (88.488 % without the correction)
     - large
     - ``efficiency_bunch_large``
   * - PF-04 efficiency
     - at least 99 % of pulses from 1.5 to 50 times saturation in the right
       crossing
     - 99.405 % of 20,000 pulses
     - small
     - ``efficiency_sat_small``
   * - PF-04 efficiency
     - as above
     - 99.495 % of 20,000 pulses
     - large
     - ``efficiency_sat_large``
   * - PF-03 efficiency, four coefficient sets
     - at least 99.5 % of unsaturated pulses in the right crossing, with four
       sets in use across bunch trains
     - 99.930 % of 60,000 pulses (small), 99.922 % (large), measured as given
       under Coefficient sets
     - small, large
     - ``efficiency_sets_unsat_small``, ``efficiency_sets_unsat_large``
   * - PF-04 efficiency, four coefficient sets
     - at least 99 % of pulses from 1.5 to 50 times saturation in the right
       crossing, with four sets in use
     - 99.700 % of 20,000 pulses (small), 99.680 % (large), measured as given
       under Coefficient sets
     - small, large
     - ``efficiency_sets_sat_small``, ``efficiency_sets_sat_large``
   * - PF-01 latency, oversampled mode
     - as above
     - 115 cycles at most (primaries 95 to 112, partner time words 98 to 115,
       fixed per channel); every ET and time word of crossing ``n`` in the
       frame of crossing ``n``, header at ``T0(n) + 105`` in both modes
     - small, large
     - ``latency_os_small``, ``latency_os_large``
   * - PF-03 efficiency, oversampled mode
     - at least 99.5 % of unsaturated pulses on the primary channels in the
       right crossing
     - 99.932 % of 60,000 pulses (small), 99.938 % (large)
     - small, large
     - ``efficiency_os_unsat_small``, ``efficiency_os_unsat_large``
   * - PF-04 efficiency, oversampled mode
     - at least 99 % of pulses from 1.5 to 50 times saturation on the primary
       channels in the right crossing
     - 99.395 % of 20,000 pulses (small), 99.345 % (large)
     - small, large
     - ``efficiency_os_sat_small``, ``efficiency_os_sat_large``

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
     - 2,606
     - 2,606
     - 0
     - 0 of 100,266
   * - large
     - 20,000
     - 546
     - 546
     - 0
     - 0 of 21,056

Busy never rose at the target load. The large build has the busier stream: a
363-beat event every 40 crossings (600 cycles) needs about 76 % of the cycles in
which TREADY is high. To check that the test can see busy at all, we also ran it on the small
build with 20 % TREADY and a mean spacing of 8 crossings for 3,000 crossings
(``+TARGET_TREADY=20 +TARGET_ACCEPT_MEAN=8 +CROSSINGS=3000``). Busy was then on
in 47 % of crossings, 203 events carried the overflow flag and 97 the data-lost
flag, and the test failed as it should.

With compression on (``throughput_comp``) the test is the same, with the
same accepts, lengths and pulses, and every compressed event is checked
against the model in both forms. A second run (``throughput_incompressible``)
puts uniform random 14-bit codes on every channel, so that nearly every record
goes verbatim, over 20,000 crossings of the small build and 5,000 of the large
one. It has no busy target, and it must lose no accept. The figures are from
the release 1.5 run (commit 0946d3b). The ratio is the record beats sent
against those of the same events uncompressed, and the cycles are those from
the first to the last beat of an event with records, at 80 % TREADY.

.. list-table::
   :header-rows: 1

   * - Run
     - Build
     - Accepts and events
     - Crossings with busy
     - Ratio
     - Beats in cycles per event
   * - ``throughput_comp``
     - small
     - 2,606 of 2,606, none flagged
     - 0 of 100,266
     - 0.453
     - 43.8 in 84.2
   * - ``throughput_comp``
     - large
     - 546 of 546, none flagged
     - 0 of 21,056
     - 0.448
     - 164.4 in 276.1
   * - ``throughput_incompressible``
     - small
     - 497 of 497, none flagged
     - 0 of 20,266
     - 1.043
     - 96.9 in 137.1
   * - ``throughput_incompressible``
     - large
     - 141 of 141, none flagged
     - 0 of 6,056
     - 1.018
     - 369.4 in 480.7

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
     - 99.967 % (59,980 of 60,000)
     - 99.963 % (59,978 of 60,000)
     - 99.916 %
   * - Log-uniform 10 sigma to saturation, random phase
     - 98.595 % (19,719 of 20,000)
     - 98.375 % (19,675 of 20,000)
     - 98.521 %
   * - PF-04: log-uniform 1.5 to 50 times saturation, phase -7 ns ± 5 ns
     - 99.405 % (19,881 of 20,000)
     - 99.495 % (19,899 of 20,000)
     - 99.450 %
   * - Log-uniform 1.5 to 50 times saturation, random phase
     - 81.050 % (8,105 of 10,000)
     - 81.370 % (8,137 of 10,000)
     - 81.103 %

The log-uniform and saturated figures agree with the NumPy study of
``bcid_settings.rst`` within 1.6 standard errors, counting the errors of both.
PF-03 comes out about 0.05 % above the study on both builds, about five
standard errors, and we have not looked for the cause. The binomial error of
the RTL figure is about 0.008 % for PF-03 and 0.05 % for PF-04.

.. list-table:: Unsaturated pulses per amplitude bin, small build
   :header-rows: 1

   * - Amplitude (sigma)
     - Uniform spectrum
     - Log-uniform spectrum
   * - 10 to 15
     - 88.889 % (32 of 36)
     - 91.449 % (1,048 of 1,146)
   * - 15 to 20
     - 100.000 % (36 of 36)
     - 94.731 % (827 of 873)
   * - 20 to 30
     - 97.701 % (85 of 87)
     - 96.962 % (1,213 of 1,251)
   * - 30 to 50
     - 98.684 % (150 of 152)
     - 97.095 % (1,504 of 1,549)
   * - 50 to 100
     - 98.966 % (383 of 387)
     - 98.483 % (2,012 of 2,043)
   * - 100 to 300
     - 99.790 % (1,423 of 1,426)
     - 99.431 % (3,323 of 3,342)
   * - 300 to 1000
     - 99.942 % (5,200 of 5,203)
     - 99.887 % (3,543 of 3,547)
   * - 1000 to 3000
     - 99.987 % (14,891 of 14,893)
     - 100.000 % (3,273 of 3,273)
   * - 3000 to saturation
     - 100.000 % (37,780 of 37,780)
     - 100.000 % (2,976 of 2,976)

.. list-table:: Saturated pulses per amplitude bin, small build
   :header-rows: 1

   * - Amplitude (times saturation)
     - Tuned phase
     - Random phase
   * - 1.5 to 2
     - 92.717 % (1,515 of 1,634)
     - 41.763 % (360 of 862)
   * - 2 to 3
     - 100.000 % (2,337 of 2,337)
     - 56.446 % (648 of 1,148)
   * - 3 to 5
     - 100.000 % (2,956 of 2,956)
     - 73.231 % (1,045 of 1,427)
   * - 5 to 10
     - 100.000 % (3,933 of 3,933)
     - 83.708 % (1,639 of 1,958)
   * - 10 to 20
     - 100.000 % (3,998 of 3,998)
     - 92.540 % (1,811 of 1,957)
   * - 20 to 50
     - 100.000 % (5,142 of 5,142)
     - 98.263 % (2,602 of 2,648)

The tests print every miss of the headline figure (amplitude, phase of the
maximum from the sampling instant of the right crossing, right crossing and the
identified crossings) and the first 40 misses of the other figure. On the small
build the 20 misses of PF-03 all lie within 5.3 ns of a crossing boundary (18
of them within 1.9 ns), 13 of them one crossing early and 7 one crossing late.
The excess of early misses comes from the tie rule: where ``y[n-1]`` and
``y[n]`` are equal after the drop, the peak goes to the first. All 119 misses
of PF-04 are pulses below 1.75 times saturation placed one crossing late, as
the study predicts.

Bunch-position correction
-------------------------

``efficiency_bunch`` runs the PF-03 population of the previous section on top of
the train baseline of the verification plan (16 counts at most, undershoot 3,
orbits of 40 crossings). Every channel is first learned with ``k = 3``; the test
reads INSTALL_COUNT (60 on the small build, 240 on the large) and stops the
learning. The pulses then run with the correction applied, and the same pulses
run again without it a whole number of orbits later, so that each meets the same
baseline. The figures come from the ``.ci/run`` of the summary.

.. list-table::
   :header-rows: 1

   * - Build
     - Correction applied
     - No correction
     - Test
   * - small
     - 99.908 % (59,945 of 60,000)
     - 89.108 % (53,465 of 60,000)
     - ``efficiency_bunch_small``
   * - large
     - 99.925 % (59,955 of 60,000)
     - 88.488 % (53,093 of 60,000)
     - ``efficiency_bunch_large``

With the learned table subtracted the figure is within 0.06 % of the
flat-baseline figure of PF-03 on each build. The misses without the correction
were not sorted by cause.
The runs also count the identifications that fall outside every pulse window
(53,571 on the small build and 843,726 on the large); these lie outside the
scored windows, and we did not check in which phase of the test they occur.

``learn_crosscheck`` runs ``bunch_learn_small`` with the model's learning dump on
and checks every table that the model installed against the per-position mean
of the same inputs computed with NumPy, with the same rounding. In the last run
10 installs matched, of 11 gates with one discarded. The eight ``bunch_*`` tests
(learning and install, R16 to R19, the table meeting, reset in an install orbit,
software fill and read-back) pass on both builds; they were also run by hand with
seeds 3 to 6 on the small build and 3 and 4 on the large, and all passed.

Coefficient sets
----------------

``efficiency_sets_unsat`` and ``efficiency_sets_sat`` measure PF-03 and PF-04
with four distinct coefficient sets in use across bunch trains: orbits of 64
crossings, trains of 26 filled crossings with gaps of 6, and limits 5, 11 and
17, so that every set is the set of many crossings. Set 0 is the tuned filter
of ``bcid_settings.rst`` (163, 376, 508, 185, -56). Sets 1 to 3 are a matched
filter (206, 378, 476, 200, 0), a three-tap filter (0, 335, 511, 112, 0) and a
bipolar filter (-100, 322, 511, 75, -57), each tuned like set 0 so that its
boundary between two crossings lies where the definition of the right crossing
puts it (see Identification settings, Coefficient sets 1 to 3). A pulse is
scored against the crossing nearest its maximum, unless the crossings from two
before to two after that one do not all use one set. Such a pulse is next to a
set change and is scored against the noise-free copy of the reference model
(R21, and the verification plan, Right crossing).

The figures come from runs of commit ce68bc5 with seed 1, one test at a time,
for example

.. code-block:: sh

   make BUILD=build JOBS=3 build/test/efficiency_sets_unsat_small/result

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - All pulses
     - Away from set changes
     - Next to a set change
     - Test
   * - PF-03, uniform from 10 sigma to saturation, random phase
     - small
     - 99.930 % (59,958 of 60,000)
     - 99.924 % (27,514 of 27,535)
     - 99.935 % (32,444 of 32,465)
     - ``efficiency_sets_unsat_small``
   * - PF-03, as above
     - large
     - 99.922 % (59,953 of 60,000)
     - 99.937 % (30,008 of 30,027)
     - 99.907 % (29,945 of 29,973)
     - ``efficiency_sets_unsat_large``
   * - PF-04, 1.5 to 50 times saturation, tuned phase with ±5 ns jitter
     - small
     - 99.700 % (19,940 of 20,000)
     - 99.400 % (9,937 of 9,997)
     - 100.000 % (10,003 of 10,003)
     - ``efficiency_sets_sat_small``
   * - PF-04, as above
     - large
     - 99.680 % (19,936 of 20,000)
     - 99.362 % (9,968 of 10,032)
     - 100.000 % (9,968 of 9,968)
     - ``efficiency_sets_sat_large``

Both targets are met on both builds, by all pulses and by each group alone.
Away from set changes, PF-03 in sets 0 to 3 is 99.939 %, 99.921 %, 99.734 % and
99.927 % on the small build (18,036, 2,525, 1,501 and 5,473 pulses) and
99.942 %, 100.000 %, 99.863 % and 99.948 % on the large one (20,541, 1,978,
3,641 and 3,867 pulses). The pulses of a channel come every 16 crossings, a
quarter of the orbit, so each channel meets the same four train positions
throughout, and the sets do not get equal shares.

The tests also print figures that are not held against a target. For the
log-uniform spectrum of PF-03 they are 98.385 % (small) and 98.300 % (large), and
for PF-04 at random phase 90.840 % and 90.600 %. Every pulse scored against
the crossing nearest its maximum alone gives 96.630 % and 97.287 % for PF-03
and 99.465 % and 99.325 % for PF-04. The gap to the figures above lies in the
pulses next to a set change, where the peak test compares outputs of two
filters. Scored against the noise-free model alone, every pulse gives 99.925 %
for PF-03 and 99.995 % for PF-04, on both builds.

Most misses of PF-03 are pulses within 3.5 ns of a crossing boundary placed in
the neighbouring crossing (37 of 42 on the small build, 32 of 47 on the large).
Two on the small build and six on the large are a second identification seven
to nine crossings after a large pulse, at the first crossing of set 0 after set
3, where the tail meets a filter of more gain. All but one of the PF-04 misses
(59 of 60 and 63 of 64) are pulses below 2 times saturation placed one crossing
late, as in ``efficiency_sat``.

The directed tests of the feature (``sets_random``, ``sets_limits_commit``,
``sets_pattern_commit``, ``sets_reset_train``, ``sets_realign_train``,
``sets_setup_installed``, ``sets_settle_gate`` and ``sets_ring_overwrite``)
pass on both builds, each comparing every frame and event with the model, and
``sets_crosscheck`` checks the model's positions, sets and settled flags
against the rules worked out again in Python.

The first BCR after reset
-------------------------

Two cases at the first BCR after reset have directed tests of their own, on
both builds, each comparing every frame and event with the model.

``commit_first_bcr`` writes new channel settings, a bunch pattern, set limits
and readout settings, then a ``COMMIT`` whose handshake completes one cycle
before, in, or one cycle after the cycle of the first BCR, each after its own
reset and with pulses on every channel. The test fails unless the port
signals show the handshake in the intended cycle. It counts the frame headers
before and from the boundary at which the interface says the commit takes
effect (3,564 and 60 in the rounds in and after the BCR cycle, none and 3,624
in the round before it) and checks the commit flag on exactly one frame a
round. The first run failed with 7,234 mismatches in the round in the BCR
cycle, because the model committed at the boundary that the BCR makes while
the RTL waits for the next one, as the interface says. The model was fixed and
the test passes (small 179,354 cycles, large 215,429 cycles).

``sets_first_bcr`` plays back nonzero samples on every channel across the first
BCR, with four distinct coefficient sets per channel and limits that put the
crossings around the BCR into at least three sets, and lets the BCR cut each
phase 0 to 14 of a crossing once, one round a reset, with accepts around it.
Its first version, written to the interface as it then stood, failed on both
builds (1,635 mismatches on the small build, 5,049 on the large one), and not
only in the coefficient sets. The slice runs on a fixed schedule of 15 cycles
a crossing, and later stages label a filter output with the tag of the cycle
30 cycles before its newest sample. Across a crossing cut short by the BCR the
two tags name different channels for two crossings, so results could be paired
with other channels, and the channels past the cut had no sample in the cut
crossing at all. The interface now says that every sample up to the second
crossing after the first BCR is masked, that the channels past the cut skip
the cut crossing, and that their pipeline-memory and spy words of that
crossing are not defined. ``eb_playback`` masks those samples (four registers
a slice), a bound assertion checks the mask against its own count of crossings
since the BCR, and the model follows. No real lane can be locked at that time,
so only played-back samples lose anything. The test now checks that the model
gives masked words up to two crossings after the BCR and unmasked words after,
compares the events of the four crossings after the BCR and the frames of six,
and checks in its own arithmetic that another set for the first three outputs
that reach back across the BCR would have changed a compared peak bit. It
passes on both builds and in the second simulator: on the small build 9,780
masked and 6,300 unmasked sample words were compared and another set would
have shown in all 15 rounds.

Oversampled input mode
----------------------

In oversampled mode the large build serves 120 primary channels (8 pairs of
lanes) and the small build 30 (2 pairs). The targets of the requirements apply
to the primaries, and the tests below measure them with the front end's ADC
sampling every pulse at 80 MHz, the late samples on the odd lanes. Every frame
and event is compared with the model during the runs, and every time word is
also rebuilt by the testbench from the sample words with the rule of the
interface.

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Small
     - Large
     - Test
   * - PF-03 efficiency, oversampled
     - at least 99.5 % of unsaturated pulses in the right crossing
     - 99.932 % of 60,000 pulses
     - 99.938 % of 60,000 pulses
     - ``efficiency_os_unsat_small``, ``efficiency_os_unsat_large``
   * - PF-04 efficiency, oversampled
     - at least 99 % of pulses from 1.5 to 50 times saturation in the right
       crossing
     - 99.395 % of 20,000 pulses
     - 99.345 % of 20,000 pulses
     - ``efficiency_os_sat_small``, ``efficiency_os_sat_large``

``latency_os`` runs the rounds of ``latency`` with the mode committed and the
late lanes sent as soon as they are sampled. Every ET of a primary and every
time word of a partner leaves in the frame of its own crossing, at most 115
cycles after the channel's input word of the peak (primaries 95 to 112,
partners 98 to 115, the partners counted from their late word), and every valid
header, 1,388 oversampled and 16 normal ones on the large build, leaves at
``T0(n) + 105``. The arrangement with the late words a crossing later is
compared with the model in ``os_skew`` but not measured for latency.

The requirements set no figure for the time measurement. ``time_resolution``
times 20,000 unsaturated pulses at random phase and compares ``t`` with the
time of the pulse maximum from the on-time instant. On the large build 19,991
crossings were timed (10 of them in a crossing next to the right one), with a
bias of 0.223 units (0.348 ns) and an RMS of 0.535 units (0.837 ns) overall,
where a unit is 25/16 ns. The small build gives 0.220 and 0.538 units. By
sixteenth of a crossing of true phase (large build):

.. list-table::
   :header-rows: 1

   * - True phase (units)
     - Crossings
     - Bias (ns)
     - RMS (ns)
   * - -8 to -7
     - 1,250
     - -0.093
     - 0.564
   * - -7 to -6
     - 1,237
     - 0.103
     - 0.540
   * - -6 to -5
     - 1,326
     - 0.209
     - 0.527
   * - -5 to -4
     - 1,305
     - 0.263
     - 0.639
   * - -4 to -3
     - 1,233
     - 0.273
     - 0.549
   * - -3 to -2
     - 1,203
     - 0.208
     - 0.622
   * - -2 to -1
     - 1,264
     - 0.158
     - 0.489
   * - -1 to 0
     - 1,174
     - 0.061
     - 0.463
   * - 0 to 1
     - 1,271
     - -0.030
     - 0.460
   * - 1 to 2
     - 1,267
     - -0.206
     - 0.507
   * - 2 to 3
     - 1,263
     - -0.136
     - 0.496
   * - 3 to 4
     - 1,192
     - 0.109
     - 0.605
   * - 4 to 5
     - 1,225
     - 0.641
     - 0.939
   * - 5 to 6
     - 1,254
     - 1.397
     - 1.512
   * - 6 to 7
     - 1,288
     - 1.789
     - 1.899
   * - 7 to 8
     - 1,229
     - 0.779
     - 0.901

For pulses that peak 6 to 11 ns after the on-time instant the vertex falls up
to 1.8 ns late on average, while elsewhere the bias stays within 0.3 ns. The
interface fixes ``t`` as the rounded vertex of the parabola, so the block
reports it as it is. The cause of the late bias was not studied. The front end
was checked once against a NumPy calculation of the vertex for the default
pulse table, and the two agree.

The estimate of the model was checked against the floating-point vertex in
NumPy (``subtime_crosscheck``): 962,618 cases (the examples of the interface,
every ``a``, ``b`` and ``c`` from 0 to 47, 400,000 random values, 400,000
random peaks and 52,000 exact halves) with no difference, and a largest
distance of 0.5 from ``4N/D`` below the limit.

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

CI run time
~~~~~~~~~~~

A CI machine may have only two cores, and a run that has not ended after 120
minutes does not land, so the processor time of ``.ci/run`` (user and system)
must stay under 180 minutes. Every check, simulation build, coverage build,
formal task and mutant row writes the processor time of its command to a file
``cpu`` beside its result, the result line ends with it (for example ``PASS
regs: 7 s, CPU 7.0 s``), and each goal's summary prints the sum for its checks
and builds.

The figures below come from one run of commit f6579c8 on a clean clone,
started as ``HOME=EMPTY_DIR CI=true JOBS=4 nice -n 15 /usr/bin/time -v bash
.ci/run`` on this 8-core machine while other work kept its load between 5 and
20. Every goal passed. The run took 1 h 37 min 40 s, with 14,825 s of user
and 1,214 s of system time (16,039 s, or 267 minutes). A loaded machine
stretches the processor time of each job, so these figures are larger than
those of a quiet machine, and the goals should be compared with each other
rather than with the 180 minutes.

.. list-table::
   :header-rows: 1

   * - Goal
     - Processor time (s)
     - Largest parts
   * - ``mutants``
     - 7,478
     - 142 rows 6,328 (median 21 s, m77 708 s, m51 347 s), 22 unchanged copies 1,150
   * - ``test``
     - 3,206
     - 192 runs 2,288 (``efficiency_bunch_large`` 396 s), 27 builds 918 (``tb_large`` 400 s)
   * - ``coverage``
     - 2,440
     - 23 builds 1,488 (``tb_small`` 276 s), 103 runs 942, report 10
   * - ``formal``
     - 1,702
     - ``eb_accept_queue.order_no_reuse`` 389 s, ``eb_frame.prove`` 316 s, ``eb_event_out.cover`` 281 s
   * - ``test-second``
     - 1,146
     - 81 runs, the longest 54 s
   * - ``lint``, ``elab``
     - 31
     -

Three changes cut the work and keep every check, test, stated length, proof
depth and mutant row:

* When ``test`` and ``coverage`` run together, the test goal runs every
  counted test (the small build and the unit tests, without planted faults and
  known issues) on the instrumented builds and leaves its coverage database,
  which the coverage goal then reads. The plain builds of those testbenches and
  their runs are not made. In the run above they took 367 s (23 builds) and
  473 s (103 runs). The large build and its tests stay uninstrumented, and
  ``make test`` or ``make coverage`` alone works as before.
* The formal cover tasks write no VCD of their traces (``cover: vcd off``),
  because bitwuzla took longer to give the values of every wire for the VCD
  than to reach the cover. The witness, testbench and constraints files of
  each trace are still written. Run alone with ``dv/scripts/cpu_time.sh``
  around ``sby``, ``eb_event_out.cover`` took 181.0 s instead of 270.5 s and
  ``eb_readout_front.cover`` 152.9 s instead of 193.7 s.
* The instrumented register testbench is compiled at ``-O0``, while its plain
  build keeps ``-O1`` for the 32 mutant rows that run it. Measured in the same
  way, ``regs_small`` took 98.2 s to build and 18.6 s to run, against 147.2 s
  and 4.0 s at ``-O1``.

With the trigger objects a quiet run was estimated at about 175 minutes of
processor time, against 164 for release 1.3, even with the cuts above. The
30 mutant rows of the seventh draw alone take about 937 s. Three more
changes cut waste. Each was measured on the affected checks alone, before
and after side by side, on this machine under a load of 4 to 15, so the
figures compare with each other and not with the table above.

* The mutant copies compile the top-level testbench at ``-O0``, as they
  already did the quick unit testbenches. A row against the small build
  recompiles nearly the whole testbench, and its test stops within seconds.
  From an empty compiler cache, rows m115, m116 and m141 took 149 s, 158 s
  and 48 s instead of 258 s, 229 s and 79 s, and the first unchanged copy of
  the small build took 185 s instead of 265 s. Every outcome stayed the same.
  The longest unchanged copy, ``sets_random_small``, now runs for 24 s
  instead of 4 s, well inside the 180 s limit of a row. The nine rows and four
  copies on the small build took about 1,500 s in the run above, so we expect
  about 500 s less there.
* Every run of ``test-second`` builds and simulates on one thread, because
  the runs already fill the job slots. The 88 runs took 998 s instead of
  1,247 s, all passing with the same output, and the goal ended after 564 s
  instead of 502 s at two job slots. The simulator's batch mode compiles once
  for many runs only when the testbench holds no foreign code. Our testbench
  imports the model through DPI-C, so batch mode compiled every row again
  and saves nothing.
* The cover task of ``eb_cluster`` writes no VCD, as the other covers do,
  which took it from 9.5 to 10.7 s down to 6.4 to 6.8 s.

Three other candidates were measured and left as they are. The 25 rows
against the ``cluster`` unit test already compile at ``-O0``. A row whose
change adds or removes a signal changes the class declarations that every
generated file includes through the precompiled header, so 18 of 21
compiles miss the cache and the row takes 41 to 45 s. The other rows miss one
or two files and take 12 to 17 s, of which the test is about 4 s. Keeping
``eb_cluster`` out of the inlined top (``-fno-inline``) or building it as a
hierarchical block did not help, because m150 then took 47 s and 71 s
against 45 s. The compiler cache is already shared where the flags match.
Of the mutant tests, only ``frame_large`` has the same build flags in the
test goal (the others run instrumented there), and in the run above its test
build took 6.8 s from the cache that the mutant copy had filled. Finally,
the default engines were the fastest. For ``eb_cluster.prove`` bitwuzla took
47 s, boolector 119 s and yices 141 s, and abc pdr gave no answer within
20 minutes. For ``eb_cluster.slots`` abc bmc3 took 99 s, bitwuzla 195 s,
yices 233 s and boolector 558 s. For ``eb_accept_queue.order_no_reuse``
bitwuzla took 439 s, yices and boolector gave no answer within 20 minutes,
and abc pdr, run beside bitwuzla, had none when bitwuzla closed the
induction after 530 s.

The savings above come to about 750 s on the loaded machine. With the loaded
figures scaled to a quiet one, we expect a quiet run of this release at 164
to 168 minutes of processor time, until the timed run confirms it.

Release 1.3 was measured in the same way as release 1.2 below: ``.ci/run``
on a clean clone, with an empty ``HOME`` (so an empty compiler cache) and
nothing else running on this 8-core machine, started as ``HOME=EMPTY_DIR
CI=true bash .ci/run`` in the clone and timed from start to exit.

.. list-table::
   :header-rows: 1

   * - Commit
     - Wall time
     - Last check of each goal (s after the checks started)
   * - 0dd72eb
     - 2,103 s (35 min 3 s)
     - elab 8, lint 43, test-second 640, formal 821, coverage 1,461,
       mutants 2,080, test 2,087
   * - c28c800
     - 2,730 s (45 min 30 s)
     - elab 7, lint 34, test-second 593, formal 802, coverage 1,487,
       test 2,067, mutants 2,715

The first run failed in its mutant goal alone. Rows m15, m83, m87 and m97 were
not applicable, because the lines that ``INPUT_MODE`` added to
``eb_regs_map`` and ``eb_timing`` had moved their text, which occurs more than
once in those files, off the recorded lines. The rows now name the lines the
text moved to, and each is killed by its test (``regs`` for three, ``timing``
for m87). The oversampled mode added 15 top-level tests and four target tests on each
build, the ``subtime``, ``pair_decide``,
``bunch_ped_odd`` and ``subtime_crosscheck`` checks, two formal checks and 30
mutant rows, six of which build the small top-level testbench, so the run is
about 280 s longer than the runs of release 1.2. The second run, with those
rows at their new lines, failed on m121 alone. That row changes a reset value
in ``eb_subtime``, and its miter proof, which had passed in the first run,
ran out of its 900 s on both of its tops, so the run waited 30 minutes for one
row. The bound checker of ``eb_subtime`` now checks every pipeline register
after reset, which kills m121 and the rows like it in seconds (see the sixth
draw under Verification runs), so no proof of that unit is left in the goal.
All other checks of the second run passed, and its test goal ended at 2,067 s.
The half hour is missed, as
it was in release 1.2 after two attempts at shortening the run (below), and
no further attempt was made for this release. The known issues list it.

Release 1.2 was measured with ``.ci/run`` on a clean clone, with an empty
``HOME`` (so an empty compiler cache) and nothing else running on this 8-core
machine, started as ``HOME=EMPTY_DIR CI=true bash .ci/run`` in the clone and
timed from start to exit. Every goal passed in the three runs below.

.. list-table::
   :header-rows: 1

   * - Commit
     - Wall time
     - Last check of each goal (s after the checks started)
   * - 6fafdf6
     - 1,848 s (30 min 48 s)
     - elab 6, lint 34, test-second 458, formal 743, coverage 1,409,
       mutants 1,810, test 1,835
   * - 53a063e
     - 1,960 s (32 min 40 s)
     - elab 7, lint 40, test-second 524, formal 1,117, test 1,399,
       coverage 1,591, mutants 1,949
   * - 1179e32
     - 1,823 s (30 min 23 s)
     - elab 6, lint 35, test-second 441, formal 743, coverage 1,338,
       test 1,779, mutants 1,812

All three miss the half hour that the requirements aim at. The third is a
run of the final code of this release, whose build and test files are those
of the first, so the spread of the first and third (1,848 s and 1,823 s) is
that of the machine. The known issues list the miss. The run is bound by its total
work rather than by one long chain. Before the changes below, a run of the
same checks with four job slots, on a machine that a layout shared, spent
13,514 s of processor time, and the quiet 8-core run of the previous landing
took 1,996 s. The mutant rows are about half of the work, then the testbench
builds of the test and coverage goals.

The changes keep every test, mutant row, proof and coverage goal, with the same
stimulus, seeds, depths and assertions:

* The miter proofs of the mutant rows merge equal registers with ABC's
  ``&scorr`` instead of ``scorr`` before the property engine. On the filter
  miter of m77 that step took 16 s instead of 852 s, and the whole row 538 s
  instead of 1,443 s. All ten rows with a miter proof still pass.
* The mutant goal runs the unchanged copies of its tests first, in a make of
  its own, which fills the compiler cache for the rows (88 of the 113 rows
  change only one to four generated files), and then the chip-level and
  wider-proof rows ahead of the others. With four job slots the mutant goal
  alone took 24 min 54 s from an empty cache, with 4,790 s in its rows
  against 6,766 s before.
* Unit testbenches whose runs take seconds compile at ``-O0`` (``SIM_QUICK_TOPS``
  in ``dv/sim.mk``). ``eb_bunch_ped_tb`` built in 59 s against 156 s. The
  register, timing and readout testbenches and the top-level testbench keep
  ``-O1``, because their runs took up to six times as long at ``-O0``.
* The test goal builds the top-level testbench of the large build first and
  then starts the tests with the longest time limit.

In the first run ``efficiency_bunch_large`` (370 s) still started 16 minutes
after its build was done, because make starts a goal whose build has finished
only after it has been through every other test of the goal. The second run
tried the tests of the large testbench in a make of their own, which started
that test as soon as its build was done, but the mutant rows then started
later and ended later, and the run took 1,960 s. That change was taken back,
so the code as it stands is that of the first run. The two
tests added in this release, ``sets_first_bcr`` and ``commit_first_bcr``, add
about 450 s of work (the large ``sets_first_bcr`` alone takes about four
minutes, because each of its rounds waits for the first wrap of the
free-running crossing number).

One ``.ci/run`` on a clean clone of release 1.1, with an empty ``HOME``, took
1,190 s (19 min 50 s) on this 8-core machine with no other work running, and
every goal passed: lint 4, test 125, test-second 50, elab 2, coverage 69
(line and branch 100 %, 58 of 58 cover points), formal 15 and mutants 85
checks, none failed. Its Python had SciPy from Debian's packages, installed
by an earlier ``.ci/run`` through the fallback for a Python that refuses pip.
The goals of ``make lint test test-second elab coverage formal mutants`` share
one pool of job slots, so they overlap. Read from its log, each goal's last
check ended this long after the checks started:

.. list-table::
   :header-rows: 1

   * - Goal
     - Last check ended
   * - ``elab``
     - 3 s
   * - ``lint``
     - 20 s
   * - ``test-second``
     - 235 s
   * - ``formal``
     - 610 s
   * - ``coverage``
     - 884 s
   * - ``mutants``
     - 1,034 s
   * - ``test``
     - 1,183 s

The longest single test is ``efficiency_bunch_large`` (286 s in that run). The
release 1.0 code took 867 s in the same way, before the bunch-position tests
and the fourth mutant draw were added. The run before that one stopped after
712 s on a CI machine with a full disk, because every mutant copy kept its
compiled model; ``dv/mutants/run.sh`` now deletes those files once a row's
outcome is written.

Cuts after the release 1.4 run
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every run of ``test-second`` was given the C source of the reference model,
so the second simulator compiled the model again for each of its 89 runs. The
model is now compiled once per goal into a shared library, with the compiler
flags that the simulator used for it (``-O1``), and every run loads that
library. The SystemVerilog of the testbench is still compiled once a run,
because the simulator keeps no compile between runs of a testbench that
imports C functions or starts from a random two-state state, neither in its
cache folder nor in its batch mode (``tools/README.rst`` has the details).

The goal was timed with ``/usr/bin/time -v make test-second`` in a fresh
build folder, counting user and system time of the whole make, before and
after the change. The machine was shared with other work under a load of 12
to 29, which stretches every figure, so the pair run side by side is the
fairer comparison. A single run of ``smoke_small`` was also timed eight times
each way, alternating.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Before (s)
     - After (s)
   * - Goal with 4 job slots, one run after the other
     - 404.9
     - 363.6
   * - Goal with 2 job slots each, both runs at the same time
     - 499.3
     - 392.2
   * - One run of ``smoke_small``, mean of eight
     - 3.07
     - 2.21

The library itself takes about 1 s to compile. All 89 runs passed in every
measurement, and in both pairs each run's log was the same, byte for byte,
before and after. We expect the goal to save about 0.9 s a run, or 80 s of
processor time in all, on a quiet machine.

We also looked for testbenches that two goals build with the same flags when
CI runs all goals together, and found none left to share. A dry run of
``make -n`` for the test, coverage, lint, elab and formal goals together lists
29 simulation builds, each in a folder of its own and each with its own top,
parameters or defines. The 25 builds with counted tests are made once with
coverage and serve both the test and the coverage goal, while the large
builds and the planted RAM collision are made once without. Lint and
elaboration do not build a testbench, and the second simulator compiles its
own. Of the unchanged copies in the mutant goal, only ``frame_large`` is built
with the same flags as in the test goal (no coverage, ``-O0``). The copy
builds it from its own copy of ``rtl/``, so the compiler cache already serves
its C++ (6.8 s for the test build in the earlier run above). Sharing the
whole build would mean changing the mutant runs, which were left alone.

Three other candidates were looked at and left as they are:

* ``learn_crosscheck`` runs the same simulation as ``bunch_learn_small``, with
  the model's learning dump switched on. On the instrumented small build that
  run took 2.5 to 2.8 s of CPU either way (three times each). Reading the dump
  from the ``bunch_learn_small`` run would tie the two checks together for
  less than 3 s.
* ``random_busy`` and ``pedestal_busy`` repeat the stimulus of ``random`` and
  ``pedestal`` on purpose, so that busy is compared in a run of its own.
* Each formal task reads and prepares its design before the solver starts.
  In one run of the formal goal with three job slots (914 s of CPU, all 21
  tasks passing), reading and preparing took 0.3 to 4.2 s a task and 26 s in
  all, from the logs of those steps. Six pairs of tasks read the same design
  with the same defines (the prove or bmc task and the cover task of
  ``eb_decide``, ``eb_decide_pair``, ``eb_event_out``, ``eb_readout`` and
  ``eb_readout_front``, and the slots and cover tasks of ``eb_cluster``), so
  5.3 s of it is done a second time. The solver takes the rest, and no two
  tasks prove the same properties at the same depth.

Proofs of the equivalent mutant rows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

In the run of release 1.4 the miter proofs were the longest mutant rows, with
708 s of processor time for m77 and 347 s for m51. We then timed every proof
that closes an equivalent row on its own, outside make. Each row got a folder
with ``gold/``, a copy of ``rtl/``, and ``rtl/``, the same copy with the row's
line changed, and ran the command that ``dv/mutants/run.sh`` gives it, timed
by ``/usr/bin/time`` (user plus system). For m51 that is::

    python3 dv/mutants/prove_seq.py --gold m51/gold --gate m51/rtl \
      --top eb_top --param NUM_SLICES=4 --require eb_cal \
      --keep eb_reset_tree,eb_tag_chain,eb_slice,eb_slice_array,eb_cal \
      --zero-init --work m51/miter/eb_top FILES_OF_RTL_EB_F

m22, m23 and m26 run on their module and then on the unit of their test, as
the runner does, and m46 runs eqy, which did not change. The old and the new
script ran side by side on each row, on this 8-core machine under a load of
about 20, so the two columns compare with each other but not with the CI run.
Under that load a second run of the same proof took up to half as long again,
so the rows of less than a minute, which spend most of their time reading and
flattening the design, show no change beyond that spread.

.. list-table::
   :header-rows: 1

   * - Row
     - Top of the proof
     - Before (s)
     - After (s)
   * - m22
     - ``eb_pattern``
     - 29
     - 31
   * - m23
     - ``eb_pattern``
     - 28
     - 30
   * - m26
     - ``eb_align_lock``, then ``eb_align``
     - 25
     - 23
   * - m46
     - ``eb_sat`` (eqy)
     - 23
     - 23, not run again
   * - m49
     - ``eb_top``
     - 49
     - 46
   * - m50
     - ``eb_top``
     - 38
     - 35
   * - m51
     - ``eb_top``
     - 167
     - 104
   * - m59
     - ``eb_top``
     - 29
     - 28
   * - m66
     - ``eb_top``
     - 103
     - 70
   * - m77
     - ``eb_fir``
     - 473
     - 95
   * - m144
     - ``eb_slice``
     - 8
     - 8
   * - All eleven
     -
     - 971
     - 493

Three changes make the difference. None of them touches the miter, which
still compares every output of the top in every cycle after a common reset,
and the proof is still unbounded.

* ``memory_share`` merges the write ports of each array before ``memory_map``
  turns it into registers. The reset loop of ``eb_fir`` writes each of the 60
  coefficient entries through a port of its own, and the mapping made 855,000
  cells of them in each copy (25 s and 1.6 GB). After the merge the filter maps
  to 38,600 cells in 1.7 s, and the miter of m77 builds in 21 s instead of
  289 s and 8 GB. The pass only folds ports of one array together, so the
  registers, their reset values and the order of the writes stay the same.
* The inputs of the miter come from Yosys's ``portlist`` instead of a JSON
  dump of the whole design, which was 166 MB for m77.
* ABC retimes (``dretime``) and rewrites (``drw``) what register
  correspondence leaves before pdr starts. On the AIG files of the old runs,
  the engine alone took 18 s instead of 50 s on m66, 17 s instead of 22 s on
  m22 and 72 s instead of 80 s on m51.

A change that does show still fails the proof. m52 and m53, which
``satdecide`` kills, give a counterexample on ``eb_cal`` in the second cycle
after reset, and m53 with the top and kept units of m51 gives one 82 cycles
after reset. m26 still fails on ``eb_align_lock`` before it passes on
``eb_align``. SymbiYosys replays each counterexample on the model before
retiming.

We tried other steps and left them out. Reading the sources with
``read_verilog -mem2reg`` built the filter in 1 s, but it changed the arrays of
``eb_cal`` as well, and m51 then took 174 s against 132 s for the old
script, with pdr going to frame 30 instead of 27. On the AIG files, ABC's
``dprove`` took 14 s on m66 and 71 s on m51, and interpolation (``int``) 15 s
and 107 s, but neither answered on m22 within 400 s. pdr with CTG handling
(``-n -c``) took 116 s on m51, against 80 s without it. The abc engine of
SymbiYosys must end in pdr in any case. No scope became smaller. The scope
rows on ``eb_top`` need the tag chain and the reset tree, which hide the
change, and the number of slices is part of the design under proof, so a top
with fewer slices would prove something else. m77 already runs on ``eb_fir``
with its multiplier alone.

Mutant rows on one build per testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Until this change every mutant row built the whole testbench of its test on a
copy of ``rtl/`` of its own, and 22 unchanged copies built the same
testbenches again. The 171 rows name only 23 tests on 20 simulation builds.
The runner now plants every row of a build in one copy behind a run-time
select (see the verification plan, Mutants), builds that copy once, and runs
each row and each unchanged test as one run of it. All 171 rows of the table
fit behind a select, so ``dv/mutants/own_copy.tsv`` lists none, and the old
path of a copy per row is left for rows that do not fit.

Both runners were measured on the mutant goal alone, each on a clean clone
with an empty ``HOME`` and so an empty compiler cache, with four job slots:

.. code-block:: sh

   HOME=EMPTY_DIR /usr/bin/time make mutants JOBS=4

A loop beside it sampled the size of ``build/`` with ``du`` every 20 s. The old runner ran on commit 1375706 and
the first version of the new one on commit 53bef7b, at the same time on this
8-core machine, which other work kept at a load of about 20. Commit 3a96296,
which trims each build to its simulator and compiles the cluster copy at
``-O1`` (see below), ran in the same way after both had ended, at a load of 3
to 12. Every run passed all 171 rows.

.. list-table::
   :header-rows: 1

   * - Runner
     - Wall time
     - Processor time (user + system)
     - Peak size of ``build/``
     - Summary of the goal
   * - a copy per row (1375706)
     - 3,030 s
     - 4,542 s (3,894 + 648)
     - 3.15 GB
     - 3,982 s in the rows, 556 s in the unchanged copies
   * - a copy per build (53bef7b)
     - 2,144 s
     - 2,161 s (2,029 + 132)
     - 3.66 GB
     - 1,457 s in the rows, 697 s in the builds and unchanged runs
   * - a copy per build, trimmed (3a96296), lighter load
     - 703 s
     - 1,870 s (1,725 + 145)
     - 1.29 GB
     - 1,206 s in the rows, 659 s in the builds and unchanged runs

Run side by side under the same load, the new runner took 48 % of the
processor time of the old one. Most of what is left is the equivalence
proofs, which are the same work as before. The 11 proved rows took 1,068 s
(983 s in the old run), m77 alone 472 s. The 158 killed rows took 375 s
against 2,975 s, and the 20 builds took 616 s. The first version had the
larger peak disk, because every planted build kept its objects until its last
row was done, while the old runner deleted the objects of a row as soon as its
outcome was written. The runner now deletes the objects once a build is done
and keeps only the simulator, which is 1.4 MB for the cluster testbench
against 162 MB for its whole build folder. In the run of 3a96296 the killed
rows took 269 s, the proved rows 922 s and the builds 594 s. Its lighter load
makes its figures smaller than they would be beside the old runner, so they
are not compared with the 4,542 s.

In each of the runs of the new runner, every row got the same verdict from
the same test as in the old run: 158 killed,
11 proved equivalent (one by eqy, three by a miter proof from reset, seven by
a miter proof on the wider top of ``scopes.tsv``) and two waived (m19, m65).
All 23 unchanged runs passed in every run. The first line of the outcome was
the same text as in the old run in 169 rows. In m170 and m171 the same checker of ``cluster``
failed at the same time (513 ns) in another instance of its generate loop,
``g_column[2].g_slot[2]`` against ``g_column[0].g_slot[1]``. Several
instances fail in that cycle, and the planted code presumably changes the
order in which the simulator evaluates them.

With one build per test, the optimization level of a build was weighed again.
Each testbench was built from an empty cache on one thread, and its test was
run three times through make (processor time, the mean of the three runs):

.. list-table::
   :header-rows: 1

   * - Build
     - Rows
     - Build at -O0 / -O1
     - Run at -O0 / -O1
   * - ``cluster``
     - 25
     - 36 s / 41 s
     - 3.7 s / 0.4 s
   * - ``tb_small`` (``sets_random_small``)
     - 9
     - 117 s / 165 s
     - 18.6 s / 3.1 s
   * - ``fir``
     - 7
     - 42 s / 57 s
     - 5.8 s / 4.0 s
   * - ``satdecide``
     - 9
     - 34 s / 41 s
     - 2.0 s / 0.6 s
   * - ``spy``
     - 6
     - 27 s / 30 s
     - 0.8 s / 0.4 s
   * - ``subtime``
     - 12
     - 25 s / 27 s
     - 0.3 s / 0.2 s

Only ``cluster`` gains clearly, so its copy is now compiled at ``-O1`` and the
others keep ``-O0``. Most rows of the small build stop within a few seconds,
so its faster runs would not pay for the longer build.

The fallbacks were tried by hand on ``crc16_step``. A row listed in
``own_copy.tsv`` ran on a copy of its own and was killed as before. A row
changed to text that does not compile made its planted build fail, so that row
went to a copy of its own and was reported as not applicable because it does
not build, and the unchanged run went to a clean copy and passed. A full disk
was not simulated, and neither a whole CI run nor a run on two cores was made.
The last change to the runner (7de202c) touches only its handling of a copy
that cannot be made and ran only in that trial.

Two-core run after the cuts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole CI run was then timed on two cores, on a clean clone with an empty
``HOME`` (so an empty compiler cache), started as ``time HOME=EMPTY_DIR
CI=true JOBS=2 taskset -c 0,1 bash .ci/run``. Other work ran on the remaining
six cores of this 8-core machine, and every process outside the run was kept
off cores 0 and 1.

The first such run, on commit 2cae2ec, failed in its mutant goal alone: all
23 unchanged runs failed with ``Can't write 'build/test/TEST/coverage.dat'``,
so no row could count. The goals that run together reach the copies through
the environment, and with coverage among them the copies built instrumented
testbenches whose coverage files went to a folder that the rows do not make.
A run of ``make mutants`` alone, as in the measurement above, does not see
this. The runner now removes that variable before it calls make in a copy
(commit 6b5f871). That run took 56 min 50 s, with 105 min 55 s of user and
7 min 3 s of system time.

The second run, on commit 6b5f871, passed every goal:

.. list-table::
   :header-rows: 1

   * - Goal
     - Checks
     - Processor time (s)
   * - ``lint``
     - 4 passed
     - 21
   * - ``test``
     - 213 passed
     - 2,229 in the runs, 1,118 in the builds
   * - ``test-second``
     - 90 passed
     - 431
   * - ``elab``
     - 2 passed
     - 2
   * - ``coverage``
     - 114 runs, line 100 %, branch 100 %, 80 of 81 cover points and one
       excluded
     - counted with the test goal
   * - ``formal``
     - 21 passed
     - 723
   * - ``mutants``
     - 171 passed (158 killed, 11 proved equivalent, 2 waived)
     - 872 in the rows, 641 in the builds and unchanged runs

It took 50 min 50 s of wall time, with 95 min 32 s of user and 5 min 29 s of
system time (101 minutes of processor time), inside the 90 minutes that the
two-core target allows and far inside the 120 minutes of a CI run. The last
result of the mutant goal came 2,362 s after the checks started and that of
the test goal 3,039 s after, so the test goal is now the longest.

Implementation
--------------

``make synth`` synthesizes both builds at the ASAP7 slow corner with the RAM
macros as black boxes. The rows of the builds below come from one ``make
SYNTH_THREADS=4 synth`` on the RTL with the trigger objects (commit 3efaa4e),
which met both builds with no change to the RTL. The large build took 978 s and
the small one 273 s, on a machine busy with other runs. A first attempt at the
large build was stopped by the kernel for lack of memory after 1,039 s of CPU
time, while other runs held most of the 23 GB. The area includes the macros.
Each fakeram7_2048x39 takes 3,387 um², so the 162 tables of the large build
take 548,690 um² and the 42 of the small build 142,253 um².

The worst path of the large build is the set compare of the filter in slice 14,
from the tag chain (``stage_reg[881]``) to ``set_differs_reg[2]`` (0.9 ps),
then the same compare in slice 0 (10.4 ps) and the peak finder of slice 5, from
the tag chain (``stage_reg[2360]``) to ``peak_reg`` (13.3 ps). In the small
build the worst path is that peak finder path in slice 1 (11.0 ps). None of the
paths that the estimate lists for either build (16 each, the worst of each
kind) is in ``eb_cluster`` or on the object lanes. ``eb_cluster`` alone (``make
build/synth/eb_cluster/result``, 16 slices, same commit) has 20,783 cells
(5,489 registers) and 2,990 um², and meets its estimate with 81 ps. Its worst
path is the three-row sum of stage 2, from ``element_reg[432]`` to
``column_sum_reg[530]`` (80.5 ps), a chain of full adders, because synthesis
spends spare time on area. Against release 1.3 the large build has 27,133 cells
and 6,341 registers more, and the small one 19,341 and 1,553.

The table gives the run on the release 1.4 RTL (commit f5c230a, after the
change of the readout's count since reset and the version), one ``make
SYNTH_THREADS=4 synth`` that met the large build with 1.5 ps and the small one
with 0.1 ps, in 830 s and 198 s. In both builds the worst path now runs from a
product register of the split multiply of the filter to the next add
(``u_multiply.product_reg[1]`` to ``sum234_reg[25]`` in slice 14 of the large
build, ``product_reg[0]`` to ``corrected01_reg[25]`` in slice 0 of the small
one). Neither is in ``eb_cluster``, on the object lanes or in the readout. The
earlier run on commit 3efaa4e, described above, met the large build with
0.9 ps and the small one with 11.0 ps, on other paths, although the RTL of
the slices did not change between the two runs. We did not look into why the
small build moved by 10.9 ps.

On the release 1.3 RTL (commit d61a2f0) one ``make SYNTH_THREADS=3 synth`` met
the large build with 9.3 ps and the small one with 3.4 ps, in 936 s and 215 s,
with 1,181,653 cells (309,921 registers) and 778,925 um² in the large build and
339,006 cells (91,535 registers) and 206,394 um² in the small one. In that run
the worst path of both builds was the read-modify-write of the learning
accumulator in ``eb_bunch_learn`` (``rmw2_sample_reg[0]`` to
``rmw3_new_sum_reg[24]``, 9.3 ps large, 3.4 ps small), followed in the large
build by the slope product of the calibration in slice 11 (9.4 ps) and a
stage-4 add of the filter in slice 12 (9.4 ps). None of the paths that the
estimate lists for either build (16 each, the worst of each kind) is in
``eb_subtime``, ``eb_decide`` or on the pair link.

On the release 1.2 RTL (commit 2f454c8) one ``make SYNTH_THREADS=4 synth``
met the large build with 5.9 ps on the filter total of slice 15 and the small
build with 8.3 ps on a stage-4 add of the filter. The paths discussed below are
those of the first run on the RTL with the coefficient sets, before the write
hold-off of ``eb_timing`` and the masking after the first BCR changed, except
where another run is named.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells (registers)
     - Area
     - Macros
     - Setup slack at 1,667 ps
   * - large
     - 1,228,186 (316,255)
     - 783,656 um²
     - 162 fakeram7_2048x39, 8 fakeram7_256x256, 1 fakeram7_256x32,
       176 fakeregfile_128x64
     - 1.5 ps (met), estimate of the layout by synthesis
   * - small
     - 344,521 (93,079)
     - 207,215 um²
     - 42 fakeram7_2048x39, 2 fakeram7_256x256, 1 fakeram7_256x32,
       44 fakeregfile_128x64
     - 0.1 ps (met), same estimate
   * - ``eb_cluster`` alone
     - 20,783 (5,489)
     - 2,990 um²
     - none
     - 81 ps (met), same estimate

The oversampled mode adds no macro. Each odd slice holds an ``eb_subtime``
(1,885 cells and 629 registers when synthesized alone), the tag is one bit
wider and the readout keeps the mode beside the set. The large build has 5,496
registers more than release 1.2 and the small one 1,566. The small build has
fewer cells than in release 1.2 (339,006 against 341,902), which was not
looked into.

The sets add no macro. Every filter keeps a shadow and an active copy of 60
entries of five coefficients (6,000 bits of flip-flops, against 1,500 with a
single set), so the large build has 73,452 registers more than release 1.1 and
the small one 18,804. Less its tables, the large build has 227,738 um² and the
small one 64,419 um², against 183,587 um² and 52,039 um² in release 1.1.

Synthesis trades area against every path until it is just met, so most
builds end within a few picoseconds of the clock and the worst path is the
one that was hardest to bring there. In the large build that is now the set
compare of the filter in slice 12, from the phase of ``tag_23`` in the tag
chain to ``set_differs_reg[3]`` (2.1 ps). The phase picks the shadow and the
active entry of set 3 for the coming channel, one of 15 each, and the two
50-bit words are compared. Next come the three-input add of stage 4 in the
filter of slice 5 (``g_tap[4].u_multiply.product_reg`` to ``sum234_reg[24]``,
2.5 ps, and 10.1 and 13.4 ps into bits 23 and 25), the write ready of the
register file (``phase_reg`` of ``eb_timing`` through ``write_hold`` to
``s_axil_wready``, 60.2 ps) and ``m_lane_sof`` (106.8 ps). In the small build
the worst path is the average of the pedestal in slice 2 (``s2_shift_reg`` to
``s3_average_reg[21]``, 36.5 ps), then the crossing counter through the
ready of the bunch-pattern port into ``s_axil_wready`` (41.2 ps), a tap
multiply of the filter (``tap_coef_reg`` to ``low_product_reg[19]``, 41.2 ps),
the coefficient write from ``cfg_addr_reg`` of ``eb_regs`` to a shadow entry of
the filter (48.5 ps) and the filter total (48.9 ps). Of the train position only the paths from
``rst_n`` into ``fill_set_reg`` (196.2 ps) and ``fill_position_reg``
(200.4 ps) are listed, both in the large build. The preselection of the filter
(``preselect_coef_reg``) and the set ring of the readout are not among the
worst four paths of each kind that the estimate lists for either build.
In the second run the worst paths were the filter total of slice 14
(``sum234_reg`` to ``total_reg[26]``, 1.8 ps) in the large build and the
pedestal average of slice 0 (6.8 ps) in the small one, and the write ready
followed the crossing counter with 41.2 ps (large).

With the bunch-position correction of release 1.1 the worst paths were the
stage-4 adds of the filter (``corrected01_reg``, 17.6 ps, large) and
``sum234_reg`` (3.3 ps, small). The release itself needed two attempts. With
the reset tree alone the large build missed by 1 ps on the filter total, then
a three-input add of ``sum01_reg``, ``sum23_reg`` and ``product4_reg``. The
fifth product now joins in stage 4, so the total is a two-input add, with the
same latency and bit-exact results.

The paths from ``rst_n`` do not limit either build. In the estimate its worst
endpoints are ``s_axil_bvalid`` (139.7 ps) and ``s_axil_rvalid`` (143.3 ps) in
the large build and ``s_axil_rvalid`` (87.5 ps) and ``m_axis_tvalid``
(90.3 ps) in the small build. Because ``write_hold`` now takes part in the
write ready, we timed every output from the ``rst_n`` port on the netlists of
this run as well, with an ideal clock as for the netlist slack of the summary.
Only six outputs are reached (``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid`` and
``m_axis_tvalid``), and the port drives 27 pins in the large build and 14 in
the small one (24 and 14 in the first attempt of the release). In the small
build, where we read each of the six paths in full, every one passes the AND
gate of the port gate. The worst of them is ``s_axil_wready``, with 137.3 ps
in the large build and 200.0 ps in the small one, then ``s_axil_awready`` with
193.9 ps and 256.4 ps. No path runs from ``rst_n`` to the output lanes.

Layout
~~~~~~

The small build is far past 40,000 cells, so ``make pnr`` lays it out unit by
unit, every unit from ``syn/config.mk`` and ``syn/eb_top.sdc``. The slice units,
``eb_timing``, ``eb_cluster`` and ``eb_reset_tree`` take their default
parameters (for the cluster finder and the reset tree that is 16 slices, as in
the large build). The chip-level units ``eb_sum``, ``eb_frame``,
``eb_readout``, ``eb_regs`` and ``eb_bunch_learn`` are laid out at the size of
the small build (``NUM_SLICES=4``) only, so those of the large build, its
readout among them, have no layout. ``eb_slice`` is laid out whole, and its parts from
``eb_align`` to ``eb_cal``, with ``eb_bunch_ped``, also on their own. The spy
and playback memories have no layout of their own.

In the table, cells and registers are those of synthesis, and the cell area is
that of the routed design without the macros. The slacks are those of the
routed design with extracted parasitics at the slow (WC) and fast (BC)
corners. Equivalence is that of the routed netlist with the RTL, and reset is
the gate-level reset run of the synthesized netlist. Every row comes from one
whole ``make pnr`` on the release 1.3 RTL (commit d61a2f0; the later commits
of the release change no RTL, constraint, layout setting or tool script), which
took 48.5 minutes on four cores while synthesis and tests ran beside it, and
the table is printed from its results by ``syn/layout_table.py``. Since the
oversampled mode, ``eb_subtime`` is laid out on its own and ``eb_slice`` also
as an odd slice (``SLICE = 1``, run ``eb_slice_odd``), which holds
``eb_subtime``, the partner's veto on the link and the time word of
``eb_cal``.

All 19 layouts, all 19 equivalence checks and all 19 reset runs passed, and so
did the reset run of the small build as a whole
(``build/pnr/small/gate/result``), whose 64 bits of ``m_axis_tdata`` stay
unknown, as an output word may. Every unit routes with no unrouted net and no
DRC violation and meets setup and hold at both corners. The goal itself
failed in that run, on its synthesis summary only. ``eb_slice_odd`` is the
one run that is no module of the file list, so make treated its synthesis
result as an intermediate file and deleted it once the layout and the reset
run had used it, and the summary then found no result. ``syn/syn.mk`` now
keeps those results, and ``make pnr PNR_RUNS=eb_slice_odd`` with that change
passed every check (the same slacks as in the table, and the reset run of the
small build).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_timing``
     - 3,712 (1,088)
     - 673
     - 256.8 / 41.5
     - 390.3 / 8.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_tag_chain``
     - 15,416 (5,120)
     - 2,788
     - 428.1 / 45.8
     - 481.5 / 10.1
     - 0
     - 0
     - pass
     - pass
   * - ``eb_align``
     - 1,765 (451)
     - 298
     - 394.4 / 33.8
     - 727.2 / 9.1
     - 0
     - 0
     - pass
     - pass
   * - ``eb_ped``
     - 6,460 (1,879)
     - 1,016
     - 364.6 / 43.5
     - 747.3 / 8.4
     - 0
     - 0
     - pass
     - pass
   * - ``eb_fir``
     - 30,562 (7,915)
     - 4,782
     - 253.8 / 42.5
     - 702.4 / 8.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_bunch_ped``
     - 4,430 (1,210)
     - 1,193
     - 128.3 / 50.0
     - 642.9 / 11.1
     - 0
     - 0
     - pass
     - pass
   * - ``eb_peak``
     - 2,572 (799)
     - 419
     - 421.4 / 40.2
     - 765.0 / 13.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_sat``
     - 4,647 (1,690)
     - 815
     - 612.1 / 38.5
     - 867.2 / 7.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_decide``
     - 3,762 (1,104)
     - 605
     - 414.6 / 28.9
     - 767.0 / 11.8
     - 0
     - 0
     - pass
     - pass
   * - ``eb_cal``
     - 4,753 (1,552)
     - 792
     - 281.2 / 27.6
     - 831.2 / 7.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_subtime``
     - 1,885 (629)
     - 314
     - 434.6 / 29.1
     - 831.9 / 8.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_slice``
     - 60,754 (16,850)
     - 12,517
     - 3.2 / 34.2
     - 577.3 / 10.3
     - 0
     - 0
     - pass
     - pass
   * - ``eb_slice_odd``
     - 62,308 (17,495)
     - 11,709
     - 151.6 / 39.4
     - 645.4 / 11.4
     - 0
     - 0
     - pass
     - pass
   * - ``eb_sum``
     - 1,758 (463)
     - 279
     - 249.4 / 18.4
     - 678.2 / 9.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_frame``
     - 4,962 (2,103)
     - 1,059
     - 681.8 / 40.9
     - 876.4 / 6.9
     - 0
     - 0
     - pass
     - pass
   * - ``eb_readout``
     - 39,272 (13,358)
     - 8,757
     - 116.1 / 26.8
     - 614.8 / 14.1
     - 0
     - 0
     - pass
     - pass
   * - ``eb_regs``
     - 9,084 (2,872)
     - 1,543
     - 268.1 / 47.8
     - 400.0 / 10.2
     - 0
     - 0
     - pass
     - pass
   * - ``eb_bunch_learn``
     - 2,101 (577)
     - 467
     - 318.1 / 44.5
     - 754.4 / 9.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_reset_tree``
     - 380 (189)
     - 80
     - 419.7 / 43.0
     - 470.3 / 9.0
     - 0
     - 0
     - pass
     - pass

The thinnest margins of the run are the setup slack of ``eb_slice`` at WC,
3.2 ps on the path from the input port ``tag_24[3]`` (a bit of the phase) to a
history register of the filter, the hold slack of ``eb_frame`` at BC, 6.9 ps,
and the hold slack of ``eb_sat``, ``eb_cal``, ``eb_ped``, ``eb_timing`` and
``eb_fir`` at BC, 7.5 to 8.5 ps. The even slice had 4.8 ps in the release 1.2
run on another path (``cfg_addr[5]`` to the playback write flag), and the odd
slice, whose netlist adds ``eb_subtime`` to it, has 151.6 ps, so the slice's
margin still moves by tens of picoseconds between layouts of nearly the same
netlist.

The hold margin of repair is 15 ps for ``eb_readout``, ``eb_bunch_ped`` and
``eb_slice`` and 5 ps for every other unit. With 5 ps, an earlier layout of
the readout missed hold at WC by 0.5 ps, on a path from a pipeline memory
macro to the copy engine. The macros get their clock about 230 ps before the
copy engine registers do, and their read data then arrives just after the
hold time. The tables of the bunch-position unit have the opposite case,
given below.

The readout also keeps a setup margin of 50 ps in repair, where every other
unit keeps none. In a first full ``make pnr`` on the RTL with the reset tree
the readout missed
setup at WC by 35.4 ps, on the path from ``tag_0`` through the age adder of the
copy engine to ``age_reg[11]``, while every other check of the run passed.
After global routing, where the last repair runs, the worst setup slack of the
unit was 3.8 ps, and the parasitics of the detailed route took it to -35.4 ps.
That path also carried 24 hold buffers behind the adder for its short bits,
although it had 80 ps of hold slack at BC and 187 ps at WC in the routed
design. With the margin the readout met setup at WC with 117.6 ps in the
release run and with 26.5 ps in the run of the table, on the same path from
``tag_0[16]``. The readout's RTL did not change between the two, but its tag
ports grew by the renumber bit.

Layout of the trigger-object units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trigger objects add ``eb_cluster`` as a layout run and change two units
that were laid out before, ``eb_frame`` (the object lanes) and ``eb_regs``
(``SEED_THRESHOLD``). ``eb_cluster`` keeps its default of 16 slices, the grid
of four columns by 15 rows of the large build. In the single column of the
small build the east compares fold away and the threshold drives 15 compares
instead of 60, so the large grid is the harder case for timing. ``eb_frame``
and ``eb_regs`` keep the size of the small build as before.

No other laid-out unit changed, so we laid out these three alone, with one
``make pnr PNR_RUNS="eb_cluster eb_frame eb_regs"`` on commit a1c3f06 (its
RTL, constraints, layout settings and tool scripts are those of commit
3efaa4e). That goal also ran the reset run of the small build whole. It took
11.4 minutes on four cores beside other runs, 335 s of them in the synthesis
of the small build, and the layouts took 128 s (``eb_cluster``), 73 s
(``eb_frame``) and 85 s (``eb_regs``). The rows below are printed from its
results by ``syn/layout_table.py`` and replace nothing in the table above,
whose rows of ``eb_frame`` and ``eb_regs`` are those of release 1.3.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_cluster``
     - 20,783 (5,489)
     - 3,668
     - 531.6 / 37.1
     - 898.1 / 6.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_frame``
     - 5,557 (2,298)
     - 1,215
     - 644.0 / 27.6
     - 860.0 / 3.7
     - 0
     - 0
     - pass
     - pass
   * - ``eb_regs``
     - 9,215 (2,884)
     - 1,553
     - 259.4 / 50.5
     - 391.6 / 9.4
     - 0
     - 0
     - pass
     - pass

All three layouts route with no unrouted net and no DRC violation, meet setup
and hold at both corners and are proved equal to their RTL, and their reset
runs pass. The reset run of the small build as a whole
(``build/pnr/small/gate/result``) passed too. ``m_object_data`` is one of its
seven output words and stays known, and only the 64 bits of ``m_axis_tdata``
stay unknown, as before. ``eb_cluster`` has no one-bit output, so its own reset
run judges no control output, but it counted all 688 bits of
``object_column`` known in the 256 cycles after the reset.

Synthesis estimated 81 ps of setup slack for ``eb_cluster``, and the routed
layout has 531.6 ps at WC, on the three-column window sum from
``column_sum_reg`` to ``window_sum_reg``. Its thinnest figure is the hold
slack at BC, 6.7 ps, from ``window_sum_reg`` to ``body_reg`` of a column, a
stage with no logic between the registers. The hold slack of ``eb_frame`` at
BC fell from 6.9 ps to 3.7 ps. That path is the payload shift of tower lane 1
(``payload_reg[27]`` to ``payload_reg[43]``) in ``eb_frame_lane``, which the
object lanes did not change. We did not look further into why it moved.

Two more units changed after those runs. ``eb_readout`` now takes the number
of crossings since reset from the crossing index (the window of crossing 0 was
sent as data lost after a first BCR that cut its crossing short), and
``eb_regs`` reads version 1.4. We laid them out again with one ``make
PNR_RUNS="eb_readout eb_regs" pnr`` on commit f5c230a, which also ran the reset
run of the small build whole again. Every check of that goal passed (7 of 7).
The rows below are printed by ``syn/layout_table.py`` from its results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_readout``
     - 39,267 (13,351)
     - 8,641
     - 14.9 / 34.8
     - 608.5 / 5.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_regs``
     - 9,146 (2,884)
     - 1,550
     - 253.6 / 43.8
     - 392.4 / 9.0
     - 0
     - 0
     - pass
     - pass

The setup slack of ``eb_readout`` at WC fell from 116.1 ps in release 1.3 to
14.9 ps. The change removed one 8-bit counter and added a flag and a
multiplexer. We did not look into the path that now sets the figure.

Synthesis and layout with readout compression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Readout compression adds the record encoder (``eb_comp_encoder``) and the code
packer (``eb_comp_pack``) to the output stage of ``eb_readout``, and carries
the compress setting from ``eb_regs_shadow`` through ``eb_timing`` and the
accept queue to it. We therefore synthesized both builds again and laid out
the three layout units whose RTL changed, ``eb_readout``, ``eb_regs`` and
``eb_timing``. The change to ``eb_top`` itself is covered by the builds and
the reset run of the small build. Every run below is on commit a2270d9, with
at most four threads or cores a run, while other users' runs shared the
machine. Each target passed at its first attempt, and no RTL, constraint or
layout setting was changed for them. The run times are in
``tools/README.rst``.

In the synthesis table the slack is the estimate of the layout by synthesis,
and the area of the builds includes the macros. ``eb_readout`` takes the
parameters of the small build (``NUM_SLICES=4``), as for its layout. The rows
of ``eb_regs`` and ``eb_timing`` come from the synthesis that their layout
goals ran. The small build gave the same figures in its reset run
(``make build/pnr/small/gate/result``) as in ``make synth``.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Cells (registers)
     - Area um²
     - Setup slack ps
     - Worst path
   * - large
     - ``make synth``
     - 1,219,177 (319,685)
     - 784,391
     - 4 (met)
     - ``u_tag_chain.stage_reg[881]`` to ``set_differs_reg[3]`` of the
       filter in slice 4 (3.8)
   * - small
     - ``make synth``
     - 358,267 (96,511)
     - 209,088
     - 4 (met)
     - ``u_tag_chain.stage_reg[882]`` to ``set_differs_reg[3]`` of the
       filter in slice 3 (3.8)
   * - ``eb_readout``
     - ``make build/synth/eb_readout/result``
     - 52,211 (16,774)
     - 22,327
     - 1 (met)
     - ``u_accept_queue.queue_rd_ptr_reg[1]`` to
       ``u_copy_engine.work_central_reg[11]`` (0.6)
   * - ``eb_comp_encoder``
     - ``make build/synth/eb_comp_encoder/result``
     - 10,834 (3,102)
     - 1,598
     - 6 (met)
     - ``in_words[65]`` to ``diff_m_reg[4][2]`` (5.5)
   * - ``eb_comp_pack``
     - ``make build/synth/eb_comp_pack/result``
     - 1,689 (213)
     - 189
     - 4 (met)
     - ``flush`` to ``buffer_reg[64]`` (4.1)
   * - ``eb_regs``
     - ``make build/pnr/eb_regs/layout/result``
     - 9,150 (2,885)
     - 1,351
     - 2 (met)
     - ``u_axil_slave.read_addr_reg[4]`` to ``u_shadow.rate_gate_reg[4]``
       (2.5)
   * - ``eb_timing``
     - ``make build/pnr/eb_timing/layout/result``
     - 3,717 (1,094)
     - 891
     - 17 (met)
     - ``bcr_strobe`` to ``orbit_count_reg[23]`` (17.2)

Both builds meet, on the set compare of the filter as in earlier runs. No path
of the readout is among the 16 that the estimate lists for either build, but
for ``m_axis_tlast`` (221.6 ps large, 311.7 ps small). Against release 1.4 the
small build has 13,746 cells and 3,432 registers more, and the large build
3,430 registers more but 9,009 cells fewer, which we did not look into.
``eb_readout`` grew by 12,944 cells and 3,423 registers, about the size of the
encoder and the packer synthesized alone. In the readout the encoder's paths
come next after the path from the accept queue into the copy engine, from ``pick_option_reg[1]`` to
``field_base_reg[3]`` (1.8 ps) and from ``cur_zs_reg`` of the record stage to
``diff_m_reg[2]`` (2.8 ps). As noted above, synthesis spends spare time on
area, so a slack of a few picoseconds only says that the path was brought to
the clock. The worst paths of the encoder and the packer alone start at their
input ports, whose delays the constraints of the block set.

The layout rows are printed by ``syn/layout_table.py`` from the results of
``make build/pnr/UNIT/layout/result build/pnr/UNIT/equivalence/result
build/pnr/UNIT/gate/result`` for each unit. They replace the rows of these
units in the tables above for the RTL with compression.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_readout``
     - 52,211 (16,774)
     - 10,683
     - 18.9 / 14.5
     - 613.5 / 13.1
     - 0
     - 0
     - pass
     - pass
   * - ``eb_regs``
     - 9,150 (2,885)
     - 1,555
     - 263.9 / 45.4
     - 396.0 / 9.3
     - 0
     - 0
     - pass
     - pass
   * - ``eb_timing``
     - 3,717 (1,094)
     - 662
     - 331.7 / 27.4
     - 425.6 / 8.4
     - 0
     - 0
     - pass
     - pass

All three units route with no unrouted net and no DRC violation, meet setup
and hold at both corners and are proved equal to their RTL, and their reset
runs pass. So does the reset run of the small build as a whole
(``make build/pnr/small/gate/result``), where only the 64 bits of
``m_axis_tdata`` stay unknown, as before.

The setup slack of ``eb_readout`` at WC is 18.9 ps, against 14.9 ps in
release 1.4, and it is set by the same path, from the input port
``tag_0[16]`` through the age adder of the copy engine to ``age_reg[11]``.
That path carries 22 hold buffers, 8 in front of the adder and 14 behind it.
An input changes 50 ps after the ideal clock edge by the constraints, while
the clock reaches ``age_reg`` about 448 ps late, so hold repair pads every
path from a tag port. The worst hold is 14.5 ps at WC, from a pipeline memory
macro to ``u_copy_engine.write_data_reg[15]`` as before, and 13.1 ps at BC,
from ``end_head_reg[75]`` to ``near_head_reg[75]`` of the encoder, a stage
with no logic between the registers. ``eb_regs`` has 263.9 ps of setup at WC
(``write_hold`` to ``s_axil_awready``) and 9.3 ps of hold at BC in its rate
meter, and ``eb_timing`` 331.7 ps (``bcr_strobe`` to ``phase_next[2]``) and
8.4 ps in the accept entries.

We also timed the compression paths by hand in OpenSTA, on the routed netlist
of ``eb_readout`` with its extracted parasitics at WC, which gave 18.8 ps for
the unit as a whole. The worst endpoint in the encoder has 338.1 ps
(``diff_m_reg[3][13]`` to ``part_low_reg[0][15]``), in the packer 80.7 ps
(from ``rst_n`` into ``buffer_reg[183]``) and in the record stage 468.3 ps.
The packer's hold register drives the advance of every encoder stage and of
the record stage, and the worst path from it has 665.2 ps and the worst path
into it 365.2 ps. The fan-out of the hold therefore needs neither a register
tree nor duplicated hold registers at this size.

The cell area of the readout grew from 8,641 um² to 10,683 um². Its clock
tree spans 272.6 ps to 519.1 ps, and after the tree 13,628 endpoints were
short of the hold margin. The hold repair there stopped at its buffer limit,
the repair after global routing finished the job, and the routed unit holds
20,914 hold buffers. We followed each chain of them to the first register
behind it. Roughly 2,150 chains lead into the encoder and the packer, 6,450
into the accept queue and 2,800 into the buffer rows of the output stage, and
the rest into other registers and the pipeline memory. Because we have no
such count for the release 1.4 layout, we cannot say how much of this is new.
A larger readout could leave hold repair short of buffers.

After the packer change
~~~~~~~~~~~~~~~~~~~~~~~

The code packer then learned to take a code in the same cycle as a beat
(``code_room``), which changed ``eb_comp_pack``, ``eb_event_pack`` and
``eb_event_out``, and the readout was laid out again on commit 1a41480. On
that RTL ``make synth`` met the small build with 6 ps but missed the large one by
2 ps (-1.9 ps from a stage of the reset tree to ``rmw_value_reg[6]`` of
``eb_bunch_ped`` in slice 0, a path that compression does not touch). The
read-modify-write value of ``eb_bunch_ped`` is data whose bits the reset mask
selects, so it now takes no reset (commit 57e0701), and ``make
build/synth/large/result`` then met with 6 ps, on the filter products of
slice 3 (6.3 ps), with 1,222,602 cells and 319,685 registers, and ``make
build/synth/small/result`` met with 6 ps on the filter products of slice 0
(6.2 ps), with 356,946 cells and 96,511 registers. The reset run of the small
build on that netlist (``make build/pnr/small/gate/result``) passed, every
control output known 256 cycles after reset and only the 64 bits of
``m_axis_tdata`` unknown, as before. Because that
change is in ``eb_bunch_ped``, its own layout and those of ``eb_slice`` and
``eb_slice_odd`` were run again with ``make build/pnr/UNIT/layout/result
build/pnr/UNIT/equivalence/result build/pnr/UNIT/gate/result``, with three
cores each beside other runs. The rows below replace those of these units in
the tables above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_readout``
     - 52,329 (16,774)
     - 10,780
     - 44.0 / 25.8
     - 618.7 / 13.8
     - 0
     - 0
     - pass
     - pass
   * - ``eb_bunch_ped``
     - 4,447 (1,210)
     - 1,162
     - 249.0 / 56.4
     - 705.5 / 12.8
     - 0
     - 0
     - pass
     - pass
   * - ``eb_slice``
     - 60,651 (16,850)
     - 12,045
     - 70.8 / 46.8
     - 591.5 / 13.5
     - 0
     - 0
     - pass
     - pass
   * - ``eb_slice_odd``
     - 62,441 (17,495)
     - 12,190
     - 40.9 / 21.8
     - 585.3 / 11.9
     - 0
     - 0
     - pass
     - pass

Every unit routes with no unrouted net and no DRC violation, meets setup and
hold at both corners, is proved equal to its RTL and passes its reset run.
The setup slack of ``eb_readout`` at WC is 44.0 ps after the packer change,
against 18.9 ps before it.

Hold at the fast corner after the detailed route
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the previous whole run the slice missed hold at BC by 2.8 ps, at the
``wd_in[17]`` pin of a table macro of column 1, driven by
``port_wdata_reg[17]`` through one inverter. Repair had put no hold buffer on
that pin. The last hold repair of the flow works on the wire estimates of the
global route, where this path had 23.5 ps of hold slack at BC, above the
margin of 15 ps. The detailed route then took the net's long vertical run on
M7 instead of the planned M3, which cut its wire delay from 39.8 ps to
18.9 ps, and the clock of the macro arrived 13.9 ps after that of the
register instead of 8.8 ps. The final extraction gave -2.8 ps. Across the 512
input pins of the table macros the hold slack at BC fell by 9.4 ps in the
median and by up to 48.2 ps from the estimate to the final extraction, while
the register endpoints moved by 0.1 ps in the median. The tables' pins are
long vertical nets, which the detailed route moves to the upper layers.

A wider margin in the repair at global route does not help. With 35 ps the
repair of the slice reached its buffer limit and the layout missed hold by
193.9 ps at WC. The slice and ``eb_bunch_ped`` now repair hold once more on
the extracted wires of the detailed route, with a margin of 5 ps
(``ROUTED_HOLD_SLACK_MARGIN`` in ``syn/config.mk``, the hook in ``tools/``).
In the first layout with this repair, the slice started from -2.9 ps, took 657
hold buffers and 278 resized cells on the routed design, and ended with 13.0
ps of hold at BC and 42.2 ps of setup at WC. ``eb_bunch_ped`` went from 0.9 ps
to 13.5 ps of hold at BC. No other setting, and no setting of another unit,
changed. The clock, its uncertainty and the port delays are those of
``syn/eb_top.sdc`` as before.

Macros of the readout
~~~~~~~~~~~~~~~~~~~~~

``eb_readout`` holds 32 fakeregfile_128x64 (the pipeline memory) and 2
fakeram7_256x256 (the derandomizer). Each macro has all its signal pins on one
vertical edge, on M4, at a pitch of 144 nm. Left to the macro placer of the
flow, the macros were packed over the lower part of the core with channels of
about 10 um, and many pin edges faced the back of the next macro. The earlier
attempts ended at 2,396 violations (10 um halo, 20 % utilization) and 2,560
(20 um halo, 12 %). We ran the first one again and stopped it in the fifth
pass of the router, at 1,869 violations. Of these, 1,845 lay within 0.3 um of a
pin edge, 1,733 of them M4 spacing to a fixed shape, and 15 of the 32 register
files had 80 to 193 each.

The fixed shapes are the macros' own supply straps. They are 96 nm wide, lie
every 384 nm on M4 and end 48 nm inside the pin edge, and a shape that wide
needs 72 nm to any other M4 shape. The markers lie between the pin edge and
the strap ends, on the pins' own tracks and on the tracks in front of the
straps. A wire that runs on a pin's own track and ends on the pin is accepted,
but a via or a wire end on M4 in front of a strap is not, and the router cannot
move it. In ``eb_align``, whose one macro faces open rows, the pins we looked
at were all reached on M4 from outside, and that unit routed clean.

We now place the readout macros with ``syn/readout_macros.tcl``, in six
columns whose pin edges face three cell regions. One column lines each side of
the core, and two pairs stand back to back between the regions, with the two
RAMs at the top of the second pair. Macros in a column are 2.4 um apart. Each
pin edge lies halfway between two pairs of M5 supply stripes (pitch 5.4 um),
so that none of the stripes' vias onto the straps comes near the pins. Cells
keep 4 um off a pin edge (a soft blockage) besides the rows that the
platform cuts 2 um round every macro, and the macro power grid is the
platform's (halo 2 um, M4 straps joined to the M5 stripes). Because columns
line the left and right edges, the readout's pins are on the top and bottom
edges. The die is 284 by 258 um, a core of 71,048 um² of which the cells take
32 % after repair, where the first attempt had 93,680 um² at 20 %.

For every unit with macros, ``syn/macro_pin_edges.tcl`` runs after macro
placement and blocks M3 and M5 in a strip from 0.15 um outside to 0.1 um
inside each pin edge, so that the pins can only be reached on M4, along their
own tracks. The whole slice needed it as well. When its three macros were
still placed by the flow, and before the strips were added, the router's
report held 331 violations, all at the pin edges of the align and playback
memories (305 of them M4 spacing to the straps), when we stopped that run. The
first deliberate placement of the readout, on the RTL with the run FIFO of 4,
routed with no violation with the strips in its own script, and the final
layout took 6 minutes on four cores.

Macros of the bunch-position tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each table of ``eb_bunch_ped`` (five per slice) and the accumulator of
``eb_bunch_learn`` is an ``eb_ram_1p`` of 4,096 by 39 bits, built from two
fakeram7_2048x39. That macro is 20.33 um wide and 166.6 um high, with all 92
signal pins on its left edge, on M4, spread over the whole height. We place
these macros with ``syn/bunch_macros.tcl`` in one row along the bottom of the
core. The two macros of a table face each other across a channel of cells,
where the port registers of that table can sit close to both, and
neighbouring tables stand back to back. Every pin edge keeps the stripe phase
of the readout, and cells keep 4 um off each pin edge in a soft blockage, as
there.

The script takes the widest channel on the 5.4 um stripe pitch that fits the
core. With a core 328 um wide, ``eb_bunch_ped`` gets channels of 21.6 um and
a table every 64.8 um. The cut rows leave 17.6 um of each channel to cells,
which keeps the tap cells, since rows under 14 um beside a macro get none.
``eb_bunch_learn`` has one table in a core 90 um wide, with a channel of
43.2 um. Above the row there is a band of about 29 um for the rest of the
logic, and the pins go on the top edge and on the sides above the macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Die (um)
     - Macros
     - Channel
   * - ``eb_bunch_ped``
     - 332 by 200
     - 10 fakeram7_2048x39
     - 21.6 um
   * - ``eb_bunch_learn``
     - 94 by 200
     - 2 fakeram7_2048x39
     - 43.2 um
   * - ``eb_slice``
     - 332 by 224
     - 10 fakeram7_2048x39, 3 fakeregfile_128x64
     - 21.6 um

The whole slice uses the same script. Its ten tables form the same row, the
rest of the slice takes the channels and the 53 um above the row, and the
three register files of
the align, playback and spy memories stand along the top edge, spread evenly
with their pins to the left, each facing open rows.

The table macros need 50 ps of hold on their inputs and get their clock
about 20 ps after the port registers that drive them. With the hold margin of
5 ps, the first layout of the whole slice missed hold at BC by 3.3 ps on
``addr_in[9]`` of a table of column 0, with 118.6 ps of setup slack at WC.
``eb_bunch_ped`` and ``eb_slice`` now keep the readout's margin of 15 ps, and
both meet. With the wider margin, the setup slack of the slice at WC fell to
5.3 ps, on the path from the input port ``tag_76[3]`` to the range registers
of ``eb_decide``. That path carries 27 hold buffers. An input
changes 50 ps after the ideal clock edge by the constraints, while the clock
tree reaches the registers of the slice some 270 ps late, so hold repair pads
every path from an input port, and the wider margin pads it further.

Synthesis and layout after the table-address and test-pulse repairs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two repairs change the RTL of layout units. ``eb_regs_table`` steps
``TABLE_ADDR.x`` in the cycle a ``TABLE_DATA`` access starts and holds a
``TABLE_ADDR`` write for the two cycles after the AR handshake of a
``TABLE_DATA`` read, which reaches ``eb_regs``. The test-pulse sequencer loads
its settings in the cycle that decides a commit, which reaches
``eb_timing``. Both builds were synthesized again, and ``eb_regs`` and
``eb_timing`` were laid out again from scratch with the settings, constraints
and tool scripts of the earlier layouts. No ECO or metal change was used, and
none is kept in the tree. Every run below is on commit 1153cd7, with four
threads or cores a run while other runs shared the machine, and each passed at
its first attempt. The commands were ``make synth`` (490 s for the large
build, 131 s for the small one) and ``make pnr PNR_RUNS="eb_regs eb_timing"``
(layouts 52 s and 62 s, equivalence 4 s and 3 s, the small build synthesized
again in 139 s for its gate runs).

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Cells (registers)
     - Area um²
     - Setup slack ps
     - Worst path
   * - large
     - ``make synth``
     - 1,232,677 (319,685)
     - 785,100
     - 18 (met)
     - ``tap_coef_reg[4][1]`` to ``low_product_reg[19]`` of the filter in
       slice 7 (17.8)
   * - small
     - ``make synth``
     - 356,924 (96,511)
     - 209,016
     - 3 (met)
     - ``rmw2_sample_reg[0]`` to ``rmw3_new_sum_reg[24]`` of
       ``eb_bunch_learn`` (3.2)
   * - ``eb_regs``
     - ``make pnr PNR_RUNS="eb_regs eb_timing"``
     - 9,155 (2,885)
     - 1,352
     - 1 (met)
     - ``u_axil_slave.read_addr_reg[4]`` to ``u_status.lost_count_reg[30]``
       (1.0)
   * - ``eb_timing``
     - ``make pnr PNR_RUNS="eb_regs eb_timing"``
     - 4,211 (1,094)
     - 925
     - 7 (met)
     - ``crossing_reg[4]`` to ``u_pattern.empty_reg`` (6.7)

The rows below are printed by ``syn/layout_table.py`` and replace those of
``eb_regs`` and ``eb_timing`` in the tables above.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (registers)
     - Cell area um²
     - WC setup / hold ps
     - BC setup / hold ps
     - DRC
     - Unrouted
     - Equivalence
     - Reset
   * - ``eb_regs``
     - 9,155 (2,885)
     - 1,549
     - 291.6 / 40.5
     - 409.3 / 10.2
     - 0
     - 0
     - pass
     - pass
   * - ``eb_timing``
     - 4,211 (1,094)
     - 710
     - 266.7 / 33.1
     - 396.9 / 9.3
     - 0
     - 0
     - pass
     - pass

Both units route with no unrouted net and no DRC violation, meet setup and
hold at both corners, are proved equal to their RTL and pass their reset runs.
The sequencer added 494 cells to ``eb_timing``, and its setup slack at WC fell
from 331.7 ps to 266.7 ps, with ``crossing_reg`` to ``u_tp.remaining_reg``
(the count of a request taken in the commit cycle) now the worst path between
registers. The reset run of the small build as a whole passed
(``make build/pnr/small/gate/result``).

The small build's netlist also ran the top-level smoke test
(``eb_top_smoke_tb``) in the simulator, started from unknown values, in place
of the RTL top (``make build/pnr/small/gate_top/result``, 14 s, 27.5 s of
CPU). It drives lane traffic and register writes, reads and commits, takes
three accepts under random backpressure and checks 303 valid frames (239 of
them word by word) and every beat of the three events against values worked
out from its stimulus, and every control output is known from the end of
reset on. It passed. Netlist copies with one output register of
``m_axis_tdata`` tied to 0 or one object-lane register left open failed it,
and so did the RTL with one sample word of the copy engine changed (all three
were deliberate test faults in scratch copies, never committed).

Verification runs
-----------------

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make coverage``
     - line 100 % (626 of 626), branch 100 % (1,098 of 1,098) of the RTL
       (minimum 90 %) with six exclusions (seven points), and all 75 cover
       points of the plan hit, none excluded
   * - ``make formal``
     - 17 checks pass, 8 of them unbounded proofs
   * - ``make mutants``
     - 172 rows in seven draws: 159 killed, 11 proved equivalent (1 by eqy, 10
       by a miter proof from reset, 7 of them on a wider top), 2 waived with
       their reasons (m19, m65, see below)

These rows come from the ``.ci/run`` of release 1.3 (commit 0dd72eb, see CI
run time), except the four mutant rows whose lines moved (m15, m83, m87,
m97) and the five rows of ``eb_subtime`` that change a reset value (m118,
m121, m122, m124, m126), which ran after it as ``make
build/mutants/mNN/outcome`` and are killed, and the 30 rows of the seventh
draw (m147 to m176), which ran the same way on the object RTL and are killed,
m176 by the sharpened smoke test (see the seventh draw below).
Coverage merged the tests of the small build and the unit tests. The
exclusions are those of release 1.2, five of them at the lines their code
moved to with the oversampled mode. The
ten cover points of FN-OS-01 to FN-OS-03 are bound cover properties of the
oversampled checkers (each untimed reason, ``t`` at -8, 0 and +8, a mode
commit in each direction, partner and primary differing after a mode change).
The two new formal checks are the proof of the pair link
(``eb_decide_pair.prove``, an even and an odd ``eb_decide`` with the mode
free, unbounded by k-induction of depth 4) and its cover (depth 24).

The paragraphs below describe the runs of release 1.2 and earlier.

The coverage and formal rows come from ``make JOBS=3 coverage`` and ``make
JOBS=3 formal``, run one after the other on the RTL with the coefficient sets.
Coverage merged the 79 tests of the small build and the unit tests, all of
which passed, and its last test ended 523 s after the checks started. The
large builds, the tests that must fail and the script checks are not counted.
Five of the exclusions in ``dv/coverage/exclusions.tsv`` are those of release
1.1, two of them moved to the new lines of their default arms. The sixth is the
arm of ``set_of`` in ``eb_timing`` for position 0, which the function never
sees, because the train position of a filled crossing is at least 1 and an
empty crossing takes set 0 from its empty bit. The seven cover points of
FN-CS-01 to FN-CS-04 are all hit, the fewest 16 times (a gate start at the
first settled boundary after a held one). FN-CS-05 and FN-CS-06 have no cover
point of their own and are measured by their tests. The partial-strobe cover
of the register file now counts ``TABLE_DATA`` and set-block writes in bins of
their own, and both are hit.

IV-02 is proved without a bound across the readout in two halves, the accept
queue and copy engine (``formal.eb_readout_front.prove``, 19 s) and the output
stage (``formal.eb_event_out.prove``, 15 s), both by k-induction of depth 1.
The output stage carries the set of each descriptor into header beat 1 of all
its events, and the front half gives index and set zero to every overflow and
data-lost descriptor. The readout order checker states both in every
simulation, with the central index as well. TVALID, TDATA and TLAST holding
until TREADY is proved on ``eb_readout`` itself. The end-to-end properties on
``eb_readout`` are checked to depth 18 only (130 s), and a picked accept
reaches its trailer there in 12 cycles. A single proof over the whole readout
was tried and gave no answer in 10 minutes, so it is not part of ``make
formal``. The ECR wrap check of the accept queue passes since runs check the
event number. No harness instantiates ``eb_fir``, ``eb_timing``, ``eb_regs``
or ``eb_bunch_learn``, so only the readout harnesses needed the set field, and
they had it already. Times are wall times of that run, with three checks at a
time on a loaded machine, and its last check ended after 481 s.

The rows of ``eb_frame`` and ``eb_cluster`` come from later runs of their own
targets (``make build/formal/eb_frame.objects/result`` and so on) on the RTL
with the trigger objects (commit d725f03), up to three at a time, and their
CPU times were within 12 s of the wall times. ``eb_frame.objects`` proves the
object lanes without a bound. Its helpers hold the word and shift registers
of every object lane to the payload latched at the header, less the words
already sent, with bit 3 following the jet lane. It leaves the tower lanes to
``eb_frame.prove``, whose model has no object lane, because nothing there
reads one. That check is unchanged and took 262 s of CPU on the commit before
and 235 s on d725f03 (263 s of wall time in release 1.3). The frame cover now
writes no VCD of its traces, which took it from 135 s to 71 s of CPU.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
     - Time
   * - ``eb_decide.prove``
     - k-induction, depth 4
     - 5 s
   * - ``eb_decide.cover``
     - cover, depth 24
     - 25 s
   * - ``eb_accept_queue.bounds``
     - k-induction, depth 4
     - 3 s
   * - ``eb_accept_queue.order_no_reuse``
     - k-induction, depth 4
     - 369 s
   * - ``eb_accept_queue.ecr_wrap``
     - bounded, depth 280
     - 24 s
   * - ``eb_accept_queue.cover``
     - cover, depth 24
     - 11 s
   * - ``eb_readout_front.prove``
     - k-induction, depth 1
     - 19 s
   * - ``eb_readout_front.cover``
     - cover, depth 30
     - 145 s
   * - ``eb_event_out.prove``
     - k-induction, depth 1
     - 15 s
   * - ``eb_event_out.cover``
     - cover, depth 20
     - 218 s
   * - ``eb_readout.stream``
     - k-induction, depth 2
     - 5 s
   * - ``eb_readout.bmc``
     - bounded, depth 18
     - 130 s
   * - ``eb_readout.cover``
     - cover, depth 18
     - 71 s
   * - ``eb_frame.prove``
     - k-induction, depth 3
     - 230 s
   * - ``eb_frame.objects``
     - k-induction, depth 2
     - 13 s
   * - ``eb_frame.cover``
     - cover, depth 80
     - 68 s
   * - ``eb_cluster.prove``
     - k-induction, depth 8
     - 36 s
   * - ``eb_cluster.slots``
     - bounded, depth 10
     - 98 s
   * - ``eb_cluster.cover``
     - cover, depth 12
     - 9 s

The table holds five draws. The first two had 30 rows each, half in control
logic. Row m10 of the first draw left the table when its line (the stage-4 sum
of the third and fourth filter products) was replaced by the sum of three
products that let the large build meet the clock. Rows m09 and m85 left it
with the coefficient sets, which replaced their lines (see the fifth draw
below). The first draw covers the units whose tests passed first. The second
covers the readout, identification, calibration, spy, playback, slice and top
files, which hold about as many RTL lines (4,162) as the files of the first
draw (4,042), so it has the same size. In both, the rows are spread over the
units in proportion to their candidate lines, with at least one row for every
unit.

Seven files were in those draws but got no row: ``eb_chan_cfg``,
``eb_event_pack``, ``eb_pipe_mem``, ``eb_fir_multiply``, ``eb_frame_lane``,
``eb_tag_chain`` and ``eb_timing_tp``. The third draw makes each of them a unit
of its own, so each gets at least one row. Together they hold 609 lines, which
at the density of the earlier draws would give 4 or 5 rows. We drew 8, the
smallest even count that gives every file a row, 4 of them in control logic.
Each row runs the test that exercises its file: ``satdecide``, ``readout``
(two files), ``fir``, ``frame_large``, ``top_smoke_small`` for the tag chain,
which only ``eb_top`` instantiates, and ``timing``. Six of the 8 are killed.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Fault
     - Outcome
   * - m61
     - ``eb_chan_cfg``
     - write condition inverted
     - killed by ``satdecide``
   * - m62
     - ``eb_event_pack``
     - FIFO count reset to 7
     - killed by ``readout`` (TVALID high after reset)
   * - m63
     - ``eb_event_pack``
     - TDATA stuck at zero
     - killed by ``readout``
   * - m64
     - ``eb_pipe_mem``
     - sample index stuck at zero
     - killed by ``readout`` (read and write of one RAM word in a cycle)
   * - m65
     - ``eb_fir_multiply``
     - low half product reset to ones
     - waived (was equivalent by the miter on ``eb_fir`` before the clamped
       sum ``fir_s`` was added)
   * - m66
     - ``eb_frame_lane``
     - ones shifted into the payload register
     - equivalent, miter on ``eb_top``
   * - m67
     - ``eb_tag_chain``
     - chain reset to ones
     - killed by ``top_smoke_small`` (valid tag with phase 15)
   * - m68
     - ``eb_timing_tp``
     - test-pulse flag stuck at zero
     - killed by ``timing``

eqy proved m46 equivalent: the arm that it changes is taken only when the veto
counter is already zero. The other ten are proved with a sequential miter from
a common reset in SymbiYosys (``dv/mutants/prove_seq.py``). Nine of them change
a reset value, which is never left to eqy, because eqy passed m49 although the
output of ``eb_decide`` then differs two cycles after reset, and eqy does not
prove m66. m22 and m23 need only their own module, and m26
the unit around it (``eb_align``). m49, m51 and m59 fail the miter on their own
module, because the changed value reaches its outputs, and m48 and m50 change
the same pipeline as m49. Only the chip around the module hides them: the tag
chain holds the valid bits low after reset, and the register file takes read
data only late in a read. For these, ``dv/mutants/scopes.tsv`` names ``eb_top``
of the small build as the top, keeps the units that matter whole and cuts every
other one, comparing its inputs and sharing its outputs. In such a proof the
registers without a reset start at zero in both copies, which is a narrower
claim than equality from any common start state. A mutant that does show
(``dec_mid`` inverted in ``eb_decide``, and the read data of a slice inverted)
fails these proofs with a counterexample. mcy is not installed here.

The reset tree must be among the kept units. Once the units took their resets
from ``eb_reset_tree``, the scope proofs of m49, m50 and m59 failed with a
counterexample in which the cut tree held some units in reset and let others
run, and the one of m51 gave no answer within its 20 minutes. With the tree
kept, all five pass again.

m65 makes the first product after reset -1 instead of 0. Every other pipeline
register of ``eb_fir`` is zero then, so the five taps add up to -5, and the clip
gives the same 0 as the original. The miter on ``eb_fir`` lets the two copies
start from different values before the first reset, and it gave no answer in
15 minutes, so m65 was proved from a zero start like the scope rows, with
``eb_fir`` as its top. The bunch-position correction has since added the
clamped sum ``fir_s`` to the filter's outputs, and it shows the -5 in the fifth
cycle after reset, so that proof now fails with a counterexample (m65 is
the open row of the fourth draw below). m66 changes only bits that the lane never reads while the
frame has its 15 phases. On ``eb_frame`` alone the phase is a free input, so the
proof runs on ``eb_top`` with the reset tree, the timing unit and the frame
kept.

The miter proofs first merge the registers that hold equal values in both
copies (register correspondence in ABC, once plain and once with six frames of
induction), then retime and rewrite what is left and run the property engine
on it (see Run times, CI run time, for the last two steps). With the property
engine alone, m65 gave no answer from a zero start in 25 minutes and m66 took
22 minutes on a loaded machine. With the merge, in one ``make mutants`` run
of the table, they took 122 s and 148 s, and the other scope proofs 12 to
86 s. Every earlier equivalent row
passes with the merge as well, and the cut reset tree of m49 still gives its
counterexample.

The fourth draw covers the bunch-position correction. Its units are the two
new files, ``eb_bunch_ped`` and ``eb_bunch_learn``, taken whole, and eight files
that the feature changed, of which only the lines added or changed since
commit 09ec33c count. A unit of ``dv/mutants/draw.py`` names that commit with
``since``, and the script reads the changed lines from ``git diff``. The changed
lines of ``eb_slice`` are port connections and declarations only, which give no
fault, so the slice has no row. We drew 18 rows, 9 of them in control logic,
spread like the earlier draws, so each new file gets four. Each row runs the
unit test of its file (``spy`` for playback). The top's row runs
``bunch_length_small``, because ``bunch_learn_small`` failed on the unchanged
RTL when the table was drawn, and ``bunch_length_small`` reads a channel's
table back through ``TABLE_DATA`` as well.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Fault
     - Outcome
   * - m69
     - ``eb_bunch_ped``
     - armed installs cleared in every cycle but a committing boundary
     - killed by ``bunch_ped``
   * - m70
     - ``eb_bunch_ped``
     - channel of the correction stuck at 0
     - killed by ``bunch_ped``
   * - m71
     - ``eb_bunch_ped``
     - crossing number at offset 51 stuck at 0
     - killed by ``bunch_ped``
   * - m72
     - ``eb_bunch_ped``
     - value of an arriving install stuck at 0
     - killed by ``bunch_ped``
   * - m73
     - ``eb_bunch_learn``
     - install crossing stuck at 0
     - killed by ``learn_engine``
   * - m74
     - ``eb_bunch_learn``
     - channel of ``LEARN_STATUS`` stuck at 0
     - killed by ``learn_engine``
   * - m75
     - ``eb_bunch_learn``
     - snapshot of K stuck at 0
     - killed by ``learn_engine``
   * - m76
     - ``eb_bunch_learn``
     - next learning slice stuck at 0
     - killed by ``learn_engine``
   * - m77
     - ``eb_fir``
     - corrected pair sum reset to ones
     - equivalent, miter on ``eb_fir`` from a zero start
   * - m78
     - ``eb_align``
     - channel of the setup report stuck at 0
     - killed by ``align``
   * - m79
     - ``eb_ped``
     - setup report on any commit
     - killed by ``ped``
   * - m80
     - ``eb_playback``
     - played flag stuck at 0
     - killed by ``spy``
   * - m81
     - ``eb_regs``
     - ``TABLE_ADDR`` write value stuck at 0
     - killed by ``regs``
   * - m82
     - ``eb_regs``
     - ``TABLE_DATA`` read decode inverted
     - killed by ``regs`` (table request while one is outstanding)
   * - m83
     - ``eb_regs``
     - ``LEARN_MASK`` not writable
     - killed by ``regs``
   * - m84
     - ``eb_regs``
     - crossing of the table request stuck at 0
     - killed by ``regs``
   * - m85
     - ``eb_timing``
     - renumber bit set at every orbit start
     - killed by ``timing``, after the test was extended
   * - m86
     - ``eb_top``
     - table read data all ones
     - killed by ``bunch_length_small``

m85 first survived ``timing``, whose model did not look at the renumber bit of
the tag. The test now derives that bit from rule 1 of the installed bit in the
specification (a BCR that moves the count, or a commit that changes the orbit
length) and checks it in every cycle, and the run passes on the unchanged RTL
with 5 restarts by a BCR and 4 by an orbit length. Note that eqy had reported
m85 equal to the original before the test was extended. Its partition for
``renumber_reg`` holds both versions of the register's next value, so the
split is right and the fault lies in the proof step, which we have not found
yet. m46 is the only row that eqy alone closes, and its reason above does
not depend on eqy.

m77 sets the corrected pair sum to -1 for the first cycle after reset, one
stage after the product that m65 changes, and ``dv/mutants/scopes.tsv`` proves
it from a zero start on ``eb_fir`` (about 2 minutes in our run). The corrected
total is then -1, the clip gives 0 as before, and the clamped sum does not use
the corrected pair.

m65 is the row left open. Its -5 reaches ``fir_s`` only in a cycle whose tag at
offset 60 is not valid, and ``fir_y`` only when the correction input is not zero
in that cycle. ``eb_bunch_ped`` takes ``fir_s`` into its learning output only
with a valid tag and gives no correction for a tag that is not valid, so in the
chip the fault should not show. A scope proof on ``eb_top`` of the small build,
with the reset tree, tag chain, slice, filter, multiplier and correction unit
kept, gave no answer within its 20 minutes. No test can catch it, because the
specification gives no value for an output whose tag is not valid. With m05
killed, the table had room for a second waiver, and m65 takes it with this
reason (``dv/mutants/waivers.tsv``). A proof that closes it would free the
waiver again.

m05, waived before, is now killed by ``ped``. The unit reports a commit that
changes a channel's pedestal set-up, and with the active band reset to another
value a commit of the reset values is reported as a change. Its waiver was
removed, so one row (m19) is waived.

In the run of this draw every row of the table ran once on the merged RTL,
with at most three at a time. m02 had to follow its line, because the deep
macro branch of ``eb_ram_1p`` added a second address padding with the same text
above it, and it is killed by ``ram_1p`` again. Scope proofs of m48 to m51, m59
and m66 still pass with the correction units in the small build. The merges
of main changed the unit test of ``eb_bunch_ped`` and, later, the top-level
testbench and model, so ``bunch_ped`` with m69 to m72 and ``bunch_length_small``
with m86 ran again after them, with the same outcomes.

The fifth draw covers the coefficient sets and the reset tree. Its units are
the lines changed since release 1.1 (commit adedcbf) in ``eb_timing``,
``eb_fir``, the readout files (``eb_pipe_mem``, ``eb_copy_engine``,
``eb_event_out`` and ``eb_readout``), ``eb_bunch_ped``, ``eb_bunch_learn``,
``eb_slice`` and ``eb_top``, the register file, and ``eb_reset_tree`` whole.
The register file was split into ``eb_regs`` and five ``eb_regs_*`` files for
the feature. The new files did not exist at adedcbf, so all their lines count
as changed, although most of them are moved code. That gives the register file
348 of the 467 candidate lines, and with the usual spread it gets 19 of the 30
rows. ``eb_readout`` and ``eb_slice`` have no candidate line among their
changes (port connections and declarations), so they have no row, and the only
candidate among the changed lines of ``eb_bunch_ped`` is the one that reads
the restart bit of the tag. We drew 30 rows, 15 of them in control logic.
Each row runs the unit test of its file. The top's row runs ``sets_random_small``, and the reset tree's row
runs ``reset_pulse_small``, which pulses the reset in traffic and checks that
the ports stay closed for three cycles. Both tests and the six unit tests
passed on the unchanged RTL (baseline runs of ``dv/mutants/run.sh``), and all
30 rows are killed.

.. list-table::
   :header-rows: 1

   * - Row
     - File and line
     - Fault
     - Outcome
   * - m87
     - ``eb_timing`` 161
     - reset of the pattern-written flag inverted
     - killed by ``timing`` (settled at a disruption)
   * - m88
     - ``eb_timing`` 219
     - set of the train position under the shadow limits stuck at 0
     - killed by ``timing`` (set map)
   * - m89
     - ``eb_timing`` 220
     - set of the train position under the active limits stuck at 0
     - killed by ``timing`` (set map)
   * - m90
     - ``eb_fir`` 178
     - channel of the preselection stuck at 0
     - killed by ``fir`` (coefficients of the centre set)
   * - m91
     - ``eb_fir`` 188
     - reset of the preselection inverted
     - killed by ``fir`` (coefficients of the centre set)
   * - m92
     - ``eb_fir`` 168
     - drop field of a coefficient write stuck at 0
     - killed by ``fir``
   * - m93
     - ``eb_copy_engine`` 323
     - row of the set ring stuck at 0
     - killed by ``readout`` (set bits of header beat 1)
   * - m94
     - ``eb_bunch_ped`` 115
     - restart bit of the boundary tag stuck at 0
     - killed by ``bunch_ped``
   * - m95
     - ``eb_bunch_learn`` 419
     - reset of the settled flag inverted
     - killed by ``learn_engine``
   * - m96
     - ``eb_regs`` 478
     - configuration read strobe high in every cycle without a channel or set
       write
     - killed by ``regs``
   * - m97
     - ``eb_regs_map`` 86
     - status words not readable
     - killed by ``regs``
   * - m98
     - ``eb_regs_shadow`` 127
     - ``BUSY_CONFIG`` write value stuck at 0
     - killed by ``regs``
   * - m99
     - ``eb_regs_shadow`` 151
     - test-pulse count reset to 65535
     - killed by ``regs``
   * - m100
     - ``eb_regs_status`` 93
     - ``IRQ_ENABLE`` reset to all ones
     - killed by ``regs``
   * - m101
     - ``eb_regs_status`` 116
     - clear bit of ``COMMAND`` stuck at 0
     - killed by ``regs``
   * - m102
     - ``eb_regs_status`` 128
     - ``OVERFLOW_COUNT`` reset and cleared to 1
     - killed by ``regs``
   * - m103
     - ``eb_regs_status`` 131
     - ``LOST_COUNT`` reset and cleared to 1
     - killed by ``regs``
   * - m104
     - ``eb_regs_table`` 89
     - crossing of a ``TABLE_ADDR`` write stuck at 0
     - killed by ``regs``
   * - m105
     - ``eb_regs_table`` 138
     - table request only when a read and a write start together
     - killed by ``regs`` (its time limit, a table access never ends)
   * - m106
     - ``eb_regs_table`` 148
     - table busy flag never cleared
     - killed by ``regs`` (its time limit)
   * - m107
     - ``eb_regs_shadow`` 112
     - ``TP_REPEAT`` read word stuck at 0
     - killed by ``regs``
   * - m108
     - ``eb_regs_shadow`` 113
     - reserved bit of ``RATE_CONFIG`` reads 1
     - killed by ``regs``
   * - m109
     - ``eb_regs_status`` 113
     - test-pulse bit of ``COMMAND`` stuck at 0
     - killed by ``regs``
   * - m110
     - ``eb_regs_status`` 154
     - reserved bit of ``IRQ_ENABLE`` reads 1
     - killed by ``regs``
   * - m111
     - ``eb_regs_status`` 156
     - ``DATA_LOST_COUNT`` reads 0
     - killed by ``regs``
   * - m112
     - ``eb_regs_table`` 78
     - reserved bit of ``TABLE_ADDR`` reads 1
     - killed by ``regs``
   * - m113
     - ``eb_regs_table`` 214
     - K of ``LEARN_CONFIG`` stuck at 0 towards the learning engine
     - killed by ``regs``
   * - m114
     - ``eb_regs_read`` 140
     - read data of the global words stuck at 0
     - killed by ``regs``
   * - m115
     - ``eb_top`` 130
     - tag at offset 23 stuck at 0
     - killed by ``sets_random_small`` (filter checker, ``tag_23`` and
       ``tag_24`` disagree)
   * - m116
     - ``eb_reset_tree`` 55
     - stage 1 of the first unit branch, which drives the port gate, stuck
       at 0
     - killed by ``reset_pulse_small`` (reset tree checker, stage 1 delay)

No row survived, so the draw needs no new test, no proof and no waiver. m105
and m106 are caught only by the time limit of the register testbench, which
fails the run when a table access does not finish. m115 and m116 are caught by
the bound checkers of the filter and the reset tree, early in their tests.
The reset tree has five candidate lines in datapath and four in control, and
with its share of the draw it got one row.

The rows of the earlier draws keep the lines they were drawn on. Two of those
lines are gone since the coefficient sets. m09 reset the active ``a4``
register of a channel in ``eb_fir``, and the per-channel active registers were
replaced by the set entries. m85 made the renumber bit of ``eb_timing`` rise at
every orbit start, and that register became the restart bit, set by a wider
rule in a new line. ``dv/mutants/run.sh`` reports both as not applicable, and
both left the table. Every other row of the earlier draws still finds its text
exactly once in its file, 33 of them at a moved line.

Each row of the draw ran as ``make JOBS=1 build/mutants/mNN/outcome``, three
at a time, after the table was committed, together with the baseline runs
``build/mutants/baseline/TEST/outcome`` of its eight tests. We then ran the 39
earlier rows whose files the feature changed in the same way, with the
baselines of ``top_smoke_small`` and ``bunch_length_small``. Two were not
applicable (m09 and m85, above), 35 are killed by their tests as before, and
the scope proofs of m59 on ``eb_top`` and m77 on ``eb_fir`` pass again. The
proof of m77 now takes far longer, because the filter holds the coefficients
of every set. It took 1,172 s of its 1,200 s limit (6 minutes to build the
miter and 14 for the property engine), with two other rows running beside it,
so the limit of a scope proof in ``dv/mutants/run.sh`` is now 2,400 s.
Of the 46 rows in files that the feature did not change, the scope rows m48
to m51 and m66 ran again, because their proofs run on ``eb_top``, which it did
change, and all five pass (2 to 4 minutes each with the test). The other 41
were not run again.

The table now holds 113 rows: 100 killed, 11 proved equivalent (1 by eqy, 10
by a miter proof from reset) and 2 waived (m19, m65). For the rows that were
not run again, these are the outcomes of the run of the fourth draw.

The sixth draw covers the oversampled mode. Its units are ``eb_subtime``
whole and the lines changed since release 1.2 (commit 915e385) in
``eb_cal``, ``eb_decide``, ``eb_bunch_ped``, ``eb_fir``, ``eb_timing``, the
register files that hold ``INPUT_MODE`` and the rate meters, ``eb_sum`` and
``eb_frame``, the readout files, ``eb_slice`` with the new ``eb_slice_array``,
and ``eb_top``. ``eb_slice_array`` did not exist at 915e385, so all its lines
count as changed, although most of them moved from ``eb_top``, whose changed
lines hold no candidate. We drew 30 rows, 15 of them in control logic, and
each runs the unit test of its file: ``subtime`` for ``eb_subtime`` and the
time word of ``eb_cal``, ``pair_decide``, ``bunch_ped_odd``, ``fir``,
``timing``, ``regs``, ``frame_large`` and ``readout``, and
``os_corr_one_small`` for the slice files, which writes correction tables and
runs the pair link. The table was committed before any row ran.

Four rows survived their first run. m124 sets the first remainder of the
division to ones at reset. The value never reaches the time, because the ok
bits of the pipeline are clear until a crossing fills it, and the miter proof
from reset gave no answer in its 900 s. The design says that the reset clears
the pipeline, so the bound checker of ``eb_subtime`` now checks every pipeline
register of the unit at zero in the cycle after a reset cycle, and ``subtime``
kills the row. The same check kills m118, m121, m122 and m126, which change
other reset values of the pipeline. The miter had proved them equivalent in
the first run, but its proof of m121 ran for more than 8 minutes in the
second. m130 inverts the high-range test of the decision, which ``pair_decide``
missed because its table gave the same candidate in every range. The test now
uses a table with no candidate in the MID range, and it kills the row. m144
ties ``time_ok`` high in the even branch of ``eb_slice``, where ``eb_cal``
builds no time word. Neither eqy nor the miter could read the slice from the
file list of the top-level test, so ``dv/mutants/scopes.tsv`` proves it on an
even ``eb_slice`` with ``eb_cal`` kept, and the proof shows it equivalent.
m146 turns the OR of the slices' table answers in ``eb_slice_array`` into an
AND, which ``os_corr_one_small`` missed because it wrote tables and never read
them. The test now reads back three entries of every table it writes and
checks them against what it wrote, and the model checks the reads as well, so
the row is killed (72 reads show 0 where 6 was written).

The seventh draw covers the trigger objects. Its units are ``eb_cluster``
and ``eb_cluster_column`` whole and the lines changed since commit fce3b62,
the last before the object RTL, in ``eb_frame``, in ``eb_regs``,
``eb_regs_map`` and ``eb_regs_shadow``, and in ``eb_top``. The cluster files
give 19 control and 37 datapath candidates. The changed lines of the other
files hold none in control and 5, 6 and 1 in datapath, because most of them
are declarations and port connections. The
usual spread gives the cluster all 15 control rows and 11 datapath rows,
``eb_frame`` and the register files 2 each, and ``eb_top`` none, so the rule
that every unit gets a row moves one datapath row from the cluster to
``eb_top``. Each row runs the unit test of its file: ``cluster`` (the unit
testbench at 16 slices with the bound cluster checker), ``frame_large``,
``regs``, and ``top_smoke_small`` for ``eb_top``. The table was committed
before any row ran, and the four tests passed on the unchanged RTL.

.. list-table::
   :header-rows: 1

   * - Row
     - File and line
     - Fault
     - Outcome
   * - m147
     - ``eb_cluster`` 44
     - threshold commit taken in the phases other than phase 0
     - killed by ``cluster`` (cluster checker, active threshold not loaded at
       the commit)
   * - m148
     - ``eb_cluster`` 48
     - reset of the active threshold inverted
     - killed by ``cluster`` (cluster checker, active threshold after reset)
   * - m149
     - ``eb_cluster`` 50
     - active threshold loaded in every cycle without a commit
     - killed by ``cluster`` (cluster checker, active threshold held)
   * - m150
     - ``eb_cluster`` 76
     - border rows above and below the grid saturated
     - killed by ``cluster`` (1,840 failed)
   * - m151
     - ``eb_cluster`` 80
     - element saturated when it is not 4095
     - killed by ``cluster`` (2,270 failed)
   * - m152
     - ``eb_cluster`` 111
     - south pair set on equal values
     - killed by ``cluster`` (515 failed)
   * - m153
     - ``eb_cluster`` 113
     - east pair set on equal values
     - killed by ``cluster`` (504 failed)
   * - m154
     - ``eb_cluster`` 114
     - south-east pair set on equal values
     - killed by ``cluster`` (521 failed)
   * - m155
     - ``eb_cluster`` 116
     - seed at a value equal to the threshold
     - killed by ``cluster`` (126 failed)
   * - m156
     - ``eb_cluster`` 140
     - zero column east of the grid saturated
     - killed by ``cluster`` (1,983 failed)
   * - m157
     - ``eb_cluster`` 207
     - window saturation stuck at 0
     - killed by ``cluster`` (830 failed)
   * - m158
     - ``eb_cluster_column`` 39
     - own term of every prefix count stuck at 0
     - killed by ``cluster`` (cluster checker, object count)
   * - m159
     - ``eb_cluster_column`` 56
     - saturation of the object body stuck at 0
     - killed by ``cluster`` (830 failed)
   * - m160
     - ``eb_cluster_column`` 95
     - slot taken by every seed whose count is not the slot's
     - killed by ``cluster`` (cluster checker, unused slots zero)
   * - m161
     - ``eb_cluster_column`` 97
     - rows above a slot's reach always taken by it
     - killed by ``cluster`` (cluster checker, unused slots zero)
   * - m162
     - ``eb_cluster`` 59
     - element register stuck at 0
     - killed by ``cluster`` (2,323 failed)
   * - m163
     - ``eb_cluster`` 75
     - border rows above and below the grid read 4095
     - killed by ``cluster`` (1,840 failed)
   * - m164
     - ``eb_cluster`` 128
     - sums of three rows stuck at 0
     - killed by ``cluster`` (2,270 failed)
   * - m165
     - ``eb_cluster`` 167
     - no seed in row 0
     - killed by ``cluster`` (1,450 failed)
   * - m166
     - ``eb_cluster`` 173
     - no seed in row 0 or column 0
     - killed by ``cluster`` (2,207 failed)
   * - m167
     - ``eb_cluster`` 183
     - south-west neighbour never beaten
     - killed by ``cluster`` (2,300 failed)
   * - m168
     - ``eb_cluster`` 189
     - higher neighbours never held, so no seed
     - killed by ``cluster`` (2,323 failed)
   * - m169
     - ``eb_cluster`` 232
     - object columns stuck at 0
     - killed by ``cluster`` (cluster checker, object count)
   * - m170
     - ``eb_cluster_column`` 83
     - object of every row stuck at 0
     - killed by ``cluster`` (cluster checker, slot row)
   * - m171
     - ``eb_cluster_column`` 85
     - gathered object bits stuck at 0
     - killed by ``cluster`` (cluster checker, slot row)
   * - m172
     - ``eb_frame`` 243
     - saturation flag of every object lane starts at 1
     - killed by ``frame_large`` (bit 2 of word 13 set)
   * - m173
     - ``eb_frame`` 252
     - saturation flag of the object lane stuck at 0
     - killed by ``frame_large`` (bit 2 of word 13 clear)
   * - m174
     - ``eb_regs_shadow`` 131
     - ``SEED_THRESHOLD`` write value stuck at 0
     - killed by ``regs``
   * - m175
     - ``eb_regs_shadow`` 162
     - ``SEED_THRESHOLD`` reset to 4095
     - killed by ``regs``
   * - m176
     - ``eb_top`` 144
     - tag at offset 95 stuck at 0, so the seed threshold never commits
     - survived ``top_smoke_small``, killed by the sharpened test (18 pulses
       keep their object at the raised threshold)

29 rows are killed on their first run. Those of the threshold, the counts and
the slot steering are caught by the cluster checker early in ``cluster``, the
others by its comparison with the objects of the seed rule (failed items of
the 2,921 that the test checks). The tie rows m152 to m154 fail on the equal
pairs and the plateaus, and m155 makes a seed of row 0 in the zero maps at
threshold 0. m176 ties the tag
of ``eb_cluster`` to zero in ``eb_top``, so the active threshold stays at its
reset value 0. It is a real change of the object lanes, and neither eqy nor
the miter proof showed it equivalent. ``top_smoke_small`` missed it because
its one commit sets the threshold to 999, just below the pulse of 1000, which
is a seed at threshold 0 as well. The smoke test now writes
``SEED_THRESHOLD`` = 1000 in crossing 12 of orbit 4 and commits it, and from
crossing 0 of orbit 5 it expects the pulse to give no object, because 1000 is
not above 1000. Of the pulses checked, 8 carry the object and 18 must not.
The row is killed, since all 18 still carry it, and the test passes on the
unchanged RTL at 4 and at 16 slices. No row needs a proof or a waiver.

The table now holds 172 rows: 159 killed, 11 proved equivalent (1 by eqy, 10
by a miter proof from reset) and 2 waived (m19, m65). The earlier rows were not
run again for this draw, so for them these are the outcomes of the run of
release 1.3, also for the rows in ``eb_frame``, the register files and
``eb_top``, which the object RTL changed.

Busy after reset
~~~~~~~~~~~~~~~~

The interface now fixes the cycle in which busy falls after reset,
``T0(n) + 95`` of the 128th counted crossing ``n`` (see the interface, Readout,
Stream and busy). The model holds busy to it exactly, and in every top-level
test the testbench checks that busy is high up to the fall and, where the
readout is empty, low on the fall edge. The new test ``busy_reset`` passed on
both builds in Verilator (``busy_reset_small``, ``busy_reset_large``) and on
the small build in the second simulator (``make test-poppy
POPPY_TEST=busy_reset_small``), on the testbench of commit dc0f0ec. In each of
its twelve rounds busy was high up to ``T0(n) + 94`` and low from
``T0(n) + 95``, with ``n`` = 127 in the six rounds where no crossing of index 0
to 127 was cut short (no BCR, a first BCR in phase 14, one in crossing 128) and
``n`` = 128 in the six where the first BCR cut one short (phases 0, 3, 6, 9 and
13, and the first cycle after reset). The same code then passed every
top-level test of the list on both builds (76 tests, 152 runs), among them
``reset``, ``reset_points``, ``reset_pulse``, ``bcr``, ``commit_first_bcr``,
``lost_first`` and ``reset_cycles``, and ``random_busy`` and ``pedestal_busy``
on both builds.

Compression proofs
~~~~~~~~~~~~~~~~~~

The encoder and packer of compressed events have a formal unit of their own,
``formal/eb_comp.sby``. The rows below come from ``make
build/formal/eb_comp.TASK/result`` with ``JOBS=2``, run in a scratch tree that
held this branch and the encoder and packer RTL of commit 22ca7de. All four
pass, and the times are the processor times that ``cpu_time.sh`` wrote.

.. list-table::
   :header-rows: 1

   * - Check
     - Kind
     - CPU time
   * - ``eb_comp.pack``
     - k-induction, depth 2
     - 2.6 s
   * - ``eb_comp.handoff``
     - k-induction, depth 2
     - 3.0 s
   * - ``eb_comp.codes``
     - bounded, depth 11
     - 70.5 s
   * - ``eb_comp.cover``
     - cover, depth 14
     - 10.5 s

The four covers are reached by step 12: two records taken by the packer with
``hold`` high and ``beat_ready`` low, all nine encoder stages full with
``hold`` high and ``beat_ready`` low, a picked bit of the second code sent,
and the short last beat of a flush sent. Run by hand with the free codes of
``pack`` in place of the encoder, the same covers (but for the full encoder)
are reached by step 3, so the assumptions of ``pack`` do not rule out a
stalled port.

We first tried one bounded proof of the encoder and packer together at depth
14, with the code bits checked at the port and nothing assumed of the codes.
It reached step 13 after 5 minutes of CPU and gave no answer there within
another minute, so we split it into the unbounded ``pack`` and ``handoff``
proofs and the bounded ``codes`` check.

The bound checkers ran in the unit test ``comp`` of the same RTL, in Verilator
with seeds 1 to 3 and in the second simulator with seeds 1 and 2, and raised no
error. The test took about 23,000 records and sent about 25,600 beats in each
run. To check that the properties can fire, we planted six faults one at a
time in scratch copies of the RTL. Each was caught, in simulation, in the
proof or in both:

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
   * - ``hold`` set only above 65 waiting bits
     - ``a_hold_rule`` in both simulators and in ``pack``
   * - a code taken with a beat placed behind the old fill
     - the bit comparison of the checker, ``h_tail_zero`` in ``pack``
   * - a flush that leaves a last single bit unsent
     - ``a_beat_offered`` in ``pack``
   * - the encoder's output register loaded while ``advance`` is low
     - ``a_held`` in simulation, ``a_code_held`` in ``handoff``
   * - the encoder's ``out_valid`` one stage early
     - ``a_stages`` in ``handoff``
   * - every code length one bit too long
     - the option-rule length in simulation

Eighth mutant draw
~~~~~~~~~~~~~~~~~~

The eighth draw (``dv/mutants/draw.py``, draw 8) took 30 lines, 15 in control
logic, from the encoder and the code packer and from the lines of the
accept queue, copy engine, output stage, stream buffer, register file, timing
unit and top that compression changed since e36d38e. It was committed
(1a41480) before any run. The encoder and packer rows run against the unit
test ``comp``, the readout rows against ``readout``, the register row against
``regs`` and the timing row against ``comp_commit_burst_small``.

In its first run 29 rows were killed. m204 makes the stream buffer's room
signal stuck at zero, so the packer falls back to taking no code while more
than a beat waits. Its events stay correct but take about one cycle more per
beat, and the ``readout`` test of that time checked no event time, so the row
survived and neither eqy nor the miter proof could show it equal. The
interface now bounds the time of a compressed event with the port ready and
no other accept being copied, and ``readout`` checks every such event against
the bound, including three lone compressed events sent with the port ready.
With the row planted by hand, ``readout`` then failed on an event of 240
records in 106 beats that took 354 cycles, against a bound of 320, and in
the mutant goal of the first release run below it was killed on an event of
240 records in 105 beats that took 350 cycles. No row of
the draw needs a proof or a waiver.

Rows m87 and m137 of ``eb_timing.v`` were not applicable in that run, because
the compress setting added three lines above them and their text occurs more
than once in the file. They now name the lines that their text moved to, 165
and 204, and both are killed by ``timing`` as before. The table holds 201
rows: 188 killed, 11 proved equivalent and 2 waived (m19, m65).

One-cycle resets
~~~~~~~~~~~~~~~~

A one-cycle ``rst_n`` gives every unit a one-cycle reset in ``t + 2``, and the
ports open in ``t + 3``. The bound checkers start again in ``t + 3``, where the
cycle before still shows the values from before the reset. With the learning
engine collecting or installing on a channel other than 0,
``a_learning_channel_steps`` of ``eb_bunch_learn_checker`` fired in ``t + 3``
on the change that the reset itself made, and ``a_install_channel_held`` had
the same fault. Both now also need ``rst_n`` high in the cycle before. The
other properties of ``dv/sva`` that compare with the cycle before either carry
that condition already (the step checks of ``eb_timing`` and ``eb_fir``) or are
decided in ``t + 3`` by the reset values alone.

The tests ``learn_reset_one`` and ``reset_one_traffic`` were written for this
and failed on both builds before the change, each on
``a_learning_channel_steps``. After it both pass on both builds, and so do
``reset``, ``reset_points``, ``reset_cycles``, ``reset_pulse``,
``bunch_reset``, ``cluster_reset``, ``comp_reset`` and ``os_reset``. In
``reset_one_traffic`` every one of the four resets found a compressed event on
the stream, a commit pending and the learning engine busy.

The second simulator, which goes on after a failed assertion, showed the same
on the small build. Before the change ``learn_reset_one_small`` raised
``a_learning_channel_steps`` after each of its four resets and
``a_install_channel_held`` after the one in the install orbit, while every
frame, event and register read still matched the model. After it both tests
pass there.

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
   * - Overflow limit
     - By the specification an accept is lost, with LOST_COUNT, STICKY bit 3
       and the accept-lost flag on the next event, when 64 overflow runs wait
       and it cannot join the newest one. ``overflow_limit`` shows it. A run
       reaching 65,535 accepts is in the model but not tested at the top level,
       because the model's occupancy walk is quadratic in the run length.
   * - Status timing left open
     - The interface does not give the cycle at which a tracker update, a gate
       copy or a spy trigger shows, so the model accepts a window (see the
       verification plan, Status reads and busy). Not compared at the top
       level: RATE saturation at 65535 (a gate of 65,536 crossings), the first
       gate after reset and gates next to a RATE_CONFIG commit (whose timing
       the interface now gives), spy arm and trigger in one write, and busy in
       the hold-off of a BUSY_CONFIG commit.
   * - Readout rate at small windows
     - Without zero suppression, windows of 1 and 2 samples send 0.5 and 0.75
       beats per cycle, because the record stage makes one record per cycle.
   * - Mutant row m65 waived
     - The fault shows only on filter outputs whose tag is not valid, which no
       test can check against the specification, and the scope proof on
       ``eb_top`` gave no answer in 20 minutes (see Verification runs). It is
       the second of the two waived rows, and no proof shows it equivalent.
   * - Table and learning timing left open
     - A software table write lands somewhere between its handshake and its
       response, so the model does not compare a filter output whose table
       read falls in that window, nor a read-back that meets an install write
       of the same entry. LEARN_STATUS, the learning counters, STICKY bit 7 and
       the BUNCH bits may show the old or the new value in the windows that the
       interface gives after a boundary, and the model leaves those bits open.
       The order of an install and a software write of one entry in one
       crossing is checked in the ``bunch_ped`` unit test only.
   * - An eqy pass is not trusted alone
     - eqy reported mutant m85 equivalent, and the sharpened ``timing`` test
       then killed it (the row has since left the table with its line). The
       cause in the proof step was not found. m46 is the only
       row that eqy alone closes, and its reason does not rest on eqy.
   * - Checker rule on abandoned installs in the chip only
     - ``a_no_install_after_clear`` of ``eb_bunch_ped_checker`` runs only in the
       chip testbench, because the unit test starts installs that the learning
       engine never would.
   * - Thin layout margins
     - In the release run ``eb_slice`` met setup at WC with 3.2 ps and
       ``eb_frame`` hold at BC with 6.9 ps, and ``eb_readout`` still keeps a
       setup margin of 50 ps in repair. The slice's setup slack has moved by
       tens of picoseconds between layouts of nearly the same netlist.
       Synthesis met the large build with 9.3 ps and the small one with
       3.4 ps, both on the accumulator of ``eb_bunch_learn``, and
       ``eb_decide`` alone met its estimate with 4.5 ps on the path from the
       tag through the threshold compares to the candidate register. With the
       trigger objects, synthesis met the large build with 1.5 ps and the small
       one with 0.1 ps, both on the filter products, the layout of ``eb_frame`` met hold at BC
       with 3.7 ps on a tower lane, and after the change of its count since
       reset ``eb_readout`` met setup at WC with 14.9 ps. With compression it
       meets with 18.9 ps on the same path, and its hold repair after the
       clock tree stopped at its buffer limit, so the repair after global
       routing had to finish it. After the table-address and test-pulse
       repairs synthesis met the large build with 18 ps and the small one
       with 3 ps (on the accumulator of ``eb_bunch_learn``). An RTL change in
       any of these units can tip them.
   * - Limits of the trigger-object checks
     - Both proofs of ``eb_cluster`` limit the element values to 0 to 15 and
       4095 and the threshold to 0 to 14 and 4095, and the proof that every
       seed sits in the slot of its rank with its row, saturation and cluster
       ET is bounded at depth 10 (the unbounded one holds one threshold). The
       unit and top-level tests take the full range. The top-level commit test
       raises the seed threshold only (from lower to higher), and
       ``cluster_reset`` checks one event, because the accepts before each
       reset are cut off with their events.
   * - CI run time
     - The ``.ci/run`` of the current code (commit d1e7cbf, clean clone,
       empty ``HOME``, nothing else running, timed with ``time``) passed every
       goal in 35 min 33 s on 8 cores, with 238 min 15 s of user and 9 min 19 s
       of system time (248 minutes of processor time), so the 180 minutes are
       missed on this machine and the half hour too. The same work took about
       twice the processor time of the machine of the release 1.5 run, whose
       ``.ci/run`` (commit 0946d3b) took 22 min 4 s with 122 minutes of
       processor time: ``eb_event_out.cover`` alone took 561 s here against
       181 s there. A two-core machine of this speed would take over two
       hours. No two-core run was made of this code. The timed run on two
       cores (see Run times, Two-core run after the cuts) was made on the code
       before compression, on the faster machine, and took 50 min 50 s. The
       goal that took most here was ``test``, with 4,581 s in its runs and
       2,578 s in its builds, then ``mutants`` (3,510 s), ``formal`` (2,746 s)
       and ``test-second`` (1,351 s).
   * - Coverage of the large build
     - ``make coverage`` takes the small build and the unit tests only, because
       the instrumented large-build testbench did not finish compiling in 32
       minutes. The large build adds no statement that the small build lacks
       apart from the RAM mapping, which the RAM unit tests cover.
   * - Late bias of the time estimate
     - For pulses that peak 6 to 11 ns after the on-time instant the time
       word falls up to 1.8 ns late on average (``time_resolution``), against
       at most 0.3 ns elsewhere. The interface fixes ``t`` as the rounded
       vertex of the parabola, and the requirements set no figure. The cause
       was not studied.
   * - Oversampled cases measured or reached in part
     - ``latency_os`` measures the late lanes sent as soon as they are
       sampled, not the arrangement with the late words a crossing later,
       which ``os_skew`` compares with the model only. The stale early read
       of the veto counter (review case R36) needs a candidate in the
       crossing that a first BCR cuts to one cycle, which the first-BCR
       masking of the interface rules out, so it is reached in ``pair_decide``
       and not at the ports.
   * - Playback write timing not checked
     - The interface gives the cycle from which a ``PLAYBACK_DATA`` write is
       used (three cycles after its handshake) and the cycle in which each
       crossing reads its playback word. That figure was read from the RTL,
       and the model does not time playback writes, so no test checks it.
