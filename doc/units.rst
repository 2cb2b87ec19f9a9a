Unit interfaces
===============

The units of Wallowa-RX talk through the SystemVerilog interfaces in ``rtl/common``.
Every type and constant named here is defined in ``wr_pkg``.
This page gives the rules that each side of an interface can rely on.
The ports and registers seen from outside the block are in the interface specification (``interface.rst``).

Air format and conventions
--------------------------

A burst is sent as BPSK symbols in this order:

#. 64 symbols of unmodulated carrier, each carrying bit 0.
#. 32 alternating symbols, starting with bit 1 (1, 0, 1, 0 and so on).
#. The 32-bit sync word, most significant bit first.
#. The coded block.

Bit 0 is sent as phase 0 and bit 1 as phase 180 degrees.
Inside the receiver a soft symbol is a 4-bit two's complement value from -8 to +7.
A positive value means bit 0, a negative value bit 1, so a hard decision is the sign bit.

The coded block carries the info bits, most significant bit first: node ID (8 bits), payload length L in bytes (8 bits), L payload bytes, the CRC-32 and six zero tail bits.
The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion) computed over the two header bytes and the payload bytes.
Because the info bits go out most significant bit first, the CRC is sent as its 32-bit result, bit 31 first.
The encoder is the K = 7, rate-1/2 code with generators 171 and 133 (octal), starting in state 0.
For every info bit it sends the G1 (171) symbol first and the G2 (133) symbol second.
The six tail bits return the encoder to state 0.
A frame of L payload bytes is therefore 2 x (16 + 8L + 32 + 6) coded symbols long.

The encoder state is the last six info bits, newest in the most significant position.
G1 and G2 are applied to the seven bits formed by the new bit (most significant, the octal ``1`` in ``171``) and the state.

Frequencies
-----------

Channel k (0 to 31) is centred at (k + 1/2) x 32 kHz from the radio's centre for k < 16, and at (k - 32 + 1/2) x 32 kHz for k >= 16.
Inside the block a carrier frequency is carried as an NCO word at the channel rate of 64 kS/s: f = word x 64,000 / 2^32 Hz, the word taken as two's complement.
The DDC mixer multiplies the channel samples by exp(-j 2 pi f t), so a carrier at f is moved to 0 Hz.

Frames, slots and tokens
------------------------

``wr_chan`` finishes one frame of 32 channel samples every 16 input samples (1,250 cycles at the nominal input rate).
It then pulses ``frames.done`` for one cycle with the frame's bank, number, stamp and gain.
Frame numbers count from 0 after reset and wrap at 2^16.
The stamp is the timebase value latched by ``wr_ingress`` when it accepted the last input sample of the frame (the sample with ``frame_end`` set).
On the sample stream ``stamp`` is meaningful only with ``frame_end``.
Every sample on the stream carries ``gain``, the AGC gain step (0 to 127, 0.5 dB each) that ``wr_ingress`` applied to it, and the frame's ``gain`` is that of its last sample.
The bank named in the pulse holds the frame's 32 outputs, unchanged until the outputs of the next-but-one frame are written in the 32 cycles before its pulse.
A read (``rd_en`` with bank and channel) returns ``rd_i`` and ``rd_q`` on the next cycle.

After each ``done`` pulse the ``wr_ctx`` scheduler sends one token for every channel that is not OFF, in ascending channel order.
The token carries the frame number and bank of that frame.
``wr_ddc`` takes a token whenever it can start a slot, and must finish the 32 slots of a frame within 1,100 cycles of the ``done`` pulse.

Token fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``channel``, ``epoch``
     - The channel and the epoch of its active settings.
   * - ``state``
     - The channel's state for this slot.
   * - ``first``
     - Set on the first token after the channel's state or epoch changed. Every unit reinitialises its own context for the channel on such a slot, except that ``wr_trk`` keeps its carrier loop and amplitude from TIMING into TRACK and FRAME. On the first TRACK slot it adopts ``timing_offset`` and restarts its symbol timing, lock windows and Es/N0 moments, and a first FRAME slot changes nothing for it.
   * - ``frame``, ``bank``
     - The channelizer frame that the slot processes.
   * - ``cfg``
     - The channel's active settings.
   * - ``nco_word``
     - The mixer frequency. Zero in SEARCH. From TIMING on, the coarse frequency of the search hit.
   * - ``timing_offset``
     - The symbol boundary found by ``wr_tsrch``. Valid from TRACK on.
   * - ``coded_length``
     - The frame length in coded symbols, from the decoded header. Zero until the header result has been applied.
   * - ``lane_weighted``, ``lane_shift``
     - Zero in SEARCH. From TIMING on, those of the search hit.

