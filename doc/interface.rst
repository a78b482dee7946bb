Eyebright-PPR interface specification
=====================================

Eyebright-PPR takes the samples of 240 calorimeter trigger towers (60 in the small
build), filters them, finds the bunch crossing of every pulse, calibrates it to a
10-bit transverse energy, and ships the energies and 2x2 jet-element sums in
fixed-latency frames. A triggered readout keeps the last 128 crossings of samples
and results and ships a window of them for every Level-1 accept. An oversampled
input mode, in which pairs of lanes carry samples taken at 80 MHz, also
measures the time of every pulse inside its crossing.

Everything the block shows at its ports and registers is defined here. The
reference model and the tests are written from this document alone. Widths,
fields and offsets named here also appear in ``rtl/eb_defs.vh``.

Builds and clocking
-------------------

One top-level parameter, ``NUM_SLICES``, selects the build. A slice serves one
input lane and 15 channels, one channel per cycle.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large
     - Small
   * - ``NUM_SLICES``, input lanes
     - 16
     - 4
   * - Channels
     - 240
     - 60
   * - Tower lanes (``3 * NUM_SLICES / 4``)
     - 12
     - 3
   * - Jet-element lanes (``NUM_SLICES / 4``)
     - 4
     - 1
   * - Jet elements
     - 60
     - 15
   * - Object lanes (``NUM_SLICES / 4``)
     - 4
     - 1
   * - Derandomizer capacity (64-bit beats)
     - 8192
     - 2048

There is one clock, ``clk``, at 600 MHz, phase-locked off chip to the 40 MHz
bunch-crossing clock, so a crossing is 15 cycles. Slice ``s`` takes lane ``s``
and global channels ``15s`` to ``15s+14``. Global channel ``g = 15s + c`` is
handled in phase ``c`` of every crossing. Registers, frames and events always
use the global channel number.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - core clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_lane_data``
     - in
     - ``16 * NUM_SLICES``
     - input lane ``s`` in bits ``16s+15:16s``, one word per cycle
   * - ``bcr_strobe``
     - in
     - 1
     - bunch-counter reset
   * - ``ecr_strobe``
     - in
     - 1
     - event-counter reset
   * - ``l1a_strobe``
     - in
     - 1
     - Level-1 accept
   * - ``tp_request``
     - in
     - 1
     - test-pulse request
   * - ``tp_fire``
     - out
     - 1
     - test-pulse strobe to the front end
   * - ``m_tower_data``
     - out
     - ``16 * 3 * NUM_SLICES / 4``
     - tower lane ``t`` in bits ``16t+15:16t``
   * - ``m_jet_data``
     - out
     - ``16 * NUM_SLICES / 4``
     - jet-element lane ``j`` in bits ``16j+15:16j``
   * - ``m_object_data``
     - out
     - ``16 * NUM_SLICES / 4``
     - object lane ``j`` in bits ``16j+15:16j`` (see Trigger objects)
   * - ``m_lane_sof``
     - out
     - 1
     - high with the header word of every output lane
   * - ``m_axis_tdata``
     - out
     - 64
     - readout stream data
   * - ``m_axis_tvalid``
     - out
     - 1
     - readout stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - readout stream ready
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of an event (the trailer)
   * - ``busy``
     - out
     - 1
     - readout busy
   * - ``s_axil_awaddr``
     - in
     - 16
     - write address (byte address, bits 1:0 ignored)
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - write address handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - write data handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - write response (OKAY or SLVERR)
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - write response handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - read address
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - read address handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_rresp``
     - out
     - 2
     - read response
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - read data handshake
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of the enabled sticky flags

Strobes are sampled on every rising edge and are one cycle wide. Two strobes of
the same kind in consecutive cycles are two strobes.

Reset
-----

``rst_n`` is synchronous and active low. We say that ``rst_n`` is low in cycle
``t`` when the rising edge that ends cycle ``t`` samples it low. The port drives
only a reset tree of two register stages, with one branch for every slice and
one for every chip-level unit (timing, tag chain, sums, cluster seeding, framing, readout,
registers, learning engine). A slice branch has one second-stage register for each unit of the
slice. Every unit sees the reset two cycles after the port. The reset
clears every counter, every piece of control state, every shadow and active
configuration value and every per-channel history. RAM contents are not reset.

The ports that take or offer transfers are closed in every cycle in which
``rst_n`` or either stage of the branch behind them is low. While closed,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid`` and ``m_axis_tvalid`` are low, the strobes (``bcr_strobe``,
``ecr_strobe``, ``l1a_strobe``, ``tp_request``) are ignored, and
``s_axil_bready``, ``s_axil_rready`` and ``m_axis_tready`` have no effect. The
other outputs come from registers of the units and take their reset values
only when the reset reaches the units.

.. list-table:: Reset timing, ``rst_n`` low from cycle ``t`` to cycle ``u - 1``
   :header-rows: 1

   * - Cycles
     - Ports
     - Units
     - ``m_tower_data``, ``m_jet_data``, ``m_lane_sof``, ``busy``, ``irq``, ``tp_fire``
   * - ``t`` to ``t + 2``
     - closed
     - run on (the reset has not reached them)
     - follow the units
   * - ``t + 3`` to ``u + 1``
     - closed
     - in reset
     - lanes zero, ``m_lane_sof``, ``irq`` and ``tp_fire`` low, ``busy`` high
   * - ``u + 2`` on
     - open
     - run from their reset state
     - as in normal operation

A reset of one cycle (``u = t + 1``) resets the whole block: the ports are
closed in cycles ``t`` to ``t + 2`` and ``t + 3`` is the first cycle after
reset. The tree holds no reset of its own, so after power-up ``rst_n`` must be
low for at least one cycle, with the clock running, before the outputs are
known.

A transfer in flight when ``rst_n`` falls is cut off. A write or read whose
address was taken before cycle ``t`` gets no response, and the master must be
reset with the block. A write taken before cycle ``t`` to a memory that is not
reset (bunch pattern, spy, playback) may or may not have landed. An event cut
short by the reset is never completed (see Readout, Reset).

In the first cycle after reset, ``u + 2``, the block samples strobes and may
take an AXI4-Lite address. A read in that cycle returns reset values. An accept
in that cycle yields an event with the data-lost flag, because the pipeline
memory holds no written rows yet. ``busy`` stays high after reset until 128
crossings have been written into the pipeline memory, then follows the rules of
the readout section (see Readout, Stream and busy, for the exact cycle).

After reset the bunch-pattern RAM is cleared (both banks, 256 port cycles).
Until the clear ends every crossing reads as filled (empty bit zero) and
writes to the bunch pattern are held off.

Timing reference
----------------

The timing unit counts the phase (0 to 14), the crossing number (0 to orbit
length minus 1), a 12-bit free-running crossing index that ignores the orbit
(it wraps at 4096), the orbit count (24 bits) and the event number (a 24-bit
count and an 8-bit ECR count).

After reset the counters run freely: the first cycle after reset (cycle ``u + 2``
of the Reset section) is phase 0 of crossing 0, index 0. We call ``T0(n)`` the cycle in which the counters show
phase 0 of crossing ``n``.

BCR rules
~~~~~~~~~

A BCR strobe in cycle ``t`` announces that cycle ``t+1`` is phase 0 of
crossing 0.

* The first BCR after reset sets the phase to 0 and the crossing to 0 in cycle
  ``t+1`` and sets the synchronized status bit. The crossing that it cuts short
  still advances the index and the tag of the new crossing is a new crossing.
* A later BCR in a cycle whose phase is not 14 changes nothing but sets the
  sticky phase-error flag.
* A later BCR in phase 14 whose next crossing would not be 0 sets the crossing
  to 0 in cycle ``t+1`` and sets the sticky crossing-error flag. A BCR in phase 14
  whose next crossing is 0 anyway changes nothing.

The orbit count is 0 in the first orbit after reset and increments at every
later crossing 0, including one forced by a BCR.

Nominal input timing
~~~~~~~~~~~~~~~~~~~~

The input word of crossing ``n``, channel ``c`` is nominally due in cycle
``T0(n) + c``. A lane may be skewed: its words may arrive between 0 and 14
cycles after the nominal cycle, with one skew per lane. All latencies in this
document are counted from the nominal cycle, so skew does not change them.

Fixed latency
~~~~~~~~~~~~~

The header word of the frame of crossing ``n`` leaves in cycle ``T0(n) + 105`` on
every output lane, for both builds, with every skew in the window, and after
every reset and reconfiguration, except for the frames that are not valid
around the first BCR after reset (see Output frames). Payload word ``k`` (1 to
13) leaves in ``T0(n) + 105 + k`` and the CRC in ``T0(n) + 119``. The last payload word leaves
118 cycles after the nominal arrival of the channel-0 word of its crossing. A
coarse delay of ``D`` crossings adds ``15D`` cycles to the age of the data, not
to the frame timing.

Input lanes
-----------

.. list-table:: Input word
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - ADC sample, unsigned
   * - 14
     - frame marker, set on channel 0 of crossing 0 of the orbit
   * - 15
     - even parity: the XOR of all 16 bits is zero

A lane sends 15 words per crossing, channels 0 to 14 in order, without gaps.

Lock
~~~~

A lane evaluates markers only after the timing unit is synchronized. Before that
it is unlocked and sets no error flag. A marker is in the skew window when it
arrives in a cycle whose crossing number is 0, and its phase in that cycle is the
lane skew.

.. list-table:: Lane lock states
   :header-rows: 1

   * - State
     - Left when
   * - UNLOCKED
     - a marker arrives in the skew window: go to CHECK and remember the skew
   * - CHECK
     - exactly ``15 * orbit length`` words later a marker arrives: LOCKED.
       Any other marker, or none at that word: UNLOCKED with a lane error
   * - LOCKED
     - a marker at any other word, or no marker at the expected word:
       UNLOCKED with a lane error

A marker outside the skew window in any state is a lane error and leaves the
lane UNLOCKED. The mask of a word uses the lock state after that word has been
evaluated, so the word that carries the confirming marker is the first unmasked
word, while a misplaced marker word and the word whose marker is missing are
masked. After a BCR that realigns the crossing, the expected marker position
moves with the crossing counter. A lane error sets the sticky lane flag and increments the lane's
marker-error counter. The lane flag is cleared by software and does not hold
the lane unlocked.

Parity and masking
~~~~~~~~~~~~~~~~~~

Each input word is checked for even parity. A parity error on a locked lane sets
the channel's sticky error flag and increments the lane's parity-error counter.

The mask of a sample is decided when it is written to the align RAM, in the
cycle after it arrives, and stored with it. A word is masked when any of these
holds when it is written: the lane is not LOCKED, the word has a parity error, or the channel's sticky error flag is set.
The sticky flag blocks the word that sets it and every later word until software
clears the flag. The first word unmasked after a clear is the first word of that
channel that arrives in the cycle of the clearing write's handshake or later.
A clear in the same cycle as a new parity error on the channel leaves the flag
set.

The software mask of a channel (``ALIGN`` word, bit 8) masks the aligned word of
every crossing from its commit on without setting a flag.

Coarse delay
~~~~~~~~~~~~

Each channel has a coarse delay ``D`` of 0 to 15 crossings. The aligned sample of
crossing ``n`` is the word that arrived for crossing ``n - D``. The align RAM
holds 32 crossings, so every delay is served from the RAM. A word that the lane
did not deliver while LOCKED (after reset, or while the lane was unlocked) reads
as raw code 0 with the mask set.

Slice processing
----------------

Each channel is processed independently, once per crossing. Histories before
reset count as zero. Crossing numbers below are crossings of the aligned data.

Aligned word
~~~~~~~~~~~~

For crossing ``n`` the aligned word gives ``raw[n]`` (14 bits) and ``mask[n]``.
With playback enabled, the playback word replaces the aligned word (see
Playback).

Call ``m`` the crossing in which the first BCR after reset arrives. The slice
runs on a fixed schedule of 15 cycles a crossing, and a crossing cut short by
that BCR would make its later stages pair a filter output with another channel
for two crossings. The block therefore masks every sample of every channel up
to crossing ``m + 2``: ``mask[n]`` is set for ``n <= m + 2``, for aligned and
played-back words alike, and ``raw[n]`` keeps its value. No flag or counter
counts these masks. In crossing ``m`` the channels whose nominal cycle
``T0(m) + c`` comes after the BCR have no sample at all. Their histories go
from crossing ``m - 1`` straight to ``m + 1``, and the sample and result words
that the pipeline memory and the spy memory hold for them at crossing ``m`` are
not defined.

Pedestal
~~~~~~~~

Each channel keeps a pedestal ``p`` (14-bit integer) and an average ``a`` (22
bits, 8 fraction bits). Both are zero after reset.

``d[n] = raw[n] - p`` as a 15-bit signed value, using ``p`` before the update of
crossing ``n``. A masked sample gives ``d[n] = 0``.

The tracker runs when ``PED_CONFIG.enable`` is set, the crossing is empty in the
bunch pattern, and the sample is not masked. In that crossing:

#. ``a = a + ((256 * raw[n] - a) >>> k)``, with an arithmetic shift (rounding
   towards minus infinity) and ``k = PED_CONFIG.shift``.
#. If ``a - 256 * p > 256 * band`` then ``p = p + 1``; else if
   ``a - 256 * p < -256 * band`` then ``p = p - 1``, where
   ``band = PED_CONFIG.band``.

