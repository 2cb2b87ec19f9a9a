wr_fft
======

The search FFT is one engine shared by the 32 channels.
It keeps one waiting window request per channel, starts the one with the earliest deadline, loads the window from the channel's ring, transforms it in place with a radix-2 FFT of 128 to 2,048 points, and makes one pass over the bins in natural order.
A finishing unit then applies the threshold test, interpolates the peak frequency and sends the result to ``wr_ctx``.
A hit from a window that holds the carrier only in part is kept and reported with the channel's next window, so that the frequency comes from the fuller of the two.
A window of a combined channel is transformed on two datapath lanes in lockstep, one for each antenna, and the detection runs on the sum of the two spectra, each divided by its own noise floor (Combined windows, below).
A window whose request has ``aid_active`` set also gets the aided test, a second peak search over the bins near the channel's expected carrier, in the same post pass and against the same floor (Aided test, below).

The whole unit runs on a clock from its own ``wr_clkgate``.
The gate is enabled during reset, while a request or a clear is offered, while any table entry waits, while a job runs, and while a result is being finished or waits for ``ready``.
No channel setting enters the enable.

Job flow and cycle budget
-------------------------

A job for N = 2^L points takes these phases, one after the other.
The finishing unit works on the previous job's result while the engine loads the next one.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Work
   * - Start
     - 2
     - Read the entry's request fields from the table memory and hand them to the engine.
   * - Load
     - N/4 + 2
     - Read the N/4 ring words, one a cycle, and write four samples a cycle into the banks.
   * - Stages
     - L x (N/2 + 7)
     - One butterfly a cycle; each stage waits for its last result to be written and takes its shift.
   * - Sum pass, combined windows only
     - N + 6
     - One bin a cycle: each lane's sum of power over the bins in range.
   * - Reciprocals, combined windows only
     - 71 for each weighted lane, plus 2
     - Each weighted lane's floor reciprocal from the sequential divider, one lane after the other.
   * - Post pass
     - N + 7, combined N + 11
     - One bin a cycle in natural order: power (combined: the weighted power P), range sum, peak and neighbours.
   * - Levels, combined windows only
     - 7
     - Each weighted lane's floor without the peak bins, its level and the shifts.
   * - Finish
     - about 55, overlapped; 3 or 6 more for an aided window
     - Threshold tests, three square roots, the fraction and the floor mean.

A 2,048-point job occupies the engine for 13,912 cycles, and a combined one with both lanes weighted for 16,121 cycles.
With all 32 channels' 2,048-point windows ending in the same frame, the last result arrives 445,243 cycles (5.57 ms) after the first window ends, and the longest wait from a request to its result is 444,188 cycles (5.55 ms), against the 640,000 cycles (8 ms) that ``HIT_APPLY_FRAMES`` leaves.
With every channel combined and both lanes present, the last result arrives 515,931 cycles (6.45 ms) after the first window ends and the longest wait is 514,876 cycles (6.44 ms) (``make run-fft_sched_combined``).
The aided test adds no engine cycle, so with aiding on in every request only the finish of the last job grows, by 6 cycles, and the longest waits are 444,194 and 514,882 cycles (``make run-fft_sched_aided``, ``make run-fft_sched_combined_aided``).

.. list-table::
   :header-rows: 1

   * - Points
     - Engine cycles per job
   * - 128
     - 667
   * - 256
     - 1,410
   * - 512
     - 3,017
   * - 1,024
     - 6,480
   * - 2,048
     - 13,912

Request table
-------------

The table holds one entry per channel: a valid bit and the deadline (``end_frame`` + ``HIT_APPLY_FRAMES``, modulo 2^16) in flops, and the other request fields in a 32-word memory.
``req_ready`` is always high.
A request for a channel whose entry is still valid replaces the entry and pulses ``missed_window`` for one cycle.
``clear_valid`` drops the channel's entry, and when a request of the same channel is offered in the same cycle the request is dropped as well, because it was posted before the restart.

