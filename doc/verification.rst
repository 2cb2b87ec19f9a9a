Verification plan
=================

The top-level testbench drives ``wr_top`` through its flat ports from C++ and checks every record that the block writes against a transaction-level reference model.
The model, the burst generator and the tests are written from the interface specification (``interface.rst``) and the air format and frequency rules of the unit interfaces (``units.rst``), never from the RTL.
Where the RTL and the specification disagree, the specification decides which is fixed.
Unit harnesses of the hardest units and the lane harnesses that measure the 62.5 symbols/s targets are described with their units.

Testbench
---------

``dv/top/tb_top.sv`` wraps ``wr_top`` with the same ports, and the simulation file list ``dv/top/tb_top.f`` pulls in every unit with its bound checkers.
The C++ harness in ``dv/top/tb_top.cpp`` builds with Verilator and with the project's default simulator through the standard Verilator API.
Each test is one case file in ``dv/tests/cases`` run by the same harness.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Contents
   * - ``dv/common/wr_air.*``
     - Air format: CRC-32, info bits, the K = 7 rate-1/2 encoder, a soft-decision Viterbi decoder used by the self test, the burst symbol sequence.
   * - ``dv/common/wr_burst.*``
     - Burst generator: the 1.024 MS/s complex stream of 12-bit samples with each channel at its odd-stacked centre, carrier offset and drift, symbol clock offset and drift, random phase, AWGN at a set Es/N0, interferers, DC offset and steps.
   * - ``dv/common/wr_bfm.*``
     - Stream source at 1.024 MS/s with jitter, APB4 requester, AXI4 write memory with random stalls and error ranges, and protocol checks on all three.
   * - ``dv/common/wr_model.*``
     - Register map with reset values and access types, channel settings coding, timebase model, record decoding and the per-channel scoreboard.
   * - ``dv/top/tb_top.cpp``
     - Clocking, reset, host model (configuration, ring service, commits, ring moves, PPS) and the isolation comparison.
   * - ``dv/top/case_file.*``
     - Case file reader.
   * - ``dv/common/selftest``
     - Self test of the generator, model and bus models (``top_selftest``).

The register addresses and fields come from ``sw/wr_regs.h``, so the harness and the register header cannot drift apart.

Stimulus
~~~~~~~~

A burst has rectangular BPSK symbols at 31.25 x 2^r symbols/s.
Its amplitude follows from the requested Es/N0 and the noise: with a noise of sigma per rail at 1.024 MS/s, Es/N0 = A^2 Ts fs / (2 sigma^2).
The default noise is 30 LSB per rail, so a burst at 12 dB on one channel has an amplitude of about 5 LSB and quantisation noise plays no part.
The symbol clock runs at Rs (1 + ppm x 1e-6) with a linear drift, and the carrier offset drifts linearly in Hz/s.
Interferers are a carrier or a random BPSK stream at a given level, written as the Es/N0 of a burst at the interferer's rate.

Because the pulses are square, a burst's sidelobes fall off only as 1/f^2 and reach every channel.
The true Es/N0 of a record therefore takes as noise the antenna's noise and the density that every other burst and interferer on that antenna puts within half the symbol rate of the burst's carrier, as the interface specification defines it (Records).
The model finds that density from the spectrum of square-pulse BPSK sampled at 1.024 MS/s, counts a burst's carrier symbols and an unmodulated interferer as a tone that adds only inside the band, and weights each signal by the part of the burst that it overlaps.
In ``top_strong_antenna`` the eight bursts at 46 to 49 dB on each antenna lower channel 20's true Es/N0 from 15.01 to about 14.0 dB, and the largest loss in the case is 9.33 dB, on antenna B of channel 4, whose neighbours carry the other strong bursts (``make FULL=1 run-top_strong_antenna``).
``top_selftest`` measures the density of eight bursts at 47 dB in channels 8 to 15 with a DFT of the generator's samples, 0.414 of the noise density in channel 20's band, and checks it against the model's 0.427 within 20 %.
The summary of a run gives the largest such loss.

The stream source offers one sample every 78.125 cycles on average with a uniform jitter of +/-8 cycles.
Air time is the sample count divided by 1.024 MS/s and stays tied to the clock through a reset, because samples that fall due while the block is in reset are dropped, as a free-running radio would lose them.
Every test releases reset with a stream transfer and the setup phase of an APB read of ID in the first cycle, and checks that both are taken.

Host model
~~~~~~~~~~

The host enables every interrupt, applies the four rings (ring n at 0x10_0000_0000 + n x 16 MB, 64 slots unless the case says otherwise), writes the shadow banks and commits all configured channels with one COMMIT.
It then serves the rings every 20,000 cycles, or sooner when ``irq_records`` stays high: it reads and clears IRQ_STATUS, reads PRODUCER, reads each new slot from the memory model, poisons the slot and writes CONSUMER.
A case can hold a ring's consumer to fill it.
During a ring move the host reads APPLY until it drops, drains the old ring up to LAST_PRODUCER and continues at index 0 of the new ring.

Antenna B
~~~~~~~~~

A case with an ``antenna_b`` line drives ``s_axis_b_*`` from a second generator that holds the same bursts as antenna A's.
Both antennas of a burst share the node's carrier, carrier drift, symbol clock and clock drift.
Each antenna has its own noise, DC offset, phase and Es/N0, and B's relative phase can turn at a set rate and its level can fade by a set number of dB over the burst.
A burst can be left off either antenna, so a dead antenna carries its noise alone, and an interferer can be placed on A, on B or on both.
B's samples follow the same schedule as A's with their own jitter, at least 16 cycles apart (``gap``).
B draws its values from a random stream of its own, so a case with antenna B leaves A's stimulus as it was, and every case without ``antenna_b`` ties ``s_axis_b_tvalid`` low and runs exactly as before.

The pairing model follows the interface specification (Antenna B and combining, Pairing) from the cycles at which each stream's samples are accepted.
It pairs B's first sample after B_ENABLE is set, or after B was declared lost, with the A sample taken in the same cycle or the next one, and from then on by count.
A frame is a slip when one of its paired B samples was not accepted within the wait after the frame's last A sample, or came further ahead of its A sample than the skew buffer allows.
After B_LOSS_FRAMES slips in a row B is lost until its next sample.
Because the front ends' latency is not given to the cycle, a sample within 120 cycles of the wait's end, or one sample from the lead limit, leaves its frame undecided, and the model counts such a slip as possible but not certain.
The model also gives lane B's presence frame by frame, which decides the true Es/N0 and B share of a combined record.
A change of B_ENABLE and a stop of B's stream count as disturbances of every channel in the B setting, whose bursts then have no exact expectation.

The AXI memory answers each channel independently: AWREADY and WREADY are low with the case's stall probability on every cycle, and each response waits 1 to 7 cycles and then, with the same probability, one more cycle at a time.

Case files
~~~~~~~~~~

A case file holds one directive a line, with ``#`` comments.
A number can be a range ``low..high``, drawn once from the case's seed, and a channel list reads like ``0-7,12`` or ``all``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Directive
     - Effect
   * - ``seed N``, ``run SECONDS``
     - Seed of all draws, and the air time at which the run ends.
   * - ``noise RMS``, ``dc I Q``, ``dc_step at= i= q=``, ``jitter CYCLES``, ``stall P``
     - Input noise per rail, DC offset and its steps, stream jitter, AXI stall probability.
   * - ``channels LIST key=value``
     - Initial settings of the listed channels: ``enable``, ``rate``, ``block``, ``tolerance``, ``limit``, ``range``, ``threshold`` (ratio), ``sync``, ``kp``, ``ki``, ``tgain``, ``lock``. The default threshold is 24.0.
   * - ``ring N base= size= count= timeout= apply=``
     - Ring placement and coalescing; ``apply=0`` leaves the ring unapplied.
   * - ``burst channel= at= rate= length= esn0= offset= drift= ppm= ppm_drift= phase= node= sync=``
     - One burst; unset values are random or nominal, and the rate is the channel's initial rate. The harness refuses a burst whose rate is not the one that the case's own settings and commits give its channel at the burst's start.
   * - ``train channels= count= first= stagger= gap= ...``
     - Bursts back to back on every listed channel.
   * - ``interferer channel= offset= rate= modulated= esn0= from= to=``
     - A carrier or BPSK interferer.
   * - ``commit``, ``abort``, ``commit_idle``, ``random_commits``
     - Host commits with new settings. ``commit_idle`` also times the adoption through the channel status. ``random_commits`` draws commits and aborts on 1 to 3 channels at a time.
   * - ``reset at= cycles= busy= abort=``, ``pps at= load=``, ``hold_consumer``, ``ring_move``, ``axi_error``
     - Reset in traffic, PPS edges with an optional armed load, a full ring, a ring move, error responses on one ring. A reset with ``abort`` channels first aborts them, then waits up to 2 ms for a record write on the bus and fails if none is in flight. With ``busy=1`` the reset also waits for a write, and fails unless a commit is pending and a channel is inside a burst as well. The time and the length of a reset can be ranges, and a length under the specified minimum of 16 cycles is refused.
   * - ``commits at= channels= sequence=``
     - One COMMIT_MASK of the listed channels, then one COMMIT write for each item of the sequence (``commit`` or ``abort``, such as ``abort,abort``), queued so that each setup phase follows the previous access at once. Writes without wait states complete two cycles apart, and any other gap fails the run. Every write makes its own epoch for the checks of the records. An OFF channel and an aborted one must show the last epoch, adopted, 2 us after the series.
   * - ``pps_reset at= cycles=``
     - Raise pps and check and clear its event, then reset for the given cycles with pps held high and configure again. IRQ_STATUS and PPS_CAPTURE must read their reset values after the reset and 2,000 cycles later, and a new rise of pps must then be captured.
   * - ``abort_drain at= channel=``
     - From the given time, wait until the channel is in DRAIN with its decoded record read, then abort it.
   * - ``on_state channel= state= from= until= delay= abort= hold= adopt= drain_adopt= rest=``
     - From ``from``, poll the channel's STATE until it reads ``state`` (``search``, ``timing``, ``track``, ``frame``, ``drain``, or ``any`` to act at once), wait ``delay`` cycles, then commit or abort with the settings given as for ``commit``. The run fails if the state is not read by ``until``. After a commit that leaves the channel pending, a shadow write must be refused. The channel must then stay pending for at least ``hold`` seconds and adopt within ``adopt`` seconds, with the status showing the committed settings and SEARCH (OFF if disabled). With ``drain_adopt=1`` the adoption must come at most 258 frames after STATE first read DRAIN. The ABORTED record of an abort in TIMING, TRACK or FRAME must have In progress set, and one in SEARCH must have it clear. A decoded record of the aborted burst may follow only an abort in TIMING or TRACK that came before the burst's sync word ended. With ``rest=1`` the channel's state is also watched until the aborted burst has left the air. After such an abort the channel may reach FRAME once on the rest of the burst, and after an abort in FRAME, or a second time, FRAME or DRAIN on the rest fails the run, because that burst would get a second record.
   * - ``burst ... open=1``, ``train ... open=1``
     - A burst that may outlast the run. It has no expected record.
   * - ``registers``, ``byte_offsets``, ``isolation``, ``expect``
     - The register test, the test of every register at paddr byte offsets 1 to 3 (which also configures the rings at offsets), the isolation comparison, and expected drops, missed windows or header-only records.
   * - ``expect clipping=1``
     - Allows input samples at the 12-bit limit, which otherwise fail the run (Checks).
   * - ``expect agc=unsettled``
     - Leaves out the AGC check at the end of a run that ends before the AGC's walk allowed after the last change of its input (AGC at the end of the run). Without it such a case fails as a fault of the case file. The log says which antenna was not checked and why.
   * - ``isolation b``
     - The isolation comparison against a run in which antenna B's stream stays quiet and B_ENABLE stays clear, with the commits kept. The records of every channel in the A setting that no commit names are compared.
   * - ``channels ... antenna= span=``, ``commit ... antenna= span=``
     - ANTENNA (0 A, 1 B, 2 combined, 3 acts as A) and COMBINE_SPAN of the channel. ``random_commits ... antennas=1`` also draws ANTENNA for each commit.
   * - ``antenna_b noise= jitter= gap= dc_i= dc_q= start=``
     - Drive antenna B's stream: its noise per rail (A's unless given), jitter, the least gap between transfers, DC offset, and the air time at which B's stream starts (it sends nothing before).
   * - ``burst ... a= b= esn0_b= phase_b= antiphase= rotation= fade=``
     - The burst on antenna A (``a=0`` leaves it off A) and on antenna B (``b=1``), B's Es/N0 at the burst's start, B's phase (random unless given, or A's plus pi with ``antiphase=1``), the relative phase's rotation in Hz and B's fade in dB over the burst. ``train`` takes the same keys.
   * - ``interferer ... antenna=``
     - An interferer on A (0), B (1) or both (2).
   * - ``b_enable``, ``b_enable at= value=``, ``b_loss_frames N``
     - B_ENABLE set with the first configuration, or written at a time, and B_LOSS_FRAMES.
   * - ``b_late at= samples= hold=``, ``b_ahead at= samples= hold=``, ``b_stop at= for=``
     - From ``at``, send B's samples the given number of samples late or early for ``hold`` seconds, then on schedule again (early samples are sent at the least gap until B leads by that many). ``b_stop`` drops every B sample that falls due for ``for`` seconds, as a link that is down.
   * - ``expect_cover NAME ...``
     - Cover points that the run must hit, checked at its end.
   * - ``expect exact=1``
     - Only decoded and aborted records are allowed. Any other record fails the run, and so does a burst that a commit, abort or reset would make uncertain.
   * - ``gain at= target= settle=``
     - A GAIN_TARGET write, then the AGC check of the new target after ``settle`` seconds.
   * - ``power_check since= settle= cause=``
     - The AGC check after a change of the input, such as an interferer switching.
   * - ``timebase at= ns= frac=``
     - Writes of TB_STEP_NS and then TB_STEP_FRAC. The timebase model takes each step from the cycle after its write, so the stamps of later sync words are checked under it.
   * - ``coalesce ring= at= count= timeout=``
     - Checks the ring's record bit against the coalescing model for the whole run. With ``at``, the ring's COALESCE_COUNT and COALESCE_TIMEOUT are written at that time.

Checks
------

Every run makes these checks, and any failure ends in FAIL with a non-zero exit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Check
   * - Reset
     - TREADY, PREADY, both interrupts, AWVALID, WVALID and BREADY low from the second reset cycle on. A stream transfer and an APB access in the first cycle after reset. TREADY high whenever the block is out of reset. After a reset in traffic, every register of the map except TB_NOW at its reset value, the channel status block included.
   * - APB
     - No wait states outside the channel status block, the node memory accesses (Frequency memory and aided search) and a COMMIT write, at most six in the first two. A COMMIT write may wait, and fails only past 8,000 cycles (known issue ``commit_wait_top``). PSLVERR on a write to a locked shadow word, and never on an unlocked one. Bits outside a register's fields read as 0.
   * - Interrupts
     - ``irq_records`` and ``irq_events`` high whenever an enabled bit of their group is set in IRQ_STATUS, and ``irq_records`` low when none is. With one record per interrupt, every ring that wrote records since the last reset has raised its record bit.
   * - AXI
     - ID 0, 64-bit INCR bursts, all strobes set, WLAST on the last beat only, no burst across a 256-byte slot, at most four writes outstanding, valid and payload held until ready.
   * - Slots
     - Every write lies in an applied ring (or the target of a pending move). No write to a slot whose record the host has not consumed. The header is written after its payload. Only the record's bytes are written, and padding bytes are zero. PRODUCER passes a record only after its header's write response.
   * - Records
     - Valid set, reserved bits clear (bit 1 is the Aided flag), channel in its ring, has-payload flag matching the status, sequence numbers consecutive per channel (gaps only for counted drops).
   * - Decoded bursts
     - Exactly one record per burst, in burst order per channel: status, channel, epoch, node, length and payload exact; frequency within 2 Hz plus 1 % of the symbol rate of the carrier offset at the burst's end; Es/N0 within 1.5 dB when the true value is 3 to 20 dB, and above 20 dB within 1.5 dB of the true value or of the field's full scale of 24.08 dB, whichever is lower; sync stamp within 1/8 symbol of the timebase at the cycle that accepted the sync word's last sample.
   * - Aborts
     - One ABORTED record per aborted channel, with no header or payload and the old epoch. In progress is set for an abort well inside a burst that nothing else touched since a search window before it, and clear far from any burst. An abort between a burst's sync word and the end of its DRAIN (taken late by the chain's delay for the burst's rate) leaves either the burst's decoded record or an ABORTED record with In progress, never both and never neither, and no decoded record of that burst follows the ABORTED one. A decoded record that follows the ABORTED record of an abort with In progress set, made after the burst's start and at most 2 ms after the end of its sync word on the air, is the record of the rest. It is checked as the burst's record, with the abort's epoch (or that of a later commit made before the sync word ended) in place of the old one, and it is never required. A second decoded record of a burst matches no burst and fails the run.
   * - Counters
     - OVERFLOWS, MISSED_WINDOWS and LATE_RESULTS zero, DROPS as the case expects, no ring halted at the end.
   * - AGC
     - At the end of every run, POWER and, with B_ENABLE set and B's stream running, POWER_B held within 0.37 dB of GAIN_TARGET x 2^16 as the next section describes.
   * - Input
     - The samples of each antenna with I or Q at the 12-bit limit, counted as they are offered on the port and given in the summary. Any such sample fails the run unless the case says ``expect clipping=1``, because the true Es/N0 and the AGC's walk are defined for a linear input.
   * - AGC steps
     - After a ``gain`` or ``power_check`` directive, POWER is read every millisecond, and once the settling allowed has passed the median of five POWER readings must be within 0.37 dB of GAIN_TARGET x 2^16. The log gives the first power block within 0.37 dB, the last one outside it and the gain.
   * - Timebase steps
     - TB_NOW right after a step change and 1 ms later within four steps of the timebase model.
   * - Coalescing
     - For the rings that a ``coalesce`` directive names, the host reads IRQ_STATUS 32 cycles after every record's header response and whenever a timeout falls due. The ring's record bit must be set exactly when the model raised it since the host last cleared it. A raise within 16 cycles of the read or of the last clear leaves that read undecided, and the log counts such reads.
   * - Watchdog
     - The run ends in FAIL if it passes 1.2 times its air time in cycles plus 2 million.
   * - Antenna B
     - With antenna B driven: ``s_axis_b_tready`` low in reset and high out of reset whatever B_ENABLE is, and a B transfer in the first cycle after reset. At every host service once the pairing model has held its state for 4,000 cycles, B_STATUS equal to the model's PAIRED and LOST, B_SLIPS between the slips that surely happened and those that may have, and POWER_B and GAIN_B at their reset values while B_ENABLE is clear. The B lost bit of IRQ_STATUS set for every loss (one bit for losses between two clears) and never without one, with ``irq_events`` high while it is set and enabled. The B overflow bit and OVERFLOWS_B zero. B_SLIPS again at the end of the run.
   * - Antenna fields
     - Every record's ANTENNA equal to the setting committed with its epoch. An A record's B share 0 and a decoded B record's 255. A combined record's Es/N0 against the sum of both antennas' Es/N0 at the end of the burst (linear ratios), or A's alone when lane B was absent over the tracker's averaging span before the burst's end and the chain's delay after it, and either when the model cannot tell. Its B share 0 with lane B absent, and within 32 of 256 times B's share of the sum when B was present and both antennas were at 3 dB or more. B share 0 in a NO_TIMING, NO_SYNC, LOST_LOCK or BUSY record, whose frame was never complete. A combined record's exponent 0, its floor between 1 and 8,195 (4,096 for each weighted antenna, within 3) and its peak at least its floor. The Es/N0 of an A or B record against that antenna alone.

