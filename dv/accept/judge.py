#!/usr/bin/env python3
# Acceptance figures: one result file per run, and the verdict of each target over its runs
import argparse
import json
import os
import sys

import numpy as np
from scipy.special import erfcinv

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))
import channel as generator  # noqa: E402
import framing  # noqa: E402

BLOCKS = framing.BLOCKS

# Targets at NS = 128. Cycle bounds keep their length in symbols at a smaller NS.
Q_MARGIN_DB = 0.5
ACQUIRE_CYCLES = 60000
LOS_CYCLES = 10000
STEP_SYMBOLS = 128
STEP_HORIZON = 512
STEP_SHARE = 0.95
SOURCE_LOSSES = 1
SWEEP_CASES = 40
STEPS_PER_RUN = 20

# DEMAP_CFG.LLR_SCALE of every acceptance run, the scale of the link tests
LLR_SCALE = 128

# A superframe takes 64 valid cycles, and the ADC drops valid once in 1,024 cycles
SUPERFRAME_CYCLES = 64 * 1024 / 1023

# Complete superframes that a separated sweep case must deliver in its last 2,048 cycles, of 32
SWEEP_WINDOW = 2048
SWEEP_SUPERFRAMES = 16

# A quarter turn leaves about half of a block's bits wrong, noise at these SNRs a few in 1,000.
# At NS = 8 a block holds three data symbols per polarization, and two 16QAM symbols in noise can
# already put a quarter of its bits wrong, so the bit share only counts in blocks of at least
# DAMAGED_SYMBOLS symbols. A block whose symbols decide as a turned copy of the sent ones counts
# at every size, as in the testbench scoreboard.
ROTATED_SHARE = 0.25
DAMAGED_SYMBOLS = 16
TURNED_SHARE = 0.75
SOURCE_SHARE = 0.10
GAP_CYCLES = 16

# Unflagged bits that a superframe needs before the search over every transmitted superframe
# may match it
SEARCH_BITS = 64
TARGET_ORDER = ("q", "acquire", "sweep", "slips", "los")


def key_values(path):
    values = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                parts = line.split(None, 1)
                if len(parts) == 2:
                    values[parts[0]] = parts[1].strip()
    return values


def q_db(ber):
    return float(20 * np.log10(np.sqrt(2) * erfcinv(2 * ber)))