A heap of 31 comparators, one register per level, picks the valid entry with the earliest deadline, comparing deadlines as signed 16-bit differences, and breaks a tie in favour of the lower channel.
Its answer is five cycles old, so the table starts an entry only if that entry is still valid and no request or clear of the same channel arrives in that cycle.
An entry is removed when its job starts, so a request that arrives while its channel's job runs waits normally and is not counted as missed.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Depth x width
     - Port type
     - Contents
   * - Bank 0 and bank 1 of each lane
     - 1,024 x 32 each
     - Dual port (``wr_ram_2p``)
     - Point a lives in bank parity(a), the XOR of its address bits, at word a >> 1. Bits 15:0 hold the real part and 31:16 the imaginary part. Lane 1's banks share lane 0's addresses and are enabled only in a combined job with lane 1 present.
   * - Request fields
     - 32 x 126
     - Dual port (``wr_ram_2p``), kept in flops
     - Epoch, ``log2_points``, ``end_word``, both scales, ``end_stamp``, ``search_range`` and ``threshold`` of each channel's entry.
   * - Aided fields
     - 32 x 55
     - Dual port (``wr_ram_2p``), kept in flops
     - ``aid_active``, ``aid_frequency``, ``aid_range`` and ``aid_threshold`` of each channel's entry.
   * - Combining fields
     - 32 x 8
     - Dual port (``wr_ram_2p``), kept in flops
     - ``combined``, ``lane1_present`` and lane 1's two scales of each channel's entry.
   * - Kept hits
     - 32 x 119
     - Dual port (``wr_ram_2p``), kept in flops
     - End frame, ``nco_word``, ``peak``, ``floor_level``, ``exponent``, ``aided`` and a passed-on flag of each channel's kept hit. Its valid bits are flops of their own, cleared by reset.
   * - Kept lane fields
     - 32 x 12
     - Dual port (``wr_ram_2p``), kept in flops
     - ``lane_weighted`` and ``lane_shift`` of each channel's kept hit.
   * - Twiddle table
     - 257 x 32
     - Constant logic
     - cos and sin of 2 pi k / 2,048 for k = 0 to 256, generated by ``wr_fft_twiddle_gen.py``.

The combining fields, the aided fields and the kept lane fields have memories of their own because the request or kept-hit memory would otherwise pass 4,096 bits and map to SRAM macros.

The two points of a butterfly differ in one address bit, so they always sit in different banks.
In a stage, port A of each bank reads the next butterfly's operand and port B writes back a finished result, so one butterfly a cycle needs no more ports.
During the load, samples 4j and 4j + 3 go to bank parity(j) and samples 4j + 1 and 4j + 2 to the other bank, at words 2j and 2j + 1.

Load and equalization
---------------------

The window is the N/4 ring words that end at ``end_word``, read oldest first, modulo 768.
With s_low the smaller of the two scales, sample n is loaded as q x 2^(10 + s - s_low), where s is the scale of the half that holds it.
The coarser half is therefore shifted up by one, and both halves are in steps of the finer scale.

Butterflies and block floating point
------------------------------------

The transform is decimation in frequency: natural order in, bit-reversed order out.
Stage s (0 to L - 1) pairs points a and a + 2^(L-1-s) and forms A = a + b and B = (a - b) W, with W = exp(-j 2 pi e / N) and e the low L - 1 - s bits of the butterfly index shifted up by s.
The twiddle table is indexed at e x 2^(11-L), folded from one eighth of the circle.

Before each stage the engine takes the largest |re| + |im| of the values it is about to read, which it collected while they were written.
Each result is at most twice that, so the stage shifts its results right by 0 if the largest is below 2^14, by 1 if it is below 2^15 and by 2 otherwise, and no result can overflow 16 bits.
Sums round half to even, because a half-up bias on every sum of a stage adds up coherently in one bin.
Twiddle products are rounded half up after the shift by 15 plus the stage shift.

The result's ``exponent`` is s_low plus the sum of the stage shifts, at most 29.
A bin X read in the post pass stands for X x 2^(exponent - s_low - 10) times the DFT of the equalized window in quantizer steps, or X x 2^(exponent - 7) tap LSBs.

Post pass and result
--------------------

