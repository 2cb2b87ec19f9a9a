# Wallowa-RX

Wallowa-RX is a 32-channel burst receiver for BPSK at 31.25 to 1,000 symbols/s, written in SystemVerilog for one 80 MHz clock on IHP SG13G2.
It channelizes a 1.024 MS/s IQ stream, finds bursts by an FFT search, recovers symbol timing and carrier, decodes a K = 7 rate-1/2 frame and writes time-stamped records to memory over AXI4.
The host retunes channels through an APB shadow bank with commit and abort, and a retune never touches another channel's packet.
This is release 1.1, which adds two-antenna maximal-ratio combining to release 1.0.
The per-node frequency memory and the aided search of the next release are in the RTL and tested at the unit, lane and top level, and their release work is still open (below).

```
AXIS A -> wr_ingress ---+
                        +-> wr_chan --> wr_ddc -+- search tap --> wr_acqbuf -> wr_fft ----------+
AXIS B -> wr_ingress_b -+   pairing,    NCO and |                                                |
          DC, power,        32-channel  halfband+- tracking tap -> wr_tsrch -> wr_trk -> wr_fsync|
          AGC, stamp        polyphase   (two lanes from wr_ddc on)                  |        |
                                                                                    |        |
APB <--> wr_regs (registers, timebase, PPS) <--> wr_ctx (states, scheduler) <-------+--------+
                                                    |                 ^
AXI4 <----------------------------------------- wr_dma (rings) <---- wr_vit (Viterbi, CRC)
```

## Features of release 1.0

- 32 channels on an odd-stacked 32 kHz grid, so the radio's DC sits between channels.
- Six symbol rates per channel, 31.25 to 1,000 symbols/s, with carrier offsets to +/-1.5 kHz and symbol clocks to +/-20 ppm, each channel at its own rate.
- FFT search over windows of 128 to 2,048 samples, earliest deadline first, with block floating point, magnitude-ratio interpolation and a detection threshold given for each rate.
- Timing search by sliding energy sums, a second-order Costas loop, early-late timing, lock and Es/N0 estimates.
- Sync-word correlation in both polarities with a programmable tolerance, and a shared soft-decision Viterbi decoder with CRC-32.
- Records with a per-channel sequence number, the epoch of the settings, a sync stamp to 1/16 symbol, frequency, Es/N0, peak and floor, in four rings with interrupt coalescing.
- Shadow configuration with commit and abort per channel, adopted at each channel's next idle point.
- Global settings (gain target, timebase step, coalescing, ring addresses) that change while channels hold lock.
- An AGC with a fast attack of up to 8 dB a power block and a dead band judged on 16-block windows, whose every gain step travels with the samples to the trackers, so a burst keeps its lock and its Es/N0 estimate while the gain moves.

## Two-antenna combining (release 1.1)

- A second IQ stream for antenna B with its own DC remover, power meter, AGC and overflow flag, enabled by B_ENABLE and clock-gated while it is clear, when the block behaves as with antenna A alone.
- Pairing of B's samples with A's by count in a 64-sample skew buffer, with a bounded wait and zero fill at each frame end, slips counted, a declared loss of B with its interrupt, and a fresh pairing when B returns, so a late, stalled or runaway B never moves the pairing.
- A per-channel ANTENNA setting (A, B or combined) in the shadow bank, adopted under the epoch rules, and records that carry the setting and B's share of the combined signal.
- A second datapath lane in lockstep from the DDC on, used only by combined channels: a combined FFT search on the sum of each antenna's power over its own noise floor, a timing search that weights each antenna by its floor, and a maximal-ratio combiner in the tracker with a reference antenna that keeps the phase continuous through antiphase.

## Frequency memory and aided search (next release, in progress)

