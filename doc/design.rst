Eyebright-PPR design
====================

The block is built from identical slices that run in lockstep. A slice serves one
input lane and its 15 channels in time multiplex, one channel per cycle. The
slices hand their per-channel results to three chip-level units: ``eb_sum`` and
``eb_frame`` gather a crossing of results and ship fixed-latency frames, and
``eb_readout`` keeps the last 128 crossings and ships the windows that accepts
ask for. ``eb_timing`` and ``eb_regs`` serve everything else.

This document describes how the units are split and what passes between them.
What is seen at the ports and registers is in ``interface.rst``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - One per
     - Job
   * - ``eb_timing``
     - chip
     - counters, BCR and ECR, commit, bunch-pattern RAM, test pulses, accepts
   * - ``eb_tag_chain``
     - chip
     - shared delay line of the timing tag, one tap per cycle of offset
   * - ``eb_align``
     - slice
     - lane lock, parity, align RAM, coarse delay, masking, lane status
   * - ``eb_ped``
     - slice
     - pedestal subtraction and tracker, sample word
   * - ``eb_fir``
     - slice
     - five-tap filter, drop and clip
   * - ``eb_peak``
     - slice
     - peak finder and identification mask
   * - ``eb_sat``
     - slice
     - saturation identification
   * - ``eb_decide``
     - slice
     - energy range, decision table, final veto
   * - ``eb_cal``
     - slice
     - calibration and result word
   * - ``eb_playback``
     - slice
     - playback memory, replaces aligned words at offset 22 and flags them
       (``pb_played``) at offset 24
   * - ``eb_spy``
     - slice
     - spy memory, records sample or result words
   * - ``eb_subtime``
     - odd slice
     - time estimate of the oversampled mode, history of the late filter
       outputs
   * - ``eb_slice``
     - slice
     - structural wrapper of the ten slice units (eleven in odd slices)
   * - ``eb_sum``
     - chip
     - jet elements and crossing total
   * - ``eb_cluster``
     - chip
     - cluster seeds and objects of the jet elements, active seed threshold
   * - ``eb_frame``
     - chip
     - gather banks, framing, CRC
   * - ``eb_readout``
     - chip
     - pipeline memory, accept queue, copy engine, derandomizer, stream
   * - ``eb_regs``
     - chip
     - AXI4-Lite, global registers, configuration bus, status, rate meters
   * - ``eb_bunch_ped``
     - slice
     - bunch-position correction table, apply and installed bits
   * - ``eb_bunch_learn``
     - chip
     - learning of the correction tables, accumulator, discards
   * - ``eb_reset_tree``
     - chip
     - reset branches of the units, gate of the transfer ports
   * - ``eb_slice_array``
     - chip
     - the slices, pair links, table request register, OR of the slice
       outputs to ``eb_regs`` and ``eb_bunch_learn``
   * - ``eb_top``
     - chip
     - wiring, port gates

Shared pieces are modules of their own: ``eb_ram_1r1w`` and ``eb_ram_1p`` (RAM
wrappers), ``eb_crc16_step``.

Pipeline offsets
----------------

Every slice stream carries one channel per cycle. We name a point in the
pipeline by its offset: the data of crossing ``n``, channel ``c`` is at offset
``K`` in cycle ``T0(n) + c + K``.

.. list-table::
   :header-rows: 1

   * - Offset
     - What is there
   * - 0
     - nominal input word, timing counters
   * - 22
     - aligned word (``raw``, ``mask``), output of ``eb_align``
   * - 24
     - ``d``, sample word, output of ``eb_ped``
   * - 60
     - ``y[n]``, ``m5[n]``, output of ``eb_fir``
   * - 76
     - ``peak[n]``, ``mid[n]``, ``y[n]`` from ``eb_peak``; ``sat[n]``,
       ``sat[n+1]``, ``satpulse[n]`` from ``eb_sat``
   * - 77
     - pair link of the decision (oversampled mode)
   * - 78
     - ``id[n]`` and flags, output of ``eb_decide``
   * - 78
     - ``time_t``, ``time_ok``, output of ``eb_subtime`` (odd slices)
   * - 79
     - result word and tower ET, output of ``eb_cal``
   * - 105
     - frame header of crossing ``n`` (phase 0)

The filter waits two crossings for ``d[n+2]`` (offset 54) and takes 6 cycles.
The peak finder waits for ``y[n+1]`` (offset 75). Calibration runs from offset
60 while the peak finder waits. The last channel of a crossing leaves the slice
at offset 93 and the header leaves at 105.

Timing tag
----------

``eb_timing`` produces the tag of the current cycle (offset 0): phase, crossing
number, index, and the empty, orbit-start, commit, test-pulse, synchronized and
valid bits (``EB_TAG_*`` in ``eb_defs.vh``). ``eb_tag_chain`` delays it by one
cycle per tap. The tap at offset ``K`` shows, in cycle ``T0(n) + c + K``, the tag
of crossing ``n`` with phase ``c``, so every unit reads the channel and crossing
of its data from the tap that matches its input. A unit's ports name their taps
``tag_K``. The chain is reset to zero, so the valid bit marks tags made after
reset.

Configuration bus
-----------------

``eb_regs`` reaches the per-channel banks through one bus to every slice.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``cfg_write``
     - 1
     - write strobe, one cycle
   * - ``cfg_read``
     - 1
     - read strobe, one cycle
   * - ``cfg_addr``
     - 12
     - slice 11:8, channel slot 7:4, word 3:0
   * - ``cfg_wdata``
     - 32
     - write data
   * - ``cfg_wstrb``
     - 4
     - byte enables
   * - ``cfg_rdata``
     - 32
     - read data

Each unit decodes the words it owns (``EB_WORD_*``) and registers its read data
one cycle after ``cfg_read``, zero when not addressed. ``eb_slice`` ORs its units
and registers again, so a slice answers two cycles after ``cfg_read``.
``eb_slice_array`` ORs the slices and registers once more, so ``eb_regs`` sees
read data three cycles after it issues ``cfg_read``. ``eb_regs`` decides SLVERR from the
address map before it uses the bus.

Shadow and active copies of a per-channel setting sit in the unit that uses it.
A unit loads the active copy of channel ``c`` when its input tap shows the commit
bit together with phase ``c``, and its global settings when the tap shows the
commit bit with phase 0. Global shadow values come from ``eb_regs`` as plain
wires, and every unit keeps its own active copy. Shadow writes are held off while
a commit passes through the pipeline, so a shadow never changes while a unit
may still load it.

``eb_timing`` decides the set, the input mode and the test pulse of a crossing
in the cycle before its phase 0, so it loads the set map, the input mode and
the test-pulse settings in the cycle that decides the commit, and the decisions
of that cycle take the shadow values. Its readout settings and orbit length
load with phase 0 like any other global setting.

Chip-level connections
----------------------

``eb_timing`` sends accepts to ``eb_readout`` one per cycle. Each accept carries
the event number, ECR count, crossing number, index, test-pulse flag and the
readout settings active when it arrived (window, pre-samples, latency, zero
suppression and compression, after clamping). An internal and an external accept in one cycle
leave in two cycles, external first, each stamped with the values of the cycle
it arrived in.

