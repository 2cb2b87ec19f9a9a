wr_trk
======

The tracker demodulates a burst from the tracking tap.
It derotates every sample by its own loop oscillator, integrates the symbol, and at each symbol end runs a second-order Costas loop, an early-late timing loop that slips one sample at a time, a lock detector, an amplitude average and an Es/N0 estimate.
In TRACK and FRAME it sends one 4-bit soft symbol per symbol to ``wr_fsync``.
For a channel whose ANTENNA setting is combined it also derotates lane 1 and combines the two lanes, as described under Combining two lanes.

The unit is one pipeline shared by the 32 channels.
It accepts a tap pulse in every cycle, and each pulse does one read-modify-write of its channel's context.

Burst life
----------

.. list-table::
   :header-rows: 1

   * - Slot
     - Action
   * - ``first`` in TIMING
     - Start the channel: phase and frequency zero, a tentative boundary at offset 15, the gain of the slot's sample, everything else cleared. Only the carrier loop runs, and no symbol is sent.
   * - ``first`` in TRACK
     - Adopt ``timing_offset``. The symbol in progress ends at the next sample whose n mod 16 equals the offset and is dropped. The timing accumulator, the lock windows, the loss-of-lock report and the Es/N0 moments restart. The carrier loop and the amplitude carry on.
   * - ``first`` in FRAME
     - Nothing restarts. Every symbol that ends in a FRAME slot runs the carrier loop at the frame's gains (Per symbol).
   * - ``first`` in OFF, SEARCH or DRAIN
     - Stop the channel. Later slots are ignored until the next ``first`` in TIMING.

Slots without ``track_valid`` leave the context untouched.
Symbols are sent in TRACK and FRAME only.

Per sample
----------

The rotated sample is r = x (c - j s) / 2^15, rounded to nearest with halves rounded up, where c and s are the cosine and sine of the loop phase.
Each rail is formed as (Re (x (c - j s)) + 2^14) >> 15 and (Im (x (c - j s)) + 2^14) >> 15, with arithmetic shifts, in both lanes.
They come from a 257-entry quarter-wave table of round(32767 cos(2 pi j / 1,024)) addressed by the top ten phase bits.
The phase then advances by the loop frequency w.

Rounding down would add -1/2 step to each rail of every sample and -8 steps to each rail of a prompt.
That bias is small against the noise at the usual tap levels, but the DDC's budget allows a tap noise of 25 steps RMS, and a -20 dB AGC dip takes it to 2.5 steps.
In a copy of the tracker's model outside the project, fed 100 bursts of 32 bytes at 7.8 dB and 1,000 symbols/s at a steady tap noise of 2.5 steps, rounding down gave an uncoded BER of 2.4e-3 and a mean Es/N0 error of -2.46 dB, and rounding to nearest 5.0e-4 and -0.37 dB (4.4e-4 and -0.11 dB at 25 steps).
A tie needs the low 15 bits of the sum to equal 2^14 exactly, so the half-up rule leaves no bias worth counting.
The rounding constant is added in the same adder as the two products, so the rotator keeps its two multiply stages.

A symbol normally ends at its 16th sample.
The prompt sum P is the sum of its rotated samples.
The early sum is the real part of the symbol's last two samples, the late sum that of the next symbol's first two, and their sum (the boundary sum) is formed at the next symbol's third sample.

Per symbol
----------

Every quantity that sets a gain is normalised by the amplitude average a, so that a symbol at the mean amplitude reads 256.
A value v becomes v x 256 / a through a 64-entry reciprocal table: with a = 2^e (1 + j / 64 + ...), v_n = (v x round(2^21 / (64 + j))) >> (e + 7), rounded down and saturated to 12 bits.
The symbol uses a as it stood before the symbol, or, for the channel's first symbol, max(\|Re P\|, \|Im P\|) + min(\|Re P\|, \|Im P\|) / 2.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - Decision
     - Bit 1 when Re P < 0.
   * - Soft symbol
     - Re P_n >> 6, clamped to -8 to 7, so the mean amplitude reads +/-4 and the sign is the decision.
   * - Carrier error
     - e_c = Im P_n, negated for bit 1 (256 sin of the phase error, near lock).
   * - Loop filter
     - Phase += (e_c x 2^24) >> kp. Frequency w += (e_c x 2^20) >> ki, saturating at 32 bits. Phase and w are in 2^-32 cycles (w per tap sample). Per symbol this is a proportional gain of 2 pi 2^-kp and an integral gain of 2 pi 2^-ki rad/symbol per radian. A symbol that ends in a TIMING or TRACK slot takes kp = ``loop_kp`` and ki = ``loop_ki``. A symbol that ends in a FRAME slot takes the frame's gains kp = min(``loop_kp`` + 1, 15) and ki = min(``loop_ki`` + 2, 15).
   * - Timing error
     - In TRACK and FRAME, at a change of decision with a boundary sum available: e_t = z_n, negated when the previous bit was 1, where z_n is the normalised boundary sum (a sample at the mean amplitude reads 16). e_t > 0 means the boundary is early.
   * - Slip
     - At each timing error the 22-bit accumulator t leaks and adds e_t less a dead band of 4: t' = t + d - (t >>> ``timing_gain``), where d is e_t - 4 for e_t > 4, e_t + 4 for e_t < -4 and 0 otherwise, and the shift is arithmetic (rounded toward minus infinity). At t' >= 2^(``timing_gain`` + 4) the next symbol takes 17 samples, at t' <= -2^(``timing_gain`` + 4) 15, and the accumulator restarts at 0. Otherwise it takes t'. Symbols without a timing error leave t unchanged.
   * - Amplitude
     - a += (\|Re P\| - a) >> 4, rounded down.
   * - Lock detector
     - Over windows of 32 symbols: locked when 4 x sum(\|Re P_n\| - \|Im P_n\|) > sum(\|Re P_n\| + \|Im P_n\|). ``locked`` is the result of the last window.
   * - Loss of lock
     - In TRACK and FRAME, ``lock_windows`` consecutive windows below the threshold send ``EV_LOSS_OF_LOCK``, once per burst. ``lock_windows`` = 0 turns the report off.
   * - Es/N0 moments
     - Mean of v (mu) with 18 fraction bits and mean of v^2 (m2) with 12, where v = \|Re P_n\| + (L if a transition leads the symbol) + (T if one trails it) is taken one symbol late, once the next decision is known, and L and T are the symbol's transition losses learned from the burst (below). They start 48 symbols after the start of TRACK, so that the amplitude average has settled. A new symbol weighs about 1 / (count + 1), and 1/1,024 once the count has reached 1,023, which is a running mean at first and a 1,024-symbol average later. The weight and its rounding are given under Es/N0 estimate.
   * - Transition losses
     - L (leading side) and T (trailing side) are signed 15-bit values with 8 fraction bits. They restart as the moments start and are updated at every symbol that enters the moments, as given under Es/N0 estimate.
   * - Es/N0
     - esn0 = 134 x r^2 / ((m2 << 4) - r^2) with r = mu >> 10, the squared mean over twice the variance of v scaled by 67/64, as an unsigned 8.8 ratio through the reciprocal table. The 67/64 is applied as r^2 + (r^2 >> 5) + (r^2 >> 6), each shift rounded down. It reads 0 before the moments start and 0xFFFF when it saturates or the variance is not positive. A symbol carries the value from the moments before it.
   * - Loop word
     - ``nco_word`` + (w >>> (7 - r)), r = min(``rate``, 5), which converts w to a 64 kS/s NCO word.

The variance of \|Re P\| is used rather than the power of Im P because the loop's phase jitter adds to Im P and would pull the estimate down by about 0.5 dB.

The symbol's ``stamp`` and ``frame`` are those of the slot whose sample ended the symbol, and ``epoch`` is that slot's epoch.

Es/N0 estimate
--------------

