wr_ctx
======

The channel control holds the state machine of every channel, issues the slot tokens that drive the shared engines, applies the results of those engines at fixed frame counts, adopts committed settings, writes every record header, and sends the node memory an update for every DECODED record.
All changes to a channel's control word go through one pipeline that takes one operation a cycle.
``CHANNELS`` sets the channel count (32 in the block, 2 in the proof).

Pipeline
--------

An operation passes three stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Select
     - A fixed-priority arbiter picks one operation and raises the ``ready`` of the input it takes.
   * - Write
     - The channel's control word is read from its flops, a waiting commit is taken, the operation is applied, and the word is written back at the end of the cycle. The burst RAM is read or written, never both, and the settings RAM is read for a token or written for an adoption.
   * - Result
     - Tokens and records are filled in from the RAM data and pushed into their queues.

An input taken in cycle t is applied in the write stage in cycle t + 1, before any operation selected later, so every operation sees the words as the previous one left them.
A token can leave its queue from cycle t + 3 and a record the record port from cycle t + 4.

The arbiter takes, in this order:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operation
     - Taken when
   * - Commit walk
     - A channel has a commit waiting, or, once no commit waits, an abort that was waiting for its aborted record to leave. The lowest such channel goes first, except the channel in the write stage. In the cycle after a walk step, any other operation that is waiting goes first.
   * - Token
     - A frame pass is running, the next channel that is not OFF has been found, the token queue has room for every token already in the pipeline, and, for a channel in FRAME, the record queue has room too.
   * - Detection
     - ``detections.valid``.
   * - Events
     - ``wr_vit``, then ``wr_fsync``, ``wr_trk`` and ``wr_tsrch``. An event that can end a burst waits while the record queue is full, and any event of a channel whose aborted record has not left yet waits until it has.

The token and record queues hold two entries each.
The first stage counts the tokens and records in the write and result stages, so neither queue ever has to refuse a push and the write stage never stalls.

Modules
-------

``wr_ctx`` holds the first stage, the queues, the record port and the update port, and places the other two stages in ``wr_ctx_core``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``wr_ctx_core``
     - The control words, commit mailboxes and settings flags, the burst and settings RAMs, and the channel views for the first stage.
   * - ``wr_ctx_write``
     - The write stage, combinational. It takes the channel's word, mailbox and aborted-record flag and returns the new word, the adoption, the aborted record, the token and record to make, and the RAM accesses.
   * - ``wr_ctx_result``
     - The result stage. It registers the token and record and fills them in from the RAM data.
   * - ``wr_ctx_status``
     - The status port and its two-cycle answer.
   * - ``wr_ctx_record``
     - The record queue, the aborted-record slots and the record port's output register.
   * - ``wr_ctx_update``
     - The update register of the node memory and the hold of a DECODED record behind it.

Control word
------------

Each channel has one control word in flops.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Field
     - Bits
     - Use
   * - ``state``
     - 3
     - OFF, SEARCH, TIMING, TRACK, FRAME or DRAIN.
   * - ``epoch``
     - 16
     - Epoch of the active settings.
   * - ``changed``
     - 1
     - State or epoch changed since the last token, sent as ``first``.
   * - ``pending``, ``pending_epoch``, ``pending_abort``
     - 18
     - Commit taken and not yet adopted.
   * - ``adopt_wait``
     - 1
     - A plain commit to a searching channel counts its 512 tokens in ``count``.
   * - ``sequence_number``
     - 16
     - Next record number of the channel.
   * - ``burst_open``
     - 1
     - A detected burst has no record yet.
   * - ``hit_held``, ``header_held``, ``header_applied``
     - 3
     - A hit or a header waits for its frame, or the header has been applied.
   * - ``due_frame``
     - 16
     - Application frame of the held hit (SEARCH) or header (FRAME).
   * - ``length``
     - 8
     - Payload length of the header.
   * - ``drain_hold``, ``decoded``, ``drain_late``
     - 3
     - DRAIN after a header above the limit, decode done received, late decode flagged.
   * - ``count``
     - 23
     - Tokens left until an adoption (SEARCH) or the end of DRAIN, and in TIMING and TRACK the aided quiet time that a failed burst would leave.
   * - ``quiet``
     - 23
     - Tokens left during which failed detections write no record.
   * - ``aid_quiet``
     - 23
     - Tokens left of the aided quiet time. The quiet time runs while it is not 0.
   * - ``rate``, ``length_limit``, ``antenna``, ``aid_enable``
     - 14
     - Copies of the active settings that the write stage and the records need.