Inside ``eb_readout`` the accept queue (``eb_accept_queue``) registers each
accept and, in the next cycle, queues it, counts it in the newest overflow run,
opens a new run or drops it. The queue has 16 entries and the run FIFO 64, both
in flip-flops, and a one-bit order FIFO of 128 entries records whether each
item is a queue entry or a run, so the copy engine takes both kinds in accept
order. Besides the run's key (ECR count, test-pulse flag and stamped settings)
we keep the next event number of the newest run in a register, so the
extension test is one key compare and one 24-bit compare, and no RAM is read to
decide. ``busy`` also rises while any run waits, since the run FIFO is the only
limit on overflow.

Each slice sends its sample word at offset 24 and its result word and tower ET
at offset 79 to the chip-level units. In a given cycle every slice presents the
same channel slot ``c``, so the chip units see global channels ``15s + c`` for
all ``s`` together.

Compressed records
~~~~~~~~~~~~~~~~~~

Compression only changes how ``eb_event_out`` turns records into beats. The
copy engine, the derandomizer, the reservation and ``busy`` work as before, so
the derandomizer always holds uncompressed rows, and an event costs the same
words in both forms. The compress bit rides with the other stamped settings
from ``eb_timing`` through the accept queue, the run FIFO and the descriptor
to the output stage, and is part of the run key.

The record stage picks one record per cycle, as before. For an uncompressed
event it hands the record to the halfword line of ``eb_event_pack``. For a
compressed one it hands it to ``eb_comp_encoder``, which codes it in a fixed
pipeline, and the codes go on to ``eb_comp_pack``. The packer appends them to
a bit buffer and offers whole 64-bit beats to the stream FIFO of
``eb_event_pack``, the same four-entry FIFO that takes the header and trailer
beats. Its beats count in the event's beat count like those of the halfword
line.

.. list-table:: Path of a compressed record
   :header-rows: 1

   * - Step
     - Unit
     - Moves when
   * - record picked from the slice buffer
     - ``eb_event_out`` record stage
     - ``hold`` low
   * - record coded (option chosen, fields placed)
     - ``eb_comp_encoder``, every stage
     - ``hold`` low
   * - code appended to the bit buffer
     - ``eb_comp_pack``
     - ``hold`` low
   * - beat into the stream FIFO
     - ``eb_event_pack``
     - FIFO has room, no header or trailer beat waiting, halfword line empty

``hold`` is a register of the packer, and a code is taken in every cycle in
which it is low. We drive the encoder's ``advance`` and the record stage's
advance from ``!hold`` during a compressed event, so the whole path stops and
starts together and nothing in it needs a ready of its own. The packer's
``beat_ready`` comes from registers only (the FIFO count, the sequencer state
and the fill of the halfword line). There is therefore no combinational path
from ``m_axis_tready`` to the record stage or the encoder enables, which
matters because that enable reaches every pipeline register of the encoder.

The bit buffer is 204 bits, one beat plus the longest code (140 bits). The
hold rule keeps it from overflowing while letting a code in and a beat out in
the same cycle. ``eb_event_pack`` also gives ``code_room``, which says from
its registers that ``beat_ready`` will be high in the next cycle. It is high
when at most two FIFO entries are in use, so one more push still fits, and
the halfword line is empty with no record offered. ``eb_event_out`` passes it on as the packer's
``beat_room`` only in the body state while the body is not done, because in
the other states a header or trailer beat may be offered next. The sequencer
leaves the body state only once the packer is empty, so a header or trailer
beat never waits in front of code bits. The packer then sets

.. code-block:: text

   hold_next = fill_next > (beat_room ? 128 : 64)

In a cycle with ``hold`` low the fill is at most 64 bits, or at most 128 with
a beat sure to leave, so the fill after the beat is at most 64 and the new
code is placed behind it. That is at most 64 + 140 = 204 bits. With the port
always ready, short codes go in one per cycle and long ones are limited by
one beat per cycle, so a compressed body takes about the larger of records
and beats. With hold set above 64 bits alone, a take and a beat met only
when exactly 64 bits waited, and every beat cost a record cycle. The
checker asserts that ``beat_ready`` is high whenever ``hold`` is low with
more than 64 bits waiting, and the formal harness assumes the promise of
``beat_room`` and proves the buffer bound.

A body is done when the record stage has finished every slice and holds no
record, the encoder reports ``out_busy`` low and the packer is empty. For a
compressed event the sequencer raises the packer's ``flush`` in the body state
once the record stage and the encoder are both empty, and the packer then
sends its last partial beat padded with zeros. Only after that beat has left the packer does the trailer go out.
With no records (an empty event, or zero suppression with no channel passing)
the packer is empty from the start, and the event is 3 beats as before.

The trailer of a compressed event carries the number of records in bits 23:16.
A counter in ``eb_event_out`` clears when the descriptor is taken and counts
every record that the record stage picks, so it includes exactly the records
that zero suppression lets through. Uncompressed events send zero there. For
example, an event with ``W`` = 5, zero suppression on and 12 passing channels
sends 12 in the trailer in the compressed form, and 0 in the uncompressed one,
where its 12 records take 21 beats.

Coefficient sets
----------------

The train position, the set and the settled flag are made once, in
``eb_timing``, and ride the timing tag. Only ``eb_fir`` reads the set for the
data, ``eb_readout`` keeps it for the event header, and ``eb_bunch_learn``
reads the settled flag.

.. list-table:: Tag fields of the coefficient sets
   :header-rows: 1

   * - Field
     - Meaning
   * - ``EB_TAG_SET``
     - set of the crossing of the tag (0 to 3)
   * - ``EB_TAG_SETTLED``
     - positions settled at the crossing of the tag
   * - ``EB_TAG_SETS_ON``
     - a limit in force for the crossing of the tag is nonzero
   * - ``EB_TAG_RESTART``
     - positions restart at this boundary: crossing numbers realigned, a new
       orbit length, or a new set map (rule 1 of the correction)

Position and set
~~~~~~~~~~~~~~~~

The empty bit of a crossing 0 comes straight from the pattern RAM output in
phase 0, so ``eb_timing`` does not put an increment and three compares behind
it. At every crossing start it registers the position that the new crossing
will have if it is filled, ``min(255, p + 1)`` of the crossing that ends, and the
set of that position under the limits in force for the new crossing (the
shadow limits when the commit happens at this start, else the active ones).
The tag then shows ``p = 0`` and set 0 when the empty bit is set and the
registered values otherwise, which is one gate behind the empty bit. The
crossing that ends has its own position at that point from the same two
registers and its empty bit, which is then a register. Reset loads position 1
and set 0, the values that follow an empty crossing under zero limits.

The settled flag is a register cleared at a crossing start that is a
disruption (reset, realignment, new orbit length, pattern commit) and set at a
crossing start when the crossing that ends had ``p`` of 0 or 255. A pattern
commit is found by a flag set by every completed write of the pattern port and
cleared by the commit.

Filter
~~~~~~

``eb_fir`` computes ``y[n]`` when ``d[n+2]`` arrives at offset 24, so the set
it needs is that of the tag two crossings older, at tap 54. The unit reads the
set one cycle earlier, at tap 53 with the phase and commit of tap 23, and
registers the coefficients of that set for the coming channel. The tap
registers then take the preselected coefficients, so the multiply has the same
timing as with one set. The shadow and active copies are separate arrays of
four sets, 3,060 bits each per slice with the drop counts. A commit at
``B`` loads the active copy of all four sets of channel ``c`` together, at the
same cycle as before.

A commit needs the shadow values, so in the commit cycle of channel ``c`` the
preselection has already taken the shadow copy, one cycle before the load.
The compares of the four sets for the setup report are made in that same
cycle ahead. Both read the shadow copy a cycle early, which is safe because
the commit hold-off keeps every shadow write away from the commit crossing.