The variance is a small difference of two large moments (at 20 dB about 330 against 66,000 in normalised units), so the moments need fraction bits well beyond their step size.
The rounding error of a step depends on the moment's own low bits rather than on the symbol, so it does not average out.
With 8 fraction bits the first moment can drift by 0.17 of a unit or more, which at 20 dB moves the variance by a quarter and the estimate by up to 1.8 dB.
With 18 fraction bits its drift stays below 2^-9, or 0.3 % of the variance at 20 dB.

The DDC's halfbands smooth every transition, and a symbol loses some of its amplitude for each transition beside it, about 1.75 % of it (4.5 at the mean amplitude of 256) on average over both sides.
How the loss splits between the leading and the trailing side depends on where the transition lies between two tap samples, which is fixed for a burst apart from the slow drift of its symbol clock.
Left in, the loss lowers the mean and adds to the variance, which pulls the estimate down by about 0.2 dB at 12 to 15 dB and more as the Es/N0 rises.
The moments therefore add each side's loss back, L for a transition that leads the symbol and T for one that trails it, which needs the next symbol's decision, so each symbol enters the moments one symbol late.
L and T are learned from the burst as a least-squares fit of the normalised value to 256 - L (a - 1/2) - T (b - 1/2), where a and b are 1 for a transition on the leading and the trailing side.
The indicators are centred, so the fit does not depend on the mean of \|Re P_n\|, and bits that are equally likely make the two fits independent.

At every symbol end the held symbol, with \|Re P_n\| = h (12 bits), a from the held transition and b from the new decision, takes these steps in this order:

#. When the moments start (they are not valid and their count has reached 48), L and T start at 1,152 (4.5 with 8 fraction bits). Otherwise they are the stored values.
#. The moment value, with one fraction bit, is 2 h + a (L >>> 7) + b (T >>> 7), and 0 if that is negative.
#. If the moments start or are valid, the residual, with 9 fraction bits, is r = 512 (h - 256) + (L if a, else -L) + (T if b, else -T), and L takes L + ((-r if a, else r) + 64) >>> 7 and T takes T + ((-r if b, else r) + 64) >>> 7, each saturated to -2^14 to 2^14 - 1. This is a step of 2^-6 in each side's loss. During the 48 symbols before the moments start, L and T keep their stored values.
#. The moment value of step 2 enters the moments, and L and T are written with them.

The shifts are arithmetic (rounded toward minus infinity).
The losses are not learned before the moments start, for two reasons.
The preamble holds a single class of symbol (no transition in the carrier, two in the alternating symbols), which the fit cannot split, and the window may still be pulling in from the timing search's boundary, with transitions inside it.
Either would leave L and T far off when the moments start, and a short frame would not outlast the error.

The moments count their symbols from 1 at the start, and the count saturates at 1,023.
Each later symbol moves each moment m by a step of about (x - m) / n, where x is the symbol's value in the moment's own units (the moment value of step 2 with 18 fraction bits for mu, its square with 12 for m2) and n = min(count + 1, 1,024) with the count before the symbol.
With e = floor(log2 n) and j the two bits of n below its leading one (zeros where n has fewer bits), the step is formed from d = x - m as in the table, and the moment takes m plus the step.
Every shift is arithmetic (rounded toward minus infinity), and each term carries its own rounding constant.

.. list-table::
   :header-rows: 1

   * - j
     - Weight
     - Step
   * - 0
     - 2^-e
     - (d + 2^(e-1)) >>> e
   * - 1
     - 3/4 x 2^-e
     - ((d + 2^(e-1)) >>> e) - ((d + 2^(e+1)) >>> (e + 2))
   * - 2
     - 5/8 x 2^-e
     - ((d + 2^e) >>> (e + 1)) + ((d + 2^(e+2)) >>> (e + 3))
   * - 3
     - 9/16 x 2^-e
     - ((d + 2^e) >>> (e + 1)) + ((d + 2^(e+3)) >>> (e + 4))

n is at least 2, so e is at least 1.
The weight is exact where n is a power of two and within a quarter of 1 / n elsewhere.
An 8-byte frame leaves about 220 to 290 symbols to the moments, and the spread of their variance, about sqrt(2 / N) for N equally weighted symbols, sets the spread of the estimate.
With these weights the moments of such a frame are worth 99 % of its symbols.
With a weight of 2^-e alone, as in the earlier design, the newest symbols weighed up to twice as much as the oldest, the moments were worth 85 to 88 % of the symbols, and the spread of the estimate was about 8 % wider.

``python3 dv/lane/esn0_floor.py --short --bursts 1000`` models 8-byte frames at 10 to 16 dB through the halfbands, with the tracker's window in TIMING and TRACK, its slip loop, amplitude average, transition losses and moment weights.
With the 2^-e weights the standard deviation of the error was 0.43 to 0.48 dB, and with the two-term weights 0.40 to 0.43 dB.
Against fixed losses of 4.5 on each side, the learned losses raised the deviation by at most 0.02 dB and the mean by 0.01 to 0.05 dB, so they are not what makes short frames read high.
A reading is 1.5 dB high when the variance of the frame's moment values falls to 0.71 of its true value, about three standard deviations of the variance with 220 to 290 symbols.
Of the 8,000 modelled frames, 5 read more than 1.5 dB off with the 2^-e weights and 3 with the two-term weights.

On the tracker, 8-byte frames through the halfbands gave the figures below, with ``lane_estimates_ddc`` changed to fixed 8-byte payloads at 10, 12, 14, 15 and 16 dB in a copy of the test outside the project (64 bursts a point and rate, the same bursts for both designs).

.. list-table::
   :header-rows: 1

   * - Moment weights, seed
     - Standard deviation
     - \|mean\| + 3 deviations
     - Bursts outside 1.5 dB, worst error
   * - 2^-e, 1
     - 0.42 to 0.50 dB
     - 1.30 to 1.54 dB, above 1.5 dB at three of the ten points
     - 0 of 640, +1.48 dB
   * - 2^-e, 2
     - 0.42 to 0.54 dB
     - 1.30 to 1.65 dB, above 1.5 dB at two points
     - 0 of 640, +1.46 and -1.50 dB
   * - Two-term, 1
     - 0.37 to 0.47 dB
     - 1.15 to 1.44 dB
     - 0 of 640, +1.27 dB
   * - Two-term, 2
     - 0.36 to 0.50 dB
     - 1.16 to 1.55 dB, above 1.5 dB at one point
     - 1 of 640, +1.55 dB (62.5 symbols/s, 14 dB)

The two-term weights narrow the spread by about a tenth, but with 220 to 290 symbols the estimate cannot keep every 8-byte burst within 1.5 dB, and about one burst in a thousand or two at 10 to 16 dB still reads further off (known issue ``esn0_short_frames``).

Short frames spread further at low Es/N0.
The same copy at 3 to 7.8 dB read 0.25 to 0.31 dB high at 3 dB with a deviation of 0.52 to 0.55 dB, and 3 of 63 bursts at 62.5 symbols/s read more than 1.5 dB high (worst +1.76 dB).
At 5 and 6 dB the mean was within 0.07 dB but \|mean\| + 3 deviations reached 1.52 to 1.59 dB at three of the four points.
At 3 and 5 dB the model puts the share of the learned losses higher, about a tenth of the deviation, because every step of the losses then carries a large residual (known issue ``esn0_short_low``).

The losses are learned from noisy symbols, and each step moves them by 2^-6 of the residual.
Their own noise then adds about 1/64 of the variance of \|Re P_n\| to that of v, whatever the Es/N0, which would pull the estimate down by 0.07 dB.
The squared mean is therefore scaled by 1/64 more than the 33/32 for the amplitude average (below), 67/64 in all.