A commit is first held in a mailbox per channel (valid, epoch, abort).
The commit handshake below ensures that a COMMIT never finds a full mailbox.
The status port reports a channel as pending while its mailbox or its ``pending`` flag is set.

Ordering
--------

A COMMIT pulsed in cycle t is ordered before every input taken in cycle t or later and after every input taken before cycle t.
The write stage takes the channel's mailbox before it applies the operation, so a commit never needs its own walk operation to be ordered correctly.
The walk only makes sure that a channel with no other traffic still adopts at once.

With the abort bit, the adoption happens before the operation in the same write stage.
A burst's result taken in the cycle of the abort is therefore stale, and the burst gets the ABORTED record only.
An abort finds the channel's aborted-record slot full only if the previous aborted record of that channel has not been taken by the record port yet, and then stays pending until the port takes it.
No COMMIT is taken while it waits, so the abort keeps its own epoch and writes its own record.

Frame passes
------------

Each ``frames.done`` starts a pass over the channels in ascending order.
The scan finds the next channel that is not OFF in one cycle and selects its token operation, so OFF channels cost nothing.
A pass ends when no channel is left.
A pass that is still running at the next ``frames.done`` is counted as an overrun and flagged by the checker.

A channel's next token frame is the pass frame if the scan has not passed the channel yet, and the next frame otherwise.
The fixed counts below are kept in the channel's own tokens, so they are equal to frame counts for every channel that is on.

Transitions
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 40 46

   * - From
     - Operation
     - Result
   * - SEARCH
     - Token of frame ``window_frame`` + 512 with a hit held
     - TIMING. The burst is open.
   * - TIMING
     - ``EV_TIMING_DONE``
     - TRACK, with the boundary offset.
   * - TIMING
     - ``EV_NO_TIMING``
     - SEARCH, NO_TIMING record.
   * - TRACK
     - ``EV_SYNC``
     - FRAME, with the sync stamp and polarity.
   * - TRACK
     - ``EV_NO_SYNC``
     - SEARCH, NO_SYNC record.
   * - TRACK, FRAME
     - ``EV_LOSS_OF_LOCK``, ``EV_BUSY``
     - SEARCH, LOST_LOCK or BUSY record.
   * - FRAME
     - Token of the header job's frame + 32 with a header held
     - Length 8 to 128 and within the limit: ``coded_length`` from then on. Above the limit: DRAIN held to the burst's end, HEADER record. Outside 8 to 128: SEARCH, HEADER record.
   * - FRAME
     - ``EV_FRAME_COMPLETE``
     - DRAIN, with the tracked frequency and Es/N0.
   * - DRAIN
     - ``EV_DECODE_DONE`` of the channel's epoch
     - DECODED or CRC_ERROR record, with the payload buffer if ``aux[1]`` is set.
   * - DRAIN
     - Token of frame ``frame complete`` + 256, decode done received
     - SEARCH.

An event is applied only when its epoch is the channel's epoch and the channel is in the state the table names.
Every other event is dropped, except an ``EV_DECODE_DONE`` that filled a payload buffer, which becomes a discard for that buffer.
A detection without a hit, or one that arrives while a hit is already held, changes nothing.

A hit holds its peak, floor, exponent and coarse frequency in the burst RAM and clears the rest of the burst information there, so a record shows zeros for what its burst never reached.
The token carries ``nco_word`` from TIMING on, ``timing_offset`` from TRACK on, and ``coded_length`` in FRAME and DRAIN once the header has been applied.

Fixed counts
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Applied at the token of frame
   * - Hit
     - ``window_frame`` + 512
   * - Header
     - job frame + 32
   * - End of DRAIN
     - ``frame`` of ``EV_FRAME_COMPLETE`` + 256, or the next token after the decode if that came later
   * - End of a DRAIN hold
     - job frame + (16 L - 20) x 2^(11 - r), where the last coded symbol passes
   * - Adoption of a plain commit to SEARCH
     - the 512th token after the commit

