# Wallowa-RX

Wallowa-RX is a 32-channel burst receiver for BPSK at 31.25 to 1,000 symbols/s, written in SystemVerilog for one 80 MHz clock on IHP SG13G2.
It channelizes a 1.024 MS/s IQ stream, finds bursts by an FFT search, recovers symbol timing and carrier, decodes a K = 7 rate-1/2 frame and writes time-stamped records to memory over AXI4.
The host retunes channels through an APB shadow bank with commit and abort, and a retune never touches another channel's packet.
This is release 1.0.

```
AXIS -> wr_ingress -> wr_chan -> wr_ddc -+- search tap --> wr_acqbuf -> wr_fft ----------+
 IQ      DC, power,   32-channel  NCO and |                                                |
         AGC, stamp   polyphase   halfband+- tracking tap -> wr_tsrch -> wr_trk -> wr_fsync|
                                                                                 |        |
APB <--> wr_regs (registers, timebase, PPS) <--> wr_ctx (states, scheduler) <----+--------+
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

The ports, registers, record format, commit rules and the detection threshold for each symbol rate are in `doc/interface.rst`, and `sw/wr_regs.h` is the register header.
`doc/architecture.rst` describes the design, `doc/units.rst` the interfaces between units, and `doc/design/` each unit.

## Running the tests

```
make ci
```

`make ci` runs lint (Verilator `-Wall` and slang), the elaboration checks, the proofs, the 31 mutants, the coverage run and every test, and ends with the line `N passed, N failed`.
`.ci/run` installs what the checks need and calls `make ci`.
Other targets are `make test` (`TEST_FILTER="top_%"` runs some tests), `make run-NAME`, `make coverage`, `make mutants`, `make formal`, `make test-top-full`, `make synth`, `make pnr` and `make equiv`.
The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Uncoded BER at Es/N0 = 7.8 dB, 62.5 symbols/s, 50,416 symbols | at most 1e-3 | 3.6e-4 | `make run-lane_ber` |
| Uncoded BER at Es/N0 = 7.8 dB, 1,000 symbols/s, 50,248 symbols | at most 1e-3 | 3.0e-4 (theory 2.6e-4) | `make run-lane_ber` |
| Detection probability at Es/N0 = 3 dB, 62.5 symbols/s, 256 bursts | at least 0.9 | 1.000 (129 of 129 with the preamble starting mid-window) | `make run-search_detect` |
| False detections over 2,001 noise-only windows of 2,048 points | at most 1e-3 per window | 0 | `make run-search_false` |
| Detection probability at Es/N0 = 3 dB, 31.25 symbols/s, threshold 18.0, 128 bursts | at least 0.9 | 0.984 | `make run-search_detect_rate0` |
| False detections at 31.25 symbols/s, threshold 18.0, over 2,001 noise-only windows | at most 1e-3 per window | 0 | `make run-search_false_rate0` |
| Frequency error of the first hit at 3 dB, offsets across the bin | at most 0.25 bin RMS | 0.165 bin | `make run-search_detect` |
| Frequency error at +/-1.5 kHz, 3 dB, 65 bursts | at most 0.25 bin RMS | 0.181 bin | `make run-search_detect` |
| Frequency error of the first hit at 20, 25 and 30 dB, 288 bursts | at most 0.25 bin RMS | 0.124 bin | `make run-search_strong` |
| Es/N0 error from 3 to 20 dB, bursts shaped by the DDC filters, 32 a point | within 1.5 dB | mean plus 3 deviations at most 1.31 dB | `make run-lane_estimates_ddc` |
| Es/N0 error with AGC steps of +6, -6 and -20 dB and back in mid-frame, 62.5 and 1,000 symbols/s, 8 bursts a cell | within 1.5 dB, no loss of lock | worst 1.15 dB, every burst decoded | `make run-lane_gain_steps` |
| FFT SQNR against NumPy at 2,048 points | at least 50 dB | 58.2 dB | `make run-fft_sqnr` |
| Worst search result after its window, 32 channels at 2,048 points | at most 8 ms | 5.55 ms | `make run-fft_sched` |
| Channelizer passband ripple and stopband | 0.5 dB, 60 dB | 0.0009 dB, 74.4 dB | `make run-chan_mask` |
| Bursts reaching the sync word in TRACK, every block length and detection phase, 3 dB | the design review's R1 case | 0.973 to 1.000 | `make run-lane_r1` |
| Decode of a 128-byte frame | at most 8,000 cycles | 5,572 cycles | `make run-vit_control` |
| Line and branch coverage of the RTL | at least 90 % | 99.7 % of lines, 98.6 % of branches | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 28 killed, 3 proved equivalent, none waived | `make mutants` |

The tracking-lane and search-lane harnesses measure the 62.5 symbols/s targets, because the real-time chain would need 6.4e10 cycles for them.
The top-level tests run the whole block from the C++ burst generator and check every record against the reference model.
They cover one burst, all 32 channels at once, back-to-back bursts, bursts at 250, 500 and 1,000 symbols/s at once with a commit that moves a channel from one rate to another, carriers at half a bin and at +/-1.5 kHz with a preamble in mid-window, an adjacent channel 40 dB stronger, channels 0 and 31 with a DC offset and step, bursts at 25 to 30 dB, disable and abort while engines are busy, commits to idle channels, a full ring while PPS steps the timebase, a ring move under traffic, the gain target, timebase step, coalescing and a ring's address changed while 24 channels hold lock, an interferer 40 dB above the bursts that switches on and off, AXI error responses, a reset in traffic and a reset at a random time, the register map, and reduced isolation (commits and aborts that leave the other channels' records bit-identical) and capacity runs with the AXI manager stalled on half the cycles.

The full-size runs (`make test-top-full`) are outside CI.
Each ran once on the release RTL (commit 661dea7) on the full-size build:

| Case | Target | Result | Cycles |
| --- | --- | --- | --- |
| `top_isolation_full` | 32 channels receiving short bursts back to back, 200 random commits and 20 aborts on channels 16 to 31, every record of channels 0 to 15 bit-identical to a run without them | PASS: 96 records of the 16 quiet channels identical, 153 decoded and 43 aborted records in all | 200,400,831 |
| `top_capacity_full` | 32 channels tracking at 1,000 symbols/s with the AXI manager stalled on half the cycles lose no sample and no record | PASS: 128 of 128 bursts decoded, AW or W stalled on 53 % of busy cycles | 396,400,819 |
| `top_payload_lengths` | payloads of 8 to 128 bytes, one length a channel, all 32 channels at once | PASS: 32 of 32 decoded | 194,800,828 |
| `top_rates_full` | all six rates at once, two channels a rate, 104 bursts, every one decoded | PASS: 104 of 104 decoded; worst errors at 31.25 symbols/s 0.05 Hz, 0.040 symbol and 0.43 dB, and over all rates 0.093 symbol and 1.18 dB | 959,600,822 |

Synthesis of the whole block on the release RTL (`make synth`) gives 413,351 cells and a timing estimate of +0.11 ns at the slow corner.
That is past the 40,000 cells at which a block is laid out whole, so the release layout runs unit by unit from one configuration and constraint file.
Every unit routed at full size with no DRC, antenna or unrouted faults and positive setup and hold slack at the slow and fast corners (`make pnr DESIGN=wr_<unit>`), and each routed netlist was proved equal to its RTL (`make equiv`).
The whole block also routed on the release RTL (`make -o synth pnr HOLD_SLACK_MARGIN=0.3`), with worst slacks of +1.32 ns for setup and +0.164 ns for hold, and at least +0.12 ns of hold at both corners in the open timer (see the known issues).
The synthesized netlist passed `top_registers` and `top_axi_error`, and leaves reset with every control output known (`make gls-reset`).
`doc/implementation.rst` has the figures and the commit that each of them ran on.

## Known issues

`dv/known_issues.txt` lists every failing test, weakness and unrun check with its reason, and the runner reports them without failing CI.
None of them is data corruption or a hang.
At the time of writing it holds these:

- The detection threshold of 24.0 at 125 to 1,000 symbols/s has not been measured at 3 dB or over 2,000 noise-only windows.
- The Es/N0 estimate spreads by 0.25 to 0.35 dB from burst to burst and reads 0.4 to 0.5 dB low at 20 dB, so about one burst in several hundred may still miss the 1.5 dB tolerance.
- A search hit with a spread peak is held for one window, and the few weak bursts reported that late often reach TRACK too late for the sync word at 1,000 symbols/s (about 0.3 % of bursts at 3 dB).
- The Es/N0 field is specified and checked only from 3 to 20 dB.
- The AGC's settling limit inside its dead band (96 blocks in at least 99 % of cases) is statistical, and one seed of `ingress_agc_settle` cannot show it.
- With power blocks shorter than 1,024 samples, or when the attack takes more than 16 gain steps off within one tracking sample (62.5 symbols/s and below), a tracker can apply part of a gain change too early or as 8 dB, which can bias the Es/N0 estimate of a burst in progress. No test covers these cases.
- The full-size runs are outside CI and ran once each, one seed each.
- KLayout DRC and LVS of the merged GDS and gate-level runs of the routed netlists have not been run.
- The equivalence check of the routed whole block ended without an answer, which counts as a failure. The unit netlists are proved.
- The whole block's first layout on the release RTL passed the router's timing but read -0.02 ns of hold slack at the slow corner in the open timer. A second layout with a hold margin of 0.3 ns instead of 0.2 ns passed (`doc/implementation.rst`).
- On 2 cores, `.ci/run` of the release tree took 6,566 s (109.4 minutes), past the aim of 90 minutes.
- The top-level tests run under Verilator, because the default simulator ran the whole block too slowly to finish them (`tools/README.rst`).
