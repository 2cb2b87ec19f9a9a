wr_tsrch
========

The timing search finds the symbol boundary of a burst while the channel is in TIMING.
It integrates and dumps the tracking tap at all 16 sample offsets of a symbol, sums the energy of each offset over the last 8 to 32 symbols, and reports the offset whose energy stands out from the mean of the 16.
Over the unmodulated carrier every offset collects the same energy, so the contrast comes from the 32 alternating symbols and, later, from the sync word and the data.

The unit is one pipeline shared by the 32 channels.
It accepts a tap pulse in every cycle, and each pulse does one read-modify-write of its channel's context.

A combined channel brings antenna B on lane 1 of the tap bus.
The unit integrates both lanes at the 16 offsets and scales each lane's energy by a power of two from its noise floor in the search hit, so a dead antenna with a higher gain cannot bury the live one.
``wr_fft`` takes those floors without the hit's peak bins, so the live burst does not count as noise, and measured by those floors a dead lane's noise after its shift lies between one half and twice the live lane's.
Beside the energies it sums the cross product of the two lanes and the difference of their energies at each offset, and it ranks the offsets by the energy of the best weighted sum of the two lanes, which is the larger eigenvalue of the lanes' 2 x 2 covariance over the search window.
The product of the two lanes cancels the BPSK modulation and the common carrier offset, so this coherent metric needs no phase from outside the unit, and a lane without the burst gets little weight in it.
A channel in the A or B setting searches lane 0 alone with no shift, whatever the token's ``lane_weighted`` and ``lane_shift`` hold, and gives exactly the results of the single-antenna design.

Operation
---------

A ``first`` slot with state TIMING starts a search for its channel, and a ``first`` slot in any other state stops it.
The search counts the tracking samples of the burst from n = 0, the first sample with ``track_valid`` in TIMING, as the unit interfaces page defines them under Taps.
Slots without ``track_valid`` and slots of channels that are not searching leave the context untouched.
After it reports an event, the search ignores the channel until the next ``first`` slot in TIMING.

For every sample the unit forms the 16-sample moving sum y(n) = y(n-1) + x(n) - x(n-16), with x(n - 16) taken as zero for n < 16.
From n = 16 on, the energy of y(n) is added to the partial sum of offset n mod 16.
Samples 16 + 64b to 79 + 64b form block b, so each block gives every offset the energy of four symbols.

When an offset receives its fourth energy of block b (samples 64 + 64b to 79 + 64b), its block sum is stored and its sliding total T is updated.
The total holds the last B = 2 x (``timing_block`` + 1) block sums, that is 8, 16, 24 or 32 symbols, or all of them while fewer have been formed.
The metric M of the offset is T itself for a single lane, and the coherent metric below for a combined channel that weights lane 1.
As the 16 metrics are formed in offset order, the unit keeps their running maximum (best), its offset and their sum, so no scan of the offsets is needed.

At the last sample of every block from block 2 on (n = 79 + 64b, b >= 2), the search passes when

  256 x best > 21 x (sum of the 16 metrics)

so the best offset must exceed the mean of the 16 by the factor 21/16 = 1.3125.
A pass sends ``EV_TIMING_DONE`` with the best offset in ``aux[3:0]``.
The offset is the boundary o of that page, so a symbol ends with every sample whose n mod 16 equals o.
If no test has passed when sample n = 1,535 (96 symbols) has been added, the unit sends ``EV_NO_TIMING``.
Ties go to the lower offset.

.. list-table:: Test points
   :header-rows: 1

   * - Block b
     - Last sample n
     - Symbols since the start of TIMING
     - Blocks in the total for B = 2, 4, 6, 8
   * - 2
     - 207
     - 13
     - 2, 3, 3, 3
   * - 3
     - 271
     - 17
     - 2, 4, 4, 4
   * - b
     - 79 + 64b
     - 5 + 4b
     - min(B, b + 1)
   * - 22
     - 1,487
     - 93
     - 2, 4, 6, 8

