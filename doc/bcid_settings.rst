Identification settings
=======================

The efficiency tests use one set of filter and identification settings for
every channel, kept in ``dv/tests/cases/bcid_settings.txt``. We chose them with
``dv/scripts/bcid_study.py``, a NumPy model of one channel's identification
chain written from the interface specification (pedestal, filter,
identification mask, peak finder, saturation identification, decision and
final veto). It generates pulses exactly as the verification plan defines them
(Target definitions) and scores each one against its right crossing. The study
is a second, independent implementation: the figures that count are those the
top-level test measures on the RTL, and the study is there to cross-check them.

The settings file holds one ``name value`` pair per line, all values decimal,
so a testbench can read it with ``$fscanf(fd, "%s %d", name, value)``.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Register field
   * - ``a0`` to ``a4``
     - 163, 376, 508, 185, -56
     - COEF01, COEF23, COEF4
   * - ``drop``
     - 8
     - COEF4 drop
   * - ``peak_thr``
     - 30
     - PEAK_THR
   * - ``sat_code``
     - 16383
     - SAT_CODE
   * - ``sat_low``, ``sat_high``
     - 8191, 8191
     - SAT_THR low and high
   * - ``range_mid``, ``range_high``
     - 3781, 30245
     - RANGE_THR mid and high
   * - ``veto``
     - 2
     - VETO
   * - ``decision_table``
     - 3438342384 (0xCCF0F0F0, the default)
     - DECISION_TABLE
   * - ``pedestal``
     - 100
     - PED_LOAD, with tracking off
   * - ``sat_phase_ns``, ``sat_jitter_ns``
     - -7, 5
     - none (pulse generation)

``sat_phase_ns`` is the tuned sampling phase of the saturated target, given as
the time of the pulse maximum minus the sampling instant of its right crossing.
At -7 the maximum comes 7 ns before the sample of the right crossing. The
saturated pulses are generated at that phase plus a jitter drawn uniformly from
-5 to +5 ns, and a jitter that carries the maximum past a crossing boundary
moves the right crossing with it.

How they were chosen
--------------------

Filter
~~~~~~

The right crossing is the sample nearest the pulse maximum, but the CR-RC² pulse
falls more slowly than it rises. A filter that ignores this moves the boundary
between two crossings: with the raw sample alone (``a2 = 1``) the noise-free
boundary sits 1.26 ns from where the definition puts it, and with the matched
filter (taps equal to the pulse samples around its peak) 2.56 ns. That alone would put about 5 % and
10 % of large pulses in the wrong crossing.

The peak finder moves from crossing ``n`` to ``n+1`` where ``y[n] = y[n+1]``.
Both sides are linear in the taps, so we ask for equality at the phase where
the sampling instant of ``n`` lies 12.5 ns before the maximum. Among the taps that
meet it, we take those with the least noise on ``y[n] - y[n+1]`` for the slope
of that difference against the phase. This has a closed-form solution, roughly
0.31, 0.73, 1, 0.36, -0.11. Scaled to 511 and searched over every integer set
within 4 counts of it, the best integer taps leave the boundary 0.9 fs off.
Their noise spread is slightly narrower than the matched filter's and equal to
that of the closed form, the narrowest that five taps allow with the boundary
in place.

The drop of 8 is the smallest that keeps an unsaturated pulse below 65535
(about 60,500 at saturation). The filter noise is then 5.3 counts and a 10-sigma
pulse peaks at 74 counts. The study tried peak thresholds from 3 to 7 filter
sigmas. From about 5 sigmas on the figures stop changing, because noise peaks
no longer reach the threshold, so we took 30 (5.5 sigmas). The range thresholds
sit at 1/16 and 1/2 of saturation. With the default table all three
unsaturated ranges use the peak finder, so they do not change any figure.

Saturated pulses
~~~~~~~~~~~~~~~~