``p`` therefore moves by at most one count per crossing. A committed
``PED_LOAD`` value ``v`` sets ``p = v`` and ``a = 256 * v`` before crossing ``B``
is processed (see Commit).

Filter
~~~~~~

``y[n] = a0*d[n+2] + a1*d[n+1] + a2*d[n] + a3*d[n-1] + a4*d[n-2]``, with signed
10-bit coefficients, summed exactly (28 bits), then shifted right arithmetically
by ``drop`` (0 to 15), which gives ``s[n]``, corrected for the bunch position
(see Bunch-position correction) and clipped to 0..65535. So ``s[n]`` equals
``scipy.signal.lfilter([a0, a1, a2, a3, a4], 1, d)[n + 2]`` shifted by
``drop``, and with no correction applied ``y[n] = clip(s[n], 0, 65535)``.
The coefficients ``a0`` to ``a4`` are those of the coefficient set of crossing
``n`` (see Coefficient sets). The drop count is one per channel and serves
every set.
The filter also passes ``m5[n]``, set when any of ``mask[n-2]`` to ``mask[n+2]``
is set.

Identification mask
~~~~~~~~~~~~~~~~~~~

Crossing ``n`` is masked for identification, ``mid[n]``, when any of
``mask[n-3]`` to ``mask[n+3]`` is set (``m5[n-1] | m5[n] | m5[n+1]``). The peak
test of ``n`` reads ``y[n-1]`` and ``y[n+1]``, which reach ``d[n-3]`` and
``d[n+3]``, so the wider window keeps a masked sample next to the filter window
from moving a pulse. A crossing with ``mid[n]`` set is never identified, has ET
zero, and has the mask flag set in its result word.

Peak finder
~~~~~~~~~~~

``peak[n] = (y[n] > y[n-1]) && (y[n] >= y[n+1]) && (y[n] >= PEAK_THR)``.
A flat top of two equal values peaks on the first.

Saturation
~~~~~~~~~~

``satsample[n]`` is set when ``raw[n] >= SAT_CODE`` and ``mask[n]`` is clear.
Crossing ``s`` starts a saturated pulse when ``satsample[s]`` is set,
``satsample[s-1]`` is clear and the saturation veto counter is zero. At a start:

* if ``d[s-1] > SAT_THR.high`` and ``d[s-2] > SAT_THR.low``, the
  identification goes to ``s``, so ``sat[s] = 1``. The thresholds are
  non-negative 14-bit codes and ``d`` is signed, so a negative ``d`` is never
  above a threshold.
* otherwise it goes to ``s+1``, so ``sat[s+1] = 1``.

A start loads the saturation veto counter with ``VETO`` and every later crossing
of the channel decrements it while it is above zero, so a further start is
possible only ``VETO + 1`` or more crossings later. ``satpulse[n]`` is set when
any of ``satsample[n-2]`` to ``satsample[n+2]`` is set. The orbit wrap does not
disturb any history.

Decision
~~~~~~~~

The energy range of ``n`` is SAT (3) when ``satpulse[n]`` is set, else HIGH (2)
when ``y[n] >= RANGE_THR.high``, else MID (1) when ``y[n] >= RANGE_THR.mid``,
else LOW (0).

The table index is ``{range[1:0], peak[n], sat[n], sat[n+1]}`` (5 bits, range
most significant) and ``cand[n] = DECISION_TABLE[index] && !mid[n]``. The
default table 0xCCF0F0F0 gives ``peak[n]`` in the three unsaturated ranges and
``sat[n]`` in the SAT range, so a saturated pulse always wins over a peak found
one crossing early. Because ``sat[n]`` and ``sat[n+1]`` imply
``satpulse[n]``, table entries with a sat bit set outside the SAT range are
never used.

The final veto passes ``id[n] = cand[n]`` when the channel's veto counter is zero.
An identification loads the counter with ``VETO`` and every later crossing
decrements it while it is above zero. Two identifications of one channel are
therefore at least ``VETO + 1`` crossings apart.

Calibration
~~~~~~~~~~~

``e = ((y[n] - offset) * slope) >>> 8``, with ``y - offset`` signed 17 bits and
``slope`` unsigned 12 bits, then ``e`` is clipped to 0..1023 and set to 0 when
below ``NOISE_CUT``. The ET field of the result word is:

* 0 when ``mid[n]`` is set,
* 1023 when ``id[n]`` and ``satpulse[n]`` are set,
* ``e`` otherwise.

The tower ET of ``n`` is the ET field when ``id[n]`` is set, else 0.

.. list-table:: Result word (16 bits, one per channel and crossing)
   :header-rows: 1

   * - Bits
     - Field
   * - 9:0
     - ET (before gating by ``id``)
   * - 10
     - ``id[n]``
   * - 11
     - ``peak[n]``
   * - 12
     - ``sat[n]``
   * - 13
     - ``satpulse[n]``
   * - 14
     - ``mid[n]``
   * - 15
     - zero

In an oversampled crossing a partner channel sends a time word in place of this
result word (see Oversampled input mode, Time word).

.. list-table:: Sample word (16 bits, one per channel and crossing)
   :header-rows: 1

   * - Bits
     - Field
   * - 13:0
     - ``raw[n]`` (the aligned raw code, also when masked)
   * - 14
     - ``mask[n]``
   * - 15
     - above threshold: ``raw[n] >= ZS_THR`` of the channel

Jet elements and total
~~~~~~~~~~~~~~~~~~~~~~

Jet element ``k`` is the sum of the tower ETs of global channels ``4k`` to
``4k+3`` (12 bits). It is 4095 when any of those towers is 1023. The crossing
total is the sum of all jet elements (24 bits), and it is 0xFFFFFF when any jet
element is 4095. In oversampled crossings the partner channels are left out
(see Oversampled input mode, Sums, frames and rate meters).

Bunch-position correction
-------------------------

Pile-up from neighbouring bunches moves the baseline of the filter output by an
amount that depends on where a crossing sits in its bunch train, and the pattern
repeats every orbit. The block can learn, for every channel and every crossing
number, the mean filter sum over ``2^k`` orbits and subtract it from the filter
output. The tracker of the Pedestal section is not changed by this.

Correction
~~~~~~~~~~

Let ``s[n]`` be the filter sum of the Filter section after the drop shift and
before the clip (a signed value). The filter output is

``y[n] = clip(s[n] - corr[c][n], 0, 65535)``

where ``corr[c][n]`` is the table entry of channel ``c`` at crossing number
``n`` (a signed 13-bit value, -4096 to 4095) when both the channel's apply bit
and its installed bit are set for ``y[n]``, and 0 otherwise. Everything that
reads ``y`` (peak finder, ranges, calibration, sums, frames, result words, rate
meters) sees the corrected value. Raw samples in readout, spy and sample words
are not changed. The frame timing of the Fixed latency section does not change.

Each slice holds a table of 15 channels by 4,096 crossing numbers. Entries never
written since power-up are undefined, and reset does not clear the table. This
is why the installed bit gates the correction.

The apply bit is ``BUNCH.apply`` of the channel block, a shadow bit. The
installed bit is read-only (``BUNCH.installed``) and changes only at orbit
boundaries. For a boundary at crossing ``B`` (a crossing 0, whether it follows
the last crossing of the orbit, was forced by a BCR or is the first crossing
after reset) the bits that hold for
``y[B]``, ``y[B+1]`` and on are decided as follows:

#. Every installed bit is cleared when the positions restart at ``B``: a BCR
   realigned the crossing counter to make ``B`` (the first BCR after reset
   when it changes the phase or crossing, or a later BCR that sets the crossing
   error flag), a commit at ``B`` changes the orbit length, or a commit at
   ``B`` changes the set map (see Coefficient sets, Restart of the set map).
#. The installed bit of channel ``c`` is cleared when a commit at ``B`` changes
   any of the channel's coefficients ``a0`` to ``a4`` of any of its four sets,
   its drop count, its coarse delay or its pedestal set-up (``PED_CONFIG`` or a
   committed ``PED_LOAD``). The installed bit of every channel of an odd
   slice (every partner channel) is also cleared when a commit at ``B``
   changes ``INPUT_MODE``, because its table was learned on another signal.
   A commit that writes the values already in force changes nothing, except
   that a committed ``PED_LOAD`` always counts as a change.
#. Otherwise the installed bit is set when a learning install of the channel
   finishes at ``B``, or when ``BUNCH.install`` was armed and a commit happens
   at ``B``.

A clear always wins over a set at the same boundary. Reset clears every
installed bit, apply bit and armed install command. A committed apply bit also
holds from ``y[B]`` on. Note that a new coefficient set reaches ``y[B-2]`` and
``y[B-1]`` (see Commit) while the old installed bit still holds for them.

Learning
~~~~~~~~

One learning engine serves the whole block. It learns one channel at a time,
visiting the channels whose ``LEARN_MASK`` bit is set in ascending order of the
channel number ``g = 15*slice + c``, wrapping after the last one. It starts
from the channel after the one it visited last (channel 0 after reset). It idles
when ``LEARN_CONFIG.enable`` is clear or no mask bit is set.

The engine works on the filter output of the learning channel, orbit by orbit.
We call the orbit that starts with ``y[B]`` (``B`` a boundary as above) the
orbit of ``B``. For each ``y[x]`` the engine takes

``v[x] = max(-4096, min(4095, s[x]))``

that is, the uncorrected and unclipped sum clamped to the table's range.

A gate of channel ``g`` starts at a boundary and lasts ``2^k`` orbits, with
``k = LEARN_CONFIG.k`` (values above 12 act as 12) taken when the gate starts.
In the first orbit of the gate the accumulator entry of crossing number ``x``
is set to ``v[x]``, in the later orbits ``v[x]`` is added to it. The orbit that
follows the gate is its install orbit. In it, for each ``y[x]``, the entry
``(g, x)`` of the table is written with

``mean[x] = (sum[x] + 2^(k-1)) >>> k`` (``sum[x]`` for ``k = 0``)

(an arithmetic shift, so halves round up). The write of ``(g, x)`` lands after
the table was read for ``y[x]`` of the install orbit and before it is read for
``y[x]`` of the next orbit, so the whole new table holds from the boundary that
ends the install orbit. At that boundary the install finishes and sets the
channel's installed bit (rule 3 above). Entries of crossing numbers at or above
the orbit length are not written.

The install orbit of one gate is the first orbit of the next gate, which
starts at the same boundary with the next channel, so learning has no gap. With
a single mask bit set the engine relearns the same channel while it installs.

While any limit of the set map in force for ``y[B]`` is nonzero, a gate starts
at ``B`` only when the positions are settled at ``B`` (see Coefficient sets,
Settled positions). At a boundary that is not settled no gate starts, the
engine keeps the channel it would have started with, and an install orbit that
begins there still runs. With every limit zero the settled flag is not looked
at.

The engine looks at ``LEARN_CONFIG`` and ``LEARN_MASK`` once per boundary ``B``,
with the values written by AXI4-Lite handshakes that completed in cycle
``T0(B) + 40`` or earlier.

Discards
~~~~~~~~

A gate is discarded when one of the following happens. The channel's table is
not written further, its install does not finish, the discard counter
(``DISCARD_COUNT``) counts one and ``STICKY.learn_discard`` is set. The next
gate then starts with the next channel at the boundary named in the table.

.. list-table:: Discard conditions of a gate of channel ``g`` started at boundary ``G``
   :header-rows: 1

   * - Condition
     - Window
     - Next gate starts at
   * - Positions restart (rule 1 above)
     - any boundary after ``G``, up to the one that ends the install orbit
     - that boundary
   * - Setup of ``g`` changed (rule 2 above)
     - any boundary after ``G``, up to the one that ends the install orbit
     - that boundary
   * - ``y[x]`` of ``g`` whose five input samples ``d[x-2]`` to ``d[x+2]``
       include a masked sample, a sample of a test-pulse crossing or a sample
       taken from the playback memory
     - ``y`` of the ``2^k`` orbits of the gate
     - the next boundary
   * - ``LEARN_CONFIG.enable`` clear or mask bit of ``g`` clear, as the engine
       looks at them
     - boundaries after ``G``, up to the one that ends the gate
     - that boundary (the engine idles if none is left)

A boundary at which positions restart discards both a gate that is
installing and the gate that started with its install orbit, so it can count two
discards. A gate whose first orbit starts at such a boundary is not discarded
by it. An install orbit is never stopped by the mask or enable bits, and the
sample conditions do not apply to it. A discarded install orbit may have written
some entries of the table, but the installed bit of its channel is then clear
(rules 1 and 2), so these entries are never applied.

The counters, ``LEARN_STATUS`` and ``STICKY.learn_discard`` change for a
boundary ``B`` in cycles ``T0(B) + 60`` to ``T0(B) + 90``, and
``BUNCH.installed`` and ``BUNCH.install`` in cycles ``T0(B)`` to
``T0(B) + 90``, so a read in those cycles may return the old or the new
value. A discard caused by a sample is
counted at the boundary that follows it, and an install at the boundary where
it finishes.

A test-pulse crossing is one whose frame header has the test-pulse flag. A
sample is taken from the playback memory when playback is committed for the
crossing of that sample.

Software access
~~~~~~~~~~~~~~~