The post pass reads bin k at word bitrev(k) and forms P = re^2 + im^2 (32 bits) through two multiplier stages.
Bin k is in range when its frequency index (k for k < N/2, k - N otherwise) has a magnitude of at most ``search_range`` >> (11 - L).
Bin 0 is always in range.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Peak
     - The largest P among the bins in range, the lowest such bin on a tie. The peak is therefore always in range.
   * - Neighbours
     - P of bins peak - 1 and peak + 1, modulo N, whether in range or not.
   * - S and C
     - The sum and count of P over the bins in range, less the peak and each neighbour that is in range. S is 43 bits.
   * - ``hit``
     - peak x C x 256 > ``threshold`` x S, two multiplies over two register stages each. No hit when C = 0.
   * - ``peak``
     - P of the peak bin.
   * - ``floor_level``
     - floor(S / C) by a sequential divider, limited to 32 bits, and 0 when C = 0.
   * - ``nco_word``
     - ((k_peak x 2^16) + f) x 2^(12 - L), with k_peak the peak's frequency index and f the fraction in units of 2^-16 bin.

The fraction uses the magnitudes of the peak and its two neighbours, each the 16-bit integer square root of its power from a sequential unit (one bit a cycle).
If the right neighbour's magnitude is at least the left one's, f = |R| / (|C| + |R|), otherwise f = -|L| / (|C| + |L|).
A sequential divider forms the quotient to 16 fractional bits, one bit a cycle.
For a tone in a full rectangular window this ratio is exact, so the interpolation has no bias of its own.

Aided test
----------

A request with ``aid_active`` set is an aided job.
During the load the engine converts the expected carrier to a bin of the window and registers the bounds of the aided bins.
With A = ``aid_range`` >> (11 - L) and ``aid_frequency`` taken as two's complement, the centre is::

    c = (aid_frequency + 2^(27 - L)) >> (28 - L)

an arithmetic shift of the 33-bit sum, which is round(``aid_frequency`` x N / 2^28) with a half rounded up.
Bin k is aided when it is in range and its frequency index lies from c - A to c + A inclusive.
No bin is aided in a job without ``aid_active``, and c can lie outside the window, so an aided job can have no aided bin.

The post pass tracks a second peak over the aided bins from the same P, bin by bin and in the same cycles as the first, so the aided test costs no pass and no engine cycle.
In a combined job it runs on the weighted P, four stages later, as the first peak does.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Rule
   * - Aided peak
     - The largest P among the aided bins, the lowest such bin on a tie. None when no bin is aided.
   * - Aided neighbours
     - P of bins aided peak - 1 and aided peak + 1, modulo N, whether aided, in range or not.
   * - Aided hit
     - aided peak x C x 256 > ``aid_threshold`` x S, with the C and S of the full test above. No aided hit when no bin is aided or C = 0.

S and C stay those of the full test, so the floor leaves out the full test's peak and its neighbours, never the aided peak's.
``floor_level``, ``lane_weighted`` and ``lane_shift`` therefore do not depend on the aided test either.

The finishing unit picks one peak for the window, the selected peak:

* The full test's peak, when the full test passes.
* The aided peak, when the full test fails and the aided test passes. The window's own ``aided`` flag is then set.
* The full test's peak otherwise, and the window is not a hit.

The selected peak and its two neighbours then go through the interpolation, the spread test and the kept-hit rules exactly as the full test's peak of a plain job, and ``nco_word`` and ``peak`` of the window's own result come from it.
For an aided job the unit first makes the full test on the two multiplier stages of the threshold test, in 3 cycles.
When it fails and an aided bin exists, the unit swaps the aided peak, its neighbours, its bin and ``aid_threshold`` into the places of the full test's and makes the aided test on the same stages in 3 more cycles.
If the aided test fails too, the swap is undone in the same cycle, so a window that is not a hit reports the full test's peak.

``aided`` in a result is set only in a hit, and then exactly when the fields it reports come from an aided selection: the window's own fields with its own ``aided`` flag set, or a kept hit's fields whose stored ``aided`` is set.
A kept hit stores the ``aided`` flag of the window it holds, and a newer spread window that takes its place stores its own.
A hit with a spread aided peak is therefore kept like any other, and the no-hit result sent in its place carries the aided peak's ``nco_word`` and ``peak`` with ``aided`` clear.
When a kept hit meets the channel's next window, the two selected peaks are compared as described under Kept hits, whichever test chose each.

A job without ``aid_active`` goes from the summary straight to the floor and the square roots as before, so its result and its timing are those of the unit without the aided test, bit for bit and cycle for cycle.

Combined windows
----------------

