Eyebright-PPR verification plan
===============================

The block is verified against one transaction-level reference model, written in C
from ``interface.rst`` by verifiers who do not read the RTL. A class-based
SystemVerilog testbench drives the lanes through an ADC and deserializer model,
drives the strobes, programs the block over AXI4-Lite, takes the readout stream
with random TREADY, and holds every frame word and every event bit-exact to the
model. Unit testbenches exist only for the hardest units. The testbench runs in
Verilator, which also measures line and branch coverage, and in the simulator
named in ``tools/README.rst``.

Test cases are named below and traced to the requirement identifiers of the next
section. Following the method of the reference verification plan (space-link
initiator verification plan, section "Test cases"), every test case is named,
traced to requirements, reset is applied in each of the first cycles of a
transaction, and cycle counts are measured as tests.

Requirement identifiers
-----------------------

.. list-table::
   :header-rows: 1

   * - Identifier
     - Requirement
   * - FN-AL-01
     - lane lock to the marker, skew window 0 to 14 cycles, lane errors
   * - FN-AL-02
     - even parity, channel masking with a sticky flag, clear rule
   * - FN-AL-03
     - coarse delay 0 to 15 crossings
   * - FN-TM-01
     - phase, crossing, index and orbit counters, BCR rules
   * - FN-TM-02
     - bunch-pattern RAM, banks, copy-back, hold-off
   * - FN-TM-03
     - test-pulse sequencer
   * - FN-TM-04
     - event numbers, ECR, accept ordering
   * - FN-PD-01
     - pedestal subtraction and tracker
   * - FN-FI-01
     - five-tap filter, drop and clip
   * - FN-ID-01
     - peak finder with threshold and tie rule
   * - FN-ID-02
     - saturation identification with veto
   * - FN-ID-03
     - decision table, conflict resolution, final veto, identification mask
   * - FN-CA-01
     - calibration to 10-bit ET
   * - FN-SU-01
     - jet elements and crossing total
   * - FN-FM-01
     - frame format, CRC, header flags, not-valid frames
   * - FN-FM-02
     - fixed latency, all lanes on one crossing
   * - FN-RO-01
     - event format, records, zero suppression
   * - FN-RO-02
     - one event per accept, in order, none lost
   * - FN-RO-03
     - queue full, overflow runs, accept lost
   * - FN-RO-04
     - data-lost events
   * - FN-RO-05
     - busy
   * - FN-RO-06
     - lossless compression of readout events: the compression setting stamped
       on every accept, header bit 48, the record count, the record code with
       its option rule, and records that decode to the uncompressed form
   * - FN-RG-01
     - AXI4-Lite access, responses, byte strobes
   * - FN-RG-02
     - shadow registers, commit at the orbit boundary, hold-off
   * - FN-RS-01
     - reset behaviour at every port, access in the first cycle after reset
   * - FN-BC-01
     - bunch-position correction: table entry subtracted from the filter sum
       while the apply and installed bits are set, installed bit rules
   * - FN-BC-02
     - learning: mask order and wrap, gates of ``2^k`` orbits, rounded mean,
       install orbit, ``LEARN_STATUS`` and ``INSTALL_COUNT``
   * - FN-BC-03
     - discards: restarted crossing numbers, setup changes, tainted samples,
       enable and mask, ``DISCARD_COUNT``, ``STICKY.learn_discard`` and ``irq``
   * - FN-BC-04
     - software access of the table: address, increment and wrap, byte strobes,
       SLVERR, 32-cycle response, install command, writes meeting on one word
   * - FN-CS-01
     - train position of every crossing and its coefficient set under the set
       map, ``EB_TAG_SETS_ON``
   * - FN-CS-02
     - settled positions: cleared at every disruption, set after a crossing of
       position 0 or 255
   * - FN-CS-03
     - restart of the positions by a new set map or a pattern commit with a
       limit nonzero
   * - FN-CS-04
     - gate start held at a boundary without settled positions while a limit is
       nonzero, and started at the next settled one
   * - FN-CS-05
     - coefficient sets: train positions across wraps, pattern commits, BCRs and
       reset, the set map with limits zero, equal and out of order, four sets
       per channel, the set of the central crossing in the event header
   * - FN-CS-06
     - commits of the limits, the set coefficients and the pattern, the mixed
       crossings around them, the restart of the positions and the setup
       change for the correction, the settled flag, the set-block registers
       and their SLVERR words
   * - FN-OS-01
     - oversampled mode, time estimate: ``t`` rounded and limited to -8..+8,
       each condition that leaves a crossing untimed, the time word
   * - FN-OS-02
     - oversampled mode, partner identification: taken from the primary
       through the partner's own mask and veto counter, one counter for both
       modes
   * - FN-OS-03
     - oversampled mode, commits: the mode of a crossing, the setup change of
       the partner channels, sums, frame flag, rate meters and event header
   * - FN-OB-01
     - trigger objects: seeds over the grid of jet elements with the tie rule
       and the grid edges, cluster ET of the 3 by 3 window, saturation, at
       most 8 objects a column
   * - FN-OB-02
     - object lanes: count, slots in row order, flags, and the header, CRC and
       not-valid rule of the other lanes, objects of crossing ``n`` in the frame
       of ``n``
   * - FN-OB-03
     - ``SEED_THRESHOLD``: shadow register, new value for the objects of the
       commit crossing on, reset value 0
   * - PF-01
     - latency: ET no later than 8 crossings after its peak sample's input word
   * - PF-02
     - readout throughput: no accept lost, busy on under 1 % of crossings
   * - PF-03
     - efficiency, unsaturated pulses: at least 99.5 %
   * - PF-04
     - efficiency, saturated pulses: at least 99 %
   * - IV-01
     - at most one identification per channel inside the veto window
   * - IV-02
     - every accept yields exactly one event, in accept order
   * - IV-03
     - frame content belongs to the crossing in its header

Test cases
----------

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Content
     - Requirements
   * - ``ram_1r1w``, ``ram_1p``
     - RAM wrappers against their own models, masked writes, both mappings
     - FN-AL-01, FN-RO-01
   * - ``ram_1r1w_collision``
     - a same-word read and write in one cycle makes the bound assertion fire
       (expected to fail)
     - FN-AL-01
   * - ``crc16_step``
     - CRC step against ``binascii.crc_hqx`` vectors
     - FN-FM-01
   * - ``fir``
     - filter against an independent model, every drop, full-range
       coefficients, clip, masks, commit in mid-pulse
     - FN-FI-01, FN-RG-02
   * - ``ped``
     - subtraction, tracker on empty crossings, load at commit
     - FN-PD-01
   * - ``satdecide``
     - peak, saturation, decision and calibration together, flat top, adjacent
       pulses, veto windows, saturation after reset
     - FN-ID-01, FN-ID-02, FN-ID-03, FN-CA-01, IV-01
   * - ``timing``
     - BCR rules, accepts and ECR, test pulses, test-pulse settings
       committed while a sequence is armed or requested in the commit cycle,
       also at a first BCR, commit and hold-off, bunch pattern, train
       positions, sets and the settled flag over random patterns, set maps,
       commits, realignments and resets
     - FN-TM-01 to FN-TM-04, FN-RG-02, FN-CS-01 to FN-CS-03
   * - ``align``
     - lock, skew sweep 0 to 14 with the collision assertion, coarse delay,
       parity masking and clear
     - FN-AL-01 to FN-AL-03
   * - ``frame_large``, ``frame_small``
     - sums and frames against an independent model on both builds, distinct
       energy per channel and crossing
     - FN-SU-01, FN-FM-01, FN-FM-02, IV-03
   * - ``regs``
     - every register's reset value, access and SLVERR, byte strobes, hold-off,
       reset in mid-access
     - FN-RG-01, FN-RG-02, FN-RS-01
   * - ``readout``, ``readout_q4``, ``readout_small``
     - every event beat against an independent model, overflow runs with ECR
       and test pulses, long stalls, windows 1 to 7, zero suppression
     - FN-RO-01 to FN-RO-05, IV-02
   * - ``spy``, ``spy_lost_write``
     - spy recording, triggers and read-out, playback with colliding writes;
       the second run plants a lost write and must fail
     - FN-AL-03

