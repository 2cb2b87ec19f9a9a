wr_ddc
======

The DDC is one engine shared by the 32 channels.
For every slot token it reads the channel's sample from the channelizer's frame buffer, mixes it with the channel's NCO, runs the halfband stages that fire on this input, writes the channel's context back and sends one ``taps.valid`` pulse with the token, the frame stamp, the AGC gain at the tracking tap and the two taps.
The channel's state lives in three memories, and two more for lane 1, so a slot touches no other channel's words.

The engine has two datapath lanes.
Lane 0 carries the channel's one antenna in the A and B settings and antenna A in the combined setting, and lane 1 carries antenna B in the combined setting only.
Both lanes run from the same token, plan, count and NCO phase, each through its own mixer, partial sum, chain and data memories.
The sine table (``wr_ddc_nco``) is looked up once for both mixers.

Seven halfband decimators take the channel from 64 kS/s down to 500 S/s.
The search tap is the stage 4 output at 4 kS/s.
The tracking tap is the output of stage 7 - r (r = ``token.cfg.rate``), which carries 16 samples per symbol at every rate.
A channel runs stages 1 to max(4, 7 - r) and never the stages past them.

Slot flow
---------

The engine takes a token whenever it is idle, and also in the last cycle of a slot, so slots run back to back.
Cycle numbers below count from the first cycle after the token was taken.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Read the channel sample (``frames.rd_en``) and the control word.
   * - 1
     - Take the sample and the control word, apply the first-slot clear, plan the stages, start the partial sum.
   * - 2
     - Write the control word back (phase + ``nco_word``, count + 1). Look up sine and cosine.
   * - 2 to 2K + 3
     - Read the 2K + 2 delay-line samples of the partial sum, one a cycle.
   * - 3 to 5
     - Mix: two multiplier stages, then round to 16 bits.
   * - 2K + 9
     - Write the partial sum.
   * - 6 + 3(s - 1)
     - Stage s of the chain: store its input, fetch its partial sum, multiply the input by h[0].
   * - 8 + 3(s - 1)
     - Stage s output: partial plus product, rounded to 16 bits, passed to stage s + 1.
   * - last
     - Send the tap pulse in the next cycle; take the next token.

K is the number of symmetric coefficient pairs of the stage that forms a partial sum (table below).
A slot ends at the later of 6 + 3F (F stages computed) and 2K + 9.

Decimation schedule
~~~~~~~~~~~~~~~~~~~

Each channel counts its inputs since its last clear (9 bits, wrapping).
Stage s computes on an input when the low s bits of the count are all ones, so stages 1 to F compute, where F is the number of trailing ones (up to 7, and up to the last stage the channel runs).
Stage F + 1 then takes a non-computing input.
Every 128th input fires all seven stages together.

A halfband of N = 4K + 3 taps has K + 1 distinct even taps h[0], h[2], ..., h[2K] and a centre tap of 1/2.
The engine splits each output into two parts:

* The partial sum holds every term but the newest sample. It is formed on the stage's non-computing input, from samples that are all in memory, so it runs beside the chain. K pre-added pairs and h[0] times the oldest sample go through one complex-by-real multiplier, and the centre tap is a shift.
* The chain adds h[0] times the newest sample, which is the previous stage's output of the same slot. Each stage on the chain costs three cycles.

The all-stages slot therefore holds seven chain steps and no partial sum, and the longest partial sum (stage 4, K = 7) falls in a slot with only three chain steps.

Measured slot length
~~~~~~~~~~~~~~~~~~~~

The budget test runs all 32 channels at r = 0 with aligned counts, so that one frame in 128 has 32 all-stages slots, with tokens waiting.
Slot length is the interval between two tokens taken back to back.

.. list-table::
   :header-rows: 1

   * - Stages computed
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Slot (cycles)
     - 12
     - 12
     - 14
     - 24
     - 19
     - 22
     - 25
     - 28

The longest slot is 28 cycles against the budget of 34.
The frame of 32 all-stages slots ends 897 cycles after ``frames.done`` against the budget of 1,100, and the engine clock then runs 898 of the frame's 1,250 cycles.
``ddc_budget_combined`` repeats the run with every channel combined and gives the same figures, because lane 1 runs in lockstep with lane 0 and adds no cycle.