A hit or a header that arrives after its token is late: it is applied at the next token, counted, and flagged by the checker.
A DRAIN whose decode has not come by its end is late in the same way and waits for the decode.
The results of ``wr_fft`` land within 5.6 ms and the decode queue within the 256 frames of DRAIN, so a late result means a fault in another unit.

After an early end, failed detections write no record for the longest burst, 2,156 coded symbols:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Early end
     - Quiet tokens
   * - LOST_LOCK, or a HEADER record with a length outside 8 to 128
     - 2,156 x 2^(11 - r)
   * - Abort in TIMING, TRACK or FRAME
     - 2,156 x 2^(11 - r) at the old rate
   * - Abort in a DRAIN hold
     - the rest of the hold

That is 137,984 tokens at 1,000 symbols/s and 4,415,488 at 31.25 symbols/s.
Only NO_TIMING and NO_SYNC records are suppressed, and their bursts still end normally.
An adoption with the channel off clears the quiet count.

Aided quiet time
----------------

A NO_TIMING or NO_SYNC record of a channel whose ``aid_enable`` copy is set starts the aided quiet time.
It lasts Q = (236 + 16 x min(LENGTH_LIMIT, 128)) x 2^(11 - r) frames from the ``window_frame`` of the detection that opened the burst, and rate codes 6 and 7 count as rate 5, as for the quiet time above.
Q lies between 15,104 frames (rate 5, LENGTH_LIMIT 0) and 4,677,632 frames (rate 0, LENGTH_LIMIT 128 or more), which is far beyond the 16-bit frame number, so the quiet time is kept as a count of the channel's own tokens.

The count starts with the burst.
The token that applies the hit, of frame F, sets ``count`` to Q - 1 - ((F - ``window_frame``) mod 2^16), or to 0 if that is negative.
That is the number of frames after F that still lie in the quiet time, and it includes the delay of a late hit.
Every token in TIMING and TRACK then takes one off ``count`` while it is not 0.
``count`` is free in those states, because a commit taken during a burst waits for the burst's end.
When the NO_TIMING or NO_SYNC record is written, ``count`` is copied to ``aid_quiet``, which replaces the rest of any earlier quiet time, since that one ends sooner.
Every token takes one off ``aid_quiet`` while it is not 0.

A token is sent with ``aid_active`` set when ``aid_enable`` is set and ``aid_quiet`` was 0 before the token's own decrement.
So a token of frame f after the record finds the quiet time running exactly when f - ``window_frame``, counted in the channel's own frames, is less than Q, and the token of frame ``window_frame`` + Q is the first with ``aid_active`` set again.

Every adoption copies AID_ENABLE to ``aid_enable`` and clears ``aid_quiet``.
An adoption in the write stage of a token, before or after the operation, therefore gives that token ``aid_active`` equal to the new AID_ENABLE.
A plain commit that is adopted at the end of a failed burst stops the quiet time in the cycle that starts it.

These cases start no aided quiet time:

* a NO_TIMING or NO_SYNC that the quiet time after an early end suppresses, because it writes no record,
* a NO_TIMING or NO_SYNC record of a channel with ``aid_enable`` clear,
* every other record, and an abort.

A channel whose AID_ENABLE is clear never has ``aid_quiet`` set, so all of its tokens carry ``aid_active`` clear.

Commit and abort
----------------

A waiting commit is taken by the first operation on its channel, or by the walk.
Taking it sets ``pending`` with the commit's epoch and ORs in its abort bit.
A plain commit to a searching channel starts the 512-token count unless one is already running.

Adoption writes the shadow settings into the settings RAM in one cycle, sets the epoch to the pending epoch, clears the pending flag and every burst field, and moves the channel to SEARCH, or to OFF if the settings disable it.
ANTENNA and COMBINE_SPAN are fields of ``chan_cfg_t`` like the others, so they reach the active bank, the status and every token's ``cfg`` in that same step.
So do AID_ENABLE, AID_RANGE, AID_THRESHOLD and AID_FREQ, which the status answer returns as ACTIVE_AID and ACTIVE_AID_FREQ.
It happens:

* at once with the abort bit, unless the channel's aborted record is still waiting for the port,
* at once in OFF,
* in SEARCH at the 512th token after the commit, unless a held hit moves the channel to TIMING first,
* when a burst ends with a record, a suppressed record or the end of DRAIN.

An abort writes an ABORTED record with the old epoch and sequence number, with In progress set if the burst was open.
``unlock_valid`` follows an adoption by one cycle, unless a COMMIT naming the channel arrived in the cycle of the adoption.

Commit handshake
----------------

``commit_ready`` is high while every mailbox is empty and no abort waits for its aborted-record slot.
``wr_regs`` completes a COMMIT write only in a cycle with ``commit_ready`` high and ``commit_valid`` low, and pulses ``commit_valid`` in the next cycle.
A COMMIT therefore always finds the mailboxes of its mask empty, so an OFF channel adopts every COMMIT that names it and every abort writes its own ABORTED record with the epoch it ended.
A COMMIT that reaches a channel pending on a plain commit, searching or inside a burst, joins that commit in the control word: the pending epoch becomes the newer one, and an abort bit is applied at once.
``commit_ready`` is an OR of mailbox and control-word flops, so it adds no memory read to the APB path.

The timing is counted from the cycle t in which the COMMIT write completes (PREADY high), for a channel with r channels of the same mask below it:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - t + 1
     - ``commit_valid``.
   * - t + 2
     - The mailboxes are full and ``commit_ready`` is low. The walk takes its first step, because it took none in t + 1.
   * - t + 3 + 2 r
     - The latest write stage that takes the channel's commit. A walk step comes at least every other cycle, and with no other operation waiting every cycle, which gives t + 3 + r.

A commit to an OFF channel, and an abort whose aborted-record slot is free, are adopted in the write stage that takes them, and a status read in that cycle or later shows the new epoch.
Record traffic does not delay this, because a walk step needs no room in the record queue and the aborted record goes to its own slot.
The bounds are:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Channel of the COMMIT mask
     - Adopted at the latest in cycle
   * - OFF, or committed with abort
     - t + 3 + 2 r, so t + 2 x CHANNELS + 1 (t + 65) for any channel
   * - OFF, or committed with abort, with no other operation waiting
     - t + 3 + r
   * - Committed with abort while its previous ABORTED record is still in its slot
     - e + 2 + 2 r, where e is the first cycle in which the slot is free and no mailbox is full

The last case arises only when a channel is aborted again before its previous ABORTED record has left.
Because the walk serves every mailbox before such an abort, e is at most the later of h + 1 and t + 2 M + 2, where h is the cycle in which the record port takes that record and M is the number of channels in the mask.
h depends on the records ahead of it at the record port and on the port's ``ready``.

A COMMIT write sees wait states while the walk of the previous COMMIT runs and while an abort waits for its slot.
If the previous COMMIT named M channels and none of its aborts had to wait, a COMMIT whose access phase directly follows it sees at most 2 M wait states (64 for 32 channels), and M + 1 with no other operation waiting.
If one of its aborts waits, every COMMIT is held until that channel has adopted, e + 2 + 2 r at the latest.
A COMMIT that comes later sees fewer wait states, and none once the walk has ended.
The record port frees a slot without any commit, so the wait always ends.
The assertions ``a_commit_in_time`` and ``a_abort_in_time`` check these bounds in every test of ``make test``.

Records
-------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Source
   * - Epoch, sequence number
     - The channel's epoch and count when the record is written.
   * - Node, length
     - The frame decode for DECODED and CRC_ERROR, the header job for HEADER, and for LOST_LOCK and BUSY the header job once it has been applied; otherwise 0.
   * - Sync stamp, inverted
     - ``EV_SYNC``, or 0.
   * - Frequency, Es/N0
     - ``EV_FRAME_COMPLETE`` for DECODED and CRC_ERROR. Otherwise the coarse frequency of the hit and an Es/N0 of 0.
   * - Peak, floor, exponent
     - The hit.
   * - Has payload, buffer
     - ``aux[1]`` and ``aux[2]`` of ``EV_DECODE_DONE``.
   * - ANTENNA
     - The control word's copy of the active setting, taken with the epoch, so it is the setting of the record's epoch. Code 3 is written as it stands.
   * - B share
     - ``aux[23:16]`` of ``EV_FRAME_COMPLETE`` for DECODED and CRC_ERROR, otherwise 0.
   * - Aided
     - ``aided`` of the detection whose hit opened the burst, kept in the burst RAM with the hit.