``TABLE_ADDR`` selects channel ``g`` and crossing number ``x``. A write of
``TABLE_DATA`` writes bits 12:0 into entry ``(g, x)`` (byte strobe 0 covers
bits 7:0 and strobe 1 bits 12:8), and a read returns the entry sign-extended to
32 bits. When ``TABLE_ADDR.increment`` is set, every ``TABLE_DATA`` access
increments ``x``, wrapping from 4095 to 0, and leaves ``g`` unchanged. A
``TABLE_DATA`` access to a channel that the build does not have answers SLVERR
and changes nothing.

A table access waits for a free port cycle of the memory that holds the entry
and is done within one crossing. The response of a ``TABLE_DATA`` write or read
comes at most 32 cycles after its handshake (the later of AW and W for a write).
A read returns the entry as it stands in some cycle between its AR handshake
and its response. ``y[n]`` of channels ``3j`` to ``3j+2`` of a slice reads its
entry in cycle ``T0(n) + 52 + 3j``. A write lands in some cycle between its
handshake and its response, so a ``y[n]`` whose table read falls in between
may see the old or the new value.

Three channels share each memory word (channels ``3j`` to ``3j+2`` of a slice),
so every write to an entry reads the word, changes 13 bits and writes it back.
These read-modify-writes are done one at a time per word, so writes to
different channels of one word never undo each other. When an install write and
a software write of one entry wait in the same crossing, the install write is
done first and the software value lands last.

The install command arms setting the installed bit (write 1 to
``BUNCH.install``). It reads 1 while armed and is consumed by the next commit,
where rule 3 applies.

Coefficient sets
----------------

The filter that best separates a pulse from pile-up depends on how far the
crossing sits inside its bunch train. Each channel therefore has four sets of
the five coefficients ``a0`` to ``a4``, and every crossing selects one set for
all channels from its position in the train.

Train position
~~~~~~~~~~~~~~

Every crossing ``n`` gets a train position ``p[n]`` (0 to 255) when the timing
unit starts it:

* ``p[n] = 0`` when crossing ``n`` is empty in the active bunch pattern (the
  empty bit that its frame header carries),
* otherwise ``p[n] = min(255, p[n-1] + 1)``.

Here ``n-1`` is the crossing that the timing unit started just before ``n``,
across orbit wraps, pattern commits and BCRs, so a train that runs through
crossing 0 counts on from the tail of the previous orbit. The crossing cut
short by the first BCR after reset counts as one crossing. After reset the
crossing before the first one counts as empty, so the first crossing after reset
has ``p = 1`` unless it is empty itself. During the clear of the bunch pattern
after reset every crossing reads as filled, so ``p`` climbs from 1.

Set map
~~~~~~~

The set map is ``SET_LIMITS``, three 8-bit limits ``L1``, ``L2`` and ``L3``, a
shadow register (reset value 0). The set of crossing ``n`` is

* 1 when ``1 <= p[n] <= L1``, else
* 2 when ``1 <= p[n] <= L2``, else
* 3 when ``1 <= p[n] <= L3``, else
* 0.

Empty crossings, crossings deeper in a train than every limit, and every
crossing while all limits are zero use set 0, whose coefficients are the
``COEF01``, ``COEF23`` and ``COEF4`` words of the channel block. Limits out of
order still give one set: with ``L1 = 10``, ``L2 = 4`` and ``L3 = 20``,
positions 1 to 10 use set 1, 11 to 20 set 3, and set 2 is never used. The set of
crossing ``n`` is fixed when the timing unit starts ``n``, with the limits in
force for crossing ``n``.

For example, with ``L1 = 2``, ``L2 = 5`` and ``L3 = 0`` and a train of eight
filled crossings after an empty one, the positions are 0, 1, 2, 3, 4, 5, 6, 7,
8 and the sets 0, 1, 1, 2, 2, 2, 0, 0, 0.

Where the set acts
~~~~~~~~~~~~~~~~~~

The set of crossing ``n`` selects the coefficients of ``y[n]`` for every
channel, so ``y[n-1]`` and ``y[n]`` may come from different filters and the
peak test of ``n`` compares them as they are. Nothing else uses the set: the
drop count, the correction, the identification and the calibration are those
of the channel. The readout event header carries the set of the central
crossing (see Event format).

The filter finds the set of ``y[n]`` two crossings (30 cycles) before
``d[n+2]`` of the channel arrives. Across the crossing ``m`` of the first BCR
after reset (see Aligned word) that is not always crossing ``n``, but every
sample up to ``m + 2`` is masked, so the outputs up to ``y[m]`` are formed from
masked samples only. From ``y[m+1]`` on, whose window still reaches back
across the BCR, the set is that of crossing ``n``.

Set coefficients commit like the coefficients of set 0: a commit at ``B``
gives the new values of every set to ``y[B-2]`` onward. A commit that changes
``SET_LIMITS`` gives the new limits to the crossings from ``B`` on. So around a
limits commit at ``B``:

* ``y[B-3]`` and earlier use the old set map and the old coefficient values,
* ``y[B-2]`` and ``y[B-1]`` use the sets of the old map with the coefficient
  values committed at ``B``,
* ``y[B]`` and later use the new map and the new values.

A pattern commit at ``B`` changes the empty bits from crossing ``B`` on, so the
positions of ``B`` and later follow the new pattern from ``p[B-1]``.

Settled positions
~~~~~~~~~~~~~~~~~

The positions of an orbit repeat in the next orbit only once their count no
longer depends on what came before the last disruption. A disruption at a
boundary ``D`` is any of these:

* the first crossing after reset,
* a BCR that realigns the crossing counter to make ``D`` (rule 1 of the
  Correction section),
* a commit at ``D`` that changes the orbit length,
* a commit at ``D`` that follows a write to the bunch pattern (a pattern
  commit). A write is any completed ``BUNCH_PATTERN`` write handshake since the
  previous commit, whatever its data.

The positions are settled at crossing ``n`` when a crossing ``x`` with
``p[x] = 0`` or ``p[x] = 255`` has been started since the last disruption
``D``, with ``D <= x < n``. So a disruption boundary is never settled, and after
reset, with an empty first crossing, the positions are settled from the second
crossing on. A pattern without empty crossings is settled 255 crossings after
the disruption.

Only the learning engine uses the settled flag (see Learning).
``LEARN_STATUS.settled`` shows it for the last boundary that the engine looked
at.

Restart of the set map
~~~~~~~~~~~~~~~~~~~~~~

A commit at ``B`` restarts the positions for the correction (rule 1 of the
Correction section) when it changes ``SET_LIMITS``, or when it is a pattern
commit and any limit in force from ``B`` on is nonzero. A commit that writes
the limits already in force does not change them. A pattern commit while every
limit stays zero does not restart them.

Set coefficient registers
~~~~~~~~~~~~~~~~~~~~~~~~~

The coefficients of sets 1 to 3 sit in a block of their own for each channel,
at ``0x8000 + 0x400*s + 0x40*c + 0x10*k + 4*w`` for set ``k`` (1 to 3) of
channel ``c`` (0 to 14) of slice ``s`` (see Register map). After reset every
set holds the coefficients of set 0 after reset (``a2 = 1``, the others 0).

Oversampled input mode
----------------------

Some detector regions are read by ADCs that sample at 80 MHz, twice per
crossing, so that the time of a pulse inside its crossing can be measured. In
oversampled mode the input lanes work in pairs. Lane ``2p`` carries the samples
of its 15 channels taken at the sampling instant of each crossing (the on-time
samples), exactly as in normal mode, and lane ``2p+1`` carries samples of the
same 15 channels taken 12.5 ns later (the late samples). Slice ``2p``, the
primary, processes the on-time samples as in normal mode. Slice ``2p+1``, the
partner, filters the late samples, measures the time of every pulse that the
primary identifies and sends that time in place of an energy. A pair serves 15
channels instead of 30, so the large build has 120 oversampled channels and the
small build 30.

Mode
~~~~

The mode is ``INPUT_MODE.oversampled``, one shadow bit for the whole block: 0
is normal mode (the value after reset) and 1 oversampled mode. A commit at
``B`` that changes the bit gives crossing ``B`` and every later crossing the
new mode, while ``B-1`` and earlier keep the old one. The mode of a crossing is
fixed when the timing unit starts it. Each rule of this section applies to a
crossing ``n`` that is oversampled: to the partner's result word of ``n``, to
the sums and the frame of ``n``, to the rate meters at ``n``, and to the header
of an event whose central crossing is ``n``. Crossings in normal mode are
processed as the rest of this document describes, on the odd lanes as well.

Lane pairs
~~~~~~~~~~

Word ``(n, c)`` of lane ``2p+1`` holds the sample of channel ``c`` taken 12.5
ns after the on-time sample that word ``(n, c)`` of lane ``2p`` holds. It has
the format of every input word, carries the frame marker on channel 0 of
crossing 0, and is nominally due in the same cycle, ``T0(n) + c``. The block
locks, checks and aligns each lane of a pair on its own, so each lane must meet
the skew window of 0 to 14 cycles by itself. The block does not compare the
skews or the markers of a pair.

A late sample is taken 7.5 cycles after its on-time sample, so a front end that
sends every word as soon as it can delivers the late lane 7 or 8 cycles after
the on-time lane, depending on the sampling phase. The on-time lane of such a
pair must therefore have a skew of at most 6 cycles, which keeps the late lane
at 14 cycles or less. With an on-time skew of 7 the late words can arrive at 15
cycles, outside the window, and the late lane is then in error.

A front end that needs an on-time skew of 7 to 14 cycles can send each late
word one crossing later instead: the word in the slot of crossing ``m``,
channel ``c`` of the late lane then holds the late sample of crossing ``m-1``,
the marker stays on channel 0 of the slot of crossing 0, and the late lane has
a skew of 0 to 7 cycles. Because the late lane already holds each sample back
by one crossing, its partner channels need a coarse delay one crossing smaller
than their primaries, so that both align to the same crossing, and the
primaries need a coarse delay of at least 1. For example, a primary with delay
2 aligns the on-time sample of crossing ``n-2`` to crossing ``n``, and its
partner with delay 1 aligns slot ``n-1`` of the late lane, which holds the late
sample of ``n-2``.

Primary and partner channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Pair ``p`` joins primary channel ``g = 30p + c`` and partner channel ``g + 15``,
for ``c`` = 0 to 14, so every channel of an odd slice is a partner.

.. list-table::
   :header-rows: 1

   * - Build
     - Pairs
     - Primary channels
     - Partner channels
   * - Large
     - 8 (``p`` = 0 to 7)
     - 0 to 14, 30 to 44, ..., 210 to 224
     - 15 to 29, 45 to 59, ..., 225 to 239
   * - Small
     - 2 (``p`` = 0 and 1)
     - 0 to 14, 30 to 44
     - 15 to 29, 45 to 59

Below, ``y``, ``mask``, ``satsample``, ``satpulse`` and ``id`` belong to a
primary channel, and primed names (``y'``, ``mask'``, ``satsample'``,
``mid'``, ``id'``) to its partner. The partner's pedestal, filter and correction work on the late
samples with the partner channel's own registers, so ``y'[n]`` is the filter
output centred 12.5 ns after ``y[n]``. Its masks and saturation flags feed the
conditions below. Its peak finder, decision and calibration are not used in
oversampled crossings, and neither are its ``PEAK_THR``, ``SAT_THR``,
``RANGE_THR``, ``CAL`` and ``NOISE_CUT`` words.

Software gives each partner channel the coarse delay (one crossing less in the
arrangement above), pedestal set-up, coefficients of every set, drop count and
correction settings of its primary. The block does not compare the two. The
partner's ``ZS_THR`` applies to the partner's own records.

Time estimate
~~~~~~~~~~~~~

For crossing ``n`` let ``a = y'[n-1]``, ``b = y[n]`` and ``c = y'[n]``, the
filter outputs at -12.5, 0 and +12.5 ns from the on-time instant of ``n``. The
parabola through these three points has its vertex at 12.5 ns × N / (2D), with

``N = c - a`` and ``D = 2b - a - c``

(``N`` is a signed 17-bit value and ``D`` a signed 18-bit value). The time
``t`` of ``n`` is the vertex in units of 25/16 ns (1.5625 ns), which is
``4N/D``, rounded and limited to -8..+8. For ``D > 0`` it is computed exactly
as

``m = floor((8*|N| + D) / (2*D))``, then ``t = min(m, 8)`` when ``N >= 0`` and
``t = -min(m, 8)`` when ``N < 0``.

That is, the magnitude ``4|N|/D`` is rounded to the nearest integer with halves
rounded up, then limited to 8, and the sign of ``N`` comes last, so halves are
rounded away from zero. A positive ``t`` means that the pulse peaks after the
on-time instant. How close the vertex comes to the true pulse time depends on
the pulse shape and the filter, and this document does not fix it.

.. list-table:: Examples
   :header-rows: 1

   * - ``a``
     - ``b``
     - ``c``
     - ``N``
     - ``D``
     - ``4N/D``
     - ``t``
   * - 700
     - 1000
     - 700
     - 0
     - 600
     - 0
     - 0
   * - 600
     - 1000
     - 800
     - 200
     - 600
     - 1.33
     - 1
   * - 800
     - 1000
     - 600
     - -200
     - 600
     - -1.33
     - -1
   * - 604
     - 1000
     - 692
     - 88
     - 704
     - 0.5
     - 1
   * - 940
     - 1000
     - 740
     - -200
     - 320
     - -2.5
     - -3
   * - 540
     - 1000
     - 1140
     - 600
     - 320
     - 7.5
     - 8
   * - 100
     - 1000
     - 1600
     - 1500
     - 300
     - 20
     - 8 (limited)
   * - 900
     - 800
     - 900
     - 0
     - -200
     - 0
     - untimed (``D <= 0``)