.. list-table:: Top-level tests, each on both builds (``NAME_small``, ``NAME_large``)
   :header-rows: 1

   * - Test
     - Content
     - Requirements
   * - ``smoke``
     - configure, commit, BCR, pulses on every lane, every frame word and event
       checked
     - FN-FM-01, FN-RO-01
   * - ``random``
     - constrained-random pulses, settings, skews, parity errors, lane loss,
       ECRs, flag clears, accepts and TREADY, and a reset with an AXI access and
       an accept in the first cycle after it; PED_VALUE and PED_AVERAGE reads,
       SPY_DATA reads of sample rings frozen by ``COMMAND.spy``, and every tenth
       step a backlog (see Status reads and busy)
     - all FN, FN-RS-01
   * - ``reset``
     - resets of one to five cycles at random points in traffic, alone or with
       an AXI write, a read and an accept posted in reset that land in the first
       cycle after it
     - FN-RS-01, FN-RO-04
   * - ``reset_points``
     - reset of ``k + 1`` cycles asserted in cycle ``k`` (0 to 4) of an AXI
       write, an AXI read and an event on the stream; afterwards a write, a read
       and an event complete normally (the register unit test does the same for
       the first 10 cycles of a write and a read)
     - FN-RS-01
   * - ``reset_pulse``
     - one-cycle reset pulses with BVALID, RVALID and TVALID held, an accept
       queued and ``irq`` high. The ports must stay closed for three cycles
       while ``irq`` and the frame header in them follow the units, then the
       lanes are zero up to ``T0(1)``, ``busy`` is high and ``irq`` low. A write
       and a read posted right after the pulse complete once the ports open and
       the write reads back. An accept in a closed cycle leaves no event, and
       one in the first open cycle leaves exactly one (design review R15)
     - FN-RS-01, IV-02
   * - ``flat_top``
     - a flat-topped pulse with two equal filter outputs peaks on the first
     - FN-ID-01
   * - ``sat_edges``
     - saturation in the first crossing after reset and at the orbit wrap
     - FN-ID-02
   * - ``adjacent``
     - pulses in adjacent crossings
     - FN-ID-03, IV-01
   * - ``parity_fir``
     - a parity error at each of the five positions of a filter window, then the
       unmask after a clear (positions n-3 and n+3 of the identification mask
       are covered by ``satdecide``)
     - FN-AL-02, FN-ID-03
   * - ``write_burst``
     - a register write landing mid-orbit during an accept burst
     - FN-RG-02, FN-RO-02
   * - ``commit_pulse``
     - coefficient and pedestal commits in mid-pulse, mixed crossings
       bit-exact
     - FN-RG-02
   * - ``switch_all``
     - every channel of every slice switches at one boundary
     - FN-RG-02
   * - ``commit_first_bcr``
     - a ``COMMIT`` handshake in the cycle before the first BCR after reset,
       in the cycle of that BCR and in the cycle after it, each after its own
       reset, with new channel settings, bunch pattern, set map and readout
       settings, pulses and accepts. The first commits at the boundary that
       the BCR makes and the other two one orbit later. The run fails unless
       the ports show the handshake and the BCR in the wanted cycles, and it
       counts the frames before and from the commit boundary with their commit
       and empty flags
     - FN-RG-02, FN-TM-01, FN-TM-02
   * - ``commit_in_clear``
     - a ``COMMIT`` write in the first cycle after reset and at four points of
       the bunch-pattern clear, each after its own reset: the handshake lands
       in its planned cycle, ``COMMIT`` reads pending during the clear, and the
       commit takes effect at the first boundary after the clear (commit flag
       of the frame headers, the new orbit length, seed threshold and readout
       window at the ports)
     - FN-RG-02, FN-RS-01
   * - ``lost_first``
     - after every reset, accepts whose oldest rows are crossings -1, 0 and 1,
       with no first BCR, a first BCR in phase 14, one that cuts its crossing
       short and one in phase 0, and readout windows committed at the BCR
       boundary. Only the window that reaches before crossing 0 carries the
       data-lost flag
     - FN-RO-04, FN-RS-01
   * - ``table_addr_meet``
     - a ``TABLE_ADDR`` write that lands while a ``TABLE_DATA`` read or write
       waits for its response. The access and its step of ``x`` come first, so
       ``TABLE_ADDR`` then reads as written, and a write of some byte lanes only
       merges with the stepped address. Covers the increment bit set before,
       after and in both, channels of each build, and 24 random rounds with the
       write placed 0 to 14 cycles after the AR handshake. Every read value and
       ``TABLE_ADDR`` after every access are checked against the model
     - FN-BC-04, FN-RG-01
   * - ``spy_addr_meet``
     - a ``SPY_ADDR`` write that lands while a ``SPY_DATA`` read of a frozen
       ring waits. The interface allows either order, so the read must return
       the word at the old address with ``SPY_ADDR`` as written, or the word at
       the written address with ``SPY_ADDR`` one step on. Both words are first
       read alone and checked by the model, which leaves the meeting read open
     - FN-RG-01
   * - ``tp_commit_crossing``
     - a sequence armed by ``COMMAND.tp`` or ``tp_request`` under one
       ``TP_CONFIG.crossing``, with another committed at the next boundary
       ``B``. The pulse comes at the new crossing from ``B`` on (crossing 0 to
       4, 4 to 0, 0 to 6), checked at ``tp_fire``, in the frame header and in
       the event of the internal accept
     - FN-TM-03, FN-RG-02
   * - ``tp_commit_delay``
     - the delay alone committed at ``B``. A pulse at ``B`` books its accept
       with the new delay, while an accept booked before ``B`` keeps the delay
       it was booked with
     - FN-TM-03, FN-RG-02
   * - ``tp_commit_repeat``
     - count and spacing committed one orbit after the first pulse of a
       sequence, which keeps the count it was armed with while every pulse
       sets the wait to the next one from the spacing at its own crossing
       (count 4 spacing 2 with count 2 spacing 3 committed fires in orbits
       ``k``, ``k+2``, ``k+5`` and ``k+8``). Then ``tp_request`` in
       ``T0(B) - 1`` and ``T0(B) - 2``, and ``COMMAND.tp`` with its handshake
       in ``T0(B) - 1`` to ``T0(B) - 3`` or earlier, each with the count
       changed at ``B``: the first pulse and the count follow the request cycle
     - FN-TM-03, FN-RG-02
   * - ``tp_commit_request``
     - ``tp_request`` sampled 1 to 14 cycles before ``T0(B)``, with the crossing
       changed between 0 and 3 at ``B``. The pulse follows the new crossing
     - FN-TM-03, FN-RG-02
   * - ``busy_reset``
     - twelve rounds, each a reset of one to five cycles followed by no BCR or
       by a first BCR in a chosen cycle: the first cycle after reset, phases
       0, 3, 6, 9 and 13, which cut their crossing short, and phase 14, which
       does not, in crossings up to 127 and once in crossing 128. Three rounds
       reset with the stream held and the queue and run FIFO full, and two
       reset again in crossing 60, before the fall. In each, busy must be high
       up to ``T0(n) + 94`` and low from ``T0(n) + 95`` for 30 cycles, where
       ``n`` is 127, or 128 when the BCR cut one of the crossings 0 to 127
       short, and the model must name the same crossing and cycle
     - FN-RO-05, FN-RS-01
   * - ``learn_reset_one``
     - learning on one channel other than 0 with ``k = 1`` and an orbit of 32
       crossings, and a one-cycle reset in each orbit of the gate and twice in
       the install orbit. After each reset the learning registers, the counts
       and ``BUNCH`` read as the model says, and learning runs through an
       install again, followed by pulses and accepts
     - FN-BC-02, FN-RS-01
   * - ``reset_one_traffic``
     - four one-cycle resets under full traffic: learning, test pulses,
       compressed readout with accepts and back-pressure and an event in
       flight, the spy armed, a commit pending and the oversampled mode set.
       A write, a read and an accept wait for the first cycle after each reset,
       and the reset values and every frame, event and register read after it
       are checked against the model
     - FN-RS-01, FN-RO-06, FN-BC-02, FN-TM-03, FN-OS-03
   * - ``bcr``
     - BCR in the wrong phase and at the wrong crossing
     - FN-TM-01
   * - ``overflow``
     - TREADY held low while accepts continue: runs, full run FIFO, lost and
       data-lost events, counters, interrupt, clears
     - FN-RO-03, FN-RO-04, IV-02
   * - ``overflow_fill``
     - TREADY held low from an idle readout, twice: the output stage, the
       descriptor slots and the queue take exactly 33 accepts and the 34th
       overflows
     - FN-RO-03
   * - ``overflow_alternate``
     - queue full, 24 test-pulse accepts from the sequencer each between
       physics accepts (some in the cycle of the internal accept), a request
       while the sequence runs: 49 runs, nothing lost
     - FN-RO-03, FN-TM-03
   * - ``overflow_ecr_wrap``
     - an open run, then 256 ECRs (and once 256 with the accept in the cycle
       of the last): the accept starts a run of its own with number 0
     - FN-RO-03, IV-02
   * - ``overflow_commit``
     - readout settings committed and ECRs while runs wait, accepts in the
       last cycle before and the first cycle of the commit crossing, clamped
       settings in the header
     - FN-RO-03, FN-RG-02
   * - ``overflow_limit``
     - 64 runs waiting: accepts that can join the newest run still do (also
       after a commit of the same stamped settings), a lost test-pulse accept,
       lost accepts after it, the pending flag after a sticky clear,
       LOST_COUNT, and busy from the run FIFO alone
     - FN-RO-03, FN-RO-04
   * - ``test_pulse``
     - test-pulse sequences and their internal accepts
     - FN-TM-03
   * - ``registers``
     - register map, reset values, access types, clamping
     - FN-RG-01
   * - ``pedestal``
     - pedestal tracker through the block, with PED_VALUE and PED_AVERAGE reads
       of random channels in every orbit, SPY_DATA reads of result rings and
       one backlog
     - FN-PD-01
   * - ``random_busy``, ``pedestal_busy``
     - the ``random`` and ``pedestal`` runs again (``+STATUS_BUSY=1``), with
       busy compared on every edge where the reset rule or the level, queue
       and run FIFO rules settle it; the busy level is drawn below
       half an event so that it switches while each event streams out, and a
       run fails unless busy was compared both high and low
     - FN-RO-05
   * - ``rate_meter``
     - rate meters at thresholds 0, 1, 300 and 1023 with gates of 1, 2, 1 (as 0)
       and 3 orbits, every channel's RATE read in every orbit once whole gates
       have passed since the commit
     - FN-RG-01
   * - ``playback``
     - playback memory loaded over AXI4-Lite and committed
     - FN-AL-03
   * - ``orbit_length``
     - orbit-length commit and relock
     - FN-TM-01, FN-RG-02
   * - ``latency``
     - measured cycles from the input word of each peak sample to its ET word
       and to the frame header, every channel, after reset, after a commit and
       after a reset in mid-run
     - PF-01, FN-FM-02
   * - ``throughput``
     - the throughput target run (see below)
     - PF-02, FN-RO-05
   * - ``throughput_comp``, ``throughput_incompressible``
     - the throughput run with compression on, and a shorter one on raw codes
       drawn at random (see Throughput)
     - PF-02, FN-RO-05, FN-RO-06
   * - ``comp_windows``
     - compressed events of every window with and without zero suppression,
       two accepts each, on random and saturated pulses
     - FN-RO-06
   * - ``comp_masked_saturated``
     - software-masked channels, so records carry the mask bits, and saturated
       pulses whose flat tops give records at 16383, windows 7 and 4
     - FN-RO-06, FN-AL-02
   * - ``comp_extremes``
     - raw codes set on single channels for 16 crossings: steps of +16383 and
       -16383, full-scale swings that only the verbatim form carries, flat
       tops at 16383, swings of 1 that tie options 0 and 1, and swings of
       ``2^k`` that make option ``k`` the shortest for every ``k`` from 2 to 13,
       in eight events of windows 1, 2, 3, 5 and 7 with and without zero
       suppression
     - FN-RO-06
   * - ``comp_empty``
     - compressed events without records: zero suppression with no channel
       passing, overflow events of a stream held from idle, and data-lost
       events of accepts in the first crossings after a reset
     - FN-RO-03, FN-RO-04, FN-RO-06
   * - ``comp_commit_burst``
     - compression committed in the middle of a burst of accepts three
       crossings apart (an orbit of 160 crossings) that the held stream turns
       partly into overflow runs, then turned off under 50 % TREADY. The form
       changes exactly twice in accept order, and overflow events come in both
       forms
     - FN-RO-03, FN-RO-06, FN-RG-02
   * - ``comp_stall_verbatim``
     - TREADY held low for 300 and 45 cycles in the middle of events of window
       7 whose raw codes are drawn at random, so that many records go verbatim
     - FN-RO-06
   * - ``comp_reset``
     - traffic at the target load with compression on: a reset in the middle
       of a compressed event with an AXI4-Lite access and an accept in the
       first cycle after it, a reset alone, and a reset in an event followed by
       a write and a read of READOUT_CONFIG in the first cycle after it
     - FN-RO-06, FN-RS-01
   * - ``efficiency_unsat``, ``efficiency_sat``
     - the efficiency target runs (see below)
     - PF-03, PF-04
   * - ``reset_cycles``
     - reset of one to three cycles asserted in each of the first 20 cycles of
       an AXI write, an AXI read and an event, with BREADY, RREADY and TREADY
       low; after each reset a write and a read-back complete normally
     - FN-RS-01
   * - ``readout_settings``
     - every window with and without zero suppression, pre-samples 0 to 6, and
       an ECR on its own after the accepts of each setting
     - FN-RO-01, FN-TM-04
   * - ``pattern_access``
     - partial bunch-pattern writes and reads in each phase of the crossing
       that prefetches the next pattern word and in the last crossing of the
       orbit, and a write during the copy-back after a commit
     - FN-TM-02, FN-RG-01
   * - ``pattern_read_holdoff``
     - bunch-pattern reads posted in the clear after reset, in the cycle after
       a commit boundary and 140 cycles after one, each of a word that the
       clear or the copy-back changes; the address must be taken as fast as
       that of a plain register read and RVALID must not rise before the model
       ends the hold
     - FN-TM-02, FN-RG-02
   * - ``axil_stall``
     - single-byte writes into every writable word of a channel and a lane
       block of each slice, each read back, with BREADY and RREADY low in three
       cycles of four
     - FN-RG-01
   * - ``parity_window``
     - a parity error at each of the seven positions of the identification
       window, spread over every channel of a slice, then the unmask after a
       clear
     - FN-AL-02, FN-ID-03
   * - ``overflow_kinds``
     - test-pulse accepts with the stream stalled: one sent normally, one
       queued until its window is lost, one counted in an overflow run
     - FN-TM-03, FN-RO-03, FN-RO-04
   * - ``overflow_lost``
     - an ECR with every overflow accept while the stream is stalled, so that
       64 runs fill the run FIFO and later accepts are lost
     - FN-RO-03, FN-TM-04
   * - ``cycle_counts``
     - measured cycles of AXI4-Lite accesses, of the hold-off, and of empty and
       full events at 100 % TREADY
     - FN-RG-01, FN-RO-01
   * - ``bunch_learn``
     - learning over channels with gaps in the mask and a wrap past the last
       channel (``k = 1``), apply set before the first install, the train
       baseline on, one channel clamped at 4095 and one at -4096, a table
       read-back, then pulses and accepts on the corrected channels and a stop
       in mid-gate; ``LEARN_STATUS``, the counters and ``BUNCH`` read every
       orbit
     - FN-BC-01, FN-BC-02
   * - ``bunch_renumber``
     - a BCR restarts the crossing numbers while one channel installs and the
       next collects its first orbit, and another in the second orbit of a
       gate; three discards, installed bits cleared, then a whole round,
       ``STICKY.learn_discard`` with its interrupt, its clear and the counter
       clear (design review R16)
     - FN-BC-03, FN-TM-01
   * - ``bunch_length``
     - orbit-length commits (40 to 56 to 44 crossings, the front end following)
       at the boundary that opens an install orbit and at the one that closes
       it, then the table read at the longer length (R17)
     - FN-BC-01, FN-BC-03
   * - ``bunch_setup``
     - a coarse delay committed on an installed channel, a commit of the values
       in force, coefficients doubled in mid-gate of ``k = 2``, ``k`` changed
       in mid-gate, a pedestal load and a pedestal set-up in later gates (R18)
     - FN-BC-01, FN-BC-03
   * - ``bunch_taint``
     - three test pulses in consecutive gates and playback committed in
       mid-gate, ``STICKY.learn_discard`` and ``irq`` (R19)
     - FN-BC-03, FN-TM-03
   * - ``bunch_table_meet``
     - software fills the other two channels of a table word while its first
       channel installs in every orbit, and writes the installing entry itself
       from two crossings before its crossing number to nine after, each read
       back three crossings later
     - FN-BC-04
   * - ``bunch_reset``
     - reset in an install orbit, then the registers, the table as the reset
       left it, and learning again
     - FN-BC-02, FN-RS-01
   * - ``bunch_first_orbit``
     - ``LEARN_MASK`` and ``LEARN_CONFIG.enable`` written in the first open
       cycles after a reset, so that a gate starts at the first crossing after
       reset and ``LEARN_STATUS`` names it in that orbit; the first BCR
       discards it, and both channels install once the lanes lock
     - FN-BC-02, FN-BC-03, FN-RS-01
   * - ``bunch_table_fill``
     - software fill of every crossing number of a channel with auto-increment,
       byte strobes, the install command and a commit, read-back, frames with
       the correction, reads in a commit hold-off, the wrap from 4095 to 0 and
       SLVERR for a channel that the build lacks
     - FN-BC-01, FN-BC-04
   * - ``sets_setup_installed``
     - sets 1 to 3 of a channel that is installed and applying, but does not
       learn, committed while another channel learns: its installed bit clears
       at that boundary and its correction stops, the other gate goes on; the
       values in force committed again with the install armed, then ``a4`` of
       set 3 alone; sets of the learning channel in mid-gate discard its gate
       (design review R22)
     - FN-BC-01, FN-BC-03
   * - ``sets_settle_gate``
     - with a nonzero limit: no gate at the boundary of a realigning BCR and
       one at the next; a pattern without empty crossings holds the gate start
       until the positions reach 255; a limits commit and a pattern commit at
       the end of an install orbit (two discards, every installed bit cleared);
       a pattern commit with every limit zero restarts nothing. ``LEARN_STATUS``
       with its settled bit, the counters and ``BUNCH`` read every orbit (R20)
     - FN-BC-02, FN-BC-03
   * - ``sets_ring_overwrite``
     - the set field of event headers for central crossings in every set,
       zero-suppressed events without records, and with the stream held,
       queued accepts whose windows are overwritten (data lost, set field 0)
       right after events that are still intact; the testbench tracks the
       train positions itself and checks the field and the model's positions
     - FN-RO-01, FN-RO-04
   * - ``efficiency_bunch``
     - the efficiency target on a train baseline (see below)
     - PF-03, FN-BC-01, FN-BC-02
   * - ``efficiency_sets_unsat``, ``efficiency_sets_sat``
     - the efficiency targets with four coefficient sets (see below)
     - PF-03, PF-04
   * - ``top_smoke`` (own testbench)
     - reset values at every port, a few accesses, lock, one pulsed channel
       through the frames, and every beat of three events (two of them queued
       together) against words worked out from the stimulus, with no unknown
       control output or lane bit after the reset, on the RTL and on the
       synthesized netlist of the small build started from unknown values
     - FN-RS-01, FN-FM-01, FN-RO-01, FN-RO-02
   * - ``crosscheck`` (script)
     - the model's filter against ``scipy.signal.lfilter`` and its CRC against
       ``binascii.crc_hqx``
     - FN-FI-01, FN-FM-01
   * - ``model_selftest`` (program)
     - the model's record code on the worked example of the interface, the
       rule for ``W`` of 1, ties, the largest differences, the length bound and
       round trips of 2,000 random events
     - FN-RO-06
   * - ``comp_crosscheck`` (script)
     - ``comp_extremes`` on the small build with the model's dump of every
       compressed event, which ``dv/scripts/comp_decode.py`` decodes from the
       interface text alone and compares with the uncompressed event that the
       model expects for the same accept; it also checks the option rule,
       the record count and the padding
     - FN-RO-06
   * - ``learn_crosscheck`` (script)
     - ``bunch_learn`` on the small build with the model's dump of the learned
       table, which ``dv/scripts/learn_crosscheck.py`` recomputes with NumPy
     - FN-BC-02
   * - ``sets_random``
     - random orbit length and trains of random length, trains through crossing
       0, a pattern without gaps long enough to reach position 255, random
       limits (zero, equal, out of order, near 255), four distinct random sets
       per channel, pulses and accepts, commits of the limits, the pattern and
       the sets alone and together, and the set-block registers with their
       SLVERR words and byte strobes
     - FN-CS-05, FN-CS-06
   * - ``sets_limits_commit``
     - limits commits inside a train that runs through crossing 0, alone and
       with new coefficients of every set, to zero, to equal limits, to the
       limits in force, and out of order; accepts on the crossings around each
       boundary
     - FN-CS-06
   * - ``sets_pattern_commit``
     - pattern commits with crossing 0 inside a train, the same pattern written
       again, limits to zero and a pattern commit under them, then both
       together, with learning on three channels and its status read
     - FN-CS-06, FN-BC-03
   * - ``sets_reset_train``
     - resets of four cycles and of one cycle inside a train, then limits at
       150, 200 and 250 over the climb of the positions from 1 after reset,
       which the testbench also checks in the model
     - FN-CS-05, FN-RS-01
   * - ``sets_realign_train``
     - realigning BCRs from inside a train into a filled and into an empty
       crossing 0, with learning on three channels and its status read
     - FN-CS-05, FN-BC-03, FN-TM-01
   * - ``sets_first_bcr``
     - 15 rounds of one reset each, in which a set map, four sets per channel
       and playback of nonzero samples on every channel commit at the first
       wrap of the free-running crossing number, and the first BCR then falls
       in crossing ``m`` in a phase from 0 to 14 drawn without repeats (0 to 13
       cut it short). The pattern keeps the trains running across the BCR and
       the limits put ``m`` to ``m + 3`` into at least three different sets.
       Accepts aim at central crossings ``m - 2`` to ``m + 6``, so the events
       carry the rows ``m - 3`` to ``m + 6``. The test fails unless the model
       predicts every sample word in those events up to ``m + 2`` masked with
       its played-back raw code and every later one unmasked, the events of
       ``m + 1`` to ``m + 4`` and the frames of ``m + 1`` to ``m + 6`` were
       compared in every round, its own peak bits of ``m + 1`` to ``m + 4``
       agree with the model's, and in most rounds giving ``y[m+1]``,
       ``y[m+2]`` or ``y[m+3]`` the set of a neighbouring crossing would move
       one of those peak bits
     - FN-CS-05, FN-TM-01, FN-RS-01
   * - ``sets_crosscheck`` (script)
     - the model's train positions, sets and settled flags against the rules
       worked out in ``dv/scripts/sets_crosscheck.py`` over random patterns,
       limits, commits, realignments, orbit lengths and resets
     - FN-CS-05, FN-CS-06

