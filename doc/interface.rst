Interface specification
=======================

Wallowa-RX receives a 1.024 MS/s complex stream, splits it into 32 channels and writes one record to memory for every burst it detects.
You configure it through an APB4 register port, and it writes records over a 64-bit AXI4 manager into four rings in system memory.
Everything runs on the single clock ``clk`` at 80 MHz, with the synchronous active-low reset ``rst_n``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 80 MHz nominal.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low. Hold it for at least 16 cycles.
   * - ``s_axis_tvalid``
     - in
     - 1
     - IQ stream valid.
   * - ``s_axis_tready``
     - out
     - 1
     - High whenever the block is out of reset, low in reset.
   * - ``s_axis_tdata``
     - in
     - 32
     - I in bits 15:0 and Q in bits 31:16, each a 12-bit two's complement value sign-extended to 16 bits.
   * - ``s_axis_b_tvalid``
     - in
     - 1
     - Antenna B's IQ stream valid.
   * - ``s_axis_b_tready``
     - out
     - 1
     - High whenever the block is out of reset, low in reset, whatever B_ENABLE is.
   * - ``s_axis_b_tdata``
     - in
     - 32
     - Antenna B's samples, in the format of ``s_axis_tdata``.
   * - ``m_axi_aw*``
     - out
     - 
     - Write address channel: ``awid`` (4, always 0), ``awaddr`` (64), ``awlen`` (8), ``awsize`` (3, always 3), ``awburst`` (2, always INCR), ``awlock``, ``awcache``, ``awprot``, ``awqos``, ``awregion`` (all 0), ``awvalid``, with ``awready`` in.
   * - ``m_axi_w*``
     - out
     - 
     - Write data channel: ``wdata`` (64), ``wstrb`` (8, always all ones), ``wlast``, ``wvalid``, with ``wready`` in.
   * - ``m_axi_b*``
     - in
     - 
     - Write response channel: ``bid`` (4), ``bresp`` (2), ``bvalid``, with ``bready`` out.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 16
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data.
   * - ``pstrb``
     - in
     - 4
     - Write strobes. A write with any strobe clear returns PSLVERR and changes nothing.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response.
   * - ``pps``
     - in
     - 1
     - Pulse per second, asynchronous. Its rising edge is taken after a two-flop synchronizer. A rise is sure to be taken when ``pps`` was low for at least 15 ns before it and stays high for at least 15 ns. A ``pps`` that is high at the first clock edge that samples ``rst_n`` high gives no event until it has been low.
   * - ``irq_records``
     - out
     - 1
     - Level interrupt: enabled ring record bits of IRQ_STATUS.
   * - ``irq_events``
     - out
     - 1
     - Level interrupt: enabled event bits of IRQ_STATUS.

The AXI4 manager only writes.
It uses one ID, issues INCR bursts of 64-bit beats that never cross a 256-byte slot, and has at most four writes outstanding.
AW and W are independent, so the first W beat can come before its AW.

Reset
-----

From the first clock edge that samples ``rst_n`` low until ``rst_n`` rises, ``s_axis_tready``, ``s_axis_b_tready`` and ``pready`` are low, ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready`` are low, and both interrupts are low.
Reset returns every register to the value in the register map, every channel to OFF, every ring to unapplied, and the timebase to zero.
A record or AXI write in progress when reset is asserted is lost.
There is one reset domain, so nothing in the block keeps state across a reset.
The rest of a burst that is still on the air after the reset is received like any other signal, so it can give a decoded record, if enough of its preamble is left, or a header-only record.
The first cycle after reset is the cycle that ends with the first clock edge that samples ``rst_n`` high.
In it the block accepts a transfer on each stream and the setup phase of an APB access.

IQ stream and channels
----------------------

The block accepts one sample per transfer at up to the nominal 1.024 MS/s, with jitter.
An eight-entry FIFO follows the port.
A sample that arrives while the FIFO is full is dropped, counted in OVERFLOWS, and sets the overflow bit of IRQ_STATUS.
The DC remover, power meter and AGC act on the whole stream.
Each channel's tracker follows every AGC step as it reaches the channel through the filters, so a burst in progress keeps its lock and its Es/N0 estimate while the gain moves, whether the host changes GAIN_TARGET or the input power changes.
This holds at every power block that CTRL accepts, which is 1,024 samples or more.

The stream is split into 32 channels 32 kHz apart.
Channel k is centred at (k + 1/2) x 32 kHz from the stream's 0 Hz for k < 16, and at (k - 32 + 1/2) x 32 kHz for k >= 16.
A burst on channel k may have its carrier anywhere within +/-1.5 kHz of the centre and a symbol clock within +/-20 ppm.

Antenna B and combining
-----------------------

The block can receive from two antennas on the same sample clock.
``s_axis_*`` carries antenna A and ``s_axis_b_*`` antenna B, and a design that ties ``s_axis_b_tvalid`` low and leaves B_ENABLE clear behaves exactly as one with antenna A alone.
Each channel selects its antenna with its ANTENNA setting: A alone (the reset value), B alone, or both combined by maximal-ratio combining.
ANTENNA is a shadow setting like the others, so it is adopted at the channel's next idle point or at once with abort, and it belongs to the epoch.

Front end
~~~~~~~~~

Antenna B has its own FIFO, DC remover, power meter and AGC, with the common CTRL and GAIN_TARGET settings, and reports POWER_B, GAIN_B and OVERFLOWS_B as antenna A reports POWER, GAIN and OVERFLOWS.
A sample dropped at B's full FIFO sets the B overflow bit of IRQ_STATUS.
Each antenna's gain moves on its own, and every channel follows the steps of each antenna that it uses.

While B_ENABLE (CTRL bit 12) is clear, antenna B's front end is held at its reset state with its clock stopped.
``s_axis_b_tready`` stays high, and B's samples are dropped without being counted.
POWER_B and GAIN_B then read their reset values.
Setting B_ENABLE starts B's front end from that reset state.

Pairing
~~~~~~~

Antenna A's samples define the channelizer frames and their stamps, as without antenna B.
B's samples are paired with A's by count, never by arrival time.
When B starts, which is at its first sample after B_ENABLE is set or after B was declared lost, that sample is paired with the A sample that reaches the channelizer in the same cycle, or with the next one if none does.
From then on B's sample n is paired with A's sample n.
The front ends of A and B have the same latency, so a B sample accepted at ``s_axis_b_tdata`` in the same cycle as an A sample is paired with it.

