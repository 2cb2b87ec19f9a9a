#!/usr/bin/env python3
"""Check channelizer outputs against a direct model and the prototype mask.

The model mixes each channel to 0 Hz and filters it with the prototype at
the frame's last sample N: y[k] = sum_l h[l] x[N - l] exp(-j 2 pi f_k (N - l) / fs),
with f_k = (k + 1/2) x 32 kHz (k - 32 for k >= 16) and x = 0 before reset.

The intake rotates sample n by exp(-j pi n / 32) and saturates each part of the
result to the sample range, so the model feeds each channel the input plus the
part that saturation cut off, rotated back.

Antenna B's outputs are checked the same way against the values that the
harness's pairing model gives B for each of A's samples.

Usage: check_chan.py mask|dc|flow|same|pair|saturate RUN_DIR
"""

import os
import sys

import numpy as np

# Keep the source folders free of bytecode caches
sys.dont_write_bytecode = True

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "rtl", "wr_chan"))
import wr_chan_tables  # noqa: E402

CHANNELS = 32
FRAME_SAMPLES = 16
SETTLE_FRAMES = 24
GAIN_LOG2 = 20
PASS_EDGE_HZ = 8e3
STOP_EDGE_HZ = 24e3
SAMPLE_MIN = -32768
SAMPLE_MAX = 32767
ROTATION_PERIOD = 64
SAMPLE_RATE = 1.024e6
RIPPLE_LIMIT_DB = 0.5
GAIN_LIMIT_DB = 0.5
STOP_LIMIT_DB = 60.0
GROUP_DELAY_SAMPLES = 191.5
PHASE_LIMIT_RAD = 0.01
RMS_ERROR_LIMIT = 0.6
MAX_ERROR_LIMIT = 3.0


class Checker:
    def __init__(self):
        self.failures = 0

    def expect(self, condition, message):
        if condition:
            print(f"  ok: {message}")
        else:
            print(f"  FAILED: {message}")
            self.failures += 1


def load(run_dir, lane=""):
    """Return {segment: input samples} and {segment: (frames, stamps, outputs)} of a lane."""
    inputs = np.loadtxt(os.path.join(run_dir, f"input{lane}.txt"), dtype=np.int64, ndmin=2)
    rows = np.loadtxt(os.path.join(run_dir, f"frames{lane}.txt"), dtype=np.int64, ndmin=2)
    streams = {}
    for segment in np.unique(inputs[:, 0]):
        part = inputs[inputs[:, 0] == segment]
        if not np.array_equal(part[:, 1], np.arange(len(part))):
            sys.exit(f"segment {segment}: input indices are not contiguous")
        streams[int(segment)] = part[:, 2] + 1j * part[:, 3]
    outputs = {}
    for segment in np.unique(rows[:, 0]):
        part = rows[rows[:, 0] == segment]
        values = part[:, 3:].reshape(len(part), CHANNELS, 2)
        outputs[int(segment)] = (part[:, 1], part[:, 2], values[..., 0] + 1j * values[..., 1])
    return streams, outputs


def rotation_clips(samples):
    """Rotated samples of the intake and the parts that its saturation cuts off."""
    turn = np.exp(-2j * np.pi * (np.arange(len(samples)) % ROTATION_PERIOD) / ROTATION_PERIOD)
    rotated = samples * turn
    clipped = np.clip(rotated.real, SAMPLE_MIN, SAMPLE_MAX) + 1j * np.clip(rotated.imag, SAMPLE_MIN, SAMPLE_MAX)
    return rotated, (clipped - rotated) / turn


def channel_model(samples, frames, taps):
    """Direct model of every channel at the last sample of each frame."""
    length = len(taps)
    samples = samples + rotation_clips(samples)[1]
    padded = np.concatenate([np.zeros(length - 1, dtype=complex), samples])
    ends = FRAME_SAMPLES * np.arange(frames) + FRAME_SAMPLES - 1
    lags = np.arange(length)
    window = padded[ends[:, None] - lags[None, :] + length - 1]
    centres = np.arange(CHANNELS) + 0.5
    result = np.zeros((frames, CHANNELS), dtype=complex)
    # The mixer phase of lag l repeats with N modulo 64
    for residue in np.unique(ends % 64):
        select = (ends % 64) == residue
        index = residue - lags
        mixer = np.exp(-2j * np.pi * centres[:, None] * index[None, :] / CHANNELS)
        result[select] = window[select] @ (mixer * taps[None, :]).T
    return result / 2**GAIN_LOG2


