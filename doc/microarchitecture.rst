Dunkery-ZS microarchitecture
============================

These notes fix the unit boundaries and the cycle timing between units. What is seen at the
ports and registers is in the Dunkery-ZS interface specification, and the types named here are
in ``rtl/dky_pkg.sv``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``dky_phase_lock``
     - boundary registers of the strobe and fast commands, phase counter, strobe checks,
       realignment
   * - ``dky_trigger_timing``
     - BCID, orbit and event counters, fast commands, accept queue, outstanding count and
       count of outstanding events with OF
   * - ``dky_input_capture``
     - capture register, per-lane slot mux, saturation and pile-up, acquisition starts, lane
       enables
   * - ``dky_lane`` (one per lane)
     - ``dky_pz_filter``, ``dky_pedestal_tracker``, ``dky_hit_finder``, ``dky_lane_history``
       (records, ``y`` and ``over`` until keep and gate arrive, buffer-word packer) and
       ``dky_channel_bank`` (staged and triplicated per-channel tables, readback mux)
   * - ``dky_neighbor_keep``
     - hit collection, edge bits, spatial OR, S history, keep and gate vectors
   * - ``dky_self_test``
     - replay schedule, shape stimulus of the shadow slots, collection of their results, verdict
   * - ``dky_latency_buffer``
     - per-lane SECDED encode, 2048x72 memory, decode, fill counts
   * - ``dky_event_builder``
     - event queue, read schedule and descriptors, with one ``dky_event_builder_lane`` per lane
       (keep selection, truncation, derandomizer writes)
   * - ``dky_derandomizer``
     - per-lane 256-item memories, prefetch FIFOs, descriptor FIFO, high-water mark
   * - ``dky_trigger_primitive``
     - lane alignment, tower adders and carry, floating coder, two frame buffers, CRC-8
       accumulators, trigger-primitive port
   * - ``dky_link_framer``
     - descriptor copy, header, bitmap, flags, payload and OF-section sequencer, items to the
       optimal filter, ``dky_link_walker`` (channel walk and lane queue) and ``dky_link_packer``
       (bit packer, CRC-32, skid buffer)
   * - ``dky_optimal_filter``
     - set and coefficient lookup, products, channel sums, energy clamp, two divider pipes,
       record buffer
   * - ``dky_apb_regs``
     - APB4 protocol
   * - ``dky_cfg_regs``
     - register decode, configuration bus to the lanes, APB responses; holds the units below
   * - ``dky_commit_ctrl``
     - crossing ``B`` and the eight commit stage pulses
   * - ``dky_cfg_global``
     - staged global registers, their triplicated active copies and scrubber, ``RUN_MODE``
   * - ``dky_cfg_selftest``
     - staged self-test registers and shape table, their triplicated active copies and scrubber
   * - ``dky_cfg_optimal_filter``
     - direct OF registers (``OF_COEF``, ``OF_SET_k``, ``OF_TIME_MIN``), their triplicated
       copies and scrubber
   * - ``dky_monitor``
     - event counters, sticky bits, ``ST_COUNT`` and ``ST_MISMATCH_0..3``

Crossing signals
----------------

``adc_strobe`` and the five fast commands are registered in ``dky_phase_lock`` as they enter
the block, in the core reset, and no other logic reads these pins. The capture is decoded from
the registered strobe, so the decode starts from flops. A "strobe cycle" in these notes is
therefore the cycle after the strobe at the pins, and every period starts one cycle later
against the pins. A strobe in the first cycle after reset is still taken and one in the last
cycle of reset is not. The ADC words are not registered again. The capture register loads them
from the pins on the capture, one cycle after their strobe, and stays clock-gated.

There is one phase lock for the whole block, so no two copies of its state can disagree after an
upset. A single register with a large fan-out, such as the registered strobe, may be
duplicated, but a state machine never is.

``dky_phase_lock`` drives, for every unit:

- ``pl_all_phase``: 0 to 10 while locked, 0 while unlocked;
- ``pl_all_capture``: high in the capture cycle (phase 10 while locked, the first strobe, or a
  realigning strobe);
- ``pl_all_start``: high in phase 0, the cycle after a capture;
- ``pl_all_locked``: high from the first phase 0 after lock;
- ``pl_tt_strobe_ok``: high in a capture cycle that carries a registered strobe;
- ``pl_all_realign``: high in a realigning capture cycle;
- ``pl_cfg_phase_error``: high in the cycle of an ignored strobe;
- ``pl_all_fcmd_bcr``, ``pl_tt_fcmd_ecr``, ``pl_all_fcmd_resync``, ``pl_tt_fcmd_cal`` and
  ``pl_tt_fcmd_l1a``: the fast commands of the cycle before, registered with the strobe. A
  command counts only with ``pl_tt_strobe_ok``.

BCR and RESYNC go to the trigger timing and the input capture, RESYNC also to the self-test, and
the other three to the trigger timing alone.

``dky_trigger_timing`` registers ``tt_all_xing`` at the capture cycle, so it describes crossing
``n`` for the whole of ``P(n)``: BCID, orbit, crossing address (``n`` modulo
``BUFFER_CROSSINGS``), run mode, calibration window, ``back_end_active`` (RUN or any event
outstanding at the capture cycle), ``skip`` and ``tp_active`` (RUN with
``cfg_tt_trig.tp_enable`` set). ``tt_lane_ped_cal_gate`` and ``tt_lane_ped_bcid`` describe
crossing ``n - 7`` during ``P(n)``, for the pedestal update.

``skip`` is set when the crossing's run mode is PEDESTAL and the low ``cfg_tt_trig.ped_decim``
bits of its BCID, as formed in the capture cycle after BCR, RESYNC or the orbit wrap, are not
all zero. ``cfg_tt_trig.ped_decim`` is the stage-0 copy of ``PEDESTAL.DECIM``, so crossing ``B``
of a commit still uses the old value. ``cfg_tt_trig.tp_enable`` is the stage-0 copy of
``TP_CTRL.ENABLE`` and is read at the capture in the same way. Both candidates of the BCID are
tested from registers and settings alone, and the input capture needs the decision in the
capture cycle itself, for its clock gate:

- ``tt_ic_skip_natural``: the crossing captured in this cycle is skipped if it takes the
  natural BCID (the successor, or 0 at the orbit wrap);
- ``tt_ic_skip_preset``: the same if it takes ``BCID_PRESET`` (a BCR or RESYNC with the strobe).

Both are meaningful only while ``pl_all_capture`` is high. ``dky_input_capture`` selects between
them with ``pl_tt_strobe_ok``, ``pl_all_fcmd_bcr`` and ``pl_all_fcmd_resync``, as
``dky_trigger_timing`` does for the record, so the strobe reaches the capture gate through a
select and an AND inside one unit. The tests are not registered a cycle ahead, because the run mode can be written in any
cycle, a realignment can capture in the cycle after a stage-0 copy, and two captures can follow
each other.

An L1A is snapshot with the fill counts and writing flags in the ``pl_all_start`` cycle after
its capture and decided in the next cycle, so it never waits for a phase number. A realigning
strobe cannot fall in the period of an L1A, because the L1A's own strobe ends the row of
ignored strobes. The L1A taken with a realigning strobe is snapshot after the strobe has
cleared the fill counts and writing flags, so it finds no lane writing. The decision events are
registered once more before the monitor.

Commit stages
-------------

``dky_cfg_regs`` pulses ``cfg_all_commit_stage[i]`` for one cycle at phase 0 of ``P(B + i)``,
``i = 0 .. 7``. While unlocked all eight pulse together once. Each holder of active values copies
its dirty staged values on its stage:

.. list-table::
   :header-rows: 1

   * - Stage
     - Values
   * - 0
     - channel mask, thresholds, filter coefficients and ``TP_ENABLE`` (lane banks); saturation,
       pile-up, shadow baseline, ``TP_THRESHOLD``, every trigger setting (``cfg_tt_trig``, with
       the copies of ``PEDESTAL.DECIM`` for the skip, of ``TP_CTRL.ENABLE`` for the TP-active
       bit and of ``OF_CTRL`` for the accept queue and ``STATUS[9]``); self-test settings and
       shape table (``cfg_st_cfg``, ``cfg_st_shapes``)
   * - 1
     - peak-only and minimum time over threshold; ``TP_CTRL.SHIFT`` (``cfg_tp_cfg``)
   * - 2
     - edge selects (read in the last cycle of ``P(t+2)``, when ``H(t)`` is loaded)
   * - 4
     - neighbour maps (lane banks)
   * - 6
     - keep-all
   * - 7
     - pedestal ``k``, decimation of the updates, noise default