A burst is checked exactly when no commit, abort or reset falls from 0.12 s before its start to 0.03 s after its end.
Otherwise its record, if any, must still carry its exact payload and an epoch that was in force for the whole burst, and header-only records are allowed on the disturbed channel.
The rest of a burst cut by a reset may give a decoded record or header-only records on its channel after the reset.
Such records are noted in the log.
A channel demodulates one burst at a time, so the harness refuses a case whose bursts on one channel overlap on the air (with 5 ms to spare), the rest of a cut burst included.

AGC at the end of the run
~~~~~~~~~~~~~~~~~~~~~~~~~

The harness works out each antenna's input level from the stimulus: twice the noise power per rail, every burst and interferer on that antenna (B's fade in steps of 5 ms) and the GAIN_TARGET in force, with DC left out because the DC remover takes it away.
The level moves at the start and end of every burst and interferer and at a GAIN_TARGET write.
The AGC starts again from its reset gain of 24 dB at the start of the run, at a reset in traffic and when B_ENABLE is set, and a restart of B's stream after a stop counts as a change.

The gain only ever walks towards a level that the input held since the AGC last started, so the check of an antenna applies once, for every such level and for the reset gain, the walk from it to the final level has had time to finish after the input left it, plus two blocks for the power meter.
The walk follows the description of GAIN_TARGET: ceil(2 (D - 1)) power blocks when the gain suited a level D dB above the final one, which the AGC takes back one 0.5 dB step a block, and ceil(D / 8) blocks when it suited a level D dB below, which the attack takes off, and nothing within 1 dB.
The log gives the gain that the final input needs, the last change of level and the time from which the check applies.
A case whose run ends before that time fails as a fault of the case file, unless it says ``expect agc=unsettled``.

From there the AGC is in its window mode, and the check reads POWER (POWER_B for B) once a power block, with the gain.
Every gain step starts a new span.
The check passes when the median of the first five blocks of a span is within 0.37 dB of GAIN_TARGET x 2^16.
Otherwise it waits until the span holds 48 blocks with the gain unchanged.
The span then passes if, at one of the 16 phases, every complete 16-block window sums to between 16 x 60,160 and 16 x 71,424 x GAIN_TARGET, the limits within which the AGC holds its gain, and it fails otherwise.
The check also fails if no span has passed within 112 blocks.
Within 1 dB of the target the AGC steps at most once a window, and two steps bring any level within 1 dB inside the band, so an AGC that follows its description passes the check within about 40 blocks after the walk.
A level that the AGC rightly holds close to the edge of its band passes through the window sums, where its median of five can read outside 0.37 dB.
The 96 blocks that the description gives for a level 0.39 dB outside the band are a statistical figure for the median of five, so the check does not rely on them.

You can check the stimulus of a case without the RTL: ``build/sim/tb_top/verilator/Vtb_top +seed=1 +case=dv/tests/cases/NAME.case +dry_run=1`` plans the case, applies this timing rule, runs both generators over the whole air time and counts the clipped samples, in a few seconds for a second of air.
It checks nothing else and simulates no cycle.
Every case in ``dv/tests/cases`` passes this dry run with seed 1, and none clips.
At the default noise of 30 LSB the strong bursts of ``top_strong_antenna`` clipped 206 samples on A and 188 on B, so that case now runs at 16 LSB.

These runs used the CI build with seed 1, on a machine loaded by other jobs, and each gave its processor time.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Case
     - Result
     - Cycles (processor time)
   * - ``top_agc_interferer``
     - PASS: the check applied from 0.499 s, 2 ms after the last burst, and POWER read -0.27 dB (median of five) at 0.575 s with GAIN 97.
     - 46,000,447 (456 s with a rebuild of the harness)
   * - ``top_global_settings``
     - PASS: after the GAIN_TARGET steps POWER read -0.23 dB at 0.675 s with GAIN 91.
     - 54,000,443 (415 s)
   * - ``top_antenna_levels``
     - PASS: POWER -0.24 dB with GAIN 120 and POWER_B -0.11 dB with GAIN_B 94, the check of A after the walk of 40 blocks that the end of a strong burst on A allows, and all 16 bursts decoded. A first run ended at its time limit on the loaded machine and was run again with ``TIMEOUT_SCALE=4``.
     - 44,801,136 (315 s)
   * - ``top_capacity_combined``
     - PASS with a run of 0.62 s: POWER -0.24 dB and POWER_B -0.09 dB 73 and 78 ms after the last burst, all 32 bursts decoded with Es/N0 within 1.09 dB, frequency within 1.40 Hz and stamps within 0.087 symbol.
     - 50,401,136 (414 s)
   * - ``top_strong_antenna``
     - PASS at 16 LSB of noise, run from the CI build: no clipped sample, POWER -0.06 dB and POWER_B -0.08 dB, all 17 bursts decoded, the 16 strong ones at full scale, and channel 20 1.23 dB below its true Es/N0.
     - 42,401,136 (298 s)
   * - ``top_registers``
     - PASS: the check applied from 0.050 s, after the walk of 48 blocks from the reset gain, and passed at 0.069 s after one more step of the gain during the check. Runs shorter than 0.2 s had no AGC check before.
     - 5,520,681 (38 s)
   * - ``top_strong_bursts``
     - PASS: no clipped sample with 16 bursts at 25 to 30 dB, POWER -0.24 dB.
     - 42,000,446 (269 s)

Each of these runs passed on the median of its first five blocks, so the window sums have not yet decided a check on the RTL.

Global settings under lock
~~~~~~~~~~~~~~~~~~~~~~~~~~

The gain target, the ring addresses, the coalescing and the timebase step can change at any time without touching a channel, so the harness never counts such a change as a disturbance.
In a case with ``expect exact=1`` every burst must then decode exactly, and a LOST_LOCK, NO_SYNC or other header-only record fails the run.

The AGC check waits for the slowest settling that the description of GAIN_TARGET allows, counted in power blocks of 1,024 samples (1 ms at the reset value of POWER_LOG2).
A fall of POWER by D dB is taken back one 0.5 dB step a block until POWER is within 1 dB, which takes ceil(2 (D - 1)) blocks, and a rise is taken off in ceil(D / 8) blocks by the attack.
Inside 1 dB the gain moves only at the ends of 16-block windows, and the description allows 96 blocks for a level just outside +/-0.37 dB to come back inside.
Each allowance is the walk plus those 96 blocks plus two blocks for the power meter's delay: 144 ms for the settling from reset and for the 24 dB fall when the interferer switches off, 101 ms for the 24 dB rise when it switches on, 108 ms for the 6.02 dB step up of GAIN_TARGET and 99 ms for the step down.
The 96 blocks are a statistical limit (at least 99 % of cases), so a seed can exceed it without a fault in the design.

``make run-top_global_settings`` (seed 1) passes.
After the 6.02 dB step up the first power block within 0.37 dB came at 28 ms, and after the step down, which the attack takes in one block, at 2 ms.
Single blocks still fall outside 0.37 dB now and then while the window rule holds the gain, and the medians at the ends of the allowances were +0.19 and +0.30 dB.
All 24 bursts decoded with no header-only record and every Es/N0 within its tolerance, 19 of them with their sync word after the first timebase step, and the worst stamp error was 0.067 symbol against the 1/8 symbol allowed.
TB_NOW stayed within 13.4 ns of the model, and each ring's record bit followed the coalescing in force, with a bit for every record of the rings whose COALESCE_COUNT was 0.

``make run-top_agc_interferer`` (seed 1) passes.
When the carrier switches on, the attack brings POWER within 0.37 dB in 5 ms (gain 97 to 50), and when it switches off the gain walks back up to 97, with a median of -0.08 dB at the end of the allowance.
All six bursts decoded exactly, with frequency errors of at most 0.78 Hz and stamp errors of at most 0.061 symbol.

Tests
-----

All tests use fixed seeds.
Air time maps to cycles at 80,000 cycles per millisecond, so 0.1 s of air is 8 million cycles.
With every checker bound, Verilator simulates the whole chain at about 0.18 million cycles a second of processor time (0.3 to 0.45 without the checkers), so 0.1 s of air takes about a minute. The CI set holds about 14.4 s of air (the sum of the CI rows below, reference runs included), and the builds of ``tb_top`` are trained on ``speed.case`` with GCC's profile-guided optimisation, which took about a quarter to a third off the processor time of the cases (Verification flow, Full-size top-level runs).
The time limits in ``dv/top/test.mk`` allow 0.1 million cycles a second.
The default simulator runs the chain with its checkers at about 10,000 cycles a second, so the top-level tests run under Verilator, while ``top_selftest`` runs under the default simulator.

.. list-table::
   :header-rows: 1
   :widths: 24 46 10 10

   * - Test
     - Stimulus
     - Air (s)
     - Set
   * - ``top_selftest``
     - Generator, model and bus models without the RTL.
     - 0
     - CI
   * - ``top_registers``
     - Reset values, read-back of every RW register, unmapped addresses, clear strobes, read-only and write-only registers, timebase rate at two steps, PPS capture, interrupt line and armed load, empty COMMIT, a record for an unapplied ring, first APPLY, shadow lock and adoption timing.
     - 0.06
     - CI
   * - ``top_byte_offsets``
     - Every register of the map (global, ring, shadow bank, status block and node registers) read and written at paddr byte offsets 1, 2 and 3. Each access must act on the register of its word without PSLVERR: RW registers read back at the word, IRQ_STATUS clears a PPS event, COMMIT counts the epoch, and NODE_WRITE, the window, NODE_LOAD and CLEAR act on the node memory. The rings are then configured and applied at offsets of their own.
     - 0.002
     - CI
   * - ``top_one_burst``
     - One 8-byte burst on channel 5 at 15 dB, +400 Hz, +10 ppm.
     - 0.48
     - regress
   * - ``top_all_channels``
     - One 8-byte burst on each of the 32 channels, 10 to 16 dB, +/-1.4 kHz, +/-20 ppm.
     - 0.52
     - regress
   * - ``top_back_to_back``
     - Two 8-byte bursts back to back on channels 9 and 22, 20 ms apart.
     - 0.86
     - CI
   * - ``top_payload_lengths``
     - One burst per channel with lengths 8 to 128 bytes.
     - 2.43
     - full
   * - ``top_corners``
     - Carrier at half a bin and at +/-1.5 kHz, +/-20 ppm with drift, carrier drift, 6 and 20 dB, preambles at four phases of the search hop.
     - 0.54
     - CI
   * - ``top_strong_bursts``
     - Sixteen 8-byte bursts at 25 to 30 dB on the even channels, with the odd channels idle between them: carriers at half a bin and at +/-1.5 kHz, +/-20 ppm with drift, preambles at every millisecond of one search hop.
     - 0.52
     - CI
   * - ``top_adjacent``
     - Wanted burst at 12 dB on channel 10 between carriers on channels 9 and 11, each 40 dB stronger.
     - 0.50
     - CI
   * - ``top_dc_edges``
     - Channels 0 and 31 at 0 Hz with a DC offset on the input and a DC step during the bursts.
     - 0.50
     - CI
   * - ``top_reset_random``
     - Random initial state. A reset at a time drawn from 0.10 to 0.26 s, while bursts are on the air on channels 0 to 3 and the aborted records of channels 16 to 19 are on the bus, for 16 to 4,000 cycles drawn from the seed. Register reset values after it, a full new configuration, and one burst on each of channels 16 to 19 that must decode. The rest of each cut burst may give records again, so channels 0 to 3 get no new burst.
     - 0.84
     - regress
   * - ``top_reset_traffic``
     - Reset while channels decode, drain and receive, a commit is pending and aborted records are on the bus; register reset values after it; bursts on twelve channels that must all decode, two with a 100 Hz/s carrier drift, and an abort in DRAIN after a decoded record.
     - 1.04
     - CI
   * - ``top_disable_busy``
     - Disable and abort channels whose 1,024-point windows are queued or running in the FFT, abort a channel while its frame decodes beside another, other channels receiving.
     - 0.56
     - CI
   * - ``top_commit_idle``
     - Commits to searching channels (new threshold, rate, range), to channels that are off, and to disable searching channels; adoption timed through the status block.
     - 0.16
     - CI
   * - ``top_commit_pair_aborts``
     - Every channel OFF at epoch 0, rings 0 and 1 applied with 64 slots. Two aborts of channels 0 to 15 whose COMMIT writes complete two cycles apart must give two ABORTED records on each channel, with epochs 0 and 1 in order.
     - 0.003
     - CI
   * - ``top_commit_then_abort``
     - Every channel OFF at epoch 0, rings 2 and 3 applied with 64 slots. A commit and then an abort of channels 16 to 31, two cycles apart, must give one ABORTED record on each channel with epoch 1, which the channel adopted from the commit.
     - 0.003
     - CI
   * - ``top_commit_aborts_busy``
     - Three aborts two cycles apart on channels 0 to 3, in FRAME past their sync words, and on searching channels 4 to 7. Each channel must give three ABORTED records with epochs 1, 2 and 3 in order. In progress must be set on the first record of a channel inside a burst and clear on the other two.
     - 0.17
     - CI
   * - ``top_ring_full_pps``
     - Ring 0 of four slots held full with eight records staged and eight dropped, PPS capture and an armed load meanwhile, bursts with sync words before and after the step.
     - 0.63
     - CI
   * - ``top_pps_reset``
     - pps rises and its event is cleared, then rst_n is held low for 16, 56 and 16 to 56 cycles with pps high, and an APB access is made in the first cycle after each reset. No PPS event may follow and PPS_CAPTURE must read 0 while pps stays high, and the next rise must be captured.
     - 0.004
     - CI
   * - ``top_ring_move``
     - Ring 1 moved to a new base and then resized while records are written.
     - 0.47
     - CI
   * - ``top_axi_error``
     - SLVERR on ring 2: halt, error address, drops, RESTART; ring 0 unaffected.
     - 0.10
     - CI
   * - ``top_capacity``
     - Reduced capacity target: 32 channels tracking 16-byte bursts at once, AXI stalled on half the cycles.
     - 0.64
     - CI
   * - ``top_isolation``
     - Reduced isolation target: 32 channels, two 8-byte bursts each, 20 commits and 2 aborts on channels 20 to 31, and an abort of channel 17 while its frame decodes beside channel 18's; compared with a run without them.
     - 2 x 0.90
     - regress
   * - ``top_global_settings``
     - 24 channels with one 8-byte burst each at 12 to 16 dB, in two groups 0.12 s apart. While they track and decode, GAIN_TARGET steps up and then down by 6.02 dB, the timebase step changes by +1 % and then to 0.8 % below nominal, rings 0 and 2 change their coalescing (ring 2 to a count of 0) and ring 1 moves. Ring 3 runs with a COALESCE_COUNT of 0. Only decoded records are allowed.
     - 0.67
     - CI
   * - ``top_agc_interferer``
     - A carrier 40 dB above the bursts on channel 14, on from 0.22 s to 0.36 s, while six channels at 12 to 14 dB track and decode. Ring 0 runs with a COALESCE_COUNT of 0. Only decoded records are allowed.
     - 0.57
     - CI
   * - ``top_mixed_rates``
     - 8- and 12-byte bursts at 250, 500 and 1,000 symbols/s on seven channels at once, 8 to 15 dB, carriers at +1.5 and -1.5 kHz with clocks at +20 and -20 ppm at every rate, and a commit between the two bursts of channel 2 that moves it from 1,000 to 500 symbols/s.
     - 1.57
     - CI
   * - ``top_combined``
     - Combined 8-byte bursts at 1,000 symbols/s on seven channels: antennas in antiphase on two, a relative phase turning through antiphase on two, B fading from 4 dB above A to 6 dB below it, noise alone on B on one and on A on another. One channel in the A setting ignores its burst's copy on B, and one channel in the B setting receives B alone. Only decoded records are allowed.
     - 0.49
     - CI
   * - ``top_pairing``
     - Combined bursts on five channels and A bursts on six. B is four samples late across a frame end, then seven (close to the end of the wait), then thirteen (past it), then stopped for 3 ms so that it is declared lost, and back. B_STATUS, B_SLIPS and the B lost bit follow the pairing model, the combined bursts decode, and the A channels' records equal those of a run with B quiet and B_ENABLE clear.
     - 2 x 0.49
     - CI
   * - ``top_antenna_commits``
     - A commit that moves a searching channel from A to combined before its burst, an abort of a combined channel as its frame is decoded beside another's, and B_ENABLE cleared for 50 ms and set again while three combined channels track.
     - 0.49
     - CI
   * - ``top_reset_two_streams``
     - Reset with both streams running while combined, A and B channels are inside bursts and aborted records are on the bus. Register reset values after it, the antenna B registers included, a transfer on each stream and an APB access in the first cycle, and new bursts in all three settings that must decode.
     - 0.54
     - CI
   * - ``top_isolation_antenna``
     - Reduced isolation with all three settings: channels 0 to 7 in A, 8 to 15 in B and 16 to 31 combined, one 8-byte burst each on both antennas, and 12 random commits (ANTENNA among the settings changed) and 2 aborts on channels 24 to 31; compared with a run without them.
     - 2 x 0.52
     - CI
   * - ``top_capacity_combined``
     - Reduced capacity with all 32 channels combined: one 16-byte burst on each at 1,000 symbols/s on both antennas, AXI stalled on half the cycles. The run ends 0.07 s after the last burst, which leaves both AGCs in their window mode after the fall of 1.3 dB as the bursts end (AGC at the end of the run).
     - 0.62
     - CI
   * - ``top_antenna_levels``
     - Antenna B's noise 13 dB above A's on 16 combined channels: eight with bursts on A alone (B dead), four with B's Es/N0 about 40 dB above A's and four with A's about 40 dB above B's, the weaker at 6 to 9 dB. The input noise is 8 LSB on A and 36 LSB on B, so that the strong bursts on B fit the 12-bit input.
     - 0.55
     - CI
   * - ``top_rates_full``
     - All six rates at once, two channels a rate: one 8-byte burst on each 31.25 symbols/s channel (threshold 18.0) and trains of 2 to 25 bursts on the faster ones, 8 to 14 dB, +/-1.5 kHz, +/-20 ppm; 104 bursts.
     - 11.99
     - full
   * - ``top_capacity_full``
     - Capacity target: four bursts of 8 to 64 bytes back to back on all 32 channels, AXI stalled on half the cycles.
     - 4.95
     - full
   * - ``top_isolation_full``
     - Isolation target: six 8-byte bursts back to back on all 32 channels, 200 random commits and 20 aborts on channels 16 to 31.
     - 2 x 2.50
     - full
   * - ``top_slow_states``
     - Commits and aborts at 31.25, 62.5 and 125 symbols/s made once the channel's status reads SEARCH, TIMING, TRACK or FRAME, on 15 channels with one burst each that outlasts the run: aborts with In progress and the rest of the discarded burst, commits (rate, threshold, range, disable) held pending through the burst with the shadow locked, a second commit to a pending channel and a later abort that adopts the first commit's settings. Channels 0 to 15 decode 8- and 16-byte trains at 250 to 1,000 symbols/s meanwhile, checked exactly.
     - 2.60
     - full
   * - ``top_slow_reset``
     - Reset while channels at 31.25, 62.5, 125 and 500 symbols/s are inside bursts, a commit is held pending and aborted records are on the bus; bursts at 250 to 1,000 symbols/s after it beside the rest of the slow bursts, an abort and a commit in TIMING on that rest.
     - 2.12
     - full
   * - ``top_drain_race``
     - Aborts and commits a random 0 to 6,000 cycles after the status first reads DRAIN at 125 and 250 symbols/s, commits in TRACK and FRAME held until the burst ends, and a rate change in DRAIN followed by a burst at the new rate. Meanwhile 24 channels at 500 and 1,000 symbols/s fill rings of four, two and eight slots with the AXI manager stalled on half the cycles: ring 1 with COALESCE_COUNT 3 and a timeout of 24,000 cycles, ring 2 with COALESCE_COUNT 4 and its consumer held for 0.6 s, ring 3 with COALESCE_COUNT 0, each ring's record bit checked against the coalescing model.
     - 3.00
     - full
   * - ``top_abort_rest``
     - An 8-byte burst at 1,000 symbols/s aborted as soon as its channel reads TIMING, about 0.1 s before its sync word ends, beside an untouched burst on channel 5. The rest of the aborted burst must be decoded under the abort's epoch.
     - 0.52
     - full
   * - ``top_dead_b_gain``
     - Antenna B dead with its noise 13 dB above A's on 16 combined channels, eight of them with bursts on A alone and eight with bursts on both antennas at 8 to 10 dB.
     - 0.95
     - full
   * - ``top_strong_antenna``
     - One antenna 40 dB stronger than the other on 16 combined channels, B the stronger on eight and A on the others, the weaker at 6 to 9 dB, and a carrier 52 dB strong on B alone beside channel 20. The input noise is 16 LSB on both antennas, so that no sample reaches the 12-bit limit.
     - 0.52
     - full
   * - ``top_isolation_antenna_full``
     - Isolation with all three settings: eight channels in A, eight in B and sixteen combined, three bursts each on both antennas, and 40 random commits (ANTENNA among the settings changed) and 4 aborts on channels 24 to 31.
     - 2 x 1.36
     - full
   * - ``top_capacity_combined_full``
     - Capacity with all 32 channels combined: two 16-byte bursts on each, at 1,000 symbols/s on both antennas, AXI stalled on half the cycles.
     - 1.45
     - full
   * - ``top_combine_span``
     - The same combined bursts at COMBINE_SPAN 0 and 3, with B at A's level (11 and 15 dB) or noise alone on B.
     - 0.49
     - full
   * - ``top_strong_slow``
     - One 8-byte burst at 62.5 symbols/s on each of the 32 channels, 20 to 25 dB, all on the air at once. Every record is checked against the true Es/N0 or the field's full scale (Records).
     - 6.04
     - full