Antenna B and the two lanes
---------------------------

``wr_ingress_b`` holds antenna B's ``wr_ingress`` behind its own clock gate.
While ``global_cfg.b_enable`` is clear the gate is closed and the instance is held in reset, except that the gate is open while ``rst_n`` is low and for the cycles its reset needs after B_ENABLE clears.
Its ``s_axis_tready`` is high whenever ``rst_n`` is high.
Its stream's ``frame_end`` and ``stamp`` carry nothing, because A defines the frames.

``wr_chan`` pairs B's samples with A's by count under the rules of the interface specification (Antenna B and combining, Pairing), with ``B_SKEW_SAMPLES``, ``B_LEAD_SAMPLES`` and ``B_WAIT_CYCLES`` from ``wr_pkg``.
It runs the filter and FFT for A and then for B in every frame, also while B is absent, when B's inputs are zero.
``frames.done`` comes exactly ``CHAN_FRAME_DELAY`` cycles after the cycle in which A's sample with ``frame_end`` entered ``wr_chan``, whatever B does, so no stamp or schedule depends on B.
A read returns A's output in ``rd_i`` and ``rd_q`` and B's in ``rd_i_b`` and ``rd_q_b``.
With the pulse come ``gain_b``, the gain of B's sample paired with the frame's last A sample (its last value when that sample is zero), and ``b_present``, which is set when lane B is present in the frame.
``wr_chan`` pulses ``b_slip`` for every slip, pulses ``b_lost`` when B is declared lost, and holds ``b_paired`` while B has started and is not lost.

From ``wr_ddc`` on every lane unit has two datapath lanes in lockstep, with the same slot, schedule, token and context address and separate data memories.
Lane 0 carries the channel's one antenna in the A and B settings and antenna A in the combined setting.
Lane 1 carries antenna B in the combined setting and is idle in the others.
A lane's registers are enabled only in slots of a channel that uses it, so lane 1 only works for combined channels.
A unit whose lane 0 sees a channel in the A or B setting behaves exactly as the single-antenna design.

In ``wr_ddc`` lane 0 mixes ``rd_i`` and ``rd_q`` in the A and combined settings and ``rd_i_b`` and ``rd_q_b`` in the B setting, and lane 1 mixes ``rd_i_b`` and ``rd_q_b``.
Both lanes use the channel's one NCO phase.
Each lane's delay lines and partial sums are cleared with lane 0's.
``gain`` on the tap bus is the gain of lane 0's antenna and ``lane1_gain`` that of B, each found as described for ``gain`` below from that antenna's frame gains.
``lane1_valid`` is set in a slot of a combined channel when B was present in the slot's frame and in every earlier frame whose input reaches the tap that the slot's state uses (the search tap in SEARCH, the tracking tap otherwise), as ``wr_ddc`` describes under Presence of B.
``lane1_search_i``, ``lane1_search_q``, ``lane1_track_i`` and ``lane1_track_q`` are lane 1's taps, valid with ``search_valid`` and ``track_valid`` in such a slot.

``wr_acqbuf`` keeps a ring and a quantiser scale for each lane.
Lane 1's ring and scale follow lane 0's rules and restart with them, so a lane that was unused never starts at a stale scale.
A window request of a combined channel has ``combined`` set, and ``lane1_present`` when every slot in SEARCH of the window's two hops, with or without a search sample, had ``lane1_valid`` set.
A restart that moves lane 0 between antennas A and B also restarts lane 0's scale.
``lane1_scale_first`` and ``lane1_scale_second`` are lane 1's scales.
A ring read returns lane 1's word of the same address in ``rd_data_lane1``.

