wr_tsrch
========

The timing search finds the symbol boundary of a burst while the channel is in TIMING.
It integrates and dumps the tracking tap at all 16 sample offsets of a symbol, sums the energy of each offset over the last 8 to 32 symbols, and reports the offset whose energy stands out from the mean of the 16.
Over the unmodulated carrier every offset collects the same energy, so the contrast comes from the 32 alternating symbols and, later, from the sync word and the data.

The unit is one pipeline shared by the 32 channels.
It accepts a tap pulse in every cycle, and each pulse does one read-modify-write of its channel's context.

A combined channel brings antenna B on lane 1 of the tap bus.
The unit integrates both lanes at the 16 offsets and adds their energies, each scaled by a power of two from its noise floor in the search hit, so a dead antenna with a higher gain cannot bury the live one.
``wr_fft`` takes those floors without the hit's peak bins, so the live burst does not count as noise, and measured by those floors a dead lane's noise after its shift lies between one half and twice the live lane's.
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

For a combined channel each lane has its own moving sum, and the energy of the sample is

  E(n) = (E_0(n) >> ``lane_shift[0]``) + (E_1(n) >> ``lane_shift[1]``)

where E_i is the energy of lane i's moving sum, formed as for one lane.
Lane 0 counts while bit 0 of ``lane_weighted`` is set.
Lane 1 counts in a sample whose slot has ``lane1_valid`` set, while bit 1 of ``lane_weighted`` is set.
Lane 1's moving sum runs only for a combined channel whose bit 1 is set, and takes its sample as zero in a slot with ``lane1_valid`` clear.
After a gap in B, its moving sum therefore holds fewer than 16 samples of B until 16 samples have arrived again.

The unit decodes the setting from ``cfg.antenna`` of the token.
In the A and B settings (and the reserved code 3, which acts as A) it takes E(n) = E_0(n), as if ``lane_weighted`` were 01 with both shifts 0.
The token's lane fields are not read there.

When an offset receives its fourth energy of block b (samples 64 + 64b to 79 + 64b), its block sum is stored and its sliding total is updated.
The total holds the last B = 2 x (``timing_block`` + 1) block sums, that is 8, 16, 24 or 32 symbols, or all of them while fewer have been formed.
As the 16 totals are updated in offset order, the unit keeps their running maximum, its offset and their sum, so no scan of the totals is needed.

At the last sample of every block from block 2 on (n = 79 + 64b, b >= 2), the search passes when

  256 x best > 21 x (sum of the 16 totals)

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

Choice of the contrast factor
-----------------------------

A window of alternating symbols at Es/N0 = 3 dB gives a best-to-mean ratio of about 1.8, and a carrier-only window gives 1.0 plus noise.
The factor has to pass a window of 32 symbols that holds only 24 to 28 alternating symbols, because with a block length of 32 and detection from the half-overlapping window the last test before the sync word sees that much carrier.
It also has to reject carrier-only windows of 8 symbols, whose noise is largest.
21/16 with the first test after three blocks balances the two.
Blocks of 8 symbols are the weak case: in ``lane_r1``, 10 of 25 searches with 8-symbol blocks that started at the first carrier symbol passed inside the carrier preamble at 3 dB, against none of 25 for each longer block.
Such a burst enters TRACK on a wrong boundary, and the tracker's early-late loop usually pulls it in during the alternating symbols.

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
   * - Reduced sum
     - y >> 4 (arithmetic, rounding down), 16 bits
   * - Energy of a lane
     - (yi^2 + yq^2) >> 6 of the reduced sums, 26 bits unsigned
   * - Energy of the sample
     - Sum of the shifted lane energies, 27 bits unsigned
   * - Block sum
     - 29 bits unsigned, exact
   * - Total
     - 32 bits unsigned, exact
   * - Sum of the 16 totals
     - 36 bits unsigned, exact

No quantity can overflow.
Two lanes at full scale (both tap rails at -32,768) with 8 blocks in the total reach exactly 2^26, 2^28, 2^31 and 2^35, the largest values of the four sums.
Because the test is a ratio, the result does not depend on the signal level, as long as the tap's noise or signal is a few tens of steps or more, where the energy quantisation is small.

Pipeline and cycle budget
-------------------------