``make test`` runs the CI set, ``make test-top-regress`` runs the regress set on the same build, and ``make test-top-full`` runs the full set (``REGRESS=1`` or ``FULL=1`` adds them to any make call).
The regress set holds cases whose features and corners a CI case also runs, kept out of CI for its time on 2 cores (Verification flow, Run time): a single burst, which every case with bursts sends, a burst on each of the 32 channels (``top_capacity``), the single-antenna isolation run (``top_isolation_antenna`` holds channels in the A setting and an abort, and ``top_disable_busy`` aborts a channel while its frame decodes) and a reset at a time drawn from the seed (``top_reset_traffic`` and ``top_reset_two_streams`` reset the block in traffic, with a record write on the bus).
``make run-top_NAME`` builds and runs one test in ``build/run/top_NAME``.
The isolation tests fork a second simulation without the commits and aborts, write its log to ``reference.log`` in the run folder and compare the records of every channel that no commit names, bit for bit and in order.

``top_reset_random`` draws its reset from the seed.
Seeds 1 to 3 (``+seed=N``) put it at 0.167, 0.189 and 0.104 s for 3,200, 3,094 and 289 cycles, and each run passed with all four bursts after the reset decoded.
With seed 3 the rest of the cut bursts on channels 2 and 3 also decoded.
The make target runs seed 1.

Each run prints its progress every 50 ms of air, then a summary with the cycle count, wall time, simulation speed and the cover points it hit.
The summary also gives, for each symbol rate with decoded records, the worst frequency, stamp and Es/N0 errors next to that rate's tolerances.
For bursts above 20 dB it gives the lowest Es/N0 reading, how many read full scale (0xFFFF) and the worst distance from the value that the reading must be within 1.5 dB of.

Where each check runs
~~~~~~~~~~~~~~~~~~~~~

CI (``make ci``) runs every check that fits a 2-core machine in its time (Verification flow, Run time).
The others have make targets of their own and are run before a release and after a change that they cover.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Checks
     - Where
     - Make target and last run
   * - Lint, elaboration checks, the five proofs of ``make formal``
     - CI
     - ``make lint``, ``make elab``, ``make formal``
   * - Every mutant row, with the equivalence proofs of M10, M20, M41 and M46
     - CI
     - ``make mutants``
   * - Equivalence proof of M28 (its tests run in CI)
     - outside CI
     - ``make mutants-equiv MUTANT_PROOFS=M28``: proved in 295 s of one core on commit e5fb710, whose ``wr_ctx`` and package are those of this tree
   * - Coverage of the unit tests
     - CI
     - ``make coverage``
   * - Unit, lane and search tests of the CI set, and the CI set of top-level cases (Set CI above)
     - CI
     - ``make test``
   * - Regress set of top-level cases (Set regress above)
     - outside CI
     - ``make test-top-regress``: all four passed on commit 14b7554
   * - Full-size set of top-level cases (Set full above)
     - outside CI
     - ``make test-top-full``: twelve of fourteen passed on commit 14b7554, and ``top_isolation_full`` and ``top_isolation_antenna_full`` failed on one Es/N0 reading each (see the known issues)
   * - Combined lane targets, combined search targets, search thresholds by rate, strong Es/N0, gain attack and gain steps at every POWER_LOG2
     - outside CI
     - ``make test-lane-combined``, ``make test-search-combined``, ``make test-search-rates``, ``make FULL=1 run-lane_estimates_strong``, ``make FULL=1 run-lane_gain_attack``, ``make test-lane-gain-blocks`` (results in the README)
   * - Es/N0 of 8-byte frames at 10 to 16 dB, 128 bursts a point and rate
     - outside CI
     - ``make run-lane_estimates_short``: fails with seed 1 (Es/N0 of short frames, and the known issues)
   * - The testbench's model of the lane shifts against the bins, block exponents and shifts of ``wr_fft`` on the windows of its combined tests
     - outside CI
     - ``make tsrch-fft-shift-check``: 76 windows, every one equal (Timing search on the shifts of wr_fft)

Host actions timed by the channel state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The other cases commit and abort at fixed times, so at the slow rates few of their actions land in a given state of a burst.
``top_slow_states``, ``top_drain_race``, ``top_slow_reset`` and ``top_abort_rest`` use ``on_state``, which polls the channel's STATE every 200 cycles and acts once it reads the wanted state.
They are in the full set (``make test-top-full``, or ``make FULL=1 run-top_NAME`` for one). The results below are from one run each with seed 1 on the release RTL (commit 661dea7) on the full-size build, and Full-size runs on the combining RTL gives those of the combining RTL.
A burst at 31.25 or 62.5 symbols/s lasts 11.6 or 5.8 s, longer than a case can run, so those bursts outlast the run and only their states and ABORTED records are checked.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Case
     - Checks
     - Result
   * - ``top_slow_states``
     - 11 aborts in SEARCH, TIMING, TRACK and FRAME at 31.25 to 125 symbols/s, each with In progress as the state requires, adoption at once and the committed settings in the status. At most one FRAME on the rest of a burst aborted in TIMING or TRACK before its sync word ended, and none after a later abort. Commits in TIMING, TRACK and FRAME held pending for 0.1 to 1.0 s with the shadow locked. A commit in SEARCH while a preamble is on the air adopted after 512 frames. Decoded trains on channels 0 to 15.
     - PASS (seed 1, 208,400,826 cycles): 62 of 62 bursts on channels 0 to 15 decoded, 11 ABORTED records with the In progress flag the state requires (10 set), and no header-only record. The rests of the bursts aborted in TIMING on channels 22 and 26 were found again and reached FRAME at 1.077 and 2.122 s under the new epoch, but those bursts outlast the run, so their records were not seen. The rests on channels 23 and 27 were detected again and ran out of timing without a NO_TIMING record, as the suppression rule requires, and channel 19 was in TIMING on its rest when the run ended. Channels 20 and 24, aborted in FRAME, stayed out of FRAME.
   * - ``top_abort_rest``
     - An abort in TIMING at 1,000 symbols/s with In progress set, and the rest of the burst decoded once under the abort's epoch and checked as the burst's record. The case fails unless that record is written.
     - PASS (seed 1, 42,000,826 cycles): the abort at 0.078 s came 0.100 s before the end of the sync word. On the rest the channel read TIMING at 0.124 s, TRACK at 0.137 s, FRAME at 0.178 s and DRAIN at 0.414 s, and wrote a DECODED record with epoch 2 after the ABORTED record with epoch 1. Both decoded records of the run were within tolerance (worst 1.31 Hz, 0.033 symbol, 0.26 dB).
   * - ``top_drain_race``
     - Aborts 397 to 4,427 cycles after the status first read DRAIN, commits adopted at the end of DRAIN, commits in TRACK and FRAME held until the burst ends, a rate change in DRAIN and a burst at the new rate, rings of four, two and eight slots under 50 % AXI stalls with their coalescing checked.
     - PASS (seed 1, 240,000,819 cycles): 124 of 124 bursts decoded. The abort 397 cycles into DRAIN discarded the decode (In progress set), the three later ones followed the decoded record (In progress clear). Both commits in DRAIN adopted 256.0 frames after DRAIN was read, and the commits in TRACK and FRAME 4 ms after the burst's DRAIN began. AW or W stalled on 53 % of busy cycles, ring 1 wrapped 10 times, and 12,094 reads of IRQ_STATUS matched the coalescing model on rings 1 to 3 with none undecided.
   * - ``top_slow_reset``
     - A reset of 1,994 cycles (drawn from 16 to 4,000) at 0.45 s while channels at 31.25 to 500 symbols/s are inside bursts, a commit at 125 symbols/s is held pending and channels 24 to 27 have just been aborted, with a record write on the bus. Register reset values after it, and new bursts at 250 to 1,000 symbols/s beside the rest of the slow bursts. Channel 16 is aborted in TIMING on the rest of its 31.25 symbols/s burst, and channel 17 takes a commit in TIMING at 62.5 symbols/s.
     - PASS (seed 1, 170,000,819 cycles): 36 of 36 bursts decoded, 364 registers at their reset values, In progress set on the abort in TIMING, the commit held pending for 0.3 s. The rests of the cut bursts gave two NO_TIMING records (channels 18 and 20) and one LOST_LOCK record (channel 5).

Antenna B cases
~~~~~~~~~~~~~~~

The four antenna B cases of the CI set ran once each with seed 1 on commit c741c57, built with the CI options on a machine shared with other jobs.
The antenna B cases of the full set are under Full-size runs on the combining RTL.
A decoded 8-byte burst at 1,000 symbols/s is 0.364 s on the air, so each case needs about 0.5 s of air, or 40 million cycles.
At the 0.15 to 0.18 million cycles a second of an unloaded core that is 220 to 270 s of processor time a case, and ``top_pairing`` runs its reference beside it, so the four add about 20 minutes of processor time to ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Case
     - Result
     - Cycles
   * - ``top_combined``
     - PASS: all nine bursts decoded, Es/N0 within 1.40 dB of the truth, frequency within 2.08 Hz and stamps within 0.093 symbol, every cover point of the case hit.
     - 40,001,913
   * - ``top_pairing``
     - PASS: every pairing check (B_STATUS and B_SLIPS at each host service, slips in range, one loss with its B lost bit, paired again), all 11 bursts decoded, Es/N0 within 0.97 dB, and the six A channels' records bit-identical to the run with B quiet.
     - 40,001,922 and its reference
   * - ``top_antenna_commits``
     - PASS: the commit from A to combined, the abort at the end of channel 11's frame, the B_ENABLE clear and set and both AGCs, five bursts decoded with Es/N0 within 1.09 dB.
     - 40,001,921
   * - ``top_reset_two_streams``
     - PASS: registers at their reset values after the reset, a transfer on each stream and the APB access in the first cycle, the five bursts after the reset decoded (two combined, two A, one B) with Es/N0 within 0.93 dB, and the cut bursts' NO_TIMING and NO_SYNC records, which the rules allow.
     - 44,001,923

``top_isolation_antenna``, ``top_capacity_combined`` and ``top_antenna_levels`` hold the combining feature's isolation, capacity and antenna level cases in the CI set.
Each is kept to 0.5 to 0.6 s of air, 40 to 50 million cycles, because the CI set is already near the time limit of a CI machine.
Together they run 180 million cycles with the reference of ``top_isolation_antenna``, about 17 to 20 minutes of processor time on an unloaded core.
They ran once each with seed 1 on commit eff7d36, ``top_isolation_antenna`` through ``make run-top_isolation_antenna TIMEOUT_SCALE=4`` and the others through ``make test``.
The machine carried a load of 25 to 45 on its 8 cores, so the wall times below are two to five times those of an unloaded core, and that of ``top_isolation_antenna`` exceeded its normal limit of 920 s.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Case
     - Result
     - Cycles (wall time)
   * - ``top_isolation_antenna``
     - PASS: the 8 records of channels 0 to 7 bit-identical to the run without commits and aborts, 31 decoded and 3 ABORTED records in all, records in the A, B and combined settings (8, 10 and 13), Es/N0 within 0.84 dB of the truth.
     - 42,401,916 and its reference (1,333 s)
   * - ``top_capacity_combined``
     - PASS with a run of 0.68 s: all 32 bursts decoded, no sample or record lost, AW or W stalled on 54 % of busy cycles, Es/N0 within 1.09 dB, frequency within 1.40 Hz, stamps within 0.087 symbol, and both AGC checks at the end within their band. A first run of 0.62 s decoded the same 32 bursts within the tolerances (Es/N0 within 1.10 dB, frequency within 1.40 Hz, stamps within 0.087 symbol) but failed the end-of-run check of B by 0.01 dB (POWER_B 0.38 dB below its target against the 0.37 dB allowed). That check took the median of five blocks alone, whatever the time since the last change of level. With the check of AGC at the end of the run the case runs 0.62 s again and passes (below).
     - 55,201,916 (820 s)
   * - ``top_antenna_levels``
     - PASS: all 16 bursts decoded, the eight on A alone within 1.03 dB of A's Es/N0 and the eight with one antenna about 40 dB stronger at full scale, as their truth requires, frequency within 1.17 Hz and stamps within 0.079 symbol.
     - 44,801,908 (592 s)

Full-size runs on the combining RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every case of the full set ran once with seed 1 on the combining RTL of commit eff7d36 on the full-size build, each through ``make FULL=1 run-top_NAME``, the target that ``make test-top-full`` runs for each case.
The design files did not change after that commit, but the harness did.
From commit c460855 the true Es/N0 of a burst counts the other bursts and interferers within its band as noise, and from commit 542fc75 the simulation build also binds the channelizer's proof properties as assertions.
The last column gives the commit whose harness each run was built from, and its wall time.
The machine carried a load of 10 to 55 on its 8 cores from other jobs, so every run but that of ``top_rates_full`` took ``TIMEOUT_SCALE`` of 2 to 4, and their wall times are up to four times those of an unloaded core (see Full-size top-level runs in Coverage and mutants).

.. list-table::
   :header-rows: 1
   :widths: 20 50 15 15

   * - Case
     - Result
     - Cycles
     - Harness, wall time
   * - ``top_payload_lengths``
     - PASS: 32 of 32 bursts with payloads of 8 to 128 bytes decoded, Es/N0 within 0.70 dB, frequency within 1.15 Hz and stamps within 0.033 symbol.
     - 194,800,828
     - eff7d36, 2,102 s
   * - ``top_capacity_full``
     - PASS: 128 of 128 bursts of 8 to 64 bytes decoded on all 32 channels with no sample or record lost, AW or W stalled on 55 % of busy cycles, Es/N0 within 1.05 dB, frequency within 1.84 Hz and stamps within 0.082 symbol.
     - 396,400,819
     - 542fc75, 3,920 s
   * - ``top_isolation_full``
     - PASS: the 96 records of the 16 quiet channels bit-identical to the run without the 200 commits and 20 aborts. 153 DECODED, 43 ABORTED and 3 header-only records (two NO_SYNC, one NO_TIMING) on the other channels, Es/N0 within 1.36 dB, frequency within 1.77 Hz and stamps within 0.081 symbol.
     - 200,400,831 and its reference
     - 542fc75, 2,242 s
   * - ``top_rates_full``
     - PASS: 104 of 104 bursts at all six rates decoded. Worst errors at 31.25 symbols/s 0.05 Hz, 0.040 symbol and 0.43 dB, and over all rates 1.53 Hz, 0.093 symbol and 1.18 dB, as on the release RTL.
     - 959,600,822
     - eff7d36, 12,742 s
   * - ``top_slow_states``
     - PASS: 62 of 62 bursts on channels 0 to 15 decoded and 11 ABORTED records with the In progress flag that each state requires (10 set). The rests of the bursts aborted in TIMING on channels 22 and 26 reached FRAME at 1.077 and 2.122 s under the new epoch, channels 20 and 24, aborted in FRAME, stayed out of FRAME, and the commits in TIMING, TRACK and FRAME were held pending, as on the release RTL.
     - 208,400,826
     - 542fc75, 2,141 s
   * - ``top_drain_race``
     - PASS: 124 of 124 bursts decoded. Of the four aborts in DRAIN, the one 0.2 frames after DRAIN was read discarded the decode (In progress set), and the three 1.0 to 3.5 frames after it followed the decoded record (In progress clear). The commits in DRAIN were adopted 256.0 and 256.3 frames after DRAIN was read, AW or W stalled on 54 % of busy cycles, and 12,094 reads of IRQ_STATUS matched the coalescing model on rings 1 to 3 with none undecided.
     - 240,000,819
     - 542fc75, 2,436 s
   * - ``top_slow_reset``
     - PASS: a reset of 1,994 cycles at 0.45 s with five channels inside bursts, a commit pending and a record write on the bus, after which 370 registers read their reset values and 36 of 36 new bursts decoded. The abort in TIMING set In progress and the commit in TIMING was held pending for 0.3 s. The cut bursts gave NO_TIMING records on channels 18 and 20 and a LOST_LOCK record on channel 5, as on the release RTL.
     - 170,000,819
     - 542fc75, 1,649 s
   * - ``top_abort_rest``
     - PASS: the abort in TIMING set In progress, and the rest of the burst was decoded under epoch 2 with the same states and times as on the release RTL, both decoded records within 1.31 Hz, 0.033 symbol and 0.26 dB.
     - 42,000,826
     - 542fc75, 365 s
   * - ``top_dead_b_gain``
     - PASS: 32 of 32 bursts decoded with B dead and its noise 13 dB above A's, Es/N0 within 1.44 dB of the 1.5 dB tolerance, frequency within 1.88 Hz and stamps within 0.083 symbol, B share within 12.3 of 256 on 16 records, and both AGC checks at the end passed (POWER -0.10 dB, POWER_B -0.27 dB). On the harness of eff7d36 the run gave the same log apart from the Es/N0 and B share errors against the truth, with a worst Es/N0 error of 1.45 dB.
     - 76,801,923
     - 542fc75, 754 s (eff7d36, 813 s)
   * - ``top_strong_antenna``
     - PASS: all 17 bursts decoded, the 16 with one antenna 40 dB stronger than the other at full scale. Channel 20, with both antennas at 12 dB, reads 12.94 dB, 1.05 dB below its true value of about 14.0 dB, which counts the sidelobes of those 16 bursts (Stimulus). B share checked on 15 records, worst 7.2 of 256, because two weaker antennas fall below 3 dB with the sidelobes. That run had 30 LSB of noise, at which the case clips, and its run at 16 LSB is under AGC at the end of the run.
     - 42,401,908
     - c460855, 1,662 s
   * - ``top_isolation_antenna_full``
     - PASS: the 24 records of channels 0 to 7 bit-identical to the run without the 40 commits and 4 aborts. 87 DECODED and 7 ABORTED records, one of them with the reserved ANTENNA code 3, Es/N0 within 1.43 dB, frequency within 1.46 Hz and stamps within 0.083 symbol. A second run gave the same figures.
     - 109,601,920 and its reference
     - eff7d36, 3,727 s and 4,182 s
   * - ``top_capacity_combined_full``
     - PASS: 64 of 64 bursts decoded with Es/N0 within 0.93 dB, frequency within 1.50 Hz and stamps within 0.088 symbol, no sample or record lost, AW or W stalled on 55 % of busy cycles, and both AGC checks at the end passed (POWER_B +0.01 dB, POWER -0.24 dB).
     - 116,801,921
     - eff7d36, 3,823 s
   * - ``top_combine_span``
     - PASS: all nine bursts decoded at COMBINE_SPAN 0 and 3, Es/N0 within 1.25 dB, frequency within 0.71 Hz and stamps within 0.031 symbol, B share within 5.2 of 256 on 4 records. On the harness of eff7d36 the run gave the same log apart from the Es/N0 and B share errors against the truth, with a worst Es/N0 error of 1.24 dB.
     - 40,001,916
     - 542fc75, 398 s (eff7d36, 405 s)