Configuration bus for the set blocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel blocks use all 16 words, so the set blocks come over two more
strobes of the configuration bus, ``cfg_set_write`` and ``cfg_set_read``, with
the same address, data and strobes. For them ``cfg_addr`` holds the slice in
11:8, the channel in 7:4, the set in 3:2 and the word of the set in 1:0
(``EB_SET_WORD_*``). ``eb_regs`` never raises ``cfg_set_*`` and ``cfg_*`` in one
cycle, and only ``eb_fir`` decodes ``cfg_set_*``. Read data return on
``cfg_rdata`` with the usual latency. The words that the register map answers
with SLVERR (set 0, word 3, channel slot 15) are ignored by ``eb_fir`` if they
come over these strobes: a write changes nothing and a read returns zero.

Set ring of the readout
~~~~~~~~~~~~~~~~~~~~~~~

``eb_readout`` keeps 128 two-bit entries in flip-flops, addressed by the low
seven bits of the index, written at offset 24 of channel 0 of every crossing
with the set of ``tag_24``, in the same cycle that the first sample word of
that crossing enters the pipeline memory. The ring sits in ``eb_pipe_mem``
beside the macros and has no reset, like the rows. The copy engine reads the
entry of the central index for an event with records, so the ring is checked
by the same age and never-written rules as the rows, and the output stage puts
it in header beat 1. Overflow and data-lost descriptors carry set 0.

Learning
~~~~~~~~

``eb_bunch_learn`` decides a gate start at its boundary point from the tag of
crossing ``B``. When ``EB_TAG_SETS_ON`` is set and ``EB_TAG_SETTLED`` is clear,
no gate starts there. ``EB_TAG_RESTART`` is the bit that was the crossing
renumber bit and keeps its meaning for the correction, with the set-map restart
added in ``eb_timing``. ``eb_fir`` reports a change of any set as a setup
change of the channel.

Bunch-position correction
-------------------------

Two units carry the correction. ``eb_bunch_ped`` sits in every slice beside the
filter and holds that slice's table, its apply and installed bits and the
memory ports. ``eb_bunch_learn`` sits at chip level and owns the accumulator
and the learning sequence. The filter keeps its six stages, so the frame
timing does not change.

Where the subtract sits
~~~~~~~~~~~~~~~~~~~~~~~

The correction enters the filter as ``-corr * 2^drop`` in the stage-4 pair sum,
next to ``a0`` and ``a1``. An arithmetic shift is a floor division, so
``(T - corr * 2^drop) >>> drop`` equals ``(T >>> drop) - corr`` exactly, and the
stage-6 clip of the corrected total gives ``clip(s - corr)``. The uncorrected
total is added beside it in stage 5, and stage 6 also clamps its shifted value
to 13 bits for learning (``fir_s``). The corrected total needs 29 bits
(``EB_CSUM_W``), because ``corr * 2^15`` alone reaches 2^27.

``eb_fir`` registers ``corr << drop`` from ``corr``, which ``eb_bunch_ped``
presents at offset 56 (the cycle of the second multiply stage). Next to the
mask history, the filter keeps a taint history: a sample is tainted when it is
masked, belongs to a test-pulse crossing (tag bit at offset 24) or came from the
playback memory (``pb_played`` at offset 24). ``fir_t5`` is the OR over the
five inputs of ``y[n]``, like ``fir_m5``.

Table memories
~~~~~~~~~~~~~~

A column ``j`` of ``eb_bunch_ped`` holds channels ``3j`` to ``3j+2`` as the
13-bit slots 12:0, 25:13 and 38:26 of a 39-bit word, in one ``eb_ram_1p`` of
4,096 words, which the wrapper builds from two ``fakeram7_2048x39`` macros
(bank by bit 11 of the crossing number). Each column is one port with its own
sequencer. In each crossing the sequencer reads the word of the coming
crossing for the application (for column ``j`` in the cycle at offset
``52 + 3j`` of channel 0, so that the three corrections are ready at offset 56
of channels ``3j`` to ``3j+2``) and keeps it for the crossing. The unit picks
each channel's correction at offset 54 and registers it twice. Picked a cycle
later, the last channel of a crossing that a BCR cuts short in phase 0 to 2
would get the next crossing's word of column 0.

The port commands are registers, set one cycle ahead. In the other cycles of
the crossing the port serves read-modify-writes one at a time: read, write back
two cycles later, and the next read can follow in the cycle after that write. An
install waiting for the column goes before a software access, so an install
and a software write of one entry that wait together leave the software value.
No read-modify-write reads at phase ``3j + 13``, where its write would fall on
the next application read. Only a BCR that moves the phase can still put a
write there. The write then wins, and the read it displaces is that of the
first crossing after the BCR, whose corrections are zero anyway because the
BCR restarted the crossing numbers.

.. list-table:: Port of column ``j``, by the phase ``p`` that ``tag_52`` shows
   :header-rows: 1

   * - ``p``
     - Port
   * - ``3j``
     - application read of the crossing at ``tag_52``
   * - ``3j + 1``
     - word read, kept for the crossing; first cycle in which a
       read-modify-write can read
   * - ``q``, ``q + 1``, ``q + 2``
     - read-modify-write: read, merge of the 13-bit slot into the word read,
       write; the read at ``q`` is allowed for ``q`` from ``3j + 1`` to
       ``3j + 12`` and ``3j + 14`` (all modulo 15)

Install writes and software accesses are registered as they arrive and wait in
one register each. A column starts an install within a few cycles, well before
the next install write arrives 15 cycles later. A software access is answered
with ``table_ack`` two cycles after its read. The longest wait seen in the unit
test was 9 cycles from ``table_req`` to ``table_ack``, against the 22 that the
register block can allow.

Channel setup changes
~~~~~~~~~~~~~~~~~~~~~

``eb_align``, ``eb_ped`` and ``eb_fir`` each report a commit that changes a
channel's setup with a one-cycle ``setup_changed`` pulse and the channel number
``setup_channel``, in the cycle after the commit of that channel (offsets 21,
23 and 25 of crossing ``B``). ``setup_channel`` is zero in the other cycles.
``eb_bunch_ped`` collects them and acts at its
own boundary point, offset 50 of channel 0 of crossing ``B``, when every
report of that commit is in: it works out the new installed bit of every
channel (clears first, then a finished install or an armed install command)
and reports to the engine whether the collecting or the installing channel had
its setup changed at ``B``. Each channel switches to its new installed and
apply bits at its own phase, so that ``y[B-1]`` still uses the old ones and
``y[B]`` the new.

Learning engine
~~~~~~~~~~~~~~~

The slices present the learning channel's ``fir_s`` and ``fir_t5`` at offset
61 (``learn_s``, ``learn_taint``, ``learn_strobe``) and zero in every other
cycle, so ``eb_slice_array`` ORs them over the slices. ``eb_bunch_learn`` registers the
OR and works at offset 62. It keeps one sum per crossing number (25 bits in a
39-bit word of an ``eb_ram_1p`` of 4,096 words, two ``fakeram7_2048x39``), read
and written once per crossing. Its boundary decision is made at offset 62 of
channel 0, after it has the slices' setup reports and its snapshot of
``LEARN_CONFIG`` and ``LEARN_MASK`` (taken at offset 41). The search for the
next channel runs over the 240 mask bits in registered steps between the
snapshot and the decision.