.. list-table::
   :header-rows: 1

   * - Cycle after the tap
     - Work
   * - 0
     - Decode the token. Look up the channel's sample count (flops) and read the channel word, the offset word and the oldest block sum, and lane 1's two words for a combined channel that weights lane 1.
   * - 1
     - Register the words; a fresh search takes zeros for the channel words.
   * - 2
     - Slide the moving sums and reduce them. Write lane 1's words back.
   * - 3, 4
     - Square each lane's reduced I and Q (two-stage multipliers).
   * - 5
     - Add the energy, slide the total, update the running best and sum.
   * - 6
     - Test, queue an event, write the three words and the count back.

The channel's context is written back 6 cycles after its tap, far inside the 1,088 cycles before the channel's next tap.
Lane 1's moving sums and history are final in cycle 2 and are written back then, so they need no stage registers beyond it.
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
     - 32 x 112
     - ``wr_ram_2p``, read and write port (flops)
     - Lane 0's moving sum, running best and its offset, running sum.
   * - Lane 1 channel words
     - 32 x 40
     - ``wr_ram_2p``, read and write port (flops)
     - Lane 1's moving sum.
   * - Offset words
     - 512 x 93
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: lane 0's sample 16 back, the block sum in progress, the total.
   * - Lane 1 offset words
     - 512 x 32
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: lane 1's sample 16 back.
   * - Block sums
     - 4,096 x 29
     - ``wr_ram_2p``, read and write port
     - Per channel and offset: the last 8 block sums.
   * - Sample counts
     - 32 x 11
     - Flops
     - n for each channel.
   * - Event queue
     - 32 x 42
     - ``wr_fifo``
     - Events waiting for ``wr_ctx``.

Lane 1's words sit in memories of their own, which are enabled only for a tap of a combined channel whose ``lane_weighted`` has bit 1 set.
Any other channel never touches them, and lane 1's pipeline registers hold still while such channels pass.
Kept apart, the lane 1 offset words fill exactly one 512 x 32 macro, and both channel memories stay below the flop limit of 4,096 bits.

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
     - Both lanes at full scale: constant, alternating, and constant until the totals of 8 blocks are full before alternating, so a wrapped block sum, total or sum changes the result. The run must reach energies of 2^26, block sums of 2^28, totals of 2^31 and sums of 2^35.
   * - ``tsrch_lanes_shift``
     - Antennas A, B and combined, ``lane_weighted`` of 01, 10 and 11, shifts from the lanes' floors and every shift from 0 to 31, lanes with their own gain, phase and Es/N0, and a reset in mid-traffic. About 40 % of the A and B bursts send ``lane_weighted`` of 00, 10 or 11 with shifts of 1 to 31 in the token, and the model is given 01 with shifts of 0, so their events must equal the single-lane result. The run must reach 00 on both an A and a B channel, and 10 or 11 on one of them.
   * - ``tsrch_lanes_drop``
     - ``lane1_valid`` clear in single slots, gaps of 2 to 8 slots and losses of 16 to 201 slots, with other values driven on lane 1 meanwhile.
   * - ``tsrch_lanes_dead``
     - A dead lane with 13 dB more gain than the live one (Es/N0 12 to 16 dB), weighted by the shifts from the two lanes' noise floors without the burst, as ``wr_fft`` forms them. Three channels take the same samples: the live lane alone, both lanes weighted, and both lanes with shifts of 0. The weighted pair must report the boundary that the live lane alone reports, and the live lane must be within one sample of the generator's.

The checker counts a block sum formed with both lanes (``c_block_both_lanes``) and a tap of a combined channel that weights lane 1 with ``lane1_valid`` clear (``c_lane1_dropped``), and asserts that only a combined channel uses lane 1 (``a_lane1_combined``).

The figures below were measured with ``make run-tsrch_lanes_dead`` (seed 4) while its testbench took the shifts from floors that include the live burst, the rule that ``wr_fft`` followed before it left the peak bins out.
The weighted pair reported the live lane's boundary in 82 of 82 bursts, and the pair with shifts of 0 in 72.
The dead lane's shift was 2, 3 or 4 (3 in 77 of the 92 bursts started), less than the 4 or 5 that the 13 dB alone gives.
At lower Es/N0 the dead lane's shifted noise shows.
With the live lane at 6 to 12 dB (``tsrch_lanes_dead_ARGS="+seed=4 +test=dead +live_low_db=6 +live_high_db=12 +rounds=12000"``) the weighted pair kept the live lane's boundary in 127 of 130 bursts and was one sample off in the other 3, against 42 of 130 with shifts of 0.
At 3 to 6 dB the figures were 112 and 5 of 126, and the live lane alone missed the true boundary by more than a sample in some bursts, so such runs fail the test and stay out of CI.
No run of this testbench has yet used shifts from the floors without the burst.