Timed crossings
~~~~~~~~~~~~~~~

The estimate of an oversampled crossing ``n`` is timed when all of these hold,
and otherwise ``t`` is 0 and the crossing is untimed:

#. The partner is identified, ``id'[n]`` (see Partner identification). This
   needs the primary identified at ``n`` and ``mid'[n]`` clear, so no on-time
   or late sample of ``n-3`` to ``n+3`` is masked.
#. The primary's pulse is not saturated, ``satpulse[n]`` clear, so no on-time
   sample of ``n-2`` to ``n+2`` is saturated.
#. No late sample of ``n-3`` to ``n+2`` (the inputs of ``y'[n-1]`` and
   ``y'[n]``) is saturated (``satsample'`` clear).
#. None of ``a``, ``b`` and ``c`` is 0 or 65535. Such a value counts as
   clipped whether or not the clip changed it.
#. ``y'[n-1]`` and ``y'[n]`` were computed with the same coefficient set (see
   Coefficient sets, Where the set acts). ``y[n]`` always uses the set of
   ``y'[n]``.
#. The bunch-position correction was applied to all three of ``y'[n-1]``,
   ``y[n]`` and ``y'[n]`` or to none of them. It is applied to a value when
   the channel's apply and installed bits both held for it, whatever the table
   entry.
#. ``D > 0``.

These keep the parabola to three unclipped points of one filter on one
baseline. Condition 5 fails at every crossing whose set differs from that of
the crossing before, not only at the start of a train. With the limits of the
example in Coefficient sets, Set map (``L1 = 2``, ``L2 = 5``), it fails at
positions 1, 3 and 6 of a train and at the empty crossing after a train that
ends at position 5 or less. Condition 6 fails at every crossing
while only one channel of a pair has its correction applied, for example after
a mode commit until the partner channel has learned its table again (see Mode
commits).

Time word
~~~~~~~~~

In an oversampled crossing the result word of a partner channel is a time word.

.. list-table:: Time word (result word of a partner channel in an oversampled crossing)
   :header-rows: 1

   * - Bits
     - Field
   * - 4:0
     - ``t``, two's complement, 0 when untimed
   * - 5
     - timed
   * - 9:6
     - zero
   * - 10
     - ``id'[n]``
   * - 13:11
     - zero
   * - 14
     - ``mid'[n]``, the partner's own identification mask (a late sample of
       ``n-3`` to ``n+3`` is masked)
   * - 15
     - zero

Bits 9:0 form the time field, which is nonzero exactly when the crossing is
timed (0x020 for ``t = 0``, 0x021 for ``t = 1``, 0x03D for ``t = -3``, 0x028
for ``t = 8``). The partner's tower slot in the frames carries the time field
(channels 15 to 19 of tower lane 0 are partner slots, for example).
The time word is written to the pipeline memory and reaches the frames in the
same cycles as every other result word (offset 79), so the frame timing of the
Fixed latency section holds in both modes.

Partner identification
~~~~~~~~~~~~~~~~~~~~~~

In an oversampled crossing the partner does not use its own candidate. Its
final veto takes the primary's identification instead: ``id'[n] = id[n]`` when
``mid'[n]`` is clear and the partner's veto counter is zero at ``n``, else 0.
As on every channel, a crossing with its mask flag set is never identified. An
identification of the partner loads its counter with ``VETO`` as in normal mode
(see Decision), so one counter serves the channel in both modes, and a mode
change never gives the partner two identifications inside a veto window.

Inside a run of oversampled crossings the partner's counter is never above the
primary's once it has reached zero, so from then on ``id'[n] = id[n]`` wherever
``mid'[n]`` is clear. Apart from masked crossings, the two can differ only
right after a commit at ``B`` that sets the mode, while the partner's counter
still runs from an identification ``x <= B-1`` that the partner made on its own
samples. There ``id'[n]`` is clear where ``id[n]`` is
set, for crossings ``n`` from ``B`` to ``x + VETO`` (with ``VETO`` as in force
for the decision of ``x``), so at most ``VETO`` crossings from ``B`` on. For
example, with ``VETO = 3``, a partner identification at ``B-1`` and a pulse
that the primary identifies at ``B+1``, the partner's counter is 2 at ``B+1``
and the partner is neither identified nor timed there.

After a commit at ``B`` that clears the mode, the partner decides on its own
candidates again from ``B`` on, with the counter that the copied
identifications loaded.

Sums, frames and rate meters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In an oversampled crossing the jet elements and the crossing total leave the
partner channels out, as if their tower ET were zero. A jet lane of 60
channels holds two pairs, so in jet lane ``j`` the elements ``15j + 4``, ``+5``,
``+6``, ``+12``, ``+13`` and ``+14`` are zero, element ``15j + 3`` sums
channels ``60j + 12`` to ``60j + 14``, element ``15j + 7`` channels ``60j + 30``
and ``60j + 31``, element ``15j + 11`` channel ``60j + 44``, and the others are
unchanged.

Bit 4 of the tower-lane flags marks an oversampled crossing (see Output
frames). The other frame flags are formed from the result words as in normal
mode, so a masked late sample sets flag 7 of its tower lane and flag 3 of its
jet lane although it changes no energy.

The rate meters of partner channels count nothing in oversampled crossings.

Readout
~~~~~~~

The records keep their format. The record of a partner channel holds its late
sample words of crossings ``central - P`` onward, then the result word of the
central crossing, which is the time word when that crossing is oversampled.
Software interleaves the two records of a pair into ``2W`` samples 12.5 ns
apart: for ``W = 5`` and ``P = 2`` these are the on-time and late samples of
``central - 2``, then of ``central - 1``, and so on to ``central + 2``.

Zero suppression keeps each record by its own rule. The partner record passes
when its time word has ``id'`` set or any of its late samples is above the
partner's ``ZS_THR``. Because ``id'`` follows ``id``, it passes whenever the
primary is identified at the central crossing, except where ``mid'`` is set
and in the crossings after a mode change listed under Partner identification.

Bit 30 of header beat 1 gives the mode of the central crossing (see Event
format).

Spy and playback work as in normal mode. The spy of an odd slice records the
late sample words or the time words, and the playback memory of an odd slice
replaces late samples.

Mode commits
~~~~~~~~~~~~

A commit that changes the mode at ``B`` switches the time words, the partner's
decision, the sums, the frame flag, the rate meters and the event header from
crossing ``B`` on, and apart from the correction (below) nothing else changes
with it. The filter outputs around
the boundary are ordinary outputs of the lanes, whatever the front end sent,
so the estimate of ``B`` uses ``y'[B-1]``, computed before the boundary from
the late samples of ``B-3`` to ``B+1``. The block cannot tell when the front
end switched its odd lanes, so the time of ``B`` is that of late samples only
when the front end sent late samples from crossing ``B-3`` on.

For the bunch-position correction the commit is a setup change of every
partner channel (rule 2 of the Correction section). Their installed bits clear
from ``y[B]`` on, a gate or install orbit of a partner channel that the commit
falls in is discarded, and primary channels are not affected.

The estimate uses ``y`` values as they were computed. A commit at ``B`` that
changes the coefficients of a pair gives ``b`` and ``c`` of the estimate of
``B-2`` the new values and ``a = y'[B-3]`` the old ones. That crossing is not
untimed for it, like the energies of the crossings that mix old and new
settings (see Commit and configuration timing).

Errors and reset
~~~~~~~~~~~~~~~~

An error on a late lane (parity error, lane error, unlocked lane, sticky flag
or software mask of a partner channel) masks the partner's samples as in
normal mode. A masked late sample of crossing ``m`` sets ``mid'`` in the time
words of ``m-3`` to ``m+3`` of its channel, so the partner is neither
identified nor timed there. It never changes the primary's energy or
identification. An error on an on-time lane masks the primary,
which is then not identified, so its partner is neither identified nor timed.

A reset clears ``INPUT_MODE``, so every crossing after a reset is in normal
mode until software commits the mode again, and the odd lanes are then
processed as ordinary channels. The reset clears the histories of the
estimate and the veto counters like every other history.

Output frames
-------------

Every output lane sends a 15-word frame per crossing, and every lane sends the
same crossing in the same cycle. ``m_lane_sof`` is high with word 0.

.. list-table:: Frame
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header: bits 15:4 crossing number, bit 3 not valid, bit 2 test-pulse
       crossing, bit 1 empty crossing, bit 0 commit crossing
   * - 1 to 13
     - 208 payload bits, most significant first (word 1 bit 15 is payload bit 207)
   * - 14
     - CRC-16

The CRC uses the polynomial 0x1021, initial value 0xFFFF, no reflection and no
final XOR, over words 0 to 13, each most significant bit first. It equals
``binascii.crc_hqx`` over the 28 big-endian bytes with initial value 0xFFFF.

Tower lane ``t`` carries channels ``20t`` to ``20t+19``. Its payload, from bit 207
down, is the tower ET of channel ``20t`` (10 bits), then ``20t+1`` and so on to
``20t+19``, then 8 flag bits: bit 7 any of the 20 channels has ``mid`` set, bit 6
any has ``id`` and ``satpulse`` set, bit 5 any has ``id`` set, bit 4 the crossing
is oversampled (see Oversampled input mode), bits 3:0 zero.

Jet lane ``j`` carries jet elements ``15j`` to ``15j+14`` (12 bits each, first
element most significant), then the 24-bit crossing total, then 4 flag bits:
bit 3 any of the lane's 60 channels has ``mid`` set, bit 2 any of the lane's jet
elements is 4095, bit 1 the total is 0xFFFFFF, bit 0 zero.

Object lane ``j`` carries the trigger objects found in column ``j`` of the jet
elements, that is among the elements of jet lane ``j`` (see Trigger objects).

The header flags come from the timing tag of the crossing: empty from the
active bunch pattern, test pulse when ``tp_fire`` was asserted in that crossing,
commit when a commit took effect at that crossing. Not valid is set when the
crossing's input arrived before the timing unit was synchronized or during
reset. A not-valid frame has a zero payload and a correct CRC. The lanes and
``m_lane_sof`` come from registers, so in the first cycle after reset they are
still zero. They stay zero until the first frame header, which leaves in the
next phase-0 cycle, ``T0(1)`` unless a BCR moves the phase. A header leaves in
every phase-0 cycle and carries the crossing that was current 105 cycles
earlier, which is crossing ``n`` at ``T0(n) + 105`` while no BCR moves the
phase. Frames of crossings whose input was due before or during reset carry
crossing number 0 and are not valid, and so are the frames of crossings before
the first BCR, which carry the free-running crossing number. When the first BCR
after reset cuts crossing ``m`` short, it also cuts short the frame being sent.
That frame is sent again whole from ``T0(m+1)``, and crossing ``m`` gets no
frame. All of these frames are not valid.

Trigger objects
---------------

The block looks for local maxima of the jet elements of every crossing and
sends each one it finds as a trigger object on the object lanes, so that the
next stage of the trigger gets cluster seeds without searching the whole map.

Grid and seeds
~~~~~~~~~~~~~~

The jet elements of a crossing form a grid of ``NUM_SLICES / 4`` columns by 15
rows (4 by 15 in the large build, 1 by 15 in the small build). Element ``k`` sits
in column ``k div 15`` and row ``k mod 15``, so column ``j`` holds exactly the
elements of jet lane ``j``, row 0 first. The grid does not wrap in either
direction, and places outside it count as zero. The values are the jet
elements as framed on the jet lanes (0 to 4095), so masked channels, towers at
1023 and the partner channels of an oversampled crossing need no rule of their
own.

The neighbours of element ``k`` in column ``j``, row ``r`` are the elements of
the grid whose column differs from ``j`` by at most one and whose row differs
from ``r`` by at most one, ``k`` itself excepted. Its lower neighbours are
those with a lower element number: the three in column ``j - 1`` and the one in
row ``r - 1`` of column ``j``. The others are its higher neighbours.

Element ``k`` with value ``v`` is a seed when ``v > T``, where ``T`` is
``SEED_THRESHOLD``, and

* ``v`` is strictly greater than the value of every lower neighbour, and
* ``v`` is at least the value of every higher neighbour.

Each pair of neighbours is decided by one comparison seen from both sides, so
two neighbouring elements are never both seeds. A plateau of equal values
that is a local maximum above ``T`` has a seed on its lowest element, and
within one column that is its only seed. An element of value 0 is never a
seed, and ``T = 4095`` turns seeding off. A column holds at most 8 seeds (rows
0, 2, ... 14), and a column with 8 seeds leaves both neighbouring columns
none, so the large grid holds at most 16.

Objects
~~~~~~~

Every seed gives one object:

* its row (4 bits),
* its cluster ET (16 bits), the sum of the nine elements of the 3 by 3 window
  centred on the seed, with places outside the grid counting zero,
* a saturation bit, set when any of the nine elements is 4095. The cluster ET
  is then 65535.

Without saturation the sum is at most ``9 * 4094 = 36846``, so it never
overflows.

