Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan and the requirements later added the cases D1 to D6.
The plan for two-antenna combining got the same review, which found C1 to C4 and c1 to c3.
Probes and a reading of the combining RTL after its release found the weaknesses W1 to W13, which are in the table with their fixes or, where the fix is not done, the known issue that describes them.
The plan for the frequency memory got the same review as the combining plan, which found F1 to F5.
Each row gives the failing case, its severity, the fix now in the design, and the test or run that covers it.
The test names are the names that ``make test`` prints, and the names ending in ``_prove`` are proofs of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A timing search over fixed blocks longer than 16 symbols can end after the sync word has begun, so a good burst gets a no-sync record (20 to 60 % loss at blocks of 24 and 32 symbols).
     - Serious
     - Sliding energy sum over 8 to 32 symbols from 4-symbol partial sums, tested every 4 symbols. The carrier loop runs from the start of TIMING, and TRACK starts at least 4 symbols before the sync word.
     - ``lane_r1``
   * - R2
     - A node on the nominal frequency of channel 0 sits in the DC remover's notch and loses 18 to 35 dB of its carrier.
     - Serious
     - Odd-stacked channel grid. The input is rotated by exp(-j pi n / 32), so the radio's DC lies 16 kHz from the centres of channels 0 and 31.
     - ``chan_dc``, ``top_dc_edges``
   * - R3
     - A per-ring sequence number changes the records of every other channel of the ring when one channel is aborted.
     - Serious
     - Sequence numbers per channel. The order between channels within a ring is free.
     - ``top_isolation``
   * - R4
     - The latency of a shared engine couples channels: an abort of one channel moves another channel's DRAIN end, search restart and stamps.
     - Serious
     - Every state change after a shared engine's result happens at a fixed count of the channel's own frames (hit, header, DRAIN). A late result is counted and asserted.
     - ``ctx_fixed_counts``, ``top_isolation``
   * - R5
     - A clock gate driven by a channel's enable freezes a shared engine on that channel's job.
     - Serious
     - Each engine's gate is enabled by a queued or running job, never by a channel's enable. Adoption clears the channel's search request, and the decoder drops a stale job at its start.
     - ``fft_sched``, ``vit_control``, ``top_disable_busy``
   * - R6
     - Discarding an open record leaves a hole in its ring, so the producer index sticks or the host reads an old header.
     - Serious
     - Payloads wait in two payload buffers. A slot is claimed only when the record is committed, and a discard frees the buffer without touching the ring.
     - ``dma_discard``, ``dma_prove``
   * - R7
     - Unordered writers to a channel's control word let a record take the wrong epoch, lose an abort, or lose an aborted record.
     - Serious
     - One read-modify-write pipeline for events, commits and adoptions, which re-reads at its write stage. A pending flag clears only by adopting its epoch, and aborted records are held per channel.
     - ``ctx_collisions``, ``ctx_prove``
   * - R8
     - Changing a ring's base or size under traffic splits a record between two rings.
     - Serious
     - A new base or size takes effect between two records with no write outstanding, and the indices restart at 0.
     - ``dma_switch``, ``top_ring_move``
   * - R9
     - The 62.5 symbols/s targets need 6.4e10 cycles through the real-time chain.
     - Serious
     - The tracking-lane and search-lane harnesses measure BER, detection, false detection and frequency error, one sample per 34-cycle slot.
     - ``lane_ber``, ``search_false``, ``search_detect``
   * - m1
     - Parabolic interpolation on \|X\|^2 is biased by 0.2 bin RMS, nearly the whole frequency budget.
     - Minor
     - Magnitude-ratio estimator with a sequential square root on three bins.
     - ``fft_interp``, ``search_detect``
   * - m2
     - A quantiser scale step inside a window splits the tone 2:1 and pulls the estimate by up to 0.175 bin.
     - Minor
     - The request carries each half's scale, and the FFT equalises the halves by a shift.
     - ``fft_interp``, ``search_agc``
   * - m3
     - The RAM wrapper promised dual-port macros that the kit does not have.
     - Minor
     - Dual-port arrays over 1,024 x 32 are built from banks. The RAM table lists every array and its port type.
     - ``make synth``
   * - m4
     - A history read newest first blocks intake writes for the whole pass and leaves 6 cycles of slack.
     - Minor
     - History read oldest first, behind an eight-entry FIFO.
     - ``chan_intake``
   * - m5
     - "Takes effect within one window hop" had no observable.
     - Minor
     - The channel status shows the new epoch and settings within one hop.
     - ``top_commit_idle``
   * - D1
     - A plain commit to a searching channel adopts at once and drops a hit that is already held, so a detected burst gets no record.
     - Serious
     - A searching channel adopts 512 frames after the commit unless a hit from a window that ended before the commit starts a burst first. The burst then finishes under the old epoch.
     - ``ctx_commit_hit``
   * - D2
     - A burst that ends early is detected again from its own payload and yields up to 15 records.
     - Serious
     - After a header whose valid length exceeds the limit the channel waits out the burst. After other early ends no NO_TIMING or NO_SYNC record is written until the longest burst could have ended.
     - ``ctx_early_end``
   * - D3
     - Moving a ring above 4 GB through 32-bit registers applies a half-written base, and the consumer index is not restarted.
     - Serious
     - Base and size are held until a write to APPLY switches both between records. Both indices restart at 0, and LAST_PRODUCER keeps the old ring's final index.
     - ``dma_switch``, ``regs_ring_apply``
   * - D4
     - Gated engines see no clock edge during a synchronous reset and leave it in an unknown state.
     - Serious
     - Every clock gate is forced open while reset is asserted, and reset lasts at least 16 cycles.
     - ``top_reset_random``
   * - D5
     - A long AXI stall holds the decoder past the fixed DRAIN time, so late frames are discarded without a count.
     - Serious
     - A record never waits on the bus. Each ring stages eight full records, and a record meeting full staging is dropped and counted.
     - ``dma_stall``, ``top_capacity``
   * - D6
     - An adoption unlocks the shadow bank while a newer commit is still pending, so the channel later adopts settings that were never committed together.
     - Serious
     - A channel's shadow words unlock only when its pending flag clears.
     - ``ctx_collisions``, ``regs_lock``
   * - C1
     - Two antennas at 6 dB each with B's relative phase turning at 0.5 Hz: a reference built from the sum of the two estimates passes through zero at antiphase, the combined prompt changes sign, and the rest of the frame decodes inverted (CRC_ERROR). Static differences within about 10 degrees of antiphase give random phase steps.
     - Serious
     - The reference is one lane's estimate, the lane with the larger gain over noise, switched with about 3 dB of hysteresis. At a switch the loop phase and both estimates are rotated so that the combined prompt stays continuous.
     - ``trk_combine_switch``, ``trk_combine_antiphase``, ``lane_combined_antiphase``, ``lane_combined_fading``, ``top_combined``
   * - C2
     - At 1,000 symbols/s, A at 8.3 dB beside a 40 dB neighbour on A, so A's gain runs 13 dB below B's, and B noise only: lanes added in raw tap units drop the timing contrast from 2.37 to 1.19, and the burst gets a NO_TIMING record. The early-late detector is swamped the same way.
     - Serious
     - The timing search weights each lane's energy by its noise floor from the search hit, and the tracker combines the early and late sums coherently with the combining weights.
     - ``tsrch_lanes_dead``, ``trk_combine_dead``, ``search_combined_dead``, ``lane_combined_dead``, ``top_antenna_levels``, ``top_dead_b_gain`` (full-size set)
   * - C3
     - A combined channel with B_ENABLE clear: cross-weighting by the other lane's floor gives zero power in every bin, so no hit is ever found. The same happens with B's stream stopped, after a commit from A to combined with a stale quantiser scale, and in the tracker where weights scaled by both variances give a zero prompt.
     - Serious
     - Each lane is normalised by its own floor or variance, with weight zero for a lane that is absent, zero or below a minimum. Lane 1's quantiser scale restarts with the channel.
     - ``fft_combined_absent``, ``fft_combined_dead``, ``acqbuf_restart``, ``trk_combine_absent``, ``search_combined_absent``, ``top_antenna_commits``
   * - C4
     - B holds its stream for two samples across an A frame end and then delivers them: pairing by arrival inserts two zeros and pairs B's sample n - 2 with A's n from then on, which turns channel 7's B output by 168.75 degrees and loses every combined burst in flight.
     - Serious
     - Pairing by sample count, set once when B starts. At A's frame end the channelizer waits a bounded time, takes a missing B sample as zero and drops it when it arrives. The pairing is set again only after B is declared lost. The skew buffer holds 64 samples.
     - ``chan_pair``, ``top_pairing``
   * - c1
     - With the intake jitter of the release a frame can end 585 cycles late and the next on time, so two passes of the channelizer can finish about 1,520 cycles after a frame's end, later than a delay set from the nominal schedule.
     - Minor
     - The frame done pulse comes a fixed 1,600 cycles after the frame's last A sample, whatever B does.
     - ``chan_jitter``, ``chan_jitter_cross``
   * - c2
     - A cross-weighted combined power is a fourth-power quantity of up to 64 bits and does not fit the record's 32-bit peak and floor.
     - Minor
     - Per-lane normalisation keeps the combined power in units of the lanes' floors, and the specification defines the record's peak, floor and exponent for combined records.
     - ``fft_combined``, ``top_combined``
   * - c3
     - wr_fsync must carry B's share into the frame-complete event, and the timing search's block sums, totals and sum of totals wrap with two full-scale lanes.
     - Minor
     - B's share travels with EV_FRAME_COMPLETE and is defined for records without a frame. The sums are each one bit wider.
     - ``tsrch_lanes_full``, ``fsync_share``
   * - W1
     - Each antenna at 0 dB (3 dB combined): some combined frames hold long runs of inverted decisions and a few bursts reach TRACK too late for the sync word, where A alone at 3.5 dB decodes every burst.
     - Serious
     - Partly fixed. The estimates' magnitudes average over four times the span once the sync word is found, the weights follow each lane's gain steps, and the carrier loop runs at LOOP_KP + 1 and LOOP_KI + 2 from the end of the sync word, which removed the inverted stretches, at the cost of four times the phase lag behind a drifting carrier (known issue ``trk_frame_loop_drift``). A few bursts still reach TRACK late or miss their sync word, which the timing search's non-coherent sum decides. A coherent metric for the timing search was tried and not kept, because it lost bursts with a dead antenna whose shifted noise the carrier's leakage into the floors leaves above the live one's (known issue ``lane_combined_low``).
     - ``lane_combined_low`` (outside CI, fails)
   * - W2
     - Bursts at 21 to 25 dB through the DDC's filters read their Es/N0 up to 1.6 dB low, because the slip loop never holds its sample and the moments ignore which side of a transition loses energy.
     - Serious
     - The slip accumulator leaks and has a dead band, and the moments learn each side's transition loss from the burst, with the Es/N0 ratio scaled by 67/64. Short frames then read up to 1.62 dB high, because their moments average only 220 to 290 symbols and the step of 2^-e gave them 85 to 88 % of that weight. Each symbol now weighs about 1 / (count + 1), which narrowed the spread by about a tenth. Frames of 8 bytes still spread by about 0.4 dB, and about one in 500 reads more than 1.5 dB high (known issues ``esn0_short_frames`` and ``lane_estimates_short``).
     - ``lane_estimates_strong``, ``lane_estimates_ddc``, ``lane_estimates_short`` (outside CI, fails), ``top_strong_slow``, ``top_isolation_full`` and ``top_isolation_antenna_full`` (full-size set)
   * - W3
     - Combined bursts at 12 dB on each antenna read 0.55 dB low on average, because the combined amplitude follows every error of the estimates' magnitudes.
     - Minor
     - The estimates' magnitudes average over four times the span in FRAME.
     - ``lane_combined_esn0_spread`` (outside CI)
   * - W4
     - A combined burst whose B is absent for part of the frame has no true Es/N0 to check against.
     - Minor
     - The specification defines it as 1 / mean(1 / E_k) over the frame's symbols, with A's Es/N0 for the symbols with B absent and the 8 after B returns.
     - ``trk_combine_absent``
   * - W5
     - With power blocks shorter than 1,024 samples the AGC can step more than eight times within the DDC's gain history, so some steps reach the tracker early (1.56 dB low at 62.5 symbols/s).
     - Minor
     - CTRL stores a POWER_LOG2 below 10 as 10, so the eight-change history is exact at every accepted value.
     - ``lane_gain_blocks_*`` (outside CI), ``regs_power_log2``, ``ddc_gain_blocks``, ``top_registers``
   * - W6
     - When B drops out or returns, lane1_valid follows B's presence in the slot's own frame while the taps still carry the filters' memory, so a window or a tracker restart can take an outage's zeros as B's signal. A slip in a frame without a search sample leaves the window's B set.
     - Serious
     - lane1_valid is set only once B has been present for longer than the memory of the tap in use, and wr_acqbuf judges a window by every slot of its two hops.
     - ``ddc_outage``, ``ddc_antenna``, ``acqbuf_slip``, ``acqbuf_present``
   * - W7
     - A channel adopted from the A to the B setting, or back, starts lane 0's quantiser at the other antenna's scale, so with antennas 13 dB apart the first windows are clipped or too coarse.
     - Minor
     - A restart that moves lane 0 between antennas restarts its scale at 2.
     - ``acqbuf_antenna``, ``search_antenna_switch``
   * - W8
     - A kept combined hit is compared on P with a next window that weights other lanes, so a window holding 6 % of the carrier with both lanes beat the next one holding all of it, and the frequency was 0.88 bin off.
     - Minor
     - A kept hit and the next window are compared only when they weight the same lanes; otherwise the newer window is taken when it is a hit.
     - ``fft_kept_lanes``
   * - W9
     - An AGC step of one antenna inside a symbol leaves that symbol weighted for the old gain, by up to 2.5 times in amplitude for 16 steps.
     - Minor
     - At each symbol end the weights are scaled to the gain of each lane's prompt.
     - ``trk_combine_gain_symbol``
   * - W10
     - A dead lane with 13 dB more gain adds 0.6 to 5 times the live lane's noise to the timing search, because its weight comes from a floor that holds the live burst.
     - Minor
     - Each lane's shift comes from its floor without the peak bins of P, which bounds the dead lane's noise to one half to twice the live lane's.
     - ``tsrch_lanes_dead``, ``tsrch_lanes_dead_low``, ``fft_combined_dead``
   * - W11
     - No test drives the combined prompt to either limit.
     - Minor
     - The limit of +/-(2^21 - 1) on the amplitude average is specified, and a test drives the weighted sums past both limits.
     - ``trk_combine_saturation``
   * - W12
     - The tracker rounded each rotated sample down, which adds -1/2 step to each rail of every sample. At the weakest tap level of the DDC's budget a -20 dB AGC dip reads Es/N0 0.5 to 0.75 dB low and loses BER.
     - Minor
     - The rotator rounds to nearest, half up. The low reading in the dip falls to about 0.3 dB (known issue ``trk_low_tap_level``).
     - ``trk_unit``, ``lane_gain_blocks_p15_s1`` with the tap noise at 25 steps (outside CI)
   * - W13
     - The uncoded BER check of the gain-step runs fails in the -20 dB dip cells with seed 1, at every POWER_LOG2.
     - Minor
     - Not a fault of the design. Every wrong decision of those cells falls outside the dip, and a cell of six bursts holds too few symbols to tell 1e-3 from the 2e-4 to 5e-4 that 48 bursts a cell measure (known issue ``lane_gain_short_blocks``).
     - ``lane_gain_blocks_*`` (outside CI)
   * - F1
     - An aided hit can come one window before the first hit of the full test, from a window that holds only part of the preamble, so an aided channel cannot give records identical to an unaided one, and its timing search starts from earlier detection phases.
     - Serious
     - Aiding promises that every burst the full test finds is still found and decoded within every tolerance, not identical records. R1 is measured again over the aided detection phases.
     - ``lane_aided_r1``, ``lane_aided_r1_3db``, ``lane_aided_r1_release`` (``make test-lane-aided``), the ``top_aided_*`` runs (``make test-top-aided``)
   * - F2
     - The aided threshold's gain was overstated, and an aided false rate of 1e-3 a window loses 1 to 2 % of the expected node's bursts to false hits.
     - Serious
     - AID_THRESHOLD is designed for at most 1e-4 false detections a window for an AID_RANGE of up to 32 units, 14.0 for one antenna and for a combined channel, whose P holds A alone while B is absent.
     - ``search_aided_false``, ``search_aided_false_rate5``, ``search_aided_both``, ``search_aided_detect``, ``search_aided_detect_rate5``
   * - F3
     - An aided channel detects the rest of its own failed weak burst again and again, with about five more NO_TIMING or NO_SYNC records for one burst.
     - Serious
     - After a NO_TIMING or NO_SYNC record of an aided channel the aided test stays off for the longest burst that LENGTH_LIMIT allows, counted from the detection, or until the channel adopts settings.
     - ``ctx_aided``, ``top_node_memory``
   * - F4
     - A lookup of the shared memory by the search made one channel's detection depend on another channel's abort or commit.
     - Serious
     - A channel's aided search uses only its own AID settings, which belong to its epoch. The host copies an entry into them with NODE_LOAD and commits as usual.
     - ``top_node_memory``, ``top_aided_isolation_antenna``
   * - F5
     - An entry is wider than an APB word, so an update between two transfers of a host write or read tears the entry.
     - Serious
     - A read of NODE_FREQ captures the whole entry for NODE_TIME, and writes fill holding registers that NODE_WRITE stores in one cycle. The outcome of an update in the same cycle is specified.
     - ``node_order``, ``node_random``, ``regs_node``, ``top_node_memory``
