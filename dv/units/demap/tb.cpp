// tg_demap testbench: NumPy references for LLRs, errors and the monitor, and a stream
// scoreboard for backpressure, drops, closing beats and resets
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtg_demap.h"
#include "unit_bench.h"
#include "verilated.h"

namespace {

using namespace unit;


// Wide values as hex strings, most significant digit first
template <std::size_t N>
std::string hex_of(const VlWide<N>& sig, int width) {
  std::string s;
  for (int nib = (width + 3) / 4 - 1; nib >= 0; --nib) {
    const int bit = nib * 4;
    const unsigned v = (sig.data()[bit / 32] >> (bit % 32)) & 0xF;
    s += "0123456789abcdef"[v];
  }
  return s;
}
template <typename T>
std::string hex_of(const T& sig, int width) {
  std::string s;
  for (int nib = (width + 3) / 4 - 1; nib >= 0; --nib) {
    s += "0123456789abcdef"[(static_cast<uint64_t>(sig) >> (nib * 4)) & 0xF];
  }
  return s;
}

std::string normalize(const std::string& hex, int width) {
  std::string s = hex;
  const int digits = (width + 3) / 4;
  while (static_cast<int>(s.size()) < digits) s = "0" + s;
  return s;
}

struct Block {
  int header, last, suspect;
  std::vector<int> xref, yref;
  int header_errors, pilot_errors;
  std::vector<uint64_t> x, y;
  std::string beat;  // expected tdata for a data block
  int index;         // data block number in the file, -1 for a header
};

struct Case {
  int mode = 0, scale = 0, win = 0;
  std::vector<Block> blocks;
  std::vector<std::vector<long>> mon;
  int data_blocks = 0;
};

Case load_case(const std::string& name, int nsym) {
  Case c;
  const auto blk = read_lines("demap_" + name + ".blk");
  const auto beats = read_lines("demap_" + name + ".beat");
  const auto mon = read_lines("demap_" + name + ".mon");
  if (blk.empty()) return c;
  std::sscanf(blk[0].c_str(), "%d %d %d", &c.mode, &c.scale, &c.win);
  for (std::size_t i = 1; i < blk.size(); ++i) {
    std::istringstream is(blk[i]);
    Block b;
    std::string xr, yr;
    is >> b.header >> b.last >> b.suspect >> xr >> yr >> b.header_errors >> b.pilot_errors;
    b.xref = lanes_of_hex(xr, nsym);
    b.yref = lanes_of_hex(yr, nsym);
    for (int lane = 0; lane < 2 * nsym; ++lane) {
      std::string w;
      is >> w;
      (lane < nsym ? b.x : b.y).push_back(std::strtoull(w.c_str(), nullptr, 16));
    }
    b.index = -1;
    if (!b.header) {
      std::istringstream bs(beats[c.data_blocks]);
      bs >> b.beat;
      b.index = c.data_blocks++;
    }
    c.blocks.push_back(b);
  }
  for (const auto& line : mon) {
    std::istringstream ms(line);
    long snr, q, evm;
    ms >> snr >> q >> evm;
    c.mon.push_back({snr, q, evm});
  }
  return c;
}

struct Beat {
  std::string data;
  std::string keep;
  int last, user;
};

class Bench {
 public:
  Bench(VerilatedContext* parent, int ns) : ns_(ns), nsym_(ns / 2) {
    ctx_ = new VerilatedContext;
    ctx_->randReset(2);
    ctx_->randSeed(parent->randSeed());
    dut_ = new Vtg_demap{ctx_};
    tdata_w_ = (nsym_ - 1) * 32;
    tkeep_w_ = (nsym_ - 1) * 4;
  }
  ~Bench() {
    dut_->final();
    delete dut_;
    delete ctx_;
  }
  Vtg_demap* dut() { return dut_; }