An earlier run of the combining cases, on commit 8875ed4, found the combined Es/N0 1.6 to 4.4 dB below the sum at COMBINE_SPAN 0, because the combiner's weights moved the amplitude of the combined symbol from one symbol to the next. The weights are now divided by their sum.

Detection threshold by rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The threshold of each symbol rate in the interface specification (Bursts, Detection threshold) is measured in the search-lane harness of ``dv/search``, which runs ``wr_acqbuf`` and ``wr_fft`` on the search-tap samples of 32 channels.
Each channel uses the threshold of its rate, 18.0 at 31.25 symbols/s and 24.0 at the others.
The tests of 31.25 symbols/s are declared in ``dv/search/test.mk`` and run in ``make test``, and ``search_false`` and ``search_detect`` cover 62.5 symbols/s.
The tests of 125 to 1,000 symbols/s stay out of CI.
``FULL=1`` declares them and ``make test-search-rates`` runs all eight, in about two minutes of wall time on two cores under the default simulator.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``search_false_rate0``
     - Noise alone on the 32 channels at 31.25 symbols/s, with the restarts spread over a hop, until 2,000 windows of 2,048 points are answered. Fails above 1e-3 false detections a window, on a missed window, or on a result that is not on its channel's window schedule.
   * - ``search_detect_rate0``
     - 128 bursts at Es/N0 = 3 dB and 31.25 symbols/s, four a channel, with the preamble start uniform over a hop and a quarter of the carriers at exactly +/-1.5 kHz. Fails below a detection probability of 0.9, above 0.25 bin RMS frequency error of the first hit (over all bursts and over those at +/-1.5 kHz), or on a missed window.
   * - ``search_false_rate2`` to ``search_false_rate5``
     - As ``search_false_rate0`` at 125, 250, 500 and 1,000 symbols/s, on windows of 1,024, 512, 256 and 128 points.
   * - ``search_detect_rate2`` to ``search_detect_rate5``
     - As ``search_detect_rate0`` at 125, 250, 500 and 1,000 symbols/s, with 512 bursts, 16 a channel.

The interface specification gives the figures of every rate in its threshold table.
At 3 dB the first hit of rates 2 to 5 was within 0.159 to 0.166 bin RMS of the carrier (0.183 to 0.210 bin RMS for the carriers at +/-1.5 kHz), and the 512 to 519 noise-only windows ahead of the bursts of each detection run held no detection.

Zero detections in 2,000 windows is consistent with the target of 1e-3 a window, but it bounds the rate only below 1.5e-3 with 95 % confidence.
The false runs of every rate were therefore also made over 20,000 windows, on seed 1, and none held a detection, which bounds the rate below 1.5e-4.
``SEARCH_RATE_WINDOWS`` sets the window count of the false runs of rates 2 to 5 (2,000 unless given), and their watchdog follows it.
The runs of rates 0 and 1 took their arguments from the command line.
Their windows have the same length, so on the same seed they see the same noise, each at its own threshold.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Rate code
     - Detections
     - Command
   * - 0
     - 0 in 20,011
     - ``make run-search_false_rate0 search_false_rate0_ARGS="+seed=1 +test=false +rate=0 +windows=20000 +max_cycles=800000000" search_false_rate0_TIMEOUT=2400``
   * - 1
     - 0 in 20,011
     - ``make run-search_false search_false_ARGS="+seed=1 +test=false +windows=20000 +max_cycles=800000000" search_false_TIMEOUT=2400``
   * - 2 to 5
     - 0 in 20,006, 20,022, 20,058 and 20,067
     - ``make test FULL=1 SEARCH_RATE_WINDOWS=20000 TEST_FILTER="search_false_rate2 search_false_rate3 search_false_rate4 search_false_rate5"``

Es/N0 of strong bursts
~~~~~~~~~~~~~~~~~~~~~~

Above 20 dB the Es/N0 of a record must be within 1.5 dB of the true value or of the field's full scale of 24.08 dB, whichever is lower (interface specification, Records).
The scoreboard applies this to every decoded record.
``top_strong_bursts`` sends bursts at 25 to 30 dB at 1,000 symbols/s, and ``top_strong_slow`` (full set) sends one burst at 20 to 25 dB at 62.5 symbols/s on each channel.
The field is also checked in the tracking lane by ``lane_estimates_strong``, which is declared in ``dv/lane/test.mk`` and stays outside ``make test``.
You run it with ``make run-lane_estimates_strong``, or with ``FULL=1`` in a ``make test``.
It sends 16 bursts at each of 20, 21, 22, 23, 24, 25, 26, 30 and 40 dB at 62.5 and 1,000 symbols/s, shaped by the DDC's halfbands, with the tap noise kept low enough for the peaks to fit the 16-bit tap.
It fails when a reading misses the tolerance or when the mean error plus three standard deviations at a point exceeds 1.5 dB, as ``lane_estimates`` does.
It takes about 100 s with the default simulator.

``make run-top_strong_bursts`` (seed 1) passes on the release RTL.
Its 16 bursts at 25 to 30 dB read 23.84 dB at the lowest, 15 of them at full scale, and the worst was 0.24 dB from full scale.

``top_strong_slow`` (seed 1) fails on the combining RTL, run from the CI build (483,600,437 cycles, 3,633 s of processor time).
All 32 bursts decoded, with frequency within 0.04 Hz and stamps within 0.082 symbol, but none read full scale, the lowest read 19.49 dB, and two read more than 1.5 dB low: 22.52 dB on channel 12 at 24.5 dB (1.56 dB below full scale) and 22.19 dB on channel 19 at 23.8 dB (1.61 dB low).
This is the low reading that ``lane_estimates_strong`` finds at 21 to 25 dB.