.. list-table:: Oversampled mode
   :header-rows: 1

   * - Test
     - Content
     - Requirements
   * - ``subtime`` (unit)
     - ``eb_subtime`` and the time word of ``eb_cal`` against the exact rule of
       the interface, with every row of its examples table, halves of both
       signs, the limit, ``D <= 0``, clipped values, set and correction
       changes, each saturation input, a one-cycle crossing and reset
     - FN-OS-01
   * - ``pair_decide`` (unit)
     - an even and an odd ``eb_decide`` joined by the link, the mode-commit
       example of the interface, a one-cycle crossing after a BCR, random runs
       against a model of the pair
     - FN-OS-02
   * - ``bunch_ped_odd`` (unit)
     - a mode commit as a setup change of every channel of an odd slice, and of
       none in an even one
     - FN-OS-03, FN-BC-03
   * - ``subtime_crosscheck`` (script)
     - the model's ``t`` against the floating-point parabola vertex in NumPy on
       the examples, a sweep of small values, random 16-bit values and halves
     - FN-OS-01
   * - ``os_random``
     - pulses at random phase on every primary, late lane held back a crossing
       on the small build, every time word rebuilt by the testbench from the
       sample words
     - FN-OS-01, FN-OS-02
   * - ``os_saturated``, ``os_primary_saturated``, ``os_clip``,
       ``os_d_nonpositive``
     - saturated pulses, a saturated late sample alone, a saturated on-time
       pulse alone, clipped filter outputs in ``a``, ``b`` and ``c``, and
       ``D <= 0``, each counted as the reason of untimed words
     - FN-OS-01
   * - ``os_late_errors``
     - software mask, parity errors and a lost late lane, ``mid'`` at the ends
       of each masked range, the primary unchanged
     - FN-OS-01, FN-AL-02
   * - ``os_skew``
     - late lanes at 14 and 15 cycles, and late words a crossing later with the
       partner's coarse delay one smaller
     - FN-OS-01, FN-AL-01
   * - ``os_set_change``, ``os_corr_one``, ``os_filter_commit``
     - a set change between ``n-1`` and ``n``, the correction on one channel
       of a pair, and a coefficient commit that mixes old and new values
     - FN-OS-01, FN-CS-05
   * - ``os_mode_commit``, ``os_veto_train``
     - commits in both directions with pulses around the boundary, the
       example of the interface, and a primary candidate every second crossing
       after the commit
     - FN-OS-02, FN-OS-03
   * - ``os_reset``, ``os_first_bcr``
     - a reset in traffic in oversampled mode, and the mode committed before a
       first BCR that cuts a crossing to one cycle
     - FN-OS-03, FN-RS-01
   * - ``os_ring_overwrite``
     - events with the mode bit next to rows overwritten in the other mode
     - FN-OS-03, FN-RO-01