- A node memory of 256 entries (`wr_node`) that learns each node's carrier and the time of its sync stamp from every DECODED record, a dropped one included, with UPDATE and CLEAR in NODE_CTRL, aging by MAX_AGE with entries stamped in the future taken as stale, and a host window whose reads capture the whole entry and whose writes take effect in one cycle.
- NODE_LOAD, which copies a node's entry into a channel's shadow AID and AID_FREQ words, to be adopted by the channel's next commit like every other setting, so a channel's search depends only on its own settings.
- An aided test in the same pass over the bins as the full search: the peak over the bins around AID_FREQ against AID_THRESHOLD (14.0), on the full search's floor, with the Aided flag in the record when it alone finds the burst, and a quiet time after a NO_TIMING or NO_SYNC record of an aided channel.
- Six release cases run with aiding on every channel and AID_FREQ at each burst's carrier, and all passed (`make test-top-aided`).
- Not done yet for the release: aiding on the other release cases of CI and the full set, isolation and capacity at full size with aiding on, the slotted case of eight nodes, and the proofs. Every unit that the frequency memory changed or added has been laid out and proved equal to its RTL (Measured results).

The ports, registers, record format, commit rules and the detection threshold for each symbol rate are in `doc/interface.rst`, and `sw/wr_regs.h` is the register header.
`doc/architecture.rst` describes the design, `doc/units.rst` the interfaces between units, and `doc/design/` each unit.

## Running the tests

```
make ci
```

