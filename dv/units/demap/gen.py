#!/usr/bin/env python3
"""Blocks and NumPy references for the tg_demap testbench, from the framing and unit specifications."""
import argparse
import math
import os

import numpy as np

A = 512
QA = 229


def llr_metrics(y, mode):
    y = y.astype(np.int64)
    if mode == 0:
        return [y, None]
    g = np.where(y > 2 * QA, 2 * (y - QA), np.where(y < -2 * QA, 2 * (y + QA), y))
    r = np.abs(y) - 2 * QA
    return [g, r]


def llr(metric, scale):
    v = np.floor((metric * scale + 2048) / 4096).astype(np.int64)
    return np.clip(v, -7, 7)


def beat_of(block_x, block_y, mode, scale, nsym):
    """block_* are complex int arrays of NSYM lanes; returns the packed tdata as an int."""
    value = 0
    for s in range(nsym - 1):
        for pol, blk in ((0, block_x), (1, block_y)):
            i, q = int(blk[s + 1].real), int(blk[s + 1].imag)
            if mode == 0:
                fields = [llr(np.array([i]), scale)[0], llr(np.array([q]), scale)[0], 0, 0]
            else:
                gi, ri = llr_metrics(np.array([i]), 1)
                gq, rq = llr_metrics(np.array([q]), 1)
                fields = [llr(gi, scale)[0], llr(ri, scale)[0], llr(gq, scale)[0], llr(rq, scale)[0]]
            word = 0
            for k, f in enumerate(fields):
                word |= (int(f) & 0xF) << (4 * k)
            value |= word << (s * 32 + pol * 16)
    return value


def log2_unit(x):
    x = int(x)
    if x <= 0:
        return 0
    p = x.bit_length() - 1
    padded = x << 8
    f = (padded >> p) & 0xFF
    return 256 * p + min(255, round(256 * math.log2(1 + f / 256)))


def to_db(la, lb):
    v = ((la - lb) * 3083 + 512) >> 10
    return max(-32768, min(32767, v))


def monitor(blocks, mode, win_log2, nsym):
    """Integer monitor model over data blocks; returns a list of (snr, q, evm)."""
    w = min(win_log2, 16)
    per = 1 << w
    results = []
    lanes = nsym // 2
    acc = None
    count = 0
    for bx, by in blocks:
        comps = []
        for lane in range(1, lanes + 1):
            comps += [int(bx[lane].real), int(bx[lane].imag), int(by[lane].real), int(by[lane].imag)]
        c = np.array(comps, dtype=np.int64)
        mag = np.abs(c)
        if mode == 0:
            level = np.full_like(c, A)
            fold = mag
        else:
            level = np.where(mag >= 2 * QA, 3 * QA, QA)
            fold = np.where(mag >= 2 * QA, mag - 2 * QA, 2 * QA - mag)
        z = np.where(c < 0, -level, level)
        e = c - z
        sums = np.array([np.sum(z * z), np.sum(e * e), np.sum(c * c), np.sum(fold), np.sum(fold * fold)],
                        dtype=np.int64)
        acc = sums if acc is None else acc + sums
        count += 1
        if count == per:
            p_sum, e_sum, y_sum, s1, s2 = [int(v) for v in acc]
            log_nc = int(math.log2(nsym)) + 1 + w
            mean = (s1 << (8 - log_nc)) if log_nc < 8 else (s1 >> (log_nc - 8))
            second = (s2 << (16 - log_nc)) if log_nc < 16 else (s2 >> (log_nc - 16))
            mean &= (1 << 20) - 1
            second &= (1 << 40) - 1
            msq = mean * mean
            var = second - msq if second > msq else 1
            results.append((to_db(log2_unit(p_sum), log2_unit(e_sum)),
                            to_db(log2_unit(msq), log2_unit(var)),
                            to_db(log2_unit(e_sum), log2_unit(y_sum)),
                            10 * math.log10(p_sum / max(e_sum, 1)),
                            20 * math.log10(max(mean, 1) / math.sqrt(var))))
            acc = None
            count = 0
    return results


def known_bits(seed, nsym):
    s, bits = seed, []
    for _ in range(2 * nsym + 126):
        b = ((s >> 14) ^ (s >> 13)) & 1
        s = ((s << 1) & 0x7FFF) | b
        bits.append(b)
    header = [(bits[2 * k], bits[2 * k + 1]) for k in range(nsym)]
    pilots = [(bits[2 * nsym + 2 * j], bits[2 * nsym + 2 * j + 1]) for j in range(63)]
    return header, pilots


