# ---------------------------------------------------------------------------
# gen.py  Random read gate waveforms through the whole instance
# ---------------------------------------------------------------------------

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gate_qual"))
import channel
import script as scr
from bench import Bench
from gen import qualify

SEED = 20261222
RATE_GBPS = 3.6
FREQ_OFFSET = 0.002
CYCLES = 24000
LEAD = 400


def waveform(rng):
    """Read gate of every cycle: the failing cases first, then random runs."""
    gate = [0] * LEAD
    # Gates of 125 and 260 cycles one cycle apart, a gate after every gate of
    # 107 to 129 cycles four cycles later, and twelve gates rising every 40
    # cycles, 36 or 32 cycles high.
    gate += [1] * 125 + [0] + [1] * 260 + [0] * 60
    for high in range(107, 130, 2):
        gate += [1] * high + [0] * 4
    gate += [0] * 60
    for index in range(12):
        high = (36, 32)[index % 2]
        gate += [1] * high + [0] * (40 - high)
    gate += [0] * 60
    while len(gate) < CYCLES - 600:
        pick = rng.random()
        high = int(rng.integers(1, 40)) if pick < 0.5 else int(rng.integers(1, 301))
        low = int(rng.integers(1, 12)) if rng.random() < 0.8 else int(rng.integers(1, 80))
        gate += [1] * high + [0] * low
    gate += [0] * (CYCLES - len(gate))
    return np.array(gate[:CYCLES], dtype=np.uint8)


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(build_dir, exist_ok=True)
    rng = np.random.default_rng(SEED)
    bench = Bench(rate=RATE_GBPS, freq_offset=FREQ_OFFSET, seed=SEED)
    config = bench.config

    # A preamble over the whole track keeps the timing loop near the bit rate
    # in every gate, whatever its length.
    bits = channel.preamble_bits(int(CYCLES * channel.LANES / config.bit_period) + 64)
    times = config.start_phase + np.arange(len(bits)) * config.bit_period
    clean = channel.readback(config, bits, times, CYCLES * channel.LANES)
    samples = channel.distort(config, clean)
    gate = waveform(rng)
    stimulus = channel.Stimulus(samples=samples, gate=gate, index=np.zeros(CYCLES, dtype=np.uint8),
                                valid=np.ones(CYCLES, dtype=np.uint8))
    channel.write_cycle_file(os.path.join(build_dir, "stim.hex"), stimulus)

    # One measure without a bit limit owns every gate and commits the setup.
    s = bench.script
    s.timeout(CYCLES + 20000)
    bench.start()
    bench.push_measure("prbs7", "epr4", 0, 0x1234)
    s.play()
    s.wait_play()
    s.idle(600)
    s.end()
    s.write(os.path.join(build_dir, "script.txt"))

    qualified = qualify(np.zeros(CYCLES, dtype=np.int64), gate.astype(np.int64))
    pins = int(np.sum(np.diff(gate.astype(np.int64)) == 1))
    gates = int(np.sum(np.diff(qualified) == 1))
    print(f"gen: {CYCLES} cycles, {pins} pin gates, {gates} qualified gates")


if __name__ == "__main__":
    main()