  void hard_reset() {
    dut_->rst_n = 0;
    dut_->soft_rst = 0;
    dut_->in_valid = 0;
    dut_->out_enable = 1;
    dut_->lock_down = 0;
    dut_->m_axis_tready = 1;
    for (int i = 0; i < 3; ++i) tick();
    dut_->rst_n = 1;
  }

  void drive(const Block* b) {
    dut_->in_valid = b != nullptr;
    if (!b) return;
    dut_->in_header = b->header;
    dut_->in_last = b->last;
    dut_->in_suspect = b->suspect;
    for (int lane = 0; lane < nsym_; ++lane) {
      put(dut_->in_x_data, lane * 24, 24, b->x[lane]);
      put(dut_->in_y_data, lane * 24, 24, b->y[lane]);
      put(dut_->in_x_ref, lane * 2, 2, b->xref[lane]);
      put(dut_->in_y_ref, lane * 2, 2, b->yref[lane]);
    }
  }

  // One clock; records accepted beats and protocol errors
  void tick() {
    const bool presented = dut_->m_axis_tvalid;
    const bool taken = presented && dut_->m_axis_tready && dut_->rst_n;
    Beat now;
    if (presented) now = port_beat();
    dut_->clk = 0;
    dut_->eval();
    ctx_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    ctx_->timeInc(1);
    cycle_++;
    if (taken) accepted_.push_back(now);
    if (presented && !taken && dut_->rst_n && was_rst_) {
      const Beat after = port_beat();
      if (!dut_->m_axis_tvalid || after.data != now.data || after.last != now.last ||
          after.user != now.user || after.keep != now.keep) {
        protocol_errors_++;
      }
    }
    was_rst_ = dut_->rst_n;
    drops_ += dut_->drop;
    if (dut_->mon_valid) {
      mon_.push_back({static_cast<int16_t>(dut_->mon_snr_db), static_cast<int16_t>(dut_->mon_q_db),
                      static_cast<int16_t>(dut_->mon_evm)});
    }
    pilot_err_seen_ += dut_->pilot_bit_errors;
    header_err_seen_ += dut_->header_bit_errors;
  }

  Beat port_beat() {
    Beat b;
    b.data = hex_of(dut_->m_axis_tdata, tdata_w_);
    b.keep = hex_of(dut_->m_axis_tkeep, tkeep_w_);
    b.last = dut_->m_axis_tlast;
    b.user = dut_->m_axis_tuser;
    return b;
  }

  void idle(int cycles) {
    drive(nullptr);
    for (int i = 0; i < cycles; ++i) tick();
  }

