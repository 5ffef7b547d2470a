# Time-varying channel events placed on top of the static channel of channel.py
import numpy as np

QUARTER = np.exp(0.5j * np.pi)
POLS = ("x", "y")


class Timeline:
    """Events of one case. Starts are ADC cycles ("at") and lengths are transmit symbols
    ("symbols"), so an event covers the same stretch of signal at any NS."""

    def __init__(self, channel, valid, first_symbol, frame, sample_rate):
        self.events = [dict(event) for event in channel.get("events", [])]
        self.ns = int(channel["ns"])
        self.ratio = 1.0 + float(channel["ppm"]) * 1e-6
        self.frame = frame
        self.first_symbol = first_symbol
        self.sample_rate = sample_rate
        self.valid_before = np.concatenate([[0], np.cumsum(valid)])
        self.rng = np.random.default_rng(int(channel["seed"]) + 7919)

    # ADC sample index of a cycle, and the transmit symbol that it sees
    def sample_at(self, cycle):
        return int(self.valid_before[min(int(cycle), len(self.valid_before) - 1)]) * self.ns

    def symbol_at(self, cycle, guard_symbols):
        return guard_symbols + int(self.sample_at(cycle) * self.ratio / 2)

    def frame_position(self, symbol):
        return (self.first_symbol + symbol) % self.frame.length

    def next_position(self, symbol, block, lane):
        target = block * self.frame.nsym + lane
        return symbol + (target - self.frame_position(symbol)) % self.frame.length

    def of_type(self, *kinds):
        return [event for event in self.events if event["type"] in kinds]

    # Transmit symbols: quadrant steps, corrupted known symbols, dropped symbols
    def symbols(self, symbols, guard_symbols):
        nsym = self.frame.nsym
        for event in self.of_type("phase_step"):
            start = self.symbol_at(event["at"], guard_symbols)
            block = {"data": 1 + int(event.get("block", 20)), "last_block": 63, "header": 0}[event["place"]]
            lane = int(event.get("lane", nsym // 2))
            first = self.next_position(start, block, lane)
            symbols[event["pol"]][first:] *= QUARTER ** int(event.get("quarters", 1))
            event.update(tx_symbol=first, block=block, lane=lane)

        for event in self.of_type("frame_corrupt"):
            first = self.next_position(self.symbol_at(event["at"], guard_symbols), 0, 0)
            last = first + int(event["superframes"]) * self.frame.length
            known = np.zeros(self.frame.length, dtype=bool)
            known[:nsym] = True
            known[self.frame.pilot_index] = bool(event.get("pilots", True))
            index = np.arange(first, min(last, len(symbols["x"])))
            index = index[known[self.frame_position(index)]]
            for pol in POLS:
                scale = np.sqrt(np.mean(np.abs(symbols[pol]) ** 2) / 2)
                random = (1 - 2 * self.rng.integers(0, 2, len(index))) + 1j * (1 - 2 * self.rng.integers(0, 2, len(index)))
                symbols[pol][index] = random * scale
            event.update(tx_symbol=first, tx_symbol_end=last)

        for event in self.of_type("symbol_drop"):
            drop = self.next_position(self.symbol_at(event["at"], guard_symbols), int(event.get("block", 20)), 1)
            for pol in POLS:
                symbols[pol] = np.concatenate([symbols[pol][:drop], symbols[pol][drop + 1:], symbols[pol][-1:]])
            event.update(tx_symbol=drop)
        return symbols

    # ADC sampling instants: a clock frequency step for a while, then back
    def positions(self, positions):
        for event in self.of_type("clock_step"):
            first = self.sample_at(event["at"])
            length = int(2 * event["symbols"])
            extra = np.zeros(len(positions))
            extra[first:first + length] = float(event["ppm"]) * 1e-6
            positions = positions + np.cumsum(extra)
            event.update(sample=first, slip_samples=float(np.sum(extra)))
        return self.jumps(positions)

    # The transmitted stream advances by a number of symbols between two ADC samples, as at a
    # protection switch. Only the symbol content jumps, the sampling phase and the carrier run on.
    def jumps(self, positions):
        for event in self.of_type("symbol_jump"):
            first = self.sample_at(event["at"])
            positions[first:] += 2 * int(event["symbols"])
            event.update(sample=first)
        return positions

    # Sampled field before the local oscillator: frequency, polarization and DGD events
    def sampled(self, sampled):
        count = len(sampled[0])
        index = np.arange(count)
        for event in self.of_type("freq_step", "freq_ramp"):
            first = self.sample_at(event["at"])
            length = max(int(2 * event.get("symbols", 0)), 1)
            ramp = np.clip((index - first) / length, 0.0, 1.0) if event["type"] == "freq_ramp" else (index >= first) * 1.0
            phase = 2 * np.pi * np.cumsum(ramp * float(event["hz"])) / self.sample_rate
            sampled = [component * np.exp(1j * phase) for component in sampled]
            event.update(sample=first)

        # Y output taken over by the X source, with raised-cosine edges
        for event in self.of_type("pol_transient"):
            first = self.sample_at(event["at"])
            edge = max(int(2 * event.get("edge_symbols", 64)), 1)
            length = int(2 * event["symbols"])
            rise = np.clip((index - first) / edge, 0.0, 1.0)
            fall = np.clip((first + length - index) / edge, 0.0, 1.0)
            weight = 0.5 - 0.5 * np.cos(np.pi * np.minimum(rise, fall))
            sampled = [sampled[0], (1 - weight) * sampled[1] + weight * sampled[0]]
            event.update(sample=first, sample_end=first + length)

        # DGD at an angle from a cycle on, as a fractional delay of the rotated components
        for event in self.of_type("dgd_change"):
            first = self.sample_at(event["at"])
            rotation = np.radians(float(event.get("angle_deg", 45.0)))
            cos, sin = np.cos(rotation), np.sin(rotation)
            freq = np.fft.fftfreq(count, d=1.0 / self.sample_rate)
            delay = float(event["dgd_ps"]) * 1e-12 / 2
            axes = [cos * sampled[0] + sin * sampled[1], -sin * sampled[0] + cos * sampled[1]]
            axes = [np.fft.ifft(np.fft.fft(axis) * np.exp(sign * 2j * np.pi * freq * delay)) for axis, sign in zip(axes, (1, -1))]
            changed = [cos * axes[0] - sin * axes[1], sin * axes[0] + cos * axes[1]]
            sampled = [np.concatenate([old[:first], new[first:]]) for old, new in zip(sampled, changed)]
            event.update(sample=first)
        return sampled

    # First-order PMD in the receiver's basis, applied to the sampled field. The fast principal
    # state is given by its angle and ellipticity, the DGD in symbols and the PDL on the slow state.
    # Each pmd_sweep event moves the named values linearly from their earlier ones.
    def pmd(self, sampled, start, resample):
        sweeps = sorted(self.of_type("pmd_sweep"), key=lambda event: event["at"])
        if not start and not sweeps:
            return sampled
        count = len(sampled[0])
        index = np.arange(count, dtype=float)
        keys = ("angle_deg", "ellipticity_deg", "dgd_symbols", "pdl_db")
        value = {key: float((start or {}).get(key, 0.0)) for key in keys}
        track = {key: np.full(count, value[key]) for key in keys}
        for event in sweeps:
            first = self.sample_at(event["at"])
            length = max(int(2 * event.get("symbols", 0)), 1)
            ramp = np.clip((index - first) / length, 0.0, 1.0)
            for key in keys:
                if key in event:
                    track[key] = track[key] + ramp * (float(event[key]) - value[key])
                    value[key] = float(event[key])
            event.update(sample=first, sample_end=first + length)

        azimuth = np.radians(track["angle_deg"])
        ellipticity = np.radians(track["ellipticity_deg"])
        fast = [np.cos(azimuth) * np.cos(ellipticity) - 1j * np.sin(azimuth) * np.sin(ellipticity),
                np.sin(azimuth) * np.cos(ellipticity) + 1j * np.cos(azimuth) * np.sin(ellipticity)]
        slow = [-np.conj(fast[1]), np.conj(fast[0])]

        # Half the DGD each way, in ADC samples of 2 / ratio per symbol
        shift = track["dgd_symbols"] / self.ratio
        gain = 10 ** (-track["pdl_db"] / 20)
        pad = 64
        received = [np.zeros(count, dtype=complex), np.zeros(count, dtype=complex)]
        for state, sign, scale in ((fast, 1.0, 1.0), (slow, -1.0, gain)):
            projection = np.conj(state[0]) * sampled[0] + np.conj(state[1]) * sampled[1]
            padded = np.concatenate([np.zeros(pad, dtype=complex), projection, np.zeros(pad, dtype=complex)])
            moved = resample(padded, pad + index + sign * shift)
            received = [part + scale * state[row] * moved for row, part in enumerate(received)]
        return received

    # ADC codes: loss of signal leaves the receiver's own noise, or zeros with "noise" false
    def codes(self, codes, noise_lsb):
        for event in self.of_type("los"):
            first = self.sample_at(event["at"])
            last = first + int(2 * event["symbols"])
            scale = noise_lsb if event.get("noise", True) else 0.0
            for lane in codes:
                count = len(lane[first:last])
                lane[first:last] = np.clip(np.round(self.rng.normal(scale=scale, size=count)), -128, 127)
            event.update(sample=first, sample_end=last)
        return codes

    # Placed events for the testbench, one "key value" per line with the event's index
    def write(self, path):
        with open(path, "w") as handle:
            for number, event in enumerate(self.events):
                handle.write(f"at{number} {int(event['at'])}\n")
                if "sample_end" in event:
                    end = int(np.searchsorted(self.valid_before, -(-event["sample_end"] // self.ns)))
                    handle.write(f"end{number} {end}\n")
                for key in ("block", "lane", "tx_symbol"):
                    if key in event:
                        handle.write(f"{key}{number} {int(event[key])}\n")
