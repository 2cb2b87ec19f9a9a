Architecture
============

Wallowa-RX runs on one 80 MHz clock with one synchronous reset.
Samples arrive at 1.024 MS/s, so the block has 78 cycles per input sample and 1,250 cycles per channelizer frame of 16 input samples.
Every unit after the channelizer is one engine time-shared over the 32 channels, with the per-channel state in its own context memory.
A channel either searches or demodulates one burst, never both.

A channel's behaviour depends only on its own samples and settings.
Every state change that follows a shared engine's result takes effect at a fixed count of the channel's own frames after the data it used: a search hit 512 frames after the end of the window whose result reports it, a decoded header 32 frames after its request, and the end of DRAIN 256 frames after the frame was complete.
The engines' worst cases are inside those counts, so one channel's records do not depend on the traffic, commits or aborts of the others.

Data path
---------

.. code-block:: text

   AXIS -> wr_ingress -> wr_chan -> wr_ddc -+- search tap 4 kS/s -> wr_acqbuf -> wr_fft -------+
                                             |                                                  |
                                             +- tracking tap 16 samples/symbol -> wr_tsrch      |
                                                                                -> wr_trk       |
                                                                                -> wr_fsync     |
                                                                                   |            |
              wr_regs (APB, timebase) <--> wr_ctx (states, scheduler, records) <---+------------+
                                              |                            ^
                                              v                            |
                                           wr_dma (rings, AXI) <------- wr_vit

``wr_ingress`` takes the stream, removes DC, measures power and applies the AGC gain, and stamps the last sample of every frame with the timebase.
``wr_chan`` is a 2x-oversampled polyphase channelizer on an odd-stacked grid, so the radio's DC falls between channels 0 and 31.
``wr_ddc`` mixes each channel with its NCO and decimates it through seven halfband stages, giving a 4 kS/s search tap and a tracking tap at 16 samples per symbol.
``wr_acqbuf`` quantises the search tap into a 3,072-sample ring per channel and posts a window request every half window.
``wr_fft`` serves the requests earliest deadline first and sends a detection result for every window.
``wr_tsrch`` finds the symbol boundary, ``wr_trk`` tracks carrier and timing and emits soft symbols, and ``wr_fsync`` finds the sync word and buffers the coded block.
``wr_vit`` decodes headers and frames, checks the CRC and streams the payload into ``wr_dma``.
``wr_ctx`` runs every channel's state machine, issues one slot token per channel and frame, and writes every record header.
``wr_dma`` stages records per ring and writes them over AXI4, and ``wr_regs`` holds the registers, the shadow bank and the timebase.
``wr_node`` holds the node memory, which every DECODED record from ``wr_ctx`` updates and which the host reads, writes and loads into a channel's shadow settings through ``wr_regs``.

The interfaces between the units are specified in ``units.rst`` and each unit is described in ``design/``.

Two antennas
------------

A second stream carries antenna B from a receiver on the same sample clock.
``wr_ingress_b`` is a second ``wr_ingress`` behind its own clock gate, which is closed while B_ENABLE is clear.
``wr_chan`` pairs B's samples with A's by count in a skew buffer and runs its filter and FFT once for A and once for B in every frame, so the frames and their stamps come from A alone and at a fixed delay.
From ``wr_ddc`` on every unit has a second datapath lane that runs in lockstep with the first, on the same slot, token and context address, with separate data memories.
Lane 0 carries a single-antenna channel's antenna and lane 1 carries B for combined channels only, so a single-antenna channel uses exactly the datapath of a receiver with one antenna.
The FFT search adds the two lanes' powers, each normalised by its own noise floor, the timing search weights the lanes' energies by those floors, and ``wr_trk_combine`` combines the lanes' symbol sums with maximal-ratio weights ahead of the release's loops and estimators.

Cycle budgets
-------------

The figures are measured by the unit tests named in the last column.

.. list-table::
   :header-rows: 1

   * - Unit
     - Must sustain
     - Measured
     - Test
   * - ``wr_chan``
     - One frame of both antennas (2 x 384 MACs, two 32-point FFTs) per 1,250 cycles, announced exactly 1,600 cycles after its last sample
     - Every frame announced at 1,600 cycles, at least 248 cycles after both antennas' outputs were written
     - ``chan_flow``
   * - ``wr_ddc``
     - 32 slots of at most 34 cycles within 1,100 cycles
     - Slots of 12 to 28 cycles, 32 all-stage slots in 897 cycles
     - ``ddc_budget``
   * - ``wr_ddc``, every channel combined
     - The same
     - The same, lane 1 in lockstep with lane 0
     - ``ddc_budget_combined``
   * - ``wr_fft``
     - 32 windows of 2,048 points, each result within 8 ms of its window's end
     - 13,912 cycles per job, worst result 5.55 ms after its window's end; with every channel combined 16,121 cycles per job, worst 6.44 ms
     - ``fft_sched``, ``fft_sched_combined``
   * - ``wr_tsrch``, ``wr_trk``
     - One tap sample per slot, context update within 1,088 cycles
     - One tap sample per cycle, context written back after 6 and 11 cycles
     - ``tsrch_unit``, ``trk_unit``
   * - ``wr_vit``
     - A 128-byte frame in at most 0.1 ms (8,000 cycles)
     - 5,572 cycles, header job 340 cycles
     - ``vit_control``
   * - ``wr_ctx``
     - One event a cycle
     - One operation a cycle through a three-stage pipeline
     - ``ctx_random``
   * - ``wr_dma``
     - Records at AXI rate with half the cycles stalled
     - A record never waits for the bus, and a ring holds eight staged records
     - ``dma_stall``

