wr_vit
======

The decoder is one engine shared by the 32 channels.
It takes header and frame jobs from ``wr_fsync``, reads the channel's soft symbols, runs a 64-state soft-decision Viterbi decoder with full traceback, and reports the result to ``wr_ctx``.
A frame job also checks the CRC and streams the payload into a ``wr_dma`` payload buffer.
One job runs at a time and is never pre-empted.

.. list-table::
   :header-rows: 1

   * - Interface
     - Modport
     - Use
   * - ``taps``
     - ``wr_tap_if.sink``
     - Channel and epoch of every slot token.
   * - ``jobs``
     - ``wr_vitjob_if.vit``
     - Jobs in, soft buffer reads out, buffer release.
   * - ``payload``
     - ``wr_payload_if.vit``
     - Buffer claim and payload beats.
   * - ``events``
     - ``wr_event_if.source``
     - ``EV_HEADER`` and ``EV_DECODE_DONE``.

Job intake and clock gate
-------------------------

Jobs enter one of two queues of 32 entries, one for header jobs and one for frame jobs.
``job_ready`` is high whenever neither queue is full and ``rst_n`` is high.
The sequencer takes the head of the header queue whenever it holds a job, and a frame job only when no header job waits.

The queues and a table of each channel's epoch run on ``clk``.
The table follows the epoch of every token on the tap bus.
Everything else runs on ``engine_clk``, the output of a ``wr_clkgate`` enabled while ``rst_n`` is low, while a job waits in a queue, or while the sequencer is busy.
The sequencer counts as busy from the moment it takes a job until its event has been accepted, and for the cycle after it pulses ``release_valid`` or ``claim_valid``.

At the start of a job the job's epoch is compared with the channel's entry in the table.
A job of an older epoch is dropped without an event.
A dropped frame job pulses ``release_valid`` for its channel, and a dropped header job does nothing.
A channel whose token has not been seen since reset has no entry, and its jobs always run.
Note that a channel in OFF sends no tokens, so a job of a channel that was switched off runs to the end and ``wr_ctx`` discards its result by the epoch check.

Forward pass
------------

The state is the last six info bits, newest in bit 5, as in the unit interface specification.
State 2k and state 2k + 1 lead to state k with info bit 0 and to state k + 32 with info bit 1, so each butterfly k of the 32 reads two old metrics and writes two new ones.
Eight butterflies run each cycle, so a trellis step takes four cycles (butterflies 0 to 7, 8 to 15, 16 to 23, 24 to 31).
The old metrics shift past the eight butterflies 16 at a time, and the new ones are collected in two shift registers, so no metric is read through a wide multiplexer.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - Soft symbol y
     - 4-bit two's complement, -8 to +7, positive for bit 0.
   * - Branch metric
     - Unsigned 6 bits, 0 to 32: (8 - y) for each expected 0 plus (8 + y) for each expected 1, over the step's two symbols. This is the correlation loss offset by 16, so every branch of a step carries the same offset.
   * - Path metric
     - Unsigned 10 bits, wrapping. Two metrics are compared by the sign of their 10-bit difference.
   * - Start
     - State 0 at 0, every other state at 256.

The spread of the path metrics stays below 192 once every state is reached (six steps of at most 32), and below 448 in the first six steps, so the wrapping compare is exact.

The decisions of a step form one 64-bit word (bit s set when state s came from its odd predecessor), written to the survivor memory at the step's address.
These rules fix every decision, so a reference decoder that applies them gives the same bits:

* A new metric takes the odd predecessor only when its sum is strictly smaller. On equal sums it takes the even predecessor.
* A header job traces back from the state of smallest metric after 64 steps, the lowest state number on equal metrics.
* A frame job traces back from state 0.

The soft buffer is read one word (four steps) at a time into a two-word prefetch queue, with one read in flight.
The first word is waited for, and every later word arrives more than ten cycles before its first step.
A job of N steps reads words 0 to ceil(N / 4) - 1 of its channel.
A frame job pulses ``release_valid`` as soon as its last step is computed, so ``wr_fsync`` may take a new sync on the channel while the traceback and the payload still run.