A monitor runs in every oversampled test. It follows the mode of every
crossing and fails the test when a channel is identified twice inside a veto
window, or when in an oversampled crossing a partner with ``mid'`` clear
differs from its primary outside the crossings that the interface allows after
a mode-setting commit. It also checks the format of every time word and flag 4
of every frame at the ports.

.. list-table:: Trigger objects
   :header-rows: 1

   * - Test
     - Content
     - Requirements
   * - ``cluster_crosscheck`` (script)
     - the model's objects against a NumPy search over shifted views of the
       padded grid, on random maps of one and four columns whose values make
       ties, plateaus, 0, 4095, ``T`` and ``T + 1`` frequent, with thresholds
       0, 4094 and 4095 among the random ones, and the example of the
       interface with its payload words 0x2300, 0x7828 and 0x03C0
     - FN-OB-01, FN-OB-02
   * - ``cluster_maps``
     - random maps on every channel, threshold 1500, values drawn from a few
       per map or from the whole range
     - FN-OB-01, FN-OB-02
   * - ``cluster_shapes``
     - plateaus of two and three elements in a column, along a row and on
       diagonals, the bent plateau of the interface example and its mirror
       image (one seed), seeds on every corner and edge, 0 to 8 seeds in a
       column, 8 in each of two columns (also saturated), saturated elements
       inside and just outside windows, the largest unsaturated window sum
       (36,788), values at ``T`` and ``T + 1``, and ``T = 4095``. The small
       build takes the one-column counterparts
     - FN-OB-01, FN-OB-02
   * - ``cluster_commit``
     - ``SEED_THRESHOLD`` from 600 to 1200, written and committed between
       accepts, with one map in crossings ``B - 3`` to ``B + 2`` that loses
       three seeds a column at ``B``
     - FN-OB-03, FN-RG-02
   * - ``cluster_masked``
     - software-masked channels and parity errors inside windows
     - FN-OB-01, FN-AL-02
   * - ``cluster_oversampled``
     - oversampled mode with late samples on every partner channel, which the
       elements leave out
     - FN-OB-01, FN-OS-03
   * - ``cluster_reset``
     - resets of three, one and two cycles with maps and accepts in flight. A
       ``SEED_THRESHOLD`` read posted in the first reset starts in the first
       cycle after it and returns 0, a write posted in the second is committed
       by the setup that follows, and after the third, with no access, the
       objects use the reset value 0
     - FN-OB-03, FN-RS-01