`make ci` runs lint (Verilator `-Wall` and slang), the elaboration checks, the proofs, the 58 mutants, the coverage run and every test of the CI set, and ends with the line `N passed, N failed`.
It runs the tests of mutant M28 but leaves that mutant's equivalence proof, which takes 300 to 1,100 s of one core, to `make mutants-equiv MUTANT_PROOFS=M28`.
`.ci/run` installs what the checks need and calls `make ci`.
Other targets are `make test` (`TEST_FILTER="top_%"` runs some tests), `make run-NAME`, `make coverage`, `make mutants`, `make mutants-equiv`, `make formal`, `make test-top-regress`, `make test-top-full`, `make test-top-aided`, `make test-lane-combined`, `make test-lane-gain-blocks`, `make test-lane-aided`, `make test-search-aided`, `make synth`, `make pnr` and `make equiv`.
The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Uncoded BER at Es/N0 = 7.8 dB, 62.5 symbols/s, 50,416 symbols | at most 1e-3 | 2.8e-4 | `make run-lane_ber` |
| Uncoded BER at Es/N0 = 7.8 dB, 1,000 symbols/s, 50,248 symbols | at most 1e-3 | 2.4e-4 (theory 2.6e-4) | `make run-lane_ber` |
| Detection probability at Es/N0 = 3 dB, 62.5 symbols/s, 256 bursts | at least 0.9 | 1.000 (129 of 129 with the preamble starting mid-window) | `make run-search_detect` |
| False detections over 2,001 noise-only windows of 2,048 points | at most 1e-3 per window | 0 | `make run-search_false` |
| Detection probability at Es/N0 = 3 dB, 31.25 symbols/s, threshold 18.0, 128 bursts | at least 0.9 | 0.984 | `make run-search_detect_rate0` |
| False detections at 31.25 symbols/s, threshold 18.0, over 2,001 noise-only windows | at most 1e-3 per window | 0 | `make run-search_false_rate0` |
| Detection probability at Es/N0 = 3 dB, 125, 250, 500 and 1,000 symbols/s, threshold 24.0, 512 bursts each | at least 0.9 | 0.998, 0.994, 0.996 and 0.994 | `make test-search-rates` |
| False detections at 125, 250, 500 and 1,000 symbols/s, threshold 24.0, over 2,000 noise-only windows each | at most 1e-3 per window | 0 at every rate | `make test-search-rates` |
| Frequency error of the first hit at 3 dB, offsets across the bin | at most 0.25 bin RMS | 0.165 bin | `make run-search_detect` |
| Frequency error at +/-1.5 kHz, 3 dB, 65 bursts | at most 0.25 bin RMS | 0.181 bin | `make run-search_detect` |
| Frequency error of the first hit at 20, 25 and 30 dB, 288 bursts | at most 0.25 bin RMS | 0.124 bin | `make run-search_strong` |
| Es/N0 error from 3 to 20 dB, bursts shaped by the DDC filters, 32 a point | within 1.5 dB | mean plus 3 deviations at most 1.34 dB | `make run-lane_estimates_ddc` |
| Es/N0 error with AGC steps of +6, -6 and -20 dB and back in mid-frame, 62.5 and 1,000 symbols/s, 8 bursts a cell | within 1.5 dB, no loss of lock | worst 1.03 dB, every burst decoded | `make run-lane_gain_steps` |
| Es/N0 error with the AGC's attack putting 17 to 48 steps into one tracking sample, 62.5 and 31.25 symbols/s, 8 bursts a cell | within 1.5 dB, no loss of lock | worst +1.04 dB, every burst decoded with no loss of lock | `make FULL=1 run-lane_gain_attack` |
| Es/N0 and BER with one AGC step a power block at every stored POWER_LOG2 (10 to 15), 125, 62.5 and 31.25 symbols/s, seeds 1 and 2 | within 1.5 dB, no loss of lock, BER at most 1e-3 at 7.8 dB | missed with seed 1: every check met but the BER of the -20 dB dip cells at 125 and 31.25 symbols/s (1.1e-3 and 1.3e-3 from six bursts a cell, every wrong decision outside the dip; 2.4e-4 to 3.5e-4 with 48 bursts a cell on the tracker before its last two changes); seed 2 met at every value; worst Es/N0 error +1.22 dB (known issue) | `make test-lane-gain-blocks` |
| Es/N0 of strong bursts, 20 to 40 dB, 62.5 and 1,000 symbols/s, 16 a point | within 1.5 dB of the true value or of 24.08 dB, whichever is lower | 0 of 288 outside (seed 1; 0 of 1,440 with seeds 1 to 3 on the two-term moment weights, worst -0.88 dB) | `make run-lane_estimates_strong` |
| Es/N0 of 8-byte frames through the DDC filters, 10 to 16 dB, 128 bursts a point and rate | within 1.5 dB | missed: 2 of 1,024 read +1.66 and +1.61 dB, mean plus 3 deviations up to 1.49 dB (known issue) | `make run-lane_estimates_short` |
| FFT SQNR against NumPy at 2,048 points | at least 50 dB | 58.2 dB | `make run-fft_sqnr` |
| Worst search result after its window, 32 channels at 2,048 points | at most 8 ms | 5.55 ms | `make run-fft_sched` |
| Channelizer passband ripple and stopband | 0.5 dB, 60 dB | 0.0009 dB, 74.4 dB | `make run-chan_mask` |
| Bursts reaching the sync word in TRACK, every block length and detection phase, 3 dB | the design review's R1 case | 0.980 to 1.000 | `make run-lane_r1` |
| Decode of a 128-byte frame | at most 8,000 cycles | 5,572 cycles | `make run-vit_control` |
| Combined: uncoded BER at 4.8 dB on each antenna, random antenna phases, 62.5 and 1,000 symbols/s, at least 50,000 symbols each | at most 1e-3 | 3.2e-4 and 3.4e-4 | `make run-lane_combined_ber` |
| Combined: BER with B noise only (also at 13 dB more gain, and absent) and A at 8.3 dB | at most 1e-3 | at most 4.0e-4 in every cell | `make run-lane_combined_dead` |
| Combined: B's relative phase turning at up to 0.5 Hz and its level falling 10 dB during the burst, 6 dB each | no burst lost | 32 of 32 decoded | `make run-lane_combined_fading` |
| Combined: static phase differences of 170 to 190 degrees and a relative phase turning through 180 degrees | every burst decoded, no inverted stretch | 48 of 48 decoded, longest run of wrong decisions 1 | `make run-lane_combined_antiphase` |
| Combined: Es/N0 of combined bursts, 3 to 20 dB, against the sum of the antennas' Es/N0 | within 1.5 dB | 141 of 141 decoded bursts within, worst -1.05 dB | `make run-lane_combined_esn0` |
| Combined: Es/N0 of 256 bursts at 12 dB on each antenna against 256 on A alone at 15 dB, 62.5 and 1,000 symbols/s | mean error within 0.2 dB of A alone's, no larger fraction outside 1.5 dB | -0.15 dB against -0.02 dB, 0 outside for both, worst -1.21 dB | `make run-lane_combined_esn0_spread` |
| Combined at low Es/N0: 0 and 1.5 dB on each antenna against A alone at 3.5 and 5.0 dB, 32 bursts a rate | as many bursts decoded as A alone, no inverted stretch | missed with seed 1: 31 and 32 of 32 at 0 dB, 32 and 31 of 32 at 1.5 dB (62.5 and 1,000 symbols/s) against 32 of 32, each loss in the timing search; no inverted stretch with seeds 1 and 2 (known issue) | `make run-lane_combined_low` |
| Combined: detection probability at 1.5 dB on each antenna, 62.5 symbols/s, threshold 16.0, 256 bursts | at least 0.9 | 0.996 | `make run-search_combined_detect` |
| Combined: false detections over 2,003 noise-only windows, threshold 16.0 | at most 1e-3 per window | 0 | `make run-search_combined_false` |
| Combined: frequency error of the first hit at 1.5 dB on each antenna | at most 0.25 bin RMS | 0.164 bin (0.206 at +/-1.5 kHz) | `make run-search_combined_detect` |
| Combined: detection with B noise only at 13 dB more gain than A, A at 3 dB | at least 0.9 | 0.969, 0 false detections in 2,003 windows | `make run-search_combined_dead` |
| Combined: worst search result after its window, 32 combined channels at 2,048 points | at most 8 ms | 6.44 ms | `make run-fft_sched_combined` |
| Aided: detection at 1.5 dB, 62.5 symbols/s, AID_FREQ within 20 Hz, AID_RANGE 16, AID_THRESHOLD 14.0, 256 bursts | at least 0.9, at most 0.25 bin RMS | 1.000, 0.172 bin | `make run-search_aided_detect` |
| Aided: detection at 1.5 dB, 1,000 symbols/s, AID_FREQ within 40 Hz, AID_RANGE 32, 256 bursts | at least 0.9, at most 0.25 bin RMS | 1.000, 0.176 bin | `make run-search_aided_detect_rate5` |
| Aided: false detections of the aided test over 20,000 noise-only windows, 62.5 and 1,000 symbols/s | at most 1e-4 per window | 1 in 20,009 (5.0e-5) and 0 in 20,019 | `make run-search_aided_false`, `make run-search_aided_false_rate5` |
| Aided: false detections of both tests over 2,000 noise-only windows, 62.5 and 1,000 symbols/s | at most 1e-3 per window | 0 and 0 | `make run-search_aided_both`, `make run-search_aided_both_rate5` |
| Aided: bursts at 2.0 dB, 62.5 symbols/s, decoded from their aided detection with TOLERANCE 4, 192 bursts | at least 0.9 with a good CRC | 0.964 (185 of 192) | `make test-lane-aided` |
| Aided: bursts reaching the sync word in TRACK over the aided detection phases, 2 to 3 dB | the design review's R1 case (0.95 at 3 dB) | 0.965 to 1.000 at 3 dB; 0.896 to 0.990 at 2 to 3 dB (known issue) | `make test-lane-aided` |
| Aided: worst search result after its window, 32 channels at 2,048 points with aiding on, single and combined | at most 8 ms | 5.55 ms and 6.44 ms | `make run-fft_sched_aided`, `make run-fft_sched_combined_aided` |
| Channelizer frame delay with both streams at the worst intake jitter | a fixed delay | every frame announced exactly 1,600 cycles after its end, no slip or overflow | `make run-chan_jitter` |
| Line and branch coverage of the RTL | at least 90 % | 99.6 % of lines, 98.3 % of branches, 49 of 49 checker cover properties, from the unit tests alone (the top-level cases and `lane_lock` run in `make test` only, see Coverage and mutants, Top-level cases) | `make coverage` |
| Mutants (58 rows) | every one killed or proved equivalent, at most two waived | 49 killed, 6 proved equivalent, 2 waived by reasoning (M38 and M51); in CI M28's proof is left to `make mutants-equiv MUTANT_PROOFS=M28`, which proved it on this `wr_ctx` | `make mutants` |
| CI on 2 cores, clean clone, empty HOME | at most 90 minutes | missed on the present machine: commit 97544e2 on two pinned cores was stopped at 120 minutes in its test step with 20 of 160 tests run and passed (lint 14 s, proofs 110 s, mutants 1,014 s, coverage 633 s), about 2.7 hours in all by an estimate from a 6-core run of the same tree, which passed in 4,508 s; commit a9420c2 took 78.2 minutes on a machine two to three times as fast per core (Verification flow, Run time) | `make ci` through `.ci/run`, pinned to two cores |

