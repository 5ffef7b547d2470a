#include "tg_model_frm.h"

#include <algorithm>

namespace tgm {

namespace {

int32_t negate_saturating(int32_t v) { return v == -2048 ? 2047 : -v; }

const Sample kZero{};

}  // namespace

Sample derotate_quadrant(const Sample& s, int u) {
  switch (u & 3) {
    case 1: return Sample{s.q, negate_saturating(s.i)};
    case 2: return Sample{negate_saturating(s.i), negate_saturating(s.q)};
    case 3: return Sample{negate_saturating(s.q), s.i};
    default: return s;
  }
}

Sample conjugate_saturating(const Sample& s) { return Sample{s.i, negate_saturating(s.q)}; }

FrmModel::FrmModel(int ns, const FrmConfig& config) : nsym_(ns / 2), hunt_delay_(3), config_(config), reference_(ns) {
  // One step per level of the best-hit tree over the 4 NSYM triples
  for (int triples = 4 * nsym_; triples > 1; triples >>= 1) ++hunt_delay_;

  // Known sequence: the header and the pilot of block 1
  for (int k = 0; k < 2; ++k) {
    std::vector<int> known(nsym_ + 1);
    for (int m = 0; m < nsym_; ++m)
      known[m] = quadrant_of_bits(reference_.header_bit(k, m, 0), reference_.header_bit(k, m, 1));
    known[nsym_] = quadrant_of_bits(reference_.pilot_bit(k, 1, 0), reference_.pilot_bit(k, 1, 1));
    int before = quadrant_of_bits(reference_.pilot_bit(k, kBlocks - 1, 0), reference_.pilot_bit(k, kBlocks - 1, 1));
    before_step_[k] = (known[0] - before) & 3;
    header_diff_[k].assign(nsym_ + 1, 0);
    for (int m = 1; m <= nsym_; ++m) header_diff_[k][m] = (known[m] - known[m - 1]) & 3;
  }

  // With no history yet every symbol reads as zero, which gives the vector before the first one
  // its window of zero differences
  hits_before_ = {hunt(0), hunt(1)};
}

// Vectors before the first are taken as zero
const Sample& FrmModel::symbol(long n, int pol) const {
  if (n < 0) return kZero;
  long vector = n / nsym_;
  long first = step_ - static_cast<long>(history_.size()) + 1;
  if (vector < first || vector > step_) return kZero;
  const FrmInput& in = history_[vector - first];
  return pol ? in.y[n % nsym_] : in.x[n % nsym_];
}

// Counts run over the first hunt_length differences and are scaled up to NSYM. The best hit is
// the highest S, and a tie goes to the lower offset, then seed.
FrmModel::Hits FrmModel::hunt(int pol) const {
  Hits hits;
  hits.mask.assign(nsym_, {0, 0});
  hits.near.assign(nsym_, {0, 0});
  hits.score.assign(nsym_, {});
  long base = (step_ - 1) * nsym_;
  int length = std::min(nsym_, kHuntLength);
  int scale = nsym_ / length;
  for (int o = 0; o < nsym_; ++o) {
    for (int k = 0; k < 2; ++k) {
      int count[2] = {0, 0};
      std::vector<bool> matched[2];
      for (int m = 1; m <= length; ++m) {
        long n = base + o + m;
        int d = (quadrant_of(symbol(n, pol)) - quadrant_of(symbol(n - 1, pol))) & 3;
        matched[0].push_back(d == header_diff_[k][m]);
        matched[1].push_back(d == ((-header_diff_[k][m]) & 3));
        count[0] += matched[0].back();
        count[1] += matched[1].back();
      }
      // The pilot before the header, at the same lane one vector earlier
      long first = base + o;
      int step = (quadrant_of(symbol(first, pol)) - quadrant_of(symbol(first - nsym_, pol))) & 3;
      for (int c = 0; c < 2; ++c) {
        // Near hit: of the pilot term and the differences, one missed or two neighbors missed
        bool pilot = step == (c ? (-before_step_[k]) & 3 : before_step_[k]);
        std::vector<bool> terms = {pilot};
        terms.insert(terms.end(), matched[c].begin(), matched[c].end());
        int missed = 0;
        bool neighbors = false;
        for (size_t m = 0; m < terms.size(); ++m) {
          missed += !terms[m];
          if (m > 0 && !terms[m] && !terms[m - 1]) neighbors = true;
        }
        if (missed <= 1 || (missed == 2 && neighbors)) hits.near[o][k] |= 1 << c;

        int scaled = count[c] * scale;
        hits.score[o][k][c] = scaled;
        if (scaled < config_.hunt_thresh) continue;
        if (step != (c ? (-before_step_[k]) & 3 : before_step_[k])) continue;
        hits.mask[o][k] |= 1 << c;
        if (scaled > hits.best) {
          hits.best = scaled;
          hits.best_o = o;
          hits.best_k = k;
        }
        if (o == nsym_ - 1) hits.last_offset = std::max(hits.last_offset, scaled);
      }
    }
  }
  return hits;
}

void FrmModel::clear_pol(int pol) {
  PolState& p = pol_[pol];
  for (auto& e : p.table) e.n = 0;
  p.misses = 0;
}

void FrmModel::lose() {
  lock_.locked = false;
  clear_pol(0);
  clear_pol(1);
}

void FrmModel::decide(long t, bool misaligned) {
  const std::array<Hits, 2>& m = hits_.front();
  const std::array<Hits, 2>& before_hits = hits_before_;
  int slot = static_cast<int>(t % kBlocks);
  int lock_hits = std::max(config_.lock_hits, 1);
  int loss_misses = std::max(config_.loss_misses, 1);

  // In lock, each polarization checks its own header
  if (lock_.locked) {
    bool lost = misaligned;
    for (int pol = 0; pol < 2; ++pol) {
      if (slot != ((lock_.s_a - lock_.delay[pol]) & (kBlocks - 1))) continue;
      int k = pol == 0 ? (lock_.swap ? 1 : 0) : (lock_.swap ? 0 : 1);
      int masks = m[pol].mask[lock_.offset[pol]][k] | m[pol].near[lock_.offset[pol]][k];
      bool hit = (masks >> (lock_.conj ? 1 : 0)) & 1;
      if (hit) pol_[pol].misses = 0;
      else if (++pol_[pol].misses >= loss_misses) lost = true;
    }
    if (lost) lose();
    return;
  }

  // Table update. An entry repeats only while no hit of the vector scores higher, and a better
  // hit at the last offset of the vector before voids the best hit of this one.
  for (int pol = 0; pol < 2; ++pol) {
    const Hits& hit = m[pol];
    Entry& e = pol_[pol].table[slot];
    bool void_best = before_hits[pol].last_offset >= 0 && before_hits[pol].last_offset > hit.best;
    int keep = hit.mask[e.o][e.k] & e.cm;
    int own = -1;
    for (int c = 0; c < 2; ++c)
      if ((keep >> c) & 1) own = std::max(own, hit.score[e.o][e.k][c]);
    if (e.n > 0 && !void_best && keep && own == hit.best) {
      e.cm = keep;
      e.n = std::min(e.n + 1, 15);
    } else if (hit.best >= 0 && !void_best) {
      e.o = hit.best_o;
      e.k = hit.best_k;
      e.cm = hit.mask[e.o][e.k];
      e.n = 1;
    } else {
      e.n = 0;
    }
  }

  // Pairs of this slot and the one before
  int before = (slot - 1) & (kBlocks - 1);
  struct Pair {
    const Entry* x;
    const Entry* y;
    int delay_x;
    int delay_y;
  };
  const Pair pairs[3] = {{&pol_[0].table[slot], &pol_[1].table[slot], 0, 0},
                         {&pol_[0].table[slot], &pol_[1].table[before], 0, 1},
                         {&pol_[0].table[before], &pol_[1].table[slot], 1, 0}};
  for (const Pair& pair : pairs) {
    const Entry& x = *pair.x;
    const Entry& y = *pair.y;
    int shared = x.cm & y.cm;
    if (x.n < lock_hits || y.n < lock_hits || x.k == y.k || !shared) continue;
    lock_.locked = true;
    lock_.swap = x.k != 0;
    lock_.conj = !(shared & 1);
    lock_.delay[0] = pair.delay_x;
    lock_.delay[1] = pair.delay_y;
    lock_.s_a = slot;
    lock_.offset[0] = x.o;
    lock_.offset[1] = y.o;
    hypothesis_ = (lock_.swap ? 2 : 0) | (lock_.conj ? 1 : 0);
    pol_[0].misses = 0;
    pol_[1].misses = 0;
    break;
  }
}

FrmModel::Aligned FrmModel::align(long u) const {
  Aligned a;
  if (!lock_.locked) return a;
  a.valid = true;
  a.block = static_cast<int>((u - lock_.s_a) & (kBlocks - 1));

  Vector input[2];
  Sample before[2];
  for (int p = 0; p < 2; ++p) {
    input[p].resize(nsym_);
    long base = (u - 1 - lock_.delay[p]) * nsym_ + lock_.offset[p];
    for (int i = 0; i < nsym_; ++i) input[p][i] = symbol(base + i, p);
    before[p] = symbol(base - 1, p);
  }

  // Output X carries the seed-X polarization
  a.pol[0] = lock_.swap ? input[1] : input[0];
  a.pol[1] = lock_.swap ? input[0] : input[1];
  Sample early_symbol[2] = {lock_.swap ? before[1] : before[0], lock_.swap ? before[0] : before[1]};
  for (int p = 0; p < 2; ++p) {
    if (lock_.conj) {
      for (auto& s : a.pol[p]) s = conjugate_saturating(s);
      early_symbol[p] = conjugate_saturating(early_symbol[p]);
    }
    int known = a.block == 0 ? quadrant_of_bits(reference_.header_bit(p, 0, 0), reference_.header_bit(p, 0, 1))
                             : quadrant_of_bits(reference_.pilot_bit(p, a.block, 0), reference_.pilot_bit(p, a.block, 1));
    a.u[p] = (quadrant_of(a.pol[p][0]) - known) & 3;
    a.late[p] = (quadrant_of(a.pol[p][1]) - known) & 3;
    a.early[p] = (quadrant_of(early_symbol[p]) - known) & 3;
  }

  long first = step_ - static_cast<long>(history_.size()) + 1;
  for (long v = u - 2; v <= u; ++v)
    if (v >= first && v >= 0) a.suspect |= history_[v - first].suspect;
  return a;
}

FrmOutput FrmModel::step(const FrmInput& in) {
  history_.push_back(in);
  if (history_.size() > 4) history_.pop_front();
  long u = step_;

  FrmOutput out;

  // Align with the lock left by the previous step
  Aligned aligned = align(u);

  // Release the block aligned five steps ago once the four after it give their offsets
  const Aligned& held = pipe_[kHold - 1];
  bool all_valid = true;
  for (const Aligned& a : pipe_) all_valid = all_valid && a.valid;
  if (all_valid) {
    if (!streaming_ && held.block == 0) streaming_ = true;
  } else {
    streaming_ = false;
  }

  // Alignment check over the last kWindow pairs of neighboring offsets, the newest pair the two
  // newest blocks, counted only while both were aligned under lock. The lock falls only when both
  // polarizations have lost their alignment.
  const Aligned& newest = pipe_[0];
  bool pair_valid = newest.valid && pipe_[1].valid;
  bool trusted = true;
  bool misaligned = newest.valid;
  bool both_differ = newest.valid;
  bool shifted = false;
  auto push = [&](std::deque<bool>& window, bool bit) {
    if (newest.valid) {
      window.push_front(bit);
      if (window.size() > kWindow - 1) window.pop_back();
    } else {
      window.clear();
    }
  };
  for (int p = 0; p < 2; ++p) {
    bool same = pipe_[1].u[p] == newest.u[p];
    bool same_late = pipe_[1].late[p] == newest.late[p];
    bool same_early = pipe_[1].early[p] == newest.early[p];
    int agree = pair_valid && same;
    int differ = pair_valid && !same;
    int agree_late = pair_valid && same_late;
    int agree_early = pair_valid && same_early;
    for (bool b : agree_[p]) agree += b;
    for (bool b : differ_[p]) differ += b;
    for (bool b : agree_late_[p]) agree_late += b;
    for (bool b : agree_early_[p]) agree_early += b;
    // Short of full agreement, lane 0 is not trusted while a symbol next to it agrees in full, as
    // the pilots do when the lock is one symbol off
    bool neighbor_full = agree_late == kWindow || agree_early == kWindow;
    trusted = trusted && (agree == kWindow || (agree >= 6 && !neighbor_full));
    both_differ = both_differ && differ >= 6;
    shifted = shifted || (newest.valid && differ >= 6 && neighbor_full);
    push(agree_[p], pair_valid && same);
    push(differ_[p], pair_valid && !same);
    push(agree_late_[p], pair_valid && same_late);
    push(agree_early_[p], pair_valid && same_early);
  }
  misaligned = both_differ || shifted;

  if (streaming_) {
    out.valid = true;
    out.block = held.block;
    out.header = held.block == 0;
    out.last = held.block == kBlocks - 1;

    // A data block is clean when the offsets a to e, from the block before it to the third one
    // after it, agree, not both polarizations change in c to f, and the alignment check trusts
    // the frame. A slip needs the old quadrant on two known symbols
    // and the new one on the next two.
    bool clean = trusted;
    bool slip = false;
    bool moved_both = true;
    int pilot_turns[2] = {0, 0};
    for (int p = 0; p < 2; ++p) {
      int a = before_u_[p], b = held.u[p], c = pipe_[3].u[p], d = pipe_[2].u[p], e = pipe_[1].u[p],
          f = pipe_[0].u[p];
      int changes = (c != d) + (d != e) + (e != f);
      clean = clean && a == b && b == c && c == d && d == e;
      moved_both = moved_both && changes > 0;
      slip = slip || (a == b && b != c && c == d);
      if (a == c) pilot_turns[p] = (a - b) & 3;
    }
    clean = clean && !moved_both;
    if (held.block == 0) {
      clean = true;
      slip = false;
    }
    out.slip = slip;
    out.suspect = held.suspect || !clean;
    out.x.resize(nsym_);
    out.y.resize(nsym_);
    for (int i = 0; i < nsym_; ++i) {
      out.x[i] = derotate_quadrant(held.pol[0][i], held.u[0]);
      out.y[i] = derotate_quadrant(held.pol[1][i], held.u[1]);
    }
    out.x_ref.assign(nsym_, 0);
    out.y_ref.assign(nsym_, 0);
    if (held.block == 0) {
      for (int i = 0; i < nsym_; ++i) {
        out.x_ref[i] = reference_.header_ref(0, i);
        out.y_ref[i] = reference_.header_ref(1, i);
      }
    } else {
      // The pilot as the block's rotation shows it where its neighbors agree on the quadrant
      for (int p = 0; p < 2; ++p) {
        int q = (quadrant_of_bits(reference_.pilot_bit(p, held.block, 0), reference_.pilot_bit(p, held.block, 1)) +
                 pilot_turns[p]) & 3;
        int b1 = q >> 1;
        int b0 = (q ^ b1) & 1;
        (p ? out.y_ref : out.x_ref)[0] = (b1 << 1) | b0;
      }
    }
  }
  before_u_ = {held.u[0], held.u[1]};
  for (int k = kHold - 1; k > 0; --k) pipe_[k] = pipe_[k - 1];
  pipe_[0] = aligned;

  // Hunt decision of vector u-D
  const size_t delay = static_cast<size_t>(hunt_delay_);
  if (!in.hunt_enable) {
    lock_ = LockState{};
    hypothesis_ = 0;
    clear_pol(0);
    clear_pol(1);
  } else if (hits_.size() == delay) {
    decide(u - hunt_delay_, misaligned);
  } else if (lock_.locked && misaligned) {
    lose();
  }
  if (hits_.size() == delay) {
    hits_before_ = hits_.front();
    hits_.pop_front();
  }
  hits_.push_back({hunt(0), hunt(1)});

  locked_ = lock_.locked;
  out.lock = lock_.locked;
  out.hypothesis = hypothesis_;
  out.pilot_lane_x = lock_.offset[0];
  out.pilot_lane_y = lock_.offset[1];
  ++step_;
  return out;
}

}  // namespace tgm
