wr_chan
=======

The channelizer splits the 1.024 MS/s streams of antennas A and B into 32 channels of 64 kS/s each, on an odd-stacked grid.
It rotates each input sample by exp(-j pi n / 32) and keeps the last 384 rotated samples of each antenna.
Every 16 samples of antenna A it runs a 384-tap polyphase filter pass and a 32-point FFT for A and then the same for B, through one filter and one FFT.
The outputs go to a buffer of four banks that ``wr_ddc`` reads through ``wr_frame_if``, and each frame is announced a fixed ``CHAN_FRAME_DELAY`` cycles after A's last sample of the frame entered the unit.
B's samples are paired with A's by count in ``wr_chan_pair``, so A alone defines the frames, their stamps and their timing.

What a channel carries
----------------------

Channel k is centred at f_k = (k + 1/2) x 32 kHz for k < 16 and at (k - 32 + 1/2) x 32 kHz for k >= 16.
With n counting A's samples taken since reset, and N the index of a frame's last sample, the frame's output for channel k is

  y_k = 2^-20 x sum over l = 0 to 383 of h[l] x[N - l] exp(-j 2 pi f_k (N - l) / 1.024 MHz)

where h is the prototype and x is zero before the first sample after reset.
The channel is thus the input mixed down by f_k, with the mixer's phase counted from reset, then filtered.
B's output is the same sum over B's values paired with A's samples N - l, which are zero where B was absent or late (Antenna B and pairing, below).
Both lanes use the same arithmetic, so equal samples on both antennas give bit-identical outputs.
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
     - One frame per 16 input samples, 64 kS/s per channel and antenna.
   * - Output word
     - 18-bit two's complement I and Q (``CHAN_SAMPLE_W``).

The frame stamp is the ``samples.stamp`` of A's last sample of the frame, which ``wr_ingress`` latched when it accepted that sample.
A narrowband signal in a frame's output is therefore the input as it was 187,011.7 ns before the stamp.
The frame's ``frames.gain`` is likewise the ``samples.gain`` of its last A sample, the AGC gain step that ``wr_ingress`` applied to it.
``frames.gain_b`` is the gain of B's sample paired with that last A sample, or, when that value is zero, of the last B sample before it (48, the reset step, before any).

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

Each antenna has its own ``wr_chan_intake`` and sample history.
A's intake takes ``samples``, and B's takes the paired values from ``wr_chan_pair``, one for each of A's samples and in A's order, so both rotate sample n by the same phase and write it to the same history address.

An intake's ready is high when no sample is being rotated or waiting to be written, and low in reset.
A sample takes six cycles: the two rotation multipliers take I and then Q, the rotated value is rounded to 16 bits with saturation, and it is written to the history at the next write slot.
The intake therefore takes at most one sample every six cycles, and the ingress queue absorbs the rest.

A history is a single-port RAM of 384 x 32 bits (I in 15:0, Q in 31:16) written as a ring.
A write takes the port from a filter pass of the same antenna, which then waits one cycle.
A write is allowed only over a slot that the running pass of that antenna has already read, and never while a frame of that antenna waits for its pass.
A fill count since reset marks the slots not yet written, and the pass reads them as zero, so the first 23 frames after reset see zeros before the first sample.

A sample with ``frame_end`` makes its frame wait for a pass.
A's intake takes such a sample only after the B pass of the previous frame has started (``end_allowed``).
This bounds the work queued ahead of every frame, so that the frame is always out before its announcement (Cycle budget, below).
At the nominal rate the B pass of a frame starts long before the next frame ends, so the rule holds a sample back only when B runs late and the next frame ends early, and the ingress queue takes what arrives meanwhile (peak 7 of 8 in ``make run-chan_jitter_cross``).

Antenna B and pairing
---------------------

