wr_regs
=======

The register block is an APB4 target on ``clk``.
Every register is held in flops and answers in the access phase without wait states, except the channel status block, which asks ``wr_ctx`` for the channel's state and settings and answers once they arrive (two to six wait states).
The active words are packed from ``status_cfg`` as they come, and ``wr_ctx`` supplies the shadow words' reset values for a channel that has not adopted since reset.

The shadow bank holds four words per channel (CFG, SEARCH, SYNC, LOOP).
Their reset values are packed by ``settings_words`` from ``SETTINGS_RESET`` in ``wr_pkg``, the constant that ``wr_ctx`` also reports for a channel that has not adopted since reset, and they equal the register header's ``WR_CFG_RESET``, ``WR_SEARCH_RESET``, ``WR_SYNC_RESET`` and ``WR_LOOP_RESET``.
A write to COMMIT increments the epoch and pulses ``commit_valid`` one cycle later, with the mask and abort bit of that write.
The same write locks the shadow words of every channel in the mask.
A channel is unlocked by ``unlock_valid`` from ``wr_ctx``, except in the cycle in which ``commit_valid`` names the channel again, so a newer commit always keeps the lock.

The ring registers hold the base and size until a write to APPLY pulses ``apply`` for that ring.
APPLY reads as 1 until ``wr_dma`` reports the switch, which also clears the ring's CONSUMER register.

The timebase adds TB_STEP_NS and TB_STEP_FRAC every cycle.
PPS passes through a ``wr_sync`` synchronizer, and its rising edge captures the timebase and, when armed, loads TB_LOAD in the same cycle.
Reading TB_NOW_LO captures the upper half for the following read of TB_NOW_HI.

IRQ_STATUS bits are set by one-cycle pulses (ring record interrupts, overflow, missed window, PPS) or by changes of ring state (a new halt, a change of a drop counter), and are cleared by writing 1.
``irq_records`` and ``irq_events`` are registered ORs of the enabled bits.