Combined channels
-----------------

The unit decodes the setting from ``cfg.antenna`` of the token.
In the A and B settings (and the reserved code 3, which acts as A) it searches lane 0 alone with M = T, as if ``lane_weighted`` were 01 with both shifts 0, and the token's lane fields are not read.
A combined channel with bit 1 of ``lane_weighted`` clear does the same with lane 0, except that lane 0 counts only while bit 0 is set.
The rest of this section covers a combined channel with bit 1 set, which is said to weight lane 1.
``lane_weighted`` and ``lane_shift`` must stay constant for the whole search, which ``wr_ctx`` ensures by copying them from the hit into every token of the burst.

Each lane has its own moving sum y_i(n), and its reduced sum r_i = y_i >> 4 and energy E_i = (r_i,I^2 + r_i,Q^2) >> 6 are formed as for one lane.
Lane 0 counts while bit 0 of ``lane_weighted`` is set.
Lane 1 counts in a sample whose slot has ``lane1_valid`` set.
Lane 1's moving sum takes its sample as zero in a slot with ``lane1_valid`` clear, so after a gap in B it holds fewer than 16 samples of B until 16 samples have arrived again.

With W_i = E_i >> ``lane_shift[i]`` for a lane that counts and W_i = 0 for one that does not, each sample gives three quantities:

- the energy E = W_0 + W_1, as in the single-lane search,
- the difference D = W_0 - W_1,
- the cross product Z = r_0 x conj(r_1), only when both lanes count and zero otherwise, with each rail rounded as below.

  Z_I = (r_0,I x r_1,I + r_0,Q x r_1,Q + 32) >> 6

  Z_Q = (r_0,Q x r_1,I - r_0,I x r_1,Q + 32) >> 6

The shifts are arithmetic, so the rounding is to the nearest step with halves rounded up.
E, D, Z_I and Z_Q each have their own partial sum, block sums and sliding total at every offset, formed by the same rule, so the offset has the totals T, T_D, C_I and C_Q over the same blocks.

The metric of the offset is twice the larger eigenvalue of the weighted lanes' covariance, T + sqrt(T_D^2 + 4 |C|^2), with the cross total scaled by the shifts.
The unit approximates each magnitude by

  mag(a, b) = max(h, h - (h >> 3) + (l >> 1)), with h = max(a, b) and l = min(a, b),

which lies within -3.0 % and +0.8 % of sqrt(a^2 + b^2).
With s = ``lane_shift[0]`` + ``lane_shift[1]``, the offset's metric is

  m = mag(|C_I|, |C_Q|)

  c = (m x k) >> (7 + (s >> 1)), with k = 181 for odd s and 256 for even s

  M = T + mag(|T_D|, c)

so c is 2 |C| 2^(-s/2), with 181/256 standing for 2^(-1/2).
When one lane has no part of the burst, T_D is close to T at the burst's boundary and the metric is close to twice the live lane's energy, so the dead lane adds less noise to the metric than it adds to T.
When both lanes carry the burst, the metric is the energy of their sum with the relative phase and amplitude that best fit the window, as if the two had been combined before the squaring.
A window with lane 1 absent throughout has T_D = T and no cross total, so M = 2T and the test sees the contrast of lane 0 alone.

Choice of the contrast factor
-----------------------------

