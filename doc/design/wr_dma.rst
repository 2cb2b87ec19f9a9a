wr_dma
======

The record writer takes record requests from ``wr_ctx`` and payloads from ``wr_vit``, stages each record per ring, and writes it to its ring slot over the AXI4 manager.

Intake
------

Two payload buffers of 16 x 64 bits hold the payloads that ``wr_vit`` streams in.
A buffer is claimed by ``wr_vit`` and freed when ``wr_ctx`` commits, drops or discards it.
An accepted record is copied into its ring's staging queue, the four header beats first and then the payload beats, one beat a cycle.
The writer reads no header field except the ring bits of the channel and masks none, so the ANTENNA, B share and Aided fields pass through as ``wr_ctx`` packs them (``dma_fields`` checks ANTENNA and B share in the written slots).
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

Formal proof
------------

SymbiYosys proves that the writer neither loses nor duplicates a record.
The proof in ``formal/dma`` builds ``wr_dma`` with two rings and a staging depth of two, and ``make formal`` runs it with the other proofs of the block (results and logs in ``build/formal``).
It has two tasks:

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Run time
   * - ``prove``
     - k-induction of depth 12 (smtbmc with Yices), unbounded
     - 10 to 40 s
   * - ``cover``
     - every cover point reached within 40 cycles of reset
     - 10 to 40 s

The properties sit in ``rtl/wr_dma/wr_dma_props.sv``, which is bound into ``wr_dma`` by ``wr_dma_props_bind.sv``.
The module keeps an auxiliary model of the unit: a balance per ring, the payload length of every staged record in staging order, and the bursts from their start to their write response in issue order.
Each property is written twice in it, as an immediate assertion for the proof (under ``FORMAL``) and as a concurrent assertion that runs in the unit tests of ``dv/dma``.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``a_count_balance``
     - Per ring, the records accepted (discards excluded) less the records counted in DROPS and the producer advances equal the records in flight: the one being copied, those staged, and those whose header burst has started but not been answered. It is checked while DROPS is below its saturation value.
   * - ``a_count_producer_step``
     - The producer index moves by at most one a cycle.
   * - ``a_count_producer_on_header``
     - The producer index moves only in the cycle after an OKAY response to a header burst of that ring while the ring is not halted.
   * - ``a_count_switch_clears``
     - A switch leaves the producer index at 0. The balance follows the old count through LAST_PRODUCER.
   * - ``a_count_pop_staged``, ``a_order_staged_fits``
     - A ring pops only a staged record and never stages more than its depth.
   * - ``a_count_discard_quiet``
     - A discard starts no copy. With the balance, a discard can therefore neither be written, counted nor advance an index.
   * - ``a_order_payload_burst``, ``a_order_header_burst``
     - A payload burst has exactly the beats that the payload buffer received, and a header burst has four.
   * - ``a_order_payload_first``, ``a_order_no_stray_payload``
     - The header burst of a record with a payload starts right after that record's payload burst, and a header-only record has no payload burst.
   * - ``a_order_header_next``, ``a_order_same_slot``
     - The burst after a payload burst is its header burst, in the same ring and the same 256-byte slot.
   * - ``a_bus_outstanding``
     - At most four bursts wait for their responses.
   * - ``a_bus_aw_started``, ``a_bus_aw_shape``
     - Every address transfer belongs to a started burst and carries its length and slot offset.
   * - ``a_bus_aw_held``, ``a_bus_w_held``
     - A stalled address or data transfer keeps its valid and every payload field until it is accepted.

The environment is constrained only as the interfaces are specified:

.. list-table::
   :header-rows: 1

   * - Assumption
     - Source
   * - Reset in the first cycle, then any reset pattern
     - Proof start
   * - A record's ``valid`` stays high until ``ready``
     - Handshake of ``wr_record_if``
   * - ``wr_vit`` claims only a free buffer
     - "Payloads and records" in the unit interfaces
   * - Ring bases are 256-byte aligned
     - BASE_LO in the register map
   * - A write response comes only for a burst whose address was accepted, with OKAY, SLVERR or DECERR
     - AXI4
   * - At most two payload beats after each claim
     - Proof size

Ring settings, APPLY, RESTART, the consumer index, the stalls of all three AXI channels and the response codes are otherwise free.
The response rule is looser than AXI4, which also waits for the burst's last data beat, so the proof covers a subordinate that answers early.

Two parts of the design are abstracted, and neither can hide a fault in the properties above.
The staging RAM is replaced by ``formal/dma/wr_ram_2p_free.sv``, whose read data are free inputs of the harness, so the proof holds for any contents.
Payloads are limited to one or two beats, which exercises the payload path with single and multi-beat bursts while the header bursts keep four beats.

The harness ``formal/dma/wr_dma_formal.sv`` also carries auxiliary invariants (named ``ah_``), which tie the writer state, the tracker and data FIFOs and the staging queues to the auxiliary model.
They are proved along with the properties and make the induction start from states the design can reach.
The cover points show that the proof reaches a written record, a payload followed by its header, four bursts outstanding, a drop on full staging, an error halt, a flush, a switch after written records and a discard.

The proof does not check which staging beats are read into a burst, the number of W beats of a burst, or that a switch waits for the ring's outstanding bursts.
The unit tests compare the written memory and the W beats of every burst with their own model.