For example, in the large build with ``T = 50``, let elements 3 (column 0, row
3), 5 (column 0, row 5) and 19 (column 1, row 4) be 100, every other element of
rows 2 to 6 of columns 0 and 1 be 10, and the rest zero. Element 3 is greater
than element 2 and at least equal to elements 4, 17, 18 and 19, so it is a
seed, and element 5 is a seed for the same reason. Element 19 is not, because
element 3 is one of its lower neighbours and 100 is not greater than 100. The
equal values 3, 19 and 5 form one plateau that bends across the columns, and it
gives two objects that share element 19. Column 0 has two objects, row 3 with
cluster ET 240 and row 5 with cluster ET 240, and column 1 has none. The next
stage merges such objects as it merges objects across the edges of the region.

Object lanes
~~~~~~~~~~~~

Object lane ``j`` sends a frame per crossing like every other output lane, with
the same header, the same CRC and the same not-valid rule, in the same cycles
under ``m_lane_sof``. The frame of crossing ``n`` holds the objects of the jet
elements of crossing ``n``. Its payload holds the number of objects of column
``j`` and eight slots, one per object in ascending row order. Slots from the
count on are zero.

.. list-table:: Object-lane payload
   :header-rows: 1

   * - Payload bits
     - Content
   * - 207:204
     - number of objects of the column (0 to 8)
   * - ``203-21i`` to ``183-21i``
     - slot ``i`` (``i`` = 0 to 7), the ``i``-th object in ascending row
       order: row in the top 4 bits (``203-21i:200-21i``), saturation bit
       (``199-21i``), cluster ET in the low 16 bits (``198-21i:183-21i``)
   * - 35:4
     - zero
   * - 3
     - any of the 60 channels of jet lane ``j`` has ``mid`` set (as bit 3 of
       jet lane ``j``)
   * - 2
     - any object of the column has its saturation bit set
   * - 1
     - the crossing is oversampled (as bit 4 of the tower lanes)
   * - 0
     - zero

For example, the column 0 objects of the example above give the payload
words 0x2300, 0x7828, 0x03C0, then zeros up to word 13, whose flag bits
are zero here.

A column never holds more than eight seeds, so no object is ever dropped.

Seed threshold
~~~~~~~~~~~~~~

``SEED_THRESHOLD`` is a shadow register. A commit at crossing ``B`` gives the
new value to the objects of crossing ``B`` and every later crossing, and no
crossing mixes the old and the new value.

Objects are sent on the object lanes only and are not read out. The result
words of an event rebuild the jet elements of its central crossing, but not the
threshold in force, so the objects of a crossing next to a threshold commit
cannot be rebuilt from events alone.

Link test patterns
------------------

This section and its registers are specified but not yet built: in this
release the registers of the section answer SLVERR and the lanes send frames
only.

Every output lane can send a known pattern in place of its frames, and every
input lane can check a known pattern in place of samples. Software can inject
single errors on the output lanes to show that the far end detects them. We use
these to commission a board and to find a faulty link without trigger data.

Output lane numbers
~~~~~~~~~~~~~~~~~~~

The registers of this section number the output lanes the same way in both
builds. Lanes that the build does not have read 0 in every register, and their
bits are ignored when written.

.. list-table:: Output lane numbers
   :header-rows: 1

   * - Lane
     - Number ``l``
     - Large build
     - Small build
   * - tower lane ``t``
     - ``t``
     - 0 to 11
     - 0 to 2
   * - jet lane ``j``
     - ``12 + j``
     - 12 to 15
     - 12
   * - object lane ``o``
     - ``16 + o``
     - 16 to 19
     - 16

Transmit modes
~~~~~~~~~~~~~~

Each output lane has a two-bit transmit mode in ``TX_MODE_LOW`` or
``TX_MODE_HIGH``.

.. list-table:: Transmit modes
   :header-rows: 1

   * - Code
     - Mode
     - Words sent
   * - 0
     - frames
     - the frames of the Output frames section (the default)
   * - 1
     - PRBS-7
     - the sequence of x^7 + x^6 + 1, 16 bits per cycle
   * - 2
     - PRBS-31
     - the sequence of x^31 + x^28 + 1, 16 bits per cycle
   * - 3
     - fixed word
     - ``TX_FIXED`` in every cycle

The bit sequence ``b`` of PRBS-7 obeys ``b[k] = b[k-7] XOR b[k-6]`` and that
of PRBS-31 ``b[k] = b[k-31] XOR b[k-28]``. Neither is sent inverted. A lane
loads its generator with all ones when it enters the mode, that is, the bits
before ``b[0]`` are all 1. Word ``i`` after the entry (word 0 in the entry
cycle, word ``i`` ``i`` cycles later) holds ``b[16i]`` to ``b[16i+15]``, with
the earliest bit ``b[16i]`` in bit 15. A serializer that sends bit 15 first
therefore puts the sequence on the wire in order. The words depend only on the
cycles since the entry.

.. list-table:: First words after entry
   :header-rows: 1

   * - Mode
     - Words 0 to 7
   * - PRBS-7
     - 0x020C, 0x28F2, 0x2CEA, 0x7D0E, 0x24DA, 0xDEC6, 0x9773, 0x2AFE
   * - PRBS-31
     - 0x0000, 0x000E, 0x0000, 0x00FC, 0x0000, 0x0E38, 0x0000, 0xFFF0

The modes and ``TX_FIXED`` are shadow settings. After a commit at crossing
``B`` every lane changes to its new mode exactly at the header cycle of frame
``B``, ``T0(B) + 105``. A lane leaving frame mode sends its pattern from that
cycle in place of frame ``B`` and every later frame. A lane entering frame mode
sends frame ``B`` whole, with its header and CRC, as its first frame. A frame
is therefore never cut. A lane enters a PRBS mode only when its mode changes,
so a lane that keeps its PRBS mode over a commit keeps its sequence running,
and a lane that changes from PRBS-7 to PRBS-31 or back enters the new mode with
its seed. A lane in fixed-word mode sends the new ``TX_FIXED`` from the header
cycle of frame ``B``.

``m_lane_sof`` is high with every header cycle in every mode, so a receiver
can keep its word count across a mode change. A lane in a pattern mode sends no
frame, and the frames of the lanes in frame mode do not depend on the modes of
their neighbours. After reset every lane is in frame mode.

Error injection
~~~~~~~~~~~~~~~

A write of 1 to ``COMMAND.inject`` requests one error on every lane selected
by ``INJECT_MASK`` when the write's handshake completes, in cycle ``w``. The
error lands on the first eligible word that the lane sends in cycle ``w + 8``
or later, in the mode in force for that word:

.. list-table:: Eligible words
   :header-rows: 1

   * - Mode
     - Eligible word
     - Error
   * - frames
     - the CRC word (word 14) of a frame
     - bit 0 of the CRC inverted, header and payload unchanged
   * - fixed word
     - every word
     - bit 0 of the word inverted
   * - PRBS-7, PRBS-31
     - every word from the word at the second ``m_lane_sof`` after the entry
       cycle on, that is 30 cycles after the entry
     - bit 0 of the word inverted, the generator runs on unchanged

The 30 words after a PRBS entry are never eligible, because a receiver needs
the first words of a sequence to acquire it and an error there would never be
counted. Every request therefore produces exactly one inverted bit on each
selected lane. Requests that land on the same word merge, so a second request
before the first has been sent gives one error, not two. A request pending at a
mode change lands by the rules of the new mode, for example on the CRC of frame
``B``, on the fixed word sent at ``T0(B) + 105``, or on the word at
``T0(B) + 135`` of a lane that enters a PRBS mode at ``B``. A lane that is not
selected is never touched. Reset clears every pending request, and the lanes
send nothing eligible before the first frame header after reset.

``TX_STATUS`` bit ``l`` shows a pending request on lane ``l``. It reads 1 for a
read whose address is taken from cycle ``w + 12`` up to 4 cycles before the
word that carries the error leaves, and 0 for one taken 4 cycles after that
word or later, unless a later request is pending. Reads taken in between may
return either value.

Receive modes
~~~~~~~~~~~~~

Each input lane ``s`` has a two-bit receive mode in ``RX_MODE``: 0 normal,
1 PRBS-7 check, 2 PRBS-31 check, and 3, which acts as normal. The mode is a
shadow setting. After a commit at crossing ``B`` a lane handles the words that
arrive in cycle ``T0(B)`` and later in the new mode.

In a check mode the lane's words go to the lane checker and not to the lock
logic. The lane is UNLOCKED, every aligned word of its channels is masked (raw
code 0 with the mask set, as for a word the lane did not deliver), and no word
sets a parity flag, a channel flag, the lane flag or an error counter of the
lane block. ``STATUS.all_locked`` reads 0 while any lane is in a check mode.
When a lane returns to normal mode it starts lock acquisition from UNLOCKED,
with no lane error for the markers that it missed. A lane that sends its
markers from crossing ``B`` on sees the marker of crossing ``B`` in the skew
window (CHECK), and its first unmasked word is the channel-0 word of crossing 0
of the next orbit, which carries the confirming marker.

Lane checker
~~~~~~~~~~~~

The checker keeps the last ``N`` bits received on its lane (``N`` = 7 for
PRBS-7, 31 for PRBS-31), in arrival order with bit 15 of a word first, in every
mode. This history is zero after reset. In normal mode the checker is off. On
entry to a check mode, and on a change from one check mode to the other, it is
searching with a count of zero.

Searching. For each word the checker predicts its 16 bits from the bits
received before them by the recurrence of the mode. A word matches when all 16
bits equal the prediction and the ``N`` bits received up to and including the
word are not all zero. A match adds one to the count and any other word sets it
to zero. After the fourth match in a row the checker is locked from the next
word on, and its generator holds the ``N`` bits received up to and including
that fourth word. The all-zero state is the stuck state of the generator and
never occurs in a true sequence, so a lane stuck at zero never locks. A lane
stuck at one never matches, because the recurrence predicts 0 after ``N`` ones.
Either lane reads as searching for as long as it is stuck. Words received while
searching are not counted as errors.

Locked. The generator runs on by 16 bits for every word, and every bit of the
word that differs from it is counted once in ``LINK_ERRORS``, so a single bit
error adds exactly 1. A word with more than four bits in error is a bad word.
After the fourth bad word in a row the checker counts one lock loss in
``LINK_STATUS`` and is searching, with a count of zero, from the next word on.
The bit errors of those four words are counted. A slipped (dropped or repeated)
word or a wrong sequence for the mode gives such runs, and random bit errors at
any useful rate do not.

.. list-table:: Checker counts
   :header-rows: 1

   * - Count
     - Width
     - Rule
   * - bit errors (``LINK_ERRORS``)
     - 32
     - saturates at 0xFFFFFFFF
   * - lock losses (``LINK_STATUS`` bits 15:0)
     - 16
     - saturates at 0xFFFF

Both counts keep their values over mode changes. ``COMMAND.clear_counters``
clears them with the other counters. After a clear whose handshake completes in
cycle ``w`` they hold no word that arrived before cycle ``w`` and every word
that arrived in cycle ``w + 16`` or later. A read whose address is taken in
cycle ``r`` shows the state and counts of every word that arrived at the lane
port in cycle ``r - 16`` or earlier and of no word that arrived after
``r + 8``. The same window holds for ``RX_STATUS``.

Commit and configuration timing
-------------------------------

Configuration that shapes the data (everything marked *shadow* in the register
map) is written to shadow copies. A write of 1 to ``COMMIT.request`` sets the
pending flag. At the next crossing 0 after the request (the orbit boundary,
crossing ``B``) the commit takes effect and the pending flag clears. A
``COMMIT`` write whose handshake completes in phase 13 of the last crossing of
an orbit commits at the boundary two cycles later. No such write completes in
phase 14 (see below).

While the commit passes through the pipeline, in cycles ``T0(B)`` to
``T0(B) + 127``, writes to shadow registers, to ``COMMIT`` and to the bunch
pattern are held off: the write handshake is not completed (AWREADY and WREADY
stay low) until then. ``COMMIT.holdoff`` reads 1 in that time. Every commit,
whether or not it changes the bunch pattern, also copies the new active
pattern bank into the shadow bank. ``COMMIT`` bit 2 reads 1 while this
copy-back runs, from about ``T0(B) + 4`` to about ``T0(B) + 256``. Writes to
shadow registers other than the bunch pattern and to ``COMMIT`` are also held
off in phase 14 of every crossing, and, while a commit is pending, in every
cycle up to and including the cycle of the first BCR after reset, so that no such write completes in the cycle in which a commit is
decided. A write that completes in phase 13 of the last crossing of an orbit,
or earlier, belongs to the commit at the boundary that follows. A ``COMMIT``
write that completes in the cycle of the first BCR after reset commits at the
boundary after the one that this BCR makes. Reads are never
held off, except reads of the bunch pattern. Such a read has its address taken
like any other read (``ARREADY`` does not wait), and its response waits:
``RVALID`` rises only after the hold-off, the copy-back and the clear after
reset have ended, and the data are those of the shadow bank at that time. A
commit request also waits for the end of the bunch-pattern clear after reset.
The clear does not hold off a ``COMMIT`` write: its handshake completes as
usual (subject to the other hold-off rules above), the pending flag is set, and
the commit takes effect at the first boundary at which the clear has ended.

Each function switches at a fixed crossing:

