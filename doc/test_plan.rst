Dunkery-ZS test plan
====================

The top-level tests drive ``dky_top`` from a C++ testbench and compare everything it sends
with a transaction-level reference model. The model and the tests are written from the
Dunkery-ZS interface specification alone. Where the specification leaves a choice open, the
model takes one reading and the choice is listed at the end of this plan, so that it can be
settled in the specification rather than in the RTL.

Testbench
---------

The testbench is built from three folders:

- ``dv/harness`` holds the clock and reset driver, a cycle counter with a per-test watchdog,
  the ADC bank, the fast-command source, the APB master, the link sink and the adjacent chips.
- ``dv/model`` holds the reference model, the frame encoder and decoder with CRC-32, the
  trigger-primitive frames with CRC-8, and a double-precision filter and pedestal used to
  bound the fixed-point error.
- ``dv/tests`` holds the scoreboard and the tests, each registered by name.

A run is ``Vdky_top +test=NAME +seed=SEED``. It prints ``PASS`` or ``FAIL`` on its last line
and exits nonzero on a failure. The watchdog is the only time-out, and a test that exceeds
its cycle budget fails with a message. An APB access that waits longer than the bound of its
register class also fails the test, and so does a failed assertion in the design, which
ends the test with FAIL. With ``+stop_on_error`` the first error of the scoreboard or the
model also ends the test. The mutant runs use it, because one error is enough to kill a
mutant.

The harness records everything it drives: the samples, strobe and fast commands of every
crossing with its capture cycle, the adjacent chips' edge bits per crossing, every completed
APB write with its cycle, and the cycles in which the link took the first and the last word of
each frame.
At the end of a test the model replays this record and predicts every frame, the edge outputs
of every crossing, the calibration pulses, the trigger counters, and the pedestal, noise and
hit counter of every channel.

The harness also samples ``tp_valid``, ``tp_first`` and ``tp_data`` in every cycle. At each
reset and at the end of every test the model predicts every trigger-primitive word and its
cycle from the record, with zeros where no frame is due, and the first cycle that differs fails
the test with its crossing, word, expected and seen values. The model computes the CRC-8 of each
frame twice, bit by bit and bytewise from a table, and a difference between the two also fails
the test. A reset that a test drives through a cycle hook leaves the record behind, so from
there on only zeros are expected until the harness resets the block again. The random
configurations, the random pedestal runs and the traffic tests run with ``TP_CTRL.ENABLE`` set,
a drawn ``SHIFT`` and ``TP_THRESHOLD``, and ``TP_ENABLE`` clear in about one channel of ten,
and each of them fails when no trigger-primitive frame was checked.

The Makefile passes the parameters of each build file to the testbench as
``-DDKY_NUM_CHANNELS``, ``-DDKY_NUM_NEIGHBORS`` and ``-DDKY_LATENCY_DEPTH``. ``reset_smoke``
checks the ``BUILD`` register against them.

Stimulus
--------

Each channel has a baseline of 300 to 500 counts, Gaussian noise of 1.2 counts RMS and a
sinusoidal drift of 1.5 counts over 20,000 crossings. That drift is much faster than a thermal
drift, so it stresses the pedestal average: at k = 12 its time constant of 4096 crossings
cannot follow it. The pedestal unit test also runs a slow drift, a ramp of 2.5e-6 counts per
crossing (one count in 10 ms) with a 1.5-count swing over 4e6 crossings, and reports the
accuracy target under both. The RMS target at k = 12 under the fast drift misses, so it runs
alone as ``pedestal_k12``, a known issue, and every other check of that run (bias, bit
exactness and the double-precision bound) runs in ``pedestal``. A pulse rises over two samples (0.55
and 1.0 of its amplitude) and then decays by 0.875 per crossing, which is the tail that the
"short" coefficient set cancels. Samples are rounded and clamped at 16383. Rare large pulses
give pile-up, and a fifth of them saturate.

Single samples can also be forced by channel and crossing, for saturation and spikes that no
pulse shape gives.

The strobe comes every 11 cycles. The pins carry it with its fast commands in the cycle before
the capture cycle, and the samples change in the cycle after the capture cycle, so they are
stable through it. Every other cycle of the testbench, a misplaced strobe included, is the
cycle in which the block sees it. Misplaced strobes can be added at chosen cycles. L1As are Poisson at a chosen rate with a
minimum spacing, or scripted by crossing, and BCR can be sent at each orbit wrap.

The link sink takes words with one of four ready patterns: always, 8 in 11 cycles, random,
or stalled. It checks that ``link_valid``, ``link_data`` and ``link_last`` hold until a word
is taken, assembles frames, and checks the marker, zero fields, bitmap count, word count,
padding and CRC of each.

The adjacent chips drive their bits for crossing ``t`` for 11 cycles from the start of their
own ``P(t+3)``, with a strobe offset of -4 to +4 cycles relative to this chip and a board delay
of 0 or 1 cycle. Each chip keeps its offset across a realignment: it receives the same strobes
as this chip, offset cycles later, and realigns at its own third strobe, so a chip that leads
already drives its bits of the next crossing before our realigning strobe. The pins are formed
cycle by cycle from each chip's own timeline. The model is given the offset and delay of each
chip at each capture, and forms the bits taken for a crossing from the bits that the chips
were given and the rule of the specification.
A test can also name the crossings for which both adjacent chips send zeros, as chips in a
decimated pedestal run do for the crossings they skip and for those whose next crossing they
skip. The bits drawn for such a crossing are replaced by zeros, so the random draws of the run
stay the same.

Cluster model
~~~~~~~~~~~~~

Channels are laid over a tower map of 8 rows by 16 columns (4 by 8 in the minimum build, and 8
rows by 13 columns with a short last row in the partial build),
channel ``c`` at row ``c / columns`` and column ``c mod columns``. Each channel lists its
8 surrounding towers (4 in the minimum build). The first and last columns list towers of the
left and right chips through ``edge_left_in`` and ``edge_right_in``, one bit per row, and
``EDGE_LEFT`` and ``EDGE_RIGHT`` entry ``i`` name row ``i`` of the first and last column. The
map is symmetric, and the top and bottom rows have fewer neighbours.

In every crossing each channel carries a seed with probability ``p``. A seed has an amplitude
of 10 to 60 counts, which after the short filter passes the 20-count threshold, and each of
its tower neighbours gets 5% of that charge, which stays below threshold. With peak-only hit
finding a seed gives one hit. A channel is then kept when a seed lies in its own tower or a
neighbour in one of three crossings, so the kept fraction of an inner channel is
``1 - (1 - p)^(3 (1 + NUM_NEIGHBORS))``.

"20% occupancy" and "30% kept occupancy" name the values of ``p`` for which this inner kept
fraction is 20% and 30%:

.. list-table::
   :header-rows: 1

   * - Setting
     - Build
     - Seed fraction ``p``
     - Kept, inner rows
     - Kept, top and bottom rows
     - Kept, whole chip
   * - 20% occupancy
     - default
     - 0.823%
     - 20.0%
     - 13.8%
     - 18.5%
   * - 20% occupancy
     - minimum
     - 1.477%
     - 20.0%
     - 16.3%
     - 18.2%
   * - 30% kept occupancy
     - default
     - 1.312%
     - 30.0%
     - 21.2%
     - 27.8%
   * - 30% kept occupancy
     - minimum
     - 2.350%
     - 30.0%
     - 24.8%
     - 27.4%

The model's kept fraction in ``e2e_basic`` is a little higher (22% in the default build),
because the adjacent chips' bits, noise hits and pile-up pulses add to the seeds.

Coverage of features and corner cases
-------------------------------------

Status is "written" for a test in ``dv/tests/tests.list`` and "planned" otherwise.