``wr_fft`` transforms both lanes of a combined window in lockstep, each with its own block exponent.
A first pass over the bins in range forms each lane's floor F_i, the mean of |X_i|^2 over all of them, and the sequential divider forms its reciprocal.
The second pass forms P(k) as the interface specification defines it for combined records (Records), and the threshold, peak, floor, spread test and interpolation run on P as they run on |X|^2 for one lane, the interpolation on the square root of P.
A lane with weight in P has its bit of ``lane_weighted`` set.
``lane_shift`` gives each weighted lane's noise floor as a power of two relative to the lower one.
The floor for the shift, F'_i, is the mean of |X_i|^2 over the bins of the result's own floor (the bins in range less the peak of P and its two neighbours), so a burst does not raise it.
With L_i = 2 e_i + floor(log2(F'_i)) at the lane's block exponent e_i, ``lane_shift[i]`` is L_i less the smallest L of the weighted lanes, saturating at 31, and 0 for a lane without weight.
The design page of ``wr_fft`` gives the exact integer rule, including a floor of 0.
A kept hit carries the lane fields of the window whose peak and floor it sends.
A window of a channel in the A or B setting is processed exactly as in the single-antenna design, with ``lane_weighted`` = 01 and both shifts 0.
``wr_ctx`` copies ``lane_weighted`` and ``lane_shift`` of the hit into every later token of the burst.

``wr_tsrch`` integrates and dumps each lane at the 16 offsets.
For a combined channel it forms each block energy as (|S_0|^2 >> ``lane_shift[0]``) + (|S_1|^2 >> ``lane_shift[1]``), taking a lane only while its bit of ``lane_weighted`` is set and, for lane 1, ``lane1_valid`` is set.
For a channel in the A or B setting it takes lane 0 alone with no shift, whatever the token's ``lane_weighted`` and ``lane_shift`` hold.
The block sums, totals and sum of totals are one bit wider than for one lane, so two full-scale lanes never wrap.

``wr_trk`` derotates both lanes with the channel's one carrier oscillator and combines them in ``wr_trk_combine``, described with the unit.
The combiner runs once per symbol from a queue and may write a channel's estimates up to about 2,100 cycles after the symbol's end, because they are next read at the channel's next symbol end, at least 14 tap samples later. Every other part of the tracker's context keeps the 1,088-cycle rule.
Lane 1 has weight zero in every tap sample whose slot has ``lane1_valid`` clear, and its estimates restart when it returns.
``b_share`` on the symbol interface is B's share as the record defines it, from the estimates at that symbol.
``wr_fsync`` sends ``b_share`` of the frame's last coded symbol in ``aux[23:16]`` of ``EV_FRAME_COMPLETE``, and ``wr_ctx`` writes it into the record.

Taps
----

``wr_ddc`` ends every slot with exactly one ``taps.valid`` pulse, in token order, carrying the token, the frame stamp and ``gain``.
``gain`` is the AGC gain step in force at the centre of the channel's tracking tap sample.
It is the gain of the frame D frames before the slot's frame, where D is 12 for the channelizer plus the cascade's delay in frames (485, 293, 197, 149, 29 and 9 for r = 0 to 5).
It is exact while the gain changes at most once in 64 frames, which holds at every POWER_LOG2 that CTRL accepts (power blocks of 1,024 samples or more).
``search_valid`` is set when stage 4 produced an output in the slot (4 kS/s, every 16th frame of the channel).
``track_valid`` is set when stage 7 - r produced an output (16 samples per symbol).
Both taps are complex 16-bit values.
The NCO phase and the halfband delay lines are part of the channel's context and are cleared on a ``first`` slot whose state is SEARCH or TIMING.
``wr_ddc`` also runs its stages in TRACK, FRAME and DRAIN, so the tracking tap never stops during a burst.

Decimation counts the channel's slots since its last clearing first slot.
Stage 4 gives its output on slot 15 after it and on every 16th slot after that.
The tracking tap gives its output on slot 2^(7 - r) - 1 and on every 2^(7 - r) slots after that.
Tap samples are at a quarter of the channelizer's scale.
After a clear the first 19 search samples and the first 8 tracking samples still contain the zeros that replaced the older samples.

The chain's group delay from the input to the tracking tap (``chain_delay_ns``) is the channelizer's 187,012 ns plus the cascade's delay for the rate:

.. list-table::
   :header-rows: 1

   * - Rate code r
     - Cascade delay (ns)
     - Chain delay (ns)
   * - 0
     - 7,578,125
     - 7,765,137
   * - 1
     - 4,578,125
     - 4,765,137
   * - 2
     - 3,078,125
     - 3,265,137
   * - 3
     - 2,328,125
     - 2,515,137
   * - 4
     - 453,125
     - 640,137
   * - 5
     - 140,625
     - 327,637

The search tap's delay is 2,328,125 ns after the channelizer.

The tap pulse of a channel comes at least 1,088 cycles after its previous one.
Every unit on the tap bus (``wr_acqbuf``, ``wr_tsrch``, ``wr_trk``, ``wr_fsync``, ``wr_vit``) must accept every pulse, and must finish its read-modify-write of the channel's context within 1,088 cycles.

Tracking tap samples of a burst are counted from n = 0, the first sample with ``track_valid`` in the first TIMING slot.
A symbol boundary offset o (0 to 15) means that a symbol ends with each sample whose n mod 16 equals o.

Search windows
--------------

``wr_acqbuf`` quantises each search tap sample to 4-bit I and Q and stores four samples a 32-bit word in the channel's ring of 768 words.
Within a word the oldest sample is in bits 7:0, I in the low nibble and Q in the high nibble of each byte.
A quantised value q (-7 to +7) stands for q x 2^(scale + 3) tap LSBs, where the scale is the channel's quantiser scale when the sample was written.
The scale changes only at a hop boundary, by at most one step.

A window of N = 2^log2_points samples completes every N/2 samples, once N samples have been written since the last restart.
Its request names the last ring word of the window (``end_word``), so the window is the N/4 words that end there, modulo 768.
``scale_first`` and ``scale_second`` are the scales of the window's older and newer halves.
``end_frame`` and ``end_stamp`` are the frame number and stamp of the slot that wrote the window's last sample.
The request also carries the channel's search range and threshold.
``wr_fft`` accepts a request within a few cycles; a second request from a channel whose earlier request has not started replaces it and pulses ``missed_window``.

The ring restarts on a ``first`` slot with state SEARCH, and ``wr_acqbuf`` then pulses ``clear_valid`` for the channel, which drops that channel's waiting request in ``wr_fft``.
After a restart ``wr_acqbuf`` discards 24 search samples, the restart slot's own included, before it counts the window.
A request offered in the same cycle as a clear of its channel is dropped too.

Ring reads are always accepted and return ``rd_data`` ``RING_READ_LATENCY`` cycles after ``rd_en``, flagged by ``rd_valid``.

Detection results
-----------------

``wr_fft`` sends one result for every window it processes, hit or not.
The search covers the bins within the search range around 0 Hz.
The range is programmed in units of 4,000 / 2,048 Hz, which is one bin at N = 2,048, and is converted to bins by a right shift of 11 - log2(N).
The noise floor is the sum S of |X|^2 over the bins in range, excluding the peak bin and its two neighbours, with C the count of those bins.
The peak is the largest |X|^2 among the bins in range, the lowest bin on a tie.
The window is a hit when peak x C x 256 > threshold x S, the threshold being an unsigned 8.8 ratio.
``nco_word`` is the interpolated peak frequency as an NCO word.
``peak`` and ``floor_level`` are the peak's |X|^2 and the mean S / C (0 when C is 0), both at the window's block exponent ``exponent``.
A value v stands for v x 2^(2 exponent - 14) in tap LSBs squared.
``window_frame`` and ``window_stamp`` are copied from the request.

A hit whose peak is spread is sent as no hit and kept for its channel.
With m_p the peak magnitude and m_s and m_l the smaller and larger neighbour magnitudes, the peak is spread when 2 m_s (m_p + 2 m_l) > 3 m_p m_l, which a tone that fills the window never meets.
The channel's next result, if its window ends at most N frames after the kept one, is sent as a hit with ``nco_word``, ``peak``, ``floor_level``, ``exponent``, ``lane_weighted`` and ``lane_shift`` of the stronger window, the newer window's only if it is a hit.
Two windows with the same ``lane_weighted`` are compared as peak x 4^exponent, the newer window winning a tie.
When ``lane_weighted`` differs, their peaks are in different units, and the newer window is the stronger.
If that newer window is the stronger and spread itself, it takes the kept hit's place once and is sent as no hit.
A restart of the channel drops its kept hit.
A hit is therefore sent at most two windows after the first window over the threshold, and always with the ``window_frame`` of the window that the result answers.

``wr_ctx`` applies a result exactly ``HIT_APPLY_FRAMES`` frames after ``window_frame``, counted in the channel's own tokens.
A result that arrives later is counted as an error and flagged by an assertion.

Events
------

Each lane unit and the decoder report events on its own ``wr_event_if``.
The source holds an event until ``ready``.
``frame`` is the frame number of the slot that produced the event.
``wr_ctx`` applies a lane event before it sends the channel's next token, and drops an event whose epoch is not the channel's current epoch.
``wr_tsrch`` and ``wr_trk`` hold at most one event per channel, so ``ready`` may stay low without an event being lost.

.. list-table::
   :header-rows: 1

   * - Code
     - Source
     - Data
   * - ``EV_TIMING_DONE``
     - ``wr_tsrch``
     - ``aux[3:0]``: the boundary offset o.
   * - ``EV_NO_TIMING``
     - ``wr_tsrch``
     - None. Sent when no test passed within 96 symbols of the start of TIMING.
   * - ``EV_LOSS_OF_LOCK``
     - ``wr_trk``
     - None. Sent after ``lock_windows`` consecutive lock windows below threshold, in TRACK or FRAME.
   * - ``EV_SYNC``
     - ``wr_fsync``
     - ``data``: the sync stamp. ``aux[0]``: inverted polarity.
   * - ``EV_NO_SYNC``
     - ``wr_fsync``
     - None. Sent when no sync was found within 128 symbols of the start of TRACK.
   * - ``EV_BUSY``
     - ``wr_fsync``
     - None. A sync was found while the channel's previous frame was still owned by ``wr_vit``.
   * - ``EV_FRAME_COMPLETE``
     - ``wr_fsync``
     - ``data[31:0]``: the tracked carrier frequency as an NCO word. ``aux[15:0]``: Es/N0. ``aux[23:16]``: B share.
   * - ``EV_HEADER``
     - ``wr_vit``
     - ``data[15:0]``: node ID (15:8) and length (7:0). ``frame``: the job's frame.
   * - ``EV_DECODE_DONE``
     - ``wr_vit``
     - ``data[15:0]``: the header as decoded in the frame job. ``aux[0]``: CRC good. ``aux[1]``: a payload buffer was filled. ``aux[2]``: its buffer number.

``wr_ctx`` applies ``EV_HEADER`` exactly ``HEADER_APPLY_FRAMES`` frames after the job's frame.
A header is good when its length is 8 to 128 and at most the channel's length limit.

Symbols
-------

In TRACK and FRAME ``wr_trk`` sends one symbol per symbol period on ``wr_symbol_if``, which has no backpressure.
``soft_value`` is the 4-bit soft decision, scaled by the amplitude estimate so that a symbol at the mean amplitude maps to +/-4.
``stamp`` is the frame stamp of the tap sample that ended the symbol.
``loop_word`` is the carrier frequency estimate as an NCO word (the token's ``nco_word`` plus the loop's correction).
``esn0`` is the Es/N0 estimate as an unsigned 8.8 linear ratio.
``locked`` is the lock detector's state.
``wr_trk`` sends a slot's symbol at least two cycles before the channel's next tap pulse.
``frame`` is the frame number of the slot that ended the symbol.
``esn0`` reads 0 until 48 symbols after the start of TRACK.
``locked`` is the result of the last 32-symbol lock window.
``wr_trk`` brings its raw-unit state to each new ``gain`` as it arrives, so the soft values, the loops and the Es/N0 estimate do not see an AGC step.
It moves the state by at most 16 steps (8 dB) a tap sample and finishes a larger change on the samples that follow.

Only the top module ``wr_trk`` sits on ``wr_tap_if``, ``wr_symbol_if`` and ``wr_event_if``.
Inside the unit the symbol accumulation, the carrier and timing loops, the lock detector, the Es/N0 moments, the Es/N0 ratio and the gain change are the modules ``wr_trk_accum``, ``wr_trk_loop``, ``wr_trk_lock``, ``wr_trk_moments``, ``wr_trk_esn0`` and ``wr_trk_gain``, which talk on named ports and are described with the unit.

Frame sync and decoder jobs
---------------------------

``wr_fsync`` correlates the last 32 hard decisions against the sync word, most significant bit first.
A distance of at most the tolerance is a sync, a distance of at least 32 minus the tolerance an inverted sync, and after an inverted sync every soft symbol is negated before it is stored.
The sync stamp is the ``stamp`` of the symbol that ends the sync word, less the chain's group delay for the rate (``chain_delay_ns`` in ``wr_pkg``).

After the sync the coded symbols go into the channel's buffer of 288 words, eight symbols a word, symbol j of word w in bits 4j+3:4j.
After 128 coded symbols ``wr_fsync`` posts a header job (``is_frame`` = 0, 64 steps).
Once the header result has been applied, the token's ``coded_length`` gives the frame length.
When the last coded symbol is stored, ``wr_fsync`` sends ``EV_FRAME_COMPLETE``, posts the frame job (``is_frame`` = 1, ``coded_length`` / 2 steps) and sets the channel's owner bit.
A job's ``frame`` is the frame number of the slot that posted it.
``wr_vit`` clears the owner bit with ``release_valid`` when it no longer reads the buffer, including when it drops a stale job.
Buffer reads are always accepted and return ``rd_data`` ``SOFT_READ_LATENCY`` cycles after ``rd_en``.

The sync test starts once 32 decisions of the current TRACK have arrived.
After an inverted sync a stored -8 becomes +7.

``wr_vit`` watches the tap bus for each channel's current epoch and drops a job whose epoch is stale when the job would start.
A channel switched OFF sends no more tokens, so its queued jobs are decoded to the end and ``wr_ctx`` discards their results by the epoch check.
Such a job takes the place of the channel's own next frame in the decode queue, so the DRAIN budget still holds.
Header jobs go ahead of frame jobs, and a job is never pre-empted.
On equal path metrics the decoder keeps the predecessor whose oldest bit is 0.
A header job traces back from the state of smallest metric, the lowest state number on equal metrics.
A frame job always fills a payload buffer, so ``aux[1]`` of ``EV_DECODE_DONE`` is 1, and it takes the payload length from its step count.

Payloads and records
--------------------

``wr_dma`` has two payload buffers, and ``payload.free`` shows which are free.
``wr_vit`` claims a free buffer with a one-cycle ``claim_valid`` and then sends the payload as 64-bit beats, byte k of the payload in bits 8(k mod 8)+7:8(k mod 8) of beat k / 8, with ``beat_last`` on the final beat.
Bytes past the payload length are zero.
A buffer stays claimed until ``wr_ctx`` commits or discards it.

``wr_ctx`` sends every record through ``wr_record_if``.
A header-only record has ``has_payload`` = 0.
A decoded frame's record has ``has_payload`` = 1 and names the buffer, and ``wr_dma`` writes the payload first and the header last.
A discard has ``discard`` = 1 and names the buffer, and writes nothing.
``wr_dma`` never holds ``ready`` low waiting on the AXI bus for more than the few cycles it takes to copy a payload into its staging.
When a ring's staging is full a record for that ring is dropped and counted.

Host side
---------

A COMMIT write makes ``wr_regs`` pulse ``commit_valid`` for one cycle with the channel mask, the abort bit and the new epoch.
``wr_ctx`` holds ``commit_ready`` low while a channel's commit mailbox is full or an abort waits for its aborted-record slot (design of ``wr_ctx``, Commit handshake).
``wr_regs`` holds a COMMIT write in wait states until a cycle in which ``commit_ready`` is high and ``commit_valid`` is low, completes the write in that cycle and pulses ``commit_valid`` in the next, so ``wr_ctx`` never has to refuse a commit.
A COMMIT write with a strobe clear returns PSLVERR without waiting and issues no commit.
The shadow words of every channel in the mask are locked until ``wr_ctx`` pulses ``unlock_valid`` for the channel, which it does when the channel's pending flag clears.
An unlock in the cycle in which ``commit_valid`` names the same channel is ignored.
``wr_ctx`` reads a channel's shadow settings by driving ``shadow_channel`` and sampling ``shadow_cfg`` in the same cycle.
A status read holds ``status_req`` and ``status_channel`` until ``wr_ctx`` answers with a one-cycle ``status_valid``, within four cycles.
Until a channel's first adoption after reset, ``status_cfg`` holds the reset values of its shadow words.
Both units take these values from ``SETTINGS_RESET`` in ``wr_pkg``: ``wr_regs`` packs its reset words from it with ``settings_words``, and ``wr_ctx`` reports it as the active settings.

``wr_regs`` gives ``wr_dma`` each ring's settings.
A write to a ring's APPLY register pulses ``apply``, and ``wr_dma`` switches to the new base and size between two records with no write outstanding.
It then restarts the producer index at 0 and reports the old ring's final producer index as ``last_producer``.
``wr_dma`` pulses ``switched`` in the ring's status when the switch happens, and ``wr_regs`` then clears the ring's consumer register.
``applied`` is set from the first switch on.
``restart`` clears a halted ring.
``irq_records`` in a ring's status is a one-cycle pulse each time the ring's coalescing condition fires.

Frequency memory
----------------

``wr_node`` holds the node memory of 256 entries (``node_entry_t``: valid bit, ``frequency`` and ``stamp_time``) in one single-port RAM of 256 words behind ``wr_ram_1p``, with the valid bits in flops of their own that reset clears.
One arbiter serves the block's updates and the host's accesses, one RAM access a cycle.
When both wait, the update goes first.

``wr_ctx`` sends one update (``node_update_t``) through ``wr_node_update_if`` for every DECODED record that it sends to ``wr_dma`` with ``discard`` = 0, with the record's node, frequency and bits 53:30 of its sync stamp.
It offers the update in the cycle of the record's handshake or later, holds ``valid`` until ``ready``, and offers the next update only after that, so updates reach the memory in record order.
``wr_node`` takes an update within 2 cycles of ``valid``, so the record path is never held up by more than that.
While ``update_enable`` is clear, ``wr_node`` takes every update and drops it.

``wr_regs`` drives the memory's settings and the host's accesses through ``wr_node_host_if``.
``now_time`` is bits 53:30 of the timebase, and ``max_age`` is the MAX_AGE register.
A one-cycle ``clear`` clears every valid bit at the end of that cycle, so an entry written in the same cycle ends invalid.
An access holds ``request``, ``kind``, ``node`` and ``write_entry`` until a one-cycle ``done``, which comes within 4 cycles of the request.
A write (``NODE_WRITE``) stores ``write_entry`` whole, its valid bit included.
A read (``NODE_READ``) answers with ``read_entry`` and ``read_fresh`` in the cycle of ``done``, from the entry as it stands after every update that the arbiter took before or in the cycle of the read.
An invalid entry is answered with every field 0.
``read_fresh`` follows the interface specification's rule (Frequency memory, Node memory) with the ``now_time`` and ``max_age`` of the cycle of ``done``.
``wr_regs`` uses reads for NODE_FREQ and for NODE_LOAD, and keeps the captured entry, the holding registers and NODE_STATUS itself.

Aided search
------------

The settings (``chan_cfg_t``) carry AID_ENABLE, AID_RANGE, AID_THRESHOLD and AID_FREQ in both banks and in every token.
``aid_active`` in the token is set when the channel's active AID_ENABLE is set and its aided quiet time is not running (interface specification, Frequency memory, Aided search).
``wr_ctx`` counts the quiet time, and a first slot after an adoption always has it clear.
``wr_acqbuf`` copies ``aid_active``, AID_FREQ, AID_RANGE and AID_THRESHOLD of the slot that writes a window's last sample into the window's request, as it does the search range and threshold.
``wr_fft`` runs the aided test only for a request with ``aid_active`` set, and a result whose hit comes from the aided test alone has ``aided`` set.
A kept hit keeps its ``aided`` with its other fields.
``wr_ctx`` carries ``aided`` of the applied hit to every record of the burst, and an ABORTED record has it clear.

Clock gates and reset
---------------------

Each shared engine (``wr_ddc``, ``wr_fft``, ``wr_vit``) runs on a clock from its own ``wr_clkgate``.
The gate is enabled while the engine has a job queued or in flight, and always while ``rst_n`` is low, so every gated flop sees clock edges during reset.
It is never enabled by a channel's enable bit.
Reset must be held for at least 16 cycles.