A window of alternating symbols at Es/N0 = 3 dB gives a best-to-mean ratio of about 1.8, and a carrier-only window gives 1.0 plus noise.
The factor has to pass a window of 32 symbols that holds only 24 to 28 alternating symbols, because with a block length of 32 and detection from the half-overlapping window the last test before the sync word sees that much carrier.
It also has to reject carrier-only windows of 8 symbols, whose noise is largest.
21/16 with the first test after three blocks balances the two.
Blocks of 8 symbols are the weak case: in ``lane_r1``, 10 of 25 searches with 8-symbol blocks that started at the first carrier symbol passed inside the carrier preamble at 3 dB, against none of 25 for each longer block.
Such a burst enters TRACK on a wrong boundary, and the tracker's early-late loop usually pulls it in during the alternating symbols.
The coherent metric of combined channels keeps the factor, because in the float model below its carrier-only windows passed about as often as one antenna's (a pass before burst symbol 65 in 0.019 and 0.015 of the searches at 0 dB on each antenna, against 0.024 and 0.017 for A alone at 3 dB, at 62.5 and 1,000 symbols/s).

The table gives the fraction of bursts that were in TRACK at least 4 symbols before the sync word with the sync word then found (``lane_r1``, 147 bursts a cell, Es/N0 = 3 dB, every detection phase from the window that half-overlaps the carrier preamble to the second window wholly inside it).

.. list-table:: Measured timing search at 3 dB (target 0.95)
   :header-rows: 1

   * - Block length
     - 62.5 symbols/s
     - 1,000 symbols/s
   * - 8
     - 0.993
     - 0.973
   * - 16
     - 0.993
     - 1.000
   * - 24
     - 0.993
     - 0.993
   * - 32
     - 0.980
     - 0.980

Choice of the combining metric
------------------------------

With the energy sum T alone as the metric, each lane at 0 dB loses much more to the squaring than one antenna does at 3 dB, and in ``lane_combined_low`` most of the lost bursts reached TRACK less than 4 symbols before the sync word.
Two ways of combining the lanes coherently were compared in a floating-point model of the search (``make tsrch-combine-study``, ``dv/tsrch/combine_study.py``), which runs the blocks, totals and contrast test of this page on rectangular BPSK bursts with a random timing phase, carrier phase, relative phase between the antennas, residual carrier of 0.25 bin RMS and block length, starting TIMING 16 to 64 symbols into the carrier preamble as the lane tests do.
A search counts as good when it passes at or before burst symbol 92 with the offset within one sample of the generator's.
It counts as late when it passes after symbol 92 or not at all.
The metrics were the energy sum T, the coherent metric of this page with exact and with approximated magnitudes, and the energy of the sum of the two lanes with their relative phase taken from a 32-symbol carrier window, which stands for a phase carried from the search hit's peak bins.

.. list-table:: Float model, 4,000 searches a cell, seed 1, fraction good (late in parentheses)
   :header-rows: 1

   * - Case
     - 62.5 symbols/s
     - 1,000 symbols/s
   * - 0 dB on each antenna, energy sum
     - 0.877 (0.070)
     - 0.898 (0.059)
   * - 0 dB on each antenna, coherent metric as built
     - 0.928 (0.007)
     - 0.934 (0.004)
   * - 0 dB on each antenna, phase from the hit
     - 0.922 (0.004)
     - 0.948 (0.002)
   * - A alone at 3.0 dB
     - 0.928 (0.004)
     - 0.935 (0.003)
   * - A alone at 3.5 dB
     - 0.947 (0.002)
     - 0.952 (0.001)
   * - 1.5 dB on each antenna, energy sum
     - 0.971 (0.009)
     - 0.967 (0.009)
   * - 1.5 dB on each antenna, coherent metric as built
     - 0.972 (0.001)
     - 0.977 (0.000)
   * - A alone at 5.0 dB
     - 0.981 (0.000)
     - 0.982 (0.000)
   * - Live lane at 6 dB and a dead lane with twice its noise, energy sum
     - 0.973 (0.010)
     - 0.980 (0.006)
   * - The same, coherent metric as built
     - 0.981 (0.000)
     - 0.983 (0.001)
   * - The same, phase from the hit
     - 0.826 (0.028)
     - 0.851 (0.025)
   * - Live lane alone at 6 dB
     - 0.990 (0.000)
     - 0.992 (0.000)

