wr_fsync
========

The frame synchronizer keeps a small context for each of the 32 channels and processes one soft symbol at a time as ``wr_trk`` delivers it.
In TRACK it slides the hard decisions past the channel's sync word, and after a sync it writes the coded symbols into the channel's soft buffer, posts the decoder jobs and reports the frame's progress to ``wr_ctx``.
Nothing in the unit waits on another channel, and no symbol is ever held back, because ``wr_symbol_if`` has no backpressure.

.. list-table::
   :header-rows: 1

   * - Interface
     - Modport
     - Use
   * - ``taps``
     - ``wr_tap_if.sink``
     - Token of every slot: epoch, state, ``first``, sync word, tolerance, rate and ``coded_length``.
   * - ``symbols``
     - ``wr_symbol_if.sink``
     - Soft symbols of TRACK and FRAME.
   * - ``jobs``
     - ``wr_vitjob_if.fsync``
     - Header and frame jobs, soft buffer reads, buffer release.
   * - ``events``
     - ``wr_event_if.source``
     - ``EV_SYNC``, ``EV_NO_SYNC``, ``EV_BUSY`` and ``EV_FRAME_COMPLETE``.

Channel context
---------------

Each tap pulse copies the token's epoch, sync word, tolerance, rate and ``coded_length`` into the channel's entry.
A token with ``first`` set restarts the channel: TRACK starts the sync search with an empty history, FRAME leaves the channel as it is (the sync that led to FRAME has already started the store), and every other state stops the channel.
A symbol is used only when its epoch equals the epoch of the channel's last token, and only while the channel searches or stores.

.. list-table::
   :header-rows: 1

   * - Phase
     - Entered on
     - Symbols
   * - Idle
     - Reset, a ``first`` token in a state other than TRACK or FRAME, ``EV_NO_SYNC``, ``EV_BUSY``
     - Ignored.
   * - Hunt
     - A ``first`` token in TRACK
     - Shifted into the history. From the 32nd symbol on, each one is a sync test.
   * - Store
     - ``EV_SYNC``
     - Written to the buffer, negated after an inverted sync.
   * - Done
     - ``EV_FRAME_COMPLETE``, or the buffer full
     - Ignored.

The sync test runs only once 32 decisions of the current TRACK have arrived, so a history left from before TRACK can never match.
When the 128th symbol of TRACK brings no sync, ``EV_NO_SYNC`` is sent on that symbol.
A sync found while the channel's owner bit is set gives ``EV_BUSY`` instead of ``EV_SYNC``, and the channel goes idle.

Negation saturates: after an inverted sync a received -8 is stored as +7.
Every other value v is stored as -v.

The store stops at 2,304 symbols, the size of the buffer.
A frame whose length is known earlier completes on the symbol that brings the stored count to ``coded_length``.
If ``coded_length`` arrives only after that count has been passed, the frame completes on the next symbol.

Owner bit
---------

The owner bit of a channel is set on the symbol that completes its frame and cleared by ``release_valid`` from ``wr_vit``, or by reset.
It is not cleared by a state change or an epoch change, because the buffer may still be in use by a job of the old epoch.
When a release and a new frame of the same channel land in the same cycle, the new frame wins.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - ``symbols.valid``.
   * - 1
     - Input register. Context read, history shift, Hamming distance to the sync word, stamp less ``chain_delay_ns(rate)``.
   * - 2
     - Decision, context write, owner bit, buffer write queued.
   * - 3
     - Event register.
   * - 4
     - ``events.valid``, when the event queue was empty.

A second symbol of the same channel may follow in the next cycle, because the context read takes the decision stage's result when both stages hold the same channel.
A symbol must reach the unit at least two cycles before the next tap pulse of its channel, or a ``first`` token can overwrite the context between the symbol's read and its write.

Soft buffer
-----------

The buffer holds 288 words of eight symbols for each channel, in two single-port banks.
Words 0 to 255 of channel c are at address 256 c + w of the low bank, and words 256 to 287 at address 32 c + (w - 256) of the high bank, so no address needs a multiplier.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
     - Contents
   * - Low bank
     - 8,192 x 32
     - Single port, bit mask
     - Words 0 to 255 of every channel
   * - High bank
     - 1,024 x 32
     - Single port, bit mask
     - Words 256 to 287 of every channel
   * - Event queue
     - 32 x 106
     - Flops (``wr_fifo``)
     - Events waiting for ``wr_ctx``
   * - Write queue
     - 8 x 66
     - Flops (``wr_fifo``)
     - Symbol writes waiting for their bank
   * - Job queue
     - 4 x 49
     - Flops (``wr_fifo``)
     - Jobs waiting for ``wr_vit``

A read drives its bank in the cycle of ``rd_en``, and the word is registered in the next cycle, so ``rd_data`` comes from a flop exactly ``SOFT_READ_LATENCY`` (2) cycles after ``rd_en``.
Reads always win their bank.
A symbol write takes the nibble's bit mask and waits in the write queue for a cycle in which its bank is not read.
``wr_vit`` keeps one read in flight, so at least two cycles in three are free for writes.

Jobs and events
---------------

A job is posted only when the write of its last symbol leaves the write queue, so ``wr_vit`` can never read a word before it is complete.
The header job goes out with the 128th coded symbol and the frame job with the last one.
A job's ``frame`` is the ``frame`` of that symbol.
``EV_FRAME_COMPLETE`` carries ``loop_word``, ``esn0`` and ``b_share`` of the last symbol, with ``b_share`` in ``aux[23:16]``.

The event queue holds 32 events.
``wr_ctx`` applies a lane event before the channel's next token, and a channel brings at most one symbol per slot, so no more than one event per channel can be waiting.
The bound checker flags any push into a full queue as a lost event, and the same for the write and job queues.

Verification
------------

The testbench feeds all channels slot by slot, plays ``wr_ctx`` and ``wr_vit`` around the unit, and compares every event, job and buffer word with a model written from the unit interface specification.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``fsync_sync``
     - Both polarities, syncs at the tolerance and misses at one error past it, bursts with no sync word, 32 channels at once, events ready on 30 % of cycles.
   * - ``fsync_frame``
     - Frames of 8 to 128 bytes, header and frame jobs, buffer contents read back, busy buffers, aborts in mid-burst, job and event backpressure.
   * - ``fsync_reset``
     - Reset with frames and jobs in flight, a token and a read in the first cycle after reset.
   * - ``fsync_frame_cells``
     - ``fsync_frame`` on the kit's SRAM macro models.
   * - ``fsync_share``
     - Frames on 32 channels with a new ``b_share`` on every symbol and on the idle symbol bus, so that only the share of the frame's last coded symbol matches in ``EV_FRAME_COMPLETE``.