.. list-table:: Where a commit at crossing ``B`` takes effect
   :header-rows: 1

   * - Setting
     - First crossing with the new value
   * - orbit length
     - the orbit starting at ``B`` has the new length
   * - bunch pattern (bank swap)
     - the empty bit of crossing ``B``
   * - coarse delay, software mask
     - aligned crossing ``B``
   * - pedestal set-up and load
     - ``d[B]`` (the load happens before ``d[B]``)
   * - zero-suppression threshold
     - sample word of crossing ``B``
   * - saturation code, saturation thresholds, veto (saturation)
     - samples ``raw[B]``, starts at ``s >= B``
   * - coefficients of every set, and drop
     - ``y[B-2]`` (its newest sample is ``d[B]``)
   * - set map (``SET_LIMITS``)
     - the set of crossing ``B``, so ``y[B]``
   * - peak threshold
     - ``peak[B-1]`` (its newest input is ``y[B]``)
   * - calibration, noise cut
     - ET of crossing ``B``
   * - range thresholds, decision table, veto (final)
     - decision of crossing ``B``
   * - readout settings
     - accepts arriving in crossing ``B`` or later
   * - test-pulse settings
     - requests and pulses from crossing ``B`` on: a ``tp_request`` strobe in
       ``T0(B) - 1`` or later, or a ``COMMAND.tp`` write whose handshake
       completes in ``T0(B) - 2`` or later, arms with the new count, a sequence
       armed before keeps its count, and a pulse at ``B`` or later takes the
       new crossing, delay and spacing; an internal accept already booked
       keeps the delay it was booked with
   * - playback and spy settings
     - crossing ``B``
   * - rate meters (``RATE_CONFIG``)
     - threshold from the ET of crossing ``B``, gate length judged at boundary
       ``B`` with the new value
   * - ``BUNCH.apply``, ``BUNCH.install``
     - ``y[B]``
   * - input mode (``INPUT_MODE``)
     - crossing ``B``: the partner's result word and decision, the sums, the
       frames, the rate meters and the event header of ``B``
   * - seed threshold (``SEED_THRESHOLD``)
     - objects of crossing ``B``
   * - transmit modes, ``TX_FIXED``
     - the header cycle of frame ``B``, ``T0(B) + 105``
   * - receive modes (``RX_MODE``)
     - words arriving at the lane port in cycle ``T0(B)`` or later

Values already in the histories keep the settings they were computed with. So
around a commit a few crossings mix old and new settings, and the reference model
reproduces them exactly:

* ``y[B-2]`` and ``y[B-1]`` use the new coefficients on samples ``d[B-4]`` to
  ``d[B-1]`` taken with the old pedestal, and ``d[B]`` onward with the new.
  They keep the sets of the old set map (see Coefficient sets).
* ``peak[B-1]`` applies the new threshold to ``y[B-1]`` and compares it with
  ``y[B-2]`` and ``y[B]``.
* The decision of ``B`` uses ``peak[B]`` and ``sat`` flags computed partly under
  the old settings, and the veto counters carry over.
* ``satpulse`` and starts near ``B`` use the saturation code in force when each
  sample was evaluated.
* After a commit of the input mode, the estimate of ``B`` uses ``y'[B-1]`` and
  the partner's veto counter carries over (see Oversampled input mode, Mode
  commits and Partner identification).

Two commits are at least one orbit apart because the request waits for the
boundary. A commit that changes the orbit length makes every locked lane see its
next marker at the old spacing, so lanes fed with the old orbit length report a
lane error and relock.

Readout
-------

Pipeline memory
~~~~~~~~~~~~~~~

The pipeline memory keeps the sample word and the result word of every channel
for the last 128 crossings, addressed by the free-running index of the
crossing. The sample word of crossing ``n`` is written at ``T0(n) + c + 24`` and
the result word at ``T0(n) + c + 79``.

Accepts
~~~~~~~

An accept (``l1a_strobe`` or an internal test-pulse accept) refers to the
crossing ``a`` in which it arrives. It is stamped with its event number, ECR
count, crossing number, index and the active readout settings: window ``W``
(1 to 7), pre-samples ``P`` (0 to ``W-1``), readout latency ``L`` (16 to 80
crossings), zero suppression on or off and compression on or off. These are the values in force after the
clamping rules of READOUT_CONFIG, and they are the values the event header
carries. The central crossing is the crossing of index ``index(a) - L``. The samples read are those of crossings
``central - P`` to ``central - P + W - 1`` and the result word is that of the
central crossing.

Event numbers count accepts from 0 after reset and after every ECR. Every ECR
clears the count and increments the ECR count (8 bits, wrapping). When an ECR
and an accept arrive in the same cycle the ECR acts first, so the accept gets
event number 0 of the new ECR count. When an external and an internal accept
arrive in the same cycle, the external one is numbered first. Two accepts in
one crossing are two events. A BCR in the cycle of an accept does not change the
crossing of that accept.

Queue, overflow and order
~~~~~~~~~~~~~~~~~~~~~~~~~

Accepts wait in an accept queue of 16 entries. Accepts that find no room are
kept as overflow runs in a run FIFO of 64 entries, in order with the queue. A
run stands for consecutive accepts that share one ECR count, test-pulse flag
and set of stamped readout settings. It holds the event number and ECR count of
its first accept, a count of 1 to 65535, the test-pulse flag, the stamped
settings and the accept-lost flag. The accepts of a run carry the numbers from
the first number on, one each. Only the first accept of a run can have event
number 0, so the numbers of a run never wrap.

Each accept is handled in the order of arrival, by the first rule that applies:

1. It enters the queue when the queue has a free entry and the run FIFO has a
   free entry (so that a later overflow can still follow it in order).
2. It is counted in the newest run when that run is the newest item in accept
   order, no accept has been lost since the run's last accept, the accept has
   the run's ECR count, test-pulse flag and stamped settings, its event number
   is not 0 and equals the run's first number plus the run's count, and the
   count is below 65535.
3. It starts a new run when the run FIFO has a free entry.
4. Otherwise the accept is lost. STICKY bit 3 is set, LOST_COUNT counts it,
   and the next accept that enters the queue or starts a run carries the
   accept-lost flag in its event. Event numbers of lost accepts are not reused.

The accept-lost flag of an event comes from a pending bit of the readout, set by
a lost accept and cleared by the next accept that enters the queue or starts a
run. It is separate from STICKY bit 3, so clearing the sticky flag does not
clear it. The first accept after every ECR has number 0, so by step 2 an accept
never joins a run of an older ECR, even when 256 ECRs have brought the ECR count
back to the run's value.

Every queued accept and every counted run accept leaves as exactly one event, in
accept order. A run accept leaves as an empty event with the overflow flag, its
own event number and ECR count, the run's test-pulse flag and stamped settings,
and crossing fields zero. The accept-lost flag of a run is carried by the event
of its first accept only.

Overflow limit
^^^^^^^^^^^^^^

The run FIFO is the one limit on overflow. While the queue is full, a new run
opens at the first overflow accept after a queued accept, at every change of
ECR count, test-pulse flag or stamped settings between one overflow accept and
the next, at the first accept after every ECR (number 0), and after every 65535
accepts of one run. An accept can be lost only
when 64 runs are waiting and it cannot be counted in the newest run. As long as
fewer than 64 runs are waiting, no accept is lost, whatever the mix of
physics and test-pulse accepts, ECRs and commits.

For example, with the output stalled and the queue full, 20 test-pulse accepts
each between physics accepts open 41 runs and lose nothing. A stall that sees
63 ECRs while accepts keep arriving fills the run FIFO with 64 runs. The first
accept after the 64th ECR is then lost, and so are the accepts after it until a
run has left the FIFO.

Queue entries, runs and descriptor slots
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The copy engine takes the waiting items in accept order. A queued accept is
taken once the derandomizer has room for its whole event and one of the 16
descriptor slots is free. A run is taken once a descriptor slot is free, and
leaves as its events one after the other. The queue entry or run entry is freed
when the item is taken. The output stage then takes the items from the
descriptor slots in order, one at a time, and the slot is freed when the output
stage takes its item, before the item's first header beat. The output stage
holds that item until the trailer beat of its last event.

The number of cycles between room appearing and the take is not fixed by this
document, so when the stream moves, which accept of a burst is the first to
overflow is free within these rules. When ``m_axis_tready`` is held low from an
idle readout and every accept comes after the copy engine has taken the one
before, the output stage takes the first accept, the descriptor slots take
the next 16 as long as the derandomizer has room for them, and the queue takes
the next 16. The accept after them overflows. For example, with window 5 and no
zero suppression (93 beats an event in the small build), accepts 30 cycles
apart or more make the 34th accept the first to overflow on both builds.
Accepts closer together can fill the queue before the copy engine takes them,
so an earlier accept overflows (the 21st to 24th at 6 cycles apart) and none is
lost.

Reset
^^^^^

A reset empties the queue, the run FIFO, the descriptor slots and the
derandomizer, and the accepts that they held leave no event. An event cut short
by the reset is never completed: ``m_axis_tvalid`` falls without a TLAST beat, so
the sink must drop a partial packet when the block is reset.

Copy and data loss
~~~~~~~~~~~~~~~~~~

When the copy engine takes a queued accept, it first checks that every
row of the window has been written since reset and will not be overwritten
before the copy ends. In terms of the index, the window is lost when any row
precedes the first crossing written after reset, or when its oldest row is more
than 125 crossings (126 in the small build) older than the crossing in which the
copy is decided, or when the accept has waited more than 1024 crossings. A lost
window is sent as an empty event with the data-lost flag and the sticky data-lost flag is set. At the target load and with
``L`` from 16 to 80 no data is lost.

Event format
~~~~~~~~~~~~

An event is a two-beat header, the channel records, and a trailer beat, with
``m_axis_tlast`` on the trailer. Records hold 16-bit halfwords packed four to a
beat, the first halfword in bits 63:48. The last record beat is padded with zero
halfwords.

.. list-table:: Header beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - 0xEB
   * - 55:48
     - format version, 0x04
   * - 47:40
     - ECR count
   * - 39:16
     - event number
   * - 15:12
     - zero
   * - 11:0
     - crossing number of the accept (zero for an overflow event)

.. list-table:: Header beat 1
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - number of channels (60 or 240)
   * - 55:53
     - window ``W``
   * - 52:50
     - pre-samples ``P``
   * - 49
     - zero suppression on
   * - 48
     - compression on
   * - 47:40
     - readout latency ``L``
   * - 39:32
     - event flags
   * - 31
     - zero
   * - 30
     - the central crossing is oversampled (zero for an empty event)
   * - 29:28
     - coefficient set of the central crossing (zero for an empty event)
   * - 27:16
     - index of the central crossing (zero for an empty event)
   * - 15:0
     - zero

.. list-table:: Event flags
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - overflow: the accept was counted in an overflow run
   * - 1
     - data lost: the window was not intact
   * - 2
     - accept lost: at least one accept was lost since the previous event
   * - 3
     - test-pulse event
   * - 4
     - zero suppression applied (events with records only)
   * - 5
     - empty event (no records)

The set of the central crossing is kept beside the pipeline memory, written
with the sample words of that crossing, so it is as intact as the rows of the
window, and the mode is kept with it. Format version 0x01 had zero in bits
29:28, version 0x02 had zero in bit 30, and version 0x03 had zero in header
bit 48 and trailer bits 23:16 and never compressed its records.

The records follow in global channel order. A record is the ``W`` sample words of
crossings ``central - P`` onward, oldest first, then the result word of the
central crossing. With zero suppression on, only records that pass are sent and
each starts with a halfword holding the channel number. A channel passes when its
result word has ``id`` set or any of its ``W`` sample words has the
above-threshold bit set.

.. list-table:: Trailer
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - 0xE0
   * - 55:48
     - event flags
   * - 47:24
     - event number
   * - 23:16
     - number of records (compressed events, zero otherwise)
   * - 15:0
     - beat count of the whole event, header and trailer included

An empty event (overflow or data lost) is header, header and trailer, 3 beats.
Its header beat 1 carries ``W``, ``P``, ``L`` and zero suppression as stamped.
A zero-suppressed event in which no channel passes is also 3 beats, but it is
not empty: it carries flag 4 and not flag 5, and its header beat 1 carries the
central index.

Compressed events
~~~~~~~~~~~~~~~~~

Compression is a readout setting (``READOUT_CONFIG`` bit 17, off after reset).
Like the other readout settings it is a shadow value that takes effect at the
orbit boundary, it is stamped on every accept together with ``W``, ``P``, ``L``
and zero suppression, and it is part of the stamped settings that an overflow
run shares. A commit therefore never changes the form of an event that was
already accepted. Header bit 48 carries the stamped value on every event,
empty ones included.

A compressed event has the same header and trailer beats as an uncompressed
one, and the same records are chosen, with the same zero-suppression rule. Only
the record beats differ. Each record is coded on its own into a bit string,
and the strings of the event's records follow the header as one bit stream in
global channel order, most significant bit first from bit 63 of the first
record beat, with no alignment between records. The last record beat is padded
with zero bits. Trailer bits 23:16 give the number of records, because with
zero suppression on the padding could otherwise be read as the start of
another record. An event without records (empty, or zero-suppressed with no
channel passing) is 3 beats in both forms, with a record count of zero.

Record code
^^^^^^^^^^^