The coherent metric finds a good boundary as often as one antenna at the sum of the two Es/N0 values, though it passes late somewhat more often, and the approximated magnitudes cost nothing measurable.
The model gives E + 2 |C| without the difference term as good at equal lanes, but it loses to the energy sum with a dead lane (0.913 at 6 dB), because the cross product of the live burst with the dead lane's noise grows with the burst.
With a dead lane whose noise is 0.62 to 1.25 times the live lane's, the coherent metric gave exactly the result of the live lane alone in 0.933, 0.986 and 0.998 of the searches at 6, 9 and 12 dB, against 0.622, 0.793 and 0.907 for the energy sum.
The phase from the hit does as well at equal lanes but gives a dead lane full weight in a random phase.
It would also need a new field in the hit and the token, and it ages by the 8 ms between the window and the first TIMING slot while the antennas' relative phase can turn.
The coherent metric needs nothing outside this unit, and it costs the memories of lane 1's sums.
The model has no DDC filters and no quantisation, so its fractions are not those of the lane tests, which also count the tracker's part.

Numeric formats
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Tap sample x
     - 16-bit two's complement I and Q
   * - Moving sum y
     - 20-bit two's complement, exact
   * - Reduced sum r
     - y >> 4 (arithmetic, rounding down), 16 bits
   * - Energy of a lane
     - (r_I^2 + r_Q^2) >> 6, 26 bits unsigned
   * - Energy E of the sample
     - Sum of the shifted lane energies, 27 bits unsigned
   * - Difference D of the sample
     - 27-bit two's complement
   * - Cross product Z_I, Z_Q of the sample
     - 27-bit two's complement each, rounded as above
   * - Block sum of E
     - 29 bits unsigned, exact
   * - Block sums of D, Z_I and Z_Q
     - 29-bit two's complement, exact
   * - Total T
     - 32 bits unsigned, exact
   * - Totals T_D, C_I and C_Q
     - 32-bit two's complement, exact
   * - Cross magnitude m
     - 31 bits unsigned
   * - Scaled cross magnitude c
     - 32 bits unsigned
   * - mag(|T_D|, c)
     - 33 bits unsigned
   * - Metric M and best
     - 33 bits unsigned
   * - Sum of the 16 metrics
     - 37 bits unsigned, exact

No quantity can overflow.
Two lanes at full scale (both tap rails at -32,768) with 8 blocks in the total reach exactly 2^26, 2^28 and 2^31 in E, its block sum and T, 2^25, 2^27 and 2^30 in Z_I, its block sum and C_I, and 2^31, 2^32 and 2^36 in c, M and the sum of the metrics.
A single lane at full scale reaches 2^25, 2^27, 2^30 and 2^34 in E, its block sum, M = T and the sum.
The bounds |T_D| <= 2^31 and |C_I|, |C_Q| <= 2^30 give m < 1.5 x 2^30, c < 2^32, mag(|T_D|, c) <= 2^32 and M < 2^33 for any inputs.
Because the test is a ratio, the result does not depend on the signal level, as long as the tap's noise or signal is a few tens of steps or more, where the quantisation of the energies and cross products is small.

Pipeline and cycle budget
-------------------------

.. list-table::
   :header-rows: 1

   * - Cycle after the tap
     - Work
   * - 0
     - Decode the token. Look up the channel's sample count (flops) and read the channel word, the offset word and the oldest block sum, and for a combined channel that weights lane 1 also lane 1's channel word, offset word, sums word and oldest block sums.
   * - 1
     - Register the words. A fresh search takes zeros for the channel words.
   * - 2
     - Slide the moving sums and reduce them. Write lane 1's channel and offset words back.
   * - 3, 4
     - Square each lane's reduced I and Q and form the four cross products (two-stage multipliers).
   * - 5
     - Form E, D and Z, add them to the partial sums and slide the totals.
   * - 6
     - Write the offset word, lane 1's sums word and a completed block's sums. Form m.
   * - 7
     - Scale m to c.
   * - 8
     - Form the metric M.
   * - 9
     - Update the running best and sum.
   * - 10
     - Test, queue an event, write the channel word and the count back.

