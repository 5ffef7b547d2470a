#!/usr/bin/env python3
"""Stimulus and expected results for the tg_frm testbench, from the framing specification."""
import argparse
import os
import random

BLOCKS = 64
SEED_X = 0x0001
SEED_Y = 0x7ACE
LEVEL = 512
HUNT_LEN = 16


def known_bits(seed, nsym):
    s, bits = seed, []
    for _ in range(2 * nsym + 126):
        b = ((s >> 14) ^ (s >> 13)) & 1
        s = ((s << 1) & 0x7FFF) | b
        bits.append(b)
    header = [(bits[2 * k], bits[2 * k + 1]) for k in range(nsym)]
    pilots = [(bits[2 * nsym + 2 * j], bits[2 * nsym + 2 * j + 1]) for j in range(63)]
    return header, pilots


def qpsk(b0, b1):
    return (-LEVEL if b0 else LEVEL, -LEVEL if b1 else LEVEL)


def sat_neg(v):
    return 2047 if v == -2048 else -v


def rotate(sym, turns):
    """sym * j^(-turns)"""
    i, q = sym
    turns %= 4
    if turns == 0:
        return (i, q)
    if turns == 1:
        return (q, sat_neg(i))
    if turns == 2:
        return (sat_neg(i), sat_neg(q))
    return (sat_neg(q), i)


def quad(sym):
    si = 1 if sym[0] < 0 else 0
    sq = 1 if sym[1] < 0 else 0
    return (sq << 1) | (si ^ sq)


def known_quad(bits):
    b0, b1 = bits
    return (b1 << 1) | (b0 ^ b1)


def pack(sym):
    return ((sym[1] & 0xFFF) << 12) | (sym[0] & 0xFFF)


class Transmitter:
    """Per-polarization superframes with PRBS data."""

    def __init__(self, nsym, rng):
        self.nsym = nsym
        self.rng = rng
        self.known = {0: known_bits(SEED_X, nsym), 1: known_bits(SEED_Y, nsym)}

    def superframe(self, seed_index, header_ok=True, echo=False, copies=(), breaks=()):
        header, pilots = self.known[seed_index]
        out = []
        for k in range(self.nsym):
            if header_ok:
                out.append(qpsk(*header[k]))
            else:
                out.append(qpsk(self.rng.getrandbits(1), self.rng.getrandbits(1)))
        for j in range(1, BLOCKS):
            out.append(qpsk(*pilots[j - 1]))
            for _ in range(self.nsym - 1):
                out.append(qpsk(self.rng.getrandbits(1), self.rng.getrandbits(1)))
        # last data symbol equal to the next header's symbol 0
        if echo:
            out[-1] = qpsk(*header[0])
        # the data symbol before the known symbol of each block in copies repeats it, and before
        # each block in breaks repeats it a quarter turn off
        for j in list(copies) + list(breaks):
            known = header[0] if j == 0 else pilots[j - 1]
            turns = 1 if j in breaks else 0
            if j == 0:
                out[-1] = rotate(qpsk(*known), turns)
            elif j > 1:
                out[j * self.nsym - 1] = rotate(qpsk(*known), turns)
        return out


