Design review
=============

The plan was reviewed before any design work, against the requirements, by
reviewers who had no part in it. A second review of the plan added cases 15 to
18, and a review of the reworked overflow rule of the readout added cases 19 to
30. Case R15 was added when the reset was given a register tree, and a review of
the bunch-position correction added cases R16 to R19, and a review of the
coefficient sets switched by train position added cases R20 to R23. A review
of the 80 MHz oversampled input mode added cases R24 to R28, cases R29 and
R30 were found when that mode was written into the specification, and a review
of that specification added cases R31 to R36. A review of the cluster
seeding over jet elements added cases R37 to R41, and a review of the
lossless compression of readout events added cases R42 to R44. Each row
gives the failing case, its severity, the fix that is now in the
specification, and the test or run that covers it. Every test named here is in
the suite.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Channel 15 sits in tower lane 0 at payload word 9, which leaves at
       15n+115, while its ET for n+2 arrives at 15n+109. With two gather slots a
       frame would carry crossing n+2 data.
     - high
     - Gather banks by crossing parity and a per-lane frame register loaded at
       the header cycle (15n+105).
     - ``frame_large``, ``smoke``
   * - R2
     - A zero-suppression threshold committed while accepted events wait in the
       derandomizer would filter them with the new threshold.
     - medium
     - Each sample word carries an above-threshold bit computed when it is
       written.
     - ``readout``, ``random``
   * - R3
     - A pattern write during the copy-back after a bank swap is overwritten, a
       commit during the copy activates a half-copied bank, and a fetch every 32
       crossings drifts at the 3,564-crossing wrap.
     - medium
     - Pattern writes held off during the copy, a commit waits for the next
       boundary, the word is fetched again at every wrap and realignment.
     - ``timing``
   * - R4
     - With a skew of 14 a read of the align RAM at +17 meets the write of the
       next channel in the same word, and the macro returns undefined data.
     - medium
     - Read at +20, paid back by calibrating during the wait for ``y[n+1]``.
       Macro models return X on a collision and the wrapper asserts it never
       happens.
     - ``align``
   * - R5
     - A commit at boundary B makes ``y[B-1]`` use new coefficients on old
       samples, so a model that switches whole crossings disagrees bit for bit.
     - medium
     - Each unit switches at the first input word of crossing B, histories keep
       their settings, and the specification lists the mixed crossings.
     - ``fir``, ``commit_pulse``
   * - R6
     - A copy stalls half way on a full derandomizer during a long TREADY stall,
       and its remaining slices copy rows 128 crossings newer.
     - high
     - A copy starts only with room for the whole event and a descriptor slot
       reserved, so nothing stalls it.
     - ``readout``, ``overflow``
   * - R7
     - With the queue full an ECR arrives, then an accept. An overflow count on
       the newest entry numbers it in the old ECR epoch, and a test-pulse
       accept loses its flag.
     - high
     - Overflow runs with first event number, ECR count, count, test-pulse flag
       and stamped settings, in a run FIFO of 64 entries (cases 19 and 20).
     - ``readout``, ``overflow``, ``make formal``
   * - R8
     - A parity error at crossing m makes ``peak[m-1]`` fire with part of the
       energy on an unmasked crossing.
     - medium
     - The mask travels with the sample and a crossing is masked when its window
       holds a masked sample (widened by case 16).
     - ``parity_fir``
   * - R9
     - A BCR in the wrong phase moves the phase and cuts a crossing short inside
       the pipeline.
     - low
     - Only the first BCR after reset sets the phase. Later ones set a sticky
       flag, and a wrong crossing realigns at the boundary.
     - ``timing``, ``bcr``
   * - R10
     - Busy low during reset invites accepts that are ignored, and an accept
       just after reset reads rows never written.
     - low
     - Busy high in reset and until 128 whole crossings are written (the
       crossing that the first BCR cuts short does not count), and such a
       window gives a data-lost event.
     - ``reset``, ``readout``, ``busy_reset``
   * - R11
     - At 50 times saturation and 50 ns peaking time the first saturated sample
       comes two crossings early, beyond the reach of a first-or-next rule.
     - high
     - The test plan fixes a 40 ns peaking time and measures the saturated
       target at the tuned phase with ±5 ns jitter, printing the random-phase
       figure too.
     - ``efficiency_sat``
   * - R12
     - The efficiency figure depends on undefined terms (right crossing, phase
       and amplitude spectrum).
     - high
     - The test plan fixes the definitions before tuning and prints per-bin and
       log-uniform figures (right crossing changed by case 18).
     - ``efficiency_unsat``
   * - R13
     - A slow copy makes the sixteenth queued accept wait about 85 crossings,
       and a busy level of half the derandomizer exceeds 1 % of crossings.
     - medium
     - Derandomizer words hold a row of four slices (two in the small build), a
       24-cycle copy, the latency range 16 to 80 in the specification, and a
       default busy level of three quarters.
     - ``throughput``, ``readout``
   * - R14
     - Per-channel shadow tables held centrally exceed 4,096 bits and become a
       one-port macro, while a commit must load every slice's channel in one
       cycle.
     - medium
     - Shadow and active copies per slice beside their units, in flip-flops,
       reached over a configuration bus.
     - ``switch_all``
   * - R15
     - With a reset tree of three stages and ``rst_n`` low for one cycle, the
       ports open while the units still run. A write taken in the next cycles
       is acknowledged and then wiped, a pending BVALID or RVALID is cleared
       and the master hangs, and an accept is queued and lost without an
       event or a count. BVALID and RVALID stay high three cycles after
       ``rst_n`` falls.
     - high
     - Every handshake is gated by the AND of ``rst_n`` and every stage of the
       tree branch behind its port, so a port is closed from the first low
       cycle until its units leave reset.
     - ``reset_pulse``, ``reset_cycles``
   * - R16
     - A BCR realigns the crossing counter from 1000 to 0 while channel A
       installs and the first gate orbit of channel B writes the accumulator.
       A's table is installed with entries of two numberings, and B's sums mix
       them as well.
     - high
     - A realignment abandons and discards the install and the gate, and clears
       every installed bit.
     - ``bunch_renumber``
   * - R17
     - With an orbit length of 3000 and ``k = 1``, a commit of length 3564 at
       the boundary that opens the install orbit installs entries 3000 to 3563
       that were never written. A commit at the boundary that closes it clears
       the installed bit two crossings before the install sets it again.
     - high
     - An orbit-length commit at any boundary from the gate's start to the end
       of its install orbit discards the gate, and a clear wins over an install
       finishing at the same boundary.
     - ``bunch_length``
   * - R18
     - A gain scan doubles the learning channel's coefficients half way through
       a gate of 256 orbits, and the installed mean fits neither gain. A
       coarse-delay scan leaves a table applied one bunch off at every train
       edge.
     - high
     - ``k`` is latched at the gate's start. A commit that changes the
       channel's coefficients, drop count, coarse delay or pedestal set-up
       discards its gate and clears its installed bit.
     - ``bunch_setup``
   * - R19
     - The test-pulse sequencer fires at crossing X in every orbit of a gate,
       so the pulse response is learned as baseline and subtracted from every
       test pulse and from physics at X. Playback does the same.
     - medium
     - A test-pulse crossing or playback on the slice during the gate discards
       it.
     - ``bunch_taint``
   * - R20
     - Orbit of 16 crossings with crossings 14, 15, 0 and 1 filled. In steady
       state crossings 0 and 1 have positions 3 and 4. A BCR realigns at an
       empty crossing, the new crossings 0 and 1 get positions 1 and 2 in
       another set, and a gate that starts at once learns means of one set for
       crossings of another. An orbit-length commit, a reset and a pattern
       without empty crossings do the same.
     - medium
     - Positions are settled once a crossing with position 0 or 255 has passed
       since the last reset, realignment, orbit-length or pattern commit.
       While any limit is nonzero a gate starts only at a settled boundary.
     - ``timing``, ``learn_engine``, ``sets_settle_gate``
   * - R21
     - Crossing n-1 uses set 0 and crossing n, the first of a train, set 1.
       The peak test compares outputs of two filters, so the decision windows
       of n-1 and n overlap or leave a gap, and a pulse there has two right
       crossings or none when each window is worked out as if its neighbours
       used the same set.
     - medium
     - For a pulse next to a set change the right crossing is the one the
       noise-free model identifies with the sets actually assigned. Every
       other pulse is scored against the crossing nearest its maximum, and
       both groups are printed as bins of their own.
     - ``efficiency_sets_*``
   * - R22
     - Channel 7 is installed and applying while channel 30 learns. A commit
       changes the set-1 coefficients of channel 7, which keeps subtracting a
       mean learned with the old filter until its next turn, up to 5.5 s at
       k = 8.
     - medium
     - A change of any set's coefficients is a setup change of the channel.
     - ``fir``, ``sets_setup_installed``
   * - R23
     - The event header was to carry the set of the accepted crossing, which
       describes no sample in the event, and the set of the central crossing,
       made R crossings earlier, lives only on the tag.
     - low
     - The header carries the set of the central crossing, kept in a ring of
       128 two-bit entries beside the pipeline memory and covered by the same
       overwrite and never-written checks as the rows.
     - ``readout``, ``sets_ring_overwrite``
   * - R24
     - Veto window 3, a mode commit at boundary B with late samples already on
       the partner's lane, and a pulse 14 ns after the on-time instant of B-1.
       The partner, still in normal mode, identifies B-1 from its late
       samples, the primary identifies B, and a partner that copies the
       primary's bit identifies B too. The partner channel then has two
       identifications inside the veto window in frames and events, and the
       same happens from oversampled to normal mode.
     - high
     - The partner's final veto takes the primary's decision in oversampled
       mode, so one counter serves the channel in both modes. The
       specification lists the crossings after a mode change where partner
       and primary differ (changed by case R29).
     - ``os_mode_commit``, ``pair_decide``, ``make formal``
       (``eb_decide_pair.prove``)
   * - R25
     - L1 = 2, crossing n-1 empty (set 0) and n the first of a train (set 1),
       a pulse centred on n. With set 1 throughout, a = c = 700 and b = 1000,
       but ``y'[n-1]`` from set 0 gives a = 600, so t = 1 instead of 0, marked
       timed, at every train start of every orbit.
     - medium
     - A crossing is untimed when ``y'[n-1]`` and ``y'[n]`` were computed
       with different sets.
     - ``os_set_change``
   * - R26
     - A pulse at 1.05 times full scale that peaks near a late sampling
       instant. The late sample clips by 5 %, the on-time samples stay below
       the saturation code, the primary identifies the pulse as unsaturated,
       and the biased time is marked timed.
     - medium
     - A saturated sample in any of the three filter windows, on either lane,
       leaves the crossing untimed, and so does a masked one, because a
       partner with a masked late sample in its window is not identified. The
       partner keeps its saturation bits in its history.
     - ``os_saturated``, ``os_primary_saturated``, ``os_late_errors``
   * - R27
     - A mode commit clears the partner's installed bit but not the primary's,
       and relearning takes up to 5.5 s at k = 8. Meanwhile b is corrected by
       a 100-count baseline and a and c are not, so a = 600, b = 1000,
       c = 800 (t = 1) is seen as 700, 1000, 900 (t = 2), marked timed, and
       small pulses lose D > 0.
     - medium
     - The crossing is untimed unless the correction was applied to all three
       of ``y'[n-1]``, ``y[n]`` and ``y'[n]`` or to none. The link carries
       the primary's bit for every crossing. Asking only that both channels
       agree at n-1 and at n would pass a boundary where both change
       together.
     - ``os_corr_one``
   * - R28
     - An on-time lane at a legal skew of 8 cycles. Its late words, sent as
       soon as they are sampled, arrive at 15.5 cycles, outside the window, so
       every partner channel is masked with a sticky flag and nothing is
       timed.
     - low
     - Each lane of a pair must meet the window on its own. The specification
       allows an on-time skew of at most 6 cycles for late words sent as soon
       as they are sampled, and 7 to 14 when the late words go one crossing
       later with a partner coarse delay one smaller (changed by case R31).
     - ``os_skew``
   * - R29
     - Veto window 2, a mode commit at B after the partner identified B-1 on
       its own samples, and a primary candidate at every second crossing from
       B on (pulses 50 ns apart, or noise peaks under a peak threshold of 0).
       With the primary's candidate fed to the partner's veto, the primary
       identifies B, B+4, B+8 and on, and the partner B+2, B+6 and on, for as
       long as the candidates last, so no time word sits at an identification
       of the primary.
     - medium
     - The partner's veto takes the primary's identification (its candidate
       and its counter at zero) and passes it through the partner's own
       counter. The two then differ only while the partner's counter runs
       from its own last identification, at most VETO crossings after B.
     - ``os_veto_train``, ``pair_decide``, ``make formal``
       (``eb_decide_pair.prove``)
   * - R30
     - A commit at B doubles the coefficients of a pair. For a pulse centred
       on B-2 the new coefficients give a = c = 600 and b = 1000, but
       ``y'[B-3]`` was computed with the old ones and gives a = 300, so t = 1
       instead of 0, marked timed.
     - low
     - None. Like the energies of the crossings that mix old and new settings
       around a commit (R5), the estimate uses the values as they were
       computed, and the specification lists the crossing so that the model
       reproduces it. Such commits are rare and timed by software.
     - ``os_filter_commit``
   * - R31
     - An on-time lane at skew 10 whose late words go one crossing later, so
       slot m of the late lane holds the late sample of m-1. With the primary
       at coarse delay 2 and the partner at 3, as the specification asked,
       crossing n aligns the on-time sample of n-2 with the late sample of
       n-4. Every estimate then mixes pulses two crossings apart and is
       marked timed wherever D > 0.
     - high
     - The partner's coarse delay is one crossing smaller than its
       primary's, and the primary's is at least 1 in that arrangement.
     - ``os_skew``
   * - R32
     - Any event, and any access of address 0x008C, in this release. The
       specification gave format version 0x03 in header beat 0 and listed
       INPUT_MODE as a read-write register, but the RTL and the reference
       model do not build the mode, so they send version 0x02 and answer
       SLVERR there. A test written from the specification fails on every
       event.
     - medium
     - While the mode was not built, the specification said so, with 0x008C
       answering SLVERR and events at version 0x02. The release that builds
       the mode answers OKAY at 0x008C and sends version 0x03 with the mode
       in bit 30.
     - ``regs``, ``readout``, and every top-level test that compares events
       (version 0x03)
   * - R33
     - Stage 62 of ``eb_subtime`` formed ``N = c - a`` and then ``|N|`` by
       negating it, and ``D = 2b - a - c`` and then ``D > 0``, in one cycle.
       Each is a carry chain behind a carry chain or a zero test behind a
       three-input add. Both are deeper than the stage-4 add of the filter,
       a three-input add that met the large build by 2.5 ps, and the filter
       total missed by 1 ps while it was a three-input add.
     - medium
     - Stage 62 forms ``c - a``, ``a - c`` and ``D`` side by side. Stage 63
       picks ``|N|`` and the sign by the borrow and tests ``D > 0``. The limit
       needs no compare of its own, because the four division stages give
       ``h = 15`` for every quotient of 16 or more. The result still leaves at
       offset 78.
     - ``make pnr`` (``eb_subtime``, ``eb_slice_odd``)
   * - R34
     - The layout takes every slice unit with its default parameter, and
       ``eb_slice`` defaults to slice 0, an even slice. ``eb_subtime``, the
       partner's veto on the link and the time word of ``eb_cal`` exist only
       in odd slices, so no layout, equivalence check or gate-level reset run
       would ever see them, and the release would claim every unit routed and
       proved without them.
     - medium
     - ``eb_slice`` is laid out, checked and run from reset also as an odd
       slice (``SLICE = 1``), and ``eb_subtime`` on its own.
     - ``make pnr`` (``eb_slice_odd``)
   * - R35
     - L1 = 2, L2 = 5 and a pulse centred on position 3 of a train. The set
       changes from 1 to 2 between ``y'[n-1]`` and ``y'[n]``, so condition 5
       leaves the crossing untimed, but the specification said that the
       condition fails only at the first crossing of a train. A test or
       coverage point built from that sentence expects a time at positions
       3 and 6 and at the empty crossing after a short train.
     - low
     - The specification says that condition 5 fails at every crossing whose
       set differs from that of the crossing before, and lists the positions
       for the limits of its set-map example.
     - ``os_set_change``
   * - R36
     - Decision table 0xFFFFFFFF (a candidate in every crossing), the mode
       committed at a crossing 0 before the first BCR after reset, and that
       BCR in a phase-0 cycle, so crossing n lasts one cycle. The primary
       identifies channel 0 at n, and a masked late sample of n-3 sets
       ``mid'[n]`` but not ``mid'[n+1]``. The primary reads its counter for
       n+1 a cycle ahead, which is the cycle that writes it for n, so
       ``link_veto_clear`` is stale. The partner, whose own counter is zero,
       is identified at n+1 and the primary is not.
     - low
     - The early read of the primary's counter takes the value being written
       when the same channel was decided in the cycle before.
     - ``pair_decide``. The first-BCR masking of the interface leaves no
       candidate in the crossing that the BCR cuts to one cycle, so the case
       cannot be reached at the ports, and ``os_first_bcr`` checks the
       pattern (identified at ``n``, ``mid'`` set at ``n`` and clear at
       ``n+1``) at the first crossing that can hold it, ``m + 6``
   * - R37
     - Large build, ``T = 50``, elements 3 (column 0, row 3), 5 (column 0,
       row 5) and 19 (column 1, row 4) at 100 and every other element of rows
       2 to 6 of columns 0 and 1 at 10. Element 19 fails its strict compare
       with element 3, and elements 3 and 5 both pass, so one plateau gives
       two objects that share element 19, against the claim of one seed per
       plateau.
     - medium
     - The specification states the true property: no two neighbours are
       both seeds, a plateau that is a local maximum above ``T`` has a seed
       on its lowest element, and a plateau bent across columns can give
       more. The case is its worked example.
     - ``cluster_shapes``, ``cluster``, ``cluster_crosscheck``,
       ``make formal`` (``eb_cluster``)
   * - R38
     - The cluster budget started at ``T0(n)+95`` while the latency table gave
       about six cycles after the last ET, and its fallback moved every frame
       by as much as needed, though the last payload word at 118 leaves two
       cycles to the 120-cycle requirement.
     - low
     - eb_sum holds the elements from ``T0(n)+95``, eb_cluster takes six
       stages and hands its objects to the frame at ``T0(n)+101``, and the
       header stays at ``T0(n)+105``. No frame moved.
     - ``latency``, ``cluster``, ``cluster_maps``
   * - R39
     - A column with eight seeds (rows 0, 2, ... 14) forces the next column to
       none, so a cover point for eight seeds in every column of the large
       grid can never be hit.
     - low
     - The densest maps are eight seeds in each of two columns that are not
       neighbours (16 in all), and eight in the small build's column.
     - ``cluster_shapes``, ``cluster``
   * - R40
     - ``T`` changes from 100 to 200 at a wrap. A local maximum of 150 gives an
       object at crossing 3563 and none at crossing 0, and the events of those
       crossings look alike apart from the crossing number, so result words
       cannot rebuild the objects next to a threshold commit.
     - low
     - Objects are not read out, and the specification says what events
       cannot rebuild.
     - ``cluster_commit``
   * - R41
     - The ports were said to be final from the first landing on, and the
       object lanes add ``m_object_data``.
     - low
     - Ports are final within a release. This release adds
       ``m_object_data`` with the specification, testbench and register
       header.
     - ``smoke``, ``top_smoke``
   * - R42
     - TREADY held low, large build, ``W`` = 5, incompressible samples, so
       every record is verbatim at 100 bits. Records fill the encoder stages,
       the first one reaches the packer and holds the record stage, and the
       records behind it keep arriving at a buffer of 204 bits, so bits are
       lost.
     - medium
     - One registered hold stalls the record stage and every encoder stage
       together. It rises above 64 waiting bits, or above 128 when the stream
       buffer has room for the next beat by its registers, so a code taken
       under a low hold always fits.
     - ``comp_stall_verbatim``, ``comp``, ``make formal`` (``eb_comp.pack``,
       ``eb_comp.handoff``, ``eb_comp.cover``)
   * - R43
     - Large build, ``W`` = 1, no zero suppression: a compressed event still
       takes a cycle per record, so the claim of a few extra cycles per event
       fails below ``W`` = 3.
     - low
     - The specification states that an event takes the largest of one cycle
       per record, one per beat and the window reads, gives the bound with
       the port ready, and sets no target below ``W`` = 3.
     - ``readout`` (lone compressed events timed), ``throughput_comp``
   * - R44
     - At ``W`` = 7 with zero suppression each encoder stage carries about 145
       bits, so the stages need far more flip-flops than the plan's 600.
     - low
     - The budget is about 2,000 flip-flops. The encoder as built holds 3,102
       registers in nine stages, because the verbatim body and the
       differences travel through six of them.
     - ``make build/synth/eb_comp_encoder/result``
   * - 15
     - With the run FIFO full, an accept enters the queue behind the newest run
       and the next overflow extends that run, so one event is duplicated and
       one lost.
     - high
     - An accept enters the queue only while a run entry is free to follow it,
       otherwise it is counted in the newest run.
     - ``readout``, ``overflow``, ``make formal``
   * - 16
     - A masked sample just outside the filter window changes ``y[n+1]`` or
       ``d[s-2]`` and ships an unflagged identification one crossing early.
     - medium
     - A crossing is masked for identification when any of ``d[n-3]`` to
       ``d[n+3]`` is masked.
     - ``satdecide``, ``parity_fir``
   * - 17
     - A shadow update needing several writes commits half done at a boundary
       and runs for a whole orbit.
     - medium
     - Shadow writes only fill shadows, and an explicit commit request makes
       everything written before it take effect at the next boundary.
     - ``regs``, ``switch_all``
   * - 18
     - The right crossing taken from the configured filter hides any systematic
       shift that the coefficients cause.
     - medium
     - The right crossing comes from the pulse time alone, a 25 ns window
       centred on the pulse maximum.
     - ``efficiency_unsat``, ``efficiency_sat``
   * - 19
     - With the queue still full, an accept arrives exactly 256 ECRs after an
       overflow run opened. Its ECR count matches the run's again, so it joins
       the run and leaves under the run's next number instead of its own.
     - high
     - A run is extended only by an accept whose number is the run's first
       number plus its count and not 0, with no accept lost since the run's
       last one.
     - ``overflow_ecr_wrap``, ``make formal``
   * - 20
     - With the output stalled and the queue full, test-pulse accepts
       alternating with physics accepts, or a settings commit, open a new run at
       every change, and after four changes the accepts vanish without events.
     - high
     - A run FIFO of 64 entries, and one stated limit: an accept is lost only
       when 64 runs wait and it cannot join the newest one.
     - ``overflow_alternate``, ``overflow_commit``, ``overflow_limit``
   * - 21
     - The number of descriptor slots and the moment a queue entry frees were
       not given, so a model cannot tell which accept of a burst overflows
       first.
     - high
     - The specification gives the 16 descriptor slots, when each entry and
       slot frees, and leaves the take latency free, with the exact outcome for
       a held stream.
     - ``overflow``, ``overflow_limit``
   * - 22
     - Sixty-four runs wait behind a partly drained queue while the
       derandomizer holds few beats, so ``busy`` is low while accepts are lost.
     - high
     - ``busy`` is also high while the run FIFO holds a run.
     - ``overflow_limit``, ``readout``
   * - 23
     - A lost accept leaves no event and software cannot tell how many were
       lost.
     - high
     - LOST_COUNT counts lost accepts. The limit stays, stated in the
       specification as the one way to lose an accept.
     - ``overflow_limit``, ``regs``
   * - 24
     - Software clears STICKY bit 3 before the next accept arrives, and it is
       unclear whether the next event still carries the accept-lost flag.
     - medium
     - The flag comes from a pending bit of the readout, separate from the
       sticky flag.
     - ``overflow_limit``
   * - 25
     - A run ending at number 2^24-1 is joined, 256 ECRs later, by the accept
       numbered 0.
     - low
     - An accept numbered 0 never joins a run (case 19).
     - ``make formal``
   * - 26
     - A zero-suppressed event in which no channel passes has no defined flags
       or central index.
     - medium
     - Flag 4 set, flag 5 clear, central index sent.
     - ``random``
   * - 27
     - The meeting-request rows for two accepts in one crossing and for an
       internal and external accept in one cycle contradict the queue rules
       when the queue has one free entry or an ECR falls between them.
     - medium
     - Both rows now defer to the queue rules, and flag 0 means counted in an
       overflow run.
     - ``overflow``
   * - 28
     - OVERFLOW_COUNT could count at arrival or when the event is sent, and
       count starts or joins.
     - low
     - Counted at arrival, for every accept that starts or joins a run.
     - ``registers``
   * - 29
     - The copy text let a queued accept behind a waiting run be copied first,
       and stated the data-lost condition backwards.
     - low
     - The copy engine takes every item in accept order, and a lost window is
       sent as a data-lost event.
     - ``overflow``, ``make formal``
   * - 30
     - A reset in the middle of an event leaves the sink with a packet that has
       no TLAST.
     - low
     - The specification says that such an event is never completed and the
       sink must drop it.
     - ``reset``