def compare_model(check, streams, outputs, taps):
    """Compare every frame of every segment with the model."""
    worst_rms = 0.0
    worst_max = 0.0
    for segment, (frames, _, values) in outputs.items():
        expected = channel_model(streams[segment], len(frames), taps)
        if not np.array_equal(frames, np.arange(len(frames)) % 65536):
            check.expect(False, f"segment {segment}: frame numbers run from 0 without gaps")
        error = np.concatenate([(values - expected).real.ravel(), (values - expected).imag.ravel()])
        rms = float(np.sqrt(np.mean(error**2)))
        peak = float(np.max(np.abs(error)))
        print(f"segment {segment}: {len(frames)} frames, error against the model "
              f"{rms:.3f} LSB RMS, {peak:.2f} LSB at most")
        worst_rms = max(worst_rms, rms)
        worst_max = max(worst_max, peak)
    check.expect(worst_rms <= RMS_ERROR_LIMIT,
                 f"RMS error {worst_rms:.3f} LSB within {RMS_ERROR_LIMIT} LSB")
    check.expect(worst_max <= MAX_ERROR_LIMIT,
                 f"largest error {worst_max:.2f} LSB within {MAX_ERROR_LIMIT} LSB")


def read_tones(run_dir):
    tones = np.loadtxt(os.path.join(run_dir, "tones.txt"), ndmin=2)
    return [(int(row[0]), int(row[1]), row[2], row[3]) for row in tones]


def centre_bin(channel, period):
    spacing = period // CHANNELS
    signed = channel if channel < CHANNELS // 2 else channel - CHANNELS
    return signed * spacing + spacing // 2


def spectrum(values, first, count):
    """Per-channel spectrum of `count` frames from `first`, scaled to tone amplitude."""
    return np.fft.fft(values[first:first + count], axis=0) / count


def passband_phase_error(response, channel, centre, bin_, phase, period, count):
    """Phase of a passband tone against the input delayed by the group delay and mixed down."""
    last = FRAME_SAMPLES * SETTLE_FRAMES + FRAME_SAMPLES - 1 - GROUP_DELAY_SAMPLES
    signed = channel if channel < CHANNELS // 2 else channel - CHANNELS
    expected = (2 * np.pi * bin_ * last / period + phase
                - 2 * np.pi * (signed + 0.5) * last / CHANNELS)
    measured = np.angle(response[(bin_ - centre) % count, channel])
    return float(np.angle(np.exp(1j * (measured - expected))))