The fit leaves out what a transition on both sides costs beyond the two single losses, and it learns a loss only while the window stays at one sample.
The slip loop therefore has a leak, so that it holds its sample at high Es/N0.
Without it the accumulator integrates the small timing error left at the best sample until it slips to a neighbouring sample and comes back some 8 transitions later, so that a fifth to a third of the windows sit a whole sample off and a transition inside the window costs up to 1/8 of the symbol.
With a leak of 2^-g, where g is ``timing_gain``, a steady step d settles the accumulator at d x 2^g against the threshold of 2^(g + 4), so it slips only for a mean step above 16, whatever the setting.
A boundary off by x samples gives a timing error of about 32 x at the mean amplitude, so with the dead band of 4 the loop slips once the boundary is about 5/8 of a sample off and then sits about 3/8 of a sample off on the other side.
The margin of 1/8 of a sample on either side keeps a transition that lies halfway between two samples from moving the window back and forth, which mixes the two sides' losses.
The symbol clock's drift of 20 ppm moves the transition by a sample in some 3,000 symbols, which the loop follows with a slip each time the boundary passes 5/8 of a sample.
A boundary a whole sample off gives a step of about 28 and slips after about 13 transitions, against 8 without the leak, and one two samples off after about 5, as before.
On noise alone the leak bounds the accumulator's spread, so noise slips are rarer than with the plain integrator, for which every path reaches the threshold in the end.

Every value is normalised by the amplitude average, whose own noise is 1/31 of the variance of \|Re P\| (a 2^-4 average).
That noise adds the same share to the variance of the normalised values and would pull the estimate down by 0.14 dB at every Es/N0, which the 33/32 of the factor 67/64 removes.

The table gives the error of the Es/N0 in the record, which is the last frame symbol's value, with ``make run-lane_estimates_ddc`` (seed 1, 32 bursts of 8 to 64 bytes per point and rate, through the DDC's halfbands).

.. list-table::
   :header-rows: 1

   * - Es/N0
     - 62.5 symbols/s: mean, standard deviation, worst
     - 1,000 symbols/s: mean, standard deviation, worst
   * - 3 dB
     - +0.33, 0.34, +1.18 dB
     - +0.27, 0.32, +0.83 dB
   * - 7.8 dB
     - -0.03, 0.32, +0.85 dB
     - -0.11, 0.28, -0.74 dB
   * - 12 dB
     - -0.04, 0.31, -0.81 dB
     - -0.07, 0.27, -0.75 dB
   * - 15 dB
     - +0.03, 0.20, -0.46 dB
     - +0.04, 0.28, +0.86 dB
   * - 20 dB
     - -0.02, 0.27, +0.57 dB
     - -0.04, 0.26, -0.72 dB

With the rotated samples rounded down and the loop at the recommended gains in FRAME, the same run read +0.23 and +0.17 dB at 3 dB and between -0.15 and +0.03 dB at the other points.
The 3 dB point now reads about 0.1 dB higher, with the mean plus three standard deviations at 1.34 dB.
With the rounding alone, in a copy of the RTL outside the project that kept ``loop_kp`` and ``loop_ki`` in FRAME, the run read +0.24 and +0.19 dB at 3 dB and within 0.01 dB of the earlier figures at the other points.
The narrower loop therefore raises the low reading, most likely because its smaller phase jitter leaves less spread in \|Re P\|, which had masked part of the estimate's high reading at 3 dB.

The spread comes from the number of symbols in the average, 220 to 290 for an 8-byte payload and about 1,100 for 64 bytes.
On the earlier RTL, two more runs, ``+seed=2 +bursts=60`` and ``+seed=3 +bursts=100`` with ``+max_cycles=3000000000`` and a longer time limit (for example ``make run-lane_estimates_ddc lane_estimates_ddc_TIMEOUT=3000 lane_estimates_ddc_ARGS="+seed=3 +mode=estimates +ddc=1 +bursts=100 +max_cycles=3000000000"``), bring the total to 1,920 bursts, none of them outside 1.5 dB.
At 20 dB their mean error is -0.09 to 0.00 dB and the worst 0.79 dB over 384 bursts.
The tightest point is 3 dB, which reads 0.15 to 0.23 dB high, with the mean plus three standard deviations up to 1.40 dB (62.5 symbols/s, seed 2).
On this RTL the seed 2 run fails at that point, with one burst read 1.51 dB high, the mean 0.30 dB high and the mean plus three standard deviations at 1.52 dB over 59 bursts, while its other points stay at or below 1.33 dB (known issue ``esn0_low_narrow_loop``).
The seed 3 run passes on this RTL, with the 3 dB point 0.28 dB high and the mean plus three standard deviations at most 1.31 dB.
With a fixed 4.5 added for each transition and a slip loop without a leak, the same test read 0.45 dB low at 20 dB, and the error grew with the Es/N0 above it.

``make run-lane_estimates_strong`` sends bursts at 20 to 40 dB through the halfbands (Verification plan, Es/N0 of strong bursts).
With seed 1 (16 bursts a point and rate) and seeds 2 and 3 with 32 bursts (for example ``make run-lane_estimates_strong lane_estimates_strong_TIMEOUT=2400 lane_estimates_strong_ARGS="+seed=2 +mode=strong +ddc=1 +bursts=32 +max_cycles=3000000000"``), every one of the 1,440 bursts read within 1.5 dB of the true value or of full scale, whichever is lower.
At 20 to 24 dB the mean error was -0.22 to +0.03 dB, the standard deviation 0.13 to 0.36 dB and the worst reading 0.88 dB low (62.5 symbols/s, 24 dB, seed 1).
From 26 dB on every reading was 0xFFFF.
The earlier design read 0.97 to 1.20 dB low at 24 dB in this test and had 16 of the 1,440 bursts outside.

AGC gain steps
--------------

The AGC moves the gain of the whole stream by 0.5 dB steps, at most one per power block (1 ms at the reset block length), and the host's GAIN_TARGET or a strong signal in another channel can move it by 20 dB within a burst.
Every value the tracker keeps in raw tap units would then see a step: the prompt sums of the symbol in progress and the amplitude average, which the 2^-4 average takes some 16 symbols to follow.
Until it has, every normalised value is off by the step, and the Es/N0 moments, averaging up to 1,024 symbols, keep that error for the rest of the frame.
Without a correction ``lane_gain_steps`` (below) decodes every burst without a loss of lock, but reads Es/N0 up to 5.6 dB low after a 6 dB step and 11.6 dB low after the 20 dB dip at 1,000 symbols/s and 20 dB.

The tracker therefore brings its raw state to each new gain as the samples bring it.
``taps.gain`` is the gain step in force at the centre of the tap sample, aligned by ``wr_ddc`` to the chain's group delay for the rate, and the symbol state holds the gain its sums are in.

* A sample whose gain differs from the state's, and that does not end a symbol, rescales the prompt (both rails) and the amplitude average by 10^(d / 40) after the sample is added, where d is the difference in steps, and the state takes the new gain.
* The ratio comes from a 33-entry table of round(2^14 x 10^(d / 40)) for d = -16 to 16. A larger difference moves the state by 16 steps (8 dB), and the samples that follow take the rest, 16 steps a sample, so the state always reaches the new gain.
* The products are rounded down. The prompt saturates at +/-2^20, one bit short of its field, so the samples still to come in the symbol cannot overflow it, and the amplitude saturates at 2^22 - 1.
* A sample that ends a symbol leaves the change to the next sample, so the amplitude update of the symbol never meets a rescale.

The sample on which the change is applied counts in the old gain, an error of 1/16 of a step in one symbol.
A change of more than 16 steps leaves the samples until the state has caught up counting in a gain between the two, which costs a few samples of one symbol.
At 62.5 symbols/s and below a tap sample lasts 1 ms or more, so the attack (16 steps a 1 ms block) puts up to 32 steps into one sample, and shorter power blocks put more.
The early, late and boundary sums stay in raw units, because a step between their samples only bends one timing error by a share of a step, which the slip accumulator absorbs.