The cluster tests leave the channel registers at their reset values (``a2 = 1``,
slope 256) and run without noise on a zero pedestal, so the tower ET of a
crossing is its raw code when the samples of the crossings on either side are
zero. With ``VETO`` at 0 a map can use every second crossing, or alternate
towers of each element in consecutive crossings. The testbench splits every
element of a map into towers at random (4095 comes from one tower at 1023),
and a masked, parity-flagged or partner channel gets a large decoy code that
would change the seeds if it were summed. Once the model has processed a
crossing, the test compares its jet elements, the threshold in force and the
count and slots of every column with the map and with its own search of the
seed rule, and for the shapes also with seed rows worked out by hand. It also
holds the object lanes of each map's frame at the ports to the payload packed
from its own search, except flag bits 3 and 1, and the scoreboard compares
every word of the object lanes with the model.

The skew sweep with the collision assertion (R4) and the bunch-pattern cases
(R3) run in the ``align`` and ``timing`` unit tests, and the top-level tests
draw random skews. Arm and trigger in one write and the accept and test-pulse
triggers of the spy are tested in the ``spy`` unit test only.

The bunch tests turn on a baseline in the ADC model that follows the crossing
number of the front end, so it repeats every orbit and moves with a realigning
BCR or a new orbit length. Trains of 10 crossings start at crossing 3 with gaps
of 6. Along a train the level rises by 5/16 of its distance to 30 counts every
crossing, and in a gap it falls by 4/16 of its distance to -4 counts. Every
orbit starts from -4 counts, as after an abort gap, and each channel scales the
pattern by its own factor from 40 to 160 %. The baseline is off in every other
test. The testbench also checks the response of every ``TABLE_DATA`` access,
which must come at most 32 cycles after its handshake. A bunch test fails when
the model checked none of the register bits that it reads, when no
``LEARN_STATUS`` read was checked in full while no gate collects (channel and
orbit must then read 0), or when the installs, discards or frames that it was
written for did not happen.