``dky_commit_ctrl`` takes every period start from cycle ``w + 2`` on as a candidate for ``B``.
At the request it loads a 13-bit down counter with twice the active ``ORBIT_LEN``
(``cfg_tt_trig.orbit_len``), and each candidate counts it down. A candidate
with BCID 0, or one that finds the counter at 0, is ``B``. The request comes only while no
commit is pending, and ``ORBIT_LEN`` changes only at stage 0 of a commit, so the loaded value is
the one active for the crossings before ``B``.

Values copied on a stage pulse change at the clock edge that ends phase 0, so they are seen
from phase 1 of ``P(B + i)``. ``cfg_all_global`` fields change at their stage. A unit whose work on slot ``s`` of crossing
``t`` falls after phase 0 of the next period keeps a copy of the value delayed by that much, or
carries the value along with the slot, so that crossing ``t`` always sees the values active for
``t``. ``ORBIT_LEN`` and ``BCID_PRESET`` act from the BCID of crossing ``B + 1``, because the
BCID of ``B`` is formed at its capture cycle.

The trigger-primitive settings are latched once per crossing by their users, when slot 0 of the
crossing reaches the stage that uses them, and held for its other slots. The load stage bounds
the cycle of that latch:

- ``TP_THRESHOLD`` is loaded at stage 0, so the lane must latch it for crossing ``t`` in a cycle
  from phase 1 of ``P(t)`` to phase 0 of ``P(t+1)``.
- ``TP_CTRL.SHIFT`` is loaded at stage 0 as well. The trigger-primitive unit latches it for
  crossing ``t`` as slot 0 enters its coding stage, at the edge that ends phase 0 of
  ``P(t+1)``, so it must be in place from phase 1 of ``P(t)`` on.
- The channel ``TP_ENABLE`` is loaded at stage 0 with the mask and reaches the lane with the
  slot's other settings in its ``L0`` cycle.

Lane pipeline
-------------

``dky_input_capture`` presents slot ``s`` of crossing ``t`` to lane ``l`` in the cycle at phase
``s + 1`` of ``P(t)`` (slot 10 at phase 0 of ``P(t+1)``). Call that cycle ``L0``. A lane takes samples while some used slot was unmasked in
the current or the last 7 crossings, and keeps its clock for two captures more, so its pipeline
is empty whenever the clock stops. The physics slots of a skipped crossing are not presented at
all, so no stage of the lane ever holds them.

The physics slots of a skipped crossing are not selected at all: ``ic_lane_sample.valid`` and
``acquire_start`` stay low, and the slot's pile-up state and its clock gate stay still, so the
next presented crossing compares with the last presented one. Shadow slots are presented in
every crossing. Two flags go with each valid sample:

- ``bypass``: a physics slot of a PEDESTAL crossing;
- ``restart``: a physics slot of a RUN crossing whose previous presented crossing was PEDESTAL,
  in a lane that is not gated (some used slot unmasked in the presentation cycle). It is raised
  once. Carrying it past a realignment that drops the sample is left to the lane, as for an
  acquisition prime.

``ic_lane_enable`` keeps its crossing-level meaning: the lane has work (block locked, run mode
not OFF, some used slot unmasked) in the current crossing or had it in one of the last 9. A skipped crossing counts as work, because its shadow slots run and the lane's
pipeline still drains the crossings before it. The lane gates its own stages inside that
enable for the physics slots of a skipped crossing.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work on slot ``s``
   * - ``L0``
     - sample, flags and the slot's channel settings enter ``dky_pz_filter``
   * - ``L0 + 5``
     - tracker read of the slot; in the same cycle the update of crossing ``t - 7`` of the same
       slot
   * - ``L0 + 6``
     - accumulator, noise and acquiring flag out; the lane holds them a cycle and forms
       ``sigma = N + (N >> 2)``
   * - ``L0 + 7``
     - ``y(t)`` leaves the filter; ``y``, ``A`` and ``sigma`` enter ``dky_hit_finder``, which
       registers ``D(t) = (y << 2) - A`` and the noise threshold rows
   * - ``L0 + 9``
     - ``over(t)`` and ``hit(t-1)`` out
   * - phase ``s`` of ``P(t+1)``
     - ``H(t-1)`` of slot ``s`` on ``lane_nk_hit``

The tracker's read port returns the values before the update made in the same cycle, which
gives the "updates up to ``t - 8``" rule of the specification. ``dky_hit_finder`` applies the
thresholds given with ``D(t)`` to ``over(t)`` and the options given with ``D(t)`` to
``hit(t-1)``.

The tracker is read two cycles before ``y`` leaves the filter, because the read must share its
cycle with the update of the same slot (the update rule above). The read gives the same values
anywhere from ``L0 + 1`` to ``L0 + 5``, since a slot's accumulator, noise and acquisition phase
change only at its own update. ``D_KEEP`` and ``D_GATE`` do not depend on the filter depth: the
hit bits still leave at ``L0 + 9``.

When the samples stop at phase 0 of ``P(k)``, the last writes of the pipeline are at the edge
that ends phase 9 of ``P(k)``. There the hit bit of the last sample, presented in the cycle
before, leaves ``lane_nk_hit``, and the update of slot 10 of crossing ``k - 8``, the last crossing
with work, writes its noise four cycles after its update cycle. The two captures that the clock
waits for normally take 22 cycles. A realigning strobe at phase ``p`` of ``P(k)`` or ``P(k + 1)``
shortens them to ``p + 12``:

- A strobe in ``P(k)`` drops the updates prepared from phase ``p`` on, so the last update made
  writes its noise at phase ``p + 4``, and the cut loads reach the tracker in the cycle after the
  strobe.
- A strobe in ``P(k + 1)`` finds the pipeline empty. Its flush clears the hit finder's over run at
  the next lane clock edge, which comes at the latest when the lane starts again, before any new
  sample reaches the hit finder.

Either way a whole period without samples passes before the clock stops.

Filter stages
~~~~~~~~~~~~~

The recursion needs a slot's ``x1`` and ``y1`` again only eleven cycles later, so the filter is
cut into seven stages. Every product is split into rows of at most eight multiplier bits, and
every sum wider than about 24 bits is split at a registered carry.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - inputs registered, ``x1`` and ``y1`` read
   * - 2
     - ``a * x1`` as two 16x7 rows, ``b * y1`` as three rows of up to 16x8
   * - 3
     - low 15 bits of ``a * x1 + 127`` with their carry, ``b * y1[15:0]``
   * - 4
     - ``v8 = (x << 8) - ((a * x1 + 127) >> 8)``, ``r + 2^15``
   * - 5
     - ``g * v8`` as three 16x8 rows (the top row signed)
   * - 6
     - bits 0 to 21 of ``s`` with their two carry bits, the unsigned high parts summed
   * - 7
     - high half of ``s`` with the signed top row, clamp and prime
   * - out
     - ``y`` registered

Each stage has a pass group (slot, sample, prime and bypass flags, and the hit-finder settings
that the lane hands in as a tag) and a product group (coefficients, ``x1``, ``y1`` and the
partial sums). The pass group clocks for every sample that enters the stage, the product group
only for a sample that is filtered. A bypassed sample, a physics slot in PEDESTAL, goes through
the pass groups alone, leaves as ``x << 8`` through the prime select of stage 7 and does not
enter the state-write stages, so its ``x1`` and ``y1`` stay as they were. At a return the lane
primes the filter whatever the sample's mask and saturation, but marks no acquisition prime in
the history. A return dropped by a realignment is armed again for the slot's next sample, as a
dropped prime is.

``v8`` uses ``floor((v + 128) / 256) = (x << 8) - floor((a * x1 + 127) / 256)``, which holds
because ``x << 16`` is a multiple of 256. ``x1`` and ``y1`` are written two cycles after ``y``
leaves, at ``L0 + 9``, and read at the slot's next entry.

A realigning capture flushes the lane. Every slot that entered the filter in that cycle or in the
eight before it has its valid bits cleared in all stages of the filter and the hit finder, and
the pedestal update prepared in that cycle is dropped, so nothing leaves a stage at a phase that
no longer matches its slot. The hit counter counts a cycle after the hit finder decides, so the
flush, which arrives late in the cycle from the strobe, reaches only that one request
register. The filter writes ``x1`` and ``y1`` only at
``L0 + 9``, after the slot has left the hit finder, so a dropped slot keeps its filter state.
``dky_lane_history`` marks the records of the dropped slots and of the uncaptured rest of the
cut crossing as masked, clears the ``over`` bits that the cut period would have written, and
returns the dropped primes, which the lane arms again. The record of slot ``p - 1`` (slot 10 at
``p = 0``) arrives in the strobe cycle itself, while its entry still holds the crossing eight
back, so its prime is taken from the record being written and not from the entry. The hit
finder clears every slot's ``over`` and time-over-threshold state in the cycle after the
strobe, when no slot reaches it, so the strobe does not reach its slot clock gates.

