Dunkery-ZS interface specification
==================================

Dunkery-ZS takes 14-bit samples of up to 128 calorimeter channels every bunch crossing,
suppresses channels that carry no hit or neighbour of a hit, holds the result for the trigger
latency and sends triggered events as CRC-protected frames on a 32-bit valid/ready link. This
document fixes what is seen at the ports and registers of ``dky_top``. It is written so that a
bit-exact transaction-level model can be built from it without reading the RTL, and the
reference model of the testbench is built from it. Where this document and the RTL disagree,
this document decides which one is fixed.

All numbers are decimal unless written as ``0x``. Bit fields are written ``[msb:lsb]``.
"Crossing" is one 40 MHz bunch crossing, eleven cycles of ``clk``.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``NUM_CHANNELS``
     - 32 to 128
     - 128
     - physics channels
   * - ``NUM_NEIGHBORS``
     - 4 or 8
     - 8
     - entries of each channel's neighbour list
   * - ``LATENCY_DEPTH``
     - 128 to 512
     - 512
     - largest trigger latency in crossings

Derived values:

- ``NUM_LANES = ceil((NUM_CHANNELS + 4) / 11)``, 12 for the default build and 4 for 32 channels.
- ``NUM_SLOTS = 11 * NUM_LANES``.
- ``BUFFER_CROSSINGS = LATENCY_DEPTH + 160``.
- ``BITMAP_WORDS = ceil(NUM_CHANNELS / 32)``.
- ``NUM_TOWERS = ceil(NUM_CHANNELS / 4)``, 32 for the default build, 8 for 32 channels and 25
  for 100 channels.
- ``TP_WORDS = ceil(7 * NUM_TOWERS / 32)``, the tower words of a trigger-primitive frame: 7, 2
  and 6 for the three shipped builds.

Three builds are shipped and tested: the default build, the minimum build (``NUM_CHANNELS =
32``, ``NUM_NEIGHBORS = 4``, ``LATENCY_DEPTH = 128``) and the partial build (``NUM_CHANNELS =
100``, ``NUM_NEIGHBORS = 8``, ``LATENCY_DEPTH = 256``). In the partial build ``NUM_LANES = 10``,
and slots 100 to 105 are unused between the physics slots 0 to 99 and the shadow slots 106 to
109.

Ports
-----

There is one clock and no other clock domain. Every input is sampled and every output changes
on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 440 MHz core clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low; release is synchronised inside
   * - ``test_mode``
     - in
     - 1
     - forces every internal clock gate open and takes ``rst_n`` to the logic without its
       synchroniser; 0 in normal operation (see Reset)
   * - ``adc_sample``
     - in
     - ``14*NUM_CHANNELS``
     - channel ``c`` at ``[14c+13:14c]``, unsigned, held for the whole crossing and stable in
       the cycle after its strobe
   * - ``adc_strobe``
     - in
     - 1
     - one-cycle sample strobe, once per crossing, registered at the boundary
   * - ``fcmd_bcr``, ``fcmd_ecr``, ``fcmd_resync``, ``fcmd_cal``, ``fcmd_l1a``
     - in
     - 1 each
     - fast commands, valid in the cycle of their strobe only, registered with it
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address; bits ``[1:0]`` are ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - write data, byte strobes, protection (ignored)
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``link_data``
     - out
     - 32
     - frame word
   * - ``link_valid``
     - out
     - 1
     - ``link_data`` holds a word
   * - ``link_last``
     - out
     - 1
     - the word is the last of its frame (the CRC word)
   * - ``link_ready``
     - in
     - 1
     - the serializer takes the word in this cycle
   * - ``edge_left_out``, ``edge_right_out``
     - out
     - 8 each
     - selected hit bits toward the left and right chips
   * - ``edge_left_in``, ``edge_right_in``
     - in
     - 8 each
     - hit bits from the left and right chips
   * - ``tp_data``
     - out
     - 32
     - trigger-primitive frame word
   * - ``tp_valid``
     - out
     - 1
     - ``tp_data`` holds a word; the serializer takes every such word, there is no ready
   * - ``tp_first``
     - out
     - 1
     - the word is the header of its frame
   * - ``cal_inject``
     - out
     - 1
     - calibration pulse request, one crossing long
   * - ``alarm``
     - out
     - 1
     - level, set by an uncorrectable memory error or a self-test mismatch

Reset
-----

``rst_n`` low resets the whole block at once (there is one clock domain, so a reset of the
domain is a reset of the block). While reset is asserted, and until the cycle after the
synchronised release, no port accepts a transfer:

- ``apb_pready`` is low, ``apb_prdata`` and ``apb_pslverr`` are zero;
- ``link_valid``, ``link_last`` and ``link_data`` are zero;
- ``tp_valid``, ``tp_first`` and ``tp_data`` are zero;
- ``edge_left_out``, ``edge_right_out``, ``cal_inject`` and ``alarm`` are zero;
- ``adc_strobe`` and the fast commands are ignored, because their boundary registers are held
  in reset.

The release is synchronised by two flops, so the block leaves reset on the second rising edge
after ``rst_n`` rises. With ``test_mode`` high the release is not synchronised, and every result
is the same as with ``test_mode`` low, since the clock gates save power and hold no state that a
result depends on. ``test_mode`` is changed only while ``rst_n`` is low or the block is unlocked
and idle. From then on every register has its reset value, the phase lock is lost (the next
strobe locks it again), every counter is zero, and the run mode is OFF. Memory contents are not
reset and are never read before they are written. An APB access, a strobe and an L1A in the
first cycle after reset ends are handled normally. An APB access phase that a master holds
through a reset (``apb_psel`` and ``apb_penable`` high, with the same address and direction, and
for a write the same data and strobes, into the first cycle after reset) is taken as an access
whose setup phase is that first cycle. It is answered within the wait states of its class, with
the result that the register map gives. A strobe or fast command at the pins in the last cycle
of reset, the cycle that the releasing edge ends, is not registered and is lost. One in the
first cycle after reset is registered at the end of that cycle, so its capture cycle (see Phase
lock) is the second cycle after reset.

Crossing timing
---------------

Phase lock
~~~~~~~~~~

``adc_strobe`` and the five fast commands pass through one register at the block boundary, so
the block sees a strobe, with its commands, in the cycle after the one in which the pins carry
it. Every rule of this document counts cycles and phases inside the block. A strobe "in" a
cycle or "at phase ``p``" is one that the block sees there, which is one cycle after the pins
carry it. Every period, phase, sampling edge and output cycle is therefore one cycle later
against the pins than the strobe that starts it, with the same spacing as without the register.
This holds for the edge outputs and ``cal_inject``, the phase-5 sampling of the edge inputs, the
trigger-primitive words at their phases, the link words and the edges at which counters and
status bits change.
The ADC words are not registered. They are taken from the pins in the capture cycle, the cycle
after the strobe at the pins, so they must be stable there. APB is not registered.

A free-running phase counter (0 to 10) divides time into crossing periods. Before the first
strobe after reset the block is unlocked and processes nothing. The first strobe locks it and is the
capture cycle of crossing 0, with its fast commands. The strobe cycle of crossing ``n`` is its
*capture cycle*: the ADC words and the fast commands are
taken in that cycle, and the period ``P(n)`` is the eleven cycles that follow, at phases 0 to
10. While locked, the capture cycle of the next crossing is phase 10 of ``P(n)``.

- A capture takes place at phase 10 of every period, with or without a strobe. Fast commands
  are taken only when ``adc_strobe`` is high in the capture cycle.
- A strobe at any other phase is ignored. It sets the sticky ``STROBE_PHASE`` bit and counts in
  ``STROBE_PHASE_ERRORS``.
- Realignment: when three ignored strobes arrive in a row exactly 11 cycles apart (the same
  wrong phase, with no strobe at phase 10 between them), the third is taken as a capture cycle.
  Its fast commands are taken, the phase counter restarts from it, the sticky ``REALIGN`` bit is
  set, ``PHASE_REALIGNS`` counts, and the fill count of every lane restarts (see Latency
  buffer). Each of the three
  strobes also counts in ``STROBE_PHASE_ERRORS``. An isolated stray strobe never moves the phase.
- A realigning strobe at phase ``p`` of ``P(n)`` keeps only the slots whose processing was
  complete before it. Slots ``0`` to ``p - 1`` of crossing ``n`` and slots ``p + 2`` to 10 of
  crossing ``n - 1`` are dropped, and slots ``p`` to 10 of crossing ``n`` are never processed.
  These slots count as masked for their crossing, but not as processed crossings of the slot in
  the hit finder (see Hit finder). They give no hit bit and no keep bit,
  and their pedestal and noise do not update. In the steps of Acquisition the update of such a
  slot counts as skipped for a mask, so it is no fast update, does not load and starts the run
  of step 4 again. It does not count as a mask for the start of an acquisition, so the next
  crossing starts none. Their filter state stays as it was, and an acquisition prime that they
  carried is taken by the slot's next sample. An acquisition that starts at ``n`` (see
  Acquisition) also starts in slots ``p`` to 10, which never see crossing ``n``, and their first
  sample, that of ``n + 1``, primes the filter when it is unmasked and not saturated. The hit
  bits ``H(n - 1)`` are 0 in every slot, and so is ``H(n - 2)`` in slots ``p + 1`` to 10. Slots
  ``p + 2`` to 10 lost their look-ahead sample, so their ``peak(n - 2)`` is 0 as well. Slot
  ``p + 1`` kept it: its ``peak(n - 2)`` is formed and the hit counter counts it as usual, but
  its hit bit leaves the hit finder in the strobe cycle and is lost. The time over threshold of
  every slot restarts.
- The strobe also cuts the neighbour-keep stages of ``P(n)``. ``S(q, n - 4)`` is formed only in
  slots 0 to ``p`` and is 0 in slots ``p + 1`` to 10. The edge inputs of crossing ``n - 3`` are
  taken only when the cut period reaches its phase-5 sample (``p >= 5``). At ``p = 5`` they are
  sampled by the edge that ends the strobe cycle. For ``p < 5`` they are 0. An adjacent chip
  that realigns with us launches its bits of ``n - 2`` at the edge that ends its own strobe
  cycle, ``p + d - 5`` cycles after our sampling edge (``d`` and ``b`` as in the budget of Edge
  bits). When ``d + b < 5 - p``, less setup, those bits are already at our pins and are taken for
  ``n - 3``, and the chip's bits of ``n - 3`` are never taken. Within the tolerance this happens
  only at ``p = 5`` to 8 and only for a chip whose strobe leads ours. With ``d + b >= 5 - p``,
  which includes every chip level with us or lagging, the bits of ``n - 3`` are taken.
  ``S(q, n - 3)`` is formed in every slot during ``P(n + 1)`` by the usual formula, from all of
  ``H(n - 3)`` and these edge inputs, so a leading chip's edge entries give the same bits to
  ``S(q, n - 3)`` and ``S(q, n - 2)``. ``S(q, n - 2)`` and ``S(q, n - 1)`` take the zeros of
  ``H(n - 2)`` and ``H(n - 1)`` above and edge inputs sampled as usual. ``keep`` and ``gate``
  follow from these values by their formulas (see Keep and gate), and nothing else about them
  changes. With a leading chip, ``keep`` of ``n - 4`` to ``n - 2`` and ``gate`` of ``n - 5`` to
  ``n - 1``, and so the pedestal updates of those crossings, see its bits of ``n - 2`` in place
  of those of ``n - 3``.
- The edge outputs keep their fixed latency across the cut. They carry ``H(n - 3)`` during the
  cut ``P(n)`` only, and ``H(n - 2)`` (with the zeros above) from the first cycle of
  ``P(n + 1)`` for its 11 cycles. They therefore change at the edge that ends the strobe cycle,
  in the same cycle as the new period starts. The edge inputs of ``n - 2`` are sampled at phase
  5 of ``P(n + 1)``.
- The words of crossing ``n - 6`` presented before the strobe are written, the others are not.
  Because the fill counts restart, no event ever reads them.
- The physics slots of a skipped crossing are neither presented nor processed, cut or not, so
  for them the rules above apply in processed crossings only.
- The trigger-primitive frame sent in ``P(n)`` is cut, and the frames of ``n - 1`` and ``n``
  lose the slots above (see Trigger primitives).

Crossings are numbered in the order of their capture cycles. Every crossing has a BCID, an
orbit number and a run mode, fixed at its capture cycle, and so is whether it is skipped (see
Pedestal runs).

Channel slots
~~~~~~~~~~~~~

Each of the ``NUM_LANES`` lanes handles 11 slots. Slot ``s`` of lane ``l`` is the global slot
``q = s * NUM_LANES + l`` and is processed at phase ``s`` of every period. Physics channel ``c``
is slot ``q = c``. Shadow channel ``j`` (0 to 3) is slot ``q = NUM_SLOTS - 4 + j``. The
remaining slots are unused: they never hit, are never kept and are idle.

