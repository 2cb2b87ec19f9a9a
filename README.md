# Wallowa-RX

Wallowa-RX is a 32-channel burst receiver for BPSK at 31.25 to 1,000 symbols/s, written in SystemVerilog for one 80 MHz clock on IHP SG13G2.
It channelizes a 1.024 MS/s IQ stream, finds bursts by an FFT search, recovers symbol timing and carrier, decodes a K = 7 rate-1/2 frame and writes time-stamped records to memory over AXI4.
The host retunes channels through an APB shadow bank with commit and abort, and a retune never touches another channel's packet.

```
AXIS -> wr_ingress -> wr_chan -> wr_ddc -+- search tap --> wr_acqbuf -> wr_fft ----------+
 IQ      DC, power,   32-channel  NCO and |                                                |
         AGC, stamp   polyphase   halfband+- tracking tap -> wr_tsrch -> wr_trk -> wr_fsync|
                                                                                 |        |
APB <--> wr_regs (registers, timebase, PPS) <--> wr_ctx (states, scheduler) <----+--------+
                                                    |                 ^
AXI4 <----------------------------------------- wr_dma (rings) <---- wr_vit (Viterbi, CRC)
```

## Features

- 32 channels on an odd-stacked 32 kHz grid, so the radio's DC sits between channels.
- Six symbol rates per channel, 31.25 to 1,000 symbols/s, with carrier offsets to +/-1.5 kHz and symbol clocks to +/-20 ppm.
- FFT search over windows of 128 to 2,048 samples, earliest deadline first, with block floating point and magnitude-ratio interpolation.
- Timing search by sliding energy sums, a second-order Costas loop, early-late timing, lock and Es/N0 estimates.
- Sync-word correlation in both polarities with a programmable tolerance, and a shared soft-decision Viterbi decoder with CRC-32.
- Records with a per-channel sequence number, the epoch of the settings, a sync stamp to 1/16 symbol, frequency, Es/N0, peak and floor, in four rings with interrupt coalescing.
- Shadow configuration with commit and abort per channel, adopted at each channel's next idle point.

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
| Line and branch coverage of the RTL | at least 90 % | 99.7 % of lines, 98.7 % of branches | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 27 killed, 3 proved equivalent, none waived | `make mutants` |

The tracking-lane and search-lane harnesses measure the 62.5 symbols/s targets, because the real-time chain would need 6.4e10 cycles for them.
The top-level tests run the whole block at 1,000 symbols/s from the C++ burst generator and check every record against the reference model.
They cover one burst, all 32 channels at once, back-to-back bursts, carriers at half a bin and at +/-1.5 kHz with a preamble in mid-window, an adjacent channel 40 dB stronger, channels 0 and 31 with a DC offset and step, bursts at 25 to 30 dB, disable and abort while engines are busy, commits to idle channels, a full ring while PPS steps the timebase, a ring move under traffic, the gain target, timebase step, coalescing and a ring's address changed while 24 channels hold lock, an interferer 40 dB above the bursts that makes the AGC step, AXI error responses, a reset in traffic, the register map, and reduced isolation (commits and aborts that leave the other channels' records bit-identical) and capacity runs with the AXI manager stalled on half the cycles.
The full-size isolation, capacity and payload-length runs (`make test-top-full`) are outside CI, and each ran once, as the known issues say.

Synthesis of the whole block (`make synth`) gives about 402,600 cells and a timing estimate of +0.18 ns at the slow corner.
That is past the 40,000 cells at which a block is laid out whole, so the release layout runs unit by unit from one configuration and constraint file.
Every unit routed at full size with no DRC, antenna or unrouted faults and positive setup and hold slack at the slow and fast corners (`make pnr DESIGN=wr_<unit>`), and each routed netlist was proved equal to its RTL (`make equiv`).
The whole block also routed with positive slack at both corners (`make pnr`).
The synthesized netlist passed `top_axi_error` and `top_registers` and leaves reset with every control output known (`make gls-reset`).
`doc/implementation.rst` has the figures and says which units were laid out on earlier RTL.

## Known issues

`dv/known_issues.txt` lists every failing test, weakness and unrun check with its reason, and the runner reports them without failing CI.
At the time of writing it holds these:

- The detection threshold of 24.0 at 125 to 1,000 symbols/s has not been measured at 3 dB or over 2,000 noise-only windows.
- The Es/N0 estimate spreads by 0.25 to 0.35 dB from burst to burst and reads 0.4 to 0.5 dB low at 20 dB, so about one burst in several hundred may still miss the 1.5 dB tolerance.
- A search hit with a spread peak is held for one window, and the few weak bursts reported that late often reach TRACK too late for the sync word at 1,000 symbols/s (about 0.3 % of bursts at 3 dB).
- The Es/N0 field is specified and checked only from 3 to 20 dB.
- The full-size runs are outside CI and ran once each, none on the final RTL.
- KLayout DRC and LVS of the merged GDS and gate-level runs of the routed netlists have not been run.
- The equivalence check of the routed whole block ended undecided at its time budget, which counts as a failure. The unit netlists are proved.
- The top-level tests run under Verilator, because the default simulator ran the whole block too slowly to finish them (`tools/README.rst`).