Limiting how fast the gain moves was the other choice.
A ramp of x per symbol leaves the amplitude average about 16 x behind, so at 20 dB, where the normalised amplitude spreads by 7 %, the ramp would have to stay well below one 0.5 dB step in 16 symbols.
The gain is common to all channels, so the slowest rate would set the limit, and at 31.25 symbols/s even one step per 16 symbols takes 20 s for 20 dB.
The AGC could then no longer follow a strong signal that comes and goes.
The correction costs three two-stage multipliers (17 x 22, 17 x 22 and 17 x 23 bits), the table, 7 bits of symbol state per channel and the gain history in ``wr_ddc``.

``lane_gain_steps`` passes bursts through the DDC's halfbands and applies the AGC's steps to signal and noise alike, spread by the same filter response, so the true Es/N0 does not change.
Each burst runs one profile inside its frame, at least 32 symbols from either end: 12 steps up (+6 dB), 12 steps down (-6 dB), or 40 steps down and 40 back up (-20 dB and back), one step per 1 ms, beside bursts without steps.
It runs 8 bursts of 16 to 64 bytes for every rate, profile and Es/N0 of 3, 7.8, 12 and 20 dB, and checks that every burst that found its sync word decodes without a loss of lock, that every Es/N0 is within 1.5 dB, every frequency within 2 Hz + 1 % of the symbol rate, and the uncoded BER at 7.8 dB at most 1e-3.
The table gives the worst Es/N0 error at 20 dB, where the steps cost most, with ``make run-lane_gain_steps`` before and after the correction.
The 31.25 symbols/s column adds ``+slow=1 +max_cycles=1500000000`` to the test's arguments with ``lane_gain_steps_TIMEOUT=2400``.

.. list-table::
   :header-rows: 1

   * - Profile
     - 62.5 symbols/s, before
     - 62.5 symbols/s, after
     - 1,000 symbols/s, before
     - 1,000 symbols/s, after
     - 31.25 symbols/s, after
   * - No steps
     - -1.13 dB
     - -1.13 dB
     - -0.57 dB
     - -0.57 dB
     - -1.16 dB
   * - +6 dB
     - -5.58 dB
     - -0.95 dB
     - -5.60 dB
     - -0.70 dB
     - -0.94 dB
   * - -6 dB
     - -4.73 dB
     - -1.15 dB
     - -3.85 dB
     - -0.72 dB
     - -1.04 dB
   * - -20 dB and back
     - -4.12 dB
     - -1.00 dB
     - -11.61 dB
     - -0.86 dB
     - -0.75 dB

Before the correction the dip also failed at 1,000 symbols/s and 7.8 and 12 dB (worst -2.94 and -5.28 dB).
After it every cell passes, every burst decodes with no loss of lock, and the uncoded BER at 7.8 dB stays between 1.3e-4 and 8e-4.
The table was measured before the slip loop's leak and the learned transition losses.
With them and the two-term moment weights, the worst error at 20 dB for no steps, +6 dB, -6 dB and the dip is -0.50, -0.35, -0.41 and -0.81 dB at 62.5 symbols/s and +0.43, +0.33, -0.24 and -0.42 dB at 1,000 symbols/s, every burst decodes with no loss of lock, and the uncoded BER at 7.8 dB stays at or below 7.4e-4 (``make run-lane_gain_steps``).
With the narrow loop in FRAME and the rounded rotated samples the same figures are -0.50, -0.31, -0.41 and -0.77 dB and +0.43, +0.38, -0.24 and -0.41 dB, again with every burst decoded, no loss of lock and a BER at or below 7.4e-4.

Two more lane tests take the tap gain from a copy of the DDC's gain history (``wr_ddc_gain``) for each channel, fed with the channel's own channelizer frames, so the gain reaches the tracker as the chain delivers it.
They run with ``FULL=1`` and are outside CI.
They check what ``lane_gain_steps`` checks, and each also checks that its stimulus reaches the case it is there for.

* ``lane_gain_attack`` runs 8 bursts a cell at 62.5 and 31.25 symbols/s with the attack after a 24 dB rise (16 steps in each of three 1 ms blocks, held for 16 blocks and released one step a block) and with a change of 17 to 48 steps made of pieces of at most 16 steps within a quarter of a tap sample. At 31.25 symbols/s the attack puts 32 steps into one tap sample, and the other profile up to 48 at both rates. Bursts without steps run beside them.
* ``lane_gain_short_blocks`` runs 6 bursts a cell at 125, 62.5 and 31.25 symbols/s with power blocks of 256 samples (16 frames): 12 steps up and the -20 dB dip, one step a block, and the attack and release above, so that up to 33 changes fall within 512 frames.

``+history=0`` gives the tap the exact gain instead of the history's answer, which separates the history's share of an error from the tracker's.
The release RTL applied a change of more than 16 steps in one tap sample as 16 steps (8 dB) and left the rest to the amplitude average, which takes about 16 symbols to follow, and both tests failed on it.
This RTL moves the gain state by 16 steps a sample and finishes the rest on the following samples, as described above (three pipeline registers and one 7-bit add in ``wr_trk_gain``).
The table gives the worst Es/N0 error at 20 dB with seed 1 on both.

.. list-table::
   :header-rows: 1

   * - Test, rate and profile
     - Release RTL
     - This RTL
   * - ``lane_gain_attack``, 62.5 symbols/s, no steps
     - -0.86 dB
     - -0.86 dB
   * - ``lane_gain_attack``, 62.5 symbols/s, 17 to 48 steps
     - -6.44 dB
     - -0.87 dB
   * - ``lane_gain_attack``, 31.25 symbols/s, attack in 1 ms blocks
     - -5.07 dB
     - -1.03 dB
   * - ``lane_gain_attack``, 31.25 symbols/s, 17 to 48 steps
     - -4.36 dB
     - -0.57 dB
   * - ``lane_gain_short_blocks``, 125 symbols/s, attack and release
     - -6.50 dB
     - -1.09 dB
   * - ``lane_gain_short_blocks``, 62.5 symbols/s, attack and release
     - -10.94 dB
     - -1.01 dB
   * - ``lane_gain_short_blocks``, 31.25 symbols/s, attack and release
     - -7.28 dB
     - -0.76 dB
   * - ``lane_gain_short_blocks``, 62.5 symbols/s, -20 dB dip
     - -1.56 dB
     - -1.56 dB

In both tests every burst that found its sync word decoded with no loss of lock, so only the Es/N0 estimate misses.
``lane_gain_attack`` takes 99,264,230 cycles and ``lane_gain_short_blocks`` 143,810,133, about 3 and 5 minutes under the default simulator.
On this RTL ``lane_gain_attack`` passes (``make FULL=1 run-lane_gain_attack``), and ``lane_gain_short_blocks`` still fails with seed 1 on the dip at 62.5 symbols/s, where the history applies the oldest steps early, and on the uncoded BER of the dip cells at 125 and 31.25 symbols/s, as the known issues describe.

Combining two lanes
-------------------

For a combined channel (``cfg.antenna`` = ``ANTENNA_COMBINED``) the tracker derotates lane 1 with the channel's one loop oscillator, in the same slot as lane 0, and forms its prompt, early and late sums in lockstep with lane 0's counters.
The early, late and boundary sums of both lanes keep their quadrature parts.
At a symbol end the weighted sum z = w_0 P_0 + w_1 P_1 takes the place of the prompt, and Re(w_0 B_0 + w_1 B_1) takes the place of the boundary sum, so early and late are combined coherently with the same weights.
The carrier loop, the timing loop, the amplitude average, the lock detector, the Es/N0 moments and the soft symbols then run on them unchanged.
A channel in the A or B setting runs lane 0 alone, bit for bit as the single-antenna tracker, and lane 1's registers and memories are enabled only in slots of combined channels.