The sets tests aim accepts at the crossings around every commit boundary and
realignment, at every other change of set and at the latest crossing of each
set in every orbit, so the result words of mixed crossings are compared in
events as well as in frames. A sets test fails when a set from 1 to 3 was never
used, when no event with records had a central crossing of each of them, or
when the commits, trains and realignments that it was written for did not
happen where it wanted them.

Compressed events are checked twice by the scoreboard. The model decodes every
compressed event with its own decoder, from the header's window and
zero-suppression bit and the record count of the trailer, and holds the
decoded records to the uncompressed event of the same accept, with the same
rules as an uncompressed event. It then codes the expected records of that
accept itself and compares the result with the record beats bit for bit, the
padding and the beat count included. Words that the model leaves free (the
crossing of the first BCR, a result word that depends on a table write) are
taken from the decoded event for the second comparison, so only the code is
judged there. The model holds every event to format version 4.

On every edge of every top-level test the testbench checks the ports against
the reset timing of the interface. AWREADY, WREADY, ARREADY, BVALID, RVALID and
TVALID must be low while ``rst_n`` or a stage of the reset tree is low, and the
lanes, ``busy``, ``irq`` and ``tp_fire`` are compared with the model, which
runs the units on for two cycles after ``rst_n`` falls. ``busy`` must be high
from the first cycle after reset up to its fall after the 128th counted
crossing, and low on the edge of that fall when the readout has been empty for
8 cycles and BUSY_CONFIG has no level or queue setting of 0. Strobes that a test
posts during a reset wait for the first open cycle, and a test can also force a
strobe into a closed cycle, where it must be ignored.

Status reads and busy
~~~~~~~~~~~~~~~~~~~~~

The interface fixes what PED_VALUE, PED_AVERAGE, RATE, SPY_DATA and busy show
but not the cycle in which a change becomes visible, so the model checks each
of them against every value that an allowed timing gives. It does so once the
crossings around the access have been processed, so a mismatch is printed a
few crossings after the read.

.. list-table::
   :header-rows: 1

   * - Value
     - Accepted by the model
   * - PED_VALUE, PED_AVERAGE
     - ``p`` or ``a`` before or after the update of any crossing from 6
       crossings before the AR handshake to the crossing of the R handshake
   * - RATE
     - the count of a gate of whole orbits, with one latency of 0 to 15
       crossings between a crossing and the boundary that closes its gate, and
       one phase of the gate grid after each change of gate length; the latency
       and phase are narrowed by every read and must fit all of them. A gate is
       copied between its boundary and 11 crossings later. Gates that start
       within the longer of the old and new gate length after a RATE_CONFIG
       commit, a forced crossing 0 or a reset are not compared
   * - SPY_DATA
     - a trigger by command or accept marks the crossing shown 6 cycles before
       to 15 cycles after the edge that sees it (``tp_fire`` marks exactly the
       crossing of the interface example); 0 while the ring may still be
       recording
   * - busy
     - high before the fall after reset, ``T0(n) + 95`` of the 128th counted
       crossing ``n``, which is exact. After it, high where the derandomizer
       fill is surely at least the level, the queue surely holds at least the
       queue setting or a run surely waits, low where none of them can hold,
       each for 9 edges running (busy may lag these conditions by 8 edges); a
       new BUSY_CONFIG applies from the commit crossing

The fill is bounded from the stream in derandomizer words. An event with
records reserves its groups from its first valid beat at the latest and from
its accept at the earliest. A group surely leaves the count once the beat with
its last halfword has left, because the output stage may still be loading it
while its first beats go out. It surely stays in the count while two earlier
groups still have halfwords waiting, because both record buffers are then in
use.

A queue entry or run surely still waits when the derandomizer cannot yet have
had room for it, or when it lies more than 18 items beyond the last completed
one. That is the output stage, the 16 descriptor slots and one more, because
the output stage may let go of an item while its trailer waits for the port.

In the small build an event may load both of its groups into the record
buffers as soon as it starts, so the fill never proves busy high there. The
``random`` and ``pedestal`` tests therefore add backlogs: TREADY is held low
while BUSY_CONFIG.queue + 19 accepts arrive three crossings apart, and for two
crossings after the last. With 18 items ahead of them, at least
BUSY_CONFIG.queue + 1 queue entries then surely wait, or a run opens once the
queue is full.

Formal proofs (``make formal``) cover IV-01 on ``eb_decide``, IV-02 on
``eb_accept_queue`` with a four-deep queue and across the whole readout, and
IV-03 on ``eb_frame`` with four slices, and the bit order of compressed
records across the encoder and packer. The same properties are bound as
concurrent SVA in every simulation.

The oversampled mode has bound checkers of its own. In odd slices they hold
the division of ``eb_subtime`` stage by stage against ``floor(8|N|/D)``, the
rounded ``t`` against the interface's formula and its range of -8 to +8, and
the time word's zero fields, its time field against ``id'`` and its tower slot.
They also hold every partner identification of an oversampled crossing to one
of its primary, and the jet elements and total of ``eb_sum`` to sums that
leave the odd slices out. Each of these properties was made to fire by a fault
planted in a scratch copy of the RTL. ``dv/sva/plants.tsv`` lists the faults
with the unit test that runs each and the properties that must fire, and
``make sva-plants`` runs them again.

IV-02 across the readout
~~~~~~~~~~~~~~~~~~~~~~~~

The readout proof uses the smallest build that ``eb_readout`` elaborates
(``NUM_SLICES = 2``), a four-deep queue and a four-deep run FIFO. The pipeline
memory and derandomizer read data are free values and TREADY is free. Accepts
are numbered as the timing unit numbers them, and their stamped settings are
limited to the values left after clamping. The inputs that steer the copy
engine's choices (crossing index, reset history, derandomizer room) are free as
well, so every mix of copied, data-lost and overflow events is covered.

A proof over the whole of ``eb_readout`` at once did not finish: k-induction
had to sum run counts over the queue and the 16 descriptor slots, and the
solver gave no answer within 10 minutes. We therefore split the readout at the
descriptor interface between the copy engine and the output stage, where every
item of accept order becomes one descriptor:

