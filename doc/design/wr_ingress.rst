wr_ingress
==========

The ingress accepts the IQ stream, removes its DC, applies the digital gain and queues the samples for ``wr_chan``.
A power meter after the gain drives the AGC, which moves the gain towards the host's target once per power block at most, up by one 0.5 dB step or down by up to 16.
Every sample passes the same fixed pipeline, so the datapath never stalls the stream.

Stream intake
-------------

``s_axis_tready`` is ``rst_n`` itself, so the port is ready in every cycle out of reset, including the first, and never in reset.
The 12-bit rails are taken from bits 11:0 (I) and 27:16 (Q).
Bits 15:12 and 31:28 are ignored, because they only repeat the sign.

Accepted samples are counted from reset, and every 16th one carries ``frame_end``.
For such a sample the timebase is latched in the cycle of its transfer, and that value leaves with the sample as ``samples.stamp``.
``samples.stamp`` has no meaning on other samples.
Every sample also leaves with ``samples.gain``, the gain step g (below) that multiplied it, so that the channels can follow a step with exactly the samples it applies to.
A sample dropped at the queue still counts, so the frame count follows the stream, not the queue.

Pipeline
--------

Cycles are counted from the cycle of the transfer.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - Transfer on the stream; rails and, for a frame end, the timebase are registered.
   * - 1
     - DC remover.
   * - 2 to 3
     - Gain multiply, two register stages.
   * - 4
     - Rounding shift.
   * - 5
     - Saturation to 16 bits.
   * - 6
     - Push into the queue, or drop.
   * - 7
     - ``overflow_event`` for a dropped sample. Earliest ``samples.valid``.
   * - 7 to 8
     - Squares for the power meter.
   * - 8
     - Block sum.
   * - 10
     - ``power_level`` shows the block mean.
   * - 11
     - ``gain_level`` shows the new step.

A gain step therefore applies to every sample accepted 10 or more cycles after the last sample of the block that caused it.
At the nominal rate of one sample per 78 cycles this is always the next sample.

DC remover
----------

Each rail has its own first-order high-pass with the coefficient 2^-s, where s is ``global_cfg.dc_shift``.
The estimate d is a 30-bit word with 16 fraction bits, cleared by reset.
For an input x (ADC steps) the remover computes:

* e = x x 2^16 - d
* d becomes d + floor(e / 2^s)
* the output is floor(e / 2^12), an 18-bit word with four fraction bits

With s = 0 the remover is off: the output is x x 2^4 and d is held at zero.
The time constant is 2^s samples, so the notch is about 1.024 MHz / (2 pi 2^s) wide (160 Hz at s = 10).

Gain
----

The gain is set in steps g of 0.5 dB, from 0 to 127 (0 to 63.5 dB), and is 24 dB (g = 48) after reset.
Gain g is 10^(g / 40) from ADC steps to output steps.
A generated table (``wr_ingress_gain_table.py`` writes ``wr_ingress_gain_pkg.sv``) holds it as a 16-bit mantissa m and a shift e with m = round(10^(g / 40) x 2^(15 - e)) and m in [2^15, 2^16).
For an 18-bit level y from the DC remover the output is

  out = saturate(floor((y x m + 2^(18 - e)) / 2^(19 - e)))

saturated to -32,768 and 32,767.
At g = 48, ADC full scale lands 0.1 dB under the 16-bit full scale.

Power meter
-----------

The meter sums I^2 + Q^2 of the saturated output over a block of 2^p samples, where p is ``global_cfg.power_log2`` (0 to 15).
``power_level`` is the block sum divided by 2^p, rounded down, and is updated once per block.
A sample ends its block when its position in the block, n, has n AND (2^p - 1) = 2^p - 1.
A smaller p written in the middle of a block therefore ends that block early rather than running it past its new length.
Reset clears the sum, the position and ``power_level``.

AGC
---

``global_cfg.gain_target`` is the wanted ``power_level`` divided by 2^16.
A target T asks for a mean \|x\|^2 of T x 65,536 at the output, so T = 2,048 puts the RMS of the complex output at 11,585, 9.0 dB below full scale.

