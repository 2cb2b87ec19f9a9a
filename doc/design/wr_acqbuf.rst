wr_acqbuf
=========

The search buffer takes the 4 kS/s search tap of every channel in SEARCH, quantizes it to 4-bit I and Q and writes it into the channel's ring of 3,072 samples.
Every N/2 samples, once a full window of N samples is in the ring, it posts a window request to ``wr_fft``.
It also serves the ring reads of ``wr_fft``, always ``RING_READ_LATENCY`` (2) cycles after ``rd_en``.

The unit runs on the ungated ``clk``.
It acts only on tap pulses whose token state is SEARCH and ignores every other slot.

A combined channel (``token.cfg.antenna`` = 2) also fills a second ring from lane 1 of the tap bus (``lane1_search_i`` and ``lane1_search_q``), with its own quantiser scale.
Both lanes share the write position, the hop count and the settling count, so the two rings always hold the same samples in time.
Lane 1's capture, quantiser and context fields change only in slots of a combined channel, and its ring is written only in those slots.

Slot pipeline
-------------

A tap pulse goes through three register stages.
A channel's next pulse comes at least 1,088 cycles later, so no stage ever holds two samples of one channel and the context needs no bypass.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Capture
     - Register the token fields, the aided settings among them, the stamp and the search sample.
   * - Quantize
     - Read the channel's context and quantize I and Q with its current scale.
   * - Update
     - Write the context back. Place the sample's byte in the channel's pending write, post a request at a window end and pulse ``clear_valid`` on a restart.

Quantizer and level control
---------------------------

A tap value x (16 bits) becomes q = round(x / 2^(scale + 3)), rounded half up and limited to -7 to +7.
A quantized value q therefore stands for q x 2^(scale + 3) tap LSBs, and the 3-bit scale spans shifts of 3 to 10.
The symmetric limit keeps clipped noise free of a DC term, which would otherwise land in bin 0 of every window.

The scale moves only at a hop end (every N/2 samples after the restart) and by one step at most.
Over each hop the unit sums |q_I| + |q_Q|.
If the mean is above 5 (rail RMS above about 3.1 steps) the scale goes up by one, and if it is below 2 (about 1.25 steps) it goes down by one.
A step of one halves or doubles the level, so the band between the two limits is wide enough that a step never lands beyond the opposite limit.
The scale resets to 2 and is kept across restarts, so a channel that searches again starts at the level it last saw.
A restart that moves lane 0 to the other antenna sets the scale back to 2, because the level it holds was seen on that other antenna.
The context keeps a flag for this, set when lane 0's scale belongs to antenna B.
A restart slot whose token has ANTENNA = 1 (B) while the flag is clear, or any other ANTENNA while it is set, sets the scale and the previous scale to 2 and sets or clears the flag to match.
Every other restart keeps the scale, and a change between the A, combined and reserved settings keeps it too, because lane 0 carries antenna A in each of them.
Reset clears the flag.
Lane 1 follows the same rule on its own level sum, except that every restart sets its scale back to 2.
Lane 1 may have been unused since its last combined search, or used for another antenna setting, so the scale it holds can be stale by several steps.
At the search-tap noise of 20 to 100 LSBs per rail that the DDC budget gives, the scale settles at 0 to 3.

A strong burst is clipped at ±7 until the scale has caught up with it, one step a hop.
Because I and Q are limited apart, clipping bends a tone towards a square but leaves its frequency in place.
Hits on windows wholly inside the carrier at Es/N0 = 20 to 30 dB, many of them clipped or with a scale step between the halves, are within 0.036 bin RMS of the true frequency (``make run-search_strong``).

Restart and settling
--------------------

A slot whose token has ``first`` set and state SEARCH restarts the channel's ring.
The unit pulses ``clear_valid`` for the channel one cycle after the update stage, sets the write position to word 0, byte 0, and drops the next 24 samples, counting the restart slot's own sample.
The DDC clears its delay lines on the same slot, and the cascade up to the search tap spans 298 channel frames, which is 18.6 search samples.
After 24 samples every sample comes from full delay lines.
Reset leaves every context as a restart does, so the first 24 samples after reset are dropped too.

Windows
-------

The window length N = 2^``window_log2(rate)`` comes from the token of each slot.
Counting the restart slot's search sample as sample 1, window k (k = 0, 1, 2 and so on) ends with sample 24 + N + k N/2.
Because N/2 is a multiple of 4 and writing starts at byte 0, every window ends on the last byte of a word.

.. list-table::
   :header-rows: 1

   * - Request field
     - Value
   * - ``end_word``
     - The ring word that holds the window's last sample.
   * - ``scale_first``, ``scale_second``
     - The scale during the older and the newer hop of the window. They differ by one step at most.
   * - ``end_frame``, ``end_stamp``
     - ``token.frame`` and ``taps.stamp`` of the slot that wrote the last sample.
   * - ``epoch``, ``log2_points``, ``search_range``, ``threshold``
     - From the same token.
   * - ``aid_active``, ``aid_frequency``, ``aid_range``, ``aid_threshold``
     - ``token.aid_active`` and the token's AID_FREQ, AID_RANGE and AID_THRESHOLD, from the same slot. They are copied whether ``aid_active`` is set or not.
   * - ``combined``
     - Set for a combined channel.
   * - ``lane1_present``
     - Set for a combined channel when every slot of the window's two hops had ``lane1_valid`` set.
   * - ``lane1_scale_first``, ``lane1_scale_second``
     - Lane 1's scales of the two hops, as for lane 0.