A request with ``combined`` set is a combined job.
Lane 0 loads the window from ``rd_data`` with ``scale_first`` and ``scale_second``, and lane 1 loads the same ring words from ``rd_data_lane1`` with ``lane1_scale_first`` and ``lane1_scale_second``.
The lanes share the ring reads, the bank addresses, the twiddles and the sequencing, and each lane takes its own stage shifts from its own results, so each has its own block exponent e_i.
Lane 1 is active only when ``lane1_present`` is set as well.
Its banks and registers are enabled only then and hold their values in every other job.

After the last stage a sum pass reads every bin and adds each active lane's power over the bins in range into S_i, with C the count of those bins.
A lane is weighted when it is active and S_i is not 0, and its bit of ``lane_weighted`` is then set.
For each weighted lane, with m the position of the leading one of S_i, the sum is aligned to a 32-bit divisor D = floor(S_i x 2^(31 - m)), the sequential divider forms Q = floor(C x 2^56 / D) in 68 cycles, and Q (between 2^24 and 2^36) is cut to its top 24 bits G with the rest folded into a shift.
The second pass then forms the weighted power of each bin, saturating at 2^32 - 1::

    P(k) = sum over the weighted lanes of floor(|X_i(k)|^2 x G_i / 2^shift_i)

Each term stands for 4,096 x ``|X_i(k)|^2`` / F_i with F_i = S_i / C.
P goes through the same peak, neighbour, range sum, threshold, spread and interpolation logic as ``|X|^2`` of a single-lane job.
``peak`` and ``floor_level`` are therefore 4,096 x P at the peak and the mean of P over the floor bins, and ``exponent`` is 0.
The weighting is not exactly rounded down.
Each term lies below its exact value by at most 1 plus 2^-22 of it, and above it by at most 2^-31 of it where D was truncated (m above 31).
The tests hold ``peak`` to within 2 + 2^-20 x peak of the exact value and ``floor_level`` to within 3 + 2^-19 x floor.
The square roots of the interpolation take P as they take ``|X|^2``, so the fraction is formed on the square root of P.

``lane_shift`` compares the weighted lanes' noise floors in tap units, for the timing search.
It is formed after the post pass from each lane's floor without the bins that the result leaves out of its own floor, so that a strong burst on one lane does not raise that lane's level.
For each weighted lane the post pass keeps ``|X_i|^2`` of the peak bin of P and of its two neighbours, and

    S'_i = S_i - |X_i(peak)|^2 - |X_i(peak - 1)|^2 - |X_i(peak + 1)|^2

where a neighbour is subtracted only if it is in range.
C' is the result's floor count, C less the peak and each neighbour in range.
With m the position of the leading one of S'_i (S'_i taken as 1 when it is 0), D' = floor(S'_i x 2^(31 - m)) and c the position of the leading one of C',

    L_i = 2 e_i + m - [D' < C' x 2^(31 - c)]

where the bracket is 1 when the comparison holds and 0 otherwise, and 0 when C' is 0.
L_i is floor(log2(S'_i / C')) at the lane's block exponent plus the constant c, which is the same for both lanes and stays defined for a floor below 1.
``lane_shift[i]`` is L_i less the lowest L of the weighted lanes, saturating at 31.
A lane that is not weighted has a shift of 0, and a single weighted lane has a shift of 0.
A window of a channel in the A or B setting gives ``lane_weighted`` = 01, both shifts 0 and the same results as the single-antenna design, bit for bit and cycle for cycle.

The weights of P keep the whole S_i, as the interface specification defines P.
A level taken from S_i would however rise with a live lane's burst, by the burst's power over C.
Against a dead lane with 13 dB more gain and a live burst at 12 to 16 dB, shifts taken that way were 2 to 4 instead of 4 or 5, and left up to 5 times the live lane's noise in the timing search (``make run-tsrch_lanes_dead``, whose testbench forms its shifts from floors with the burst).
Without the peak bins, the shift differs from log2 of the ratio of the two floors by less than 1, so measured by those floors a dead lane's noise after its shift lies between one half and twice the live lane's, unless the shift saturates.
The carrier's leakage outside the three bins, largest for a window that holds the carrier in part or far from a bin centre, still raises the live lane's floor somewhat.

A result sent with a kept hit's fields also carries that hit's ``lane_weighted`` and ``lane_shift``, so the floors always describe the window whose peak is reported.

Kept hits
---------