A pulse above 1.5 times saturation reaches the saturation code less than 19.6 ns
after it starts. Sample ``s-2`` therefore lies at least 5.4 ns before the pulse
starts and holds only pedestal noise, and ``SAT_THR.low`` cannot separate
anything. We turn the early branch off with low and high at 8191, so every
saturated pulse is identified one crossing after its first saturated sample.
The sampling phase then has to put the first saturated sample one crossing
before the right crossing. That holds for every amplitude except the lowest, and the
study scanned the phase from -12 to +12 ns in 1 ns steps. The best phase is
-7 ns. At -8 ns the figure falls to 95.3 %, because the jitter window then
reaches past the crossing boundary and most pulses there are placed late.

The search also tries decision tables that take ``peak[n]`` in the SAT range,
and they place almost every pulse wrong (0.3 %). A saturated pulse drives
``y`` into its 65535 clip for several crossings, the peak finder fires on the
first of them, one crossing early, and the final veto then blocks the
saturation identification.

Results
-------

Command, from the repository root (about 12 s):

.. code-block:: sh

   python3 dv/scripts/bcid_study.py --misses build/bcid_misses.txt

The study reads ``dv/tests/cases/bcid_settings.txt``, uses seed 1 and 200,000
pulses per figure, prints each figure with the 15 lowest-amplitude misses, and
exits nonzero if a target is missed. ``--search`` repeats the search described
above in about 50 s and prints the settings it finds, and ``--write FILE``
saves them. The search on seed 1 reproduces the settings file exactly.

.. list-table:: Study figures, seed 1
   :header-rows: 1

   * - Figure
     - Efficiency
     - Target
   * - Unsaturated, uniform 10 sigma to saturation, random phase (PF-03)
     - 99.916 %
     - 99.5 %, met
   * - Unsaturated, log-uniform, random phase
     - 98.521 %
     - printed only
   * - Saturated, 1.5 to 50 times, tuned phase -7 ± 5 ns (PF-04)
     - 99.450 %
     - 99 %, met
   * - Saturated, 1.5 to 50 times, random phase
     - 81.103 %
     - printed only

Seeds 2 and 3 give 99.918 % and 99.922 % for PF-03 and 99.457 % and 99.430 %
for PF-04.

.. list-table:: Unsaturated pulses per amplitude bin (20,000 each, uniform in the bin, random phase)
   :header-rows: 1

   * - Amplitude (sigma)
     - Efficiency
   * - 10 to 15
     - 92.08 %
   * - 15 to 20
     - 94.41 %
   * - 20 to 30
     - 96.01 %
   * - 30 to 50
     - 97.36 %
   * - 50 to 100
     - 98.68 %
   * - 100 to 300
     - 99.51 %
   * - 300 to 1000
     - 99.75 %
   * - 1000 to 3000
     - 99.95 %
   * - 3000 to saturation
     - 99.98 %

.. list-table:: Saturated pulses per amplitude bin (20,000 each, log-uniform in the bin)
   :header-rows: 1

   * - Amplitude (times saturation)
     - Tuned phase
     - Random phase
   * - 1.5 to 2
     - 93.38 %
     - 40.35 %
   * - 2 to 3
     - 100 %
     - 58.18 %
   * - 3 to 5
     - 100 %
     - 71.50 %
   * - 5 to 10
     - 100 %
     - 83.28 %
   * - 10 to 20
     - 100 %
     - 92.33 %
   * - 20 to 50
     - 100 %
     - 98.49 %

Limits
------

Every unsaturated miss lies near a crossing boundary. Noise moves the peak to the
neighbouring crossing, and the band in which it can do so shrinks as one over
the amplitude. At 10 to 15 sigma about 8 % of pulses miss, so the log-uniform
spectrum, which is weighted towards small pulses, stays near 98.5 %. The taps
already have the narrowest spread that five taps allow with the boundary in
place, so we expect no other tap set to do much better. The uniform spectrum
puts few pulses there and meets its target easily.

Every saturated miss at the tuned phase is a pulse below 1.75 times saturation
whose first saturated sample is already the right crossing. The rule places it
one crossing late. At random phase this happens at every amplitude over part of
the crossing, which gives the 81 % figure.

The interface specification compares ``d`` with the 14-bit SAT_THR fields
"signed" but does not say whether the fields are sign-extended. The values
chosen here read the same either way. If the fields are sign-extended, a low
threshold of -20 (field 16364) makes the ``s-2`` test always pass, and a high
threshold of 2000 on ``d[s-1]`` then tells the two cases apart. The search shows
this pair at 100.0 % (rounded) at the tuned phase anywhere from -5 to +5 ns.
The study reads the fields as
sign-extended, and its ``--unsigned-thresholds`` option reads them
zero-extended. With the chosen settings both give the same figures.