.. list-table::
   :header-rows: 1

   * - Feature, corner case or target
     - Test
     - Status
     - Cover points
   * - Reset values of every register, idle outputs and PREADY low in reset
     - ``reset_smoke``
     - written
     - every mapped address read; access held in reset; access in the first cycle after reset

       Point ``request_at_reset_release``. The reads of every address are a sweep of the map,
       checked against the model, so the test counts them. An access held in reset never
       reaches the registers. Only the APB block sees it, and its checker holds no covergroup,
       so the test counts it too.
   * - C register header in step with the register map
     - ``register_header``
     - written
     - every address of the header against the model's register constants, and the per-channel
       reset values against its channel defaults, when the testbench is compiled; the access,
       staged flag, defined bits and reset value of every register of the build against the
       model's register map when the test runs, on the default and minimum builds

       No design state is involved, so the test counts it.
   * - Reset in mid-traffic, and an access, strobe and L1A in the first cycle after it
     - ``reset_traffic``
     - written
     - reset during a frame on the link, with events queued, with a commit pending

       Points ``reset_in_frame``, ``reset_with_events_outstanding`` and
       ``reset_with_commit_pending``.
   * - Strobe, L1A and access at the pins in the first cycle after reset, and a strobe with an
       L1A in the last cycle of reset
     - ``reset_first_cycle_strobe``, ``reset_last_cycle_strobe``
     - written
     - the strobe of crossing 0 with an L1A at the pins in the first cycle after reset and
       captured in the second, with a ``RUN_MODE`` write or a ``STATUS`` or ``EVENT_COUNT``
       read starting in the same cycle; strobes with L1As every 11 cycles through reset, the
       last in the cycle that the releasing edge ends, then the next strobe in the first cycle
       after reset, 4 cycles later or 11 cycles after the lost one; ``STATUS``, ``BCID`` and
       ``EVENT_COUNT`` read back to back across the lock edge; frames, event IDs, counters and
       lane values against the model

       The tests place these cases themselves, and only the phase lock sees the lost strobes.
   * - APB access: RW, RO, WO, W1C, PSTRB, PSLVERR
     - ``apb_regs``
     - written
     - every RW register with four patterns and each byte lane; every unmapped word of the
       map; absent channels; ``CH_NEIGHBORS_1`` in the minimum build; ``RUN_MODE`` 3

       Points ``unmapped_access``, ``absent_channel_access``, ``neighbors_1_refused`` and
       ``run_mode_3_refused``. The test counts the four patterns on each byte lane, a sweep of
       values that it reads back against the model.
   * - APB access phase held through a reset of 1 to 6 cycles
     - ``apb_held_reset``
     - written
     - reads of ``PILEUP``, ``STATUS``, ``STICKY`` and ``CH_THRESHOLD``; writes of ``STICKY``, of
       a plain RW global register and of a per-channel register, with all byte lanes or every
       other one; a write to ``BUILD`` and a read of an absent channel. The reset starts in the
       first cycle of the access phase, or the second for a channel register, with the register
       away from its reset value and ``STICKY[0]`` set. Wait states are counted from the first
       cycle after reset, data and PSLVERR are compared with the model's reset values, and the
       register and ``ID`` are read back afterwards

       The test counts the cases itself.
   * - Reads with ``apb_pwdata`` changing in every cycle and ``apb_pstrb`` low
     - ``apb_read_pwdata``
     - written
     - every read of a run with events: the configuration and its commit polls, ``STATUS``,
       ``BCID``, ``EVENT_COUNT`` and ``OUTSTANDING`` back to back while running, the per-channel
       registers of six channels, shadow channels included, and the lane-resident values of
       every channel, against the model

       The test counts the read cycles whose write data changed.
   * - APB wait-state bounds per register class
     - every test
     - written
     - global, channel, lane-resident, staged write while a commit is pending

       Points ``access_completed`` (bins ``global_register``, ``channel`` and
       ``lane_resident``) and ``staged_write_waits_for_commit``.
   * - Lane-resident readback with no strobe and from a gated lane
     - ``apb_first_cycle``
     - written
     - first cycle after reset; all channels of a lane masked

       Point ``request_at_reset_release``. The read from a lane with every channel masked is
       counted by the test, because the lane's gate is seen only inside the lane, and the lane
       checker's covergroup has no point for it.
   * - Framing and CRC, the worked example
     - ``model_selftest``
     - written
     - example frame and CRC 0xEA087530; empty frame; corrupted word

       Counted by the test, which runs the model alone. The design's empty events are
       ``event_without_channels``.
   * - Filter and pedestal fixed point, 1 count on 99.9% of samples
     - ``model_selftest``
     - written
     - pulse train through the short set; pedestal at k = 8

       Counted by the test, which runs the model alone.
   * - End to end at 1 MHz triggers, 20% occupancy, ready 8 in 11
     - ``e2e_basic``
     - written
     - every frame equal to the model; counters; pedestal, noise and hit counter readback

       Counted by the test. These are checks of results against the model, not design states.
   * - End to end with random backpressure on the link
     - ``e2e_backpressure``
     - written
     - ready on with a fixed probability each cycle; every frame equal to the model

       Points ``stall_inside_frame`` and ``stall_at_last_word``. The ready pattern is stimulus,
       and the frames are checked by the scoreboard.
   * - Link rate with ready on 8 of 11 cycles and every item of the event stored
     - ``link_rate``
     - written
     - one keep-all event at a time with ``LATENCY`` 16 and ``W`` from 2 to 8, first without
       and then with OF records after the samples, held in the derandomizer by a stalled link
       for 60 crossings before ready turns on in cycles 0 to 7 of every 11; every ready cycle
       from H0 to the last payload word of the model's frame carries a word, and every frame
       equals the model. Default, minimum and partial builds

       The test counts the ready cycles and those without a word, per frame and per build.
   * - Link rate with ready on 8 of 11 cycles for sparse events
     - ``link_rate_sparse``
     - written
     - one event at a time with ``LATENCY`` 16, a map of the left and right channel and the
       channels four away, and pulses of 100 to 2000 counts on 0.2% to 5% of the channels in
       every crossing; ``W`` from 1 to 8 without keep-all, first without and then with OF
       records after the samples. Each event is held in the derandomizer by a stalled link for
       60 crossings, then read out with ready low in cycles 8 to 10, 3, 7 and 10, 1, 5 and 8, or
       0, 1 and 6 of every 11, the frame starting at each of the eight ready cycles of a
       pattern in turn. Every ready cycle from H0 to the last payload word of the model's frame
       carries a word (to the last bitmap word when no channel is shipped), and every frame
       equals the model. Default, minimum and partial builds

       The test counts the ready cycles and those without a word, per frame and per build.
   * - Link rate with ready on 8 of 11 cycles for chosen channel sets
     - ``link_rate_shapes``
     - written
     - the readout of ``link_rate_sparse`` with an empty map, so that exactly the pulsed
       channels ship: one channel in each group of 16 with half of them saturated, the first
       or the last channel alone, the last group of 16, every channel without keep-all, and no
       channel, each at ``W`` = 1, 2 and 8; keep-all at ``W`` = 1; records-only frames of four
       of these sets, measured from H0 to the last flag word (the last bitmap word with no
       channel). Then, without OF, 3, 5 or 7 channels in each block of 32, so that every block
       after the first starts its flags inside a word: all saturated, every other one
       saturated, and with ``PILEUP.WINDOW`` = 1 one in three saturated and piled up and one
       in three piled up alone, each at ``W`` = 1, 2 and 8. No two of their channels follow each other in one lane.
       The model's shipped set must be the pulsed set, and each of these frames must have a
       set flag in every block, and pile-up exactly where it was drawn. Default, minimum and
       partial builds

       The test counts the ready cycles and those without a word, per frame and per build.
   * - Readout windows W = 1 to 8 with every offset
     - ``windows``
     - written
     - 64 (W, OFFSET) pairs, offsets above W - 1 clamped; each committed while running

       Point ``window_offset``, one bin for each pair of the ``WINDOW`` register in an accept
       (``w1_offset[0]`` to ``w8_offset[7]``, the index being the written offset). The commits
       are ``commit_stage_at_orbit_boundary``.
   * - Latency 16 and LATENCY_DEPTH
     - ``latency_edges``
     - written
     - LATENCY 16, 17, depth - 1, depth, and 0 and 1023 clamped

       Point ``latency_at_accept`` (bins ``zero_clamped``, ``sixteen``, ``seventeen``,
       ``depth_less_one``, ``depth`` and ``largest_clamped``), the written latency of an
       accept.
   * - Triggers with overlapping windows
     - ``overlap``
     - written
     - pairs 1 to 8 crossings apart at W = 8; a burst of 20 past the queue depth;
       minimum spacing 3 with rejections

       Points ``accept_pair_at_window_eight`` (bins ``distance_1`` to ``distance_8``),
       ``l1a_with_sixteen_outstanding``, ``accept_dropped_before`` and
       ``l1a_rejected_for_spacing``.
   * - Accept at crossing-counter wrap, t0 in the previous orbit
     - ``bcid_wrap``
     - written
     - BCID 99, 0, 1 and 38 to 41 of a 100-crossing orbit with BCR at wrap; 4093 to 4096 and
       4134, 4135 with ORBIT_LEN 4095

       Points ``accept_l1a_at_wrap`` (bins ``orbit_last``, ``orbit_first`` and
       ``orbit_second``, the BCID of the L1A) and ``accept_at_orbit_wrap`` and
       ``accept_at_longest_orbit_wrap`` (the triggered crossing in the orbit before). BCIDs 38
       to 41 and crossings 4134 and 4135 are the test's way to reach the last two.
   * - Every accepted trigger yields one frame, in order, with matching IDs
     - scoreboard
     - written
     - checked in every traffic test

       Counted by the scoreboard, which checks every frame rather than a state.
   * - Kept set holds every hit and its mapped neighbours within t0 - 1 to t0 + 1
     - scoreboard
     - written
     - checked on every frame that is not truncated, in the lanes it covers

       Counted by the scoreboard, which checks every frame rather than a state.
   * - Pedestal never updates on a gated sample
     - scoreboard
     - written
     - final pedestal and noise readback equal to the model, which skips gated updates

       Counted by the readback against the model. The gated updates are ``update_held``.
   * - Edge outputs per crossing, edge inputs at strobe offsets -4, 0, +4
     - ``edge_offset``
     - written
     - hit on an edge channel whose neighbour lies on the adjacent chip; kept set and gate

       Points ``hit_sent_left``, ``hit_sent_right``, ``hit_from_left`` and ``hit_from_right``.
       The strobe offsets are the adjacent chips' stimulus, which the design sees only as edge
       bits, so the test counts them.
   * - Saturated sample inside a gated pedestal interval
     - ``pedestal`` unit test, ``saturated_gate``
     - written
     - saturation, calibration gate, decimation, mask, each alone and together; at the top
       level, saturation inside the gate window of a neighbour in another lane, in another row
       and on the adjacent chip, its flag in the frame, the pedestal held, an unmask on
       saturated samples, and CH_STATUS, CH_PEDESTAL and CH_NOISE read back against the model

       Points ``saturated_in_gate`` and ``update_held`` (bins ``saturated``, ``gate``,
       ``calibration_or_decimation``, ``masked`` and ``several``, of updates not made). The
       tracker has one skip input for the calibration gate and decimation, so the unit test
       counts them apart. Where the gating neighbour lies, the flag, the held pedestal, the
       unmask and the readback are counted by the test, because the tracker sees only its own
       gate bit.
   * - Acquisition from a large baseline, unmask while running
     - ``acq_reset_unmask``
     - written
     - no neighbour frozen or kept while acquiring; reload after 16 over-threshold skips

       Point ``acquire_reload``. The neighbours while acquiring are checked by the test against
       the model.
   * - Coefficient, map, mask and threshold commit while running
     - ``commit_running``
     - written
     - commit at crossing B applied to every stage; staged write waiting for the commit

       Points ``commit_stage_at_orbit_boundary``, ``coefficient_write_while_running`` and
       ``staged_write_waits_for_commit``.
   * - Run mode RUN, PEDESTAL, RUN with events in flight
     - ``mode_pause``
     - written
     - L1A right after the return; windows reaching into the unwritten crossings of a pause;
       every change between OFF, PEDESTAL and RUN with two events held by a stalled link

       Points ``accept_soon_after_pause`` (bins ``after_pedestal`` and ``after_off``),
       ``event_partial`` and ``mode_change_with_events_outstanding``, which counts a change
       with one or more events outstanding.
   * - Fill count after a pause with nothing outstanding
     - ``pause_refill``
     - written
     - PEDESTAL and OFF pauses, alone and with a rejected L1A in their last crossing; the last
       partial and the first covered L1A after the return; a short pause between a window and
       ``T - 7``

       Points ``l1a_rejected_for_mode``, ``pause_ends_after_mode_reject`` (bins ``pedestal``
       and ``off``) and ``event_partial``. The short pause before ``T - 7`` is timed against a
       window by the test, and no checker holds both.
   * - Mask the last channel of a lane while running, then unmask
     - ``lane_gating``
     - written
     - no stale buffer words shipped, and the partial flag on triggers scripted between the
       unmask and full coverage and after it. The test fails when it finds no partial frame.

       Point ``event_partial``. The stale words are checked by the scoreboard.
   * - Truncation under backpressure, peak derandomizer fill
     - ``throughput``
     - written
     - 30% kept occupancy at 1 MHz with ready 8 in 11 (no truncation, target); the measured
       L1As by outcome from the model against the counters, none rejected with 16 outstanding;
       stalled link; ``throughput_long`` repeats the target run over at least 1,000 L1As in
       ``make long``

       Points ``event_truncated``, ``truncated_with_lane_full``, ``l1a_rejected_for_mode``,
       ``l1a_rejected_for_spacing``, ``l1a_with_sixteen_outstanding``, ``stall_inside_frame``
       and ``stall_at_last_word``. The targets are measured by the test.
   * - Pedestal accuracy within 0.3 counts RMS, bias under 0.2 counts
     - ``ped_accuracy``, ``ped_accuracy_k12_fast``
     - written
     - k = 4, 8 and 12 in turn under the fast drift, then the bias at 20% occupancy; both tests
       run the same stimulus from one start, ``ped_accuracy`` judges every target but the RMS at
       k = 12 and ``ped_accuracy_k12_fast`` judges that one alone, which misses and is a known
       issue

       Point ``pedestal_k`` (bins ``k4``, ``k8`` and ``k12``). Drift and occupancy are
       stimulus.
   * - Pedestal-run accuracy within 0.3 counts RMS at ``PEDESTAL.DECIM = 3``
     - ``ped_run_accuracy``
     - written
     - PEDESTAL mode with no L1A and the short filter, which the physics slots bypass, under the
       slow drift of the pedestal unit test; k = 4 after the acquisition and k = 8 after a
       commit, each measured after three time constants of ``2^(k + 3)`` crossings over four
       sweeps of every channel half a time constant apart; the mean noise estimate is printed
       against the 1.2 counts of the raw samples

       The targets are measured by the test, and the lane values are checked against the model
       at the end.
   * - Lag of the pedestal at k = 12 in a pedestal run
     - ``ped_run_lag``, in ``make long``
     - written
     - a ramp of 2e-5 counts per crossing on the minimum build, PEDESTAL mode with
       ``DECIM = 0`` and then ``DECIM = 3``, each after five time constants; the mean error over
       eight sweeps divided by the ramp is printed in crossings for both. It is a figure, not a
       target, and the run takes about 200,000 crossings
   * - Activity of a pedestal run for the power estimate
     - ``power_pedestal``, in ``make power``
     - written
     - the traffic of ``power_run`` without triggers, switched to PEDESTAL mode with
       ``PEDESTAL.DECIM = 3`` and k = 8 committed before the activity window of 2,200
       crossings; no frame in the window, and frames and lane values against the model
   * - Activity of the 20%-occupancy run with trigger primitives on
     - ``power_run_tp``, in ``make power``
     - written
     - the traffic of ``power_run`` with ``TP_CTRL.ENABLE`` committed once the pedestals have
       settled, with ``SHIFT`` 0 and the reset ``TP_THRESHOLD``; frames, lane values and every
       trigger-primitive word against the model, and at least one trigger-primitive frame
       checked
   * - Random decimated pedestal runs
     - ``random_pedestal_run``
     - written
     - per seed: K over the whole field and ``DECIM`` 0 to 3, drawn at the start and committed
       again while running; masks and unmasks of single channels and whole lanes committed in
       PEDESTAL and RUN; segments of PEDESTAL and RUN phases in any order, Poisson L1As in RUN,
       ending in OFF; BCR and RESYNC off the DECIM pattern, ECR, CAL and scripted L1As in any
       mode; pulses at up to 20% occupancy, pile-up and the adjacent chips' bits; filter sets,
       thresholds and calibration settings committed while running. Every frame, edge output
       and counter against the model, and at the end of each segment, with the lanes stopped
       in OFF, ``CH_PEDESTAL``, ``CH_NOISE`` and ``CH_STATUS`` of every channel and
       ``TMR_CORRECTED``. Seeds 1 to 5 of each build

       Point ``skipped_after_command`` (bin ``resync``), from a ``BCID_PRESET`` drawn off the
       ``DECIM`` pattern. The rest is counted by the test, seed by seed, and the settings that a
       checker sees are also counted by the points of the other rows.
   * - Clock gates forced open by ``test_mode``
     - ``test_mode_idle``, ``test_mode_open``
     - written
     - ``test_mode_idle``: ``test_mode`` high for 300 cycles after reset, with no strobe and no
       access, then a reset and a random pedestal run as in ``random_pedestal_run``, an eighth of
       its length, checked the same way, and the trigger-primitive port through the window.
       ``test_mode_open``: the whole of ``random_pedestal_run`` with ``test_mode`` high from the
       first cycle after reset, every result against the model. Minimum build, seed 1

       Counted by the test. Only these runs reach the ``else`` arms of flop enables whose clock
       gate opens on the same condition (see Line and branch coverage).
   * - Cluster retention 99.5% and volume at most 35% of unsuppressed
     - ``retention_volume``
     - written
     - 20% occupancy against keep-all mode and raw samples

       Points ``keep_all_mode`` and ``event_keep_all``. The raw samples are the test's own
       reference.
   * - BCR, ECR, RESYNC, CAL and misplaced strobes
     - ``phase_realign``, ``stray_strobe``, ``realign_after_reset``, ``counters``
     - written
     - L1A with RESYNC; BCR away from the preset; CAL replaced while pending; realignment

       Points ``l1a_with_resync``, ``bcr_away_from_preset``, ``cal_while_pending`` and
       ``cut_load_taken``. The realignment itself and each strobe phase are counted by the
       tests, because only the phase lock's checker sees them and it holds no covergroup.
   * - Edge selects at a commit met by a realigning strobe at phase 0 of ``P(B + 2)``
     - ``realign_edge_commit``
     - written
     - a commit to selects of slot-0 channels and one back to the tower map's, each with the
       cut; ``H(B)`` on the edge outputs with the selects of ``B - 1``, and the edge outputs of
       ``B - 4`` to ``B + 7``, each period against the model; the hits of ``B`` chosen so that
       the two sets of selects give different outputs
   * - Edge inputs at a realigning strobe at phase 5 to 8 with a leading adjacent chip
     - ``realign_edge_lead``
     - written
     - per phase 5 to 8, every strobe offset and board delay of a chip whose bits of ``n - 2``
       are taken for ``n - 3`` (``d`` from -4 to -1, ``b`` 0 and 1), on the left and the right
       in turn, against a chip on the other side that leads by less, is level or lags; phases
       4 and 9 with a chip at ``d = -4``; the first row of the adjacent chips hits at ``n - 3``,
       the middle row at ``n - 2`` and the first row at ``n + 8``; ``CH_PEDESTAL``,
       ``CH_NOISE``, ``CH_HIT_COUNT`` and ``CH_STATUS`` of the edge channels against the model
       after each cut; L1As that trigger ``n - 5``, ``n - 3``, ``n - 1``, ``n + 3`` and
       ``n + 8``, every frame against the model

       The keep of ``n - 4`` to ``n - 2`` is never shipped, because no window that reaches
       ``n`` is covered, so the rule is seen in the gate of ``n - 5`` to ``n - 1`` through the
       pedestals. For each cut at phase 5 to 8 the test also runs the model with the other rule
       on each side in turn and fails when the predicted pedestals do not change, so every
       case tells the two rules apart.
   * - Prime eight crossings before the record of a realigning strobe at phase 0
     - ``realign_prime_phase0``
     - written
     - acquisition from OFF at ``n - 9`` with its prime and loads made and slot 10 of
       ``n - 1`` dropped; a spike at the first live crossing of each slot (``n + 65`` in slots
       0 and 1, ``n + 66`` in the others) counted once in ``CH_HIT_COUNT``; ``CH_PEDESTAL``,
       ``CH_NOISE``, ``CH_HIT_COUNT`` and ``CH_STATUS`` of every channel against the model
   * - Realignment while the lanes are OFF, around the last updates of RUN
     - ``realign_off``, ``realign_off_sweep``
     - written
     - RUN with seeds, L1As, edge inputs and trigger primitives, and ``RUN_MODE`` written to
       OFF in the capture cycle of ``m``; a realigning strobe at phase 0 to 3 of ``P(m + 7)``,
       which leaves the updates of ``m - 1`` in slots ``p + 6`` to 10 unmade
       (``realign_off``), and at phase 0 to 9 of ``P(m + 5)`` to ``P(m + 9)``, with the
       ordinary strobe at phase 10 besides (``realign_off_sweep``, minimum build); after each
       cut, ``CH_PEDESTAL``, ``CH_NOISE``, ``CH_HIT_COUNT`` and ``CH_STATUS`` of every channel
       against the model while the lanes are still OFF, then RUN again with L1As until the
       acquisition has ended; frames, counters, edge outputs, trigger primitives,
       ``PHASE_REALIGNS`` and ``STROBE_PHASE_ERRORS`` against the model

       The cuts are counted by the test, because only the phase lock's checker sees them. The
       test also fails when the model makes an update of a RUN crossing that the table of
       Updates around a realignment leaves unmade.
   * - Peak-only hits leave the pulse tails out of the pedestal
     - ``peak_only_gate``
     - written
     - large pulses with peak-only on; pedestal bias over many pulses

       Point ``hit_with_peak_only``. The bias is measured by the test.
   * - Commit before the first strobe
     - ``commit_unlocked``
     - written
     - staged writes, commit and another staged write with no strobe, then strobes

       Points ``commit_pending_unlocked`` and ``staged_write_waits_for_commit``.
   * - 16 outstanding accepts and a 17th; 16 back-to-back accepts with the link stalled
     - ``sixteen_outstanding``
     - written
     - REJECTED_FULL, dropped-before, truncation, every frame well formed

       Points ``l1a_with_sixteen_outstanding``, ``accept_with_fifteen_outstanding``,
       ``accept_dropped_before``, ``event_truncated`` and ``truncated_with_lane_full``.
   * - Reset values, counters, dropped-before, channel commits, resets with hits, stray strobes
     - ``reg_reset_values``, ``counters``, ``dropped_before``, ``commit_channel``,
       ``reset_hits``, ``reset_hit_options``, ``reset_hits_traffic``, ``stray_strobe``,
       ``stray_after_reset``
     - written
     - every register's reset value; every counter after known events; mask and threshold
       acting from crossing B; hits right after a reset; one stray strobe at each phase

       Point ``commit_stage_at_orbit_boundary``. The reset values and counters are sweeps that
       the tests read back against the model. The first hits after a reset and the stray strobe
       at each phase are counted by the tests, because they are seen by the hit finder and
       phase lock checkers, which hold no covergroup.
   * - Random configurations and traffic
     - ``random_config``
     - written
     - per seed: window and offset, latency (clamped values included), orbit length, k and
       decimation, thresholds in counts and noise units, peak-only, minimum time over threshold,
       saturation and pile-up settings, filter sets, masks of single channels and whole lanes,
       maps of 4 or 8 entries across lanes, to edge bits and to entries that name nothing, edge
       selects, keep-all, minimum spacing, calibration; occupancy 0 to 40%, Poisson L1As up to
       1 MHz with bursts, ready patterns and stalls, commits, pauses in PEDESTAL and OFF, ECR,
       BCR, RESYNC and CAL while running; every frame, counter, sticky bit and lane-resident
       value against the model. Seeds 1 to 20 of each build in CI, the partial build
       included, and 21 to 60 in ``make long``

       Counted by the test, seed by seed. The settings that a checker sees are also counted by
       the points of the other rows.
   * - All mechanisms at once, for data corruption or a hang
     - ``stress_mix``
     - written
     - per seed, in one run: Poisson L1A bursts above the link's rate against 16 outstanding and
       minimum spacing 0 to 4; link stalls under those bursts, random ready inside frames and
       holds of up to 60 cycles on a frame's last word; realigning strobes at phases 0 to 9,
       with L1As around the cut; thresholds, window, edge selects, spacing, masks and
       ``ST_CTRL`` committed while running, with the commit left pending; ``RUN_MODE`` written
       in any phase between RUN, PEDESTAL and OFF with events outstanding; ``COUNTER_CLEAR``
       with any byte strobes; shadow replays throughout; RESYNC, BCR, ECR and CAL. Every frame
       and lane-resident value, and every read of the counters, ``BCID``, ``ORBIT``,
       ``EVENT_COUNT``, ``OUTSTANDING``, ``STATUS``, ``COMMIT``, ``ST_COUNT``, ``ST_MISMATCH``,
       ``CH_HIT_COUNT`` and the staged registers, is checked against the model at the cycle the
       read samples, with each clear applied at its edge. The run ends when every accepted event
       has been framed once, in order, and the link is idle with nothing outstanding. Seeds 1
       and 2 of the minimum build in CI, 3 to 30 of the minimum build and 1 to 5 of the default
       build in ``make long``

       The specification gives no bound on the time from an accept to the frame's last word, so
       the test takes twice the words of 16 full frames plus 400 cycles, from the crossing after
       the last L1A, with the link always ready. A realignment may fall inside a replay, and the
       model then counts the four checks of that replay as suppressed. The adjacent chips have
       strobe offsets of -4 to +4 cycles and board delays of 0 or 1 cycle, drawn per seed.
       ``TRUNCATED_EVENTS`` is checked as a range, because the builder's report cycle is
       not seen at the ports, and ``DR_HIGH_WATER`` is not read, because the model does not
       follow it over time.
   * - Shadow self-test: replays checked against expected results from the model
     - ``shadow``
     - written
     - no mismatch; planted difference in two expected words; threshold fault on one shadow
       and gain fault on another, each counted on that shadow alone; SELFTEST cleared while
       a fault stays; COUNTER_CLEAR; alarm and frame status bit 4 cycle by cycle

       Points ``replay_checked``, ``replay_mismatched``, ``replay_mismatched_alone`` and
       ``frame_with_selftest_alarm``. The clears are the points of the next row.
   * - Counter clear and sticky write on the edge of a self-test verdict
     - ``counter_clear_edge``
     - written
     - COUNTER_CLEAR and a STICKY write of SELFTEST completed one cycle before, on and one
       cycle after the verdict edge of a replay with a planted difference, with ST_COUNT,
       ST_MISMATCH_0..3, SELFTEST and alarm read against the model

       Points ``counter_clear_at_verdict`` and ``selftest_clear_at_verdict`` (bins
       ``cycle_before``, ``same_cycle`` and ``cycle_after``, the clear's cycle against a
       mismatch verdict).
   * - Self-test transparency
     - ``shadow_transparency``
     - written
     - one stimulus at 20% occupancy and 1 MHz triggers with the self-test on and off; equal
       frames and physics pedestal, noise and hit-counter readback

       Counted by the test, which compares two runs.
   * - Self-test in PEDESTAL mode, replay schedule across an orbit wrap
     - ``shadow_pedestal``, ``shadow_orbit_wrap``
     - written
     - shadow pedestals in the band with decimation; START_BCID at ORBIT_LEN - 1 with BCR at
       the wrap; a 20-crossing orbit, where every other opportunity falls in a replay; PERIOD 1

       The replay schedule and the shadow pedestal band are states of the self-test unit, whose
       checker holds no covergroup, so the tests count them.
   * - Commits and events that meet a replay
     - ``shadow_commit``, ``shadow_acquire_off``, ``shadow_resync``, ``shadow_realign``
     - written
     - shape commit at ``t_0 + 10``, ``t_0 + 23``, ``t_0 + 24``, at ``t_0`` and outside the
       replay; first replay while acquiring; mode OFF in mid-replay and the acquisition after
       it; one shadow masked, then acquiring; RESYNC, BCR and PEDESTAL to RUN in mid-replay;
       realignment in mid-replay

       Point ``replay_suppressed``. The replay schedule and the shadow pedestal band are states
       of the self-test unit, whose checker holds no covergroup, so the tests count them.
   * - Shadow channels isolated from physics
     - ``shadow_isolation``
     - written
     - physics lists naming shadow channels and shadow lists naming physics channels and
       edge bits; frames, pedestals and shadow verdicts as the model predicts

       Counted by the test. The map entries are settings of the channel banks, whose checker
       holds no covergroup.
   * - Hit counter clear by a ``CH_HIT_COUNT`` write, with every channel hitting
     - ``hit_count_clear``
     - written
     - a spike every 16 crossings on every physics channel and in every shadow replay; clears
       of one channel in each lane at a different slot, of all four shadow channels and twice
       in a row, with write data 0, all ones and others; absent channels refused with PSLVERR;
       ``COUNTER_CLEAR`` leaving the hit counters; every counter read before and after each
       round against the model, with the rounds kept away from every count. Then, on slots at
       phases 0, 1 and 7 and on the shadow slots at phase 10, a clear whose edge falls one edge
       before, on and one edge after the edge of a count, and reads that sample the cycles
       either side of it
   * - Hit counter saturation at 0xFFFF
     - ``hit_count_saturation``, in ``make long``
     - written
     - every physics channel at a peak every other crossing for 131,110 crossings, all read at
       0xFFFF, then half of them cleared and counting again
   * - ``STATUS`` bits and ``STICKY`` clears by bit and byte lane
     - ``status_bits``
     - written
     - commit pending, back end active in OFF, PEDESTAL and RUN with and without events held by
       a stalled link, outstanding count; reads that sample the cycle before, of and after the
       end of a commit, the capture edges of the first crossings in RUN and in PEDESTAL, the
       decision edge of an accept and the take of a last word (``OUTSTANDING`` and
       ``STATUS[8:4]`` each), and an accept and a last word in one cycle; global
       and channel staged registers read back with their staged values while a commit is pending;
       ``STROBE_PHASE``, ``BCR_MISALIGNED`` and ``L1A_REJECTED`` cleared one at a time, with
       writes of 0, of 1s outside the set bits and with the byte lane of a bit off
   * - Saturation of the 32-bit event counters
     - ``counter_saturation``
     - written
     - ``ACCEPTED`` set to 0xFFFFFFFD through the public build in reset, then five
       accepts, each read after its decision, the last three at 0xFFFFFFFF; a ``COUNTER_CLEAR``
       and two more accepts; frames and the rejection counters against the model

       Counted by the test. The expected values are the model's accepts added to the value set,
       held at full scale.
   * - Latency-buffer, derandomizer and configuration upsets
     - ``secded_inject``, ``tmr_scrub``
     - written
     - single and double errors per memory; scrub rewrite, with one upset in each
       configuration table; commit in the scrub's cycle

       Points ``buffer_single_error``, ``buffer_double_error``, ``derandomizer_single_error``,
       ``derandomizer_double_error``, ``tmr_correction_global``, ``tmr_correction_selftest`` and
       ``tmr_correction_channel``. The commit in the scrub's cycle is counted by the test, which
       finds that cycle for a slot group itself. The scrub visit and the commit load meet inside
       the channel bank, whose checker holds no covergroup, and no correction is counted in that
       cycle.
   * - ``RUN_MODE`` write around the capture cycle of a crossing with an L1A
     - ``meeting_run_mode``
     - written
     - RUN and PEDESTAL written one cycle before, in and one cycle after the capture cycle;
       the L1A accepted or rejected for the mode it met
   * - Edge outputs across changes of the run mode
     - ``edge_mode_change``
     - written
     - three edge selects on channels with peaks at ``m - 3``, ``m - 2`` and ``m - 1``; OFF
       written in the capture cycle of ``m`` and one cycle later; RUN again at ``m'``; one OFF
       crossing; RUN to PEDESTAL and back with peaks on both sides. The test checks the run mode
       of the crossings it aims at, the model against the values of Edge bits, and the outputs
       against the model. A slot that leaves OFF acquires, so ``H(m')`` is zero and no run
       shows a hit bit of ``m'`` itself.
   * - A lane masked whole by the commit whose ``B`` is the first RUN crossing after OFF
     - ``lane_mask_at_run``
     - written
     - nine or more OFF crossings, then one commit at ``B`` that masks every used slot of a lane
       with RUN written in the capture cycle of ``B``, so the lane is gated from ``B`` on while
       the other lanes start their acquisition. RUN with hits and L1As, then a commit that
       unmasks the lane. Lane 0 straight from lock and the last lane after a pause in OFF. The
       gated lane's pedestal, noise and status and a neighbouring lane's status are read while
       it is masked, and frames, counters, edge outputs and every channel's readback are
       compared with the model at the end.
   * - Calibration settings taken around a commit, and a pulse inside an earlier window
     - ``meeting_cal``
     - written
     - DELAY changed by a commit with CAL at ``B - 1``, ``B`` and ``B + 1``; GATE changed with
       the pulse at ``B - 1``, ``B`` and ``B + 1``; a pulse inside a window of 12 that starts
       a window of 2; pulses and pedestals against the model
   * - RESYNC and ECR meeting L1As and rejections
     - ``meeting_resync``
     - written
     - RESYNC alone after a spacing rejection; L1A with RESYNC one crossing after an accept;
       L1A with RESYNC after a rejection; L1A with ECR; IDs and dropped-before flags
   * - Byte strobes of ``RUN_MODE``, ``COMMIT``, ``COUNTER_CLEAR``, ``STICKY`` and staged
       registers, and sticky bits set with their counters
     - ``meeting_strobes``
     - written
     - ``RUN_MODE`` and ``COMMIT`` without byte 0; a write of 3; ``KEEP_ALL`` through byte 1;
       ``COUNTER_CLEAR`` with no strobe; ``STICKY`` cleared byte by byte; ``COUNTER_CLEAR``
       and ``STICKY`` ending one cycle before, on and one cycle after the edge at which a
       spacing rejection counts
   * - Read timing of the global registers around their change edges
     - ``meeting_reads``
     - written
     - ``BCID`` at a capture, ``ORBIT`` at an orbit wrap, ``EVENT_COUNT`` at an L1A,
       ``OUTSTANDING`` and ``STATUS`` around a decision cycle, around the cycle that takes a
       last word and with both in one cycle, ``COMMIT`` and ``STATUS[1]`` at the end of a
       commit, ``STATUS[2]`` at the first PEDESTAL capture, each against the model
   * - Commit written around the first strobe after reset
     - ``meeting_commit_lock``
     - written
     - first strobe one cycle after, in and one cycle before the cycle of the ``COMMIT``
       write; BCIDs across the orbit change, ``COMMIT`` readback, wait states of the next
       staged write, frame headers
   * - CAL while the pulse of the CAL before is pending
     - ``cover_cal_pending``
     - written
     - with DELAY 5, a second CAL one crossing after the first, in the last crossing before
       the pulse crossing, in the pulse crossing and one crossing later, and three CALs in a
       row; with DELAY 1, a second CAL in the pulse crossing and one crossing later; pulses
       and pedestals against the model, GATE 3

       Point ``cal_while_pending``.
   * - Accept in the first and second RUN crossing after OFF
     - ``cover_after_off``
     - written
     - after 20 OFF crossings, an L1A in the first RUN crossing, in the second, and a row from
       the last OFF crossing to the third RUN crossing; after one OFF crossing with an event
       held by a stalled link, L1As in the first, second, seventh and eighth RUN crossings;
       writing, covered, partial and dropped-before flags against the rules

       Points ``accept_soon_after_pause`` (bin ``after_off``) and
       ``pause_ends_after_mode_reject`` (bin ``off``).
   * - L1A and RESYNC in one capture cycle
     - ``cover_l1a_resync``
     - written
     - a crossing after an accept, inside ``MIN_SPACING`` 4; after a spacing rejection; with
       BCR and ECR; with ``BCID_PRESET`` at the latency and one below; in PEDESTAL; with 16
       events outstanding; IDs, dropped-before flags, BCID and orbit of ``t0`` and the
       accepts after each rejection

       Point ``l1a_with_resync``.
   * - Pedestal update skipped for saturation alone
     - ``cover_saturated_alone``
     - written
     - samples at ``SAT_LEVEL`` and one count below; saturated samples two and three crossings
       from a hit on the channel and on a mapped neighbour, and one crossing before, at the
       start, at the end and one crossing after a calibration window; saturated flags in
       keep-all frames, pedestals and noise against the model

       Points ``update_held`` (bins ``saturated`` and ``several``).
   * - Unlocked commit whose ``COMMIT`` write ends around the first strobe, with an L1A and a
       CAL on that strobe
     - ``edges_unlocked_commit``
     - written
     - first strobe one cycle after, in and one cycle before the end of the ``COMMIT`` write;
       the frame of the L1A of crossing 0 and its pulse against the model and against the
       values that the specification gives each case (new ``WINDOW`` and ``ORBIT_LEN`` for the
       L1A of crossing 0 in the strobe cycle, with the old ``CAL.DELAY``)
   * - Commit whose search for ``B`` ends at ``F + 2 * ORBIT_LEN`` because BCRs keep the BCID
       from 0
     - ``commit_fallback``
     - written
     - ``BCID_PRESET`` 23 and ``ORBIT_LEN`` 99 with a BCR every 60 crossings, then with the BCRs
       stopped, then with BCRs aligned to the orbit and one between ``F`` and ``B``; each commit
       changes ``WINDOW`` and one channel's threshold. ``B`` against the rule and the model from
       the W of the frames of L1As at ``B - 1``, ``B`` and ``B + 1`` and from a pulse on either
       side of it; wait states of a staged write right after the ``COMMIT`` write against both
       bounds; ``COMMIT`` and ``STATUS[1]`` before and after that write
   * - CAL in the capture cycle of an earlier CAL's pulse crossing
     - ``edges_cal_replace``
     - written
     - second CAL one crossing before, in and one crossing after the capture cycle of the
       first pulse's crossing; pulses and gated pedestal updates against the model
   * - Lock edge of ``STATUS[0]``
     - ``edges_lock_status``
     - written
     - reads that sample the cycle before, of and after the first strobe, after power-up and
       after two resets that end a locked run
   * - Hit counter clear at the count that a realigning strobe keeps
     - ``edges_hit_clear_realign``
     - written
     - clear one edge before, at and one edge after the count of slot ``p + 1`` of crossing
       ``n - 2``, at phases 2 and 6
   * - ``DR_HIGH_WATER`` at its bounds after a clear
     - ``edges_high_water``
     - written
     - reads that sample the first cycle the wait states allow and ``c + 7`` to ``c + 9``,
       with a standing occupancy and with empty lanes, against the model's bounds
   * - ``RUN_MODE`` write and unlocked commit loading an upset group at a scrub visit
     - ``edges_scrub_load``
     - written
     - load one edge before, at and one edge after the visit, for ``RUN_MODE`` and
       ``WINDOW``; the three copies and ``TMR_CORRECTED``
   * - Upsets next to a scrub visit
     - ``edges_scrub_upset``
     - written
     - upset in the cycle before a visit and in the cycle right after a rewrite; copies and
       ``TMR_CORRECTED``
   * - ``alarm`` and ``STATUS[3]`` from uncorrectable latency-buffer and derandomizer errors
     - ``edges_alarm_memory``
     - written
     - ``alarm`` in the cycles around ``STICKY`` writes that keep both bits, clear bit 2 alone
       and clear bit 3, and ``STATUS`` before and after, against the model
   * - Full-scale and calibration pulses in a decimated pedestal run, then RUN
     - ``pedrun_pulses``
     - written
     - ``DECIM`` 3, ``K`` 4 and the short filter set; leaving OFF on a skipped crossing, so the
       acquisition starts on the first processed one and counts processed crossings only;
       full-scale pulses peaking on a processed crossing and between two; a CAL whose window
       covers a processed crossing, with a 300-count pulse on two channels; shadow slots with
       the short filter set and a small replay every orbit; the pedestal of every pulsed
       channel within 2 counts of its baseline before the return; RUN seven crossings after a
       processed crossing, with seeds and an L1A every five crossings from the crossing before
       the return on; a channel that rises on that processed crossing and again at the return,
       shipped with its pile-up flag in a window of three crossings from the return

       Points ``capture_skipped``, ``skipped_at_decim`` (bin ``decim_3``),
       ``bypassed_sample``, ``slot_returns_to_run``, ``return_primed`` and
       ``noise_restart_begun``. The pulses and the pile-up at the return are counted by the
       test, which compares frames, counters, every lane-resident value and the values read
       between processed crossings with the model, and the model's results with the rules of
       skipped crossings.
   * - Updates of a decimated run frozen only by what its processed crossings see
     - ``pedrun_isolated``
     - written
     - ``MIN_TOT`` 2 without peak-only; a pulse over threshold on one processed crossing only,
       which gates the channel's own update and gives no hit; a neighbour over threshold on a
       processed crossing, which gates nothing; a pulse over threshold on skipped crossings
       only; a BCR and a RESYNC after a processed crossing, so that two processed crossings
       follow each other, with a hit on the first of them on a left edge channel and its edge
       bit, and the gated updates of a neighbour on both. Before the BCR the time over
       threshold reaches 2 on the processed crossing before the pair, and D falls from there,
       so the hit is no peak and does not count. Before the RESYNC the hit comes from the
       look-ahead and its peak counts. L1As are rejected in PEDESTAL

       Points ``capture_skipped``, ``skipped_at_decim`` (bin ``decim_3``) and
       ``bypassed_sample``. The BCR and the RESYNC fall on processed crossings. Which updates
       are gated, and the hit of each pair, are counted by the test, as in ``pedrun_pulses``.
   * - Edge bits of decimated chips
     - ``pedrun_edges``
     - written
     - both adjacent chips decimated like this chip, with bits only for the first crossing of
       a processed pair, and spikes on this chip's edge channels on lone processed crossings
       (zero edge outputs) and on the first crossing of a pair (sent); then the adjacent chips
       in RUN with bits on every crossing, and the gating of every edge channel by the
       adjacent bits of processed crossings alone, with a count of updates left ungated beside
       bits of skipped crossings; then both in RUN with L1As

       Points ``capture_skipped``, ``skipped_at_decim`` (bin ``decim_3``),
       ``edge_input_in_skipped_crossing`` and ``bypassed_sample``. The edge outputs and the
       gating by the adjacent bits are counted by the test, which also fails when the mixed
       part gives no update of either kind.
   * - Run-mode changes around a decimated run and the return to RUN
     - ``pedrun_modes``
     - written
     - a return while acquiring, with no noise restart; PEDESTAL with two events held by a
       stalled link and L1As on the crossings around the change; RUN again while they are held,
       with an L1A whose window lies in the pedestal stretch, which is partial and ships
       nothing because the lanes wrote only its processed crossings; baselines 8 counts up during
       the pedestal run; a return at ``DECIM`` 3 with L1As around it, ``CH_NOISE`` read after
       the update of a saturated return crossing (``NOISE_DEFAULT``) and after the third
       restart update, with updates in RUN on every eighth crossing only; a return on
       crossing ``B`` of a commit of ``DECIM`` 0, with ``CH_NOISE`` read after its update, 19
       updates later and past the 64 updates of the restart; a last return with a pass through
       OFF ten crossings later, whose acquisition ends the restart; no acquisition started by a
       return

       Points ``slot_returns_to_run``, ``return_primed``, ``noise_restart_begun``,
       ``noise_restart_done``, ``capture_skipped``, ``skipped_at_decim`` (bin ``decim_3``) and
       ``mode_change_with_events_outstanding`` (bins ``run_to_pedestal`` and
       ``pedestal_to_run``). The return inside an acquisition, which restarts nothing, and the
       noise read at each return are counted by the test, as in ``pedrun_pulses``.
   * - Realignment in a decimated run and across a return to RUN
     - ``pedrun_realign``
     - written
     - cuts at phase 3 of the period of a processed crossing, at phase 7 before one and at
       phase 0 between them, each followed by a read between processed crossings; a return to
       RUN at the cut crossing; returns seven and eight crossings before a cut at phases 2 and
       1, whose updates of the return crossing are not made in slots 0 to 5 and 7 to 10

       Points ``return_taken_late`` (the return at the cut crossing), ``noise_restart_after_cut``
       (the returns before a cut), ``edge_input_in_skipped_crossing`` and ``capture_skipped``.
       The cut at each phase is counted by the test, because only the phase lock's checker sees
       it, and the test compares frames, counters, every lane-resident value and
       ``PHASE_REALIGNS`` with the model.
   * - Commits of ``DECIM``, unmask and lane ungating in a decimated run
     - ``pedrun_commit``
     - written
     - ``DECIM`` 0 to 3 and 3 to 1 in PEDESTAL and 1 to 3 in RUN, where it only gates
       updates; with ``ORBIT_LEN`` 99, ``BCID_PRESET`` 23 and a BCR every 60 crossings, two
       commits whose ``B`` is ``F + 198`` on a skipped crossing: one that unmasks a channel and
       every slot of a gated lane, whose acquisitions load with the sample of the next
       processed crossing, and one back to ``DECIM`` 0, whose ``B`` stays skipped

       Points ``skipped_at_decim`` (bins ``decim_1`` and ``decim_3``),
       ``skipped_after_command`` (bin ``bcr``, a BCR to ``BCID_PRESET`` 23 in PEDESTAL) and
       ``capture_skipped``. The commits whose ``B`` is skipped and the first load after the
       unmask are counted by the test, as in ``pedrun_pulses``.
   * - Noise restart next to a realignment
     - ``pedrun_cut_corners``
     - written
     - returns on a crossing whose update decimation gates, eight crossings before cuts at
       phases 1 and 2, so that the close update of ``n - 7`` in slot 6 (and 7) follows a skipped
       update that sets the noise; acquisition starts on the cut crossing itself, from OFF into
       RUN at phase 3, by an unmask committed for it at phase 4 and from OFF into PEDESTAL at
       phase 5, while an earlier return's noise restart is in progress, read in dropped and
       unprocessed slots after the load

       Point ``noise_restart_after_cut``. The close update after the skipped one and the
       acquisition starts on the cut crossing are counted by the test, which compares frames,
       counters, every lane-resident value and ``PHASE_REALIGNS`` with the model.
   * - Realignment beside a skipped crossing after a return to RUN
     - ``pedrun_skipped_cut``
     - written
     - a return three crossings past a processed one, eight crossings of RUN and then skipped
       PEDESTAL crossings before RUN again, so the slots return once; a cut at phase 9 of the
       first skipped crossing, eight after the return, and after a second return a cut at
       phase 0 of the RUN crossing that follows a single skipped one; ``CH_NOISE`` and
       ``CH_PEDESTAL`` read between the RUN updates at ``DECIM`` 3 that follow each cut

       Points ``slot_returns_to_run`` and ``capture_skipped``. That the slots return once is
       counted by the test, which also checks that the model returns the slots read at the
       return crossing and at no later one, and compares every lane-resident value and
       ``PHASE_REALIGNS`` with the model.
   * - Realignment of the first crossing out of OFF after reset
     - ``pedrun_reset_cut``
     - written
     - four runs from reset, each leaving OFF on a crossing that a realigning strobe cuts:
       into RUN at phases 1 and 9 and into PEDESTAL at ``DECIM`` 0 at phases 5 and 9; one
       channel of each slot has its first samples masked until a commit at an orbit start or
       saturated for forty crossings, so no acquisition loads with the first sample;
       ``CH_PEDESTAL``, ``CH_NOISE`` and ``CH_STATUS`` read in saturated still windows before
       and after each load

       Counted by the test, which also checks that the cut drops slots of both kinds and that
       the model returns no slot to RUN, and compares frames, counters, every lane-resident
       value and ``PHASE_REALIGNS`` with the model after each run.
   * - Realignment beside a lane gated since reset
     - ``pedrun_gated_cut``
     - written
     - every used slot of lane 1 masked from reset, so the lane is gated when it leaves OFF
       into RUN; the unmask of slot 0 alone committed for an orbit start B, with
       ``ORBIT_LEN`` 32, and a cut at phase 3 of that crossing, which drops slots 5 to 10 of
       the crossing before; ``CH_PEDESTAL``, ``CH_NOISE`` and ``CH_STATUS`` of slots 5 to 7
       read after the updates that follow, with ``NOISE_DEFAULT`` at 3000

       Counted by the test, which also checks that no slot of the lane acquires before B, that
       slot 0 starts to acquire at B while slots 5 to 7 stay masked, never acquire or return
       and keep the noise of reset in the model, and compares frames, counters, every
       lane-resident value and ``PHASE_REALIGNS`` with the model.
   * - Realignment beside a lane gated after or across a return to RUN
     - ``pedrun_gated_return``, ``pedrun_gated_return_phase0``, ``pedrun_gated_lost_return``
     - written
     - a return from a pedestal run at ``DECIM`` 3 with every used slot of lane 1 masked from an
       orbit start B1, either from the crossing after the return (B1 - 1) or across it (return
       at B1 + 11); the unmask of slot 0 alone committed for B2 = B1 + 64, with ``ORBIT_LEN``
       32, and a cut at phase 3 or 5 (``pedrun_gated_return``) or 0
       (``pedrun_gated_return_phase0``) of P(B2) after the first, and at phases 0, 3 and 5
       after the second (``pedrun_gated_lost_return``); the commit at B1 raises
       ``NOISE_DEFAULT`` from 3000 to 5000; ``CH_PEDESTAL``, ``CH_NOISE`` and ``CH_STATUS`` of
       the masked slots read after the updates that follow, each run from reset

       Counted by the test, which also checks that the masked slots dropped at B2 - 1 return
       at B1 - 1 in the first kind and never in the second, never acquire or return after
       it, and keep the noise of the return or of the pedestal run in the model, that slot 0
       acquires from B2, and compares frames, counters, every lane-resident value and
       ``PHASE_REALIGNS`` with the model.
   * - Tower sums of clusters, towers across two slots in the 100-channel build
     - ``tp_clusters``
     - written
     - 150 crossings of clusters over the tower map, a seed of 20 to 4000 counts with shares of
       1% to 40% (at least 2 counts) on its map neighbours; on every tower whose channels lie in
       two slots (towers 2, 7, 12, 17 and 22 at 100 channels) the pattern 100, 200, 400 and 800
       counts, first whole and then each slot's part alone in the next two crossings

       Counted by the test, which also finds the split towers itself and fails when the
       100-channel build has none. Every word is checked against the model by the harness and
       against the test's own tower sums and codes.
   * - Contribution threshold, tower codes and the saturation mark
     - ``tp_codes``
     - written
     - values 2 to 9 around ``TP_THRESHOLD`` 4; sums ``2^k - 1`` and ``2^k`` for every exponent
       with ``SHIFT`` 0, and through ``SHIFT`` 3 with the truncated sums ``8m + 7``; random sums
       up to 60000; values 99 to 101 at threshold 100; a channel saturating alone, a masked one
       and one with ``TP_ENABLE`` clear held at full scale for 40 crossings; a shadow replay of
       full-scale samples; samples under the pedestal at threshold 0; ``SAT_LEVEL`` 2000 under
       a threshold of 4000

       Counted by the test, which computes each code and header from the samples it forced. The
       replay has no expected words set, so its checks count mismatches.
   * - Commit of every trigger-primitive setting while running
     - ``tp_commit``
     - written
     - ``ENABLE`` cleared and set, ``SHIFT`` 2, ``TP_THRESHOLD`` 50, ``CH_CTRL.TP_ENABLE``
       cleared and set on half of the channels, and all four at once, each for an orbit start
       ``B`` with pulses on every channel from ``B - 2`` to ``B + 1``; the frames of ``B - 4`` to
       ``B + 2``

       Counted by the test. The frame of ``B`` goes out with the old ``ENABLE`` and the new
       values of the other settings.
   * - Frames across run-mode and ``ENABLE`` changes
     - ``tp_modes``
     - written
     - pauses in PEDESTAL of 1, 2 and 8 crossings and in OFF of 1 and 5, written at phases 0
       to 7 of a frame in flight; the three frames before each pause whole, no word for an
       inactive crossing; zero towers while the slots acquire after OFF, and live towers from
       the first crossing after it; ``ENABLE`` off and on twice

       Counted by the test, with the run mode of each crossing taken from the
       ``RUN_MODE`` writes and their cycles.
   * - Realignment in mid-frame
     - ``tp_realign``
     - written
     - a cut at every phase 0 to 9 with pulses on every channel from ``n - 4`` to ``n + 2``; the
       cut frame of ``n - 3`` with ``min(p, TP_WORDS) + 1`` words, the frame of ``n - 1``
       with slots 0 to ``p + 1`` and LOST for ``p <= 8``, the frame of ``n`` with zero towers
       and LOST

       Counted by the test, which also reads ``PHASE_REALIGNS``.
   * - Reset in mid-frame and an access in the first cycle after it
     - ``tp_reset``
     - written
     - resets inside a frame and at its header; the trigger-primitive ports zero in every cycle
       of reset and of the release; a read of ``TP_CTRL`` and a write of it in the first cycle
       after reset; no word with ``ENABLE`` at its reset value, nor before the first TP-active
       crossing of the next lock

       Counted by the test, which watches the ports in every cycle.
   * - Acquisition after OFF and after an unmask
     - ``tp_acquire``
     - written
     - RUN from OFF after reset and again after five crossings in OFF, with pulses on the
       three crossings before and after the end of acquisition, and on a channel whose pulses
       during acquisition delay its end; a mask and an unmask of one channel per tower
       committed while running, which gates two lanes of the default build, with pulses on
       ``B - 1``, ``B + 71`` and ``B + 72`` of the unmask

       Counted by the test, which takes the end of each acquisition from the rules of
       Acquisition. From reset the pedestal is 0 until the load, so the seven crossings after
       it are over threshold, skip their updates, and the towers stay zero up to ``c + 78``.
   * - ``OF_CTRL`` and the direct OF registers: reset values, read-back, byte strobes and
       refused writes
     - ``of_regs``
     - written
     - reset values of ``OF_CTRL``, ``OF_TIME_MIN``, every ``OF_COEF`` word and every
       ``OF_SET_k`` word of the build, and ``STATUS`` after reset; the ``OF_SET_k`` words that
       the build does not have refused for reads and writes; four patterns and each byte lane
       while the filter is idle; after an unlocked commit of ``ENABLE``, writes of
       ``OF_TIME_MIN``, two coefficients and ``OF_SET_0`` (with no byte strobe) refused and read
       back unchanged, and a write of ``OF_CTRL`` taken; ``RECORDS_ONLY`` alone committed, with
       ``STATUS[9]`` at 0 and a direct write taken; locked commits of ``ENABLE`` and of 0 with
       direct writes until ``STATUS[9]`` follows; ``STATUS`` read every three cycles from four
       start offsets across both edges of ``STATUS[9]``; every direct write's ``apb_pslverr``
       and every read of ``STATUS`` and of a direct register against the model. Default, minimum
       and partial builds

       Points ``of_write_refused`` (bins ``coefficient``, ``of_set`` and ``time_min``) and
       ``commit_sets_records_only``, from the commit of ``RECORDS_ONLY`` alone. The patterns and
       the comparison with the model are counted by the test.
   * - OF worked examples and record arithmetic of the model
     - ``model_selftest``
     - written
     - the example frame of the specification with OF, with samples and records-only, encoded
       and decoded; a frame with ``H0[9]`` and not ``H0[8]`` refused by the decoder; an event
       with no channel; ``E`` rounding half up and clamped, ``tau`` rounding half away from zero
       and clamped, the time rule at ``OF_TIME_MIN`` and for a saturated channel, taps past
       ``W`` unused; busy and refused writes on a scripted record of two events with OF and two
       commits of ``ENABLE``; the ``OF_SET_k`` words of the reduced builds; records against a
       second form of the rules on random windows

       Counted by the test, which runs the model alone.
   * - Records, order and rate of the optimal-filter unit
     - ``optimal_filter`` unit test
     - written
     - the worked example; directed sums at and past both clamps of ``E`` and of ``tau``, around
       ``E`` = 0 and 1, ``S_A`` = 512 with the rounding halves of ``S_F``, sums past ``2^31``
       and saturated channels; every ``W`` from 1 to 8; ``E`` one under and at ``OF_TIME_MIN``
       for 0, 1, 2, 131071 and random values; ``W = 1`` on every channel, two records a cycle;
       2,500 random frames with random sets, ``OF_TIME_MIN`` and channel counts (none to all
       128), items at two a cycle, at 0 to 2, with gaps, or at 1 or 2, and pops in 10% to 100%
       of cycles. Every record against the rules of the specification as the bench computes
       them, at the port within 64 cycles of its channel's last item, and no record valid after
       a frame's last

       Counted by the bench, which drives ``dky_optimal_filter`` alone with its checker bound.
       ``make coverage`` merges the cover points of the top-level runs only.
   * - Every window and offset with OF, the four sets in use
     - ``of_windows``
     - written
     - every ``W`` from 1 to 8 with ``OFFSET`` 0, an interior offset from ``W = 3`` on and
       ``OFFSET`` ``min(W, 7)``, which is clamped to ``W - 1`` below ``W = 8``; an optimal
       baseline-free set, a random baseline-free set and two arbitrary sets spread over the
       channels, rewritten for each ``W`` after ``ENABLE`` is committed to 0 and ``STATUS[9]``
       reads 0; pulses on four channels in three events per setting; every record against the
       model and the model against the rules of Records

       Points ``of_window`` (every bin), ``of_set`` (every bin) and ``of_two_records`` (at ``W =
       1``). The test fails when a window class or a set was not framed with OF.
   * - Single accepts and bursts of 16 with OF
     - ``of_single_accepts``, ``of_burst16``
     - written
     - at ``W`` = 3 to 8, single accepts with nothing outstanding, and bursts of 16 accepts on
       consecutive crossings with the link ready 8 in 11 cycles, every one accepted and framed
       with OF; records against the model

       Points ``of_window`` (bins ``w3`` to ``w8``), ``of_set`` and, in the bursts,
       ``accept_with_fifteen_outstanding``.
   * - Records free of a drifting baseline
     - ``of_baseline_drift``
     - written
     - a baseline drift of 0.1 count per crossing, about 300 counts over the run, and pulses of
       700 counts on three channels with an optimal baseline-free set at ``W = 5``; their
       energies within five noise deviations of their median, a fitted line moving by less than
       three, and the median at ``4 * 700`` quarter counts within 2%; a channel on the same set
       with the baseline let in, which must follow the drift; records against the model

       The energies are measured by the test.
   * - Lane gated and ungated with OF
     - ``of_lane_gate``
     - written
     - every channel of a lane masked and unmasked by commits with L1As around both ``B``;
       gated, not-writing, partial and whole frames with records for exactly the shipped
       channels, against the model

       Point ``event_partial``. The test fails when no frame is partial or none has the lane
       gated.
   * - Keep-all with OF
     - ``of_keep_all``
     - written
     - keep-all at ``W`` 5, 8 and 3 with every ninth channel masked; a record for every unmasked
       channel in nine frames

       Points ``event_keep_all`` and ``keep_all_mode``.
   * - Saturated samples and the time rule
     - ``of_saturated``
     - written
     - ``SAT_LEVEL`` 12000; samples of 12000 and 16383 at each place in the window, 11999, 12000
       just outside the window and a large unsaturated step; the saturated flag and an invalid
       time exactly when a sample at or above the level is in the window, also where ``E`` would
       give a time

       Point ``of_time_invalid`` (bin ``saturated``).
   * - Energy at its edges, the clamps and ``OF_TIME_MIN``
     - ``of_energy_edges``
     - written
     - ``S_A`` negative, 0, -513, -512, 511, 512, 1535 and 1536; ``E`` one under and at
       ``OF_TIME_MIN`` for ``OF_TIME_MIN`` 400, 0, 1, 131071 and 2, each written with ``ENABLE``
       committed to 0; ``E`` at and past both clamps; the other channels random

       Points ``of_time_invalid`` (bins ``below_one`` and ``below_time_min``) and
       ``of_energy_clamp`` (both bins).
   * - Time rounding and clamps
     - ``of_time_clamp``
     - written
     - ``OF_TIME_MIN`` 0; ``S_A`` = 512, the smallest divisor with a valid time, with ``S_F``
       over the rounding halves and both clamps; ``S_A`` = 513 and 1024 at the clamp boundaries;
       sets with large ``b`` that drive ``tau`` to both clamps; random sums

       Point ``of_tau_clamp`` (both bins).
   * - Refused direct writes and the edges of ``STATUS[9]``
     - ``of_refused_writes``
     - written
     - a coefficient, ``OF_SET_k`` and ``OF_TIME_MIN`` write each refused with ``ENABLE``
       active, and again with ``ENABLE`` committed to 0 behind an event with OF whose last word
       the link holds; a write ending one cycle after that last word refused and one ending two
       cycles after it taken; writes and ``STATUS`` reads ending at phases 0 and 1 of ``P(B)``
       of commits that raise and lower ``ENABLE``; records with the values written, and
       ``TMR_CORRECTED`` at 0

       Point ``of_write_refused`` (every bin). The placed edges are counted by the test, which
       compares every ``apb_pslverr`` and ``STATUS`` read with the model.
   * - Upsets of the direct OF registers during a frame with OF
     - ``of_scrub``, public build
     - written
     - an upset in one copy of a coefficient, of ``OF_SET_1`` and of ``OF_TIME_MIN``, each
       placed just after a frame with OF starts, six in all; each repaired within 256 cycles,
       ``TMR_CORRECTED`` at 6 and its sticky bit set, records and read-back unchanged

       Point ``tmr_correction_optimal_filter``.
   * - Truncation with OF, with samples and records-only
     - ``of_truncation``
     - written
     - a stalled link and seven keep-all events at ``W = 8`` with records, then again
       records-only; records only for the shipped channels; ``TRUNCATED_EVENTS`` against the
       truncated frames

       Points ``event_truncated``, ``records_only_frame`` and ``commit_sets_records_only``.
   * - Commits of ``OF_CTRL`` while running
     - ``of_records_only``
     - written
     - commits of every ``OF_CTRL`` value while running, ``RECORDS_ONLY`` alone included, with
       L1As at ``B - 3``, ``B - 1``, ``B``, ``B + 1`` and ``B + 2`` and the link ready in 30% of
       cycles; each frame's ``H0[9:8]`` from the setting active for its trigger

       Points ``records_only_frame`` and ``commit_sets_records_only``.
   * - Realignment with OF
     - ``of_realign``
     - written
     - a realigning strobe at every phase 0 to 9 with L1As before, at and after the cut,
       keep-all and OF on; the L1A taken with the strobe framed with no channel and ``H0[8]``
       set; partial frames; ``PHASE_REALIGNS`` at 10

       Points ``of_frame_without_channels`` and ``event_partial``. The cut at each phase is
       counted by the test.
   * - Reset in the payload and in the OF section
     - ``of_reset_midframe``
     - written
     - resets in the payload and in the OF section of frames with samples, and in the OF section
       of a records-only frame; frames up to the reset against the model and the words sent of
       the abandoned frame against the start of its prediction; the OF registers at their reset
       values and ``STATUS`` at 0 after each reset; ``OF_TIME_MIN`` read and a coefficient
       written in the first cycle after reset, then frames that use it

       Points ``reset_in_frame`` and ``records_only_frame``.
   * - End to end with OF under random backpressure
     - ``e2e_of``
     - written
     - clusters and random ready, a table drawn for ``W = 5`` with ``OF_TIME_MIN`` 0 to 100,
       frames with samples and records, then ``RECORDS_ONLY`` committed with events in flight;
       every frame against the model. Default, minimum and partial builds

       Points ``records_only_frame``, ``commit_sets_records_only`` and ``stall_inside_frame``.
       The test fails when frames with and without samples were not both sent.
   * - Random OF settings in random configurations
     - ``random_config``
     - written
     - in about half of the seeds, from a generator of its own so that a seed without OF keeps
       its earlier stimulus: a drawn table, ``ENABLE`` and ``RECORDS_ONLY`` committed with the
       other settings, and during the traffic a new table written with the filter idle,
       ``RECORDS_ONLY`` toggled by a commit with events in flight, or the filter switched off;
       every frame against the model

       Points ``of_window``, ``of_set``, ``records_only_frame`` and
       ``commit_sets_records_only``, seed by seed.
   * - Coefficients made for the bench's pulse
     - ``of_coefficients``
     - written
     - every ``W`` from 3 to 8 with every offset: the constraints of Coefficients before and
       after quantization to S3.12, raw sums exactly 0, and the noise gains against the
       projection of the pulse; a noiseless pulse on a baseline through the record rules; the
       first-order response to a shift; the worked example of the OF section read back. Default
       and minimum builds

       Counted by the test, which runs the model and the coefficient design alone.
   * - Precision of the records, one LSB on 99.9% of records
     - ``of_precision``
     - written
     - clusters of 10 to 6000 counts at 20% occupancy, saturating ones among them, at random
       phases against Poisson triggers, four sets made for ``W = 5`` on random channels; every
       ``E`` and every valid, unclamped ``tau`` against double precision from its shipped
       samples, each within one LSB on 99.9% of at least 1,000 records

       Point ``of_time_invalid`` (bin ``saturated``). The fractions are measured by the test.
   * - Resolution of ``A`` and ``tau``
     - ``of_resolution``
     - written
     - keep-all records-only events with a pulse on every channel, amplitudes 50 to 4000 counts
       and phases -0.5 to 0.5 crossing, over a baseline drift of 20 counts over 4,000 crossings;
       the spread of ``A`` and of ``tau`` in each cell within the bounds of the white noise, and
       at phase 0 the bias within five standard errors of the quantized weights

       Point ``records_only_frame``. The bias and spread are measured by the test.
   * - Throughput with OF at 1 MHz and 30% kept occupancy (no truncation, target)
     - ``of_throughput``
     - written
     - the run of ``throughput`` with every event framed with OF records after its samples; no
       truncated frame, no L1A rejected with 16 outstanding, ``TRUNCATED_EVENTS`` against the
       frames, and every measured frame with OF

       Points ``stall_inside_frame`` and ``stall_at_last_word``. The target is measured by the
       test.
   * - Output volume with OF at 20% occupancy
     - ``of_volume``
     - written
     - the same 20%-occupancy traffic at 1 MHz in three parts, with OF off, OF with samples and
       records-only, against the unsuppressed readout; every frame with the length that the
       frame format gives for its ``H0`` and the ``H0[9:8]`` of its part. Default and minimum
       builds

       Points ``records_only_frame`` and ``commit_sets_records_only``. The volumes are measured
       by the test.
   * - Activity of the 20%-occupancy run with trigger primitives and OF on
     - ``power_run_tp_of``, in ``make power``
     - written
     - the traffic of ``power_run_tp`` with a table made for the bench's pulse at ``W = 5`` and
       ``ENABLE`` committed with ``TP_CTRL.ENABLE``, so every event carries records after its
       samples; frames, lane values and trigger-primitive words against the model

Line and branch coverage
------------------------

``make coverage`` builds the default, minimum, partial and public builds with plain Verilator,
line coverage and the cover points, runs every unit test and top-level run of ``make test`` on
them and merges the coverage data of the top-level runs. CI runs it after ``make test``. It
fails when a run fails or leaves no data, when lines or branches fall below 90%, and when a
cover point is never hit and not listed under cover points not hit. ``make test-plain`` runs
the same binaries.

The figures count the RTL under ``rtl/``. The bound checkers and the macro models are testbench
code and are left out of the figures. The only other lines left out are the bodies of the
constant functions that compute parameters and tables. They are called in ``localparam``
initialisers and generate conditions, so they run at elaboration and never in simulation.
Each is named with its reason in ``dv/coverage_exclusions.list``, and the summary fails if any
line of a listed function was hit, because such a function does run in simulation and must be
counted.

A line is hit when any instance of its module executed it in any build. A branch is one arm
of an ``if`` or of a conditional operator. Case items and ``else if`` arms count as lines.
Verilator places its points in procedural code only, so ``dky_top``, the RAM and SECDED
wrappers and the two packages, which hold instances, continuous assignments and types, have
no points and are named apart in the summary.

The table below is from the CI run on the final tree (``d5da51f``), over the 359 top-level runs
of the four builds in the test list and the seven unit runs. Earlier runs
are described after the table. The release's CI run, over 201 top-level runs, hit 2,719 of
2,730 lines (99.6%) and 781 of 796 branches (98.1%), with the lines of the excluded functions
left out, and every one of the 167 cover points. All 207 unit and top-level runs passed but the
two listed known issues.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``dky_apb_regs``
     - 24 of 24 (100.0%)
     - 12 of 12 (100.0%)
   * - ``dky_cfg_global``
     - 80 of 80 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_cfg_optimal_filter``
     - 35 of 38 (92.1%)
     - 8 of 8 (100.0%)
   * - ``dky_cfg_regs``
     - 183 of 183 (100.0%)
     - 26 of 26 (100.0%)
   * - ``dky_cfg_selftest``
     - 20 of 20 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_cfg_staged``
     - 12 of 12 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_channel_bank``
     - 171 of 173 (98.8%)
     - 69 of 70 (98.6%)
   * - ``dky_commit_ctrl``
     - 48 of 50 (96.0%)
     - 18 of 18 (100.0%)
   * - ``dky_derandomizer``
     - 96 of 96 (100.0%)
     - 36 of 36 (100.0%)
   * - ``dky_event_builder``
     - 167 of 169 (98.8%)
     - 47 of 48 (97.9%)
   * - ``dky_event_builder_lane``
     - 114 of 115 (99.1%)
     - 46 of 46 (100.0%)
   * - ``dky_hit_finder``
     - 128 of 128 (100.0%)
     - 36 of 36 (100.0%)
   * - ``dky_input_capture``
     - 82 of 82 (100.0%)
     - 18 of 18 (100.0%)
   * - ``dky_lane``
     - 162 of 171 (94.7%)
     - 56 of 56 (100.0%)
   * - ``dky_lane_history``
     - 127 of 127 (100.0%)
     - 48 of 50 (96.0%)
   * - ``dky_latency_buffer``
     - 85 of 85 (100.0%)
     - 34 of 34 (100.0%)
   * - ``dky_link_framer``
     - 316 of 318 (99.4%)
     - 74 of 74 (100.0%)
   * - ``dky_link_packer``
     - 67 of 67 (100.0%)
     - 22 of 22 (100.0%)
   * - ``dky_link_walker``
     - 81 of 81 (100.0%)
     - 16 of 16 (100.0%)
   * - ``dky_monitor``
     - 48 of 48 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_neighbor_keep``
     - 122 of 122 (100.0%)
     - 42 of 42 (100.0%)
   * - ``dky_optimal_filter``
     - 303 of 303 (100.0%)
     - 70 of 70 (100.0%)
   * - ``dky_pedestal_tracker``
     - 255 of 256 (99.6%)
     - 63 of 64 (98.4%)
   * - ``dky_phase_lock``
     - 49 of 49 (100.0%)
     - 12 of 12 (100.0%)
   * - ``dky_pz_filter``
     - 237 of 237 (100.0%)
     - 36 of 36 (100.0%)
   * - ``dky_sat_counter``
     - 7 of 7 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_self_test``
     - 107 of 107 (100.0%)
     - 35 of 36 (97.2%)
   * - ``dky_tmr_copy_gates``
     - 4 of 4 (100.0%)
     - 0 of 0 (100.0%)
   * - ``dky_trigger_primitive``
     - 216 of 217 (99.5%)
     - 65 of 66 (98.5%)
   * - ``dky_trigger_timing``
     - 270 of 271 (99.6%)
     - 83 of 84 (98.8%)
   * - ``dky_clock_gate``
     - 3 of 3 (100.0%)
     - 2 of 2 (100.0%)
   * - ``dky_crc32_step``
     - 9 of 9 (100.0%)
     - 0 of 0 (100.0%)
   * - ``dky_fifo``
     - 18 of 18 (100.0%)
     - 14 of 14 (100.0%)
   * - ``dky_reset_sync``
     - 6 of 6 (100.0%)
     - 4 of 4 (100.0%)
   * - ``dky_tmr_reg``
     - 16 of 16 (100.0%)
     - 8 of 8 (100.0%)

The lines and branches that were not hit are sorted by reason below. None of them is excluded.

.. list-table::
   :header-rows: 1

   * - Reason
     - Lines
     - Branches
     - Where and what
   * - Unreachable
     - 6
     - 0
     - Default arms of state machines whose case lists every state, in ``dky_commit_ctrl``
       (2), ``dky_link_framer`` (2), ``dky_event_builder`` (1) and ``dky_event_builder_lane``
       (1).
   * - No test drives ``test_mode``
     - 0
     - 8
     - The ``else`` arms of flop enables whose clock gate opens on the same condition, in
       ``dky_input_capture`` (3), ``dky_monitor`` (2), ``dky_latency_buffer`` (1),
       ``dky_neighbor_keep`` (1) and ``dky_sat_counter`` (1). Only ``test_mode`` opens such a
       gate without the enable, and every test holds it at 0.
   * - No test drives counter saturation
     - 0
     - 1
     - The saturating arm of ``dky_sat_counter``, which holds the 32-bit event counters and
       ``ST_COUNT``.
   * - No test drives a large window offset
     - 1
     - 2
     - The limit of ``off`` to ``W - 1`` in ``dky_event_builder`` and ``dky_link_framer``. No
       test writes a ``WINDOW.OFFSET`` larger than ``W_MINUS_1``.
   * - No test drives a realignment that drops a prime
     - 2
     - 0
     - ``dky_lane`` arms again an acquisition prime that a realigning strobe dropped. No run
       realigns while a dropped slot carries a prime.
   * - No test drives an L1A with the RESYNC look-ahead
     - 1
     - 1
     - ``dky_trigger_timing`` clears the spacing history for an L1A accepted while the
       look-ahead flag of a RESYNC is set.
   * - No test writes a pedestal weight above 12
     - 1
     - 0
     - ``dky_pedestal_tracker`` takes ``PEDESTAL.K`` of 13 to 15 as 12. No run of the last CI
       run wrote such a value.
   * - No test drives an unclean sample at a reload
     - 0
     - 1
     - ``dky_pedestal_tracker`` waits in the reload step of acquisition while the slot's sample
       is saturated, masked or gated. No run of the last CI run gave such a sample there.
   * - No test realigns as a map copy falls due
     - 0
     - 1
     - ``dky_channel_bank`` takes the copied neighbour map at a realigning strobe that falls
       while the copy of a commit is due.
   * - Not classified
     - 0
     - 1
     - ``dky_self_test`` starting a replay in a capture cycle. Whether a replay can start there
       has not been decided from the specification.

Later, in a coverage build of the minimum build, the 107 runs of that build in the test list hit
21 of 36 branches in ``dky_pz_filter``, 34 of 42 in ``dky_neighbor_keep``, 15 of 18 in
``dky_input_capture`` and 2 of 4 in ``dky_monitor`` and ``dky_sat_counter``, the same counts as
the CI run over all four builds. All but one of the 29 branches missed there are ``else`` arms of
flop enables whose clock gate opens on the same condition (15, 8, 3, 2 and 1 in the order above).
The last is the saturating arm of ``dky_sat_counter``. ``test_mode_idle`` reaches the first kind
with the gates forced open, and ``counter_saturation`` reaches the second in the public build.
With both, the five files hit every branch, and none is excluded. A ``make coverage`` over the
whole test list with these tests, 266 top-level runs of the four builds, then hit 3,169 of 3,190
lines (99.3%) and 909 of 918 branches (99.0%), and all 205 cover points. Every file was at 95% or
more of its lines and branches but ``dky_lane``, at 94.7% of its lines.

The CI run on the tree with the registered boundary inputs, the history's written flags and the
explicit enables of the neighbour keep and channel bank (288 top-level and unit runs passed, the
two listed known issues failing as listed) hit 3,189 of 3,210 lines (99.3%) and 915 of 924
branches (99.0%), and all 205 cover points. The lowest files were ``dky_lane`` at 94.7% of its
lines and ``dky_lane_history`` at 96.0% of its branches. ``dky_pz_filter``,
``dky_neighbor_keep``, ``dky_input_capture``, ``dky_monitor`` and ``dky_sat_counter`` hit every
line and branch.

The optimal filter adds ``dky_optimal_filter`` and ``dky_cfg_optimal_filter`` to the figures.
In the CI run on ``f687491`` (345 top-level and unit runs passed, the two listed known issues
failing as listed) ``make coverage`` hit 3,579 of 3,603 lines (99.3%) and 1,000 of 1,008
branches (99.2%), and all 232 cover points. ``dky_optimal_filter`` hit every line and branch.
``dky_cfg_optimal_filter``, at 92.1% of its lines, is the lowest file: its three missed lines
are the body of ``set_word_width``, a constant function that sizes the ``OF_SET`` groups at
elaboration and is not yet named in ``dv/coverage_exclusions.list``, so it counts as missed.
The lowest file by branches is ``dky_lane_history`` at 96.0%.

In the CI run on ``d5da51f`` (364 top-level and unit runs passed, the two listed known issues
failing as listed) ``make coverage`` hit 3,668 of 3,692 lines (99.3%) and 1,020 of 1,028
branches (99.2%), and all 232 cover points, with the same lowest files. The link framer's flag
buffer and close-up and the optimal filter's product tree are hit in every line and branch; the
framer's two missed lines are its unreachable default state. In the CI run on ``f1e0369`` (358
runs) it hit 3,584 of 3,608 lines and 1,002 of 1,010 branches. The APB block's first
cycle after reset and the link packer's four-word accumulator are hit in every line and branch.

