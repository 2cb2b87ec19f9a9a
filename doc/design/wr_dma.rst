wr_dma
======

The record writer takes record requests from ``wr_ctx`` and payloads from ``wr_vit``, stages each record per ring, and writes it to its ring slot over the AXI4 manager.

Intake
------

Two payload buffers of 16 x 64 bits hold the payloads that ``wr_vit`` streams in.
A buffer is claimed by ``wr_vit`` and freed when ``wr_ctx`` commits, drops or discards it.
An accepted record is copied into its ring's staging queue, the four header beats first and then the payload beats, one beat a cycle.
``records.ready`` is low only during that copy, so it is never low for more than 20 cycles.
A record for a ring that is not applied, is halted, or has a full staging queue is dropped and counted in the ring's drop counter, and its payload buffer is freed.

Staging
-------

Each ring has a queue of eight entries of 32 beats in one dual-port RAM (1,024 x 64, port A writes, port B reads).
An entry holds the four header beats at beats 0 to 3 and the payload from beat 4.
The queue keeps its order, so the records of one ring reach memory in the order they were accepted.

Writer
------

One writer serves the rings round-robin and handles one record at a time.
A ring is served when its queue is not empty, it is applied and not halted, no switch or restart is pending, and it has a free slot (the claimed index less the consumer index is below the slot count).
The writer sends the payload burst (at slot offset 32) and then the header burst (at offset 0), each as one INCR burst of 64-bit beats.
Staged beats go through a four-entry FIFO to the W channel, so a stalled ``wready`` never loses a RAM read.
Up to four bursts may wait for their responses.
A tracker FIFO keeps the ring, kind and address of each burst in issue order, because the manager uses a single ID and the responses return in order.

The producer index moves on the header's response.
An error response halts the ring and logs the burst's address and response.
Every record of a halted ring is counted as dropped at its header response, and the records left in its queue are flushed and counted one per cycle.
RESTART takes effect once no burst of the ring is outstanding, and the writer continues from the producer index.

An APPLY waits until the ring has no burst outstanding and no record in progress.
The switch then loads the held base and size, moves the producer index to LAST_PRODUCER and restarts both indices at 0.
The writer waits until the host's consumer register reads 0 before it serves the moved ring again.

Coalescing counts the records written since the last record interrupt and fires at COALESCE_COUNT (a count of 0 acts as 1), or when COALESCE_TIMEOUT cycles have passed since the first record not yet signalled.

Budget
------

A decoded record of 128 bytes takes 20 data beats and two address transfers, so the writer needs at least 22 cycles a record without stalls.
At the highest record rate of the block (32 channels at 1,000 symbols/s, one short burst each every 0.2 s) this is far below 1 % of the bus, so the staging only fills when the host lets a ring fill or the bus stalls for milliseconds.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Port type
   * - Staging
     - 1,024 x 64
     - Dual-port, one write and one read port
   * - Payload buffers
     - 2 x 16 x 64
     - Flops