B's samples wait in a skew buffer of 64 samples.
A B sample may arrive up to 32 samples ahead of its A sample.
A sample that arrives further ahead is dropped.
At the end of each A frame the channelizer waits up to 700 cycles for the B samples paired with the frame's 16 A samples.
A B sample still missing then is taken as zero, and it is dropped when it arrives.
So a B stream that is late, stalls or runs ahead never moves the pairing.
A frame in which any of B's 16 samples was taken as zero is a slip, counted in B_SLIPS.
The frame in which B starts is not a slip.

After B_LOSS_FRAMES consecutive slips, B is declared lost.
B_STATUS then shows LOST, the B lost bit of IRQ_STATUS is set, and lane B is absent for every channel.
B's next sample starts it again with a fresh pairing, which clears LOST and sets PAIRED.
Slips are not counted while B is lost, before it first starts, or while B_ENABLE is clear.

Lane B is absent in a frame while B_ENABLE is clear, before B first starts, while B is lost, and in a frame that is a slip.
For a channel in the B setting an absent B gives zero samples, so the channel finds nothing.
For a combined channel an absent lane has weight zero, so the channel receives as with A alone, and a commit, B_ENABLE or a B outage never silences it.
A search window of a combined channel uses B only when B was present in every frame that gave one of the window's search samples, including the earlier frames whose input reaches them through the channel's filters.
The tracker likewise takes B back after an outage only once the outage has left the channel's filters.

Nothing that antenna B does changes a sample, state, timing or record of a channel whose ANTENNA setting is A.

Combined search and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a combined channel each antenna's search window is normalised by its own noise floor, and the detection runs on the sum of the two normalised powers.
The two antennas can therefore have different gains and noise levels, and a dead antenna, or one whose gain is 13 dB above the other's, costs detection sensitivity but never hides the other antenna's burst.
An antenna whose window is all zeros, or that is absent, adds nothing.
Set THRESHOLD for a combined channel from the combined rows of the threshold table.

The timing search weights each antenna's energy by a power of two taken from its noise floor in the search hit, measured without the hit's peak, so that the burst does not count as noise.
The weight is within a factor of 2 of the inverse of that floor, so a dead antenna adds at most about twice the live antenna's noise power to the timing search, whatever its gain, apart from the part of a burst's carrier that leaks outside the peak bins.
The tracker estimates each antenna's complex gain and noise variance, exponentially averaged over 2^(COMBINE_SPAN + 4) symbols (the gain's magnitude over four times as many once the sync word has been found), and combines the antennas with weights proportional to each antenna's gain over its noise variance.
The carrier loop, the timing loop, the lock detector, the Es/N0 estimate and the soft symbols all work on the combined signal.
A reference antenna keeps the combined signal's phase continuous when the antennas' relative phase turns, including through antiphase.
The record's Es/N0 of a combined burst is that of the combined symbols, which is the sum of the two antennas' Es/N0.
In the A and B settings the search, the timing search and the tracker use their one antenna exactly as a receiver with one antenna does.

Bursts
------

A burst is sent as BPSK at the channel's symbol rate, 1,000 / 2^(5 - r) symbols per second for the rate code r = 0 to 5 (31.25 to 1,000 symbols/s).
It contains, in order:

#. 64 symbols of unmodulated carrier, bit 0 each.
#. 32 alternating symbols, 1, 0, 1, 0 and so on.
#. The 32-bit sync word, most significant bit first.
#. The coded block.

Bit 0 is sent at phase 0 and bit 1 at 180 degrees.
The receiver also accepts a burst received with inverted phase, which it recognises by the inverted sync word.

A channel demodulates one burst at a time.
A burst that starts while an earlier burst on the same channel is still on the air, including the rest of a burst cut short by a reset or an abort, can be missed.

The coded block carries these info bits, most significant bit first: node ID (8 bits), payload length L (8 bits, 8 to 128), L payload bytes, the CRC-32 and six zero tail bits.
The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF, final inversion) over the two header bytes and the payload, sent as a 32-bit value most significant bit first.
The info bits are encoded with the K = 7, rate-1/2 convolutional code with generators 171 and 133 (octal), starting in state 0, sending the 171 symbol before the 133 symbol for every info bit.
The encoder's shift register holds the new bit in its most significant position, which the octal ``1`` in ``171`` taps.
A burst with L payload bytes therefore has 2 x (16 + 8L + 32 + 6) coded symbols.

Carrier tracking
~~~~~~~~~~~~~~~~

Each channel follows its burst's carrier with a second-order Costas loop, whose gains you set with LOOP_KP and LOOP_KI.
From the start of tracking up to the sync word the loop runs at those gains, which must be wide enough to pull in the search's frequency error within the preamble.
From the first symbol after the sync word to the end of the frame the loop runs at LOOP_KP + 1 and LOOP_KI + 2, each limited to 15.
This halves the loop's noise bandwidth and keeps its damping, so the loop slips by half a cycle less often at low Es/N0, where a slip inverts the decisions until the loop slips back.
At the recommended gains (LOOP_KP 5, LOOP_KI 9) the noise bandwidth is about 0.065 of the symbol rate before the sync word and 0.033 in the frame.

The frame's gains also set how far the loop lags a drifting carrier.
A carrier that drifts by D Hz/s at Rs symbols/s leaves the loop's phase about D x 2^(LOOP_KI + 2) / Rs^2 rad behind, and the record's frequency about D x 2^(LOOP_KI - LOOP_KP + 1) / Rs Hz behind the carrier at the end of the frame.
At the recommended gains and 100 Hz/s this is 0.2 rad and 3.2 Hz at 1,000 symbols/s, and at 1 Hz/s it is 0.52 rad and 0.51 Hz at 62.5 symbols/s.
A phase lag of 0.3 rad costs about 0.4 dB of Es/N0, which at the recommended gains is reached at 146 Hz/s at 1,000 symbols/s, 0.57 Hz/s at 62.5 symbols/s and 0.14 Hz/s at 31.25 symbols/s.
For a faster drift you can lower LOOP_KI, which widens the loop before the sync word as well.

Detection threshold
~~~~~~~~~~~~~~~~~~~