An ABORTED record carries only channel, epoch, ANTENNA of that epoch, sequence number and In progress, so its Aided bit is clear.
A discard carries the channel, the event's epoch and the buffer, with ``valid`` clear.

Records of the pipeline go through the record queue.
Aborted records wait in a slot per channel, so an abort never waits for the port.
The output register takes the queue first and then the lowest waiting aborted record, which keeps each channel's records in order because no event of a channel is taken while its aborted record waits.

Node memory updates
-------------------

``wr_ctx_update`` watches the record port.
In the cycle of a record's handshake, a record with ``valid`` set, status DECODED and ``discard`` clear loads the update register with the record's node, frequency and bits 53:30 of its sync stamp.
The register offers the update on ``updates`` from the next cycle and holds it until ``ready``, and it is empty again in the cycle after ``ready``.
While it holds an update, a DECODED record at the record port's output is held with ``valid`` low, and the records behind it wait.
Updates therefore leave in record order, and at most one DECODED record has passed the port without its update taken.
With ``ready`` high, a DECODED record that directly follows another is held for one cycle, and since ``wr_node`` takes an update within 2 cycles, no record is held for more than 3.

The update does not depend on AID_ENABLE or on the ring's state.
``wr_node`` drops updates while NODE_CTRL.UPDATE is clear.

Status
------

A status read is answered two cycles after ``status_req`` is first seen, with the channel's state, epoch and pending flag as they stand after the write stage of the request cycle.
The settings come from port A of the settings RAM, or from the shadow block if the write stage adopts that channel in the same cycle.
Until its first adoption after reset a channel reports the reset values of its shadow words.
These are ``SETTINGS_RESET`` in ``wr_pkg``, the same constant from which ``wr_regs`` packs its reset words, and ``wr_ctx_pkg`` names it ``ACTIVE_RESET``.
A flop per channel, cleared by reset and set by the adoption's write, selects them in place of the RAM, because the settings RAM is not reset and a reset sweep would delay the first status read.
The same flop guards internal use: a channel leaves OFF only by adoption, so no token reads settings that were never written, and the control word resets its ``rate`` and ``length_limit`` copies to the same values.
The cycle of the answer starts no new read.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Array
     - Depth x width
     - Port type
   * - Burst information
     - 32 x 247
     - Single-port. One access per operation, in the write stage.
   * - Active settings
     - 32 x 151
     - Dual-port. Port A reads for the status port, port B reads tokens and writes adoptions. Above the wrapper's limit of 4,096 bits, so the technology build places a macro.

The control words (169 bits), mailboxes (18 bits) and aborted-record slots (36 bits) are flops, 7,136 for 32 channels, and the update register adds 65.

The burst information also keeps ``aided``, ``lane_weighted`` and ``lane_shift`` of the hit, which every token from TIMING on carries, and the B share of ``EV_FRAME_COMPLETE``.
A hit clears the B share with the rest of the burst's fields, so no record takes it from an earlier burst.
Tokens in SEARCH carry zero in both lane fields, as they do in ``nco_word``.

Checks and proof
----------------

``wr_ctx_checker`` and ``wr_ctx_core_checker`` are bound by ``wr_ctx_bind.sv``, the first to ``wr_ctx`` and the second to ``wr_ctx_core``, whose nets carry the write stage's decisions.
They check the token and record handshakes, no port activity in reset, one input a cycle applied in the next, the status answer within four cycles, no pass overrun, token order, no token for an OFF channel, record order behind an aborted record, and no late result (the late-results test allows it with ``+ctx_late_ok``).
They also carry the commit-atomicity properties of the proof as concurrent assertions, and check that the settings RAM is read only for a channel whose settings were written and that a channel without them is OFF with the reset copies of ``rate``, ``length_limit`` and ``antenna``.
For the commit handshake the core checker checks:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``a_commit_handshake``
     - ``commit_valid`` is high only in the cycle after one with ``commit_ready`` high and ``commit_valid`` low.
   * - ``a_commit_apart``
     - No commit is taken into a channel whose abort waits for its slot.
   * - ``a_commit_adopted``
     - A commit to an OFF channel, and an abort whose slot is free, are adopted in the write stage that takes them.
   * - ``a_commit_in_time``
     - A mailbox is taken at the latest 2 + 2 r cycles after its ``commit_valid`` pulse, which is t + 3 + 2 r.
   * - ``a_abort_in_time``
     - An abort of channel k that waited for its slot is adopted at the latest 2 + 2 k cycles after the first cycle in which its slot is free and no mailbox is full.

