wr_chan
=======

The channelizer splits the 1.024 MS/s stream into 32 channels of 64 kS/s on an odd-stacked grid.
It rotates each input sample by exp(-j pi n / 32), keeps the last 384 rotated samples, and every 16 samples runs a 384-tap polyphase filter pass and a 32-point FFT.
The 32 outputs go to a two-frame buffer that ``wr_ddc`` reads through ``wr_frame_if``.

What a channel carries
----------------------

Channel k is centred at f_k = (k + 1/2) x 32 kHz for k < 16 and at (k - 32 + 1/2) x 32 kHz for k >= 16.
With n counting the samples taken since reset, and N the index of a frame's last sample, the frame's output for channel k is

  y_k = 2^-20 x sum over l = 0 to 383 of h[l] x[N - l] exp(-j 2 pi f_k (N - l) / 1.024 MHz)

where h is the prototype and x is zero before the first sample after reset.
The channel is thus the input mixed down by f_k, with the mixer's phase counted from reset, then filtered.
The radio's DC lies 16 kHz from the centres of channels 0 and 31, in their transition bands, so it never lands in a passband.

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Gain at the channel centre
     - 0 dB (measured within 0.001 dB): a complex tone of amplitude A input steps gives A output steps.
   * - Group delay
     - 191.5 input samples, 187,011.7 ns, before the frame stamp. ``wr_pkg::chain_delay_ns`` takes 187,012 ns for this unit.
   * - Output rate
     - One frame per 16 input samples, 64 kS/s per channel.
   * - Output word
     - 18-bit two's complement I and Q (``CHAN_SAMPLE_W``).

The frame stamp is the ``samples.stamp`` of the frame's last sample, which ``wr_ingress`` latched when it accepted that sample.
A narrowband signal in a frame's output is therefore the input as it was 187,011.7 ns before the stamp.
The frame's ``frames.gain`` is likewise the ``samples.gain`` of its last sample, the AGC gain step that ``wr_ingress`` applied to it.

Prototype
---------

The prototype is a 384-tap equiripple low-pass (32 branches of 12 taps) with a passband of +/-8 kHz and a stopband from +/-24 kHz.
``wr_chan_tables.py`` designs it with SciPy's Remez exchange, scales it to sum to 2^20, rounds it to 16 bits and writes ``wr_chan_tables_pkg.sv``, which also holds the 64-entry rotation table.
Run ``python3 rtl/wr_chan/wr_chan_tables.py`` after you change a design parameter.
Only taps 0 to 191 are stored, because tap 383 - n equals tap n.

.. list-table::
   :header-rows: 1

   * - Figure
     - Mask
     - Rounded prototype
     - Measured through the RTL
   * - Passband ripple (+/-8 kHz)
     - 0.5 dB
     - 0.0002 dB
     - 0.0009 dB
   * - Stopband (from +/-24 kHz)
     - 60 dB
     - 91.6 dB
     - 74.4 dB
   * - Largest tap
     - 32,767
     - 32,607
     -
   * - Tap sum
     - 2^20
     - 1,048,574
     -

The measured stopband is limited in channel 0 by a constant of about 0.1 output steps at 0 Hz, the sum of the rounding biases of the 32 branches, which only FFT bin 0 collects.
Every other channel measured 79 dB or more.

Intake
------

``samples.ready`` is high when no sample is being rotated or waiting to be written, and low in reset.
A sample takes six cycles: the two rotation multipliers take I and then Q, the rotated value is rounded to 16 bits with saturation, and it is written to the history at the next write slot.
The intake therefore takes at most one sample every six cycles, and the ingress queue absorbs the rest.

The history is a single-port RAM of 384 x 32 bits (I in 15:0, Q in 31:16) written as a ring.
A write takes the port from the filter pass, which then waits one cycle.
A write is allowed only over a slot that the running pass has already read, and never while a frame waits for its pass.
A fill count since reset marks the slots not yet written, and the pass reads them as zero, so the first 23 frames after reset see zeros before the first sample.

A sample with ``frame_end`` makes its frame wait for a pass.
The pass starts in the next cycle unless the previous frame is still being processed.

Filter pass and FFT
-------------------

The pass reads the 384 samples oldest first, starting at the slot after the frame's last sample.
The oldest sample takes tap 383 (equal to tap 0) and the newest tap 0, so the taps are read in the order 0 to 383 too.
Each product is rounded to eight fraction bits of the output step and summed into the branch given by the sample's index modulo 32.
The first product of each branch overwrites it, so nothing is cleared between frames.

Because the branch follows the sample index rather than the lag, the FFT input is already rotated by the frame's position.
Frames alternately end on indices 15 and 31 modulo 32, so this rotation is the circular shift by 16 on odd frames that the decimation by 16 needs, and no separate shift is done.

The FFT is a radix-2 decimation-in-frequency transform in place over the 32 branch sums, one butterfly a cycle.
The first stage rounds the sums to four fraction bits as it reads them.
A butterfly takes five cycles from reading its pair to writing it back, so each stage is 16 butterflies and five drain cycles.
Twiddle e is entry 2e of the rotation table.
The results are in bit-reversed order, and the output step writes result i to channel bitrev(i), rounded to 18 bits with saturation.

Output buffer and frame announcement
------------------------------------