A channel detects a burst when the peak of a search window exceeds THRESHOLD times the window's noise floor.
The search is designed to detect a burst at Es/N0 = 3 dB with a probability of at least 0.9, with at most 1e-3 false detections a window.
A window spans 16 symbols at 31.25 symbols/s and 32 at the other rates, so the slowest rate needs a lower threshold than the reset value of 24.0.
Set THRESHOLD by the rate as below.
Each figure comes from one seed of the search-lane harness, and the tests of rates 2 to 5 run outside CI through ``make test-search-rates``.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 20 20 22

   * - Rate code
     - Symbols/s
     - THRESHOLD
     - Detection at 3 dB
     - False detections a window
     - Make target
   * - 0
     - 31.25
     - 18.0 (0x1200)
     - 0.984 (126 of 128)
     - 0 in 2,001 windows
     - ``make run-search_detect_rate0``, ``make run-search_false_rate0``
   * - 1
     - 62.5
     - 24.0 (0x1800)
     - 1.000 (256 of 256)
     - 0 in 2,001 windows
     - ``make run-search_detect``, ``make run-search_false``
   * - 2
     - 125
     - 24.0 (0x1800)
     - 0.998 (511 of 512)
     - 0 in 2,000 windows
     - ``make test-search-rates`` (``search_detect_rate2``, ``search_false_rate2``)
   * - 3
     - 250
     - 24.0 (0x1800)
     - 0.994 (509 of 512)
     - 0 in 2,006 windows
     - ``make test-search-rates`` (``search_detect_rate3``, ``search_false_rate3``)
   * - 4
     - 500
     - 24.0 (0x1800)
     - 0.996 (510 of 512)
     - 0 in 2,010 windows
     - ``make test-search-rates`` (``search_detect_rate4``, ``search_false_rate4``)
   * - 5
     - 1,000
     - 24.0 (0x1800)
     - 0.994 (509 of 512)
     - 0 in 2,019 windows
     - ``make test-search-rates`` (``search_detect_rate5``, ``search_false_rate5``)

For a combined channel the search is designed to detect a burst at Es/N0 = 1.5 dB on each antenna, with independent noise and phases, with a probability of at least 0.9, with at most 1e-3 false detections a window and a frequency error of at most 0.25 bin RMS.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 20 20 22

   * - Rate code
     - Symbols/s
     - THRESHOLD, combined
     - Detection at 1.5 dB each
     - False detections a window
     - Make target
   * - 1
     - 62.5
     - 16.0 (0x1000)
     - 0.996 (255 of 256)
     - 0 in 2,003 windows
     - ``make run-search_combined_detect``, ``make run-search_combined_false``

Records
-------

The block writes exactly one record for every burst that it detects, in burst order per channel.
Ring n (0 to 3) takes the records of channels 8n to 8n + 7.
A ring is a power-of-two number of 256-byte slots, and each record fills one slot.
The 32-byte header sits at offset 0 and the payload at offset 32.
Only the bytes of a record are written: 32 bytes for a header-only record, and 32 bytes plus the payload rounded up to 8 bytes for a decoded one.
The payload is written before the header, and the producer index moves only after the header's write response.

Record header, as four little-endian 64-bit words:

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 0
     - Valid, always 1.
   * - 0
     - 1
     - Aided: the burst was detected by the aided test alone (Frequency memory, Aided search).
   * - 0
     - 7:4
     - Status, from the table below.
   * - 0
     - 12:8
     - Channel.
   * - 0
     - 14:13
     - ANTENNA setting under which the burst was received (0 A, 1 B, 2 combined, 3 as written).
   * - 0
     - 31:16
     - Epoch of the settings under which the whole burst was received.
   * - 0
     - 47:32
     - Sequence number of the record within its channel. It starts at 0 after reset and counts every record of the channel, whatever its status.
   * - 0
     - 55:48
     - Node ID from the decoded header, 0 if no header was decoded.
   * - 0
     - 63:56
     - Payload length from the decoded header, 0 if no header was decoded.
   * - 1
     - 63:0
     - Sync stamp in ns of the timebase, 0 if no sync word was found.
   * - 2
     - 31:0
     - Carrier frequency offset from the channel centre as a signed NCO word at 64 kS/s (f = word x 64,000 / 2^32 Hz). Once the frame is complete it is the tracked frequency at the end of the frame's last coded symbol, so a drifting carrier is reported at the end of the burst. A record written before that, other than an ABORTED record, carries the search estimate.
   * - 2
     - 47:32
     - Es/N0 estimate as an unsigned 8.8 linear ratio, 0 if the frame was never complete. It saturates at 0xFFFF (24.08 dB) and never wraps.
   * - 2
     - 55:48
     - B share: antenna B's share of the combined signal-to-noise ratio over the burst, in 1/256 (below). 0 if the frame was never complete.
   * - 2
     - 56
     - Inverted: the sync word was received inverted.
   * - 2
     - 57
     - In progress: the abort discarded a burst whose own record had not been written. The discarded part gets no other record. If the abort came before the burst's sync word ended, the rest of the burst can still give one record under the new epoch (Channel settings, commit and abort).
   * - 2
     - 58
     - Has payload.
   * - 2
     - 63:59
     - Block exponent of peak and floor.
   * - 3
     - 31:0
     - Search peak |X|^2 at the block exponent.
   * - 3
     - 63:32
     - Search noise floor (mean |X|^2 over the search range) at the block exponent.

Reserved bits are written as 0.
An ABORTED record carries Valid, Status, Channel, ANTENNA, Epoch, Sequence number and In progress, and 0 in every other field.

In a combined record the search fields are in units of the antennas' own noise floors.
Each antenna's power |X_i(k)|^2 is divided by F_i, the mean of |X_i|^2 over every bin in the search range, and P(k) is the sum over the antennas that have weight (an antenna that is absent or whose F_i is 0 has none).
Peak and floor are then 4,096 x P at the peak and 4,096 x the mean of P over the floor bins, each within 3 plus 2^-19 of its value of the exact figure and saturating at 0xFFFFFFFF, and the exponent field reads 0.
With noise alone the floor of a combined record is therefore near 8,192 with both antennas and near 4,096 with one.