The four lane 1 fields are zero for a channel in the A or B setting.
A hop's slots are every slot of the channel in SEARCH after the last sample of the hop before, up to and including the slot of its own last sample, whether they bring a search sample or not.
The first hop after a restart begins with the slot after the last settling sample.
The restart slot and every slot up to and including the last settling sample belong to no hop.
``lane1_present`` comes from two flags in the context: one collects the current hop's slots, and the other holds the previous hop's.
A slot of a combined channel that belongs to a hop and has ``lane1_valid`` clear sets the current hop's flag.
At the hop's last sample the flag, including that slot, moves to the previous hop's flag and the current one is cleared, and a restart clears both.
With the DDC's rule for ``lane1_valid``, a set ``lane1_present`` means that B was present in every frame whose input reaches one of the window's samples.

Requests wait in a four-entry FIFO (``wr_fifo``) for ``req_ready``.
``wr_fft`` takes every request in the cycle it is offered, so the FIFO never holds more than one entry in practice, and an assertion flags a request lost to a full FIFO.

Ring memory
-----------

.. list-table::
   :header-rows: 1

   * - Memory
     - Depth x width
     - Port type
     - Contents
   * - Ring (``u_ring``)
     - 24,576 x 32
     - Single port (``wr_ram_1p``)
     - Word channel x 768 + w holds samples 4w to 4w + 3 of the channel's ring, the oldest in bits 7:0, each byte Q in 7:4 and I in 3:0.
   * - Lane 1 ring (``u_lane1_ring``)
     - 24,576 x 32
     - Single port (``wr_ram_1p``)
     - Lane 1's samples in the same layout, at the same address as lane 0's.
   * - Contexts
     - 32 x 71
     - Flops, reset
     - Scale, previous scale, antenna B flag, settle count, write word and byte, hop count, hop-full flag, level sum, and lane 1's scale, previous scale, level sum and two absence flags.
   * - Pending writes
     - 32 x 30
     - Flops, reset
     - One byte a lane waiting for the ring per channel, with its word, byte lane, a lane 1 flag and a valid bit.

A ring read has priority over a write in every cycle, so ``wr_fft`` gets its data on time whatever the tap traffic.
Each new sample waits in the channel's pending write until a cycle without a read, and the lowest channel with a pending byte goes first, as a masked byte write.
A read that finds a pending byte of the same channel and word merges it into the data it returns, so a request can be posted in the same slot as its last sample.
Every read returns both rings' words of the address, lane 1's in ``rd_data_lane1``, each with its own merge.
``wr_fft`` reads for at most N/4 = 512 cycles in a row and then runs its butterflies, so every pending write reaches the ring long before the channel's next sample, and an assertion checks it.

Assertions
----------

``wr_acqbuf_checker`` is bound into the unit by ``wr_acqbuf_bind.sv``, together with ``wr_handshake_checker`` on the request interface.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_read_latency``
     - ``rd_valid`` follows ``rd_en`` by exactly ``RING_READ_LATENCY`` cycles.
   * - ``a_read_in_ring``
     - A read names a word below 768.
   * - ``a_request_kept``
     - No window request meets a full FIFO.
   * - ``a_write_retired``
     - A channel's previous byte has reached the ring before its next sample arrives.
   * - ``a_slot_spacing``
     - No channel is in two pipeline stages at once.
   * - ``a_scale_at_hop``
     - The scale changes only at a hop end, by one step.
   * - ``a_scale_restart``
     - A restart that moves lane 0 to the other antenna sets the scale to 2, and every other restart keeps it.
   * - ``a_clear_on_restart``
     - ``clear_valid`` follows a restart slot.
   * - ``a_lane1_scale_at_hop``
     - Lane 1's scale changes only at a hop end, by one step.
   * - ``a_lane1_scale_restart``
     - A restart sets lane 1's scale to 2.

The cover points ``c_combined_window`` and ``c_combined_window_without_b`` count combined requests with and without ``lane1_present``.

Verification
------------

The search-lane tests (``dv/search``) run the unit with ``wr_fft`` on channels in the A setting.
The unit tests in ``dv/acqbuf`` drive ``tb_acqbuf`` alone from a C++ harness that plays the tap bus and the FFT's side of the window interface.
Every request is compared field by field, and every word of its window in both rings bit for bit, with a C++ model of the quantiser, the level control and the rings (``dv/acqbuf/acqbuf_model.h``).
The harness takes each request with ``req_ready`` low on a fifth of the cycles, reads the window's newest word at once and the rest in bursts of 16 reads, so that reads meet bytes still waiting for the ring.
A restart drops the reads still to come for its channel, as ``wr_fft`` drops the request.

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs and checks
   * - ``acqbuf_lanes``
     - 3,200 frames of 32 channels at every rate and antenna setting, with restarts, TIMING stretches, slots without a sample, levels from 60 to 90,000 tap LSBs on each lane (far over full scale) and ``lane1_valid`` clear in runs and single slots. Channel 0 searches combined throughout, so that both of its rings wrap.
   * - ``acqbuf_restart``
     - Lane 1 of four combined channels driven to scale 7, then two channels restarted into the A setting and back, and one restarted while combined. The first combined window after each restart has lane 1 scales of 2 and 2.
   * - ``acqbuf_present``
     - One slot with ``lane1_valid`` clear in each of six combined channels: in the middle of a hop, at a hop's last sample and at the next hop's first, at the last sample of the first hop, in a slot without a sample and in a settling sample. Exactly the windows whose hops hold the slot have ``lane1_present`` clear.

Each takes about 2 s in the simulator and about 20 s with Verilator, build included.
The model draws the aided settings of the token at random in every slot and compares them in every request.