The study was not run against the C reference model or the RTL.

Coefficient sets 1 to 3
-----------------------

The efficiency tests with four coefficient sets (see the verification plan,
Efficiency) give sets 1 to 3 a matched filter, a three-tap filter and a bipolar
filter. A pulse away from a set change is scored against the crossing nearest
its maximum, so each of these sets needs its boundary between two crossings
where the definition puts it, as set 0 does. We tune them with
``dv/scripts/sets_study.py``, which uses the same boundary terms and the same
chain as ``bcid_study.py``. The drop of 8, the thresholds and the other
settings are those of the settings file, because they are one per channel.

Each set keeps the taps that give it its character, and the free ones are
chosen as for set 0:

* The matched filter takes its taps from the pulse at whole crossings around
  one instant (``a4`` is 0 because the pulse has not started there). Matched to
  the peak itself, its boundary sits 2.56 ns off (see Filter). We move the
  instant until the boundary is in place, which happens 1.78 ns before the
  peak, and scale the taps to the gain of set 0.
* The three-tap filter keeps ``a0 = a4 = 0`` and ``a2 = 511``. The boundary
  condition fixes ``a3`` for every ``a1``, and we take the ``a1`` with the
  least spread.
* The bipolar filter keeps ``a0 = -100`` and ``a2 = 511``, and ``a4`` must be
  negative. The boundary again fixes ``a3``, and we scan ``a1`` and ``a4``
  for the least spread.

One more condition applies to every set. Its noise-free response to the
falling pulse, from the maximum to 220 ns after it, must stay at least half of
set 0's. A bipolar filter with large outer taps fails this: its response drops
to zero in the tail of a pulse, and where the train then changes to a set that
still sees the tail, the peak finder starts a second pulse there. This is
what limits ``a4`` of the bipolar filter. Each result is then rounded and
searched over every integer set within 4 counts of the free taps, smallest
boundary offset first and then least spread, as for set 0.

Command, from the repository root (about 50 s):

.. code-block:: sh

   make sets-study

The script prints each set with its figures when it is used on every crossing
alone, and then the four sets across the trains of the tests, scored as the
tests score them. It uses seed 1 and 200,000 pulses per figure and exits
nonzero if a figure misses its target. In the table, the gain is the largest
noise-free response per unit amplitude and the tail is the lowest and highest
share of set 0's response after the maximum.

.. list-table:: Sets of the efficiency tests, each alone on every crossing
   :header-rows: 1

   * - Set
     - ``a0`` to ``a4``
     - Boundary offset
     - Gain
     - Tail
     - PF-03
     - PF-04
   * - 0, tuned filter
     - 163, 376, 508, 185, -56
     - 0.0 ps
     - 951
     - 1
     - 99.916 %
     - 99.445 %
   * - 1, matched filter
     - 206, 378, 476, 200, 0
     - 0.0 ps
     - 946
     - 0.99 to 1.62
     - 99.914 %
     - 99.445 %
   * - 2, three-tap filter
     - 0, 335, 511, 112, 0
     - 2.8 ps
     - 820
     - 0.85 to 1.28
     - 99.899 %
     - 99.445 %
   * - 3, bipolar filter
     - -100, 322, 511, 75, -57
     - 0.5 ps
     - 750
     - 0.50 to 0.79
     - 99.895 %
     - 99.445 %

Sets 2 and 3 have less gain than set 0, because ``a2`` is already at the
largest coefficient and the boundary asks for a small ``a3``. A 10-sigma pulse
still reaches about 59 counts with set 3 at the best phase, well above the
peak threshold of 30.

With the four sets across the trains, PF-03 is 99.898 % (99.891 % away from set
changes, 99.906 % next to one) and PF-04 99.718 % (99.457 % and 99.977 %).
These figures are the study's. The figures that count are those of
``efficiency_sets_unsat`` and ``efficiency_sets_sat`` on the RTL (see Measured
results, Coefficient sets).