B share is round(256 x S_B / (S_A + S_B)), saturating at 255, where S_A and S_B are the tracker's estimates of each antenna's Es/N0, each averaged over the symbols since B last took weight in the burst (a running mean that weighs every symbol by at least 1/256), as they stand at the end of the frame.
It reads 0 in an A record and 255 in a B record whose frame was complete.
A combined record with B absent at the end of the frame reads 0.

Record status:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Meaning
   * - 0
     - DECODED
     - The frame decoded and its CRC is good. The payload follows.
   * - 1
     - CRC_ERROR
     - The frame decoded but its CRC failed. The decoded payload follows.
   * - 2
     - HEADER
     - The header's length is outside 8 to 128 or above the channel's length limit.
   * - 3
     - NO_TIMING
     - No symbol timing was found within 96 symbols of the detection.
   * - 4
     - NO_SYNC
     - No sync word within 128 symbols of the start of tracking.
   * - 5
     - LOST_LOCK
     - The carrier loop lost lock inside the burst.
   * - 6
     - BUSY
     - The sync word came while the channel's previous frame was still being decoded.
   * - 7
     - ABORTED
     - The channel was aborted. One record per aborted channel, whether or not it was inside a burst.

A burst whose carrier stops before its sync word (for example after the 64 carrier symbols) can end in NO_TIMING, NO_SYNC or LOST_LOCK, and any of the three may come.

The checks on a record are these.
Payload, node, length, status, channel, epoch and sequence number must match exactly.
The frequency must be within 2 Hz plus 1 % of the symbol rate of the true carrier offset at the end of the burst's last coded symbol.
The Es/N0 must be within 1.5 dB of the true value between 3 and 20 dB.
The true value takes as noise everything else that the antenna receives within half the symbol rate of the burst's carrier, so the sidelobes of other bursts count as well as the antenna's noise.
For a combined burst the true value is the sum of the two antennas' Es/N0 (as linear ratios, each the linear mean over the burst from its first symbol to the end of the frame where a level changes during the burst).
Where B is absent for part of the frame, the true value is 1 / mean(1 / E_k) over the frame's symbols from the start of the sync word to the end of the frame, or over the last 1,024 of them in a longer frame.
E_k is the sum of the two antennas' Es/N0 for a symbol in which B is present, and A's Es/N0 for a symbol in which B is absent or that is one of the first 8 symbols after B returns.
The estimate measures the mean noise of the combined symbols, each scaled to the same amplitude, so a stretch with A alone counts by its larger noise rather than by its lower Es/N0.
A burst whose B is absent from the sync word to the end of the frame therefore has A's Es/N0 as its true value.
The Es/N0 of a burst in the B setting whose B is absent for part of the frame is not held to the tolerance.
The B share of a combined burst whose two antennas are each at 3 dB or more throughout must be within 32 of 256 x the true share, which is B's Es/N0 divided by the sum, each antenna's Es/N0 taken as its linear mean over the burst from its first symbol to the end of the frame.
Above 20 dB it must be within 1.5 dB of the true value or of 24.08 dB, whichever is lower, because 24.08 dB is the largest value that the field holds.
A burst above 20 dB therefore never reads below 18.5 dB, and a burst above 25.58 dB reads at least 22.58 dB.
The sync stamp must be within 1/8 symbol of the time at which the last sample of the sync word's last symbol entered ``s_axis_tdata``, as stamped by the timebase.

Suppressed records
~~~~~~~~~~~~~~~~~~

A burst that ends early leaves the rest of its symbols on the air, and its payload can look like carrier to the search.
The block therefore writes no NO_TIMING or NO_SYNC record for a detection within the longest burst time (2 x (16 + 1,024 + 32 + 6) coded symbols) after a LOST_LOCK or BUSY record, a HEADER record with an invalid length, or an abort of a burst in progress.
After a HEADER record whose length is valid (8 to 128) but above the channel's limit, the channel waits for the end of that burst before it searches again.
An abort during that wait ends the wait but keeps the suppression until the burst's end.

Rings
-----

Each ring has a base address (256-byte aligned), a size of 2^SIZE slots, a producer index that the block advances, and a consumer index that you write.
Both indices are 16-bit counts that wrap at 2^16, and a record with index i sits in slot i mod 2^SIZE.
The ring holds PRODUCER - CONSUMER records (modulo 2^16) and is full when that equals its slot count.
You read the records between CONSUMER and PRODUCER, then write the new CONSUMER.

A ring does nothing until its first APPLY.
Records for a ring that has never been applied are dropped and counted in its DROPS register.

Moving or resizing a ring
~~~~~~~~~~~~~~~~~~~~~~~~~

Write BASE_LO, BASE_HI and SIZE, which are held, then write APPLY.
The block switches to the held base and size between two records of that ring, when no write of the ring is outstanding.
At that point PRODUCER and CONSUMER restart at 0, and LAST_PRODUCER holds the old ring's final producer index so that you can drain the old ring.
APPLY reads as 1 until the switch has happened.
A write of BASE_LO, BASE_HI or SIZE never changes the ring in use by itself.

Full rings and errors
~~~~~~~~~~~~~~~~~~~~~

A full ring holds up to eight complete records in the block's staging buffer for that ring.
While the bus is stalled, a ring holds eight staged records before it drops, and besides them every record that has left the staging and waits for its write responses, at most four.
A record leaves the staging when the last beat of its data has been read into the block's four-beat write buffer, which can be after its address has gone out.
When the staging is full, a new record for that ring is dropped and counted in DROPS.
Every dropped record sets the ring's drop bit of IRQ_STATUS.
Other rings are not affected.
A record is never held back waiting for the bus, so a stalled bus ends in drops, not in lost bursts.

An error response (SLVERR or DECERR) halts the ring.
The block records the address of the failed burst and the response, sets the ring's error bit in IRQ_STATUS, and drops and counts every further record of that ring until you write RESTART.
The record that got the error is counted in DROPS too.
The producer index does not move for a record whose writes had an error.
RESTART takes effect once no write of the ring is outstanding.
A RESTART written while the ring is not halted also waits until no write of the ring is outstanding, and so clears a halt that one of those writes starts.
A record whose writes had begun when the ring halted is dropped and counted even if its writes succeed, and its bytes can be left in a free slot past PRODUCER.
The ring then writes from PRODUCER.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