Netlist tests
-------------

``make netlist-test`` runs the synthesized netlist of the default build (from ``make synth``)
outside CI, in two runs. The netlist is simulated with the functional models of the ASAP7
cells, without timing, and with the same behavioural macro models as the RTL.

- The traffic run builds the default testbench around the netlist in place of the RTL and runs
  ``e2e_basic`` on seed 1 from a random start state, checked against the model as the RTL run
  is. The default testbench drives and reads the top ports alone, so the netlist needs no
  change to it. The fault-injection tests reach the memory arrays and the triplicated copies
  through the public build, so they do not run on the netlist.
- The reset run (``dv/netlist/dky_netlist_reset_tb.sv``) simulates in four states, with every
  flop, latch and memory word unknown at the start and every input known. ``rst_n`` is low from
  time 0 and a read of ``ID`` waits through the whole reset. Before the first clock edge, for
  eight cycles of reset and until the release has passed the synchroniser, every output that
  the specification lists for reset must be zero, and an unknown bit fails. In the first cycle
  after reset the bench starts the strobes and reads ``ID``, which must end within two wait
  states with the specification's value and no error. For 220 cycles after that, ``link_valid``,
  ``link_last``, ``apb_pready``, ``apb_pslverr``, ``alarm``, ``cal_inject`` and the edge outputs
  must be known, and ``link_valid`` must stay low because no L1A is sent.