class Run:
    def __init__(self, folder):
        with open(os.path.join(folder, "channel.json")) as handle:
            self.channel = json.load(handle)
        self.ns = int(self.channel["ns"])
        self.nsym = self.ns // 2
        self.frame = framing.Superframe(self.nsym)
        self.bps = framing.bits_per_symbol(self.channel["mode"])
        self.result = key_values(os.path.join(folder, "accept.txt"))
        self.events = key_values(os.path.join(folder, "events.txt"))
        packed = np.fromfile(os.path.join(folder, "payload.bin"), dtype=np.uint8)
        packed = packed.reshape(-1, BLOCKS - 1, self.nsym - 1, 2)
        self.payload = (packed[..., None] >> np.arange(self.bps)) & 1
        width = (self.nsym - 1) * 4
        record = np.dtype([("cycle", "<u8"), ("flags", "u1"), ("data", "u1", (width,))])
        self.beats = np.fromfile(os.path.join(folder, "beats.bin"), dtype=record)
        self.superframes = []
        self.complete = []
        self.problems = []
        self.unmatched = 0
        self.match()

    # Payload bits of symbols turned by a quarter (times j), I' = -Q and Q' = I
    def quarter_turn(self, values):
        if self.bps == 4:
            return ((~values >> 2) & 1) | (((values >> 3) & 1) << 1) | ((values & 1) << 2) | (((values >> 1) & 1) << 3)
        return ((~values >> 1) & 1) | ((values & 1) << 1)

    def symbol_values(self, bits):
        return (bits.astype(np.int64) << np.arange(self.bps)).sum(axis=-1)

    # Decided bits and zero LLRs of every beat: [beat, symbol, pol, bit]
    def decide(self, data):
        fields = data.reshape(len(data), self.nsym - 1, 2, 2).astype(np.uint16)
        fields = fields[..., 0] | (fields[..., 1] << 8)
        nibbles = (fields[..., None] >> (4 * np.arange(self.bps))) & 0xF
        return (nibbles >= 8).astype(np.uint8), nibbles == 0

    def errors(self, bits, zeros, index):
        return (bits != self.payload[index]) | zeros

    # Share of wrong unflagged bits of each polarization against its best transmitted superframe
    def polarization_shares(self, beats):
        bits, zeros = self.decide(self.beats["data"][beats])
        clean = (self.beats["flags"][beats] & 1) == 0
        wrong = (bits[None] != self.payload) | zeros[None]
        return wrong[:, clean].mean(axis=(1, 2, 4)).min(axis=0)

    # Transmitted data blocks that could have been delivered between two cycles: the span of the
    # matched superframes, and the whole superframe periods after it and before it. The superframe
    # in progress at TRACK cannot leave and the chain's latency delays the first one that can, so
    # two periods before the span are not counted.
    def possible_blocks(self, after, end):
        window = [sf for sf in self.superframes if sf["end"] >= after]
        if not window:
            return max(0, int((end - after) / SUPERFRAME_CYCLES) - 2) * (BLOCKS - 1)
        span = window[-1]["index"] - window[0]["index"] + 1
        span += max(0, int((window[0]["end"] - after) / SUPERFRAME_CYCLES) - 2)
        span += int((end - window[-1]["end"]) / SUPERFRAME_CYCLES)
        return span * (BLOCKS - 1)

    # Every complete superframe against the transmitted ones, the next one first
    def match(self):
        bits, zeros = self.decide(self.beats["data"])
        flagged = (self.beats["flags"] & 1) != 0
        ends = np.flatnonzero(self.beats["flags"] & 2)
        start = 0
        expected = -1
        previous_end = None
        for end in ends:
            beats = slice(start, end + 1)
            first, count = start, end + 1 - start
            start = end + 1
            if previous_end is not None and self.beats["cycle"][first] - self.beats["cycle"][previous_end] > GAP_CYCLES:
                expected = -1
            previous_end = end
            if count != BLOCKS - 1:
                if not flagged[end]:
                    self.problems.append(f"superframe of {count} beats ending at cycle {self.beats['cycle'][end]} "
                                         "is closed without tuser")
                expected = -1
                continue
            clean = ~flagged[beats]
            if not clean.any():
                expected = expected + 1 if expected >= 0 else -1
                continue
            self.complete.append((int(self.beats["cycle"][end]), beats))
            best, best_share = expected, 1.0
            if 0 <= expected < len(self.payload):
                best_share = self.errors(bits[beats], zeros[beats], expected)[clean].mean()
            if best_share > SOURCE_SHARE:
                wrong = (bits[beats][None] != self.payload) | zeros[beats][None]
                shares = wrong[:, clean].mean(axis=(1, 2, 3, 4))
                best = int(np.argmin(shares))
                best_share = shares[best]
                # Among some 1,600 superframes a dozen bits match one of them by chance
                if clean.sum() * (self.nsym - 1) * 2 * self.bps < SEARCH_BITS:
                    best_share = 1.0
            if best_share > SOURCE_SHARE:
                self.unmatched += 1
                expected = -1
                continue
            if expected >= 0 and best != expected:
                self.problems.append(f"superframe ending at cycle {self.beats['cycle'][end]} is transmitted "
                                     f"superframe {best}, expected {expected}")
            expected = best + 1
            wrong = self.errors(bits[beats], zeros[beats], best)
            decided = self.symbol_values(bits[beats])
            sent = self.symbol_values(self.payload[best])
            turned = []
            for _ in range(3):
                sent = self.quarter_turn(sent)
                turned.append((decided == sent).sum(axis=1))
            self.superframes.append({
                "turned": np.max(turned, axis=0),
                "index": best,
                "end": int(self.beats["cycle"][end]),
                "flagged": flagged[beats],
                "wrong": wrong.any(axis=3),
                "errors": wrong.sum(axis=(1, 3)),
            })

    # Phase bound as seen at the ports: no unflagged block with a rotated quadrant
    def rotated_blocks(self):
        count = 0
        symbols = self.nsym - 1
        for sf in self.superframes:
            rotated = sf["turned"] >= TURNED_SHARE * symbols
            if symbols >= DAMAGED_SYMBOLS:
                rotated |= sf["errors"] / (symbols * self.bps) > ROTATED_SHARE
            count += int(np.sum(rotated & ~sf["flagged"][:, None]))
        return count

    def invariants(self, unmatched_allowed=False):
        problems = list(self.problems[:3])
        if self.unmatched and not unmatched_allowed:
            problems.append(f"{self.unmatched} complete superframes match no transmitted one")
        rotated = self.rotated_blocks()
        if rotated:
            problems.append(f"{rotated} unflagged blocks with a rotated quadrant")
        return problems

    def bit_errors(self, after):
        blocks = errors = 0
        for sf in self.superframes:
            if sf["end"] < after:
                continue
            clean = ~sf["flagged"]
            blocks += int(clean.sum())
            errors += int(sf["errors"][clean].sum())
        return blocks * (self.nsym - 1) * 2 * self.bps, errors, blocks

    # Step k: delivered right, unflagged, on every data symbol of its polarization from
    # STEP_SYMBOLS to STEP_HORIZON symbols after it
    def step_corrected(self, number):
        pol = "xy".index(self.channel["events"][number]["pol"])
        first_symbol = int(self.channel["frame_offset"]) - generator.GUARD_SYMBOLS
        stream = first_symbol + int(float(self.events[f"tx_symbol{number}"]))
        by_index = {sf["index"]: sf for sf in self.superframes}
        for distance in range(STEP_SYMBOLS, STEP_HORIZON):
            position = stream + distance
            index = position // self.frame.length - int(self.channel["first_superframe"])
            block, lane = divmod(position % self.frame.length, self.nsym)
            if block == 0 or lane == 0:
                continue
            sf = by_index.get(index)
            if sf is None or sf["flagged"][block - 1] or sf["wrong"][block - 1, lane - 1, pol]:
                return False
        return True