A ring raises its record bit in IRQ_STATUS when COALESCE_COUNT records have been written since it was last raised, or when COALESCE_TIMEOUT cycles have passed since the first record not yet signalled was written.
A COALESCE_TIMEOUT of 0 turns the timeout off.
A COALESCE_COUNT of 0 acts as 1, so every record raises the ring's record bit.

Channel settings, commit and abort
----------------------------------

Every channel has a shadow bank of settings, which you write, and an active bank, which the channel uses.
A write to COMMIT increments the 16-bit epoch counter and makes every channel in COMMIT_MASK pending with the new epoch.
From then on the shadow words of a pending channel are locked, and a write to them returns PSLVERR and changes nothing.
A pending channel adopts its shadow bank when it reaches its next idle point:

* A channel that is OFF adopts within 65 cycles after the COMMIT write completes.
* A searching channel adopts 512 frames (8 ms) after the COMMIT, unless a burst detected in a window that ended before the COMMIT begins first; it then adopts when that burst ends. This is always within one window hop.
* A channel inside a burst adopts when the burst ends: at its record, or for a decoded frame at the end of DRAIN, 256 frames after the frame was complete.

Adoption copies the shadow bank into the active bank in one step, sets the channel's epoch to the pending epoch, restarts its search, and unlocks its shadow words when no newer commit is pending.
The channel status then shows the new epoch and settings, and until then STATE shows the old epoch with pending set.
Every record carries the epoch under which its whole burst was received.

With the abort bit set, the change takes effect in every state within 65 cycles after the COMMIT write completes, or later if the channel's previous ABORTED record has not gone out yet (table below).
The channel's burst is ended, any record or decode of the old epoch is discarded, and an ABORTED record with the old epoch is written.
Its In progress flag is set if the abort discarded a burst whose record had not been written, and clear otherwise, for example in DRAIN after the decoded record went out.
Whatever the spacing of the COMMIT writes, an OFF channel adopts each COMMIT that names it, and every abort gives its own ABORTED record with the epoch it ended.
No other channel's state, records or timing are affected by a commit or an abort.

The part of a burst that an abort discarded gets no record of its own.
The channel searches with its new settings at once, and the rest of the burst is received like any other signal, so In progress tells you that a burst was discarded, not that it has left the air.
If the abort came before the last sample of the burst's sync word entered ``s_axis_tdata``, the channel can find that rest and write one record for it, DECODED or with another status.
This record carries the new epoch, under which the whole rest was received, and counts as the burst's record.
Its payload, node, length, sync stamp, frequency and Es/N0 are those of the burst and are checked like any other record's.
The channel can also miss the rest, for example when too little of the preamble is left, and the burst then has no record after the ABORTED one.
An abort after the sync word ended leaves the burst no other record.

When requests meet on one channel:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A second COMMIT names a channel that is still pending on a plain commit.
     - The pending epoch becomes the newer one. An abort bit, once set, stays set until the channel adopts.
   * - A COMMIT names a channel in the cycle it adopts an older epoch.
     - The older epoch is adopted, the channel stays pending with the newer epoch, and its shadow stays locked.
   * - Two aborts of one channel before its first ABORTED record has gone out.
     - Two ABORTED records, each with the epoch it ended, in order. The second abort takes effect within 128 cycles after the later of its COMMIT write and the first record going out.
   * - An abort while the channel's frame is being decoded.
     - The decode is discarded and the ABORTED record carries the old epoch with In progress set.
   * - A burst's result and an abort in the same cycle.
     - The abort wins, and the ABORTED record is written in place of the burst's record.
   * - An abort in DRAIN after the frame's decoded record was written.
     - The decoded record stands, and the ABORTED record follows it with In progress clear.
   * - A shadow write to a locked channel.
     - PSLVERR, nothing changes.
   * - COMMIT with an empty mask.
     - The epoch counter increments and nothing else happens.

Global settings (gain target, AGC freeze, ring addresses, coalescing, timebase step) take effect on the next cycle and never touch channel state.

Frequency memory
----------------

Every node sends in slots that you schedule, so you know which node a channel should hear next, and a node's carrier moves by a few hertz between its slots.
The block keeps the carrier of every node that it has decoded, and you can load it into a channel's aided search, which then finds the node's next burst at a lower Es/N0 than the search over the whole range.

Node memory
~~~~~~~~~~~

The memory has 256 entries, one for each node ID.
An entry holds a valid bit, the node's carrier as a signed NCO word in the record's frequency format, and TIME, bits 53:30 of a sync stamp (units of 2^30 ns, about 1.07 s).

Every DECODED record writes the entry of its node with the record's frequency and bits 53:30 of its sync stamp, and sets the entry's valid bit.
No other record writes the memory, and neither does a decode that an abort discarded.
A DECODED record that its ring drops, because the ring is full, halted or not applied, still writes the entry.
Entries are written in the order of the records, so when two channels decode the same node, the later record's values stand.
A record's update reaches the memory before its ring's PRODUCER index passes the record.
Clear NODE_CTRL.UPDATE to stop the block from writing the memory; updates that arrive while it is clear are lost.

An entry is fresh when it is valid and MAX_AGE is 0, or when it is valid and its age is at most MAX_AGE.
The age is (NOW - TIME) mod 2^24, where NOW is bits 53:30 of the timebase.
An age of 2^23 or more means that TIME lies in the future, for example after TB_LOAD moved the timebase back, and such an entry is stale whenever MAX_AGE is not 0.
A MAX_AGE of 0 therefore turns aging off, and an entry older than about 104 days is stale at any MAX_AGE other than 0.

Reset clears every valid bit.
A write of NODE_CTRL with CLEAR set clears every valid bit at once.

You read an entry by writing its node ID to NODE_INDEX and reading NODE_FREQ, then NODE_TIME.
The read of NODE_FREQ captures the whole entry at once, and NODE_TIME returns the captured valid bit, fresh bit and TIME, so an update between the two reads cannot mix two entries.
An invalid entry reads as 0 in NODE_FREQ and in the TIME field.

You write an entry by writing NODE_FREQ and NODE_TIME, which fill holding registers, and then NODE_WRITE with the node ID.
NODE_WRITE stores the holding registers, valid bit included, into the entry in one cycle, so you can also write an entry invalid.
A read of NODE_FREQ or NODE_TIME returns the captured entry, never the holding registers.