The bound checkers bind to RTL modules, which the flat netlist does not keep, so neither run
has assertions and both check only what is seen at the ports. Plain Verilator has no unknown
values, so the reset run has no second simulator, and the traffic run on the netlist has not
been built with plain Verilator.

We ran three planted faults, each in a copy of the netlist given to the target as
``NETLIST=FILE``, to see what the two runs catch. None of them is kept.

- The asynchronous reset of the framer's output valid flop tied off: the reset run failed at
  its first check, with ``link_valid`` unknown in reset.
- One accumulator bit of a pedestal slot in lane 10 stuck at one: ``e2e_basic`` failed in the
  lane-value readback (14 channels differ in pedestal or noise). Every frame still matched.
- One XOR in the link framer's arithmetic changed to XNOR: ``e2e_basic`` passed, so that run
  does not reach the fault. The changed gate was not recorded.

To find the registers that such a gate can feed, we synthesized the framer with its walker,
packer and CRC step alone from the current RTL and followed each XOR cell to the flops it
reaches. Of 28, 25 feed only the packer's CRC register, one the top bit of the packer's word
count, one the top bit of its fill count, one the walker's queue count and one the framer's
sequencer. We then made the same change in RTL copies of the packer, on the minimum build.
Inverting CRC bit 6 failed ``commit_channel`` at its first frame with a CRC mismatch. Toggling
the top bit of the word count at each increment passed ``commit_channel`` and
``saturated_gate``, whose frames all have an even length, so the trailer's count comes out
right. It failed ``e2e_basic`` at cycle 4,768 and ``windows`` at cycle 2,931, with a wrong
trailer word count. The RTL tests therefore catch the change in either register, and no mutant
row was added for it. Which gate of the earlier netlist was changed, and why ``e2e_basic``
missed it there, is still open.