Clock gates and reset
---------------------

``wr_ddc``, ``wr_fft`` and ``wr_vit`` each run from their own clock gate, enabled while the engine has a job queued or in flight and always while reset is asserted.
Antenna B's ingress in ``wr_ingress_b`` runs from a gate that is open while B_ENABLE is set, while reset is asserted and for 16 cycles after B_ENABLE clears.
No gate is driven by a channel's enable, so a channel that is switched off never freezes an engine.
Reset clears every control register.
Context memories are not cleared by reset, because a unit reinitialises a channel's context on the channel's first slot in a new state.

Memories
--------

Arrays of more than 4,096 bits sit behind ``wr_ram_1p`` or ``wr_ram_2p`` and map to the kit's SRAM macros.
Dual-port macros stop at 1,024 x 32, so a larger dual-port array is built from banks.
Smaller arrays stay in flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Depth x width
     - Port type
     - Implementation
   * - ``wr_chan``
     - Sample history, one for each antenna
     - 384 x 32
     - Single-port
     - SRAM macro
   * - ``wr_chan``
     - Output buffer
     - 128 x 72
     - Dual-port
     - SRAM macros
   * - ``wr_chan``
     - Antenna B's skew buffer
     - 64 x 39
     - Registers
     - Flops
   * - ``wr_ddc``
     - Delay lines
     - 2,048 x 32
     - Dual-port
     - SRAM macros in banks
   * - ``wr_ddc``
     - Partial sums
     - 256 x 48
     - Single-port
     - SRAM macro
   * - ``wr_ddc``
     - Delay lines, lane 1
     - 2,048 x 32
     - Dual-port
     - SRAM macros in banks
   * - ``wr_ddc``
     - Partial sums, lane 1
     - 256 x 48
     - Single-port
     - SRAM macro
   * - ``wr_ddc``
     - Control words
     - 32 x 42
     - Single-port
     - Flops
   * - ``wr_acqbuf``
     - Search rings
     - 24,576 x 32
     - Single-port
     - SRAM macros
   * - ``wr_acqbuf``
     - Search rings, lane 1
     - 24,576 x 32
     - Single-port
     - SRAM macros
   * - ``wr_fft``
     - Work banks 0 and 1
     - 1,024 x 32 each
     - Dual-port
     - SRAM macros
   * - ``wr_fft``
     - Lane 1 work banks 0 and 1
     - 1,024 x 32 each
     - Dual-port
     - SRAM macros
   * - ``wr_fft``
     - Request fields
     - 32 x 126
     - Dual-port
     - Flops
   * - ``wr_fft``
     - Combining fields
     - 32 x 8
     - Dual-port
     - Flops
   * - ``wr_tsrch``
     - Channel words
     - 32 x 110
     - Dual-port
     - Flops
   * - ``wr_tsrch``
     - Offset words
     - 512 x 91
     - Dual-port
     - SRAM macros in banks
   * - ``wr_tsrch``
     - Block sums
     - 4,096 x 28
     - Dual-port
     - SRAM macros in banks
   * - ``wr_trk``
     - Symbol state
     - 32 x 214
     - Dual-port
     - SRAM macros
   * - ``wr_trk``
     - Oscillator and moments
     - 32 x 64, 32 x 60
     - Dual-port
     - Flops
   * - ``wr_fsync``
     - Soft-symbol buffer, low bank
     - 8,192 x 32
     - Single-port
     - SRAM macros
   * - ``wr_fsync``
     - Soft-symbol buffer, high bank
     - 1,024 x 32
     - Single-port
     - SRAM macro
   * - ``wr_vit``
     - Survivor memory
     - 2,048 x 64
     - Single-port
     - SRAM macro
   * - ``wr_ctx``
     - Burst information
     - 32 x 226
     - Single-port
     - SRAM macro
   * - ``wr_ctx``
     - Active settings
     - 32 x 91
     - Dual-port
     - Flops
   * - ``wr_dma``
     - Staging
     - 1,024 x 64
     - Dual-port
     - SRAM macros in banks
   * - ``wr_node``
     - Node entries
     - 256 x 56
     - Single-port
     - SRAM macro
   * - ``wr_node``
     - Valid bits
     - 256 x 1
     - Registers
     - Flops