``wr_trk_combine`` works at symbol rate.
After each symbol end of a combined channel it updates the channel's estimates with the symbol and writes the weights for the channel's next symbol, which the pipeline reads at that symbol's end.
The rules below are exact, and ``dv/trk/trk_combine_model.h`` follows them bit for bit.
All quantities are in prompt units, the sum of 16 tap samples, of the lane's own antenna.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Quantity
     - Rule
   * - Estimate h_i
     - Average of d P_i, where d is +1 or -1 by the combined decision. The first symbol after a restart sets h_i. Each later symbol moves h_i by (d P_i - h_i) / 2^s, rounded to nearest, with s = min(floor(log2(n + 1)), ``combine_span`` + 4) and n the symbols since the restart, so the average is a running mean at first and exponential over 2^(``combine_span`` + 4) symbols later. h_i keeps 12 fraction bits.
   * - Magnitude of h_i
     - In a symbol of FRAME whose step has s = ``combine_span`` + 4, three quarters of the step's part along h_i are taken back out, so that the magnitude of h_i averages over four times the span while its phase follows at the span. With D the change of h_i by the step and (C, S) the unit phasor of h_i before the step, where C and S are 2^15 times its cosine and sine from the quarter-wave table at its angle (found as for a reference change), q = (D_re C + D_im S) >> 15 and h_i decreases by ((3q C) >> 17, (3q S) >> 17), all rounded down. An estimate below the minimum before the step keeps the whole step, and so does every step in TIMING and TRACK.
   * - Variance var_i
     - Average of \|d P_i - h_i\|^2 with h_i before the update, from the second symbol after a restart, with s = min(floor(log2 n), ``combine_span`` + 4). The error is taken in whole prompt units, its square saturates at 2^46 - 1, and var_i keeps 4 fraction bits.
   * - Restart
     - Both lanes at the channel's first symbol after a ``first`` slot in TIMING, and lane 1 at the first symbol it is present after an absence. Lane 1 is absent in a symbol when any of its tap samples had ``lane1_valid`` clear, and its samples are then taken as zero. While it is absent its estimates are held.
   * - Weighted lane
     - At least 8 symbols since the restart, present in the symbol, and both minimums met: \|h_i\| >= 4 (a quarter LSB a tap sample), with \|h\| taken as max + min/2 of the rails, and var_i >= 4. Otherwise the lane's weight is zero.
   * - S_i
     - \|h_i\|^2 / max(var_i, \|h_i\|^2 / 4,096) through the reciprocal table, with 8 fraction bits, and 0 for a lane without weight. The floor limits S_i to 4,096 (36 dB), so a noise-free lane cannot overflow the sum.
   * - Reference
     - Lane 0 after a restart. It changes to the other lane when that lane is weighted and either the reference is not or S_other > 2 S_ref, about 3 dB of hysteresis. The change takes effect at the next symbol end, where the loop phase advances by the angle between the two estimates (from a 257-entry first-octant arctangent table, in 1/1,024 cycle, taken as 0 for an estimate below the minimum), both estimates turn back by the same angle, and the boundary sum that straddles the turn is not used for timing. The combined prompt therefore keeps its phase.
   * - Weights
     - w_i = conj(h_i) u / (v_i (S_0 + S_1)) x 2^15, with v_i the variance floored as for S_i and u = h_ref / (max + min/2 of h_ref), or 1 when h_ref is below the minimum. z then reads about 2^15 at the reference's phase, with a noise of 2^15 / sqrt(S_0 + S_1). Dividing by S_0 + S_1 keeps the amplitude of z steady while the estimates move, because the Es/N0 moments would count every change of that amplitude as noise. Both weights are held as 17-bit mantissas with one offset, the larger weight's, and the smaller mantissa is shifted down to it.
   * - Combined prompt
     - The weighted sum at the prompt's scale, (z << 4) >>> offset, saturates at +/-(2^21 - 1) before its \|Re\| and its magnitude are taken for the amplitude average. The normalisation for the loop, the lock detector, the moments and the soft symbol takes z itself with its offset and saturates only its 12-bit result, as for lane 0. The limit is 2^6 above the mean amplitude of 2^15 and is reached only when a lane's prompt is far above its estimate, such as after a sudden rise of a faded lane.
   * - Amplitude
     - The weighted sum is in no antenna's units, so no AGC step rescales its amplitude average. When a channel goes from lane 0 alone to the weighted sum, the amplitude average restarts at 2^15, and on the way back from the symbol's own magnitude.
   * - Gain
     - Each lane's prompt follows its own antenna's gain steps (``gain`` and ``lane1_gain``) as lane 0's always has. At each update h_i is rescaled by 10^(d/40) and var_i by 10^(d/20) to the gain of the lane's prompt, at most 16 steps an update, so the weights follow each lane's raw units. The word holds the gain G_i that each lane's estimates were in when its weights were formed.
   * - Weight scaling
     - At a symbol end each weight is brought to the gain that its lane's prompt is in, so a step inside the symbol does not leave the symbol weighted for the old gain. With e_i the gain of lane i's symbol state after the channel's previous tap (the prompt's gain at the symbol end, because a sample that ends a symbol leaves its own change to the next sample) and d_i = e_i - G_i limited to +/-16, each rail becomes w_i' = (w_i x T(-d_i)) >> 14, rounded down, where T(k) = round(2^14 x 10^(k/40)) is the gain-ratio table. w_i' is 19 bits wide and equals w_i when d_i = 0. The weighted sums, B share and the rest of the word are unchanged.
   * - B share
     - round(256 x A_1 / (A_0 + A_1)) through the reciprocal table (within 2 %), where A_i is S_i averaged over the symbols since lane 1 last took weight, by about 1 / (n + 1) and at least 1/256 a symbol (10 fraction bits). It reads 255 when lane 1 alone is weighted and 0 when lane 1 has no weight or is absent in the symbol, 0 in the A setting and 255 in the B setting. A symbol carries the share from the estimates before it, as it carries the Es/N0.

The weights are divided by S_0 + S_1, which comes from \|h_i\|^2, so the amplitude of z follows every error of the estimates' magnitudes, and the Es/N0 moments count that as noise.
With every part of h_i averaged over 16 symbols (``combine_span`` 0) the combined Es/N0 read 0.15 to 0.45 dB further below the sum of the antennas' than A alone reads below its own, and the gap shrank with a longer span (0.43, 0.28 and 0.15 dB at 0 dB on each antenna for ``combine_span`` 0, 1 and 2).
A longer span for the whole estimate is no cure, because the phase must follow an antenna that turns against the other, and because the longer spans lost more bursts in acquisition at 0 dB on each antenna.
The magnitude therefore takes four times the span in FRAME only, which raised the mean reading of ``make run-lane_combined_esn0`` (seed 1, 8 bursts a cell) by 0.08 to 0.20 dB in every cell and lost the same bursts in acquisition at 0 dB on each antenna.

S_i follows each lane over only 2^(``combine_span`` + 4) symbols, which is why B share takes the longer average.
Taken from the S_i of one symbol, the B share of the worst of the 32 bursts of ``trk_combine_antiphase`` (5 dB a lane, ``combine_span`` 1) was 43 counts off at the end of the frame, against the record's tolerance of 32, and with the average it is 24 counts off.
The average follows a change of the antennas' levels within about 256 symbols.
A step of more than 16 steps within one symbol leaves the weights scaled by 16 steps, and the estimates follow the rest at 16 steps an update.
The weight scaling costs four 17 x 17 two-stage multipliers, two copies of the gain-ratio table and 896 flops for the lane gains and the gains in the word, which the implementation figures (under Memories) include.
While lane 1 is absent, the weighted sum carries lane 0 alone at the same amplitude, so the moments take those symbols with lane 0's larger noise.
The Es/N0 of a burst whose lane 1 was absent for part of the frame is therefore the inverse of the mean of 1 / Es/N0 over its symbols, as the interface specification gives it (Records), and lies between the two lanes' sum and lane 0's own.