The same netlist build also passed ``apb_first_cycle``, ``reset_traffic``, ``edge_offset`` and
``shadow`` on seed 1 (``make netlist-traffic NETLIST_TEST=NAME`` runs one of them).

Cover points
------------

The cover points of the plan are covergroups at the end of the bound checkers, one
covergroup per checker, so that a checker bound to many instances adds one object per
instance to the simulator's load, not one per point. The optimal-filter checker, which is bound
to one instance, holds four. Three of them take their values as sample arguments from
different stages of the unit and are sampled once per item slot in every cycle, and the fourth
is sampled on the clock. Each point is a bin, named below as
``point`` or ``point.bin``. Verilator counts them in the ``make coverage`` build and merges
the counts over instances, builds and runs. The simulator of ``make test`` builds the
covergroups but writes no counts.

Every lane has its own pedestal tracker, so the tracker and lane checkers are the ones bound to
many instances. Their covergroups take their values as sample arguments, and each checker
samples its covergroup once a cycle. In Verilator, a covergroup that reads the module's signals
itself reads those of one lane in every lane (the last lane, in the minimum build), so every
lane counted that lane's updates and none of its own.

``cover_saturated_alone`` on the minimum build holds seven updates for saturation alone and
eight for saturation with another cause. Its run in ``make test-plain`` counts 7 in
``update_held.saturated`` and 8 in ``update_held.several``, read from its coverage data. Run
in parts, from a copy of the test in a build with the same options, the lone sample at
``SAT_LEVEL`` gives 1 and 0, the parts around a hit on the channel and on a mapped neighbour 2
and 3 each, and the calibration part 2 and 2. The held updates themselves are checked against
the model through the pedestal and noise readback.