Call the raw codes (bits 13:0) of the ``W`` sample words of a record ``x[0]``
to ``x[W-1]``, oldest first. The fields of a record, in the order sent and each
most significant bit first, are:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - channel
     - 8
     - global channel number, present only with zero suppression on
   * - option
     - 4
     - 0 to 13: Rice code with parameter ``k`` equal to the option. 15: verbatim. 14 is never sent.
   * - verbatim body
     - ``16(W+1)``
     - option 15 only: the ``W`` sample words, oldest first, then the result word
   * - flag bit
     - 1
     - Rice options: set when any sample word has bit 15 (above threshold) or bit 14 (mask) set
   * - flag bits
     - ``2W``
     - Rice options with the flag bit set: bits 15:14 of every sample word, oldest first
   * - first sample
     - 14
     - Rice options: ``x[0]``
   * - differences
     - variable
     - Rice options: one code for each ``i`` from 1 to ``W-1``
   * - result bit
     - 1
     - Rice options: set when the result word is not zero
   * - result word
     - 16
     - Rice options with the result bit set: the result word

The difference ``d = x[i] - x[i-1]`` (-16383 to 16383) is mapped to ``m = 2d``
when ``d >= 0`` and to ``m = -2d - 1`` otherwise (0 to 32766). Its code with
parameter ``k`` is ``q = m >> k`` zero bits, a one bit, then the ``k`` low bits
of ``m`` (none when ``k`` is 0).

The length of a record with option ``k`` (0 to 13) is

``8z + 4 + 1 + 2Wf + 14 + sum over i of (q[i] + 1 + k) + 1 + 16r``

and with option 15 it is ``8z + 4 + 16(W+1)``, where ``z`` is 1 with zero
suppression on, ``f`` the flag bit and ``r`` the result bit. The block sends
every record with the option that gives the shortest length, and with the
lowest option number when several give it. A compressed record is therefore
at most 4 bits longer than its uncompressed form, 140 bits at the most (``W``
of 7 with zero suppression on), and with zero suppression on at least 4 bits
shorter, because the channel number takes 8 bits instead of 16. With ``W`` of
1 there are no differences, so every Rice option has the same length and option
0 is sent, unless the verbatim form is shorter, which happens when both the
flag bit and the result bit are set.

As an example take ``W`` = 5 with zero suppression on, channel 37, sample
words 40, 42, 41, 41 and 45 with bits 15:14 clear, and a result word of zero.
The differences 2, -1, 0 and 4 map to 4, 1, 0 and 8. Options 0 to 3 give 45,
42, 43 and 45 bits, the larger options more, and verbatim 108, so option 1 is
sent in 42 bits:

.. code-block:: text

   00100101  0001  0  00000000101000  0010 11 10 000010  0
   channel   k=1   f  x[0] = 40       m = 4, 1, 0, 8      r

As the only record of its event it fills the top of its record beat, which
reads 0x25100505C1000000.

A reader decodes the records one by one from the header's ``W`` and
zero-suppression bit, and stops after the number of records in the trailer.

Compressed event time
^^^^^^^^^^^^^^^^^^^^^

The output stage makes one record per cycle in both forms, so an event takes
the larger of one cycle per record and one cycle per beat at the rate the port
accepts, plus a few cycles of pipeline per event. The window rows are read
from the derandomizer at ``W + 1`` cycles per slice, which sets the time of a
zero-suppressed event with few records, and a copy of a later accept into
the derandomizer shares its port with those reads. With ``m_axis_tready``
high throughout and no accept being copied meanwhile, a compressed event with
records takes at most 80 cycles more than the largest of its records, its
beats and ``NUM_SLICES * (W + 1)``, counted from the cycle in which its first
header beat is offered to the cycle of its trailer transfer. Compression shortens the beats
but never the cycles per record, so it gains no time below ``W`` = 3. For
example an event of 240 records with ``W`` = 1 takes about 250 cycles in
either form. No throughput target is set for compressed events, and the
readout throughput target applies to both forms at ``W`` = 5.

Stream and busy
~~~~~~~~~~~~~~~

The stream follows AXI4-Stream: once ``m_axis_tvalid`` is high, data, last and
valid hold until ``m_axis_tready`` is high. ``busy`` is high when any holds:

* reset, or fewer than 128 crossings counted since reset (see below),
* the derandomizer holds or has reserved at least ``BUSY_CONFIG.level`` beats,
* the accept queue holds at least ``BUSY_CONFIG.queue`` entries,
* the run FIFO holds at least one run.

The crossing of index ``n`` counts once the result word of its channel 14 has
been written into the pipeline memory, in cycle ``T0(n) + 93``. Every crossing
since reset counts, crossing 0 included, except the one that the first BCR
after reset cuts short, because that crossing never reaches phase 14. A first
BCR in phase 14 cuts nothing short. When no other condition holds, ``busy``
falls in cycle ``T0(n) + 95`` of the 128th counted crossing ``n``, exactly, and
is high in every cycle before it from the first cycle after reset on. When no
crossing of index 0 to 127 was cut short, that is the crossing of index 127.
When the first BCR cut one of them short, it is the crossing of index 128.

For example, take a reset whose first cycle after reset is cycle 1000, so that
``T0(n) = 1000 + 15n`` until the first BCR. With no BCR, or with the first BCR
in phase 14 of any crossing, the 128th counted crossing has index 127 and
``T0(127) = 2905``, so ``busy`` is high up to cycle 2999 and low from cycle
3000. With the first BCR in phase 6 of the crossing of index 20 (cycle 1306),
that crossing lasts 7 cycles and does not count, and index 21, now crossing
number 0, starts in cycle 1307. The 128th counted crossing then has index 128,
with ``T0(128) = 1307 + 15 * 107 = 2912``, so ``busy`` is high up to cycle 3006
and low from cycle 3007.

The derandomizer fill is counted in its own words, 8 beats a word in the small
build and 16 in the large, not in beats still to leave the port. When the copy
engine takes an accept with records it reserves ``W + 1`` words for every group
of two slices (four in the large build), whether or not zero suppression later
drops records. Empty events reserve nothing. The output stage frees the
``W + 1`` words of a group when it has loaded them into one of its two record
buffers, so the group being sent and the next one can be out of the count while
their beats still wait for the port. For example, an event with window 5 in the
small build counts 96 beats when taken, 48 once its first group is loaded and
0 once its second is, while most of its 93 beats are still to be sent.

``busy`` follows a change of the other three conditions within 8 cycles. A
committed BUSY_CONFIG applies from ``T0(B)`` of the commit crossing ``B``.

``busy`` is advisory. Accepts that arrive while it is high are handled like any
other.

Test pulses
-----------

A request (``tp_request`` or ``COMMAND.tp``) arms the sequencer, which then waits
for phase 0 of crossing ``X = TP_CONFIG.crossing``. There it asserts ``tp_fire``
for one cycle and marks that crossing as a test-pulse crossing. A
``tp_request`` strobe in cycle ``T0(X) - 1`` or earlier, or a ``COMMAND.tp``
write whose handshake completes in ``T0(X) - 2`` or earlier, fires at
``T0(X)``. ``TP_CONFIG.delay`` crossings later, at phase 0, the sequencer
inserts an internal accept flagged as a test-pulse event. It fires
``TP_REPEAT.count`` times (0 counts as 1), ``TP_REPEAT.spacing`` orbit starts
apart (0 counts as 1), counting the orbit starts that a BCR forces. The count
is taken when a request arms the sequencer, and each pulse sets the wait to
the next one from the spacing in force at its own crossing. A pulse whose
orbit is cut short before crossing ``X`` fires at crossing ``X`` of the next
orbit that reaches it. A request while the sequence runs is ignored.

Spy, playback and rate meters
-----------------------------

The spy memory of each slice records, in a ring of 32 crossings, either the sample
words (offset 24) or the result words (offset 79) of its 15 channels, chosen by
``SPY_CONFIG.source``. Recording starts with the first crossing whose words of
the recorded source (sample words at offset 24, result words at offset 79) all
come after the reset or the arm. After a commit at crossing ``B`` that changes
the source, it starts with crossing ``B``. A trigger (``COMMAND.spy``, an accept when
``SPY_CONFIG.on_accept`` is set, ``tp_fire`` when ``SPY_CONFIG.on_test_pulse`` is
set) marks the crossing that the recording shows when the trigger reaches it
(for example ``tp_fire`` at ``T0(x)`` marks crossing ``x - 2`` of the samples or
``x - 6`` of the results). The trigger crossing and ``SPY_CONFIG.post`` more
crossings are recorded, then the ring freezes. Triggers are ignored while the
post count runs or while frozen. ``COMMAND.spy_arm`` empties the ring and
restarts recording, and an arm and a trigger in one write act in that order:
the trigger then marks the first crossing recorded after the arm. A commit that
changes the source acts as an arm. After reset the spy records
sample words with a post count of 16.

Software reads the ring through ``SPY_ADDR`` and ``SPY_DATA``. The address holds
the crossing in bits 8:4 and the channel in bits 3:0. Crossing ``k`` is the
``k``-th oldest recorded crossing, so 31 is the newest and the trigger crossing
is at ``31 - post``. Every ``SPY_DATA`` read increments the address (channel 14
or 15 goes to channel 0 of the next crossing, crossing 31 wraps to 0). A read
returns 0 while the ring is not frozen, for channel 15, and for a position that
holds no crossing recorded since the last arm.

The playback memory of each slice holds up to 32 crossings of 15 sample words,
loaded through ``PLAYBACK_ADDR`` (same layout as ``SPY_ADDR``) and
``PLAYBACK_DATA``, whose every write stores bits 15:0 and increments the address
in the same way. When ``PLAYBACK_CONFIG.enable`` is committed, the aligned word of
crossing ``n`` of channel ``c`` becomes playback word ``(n mod length, c)``, where
``n`` is the crossing number and ``length`` is ``PLAYBACK_CONFIG.length`` plus 1
(1 to 32). Bits 13:0 are the raw code and bit 14 the mask. Crossing ``n`` reads
the words of channels ``4k`` to ``4k+3`` together, in cycle
``T0(n) + 4k + 20``. A ``PLAYBACK_DATA`` write whose handshake completes in
cycle ``h`` is used by every read in cycle ``h + 3`` or later and by none
before. Configuration writes must be at least three cycles apart, which the
register file guarantees.

The rate meter of each channel counts crossings whose tower ET is at or above
``RATE_CONFIG.threshold``, with a 16-bit saturating counter, over a gate of
``RATE_CONFIG.gate`` orbits (0 acts as 1). A crossing counts in the gate of its
own orbit. At the end of every gate the counts are copied to the readable bank
and the counters restart. The first gate starts at reset, and crossings whose
input arrived before reset ended are not counted. Every later crossing counts,
those before the first BCR included. Their tower ET is 0, so they are counted
only at threshold 0.
The meters of partner channels do not count oversampled crossings.

Register map
------------