When accesses meet on one entry:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A block update and a NODE_WRITE of the same entry arrive in the same cycle.
     - The update is written first and the host's write second, so the host's values stand.
   * - A block update arrives between the reads of NODE_FREQ and NODE_TIME.
     - NODE_TIME returns the entry as it was when NODE_FREQ was read. A new read of NODE_FREQ returns the update.
   * - A block update arrives between the writes of the holding registers and NODE_WRITE.
     - The update is written, and NODE_WRITE then overwrites the whole entry with the holding registers.
   * - A NODE_LOAD or a read of NODE_FREQ arrives in the same cycle as an update of its entry.
     - The update is written first, and the load or read sees it.
   * - CLEAR is written while an update or a NODE_WRITE is waiting or in the same cycle.
     - Every entry written before or in the cycle of the CLEAR write is cleared. A write that follows it stands. An update that reaches the memory within 4 cycles of the CLEAR write can fall on either side.
   * - A NODE_LOAD or a read of NODE_FREQ after the CLEAR write.
     - It sees the entry invalid, unless a later write set it again.

Loading a channel
~~~~~~~~~~~~~~~~~

Each channel has two more shadow words, AID and AID_FREQ, which belong to the channel's settings like every other shadow word.
They are locked while the channel is pending, adopted at its idle point and carried by its epoch, and you can write them directly.

A write of NODE_LOAD names a node and a channel.
It copies the node's entry into the channel's shadow words in one step:

* From a fresh entry, AID_FREQ takes the entry's frequency and AID_ENABLE is set.
* From a valid entry that is stale, AID_FREQ takes the entry's frequency and AID_ENABLE is cleared.
* From an invalid entry, AID_FREQ is unchanged and AID_ENABLE is cleared.

AID_RANGE and AID_THRESHOLD are not changed.
NODE_STATUS then says which case applied.
A NODE_LOAD to a pending channel returns PSLVERR and changes neither the shadow words nor NODE_STATUS.
Commit the channel as usual to bring the load into use, typically at the start of the node's slot.
A channel's search therefore depends only on its own active settings, and the memory reaches it only through your load and commit, so a commit, abort or decode on another channel never changes it.

Aided search
~~~~~~~~~~~~

A channel whose active AID_ENABLE is set runs two tests on every search window, over the same bins and the same noise floor:

* The full test, exactly as without aiding: the peak over SEARCH_RANGE against THRESHOLD.
* The aided test: the peak over the aided bins against AID_THRESHOLD.

The aided bins are the bins in the search range whose frequency index lies within AID_RANGE >> (11 - log2(N)) of the aided centre, where N is the window's length.
The centre is round(AID_FREQ x N / 2^28), with AID_FREQ taken as two's complement and a half rounded up.
AID_RANGE is in the unit of SEARCH_RANGE (4,000 / 2,048 Hz).
When no aided bin lies in the search range the aided test fails.
The noise floor is that of the full test, over the whole search range less the full test's peak and its neighbours, so a narrow aided range never rests on a floor of a few bins.

The window is a hit when either test passes.
When the full test passes, the result is exactly that of a channel without aiding.
When only the aided test passes, the result reports the aided peak, with its neighbours, interpolation and spread test, and the burst's records carry the Aided flag.
The rules for a spread peak and a kept hit (Unit interfaces, Detection results) apply to an aided hit as to any other, and a kept hit keeps its Aided flag.
A combined channel runs both tests on P, with AID_THRESHOLD against the combined floor as THRESHOLD is.

The aided test stays off after a NO_TIMING or NO_SYNC record of a channel whose active AID_ENABLE is set, so that the rest of a weak burst that failed, which is still on the expected carrier, is not detected again.
It stays off for Q = (236 + 16 x min(LENGTH_LIMIT, 128)) x 2^(11 - r) frames, the longest burst that the channel's LENGTH_LIMIT allows at rate r, counted in the channel's own frames from the ``window_frame`` of the detection, or until the channel next adopts settings, whichever comes first.
The full test runs as usual meanwhile.

What aiding promises: every burst that the full test finds is still found and decoded, with every field within its tolerance.
An aided hit can come one window before the full test's first hit, from a window that holds only part of the carrier preamble, so the records of an aided channel need not be identical to those of the same channel without aiding.

Set AID_THRESHOLD by the rate and antenna setting as below, for an AID_RANGE of up to 32 units.
The aided test is designed for at most 1e-4 false detections a window, so that both tests together stay within 1e-3, and for a detection probability of at least 0.9 at Es/N0 = 1.5 dB with AID_FREQ within 20 Hz of the carrier at 62.5 symbols/s (AID_RANGE 16) and within 40 Hz at 1,000 symbols/s (AID_RANGE 32).
For weak aided bursts set TOLERANCE to 4: at 2 dB a TOLERANCE of 2 finds the sync word in only about 0.8 to 0.9 of bursts.
A combined channel uses the same value, because while B is absent its P holds antenna A alone and the aided test must still meet 1e-4.

.. list-table::
   :header-rows: 1
   :widths: 16 18 18 48

   * - Rate codes
     - AID_THRESHOLD, A or B
     - AID_THRESHOLD, combined
     - Make target
   * - 0 to 5
     - 14.0 (0x0E00)
     - 14.0 (0x0E00)
     - ``make run-search_aided_detect``, ``make run-search_aided_false``, ``make run-search_aided_both``

Timebase and PPS
----------------

The timebase is a 64-bit count of nanoseconds with a 32-bit fraction, advanced every cycle by TB_STEP_NS plus TB_STEP_FRAC / 2^32 (12.5 ns at reset).
The rising edge of ``pps``, taken after the synchronizer, copies the timebase into PPS_CAPTURE and sets the PPS bit of IRQ_STATUS.
If TB_CTRL.ARM is set, the same edge loads TB_LOAD into the timebase (fraction cleared) and clears ARM.
The capture holds the value before the load.

A record's sync stamp is the timebase value at which the last input sample of the sync word's final symbol was accepted, as estimated to 1/16 symbol.
The block computes it from the frame stamps that travel with the samples, less the chain's group delay for the symbol rate.

Registers
---------