Antenna settings
----------------

``token.cfg.antenna`` selects each lane's input when the channel sample is taken in cycle 1.
Code 3 is reserved and acts as A.

.. list-table::
   :header-rows: 1

   * - Setting
     - Lane 0 mixes
     - Lane 1
     - ``taps.gain``
     - ``lane1_valid``
   * - A (0)
     - ``rd_i``, ``rd_q``
     - Idle
     - A's history
     - 0
   * - B (1)
     - ``rd_i_b``, ``rd_q_b``
     - Idle
     - B's history
     - 0
   * - Combined (2)
     - ``rd_i``, ``rd_q``
     - Mixes ``rd_i_b``, ``rd_q_b``
     - A's history
     - B present through the tap's memory (below)

Lane 1's partial sum and chain start only in combined slots, and its mixer inputs and tap outputs (``lane1_gain``, ``lane1_search_*``, ``lane1_track_*``) are registered only in those slots, so they hold their last values through every other slot.
A clearing first slot clears both lanes through the shared count and primed flag.
The adoption of a new ANTENNA setting always restarts the search with such a slot, so a lane never mixes the history of two antennas.
Lane 1 keeps running in a combined slot whose frame had ``b_present`` clear, on the zeros that the channelizer then delivers, so its delay lines stay in step with the frames.
``b_present`` is kept for each bank on ``clk``, like the stamp.

Presence of B
~~~~~~~~~~~~~

A tap sample is formed from the input of its slot and of the M slots before it, where M is the sum of (N - 1) x 2^(s - 1) over the stages s up to the tap (N taps in stage s).
After B returns from an outage, lane 1's taps therefore carry the outage's zeros and the filters' transient for M more slots, and ``lane1_valid`` stays clear until they are gone.

.. list-table::
   :header-rows: 1

   * - Tap
     - Search
     - Track, r = 0
     - r = 1
     - r = 2
     - r = 3
     - r = 4
     - r = 5
   * - Memory M (slots)
     - 298
     - 970
     - 586
     - 394
     - 298
     - 58
     - 18

Each channel counts its slots since B was last absent, in a presence count of 10 bits in the control word.
A slot whose frame had ``b_present`` clear sets the count to 0, and every other slot adds 1 to it, saturating at 1,023.
A clearing first slot first sets the count to 1,023 and then applies its own update, because every input from before the clear reads as zero, as lane 0's does.
The count is updated in every slot of the channel, whatever its antenna setting.

``lane1_valid`` is set in a combined slot when the updated count is greater than M of the tap that the slot's state uses: the search tap in SEARCH and the tracking tap of the channel's rate in every other state.
A set ``lane1_valid`` therefore means that B was present in the slot's frame and in the M frames before it, so that every input of lane 1's tap sample came from B.
For example, a channel searching at any rate sees ``lane1_valid`` again in the 299th slot that has B present after an outage, and a channel tracking at r = 0 in the 971st.
The presence count of a channel is undefined after reset until its first clearing slot, which the scheduler always sends first.

Halfband stages
---------------