A strong burst crosses the threshold in a window that holds only the first samples of its carrier preamble.
The peak of such a window is as wide as the reciprocal of the filled share in bins, and the ratio above, exact only for a tone that fills the window, misplaces it.
At Es/N0 = 20 to 30 dB most bursts first cross the threshold in a window less than half filled, whose estimate is off by 0.68 to 1.07 bin RMS and up to 6.6 bins when it is reported at once.
The quantizer, the block floating point and the floor estimate are not the cause, because hits on windows wholly inside the carrier at the same levels, clipped and with scale steps, stay within 0.036 bin RMS.
The finishing unit therefore holds such a hit back for one window.

With m_p the peak magnitude and m_s and m_l the smaller and larger neighbour magnitudes, the peak is spread when 2 m_s (m_p + 2 m_l) > 3 m_p m_l.
For a tone that fills the window m_s (m_p + 2 m_l) equals m_p m_l, so a full window passes the test only through noise.
The operands are registered and the two products are formed over two multiplier stages while the fraction divider runs, so the finish phase takes no longer.

.. list-table::
   :header-rows: 1

   * - Case
     - Result sent
   * - A hit with a spread peak, and no kept hit of the channel
     - No hit, with the window's own fields. The hit is kept for the channel.
   * - A kept hit, and a window that ends at most N frames after it (the next window, or the one after a missed window)
     - A hit with ``nco_word``, ``peak``, ``floor_level``, ``exponent``, ``lane_weighted`` and ``lane_shift`` of the stronger window. The newer window's fields are used only if it is a hit itself. Two windows with the same ``lane_weighted`` are compared as peak x 4^exponent, and the newer one wins a tie. When ``lane_weighted`` differs, the newer window is the stronger.
   * - The same, when the newer window is the stronger, is itself spread, and the kept hit has not been passed on before
     - No hit. The newer window is kept in place of the old one.
   * - A kept hit, and a window that ends more than N frames after it
     - The kept hit is dropped and the window is treated on its own.
   * - A restart of the channel (``clear_valid``)
     - The kept hit is dropped. A window of the channel that is being finished during the restart is treated on its own and never kept.

A hit is therefore reported at most two windows after the first window over the threshold.

The peaks of two windows are compared only when their P holds the same lanes.
A combined window whose lane 1 was absent, or whose lane had a floor of 0, holds one floor in P where the other holds two, so its noise and its burst sit at about half the level of the other's and a comparison of P would favour the window with both lanes.
The kept hit therefore keeps its ``lane_weighted``, and when the newer window weights other lanes its peak is taken whenever it is a hit.
The newer window normally holds more of the carrier, because a hit is kept only when its window holds the carrier in part.
A channel in the A or B setting always weights lane 0 alone, so its kept hits follow the comparison of the single-antenna design.
``channel``, ``epoch``, ``window_frame`` and ``window_stamp`` always belong to the window that the result answers, so ``wr_ctx`` applies the hit ``HIT_APPLY_FRAMES`` after that window's end and every result keeps its 8 ms deadline.

For the timing search this moves the detection of strong bursts into the range that ``wr_tsrch`` is designed for, from the window that half overlaps the carrier preamble to the second window wholly inside it.
A strong burst reported at once would often start TIMING from the window before the half-overlapping one.
A weak burst whose first window over the threshold is spread, mostly a half-overlapping window and sometimes a full one through noise, is detected one window later (two if the next window is spread too).

Threshold setting
-----------------

``threshold`` is an unsigned 8.8 ratio of the peak to the floor mean.
For white noise the chance that a window of M bins in range crosses a threshold T is about M (1 + T/C)^-C, which ``dv/search/threshold.py`` tabulates.
A false-detection rate of 1e-3 a window needs at least 14.3 (3,664) at 2,048 points and ±1.5 kHz.

The recommended setting is 24.0 (6,144), which gives 7e-8 false detections a window.
The margin over the false-detection limit is spent on the frequency error of the first hit.
A lower threshold lets a window that holds less of the preamble report a weak burst, and a partly filled window that is not spread enough to be kept still biases the interpolation.
At 31.25 symbols/s a 2,048-point window spans only 16 symbols, so the detection probability at Es/N0 = 3 dB calls for 18.0 (4,608), which still gives 2.6e-5.