In an install orbit the engine sends, for each crossing ``x``, one install
write with the rounded mean to every slice (``install_write``,
``install_crossing``, ``install_value``). The slice that holds the installing
channel performs it in the next crossing, after its application read of ``x``.
The engine marks the start of an install orbit with ``install_start``, and the
slice arms a pending install that its next boundary point turns into the
installed bit unless a clear wins.

A slice picks the learning channel by comparing ``learn_valid``,
``learn_slice`` and ``learn_channel`` with the channel at offset 60, in the
cycle in which that channel's filter output is there, and registers its sample
for offset 61. This leaves a problem at the boundary. The first sample of a new
gate in phase 0 to 2 is picked at offsets 60 to 62 of channel 0, before the
decision, and the last sample of the old orbit in phase 14 arrives at the
engine only at offset 61, so a taint in it can still end the gate. The engine
therefore moves the learning channel in two steps. At offset 60 it names the
next channel unless the gate is sure to go on (its channel is below 12, so its
last sample is in, and nothing else ends it). From offset 63 it names the
channel that the decision chose. A new channel in phase 0 to 2 is then picked
by the first step. An old channel that goes on is either kept by the first
step or is in phase 12 or later, which the second step reaches in time. The engine takes a sample only when its phase is
that of the gate as decided, so a sample picked in vain is dropped.

As an example, take a gate of channel 14 in its first of two orbits, with the
mask holding channels 14 and 15. At offset 60 of channel 0 of the boundary the
engine names channel 15, because channel 14's last sample has not arrived. If
that sample is clean, the decision keeps channel 14 from offset 63, in time for
its sample of the new orbit at offset 74. If it is tainted, channel 15's first
sample, picked at offset 60, is already on its way.

.. list-table:: Engine timing for a boundary at crossing ``B`` (cycles after ``T0(B)``)
   :header-rows: 1

   * - Cycle
     - Step
   * - 41
     - snapshot of ``LEARN_CONFIG`` and ``LEARN_MASK`` (``tag_41``)
   * - 47
     - snapshot copied for the decision, next-channel search starts
   * - 50
     - search result and mask bit of the collecting channel ready
   * - 60
     - first step of the learning channel
   * - 62
     - decision (``tag_62``), counted discards and installs
   * - 63
     - learning channel, status and ``learn_discard`` show the decision
   * - 64
     - ``INSTALL_COUNT`` and ``DISCARD_COUNT`` show the decision
   * - 70
     - ``install_start`` and the installing channel
   * - ``15x + 76``
     - accumulator read of crossing ``B + x`` (phase 14 at ``tag_62``)
   * - ``15x + 79``
     - accumulator write of crossing ``B + x``
   * - ``15x + 80``
     - install write of crossing ``B + x``

The snapshot is copied one crossing before the decision, so a boundary one
crossing later (a BCR realignment) can take its own snapshot while this one is
still to be decided. ``install_start`` waits until offset 70 so that the last
install write of the previous install orbit, at offset 65, still goes to the
channel named before. A boundary one crossing after ``B`` passes the slices'
boundary point before offset 70, and it always restarts the crossing numbers,
which discards the install. The engine then sends neither ``install_start``
nor the install writes of that orbit.

Interfaces
~~~~~~~~~~

.. list-table:: Engine to slices (from registers of ``eb_bunch_learn``)
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``learn_valid``, ``learn_slice[3:0]``, ``learn_channel[3:0]``
     - channel of the gate collecting
   * - ``install_start``, ``install_slice[3:0]``, ``install_channel[3:0]``
     - one-cycle pulse at the start of an install orbit; the fields hold the
       installing channel until the next pulse
   * - ``install_write``, ``install_crossing[11:0]``, ``install_value[12:0]``
     - one install write of the installing channel

.. list-table:: Slice to engine (zero when idle, ORed in ``eb_slice_array``)
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``learn_strobe``, ``learn_s[12:0]``, ``learn_taint``
     - offset 61 of the learning channel
   * - ``gate_changed``, ``install_changed``
     - one-cycle pulses, setup of the collecting or installing channel changed
       at the boundary, before offset 58 of channel 0

.. list-table:: Table port from ``eb_regs`` to the slices
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``table_req``
     - one-cycle request, at most one outstanding
   * - ``table_write``, ``table_slice[3:0]``, ``table_channel[3:0]``,
       ``table_crossing[11:0]``, ``table_wdata[12:0]``, ``table_wmask[12:0]``
     - the access, held with the request
   * - ``table_ack``, ``table_rdata[12:0]``
     - one-cycle answer of the addressed slice (read data or write
       acknowledgement), zero elsewhere, ORed and registered in
       ``eb_slice_array``

``eb_slice_array`` registers the table request once on its way to the slices.
The registers of the request and of the answer hang on the branch of
``eb_regs``.

Oversampled input mode
----------------------

In oversampled mode slice ``2p+1`` (the partner) measures the time of the
pulses that slice ``2p`` (the primary) identifies. Its align, pedestal, filter
and correction units run unchanged on the late samples of its lane. A new
unit, ``eb_subtime``, sits in every odd slice beside ``eb_cal``. It takes
``y'[n-1]`` from its own history, ``y'[n]`` from its own filter and ``y[n]``
from the primary over a one-way link between the two slices, and hands
``eb_cal`` a time and a timed flag in the cycle before the result word. The
partner's ``eb_decide`` takes the primary's candidate over the same link. Even
slices have no ``eb_subtime`` and only drive the link.

Mode on the tag
~~~~~~~~~~~~~~~

``eb_timing`` keeps the active copy of ``INPUT_MODE.oversampled`` and puts it on
the tag as ``EB_TAG_OVERSAMPLED`` (bit 39, so ``EB_TAG_W`` becomes 40). Like
the set, the bit of a crossing is fixed when the crossing starts, from the
shadow copy when the commit happens at that start and from the active copy
otherwise. Every unit reads the bit from the tap that matches its data, so the
mode switches crossing by crossing and no unit keeps a mode of its own, except
``eb_bunch_ped``, which remembers the mode of the crossing before to find a
mode commit.

Pair link
~~~~~~~~~

``eb_slice_array`` wires the link outputs of slice ``2p`` to the link inputs of
slice ``2p+1``. The link inputs of even slices are tied to zero and the link outputs
of odd slices are left open. Every link signal leaves a register of the
primary, so the wire between the two slices is the only thing on its path
before the partner's logic.

.. list-table:: Link from the primary (per cycle, one channel)
   :header-rows: 1

   * - Signal
     - Offset
     - From
     - Meaning
   * - ``link_y[15:0]``
     - 60
     - ``eb_fir``
     - ``y[n]``
   * - ``link_corrected``
     - 60
     - ``eb_fir``
     - the correction was applied to ``y[n]``
   * - ``link_satpulse``
     - 76
     - ``eb_sat``
     - ``satpulse[n]``
   * - ``link_cand``
     - 77
     - ``eb_decide``
     - ``cand[n]``
   * - ``link_veto_clear``
     - 77
     - ``eb_decide``
     - the primary's veto counter is zero at ``n``

.. list-table:: Ports of the pair link on ``eb_slice``
   :header-rows: 1

   * - Output of slice ``2p``
     - Input of slice ``2p+1``
     - Width
   * - ``m_link_y``
     - ``s_link_y``
     - 16
   * - ``m_link_corrected``
     - ``s_link_corrected``
     - 1
   * - ``m_link_satpulse``
     - ``s_link_satpulse``
     - 1
   * - ``m_link_cand``
     - ``s_link_cand``
     - 1
   * - ``m_link_veto_clear``
     - ``s_link_veto_clear``
     - 1