The channel's context is written back by 10 cycles after its tap, far inside the 1,088 cycles before the channel's next tap.
Lane 1's moving sums and history are final in cycle 2 and are written back then, so they need no stage registers beyond it.
A single-lane channel takes the same path with M = T, so its events leave at the same cycle as a combined channel's.
``wr_tsrch_energy`` holds the eight multipliers and forms E, D and Z, and ``wr_tsrch_metric`` holds cycles 6 to 8.
The checker asserts that no tap arrives while its channel's update is in flight.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Depth x width
     - Type
     - Contents
   * - Channel words
     - 32 x 114
     - ``wr_ram_2p``, read and write port (flops)
     - Lane 0's moving sum, running best and its offset, running sum.
   * - Lane 1 channel words
     - 32 x 40
     - ``wr_ram_2p``, read and write port (flops)
     - Lane 1's moving sum.
   * - Offset words
     - 512 x 93
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: lane 0's sample 16 back, the block sum of E in progress, T.
   * - Lane 1 offset words
     - 512 x 32
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: lane 1's sample 16 back.
   * - Lane 1 sums words
     - 512 x 183
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: the block sums of D, Z_I and Z_Q in progress, T_D, C_I and C_Q.
   * - Block sums
     - 4,096 x 29
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: the last 8 block sums of E.
   * - Lane 1 block sums
     - 4,096 x 87
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: the last 8 block sums of D, Z_I and Z_Q.
   * - Sample counts
     - 32 x 11
     - Flops
     - n for each channel.
   * - Event queue
     - 32 x 42
     - ``wr_fifo``
     - Events waiting for ``wr_ctx``.

Lane 1's words sit in memories of their own, which are enabled only for a tap of a combined channel that weights lane 1.
Any other channel never touches them, and lane 1's pipeline registers hold still while such channels pass.
Kept apart, the lane 1 offset words fill exactly one 512 x 32 macro, and both channel memories stay below the flop limit of 4,096 bits.
The coherent metric more than triples the unit's memory bits (from about 190 to 640 kbit), which is the price of keeping the cross sums exact over windows of up to 32 symbols.
By the area table of the RAM wrapper, lane 1's block sums take twelve 1,024 x 32 dual-port macros and its sums words six 512 x 32 macros, about 4.1 mm^2 together.

The memories are never cleared.
A search starts from its first sample, and every word it reads was written by the same search, except the history of the first 16 samples, the block sums of block 0 and the totals before their first block, which the pipeline replaces by zeros.

Events
------

A channel has at most one event waiting, because its search stops when it reports.
The queue therefore holds 32 entries, so ``wr_ctx`` may hold ``events.ready`` low for any time without an event being lost.
``frame`` is the frame number of the slot whose sample completed the test, and ``epoch`` is that slot's epoch.
``data`` is zero, and ``aux`` is zero for ``EV_NO_TIMING``.

Verification
------------

``tsrch_unit`` drives 32 channel contexts with 34-cycle slots and with back-to-back pulses, with one, two or four slots per tracking sample, restarts and aborts of a search, carrier-only and noise-only bursts, event backpressure, and resets in mid-traffic followed by a slot in the first cycle after reset.
Every event must match a C++ model of this page bit for bit.
At Es/N0 of 12 dB or more the reported boundary must also be within one sample of the generator's.
``lane_r1`` measures the table above with the tracker in the loop.
Its testbench drives antenna A alone, with ``lane_weighted`` = 01.

