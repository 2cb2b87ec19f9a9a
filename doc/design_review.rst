Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and had only the requirements and the plan.
They worked concrete cases through it and reported the faults they could show.
A second reading of the plan and the requirements later added the cases D1 to D6.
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