def check_mask(check, run_dir, outputs):
    tones = read_tones(run_dir)
    _, _, values = outputs[0]
    count = 512
    if len(values) < SETTLE_FRAMES + count:
        check.expect(False, f"{SETTLE_FRAMES + count} frames to analyse, got {len(values)}")
        return
    response = spectrum(values, SETTLE_FRAMES, count)
    period = tones[0][1]
    hz_per_bin = SAMPLE_RATE / period
    worst_ripple = 0.0
    worst_phase = 0.0
    worst_gain = 0.0
    worst_stop = float("inf")
    for channel in range(CHANNELS):
        centre = centre_bin(channel, period)
        passband = []
        stopband = []
        for bin_, _, amplitude, phase in tones:
            offset = (bin_ - centre + period // 2) % period - period // 2
            gain = np.abs(response[(bin_ - centre) % count, channel]) / amplitude
            if abs(offset) * hz_per_bin <= PASS_EDGE_HZ:
                passband.append(20 * np.log10(gain))
                phase_error = passband_phase_error(response, channel, centre, bin_, phase, period,
                                                   count)
                worst_phase = max(worst_phase, abs(phase_error))
            elif abs(offset) * hz_per_bin >= STOP_EDGE_HZ:
                stopband.append(20 * np.log10(gain + 1e-12))
        ripple = max(passband) - min(passband)
        mean_gain = float(np.mean(passband))
        stop = mean_gain - max(stopband)
        worst_ripple = max(worst_ripple, ripple)
        worst_gain = max(worst_gain, abs(max(passband)), abs(min(passband)))
        worst_stop = min(worst_stop, stop)
        print(f"channel {channel:2d}: {len(passband)} passband tones, gain {min(passband):+.4f} to "
              f"{max(passband):+.4f} dB; {len(stopband)} stopband tones, "
              f"at least {stop:.1f} dB down")
        check_channel = ripple <= RIPPLE_LIMIT_DB and stop >= STOP_LIMIT_DB
        check_channel = check_channel and max(abs(max(passband)), abs(min(passband))) <= GAIN_LIMIT_DB
        if not check_channel:
            check.expect(False, f"channel {channel} inside its mask")
    check.expect(worst_ripple <= RIPPLE_LIMIT_DB,
                 f"passband ripple {worst_ripple:.4f} dB within {RIPPLE_LIMIT_DB} dB in every channel")
    delay_ns = GROUP_DELAY_SAMPLES / SAMPLE_RATE * 1e9
    check.expect(worst_phase <= PHASE_LIMIT_RAD,
                 f"passband phase within {worst_phase:.4f} rad of a delay of "
                 f"{GROUP_DELAY_SAMPLES} samples ({delay_ns:.1f} ns) before the frame's last sample")
    check.expect(worst_gain <= GAIN_LIMIT_DB,
                 f"passband gain within {worst_gain:.4f} dB of 0 dB in every channel")
    check.expect(worst_stop >= STOP_LIMIT_DB,
                 f"stopband at least {worst_stop:.1f} dB down in every channel "
                 f"(limit {STOP_LIMIT_DB} dB from {STOP_EDGE_HZ / 1e3:.0f} kHz)")


def check_dc(check, run_dir, outputs):
    tones = read_tones(run_dir)
    _, _, values = outputs[0]
    count = 256
    halves = [(SETTLE_FRAMES, "before the step"), (2 * SETTLE_FRAMES + count, "after the step")]
    if len(values) < halves[1][0] + count:
        check.expect(False, f"{halves[1][0] + count} frames to analyse, got {len(values)}")
        return
    period = tones[0][1]
    hz_per_bin = SAMPLE_RATE / period
    for first, label in halves:
        response = spectrum(values, first, count)
        for channel, (bin_, _, amplitude, _) in zip((0, 31), tones):
            centre = centre_bin(channel, period)
            column = np.abs(response[:, channel])
            tone_bin = (bin_ - centre) % count
            dc_bin = (0 - centre) % count
            gain = 20 * np.log10(column[tone_bin] / amplitude)
            dc_level = column[dc_bin]
            frequency = np.fft.fftfreq(count, d=1.0 / count) * hz_per_bin
            inside = np.abs(frequency) <= PASS_EDGE_HZ
            inside[tone_bin] = False
            spur = 20 * np.log10(column[inside].max() / dc_level)
            dc_offset = (dc_bin + count // 2) % count - count // 2
            print(f"{label}, channel {channel}: tone gain {gain:+.4f} dB, DC at "
                  f"{dc_offset * hz_per_bin / 1e3:+.1f} kHz, largest passband spur {spur:.1f} dB "
                  f"below the DC line")
            check.expect(abs(gain) <= 0.05, f"channel {channel} tone within 0.05 dB {label}")
            check.expect(abs(abs(dc_offset * hz_per_bin) - 16e3) < 1.0,
                         f"channel {channel} sees DC 16 kHz from its centre {label}")
            check.expect(spur <= -60.0, f"no DC energy in the passband of channel {channel} {label}")


def check_saturate(check, streams):
    """Check that the stimulus drove each part of the rotated sample past each end of its range."""
    rotated = np.concatenate([rotation_clips(samples)[0] for samples in streams.values()])
    counts = {"real part above": np.sum(rotated.real > SAMPLE_MAX + 0.5),
              "real part below": np.sum(rotated.real < SAMPLE_MIN - 0.5),
              "imaginary part above": np.sum(rotated.imag > SAMPLE_MAX + 0.5),
              "imaginary part below": np.sum(rotated.imag < SAMPLE_MIN - 0.5)}
    for name, count in counts.items():
        check.expect(count > 0, f"{count} rotated samples with the {name} the sample range")


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("mask", "dc", "flow", "same", "pair", "saturate"):
        sys.exit(__doc__)
    mode, run_dir = sys.argv[1], sys.argv[2]
    print(f"check_chan {mode} in {run_dir}")
    taps = wr_chan_tables.design_prototype().astype(float)
    streams, outputs = load(run_dir)
    check = Checker()
    compare_model(check, streams, outputs, taps)
    # Antenna B against the model of the values paired with A's samples
    print("antenna B:")
    streams_b, outputs_b = load(run_dir, "_b")
    check.expect(sorted(outputs_b) == sorted(outputs), "B's frames in every segment")
    compare_model(check, streams_b, outputs_b, taps)
    if mode == "mask":
        check_mask(check, run_dir, outputs)
    elif mode == "dc":
        check_dc(check, run_dir, outputs)
    elif mode == "flow":
        expected = {0: None, 1: None, 2: 30}
        check.expect(sorted(outputs) == [0, 1, 2], "three segments between resets")
        for segment, frames in expected.items():
            if frames is not None and segment in outputs:
                check.expect(len(outputs[segment][0]) == frames,
                             f"segment {segment} gives {frames} frames")
    elif mode == "saturate":
        check_saturate(check, streams)
    if check.failures:
        print(f"FAIL check_chan {mode}: {check.failures} failed")
        sys.exit(1)
    print(f"PASS check_chan {mode}")


if __name__ == "__main__":
    main()