# Unflagged blocks that a Q-factor must be taken over: the model's own unflagged share of the
# possible blocks, less three standard deviations and three blocks. A wrongly decided pilot flags
# two blocks, so the flagged count is twice a Poisson count and its variance twice its mean.
def unflagged_needed(model, run, possible):
    model_blocks = int(float(model["superframes"])) * (BLOCKS - 1)
    model_clean = int(float(model["bits"])) // ((run.nsym - 1) * 2 * run.bps)
    expected = possible * max(0, model_blocks - model_clean) / max(1, model_blocks)
    return max(0, int(np.floor(possible - expected - 3 * np.sqrt(2 * expected) - 3)))


SWEEP_REASONS = {
    "lost": "source loss",
    "no-track": "acquisition failure (no TRACK), so the case is not counted",
    "no-payload": f"TRACK, but no source loss and fewer than {SWEEP_SUPERFRAMES} complete superframes with both "
                  f"polarizations right in the last {SWEEP_WINDOW} cycles, so the case is not counted",
}


# Separated, source loss (one polarization delivers its own payload and the other does not), no
# TRACK, or neither of the first two in the last cycles of the run
def sweep_outcome(run, track, end):
    if not track:
        return "no-track", "no TRACK"
    window = [run.polarization_shares(beats) <= SOURCE_SHARE for cycle, beats in run.complete if cycle >= end - SWEEP_WINDOW]
    both = sum(bool(right.all()) for right in window)
    one = sum(int(right.sum()) == 1 for right in window)
    note = (f"TRACK at cycle {track}, {len(window)} complete superframes in the last {SWEEP_WINDOW} cycles, "
            f"{both} with both polarizations right and {one} with one")
    if one:
        return "lost", note
    if both >= SWEEP_SUPERFRAMES and both == len(window):
        return "separated", note
    return "no-payload", note


STEPS = ("generator", "model", "design", "bittrue")