The partner's veto stage must decide ``n`` in the same cycle as the primary's,
so the link carries the two bits that the primary's veto stage uses, from
registers, in the cycle in which that stage takes them (offset 77, one cycle
after the inputs of ``eb_decide``). The counter of the channel was last written
a crossing earlier, so the primary can read it a cycle ahead and register its
zero test for the link. The exception is a first BCR after reset in a phase-0
cycle, which leaves a crossing of one cycle, so channel 0 is decided in two
cycles in a row. The early read then falls in the cycle that writes the
counter, so the zero test takes the value being written when the channel
decided in the cycle before is the same one. In an oversampled crossing (``tag_77``) the partner's veto
stage uses ``link_cand & link_veto_clear`` with its own ``mid'`` clear as its
candidate, so ``id'[n]`` is the primary's identification passed through the
partner's own mask and counter, and both veto stages run in the same cycle. Feeding the partner with ``cand`` alone
does not work: after a mode commit the two counters can stay out of step for as
long as the primary has a candidate at least every ``VETO`` crossings, and with
one every second crossing they never meet, so the partner identifies the
crossings between the primary's.

``eb_bunch_ped`` presents ``corr_applied`` (apply and installed bits both set)
at offset 56 with ``corr``, and ``eb_fir`` delays it to offset 60 as
``fir_corrected``. ``eb_fir`` also presents ``fir_set[1:0]``, the set it used
for ``y[n]``, at offset 60. The partner uses these two for its own values and
the link carries the primary's ``fir_corrected``. The primary's set is not
needed, because ``y[n]`` and ``y'[n]`` come from the same tag.

Time estimate
~~~~~~~~~~~~~

