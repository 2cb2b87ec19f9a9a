wr_node
=======

The node memory keeps one entry for each of the 256 node IDs.
The frequency and the stamp time of every entry sit in one single-port RAM of 256 words of 56 bits behind ``wr_ram_1p`` (frequency in bits 55:24, stamp time in bits 23:0).
The valid bits sit in 256 flops of their own, which reset clears, so the RAM itself needs no reset.
A synthesized build maps the RAM to one 256 x 64 macro.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Port
     - Direction
     - Use
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset.
   * - ``updates``
     - ``wr_node_update_if.sink``
     - Block updates from ``wr_ctx``, one for each DECODED record.
   * - ``host``
     - ``wr_node_host_if.memory``
     - Settings, clear and host accesses from ``wr_regs``.

Arbiter
-------

The RAM takes at most one access a cycle, either a block update or a host access.
You can model the unit exactly with the following rules, in which every signal is the value in the current cycle and every flop changes at the end of it.

* A host access waits when ``request`` is high and the flops ``granted`` and ``done`` are both low.
* An update wants the RAM when ``updates.valid`` and ``update_enable`` are both high.
* The host access is granted when it waits and either no update wants the RAM or the flop ``passed`` is set.
* Otherwise an update that wants the RAM is granted.
* ``updates.ready`` is high when ``updates.valid`` is high and the host access is not granted while ``update_enable`` is set. With ``update_enable`` clear, every update is therefore taken in its first cycle and dropped.
* ``passed`` is set at the end of a cycle in which a waiting host access lost the RAM to an update, and cleared at the end of every other cycle.
* ``granted`` is set at the end of the cycle in which the host access was granted, and ``done`` at the end of the cycle in which ``granted`` is set. Each is therefore a one-cycle pulse, and ``done`` comes 2 cycles after the grant.

Nothing is granted and ``updates.ready`` is low while ``rst_n`` is low, and ``passed``, ``granted`` and ``done`` reset to 0.

The update goes first when both wait, and the host access goes in the next cycle however many updates follow.
So an update is taken in the cycle that it is offered or in the next one, and ``done`` comes 2 or 3 cycles after the first cycle of ``request``.
That is within the promises of 2 and 4 cycles in the unit interfaces.
Updates are written in the cycle in which they are taken, with no queue, so they reach the RAM in arrival order.

Writes
------

A granted update writes the RAM word ``updates.update.node`` with its frequency and stamp time and sets the node's valid bit.
A granted host write (``kind`` = ``NODE_WRITE``) writes the RAM word ``node`` with ``write_entry.frequency`` and ``write_entry.stamp_time`` and sets the node's valid bit to ``write_entry.valid``.
A ``clear`` pulse clears all 256 valid bits at the end of its cycle.
It takes precedence over a write in the same cycle, so that entry ends invalid as well.
The RAM data of a cleared entry is left as it is.

Reads
-----

A granted host read (``kind`` = ``NODE_READ``) reads the RAM word ``node`` in the grant cycle.
In the cycle of ``granted`` the word from the RAM and the node's valid bit as it stands in that cycle are registered, so that the RAM's output does not drive the age compare.
The answer is given in the cycle of ``done``:

* ``read_entry.valid`` is the registered valid bit. It takes in every update and host write granted before the read, and a ``clear`` in the grant cycle or earlier.
* ``read_entry.frequency`` and ``read_entry.stamp_time`` are the registered RAM word when the valid bit is set, and 0 otherwise.
* ``read_fresh`` is set when the valid bit is set and either ``max_age`` is 0 or the age is at most ``max_age``. The age is (``now_time`` - ``stamp_time``) mod 2^24, with ``now_time`` and ``max_age`` of the cycle of ``done``.

Because ``max_age`` is 23 bits wide, an age of 2^23 or more (a stamp in the future) never passes the compare, so such an entry is stale whenever ``max_age`` is not 0.
An update granted after the grant cycle of the read is not seen by it.
Outside the cycle of ``done`` of a read, ``read_entry`` and ``read_fresh`` are 0, and a write's ``done`` also comes with both at 0.

Same-cycle cases
----------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - An update and a host access wait in the same cycle.
     - The update is written in that cycle and the host access is granted in the next, so a read sees the update and a host write overwrites it.
   * - An update arrives in the cycle after a host access lost the RAM.
     - The host access is granted, and the update is taken one cycle later.
   * - ``clear`` in the cycle of a granted write.
     - The entry ends invalid.
   * - ``clear`` in the grant cycle of a read.
     - The read answers the entry as invalid.
   * - ``clear`` in the cycle of ``granted`` or ``done`` of a read.
     - The read answers the entry as it was before the clear.

Checker
-------

``wr_node_checker`` is bound to the unit by ``wr_node_bind``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Checks
   * - ``a_one_access``
     - The RAM is never granted to an update and the host in the same cycle.
   * - ``a_done_in_time``
     - ``done`` comes within 4 cycles of every cycle in which ``request`` is high and ``done`` is low.
   * - ``a_done_with_request``
     - ``done`` is high only while ``request`` is high.
   * - ``a_update_in_time``
     - An update offered and not taken is taken within 2 cycles.
   * - ``a_update_written``
     - An update taken while ``update_enable`` is set writes the RAM word of its node with its own data in the same cycle, so no update is lost and updates are written in arrival order.
   * - ``a_update_sets_valid``
     - The valid bit of a written update's node is set in the next cycle unless ``clear`` was high.
   * - ``a_clear_empties``
     - Every valid bit is clear in the cycle after ``clear``.
   * - ``a_invalid_reads_zero``
     - A read answered with the valid bit clear has every field and ``read_fresh`` at 0.

Cover points record an update and a host access waiting in the same cycle (``c_update_meets_host``), ``clear`` while an update or a host access waits (``c_clear_with_access``), a read of an invalid entry (``c_read_invalid``), a read of a stale entry with an age below 2^23 (``c_read_stale``) and a read of an entry stamped in the future (``c_read_future``).

Budget
------

Updates come at most once for each DECODED record, a few a second, and the host makes one access at a time, so the RAM is idle almost always.
The worst wait of the host is one cycle behind an update, and the worst wait of an update is one cycle behind the host.
The registered answer costs the host one cycle and leaves the path from the RAM's output to a flop.

Synthesis
---------

Synthesis of the unit alone (``make synth DESIGN=wr_node DESIGN_LIST=syn/blocks/wr_node.f``) gives 3,078 cells, 316 of them flops, and one 256 x 64 SRAM macro, and meets the 12.5 ns clock by an estimated 0.10 ns.
The worst path runs from the ``now_time`` input through the age compare to ``read_fresh``, which the unit interfaces require in the cycle of ``done``.
The constraints give each port 3 ns of board timing, whereas in the whole block this path starts at the timebase flops and ends at flops of ``wr_regs``.
The unit has not been laid out.