In registers and in the neighbour map, channels are named by a channel index: ``c`` (0 to
``NUM_CHANNELS - 1``) for a physics channel and ``128 + j`` for shadow channel ``j``.

Crossing timeline
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Period
     - What happens to crossing ``t``
   * - cycle before the capture cycle
     - ``adc_strobe`` and fast commands at the pins
   * - capture cycle
     - ADC words taken from the pins, fast commands taken from their registers
   * - ``P(t)``
     - slots filtered, pedestal subtracted, over-threshold decided
   * - ``P(t+1)``
     - local-peak look-ahead with crossing ``t+1``; hit bits final
   * - ``P(t+3)``
     - ``H(t)`` driven on the edge outputs for the whole period; edge inputs sampled at phase 5;
       trigger-primitive frame of ``t`` sent (``D_TP = 3``)
   * - ``P(t+4)``
     - spatial OR ``S(t)``
   * - ``P(t+6)``
     - crossing ``t`` written to the latency buffer with its keep bits (``D_KEEP = 6``)
   * - ``P(t+7)``
     - pedestal and noise update with ``y(t)`` and ``gate(t)`` (``D_GATE = 7``)

Edge bits
~~~~~~~~~

The edge outputs carry bits of ``H(t)``, the final hit bits of crossing ``t`` (see Hit finder).
During ``P(t+3)``, output ``edge_left_out[i]`` is ``H(c, t)`` when entry ``i`` of
``EDGE_LEFT`` (as active for crossing ``t``) is enabled and names a physics channel
``c < NUM_CHANNELS``, and 0 otherwise; ``edge_right_out`` likewise with
``EDGE_RIGHT``. Shadow channels never drive an edge output. Both outputs change on the rising
edge that starts ``P(t+3)`` and hold for the whole period, which is 11 cycles unless a
realigning strobe cuts it (see Phase lock). They are zero while unlocked.

The run mode that governs the edge outputs is that of crossing ``t``, whose bits they carry, and
not that of ``t + 3``, whose period it is. They carry zeros for a crossing ``t`` whose run mode
is OFF or that is skipped, and ``H(t)`` for any other crossing, also in a period ``P(t + 3)``
whose own crossing is OFF or skipped. Crossings before crossing 0 count as OFF, so ``P(0)`` to ``P(2)`` carry zeros. When the run
mode goes to OFF at crossing ``m``, ``H(m - 3)`` still goes out in ``P(m)`` and ``H(m - 2)`` in
``P(m + 1)``, and ``H(m - 1)`` is 0 because its look-ahead crossing is OFF (see Hit finder).
When it leaves OFF at crossing ``m``, ``P(m + 2)`` carries the zeros of ``m - 1``, and ``H(m)``
goes out in ``P(m + 3)``. A change between PEDESTAL and RUN does not touch the edge outputs
beyond the rules for skipped crossings. An adjacent chip therefore reads, for each crossing, the
bits that this chip formed for the same crossing.

The selects for ``H(t)`` are read in the last cycle of ``P(t+2)``. When a realigning strobe
falls at phase 0 of ``P(B + 2)`` of a commit (see Staging and commit), that cycle comes before
the new edge selects are in place, so ``H(B)`` goes out with the selects active for crossing
``B - 1``. Every other crossing uses its own.

``edge_left_in`` and ``edge_right_in`` are sampled by the rising edge at the end of the phase-5
cycle of ``P(t+3)`` and are taken as the adjacent chips' bits for crossing ``t``. A period that
a realigning strobe cuts before its phase-5 cycle takes no sample, and the bits of that crossing
are 0. The edge inputs of a skipped crossing are not taken either, and count as 0. The left
chip's ``edge_right_out`` is wired to this chip's ``edge_left_in``, and so on.

Adjacent chips must share the run mode, ``PEDESTAL.DECIM`` and the BCIDs, so that they skip the
same crossings. A chip in a decimated pedestal run beside one in RUN sends zeros for its skipped
crossings and for every crossing whose next crossing it skips (see Hit finder), and ignores the
other chip's bits of its skipped crossings, so the chip in RUN loses the keep of cluster tails
seeded on the decimated chip's edge channels.

Budget: the adjacent chip launches at the start of its own ``P(t+3)``. With its strobe ``d``
cycles later than ours (``d`` may be negative) and a board delay of ``b`` cycles, its bits are
stable at our sampling edge when ``-5 <= d + b <= 5`` less setup and hold. We therefore
tolerate a strobe offset of -4 to +4 cycles with up to one cycle of board delay. The
constraints give the edge ports matching minimum and maximum delays.

Lane arithmetic
---------------

Every slot is processed once per crossing in the run modes PEDESTAL and RUN, except the physics
slots of skipped crossings (see Pedestal runs). The values below
are integers. ``>>>`` is an arithmetic (floor) right shift, and ``clamp(v, lo, hi)`` limits
``v`` to the range.

Capture, saturation and pile-up
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sample ``x(q, t)`` of a physics slot is ``adc_sample`` of its channel at the capture cycle.
A shadow slot takes the shadow stimulus (see Shadow self-test), which is ``SHADOW_BASELINE``
outside a replay.