The tracking-lane and search-lane harnesses measure the 62.5 symbols/s targets, because the real-time chain would need 6.4e10 cycles for them.
The top-level tests run the whole block from the C++ burst generator and check every record against the reference model.
They cover one burst, all 32 channels at once, back-to-back bursts, bursts at 250, 500 and 1,000 symbols/s at once with a commit that moves a channel from one rate to another, carriers at half a bin and at +/-1.5 kHz with a preamble in mid-window, an adjacent channel 40 dB stronger, channels 0 and 31 with a DC offset and step, bursts at 25 to 30 dB, disable and abort while engines are busy, commits to idle channels, a full ring while PPS steps the timebase, a ring move under traffic, the gain target, timebase step, coalescing and a ring's address changed while 24 channels hold lock, an interferer 40 dB above the bursts that switches on and off, AXI error responses, a reset in traffic and a reset at a random time, the register map and every register at byte offsets 1 to 3, COMMIT writes as close together as APB allows (two aborts, a plain commit and an abort, and three aborts of channels in FRAME and in search), `pps` held high through resets, and reduced isolation (commits and aborts that leave the other channels' records bit-identical) and capacity runs with the AXI manager stalled on half the cycles.
With B_ENABLE clear, every one of these release 1.0 cases runs unchanged.
Four of them run outside CI in `make test-top-regress`, because CI cases run each of their features: one burst, all 32 channels at once (`top_capacity`), the single-antenna reduced isolation (`top_isolation_antenna` holds channels in the A setting, and `top_disable_busy` aborts a channel while its frame decodes) and the reset at a random time (`top_reset_traffic` and `top_reset_two_streams`).
All four passed on commit 14b7554, whose RTL and harness are those of this tree (`make test-top-regress`).
The combining cases in CI add combined bursts on seven channels beside one channel in each single-antenna setting, antennas in antiphase and a relative phase turning through it, B late across a frame end, stalled and lost and paired again while the A channels' records stay bit-identical to a run with B quiet, ANTENNA commits and an abort while a combined frame decodes, B_ENABLE cleared and set while combined channels hold lock, a reset with both streams running, a dead B with 13 dB more noise beside antennas 40 dB apart, and reduced isolation and capacity runs with channels in all three settings.