# Name, exit status, wall seconds and peak KB of every step that steps.txt records. The timer
# reports a step killed by a signal with status 0 after a line of its own, so that line counts.
def read_steps(folder):
    steps = {}
    signal = None
    path = os.path.join(folder, "steps.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                parts = line.split()
                if line.startswith("Command terminated by signal"):
                    signal = parts[-1]
                elif parts and parts[0] in STEPS:
                    steps[parts[0]] = ([f"signal{signal}"] + parts[2:]) if signal else parts[1:]
                    signal = None
    return steps


def step_problems(steps):
    problems = []
    for name in STEPS:
        fields = steps.get(name)
        if fields is None:
            problems.append(f"{name} step did not run")
        elif fields == ["none"]:
            problems.append(f"{name} step has no command")
        elif fields[0] != "0":
            problems.append(f"{name} step exit status {fields[0]}, see run.log")
    return problems


# Cycles simulated and the testbench's own rate, from its closing line
def simulation_rate(folder):
    path = os.path.join(folder, "run.log")
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("rate: "):
                words = line.split()
                return int(words[1]), float(words[4]), float(words[6])
    return None


# Sequencer state at a cycle from the testbench's state list, None when the list does not reach it
def state_at(folder, cycle):
    path = os.path.join(folder, "run.log")
    if not os.path.exists(path):
        return None
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("link: states after cycle "):
                state = None
                for word in line.split(":", 2)[2].split():
                    if word == "...":
                        return None
                    name, entered = word.split("@")
                    if int(entered) > cycle:
                        return state
                    state = name
                return state
    return None


# Bit-true comparison: symbols compared and how many differ
def bittrue_problems(folder):
    values = key_values(os.path.join(folder, "bittrue.txt"))
    if "symbols" not in values or "mismatches" not in values:
        return ["no bit-true comparison result"]
    if int(values["symbols"]) == 0:
        return ["bit-true comparison covered no symbol"]
    if int(values["mismatches"]):
        return [f"bit-true model differs on {values['mismatches']} of {values['symbols']} symbols, "
                f"first at cycle {values.get('first_cycle', '?')}"]
    return []


def judge(args):
    scale = 128 // args.ns
    steps = read_steps(args.folder)
    lines = {"run": args.name, "target": args.target, "ns": args.ns}
    problems = step_problems(steps)
    figure_problems = []
    if "bittrue" in steps and steps["bittrue"] != ["none"]:
        problems += bittrue_problems(args.folder)
    try:
        run = Run(args.folder)
        result = run.result
        track = int(result.get("track", 0))
        model = key_values(os.path.join(args.folder, "model.txt"))
        problems += run.invariants(unmatched_allowed=args.target == "sweep")
        llr_scale = int(result.get("llr_scale", -1))
        if llr_scale != LLR_SCALE:
            problems.append(f"design LLR scale {llr_scale}, not {LLR_SCALE}")
        if model and int(float(model.get("llr_scale", -1))) != llr_scale:
            problems.append(f"model erases at LLR scale {model.get('llr_scale')}, the design runs at {llr_scale}")
        first_beat = int(result.get("first_beat", 0))
        if first_beat and (not track or first_beat < track):
            problems.append(f"first beat at cycle {first_beat}, before TRACK")
        if args.target == "q":
            after = max(track, int(0.25 * int(run.channel["cycles"])))
            bits, errors, blocks = run.bit_errors(after)
            model_ber = float(model.get("bit_errors", 0)) / max(1.0, float(model.get("bits", 0)))
            checks = (("no model result", not model), ("model BER 0 or above 0.1", not 0 < model_ber < 0.1),
                      ("no TRACK", not track), ("no delivered bits", not bits), ("no bit errors", not errors))
            missing = [text for text, absent in checks if absent]
            lines.update(figure="none", limit=f"within {Q_MARGIN_DB} dB of the model", unit="dB")
            if missing:
                figure_problems.append("Q not measurable: " + ", ".join(missing))
            else:
                design = q_db(errors / bits)
                reference = float(model["q_ber_db"])
                possible = run.possible_blocks(after, int(result["end"]))
                needed = unflagged_needed(model, run, possible)
                lines.update(figure=f"{design - reference:+.2f}", unflagged=f"{blocks}/{possible}", unflagged_needed=needed,
                             note=f"design Q {design:.2f} dB ({errors} errors in {bits} bits), model Q {reference:.2f} dB, "
                                  f"{blocks} of {possible} blocks unflagged, {needed} needed")
                if abs(design - reference) > Q_MARGIN_DB:
                    figure_problems.append("Q outside the margin")
                if blocks < needed:
                    figure_problems.append(f"Q over too few unflagged blocks ({blocks} of {possible}, {needed} needed)")
        elif args.target == "acquire":
            limit = ACQUIRE_CYCLES * scale
            figure = track - int(result["enable"]) if track else None
            lines.update(figure=figure if figure is not None else "none", limit=limit, unit="cycles")
            if figure is None:
                figure_problems.append(f"no TRACK in the {run.channel['cycles']} cycles simulated")
            elif figure > limit:
                figure_problems.append("acquisition too slow")
        elif args.target == "sweep":
            outcome, note = sweep_outcome(run, track, int(result["end"]))
            lines.update(figure=outcome, limit="source loss in at most 1 of 40", unit="",
                         note=f"{note}, Y restarts {result.get('y_restarts')}")
            if outcome != "separated":
                figure_problems.append(SWEEP_REASONS[outcome])
        elif args.target == "slips":
            count = sum(event["type"] == "phase_step" for event in run.channel["events"])
            logged = sum(f"tx_symbol{number}" in run.events for number in range(count))
            if count != STEPS_PER_RUN or logged != count:
                problems.append(f"{count} phase steps in the case and {logged} in the stimulus, {STEPS_PER_RUN} expected")
            corrected = sum(f"tx_symbol{number}" in run.events and run.step_corrected(number) for number in range(count))
            lines.update(figure=f"{corrected}/{count}", limit="95% of the steps", unit="steps corrected")
            if corrected < STEP_SHARE * count:
                figure_problems.append("fewer than 95% of this run's steps corrected")
        elif args.target == "los":
            limit = LOS_CYCLES * scale
            event = int(result["event"])
            back = int(result["back"])
            track_back = int(result["track_back"])
            figure = track_back - back if track_back else None
            colds = int(result["colds_between"])
            holds = int(result["los_holds"])
            before = state_at(args.folder, event)
            lines.update(figure=figure if figure is not None else "none", limit=limit, unit="cycles",
                         note=f"state {before} as the signal was lost, {holds} LOS_HOLD and {colds} cold starts "
                              "between the loss and TRACK")
            # A link that first locks after the loss would time a cold acquisition, not a warm restart
            if not track or track >= event or before != "TRACK":
                figure_problems.append("not in TRACK when the signal was lost")
            if figure is None or figure > limit or colds or not holds:
                figure_problems.append("no warm restart to TRACK within the bound")
        if model:
            lines["model"] = (f"BER {model.get('bit_errors')}/{model.get('bits')}, "
                              f"Q {model.get('q_ber_db')} dB, suspect blocks {model.get('suspect_blocks')}")
    except (OSError, ValueError, KeyError, IndexError) as error:
        figure_problems.append(f"result not readable: {error!r}")
        lines.setdefault("figure", "none")
    rate = simulation_rate(args.folder)
    if rate:
        lines.update(cycles=rate[0], sim_s=f"{rate[1]:.1f}", rate=f"{rate[2]:.0f}")
    for name in STEPS:
        fields = steps.get(name, [])
        if len(fields) >= 3:
            lines[f"{name}_s"] = fields[1]
            lines[f"{name}_kb"] = fields[2]
    lines["figure_verdict"] = "FAIL" if figure_problems else "PASS"
    lines["checks"] = "FAIL" if problems else "PASS"
    problems = figure_problems + problems
    lines["verdict"] = "FAIL" if problems else "PASS"
    lines["reason"] = "; ".join(problems) if problems else "-"
    temporary = args.result + ".tmp"
    with open(temporary, "w") as handle:
        for key, value in lines.items():
            handle.write(f"{key} {value}\n")
    os.replace(temporary, args.result)
    print(f"{args.name}: {lines.get('figure')} {lines.get('unit', '')} (target {lines.get('limit')}) "
          f"figure {lines['figure_verdict']}, run {lines['verdict']}")


def summary(args):
    runs = {}
    for path in args.results:
        name = os.path.basename(path).rsplit(".", 1)[0]
        values = key_values(path)
        if values.get("verdict") not in ("PASS", "FAIL") or "figure" not in values:
            values = {"target": args.targets.get(name, "?"), "figure": "none", "verdict": "FAIL",
                      "figure_verdict": "FAIL", "checks": "FAIL", "reason": "result missing or unreadable"}
        runs[name] = values
    failed = False
    cycles = seconds = 0.0
    print(f"Acceptance at NS = {args.ns}" + ("" if args.ns == 128 else " (not product figures)"))
    for target in TARGET_ORDER:
        members = {name: values for name, values in runs.items() if args.targets.get(name) == target}
        if not members:
            continue
        print(f"\n{'run':16s} {'figure':>10s}  {'target':32s} {'figure':6s} {'checks':6s} {'cycles/s':>8s}")
        for name, values in members.items():
            print(f"{name:16s} {values['figure']:>10s}  {values.get('limit', '-'):32s} "
                  f"{values.get('figure_verdict', 'FAIL'):6s} {values.get('checks', 'FAIL'):6s} {values.get('rate', '-'):>8s}"
                  + ("" if values["verdict"] == "PASS" else f"  {values.get('reason', '')}"))
            if "cycles" in values and "sim_s" in values:
                cycles += float(values["cycles"])
                seconds += float(values["sim_s"])
        figures = all(values.get("figure_verdict") == "PASS" for values in members.values())
        if target == "sweep":
            outcomes = [values["figure"] for values in members.values()]
            losses, separated, no_track = (outcomes.count(name) for name in ("lost", "separated", "no-track"))
            other = len(outcomes) - losses - separated - no_track
            figures = losses <= SOURCE_LOSSES and losses + separated == len(outcomes)
            line = (f"source loss in {losses} of {len(outcomes)} cases, target at most {SOURCE_LOSSES} of {SWEEP_CASES}; "
                    f"not counted, so failed: {no_track} acquisition failures, {other} runs with neither outcome")
        elif target == "slips":
            corrected = steps = 0
            for values in members.values():
                done, total = values["figure"].split("/") if "/" in values["figure"] else ("0", STEPS_PER_RUN)
                corrected, steps = corrected + int(done), steps + int(total)
            figures = steps == STEPS_PER_RUN * len(members) and corrected >= STEP_SHARE * steps
            line = f"{corrected} of {steps} steps corrected within {STEP_SYMBOLS} symbols, target 95%"
        else:
            passed = sum(values.get("figure_verdict") == "PASS" for values in members.values())
            line = f"figure met in {passed} of {len(members)} runs"
        clean = sum(values.get("checks") == "PASS" for values in members.values())
        verdict = figures and clean == len(members)
        failed = failed or not verdict
        print(f"{target}: {line}; other checks passed in {clean} of {len(members)} runs: {'PASS' if verdict else 'FAIL'}")
    if seconds:
        print(f"\nsimulated {cycles:.0f} cycles in {seconds:.0f} s of testbench time, {cycles / seconds:.0f} cycles/s")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("run")
    one.add_argument("folder")
    one.add_argument("result")
    one.add_argument("--name", required=True)
    one.add_argument("--target", required=True)
    one.add_argument("--ns", type=int, required=True)
    table = sub.add_parser("summary")
    table.add_argument("results", nargs="+")
    table.add_argument("--ns", type=int, required=True)
    table.add_argument("--table", default=os.path.join(ROOT, "dv", "tests", "cases", "accept_runs.tsv"))
    args = parser.parse_args()
    if args.command == "run":
        judge(args)
        return 0
    args.targets = {}
    with open(args.table) as handle:
        for line in handle:
            fields = [field.strip() for field in line.split("#", 1)[0].split("|")]
            if len(fields) >= 2:
                args.targets[fields[0]] = fields[1]
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
