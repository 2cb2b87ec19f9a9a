#!/usr/bin/env python3
"""Check the front end's channel outputs against the ingress and channelizer models.

The AGC is frozen at its reset gain in this test, so the ingress model is exact
whatever the spacing of the samples.

Usage: check_front.py RUN_DIR [SEGMENTS]
"""

import os
import sys

import numpy as np

# Keep the source folders free of bytecode caches
sys.dont_write_bytecode = True

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(os.path.dirname(HERE), "ingress"))
import check_chan  # noqa: E402
import check_ingress  # noqa: E402

DC_SHIFT = 8
POWER_LOG2 = 8
GAIN_TARGET = 1024


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit(__doc__)
    run_dir = sys.argv[1]
    segments = int(sys.argv[2]) if len(sys.argv) == 3 else 2
    print(f"check_front in {run_dir}")
    streams, outputs = check_chan.load(run_dir)
    taps = check_chan.wr_chan_tables.design_prototype().astype(float)
    check = check_chan.Checker()
    for segment, raw in streams.items():
        model = check_ingress.Model()
        gained = np.array([complex(*model.process(int(value.real), int(value.imag), DC_SHIFT,
                                                  POWER_LOG2, GAIN_TARGET, True)[:2])
                           for value in raw])
        streams[segment] = gained
        peak = np.max(np.abs(np.concatenate([gained.real, gained.imag])))
        print(f"segment {segment}: {len(raw)} samples, largest gained rail {peak:.0f}")
    check_chan.compare_model(check, streams, outputs, taps)
    check.expect(sorted(outputs) == list(range(segments)), f"{segments} segments between resets")
    if check.failures:
        print(f"FAIL check_front: {check.failures} failed")
        sys.exit(1)
    print("PASS check_front")


if __name__ == "__main__":
    main()
