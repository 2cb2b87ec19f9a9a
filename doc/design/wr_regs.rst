wr_regs
=======

The register block is an APB4 target on ``clk``.
Every register is held in flops and answers in the access phase without wait states, except the channel status block, which asks ``wr_ctx`` for the channel's state and settings and answers once they arrive (two to six wait states), the three node memory accesses (Node memory below) and a write of COMMIT (Commit handshake below).

The whole decode (region, global offset, ring and offset, channel and word) is taken from ``paddr`` with bits 1:0 cleared, so an access at byte offset 1, 2 or 3 of a word reaches the register of that word in every region, as at its word address.
An address not in the map returns PSLVERR in the first cycle of the access phase and reads as 0, and a write to it changes nothing.
The active words are packed from ``status_cfg`` by ``settings_words`` as they come, and ``wr_ctx`` supplies the shadow words' reset values for a channel that has not adopted since reset.

CTRL stores POWER_LOG2 as written when it is 10 or more and stores 10 for a smaller value, so the AGC never runs power blocks shorter than 1,024 samples.
The DDC follows the AGC's gain steps exactly only down to that length (``wr_ddc``, Gain at the tracking tap).
The other fields of CTRL are stored as written.
The bound checker's ``a_power_log2_min`` flags a POWER_LOG2 below 10 on ``global_cfg``.

The shadow bank holds six words per channel (CFG, SEARCH, SYNC, LOOP, AID, AID_FREQ), and the channel status block answers STATE and the six active words packed by ``settings_words``.
Their reset values are packed by ``settings_words`` from ``SETTINGS_RESET`` in ``wr_pkg``, the constant that ``wr_ctx`` also reports for a channel that has not adopted since reset, and they equal the register header's ``WR_CFG_RESET``, ``WR_SEARCH_RESET``, ``WR_SYNC_RESET``, ``WR_LOOP_RESET``, ``WR_AID_RESET`` and ``WR_AID_FREQ_RESET``.
AID keeps bits 0, 13:8 and 31:16 of a write, and AID_FREQ keeps all 32 bits.
A write to COMMIT increments the epoch and pulses ``commit_valid`` one cycle later, with the mask and abort bit of that write.
The same write locks the shadow words of every channel in the mask.
A channel is unlocked by ``unlock_valid`` from ``wr_ctx``, except in the cycle in which ``commit_valid`` names the channel again, so a newer commit always keeps the lock.

Commit handshake
----------------

A write of COMMIT completes only in a cycle in which ``commit_ready`` is high and ``commit_valid`` is low.
Until then PREADY stays low and nothing changes, so the epoch steps and ``commit_valid`` pulses exactly once for each COMMIT write, in the cycle after PREADY.
A COMMIT write with partial strobes returns PSLVERR at once without waiting for ``commit_ready``, and it issues no commit.
How long a COMMIT write may wait is bounded by ``wr_ctx``, which drives ``commit_ready``, so ``a_wait_states`` does not count the cycles in which ``commit_wait`` holds PREADY low.
The bound checker also requires ``commit_ready`` in the cycle before each ``commit_valid`` (``a_commit_after_ready``) and a pulse one cycle long (``a_commit_pulse``).

The ring registers hold the base and size until a write to APPLY pulses ``apply`` for that ring.
APPLY reads as 1 until ``wr_dma`` reports the switch, which also clears the ring's CONSUMER register.

The timebase sits in ``wr_regs_timebase`` and adds TB_STEP_NS and TB_STEP_FRAC every cycle.
PPS passes through a ``wr_sync`` synchronizer, and its rising edge captures the timebase and, when armed, loads TB_LOAD in the same cycle.
Reading TB_NOW_LO captures the upper half for the following read of TB_NOW_HI.

PPS across reset
----------------

Both flops of the synchronizer and ``pps_previous`` reset to 1.
A ``pps`` that is high when reset ends therefore gives no edge, and PPS_CAPTURE stays 0 and the PPS bit of IRQ_STATUS stays clear until ``pps`` has been sampled low after reset and then rises.
Every rise after such a low sample is taken as before.

The edge is seen only if the first flop samples the low level and then the high level at least once each.
A level is sure to be sampled once if it lasts one clock period plus the setup and hold window of that flop, and a sample that falls on an edge of ``pps`` resolves to either level without adding an edge.
The shortest levels that are sure to be taken at 12.5 ns are given below.
The setup and hold window was read from the liberty tables of ``sg13g2_dfrbp_1`` (below 0.84 ns setup and 0.31 ns hold at the slow corner), and 15 ns leaves the rest for clock jitter.
No simulation checks these figures, because the testbench is cycle based.

.. list-table::
   :header-rows: 1

   * - Level of ``pps``
     - Shortest time that is sure to be taken
   * - High
     - 15 ns (one period of 12.5 ns plus setup and hold)
   * - Low
     - 15 ns (one period of 12.5 ns plus setup and hold)

IRQ_STATUS bits are set by one-cycle pulses (ring record interrupts, overflow, missed window, PPS, B lost, B overflow) or by changes of ring state (a new halt, a change of a drop counter), and are cleared by writing 1.
``irq_records`` and ``irq_events`` are registered ORs of the enabled bits, with bits 16 and 17 in the events group.

Antenna B
---------