``aid_threshold`` is set against the same floor, but over M = 2 A + 1 aided bins at most, so the false-detection rate of the aided test is about M (1 + T/C)^-C with C the count of the full test's floor.
The aided test is designed for 1e-4 a window at an AID_RANGE of up to 32 units.
``python3 dv/search/threshold.py`` tabulates it for every window length, for AID_RANGE 16 and 32, and for a combined channel with both lanes weighted and with one.
At 2,048 points and 65 aided bins 14.0 gives 5.8e-5, and every shorter window gives less.
A combined channel whose lane 1 is absent, or whose lane has a floor of 0, tests P of one lane against the same threshold, so its aided threshold must hold 1e-4 with one lane as well.
With one lane 9.0 would give 8.2e-3 a window at 2,048 points, and the lowest value that holds 1e-4 is 13.44, so the combined setting is 14.0 too, which gives 1.5e-9 with both lanes weighted.

Numeric formats
---------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Bank word
     - 16-bit two's complement real and imaginary parts.
   * - Twiddle
     - round(32,768 cos) and round(32,768 sin), limited to 32,767, 16 bits.
   * - Butterfly sum and difference
     - 17 bits; products 33 bits, rotated sums 34 bits.
   * - Stage level
     - |re| + |im| of every written value ORed together, 17 bits.
   * - Power P and ``peak``
     - 32 bits unsigned, at the block exponent; in a combined job 4,096 per floor, saturating.
   * - Combined floor sums S_i
     - 43 bits unsigned, at each lane's block exponent.
   * - Floor reciprocal G_i and its shift
     - 24 bits with the top bit set, and 6 bits (0 to 54); weighting products 56 bits.
   * - Lane powers at the peak and its neighbours
     - 32 bits unsigned each, at each lane's block exponent.
   * - Floor sums without the peak S'_i
     - 43 bits unsigned.
   * - Floor levels L_i
     - 7 bits, offset by 1 so that a floor below 1 stays positive.
   * - Range sum S
     - 43 bits unsigned; count C 12 bits.
   * - Magnitudes
     - 16-bit integer square roots of P.
   * - Fraction f
     - 17 bits, 0 to 2^16, signed by the side of the larger neighbour.
   * - Spread test products
     - 35 bits unsigned.
   * - Aided centre and bounds
     - 16 bits signed, in bins of the window.

Assertions
----------

``wr_fft_checker`` is bound into the unit by ``wr_fft_bind.sv``, together with ``wr_handshake_checker`` on ``wr_detect_if``.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_gate_in_reset``
     - The clock gate is enabled while ``rst_n`` is low.
   * - ``a_gate_with_work``
     - The gate is enabled whenever a table entry waits, a job runs or a result is held.
   * - ``a_scale_step``
     - The two scales of a request differ by one step at most, and so do lane 1's in a combined request.
   * - ``a_request_ready``
     - Every request is taken in the cycle it is offered.
   * - ``a_job_budget``
     - A job leaves the engine within N/4 + L (N/2 + 16) + N + 32 cycles of its start, a combined job within N + 192 more.
   * - ``a_result_deadline``
     - Every result is taken within 640,000 cycles of its request.
   * - ``a_butterfly_range``, ``a_lane1_butterfly_range``
     - Every butterfly result fits 16 bits after its shift, before rounding, on lane 1 while it is active.
   * - ``a_single_lane``
     - A single-antenna job weights lane 0 alone.
   * - ``a_absent_lane``
     - A combined job without lane 1 never weights it.
   * - ``a_kept_reported``
     - A result that takes a kept hit is sent as a hit.
   * - ``a_kept_cleared``
     - A restart leaves the channel with no kept hit.
   * - ``a_kept_lanes``
     - A kept hit taken by a newer window that is a hit and weights other lanes is reported with the newer window's fields.
   * - ``a_aided_hit``
     - A result with ``aided`` set is a hit.
   * - ``a_aided_selected``
     - A window selects its aided peak only in an aided job whose full test failed.
   * - ``a_plain_no_aided``
     - A job without ``aid_active`` finds no aided bin.

The checker also covers a combined job with both lanes weighted (``c_combined_both``), with one (``c_combined_one``) and with a present lane whose floor is 0 (``c_combined_zero_floor``), a kept hit taken by a window that weights other lanes (``c_kept_lanes_differ``), an aided job without aided bins (``c_aided_none``) and an aided hit sent (``c_aided_sent``).