``wr_chan_pair`` numbers B's samples by A's count.
B starts at its first sample after B_ENABLE is set or after B was declared lost, and that sample takes the index of the A sample that enters the unit in the same cycle, or of the next one if none does.
Every later B sample takes the next index, whether it is kept or dropped, so a late, stalled or early B never moves the pairing.
B's samples enter the skew buffer as they leave B's ingress queue, while A's may wait in A's queue for the intake, so a B sample that arrived at the port with an A sample is paired with that A sample only while A's queue is empty.
After a burst on A, B's first sample can be paired with an A sample up to the queue's depth earlier.

A kept sample waits in a skew buffer of ``B_SKEW_SAMPLES`` (64) entries, at its index modulo 64.
A B sample is dropped when its index is more than ``B_LEAD_SAMPLES`` (32) ahead of the next A sample, when B's value for its index has already been handed on, or when its frame's wait has run out.
The indices are 16 bits wide, and B's lead over A is counted apart and stops at 2,047 samples, so no comparison wraps while B is paired.
A lead that reaches 2,047 stays there until B is no longer paired, so a B that runs that far ahead (A's stream stopped for 2 ms, say) is dropped until it is declared lost and starts again, even if A later catches up.

For each A sample that has entered the unit, in order, the pairing hands B's intake one value:

.. list-table::
   :header-rows: 1

   * - Case
     - Value
   * - B not paired (B_ENABLE clear, not yet started, lost), or the index is before B's start
     - Zero, at once. The frame is absent.
   * - B's sample for the index is in the skew buffer
     - That sample.
   * - The frame's wait has run out and the sample is missing
     - Zero. The frame is a slip.
   * - Otherwise
     - Nothing yet; the pairing waits.

The wait runs from the cycle in which A's sample with ``frame_end`` entered the unit.
A B sample of that frame that arrives up to ``B_WAIT_CYCLES`` (700) cycles later is used, and one that arrives later is dropped and its value taken as zero.
Because A's next frame end is taken only after this frame's B pass has started, at most one frame waits for B at a time, and one counter serves.
Note that the wait does not cover every jitter pattern of the front-end tests: a burst of eight with +/-39 cycles of jitter can bring B's frame end 624 cycles after A's, and that frame is then a slip (``make run-chan_jitter_cross``).

A frame with a value taken as zero while B is paired is a slip, and ``b_slip`` pulses once for it when its last value is handed on.
After ``B_LOSS_FRAMES`` consecutive slips (0 acts as 1) ``b_lost`` pulses, B is no longer paired and the skew buffer is emptied, and B's next sample starts it again.
The missing values of a frame are handed on at the intake's pace of one every six cycles, so ``b_slip`` and ``b_lost`` come up to about 100 cycles after the wait runs out, and a B sample that arrives before ``b_lost`` still belongs to the old pairing.
``b_paired`` is high while B has started and is not lost, and drops in the cycle after B_ENABLE clears, which also empties the skew buffer.
A frame is present (``frames.b_present``) when all 16 of its B values are B's own samples.
The frame in which B starts is therefore not present unless B starts at its first sample, and it is not a slip either.

Filter pass and FFT
-------------------

The passes alternate between A and B, starting with A after reset, and each starts once its frame waits and the filter is free.
The filter is free from the cycle after the last product of the previous pass reaches the branch sums.
The pass reads the 384 samples of its antenna's history oldest first, starting at the slot after the frame's last sample.
The oldest sample takes tap 383 (equal to tap 0) and the newest tap 0, so the taps are read in the order 0 to 383 too.
Each product is rounded to eight fraction bits of the output step and summed into the branch given by the sample's index modulo 32.
The first product of each branch overwrites it, so nothing is cleared between frames.

Because the branch follows the sample index rather than the lag, the FFT input is already rotated by the frame's position.
Frames alternately end on indices 15 and 31 modulo 32, so this rotation is the circular shift by 16 on odd frames that the decimation by 16 needs, and no separate shift is done.

With the last product, the 32 branch sums are copied into the FFT's own words in one cycle.
The next pass can then fill the branch sums while this one is transformed, so the transform of A overlaps the filter pass of B and the other way round.
The FFT is a radix-2 decimation-in-frequency transform in place over the 32 words, one butterfly a cycle.
The first stage rounds the sums to four fraction bits as it reads them.
A butterfly takes five cycles from reading its pair to writing it back, so each stage is 16 butterflies and five drain cycles.
Twiddle e is entry 2e of the rotation table.
The results are in bit-reversed order, and the output step writes result i to channel bitrev(i), rounded to 18 bits with saturation.

Output buffer and frame announcement
------------------------------------

The output buffer holds four banks of 32 words of 72 bits (A's I in 17:0 and Q in 35:18, B's I in 53:36 and Q in 71:54).
Frame m is written to bank m modulo 4, A's half by its A pass and B's half by its B pass, each in the 32 cycles of its output step.
``frames.bank`` is bit 0 of the frame number, as before, and a read names one of the two frames last announced by that bit.
With each pulse the unit maps that bit to the internal bank of the announced frame, so a read of bank b returns the newest announced frame with bit 0 equal to b.
A read with ``rd_en`` returns ``rd_i`` and ``rd_q`` (A) and ``rd_i_b`` and ``rd_q_b`` (B) in the next cycle.
A frame's words are therefore unchanged from its pulse until the pulse of the next-but-one frame, and none of the frames announced after it is written over them before then (checked by ``a_bank_kept``).

Frame m is announced with a one-cycle ``frames.done`` exactly ``CHAN_FRAME_DELAY`` (1,600) cycles after the cycle in which A's last sample of the frame entered the unit: if that sample is taken in cycle t, ``done`` is high in cycle t + 1,600.
A queue of four due times, one for each frame whose end has entered and whose pulse is still to come, sets the pulse.
The pulse carries the bank, the frame number (from 0 after reset, wrapping at 2^16), the stamp, ``gain``, ``gain_b`` and ``b_present``, which the passes left in a small record for each bank.
Nothing that B does moves a pulse, a stamp or a frame number.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Rotation and write of a sample
     - 6
   * - Filter pass of one antenna
     - 384, plus one for each sample of that antenna written during it
   * - Multiply and sum pipeline, to the copy into the FFT words
     - 6
   * - FFT, five stages of 21 cycles
     - 105
   * - Output writes
     - 32

The filter is busy for about 390 to 406 cycles a pass, and the FFT and output step of a pass run while the next pass reads.
With both passes the unit needs about 800 cycles a frame, against the 1,250 of the nominal input rate.

The fixed delay covers the worst case with margin.
Let A's frame end enter in cycle t.
Since it was taken after the previous B pass had started, that pass has read its history by t + 406, and A's pass has read its own by t + 812.
B's values are all handed on by t + 700 + 16 x 6 + 6 = t + 802, at the latest when the wait runs out and every value of the frame is taken as zero, so B's pass starts by t + 812 and has read by t + 1,218.
Its last output is written 6 + 105 + 32 + 2 cycles later, by about t + 1,363, some 237 cycles before the pulse.

.. list-table::
   :header-rows: 1

   * - Input
     - Least margin from both lanes written to the pulse
     - Make target
   * - A sample in every cycle, B disabled
     - 248 cycles
     - ``make run-chan_flow``
   * - B late up to the end of its wait, and A catching up after a stop of 2,600 cycles
     - 263 cycles
     - ``make run-chan_pair``
   * - Both antennas at the worst intake, a frame 585 cycles late and the next on time
     - 484 cycles
     - ``make run-chan_jitter``
   * - The nominal rate
     - 664 cycles
     - ``make run-chan_mask``

The announced frame's bank must stay readable for the 1,100 cycles that ``wr_ddc`` takes after the pulse.
Frame m + 4, which writes the bank of frame m, cannot write it before the pulse of frame m + 2, because the frame-end rule puts at least 1,158 cycles between the ends of frames m + 1 and m + 3 and their passes take at least 501 cycles more.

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

Reset clears the sample counts, the rotation phases, the fill counts, the pairing, the frame number, the due times and every control flag.
Frames being processed are lost, and the first frame after reset is frame 0, ending with A's 16th sample after reset.
The RAM contents are not cleared and are never read before they are written.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
   * - Sample history, one for each antenna
     - 384 x 32
     - Single-port (``wr_ram_1p``)
   * - Output buffer
     - 128 x 72
     - Dual-port (``wr_ram_2p``) with a write mask, port A writes one antenna's half, port B serves ``wr_ddc``; SRAM macros, being over the macro limit
   * - Branch sums
     - 32 x 44
     - Flops, one read-modify-write port
   * - FFT words
     - 32 x 44
     - Flops, one write port per butterfly word and two read ports
   * - Skew buffer
     - 64 x 39 (I, Q and gain)
     - Flops, with a valid bit per entry
   * - Frame records
     - 4 x 79 (stamp, both gains, B present)
     - Flops

Synthesized alone at the slow corner (``make synth DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f``, RTL of commit 08142be), the unit takes 50,422 cells and 1,247,770 um^2, and the estimate meets the 12.5 ns clock with 0.05 ns to spare.
The area includes two 512 x 32 history macros (159,440 um^2), five 256 x 16 dual-port macros for the output buffer (287,603 um^2) and 8,131 registers, of which the skew buffer takes about 2,500.
The unit for antenna A alone took 35,073 cells and 635,052 um^2.

The same RTL was placed and routed alone (``make pnr DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f NPROC=2``, 342 s) on a die of 3.25 mm^2 at a utilization of 0.42, with no router DRC, antenna or unrouted faults.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run by
   * - Setup and hold slack
     - +2.98 ns and +0.157 ns
     - ``make pnr``
   * - Slow corner, setup and hold
     - +2.79 ns and +0.31 ns
     - ``DESIGN=wr_chan sta -no_init -exit syn/report_corners.tcl``
   * - Fast corner, setup and hold
     - +5.60 ns and +0.14 ns
     - ``DESIGN=wr_chan sta -no_init -exit syn/report_corners.tcl``
   * - Routed netlist against the RTL
     - Equivalent, from a reset of 16 cycles, 124 s
     - ``make equiv DESIGN=wr_chan DESIGN_LIST=syn/blocks/wr_chan.f EQUIV_NETLIST=build/pnr/wr_chan/results/ihp-sg13g2/wr_chan/base/6_final.v``

Assertions
----------

``wr_chan_checker`` is bound to the unit by ``wr_chan_bind.sv`` and checks that:

* The sample source holds a sample until it is taken, and ``samples.ready`` is low in reset.
* ``frames.done`` lasts one cycle, frame numbers follow each other from 0, and the bank is the frame number's bit 0.
* ``frames.done`` comes exactly ``CHAN_FRAME_DELAY`` cycles after the frame's end entered, by the checker's own count, and only after both lanes of the frame are written.
* No output step writes the bank of either announced frame.
* A pass is out of the filter within 1,250 cycles of its start.
* A history write lands only on a slot that the running pass of its antenna has read, and never while a frame of that antenna waits.
* The branch sums go to the FFT only while it is idle, and products arrive only during a pass.
* No kept B sample lands on a filled skew buffer entry, A's frame end is never taken while an earlier one still waits for B, B is not paired while B_ENABLE is clear, and ``b_lost`` leaves B unpaired.

Cover points record B starting, a slip, B declared lost, B started again after a loss, and B_ENABLE cleared while B is paired.

``wr_chan_due_props`` holds the properties of the formal proof ``chan`` (``make formal``), and ``wr_chan_due_props_bind.sv`` binds it to the unit in the same simulation builds as the checker.
It checks that at most three frames wait for their announcement, together with the invariants the proof needs: the filter's progress against the cycles since a pass started, the alternation of the lanes, the intake's single sample in flight, and for each waiting frame its time left, the passes since its end and the order of the frames.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``chan_mask``
     - 224 tones, seven in each passband, for 536 frames at the nominal rate. Every channel's gain, ripple and stopband against the mask at the odd-stacked centres (217 stopband tones per channel), the passband phase against a delay of 191.5 samples, and every output against the model. B is disabled and all its outputs are zero.
   * - ``chan_dc``
     - Tones in channels 0 and 31 over a DC offset that steps halfway. The tones keep their gain within 0.05 dB, the DC appears 16 kHz from both centres and nowhere in their passbands, and every output matches the model through the step.
   * - ``chan_flow``
     - Noise at the nominal rate, at a sample every cycle and with random gaps, with a reset 200 and 470 cycles after a frame end, each followed by a sample in the first cycle out of reset. Outputs against the model per segment, frame numbers restarting at 0.
   * - ``chan_intake``
     - ``wr_ingress`` feeding ``wr_chan`` at 1.024 MS/s with +/-39 cycles of jitter and a burst of eight every 37 frames, and a reset in mid-stream. No overflow (queue peak 6 of 8), stamps equal to the timebase at each frame's last transfer, and outputs against the ingress and channelizer models.
   * - ``chan_same``
     - Both antennas with the same noise, B offered as A first offers each sample, 40 frames at the nominal rate and 24 at a sample every cycle, then a reset in mid-stream and 20 frames at the nominal rate. B's outputs are bit-identical to A's in every frame of both segments, every frame is present, B starts again after the reset, and ``gain_b`` follows B's own gains.
   * - ``chan_pair``
     - 200 frames of noise with A at the nominal rate and B carrying A's sample of the index that the harness's pairing model gives it. B disabled for 30 frames, then starting with A's sample 480 and arriving with jitter. Late by up to seven samples across a frame end but inside the wait (nothing lost). Stalled across the end of frame 50 beyond the wait and then sent at once (the late samples dropped, one slip). Frame ends arriving exactly at the end of the wait (used) and one cycle after it (dropped, one slip). 44 samples at once, 11 of them more than 32 ahead (dropped, one slip). Stopped from frame 100 with B_LOSS_FRAMES 3 (three slips, then lost) and started again mid-frame at A's sample 1,702. B_ENABLE cleared while paired and set again, starting at A's sample 2,340. B_LOSS_FRAMES 0 with one missing frame (lost after one slip). A stopped for 2,600 cycles while B sends 2,100 samples at once, which holds B's lead at its limit (B dropped, lost after one slip), and B on time again from frame 190. Slips, losses and starts counted against the model (8, 3 and 5), ``b_present`` and ``gain_b`` of every frame, B's outputs bit-identical to A's wherever B's whole history holds A's samples, and both lanes against the channelizer model.
   * - ``chan_jitter``
     - ``wr_ingress`` and ``wr_ingress_b`` feeding ``wr_chan`` with the same samples for 240 frames, each antenna with its own jitter of +/-39 cycles, and every other frame ending with a burst of eight that starts with its last sample, so that a frame ends up to 585 cycles late and the next on time. No overflow on either antenna (queue peaks 6 and 1 of 8), no slip, every ``done`` exactly 1,600 cycles after the frame's end entered, B's outputs bit-identical to A's in every frame, and A's outputs against the ingress and channelizer models.

   * - ``chan_jitter_cross``
     - As ``chan_jitter``, with B's bursts on the frames where A is on time, so that B's frame end comes up to 624 cycles after A's. No frame reaches the end of the 700-cycle wait, so no frame slips (0 of 240 with seed 8), with no overflow and the fixed delay of every frame.
   * - ``chan_saturate``
     - 64 frames of full-scale samples of random sign on A, which the rotation takes past full scale in both parts and at both ends (225 to 264 samples each with seed 9). Every output against the model, which saturates the rotated sample as the intake does. B is disabled.

Every test checks the fixed delay of every frame, and that B's outputs match the model of B's paired values.
``chan_mask``, ``chan_dc`` and ``chan_flow`` give every input sample a gain that changes inside frames as well as between them, and check that every frame carries the gain of its last sample.
Their A outputs were compared with those of the release RTL on the same stimulus and are bit-identical (536, 560 and 106 frames).