The full-size runs (`make test-top-full`) are outside CI.
Each ran once, with seed 1, on commit 14b7554, whose RTL and harness are those of this tree (the end-of-run AGC check and the clipping check included), on the full-size build.
Twelve passed, and `top_isolation_full` and `top_isolation_antenna_full` failed on one Es/N0 reading each of a short frame, 1.50 and 1.62 dB high.
Both passed with seed 1 on the tracker with the two-term moment weights (commit bc58dc2), before its carrier loop was narrowed in FRAME and its rotated samples rounded to nearest.
On the tracker's present RTL (commit 52f11d7) `top_isolation_full` passed and `top_isolation_antenna_full` failed again on one 8-byte burst that read 1.52 dB high (known issue), and on the present RTL with the commit handshake both gave the same results again (commits 644285b and 5aaa4d6). The rows below give those runs. The other twelve cases have not run on the present RTL.
On the release 1.1 RTL (commit eff7d36) all but `top_strong_slow`, which is new, passed, and the eight cases of release 1.0 also passed on its RTL (commit 661dea7).
Every case reported 0 clipped input samples.

| Case | Target | Result | Cycles |
| --- | --- | --- | --- |
| `top_isolation_full` | 32 channels receiving short bursts back to back, 200 random commits and 20 aborts on channels 16 to 31, every record of channels 0 to 15 bit-identical to a run without them | PASS on 644285b, with the commit handshake: 96 records of the 16 quiet channels identical, 153 decoded records within 1.40 dB (+0.09 dB mean, 0.44 dB RMS), 220 commits and aborts | 200,400,451 |
| `top_capacity_full` | 32 channels tracking at 1,000 symbols/s with the AXI manager stalled on half the cycles lose no sample and no record | PASS: 128 of 128 bursts decoded, AW or W stalled on 54 % of busy cycles | 396,400,439 |
| `top_payload_lengths` | payloads of 8 to 128 bytes, one length a channel, all 32 channels at once | PASS: 32 of 32 decoded | 194,800,448 |
| `top_rates_full` | all six rates at once, two channels a rate, 104 bursts, every one decoded | PASS: 104 of 104 decoded; worst errors 1.52 Hz, 0.074 symbol and 1.22 dB | 959,600,442 |
| `top_drain_race` | aborts and commits a few thousand cycles after DRAIN begins, rings of 2 to 8 slots wrapping, the AXI manager stalled on half the cycles, coalescing | PASS: 124 of 124 decoded, commits in DRAIN adopted as specified | 240,000,439 |
| `top_slow_reset` | a reset while channels at 31.25 to 125 symbols/s are inside bursts, a commit is pending and a record write is on the bus | PASS: 36 of 36 bursts after the reset decoded, every register back at its reset value | 169,930,358 |
| `top_slow_states` | 11 aborts and 6 commits aimed at SEARCH, TIMING, TRACK and FRAME at 31.25, 62.5 and 125 symbols/s while 16 other channels decode | PASS: 62 of 62 bursts of the other channels decoded, every ABORTED record with the right In progress flag | 208,400,446 |
| `top_abort_rest` | an abort before a burst's sync word, after which the channel finds and decodes the rest of the burst under the new epoch | PASS: the rest decoded with the new epoch, within every tolerance | 42,000,446 |
| `top_isolation_antenna_full` | channels in A, B and combined settings receiving bursts back to back, 40 random commits that change ANTENNA among other settings and 4 aborts on channels 24 to 31, every record of channels 0 to 7 bit-identical to a run without them | FAIL on 52f11d7 and again on 5aaa4d6 with the commit handshake (known issue): 24 records of the 8 quiet channels identical, 86 of 87 decoded records within 1.5 dB, one 8-byte burst at 14.84 dB read 1.52 dB high (PASS on bc58dc2, within 1.48 dB) | 109,601,148 |
| `top_capacity_combined_full` | 32 combined channels tracking at 1,000 symbols/s on both antennas with the AXI manager stalled on half the cycles lose no sample and no record | PASS: 64 of 64 bursts decoded, AW or W stalled on 54 % of busy cycles | 116,801,149 |
| `top_dead_b_gain` | a dead B with its noise 13 dB above A's on 16 combined channels never hides A's bursts | PASS: 32 of 32 decoded, Es/N0 within 1.37 dB | 76,801,151 |
| `top_strong_antenna` | one antenna 40 dB stronger than the other on 16 combined channels, and a carrier 40 dB above the bursts on B beside a combined channel, with no clipped input sample | PASS: 17 of 17 decoded, the weak channel 0.99 dB below its true Es/N0 | 42,401,136 |
| `top_combine_span` | combined Es/N0 at COMBINE_SPAN 0 and 3, with B at A's level or noise alone on B | PASS: 9 of 9 decoded, Es/N0 within 1.32 dB | 40,001,144 |
| `top_strong_slow` | 32 bursts at 20 to 25 dB at 62.5 symbols/s, every Es/N0 within 1.5 dB of the true value or of 24.08 dB, whichever is lower | PASS: 32 of 32 decoded, lowest reading 19.89 dB, worst 0.88 dB from the true value or full scale | 483,600,437 |

