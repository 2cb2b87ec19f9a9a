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

The ports, registers, record format and commit rules are in `doc/interface.rst`, and `sw/wr_regs.h` is the register header.
`doc/architecture.rst` describes the design, `doc/units.rst` the interfaces between units, and `doc/design/` each unit.

## Running the tests

```
make ci
```

`make ci` runs lint (Verilator `-Wall` and slang), the elaboration checks, the proofs and every test, and ends with the line `N passed, N failed`.
`.ci/run` installs what the tests need and calls `make ci`.
Other targets are `make test`, `make run-NAME`, `make coverage`, `make mutants`, `make formal`, `make synth`, `make pnr` and `make equiv`.
The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it.

| Target | Required | Measured | Make target |
| --- | --- | --- | --- |
| Uncoded BER at Es/N0 = 7.8 dB, 62.5 symbols/s, 50,416 symbols | at most 1e-3 | 3.6e-4 | `make run-lane_ber` |
| Uncoded BER at Es/N0 = 7.8 dB, 1,000 symbols/s, 50,248 symbols | at most 1e-3 | 3.0e-4 (theory 2.6e-4) | `make run-lane_ber` |
| Detection probability at Es/N0 = 3 dB, 62.5 symbols/s, 256 bursts | at least 0.9 | 1.000 (129 with the preamble starting mid-window) | `make run-search_detect` |
| False detections over 2,001 noise-only windows of 2,048 points | at most 1e-3 per window | 0 | `make run-search_false` |
| Frequency error of the first hit, offsets across the bin | at most 0.25 bin RMS | 0.183 bin | `make run-search_detect` |
| Frequency error at +/-1.5 kHz, 65 bursts | at most 0.25 bin RMS | 0.211 bin | `make run-search_detect` |
| FFT SQNR against NumPy at 2,048 points | at least 50 dB | 58.2 dB | `make run-fft_sqnr` |
| Worst search result after its window, 32 channels at 2,048 points | at most 8 ms | 5.55 ms | `make run-fft_sched` |
| Channelizer passband ripple and stopband | 0.5 dB, 60 dB | 0.0009 dB, 74.4 dB | `make run-chan_mask` |
| Bursts reaching the sync word in TRACK, every block length and detection phase, 3 dB | the design review's R1 case | 0.973 to 1.000 | `make run-lane_r1` |
| Decode of a 128-byte frame | at most 8,000 cycles | 5,572 cycles | `make run-vit_control` |

The tracking-lane and search-lane harnesses measure the 62.5 symbols/s targets, because the real-time chain would need 6.4e10 cycles for them.
The top-level tests run the whole block at 1,000 symbols/s from the C++ burst generator and check every record against the reference model.
In the last `make ci` these passed: one burst, all 32 channels at once, back-to-back bursts, carriers at half a bin and at +/-1.5 kHz with a preamble in mid-window, an adjacent channel 40 dB stronger, channels 0 and 31 with a DC offset and step, disable and abort while engines are busy, commit to idle channels, a full ring while PPS steps the timebase, a ring move under traffic, AXI error responses, and the reduced capacity run with the AXI manager stalled on half the cycles.
The reduced isolation run shows every record of the 20 untouched channels identical to a run without commits and aborts, but fails on one Es/N0 estimate, and `top_reset_random` fails. Both are listed below.
Synthesis of the whole block (`make synth`) gives about 376,000 cells, past the 40,000 at which a block is laid out whole, so the release layout runs unit by unit from one configuration and constraint file.
All twelve units routed at full size with no DRC, antenna or unrouted faults and positive setup and hold slack at the slow and fast corners (`make pnr DESIGN=wr_<unit>`), each routed netlist was proved equal to its RTL (`make equiv`), and `make pnr` on the whole block also passed the layout check.
The synthesized netlist passed `top_axi_error` and leaves reset with every control output known.
`doc/implementation.rst` has the figures.

## Known issues

`dv/known_issues.txt` lists every failing test, weakness and unrun check with its reason, and the runner reports them without failing CI.
At the time of writing it holds these:

- `top_isolation` fails on one Es/N0 estimate 1.64 dB low. The tracker's Es/N0 estimate is biased low by 0.4 to 0.6 dB at 12 to 15 dB and spreads by about 0.4 dB.
- `top_reset_random` fails: the case starts a second burst on a channel while the rest of the first, cut by the reset, is still on the air, and one lane per channel cannot receive both.
- Strong bursts (30 dB) get a first search estimate up to 4.6 bins off, and the tracker's pull-in has not been measured against it.
- At 31.25 symbols/s the default threshold gives a detection probability of 0.84 at 3 dB, and a threshold of 18.0 is needed at that rate.
- The frequency error at +/-1.5 kHz leaves little margin (0.243 bin RMS on one of four seeds against 0.25).
- The full-size runs are outside CI. They ran once, partly outside the make target: capacity (128 of 128 bursts with AXI stalled on 52 % of busy cycles) and all payload lengths passed, and isolation with 200 commits and 20 aborts kept every record of the untouched channels identical but failed on the same Es/N0 bias.
- `make coverage` is not part of CI, and its last figures are from earlier RTL.
- KLayout DRC and LVS of the merged GDS and gate-level runs of the routed netlists have not been run.
- The equivalence check of the routed whole block ended undecided at its time budget, which counts as a failure. The twelve unit netlists are proved.
- The top-level tests run under Verilator, because the default simulator ran the whole block too slowly to finish them (`tools/README.rst`).