The stages are equiripple halfbands designed by ``rtl/wr_ddc/wr_ddc_tables.py`` (SciPy's Remez exchange on the half-length prototype) and rounded to 16-bit coefficients in units of 2^-16.
Each length is the shortest of the form 4K + 3 that meets its rejection after rounding.
Stages 1 to 4 pass the search band of +/-1.6 kHz (the +/-1.5 kHz offset range and a 100 Hz margin), stages 1 and 2 also the +/-2 kHz that the tracking tap needs at r = 5.
Stages 5 to 7 pass twice the symbol rate of the tap they feed, which is 1/16 of their input rate.
The stopband of each stage is the band that aliases onto that passband.

.. list-table::
   :header-rows: 1

   * - Stage
     - Input rate
     - Taps (K)
     - Passband
     - Rejection required
     - Rejection, ripple (rounded)
     - h[0], h[2], ..., h[2K]
   * - 1
     - 64 kS/s
     - 7 (1)
     - +/-2.0 kHz
     - 60 dB
     - 88.1 dB, 0.0006 dB
     - -2108, 18491
   * - 2
     - 32 kS/s
     - 7 (1)
     - +/-2.0 kHz
     - 60 dB
     - 64.5 dB, 0.0102 dB
     - -2302, 18667
   * - 3
     - 16 kS/s
     - 11 (2)
     - +/-1.6 kHz
     - 60 dB
     - 68.2 dB, 0.0065 dB
     - 636, -3809, 19568
   * - 4
     - 8 kS/s
     - 31 (7)
     - +/-1.6 kHz
     - 55 dB
     - 57.3 dB, 0.0237 dB
     - -138, 305, -618, 1128, -1952, 3377, -6450, 20688
   * - 5
     - 4 kS/s
     - 7 (1)
     - +/-250 Hz
     - 60 dB
     - 64.5 dB, 0.0102 dB
     - -2302, 18667
   * - 6
     - 2 kS/s
     - 7 (1)
     - +/-125 Hz
     - 60 dB
     - 64.5 dB, 0.0102 dB
     - -2302, 18667
   * - 7
     - 1 kS/s
     - 7 (1)
     - +/-62.5 Hz
     - 60 dB
     - 64.5 dB, 0.0102 dB
     - -2302, 18667

The taps are symmetric: h[N - 1 - n] = h[n], the odd taps are zero and the centre tap h[2K + 1] is 1/2.
Edit the generator and run ``python3 rtl/wr_ddc/wr_ddc_tables.py`` from the repository root to change a stage.
It checks every mask and writes ``rtl/wr_ddc/wr_ddc_tables_pkg.sv`` and the model's ``dv/ddc/ddc_tables.h``.
If you change a length, also change the delay-line layout below.

Tap response
~~~~~~~~~~~~

The tap requirements are a gain of 0 +/-0.1 dB, a passband ripple of at most 0.1 dB, and an alias rejection of at least 60 dB into +/-2 Rs at the tracking taps (55 dB at r = 3, which is the stage 4 output) and 55 dB into +/-1.6 kHz at the search tap.
The tones test measures them through the RTL with coherent tones, several per channel.

.. list-table::
   :header-rows: 1

   * - Tap
     - Passband
     - Gain (dB)
     - Ripple (dB)
     - Worst alias measured (dB)
   * - search
     - +/-1,562.5 Hz
     - -0.010 to +0.013
     - 0.023
     - -59.7
   * - track, r = 0
     - +/-62.5 Hz
     - -0.029 to -0.011
     - 0.018
     - -69.0
   * - track, r = 1
     - +/-125 Hz
     - -0.023 to -0.002
     - 0.021
     - -68.5
   * - track, r = 2
     - +/-250 Hz
     - -0.018 to +0.011
     - 0.028
     - -65.6
   * - track, r = 3
     - +/-500 Hz
     - -0.016 to +0.009
     - 0.025
     - -60.8
   * - track, r = 4
     - +/-1 kHz
     - -0.004 to +0.001
     - 0.005
     - -73.1
   * - track, r = 5
     - +/-2 kHz
     - -0.005 to +0.005
     - 0.010
     - -69.0

Group delay
~~~~~~~~~~~

Every stage is linear phase, so stage s delays by (N - 1)/2 of its input samples, that is (N - 1)/2 x 2^(s - 1) channel frames of 15,625 ns.
A tap sample carries the stamp of the frame whose input was the newest one in it.
A narrowband signal in a tap is therefore the channelizer output as it was the delay below before the tap's stamp.
Add the channelizer's own delay to get the chain delay of ``wr_pkg::chain_delay_ns``.

.. list-table::
   :header-rows: 1

   * - Tap
     - Stages
     - Delay (frames)
     - Delay (ns)
     - Measured (ns)
   * - track, r = 5
     - 1 to 2
     - 9
     - 140,625
     - 140,628
   * - track, r = 4
     - 1 to 3
     - 29
     - 453,125
     - 453,143
   * - track, r = 3
     - 1 to 4
     - 149
     - 2,328,125
     - 2,328,161
   * - track, r = 2
     - 1 to 5
     - 197
     - 3,078,125
     - 3,078,217
   * - track, r = 1
     - 1 to 6
     - 293
     - 4,578,125
     - 4,578,324
   * - track, r = 0
     - 1 to 7
     - 485
     - 7,578,125
     - 7,578,447
   * - search
     - 1 to 4
     - 149
     - 2,328,125
     - 2,328,129

The measured figures come from the phase of a tone at Rs/4 (62.5 Hz at the search tap) and differ from the exact ones by the other tones of the channel, at most 0.03 frames.

Gain at the tracking tap
~~~~~~~~~~~~~~~~~~~~~~~~

Every frame arrives with ``frames.gain``, the AGC gain step of its last input sample.
An AGC step reaches a tracking tap sample smeared over the filters' response, and its centre arrives after the chain's group delay.
``taps.gain`` is therefore the gain of the frame D frames before the slot's frame, where D is the channelizer's 12 frames (191.5 input samples, rounded) plus the cascade delay of the table above.

.. list-table::
   :header-rows: 1

   * - Rate code r
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - D (frames)
     - 497
     - 305
     - 209
     - 161
     - 41
     - 21

Each antenna has its own ``wr_ddc_gain``: ``u_gain`` follows ``frames.gain`` and ``u_gain_b`` follows ``frames.gain_b``.
``taps.gain`` comes from lane 0's antenna and ``lane1_gain`` from B's.
Each instance keeps the last eight gain changes with the frame that brought each, on ``clk`` like the stamps, and the gain in force before the oldest of them.
A change older than 512 frames, or pushed out by a ninth, folds into that base gain.
For a slot it answers with the newest change that is at least D frames older than the slot's frame, or the base gain.
The answer is exact while the gain changes at most once in 64 frames, which the AGC guarantees with power blocks of 1,024 samples or more.
CTRL accepts no shorter block (POWER_LOG2 of 10 to 15), so the answer is exact at every setting.
Shorter blocks were refused rather than served by a longer history, because a history of 32 changes, which would be exact down to blocks of 256 samples, took the unit from 24,770 to 30,410 cells in synthesis and its timing estimate from +0.09 to +0.03 ns, on the retiring of old changes, which is already the unit's latest path.
Reset clears the history to the reset gain of 48.

Numeric formats
---------------

All values are two's complement and every rounding adds half an LSB and shifts right (floor), then saturates where a width is stated.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Channel sample in
     - 18-bit I and Q (``CHAN_SAMPLE_W``), in the channelizer's units.
   * - NCO phase
     - 32 bits, cleared on a clearing first slot. The sample of a slot uses the phase before that slot's ``nco_word`` is added.
   * - Sine table
     - 256 entries of round(32767 sin(2 pi (k + 1/2) / 1024)), the first quadrant. Phase bits 31:30 pick the quadrant and bits 29:22 the entry, mirrored as 255 - k for the cosine.
   * - Mixer output
     - (x e^(-j theta) + 2^16) >> 17 per rail with x in channel units and sine and cosine as above, saturated to 16 bits. A tone of A channel units leaves as A/4 stage units.
   * - Stage samples and taps
     - 16-bit I and Q (``TAP_W``).
   * - Coefficients
     - 16 bits in units of 2^-16, the centre tap 2^15 applied as a shift.
   * - Partial sum
     - The sum of all terms but h[0] times the newest sample, exact in 36 bits, rounded to P = (sum + 2^8) >> 9 and stored in 24 bits per rail.
   * - Stage output
     - (P x 2^9 + h[0] x newest + 2^15) >> 16, saturated to 16 bits.

Because the phase uses 10 bits, the table adds spurs of at most -60 dBc; the NCO test measures -72 dBc and lower.
At phase 0 the mixer turns the sample by -pi/1024, half a table step.

Dynamic range
~~~~~~~~~~~~~

The budget takes a wanted burst at Es/N0 = 3 dB beside a neighbour channel 40 dB stronger than the wanted signal, with the AGC holding the total input at the target (T = 2,048 puts the complex RMS 9 dB under the ingress full scale of 2^15).
The channel noise is about the total noise over 32.
The neighbour reaches the wanted channel at -20 dB only, after the channelizer's 60 dB, and the DDC stages add at least 55 dB more.

.. list-table::
   :header-rows: 1

   * - Point
     - r = 0
     - r = 5
   * - Total input, above the wanted signal
     - 44.2 dB
     - 40.2 dB
   * - Wanted signal, channel units RMS
     - 71
     - 113
   * - Channel noise, channel units RMS
     - 1,614
     - 452
   * - Noise at the tracking tap, tap units RMS per rail
     - 25
     - 40
   * - Rounding noise of the cascade, tap units RMS per rail
     - 0.4
     - 0.4
   * - Margin of the noise over the rounding
     - 36 dB
     - 40 dB
   * - Strongest channel at the tap, tap units RMS
     - 2,896 (21 dB under full scale)
     - 2,896

The tap keeps the whole 18-bit range of the channel (a quarter scale), so no channel saturates it, and the rounding noise of seven stages stays more than 35 dB under the weakest noise floor the budget allows.
Wider stage words would gain nothing that the 16-bit tap could pass on.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Depth x width
     - Contents
   * - Delay lines (``u_line_ram``)
     - ``wr_ram_2p``, port A reads, port B writes
     - 2,048 x 32 (64 words per channel)
     - One complex 16-bit sample a word, I in bits 31:16.
   * - Partial sums (``u_partial_ram``)
     - ``wr_ram_1p``
     - 256 x 48 (8 words per channel, word 0 unused)
     - The 24-bit I and Q partial sum of each stage.
   * - Control (``u_control_ram``)
     - ``wr_ram_1p``, kept in flops (1,664 bits)
     - 32 x 52
     - Phase (bits 51:20), presence count (19:10), input count (9:1), primed flag (0).
   * - Lane 1 delay lines (``u_lane1_line_ram``)
     - ``wr_ram_2p``, as lane 0's
     - 2,048 x 32
     - Lane 1's samples, in lane 0's layout.
   * - Lane 1 partial sums (``u_lane1_partial_ram``)
     - ``wr_ram_1p``
     - 256 x 48
     - Lane 1's partial sums.

Each stage keeps two circular delay lines addressed by the stage's input index c >> s.
The even line holds the computing inputs (at least 2K + 1), the odd line the non-computing inputs (at least K), and each is a power of two aligned to its size.

.. list-table::
   :header-rows: 1

   * - Stage
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Even line (words)
     - 32 to 35
     - 36 to 39
     - 16 to 23
     - 0 to 15
     - 40 to 43
     - 44 to 47
     - 48 to 51
   * - Odd line (words)
     - 54
     - 55
     - 52 to 53
     - 24 to 31
     - 56
     - 57
     - 58

Within a slot the partial sum reads one stage's lines while the chain writes the other stages' lines and the odd line of the partial's own stage, whose one read comes first.
The two ports therefore never touch one word in the same cycle, and the partial sum's write (cycle 2K + 9: 11, 13 or 23) never meets a chain read (cycles 6, 9, 12 and so on).

First slots and reset
---------------------

A token with ``first`` set and state SEARCH or TIMING clears the channel: the phase and the count start from 0 and the primed flag is cleared.
The delay lines are not written.
Until the count first wraps, the primed flag is clear and a delay-line sample whose index is below 0 reads as zero, which is what a cleared line would hold.
After the wrap (512 inputs) every sample a stage reads was written since the clear.
A first slot in TRACK, FRAME or DRAIN changes nothing, so the tracking tap runs on through the burst.

The engine runs from its own ``wr_clkgate``, enabled while a token is waiting, a slot runs or its tap pulse is out, and always while ``rst_n`` is low.
The frame stamps are kept on ``clk``, because ``frames.done`` comes while the engine clock may be off.
Reset stops a slot in flight without a tap pulse and holds ``tokens.ready`` low.
The memories keep their contents, and the scheduler's first token for each channel after reset is a clearing one.

Assertions
----------

``wr_ddc_checker`` (bound by ``wr_ddc_bind.sv``) checks these rules in every test.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_not_ready_in_reset``, ``a_no_tap_in_reset``
     - No token is taken and no tap pulse is sent in reset.
   * - ``a_token_held``, ``a_token_not_off``, ``a_token_frame``
     - The scheduler holds a waiting token, never sends one for an OFF channel, and names the frame its bank holds.
   * - ``a_gate_open``
     - The engine clock runs whenever a token waits, a slot runs or a tap pulse is out, and in reset.
   * - ``a_slot_budget``
     - No slot is longer than ``SLOT_CYCLES``.
   * - ``a_frame_budget``
     - Every tap pulse comes within 1,100 cycles of its frame's ``frames.done``.
   * - ``a_tap_single``, ``a_tap_matches_token``
     - A tap pulse lasts one cycle and answers a token taken before it, and at most two tokens wait for their pulses.
   * - ``a_units_idle``
     - The partial sum and the chain are idle outside a slot.
   * - ``a_partial_port``, ``a_partial_fits``
     - The partial-sum memory sees one access a cycle, and every partial sum fits its 24 bits.
   * - ``a_even_fits``, ``a_odd_fits``
     - Every delay line is long enough for its stage's length.
   * - ``a_lane1_combined_only``
     - Lane 1's partial sum and chain are busy only in a slot of a combined channel.
   * - ``a_lane1_valid_combined``
     - ``lane1_valid`` is set only in a slot of a combined channel.
   * - ``a_lane1_valid_present``
     - ``lane1_valid`` is set only in a slot whose frame had ``b_present`` set.

The checker also has three cover points: ``c_combined_slot``, ``c_b_setting_slot`` and ``c_lane1_absent`` (a combined slot with ``lane1_valid`` clear).

Verification
------------

The tests in ``dv/ddc`` drive ``tb_ddc`` from one C++ harness that models the frame buffer and the scheduler.
Every tap pulse is compared field by field with the token, with the frame stamp, with the gain that the harness's own model of the gain history gives for the slot, and bit for bit with a C++ model of the cascade (``dv/ddc/ddc_model.h``), written in direct form from the formats above.
In every test the harness steps the frame gain by one every 64 to 127 frames, and in frames 512 to 599 of every 1,024 every 2 to 5 frames, which overfills the history.
The model clears a channel on the same first-slot rule and knows nothing of partial sums, delay-line layout or counts.
It runs a second set of stages for lane 1 in combined slots, with lane 0's NCO phase.
In every slot that is not combined the harness checks that lane 1's outputs have not moved.

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs and checks
   * - ``ddc_tones``
     - 22 channels of coherent tones for 11,264 frames, 10 channels OFF. Gain, ripple, alias rejection and group delay of every tap, against the tables above.
   * - ``ddc_nco``
     - 12 channels in TIMING and TRACK with positive and negative words, up to +/-25 kHz. The output tone lies at the tone less the NCO frequency, within 0.1 dB, the mirror a wrong sign would make is below -50 dB, and no spur exceeds -50 dB.
   * - ``ddc_isolation``
     - 32 channels with random rates, words, states, first slots and OFF stretches, 1,100 frames, then three channels alone after a reset: each alone run equals its interleaved run slot by slot.
   * - ``ddc_first``
     - 32 channels stepped through SEARCH, TIMING, TRACK, FRAME, DRAIN and epoch changes, with first slots on every decimation phase.
   * - ``ddc_budget``
     - The slot and frame lengths above, at the real frame period of 1,250 cycles, and the engine clock gated between frames.
   * - ``ddc_backpressure``
     - 600 frames of random traffic with random gaps after each token and random delays after ``frames.done``.
   * - ``ddc_reset``
     - Four resets at 2, 37, 150 and 333 cycles into a frame. In the first cycle after each, ``frames.done`` and a token arrive together. The ports stay quiet in reset and the engine clock runs through it.
   * - ``ddc_antenna``
     - 1,200 frames of random traffic with every channel in the A, B, combined or reserved setting, changed at clearing first slots. Both antennas carry different tones and noise, a third of the channels at 0.9 of full scale. B's gain steps by one to three on its own, and ``b_present`` is clear in runs of 40 frames and in single frames. Lane 0 is checked on B's samples in the B setting, lane 1 bit for bit in combined slots, ``gain`` and ``lane1_gain`` against one gain history model for each antenna, and ``lane1_valid`` against the presence rule above.
   * - ``ddc_budget_combined``
     - ``ddc_budget`` with every channel combined and both lanes at full scale, lane 1 checked in each of the 8,704 slots.

Each test takes under 10 s in the simulator and under a minute with Verilator, build included. The longest, ``ddc_tones``, runs 3.4 million cycles.
``ddc_antenna`` runs 456,196 cycles and ``ddc_budget_combined`` 340,020.