Peak-only and the minimum time over threshold are taken when a crossing's sample enters the
lane and travel with it through the filter's pass stages to the hit finder, because they apply
to the previous crossing's hit bit. So does a bit that says whether the previous crossing was
processed, which for a physics slot is clear when that crossing was skipped. Without it the
previous crossing has no look-ahead, and the hit counter does not count its peak.

The lane keeps a skip bit for each of its last ten crossings beside its work history, on the
free-running clock. Where a skipped crossing must read as one without bits, the lane masks with
it for physics slots: the hit bit sent to the neighbour keep (the finder would otherwise send a
hit formed from the last processed crossing's ``over``), the ``over`` bits of the gate window,
which the history does not write for a skipped crossing, the pedestal update of the crossing,
and the buffer write, which no lane makes for a skipped crossing. The channel bank also leaves
the neighbour-map output of a physics slot unloaded when the crossing whose spatial OR it
serves was skipped. The capture
unit forms the mask, saturation, pile-up and acquisition-start flags in the cycle it presents
the slot, since stage-0 values change at the end of phase 0. The start on
leaving OFF compares the mode with that of the slot's own last presented crossing, like the
unmask start with the slot's last mask, so a start whose crossing a realignment cut reaches the
slot with its next sample.

Trigger-primitive contribution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hit finder forms the lane's share of the tower sums beside ``over(t)``, from the same
``D(t)`` and acquiring flag, and registers it on ``lane_tp_contrib`` at ``L0 + 9``. Slot ``s``
of crossing ``t`` therefore leaves ``TP_LANE_LATENCY = 10`` cycles after phase ``s`` of
``P(t)``, which is phase 10 of ``P(t)`` for slot 0 and phase ``s - 1`` of ``P(t + 1)`` for the
others.

The lane forms three flags at ``L0`` and adds them to the tag that carries the hit-finder
settings through the filter:

- ``tp_valid``: a physics slot of a TP-active crossing;
- ``tp_qualify``: also unmasked and with ``TP_ENABLE`` set in the slot's channel settings;
- ``tp_mark``: also saturated.

Slot 10 enters at phase 0 of the next period, when ``tt_all_xing`` already describes the next
crossing, so the lane holds the TP-active bit of the record at each capture cycle for it. In
stage 1 the hit finder drops the qualification of an acquiring slot and compares ``D(t) >>> 10``
with its working copy of ``TP_THRESHOLD``. The copy is taken when slot 0 of a crossing enters
stage 1, from the input cycle at phase 8 of ``P(t)``, and serves the other slots, the last of
which enters at phase 7 of ``P(t + 1)``. A commit must load ``TP_THRESHOLD`` at stage 0 for
crossing ``B`` to use the new value in all of its slots.

The output fields are clocked only for a valid contribution, and the port is cleared whenever
its valid bit is low, so it stays at zero in crossings that are not TP-active and while the
lane clock is stopped. A realigning strobe at phase ``p`` of ``P(n)`` drops contributions as it
drops hit bits. Slot ``p + 1`` of ``n - 1`` is in the output register in the strobe cycle and
leaves, slot ``p + 2`` is in stage 1 and is flushed, and the flushed filter passes no slot of
``n``.

Tracker stages
~~~~~~~~~~~~~~

An update enters ``dky_pedestal_tracker`` in the cycle of its slot's read. There it takes its
action from the slot's acquisition state and forms ``e`` from ``A``. An applied update then
passes four more stages, and a skipped one loads none of them.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - action, next acquisition state, ``k`` and ``e``; acquisition state written
   * - 1
     - ``u = e + R`` and ``m``
   * - 2
     - ``u >>> k`` and ``m - N``; ``R`` written, ``A`` of the slot read into a register
   * - 3
     - ``A + (u >>> k)`` clamped and ``un``; ``A`` written
   * - 4
     - ``N + (un >>> k)`` clamped; ``N`` and ``RN`` written

The add of stage 3 starts from the register loaded in stage 2, so the eleven-way select of
``A`` lies in stage 2 and not in front of the 27-bit add and its clamp. Outside a realignment a
slot comes back after eleven cycles. A realigning strobe at phase ``p`` cuts the update order,
and the slots whose update was prepared in the ``p`` cycles before it (slots 6 to ``p + 5`` for
``p`` up to 5) come back after ``p + 1`` cycles. The update prepared in the strobe cycle is
dropped, so ``p = 0`` repeats none.

``A`` lands four cycles after its update and ``N`` five, so a second update two or three cycles
after an applied one would form ``e`` from the old ``A``, and at two cycles also ``m - N`` from
the old ``N``. We do not forward these values. Stage 0 compares the slot with those of the
applied updates in stages 2 and 3 and drops such an update whole, acquisition state included,
unless it loads, because a load reads neither value and lands after the first update.
Forwarding would put a subtract in front of the ``u`` sum in stage 1 and a second one in front
of ``|e|``, and a pedestal that loses one update after a realignment, which is itself an error,
does no harm. At four cycles every value has landed. The checker asserts that no two applied
updates of one slot, a load aside, are closer than four cycles.

A load that a realignment cuts never reaches stage 0. ``dky_lane_history`` reads the prime bits
of the updates that the strobe cuts (``n - 8`` of slots ``p + 6`` to 10 and ``n - 7`` of slots
``max(p - 5, 0)`` to 5) and reports those of crossings with work on ``hist_lane_load_cut``. The
lane registers them and hands them to the tracker at phase 0, the cycle in which the dropped
update would have arrived, so they never meet an update. The tracker clears the slot's pending
start and puts it in the reload phase of step 4 with its counts cleared. The slot's next made
update with an unmasked, unsaturated sample then loads, whatever its gate or ``over`` bit, and
the filter is not primed again. A start taken in the strobe cycle loses its pending flag to the
cut a cycle later. We accept that, because the reload phase keeps the slot acquiring, and at
most five fast updates come before that start's own load. The checker asserts that a cut slot
stays acquiring until its next clean made update and that this update loads.

The noise restart of a return is decided in stage 0 from a return bit and a start bit that
travel with the sample to the hit finder input and are kept with ``y``. The return bit is
cleared there when the tracker read of the same crossing finds an acquisition started and not
yet loaded, and the start bit ends a restart at its own crossing's update, so both are taken in
the order of the crossings, as the acquisition rules read them. Outside acquisition the update of
the return carries a noise load, so stage 4 writes ``N := NOISE_DEFAULT`` and ``RN := 8`` also
when the update is gated, and a gated one runs the pipeline with its accumulator writes off. Each slot holds a restart flag and a
6-bit count of the applied updates since, which take ``N`` with ``k = 4``. Stage 0 picks that
``k`` for the noise and registers it beside the accumulator's, so stage 4 has no select in
front of its shift. A start or a load ends the restart. A restart whose update a realignment
cut reaches the tracker as ``hist_lane_restart_cut``, with the cut loads, and sets a flag that
the slot's next made update takes, and so does a return carried by an update dropped as too
close. A start among the cut updates arrives the same way and ends a restart.

A gated noise load writes neither ``A`` nor ``R``, so a close update that follows it is made.
At two cycles that update would read ``N`` in stage 2 in the cycle that stage 4 writes the
default. Stage 1 therefore registers a flag when stage 3 holds a noise load of the same slot,
and stage 2 then takes the default from stage 4 in place of ``N``. The select comes from a flop,
so the ``m - N`` path gains one mux level. The checker asserts that only an applied update drops
a close one and that ``m - N`` uses the ``N`` that stage 4 steps from.

Buffer words
~~~~~~~~~~~~

A record is ``{x[13:0], sat, pu}``. Word 0 holds slots 0 to 3 with slot ``i`` at
``[16i+15:16i]``, word 1 slots 4 to 7 the same way, and word 2 slots 8 to 10 in ``[47:0]`` and
the keep bits in ``[58:48]`` (bit 48 is slot 0), and ``[63:59]`` are zero. Keep bit ``s`` is
``(nk_lane_keep[s] | keep_all) & ~mask(t)``, and unused slots are zero.

History banks
~~~~~~~~~~~~~

``dky_lane_history`` keeps, for each slot of the lane, the records and ``y`` of crossings ``t``
to ``t + 7`` and the ``over`` bits of ``t - 2`` to ``t + 6``. Each record entry also holds the
slot's mask, acquisition prime and return bits, which a realignment reads, and each ``y`` entry
the start and return bits that the update reads. A physics slot of a skipped crossing writes
none of its banks, so its entries keep older values. The lane masks its ``over`` bits in the
gate window, and the history masks its prime and return bits where a realignment reads them.

A slot also writes nothing in a crossing in which its lane is gated, beyond the samples that the
input capture still presents after the last work, or in an OFF crossing, and then its entry still
holds a crossing eight or more back. The update, the cut loads and restarts and the buffer words
are read only for crossings with work, so only the drops of a realignment could take such a bit.
Each slot therefore keeps a flag that is set by its record and cleared at its record phase (phase
``s + 1``, slot 10 at phase 0) when no record arrives, and a prime or a return is dropped only from
an entry whose flag is set, or from the record of the strobe cycle. The flag is set from reset,
because the empty entries of reset hold for every crossing before the first record. The flag is
clocked with the record bank, which stays shut for a physics slot of a skipped crossing, so there
the skip bits mask the entry instead. When crossing ``c - 7`` had no work a skipped crossing clears
the flag as well, because the lane clock may stop at the end of the next crossing and a set flag
would outlive the stop. A lane whose clock stops has had at least one record phase without a record
in every slot, so every flag is clear when the clock starts again.

The update of crossing ``t`` reads
``over(t - 2)`` to ``over(t + 2)`` after ``over(t + 6)`` of the same slot has been written, so
the ``over`` bits need nine entries. The lane's crossing count wraps at 16, not at a multiple of
nine, so the history counts the entry of the current crossing itself. While the lane clock is stopped the count falls
behind, which does no harm, because the lane masks the ``over`` bits of crossings without work.

Every bank is written for the slot at the current phase and read in the same cycle for the
update of another slot, and the packer reads four records at once:

.. list-table::
   :header-rows: 1

   * - Bank
     - Bits per lane
     - Writes per cycle
     - Reads per cycle
   * - records with mask, prime and return bits
     - 1,683 (11 x 8 x 19, and 11 written flags)
     - 1
     - 1, or 5 in a packing cycle
   * - ``y`` with start and return bits
     - 2,112 (11 x 8 x 24)
     - 1
     - 1
   * - ``over``
     - 99 (11 x 9)
     - 1
     - 5

We keep all three in flops, because the ASAP7 fakeram macros have one port and cannot take a
write and a read in the same cycle. The ``y`` bank is the largest. Its 1,936 flops of ``y`` per
lane are reset flops of 0.379 um2 each in the slow RVT library, 734 um2 in all, while two
``fakeram_64x22`` macros, which would hold its 88 words, have 118 um2 in their Liberty files. A
macro would therefore save area only with a banking scheme that keeps the write and the read of
every cycle in different macros.

Neighbour keep
--------------

- ``lane_nk_hit[l]`` carries ``H(q, t)`` of slot ``s = phase`` in the cycle at phase ``s`` of
  ``P(t+2)``. ``dky_neighbor_keep`` collects the bits and snapshots ``H(t)`` at the edge that
  starts ``P(t+3)``, and the edge outputs are loaded at the same edge. The snapshot is taken on
  ``pl_all_capture``, so a realigning capture at phase ``p`` ends the period at once, and the
  slot of the capture cycle (10, or ``p``) goes into the snapshot straight from the lane. The
  collected bits and the sampled edge inputs are cleared at the snapshot, so slots that a cut
  period never reached read as 0. A cut at phase 5 passes the edge inputs straight to the
  snapshot. The crossing's run mode is shifted into the OFF history at the same edge, from
  ``tt_all_xing`` of the period that ends.
- The capture signal is decoded in the phase lock and crosses the die to every unit, so it
  reaches the boundary clock gate, the slot gates and the snapshot enables late. The hit and
  edge-select paths do not depend on it: each slot's bit is muxed by phase alone.
- ``lane_nk_map[l]`` carries the map entries of slot ``s = phase`` in every cycle at phase
  ``s``, taken from the bank's active copy. The bank copies the map at phase 9 of ``P(B+3)``,
  two cycles before stage 4, so that the registered entries of slots 0 and 1 of ``S(B)`` are
  already the new ones. Staged writes wait for the commit, so the early copy is safe.
- The entries are registered in the cycle before their phase, so in a realigning strobe cycle
  the bank registers those of slot 0, whose phase comes next. A realigning strobe that cuts
  ``P(B+3)`` before phase 9 leaves the map copy to stage 4, so the registers of slot 0 (in the
  strobe cycle) and slot 1 (at stage 4) take the entries that the copy will write. The copy
  itself stays off the strobe, which arrives late in its cycle: on the strobe it failed setup
  by 38 ps in synthesis of the bank.
- ``S(q, t)`` is formed at phase ``s`` of ``P(t+4)``.
- The ``skip`` of each crossing is shifted into a history beside the OFF history. For a skipped
  crossing ``t`` the physics bits of ``H(t)`` are taken as 0 (the straight path of the capture
  cycle included), the edge outputs carry zeros in ``P(t+3)``, the edge inputs of ``P(t+3)``
  are neither sampled nor passed to the snapshot, and ``S(q, t)`` of a physics slot is 0. The
  keep and gate windows see those zeros. Shadow bits are formed as in any crossing.
- ``nk_lane_keep[l]`` holds ``S(t-1) | S(t) | S(t+1)`` for the lane's 11 slots from phase 1 of
  ``P(t+6)`` to phase 0 of ``P(t+7)``. The lane adds keep-all and the carried mask.
- ``nk_lane_gate[l]`` holds ``S(t-2) | .. | S(t+2)`` from phase 1 of ``P(t+7)`` to phase 0 of
  ``P(t+8)``. The lane adds its own ``over`` window and the other gating items.

Latency buffer
--------------

- ``lane_lb_write[l]`` presents word ``w`` of crossing ``t`` in the cycle at phase 1, 5 or 9
  (``w`` = 0, 1, 2) of ``P(t+6)``, valid when the run mode of ``t`` was not OFF and the lane was
  not gated for ``t``.
- The buffer encodes it and writes the memory at phase 2, 6 or 10 at word address
  ``3 * ((xing_addr - 6) mod BUFFER_CROSSINGS) + w``, when ``back_end_active`` holds for the
  current crossing.
- A realigning capture cuts ``P(t+6)`` short. The packer drops a word formed in the realigning
  cycle and the buffer drops a word presented in it, so only the words presented before the
  strobe are written.
- The fill count of a lane counts at the word-2 write and clears when word 2 is not written, on
  realignment and at reset. ``lb_tt_writing[l]`` says whether the last word 2 was written, and
  clears on realignment, because the strobe came before the word-2 write of the cut period.
- After a realignment in ``P(n)`` the fill count stays 0 for the next six word-2 writes
  (crossings ``n - 5`` to ``n``), counted down in ``cut_left_q``. The history never receives
  the records of slots ``p`` to 10 of crossing ``n``, and its entries there still hold an
  older crossing, so a window that reached ``n`` would ship stale samples.
- Each lane memory has an address register of its own, because one net cannot drive the address
  pins of every macro within their slew limit. The copies load in the cycle before the access,
  with the write address in a presentation cycle and otherwise with the builder's next request
  (``eb_lb_next_valid`` and ``eb_lb_next_addr``, the next contents of its request register), so
  every memory sees the address at the same edge as from one shared register. Their gate opens
  only for such a load.
- Write capture, write address and encoder inputs have a gated clock that runs in phase 0 and
  the presentation and write cycles of a crossing whose back end is active. The read response
  has one that runs from an accepted read to its response. The memories are enabled only for
  an access, and each memory's clock passes a gate opened by its own enable, because a macro
  draws its clock power on every edge whether enabled or not.
- ``eb_lb_read`` may be valid at every phase except 2, 6 and 10. Its ``lanes`` field enables
  only the memories of the lanes that cover the event, so a lane is never read where it has
  not written. The decoded words of all lanes
  come back on ``lb_eb_read`` ``LB_READ_LATENCY = 2`` cycles later.

Readout
-------

- ``tt_eb_accept`` is the head of the accept queue, popped by ``eb_tt_accept_pop``.
- ``dr_eb_wr_base[l]`` is the lane's next free item address and ``dr_eb_free[l]`` its number of
  free items. The builder writes items at ``base + rank * W + i`` (modulo 256), then
  ``eb_dr_commit[l]`` with the lane's item count for the event makes them visible to the
  prefetcher and moves the base. The builder pushes the descriptor after the last lane has
  committed.
- ``dr_lf_item[l]`` shows the two oldest prefetched items of lane ``l``, and
  ``lf_dr_pop_count[l]`` takes 0, 1 or 2 of them. Channel ``c`` lives in lane ``c mod NUM_LANES``,
  so the framer steps the lane index with the channel index.
- ``lf_tt_frame_done`` pulses when the link takes a frame's last word.
- The framer copies the descriptor and pops it when the frame starts.
- ``DR_HIGH_WATER`` counts items committed and not yet fetched. ``DR_CORRECTED`` and
  ``DR_UNCORRECTABLE`` count items as they are read from the memory.
- The walker takes up to two shipped channels a cycle, always from one group of 16, into an
  eight-entry queue of lane and channel indices, starting at the frame start. The group is
  chosen from registered group-not-empty bits, so the loop through the remaining mask is one
  16-leaf tree. A group with an odd count leaves a cycle with one channel, at most one such
  cycle per group, and the walk starts at the frame start, ahead of the payload by the header,
  bitmap and flag words, which the queue keeps.
- The flag section is formed while the header and bitmap are sent, one block of 32 channels a
  cycle from the frame load. A block is picked from the descriptor copy, closed up (each shipped
  channel moves down by the unshipped channels below it, one bit of that distance a stage) and
  placed at the running bit offset of a buffer of ``ceil(2 * NUM_CHANNELS / 32)`` words, with a
  register after each step. A word is written whole when the offset first reaches it and later
  blocks OR into it, so its padding needs no clear. The buffer is whole in cycle ``3 +
  FLAG_BLOCKS`` after the load, and the first flag word can be pushed in cycle ``4 +
  BITMAP_WORDS`` at the earliest. The two counts are equal at every size, so the buffer is whole
  exactly one cycle before the section can start and the section pushes a word in every cycle in
  which the packer has room. A register added to the pick, close-up or placement would make the
  section wait, and the checker's ``flags_formed_in_section`` would fire. At 16 channels a cycle the buffer would be
  whole only in cycle 11 at 128 channels, and the first flag word can be due in cycle 8.
- The packer shifts each chunk in below the bits it holds, in an accumulator of four words, and
  takes a chunk while it holds fewer than three words. A whole word leaves for the output buffer
  (a main and a skid register) in every cycle in which the skid register is empty, and the CRC
  word takes the first such cycle after the trailer. No word leaves in the cycle in which the
  skid word moves to the main register. While ``link_ready`` is low both registers fill and the
  accumulator goes on taking chunks into its fourth word. With ready on 8 of 11 cycles this
  keeps a word on the link in every ready cycle for as long as the framer pushes 28 bits a
  cycle, as it does with two stored items a cycle in the payload. A lane's prefetcher reads one
  item a cycle, so where shipped channels that follow each other sit in one lane the payload
  can fall to one item a cycle.
- The framer, walker, packer and CRC share one gated clock, running while a descriptor waits,
  the sequencer is not idle, or the packer holds a word (up to the link taking the CRC word).
- Status bit 4 is taken from ``cfg_lf_selftest_alarm`` when the link takes H0. The trailer is
  formed only when the packer is empty, and at most two words wait in its output buffer, so H0
  has always left by then.
- The builder reads word 2 of ``t0`` first, then the rest of the window, ``3W`` reads per event,
  and pushes the descriptor two cycles after the last lane has committed.

The descriptor queue holds 16 descriptors of 462 bits, 7,392 bits in two flop FIFOs. We keep it
in flops. The builder can push and the framer pop in the same cycle, which a single-port macro
cannot take, and the framer reads the head in the cycle of the frame start, so a macro, whose
read data come a cycle after the address, would also need a head register of 462 flops. The
macros would be larger as well. A 462-bit word takes two ``fakeram7_64x256`` macros of 1,517 um2
each, 3,035 um2 in all, while the 7,392 flops have no reset and take 0.292 um2 each, about
2,160 um2 in all.

Optimal filter
--------------

``dky_optimal_filter`` sits at the top beside ``dky_link_framer``, in the framer's item path.
For an event with OF the framer hands it every item that it takes from the derandomizer, up to
two a cycle, and later pops the finished records into the OF section of the same frame. The
unit never holds the framer back. Its pipeline takes two items in every cycle and has no stall,
and its record buffer has an entry for every channel of the build.

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``lf_of_frame_start``
     - framer
     - filter
     - one-cycle pulse at the load of a descriptor with OF, before its first item, which
       empties the record buffer
   * - ``lf_of_active``
     - framer
     - filter
     - high from the cycle of that load to the cycle of the last pop of the OF section
   * - ``lf_of_item[1:0]``
     - framer
     - filter
     - the items taken in the cycle, item 0 first, each with its physics channel, window index
       (0 for the earliest crossing), last flag (index ``W - 1``), the channel's saturated flag
       and its sample, valid only for a frame with OF
   * - ``of_lf_record``, ``of_lf_record_valid``
     - filter
     - framer
     - the oldest record of the frame not yet popped
   * - ``lf_of_record_pop``
     - framer
     - filter
     - takes that record, at most one a cycle
   * - ``cfg_of_coef``, ``cfg_of_set``, ``cfg_of_time_min``
     - configuration registers
     - filter
     - voted direct OF registers
   * - ``lf_tt_frame_of``
     - framer
     - trigger timing
     - with ``lf_tt_frame_done``, the finished frame's event had OF
   * - ``tt_cfg_of_outstanding``
     - trigger timing
     - configuration registers
     - an event with OF is outstanding

Items
~~~~~

The walker's queue entries carry the channel index beside the lane index, so the framer knows
the channel of every item it takes. Item 0 is the next item of the head channel. Item 1 is the
item after it in the same channel or, when item 0 is the head channel's last, the first item of
the next channel. The framer forms the window index from its count of the head channel's
remaining items and takes the saturated flag from the descriptor's mask, which is the flag of
the flag section. The items are valid exactly when the framer takes them and its descriptor has
OF, so they are late in their cycle. The filter therefore registers them as they come and
looks up the set and the coefficients in the next cycle, the index picking each set's
coefficient while the channel's set is found.

Pipeline
~~~~~~~~

Let ``I`` be the cycle in which the framer takes an item. Every stage has a copy for each item
slot, except the accumulators.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``I``
     - the item registered
   * - ``I + 1``
     - set and coefficient lookup, the channel's ``OF_SET`` field through a ``NUM_CHANNELS``-way
       select and ``a_i`` and ``b_i`` of each set at the item's index, a first flag at index 0,
       and the sample held twice, one copy for each product
   * - ``I + 2``
     - ``a_i * x_i`` and ``b_i * x_i``, each 14 rows and a constant row for their sign
       extension in a balanced tree of 3:2 compressors (six levels), kept as a sum and a carry
       vector
   * - ``I + 3``
     - segment adds: the vectors of two items of one channel added in one carry-propagate add,
       and one item's vectors alone, the pair decision picking between the two totals
   * - ``I + 4``
     - channel sums with the accumulators, giving the 33-bit ``S_A`` and ``S_F`` at the
       channel's last item
   * - ``I + 5``
     - ``floor((S_A + 512) / 1024)`` before the clamp, ``|S_F|`` and the sign of ``S_F``
   * - ``I + 6``
     - ``E`` clamped to 18 bits, the time-valid decision and the dividend ``512 |S_F| + S_A``
   * - ``I + 7`` to ``I + 18``
     - twelve divider steps, one quotient bit each from bit 11 down
   * - ``I + 19``
     - ``tau`` from the quotient and the sign, record word written into the buffer at the edge
       that ends the cycle

A record is therefore written 19 cycles after the framer took its channel's last item and can
be popped from ``I + 20``. Each stage has a valid bit per slot on reset flops, and its data
registers load only for a valid slot.

We keep each product as a sum and a carry vector, because the final adder of a whole
multiplier did not fit the period after its row tree. Each row holds the 15 low coefficient bits
and the inverted sign bit, and one constant row stands for the sign extension of every row, so a
row is 16 bits wide. The rows meet in a tree rather than a chain, and each sample bit drives the
rows of one product only, because a chain of 14 rows behind one sample register driving both
products left the stage's slack to the buffer tree that a synthesis run happened to build. The segment stage resolves them. Item 1
joins item 0 when both are valid and item 0 is not its channel's last, so both products of the
pair are compressed into one add. Otherwise item 1 starts the next channel, so segment 1 is
always a first item and never adds to the accumulator. It ends its channel only at ``W = 1``,
which is the only window that gives two records in a cycle.

There is one pair of accumulators, for ``S_A`` and ``S_F``, because only one channel is open at
a time. Segment 0 adds the accumulator unless it starts its channel. A segment that does not end
its channel loads the accumulator, and a segment that ends it goes on as the channel's sums. The
long adds (the segment add, the accumulator add and each divider step, 34 bits wide) form their
upper half for both carries and select it with the carry of the lower half, because a ripple
chain over the whole width left no room in the period.

The time is valid when the channel is not saturated and the clamped ``E`` is at least 1 and at
least ``cfg_of_time_min``. Only such a record loads the divider's registers. The energy,
saturated flag and sign of ``S_F`` of every record pass the twelve steps beside them, and a
record without a valid time leaves with ``tau = 0`` and its time-invalid bit set. The divider is
a restoring one. With the divisor ``2 * S_A``, step ``s`` subtracts it once from the partial
remainder and sets quotient bit ``11 - s`` when the difference is not negative. A set bit 11
means ``q >= 2048``, which clamps ``tau`` to 2047 or -2048 by the sign of ``S_F``, so the later
bits may be wrong once it is set. Otherwise ``tau`` is ``q`` or ``-q``. The record word is ``{E,
tau, time-invalid, saturated}``.

Record buffer
~~~~~~~~~~~~~

The buffer holds ``NUM_CHANNELS`` records of 32 bits in flops without reset. A write count and
a read count address it, and ``lf_of_frame_start`` clears both. Record 0 of a cycle is written
at the write count and record 1 at the entry after it. ``of_lf_record`` is the entry at the read
count, through a ``NUM_CHANNELS``-way select, and ``of_lf_record_valid`` is high while the two
counts differ. Records are written in the order in which their channels' last items arrive,
which is ascending channel order, so the buffer is read as a queue that never wraps. A frame
has at most ``NUM_CHANNELS`` records, and the framer pops all of them before it can load the
next descriptor. The entries sit in groups of 16, each behind a clock gate of its own that opens
only in a cycle in which one of its entries takes a record.

Framer
~~~~~~

A frame with OF passes through a state ``FRAME_RECORDS`` between ``FRAME_PAYLOAD`` and
``FRAME_TRAILER``. A count loaded with the shipped count at the frame load counts the records
left. In ``FRAME_RECORDS`` the framer pops a record and pushes it to the packer as a whole word
whenever the buffer shows one and the packer has room, and it goes to the trailer with the last
pop. The payload's last chunk is padded, so the OF section starts on a word boundary, and a
record that is not yet formed leaves a gap on the link. A frame without shipped channels goes
from the bitmap to the trailer as before, with neither payload nor OF section.

A records-only frame walks its channels in ``FRAME_PAYLOAD`` as a frame with samples does, but
it pushes no payload chunk and takes its items without waiting for room in the packer. It thus
takes two items a cycle whenever the derandomizer's prefetch queues have them. The flag section
is still sent and padded, and the ECC status bits are formed from the items taken as in any
frame. The descriptor copy keeps ``RECORDS_ONLY`` only together with ``ENABLE``, so the bit
alone frames as without OF. The two bits are ``H0[8]`` and ``H0[9]``.

``lf_of_frame_start`` is the frame load of a descriptor with OF. ``lf_of_active`` is that load
or a descriptor copy with OF in any state but idle and trailer, so it falls in the cycle after
the last pop.

The framer can load the next descriptor before the CRC word of a frame has left the packer, so
the OF bit of the frame in flight is not taken from the descriptor copy. A flop loads the frame's
OF bit when its trailer is pushed and holds it until the next trailer push, and drives
``lf_tt_frame_of``. That push needs an empty packer, which comes only after the link has taken
the CRC word, so the bit seen with ``lf_tt_frame_done`` is always that of the finished frame.

Outstanding events with OF
~~~~~~~~~~~~~~~~~~~~~~~~~~

The accept-queue entry carries ``of_enable`` and ``of_records_only``, taken from ``cfg_tt_trig``
in the decision cycle with ``W`` and ``off``, and the builder copies them into the descriptor.
Beside the outstanding count, ``dky_trigger_timing`` keeps a count of outstanding events with OF.
It goes up at the edge that ends the decision cycle of an accept made with
``cfg_tt_trig.of_enable`` set and down at the edge that ends the cycle of an
``lf_tt_frame_done`` with ``lf_tt_frame_of``, and both in one cycle leave it unchanged. It has
the width of the outstanding count, and ``tt_cfg_of_outstanding`` is high while it is not 0.
Frames finish in accept order, so the checker asserts that each finished frame's OF bit is that
of the oldest outstanding accept and that the count equals the outstanding accepts with OF.

Direct OF registers
~~~~~~~~~~~~~~~~~~~

``OF_CTRL`` is word 18 of the staged global table in ``dky_cfg_global``, and its two bits reach
``cfg_tt_trig`` at stage 0. That copy of ``ENABLE`` is the busy copy of the specification. It
loads at the edge that ends phase 0 of ``P(B)``, so the decision cycle of ``B`` already uses it,
and before lock with the stage pulses of an unlocked commit. ``dky_cfg_regs`` reads
``STATUS[9]`` as ``cfg_tt_trig.of_enable || tt_cfg_of_outstanding``.

``dky_cfg_regs`` decodes ``OF_TIME_MIN``, ``OF_COEF`` and the ``OF_SET_k`` words of the build as
direct registers. A local access is decided in the cycle it is accepted, which is ``c - 1`` for
an access that ends in cycle ``c``. A direct write is refused there when ``STATUS[9]`` is 1 in
that cycle. It then ends with ``apb_pslverr`` and reaches no register. A read of ``STATUS`` that
ends in the same cycle returns the same bit, because a global read returns the value of
``c - 1``. A taken write goes to ``dky_cfg_optimal_filter``, which holds it for one cycle in a
write stage and loads it at the edge that ends cycle ``c``. The read data of the direct
registers join the decoded read value through one OR, away from the chain of address ranges.

``dky_cfg_optimal_filter`` holds every coefficient word, every ``OF_SET_k`` word of the build
(with the bits of its channels only) and ``OF_TIME_MIN`` as one ``dky_tmr_reg`` group each:

.. list-table::
   :header-rows: 1

   * - Build
     - ``OF_COEF``
     - ``OF_SET_k``
     - ``OF_TIME_MIN``
     - Groups
   * - default (128 channels)
     - 64
     - 8
     - 1
     - 73
   * - partial (100 channels)
     - 64
     - 7
     - 1
     - 72
   * - minimum (32 channels)
     - 64
     - 2
     - 1
     - 67

The unit has a scrubber of its own, which visits one group a cycle in turn, so every group
within 73 cycles. An elaboration check fails the build if the groups exceed 256. A write that
meets the scrub of its own group loads all three copies and counts as no correction. The
corrections reach ``dky_monitor`` as a third configuration input of ``TMR_CORRECTED``. The
outputs are the votes, with the set bits of absent channels at 0. The write stage and the scrub
index run on the free clock.

The register file checker asserts that a refused write raises ``apb_pslverr`` and changes no
voted table, that no direct write is taken while ``STATUS[9]`` is 1, that the tables hold while
it is 1, and that ``STATUS[9]`` reads the busy bit.

Clock gates
~~~~~~~~~~~

The filter's registers run on one gated clock, open while ``lf_of_active`` is high, at a frame
start, a pop or an item, and while any stage holds a valid slot. Once the framer has let the
event go and the pipeline has drained, the unit stops. The buffer entries run on their group
gates. ``dky_cfg_optimal_filter`` has only the three copy gates of its groups, one
``dky_tmr_copy_gates``, because its registers have no staged copy and no dirty bits. Every gate
goes through ``dky_clock_gate`` with ``test_mode``.

Trigger primitives
------------------

``dky_trigger_primitive`` keeps its own crossing timing. In the start cycle of ``P(t)`` it puts
a mark with the TP-active bit of ``t`` and its buffer (the crossing's parity) into a delay line
of ``TP_LANE_LATENCY - 1`` stages, so the mark leaves the line as slot 0 of ``t`` arrives from the
lanes. From there a slot counter names the slot of every arriving cycle. Contributions with
``valid`` low, and those of slots that hold no physics channel, are taken as zero, and the
``slot`` field is only checked by an assertion.

With ``A = C(t) + s + TP_LANE_LATENCY``, the cycle in which slot ``s`` of crossing ``t`` arrives
(``C(t)`` the start cycle of ``P(t)``), the stages are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - ``A``
     - qualify, align the lanes to tower groups, add pairs of values, OR the marks
   * - ``A + 1``
     - add the pairs of each group, and for group 0 the carried partial sum. At slot 0 the
       working copy of ``TP_CTRL.SHIFT`` is loaded at the end of this cycle.
   * - ``A + 2``
     - shift, code, write the towers whose last channel is in slot ``s``, add their CRC
       columns and marks to the buffer's accumulators
   * - capture ending ``P(t+2)``
     - header of ``t`` loaded into the port register
   * - phase ``w - 1`` of ``P(t+3)``
     - tower word ``w`` loaded, so it is driven at phase ``w``

With ``TP_LANE_LATENCY = 10`` slot 0 arrives at phase 10 of ``P(t)``, and the working copy of
SHIFT for ``t`` is taken at the end of phase 0 of ``P(t+1)``.

- Tower ``j`` is aligned to group ``k`` of a slot, the four aligned entries ``4k`` to ``4k + 3``.
  Aligned entry ``a`` of slot ``s`` is lane ``a - o(s)``, with ``o(s) = (s * NUM_LANES) mod 4``.
  When ``NUM_LANES`` is a multiple of 4, ``o`` is always 0 and the select is wired. At 10
  lanes ``o`` is 0 in even slots and 2 in odd ones, the even slot leaves the tower of channels
  ``10s + 8`` to ``10s + 11`` half summed in group 2, and the odd slot adds that group's sum
  register into its group 0 in the second adder stage. Slot 0 never takes a carry, so nothing
  crosses from one crossing to the next.
- Coding and the CRC run in the cycle after the sums. Because the message has a fixed length,
  the CRC-8 is the CRC of the header with zero flags and towers, plus one constant column for
  every set bit. Each slot adds the columns of its codes into the accumulator of its buffer,
  and the BCID, SATURATED and LOST columns are added when the header is loaded. A realigning
  strobe at phase 0 of ``P(n)`` loads the header of ``n - 2`` in the cycle that codes its slot
  10, so the header is built from the next state of the accumulators.
- Two frame buffers of ``7 * NUM_TOWERS`` bits, with their accumulators, alternate by crossing.
  Crossing ``t + 2`` writes the buffer of ``t`` while ``t`` is sent, slot ``s`` at the end of
  phase ``s + 1`` of ``P(t+3)``, at least one cycle after the word that holds its towers has
  left.
- Three crossing records (TP-active, BCID, buffer, LOST, empty) shift at every capture.
  The header comes from the second and the words from the third.
- A realigning strobe at phase ``p`` of ``P(n)`` clears the TP-active bit of the marks in the
  delay line, which holds the mark of ``n``, so ``n`` is never summed. Its record is marked
  empty and lost, so its frame carries zero tower words and SATURATED clear. The arrival stage
  drops slots ``p + 2`` and later of ``n - 1``, which arrive after the strobe, and their towers
  are written as zero. The record of ``n - 1`` takes LOST when ``p <= 8``. The capture of the
  strobe loads the header of ``n - 2``, so the frame of ``n - 3`` ends with the word of the
  strobe cycle.
- The unit's registers run on one gated clock, enabled while the current crossing or one of the
  three records is TP-active. When the gate closes every record is idle, so the frozen
  registers hold what idle ones would. The frame buffers and accumulators have a gate of their
  own, open while the coding stage holds a slot.
- The timing above holds for ``TP_LANE_LATENCY`` of 10 or 11, and the header of ``n - 2``
  after a strobe at phase 0 needs ``TP_LANE_LATENCY + (last physics slot) + 2 <= 22``, so 10 at
  the default build. The checker asserts these limits at the start of simulation.
- The capture and realign signals arrive late in their cycle (0.6 of the period at the unit's
  pins). The capture only makes the last select between the header and the word of the port
  register, whose enable comes from the records alone. In synthesis of the unit at the slow
  corner the worst path runs from the capture to ``tp_data`` with 91 ps of slack. The longest
  path between registers, from the SHIFT copy through the coder and the CRC-8 to the header,
  has 273 ps. Laid out alone (4,358 cells, 555 um2), the unit closes with 350 ps of setup and
  15 ps of hold slack at the slow corner.

Configuration clocks
--------------------

Every table of configuration copies runs on clocks of its own, so that an idle table does not
clock. In each channel bank, in ``dky_cfg_global`` and in ``dky_cfg_selftest`` there are five
gates:

- the staged copy, open in the cycle of a staged write;
- the dirty bits, open for a staged write and for the commit stage or completion that clears
  them;
- one gate for each of the three active copies, open when any group of the table loads or when
  the scrubber rewrites that copy.

``dky_cfg_optimal_filter`` has only the three copy gates, because its direct registers have no
staged copy and no dirty bits. A scrub rewrites only the copies that differ from the vote, so a
single upset costs one copy's clock for one cycle. A commit load opens all three copies, and it
wins over a scrub in the same cycle. Each counter of ``dky_monitor`` and its increment stage
clock only on their events and on ``COUNTER_CLEAR``. The checkers check that the gated values
hold while their gate is closed. The active copies are checked through their vote, because a
testbench may upset one copy.

The three copy gates of a table are one ``dky_tmr_copy_gates``, which opens a copy's clock when
any triplicated register of the table writes that copy. Every staged word of ``dky_cfg_global``
and ``dky_cfg_selftest``, shape samples included, is a ``dky_cfg_staged`` with its dirty bit, on
the table's shared staged and dirty clocks. A write sets the dirty bit even in the cycle of
``commit_done``. The monitor's event counters and the self-test counters are all
``dky_sat_counter``, each with its own gate.

The self-test counters change at the edge that ends the cycle of the verdict pulse on
``st_cfg_events``, with no increment stage, and ``SELFTEST`` is set at the same edge. The
self-test unit therefore pulses in phase 0 of ``P(t_15 + 9)``. A pulse in ``mismatch`` counts in
``CHECKED`` as well, whether ``checked`` is set with it or not.

Counter and sticky clears
-------------------------

``dky_cfg_regs`` accepts a write to ``COUNTER_CLEAR`` or ``STICKY`` in the first cycle of the
access phase and answers in the second, which is the last (``apb_pready`` high). The clear pulses
``counter_clear_q`` and ``sticky_clear_q`` are registered on acceptance, so they are high in that
last cycle and the counters, ``DR_HIGH_WATER`` and the sticky bits act on the edge that ends it.
A counter gives the clear priority over its step, and a sticky bit takes ``(sticky & ~clear) |
set``, so a set on the clearing edge holds.

The event counters see their events through the one-cycle increment stage. An event in the last
cycle of the access phase therefore enters the stage at the clearing edge and counts at the
next, and its counter then reads 1. The L1A decisions and the BCR check reach the monitor
through the trigger unit's event register, one cycle after the decision or the capture, so
their counters change one cycle later than the strobe counters. The monitor checker asserts
for every counter that it changes at the edge that ends the cycle after its input. The self-test counters have no such stage, so a verdict on
the clearing edge is lost to the clear. The register file checker asserts that the pulses line up
with the end of the access phase and that every cleared counter reads 0 after it. The monitor
checker asserts both sticky outcomes.

Staged channel copies
---------------------

The staged copies of the twelve channel banks held 17,688 bits (132 slots of 70 bits of settings
and 64 bits of neighbour map) in the ``make synth`` run below. ``TP_ENABLE`` adds one bit of
settings a slot. Only APB readback and the commit read them, and they clock only on a staged
write. We keep them in flops rather than in a RAM macro, because the commit timing of
the specification leaves no time to read a RAM out one entry per cycle:

- A locked commit copies every slot of every lane at one edge (stage 0 for settings, stage 4 for
  maps), and the period of crossing ``B`` can start two cycles after the write to ``COMMIT``
  completes.
- An unlocked commit must complete within 4 cycles.
- One RAM for all slots needs 132 cycles to be read out, and one RAM per lane needs 11.

Holding the read-out until stage 0 would take a second register of the same size, which is what
the staged copy already is. The area at stake is small:

.. list-table::
   :header-rows: 1

   * - Storage for the staged copies
     - Area (um2)
   * - 17,688 flops (``DFFASRHQNx1``, 0.379 um2 each), without their write and read logic
     - 6,705
   * - one ``fakeram7_256x256`` for all slots
     - 2,752
   * - five ``fakeram7_64x28`` in each of the twelve lanes
     - 4,515

The flop count and cell are those of ``make synth`` (``registers.txt`` and ``dky_top.v``), and the
macro areas are those of the ASAP7 fakeram Liberty files. The saving would be 2,200 to 4,000 um2,
1 to 2 percent of the design's area (226,584 um2 in the ``make synth`` run these figures were
taken from, 226,625 um2 in the README, section "Measured results").

Datapath and back-end clocks
----------------------------

Each lane keeps its lane clock, and the history banks and the builder keep their gates. Inside
them and in the units around them, registers that load on a known event take a gated clock:

- ``dky_lane``: below the lane clock every stage has its own gate, opened by the valid bit of
  the slot that enters it, so a stage ticks only in the cycle it takes a processed slot. These
  are the filter's pass and product groups of stages 1 to 6, its output, its two state-write
  stages and each slot's ``x1`` and ``y1``; the hit finder's input and output registers, each
  slot's state and each hit counter; the tracker's read port and the lane's copy of its values;
  the update fields; the pending primes and returns; the held update settings and the cut
  flags. The valid bits themselves run on the lane clock. In a skipped crossing none of these
  gates opens for a physics slot, and in PEDESTAL the filter's product groups and state stay
  still for every physics slot, so a lane in a pedestal run at ``DECIM = 3`` clocks its stages
  for one crossing in eight, and for its shadow slot in every crossing.
- ``dky_input_capture``: the lane-enable history clocks only at the capture cycle, and the
  capture register only at the capture cycle of a crossing that is not skipped. Each slot's
  pile-up state clocks only in its presentation cycle, so never for a physics slot of a
  skipped crossing.
- ``dky_pedestal_tracker``: an update that is skipped (gated, decimated, masked or saturated)
  holds the inputs of the error subtractor at zero, and stages 1 to 4 clock only while an applied
  update or the noise reset of a return is in flight. The read port clocks only for a read.
  Each slot's accumulator, noise, remainders, acquisition and restart state clock only for its
  start, for a cut load or restart, for an update that moves its acquisition or restart, and for
  the writes of an applied update.
- ``dky_lane_history``: the buffer-word registers load only while ``back_end_active`` holds,
  so in PEDESTAL they stay still. The record, ``y`` and ``over`` banks still load for processed
  slots, because the pedestal update reads them, and not for the physics slots of a skipped
  crossing. The record bank's gate also opens at a slot's record phase in a crossing that gives
  it no record, to clear the slot's written flag, except for a physics slot of a skipped
  crossing while crossing ``c - 7`` had work. The ``over``-entry count clocks once a crossing.
- ``dky_neighbor_keep``: each slot's hit bits and ``S`` history sit in a physics bank and, where
  the slot has shadow lanes, a shadow bank, each with its own gates. The hit bits of slot ``s``
  clock at phase ``s`` and at the period boundary, except in a physics bank while the crossing
  collected is skipped. The ``S`` history writes at phase ``s``, except in a physics bank while
  ``S`` is formed for a skipped crossing, and shifts at the start only when the bank holds a set
  bit. The shadow snapshots, the crossing histories and the sampled edge inputs clock at the
  boundary, and the edge inputs at the sample phase only for a crossing that is not skipped. The
  physics snapshots and the edge outputs clock at the boundary unless both crossings involved
  are skipped, since a skipped crossing's bits are already 0. These registers keep the boundary
  itself as their data enable, so the late capture reaches each gate through one gate. The gate vector loads at the start, its physics half only while it or the ``S``
  history holds a set bit. The physics keep bits load only while ``back_end_active`` holds,
  because only the buffer reads them. The shadow keep bits load in every mode for the
  self-test. With four OFF crossings behind, no hit arriving and every history bit clear, the
  slot, gate and keep clocks stop. In a pedestal run at ``DECIM = 3`` the physics banks thus
  clock in one crossing of eight, and the gate and history banks hardly at all.
- ``dky_derandomizer``: a lane clocks only while the builder writes or commits, a fetch is issued
  or lands, or the framer pops, and for the cycle in which its occupancy follows a moved
  pointer. The maximum tree and the ECC counts clock for the tree depth after the last
  occupancy change and until the counts return to zero. The descriptor queues clock only on a
  push or a pop. In PEDESTAL and OFF, once nothing is outstanding, none of these gates opens.
- ``dky_trigger_timing``: the accept queue clocks only on a push or a pop, and in reset. With
  nothing accepted and nothing popped it stays still in every mode.
- ``dky_optimal_filter``: the unit clocks only while the framer holds an event with OF or a
  stage holds a valid slot, and each group of 16 buffer entries only when one of them takes a
  record (see Optimal filter).

The derandomizer and accept-queue gates are also open in reset, so that the bound checkers of
the queues and memories, which sample the gated clock, see the reset. Every gate goes through
``dky_clock_gate`` with ``test_mode``, and each unit's checker checks that the registers behind a
closed gate hold.

Shadow self-test
----------------

``dky_self_test`` drives the four shadow samples and judges each replay from the signals that
the lanes and ``dky_neighbor_keep`` already pass between them, so a shadow slot goes through
exactly the pipeline of a physics slot. Shadow ``j`` is slot 10 of lane ``NUM_LANES - 4 + j``.
The unit reads ``cfg_st_cfg`` and ``cfg_st_shapes`` as stage-0 values, like the shadow baseline.

Only the schedule runs between replays: the RESYNC and realignment flags of the current
crossing, the 8-bit countdown, the replay flag and its 5-bit index. They sit on the free clock.
Everything else sits behind a ``dky_clock_gate`` that opens in the cycle that starts a replay
and closes in the cycle after the verdict, so the unit is still when the test is disabled.

Schedule
~~~~~~~~

- A commit clears the countdown on its stage-0 pulse, and a RESYNC at phase 0 of its own period.
- The opportunity of crossing ``t`` is decided at phase 1 of ``P(t)``, once the stage-0 values
  of ``t`` are in place. A period that a realignment cuts at phase 0 is decided in its capture
  cycle, so that no crossing loses its opportunity.
- The replay index is ``k`` during ``P(t_0 + k)``. It counts capture cycles, realigning ones
  included, and the replay ends at the capture cycle of ``t_0 + 24``.

Stimulus
~~~~~~~~

Slot 10 of crossing ``t`` is selected at phase 10 of ``P(t)``. The unit forms
``min(SHADOW_BASELINE + SHAPE[sel_j][k], 16383)`` at phase 9 of ``P(t_0 + k)`` for ``k = 0..15``
and holds it in a register. Outside these crossings ``st_ic_shadow_sample`` is the baseline
itself, so a commit of the baseline between replays acts as it does with no self-test. The 64
table entries are first cut to sample ``k`` of each shape, then each shadow picks its shape.

Taps
~~~~

Each result of crossing ``t`` is taken where the lanes use it.

.. list-table::
   :header-rows: 1

   * - Result
     - Signal
     - Taken at
   * - mask of ``t``
     - ``lane_ic_mask`` bit 10
     - phase 9 of ``P(t)``
   * - acquiring for ``t``
     - ``lane_st_acq_valid`` and ``lane_st_acquiring``, the tracker's flag of slot 10 as it
       enters the hit finder
     - the cycle it is valid, in ``P(t + 1)``
   * - ``H(t)``
     - ``lane_nk_hit``
     - phase 10 of ``P(t + 2)``
   * - ``keep(t)``
     - ``nk_lane_keep`` bit 10 or keep-all
     - phase 8 of ``P(t + 6)``, where the lane packs word 2
   * - ``A`` after the update of ``t_15``
     - ``lane_st_acc``, the tracker's accumulator of slot 10
     - the capture cycle of ``t_15 + 9``
   * - run mode of ``t``
     - ``tt_all_xing.mode``
     - phase 0 of ``P(t)``

Hit and keep bits are shifted in from the top, so bit ``i`` holds ``t_i`` after the sixteenth.
The mask is left out of the keep bit, because a masked replay is suppressed.

Verdict
~~~~~~~

The update of crossing ``t`` for slot 10 enters the tracker at phase 5 of ``P(t + 8)`` and
reaches the accumulator at the end of phase 8. The verdict is therefore formed in the capture
cycle of ``t_15 + 9``, and ``st_cfg_events`` is high for one cycle, phase 0 of ``P(t_15 + 9)``.
The counters take it at the edge that ends that cycle. A realignment in the verdict cycle
suppresses the checks, like any realignment from the capture of ``t_0`` on.

The expected words and the band are read at the verdict. A commit with ``B`` from ``t_0 + 1`` to
``t_15 + 8`` suppresses the check, and any other commit changes them before ``P(t_0 + 8)`` or
after the verdict, so the values read are those active for ``t_15`` whenever they count.

APB requests
------------

``dky_apb_regs`` registers each access as one request on ``apb_cfg_req`` at the end of its
setup phase. It holds the request until ``dky_cfg_regs`` raises ``cfg_apb_rsp.ready``, and that
cycle is the last of the access phase (``apb_pready`` high). The request carries the word
address, the direction, and the data and strobes of a write. A read carries zero data and
strobes, so the write data that a master drives in the wait states of a read is never taken.

Reset clears the request, so an access phase that the master holds through a reset has no
request behind it. A flop that is set in reset marks the first cycle after it, and in that
cycle an access phase starts a request just as a setup phase does. The access is then answered
as one whose setup phase was that cycle. In every other cycle only a setup phase starts a
request, so no access is taken twice. The checker asserts that every access phase after the
first cycle has its request in flight.

Configuration bus
-----------------

``cfg_lane_req`` is broadcast to every lane for one cycle. The lane whose index matches answers
on ``lane_cfg_rsp`` exactly ``CFGBUS_LATENCY = 2`` cycles later, for writes as well as reads.
Per-channel writes go into the staged copy, and reads of staged fields return the staged copy.
``FIELD_PEDESTAL``, ``FIELD_NOISE``, ``FIELD_HIT_COUNT`` and ``FIELD_STATUS`` read the slot
storage directly, and a write to ``FIELD_HIT_COUNT`` clears the counter. The bank registers the
request for one cycle, so a clear and a read act in the cycle after the request.
``dky_cfg_regs`` turns a channel index into lane and slot with a constant table built from the
package's ``chan_to_gslot``.