The combiner takes up to 80 cycles for a symbol, from a queue of 32 symbol ends, so its word is written at most about 2,600 cycles after the symbol end.
The channel's next symbol end comes at least 14 tap samples later.
Six of the 80 cycles load the channel's estimates, a pair of words a cycle (Combiner state, under Memories).
The pipeline reads the word at each tap of a combined channel and, to avoid a collision on the memory, the combiner holds its write for a cycle in which the pipeline reads the same channel.

Channel settings
----------------

.. list-table::
   :header-rows: 1

   * - Field
     - Recommended
     - Effect
   * - ``loop_kp``
     - 5
     - Proportional gain 0.196. With ``loop_ki`` = 9 the loop has a noise bandwidth of about 0.065 of the symbol rate and a damping of 0.9, and pulls in the residual carrier of the search (0.25 bin RMS, up to 0.03 cycles per symbol) within the preamble. In FRAME the frame's gains halve the bandwidth.
   * - ``loop_ki``
     - 9
     - Integral gain 0.0123. Each step down doubles the integral gain.
   * - ``timing_gain``
     - 4
     - Slip threshold 256 and a leak of 1/16 a transition, so the loop slips once the boundary is about 5/8 of a sample off, about 13 transitions after a whole sample of timing error. Lower values average fewer transitions and slip on noise, higher values recover more slowly from a boundary that is off by a sample or more.
   * - ``lock_windows``
     - 4
     - Loss of lock four to five windows (128 to 160 symbols) after the carrier is lost, later if a window of noise passes by chance. Fewer windows report sooner but raise the chance of a false report near 3 dB.

Narrow loop in FRAME
~~~~~~~~~~~~~~~~~~~~

Near 3 dB a loop with a noise bandwidth of about 0.065 of the symbol rate slips by half a cycle now and then, and the decisions stay inverted until it slips back.
The preamble's pull-in needs that bandwidth, but the frame does not, because the loop has settled by the sync word.
A symbol that ends in a FRAME slot therefore runs the loop at ``loop_kp`` + 1 and ``loop_ki`` + 2, which halves the bandwidth and keeps the damping.
The slot's state decides, so a symbol in progress when the channel enters FRAME takes the frame's gains at its end, and the first symbol after the sync word is the first one to use them.

The table compares the loop at the recommended gains throughout with the loop narrowed in FRAME, both taken from the bench before the tracker narrowed the loop itself.
It comes from ``lane_combined_low`` with A alone at 3.0 dB beside the combined bursts at 0 dB on each antenna, seeds 2 to 4, in a copy of the test outside the project.

.. list-table::
   :header-rows: 1

   * - Loop in FRAME
     - Combined frames with an inverted stretch of 8 or more
     - Frames of A alone at 3.0 dB with one
     - Uncoded BER, combined
     - Uncoded BER, A alone at 3.0 dB
   * - Recommended gains
     - 3 of 168
     - 5 of 190
     - 3.0e-2 to 5.1e-2
     - 2.8e-2 to 6.2e-2
   * - Narrowed
     - 0 of 168
     - 1 of 190
     - 2.8e-2 to 3.0e-2
     - 2.6e-2 to 4.3e-2

The combined frames slip no more often than a single antenna at the same Es/N0.
Their stretches began 40 to 1,090 symbols into the frame, long after the weights had settled, and the frame of seed 2 that failed the test saw no change of reference, so neither the combiner's error on the weighted sum nor its early weights cause them.

On the tracker, ``make run-lane_combined_low`` with seeds 1 and 2 gave no frame with an inverted stretch in any cell, and no run of more than 3 wrong decisions.
On the same stimulus, the tracker with the recommended gains in FRAME and the rotated samples rounded down held a stretch of 132 in one combined frame at 1,000 symbols/s with seed 1.

.. list-table::
   :header-rows: 1

   * - Combined at 0 dB on each antenna, seed
     - Uncoded BER, earlier RTL
     - Uncoded BER, this RTL
   * - 62.5 symbols/s, 1
     - 3.1e-2
     - 2.9e-2
   * - 1,000 symbols/s, 1
     - 5.5e-2
     - 2.9e-2
   * - 62.5 symbols/s, 2
     - 2.8e-2
     - 2.6e-2
   * - 1,000 symbols/s, 2
     - 3.0e-2
     - 2.8e-2

Both designs lose the same five bursts before FRAME, so the test still fails on them (known issue ``lane_combined_low``).
``lane_ber``, ``lane_lock`` and the estimate tests pass with the figures under Measured results.

The narrow loop follows a drifting carrier less closely.
A drift of R rad/symbol^2 leaves the phase R / (2 pi 2^-ki) behind and w lagging the carrier by 2^(ki - kp) R rad/symbol, since w alone goes into the loop word.
With the frame's gains the phase lag grows fourfold and the frequency lag doubles, and the interface specification (Carrier tracking) gives both in Hz/s.
The lane tests run no carrier drift, so a copy of ``lane_estimates`` outside the project added one, with a phase lag of about 0.2 rad at both rates (100 Hz/s at 1,000 symbols/s and 0.39 Hz/s at 62.5 symbols/s, seed 1).
Every frequency at the end of the frame stayed within the record's tolerance, the worst 3.8 Hz at 1,000 symbols/s and 0.28 Hz at 62.5 symbols/s, against 2.1 and 0.11 Hz without drift.
Every Es/N0 stayed within 1.5 dB, with the mean error 0.1 to 0.3 dB lower than without drift, and 319 of the 320 bursts decoded.
With a lag of about 0.55 rad at both rates (256 Hz/s and 1 Hz/s) the frequencies still met the tolerance, the worst 8.9 Hz and 0.56 Hz as the lag formula gives, but every point read 1.05 to 1.20 dB low on average, 17 of the run's checks failed, and only 3 of 32 bursts at 3 dB decoded at each rate.
The recommended gains would leave a lag of about 0.13 rad at that drift, but the earlier RTL was not run on it (known issue ``trk_frame_loop_drift``).

Measured results
----------------

All figures come from the tracking-lane tests on the narrow loop in FRAME and the rounded rotated samples, with the recommended settings, a residual carrier of 0.25 bin RMS, a random phase, a symbol clock within +/-20 ppm, tap noise from 60 to 3,000 steps RMS and payloads of 8 to 64 bytes.
Each figure was measured by ``make run-NAME`` for the test named beside it, with the test's own arguments unless the row gives others.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
     - 62.5 symbols/s
     - 1,000 symbols/s
   * - ``lane_ber``
     - Uncoded BER at Es/N0 = 7.8 dB, over 50,000 symbols (theory at 7.8 dB: 2.6e-4, target 1e-3)
     - 2.8e-4
     - 2.4e-4
   * - ``lane_estimates``
     - Worst Es/N0 error at 3, 7.8, 12, 15 and 20 dB, 32 bursts per point (tolerance 1.5 dB)
     - 1.17 dB
     - 0.92 dB
   * - ``lane_estimates``
     - Worst loop frequency error at the end of the frame, same run (tolerance 2 Hz + 1 % of the symbol rate)
     - 0.11 Hz
     - 2.1 Hz
   * - ``lane_estimates_ddc``
     - Worst Es/N0 error as above, bursts through the DDC's halfbands
     - 1.18 dB
     - 0.86 dB
   * - ``lane_estimates_strong``
     - Readings more than 1.5 dB from the true value or full scale, whichever is lower, at 20 to 40 dB, 16 bursts per point
     - 0 of 144
     - 0 of 144
   * - ``lane_lock``
     - Faded bursts reporting loss of lock within 192 symbols, steady bursts with no report
     - 16 of 16 (worst 151 symbols), 16 of 16 (both rates together)
     -

Pipeline and cycle budget
-------------------------