All registers are 32 bits wide and respond without wait states, with two exceptions.
The channel status block, a read of NODE_FREQ and the writes of NODE_LOAD and NODE_WRITE take up to six wait states.
A write of COMMIT takes up to 64 wait states while the previous COMMIT is being taken, and more while an abort waits for its channel's previous ABORTED record to go out.
An address not in the map returns PSLVERR without wait states, and reads as 0.
Read-only registers ignore writes without an error.
W1C bits are cleared by writing 1.
Bits outside a register's fields read as 0, and writes to them are ignored.
The C header ``sw/wr_regs.h`` gives the same map.

Global registers:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x57520001
     - Block identifier.
   * - 0x004
     - CTRL
     - RW
     - 0x00000AA0
     - 0: AGC_FREEZE. 7:4: POWER_LOG2, power block of 2^n samples, n = 10 to 15. A write of a value below 10 stores 10. 11:8: DC_SHIFT, DC remover coefficient 2^-n, 0 turns the remover off. 12: B_ENABLE, antenna B's front end runs.
   * - 0x008
     - GAIN_TARGET
     - RW
     - 0x00000800
     - 15:0: the wanted POWER divided by 2^16. The AGC holds POWER within +/-0.37 dB of it and moves the gain once per power block at most, up by one 0.5 dB step or down by 1 to 16 steps. A block whose POWER is more than 1 dB off steps the gain at once. Below 52,224 x GAIN_TARGET it steps up by one. Above 82,432 x GAIN_TARGET it steps down by n, the largest k from 2 to 16 with POWER >= 512 x C_k x GAIN_TARGET, where C_k = round(128 x 10^(k / 20)) (C_2 = 161, C_3 = 181, up to C_16 = 808), or to step 0 if that is nearer. This takes off the whole excess in 0.5 dB steps, up to 8 dB a block. An input that rises and then holds, putting POWER N dB above the target, is therefore back within 1 dB of it after at most ceil(N / 8) blocks wholly at the new level, counting the blocks that step, as long as the samples after the gain do not saturate. Samples that saturate make POWER read low, so such a block can step less, and the blocks after it take the rest. Otherwise POWER is averaged over windows of 16 blocks, and a window begins with the block after a step, a frozen block or the end of the previous window. At the end of a window the gain steps if the sum of its 16 POWER values is above 16 x 71,424 x GAIN_TARGET or below 16 x 60,160 x GAIN_TARGET (a mean beyond +/-0.37 dB), and holds otherwise. A POWER that stays outside +/-0.37 dB is therefore corrected within 16 blocks of the last step, frozen block or reset. With noise-like input in blocks of 1,024 samples, whose POWER varies by about 0.13 dB from block to block, a level 0.39 dB outside the band is brought back inside within 96 blocks in at least 99 % of cases, counted until the median of five POWER values is inside and stays inside for 24 more blocks with the gain held.
   * - 0x00C
     - POWER
     - RO
     - 0
     - Mean of I^2 + Q^2 of the 16-bit samples after gain over the last power block, rounded down.
   * - 0x010
     - GAIN
     - RO
     - 0x00000030
     - 6:0: the AGC's gain step. The gain from input to output steps is step / 2 dB (0 to 63.5 dB).
   * - 0x014
     - IRQ_STATUS
     - W1C
     - 0
     - 3:0: ring record. 7:4: ring error. 11:8: ring drop. 12: overflow. 13: missed window. 14: PPS. 15: late result. 16: B lost. 17: B overflow.
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x020
     - COMMIT_MASK
     - RW
     - 0
     - Channel mask for the next COMMIT.
   * - 0x024
     - COMMIT
     - WO
     - 
     - 0: ABORT. Any write commits COMMIT_MASK. Reads as 0.
   * - 0x028
     - EPOCH
     - RO
     - 0
     - 15:0: the epoch of the last COMMIT.
   * - 0x02C
     - MISSED_WINDOWS
     - RO
     - 0
     - Search windows replaced before they were processed, saturating.
   * - 0x030
     - OVERFLOWS
     - RO
     - 0
     - Input samples dropped, saturating.
   * - 0x034
     - LATE_RESULTS
     - RO
     - 0
     - Search, header or decode results that arrived after the frame at which they were due, saturating. It stays 0 unless the design is overloaded beyond its budgets.
   * - 0x038
     - POWER_B
     - RO
     - 0
     - As POWER, for antenna B.
   * - 0x03C
     - GAIN_B
     - RO
     - 0x00000030
     - As GAIN, for antenna B.
   * - 0x040
     - TB_STEP_NS
     - RW
     - 12
     - 7:0: whole ns added per cycle.
   * - 0x044
     - TB_STEP_FRAC
     - RW
     - 0x80000000
     - Fraction of a ns added per cycle, in 2^-32 ns.
   * - 0x048
     - TB_NOW_LO
     - RO
     - 
     - Timebase bits 31:0. Reading it captures bits 63:32 for TB_NOW_HI.
   * - 0x04C
     - TB_NOW_HI
     - RO
     - 
     - Timebase bits 63:32 as captured by the last TB_NOW_LO read.
   * - 0x050
     - TB_LOAD_LO
     - RW
     - 0
     - Value loaded at an armed PPS edge, bits 31:0.
   * - 0x054
     - TB_LOAD_HI
     - RW
     - 0
     - Bits 63:32.
   * - 0x058
     - TB_CTRL
     - RW
     - 0
     - 0: ARM. Cleared by the PPS edge that loads.
   * - 0x05C
     - PPS_CAPTURE_LO
     - RO
     - 0
     - Timebase at the last PPS edge, bits 31:0.
   * - 0x060
     - PPS_CAPTURE_HI
     - RO
     - 0
     - Bits 63:32.
   * - 0x064
     - OVERFLOWS_B
     - RO
     - 0
     - Antenna B's input samples dropped at its full FIFO, saturating.
   * - 0x068
     - B_SLIPS
     - RO
     - 0
     - Frames in which a B sample was taken as zero, saturating.
   * - 0x06C
     - B_LOSS_FRAMES
     - RW
     - 0x00000010
     - 7:0: consecutive slips after which B is declared lost. 0 acts as 1.
   * - 0x070
     - B_STATUS
     - RO
     - 0
     - 0: PAIRED, B has started and is not lost. 1: LOST, B was declared lost and has not started again. Both read 0 while B_ENABLE is clear.
   * - 0x074
     - NODE_CTRL
     - RW
     - 0x00000001
     - 0: UPDATE, DECODED records write the node memory. 1: CLEAR, a write of 1 clears every valid bit of the memory. CLEAR reads as 0.
   * - 0x078
     - MAX_AGE
     - RW
     - 0
     - 22:0: the largest age of a fresh entry, in units of 2^30 ns. 0 turns aging off.
   * - 0x07C
     - NODE_LOAD
     - WO
     - 
     - 7:0: node. 12:8: channel. A write copies the node's entry into the channel's shadow AID and AID_FREQ. PSLVERR if the channel is pending. Up to 6 wait states. Reads as 0.
   * - 0x080
     - NODE_STATUS
     - RO
     - 0
     - Outcome of the last NODE_LOAD that was accepted (not one that returned PSLVERR). 0: FRESH, the entry was fresh and AID_ENABLE was set. 1: VALID, the entry was valid.
   * - 0x084
     - NODE_INDEX
     - RW
     - 0
     - 7:0: the node that NODE_FREQ reads.
   * - 0x088
     - NODE_FREQ
     - RW
     - 0
     - Read: the frequency of entry NODE_INDEX, 0 if it is invalid. The read captures the entry for NODE_TIME and takes up to 6 wait states. Write: the holding frequency.
   * - 0x08C
     - NODE_TIME
     - RW
     - 0
     - Read: the entry captured by the last read of NODE_FREQ. 23:0: TIME, 0 if invalid. 30: FRESH at the capture. 31: VALID. Write: the holding TIME (23:0) and valid bit (31).
   * - 0x090
     - NODE_WRITE
     - WO
     - 
     - 7:0: node. A write stores the holding registers into the node's entry. Up to 6 wait states. Reads as 0.