The last column of the feature table names what each test drives and checks, and below that
the points that count it. An entry that no checker sees as a design state, such as a sweep of
the register map, a setting of the stimulus or a comparison with the model, is counted by its
test, and the column says why. Only the points below are counted from the coverage data.

A sweep of settings is counted where the design holds it, as the register values of an accept
(``window_offset``, ``latency_at_accept``). The reset points keep the state of the cycle before
the reset through the reset, and count only after the first cycle out of reset, so that the
random start state gives no hit.

The thirteen covergroups of ten checkers hold 232 points. 167 of them came with the rest of
the feature table by the release, 15 with decimated pedestal runs, in the trigger timing, input capture,
neighbor-keep, lane and pedestal tracker checkers, 23 with trigger primitives, in the
trigger-primitive and lane checkers, and 27 with the optimal filter, 20 in the optimal-filter
checker, 5 in the configuration registers checker and 2 in the link framer checker. The
trigger-primitive checker codes up to three towers in a cycle, so it samples its covergroup
once per tower group. The timings below are of the
167 points before the pedestal runs.
``e2e_basic`` seed 1 of the default build ran in the simulator twice, each time with and
without the added points side by side:

- at a load average of about 30, 521.8 s of user time with the points and 534.3 s without,
  on a build made before two later edits, which widened one point and took out another