.. list-table::
   :header-rows: 1

   * - Cycle after the tap
     - Work
   * - 0
     - Decode the token and update the channel flags. Read the oscillator, and for a combined channel the combiner's word and the lanes' gains.
   * - 1
     - Address the cosine table; a fresh channel takes phase and frequency zero. Look up the ratio of each lane's gain to its weights' gain.
   * - 2, 3
     - Multiply by cosine and sine (two stages), for lane 1 too. Read the symbol state and the moments, and for a combined channel lane 1's state. Scale the four weights by their ratios (two stages).
   * - 3
     - Start or retime the channel as its state leaves the RAM.
   * - 4
     - Add the rotated samples to the prompt, early and late sums; find the symbol end. Look up the ratio of a gain change. At a symbol end of a combined channel, take the weights and restart the amplitude when the scale changes.
   * - 5, 6
     - Rescale the prompts and the amplitude for a gain change (two stages). Weigh the two lanes (two stages).
   * - 6
     - Hand a combined channel's symbol end to the combiner.
   * - 5
     - Reciprocal of the amplitude; square the first moment.
   * - 6, 7
     - Normalise the prompt and the boundary sum (two stages).
   * - 7
     - Variance of v and its reciprocal; scale the squared mean by 67/64. Take the rescaled prompt and amplitude into the symbol state.
   * - 8
     - Saturate the normalised values. Write lane 1's state and the lanes' gains.
   * - 9
     - Loop filter, slip, amplitude, lock detector, soft symbol, transition losses, first moment; square the moment value (two stages). Turn the loop at a change of the reference lane.
   * - 10
     - Write the oscillator and the symbol state; queue an event; form Es/N0.
   * - 11
     - Send the symbol; write the moments.

The channel's context is written back at most 11 cycles after its tap, far inside the 1,088 cycles before the channel's next tap, for combined channels as for the others.
The weighted sum fills the two stages in which the prompt waited for the amplitude's reciprocal, so a symbol and an event leave the unit in the same cycle as in the single-antenna tracker.
The checker asserts that no tap arrives while its channel's update is in flight.
Every multiply is split over two register stages.

Modules
-------

``wr_trk`` holds the unit's ports, the channel flags, the tap's stage 1, the tag and valid bits of every stage, the symbol step of stage 9 and the output.
The work of the stages is shared with the modules below, which take the types and widths of ``wr_trk_pkg`` on named ports.

.. list-table::
   :header-rows: 1

   * - Module
     - Cycles
     - Work
   * - ``wr_trk_sample``
     - 1 to 4
     - Oscillator, symbol state and moments memories, start and retime of a channel, and the rotator and sums below.
   * - ``wr_trk_rotator``
     - 1 to 3
     - Cosine table and complex multiply, inside ``wr_trk_sample`` and ``wr_trk_lane1``.
   * - ``wr_trk_accum``
     - 4
     - Prompt, early, late and boundary sums, symbol end and the amplitude to use.
   * - ``wr_trk_normalise``
     - 4 to 8
     - Gain steps of the prompt and the amplitude (``wr_trk_gain``), and the reciprocal of the amplitude and the normalisation of the prompt and the boundary sum (``wr_trk_recip``, ``wr_trk_scale``).
   * - ``wr_trk_loop``
     - 9
     - Carrier loop, timing slip, decision, amplitude average and soft symbol.
   * - ``wr_trk_lock``
     - 9
     - Lock windows and the loss-of-lock report.
   * - ``wr_trk_moments``
     - 9 to 11
     - Transition losses and the first and second Es/N0 moments.
   * - ``wr_trk_esn0``
     - 5 to 10
     - Variance of v, its reciprocal and the Es/N0 ratio.
   * - ``wr_trk_lane1``, ``wr_trk_accum1``
     - 1 to 8
     - Lane 1's sample, rotator, sums, state memories and gain steps (a second ``wr_trk_gain``).
   * - ``wr_trk_join``
     - 0 to 10
     - The combiner's word and its scaling to the lanes' gains at a symbol end, the amplitude restart, the choice between lane 0 and the weighted sums, the hand-over to the combiner and the turn and B share that travel to the loop and the output.
   * - ``wr_trk_weigh``
     - 4 to 6
     - Weighted sums of the prompts and boundary sums, inside ``wr_trk_join``.
   * - ``wr_trk_combine``, ``wr_trk_combine_math``
     - after 6
     - The combiner: queue and the steps of an update, and the four shared multipliers, two reciprocals, tables and operand selection that the steps use.
   * - ``wr_trk_combine_memories``
     - after 6
     - The combiner state with its load and store of word pairs, and the combiner word without its fixed restart amplitude.

``wr_trk_accum``, ``wr_trk_accum1``, ``wr_trk_loop`` and ``wr_trk_lock`` hold no registers.
``wr_trk_loop`` changes no lock field, so ``wr_trk_lock`` takes the loop's next state and adds its own fields to it.

Memories
--------

Every memory but the two queues is a ``wr_ram_2p`` with one read port and one write port, except the combiner state, whose two ports both read during a load and both write during a store.
The RAM wrapper keeps an array of up to 4,096 bits in flops and builds a larger one from the dual-port SRAM macros that cover it in the least area, here of 256 x 32 and 512 x 32 bits.
The pipeline must read a channel's symbol state and lane 1's state whole in one cycle, because a tap can arrive in every cycle, so their macros are set by their width.
The combiner works at symbol rate and reads its state over several cycles from one deeper macro.

.. list-table::
   :header-rows: 1

   * - Memory
     - Depth x width
     - Storage
     - Contents
   * - Oscillator
     - 32 x 64
     - Flops
     - Loop phase and frequency.
   * - Symbol state
     - 32 x 223
     - 7 macros of 256 x 32
     - Sample counters, prompt, early, late and boundary sums, decision, amplitude, timing accumulator, lock windows, the gain step that the sums and the amplitude are in, and for a combined channel whether the amplitude is in units of S and whether the loop has just turned.
   * - Lane 1 state
     - 32 x 144
     - 5 macros of 256 x 32
     - Lane 1's prompt, the early sums of lane 1 and the quadrature early sum of lane 0, and one shared field for each of lane 1's late and boundary sums.
   * - Lane 1 side state
     - 32 x 28
     - Flops
     - The shared field of lane 0's quadrature late and boundary sums, lane 1's absence in the symbol and its gain step.
   * - Combiner state
     - 512 x 32
     - 1 macro of 512 x 32
     - For each channel, in 12 of a block of 16 words: estimates, variances, their counts and gains, the reference lane, a pending change, and the averaged S of both lanes for B share with their count.
   * - Combiner word
     - 32 x 108
     - Flops
     - Weights and their offset, the gains they are in, the pending turn and the B share of the next symbol.
   * - Lane gains
     - 32 x 14
     - Flops
     - The gain of each lane's symbol state after a combined channel's last tap, written with lane 1's state.
   * - Combiner queue
     - 32 x 113
     - ``wr_fifo``
     - Symbol ends waiting for the combiner.
   * - Moments
     - 32 x 119
     - Flops
     - Es/N0 moments, their count, the two transition losses, and the previous symbol's \|Re P_n\| and transition.
   * - Event queue
     - 32 x 37
     - ``wr_fifo``
     - Events waiting for ``wr_ctx``.

``wr_trk_tables.py`` generates the cosine, reciprocal, gain-ratio, power-ratio and arctangent tables (``wr_trk_cosine_rom.sv``, ``wr_trk_recip_rom.sv``, ``wr_trk_gain_rom.sv``, ``wr_trk_power_rom.sv``, ``wr_trk_arctan_rom.sv``).
Run ``python3 rtl/wr_trk/wr_trk_tables.py`` after you change it.

A channel reports loss of lock once per burst, so the event queue of 32 entries never overflows, whatever ``events.ready`` does.
A channel has at most one symbol end in the combiner's queue, so that queue never overflows either, which the checker asserts.