* ``eb_readout_front`` (accept queue and copy engine, wired as in
  ``eb_readout``): every admitted accept reaches exactly one descriptor, in
  accept order, with its own event number, ECR count, crossing (zero for a
  run) and stamped settings, and a run's descriptor counts exactly the accepts
  that joined it. An overflow or data-lost descriptor carries central index
  and set zero. No descriptor is pushed without an item in flight, and at
  most ``QUEUE_DEPTH + RUN_DEPTH + 1`` items are in flight.
* ``eb_event_out`` (descriptor FIFO, sequencer and packer): every descriptor
  leaves, in push order, as its count of events, and event ``k`` of a
  descriptor carries the first number plus ``k`` in header beat 0 and the
  trailer, with the ECR count, crossing, settings, overflow and test-pulse
  flags, and the descriptor's set in header beat 1. No trailer leaves without an event taken, at most 65,537 events are
  taken and not yet sent, and a trailer always follows two header beats.

The watched accept (or descriptor, and event within it) is picked by the
solver, so each proof holds for all of them. It is followed by the number of
items or events ahead of it, so wrapped event numbers and ECR counts do not
matter. Each half assumes of the other only what the other proves: the back
half assumes that every push of an earlier cycle found a free slot and was well
formed (count not zero, one unless a run, a run neither data-lost nor with a
crossing), and the front half assumes that a free slot stays free until a push
and after reset. The back half assumes it only of earlier cycles, so the two
proofs do not rest on each other in the same cycle, and together they give the
property from the accept input to the trailer beat.

Two more checks run on ``eb_readout`` itself: an unbounded proof that TVALID,
TDATA and TLAST hold until TREADY, and a bounded check of depth 18 of the
end-to-end properties, which only cross-checks the wiring between the halves.
The simulation checker (``dv/sva/eb_readout_order_checker.sv``) states the
same properties for every accept and every descriptor, against lists of the
stamps in flight, and checks the central index of header beat 1 as well.

Compressed records
~~~~~~~~~~~~~~~~~~

The encoder and packer are checked where they meet, with ``advance = !hold``
as the readout joins them. A record is taken when ``in_valid`` and
``advance`` are high, and a code when ``code_valid`` is high and ``hold`` is
low. A beat sends 64 of the bits waiting, or all of them when fewer wait and
``flush`` is high, and every bit past them is zero. The bound checkers in
``dv/sva/eb_comp_checker.sv`` state these properties in every simulation that
holds the two modules:

* Every record leaves the encoder after exactly ``EB_COMP_STAGES`` advances,
  counting the one that takes it. Its length is the one the option rule of
  the interface gives for its samples, and 17 to 140 bits, and its code bits
  past that length are zero.
* While ``advance`` is low, ``out_valid``, ``out_code`` and ``out_length``
  hold, and ``out_busy`` is high while any record is inside.
* The packer sends every bit it takes exactly once, in the order taken. The
  checker keeps the bits in a list and compares each beat with its head,
  padding included.
* At most 204 bits wait, ``hold`` is high exactly when more than 64 wait,
  and ``empty`` exactly when none does. A beat is offered only with bits
  waiting, and one of fewer than 64 bits only while ``flush`` is high.
* ``beat_valid`` and ``beat_data`` hold while ``beat_ready`` is low.

A cover property shows the packer holding with ``beat_ready`` low.

The formal harness ``formal/eb_comp_formal.sv`` proves the same packer
properties and picks one bit of one code when the code is taken. It follows
the bit by the number of bits ahead of it and checks it in the beat that must
carry it. Because the solver picks the bit, the beats carry every bit taken,
in order, with none lost or repeated. It also checks that a due beat (64 bits
waiting, or any bit under a flush) is offered within 2 cycles, so a flush
sends all the bits left. The flush follows the readout's use. It is raised
only when the encoder is empty, held until every bit has been sent, and no
record enters while it is high.

A bounded proof of both modules together did not finish in reasonable time
with the encoder's arithmetic in every step, so the work is split into three
proofs:

* ``pack`` (unbounded): the packer with free codes of 17 to 140 bits, zero
  past their length, held while ``hold`` is high. Helpers tie the packer's
  fill to the harness count, keep its buffer zero behind the fill and the
  picked bit in its place.
* ``handoff`` (unbounded): the encoder feeding the packer, with its codes
  assumed well formed as in ``pack``. It adds the record timing, the held
  outputs and ``out_busy`` of the encoder. A helper ties the encoder's nine
  valid bits to the harness's copy of the pipeline.
* ``codes`` (bounded, depth 11): without that assumption, the codes are 17 to
  140 bits long with zeros past their length. Depth 11 takes the first record
  after reset through all nine stages with no stall. The data registers of
  the encoder have no reset, so the solver starts them at any value, which
  stands for whatever earlier records left there. Every stage loads only when
  ``advance`` is high, so a stall cannot change a code, and ``handoff`` proves
  that the outputs hold through stalls.

The cover task, at depth 14, reaches two records in the packer with
``hold`` high and ``beat_ready`` low, and the encoder full behind it.

Mutants
~~~~~~~

``make mutants`` checks that the tests catch deliberate faults. Each row of
``dv/mutants/mutants.tsv`` is a one-line change to an RTL file, given as old
and new text with the test that must catch it. A row passes when its test
fails with the change and passes without it, or when the mutant is proved
equal to the original. A survivor gets a sharper test or such a proof, and at
most two rows in the whole table may be waived, each with its reason in
``dv/mutants/waivers.tsv``.