The ``tsrch_lanes`` tests drive both lanes from one harness (``dv/tsrch/tsrch_lanes.cpp``) with 34-cycle and back-to-back slots and event backpressure.
Every event must match the two-lane model in ``dv/tsrch/tsrch_model.h`` bit for bit.
Each ends with the cases it reached and fails if one was missed.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``tsrch_lanes_full``
     - Both lanes at full scale: constant, alternating, and constant until the totals of 8 blocks are full before alternating, so a wrapped block sum, total, cross total, metric or sum changes the result. The run must reach the full-scale values of the numeric formats: E of 2^26, block sums of 2^28, T of 2^31, C_I of 2^30, M of 2^32 and sums of 2^36.
   * - ``tsrch_lanes_shift``
     - Antennas A, B and combined, ``lane_weighted`` of 01, 10 and 11, shifts from the lanes' floors and every shift from 0 to 31, lanes with their own gain, phase and Es/N0, and a reset in mid-traffic. About 40 % of the A and B bursts send ``lane_weighted`` of 00, 10 or 11 with shifts of 1 to 31 in the token, and the model is given 01 with shifts of 0, so their events must equal the single-lane result. The run must reach 00 on both an A and a B channel, and 10 or 11 on one of them.
   * - ``tsrch_lanes_drop``
     - ``lane1_valid`` clear in single slots, gaps of 2 to 8 slots and losses of 16 to 201 slots, with other values driven on lane 1 meanwhile.
   * - ``tsrch_lanes_dead``
     - A dead lane with 13 dB more gain than the live one (Es/N0 12 to 16 dB), weighted by the shifts from the two lanes' noise floors without the burst, as ``wr_fft`` forms them. Three channels take the same samples: the live lane alone, both lanes weighted, and both lanes with shifts of 0. The weighted pair must report the boundary that the live lane alone reports, and the live lane must be within one sample of the generator's.

``lane_combined_low`` (``make run-lane_combined_low``, outside CI) runs the search with the tracker in the loop at 0 and 1.5 dB on each antenna against A alone at 3.5 and 5.0 dB, 32 bursts a cell.
Its target is that the combined channel finishes at least as many frames as A alone, with no inverted stretch.
The table gives the frames finished with the coherent metric, and in parentheses those lost because the burst reached TRACK less than 4 symbols before the sync word.

.. list-table:: lane_combined_low, frames finished of 32
   :header-rows: 1

   * - Case
     - Seed 1
     - Seed 2
   * - 62.5 symbols/s, 0 dB on each antenna
     - 30 (2 late)
     - 31 (1 late)
   * - 62.5 symbols/s, A alone at 3.5 dB
     - 32
     - 32
   * - 1,000 symbols/s, 0 dB on each antenna
     - 30 (1 late)
     - 31 (0 late)
   * - 1,000 symbols/s, A alone at 3.5 dB
     - 32
     - 32
   * - 1.5 dB on each antenna, both rates
     - 32 and 32
     - 32 and 32
   * - A alone at 5.0 dB, both rates
     - 32 and 32
     - 32 and 32

The test fails at 0 dB on each antenna with both seeds.
Note that A alone at 3.5 dB is 0.5 dB above the sum of the two antennas (3.0 dB), so even ideal combining does not reach it.
The float model puts the coherent metric level with A alone at 3.0 dB in good searches, but with more late ones (0.007 and 0.004 against 0.004 and 0.003), which is the cost of estimating the lanes' relative phase and amplitude from each offset's own window.
With seed 2 one combined frame at 62.5 symbols/s and 0 dB held an inverted stretch of 10 wrong decisions, a slip of the tracker's carrier loop.

The checker counts a block sum formed with both lanes (``c_block_both_lanes``), a metric formed from a nonzero cross total (``c_metric_cross``) and a tap of a combined channel that weights lane 1 with ``lane1_valid`` clear (``c_lane1_dropped``), and asserts that only a combined channel uses lane 1 (``a_lane1_combined``).

The coherent metric was chosen with the float model above.
Its dead-lane figures in the table are for a dead lane with twice the live lane's noise after the shift, the bound that the interface specification gives.
