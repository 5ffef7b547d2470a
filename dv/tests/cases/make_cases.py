#!/usr/bin/env python3
# Writes the channel descriptions of the top-level tests. Besides the channel, a case may name the
# testbench test that runs it ("bench", the case name by default) and ask for the double-precision
# model ("model").
import json
import os

QUIET = {"snr_db": 20.0}

OPERATING = {
    "snr_db": 12.0,
    "freq_offset_hz": 1.5e9,
    "linewidth_hz": 500e3,
    "rotation": "random",
    "cd_ps_nm": 200.0,
    "cycles": 60000,
    "ns128": {"cd_ps_nm": 10000.0, "cycles": 70000},
}

CASES = {
    "clean": dict(QUIET, cycles=40000, ns128={"cycles": 70000}),
    "clean_cd": dict(QUIET, cd_ps_nm=200.0, cycles=40000, bench="clean", ns128={"cd_ps_nm": 10000.0, "cycles": 70000}),
    "operating_pos": dict(OPERATING, ppm=200.0, bench="operating", model=True),
    "operating_neg": dict(OPERATING, ppm=-200.0, freq_offset_hz=-1.5e9, bench="operating", model=True),
    "resets": dict(QUIET, cycles=250000),
    "registers": dict(QUIET, cycles=8192),
    "backpressure_in": dict(QUIET, cycles=60000),
    "backpressure_out": dict(QUIET, cycles=60000),
    "smoke": dict(QUIET, cycles=8192, ns128={"cycles": 8192}),
}

if __name__ == "__main__":
    folder = os.path.dirname(os.path.abspath(__file__))
    for name, case in CASES.items():
        with open(os.path.join(folder, name + ".json"), "w") as handle:
            json.dump(case, handle, indent=2, sort_keys=True)
            handle.write("\n")