The rows are planted in copies of ``rtl/`` under the build folder, never in
the product. ``dv/mutants/plant.py`` puts every row of one simulation build
into a single copy, each behind a select that the run sets with the plusarg
``+EB_MUTANT_ROW=N`` (N is the number of the row's id, so m115 is 115). A
changed condition becomes ``if ((eb_mutant_row == 115) ? |(NEW) : |(OLD))``, a
procedural assignment becomes an ``if``/``else`` of the two whole statements,
and a continuous assignment becomes a ternary of the two right-hand sides.
The reduction OR and the two statements keep every expression at the width it
has in the RTL. A ternary does not, because both arms take the wider width, so
a continuous assignment with a right shift, a division or remainder, a power
or a signed operand is left out. That testbench is then built once, each row
is one run of it, and the unchanged run of each test is the same build with no
select. A row
that plant.py cannot place, or that ``dv/mutants/own_copy.tsv`` names with a
reason, gets a copy of its own with just its line changed, built for it alone.
So does every row of a build whose planted copy fails to build for any reason
but a full disk. A build that runs out of disk space is an error for each of
its rows, never a kill. A survivor is proved on a small folder of its own that
holds the original ``rtl/`` and the copy with the single line changed, because
the proofs read only the RTL. Once every row of a build has its outcome, the
copy and its compiled model are deleted and the logs stay.

``dv/mutants/draw.py`` draws the lines with ``shuf`` from a seed of its own for
each draw, half of them in control logic, and gives every unit of the draw at
least one row. Each fault comes from a fixed list of operators: inverted
condition, swapped comparison or logic operator, swapped ternary arms, dropped
negation, changed reset value or constant, and stuck at zero. The table is
committed before any of its rows runs. A row leaves it only if it no longer
builds or its line is gone, and a later draw only adds rows.

A mutant is proved equal in one of three ways. eqy matches the registers of
both copies by name, but it is never used for a changed reset value. A
sequential miter from a common reset (``dv/mutants/prove_seq.py``) compares the
mutated module, and then the unit under test. Where only the chip around the
unit hides the change, ``dv/mutants/scopes.tsv`` gives a larger top, the units
kept whole and the reason, and every other unit is cut.

Cover points
------------

The cover points of the plan are listed in ``dv/coverage/cover_points.tsv``,
each with its requirement and the measures that count it. A measure is either a
covergroup point of the top-level testbench or of a bound cover module in
``dv/sva/`` (written ``group.point``, and every one of its bins must be hit),
or a cover property of a bound cover module (written ``module.label``). For
example, ``reset in each of the first 20 cycles of a transfer`` is counted by
the three points of ``reset_transfer_cg`` in ``eb_top_cover``, one bin per
cycle for the write, the read and the stream. A reset falls in cycle ``k`` of a
transfer when its first edge with ``rst_n`` low comes ``k`` edges after the
first edge that sampled the transfer's VALID high, and the transfer ends with
the handshake of its response or of its last beat.

``make coverage`` reads the hits from the merged coverage data of the small
build and the unit tests, because Verilator ignores ``binsof`` and its
``get_coverage()`` returns 0. It fails when a cover point has no measure, when
a measure is missing from the data, and when a bin is never hit, unless the
point is listed with its reason in ``dv/coverage/cover_exclusions.tsv``. An
exclusion of a point that is hit fails as well. Measures on the overflow runs
use the event flags at the stream, so they do not depend on how the accept
queue keeps its runs.

The compression cover points come from the stream. For every compressed event
with records the testbench samples the option of each record and whether a
record of window 2 or more had a tie for the shortest length, both from the
model's decoding of the beats. They are excluded until the encoder is merged.

The object cover points are taken at the ports by ``eb_cluster_cover``, bound to
``eb_top``. It rebuilds every valid frame of the jet and object lanes, and it
follows ``SEED_THRESHOLD`` writes on the AXI4-Lite port to the next frame with
the commit flag. The bent plateau needs two columns, so it is excluded on the
small build, and ``cluster_shapes_large`` builds it.

Target definitions
------------------

These definitions are fixed before any tuning and the targets are reported as
the requirements state them.

Pulses
~~~~~~

The pulse is CR-RC² with a peaking time of 40 ns, generated with NumPy at test
time. Samples are taken every 25 ns, the sample of crossing ``n`` at ``25n`` ns
plus the sampling phase. The pedestal is 100 counts and white Gaussian noise has
a sigma of 2.0 counts. The amplitude is the noise-free height of the pulse maximum
above the pedestal, and saturation is the amplitude at which the maximum reaches
the saturation code (16383).

Right crossing
~~~~~~~~~~~~~~

The right crossing of a pulse is taken from the generated pulse time alone: it
is the crossing ``n`` whose sampling instant lies within 12.5 ns of the pulse
maximum, that is ``-12.5 ns <= t_max - t_n < 12.5 ns``. It does not depend on
the filter, so a filter that shifts pulses by a crossing is scored as wrong.

The tests with four coefficient sets keep this definition for every pulse whose
right crossing ``n`` and the two crossings either side of it use one set. The
peak tests of ``n - 1``, ``n`` and ``n + 1`` then read ``y[n-2]`` to ``y[n+2]``,
all from one filter, so a set tuned as set 0 is (see Identification settings)
puts its boundary between two crossings where this definition does. Where
those five crossings do not all use one set, the peak test compares outputs of
two filters, whose boundaries no longer meet, and a pulse there can have two
right crossings or none by the definition above (review case R21). Only for
these pulses is the right crossing the one that a noise-free copy of the
reference model identifies, fed with the same register writes and the pulses
without noise. If the noise-free model identifies no crossing or more than one
in the pulse window, the pulse counts as a miss. Note that this reference
cannot see a filter that moves every pulse by a crossing, which is why it is
used only next to a set change.

Efficiency
~~~~~~~~~~

* Unsaturated (PF-03): isolated pulses with the maximum time uniform over a
  full crossing (random sampling phase) and amplitudes uniform from 10 sigma to
  saturation. The figure is the fraction identified in exactly the right
  crossing. It is also printed per amplitude bin and for a log-uniform spectrum.
* Saturated (PF-04): amplitudes log-uniform from 1.5 to 50 times saturation, at
  the tuned sampling phase with a jitter uniform within ±5 ns. The figure at
  random phase is printed as well.
* Misses are printed as a list with amplitude, phase, expected and assigned
  crossing.
* With a train baseline (``efficiency_bunch``): the PF-03 population of 60,000
  pulses on a train baseline of 16 counts at most, undershoot 3, in orbits of
  40 crossings. Every channel is first learned with ``k = 3`` and installed,
  and learning stops. The pulses run with the correction applied and the
  figure is held to 99.5 %. The same pulses then run again without it, a whole
  number of orbits later so that each meets the same baseline, and that figure
  is printed beside the first.
* With four coefficient sets (``efficiency_sets_unsat``, ``efficiency_sets_sat``):
  the PF-03 and PF-04 populations in orbits of 64 crossings, with trains of 26
  filled crossings and gaps of 6, and limits 5, 11 and 17, so that every train
  uses all four sets. Set 0 is the tuned filter of ``bcid_settings.rst`` and
  sets 1 to 3 are a matched filter, a three-tap filter and a filter with
  negative outer taps. Each is tuned like set 0, so that its boundary between
  two crossings lies where the definition puts it (see Identification
  settings, Coefficient sets 1 to 3). The right crossing is the one nearest
  the pulse maximum, except next to a set change, where it comes from the
  noise-free model (see Right crossing). The figures are held to the same
  limits and printed overall, per amplitude bin, away from set changes and next
  to them, and away from set changes per set. Every pulse scored against the
  crossing nearest its maximum alone, and against the noise-free model alone,
  is printed as well. The test fails if a set has no pulse away from set
  changes.
* In oversampled mode (``efficiency_os_unsat``, ``efficiency_os_sat``): the
  PF-03 and PF-04 populations on the primary channels of every pair, with the
  late lanes carrying the same pulses 12.5 ns later. The figures are held to
  the same limits.

Time resolution
~~~~~~~~~~~~~~~

``time_resolution`` puts 20,000 unsaturated pulses at random phase on the
primaries in oversampled mode and compares the ``t`` of every timed crossing
with the time of the pulse maximum from the on-time instant of its crossing.
It prints the bias and RMS of the difference, in units of 25/16 ns and in ns,
for each sixteenth of a crossing of true phase and overall. The requirements
set no figure, so it only prints, and fails when no crossing is timed or the
model differs from the block.

Throughput
~~~~~~~~~~

Window 5, pre-samples 2, zero suppression off, readout latency 80 (the largest
value of the range). Accepts come at a geometric spacing of mean 40 crossings
and minimum 3, in a random phase of the crossing, and are never held back by
busy. TREADY is low in a random 20 % of cycles. The small build runs 100,000
crossings and the large build 20,000. The test reports the accepts sent and the
events received (a lost accept fails the test) and the fraction of crossings in
which busy was high in any cycle, counted from the first crossing after busy
falls after reset.

``throughput_comp`` repeats the run with compression on and has the same
target. It also prints the record beats sent against those of the same events
uncompressed. ``throughput_incompressible`` draws every raw code of every
channel uniformly from 0 to 16383 over 20,000 crossings (5,000 on the large
build). Like the other runs it fails on a lost accept or a flagged event, and
it prints its busy fraction, which has no target. Both compressed runs also
print the average beats and cycles of an event with records.

Latency
~~~~~~~

The latency of a pulse is the number of cycles from the nominal arrival of the
input word of its peak sample to the cycle in which its ET word leaves on the
tower lane. The target is at most 120 cycles (8 crossings), identical for every
channel, measured with coarse delays of zero.