At each block end, unless ``global_cfg.agc_freeze`` is set, the AGC compares the new ``power_level`` P with a fast band of about +/-1 dB, and the sum S of a window of 16 blocks with the dead band of about +/-0.37 dB:

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - P > 82,432 T (+1.0 dB)
     - n steps down (the attack, below), stopping at g = 0.
   * - P < 52,224 T (-1.0 dB)
     - One step up, unless g = 127.
   * - Window full, S > 16 x 71,424 T (mean above +0.37 dB)
     - One step down, unless g = 0.
   * - Window full, S < 16 x 60,160 T (mean below -0.37 dB)
     - One step up, unless g = 127.
   * - Otherwise
     - No change.

The rows are taken in this order, so a block beyond the fast band decides even when it ends a window.

The attack n is the largest k from 2 to 16 with P >= 512 C_k T, where C_k = round(128 x 10^(k / 20)) is the power k / 2 dB above the target in units of 1/128.
C_2 = 161 puts the first threshold exactly on the fast band's edge, so every block above it takes at least two steps, and the residue after the step lies between about 0 and +0.5 dB.
The table of C_k comes from ``wr_ingress_gain_table.py`` with the gain table.
The 14 thresholds T x C_k for k = 3 to 16 are registered one cycle after the target, like the band edges.
In the cycle in which the block sum is ready, P / 2^9 is compared with each of them, and the highest one passed is registered with ``power_level``, so the gain still changes at cycle 11.
A limit of 16 steps (8 dB) a block matches what the trackers rescale at one tap sample, and a rise of 24 dB is taken off in three blocks instead of 48.
A block whose samples saturate reads low and so steps less, and the next block continues.
A fall of the input is followed up one step per block, so the gain never rises by more than 0.5 dB at once.
The window is an accumulator of the block means and a count of up to 16 blocks, updated in the same cycle as ``power_level``, so the gain timing of the pipeline table holds for both bands.
A step, a frozen block and the end of a full window empty it, and reset clears it.
A block that ends in the same cycle as one of these opens the next window.
The window is not emptied by a change of target, and its sum is compared with the target in force at its end.

The dead band is 0.74 dB wide, wider than a step, and the mean of 16 blocks keeps the meter's own noise from moving the gain.
Over noise-like input the block power of the default 1,024 samples varies by about 0.13 dB RMS, and the mean of a window by about 0.034 dB.
The gain nearest the target can leave the power only 0.12 dB inside the dead band, which is 3.5 times the spread of the mean, so a gain held there is seldom stepped.
A power that stays outside the dead band, even by a few hundredths of a dB, is stepped at the end of the first window whose mean shows it, and a steady power at the end of the first window after the last step.
An earlier rule that stepped only after eight blocks in a row beyond the dead band could leave a power 0.02 dB outside it for hundreds of blocks, because eight noisy blocks in a row on the far side of the edge are rare. On that rule, ``make run-ingress_agc_settle`` found 13 of its 16 noise trials still outside 120 blocks after the walk back. With the window, the same test settles in a median of 18 blocks and at worst 35, and both tone trials step after exactly 16 blocks. With the attack as well it settles in a median of 17 blocks and at worst 35, because five of the eight noise trials that return from a fade land one step past the reset step, already inside the band.
A higher target moves the gain up one step per block while the power is more than 1 dB off, and then one step per window until it is inside the new dead band. A lower target, or a stronger input, is taken in steps of up to 8 dB a block down to within 1 dB.
``gain_level`` shows g in bits 6:0.
Freezing holds g, and the power meter keeps running.

Queue and overflow
------------------

A ``wr_fifo`` of eight entries of 104 bits (I, Q, ``frame_end``, the stamp and the gain step) decouples the pipeline from ``wr_chan``.
A sample that reaches the queue while it holds eight entries is dropped, even if an entry leaves in the same cycle, and ``overflow_event`` is high for one cycle, seven cycles after that sample's transfer.
``wr_regs`` keeps the sticky flag, the count and the interrupt.

Antenna B
---------

``wr_ingress_b`` holds a second ``wr_ingress`` for antenna B, clocked through its own ``wr_clkgate``.
The instance runs with the same CTRL and GAIN_TARGET settings as antenna A, and its timebase input is tied to zero, because A's samples carry the stamps.
Its ``frame_end`` and ``stamp`` therefore carry nothing, and ``wr_chan`` ignores them.

The instance's reset is ``rst_n`` and B_ENABLE together, so it is held in reset while B_ENABLE is clear.
The gate is open while ``rst_n`` is low, while B_ENABLE is set, and for 16 cycles after B_ENABLE clears, so that every register of the instance reaches its reset value before the clock stops.
POWER_B, GAIN_B and the queue then hold their reset values (0, step 48 and empty) until B_ENABLE is set again, when the instance starts from that state.