CTRL bit 12 drives ``global_cfg.b_enable`` and B_LOSS_FRAMES drives ``global_cfg.b_loss_frames`` as written, so a value of 0 reaches ``wr_chan``, which takes it as 1.
POWER_B and GAIN_B read ``power_level_b`` and ``gain_level_b`` of ``wr_ingress_b``, which hold their reset values while B is disabled.
OVERFLOWS_B counts ``overflow_event_b`` and B_SLIPS counts ``b_slip``, both saturating at 0xFFFFFFFF.
``wr_chan`` decides when a slip counts, so the register block counts every pulse.

B_STATUS.PAIRED is ``b_paired`` gated by B_ENABLE.
LOST is a flop set by ``b_lost`` and cleared by the next rising edge of ``b_paired``, and it is held clear while B_ENABLE is clear, so B_STATUS reads 0 after B_ENABLE is set again until B starts.

Node memory
-----------

The registers from NODE_CTRL to NODE_WRITE sit in ``wr_regs_node``, which drives ``wr_node`` through ``wr_node_host_if``.
``update_enable`` is NODE_CTRL.UPDATE, ``max_age`` is MAX_AGE and ``now_time`` is bits 53:30 of the timebase flops.
A write of NODE_CTRL with bit 1 set pulses ``clear`` in the next cycle, so every later access sees the memory cleared.

Three accesses use the memory and wait for it: a read of NODE_FREQ, a write of NODE_LOAD and a write of NODE_WRITE.
A write with partial strobes and a NODE_LOAD to a locked channel (the channel in bits 12:8) return PSLVERR at once without a wait state and start no access.
Otherwise ``request`` is raised in the first cycle of the access phase and held until ``done``.
``kind`` is ``NODE_WRITE`` for NODE_WRITE and ``NODE_READ`` for the other two, and ``node`` is NODE_INDEX for a read of NODE_FREQ and bits 7:0 of PWDATA for the writes.
The flop ``node_done`` is set by ``done`` and cleared when the access completes, and PREADY is raised in the cycle after ``done``.
Since ``done`` comes 2 or 3 cycles after the request, these accesses take 3 or 4 wait states.

In the cycle of ``done`` the answer is stored:

* For a read of NODE_FREQ, the captured entry takes ``read_entry`` and the captured fresh bit takes ``read_fresh``. NODE_FREQ and NODE_TIME read the captured entry from then on, and PRDATA of the waiting read is the captured frequency.
* For NODE_LOAD, the channel's shadow AID_FREQ takes the entry's frequency if the entry is valid, its AID_ENABLE takes ``read_fresh``, and NODE_STATUS takes FRESH = ``read_fresh`` and VALID = the entry's valid bit. AID_RANGE and AID_THRESHOLD keep their values.

The lock is checked in the first cycle of the access.
Only a COMMIT write can lock a channel, and no other access can run while one waits, so the channel stays unlocked until the shadow words are written.
A write of NODE_FREQ fills the holding frequency, and a write of NODE_TIME fills the holding TIME from bits 23:0 and the holding valid bit from bit 31.
``write_entry`` is the holding registers.
Every register of the window resets to 0 except NODE_CTRL.UPDATE, which resets to 1, so NODE_FREQ and NODE_TIME read 0 until the first capture.
An access to the window in the first cycle after reset is served like any other, because ``wr_node`` leaves reset ready to grant.
The bound checker's ``a_wait_states`` flags any access with more than six wait states, and ``a_node_request_held`` a request dropped before ``done``.

Tests
-----

``dv/regs`` drives ``wr_regs`` through ``tb_regs`` from C++, with the expected values taken from the register header.
The bench connects a ``wr_node`` with no block updates, so the node registers reach a real memory.
``regs_antenna_b`` checks the reset values, access types and reserved bits of antenna B's registers, CTRL.B_ENABLE, ANTENNA and COMBINE_SPAN in the shadow and status words, every B_STATUS transition, the counters, and IRQ_STATUS bits 16 and 17 with their enables.
The saturation of all five counters is checked by forcing them to 0xFFFFFFFC from the testbench, which only this test allows (``+counter_preset``), and counting past full scale.
``regs_readback`` reads POWER and GAIN, ERROR_ADDR_LO and ERROR_ADDR_HI and the coalescing registers of every ring, the SEARCH shadow word and ACTIVE_SEARCH, and checks that offsets 0x38 and 0x3C of a ring block return PSLVERR.
``regs_byte_lanes`` writes and reads every global, node, ring, shadow and status register at byte offsets 1, 2 and 3 and checks that the word's register changes and that the read at the word address agrees.
``regs_unmapped`` reads each of the 16,384 word addresses at one byte offset and writes each unmapped one, and requires PSLVERR without wait states and a read of 0 exactly where no register is mapped (15,876 word addresses).
``regs_pps_reset`` holds ``pps`` high through resets of 16, 31 and 56 cycles, checks that no PPS event is set and that PPS_CAPTURE stays 0, and then checks the capture of the next rise.
``regs_commit_ready`` holds ``commit_ready`` low for 1, 2, 6, 7 and 40 cycles of a COMMIT write and checks PREADY, a single ``commit_valid`` pulse and a single epoch step, then a COMMIT with partial strobes that must return PSLVERR at once.