- ``sat(q, t) = x(q, t) >= SAT_LEVEL``.
- ``rise(q, t) = x(q, t) - x(q, t-1) > PILEUP_STEP`` (signed difference, ``x(q, t-1)`` is the
  previous crossing's sample of the same slot).
- A per-slot counter ``since(q, t)`` is 0 when ``rise(q, t)``, and otherwise
  ``min(since(q, t-1) + 1, 15)``. Its reset value is 15, and the previous sample's reset value
  is 0.
- ``pu(q, t) = rise(q, t) and since(q, t-1) + 1 <= PILEUP_WINDOW``. ``PILEUP_WINDOW = 0``
  turns the flag off.

The sample, ``sat`` and ``pu`` form the 16-bit record ``{x[13:0], sat, pu}``. The pile-up state
(``since`` and the previous sample) advances with every crossing that the slot is presented
after lock, in every run mode, masked or not. A physics slot is not presented in a skipped
crossing, so in a pedestal run ``rise`` compares the samples of two processed crossings and
``since`` counts processed crossings. A realigning strobe at phase ``p`` of ``P(n)``
presents slots 0 to ``p - 1`` of crossing ``n`` and never presents slots ``p`` to 10 of ``n``
(see Phase lock). Slots 0 to ``p - 1`` therefore advance with ``n`` although their records are
dropped, and slots ``p`` to 10 do not: their sample of ``n + 1`` is compared with that of
``n - 1``, and ``since`` advances by one for the two crossings.

Pole-zero filter
~~~~~~~~~~~~~~~~

Coefficients are per channel: ``a`` (zero) and ``b`` (pole) are unsigned U0.16 (value/65536),
``g`` (gain) is unsigned U6.10 (value/1024). ``y`` is unsigned U14.8 (22 bits). Each slot keeps
``x1`` (14 bits) and ``y1`` (22 bits), the previous processed sample and output.

::

    v   = (x << 16) - a * x1                    signed, units 2^-16
    v8  = (v + 2^7) >>> 8                       signed, units 2^-8
    p   = g * v8                                signed, units 2^-18
    r   = b * y1                                unsigned, units 2^-24
    s   = (p << 6) + r                          signed, units 2^-24
    y   = clamp((s + 2^15) >>> 16, 0, 2^22 - 1) units 2^-8
    x1 := x ;  y1 := y

The clamp bounds the state, so after a full-scale pulse the recursion forgets it at the rate
of the pole ``b`` and no offset remains. When ``g * (1 - a) = 1 - b`` the DC gain is one and the
baseline passes unchanged. Reset coefficients are ``a = 0``, ``b = 0``, ``g = 1.0`` (0x0400),
which pass ``x`` through.

*Prime*: on the first sample of an acquisition (see Acquisition), and at a return to RUN (see
Pedestal runs), the filter is primed instead: ``y = x << 8``, ``x1 := x``, ``y1 := y``.

*Bypass*: in a crossing whose run mode is PEDESTAL a physics slot bypasses the filter. Its
output is ``y = x << 8`` and ``x1`` and ``y1`` keep their values, also when the sample would
prime the filter. Shadow slots never bypass the filter.

The filter's white-noise gain is the root sum of squares of its impulse response. For the
coefficient sets used in the tests:

.. list-table::
   :header-rows: 1

   * - Set
     - ``a``
     - ``b``
     - ``g``
     - Noise gain
   * - pass
     - 0
     - 0
     - 1.0
     - 1.00
   * - short
     - 0.875 (57344)
     - 0.5 (32768)
     - 4.0 (4096)
     - 4.36
   * - long
     - 0.9375 (61440)
     - 0.5 (32768)
     - 8.0 (8192)
     - 8.96

Pedestal and noise
~~~~~~~~~~~~~~~~~~

Each slot keeps an accumulator ``A`` (24 bits, U14.10), a remainder ``R`` (12 bits), a noise
estimate ``N`` (16 bits, mean absolute deviation in units of 2^-10 count) and its remainder
``RN`` (12 bits). Let ``Y(t) = y(t) << 2`` (units 2^-10). The pedestal-subtracted value used by
the hit finder is

::

    D(t) = Y(t) - A          signed, units 2^-10 count

where ``A`` includes the updates of crossings up to and including ``t - 8`` (the update of
``t - 7`` happens in the same period and is not seen).

The update of crossing ``t`` takes place in ``P(t+7)``, with ``k`` from ``PEDESTAL.K`` clamped
to 4 to 12 (or 4 during acquisition) and ``A`` including every update up to ``t - 1``:

::

    e   = Y(t) - A
    u   = e + R
    A  := A + (u >>> k) ;  R := u mod 2^k
    m   = min(|e|, 65535)
    un  = (m - N) + RN
    N  := N + (un >>> k) ;  RN := un mod 2^k

Carrying the remainder makes the average unbiased: a constant shift with a rounding constant
would settle up to half a count off at large ``k``, because ``Y`` is quantised. ``A`` is
clamped to 0 to 2^24 - 1 and ``N`` to 0 to 65535. The clamp acts only when ``k`` drops while
``R`` or ``RN`` still holds a larger remainder. Reset values are all zero.

The noise in counts RMS is ``1.25 * N / 1024`` for Gaussian noise (mean absolute deviation
times ``sqrt(pi/2)``, rounded to 1.25).

Gating
~~~~~~

Outside acquisition, the update of crossing ``t`` of slot ``q`` is skipped (``A``, ``R``, ``N``
and ``RN`` keep their values) when any of these holds:

1. ``S(q, t')`` is set for some ``t'`` in ``t-2 .. t+2`` (the slot or a mapped neighbour had a
   hit; see Neighbour keep);
2. ``over(q, t')`` is set for some ``t'`` in ``t-2 .. t+2`` (the slot's own unqualified
   over-threshold bit, so that peak-only or time-over-threshold options do not let pulse tails
   into the average);
3. ``sat(q, t)``;
4. the slot was masked for crossing ``t``;
5. crossing ``t`` lies in a calibration gate window;
6. decimation skips crossing ``t``: with ``m = PEDESTAL.DECIM``, an update happens only when the
   low ``m`` bits of ``BCID(t)`` are zero (in a pedestal run the physics slots of such a
   crossing are not processed at all, see Pedestal runs);
7. the run mode of crossing ``t`` is OFF (nothing is processed).

Only positive excursions are gated, so the pedestal holds through large pulses only when ``a``,
``b`` and ``g`` cancel their tail. An undershoot that the clamp holds at ``y = 0`` pulls ``A``
down.

Acquisition
~~~~~~~~~~~

A slot starts an acquisition at crossing ``c`` when the run mode of ``c`` is not OFF, the mode
of ``c - 1`` was OFF (this includes the first crossing after lock, since the mode before it
counts as OFF) and the slot's lane is not gated for ``c``, or when the slot is unmasked for ``c``
and was masked for ``c - 1``. The slots of a gated lane keep their state, and ungating the lane
always comes with an unmask, which starts an acquisition. A physics slot is not presented in a
skipped crossing, so for it ``c - 1`` stands for its previous presented crossing, and a start
that would fall on a skipped crossing falls on the slot's next presented crossing. A skipped
crossing makes no update and counts in none of the steps below.

1. From ``c`` on, the first crossing ``t_p`` whose sample is unmasked and not saturated primes
   the filter.
2. The update of ``t_p`` loads instead of updating: ``A := Y(t_p)``, ``R := 8``,
   ``N := NOISE_DEFAULT``, ``RN := 8``.
3. The following updates use ``k = 4`` and are skipped only when the sample is masked,
   saturated or its own ``over`` bit is set. After 64 such updates the acquisition ends.
4. When 16 updates in a row are skipped because of the slot's own ``over`` bit, the next update
   whose sample is unmasked and unsaturated loads again as in step 2, and the count of step 3
   restarts. An update skipped for the slot's own ``over`` bit (with the sample unmasked and
   unsaturated) counts toward the 16. Before the 16th, any other update, applied or skipped
   for mask or saturation, starts the run count again. A masked or saturated update after the
   16th skip does not cancel the reload.

A slot is *acquiring* for crossing ``t`` when its latest acquisition start ``c <= t`` is not
followed by a 64th fast update that belongs to a crossing up to ``t - 8``. Updates of crossings
before ``c`` that happen after ``c`` follow the rules of the acquisition in progress at their
own crossing. While acquiring, its hit bit
``H(q, t)`` is forced to zero (so it neither keeps nor freezes its neighbours, nor drives an
edge output) and its hit counter does not count. A new acquisition start abandons the one in
progress.

Updates around a realignment
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The updates of one crossing are spread over two periods. The update of slot ``s`` of crossing
``t`` is prepared ``s + 5`` cycles after the start of ``P(t+7)``, that is at phase ``s + 5`` of
``P(t+7)`` for slots 0 to 5 and at phase ``s - 6`` of ``P(t+8)`` for slots 6 to 10.

A realigning strobe at phase ``p`` of ``P(n)`` (``p`` from 0 to 9) ends ``P(n)`` in that cycle,
so the updates prepared from phase ``p`` of ``P(n)`` on are never made. These are the updates of
crossing ``n - 8`` of slots ``p + 6`` to 10 and those of crossing ``n - 7`` of slots
``max(p - 5, 0)`` to 5:

.. list-table::
   :header-rows: 1

   * - ``p``
     - Slots not updated for ``n - 8``
     - Slots not updated for ``n - 7``
   * - 0
     - 6 to 10
     - 0 to 5
   * - 1 to 4
     - ``p + 6`` to 10
     - 0 to 5
   * - 5
     - none
     - 0 to 5
   * - 6 to 9
     - none
     - ``p - 5`` to 5

An update that is not made leaves ``A``, ``R``, ``N``, ``RN`` and the acquisition state of the
slot as they were. It counts neither as applied nor as skipped in the rules of Acquisition, so
it does not break a run of step 4. Every other update of ``n - 8`` and ``n - 7`` is made, and so
is every update of a later crossing. The updates of slots 6 to 10 of ``n - 7`` are prepared at
phases 0 to 4 of ``P(n + 1)``, ``p + 1`` cycles after those of ``n - 8`` of the same slots.

Two updates of one slot apply in sequence, each from the values the earlier one left, when they
are four cycles apart or more. After a realignment at ``p = 1`` (slot 6) or ``p = 2`` (slots 6
and 7) they are two or three cycles apart. The update of ``n - 7`` of such a slot is then not
made, as above, when the update of ``n - 8`` of the slot was applied or loaded, unless it is
itself a load (step 2 of Acquisition), which is made. When the update of ``n - 8`` was skipped,
the update of ``n - 7`` is made as usual.

When the load of an acquisition (step 2) is among the updates that a realignment does not make,
the load is taken by the slot's next update that is made and whose sample is unmasked and not
saturated, as in step 4 of Acquisition: that update loads whatever its ``over`` bit, gate or
decimation, and the count of step 3 starts from it. No sample primes the filter again, because
the filter was primed by the sample whose load was cut. A slot whose samples are unmasked and not
saturated therefore loads with its update of ``n - 7`` or ``n - 6``, the first of them that is
made, and it leaves acquisition with the 64th fast update after that load. Until then it is
acquiring (``CH_STATUS[0]`` reads 1 and ``H`` is 0), and ``CH_PEDESTAL`` and ``CH_NOISE`` read
the values that the slot had before the cut until the load. The dropped crossings count as
masked, so they give no fast update. The ``over`` bits of the seven crossings after the load are
formed with the pedestal from before the cut (see Pedestal and noise), so a pedestal far from the
new baseline sets them and delays the end of acquisition. When the slot's own ``over`` bit stays
clear from its load on, its 64th fast update is that of ``n + 59``, and ``H`` is live again from
crossing ``n + 67``, in slots ``p + 6`` to 10 (load cut at ``n - 8``, taken at ``n - 7``) and in
slots ``max(p - 5, 0)`` to ``min(p + 1, 5)`` (load cut at ``n - 7``, taken at ``n - 6``). Slots
``p + 2`` to 5, for ``p <= 3``, also lost crossing ``n - 1``: their 64th fast update is that of
``n + 60``, and ``H`` is live again from crossing ``n + 68``.

Hit finder
~~~~~~~~~~

With the channel's threshold settings for crossing ``t``:

- counts mode: ``thr = THR_COUNTS << 10``;
- noise mode: ``sigma = N + (N >> 2)``, ``thr = (THR_MULT * sigma) >> 4`` (``THR_MULT`` is
  U4.4), with ``N`` as seen by ``D(t)``.

Then, with ``D`` from the previous section:

- ``over(q, t) = D(t) > thr`` and the slot is not masked for ``t``;
- ``tot(q, t) = over(q, t) ? min(tot(q, t-1) + 1, 15) : 0``;
- ``peak(q, t) = over(q, t) and D(t) >= D(t-1) and D(t) > D(t+1)``;
- ``hit(q, t) = over(q, t) and (not PEAK_ONLY or peak(q, t)) and (MIN_TOT = 0 or tot(q, t) >=
  MIN_TOT or (over(q, t+1) and tot(q, t) + 1 >= MIN_TOT))``;
- ``H(q, t) = hit(q, t)`` and the slot is not acquiring for ``t``.

``D(t-1)`` and ``tot(t-1)`` are the values of the previous processed crossing, and their reset
values are zero. A crossing that a realignment drops or never processes in a slot is not a
processed crossing of that slot. When the slot is not processed in crossing ``t + 1`` (its run
mode is OFF, or it is skipped and the slot is a physics slot), ``hit(q, t)`` and ``peak(q, t)``
are 0, because the look-ahead sample does not exist. A slot whose lane is gated for ``t + 1`` is
processed in ``t + 1`` as a masked slot for this look-ahead: ``D(t + 1)`` is formed from its
sample and ``over(q, t + 1)`` is 0. A skipped crossing has no ``over``, ``hit``, ``peak`` or
``H`` bit in its physics slots. The hit counter of the
channel (16 bits, saturating) counts one for every ``peak(q, t)`` while the slot is not
acquiring. For slot ``s`` of a lane, the count of ``peak(q, t)`` lands at the rising edge that
ends the cycle ``s + 10`` cycles after the first cycle of ``P(t + 1)``.

Neighbour keep
--------------

Spatial OR
~~~~~~~~~~

Each channel has a list of ``NUM_NEIGHBORS`` map entries of 8 bits:

.. list-table::
   :header-rows: 1

   * - Entry
     - Names
   * - 0 to ``NUM_CHANNELS - 1``
     - physics channel
   * - 128 to 131
     - shadow channel 0 to 3
   * - 0xE0 to 0xE7
     - ``edge_left_in[0..7]`` of the same crossing
   * - 0xE8 to 0xEF
     - ``edge_right_in[0..7]`` of the same crossing
   * - anything else (0xFF is the reset value)
     - nothing

``S(q, t) = H(q, t) OR (OR over the list of q of H(entry, t))``, where for a physics slot only
physics and edge entries count, and for a shadow slot only shadow entries count. The list is
read as a gather: a hit on ``p`` keeps ``q`` when ``p`` is in the list of ``q``. The property
"every hit's mapped neighbours are kept" therefore holds for symmetric maps (``p`` in the list
of ``q`` exactly when ``q`` is in the list of ``p``), which a tower geometry gives. For an
asymmetric map it holds in the gather direction only.

Keep and gate
~~~~~~~~~~~~~

- ``keep(q, t) = (S(q, t-1) OR S(q, t) OR S(q, t+1) OR KEEP_ALL(t))`` and the slot is not
  masked for ``t``. ``KEEP_ALL(t)`` is the ``WINDOW.KEEP_ALL`` setting active for crossing
  ``t``.
- ``gate(q, t) = S(q, t-2) OR ... OR S(q, t+2) OR over(q, t-2) OR ... OR over(q, t+2)``
  (items 1 and 2 of Gating).

In a skipped crossing ``S`` and ``over`` are 0 in every physics slot, and they count as 0 in
the windows of the crossings around it. ``keep(t)`` is stored with crossing ``t`` in the latency
buffer at ``D_KEEP = 6``, and ``gate(t)`` reaches the pedestal update at ``D_GATE = 7``. Both
delays are fixed.

Shadow slots never set a physics ``S``, never drive an edge output and are never shipped, so
the shadow test cannot change a physics result.

Latency buffer
--------------

Per lane, crossing ``t`` is stored as three 64-bit words: word 0 holds the records of slots 0
to 3, word 1 slots 4 to 7, word 2 slots 8 to 10 and the 11 keep bits, each protected by a
(72,64) Hsiao SECDED code. The buffer holds ``BUFFER_CROSSINGS`` crossings. A single-bit error
is corrected and counted in ``LB_CORRECTED``. A double error is passed as read, counted in
``LB_UNCORRECTABLE``, sets the sticky ``LB_UNCORRECTABLE`` bit and ``alarm``, and sets the
ECC-uncorrectable status of the frame.

Lane ``l`` *writes* crossing ``t`` when the run mode of ``t`` is not OFF, ``t`` is not skipped,
the lane is not gated for ``t`` (at least one of its used slots unmasked), and the back end is
active for crossing ``t + 6``. The write decision is taken in the capture cycle of crossing
``t + 6``. The back end is active for that crossing when its run mode is RUN, or when at least one event is outstanding in
its capture cycle. An event counts there when it was accepted at an earlier crossing and the
link had not taken its last word before the capture cycle, so a last word taken in the capture
cycle itself still counts. A lane's *fill count* is the number of consecutive crossings it has
written, up to the most recent. A crossing not written clears it, and so does reset.

A realigning strobe in ``P(n)`` clears the fill count at the end of the strobe cycle, and the
count stays 0 while the lanes write crossings ``n - 5`` to ``n``, so it counts from crossing
``n + 1`` on. Slots ``p`` to 10 of crossing ``n`` never reach the lanes (see Phase lock), and
their records in the buffer are not the samples of ``n``, so no window that reaches ``n`` or an
earlier crossing is ever covered, and its frame is flagged partial when the lane is writing.

Trigger and timing
------------------

Counters
~~~~~~~~

The BCID (12 bits), the orbit number (20 bits, wrapping) and the event counter (24 bits,
wrapping) are kept per crossing. The first crossing after lock has BCID 0 and orbit 0. Each
later crossing takes ``BCID = BCID_prev + 1``, or 0 with the orbit incremented when
``BCID_prev + 1 >= ORBIT_LEN``.

Fast commands of crossing ``n`` are applied in this order:

1. RESYNC: ``BCID(n) = BCID_PRESET``, ``orbit(n) = 0``, event counter cleared, spacing history
   cleared. Accepted events in the queue keep the IDs they hold, and the dropped-before flag of
   a rejection before the RESYNC still goes to the next accepted event.
2. BCR (ignored when RESYNC is present): ``BCID(n) = BCID_PRESET`` and ``orbit(n) =
   orbit(n-1) + 1`` (one increment, even when the natural count wraps at the same crossing).
   A BCR at crossing 0 gives orbit 1.
   When the BCID that ``n`` would have had is not ``BCID_PRESET``, ``BCR_MISALIGNED`` counts and
   the sticky ``BCR_MISALIGNED`` bit is set.
3. ECR: event counter cleared.
4. CAL: ``cal_inject`` is high for the 11 cycles of ``P(n + CAL.DELAY)``, and crossings
   ``n + CAL.DELAY`` to ``n + CAL.DELAY + CAL.GATE - 1`` form a calibration gate window.
   ``DELAY`` is the value in the capture cycle of ``n`` and ``GATE`` the value in the capture
   cycle of ``n + DELAY``, each the setting active for the crossing before (see Staging and
   commit). A CAL that arrives before the pulse of an earlier one has started replaces it, and
   the earlier one gives neither pulse nor window. This includes a CAL in the capture cycle of
   the crossing whose period holds the earlier pulse, because that pulse would start in the
   next cycle. A pulse that starts inside the window of an earlier one starts a new window,
   which replaces the rest of the earlier one.
5. L1A, evaluated after the above with the settings active for crossing ``n``.

Accepting an L1A
~~~~~~~~~~~~~~~~

Every L1A takes the current event counter value as its event ID and then increments the
counter. The L1A of crossing ``T`` is rejected, in this order of causes, when the run mode of
``T`` is not RUN (``REJECTED_MODE``), when 16 events are outstanding (``REJECTED_FULL``), or
when fewer than ``TRIGGER.MIN_SPACING`` crossings have passed since the last accepted L1A
(``T - T_last < MIN_SPACING``, a spacing of 0 acts as 1; ``REJECTED_SPACING``). The decision
is taken in the *decision cycle*, phase 1 of ``P(T)``: an event whose last word the link took up
to phase 0 of ``P(T)`` no longer counts as outstanding. A rejection
counts once, under its first cause, and sets the *dropped-before* flag of the next accepted
event. An event is outstanding from its accept until the link takes its last word.

An L1A always ends in an accept or a rejection. Its decision cycle is phase 1 of its own period,
which a realigning strobe cannot cut: an L1A of ``T`` comes with the strobe at the capture cycle
of ``T``, which ends any row of ignored strobes, so no strobe in ``P(T)`` realigns. The L1A
taken with a realigning strobe at phase ``p`` of ``P(T - 1)`` is the L1A of ``T``, the crossing
that strobe captures, and is decided at phase 1 of ``P(T)`` by the rules above.

An accepted L1A at crossing ``T`` with latency ``L = clamp(LATENCY, 16, LATENCY_DEPTH)``
triggers crossing ``t0 = T - L``. The entry in the 16-deep accept queue holds:

- the event ID;
- ``BCID(t0) = BCID(T) - L``, plus ``ORBIT_LEN`` (as active for ``T``) with ``orbit(t0) = orbit(T) - 1`` when that is
  negative, else ``orbit(t0) = orbit(T)`` (one borrow; ``ORBIT_LEN`` must exceed ``L`` for the
  IDs to be meaningful, and a BCR or RESYNC between ``t0`` and ``T`` is not undone);
- ``W = WINDOW.W_MINUS_1 + 1`` and ``off = min(WINDOW.OFFSET, W - 1)`` as active for ``T``; the
  window is crossings ``t0 - off`` to ``t0 - off + W - 1``, which always contains ``t0``;
- ``OF_CTRL.ENABLE`` and ``OF_CTRL.RECORDS_ONLY`` as active for ``T`` (see Optimal filter);
- the ``KEEP_ALL`` setting active for ``T`` (header bit only; the channel set follows the keep
  bits stored with ``t0``);
- the dropped-before flag;
- per lane, *writing* (the lane wrote crossing ``T - 7``) and *covered* (writing, and its fill
  count at the start of ``P(T)`` is at least ``L + off - 6``, so every crossing of the window
  was written since the lane last started).

A lane wrote crossing ``t`` when it wrote word 2 of ``t``, at phase 10 of ``P(t + 6)``. For the
L1A taken with a realigning strobe at phase 0 to 9 of ``P(T - 1)``, phase 10 of ``P(T - 1)``
never came, so no lane wrote ``T - 7``: the event is accepted or rejected as usual, no lane is
writing or covered, and its frame carries no channel and is not flagged partial.

Event building
~~~~~~~~~~~~~~

Events are built and framed in accept order. For each event:

- a covered lane contributes its physics slots ``q`` with ``keep(q, t0)`` set, in slot order
  (ascending channel), each with its ``W`` samples in time order and two flags: saturated (any
  ``sat`` in the window) and pile-up (any ``pu`` in the window);
- a lane that is not covered contributes nothing; when it was writing, the frame is flagged
  *partial*;
- shadow and unused slots are never shipped;
- every word of the window in every covered lane is read and decoded once, and its ECC result
  counts.

Each lane has a derandomizer memory of 256 items (one item is one 14-bit sample, with a (20,14)
SECDED code). When an event starts in a lane and ``F`` items are free, only the first
``floor(F / W)`` of the lane's selected channels are shipped, the rest are dropped, the frame is
flagged *truncated* and ``TRUNCATED_EVENTS`` counts once for the event. An item is *occupied*
from the cycle its event's part in the lane is complete until the lane's prefetcher reads it
from the memory into the lane's prefetch queue, and ``F`` is 256 less the occupied items. The
prefetch queue holds 8 items. The prefetcher keeps it full, in event order, and the link framer
takes its items from the queue.

Lanes never stall and the builder never waits on the link, so truncation depends on link
timing. A truncated frame is correct when its flag is set and every shipped channel matches
the prediction. An uncorrectable derandomizer item is shipped as read, counts in
``DR_UNCORRECTABLE``, sets the sticky bit and ``alarm``, and sets the frame's ECC-uncorrectable
status. A corrected one counts in ``DR_CORRECTED``.

``DR_HIGH_WATER`` holds the largest number of occupied items seen in any one lane since it was
last cleared. It follows the occupancy through a pipeline of up to five cycles, so its value
is free within these bounds. A ``COUNTER_CLEAR`` sets it to 0 at the edge that ends cycle
``c``, the last cycle of its access (see Register map). From then on it is never more than the
largest occupancy of any lane in the cycles from ``c - 4`` on, and from cycle ``c + 8`` on it
is at least the largest occupancy of any lane from cycle ``c`` up to 8 cycles before the
read.

Frame format
------------

A frame is a sequence of 32-bit words. The link presents one word per cycle with ``link_valid``;
a word is taken in a cycle where both ``link_valid`` and ``link_ready`` are high. Once
``link_valid`` is high, it and ``link_data`` and ``link_last`` hold until the word is taken.
``link_last`` marks the CRC word.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - H0
     - ``[31:24]``
     - marker 0xDC
   * -
     - ``[23:20]``
     - format version 1
   * -
     - ``[19:16]``
     - ``W`` (1 to 8)
   * -
     - ``[15:13]``
     - ``off`` (the window starts ``off`` crossings before ``t0``)
   * -
     - ``[12]``
     - keep-all
   * -
     - ``[11:10]``
     - zero
   * -
     - ``[9]``
     - records-only (see Optimal filter)
   * -
     - ``[8]``
     - OF: the event has OF and the frame an OF section (see Optimal filter)
   * -
     - ``[7:0]``
     - number of shipped channels ``n``
   * - H1
     - ``[31:24]``
     - zero
   * -
     - ``[23:0]``
     - event ID
   * - H2
     - ``[31:20]``
     - ``BCID(t0)``
   * -
     - ``[19:0]``
     - ``orbit(t0)``
   * - bitmap
     - ``BITMAP_WORDS`` words
     - word ``i`` bit ``j`` is set when channel ``32i + j`` is shipped
   * - flags
     - ``ceil(2n / 32)`` words
     - per shipped channel in ascending order, two bits ``{saturated, pile-up}``
   * - payload
     - ``ceil(14 n W / 32)`` words, none when ``H0[9]`` is set
     - per shipped channel in ascending order, its ``W`` samples in time order, 14 bits each
   * - OF
     - ``n`` words when ``H0[8]`` is set, else none
     - per shipped channel in ascending order, its record (see Optimal filter)
   * - T0
     - ``[31:16]``
     - word count of the whole frame, both trailer words included
   * -
     - ``[15:6]``
     - zero
   * -
     - ``[5:0]``
     - status: ``[0]`` truncated, ``[1]`` partial, ``[2]`` dropped-before, ``[3]`` ECC
       uncorrectable, ``[4]`` self-test alarm, ``[5]`` ECC corrected
   * - T1
     - ``[31:0]``
     - CRC-32

The flag section and the payload are each a continuous bit stream packed MSB-first: the first
bit goes to bit 31 of the first word, and the last word is padded with zeros. With ``n = 0``
both sections are empty. A frame whose event has no OF has ``H0[9:8] = 0`` and no OF section,
and is exactly the frame of a block without the optimal filter. Status bit 4 is the sticky ``SELFTEST`` bit in the cycle in which the
link takes the frame's H0 word. Status bit 5 is set when a latency-buffer word or derandomizer item of the event was
corrected.

CRC-32 is the Ethernet CRC (polynomial 0x04C11DB7, reflected input and output, initial value
0xFFFFFFFF, final XOR 0xFFFFFFFF) over the bytes of H0 to T0, each word sent most significant
byte first. It equals zlib's ``crc32`` of the frame's words written big-endian.

Worked example (``NUM_CHANNELS = 128``): event ID 5, ``t0`` at BCID 100 of orbit 3, ``W = 2``,
``off = 1``, channel 1 with samples 1000 and 1200, channel 7 with samples 16383 (saturated)
and 900:

::

    H0  0xDC122002      H1  0x00000005      H2  0x06400003
    bitmap 0x00000082 0x00000000 0x00000000 0x00000000
    flags  0x20000000
    payload 0x0FA04B0F 0xFFC38400
    T0  0x000C0000      T1  0xEA087530

The link framer takes up to two items per cycle (28 bits of payload) from the prefetch queues
and forms the flag section while the header and bitmap are sent, so with the serializer's ready
on at most 8 of 11 cycles (10.24 Gb/s) the link, not the framer, sets the rate while the queues
hold the items. The prefetcher reads one item a cycle from a lane's memory, so the queues keep
up unless two shipped channels that follow each other in the payload sit in one lane (``c`` and
``c + k * NUM_LANES`` with no shipped channel between them), where the payload can fall to one
item a cycle. When ``link_ready`` is high in 8 fixed cycles of every 11, every item of an event
is stored before its H0 is sent, no other event is written to the derandomizer meanwhile and no
two such channels follow each other, every cycle with ``link_ready`` high from H0 to the last
payload word carries a word, whatever its window and however many channels it ships. In a frame
without a payload (``n = 0`` or ``H0[9]`` set) the same holds from H0 to the last word of the
bitmap or flag section. Ready cycles after the last payload word, before the OF records (which
wait for the optimal filter's latency) and before T0, can carry no word. Builder writes have priority over prefetch reads in
each lane's single-port memory, so under a sustained burst of events the words of a frame can
come with gaps (``link_valid`` low between words).

Run modes
---------

``RUN_MODE`` selects OFF (0), PEDESTAL (1) or RUN (2), and a write of 3 is refused (see APB
behaviour). The mode of a crossing is the register value in its capture cycle. A write that
completes in cycle ``w`` changes the register at the edge before ``w``, so it acts on a capture
in cycle ``w`` and on every later one.

.. list-table::
   :header-rows: 1

   * - Mode
     - Lanes and neighbour OR
     - Buffer, builder, derandomizer, link
     - L1A
   * - OFF
     - idle, zero edge bits for the crossing (see Edge bits)
     - idle once nothing is outstanding
     - rejected
   * - PEDESTAL
     - run, pedestals track; physics slots skip crossings at ``DECIM`` and bypass the filter
     - idle once nothing is outstanding
     - rejected
   * - RUN
     - run
     - run
     - accepted by the rules above

Leaving RUN rejects L1As from the next crossing on. Events already accepted are built and
framed. In a pause the back end stays active only while an event is outstanding, so the lanes
stop writing at the first write decision after the last frame has left (see Latency buffer for
the cycle), and the fill count of every lane starts again after the unwritten crossings. A later
event is covered in a lane only when the lane wrote every crossing from the start of its window
to ``T - 7``. When that span includes an unwritten crossing of a pause, the lane ships nothing,
and the frame is flagged partial if the lane wrote ``T - 7``. A window that reaches into a pause
whose crossings were all written ships as usual. Leaving OFF starts an acquisition in every slot
of every lane that is not gated.

Lanes whose used slots are all masked, and unused slots, are clock-gated. A lane that is gated
for a crossing forms no hit bit, pedestal update or buffer write for it. Only the look-ahead of
the crossing before takes a sample from the lane (see Hit finder).

Pedestal runs
-------------

A pedestal run tracks pedestals and noise without beam, in PEDESTAL mode with no L1A. Its
physics slots are processed in one crossing of every ``2^DECIM`` and bypass the pole-zero
filter, so the lanes do a fraction of their RUN work. Pedestal runs are specified with
``PEDESTAL.DECIM = 3`` and ``PEDESTAL.K`` from 4 to 8, and the power and accuracy targets of a
pedestal run apply to that configuration. We chose the value from the PEDESTAL-mode power by
unit before decimation: the lanes, channel banks, input capture and neighbour OR, whose work
scales with the slots processed, drew about 80% of it, so their share has to fall by well over
half, and at ``DECIM = 3`` the physics slots are processed in one crossing of eight. A larger
value would lengthen the pedestal's lag, which is ``2^(K + DECIM)`` crossings, with no target
that needs it.

Skipped crossings
~~~~~~~~~~~~~~~~~

A crossing ``t`` is *skipped* when its run mode is PEDESTAL and ``BCID(t) mod 2^m`` is not zero,
where ``m`` is the ``PEDESTAL.DECIM`` in place in its capture cycle, which is the value active
for crossing ``t - 1`` (for crossing ``B`` of a commit the old value, as for every value formed
in the capture cycle, see Staging and commit). Every other crossing is *processed*. In RUN and
OFF no crossing is skipped, and ``DECIM`` only gates updates (item 6 of Gating).

In a skipped crossing every physics slot is handled as an unused slot:

- it is not presented (see Capture), so its pile-up state does not advance;
- it has no ``over``, ``hit``, ``peak``, ``H`` or ``S`` bit, and in every window over crossings
  (the look-ahead of the hit finder, ``keep`` and ``gate``) the crossing counts as one in which
  these bits are 0;
- it makes no pedestal or noise update, and the crossing counts in no step of Acquisition;
- its hit counter does not count;
- the edge outputs carry zeros for the crossing, and its edge inputs are not taken;
- no lane writes the crossing to the latency buffer, so the fill counts restart after it.

Shadow slots are never skipped and never bypass the filter, so the self-test is processed and
judged the same way in PEDESTAL and in RUN. Gating item 6 still applies to their updates.

Because the look-ahead of a processed crossing is a skipped one whenever ``DECIM`` is 1 or more
(except where a BCR, RESYNC or mode change makes two processed crossings follow each other), the
physics slots of a decimated pedestal run form no hit bits. Their hit counters do not count, no
physics ``S`` bit is set from this chip's hits, and the edge outputs carry zeros. The updates of
a decimated run are therefore frozen only on what its processed crossings see: the slot's own
``over`` bits, the ``S`` bits from edge inputs of processed crossings, saturation, mask and the
calibration gate windows. A pulse that falls between processed crossings is not seen at all.
A decimated run is meant for running without beam. With ``DECIM = 0`` nothing is skipped, and a
pedestal run differs from RUN only by the filter bypass and the idle back end.

``CH_NOISE`` reads the noise of the raw samples in a pedestal run, because the filter is
bypassed, and the noise of the filter output in RUN, which is larger by the filter's noise gain
(see Pole-zero filter).

Return to RUN
~~~~~~~~~~~~~

A physics slot *returns* at crossing ``t_r`` when the run mode of ``t_r`` is RUN, the slot is
presented in ``t_r`` and the slot's previous presented crossing had run mode PEDESTAL. At its
return:

- the filter is primed with the sample of ``t_r``, whatever its mask and saturation;
- the accumulator ``A`` and its remainder ``R`` are kept;
- the update of ``t_r`` sets ``N := NOISE_DEFAULT`` and ``RN := 8``, whether it is applied or
  skipped by the rules of Gating, and ``A`` and ``R`` follow those rules as usual;
- the next 64 applied updates of the slot update ``N`` and ``RN`` with ``k = 4``, while ``A``
  and ``R`` take ``PEDESTAL.K`` as usual. This *noise restart* neither suppresses ``H`` nor
  counts as acquiring. Its updates follow Gating, so with ``DECIM`` left nonzero in RUN it
  lasts about ``64 * 2^DECIM`` crossings.

A change between PEDESTAL and RUN starts no acquisition, and a change from RUN to PEDESTAL
restarts nothing. When the update of ``t_r`` belongs to an acquisition (one is in progress for
it, from the acquisition's start, through any wait for its load, to its 64th fast update), it
follows Acquisition, whose load sets the noise anyway, and the noise restart does not take
place. A later acquisition start ends a noise restart in progress,
and a later return starts it again from its first update. A slot of a gated lane does not
return, so a lane that is gated at the crossing that would be a return
loses the return. The slot is still presented in those crossings (its pile-up state advances,
see Capture), so the crossing that ungates the lane is no return either. A return whose sample a realignment drops (slots 0 to ``p - 1`` of crossing
``n`` and slots ``p + 2`` to 10 of crossing ``n - 1``, see Phase lock) is taken by the slot's
next presented crossing, as an acquisition prime is, when that crossing is in RUN. When it is
not, the return is dropped. When the update of ``t_r`` is one that a realignment does not make
(see Updates around a realignment), the noise restart is taken by the slot's next update that is
made, whatever its sample, as the update of ``t_r`` itself would be.

In a PEDESTAL crossing the sample that would prime the filter for an acquisition leaves the
filter as it is (see Bypass), but it still counts as the acquisition's prime ``t_p``, so the
update of that crossing loads (step 2 of Acquisition).

During the pedestal run ``A`` tracks the raw baseline ``P``. After the return the filtered
baseline is ``G * P`` with the quantized DC gain ``G = g * (1 - a) / (1 - b)`` (``a``, ``b`` and
``g`` as fractions, see Pole-zero filter), and the rounding of the recursion adds at most
``(1 + g) * 2^-9 / (1 - b)`` counts. ``D`` therefore steps at the return by at most

::

    |G - 1| * P + (1 + g) * 2^-9 / (1 - b)    counts

and the pedestal follows the step at the rate of ``PEDESTAL.K``. With ``g`` rounded to the
nearest U6.10 value of ``(1 - b) / (1 - a)``, ``|G - 1|`` is at most ``2^-11 / g``. For the three
coefficient sets of Pole-zero filter ``G`` is exactly one and the step is under 0.04 counts.

Trigger primitives
------------------

Every crossing in RUN can send one trigger-primitive frame with the energy of each trigger tower
on ``tp_data``. The frame goes to a dedicated serializer that takes a word on 8 fixed cycles of
every 11 and has no flow control, so every word is sent in a fixed cycle.

Tower sums
~~~~~~~~~~

Tower ``j`` (0 to ``NUM_TOWERS - 1``) is the physics channels ``4j`` to ``4j + 3`` that the
build has, at every build. Shadow and unused slots belong to no tower.

The contribution of physics channel ``c`` (slot ``q = c``) in crossing ``t`` uses
``d(q, t) = D(t) >>> 10``, the pedestal-subtracted value of the hit finder in whole counts
(floor). The channel is *qualified* for ``t`` when all of these hold:

- the slot is unmasked for ``t`` (a slot that a realignment drops or never processes counts as
  masked, see Phase lock);
- ``CH_CTRL.TP_ENABLE`` of the channel, as active for ``t``, is 1;
- the slot is not acquiring for ``t`` (see Acquisition). A noise restart after a pedestal run
  does not count as acquiring.

Then

::

    v(c, t)    = d(q, t)     when qualified and d(q, t) >= TP_THRESHOLD, else 0
    mark(c, t) = sat(q, t)   when qualified, else 0
    E(j, t)    = sum of v(c, t) over the channels of tower j        (at most 65532)
    M(j, t)    = OR of mark(c, t) over the channels of tower j

``TP_THRESHOLD`` is unsigned, so no contribution is negative. A saturated sample marks its tower
whatever its value and the threshold.

Tower code
~~~~~~~~~~

The 7-bit code of tower ``j`` is a floating code, a 4-bit exponent ``e`` over a 3-bit mantissa
``m`` (code ``= 8e + m``), of ``V = E(j, t) >> TP_CTRL.SHIFT``, truncated:

- ``M(j, t)`` set: code 127;
- ``V < 8``: ``e = 0``, ``m = V``;
- otherwise, with ``n = floor(log2(V))`` (3 to 15): ``e = n - 2``, ``m = (V >> (n - 3)) mod 8``.

Exponents 1 to 13 are used by sums, so codes 112 to 126 never occur. The value a code stands
for is ``m`` for ``e = 0`` and ``(8 + m) << (e - 1)`` otherwise, shifted left by ``SHIFT``.

Frame format
~~~~~~~~~~~~

A frame is one header word followed by ``TP_WORDS`` tower words.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - ``[31:24]``
     - marker 0xB5
   * - ``[23:12]``
     - BCID of crossing ``t``
   * - ``[11]``
     - SATURATED: some tower of the frame is marked
   * - ``[10]``
     - LOST: a realignment dropped or never processed slots of crossing ``t``
   * - ``[9:8]``
     - 0
   * - ``[7:0]``
     - CRC-8

The tower codes, tower 0 first, are concatenated into a string of ``7 * NUM_TOWERS`` bits,
most significant bit of each code first, and zeros are appended up to ``32 * TP_WORDS`` bits.
Tower word ``w`` (1 to ``TP_WORDS``) carries bits ``32(w - 1)`` to ``32w - 1`` of the string,
the first of them at ``[31]``. Tower 0 is therefore at ``[31:25]`` of word 1.

The CRC-8 has the polynomial ``x^8 + x^2 + x + 1`` (0x07), starts from 0xFF and takes header
bits ``[31:8]`` and then every tower word, most significant bit first, with no reflection and no
final inversion. Taken bytewise, that is the CRC-8 with polynomial 0x07 and initial value 0xFF of
the bytes ``[31:24]``, ``[23:16]``, ``[15:8]`` of the header followed by each tower word's bytes
from ``[31:24]`` down.

Timing
~~~~~~

Crossing ``t`` is *TP-active* when its run mode is RUN and ``TP_CTRL.ENABLE`` is 1 in its
capture cycle. As for every value formed in the capture cycle, that is the value active for
crossing ``t - 1``, so after a commit that changes ``ENABLE`` for crossing ``B``, ``B`` itself
still takes the old value and ``B + 1`` the new one.

The frame of a TP-active crossing ``t`` goes out in ``P(t + 3)`` (``D_TP = 3``): word ``i``
(0 for the header, 1 to ``TP_WORDS`` for the tower words) in the cycle at phase ``i``, with
``tp_valid`` high and ``tp_first`` high on the header only. In every other cycle ``tp_valid``,
``tp_first`` and ``tp_data`` are zero. A period whose crossing ``t - 3`` is not TP-active sends
nothing, so no frame is sent for a crossing in OFF or PEDESTAL, and a change of run mode or of
``ENABLE`` never cuts a frame. ``TP_THRESHOLD``, ``CH_CTRL.TP_ENABLE`` and ``TP_CTRL.SHIFT`` as
active for crossing ``t`` are used for the whole frame of ``t``, so a commit never mixes two
configurations in one frame. The frames of ``t - 3``, ``t - 2`` and ``t - 1`` are sent as
formed when crossing ``t`` is the first one that is not TP-active.

While a slot is acquiring its channel contributes nothing, so after leaving OFF the frames
carry zero towers until the acquisition ends. A slot of a gated lane is masked and contributes
nothing.

Realignment
~~~~~~~~~~~

A realigning strobe at phase ``p`` of ``P(n)`` (see Phase lock) affects three frames:

- the frame of ``n - 3``, sent in ``P(n)``, goes out only up to the word at phase ``p``,
  because the strobe cycle is the last cycle of ``P(n)``. Its later words are never sent, so it
  is whole only when ``p >= TP_WORDS``;
- the frame of ``n - 1``, sent in ``P(n + 2)``, has only the contributions of slots 0 to
  ``p + 1``. Its LOST bit is set when ``p <= 8``;
- the frame of ``n``, sent in ``P(n + 3)``, has no contribution (every code is 0) and its LOST
  bit is set.

Every other frame, that of ``n - 2`` in ``P(n + 1)`` included, is sent in full, and each frame
starts with ``tp_first`` on its header. A reset abandons the frame in progress, and no frame is
sent until crossings of a new lock have become TP-active.

Optimal filter
--------------

With ``OF_CTRL.ENABLE`` set for an event, the frame carries an energy and a time for every
shipped channel, computed from the channel's window samples with a set of optimal-filter
coefficients, so that the back end reads energies without fitting pulses. With
``OF_CTRL.RECORDS_ONLY`` as well, the frame carries these records in place of the samples.

Event setting
~~~~~~~~~~~~~

``OF_CTRL`` is staged. Its ``ENABLE`` and ``RECORDS_ONLY`` bits, as active for ``T``, are copied
into the accept-queue entry of an event accepted at crossing ``T``, with ``W`` and ``off``, so
every event is built and framed with one setting whatever commits follow. An event *has OF*
when its ``ENABLE`` is 1, and it is *records-only* when both bits are 1. ``RECORDS_ONLY`` without
``ENABLE`` has no effect. An event without OF is framed exactly as described under Frame format,
bit for bit.

Records
~~~~~~~

For a shipped channel ``c`` of an event with OF, let ``x_0`` to ``x_(W-1)`` be its ``W`` window
samples in time order, as shipped in the payload (``x_0`` is crossing ``t0 - off``; an
uncorrectable derandomizer item is used as read). Let ``s = OF_SET(c)`` and let ``a_i`` and
``b_i`` be coefficients ``i`` of set ``s``, 16-bit two's complement with 12 fraction bits (S3.12,
so the raw value ``0x1000`` is 1.0). With the raw coefficient values:

::

    S_A = sum over i = 0 .. W-1 of a_i * x_i        (exact, signed)
    S_F = sum over i = 0 .. W-1 of b_i * x_i        (exact, signed)

``S_A / 4096`` is the amplitude ``A`` in counts and ``S_F / 4096`` is ``F``. Coefficients ``W``
to 7 of the set are not used.

The record of the channel is one 32-bit word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - ``[31:14]``
     - energy ``E``
     - ``floor((S_A + 512) / 1024)`` clamped to -131072 .. 131071: ``A`` in quarter counts,
       18-bit two's complement, rounded half up, saturated to the field
   * - ``[13:2]``
     - time ``tau``
     - 12-bit two's complement in 1/256 crossing; 0 when the time is invalid
   * - ``[1]``
     - time-invalid
     - 1 when the time is invalid
   * - ``[0]``
     - saturated
     - the channel's saturated flag of the flag section (a ``sat`` in the window)

The time is *valid* when the channel is not saturated, ``E >= OF_TIME_MIN`` and ``E >= 1``, so
that ``S_A >= 512``. Then, with ``q = floor((512 * |S_F| + S_A) / (2 * S_A))``:

::

    tau = clamp( q, 0, 2047)      when S_F >= 0
    tau = clamp(-q, -2048, 0)     when S_F < 0

which is ``256 * S_F / S_A`` rounded half away from zero and clamped to the field: ``tau`` is
``F / A`` in crossings, a positive ``tau`` for a pulse later than the one the coefficients were
made for when ``b`` follows the sign convention below. ``tau`` comes from a restoring divider
and ``E`` from the full sums, so neither depends on the clamp of the other.

Coefficients
~~~~~~~~~~~~

The hardware computes with whatever coefficients are written. A set is *baseline-free* when
``sum a_i = sum b_i = 0`` over ``i = 0 .. W-1``: then ``A`` and ``F`` do not depend on the
baseline of the channel and no pedestal enters the records. Such a set is made by optimal
filtering with the pedestal as a fitted parameter: for a pulse ``g(t)`` sampled at the window
crossings, with the noise autocorrelation ``R``, the weights minimize the variance ``a^T R a``
subject to ``sum a_i g_i = 1``, ``sum a_i g'_i = 0`` and ``sum a_i = 0``, and ``b`` minimizes
``b^T R b`` subject to ``sum b_i g_i = 0``, ``sum b_i g'_i = -1`` and ``sum b_i = 0``, with
``g'`` in counts per crossing, so that a pulse of amplitude ``A`` shifted later by ``d``
crossings gives ``F / A = d`` to first order. The sums of the written raw values must be 0
exactly for the records to be free of the baseline.

A baseline-free set needs ``W >= 3`` to give both an energy and a time. With ``W = 1`` the
constraint leaves ``a_0 = b_0 = 0``, so every record has ``E = 0`` and an invalid time. With
``W = 2`` both ``A`` and ``F`` are multiples of ``x_1 - x_0``, so every valid ``tau`` has the
same value ``256 * b_1 / a_1``. The records are still formed by the rules above at every ``W``.

There are four sets (``OF_COEF``) of eight ``a`` and eight ``b`` coefficients, and each physics
channel selects one by its 2-bit ``OF_SET`` field. ``OF_COEF``, ``OF_SET`` and ``OF_TIME_MIN``
are *direct* OF registers: a write takes effect at the edge that ends its access, with no
commit, and they are triplicated and scrubbed like the active copies of staged registers.

Busy and refused writes
~~~~~~~~~~~~~~~~~~~~~~~

``STATUS[9]`` (OF busy) is 1 in cycle ``c`` when the *busy copy* of ``ENABLE`` is 1 in cycle
``c``, or an event with OF is outstanding in cycle ``c``. The busy copy is the ``ENABLE`` that
the decision cycles use: a commit loads it at the edge that ends phase 0 of ``P(B)``, so that
the decision cycle of ``B`` (phase 1) already uses the new value, and before lock at the edge
that ends the cycle of an unlocked commit (see Staging and commit). An event with OF counts
from the edge that ends its decision cycle to the edge that ends the cycle in which the link
takes its last word, as for ``OUTSTANDING``. So with a commit of ``ENABLE = 1`` bit 9 is 1 from
phase 1 of ``P(B)`` on, and with a commit of ``ENABLE = 0`` it falls at the edge that ends phase
0 of ``P(B)``, or later when an event with OF is still outstanding then.

A write to a direct OF register whose access ends in cycle ``c`` is refused when ``STATUS[9]``
is 1 in cycle ``c - 1``: it raises ``apb_pslverr`` and changes nothing. Reads are never refused.
So no event is computed with a mix of settings: the coefficients, indices and ``OF_TIME_MIN``
stay still from before the first accept with OF to after the last frame with OF. To change them,
commit ``ENABLE = 0``, wait until ``STATUS[9]`` reads 0, write, and commit ``ENABLE = 1``.

Frame sections
~~~~~~~~~~~~~~

The frame of an event with OF has ``H0[8]`` set and, when it is records-only, ``H0[9]`` set
(see Frame format). After the payload comes the *OF section*, one record word per shipped
channel in ascending channel order, so ``n`` words. A records-only frame has no payload, and its
OF section follows the flag section. The word count in ``T0`` and the CRC-32 cover every word.
The OF section starts on a word boundary after the padded payload, like every other section,
and its records need no padding. With ``n = 0`` the frame has neither payload nor OF section,
and ``H0[8]`` (and ``H0[9]``) still show the setting.

Worked example, continuing the example of Frame format with OF on, set 0 holding
``a_0 = -1.0`` (0xF000), ``a_1 = 1.0`` (0x1000), ``b_0 = -0.5`` (0xF800), ``b_1 = 0.5``
(0x0800), and ``OF_TIME_MIN`` at its reset value 400: channel 1 gives ``S_A = 819200``, ``E =
800`` (200 counts), ``S_F = 409600`` and ``tau = 128`` (0.5 crossing); channel 7 gives ``S_A =
-63418368``, ``E = -61932``, and a time that is invalid, since it is saturated.

::

    H0  0xDC122102      H1  0x00000005      H2  0x06400003
    bitmap 0x00000082 0x00000000 0x00000000 0x00000000
    flags  0x20000000
    payload 0x0FA04B0F 0xFFC38400
    OF     0x00C80200 0xC3850003
    T0  0x000E0000      T1  0x22056AEE

The same event records-only:

::

    H0  0xDC122302      H1  0x00000005      H2  0x06400003
    bitmap 0x00000082 0x00000000 0x00000000 0x00000000
    flags  0x20000000
    OF     0x00C80200 0xC3850003
    T0  0x000C0000      T1  0xC09EDF9B

Rate
~~~~

The records are formed from the items as the link framer takes them, up to two a cycle, and
wait in a record buffer of ``NUM_CHANNELS`` entries, so the payload never waits for a record
and the link still sets the rate of a frame with OF. The OF section of a frame can start only
when its first record is formed, so its words can come with gaps. A records-only frame reads
the items of its shipped channels from the derandomizer as fast as the framer takes them, with
no link word for them. The derandomizer, truncation included, works the same with and without
OF: the items of a records-only event are stored, counted as occupied and read as for any
event, and their ECC results set status bits 3 and 5 of the frame and count as for shipped
items, although the frame carries only their records.

Meetings with an event with OF
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- A refused write: see Busy and refused writes. It counts in no counter.
- A commit of ``OF_CTRL`` while events are outstanding: each event keeps the bits copied at its
  accept, so events accepted before ``B`` and from ``B`` on are framed with the old and the new
  setting respectively, in accept order.
- A ``RUN_MODE`` change: events already accepted are built and framed with OF as they were
  accepted. Leaving RUN does not clear ``OF_CTRL``.
- Truncation: records are formed for the shipped channels only, so the OF section has one
  record per channel of the bitmap.
- Realignment in the period of an accepted crossing: the event has records for exactly the
  channels that it ships (see Accepting an L1A and Phase lock); a lane that is not covered ships
  no channel and has no record.
- A lane gated, masked or unmasked across accepts: every record uses its own channel's samples
  and set index, so a record does not depend on the events before it.
- A scrub of a coefficient, index or ``OF_TIME_MIN``: the voted value is used, the rewrite
  counts in ``TMR_CORRECTED``, and a single upset in one copy changes no record.
- Reset: a frame in progress is abandoned as any frame. ``OF_CTRL``, ``OF_TIME_MIN``,
  ``OF_COEF`` and ``OF_SET`` take their reset values, and ``STATUS[9]`` is 0 after reset.

Configuration
-------------

Staging and commit
~~~~~~~~~~~~~~~~~~

Registers marked *staged* are written into a staged copy. A write of 1 to ``COMMIT[0]``
requests a commit. Let the write complete (``apb_pready`` high) in cycle ``w``, and let ``F`` be
the first crossing whose period starts at cycle ``w + 2`` or later. The commit takes effect for
crossing ``B``, the first crossing from ``F`` on with BCID 0. When none of the crossings ``F`` to
``F + 2 * ORBIT_LEN - 1`` has BCID 0, ``B`` is crossing ``F + 2 * ORBIT_LEN``, whatever its BCID.
``ORBIT_LEN`` is the active value, which cannot change while the commit is pending. Every staged
register written since the previous commit is copied to its active,
triplicated copy so that crossing ``B`` and every later crossing are processed entirely with
the new values and every earlier crossing entirely with the old ones, whichever pipeline stage
uses the value. The last copy is made for the pedestal update of crossing ``B`` in ``P(B+7)``.

Without BCR or RESYNC commands the BCID reaches 0 within ``ORBIT_LEN`` crossings of ``F``, and
with ``ORBIT_LEN`` of 1 or more a single BCR or RESYNC between ``F`` and ``B`` delays it by at
most ``ORBIT_LEN`` crossings more, so in such operation ``B`` always has BCID 0. The limit of
``2 * ORBIT_LEN`` crossings applies only when BCR or RESYNC commands keep the BCID from reaching 0.
This happens with a non-zero ``BCID_PRESET`` and such a command at least every ``ORBIT_LEN -
BCID_PRESET`` crossings, for example when ``ORBIT_LEN`` is set longer than the real orbit plus
``BCID_PRESET``. The limit keeps the commit, and any commit that corrects ``ORBIT_LEN``, from
waiting for good.

``ORBIT_LEN`` and ``BCID_PRESET`` shape the BCID of crossing ``B + 1`` and later, since the
BCID of ``B`` itself is formed at its capture cycle with the old values. For the same reason a
CAL command at crossing ``B`` uses the old ``CAL`` settings.

Until the commit completes (the end of ``P(B+7)``), a write to a staged register or to
``COMMIT`` waits with ``apb_pready`` low. Reads never wait for a commit. ``COMMIT[0]`` and
``STATUS[1]`` are 1 from cycle ``w`` until the commit completes.

While unlocked (before the first strobe after reset) there are no crossings, so a commit copies
all written staged registers at once. A commit is of this kind when no strobe came before
cycle ``w``. It copies at the edge that ends cycle ``w`` and completes there. After a first
strobe in cycle ``w - 1`` or earlier the commit waits for ``B`` as above, and crossing 0, whose
period starts before ``w + 2``, is never its ``B``.

When the first strobe comes in cycle ``w`` itself, the copy is made at the edge that ends the
capture cycle of crossing 0. Crossing 0 and every later crossing are processed entirely with the
new values: in the lanes, the hit finder, neighbour keep and the pedestal update, for the edge
selects and the self-test schedule, and for the decision on an L1A of crossing 0. The values
held before the copy count as those active for the crossing before crossing 0. As at ``B``, the
values that the capture cycle itself forms use them. A BCR or RESYNC at crossing 0 sets the old
``BCID_PRESET``, and a BCR is checked against it for ``BCR_MISALIGNED``. A CAL at crossing 0
takes the old ``CAL.DELAY``, and the old ``CAL.GATE`` when that delay is 0 (see Counters).

Meeting requests
~~~~~~~~~~~~~~~~

- APB write and commit on one register: the write waits until the commit completes, so it goes
  into the next commit.
- Commit copy, ``RUN_MODE`` write or direct OF write and a scrub of the same triplicated
  register in the same cycle: the load wins, all three copies take the new value, and ``TMR_CORRECTED`` does not
  count. APB writes of staged registers go to the staged copy, which is not triplicated, so
  they never meet a scrub.
- Builder write and prefetch read on one derandomizer memory: the builder write goes first, and
  the prefetch read waits.
- Fast commands in one crossing: they act in the order given under Counters, so an L1A with
  RESYNC or ECR takes event ID 0, and an L1A with RESYNC has no spacing check against earlier
  accepts.
- Commit and realignment: the commit follows the BCIDs as they come, and realignment does not
  move ``B``. The edge selects are the one exception to the values active from ``B`` (see Edge
  bits).
- ``COMMIT`` write that ends in the cycle of the first strobe after reset: see Staging and
  commit.
- An APB write or ``COUNTER_CLEAR`` and a hardware update of the same counter, sticky bit or
  hit counter: see Register map.
- Link backpressure on a frame's last word: the event stays outstanding, for the limit of 16,
  for ``OUTSTANDING`` and for the back end's activity, until the cycle in which the link takes
  that word.

Triplication and scrubbing
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every active copy of a staged register, per-channel tables included, ``RUN_MODE`` and the direct
OF registers are held three times and read through bitwise majority voters. A scrubber visits every triplicated group
at least once every 256 cycles and rewrites a group whose copies disagree with the voted value.
Each rewrite counts in ``TMR_CORRECTED`` and sets the sticky ``TMR_CORRECTED`` bit.

APB behaviour
~~~~~~~~~~~~~

APB4 with 32-bit data. Byte lanes with ``apb_pstrb`` low keep their old value. A write to
``COUNTER_CLEAR`` or ``CH_HIT_COUNT`` clears whatever its strobes. A write to ``RUN_MODE`` or
``COMMIT`` with ``apb_pstrb[0]`` low changes nothing and raises no error, whatever its data.

Let cycle ``c`` be the last cycle of an access phase, the cycle with ``apb_pready`` high. A read
of a global register (below 0x1000) returns the value that the register holds in cycle
``c - 1``, and a read of a per-channel or lane-resident register the value in cycle ``c - 2``.

``apb_pslverr`` is raised, with no effect, on:

- an address that maps no register (including the per-channel registers of channels that the
  build does not have, and ``CH_NEIGHBORS_1`` when ``NUM_NEIGHBORS = 4``);
- a write to a read-only register;
- a write of 3 to ``RUN_MODE`` with ``apb_pstrb[0]`` high;
- a write to a direct OF register (``OF_TIME_MIN``, ``OF_COEF``, ``OF_SET_k``) while the optimal
  filter is busy (see Optimal filter, Busy and refused writes).

A read of a write-only register returns zero without error, and bits that no field defines
read as zero.

Wait states (cycles with ``apb_pready`` low in the access phase), at most:

.. list-table::
   :header-rows: 1

   * - Class
     - Registers
     - Wait states
   * - global
     - 0x0000 to 0x0FFF
     - 2
   * - channel
     - 0x1000 to 0x3FFF
     - 6
   * - staged write while a commit is pending
     - any staged register and ``COMMIT``
     - until the commit completes, bounded as below

Once locked, a staged write that waits for a commit has at most ``11 * (2 * ORBIT_LEN + 10) + 8``
wait states, whatever fast commands arrive, because ``B`` is at most ``2 * ORBIT_LEN`` crossings
after ``F``. When no BCR or RESYNC falls between cycle ``w`` of the ``COMMIT`` write and crossing
``B``, ``B`` comes sooner and the bound is ``11 * (ORBIT_LEN + 9) + 8``. ``ORBIT_LEN`` here is
the value active for the crossings before ``B``.

Register map
~~~~~~~~~~~~

Access: RO read-only, RW read-write, W1C write 1 to clear, WO write-only. In the stage column
*imm* takes effect when written, *staged* applies from crossing ``B`` of the next commit
(see Staging and commit), and *direct* takes effect when written unless refused (see Optimal
filter, Busy and refused writes).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Stage
     - Fields (reset value)
   * - 0x0000
     - ``ID``
     - RO
     -
     - ``[31:0]`` 0x444B5A01
   * - 0x0004
     - ``BUILD``
     - RO
     -
     - ``[7:0]`` NUM_CHANNELS, ``[11:8]`` NUM_NEIGHBORS, ``[15:12]`` NUM_LANES, ``[25:16]``
       LATENCY_DEPTH
   * - 0x0008
     - ``RUN_MODE``
     - RW
     - imm
     - ``[1:0]`` mode (0)
   * - 0x000C
     - ``COMMIT``
     - RW
     - imm
     - ``[0]`` write 1 to request; reads 1 while pending (0)
   * - 0x0010
     - ``STATUS``
     - RO
     -
     - ``[0]`` locked, ``[1]`` commit pending, ``[2]`` back end active, ``[3]`` alarm,
       ``[8:4]`` outstanding events, ``[9]`` OF busy (see Optimal filter) (all 0)
   * - 0x0014
     - ``STICKY``
     - W1C
     -
     - ``[0]`` STROBE_PHASE, ``[1]`` REALIGN, ``[2]`` LB_UNCORRECTABLE, ``[3]``
       DR_UNCORRECTABLE, ``[4]`` SELFTEST, ``[5]`` TMR_CORRECTED, ``[6]`` BCR_MISALIGNED,
       ``[7]`` TRUNCATED, ``[8]`` L1A_REJECTED (all 0). ``alarm`` is the OR of bits 2 to 4.
   * - 0x0018
     - ``COUNTER_CLEAR``
     - WO
     - imm
     - any write clears every counter at 0x0100 to 0x0130, ``DR_HIGH_WATER``, ``ST_COUNT`` and
       ``ST_MISMATCH_0`` to ``ST_MISMATCH_3``
   * - 0x0040
     - ``ORBIT_LEN``
     - RW
     - staged
     - ``[11:0]`` orbit length in crossings (3564)
   * - 0x0044
     - ``BCID_PRESET``
     - RW
     - staged
     - ``[11:0]`` BCID after BCR or RESYNC (0)
   * - 0x0048
     - ``LATENCY``
     - RW
     - staged
     - ``[9:0]`` L1A latency in crossings, used clamped to 16 to LATENCY_DEPTH (LATENCY_DEPTH)
   * - 0x004C
     - ``WINDOW``
     - RW
     - staged
     - ``[2:0]`` W_MINUS_1 (4), ``[6:4]`` OFFSET (2), ``[8]`` KEEP_ALL (0)
   * - 0x0050
     - ``TRIGGER``
     - RW
     - staged
     - ``[7:0]`` MIN_SPACING in crossings (1)
   * - 0x0054
     - ``CAL``
     - RW
     - staged
     - ``[7:0]`` DELAY (0), ``[11:8]`` GATE, window length in crossings (4)
   * - 0x0058
     - ``SAT_LEVEL``
     - RW
     - staged
     - ``[13:0]`` (16383)
   * - 0x005C
     - ``PILEUP``
     - RW
     - staged
     - ``[13:0]`` STEP (1000), ``[19:16]`` WINDOW (0)
   * - 0x0060
     - ``HIT_OPTIONS``
     - RW
     - staged
     - ``[0]`` PEAK_ONLY (0), ``[5:4]`` MIN_TOT (0)
   * - 0x0064
     - ``PEDESTAL``
     - RW
     - staged
     - ``[3:0]`` K (8), ``[6:4]`` DECIM (0); see Gating and Pedestal runs
   * - 0x0068
     - ``NOISE_DEFAULT``
     - RW
     - staged
     - ``[15:0]`` noise estimate loaded at acquisition (1024)
   * - 0x006C
     - ``SHADOW_BASELINE``
     - RW
     - staged
     - ``[13:0]`` shadow sample outside a replay (400)
   * - 0x0070, 0x0074
     - ``EDGE_LEFT_0``, ``EDGE_LEFT_1``
     - RW
     - staged
     - entries 0 to 3 and 4 to 7, one byte each (entry ``i`` at ``[8(i mod 4)+7 : 8(i mod
       4)]``): ``[7]`` enable, ``[6:0]`` physics channel (0)
   * - 0x0078, 0x007C
     - ``EDGE_RIGHT_0``, ``EDGE_RIGHT_1``
     - RW
     - staged
     - as ``EDGE_LEFT`` (0)
   * - 0x00C0
     - ``TP_CTRL``
     - RW
     - staged
     - ``[0]`` ENABLE (0), ``[6:4]`` SHIFT (0); see Trigger primitives
   * - 0x00C4
     - ``TP_THRESHOLD``
     - RW
     - staged
     - ``[11:0]`` contribution threshold in counts (4)
   * - 0x00C8
     - ``OF_CTRL``
     - RW
     - staged
     - ``[0]`` ENABLE (0), ``[1]`` RECORDS_ONLY (0); see Optimal filter
   * - 0x00CC
     - ``OF_TIME_MIN``
     - RW
     - direct
     - ``[16:0]`` smallest energy ``E`` with a valid time, in quarter counts (400)
   * - 0x0500 to 0x05FC
     - ``OF_COEF``
     - RW
     - direct
     - set ``s``: ``a_i`` at ``0x0500 + 0x40 s + 4 i``, ``b_i`` at ``0x0520 + 0x40 s + 4 i``,
       ``[15:0]`` S3.12 (0)
   * - 0x0600 to 0x061C
     - ``OF_SET_0`` to ``OF_SET_7``
     - RW
     - direct
     - ``OF_SET_k`` bits ``[2j+1:2j]``: set index of physics channel ``16k + j`` (0); only
       ``ceil(NUM_CHANNELS / 16)`` words exist, and the bits of channels the build does not have
       read 0 and ignore writes
   * - 0x0100
     - ``ACCEPTED``
     - RO
     -
     - ``[31:0]`` accepted L1As (0)
   * - 0x0104
     - ``REJECTED_MODE``
     - RO
     -
     - ``[31:0]`` L1As rejected outside RUN (0)
   * - 0x0108
     - ``REJECTED_FULL``
     - RO
     -
     - ``[31:0]`` L1As rejected with 16 outstanding (0)
   * - 0x010C
     - ``REJECTED_SPACING``
     - RO
     -
     - ``[31:0]`` L1As rejected for spacing (0)
   * - 0x0110
     - ``TRUNCATED_EVENTS``
     - RO
     -
     - ``[31:0]`` events with a truncated lane (0)
   * - 0x0114
     - ``LB_CORRECTED``
     - RO
     -
     - ``[31:0]`` corrected latency-buffer words (0)
   * - 0x0118
     - ``LB_UNCORRECTABLE``
     - RO
     -
     - ``[31:0]`` uncorrectable latency-buffer words (0)
   * - 0x011C
     - ``DR_CORRECTED``
     - RO
     -
     - ``[31:0]`` corrected derandomizer items (0)
   * - 0x0120
     - ``DR_UNCORRECTABLE``
     - RO
     -
     - ``[31:0]`` uncorrectable derandomizer items (0)
   * - 0x0124
     - ``TMR_CORRECTED``
     - RO
     -
     - ``[31:0]`` scrub rewrites (0)
   * - 0x0128
     - ``STROBE_PHASE_ERRORS``
     - RO
     -
     - ``[31:0]`` ignored strobes (0)
   * - 0x012C
     - ``PHASE_REALIGNS``
     - RO
     -
     - ``[31:0]`` realignments (0)
   * - 0x0130
     - ``BCR_MISALIGNED``
     - RO
     -
     - ``[31:0]`` BCRs away from the expected BCID (0)
   * - 0x0134
     - ``DR_HIGH_WATER``
     - RO
     -
     - ``[8:0]`` largest lane occupancy in items (0)
   * - 0x0138
     - ``BCID``
     - RO
     -
     - ``[11:0]`` BCID of the crossing in progress (0)
   * - 0x013C
     - ``ORBIT``
     - RO
     -
     - ``[19:0]`` orbit of the crossing in progress (0)
   * - 0x0140
     - ``EVENT_COUNT``
     - RO
     -
     - ``[23:0]`` event counter (0)
   * - 0x0144
     - ``OUTSTANDING``
     - RO
     -
     - ``[4:0]`` outstanding events (0)

Counters at 0x0100 to 0x0130 are 32 bits, saturate at 0xFFFFFFFF and are cleared by
``COUNTER_CLEAR``.

``BCID``, ``ORBIT``, ``EVENT_COUNT`` and ``STATUS[2]`` change at the rising edge that ends a
capture cycle. ``STATUS[0]`` rises at the edge that ends the first capture cycle after reset and
stays high until the next reset, since a realignment keeps the lock. ``OUTSTANDING`` and ``STATUS[8:4]`` go up at the edge that ends the decision
cycle of an accept and down at the edge that ends the cycle in which the link takes a frame's
last word, and both in one cycle leave them unchanged.

A write to ``COUNTER_CLEAR`` or ``STICKY`` takes effect at the rising edge that ends its access
phase. When a counted event changes a counter at that same edge (the self-test verdict
included), the clear wins and the counter reads 0 afterwards. When an event sets a sticky bit
at the edge of a ``STICKY`` write that clears the bit, the bit stays set.

An event sets its sticky bit at the edge at which it changes its counter (table below), even
when the counter is saturated or cleared at that edge. ``L1A_REJECTED`` goes with the three
rejection counters, ``TRUNCATED`` with ``TRUNCATED_EVENTS`` and ``SELFTEST`` with a mismatch in
``ST_MISMATCH_0..3``.

Every counted event has an *event cycle*, and its counter changes at a fixed edge after it:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event cycle
     - The counter changes at the edge that ends
   * - ``ACCEPTED``, ``REJECTED_MODE``, ``REJECTED_FULL``, ``REJECTED_SPACING``
     - decision cycle of the L1A (see Accepting an L1A)
     - the second cycle after the event cycle
   * - ``BCR_MISALIGNED``
     - capture cycle of the BCR
     - the second cycle after the event cycle
   * - ``STROBE_PHASE_ERRORS``
     - cycle of the ignored strobe, a realigning one included
     - the cycle after the event cycle
   * - ``PHASE_REALIGNS``
     - cycle of the realigning strobe
     - the cycle after the event cycle
   * - ``ST_COUNT``, ``ST_MISMATCH_0..3``
     - verdict cycle, the capture cycle of ``t_15 + 9`` (see Shadow self-test)
     - the cycle after the event cycle (phase 0 of ``P(t_15 + 9)``)
   * - ``TRUNCATED_EVENTS``, ``LB_CORRECTED``, ``LB_UNCORRECTABLE``, ``DR_CORRECTED``,
       ``DR_UNCORRECTABLE``, ``TMR_CORRECTED``
     - cycle in which the builder, the derandomizer or the scrubber reports the event, which the
       ports do not show
     - the cycle after the event cycle

Let cycle ``c`` be the last cycle of a ``COUNTER_CLEAR`` access phase, so that the clear acts at
the edge that ends ``c``. An event whose counter changes at that edge or earlier is cleared, and
one whose counter changes later counts from 0. For an event in the last three cycles of the
access this gives:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event in ``c - 2``
     - Event in ``c - 1``
     - Event in ``c``
   * - L1A counters and ``BCR_MISALIGNED``
     - cleared
     - counted, reads 1
     - counted, reads 1
   * - all other counters
     - cleared
     - cleared
     - counted, reads 1

Per-channel registers sit at ``0x1000 + 0x20 * ch`` and lane-resident values at ``0x3000 +
0x10 * ch``, for channel index ``ch`` (physics 0 to ``NUM_CHANNELS - 1``, shadow 128 to 131).
Reads of staged registers, global and per-channel, return the staged value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Stage
     - Fields (reset value)
   * - 0x00
     - ``CH_CTRL``
     - RW
     - staged
     - ``[0]`` MASK (0), ``[1]`` THR_NOISE_MODE (0), ``[2]`` TP_ENABLE (1)
   * - 0x04
     - ``CH_THRESHOLD``
     - RW
     - staged
     - ``[11:0]`` THR_COUNTS (20), ``[23:16]`` THR_MULT, U4.4 (0x50)
   * - 0x08
     - ``CH_COEF_A``
     - RW
     - staged
     - ``[15:0]`` a, U0.16 (0)
   * - 0x0C
     - ``CH_COEF_B``
     - RW
     - staged
     - ``[15:0]`` b, U0.16 (0)
   * - 0x10
     - ``CH_COEF_G``
     - RW
     - staged
     - ``[15:0]`` g, U6.10 (0x0400)
   * - 0x14
     - ``CH_NEIGHBORS_0``
     - RW
     - staged
     - map entries 0 to 3, entry ``i`` at ``[8i+7:8i]`` (0xFFFFFFFF)
   * - 0x18
     - ``CH_NEIGHBORS_1``
     - RW
     - staged
     - map entries 4 to 7 (0xFFFFFFFF); absent when ``NUM_NEIGHBORS = 4``
   * - 0x3000 + 0x0
     - ``CH_PEDESTAL``
     - RO
     -
     - ``[23:0]`` accumulator ``A``, U14.10 (0)
   * - 0x3000 + 0x4
     - ``CH_NOISE``
     - RO
     -
     - ``[15:0]`` noise estimate ``N`` (0), of the raw samples in a pedestal run
   * - 0x3000 + 0x8
     - ``CH_HIT_COUNT``
     - RW
     - imm
     - ``[15:0]`` hit counter, cleared by any write (0)
   * - 0x3000 + 0xC
     - ``CH_STATUS``
     - RO
     -
     - ``[0]`` acquiring, ``[1]`` masked (active copy) (0)

Lane-resident values are read from the slot storage directly, so a read needs neither a strobe
nor a running lane. It completes within the channel wait-state bound in the first cycle after
reset and for a channel of a gated lane.

A lane-resident value of slot ``s`` takes an event at the rising edge that ends the cycle given
below, counted from the first cycle (cycle 0) of the period named, and a read returns the new
value when its cycle ``c - 2`` comes after that edge.

.. list-table::
   :header-rows: 1

   * - Value
     - Event
     - Edge ends cycle
   * - ``CH_PEDESTAL``
     - update of crossing ``t``
     - ``s + 9`` of ``P(t + 7)``
   * - ``CH_NOISE``
     - update of crossing ``t``
     - ``s + 10`` of ``P(t + 7)``
   * - ``CH_STATUS[0]``
     - start of an acquisition at crossing ``t``
     - ``s + 1`` of ``P(t)``
   * - ``CH_STATUS[0]``
     - end of an acquisition, by the 64th fast update, that of crossing ``t``
     - ``s + 6`` of ``P(t + 7)``
   * - ``CH_STATUS[1]``
     - commit of ``MASK``
     - 0 of ``P(B)``

The update edges are 4, 5 and 1 cycles after the cycle in which the update is prepared (see
Updates around a realignment), also where a realignment moves that cycle. A commit made while
unlocked changes ``CH_STATUS[1]`` at the edge at which it copies (see Staging and commit).

A write to ``CH_HIT_COUNT`` clears the counter at the rising edge that ends cycle ``c - 2`` of
its access. A count that lands at the same edge is lost to the clear, and a count that lands
later counts from 0 (see Hit finder for the edge of a count).

Shadow self-test
----------------

The four shadow slots run through the same capture, filter, pedestal, hit and keep logic as
physics slots. Each is processed with its own channel registers (channel index ``128 + j``) and
with the global settings, including keep-all, the calibration gate windows and decimation, so
the expected words and the band must allow for them. Outside a replay their sample is
``SHADOW_BASELINE``. During a replay each shadow slot plays a stored pulse shape for 16
crossings, and its hit bits, keep bits and pedestal are compared with stored expected values.
Shadow slots never reach a physics result (see Spatial OR), so the test is transparent to the
physics data.

Replay schedule
~~~~~~~~~~~~~~~

A crossing is a replay *opportunity* when ``ST_CTRL.ENABLE`` is set for it, its run mode is not
OFF and its BCID equals ``ST_CTRL.START_BCID``. An 8-bit countdown, 0 after reset, is cleared
by a RESYNC (for the crossing that carries it and later) and by every commit (for crossing
``B`` and later). At each opportunity that is not skipped:

- when the countdown is 0, a replay starts at that crossing and the countdown loads
  ``ST_CTRL.PERIOD``;
- otherwise the countdown decrements.

An opportunity is skipped, and leaves the countdown unchanged, while an earlier replay is in
progress, that is from its first crossing ``t_0`` up to and including crossing ``t_0 + 23``.
With ``PERIOD = p`` and no commit or RESYNC, replays therefore start at ``START_BCID`` of every
``(p + 1)``-th orbit, beginning with the first opportunity after the enabling commit. A replay
that runs over the end of an orbit simply goes on: crossings are counted, not BCIDs.

Replay stimulus
~~~~~~~~~~~~~~~

During crossings ``t_i = t_0 + i`` (``i = 0..15``) shadow channel ``j`` takes

::

    x(j, t_i) = min(SHADOW_BASELINE + SHAPE[sel_j][i], 16383)

where ``sel_j`` is ``ST_CTRL.SHAPE_j`` and ``SHAPE`` is the table of 4 shapes of 16 samples at
``ST_SHAPE``. Every value in the formula is the one active for crossing ``t_i``. A replay, once
started, plays all 16 crossings, even when a commit clears ``ENABLE`` during it, and the stimulus
is played whether or not the replay is later checked.

Check and verdict
~~~~~~~~~~~~~~~~~

For each shadow channel ``j`` (slot ``q_j``) a replay is compared with three expected results:

- the hit bits ``H(q_j, t_i)`` with ``ST_EXPECT_j[i]``;
- the keep bits ``keep(q_j, t_i)`` with ``ST_EXPECT_j[16 + i]``;
- the accumulator ``A`` of ``q_j`` after the update of crossing ``t_15`` (applied or skipped),
  which must lie in ``ST_PED_LOW`` to ``ST_PED_HIGH``, both included.

The verdict is formed once the update of ``t_15`` has reached the accumulator of the last slot,
in the capture cycle of crossing ``t_15 + 9``. Every value compared is the one active for
crossing ``t_15`` (the expected words and the band). ``ST_MISMATCH_j``, ``ST_COUNT`` and the
sticky ``SELFTEST`` bit change at the rising edge that ends phase 0 of ``P(t_15 + 9)``, and
``alarm`` follows in the same cycle.

The check of shadow ``j`` is *suppressed*, and counts in ``ST_COUNT.SUPPRESSED`` instead of
``ST_COUNT.CHECKED``, when any of these holds:

1. slot ``q_j`` is acquiring for any crossing ``t_0`` to ``t_15`` (see Acquisition), so that its
   hit bits are forced to zero and its pedestal is not settled;
2. slot ``q_j`` is masked for any crossing ``t_0`` to ``t_15``;
3. the run mode of any crossing ``t_0`` to ``t_15 + 1`` is OFF;
4. a commit takes effect (its crossing ``B``) at any crossing ``t_0 + 1`` to ``t_15 + 8``;
5. a realignment happens in any capture cycle from that of ``t_0`` to that of ``t_15 + 9``,
   both included.

Rule 1 is the answer to acquisition after reset: a shadow slot acquires like any slot after
reset, after leaving OFF and after an unmask, and its replays are not judged until the
acquisition has ended. A checked replay with any difference counts one in ``ST_MISMATCH_j``
(16 bits, saturating) and sets ``SELFTEST``. A checked replay without a difference only counts
in ``CHECKED``. ``ST_COUNT`` and ``ST_MISMATCH_0..3`` saturate and are cleared by
``COUNTER_CLEAR``.

Status bit 4 of a frame is the sticky ``SELFTEST`` bit as it is in the cycle in which the link
takes the frame's H0 word. Shadow samples, hit bits and flags never appear in a frame.

Events that meet a replay
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event during a replay
     - Outcome
   * - orbit wrap
     - the replay goes on; its crossings are counted, not matched by BCID
   * - BCR
     - the replay goes on; only later opportunities see the new BCIDs
   * - RESYNC
     - the replay goes on and is checked; the countdown is cleared
   * - realignment
     - the stimulus goes on by crossing count; every shadow check of the replay is suppressed
   * - commit (any staged register)
     - values apply from ``B`` as everywhere else; suppressed when ``B`` is ``t_0 + 1`` to
       ``t_15 + 8``
   * - run mode to OFF
     - suppressed (rule 3); the stimulus of the OFF crossings is not processed
   * - run mode between PEDESTAL and RUN
     - no effect; hit, keep and pedestal are formed the same in both modes
   * - reset
     - the replay is abandoned with everything else

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Stage
     - Fields (reset value)
   * - 0x0080
     - ``ST_CTRL``
     - RW
     - staged
     - ``[0]`` ENABLE (0), ``[15:4]`` START_BCID (0), ``[23:16]`` PERIOD (0), ``[25:24]``
       SHAPE_0, ``[27:26]`` SHAPE_1, ``[29:28]`` SHAPE_2, ``[31:30]`` SHAPE_3 (0)
   * - 0x0084
     - ``ST_PED_LOW``
     - RW
     - staged
     - ``[23:0]`` (0)
   * - 0x0088
     - ``ST_PED_HIGH``
     - RW
     - staged
     - ``[23:0]`` (0xFFFFFF)
   * - 0x008C
     - ``ST_COUNT``
     - RO
     -
     - ``[15:0]`` CHECKED, ``[31:16]`` SUPPRESSED: shadow checks made and suppressed, four per
       replay (0)
   * - 0x0090 to 0x009C
     - ``ST_EXPECT_0`` to ``ST_EXPECT_3``
     - RW
     - staged
     - ``[15:0]`` hit, ``[31:16]`` keep, bit ``i`` for crossing ``t_i`` (0)
   * - 0x00A0 to 0x00AC
     - ``ST_MISMATCH_0`` to ``ST_MISMATCH_3``
     - RO
     -
     - ``[15:0]`` checked replays with a difference (0)
   * - 0x0400 to 0x04FC
     - ``ST_SHAPE``
     - RW
     - staged
     - sample ``i`` of shape ``s`` at ``0x0400 + 4 * (16 s + i)``, ``[13:0]`` (0)

The active copies of ``ST_CTRL``, ``ST_PED_LOW``, ``ST_PED_HIGH``, ``ST_EXPECT_0..3`` and the
shape table are triplicated and scrubbed like every other staged register, and their scrub
rewrites count in ``TMR_CORRECTED``.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - L1A outside RUN, with 16 outstanding, or below the minimum spacing
     - rejected, counted by cause, event counter still advances, next frame flagged
       dropped-before
   * - Derandomizer cannot take a lane's channels
     - channels that do not fit dropped from that event, frame flagged truncated, counted
   * - Window not covered by a writing lane's fill count
     - that lane contributes nothing, frame flagged partial
   * - Run mode leaves RUN with events in flight
     - L1As rejected, queued events built and framed
   * - Latency-buffer or derandomizer single error
     - corrected, counted, frame status bit 5
   * - Latency-buffer or derandomizer double error
     - data shipped as read, frame status bit 3, counted, sticky, ``alarm``
   * - Triplicated copies disagree
     - voted value used, group rewritten, counted, sticky
   * - Strobe at the wrong phase
     - ignored, counted, sticky; three in a row at one phase realign
   * - BCR away from the expected BCID
     - BCID set to the preset, counted, sticky
   * - RESYNC
     - BCID to preset, orbit and event counter to zero, spacing history cleared; queued events
       keep their IDs
   * - Link held not ready
     - the derandomizer absorbs, then truncation; the lanes never stall
   * - Shadow mismatch
     - counted, sticky, ``alarm``