Measured results
----------------

The unit tests in ``dv/fft`` drive the FFT at full rate and compare with NumPy; the search-lane tests in ``dv/search`` run ``wr_acqbuf`` and ``wr_fft`` together with one search sample per 34-cycle slot for each of the 32 channels.
Search-lane bursts run at 62.5 symbols/s with 2,048-point windows unless a test names another rate, the preamble start uniform over a hop and a quarter of the carriers at exactly ±1.5 kHz.
Ranges are over seeds 1 to 4 for ``search_detect`` and 1 to 3 for ``search_strong`` (``+seed=N``), and the first figure is seed 1, which the make target runs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - SQNR against NumPy, worst window of 7 (noise, tones, full-scale values, scale steps)
     - 50 dB at 2,048 points
     - 58.2 dB at 2,048; 55.5 at 1,024; 58.4 at 512; 67.2 at 256; 64.9 at 128
     - ``make run-fft_sqnr``
   * - Interpolation error, noise-free tone across one bin in steps of 1/16
     -
     - 0.0066 bin RMS or less at every size
     - ``make run-fft_interp``
   * - Interpolation error, 2,048 points at Es/N0 = 3 dB, 62.5 symbols/s, 64 offsets
     - 0.25 bin RMS
     - 0.129 bin RMS
     - ``make run-fft_interp``
   * - Error with a scale step between the halves (without equalization)
     -
     - 0.028 bin worst (0.21 bin)
     - ``make run-fft_interp``
   * - Hit decisions, frequencies and levels of 69 windows against NumPy, kept-hit cases included (6 kept, 1 passed on, 3 taken, 1 stale)
     - Exact hit, 0.02 bin, 1 %
     - All match, 0.0002 bin, 0.15 %
     - ``make run-fft_detect``
   * - Longest wait from a request to its result, 32 channels at 2,048 points
     - 8 ms
     - 5.55 ms
     - ``make run-fft_sched``
   * - Longest wait from a request to its result, 32 combined channels at 2,048 points, both lanes present
     - 8 ms
     - 6.44 ms (16,121 cycles a job)
     - ``make run-fft_sched_combined``
   * - Longest wait from a request to its result, 32 channels at 2,048 points with aiding on (AID_RANGE 32, 14.0) in every request
     - 8 ms
     - 5.55 ms (444,194 cycles)
     - ``make run-fft_sched_aided``
   * - The same with 32 combined channels, both lanes present
     - 8 ms
     - 6.44 ms (514,882 cycles)
     - ``make run-fft_sched_combined_aided``
   * - Combined windows against NumPy: 34 windows with both lanes at their own levels, scales, ranges and thresholds, full-scale values, a saturated P and kept hits (2 kept, 2 taken)
     - Exact weights and shifts, exact hit, 0.01 bin and the bounds above against the model of the unit's own bins; 0.02 bin and 1 % against NumPy
     - Weights, hits, frequencies and levels match (33 hit decisions, 1 within 2 % of a limit not compared); worst 0.0019 bin against the model and 0.0020 bin against NumPy, peak 2.0 and floor 2.0 in units of 1/4,096 floor, levels 0.41 % against NumPy. Shifts match in 29 of 34 windows (below)
     - ``make run-fft_combined``
   * - SQNR of each lane against NumPy, worst of the 26 combined windows of 2,048 points
     - 50 dB at 2,048 points
     - Lane 0 52.1 dB, lane 1 55.5 dB, both on a tone that fills the quantizer
     - ``make run-fft_combined``
   * - Lane 1 absent (with a strong tone in its ring), lane 0 or lane 1 all zeros, both zeros, and single-antenna windows with lane 1's fields set
     - Weights 01, 01, 10 and 00; no hit and zero fields with no weighted lane; single-antenna results unchanged by lane 1's fields
     - All match
     - ``make run-fft_combined_absent``
   * - A noise-only lane 20 to 32 dB above a live lane with a tone 20 dB over its floor in a bin, 12 windows, threshold 16.0
     - The live tone detected
     - 12 of 12 over the threshold on P (1 kept for a spread peak); 0 of 12 would cross it on the raw sum in tap units
     - ``make run-fft_combined_dead``
   * - False detections, 2,000 noise-only windows of 2,048 points, threshold 24.0
     - 1e-3 a window
     - 0 in 2,001
     - ``make run-search_false``
   * - Detection probability, 256 bursts at Es/N0 = 3 dB
     - 0.9
     - 1.000 (0.992 to 1.000)
     - ``make run-search_detect``
   * - False detections at 31.25 symbols/s, 2,000 noise-only windows of 2,048 points, threshold 18.0
     - 1e-3 a window
     - 0 in 2,001
     - ``make run-search_false_rate0``
   * - Detection probability at 31.25 symbols/s, 128 bursts at Es/N0 = 3 dB, threshold 18.0
     - 0.9
     - 0.984, with a first-hit frequency error of 0.196 bin RMS (0.213 bin at ±1.5 kHz)
     - ``make run-search_detect_rate0``
   * - Frequency error of the first hit at Es/N0 = 3 dB, offsets uniform over ±1.5 kHz
     - 0.25 bin RMS
     - 0.165 bin (0.156 to 0.176)
     - ``make run-search_detect``
   * - Frequency error of the first hit at Es/N0 = 3 dB, exactly ±1.5 kHz, 51 to 67 bursts
     - 0.25 bin RMS
     - 0.181 bin (0.172 to 0.203)
     - ``make run-search_detect``
   * - Frequency error of the first hit at Es/N0 = 20, 25 and 30 dB, 96 bursts each
     - 0.25 bin RMS
     - 0.119, 0.125 and 0.130 bin (0.093 to 0.130), worst 0.287 bin
     - ``make run-search_strong``
   * - Frequency error of the first hit at 20 to 30 dB, exactly ±1.5 kHz, 21 to 31 bursts a level
     - 0.25 bin RMS
     - 0.069 to 0.102 bin
     - ``make run-search_strong``
   * - Frequency error of hits on windows wholly inside the carrier, at 3 dB and at 20 to 30 dB
     -
     - 0.152 bin; 0.013 to 0.036 bin
     - ``make run-search_detect``, ``make run-search_strong``