``make run-lane_estimates_strong`` fails on the release RTL (see the known issues).
The estimate reads further below the true value as the Es/N0 rises, until the ratio passes full scale from about 25 dB.
The table pools seed 1 (16 bursts a point and rate) with seeds 2 and 3 at 32 bursts (``+seed=N +bursts=32 +max_cycles=1000000000`` added to the test's arguments), 80 bursts a point and rate.
The mean reading rose from each point to the next until it reached full scale, no burst above 20 dB read below 19.33 dB, and none wrapped.
Every burst reached the end of its frame with its frequency within tolerance.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Es/N0
     - Mean error at 62.5 symbols/s
     - Mean error at 1,000 symbols/s
     - Worst error
     - Readings outside 1.5 dB
   * - 20 dB
     - -0.35 to -0.40 dB
     - -0.42 to -0.53 dB
     - -1.23 dB
     - 0 of 160
   * - 21 dB
     - -0.51 to -0.66 dB
     - -0.55 to -0.69 dB
     - -1.67 dB
     - 1 of 160
   * - 22 dB
     - -0.62 to -0.79 dB
     - -0.65 to -0.77 dB
     - -1.44 dB
     - 0 of 160
   * - 23 dB
     - -0.97 to -0.99 dB
     - -0.83 to -0.89 dB
     - -1.78 dB
     - 3 of 160
   * - 24 dB
     - -1.06 to -1.20 dB
     - -0.97 to -1.06 dB
     - -1.89 dB
     - 11 of 160
   * - 25 dB
     - -0.33 to -0.48 dB from full scale
     - -0.39 to -0.53 dB from full scale
     - -1.58 dB from full scale
     - 1 of 160
   * - 26 dB
     - -0.02 to -0.06 dB from full scale
     - -0.02 to -0.03 dB from full scale
     - -0.53 dB from full scale
     - 0 of 160
   * - 30 and 40 dB
     - every reading at full scale
     - every reading at full scale
     - 0
     - 0 of 320

The standard deviation of the error was 0.22 to 0.41 dB at 20 to 25 dB, so the mean error plus three deviations exceeded 1.5 dB at some of the points from 21 to 25 dB in every seed.

The low reading is a floor of the signal chain and the symbol timing, not of the estimator's arithmetic.
With the halfbands left out (``make run-lane_estimates_strong lane_estimates_strong_ARGS="+seed=1 +mode=strong +ddc=0"``) the same test passes, with a mean error of -0.02 dB at 20 dB and -0.13 to -0.24 dB at 24 dB.
On the shaped bursts every moment value carries an error of about 6 of its 256 units RMS that does not shrink with the noise, so the estimate reads about 10 log10(1 + 1.1e-3 x Es/N0) low.
Two effects set it.
The timing loop does not settle at high Es/N0.
Its accumulator integrates the small timing error left at the best sample until it slips, and it returns some 8 transitions later, so a fifth to a third of the windows sit a whole sample off.
The halfbands' loss at a transition also falls on the leading or the trailing side of a symbol depending on where the transition lies between two tap samples, while the moments add the same 4.5 for every transition.

You can reproduce the split with ``make lane-esn0-floor``, which runs ``dv/lane/esn0_floor.py``, a floating-point model of the lane's bursts and of the tracker's slip loop, amplitude average and moments.
It measures and does not check, and it is not part of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Result of ``make lane-esn0-floor``
     - 62.5 symbols/s
     - 1,000 symbols/s
   * - Relative variance of the moment value at 60 dB, with the slip loop
     - 5.6e-4
     - 5.4e-4
   * - The same with the window held at the transitions
     - 2.3e-4
     - 2.2e-4
   * - With a mean for each side of transition, slip loop
     - 5.4e-4
     - 5.3e-4
   * - With a mean for each side of transition, held window
     - 5.5e-5
     - 5.9e-5
   * - Windows a whole sample off at 60 dB, with the slip loop
     - 29 %
     - 22 %
   * - Mean error at 24 dB: slip loop, held window, no halfbands
     - -1.03, -0.40, -0.19 dB
     - -1.00, -0.34, -0.20 dB

The same run puts the error of the ratio's own fixed-point arithmetic at 20 to 24 dB within 0.07 dB.
A change to the estimator alone cannot remove the floor, because the sides swap at every slip.
It would take a timing loop that holds its sample at high Es/N0 and, after it, moments that learn the loss of each side from the burst.
Neither has been tried in the RTL.

Es/N0 of short frames
~~~~~~~~~~~~~~~~~~~~~

An 8-byte payload gives the shortest frame (236 coded symbols), and the Es/N0 moments then average only about 220 to 280 symbols, so the spread of the estimate is widest there.
``lane_estimates_short`` sends only such frames, 128 bursts at each of 10, 12, 14 and 16 dB and each of 62.5 and 1,000 symbols/s, shaped by the DDC's halfbands.
It fails when a reading misses the 1.5 dB tolerance, when a frequency misses 2 Hz plus 1 % of the symbol rate, when the mean error plus three standard deviations at a point exceeds 1.5 dB, or when fewer than 95 % of a point's bursts reach the end of their frame.
It takes about 190 s of processor time with the default simulator, so it stays outside CI.
You run it with ``make run-lane_estimates_short``, or with ``FULL=1`` in a ``make test``.

The table gives its results with seed 1 on the tracker whose moments weigh a symbol by 2^-s (this tree before the change) and on the tracker with the two-term weights of the design of wr_trk (Es/N0 estimate).
Every one of the 1,024 bursts reached the end of its frame in both runs, and every frequency was within tolerance.

.. list-table::
   :header-rows: 1

   * - Point
     - Weights 2^-s: mean, deviation, \|mean\| + 3 deviations
     - Two-term weights: mean, deviation, \|mean\| + 3 deviations
   * - 62.5 symbols/s, 10 dB
     - -0.00, 0.49, 1.46 dB (one reading +1.59 dB)
     - -0.01, 0.45, 1.37 dB (one reading +1.66 dB)
   * - 62.5 symbols/s, 12 dB
     - +0.04, 0.45, 1.40 dB
     - +0.03, 0.41, 1.26 dB
   * - 62.5 symbols/s, 14 dB
     - +0.06, 0.45, 1.42 dB
     - +0.06, 0.41, 1.30 dB
   * - 62.5 symbols/s, 16 dB
     - -0.05, 0.42, 1.30 dB
     - -0.05, 0.38, 1.18 dB
   * - 1,000 symbols/s, 10 dB
     - -0.07, 0.50, 1.56 dB (one reading +1.66 dB)
     - -0.08, 0.47, 1.50 dB (one reading +1.62 dB)
   * - 1,000 symbols/s, 12 dB
     - +0.10, 0.44, 1.42 dB
     - +0.09, 0.41, 1.32 dB
   * - 1,000 symbols/s, 14 dB
     - +0.03, 0.44, 1.34 dB
     - +0.03, 0.40, 1.24 dB
   * - 1,000 symbols/s, 16 dB
     - +0.00, 0.42, 1.27 dB
     - -0.00, 0.39, 1.18 dB

Both runs fail, on two single readings at 10 dB and on the spread at 1,000 symbols/s and 10 dB (see the known issues).
The two-term weights narrow the deviation by 6 to 10 % at every point, as the design of wr_trk expects, but the two readings outside the tolerance are the same bursts in both runs and still miss it.
An estimate of the noise variance from N equally weighted symbols spreads by about 4.34 sqrt(2 / N) dB, 0.37 to 0.41 dB for the 220 to 280 symbols of these frames, so the tracker is close to that bound, and a reading 1.5 dB off is then a deviation of 3.6 or more.
At a spread of 0.40 to 0.47 dB a Gaussian error misses 1.5 dB in about one burst in 1,000 to 5,000, so a run of 1,024 bursts can fail on any estimator, and the specification would need a wider tolerance or a stated fraction of records for the shortest frames.

Gain dips and the uncoded BER
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``lane_gain_short_blocks`` and the twelve ``lane_gain_blocks`` runs check the uncoded BER at 7.8 dB in cells of six bursts of 16 to 64 bytes, about 4,000 to 5,300 frame symbols a cell.
With seed 1 the -20 dB dip cells at 125 and 31.25 symbols/s miss 1e-3 at every POWER_LOG2.
The gain test counts each burst's wrong decisions by stretch of the frame against its profile: before the first step, while the gain steps away from its start, while it steps back, in the 32 symbols after the last step, and later.
The tables give the counts as wrong decisions over frame symbols, from the test's own run (``make FULL=1 run-lane_gain_short_blocks``, seed 1) and from studies that narrow the run to the profile without steps and the dip at 7.8 dB (``+profile_mask=5 +point_mask=2``) with more bursts a cell.

.. list-table:: Dip cells of the test's own run, six bursts a cell
   :header-rows: 1

   * - Rate
     - Before
     - Stepping away
     - Stepping back
     - 32 after
     - Later
     - BER
   * - 125 symbols/s
     - 6/2,773
     - 0/30
     - 0/30
     - 0/192
     - 1/2,279
     - 1.3e-3
   * - 31.25 symbols/s
     - 5/3,072
     - 0/8
     - 0/7
     - 0/192
     - 1/681
     - 1.5e-3

Every wrong decision of the two failing cells falls outside the dip, 11 of the 13 before the first step, and no burst holds more than two.
The runs at the six POWER_LOG2 values draw the same bursts and noise, because the block length moves only the steps, so they miss with the same counts, as does the run with the exact gain (``+history=0``).

.. list-table:: Studies with 48 and 24 bursts a cell (BER of the cell without steps, then of the dip cell)
   :header-rows: 1

   * - Study
     - 125 symbols/s
     - 62.5 symbols/s
     - 31.25 symbols/s
     - Wrong decisions in the dip stretches
   * - POWER_LOG2 = 10, 48 bursts, tap noise 120 to 1,500 steps RMS
     - 1.8e-4, 2.4e-4
     - 4.5e-4, 3.3e-4
     - 5.4e-4, 3.5e-4
     - 0 in 819, and 1 in the 4,608 symbols after the last steps
   * - POWER_LOG2 = 15, 24 bursts, tap noise 250 steps RMS
     - 3.6e-4, 4.6e-4
     - 3.7e-4, 3.2e-4
     - 5.0e-4, 3.2e-4
     - 6 in 13,272
   * - POWER_LOG2 = 15, 24 bursts, tap noise 25 steps RMS
     - 4.1e-4, 6.3e-4
     - 4.3e-4, 3.8e-4
     - 5.0e-4, 3.2e-4
     - 10 in 13,272
   * - POWER_LOG2 = 15, 24 bursts, tap noise 250 steps RMS, samples rounded to nearest
     - 3.1e-4, 2.9e-4
     - 3.2e-4, 4.3e-4
     - 5.0e-4, 2.7e-4
     - 2 in 13,272
   * - POWER_LOG2 = 15, 24 bursts, tap noise 25 steps RMS, samples rounded to nearest
     - 3.1e-4, 3.4e-4
     - 3.2e-4, 3.8e-4
     - 4.4e-4, 3.8e-4
     - 3 in 13,272

So the dip does not raise the BER at the harness's tap levels, and the misses come from the cells' size: six bursts hold too few symbols to tell 1e-3 from the 2e-4 to 5e-4 that every cell measures with more bursts.
The two 25-step and 250-step studies take the same bursts and noise at two levels.
At 25 steps, the budget's weakest tracking-tap noise (design of wr_ddc, Dynamic range), the dip takes the tap noise down to 2.5 steps, and the dip cells' mean Es/N0 error falls to -0.48 to -0.75 dB against -0.00 to -0.07 dB at 250 steps, with 10 wrong decisions in the dip stretches against 6.
The cells without steps read -0.13 to -0.18 dB at 25 steps and -0.08 to -0.14 dB at 250 steps, so the loss belongs to the low level in the dip.
The first three studies ran on a tracker that rounded each rotated sample down, which adds -1/2 step to each rail of every sample and -8 steps to each rail of a prompt sum, and this bias grows against the signal as the level falls.
A copy of the tracker's model outside the project, fed bursts at 7.8 dB and a steady tap noise, read -2.46 dB low at 2.5 steps with an uncoded BER of 2.4e-3, and -0.37 dB with 5.0e-4 when its rotated samples were rounded to nearest.
The tracker now rounds to nearest (design of wr_trk, Per sample), and the last two rows repeat the studies at POWER_LOG2 = 15 on it, for example ``make run-lane_gain_blocks_p15_s1 lane_gain_blocks_p15_s1_ARGS="+seed=1 +mode=gain +ddc=1 +steps=short +power_log2=15 +bursts=24 +profile_mask=5 +point_mask=2 +noise_rms=25"`` (120 s of processor time).
At 25 steps the dip cells now read -0.36, -0.31 and -0.26 dB at 125, 62.5 and 31.25 symbols/s, against -0.75, -0.55 and -0.48 dB before, and at 250 steps -0.03 to +0.03 dB.
The rest of the loss at 2.5 steps is the tap's quantization, which no rounding removes (known issue ``trk_low_tap_level``).
With the tap noise held at 3 steps throughout, no burst at 7.8 dB found its sync word in 72 (``+profile_mask=1 +point_mask=2 +bursts=24 +noise_rms=3``), because the timing search needs a tap noise of a few tens of steps (design of wr_tsrch, Numeric formats).

Combined channels in the lane harnesses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search-lane and tracking-lane harnesses drive antenna B on lane 1 of the tap bus for a channel whose ANTENNA setting is combined, with ``lane1_valid`` set in its slots while B is present.
Both antennas carry the same burst, carrier and symbol clock, each at its own random phase and with its own noise.
The search harness observes ``combined`` and ``lane1_present`` of every window request and ``lane_weighted`` and ``lane_shift`` of every result.
In the tracking harness the token carries ``lane_weighted`` = 11 and each lane's ``lane_shift``, which the testbench forms by the rule of wr_fft on the burst's detecting window, quantized as ``wr_acqbuf`` does and transformed as ``wr_fft`` does (the model of Timing search on the shifts of wr_fft, at the burst's rate and carrier).
Before this tree it took the shifts from floors that held the preamble's carrier spread over the bins in range, the rule that ``wr_fft`` followed before it left the peak bins out.
The search's NCO word there comes from a carrier anywhere within +/-1.5 kHz, a quarter of them at the edges, with a residual carrier of 0.25 bin RMS and a clock within +/-20 ppm as for one antenna.
COMBINE_SPAN is 0, its reset value, and ``+span=N`` changes it.

The tests are declared in ``dv/search/test.mk`` and ``dv/lane/test.mk`` and stay outside CI.
``COMBINED=1`` or ``FULL=1`` declares them, and so does a goal that names one, such as ``make run-lane_combined_ber``.
``make test-search-combined`` and ``make test-lane-combined`` run each group.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and check
   * - ``search_combined_detect``
     - 256 bursts at 62.5 symbols/s with Es/N0 = 1.5 dB on each antenna, THRESHOLD 16.0, placed as in ``search_detect``. Fails below a detection probability of 0.9, above 0.25 bin RMS frequency error of the first hit (over all bursts and over those at +/-1.5 kHz), on a missed window, or when a request lacks ``combined`` and ``lane1_present`` or a result lacks both lanes' weights.
   * - ``search_combined_false``
     - Noise alone on both antennas of 32 combined channels until 2,000 windows are answered. Fails above 1e-3 false detections a window, when the mean floor of the results is more than 10 % from 8,192, or on the lane fields as above.
   * - ``search_combined_dead``
     - B with noise alone, 13 dB above A's, and 256 bursts at 3 dB on A, then 2,000 noise-only windows. Fails below 0.9 detection, above 0.25 bin RMS, above 1e-3 false detections a window, or when ``lane_shift`` does not give B's floor 4 or 5 powers of two above A's.
   * - ``search_combined_absent``
     - Channels 0 to 15 in the A setting and 16 to 31 combined, each pair on the same samples of A with the same bursts at 3 dB. Three phases: ``lane1_valid`` clear with a 20 dB carrier on lane 1, ``lane1_valid`` set with lane 1 all zeros, and B's noise for 16 hops and then ``lane1_valid`` clear. Every combined window must read ``lane1_present`` as B was present over it and weight lane 0 alone whenever B was absent or zero, and its hit and peak frequency must match its twin's in at least 99 % of the windows. Then 2,000 noise-only windows of combined channels with B absent, at most 1e-3 false detections a window and a mean floor within 10 % of 4,096.
   * - ``lane_combined_ber``
     - Both antennas at 4.8 dB, at 62.5 and 1,000 symbols/s, bursts of 8 to 64 bytes until each rate has 50,000 symbols. A lost burst counts half its symbols wrong. Fails above an uncoded BER of 1e-3 at either rate.
   * - ``lane_combined_dead``
     - A at 8.3 dB and B with noise alone, at A's level and 13 dB above it, and a third case with ``lane1_valid`` clear while lane 1 carries a burst at 20 dB with another frame. 20,000 symbols in each case at each rate. Fails above an uncoded BER of 1e-3 in any case.
   * - ``lane_combined_fading``
     - Both antennas at 6 dB, B's phase turning against A's at up to 0.5 Hz (a quarter at exactly +/-0.5 Hz) and its amplitude falling by 10 dB, linear in dB, over the burst. 16 bursts at each rate. Fails when a burst is lost.
   * - ``lane_combined_antiphase``
     - Both antennas at 6 dB, 16 bursts at each rate with B at 170 to 190 degrees from A (one at exactly 180), and 8 at each rate with the relative phase turning from 90 to 270 degrees over the frame. Fails when a burst is lost, when a frame holds 8 or more wrong decisions in a row (an inverted stretch), or when an Es/N0 misses the sum of the antennas' by more than 1.5 dB.
   * - ``lane_combined_esn0``
     - Nine pairs of Es/N0 (0 and 0, 3 and 3, 4.8 and 4.8, 3 and 10, 10 and 3, 9 and 9, 12 and 12, 6 and 16, 17 and 17 dB), 8 bursts each at each rate, shaped by the DDC's halfbands. Fails when the Es/N0 of the frame's last symbol misses the sum by more than 1.5 dB, or B share misses 256 x the true share by more than 32 where both antennas are at 3 dB or more. ``+alone=1`` sends each burst to A alone at the sum's Es/N0 instead.
   * - ``lane_combined_low``
     - Both antennas at 0 dB and at 1.5 dB, 32 bursts at each rate and level, beside 32 bursts at each rate on A alone at 3.5 and 5.0 dB, shaped by the DDC's halfbands. Fails when fewer combined bursts than A's reach the end of their frame at the same rate and pair of levels, or when a combined frame holds an inverted stretch.
   * - ``lane_combined_esn0_spread``
     - Both antennas at 12 dB, 128 bursts at each rate, beside 128 at each rate on A alone at 15 dB, shaped by the DDC's halfbands. Fails when the mean Es/N0 error of the combined bursts over both rates is more than 0.2 dB from that of A's bursts, or when a larger share of the combined readings than of A's lies outside 1.5 dB. It reports the mean, the standard deviation and the share outside 1.5 dB of each kind of burst.

Each test ran once with seed 1 under the default simulator, two tests at a time on the shared machine.
The lane tests ran on commit 7888faf and the search tests on commit 805195e, whose ``wr_acqbuf``, ``wr_fft`` and shared definitions are the same as those of 7888faf.

.. list-table::
   :header-rows: 1
   :widths: 22 30 36 12

   * - Make target
     - Target
     - Result
     - Run time
   * - ``make run-search_combined_detect``
     - at least 0.9 at 1.5 dB each, at most 0.25 bin RMS
     - PASS: 255 of 256 (0.996), 0.164 bin RMS, 0.206 bin RMS over the 71 at +/-1.5 kHz
     - 95 s
   * - ``make run-search_combined_false``
     - at most 1e-3 a window at 16.0
     - PASS: 0 in 2,003 windows, mean floor 8,168
     - 80 s
   * - ``make run-search_combined_dead``
     - at least 0.9 at 3 dB on A, at most 1e-3 a window
     - PASS: 248 of 256 (0.969), 0.185 bin RMS, 0 false detections in 2,003 windows
     - 264 s
   * - ``make run-search_combined_absent``
     - the search as with A alone
     - PASS: 1 hit decision and 3 peak frequencies different from the twin in 636 windows with B absent, 2 frequencies in 637 with B zero, none in 256 after B stopped, 0 false detections in 2,003 windows with B absent (mean floor 4,077)
     - 272 s
   * - ``make run-lane_combined_ber``
     - at most 1e-3 at 4.8 dB each
     - PASS: 3.5e-4 over 50,716 symbols at 62.5 symbols/s, 4.0e-4 over 50,112 at 1,000 symbols/s, no burst lost
     - 128 s
   * - ``make run-lane_combined_dead``
     - at most 1e-3 with A at 8.3 dB
     - PASS: 4.0e-4 and 0 with B at A's level, 1.5e-4 and 2.5e-4 with B 13 dB above, 5e-5 and 1.9e-4 with ``lane1_valid`` clear (62.5 and 1,000 symbols/s), no burst lost
     - 157 s
   * - ``make run-lane_combined_fading``
     - no burst lost
     - PASS: 32 of 32 decoded, uncoded BER 1.3e-3 at 62.5 and 6.9e-4 at 1,000 symbols/s
     - 41 s
   * - ``make run-lane_combined_antiphase``
     - every burst decoded, no inverted stretch
     - PASS: 48 of 48 decoded, longest run of wrong decisions 1, Es/N0 at most 0.96 dB from the sum, B share at most 10 from the truth
     - 59 s
   * - ``make run-lane_combined_esn0``
     - within 1.5 dB of the sum, B share within 32
     - PASS: every one of 141 decoded bursts within 1.5 dB (worst -1.42 dB), every B share within 32 (worst 17 in 128)
     - 134 s
   * - ``make run-lane_combined_low``
     - at 0 and 1.5 dB each, at least as many bursts to the end of the frame as A alone at 3.5 and 5.0 dB, no inverted stretch
     - FAIL (known issue): at 0 dB each 26 and 29 of 32 against 32 and 32 (62.5 and 1,000 symbols/s), no inverted stretch; at 1.5 dB each 32 and 31 of 32 against 32 and 32, no inverted stretch
     - 227 s
   * - ``make run-lane_combined_esn0_spread``
     - combined mean error within 0.2 dB of A's, no larger share outside 1.5 dB
     - PASS: mean -0.15 dB against -0.02 dB, standard deviation 0.31 against 0.30 dB, none of 256 outside 1.5 dB of either kind (worst -1.21 and -1.09 dB)
     - 371 s

``lane_combined_low`` and ``lane_combined_esn0_spread`` ran on commit 59fdd48, whose tracker RTL is that of this tree, and their run times are processor time.
On commit f24a200, before the tracker's slip loop, transition losses, weight scaling and magnitude average changed, both failed: ``lane_combined_low`` with 25 and 29 of 32 at 0 dB each and one inverted stretch of 101 symbols at 62.5 symbols/s, and ``lane_combined_esn0_spread`` with a mean of -0.43 dB against -0.15 dB.
The seven single-antenna search tests of the CI set passed on commit 805195e and the seven single-antenna lane tests on commit 7888faf, each with the figures and cycle counts of the release.

The seven lane tests ran again on commit bd0898e, with the timing search's coherent metric, the tracker's two-term moment weights and the lane shifts formed by the rule of wr_fft, seed 1 unless given, under the default simulator with the processor time in parentheses.
The timing search has since gone back to the energy sum for combined channels, and the tracker's results on this tree are under Carrier loop in FRAME and rounded samples.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Result on commit bd0898e
   * - ``make run-lane_combined_ber``
     - PASS: 4.4e-4 over 50,128 symbols at 62.5 symbols/s and 4.8e-4 over 50,000 at 1,000 symbols/s, no burst lost (84 s)
   * - ``make run-lane_combined_dead``
     - PASS: 1.5e-4 and 1.5e-4 with B at A's level, 2.0e-4 and 4.9e-5 with B 13 dB above, 9.8e-5 and 9.8e-5 with ``lane1_valid`` clear (104 s)
   * - ``make run-lane_combined_fading``
     - PASS: 32 of 32 decoded, uncoded BER 2.4e-3 at 62.5 and 9.8e-4 at 1,000 symbols/s (21 s)
   * - ``make run-lane_combined_antiphase``
     - PASS: 48 of 48 decoded, no wrong decision (30 s)
   * - ``make run-lane_combined_esn0``
     - PASS: 144 of 144 decoded, every Es/N0 within 1.5 dB of the sum (worst -1.02 dB), every B share within 32 (worst 11 in 128) (85 s)
   * - ``make run-lane_combined_low``
     - FAIL (known issue): at 0 dB each 31 and 32 of 32 against 32 and 32, one burst without a sync word at 62.5 symbols/s and one frame at 1,000 symbols/s with an inverted stretch of 132 wrong decisions. With seed 2, 31 and 32 of 32 and no inverted stretch. At 1.5 dB each 32 of 32 in every cell with both seeds (141 and 143 s)
   * - ``make run-lane_combined_esn0_spread``
     - PASS: mean -0.131 dB against -0.002 dB, standard deviation 0.272 against 0.266 dB, none of 256 outside 1.5 dB of either kind (280 s)

The lane shifts that the rule of wr_fft gave these bursts were 0 in most of them and 1 or 2 in the rest (for example 245, 11 and 0 of 256 on lane 0 in ``lane_combined_esn0_spread``), and mostly 4 or 5, in some bursts 2 or 3, for a B with noise alone 13 dB above A in ``lane_combined_dead``, where A's carrier raises A's floor.

Combined Es/N0 by pair, from ``make run-lane_combined_esn0`` with 8 bursts a cell:

.. list-table::
   :header-rows: 1
   :widths: 22 14 32 32

   * - A and B
     - Sum
     - Mean and worst error, 62.5 symbols/s
     - Mean and worst error, 1,000 symbols/s
   * - 0 and 0 dB
     - 3.0 dB
     - -0.16 and -0.85 dB
     - -0.14 and -0.79 dB (5 of 8 decoded)
   * - 3 and 3 dB
     - 6.0 dB
     - -0.40 and -0.85 dB
     - -0.48 and -0.90 dB
   * - 4.8 and 4.8 dB
     - 7.8 dB
     - -0.45 and -0.82 dB
     - -0.25 and -0.63 dB
   * - 3 and 10 dB
     - 10.8 dB
     - -0.35 and -0.59 dB
     - -0.37 and -0.69 dB
   * - 10 and 3 dB
     - 10.8 dB
     - -0.39 and -0.76 dB
     - -0.45 and -0.77 dB
   * - 9 and 9 dB
     - 12.0 dB
     - -0.51 and -0.70 dB
     - -0.35 and -0.81 dB
   * - 12 and 12 dB
     - 15.0 dB
     - -0.58 and -1.24 dB
     - -0.48 and -0.75 dB
   * - 6 and 16 dB
     - 16.4 dB
     - -0.55 and -1.42 dB
     - -0.65 and -1.00 dB
   * - 17 and 17 dB
     - 20.0 dB
     - -0.78 and -1.21 dB
     - -0.76 and -1.06 dB

On commit c17749b, before the combiner divided its weights by the lanes' summed S, the same test failed.
There the reading fell further below the sum the higher the sum was, from -1.2 dB at 12 dB to -4.8 dB at 20 dB, with 51 of 142 bursts outside 1.5 dB, while A alone at the sum's Es/N0 (``+alone=1``) read within 0.6 dB and COMBINE_SPAN 3 (``+span=3``) brought the combined reading within 1.4 dB at the mean.

At 0 and 0 dB one of the eight frames at 62.5 symbols/s held an inverted stretch of 141 wrong decisions, and three of the eight bursts at 1,000 symbols/s did not find the sync word in time (one reached TRACK late, one found no sync word and one found it at the wrong symbol).
A alone at 3 dB, run on commit c17749b, decoded all sixteen with at most 2 wrong decisions in a row.
The specification sets no target at a sum of 3 dB with each antenna at 0 dB (see the known issues).

``lane_combined_low`` sets combined bursts at 0 and 1.5 dB on each antenna beside bursts on A alone at 3.5 and 5.0 dB, 0.5 dB above the sum, which a working combiner should match.
Of the 11 combined bursts that did not reach the end of their frame on commit f24a200, 9 reached TRACK less than 4 symbols before the sync word, one found no boundary and one found no sync word, while every burst on A alone finished.
So most of the loss comes before the tracker, in the timing search, whose sum of the two antennas' energies is not coherent.
A alone at 3.5 dB also held one inverted stretch at each rate (80 and 71 wrong decisions in a row), so the single-antenna tracker can slip its phase at that level too.

``lane_combined_esn0_spread`` measures the spread that a probe at the top level had suggested (see the known issues).
Its combined readings at 12 dB on each antenna lie 0.28 dB further below the truth than A's at 15 dB, with the same spread, and no reading of either kind missed 1.5 dB in 256 bursts.

On commit 59fdd48 ``lane_combined_esn0_spread`` passed, and ``lane_combined_low`` still failed with 8 of its 10 lost combined bursts late into TRACK and no inverted stretch in a combined frame.

Timing search on the shifts of wr_fft
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tsrch_lanes_dead`` and ``tsrch_lanes_dead_low`` give the dead lane the shift of its noise power against the live lane's, which leaves out what the search hit's floors hold besides noise.
``tsrch_lanes_dead_fft`` and ``tsrch_lanes_dead_fft_low`` run the same trios (12 to 16 dB and 6 to 12 dB, seeds 4 and 5) on the shifts that the rule of wr_fft gives on each trio's own detecting window.
The testbench (``dv/tsrch/fft_shift_model.h``) forms that window as follows:

#. The window ends 16 to 64 symbols into the burst, and TIMING starts 8 symbols (512 frames) later, as at 1,000 symbols/s in the block.
#. Each lane's search tap carries the trio's burst at 4 samples a symbol, with white noise at a quarter of the tracking tap's noise power, which is what the two halfband stages between the taps leave of it.
#. The samples are quantized as ``wr_acqbuf`` does, from a restart at scale 2 through six hops of settling, with the scale moved at each hop's end by its level rule, and the window is the seventh (128 points).
#. Each lane's window is loaded and transformed by the butterflies of the design of wr_fft (Load and equalization, Butterflies and block floating point), with its stage shifts, roundings and folded twiddles, to the unit's bins and block exponent.
#. The weights G, the peak of P over the reset search range, its neighbours, S', C', the levels L and the shifts follow the design of wr_fft (Combined windows) in integers.

Every event must still match the two-lane model, and the checks are those of the trios: the weighted pair on the live lane alone's boundary at 12 to 16 dB, and within a sample of the generator's wherever the live lane alone is at 6 to 12 dB.
Each trio also checks the interface specification's bound, a dead lane's floor after its shift within one half and twice the live lane's floor, and the test reports the same ratio for the lanes' noise alone.
Each test takes 2 to 5 s of processor time and runs in CI.

.. list-table:: Seed 4 (12 to 16 dB) and seed 5 (6 to 12 dB), on a coherent metric of wr_tsrch that was tried and not kept
   :header-rows: 1

   * - Figure
     - ``tsrch_lanes_dead_fft``
     - ``tsrch_lanes_dead_fft_low``
   * - Weighted pair on the live lane alone's boundary
     - 100 of 100
     - 150 of 150
   * - Dead lane's shift (bursts started)
     - 2 in 1, 3 in 35, 4 in 67, 5 in 7
     - 3 in 8, 4 in 125, 5 in 27
   * - Dead lane's floor after its shift, against the live lane's
     - 0.52 to 1.92
     - 0.53 to 1.81
   * - Dead lane's noise after its shift, against the live lane's
     - 0.62 to 4.99, above 2 in 36 of 110
     - 0.62 to 2.49, above 2 in 8 of 160

On that metric ``tsrch_lanes_dead_low`` failed in one trio of 130, whose weighted pair reported a boundary two samples from the generator's where the live lane alone was within one (see the known issues).
On the energy sum that the timing search uses, both new tests pass (104 of 104 and 162 of 164 on the live lane alone's boundary, the other two within a sample of the generator's).
The live lane's floor holds the part of its carrier that leaks outside the three peak bins, 1.5 to 3 times its noise at 12 to 16 dB when the carrier lies off a bin centre, so the dead lane's shift comes out one step lower than its noise gives and its noise weighs up to 5 times the live lane's in the timing search.
The interface specification allows this leakage, and the timing search still found the live lane's boundary, but the margin is smaller than the factor of 2 suggests (see the known issues).

``make tsrch-fft-shift-check`` runs ``fft_combined``, ``fft_combined_dead``, ``fft_combined_absent`` and ``fft_kept_lanes`` and passes the windows they write through the same model.
On 76 windows the model gave the unit's bins and block exponents bit for bit and its ``lane_weighted`` and ``lane_shift`` in every window, three of them carrying the lane fields of the channel's kept hit.
The model's part that the unit does not check is the window itself.
Its search tap has no halfband response at the burst's edge, its noise is white, and each search starts from a restart at scale 2, so the timing search has not run on windows that the DDC and ``wr_acqbuf`` formed.
The top-level cases with a dead B run that whole chain, but they judge the records, not the boundary of the timing search.

Combiner cases of the tracker harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more tests on ``tb_trk_comb`` check every symbol, B share and event of 32 combined channels against the combiner's model, as ``trk_combine`` does, and are in CI.
They share the build of ``trk_combine`` and take about 15 s of processor time each.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Stimulus and checks
   * - ``trk_combine_saturation``
     - Both lanes at 14 to 20 dB with 1.5 to 3 LSB of tap noise, and from a burst symbol between 160 and 200 one or both lanes 2^7 to 2^11 times louder at another phase for 16 symbols in every 176, with no gain step. Each rise takes the weighted sum past the combined prompt's limit until the estimates follow. Fails on a symbol that differs from the model, or when fewer than 8 symbols pass each limit on the real rail or none on the imaginary rail.
   * - ``trk_combine_gain_symbol``
     - Both lanes at 6 dB, with steps of one antenna's gain every 20 to 50 symbols, each placed inside a symbol, of 1 to 16 steps and one in five of 17 to 28 steps, each antenna within 24 steps of its start. Signal and noise follow the gain, so the true Es/N0 stays the same. Fails on a symbol that differs from the model, when fewer than 100 symbol ends scale a weight to a new gain or none meets a change beyond 16 steps, when a burst misses its sync word or holds an inverted window, above an uncoded BER of 1e-3, or when an Es/N0 misses the sum by more than 1.5 dB.

``trk_combine_absent`` also checks the Es/N0 at the end of every frame within 1.5 dB of the true value that the interface specification gives for a burst whose B was absent for part of the frame (Records), with lane 0's Es/N0 for every symbol with lane 1 absent in one of its samples and for the 8 symbols after it returns.

Carrier loop in FRAME and rounded samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracker's models round each rotated sample to nearest with halves rounded up, in both lanes, and run the carrier loop of a symbol that ends in a FRAME slot at the frame's gains, LOOP_KP + 1 and LOOP_KI + 2 limited to 15 (design of wr_trk, Per sample and Per symbol).
``dv/lane/lane_model.h`` holds the rules for ``trk_unit`` and ``trk_long``, and ``dv/trk/trk_combine_model.h`` for the combiner's tests.
The combiner's turn of its estimates at a change of the reference still rounds down, as its own rule gives.
``trk_unit`` and ``trk_combine`` draw both gains from 0 to 15 for some channels and hold a channel in FRAME for up to 500 symbols, so the limit and the frame's gains reach the compared symbols.
The scenario tests of ``tb_trk_comb`` (``trk_combine_switch``, ``trk_combine_antiphase``, ``trk_combine_absent``, ``trk_combine_dead`` and ``trk_combine_gain_symbol``) move a burst to FRAME at the sync word that the harness finds in the model's decisions, as the block does, and fail when a burst with its sync word did not enter FRAME there.
Before, they held the whole frame in TRACK and entered FRAME only for its last 8 symbols.

You can check that the tests tell the rules apart by changing the models.
Each of these changes, run against the RTL with seed 1, made the tests named beside it fail on the symbols.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Change to the models
     - Tests that failed
   * - Rotated samples rounded down and the loop at LOOP_KP and LOOP_KI in FRAME, as before
     - ``trk_unit``, ``trk_combine``, ``trk_long``
   * - Frame's gains not limited to 15
     - ``trk_unit``, ``trk_combine``
   * - Halves rounded away from zero
     - ``trk_unit``, ``trk_combine``, ``trk_long``
   * - Frame's gains from the second symbol that ends in FRAME
     - ``trk_unit``, ``trk_long``

The table gives the results on this tree with seed 1 unless noted, with the processor time of each make command, build included, in parentheses.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Make target
     - Result
   * - ``make run-trk_unit``
     - PASS: 15,190 symbols and 31 loss-of-lock events equal to the model (11 s)
   * - ``make run-trk_long``
     - PASS: 59,669 symbols and 146 loss-of-lock events equal to the model (22 s)
   * - ``make run-trk_combine``
     - PASS: 11,913 symbols and 27 loss-of-lock events equal to the model (6 s)
   * - ``make run-trk_combine_switch``
     - PASS: 32 of 32 bursts changed their reference, BER 3.2e-4, no inverted window. The worst Es/N0 error against lane 1's 8 dB is +1.52 dB, because the moments still hold symbols from before lane 0 faded, and the test sets no limit on it (12 s)
   * - ``make run-trk_combine_antiphase``
     - PASS: BER 3.7e-4, no inverted window, B share within 25 of the true 128, worst Es/N0 error -0.66 dB (10 s)
   * - ``make run-trk_combine_absent``
     - PASS: BER 2.1e-4, B share 0 on every symbol with lane 1 absent and within 8.5 of the true share at the end of the frame, worst Es/N0 error -0.66 dB (9 s)
   * - ``make run-trk_combine_dead``
     - PASS: BER 1.6e-4, mean B share 1.1, worst Es/N0 error -1.06 dB against lane 0's 8.3 dB (9 s)
   * - ``make run-trk_combine_saturation``
     - PASS: 21,857 symbols equal to the model (9 s)
   * - ``make run-trk_combine_gain_symbol``
     - PASS: BER 5.3e-5, worst Es/N0 error -0.85 dB (9 s)
   * - ``make run-lane_ber``
     - PASS: 2.8e-4 at 62.5 and 2.4e-4 at 1,000 symbols/s, no burst lost (84 s)
   * - ``make run-lane_lock``
     - PASS: 16 of 16 steady bursts decoded with no loss of lock, 16 of 16 faded bursts reported within 151 symbols (23 s)
   * - ``make run-lane_r1``
     - PASS: 0.980 to 1.000 of the bursts in TRACK 4 symbols before the sync word (92 s)
   * - ``make run-lane_estimates``
     - PASS: worst Es/N0 error +1.17 and +0.92 dB, worst frequency error 0.11 and 2.07 Hz (62.5 and 1,000 symbols/s) (192 s)
   * - ``make run-lane_estimates_ddc``
     - PASS: worst Es/N0 error +1.18 and +0.86 dB. At 3 dB the mean error is +0.33 and +0.27 dB, about 0.1 dB higher than on the tracker before the change (193 s)
   * - ``make run-lane_estimates_strong``
     - PASS: none of 288 readings outside 1.5 dB of the true value or full scale, worst -0.88 dB (62.5 symbols/s, 24 dB) (150 s)
   * - ``make run-lane_gain_steps``
     - PASS: worst Es/N0 error at 20 dB -0.50, -0.31, -0.41 and -0.77 dB at 62.5 symbols/s and +0.43, +0.38, -0.24 and -0.41 dB at 1,000 symbols/s (no steps, +6 dB, -6 dB, the dip), uncoded BER at 7.8 dB at most 7.4e-4 (157 s)
   * - ``make test-lane-gain-blocks``
     - PASS with seed 2 at every POWER_LOG2. FAIL (known issue) with seed 1 at every POWER_LOG2, only on the uncoded BER of the dip cells at 125 and 31.25 symbols/s (1.1e-3 and 1.3e-3 from six bursts a cell, no wrong decision in the dip). Worst Es/N0 error +1.22 dB over the twelve runs (2,406 s in all)
   * - ``make run-lane_estimates_short``
     - FAIL (known issue): the same two bursts at 10 dB as before read +1.66 and +1.61 dB, \|mean\| + 3 deviations at most 1.49 dB (203 s)
   * - ``make run-lane_combined_low``
     - FAIL (known issue) with seeds 1 and 2, on bursts lost before the tracker. No combined frame held an inverted stretch, where seed 1 held one of 132 wrong decisions on the tracker before the change (142 and 182 s)
   * - ``make run-lane_combined_esn0_spread``
     - PASS: mean -0.131 dB against +0.007 dB for A alone, standard deviation 0.268 against 0.266 dB, none of 256 outside 1.5 dB (297 s)

Threshold of combined channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With 16.0 the combined search detects far more than 0.9 of the bursts at 1.5 dB each, so the false rate was measured at other thresholds as well, by ``make run-search_combined_false``, ``make run-search_combined_absent`` and ``make run-search_combined_detect``.
Each result carries its peak and floor, and a window counts at a threshold T when its peak exceeds T times its floor, whether or not the FFT held it back for a spread peak.
``dv/search/threshold.py`` gives the expected rate for noise, and ``make search-combined-model`` runs a floating-point model of the combined statistic (``dv/search/combined_detect.py``, 1,000 bursts a case, no quantiser or held hits).

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - T
     - Noise windows over T, both lanes (2,003)
     - Expected, both lanes
     - Noise windows over T, B absent (2,003)
     - Expected, one lane
     - Bursts at 1.5 dB each with a window over T (256)
   * - 8
     - 3
     - 3.1e-3 a window
     - 837
     - 5.3e-1
     - 1.000
   * - 12
     - 0
     - 1.6e-6
     - 16
     - 9.9e-3
     - 1.000
   * - 14
     - 0
     - 3.5e-8
     - 1
     - 1.4e-3
     - 1.000
   * - 16
     - 0
     - 7.5e-10
     - 0
     - 1.9e-4
     - 0.996
   * - 24
     - 0
     - 1.5e-16
     - 0
     - 7.0e-8
     - 0.934

A combined channel whose B is absent or zero tests lane 0 alone against the same threshold, so the threshold cannot go below 14.31 at 2,048 points without missing 1e-3 false detections a window in that case.
The dead antenna sets the detection margin: with B's noise 13 dB above A's and A at 3 dB, a window crossed 14 for 0.996 of the bursts, 16 for 0.969, 18 for 0.926 and 20 for 0.871, where the model gives 0.994, 0.968, 0.907 and 0.836.

Requirements and findings
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Requirement, target or finding
     - Test
     - Cover points
   * - Air format, CRC, code and header fields
     - ``top_selftest``, every burst test
     - ``record_DECODED``
   * - Payload lengths 8 to 128
     - ``top_payload_lengths`` (full set); 8 and 16 bytes in the CI set
     - ``record_DECODED``
   * - Offsets to +/-1.5 kHz and +/-20 ppm, carrier at half a bin
     - ``top_corners``, ``top_all_channels``, ``top_mixed_rates`` at 250 and 500 symbols/s
     -
   * - Symbol rates 31.25 to 1,000 symbols/s on several channels at once, with each rate's frequency and stamp tolerance and chain delay
     - ``top_rates_full`` (full set); 250, 500 and 1,000 symbols/s in ``top_mixed_rates``
     - ``record_DECODED``
   * - A commit that changes a channel's rate between two bursts
     - ``top_mixed_rates``
     - ``commit``
   * - Strong bursts, whose first search hit holds only the start of the carrier and is off by up to 4.6 bins
     - ``top_strong_bursts``
     -
   * - Preamble starting mid-window
     - ``top_corners``, the stagger of every train
     -
   * - Adjacent channel 40 dB stronger
     - ``top_adjacent``
     -
   * - Inverted reception
     - every burst test (random phase)
     - ``record_inverted``
   * - Reset in traffic, random initial state, access in the first cycle after reset
     - ``top_reset_traffic``, ``top_reset_random``, every test's start
     - ``reset_in_traffic``, ``reset_with_write_in_flight``, ``stream_first_cycle_after_reset``, ``apb_first_cycle_after_reset``, ``decoded_after_reset_from_rest``
   * - Reset values of the active words, bits outside the fields
     - ``top_registers``, ``top_reset_traffic``
     -
   * - Frequency of a drifting carrier at the end of the burst
     - ``top_reset_traffic``, ``top_corners``
     -
   * - In progress clear for an abort in DRAIN after the decoded record
     - ``top_reset_traffic``
     - ``abort_in_drain_after_record``
   * - Register map, access types, PSLVERR
     - ``top_registers``, ``top_byte_offsets``
     - ``apb_wait_states``, ``byte_offsets``
   * - Shadow lock and commit semantics
     - ``top_registers``, ``top_commit_idle``, ``top_disable_busy``, ``top_commit_pair_aborts``, ``top_commit_then_abort``, ``top_commit_aborts_busy``
     - ``shadow_write_refused``, ``commit``, ``commit_abort``, ``commit_series``, ``commit_wait_states``
   * - Isolation target (200 commits, 20 aborts)
     - ``top_isolation_full``; reduced in ``top_isolation``
     - ``commit``, ``commit_abort``, ``record_in_progress``
   * - Capacity target (32 channels tracking, AXI stalled half the cycles)
     - ``top_capacity_full``; reduced in ``top_capacity``
     - ``axi_writes_outstanding_max``
   * - Commit to an idle channel within one window hop (m5)
     - ``top_commit_idle``, ``top_registers``
     - ``adopt_from_search``, ``adopt_from_off``
   * - Full ring while PPS steps the timebase
     - ``top_ring_full_pps``
     - ``ring_drops``, ``pps_capture``, ``pps_load``
   * - Error responses
     - ``top_axi_error``
     - ``ring_halted_by_error``, ``axi_error_responses``
   * - Abort while the decoder holds the channel
     - ``top_isolation``, ``top_disable_busy``
     - ``record_ABORTED``, ``record_in_progress``
   * - R1 at the late detection phases of a hit held for a spread peak (detecting window ending 64 to 81 symbols after the preamble start, 3 dB), measured without a target. Over seeds 1 to 3 (the test runs seed 1), 0.79 to 0.86 of the bursts at 62.5 symbols/s and 0.39 to 0.41 at 1,000 symbols/s were in TRACK 4 symbols before the sync word and then found it.
     - ``lane_r1_late``
     -
   * - AGC steps in the middle of a burst (+6 dB, -6 dB, and -20 dB and back, 0.5 dB per 1 ms) keep every burst's lock, decode and Es/N0 within 1.5 dB, below the top level at 62.5 and 1,000 symbols/s through the DDC's filters.
     - ``lane_gain_steps``
     -
   * - The attack's larger changes in the middle of a burst (16 steps a 1 ms block after a 24 dB rise, and 17 to 48 steps within one tracking sample) at 62.5 and 31.25 symbols/s, with the gain from the DDC's gain history. Outside CI (``make FULL=1 run-lane_gain_attack``). Passes since the tracker finishes a change of more than 16 steps on the following samples.
     - ``lane_gain_attack``
     -
   * - AGC steps with power blocks of 256 samples (more than eight changes within 512 frames) at 125, 62.5 and 31.25 symbols/s, with the gain from the DDC's gain history. Outside CI (``make FULL=1 run-lane_gain_short_blocks``). Fails with seed 1, see the known issues.
     - ``lane_gain_short_blocks``
     -
   * - The second lane of the DDC: lane 0 on B's samples in the B setting, lane 1 bit for bit in combined slots, a gain history for each antenna, ``lane1_valid`` from the presence count, and the slot budget with every channel combined
     - ``ddc_antenna``, ``ddc_budget_combined``
     -
   * - B lost for 350 and 600 frames, single slips and a gap of 5 frames while 12 combined channels search and 20 track at every rate: no slot with ``lane1_valid`` set carries an outage's zeros in the tap its state uses, judged against a model of lane 1 that sees B in every frame
     - ``ddc_outage``
     -
   * - The second lane of the search buffer: lane 1's ring and scales bit for bit, lane 1's scale restarting with the channel after a stale scale (C3), and ``lane1_present`` cleared by one absent slot in the window's hops, with or without a search sample
     - ``acqbuf_lanes``, ``acqbuf_restart``, ``acqbuf_present``
     -
   * - Search samples every 16th slot and ``lane1_valid`` clear in 1 to 15 slots without a sample, at a hop's middle and its end and in the settling samples: exactly the windows whose hops hold those slots lose ``lane1_present``
     - ``acqbuf_slip``
     -
   * - Channels adopted from the A setting to the B setting and back with antennas 13 dB apart: the first window after each adoption at scale 2 (``acqbuf_antenna``), and detection at 3 dB of bursts that begin in the first window after the adoption, against the targets of 0.9 and 0.25 bin RMS over 64 bursts (``search_antenna_switch``)
     - ``acqbuf_antenna``, ``search_antenna_switch``
     -
   * - Every POWER_LOG2 from 0 to 15 written to CTRL reads back and reaches the front end as the register header allows, and the DDC's tap gain equals the gain of the frame D frames before at every accepted POWER_LOG2 with the AGC stepping once a block (up by one or down by up to 16)
     - ``regs_power_log2``, ``ddc_gain_blocks``
     -
   * - Kept combined hits answered by a window that weights other lanes (lane 1 absent or all zeros after a hit with both lanes, and the reverse), and lane shifts from floors without the peak bins, against the NumPy model of the combined search
     - ``fft_kept_lanes``, ``fft_combined``, ``fft_combined_dead``
     -
   * - A dead lane with 13 dB more gain in the timing search, weighted by shifts from noise floors without the burst: its noise after the shift within a factor of 2 of the live lane's in every burst, the weighted pair on the live lane's boundary at 12 to 16 dB, and within a sample of the generator's wherever the live lane alone is at 6 to 12 dB. The same with the shifts that the rule of wr_fft gives on each trio's quantized detecting window, with the floors' bound of the interface specification.
     - ``tsrch_lanes_dead``, ``tsrch_lanes_dead_low``, ``tsrch_lanes_dead_fft``, ``tsrch_lanes_dead_fft_low``
     -
   * - The tracker's combiner (C1 to C3): both lanes at full scale equal to a model of the combiner, a change of the reference lane, a relative phase through antiphase with no inverted stretch, lane 1 absent and returning, and a dead lane 1 with 13 dB more gain. The combined tracking targets are measured in the tracking-lane harness.
     - ``trk_combine``, ``trk_combine_switch``, ``trk_combine_antiphase``, ``trk_combine_absent``, ``trk_combine_dead``, ``trk_combine_saturation``, ``trk_combine_gain_symbol``
     -
   * - Combined search at 1.5 dB on each antenna with THRESHOLD 16.0: detection at least 0.9, at most 1e-3 false detections a window, at most 0.25 bin RMS. Outside CI.
     - ``search_combined_detect``, ``search_combined_false``
     -
   * - A dead antenna with its gain 13 dB above the other's costs sensitivity but hides no burst, in the search and in the tracker (C2). Outside CI.
     - ``search_combined_dead``, ``lane_combined_dead``
     -
   * - An absent or all-zero lane 1 has no weight, and a combined channel without B searches and tracks as with A alone (C3). Outside CI.
     - ``search_combined_absent``, ``lane_combined_dead``
     -
   * - Combined uncoded BER at 4.8 dB on each antenna over the carrier and clock ranges, antennas in antiphase or turning through it (C1), B turning at up to 0.5 Hz and fading by 10 dB. Outside CI.
     - ``lane_combined_ber``, ``lane_combined_antiphase``, ``lane_combined_fading``
     -
   * - Es/N0 of a combined burst within 1.5 dB of the sum of the antennas', and B share within 32. Outside CI.
     - ``lane_combined_esn0``
     -
   * - Combined bursts at 12 dB on each antenna read Es/N0 as well as A alone at 15 dB, in mean and in the share outside 1.5 dB. Outside CI. Fails, see the known issues.
     - ``lane_combined_esn0_spread``
     -
   * - Combined bursts at 0 and 1.5 dB on each antenna reach the end of the frame as often as A alone at 3.5 and 5.0 dB, with no inverted stretch. Outside CI. Fails, see the known issues.
     - ``lane_combined_low``
     -
   * - R2 DC and channels 0 and 31
     - ``top_dc_edges``
     -
   * - R3 per-channel sequence numbers
     - ``top_isolation``, every test's sequence check
     -
   * - R4 shared-engine latency
     - ``top_isolation``, ``top_disable_busy``
     -
   * - R5 clock gate and disabled channels
     - ``top_disable_busy``
     -
   * - R6 no hole in a ring after a discard
     - ``top_isolation``, ``top_disable_busy`` (slot and PRODUCER checks)
     -
   * - R8, D3 ring move
     - ``top_ring_move``
     - ``ring_switch``, ``record_drained_at_ring_switch``
   * - D4 reset with gated engines
     - ``top_reset_random``
     - ``reset_in_traffic``
   * - D5 stalled bus ends in drops
     - ``top_capacity``, ``top_ring_full_pps``
     - ``ring_drops``
   * - Global settings change without dropping a lock: gain target, ring address, coalescing and timebase step
     - ``top_global_settings``
     - ``gain_target_step``, ``timebase_step_change``, ``coalescing_change``, ``ring_switch``, ``power_settled_check``
   * - The AGC steps on its own under lock when a strong interferer switches
     - ``top_agc_interferer``
     - ``power_settled_check``
   * - A COALESCE_COUNT of 0 acts as 1
     - ``top_global_settings`` (rings 2 and 3), ``top_agc_interferer`` (ring 0)
     -
   * - Es/N0 above 20 dB within 1.5 dB of the true value or of the field's full scale, saturating rather than wrapping. ``lane_estimates_strong`` and ``top_strong_slow`` are outside ``make test`` and fail at 21 to 25 dB.
     - ``top_strong_bursts`` (25 to 30 dB, 1,000 symbols/s), ``top_strong_slow`` (20 to 25 dB, 62.5 symbols/s, full set, fails), ``lane_estimates_strong`` (20 to 40 dB, 62.5 and 1,000 symbols/s)
     -
   * - Detection threshold by rate: detection probability at 3 dB and false detections a window
     - ``search_detect_rate0``, ``search_false_rate0``; ``search_detect`` and ``search_false`` at 62.5 symbols/s; ``search_detect_rate2`` to ``search_detect_rate5`` and ``search_false_rate2`` to ``search_false_rate5`` (``make test-search-rates``)
     -
   * - Commits and aborts in every state of a burst at 31.25, 62.5 and 125 symbols/s: In progress, shadow lock, adoption when the burst ends, a second commit to a pending channel, no second decode of a burst aborted after its sync word
     - ``top_slow_states`` (full set)
     - ``commit``, ``commit_abort``, ``shadow_write_refused``, ``record_in_progress``
   * - The rest of a burst aborted before its sync word, decoded once under the new epoch and checked as the burst's record
     - ``top_abort_rest`` (full set), ``top_selftest`` (the scoreboard on hand-made records)
     - ``frame_on_rest_after_abort``, ``decoded_after_abort_from_rest``
   * - An abort or commit racing the decoded record at the end of a frame, adoption at the end of DRAIN
     - ``top_drain_race`` (full set)
     - ``record_ABORTED``, ``record_in_progress``
   * - Ring wrap-around and staging under AXI stalls, with COALESCE_COUNT above the ring's slot count, records from 24 channels at mixed rates
     - ``top_drain_race`` (full set)
     - ``axi_writes_outstanding_max``
   * - Reset while slow-rate channels are inside bursts and a commit is held pending, with the rest of the slow bursts on the air after it
     - ``top_slow_reset`` (full set)
     - ``reset_in_traffic``, ``reset_with_write_in_flight``
   * - Each ANTENNA setting in the records (A, B, combined). The reserved code 3 reaches the records only in ``top_isolation_antenna_full`` (full set), and the cover point of ``wr_ctx``'s checker for each adopted code is hit by ``ctx_antenna``.
     - ``top_combined``, ``top_antenna_commits``, ``top_reset_two_streams``, ``ctx_antenna``
     - ``record_antenna_a``, ``record_antenna_b``, ``record_antenna_combined``
   * - C1 combining through antiphase and a change of the stronger antenna (the stimulus of a reference lane switch)
     - ``top_combined``, ``top_pairing``, ``top_antenna_commits``
     - ``combined_antiphase``, ``combined_level_crossing``
   * - C2 a dead antenna with the higher gain, and one antenna 40 dB stronger
     - ``top_antenna_levels``, ``top_dead_b_gain`` and ``top_strong_antenna`` (full set); noise alone on one antenna of a channel in ``top_combined``
     -
   * - C3 an absent or zero lane in a combined channel. No combined record of a case in ``make test`` ends its frame with B absent, so the harness's point for that (``combined_lane_b_absent``) is not in this plan. The tracker's checker has a cover point for an absent lane 1, hit by ``trk_combine_absent``.
     - ``top_combined`` (noise alone on A or B), ``top_pairing`` (B lost), ``top_antenna_commits`` (B_ENABLE cleared), ``trk_combine_absent``
     - ``b_enable_cleared``
   * - C4 pairing by count: B late within and past the wait, B lost after B_LOSS_FRAMES slips and paired again
     - ``top_pairing``, ``top_selftest`` (the pairing model on hand-made arrival times)
     - ``b_slip``, ``b_lost``, ``b_repaired``, ``irq_b_lost``, ``b_status_lost``, ``b_status_repaired``
   * - Nothing on antenna B changes a channel in the A setting
     - ``top_pairing`` (against a run with B quiet), ``top_isolation_antenna``, ``top_isolation_antenna_full`` (full set)
     -
   * - c2 combined search results in the record's fields
     - every combined record (exponent 0, floor at most 8,195)
     - ``record_antenna_combined``
   * - Reset with both streams, a transfer on each stream in the first cycle after reset, the antenna B registers
     - ``top_reset_two_streams``, ``top_registers``
     - ``stream_b_first_cycle_after_reset``, ``reset_with_write_in_flight``
   * - Capacity with every channel combined
     - ``top_capacity_combined``, ``top_capacity_combined_full`` (full set)
     - ``axi_writes_outstanding_max``

The BER, detection, false-detection and frequency-error targets at 62.5 symbols/s need far more air than the real-time chain can simulate, so they are measured in the lane harnesses and not at the top level.

Measured outside the coverage run: ``reset_with_write_in_flight``, ``decoded_after_reset_from_rest``, ``abort_in_drain_after_record``, ``gain_target_step``, ``timebase_step_change``, ``coalescing_change``, ``power_settled_check``, ``frame_on_rest_after_abort`` and ``decoded_after_abort_from_rest``.
The first three need a reset or an abort around decoded bursts, and the next four a change of a global setting while channels hold lock, which only the long cases reach.
``make coverage`` leaves them to ``top_reset_traffic`` and ``top_global_settings`` in ``make test``, whose case files name them in ``expect_cover`` lines, so a case fails if one of its points is not hit.
The last two need the rest of an aborted burst to be decoded, which only ``top_abort_rest`` of the full set reaches (``make FULL=1 run-top_abort_rest``, outside CI), and its case file names them in an ``expect_cover`` line.

Measured outside the coverage run: ``record_antenna_a``, ``record_antenna_b``, ``record_antenna_combined``, ``combined_antiphase``, ``combined_level_crossing``, ``b_enable_cleared``, ``b_slip``, ``b_lost``, ``b_repaired``, ``irq_b_lost``, ``b_status_lost``, ``b_status_repaired`` and ``stream_b_first_cycle_after_reset``.
These are the points of two-antenna combining, which only the cases with antenna B reach: ``top_combined``, ``top_pairing``, ``top_antenna_commits`` and ``top_reset_two_streams`` in ``make test``, whose case files name them in ``expect_cover`` lines.

Measured outside the coverage run: ``record_DECODED``, ``record_inverted``, ``record_in_progress``, ``record_ABORTED``, ``commit``, ``commit_abort``, ``adopt_from_search``, ``adopt_from_off``, ``shadow_write_refused``, ``reset_in_traffic``, ``stream_first_cycle_after_reset``, ``apb_first_cycle_after_reset``, ``apb_wait_states``, ``axi_writes_outstanding_max``, ``axi_error_responses``, ``ring_halted_by_error``, ``ring_drops``, ``ring_switch``, ``record_drained_at_ring_switch``, ``pps_capture``, ``pps_load``, ``byte_offsets``, ``commit_series`` and ``commit_wait_states``.
The harness of the whole block counts these, and ``make coverage`` runs no top-level case, because the coverage build of ``tb_top`` alone takes 13 to 17 minutes on 2 cores.
``top_registers``, ``top_axi_error``, ``top_burst_abort``, ``top_host_actions``, ``top_byte_offsets`` and the COMMIT cases (``top_commit_pair_aborts``, ``top_commit_then_abort``, ``top_commit_aborts_busy``) reach them in ``make test``, and their case files name them in ``expect_cover`` lines.

Mutants of two-antenna combining
--------------------------------

Sixteen rows of the mutant table, M32 to M47, were drawn once by ``draw_mutants.py --changed-since main`` from the lines that two-antenna combining added or changed.
M33 inverted the combiner's ``busy`` flag, which fed nothing. It survived and was proved equivalent (601 s), and then the flag was taken out of the design as unused logic, so its line is gone and its row left the table as the rules say.
M42 and M45 changed the reset value of ``frames.bank`` and ``frames.b_present``, which every unit reads only with ``frames.done``. Both survived and were proved equivalent (672 s and 654 s at two jobs), but in a CI run on six shared cores the two proofs ran out of memory and ended with no verdict. The two fields then lost their reset, which they never needed, so both lines are gone and the rows left the table.
Each row names the CI tests of its unit, and ``make mutants`` runs them in that order until one kills the mutant.
The table below gives the outcome of a run of the whole table by ``run_mutants.py --jobs 3`` on the default simulator and six cores, with the wall-clock time of each row and, for a proved row, of its first proof.
A proof time is that of ``dv/mutants/equiv/prove.py --jobs 2`` (``--jobs 3`` for M41, ``--jobs 1`` for M46) on a machine shared with other runs.

.. list-table::
   :header-rows: 1
   :widths: 8 34 14 28 16

   * - Row
     - Line
     - Verdict
     - Killed by or proved in
     - Time (s)
   * - M32
     - ``wr_chan_pair.sv``, clearing ``end_pending``
     - killed
     - ``chan_flow``, assertion
     - 4
   * - M34
     - ``wr_chan.sv``, frame ends taken
     - killed
     - ``chan_flow``, assertion
     - 4
   * - M35
     - ``wr_trk_lane1.sv``, lane 1 rescale
     - killed
     - ``trk_combine``, check
     - 20
   * - M36
     - ``wr_fft_engine.sv``, load write
     - killed
     - ``fft_sqnr``, assertion
     - 6
   * - M37
     - ``wr_trk_combine_math.sv``, lane presence
     - killed
     - ``trk_combine``, check
     - 21
   * - M38
     - ``wr_chan.sv``, frame due time
     - waived
     - equivalent by reasoning from the bound proved by ``formal/chan``
     - 38
   * - M39
     - ``wr_fft_weight.sv``, done
     - killed
     - ``fft_combined``, check
     - 26
   * - M40
     - ``wr_chan_pair.sv``, ``frame_absent`` in reset
     - killed
     - ``chan_same``, check
     - 20
   * - M41
     - ``wr_fft_lane.sv``, bank generate loop
     - equivalent
     - ``dv/mutants/equiv/M41``
     - 35, proof 459
   * - M43
     - ``wr_trk.sv``, combined tap
     - killed
     - ``trk_unit``, check
     - 6
   * - M44
     - ``wr_fft_weight.sv``, lane level
     - killed
     - ``fft_combined``, check
     - 27
   * - M46
     - ``wr_acqbuf.sv``, ``lane1_read_hit_held`` in reset
     - equivalent
     - ``dv/mutants/equiv/M46``
     - 44, proof 389
   * - M47
     - ``wr_fft_engine.sv``, port B write enable
     - killed
     - ``fft_sqnr``, assertion
     - 6

Every survivor changes logic that no specified output depends on, so no test can kill it, and each got a proof or a waiver instead of a test.
M41 adds a third bank to ``wr_fft_lane`` whose port signals index past their arrays, so it reads nothing defined and drives nothing.
Together the new proofs (with M33's) took about 40 minutes of wall-clock time at two or three jobs each, which ``make mutants`` spends whenever it finds no passing proof of the same inputs, as in a fresh CI run.
M46 differs only in lane 1's read data in the first cycle after reset, while ``rd_valid`` is low. Its proof runs on ``wr_acqbuf`` with both rings as black boxes and shows that the two designs differ only where ``rd_valid`` is low (see Proofs and waivers in Coverage and mutants).
M38 is waived with its reason in ``dv/mutants/waivers.txt``.
It could change a frame's due time only with four frames waiting, and the formal proof ``chan`` shows that at most three frames wait, but the equivalence check cannot take that bound as an assumption.
The table's times for M38 and M46 come from the run before the proof of M46.
A later run of the two rows (``run_mutants.py --ids M38 M46`` on two cores, 226 s with the baseline) gave M38 waived in 82 s and M46 equivalent in 89 s, its proof reused from the run of ``prove.py``.

On the same RTL, rows M00 to M31 kept the verdicts of the release: 28 killed and M10, M20 and M28 proved equivalent (277 s with ``--jobs 3``, the proof of M28 reused from a run just before).
Ten of them were given the new line numbers of their unchanged text (M03, M09, M12, M17, M25, M26, M27, M29, M30 and M31).
The whole table of 47 rows gave 38 killed, 7 proved equivalent and 2 waived, in 430 s with every proof reused, and without M33, M42 and M45 the 44 rows give 38 killed, 4 proved equivalent and 2 waived.
With the proof of M46 the 44 rows give 38 killed, 5 proved equivalent and 1 waived.

Frequency memory and aided search
---------------------------------

The node memory and the aided search are checked at three levels: the unit bench of ``wr_node``, the register bench of ``wr_regs`` with ``wr_node`` attached, and the top-level testbench, whose reference model learns the memory from the records and checks the Aided flag of every record.

Node memory model
~~~~~~~~~~~~~~~~~

The model (``dv/common/wr_node_model.h``) keeps every event that can change an entry: block updates, host writes, CLEAR, changes of UPDATE and resets.
Each event has a span of time in which it took place, and a reading is compared with every value that the entry can hold at some time in the span of the reading.
Events are replayed in the order of their latest time, and an event whose span reaches back over earlier events is also replayed before them, so an update that the host cannot place against a CLEAR, a host write or another update allows both outcomes.

At the top level every DECODED record is an update of its node with the record's frequency and bits 53:30 of its sync stamp, in the span from 20 ms before the response to its header up to that response.
The update is offered at the record's handshake with ``wr_dma`` or later, and the span covers the wait of a record in staging behind a stalled bus.
A DECODED record that a full ring drops never reaches the host, so a burst with ``dropped=1`` is learned from the stimulus: the carrier at the end of the frame within the frequency tolerance of the record, and the TIME of the expected sync stamp, which may be one unit off within 1 ms of a unit boundary.
An aborted decode writes nothing, because it gives no DECODED record.
Window reads and NODE_LOAD outcomes are compared at the end of the run, when every record that came before them is known.
A case can also name the outcome that its scenario needs (a fresh, stale, valid or invalid entry, or a refused load), which is checked at once, so that a case cannot pass without reaching its corner.

The fresh bit of a reading is checked against the interface rule with the NOW of the model's timebase at the reading and the MAX_AGE in force, unless the timebase lies within 1 us of a unit boundary.

Top-level checks
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Area
     - Check
   * - Aided flag
     - Set only on a record whose epoch has AID_ENABLE set, never on an ABORTED record, and on a decoded record only when the burst's carrier lies within the aided bins of that epoch's AID_FREQ and AID_RANGE, with one bin of slack for the interpolation. A burst with ``aided=1`` must be decoded with the flag set, even near a commit, and one with ``aided=0`` must have it clear.
   * - Quiet time
     - A burst with ``fails=1`` (a foreign sync word) must give exactly one NO_TIMING or NO_SYNC record on its channel from its start to the end of its DRAIN, and no other record. A burst with ``hidden=1``, whose preamble lies in the quiet time that the failed burst started, must not be decoded, and header-only records of its data are allowed once the quiet time has ended. This checks that the quiet time lasts at least until the end of that preamble, not its exact length.
   * - NODE_LOAD
     - PSLVERR exactly when STATE showed the channel pending, and then AID, AID_FREQ and NODE_STATUS unchanged. Otherwise AID_ENABLE equal to NODE_STATUS.FRESH, FRESH only with VALID, AID_RANGE and AID_THRESHOLD unchanged, AID_FREQ unchanged from an invalid entry, and the outcome against the model. The loaded words are then written with every later commit of the channel.
   * - Window
     - NODE_TIME's bits outside its fields read 0, an invalid entry reads 0 in every field, and NODE_TIME read after an update of the entry still gives the entry as NODE_FREQ captured it.
   * - APB
     - Up to six wait states on a read of NODE_FREQ and on the writes of NODE_LOAD and NODE_WRITE, none on the other node registers. A window read in the first cycle after a reset answers 0 within six wait states.
   * - Settings
     - Six shadow words written with every commit, and ACTIVE_AID and ACTIVE_AID_FREQ equal to the committed words after every adoption that the harness times.

The new keys of the case files:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Directive
     - Effect
   * - ``channels``, ``commit`` and ``on_state`` with ``aid= aid_range= aid_threshold= aid_freq=``
     - AID_ENABLE, AID_RANGE, AID_THRESHOLD (ratio) and AID_FREQ (Hz) of the channel.
   * - ``burst ... aided= fails= hidden= dropped=``
     - The Aided flag that the burst's record must carry, a burst that must give exactly one NO_TIMING or NO_SYNC record, a burst in the aided quiet time that must not be decoded, and a burst whose DECODED record a full ring drops.
   * - ``node_write at= node= freq= time= valid=``
     - NODE_FREQ, NODE_TIME and NODE_WRITE.
   * - ``node_load at= channel= node= expect=``
     - NODE_LOAD, with the outcome the case needs (``fresh``, ``stale``, ``invalid`` or ``refused``).
   * - ``node_check at= nodes= expect=``
     - Window reads of a list of nodes or ``all``, with ``NODE:valid``, ``invalid``, ``fresh`` or ``stale`` where the case needs one.
   * - ``node_ctrl at= update= clear=``, ``max_age at= value=``
     - NODE_CTRL and MAX_AGE writes.
   * - ``node_race at= node= freq= time=``
     - Fills the holding registers, reads the entry, waits up to 0.6 s for the next DECODED record of the node, reads NODE_TIME and NODE_FREQ again and writes NODE_WRITE, which must leave the holding registers in the entry.
   * - ``reset ... window=1``
     - The first APB access after every reset in traffic is a read of NODE_FREQ instead of ID.
   * - ``aid_all range=`` or ``+aid_all=1``
     - AID_ENABLE on every configured channel, with AID_FREQ at the carrier of its first burst and AID_THRESHOLD of its antenna setting.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Stimulus
     - Set
   * - ``node_arbiter``
     - An update against a read and a write of the same and of another entry at every offset from 3 cycles before to 4 after the request, updates in every cycle against back-to-back accesses, a reset in traffic with a read in the first cycle after it, and an update and a write in the first cycle after reset.
     - CI
   * - ``node_order``
     - Twelve updates of one node in a row, a read in the cycle after an update, updates with UPDATE clear, and ``clear`` from 2 cycles before to 4 after a write and an update.
     - CI
   * - ``node_aging``
     - Fifteen ages against MAX_AGE, among them 0, the largest MAX_AGE, an age of exactly 2^23 and stamps in the future, and reads while NOW moves backwards.
     - CI
   * - ``node_random``
     - 25,600 cycles of random updates, reads, writes, clears, UPDATE changes, MAX_AGE changes, NOW moving both ways, and four resets in traffic.
     - CI
   * - ``regs_node``
     - Reset values, fields and wait states of the node registers, the AID shadow words, window writes and reads, invalid and stale entries, CLEAR, partial strobes, and ACTIVE_AID and ACTIVE_AID_FREQ in the status block.
     - CI
   * - ``regs_node_load``
     - NODE_LOAD from fresh, stale and invalid entries, to a pending channel and to another channel while one is pending, after the unlock, and a window read in the first cycle after reset.
     - CI
   * - ``top_node_window``
     - The host window, NODE_LOAD in its four outcomes, MAX_AGE with timebase loads forward and back, UPDATE, CLEAR and a reset with a window read in its first cycle, on two searching channels without bursts (0.08 s).
     - CI
   * - ``top_node_memory``
     - The node memory case of the plan in one run of 0.95 s: node 17 heard unaided and then aided at 2 dB with its carrier 10 Hz higher after NODE_LOAD and a commit, a decode of node 17 aborted in FRAME on another channel, a weak aided burst with a foreign sync word and a second weak burst inside the quiet time that it starts, a dropped record, UPDATE clear, CLEAR as a decode ends, a host write and two-word read racing an update, stale and future entries, a load to a pending channel and a reset with a window read.
     - CI
   * - ``top_aided_*``
     - ``back_to_back``, ``corners``, ``strong_bursts``, ``mixed_rates``, ``isolation_antenna`` and ``capacity_combined`` with ``+aid_all=1``.
     - full

``make test-top-aided`` runs the ``top_aided_*`` runs, and ``make FULL=1`` declares them too.
All six passed with seed 1 on commit 52f11d7 (``make test-top-aided``): ``back_to_back`` 69,200,447 cycles, ``capacity_combined`` 50,401,136, ``mixed_rates`` 126,000,438, ``corners`` 43,600,444, ``strong_bursts`` 42,000,446 and ``isolation_antenna`` 42,401,144.

Results on the merged RTL of the node memory, the register block, the channel control and the aided search, seed 1:

.. list-table::
   :header-rows: 1
   :widths: 26 54 20

   * - Test
     - Result
     - Cycles (processor time of the run)
   * - ``node_arbiter``, ``node_order``, ``node_aging``, ``node_random``
     - PASS. Worst update wait 1 cycle, worst ``done`` 3 cycles after the request. ``node_random`` took 8,332 updates (357 dropped with UPDATE clear), checked 4,564 reads and 2,195 writes against the model, with 138 clears and 4 resets.
     - 1,593, 1,050, 1,175 and 29,126 (under 2 s each)
   * - ``regs_node``, ``regs_node_load``
     - PASS.
     - 390 and 136 (under 1 s each)
   * - ``top_selftest``
     - PASS, 314 checks, among them every fault of the Aided flag and of a failed burst, and the spans of the node memory model.
     - none
   * - ``top_registers``
     - PASS with the node registers and the six shadow and active words in the map.
     - 5,520,681
   * - ``top_node_window``
     - PASS: 528 window reads and 4 loads (fresh, stale, invalid, refused) checked against the model.
     - 7,921,668 (34 to 44 s)
   * - ``top_node_memory``
     - PASS: node 17's aided burst at 2 dB decoded with the Aided flag, the failed weak burst gave exactly one record and the hidden burst none, the dropped record and four others learned, 526 window reads and 5 loads checked against the model, DROPS 1 before the reset.
     - 76,400,438 (340 to 420 s)
   * - ``top_aided_back_to_back``
     - PASS: all 4 bursts decoded within tolerance with aiding on, the second burst of each channel with AID_FREQ at the first one's carrier.
     - 69,200,447 (about 280 s)
   * - ``top_aided_corners``, ``top_aided_strong_bursts``
     - PASS: all 12 and all 16 bursts decoded within tolerance with aiding on every channel, none of them by the aided test alone.
     - 43,600,444 and 42,000,446 (about 170 s each)
   * - ``top_aided_isolation_antenna``
     - PASS: 31 decoded and 3 aborted records with aiding on every channel, and the 8 records of the 8 quiet channels bit-identical to the reference run without the commits and aborts.
     - 42,401,144 (about 650 s with its reference run)
   * - ``top_aided_capacity_combined``
     - PASS: all 32 bursts decoded within tolerance on channels in all three antenna settings with aiding on, AID_THRESHOLD 14.0 on the combined channels.
     - 50,401,136 (about 260 s)

``top_node_memory`` cannot be shortened below two bursts of one node in a row, 0.73 s of air at 1,000 symbols/s, so it stays out of CI.
THRESHOLD 100 on its aided channels keeps the full test from finding the 2 dB bursts, so their records must carry the Aided flag.

Unit and search-lane tests of the aided search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The aided test of ``wr_fft`` is checked bit for bit by ``dv/fft/check_aided.py``, which takes the bins that the post pass reads and repeats the unit's integer rules from there: P (for a combined job the weighted P, with each lane's divisor, 24-bit reciprocal and shift), range, peak, neighbours, S, C, both threshold tests, the aided centre and bounds, the selection, the square roots, the fraction, ``nco_word``, the spread test and the kept-hit rules.
It compares ``hit``, ``aided``, ``nco_word``, ``peak``, ``floor_level``, ``exponent`` and ``lane_weighted`` of every result exactly, and fails when a case of the list below is not reached.
The ``wr_acqbuf`` bench draws ``aid_active`` and the three aided settings in every slot, with the token's AID_ENABLE held set, and compares them in every request.
The ``wr_ctx`` model predicts ``aid_active`` in every token, the quiet time, the Aided bit of every record and one node memory update for every DECODED record with ``discard`` clear, and the bench stalls the update port at random (30 % of cycles in ``ctx_random``, 50 % in ``ctx_aided``).

The search-lane tests run ``wr_acqbuf`` and ``wr_fft`` at AID_THRESHOLD 14.0 and the rate's THRESHOLD (24.0).
Their bursts are placed as in ``search_detect``, with the carriers spread evenly over the fraction of a bin and AID_FREQ drawn uniformly within the given offset of the carrier.
Every request is checked for the channel's aided fields.
A detection is the first hit of either test on a window that holds part of the burst.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Stimulus and pass condition
     - Set
   * - ``fft_aided``
     - 89 windows of 128 to 2,048 points: weak tones near the centre at every size, a full hit with a weak tone on the centre, a tone under THRESHOLD outside the aided bins with a weaker one inside, centres at, across and past the edges of a range of 200 bins and outside the window, centres on half bins with AID_RANGE 1, AID_RANGE drawn from 0 to 63 elsewhere, a request without ``aid_active``, spread aided peaks kept and then taken, passed on, reported by noise or gone stale, a kept full hit against a newer aided hit, and combined jobs with lane 1 present and absent. Every field above must match.
     - CI
   * - ``acqbuf_*``
     - The existing traffic, with the aided fields random in every slot.
     - CI
   * - ``ctx_random``
     - The existing traffic, with AID_ENABLE and the aided settings random in every commit and ``aided`` random in every hit. Needs at least 5 records with the Aided bit, 20 updates, 20 tokens with ``aid_active`` and 1 token in a quiet time.
     - CI
   * - ``ctx_aided``
     - An aided burst that ends in NO_SYNC at rate 5 with LENGTH_LIMIT 0, whose quiet time must end exactly at the token of frame ``window_frame`` + 15,104; a NO_TIMING whose quiet time a plain commit ends, whose first token must carry ``aid_active``; a NO_TIMING with AID_ENABLE clear, which starts none; and three bursts to DRAIN, the second aborted before its decode, which must give two updates and an ABORTED record without the Aided bit.
     - CI
   * - ``search_aided_detect``, ``search_aided_detect_rate5``
     - 256 bursts at Es/N0 = 1.5 dB, at 62.5 symbols/s with AID_FREQ within 20 Hz and AID_RANGE 16, and at 1,000 symbols/s within 40 Hz and AID_RANGE 32. Detection probability at least 0.9, frequency error of the first hit at most 0.25 bin RMS.
     - full, CI at 1,000 symbols/s
   * - ``search_aided_false``, ``search_aided_false_rate5``
     - 20,000 noise-only windows with AID_RANGE 32 and each channel's AID_FREQ drawn over +/-1.5 kHz. At most 1e-4 results with the Aided bit a window, and at most 1e-3 hits a window.
     - full, CI at 1,000 symbols/s
   * - ``search_aided_both``, ``search_aided_both_rate5``
     - As ``search_aided_false`` over 2,000 windows. At most 1e-3 hits of either test a window.
     - full, CI at 1,000 symbols/s
   * - ``search_aided_hits``
     - 192 aided bursts at Es/N0 = 2.0 dB and 62.5 symbols/s, as in ``search_aided_detect``. Writes each burst's first hit (window end in burst symbols, frequency error) to ``aided_hits.txt`` for ``lane_aided_decode``.
     - full
   * - ``lane_aided_r1``
     - The tracking lane (``wr_tsrch`` and ``wr_trk``) at 62.5 and 1,000 symbols/s with every block length, Es/N0 uniform over 2 to 3 dB and TOLERANCE 4, with the detecting window ending 8 to 16 symbols after the preamble's start (a quarter to a half of it carrier), 12 bursts a phase and cell, the search's frequency error 0.25 bin RMS. Pass at 0.95 of bursts in TRACK at least 4 symbols before the sync word with the sync word then found, as ``lane_r1``.
     - full
   * - ``lane_aided_r1_3db``, ``lane_aided_r1_release``
     - ``lane_aided_r1`` at exactly 3 dB (18 bursts a phase), and at 2 to 3 dB over the release's phases (window ends 16 to 64 symbols, 3 a phase), for comparison.
     - full
   * - ``lane_aided_decode``
     - Each burst of ``aided_hits.txt`` in the tracking lane from its own window end and frequency error, at 2.0 dB with TOLERANCE 4 and TIMING_BLOCK at its reset value (16 symbols, ``+block=`` gives another code), with a random frame of 8 to 32 bytes, then the sync word, the soft-decision decoder and the CRC of ``dv/common/wr_air``. A burst without a hit counts as lost. Pass at 0.9 of the bursts decoded with a good CRC, and the losses are reported by stage, with the wrong hard decisions of each frame and the longest run of them.
     - full

The three search-lane tests at 1,000 symbols/s are in CI.
``make test-search-aided`` runs all seven search-lane tests, ``make test-lane-aided`` runs ``search_aided_hits`` and then the four lane tests, and ``make FULL=1`` or ``AIDED=1`` declares them all.
``lane_aided_decode`` reads the hits of the last ``search_aided_hits`` run in ``build/run`` and fails when there are none.
The lane tests run the RTL of the search lane and of the tracking lane in two steps, so the sync word, the decoder and the CRC come from the testbench's models, not from ``wr_fsync`` and ``wr_vit``.
The results are in the table below, with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Detection at 1.5 dB, 62.5 symbols/s (``make run-search_aided_detect``)
     - 0.9
     - 256 of 256, 112 of them by the aided test alone, 0.172 bin RMS
   * - Detection at 1.5 dB, 1,000 symbols/s (``make run-search_aided_detect_rate5``)
     - 0.9
     - 256 of 256, 109 by the aided test alone, 0.176 bin RMS
   * - False detections at 1,000 symbols/s (``make run-search_aided_false_rate5``)
     - 1e-4 aided, 1e-3 in all
     - 0 in 20,019 windows
   * - Both tests at 62.5 and 1,000 symbols/s (``make run-search_aided_both``, ``make run-search_aided_both_rate5``)
     - 1e-3
     - 0 in 2,000 or more windows at each rate
   * - False detections at 62.5 symbols/s (``make run-search_aided_false``)
     - 1e-4 aided, 1e-3 in all
     - 1 in 20,009 windows (5.0e-5), from the aided test alone
   * - Decode of aided bursts at 2.0 dB, 62.5 symbols/s, TOLERANCE 4, blocks of 16 symbols (``make test-lane-aided``, ``lane_aided_decode``)
     - 0.9 of 192
     - 173 of 192 (0.901), 74 first hits from the aided test alone. Lost: 8 without the sync word, 9 with a bad CRC, 2 by loss of lock, none without a hit, without a boundary or in TRACK late
   * - The same with seeds 2 and 3 (``search_aided_hits_ARGS`` and ``lane_aided_decode_ARGS`` with ``+seed=N``), and seed 1 with blocks of 32 symbols (``+block=3``)
     - 0.9 of 192
     - 0.896 and 0.911 (15 and 10 with a bad CRC, 4 and 6 without the sync word), and 0.880 (7 in TRACK late)
   * - Decode of aided bursts at 2.0 dB on the tracker with its carrier loop narrowed in FRAME and its rotated samples rounded to nearest (``make test-lane-aided``, seed 1)
     - 0.9 of 192
     - 185 of 192 (0.964), all 7 lost without the sync word, no bad CRC, no loss of lock. A merge of the same tracker run outside the project with seeds 2 and 3 gave 185 and 186 of 192

Of the first hits at 62.5 symbols/s, 9 of 256 came from a window that starts before the window that half overlaps the preamble, against 3 of 1,024 for the full test alone at 3 dB (``search_detect``).
The rows above that give no tracker were measured on the tracker before its carrier loop was narrowed in FRAME.
The table gives R1 over those earlier phases, as the fraction in TRACK at least 4 symbols before the sync word with the sync word found, and in brackets the fraction in TRACK that early whether the sync word was found or not.

.. list-table:: R1 at the aided detection phases (target 0.95)
   :header-rows: 1

   * - Block length
     - 62.5, phases 8 to 16, 2 to 3 dB
     - 1,000, phases 8 to 16, 2 to 3 dB
     - 62.5, phases 8 to 16, 3 dB
     - 1,000, phases 8 to 16, 3 dB
     - 62.5, phases 16 to 64, 2 to 3 dB
     - 1,000, phases 16 to 64, 2 to 3 dB
   * - 8
     - 0.906 (1.000)
     - 0.938 (1.000)
     - 0.986 (1.000)
     - 0.993 (1.000)
     - 0.959 (1.000)
     - 0.946 (1.000)
   * - 16
     - 0.990 (1.000)
     - 0.990 (1.000)
     - 1.000 (1.000)
     - 1.000 (1.000)
     - 0.993 (1.000)
     - 0.980 (1.000)
   * - 24
     - 0.938 (1.000)
     - 0.990 (1.000)
     - 0.986 (0.993)
     - 0.993 (1.000)
     - 0.980 (1.000)
     - 0.986 (1.000)
   * - 32
     - 0.927 (0.958)
     - 0.969 (0.969)
     - 0.965 (0.972)
     - 0.979 (1.000)
     - 0.952 (0.973)
     - 0.946 (0.959)

The columns come from ``make run-lane_aided_r1``, ``make run-lane_aided_r1_3db`` and ``make run-lane_aided_r1_release`` with seed 1, 96, 144 and 147 bursts a cell.
At 3 dB the aided phases meet the release's target in every cell, as the release's own table does.
At 2 to 3 dB most of the losses are bursts that reached TRACK in time and then missed the sync word, at the aided and at the release's phases alike, and only blocks of 32 symbols reach TRACK late more often than at 3 dB.

The decode at 2 dB loses its bursts in the tracker and the sync search, not in the search or the timing search.
Of the 9 frames with a bad CRC in seed 1, 7 hold a run of 11 to 39 wrong decisions, the mark of a slip of the carrier loop, and the decoded frames have an uncoded symbol error rate of 5.5e-2 against 3.8e-2 for BPSK at 2 dB.

Open points in the specification
--------------------------------

The model takes these readings where the specification is silent.
Each is a place where the specification should say more.

* A's frames start at A's first sample after reset. The pairing model needs the frame boundaries to decide a slip, and the specification does not place them.
* The interface specification gives a combined threshold for 62.5 symbols/s only. The top-level cases run combined channels at 1,000 symbols/s with THRESHOLD 16.0, the value of that row.
* The floor bins of a combined record are not defined, so the model checks only that the floor is at most that of two weighted antennas.
* The specification now says that the frame in which B starts is not a slip, but the model still counts it as a possible slip, so a slip counted in that frame would not be caught (known issue ``pairing_first_frame``).
* The reference lane of the combiner cannot be read at the ports. The cases give the stimulus that makes it switch (antennas in antiphase and levels that cross by more than 3 dB) and check that such bursts decode within tolerance.

* The true Es/N0 is the signal against the white noise alone. Interferers are not counted.
* Bursts use rectangular symbols, because the air format names no pulse shape. With rectangular symbols a 1,000 symbols/s channel 40 dB stronger puts about as much power into its neighbour as the wanted burst has, so the adjacent-channel test uses carriers as the strong neighbours.
* The AXI memory is reset together with the block, so a write response outstanding at reset is dropped with it.
* The specification bounds a record's update of the node memory only by its ring's PRODUCER index, and a dropped record moves no index. The model places every update at most 20 ms before the response to the record's header, or before the drop.
* A change of COALESCE_COUNT or COALESCE_TIMEOUT is in force from the next cycle, so when the new count is at or below the number of records not yet signalled, or the new timeout has already passed since the first of them, the model raises the record bit in that cycle.