  VerilatedContext* ctx_;
  Vtg_demap* dut_;
  int ns_, nsym_, tdata_w_, tkeep_w_;
  long cycle_ = 0;
  bool was_rst_ = false;
  std::vector<Beat> accepted_;
  int protocol_errors_ = 0;
  long drops_ = 0;
  std::vector<std::vector<long>> mon_;
  long pilot_err_seen_ = 0;
  long header_err_seen_ = 0;
};

std::string keep_for(int mode, int nsym) {
  std::string s;
  for (int i = 0; i < nsym - 1; ++i) s += mode ? "f" : "5";
  return s;
}

// Stream scoreboard: superframes are prefixes of their reference beats, closed by tlast
struct Score {
  int wrong = 0, superframes = 0, closed = 0, delivered = 0, expected_drops = 0;
  std::string note;
};

Score score_stream(const std::vector<Beat>& beats, const Case& c, int nsym, int mode,
                   const std::vector<int>& started_superframes, bool check_user) {
  Score s;
  const std::string zero = normalize("0", (nsym - 1) * 32);
  // Data blocks of each superframe in file order
  std::vector<std::vector<const Block*>> frames;
  for (const auto& b : c.blocks) {
    if (b.header) frames.emplace_back();
    if (!b.header && !frames.empty()) frames.back().push_back(&b);
  }
  std::size_t pos = 0;
  for (int f : started_superframes) {
    if (f >= static_cast<int>(frames.size())) break;
    const auto& ref = frames[f];
    int j = 0;
    bool closed = false;
    while (pos < beats.size() && !closed) {
      const Beat& beat = beats[pos];
      if (j < static_cast<int>(ref.size()) && beat.data == normalize(ref[j]->beat, (nsym - 1) * 32) &&
          !(beat.last && beat.user && beat.data == zero && !ref[j]->last)) {
        const bool last_ok = beat.last == ref[j]->last;
        const bool user_ok = !check_user || beat.user == ref[j]->suspect;
        const bool keep_ok = beat.keep == keep_for(mode, nsym);
        if (!last_ok || !user_ok || !keep_ok) {
          s.wrong++;
          if (s.note.empty()) s.note = "sideband of superframe " + std::to_string(f);
        }
        j++;
        pos++;
        s.delivered++;
        if (beat.last) closed = true;
      } else if (j == 0 && f + 1 < static_cast<int>(frames.size()) && !frames[f + 1].empty() &&
                 beat.data == normalize(frames[f + 1][0]->beat, (nsym - 1) * 32)) {
        // Superframe dropped whole: it opened while the FIFO had no room
        s.expected_drops += static_cast<int>(ref.size());
        break;
      } else if (beat.last && beat.user && beat.data == zero) {
        s.closed++;
        s.expected_drops += static_cast<int>(ref.size()) - j;
        pos++;
        closed = true;
      } else {
        s.wrong++;
        if (s.note.empty()) {
          s.note = "beat " + std::to_string(pos) + " of superframe " + std::to_string(f) + " got " +
                   beat.data + " last " + std::to_string(beat.last) + " want " +
                   (j < static_cast<int>(ref.size()) ? ref[j]->beat : std::string("none"));
        }
        pos++;
      }
    }
    if (closed) s.superframes++;
  }
  if (pos != beats.size()) {
    s.wrong += static_cast<int>(beats.size() - pos);
    if (s.note.empty()) s.note = "extra beats";
  }
  return s;
}

std::vector<int> all_frames(const Case& c) {
  std::vector<int> v;
  int n = 0;
  for (const auto& b : c.blocks) n += b.header;
  for (int i = 0; i < n; ++i) v.push_back(i);
  return v;
}

void setup(Bench& b, const Case& c) {
  b.dut()->cfg_mode = c.mode;
  b.dut()->cfg_llr_scale = c.scale;
  b.dut()->cfg_mon_win_log2 = c.win;
  b.hard_reset();
}

// LLRs, packing, errors and monitor with bubbles and no backpressure
void test_llr(int ns, const std::string& name, VerilatedContext* ctx, std::mt19937& rng) {
  const int nsym = ns / 2;
  const Case c = load_case(name, nsym);
  if (c.blocks.empty()) {
    report("llr_" + name, false, "no stimulus");
    return;
  }
  Bench b(ctx, ns);
  setup(b, c);
  long header_expected = 0, pilot_expected = 0;
  for (const auto& blk : c.blocks) {
    while (rng() % 10 == 0) b.idle(1);
    b.drive(&blk);
    b.tick();
    header_expected += blk.header_errors;
    pilot_expected += blk.pilot_errors;
  }
  b.idle(40);
  const Score s = score_stream(b.accepted_, c, nsym, c.mode, all_frames(c), true);
  report("llr_" + name, s.wrong == 0 && s.delivered == c.data_blocks && b.drops_ == 0,
         std::to_string(s.delivered) + "/" + std::to_string(c.data_blocks) + " beats, " +
             std::to_string(s.wrong) + " wrong " + s.note);
  report("bit_errors_" + name,
         b.pilot_err_seen_ == pilot_expected && b.header_err_seen_ == header_expected,
         "pilot " + std::to_string(b.pilot_err_seen_) + "/" + std::to_string(pilot_expected) +
             " header " + std::to_string(b.header_err_seen_) + "/" + std::to_string(header_expected));
  bool mon_ok = b.mon_.size() == c.mon.size();
  for (std::size_t i = 0; mon_ok && i < c.mon.size(); ++i) {
    mon_ok = b.mon_[i] == c.mon[i];
    if (!mon_ok) {
      std::printf("  window %zu: got %ld %ld %ld expected %ld %ld %ld\n", i, b.mon_[i][0], b.mon_[i][1],
                  b.mon_[i][2], c.mon[i][0], c.mon[i][1], c.mon[i][2]);
    }
  }
  report("monitor_" + name, mon_ok,
         std::to_string(b.mon_.size()) + "/" + std::to_string(c.mon.size()) + " windows");
  report("axi_protocol_" + name, b.protocol_errors_ == 0, std::to_string(b.protocol_errors_) + " errors");
}

// Full-rate input with a tready pattern; ready(cycle) gives tready
void test_stream(int ns, const std::string& group, VerilatedContext* ctx,
                 const std::function<int(long)>& ready, bool expect_loss) {
  const int nsym = ns / 2;
  const Case c = load_case("stream", nsym);
  Bench b(ctx, ns);
  setup(b, c);
  long start = b.cycle_;
  for (const auto& blk : c.blocks) {
    b.dut()->m_axis_tready = ready(b.cycle_ - start);
    b.drive(&blk);
    b.tick();
  }
  b.drive(nullptr);
  for (int i = 0; i < 200; ++i) {
    b.dut()->m_axis_tready = ready(b.cycle_ - start);
    b.tick();
  }
  b.dut()->m_axis_tready = 1;
  b.idle(100);
  const Score s = score_stream(b.accepted_, c, nsym, c.mode, all_frames(c), true);
  bool ok = s.wrong == 0 && b.protocol_errors_ == 0 && s.expected_drops == b.drops_;
  if (expect_loss) {
    ok = ok && b.drops_ > 0 && s.closed > 0;
  } else {
    ok = ok && b.drops_ == 0 && s.delivered == c.data_blocks;
  }
  report(group, ok,
         std::to_string(s.delivered) + " beats, " + std::to_string(b.drops_) + " drops (" +
             std::to_string(s.expected_drops) + " expected), " + std::to_string(s.closed) +
             " closed, " + std::to_string(s.wrong) + " wrong " + s.note);
}

// A header in the middle of a superframe, as after a frame loss and a new hunt upstream, closes
// the open superframe with one flagged beat. With a stall the superframe is already being
// dropped when the header comes, which ends the drop.
void test_cut_superframe(int ns, VerilatedContext* ctx, bool stall) {
  const int nsym = ns / 2;
  const Case c = load_case("stream", nsym);
  Bench b(ctx, ns);
  setup(b, c);
  const long start = b.cycle_;
  int frame = -1;
  int in_frame = 0;
  int cut = 0;
  for (const auto& blk : c.blocks) {
    if (blk.header) {
      frame++;
      in_frame = 0;
    } else {
      in_frame++;
    }
    if (frame == 0 && !blk.header && in_frame > (stall ? 40 : 10)) {
      cut++;
      continue;
    }
    const long t = b.cycle_ - start;
    b.dut()->m_axis_tready = !(stall && t >= 10 && t < 60);
    b.drive(&blk);
    b.tick();
  }
  b.dut()->m_axis_tready = 1;
  b.idle(200);
  const Score s = score_stream(b.accepted_, c, nsym, c.mode, all_frames(c), true);
  const bool drops_ok = stall ? b.drops_ > 0 : b.drops_ == 0;
  const bool ok = cut > 0 && s.wrong == 0 && b.protocol_errors_ == 0 && drops_ok && s.closed == 1;
  report(stall ? "cut_superframe_dropping" : "cut_superframe", ok,
         std::to_string(cut) + " blocks left out, " + std::to_string(s.delivered) + " beats, " +
             std::to_string(s.closed) + " closed, " + std::to_string(b.drops_) + " drops, " +
             std::to_string(s.wrong) + " wrong " + s.note);
}

// Soft reset while a mid-superframe beat stalls; a new superframe starts in the first cycle
// after the reset ends
void test_soft_reset(int ns, VerilatedContext* ctx) {
  const int nsym = ns / 2;
  const Case c = load_case("stream", nsym);
  Bench b(ctx, ns);
  setup(b, c);
  std::size_t i = 0;
  for (; i < 20; ++i) {
    b.drive(&c.blocks[i]);
    b.tick();
  }
  b.dut()->m_axis_tready = 0;
  for (; i < 26; ++i) {
    b.drive(&c.blocks[i]);
    b.tick();
  }
  b.drive(nullptr);
  b.tick();
  const Beat held = b.port_beat();
  const bool held_valid = b.dut()->m_axis_tvalid;
  const std::size_t before = b.accepted_.size();
  b.dut()->soft_rst = 1;
  b.drive(&c.blocks[i++]);
  for (int k = 0; k < 3; ++k) b.tick();
  b.dut()->soft_rst = 0;
  std::size_t restart = i;
  while (restart < c.blocks.size() && !c.blocks[restart].header) restart++;
  bool still = true;
  for (std::size_t k = restart; k < restart + 64 && k < c.blocks.size(); ++k) {
    b.drive(&c.blocks[k]);
    b.tick();
    if (k < restart + 10) {
      still = still && b.dut()->m_axis_tvalid && b.port_beat().data == held.data &&
              b.port_beat().last == held.last && b.port_beat().user == held.user;
    }
    if (k == restart + 10) b.dut()->m_axis_tready = 1;
  }
  b.idle(40);
  bool ok = held_valid && still && b.protocol_errors_ == 0 && b.accepted_.size() == before + 65;
  if (ok) {
    const Beat& first = b.accepted_[before];
    const Beat& close = b.accepted_[before + 1];
    const Beat& last = b.accepted_.back();
    ok = first.data == held.data && close.last == 1 && close.user == 1 && last.last == 1 &&
         b.accepted_[before + 2].data == normalize(c.blocks[restart + 1].beat, (nsym - 1) * 32);
  }
  report("soft_reset_tready_low", ok,
         std::string("held ") + (still ? "yes" : "no") + ", " +
             std::to_string(b.accepted_.size() - before) + " beats after the reset");
}

// Hard reset in mid-traffic
void test_hard_reset(int ns, VerilatedContext* ctx) {
  const int nsym = ns / 2;
  const Case c = load_case("stream", nsym);
  Bench b(ctx, ns);
  setup(b, c);
  std::size_t i = 0;
  b.dut()->m_axis_tready = 0;
  for (; i < 30; ++i) {
    b.drive(&c.blocks[i]);
    b.tick();
  }
  b.dut()->rst_n = 0;
  b.drive(&c.blocks[i++]);
  bool low = true;
  for (int k = 0; k < 3; ++k) {
    b.tick();
    low = low && !b.dut()->m_axis_tvalid;
  }
  b.dut()->rst_n = 1;
  b.drive(&c.blocks[i++]);
  b.tick();
  low = low && !b.dut()->m_axis_tvalid;
  b.dut()->m_axis_tready = 1;
  b.drive(nullptr);
  for (int k = 0; k < 10; ++k) {
    b.tick();
    low = low && !b.dut()->m_axis_tvalid;
  }
  std::size_t restart = i;
  while (restart < c.blocks.size() && !c.blocks[restart].header) restart++;
  const std::size_t mark = b.accepted_.size();
  for (std::size_t k = restart; k < restart + 64 && k < c.blocks.size(); ++k) {
    b.drive(&c.blocks[k]);
    b.tick();
  }
  b.idle(30);
  const bool ok = low && b.accepted_.size() == mark + 63 && b.accepted_.back().last == 1;
  report("hard_reset_mid_traffic", ok,
         std::string("tvalid low ") + (low ? "yes" : "no") + ", " +
             std::to_string(b.accepted_.size() - mark) + " beats after");
}

// out_enable dropped inside a superframe
void test_out_enable(int ns, VerilatedContext* ctx) {
  const int nsym = ns / 2;
  const Case c = load_case("stream", nsym);
  Bench b(ctx, ns);
  setup(b, c);
  for (std::size_t i = 0; i < c.blocks.size(); ++i) {
    b.dut()->out_enable = !(i >= 100 && i < 110);
    b.drive(&c.blocks[i]);
    b.tick();
  }
  b.idle(60);
  // Superframe 1 is cut at block 100 - 64 = 36
  const Score s = score_stream(b.accepted_, c, nsym, c.mode, all_frames(c), true);
  const bool ok = s.wrong == 0 && s.closed == 1 && b.drops_ == s.expected_drops &&
                  b.protocol_errors_ == 0;
  report("out_enable_cut", ok,
         std::to_string(s.closed) + " closed, " + std::to_string(b.drops_) + " drops (" +
             std::to_string(s.expected_drops) + " expected) " + s.note);
}

// lock_down while a beat stalls marks the next beat and leaves the stalled one alone
void test_lock_down(int ns, VerilatedContext* ctx) {
  const int nsym = ns / 2;
  Case c = load_case("stream", nsym);
  for (auto& blk : c.blocks) blk.suspect = 0;
  Bench b(ctx, ns);
  setup(b, c);
  std::size_t i = 0;
  for (; i < 10; ++i) {
    b.drive(&c.blocks[i]);
    b.tick();
  }
  b.dut()->m_axis_tready = 0;
  b.drive(nullptr);
  b.tick();
  b.tick();
  const Beat stalled = b.port_beat();
  b.dut()->lock_down = 1;
  b.tick();
  b.dut()->lock_down = 0;
  b.tick();
  const bool unchanged = b.port_beat().user == stalled.user && stalled.user == 0;
  const std::size_t mark = b.accepted_.size();
  b.dut()->m_axis_tready = 1;
  b.idle(20);
  bool ok = unchanged && b.accepted_.size() > mark + 2;
  if (ok) {
    ok = b.accepted_[mark].user == 0 && b.accepted_[mark + 1].user == 1 &&
         b.accepted_[mark + 2].user == 0;
  }
  report("lock_down_stall", ok, unchanged ? "stalled beat unchanged" : "stalled beat changed");
}

// Latencies stated in the unit document
void test_latency(int ns, VerilatedContext* ctx) {
  const int nsym = ns / 2;
  Case c = load_case("qpsk", nsym);
  Bench b(ctx, ns);
  b.dut()->cfg_mode = c.mode;
  b.dut()->cfg_llr_scale = c.scale;
  b.dut()->cfg_mon_win_log2 = 0;
  b.hard_reset();
  b.idle(2);
  // Both reference bits of lane 0 X turned, so the header and the pilot each carry two bit errors
  Block header = c.blocks[0];
  Block data = c.blocks[1];
  header.xref[0] ^= 3;
  data.xref[0] ^= 3;
  b.drive(&header);
  b.tick();
  b.drive(&data);
  b.tick();
  int tvalid_at = -1, mon_at = -1, pilot_at = -1;
  const int header_at = b.dut()->header_bit_errors == 2 + c.blocks[0].header_errors ? 2 : -1;
  if (b.dut()->pilot_bit_errors == 2 + c.blocks[1].pilot_errors) pilot_at = 1;
  b.drive(nullptr);
  b.dut()->m_axis_tready = 0;
  for (int k = 2; k <= 20; ++k) {
    b.tick();
    if (tvalid_at < 0 && b.dut()->m_axis_tvalid) tvalid_at = k;
    if (mon_at < 0 && b.dut()->mon_valid) mon_at = k;
    if (pilot_at < 0 && b.dut()->pilot_bit_errors == 2 + c.blocks[1].pilot_errors) pilot_at = k;
  }
  report("latency", tvalid_at == 5 && mon_at == 15 && pilot_at == 2 && header_at == 2,
         "tvalid " + std::to_string(tvalid_at) + ", mon_valid " + std::to_string(mon_at) +
             ", pilot errors " + std::to_string(pilot_at) + ", header errors " + std::to_string(header_at));
}

// Monitor results against the double-precision evaluation of the same window sums
void test_monitor_accuracy(int ns, const std::string& name) {
  const auto lines = read_lines("demap_" + name + ".mon");
  double worst = 0.0;
  for (const auto& line : lines) {
    std::istringstream is(line);
    long snr, q, evm;
    double snr_ref, q_ref;
    is >> snr >> q >> evm >> snr_ref >> q_ref;
    worst = std::max(worst, std::abs(snr / 256.0 - snr_ref));
    worst = std::max(worst, std::abs(q / 256.0 - q_ref));
  }
  (void)ns;
  report("monitor_accuracy_" + name, !lines.empty() && worst < 0.05,
         "worst " + std::to_string(worst) + " dB over " + std::to_string(lines.size()) + " windows");
}

}  // namespace