- at a load average of about 12, 394.5 s with the final points and 375.4 s without

Both differences are within the spread of repeats. In the coverage build of the minimum build,
side by side, ``e2e_basic`` seed 1 took 9.8 s of user time with the added points and 10.0 s
without them, and the generated C++ grew from 35.84 to 35.96 MB.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Checker
     - Hit when
     - Tests that aim at it
   * - ``windows_overlap_two``
     - trigger timing
     - an accept's window starts inside the window of the accept before it
     - ``overlap``
   * - ``windows_overlap_three``
     - trigger timing
     - the same, and the window also starts inside the window of the accept before that
     - ``overlap``
   * - ``accept_at_orbit_wrap``
     - trigger timing
     - an accept whose triggered crossing lies in the previous orbit
     - ``bcid_wrap``
   * - ``accept_with_fifteen_outstanding``
     - trigger timing
     - an accept with 15 events outstanding, which fills the queue
     - ``sixteen_outstanding``, ``overlap``
   * - ``l1a_with_sixteen_outstanding``
     - trigger timing
     - an L1A rejected because 16 events are outstanding
     - ``sixteen_outstanding``, ``overlap``
   * - ``mode_change_with_events_outstanding.FROM_to_TO``
     - trigger timing
     - the run mode of a crossing differs from that of the crossing before, with events
       outstanding, for each of the six changes between OFF, PEDESTAL and RUN
     - ``mode_pause``, ``pause_refill``, ``pedrun_modes``, ``random_config``
   * - ``truncated_with_lane_full``
     - event builder
     - a truncated event in which a lane started with no free item in its derandomizer memory
     - ``sixteen_outstanding``, ``throughput``
   * - ``stall_inside_frame``
     - link framer
     - ``link_ready`` low on a word that is neither the first nor the last of a frame
     - ``e2e_backpressure``, ``throughput``
   * - ``stall_at_last_word``
     - link framer
     - ``link_ready`` low on the last word of a frame
     - ``e2e_backpressure``, ``throughput``
   * - ``hit_sent_left``, ``hit_sent_right``
     - neighbor-keep
     - a hit of an edge channel driven to the left or right chip
     - ``edge_offset``
   * - ``hit_from_left``, ``hit_from_right``
     - neighbor-keep
     - an edge bit of the left or right chip taken into the spatial OR
     - ``edge_offset``
   * - ``saturated_in_gate``
     - pedestal tracker
     - a saturated sample whose pedestal update is also gated by a hit
     - ``saturated_gate``
   * - ``coefficient_write_while_running``
     - configuration registers
     - a write of a filter coefficient while the run mode is RUN
     - ``commit_running``
   * - ``commit_stage_at_orbit_boundary.stage_N``
     - configuration registers
     - copy stage N (0 to 7) of a commit taken at crossing B, with the phase locked
     - ``commit_running``, ``commit_channel``
   * - ``buffer_single_error``, ``buffer_double_error``
     - configuration registers
     - a latency-buffer read counted as corrected or as uncorrectable
     - ``secded_inject``
   * - ``derandomizer_single_error``, ``derandomizer_double_error``
     - configuration registers
     - a derandomizer read counted as corrected or as uncorrectable
     - ``secded_inject``
   * - ``tmr_correction_global``, ``tmr_correction_selftest``, ``tmr_correction_channel``
     - configuration registers
     - a scrub correction in the global table, the self-test table or a channel table
     - ``tmr_scrub``
   * - ``replay_checked``, ``replay_suppressed``, ``replay_mismatched``
     - configuration registers
     - a self-test verdict of each kind on any shadow channel
     - ``shadow``, ``shadow_commit``, ``counter_clear_edge``
   * - ``window_offset.wW_offset[O]``
     - trigger timing
     - an accept with ``WINDOW`` written as W - 1 = 0 to 7 and OFFSET O = 0 to 7, 64 bins,
       offsets above W - 1 included
     - ``windows``, ``random_config``
   * - ``latency_at_accept.BIN``
     - trigger timing
     - an accept with ``LATENCY`` written as 0 (``zero_clamped``), 16, 17, the depth less one,
       the depth, or 1023 (``largest_clamped``)
     - ``latency_edges``
   * - ``accept_pair_at_window_eight.distance_N``
     - trigger timing
     - an accept whose window starts N = 1 to 8 crossings after that of the accept before it,
       both with W = 8
     - ``overlap``
   * - ``l1a_rejected_for_spacing``
     - trigger timing
     - an L1A rejected for the minimum spacing
     - ``overlap``, ``throughput``
   * - ``l1a_rejected_for_mode``
     - trigger timing
     - an L1A rejected because its crossing is not in RUN
     - ``pause_refill``, ``mode_pause``, ``throughput``
   * - ``accept_dropped_before``
     - trigger timing
     - an accept that carries the dropped-before flag
     - ``sixteen_outstanding``, ``overlap``, ``dropped_before``
   * - ``accept_l1a_at_wrap.BIN``
     - trigger timing
     - an accept of an L1A at BCID ``ORBIT_LEN`` - 1 (``orbit_last``), 0 (``orbit_first``) or 1
       (``orbit_second``)
     - ``bcid_wrap``
   * - ``accept_at_longest_orbit_wrap``
     - trigger timing
     - ``accept_at_orbit_wrap`` with ``ORBIT_LEN`` at 4095
     - ``bcid_wrap``
   * - ``accept_soon_after_pause.BIN``
     - trigger timing
     - an accept in the first or second RUN crossing after a crossing in PEDESTAL
       (``after_pedestal``) or OFF (``after_off``)
     - ``mode_pause``, ``pause_refill``, ``cover_after_off``
   * - ``pause_ends_after_mode_reject.BIN``
     - trigger timing
     - a RUN crossing after a PEDESTAL (``pedestal``) or OFF (``off``) crossing in which an L1A
       was rejected
     - ``pause_refill``
   * - ``l1a_with_resync``
     - trigger timing
     - an L1A and a RESYNC in the same capture cycle
     - ``cover_l1a_resync``, ``random_config``
   * - ``bcr_away_from_preset``
     - trigger timing
     - a BCR at a crossing whose BCID is not ``BCID_PRESET``
     - ``counters``, ``random_config``
   * - ``cal_while_pending``
     - trigger timing
     - a CAL while the pulse period of the one before has not started
     - ``cover_cal_pending``, ``random_config``
   * - ``reset_with_events_outstanding``
     - trigger timing
     - a reset with events outstanding in the cycle before it
     - ``reset_traffic``
   * - ``event_truncated``
     - event builder
     - a truncated event
     - ``sixteen_outstanding``, ``throughput``
   * - ``event_partial``
     - event builder
     - an event with the partial flag
     - ``lane_gating``, ``mode_pause``, ``pause_refill``
   * - ``event_keep_all``
     - event builder
     - an event in keep-all mode
     - ``retention_volume``
   * - ``event_without_channels``
     - event builder
     - an event in which no channel is kept
     - ``e2e_basic``
   * - ``frame_with_selftest_alarm``
     - link framer
     - the first word of a frame taken while the self-test alarm is set
     - ``shadow``
   * - ``reset_in_frame``
     - link framer
     - a reset while a frame is offered or partly sent on the link
     - ``reset_traffic``
   * - ``pedestal_k.BIN``
     - neighbor-keep
     - a crossing with ``PED_CTRL`` k of 4, 8 or 12 (``k4``, ``k8``, ``k12``)
     - ``ped_accuracy``, ``pedestal_commit``
   * - ``keep_all_mode``
     - neighbor-keep
     - a crossing in keep-all mode
     - ``retention_volume``
   * - ``hit_with_peak_only``
     - neighbor-keep
     - a hit with peak-only hit finding on
     - ``peak_only_gate``
   * - ``cut_load_taken``
     - pedestal tracker
     - a load cut by a realignment taken by the slot's next clean update
     - ``realign_acquire``
   * - ``acquire_reload``
     - pedestal tracker
     - an acquiring slot that turns to a reload after 16 over-threshold skips in a row
     - ``acq_reset_unmask``
   * - ``update_held.BIN``
     - pedestal tracker
     - an update that the tracker holds, counted once, for saturation, a gate, the calibration
       gate or decimation, or a mask alone, or for two or more of them (``several``), where a
       gate, the calibration gate and decimation hold an update only outside acquisition
     - ``saturated_gate``, ``cover_saturated_alone``, ``random_config``
   * - ``replay_mismatched_alone``
     - configuration registers
     - a self-test mismatch verdict on exactly one shadow channel
     - ``shadow``
   * - ``access_completed.BIN``
     - configuration registers
     - an access that completes to a global register, a channel register or a lane-resident
       value
     - every test
   * - ``staged_write_waits_for_commit``
     - configuration registers
     - a staged write held while a commit is pending
     - ``commit_running``, ``commit_unlocked``
   * - ``unmapped_access``
     - configuration registers
     - an access to a word outside the map
     - ``apb_regs``
   * - ``absent_channel_access``
     - configuration registers
     - an access to a channel that the build does not have
     - ``apb_regs``
   * - ``neighbors_1_refused``
     - configuration registers
     - an access to ``CH_NEIGHBORS_1`` refused, which only the minimum build does
     - ``apb_regs``
   * - ``run_mode_3_refused``
     - configuration registers
     - a write of 3 to ``RUN_MODE`` refused
     - ``apb_regs``
   * - ``request_at_reset_release``
     - configuration registers
     - an access whose setup phase falls in the first cycle after reset
     - ``reset_smoke``, ``apb_first_cycle``
   * - ``commit_pending_unlocked``
     - configuration registers
     - a commit pending while the phase is not locked
     - ``commit_unlocked``
   * - ``counter_clear_at_verdict.BIN``
     - configuration registers
     - a ``COUNTER_CLEAR`` taking effect one cycle before (``cycle_before``), in
       (``same_cycle``) or one cycle after (``cycle_after``) a mismatch verdict
     - ``counter_clear_edge``
   * - ``selftest_clear_at_verdict.BIN``
     - configuration registers
     - the same for a ``STICKY`` write that clears ``SELFTEST``
     - ``counter_clear_edge``
   * - ``reset_with_commit_pending``
     - configuration registers
     - a reset with a commit pending in the cycle before it
     - ``reset_traffic``
   * - ``skipped_at_decim.BIN``
     - trigger timing
     - the capture cycle of a skipped crossing with ``PEDESTAL.DECIM`` 1, 2 or 3 in place
       (``decim_1``, ``decim_2``, ``decim_3``)
     - ``pedrun_commit`` (``decim_1`` and ``decim_3``), ``pedestal_commit`` (``decim_1``
       and ``decim_2``), ``shadow_pedestal`` (``decim_1``), ``pedrun_pulses``,
       ``pedrun_isolated``, ``pedrun_edges``, ``pedrun_modes`` and ``pedrun_realign``
       (``decim_3``), ``random_config``, ``random_pedestal_run``
   * - ``skipped_after_command.BIN``
     - trigger timing
     - a skipped crossing whose capture cycle carries a BCR (``bcr``) or a RESYNC (``resync``),
       which happens when ``BCID_PRESET`` is not a multiple of ``2^DECIM``
     - ``pedrun_commit`` (``bcr``), ``random_pedestal_run`` (``bcr`` and ``resync``)
   * - ``capture_skipped``
     - input capture
     - a capture cycle whose crossing is skipped, so the capture register takes no clock edge
     - the ``pedrun`` tests, ``pedestal_commit``, ``shadow_pedestal``, ``random_config``
   * - ``slot_returns_to_run``
     - input capture
     - a physics sample presented as the return of its slot to RUN
     - ``pedrun_pulses``, ``pedrun_modes``, ``pedrun_edges``, ``mode_pause``, and every test
       that goes from PEDESTAL to RUN
   * - ``edge_input_in_skipped_crossing``
     - neighbor-keep
     - an edge bit of either adjacent chip for a skipped crossing, which is not taken
     - ``pedrun_edges``, ``pedrun_realign``, ``shadow_pedestal``, ``random_config``
   * - ``shadow_spatial_in_skipped_crossing``
     - neighbor-keep
     - an ``S`` bit of a shadow slot in a skipped crossing, where shadow slots are not skipped
     - ``shadow_pedestal``
   * - ``bypassed_sample``
     - lane
     - a physics sample that bypasses the filter in PEDESTAL
     - ``pedrun_pulses``, ``pedrun_isolated``, ``shadow_pedestal``, ``mode_pause``, and every
       test that runs in PEDESTAL
   * - ``return_primed``
     - lane
     - a filter primed with the sample of a slot's return crossing
     - ``pedrun_pulses``, ``pedrun_modes``, ``pedrun_edges``, ``mode_pause``, and every test
       that goes from PEDESTAL to RUN
   * - ``return_taken_late``
     - lane
     - a return whose sample a realignment dropped, taken by the slot's next presented crossing
     - ``pedrun_realign``
   * - ``noise_restart_begun``
     - pedestal tracker
     - the update of a return, applied or skipped, that sets ``N`` to ``NOISE_DEFAULT`` outside
       an acquisition
     - ``pedrun_modes``, ``pedrun_pulses``, ``pedrun_realign``, ``mode_pause``, and every
       test that goes to RUN after the acquisition of its pedestal start
   * - ``noise_restart_done``
     - pedestal tracker
     - the 64th applied update of a noise restart
     - ``pedrun_modes``, and every test that makes 64 updates in RUN after such a return
   * - ``noise_restart_after_cut``
     - pedestal tracker
     - a noise restart whose return update a realignment left unmade, begun by the slot's next
       made update
     - ``pedrun_realign``, ``pedrun_cut_corners``
   * - ``tower_code_exponent.exponent_N``
     - trigger primitive
     - a tower coded with exponent N = 0 to 13, not marked
     - ``tp_codes`` (every exponent), ``tp_commit``, ``tp_modes``, ``tp_realign``
   * - ``tower_marked``
     - trigger primitive
     - a tower coded 127 for a saturated channel
     - ``tp_codes``
   * - ``tower_across_slots``
     - trigger primitive
     - a slot whose first tower adds a partial sum or mark that the slot before left, which
       only the 100-channel build has
     - ``tp_clusters``
   * - ``frame_abandoned_at_realign``
     - trigger primitive
     - a realigning strobe while a frame is on the port and its last word is still due
     - ``tp_realign``
   * - ``frame_lost``
     - trigger primitive
     - a header sent with ``LOST``
     - ``tp_realign``
   * - ``shift_commit_taken``
     - trigger primitive
     - the coding stage taking a new ``SHIFT`` with slot 0 of a crossing
     - ``tp_commit``, ``tp_codes``
   * - ``enable_commit_taken.BIN``
     - trigger primitive
     - a RUN crossing after a RUN crossing whose TP-active bit differs, set (``enabled``) or
       cleared (``disabled``) by a commit of ``ENABLE``
     - ``tp_commit``, ``tp_modes``
   * - ``threshold_commit_taken``
     - lane
     - the hit finder's working copy taking a new ``TP_THRESHOLD`` with slot 0 of a crossing
     - ``tp_commit``, ``tp_codes``
   * - ``channel_enable_commit_taken``
     - lane
     - a physics slot of a TP-active crossing presented with a ``CH_CTRL.TP_ENABLE`` other than
       at its last presentation
     - ``tp_commit``, ``tp_codes``
   * - ``of_write_refused.BIN``
     - configuration registers
     - a direct OF write refused because ``STATUS[9]`` is 1, to a coefficient (``coefficient``),
       an ``OF_SET_k`` word (``of_set``) or ``OF_TIME_MIN`` (``time_min``)
     - ``of_regs``, ``of_refused_writes``
   * - ``tmr_correction_optimal_filter``
     - configuration registers
     - a scrub correction in the direct OF registers
     - ``of_scrub``
   * - ``commit_sets_records_only``
     - configuration registers
     - the stage-0 copy of ``OF_CTRL.RECORDS_ONLY`` set by a commit
     - ``of_records_only``, ``of_truncation``, ``e2e_of``, ``of_regs``, ``of_volume``,
       ``random_config``
   * - ``records_only_frame``
     - link framer
     - the trailer of a records-only frame with at least one shipped channel pushed to the
       packer
     - ``of_records_only``, ``of_truncation``, ``of_reset_midframe``, ``e2e_of``,
       ``of_resolution``, ``of_volume``
   * - ``of_frame_without_channels``
     - link framer
     - the trailer of a frame with OF and no shipped channel pushed to the packer
     - ``of_realign``
   * - ``of_window.wW``
     - optimal filter
     - the last item of a channel at W = 1 to 8
     - ``of_windows`` (every bin), ``of_single_accepts`` and ``of_burst16`` (``w3`` to
       ``w8``), ``random_config``
   * - ``of_set.sS``
     - optimal filter
     - the last item of a channel that uses set S = 0 to 3
     - ``of_windows``, ``of_single_accepts``, ``of_burst16``, ``random_config``
   * - ``of_time_invalid.BIN``
     - optimal filter
     - a record whose time is invalid because the channel is saturated (``saturated``), ``E``
       is below 1 (``below_one``) or ``E`` is at least 1 and below ``OF_TIME_MIN``
       (``below_time_min``)
     - ``of_saturated`` and ``of_precision`` (``saturated``), ``of_energy_edges``
       (``below_one`` and ``below_time_min``)
   * - ``of_energy_clamp.BIN``
     - optimal filter
     - ``floor((S_A + 512) / 1024)`` above 131071 (``high``) or below -131072 (``low``), so
       ``E`` is clamped
     - ``of_energy_edges``
   * - ``of_tau_clamp.BIN``
     - optimal filter
     - a valid time with ``q >= 2048``, clamped to 2047 (``high``) or -2048 (``low``)
     - ``of_time_clamp``
   * - ``of_two_records``
     - optimal filter
     - two records written into the buffer in one cycle, which only ``W = 1`` gives
     - ``of_windows``, ``random_config``