``eb_subtime`` keeps a per-channel history of 20 bits (``y'``, its set, its
correction bit and ``satpulse'``), read and written in the channel's
own phase like every other history. The quotient comes from a restoring
division with one stage per bit. Because ``8|N|/D`` is twice the magnitude
``4|N|/D``, we compute ``h = floor(8|N|/D)`` limited to 15 and take
``m = (h + 1) >> 1``, which rounds halves up and stops at 8 (``h = 15`` gives
8). No divide operator is used.

.. list-table:: Ports of ``eb_subtime`` (besides ``clk`` and ``rst_n``)
   :header-rows: 1

   * - Port
     - Direction
     - Offset
     - Meaning
   * - ``tag_60``, ``tag_76``, ``tag_78``
     - in
     - 60, 76, 78
     - timing tags (phase, valid, set, mode)
   * - ``fir_y[15:0]``, ``fir_set[1:0]``, ``fir_corrected``
     - in
     - 60
     - own ``y'[n]``, its set and correction bit
   * - ``link_y[15:0]``, ``link_corrected``
     - in
     - 60
     - the primary's ``y[n]`` and correction bit, from the link
   * - ``sat_pulse``
     - in
     - 76
     - own ``satpulse'[n]``
   * - ``link_satpulse``
     - in
     - 76
     - the primary's ``satpulse[n]``, from the link
   * - ``time_t[4:0]``
     - out
     - 78
     - ``t``, zero unless ``time_ok``
   * - ``time_ok``
     - out
     - 78
     - every timed condition except ``id'[n]``

.. list-table:: ``eb_subtime`` pipeline, crossing ``n`` of channel ``c``
   :header-rows: 1

   * - Offset
     - Step
   * - 61
     - ``fir_y``, ``fir_set``, ``fir_corrected`` and the link's
       ``y`` and correction bit registered, history of ``n-1`` read and that of
       ``n`` written
   * - 62
     - ``N = c - a`` and ``a - c`` (17 bits each) and ``D`` (18 bits) side by
       side, tests of the clip, the set and the correction
   * - 63
     - sign of ``N`` from the borrow of ``c - a``, ``|N|`` picked by it,
       ``D > 0``, remainder set to ``8|N|`` (19 bits)
   * - 64 to 67
     - quotient bits 3 to 0: the remainder is compared with ``D << k`` (20
       bits) and reduced when not smaller
   * - 68
     - ``m = (h + 1) >> 1``, sign of ``N`` applied, then a delay line to
       offset 77
   * - 77
     - ``satpulse'[n]`` from the own ``eb_sat`` and ``link_satpulse``
       registered (both at offset 76), ``satpulse'[n-1]`` read from the
       history and ``satpulse'[n]`` written
   * - 78
     - ``time_t[4:0]`` and ``time_ok`` (every condition except ``id'[n]``) to
       ``eb_cal``

Stage 62 holds only adds that do not wait for each other. Negating ``c - a``
for ``|N|``, or testing ``D`` against zero, in the cycle that forms them would
put a second carry chain or a zero test behind the first. That is deeper than
the three-input add of the filter, which met the large build by a few
picoseconds only. The pipeline has spare stages before offset 77, so the
split costs no latency.

A quotient of 16 or more needs no limit test of its own. Then ``8|N| >= 16D``,
so every one of the four stages finds a remainder at least as large as its
shifted divisor and sets its bit, which gives ``h = 15`` and ``m = 8``. The
unit testbench and the bound checker compare ``h`` with ``min(floor(8|N|/D),
15)`` in every crossing.

``eb_cal`` of an odd slice loads the time word at offset 79 when ``tag_78``
shows an oversampled crossing, with ``timed = time_ok & dec_id``, which also
covers the masks because ``dec_id`` needs ``mid'`` clear, ``t`` zeroed
when not timed, ``dec_id`` in bit 10, ``dec_mid`` in bit 14, and the time field
as ``tower_et``. The result word therefore leaves the slice at offset 79 in
both modes, and the frame and pipeline-memory timing does not change.

Chip-level units
~~~~~~~~~~~~~~~~

``eb_sum`` treats the ``tower_et`` of every odd slice as zero when ``tag_79``
shows an oversampled crossing. ``eb_frame`` takes bit 4 of the tower-lane flags
from the tag of the frame's crossing and forms the other flags as before.
The rate meters in ``eb_regs`` skip odd slices in oversampled crossings
(``tag_79``). ``eb_readout`` keeps the mode beside the set, so its ring holds
128 entries of three bits, written and checked as before, and header beat 1
carries the mode in bit 30 with format version 0x03. Overflow and data-lost
descriptors carry mode 0.

Mode commit and the correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``eb_bunch_ped`` of an odd slice registers the mode of ``tag_50`` at phase 0 of
every crossing. At its boundary point (offset 50 of channel 0 of ``B``) a mode
of ``B`` that differs from the registered one counts as a setup change of all
15 channels of the slice: every installed bit of the slice clears, and
``gate_changed`` or ``install_changed`` is raised when the collecting or the
installing channel is in the slice. Even slices ignore the mode.

Reset and budget
~~~~~~~~~~~~~~~~

``eb_subtime`` shares the stage-2 reset register of ``eb_cal``, so the slice
branch keeps ten registers. The reset clears the history and the pipeline, and
``INPUT_MODE`` returns to 0 with the other shadow values.

Each ``eb_subtime`` has about 450 flip-flops in its pipeline and 300 bits of
history (15 channels × 20 bits). The link is 20 wires per pair, the tag one bit
wider (about 105 flip-flops along the chain) and the readout ring 128 bits
larger. No macro is added.

The layout takes ``eb_slice`` with its default parameter, ``SLICE = 0``, which
builds an even slice with no ``eb_subtime`` and no partner paths. ``eb_slice``
is also laid out, checked for equivalence and run from reset as an odd slice
(``SLICE = 1``, run ``eb_slice_odd``), and ``eb_subtime`` on its own, so that
the estimate and the paths from the link are placed and timed.

Cluster seeding
---------------

``eb_cluster`` sits between ``eb_sum`` and ``eb_frame``. It takes the jet
elements that ``eb_sum`` holds from ``T0(n) + 95`` to ``T0(n) + 109`` and gives
``object_column``, one word of 172 bits per column (count and eight slots, as
in the object-lane payload). It works on the whole grid of a crossing at once
and runs freely, with no valid bit: stage ``k`` holds crossing ``n`` from
``T0(n) + 95 + k`` to ``T0(n) + 109 + k``, so ``object_column`` in cycle ``t``
is the result of ``jet_element`` in cycle ``t - 6``.

.. list-table:: Stages of ``eb_cluster``
   :header-rows: 1

   * - Stage
     - Holds crossing ``n`` from
     - Work before the register
   * - 1
     - ``T0(n) + 96``
     - none (input register of the elements)
   * - 2
     - ``T0(n) + 97``
     - one compare per pair of neighbours, ``v > T``, sums of three rows within
       a column, any of the three at 4095
   * - 3
     - ``T0(n) + 98``
     - seed test, sums of three column sums (the 3 by 3 window), saturation
   * - 4
     - ``T0(n) + 99``
     - per column, prefix counts of the seeds, and the objects with the ET set
       to 65535 when saturated
   * - 5
     - ``T0(n) + 100``
     - per column, one-hot select of the seeds into the slots, object count
   * - 6
     - ``T0(n) + 101``
     - none (output register, ``object_column``)

Each element compares itself with its four higher neighbours to the south,
northeast, east and southeast (row 0 at the top, column 0 at the left). The
compare bit is set when the higher neighbour is strictly greater. The higher
element uses the bit and the lower one its complement, so the pair is decided
once for both, and two neighbours can never both be seeds. A pair that leaves
the grid compares with zero and is a constant. The large build has 185
compares, the small build 14. The window sum is separable: stage 2 adds three
rows within every column (14 bits) and stage 3 adds three of these column sums
(16 bits), with zero columns and rows outside the grid. The three-row sum of
stage 2 is the longest path of the unit in synthesis.

The steering (``eb_cluster_column``, one per column) counts the seeds in every
row and the rows above it with a four-level parallel prefix in stage 4. In
stage 5, slot ``i`` takes the seed whose count is ``i + 1``, so the slots are in
row order and the slots from the object count on select nothing and stay zero.
For example, seeds in rows 3 and 5 give counts 1 and 2 there, row 3 goes to
slot 0, row 5 to slot 1, and the count of row 14, 2, is the object count.

The active seed threshold is a register of ``eb_cluster``, reset to 0 and
loaded with ``seed_threshold`` at the end of the cycle in which ``tag_95``
shows the commit bit with phase 0, which is ``T0(B) + 95`` for a commit at
crossing ``B``. Only stage 2 reads it, while stage 1 holds the elements of one
crossing, from ``T0(n) + 96`` to ``T0(n) + 110``. Every cycle of crossing
``B`` therefore sees the new value and every cycle of ``B - 1`` the old one. The
word that ``eb_frame`` loads at ``T0(B) + 105`` went through stage 2 in cycle
``T0(B) + 100`` with the new threshold, and the word of ``B - 1``, loaded at
``T0(B) + 90``, went through it at ``T0(B) + 85`` with the old one. The shadow
cannot change in between, because shadow writes are held off from ``T0(B)`` to
``T0(B) + 127``.

``eb_frame`` loads ``object_column`` at the header cycle ``T0(n) + 105``
together with the jet elements, while stage 6 holds crossing ``n`` (from
``T0(n) + 101`` to ``T0(n) + 115``). The six stages fit between the elements
and the header, so the header of every lane stays at ``T0(n) + 105`` on both
builds. Only the active threshold is reset. The data registers are not, like
those of ``eb_sum``, because the frames after reset are not valid and carry a
zero payload until a tag made after reset reaches offset 105, and by then the
six stages hold elements again.

Readout compression
-------------------

A compressed event reaches the port through two modules of its own. The record
stage of ``eb_event_out`` hands each record to ``eb_comp_encoder``, which turns
it into the bit string of its shortest option, and ``eb_comp_pack`` appends the
strings to one bit stream and cuts it into 64-bit beats. Both keep one record
per cycle in steady state. The encoder is a pipeline of
``EB_COMP_STAGES`` = 9 stages that all move together when ``advance`` is high,
and the packer stops that pipeline and the record stage through its registered
``hold`` (``advance = !hold``). A record taken with ``advance`` high is at the
encoder outputs after the ninth advance, counting the one that takes it.

Encoder
~~~~~~~

.. list-table:: Stages of ``eb_comp_encoder``
   :header-rows: 1

   * - Stage
     - Registers
     - Work before the register
   * - 1
     - ``diff_``
     - halfwords of the record, the six differences and their zigzag values
       ``m`` (zero past ``W - 1``), the flag bits of the ``W`` samples, the
       result word picked by ``W``, halfwords past the result word cleared
   * - 2
     - ``part_``
     - for every ``k`` from 0 to 13, the sums of ``m >> k`` over differences
       1 to 3 and 4 to 6, and the fixed part of the length,
       ``8z + 20 + 2Wf + 16r + (W-1)(k+1)``; the verbatim length; the head
       length ``8z + 19 + 2Wf``; the flag bit, flag bits and first sample as
       one left-aligned field
   * - 3
     - ``len_``
     - the length of each Rice option from the two sums and the fixed part,
       held at 255 when it does not fit eight bits
   * - 4
     - ``group_``
     - the shortest of options 0 to 3, 4 to 7, 8 to 11, and of 12, 13 and 15
   * - 5
     - ``pick_``
     - the shortest of the four, the option and its length
   * - 6
     - ``field_``
     - for each difference in use, the unary run ``q = m >> k`` and the value
       ``2^k + (m mod 2^k)``; the end offset of code ``i`` without the runs,
       ``H + i(k+1)``; the head
       with the channel, the option and either the Rice fields or the
       verbatim body, and the trailer (result bit and word)
   * - 7
     - ``end_``
     - the end offset of each difference code, ``H + i(k+1)`` plus the sum of
       the runs ``q[1]`` to ``q[i]``, by three levels of 8-bit adders
   * - 8
     - ``near_``
     - each value and the trailer shifted right by the low four bits of its
       end offset, within a field of 29 bits (32 for the trailer)
   * - 9
     - ``out_``
     - each field shifted right by the multiple of 16 of its end offset and
       ORed into the 140-bit code

A length over 255 can never be the shortest, because the verbatim form is at
most 140 bits, so the compares of stages 4 and 5 stay eight bits wide. Each
compare keeps the left candidate unless the right one is strictly shorter, and
the candidates sit in option order, so a tie goes to the lowest option.

Once the option is known, the zeros of each unary run need no work: the code of
a difference read as a number is ``2^k + (m mod 2^k)`` in ``q + k + 1`` bits,
so we only place that value so that it ends at the end offset of the code, and
the run is the zeros in front of it. A field that ends at offset ``e`` from the
first bit has its last bit in code bit ``140 - e``, which is where a right
shift by ``e`` of ``{value, 140 zero bits}`` puts it. The unary runs of the
chosen option are short (at most ``15W + 1``, so 106 bits together) even where the length sums
of the other options run to 18 bits, so stage 6 keeps eight bits of each run.
The differences past ``W - 1``, and all of them for a verbatim record, get
value 0 and run 0, so they add nothing to the code.

Take the worked example of the interface (``W = 5``, zero suppression on,
channel 37, samples 40, 42, 41, 41 and 45, result word 0). Stage 1 gives
``m`` = 4, 1, 0 and 8. Stage 3 gives 45, 42, 43 and 45 bits for options 0 to 3
and 108 for verbatim, and stage 5 picks option 1 with 42 bits. The head is 27
bits long (channel, option, flag bit and first sample), the runs are 2, 0, 0
and 4, and the end offsets without the runs are 29, 31, 33 and 35, so the
codes end at offsets 31, 33, 35 and 41. The values 2, 3, 2 and 2 land there in
two bits each, and the trailer, a single zero bit, ends at 42.

Packer
~~~~~~

``eb_comp_pack`` holds a buffer of 204 bits, one beat plus the longest record,
with the next bit to send in its top bit and zeros behind the fill. A code is
taken when ``code_valid`` is high and ``hold`` is low, and it is ORed in behind
the bits already held. A beat leaves from the top whenever 64 or more bits wait,
or when ``flush`` is high and any bit waits, and the buffer then shifts up by
64. Because the bits behind the fill are zero, the last beat of an event is
padded with zeros without further work.

``hold`` is a register, set when more than 64 bits wait after the current
cycle. While it is low at most one beat waits, so a code of up to 140 bits
always fits, and a code taken in the cycle that sends a beat goes to the top of
the empty buffer. While it is high nothing enters, the encoder and the record
stage stand still, and no record already inside the encoder can arrive at a
full buffer. With the port stalled, the encoder and the record stage fill up
and stop with 11 records inside (9 in the encoder, one in the record stage and
one in the packer), and none is lost.

.. list-table:: Packer with records of 100 bits and the FIFO always ready
   :header-rows: 1

   * - Cycle
     - Bits held
     - ``hold``
     - Action
   * - 0
     - 0
     - 0
     - a code is taken
   * - 1
     - 100
     - 1
     - a beat leaves
   * - 2
     - 36
     - 0
     - a code is taken
   * - 3
     - 136
     - 1
     - a beat leaves
   * - 4
     - 72
     - 1
     - a beat leaves
   * - 5
     - 8
     - 0
     - a code is taken

The integrator raises ``flush`` once the last code of the event has been taken
and the encoder is empty (``out_busy`` low). The packer then sends what it
holds, the last beat padded with zeros, and ``empty`` rises. A flush with an
empty packer sends nothing. ``beat_ready`` must come from the registered state
of the stream buffer, not from ``m_axis_tready``.

The record inputs of the encoder should come straight from registers (the
record stage's own registers, moved by the same ``advance``), because stage 1
spends most of the period on the 14-bit subtract. In synthesis of each module
alone at 1,667 ps on the slow corner both meet the clock, with the subtract of
stage 1 and the end offsets of stage 7 as the longest paths of the encoder and
the flush into the buffer shift as that of the packer.

Reset
-----

``rst_n`` drives nothing but ``eb_reset_tree``, which has one branch for every
slice and one each for ``eb_timing``, ``eb_tag_chain``, ``eb_sum``,
``eb_frame``, ``eb_readout``, ``eb_regs`` and ``eb_bunch_learn``. The read
data register of the configuration bus and the registers of the table port in
``eb_slice_array`` hang on the branch of ``eb_regs``. A branch has two register
stages: stage 1 samples ``rst_n``, stage 2 samples stage 1 and is the
synchronous reset of its unit, which gets it on its own ``rst_n`` port.
With ``rst_n`` low in cycle ``t`` the units are reset by the edge that ends
cycle ``t + 2``. Every branch has the same depth, so all units enter and leave
reset in the same cycle, and the bunch-pattern and accept ports between units
need no gate.

A slice branch has ten stage-2 registers, one for each unit of the slice
(``EB_RESET_*`` in ``eb_defs.vh``), and ``eb_slice`` takes them as a vector on
its ``rst_n`` port. With one register for the whole slice, the small build
missed the clock by 5 ps in synthesis on the buffer tree of that register, and
with nine it met. The stage registers carry a ``keep`` attribute, because
synthesis would otherwise join the equal registers into one that drives the
whole chip.

The transfer ports are closed by ``ports_open``, which is ``rst_n`` ANDed with a
register of the tree holding the previous ``rst_n`` AND stage 1. That register
equals stage 1 AND stage 2 of every branch, but it drives only the port gates in
``eb_top``, so the path from the ``rst_n`` port to a ready or valid output is one
AND gate with a small load. ``eb_top`` gates the strobes, ``s_axil_awvalid``,
``s_axil_wvalid``, ``s_axil_arvalid``, ``s_axil_bready``, ``s_axil_rready`` and
``m_axis_tready`` on their way in, and ``s_axil_awready``, ``s_axil_wready``,
``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid`` and ``m_axis_tvalid`` on
their way out. The units know nothing of it. ``eb_regs`` in reset shows
``s_axil_arready`` high, for example, and only the top keeps it low.

The lanes, ``m_lane_sof``, ``busy``, ``irq`` and ``tp_fire`` leave straight from
unit registers and take their reset values when the reset reaches the units.
For the lanes this needs an output register that loads the word of the next
cycle. ``eb_timing`` exports ``phase_next``, the phase that it will show in the
next cycle, which a BCR can move, and ``eb_frame`` registers ``m_lane_sof``
from it. The header comes from ``tag_104``, which shows in one cycle what
``tag_105`` shows in the next. At the header cycle the first payload word goes
straight to the word register of each lane (``eb_frame_lane``) and the other
twelve to a shift register. The CRC register starts at its initial value in the
header cycle and steps over each word as it leaves, so the CRC word is loaded
in the last step. A flag that is set at the first header after reset keeps the
lanes at zero until then, so no word of a frame cut short by the reset leaves.

As an example, let ``rst_n`` be high again from cycle ``u``. The units run from
``u + 2``, which is phase 0 with the lanes still zero, and the first header
leaves at ``u + 17``. The chain holds zero tags then, so the first six headers
carry crossing 0 and the not-valid bit.

The tree holds no reset of its own, so after power-up its stages, and with them
the resets of the units, are unknown until ``rst_n`` has been low for a cycle
and has passed both stages. The bound checkers in ``dv/sva`` therefore check
nothing while ``ports_open`` is low or before their unit's first reset, and
they sample their disable condition, so that both simulators drop an attempt
in the same cycle.

A reset of one cycle (``rst_n`` low in ``t`` only) resets the units in cycle
``t + 2`` alone, and the ports open in ``t + 3``. In ``t + 2`` the registers
of the units still hold their values from before the reset. A property that
compares with the cycle before therefore also asks for that cycle to have been
checked, unless the reset values alone decide it in ``t + 3`` (a count that may
always return to 0, or a condition that a register cleared by the reset must
meet first).

Unit ports
----------

Every unit has ``clk`` and ``rst_n``. Tag inputs are ``EB_TAG_W`` bits wide. Slice
units take a ``SLICE`` parameter and the configuration bus (``cfg_write``,
``cfg_read``, ``cfg_addr``, ``cfg_wdata``, ``cfg_wstrb`` in, ``cfg_rdata`` out).
The number after a signal group is its offset.

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - ``eb_align``
     - ``s_lane_data[15:0]``, ``tag_0``, ``tag_20``, ``tag_22``,
       ``orbit_length[11:0]`` (active), ``clear_flags``
     - 22: ``al_raw[13:0]``, ``al_mask``; 21: ``setup_changed``,
       ``setup_channel[3:0]``; ``lane_locked``, ``lane_error``,
       ``channel_error``
   * - ``eb_ped``
     - ``tag_22``, 22: ``al_raw``, ``al_mask``
     - 24: ``ped_d[14:0]`` (signed), ``ped_mask``, ``ped_raw[13:0]``,
       ``sample_word[15:0]``; 23: ``setup_changed``, ``setup_channel[3:0]``
   * - ``eb_fir``
     - ``tag_24``, 24: ``ped_d``, ``ped_mask``, ``pb_played`` (as
       ``ped_played``); 56: ``corr[12:0]`` (signed), ``corr_applied``
     - 60: ``fir_y[15:0]``, ``fir_m5``, ``fir_s[12:0]`` (signed), ``fir_t5``,
       ``fir_set[1:0]``, ``fir_corrected``; 25: ``setup_changed``,
       ``setup_channel[3:0]``
   * - ``eb_sat``
     - ``tag_24``, 24: ``ped_raw``, ``ped_d``, ``ped_mask``;
       ``sat_code[13:0]``, ``veto[3:0]`` (shadow)
     - 76: ``sat_now``, ``sat_next``, ``sat_pulse``
   * - ``eb_peak``
     - ``tag_60``, 60: ``fir_y``, ``fir_m5``
     - 76: ``peak``, ``peak_mid``, ``peak_y[15:0]``
   * - ``eb_decide``
     - ``tag_76``, 76: ``peak``, ``peak_mid``, ``peak_y``, ``sat_now``,
       ``sat_next``, ``sat_pulse``; ``decision_table[31:0]``, ``veto[3:0]``
       (shadow)
     - 78: ``dec_id``, ``dec_peak``, ``dec_sat``, ``dec_satpulse``, ``dec_mid``;
       77: ``m_link_cand``, ``m_link_veto_clear``; the odd slice's inputs
       ``s_link_cand``, ``s_link_veto_clear`` (77)
   * - ``eb_cal``
     - ``tag_60``, 60: ``fir_y``; ``tag_78``, 78: ``dec_*``, ``time_t[4:0]``,
       ``time_ok``
     - 79: ``result_word[15:0]``, ``tower_et[9:0]``
   * - ``eb_slice``
     - ``rst_n[9:0]``, one bit per unit, ``s_lane_data[15:0]``, taps 0, 20, 22,
       24, 50, 52, 60, 76, 78, ``orbit_length``,
       ``clear_flags``, ``sat_code``, ``veto``, ``decision_table``; engine to
       slices and table port (see Bunch-position correction)
     - 24: ``sample_word``; 79: ``result_word``, ``tower_et``;
       ``lane_locked``, ``lane_error``, ``channel_error``; slice to engine,
       ``table_ack``, ``table_rdata``; ``m_link_*`` and ``s_link_*`` (see Pair
       link)
   * - ``eb_subtime``
     - ``tag_60``, ``tag_76``, ``tag_78``; 60: ``fir_y``, ``fir_set[1:0]``,
       ``fir_corrected``, ``link_y[15:0]``, ``link_corrected``; 76:
       ``sat_pulse``, ``link_satpulse``
     - 78: ``time_t[4:0]``, ``time_ok``
   * - ``eb_tag_chain``
     - ``tag_in`` (offset 0)
     - ``tag_taps``, tap ``K`` in bits ``K*EB_TAG_W +: EB_TAG_W`` for ``K`` = 0
       to ``DEPTH``
   * - ``eb_timing``
     - strobes, ``commit_request``, ``tp_command``, shadow ``orbit_length``,
       ``tp_*``, ``ro_*``; bunch-pattern request port from ``eb_regs``
     - ``tag_out`` (offset 0), ``phase_next``, ``tp_fire``, accept port,
       ``orbit_length_active``,
       status (``synchronized``, ``commit_pending``, ``commit_holdoff``,
       ``pattern_busy``, error pulses, counters)
   * - ``eb_sum``
     - ``tag_79``, ``tower_et`` of every slice
     - ``jet_element``, ``crossing_total``
   * - ``eb_frame``
     - ``phase_next``, ``tag_79``, ``tag_104``, ``tag_105``, 79: ``tower_et`` and
       ``result_word`` of every slice; ``jet_element``, ``crossing_total``
     - ``m_tower_data``, ``m_jet_data``, ``m_lane_sof``
   * - ``eb_readout``
     - ``tag_0``, ``tag_24``, ``tag_79``, ``sample_word`` and ``result_word`` of
       every slice, accept port, shadow ``busy_level``, ``busy_queue``
     - ``m_axis_*``, ``busy``, status pulses
   * - ``eb_regs``
     - ``s_axil_*``, status, ``tower_et`` of every slice with ``tag_79``
     - configuration bus, shadow globals, ``commit_request``, command pulses,
       bunch-pattern request port, ``irq``
   * - ``eb_bunch_learn``
     - ``tag_41``, ``tag_62``, live ``learn_enable``, ``learn_k[3:0]``,
       ``learn_mask``, ``clear_counters``; 61: ``learn_strobe``,
       ``learn_s[12:0]``, ``learn_taint``; ``gate_changed``,
       ``install_changed``
     - ``learn_valid``, ``learn_slice[3:0]``, ``learn_channel[3:0]``,
       ``install_start``, ``install_slice[3:0]``, ``install_channel[3:0]``;
       80: ``install_write``, ``install_crossing[11:0]``,
       ``install_value[12:0]``; status (``learn_collecting``,
       ``learn_installing``, ``learn_status_channel[7:0]``,
       ``learn_status_orbit[11:0]``, ``learn_settled``,
       ``install_count[31:0]``, ``discard_count[31:0]``, ``learn_discard``)
   * - ``eb_reset_tree``
     - ``rst_n``
     - ``slice_rst_n``, ten bits per slice, ``unit_rst_n``, one bit per
       chip-level unit, ``ports_open``

The accept port is ``acc_valid``, ``acc_event[23:0]``, ``acc_ecr[7:0]``,
``acc_crossing[11:0]``, ``acc_index[11:0]``, ``acc_test_pulse``,
``acc_window[2:0]``, ``acc_pre[2:0]``, ``acc_latency[6:0]``, ``acc_zs``, one
accept per cycle with no back-pressure.

The bunch-pattern request port is ``bp_req_valid``, ``bp_req_ready``,
``bp_req_write``, ``bp_req_addr[6:0]``, ``bp_req_wdata[31:0]``,
``bp_req_wstrb[3:0]``, then ``bp_rsp_valid`` and ``bp_rsp_rdata[31:0]`` for
every request (reads return data, writes return an acknowledgement).
``bp_req_ready`` is low during the clear after reset, the copy-back and the
commit hold-off.

Chip-wide buses concatenate slices with slice 0 in the low bits, for example
``sample_word`` of slice ``s`` in bits ``16s+15:16s``.