class Model:
    """Step model of tg_frm as specified in its unit document."""

    def __init__(self, nsym, thresh, lock_hits, loss_misses):
        self.nsym = nsym
        self.thresh = thresh
        self.hunt_len = min(nsym, HUNT_LEN)
        self.lock_hits = max(lock_hits, 1)
        self.loss_misses = max(loss_misses, 1)
        self.known = {0: known_bits(SEED_X, nsym), 1: known_bits(SEED_Y, nsym)}
        self.targets = {}
        self.before_targets = {}
        for k in (0, 1):
            hq = [known_quad(b) for b in self.known[k][0]] + [known_quad(self.known[k][1][0])]
            hd = [0] + [(hq[m] - hq[m - 1]) % 4 for m in range(1, nsym + 1)]
            before = (hq[0] - known_quad(self.known[k][1][62])) % 4
            for c in (0, 1):
                self.targets[(k, c)] = [(-v) % 4 if c else v for v in hd]
                self.before_targets[(k, c)] = (-before) % 4 if c else before
        self.qlast = {0: 0, 1: 0}
        self.diffs = {0: [], 1: []}
        self.quads = {0: [[0] * nsym, [0] * nsym], 1: [[0] * nsym, [0] * nsym]}
        self.pending = []
        self.tables = {p: self.empty_table() for p in (0, 1)}
        self.offs = [0, 0]
        self.misses = {0: 0, 1: 0}
        self.locked = False
        self.swap = 0
        self.conj = 0
        self.extra = {0: 0, 1: 0}
        self.ref_slot = 0
        self.vectors = []
        self.suspects = []
        # aligned blocks, newest first, and the offsets of the block before the oldest
        self.pipe = [None] * 5
        self.last_turns = (0, 0)
        self.agree = {0: [], 1: []}
        self.differ = {0: [], 1: []}
        self.agree_late = {0: [], 1: []}
        self.agree_early = {0: [], 1: []}
        self.started = False
        self.step_index = 0
        self.hunt_delay = 3 + (4 * nsym).bit_length() - 1
        # the vector before the first one has a window of zero differences
        self.edge = {0: None, 1: None}
        for p in (0, 1):
            self.hits(p, [0] * (2 * nsym))

    @staticmethod
    def empty_table():
        return [dict(o=0, k=0, cm=0, n=0) for _ in range(BLOCKS)]

    def hits(self, pol, window=None, steps=None):
        if window is None:
            window = self.diffs[pol][-2] + self.diffs[pol][-1]
        if steps is None:
            steps = [0] * self.nsym
        masks = {}
        scores = {}
        near = {}
        best = None
        for o in range(self.nsym):
            for k in (0, 1):
                mask = 0
                near[(o, k)] = 0
                for c in (0, 1):
                    target = self.targets[(k, c)]
                    count = sum(1 for m in range(1, self.hunt_len + 1) if window[o + m] == target[m])
                    # the check in lock also takes one missed term, or two neighbors, the pilot first
                    terms = [steps[o] == self.before_targets[(k, c)]] + \
                        [window[o + m] == target[m] for m in range(1, self.hunt_len + 1)]
                    missed = terms.count(False)
                    pairs = any(not terms[m] and not terms[m - 1] for m in range(1, len(terms)))
                    if missed <= 1 or (missed == 2 and pairs):
                        near[(o, k)] |= 1 << c
                    scaled = count * (self.nsym // self.hunt_len)
                    # the pilot before the header, one vector earlier at the same lane
                    if scaled >= self.thresh and steps[o] == self.before_targets[(k, c)]:
                        mask |= 1 << c
                        if best is None or scaled > best[0]:
                            best = (scaled, (o, k))
                        scores[(o, k, c)] = scaled
                masks[(o, k)] = mask
        masks['near'] = near
        masks['best'] = None if best is None else best[1]
        masks['best_score'] = None if best is None else best[0]
        masks['scores'] = scores
        edge = [scores[(self.nsym - 1, k, c)] for k in (0, 1) for c in (0, 1)
                if (masks[(self.nsym - 1, k)] >> c) & 1]
        masks['edge'] = max(edge) if edge else None
        # a strictly better hit at the last offset of the previous vector voids the best hit
        previous = self.edge[pol]
        self.edge[pol] = masks['edge']
        if best is not None and previous is not None and previous > best[0]:
            masks['best'] = None
        return masks

    def table_next(self, pol, slot, masks):
        e = self.tables[pol][slot]
        keep = masks[(e['o'], e['k'])] & e['cm']
        # the entry repeats only while no hit of the vector has a higher count
        if keep and masks['best'] is None:
            keep = 0
        if keep:
            own = max(masks['scores'][(e['o'], e['k'], c)] for c in (0, 1) if (keep >> c) & 1)
            keep = keep if own == masks['best_score'] else 0
        if e['n'] > 0 and keep:
            return dict(o=e['o'], k=e['k'], cm=keep, n=min(e['n'] + 1, 15))
        if masks['best'] is not None:
            o, k = masks['best']
            return dict(o=o, k=k, cm=masks[(o, k)], n=1)
        return dict(e, n=0)

    def clear(self):
        for p in (0, 1):
            self.tables[p] = self.empty_table()

    def pair_ok(self, ex, ey):
        return (ex['n'] >= self.lock_hits and ey['n'] >= self.lock_hits and ex['k'] != ey['k']
                and (ex['cm'] & ey['cm']) != 0)

    def lose(self):
        self.locked = False
        self.misses = {0: 0, 1: 0}
        self.clear()

    def decide(self, slot, masks, hunt_en, misaligned=False):
        if not hunt_en:
            self.clear()
            self.locked = False
            self.swap = self.conj = 0
            self.extra = {0: 0, 1: 0}
            self.ref_slot = 0
            self.offs = [0, 0]
            self.misses = {0: 0, 1: 0}
            return
        if masks is None:
            if self.locked and misaligned:
                self.lose()
            return
        if self.locked:
            loss = misaligned
            for p in (0, 1):
                if slot == (self.ref_slot - self.extra[p]) % 64:
                    seed = self.swap if p == 0 else 1 - self.swap
                    held = masks[p][(self.offs[p], seed)] | masks[p]['near'][(self.offs[p], seed)]
                    if (held >> self.conj) & 1:
                        self.misses[p] = 0
                    else:
                        self.misses[p] += 1
                        if self.misses[p] >= self.loss_misses:
                            loss = True
            if loss:
                self.lose()
            return
        cur = [self.table_next(p, slot, masks[p]) for p in (0, 1)]
        prev = [self.tables[p][(slot - 1) % 64] for p in (0, 1)]
        for p in (0, 1):
            self.tables[p][slot] = cur[p]
        choice = None
        if self.pair_ok(cur[0], cur[1]):
            choice = (cur[0], cur[1], 0, 0)
        elif self.pair_ok(cur[0], prev[1]):
            choice = (cur[0], prev[1], 0, 1)
        elif self.pair_ok(prev[0], cur[1]):
            choice = (prev[0], cur[1], 1, 0)
        if choice is not None:
            ex, ey, xx, xy = choice
            self.locked = True
            self.swap = ex['k']
            self.conj = 0 if (ex['cm'] & ey['cm']) & 1 else 1
            self.extra = {0: xx, 1: xy}
            self.ref_slot = slot
            self.offs = [ex['o'], ey['o']]
            self.misses = {0: 0, 1: 0}

    def offsets(self):
        return list(self.offs)

    def step(self, vec_x, vec_y, suspect, hunt_en):
        n = self.step_index
        # aligner, from the state before this step
        offsets = self.offsets()
        self.vectors.append((vec_x, vec_y))
        vx = self.vectors
        aligned = []
        for p in (0, 1):
            def lanes(i):
                return vx[i][p] if i >= 0 else [(0, 0)] * self.nsym
            if self.extra[p]:
                window = lanes(n - 2) + lanes(n - 1)
            else:
                window = lanes(n - 1) + lanes(n)
            aligned.append(window[offsets[p]:offsets[p] + self.nsym])
        if self.swap:
            aligned = [aligned[1], aligned[0]]
        if self.conj:
            aligned = [[(i, sat_neg(q)) for (i, q) in blk] for blk in aligned]
        sus_hist = self.suspects[-2:]
        al_new = dict(x=aligned[0], y=aligned[1], locked=self.locked,
                      suspect=suspect or any(sus_hist), index=(n - self.ref_slot) % 64)
        self.suspects.append(suspect)
        # pilot stage: pipe[0] is the newest aligned block and pipe[4] the one that leaves, with
        # last_turns the offsets of the block before it
        out = None
        pipe = self.pipe
        misaligned = False
        if all(blk is not None for blk in pipe):
            misaligned = pipe[0]['locked']
            u = [self.turns(blk) for blk in pipe]
            f, e, d, c, b = u
            a = self.last_turns
            hold = pipe[4]
            header = hold['index'] == 0
            newest = pipe[0]['locked']
            pair_valid = newest and pipe[1]['locked']
            trusted = True
            shifted = False
            # offsets of the symbols one late (lane 1) and one early (last lane of the block before)
            late = [self.turns(blk, lane=1) for blk in pipe[:2]]
            early = [self.turns(pipe[0], before=pipe[1]), self.turns(pipe[1], before=pipe[2])]
            for p in (0, 1):
                same = e[p] == f[p]
                agree = [pair_valid and same] + self.agree[p]
                differ = [pair_valid and not same] + self.differ[p]
                agree_late = [pair_valid and late[0][p] == late[1][p]] + self.agree_late[p]
                agree_early = [pair_valid and early[0][p] == early[1][p]] + self.agree_early[p]
                neighbor_full = sum(agree_late) == 8 or sum(agree_early) == 8
                trusted = trusted and (sum(agree) == 8 or (sum(agree) >= 6 and not neighbor_full))
                misaligned = misaligned and sum(differ) >= 6
                shifted = shifted or (newest and sum(differ) >= 6 and neighbor_full)
                if newest:
                    self.agree[p] = agree[:7]
                    self.differ[p] = differ[:7]
                    self.agree_late[p] = agree_late[:7]
                    self.agree_early[p] = agree_early[:7]
                else:
                    self.agree[p] = []
                    self.differ[p] = []
                    self.agree_late[p] = []
                    self.agree_early[p] = []
            misaligned = misaligned or shifted
            changes = [(c[p] != d[p]) + (d[p] != e[p]) + (e[p] != f[p]) for p in (0, 1)]
            clean = all(a[p] == b[p] == c[p] == d[p] == e[p] for p in (0, 1))
            clean = clean and trusted and not (changes[0] and changes[1])
            change = any(a[p] == b[p] and b[p] != c[p] and c[p] == d[p] for p in (0, 1))
            flag = (not header) and not clean
            slip = (not header) and change
            send = all(blk['locked'] for blk in pipe) and (self.started or header)
            self.started = send
            if send:
                turns = [(a[p] - b[p]) % 4 if a[p] == c[p] else 0 for p in (0, 1)]
                out = dict(x=[rotate(s, b[0]) for s in hold['x']],
                           y=[rotate(s, b[1]) for s in hold['y']],
                           suspect=hold['suspect'] or flag, header=header,
                           last=hold['index'] == 63, slip=slip, index=hold['index'],
                           xref=self.refs(0, hold['index'], turns[0]), yref=self.refs(1, hold['index'], turns[1]))
        if pipe[4] is not None:
            self.last_turns = self.turns(pipe[4])
        self.pipe = [al_new] + pipe[:4]
        # hunt decision for vector n - hunt_delay
        for p in (0, 1):
            vec = vec_x if p == 0 else vec_y
            qs = [quad(s) for s in vec]
            d = [(qs[0] - self.qlast[p]) % 4] + [(qs[i] - qs[i - 1]) % 4 for i in range(1, self.nsym)]
            self.qlast[p] = qs[-1]
            self.quads[p].append(qs)
            if not self.diffs[p]:
                self.diffs[p].append([0] * self.nsym)
            self.diffs[p].append(d)
        if n >= self.hunt_delay:
            # window for vector t is diffs of vectors t - 1 and t
            t = n - self.hunt_delay
            masks = []
            for p in (0, 1):
                saved = self.diffs[p]
                self.diffs[p] = saved[:t + 2]
                # quads[p][i + 2] is vector i
                steps = [(self.quads[p][t + 1][o] - self.quads[p][t][o]) % 4 for o in range(self.nsym)]
                masks.append(self.hits(p, steps=steps))
                self.diffs[p] = saved
            self.decide(t % 64, masks, hunt_en, misaligned)
        else:
            self.decide(0, None, hunt_en, misaligned)
        self.step_index += 1
        hyp = (self.swap << 1) | self.conj
        lanes = self.offsets()
        return out, self.locked, hyp, lanes

    def turns(self, blk, lane=0, before=None):
        """Quadrant offsets of lane 0, another lane, or the last lane of the block before."""
        res = []
        for p, key in ((0, 'x'), (1, 'y')):
            header, pilots = self.known[p]
            ref = header[0] if blk['index'] == 0 else pilots[blk['index'] - 1]
            sym = before[key][-1] if before is not None else blk[key][lane]
            res.append((quad(sym) - known_quad(ref)) % 4)
        return tuple(res)

    def refs(self, p, index, turns=0):
        """Known bits {b1, b0} per lane, a data block's pilot turned as its neighbors expect it."""
        header, pilots = self.known[p]
        value = 0
        if index == 0:
            for i, (b0, b1) in enumerate(header):
                value |= (b0 | (b1 << 1)) << (2 * i)
        else:
            q = (known_quad(pilots[index - 1]) + turns) % 4
            b1 = q >> 1
            value = ((q ^ b1) & 1) | (b1 << 1)
        return value


def channel(tx_x, tx_y, nsym, rng, opt):
    """Received streams of input polarizations X and Y."""
    n = len(tx_x)
    streams = [tx_y, tx_x] if opt.get('swap') else [tx_x, tx_y]
    delays = opt.get('delays', (0, 0))
    rx = []
    for p in (0, 1):
        d = delays[p]
        s = [(LEVEL, LEVEL)] * d + streams[p][:n - d]
        rx.append(s)
    turns0 = opt.get('turns', (0, 0))
    steps = opt.get('steps', [])
    # A quarter turn of one polarization that the phase estimator spreads across a known symbol:
    # the turn of the known symbols comes at position, the data symbols in the lead before it are
    # turned already and those in the lag after it are not yet (positions taken without delays)
    smears = opt.get('smears', [])
    prefix = opt.get('prefix', 0)
    noise = opt.get('noise', 0)
    out = []
    for p in (0, 1):
        res = []
        for i, (si, sq) in enumerate(rx[p]):
            if opt.get('conj'):
                sq = -sq
            k = turns0[p] + sum(1 for pos in steps if i >= pos)
            known = (i - prefix) % nsym == 0
            for pol, pos, lead, lag in smears:
                if pol == p:
                    k += int(i >= pos or (pos - lead <= i < pos and not known)) - int(pos < i <= pos + lag)
            si, sq = rotate((si, sq), -k)
            if noise:
                si += rng.randint(-noise, noise)
                sq += rng.randint(-noise, noise)
            res.append((si, sq))
        out.append(res)
    return out


def check_truth(nsym, sx, sy, prefix, superframes, outputs, opt):
    """Independent check of an output sequence against the transmitted symbols.

    The blocks after each output header are matched as a whole against every transmitted
    superframe, and the best one is taken, so a chance match of one short block cannot mislead.
    """
    sf = 64 * nsym
    expected_slips = (len(opt.get('steps', [])) + len(opt.get('smears', [])) + len(opt.get('bad_headers', set())) +
                      opt.get('false_slips', 0))
    slips = sum(1 for o in outputs if o['slip'])
    groups = []
    for o in outputs:
        if o['header']:
            groups.append([])
        elif groups:
            groups[-1].append(o)

    # A block may match the frame before a jump of the stream or the one after it
    starts = [prefix] + [prefix - k for k in opt.get('jump', (0, 0))[1:]]

    def block_ok(o, f):
        for start in starts:
            c = start + f * sf + o['index'] * nsym
            if c < 0 or c + nsym > len(sx):
                continue
            if ([quad(v) for v in sx[c + 1:c + nsym]] == [quad(v) for v in o['x'][1:]] and
                    [quad(v) for v in sy[c + 1:c + nsym]] == [quad(v) for v in o['y'][1:]]):
                return True
        return False

    errors = 0
    data_blocks = 0
    # Pilot bit errors as tg_demap counts them, from the output's lane 0 and reference
    if 'pilot_errors' in opt:
        seen = 0
        for o in outputs:
            if o['header']:
                continue
            for sym, ref in ((o['x'][0], o['xref']), (o['y'][0], o['yref'])):
                seen += (int(sym[0] < 0) != (ref & 1)) + (int(sym[1] < 0) != ((ref >> 1) & 1))
        errors += abs(seen - opt['pilot_errors'])
    for group in groups:
        clean = [o for o in group if not o['suspect']]
        best = max(range(superframes), key=lambda f: sum(1 for o in clean if block_ok(o, f)))
        errors += sum(1 for o in clean if not block_ok(o, best))
        data_blocks += len(group)
        for k, o in enumerate(group):
            if o['index'] != k + 1:
                errors += 1
    return dict(errors=errors, slips=slips, expected_slips=expected_slips, blocks=data_blocks)


def build_case(name, nsym, rng, opt):
    tx = Transmitter(nsym, rng)
    prefix = opt.get('prefix', 0)
    superframes = opt.get('superframes', 8)
    bad = opt.get('bad_headers', set())
    sx = [qpsk(rng.getrandbits(1), rng.getrandbits(1)) for _ in range(prefix)]
    sy = [qpsk(rng.getrandbits(1), rng.getrandbits(1)) for _ in range(prefix)]
    for f in range(superframes):
        copies = [j for j in opt.get('copies_x', ()) if j not in opt.get('copy_gaps', {}).get(f, ())]
        breaks = [j for j in opt.get('breaks_x', ()) if j not in opt.get('copy_gaps', {}).get(f, ())]
        sx += tx.superframe(0, f not in bad, opt.get('echo_x', False), copies, breaks)
        sy += tx.superframe(1, f not in bad)
    # The sent stream jumps ahead by k symbols at a position, as a protection switch does
    if 'jump' in opt:
        position, k = opt['jump']
        sx = sx[:position] + sx[position + k:] + sx[:k]
        sy = sy[:position] + sy[position + k:] + sy[:k]
    # Known symbols sent a quarter turn off, as noise would decide them
    for pol, f, block, turns in opt.get('bad_known', []):
        stream = sx if pol == 0 else sy
        position = prefix + f * 64 * nsym + block * nsym
        stream[position] = rotate(stream[position], -turns)
    # Header symbols sent a quarter turn off, one in a superframe
    for pol, f, index, turns in opt.get('bad_header_symbols', []):
        stream = sx if pol == 0 else sy
        position = prefix + f * 64 * nsym + index
        stream[position] = rotate(stream[position], -turns)
    rx = channel(sx, sy, nsym, rng, opt)
    nvec = len(rx[0]) // nsym
    thresh = opt.get('thresh', nsym)
    lock_hits = opt.get('lock_hits', 4 if nsym <= 4 else 2)
    loss_misses = opt.get('loss_misses', 2)
    model = Model(nsym, thresh, lock_hits, loss_misses)
    bubble_rate = opt.get('bubbles', 0.0)
    # Vectors that hold a header start or end get bubbles in front of them
    header_vectors = set()
    if opt.get('bubble_on_header'):
        for f in range(superframes):
            start = prefix + f * 64 * nsym
            header_vectors |= {start // nsym, (start + nsym - 1) // nsym, start // nsym + 1}
    hunt_off = opt.get('hunt_off', set())
    stim, exp = [], []
    model_outputs = []
    wrong_lanes = 0
    lock_losses = 0
    was_locked = False
    for v in range(nvec):
        vec_x = rx[0][v * nsym:(v + 1) * nsym]
        vec_y = rx[1][v * nsym:(v + 1) * nsym]
        bubbles_here = 2 if v in header_vectors else 0
        while rng.random() < bubble_rate:
            bubbles_here += 1
        for _ in range(bubbles_here):
            stim.append('0 0 1 ' + ' '.join(['0'] * (2 * nsym)))
        suspect = 1 if v in opt.get('suspect_vectors', set()) else 0
        hunt_en = 0 if v in hunt_off else 1
        out, locked, hyp, lanes = model.step(vec_x, vec_y, suspect, hunt_en)
        if out is not None:
            model_outputs.append(out)
        if locked and 'lane' in opt and lanes != [opt['lane'], opt['lane']]:
            wrong_lanes += 1
        lock_losses += was_locked and not locked
        was_locked = locked
        stim.append('1 %d %d ' % (suspect, hunt_en) + ' '.join('%x' % pack(s) for s in vec_x + vec_y))
        if out is None:
            exp.append('%d %d %d %d %d 0' % (v, int(locked), hyp, lanes[0], lanes[1]))
        else:
            fields = [v, int(locked), hyp, lanes[0], lanes[1], 1, int(out['suspect']),
                      int(out['header']), int(out['last']), int(out['slip'])]
            text = ' '.join('%d' % f for f in fields)
            text += ' %x %x' % (out['xref'], out['yref'])
            text += ' ' + ' '.join('%x' % pack(s) for s in out['x'] + out['y'])
            exp.append(text)
    truth = check_truth(nsym, sx, sy, prefix, superframes, model_outputs, opt)
    truth['errors'] += wrong_lanes
    if opt.get('hold_lock'):
        truth['errors'] += lock_losses
    if opt.get('must_lose'):
        truth['errors'] += lock_losses == 0
    return dict(name=name, truth=truth, cfg='%d %d %d' % (thresh, lock_hits, loss_misses), stim=stim, exp=exp,
                tx=(sx, sy), opt=opt)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--ns', type=int, default=8)
    ap.add_argument('--seed', type=int, default=1)
    ap.add_argument('--out', default='.')
    args = ap.parse_args()
    nsym = args.ns // 2
    rng = random.Random(args.seed)
    cases = []
    offsets = list(range(nsym)) if nsym <= 8 else sorted(rng.sample(range(nsym), 6))
    for o in offsets:
        cases.append(('offset_%d' % o, dict(prefix=o + nsym * rng.randrange(64), turns=(1, 3))))
    for swap in (0, 1):
        for conj in (0, 1):
            cases.append(('hyp_swap%d_conj%d' % (swap, conj),
                          dict(prefix=rng.randrange(64 * nsym), swap=swap, conj=conj,
                               turns=(rng.randrange(4), rng.randrange(4)))))
    cases.append(('xy_apart_y_late', dict(prefix=nsym - 1, delays=(0, 1), swap=1, conj=1)))
    cases.append(('xy_apart_x_late', dict(prefix=2 * nsym, delays=(1, 0))))
    cases.append(('xy_apart_wrap', dict(prefix=3 * nsym + nsym - 1, delays=(0, 1), turns=(2, 1))))
    cases.append(('lock_hits_6', dict(prefix=5, lock_hits=6, loss_misses=3, superframes=10)))
    cases.append(('loss_misses', dict(prefix=7, lock_hits=4, loss_misses=2, superframes=14,
                                      bad_headers={7, 9, 10})))
    sf = 64 * nsym
    cases.append(('step_ordinary', dict(prefix=3, superframes=9, steps=[6 * sf + 3 + 10 * nsym + 2])))
    cases.append(('step_last_block', dict(prefix=3, superframes=9, steps=[6 * sf + 3 + 63 * nsym + nsym - 1])))
    cases.append(('step_header', dict(prefix=3, superframes=9, steps=[7 * sf + 3 + nsym // 2])))
    cases.append(('bubbles', dict(prefix=9, bubbles=0.3, superframes=7, noise=60)))
    cases.append(('bubble_on_header', dict(prefix=nsym + 2, bubble_on_header=True, superframes=7,
                                           delays=(1, 0))))
    cases.append(('suspect_hunt_off', dict(prefix=2, superframes=14, lock_hits=4, suspect_vectors={300, 301, 420},
                                           hunt_off=set(range(5 * 64, 5 * 64 + 3)))))
    # Cases added later come last, so that the earlier ones keep their random streams: a lone
    # wrong pilot, a lone wrong header symbol 0, and two wrong known symbols in a row, inside a
    # superframe and across a header
    cases.append(('pilot_lone', dict(prefix=5, superframes=9, pilot_errors=2,
                                     bad_known=[(0, 5, 20, 1), (1, 5, 41, 3), (1, 6, 0, 1)])))
    cases.append(('pilot_pair', dict(prefix=6, superframes=9, false_slips=4,
                                     bad_known=[(0, 5, 30, 1), (0, 5, 31, 1), (1, 6, 63, 3), (1, 7, 0, 3)])))
    # Header in every lane but 0 with one mismatch allowed, where the alignment one symbol early
    # also hits. The lock must take the header's own lane in both polarizations.
    for o in range(1, nsym):
        cases.append(('best_lane_%d' % o, dict(prefix=o + nsym * rng.randrange(64), thresh=nsym - 1,
                                               lane=o, turns=(rng.randrange(4), rng.randrange(4)))))
    # The sent stream jumps by k symbols in lock: every block after the jump must be flagged
    # until the frame is found again, and the pilots must drop the lock
    for k in (1, nsym - 1, nsym, nsym + 2, 5 * nsym + 1):
        cases.append(('jump_%d' % k, dict(prefix=3, superframes=14, lock_hits=3, loss_misses=4,
                                          false_slips=200,
                                          jump=(6 * sf + 3 + rng.randrange(64 * nsym), k))))
    # The last X data symbol before every header has the quadrant of the X header, which at
    # NS = 8 repeats the header's differences one symbol early
    cases.append(('echo_x', dict(prefix=2 + nsym * rng.randrange(64), superframes=10, lock_hits=3,
                                 loss_misses=4, echo_x=True, lane=2)))
    # Quarter turns spread across a pilot by the phase estimator: the data after a pilot that has
    # turned still on the old quadrant, and the data before a pilot that has not turned yet already
    # on the new one. The blocks on both sides of the pilot must be flagged.
    cases.append(('smear_late', dict(prefix=3, superframes=9,
                                     smears=[(0, 6 * sf + 3 + 20 * nsym, 0, nsym // 2)])))
    cases.append(('smear_early', dict(prefix=3, superframes=9,
                                      smears=[(1, 6 * sf + 3 + 31 * nsym, nsym + nsym // 2, 0)])))
    # Data that turn two and a half blocks ahead of the first pilot that shows it, as a fast
    # phase ramp through the estimator's window does at NS = 8
    cases.append(('smear_ahead', dict(prefix=3, superframes=9,
                                      smears=[(1, 6 * sf + 3 + 40 * nsym, 2 * nsym + nsym // 2, 0)])))
    # One header symbol a quarter turn off in X in six superframes in a row and in Y in three, in
    # lock: the header check takes one wrong known symbol, so the frame must stay locked
    cases.append(('header_one_wrong', dict(prefix=5, superframes=12, lock_hits=3, loss_misses=2, hold_lock=True,
                                           bad_header_symbols=[(0, f, 1 + f % (nsym - 1), 1 + f % 3)
                                                               for f in range(4, 10)] +
                                           [(1, f, f % 3, 2) for f in range(6, 9)])))
    # The data symbol before every known X symbol repeats it, but a quarter turn off before every
    # eighth pilot. At NS = 8 the alignment one symbol early then ties with the header in every
    # superframe and wins the hunt, and its lane 0 agrees on seven of every eight pairs while the
    # pilots in lane 1 agree on all: no block may leave unflagged with wrong data. In the second
    # case blocks 19 to 30 of superframe 9 end in random data, and there the lock must fall at NS = 8.
    breaks = list(range(4, 64, 8))
    copies = [0] + [j for j in range(2, 64) if j not in breaks]
    cases.append(('copy_early_x', dict(prefix=2 + 17 * nsym, superframes=16, lock_hits=3, loss_misses=4,
                                       false_slips=500, copies_x=copies, breaks_x=breaks)))
    cases.append(('copy_early_x_loss', dict(prefix=2 + 17 * nsym, superframes=16, lock_hits=3, loss_misses=4,
                                            false_slips=500, copies_x=copies, breaks_x=breaks,
                                            copy_gaps={9: range(20, 32)}, must_lose=nsym == 4)))
    os.makedirs(args.out, exist_ok=True)
    names = []
    for name, opt in cases:
        case = build_case(name, nsym, rng, opt)
        names.append(name)
        with open(os.path.join(args.out, 'frm_%s.stim' % name), 'w') as f:
            f.write(case['cfg'] + '\n')
            f.write('\n'.join(case['stim']) + '\n')
        with open(os.path.join(args.out, 'frm_%s.exp' % name), 'w') as f:
            f.write('\n'.join(case['exp']) + '\n')
        truth = case['truth']
        with open(os.path.join(args.out, 'frm_%s.truth' % name), 'w') as f:
            f.write('%d %d %d %d\n' % (truth['errors'], truth['slips'], truth['expected_slips'],
                                       truth['blocks']))
    with open(os.path.join(args.out, 'frm_cases.txt'), 'w') as f:
        f.write('\n'.join(names) + '\n')


if __name__ == '__main__':
    main()