Addresses are byte addresses. Unlisted addresses answer SLVERR, as do writes to
read-only registers and reads of write-only ones, and they change no state.
Byte strobes are honoured on every writable register. RW1C bits are cleared by
writing 1. *Shadow* registers take effect at the next commit, *live* ones at
once.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields (default)
   * - 0x0000
     - ID
     - RO
     - 31:16 0xEB50, 15:8 ``NUM_SLICES``, 7:4 major version (1), 3:0 minor
       version (5)
   * - 0x0004
     - COMMIT
     - W, R
     - write 0 request; read 0 pending, 1 holdoff, 2 pattern copy running
   * - 0x0008
     - STATUS
     - RO
     - 0 synchronized, 1 busy, 2 every lane locked (0 while a lane is in a
       check mode)
   * - 0x000C
     - STICKY
     - RW1C
     - 0 BCR phase error, 1 BCR crossing error, 2 accept overflow, 3 accept
       lost, 4 data lost, 7 learning discard; 5 any lane error and 6 any
       channel error are read-only summaries
   * - 0x0010
     - IRQ_ENABLE
     - RW live
     - one enable per STICKY bit (0)
   * - 0x0014
     - COMMAND
     - WO
     - 0 tp, 1 spy, 2 spy_arm, 3 clear every channel and lane flag, 4 clear
       counters, 5 inject (see Link test patterns)
   * - 0x0018
     - ORBIT_COUNT
     - RO
     - 23:0
   * - 0x001C
     - EVENT_NUMBER
     - RO
     - 31:24 ECR count, 23:0 next event number
   * - 0x0020
     - OVERFLOW_COUNT
     - RO
     - accepts that started or joined an overflow run, counted as they arrive
   * - 0x0024
     - DATA_LOST_COUNT
     - RO
     - events sent with the data-lost flag
   * - 0x0028
     - EVENT_COUNT
     - RO
     - events sent
   * - 0x002C
     - LOST_COUNT
     - RO
     - accepts lost, counted as they arrive (these four counters,
       INSTALL_COUNT and DISCARD_COUNT wrap at 2^32 and are cleared by COMMAND
       bit 4)
   * - 0x0040
     - ORBIT_LENGTH
     - RW shadow
     - 11:0 length minus 1 (3563), values below 31 act as 31
   * - 0x0044
     - VETO
     - RW shadow
     - 3:0 (2)
   * - 0x0048
     - SAT_CODE
     - RW shadow
     - 13:0 (16383)
   * - 0x004C
     - DECISION_TABLE
     - RW shadow
     - 31:0 (0xCCF0F0F0)
   * - 0x0050
     - READOUT_CONFIG
     - RW shadow
     - 2:0 window (5), 6:4 pre (2), 14:8 latency (40), 16 zero suppression (0),
       17 compression (0)
   * - 0x0054
     - BUSY_CONFIG
     - RW shadow
     - 15:0 level in beats (three quarters of capacity), 20:16 queue (12)
   * - 0x0058
     - TP_CONFIG
     - RW shadow
     - 11:0 crossing (0), 23:16 delay (0)
   * - 0x005C
     - TP_REPEAT
     - RW shadow
     - 15:0 count (0), 31:16 spacing in orbit starts (0)
   * - 0x0060
     - RATE_CONFIG
     - RW shadow
     - 9:0 threshold (1), 31:16 gate in orbits (1)
   * - 0x0064
     - SPY_CONFIG
     - RW shadow
     - 0 source (0 sample), 1 on_accept, 2 on_test_pulse, 15:8 post (16)
   * - 0x0068
     - PLAYBACK_CONFIG
     - RW shadow
     - 0 enable, 12:8 length minus 1 (0)
   * - 0x0070
     - LEARN_CONFIG
     - RW live
     - 0 enable (0), 11:8 ``k`` (0), values above 12 act as 12
   * - 0x0074
     - LEARN_STATUS
     - RO
     - 0 a gate is collecting, 1 an install orbit runs, 2 settled (positions
       settled at the last boundary), 15:8 channel ``g`` of the collecting
       gate, 27:16 orbit within that gate (0 for the first); 15:8 and 27:16
       read 0 while no gate collects
   * - 0x0078
     - INSTALL_COUNT
     - RO
     - installs finished
   * - 0x007C
     - DISCARD_COUNT
     - RO
     - gates discarded
   * - 0x0080
     - TABLE_ADDR
     - RW live
     - 11:0 crossing number ``x`` (0), 23:16 channel ``g`` (0), 31 increment (0)
   * - 0x0084
     - TABLE_DATA
     - RW
     - 12:0 correction of entry ``(g, x)``, read sign-extended to 31:0
   * - 0x0088
     - SET_LIMITS
     - RW shadow
     - 7:0 ``L1`` (0), 15:8 ``L2`` (0), 23:16 ``L3`` (0)
   * - 0x008C
     - INPUT_MODE
     - RW shadow
     - 0 oversampled (0), lanes work in pairs and partner channels send time
       words (see Oversampled input mode)
   * - 0x0090
     - SEED_THRESHOLD
     - RW shadow
     - 11:0 seed threshold ``T`` (0), see Trigger objects
   * - 0x0094
     - TX_MODE_LOW
     - RW shadow
     - bits ``2l+1:2l`` transmit mode of output lane ``l`` = 0 to 15 (0
       frames), see Link test patterns
   * - 0x0098
     - TX_MODE_HIGH
     - RW shadow
     - bits ``2(l-16)+1:2(l-16)`` transmit mode of output lane ``l`` = 16 to
       19 (0)
   * - 0x009C
     - TX_FIXED
     - RW shadow
     - 15:0 fixed word (0)
   * - 0x00C0
     - RX_MODE
     - RW shadow
     - bits ``2s+1:2s`` receive mode of input lane ``s`` (0 normal)
   * - 0x00C4
     - INJECT_MASK
     - RW live
     - bit ``l`` selects output lane ``l`` for ``COMMAND.inject`` (0)
   * - 0x00C8
     - TX_STATUS
     - RO
     - bit ``l`` an injection is pending on output lane ``l``
   * - 0x00CC
     - RX_STATUS
     - RO
     - bit ``s`` the checker of input lane ``s`` is locked
   * - 0x00A0 + 4w
     - LEARN_MASK
     - RW live
     - bit ``b`` selects channel ``32w + b`` for learning (0), ``w`` = 0 to 7;
       bits of channels that the build does not have read 0
   * - 0x1000 to 0x11FC
     - BUNCH_PATTERN
     - RW shadow
     - word ``w`` bit ``b`` marks crossing ``32w + b`` empty; reads return the
       shadow bank
   * - 0x3000 + 4g
     - RATE
     - RO
     - 15:0 count of channel ``g`` in the last gate
   * - 0x8000 + 0x400*s + 0x40*c + 0x10*k + 4*w
     - SET_COEF
     - RW shadow
     - coefficients of set ``k`` (1 to 3) of channel ``c`` of slice ``s``,
       see Coefficient-set blocks

READOUT_CONFIG values act as follows: a window of 0 acts as 1, pre-samples
above ``W - 1`` act as ``W - 1``, and a latency outside 16 to 80 acts as the
nearest limit. The register reads back what was written.

Channel and lane blocks
~~~~~~~~~~~~~~~~~~~~~~~

Channel ``c`` of slice ``s`` has a block of 16 words at
``0x4000 + 0x400*s + 0x40*c``. Slot ``c = 15`` of each slice is its lane
block. Addresses of slices that the build does not have answer SLVERR.

.. list-table:: Channel block
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Fields (default)
   * - 0
     - ALIGN
     - RW shadow
     - 3:0 coarse delay (0), 8 software mask (0)
   * - 1
     - PED_CONFIG
     - RW shadow
     - 2:0 shift ``k`` (0), 15:8 band (0), 16 enable (0)
   * - 2
     - PED_LOAD
     - RW shadow
     - 13:0 pedestal to load (0); a write arms a load at the next commit
   * - 3
     - PED_VALUE
     - RO
     - 13:0 current ``p``
   * - 4
     - PED_AVERAGE
     - RO
     - 21:0 current ``a``
   * - 5
     - COEF01
     - RW shadow
     - 9:0 ``a0`` (0), 25:16 ``a1`` (0)
   * - 6
     - COEF23
     - RW shadow
     - 9:0 ``a2`` (1), 25:16 ``a3`` (0)
   * - 7
     - COEF4
     - RW shadow
     - 9:0 ``a4`` (0), 19:16 drop (0)
   * - 8
     - PEAK_THR
     - RW shadow
     - 15:0 (0)
   * - 9
     - SAT_THR
     - RW shadow
     - 13:0 low (0), 29:16 high (0)
   * - 10
     - RANGE_THR
     - RW shadow
     - 15:0 mid (0), 31:16 high (0)
   * - 11
     - CAL
     - RW shadow
     - 15:0 offset (0), 27:16 slope (256)
   * - 12
     - NOISE_CUT
     - RW shadow
     - 9:0 (0)
   * - 13
     - ZS_THR
     - RW shadow
     - 13:0 (0)
   * - 14
     - BUNCH
     - RW shadow
     - 0 apply (0); 1 install, write 1 to arm, reads 1 while armed (0);
       8 installed (RO)
   * - 15
     - CH_STATUS
     - RW1C live
     - 0 sticky error (RW1C), 1 software mask active (RO)

.. list-table:: Lane block
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Fields
   * - 0
     - LANE_STATUS
     - RO
     - 1:0 state (0 unlocked, 1 check, 2 locked), 7:4 skew
   * - 1
     - LANE_ERRORS
     - RO
     - 15:0 parity errors, 31:16 marker errors (both saturating, cleared by
       COMMAND bit 4)
   * - 2
     - LANE_STICKY
     - RW1C live
     - 0 lane error
   * - 8
     - LINK_ERRORS
     - RO
     - 31:0 bit errors found by the lane checker while locked (saturating)
   * - 9
     - LINK_STATUS
     - RO
     - 15:0 lock losses (saturating), 17:16 checker state (0 off, 1
       searching, 2 locked)
   * - 4
     - SPY_ADDR
     - RW live
     - 8:0 word address, crossing ``* 16 + c``, incremented by every SPY_DATA read
   * - 5
     - SPY_DATA
     - RO
     - 15:0 spy word
   * - 6
     - PLAYBACK_ADDR
     - RW live
     - 8:0 word address, crossing ``* 16 + c``, incremented by every
       PLAYBACK_DATA write
   * - 7
     - PLAYBACK_DATA
     - WO
     - 15:0 playback word

Coefficient-set blocks
~~~~~~~~~~~~~~~~~~~~~~

Channel ``c`` of slice ``s`` has a block of 16 words at
``0x8000 + 0x400*s + 0x40*c``, with the words of set ``k`` at word ``4k`` to
``4k+2``. Words 0 to 3, word ``4k+3``, channel slot 15 and slices that the build
does not have answer SLVERR.

.. list-table:: Coefficient-set block, set ``k`` = 1 to 3
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Fields (default)
   * - ``4k``
     - SET_COEF01
     - RW shadow
     - 9:0 ``a0`` (0), 25:16 ``a1`` (0)
   * - ``4k+1``
     - SET_COEF23
     - RW shadow
     - 9:0 ``a2`` (1), 25:16 ``a3`` (0)
   * - ``4k+2``
     - SET_COEF4
     - RW shadow
     - 9:0 ``a4`` (0); the drop count stays in ``COEF4`` of the channel block

Meeting requests
----------------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - Case
     - Outcome
   * - ECR and accept in one cycle
     - ECR first, the accept is event 0 of the new ECR count
   * - Two accepts in one crossing
     - two events, numbered in arrival order (an ECR between them applies) and
       each with the crossing of its own cycle
   * - Internal and external accept in one cycle
     - numbered and handled one after the other, external first, each by the
       queue rules
   * - BCR and accept in one cycle
     - the accept belongs to the crossing of that cycle
   * - AXI write during the commit hold-off
     - handshake delayed to the end of the hold-off, then written
   * - Shadow write other than the bunch pattern, or ``COMMIT`` write, in
       phase 14
     - handshake delayed to a later cycle, after the commit if a commit is
       decided in that cycle
   * - AXI write and read of one address in one cycle
     - the order is free: the read returns the old or the new value
   * - Bunch-pattern write during the copy-back or the clear after reset
     - handshake delayed until the copy ends
   * - Bunch-pattern read during the hold-off, the copy-back or the clear after
       reset
     - address taken at once, response delayed until they end, then the shadow
       bank as it is then
   * - Sticky-flag clear in the cycle of a new error
     - the flag stays set
   * - Commit request while a commit is pending
     - one commit
   * - Commit that finds the bunch-pattern copy running
     - waits for the next boundary, pending stays set
   * - ``COMMIT`` write during the bunch-pattern clear after reset
     - handshake completed, pending set, commit at the first boundary after
       the clear has ended
   * - Commit that changes the orbit length
     - the new length applies from the commit orbit on
   * - Counter clear in the cycle of an increment
     - the counter reads 0 afterwards (for the lane checker's counts see Link
       test patterns, Lane checker)
   * - ``COMMAND.inject`` while an injection is pending on a lane
     - one error, on the word that the pending request lands on, when the
       second request lands on the same word; otherwise a second error on
       the first eligible word from ``w + 8`` after the first has been sent
   * - ``COMMAND.inject`` and a mode commit on one lane
     - the error lands on the first eligible word from ``w + 8`` in the mode
       in force for that word, so a request pending at the header cycle of
       frame ``B`` lands on the CRC of frame ``B``, the first fixed word, or
       the word 30 cycles after a PRBS entry; ``TX_STATUS`` shows it pending
       until then
   * - ``INJECT_MASK`` write and ``COMMAND.inject`` close together
     - the request uses the mask held when its handshake completes
   * - AXI4-Lite read while a ``TABLE_DATA`` write waits for its answer
     - read address taken once that write has landed, at the earliest in the
       cycle before its ``BVALID``
   * - ``TABLE_DATA`` write while a ``TABLE_DATA`` read waits for its answer
     - write handshake completed once that read is answered, at the earliest
       in the cycle in which its ``RVALID`` rises
   * - ``TABLE_ADDR`` write that lands while a ``TABLE_DATA`` access waits
     - the access and any increment take effect first, so the written address
       stands as written (a write with only some byte strobes set merges with
       the address as the access left it); the write handshake is delayed by
       up to two cycles after the AR handshake of a ``TABLE_DATA`` read, and a
       ``TABLE_ADDR`` write whose handshake falls in the cycle of that AR
       handshake or earlier comes first, so the read uses and increments the
       written address
   * - ``SPY_ADDR`` write that lands while a ``SPY_DATA`` read waits
     - the order is free: either the read and its increment come first and the
       written address stands, or the write comes first and the read uses the
       written address and increments it
   * - Install write and software write of one table entry in one crossing
     - install first, the software value lands last
   * - Writes to different channels of one table word
     - done one after the other, each keeps its own 13 bits
   * - Installed bit cleared and set at one boundary
     - cleared
   * - ``LEARN_CONFIG`` or ``LEARN_MASK`` write near a boundary ``B``
     - seen at ``B`` when its handshake is in cycle ``T0(B) + 40`` or earlier
   * - Limits commit and set-coefficient commit at one boundary
     - ``y[B-2]`` and ``y[B-1]`` take the new values of their old sets,
       ``y[B]`` on the new sets with the new values
   * - Pattern commit while a limit is nonzero, and a gate or install running
     - positions restart: both discarded, every installed bit cleared
   * - Bunch-pattern access in the last crossing of an orbit
     - from phase 8 of the last crossing the access waits for the boundary,
       so an access never straddles a bank swap
   * - Mode commit while the partner's veto counter runs from its own
       identification
     - the counter carries over, and the partner is not identified where the
       primary is until the counter reaches zero
   * - Mode commit and a finishing install, or an armed install, of a partner
       channel at one boundary
     - installed bit cleared
   * - Mode commit with other settings at one boundary
     - each setting switches at its own crossing of the commit table, the
       mode at crossing ``B``
   * - Masked late sample near a crossing that the primary identifies
     - the partner is neither identified nor timed, the primary's energy and
       identification are unchanged