Cover points ``g_antenna[0]`` to ``g_antenna[3]`` (``c_antenna_adopted``) record an adoption of each ANTENNA code.

For the aided search the checkers also check:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Statement
   * - ``a_update_decoded``
     - An update is offered only while a DECODED record with ``discard`` clear has passed the record port, in that cycle or earlier, without its update taken.
   * - ``a_update_order``
     - Each update taken carries the node, frequency and stamp bits 53:30 of the oldest such record.
   * - ``a_update_single``
     - At most one such record is waiting for its update, and ``updates`` keeps its handshake (valid held, data stable).
   * - ``a_aid_quiet_enabled``
     - ``aid_quiet`` is 0 in every channel whose ``aid_enable`` copy is clear, and a channel without written settings has the reset copy of AID_ENABLE.
   * - ``a_aided_clear``
     - ABORTED records and discards have the Aided bit clear.

Cover points record the aided quiet time starting (``c_aid_quiet_start``), ending by count (``c_aid_quiet_counted``) and ending by adoption (``c_aid_quiet_adopted``), and a record with the Aided bit set (``c_aided_record``).
Every property reads registers only: the checkers capture each cycle's signals at its closing edge and check them one cycle later, so that a simulator never sees a combinational net after the edge.

The proof in ``formal/ctx`` builds ``wr_ctx`` with two channels and free inputs, ``updates.ready`` included, starting in reset.
Its harness pulses ``commit_valid`` only as ``wr_regs`` does, after a cycle with ``commit_ready`` high and no pulse.
``make formal`` runs it.

.. list-table::
   :header-rows: 1
   :widths: 14 60 26

   * - Task
     - Method
     - Run time
   * - ``prove``
     - k-induction of depth 6 (smtbmc with Yices), unbounded
     - about 25 s (make formal)
   * - ``cover``
     - a burst's record, an abort inside a burst, an adoption that clears a pending flag and an adoption of combined settings with a non-zero COMBINE_SPAN, within 30 cycles of reset
     - about 5 s

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Property
     - Statement
   * - Served word
     - A channel's control word changes only in a cycle whose write stage serves that channel.
   * - Waiting commit
     - A mailbox changes only for a COMMIT that names the channel or for the write stage taking it.
   * - Commit walk
     - A mailbox of channel k is taken at the latest 2 + 2 k cycles after its ``commit_valid`` pulse, full mailboxes were filled by the same pulse, and no mailbox is full, or taken, beside a waiting abort of its channel.
   * - Pending cleared by adoption
     - A pending flag clears only in an adoption whose new epoch is the epoch the flag held.
   * - Epoch by adoption
     - The epoch changes only by adoption.
   * - Open burst
     - An open burst keeps the epoch it started under, and a burst is open in TIMING, TRACK, FRAME and DRAIN before its decode.
   * - Record epoch
     - A burst's record carries the epoch its burst started under, a payload is committed only for a decode of that epoch, and an ABORTED record carries the epoch it ended.
   * - Memory writes
     - The burst and settings RAMs are written only for the channel in the write stage.
   * - Active settings
     - The proof keeps the settings that each channel adopted last, all fields taken from the shadow block in one step. The settings RAM of a channel that has adopted, every status answer and every token's ``cfg`` equal them in every field, ANTENNA, COMBINE_SPAN and the AID words included. The control word's copies of RATE, LENGTH_LIMIT and ANTENNA equal them, every record and ABORTED record carries their ANTENNA, and a channel that has not adopted is OFF with the reset settings.