Shared late and boundary fields
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A late sum is complete after the second sample of a symbol and is read only at the third, where it forms the boundary sum.
The boundary sum is then read only at the symbol end.
Lane 1's memories therefore keep one field for each late and boundary pair (lane 1's two rails and lane 0's quadrature rail).
Lane 1's state takes its stored form as it leaves stage 4, with the late sums when the sample was the first or second of its symbol (count 0 or 1) and the boundary sums otherwise, and the read at stage 3 gives the stored field to both sums.
A retime can set the count to any sample of the symbol, so the first late or boundary sum after it can come from a stale field.
That symbol is partial and does not reach the loop, and the next symbol forms its own boundary sum before its end, so no symbol or event depends on the stale value.
Lane 0's symbol state keeps its three sums apart, because sharing them would not save a macro.

Combiner state
~~~~~~~~~~~~~~

The 369 bits of a channel's estimates are held as six pairs of 32-bit words, pair p in words 2p and 2p + 1 of the channel's block of 16, with the first pair holding the most significant bits.
When an entry leaves the queue, both ports read the first pair, and in each of the next five cycles of the load they read the next pair while the last one is shifted into the working registers.
The restart of both lanes on a burst's first symbol and of lane 1 after an absence are applied as the sixth pair arrives, and the update's steps follow.
The estimates do not change after the decision on the reference lane, so both ports write the six pairs in the first six cycles of the weights' steps, and the word is written in the update's last step.
The combiner reads a channel's estimates only after its own previous store has ended, so a load never meets a store.
A reset during a store leaves a channel with some new and some old words, which no later update reads, because the channel's next symbol restarts its estimates.
The combiner word stores no restart amplitude, which is always 2^15, so its 108 bits stay in flops.

Implementation figures
~~~~~~~~~~~~~~~~~~~~~~

With ``make synth DESIGN=wr_trk DESIGN_LIST=syn/blocks/wr_trk.f`` the tracker has 218,528 cells, 27,834 of them registers, and 13 SRAM macros (twelve of 256 x 32 bits and one of 512 x 32 bits) in a cell area of 4.46 mm^2.
The timing estimate meets the 12.5 ns clock by 0.14 ns, on a path from the rotator through the prompt's sum into the first stage of the weighted sums.
The same command on commit 255ba97, which kept lane 1's state and the combiner's state whole in one word a channel, gave 200,171 cells, 23,946 registers and 32 macros of 256 x 32 bits in a cell area of 5.90 mm^2, with 0.02 ns to spare on a path of the combiner.
Most of the added registers are the combiner word's 3,456 flops, which took five macros while the word was 130 bits wide, and the 896 of lane 1's side state.
Synthesis keeps no register of the Es/N0 product below bit 8, because those bits are shifted out before the shift by the variance's exponent.
The single-antenna tracker had 58,776 cells, 12,364 registers and 7 macros.
The layout and the equivalence check have not been run on this RTL.
Rounding the rotated samples to nearest adds a constant to both adders of the rotator, on the path that sets the timing estimate above, and synthesis has not been run on it.
The two-term moment weights add a second shifter and adder to the step of each moment and carry a 2-bit weight code through stages 10 and 11, with no change to the memory, and synthesis has not been run on them either.

Verification
------------

``trk_unit`` drives 32 channel contexts with 34-cycle slots and with back-to-back pulses, with one, two or four slots per tracking sample, bursts from -3 to 30 dB with residual carriers up to four bins and clock offsets up to 200 ppm, correct and wrong boundaries, fades, random and extreme signal levels, AGC gain steps of one step now and then and rare jumps of up to 40 steps, restarts and aborts, event backpressure, and resets in mid-traffic followed by a slot in the first cycle after reset.
Every symbol and event must match a C++ model of this page bit for bit.
The models in ``dv/lane/lane_model.h`` and ``dv/trk/trk_combine_model.h`` round the rotated samples to nearest and run the loop at the frame's gains from the first FRAME symbol, and the combiner's scenario tests enter FRAME at the sync word, so the narrow loop runs in them.
``trk_long`` runs the same test with half of the bursts given frames of over 1,100 symbols and no restart, abort or fade, so that the moments reach their 1,024-symbol average.
``lane_ber``, ``lane_lock``, ``lane_estimates`` and ``lane_r1`` run the tracker behind ``wr_tsrch`` and measure the figures above.
``lane_estimates_ddc`` repeats ``lane_estimates`` on bursts passed through the step response of the DDC's halfbands for the burst's rate, as the tracker sees them in the block.
Both estimate tests check every burst against the 1.5 dB tolerance and, at every point, the mean error plus three standard deviations against the same tolerance.
``lane_gain_steps`` runs AGC steps in the middle of the frame, as described under AGC gain steps.

The combiner's tests run ``tb_trk_comb``, which adds lane 1's tap fields, the ANTENNA setting and ``combine_span`` to the flat ports, and check every symbol, B share and event against ``dv/trk/trk_combine_model.h``, a C++ model of this page with the combiner.
Each takes 10 to 25 s of one core, and their shared build a few seconds.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and checks
   * - ``trk_combine``
     - 32 channels in the A, B and combined settings with both lanes up to full scale, independent levels, phases, offsets, fades and AGC gains on the two antennas, lane 1 absent for stretches or all zero, every ``combine_span``, restarts, aborts, back-to-back pulses and a reset. It checks that the stimulus reached symbols with both lanes weighted, reference changes, absences, restarts of lane 1 and lanes below the minimum.
   * - ``trk_combine_switch``
     - Lane 0 at 12 dB and lane 1 at 8 dB, lane 0 fading out 250 to 350 symbols into the burst. Every burst must change its reference, find its sync word and show no 32-symbol window after it with half of its decisions inverted, at an uncoded BER of at most 1e-3.
   * - ``trk_combine_antiphase``
     - Both lanes at 5 dB, their relative phase turning through a full cycle over 700 symbols. The same checks without the reference change, and B share within 32 of the true share at the end of the frame.
   * - ``trk_combine_absent``
     - Lane 0 at 6 dB and lane 1 at 9 dB, lane 1 absent for 20 to 80 symbols in mid-frame. B share must read 0 on every symbol with lane 1 absent, above 0 again once lane 1 has returned and within 32 of the true share at the end of the frame, and lane 1 must restart after every absence.
   * - ``trk_combine_dead``
     - Lane 0 at 8.3 dB and lane 1 carrying noise only, 13 dB above lane 0's with 26 more gain steps. The uncoded BER must stay at most 1e-3, the mean B share below 16 and the Es/N0 within 1.5 dB of lane 0's.

With seed 1 (``make run-NAME``) they gave the figures below on the RTL before the weight scaling and the magnitude average, when the model still matched it.
The tests now differ from the model until it follows this page.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Result
   * - ``trk_combine``
     - 11,911 symbols and 24 events equal to the model, 6,887 symbols with both lanes weighted, 40 reference changes, 342 symbols with lane 1 absent, 17 restarts of lane 1, 851 lane updates below the minimum.
   * - ``trk_combine_switch``
     - 32 of 32 bursts changed their reference, BER 3.2e-4 over 18,816 symbols, no inverted window, worst Es/N0 error +1.02 dB against lane 1's 8 dB.
   * - ``trk_combine_antiphase``
     - BER 4.3e-4, no inverted window, B share at the end of every frame within 24 of the true 128, worst Es/N0 error -0.91 dB against the sum (8 dB).
   * - ``trk_combine_absent``
     - B share 0 on every symbol with lane 1 absent, 32 restarts of lane 1 and 32 of 32 bursts weighting it again, B share at the end of every frame within 9 of the true 171, BER 2.1e-4, worst Es/N0 error -1.44 dB against the sum (10.8 dB).
   * - ``trk_combine_dead``
     - BER 1.6e-4, mean B share 0.8, worst Es/N0 error -0.80 dB against lane 0's 8.3 dB.

The tests of the combined targets (BER with each antenna at 4.8 dB, a dead antenna at 8.3 dB, a changing antenna, antiphase and the combined Es/N0) run in the tracking-lane harness.
