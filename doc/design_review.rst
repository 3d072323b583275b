Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it and reported faults they could show. A second review of the plan added
the cases R1 to R6. Cases S1 to S4 came from working the self-test's first description through
concrete replays before its RTL was written (S2 from the RTL's pipeline timing). A review of
the later architecture changes added the cases A1 to A5. Cases C1 to C4 came from the checks
before the release, a stress test that drives every mechanism at once and reasoning on what it
found. After release 1.0 the plans of the decimated pedestal run and of the tower trigger
primitives were reviewed in the same way and gave the cases D1 to D5 and T1 to T7. The review
of the registered strobe and fast commands at the block boundary gave the cases O4 and O5, and
that of the optimal-filter energy and time the cases O1 to O3 and O6, against a draft that
subtracted a snapshot of the tracked pedestal from the window samples. Each
row gives the failing case, its severity, the fix and the test or run that covers it. Tests are
named as in ``dv/tests/tests.list`` and the unit test folders under ``dv/unit/``. The Status
column gives the result of the covering test in the last CI run (``make test``), or of the named
target.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 18 10

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - After reset the accumulator is 0 and the baseline 400 counts, so every slot exceeds its
       threshold every crossing, every sample is gated and the pedestal never loads. Unmask and
       ungating do the same.
     - high
     - Per-slot acquisition: hit bit forced to zero, first unmasked unsaturated sample loads the
       accumulator, programmed noise default, 64 fast updates.
     - ``acq_reset_unmask``
     - passes
   * - 2
     - With L = 512 and an L1A at BCID 100, ``t0`` lies in the previous orbit, but the frame
       took the live orbit counter.
     - high
     - The accept entry holds BCID and orbit of ``t0`` with the borrow.
     - ``bcid_wrap``
     - passes
   * - 3
     - A commit of W while an event is half framed makes the framer pop a different number of
       items than were written, and the link stalls.
     - high
     - W, offset and keep-all are latched in the accept entry and travel in the descriptor.
     - ``commit_running``
     - passes
   * - 4
     - Leaving RUN clock-gates the back end mid-frame, and on return stale buffer words are
       shipped under new IDs.
     - high
     - The back end runs until nothing is outstanding. Fill counts clear when a lane stops
       writing, so windows reaching into a pause ship as partial.
     - ``mode_pause``
     - passes
   * - 5
     - A lane gated by masking its last channel keeps a full fill count and later ships words
       written before the gating.
     - high
     - The fill count clears whenever the lane does not write a crossing.
     - ``lane_gating``
     - passes
   * - 6
     - Edge bits changed at the period boundary and sampled at the same edge by the adjacent
       chip: a one-cycle strobe offset takes the wrong crossing.
     - high
     - Edge bits held for the whole period and sampled at phase 5, with a stated budget of
       -4 to +4 cycles and port delays in the constraints.
     - ``edge_offset``
     - passes
   * - 7
     - A pedestal read in the first cycle after reset, or from a gated lane, waits for a slot
       phase that never comes.
     - high
     - Lane-resident values are read through a readback path that needs neither the phase nor
       the lane clock. Wait states are bounded per register class.
     - ``apb_first_cycle``
     - passes
   * - 8
     - A commit changing the map and a mask mixes old and new values within one crossing.
     - medium-high
     - Each unit copies at the stage that crossing ``B`` reaches it, the mask travels with the
       sample, and staged writes wait until the last stage.
     - ``commit_running``
     - passes
   * - 9
     - A floor shift settles the pedestal 2^(k-11) counts low, 0.5 counts at k = 10.
     - high
     - Superseded by R3: the remainder of the shift is carried per slot.
     - ``dv/unit/pedestal``
     - passes
   * - 10
     - A per-channel info item makes a 30%-kept event 38.6% of the raw volume, above the 35%
       target.
     - high
     - Two flag bits per shipped channel in a flag section, and keep-all mode as the measured
       reference.
     - ``retention_volume``
     - passes
   * - 11
     - About 120k flops clocked every cycle cost 55 to 110 mW, and PEDESTAL mode could not
       reach 45% of the run figure.
     - medium-high
     - Clock gates per slot bank and per configuration table copy, lane gating, back end gated
       outside RUN.
     - ``make power``, ``make pnr-power``
     - run. PEDESTAL mode draws 73.9% of the run figure in the synthesized netlist and 81.2% over
       the routed units, so the 45% target is missed (a known issue)
   * - 12
     - A scrub rewrite and a commit copy hit one register in the same cycle and the scrub
       restores the old value.
     - low
     - The commit copy wins, inside the triplicated register.
     - ``tmr_scrub``
     - passes
   * - R1
     - A bit flip in the phase counter makes every later strobe, and with it every fast
       command, be ignored until reset. A stray first strobe does the same.
     - high
     - Three ignored strobes in a row at one phase realign the counter, clear the fill counts
       and count. Isolated strays are still ignored. The lanes drop the slots in flight at the
       cut rather than attribute them to the wrong crossing.
     - ``phase_realign``, ``stray_strobe``, ``realign_after_reset``
     - passes
   * - R2
     - A lane gated after a pulse primes the filter with the pulse state. The first sample
       after ungating clamps to 0 and loads the accumulator with 0. The slot then stays over
       threshold, acquisition never ends and its hits stay suppressed.
     - high
     - The first sample of an acquisition primes the filter (y = x), and a slot whose fast updates
       are skipped 16 times in a row for its own over-threshold bit reloads.
     - ``acq_reset_unmask``, ``dv/unit/pedestal``
     - passes
   * - R3
     - With integer ``y`` and a rounding constant, the pedestal settles up to half a count
       off at k = 10 to 12.
     - high
     - ``y`` keeps its fraction bits into the update, and the bits discarded by the shift are
       carried to the next update in a per-slot remainder, for the accumulator and the noise
       estimate.
     - ``dv/unit/pedestal``
     - passes
   * - R4
     - Leaving RUN clears the fill counts, so events still queued ship empty and partial.
     - high
     - The lanes keep writing the buffer while any event is outstanding.
     - ``mode_pause``
     - passes
   * - R5
     - With peak-only hits, the samples of a large pulse beyond two crossings of its peak
       update the pedestal, about 4 counts per pulse.
     - high
     - The gate also covers the slot's own unqualified over-threshold bits of t-2 to t+2.
     - ``peak_only_gate``
     - passes
   * - R6
     - A commit before the first strobe never completes, so the next staged write holds the
       APB port for good.
     - high
     - While unlocked a commit copies at once.
     - ``commit_unlocked``
     - passes
   * - S1
     - The self-test checks the first replay after reset, while the shadow slots still acquire,
       so their hit bits are forced to zero and every replay after a reset or unmask counts as
       a mismatch and raises ``alarm``.
     - high
     - A shadow check is suppressed, and counted in ``ST_COUNT.SUPPRESSED``, when its slot is
       acquiring or masked for any crossing of the replay.
     - ``shadow_acquire_off``
     - passes
   * - S2
     - The accumulator of shadow slot 10 takes the update of ``t_15`` only in ``P(t_15 + 8)``,
       so a verdict formed in ``P(t_15 + 8)`` compares the pedestal of an older crossing.
     - medium
     - The verdict is formed in the capture cycle of ``t_15 + 9``, and opportunities are skipped
       until then.
     - ``shadow``, ``selftest_smoke``
     - passes
   * - S3
     - A commit that changes a shape, an expected word or a shadow coefficient inside a replay
       mixes old and new settings in one verdict and raises a false ``alarm``.
     - medium
     - A commit whose crossing ``B`` falls from ``t_0 + 1`` to ``t_15 + 8`` suppresses the
       replay's checks. Every other value is the one active for its crossing.
     - ``shadow_commit``
     - passes
   * - S4
     - A realignment drops slots of the crossings in flight, so the shadow results of a replay
       that spans it are wrong, and a replay would also be counted by BCID after the slip.
     - medium
     - The replay counts crossings, not BCIDs, and a realignment suppresses every check of a
       replay in progress.
     - ``shadow_realign``
     - passes
   * - A1
     - A realigning strobe at phase ``p`` of ``P(n)`` drops the pedestal update prepared in its
       cycle, and the updates the rest of ``P(n)`` would have made never run, because the update
       order restarts with the phase. So ``11 - p`` slots of each lane lose one update of a
       crossing the specification keeps. At ``p = 0`` slot 5 loses that of
       ``n - 8``. With ``K = 4`` and ``Y(n - 8)`` 8 counts above ``A`` and under threshold, the
       specification's pedestal of channel 60 (lane 0) ends 0.5 count above the plan's.
     - medium
     - Specified. A cut at phase ``p`` does not make the updates prepared from that phase on:
       slots ``p + 6`` to 10 of ``n - 8`` and ``max(p - 5, 0)`` to 5 of ``n - 7``. The RTL and
       the model follow the text.
       The text also gives what the cut does to the hit counter of slot ``p + 1``, the spatial
       OR of ``n - 4`` and ``n - 3`` and the edge inputs of ``n - 3``.
     - ``phase_realign``, pedestal, noise and hit counter of every slot after a cut at each
       phase 0 to 9 (phase 10 is the capture phase); ``realign_acquire``, a cut of the load of
       an acquisition and of the first crossing after OFF; default, minimum and partial builds
     - ``phase_realign`` and ``realign_acquire`` pass on the three builds. ``realign_acquire``
       first failed (leaving OFF at the crossing that the cut drops started no acquisition),
       and the capture now keeps the run mode of each slot's own last crossing
   * - A2
     - After a realigning strobe at phase 1, slot 5 takes two updates two cycles apart. The
       second forms ``m - N`` in its stage 2 in the cycle in which the first writes ``N`` in
       its stage 4, so it subtracts the old ``N`` and then adds its step to the new one. With
       ``k = 4`` and ``N`` near 0, a first error of 32 counts raises ``N`` by 2,048 and the
       second step comes out 128 too large (units of 2^-10 count).
     - low
     - Specified. The update of ``n - 7`` of a slot two or three cycles after an applied or
       loaded update of ``n - 8`` (slot 6 at ``p = 1``, slots 6 and 7 at ``p = 2``) is not
       made, unless it is itself a load.
     - ``phase_realign``, as A1
     - passes
   * - A3
     - An L1A at crossing ``T`` and a realigning strobe at phase 0 of ``P(T)``. The
       specification takes the accept decision at phase 1 of ``P(T)``, which never comes, and
       the realignment clears the fill counts at the end of that cycle. It therefore gives no
       outcome for the L1A (accepted, rejected or lost) nor the fill counts that decide its
       coverage.
     - medium
     - Specified. The case cannot arise: the strobe that carries the L1A of ``T`` ends any row
       of ignored strobes, so no strobe in ``P(T)`` realigns. The L1A taken with a realigning
       strobe is decided at phase 1 of its period, with no lane writing or covered. The fill
       counts restart after the cut crossing, because its records are not its samples, so no
       window that reaches it is covered.
     - ``realign_l1a``, L1As with the last strobe before the cut, with the realigning strobe,
       right after it and with a window over the cut, at each phase 0 to 9, and a row of
       ignored strobes broken by a strobe with an L1A, default, minimum and partial builds
     - passes
   * - A4
     - An ignored strobe in the cycle before the last cycle of a ``COUNTER_CLEAR`` access
       reaches ``STROBE_PHASE_ERRORS`` through the increment stage at the clearing edge and is
       lost, while one in the last cycle counts and leaves 1. The specification gives the edge
       at which an event changes its counter only for the self-test verdict, so the testbench
       cannot predict either outcome.
     - low
     - Specified. Each counter has an event cycle and a fixed edge after it, and the outcome
       of a clear with the event in each of the last three cycles of the access is tabled.
     - ``counter_clear_edge``, with the event of ``REJECTED_MODE``, ``STROBE_PHASE_ERRORS``,
       ``BCR_MISALIGNED``, ``ACCEPTED``, ``REJECTED_SPACING``, ``REJECTED_FULL`` and
       ``PHASE_REALIGNS`` in each of the last three cycles. The builder, ECC and scrub counters
       are not placed on those cycles, because the ports do not show their event cycle.
     - passes
   * - A5
     - Lane 0 holds 100 committed items and the link is not ready, so no occupancy changes. A
       ``COUNTER_CLEAR`` then leaves ``DR_HIGH_WATER`` at 0 until some occupancy moves, because
       the maximum tree clocks only after a change. The specification's mark is the largest
       occupancy seen since the clear, which is 100.
     - low
     - Fixed. The clear also keeps the tree's clock running for its depth, so that the standing
       occupancy loads the mark again. The specification gives the mark after a clear, and
       that an item stops being occupied when the prefetcher moves it into its queue of 8.
     - ``high_water_clear``, clears in a link stall with up to 176 items standing
     - passes
   * - C1
     - ``BCID_PRESET`` is 23, ``ORBIT_LEN`` 99, and a BCR comes every 60 crossings (or
       ``ORBIT_LEN`` is set longer than the real orbit plus the preset). The BCID never
       reaches 0, so a commit never finds its crossing ``B``, and every staged or ``COMMIT``
       write holds ``apb_pready`` low until reset. The commit that would correct
       ``ORBIT_LEN`` can never take effect.
     - high
     - Fixed. When none of the ``2 * ORBIT_LEN`` crossings from the first candidate has BCID 0,
       the next one is ``B``. A staged write then waits at most
       ``11 * (2 * ORBIT_LEN + 10) + 8`` cycles. Aligned operation, and one stray BCR or
       RESYNC, leave ``B`` where it was.
     - ``commit_fallback``, with misaligned BCRs, with BCRs stopped and with aligned BCRs, and
       the configuration checker's assertion that a commit completes within the bound
     - passes
   * - C2
     - A BCR or RESYNC between a ``COMMIT`` write and ``B`` moves ``B`` later, so a staged
       write waited longer than the bound that the specification gave.
     - low
     - Specified. The wait-state bound of a staged write names what moves ``B``.
     - ``commit_fallback``, ``stress_mix``
     - passes
   * - C3
     - At a realigning strobe at phase 5 to 8, an adjacent chip whose strobe leads ours gives
       its bits of ``n - 2`` at the sampling edge of ``n - 3``, so the keep and gate of the
       crossings around the cut see the next crossing's bits from that side.
     - low
     - Specified in Phase lock, for every phase and offset within the tolerance.
     - ``realign_edge_lead``, and ``stress_mix`` with offsets of -4 to +4 and board delays of
       0 and 1
     - passes
   * - C4
     - Two outcomes were not given: the edge outputs of a crossing whose run mode differs from
       that of the period that sends them, and the values used for crossing 0 when a
       ``COMMIT`` write ends in the first strobe cycle.
     - low
     - Specified. The edge outputs follow the run mode of the crossing whose bits they carry,
       and such a commit applies from crossing 0 but for its BCID and CAL.
     - ``edge_mode_change``, ``edges_unlocked_commit``, and the edge outputs of every
       crossing in every test
     - passes
   * - D1
     - ``DECIM`` 2 with the filter run on processed crossings only. A pulse leaves a 500-count
       tail, and over steps of four crossings the zero no longer cancels it, so ``y`` settles
       about 556 counts low and the tracker follows it down. Once the tail is gone ``D`` is
       +265 on every crossing, the pedestal stays gated 265 counts low and the channel is kept
       in every event after the return to RUN.
     - high
     - Fixed. Physics slots bypass the filter in PEDESTAL mode (its DC gain is one) and their
       filter state stays still. At the first RUN crossing the filter is primed with the
       sample, and the specification bounds the pedestal step that the quantized DC gain
       leaves.
     - ``pedrun_pulses`` (a full-scale pulse and a calibration pulse in a run at ``DECIM`` 3,
       then RUN with L1As), ``pedrun_modes``
     - passes
   * - D2
     - The PEDESTAL-mode target is 45% of the 20%-occupancy run. The lanes, channel banks,
       input capture and neighbour OR draw most of both runs, mostly clock and control, and
       with the shadow slots processed every crossing a decimation of updates alone still
       leaves the figure near 57%.
     - high
     - Physics slots of skipped crossings stop at lane-level clock gates, the filter's clock
       stops for physics slots in PEDESTAL mode, and the channel-bank reads hold still. The
       specification fixes ``DECIM`` 3 for pedestal runs from the power by unit.
     - ``make power`` and ``make pnr-power``, with ``power_pedestal`` at ``DECIM`` 3
     - meets: synthesized 13.9 mW, 27.1% of 51.0 mW (``make power``); routed 18.7 mW, 29.3%
       of 63.8 mW (``make pnr-power``)
   * - D3
     - ``DECIM`` 2 and a minimum time over threshold of 2. A pulse over threshold on crossings
       99 to 101 is seen only at 100, so it gives no hit and no freeze of its neighbours, and a
       200-count peak moves the pedestal by 12.5 counts at ``K`` 4.
     - medium
     - Specified. A decimated run freezes updates only on what its processed crossings see,
       the slot's own unqualified over bits among them, and forms no physics hit where the next
       crossing is skipped. It is meant for running without beam, and calibration windows still
       gate.
     - ``pedrun_isolated`` (a pulse over threshold on one processed crossing, a neighbour's
       pulse, ``MIN_TOT`` 2, and processed pairs after BCR and RESYNC)
     - passes
   * - D4
     - The accuracy target at ``K`` 4 depends on the filter's noise gain, and a slow drift
       never shows the lag of ``2^(K + DECIM)`` crossings that decimation adds.
     - medium
     - With the filter bypassed a pedestal run sees the raw noise. The target is checked at
       ``K`` 4 and 8 in the pedestal-run configuration, and a drift run at ``K`` 12 reports
       the lag against ``DECIM`` 0.
     - ``ped_run_accuracy``, and ``ped_run_lag`` in ``make long``
     - passes: 0.225 and 0.057 counts RMS at ``K`` 4 and 8 against 0.3
   * - D5
     - Chip A in PEDESTAL at ``DECIM`` 2 beside chip B in RUN. A sends zeros for its skipped
       crossings, so B loses the keep of a cluster tail seeded on A's edge channel.
     - medium
     - Specified. Skipped crossings send zeros as OFF crossings do, their edge inputs are not
       taken, and adjacent chips must share run mode and ``DECIM``.
     - ``pedrun_edges`` (both adjacent chips decimated, and a mixed pair)
     - passes
   * - T1
     - The trigger frame sent a 32-bit word every cycle, 14.08 Gb/s, above the 10.24 Gb/s of the
       serializer that the readout link uses.
     - high
     - 7-bit floating tower codes, a header and ``TP_WORDS`` tower words (8 words at the
       default build) on fixed phases of every period to a dedicated serializer.
     - every word and its cycle against the model in every test with ``TP_CTRL.ENABLE`` set
       (``tp_*``, ``random_config``, the traffic tests), and the unit checker's fixed phases
     - passes
   * - T2
     - ``ENABLE`` committed for crossing ``B``, or a change from PEDESTAL to RUN: the periods
       of ``B`` and ``B + 1`` sent frames of crossings never formed, from a stale buffer, and
       leaving RUN cut a frame in its middle.
     - high
     - A TP-active bit per crossing, set in its capture cycle. Only frames of active crossings
       are sent, so a mode or ``ENABLE`` change never cuts one.
     - ``tp_modes`` (RUN, PEDESTAL, OFF and ``ENABLE`` in both directions), ``tp_commit``
     - passes
   * - T3
     - A commit of the code settings at ``P(B)``: slots still being coded for ``B - 1`` took
       the new value, so one frame mixed two configurations.
     - medium
     - Each setting is latched when slot 0 of a crossing reaches the stage that uses it, and
       the commit loads its active copy early enough for crossing ``B``.
     - ``tp_commit`` (``ENABLE``, ``SHIFT``, ``TP_THRESHOLD`` and ``CH_CTRL.TP_ENABLE`` while
       running)
     - passes
   * - T4
     - A masked channel stuck at full scale marked its tower in every frame, and at 100
       channels a shadow replay could mark a physics tower.
     - medium
     - A saturated sample marks its tower only when its channel qualifies (unmasked,
       ``TP_ENABLE``, not acquiring). Shadow and unused slots belong to no tower.
     - ``tp_codes`` (masked and TP-disabled saturating channels, a full-scale shadow replay,
       on the three builds)
     - passes
   * - T5
     - At 10 lanes, towers of one slot and four lanes became 20 towers of four and 10 of two
       channels, so a detector tower was split in two half sums.
     - medium
     - Tower ``j`` is channels ``4j`` to ``4j + 3`` at every build. The lane grouping shifts
       with the slot and a tower that spans two slots is completed from a carried partial sum.
     - ``tp_clusters`` on the 100-channel build, with towers across slot boundaries
     - passes
   * - T6
     - The CRC-8 covered only the tower words, so a flipped BCID bit in the header passed.
     - low
     - The CRC-8 covers the header's other fields as well.
     - the model's check of every header, with its CRC computed twice (bitwise and bytewise)
     - passes
   * - T7
     - The clocking section ignored every strobe at a wrong phase, while the trigger
       primitives relied on realignment.
     - low
     - The realignment after three strobes at one phase is specified (R1), and so is its effect
       on the three frames it meets.
     - ``tp_realign`` (strobes in mid-frame at several phases)
     - passes
   * - O1
     - ``W = 1``, one accept at ``T``, builder idle: the draft read word 2 of ``t0`` in ``P(T)``
       and wrote the pedestal item of slot 10 before slot 10 of ``T`` reached the subtraction
       stage in ``P(T+1)``, so the record took the pedestal of the event 16 accepts earlier, or
       never-written flops after reset. A realigning strobe in ``P(T)`` left the cut slots'
       entries unwritten for good.
     - high
     - No pedestal snapshot. The coefficient sets are baseline-free, and ``A`` and ``F`` come
       from the raw window samples alone (interface specification, section Optimal filter).
     - ``of_windows`` (every ``W`` from 1 to 8 and every offset class), ``of_single_accepts``
       (builder idle) and ``of_burst16`` (bursts of 16 accepts), each at ``W = 3`` to 8 with
       every record against the model, and ``of_realign`` (a realigning strobe at every phase
       with accepts around the cut), on the three builds
     - passes
   * - O2
     - A pedestal of 400.50 passed as a 14-bit item reads 400 or 401 in every event: with a
       five-sample amplitude filter (sum of ``a`` 1.30) ``A`` is biased by up to 0.65 counts per
       channel, against 0.75 counts of noise on ``A``, and the tracker follows the filtered
       baseline, which differs from the raw one by the filter's DC gain, about 1.3 counts more
       on ``A`` in every event.
     - high
     - As O1: no pedestal enters the filter, and the specification states the baseline-free
       constraint and what a window of fewer than 3 samples gives.
     - ``of_baseline_drift`` (a drift of 0.1 count a crossing: energies of equal pulses against
       their median and trend), ``of_resolution`` (bias and RMS of ``A`` and ``tau`` with the
       harness's baseline-free sets over a drifting baseline), ``of_precision`` (records within
       one LSB of double precision)
     - passes
   * - O3
     - Lane 3 masked (gated) for five events, then unmasked: a lane that found its snapshot
       entry by counting accepted bits slipped five entries, so every later record of its
       channels used another event's pedestal until reset.
     - high
     - As O1: there is no per-lane queue to slip, and a record depends only on its own
       channel's window samples and set.
     - ``of_lane_gate`` (a lane masked and unmasked by commits with accepts around both ``B``)
       on the three builds
     - passes
   * - O4
     - The boundary registers of ``adc_strobe`` and the fast commands are held in reset. A
       draft moved every cycle one later against the pins, the end of reset included, but a
       strobe at the pins in the first cycle after reset is still registered and captured, so
       the first pin cycle at which a strobe counts does not move.
     - medium
     - The specification states both cycles. A strobe or fast command in the last cycle of
       reset is lost, and one in the first cycle after reset has its capture cycle in the
       second. Only the timeline inside the block moves.
     - ``reset_first_cycle_strobe`` and ``reset_last_cycle_strobe`` on the three builds,
       ``apb_first_cycle``
     - passes
   * - O5
     - A register bank for the 1,792 ADC sample bits would clock every cycle in every run mode,
       about 1 mW in each run and in the pedestal run too, because no enable is known ahead of
       the registered strobe.
     - medium
     - Only the strobe and the fast commands are registered. The capture register loads the
       held ADC words from the pins on the registered strobe and stays clock-gated.
     - ``make pnr-power`` of the 20%-occupancy runs and the pedestal run on the final RTL: the
       input capture draws 2.515 and 1.411 mW, the phase lock 0.016 mW in each
     - meets
   * - O6
     - With one extra pedestal item per channel the framer's payload rate fell below the link
       rate for ``W`` of 4 or less (22.4 bits a cycle at ``W = 4`` against 23.3).
     - low
     - Gone with the pedestal item. The filter takes the items the framer takes, two a cycle,
       and its record buffer holds one record per channel, so the payload never waits for a
       record.
     - ``of_throughput``: Poisson triggers at 1 MHz on 30% kept occupancy with the link ready
       on 8 of 11 cycles, OF with samples: 0 of 120 measured frames truncated, peak
       derandomizer fill 102 items
     - passes