``fft_aided`` checks the aided test's decisions and fields on 89 windows against the unit's integer rules, and the search-lane figures of the aided test are in the verification plan (Unit and search-lane tests of the aided search).
The two schedule tests with aiding on check the deadline and the order of the results, and ``fft_sched_aided`` also sends windows without aided bins and windows whose aided test passes at 1.0, so that the checker's cover points are reached.

The checks of ``fft_combined`` and ``fft_combined_dead`` still take the lane shifts from each lane's whole floor, as the unit did before it left the peak bins out, and fail on 5 of 34 and 1 of 12 windows, where the unit's shift is one step higher.
A copy of the check that forms the shifts as this page does matches the unit in every window of both tests, and in two added cases of a kept hit taken by a next window that weights other lanes (one with a newer hit, one with a newer window of noise alone), but those checks are not yet part of the project.

On the RTL without the kept-hit rule, ``search_strong`` measured 0.68, 0.80 and 1.07 bin RMS at 20, 25 and 30 dB (worst 6.6 bins), with 75 to 88 of each 96 first hits on windows less than half filled by carrier, and ``search_detect`` measured 0.170 to 0.197 bin at 3 dB and 0.203 to 0.243 bin at ±1.5 kHz.

The rule changes which window reports a burst.
The table counts the first hits of ``search_detect`` by where their window starts, summed over the four seeds (1,024 bursts at 3 dB), against the same runs without the rule.

.. list-table::
   :header-rows: 1

   * - Window that reports the burst
     - With kept hits
     - Without
   * - Before the window that half overlaps the preamble
     - 3
     - 8
   * - Half-overlapping
     - 620
     - 694
   * - First wholly inside
     - 367
     - 309
   * - Second wholly inside
     - 27
     - 10
   * - Later
     - 5
     - 1

At 20 to 30 dB every burst but 1 or 2 a level is reported from the half-overlapping window or the first one wholly inside.
The 5 bursts in 1,024 at 3 dB that are reported after the second window wholly inside lie outside the detection phases over which the timing search was measured, and start TIMING one hop later than the design of ``wr_tsrch`` assumes.
Hits on windows inside the carrier are also counted less often (about 480 of 512 against 505), because a window whose hit is kept is sent as no hit.