The output buffer holds two banks of 32 words of 36 bits (I in 17:0, Q in 35:18).
Frame m is written to bank m modulo 2 in the 32 cycles just before its ``frames.done`` pulse, which carries the bank, the frame number (from 0 after reset, wrapping at 2^16), the stamp and the gain.
A bank is thus unchanged from its pulse until the 32 cycles before the pulse two frames later, some 2,400 cycles at the nominal input rate.
A read with ``rd_en`` returns ``rd_i`` and ``rd_q`` in the next cycle.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Rotation and write of the frame's last sample
     - 6
   * - Filter pass
     - 384, plus one for each sample written during it
   * - Multiply and sum pipeline
     - 6
   * - FFT, five stages of 21 cycles
     - 105
   * - Output writes
     - 32

Measured from the transfer of a frame's last sample to its ``frames.done`` pulse, a frame takes 533 to 537 cycles at the nominal rate, against the budget of 1,250.
With the input arriving as fast as the intake takes it, a frame waits for the previous one and the figure rises to 1,000 cycles.
The unit then produces a frame every 535 cycles or so, 2.3 times the nominal frame rate.

Word widths and dynamic range
-----------------------------

.. list-table::
   :header-rows: 1

   * - Word
     - Width
     - Scale
   * - Input sample
     - 2 x 16
     - Integer; one input step is one output step at the channel centre
   * - Rotation and twiddle
     - 16
     - cos and sin x 2^15, limited to 32,767
   * - History word
     - 2 x 16
     - Rotated sample, rounded and saturated
   * - Tap
     - 16
     - Taps sum to 2^20
   * - Product
     - 2 x 20
     - Eight fraction bits of the output step
   * - Branch sum
     - 2 x 22
     - Eight fraction bits
   * - FFT word
     - 2 x 22
     - Four fraction bits
   * - Output
     - 2 x 18
     - Integer

The widths come from the case in which a wanted signal sits at the noise floor of its channel beside a channel 40 dB stronger, with the AGC holding the total at its target.
At the reset target of 2,048 the complex input RMS is 11,585 (9.0 dB below full scale), and nearly all of it is the strong channel.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Output steps (RMS, complex)
     - Note
   * - Strong channel
     - 11,585
     - 21 dB below the output full scale of 131,071
   * - Noise floor of the wanted channel, and the wanted signal
     - 116
     - 40 dB below the strong channel
   * - Rounding noise of the unit
     - 0.46
     - Measured against the model, 48 dB below the floor
   * - Rounding noise of the input word
     - 0.07
     - 0.29 steps per rail through a noise bandwidth of 29.1 kHz

No input can overflow a word.
An output is at most 46,341 x 1.4819 = 68,674 steps, the largest complex input times the prototype's sum of magnitudes over its sum.
A branch sum is at most 32,767 x 56,885 / 2^12 = 455,066 in units of 2^-8 steps, where 56,885 is the largest sum of tap magnitudes in one branch, and an FFT word is at most 68,674 x 2^4.
Both fit 22 bits.

Reset
-----

Reset clears the sample count, the rotation phase, the fill count, the frame number and every control flag.
A frame being processed is lost, and the first frame after reset is frame 0, ending with the 16th sample after reset.
The RAM contents are not cleared and are never read before they are written.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
   * - Sample history
     - 384 x 32
     - Single-port (``wr_ram_1p``)
   * - Output buffer
     - 64 x 36
     - Dual-port (``wr_ram_2p``), port A writes, port B serves ``wr_ddc``; flops, being under the macro limit
   * - Branch sums and FFT words
     - 32 x 44
     - Flops, one write port per butterfly word and two read ports

Synthesized alone at the slow corner (``make synth DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f``), the unit takes 35,073 cells (635,052 um^2 including the 512 x 32 history macro, 5,661 registers) and meets the 12.5 ns clock.

Assertions
----------

``wr_chan_checker`` is bound to the unit by ``wr_chan_bind.sv`` and checks that:

* The sample source holds a sample until it is taken, and ``samples.ready`` is low in reset.
* ``frames.done`` lasts one cycle, frame numbers follow each other from 0, and the bank is the frame number's bit 0.
* A frame is out within 1,250 cycles of the start of its pass.
* A history write lands only on a slot that the running pass has read, and never while a frame waits.
* Branch sums and butterfly write-backs never share a cycle, and products arrive only during a frame.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``chan_mask``
     - 224 tones, seven in each passband, for 536 frames at the nominal rate. Every channel's gain, ripple and stopband against the mask at the odd-stacked centres (217 stopband tones per channel), the passband phase against a delay of 191.5 samples, and every output against the model.
   * - ``chan_dc``
     - Tones in channels 0 and 31 over a DC offset that steps halfway. The tones keep their gain within 0.05 dB, the DC appears 16 kHz from both centres and nowhere in their passbands, and every output matches the model through the step.
   * - ``chan_flow``
     - Noise at the nominal rate, at a sample every cycle and with random gaps, with a reset during a filter pass and one during the FFT, each followed by a sample in the first cycle out of reset. Outputs against the model per segment, frame numbers restarting at 0.
   * - ``chan_intake``
     - ``wr_ingress`` feeding ``wr_chan`` at 1.024 MS/s with +/-39 cycles of jitter and a burst of eight every 37 frames, and a reset in mid-stream. No overflow (queue peak 6 of 8), stamps equal to the timebase at each frame's last transfer, and outputs against the ingress and channelizer models.

``chan_mask``, ``chan_dc`` and ``chan_flow`` give every input sample a gain that changes inside frames as well as between them, and check that every frame carries the gain of its last sample.