def make_case(name, nsym, rng, mode, scale, win_log2, superframes, snr_db, extremes, outdir,
              bit_flips=0.0):
    known = [known_bits(0x02E3, nsym), known_bits(0x0FBB, nsym)]
    levels = [-3 * QA, -QA, QA, 3 * QA] if mode else [-A, A]
    sigma = (A if mode == 0 else math.sqrt(10) * QA) / math.sqrt(2) / (10 ** (snr_db / 20))
    lines = []
    beats = []
    data_blocks = []
    edge_values = [-2048, 2047, 0, -1, 1, 458, -458, 459, -459, 229, -229, 686, -687]
    for f in range(superframes):
        for j in range(64):
            refs = []
            blocks = []
            for pol in range(2):
                header, pilots = known[pol]
                if j == 0:
                    sym_bits = header
                else:
                    sym_bits = [pilots[j - 1]] + [(0, 0)] * (nsym - 1)
                ref = 0
                for lane, (b0, b1) in enumerate(sym_bits if j == 0 else sym_bits[:1]):
                    ref |= (b0 | (b1 << 1)) << (2 * lane)
                refs.append(ref)
                blk = np.zeros(nsym, dtype=complex)
                for lane in range(nsym):
                    if j == 0 or lane == 0:
                        b0, b1 = sym_bits[lane] if j == 0 else sym_bits[0]
                        if rng.random() < bit_flips:
                            b0 ^= 1
                        ideal = complex(-A if b0 else A, -A if b1 else A)
                    else:
                        ideal = complex(rng.choice(levels), rng.choice(levels))
                    noisy = ideal + complex(rng.normal(0, sigma), rng.normal(0, sigma))
                    i = int(np.clip(np.round(noisy.real), -2048, 2047))
                    q = int(np.clip(np.round(noisy.imag), -2048, 2047))
                    if extremes and j > 0 and lane > 0 and rng.random() < 0.15:
                        i = int(rng.choice(edge_values))
                        q = int(rng.choice(edge_values))
                    blk[lane] = complex(i, q)
                blocks.append(blk)
            bx, by = blocks
            header_err = 0
            pilot_err = 0
            for pol, blk in enumerate(blocks):
                for lane in range(nsym if j == 0 else 1):
                    b0 = 1 if blk[lane].real < 0 else 0
                    b1 = 1 if blk[lane].imag < 0 else 0
                    r = (refs[pol] >> (2 * lane)) & 3
                    e = (b0 ^ (r & 1)) + (b1 ^ (r >> 1))
                    if j == 0:
                        header_err += e
                    else:
                        pilot_err += e
            suspect = 1 if rng.random() < 0.05 else 0
            lanes_txt = ' '.join('%x' % (((int(v.imag) & 0xFFF) << 12) | (int(v.real) & 0xFFF))
                                 for v in list(bx) + list(by))
            lines.append('%d %d %d %x %x %d %d %s' % (int(j == 0), int(j == 63), suspect, refs[0], refs[1],
                                                     min(header_err, 255), pilot_err, lanes_txt))
            if j > 0:
                beats.append('%x %d %d' % (beat_of(bx, by, mode, scale, nsym), int(j == 63), suspect))
                data_blocks.append((bx, by))
    mon = monitor(data_blocks, mode, win_log2, nsym)
    with open(os.path.join(outdir, 'demap_%s.blk' % name), 'w') as fh:
        fh.write('%d %d %d\n' % (mode, scale, win_log2))
        fh.write('\n'.join(lines) + '\n')
    with open(os.path.join(outdir, 'demap_%s.beat' % name), 'w') as fh:
        fh.write('\n'.join(beats) + '\n')
    with open(os.path.join(outdir, 'demap_%s.mon' % name), 'w') as fh:
        for r in mon:
            fh.write('%d %d %d %.3f %.3f\n' % r)
    return name


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--ns', type=int, default=8)
    ap.add_argument('--seed', type=int, default=1)
    ap.add_argument('--out', default='.')
    args = ap.parse_args()
    nsym = args.ns // 2
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    names = [
        make_case('qpsk', nsym, rng, 0, 32, 3, 3, 12.0, True, args.out, bit_flips=0.02),
        make_case('qam16', nsym, rng, 1, 57, 2, 3, 17.0, True, args.out),
        make_case('qpsk_scale', nsym, rng, 0, 255, 0, 2, 9.0, False, args.out),
        make_case('stream', nsym, rng, 0, 40, 4, 6, 14.0, False, args.out),
    ]
    with open(os.path.join(args.out, 'demap_cases.txt'), 'w') as fh:
        fh.write('\n'.join(names) + '\n')


if __name__ == '__main__':
    main()