Ring registers, at 0x100 + 0x40 x n for ring n:

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - BASE_LO
     - RW
     - 0
     - Held base bits 31:8. Bits 7:0 read as 0.
   * - 0x04
     - BASE_HI
     - RW
     - 0
     - Held base bits 63:32.
   * - 0x08
     - SIZE
     - RW
     - 0
     - 3:0: held log2 of the slot count (1 to 32,768 slots).
   * - 0x0C
     - APPLY
     - RW
     - 0
     - Write: switch to the held base and size. Read, bit 0: switch pending.
   * - 0x10
     - PRODUCER
     - RO
     - 0
     - 15:0: producer index.
   * - 0x14
     - CONSUMER
     - RW
     - 0
     - 15:0: consumer index. Cleared by the switch of an APPLY.
   * - 0x18
     - STATUS
     - RO
     - 0
     - 0: applied. 1: halted. 3:2: the error response.
   * - 0x1C
     - RESTART
     - WO
     - 
     - Any write clears the halt, at the time given in Full rings and errors. Reads as 0.
   * - 0x20
     - DROPS
     - RO
     - 0
     - Records dropped, saturating.
   * - 0x24
     - ERROR_ADDR_LO
     - RO
     - 0
     - Address of the burst that got the error, bits 31:0.
   * - 0x28
     - ERROR_ADDR_HI
     - RO
     - 0
     - Bits 63:32.
   * - 0x2C
     - COALESCE_COUNT
     - RW
     - 1
     - 15:0: records per record interrupt.
   * - 0x30
     - COALESCE_TIMEOUT
     - RW
     - 0
     - Cycles, 0 for off.
   * - 0x34
     - LAST_PRODUCER
     - RO
     - 0
     - 15:0: the old ring's final producer index at the last switch.

Channel shadow bank, at 0x1000 + 0x20 x c for channel c:

.. list-table::
   :header-rows: 1
   :widths: 10 12 8 14 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CFG
     - RW
     - 0x0080021A
     - 0: ENABLE. 3:1: RATE, r = 0 to 5. 5:4: TIMING_BLOCK, 8 x (n + 1) symbols. 10:8: TOLERANCE, sync word bit errors. 23:16: LENGTH_LIMIT, bytes. 25:24: ANTENNA, 0 A, 1 B, 2 combined (3 acts as A).
   * - 0x04
     - SEARCH
     - RW
     - 0x18000300
     - 9:0: SEARCH_RANGE, +/- in units of 4,000 / 2,048 Hz. 31:16: THRESHOLD, peak to floor ratio, unsigned 8.8.
   * - 0x08
     - SYNC
     - RW
     - 0x1ACFFC1D
     - The sync word.
   * - 0x0C
     - LOOP
     - RW
     - 0x00004495
     - 3:0: LOOP_KP, proportional gain 2 pi 2^-KP. 7:4: LOOP_KI, integral gain 2 pi 2^-KI rad/symbol. In the frame the loop takes KP + 1 and KI + 2, each limited to 15 (Carrier tracking). 11:8: TIMING_GAIN, slip threshold 2^(n+4). 15:12: LOCK_WINDOWS, 32-symbol windows, 0 turns loss of lock off. 18:16: COMBINE_SPAN, the combiner's averaging span of 2^(n+4) symbols.
   * - 0x10
     - AID
     - RW
     - 0x0E001000
     - 0: AID_ENABLE. 13:8: AID_RANGE, +/- in units of 4,000 / 2,048 Hz. 31:16: AID_THRESHOLD, peak to floor ratio of the aided test, unsigned 8.8.
   * - 0x14
     - AID_FREQ
     - RW
     - 0
     - The expected carrier, a signed NCO word at 64 kS/s as in the record.

The shadow words of a pending channel are locked.
Channel status, at 0x2000 + 0x20 x c for channel c, read-only.
After reset STATE reads 0, and each active word holds the reset value of its shadow word (ACTIVE_CFG reads 0x0080021A).

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Offset
     - Name
     - Fields
   * - 0x00
     - STATE
     - 2:0: state (0 OFF, 1 SEARCH, 2 TIMING, 3 TRACK, 4 FRAME, 5 DRAIN). 3: pending. 31:16: epoch.
   * - 0x04
     - ACTIVE_CFG
     - The active CFG word.
   * - 0x08
     - ACTIVE_SEARCH
     - The active SEARCH word.
   * - 0x0C
     - ACTIVE_SYNC
     - The active SYNC word.
   * - 0x10
     - ACTIVE_LOOP
     - The active LOOP word.
   * - 0x14
     - ACTIVE_AID
     - The active AID word.
   * - 0x18
     - ACTIVE_AID_FREQ
     - The active AID_FREQ word.