The wrapper's ``s_axis_tready`` is ``rst_n``, whatever B_ENABLE is.
While B_ENABLE is clear the transfers are taken and dropped, and no drop is counted, because the instance sees no valid sample and its ``overflow_event`` is held at its reset value.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
   * - Queue
     - 8 x 104
     - Flops (``wr_fifo``)

Synthesized alone at the slow corner (``make synth DESIGN=wr_ingress DESIGN_LIST=syn/blocks/wr_ingress.f``), the unit takes about 16,200 cells (235,000 um^2, 2,052 flops), and the synthesis estimate meets the 12.5 ns clock with 0.02 ns to spare on a path of the DC remover.
The attack's thresholds and comparators take about 3,000 cells and 336 flops of this.
The unit has not been placed and routed since the attack was added. Before it, ``make pnr`` gave about 13,200 cells (193,300 um^2, 1,716 flops) and met the clock.

Assertions
----------

``wr_ingress_checker`` is bound to the unit by ``wr_ingress_bind.sv`` and checks that:

* ``s_axis_tready`` equals ``rst_n``.
* The queue output holds its sample until it is taken.
* ``overflow_event`` follows exactly the samples that met a full queue.
* ``power_level`` changes only at a block end, and ``gain_level`` only after a block end, up by one step or down by 1 to 16, and not while frozen.
* ``gain_level`` falls by more than one step only after a block above the fast band.

``wr_ingress_b_checker``, bound by ``wr_ingress_b_bind.sv``, checks that the wrapper's ``s_axis_tready`` equals ``rst_n``, that the instance is in reset while B_ENABLE is clear and clocked while either reset is asserted, and that once its clock stops no sample or drop comes out and POWER_B and GAIN_B read their reset values.
The bound ``wr_ingress_checker`` also runs on the instance, on its gated clock.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``ingress_model``
     - 13,800 samples at random gaps of 16 to 140 cycles through seven settings (AGC from reset, target changes, freeze and release, block lengths of 64, 16 and 1, DC shifts of 10, 6, 8 and off, saturating input), with random backpressure. Every output, stamp, gain step, ``power_level`` and ``gain_level`` matches a bit-exact model, no block moves the gain up by more than one step or down by more than 16, the mean power of the last 16 blocks of each free phase is within 0.5 dB of the target, and an input DC of about 300 ADC steps falls below 40 with the remover on and passes unchanged with it off.
   * - ``ingress_flow``
     - A burst of 14 into a queue held off (8 kept, 6 dropped), bursts against random backpressure, and resets in mid-traffic and inside a frame, each followed by a transfer in the first cycle out of reset. A queue model predicts every drop and every output.
   * - ``ingress_agc_settle``
     - 18 trials from reset at target 2,048 with blocks of 1,024 samples, 16 of noise and 2 of a tone. In each, the input puts the power 0.39 dB below or above the target at the reset gain step, and an interferer 9 dB stronger or a fade 9 dB weaker for 12 blocks walks the gain away and back. After a fade the attack brings the gain back in one block, and can land one step past the reset step, so the walk back ends at the first block at or past it. After every block the gain must match the AGC rule applied to the power read. After the walk back, the median of five blocks must come inside +/-0.37 dB and stay there for 24 more blocks with the gain held, within 96 blocks for noise, and a tone must step the gain within 16 blocks. Three further trials raise a steady input by 24 dB after the gain has settled (a tone at target 32, whose output does not saturate, and a tone and noise at target 2,048, which saturate it). Every block must follow the AGC rule, and POWER must be back within +/-1 dB after at most ceil(N / 8) blocks for an excess of N dB, and one more block for the trials that saturate.
   * - ``ingress_b_enable``
     - ``wr_ingress_b`` out of reset with B_ENABLE clear and a transfer offered in every cycle, then enabled with 16-sample power blocks, its queue held full, and B_ENABLE cleared and set again. ``s_axis_tready`` equals ``rst_n`` in every cycle. While B_ENABLE is clear no sample comes out, no drop is counted, POWER_B and GAIN_B read 0 and 48, and the gated clock gives at most the 16 edges of the reset hold. While it is set samples come out, POWER_B and GAIN_B move and drops at the full queue are counted, and after it is set again GAIN_B starts at 48.