Cover points not hit
--------------------

``make coverage`` fails on a cover point that no run hits unless it is listed here, in a table
row that gives the point as ``name`` and its reason in the next cell. No point is listed now.
The last two that were, ``cal_while_pending`` and ``accept_soon_after_pause.after_off``, are
hit by ``cover_cal_pending`` and ``cover_after_off`` in plain Verilator on the minimum build,
and in the last CI run ``make coverage`` over the whole test list hit all 167 points.

Of the 182 points with those of decimated pedestal runs, a ``make coverage`` over the test list
before ``ped_run_accuracy``, ``random_pedestal_run``, ``pedrun_cut_corners`` and
``pedrun_skipped_cut`` were added hit 181. The last, ``skipped_after_command.resync``, needs a
RESYNC on a skipped crossing, which no other test sends. ``random_pedestal_run`` seeds 2 and 4
of the minimum build hit it in a coverage build with the same options.

Model readings
--------------

The model once took the rules below where the specification was silent. The interface
specification now states each of them, in the section named, and the model follows that text.

- The first strobe after reset is the capture cycle of crossing 0, and its fast commands count
  (Crossing timing, Phase lock).
- Pile-up compares the first sample after lock with a previous sample of 0 (Lane arithmetic,
  Capture, saturation and pile-up).
- A ``RUN_MODE`` write that completes in cycle ``w`` acts on a capture in cycle ``w`` and on
  every later one (Run modes). A staged write acts only through a commit, whose crossing ``B``
  is the first with BCID 0 and a period that starts at ``w + 2`` or later, or the crossing
  ``2 * ORBIT_LEN`` after the first such period when none has BCID 0 (Configuration, Staging
  and commit).
- During acquisition, the 16 updates in a row of step 4 are skips for the slot's own ``over``
  bit. Any other update, or a skip for a masked or saturated sample, starts the run again
  (Lane arithmetic, Acquisition).
- A CAL replaces an earlier one whose pulse period has not started, a CAL in the capture cycle
  of that period included, and the earlier one then gives neither pulse nor gate window
  (Trigger and timing, Counters).
- Reads of staged registers, global and per-channel, return the staged value, and undefined
  bits read as zero (Configuration, APB behaviour and Register map).
- The update of a slot that a realignment drops counts as skipped for a mask in the steps of
  Acquisition, so it is no fast update and starts the run of step 4 again. It starts no
  acquisition (Crossing timing, Phase lock).
- ``STATUS[0]`` rises at the edge that ends the first strobe cycle after reset and holds until
  the next reset (Configuration, Register map).

The specification now also settles the two cases that it once left open, and the model
follows both:

- The edge outputs follow the run mode of crossing ``t``, whose bits they carry, and not that of
  ``t + 3`` (Crossing timing, Edge bits). The model forms the edge outputs of a crossing only
  when its run mode is not OFF, and ``H(t)`` only when ``t + 1`` is processed, which is the rule.
  The scoreboard compares the edge outputs of every crossing with the model, across changes of
  the run mode as well, and ``edge_mode_change`` aims its changes at the crossings of that rule.
- A ``COMMIT`` write that ends in the cycle of the first strobe after reset copies at the end of
  that cycle, and crossing 0 is processed entirely with the new values. Only what its capture
  cycle forms takes the old ones: the BCID that a BCR or RESYNC sets and a CAL (Configuration,
  Staging and commit). The model copies after the BCID of crossing 0 is formed and before its
  CAL and L1A are taken. Its CAL keeps the old ``DELAY`` (and the old ``GATE`` when that delay
  is 0), and its L1A is decided with the new ``LATENCY``, ``WINDOW``, ``TRIGGER`` and
  ``ORBIT_LEN``. ``edges_unlocked_commit`` checks the frame and the pulse of crossing 0 in this
  case against the model and against these values.

The realignment tests take the following steps of their own:

- The model finds a realignment from the capture cycles of the record, which the harness keeps
  across the slip when it moves the strobe itself. It suppresses every shadow check of a
  replay whose capture cycles from ``t_0`` to ``t_15 + 9`` hold a realigning strobe.
  ``shadow_realign`` moves the strobe by starting the record again at the slip, so after the
  slip it follows the replay schedule by crossing count, and its first replay after the slip
  comes about 100 crossings later.
- The realignment tests run with ``PILEUP.WINDOW`` at 4, the edge selects of the tower map and
  random edge inputs. The harness takes one edge value per period, and with a realigning strobe
  at phase 0 it takes the strobe cycle as the whole cut period.
- ``realign_acquire`` checks the bound of Updates around a realignment directly: after a cut at
  each phase 0 to 9 (and an ordinary strobe as the control), a spike on every channel at the
  first crossing where its hit bit must be live counts once in ``CH_HIT_COUNT``, and every slot
  then reads ``CH_STATUS[0] = 0``. Thresholds of 100 counts and no seeds keep the count of 64
  fast updates free of over-threshold skips. ``realign_prime_phase0`` runs the same check for
  an acquisition that starts nine crossings before a cut at phase 0.

Tests that read on an edge place the access with the wait states of two probes of the same
access ahead of it, or of one earlier read for ``STATUS`` and ``OUTSTANDING``. Such a test
fails when an access lands elsewhere, or when the model has no change at an edge where a read
was placed for one. The rising edge of ``STATUS[1]`` is not seen by a read, because the first
read after the ``COMMIT`` write samples cycle ``w + 1``. The model's ``STATUS[3]`` follows the
self-test sticky bit and the uncorrectable memory errors that a test gives it. The record does
not show when a memory error is reported, so ``edges_alarm_memory`` gives the cycle after the
link took the last word of the frame that carries it as the latest cycle of the sticky bit.
``status_bits`` injects no memory error.

The model gives the range of ``DR_HIGH_WATER`` after a clear from the largest lane occupancy
of each cycle, which the test supplies. The record does not show when a part completes or an
item is prefetched, so ``edges_high_water`` checks the bounds only with a standing occupancy
(every lane holds its items less the 8 of its prefetch queue while the link is stalled on a
header word) and with empty lanes.

The lane-resident values other than ``CH_HIT_COUNT`` have no change edge in the specification,
so no test places a read of ``CH_PEDESTAL``, ``CH_NOISE`` or ``CH_STATUS`` around one. The
pedestal-run tests read them while a slot makes no update, between two processed crossings of a
decimated run or while its samples are saturated. The reads start a period after the update of
the crossing before that stretch is prepared, and the test fails when they run past the
preparation of the update after it. The values expected there come from the model run on the
record up to that update.

``edges_scrub_load`` and ``edges_scrub_upset`` find the scrub visits of a group from two
repairs of an upset copy, and the second upset waits two cycles after the first repair.

The outstanding count is taken from the cycle in which the link took each frame's last word,
at the cycles that the specification gives: phase 1 of ``P(T)`` for an L1A, and the capture
cycle of ``t + 6`` for the buffer write of crossing ``t``. The scoreboard checks every frame
exactly, pauses included. A truncated frame is checked channel by channel up to the cut, and
the kept-set invariant is checked on every frame that is not truncated, in the lanes that the
frame covers.

Results
-------

The results of the last full run of ``make test`` are in the README, sections "Measured
results" and "Known issues". Every test in ``dv/tests/tests.list`` runs on the seeds and builds listed there; the tests listed in
``dv/tests/known_issues.list`` fail as described there.