Synthesis of the whole block on the present RTL gives 675,894 cells, 108,540 of them registers, and 80 SRAM macros, with a timing estimate of +0.30 ns at the slow corner (`make synth`).
That is past the 40,000 cells at which a block is laid out whole, so the layouts run unit by unit from one configuration and constraint file, and the whole block is laid out as well.
Every unit routed at full size with no router DRC, antenna or unrouted faults and positive setup and hold slack at the slow and fast corners (`make pnr DESIGN=wr_<unit>`), and each routed netlist was proved equal to its RTL (`make equiv`, `wr_trk` in two steps through its synthesized netlist with `EQUIV_THROUGH_SYNTH=1`).
`wr_regs` and `wr_ctx` were laid out on the present RTL, and `wr_node`, `wr_acqbuf`, `wr_ddc`, `wr_fft` and `wr_trk` on RTL that is unchanged in this tree. The other units were last laid out on the release 1.1 RTL (commit eff7d36), and their RTL has changed since only in the shared package.
The whole block routed on the present RTL (`make -o synth pnr`, with the hold margin of 0.3 ns that `syn/config.mk` gives it) on a die of 63.99 mm^2, with worst slacks of +0.49 ns for setup and +0.146 ns for hold over both corners and no router DRC, antenna or unrouted faults. The open timer gives +0.29 ns of setup and +0.13 ns of hold at the slow corner and +3.88 ns and +0.08 ns at the fast corner.
The routed netlist of the whole block was proved equal to its RTL in two steps through the synthesized netlist (`make equiv` with `EQUIV_THROUGH_SYNTH=1`, 496 s and 31 s).
The synthesized netlist and the routed netlist of the whole block leave reset with every control output known, both streams' `tready` included, and take a transfer on each stream in the first cycle after reset (`make gls-reset`, `make gls-routed`).
The routed netlist of the whole block also passed `top_registers` and `top_axi_error` (`make gls-routed`, 1,996 s and 3,017 s), and `top_registers` on the synthesized netlist gave the same event, record and cover lines.
The layout of `wr_ingress` on the release 1.0 RTL passed the kit's LVS (`make lvs`), and its DRC (`make drc`) failed only on minimum-density rules.
`doc/implementation.rst` has the figures and the commit that each of them ran on.