A header job then searches the 64 final metrics for the smallest, eight states a cycle, with the winner of each group registered before it is compared with the best so far.

Traceback and bit buffer
------------------------

The traceback reads one survivor word a cycle, from the last step back to step 0.
Each word is registered before it selects the decision bit, so the memory's access time does not enter the loop that forms the next state.
The info bit of step n is bit 5 of the state that step n leads to.

Bits 0 to 15 go to the header register.
For a frame job, bit n from 16 on goes to the bit buffer at payload bit p = n - 16, in byte p / 8 at bit position 7 - (p mod 8).
The bit buffer's word w therefore holds payload bytes 8w to 8w + 7, byte k in bits 8(k mod 8) + 7 to 8(k mod 8), which is the beat format of ``wr_payload_if``.

Payload and CRC
---------------

After the traceback the frame job claims the lowest free payload buffer.
If neither is free it waits, with the engine clock running, until one is.
The payload length L is taken from the job, L = (steps - 54) / 8, never from the decoded header, so a corrupted header cannot make the walk run past the frame.

The walk feeds the two header bytes and then the payload bytes, one byte a cycle, to a reflected CRC-32.
It sends each group of eight payload bytes as one beat as soon as the group is complete, with the bytes past L set to zero and ``beat_last`` on the final beat.
It then reads the four received CRC bytes, most significant first, and sets CRC good when they equal the complement of the computed CRC.

``EV_DECODE_DONE`` carries the header decoded in the frame job in ``data[15:0]``, CRC good in ``aux[0]``, 1 in ``aux[1]`` and the buffer number in ``aux[2]``.
A frame job always fills a buffer, whether or not its CRC is good.

Cycle budget
------------

.. list-table::
   :header-rows: 1

   * - Phase
     - Header job
     - Frame job, 128 bytes
   * - Forward pass, 4 cycles a step
     - 256
     - 4,312
   * - Traceback, 1 cycle a step
     - 64
     - 1,078
   * - Payload walk (10 cycles a beat) and CRC
     - 0
     - 169
   * - Start, first soft word, best-state search and hand-offs
     - 20
     - 13
   * - Measured, job accepted to event valid
     - 340
     - 5,572

The 128-byte frame takes 5,572 cycles, 70 us at 80 MHz, against the 8,000 cycles (0.1 ms) that the architecture allows.
The bound checker counts every job's own cycles, leaving out the waits for a payload buffer, for ``beat_ready`` and for ``events.ready``, and flags a job that passes 8,000.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
     - Contents
   * - Survivor memory
     - 2,048 x 64
     - Single port
     - One decision word per trellis step, written by the forward pass and read by the traceback
   * - Bit buffer
     - 32 x 64
     - Single port, bit mask (flops)
     - Payload, CRC and tail bits of a frame job, 1,062 bits at most
   * - Header queue
     - 32 x 49
     - Flops (``wr_fifo``)
     - Waiting header jobs
   * - Frame queue
     - 32 x 49
     - Flops (``wr_fifo``)
     - Waiting frame jobs

Verification
------------

The testbench plays ``wr_fsync``'s soft buffer, ``wr_dma``'s payload buffers and ``wr_ctx``'s event sink around the unit.
Frames are built with the shared air-format model (``dv/common/wr_air.cpp``), and every result is compared with a reference decoder written from the rules above, which in turn must agree with the shared model's decoder on every frame job.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``vit_decode``
     - Frames of 8 to 128 bytes, clean and from 8 dB down to -2 dB Es/N0, frames with a payload bit changed under a valid CRC, header jobs, random ``beat_ready``, ``events.ready`` and buffer release.
   * - ``vit_control``
     - The 128-byte frame and a header job on an idle decoder (cycle counts), header jobs ahead of a waiting frame job, stale jobs dropped with and without release, a job kept when its epoch changes after its start, a 3,000-cycle wait for a buffer, a 1,000-cycle event stall, reset in mid-job and a job in the first cycle after reset, the engine clock gated when idle.
   * - ``vit_decode_cells``
     - ``vit_decode`` on the kit's SRAM macro and clock gate models.