int main(int argc, char** argv) {
  auto* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  int ns = 8;
  const char* arg = ctx->commandArgsPlusMatch("ns=");
  if (arg && *arg) ns = std::atoi(arg + 4);
  std::string only;
  const char* test = ctx->commandArgsPlusMatch("test=");
  if (test && *test) only = std::string(test + 6);
  int seed = 1;
  const char* seed_arg = ctx->commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = std::atoi(seed_arg + 6);
  std::mt19937 rng(seed);
  auto want = [&](const std::string& name) { return only.empty() || name.find(only) != std::string::npos; };

  for (const auto& name : read_lines("demap_cases.txt")) {
    if (name != "stream" && want("llr")) test_llr(ns, name, ctx, rng);
  }
  if (want("contract")) {
    test_stream(ns, "contract_8_1_8", ctx, [](long t) { return (t >= 300 && t < 308) || (t >= 309 && t < 317) ? 0 : 1; }, false);
    test_stream(ns, "contract_bursts", ctx, [](long t) { return (t % 512) >= 200 && (t % 512) < 208 ? 0 : 1; }, false);
    std::mt19937 r2(seed * 7 + 1);
    std::vector<int> pattern(6000, 1);
    for (int w = 0; w + 512 <= 6000; w += 512) {
      const int at = w + static_cast<int>(r2() % 500);
      const int len = 1 + static_cast<int>(r2() % 8);
      for (int k = 0; k < len && at + k < w + 512; ++k) pattern[at + k] = 0;
    }
    test_stream(ns, "contract_random", ctx, [pattern](long t) { return t < 6000 ? pattern[t] : 1; }, false);
  }
  if (want("overflow")) {
    test_stream(ns, "overflow_long_stall", ctx, [](long t) { return (t >= 150 && t < 230) ? 0 : 1; }, true);
    test_stream(ns, "overflow_duty", ctx, [](long t) { return (t % 3) != 0; }, true);
  }
  if (want("latency")) test_latency(ns, ctx);
  if (want("monitor")) {
    for (const auto& name : read_lines("demap_cases.txt")) test_monitor_accuracy(ns, name);
  }
  if (want("cut_superframe")) {
    test_cut_superframe(ns, ctx, false);
    test_cut_superframe(ns, ctx, true);
  }
  if (want("soft_reset")) test_soft_reset(ns, ctx);
  if (want("hard_reset")) test_hard_reset(ns, ctx);
  if (want("out_enable")) test_out_enable(ns, ctx);
  if (want("lock_down")) test_lock_down(ns, ctx);
  delete ctx;
  return unit::summary("tg_demap");
}