## Known issues

`dv/known_issues.txt` lists every failing test, weakness and unrun check with its reason, and the runner reports them without failing CI.
None of them is data corruption or a hang.
At the time of writing it holds these:

- Combining at low Es/N0: with each antenna at 0 dB, 31 and 32 of 32 combined bursts decode at 62.5 and 1,000 symbols/s with seed 1 (29 and 31 with seed 2) against 32 of 32 on A alone at 3.5 dB (`lane_combined_low`). The lost bursts reach TRACK late or miss their sync word, which the timing search's non-coherent sum of the two antennas decides. A coherent timing metric was tried and not kept, because the carrier's leakage into the search floors lets a dead antenna's noise outweigh the live one in it. No combined frame now holds an inverted stretch.
- The carrier loop runs at half its bandwidth in FRAME, which removed the cycle slips at low Es/N0 but leaves four times the phase lag behind a drifting carrier: at 1 Hz/s at 62.5 symbols/s or 256 Hz/s at 1,000 symbols/s, bursts at 3 dB mostly fail in a probe. The specification bounds no drift, and no lane or tracker test drives one.
- The Es/N0 estimate spreads by 0.2 to 0.4 dB from burst to burst, and by about 0.4 dB for 8-byte frames, whose moments average only 220 to 290 symbols, so about one such frame in 500 at 10 to 16 dB reads more than 1.5 dB high (`lane_estimates_short`, and one reading of 1.52 dB in `top_isolation_antenna_full`), and 8-byte frames at 3 to 6 dB spread further. The 3 dB point reads about 0.3 dB high, and one burst of 59 read 1.51 dB high with another seed.
- With seed 1 the gain-step runs at every stored POWER_LOG2 miss the uncoded BER of 1e-3 in the -20 dB dip cells at 125 and 31.25 symbols/s (1.1e-3 and 1.3e-3), on wrong decisions that fall outside the dip in cells of six bursts, too few symbols to measure 1e-3 (`lane_gain_blocks_*`, `lane_gain_short_blocks`). At the weakest tap level of the DDC's budget a -20 dB dip still reads about 0.3 dB low.
- Aided search: R1 at 2 to 3 dB over the aided detection phases is 0.896 to 0.990 against the 0.95 that the release states at 3 dB, where it passes (`lane_aided_r1`). The top-level check allows the Aided flag one bin outside the aided bins, and places a record's update of the node memory anywhere in the 20 ms before its header's response.
- A search hit with a spread peak is held for one window, and the few weak bursts reported that late often reach TRACK too late for the sync word at 1,000 symbols/s (about 0.3 % of bursts at 3 dB).
- Combining rules checked only in part: the true Es/N0 of a combined burst with B absent for part of the frame is checked in the tracker harness but not at the top level, the weight scaling at a gain step inside a symbol is checked for bit equality only, the combined prompt's test cannot tell -(2^21 - 1) from -2^21, the timing search runs on wr_fft's shift rule applied to modelled windows but not on windows that the DDC and `wr_acqbuf` formed, and `ddc_antenna`'s frequent outages seldom let B's presence count pass a tap's memory (`ddc_outage` covers that).
- The AGC's settling limit inside its dead band (96 blocks in at least 99 % of cases) is statistical, and one seed of `ingress_agc_settle` cannot show it. The end-of-run AGC check has so far decided every run on its first five blocks, never on its window sums.
- A record of the rest of a burst aborted before its sync word has been seen only at 1,000 symbols/s.
- Top-level checks looser than the specification: a COMMIT write fails only when held past 8,000 cycles, because its bound of 64 wait states holds only while no abort waits for an earlier ABORTED record, which the ports do not show (the channel control's checker and its unit bench check the bounds), the model still takes the frame in which B starts as a possible slip, and RESTART at a byte offset is written only to rings that are not halted.
- The full-size and regress runs are outside CI and ran once each, with one seed. On the tracker's narrowed loop only the two full-size isolation cases ran, and `top_isolation_antenna_full` failed on one 8-byte burst that read 1.52 dB high. The top-level cases with aiding on every channel run outside CI (`make test-top-aided`).
- KLayout DRC and LVS ran only on the `wr_ingress` layout of release 1.0, whose DRC fails the minimum-density rules of Activ and Metal1 to Metal5 because the flow's fill leaves Metal1 and Activ unfilled. The routed netlists of the whole block ran only `top_registers`, `top_axi_error` (on the RTL of the register and commit fixes only) and the reset check.
- CI runs the tests of mutant M28 but not its equivalence proof, which takes 300 to 1,100 s of one core; `make mutants-equiv MUTANT_PROOFS=M28` runs it, and proved it on this `wr_ctx`. Mutants M38 and M51 are waived by reasoning, not by a machine-checked proof.
- CI does not fit 90 minutes on two cores of the present machine, which runs the top-level model at a half to a third of the speed per core of the one on which it took 78.2 minutes: a 2-core run was stopped at 120 minutes with 20 of the test step's 160 tests done, and would need about 2.7 hours. On six cores of the same machine it passed in 4,508 s (75 minutes).
- The top-level tests run under Verilator, because the default simulator ran the whole block too slowly to finish them (`tools/README.rst`).