Tests
-----

The testbench ``dv/ctx`` drives ``wr_ctx`` through ``tb_ctx``, which flattens the interfaces and reports the write-stage operation.
A C++ model of the channel state machines, written from this page and the unit interfaces, predicts every token, record, unlock and status answer.
The model applies the inputs in the order the ports took them, and takes the order of token and walk operations from the write stage, checking that the tokens of a pass come in ascending order and that every channel that stayed on got one.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Test
     - Content
     - Cycles
   * - ``ctx_random``
     - 32 channels at full rate (``frames.done`` every 1,250 cycles), lane units emulated from the tokens, random commits, aborts, double commits, shadow writes, status reads, record-port stalls and stale events, a reset in mid-traffic and every input in the first cycle after it. Settings take every ANTENNA code and COMBINE_SPAN, hits carry random lane fields and frame results a random B share, each drawn from a stream of their own so the traffic is that of the single-antenna test.
     - 6,250,044
   * - ``ctx_fixed_counts``
     - Scheduler order, OFF channels skipped and first flags, a whole burst with the hit, header and DRAIN at their frames, every burst ending with its record and sequence number, stale events, detections and decodes.
     - 309,837
   * - ``ctx_collisions``
     - COMMIT then COMMIT with abort (and the reverse) at gaps of 0 to 4 cycles in SEARCH, TIMING and OFF, two aborts while the record port is stalled, an abort waiting for its record and then a plain commit (which the handshake holds until the abort has adopted, so a searching channel takes it at its 512th token), an abort during a decode, a burst result and an old-epoch hit in the cycle of an abort, reset with records held and inputs in the first cycle after it. The active words of all 32 channels after reset and after a reset in traffic, compared with the shadow words' reset values, the first status answer within three cycles of reset, and a first adoption after it.
     - 1,232,118
   * - ``ctx_spacing_aborts``
     - Every channel OFF, two aborts of channels 0 to 15 as close as the handshake allows. Two ABORTED records on each channel with epochs 0 and 1 in order, and the status epoch 2.
     - 6,743
   * - ``ctx_spacing_commit_abort``
     - Every channel OFF, a plain commit and then an abort of channels 16 to 31 as close as the handshake allows. One ABORTED record on each channel with epoch 1, and the status epoch 2.
     - 6,743
   * - ``ctx_spacing_random``
     - 300 rounds of up to four COMMITs, plain or with abort, over OFF, searching and bursting channels, each offered as soon as the handshake allows, some with the record port held. Every ABORTED record's epoch, In progress and sequence number, the adoption of every OFF channel at each COMMIT that names it, status reads of OFF and aborted channels at the bound t + 3 + 2 r, and the low time of ``commit_ready``.
     - 2,418,443
   * - ``ctx_commit_hit``
     - A plain commit to a searching channel: adoption at the 512th token, a hit from an earlier window that keeps its burst and epoch, a hit from a later window that is dropped.
     - 129,813
   * - ``ctx_early_end``
     - The DRAIN hold after a header above the limit, the quiet time after a lost lock, none after a busy sync word, and one after an abort inside a burst.
     - 2,640,121
   * - ``ctx_late``
     - A late hit, header and decode, with the late-result assertion allowed.
     - 16,481
   * - ``ctx_antenna``
     - ANTENNA and COMBINE_SPAN through a commit into tokens and status, the hit's lane fields in the TIMING, TRACK, FRAME and DRAIN tokens and not in SEARCH, a plain commit inside a burst whose decoded record keeps the old ANTENNA and gets its B share, an abort to code 3 whose ABORTED record carries the old code, and a LOST_LOCK record under code 3 with no B share.
     - 91,077

The model predicts ``aid_active`` with the quiet time, the Aided bit and one update for every DECODED record, and the testbench stalls the update port at random. ``ctx_aided`` ends a quiet time by its count and by an adoption, and aborts an aided decode.
Those are checked by the assertions above in every test and by the top-level cases.

The whole set takes about 2 minutes with the simulator, one test after another with two build jobs, builds included.
Apart from the scheduler case, the directed cases run with 48-cycle frames (8 cycles for the quiet time), with only the channels under test switched on.
